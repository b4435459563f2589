// ============================================================================
// cghn_slc_rsp_chk.sv : assertions for the slice response return
// ============================================================================

// A checker reads only the fields it checks.
/* verilator lint_off UNUSEDSIGNAL */
module cghn_slc_rsp_chk
  import cghn_slc_pkg::*;
(
    input logic            clk,
    input logic            rst_n,
    input trk_vec_t        trk_rsp_rvalid,
    input trk_vec_t        trk_rsp_bvalid,
    input rsp_info_t       trk_rsp_info       [TRK_DEPTH],
    input logic            rsp_trk_rdone_valid,
    input trk_t            rsp_trk_rdone_entry,
    input logic            rsp_trk_bdone_valid,
    input trk_t            rsp_trk_bdone_entry,
    input trk_t            rsp_lbf_rbeat_entry,
    input logic            rsp_lbf_rbeat_half,
    input logic            slc_up_rvalid,
    input logic            up_slc_rready,
    input id_t             slc_up_rid,
    input data_t           slc_up_rdata,
    input resp_t           slc_up_rresp,
    input logic            slc_up_rlast,
    input logic            slc_up_bvalid,
    input logic            up_slc_bready,
    input id_t             slc_up_bid,
    input resp_t           slc_up_bresp,
    input trk_t            r_entry_q,
    input trk_t            b_entry_q,
    input logic            beat_valid_q,
    input logic      [7:0] beat_count_q,
    input logic            r_fill
);

  // The disable iff samples the asynchronous reset, not a flop input.
  /* verilator lint_off SYNCASYNCNET */

  logic            r_take;
  logic            b_take;
  rsp_info_t       r_info;
  rsp_info_t       b_info;
  rsp_info_t       fill_info;
  logic            in_burst_q;
  trk_t            burst_entry_q;
  logic      [8:0] beat_q;
  logic            fill_half_q;

  assign r_take    = slc_up_rvalid && up_slc_rready;
  assign b_take    = slc_up_bvalid && up_slc_bready;
  assign r_info    = trk_rsp_info[r_entry_q];
  assign b_info    = trk_rsp_info[b_entry_q];
  assign fill_info = trk_rsp_info[rsp_lbf_rbeat_entry];

  // ==========================================================================
  // Upstream handshakes
  // ==========================================================================

  assert property (@(posedge clk) disable iff (!rst_n)
    slc_up_rvalid && !up_slc_rready
    |=> slc_up_rvalid && $stable(
      {slc_up_rid, slc_up_rdata, slc_up_rresp, slc_up_rlast}
  ))
  else $error("cghn_slc_rsp: R changed before it was taken");

  assert property (@(posedge clk) disable iff (!rst_n)
    slc_up_bvalid && !up_slc_bready |=> slc_up_bvalid && $stable(
      {slc_up_bid, slc_up_bresp}
  ))
  else $error("cghn_slc_rsp: B changed before it was taken");

  // ==========================================================================
  // Ready entries only
  // ==========================================================================

  assert property (@(posedge clk) disable iff (!rst_n) slc_up_rvalid |-> trk_rsp_rvalid[r_entry_q])
  else $error("cghn_slc_rsp: R of an entry not shown ready");

  assert property (@(posedge clk) disable iff (!rst_n) slc_up_bvalid |-> trk_rsp_bvalid[b_entry_q])
  else $error("cghn_slc_rsp: B of an entry not shown ready");

  // The tracker drops a finished entry in the next cycle, so that it is
  // not sent twice.
  assert property (@(posedge clk) disable iff (!rst_n)
    rsp_trk_rdone_valid |=> !trk_rsp_rvalid[$past(
      rsp_trk_rdone_entry
  )])
  else $error("cghn_slc_rsp: entry still ready after its last R beat");

  assert property (@(posedge clk) disable iff (!rst_n)
    rsp_trk_bdone_valid |=> !trk_rsp_bvalid[$past(
      rsp_trk_bdone_entry
  )])
  else $error("cghn_slc_rsp: entry still ready after its B");

  // ==========================================================================
  // Read bursts
  // ==========================================================================

  // Beats taken of the burst in progress
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_burst_q <= 1'b0;
      beat_q     <= '0;
    end else if (r_take) begin
      in_burst_q <= !slc_up_rlast;
      beat_q     <= slc_up_rlast ? '0 : beat_q + 9'd1;
    end
  end

  always_ff @(posedge clk) begin
    if (r_take) begin
      burst_entry_q <= r_entry_q;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
    r_take && in_burst_q |-> r_entry_q == burst_entry_q)
  else $error("cghn_slc_rsp: R bursts interleaved");

  assert property (@(posedge clk) disable iff (!rst_n)
    r_take |-> slc_up_rlast == (beat_q == {1'b0, r_info.len}))
  else $error("cghn_slc_rsp: RLAST not on the last beat");

  assert property (@(posedge clk) disable iff (!rst_n)
    slc_up_rvalid |-> (slc_up_rid == r_info.id) && (slc_up_rresp == r_info.resp))
  else $error("cghn_slc_rsp: R fields differ from the entry");

  assert property (@(posedge clk) disable iff (!rst_n)
    slc_up_rvalid && (slc_up_rresp != AXI_OKAY) |-> slc_up_rdata == '0)
  else $error("cghn_slc_rsp: error beat with data");

  assert property (@(posedge clk) disable iff (!rst_n)
    rsp_trk_rdone_valid == (r_take && slc_up_rlast))
  else $error("cghn_slc_rsp: read done without the last beat");

  assert property (@(posedge clk) disable iff (!rst_n)
    rsp_trk_rdone_valid |-> rsp_trk_rdone_entry == r_entry_q)
  else $error("cghn_slc_rsp: read done of another entry");

  // Beat 0 reads the half given by the entry and beat 1 the other half.
  always_ff @(posedge clk) begin
    if (r_fill) begin
      fill_half_q <= rsp_lbf_rbeat_half;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
    r_fill && (beat_count_q == '0) |-> rsp_lbf_rbeat_half == fill_info.half)
  else $error("cghn_slc_rsp: first beat from the wrong half");

  assert property (@(posedge clk) disable iff (!rst_n)
    r_fill && (beat_count_q == '0) && (fill_info.len != '0)
    |=> beat_valid_q && (rsp_lbf_rbeat_half != fill_half_q))
  else $error("cghn_slc_rsp: second beat from the wrong half");

  // ==========================================================================
  // Beat register
  // ==========================================================================

  assert property (@(posedge clk) disable iff (!rst_n)
    beat_valid_q |-> trk_rsp_rvalid[rsp_lbf_rbeat_entry])
  else $error("cghn_slc_rsp: beat register holds an entry not shown ready");

  // An idle port takes a ready entry into the beat register, and a held
  // beat moves into an empty R register.
  assert property (@(posedge clk) disable iff (!rst_n)
    !slc_up_rvalid && !beat_valid_q && (trk_rsp_rvalid != '0) |=> beat_valid_q)
  else $error("cghn_slc_rsp: idle R port did not pick a ready entry");

  assert property (@(posedge clk) disable iff (!rst_n)
    !slc_up_rvalid && beat_valid_q |=> slc_up_rvalid)
  else $error("cghn_slc_rsp: held beat did not move into the R register");

  // ==========================================================================
  // Write responses
  // ==========================================================================

  assert property (@(posedge clk) disable iff (!rst_n)
    slc_up_bvalid |-> (slc_up_bid == b_info.id) && (slc_up_bresp == b_info.resp))
  else $error("cghn_slc_rsp: B fields differ from the entry");

  assert property (@(posedge clk) disable iff (!rst_n) rsp_trk_bdone_valid == b_take)
  else $error("cghn_slc_rsp: write done without B");

  assert property (@(posedge clk) disable iff (!rst_n)
    rsp_trk_bdone_valid |-> rsp_trk_bdone_entry == b_entry_q)
  else $error("cghn_slc_rsp: write done of another entry");

  assert property (@(posedge clk) disable iff (!rst_n)
    !slc_up_bvalid && (trk_rsp_bvalid != '0) |=> slc_up_bvalid)
  else $error("cghn_slc_rsp: idle B port did not start a ready entry");

  // ==========================================================================
  // Control known
  // ==========================================================================

  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {slc_up_rvalid, slc_up_bvalid, rsp_trk_rdone_valid, rsp_trk_bdone_valid}
  ))
  else $error("cghn_slc_rsp: unknown control");

endmodule
