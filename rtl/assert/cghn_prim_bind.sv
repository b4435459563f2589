// ============================================================================
// cghn_prim_bind.sv : checker binds for the shared primitives
// ============================================================================

bind cghn_fifo cghn_fifo_chk #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
) u_cghn_fifo_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .push_valid(push_valid),
    .push_ready(push_ready),
    .pop_valid (pop_valid),
    .pop_ready (pop_ready),
    .pop_data  (pop_data),
    .count     (count)
);

bind cghn_credit cghn_credit_chk #(
    .MAX(MAX)
) u_cghn_credit_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .credit_clear (credit_clear),
    .credit_return(credit_return),
    .credit_take  (credit_take),
    .credit_count (credit_count),
    .credit_avail (credit_avail)
);

bind cghn_rr_arb cghn_rr_arb_chk #(
    .N(N)
) u_cghn_rr_arb_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .arb_req      (arb_req),
    .arb_advance  (arb_advance),
    .arb_gnt      (arb_gnt),
    .arb_gnt_index(arb_gnt_index)
);

bind cghn_ram_1p cghn_ram_1p_chk #(
    .DEPTH(DEPTH)
) u_cghn_ram_1p_chk (
    .clk     (clk),
    .rst_n   (rst_n),
    .ram_en  (ram_en),
    .ram_we  (ram_we),
    .ram_addr(ram_addr)
);

bind cghn_ram_1r1w cghn_ram_1r1w_chk #(
    .DEPTH(DEPTH)
) u_cghn_ram_1r1w_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .ram_we   (ram_we),
    .ram_waddr(ram_waddr),
    .ram_re   (ram_re),
    .ram_raddr(ram_raddr)
);
