// ============================================================================
// cghn_snp_synd_chk.sv : assertions for the snoop syndrome slots
// ============================================================================

module cghn_snp_synd_chk
  import cghn_pkg::*;
#(
    parameter int SLOTS  = 2 * N_CLUSTERS,
    parameter int SLOT_W = 1
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic [       SLOTS-1:0] slot_event,
    input logic [       SLOTS-1:0] slot_valid_q,
    input logic [SLOTS*SLOT_W-1:0] slot_bits,
    input logic [       SLOTS-1:0] slot_take,
    input logic [       SLOTS-1:0] slot_load,
    input logic [       SLOTS-1:0] slot_drop,
    input logic [       SLOTS-1:0] snp_reg_synd_drop
);

  // The disable iff samples the asynchronous reset, not a flop input.
  /* verilator lint_off SYNCASYNCNET */

  // The log takes the output register within five cycles, and the slots are
  // served in turn, so no slot waits longer than this.
  localparam int HOLD_MAX = 5 * SLOTS;

  // ==========================================================================
  // Events
  // ==========================================================================

  assert property (@(posedge clk) disable iff (!rst_n)
    (slot_load | slot_drop) == slot_event && (slot_load & slot_drop) == '0)
  else $error("cghn_snp_synd: event neither kept nor dropped, or both");

  assert property (@(posedge clk) disable iff (!rst_n) (slot_drop & ~slot_valid_q) == '0)
  else $error("cghn_snp_synd: event dropped at an empty slot");

  // ==========================================================================
  // Slots
  // ==========================================================================

  for (genvar s = 0; s < SLOTS; s++) begin : g_slot
    logic [SLOT_W-1:0] slot_prev_q;
    int                age_q;

    // Previous value kept by hand, for $stable on a generate-local signal is
    // not sampled correctly by every simulator
    always_ff @(posedge clk) begin
      slot_prev_q <= slot_bits[s*SLOT_W+:SLOT_W];
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        age_q <= 0;
      end else if (slot_load[s]) begin
        age_q <= 1;
      end else if (slot_valid_q[s]) begin
        age_q <= age_q + 1;
      end
    end

    assert property (@(posedge clk) disable iff (!rst_n)
      slot_valid_q[s] && !slot_take[s] |=> slot_valid_q[s])
    else $error("cghn_snp_synd: slot %0d emptied without being taken", s);

    assert property (@(posedge clk) disable iff (!rst_n)
      snp_reg_synd_drop[s] |-> slot_valid_q[s] && (slot_bits[s*SLOT_W+:SLOT_W] == slot_prev_q))
    else $error("cghn_snp_synd: slot %0d changed by a dropped event", s);

    assert property (@(posedge clk) disable iff (!rst_n) slot_valid_q[s] |-> age_q <= HOLD_MAX)
    else $error("cghn_snp_synd: slot %0d waited more than %0d cycles", s, HOLD_MAX);
  end

endmodule
