// ============================================================================
// tb_cghn_ram_1r1w.sv : unit test of the 1R1W RAM wrapper
// ============================================================================

module tb_cghn_ram_1r1w;

  localparam int unsigned CASES = 6;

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

  // Sizes: flops, flops at the limit, one row of macros, the default four
  // wide, two deep, and an odd depth with pad bits
  tb_cghn_ram_1r1w_case #(
      .DEPTH(32),
      .WIDTH(16)
  ) u_flops (
      .clk        (clk),
      .rst_n      (rst_n),
      .case_done  (case_done[0]),
      .case_errors(case_errors[0])
  );

  tb_cghn_ram_1r1w_case #(
      .DEPTH(16),
      .WIDTH(256)
  ) u_flops_limit (
      .clk        (clk),
      .rst_n      (rst_n),
      .case_done  (case_done[1]),
      .case_errors(case_errors[1])
  );

  tb_cghn_ram_1r1w_case #(
      .DEPTH(32),
      .WIDTH(256)
  ) u_macro_shallow (
      .clk        (clk),
      .rst_n      (rst_n),
      .case_done  (case_done[2]),
      .case_errors(case_errors[2])
  );

  tb_cghn_ram_1r1w_case #(
      .DEPTH(64),
      .WIDTH(256)
  ) u_macro_default (
      .clk        (clk),
      .rst_n      (rst_n),
      .case_done  (case_done[3]),
      .case_errors(case_errors[3])
  );

  tb_cghn_ram_1r1w_case #(
      .DEPTH(128),
      .WIDTH(256)
  ) u_macro_two_deep (
      .clk        (clk),
      .rst_n      (rst_n),
      .case_done  (case_done[4]),
      .case_errors(case_errors[4])
  );

  tb_cghn_ram_1r1w_case #(
      .DEPTH(100),
      .WIDTH(72)
  ) u_macro_padded (
      .clk        (clk),
      .rst_n      (rst_n),
      .case_done  (case_done[5]),
      .case_errors(case_errors[5])
  );

  initial begin
    int errors;
    wait (&case_done);
    errors = 0;
    foreach (case_errors[i]) errors += case_errors[i];
    if (errors != 0) begin
      $fatal(1, "FAIL tb_cghn_ram_1r1w: %0d errors", errors);
    end
    $display("PASS tb_cghn_ram_1r1w");
    $finish;
  end

  initial begin
    #10_000_000;
    $fatal(1, "FAIL tb_cghn_ram_1r1w: timeout");
  end

endmodule
