// ============================================================================
// cghn_dbuf_props.sv : data buffer bank grant properties
// ============================================================================

module cghn_dbuf_props
  import cghn_pkg::*;
#(
    parameter int unsigned PORTS = N_CLUSTERS + 1
) (
    input logic             clk,
    input logic             rst_n,
    input logic [PORTS-1:0] bank_wr_req [BEATS],
    input logic [PORTS-1:0] bank_wr_gnt [BEATS],
    input logic [PORTS-1:0] bank_rd_req [BEATS],
    input logic [PORTS-1:0] bank_rd_gnt [BEATS],
    input logic [PORTS-1:0] wr_ready,
    input logic [PORTS-1:0] rd_ready
);

  logic             first_q;
  logic [PORTS-1:0] wr_gnt_any;
  logic [PORTS-1:0] rd_gnt_any;

  // ==========================================================================
  // Environment
  // ==========================================================================

  initial first_q = 1'b1;

  always_ff @(posedge clk) begin
    first_q <= 1'b0;
  end

  always_comb begin
    assume (rst_n == !first_q);
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  // One grant per bank and port direction, and a port granted in one bank only
  always_comb begin
    wr_gnt_any = '0;
    rd_gnt_any = '0;
    for (int b = 0; b < BEATS; b++) begin
      wr_gnt_any = wr_gnt_any | bank_wr_gnt[b];
      rd_gnt_any = rd_gnt_any | bank_rd_gnt[b];
    end
  end

  for (genvar b = 0; b < BEATS; b++) begin : g_bank
    always_comb begin
      if (rst_n) begin
        assert ((bank_wr_gnt[b] & (bank_wr_gnt[b] - 1'b1)) == '0);
        assert ((bank_rd_gnt[b] & (bank_rd_gnt[b] - 1'b1)) == '0);
        assert ((bank_wr_gnt[b] & ~bank_wr_req[b]) == '0);
        assert ((bank_rd_gnt[b] & ~bank_rd_req[b]) == '0);
        assert ((bank_wr_req[b] != '0) == (bank_wr_gnt[b] != '0));
        assert ((bank_rd_req[b] != '0) == (bank_rd_gnt[b] != '0));
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      assert (wr_ready == wr_gnt_any);
      assert (rd_ready == rd_gnt_any);
    end
  end

endmodule

bind cghn_dbuf cghn_dbuf_props #(
    .PORTS(PORTS)
) u_cghn_dbuf_props (
    .clk        (clk),
    .rst_n      (rst_n),
    .bank_wr_req(bank_wr_req),
    .bank_wr_gnt(bank_wr_gnt),
    .bank_rd_req(bank_rd_req),
    .bank_rd_gnt(bank_rd_gnt),
    .wr_ready   (wr_ready),
    .rd_ready   (rd_ready)
);
