// ============================================================================
// cghn_ram_1p_chk.sv : assertions for the one-port RAM wrapper
// ============================================================================

module cghn_ram_1p_chk #(
    parameter int unsigned DEPTH = 512
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     ram_en,
    input logic                     ram_we,
    input logic [$clog2(DEPTH)-1:0] ram_addr
);

  // The disable iff samples the asynchronous reset, not a flop input.
  /* verilator lint_off SYNCASYNCNET */

  // Control known
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(ram_en))
  else $error("cghn_ram_1p: unknown enable");

  assert property (@(posedge clk) disable iff (!rst_n) ram_en |-> !$isunknown({ram_we, ram_addr}))
  else $error("cghn_ram_1p: unknown write enable or address");

  // Address range
  assert property (@(posedge clk) disable iff (!rst_n) ram_en |-> 32'(ram_addr) < DEPTH)
  else $error("cghn_ram_1p: address out of range");

endmodule
