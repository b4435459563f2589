// ============================================================================
// cghn_first_one_prefix_props.sv : prefix pick equals the reference pick
// ============================================================================

module cghn_first_one_prefix_props #(
    parameter int unsigned N = 4
) (
    input logic [                    N-1:0] first_vector,
    input logic                             first_found,
    input logic [                    N-1:0] first_onehot,
    input logic [$clog2(N > 1 ? N : 2)-1:0] first_index
);

  logic                             reference_found;
  logic [                    N-1:0] reference_onehot;
  logic [$clog2(N > 1 ? N : 2)-1:0] reference_index;

  // ==========================================================================
  // Reference
  // ==========================================================================

  cghn_first_one #(
      .N(N)
  ) u_reference (
      .first_vector(first_vector),
      .first_found (reference_found),
      .first_onehot(reference_onehot),
      .first_index (reference_index)
  );

  // ==========================================================================
  // Properties
  // ==========================================================================

  always_comb begin
    assert (first_found == reference_found);
    assert (first_onehot == reference_onehot);
    assert (first_index == reference_index);
  end

endmodule

bind cghn_first_one_prefix cghn_first_one_prefix_props #(
    .N(N)
) u_cghn_first_one_prefix_props (
    .first_vector(first_vector),
    .first_found (first_found),
    .first_onehot(first_onehot),
    .first_index (first_index)
);
