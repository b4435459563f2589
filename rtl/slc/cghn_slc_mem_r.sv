// ============================================================================
// cghn_slc_mem_r.sv : read beats into the line buffer and read completion
// ============================================================================

module cghn_slc_mem_r
  import cghn_slc_pkg::*;
(
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 mem_slc_rvalid,
    output logic                 slc_mem_rready,
    // ARID sets only the tracker entry bits, so RID carries no others.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic  [MEM_ID_W-1:0] mem_slc_rid,
    /* verilator lint_on UNUSEDSIGNAL */
    input  data_t                mem_slc_rdata,
    input  resp_t                mem_slc_rresp,
    input  logic                 mem_slc_rlast,
    output logic                 mem_lbf_rbeat_valid,
    output trk_t                 mem_lbf_rbeat_entry,
    output logic                 mem_lbf_rbeat_half,
    output data_t                mem_lbf_rbeat_data,
    output logic                 mem_trk_rdone_valid,
    output trk_t                 mem_trk_rdone_entry,
    output resp_t                mem_trk_rdone_resp
);

  logic     rready_q;
  logic     beat_valid_q;
  trk_t     beat_entry_q;
  logic     beat_last_q;
  logic     beat_error_q;
  data_t    beat_data_q;
  trk_vec_t first_error_q;
  logic     line_error;

  // ==========================================================================
  // R register
  // ==========================================================================

  // The line buffer takes a beat every cycle, so rready is high from reset
  // release and each beat is registered before it reaches the buffer.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rready_q <= 1'b0;
    end else begin
      rready_q <= 1'b1;
    end
  end

  assign slc_mem_rready = rready_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid_q <= 1'b0;
    end else begin
      beat_valid_q <= mem_slc_rvalid && rready_q;
    end
  end

  // Every response but OKAY counts as an error.
  always_ff @(posedge clk) begin
    if (mem_slc_rvalid && rready_q) begin
      beat_entry_q <= trk_t'(mem_slc_rid);
      beat_last_q  <= mem_slc_rlast;
      beat_error_q <= mem_slc_rresp != AXI_OKAY;
      beat_data_q  <= mem_slc_rdata;
    end
  end

  // Beat 0 is half 0 and carries no RLAST.
  assign mem_lbf_rbeat_valid = beat_valid_q;
  assign mem_lbf_rbeat_entry = beat_entry_q;
  assign mem_lbf_rbeat_half  = beat_last_q;
  assign mem_lbf_rbeat_data  = beat_data_q;

  // ==========================================================================
  // Completion
  // ==========================================================================

  // Error of the first beat, per read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_error_q <= '0;
    end else if (beat_valid_q) begin
      first_error_q[beat_entry_q] <= !beat_last_q && beat_error_q;
    end
  end

  assign line_error          = beat_error_q || first_error_q[beat_entry_q];

  assign mem_trk_rdone_valid = beat_valid_q && beat_last_q;
  assign mem_trk_rdone_entry = beat_entry_q;
  assign mem_trk_rdone_resp  = line_error ? AXI_SLVERR : AXI_OKAY;

endmodule
