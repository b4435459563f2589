// ============================================================================
// tb_cghn_credit.sv : unit test of the credit counter
// ============================================================================

module tb_cghn_credit;

  localparam int unsigned CASES = 4;

  logic             clk;
  logic             rst_n;
  logic [CASES-1:0] case_done;
  int               case_errors[CASES];

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
  end

  tb_cghn_credit_case #(
      .MAX(1)
  ) u_max_1 (
      .clk        (clk),
      .rst_n      (rst_n),
      .case_done  (case_done[0]),
      .case_errors(case_errors[0])
  );

  tb_cghn_credit_case #(
      .MAX(4)
  ) u_max_4 (
      .clk        (clk),
      .rst_n      (rst_n),
      .case_done  (case_done[1]),
      .case_errors(case_errors[1])
  );

  tb_cghn_credit_case #(
      .MAX(15)
  ) u_max_15 (
      .clk        (clk),
      .rst_n      (rst_n),
      .case_done  (case_done[2]),
      .case_errors(case_errors[2])
  );

  tb_cghn_credit_case #(
      .MAX(16)
  ) u_max_16 (
      .clk        (clk),
      .rst_n      (rst_n),
      .case_done  (case_done[3]),
      .case_errors(case_errors[3])
  );

  initial begin
    int errors;
    wait (&case_done);
    errors = 0;
    foreach (case_errors[i]) errors += case_errors[i];
    if (errors != 0) begin
      $fatal(1, "FAIL tb_cghn_credit: %0d errors", errors);
    end
    $display("PASS tb_cghn_credit");
    $finish;
  end

  initial begin
    #10_000_000;
    $fatal(1, "FAIL tb_cghn_credit: timeout");
  end

endmodule
