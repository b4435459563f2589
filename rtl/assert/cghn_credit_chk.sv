// ============================================================================
// cghn_credit_chk.sv : assertions for the credit counter
// ============================================================================

module cghn_credit_chk #(
    parameter int unsigned MAX = 4
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     credit_clear,
    input logic                     credit_return,
    input logic                     credit_take,
    input logic [$clog2(MAX+1)-1:0] credit_count,
    input logic                     credit_avail
);

  // The disable iff samples the asynchronous reset, not a flop input.
  /* verilator lint_off SYNCASYNCNET */

  logic [2:0] control;
  logic       at_max;
  logic       return_only;

  assign control     = {credit_clear, credit_return, credit_take};
  assign at_max      = 32'(credit_count) == MAX;
  assign return_only = credit_return && !credit_take && !credit_clear;

  // Control known
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(control))
  else $error("cghn_credit: unknown control");

  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(credit_count))
  else $error("cghn_credit: unknown count");

  // Bounds
  assert property (@(posedge clk) disable iff (!rst_n) credit_take |-> credit_count != 0)
  else $error("cghn_credit: take at zero");

  assert property (@(posedge clk) disable iff (!rst_n) 32'(credit_count) <= MAX)
  else $error("cghn_credit: count above MAX");

  assert property (@(posedge clk) disable iff (!rst_n) return_only |-> !at_max)
  else $error("cghn_credit: return past MAX");

  assert property (@(posedge clk) disable iff (!rst_n) credit_avail == (credit_count != 0))
  else $error("cghn_credit: avail disagrees with count");

endmodule
