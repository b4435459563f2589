// ============================================================================
// cghn_ing_req_formal_sva.sv : ingress request channel properties
// ============================================================================

// The disable iff in these checkers samples the asynchronous reset.
/* verilator lint_off SYNCASYNCNET */

module cghn_ing_req_formal_sva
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

  logic [COUNT_W-1:0] expected_count_q;
  logic [COUNT_W-1:0] expected_in_count_q;
  int                 held_q;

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
      expected_count_q    <= '0;
      expected_in_count_q <= '0;
    end else begin
      expected_count_q    <= fifo_count + COUNT_W'(fifo_push) - COUNT_W'(fifo_pop);
      expected_in_count_q <= in_count + COUNT_W'(in_push) - COUNT_W'(in_pop);
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) held_q <= REQ_CREDITS)
  else $error("cghn_ing_req: cluster holds more credits than granted");

  assert property (@(posedge clk) disable iff (!rst_n) accept_s1 |-> fifo_push_ready)
  else $error("cghn_ing_req: request FIFO overflow");

  assert property (@(posedge clk) disable iff (!rst_n) refuse_s1 |-> !accept_s1 && !ing_set_valid_s1)
  else $error("cghn_ing_req: refused request changed state");

  assert property (@(posedge clk) disable iff (!rst_n) ing_set_valid_s1 == accept_s1)
  else $error("cghn_ing_req: ID set without admission");

  assert property (@(posedge clk) disable iff (!rst_n) hn_cl_req_credit |-> fen_ing_active)
  else $error("cghn_ing_req: credit outside coherency");

  assert property (@(posedge clk) disable iff (!rst_n)
    fen_ing_join |-> (fifo_count == '0) && (in_count == '0))
  else $error("cghn_ing_req: requests of an earlier session left at join");

  assert property (@(posedge clk) disable iff (!rst_n) in_push |-> in_push_ready)
  else $error("cghn_ing_req: input buffer overflow");

  assert property (@(posedge clk) disable iff (!rst_n) in_count == expected_in_count_q)
  else $error("cghn_ing_req: input buffer changed without a flit");

  assert property (@(posedge clk) disable iff (!rst_n) check_refuse_s1 |-> !ing_err_full)
  else $error("cghn_ing_req: credited request refused while the error queue is full");

  assert property (@(posedge clk) disable iff (!rst_n) fifo_count == expected_count_q)
  else $error("cghn_ing_req: request FIFO changed without admission");

  assert property (@(posedge clk) disable iff (!rst_n) accept_s1 == (fifo_push || bypass_take_s1))
  else $error("cghn_ing_req: accepted request neither queued nor taken");

  assert property (@(posedge clk) disable iff (!rst_n) !(fifo_push && bypass_take_s1))
  else $error("cghn_ing_req: request both queued and taken");

  assert property (@(posedge clk) disable iff (!rst_n) bypass_take_s1 |-> fifo_count == '0)
  else $error("cghn_ing_req: request taken ahead of queued ones");

endmodule

/* verilator lint_on SYNCASYNCNET */
