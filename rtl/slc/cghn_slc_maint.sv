// ============================================================================
// cghn_slc_maint.sv : init walk and maintenance walks
// ============================================================================

module cghn_slc_maint
  import cghn_slc_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,
    // Tag pipeline
    output logic                   mnt_tag_op_valid,
    output tag_op_t                mnt_tag_op,
    input  logic                   tag_mnt_op_ready,
    output logic                   mnt_tag_op_pending,
    input  logic       [BANKS-1:0] tag_bank_free,
    input  logic                   tag_res_valid_s3,
    // The walk reads only the kind, set and walk fields of a result
    /* verilator lint_off UNUSEDSIGNAL */
    input  tag_res_t               tag_res_s3,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                   mem_mnt_walk_bdone,
    // Tracker
    output logic                   mnt_trk_hold_valid,
    output set_t                   mnt_trk_hold_set,
    // Registers
    input  logic                   reg_mnt_cmd_valid,
    input  walk_kind_e             reg_mnt_cmd_kind,
    input  logic                   reg_mnt_cmd_all,
    input  pidx_t                  reg_mnt_cmd_part,
    output logic                   mnt_reg_busy,
    output logic                   mnt_reg_done,
    output logic                   mnt_reg_init_done,
    output logic                   mnt_ing_init_done
);

  localparam set_t LAST_SET = set_t'(SETS - 1);
  localparam int unsigned WRITES_W = $clog2(OWT_DEPTH + 1);

  typedef enum logic [2:0] {
    MNT_INIT      = 3'd0,
    MNT_INIT_WAIT = 3'd1,
    MNT_IDLE      = 3'd2,
    MNT_ISSUE     = 3'd3,
    MNT_WAIT      = 3'd4,
    MNT_DRAIN     = 3'd5
  } mnt_state_e;

  mnt_state_e                state_q;
  mnt_state_e                state_next;
  set_t                      set_q;
  logic                      set_load;
  set_t                      set_next;
  logic                      visit_load;
  logic                      visit_first_next;
  way_vec_t                  visit_mask_next;
  logic                      visit_first_q;
  way_vec_t                  visit_mask_q;
  walk_kind_e                walk_kind_q;
  logic                      walk_all_q;
  pidx_t                     walk_part_q;
  logic                      walk_start;
  bank_t                     op_bank;
  logic                      op_wanted;
  logic                      op_fire;
  logic                      init_last_res;
  logic                      walk_res;
  logic                      walk_wb_res;
  logic       [WRITES_W-1:0] walk_writes_q;
  logic                      drain_done;
  logic                      hold_q;
  logic                      hold_start;
  logic                      hold_end;
  logic                      init_done_q;

  // ==========================================================================
  // Op to the tag pipeline
  // ==========================================================================

  // The op is only offered to a bank that may take it this cycle. An op the
  // tag pipeline does not take is offered again, never held.
  assign op_bank = set_bank(set_q);
  assign op_wanted = (state_q == MNT_INIT) || (state_q == MNT_ISSUE);
  assign mnt_tag_op_valid = op_wanted && tag_bank_free[op_bank];
  assign mnt_tag_op_pending = state_q == MNT_ISSUE;
  assign op_fire = mnt_tag_op_valid && tag_mnt_op_ready;

  always_comb begin
    mnt_tag_op            = '0;
    mnt_tag_op.kind       = (state_q == MNT_INIT) ? OP_INIT : OP_WALK;
    mnt_tag_op.set        = set_q;
    mnt_tag_op.walk       = (state_q == MNT_INIT) ? WALK_NONE : walk_kind_q;
    mnt_tag_op.walk_first = visit_first_q;
    mnt_tag_op.walk_all   = walk_all_q;
    mnt_tag_op.walk_part  = walk_part_q;
    mnt_tag_op.way_mask   = visit_mask_q;
  end

  // ==========================================================================
  // Results
  // ==========================================================================

  assign init_last_res = tag_res_valid_s3 && (tag_res_s3.kind == OP_INIT)
                      && (tag_res_s3.set == LAST_SET);
  assign walk_res = tag_res_valid_s3 && (tag_res_s3.kind == OP_WALK);
  assign walk_wb_res = walk_res && tag_res_s3.victim_wb;

  // Walk write-backs that have no B yet. Each takes an outstanding-write
  // entry, so the count stays within the table.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_writes_q <= '0;
    end else if (walk_wb_res != mem_mnt_walk_bdone) begin
      walk_writes_q <= walk_wb_res ? walk_writes_q + 1'b1 : walk_writes_q - 1'b1;
    end
  end

  assign drain_done = (state_q == MNT_DRAIN) && (walk_writes_q == '0);

  // ==========================================================================
  // Request hold
  // ==========================================================================

  // Once a visit finds a recorded way locked, requests of the set accepted
  // from then on wait at the tracker until the walk leaves the set. The live
  // requests that hold or may take a lock are then a fixed group, each of
  // which retires without the walk, so the set is left after a bounded number
  // of visits. Holding only requests accepted later keeps an older request of
  // the same ID, which a lock holder may wait on, free to go.
  assign hold_start = walk_res && tag_res_s3.walk_locked && (tag_res_s3.walk_remain != '0);
  assign hold_end   = walk_res && (tag_res_s3.walk_remain == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_q <= 1'b0;
    end else if (hold_start || hold_end) begin
      hold_q <= hold_start;
    end
  end

  assign mnt_trk_hold_valid = hold_q;
  assign mnt_trk_hold_set = set_q;

  // ==========================================================================
  // Walk state
  // ==========================================================================

  assign walk_start = (state_q == MNT_IDLE) && reg_mnt_cmd_valid && (reg_mnt_cmd_kind != WALK_NONE);

  always_comb begin
    state_next       = state_q;
    set_load         = 1'b0;
    set_next         = set_q + set_t'(1);
    visit_load       = 1'b0;
    visit_first_next = 1'b1;
    visit_mask_next  = '1;
    case (state_q)
      MNT_INIT: begin
        if (op_fire) begin
          set_load = 1'b1;
          if (set_q == LAST_SET) begin
            state_next = MNT_INIT_WAIT;
          end
        end
      end
      MNT_INIT_WAIT: begin
        if (init_last_res) begin
          state_next = MNT_IDLE;
        end
      end
      MNT_IDLE: begin
        if (walk_start) begin
          state_next = MNT_ISSUE;
          set_load   = 1'b1;
          set_next   = '0;
          visit_load = 1'b1;
        end
      end
      MNT_ISSUE: begin
        if (op_fire) begin
          state_next = MNT_WAIT;
        end
      end
      MNT_WAIT: begin
        // Revisit the set with the ways left over, else move to the next set
        if (walk_res) begin
          visit_load = 1'b1;
          if (tag_res_s3.walk_remain != '0) begin
            state_next       = MNT_ISSUE;
            visit_first_next = 1'b0;
            visit_mask_next  = tag_res_s3.walk_remain;
          end else if (set_q == LAST_SET) begin
            state_next = MNT_DRAIN;
          end else begin
            state_next = MNT_ISSUE;
            set_load   = 1'b1;
          end
        end
      end
      MNT_DRAIN: begin
        if (drain_done) begin
          state_next = MNT_IDLE;
        end
      end
      default: begin
        state_next = MNT_IDLE;
      end
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= MNT_INIT;
    end else begin
      state_q <= state_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      set_q <= '0;
    end else if (set_load) begin
      set_q <= set_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      visit_first_q <= 1'b1;
      visit_mask_q  <= '1;
    end else if (visit_load) begin
      visit_first_q <= visit_first_next;
      visit_mask_q  <= visit_mask_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_kind_q <= WALK_NONE;
      walk_all_q  <= 1'b1;
      walk_part_q <= '0;
    end else if (walk_start) begin
      walk_kind_q <= reg_mnt_cmd_kind;
      walk_all_q  <= reg_mnt_cmd_all;
      walk_part_q <= reg_mnt_cmd_part;
    end
  end

  // ==========================================================================
  // Status
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_done_q <= 1'b0;
    end else if (init_last_res && (state_q == MNT_INIT_WAIT)) begin
      init_done_q <= 1'b1;
    end
  end

  // Done leaves in the last busy cycle, not from a flop, so that the
  // registers set DONE and WALK_DONE on the edge that clears BUSY.
  assign mnt_reg_done = drain_done;
  assign mnt_reg_busy = (state_q == MNT_ISSUE) || (state_q == MNT_WAIT) || (state_q == MNT_DRAIN);
  assign mnt_reg_init_done = init_done_q;
  assign mnt_ing_init_done = init_done_q;

endmodule
