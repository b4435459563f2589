// ============================================================================
// cghn_slc_reg_log.sv : syndrome log with three push ports
// ============================================================================

module cghn_slc_reg_log
  import cghn_slc_pkg::*;
#(
    localparam int unsigned COUNT_W = $clog2(LOG_DEPTH + 1),
    localparam int unsigned LOST_W  = 16
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     ing_reg_log_valid,
    input  log_entry_t               ing_reg_log_entry,
    input  logic                     trk_reg_log_valid,
    input  log_entry_t               trk_reg_log_entry,
    input  logic                     mem_reg_log_valid,
    input  log_entry_t               mem_reg_log_entry,
    input  logic                     log_pop,
    input  logic                     log_lost_clear,
    output log_entry_t               log_head,
    output logic       [COUNT_W-1:0] log_count,
    output logic       [ LOST_W-1:0] log_lost,
    output logic                     log_pushed,
    output logic                     log_dropped
);

  localparam int unsigned PTR_W = $clog2(LOG_DEPTH);
  localparam int unsigned SOURCES = 3;
  localparam int unsigned SOURCE_W = $clog2(SOURCES + 1);
  localparam logic [COUNT_W-1:0] LOG_SLOTS = COUNT_W'(LOG_DEPTH);

  log_entry_t                log_q       [LOG_DEPTH];
  logic       [   PTR_W-1:0] head_q;
  logic       [ COUNT_W-1:0] count_q;
  logic       [ SOURCES-1:0] push_valid;
  log_entry_t                push_entry  [  SOURCES];
  logic       [ SOURCES-1:0] push_accept;
  logic       [   PTR_W-1:0] push_slot   [  SOURCES];
  logic       [ SOURCES-1:0] accept_hold;
  logic       [ SOURCES-1:0] accept_pop;
  logic       [SOURCE_W-1:0] valid_count;
  logic       [SOURCE_W-1:0] push_count;
  logic       [SOURCE_W-1:0] drop_count;
  logic       [ COUNT_W-1:0] room_hold;
  logic                      pop_fire;
  logic       [    LOST_W:0] lost_sum    [SOURCES+1];
  logic       [  LOST_W-1:0] lost_step   [SOURCES+1];
  logic       [  LOST_W-1:0] lost_next;
  logic       [  LOST_W-1:0] lost_q;

  // Ingress, tracker, memory port, in that order
  assign push_valid    = {mem_reg_log_valid, trk_reg_log_valid, ing_reg_log_valid};
  assign push_entry[0] = ing_reg_log_entry;
  assign push_entry[1] = trk_reg_log_entry;
  assign push_entry[2] = mem_reg_log_entry;

  assign pop_fire      = log_pop && (count_q != '0);

  // Room without a pop in this cycle
  assign room_hold     = LOG_SLOTS - count_q;

  // ==========================================================================
  // Push placement
  // ==========================================================================

  // Each accepted push takes the next slot after the tail, in source order.
  // A push is accepted only if every earlier push of the cycle was, so its
  // slot counts the valid pushes ahead of it.
  //
  // The pop arrives late from the APB decode, so acceptance is worked out
  // with and without it and the pop only selects.
  always_comb begin
    valid_count = '0;
    for (int unsigned s = 0; s < SOURCES; s++) begin
      push_slot[s]   = head_q + PTR_W'(count_q) + PTR_W'(valid_count);
      accept_hold[s] = push_valid[s] && (COUNT_W'(valid_count) < room_hold);
      accept_pop[s]  = push_valid[s] && (COUNT_W'(valid_count) <= room_hold);
      valid_count    = valid_count + SOURCE_W'(push_valid[s]);
    end
  end

  assign push_accept = pop_fire ? accept_pop : accept_hold;

  always_comb begin
    push_count = '0;
    drop_count = '0;
    for (int unsigned s = 0; s < SOURCES; s++) begin
      push_count = push_count + SOURCE_W'(push_accept[s]);
      drop_count = drop_count + SOURCE_W'(push_valid[s] && !push_accept[s]);
    end
  end

  // ==========================================================================
  // Storage
  // ==========================================================================

  always_ff @(posedge clk) begin
    for (int unsigned s = 0; s < SOURCES; s++) begin
      if (push_accept[s]) begin
        log_q[push_slot[s]] <= push_entry[s];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q <= '0;
    end else if (pop_fire) begin
      head_q <= head_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else if (pop_fire || (push_accept != '0)) begin
      count_q <= count_q - COUNT_W'(pop_fire) + COUNT_W'(push_count);
    end
  end

  // ==========================================================================
  // Lost entries
  // ==========================================================================

  // The saturated sums are formed from the count alone, so the drop count,
  // which settles late in the cycle, only selects one.
  always_comb begin
    for (int unsigned d = 0; d <= SOURCES; d++) begin
      lost_sum[d]  = {1'b0, lost_q} + (LOST_W + 1)'(d);
      lost_step[d] = lost_sum[d][LOST_W] ? '1 : lost_sum[d][LOST_W-1:0];
    end
  end

  assign lost_next = log_lost_clear ? LOST_W'(drop_count) : lost_step[drop_count];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lost_q <= '0;
    end else if (log_lost_clear || (drop_count != '0)) begin
      lost_q <= lost_next;
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  assign log_head    = (count_q != '0) ? log_q[head_q] : '0;
  assign log_count   = count_q;
  assign log_lost    = lost_q;
  assign log_pushed  = push_accept != '0;
  assign log_dropped = drop_count != '0;

endmodule
