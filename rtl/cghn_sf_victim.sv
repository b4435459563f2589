// ============================================================================
// cghn_sf_victim.sv : snoop filter victim choice and round-robin pointer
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
    input  way_vec_t victim_recent,
    input  way_vec_t victim_pinned,
    input  logic     victim_advance,
    output logic     victim_found,
    output way_t     victim_way,
    output logic     victim_set_full
);

  way_vec_t candidates;
  way_vec_t tier_free;
  way_vec_t tier_sc;
  way_vec_t tier_uq;
  way_vec_t tier_ow;
  way_vec_t rr_upper;
  way_vec_t rr_pick;
  way_t     rr_pointer_q;

  function automatic way_t first_way(way_vec_t ways);
    first_way = '0;
    for (int w = SF_WAYS - 1; w >= 0; w--) begin
      if (ways[w]) begin
        first_way = way_t'(w);
      end
    end
  endfunction

  // Tiers
  assign candidates = ~victim_pinned & ~victim_poisoned;
  assign tier_free  = candidates & victim_free;
  assign tier_sc    = candidates & victim_sc & ~victim_recent;
  assign tier_uq    = candidates & victim_uq & ~victim_recent;
  assign tier_ow    = candidates & victim_ow & ~victim_recent;

  // Round robin over the rest, from the pointer upward
  assign rr_upper   = candidates & ~((way_vec_t'(1) << rr_pointer_q) - way_vec_t'(1));
  assign rr_pick    = (rr_upper != '0) ? rr_upper : candidates;

  always_comb begin
    if (tier_free != '0) begin
      victim_way = first_way(tier_free);
    end else if (tier_sc != '0) begin
      victim_way = first_way(tier_sc);
    end else if (tier_uq != '0) begin
      victim_way = first_way(tier_uq);
    end else if (tier_ow != '0) begin
      victim_way = first_way(tier_ow);
    end else begin
      victim_way = first_way(rr_pick);
    end
  end

  // A set whose every way is poisoned can never allocate. A pinned healthy
  // way frees up at the retirement that pins it, so that request parks.
  assign victim_found    = candidates != '0;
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
