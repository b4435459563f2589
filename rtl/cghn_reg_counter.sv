// ============================================================================
// cghn_reg_counter.sv : saturating event counter
// ============================================================================

module cghn_reg_counter #(
    parameter int unsigned WIDTH     = 32,
    parameter int unsigned INCREMENT = 1
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 reg_clear,
    input  logic [INCREMENT-1:0] reg_add,
    output logic [    WIDTH-1:0] reg_count_q
);

  logic [WIDTH:0] sum;

  assign sum = {1'b0, reg_count_q} + (WIDTH + 1)'(reg_add);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_count_q <= '0;
    end else if (reg_clear) begin
      reg_count_q <= '0;
    end else if (reg_add != '0) begin
      reg_count_q <= sum[WIDTH] ? '1 : sum[WIDTH-1:0];
    end
  end

endmodule
