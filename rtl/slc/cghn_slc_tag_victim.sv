// ============================================================================
// cghn_slc_tag_victim.sv : victim way and aging of one allocation
// ============================================================================

module cghn_slc_tag_victim
  import cghn_slc_pkg::*;
(
    input  way_vec_t victim_allowed,
    input  way_vec_t victim_valid,
    input  way_vec_t victim_own,
    input  way_vec_t victim_rrpv_high,
    input  way_vec_t victim_rrpv_low,
    input  logic     victim_at_limit,
    output logic     victim_found,
    output way_vec_t victim_onehot,
    output way_t     victim_way,
    output way_vec_t victim_age_ways,
    output rrpv_t    victim_age
);

  way_vec_t free_ways;
  logic     use_free;
  way_vec_t ranked_ways;
  logic     max_high;
  logic     max_low;
  way_vec_t top_high_ways;
  way_vec_t top_ways;
  way_vec_t pick_ways;

  // ==========================================================================
  // Candidates
  // ==========================================================================

  // At the limit only the partition's own valid lines qualify, because an
  // invalid way would raise its occupancy.
  assign free_ways     = victim_allowed & ~victim_valid;
  assign use_free      = !victim_at_limit && free_ways != '0;
  assign ranked_ways   = victim_allowed & victim_valid & (victim_at_limit ? victim_own : '1);

  // ==========================================================================
  // Highest re-reference value
  // ==========================================================================

  // One OR level per bit, high bit first
  assign max_high      = (ranked_ways & victim_rrpv_high) != '0;
  assign top_high_ways = max_high ? ranked_ways & victim_rrpv_high : ranked_ways;
  assign max_low       = (top_high_ways & victim_rrpv_low) != '0;
  assign top_ways      = max_low ? top_high_ways & victim_rrpv_low : top_high_ways;

  // ==========================================================================
  // Pick
  // ==========================================================================

  assign pick_ways     = use_free ? free_ways : top_ways;

  cghn_first_one_prefix #(
      .N(WAYS)
  ) u_pick (
      .first_vector(pick_ways),
      .first_found (victim_found),
      .first_onehot(victim_onehot),
      .first_index (victim_way)
  );

  // Every ranked way ages by the distance of the highest value to the top
  assign victim_age_ways = use_free ? '0 : ranked_ways;
  assign victim_age      = ~{max_high, max_low};

endmodule
