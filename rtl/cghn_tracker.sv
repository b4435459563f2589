// ============================================================================
// cghn_tracker.sv : transaction tracker, admission, hazards and sequencing
// ============================================================================

module cghn_tracker
  import cghn_pkg::*;
  import cghn_trk_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    input  cl_vec_t                     ing_trk_req_valid,
    input  ing_req_t                    ing_trk_req                [N_CLUSTERS],
    output cl_vec_t                     trk_ing_req_ready,
    input  cl_vec_t                     ing_trk_ack_valid,
    input  trk_t                        ing_trk_ack_idx            [N_CLUSTERS],
    input  cl_vec_t                     ing_trk_wdat_valid,
    input  wdat_msg_t                   ing_trk_wdat               [N_CLUSTERS],
    output trk_vec_t                    trk_ing_wdat_expect_valid,
    output cl_t                         trk_ing_wdat_expect_cluster[ TRK_DEPTH],
    input  logic            [BANKS-1:0] sf_trk_bank_ready,
    output logic                        trk_sf_op_valid,
    output sf_op_t                      trk_sf_op,
    output logic                        trk_sf_int_valid,
    output trk_t                        trk_sf_int_idx,
    output cl_vec_t                     trk_sf_int_quota_ok,
    input  logic                        sf_trk_dec_valid,
    input  sf_decision_t                sf_trk_dec,
    input  logic                        sf_trk_backinv_valid,
    input  sf_backinv_t                 sf_trk_backinv,
    input  logic                        sf_trk_scrub_valid,
    input  sf_scrub_t                   sf_trk_scrub,
    output logic                        trk_snp_req_valid,
    output snp_req_t                    trk_snp_req,
    input  logic                        snp_trk_req_ready,
    input  logic                        snp_trk_result_valid,
    input  snp_result_t                 snp_trk_result,
    output logic                        trk_mem_rd_valid,
    output mem_req_t                    trk_mem_rd,
    input  logic                        mem_trk_rd_ready,
    output logic                        trk_mem_wr_valid,
    output mem_wr_t                     trk_mem_wr,
    input  logic                        mem_trk_wr_ready,
    output logic                        trk_mem_flush_valid,
    output mem_req_t                    trk_mem_flush,
    input  logic                        mem_trk_flush_ready,
    input  logic                        mem_trk_rd_done_valid,
    input  mem_rd_done_t                mem_trk_rd_done,
    input  logic                        mem_trk_wr_drained_valid,
    input  trk_t                        mem_trk_wr_drained_idx,
    input  logic                        mem_trk_flush_done_valid,
    input  mem_flush_done_t             mem_trk_flush_done,
    output logic                        trk_rsp_req_valid,
    output rsp_req_t                    trk_rsp_req,
    input  cl_vec_t                     rsp_trk_req_ready,
    input  trk_vec_t                    rsp_trk_sent,
    input  cl_vec_t                     rsp_trk_line_valid,
    input  trk_t                        rsp_trk_line_idx           [N_CLUSTERS],
    input  cl_vec_t                     fen_all_active,
    input  cl_vec_t                     fen_all_fenced,
    input  logic                        fen_all_tick,
    input  logic                        fen_trk_walk_valid,
    input  fence_walk_t                 fen_trk_walk,
    output logic                        trk_fen_walk_ready,
    output cl_vec_t                     trk_fen_busy,
    output cl_vec_t                     trk_fen_own_busy,
    output cl_vec_t                     trk_fen_timeout,
    output line_t                       trk_fen_line               [N_CLUSTERS],
    input  logic                        scr_trk_probe_valid,
    input  set_t                        scr_trk_probe_set,
    output logic                        trk_scr_probe_ready,
    input  logic                        scr_trk_clear_valid,
    input  scrub_update_t               scr_trk_clear,
    output logic                        trk_scr_clear_ready,
    input  logic                        scr_trk_done_valid,
    input  trk_t                        scr_trk_done_idx,
    output logic                        trk_fen_synd_valid,
    output synd_t                       trk_fen_synd,
    input  logic                        fen_trk_synd_ready
);

  localparam int SYND_REQS = TRK_DEPTH + 2 * N_CLUSTERS;
  localparam int QUOTA_W = $clog2(INT_DEPTH + 1);
  localparam int SNP_W = $bits(snp_req_t);
  localparam int MEM_W = $bits(mem_req_t);
  localparam int WR_W = $bits(mem_wr_t);
  localparam int UPD_W = $bits(trk_update_t);
  localparam int SYND_W = $bits(synd_t);
  localparam int RSP_W = $bits(rsp_req_t);

  // ==========================================================================
  // Entry view
  // ==========================================================================

  trk_phase_e                             entry_phase          [TRK_DEPTH];
  trk_kind_e                              entry_kind           [TRK_DEPTH];
  line_t                                  entry_line           [TRK_DEPTH];
  cl_t                                    entry_cluster        [TRK_DEPTH];
  req_op_e                                entry_op             [TRK_DEPTH];
  trk_vec_t                               entry_tail;
  trk_vec_t                               entry_way_valid;
  way_t                                   entry_way            [TRK_DEPTH];
  trk_vec_t                               entry_succ_valid;
  trk_t                                   entry_succ_idx       [TRK_DEPTH];
  cl_vec_t                                entry_quota_wait     [TRK_DEPTH];
  cl_vec_t                                entry_quota_clusters [TRK_DEPTH];
  trk_vec_t                               entry_ack_expect;
  trk_vec_t                               entry_wdat_expect;
  cl_t                                    entry_wdat_cluster   [TRK_DEPTH];
  trk_vec_t                               entry_requester_live;
  cl_vec_t                                entry_snoop_wait     [TRK_DEPTH];
  trk_vec_t                               entry_wake;
  trk_vec_t                               entry_retire;
  trk_vec_t                               entry_timeout;
  cl_t                                    entry_timeout_cluster[TRK_DEPTH];

  // Channel requests and payloads
  trk_vec_t                               snp_want;
  logic        [TRK_DEPTH-1:0][SNP_W-1:0] snp_payload;
  trk_vec_t                               rd_want;
  trk_vec_t                               wr_want;
  trk_vec_t                               flush_want;
  logic        [TRK_DEPTH-1:0][MEM_W-1:0] mem_payload;
  logic        [TRK_DEPTH-1:0][ WR_W-1:0] wr_payload;
  trk_vec_t                               upd_want;
  logic        [TRK_DEPTH-1:0][UPD_W-1:0] upd_payload;
  trk_vec_t                               rsp_want;
  rsp_req_t                               rsp_payload          [TRK_DEPTH];
  trk_vec_t                               entry_synd_want;
  synd_t                                  entry_synd_payload   [TRK_DEPTH];

  // Channel takes
  trk_vec_t                               snp_take;
  trk_vec_t                               rd_take;
  trk_vec_t                               wr_take;
  trk_vec_t                               flush_take;
  trk_vec_t                               upd_take;
  trk_vec_t                               rsp_take;
  trk_vec_t                               synd_take;

  // ==========================================================================
  // Admission
  // ==========================================================================

  logic                                   upd_valid;
  trk_update_t                            upd_data;
  logic                                   upd_ready;
  logic                                   admit_new_valid;
  trk_t                                   admit_new_idx;
  cl_t                                    admit_cluster;
  ing_req_t                               admit_req;
  logic                                   admit_replay_valid;
  trk_t                                   admit_replay_idx;
  trk_mode_e                              admit_mode_raw;
  trk_mode_e                              admit_mode;
  logic                                   admit_link_valid;
  trk_vec_t                               admit_link_hit;
  trk_vec_t                               queue_push;
  logic                                   int_free_valid;
  trk_t                                   int_free_idx;
  cl_vec_t                                stage_busy;

  cghn_trk_admit u_admit (
      .clk                (clk),
      .rst_n              (rst_n),
      .entry_phase        (entry_phase),
      .entry_kind         (entry_kind),
      .entry_line         (entry_line),
      .entry_cluster      (entry_cluster),
      .entry_op           (entry_op),
      .entry_tail         (entry_tail),
      .entry_way_valid    (entry_way_valid),
      .entry_way          (entry_way),
      .entry_wake         (entry_wake),
      .ing_trk_req_valid  (ing_trk_req_valid),
      .ing_trk_req        (ing_trk_req),
      .trk_ing_req_ready  (trk_ing_req_ready),
      .fen_all_active     (fen_all_active),
      .upd_valid          (upd_valid),
      .upd_data           (upd_data),
      .upd_ready          (upd_ready),
      .scr_trk_clear_valid(scr_trk_clear_valid),
      .scr_trk_clear      (scr_trk_clear),
      .trk_scr_clear_ready(trk_scr_clear_ready),
      .fen_trk_walk_valid (fen_trk_walk_valid),
      .fen_trk_walk       (fen_trk_walk),
      .trk_fen_walk_ready (trk_fen_walk_ready),
      .scr_trk_probe_valid(scr_trk_probe_valid),
      .scr_trk_probe_set  (scr_trk_probe_set),
      .trk_scr_probe_ready(trk_scr_probe_ready),
      .sf_trk_bank_ready  (sf_trk_bank_ready),
      .trk_sf_op_valid    (trk_sf_op_valid),
      .trk_sf_op          (trk_sf_op),
      .int_free_valid     (int_free_valid),
      .int_free_idx       (int_free_idx),
      .admit_new_valid    (admit_new_valid),
      .admit_new_idx      (admit_new_idx),
      .admit_cluster      (admit_cluster),
      .admit_req          (admit_req),
      .admit_replay_valid (admit_replay_valid),
      .admit_replay_idx   (admit_replay_idx),
      .admit_mode         (admit_mode_raw),
      .admit_link_valid   (admit_link_valid),
      .admit_link_hit     (admit_link_hit),
      .queue_push         (queue_push),
      .stage_busy         (stage_busy)
  );

  // ==========================================================================
  // Retirement
  // ==========================================================================

  trk_vec_t retire_request;
  trk_vec_t retire_pick;
  trk_t     retire_pick_idx;
  logic     retire_pick_valid;
  logic     retire_valid_q;
  trk_vec_t retire_grant_q;
  trk_t     retire_idx_q;
  set_t     retire_set;
  logic     retire_internal;
  cl_vec_t  retire_quota;
  logic     retire_way_valid;
  way_t     retire_way;
  logic     retire_succ_valid;
  trk_t     retire_succ_idx;

  /* verilator lint_off UNUSEDSIGNAL */
  (* unused *)
  logic     retire_pick_data;
  /* verilator lint_on UNUSEDSIGNAL */

  // Pick cycle. The entry of the retire cycle still asks to retire, so it is
  // masked out. One retirement per cycle keeps the wake-up broadcast to a
  // single set.
  assign retire_request    = entry_retire & ~retire_grant_q;
  assign retire_pick_valid = retire_request != '0;

  cghn_trk_pick #(
      .N(TRK_DEPTH)
  ) u_retire_pick (
      .clk           (clk),
      .rst_n         (rst_n),
      .pick_req      (retire_request),
      .pick_data     ('0),
      .pick_advance  (retire_pick_valid),
      .pick_gnt      (retire_pick),
      .pick_gnt_index(retire_pick_idx),
      .pick_gnt_data (retire_pick_data)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retire_valid_q <= 1'b0;
      retire_grant_q <= '0;
    end else if (retire_pick_valid || retire_valid_q) begin
      retire_valid_q <= retire_pick_valid;
      retire_grant_q <= retire_pick_valid ? retire_pick : '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retire_idx_q <= '0;
    end else if (retire_pick_valid) begin
      retire_idx_q <= retire_pick_idx;
    end
  end

  // Retire cycle. The entry is still intact and is read for the broadcast.
  // The set and quota of the broadcast are read through the registered
  // one-hot grant, because the decode of the index lay on the longest path
  // into the entries.
  always_comb begin
    retire_set   = '0;
    retire_quota = '0;
    for (int i = 0; i < TRK_DEPTH; i++) begin
      if (retire_grant_q[i]) begin
        retire_set   = retire_set | line_set(entry_line[i]);
        retire_quota = retire_quota | entry_quota_clusters[i];
      end
    end
  end

  assign retire_internal   = retire_valid_q && (retire_idx_q >= trk_t'(REQ_DEPTH));
  assign retire_way_valid  = entry_way_valid[retire_idx_q];
  assign retire_way        = entry_way[retire_idx_q];
  assign retire_succ_valid = retire_valid_q && entry_succ_valid[retire_idx_q];
  assign retire_succ_idx   = entry_succ_idx[retire_idx_q];

  // ==========================================================================
  // Retry resolution
  // ==========================================================================

  // A DEC_RETRY is resolved one cycle later, when a back-invalidation spawned
  // in the decide cycle is already in the entry array.
  logic      retry_q;
  trk_t      retry_idx_q;
  line_t     retry_line;
  trk_vec_t  retry_backinv_hit;
  trk_vec_t  retry_scrub_hit;
  trk_t      retry_claim_idx;
  logic      retry_claim_retiring;
  trk_mode_e retry_mode;
  logic      retry_link;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retry_q     <= 1'b0;
      retry_idx_q <= '0;
    end else begin
      retry_q     <= sf_trk_dec_valid && (sf_trk_dec.kind == OP_LOOKUP)
          && (sf_trk_dec.result == DEC_RETRY);
      retry_idx_q <= sf_trk_dec.trk_idx;
    end
  end

  assign retry_line = entry_line[retry_idx_q];

  always_comb begin
    retry_backinv_hit = '0;
    retry_scrub_hit   = '0;
    retry_claim_idx   = '0;
    for (int i = REQ_DEPTH; i < TRK_DEPTH; i++) begin
      retry_backinv_hit[i] = (entry_phase[i] != PH_FREE) && (entry_kind[i] == KIND_BACKINV)
          && entry_tail[i] && (entry_line[i] == retry_line);
      retry_scrub_hit[i] = (entry_phase[i] != PH_FREE) && (entry_kind[i] == KIND_SCRUB)
          && (line_set(entry_line[i]) == line_set(retry_line));
      if (retry_backinv_hit[i]) begin
        retry_claim_idx = retry_claim_idx | trk_t'(i);
      end
    end
  end

  assign retry_claim_retiring = retire_valid_q && (retire_idx_q == retry_claim_idx);

  always_comb begin
    retry_mode = MODE_WAKE;
    retry_link = 1'b0;
    if ((retry_backinv_hit != '0) && !retry_claim_retiring) begin
      retry_mode = MODE_CHAIN;
      retry_link = retry_q;
    end else if (retry_scrub_hit != '0) begin
      retry_mode = MODE_PARK;
    end
  end

  // ==========================================================================
  // Chain wake-up
  // ==========================================================================

  // An entry that links behind a tail retiring in the same cycle is woken at
  // once, or it would wait behind an entry that no longer exists.
  logic     admit_pred_retiring;
  trk_t     admit_idx;
  trk_vec_t wake_chain;

  // A new lookup in the retire cycle still counts the retiring entry's way
  // as pinned, so it notes the retirement as an entry in the lookup phase
  // does.
  logic     admit_park_wake;
  logic     admit_set_wake;

  assign admit_set_wake = retire_valid_q && (retire_set == line_set(admit_req.line));
  assign admit_park_wake = admit_set_wake || retire_internal;
  assign admit_pred_retiring = (admit_link_hit & retire_grant_q) != '0;
  assign admit_idx = admit_new_valid ? admit_new_idx : admit_replay_idx;
  assign admit_mode = admit_pred_retiring ? MODE_WAKE : admit_mode_raw;

  always_comb begin
    wake_chain = '0;
    if (retire_succ_valid) begin
      wake_chain[retire_succ_idx] = 1'b1;
    end
    if (admit_link_valid && admit_pred_retiring) begin
      wake_chain[admit_idx] = 1'b1;
    end
  end

  // ==========================================================================
  // Entries
  // ==========================================================================

  for (genvar i = 0; i < TRK_DEPTH; i++) begin : g_entry
    snp_req_t    snp_payload_entry;
    trk_update_t upd_payload_entry;

    cghn_trk_entry #(
        .ENTRY_INDEX(i)
    ) u_entry (
        .clk(clk),
        .rst_n(rst_n),
        .admit_new(admit_new_valid && (admit_new_idx == trk_t'(i))),
        .admit_replay(admit_replay_valid && (admit_replay_idx == trk_t'(i))),
        .admit_mode(admit_mode),
        .admit_cluster(admit_cluster),
        .admit_req(admit_req),
        .admit_park_wake(admit_park_wake),
        .admit_set_wake(admit_set_wake),
        .link_admit(admit_link_valid && !admit_pred_retiring && admit_link_hit[i]),
        .link_admit_idx(admit_idx),
        .link_retry(retry_link && (retry_claim_idx == trk_t'(i))),
        .link_retry_idx(retry_idx_q),
        .queue_push(queue_push[i]),
        .retry_resolve(retry_q && (retry_idx_q == trk_t'(i))),
        .retry_mode(retry_mode),
        .sf_trk_dec_valid(sf_trk_dec_valid),
        .sf_trk_dec(sf_trk_dec),
        .sf_trk_backinv_valid(sf_trk_backinv_valid),
        .sf_trk_backinv(sf_trk_backinv),
        .sf_trk_scrub_valid(sf_trk_scrub_valid),
        .sf_trk_scrub(sf_trk_scrub),
        .retire_this(retire_grant_q[i]),
        .retire_valid(retire_valid_q),
        .retire_set(retire_set),
        .retire_internal(retire_internal),
        .retire_quota(retire_quota),
        .wake_chain(wake_chain[i]),
        .inherit_way_valid(retire_way_valid),
        .inherit_way(retire_way),
        .snp_take(snp_take[i]),
        .rd_take(rd_take[i]),
        .wr_take(wr_take[i]),
        .flush_take(flush_take[i]),
        .upd_take(upd_take[i]),
        .rsp_take(rsp_take[i]),
        .synd_take(synd_take[i]),
        .snp_trk_result_valid(snp_trk_result_valid),
        .snp_trk_result(snp_trk_result),
        .ing_trk_wdat_valid(ing_trk_wdat_valid),
        .ing_trk_wdat(ing_trk_wdat),
        .ing_trk_ack_valid(ing_trk_ack_valid),
        .ing_trk_ack_idx(ing_trk_ack_idx),
        .mem_trk_rd_done_valid(mem_trk_rd_done_valid),
        .mem_trk_rd_done(mem_trk_rd_done),
        .mem_trk_wr_drained_valid(mem_trk_wr_drained_valid),
        .mem_trk_wr_drained_idx(mem_trk_wr_drained_idx),
        .mem_trk_flush_done_valid(mem_trk_flush_done_valid),
        .mem_trk_flush_done(mem_trk_flush_done),
        .rsp_sent(rsp_trk_sent[i]),
        .scr_trk_done_valid(scr_trk_done_valid),
        .scr_trk_done_idx(scr_trk_done_idx),
        .fen_all_fenced(fen_all_fenced),
        .fen_all_tick(fen_all_tick),
        .entry_phase(entry_phase[i]),
        .entry_kind(entry_kind[i]),
        .entry_line(entry_line[i]),
        .entry_cluster(entry_cluster[i]),
        .entry_op(entry_op[i]),
        .entry_tail(entry_tail[i]),
        .entry_way_valid(entry_way_valid[i]),
        .entry_way(entry_way[i]),
        .entry_succ_valid(entry_succ_valid[i]),
        .entry_succ_idx(entry_succ_idx[i]),
        .entry_quota_wait(entry_quota_wait[i]),
        .entry_quota_clusters(entry_quota_clusters[i]),
        .entry_ack_expect(entry_ack_expect[i]),
        .entry_wdat_expect(entry_wdat_expect[i]),
        .entry_wdat_cluster(entry_wdat_cluster[i]),
        .entry_requester_live(entry_requester_live[i]),
        .entry_snoop_wait(entry_snoop_wait[i]),
        .snp_want(snp_want[i]),
        .snp_payload(snp_payload_entry),
        .rd_want(rd_want[i]),
        .wr_want(wr_want[i]),
        .flush_want(flush_want[i]),
        .upd_want(upd_want[i]),
        .upd_payload(upd_payload_entry),
        .rsp_want(rsp_want[i]),
        .rsp_payload(rsp_payload[i]),
        .synd_want(entry_synd_want[i]),
        .synd_payload(entry_synd_payload[i]),
        .wake_want(entry_wake[i]),
        .retire_want(entry_retire[i]),
        .timeout_valid(entry_timeout[i]),
        .timeout_cluster(entry_timeout_cluster[i])
    );

    assign snp_payload[i] = snp_payload_entry;
    assign upd_payload[i] = upd_payload_entry;
    assign mem_payload[i] = mem_req_t'{trk_idx: trk_t'(i), line: entry_line[i]};
    assign wr_payload[i] = mem_wr_t'{
            trk_idx: trk_t'(i),
            cluster: entry_wdat_cluster[i],
            line: entry_line[i]
        };
  end

  // ==========================================================================
  // Output stages
  // ==========================================================================

  logic [SNP_W-1:0] snp_out;
  logic [MEM_W-1:0] rd_out;
  logic [ WR_W-1:0] wr_out;
  logic [MEM_W-1:0] flush_out;
  logic [UPD_W-1:0] upd_out;

  cghn_trk_stage #(
      .N    (TRK_DEPTH),
      .WIDTH(SNP_W)
  ) u_snp_stage (
      .clk       (clk),
      .rst_n     (rst_n),
      .stage_req (snp_want),
      .stage_data(snp_payload),
      .stage_take(snp_take),
      .out_valid (trk_snp_req_valid),
      .out_data  (snp_out),
      .out_ready (snp_trk_req_ready)
  );

  assign trk_snp_req = snp_req_t'(snp_out);

  cghn_trk_stage #(
      .N    (TRK_DEPTH),
      .WIDTH(MEM_W)
  ) u_rd_stage (
      .clk       (clk),
      .rst_n     (rst_n),
      .stage_req (rd_want),
      .stage_data(mem_payload),
      .stage_take(rd_take),
      .out_valid (trk_mem_rd_valid),
      .out_data  (rd_out),
      .out_ready (mem_trk_rd_ready)
  );

  assign trk_mem_rd = mem_req_t'(rd_out);

  cghn_trk_stage #(
      .N    (TRK_DEPTH),
      .WIDTH(WR_W)
  ) u_wr_stage (
      .clk       (clk),
      .rst_n     (rst_n),
      .stage_req (wr_want),
      .stage_data(wr_payload),
      .stage_take(wr_take),
      .out_valid (trk_mem_wr_valid),
      .out_data  (wr_out),
      .out_ready (mem_trk_wr_ready)
  );

  assign trk_mem_wr = mem_wr_t'(wr_out);

  cghn_trk_stage #(
      .N    (TRK_DEPTH),
      .WIDTH(MEM_W)
  ) u_flush_stage (
      .clk       (clk),
      .rst_n     (rst_n),
      .stage_req (flush_want),
      .stage_data(mem_payload),
      .stage_take(flush_take),
      .out_valid (trk_mem_flush_valid),
      .out_data  (flush_out),
      .out_ready (mem_trk_flush_ready)
  );

  assign trk_mem_flush = mem_req_t'(flush_out);

  cghn_trk_stage #(
      .N    (TRK_DEPTH),
      .WIDTH(UPD_W)
  ) u_upd_stage (
      .clk       (clk),
      .rst_n     (rst_n),
      .stage_req (upd_want),
      .stage_data(upd_payload),
      .stage_take(upd_take),
      .out_valid (upd_valid),
      .out_data  (upd_out),
      .out_ready (upd_ready)
  );

  assign upd_data = trk_update_t'(upd_out);

  // ==========================================================================
  // Responses
  // ==========================================================================

  // The response unit's ready is known before valid, so the pick is direct
  // and every valid cycle transfers. The payload is selected by the one-hot
  // grant, which keeps the index encode off the path into the response unit.
  trk_vec_t                            rsp_request;
  trk_vec_t                            rsp_grant;
  logic     [TRK_DEPTH-1:0][RSP_W-1:0] rsp_offered;
  logic     [    RSP_W-1:0]            rsp_selected;

  /* verilator lint_off UNUSEDSIGNAL */
  (* unused *)
  trk_t                                rsp_index;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    for (int i = 0; i < TRK_DEPTH; i++) begin
      rsp_request[i] = rsp_want[i] && cl_bit(rsp_trk_req_ready, entry_cluster[i]);
      rsp_offered[i] = RSP_W'(rsp_payload[i]);
    end
  end

  cghn_trk_pick #(
      .N    (TRK_DEPTH),
      .WIDTH(RSP_W)
  ) u_rsp_pick (
      .clk           (clk),
      .rst_n         (rst_n),
      .pick_req      (rsp_request),
      .pick_data     (rsp_offered),
      .pick_advance  (trk_rsp_req_valid),
      .pick_gnt      (rsp_grant),
      .pick_gnt_index(rsp_index),
      .pick_gnt_data (rsp_selected)
  );

  assign trk_rsp_req_valid           = rsp_request != '0;
  assign trk_rsp_req                 = rsp_req_t'(rsp_selected);
  assign rsp_take                    = rsp_grant;

  // ==========================================================================
  // Write data expectation
  // ==========================================================================

  assign trk_ing_wdat_expect_valid   = entry_wdat_expect;
  assign trk_ing_wdat_expect_cluster = entry_wdat_cluster;

  // ==========================================================================
  // Bad CompAck and write data
  // ==========================================================================

  cl_vec_t bad_ack_q;
  trk_t    bad_ack_idx_q [N_CLUSTERS];
  line_t   bad_ack_line_q[N_CLUSTERS];
  cl_vec_t bad_wdat_q;
  trk_t    bad_wdat_idx_q[N_CLUSTERS];
  line_t   bad_wdat_line_q[N_CLUSTERS];
  cl_vec_t bad_ack_take;
  cl_vec_t bad_wdat_take;

  for (genvar c = 0; c < N_CLUSTERS; c++) begin : g_bad
    logic ack_bad;
    logic wdat_bad;

    assign ack_bad = ing_trk_ack_valid[c] && !(entry_ack_expect[ing_trk_ack_idx[c]]
        && (entry_cluster[ing_trk_ack_idx[c]] == cl_t'(c)));
    assign wdat_bad = ing_trk_wdat_valid[c] && !(entry_wdat_expect[ing_trk_wdat[c].trk_idx]
        && (entry_wdat_cluster[ing_trk_wdat[c].trk_idx] == cl_t'(c)));

    // A second bad message while one is still pending is dropped.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        bad_ack_q[c]     <= 1'b0;
        bad_ack_idx_q[c] <= '0;
      end else if (bad_ack_take[c] || (ack_bad && !bad_ack_q[c])) begin
        bad_ack_q[c]     <= ack_bad && !bad_ack_q[c];
        bad_ack_idx_q[c] <= ing_trk_ack_idx[c];
      end
    end

    // The line of the CompAck's entry as the flit arrives, 0 if it is free
    always_ff @(posedge clk) begin
      if (ack_bad && !bad_ack_q[c]) begin
        bad_ack_line_q[c] <= (entry_phase[ing_trk_ack_idx[c]] == PH_FREE) ? '0
                           : entry_line[ing_trk_ack_idx[c]];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        bad_wdat_q[c]     <= 1'b0;
        bad_wdat_idx_q[c] <= '0;
      end else if (bad_wdat_take[c] || (wdat_bad && !bad_wdat_q[c])) begin
        bad_wdat_q[c]     <= wdat_bad && !bad_wdat_q[c];
        bad_wdat_idx_q[c] <= ing_trk_wdat[c].trk_idx;
      end
    end

    // The line of the write's entry as the message arrives, 0 if it is free
    always_ff @(posedge clk) begin
      if (wdat_bad && !bad_wdat_q[c]) begin
        bad_wdat_line_q[c] <= (entry_phase[ing_trk_wdat[c].trk_idx] == PH_FREE) ? '0
                            : entry_line[ing_trk_wdat[c].trk_idx];
      end
    end
  end

  // ==========================================================================
  // Syndromes
  // ==========================================================================

  logic [SYND_REQS-1:0]             synd_want;
  logic [SYND_REQS-1:0][SYND_W-1:0] synd_payload;
  logic [SYND_REQS-1:0]             synd_stage_take;
  logic [   SYND_W-1:0]             synd_out;

  always_comb begin
    for (int i = 0; i < TRK_DEPTH; i++) begin
      synd_want[i]    = entry_synd_want[i];
      synd_payload[i] = entry_synd_payload[i];
    end
    for (int c = 0; c < N_CLUSTERS; c++) begin
      synd_want[TRK_DEPTH+c] = bad_ack_q[c];
      synd_payload[TRK_DEPTH+c] = synd_t'{
          src: SYN_BAD_COMP_ACK,
          err: ERR_ILLEGAL,
          cluster: SYND_CL_W'(c),
          ident: SYND_IDENT_W'(bad_ack_idx_q[c]),
          rsvd: '0,
          line: 32'(bad_ack_line_q[c])
      };
      synd_want[TRK_DEPTH+N_CLUSTERS+c] = bad_wdat_q[c];
      synd_payload[TRK_DEPTH+N_CLUSTERS+c] = synd_t'{
          src: SYN_BAD_WDAT,
          err: ERR_ILLEGAL,
          cluster: SYND_CL_W'(c),
          ident: SYND_IDENT_W'(bad_wdat_idx_q[c]),
          rsvd: '0,
          line: 32'(bad_wdat_line_q[c])
      };
    end
  end

  cghn_trk_stage #(
      .N    (SYND_REQS),
      .WIDTH(SYND_W)
  ) u_synd_stage (
      .clk       (clk),
      .rst_n     (rst_n),
      .stage_req (synd_want),
      .stage_data(synd_payload),
      .stage_take(synd_stage_take),
      .out_valid (trk_fen_synd_valid),
      .out_data  (synd_out),
      .out_ready (fen_trk_synd_ready)
  );

  assign trk_fen_synd     = synd_t'(synd_out);
  assign synd_take        = synd_stage_take[TRK_DEPTH-1:0];
  assign bad_ack_take     = synd_stage_take[TRK_DEPTH+:N_CLUSTERS];
  assign bad_wdat_take    = synd_stage_take[TRK_DEPTH+N_CLUSTERS+:N_CLUSTERS];

  // ==========================================================================
  // Internal entries and quota
  // ==========================================================================

  assign trk_sf_int_valid = int_free_valid;
  assign trk_sf_int_idx   = int_free_idx;

  always_comb begin
    for (int c = 0; c < N_CLUSTERS; c++) begin
      logic [QUOTA_W-1:0] waiting;
      waiting = '0;
      for (int i = REQ_DEPTH; i < TRK_DEPTH; i++) begin
        waiting = waiting + QUOTA_W'(entry_quota_wait[i][c]);
      end
      trk_sf_int_quota_ok[c] = waiting < QUOTA_W'(INT_PER_CL);
    end
  end

  // ==========================================================================
  // Busy and timeout
  // ==========================================================================

  cl_vec_t timeout_d;

  // A cluster is busy while it has a live transaction, a request in the
  // admission register, or a snoop to it whose answer or data has not yet
  // arrived. A leave waits for all three, so that a snoop decided before the
  // leave walk passed its set is answered rather than counted as timed out,
  // which would poison a line that the cluster gave up cleanly, and so that
  // its data is not discarded when coh_ack falls. The leave walk itself
  // waits only for the cluster's own requests, so that a write-back still
  // queued keeps its ownership until it is decided.
  always_comb begin
    trk_fen_own_busy = stage_busy;
    timeout_d        = '0;
    for (int i = 0; i < TRK_DEPTH; i++) begin
      if (entry_requester_live[i]) begin
        trk_fen_own_busy[entry_cluster[i]] = 1'b1;
      end
      if (entry_timeout[i]) begin
        timeout_d[entry_timeout_cluster[i]] = 1'b1;
      end
    end
  end

  always_comb begin
    trk_fen_busy = trk_fen_own_busy;
    for (int i = 0; i < TRK_DEPTH; i++) begin
      trk_fen_busy = trk_fen_busy | entry_snoop_wait[i];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_fen_timeout <= '0;
    end else begin
      trk_fen_timeout <= timeout_d;
    end
  end

  // Line of each cluster's fence entry: one timed-out wait of the tracker,
  // or else the entry that the response unit names. The timeouts are
  // registered first, because a wait's end depends on the fence state late in
  // the cycle. The line is selected in the cycle of trk_fen_timeout or of the
  // response unit's cause, while the entry still holds it.
  trk_vec_t entry_timeout_q;
  cl_t      entry_timeout_cluster_q[TRK_DEPTH];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_timeout_q <= '0;
    end else begin
      entry_timeout_q <= entry_timeout;
    end
  end

  always_ff @(posedge clk) begin
    entry_timeout_cluster_q <= entry_timeout_cluster;
  end

  for (genvar c = 0; c < N_CLUSTERS; c++) begin : g_fen_line
    trk_vec_t timeout_here;
    trk_vec_t timeout_first;
    trk_vec_t line_pick;
    logic     rsp_here;
    // The line is selected by the one-hot pick alone.
    /* verilator lint_off UNUSEDSIGNAL */
    (* unused *)logic     timeout_found;
    (* unused *)trk_t     timeout_index;
    /* verilator lint_on UNUSEDSIGNAL */

    always_comb begin
      for (int i = 0; i < TRK_DEPTH; i++) begin
        timeout_here[i] = entry_timeout_q[i] && (entry_timeout_cluster_q[i] == cl_t'(c));
      end
    end

    cghn_first_one_prefix #(
        .N(TRK_DEPTH)
    ) u_timeout_pick (
        .first_vector(timeout_here),
        .first_found (timeout_found),
        .first_onehot(timeout_first),
        .first_index (timeout_index)
    );

    // The response unit's entry joins after the pick, so that its late index
    // skips the prefix. It yields to a tracker timeout, which keeps the pick
    // one-hot.
    assign rsp_here = rsp_trk_line_valid[c] && !trk_fen_timeout[c];

    always_comb begin
      for (int i = 0; i < TRK_DEPTH; i++) begin
        line_pick[i] = timeout_first[i] || (rsp_here && (rsp_trk_line_idx[c] == trk_t'(i)));
      end
    end

    always_comb begin
      trk_fen_line[c] = '0;
      for (int i = 0; i < TRK_DEPTH; i++) begin
        if (line_pick[i]) begin
          trk_fen_line[c] = trk_fen_line[c] | entry_line[i];
        end
      end
    end
  end

endmodule
