// ============================================================================
// cghn_slc_data_queue.sv : in-order op queue of one data bank
// ============================================================================

module cghn_slc_data_queue #(
    parameter int unsigned DEPTH  = 16,
    parameter int unsigned PUSHES = 4,
    parameter int unsigned WIDTH  = 16
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic [         PUSHES-1:0] push_valid,
    input  logic [          WIDTH-1:0] push_data [PUSHES],
    output logic                       pop_valid,
    input  logic                       pop_ready,
    output logic [          WIDTH-1:0] pop_data,
    output logic [$clog2(DEPTH+1)-1:0] count
);

  localparam int unsigned POINTER_W = $clog2(DEPTH);
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  typedef logic [POINTER_W-1:0] pointer_t;

  logic     [  WIDTH-1:0] storage         [ DEPTH];
  pointer_t               write_pointer_q;
  pointer_t               read_pointer_q;
  pointer_t               push_slot       [PUSHES];
  logic     [COUNT_W-1:0] push_total;
  logic     [  WIDTH-1:0] push_first;
  logic     [  WIDTH-1:0] head_q;
  logic                   head_from_push;
  logic                   pop_fire;

  if ((DEPTH < 2) || ((DEPTH & (DEPTH - 1)) != 0)) begin : g_depth_check
    $error("cghn_slc_data_queue needs DEPTH to be a power of two");
  end

  // ==========================================================================
  // Push slots
  // ==========================================================================

  // The valid pushes of a cycle take consecutive slots in port order. The
  // queue does not refuse a push, because the bank room signals keep every
  // sender within the free slots.
  always_comb begin
    push_total = '0;
    for (int unsigned i = 0; i < PUSHES; i++) begin
      push_slot[i] = write_pointer_q + POINTER_W'(push_total);
      push_total   = push_total + COUNT_W'(push_valid[i]);
    end
  end

  // ==========================================================================
  // Storage
  // ==========================================================================

  for (genvar s = 0; s < DEPTH; s++) begin : g_slot
    always_ff @(posedge clk) begin
      for (int unsigned i = 0; i < PUSHES; i++) begin
        if (push_valid[i] && (push_slot[i] == POINTER_W'(s))) begin
          storage[s] <= push_data[i];
        end
      end
    end
  end

  // ==========================================================================
  // Head
  // ==========================================================================

  // The head sits in a register, so the bank address does not wait for the
  // storage read. The entry behind it is read from the storage a cycle early
  // and taken on a pop, and a queue that runs empty takes its first push.
  always_comb begin
    push_first = push_data[PUSHES-1];
    for (int i = PUSHES - 1; i >= 0; i--) begin
      if (push_valid[i]) begin
        push_first = push_data[i];
      end
    end
  end

  assign head_from_push = (count == '0) || ((count == COUNT_W'(1)) && pop_fire);

  always_ff @(posedge clk) begin
    if (head_from_push) begin
      head_q <= push_first;
    end else if (pop_fire) begin
      head_q <= storage[read_pointer_q+1'b1];
    end
  end

  assign pop_valid = count != '0;
  assign pop_data  = head_q;
  assign pop_fire  = pop_valid && pop_ready;

  // ==========================================================================
  // Pointers and count
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_pointer_q <= '0;
    end else if (push_total != '0) begin
      write_pointer_q <= write_pointer_q + POINTER_W'(push_total);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_pointer_q <= '0;
    end else if (pop_fire) begin
      read_pointer_q <= read_pointer_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count <= '0;
    end else if ((push_total != '0) || pop_fire) begin
      count <= count + push_total - COUNT_W'(pop_fire);
    end
  end

endmodule
