// ============================================================================
// cghn_slc_tracker_props.sv : slice tracker order, line and lock properties
// ============================================================================

module cghn_slc_tracker_props
  import cghn_slc_pkg::*;
(
    input logic     clk,
    input logic     rst_n,
    input logic     ing_trk_adm_valid,
    input adm_req_t ing_trk_adm_req,
    input logic     trk_ing_adm_ready,
    input trk_t     trk_ing_adm_entry,
    input logic     trk_tag_op_valid,
    input tag_op_t  trk_tag_op,
    input logic     tag_trk_op_ready,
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
    input logic     dat_trk_read_done_valid,
    input trk_t     dat_trk_read_done_entry,
    input logic     dat_trk_write_done_valid,
    input trk_t     dat_trk_write_done_entry,
    input logic     mem_trk_rdone_valid,
    input trk_t     mem_trk_rdone_entry,
    input logic     mem_trk_bdone_valid,
    input trk_t     mem_trk_bdone_entry,
    input trk_vec_t trk_rsp_rvalid,
    input trk_vec_t trk_rsp_bvalid,
    input logic     rsp_trk_rdone_valid,
    input trk_t     rsp_trk_rdone_entry,
    input logic     rsp_trk_bdone_valid,
    input trk_t     rsp_trk_bdone_entry,
    input trk_vec_t entry_live,
    input trk_vec_t entry_refused,
    input trk_vec_t entry_line_wait,
    input set_t     entry_set               [TRK_DEPTH],
    input tag_t     entry_tag               [TRK_DEPTH],
    input trk_vec_t retire_want,
    input trk_vec_t retire_grant
);

  `include "cghn_slc_tracker_shadow_order.svh"
  `include "cghn_slc_tracker_shadow_lock.svh"
  `include "cghn_slc_tracker_line_view.svh"

  // Only these low bits of an ID, a set and a tag are drawn, as the tracker
  // only compares them for equality
  localparam int unsigned SMALL_ID_W = 1;
  localparam int unsigned SMALL_SET_W = 1;
  localparam int unsigned SMALL_TAG_W = 1;

  logic     first_q;

  // Handshakes
  tag_t     admit_tag;
  logic     op_fire;
  trk_t     op_entry;
  logic     res_fail;

  // Ops in flight
  trk_vec_t issued_q;
  trk_vec_t op_out_q;
  trk_vec_t fail_out_q;

  assign admit_tag = addr_tag(ing_trk_adm_req.addr);
  assign op_fire   = trk_tag_op_valid && tag_trk_op_ready;
  assign op_entry  = trk_t'(trk_tag_op.entry);
  assign res_fail  = tag_res_valid_s3 && (tag_res_kind == OP_FILL_FAIL);

  // ==========================================================================
  // Free choices
  // ==========================================================================

  initial first_q = 1'b1;

  always_ff @(posedge clk) begin
    first_q <= 1'b0;
  end

  // ==========================================================================
  // Environment
  // ==========================================================================

  // The response unit completes only responses on offer. The tag pipeline
  // answers only ops it took, while the entry is live, and hands a walk
  // write-back a free walk entry and a slot of its own. The data array and
  // the memory port finish only requests whose op was sent.
  always_comb begin
    assume (rst_n == !first_q);
    if (rst_n) begin
      assume (ing_trk_adm_req.id[ID_W-1:SMALL_ID_W] == '0);
      assume (admit_set[SET_W-1:SMALL_SET_W] == '0);
      assume (admit_tag[TAG_W-1:SMALL_TAG_W] == '0);
      assume (tag_trk_lock_set[SET_W-1:SMALL_SET_W] == '0);
      assume (tag_res_set[SET_W-1:SMALL_SET_W] == '0);
      assume (!rsp_trk_rdone_valid || trk_rsp_rvalid[rsp_trk_rdone_entry]);
      assume (!rsp_trk_bdone_valid || trk_rsp_bvalid[rsp_trk_bdone_entry]);
      assume (!res_request_any || ((tag_res_entry < ent_t'(TRK_DEPTH)) && op_out_q[res_entry]));
      assume (!res_fail || ((tag_res_entry < ent_t'(TRK_DEPTH)) && fail_out_q[res_entry]));
      assume (!dat_trk_read_done_valid
              || (live_q[dat_trk_read_done_entry] && issued_q[dat_trk_read_done_entry]));
      assume (!dat_trk_write_done_valid
              || (live_q[dat_trk_write_done_entry] && issued_q[dat_trk_write_done_entry]));
      assume (!mem_trk_rdone_valid || (live_q[mem_trk_rdone_entry] && issued_q[mem_trk_rdone_entry]
                                       && !write_q[mem_trk_rdone_entry]));
      assume (!mem_trk_bdone_valid || (live_q[mem_trk_bdone_entry] && issued_q[mem_trk_bdone_entry]
                                       && write_q[mem_trk_bdone_entry]));
      assume (!walk_alloc || (($countones(
          walk_q
      ) < WALK_DEPTH) && !walk_q[tag_res_wb_slot] &&
          !(dat_wb_done_valid && (dat_wb_done_slot == tag_res_wb_slot))));
    end
  end

  // ==========================================================================
  // Ops in flight
  // ==========================================================================

  // An entry has one request op and, after a failed fill, one invalidate.
  for (genvar e = 0; e < TRK_DEPTH; e++) begin : g_op
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        issued_q[e]   <= 1'b0;
        op_out_q[e]   <= 1'b0;
        fail_out_q[e] <= 1'b0;
      end else if (admit_vec[e] || retire_grant[e]) begin
        issued_q[e]   <= 1'b0;
        op_out_q[e]   <= 1'b0;
        fail_out_q[e] <= 1'b0;
      end else begin
        if (op_fire && (op_entry == trk_t'(e))) begin
          issued_q[e]   <= issued_q[e] || (trk_tag_op.kind != OP_FILL_FAIL);
          op_out_q[e]   <= op_out_q[e] || (trk_tag_op.kind != OP_FILL_FAIL);
          fail_out_q[e] <= fail_out_q[e] || (trk_tag_op.kind == OP_FILL_FAIL);
        end
        if (res_request_any && (res_entry == trk_t'(e))) begin
          op_out_q[e] <= 1'b0;
        end
        if (res_fail && (res_entry == trk_t'(e))) begin
          fail_out_q[e] <= 1'b0;
        end
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  // The lock CAM is proved apart, as its cone is the largest.
`ifndef CGHN_FORMAL_LOCKS_ONLY
  always_comb begin
    if (rst_n) begin
      // Responses of one ID and direction in admission order
      for (int e = 0; e < TRK_DEPTH; e++) begin
        assert (!trk_rsp_rvalid[e] || (pending_q[e] && !write_q[e] && (older_q[e] == '0)));
        assert (!trk_rsp_bvalid[e] || (pending_q[e] && write_q[e] && (older_q[e] == '0)));
      end

      // At most one served entry of a line past its wait
      assert (!line_twice);

      // A finished entry retires, and drops its lock, within the bound
      for (int e = 0; e < TRK_DEPTH; e++) begin
        assert (retire_wait_q[e] <= RETIRE_W'(RETIRE_BOUND));
        assert (!retire_grant[e] || live_q[e]);
      end
    end
  end
`endif

`ifndef CGHN_FORMAL_ORDER_ONLY
  always_comb begin
    if (rst_n) begin
      // The lock CAM gives exactly the ways of the locks in force
      assert (!tag_trk_lock_valid || (trk_tag_lock_ways == lock_expect));
    end
  end
`endif

endmodule

bind cghn_slc_tracker cghn_slc_tracker_props u_cghn_slc_tracker_props (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .ing_trk_adm_valid       (ing_trk_adm_valid),
    .ing_trk_adm_req         (ing_trk_adm_req),
    .trk_ing_adm_ready       (trk_ing_adm_ready),
    .trk_ing_adm_entry       (trk_ing_adm_entry),
    .trk_tag_op_valid        (trk_tag_op_valid),
    .trk_tag_op              (trk_tag_op),
    .tag_trk_op_ready        (tag_trk_op_ready),
    .tag_trk_lock_valid      (tag_trk_lock_valid),
    .tag_trk_lock_set        (tag_trk_lock_set),
    .trk_tag_lock_ways       (trk_tag_lock_ways),
    .tag_res_valid_s3        (tag_res_valid_s3),
    .tag_res_kind            (tag_res_s3.kind),
    .tag_res_entry           (tag_res_s3.entry),
    .tag_res_set             (tag_res_s3.set),
    .tag_res_hit             (tag_res_s3.hit),
    .tag_res_alloc           (tag_res_s3.alloc),
    .tag_res_way             (tag_res_s3.way),
    .tag_res_victim_wb       (tag_res_s3.victim_wb),
    .tag_res_wb_slot         (tag_res_s3.wb_slot),
    .dat_wb_done_valid       (dat_wb_done_valid),
    .dat_wb_done_slot        (dat_wb_done_slot),
    .dat_trk_read_done_valid (dat_trk_read_done_valid),
    .dat_trk_read_done_entry (dat_trk_read_done_entry),
    .dat_trk_write_done_valid(dat_trk_write_done_valid),
    .dat_trk_write_done_entry(dat_trk_write_done_entry),
    .mem_trk_rdone_valid     (mem_trk_rdone_valid),
    .mem_trk_rdone_entry     (mem_trk_rdone_entry),
    .mem_trk_bdone_valid     (mem_trk_bdone_valid),
    .mem_trk_bdone_entry     (mem_trk_bdone_entry),
    .trk_rsp_rvalid          (trk_rsp_rvalid),
    .trk_rsp_bvalid          (trk_rsp_bvalid),
    .rsp_trk_rdone_valid     (rsp_trk_rdone_valid),
    .rsp_trk_rdone_entry     (rsp_trk_rdone_entry),
    .rsp_trk_bdone_valid     (rsp_trk_bdone_valid),
    .rsp_trk_bdone_entry     (rsp_trk_bdone_entry),
    .entry_live              (entry_live),
    .entry_refused           (entry_refused),
    .entry_line_wait         (entry_line_wait),
    .entry_set               (entry_set),
    .entry_tag               (entry_tag),
    .retire_want             (retire_want),
    .retire_grant            (retire_grant)
);
