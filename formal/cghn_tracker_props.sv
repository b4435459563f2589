// ============================================================================
// cghn_tracker_props.sv : tracker same-line order and entry use properties
// ============================================================================

module cghn_tracker_props
  import cghn_pkg::*;
  import cghn_trk_pkg::*;
(
    input logic            clk,
    input logic            rst_n,
    input cl_vec_t         ing_trk_req_valid,
    input ing_req_t        ing_trk_req                 [N_CLUSTERS],
    input cl_vec_t         trk_ing_req_ready,
    input trk_phase_e      entry_phase                 [TRK_DEPTH],
    input trk_kind_e       entry_kind                  [TRK_DEPTH],
    input line_t           entry_line                  [TRK_DEPTH],
    input logic            trk_sf_op_valid,
    input sf_op_t          trk_sf_op,
    input logic            sf_trk_dec_valid,
    input sf_decision_t    sf_trk_dec,
    input logic            sf_trk_backinv_valid,
    input logic            sf_trk_scrub_valid,
    input logic            trk_snp_req_valid,
    input snp_req_t        trk_snp_req,
    input logic            snp_trk_req_ready,
    input logic            snp_trk_result_valid,
    input snp_result_t     snp_trk_result,
    input logic            trk_mem_rd_valid,
    input mem_req_t        trk_mem_rd,
    input logic            mem_trk_rd_ready,
    input logic            trk_mem_wr_valid,
    input mem_wr_t         trk_mem_wr,
    input logic            mem_trk_wr_ready,
    input logic            trk_mem_flush_valid,
    input mem_req_t        trk_mem_flush,
    input logic            mem_trk_flush_ready,
    input logic            mem_trk_rd_done_valid,
    input mem_rd_done_t    mem_trk_rd_done,
    input logic            mem_trk_wr_drained_valid,
    input trk_t            mem_trk_wr_drained_idx,
    input logic            mem_trk_flush_done_valid,
    input mem_flush_done_t mem_trk_flush_done,
    input logic            trk_rsp_req_valid,
    input rsp_req_t        trk_rsp_req,
    input cl_vec_t         rsp_trk_req_ready,
    input trk_vec_t        rsp_trk_sent,
    input cl_vec_t         ing_trk_wdat_valid,
    input wdat_msg_t       ing_trk_wdat                [N_CLUSTERS],
    input trk_vec_t        trk_ing_wdat_expect_valid,
    input cl_t             trk_ing_wdat_expect_cluster [TRK_DEPTH],
    input logic            fen_trk_walk_valid,
    input logic            scr_trk_probe_valid,
    input logic            scr_trk_clear_valid,
    input logic            scr_trk_done_valid,
    input logic            admit_new_valid,
    input trk_t            admit_new_idx,
    input logic            retire_valid,
    input trk_vec_t        retire_grant
);

  localparam int SEQ_W = TRK_W + 1;

  // Lines that differ only in these low bits, so that requests collide
  localparam int SMALL_LINE_W = 2;

  typedef logic [SEQ_W-1:0] seq_t;

  logic     first_q;
  line_t    watch_line;
  line_t    admit_line;
  line_t    taken_line;
  line_t    taken_line_q;
  logic     admit_on_watch;
  trk_vec_t head;
  logic     two_heads;
  trk_vec_t internal_request;
  seq_t     admit_seq_q;
  seq_t     retire_seq_q;
  seq_t     entry_seq_q    [TRK_DEPTH];
  trk_vec_t watched_q;
  trk_vec_t retire_on_watch;
  logic     retire_in_order;

  // Snoop filter pipe and outstanding requests of each entry
  logic     [1:0] op_pipe_q;
  trk_t     op_idx_q       [2];
  sf_op_e   op_kind_q      [2];
  trk_vec_t snp_out_q;
  trk_vec_t rd_out_q;
  trk_vec_t wr_out_q;
  trk_vec_t flush_out_q;
  trk_vec_t rsp_out_q;
  cl_vec_t  req_stall_q;
  ing_req_t req_q          [N_CLUSTERS];

  // ==========================================================================
  // Free choices
  // ==========================================================================

  initial first_q = 1'b1;

  always_ff @(posedge clk) begin
    first_q <= 1'b0;
  end

  // Unreset and never loaded, so the solver picks it once for the whole run
  always_ff @(posedge clk) begin
    watch_line <= watch_line;
  end

  always_comb begin
    assume (rst_n == !first_q);
    assume (watch_line[LINE_W-1:SMALL_LINE_W] == '0);
    for (int c = 0; c < N_CLUSTERS; c++) begin
      assume (ing_trk_req[c].line[LINE_W-1:SMALL_LINE_W] == '0);
    end
  end

  // ==========================================================================
  // Environment
  // ==========================================================================

`ifndef CGHN_FORMAL_ENTRIES_ONLY
  // Request traffic only: no back-invalidation, scrub or fence walk. Each
  // lookup or update op gets its decision two cycles after issue, every
  // other unit answers only what it was asked, and the request FIFO holds
  // its head while stalled.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_pipe_q   <= '0;
      snp_out_q   <= '0;
      rd_out_q    <= '0;
      wr_out_q    <= '0;
      flush_out_q <= '0;
      rsp_out_q   <= '0;
      req_stall_q <= '0;
    end else begin
      op_pipe_q <= {op_pipe_q[0], trk_sf_op_valid
                    && ((trk_sf_op.kind == OP_LOOKUP) || (trk_sf_op.kind == OP_UPDATE))};
      for (int i = 0; i < TRK_DEPTH; i++) begin
        if (trk_snp_req_valid && snp_trk_req_ready && (trk_snp_req.trk_idx == trk_t'(i))) begin
          snp_out_q[i] <= 1'b1;
        end else if (snp_trk_result_valid && (snp_trk_result.trk_idx == trk_t'(i))) begin
          snp_out_q[i] <= 1'b0;
        end
        if ((trk_mem_rd_valid && mem_trk_rd_ready && (trk_mem_rd.trk_idx == trk_t'(i)))
            || (sf_trk_dec_valid && sf_trk_dec.mem_read && (sf_trk_dec.result == DEC_GO)
                && (sf_trk_dec.trk_idx == trk_t'(i)))) begin
          rd_out_q[i] <= 1'b1;
        end else if (mem_trk_rd_done_valid && (mem_trk_rd_done.trk_idx == trk_t'(i))) begin
          rd_out_q[i] <= 1'b0;
        end
        if (trk_mem_wr_valid && mem_trk_wr_ready && (trk_mem_wr.trk_idx == trk_t'(i))) begin
          wr_out_q[i] <= 1'b1;
        end else if (mem_trk_wr_drained_valid && (mem_trk_wr_drained_idx == trk_t'(i))) begin
          wr_out_q[i] <= 1'b0;
        end
        if (trk_mem_flush_valid && mem_trk_flush_ready && (trk_mem_flush.trk_idx == trk_t'(i))) begin
          flush_out_q[i] <= 1'b1;
        end else if (mem_trk_flush_done_valid && (mem_trk_flush_done.trk_idx == trk_t'(i))) begin
          flush_out_q[i] <= 1'b0;
        end
        if (trk_rsp_req_valid && rsp_trk_req_ready[trk_rsp_req.cluster]
            && trk_rsp_req.final_resp && (trk_rsp_req.trk_idx == trk_t'(i))) begin
          rsp_out_q[i] <= 1'b1;
        end else if (rsp_trk_sent[i]) begin
          rsp_out_q[i] <= 1'b0;
        end
      end
      req_stall_q <= ing_trk_req_valid & ~trk_ing_req_ready;
    end
  end

  always_ff @(posedge clk) begin
    op_idx_q[0]  <= trk_sf_op.trk_idx;
    op_idx_q[1]  <= op_idx_q[0];
    op_kind_q[0] <= trk_sf_op.kind;
    op_kind_q[1] <= op_kind_q[0];
    req_q        <= ing_trk_req;
  end

  always_comb begin
    if (rst_n) begin
      assume (!sf_trk_backinv_valid && !sf_trk_scrub_valid);
      assume (!fen_trk_walk_valid && !scr_trk_probe_valid && !scr_trk_clear_valid);
      assume (!scr_trk_done_valid);
      assume (sf_trk_dec_valid == op_pipe_q[1]);
      if (sf_trk_dec_valid) begin
        assume (sf_trk_dec.trk_idx == op_idx_q[1]);
        assume (sf_trk_dec.kind == op_kind_q[1]);
        if (sf_trk_dec.kind == OP_UPDATE) begin
          assume (sf_trk_dec.result == DEC_DONE);
        end else begin
          assume (sf_trk_dec.result inside {DEC_GO, DEC_ERROR, DEC_PARK});
        end
      end
      assume (!snp_trk_result_valid || snp_out_q[snp_trk_result.trk_idx]);
      assume (!mem_trk_rd_done_valid || rd_out_q[mem_trk_rd_done.trk_idx]);
      assume (!mem_trk_wr_drained_valid || wr_out_q[mem_trk_wr_drained_idx]);
      assume (!mem_trk_flush_done_valid || flush_out_q[mem_trk_flush_done.trk_idx]);
      assume ((rsp_trk_sent & ~rsp_out_q) == '0);
      for (int c = 0; c < N_CLUSTERS; c++) begin
        assume (!ing_trk_wdat_valid[c]
                || (trk_ing_wdat_expect_valid[ing_trk_wdat[c].trk_idx]
                    && (trk_ing_wdat_expect_cluster[ing_trk_wdat[c].trk_idx] == cl_t'(c))));
        if (req_stall_q[c]) begin
          assume (ing_trk_req_valid[c] && (ing_trk_req[c] == req_q[c]));
        end
      end
    end
  end
`endif

  // ==========================================================================
  // Admission order on the watched line
  // ==========================================================================

  // The admission register holds the last request taken from a FIFO, and
  // a new request is admitted from it.
  always_comb begin
    taken_line = '0;
    for (int c = 0; c < N_CLUSTERS; c++) begin
      if (trk_ing_req_ready[c]) begin
        taken_line = taken_line | ing_trk_req[c].line;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (trk_ing_req_ready != '0) begin
      taken_line_q <= taken_line;
    end
  end

  assign admit_line = taken_line_q;

  assign admit_on_watch = admit_new_valid && (admit_line == watch_line);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      admit_seq_q  <= '0;
      retire_seq_q <= '0;
    end else begin
      if (admit_on_watch) begin
        admit_seq_q <= admit_seq_q + 1'b1;
      end
      if (retire_on_watch != '0) begin
        retire_seq_q <= retire_seq_q + 1'b1;
      end
    end
  end

  for (genvar i = 0; i < TRK_DEPTH; i++) begin : g_entry
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        watched_q[i] <= 1'b0;
      end else if (admit_new_valid && (admit_new_idx == trk_t'(i))) begin
        watched_q[i] <= admit_on_watch;
      end else if (retire_valid && retire_grant[i]) begin
        watched_q[i] <= 1'b0;
      end
    end

    always_ff @(posedge clk) begin
      if (admit_on_watch && (admit_new_idx == trk_t'(i))) begin
        entry_seq_q[i] <= admit_seq_q;
      end
    end

    assign retire_on_watch[i] = retire_valid && retire_grant[i] && watched_q[i];

    // Head of a chain: a live request that does not wait behind another
    assign head[i] = (entry_kind[i] == KIND_REQ)
                  && (entry_phase[i] != PH_FREE) && (entry_phase[i] != PH_CHAIN);

    assign internal_request[i] = (i >= REQ_DEPTH) && (entry_phase[i] != PH_FREE)
                              && (entry_kind[i] == KIND_REQ);
  end

  always_comb begin
    two_heads = 1'b0;
    retire_in_order = 1'b1;
    for (int i = 0; i < TRK_DEPTH; i++) begin
      for (int j = i + 1; j < TRK_DEPTH; j++) begin
        if (head[i] && head[j] && (entry_line[i] == entry_line[j])) begin
          two_heads = 1'b1;
        end
      end
      if (retire_on_watch[i] && (entry_seq_q[i] != retire_seq_q)) begin
        retire_in_order = 1'b0;
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

`ifndef CGHN_FORMAL_ORDER_ONLY
  always_comb begin
    if (rst_n) begin
      assert (internal_request == '0);
      assert (!admit_new_valid || (admit_new_idx < trk_t'(REQ_DEPTH)));
    end
  end
`endif

`ifndef CGHN_FORMAL_ENTRIES_ONLY
  always_comb begin
    if (rst_n) begin
      assert (!two_heads);
      assert (retire_in_order);
    end
  end
`endif

endmodule

bind cghn_tracker cghn_tracker_props u_cghn_tracker_props (
    .clk                        (clk),
    .rst_n                      (rst_n),
    .ing_trk_req_valid          (ing_trk_req_valid),
    .ing_trk_req                (ing_trk_req),
    .trk_ing_req_ready          (trk_ing_req_ready),
    .entry_phase                (entry_phase),
    .entry_kind                 (entry_kind),
    .entry_line                 (entry_line),
    .trk_sf_op_valid            (trk_sf_op_valid),
    .trk_sf_op                  (trk_sf_op),
    .sf_trk_dec_valid           (sf_trk_dec_valid),
    .sf_trk_dec                 (sf_trk_dec),
    .sf_trk_backinv_valid       (sf_trk_backinv_valid),
    .sf_trk_scrub_valid         (sf_trk_scrub_valid),
    .trk_snp_req_valid          (trk_snp_req_valid),
    .trk_snp_req                (trk_snp_req),
    .snp_trk_req_ready          (snp_trk_req_ready),
    .snp_trk_result_valid       (snp_trk_result_valid),
    .snp_trk_result             (snp_trk_result),
    .trk_mem_rd_valid           (trk_mem_rd_valid),
    .trk_mem_rd                 (trk_mem_rd),
    .mem_trk_rd_ready           (mem_trk_rd_ready),
    .trk_mem_wr_valid           (trk_mem_wr_valid),
    .trk_mem_wr                 (trk_mem_wr),
    .mem_trk_wr_ready           (mem_trk_wr_ready),
    .trk_mem_flush_valid        (trk_mem_flush_valid),
    .trk_mem_flush              (trk_mem_flush),
    .mem_trk_flush_ready        (mem_trk_flush_ready),
    .mem_trk_rd_done_valid      (mem_trk_rd_done_valid),
    .mem_trk_rd_done            (mem_trk_rd_done),
    .mem_trk_wr_drained_valid   (mem_trk_wr_drained_valid),
    .mem_trk_wr_drained_idx     (mem_trk_wr_drained_idx),
    .mem_trk_flush_done_valid   (mem_trk_flush_done_valid),
    .mem_trk_flush_done         (mem_trk_flush_done),
    .trk_rsp_req_valid          (trk_rsp_req_valid),
    .trk_rsp_req                (trk_rsp_req),
    .rsp_trk_req_ready          (rsp_trk_req_ready),
    .rsp_trk_sent               (rsp_trk_sent),
    .ing_trk_wdat_valid         (ing_trk_wdat_valid),
    .ing_trk_wdat               (ing_trk_wdat),
    .trk_ing_wdat_expect_valid  (trk_ing_wdat_expect_valid),
    .trk_ing_wdat_expect_cluster(trk_ing_wdat_expect_cluster),
    .fen_trk_walk_valid         (fen_trk_walk_valid),
    .scr_trk_probe_valid        (scr_trk_probe_valid),
    .scr_trk_clear_valid        (scr_trk_clear_valid),
    .scr_trk_done_valid         (scr_trk_done_valid),
    .admit_new_valid            (admit_new_valid),
    .admit_new_idx              (admit_new_idx),
    .retire_valid               (retire_valid_q),
    .retire_grant               (retire_grant_q)
);
