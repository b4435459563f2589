// ============================================================================
// cghn_rr_arb.sv : mask-based round-robin arbiter
// ============================================================================

module cghn_rr_arb #(
    parameter int unsigned N = 4
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic [        N-1:0] arb_req,
    input  logic                 arb_advance,
    output logic [        N-1:0] arb_gnt,
    output logic [$clog2(N)-1:0] arb_gnt_index
);

  localparam int unsigned NARROW_MAX = 16;

  logic [        N-1:0] priority_mask_q;
  logic [        N-1:0] masked_req;
  logic                 masked_found;
  logic [        N-1:0] masked_gnt;
  logic [$clog2(N)-1:0] masked_index;
  logic [        N-1:0] unmasked_gnt;
  logic [$clog2(N)-1:0] unmasked_index;
  logic [        N-1:0] grant_prefix;
  // A grant exists whenever a request does
  /* verilator lint_off UNUSEDSIGNAL */
  (* unused *)logic                 unmasked_found;
  /* verilator lint_on UNUSEDSIGNAL */

  if (N < 2) begin : g_size_check
    $error("cghn_rr_arb needs N of at least 2");
  end

  // ==========================================================================
  // Grant
  // ==========================================================================

  // Lowest requester at or above the pointer, else lowest requester
  assign masked_req = arb_req & priority_mask_q;

  // Wide arbiters take the log-depth pick, because the increment form is a
  // ripple chain across the vector. Arbiters of up to 16 requesters keep the
  // increment form that they were timed with.
  if (N > NARROW_MAX) begin : g_wide

    logic [N-1:0] masked_prefix;
    logic [N-1:0] unmasked_prefix;

    cghn_first_one_prefix #(
        .N(N)
    ) u_masked (
        .first_vector(masked_req),
        .first_found (masked_found),
        .first_onehot(masked_gnt),
        .first_index (masked_index)
    );

    cghn_first_one_prefix #(
        .N(N)
    ) u_unmasked (
        .first_vector(arb_req),
        .first_found (unmasked_found),
        .first_onehot(unmasked_gnt),
        .first_index (unmasked_index)
    );

    // Set requests at or below each position
    always_comb begin
      masked_prefix   = masked_req;
      unmasked_prefix = arb_req;
      for (int unsigned shift = 1; shift < N; shift = shift * 2) begin
        masked_prefix   = masked_prefix | (masked_prefix << shift);
        unmasked_prefix = unmasked_prefix | (unmasked_prefix << shift);
      end
    end

    // The prefix of the chosen request vector equals the grant prefix. It is
    // taken from the requests so that the pointer does not wait for the
    // grant select.
    assign grant_prefix = masked_found ? masked_prefix : unmasked_prefix;

  end else begin : g_narrow

    cghn_first_one #(
        .N(N)
    ) u_masked (
        .first_vector(masked_req),
        .first_found (masked_found),
        .first_onehot(masked_gnt),
        .first_index (masked_index)
    );

    cghn_first_one #(
        .N(N)
    ) u_unmasked (
        .first_vector(arb_req),
        .first_found (unmasked_found),
        .first_onehot(unmasked_gnt),
        .first_index (unmasked_index)
    );

    // The grant and every bit above it, as a prefix OR of log depth. A
    // subtract here gave a ripple chain that failed timing at 128 entries.
    always_comb begin
      grant_prefix = arb_gnt;
      for (int unsigned shift = 1; shift < N; shift = shift * 2) begin
        grant_prefix = grant_prefix | (grant_prefix << shift);
      end
    end

  end

  assign arb_gnt       = masked_found ? masked_gnt : unmasked_gnt;
  assign arb_gnt_index = masked_found ? masked_index : unmasked_index;

  // ==========================================================================
  // Pointer
  // ==========================================================================

  // The mask keeps the requesters above the last taken grant.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      priority_mask_q <= '1;
    end else if (arb_advance && (arb_req != '0)) begin
      priority_mask_q <= grant_prefix << 1;
    end
  end

endmodule
