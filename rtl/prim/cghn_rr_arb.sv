// ============================================================================
// cghn_rr_arb.sv : mask-based round-robin arbiter
// ============================================================================

module cghn_rr_arb #(
    parameter int unsigned N = 4
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic [        N-1:0] arb_req,
    input  logic                 arb_advance,
    output logic [        N-1:0] arb_gnt,
    output logic [$clog2(N)-1:0] arb_gnt_index
);

  localparam int unsigned INDEX_WIDTH = $clog2(N);

  logic [N-1:0] priority_mask_q;
  logic [N-1:0] masked_req;
  logic [N-1:0] masked_gnt;
  logic [N-1:0] unmasked_gnt;

  if (N < 2) begin : g_size_check
    $error("cghn_rr_arb needs N of at least 2");
  end

  // ==========================================================================
  // Grant
  // ==========================================================================

  // Lowest requester at or above the pointer, else lowest requester
  assign masked_req   = arb_req & priority_mask_q;
  assign masked_gnt   = masked_req & (~masked_req + {{(N-1){1'b0}}, 1'b1});
  assign unmasked_gnt = arb_req & (~arb_req + {{(N-1){1'b0}}, 1'b1});
  assign arb_gnt      = (masked_req != '0) ? masked_gnt : unmasked_gnt;

  always_comb begin
    arb_gnt_index = '0;
    for (int unsigned i = 0; i < N; i++) begin
      if (arb_gnt[i]) begin
        arb_gnt_index = arb_gnt_index | INDEX_WIDTH'(i);
      end
    end
  end

  // ==========================================================================
  // Pointer
  // ==========================================================================

  // The mask keeps the requesters above the last taken grant.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      priority_mask_q <= '1;
    end else if (arb_advance && (arb_req != '0)) begin
      priority_mask_q <= ~(arb_gnt | (arb_gnt - 1'b1));
    end
  end

endmodule
