// ============================================================================
// cghn_sf_victim.sv : snoop filter victim tiers and round-robin pointer
// ============================================================================

module cghn_sf_victim
  import cghn_pkg::*;
(
    input  logic     clk,
    input  logic     rst_n,
    input  way_vec_t victim_free,
    input  way_vec_t victim_sc,
    input  way_vec_t victim_uq,
    input  way_vec_t victim_ow,
    input  way_vec_t victim_poisoned,
    input  way_vec_t victim_touched,
    input  way_vec_t victim_pinned,
    input  logic     victim_advance,
    output logic     victim_found,
    output way_vec_t victim_onehot,
    output way_t     victim_way,
    output logic     victim_set_full
);

  // ==========================================================================
  // Tiers
  // ==========================================================================

  localparam int TIERS = 6;
  localparam int TIER_FREE = 0;
  localparam int TIER_SC_UNTOUCHED = 1;
  localparam int TIER_UQ_UNTOUCHED = 2;
  localparam int TIER_OW_UNTOUCHED = 3;
  localparam int TIER_SC_TOUCHED = 4;
  localparam int TIER_ANY = 5;
  localparam int DOUBLE = 2 * SF_WAYS;

  typedef logic [DOUBLE-1:0] double_vec_t;
  typedef logic [$clog2(DOUBLE)-1:0] double_index_t;
  typedef logic [TIERS-1:0] tier_vec_t;

  way_vec_t      candidates;
  way_vec_t      tier_ways     [TIERS];
  way_vec_t      below_pointer;
  tier_vec_t     tier_found;
  double_vec_t   pick_onehot   [TIERS];
  // The pick's top index bit only tells which half of the doubled vector
  // held the way.
  /* verilator lint_off UNUSEDSIGNAL */
  double_index_t pick_index    [TIERS];
  /* verilator lint_on UNUSEDSIGNAL */
  way_vec_t      tier_onehot   [TIERS];
  tier_vec_t     tier_select;
  way_t          rr_pointer_q;

  assign candidates                   = ~victim_pinned & ~victim_poisoned;
  assign tier_ways[TIER_FREE]         = candidates & victim_free;
  assign tier_ways[TIER_SC_UNTOUCHED] = candidates & victim_sc & ~victim_touched;
  assign tier_ways[TIER_UQ_UNTOUCHED] = candidates & victim_uq & ~victim_touched;
  assign tier_ways[TIER_OW_UNTOUCHED] = candidates & victim_ow & ~victim_touched;
  assign tier_ways[TIER_SC_TOUCHED]   = candidates & victim_sc;
  assign tier_ways[TIER_ANY]          = candidates;

  // ==========================================================================
  // Round-robin pick in each tier
  // ==========================================================================

  // The upper half holds the ways at or above the pointer and the lower half
  // every way, so the lowest set bit of the pair is the next way in
  // round-robin order.
  assign below_pointer                = (way_vec_t'(1) << rr_pointer_q) - way_vec_t'(1);

  for (genvar t = 0; t < TIERS; t++) begin : g_tier
    cghn_first_one #(
        .N(DOUBLE)
    ) u_pick (
        .first_vector({tier_ways[t], tier_ways[t] & ~below_pointer}),
        .first_found (tier_found[t]),
        .first_onehot(pick_onehot[t]),
        .first_index (pick_index[t])
    );

    assign tier_onehot[t] = pick_onehot[t][SF_WAYS-1:0] | pick_onehot[t][DOUBLE-1:SF_WAYS];
  end

  // ==========================================================================
  // First tier with a way
  // ==========================================================================

  // Only the one-hot select is used
  /* verilator lint_off UNUSEDSIGNAL */
  (* unused *)logic                     select_found;
  (* unused *)logic [$clog2(TIERS)-1:0] select_index;
  /* verilator lint_on UNUSEDSIGNAL */

  cghn_first_one #(
      .N(TIERS)
  ) u_select (
      .first_vector(tier_found),
      .first_found (select_found),
      .first_onehot(tier_select),
      .first_index (select_index)
  );

  always_comb begin
    victim_onehot = '0;
    victim_way    = '0;
    for (int t = 0; t < TIERS; t++) begin
      if (tier_select[t]) begin
        victim_onehot = victim_onehot | tier_onehot[t];
        victim_way    = victim_way | way_t'(pick_index[t]);
      end
    end
  end

  // A set whose every way is poisoned can never allocate. A pinned healthy
  // way frees up at the retirement that pins it, so that request parks.
  assign victim_found    = tier_found[TIER_ANY];
  assign victim_set_full = !victim_found && (victim_pinned & ~victim_poisoned) == '0;

  // Pointer moves past every way taken by an allocation
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rr_pointer_q <= '0;
    end else if (victim_advance) begin
      rr_pointer_q <= victim_way + way_t'(1);
    end
  end

endmodule
