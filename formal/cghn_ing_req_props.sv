// ============================================================================
// cghn_ing_req_props.sv : request refusal and credit properties
// ============================================================================

module cghn_ing_req_props
  import cghn_pkg::*;
(
    input logic                             clk,
    input logic                             rst_n,
    input logic                             cl_hn_req_valid,
    input logic                             hn_cl_req_credit,
    input logic                             fen_ing_active,
    input logic                             fen_ing_join,
    input logic                             accept_s1,
    input logic                             refuse_s1,
    input logic                             check_refuse_s1,
    input logic                             ing_err_full,
    input logic                             in_push_ready,
    input logic                             in_push,
    input logic                             in_pop,
    input logic [$clog2(REQ_CREDITS+1)-1:0] in_count,
    input logic                             ing_set_valid_s1,
    input logic                             fifo_push_ready,
    input logic                             fifo_push,
    input logic                             bypass_take_s1,
    input logic                             fifo_pop,
    input logic [$clog2(REQ_CREDITS+1)-1:0] fifo_count
);

  localparam int unsigned COUNT_W = $clog2(REQ_CREDITS + 1);

  logic               first_q;
  logic               active_q;
  logic [COUNT_W-1:0] inactive_cycles_q;
  logic [COUNT_W-1:0] fifo_count_q;
  logic               push_q;
  logic               pop_q;
  logic [COUNT_W-1:0] in_count_q;
  logic               in_push_q;
  logic               in_pop_q;
  logic               refuse_q;
  int                 held_q;

  // ==========================================================================
  // Environment
  // ==========================================================================

  initial first_q = 1'b1;

  always_ff @(posedge clk) begin
    first_q <= 1'b0;
  end

  // The join pulse comes with the rise of the active bit. The FIFO drains
  // one request a cycle while the cluster is inactive, so a join is taken to
  // come no sooner than REQ_CREDITS inactive cycles after a leave.
  always_comb begin
    assume (rst_n == !first_q);
    assume (!fen_ing_join || (fen_ing_active && !active_q));
    assume (!fen_ing_join || (32'(inactive_cycles_q) >= REQ_CREDITS));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inactive_cycles_q <= COUNT_W'(REQ_CREDITS);
    end else if (fen_ing_active) begin
      inactive_cycles_q <= '0;
    end else if (32'(inactive_cycles_q) < REQ_CREDITS) begin
      inactive_cycles_q <= inactive_cycles_q + 1'b1;
    end
  end

  // ==========================================================================
  // Credits held by the cluster
  // ==========================================================================

  // Pulses add a credit and each flit sent with one takes it back.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= 0;
    end else if (!fen_ing_active) begin
      held_q <= 0;
    end else begin
      held_q <= held_q + int'(hn_cl_req_credit) - int'(cl_hn_req_valid && (held_q > 0));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q     <= 1'b0;
      fifo_count_q <= '0;
      push_q       <= 1'b0;
      pop_q        <= 1'b0;
      in_count_q   <= '0;
      in_push_q    <= 1'b0;
      in_pop_q     <= 1'b0;
      refuse_q     <= 1'b0;
    end else begin
      active_q     <= fen_ing_active;
      fifo_count_q <= fifo_count;
      push_q       <= fifo_push;
      pop_q        <= fifo_pop;
      in_count_q   <= in_count;
      in_push_q    <= in_push;
      in_pop_q     <= in_pop;
      refuse_q     <= refuse_s1;
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  always_comb begin
    if (rst_n) begin
      assert (held_q <= REQ_CREDITS);
      assert (!accept_s1 || fifo_push_ready);
      assert (!refuse_s1 || (!accept_s1 && !ing_set_valid_s1));
      assert (ing_set_valid_s1 == accept_s1);
      assert (!hn_cl_req_credit || fen_ing_active);
      assert (!fen_ing_join || ((fifo_count == '0) && (in_count == '0)));
      assert (!in_push || in_push_ready);
      assert (!check_refuse_s1 || !ing_err_full);
      assert (accept_s1 == (fifo_push || bypass_take_s1));
      assert (!(fifo_push && bypass_take_s1));
      assert (!bypass_take_s1 || (fifo_count == '0));
    end
    if (rst_n && !first_q) begin
      assert (fifo_count == fifo_count_q + COUNT_W'(push_q) - COUNT_W'(pop_q));
      assert (in_count == in_count_q + COUNT_W'(in_push_q) - COUNT_W'(in_pop_q));
    end
  end

endmodule

bind cghn_ing_req cghn_ing_req_props u_cghn_ing_req_props (
    .clk             (clk),
    .rst_n           (rst_n),
    .cl_hn_req_valid (cl_hn_req_valid),
    .hn_cl_req_credit(hn_cl_req_credit),
    .fen_ing_active  (fen_ing_active),
    .fen_ing_join    (fen_ing_join),
    .accept_s1       (accept_s1),
    .refuse_s1       (refuse_s1),
    .check_refuse_s1 (check_refuse_s1),
    .ing_err_full    (ing_err_full),
    .in_push_ready   (in_push_ready),
    .in_push         (in_push),
    .in_pop          (in_pop),
    .in_count        (in_count),
    .ing_set_valid_s1(ing_set_valid_s1),
    .fifo_push_ready (fifo_push_ready),
    .fifo_push       (fifo_push),
    .bypass_take_s1  (bypass_take_s1),
    .fifo_pop        (fifo_pop),
    .fifo_count      (fifo_count)
);
