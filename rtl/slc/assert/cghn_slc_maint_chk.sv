// ============================================================================
// cghn_slc_maint_chk.sv : assertions for the init and maintenance walks
// ============================================================================

module cghn_slc_maint_chk
  import cghn_slc_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic                   mnt_tag_op_valid,
    // Only the kind, set and walk fields are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input tag_op_t                mnt_tag_op,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                   tag_mnt_op_ready,
    input logic                   mem_mnt_walk_bdone,
    input logic       [BANKS-1:0] tag_bank_free,
    input logic                   tag_res_valid_s3,
    /* verilator lint_off UNUSEDSIGNAL */
    input tag_res_t               tag_res_s3,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                   reg_mnt_cmd_valid,
    input walk_kind_e             reg_mnt_cmd_kind,
    input logic                   mnt_reg_busy,
    input logic                   mnt_reg_done,
    input logic                   mnt_reg_init_done,
    input logic                   mnt_ing_init_done
);

  // The disable iff samples the asynchronous reset, not a flop input.
  /* verilator lint_off SYNCASYNCNET */

  localparam int unsigned COUNT_W = $clog2(SETS + 1);

  logic                      op_fire;
  logic                      init_fire;
  logic                      walk_fire;
  logic                      walk_res;
  logic                      walk_start;
  logic        [COUNT_W-1:0] init_count_q;
  logic        [COUNT_W-1:0] first_count_q;
  logic                      walk_open_q;
  logic                      walk_flight_q;
  int unsigned               walk_writes_q;

  assign op_fire    = mnt_tag_op_valid && tag_mnt_op_ready;
  assign init_fire  = op_fire && (mnt_tag_op.kind == OP_INIT);
  assign walk_fire  = op_fire && (mnt_tag_op.kind == OP_WALK);
  assign walk_res   = tag_res_valid_s3 && (tag_res_s3.kind == OP_WALK);
  assign walk_start = reg_mnt_cmd_valid && (reg_mnt_cmd_kind != WALK_NONE);

  // ==========================================================================
  // Model
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_count_q <= '0;
    end else if (init_fire) begin
      init_count_q <= init_count_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_count_q <= '0;
    end else if (walk_start) begin
      first_count_q <= '0;
    end else if (walk_fire && mnt_tag_op.walk_first) begin
      first_count_q <= first_count_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_open_q <= 1'b0;
    end else if (walk_start || mnt_reg_done) begin
      walk_open_q <= walk_start;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_flight_q <= 1'b0;
    end else if (walk_fire || walk_res) begin
      walk_flight_q <= walk_fire;
    end
  end

  // Walk write-backs without their B
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_writes_q <= 0;
    end else begin
      walk_writes_q <= walk_writes_q + ((walk_res && tag_res_s3.victim_wb) ? 1 : 0)
          - (mem_mnt_walk_bdone ? 1 : 0);
    end
  end

  // ==========================================================================
  // Init walk
  // ==========================================================================

  assert property (@(posedge clk) disable iff (!rst_n)
    init_fire |-> (int'(init_count_q) < SETS) && (mnt_tag_op.set == set_t'(init_count_q)))
  else $error("cghn_slc_maint: init op out of order or repeated");

  assert property (@(posedge clk) disable iff (!rst_n) init_fire |-> !mnt_reg_init_done)
  else $error("cghn_slc_maint: init op after init done");

  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      mnt_reg_init_done
  ) |-> int'(init_count_q) == SETS)
  else $error("cghn_slc_maint: init done before every set");

  assert property (@(posedge clk) disable iff (!rst_n) $fell(mnt_reg_init_done) == 1'b0)
  else $error("cghn_slc_maint: init done fell");

  assert property (@(posedge clk) disable iff (!rst_n) mnt_reg_init_done == mnt_ing_init_done)
  else $error("cghn_slc_maint: init done copies differ");

  // ==========================================================================
  // Maintenance walks
  // ==========================================================================

  assert property (@(posedge clk) disable iff (!rst_n) mnt_tag_op_valid |-> tag_bank_free[set_bank(
      mnt_tag_op.set
  )])
  else $error("cghn_slc_maint: op offered to a busy bank");

  assert property (@(posedge clk) disable iff (!rst_n)
    reg_mnt_cmd_valid |-> !walk_open_q && !mnt_reg_busy && mnt_reg_init_done)
  else $error("cghn_slc_maint: command while a walk runs");

  assert property (@(posedge clk) disable iff (!rst_n)
    walk_fire |-> walk_open_q && mnt_reg_busy && !walk_flight_q)
  else $error("cghn_slc_maint: walk op outside its walk or behind another");

  assert property (@(posedge clk) disable iff (!rst_n)
    walk_fire |-> mnt_tag_op.walk_first ? ((mnt_tag_op.way_mask == '1)
        && (mnt_tag_op.set == set_t'(first_count_q)))
        : ((mnt_tag_op.way_mask != '0) && (mnt_tag_op.set == set_t'(first_count_q - 1'b1))))
  else $error("cghn_slc_maint: walk visit out of order");

  assert property (@(posedge clk) disable iff (!rst_n) walk_fire |-> mnt_tag_op.walk != WALK_NONE)
  else $error("cghn_slc_maint: walk op without a kind");

  assert property (@(posedge clk) disable iff (!rst_n)
    walk_res |-> walk_flight_q && (tag_res_s3.set == set_t'(first_count_q - 1'b1)))
  else $error("cghn_slc_maint: walk result without its op");

  assert property (@(posedge clk) disable iff (!rst_n)
    mnt_reg_done |-> walk_open_q && !walk_flight_q && (int'(first_count_q) == SETS)
        && mnt_reg_busy)
  else $error("cghn_slc_maint: walk done early");

  // Busy falls on the edge after done
  assert property (@(posedge clk) disable iff (!rst_n) mnt_reg_done |=> !mnt_reg_busy)
  else $error("cghn_slc_maint: busy held past the walk end");

  assert property (@(posedge clk) disable iff (!rst_n) $fell(mnt_reg_busy) |-> $past(mnt_reg_done))
  else $error("cghn_slc_maint: busy fell without the walk end");

  assert property (@(posedge clk) disable iff (!rst_n) mnt_reg_done |-> walk_writes_q == 0)
  else $error("cghn_slc_maint: walk done before the B of every walk write-back");

  assert property (@(posedge clk) disable iff (!rst_n) mem_mnt_walk_bdone |-> walk_writes_q != 0)
  else $error("cghn_slc_maint: walk write-back B without a write-back");

  assert property (@(posedge clk) disable iff (!rst_n) mnt_reg_busy |-> mnt_reg_init_done)
  else $error("cghn_slc_maint: walk during the init walk");

  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {mnt_tag_op_valid, mnt_reg_busy, mnt_reg_done, mnt_reg_init_done}
  ))
  else $error("cghn_slc_maint: unknown control");

endmodule
