// ============================================================================
// tb_cghn_tracker.sv : unit test of the transaction tracker
// ============================================================================

module tb_cghn_tracker;

  import cghn_pkg::*;
  import cghn_trk_pkg::*;

  localparam int TIMEOUT_CYCLES = 200_000;

  // ==========================================================================
  // Clock, reset and DUT signals
  // ==========================================================================

  logic                        clk;
  logic                        rst_n;
  cl_vec_t                     ing_trk_req_valid;
  ing_req_t                    ing_trk_req                [N_CLUSTERS];
  cl_vec_t                     trk_ing_req_ready;
  cl_vec_t                     ing_trk_ack_valid;
  trk_t                        ing_trk_ack_idx            [N_CLUSTERS];
  cl_vec_t                     ing_trk_wdat_valid;
  wdat_msg_t                   ing_trk_wdat               [N_CLUSTERS];
  trk_vec_t                    trk_ing_wdat_expect_valid;
  cl_t                         trk_ing_wdat_expect_cluster[ TRK_DEPTH];
  logic            [BANKS-1:0] sf_trk_bank_ready;
  logic                        trk_sf_op_valid;
  sf_op_t                      trk_sf_op;
  logic                        trk_sf_int_valid;
  trk_t                        trk_sf_int_idx;
  cl_vec_t                     trk_sf_int_quota_ok;
  logic                        sf_trk_dec_valid;
  sf_decision_t                sf_trk_dec;
  logic                        sf_trk_backinv_valid;
  sf_backinv_t                 sf_trk_backinv;
  logic                        sf_trk_scrub_valid;
  sf_scrub_t                   sf_trk_scrub;
  logic                        trk_snp_req_valid;
  snp_req_t                    trk_snp_req;
  logic                        snp_trk_req_ready;
  logic                        snp_trk_result_valid;
  snp_result_t                 snp_trk_result;
  logic                        trk_mem_rd_valid;
  mem_req_t                    trk_mem_rd;
  logic                        mem_trk_rd_ready;
  logic                        trk_mem_wr_valid;
  mem_wr_t                     trk_mem_wr;
  logic                        mem_trk_wr_ready;
  logic                        trk_mem_flush_valid;
  mem_req_t                    trk_mem_flush;
  logic                        mem_trk_flush_ready;
  logic                        mem_trk_rd_done_valid;
  mem_rd_done_t                mem_trk_rd_done;
  logic                        mem_trk_wr_drained_valid;
  trk_t                        mem_trk_wr_drained_idx;
  logic                        mem_trk_flush_done_valid;
  mem_flush_done_t             mem_trk_flush_done;
  logic                        trk_rsp_req_valid;
  rsp_req_t                    trk_rsp_req;
  cl_vec_t                     rsp_trk_req_ready;
  trk_vec_t                    rsp_trk_sent;
  cl_vec_t                     rsp_trk_line_valid;
  trk_t                        rsp_trk_line_idx           [N_CLUSTERS];
  cl_vec_t                     fen_all_active;
  cl_vec_t                     fen_all_fenced;
  logic                        fen_all_tick;
  logic                        fen_trk_walk_valid;
  fence_walk_t                 fen_trk_walk;
  logic                        trk_fen_walk_ready;
  cl_vec_t                     trk_fen_busy;
  cl_vec_t                     trk_fen_timeout;
  logic                        scr_trk_probe_valid;
  set_t                        scr_trk_probe_set;
  logic                        trk_scr_probe_ready;
  logic                        scr_trk_clear_valid;
  scrub_update_t               scr_trk_clear;
  logic                        trk_scr_clear_ready;
  logic                        scr_trk_done_valid;
  trk_t                        scr_trk_done_idx;
  logic                        trk_fen_synd_valid;
  synd_t                       trk_fen_synd;
  logic                        fen_trk_synd_ready;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // No response unit here
  always_comb begin
    rsp_trk_line_valid = '0;
    for (int c = 0; c < N_CLUSTERS; c++) begin
      rsp_trk_line_idx[c] = '0;
    end
  end

  cghn_tracker dut (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .ing_trk_req_valid          (ing_trk_req_valid),
      .ing_trk_req                (ing_trk_req),
      .trk_ing_req_ready          (trk_ing_req_ready),
      .ing_trk_ack_valid          (ing_trk_ack_valid),
      .ing_trk_ack_idx            (ing_trk_ack_idx),
      .ing_trk_wdat_valid         (ing_trk_wdat_valid),
      .ing_trk_wdat               (ing_trk_wdat),
      .trk_ing_wdat_expect_valid  (trk_ing_wdat_expect_valid),
      .trk_ing_wdat_expect_cluster(trk_ing_wdat_expect_cluster),
      .sf_trk_bank_ready          (sf_trk_bank_ready),
      .trk_sf_op_valid            (trk_sf_op_valid),
      .trk_sf_op                  (trk_sf_op),
      .trk_sf_int_valid           (trk_sf_int_valid),
      .trk_sf_int_idx             (trk_sf_int_idx),
      .trk_sf_int_quota_ok        (trk_sf_int_quota_ok),
      .sf_trk_dec_valid           (sf_trk_dec_valid),
      .sf_trk_dec                 (sf_trk_dec),
      .sf_trk_backinv_valid       (sf_trk_backinv_valid),
      .sf_trk_backinv             (sf_trk_backinv),
      .sf_trk_scrub_valid         (sf_trk_scrub_valid),
      .sf_trk_scrub               (sf_trk_scrub),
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
      .rsp_trk_line_valid         (rsp_trk_line_valid),
      .rsp_trk_line_idx           (rsp_trk_line_idx),
      .fen_all_active             (fen_all_active),
      .fen_all_fenced             (fen_all_fenced),
      .fen_all_tick               (fen_all_tick),
      .fen_trk_walk_valid         (fen_trk_walk_valid),
      .fen_trk_walk               (fen_trk_walk),
      .trk_fen_walk_ready         (trk_fen_walk_ready),
      .trk_fen_busy               (trk_fen_busy),
      .trk_fen_timeout            (trk_fen_timeout),
      .scr_trk_probe_valid        (scr_trk_probe_valid),
      .scr_trk_probe_set          (scr_trk_probe_set),
      .trk_scr_probe_ready        (trk_scr_probe_ready),
      .scr_trk_clear_valid        (scr_trk_clear_valid),
      .scr_trk_clear              (scr_trk_clear),
      .trk_scr_clear_ready        (trk_scr_clear_ready),
      .scr_trk_done_valid         (scr_trk_done_valid),
      .scr_trk_done_idx           (scr_trk_done_idx),
      .trk_fen_synd_valid         (trk_fen_synd_valid),
      .trk_fen_synd               (trk_fen_synd),
      .fen_trk_synd_ready         (fen_trk_synd_ready)
  );

  tb_cghn_tracker_env u_env (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .ing_trk_req_valid        (ing_trk_req_valid),
      .ing_trk_req              (ing_trk_req),
      .trk_ing_req_ready        (trk_ing_req_ready),
      .ing_trk_ack_valid        (ing_trk_ack_valid),
      .ing_trk_ack_idx          (ing_trk_ack_idx),
      .ing_trk_wdat_valid       (ing_trk_wdat_valid),
      .ing_trk_wdat             (ing_trk_wdat),
      .trk_ing_wdat_expect_valid(trk_ing_wdat_expect_valid),
      .sf_trk_bank_ready        (sf_trk_bank_ready),
      .trk_sf_op_valid          (trk_sf_op_valid),
      .trk_sf_op                (trk_sf_op),
      .trk_sf_int_valid         (trk_sf_int_valid),
      .trk_sf_int_idx           (trk_sf_int_idx),
      .trk_sf_int_quota_ok      (trk_sf_int_quota_ok),
      .sf_trk_dec_valid         (sf_trk_dec_valid),
      .sf_trk_dec               (sf_trk_dec),
      .sf_trk_backinv_valid     (sf_trk_backinv_valid),
      .sf_trk_backinv           (sf_trk_backinv),
      .sf_trk_scrub_valid       (sf_trk_scrub_valid),
      .sf_trk_scrub             (sf_trk_scrub),
      .trk_snp_req_valid        (trk_snp_req_valid),
      .trk_snp_req              (trk_snp_req),
      .snp_trk_req_ready        (snp_trk_req_ready),
      .snp_trk_result_valid     (snp_trk_result_valid),
      .snp_trk_result           (snp_trk_result),
      .trk_mem_rd_valid         (trk_mem_rd_valid),
      .trk_mem_rd               (trk_mem_rd),
      .mem_trk_rd_ready         (mem_trk_rd_ready),
      .trk_mem_wr_valid         (trk_mem_wr_valid),
      .trk_mem_wr               (trk_mem_wr),
      .mem_trk_wr_ready         (mem_trk_wr_ready),
      .trk_mem_flush_valid      (trk_mem_flush_valid),
      .trk_mem_flush            (trk_mem_flush),
      .mem_trk_flush_ready      (mem_trk_flush_ready),
      .mem_trk_rd_done_valid    (mem_trk_rd_done_valid),
      .mem_trk_rd_done          (mem_trk_rd_done),
      .mem_trk_wr_drained_valid (mem_trk_wr_drained_valid),
      .mem_trk_wr_drained_idx   (mem_trk_wr_drained_idx),
      .mem_trk_flush_done_valid (mem_trk_flush_done_valid),
      .mem_trk_flush_done       (mem_trk_flush_done),
      .trk_rsp_req_valid        (trk_rsp_req_valid),
      .trk_rsp_req              (trk_rsp_req),
      .rsp_trk_req_ready        (rsp_trk_req_ready),
      .rsp_trk_sent             (rsp_trk_sent),
      .fen_all_active           (fen_all_active),
      .fen_all_fenced           (fen_all_fenced),
      .fen_all_tick             (fen_all_tick),
      .fen_trk_walk_valid       (fen_trk_walk_valid),
      .fen_trk_walk             (fen_trk_walk),
      .trk_fen_walk_ready       (trk_fen_walk_ready),
      .trk_fen_busy             (trk_fen_busy),
      .trk_fen_timeout          (trk_fen_timeout),
      .scr_trk_probe_valid      (scr_trk_probe_valid),
      .scr_trk_probe_set        (scr_trk_probe_set),
      .trk_scr_probe_ready      (trk_scr_probe_ready),
      .scr_trk_clear_valid      (scr_trk_clear_valid),
      .scr_trk_clear            (scr_trk_clear),
      .trk_scr_clear_ready      (trk_scr_clear_ready),
      .scr_trk_done_valid       (scr_trk_done_valid),
      .scr_trk_done_idx         (scr_trk_done_idx),
      .trk_fen_synd_valid       (trk_fen_synd_valid),
      .trk_fen_synd             (trk_fen_synd),
      .fen_trk_synd_ready       (fen_trk_synd_ready)
  );

  initial begin
    #(TIMEOUT_CYCLES * 10);
    $fatal(1, "FAIL tb_cghn_tracker: timeout");
  end

endmodule
