// ============================================================================
// cghn_rr_arb_props.sv : arbiter grant shape and fairness properties
// ============================================================================

module cghn_rr_arb_props #(
    parameter int unsigned N = 4
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic [        N-1:0] arb_req,
    input logic                 arb_advance,
    input logic [        N-1:0] arb_gnt,
    input logic [$clog2(N)-1:0] arb_gnt_index
);

  localparam int unsigned INDEX_WIDTH = $clog2(N);
  localparam int unsigned WAIT_WIDTH = $clog2(N + 1);

  logic                   first_q;
  logic                   watch_req;
  logic                   watch_gnt;
  logic [ WAIT_WIDTH-1:0] watch_wait_q;
  logic [INDEX_WIDTH-1:0] watch_index;


  assign watch_req = arb_req[watch_index];
  assign watch_gnt = arb_gnt[watch_index];

  // ==========================================================================
  // Environment
  // ==========================================================================

  initial first_q = 1'b1;

  always_ff @(posedge clk) begin
    first_q <= 1'b0;
  end

  // Unreset and never loaded, so the solver picks it once for the whole run
  always_ff @(posedge clk) begin
    watch_index <= watch_index;
  end

  always_comb begin
    assume (rst_n == !first_q);
    assume (32'(watch_index) < N);
  end

  // ==========================================================================
  // Grants taken by others while the watched requester waits
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watch_wait_q <= '0;
    end else if (!watch_req || (arb_advance && watch_gnt)) begin
      watch_wait_q <= '0;
    end else if (arb_advance) begin
      watch_wait_q <= watch_wait_q + 1'b1;
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  always_comb begin
    if (rst_n) begin
      assert ((arb_gnt & (arb_gnt - 1'b1)) == '0);
      assert ((arb_gnt & ~arb_req) == '0);
      assert ((arb_req != '0) == (arb_gnt != '0));
      assert ((arb_gnt == '0) || arb_gnt[arb_gnt_index]);
      assert (32'(watch_wait_q) < N);
    end
  end

endmodule

bind cghn_rr_arb cghn_rr_arb_props #(
    .N(N)
) u_cghn_rr_arb_props (
    .clk          (clk),
    .rst_n        (rst_n),
    .arb_req      (arb_req),
    .arb_advance  (arb_advance),
    .arb_gnt      (arb_gnt),
    .arb_gnt_index(arb_gnt_index)
);
