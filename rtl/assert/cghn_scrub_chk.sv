// ============================================================================
// cghn_scrub_chk.sv : assertions for the scrubber
// ============================================================================

module cghn_scrub_chk
  import cghn_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
    input logic                scr_trk_probe_valid,
    input set_t                scr_trk_probe_set,
    input logic                trk_scr_probe_ready,
    input logic                sf_scr_scrub_valid,
    input sf_scrub_t           sf_scr_scrub,
    input logic                sf_scr_deferred,
    input logic                scr_snp_req_valid,
    input snp_req_t            scr_snp_req,
    input logic                snp_scr_req_ready,
    input logic                snp_scr_result_valid,
    // Data and bad flags of a query result are checked in the snoop engine.
    /* verilator lint_off UNUSEDSIGNAL */
    input snp_result_t         snp_scr_result,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                scr_trk_clear_valid,
    input scrub_update_t       scr_trk_clear,
    input logic                trk_scr_clear_ready,
    input logic                scr_trk_done_valid,
    input trk_t                scr_trk_done_idx,
    input logic                scr_reg_deferred_event,
    input logic          [7:0] scr_reg_clear_count
);

  // The disable iff samples the asynchronous reset, not a flop input.
  /* verilator lint_off SYNCASYNCNET */

  logic                   probe_fire;
  logic                   clear_fire;
  logic                   probe_out_q;
  set_t                   probe_set_q;
  set_t                   next_set_q;
  trk_vec_t               live_q;
  trk_vec_t               cleared_q;
  way_vec_t               query_q     [TRK_DEPTH];
  cl_vec_t  [SF_WAYS-1:0] holders_q   [TRK_DEPTH];
  tag_t     [SF_WAYS-1:0] tags_q      [TRK_DEPTH];
  set_t                   scrub_set_q [TRK_DEPTH];

  assign probe_fire = scr_trk_probe_valid && trk_scr_probe_ready;
  assign clear_fire = scr_trk_clear_valid && trk_scr_clear_ready;

  // ==========================================================================
  // Probes
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      probe_out_q <= 1'b0;
      probe_set_q <= '0;
      next_set_q  <= '0;
    end else begin
      if (probe_fire) begin
        probe_out_q <= 1'b1;
        probe_set_q <= scr_trk_probe_set;
      end else if (sf_scr_scrub_valid || sf_scr_deferred) begin
        probe_out_q <= 1'b0;
      end
      if (sf_scr_scrub_valid) begin
        next_set_q <= probe_set_q + 1'b1;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {scr_trk_probe_valid, trk_scr_probe_ready, sf_scr_scrub_valid, sf_scr_deferred}
  ))
  else $error("cghn_scrub: unknown probe handshake");

  assert property (@(posedge clk) disable iff (!rst_n)
    scr_trk_probe_valid && !trk_scr_probe_ready |=>
        scr_trk_probe_valid && $stable(
      scr_trk_probe_set
  ))
  else $error("cghn_scrub: probe changed while stalled");

  assert property (@(posedge clk) disable iff (!rst_n)
    probe_fire |-> scr_trk_probe_set == next_set_q && !probe_out_q)
  else $error("cghn_scrub: probe out of walk order or while one is outstanding");

  assert property (@(posedge clk) disable iff (!rst_n)
    sf_scr_scrub_valid || sf_scr_deferred |->
        probe_out_q && !(sf_scr_scrub_valid && sf_scr_deferred))
  else $error("cghn_scrub: probe answer without a probe");

  assert property (@(posedge clk) disable iff (!rst_n)
    sf_scr_scrub_valid |-> sf_scr_scrub.set == probe_set_q && !live_q[sf_scr_scrub.trk_idx])
  else $error("cghn_scrub: scrub for another set or a live entry");

  // Every spawn must find a free scrubber slot, because the probe does not
  // wait for one.
  assert property (@(posedge clk) disable iff (!rst_n) sf_scr_scrub_valid |-> $countones(
      live_q
  ) < INT_DEPTH)
  else $error("cghn_scrub: scrub spawned with every slot live");

  // ==========================================================================
  // Scrub transactions
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q    <= '0;
      cleared_q <= '0;
    end else begin
      for (int r = 0; r < TRK_DEPTH; r++) begin
        if (sf_scr_scrub_valid && sf_scr_scrub.trk_idx == trk_t'(r)) begin
          live_q[r]      <= 1'b1;
          cleared_q[r]   <= 1'b0;
          query_q[r]     <= sf_scr_scrub.query;
          holders_q[r]   <= sf_scr_scrub.holders;
          tags_q[r]      <= sf_scr_scrub.tags;
          scrub_set_q[r] <= sf_scr_scrub.set;
        end else if (scr_trk_done_valid && scr_trk_done_idx == trk_t'(r)) begin
          live_q[r] <= 1'b0;
        end else if (clear_fire && scr_trk_clear.trk_idx == trk_t'(r)) begin
          cleared_q[r] <= 1'b1;
        end
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        scr_snp_req_valid,
        snp_scr_req_ready,
        scr_trk_clear_valid,
        trk_scr_clear_ready,
        scr_trk_done_valid,
        scr_reg_clear_count
      }
  ))
  else $error("cghn_scrub: unknown handshake or counter");

  assert property (@(posedge clk) disable iff (!rst_n)
    scr_snp_req_valid && !snp_scr_req_ready |=> scr_snp_req_valid && $stable(
      scr_snp_req
  ))
  else $error("cghn_scrub: query changed while stalled");

  assert property (@(posedge clk) disable iff (!rst_n)
    scr_snp_req_valid |-> scr_snp_req.op == SNP_QUERY && live_q[scr_snp_req.trk_idx] &&
        query_q[scr_snp_req.trk_idx][scr_snp_req.way] &&
        scr_snp_req.targets == holders_q[scr_snp_req.trk_idx][scr_snp_req.way] &&
        scr_snp_req.line == {tags_q[scr_snp_req.trk_idx][scr_snp_req.way],
                             scrub_set_q[scr_snp_req.trk_idx]})
  else $error("cghn_scrub: query for a way or line the scrub did not name");

  assert property (@(posedge clk) disable iff (!rst_n)
    snp_scr_result_valid |-> live_q[snp_scr_result.trk_idx] &&
        query_q[snp_scr_result.trk_idx][snp_scr_result.way] &&
        ((snp_scr_result.invalid | snp_scr_result.kept) &
         ~holders_q[snp_scr_result.trk_idx][snp_scr_result.way]) == '0)
  else $error("cghn_scrub: query result for no live scrub or outside its holders");

  assert property (@(posedge clk) disable iff (!rst_n)
    scr_trk_clear_valid && !trk_scr_clear_ready |=> scr_trk_clear_valid && $stable(
      scr_trk_clear
  ))
  else $error("cghn_scrub: clear changed while stalled");

  assert property (@(posedge clk) disable iff (!rst_n)
    scr_trk_clear_valid |-> live_q[scr_trk_clear.trk_idx] && !cleared_q[scr_trk_clear.trk_idx])
  else $error("cghn_scrub: clear for no live scrub or a second clear");

  for (genvar w = 0; w < SF_WAYS; w++) begin : g_way
    assert property (@(posedge clk) disable iff (!rst_n)
      scr_trk_clear_valid |->
          (scr_trk_clear.clear[w] & ~holders_q[scr_trk_clear.trk_idx][w]) == '0 &&
          (query_q[scr_trk_clear.trk_idx][w] || scr_trk_clear.clear[w] == '0))
    else $error("cghn_scrub: clear of way %0d outside the queried holders", w);
  end

  assert property (@(posedge clk) disable iff (!rst_n)
    scr_trk_done_valid |-> live_q[scr_trk_done_idx] && !(clear_fire &&
        scr_trk_clear.trk_idx == scr_trk_done_idx))
  else $error("cghn_scrub: done for no live scrub or with its clear");

  assert property (@(posedge clk) disable iff (!rst_n) scr_reg_clear_count != '0 |-> $past(
      clear_fire
  ))
  else $error("cghn_scrub: clear count without a clear");

  assert property (@(posedge clk) disable iff (!rst_n) scr_reg_deferred_event == $past(
      sf_scr_deferred
  ))
  else $error("cghn_scrub: deferral event does not follow the deferral");

endmodule
