// ============================================================================
// cghn_slc_rsp.sv : upstream read data and write responses
// ============================================================================

module cghn_slc_rsp
  import cghn_slc_pkg::*;
(
    input  logic      clk,
    input  logic      rst_n,
    input  trk_vec_t  trk_rsp_rvalid,
    input  trk_vec_t  trk_rsp_bvalid,
    input  rsp_info_t trk_rsp_info       [TRK_DEPTH],
    output logic      rsp_trk_rdone_valid,
    output trk_t      rsp_trk_rdone_entry,
    output logic      rsp_trk_bdone_valid,
    output trk_t      rsp_trk_bdone_entry,
    output trk_t      rsp_lbf_rbeat_entry,
    output logic      rsp_lbf_rbeat_half,
    input  data_t     lbf_rsp_rbeat_data,
    output logic      slc_up_rvalid,
    input  logic      up_slc_rready,
    output id_t       slc_up_rid,
    output data_t     slc_up_rdata,
    output resp_t     slc_up_rresp,
    output logic      slc_up_rlast,
    output logic      slc_up_bvalid,
    input  logic      up_slc_bready,
    output id_t       slc_up_bid,
    output resp_t     slc_up_bresp
);

  localparam int INFO_W = $bits(rsp_info_t);

  trk_vec_t               r_request;
  trk_vec_t               r_sending;
  trk_vec_t               r_grant;
  trk_t                   r_pick;
  logic                   r_found;
  logic                   r_load;
  logic                   r_start;
  logic                   r_fill;
  logic                   beat_load;
  logic                   beat_valid_q;
  trk_vec_t               beat_select_q;
  trk_t                   beat_entry_q;
  logic      [       7:0] beat_count_q;
  logic      [INFO_W-1:0] beat_info_bits;
  rsp_info_t              beat_info;
  logic                   beat_half;
  logic                   beat_last;
  logic                   r_valid_q;
  trk_vec_t               r_select_q;
  trk_t                   r_entry_q;
  id_t                    r_id_q;
  data_t                  r_data_q;
  resp_t                  r_resp_q;
  logic                   r_last_q;
  trk_vec_t               b_request;
  trk_vec_t               b_sending;
  trk_t                   b_pick;
  id_t                    b_pick_id;
  resp_t                  b_pick_resp;
  logic                   b_found;
  logic                   b_load;
  logic                   b_fill;
  logic                   b_valid_q;
  trk_t                   b_entry_q;
  id_t                    b_id_q;
  resp_t                  b_resp_q;
  // The B pick is used by index
  /* verilator lint_off UNUSEDSIGNAL */
  (* unused *)trk_vec_t               b_grant;
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // Read pick
  // ==========================================================================

  // The entries in the beat and R registers are still shown ready, so both
  // are masked from the pick. Their one-hot selects are zero while empty.
  assign r_sending = beat_select_q | r_select_q;
  assign r_request = trk_rsp_rvalid & ~r_sending;
  assign r_found   = r_request != '0;

  cghn_rr_arb #(
      .N(TRK_DEPTH)
  ) u_r_arb (
      .clk          (clk),
      .rst_n        (rst_n),
      .arb_req      (r_request),
      .arb_advance  (r_start),
      .arb_gnt      (r_grant),
      .arb_gnt_index(r_pick)
  );

  // ==========================================================================
  // Beat register
  // ==========================================================================

  // The beat register holds the entry of the next beat to send. The pick
  // loads it a cycle ahead of the line buffer read, so the pick and the read
  // are never in one cycle. A burst runs to its last beat before the next
  // pick is taken.
  assign r_load    = !r_valid_q || up_slc_rready;
  assign r_fill    = r_load && beat_valid_q;
  assign beat_load = !beat_valid_q || (r_fill && beat_last);
  assign r_start   = beat_load && r_found;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid_q  <= 1'b0;
      beat_select_q <= '0;
    end else if (beat_load) begin
      beat_valid_q  <= r_found;
      beat_select_q <= r_grant;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_load) begin
      beat_entry_q <= r_pick;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_load) begin
      beat_count_q <= 8'd0;
    end else if (r_fill) begin
      beat_count_q <= beat_count_q + 8'd1;
    end
  end

  // The fields of an entry hold still while it is shown ready, so they are
  // read through the one-hot select rather than copied at the pick.
  always_comb begin
    beat_info_bits = '0;
    for (int e = 0; e < TRK_DEPTH; e++) begin
      beat_info_bits = beat_info_bits | ({INFO_W{beat_select_q[e]}} & INFO_W'(trk_rsp_info[e]));
    end
  end

  assign beat_info           = rsp_info_t'(beat_info_bits);

  // Beat 1 takes the other half. Later beats exist only for errors and
  // carry no data.
  assign beat_half           = beat_info.half ^ beat_count_q[0];
  assign beat_last           = beat_count_q == beat_info.len;

  assign rsp_lbf_rbeat_entry = beat_entry_q;
  assign rsp_lbf_rbeat_half  = beat_half;

  // ==========================================================================
  // R register
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_valid_q <= 1'b0;
    end else if (r_load) begin
      r_valid_q <= r_fill;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_select_q <= '0;
    end else if (r_load) begin
      r_select_q <= beat_select_q;
    end
  end

  always_ff @(posedge clk) begin
    if (r_fill) begin
      r_entry_q <= beat_entry_q;
      r_id_q    <= beat_info.id;
      r_data_q  <= (beat_info.resp == AXI_OKAY) ? lbf_rsp_rbeat_data : '0;
      r_resp_q  <= beat_info.resp;
      r_last_q  <= beat_last;
    end
  end

  assign slc_up_rvalid       = r_valid_q;
  assign slc_up_rid          = r_id_q;
  assign slc_up_rdata        = r_data_q;
  assign slc_up_rresp        = r_resp_q;
  assign slc_up_rlast        = r_last_q;

  assign rsp_trk_rdone_valid = r_valid_q && up_slc_rready && r_last_q;
  assign rsp_trk_rdone_entry = r_entry_q;

  // ==========================================================================
  // Write response pick
  // ==========================================================================

  assign b_sending           = b_valid_q ? (trk_vec_t'(1) << b_entry_q) : '0;
  assign b_request           = trk_rsp_bvalid & ~b_sending;
  assign b_found             = b_request != '0;
  assign b_load              = !b_valid_q || up_slc_bready;
  assign b_fill              = b_load && b_found;

  cghn_rr_arb #(
      .N(TRK_DEPTH)
  ) u_b_arb (
      .clk          (clk),
      .rst_n        (rst_n),
      .arb_req      (b_request),
      .arb_advance  (b_fill),
      .arb_gnt      (b_grant),
      .arb_gnt_index(b_pick)
  );

  assign b_pick_id   = trk_rsp_info[b_pick].id;
  assign b_pick_resp = trk_rsp_info[b_pick].resp;

  // ==========================================================================
  // B register
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_valid_q <= 1'b0;
    end else if (b_load) begin
      b_valid_q <= b_fill;
    end
  end

  always_ff @(posedge clk) begin
    if (b_fill) begin
      b_entry_q <= b_pick;
      b_id_q    <= b_pick_id;
      b_resp_q  <= b_pick_resp;
    end
  end

  assign slc_up_bvalid       = b_valid_q;
  assign slc_up_bid          = b_id_q;
  assign slc_up_bresp        = b_resp_q;

  assign rsp_trk_bdone_valid = b_valid_q && up_slc_bready;
  assign rsp_trk_bdone_entry = b_entry_q;

endmodule
