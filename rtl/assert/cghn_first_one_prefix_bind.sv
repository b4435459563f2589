// ============================================================================
// cghn_first_one_prefix_bind.sv : prefix pick checker binds
// ============================================================================

// The prefix pick has no clock, so its checkers are bound into the arbiter
// that holds it and sample on the arbiter's clock. An arbiter of up to
// NARROW_MAX requesters takes the increment pick and is not checked.
bind cghn_rr_arb cghn_first_one_prefix_chk #(
    .N      (N),
    .CHECKED(N > NARROW_MAX)
) u_masked_prefix_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .first_vector(masked_req),
    .first_found (masked_found),
    .first_onehot(masked_gnt),
    .first_index (masked_index)
);

bind cghn_rr_arb cghn_first_one_prefix_chk #(
    .N      (N),
    .CHECKED(N > NARROW_MAX)
) u_unmasked_prefix_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .first_vector(arb_req),
    .first_found (unmasked_found),
    .first_onehot(unmasked_gnt),
    .first_index (unmasked_index)
);
