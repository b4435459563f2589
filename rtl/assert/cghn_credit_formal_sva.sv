// ============================================================================
// cghn_credit_formal_sva.sv : credit counter range properties
// ============================================================================

// The disable iff in these checkers samples the asynchronous reset.
/* verilator lint_off SYNCASYNCNET */

module cghn_credit_formal_sva #(
    parameter int unsigned MAX = 4
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     credit_clear,
    input logic                     credit_return,
    input logic                     credit_take,
    input logic [$clog2(MAX+1)-1:0] credit_count
);

  int shadow_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_q <= 0;
    end else if (credit_clear) begin
      shadow_q <= 0;
    end else begin
      shadow_q <= shadow_q + int'(credit_return) - int'(credit_take);
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) shadow_q >= 0 && shadow_q <= int'(MAX))
  else $error("cghn_credit: credits out of range");

  assert property (@(posedge clk) disable iff (!rst_n) int'(credit_count) == shadow_q)
  else $error("cghn_credit: count wrapped");

endmodule

/* verilator lint_on SYNCASYNCNET */
