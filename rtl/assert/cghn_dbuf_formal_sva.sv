// ============================================================================
// cghn_dbuf_formal_sva.sv : data buffer bank grant properties
// ============================================================================

// The disable iff in these checkers samples the asynchronous reset.
/* verilator lint_off SYNCASYNCNET */

module cghn_dbuf_formal_sva
  import cghn_pkg::*;
#(
    parameter int unsigned PORTS = N_CLUSTERS + 1
) (
    input logic             clk,
    input logic             rst_n,
    input logic [PORTS-1:0] bank_wr_req[BEATS],
    input logic [PORTS-1:0] bank_wr_gnt[BEATS],
    input logic [PORTS-1:0] bank_rd_req[BEATS],
    input logic [PORTS-1:0] bank_rd_gnt[BEATS],
    input logic [PORTS-1:0] wr_ready,
    input logic [PORTS-1:0] rd_ready
);

  logic [PORTS-1:0] wr_gnt_any;
  logic [PORTS-1:0] rd_gnt_any;

  always_comb begin
    wr_gnt_any = '0;
    rd_gnt_any = '0;
    for (int b = 0; b < BEATS; b++) begin
      wr_gnt_any = wr_gnt_any | bank_wr_gnt[b];
      rd_gnt_any = rd_gnt_any | bank_rd_gnt[b];
    end
  end

  for (genvar b = 0; b < BEATS; b++) begin : g_bank
    assert property (@(posedge clk) disable iff (!rst_n)
      (bank_wr_gnt[b] & (bank_wr_gnt[b] - 1'b1)) == '0)
    else $error("cghn_dbuf: two write grants in bank %0d", b);

    assert property (@(posedge clk) disable iff (!rst_n)
      (bank_rd_gnt[b] & (bank_rd_gnt[b] - 1'b1)) == '0)
    else $error("cghn_dbuf: two read grants in bank %0d", b);

    assert property (@(posedge clk) disable iff (!rst_n)
      ((bank_wr_gnt[b] & ~bank_wr_req[b]) == '0) && ((bank_rd_gnt[b] & ~bank_rd_req[b]) == '0))
    else $error("cghn_dbuf: grant without request in bank %0d", b);

    assert property (@(posedge clk) disable iff (!rst_n)
      ((bank_wr_req[b] != '0) == (bank_wr_gnt[b] != '0))
      && ((bank_rd_req[b] != '0) == (bank_rd_gnt[b] != '0)))
    else $error("cghn_dbuf: bank %0d idle with a request", b);
  end

  assert property (@(posedge clk) disable iff (!rst_n) wr_ready == wr_gnt_any && rd_ready == rd_gnt_any)
  else $error("cghn_dbuf: ready disagrees with the bank grants");

endmodule

/* verilator lint_on SYNCASYNCNET */
