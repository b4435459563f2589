// ============================================================================
// cghn_first_one_prefix_chk.sv : prefix pick against the increment pick
// ============================================================================

module cghn_first_one_prefix_chk #(
    parameter int unsigned N       = 4,
    parameter bit          CHECKED = 1'b1
) (
    // An unchecked holder reads none of the inputs.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                             clk,
    input logic                             rst_n,
    input logic [                    N-1:0] first_vector,
    input logic                             first_found,
    input logic [                    N-1:0] first_onehot,
    input logic [$clog2(N > 1 ? N : 2)-1:0] first_index
    /* verilator lint_on UNUSEDSIGNAL */
);

  // The disable iff samples the asynchronous reset, not a flop input.
  /* verilator lint_off SYNCASYNCNET */

  // A holder that takes the increment pick itself is not checked.
  if (CHECKED) begin : g_checked
    logic                             reference_found;
    logic [                    N-1:0] reference_onehot;
    logic [$clog2(N > 1 ? N : 2)-1:0] reference_index;

    // Reference
    cghn_first_one #(
        .N(N)
    ) u_reference (
        .first_vector(first_vector),
        .first_found (reference_found),
        .first_onehot(reference_onehot),
        .first_index (reference_index)
    );

    // Equal results
    assert property (@(posedge clk) disable iff (!rst_n) first_found == reference_found)
    else $error("cghn_first_one_prefix: found %b, increment pick %b", first_found, reference_found);

    assert property (@(posedge clk) disable iff (!rst_n) first_onehot == reference_onehot)
    else
      $error(
          "cghn_first_one_prefix: one-hot %h, increment pick %h", first_onehot, reference_onehot
      );

    assert property (@(posedge clk) disable iff (!rst_n) first_index == reference_index)
    else
      $error("cghn_first_one_prefix: index %0d, increment pick %0d", first_index, reference_index);
  end

endmodule
