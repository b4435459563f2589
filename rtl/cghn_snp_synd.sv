// ============================================================================
// cghn_snp_synd.sv : snoop syndrome slots and output register
// ============================================================================

// Each cluster has one slot for a refused response and one for a timeout. An
// event that finds its slot still full is dropped and the waiting entry is
// kept, so a cluster that sends a burst of bad responses logs the first of
// them only.
module cghn_snp_synd
  import cghn_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    // Events, with the identifier and word 1 of each entry
    input  cl_vec_t                    bad_event,
    // Only the identifier and line fields of an event entry are used.
    /* verilator lint_off UNUSEDSIGNAL */
    input  synd_t                      bad_entry         [N_CLUSTERS],
    /* verilator lint_on UNUSEDSIGNAL */
    input  cl_vec_t                    timeout_event,
    input  trk_t                       timeout_trk_idx   [N_CLUSTERS],
    input  line_t                      timeout_line      [N_CLUSTERS],
    // Syndrome output
    output logic                       snp_fen_synd_valid,
    output synd_t                      snp_fen_synd,
    input  logic                       fen_snp_synd_ready,
    // Dropped events, for the drop counter
    output logic    [2*N_CLUSTERS-1:0] snp_reg_synd_drop
);

  localparam int SLOTS = 2 * N_CLUSTERS;
  localparam int SLOT_W = $clog2(SLOTS);

  typedef struct packed {
    logic [11:0] ident;
    logic [31:0] line;
  } slot_t;

  logic  [ SLOTS-1:0] slot_valid_q;
  slot_t [ SLOTS-1:0] slot_q;
  logic  [ SLOTS-1:0] slot_event;
  slot_t [ SLOTS-1:0] event_slot;
  logic  [ SLOTS-1:0] slot_gnt;
  logic  [SLOT_W-1:0] slot_gnt_index;
  logic               out_load;
  logic  [ SLOTS-1:0] slot_take;
  logic  [ SLOTS-1:0] slot_load;
  logic  [ SLOTS-1:0] slot_drop;
  logic               timeout_slot;
  synd_t              synd_s0;

  // ==========================================================================
  // Slots
  // ==========================================================================

  // Slots 0 to N-1 hold refused responses, N to 2N-1 timeouts.
  assign slot_event = {timeout_event, bad_event};

  always_comb begin
    for (int c = 0; c < N_CLUSTERS; c++) begin
      event_slot[c]            = '{ident: bad_entry[c].ident, line: bad_entry[c].line};
      event_slot[N_CLUSTERS+c] = '{ident: 12'(timeout_trk_idx[c]), line: 32'(timeout_line[c])};
    end
  end

  assign out_load  = (!snp_fen_synd_valid || fen_snp_synd_ready) && slot_valid_q != '0;
  assign slot_take = out_load ? slot_gnt : '0;
  assign slot_load = slot_event & (~slot_valid_q | slot_take);
  assign slot_drop = slot_event & slot_valid_q & ~slot_take;

  for (genvar s = 0; s < SLOTS; s++) begin : g_slot
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        slot_valid_q[s] <= 1'b0;
      end else if (slot_take[s] || slot_load[s]) begin
        slot_valid_q[s] <= slot_load[s];
      end
    end

    always_ff @(posedge clk) begin
      if (slot_load[s]) begin
        slot_q[s] <= event_slot[s];
      end
    end
  end

  // Drops, counted by the registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snp_reg_synd_drop <= '0;
    end else begin
      snp_reg_synd_drop <= slot_drop;
    end
  end

  // ==========================================================================
  // Output register
  // ==========================================================================

  cghn_rr_arb #(
      .N(SLOTS)
  ) u_arb (
      .clk          (clk),
      .rst_n        (rst_n),
      .arb_req      (slot_valid_q),
      .arb_advance  (out_load),
      .arb_gnt      (slot_gnt),
      .arb_gnt_index(slot_gnt_index)
  );

  assign timeout_slot = int'(slot_gnt_index) >= N_CLUSTERS;

  always_comb begin
    synd_s0 = '0;
    synd_s0.src = timeout_slot ? SYN_TIMEOUT : SYN_BAD_SRSP;
    synd_s0.err = ERR_NONE;
    synd_s0.cluster = 4'(unsigned'(timeout_slot ? int'(slot_gnt_index) - N_CLUSTERS : int'(slot_gnt_index)));
    if (32'(slot_gnt_index) < SLOTS) begin
      synd_s0.ident = slot_q[slot_gnt_index].ident;
      synd_s0.line  = slot_q[slot_gnt_index].line;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snp_fen_synd_valid <= 1'b0;
    end else if (!snp_fen_synd_valid || fen_snp_synd_ready) begin
      snp_fen_synd_valid <= out_load;
    end
  end

  always_ff @(posedge clk) begin
    if (out_load) begin
      snp_fen_synd <= synd_s0;
    end
  end

endmodule
