// ============================================================================
// cghn_rst_sync.sv : reset synchronizer, asynchronous assertion
// ============================================================================

module cghn_rst_sync #(
    parameter int unsigned STAGES = 2
) (
    input  logic clk,
    input  logic rst_n,
    output logic sync_rst_n
);

  if (STAGES < 2) begin : g_stages_check
    $error("cghn_rst_sync needs at least two stages");
  end

  localparam int unsigned CHAIN_WIDTH = STAGES - 1;

  // The first stage can go metastable when rst_n rises near a clock edge, so
  // the release is taken from the last stage only.
  logic [CHAIN_WIDTH-1:0] sync_chain_q;
  logic                   sync_release_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sync_chain_q <= '0;
    end else begin
      sync_chain_q <= CHAIN_WIDTH'({sync_chain_q, 1'b1});
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sync_release_q <= 1'b0;
    end else begin
      sync_release_q <= sync_chain_q[CHAIN_WIDTH-1];
    end
  end

  assign sync_rst_n = sync_release_q;

endmodule
