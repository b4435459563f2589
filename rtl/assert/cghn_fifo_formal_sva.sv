// ============================================================================
// cghn_fifo_formal_sva.sv : FIFO order properties
// ============================================================================

// The disable iff in these checkers samples the asynchronous reset.
/* verilator lint_off SYNCASYNCNET */

// The next push after the followed entry leaves is followed in turn.

module cghn_fifo_formal_sva #(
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
  logic                   mark_leaves;
  logic                   mark_live_q;
  logic [COUNT_WIDTH-1:0] mark_ahead_q;
  logic [      WIDTH-1:0] mark_data_q;

  assign push_fire   = push_valid && push_ready;
  assign pop_fire    = pop_valid && pop_ready;
  assign mark_push   = push_fire && !mark_live_q;
  assign mark_leaves = mark_live_q && pop_fire && (mark_ahead_q == '0);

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

  assert property (@(posedge clk) disable iff (!rst_n) push_ready == (32'(count) != DEPTH))
  else $error("cghn_fifo: push_ready disagrees with count");

  assert property (@(posedge clk) disable iff (!rst_n) mark_live_q |-> mark_ahead_q < count)
  else $error("cghn_fifo: followed entry lost");

  assert property (@(posedge clk) disable iff (!rst_n) mark_leaves |-> pop_data == mark_data_q)
  else $error("cghn_fifo: entry left out of order or changed");

endmodule

/* verilator lint_on SYNCASYNCNET */
