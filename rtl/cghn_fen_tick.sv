// ============================================================================
// cghn_fen_tick.sv : timeout tick at one eighth of the timeout
// ============================================================================

module cghn_fen_tick
  import cghn_pkg::*;
(
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic [TIMEOUT_W-1:0] reg_all_timeout,
    output logic                 fen_all_tick
);

  localparam int unsigned PERIOD_W = TIMEOUT_W - AGE_W;

  logic [PERIOD_W-1:0] period;
  logic [PERIOD_W-1:0] count_q;
  logic                tick;
  // The period drops the low bits of the timeout
  /* verilator lint_off UNUSEDSIGNAL */
  (* unused *)logic [   AGE_W-1:0] timeout_fraction;
  /* verilator lint_on UNUSEDSIGNAL */

  // A period of zero ticks every cycle. The count compares with at least
  // the period so that lowering the timeout never strands it.
  assign period = reg_all_timeout[TIMEOUT_W-1:AGE_W];
  assign timeout_fraction = reg_all_timeout[AGE_W-1:0];
  assign tick = (period == '0) || (count_q >= period - 1'b1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q      <= '0;
      fen_all_tick <= 1'b0;
    end else begin
      count_q      <= tick ? '0 : count_q + 1'b1;
      fen_all_tick <= tick;
    end
  end

endmodule
