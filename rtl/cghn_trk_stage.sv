// ============================================================================
// cghn_trk_stage.sv : round-robin pick of entry requests into a register
// ============================================================================

module cghn_trk_stage #(
    parameter int unsigned N     = 4,
    parameter int unsigned WIDTH = 8
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic [    N-1:0]            stage_req,
    input  logic [    N-1:0][WIDTH-1:0] stage_data,
    output logic [    N-1:0]            stage_take,
    output logic                        out_valid,
    output logic [WIDTH-1:0]            out_data,
    input  logic                        out_ready
);

  localparam int unsigned INDEX_W = $clog2(N);

  logic [      N-1:0] grant;
  logic               load;
  logic [  WIDTH-1:0] pick;
  logic               valid_q;
  logic [  WIDTH-1:0] data_q;

  // The payload is selected by the one-hot grant alone.
  /* verilator lint_off UNUSEDSIGNAL */
  (* unused *)
  logic [INDEX_W-1:0] grant_index;
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // Pick
  // ==========================================================================

  // The output register holds the payload stable until it is taken, so the
  // arbiter may move on as soon as the register loads.
  assign load = (stage_req != '0) && (!valid_q || out_ready);

  cghn_trk_pick #(
      .N    (N),
      .WIDTH(WIDTH)
  ) u_pick (
      .clk           (clk),
      .rst_n         (rst_n),
      .pick_req      (stage_req),
      .pick_data     (stage_data),
      .pick_advance  (load),
      .pick_gnt      (grant),
      .pick_gnt_index(grant_index),
      .pick_gnt_data (pick)
  );

  assign stage_take = load ? grant : '0;

  // ==========================================================================
  // Output register
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= 1'b0;
    end else if (load || out_ready) begin
      valid_q <= load;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_q <= '0;
    end else if (load) begin
      data_q <= pick;
    end
  end

  assign out_valid = valid_q;
  assign out_data  = data_q;

endmodule
