// ============================================================================
// cghn_fifo_props.sv : FIFO ordering and occupancy properties
// ============================================================================

module cghn_fifo_props #(
    parameter int unsigned DEPTH = 4,
    parameter int unsigned WIDTH = 32
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       push_valid,
    input logic                       push_ready,
    input logic [          WIDTH-1:0] push_data,
    input logic                       pop_valid,
    input logic                       pop_ready,
    input logic [          WIDTH-1:0] pop_data,
    input logic [$clog2(DEPTH+1)-1:0] count
);

  localparam int unsigned COUNT_WIDTH = $clog2(DEPTH + 1);

  logic                   push_fire;
  logic                   pop_fire;
  logic                   mark_push;
  logic                   mark_live_q;
  logic [COUNT_WIDTH-1:0] mark_ahead_q;
  logic [      WIDTH-1:0] mark_data_q;
  logic                   mark_leaves;
  logic                   first_q;

  // Left undriven, so the solver chooses it freely in every cycle
  logic                   mark_pick;

  assign push_fire   = push_valid && push_ready;
  assign pop_fire    = pop_valid && pop_ready;
  assign mark_push   = push_fire && mark_pick && !mark_live_q;
  assign mark_leaves = mark_live_q && pop_fire && (mark_ahead_q == '0);

  // ==========================================================================
  // Environment
  // ==========================================================================

  initial first_q = 1'b1;

  always_ff @(posedge clk) begin
    first_q <= 1'b0;
  end

  always_comb begin
    assume (rst_n == !first_q);
  end

  // ==========================================================================
  // Marked entry
  // ==========================================================================

  // One pushed entry is followed with the count of entries ahead of it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mark_live_q  <= 1'b0;
      mark_ahead_q <= '0;
    end else if (mark_push) begin
      mark_live_q  <= 1'b1;
      mark_ahead_q <= count - COUNT_WIDTH'(pop_fire);
    end else if (mark_leaves) begin
      mark_live_q <= 1'b0;
    end else if (mark_live_q && pop_fire) begin
      mark_ahead_q <= mark_ahead_q - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (mark_push) begin
      mark_data_q <= push_data;
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  always_comb begin
    if (rst_n) begin
      assert (32'(count) <= DEPTH);
      assert (pop_valid == (count != '0));
      assert (push_ready == (32'(count) != DEPTH));
      if (mark_live_q) begin
        assert (mark_ahead_q < count);
      end
      if (mark_leaves) begin
        assert (pop_data == mark_data_q);
      end
    end
  end

endmodule

bind cghn_fifo cghn_fifo_props #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
) u_cghn_fifo_props (
    .clk       (clk),
    .rst_n     (rst_n),
    .push_valid(push_valid),
    .push_ready(push_ready),
    .push_data (push_data),
    .pop_valid (pop_valid),
    .pop_ready (pop_ready),
    .pop_data  (pop_data),
    .count     (count)
);
