// ============================================================================
// cghn_rsp_age.sv : credit wait age and timeout
// ============================================================================

module cghn_rsp_age
  import cghn_pkg::*;
(
    input  logic clk,
    input  logic rst_n,
    input  logic rsp_wait,
    input  logic fen_all_tick,
    output logic rsp_timeout
);

  localparam logic [AGE_W-1:0] AGE_LAST = '1;

  logic [AGE_W-1:0] age_q;

  // The age restarts whenever the wait ends, and stays at its last value
  // once the timeout has been reported.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      age_q <= '0;
    end else if (!rsp_wait) begin
      age_q <= '0;
    end else if (fen_all_tick && (age_q != AGE_LAST)) begin
      age_q <= age_q + 1'b1;
    end
  end

  assign rsp_timeout = rsp_wait && fen_all_tick && (age_q == AGE_LAST);

endmodule
