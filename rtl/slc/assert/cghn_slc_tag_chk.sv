// ============================================================================
// cghn_slc_tag_chk.sv : assertions for the tag pipeline
// ============================================================================

// The checker reads only some fields of each op, set and result.
/* verilator lint_off UNUSEDSIGNAL */
module cghn_slc_tag_chk
  import cghn_slc_pkg::*;
(
    input logic                                  clk,
    input logic                                  rst_n,
    input logic                                  trk_tag_op_valid,
    input tag_op_t                               trk_tag_op,
    input logic                                  tag_trk_op_ready,
    input logic                                  mnt_tag_op_valid,
    input tag_op_t                               mnt_tag_op,
    input logic                                  tag_mnt_op_ready,
    input logic                                  mnt_tag_op_pending,
    input logic     [                 BANKS-1:0] tag_bank_free,
    input logic                                  tag_res_valid_s3,
    input occ_t                                  reg_tag_part_limit[PARTITIONS],
    input occ_t                                  tag_reg_part_occ  [PARTITIONS],
    input logic     [              WB_DEPTH-1:0] credit_free_slots,
    input logic     [  $clog2(WB_DEPTH + 1)-1:0] credit_wb_count,
    input logic     [ $clog2(OWT_DEPTH + 1)-1:0] credit_owt_count,
    input logic     [$clog2(WALK_DEPTH + 1)-1:0] credit_walk_count,
    input logic     [                 BANKS-1:0] bank_read_s1,
    input logic     [                 BANKS-1:0] bank_write_s3,
    input logic                                  valid_s1,
    input pidx_t                                 part_s1,
    input logic                                  valid_s2,
    input tag_op_t                               op_s2,
    input tag_set_t                              set_in_s2,
    input way_vec_t                              locked_in_s2,
    input way_vec_t                              part_ways_s2,
    input pidx_t                                 part_s2,
    input logic                                  at_limit_s2,
    input logic                                  take_s2,
    input logic                                  drop_s2,
    input pidx_t                                 drop_part_s2,
    input tag_res_t                              res_s2,
    input tag_set_t                              new_set_s2,
    input logic                                  valid_s3,
    input tag_set_t                              new_set_s3
);

  // The disable iff samples the asynchronous reset, not a flop input.
  /* verilator lint_off SYNCASYNCNET */

  typedef logic [$clog2(WB_DEPTH + 1)-1:0] wb_count_t;
  typedef logic [$clog2(OWT_DEPTH + 1)-1:0] owt_count_t;
  typedef logic [$clog2(WALK_DEPTH + 1)-1:0] walk_count_t;

  logic                       trk_take;
  logic                       mnt_take;
  logic                       trk_fits;
  logic                       mnt_fits;
  logic                       trk_needs;
  logic                       mnt_waits;
  wb_count_t                  free_slot_count;
  way_vec_t                   changed_s2;
  logic                       twice_s3;
  logic      [PARTITIONS-1:0] lowered_q;
  logic      [PARTITIONS-1:0] lower_recent;
  occ_t                       limit_q1        [PARTITIONS];
  occ_t                       limit_q2        [PARTITIONS];
  occ_t                       limit_s2;
  // An op fits when its bank is free and every credit it reserves is left
  function automatic logic op_fits(tag_op_t op, logic [BANKS-1:0] bank_free, wb_count_t wb_count,
                                   owt_count_t owt_count, walk_count_t walk_count);
    logic walk_wb;
    logic need_wb;
    logic need_owt;
    walk_wb  = op.kind == OP_WALK && (op.walk == WALK_CLEAN || op.walk == WALK_CLEAN_INVAL);
    need_wb  = op.kind == OP_READ || op.kind == OP_WRITE_FULL || walk_wb;
    need_owt = need_wb || op.kind == OP_WRITE_PART;
    return bank_free[set_bank(
        op.set
    )] && !(need_wb && wb_count == '0) && !(need_owt && owt_count == '0) &&
        !(walk_wb && walk_count == '0);
  endfunction

  // Two valid ways holding one tag
  function automatic logic set_holds_twice(tag_set_t set);
    logic twice;
    twice = 1'b0;
    for (int a = 0; a < WAYS; a++) begin
      for (int b = a + 1; b < WAYS; b++) begin
        twice = twice | (set[a].valid && set[b].valid && set[a].tag == set[b].tag);
      end
    end
    return twice;
  endfunction

  assign trk_take = trk_tag_op_valid && tag_trk_op_ready;
  assign mnt_take = mnt_tag_op_valid && tag_mnt_op_ready;
  assign trk_fits = op_fits(
      trk_tag_op, tag_bank_free, credit_wb_count, credit_owt_count, credit_walk_count
  );
  assign mnt_fits = op_fits(
      mnt_tag_op, tag_bank_free, credit_wb_count, credit_owt_count, credit_walk_count
  );

  // A walk op waiting for credits keeps request ops that need any from them
  assign trk_needs = trk_tag_op.kind inside {OP_READ, OP_WRITE_FULL, OP_WRITE_PART};
  assign mnt_waits = mnt_tag_op_pending && !op_fits(
      mnt_tag_op, '1, credit_wb_count, credit_owt_count, credit_walk_count
  );
  assign twice_s3 = set_holds_twice(new_set_s3);

  always_comb begin
    free_slot_count = '0;
    for (int s = 0; s < WB_DEPTH; s++) begin
      free_slot_count = free_slot_count + wb_count_t'(credit_free_slots[s]);
    end
  end

  for (genvar w = 0; w < WAYS; w++) begin : g_way
    assign changed_s2[w] = new_set_s2[w] != set_in_s2[w];
  end

  // ==========================================================================
  // Control known
  // ==========================================================================

  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {tag_trk_op_ready, tag_mnt_op_ready, tag_bank_free, tag_res_valid_s3}
  ))
  else $error("cghn_slc_tag: unknown ready, bank free or result valid");

  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {trk_tag_op_valid, mnt_tag_op_valid}
  ))
  else $error("cghn_slc_tag: unknown op valid");

  // ==========================================================================
  // Issue
  // ==========================================================================

  assert property (@(posedge clk) disable iff (!rst_n) !(trk_take && mnt_take))
  else $error("cghn_slc_tag: two ops issued in one cycle");

  assert property (@(posedge clk) disable iff (!rst_n) trk_take |-> trk_fits)
  else $error("cghn_slc_tag: tracker op taken without its bank or credits");

  assert property (@(posedge clk) disable iff (!rst_n) trk_take && trk_needs |-> !mnt_waits)
  else $error("cghn_slc_tag: request op took credits ahead of a waiting walk op");

  assert property (@(posedge clk) disable iff (!rst_n) mnt_take |-> mnt_fits)
  else $error("cghn_slc_tag: maintenance op taken without its bank or credits");

  // Alternation when both fit
  assert property (@(posedge clk) disable iff (!rst_n)
      trk_tag_op_valid && trk_fits && !(trk_needs && mnt_waits) |-> tag_trk_op_ready || mnt_take)
  else $error("cghn_slc_tag: fitting tracker op left idle");

  assert property (@(posedge clk) disable iff (!rst_n)
      trk_tag_op_valid && trk_fits && mnt_tag_op_valid && mnt_fits && tag_trk_op_ready |=>
      !(trk_tag_op_valid && trk_fits && mnt_tag_op_valid && mnt_fits && tag_trk_op_ready))
  else $error("cghn_slc_tag: maintenance passed over twice");

  // A bank is never read and written in one cycle
  assert property (@(posedge clk) disable iff (!rst_n) (bank_read_s1 & bank_write_s3) == '0)
  else $error("cghn_slc_tag: bank read and written in one cycle");

  // ==========================================================================
  // Credits
  // ==========================================================================

  assert property (@(posedge clk) disable iff (!rst_n)
      credit_wb_count <= wb_count_t'(WB_DEPTH) && credit_owt_count <= owt_count_t'(OWT_DEPTH) &&
      credit_walk_count <= walk_count_t'(WALK_DEPTH))
  else $error("cghn_slc_tag: credit count above its maximum");

  // Reservations never outnumber the free slots
  assert property (@(posedge clk) disable iff (!rst_n) credit_wb_count <= free_slot_count)
  else $error("cghn_slc_tag: write-back credits above the free slots");

  assert property (@(posedge clk) disable iff (!rst_n)
      valid_s2 && res_s2.victim_wb |-> credit_free_slots[res_s2.wb_slot])
  else $error("cghn_slc_tag: write-back into a slot that is not free");

  // ==========================================================================
  // Decide
  // ==========================================================================

  assert property (@(posedge clk) disable iff (!rst_n)
      valid_s2 && res_s2.alloc |-> part_ways_s2[res_s2.way])
  else $error("cghn_slc_tag: allocation outside the partition's ways");

  assert property (@(posedge clk) disable iff (!rst_n)
      valid_s2 && res_s2.alloc |-> !locked_in_s2[res_s2.way])
  else $error("cghn_slc_tag: allocation into a locked way");

  assert property (@(posedge clk) disable iff (!rst_n)
      valid_s2 && op_s2.kind == OP_WALK |-> (changed_s2 & locked_in_s2) == '0)
  else $error("cghn_slc_tag: walk step changed a locked way");

  assert property (@(posedge clk) disable iff (!rst_n)
      valid_s2 && op_s2.kind == OP_FILL_FAIL |->
      set_in_s2[op_s2.way].valid && set_in_s2[op_s2.way].tag == op_s2.tag)
  else $error("cghn_slc_tag: failed fill names a way without its tag");

  // An allocation at the limit replaces a line of the same partition  // The look-ahead at s1 equals a compare of the occupancy in s2
  always_ff @(posedge clk) begin
    if (valid_s1) begin
      limit_s2 <= reg_tag_part_limit[part_s1];
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      valid_s2 |-> at_limit_s2 == (tag_reg_part_occ[part_s2] >= limit_s2))
  else $error("cghn_slc_tag: limit look-ahead differs from the occupancy");

  assert property (@(posedge clk) disable iff (!rst_n)
      take_s2 && at_limit_s2 |-> drop_s2 && drop_part_s2 == part_s2)
  else $error("cghn_slc_tag: allocation past the partition limit");

  assert property (@(posedge clk) disable iff (!rst_n) valid_s3 |-> !twice_s3)
  else $error("cghn_slc_tag: one line in two ways of a set");

  assert property (@(posedge clk) disable iff (!rst_n)
      tag_res_valid_s3 == valid_s3 && valid_s3 == $past(
      valid_s2
  ))
  else $error("cghn_slc_tag: result not one cycle after decide");

  // ==========================================================================
  // Occupancy
  // ==========================================================================

  // A limit lowered under the occupancy excuses the excess until the
  // partition is back under it. Ops already past s1 still use the old value.
  for (genvar p = 0; p < PARTITIONS; p++) begin : g_part
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        limit_q1[p]  <= occ_t'(LINES);
        limit_q2[p]  <= occ_t'(LINES);
        lowered_q[p] <= 1'b0;
      end else begin
        limit_q1[p] <= reg_tag_part_limit[p];
        limit_q2[p] <= limit_q1[p];
        lowered_q[p] <= (lowered_q[p] || lower_recent[p]) &&
            tag_reg_part_occ[p] > reg_tag_part_limit[p];
      end
    end

    assign lower_recent[p] = reg_tag_part_limit[p] < limit_q1[p] || limit_q1[p] < limit_q2[p];

    assert property (@(posedge clk) disable iff (!rst_n)
        tag_reg_part_occ[p] > reg_tag_part_limit[p] |-> lowered_q[p] || lower_recent[p])
    else $error("cghn_slc_tag: occupancy above a limit that was not lowered");

    assert property (@(posedge clk) disable iff (!rst_n) tag_reg_part_occ[p] <= occ_t'(LINES))
    else $error("cghn_slc_tag: occupancy above the slice size");
  end

endmodule
/* verilator lint_on UNUSEDSIGNAL */
