// ============================================================================
// cghn_fence_chk.sv : assertions for fence and error control
// ============================================================================

module cghn_fence_chk
  import cghn_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    input cl_vec_t     cl_hn_coh_req,
    input cl_vec_t     hn_cl_coh_ack,
    input logic        sf_all_init_done,
    input cl_vec_t     fen_all_active,
    input cl_vec_t     fen_all_ack_next,
    input cl_vec_t     trk_fen_busy,
    input cl_vec_t     ing_fen_req_pending,
    input cl_vec_t     ing_fen_err_pending,
    input cl_vec_t     rsp_fen_err_pending,
    input cl_vec_t     rsp_fen_unique_dirty,
    input cl_vec_t     fen_all_join,
    input cl_vec_t     fen_all_fenced,
    input logic        reg_fen_unfence_valid,
    input cl_t         reg_fen_unfence_cluster,
    input coh_state_e  fen_reg_coh_state      [N_CLUSTERS],
    input logic        fen_trk_walk_valid,
    input fence_walk_t fen_trk_walk,
    input logic        trk_fen_walk_ready,
    input logic        fen_reg_synd_valid,
    input logic        reg_fen_synd_pop
);

  // The disable iff samples the asynchronous reset, not a flop input.
  /* verilator lint_off SYNCASYNCNET */

  // ==========================================================================
  // Cluster states
  // ==========================================================================

  for (genvar c = 0; c < N_CLUSTERS; c++) begin : g_cluster
    coh_state_e state;
    coh_state_e state_q;

    // Previous state kept by hand, for $past on a generate-local signal
    // takes the first iteration's signal in Verilator
    assign state = fen_reg_coh_state[c];

    always_ff @(posedge clk) begin
      state_q <= state;
    end

    assert property (@(posedge clk) disable iff (!rst_n)
      state inside {COH_RESET_FENCED, COH_IDLE, COH_JOINED, COH_LEAVING, COH_FENCED})
    else $error("cghn_fence: cluster %0d illegal state", c);

    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
        {fen_all_active[c], fen_all_fenced[c]}
    ))
    else $error("cghn_fence: cluster %0d both active and fenced", c);

    assert property (@(posedge clk) disable iff (!rst_n)
      fen_all_active[c] == (state inside {COH_JOINED, COH_LEAVING}))
    else $error("cghn_fence: cluster %0d active disagrees with state", c);

    assert property (@(posedge clk) disable iff (!rst_n) hn_cl_coh_ack[c] == $past(
        fen_all_ack_next[c]
    ))
    else $error("cghn_fence: cluster %0d coh_ack is not the registered next value", c);

    assert property (@(posedge clk) disable iff (!rst_n) (state == COH_IDLE) && (state_q == COH_LEAVING) |-> $past(
        !trk_fen_busy[c]
    ))
    else $error("cghn_fence: cluster %0d left with a transaction or snoop outstanding", c);

    assert property (@(posedge clk) disable iff (!rst_n) (state == COH_IDLE) && (state_q == COH_LEAVING) |-> $past(
        !ing_fen_req_pending[c]
    ))
    else $error("cghn_fence: cluster %0d left with a request queued in the ingress", c);

    assert property (@(posedge clk) disable iff (!rst_n) (state == COH_IDLE) && (state_q == COH_LEAVING) |-> $past(
        !ing_fen_err_pending[c] && !rsp_fen_err_pending[c]
    ))
    else $error("cghn_fence: cluster %0d left with an error response owed", c);

    // Checked on the state of the cycle before, kept by hand as above
    assert property (@(posedge clk) disable iff (!rst_n) $past(
        rsp_fen_unique_dirty[c]
    ) && ((state_q == COH_LEAVING) || ((state_q == COH_JOINED) && !$past(
        cl_hn_coh_req[c]
    ))) |-> state == COH_FENCED)
    else $error("cghn_fence: cluster %0d not fenced for a UD grant after coh_req fell", c);

    assert property (@(posedge clk) disable iff (!rst_n) hn_cl_coh_ack[c] |-> sf_all_init_done)
    else $error("cghn_fence: cluster %0d acked before init done", c);

    assert property (@(posedge clk) disable iff (!rst_n)
      fen_all_join[c] == (hn_cl_coh_ack[c] && !$past(
        hn_cl_coh_ack[c]
    )))
    else $error("cghn_fence: cluster %0d join pulse disagrees with coh_ack", c);

    assert property (@(posedge clk) disable iff (!rst_n) $rose(
        hn_cl_coh_ack[c]
    ) |-> $past(
        cl_hn_coh_req[c]
    ))
    else $error("cghn_fence: cluster %0d acked without a request", c);

    assert property (@(posedge clk) disable iff (!rst_n) (state == COH_IDLE) && (state_q == COH_FENCED) |-> $past(
        reg_fen_unfence_valid && (reg_fen_unfence_cluster == cl_t'(c))
    ))
    else $error("cghn_fence: cluster %0d unfenced without a request", c);
  end

  // ==========================================================================
  // Walks and log
  // ==========================================================================

  assert property (@(posedge clk) disable iff (!rst_n)
    fen_trk_walk_valid && !trk_fen_walk_ready |=> fen_trk_walk_valid && $stable(
      fen_trk_walk
  ))
  else $error("cghn_fence: walk op changed while stalled");

  assert property (@(posedge clk) disable iff (!rst_n)
    fen_trk_walk_valid |-> fen_trk_walk.fence_mask != '0)
  else $error("cghn_fence: walk op without a cluster");

  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {hn_cl_coh_ack, fen_all_join, fen_trk_walk_valid, fen_reg_synd_valid, reg_fen_synd_pop}
  ))
  else $error("cghn_fence: unknown control");

endmodule
