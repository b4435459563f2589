// ============================================================================
// cghn_tracker_chk.sv : assertions for the transaction tracker
// ============================================================================

module cghn_tracker_chk
  import cghn_pkg::*;
  import cghn_trk_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    input logic        [BANKS-1:0] sf_trk_bank_ready,
    input logic                    trk_sf_op_valid,
    input sf_op_t                  trk_sf_op,
    input logic                    trk_sf_int_valid,
    input trk_t                    trk_sf_int_idx,
    input logic                    sf_trk_backinv_valid,
    input sf_backinv_t             sf_trk_backinv,
    input logic                    sf_trk_scrub_valid,
    input sf_scrub_t               sf_trk_scrub,
    input logic                    trk_snp_req_valid,
    input snp_req_t                trk_snp_req,
    input logic                    snp_trk_req_ready,
    input logic                    trk_mem_rd_valid,
    input mem_req_t                trk_mem_rd,
    input logic                    mem_trk_rd_ready,
    input logic                    trk_mem_wr_valid,
    input mem_wr_t                 trk_mem_wr,
    input logic                    mem_trk_wr_ready,
    input logic                    trk_mem_flush_valid,
    input mem_req_t                trk_mem_flush,
    input logic                    mem_trk_flush_ready,
    input logic                    trk_rsp_req_valid,
    input rsp_req_t                trk_rsp_req,
    input cl_vec_t                 rsp_trk_req_ready,
    input logic                    trk_fen_synd_valid,
    input synd_t                   trk_fen_synd,
    input logic                    fen_trk_synd_ready,
    input cl_vec_t                 trk_ing_req_ready,
    input cl_vec_t                 ing_trk_req_valid,
    input trk_phase_e              entry_phase         [TRK_DEPTH],
    input trk_kind_e               entry_kind          [TRK_DEPTH],
    input line_t                   entry_line          [TRK_DEPTH],
    input trk_vec_t                entry_retire,
    input logic                    retire_valid,
    input trk_vec_t                retire_grant,
    input logic                    admit_replay_valid,
    input logic                    admit_new_valid,
    input trk_t                    admit_new_idx,
    input logic                    replay_valid,
    input line_t                   replay_line,
    input logic                    update_selected,
    input cl_vec_t                 fen_all_active,
    input logic                    stage_valid,
    input cl_vec_t                 stage_grant,
    input ing_req_t                stage_req
);

  // The disable iff samples the asynchronous reset, not a flop input.
  /* verilator lint_off SYNCASYNCNET */

  logic     same_line_live;
  trk_vec_t live;

  always_comb begin
    same_line_live = 1'b0;
    for (int i = 0; i < TRK_DEPTH; i++) begin
      live[i] = entry_phase[i] != PH_FREE;
      for (int j = i + 1; j < TRK_DEPTH; j++) begin
        if ((entry_phase[i] == PH_RUN) && (entry_phase[j] == PH_RUN)
            && (entry_kind[i] == KIND_REQ) && (entry_kind[j] == KIND_REQ)
            && (entry_line[i] == entry_line[j])) begin
          same_line_live = 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Snoop filter ops
  // ==========================================================================

  // Payloads known
  assert property (@(posedge clk) disable iff (!rst_n) trk_sf_op_valid |-> !$isunknown(trk_sf_op))
  else $error("cghn_tracker: unknown op payload");

  assert property (@(posedge clk) disable iff (!rst_n) trk_rsp_req_valid |-> !$isunknown(
      trk_rsp_req
  ))
  else $error("cghn_tracker: unknown response payload");

  assert property (@(posedge clk) disable iff (!rst_n) sf_trk_backinv_valid |-> !$isunknown(
      sf_trk_backinv
  ))
  else $error("cghn_tracker: unknown back-invalidation");

  assert property (@(posedge clk) disable iff (!rst_n) sf_trk_scrub_valid |-> !$isunknown(
      sf_trk_scrub
  ))
  else $error("cghn_tracker: unknown scrub spawn");

  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(trk_sf_op_valid))
  else $error("cghn_tracker: unknown op valid");

  assert property (@(posedge clk) disable iff (!rst_n)
      trk_sf_op_valid |-> sf_trk_bank_ready[set_bank(
      line_set(trk_sf_op.line)
  )])
  else $error("cghn_tracker: op into a bank that is not ready");

  assert property (@(posedge clk) disable iff (!rst_n)
      trk_sf_op_valid && (trk_sf_op.kind == OP_UPDATE)
      |-> (entry_line[trk_sf_op.trk_idx] == trk_sf_op.line))
  else $error("cghn_tracker: update op tag differs from its entry");

  // Replay queue beats new requests
  assert property (@(posedge clk) disable iff (!rst_n) replay_valid && sf_trk_bank_ready[set_bank(
      line_set(replay_line)
  )] && !update_selected |-> !admit_new_valid && admit_replay_valid)
  else $error("cghn_tracker: new request admitted ahead of the replay queue");

  // The hazard CAM takes the replay head whenever one is queued.
  assert property (@(posedge clk) disable iff (!rst_n) replay_valid |-> !admit_new_valid)
  else $error("cghn_tracker: new request admitted while a replay is queued");

  // The entry for a new request is chosen a cycle ahead.
  assert property (@(posedge clk) disable iff (!rst_n)
      admit_new_valid |-> (admit_new_idx < trk_t'(REQ_DEPTH))
      && (entry_phase[admit_new_idx] == PH_FREE))
  else $error("cghn_tracker: new request into an entry that is not free");

  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(trk_ing_req_ready))
  else $error("cghn_tracker: more than one admission");

  assert property (@(posedge clk) disable iff (!rst_n)
      (trk_ing_req_ready & ~ing_trk_req_valid) == '0)
  else $error("cghn_tracker: pop of an empty request FIFO");

  // Admission register
  logic stage_active;

  assign stage_active = (stage_grant & fen_all_active) != '0;

  assert property (@(posedge clk) disable iff (!rst_n) stage_valid |-> $onehot(stage_grant))
  else $error("cghn_tracker: admission register without exactly one cluster");

  assert property (@(posedge clk) disable iff (!rst_n)
      admit_new_valid |-> stage_valid && stage_active)
  else $error("cghn_tracker: new request admitted without a request of an active cluster");

  assert property (@(posedge clk) disable iff (!rst_n)
      (trk_ing_req_ready != '0) |-> !stage_valid || !stage_active || admit_new_valid)
  else $error("cghn_tracker: admission register overwritten");

  assert property (@(posedge clk) disable iff (!rst_n)
      stage_valid && stage_active && !admit_new_valid
      |=> stage_valid && $stable(
      stage_grant
  ) && $stable(
      stage_req
  ))
  else $error("cghn_tracker: request in the admission register dropped or changed");

  assert property (@(posedge clk) disable iff (!rst_n)
      stage_valid && !stage_active && (trk_ing_req_ready == '0) |=> !stage_valid)
  else $error("cghn_tracker: request of an inactive cluster kept");

  // ==========================================================================
  // Internal entries
  // ==========================================================================

  assert property (@(posedge clk) disable iff (!rst_n)
      trk_sf_int_valid |-> (trk_sf_int_idx >= trk_t'(REQ_DEPTH))
      && (entry_phase[trk_sf_int_idx] == PH_FREE))
  else $error("cghn_tracker: offered internal entry is not free");

  assert property (@(posedge clk) disable iff (!rst_n)
      sf_trk_backinv_valid |-> (sf_trk_backinv.trk_idx >= trk_t'(REQ_DEPTH))
      && (entry_phase[sf_trk_backinv.trk_idx] == PH_FREE))
  else $error("cghn_tracker: back-invalidation into a live entry");

  assert property (@(posedge clk) disable iff (!rst_n)
      sf_trk_scrub_valid |-> (sf_trk_scrub.trk_idx >= trk_t'(REQ_DEPTH))
      && (entry_phase[sf_trk_scrub.trk_idx] == PH_FREE))
  else $error("cghn_tracker: scrub into a live entry");

  assert property (@(posedge clk) disable iff (!rst_n)
      !(sf_trk_backinv_valid && sf_trk_scrub_valid))
  else $error("cghn_tracker: two spawns in one cycle");

  // ==========================================================================
  // Hazards and retirement
  // ==========================================================================

  assert property (@(posedge clk) disable iff (!rst_n) !same_line_live)
  else $error("cghn_tracker: two running requests on one line");

  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(retire_grant))
  else $error("cghn_tracker: more than one retirement");

  assert property (@(posedge clk) disable iff (!rst_n) retire_valid == (retire_grant != '0))
  else $error("cghn_tracker: retire cycle without exactly its entry");

  // The entry of the retire cycle is still intact for the broadcast.
  assert property (@(posedge clk) disable iff (!rst_n) (retire_grant & ~live) == '0)
  else $error("cghn_tracker: retire cycle of a free entry");

  assert property (@(posedge clk) disable iff (!rst_n) (retire_grant & ~entry_retire) == '0)
  else $error("cghn_tracker: retire cycle of an entry that is not finished");

  assert property (@(posedge clk) disable iff (!rst_n) (entry_retire & ~live) == '0)
  else $error("cghn_tracker: retirement of a free entry");

  // ==========================================================================
  // Output handshakes
  // ==========================================================================

  assert property (@(posedge clk) disable iff (!rst_n)
      trk_rsp_req_valid |-> rsp_trk_req_ready[trk_rsp_req.cluster])
  else $error("cghn_tracker: response to a cluster that is not ready");

  assert property (@(posedge clk) disable iff (!rst_n)
      trk_snp_req_valid && !snp_trk_req_ready |=> trk_snp_req_valid && $stable(
      trk_snp_req
  ))
  else $error("cghn_tracker: snoop request dropped or changed");

  assert property (@(posedge clk) disable iff (!rst_n)
      trk_mem_rd_valid && !mem_trk_rd_ready |=> trk_mem_rd_valid && $stable(
      trk_mem_rd
  ))
  else $error("cghn_tracker: memory read dropped or changed");

  assert property (@(posedge clk) disable iff (!rst_n)
      trk_mem_wr_valid && !mem_trk_wr_ready |=> trk_mem_wr_valid && $stable(
      trk_mem_wr
  ))
  else $error("cghn_tracker: memory write dropped or changed");

  assert property (@(posedge clk) disable iff (!rst_n)
      trk_mem_flush_valid && !mem_trk_flush_ready
      |=> trk_mem_flush_valid && $stable(
      trk_mem_flush
  ))
  else $error("cghn_tracker: flush dropped or changed");

  assert property (@(posedge clk) disable iff (!rst_n)
      trk_fen_synd_valid && !fen_trk_synd_ready |=> trk_fen_synd_valid && $stable(
      trk_fen_synd
  ))
  else $error("cghn_tracker: syndrome dropped or changed");

endmodule
