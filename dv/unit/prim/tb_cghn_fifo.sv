// ============================================================================
// tb_cghn_fifo.sv : unit test of the synchronous FIFO
// ============================================================================

module tb_cghn_fifo;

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

  tb_cghn_fifo_case #(
      .DEPTH(1),
      .WIDTH(8)
  ) u_depth_1 (
      .clk        (clk),
      .rst_n      (rst_n),
      .case_done  (case_done[0]),
      .case_errors(case_errors[0])
  );

  tb_cghn_fifo_case #(
      .DEPTH(2),
      .WIDTH(1)
  ) u_depth_2 (
      .clk        (clk),
      .rst_n      (rst_n),
      .case_done  (case_done[1]),
      .case_errors(case_errors[1])
  );

  tb_cghn_fifo_case #(
      .DEPTH(3),
      .WIDTH(33)
  ) u_depth_3 (
      .clk        (clk),
      .rst_n      (rst_n),
      .case_done  (case_done[2]),
      .case_errors(case_errors[2])
  );

  tb_cghn_fifo_case #(
      .DEPTH(8),
      .WIDTH(64)
  ) u_depth_8 (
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
      $fatal(1, "FAIL tb_cghn_fifo: %0d errors", errors);
    end
    $display("PASS tb_cghn_fifo");
    $finish;
  end

  initial begin
    #10_000_000;
    $fatal(1, "FAIL tb_cghn_fifo: timeout");
  end

endmodule
