// ============================================================================
// tb_cghn_first_one.sv : unit test of the lowest-set-bit pick
// ============================================================================

module tb_cghn_first_one;

  localparam int unsigned CASES = 6;

  logic [CASES-1:0] case_done;
  int               case_errors[CASES];

  tb_cghn_first_one_case #(
      .N(1)
  ) u_n_1 (
      .case_done  (case_done[0]),
      .case_errors(case_errors[0])
  );

  tb_cghn_first_one_case #(
      .N(2)
  ) u_n_2 (
      .case_done  (case_done[1]),
      .case_errors(case_errors[1])
  );

  tb_cghn_first_one_case #(
      .N(5)
  ) u_n_5 (
      .case_done  (case_done[2]),
      .case_errors(case_errors[2])
  );

  tb_cghn_first_one_case #(
      .N(6)
  ) u_n_6 (
      .case_done  (case_done[3]),
      .case_errors(case_errors[3])
  );

  tb_cghn_first_one_case #(
      .N(16)
  ) u_n_16 (
      .case_done  (case_done[4]),
      .case_errors(case_errors[4])
  );

  tb_cghn_first_one_case #(
      .N(64)
  ) u_n_64 (
      .case_done  (case_done[5]),
      .case_errors(case_errors[5])
  );

  initial begin
    int errors;
    wait (&case_done);
    errors = 0;
    foreach (case_errors[i]) errors += case_errors[i];
    if (errors != 0) begin
      $fatal(1, "FAIL tb_cghn_first_one: %0d errors", errors);
    end
    $display("PASS tb_cghn_first_one");
    $finish;
  end

  initial begin
    #10_000_000;
    $fatal(1, "FAIL tb_cghn_first_one: timeout");
  end

endmodule
