// ============================================================================
// cghn_ing_credit.sv : upstream credit grant and accounting
// ============================================================================

module cghn_ing_credit #(
    parameter int unsigned CREDITS = 4
) (
    input  logic       clk,
    input  logic       rst_n,
    input  logic       fen_ing_active,
    input  logic       fen_ing_join,
    input  logic       cl_ing_arrive_s0,
    output logic       ing_arrive_credit_s0,
    input  logic [1:0] ing_credit_return,
    output logic       hn_cl_credit
);

  localparam int unsigned COUNT_W = $clog2(CREDITS + 1);

  logic [COUNT_W-1:0] owed_q;
  logic [COUNT_W-1:0] owed_d;
  logic [COUNT_W-1:0] return_count;
  // Only the nonzero flag is needed
  /* verilator lint_off UNUSEDSIGNAL */
  (* unused *)logic [COUNT_W-1:0] held_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic               held_avail;

  // ==========================================================================
  // Credits owed to the cluster
  // ==========================================================================

  assign return_count = COUNT_W'(ing_credit_return[0]) + COUNT_W'(ing_credit_return[1]);
  assign hn_cl_credit = fen_ing_active && (owed_q != '0);

  always_comb begin
    if (!fen_ing_active) begin
      owed_d = '0;
    end else if (fen_ing_join) begin
      owed_d = COUNT_W'(CREDITS);
    end else begin
      owed_d = owed_q + return_count - COUNT_W'(hn_cl_credit);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed_q <= '0;
    end else begin
      owed_q <= owed_d;
    end
  end

  // ==========================================================================
  // Credits held by the cluster
  // ==========================================================================

  cghn_credit #(
      .MAX(CREDITS)
  ) u_held (
      .clk          (clk),
      .rst_n        (rst_n),
      .credit_clear (!fen_ing_active),
      .credit_return(hn_cl_credit),
      .credit_take  (cl_ing_arrive_s0 && held_avail && fen_ing_active),
      .credit_count (held_count),
      .credit_avail (held_avail)
  );

  assign ing_arrive_credit_s0 = held_avail;

endmodule
