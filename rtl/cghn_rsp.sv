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
    input  cl_vec_t   fen_all_join,
    input  cl_vec_t   fen_all_fenced,
    input  logic      fen_all_tick,
    output cl_vec_t   rsp_fen_timeout
);

endmodule
