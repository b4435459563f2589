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

endmodule
