// ============================================================================
// cghn_first_one.sv : lowest set bit as one-hot and index
// ============================================================================

module cghn_first_one #(
    parameter int unsigned N = 4
) (
    input  logic [                    N-1:0] first_vector,
    output logic                             first_found,
    output logic [                    N-1:0] first_onehot,
    output logic [$clog2(N > 1 ? N : 2)-1:0] first_index
);

  localparam int unsigned INDEX_WIDTH = $clog2(N > 1 ? N : 2);

  // ==========================================================================
  // Pick
  // ==========================================================================

  assign first_found  = first_vector != '0;
  assign first_onehot = first_vector & (~first_vector + N'(1'b1));

  // OR of the indices of a one-hot vector, with no priority chain
  always_comb begin
    first_index = '0;
    for (int unsigned i = 0; i < N; i++) begin
      if (first_onehot[i]) begin
        first_index = first_index | INDEX_WIDTH'(i);
      end
    end
  end

endmodule
