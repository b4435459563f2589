// ============================================================================
// cghn_snoop.sv : snoop multicast, collection and timeout
// ============================================================================

module cghn_snoop
  import cghn_pkg::*;
(
    input  logic        clk,
    input  logic        rst_n,
    input  inst_t       soc_hn_instance,
    input  logic        trk_snp_req_valid,
    input  snp_req_t    trk_snp_req,
    output logic        snp_trk_req_ready,
    input  logic        scr_snp_req_valid,
    input  snp_req_t    scr_snp_req,
    output logic        snp_scr_req_ready,
    output cl_vec_t     hn_cl_snp_valid,
    output snp_flit_t   hn_cl_snp_flit      [N_CLUSTERS],
    input  cl_vec_t     cl_hn_snp_credit,
    input  cl_vec_t     ing_snp_srsp_valid,
    input  srsp_msg_t   ing_snp_srsp        [N_CLUSTERS],
    output logic        snp_trk_result_valid,
    output snp_result_t snp_trk_result,
    output logic        snp_scr_result_valid,
    output snp_result_t snp_scr_result,
    input  cl_vec_t     fen_all_active,
    input  cl_vec_t     fen_all_join,
    input  cl_vec_t     fen_all_fenced,
    input  logic        fen_all_tick,
    output cl_vec_t     snp_fen_timeout,
    output logic        snp_fen_synd_valid,
    output synd_t       snp_fen_synd,
    input  logic        fen_snp_synd_ready
);

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam int QUEUE_DEPTH = 4;
  localparam int SCR_ROWS = INT_DEPTH;
  localparam int SCR_ENTRIES = SCR_ROWS * SF_WAYS;
  localparam int SCR_ENTRY_W = $clog2(SCR_ENTRIES);
  localparam int IDENT_W = TRK_W + WAY_W;

  typedef logic [IDENT_W-1:0] ident_t;

  // ==========================================================================
  // Declarations
  // ==========================================================================

  // Input registers
  logic                          trk_in_valid_q;
  snp_req_t                      trk_in_q;
  logic                          scr_in_valid_q;
  snp_req_t                      scr_in_q;

  // Accept
  cl_vec_t                       cluster_dead;
  cl_vec_t                       port_ready;
  cl_vec_t                       trk_send;
  cl_vec_t                       scr_send;
  logic                          trk_room;
  logic                          scr_room;
  logic        [   SCR_ROWS-1:0] row_live;
  logic        [   SCR_ROWS-1:0] row_match;
  logic        [   SCR_ROWS-1:0] row_free_first;
  logic        [   SCR_ROWS-1:0] row_select;
  logic                          row_ok;
  logic                          trk_ready;
  logic                          scr_ready;
  logic        [            1:0] source_req;
  logic        [            1:0] source_gnt;
  logic                          source_gnt_index;
  logic                          trk_take;
  logic                          scr_take;
  snp_req_t                      take_req;
  cl_vec_t                       take_send;
  cl_vec_t                       take_dead;
  cl_vec_t                       port_push;

  // Responses
  cl_vec_t                       resp_snoop;
  cl_vec_t                       resp_data;
  cl_state_e                     resp_state           [ N_CLUSTERS];
  cl_vec_t                       resp_accepted;
  cl_vec_t                       resp_bad;
  ident_t                        resp_ident           [ N_CLUSTERS];

  // Tracker entries
  way_t                          trk_way_q            [  TRK_DEPTH];
  logic        [  TRK_DEPTH-1:0] trk_alloc;
  logic        [  TRK_DEPTH-1:0] trk_report;
  logic        [  TRK_DEPTH-1:0] trk_live;
  logic        [  TRK_DEPTH-1:0] trk_complete;
  cl_vec_t                       trk_hit              [  TRK_DEPTH];
  cl_vec_t                       trk_accept           [  TRK_DEPTH];
  cl_vec_t                       trk_expire           [  TRK_DEPTH];
  cl_vec_t                       trk_invalid          [  TRK_DEPTH];
  cl_vec_t                       trk_kept             [  TRK_DEPTH];
  cl_vec_t                       trk_timed_out        [  TRK_DEPTH];
  cl_vec_t                       trk_data_from        [  TRK_DEPTH];
  logic        [  TRK_DEPTH-1:0] trk_bad;

  // Scrub rows and entries
  trk_t                          row_trk_q            [   SCR_ROWS];
  logic        [SCR_ENTRIES-1:0] scr_alloc;
  logic        [SCR_ENTRIES-1:0] scr_report;
  logic        [SCR_ENTRIES-1:0] scr_live;
  logic        [SCR_ENTRIES-1:0] scr_complete;
  cl_vec_t                       scr_hit              [SCR_ENTRIES];
  cl_vec_t                       scr_accept           [SCR_ENTRIES];
  cl_vec_t                       scr_expire           [SCR_ENTRIES];
  cl_vec_t                       scr_invalid          [SCR_ENTRIES];
  cl_vec_t                       scr_kept             [SCR_ENTRIES];
  cl_vec_t                       scr_timed_out        [SCR_ENTRIES];
  cl_vec_t                       scr_data_from        [SCR_ENTRIES];
  logic        [SCR_ENTRIES-1:0] scr_bad;

  // Results
  logic        [  TRK_DEPTH-1:0] trk_gnt;
  trk_t                          trk_gnt_index;
  logic                          trk_result_load;
  snp_result_t                   trk_result_s0;
  cl_vec_t                       trk_result_data_from;
  logic        [SCR_ENTRIES-1:0] scr_gnt;
  logic        [SCR_ENTRY_W-1:0] scr_gnt_index;
  logic                          scr_result_load;
  snp_result_t                   scr_result_s0;
  cl_vec_t                       scr_result_data_from;

  // Timeout and syndromes
  cl_vec_t                       timeout_event;
  ident_t                        timeout_ident;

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
  // once as timed out.
  assign cluster_dead = fen_all_fenced | ~fen_all_active;
  assign trk_send     = trk_in_q.targets & ~cluster_dead;
  assign scr_send     = scr_in_q.targets & ~cluster_dead;
  assign trk_room     = (trk_send & ~port_ready) == '0;
  assign scr_room     = (scr_send & ~port_ready) == '0;

  // Scrub row of the request's entry, or the first free row
  always_comb begin
    row_free_first = '0;
    for (int k = SCR_ROWS - 1; k >= 0; k--) begin
      row_live[k]  = scr_live[k*SF_WAYS+:SF_WAYS] != '0;
      row_match[k] = row_live[k] && row_trk_q[k] == scr_in_q.trk_idx;
      if (!row_live[k]) begin
        row_free_first = '0;
        row_free_first[k] = 1'b1;
      end
    end
  end

  assign row_select = (row_match != '0) ? row_match : row_free_first;
  assign row_ok     = row_select != '0;

  // A tracker request whose index still has a result to report waits for it.
  assign trk_ready  = trk_in_valid_q && trk_room && !trk_live[trk_in_q.trk_idx];
  assign scr_ready  = scr_in_valid_q && scr_room && row_ok;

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
  assign take_req  = source_gnt_index ? scr_in_q : trk_in_q;
  assign take_send = scr_take ? scr_send : trk_send;
  assign take_dead = take_req.targets & cluster_dead;
  assign port_push = (trk_take || scr_take) ? take_send : '0;

  // ==========================================================================
  // Cluster ports
  // ==========================================================================

  for (genvar c = 0; c < N_CLUSTERS; c++) begin : g_port
    cghn_snp_port #(
        .QUEUE_DEPTH(QUEUE_DEPTH)
    ) u_port (
        .clk              (clk),
        .rst_n            (rst_n),
        .soc_hn_instance  (soc_hn_instance),
        .port_push_valid  (port_push[c]),
        .port_push_ready  (port_ready[c]),
        .port_push_op     (take_req.op),
        .port_push_trk_idx(take_req.trk_idx),
        .port_push_way    (take_req.way),
        .port_push_line   (take_req.line),
        .cluster_active   (fen_all_active[c]),
        .cluster_fenced   (fen_all_fenced[c]),
        .cluster_join     (fen_all_join[c]),
        .hn_cl_snp_valid  (hn_cl_snp_valid[c]),
        .hn_cl_snp_flit   (hn_cl_snp_flit[c]),
        .cl_hn_snp_credit (cl_hn_snp_credit[c])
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
      resp_ident[c] = {ing_snp_srsp[c].trk_idx, ing_snp_srsp[c].way};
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
        .cluster_dead   (cluster_dead),
        .timeout_tick   (fen_all_tick),
        .entry_report   (trk_report[r]),
        .entry_live     (trk_live[r]),
        .entry_complete (trk_complete[r]),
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
          .cluster_dead   (cluster_dead),
          .timeout_tick   (fen_all_tick),
          .entry_report   (scr_report[E]),
          .entry_live     (scr_live[E]),
          .entry_complete (scr_complete[E]),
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

  cghn_rr_arb #(
      .N(TRK_DEPTH)
  ) u_trk_result_arb (
      .clk          (clk),
      .rst_n        (rst_n),
      .arb_req      (trk_complete),
      .arb_advance  (1'b1),
      .arb_gnt      (trk_gnt),
      .arb_gnt_index(trk_gnt_index)
  );

  assign trk_result_load = trk_complete != '0;
  assign trk_report      = trk_gnt;

  always_comb begin
    trk_result_s0         = '0;
    trk_result_data_from  = '0;
    trk_result_s0.trk_idx = trk_gnt_index;
    for (int r = 0; r < TRK_DEPTH; r++) begin
      if (trk_gnt[r]) begin
        trk_result_s0.way       = trk_result_s0.way | trk_way_q[r];
        trk_result_s0.invalid   = trk_result_s0.invalid | trk_invalid[r];
        trk_result_s0.kept      = trk_result_s0.kept | trk_kept[r];
        trk_result_s0.timed_out = trk_result_s0.timed_out | trk_timed_out[r];
        trk_result_s0.bad       = trk_result_s0.bad | trk_bad[r];
        trk_result_data_from    = trk_result_data_from | trk_data_from[r];
      end
    end
    trk_result_s0.data = trk_result_data_from != '0;
    for (int c = N_CLUSTERS - 1; c >= 0; c--) begin
      if (trk_result_data_from[c]) begin
        trk_result_s0.data_source = cl_t'(c);
      end
    end
  end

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

  cghn_rr_arb #(
      .N(SCR_ENTRIES)
  ) u_scr_result_arb (
      .clk          (clk),
      .rst_n        (rst_n),
      .arb_req      (scr_complete),
      .arb_advance  (1'b1),
      .arb_gnt      (scr_gnt),
      .arb_gnt_index(scr_gnt_index)
  );

  assign scr_result_load = scr_complete != '0;
  assign scr_report      = scr_gnt;

  always_comb begin
    scr_result_s0         = '0;
    scr_result_data_from  = '0;
    scr_result_s0.trk_idx = row_trk_q[scr_gnt_index[SCR_ENTRY_W-1:WAY_W]];
    scr_result_s0.way     = scr_gnt_index[WAY_W-1:0];
    for (int e = 0; e < SCR_ENTRIES; e++) begin
      if (scr_gnt[e]) begin
        scr_result_s0.invalid   = scr_result_s0.invalid | scr_invalid[e];
        scr_result_s0.kept      = scr_result_s0.kept | scr_kept[e];
        scr_result_s0.timed_out = scr_result_s0.timed_out | scr_timed_out[e];
        scr_result_s0.bad       = scr_result_s0.bad | scr_bad[e];
        scr_result_data_from    = scr_result_data_from | scr_data_from[e];
      end
    end
    scr_result_s0.data = scr_result_data_from != '0;
    for (int c = N_CLUSTERS - 1; c >= 0; c--) begin
      if (scr_result_data_from[c]) begin
        scr_result_s0.data_source = cl_t'(c);
      end
    end
  end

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

  // The syndrome names the first expiring snoop of the tick, tracker entries
  // before scrub entries.
  always_comb begin
    timeout_event = '0;
    timeout_ident = '0;
    for (int e = SCR_ENTRIES - 1; e >= 0; e--) begin
      timeout_event = timeout_event | scr_expire[e];
      if (scr_expire[e] != '0) begin
        timeout_ident = {row_trk_q[e>>>WAY_W], way_t'(e)};
      end
    end
    for (int r = TRK_DEPTH - 1; r >= 0; r--) begin
      timeout_event = timeout_event | trk_expire[r];
      if (trk_expire[r] != '0) begin
        timeout_ident = {trk_t'(r), trk_way_q[r]};
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snp_fen_timeout <= '0;
    end else begin
      snp_fen_timeout <= timeout_event;
    end
  end

  // ==========================================================================
  // Syndromes
  // ==========================================================================

  cghn_snp_synd #(
      .IDENT_W(IDENT_W)
  ) u_synd (
      .clk               (clk),
      .rst_n             (rst_n),
      .bad_event         (resp_bad),
      .bad_ident         (resp_ident),
      .timeout_event     (timeout_event),
      .timeout_ident     (timeout_ident),
      .snp_fen_synd_valid(snp_fen_synd_valid),
      .snp_fen_synd      (snp_fen_synd),
      .fen_snp_synd_ready(fen_snp_synd_ready)
  );

endmodule
