// ============================================================================
// cghn_credit.sv : credit counter for a credited sender
// ============================================================================

module cghn_credit #(
    parameter int unsigned MAX = 4
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     credit_clear,
    input  logic                     credit_return,
    input  logic                     credit_take,
    output logic [$clog2(MAX+1)-1:0] credit_count,
    output logic                     credit_avail
);

  if (MAX < 1) begin : g_max_check
    $error("cghn_credit needs MAX of at least 1");
  end

  // Clear wins over a return in the same cycle; the receiver returns the
  // credits again when the sender joins.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_count <= '0;
    end else if (credit_clear) begin
      credit_count <= '0;
    end else if (credit_return != credit_take) begin
      credit_count <= credit_return ? credit_count + 1'b1 : credit_count - 1'b1;
    end
  end

  assign credit_avail = credit_count != '0;

endmodule
