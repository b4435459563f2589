// ============================================================================
// cghn_rsp_chk.sv : assertions for the response return
// ============================================================================

// A checker reads only the fields it checks.
/* verilator lint_off UNUSEDSIGNAL */
module cghn_rsp_chk
  import cghn_pkg::*;
(
    input logic      clk,
    input logic      rst_n,
    input cl_vec_t   fen_all_active,
    input cl_vec_t   fen_all_join,
    input cl_vec_t   cl_hn_rsp_credit,
    input cl_vec_t   cl_hn_dat_credit,
    input cl_vec_t   hn_cl_rsp_valid,
    input rsp_flit_t hn_cl_rsp_flit        [N_CLUSTERS],
    input cl_vec_t   hn_cl_dat_valid,
    input dat_flit_t hn_cl_dat_flit        [N_CLUSTERS],
    input logic      trk_rsp_req_valid,
    input rsp_req_t  trk_rsp_req,
    input cl_vec_t   rsp_trk_req_ready,
    input logic      ing_rsp_err_valid,
    input ing_err_t  ing_rsp_err,
    input cl_vec_t   rsp_ing_err_ready,
    input cl_vec_t   rsp_dbuf_rd_valid,
    input dbuf_rd_t  rsp_dbuf_rd           [N_CLUSTERS],
    input cl_vec_t   dbuf_rsp_rd_ready,
    input cl_vec_t   dbuf_rsp_rd_data_valid,
    input cl_vec_t   rspq_timeout,
    input cl_vec_t   datq_timeout,
    input cl_vec_t   rspq_wait_trk,
    input trk_t      rspq_wait_idx         [N_CLUSTERS],
    input line_t     rspq_wait_line        [N_CLUSTERS],
    input trk_t      datq_wait_idx         [N_CLUSTERS],
    input cl_vec_t   rsp_fen_timeout,
    input cl_vec_t   rsp_fen_unique_dirty,
    input cl_vec_t   rsp_trk_line_valid,
    input trk_t      rsp_trk_line_idx      [N_CLUSTERS],
    input cl_vec_t   rsp_fen_err_line_valid,
    input line_t     rsp_fen_err_line      [N_CLUSTERS]
);

  // The disable iff samples the asynchronous reset, not a flop input.
  /* verilator lint_off SYNCASYNCNET */

  // ==========================================================================
  // Requests
  // ==========================================================================

  assert property (@(posedge clk) disable iff (!rst_n)
    trk_rsp_req_valid |-> rsp_trk_req_ready[trk_rsp_req.cluster])
  else $error("cghn_rsp: tracker response without room");

  assert property (@(posedge clk) disable iff (!rst_n)
    trk_rsp_req_valid |-> trk_rsp_req.error || (trk_rsp_req.kind != RESP_NONE))
  else $error("cghn_rsp: response request of kind none");

  assert property (@(posedge clk) disable iff (!rst_n)
    ing_rsp_err_valid |-> rsp_ing_err_ready[ing_rsp_err.cluster])
  else $error("cghn_rsp: ingress error without room");

  // ==========================================================================
  // Downstream credits and flits
  // ==========================================================================

  // A model of the credits granted by each cluster. A flit leaves the cycle
  // after its credit is taken, so it must find the model count nonzero.
  for (genvar c = 0; c < N_CLUSTERS; c++) begin : g_cluster
    int       rsp_held_q;
    int       dat_held_q;
    dbuf_rd_t read;
    dbuf_rd_t read_q;
    logic     tick_timeout;
    logic     tick_timeout_q;
    logic     tick_trk_q;
    trk_t     tick_idx_q;
    line_t    tick_line_q;
    logic     grant_rsp;
    logic     grant_dat;

    // Previous value kept by hand, for $stable on a generate-local signal
    // is not sampled correctly by every simulator
    assign read = rsp_dbuf_rd[c];

    always_ff @(posedge clk) begin
      read_q <= read;
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        rsp_held_q <= 0;
        dat_held_q <= 0;
      end else if (!fen_all_active[c] || fen_all_join[c]) begin
        rsp_held_q <= 0;
        dat_held_q <= 0;
      end else begin
        rsp_held_q <= rsp_held_q + int'(cl_hn_rsp_credit[c]) - int'(hn_cl_rsp_valid[c]);
        dat_held_q <= dat_held_q + int'(cl_hn_dat_credit[c]) - int'(hn_cl_dat_valid[c]);
      end
    end

    assert property (@(posedge clk) disable iff (!rst_n) rsp_held_q >= 0 && dat_held_q >= 0)
    else $error("cghn_rsp: cluster %0d sent without a credit", c);

    assert property (@(posedge clk) disable iff (!rst_n) hn_cl_rsp_valid[c] |-> $past(
        fen_all_active[c]
    ) && (^hn_cl_rsp_flit[c] == 1'b0))
    else $error("cghn_rsp: cluster %0d bad RSP flit", c);

    assert property (@(posedge clk) disable iff (!rst_n) hn_cl_dat_valid[c] |-> $past(
        fen_all_active[c]
    ) && (^{hn_cl_dat_flit[c].txn_id, hn_cl_dat_flit[c].trk_idx, hn_cl_dat_flit[c].beat,
            hn_cl_dat_flit[c].grant, hn_cl_dat_flit[c].parity} == 1'b0))
    else $error("cghn_rsp: cluster %0d bad DAT flit", c);

    // Buffer reads
    assert property (@(posedge clk) disable iff (!rst_n)
      rsp_dbuf_rd_valid[c] && !dbuf_rsp_rd_ready[c]
      |=> !fen_all_active[c] || (rsp_dbuf_rd_valid[c] && (read == read_q)))
    else $error("cghn_rsp: cluster %0d buffer read changed while stalled", c);

    assert property (@(posedge clk) disable iff (!rst_n) dbuf_rsp_rd_data_valid[c] == $past(
        rsp_dbuf_rd_valid[c] && dbuf_rsp_rd_ready[c]
    ))
    else $error("cghn_rsp: cluster %0d buffer data not one cycle after the read", c);

    // Fence entry lines
    assert property (@(posedge clk) disable iff (!rst_n)
      rsp_fen_timeout[c] |-> rsp_trk_line_valid[c] || rsp_fen_err_line_valid[c])
    else $error("cghn_rsp: cluster %0d credit timeout without a line", c);

    assert property (@(posedge clk) disable iff (!rst_n)
      !(rsp_trk_line_valid[c] && rsp_fen_err_line_valid[c]))
    else $error("cghn_rsp: cluster %0d two lines offered to the fence unit", c);

    assert property (@(posedge clk) disable iff (!rst_n)
      rsp_fen_err_line_valid[c] |-> rsp_fen_timeout[c] && !$isunknown(
        rsp_fen_err_line[c]
    ))
    else $error("cghn_rsp: cluster %0d error response line without a timeout", c);

    assert property (@(posedge clk) disable iff (!rst_n)
      rsp_trk_line_valid[c] |-> rsp_fen_timeout[c] || rsp_fen_unique_dirty[c])
    else $error("cghn_rsp: cluster %0d tracker line without a cause", c);

    // Credit timeouts of a tick, with the response that waited at the tick
    assign tick_timeout = rspq_timeout[c] || datq_timeout[c];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        tick_timeout_q <= 1'b0;
      end else begin
        tick_timeout_q <= tick_timeout;
      end
    end

    always_ff @(posedge clk) begin
      tick_trk_q  <= datq_timeout[c] || rspq_wait_trk[c];
      tick_idx_q  <= datq_timeout[c] ? datq_wait_idx[c] : rspq_wait_idx[c];
      tick_line_q <= rspq_wait_line[c];
    end

    assert property (@(posedge clk) disable iff (!rst_n) rsp_fen_timeout[c] == tick_timeout_q)
    else $error("cghn_rsp: cluster %0d credit timeout not in the cycle after its tick", c);

    assert property (@(posedge clk) disable iff (!rst_n)
      tick_timeout_q && tick_trk_q |-> rsp_trk_line_valid[c] && (rsp_trk_line_idx[c] == tick_idx_q))
    else $error("cghn_rsp: cluster %0d credit timeout without the tracker entry that waited", c);

    assert property (@(posedge clk) disable iff (!rst_n)
      tick_timeout_q && !tick_trk_q |-> rsp_fen_err_line_valid[c]
      && (rsp_fen_err_line[c] == tick_line_q))
    else $error("cghn_rsp: cluster %0d credit timeout without the error line that waited", c);

    // A UD grant without a timeout names its own entry
    assign grant_rsp = hn_cl_rsp_valid[c] && (hn_cl_rsp_flit[c].op == RSP_COMP)
        && (hn_cl_rsp_flit[c].grant == GRANT_UD)
        && (rsp_trk_line_idx[c] == hn_cl_rsp_flit[c].trk_idx);
    assign grant_dat = hn_cl_dat_valid[c] && (hn_cl_dat_flit[c].beat == '0)
        && (hn_cl_dat_flit[c].grant == GRANT_UD)
        && (rsp_trk_line_idx[c] == hn_cl_dat_flit[c].trk_idx);

    assert property (@(posedge clk) disable iff (!rst_n)
      rsp_fen_unique_dirty[c] && !rsp_fen_timeout[c] |-> rsp_trk_line_valid[c]
      && (grant_rsp || grant_dat))
    else $error("cghn_rsp: cluster %0d UD grant without its own line", c);
  end

  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {hn_cl_rsp_valid, hn_cl_dat_valid, rsp_dbuf_rd_valid, rsp_trk_req_ready, rsp_ing_err_ready}
  ))
  else $error("cghn_rsp: unknown control");

endmodule
