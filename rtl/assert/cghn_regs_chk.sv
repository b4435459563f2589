// ============================================================================
// cghn_regs_chk.sv : assertions for the APB registers
// ============================================================================

module cghn_regs_chk
  import cghn_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  apb_hn_psel,
    input logic                  apb_hn_penable,
    input logic                  apb_hn_pwrite,
    input logic [APB_DATA_W-1:0] hn_apb_prdata,
    input logic                  hn_apb_pready,
    input logic                  hn_apb_pslverr,
    input logic                  reg_fen_unfence_valid,
    input cl_t                   reg_fen_unfence_cluster,
    input logic                  hn_soc_irq
);

  // The disable iff samples the asynchronous reset, not a flop input.
  /* verilator lint_off SYNCASYNCNET */

  // ==========================================================================
  // APB
  // ==========================================================================

  assert property (@(posedge clk) disable iff (!rst_n) hn_apb_pready)
  else $error("cghn_regs: wait state");

  assert property (@(posedge clk) disable iff (!rst_n)
    hn_apb_pslverr |-> apb_hn_psel && apb_hn_penable)
  else $error("cghn_regs: error outside an access");

  assert property (@(posedge clk) disable iff (!rst_n) apb_hn_penable |-> apb_hn_psel)
  else $error("cghn_regs: enable without select");

  assert property (@(posedge clk) disable iff (!rst_n)
    apb_hn_psel && apb_hn_penable && !apb_hn_pwrite |-> !$isunknown(
      hn_apb_prdata
  ))
  else $error("cghn_regs: unknown read data");

  // ==========================================================================
  // Outputs
  // ==========================================================================

  assert property (@(posedge clk) disable iff (!rst_n)
    reg_fen_unfence_valid |-> int'(reg_fen_unfence_cluster) < N_CLUSTERS)
  else $error("cghn_regs: unfence of a missing cluster");

  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {reg_fen_unfence_valid, hn_soc_irq}
  ))
  else $error("cghn_regs: unknown control");

endmodule
