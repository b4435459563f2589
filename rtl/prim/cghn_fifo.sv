// ============================================================================
// cghn_fifo.sv : synchronous FIFO with flop storage
// ============================================================================

module cghn_fifo #(
    parameter int unsigned DEPTH      = 4,
    parameter int unsigned WIDTH      = 32,
    parameter bit          WRITE_FREE = 1'b0
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       push_valid,
    output logic                       push_ready,
    input  logic [          WIDTH-1:0] push_data,
    output logic                       pop_valid,
    input  logic                       pop_ready,
    output logic [          WIDTH-1:0] pop_data,
    output logic [$clog2(DEPTH+1)-1:0] count
);

  localparam int unsigned POINTER_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned COUNT_WIDTH = $clog2(DEPTH + 1);
  localparam logic [POINTER_WIDTH-1:0] LAST_POINTER = POINTER_WIDTH'(DEPTH - 1);

  logic [WIDTH-1:0] storage[DEPTH];
  logic [POINTER_WIDTH-1:0] write_pointer_q;
  logic [POINTER_WIDTH-1:0] read_pointer_q;
  logic push_fire;
  logic pop_fire;
  logic storage_write;

  if (DEPTH < 1) begin : g_depth_check
    $error("cghn_fifo needs DEPTH of at least 1");
  end

  // Push is refused when full even if a pop is taken, so that push_ready
  // does not depend on pop_ready.
  assign push_ready = count != COUNT_WIDTH'(DEPTH);
  assign pop_valid  = count != '0;
  assign pop_data   = storage[read_pointer_q];
  assign push_fire  = push_valid && push_ready;
  assign pop_fire   = pop_valid && pop_ready;

  // ==========================================================================
  // Storage
  // ==========================================================================

  // With WRITE_FREE the free slot at the write pointer takes push_data in
  // every cycle, and only the pointers and count wait for push_valid, so a
  // push_valid that settles late drives no write enable.
  assign storage_write = WRITE_FREE ? push_ready : push_fire;

  always_ff @(posedge clk) begin
    if (storage_write) begin
      storage[write_pointer_q] <= push_data;
    end
  end

  // ==========================================================================
  // Pointers and count
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_pointer_q <= '0;
    end else if (push_fire) begin
      write_pointer_q <= (write_pointer_q == LAST_POINTER) ? '0 : write_pointer_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_pointer_q <= '0;
    end else if (pop_fire) begin
      read_pointer_q <= (read_pointer_q == LAST_POINTER) ? '0 : read_pointer_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count <= '0;
    end else if (push_fire != pop_fire) begin
      count <= push_fire ? count + 1'b1 : count - 1'b1;
    end
  end

endmodule
