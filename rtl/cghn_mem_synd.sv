// ============================================================================
// cghn_mem_synd.sv : syndrome output register for memory errors
// ============================================================================

module cghn_mem_synd
  import cghn_pkg::*;
(
    input  logic  clk,
    input  logic  rst_n,
    input  logic  r_synd_valid,
    input  synd_t r_synd,
    output logic  r_synd_take,
    input  logic  b_synd_valid,
    input  synd_t b_synd,
    output logic  b_synd_take,
    output logic  mem_fen_synd_valid,
    output synd_t mem_fen_synd,
    input  logic  fen_mem_synd_ready
);

  localparam int SOURCES = 2;
  localparam int SOURCE_READ = 0;
  localparam int SOURCE_WRITE = 1;

  logic  [SOURCES-1:0] source_req;
  logic  [SOURCES-1:0] source_pick;
  logic                source_pick_id;
  logic                out_free;
  logic                out_load;
  logic                out_valid_q;
  synd_t               out_q;

  // ==========================================================================
  // Source pick
  // ==========================================================================

  assign source_req[SOURCE_READ]  = r_synd_valid;
  assign source_req[SOURCE_WRITE] = b_synd_valid;

  cghn_rr_arb #(
      .N(SOURCES)
  ) u_arb (
      .clk          (clk),
      .rst_n        (rst_n),
      .arb_req      (source_req),
      .arb_advance  (out_load),
      .arb_gnt      (source_pick),
      .arb_gnt_index(source_pick_id)
  );

  assign out_free    = !out_valid_q || fen_mem_synd_ready;
  assign out_load    = out_free && (source_req != '0);
  assign r_synd_take = out_load && source_pick[SOURCE_READ];
  assign b_synd_take = out_load && source_pick[SOURCE_WRITE];

  // ==========================================================================
  // Output register
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
    end else if (out_free) begin
      out_valid_q <= out_load;
    end
  end

  always_ff @(posedge clk) begin
    if (out_load) begin
      out_q <= source_pick_id ? b_synd : r_synd;
    end
  end

  assign mem_fen_synd_valid = out_valid_q;
  assign mem_fen_synd       = out_q;

endmodule
