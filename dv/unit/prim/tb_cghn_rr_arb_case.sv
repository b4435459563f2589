// ============================================================================
// tb_cghn_rr_arb_case.sv : one size of the round-robin arbiter test
// ============================================================================

module tb_cghn_rr_arb_case #(
    parameter int unsigned N      = 4,
    parameter int unsigned CYCLES = 5000
) (
    input  logic clk,
    input  logic rst_n,
    output logic case_done,
    output int   case_errors
);

  localparam int unsigned INDEX_WIDTH = $clog2(N);
  localparam int unsigned PHASE_CYCLES = 250;

  logic [          N-1:0] arb_req;
  logic                   arb_advance;
  logic [          N-1:0] arb_gnt;
  logic [INDEX_WIDTH-1:0] arb_gnt_index;

  cghn_rr_arb #(
      .N(N)
  ) u_arb (
      .clk          (clk),
      .rst_n        (rst_n),
      .arb_req      (arb_req),
      .arb_advance  (arb_advance),
      .arb_gnt      (arb_gnt),
      .arb_gnt_index(arb_gnt_index)
  );

  task automatic fail(input string message);
    case_errors++;
    if (case_errors <= 10) begin
      $error("rr_arb N %0d: %s", N, message);
    end
  endtask

  initial begin
    int unsigned pointer;
    int unsigned expected;
    int unsigned request_percent;
    int unsigned grants_waited[N];
    int unsigned worst_wait;
    case_done   = 1'b0;
    case_errors = 0;
    arb_req     = '0;
    arb_advance = 1'b0;
    pointer     = 0;
    worst_wait  = 0;
    foreach (grants_waited[i]) grants_waited[i] = 0;
    wait (rst_n);
    @(negedge clk);

    for (int unsigned n = 0; n < CYCLES; n++) begin
      if (n % PHASE_CYCLES == 0) begin
        request_percent = $urandom_range(100, 5);
      end

      // A request stays up until its grant is taken.
      for (int unsigned i = 0; i < N; i++) begin
        if (!arb_req[i] && $urandom_range(99) < request_percent) begin
          arb_req[i] = 1'b1;
        end
      end
      arb_advance = $urandom_range(3) != 0;
      #1;

      // Reference: first requester at or after the pointer
      expected = N;
      for (int unsigned k = 0; k < N; k++) begin
        if (expected == N && arb_req[(pointer+k)%N]) begin
          expected = (pointer + k) % N;
        end
      end
      if (expected == N) begin
        if (arb_gnt !== '0) begin
          fail($sformatf("grant %b without request", arb_gnt));
        end
      end else if (arb_gnt !== N'(1) << expected || arb_gnt_index !== INDEX_WIDTH'(expected)) begin
        fail($sformatf("grant %b index %0d, expected %0d", arb_gnt, arb_gnt_index, expected));
      end

      // Fairness: no requester sees N grants go to others
      if (arb_advance && expected != N) begin
        for (int unsigned i = 0; i < N; i++) begin
          if (i == expected) begin
            grants_waited[i] = 0;
          end else if (arb_req[i]) begin
            grants_waited[i]++;
            if (grants_waited[i] >= N) begin
              fail($sformatf("requester %0d waited %0d grants", i, grants_waited[i]));
            end
            if (grants_waited[i] > worst_wait) begin
              worst_wait = grants_waited[i];
            end
          end
        end
        pointer = (expected + 1) % N;
      end

      @(negedge clk);
      if (arb_advance && expected != N) begin
        arb_req[expected] = 1'b0;
      end
    end

    if (worst_wait != N - 1) begin
      fail($sformatf("worst wait %0d grants, expected %0d under full load", worst_wait, N - 1));
    end
    arb_req     = '0;
    arb_advance = 1'b0;
    case_done   = 1'b1;
  end

endmodule
