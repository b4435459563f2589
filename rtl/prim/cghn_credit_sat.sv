// ============================================================================
// cghn_credit_sat.sv : credit counter that drops returns past MAX
// ============================================================================

module cghn_credit_sat #(
    parameter int unsigned MAX = 4
) (
    input  logic clk,
    input  logic rst_n,
    input  logic credit_clear,
    input  logic credit_return,
    input  logic credit_take,
    output logic credit_avail
);

  localparam int unsigned COUNT_W = $clog2(MAX + 1);
  localparam logic [COUNT_W-1:0] COUNT_FULL = COUNT_W'(MAX);

  logic [COUNT_W-1:0] credit_count;
  logic               return_in_range;

  // A receiver that returns more credits than the counter holds is not
  // trusted, so a return at MAX is ignored rather than wrapped.
  assign return_in_range = credit_return && (credit_take || (credit_count != COUNT_FULL));

  cghn_credit #(
      .MAX(MAX)
  ) u_credit (
      .clk          (clk),
      .rst_n        (rst_n),
      .credit_clear (credit_clear),
      .credit_return(return_in_range),
      .credit_take  (credit_take),
      .credit_count (credit_count),
      .credit_avail (credit_avail)
  );

endmodule
