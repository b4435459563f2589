// ============================================================================
// cghn_ingress.sv : per-cluster request checks, credits and routing
// ============================================================================

module cghn_ingress
  import cghn_pkg::*;
(
    input  logic       clk,
    input  logic       rst_n,
    input  inst_t      soc_hn_instance,
    input  cl_vec_t    cl_hn_req_valid,
    input  req_flit_t  cl_hn_req_flit             [N_CLUSTERS],
    output cl_vec_t    hn_cl_req_credit,
    input  cl_vec_t    cl_hn_srsp_valid,
    input  srsp_flit_t cl_hn_srsp_flit            [N_CLUSTERS],
    output cl_vec_t    hn_cl_srsp_credit,
    input  cl_vec_t    cl_hn_wdat_valid,
    input  wdat_flit_t cl_hn_wdat_flit            [N_CLUSTERS],
    output cl_vec_t    hn_cl_wdat_credit,
    input  cl_vec_t    fen_all_active,
    input  cl_vec_t    fen_all_join,
    output cl_vec_t    ing_trk_req_valid,
    output ing_req_t   ing_trk_req                [N_CLUSTERS],
    input  cl_vec_t    trk_ing_req_ready,
    output logic       ing_rsp_err_valid,
    output ing_err_t   ing_rsp_err,
    input  cl_vec_t    rsp_ing_err_ready,
    input  cl_vec_t    rsp_ing_rsp_free_valid,
    input  txid_t      rsp_ing_rsp_free_txn       [N_CLUSTERS],
    input  cl_vec_t    rsp_ing_dat_free_valid,
    input  txid_t      rsp_ing_dat_free_txn       [N_CLUSTERS],
    output cl_vec_t    ing_snp_srsp_valid,
    output srsp_msg_t  ing_snp_srsp               [N_CLUSTERS],
    output cl_vec_t    ing_trk_ack_valid,
    output trk_t       ing_trk_ack_idx            [N_CLUSTERS],
    input  trk_vec_t   trk_ing_wdat_expect_valid,
    input  cl_t        trk_ing_wdat_expect_cluster[ TRK_DEPTH],
    output cl_vec_t    ing_dbuf_wr_valid,
    output dbuf_wr_t   ing_dbuf_wr                [N_CLUSTERS],
    input  cl_vec_t    dbuf_ing_wr_ready,
    output cl_vec_t    ing_trk_wdat_valid,
    output wdat_msg_t  ing_trk_wdat               [N_CLUSTERS],
    output logic       ing_fen_synd_valid,
    output synd_t      ing_fen_synd,
    input  logic       fen_ing_synd_ready
);

endmodule
