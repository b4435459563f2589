// ============================================================================
// cghn_first_one_prefix.sv : lowest set bit by a prefix OR
// ============================================================================

// Same ports and results as cghn_first_one. The increment of that form is a
// ripple chain across a wide vector, so this form is kept for the wide picks
// that sit late in a cycle, and the narrow picks keep the smaller form.
module cghn_first_one_prefix #(
    parameter int unsigned N = 4
) (
    input  logic [                    N-1:0] first_vector,
    output logic                             first_found,
    output logic [                    N-1:0] first_onehot,
    output logic [$clog2(N > 1 ? N : 2)-1:0] first_index
);

  localparam int unsigned INDEX_WIDTH = $clog2(N > 1 ? N : 2);

  logic [N-1:0] lower_prefix;

  // ==========================================================================
  // Pick
  // ==========================================================================

  // Set bits at or below each position, log2(N) levels deep
  always_comb begin
    lower_prefix = first_vector;
    for (int unsigned shift = 1; shift < N; shift = shift * 2) begin
      lower_prefix = lower_prefix | (lower_prefix << shift);
    end
  end

  assign first_found  = first_vector != '0;
  assign first_onehot = first_vector & ~(lower_prefix << 1);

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
