// ============================================================================
// cghn_snoop_chk.sv : assertions for the snoop engine
// ============================================================================

module cghn_snoop_chk
  import cghn_pkg::*;
#(
    parameter int ENTRIES = TRK_DEPTH + INT_DEPTH * SF_WAYS
) (
    input logic                              clk,
    input logic                              rst_n,
    input inst_t                             soc_hn_instance,
    input logic                              trk_snp_req_valid,
    input snp_req_t                          trk_snp_req,
    input logic                              snp_trk_req_ready,
    input logic                              scr_snp_req_valid,
    input snp_req_t                          scr_snp_req,
    input logic                              snp_scr_req_ready,
    input cl_vec_t                           hn_cl_snp_valid,
    input snp_flit_t                         hn_cl_snp_flit      [N_CLUSTERS],
    input cl_vec_t                           cl_hn_snp_credit,
    input logic                              snp_trk_result_valid,
    input snp_result_t                       snp_trk_result,
    input logic                              snp_scr_result_valid,
    input snp_result_t                       snp_scr_result,
    input cl_vec_t                           fen_all_active,
    input cl_vec_t                           fen_all_join,
    input cl_vec_t                           fen_all_fenced,
    input logic                              fen_all_tick,
    input cl_vec_t                           snp_fen_timeout,
    // Only the index and line of a payload are read.
    /* verilator lint_off UNUSEDSIGNAL */
    input snp_req_t                          entry_payload       [   ENTRIES],
    /* verilator lint_on UNUSEDSIGNAL */
    input logic        [        ENTRIES-1:0] entry_expiring      [N_CLUSTERS],
    input logic        [        ENTRIES-1:0] expired_q           [N_CLUSTERS],
    input cl_vec_t                           expired_found,
    input logic        [        ENTRIES-1:0] expired_onehot      [N_CLUSTERS],
    input logic        [$clog2(ENTRIES)-1:0] expired_index       [N_CLUSTERS],
    input logic                              snp_fen_synd_valid,
    input synd_t                             snp_fen_synd,
    input logic                              fen_snp_synd_ready
);

  // The disable iff samples the asynchronous reset, not a flop input.
  /* verilator lint_off SYNCASYNCNET */

  localparam int COUNT_W = $clog2(DN_CREDIT_MAX + 2);

  logic                   trk_fire;
  logic                   scr_fire;
  trk_vec_t               trk_out_q;
  cl_vec_t                trk_targets_q  [ TRK_DEPTH];
  way_vec_t               scr_out_q      [ TRK_DEPTH];
  cl_vec_t                scr_targets_q  [ TRK_DEPTH] [SF_WAYS];
  cl_vec_t                flit_trk;
  cl_vec_t                flit_scr;
  cl_vec_t                trk_flown_q    [ TRK_DEPTH];
  cl_vec_t                scr_flown_q    [ TRK_DEPTH] [SF_WAYS];
  logic     [COUNT_W-1:0] credit_q       [N_CLUSTERS];
  cl_vec_t                trk_verdict;
  cl_vec_t                scr_verdict;
  logic     [ENTRIES-1:0] expiring_last_q[N_CLUSTERS];
  logic     [ENTRIES-1:0] expired_any;
  trk_t                   payload_trk_q  [   ENTRIES];
  line_t                  payload_line_q [   ENTRIES];
  logic     [ENTRIES-1:0] payload_moved;

  assign trk_fire    = trk_snp_req_valid && snp_trk_req_ready;
  assign scr_fire    = scr_snp_req_valid && snp_scr_req_ready;
  assign trk_verdict = snp_trk_result.invalid | snp_trk_result.kept;
  assign scr_verdict = snp_scr_result.invalid | snp_scr_result.kept;

  // ==========================================================================
  // Outstanding requests
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_out_q <= '0;
    end else begin
      for (int r = 0; r < TRK_DEPTH; r++) begin
        if (trk_fire && trk_snp_req.trk_idx == trk_t'(r)) begin
          trk_out_q[r]     <= 1'b1;
          trk_targets_q[r] <= trk_snp_req.targets;
        end else if (snp_trk_result_valid && snp_trk_result.trk_idx == trk_t'(r)) begin
          trk_out_q[r] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int r = 0; r < TRK_DEPTH; r++) begin
        scr_out_q[r] <= '0;
      end
    end else begin
      for (int r = 0; r < TRK_DEPTH; r++) begin
        for (int w = 0; w < SF_WAYS; w++) begin
          if (scr_fire && scr_snp_req.trk_idx == trk_t'(r) && scr_snp_req.way == way_t'(w)) begin
            scr_out_q[r][w]     <= 1'b1;
            scr_targets_q[r][w] <= scr_snp_req.targets;
          end else if (snp_scr_result_valid && snp_scr_result.trk_idx == trk_t'(r) &&
                       snp_scr_result.way == way_t'(w)) begin
            scr_out_q[r][w] <= 1'b0;
          end
        end
      end
    end
  end

  // Targets that have seen the SNP flit of each live request. No index is
  // live for both sources, so a flit belongs to the tracker when its index is
  // live there.
  always_comb begin
    for (int c = 0; c < N_CLUSTERS; c++) begin
      flit_trk[c] = hn_cl_snp_valid[c] && trk_out_q[hn_cl_snp_flit[c].trk_idx];
      flit_scr[c] = hn_cl_snp_valid[c] && !trk_out_q[hn_cl_snp_flit[c].trk_idx];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int r = 0; r < TRK_DEPTH; r++) begin
        trk_flown_q[r] <= '0;
        for (int w = 0; w < SF_WAYS; w++) begin
          scr_flown_q[r][w] <= '0;
        end
      end
    end else begin
      for (int r = 0; r < TRK_DEPTH; r++) begin
        for (int c = 0; c < N_CLUSTERS; c++) begin
          if (flit_trk[c] && hn_cl_snp_flit[c].trk_idx == trk_t'(r)) begin
            trk_flown_q[r][c] <= 1'b1;
          end
          for (int w = 0; w < SF_WAYS; w++) begin
            if (flit_scr[c] && hn_cl_snp_flit[c].trk_idx == trk_t'(r) &&
                hn_cl_snp_flit[c].way == way_t'(w)) begin
              scr_flown_q[r][w][c] <= 1'b1;
            end
          end
        end
        if (trk_fire && trk_snp_req.trk_idx == trk_t'(r)) begin
          trk_flown_q[r] <= '0;
        end
        for (int w = 0; w < SF_WAYS; w++) begin
          if (scr_fire && scr_snp_req.trk_idx == trk_t'(r) && scr_snp_req.way == way_t'(w)) begin
            scr_flown_q[r][w] <= '0;
          end
        end
      end
    end
  end

  // ==========================================================================
  // Requests
  // ==========================================================================

  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {trk_snp_req_valid, snp_trk_req_ready, scr_snp_req_valid, snp_scr_req_ready}
  ))
  else $error("cghn_snoop: unknown request handshake");

  assert property (@(posedge clk) disable iff (!rst_n)
    trk_snp_req_valid && !snp_trk_req_ready |=> trk_snp_req_valid && $stable(
      trk_snp_req
  ))
  else $error("cghn_snoop: tracker request changed while stalled");

  assert property (@(posedge clk) disable iff (!rst_n)
    scr_snp_req_valid && !snp_scr_req_ready |=> scr_snp_req_valid && $stable(
      scr_snp_req
  ))
  else $error("cghn_snoop: scrub request changed while stalled");

  assert property (@(posedge clk) disable iff (!rst_n) trk_snp_req_valid |-> !$isunknown(
      trk_snp_req
  ) && trk_snp_req.op <= SNP_QUERY)
  else $error("cghn_snoop: tracker request unknown or with an illegal op");

  assert property (@(posedge clk) disable iff (!rst_n) scr_snp_req_valid |-> !$isunknown(
      scr_snp_req
  ) && scr_snp_req.op == SNP_QUERY)
  else $error("cghn_snoop: scrub request unknown or not a query");

  // One snoop ID, one live request, and no index shared by both sources
  assert property (@(posedge clk) disable iff (!rst_n)
    trk_fire |-> !trk_out_q[trk_snp_req.trk_idx] && scr_out_q[trk_snp_req.trk_idx] == '0)
  else $error("cghn_snoop: tracker request for an index already snooping");

  assert property (@(posedge clk) disable iff (!rst_n)
    scr_fire |-> !scr_out_q[scr_snp_req.trk_idx][scr_snp_req.way] && !trk_out_q[scr_snp_req.trk_idx])
  else $error("cghn_snoop: scrub request for a snoop ID already live");

  // ==========================================================================
  // SNP channel
  // ==========================================================================

  for (genvar c = 0; c < N_CLUSTERS; c++) begin : g_cluster
    // Credits granted and not yet used by a visible flit
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        credit_q[c] <= '0;
      end else if (!fen_all_active[c] || fen_all_join[c]) begin
        credit_q[c] <= '0;
      end else begin
        credit_q[c] <= credit_q[c] + COUNT_W'(cl_hn_snp_credit[c]) - COUNT_W'(hn_cl_snp_valid[c]);
      end
    end

    assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(hn_cl_snp_valid[c]))
    else $error("cghn_snoop: unknown SNP valid of cluster %0d", c);

    assert property (@(posedge clk) disable iff (!rst_n) hn_cl_snp_valid[c] |-> credit_q[c] != '0)
    else $error("cghn_snoop: snoop to cluster %0d without a credit", c);

    assert property (@(posedge clk) disable iff (!rst_n) hn_cl_snp_valid[c] |-> $past(
        fen_all_active[c] && !fen_all_fenced[c]
    ))
    else $error("cghn_snoop: snoop to fenced or inactive cluster %0d", c);

    assert property (@(posedge clk) disable iff (!rst_n) hn_cl_snp_valid[c] |-> !$isunknown(
        hn_cl_snp_flit[c]
    ) && ^hn_cl_snp_flit[c] == 1'b0)
    else $error("cghn_snoop: SNP flit to cluster %0d unknown or with odd parity", c);

    // Every flit belongs to a live request that targets the cluster, once
    assert property (@(posedge clk) disable iff (!rst_n)
      flit_trk[c] |->
          trk_targets_q[hn_cl_snp_flit[c].trk_idx][c] &&
          !trk_flown_q[hn_cl_snp_flit[c].trk_idx][c])
    else $error("cghn_snoop: SNP flit to cluster %0d outside its tracker request or twice", c);

    assert property (@(posedge clk) disable iff (!rst_n)
      flit_scr[c] |-> hn_cl_snp_flit[c].op == SNP_QUERY &&
          scr_out_q[hn_cl_snp_flit[c].trk_idx][hn_cl_snp_flit[c].way] &&
          scr_targets_q[hn_cl_snp_flit[c].trk_idx][hn_cl_snp_flit[c].way][c] &&
          !scr_flown_q[hn_cl_snp_flit[c].trk_idx][hn_cl_snp_flit[c].way][c])
    else $error("cghn_snoop: SNP flit to cluster %0d for no live request or twice", c);

    assert property (@(posedge clk) disable iff (!rst_n)
      hn_cl_snp_valid[c] |-> hn_cl_snp_flit[c].addr[OFFSET_W-1:0] == '0 &&
          hn_cl_snp_flit[c].addr[IL_LSB+:IL_W] == soc_hn_instance &&
          hn_cl_snp_flit[c].op <= SNP_QUERY)
    else $error("cghn_snoop: SNP flit to cluster %0d with a bad address or op", c);
  end

  // ==========================================================================
  // Results
  // ==========================================================================

  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {snp_trk_result_valid, snp_scr_result_valid, snp_fen_timeout}
  ))
  else $error("cghn_snoop: unknown result valid or timeout");

  assert property (@(posedge clk) disable iff (!rst_n) snp_trk_result_valid |-> !$isunknown(
      snp_trk_result
  ) && trk_out_q[snp_trk_result.trk_idx])
  else $error("cghn_snoop: tracker result without a request");

  assert property (@(posedge clk) disable iff (!rst_n) snp_scr_result_valid |-> !$isunknown(
      snp_scr_result
  ) && scr_out_q[snp_scr_result.trk_idx][snp_scr_result.way])
  else $error("cghn_snoop: scrub result without a request");

  // Every target gets exactly one verdict
  assert property (@(posedge clk) disable iff (!rst_n)
    snp_trk_result_valid |-> (snp_trk_result.invalid & snp_trk_result.kept) == '0 &&
        trk_verdict == trk_targets_q[snp_trk_result.trk_idx] &&
        (snp_trk_result.timed_out & ~snp_trk_result.invalid) == '0)
  else $error("cghn_snoop: tracker result verdicts do not match the targets");

  assert property (@(posedge clk) disable iff (!rst_n)
    snp_scr_result_valid |-> (snp_scr_result.invalid & snp_scr_result.kept) == '0 &&
        scr_verdict == scr_targets_q[snp_scr_result.trk_idx][snp_scr_result.way] &&
        (snp_scr_result.timed_out & ~snp_scr_result.invalid) == '0)
  else $error("cghn_snoop: scrub result verdicts do not match the targets");

  // Data comes from a target that answered
  assert property (@(posedge clk) disable iff (!rst_n)
    snp_trk_result_valid && snp_trk_result.data |->
        trk_verdict[snp_trk_result.data_source] &&
        !snp_trk_result.timed_out[snp_trk_result.data_source])
  else $error("cghn_snoop: tracker result data from a cluster that did not answer");

  assert property (@(posedge clk) disable iff (!rst_n)
    snp_scr_result_valid |-> !snp_scr_result.data)
  else $error("cghn_snoop: query result with data");

  // ==========================================================================
  // Timeout and syndromes
  // ==========================================================================

  // Expired snoops of each cluster, registered at the tick
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < N_CLUSTERS; c++) begin
        expiring_last_q[c] <= '0;
      end
    end else begin
      for (int c = 0; c < N_CLUSTERS; c++) begin
        expiring_last_q[c] <= entry_expiring[c];
      end
    end
  end

  for (genvar c = 0; c < N_CLUSTERS; c++) begin : g_expiry
    assert property (@(posedge clk) disable iff (!rst_n) expired_q[c] == expiring_last_q[c])
    else $error("cghn_snoop: expired snoops of cluster %0d are not those of the last cycle", c);

    assert property (@(posedge clk) disable iff (!rst_n) snp_fen_timeout[c] == expired_found[c])
    else $error("cghn_snoop: timeout flag of cluster %0d disagrees with its expired snoops", c);

    cghn_first_one_prefix_chk #(
        .N(ENTRIES)
    ) u_expired_prefix_chk (
        .clk         (clk),
        .rst_n       (rst_n),
        .first_vector(expired_q[c]),
        .first_found (expired_found[c]),
        .first_onehot(expired_onehot[c]),
        .first_index (expired_index[c])
    );
  end

  // The payload read in the cycle after the tick is still the expired one's
  always_ff @(posedge clk) begin
    for (int i = 0; i < ENTRIES; i++) begin
      payload_trk_q[i]  <= entry_payload[i].trk_idx;
      payload_line_q[i] <= entry_payload[i].line;
    end
  end

  always_comb begin
    expired_any = '0;
    for (int c = 0; c < N_CLUSTERS; c++) begin
      expired_any = expired_any | expired_q[c];
    end
    for (int i = 0; i < ENTRIES; i++) begin
      payload_moved[i] = expired_any[i] && (entry_payload[i].trk_idx !== payload_trk_q[i] ||
          entry_payload[i].line !== payload_line_q[i]);
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) payload_moved == '0)
  else
    $error(
        "cghn_snoop: payload of an expired entry changed after the tick, entries %h", payload_moved
    );

  assert property (@(posedge clk) disable iff (!rst_n) snp_fen_timeout != '0 |-> $past(
      fen_all_tick
  ))
  else $error("cghn_snoop: timeout without a tick");

  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {snp_fen_synd_valid, fen_snp_synd_ready}
  ))
  else $error("cghn_snoop: unknown syndrome handshake");

  assert property (@(posedge clk) disable iff (!rst_n)
    snp_fen_synd_valid && !fen_snp_synd_ready |=> snp_fen_synd_valid && $stable(
      snp_fen_synd
  ))
  else $error("cghn_snoop: syndrome changed while stalled");

  assert property (@(posedge clk) disable iff (!rst_n) snp_fen_synd_valid |-> !$isunknown(
      snp_fen_synd
  ) && (snp_fen_synd.src == SYN_BAD_SRSP || snp_fen_synd.src == SYN_TIMEOUT) &&
      int'(snp_fen_synd.cluster) < N_CLUSTERS)
  else $error("cghn_snoop: syndrome with an unknown source or cluster");

endmodule
