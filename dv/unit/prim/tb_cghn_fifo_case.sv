// ============================================================================
// tb_cghn_fifo_case.sv : one size of the FIFO test
// ============================================================================

module tb_cghn_fifo_case #(
    parameter int unsigned DEPTH  = 4,
    parameter int unsigned WIDTH  = 32,
    parameter int unsigned CYCLES = 6000
) (
    input  logic clk,
    input  logic rst_n,
    output logic case_done,
    output int   case_errors
);

  localparam int unsigned COUNT_WIDTH = $clog2(DEPTH + 1);
  localparam int unsigned PHASE_CYCLES = 200;

  logic                   push_valid;
  logic                   push_ready;
  logic [      WIDTH-1:0] push_data;
  logic                   pop_valid;
  logic                   pop_ready;
  logic [      WIDTH-1:0] pop_data;
  logic [COUNT_WIDTH-1:0] count;
  logic [      WIDTH-1:0] reference  [$];

  cghn_fifo #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_fifo (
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

  task automatic fail(input string message);
    case_errors++;
    if (case_errors <= 10) begin
      $error("fifo depth %0d: %s", DEPTH, message);
    end
  endtask

  initial begin
    int unsigned push_percent;
    int unsigned pop_percent;
    int unsigned pushes;
    logic        push_taken;
    int unsigned full_cycles;
    case_done   = 1'b0;
    case_errors = 0;
    push_valid  = 1'b0;
    push_data   = '0;
    pop_ready   = 1'b0;
    pushes      = 0;
    push_taken  = 1'b0;
    full_cycles = 0;
    wait (rst_n);
    @(negedge clk);

    for (int unsigned n = 0; n < CYCLES; n++) begin
      // Load mix per phase
      if (n % PHASE_CYCLES == 0) begin
        push_percent = $urandom_range(100, 10);
        pop_percent  = $urandom_range(100, 10);
      end

      // Outputs against the reference
      if (count !== COUNT_WIDTH'(reference.size())) begin
        fail($sformatf("count %0d, expected %0d", count, reference.size()));
      end
      if (push_ready !== (reference.size() < DEPTH)) begin
        fail("push_ready wrong");
      end
      if (pop_valid !== (reference.size() != 0)) begin
        fail("pop_valid wrong");
      end
      if (reference.size() == DEPTH) begin
        full_cycles++;
      end

      // The sender holds valid and data until accepted.
      if (!push_valid || push_taken) begin
        push_valid = $urandom_range(99) < push_percent;
        push_data  = WIDTH'({$urandom(), $urandom()});
      end
      pop_ready = $urandom_range(99) < pop_percent;

      if (pop_valid && pop_ready) begin
        if (pop_data !== reference[0]) begin
          fail($sformatf("pop %h, expected %h", pop_data, reference[0]));
        end
        void'(reference.pop_front());
      end
      push_taken = push_valid && push_ready;
      if (push_taken) begin
        reference.push_back(push_data);
        pushes++;
      end

      @(negedge clk);
    end

    if (pushes < CYCLES / 8 || full_cycles == 0) begin
      fail($sformatf("%0d pushes and %0d full cycles", pushes, full_cycles));
    end
    push_valid = 1'b0;
    pop_ready  = 1'b0;
    case_done  = 1'b1;
  end

endmodule
