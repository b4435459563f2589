// ============================================================================
// cghn_slc_tracker_formal_sva.sv : tracker ID order and lock properties
// ============================================================================

module cghn_slc_tracker_formal_sva
  import cghn_slc_pkg::*;
(
    input logic     clk,
    input logic     rst_n,
    input logic     ing_trk_adm_valid,
    // Only the direction, ID and set of a request are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input adm_req_t ing_trk_adm_req,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic     trk_ing_adm_ready,
    input trk_t     trk_ing_adm_entry,
    input logic     tag_trk_lock_valid,
    input set_t     tag_trk_lock_set,
    input way_vec_t trk_tag_lock_ways,
    input logic     tag_res_valid_s3,
    input op_kind_e tag_res_kind,
    input ent_t     tag_res_entry,
    input set_t     tag_res_set,
    input logic     tag_res_hit,
    input logic     tag_res_alloc,
    input way_t     tag_res_way,
    input logic     tag_res_victim_wb,
    input wb_t      tag_res_wb_slot,
    input logic     dat_wb_done_valid,
    input wb_t      dat_wb_done_slot,
    input trk_vec_t trk_rsp_rvalid,
    input trk_vec_t trk_rsp_bvalid,
    input logic     rsp_trk_rdone_valid,
    input trk_t     rsp_trk_rdone_entry,
    input logic     rsp_trk_bdone_valid,
    input trk_t     rsp_trk_bdone_entry,
    input trk_vec_t retire_want,
    input trk_vec_t retire_grant
);

  // The disable iff samples the asynchronous reset, not a flop input.
  /* verilator lint_off SYNCASYNCNET */

  `include "cghn_slc_tracker_shadow_order.svh"
  `include "cghn_slc_tracker_shadow_lock.svh"

  // ==========================================================================
  // Properties
  // ==========================================================================

  for (genvar e = 0; e < TRK_DEPTH; e++) begin : g_check
    assert property (@(posedge clk) disable iff (!rst_n)
      trk_rsp_rvalid[e] |-> pending_q[e] && !write_q[e] && (older_q[e] == '0))
    else $error("cghn_slc_tracker: R of entry %0d offered ahead of an older read of its ID", e);

    assert property (@(posedge clk) disable iff (!rst_n)
      trk_rsp_bvalid[e] |-> pending_q[e] && write_q[e] && (older_q[e] == '0))
    else $error("cghn_slc_tracker: B of entry %0d offered ahead of an older write of its ID", e);

    assert property (@(posedge clk) disable iff (!rst_n) retire_wait_q[e] <= RETIRE_W'(RETIRE_BOUND))
    else $error("cghn_slc_tracker: entry %0d not retired within %0d cycles", e, RETIRE_BOUND);

    assert property (@(posedge clk) disable iff (!rst_n) retire_grant[e] |-> live_q[e])
    else $error("cghn_slc_tracker: entry %0d retired without an admission", e);
  end

  assert property (@(posedge clk) disable iff (!rst_n)
    tag_trk_lock_valid |-> trk_tag_lock_ways == lock_expect)
  else $error("cghn_slc_tracker: lock CAM differs from the locks in force");

endmodule
