// ============================================================================
// cghn_ing_synd.sv : ingress syndrome slots and arbiter
// ============================================================================

module cghn_ing_synd
  import cghn_pkg::*;
#(
    parameter int unsigned SOURCES = 3 * N_CLUSTERS
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic  [SOURCES-1:0] ing_event_valid_s1,
    input  synd_t               ing_event_s1      [SOURCES],
    output logic                ing_fen_synd_valid,
    output synd_t               ing_fen_synd,
    input  logic                fen_ing_synd_ready,
    output logic  [SOURCES-1:0] ing_reg_synd_drop
);

  localparam int unsigned INDEX_W = $clog2(SOURCES);

  // Identifier bit that marks an entry following lost ones of its source
  localparam int unsigned LOST_BIT = 11;

  logic  [SOURCES-1:0] slot_valid_q;
  synd_t               slot_q       [SOURCES];
  logic  [SOURCES-1:0] lost_q;
  logic  [SOURCES-1:0] grant;
  logic  [INDEX_W-1:0] grant_index;
  logic  [SOURCES-1:0] slot_free;
  logic  [SOURCES-1:0] slot_load;
  logic  [SOURCES-1:0] slot_drop;
  logic                out_load;

  // ==========================================================================
  // Slots
  // ==========================================================================

  // One pending entry per source. An event that finds its slot still full
  // is dropped, and the next entry of that source carries the lost mark.
  assign slot_free = ~slot_valid_q | (grant & {SOURCES{out_load}});
  assign slot_load = ing_event_valid_s1 & slot_free;
  assign slot_drop = ing_event_valid_s1 & ~slot_free;

  for (genvar s = 0; s < SOURCES; s++) begin : g_slot
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        slot_valid_q[s] <= 1'b0;
        lost_q[s] <= 1'b0;
      end else begin
        slot_valid_q[s] <= slot_load[s] || (slot_valid_q[s] && !slot_free[s]);
        if (slot_load[s]) begin
          lost_q[s] <= 1'b0;
        end else if (slot_drop[s]) begin
          lost_q[s] <= 1'b1;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (slot_load[s]) begin
        slot_q[s] <= ing_event_s1[s];
        slot_q[s].ident[LOST_BIT] <= lost_q[s];
      end
    end
  end

  // Drops, counted by the registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_reg_synd_drop <= '0;
    end else begin
      ing_reg_synd_drop <= slot_drop;
    end
  end

  // ==========================================================================
  // Output
  // ==========================================================================

  // The output register holds the offered entry stable until it is taken
  assign out_load = !ing_fen_synd_valid || fen_ing_synd_ready;

  cghn_rr_arb #(
      .N(SOURCES)
  ) u_arb (
      .clk          (clk),
      .rst_n        (rst_n),
      .arb_req      (slot_valid_q),
      .arb_advance  (out_load),
      .arb_gnt      (grant),
      .arb_gnt_index(grant_index)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_fen_synd_valid <= 1'b0;
    end else if (out_load) begin
      ing_fen_synd_valid <= slot_valid_q != '0;
    end
  end

  always_ff @(posedge clk) begin
    if (out_load && (slot_valid_q != '0)) begin
      ing_fen_synd <= (32'(grant_index) < SOURCES) ? slot_q[grant_index] : '0;
    end
  end

endmodule
