// ============================================================================
// cghn_sf_slots.sv : bank slot scoreboard of the snoop filter pipe
// ============================================================================

module cghn_sf_slots
  import cghn_pkg::*;
(
    input  logic              clk,
    input  logic              rst_n,
    input  logic              slots_init_done,
    input  logic              slots_issue_valid,
    input  bank_t             slots_issue_bank,
    output logic  [BANKS-1:0] slots_write_bank_w,
    output logic  [BANKS-1:0] slots_bank_ready
);

  // An op reads its bank in the issue cycle and writes it three cycles later,
  // so a bank is free for a read exactly when no write is due in that cycle.
  logic [BANKS-1:0] slots_busy_r;
  logic [BANKS-1:0] slots_busy_d;
  logic [BANKS-1:0] slots_busy_w;
  logic [BANKS-1:0] slots_issue_onehot;

  assign slots_issue_onehot = slots_issue_valid ? BANKS'(1) << slots_issue_bank : '0;

  // Read, decide and write slots
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slots_busy_r <= '0;
      slots_busy_d <= '0;
      slots_busy_w <= '0;
    end else begin
      slots_busy_r <= slots_issue_onehot;
      slots_busy_d <= slots_busy_r;
      slots_busy_w <= slots_busy_d;
    end
  end

  assign slots_write_bank_w = slots_busy_w;
  assign slots_bank_ready   = slots_init_done ? ~slots_busy_w : '0;

endmodule
