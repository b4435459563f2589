// ============================================================================
// cghn_ing_synd_bind.sv : checker bind for the ingress syndrome slots
// ============================================================================

// Listed apart from the unit binds, because the slot wait bound holds only
// behind the real syndrome log or a receiver that is always ready.
bind cghn_ing_synd cghn_ing_synd_chk #(
    .SOURCES(SOURCES)
) u_cghn_ing_synd_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .ing_event_valid_s1(ing_event_valid_s1),
    .slot_valid_q      (slot_valid_q),
    .slot_q            (slot_q),
    .slot_free         (slot_free),
    .slot_load         (slot_load),
    .slot_drop         (slot_drop),
    .ing_reg_synd_drop (ing_reg_synd_drop)
);
