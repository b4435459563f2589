// ============================================================================
// cghn_slc_tracker_shadow_lock.svh : tracker lock and retirement shadow
// ============================================================================

// Included after cghn_slc_tracker_shadow_order.svh, whose handshakes and
// admission records it reads.

  localparam int unsigned RETIRE_W = $clog2(TRK_DEPTH + 1);

  // One entry retires a cycle by a round-robin pick, so an entry that may
  // retire waits at most TRK_DEPTH - 1 cycles.
  localparam int unsigned RETIRE_BOUND = TRK_DEPTH - 1;

  typedef logic [WB_DEPTH-1:0] slot_vec_t;

  // Locks
  trk_vec_t                 live_q;
  trk_vec_t                 lock_q;
  way_t                     way_q        [TRK_DEPTH];
  slot_vec_t                walk_q;
  set_t                     walk_set_q   [ WB_DEPTH];
  way_t                     walk_way_q   [ WB_DEPTH];
  way_vec_t                 lock_expect;

  // Retirement
  logic      [RETIRE_W-1:0] retire_wait_q[TRK_DEPTH];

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
