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

  localparam int unsigned RETIRE_W = $clog2(TRK_DEPTH + 1);

  // One entry retires a cycle by a round-robin pick, so an entry that may
  // retire waits at most TRK_DEPTH - 1 cycles.
  localparam int unsigned RETIRE_BOUND = TRK_DEPTH - 1;

  typedef logic [WB_DEPTH-1:0] slot_vec_t;

  // Handshakes
  logic                     admit_fire;
  trk_vec_t                 admit_vec;
  logic                     res_request;
  trk_t                     res_entry;
  logic                     walk_alloc;
  trk_vec_t                 rdone_vec;
  trk_vec_t                 bdone_vec;
  trk_vec_t                 admit_older;

  // Requests in admission order
  trk_vec_t                 pending_q;
  trk_vec_t                 write_q;
  id_t                      id_q         [TRK_DEPTH];
  trk_vec_t                 older_q      [TRK_DEPTH];

  // Locks
  trk_vec_t                 live_q;
  trk_vec_t                 lock_q;
  set_t                     set_q        [TRK_DEPTH];
  way_t                     way_q        [TRK_DEPTH];
  slot_vec_t                walk_q;
  set_t                     walk_set_q   [ WB_DEPTH];
  way_t                     walk_way_q   [ WB_DEPTH];
  way_vec_t                 lock_expect;

  // Retirement
  logic      [RETIRE_W-1:0] retire_wait_q[TRK_DEPTH];

  assign admit_fire = ing_trk_adm_valid && trk_ing_adm_ready;
  assign admit_vec = admit_fire ? trk_vec_t'(1) << trk_ing_adm_entry : '0;
  assign res_request = tag_res_valid_s3 && (tag_res_entry < ent_t'(TRK_DEPTH))
      && (tag_res_kind inside {OP_READ, OP_WRITE_FULL, OP_WRITE_PART});
  assign res_entry = trk_t'(tag_res_entry);
  assign walk_alloc = tag_res_valid_s3 && (tag_res_kind == OP_WALK) && tag_res_victim_wb;
  assign rdone_vec = rsp_trk_rdone_valid ? trk_vec_t'(1) << rsp_trk_rdone_entry : '0;
  assign bdone_vec = rsp_trk_bdone_valid ? trk_vec_t'(1) << rsp_trk_bdone_entry : '0;

  // Older requests of the same ID and direction still without a response
  for (genvar e = 0; e < TRK_DEPTH; e++) begin : g_admit_older
    assign admit_older[e] = pending_q[e] && (write_q[e] == ing_trk_adm_req.write)
        && (id_q[e] == ing_trk_adm_req.id)
        && !(ing_trk_adm_req.write ? bdone_vec[e] : rdone_vec[e]);
  end

  // Ways that the live locks of the queried set cover
  always_comb begin
    lock_expect = '0;
    for (int e = 0; e < TRK_DEPTH; e++) begin
      if (live_q[e] && lock_q[e] && (set_q[e] == tag_trk_lock_set)) begin
        lock_expect[way_q[e]] = 1'b1;
      end
    end
    for (int s = 0; s < WB_DEPTH; s++) begin
      if (walk_q[s] && (walk_set_q[s] == tag_trk_lock_set)) begin
        lock_expect[walk_way_q[s]] = 1'b1;
      end
    end
  end

  // ==========================================================================
  // Requests in admission order
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= '0;
    end else begin
      pending_q <= (pending_q & ~rdone_vec & ~bdone_vec) | admit_vec;
    end
  end

  for (genvar e = 0; e < TRK_DEPTH; e++) begin : g_order
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        older_q[e] <= '0;
      end else if (admit_vec[e]) begin
        older_q[e] <= admit_older;
      end else begin
        older_q[e] <= older_q[e] & ~(write_q[e] ? bdone_vec : rdone_vec);
      end
    end

    always_ff @(posedge clk) begin
      if (admit_vec[e]) begin
        write_q[e] <= ing_trk_adm_req.write;
        id_q[e]    <= ing_trk_adm_req.id;
        set_q[e]   <= addr_set(ing_trk_adm_req.addr);
      end
    end
  end

  // ==========================================================================
  // Locks
  // ==========================================================================

  // A lock runs from the result of a hit or an allocation to retirement.
  for (genvar e = 0; e < TRK_DEPTH; e++) begin : g_lock
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        live_q[e] <= 1'b0;
        lock_q[e] <= 1'b0;
        way_q[e]  <= '0;
      end else if (admit_vec[e] || retire_grant[e]) begin
        live_q[e] <= admit_vec[e];
        lock_q[e] <= 1'b0;
      end else if (res_request && (res_entry == trk_t'(e))) begin
        lock_q[e] <= tag_res_hit || tag_res_alloc;
        way_q[e]  <= tag_res_way;
      end
    end
  end

  // A walk write-back holds its way until its slot is filled.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_q <= '0;
    end else begin
      for (int s = 0; s < WB_DEPTH; s++) begin
        if (walk_alloc && (tag_res_wb_slot == wb_t'(s))) begin
          walk_q[s] <= 1'b1;
        end else if (dat_wb_done_valid && (dat_wb_done_slot == wb_t'(s))) begin
          walk_q[s] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (walk_alloc) begin
      walk_set_q[tag_res_wb_slot] <= tag_res_set;
      walk_way_q[tag_res_wb_slot] <= tag_res_way;
    end
  end

  // ==========================================================================
  // Retirement
  // ==========================================================================

  for (genvar e = 0; e < TRK_DEPTH; e++) begin : g_retire
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        retire_wait_q[e] <= '0;
      end else if (!retire_want[e] || retire_grant[e]) begin
        retire_wait_q[e] <= '0;
      end else if (retire_wait_q[e] <= RETIRE_W'(RETIRE_BOUND)) begin
        retire_wait_q[e] <= retire_wait_q[e] + 1'b1;
      end
    end
  end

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
