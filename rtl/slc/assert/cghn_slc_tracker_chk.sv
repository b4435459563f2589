// ============================================================================
// cghn_slc_tracker_chk.sv : assertions for the slice tracker
// ============================================================================

module cghn_slc_tracker_chk
  import cghn_slc_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    input logic                        ing_trk_adm_valid,
    input logic                        trk_ing_adm_ready,
    input trk_t                        trk_ing_adm_entry,
    input logic                        ing_trk_wdone_valid,
    input trk_t                        ing_trk_wdone_entry,
    input logic       [     BANKS-1:0] tag_bank_free,
    input logic                        trk_tag_op_valid,
    input tag_op_t                     trk_tag_op,
    input logic                        tag_trk_op_ready,
    input logic                        tag_res_valid_s3,
    input op_kind_e                    tag_res_kind,
    input ent_t                        tag_res_entry,
    input set_t                        tag_res_set,
    input way_t                        tag_res_way,
    input logic                        tag_res_alloc,
    input logic                        tag_res_victim_wb,
    input logic                        trk_tag_walk_free,
    input logic                        trk_dat_fill_valid,
    input trk_t                        trk_dat_fill_entry,
    input set_t                        trk_dat_fill_set,
    input way_t                        trk_dat_fill_way,
    input logic                        dat_trk_fill_ready,
    input logic                        dat_trk_read_done_valid,
    input trk_t                        dat_trk_read_done_entry,
    input logic                        dat_trk_write_done_valid,
    input trk_t                        dat_trk_write_done_entry,
    input logic                        mem_trk_rdone_valid,
    input trk_t                        mem_trk_rdone_entry,
    input logic                        mem_trk_bdone_valid,
    input trk_t                        mem_trk_bdone_entry,
    input trk_vec_t                    trk_rsp_rvalid,
    input trk_vec_t                    trk_rsp_bvalid,
    input logic                        rsp_trk_rdone_valid,
    input trk_t                        rsp_trk_rdone_entry,
    input logic                        rsp_trk_bdone_valid,
    input trk_t                        rsp_trk_bdone_entry,
    input logic                        trk_reg_log_valid,
    input log_entry_t                  trk_reg_log_entry,
    input trk_vec_t                    entry_live,
    input trk_vec_t                    entry_refused,
    input trk_vec_t                    entry_write,
    input trk_vec_t                    entry_line_wait,
    input trk_vec_t                    entry_id_wait,
    input trk_t                        entry_line_pred         [ TRK_DEPTH],
    input trk_t                        entry_id_pred           [ TRK_DEPTH],
    input id_t                         entry_id                [ TRK_DEPTH],
    input trk_vec_t                    entry_issued,
    input trk_vec_t                    entry_fail_issued,
    input trk_vec_t                    entry_rsp_sent,
    input trk_vec_t                    entry_lock,
    input set_t                        entry_set               [ TRK_DEPTH],
    input tag_t                        entry_tag               [ TRK_DEPTH],
    input way_t                        entry_way               [ TRK_DEPTH],
    input trk_vec_t                    retire_grant,
    input trk_vec_t                    log_want,
    input logic                        walk_alloc,
    input logic       [WALK_DEPTH-1:0] walk_live,
    input set_t                        walk_set                [WALK_DEPTH],
    input way_t                        walk_way                [WALK_DEPTH]
);

  // The disable iff samples the asynchronous reset, not a flop input.
  /* verilator lint_off SYNCASYNCNET */

  localparam int HOLDERS = TRK_DEPTH + WALK_DEPTH;

  // ==========================================================================
  // Pairwise views
  // ==========================================================================

  `include "cghn_slc_tracker_line_view.svh"

  trk_vec_t line_pred_bad;
  trk_vec_t id_pred_bad;
  logic     lock_twice;
  logic     res_takes_way;
  logic     res_way_held;
  logic     holder_lock   [HOLDERS];
  set_t     holder_set    [HOLDERS];
  way_t     holder_way    [HOLDERS];
  logic     admit_fire;
  trk_vec_t admit_onehot;
  logic     op_fire;
  logic     op_request;
  trk_t     op_entry;
  logic     res_request;
  trk_t     res_entry;

  // A waiter points at a live older entry of its line, or of its ID and
  // direction that has not sent its response.
  always_comb begin
    for (int i = 0; i < TRK_DEPTH; i++) begin
      line_pred_bad[i] = entry_live[i] && entry_line_wait[i] && !(entry_live[entry_line_pred[i]]
          && !entry_refused[entry_line_pred[i]]
          && (entry_set[entry_line_pred[i]] == entry_set[i])
          && (entry_tag[entry_line_pred[i]] == entry_tag[i]));
      id_pred_bad[i] = entry_live[i] && entry_id_wait[i] && !(entry_live[entry_id_pred[i]]
          && !entry_rsp_sent[entry_id_pred[i]] && (entry_id[entry_id_pred[i]] == entry_id[i])
          && (entry_write[entry_id_pred[i]] == entry_write[i]));
    end
  end

  always_comb begin
    for (int i = 0; i < TRK_DEPTH; i++) begin
      holder_lock[i] = entry_live[i] && entry_lock[i];
      holder_set[i]  = entry_set[i];
      holder_way[i]  = entry_way[i];
    end
    for (int w = 0; w < WALK_DEPTH; w++) begin
      holder_lock[TRK_DEPTH+w] = walk_live[w];
      holder_set[TRK_DEPTH+w]  = walk_set[w];
      holder_way[TRK_DEPTH+w]  = walk_way[w];
    end
    // A way may have one request holder and one walk holder at once, because
    // a hit on a way that a walk write-back holds is served as usual.
    lock_twice = 1'b0;
    for (int i = 0; i < HOLDERS; i++) begin
      for (int j = i + 1; j < HOLDERS; j++) begin
        if (holder_lock[i] && holder_lock[j] && (holder_set[i] == holder_set[j])
            && (holder_way[i] == holder_way[j]) && ((i < TRK_DEPTH) == (j < TRK_DEPTH))) begin
          lock_twice = 1'b1;
        end
      end
    end
  end

  // Victim and walk write-back against the locks in force
  assign res_takes_way = tag_res_valid_s3 && (tag_res_alloc
      || (tag_res_kind == OP_WALK && tag_res_victim_wb));

  always_comb begin
    res_way_held = 1'b0;
    for (int i = 0; i < HOLDERS; i++) begin
      if (holder_lock[i] && (holder_set[i] == tag_res_set) && (holder_way[i] == tag_res_way)) begin
        res_way_held = 1'b1;
      end
    end
  end

  assign admit_fire = ing_trk_adm_valid && trk_ing_adm_ready;
  assign admit_onehot = admit_fire ? (trk_vec_t'(1) << trk_ing_adm_entry) : '0;
  assign op_fire = trk_tag_op_valid && tag_trk_op_ready;
  assign op_request = trk_tag_op.kind != OP_FILL_FAIL;
  assign op_entry = trk_t'(trk_tag_op.entry);
  assign res_request  = tag_res_valid_s3
      && (tag_res_kind inside {OP_READ, OP_WRITE_FULL, OP_WRITE_PART});
  assign res_entry = trk_t'(tag_res_entry);

  // ==========================================================================
  // Admission
  // ==========================================================================

  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(trk_ing_adm_ready))
  else $error("cghn_slc_tracker: unknown admission ready");

  assert property (@(posedge clk) disable iff (!rst_n)
      trk_ing_adm_ready |-> !entry_live[trk_ing_adm_entry])
  else $error("cghn_slc_tracker: offered entry is not free");

  // An entry comes alive only through an admission handshake.
  assert property (@(posedge clk) disable iff (!rst_n) (entry_live & ~$past(
      entry_live
  )) == $past(
      admit_onehot
  ))
  else $error("cghn_slc_tracker: entry taken without an admission handshake");

  assert property (@(posedge clk) disable iff (!rst_n)
      ing_trk_wdone_valid
      |-> (entry_live[ing_trk_wdone_entry] && entry_write[ing_trk_wdone_entry])
      || admit_onehot[ing_trk_wdone_entry])
  else $error("cghn_slc_tracker: write data end for an entry that is not a write");

  // ==========================================================================
  // Tag ops and results
  // ==========================================================================

  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(trk_tag_op_valid))
  else $error("cghn_slc_tracker: unknown op valid");

  assert property (@(posedge clk) disable iff (!rst_n) trk_tag_op_valid |-> !$isunknown(trk_tag_op))
  else $error("cghn_slc_tracker: unknown op payload");

  assert property (@(posedge clk) disable iff (!rst_n) trk_tag_op_valid |-> tag_bank_free[set_bank(
      trk_tag_op.set
  )])
  else $error("cghn_slc_tracker: op into a bank that is not free");

  assert property (@(posedge clk) disable iff (!rst_n)
      trk_tag_op_valid |-> entry_live[op_entry] && !entry_refused[op_entry]
      && (trk_tag_op.set == entry_set[op_entry]) && (trk_tag_op.tag == entry_tag[op_entry]))
  else $error("cghn_slc_tracker: op does not match its entry");

  assert property (@(posedge clk) disable iff (!rst_n)
      trk_tag_op_valid && op_request |-> !entry_line_wait[op_entry])
  else $error("cghn_slc_tracker: op of an entry that waits on its line");

  // One request op an entry, and one invalidate after a failed fill
  assert property (@(posedge clk) disable iff (!rst_n)
      op_fire && op_request |-> !entry_issued[op_entry])
  else $error("cghn_slc_tracker: second request op for an entry");

  assert property (@(posedge clk) disable iff (!rst_n)
      op_fire && !op_request |-> !entry_fail_issued[op_entry] && entry_lock[op_entry]
      && (trk_tag_op.way == entry_way[op_entry]))
  else $error("cghn_slc_tracker: failed fill op repeated or without its lock");

  assert property (@(posedge clk) disable iff (!rst_n)
      res_request |-> (tag_res_entry < ent_t'(TRK_DEPTH)) && entry_live[res_entry]
      && entry_issued[res_entry])
  else $error("cghn_slc_tracker: request result for an entry that sent no op");

  assert property (@(posedge clk) disable iff (!rst_n)
      tag_res_valid_s3 && (tag_res_kind == OP_FILL_FAIL)
      |-> (tag_res_entry < ent_t'(TRK_DEPTH)) && entry_live[res_entry]
      && entry_fail_issued[res_entry])
  else $error("cghn_slc_tracker: failed fill result for an entry that sent no such op");

  // ==========================================================================
  // Lines and locks
  // ==========================================================================

  assert property (@(posedge clk) disable iff (!rst_n) !line_twice)
  else $error("cghn_slc_tracker: two entries past admission on one line");

  assert property (@(posedge clk) disable iff (!rst_n) line_pred_bad == '0)
  else $error("cghn_slc_tracker: line waiter behind an entry that is gone");

  assert property (@(posedge clk) disable iff (!rst_n) id_pred_bad == '0)
  else $error("cghn_slc_tracker: ID waiter behind an entry that is gone or done");

  assert property (@(posedge clk) disable iff (!rst_n) !lock_twice)
  else $error("cghn_slc_tracker: one way locked twice by requests or by walks");

  // Every older result has set its lock by the time this one is in s3.
  assert property (@(posedge clk) disable iff (!rst_n) res_takes_way |-> !res_way_held)
  else $error("cghn_slc_tracker: victim or walk write-back of a locked way");

  // ==========================================================================
  // Unit events
  // ==========================================================================

  assert property (@(posedge clk) disable iff (!rst_n)
      dat_trk_read_done_valid |-> entry_live[dat_trk_read_done_entry]
      && entry_issued[dat_trk_read_done_entry])
  else $error("cghn_slc_tracker: read done for an entry without an op");

  assert property (@(posedge clk) disable iff (!rst_n)
      dat_trk_write_done_valid |-> entry_live[dat_trk_write_done_entry]
      && entry_issued[dat_trk_write_done_entry])
  else $error("cghn_slc_tracker: write done for an entry without an op");

  assert property (@(posedge clk) disable iff (!rst_n)
      mem_trk_rdone_valid |-> entry_live[mem_trk_rdone_entry] && !entry_write[mem_trk_rdone_entry]
      && entry_issued[mem_trk_rdone_entry])
  else $error("cghn_slc_tracker: memory read done for an entry that is not a read");

  assert property (@(posedge clk) disable iff (!rst_n)
      mem_trk_bdone_valid |-> entry_live[mem_trk_bdone_entry] && entry_write[mem_trk_bdone_entry]
      && entry_issued[mem_trk_bdone_entry])
  else $error("cghn_slc_tracker: memory B for an entry that is not a write");

  // ==========================================================================
  // Fill requests
  // ==========================================================================

  assert property (@(posedge clk) disable iff (!rst_n)
      trk_dat_fill_valid && !dat_trk_fill_ready |=> trk_dat_fill_valid && $stable(
      trk_dat_fill_entry
  ) && $stable(
      trk_dat_fill_set
  ) && $stable(
      trk_dat_fill_way
  ))
  else $error("cghn_slc_tracker: fill request dropped or changed");

  assert property (@(posedge clk) disable iff (!rst_n)
      trk_dat_fill_valid |-> entry_live[trk_dat_fill_entry] && entry_lock[trk_dat_fill_entry]
      && (trk_dat_fill_set == entry_set[trk_dat_fill_entry])
      && (trk_dat_fill_way == entry_way[trk_dat_fill_entry]))
  else $error("cghn_slc_tracker: fill request without the lock of its way");

  // ==========================================================================
  // Responses and retirement
  // ==========================================================================

  assert property (@(posedge clk) disable iff (!rst_n) (trk_rsp_rvalid & trk_rsp_bvalid) == '0)
  else $error("cghn_slc_tracker: entry offers R and B");

  assert property (@(posedge clk) disable iff (!rst_n)
      ((trk_rsp_rvalid | trk_rsp_bvalid) & entry_id_wait) == '0)
  else $error("cghn_slc_tracker: response offered ahead of an older one of its ID");

  assert property (@(posedge clk) disable iff (!rst_n)
      rsp_trk_rdone_valid |-> trk_rsp_rvalid[rsp_trk_rdone_entry])
  else $error("cghn_slc_tracker: R done for an entry that offers no R");

  assert property (@(posedge clk) disable iff (!rst_n)
      rsp_trk_bdone_valid |-> trk_rsp_bvalid[rsp_trk_bdone_entry])
  else $error("cghn_slc_tracker: B done for an entry that offers no B");

  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(retire_grant))
  else $error("cghn_slc_tracker: more than one retirement");

  assert property (@(posedge clk) disable iff (!rst_n)
      (retire_grant & ~(entry_live & entry_rsp_sent)) == '0)
  else $error("cghn_slc_tracker: retirement before the response was sent");

  assert property (@(posedge clk) disable iff (!rst_n) (retire_grant & log_want) == '0)
  else $error("cghn_slc_tracker: retirement with a log entry still to send");

  assert property (@(posedge clk) disable iff (!rst_n) trk_reg_log_valid |-> !$isunknown(
      trk_reg_log_entry
  ) && (trk_reg_log_entry.cause inside {CAUSE_READ, CAUSE_WRITE}))
  else $error("cghn_slc_tracker: bad log entry");

  // ==========================================================================
  // Walk entries
  // ==========================================================================

  assert property (@(posedge clk) disable iff (!rst_n) walk_alloc |-> walk_live != '1)
  else $error("cghn_slc_tracker: walk write-back without a free walk entry");

  assert property (@(posedge clk) disable iff (!rst_n) trk_tag_walk_free |-> $past(walk_live) != '0)
  else $error("cghn_slc_tracker: walk credit returned without a walk entry");

endmodule
