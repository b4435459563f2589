// ============================================================================
// cghn_snoop.sv : snoop multicast, collection and timeout
// ============================================================================

module cghn_snoop
  import cghn_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  inst_t                          soc_hn_instance,
    input  logic                           trk_snp_req_valid,
    input  snp_req_t                       trk_snp_req,
    output logic                           snp_trk_req_ready,
    input  logic                           scr_snp_req_valid,
    input  snp_req_t                       scr_snp_req,
    output logic                           snp_scr_req_ready,
    output cl_vec_t                        hn_cl_snp_valid,
    output snp_flit_t                      hn_cl_snp_flit        [N_CLUSTERS],
    input  cl_vec_t                        cl_hn_snp_credit,
    input  cl_vec_t                        ing_snp_srsp_valid,
    input  srsp_msg_t                      ing_snp_srsp          [N_CLUSTERS],
    output logic                           snp_trk_result_valid,
    output snp_result_t                    snp_trk_result,
    output logic                           snp_scr_result_valid,
    output snp_result_t                    snp_scr_result,
    input  cl_vec_t                        fen_all_active,
    input  cl_vec_t                        fen_all_ack_next,
    input  cl_vec_t                        fen_all_join,
    input  cl_vec_t                        fen_all_fenced,
    input  logic                           fen_all_tick,
    output cl_vec_t                        snp_fen_timeout,
    output cl_vec_t                        snp_fen_credit_timeout,
    output line_t                          snp_fen_line          [N_CLUSTERS],
    output cl_vec_t                        snp_fen_busy,
    output logic                           snp_fen_synd_valid,
    output synd_t                          snp_fen_synd,
    input  logic                           fen_snp_synd_ready,
    output logic        [2*N_CLUSTERS-1:0] snp_reg_synd_drop
);

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam int SCR_ROWS = INT_DEPTH;
  localparam int SCR_ENTRIES = SCR_ROWS * SF_WAYS;
  localparam int SCR_ENTRY_W = $clog2(SCR_ENTRIES);
  localparam int ROW_INDEX_W = $clog2(SCR_ROWS);
  localparam int ENTRIES = TRK_DEPTH + SCR_ENTRIES;
  localparam int ENTRY_INDEX_W = $clog2(ENTRIES);
  localparam int TRK_GROUP = 8;

  // ==========================================================================
  // Declarations
  // ==========================================================================

  // Input registers
  logic                            trk_in_valid_q;
  snp_req_t                        trk_in_q;
  logic                            scr_in_valid_q;
  snp_req_t                        scr_in_q;

  // Accept
  cl_vec_t                         cluster_dead;
  cl_vec_t                         trk_send;
  cl_vec_t                         scr_send;
  logic        [     SCR_ROWS-1:0] row_live;
  logic        [     SCR_ROWS-1:0] row_match;
  logic        [     SCR_ROWS-1:0] row_free_first;
  logic                            row_free_found;
  // Only the one-hot form of the free row is used.
  /* verilator lint_off UNUSEDSIGNAL */
  (* unused *)logic        [  ROW_INDEX_W-1:0] row_free_index;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [     SCR_ROWS-1:0] row_select;
  logic                            row_ok;
  logic                            trk_ready;
  logic                            scr_ready;
  logic        [              1:0] source_req;
  logic        [              1:0] source_gnt;
  logic                            source_gnt_index;
  logic                            trk_take;
  logic                            scr_take;
  cl_vec_t                         take_targets;
  cl_vec_t                         take_dead;

  // Send ports
  snp_req_t                        entry_payload        [    ENTRIES];
  logic        [      ENTRIES-1:0] port_unsent          [ N_CLUSTERS];
  logic        [      ENTRIES-1:0] port_sent            [ N_CLUSTERS];
  snp_req_t                        port_pick            [ N_CLUSTERS];
  cl_vec_t                         port_credit_timeout;

  // Responses
  cl_vec_t                         resp_snoop;
  cl_vec_t                         resp_data;
  cl_state_e                       resp_state           [ N_CLUSTERS];
  cl_vec_t                         resp_accepted;
  cl_vec_t                         resp_bad;
  synd_t                           resp_entry           [ N_CLUSTERS];

  // Tracker entries
  way_t                            trk_way_q            [  TRK_DEPTH];
  snp_op_e                         trk_op_q             [  TRK_DEPTH];
  line_t                           trk_line_q           [  TRK_DEPTH];
  cl_vec_t                         trk_unsent           [  TRK_DEPTH];
  cl_vec_t                         trk_pending          [  TRK_DEPTH];
  cl_vec_t                         trk_sent             [  TRK_DEPTH];
  logic        [    TRK_DEPTH-1:0] trk_alloc;
  logic        [    TRK_DEPTH-1:0] trk_report;
  logic        [    TRK_DEPTH-1:0] trk_live;
  logic        [    TRK_DEPTH-1:0] trk_complete;
  cl_vec_t                         trk_hit              [  TRK_DEPTH];
  cl_vec_t                         trk_accept           [  TRK_DEPTH];
  cl_vec_t                         trk_expire           [  TRK_DEPTH];
  cl_vec_t                         trk_invalid          [  TRK_DEPTH];
  cl_vec_t                         trk_kept             [  TRK_DEPTH];
  cl_vec_t                         trk_timed_out        [  TRK_DEPTH];
  cl_vec_t                         trk_data_from        [  TRK_DEPTH];
  logic        [    TRK_DEPTH-1:0] trk_bad;

  // Scrub rows and entries
  trk_t                            row_trk_q            [   SCR_ROWS];
  line_t                           scr_line_q           [SCR_ENTRIES];
  cl_vec_t                         scr_unsent           [SCR_ENTRIES];
  cl_vec_t                         scr_pending          [SCR_ENTRIES];
  cl_vec_t                         scr_sent             [SCR_ENTRIES];
  logic        [  SCR_ENTRIES-1:0] scr_alloc;
  logic        [  SCR_ENTRIES-1:0] scr_report;
  logic        [  SCR_ENTRIES-1:0] scr_live;
  logic        [  SCR_ENTRIES-1:0] scr_complete;
  cl_vec_t                         scr_hit              [SCR_ENTRIES];
  cl_vec_t                         scr_accept           [SCR_ENTRIES];
  cl_vec_t                         scr_expire           [SCR_ENTRIES];
  cl_vec_t                         scr_invalid          [SCR_ENTRIES];
  cl_vec_t                         scr_kept             [SCR_ENTRIES];
  cl_vec_t                         scr_timed_out        [SCR_ENTRIES];
  cl_vec_t                         scr_data_from        [SCR_ENTRIES];
  logic        [  SCR_ENTRIES-1:0] scr_bad;

  // Results
  logic        [    TRK_DEPTH-1:0] trk_gnt;
  trk_t                            trk_gnt_index;
  logic                            trk_result_load;
  snp_result_t                     trk_result_s0;
  cl_vec_t                         trk_result_data_from;
  cl_t                             trk_result_source;
  // The source index alone is used.
  /* verilator lint_off UNUSEDSIGNAL */
  (* unused *)logic                            trk_source_found;
  (* unused *)cl_vec_t                         trk_source_onehot;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [  SCR_ENTRIES-1:0] scr_gnt;
  logic        [  SCR_ENTRY_W-1:0] scr_gnt_index;
  logic                            scr_result_load;
  snp_result_t                     scr_result_s0;
  cl_vec_t                         scr_result_data_from;
  cl_t                             scr_result_source;
  /* verilator lint_off UNUSEDSIGNAL */
  (* unused *)logic                            scr_source_found;
  (* unused *)cl_vec_t                         scr_source_onehot;
  /* verilator lint_on UNUSEDSIGNAL */

  // Timeout and syndromes
  logic        [      ENTRIES-1:0] entry_expiring       [ N_CLUSTERS];
  cl_vec_t                         timeout_event;
  logic        [      ENTRIES-1:0] expired_q            [ N_CLUSTERS];
  logic        [      ENTRIES-1:0] expired_onehot       [ N_CLUSTERS];
  // The one-hot form of the first expired entry is enough, and the timeout
  // flags already tell whether there is one.
  /* verilator lint_off UNUSEDSIGNAL */
  (* unused *)cl_vec_t                         expired_found;
  (* unused *)logic        [ENTRY_INDEX_W-1:0] expired_index        [ N_CLUSTERS];
  /* verilator lint_on UNUSEDSIGNAL */
  trk_t                            timeout_trk_idx      [ N_CLUSTERS];
  line_t                           timeout_line         [ N_CLUSTERS];
  line_t                           credit_line_q        [ N_CLUSTERS];

  // ==========================================================================
  // Input registers
  // ==========================================================================

  // One request of each source waits here, so that the ready of one source
  // never depends on the valid of the other.
  assign snp_trk_req_ready = !trk_in_valid_q || trk_take;
  assign snp_scr_req_ready = !scr_in_valid_q || scr_take;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_in_valid_q <= 1'b0;
      trk_in_q       <= '0;
    end else if (snp_trk_req_ready) begin
      trk_in_valid_q <= trk_snp_req_valid;
      if (trk_snp_req_valid) begin
        trk_in_q <= trk_snp_req;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scr_in_valid_q <= 1'b0;
      scr_in_q       <= '0;
    end else if (snp_scr_req_ready) begin
      scr_in_valid_q <= scr_snp_req_valid;
      if (scr_snp_req_valid) begin
        scr_in_q <= scr_snp_req;
      end
    end
  end

  // ==========================================================================
  // Accept
  // ==========================================================================

  // A target that is fenced or not joined gets no snoop and is completed at
  // once as timed out. The other targets are sent by their own ports, so a
  // request never waits for a cluster's credits.
  assign cluster_dead = fen_all_fenced | ~fen_all_active;
  assign trk_send     = trk_in_q.targets & ~cluster_dead;
  assign scr_send     = scr_in_q.targets & ~cluster_dead;

  // Scrub row of the request's entry, or the first free row
  always_comb begin
    for (int k = 0; k < SCR_ROWS; k++) begin
      row_live[k]  = scr_live[k*SF_WAYS+:SF_WAYS] != '0;
      row_match[k] = row_live[k] && row_trk_q[k] == scr_in_q.trk_idx;
    end
  end

  cghn_first_one #(
      .N(SCR_ROWS)
  ) u_row_free (
      .first_vector(~row_live),
      .first_found (row_free_found),
      .first_onehot(row_free_first),
      .first_index (row_free_index)
  );

  assign row_select = (row_match != '0) ? row_match : row_free_first;
  assign row_ok     = (row_match != '0) || row_free_found;

  // A tracker request whose index still has a result to report waits for it.
  assign trk_ready  = trk_in_valid_q && !trk_live[trk_in_q.trk_idx];
  assign scr_ready  = scr_in_valid_q && row_ok;

  // Source arbitration, bit 0 tracker and bit 1 scrubber
  assign source_req = {scr_ready, trk_ready};

  cghn_rr_arb #(
      .N(2)
  ) u_source_arb (
      .clk          (clk),
      .rst_n        (rst_n),
      .arb_req      (source_req),
      .arb_advance  (1'b1),
      .arb_gnt      (source_gnt),
      .arb_gnt_index(source_gnt_index)
  );

  assign trk_take  = source_gnt[0];
  assign scr_take  = source_gnt[1];
  assign take_targets = source_gnt_index ? scr_in_q.targets : trk_in_q.targets;
  assign take_dead    = take_targets & cluster_dead;

  // ==========================================================================
  // Send ports
  // ==========================================================================

  // Entries 0 to TRK_DEPTH-1 are the tracker's, the scrub entries follow.
  always_comb begin
    for (int r = 0; r < TRK_DEPTH; r++) begin
      entry_payload[r]         = '0;
      entry_payload[r].trk_idx = trk_t'(r);
      entry_payload[r].way     = trk_way_q[r];
      entry_payload[r].op      = trk_op_q[r];
      entry_payload[r].line    = trk_line_q[r];
    end
    for (int e = 0; e < SCR_ENTRIES; e++) begin
      entry_payload[TRK_DEPTH+e]         = '0;
      entry_payload[TRK_DEPTH+e].trk_idx = row_trk_q[e/SF_WAYS];
      entry_payload[TRK_DEPTH+e].way     = way_t'(e % SF_WAYS);
      entry_payload[TRK_DEPTH+e].op      = SNP_QUERY;
      entry_payload[TRK_DEPTH+e].line    = scr_line_q[e];
    end
  end

  always_comb begin
    for (int c = 0; c < N_CLUSTERS; c++) begin
      for (int r = 0; r < TRK_DEPTH; r++) begin
        port_unsent[c][r] = trk_unsent[r][c];
      end
      for (int e = 0; e < SCR_ENTRIES; e++) begin
        port_unsent[c][TRK_DEPTH+e] = scr_unsent[e][c];
      end
    end
  end

  always_comb begin
    for (int c = 0; c < N_CLUSTERS; c++) begin
      for (int r = 0; r < TRK_DEPTH; r++) begin
        trk_sent[r][c] = port_sent[c][r];
      end
      for (int e = 0; e < SCR_ENTRIES; e++) begin
        scr_sent[e][c] = port_sent[c][TRK_DEPTH+e];
      end
    end
  end

  for (genvar c = 0; c < N_CLUSTERS; c++) begin : g_port
    cghn_snp_port #(
        .ENTRIES(ENTRIES)
    ) u_port (
        .clk                (clk),
        .rst_n              (rst_n),
        .soc_hn_instance    (soc_hn_instance),
        .port_unsent        (port_unsent[c]),
        .port_payload       (entry_payload),
        .port_sent          (port_sent[c]),
        .port_pick          (port_pick[c]),
        .cluster_active     (fen_all_active[c]),
        .cluster_ack_next   (fen_all_ack_next[c]),
        .cluster_fenced     (fen_all_fenced[c]),
        .cluster_join       (fen_all_join[c]),
        .timeout_tick       (fen_all_tick),
        .port_credit_timeout(port_credit_timeout[c]),
        .hn_cl_snp_valid    (hn_cl_snp_valid[c]),
        .hn_cl_snp_flit     (hn_cl_snp_flit[c]),
        .cl_hn_snp_credit   (cl_hn_snp_credit[c])
    );
  end

  // ==========================================================================
  // Responses
  // ==========================================================================

  always_comb begin
    for (int c = 0; c < N_CLUSTERS; c++) begin
      resp_snoop[c] = ing_snp_srsp_valid[c] &&
          (ing_snp_srsp[c].op == SRSP_SNP_RESP || ing_snp_srsp[c].op == SRSP_SNP_RESP_DATA);
      resp_data[c] = ing_snp_srsp[c].op == SRSP_SNP_RESP_DATA;
      resp_state[c] = ing_snp_srsp[c].state;
      // A refused response is logged like a bad SRSP flit at the ingress,
      // with the tracker index and the flit header. Its parity was checked
      // there, so it is rebuilt here.
      resp_entry[c] = '0;
      resp_entry[c].ident = 12'(ing_snp_srsp[c].trk_idx);
      resp_entry[c].line = 32'({ing_snp_srsp[c], ^ing_snp_srsp[c]});
    end
  end

  // A response that no entry takes is refused and logged.
  always_comb begin
    resp_accepted = '0;
    for (int r = 0; r < TRK_DEPTH; r++) begin
      resp_accepted = resp_accepted | trk_accept[r];
    end
    for (int e = 0; e < SCR_ENTRIES; e++) begin
      resp_accepted = resp_accepted | scr_accept[e];
    end
  end

  assign resp_bad = ing_snp_srsp_valid & ~resp_accepted;

  // ==========================================================================
  // Tracker entries
  // ==========================================================================

  // One entry per tracker index. The tracker has at most one snoop request
  // outstanding per index.
  for (genvar r = 0; r < TRK_DEPTH; r++) begin : g_trk
    assign trk_alloc[r] = trk_take && trk_in_q.trk_idx == trk_t'(r);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        trk_way_q[r] <= '0;
      end else if (trk_alloc[r]) begin
        trk_way_q[r] <= trk_in_q.way;
      end
    end

    // Snoop payload, read only while a target is unsent
    always_ff @(posedge clk) begin
      if (trk_alloc[r]) begin
        trk_op_q[r]   <= trk_in_q.op;
        trk_line_q[r] <= trk_in_q.line;
      end
    end

    always_comb begin
      for (int c = 0; c < N_CLUSTERS; c++) begin
        trk_hit[r][c] = resp_snoop[c] && ing_snp_srsp[c].trk_idx == trk_t'(r) &&
            ing_snp_srsp[c].way == trk_way_q[r];
      end
    end

    cghn_snp_entry u_entry (
        .clk            (clk),
        .rst_n          (rst_n),
        .entry_alloc    (trk_alloc[r]),
        .alloc_op       (trk_in_q.op),
        .alloc_send     (trk_send),
        .alloc_dead     (take_dead),
        .resp_hit       (trk_hit[r]),
        .resp_data      (resp_data),
        .resp_state     (resp_state),
        .entry_sent     (trk_sent[r]),
        .cluster_dead   (cluster_dead),
        .timeout_tick   (fen_all_tick),
        .entry_report   (trk_report[r]),
        .entry_live     (trk_live[r]),
        .entry_complete (trk_complete[r]),
        .entry_unsent   (trk_unsent[r]),
        .entry_pending  (trk_pending[r]),
        .entry_accept   (trk_accept[r]),
        .entry_expire   (trk_expire[r]),
        .entry_invalid  (trk_invalid[r]),
        .entry_kept     (trk_kept[r]),
        .entry_timed_out(trk_timed_out[r]),
        .entry_data_from(trk_data_from[r]),
        .entry_bad      (trk_bad[r])
    );
  end

  // ==========================================================================
  // Scrub entries
  // ==========================================================================

  // A scrub transaction sends one request per way, so its entries sit in one
  // row per tracker index, found by comparing the index with every live row.
  for (genvar k = 0; k < SCR_ROWS; k++) begin : g_row
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        row_trk_q[k] <= '0;
      end else if (scr_take && row_select[k] && row_match == '0) begin
        row_trk_q[k] <= scr_in_q.trk_idx;
      end
    end

    for (genvar w = 0; w < SF_WAYS; w++) begin : g_way
      localparam int E = k * SF_WAYS + w;

      assign scr_alloc[E] = scr_take && row_select[k] && scr_in_q.way == way_t'(w);

      always_ff @(posedge clk) begin
        if (scr_alloc[E]) begin
          scr_line_q[E] <= scr_in_q.line;
        end
      end

      always_comb begin
        for (int c = 0; c < N_CLUSTERS; c++) begin
          scr_hit[E][c] = resp_snoop[c] && row_live[k] &&
              row_trk_q[k] == ing_snp_srsp[c].trk_idx && ing_snp_srsp[c].way == way_t'(w);
        end
      end

      cghn_snp_entry u_entry (
          .clk            (clk),
          .rst_n          (rst_n),
          .entry_alloc    (scr_alloc[E]),
          .alloc_op       (scr_in_q.op),
          .alloc_send     (scr_send),
          .alloc_dead     (take_dead),
          .resp_hit       (scr_hit[E]),
          .resp_data      (resp_data),
          .resp_state     (resp_state),
          .entry_sent     (scr_sent[E]),
          .cluster_dead   (cluster_dead),
          .timeout_tick   (fen_all_tick),
          .entry_report   (scr_report[E]),
          .entry_live     (scr_live[E]),
          .entry_complete (scr_complete[E]),
          .entry_unsent   (scr_unsent[E]),
          .entry_pending  (scr_pending[E]),
          .entry_accept   (scr_accept[E]),
          .entry_expire   (scr_expire[E]),
          .entry_invalid  (scr_invalid[E]),
          .entry_kept     (scr_kept[E]),
          .entry_timed_out(scr_timed_out[E]),
          .entry_data_from(scr_data_from[E]),
          .entry_bad      (scr_bad[E])
      );
    end
  end

  // ==========================================================================
  // Tracker results
  // ==========================================================================

  cghn_snp_result_arb #(
      .N    (TRK_DEPTH),
      .GROUP(TRK_GROUP)
  ) u_trk_result_arb (
      .clk          (clk),
      .rst_n        (rst_n),
      .arb_req      (trk_complete),
      .arb_gnt      (trk_gnt),
      .arb_gnt_index(trk_gnt_index)
  );

  assign trk_result_load = trk_complete != '0;
  assign trk_report      = trk_gnt;

  always_comb begin
    trk_result_s0         = '0;
    trk_result_s0.trk_idx = trk_gnt_index;
    for (int r = 0; r < TRK_DEPTH; r++) begin
      if (trk_gnt[r]) begin
        trk_result_s0.way       = trk_result_s0.way | trk_way_q[r];
        trk_result_s0.invalid   = trk_result_s0.invalid | trk_invalid[r];
        trk_result_s0.kept      = trk_result_s0.kept | trk_kept[r];
        trk_result_s0.timed_out = trk_result_s0.timed_out | trk_timed_out[r];
        trk_result_s0.bad       = trk_result_s0.bad | trk_bad[r];
      end
    end
    trk_result_s0.data        = trk_result_data_from != '0;
    trk_result_s0.data_source = trk_result_source;
  end

  always_comb begin
    trk_result_data_from = '0;
    for (int r = 0; r < TRK_DEPTH; r++) begin
      if (trk_gnt[r]) begin
        trk_result_data_from = trk_result_data_from | trk_data_from[r];
      end
    end
  end

  // Lowest cluster that sent data
  cghn_first_one #(
      .N(N_CLUSTERS)
  ) u_trk_source (
      .first_vector(trk_result_data_from),
      .first_found (trk_source_found),
      .first_onehot(trk_source_onehot),
      .first_index (trk_result_source)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snp_trk_result_valid <= 1'b0;
    end else begin
      snp_trk_result_valid <= trk_result_load;
    end
  end

  always_ff @(posedge clk) begin
    if (trk_result_load) begin
      snp_trk_result <= trk_result_s0;
    end
  end

  // ==========================================================================
  // Scrub results
  // ==========================================================================

  cghn_snp_result_arb #(
      .N    (SCR_ENTRIES),
      .GROUP(SF_WAYS)
  ) u_scr_result_arb (
      .clk          (clk),
      .rst_n        (rst_n),
      .arb_req      (scr_complete),
      .arb_gnt      (scr_gnt),
      .arb_gnt_index(scr_gnt_index)
  );

  assign scr_result_load = scr_complete != '0;
  assign scr_report      = scr_gnt;

  always_comb begin
    scr_result_s0         = '0;
    scr_result_s0.trk_idx = row_trk_q[scr_gnt_index[SCR_ENTRY_W-1:WAY_W]];
    scr_result_s0.way     = scr_gnt_index[WAY_W-1:0];
    for (int e = 0; e < SCR_ENTRIES; e++) begin
      if (scr_gnt[e]) begin
        scr_result_s0.invalid   = scr_result_s0.invalid | scr_invalid[e];
        scr_result_s0.kept      = scr_result_s0.kept | scr_kept[e];
        scr_result_s0.timed_out = scr_result_s0.timed_out | scr_timed_out[e];
        scr_result_s0.bad       = scr_result_s0.bad | scr_bad[e];
      end
    end
    scr_result_s0.data        = scr_result_data_from != '0;
    scr_result_s0.data_source = scr_result_source;
  end

  always_comb begin
    scr_result_data_from = '0;
    for (int e = 0; e < SCR_ENTRIES; e++) begin
      if (scr_gnt[e]) begin
        scr_result_data_from = scr_result_data_from | scr_data_from[e];
      end
    end
  end

  cghn_first_one #(
      .N(N_CLUSTERS)
  ) u_scr_source (
      .first_vector(scr_result_data_from),
      .first_found (scr_source_found),
      .first_onehot(scr_source_onehot),
      .first_index (scr_result_source)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snp_scr_result_valid <= 1'b0;
    end else begin
      snp_scr_result_valid <= scr_result_load;
    end
  end

  always_ff @(posedge clk) begin
    if (scr_result_load) begin
      snp_scr_result <= scr_result_s0;
    end
  end

  // ==========================================================================
  // Timeout
  // ==========================================================================

  // A snoop answer that times out is logged here and fences its cluster. A
  // snoop that waits too long for a SNP credit is a downstream-credit wait,
  // which the fence unit logs.
  always_comb begin
    for (int c = 0; c < N_CLUSTERS; c++) begin
      for (int r = 0; r < TRK_DEPTH; r++) begin
        entry_expiring[c][r] = trk_expire[r][c];
      end
      for (int e = 0; e < SCR_ENTRIES; e++) begin
        entry_expiring[c][TRK_DEPTH+e] = scr_expire[e][c];
      end
    end
  end

  always_comb begin
    for (int c = 0; c < N_CLUSTERS; c++) begin
      timeout_event[c] = entry_expiring[c] != '0;
    end
  end

  // The SRSP answer of the tick cycle decides which entries expire, which
  // leaves no time to pick one of them in that cycle. The vectors are
  // registered at the tick and cleared in the cycle after, so the pick and
  // its payload follow from flops.
  for (genvar c = 0; c < N_CLUSTERS; c++) begin : g_expired
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        expired_q[c] <= '0;
      end else if (fen_all_tick || snp_fen_timeout[c]) begin
        expired_q[c] <= entry_expiring[c];
      end
    end
  end

  // Each cluster names its first expired snoop of the tick, tracker entries
  // before scrub entries. The pick feeds the fence unit's line mux in the
  // same cycle, so it is a prefix OR and the payload an AND-OR of its one-hot
  // result. An increment and an index mux here missed the clock at 128
  // entries. An expired entry is complete no earlier than this cycle and
  // stays live until its result is reported, so no new request has replaced
  // the payload read here.
  for (genvar c = 0; c < N_CLUSTERS; c++) begin : g_expiry
    cghn_first_one_prefix #(
        .N(ENTRIES)
    ) u_pick (
        .first_vector(expired_q[c]),
        .first_found (expired_found[c]),
        .first_onehot(expired_onehot[c]),
        .first_index (expired_index[c])
    );

    always_comb begin
      timeout_trk_idx[c] = '0;
      timeout_line[c]    = '0;
      for (int i = 0; i < ENTRIES; i++) begin
        if (expired_onehot[c][i]) begin
          timeout_trk_idx[c] = timeout_trk_idx[c] | entry_payload[i].trk_idx;
          timeout_line[c]    = timeout_line[c] | entry_payload[i].line;
        end
      end
    end
  end

  // Line of the timed-out wait, for the fence entry. A credit wait keeps the
  // line of the snoop picked at the tick, because the port's pick can move
  // on in the cycle after.
  for (genvar c = 0; c < N_CLUSTERS; c++) begin : g_fen_line
    always_ff @(posedge clk) begin
      if (port_credit_timeout[c]) begin
        credit_line_q[c] <= port_pick[c].line;
      end
    end

    assign snp_fen_line[c] = snp_fen_timeout[c] ? timeout_line[c] : credit_line_q[c];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snp_fen_timeout        <= '0;
      snp_fen_credit_timeout <= '0;
    end else begin
      snp_fen_timeout        <= timeout_event;
      snp_fen_credit_timeout <= port_credit_timeout;
    end
  end

  // ==========================================================================
  // Outstanding snoops
  // ==========================================================================

  // A cluster is busy while any entry, a scrub query included, waits for its
  // answer. A leave does not end before then, so that no answer of the old
  // session is left owed to a cluster that has lowered coh_ack.
  always_comb begin
    snp_fen_busy = '0;
    for (int r = 0; r < TRK_DEPTH; r++) begin
      snp_fen_busy = snp_fen_busy | trk_pending[r];
    end
    for (int e = 0; e < SCR_ENTRIES; e++) begin
      snp_fen_busy = snp_fen_busy | scr_pending[e];
    end
  end

  // ==========================================================================
  // Syndromes
  // ==========================================================================

  // Timeout slots take the registered pick, a cycle after the tick
  cghn_snp_synd u_synd (
      .clk               (clk),
      .rst_n             (rst_n),
      .bad_event         (resp_bad),
      .bad_entry         (resp_entry),
      .timeout_event     (snp_fen_timeout),
      .timeout_trk_idx   (timeout_trk_idx),
      .timeout_line      (timeout_line),
      .snp_fen_synd_valid(snp_fen_synd_valid),
      .snp_fen_synd      (snp_fen_synd),
      .fen_snp_synd_ready(fen_snp_synd_ready),
      .snp_reg_synd_drop (snp_reg_synd_drop)
  );

endmodule
