// ============================================================================
// cghn_snp_synd.sv : snoop syndrome slots and output register
// ============================================================================

// Each cluster has one slot for a refused response and one for a timeout. An
// event that finds its slot still full is dropped, so a cluster that sends a
// burst of bad responses logs the first of them only.
module cghn_snp_synd
  import cghn_pkg::*;
#(
    parameter int unsigned IDENT_W = TRK_W + WAY_W
) (
    input  logic                     clk,
    input  logic                     rst_n,
    // Events
    input  cl_vec_t                  bad_event,
    input  logic       [IDENT_W-1:0] bad_ident         [N_CLUSTERS],
    input  srsp_flit_t               bad_header        [N_CLUSTERS],
    input  cl_vec_t                  timeout_event,
    input  logic       [IDENT_W-1:0] timeout_ident,
    // Syndrome output
    output logic                     snp_fen_synd_valid,
    output synd_t                    snp_fen_synd,
    input  logic                     fen_snp_synd_ready
);

  localparam int SLOTS = 2 * N_CLUSTERS;
  localparam int SLOT_W = $clog2(SLOTS);

  logic       [ SLOTS-1:0]              slot_valid_q;
  logic       [ SLOTS-1:0][IDENT_W-1:0] slot_ident_q;
  logic       [ SLOTS-1:0]              slot_event;
  logic       [ SLOTS-1:0][IDENT_W-1:0] event_ident;
  logic       [ SLOTS-1:0]              slot_gnt;
  logic       [SLOT_W-1:0]              slot_gnt_index;
  logic                                 out_load;
  logic       [ SLOTS-1:0]              slot_take;
  logic                                 timeout_slot;
  srsp_flit_t                           header_q       [N_CLUSTERS];
  srsp_flit_t                           header_s0;
  synd_t                                synd_s0;

  // ==========================================================================
  // Slots
  // ==========================================================================

  // Slots 0 to N-1 hold refused responses, N to 2N-1 timeouts.
  assign slot_event = {timeout_event, bad_event};

  always_comb begin
    for (int c = 0; c < N_CLUSTERS; c++) begin
      event_ident[c]            = bad_ident[c];
      event_ident[N_CLUSTERS+c] = timeout_ident;
    end
  end

  assign out_load  = (!snp_fen_synd_valid || fen_snp_synd_ready) && slot_valid_q != '0;
  assign slot_take = out_load ? slot_gnt : '0;

  for (genvar s = 0; s < SLOTS; s++) begin : g_slot
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        slot_valid_q[s] <= 1'b0;
      end else if (slot_take[s] || slot_event[s]) begin
        slot_valid_q[s] <= slot_event[s] && (!slot_valid_q[s] || slot_take[s]);
      end
    end

    always_ff @(posedge clk) begin
      if (slot_event[s] && (!slot_valid_q[s] || slot_take[s])) begin
        slot_ident_q[s] <= event_ident[s];
      end
    end
  end

  // Flit header of each refused response
  for (genvar c = 0; c < N_CLUSTERS; c++) begin : g_header
    always_ff @(posedge clk) begin
      if (bad_event[c] && (!slot_valid_q[c] || slot_take[c])) begin
        header_q[c] <= bad_header[c];
      end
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
    header_s0 = '0;
    for (int c = 0; c < N_CLUSTERS; c++) begin
      if (slot_gnt[c]) begin
        header_s0 = header_s0 | header_q[c];
      end
    end
  end

  always_comb begin
    synd_s0 = '0;
    synd_s0.src = timeout_slot ? SYN_TIMEOUT : SYN_BAD_SRSP;
    synd_s0.err = ERR_NONE;
    synd_s0.cluster = 4'(unsigned'(timeout_slot ? int'(slot_gnt_index) - N_CLUSTERS : int'(slot_gnt_index)));
    synd_s0.ident = 12'(slot_ident_q[slot_gnt_index]);
    synd_s0.line = 32'(header_s0);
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
