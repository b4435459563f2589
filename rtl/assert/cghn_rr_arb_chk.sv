// ============================================================================
// cghn_rr_arb_chk.sv : assertions for the round-robin arbiter
// ============================================================================

module cghn_rr_arb_chk #(
    parameter int unsigned N = 4
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic [        N-1:0] arb_req,
    input logic                 arb_advance,
    input logic [        N-1:0] arb_gnt,
    input logic [$clog2(N)-1:0] arb_gnt_index
);

  // The disable iff samples the asynchronous reset, not a flop input.
  /* verilator lint_off SYNCASYNCNET */

  logic any_req;
  logic any_gnt;

  assign any_req = arb_req != '0;
  assign any_gnt = arb_gnt != '0;

  // Control known
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({arb_advance, arb_req}))
  else $error("cghn_rr_arb: unknown control");

  // Grant shape
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(arb_gnt))
  else $error("cghn_rr_arb: grant not one-hot");

  assert property (@(posedge clk) disable iff (!rst_n) (arb_gnt & ~arb_req) == '0)
  else $error("cghn_rr_arb: grant without request");

  assert property (@(posedge clk) disable iff (!rst_n) any_req |-> any_gnt)
  else $error("cghn_rr_arb: request without grant");

  assert property (@(posedge clk) disable iff (!rst_n) any_gnt |-> arb_gnt[arb_gnt_index])
  else $error("cghn_rr_arb: index disagrees with grant");

endmodule
