// ============================================================================
// tb_cghn_first_one_case.sv : one size of the lowest-set-bit test
// ============================================================================

module tb_cghn_first_one_case #(
    parameter int unsigned N       = 4,
    parameter int unsigned VECTORS = 4096
) (
    output logic case_done,
    output int   case_errors
);

  localparam int unsigned INDEX_WIDTH = $clog2(N > 1 ? N : 2);
  localparam bit EXHAUSTIVE = N <= 12;

  logic [          N-1:0] first_vector;
  logic                   first_found;
  logic [          N-1:0] first_onehot;
  logic [INDEX_WIDTH-1:0] first_index;

  cghn_first_one #(
      .N(N)
  ) u_first (
      .first_vector(first_vector),
      .first_found (first_found),
      .first_onehot(first_onehot),
      .first_index (first_index)
  );

  task automatic fail(input string message);
    case_errors++;
    if (case_errors <= 10) begin
      $error("first_one N %0d: %s", N, message);
    end
  endtask

  // Reference by a plain scan from bit 0
  task automatic check();
    logic [          N-1:0] expected_onehot;
    logic [INDEX_WIDTH-1:0] expected_index;
    bit                     expected_found;
    expected_onehot = '0;
    expected_index  = '0;
    expected_found  = 1'b0;
    for (int unsigned i = 0; i < N; i++) begin
      if (first_vector[i] && !expected_found) begin
        expected_found     = 1'b1;
        expected_onehot[i] = 1'b1;
        expected_index     = INDEX_WIDTH'(i);
      end
    end
    #1;
    if ($isunknown({first_found, first_onehot, first_index})) begin
      fail($sformatf("unknown output for %b", first_vector));
    end else if (first_found !== expected_found) begin
      fail($sformatf("found %b for %b", first_found, first_vector));
    end else if (first_onehot !== expected_onehot) begin
      fail($sformatf("one-hot %b for %b, expected %b", first_onehot, first_vector, expected_onehot
           ));
    end else if (first_index !== expected_index) begin
      fail($sformatf("index %0d for %b, expected %0d", first_index, first_vector, expected_index));
    end
  endtask

  initial begin
    case_done    = 1'b0;
    case_errors  = 0;
    first_vector = '0;

    // Every vector of a small size
    if (EXHAUSTIVE) begin
      for (longint unsigned v = 0; v < (64'd1 << N); v++) begin
        first_vector = N'(v);
        check();
      end
    end else begin
      // Each single bit, each bit with every higher bit set, then random
      for (int unsigned i = 0; i < N; i++) begin
        first_vector    = '0;
        first_vector[i] = 1'b1;
        check();
        first_vector = ~((N'(1) << i) - N'(1));
        check();
      end
      first_vector = '0;
      check();
      for (int unsigned n = 0; n < VECTORS; n++) begin
        for (int unsigned i = 0; i < N; i++) begin
          first_vector[i] = $urandom_range(7) == 0;
        end
        if ($urandom_range(1) == 0) begin
          first_vector &= ~((N'(1) << $urandom_range(N - 1)) - N'(1));
        end
        check();
      end
    end

    case_done = 1'b1;
  end

endmodule
