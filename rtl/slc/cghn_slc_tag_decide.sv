// ============================================================================
// cghn_slc_tag_decide.sv : tag pipeline decide stage
// ============================================================================

module cghn_slc_tag_decide
  import cghn_slc_pkg::*;
(
    input  logic     decide_valid_s2,
    // The partition of a request arrives decoded in decide_part_s2, and the
    // first visit of a set records its ways by the same rule as a later one.
    /* verilator lint_off UNUSEDSIGNAL */
    input  tag_op_t  decide_op_s2,
    /* verilator lint_on UNUSEDSIGNAL */
    input  tag_set_t decide_set_s2,
    input  way_vec_t decide_locked_s2,
    input  logic     decide_alloc_allowed_s2,
    input  way_vec_t decide_part_ways_s2,
    input  logic     decide_at_limit_s2,
    input  logic     decide_in_range_s2,
    input  pidx_t    decide_part_s2,
    input  wb_t      decide_wb_slot_s2,
    output tag_set_t decide_new_set_s2,
    output tag_res_t decide_res_s2,
    output way_vec_t decide_hold_ways_s2,
    output logic     decide_count_hit_s2,
    output logic     decide_count_miss_s2,
    output logic     decide_take_s2,
    output logic     decide_drop_s2,
    output pidx_t    decide_drop_part_s2,
    output way_vec_t decide_walk_drop_s2
);

  // ==========================================================================
  // Op kind and per-way view
  // ==========================================================================

  logic     is_read;
  logic     is_write_full;
  logic     is_write_part;
  logic     is_request;
  logic     is_fill_fail;
  logic     is_walk;

  way_vec_t way_valid;
  way_vec_t way_dirty;
  way_vec_t way_tag_equal;
  way_vec_t way_own;
  way_vec_t way_walk_own;
  way_vec_t way_rrpv_high;
  way_vec_t way_rrpv_low;
  way_vec_t op_way_onehot;

  assign is_read       = decide_op_s2.kind == OP_READ;
  assign is_write_full = decide_op_s2.kind == OP_WRITE_FULL;
  assign is_write_part = decide_op_s2.kind == OP_WRITE_PART;
  assign is_request    = is_read || is_write_full || is_write_part;
  assign is_fill_fail  = decide_op_s2.kind == OP_FILL_FAIL;
  assign is_walk       = decide_op_s2.kind == OP_WALK;

  for (genvar w = 0; w < WAYS; w++) begin : g_way
    assign way_valid[w]     = decide_set_s2[w].valid;
    assign way_dirty[w]     = decide_set_s2[w].dirty;
    assign way_tag_equal[w] = decide_set_s2[w].tag == decide_op_s2.tag;
    assign way_own[w]       = decide_set_s2[w].part == decide_part_s2;
    assign way_walk_own[w]  = decide_set_s2[w].part == decide_op_s2.walk_part;
    assign way_rrpv_high[w] = decide_set_s2[w].rrpv[1];
    assign way_rrpv_low[w]  = decide_set_s2[w].rrpv[0];
  end

  assign op_way_onehot = way_vec_t'(1) << decide_op_s2.way;

  // ==========================================================================
  // Lookup
  // ==========================================================================

  way_vec_t hit_ways;
  logic     hit;
  way_t     hit_way;

  assign hit_ways = way_valid & way_tag_equal;
  assign hit      = hit_ways != '0;

  // A line is held in at most one way, so the index is a plain OR.
  always_comb begin
    hit_way = '0;
    for (int w = 0; w < WAYS; w++) begin
      if (hit_ways[w]) begin
        hit_way = hit_way | way_t'(w);
      end
    end
  end

  // ==========================================================================
  // Victim
  // ==========================================================================

  logic     victim_found;
  way_vec_t victim_onehot;
  way_t     victim_way;
  way_vec_t age_ways;
  rrpv_t    age;
  tag_way_t victim_entry;
  logic     alloc;
  logic     alloc_wb;

  cghn_slc_tag_victim u_victim (
      .victim_allowed  (decide_part_ways_s2 & ~decide_locked_s2),
      .victim_valid    (way_valid),
      .victim_own      (way_own),
      .victim_rrpv_high(way_rrpv_high),
      .victim_rrpv_low (way_rrpv_low),
      .victim_at_limit (decide_at_limit_s2),
      .victim_found    (victim_found),
      .victim_onehot   (victim_onehot),
      .victim_way      (victim_way),
      .victim_age_ways (age_ways),
      .victim_age      (age)
  );

  always_comb begin
    victim_entry = '0;
    for (int w = 0; w < WAYS; w++) begin
      if (victim_onehot[w]) begin
        victim_entry = victim_entry | decide_set_s2[w];
      end
    end
  end

  // The allowed flag is set only for reads and full-line writes.
  assign alloc    = is_request && !hit && decide_alloc_allowed_s2 && victim_found;
  assign alloc_wb = alloc && victim_entry.valid && victim_entry.dirty;

  // ==========================================================================
  // Walk step
  // ==========================================================================

  way_vec_t walk_recorded;
  way_vec_t walk_handled;
  way_vec_t walk_dirty;
  way_vec_t walk_clean;
  logic     walk_dirty_found;
  way_vec_t walk_wb_onehot;
  way_t     walk_wb_way;
  logic     walk_writes_back;
  logic     walk_wb;
  way_vec_t walk_done;
  way_vec_t walk_inval;
  way_vec_t walk_cleaned;
  tag_t     walk_wb_tag;

  // Ways dirtied or filled after the first visit are not in its mask.
  assign walk_recorded = decide_op_s2.way_mask & way_valid &
      (decide_op_s2.walk_all ? '1 : way_walk_own);
  assign walk_handled = walk_recorded & ~decide_locked_s2;
  assign walk_dirty = walk_handled & way_dirty;
  assign walk_clean = walk_handled & ~way_dirty;

  cghn_first_one_prefix #(
      .N(WAYS)
  ) u_walk_pick (
      .first_vector(walk_dirty),
      .first_found (walk_dirty_found),
      .first_onehot(walk_wb_onehot),
      .first_index (walk_wb_way)
  );

  assign walk_writes_back = decide_op_s2.walk == WALK_CLEAN ||
      decide_op_s2.walk == WALK_CLEAN_INVAL;
  assign walk_wb = is_walk && walk_writes_back && walk_dirty_found;

  // One dirty way is written back a visit, the others wait for a revisit.
  always_comb begin
    walk_done    = walk_recorded;
    walk_inval   = '0;
    walk_cleaned = '0;
    case (decide_op_s2.walk)
      WALK_CLEAN: begin
        walk_done    = walk_clean | walk_wb_onehot;
        walk_cleaned = walk_wb_onehot;
      end
      WALK_CLEAN_INVAL: begin
        walk_done  = walk_clean | walk_wb_onehot;
        walk_inval = walk_done;
      end
      WALK_INVAL: begin
        walk_done  = walk_handled;
        walk_inval = walk_handled;
      end
      default: ;
    endcase
  end

  always_comb begin
    walk_wb_tag = '0;
    for (int w = 0; w < WAYS; w++) begin
      if (walk_wb_onehot[w]) begin
        walk_wb_tag = walk_wb_tag | decide_set_s2[w].tag;
      end
    end
  end

  // ==========================================================================
  // New set
  // ==========================================================================

  tag_way_t insert_entry;

  always_comb begin
    insert_entry       = '0;
    insert_entry.valid = 1'b1;
    insert_entry.dirty = is_write_full;
    insert_entry.tag   = decide_op_s2.tag;
    insert_entry.part  = decide_part_s2;
    insert_entry.rrpv  = rrpv_t'(RRPV_INSERT);
  end

  always_comb begin
    decide_new_set_s2 = decide_set_s2;
    case (decide_op_s2.kind)
      OP_READ, OP_WRITE_FULL, OP_WRITE_PART: begin
        for (int w = 0; w < WAYS; w++) begin
          if (hit_ways[w]) begin
            decide_new_set_s2[w].rrpv  = '0;
            decide_new_set_s2[w].dirty = decide_set_s2[w].dirty || !is_read;
          end else if (alloc && victim_onehot[w]) begin
            decide_new_set_s2[w] = insert_entry;
          end else if (alloc && age_ways[w]) begin
            decide_new_set_s2[w].rrpv = decide_set_s2[w].rrpv + age;
          end
        end
      end
      OP_FILL_FAIL: begin
        for (int w = 0; w < WAYS; w++) begin
          if (op_way_onehot[w]) begin
            decide_new_set_s2[w] = '0;
          end
        end
      end
      OP_INIT: begin
        decide_new_set_s2 = '0;
      end
      OP_WALK: begin
        for (int w = 0; w < WAYS; w++) begin
          if (walk_inval[w]) begin
            decide_new_set_s2[w] = '0;
          end else if (walk_cleaned[w]) begin
            decide_new_set_s2[w].dirty = 1'b0;
          end
        end
      end
      default: ;
    endcase
  end

  // ==========================================================================
  // Result
  // ==========================================================================

  always_comb begin
    decide_res_s2         = '0;
    decide_res_s2.kind    = decide_op_s2.kind;
    decide_res_s2.entry   = decide_op_s2.entry;
    decide_res_s2.set     = decide_op_s2.set;
    decide_res_s2.tag     = decide_op_s2.tag;
    decide_res_s2.walk    = decide_op_s2.walk;
    decide_res_s2.wb_slot = decide_wb_slot_s2;
    if (is_request) begin
      decide_res_s2.hit        = hit;
      decide_res_s2.alloc      = alloc;
      decide_res_s2.way        = hit ? hit_way : (alloc ? victim_way : '0);
      decide_res_s2.data_read  = is_read && hit;
      decide_res_s2.data_merge = is_write_part && hit;
      decide_res_s2.data_write = is_write_full && (hit || alloc);
      decide_res_s2.mem_read   = is_read && !hit;
      decide_res_s2.mem_write  = !hit && (is_write_part || (is_write_full && !alloc));
      decide_res_s2.victim_wb  = alloc_wb;
      decide_res_s2.victim_tag = alloc_wb ? victim_entry.tag : '0;
    end else if (is_fill_fail) begin
      decide_res_s2.way = decide_op_s2.way;
    end else if (is_walk) begin
      decide_res_s2.way         = walk_wb ? walk_wb_way : '0;
      decide_res_s2.victim_wb   = walk_wb;
      decide_res_s2.victim_tag  = walk_wb ? walk_wb_tag : '0;
      decide_res_s2.walk_remain = walk_recorded & ~walk_done;
      decide_res_s2.walk_locked = (walk_recorded & decide_locked_s2) != '0;
    end
  end

  // Ways the op in s3 holds for the ops behind it
  always_comb begin
    decide_hold_ways_s2 = '0;
    if (is_request) begin
      decide_hold_ways_s2 = hit ? hit_ways : (alloc ? victim_onehot : '0);
    end else if (walk_wb) begin
      decide_hold_ways_s2 = walk_wb_onehot;
    end
  end

  // ==========================================================================
  // Counters
  // ==========================================================================

  tag_way_t fail_entry;

  always_comb begin
    fail_entry = '0;
    for (int w = 0; w < WAYS; w++) begin
      if (op_way_onehot[w]) begin
        fail_entry = fail_entry | decide_set_s2[w];
      end
    end
  end

  assign decide_count_hit_s2 = decide_valid_s2 && is_request && decide_in_range_s2 && hit;
  assign decide_count_miss_s2 = decide_valid_s2 && is_request && decide_in_range_s2 && !hit;
  assign decide_take_s2 = decide_valid_s2 && alloc;
  assign decide_drop_s2 = decide_valid_s2 &&
      ((alloc && victim_entry.valid) || (is_fill_fail && fail_entry.valid));
  assign decide_drop_part_s2 = is_fill_fail ? fail_entry.part : victim_entry.part;
  assign decide_walk_drop_s2 = (decide_valid_s2 && is_walk) ? walk_inval : '0;

endmodule
