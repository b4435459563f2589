// ============================================================================
// cghn_slc_regs_chk.sv : assertions for the slice registers
// ============================================================================

module cghn_slc_regs_chk
  import cghn_slc_pkg::*;
#(
    localparam int unsigned LOG_COUNT_W = $clog2(LOG_DEPTH + 1)
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         apb_slc_psel,
    input logic                         apb_slc_penable,
    input logic                         apb_slc_pwrite,
    input logic       [ APB_ADDR_W-1:0] apb_slc_paddr,
    // Only the command fields of the write data are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input logic       [ APB_DATA_W-1:0] apb_slc_pwdata,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic       [ APB_DATA_W-1:0] slc_apb_prdata,
    input logic                         slc_apb_pready,
    input logic                         slc_apb_pslverr,
    input logic                         slc_soc_irq,
    input logic                         reg_mnt_cmd_valid,
    input walk_kind_e                   reg_mnt_cmd_kind,
    input logic                         reg_mnt_cmd_all,
    input pidx_t                        reg_mnt_cmd_part,
    input logic                         mnt_reg_busy,
    input logic                         mnt_reg_init_done,
    input logic                         maint_done_q,
    input logic                         irq_walk_done_q,
    input logic       [LOG_COUNT_W-1:0] log_count
);

  // The disable iff samples the asynchronous reset, not a flop input.
  /* verilator lint_off SYNCASYNCNET */

  localparam logic [APB_ADDR_W-1:0] ADDR_MAINT_CMD = 12'h018;

  logic access;
  logic cmd_write;
  logic cmd_bad;

  assign access = apb_slc_psel && apb_slc_penable && slc_apb_pready;
  assign cmd_write = access && apb_slc_pwrite && (apb_slc_paddr == ADDR_MAINT_CMD)
                  && (apb_slc_pwdata[1:0] != 2'd0);
  assign cmd_bad = mnt_reg_busy || reg_mnt_cmd_valid || !mnt_reg_init_done
                || (apb_slc_pwdata[8] && (int'(apb_slc_pwdata[20:16]) >= PARTITIONS));

  // ==========================================================================
  // APB
  // ==========================================================================

  // Checked from the second edge of a reset. A two-state simulator may start
  // with the synchronized reset already low, and its flops then clear only at
  // the first edge, where silicon clears them at once.
  assert property (@(posedge clk) !rst_n |=> rst_n || !slc_apb_pready)
  else $error("cghn_slc_regs: ready in reset");

  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> slc_apb_pready)
  else $error("cghn_slc_regs: wait state");

  assert property (@(posedge clk) disable iff (!rst_n) apb_slc_penable |-> apb_slc_psel)
  else $error("cghn_slc_regs: enable without select");

  assert property (@(posedge clk) disable iff (!rst_n) slc_apb_pslverr |-> cmd_write)
  else $error("cghn_slc_regs: error outside a maintenance command");

  assert property (@(posedge clk) disable iff (!rst_n) cmd_write |-> slc_apb_pslverr == cmd_bad)
  else $error("cghn_slc_regs: command refusal wrong");

  assert property (@(posedge clk) disable iff (!rst_n) access && !apb_slc_pwrite |-> !$isunknown(
      slc_apb_prdata
  ))
  else $error("cghn_slc_regs: unknown read data");

  // ==========================================================================
  // Maintenance command
  // ==========================================================================

  assert property (@(posedge clk) disable iff (!rst_n) slc_apb_pslverr |=> !reg_mnt_cmd_valid)
  else $error("cghn_slc_regs: refused command started");

  assert property (@(posedge clk) disable iff (!rst_n)
    reg_mnt_cmd_valid |-> (reg_mnt_cmd_kind != WALK_NONE) && !mnt_reg_busy && mnt_reg_init_done
        && (reg_mnt_cmd_all || (int'(reg_mnt_cmd_part) < PARTITIONS)))
  else $error("cghn_slc_regs: bad command");

  assert property (@(posedge clk) disable iff (!rst_n) reg_mnt_cmd_valid |=> !reg_mnt_cmd_valid)
  else $error("cghn_slc_regs: command longer than a cycle");

  // ==========================================================================
  // Walk end
  // ==========================================================================

  // A read sees BUSY clear in the same cycle as DONE and WALK_DONE set
  assert property (@(posedge clk) disable iff (!rst_n) $fell(
      mnt_reg_busy
  ) |-> $rose(
      maint_done_q
  ) && irq_walk_done_q)
  else $error("cghn_slc_regs: BUSY fell without DONE and WALK_DONE");

  assert property (@(posedge clk) disable iff (!rst_n) $rose(maint_done_q) |-> $fell(mnt_reg_busy))
  else $error("cghn_slc_regs: DONE set apart from the fall of BUSY");

  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      irq_walk_done_q
  ) |-> $fell(
      mnt_reg_busy
  ))
  else $error("cghn_slc_regs: WALK_DONE set apart from the fall of BUSY");

  assert property (@(posedge clk) disable iff (!rst_n) mnt_reg_busy |-> !maint_done_q)
  else $error("cghn_slc_regs: DONE set while a walk runs");

  // ==========================================================================
  // Syndrome log and outputs
  // ==========================================================================

  assert property (@(posedge clk) disable iff (!rst_n) int'(log_count) <= LOG_DEPTH)
  else $error("cghn_slc_regs: log count above its depth");

  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {slc_apb_pready, slc_apb_pslverr, slc_soc_irq, reg_mnt_cmd_valid}
  ))
  else $error("cghn_slc_regs: unknown control");

endmodule
