// ============================================================================
// cghn_slc_tag.sv : tag pipeline, issue to tag write
// ============================================================================

module cghn_slc_tag
  import cghn_slc_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      trk_tag_op_valid,
    input  tag_op_t                   trk_tag_op,
    output logic                      tag_trk_op_ready,
    input  logic                      mnt_tag_op_valid,
    input  tag_op_t                   mnt_tag_op,
    output logic                      tag_mnt_op_ready,
    input  logic                      mnt_tag_op_pending,
    input  logic     [     BANKS-1:0] dat_tag_bank_room,
    output logic     [     BANKS-1:0] tag_bank_free,
    output logic                      tag_trk_lock_valid,
    output set_t                      tag_trk_lock_set,
    input  way_vec_t                  trk_tag_lock_ways,
    output logic                      tag_res_valid_s3,
    output tag_res_t                  tag_res_s3,
    input  logic                      trk_tag_walk_free,
    input  logic                      mem_tag_wb_free_valid,
    input  wb_t                       mem_tag_wb_free_slot,
    input  logic                      mem_tag_owt_free,
    input  logic                      reg_tag_enable,
    input  logic     [PARTITIONS-1:0] reg_tag_part_enable,
    input  logic     [PARTITIONS-1:0] reg_tag_part_ralloc,
    input  logic     [PARTITIONS-1:0] reg_tag_part_walloc,
    input  way_vec_t                  reg_tag_part_ways    [PARTITIONS],
    input  occ_t                      reg_tag_part_limit   [PARTITIONS],
    output occ_t                      tag_reg_part_occ     [PARTITIONS],
    output cnt_t                      tag_reg_part_hits    [PARTITIONS],
    output cnt_t                      tag_reg_part_misses  [PARTITIONS],
    input  logic     [PARTITIONS-1:0] reg_tag_hits_clear,
    input  logic     [PARTITIONS-1:0] reg_tag_misses_clear
);

  typedef struct packed {
    logic wb;
    logic owt;
    logic walk;
  } credit_vec_t;

  // Credits an op reserves at issue. A clean walk step may find a dirty way,
  // so it reserves all three whatever the set holds.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic credit_vec_t op_credits(tag_op_t op);
    credit_vec_t need;
    logic        walk_writes_back;
    walk_writes_back = op.kind == OP_WALK && (op.walk == WALK_CLEAN || op.walk == WALK_CLEAN_INVAL);
    need.wb = op.kind == OP_READ || op.kind == OP_WRITE_FULL || walk_writes_back;
    need.owt = need.wb || op.kind == OP_WRITE_PART;
    need.walk = walk_writes_back;
    return need;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // Pipeline registers
  // ==========================================================================

  logic                    valid_s1;
  tag_op_t                 op_s1;
  credit_vec_t             need_s1;

  logic                    valid_s2;
  tag_op_t                 op_s2;
  credit_vec_t             need_s2;
  pidx_t                   part_s2;
  logic                    in_range_s2;
  logic                    alloc_allowed_s2;
  way_vec_t                part_ways_s2;
  way_vec_t                locked_s2;
  logic                    bypass_s2;
  logic                    at_limit_s2;

  logic                    valid_s3;
  tag_res_t                res_s3;
  tag_set_t                new_set_s3;
  way_vec_t                hold_ways_s3;
  credit_vec_t             unused_s3;

  // ==========================================================================
  // Issue (s0)
  // ==========================================================================

  logic        [BANKS-1:0] bank_busy_s0;
  credit_vec_t             credit_ok_s0;
  credit_vec_t             trk_need_s0;
  credit_vec_t             mnt_need_s0;
  logic                    trk_fits_s0;
  logic                    mnt_fits_s0;
  logic                    mnt_credit_wait_s0;
  logic        [      1:0] issue_gnt_s0;
  logic                    issue_from_mnt_s0;
  logic                    issue_valid_s0;
  tag_op_t                 issue_op_s0;
  credit_vec_t             issue_need_s0;

  // The op now in s2 writes its bank next cycle, when an op issued now reads.
  assign bank_busy_s0 = valid_s2 ? BANKS'(1) << set_bank(op_s2.set) : '0;
  assign tag_bank_free = dat_tag_bank_room & ~bank_busy_s0;

  assign trk_need_s0 = op_credits(trk_tag_op);
  assign mnt_need_s0 = op_credits(mnt_tag_op);
  // A walk op that waits for credits takes them ahead of request ops, which
  // could otherwise take every credit that comes back under a write flood.
  assign mnt_credit_wait_s0 = mnt_tag_op_pending && (mnt_need_s0 & ~credit_ok_s0) != '0;
  assign trk_fits_s0 = trk_tag_op_valid && tag_bank_free[set_bank(
      trk_tag_op.set
  )] && (trk_need_s0 & ~credit_ok_s0) == '0 && !(mnt_credit_wait_s0 && trk_need_s0 != '0);
  assign mnt_fits_s0 = mnt_tag_op_valid && tag_bank_free[set_bank(
      mnt_tag_op.set
  )] && (mnt_need_s0 & ~credit_ok_s0) == '0;

  // Tracker and maintenance take turns when both fit
  cghn_rr_arb #(
      .N(2)
  ) u_issue_arb (
      .clk          (clk),
      .rst_n        (rst_n),
      .arb_req      ({mnt_fits_s0, trk_fits_s0}),
      .arb_advance  (1'b1),
      .arb_gnt      (issue_gnt_s0),
      .arb_gnt_index(issue_from_mnt_s0)
  );

  assign tag_trk_op_ready = issue_gnt_s0[0];
  assign tag_mnt_op_ready = issue_gnt_s0[1];
  assign issue_valid_s0   = issue_gnt_s0 != '0;
  assign issue_op_s0      = issue_from_mnt_s0 ? mnt_tag_op : trk_tag_op;
  assign issue_need_s0    = issue_from_mnt_s0 ? mnt_need_s0 : trk_need_s0;

  // ==========================================================================
  // Credits
  // ==========================================================================

  logic                              take_slot_s2;
  wb_t                               wb_slot_s2;
  logic [              WB_DEPTH-1:0] credit_free_slots;
  logic [  $clog2(WB_DEPTH + 1)-1:0] credit_wb_count;
  logic [ $clog2(OWT_DEPTH + 1)-1:0] credit_owt_count;
  logic [$clog2(WALK_DEPTH + 1)-1:0] credit_walk_count;
  // A slot is taken only by an op that holds a reservation, so one is free.
  /* verilator lint_off UNUSEDSIGNAL */
  (* unused *)logic                              slot_found;
  (* unused *)logic [              WB_DEPTH-1:0] slot_onehot;
  /* verilator lint_on UNUSEDSIGNAL */

  cghn_slc_tag_credit u_credit (
      .clk                  (clk),
      .rst_n                (rst_n),
      .credit_take_wb_s0    (issue_valid_s0 && issue_need_s0.wb),
      .credit_take_owt_s0   (issue_valid_s0 && issue_need_s0.owt),
      .credit_take_walk_s0  (issue_valid_s0 && issue_need_s0.walk),
      .credit_slot_take_s2  (take_slot_s2),
      .credit_slot_s2       (wb_slot_s2),
      .credit_return_wb_s3  (unused_s3.wb),
      .credit_return_owt_s3 (unused_s3.owt),
      .credit_return_walk_s3(unused_s3.walk),
      .mem_tag_wb_free_valid(mem_tag_wb_free_valid),
      .mem_tag_wb_free_slot (mem_tag_wb_free_slot),
      .mem_tag_owt_free     (mem_tag_owt_free),
      .trk_tag_walk_free    (trk_tag_walk_free),
      .credit_free_slots    (credit_free_slots),
      .credit_wb_count      (credit_wb_count),
      .credit_owt_count     (credit_owt_count),
      .credit_walk_count    (credit_walk_count)
  );

  // Credits that come back this cycle count from the next one
  assign credit_ok_s0.wb   = credit_wb_count != '0;
  assign credit_ok_s0.owt  = credit_owt_count != '0;
  assign credit_ok_s0.walk = credit_walk_count != '0;

  // Lowest free slot, ready at the start of the decide cycle
  cghn_first_one #(
      .N(WB_DEPTH)
  ) u_slot (
      .first_vector(credit_free_slots),
      .first_found (slot_found),
      .first_onehot(slot_onehot),
      .first_index (wb_slot_s2)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
    end else begin
      valid_s1 <= issue_valid_s0;
    end
  end

  always_ff @(posedge clk) begin
    if (issue_valid_s0) begin
      op_s1   <= issue_op_s0;
      need_s1 <= issue_need_s0;
    end
  end

  // ==========================================================================
  // Read, locks and partition row (s1)
  // ==========================================================================

  logic     [BANKS-1:0] bank_read_s1;
  logic     [BANKS-1:0] bank_write_s3;
  pidx_t                part_s1;
  logic                 in_range_s1;
  logic                 alloc_allowed_s1;
  logic                 bypass_s1;
  logic                 at_limit_s1;
  tag_set_t             bank_set_s2      [BANKS];

  assign bank_read_s1  = valid_s1 ? BANKS'(1) << set_bank(op_s1.set) : '0;
  assign bank_write_s3 = valid_s3 ? BANKS'(1) << set_bank(res_s3.set) : '0;

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    cghn_slc_tag_bank u_bank (
        .clk              (clk),
        .rst_n            (rst_n),
        .bank_read_s1     (bank_read_s1[b]),
        .bank_read_row_s1 (set_row(op_s1.set)),
        .bank_write_s3    (bank_write_s3[b]),
        .bank_write_row_s3(set_row(res_s3.set)),
        .bank_write_set_s3(new_set_s3),
        .bank_read_set_s2 (bank_set_s2[b])
    );
  end

  // Lock request. The tracker takes up a result at the end of s3, and the op
  // in s3 is never on the bank of the op in s1, so only the lock of the op
  // one ahead is added later, in s2.
  assign tag_trk_lock_valid = valid_s1;
  assign tag_trk_lock_set = op_s1.set;

  // The op now in s2 will be in s3, not yet written, when this one decides.
  assign bypass_s1 = valid_s2 && op_s2.set == op_s1.set;

  // Partition row. Whether the partition is at its limit is looked ahead
  // past the change that the op in s2 makes, to keep the compare out of the
  // decide.
  assign in_range_s1 = {1'b0, op_s1.user} < (PART_W + 1)'(PARTITIONS);
  assign part_s1 = pidx_t'(op_s1.user);
  assign alloc_allowed_s1 = reg_tag_enable && in_range_s1 && reg_tag_part_enable[part_s1] &&
      op_s1.alloc_hint && ((op_s1.kind == OP_READ && reg_tag_part_ralloc[part_s1]) ||
                           (op_s1.kind == OP_WRITE_FULL && reg_tag_part_walloc[part_s1]));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
    end else begin
      valid_s2 <= valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      op_s2            <= op_s1;
      need_s2          <= need_s1;
      part_s2          <= part_s1;
      in_range_s2      <= in_range_s1;
      alloc_allowed_s2 <= alloc_allowed_s1;
      part_ways_s2     <= reg_tag_part_ways[part_s1];
      locked_s2        <= trk_tag_lock_ways;
      bypass_s2        <= bypass_s1;
      at_limit_s2      <= at_limit_s1;
    end
  end

  // ==========================================================================
  // Decide (s2)
  // ==========================================================================

  tag_set_t set_in_s2;
  way_vec_t locked_in_s2;
  tag_set_t new_set_s2;
  tag_res_t res_s2;
  way_vec_t hold_ways_s2;
  logic     count_hit_s2;
  logic     count_miss_s2;
  logic     take_s2;
  logic     drop_s2;
  pidx_t    drop_part_s2;
  way_vec_t walk_drop_s2;
  pidx_t    way_part_s2   [WAYS];

  // Newer contents and locks of the same set from the op in s3
  assign set_in_s2    = bypass_s2 ? new_set_s3 : bank_set_s2[set_bank(op_s2.set)];
  assign locked_in_s2 = locked_s2 | (bypass_s2 ? hold_ways_s3 : '0);

  cghn_slc_tag_decide u_decide (
      .decide_valid_s2        (valid_s2),
      .decide_op_s2           (op_s2),
      .decide_set_s2          (set_in_s2),
      .decide_locked_s2       (locked_in_s2),
      .decide_alloc_allowed_s2(alloc_allowed_s2),
      .decide_part_ways_s2    (part_ways_s2),
      .decide_at_limit_s2     (at_limit_s2),
      .decide_in_range_s2     (in_range_s2),
      .decide_part_s2         (part_s2),
      .decide_wb_slot_s2      (wb_slot_s2),
      .decide_new_set_s2      (new_set_s2),
      .decide_res_s2          (res_s2),
      .decide_hold_ways_s2    (hold_ways_s2),
      .decide_count_hit_s2    (count_hit_s2),
      .decide_count_miss_s2   (count_miss_s2),
      .decide_take_s2         (take_s2),
      .decide_drop_s2         (drop_s2),
      .decide_drop_part_s2    (drop_part_s2),
      .decide_walk_drop_s2    (walk_drop_s2)
  );

  assign take_slot_s2 = valid_s2 && res_s2.victim_wb;

  for (genvar w = 0; w < WAYS; w++) begin : g_way_part
    assign way_part_s2[w] = set_in_s2[w].part;
  end

  // ==========================================================================
  // Counters
  // ==========================================================================

  cghn_slc_tag_count u_count (
      .clk                 (clk),
      .rst_n               (rst_n),
      .count_hit_s2        (count_hit_s2),
      .count_miss_s2       (count_miss_s2),
      .count_part_s2       (part_s2),
      .count_take_s2       (take_s2),
      .count_drop_s2       (drop_s2),
      .count_drop_part_s2  (drop_part_s2),
      .count_walk_drop_s2  (walk_drop_s2),
      .count_way_part_s2   (way_part_s2),
      .count_look_part_s1  (part_s1),
      .count_look_limit_s1 (reg_tag_part_limit[part_s1]),
      .count_look_full_s1  (at_limit_s1),
      .reg_tag_hits_clear  (reg_tag_hits_clear),
      .reg_tag_misses_clear(reg_tag_misses_clear),
      .tag_reg_part_occ    (tag_reg_part_occ),
      .tag_reg_part_hits   (tag_reg_part_hits),
      .tag_reg_part_misses (tag_reg_part_misses)
  );

  // ==========================================================================
  // Write (s3)
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s3  <= 1'b0;
      unused_s3 <= '0;
    end else begin
      valid_s3       <= valid_s2;
      unused_s3.wb   <= valid_s2 && need_s2.wb && !res_s2.victim_wb;
      unused_s3.owt  <= valid_s2 && need_s2.owt && !(res_s2.victim_wb || res_s2.mem_write);
      unused_s3.walk <= valid_s2 && need_s2.walk && !res_s2.victim_wb;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s2) begin
      res_s3       <= res_s2;
      new_set_s3   <= new_set_s2;
      hold_ways_s3 <= hold_ways_s2;
    end
  end

  assign tag_res_valid_s3 = valid_s3;
  assign tag_res_s3       = res_s3;

endmodule
