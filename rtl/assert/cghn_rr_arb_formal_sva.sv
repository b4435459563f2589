// ============================================================================
// cghn_rr_arb_formal_sva.sv : arbiter fairness properties
// ============================================================================

// The disable iff in these checkers samples the asynchronous reset.
/* verilator lint_off SYNCASYNCNET */

module cghn_rr_arb_formal_sva #(
    parameter int unsigned N = 4
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic [        N-1:0] arb_req,
    input logic                 arb_advance,
    input logic [        N-1:0] arb_gnt,
    input logic [$clog2(N)-1:0] arb_gnt_index
);

  localparam int unsigned WAIT_WIDTH = $clog2(N + 1);

  assert property (@(posedge clk) disable iff (!rst_n) (arb_gnt & (arb_gnt - 1'b1)) == '0)
  else $error("cghn_rr_arb: grant not one-hot");

  assert property (@(posedge clk) disable iff (!rst_n) (arb_gnt & ~arb_req) == '0)
  else $error("cghn_rr_arb: grant without request");

  assert property (@(posedge clk) disable iff (!rst_n) (arb_req != '0) == (arb_gnt != '0))
  else $error("cghn_rr_arb: request without grant");

  assert property (@(posedge clk) disable iff (!rst_n) (arb_gnt != '0) |-> arb_gnt[arb_gnt_index])
  else $error("cghn_rr_arb: index disagrees with grant");

  // Grants taken by others while each requester waits
  for (genvar i = 0; i < N; i++) begin : g_wait
    logic [WAIT_WIDTH-1:0] wait_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wait_q <= '0;
      end else if (!arb_req[i] || (arb_advance && arb_gnt[i])) begin
        wait_q <= '0;
      end else if (arb_advance) begin
        wait_q <= wait_q + 1'b1;
      end
    end

    assert property (@(posedge clk) disable iff (!rst_n) 32'(wait_q) < N)
    else $error("cghn_rr_arb: requester %0d passed over %0d times", i, N);
  end

endmodule

/* verilator lint_on SYNCASYNCNET */
