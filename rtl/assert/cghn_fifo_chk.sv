// ============================================================================
// cghn_fifo_chk.sv : assertions for the synchronous FIFO
// ============================================================================

module cghn_fifo_chk #(
    parameter int unsigned DEPTH = 4,
    parameter int unsigned WIDTH = 32
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       push_valid,
    input logic                       push_ready,
    input logic                       pop_valid,
    input logic                       pop_ready,
    input logic [          WIDTH-1:0] pop_data,
    input logic [$clog2(DEPTH+1)-1:0] count
);

  // The disable iff samples the asynchronous reset, not a flop input.
  /* verilator lint_off SYNCASYNCNET */

  localparam int unsigned COUNT_WIDTH = $clog2(DEPTH + 1);

  logic                   push_fire;
  logic                   pop_fire;
  logic                   full;
  logic                   stalled;
  logic [            4:0] control;
  logic [COUNT_WIDTH-1:0] count_expected_q;

  assign push_fire = push_valid && push_ready;
  assign pop_fire  = pop_valid && pop_ready;
  assign full      = 32'(count) == DEPTH;
  assign stalled   = pop_valid && !pop_ready;
  assign control   = {push_valid, push_ready, pop_valid, pop_ready, ^count};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_expected_q <= '0;
    end else begin
      count_expected_q <= count + COUNT_WIDTH'(push_fire) - COUNT_WIDTH'(pop_fire);
    end
  end

  // Control known
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(control))
  else $error("cghn_fifo: unknown control");

  // Occupancy
  assert property (@(posedge clk) disable iff (!rst_n) 32'(count) <= DEPTH)
  else $error("cghn_fifo: count above DEPTH");

  assert property (@(posedge clk) disable iff (!rst_n) count == count_expected_q)
  else $error("cghn_fifo: count step");

  assert property (@(posedge clk) disable iff (!rst_n) push_fire |-> !full || pop_fire)
  else $error("cghn_fifo: push when full");

  assert property (@(posedge clk) disable iff (!rst_n) pop_fire |-> count != 0)
  else $error("cghn_fifo: pop when empty");

  assert property (@(posedge clk) disable iff (!rst_n) pop_valid == (count != 0))
  else $error("cghn_fifo: pop_valid disagrees with count");

  // Head held while stalled
  assert property (@(posedge clk) disable iff (!rst_n) stalled |=> pop_valid && $stable(pop_data))
  else $error("cghn_fifo: head changed while stalled");

endmodule
