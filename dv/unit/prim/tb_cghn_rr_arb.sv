// ============================================================================
// tb_cghn_rr_arb.sv : unit test of the round-robin arbiter
// ============================================================================

module tb_cghn_rr_arb;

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

  tb_cghn_rr_arb_case #(
      .N(2)
  ) u_n_2 (
      .clk        (clk),
      .rst_n      (rst_n),
      .case_done  (case_done[0]),
      .case_errors(case_errors[0])
  );

  tb_cghn_rr_arb_case #(
      .N(5)
  ) u_n_5 (
      .clk        (clk),
      .rst_n      (rst_n),
      .case_done  (case_done[1]),
      .case_errors(case_errors[1])
  );

  tb_cghn_rr_arb_case #(
      .N(6)
  ) u_n_6 (
      .clk        (clk),
      .rst_n      (rst_n),
      .case_done  (case_done[2]),
      .case_errors(case_errors[2])
  );

  tb_cghn_rr_arb_case #(
      .N(16)
  ) u_n_16 (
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
      $fatal(1, "FAIL tb_cghn_rr_arb: %0d errors", errors);
    end
    $display("PASS tb_cghn_rr_arb");
    $finish;
  end

  initial begin
    #10_000_000;
    $fatal(1, "FAIL tb_cghn_rr_arb: timeout");
  end

endmodule
