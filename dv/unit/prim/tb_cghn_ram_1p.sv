// ============================================================================
// tb_cghn_ram_1p.sv : unit test of the one-port RAM wrapper
// ============================================================================

module tb_cghn_ram_1p;

  localparam int unsigned CASES = 8;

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

  // Sizes: flops, flops at the limit, one narrow macro, one wide macro,
  // two and three deep, width tiling with pad bits in both macro kinds
  tb_cghn_ram_1p_case #(
      .DEPTH(64),
      .WIDTH(16)
  ) u_flops (
      .clk        (clk),
      .rst_n      (rst_n),
      .case_done  (case_done[0]),
      .case_errors(case_errors[0])
  );

  tb_cghn_ram_1p_case #(
      .DEPTH(64),
      .WIDTH(64)
  ) u_flops_limit (
      .clk        (clk),
      .rst_n      (rst_n),
      .case_done  (case_done[1]),
      .case_errors(case_errors[1])
  );

  tb_cghn_ram_1p_case #(
      .DEPTH(512),
      .WIDTH(8)
  ) u_narrow_one (
      .clk        (clk),
      .rst_n      (rst_n),
      .case_done  (case_done[2]),
      .case_errors(case_errors[2])
  );

  tb_cghn_ram_1p_case #(
      .DEPTH(64),
      .WIDTH(128)
  ) u_wide_one (
      .clk        (clk),
      .rst_n      (rst_n),
      .case_done  (case_done[3]),
      .case_errors(case_errors[3])
  );

  tb_cghn_ram_1p_case #(
      .DEPTH(512),
      .WIDTH(256)
  ) u_wide_two_deep (
      .clk        (clk),
      .rst_n      (rst_n),
      .case_done  (case_done[4]),
      .case_errors(case_errors[4])
  );

  tb_cghn_ram_1p_case #(
      .DEPTH(768),
      .WIDTH(256)
  ) u_wide_three_deep (
      .clk        (clk),
      .rst_n      (rst_n),
      .case_done  (case_done[5]),
      .case_errors(case_errors[5])
  );

  tb_cghn_ram_1p_case #(
      .DEPTH(1024),
      .WIDTH(736)
  ) u_wide_tiled (
      .clk        (clk),
      .rst_n      (rst_n),
      .case_done  (case_done[6]),
      .case_errors(case_errors[6])
  );

  tb_cghn_ram_1p_case #(
      .DEPTH(1024),
      .WIDTH(12)
  ) u_narrow_tiled (
      .clk        (clk),
      .rst_n      (rst_n),
      .case_done  (case_done[7]),
      .case_errors(case_errors[7])
  );

  initial begin
    int errors;
    wait (&case_done);
    errors = 0;
    foreach (case_errors[i]) errors += case_errors[i];
    if (errors != 0) begin
      $fatal(1, "FAIL tb_cghn_ram_1p: %0d errors", errors);
    end
    $display("PASS tb_cghn_ram_1p");
    $finish;
  end

  initial begin
    #10_000_000;
    $fatal(1, "FAIL tb_cghn_ram_1p: timeout");
  end

endmodule
