// ============================================================================
// cghn_slc_tag_credit.sv : write-back, write and walk credits
// ============================================================================

module cghn_slc_tag_credit
  import cghn_slc_pkg::*;
#(
    localparam int WB_CNT_W   = $clog2(WB_DEPTH + 1),
    localparam int OWT_CNT_W  = $clog2(OWT_DEPTH + 1),
    localparam int WALK_CNT_W = $clog2(WALK_DEPTH + 1)
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  credit_take_wb_s0,
    input  logic                  credit_take_owt_s0,
    input  logic                  credit_take_walk_s0,
    input  logic                  credit_slot_take_s2,
    input  wb_t                   credit_slot_s2,
    input  logic                  credit_return_wb_s3,
    input  logic                  credit_return_owt_s3,
    input  logic                  credit_return_walk_s3,
    input  logic                  mem_tag_wb_free_valid,
    input  wb_t                   mem_tag_wb_free_slot,
    input  logic                  mem_tag_owt_free,
    input  logic                  trk_tag_walk_free,
    output logic [  WB_DEPTH-1:0] credit_free_slots,
    output logic [  WB_CNT_W-1:0] credit_wb_count,
    output logic [ OWT_CNT_W-1:0] credit_owt_count,
    output logic [WALK_CNT_W-1:0] credit_walk_count
);

  logic [  WB_DEPTH-1:0] free_slots_q;
  logic [  WB_DEPTH-1:0] freed_onehot;
  logic [  WB_DEPTH-1:0] taken_onehot;
  logic [  WB_CNT_W-1:0] wb_count_q;
  logic [ OWT_CNT_W-1:0] owt_count_q;
  logic [WALK_CNT_W-1:0] walk_count_q;

  // ==========================================================================
  // Write-back slots
  // ==========================================================================

  assign taken_onehot = credit_slot_take_s2 ? WB_DEPTH'(1) << credit_slot_s2 : '0;
  assign freed_onehot = mem_tag_wb_free_valid ? WB_DEPTH'(1) << mem_tag_wb_free_slot : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_slots_q <= '1;
    end else if (credit_slot_take_s2 || mem_tag_wb_free_valid) begin
      free_slots_q <= (free_slots_q & ~taken_onehot) | freed_onehot;
    end
  end

  // ==========================================================================
  // Counters
  // ==========================================================================

  // Each counter holds the credits not reserved by an op in s1 to s3. A slot
  // taken at decide keeps its reservation until the memory port frees it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_count_q <= WB_CNT_W'(WB_DEPTH);
    end else if (credit_take_wb_s0 || credit_return_wb_s3 || mem_tag_wb_free_valid) begin
      wb_count_q <= wb_count_q - WB_CNT_W'(credit_take_wb_s0) + WB_CNT_W'(credit_return_wb_s3) +
          WB_CNT_W'(mem_tag_wb_free_valid);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owt_count_q <= OWT_CNT_W'(OWT_DEPTH);
    end else if (credit_take_owt_s0 || credit_return_owt_s3 || mem_tag_owt_free) begin
      owt_count_q <= owt_count_q - OWT_CNT_W'(credit_take_owt_s0) +
          OWT_CNT_W'(credit_return_owt_s3) + OWT_CNT_W'(mem_tag_owt_free);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_count_q <= WALK_CNT_W'(WALK_DEPTH);
    end else if (credit_take_walk_s0 || credit_return_walk_s3 || trk_tag_walk_free) begin
      walk_count_q <= walk_count_q - WALK_CNT_W'(credit_take_walk_s0) +
          WALK_CNT_W'(credit_return_walk_s3) + WALK_CNT_W'(trk_tag_walk_free);
    end
  end

  assign credit_free_slots = free_slots_q;
  assign credit_wb_count   = wb_count_q;
  assign credit_owt_count  = owt_count_q;
  assign credit_walk_count = walk_count_q;

endmodule
