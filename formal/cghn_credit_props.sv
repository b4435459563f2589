// ============================================================================
// cghn_credit_props.sv : credit counter range and step properties
// ============================================================================

module cghn_credit_props #(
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

  logic     first_q;
  logic     taken_only;
  logic     returned_only;
  int       shadow_q;

  assign taken_only    = credit_take && !credit_return;
  assign returned_only = credit_return && !credit_take;

  // ==========================================================================
  // Environment
  // ==========================================================================

  initial first_q = 1'b1;

  always_ff @(posedge clk) begin
    first_q <= 1'b0;
  end

  // A credit is taken only when one is held and returned only when one is
  // out, as every user of the counter asserts.
  always_comb begin
    assume (rst_n == !first_q);
    if (rst_n && !credit_clear) begin
      assume (!taken_only || credit_avail);
      assume (!returned_only || (32'(credit_count) < MAX));
    end
  end

  // ==========================================================================
  // Reference count
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_q <= 0;
    end else if (credit_clear) begin
      shadow_q <= 0;
    end else begin
      shadow_q <= shadow_q + int'(credit_return) - int'(credit_take);
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  always_comb begin
    if (rst_n) begin
      assert (shadow_q >= 0);
      assert (shadow_q <= int'(MAX));
      assert (int'(credit_count) == shadow_q);
      assert (credit_avail == (credit_count != '0));
    end
  end

endmodule

bind cghn_credit cghn_credit_props #(
    .MAX(MAX)
) u_cghn_credit_props (
    .clk          (clk),
    .rst_n        (rst_n),
    .credit_clear (credit_clear),
    .credit_return(credit_return),
    .credit_take  (credit_take),
    .credit_count (credit_count),
    .credit_avail (credit_avail)
);
