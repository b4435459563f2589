// ============================================================================
// cghn_dbuf_chk.sv : assertions for the data buffer
// ============================================================================

module cghn_dbuf_chk
  import cghn_pkg::*;
#(
    parameter int unsigned PORTS = N_CLUSTERS + 1
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic     [PORTS-1:0] wr_valid,
    input dbuf_wr_t             wr_req       [PORTS],
    input logic     [PORTS-1:0] wr_ready,
    input logic     [PORTS-1:0] rd_valid,
    input dbuf_rd_t             rd_req       [PORTS],
    input logic     [PORTS-1:0] rd_ready,
    input logic     [PORTS-1:0] rd_data_valid,
    input logic     [PORTS-1:0] bank_wr_gnt  [BEATS],
    input logic     [PORTS-1:0] bank_rd_gnt  [BEATS],
    input logic     [PORTS-1:0] bank_wr_req  [BEATS],
    input logic     [PORTS-1:0] bank_rd_req  [BEATS]
);

  // The disable iff samples the asynchronous reset, not a flop input.
  /* verilator lint_off SYNCASYNCNET */

  logic [BEATS-1:0] same_line_hazard;

  // Line written and line read in each bank this cycle
  always_comb begin
    for (int b = 0; b < BEATS; b++) begin
      logic we;
      logic re;
      trk_t waddr;
      trk_t raddr;
      we    = 1'b0;
      re    = 1'b0;
      waddr = '0;
      raddr = '0;
      for (int p = 0; p < PORTS; p++) begin
        if (bank_wr_gnt[b][p]) begin
          we    = 1'b1;
          waddr = wr_req[p].trk_idx;
        end
        if (bank_rd_gnt[b][p]) begin
          re    = 1'b1;
          raddr = rd_req[p].trk_idx;
        end
      end
      same_line_hazard[b] = we && re && (waddr == raddr);
    end
  end

  // ==========================================================================
  // Control known
  // ==========================================================================

  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {wr_valid, wr_ready, rd_valid, rd_ready, rd_data_valid}
  ))
  else $error("cghn_dbuf: unknown control");

  // ==========================================================================
  // Requesters
  // ==========================================================================

  // Stalled requests are compared with registered copies.
  for (genvar p = 0; p < PORTS; p++) begin : g_port
    dbuf_wr_t write;
    dbuf_rd_t read;
    dbuf_wr_t write_q;
    dbuf_rd_t read_q;
    logic     write_stalled_q;
    logic     read_stalled_q;

    assign write = wr_req[p];
    assign read  = rd_req[p];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        write_stalled_q <= 1'b0;
        read_stalled_q  <= 1'b0;
      end else begin
        write_stalled_q <= wr_valid[p] && !wr_ready[p];
        read_stalled_q  <= rd_valid[p] && !rd_ready[p];
      end
    end

    always_ff @(posedge clk) begin
      write_q <= write;
      read_q  <= read;
    end

    // A cluster port drops a stalled request when its cluster is fenced, as
    // the fence discards the cluster's flits. The senders' checkers hold the
    // cluster ports to the rule with that exception, so only the memory port
    // is held to it here.
    if (p == PORTS - 1) begin : g_hold
      assert property (@(posedge clk) disable iff (!rst_n)
        write_stalled_q |-> wr_valid[p] && (write == write_q))
      else $error("cghn_dbuf: write %0d dropped or changed while stalled", p);

      assert property (@(posedge clk) disable iff (!rst_n)
        read_stalled_q |-> rd_valid[p] && (read == read_q))
      else $error("cghn_dbuf: read %0d dropped or changed while stalled", p);
    end else begin : g_cluster_hold
      assert property (@(posedge clk) disable iff (!rst_n)
        write_stalled_q && wr_valid[p] |-> write == write_q)
      else $error("cghn_dbuf: write %0d changed while stalled", p);

      assert property (@(posedge clk) disable iff (!rst_n)
        read_stalled_q && rd_valid[p] |-> read == read_q)
      else $error("cghn_dbuf: read %0d changed while stalled", p);
    end

    assert property (@(posedge clk) disable iff (!rst_n) wr_valid[p] |-> !$isunknown(
        {write.trk_idx, write.beat}
    ))
    else $error("cghn_dbuf: write %0d with unknown index", p);

    assert property (@(posedge clk) disable iff (!rst_n) rd_valid[p] |-> !$isunknown(read))
    else $error("cghn_dbuf: read %0d with unknown index", p);
  end

  assert property (@(posedge clk) disable iff (!rst_n) (wr_ready & ~wr_valid) == '0)
  else $error("cghn_dbuf: write ready without a request");

  assert property (@(posedge clk) disable iff (!rst_n) (rd_ready & ~rd_valid) == '0)
  else $error("cghn_dbuf: read ready without a request");

  assert property (@(posedge clk) disable iff (!rst_n) rd_data_valid == $past(rd_ready))
  else $error("cghn_dbuf: read data not in the cycle after the grant");

  // ==========================================================================
  // Banks
  // ==========================================================================

  for (genvar b = 0; b < BEATS; b++) begin : g_bank
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(bank_wr_gnt[b]))
    else $error("cghn_dbuf: two write grants in bank %0d", b);

    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(bank_rd_gnt[b]))
    else $error("cghn_dbuf: two read grants in bank %0d", b);

    assert property (@(posedge clk) disable iff (!rst_n)
      (bank_wr_req[b] != '0) == (bank_wr_gnt[b] != '0))
    else $error("cghn_dbuf: bank %0d write arbiter idle with a request", b);

    assert property (@(posedge clk) disable iff (!rst_n)
      (bank_rd_req[b] != '0) == (bank_rd_gnt[b] != '0))
    else $error("cghn_dbuf: bank %0d read arbiter idle with a request", b);

    assert property (@(posedge clk) disable iff (!rst_n) !same_line_hazard[b])
    else $error("cghn_dbuf: bank %0d reads the line written in the same cycle", b);
  end

endmodule
