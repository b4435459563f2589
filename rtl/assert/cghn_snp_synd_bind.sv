// ============================================================================
// cghn_snp_synd_bind.sv : checker bind for the snoop syndrome slots
// ============================================================================

// Listed apart from the unit binds, because the slot wait bound holds only
// behind the real syndrome log or a receiver that is always ready.
bind cghn_snp_synd cghn_snp_synd_chk #(
    .SLOTS (SLOTS),
    .SLOT_W($bits(slot_t))
) u_cghn_snp_synd_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .slot_event       (slot_event),
    .slot_valid_q     (slot_valid_q),
    .slot_bits        ({slot_q}),
    .slot_take        (slot_take),
    .slot_load        (slot_load),
    .slot_drop        (slot_drop),
    .snp_reg_synd_drop(snp_reg_synd_drop)
);
