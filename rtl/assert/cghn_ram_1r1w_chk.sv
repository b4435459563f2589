// ============================================================================
// cghn_ram_1r1w_chk.sv : assertions for the 1R1W RAM wrapper
// ============================================================================

module cghn_ram_1r1w_chk #(
    parameter int unsigned DEPTH = 64
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     ram_we,
    input logic [$clog2(DEPTH)-1:0] ram_waddr,
    input logic                     ram_re,
    input logic [$clog2(DEPTH)-1:0] ram_raddr
);

  // The disable iff samples the asynchronous reset, not a flop input.
  /* verilator lint_off SYNCASYNCNET */

  // Control known
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({ram_we, ram_re}))
  else $error("cghn_ram_1r1w: unknown enable");

  assert property (@(posedge clk) disable iff (!rst_n) ram_we |-> !$isunknown(ram_waddr))
  else $error("cghn_ram_1r1w: unknown write address");

  assert property (@(posedge clk) disable iff (!rst_n) ram_re |-> !$isunknown(ram_raddr))
  else $error("cghn_ram_1r1w: unknown read address");

  // Address range
  assert property (@(posedge clk) disable iff (!rst_n) ram_we |-> 32'(ram_waddr) < DEPTH)
  else $error("cghn_ram_1r1w: write address out of range");

  assert property (@(posedge clk) disable iff (!rst_n) ram_re |-> 32'(ram_raddr) < DEPTH)
  else $error("cghn_ram_1r1w: read address out of range");

endmodule
