// ============================================================================
// cghn_rsp.sv : per-cluster response and data return
// ============================================================================

module cghn_rsp
  import cghn_pkg::*;
(
    input  logic      clk,
    input  logic      rst_n,
    input  logic      trk_rsp_req_valid,
    input  rsp_req_t  trk_rsp_req,
    output cl_vec_t   rsp_trk_req_ready,
    input  logic      ing_rsp_err_valid,
    input  ing_err_t  ing_rsp_err,
    output cl_vec_t   rsp_ing_err_ready,
    output cl_vec_t   rsp_fen_err_pending,
    output trk_vec_t  rsp_trk_sent,
    output cl_vec_t   rsp_ing_rsp_free_valid,
    output txid_t     rsp_ing_rsp_free_txn  [N_CLUSTERS],
    output cl_vec_t   rsp_ing_dat_free_valid,
    output txid_t     rsp_ing_dat_free_txn  [N_CLUSTERS],
    output cl_vec_t   rsp_dbuf_rd_valid,
    output dbuf_rd_t  rsp_dbuf_rd           [N_CLUSTERS],
    input  cl_vec_t   dbuf_rsp_rd_ready,
    input  cl_vec_t   dbuf_rsp_rd_data_valid,
    input  data_t     dbuf_rsp_rd_data      [N_CLUSTERS],
    output cl_vec_t   hn_cl_rsp_valid,
    output rsp_flit_t hn_cl_rsp_flit        [N_CLUSTERS],
    input  cl_vec_t   cl_hn_rsp_credit,
    output cl_vec_t   hn_cl_dat_valid,
    output dat_flit_t hn_cl_dat_flit        [N_CLUSTERS],
    input  cl_vec_t   cl_hn_dat_credit,
    input  cl_vec_t   fen_all_active,
    input  cl_vec_t   fen_all_ack_next,
    input  cl_vec_t   fen_all_join,
    input  cl_vec_t   fen_all_fenced,
    input  logic      fen_all_tick,
    output cl_vec_t   rsp_fen_timeout,
    output cl_vec_t   rsp_fen_unique_dirty,
    output cl_vec_t   rsp_trk_line_valid,
    output trk_t      rsp_trk_line_idx      [N_CLUSTERS],
    output cl_vec_t   rsp_fen_err_line_valid,
    output line_t     rsp_fen_err_line      [N_CLUSTERS]
);

  localparam int unsigned RSP_QUEUE_DEPTH = 4;
  localparam int unsigned ERR_QUEUE_DEPTH = 2;
  localparam int unsigned DAT_QUEUE_DEPTH = 2;

  // A fenced cluster is never active, so the active bits cover it
  /* verilator lint_off UNUSEDSIGNAL */
  (* unused *) cl_vec_t fenced;
  /* verilator lint_on UNUSEDSIGNAL */
  logic    to_dat;
  cl_vec_t rspq_push_ready;
  cl_vec_t datq_push_ready;
  cl_vec_t rspq_timeout;
  cl_vec_t datq_timeout;
  cl_vec_t rspq_wait_trk;
  trk_t    rspq_wait_idx   [N_CLUSTERS];
  line_t   rspq_wait_line  [N_CLUSTERS];
  trk_t    datq_wait_idx   [N_CLUSTERS];
  cl_vec_t rspq_sent_valid;
  trk_t    rspq_sent_idx   [N_CLUSTERS];
  cl_vec_t datq_sent_valid;
  trk_t    datq_sent_idx   [N_CLUSTERS];
  cl_vec_t datq_drop_valid;
  trk_t    datq_drop_idx   [N_CLUSTERS];

  // ==========================================================================
  // Routing
  // ==========================================================================

  assign fenced = fen_all_fenced;
  assign to_dat = (trk_rsp_req.kind == RESP_DATA) && !trk_rsp_req.error;
  assign rsp_trk_req_ready = rspq_push_ready & datq_push_ready;

  // ==========================================================================
  // Cluster queues
  // ==========================================================================

  for (genvar c = 0; c < N_CLUSTERS; c++) begin : g_cluster
    logic trk_here;

    assign trk_here = trk_rsp_req_valid && (trk_rsp_req.cluster == cl_t'(c));

    cghn_rsp_rspq #(
        .TRK_QUEUE_DEPTH(RSP_QUEUE_DEPTH),
        .ERR_QUEUE_DEPTH(ERR_QUEUE_DEPTH)
    ) u_rspq (
        .clk               (clk),
        .rst_n             (rst_n),
        .trk_rsp_push_valid(trk_here && !to_dat),
        .trk_rsp_push_kind (trk_rsp_req.kind),
        .trk_rsp_push_error(trk_rsp_req.error),
        .trk_rsp_push_err  (trk_rsp_req.err),
        .trk_rsp_push_txn  (trk_rsp_req.txn_id),
        .trk_rsp_push_idx  (trk_rsp_req.trk_idx),
        .trk_rsp_push_grant(trk_rsp_req.grant),
        .trk_rsp_push_final(trk_rsp_req.final_resp),
        .rsp_trk_push_ready(rspq_push_ready[c]),
        .ing_rsp_push_valid(ing_rsp_err_valid && (ing_rsp_err.cluster == cl_t'(c))),
        .ing_rsp_push_txn  (ing_rsp_err.txn_id),
        .ing_rsp_push_err  (ing_rsp_err.err),
        .ing_rsp_push_line (ing_rsp_err.line),
        .rsp_ing_push_ready(rsp_ing_err_ready[c]),
        .rsp_err_pending   (rsp_fen_err_pending[c]),
        .hn_cl_rsp_valid   (hn_cl_rsp_valid[c]),
        .hn_cl_rsp_flit    (hn_cl_rsp_flit[c]),
        .cl_hn_rsp_credit  (cl_hn_rsp_credit[c]),
        .fen_rsp_active    (fen_all_active[c]),
        .fen_rsp_ack_next  (fen_all_ack_next[c]),
        .fen_rsp_join      (fen_all_join[c]),
        .fen_all_tick      (fen_all_tick),
        .rsp_fen_timeout   (rspq_timeout[c]),
        .rsp_wait_trk      (rspq_wait_trk[c]),
        .rsp_wait_idx      (rspq_wait_idx[c]),
        .rsp_wait_line     (rspq_wait_line[c]),
        .rsp_sent_valid    (rspq_sent_valid[c]),
        .rsp_sent_idx      (rspq_sent_idx[c]),
        .rsp_ing_free_valid(rsp_ing_rsp_free_valid[c]),
        .rsp_ing_free_txn  (rsp_ing_rsp_free_txn[c])
    );

    cghn_rsp_datq #(
        .QUEUE_DEPTH(DAT_QUEUE_DEPTH)
    ) u_datq (
        .clk                   (clk),
        .rst_n                 (rst_n),
        .trk_dat_push_valid    (trk_here && to_dat),
        .trk_dat_push_txn      (trk_rsp_req.txn_id),
        .trk_dat_push_idx      (trk_rsp_req.trk_idx),
        .trk_dat_push_grant    (trk_rsp_req.grant),
        .trk_dat_push_final    (trk_rsp_req.final_resp),
        .rsp_trk_push_ready    (datq_push_ready[c]),
        .rsp_dbuf_rd_valid     (rsp_dbuf_rd_valid[c]),
        .rsp_dbuf_rd           (rsp_dbuf_rd[c]),
        .dbuf_rsp_rd_ready     (dbuf_rsp_rd_ready[c]),
        .dbuf_rsp_rd_data_valid(dbuf_rsp_rd_data_valid[c]),
        .dbuf_rsp_rd_data      (dbuf_rsp_rd_data[c]),
        .hn_cl_dat_valid       (hn_cl_dat_valid[c]),
        .hn_cl_dat_flit        (hn_cl_dat_flit[c]),
        .cl_hn_dat_credit      (cl_hn_dat_credit[c]),
        .fen_rsp_active        (fen_all_active[c]),
        .fen_rsp_ack_next      (fen_all_ack_next[c]),
        .fen_rsp_join          (fen_all_join[c]),
        .fen_all_tick          (fen_all_tick),
        .rsp_fen_timeout       (datq_timeout[c]),
        .rsp_wait_idx          (datq_wait_idx[c]),
        .rsp_sent_valid        (datq_sent_valid[c]),
        .rsp_sent_idx          (datq_sent_idx[c]),
        .rsp_drop_valid        (datq_drop_valid[c]),
        .rsp_drop_idx          (datq_drop_idx[c]),
        .rsp_ing_free_valid    (rsp_ing_dat_free_valid[c]),
        .rsp_ing_free_txn      (rsp_ing_dat_free_txn[c])
    );
  end

  // A UD grant at the port, from its Comp or the first beat of its CompData
  for (genvar c = 0; c < N_CLUSTERS; c++) begin : g_unique_dirty
    assign rsp_fen_unique_dirty[c] =
        (hn_cl_dat_valid[c] && (hn_cl_dat_flit[c].beat == 1'b0)
        && (hn_cl_dat_flit[c].grant == GRANT_UD))
        || (hn_cl_rsp_valid[c] && (hn_cl_rsp_flit[c].op == RSP_COMP)
        && (hn_cl_rsp_flit[c].grant == GRANT_UD));
  end

  // ==========================================================================
  // Fence entry lines
  // ==========================================================================

  // Credit timeouts are raised in the cycle after their tick, as the tracker
  // and the snoop engine raise theirs, so that the fence unit sees every wait
  // of one tick together. The waiting response is taken at the tick, and the
  // tracker reads the line of its entry in the cycle after. An error response
  // of a refused request has no entry and keeps the line from its queue. A
  // timeout takes the line ahead of a UD grant of the same cycle.
  for (genvar c = 0; c < N_CLUSTERS; c++) begin : g_fen_line
    logic  timeout_s0;
    logic  wait_trk_s0;
    trk_t  wait_idx_s0;
    logic  timeout_s1;
    logic  wait_trk_s1;
    trk_t  wait_idx_s1;
    line_t wait_line_s1;

    // Waiting response at the tick
    assign timeout_s0  = rspq_timeout[c] || datq_timeout[c];
    assign wait_trk_s0 = datq_timeout[c] || rspq_wait_trk[c];
    assign wait_idx_s0 = datq_timeout[c] ? datq_wait_idx[c] : rspq_wait_idx[c];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        timeout_s1 <= 1'b0;
      end else begin
        timeout_s1 <= timeout_s0;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wait_trk_s1 <= 1'b0;
      end else if (timeout_s0) begin
        wait_trk_s1 <= wait_trk_s0;
      end
    end

    always_ff @(posedge clk) begin
      if (timeout_s0) begin
        wait_idx_s1  <= wait_idx_s0;
        wait_line_s1 <= rspq_wait_line[c];
      end
    end

    // Line offer
    always_comb begin
      if (timeout_s1) begin
        rsp_trk_line_idx[c] = wait_idx_s1;
      end else if (hn_cl_rsp_valid[c] && (hn_cl_rsp_flit[c].op == RSP_COMP)
          && (hn_cl_rsp_flit[c].grant == GRANT_UD)) begin
        rsp_trk_line_idx[c] = hn_cl_rsp_flit[c].trk_idx;
      end else begin
        rsp_trk_line_idx[c] = hn_cl_dat_flit[c].trk_idx;
      end
    end

    assign rsp_fen_timeout[c]        = timeout_s1;
    assign rsp_trk_line_valid[c]     = timeout_s1 ? wait_trk_s1 : rsp_fen_unique_dirty[c];
    assign rsp_fen_err_line_valid[c] = timeout_s1 && !wait_trk_s1;
    assign rsp_fen_err_line[c]       = wait_line_s1;
  end

  // ==========================================================================
  // Sent entries
  // ==========================================================================

  always_comb begin
    rsp_trk_sent = '0;
    for (int c = 0; c < N_CLUSTERS; c++) begin
      if (rspq_sent_valid[c]) begin
        rsp_trk_sent[rspq_sent_idx[c]] = 1'b1;
      end
      if (datq_sent_valid[c]) begin
        rsp_trk_sent[datq_sent_idx[c]] = 1'b1;
      end
      if (datq_drop_valid[c]) begin
        rsp_trk_sent[datq_drop_idx[c]] = 1'b1;
      end
    end
  end

endmodule
