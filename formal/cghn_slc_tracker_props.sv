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
    input tag_res_t tag_res_s3,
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

  localparam int unsigned RETIRE_W = $clog2(TRK_DEPTH + 1);

  // One entry retires a cycle by a round-robin pick, so an entry that may
  // retire waits at most TRK_DEPTH - 1 cycles.
  localparam int unsigned RETIRE_BOUND = TRK_DEPTH - 1;

  // Only these low bits of an ID, a set and a tag are drawn, as the tracker
  // only compares them for equality
  localparam int unsigned SMALL_ID_W = 1;
  localparam int unsigned SMALL_SET_W = 1;
  localparam int unsigned SMALL_TAG_W = 1;

  typedef logic [WB_DEPTH-1:0] slot_vec_t;

  logic                     first_q;

  // Handshakes
  logic                     admit_fire;
  trk_vec_t                 admit_vec;
  set_t                     admit_set;
  tag_t                     admit_tag;
  logic                     op_fire;
  trk_t                     op_entry;
  logic                     res_request;
  logic                     res_fail;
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

  // Ops in flight and locks
  trk_vec_t                 live_q;
  trk_vec_t                 issued_q;
  trk_vec_t                 op_out_q;
  trk_vec_t                 fail_out_q;
  trk_vec_t                 lock_q;
  set_t                     set_q        [TRK_DEPTH];
  way_t                     way_q        [TRK_DEPTH];
  slot_vec_t                walk_q;
  set_t                     walk_set_q   [ WB_DEPTH];
  way_t                     walk_way_q   [ WB_DEPTH];
  way_vec_t                 lock_expect;

  // Retirement
  logic      [RETIRE_W-1:0] retire_wait_q[TRK_DEPTH];
  logic                     line_twice;

  assign admit_fire = ing_trk_adm_valid && trk_ing_adm_ready;
  assign admit_vec = admit_fire ? trk_vec_t'(1) << trk_ing_adm_entry : '0;
  assign admit_set = addr_set(ing_trk_adm_req.addr);
  assign admit_tag = addr_tag(ing_trk_adm_req.addr);
  assign op_fire = trk_tag_op_valid && tag_trk_op_ready;
  assign op_entry = trk_t'(trk_tag_op.entry);
  assign res_request = tag_res_valid_s3
      && (tag_res_s3.kind inside {OP_READ, OP_WRITE_FULL, OP_WRITE_PART});
  assign res_fail = tag_res_valid_s3 && (tag_res_s3.kind == OP_FILL_FAIL);
  assign res_entry = trk_t'(tag_res_s3.entry);
  assign walk_alloc = tag_res_valid_s3 && (tag_res_s3.kind == OP_WALK) && tag_res_s3.victim_wb;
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

  always_comb begin
    line_twice = 1'b0;
    for (int i = 0; i < TRK_DEPTH; i++) begin
      for (int j = i + 1; j < TRK_DEPTH; j++) begin
        if (entry_live[i] && entry_live[j] && !entry_refused[i] && !entry_refused[j]
            && !entry_line_wait[i] && !entry_line_wait[j]
            && (entry_set[i] == entry_set[j]) && (entry_tag[i] == entry_tag[j])) begin
          line_twice = 1'b1;
        end
      end
    end
  end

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
      assume (tag_res_s3.set[SET_W-1:SMALL_SET_W] == '0);
      assume (!rsp_trk_rdone_valid || trk_rsp_rvalid[rsp_trk_rdone_entry]);
      assume (!rsp_trk_bdone_valid || trk_rsp_bvalid[rsp_trk_bdone_entry]);
      assume (!res_request || ((tag_res_s3.entry < ent_t'(TRK_DEPTH)) && op_out_q[res_entry]));
      assume (!res_fail || ((tag_res_s3.entry < ent_t'(TRK_DEPTH)) && fail_out_q[res_entry]));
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
      ) < WALK_DEPTH) && !walk_q[tag_res_s3.wb_slot] &&
          !(dat_wb_done_valid && (dat_wb_done_slot == tag_res_s3.wb_slot))));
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
        set_q[e]   <= admit_set;
      end
    end
  end

  // ==========================================================================
  // Ops in flight and locks
  // ==========================================================================

  // A lock runs from the result of a hit or an allocation to retirement.
  for (genvar e = 0; e < TRK_DEPTH; e++) begin : g_lock
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        live_q[e]     <= 1'b0;
        issued_q[e]   <= 1'b0;
        op_out_q[e]   <= 1'b0;
        fail_out_q[e] <= 1'b0;
        lock_q[e]     <= 1'b0;
        way_q[e]      <= '0;
      end else if (admit_vec[e] || retire_grant[e]) begin
        live_q[e]     <= admit_vec[e];
        issued_q[e]   <= 1'b0;
        op_out_q[e]   <= 1'b0;
        fail_out_q[e] <= 1'b0;
        lock_q[e]     <= 1'b0;
      end else begin
        if (op_fire && (op_entry == trk_t'(e))) begin
          issued_q[e]   <= issued_q[e] || (trk_tag_op.kind != OP_FILL_FAIL);
          op_out_q[e]   <= op_out_q[e] || (trk_tag_op.kind != OP_FILL_FAIL);
          fail_out_q[e] <= fail_out_q[e] || (trk_tag_op.kind == OP_FILL_FAIL);
        end
        if (res_request && (res_entry == trk_t'(e))) begin
          op_out_q[e] <= 1'b0;
          lock_q[e]   <= tag_res_s3.hit || tag_res_s3.alloc;
          way_q[e]    <= tag_res_s3.way;
        end
        if (res_fail && (res_entry == trk_t'(e))) begin
          fail_out_q[e] <= 1'b0;
        end
      end
    end
  end

  // A walk write-back holds its way until its slot is filled.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_q <= '0;
    end else begin
      for (int s = 0; s < WB_DEPTH; s++) begin
        if (walk_alloc && (tag_res_s3.wb_slot == wb_t'(s))) begin
          walk_q[s] <= 1'b1;
        end else if (dat_wb_done_valid && (dat_wb_done_slot == wb_t'(s))) begin
          walk_q[s] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (walk_alloc) begin
      walk_set_q[tag_res_s3.wb_slot] <= tag_res_s3.set;
      walk_way_q[tag_res_s3.wb_slot] <= tag_res_s3.way;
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
    .tag_res_s3              (tag_res_s3),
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
