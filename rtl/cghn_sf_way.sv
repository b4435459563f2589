// ============================================================================
// cghn_sf_way.sv : per-way classes, fence walk and scrub clear
// ============================================================================

module cghn_sf_way
  import cghn_pkg::*;
(
    input  sf_entry_t way_entry,
    input  cl_vec_t   way_fenced,
    input  cl_vec_t   way_fence_mask,
    input  logic      way_fence_poison,
    input  cl_vec_t   way_scrub_clear,
    output cl_vec_t   way_holders,
    output logic      way_valid,
    output logic      way_free,
    output logic      way_sc,
    output logic      way_uq,
    output logic      way_ow,
    output logic      way_poisoned,
    output sf_entry_t way_walk_entry,
    output sf_entry_t way_clear_entry
);

  logic      owned;
  logic      owner_fenced_out;
  sf_entry_t walk_cleared;
  sf_entry_t scrub_cleared;

  // Classes
  assign way_holders = way_entry.presence & ~way_fenced;
  assign way_valid = way_entry.state != SF_INV;
  assign owned = way_entry.state == SF_UQ || way_entry.state == SF_OW;
  assign way_poisoned = owned && !cl_bit(way_holders, way_entry.owner);
  assign way_free = way_entry.state == SF_INV || (way_entry.state == SF_SC && way_holders == '0);
  assign way_sc = way_entry.state == SF_SC && !way_free;
  assign way_uq = way_entry.state == SF_UQ && !way_poisoned;
  assign way_ow = way_entry.state == SF_OW && !way_poisoned;

  // Fence walk and leave walk
  assign owner_fenced_out = owned && cl_bit(way_fence_mask, way_entry.owner) && way_fence_poison;

  always_comb begin
    walk_cleared          = way_entry;
    walk_cleared.presence = way_holders & ~way_fence_mask;
  end

  cghn_sf_norm u_walk_norm (
      .norm_entry_in (walk_cleared),
      .norm_exempt   (way_poisoned || owner_fenced_out),
      .norm_entry_out(way_walk_entry)
  );

  // Scrub clear
  always_comb begin
    scrub_cleared          = way_entry;
    scrub_cleared.presence = way_holders & ~way_scrub_clear;
  end

  cghn_sf_norm u_clear_norm (
      .norm_entry_in (scrub_cleared),
      .norm_exempt   (way_poisoned),
      .norm_entry_out(way_clear_entry)
  );

endmodule
