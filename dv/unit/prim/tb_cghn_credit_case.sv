// ============================================================================
// tb_cghn_credit_case.sv : one size of the credit counter test
// ============================================================================

module tb_cghn_credit_case #(
    parameter int unsigned MAX    = 4,
    parameter int unsigned CYCLES = 5000
) (
    input  logic clk,
    input  logic rst_n,
    output logic case_done,
    output int   case_errors
);

  localparam int unsigned COUNT_WIDTH = $clog2(MAX + 1);
  localparam int unsigned PHASE_CYCLES = 100;

  logic                   credit_clear;
  logic                   credit_return;
  logic                   credit_take;
  logic [COUNT_WIDTH-1:0] credit_count;
  logic                   credit_avail;

  cghn_credit #(
      .MAX(MAX)
  ) u_credit (
      .clk          (clk),
      .rst_n        (rst_n),
      .credit_clear (credit_clear),
      .credit_return(credit_return),
      .credit_take  (credit_take),
      .credit_count (credit_count),
      .credit_avail (credit_avail)
  );

  task automatic fail(input string message);
    case_errors++;
    if (case_errors <= 10) begin
      $error("credit MAX %0d: %s", MAX, message);
    end
  endtask

  initial begin
    int unsigned expected;
    int unsigned return_percent;
    int unsigned take_percent;
    int unsigned full_cycles;
    case_done     = 1'b0;
    case_errors   = 0;
    credit_clear  = 1'b0;
    credit_return = 1'b0;
    credit_take   = 1'b0;
    expected      = 0;
    full_cycles   = 0;
    wait (rst_n);
    @(negedge clk);

    for (int unsigned n = 0; n < CYCLES; n++) begin
      if (n % PHASE_CYCLES == 0) begin
        return_percent = $urandom_range(100, 10);
        take_percent   = $urandom_range(100, 10);
      end

      // Outputs against the reference
      if (credit_count !== COUNT_WIDTH'(expected) || credit_avail !== (expected != 0)) begin
        fail($sformatf("count %0d avail %0b, expected %0d", credit_count, credit_avail, expected));
      end
      if (expected == MAX) begin
        full_cycles++;
      end

      // Legal traffic only: no take at zero, no return past MAX
      credit_clear = $urandom_range(199) == 0;
      credit_take = expected != 0 && $urandom_range(99) < take_percent;
      credit_return = expected + 1 - int'(credit_take) <= MAX &&
          $urandom_range(99) < return_percent;
      if (credit_clear) begin
        expected = 0;
      end else begin
        expected = expected + int'(credit_return) - int'(credit_take);
      end

      @(negedge clk);
    end

    if (full_cycles == 0) begin
      fail("never reached MAX");
    end
    credit_clear  = 1'b0;
    credit_return = 1'b0;
    credit_take   = 1'b0;
    case_done     = 1'b1;
  end

endmodule
