// ============================================================================
// cghn_slc_trk_lock.sv : way lock CAM over request and walk entries
// ============================================================================

module cghn_slc_trk_lock
  import cghn_slc_pkg::*;
(
    input  logic     tag_trk_lock_valid,
    input  set_t     tag_trk_lock_set,
    input  ent_vec_t holder_lock,
    input  set_t     holder_set        [ENT_DEPTH],
    input  way_t     holder_way        [ENT_DEPTH],
    output way_vec_t trk_tag_lock_ways
);

  // ==========================================================================
  // Compare and OR
  // ==========================================================================

  // The way decode runs beside the set compare, so the path is one compare
  // and the OR tree.
  ent_vec_t set_match;
  way_vec_t holder_ways[ENT_DEPTH];

  always_comb begin
    for (int i = 0; i < ENT_DEPTH; i++) begin
      set_match[i]   = holder_lock[i] && (holder_set[i] == tag_trk_lock_set);
      holder_ways[i] = way_vec_t'(1) << holder_way[i];
    end
  end

  always_comb begin
    trk_tag_lock_ways = '0;
    for (int i = 0; i < ENT_DEPTH; i++) begin
      trk_tag_lock_ways = trk_tag_lock_ways | (set_match[i] ? holder_ways[i] : '0);
    end
    if (!tag_trk_lock_valid) begin
      trk_tag_lock_ways = '0;
    end
  end

endmodule
