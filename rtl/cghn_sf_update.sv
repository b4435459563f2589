// ============================================================================
// cghn_sf_update.sv : update op applied to its recorded way
// ============================================================================

module cghn_sf_update
  import cghn_pkg::*;
(
    input  sf_entry_t  update_entry,
    input  cl_vec_t    update_holders,
    input  logic       update_poisoned,
    input  sf_update_t update_change,
    input  cl_vec_t    update_fenced,
    output sf_entry_t  update_new_entry
);

  sf_entry_t changed;
  sf_entry_t poisoned_entry;
  sf_entry_t normalized;
  logic      owner_fenced;

  // Clear, then state and owner, then add
  always_comb begin
    changed          = update_entry;
    changed.presence = update_holders & ~update_change.clear;
    if (update_change.set_state) begin
      changed.state = update_change.state;
    end
    if (update_change.set_owner) begin
      changed.owner = update_change.owner;
    end
    if (update_change.add) begin
      changed.presence = changed.presence | cl_onehot(update_change.add_cluster);
    end
  end

  // Poison in place: the entry stays owned with its owner bit clear.
  always_comb begin
    poisoned_entry          = changed;
    poisoned_entry.state    = (changed.state == SF_OW) ? SF_OW : SF_UQ;
    poisoned_entry.presence = changed.presence & ~cl_onehot(changed.owner);
  end

  // An update built before its owner was fenced reaches the entry after the
  // fence. The fence took the owner's line, so the entry stays owned with the
  // owner bit clear, as the fence walk leaves it, and is not normalized away.
  assign owner_fenced = (changed.state inside {SF_UQ, SF_OW}) && cl_bit(
      update_fenced & ~update_change.clear, changed.owner
  );

  cghn_sf_norm u_norm (
      .norm_entry_in (changed),
      .norm_exempt   ((update_poisoned && !update_change.set_state) || owner_fenced),
      .norm_entry_out(normalized)
  );

  assign update_new_entry = update_change.poison ? poisoned_entry : normalized;

endmodule
