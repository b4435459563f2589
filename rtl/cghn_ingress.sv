// ============================================================================
// cghn_ingress.sv : per-cluster request checks, credits and routing
// ============================================================================

module cghn_ingress
  import cghn_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    input  inst_t                         soc_hn_instance,
    input  cl_vec_t                       cl_hn_req_valid,
    input  req_flit_t                     cl_hn_req_flit             [N_CLUSTERS],
    output cl_vec_t                       hn_cl_req_credit,
    input  cl_vec_t                       cl_hn_srsp_valid,
    input  srsp_flit_t                    cl_hn_srsp_flit            [N_CLUSTERS],
    output cl_vec_t                       hn_cl_srsp_credit,
    input  cl_vec_t                       cl_hn_wdat_valid,
    input  wdat_flit_t                    cl_hn_wdat_flit            [N_CLUSTERS],
    output cl_vec_t                       hn_cl_wdat_credit,
    input  cl_vec_t                       fen_all_active,
    input  cl_vec_t                       fen_all_join,
    output cl_vec_t                       ing_trk_req_valid,
    output cl_vec_t                       ing_fen_req_pending,
    output ing_req_t                      ing_trk_req                [N_CLUSTERS],
    input  cl_vec_t                       trk_ing_req_ready,
    output cl_vec_t                       ing_fen_err_pending,
    output logic                          ing_rsp_err_valid,
    output ing_err_t                      ing_rsp_err,
    input  cl_vec_t                       rsp_ing_err_ready,
    input  cl_vec_t                       rsp_ing_rsp_free_valid,
    input  txid_t                         rsp_ing_rsp_free_txn       [N_CLUSTERS],
    input  cl_vec_t                       rsp_ing_dat_free_valid,
    input  txid_t                         rsp_ing_dat_free_txn       [N_CLUSTERS],
    output cl_vec_t                       ing_snp_srsp_valid,
    output srsp_msg_t                     ing_snp_srsp               [N_CLUSTERS],
    output cl_vec_t                       ing_trk_ack_valid,
    output trk_t                          ing_trk_ack_idx            [N_CLUSTERS],
    input  trk_vec_t                      trk_ing_wdat_expect_valid,
    input  cl_t                           trk_ing_wdat_expect_cluster[ TRK_DEPTH],
    output cl_vec_t                       ing_dbuf_wr_valid,
    output dbuf_wr_t                      ing_dbuf_wr                [N_CLUSTERS],
    input  cl_vec_t                       dbuf_ing_wr_ready,
    output cl_vec_t                       ing_trk_wdat_valid,
    output wdat_msg_t                     ing_trk_wdat               [N_CLUSTERS],
    output logic                          ing_fen_synd_valid,
    output synd_t                         ing_fen_synd,
    input  logic                          fen_ing_synd_ready,
    output logic       [3*N_CLUSTERS-1:0] ing_reg_synd_drop
);

  localparam int unsigned IDS = 2 ** TXID_W;
  localparam int unsigned ERR_QUEUE_DEPTH = 2;

  // Identifier bit that marks a request sent without a credit whose error
  // response was dropped because the cluster's error queue was full
  localparam int unsigned RESP_LOST_BIT = 10;

  txid_t                          lookup_txn_s1       [  N_CLUSTERS];
  cl_vec_t                        lookup_in_use_s1;
  cl_vec_t                        id_set_valid_s1;
  txid_t                          id_set_txn_s1       [  N_CLUSTERS];
  // Read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  (* unused *)logic        [         IDS-1:0] id_in_use_q         [  N_CLUSTERS];
  /* verilator lint_on UNUSEDSIGNAL */
  cl_vec_t                        err_valid_s1;
  ing_err_t                       err_s1              [  N_CLUSTERS];
  cl_vec_t                        err_full;
  cl_vec_t                        err_lost_s1;
  synd_t                          req_synd_s1         [  N_CLUSTERS];
  cl_vec_t                        req_synd_valid_s1;
  synd_t                          srsp_synd_s1        [  N_CLUSTERS];
  cl_vec_t                        srsp_synd_valid_s1;
  synd_t                          wdat_synd_s1        [  N_CLUSTERS];
  cl_vec_t                        wdat_synd_valid_s1;
  logic        [3*N_CLUSTERS-1:0] synd_event_valid_s1;
  synd_t                          synd_event_s1       [3*N_CLUSTERS];
  wdat_state_e                    wdat_state          [  N_CLUSTERS];

  // ==========================================================================
  // Cluster ports
  // ==========================================================================

  for (genvar c = 0; c < N_CLUSTERS; c++) begin : g_cluster
    cghn_ing_req #(
        .CLUSTER(c)
    ) u_req (
        .clk                 (clk),
        .rst_n               (rst_n),
        .soc_hn_instance     (soc_hn_instance),
        .cl_hn_req_valid     (cl_hn_req_valid[c]),
        .cl_hn_req_flit      (cl_hn_req_flit[c]),
        .hn_cl_req_credit    (hn_cl_req_credit[c]),
        .fen_ing_active      (fen_all_active[c]),
        .fen_ing_join        (fen_all_join[c]),
        .ing_trk_req_valid   (ing_trk_req_valid[c]),
        .ing_fen_req_pending (ing_fen_req_pending[c]),
        .ing_trk_req         (ing_trk_req[c]),
        .trk_ing_req_ready   (trk_ing_req_ready[c]),
        .ing_lookup_txn_s1   (lookup_txn_s1[c]),
        .ing_lookup_in_use_s1(lookup_in_use_s1[c]),
        .ing_set_valid_s1    (id_set_valid_s1[c]),
        .ing_set_txn_s1      (id_set_txn_s1[c]),
        .ing_err_full        (err_full[c]),
        .ing_err_valid_s1    (err_valid_s1[c]),
        .ing_err_s1          (err_s1[c]),
        .ing_synd_valid_s1   (req_synd_valid_s1[c]),
        .ing_synd_s1         (req_synd_s1[c])
    );

    cghn_ing_idtable u_idtable (
        .clk                   (clk),
        .rst_n                 (rst_n),
        .fen_ing_active        (fen_all_active[c]),
        .ing_lookup_txn_s1     (lookup_txn_s1[c]),
        .ing_lookup_in_use_s1  (lookup_in_use_s1[c]),
        .ing_set_valid_s1      (id_set_valid_s1[c]),
        .ing_set_txn_s1        (id_set_txn_s1[c]),
        .rsp_ing_rsp_free_valid(rsp_ing_rsp_free_valid[c]),
        .rsp_ing_rsp_free_txn  (rsp_ing_rsp_free_txn[c]),
        .rsp_ing_dat_free_valid(rsp_ing_dat_free_valid[c]),
        .rsp_ing_dat_free_txn  (rsp_ing_dat_free_txn[c]),
        .ing_in_use_q          (id_in_use_q[c])
    );

    cghn_ing_srsp #(
        .CLUSTER(c)
    ) u_srsp (
        .clk               (clk),
        .rst_n             (rst_n),
        .cl_hn_srsp_valid  (cl_hn_srsp_valid[c]),
        .cl_hn_srsp_flit   (cl_hn_srsp_flit[c]),
        .hn_cl_srsp_credit (hn_cl_srsp_credit[c]),
        .fen_ing_active    (fen_all_active[c]),
        .fen_ing_join      (fen_all_join[c]),
        .ing_snp_srsp_valid(ing_snp_srsp_valid[c]),
        .ing_snp_srsp      (ing_snp_srsp[c]),
        .ing_trk_ack_valid (ing_trk_ack_valid[c]),
        .ing_trk_ack_idx   (ing_trk_ack_idx[c]),
        .ing_synd_valid_s1 (srsp_synd_valid_s1[c]),
        .ing_synd_s1       (srsp_synd_s1[c])
    );

    cghn_ing_wdat #(
        .CLUSTER(c)
    ) u_wdat (
        .clk                        (clk),
        .rst_n                      (rst_n),
        .cl_hn_wdat_valid           (cl_hn_wdat_valid[c]),
        .cl_hn_wdat_flit            (cl_hn_wdat_flit[c]),
        .hn_cl_wdat_credit          (hn_cl_wdat_credit[c]),
        .fen_ing_active             (fen_all_active[c]),
        .fen_ing_join               (fen_all_join[c]),
        .trk_ing_wdat_expect_valid  (trk_ing_wdat_expect_valid),
        .trk_ing_wdat_expect_cluster(trk_ing_wdat_expect_cluster),
        .ing_dbuf_wr_valid          (ing_dbuf_wr_valid[c]),
        .ing_dbuf_wr                (ing_dbuf_wr[c]),
        .dbuf_ing_wr_ready          (dbuf_ing_wr_ready[c]),
        .ing_dbuf_wr_state          (wdat_state[c]),
        .ing_synd_valid_s1          (wdat_synd_valid_s1[c]),
        .ing_synd_s1                (wdat_synd_s1[c])
    );
  end

  // ==========================================================================
  // Write data arrival
  // ==========================================================================

  cghn_ing_wdat_track u_wdat_track (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .ing_wr_fire              (ing_dbuf_wr_valid & dbuf_ing_wr_ready),
      .ing_dbuf_wr              (ing_dbuf_wr),
      .ing_dbuf_wr_state        (wdat_state),
      .trk_ing_wdat_expect_valid(trk_ing_wdat_expect_valid),
      .ing_trk_wdat_valid       (ing_trk_wdat_valid),
      .ing_trk_wdat             (ing_trk_wdat)
  );

  // ==========================================================================
  // Error responses
  // ==========================================================================

  cghn_ing_err #(
      .DEPTH(ERR_QUEUE_DEPTH)
  ) u_err (
      .clk              (clk),
      .rst_n            (rst_n),
      .fen_all_active   (fen_all_active),
      .ing_err_valid_s1 (err_valid_s1),
      .ing_err_s1       (err_s1),
      .ing_err_full     (err_full),
      .ing_err_lost_s1  (err_lost_s1),
      .ing_err_pending  (ing_fen_err_pending),
      .ing_rsp_err_valid(ing_rsp_err_valid),
      .ing_rsp_err      (ing_rsp_err),
      .rsp_ing_err_ready(rsp_ing_err_ready)
  );

  // ==========================================================================
  // Syndromes
  // ==========================================================================

  always_comb begin
    for (int c = 0; c < N_CLUSTERS; c++) begin
      synd_event_valid_s1[3*c]                = req_synd_valid_s1[c];
      synd_event_valid_s1[3*c+1]              = srsp_synd_valid_s1[c];
      synd_event_valid_s1[3*c+2]              = wdat_synd_valid_s1[c];
      synd_event_s1[3*c]                      = req_synd_s1[c];
      synd_event_s1[3*c].ident[RESP_LOST_BIT] = err_lost_s1[c];
      synd_event_s1[3*c+1]                    = srsp_synd_s1[c];
      synd_event_s1[3*c+2]                    = wdat_synd_s1[c];
    end
  end

  cghn_ing_synd #(
      .SOURCES(3 * N_CLUSTERS)
  ) u_synd (
      .clk               (clk),
      .rst_n             (rst_n),
      .ing_event_valid_s1(synd_event_valid_s1),
      .ing_event_s1      (synd_event_s1),
      .ing_fen_synd_valid(ing_fen_synd_valid),
      .ing_fen_synd      (ing_fen_synd),
      .fen_ing_synd_ready(fen_ing_synd_ready),
      .ing_reg_synd_drop (ing_reg_synd_drop)
  );

endmodule
