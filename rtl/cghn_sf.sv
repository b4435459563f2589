// ============================================================================
// cghn_sf.sv : snoop filter banks, pipeline and decide stage
// ============================================================================

module cghn_sf
  import cghn_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst_n,
    output logic                     sf_all_init_done,
    output logic         [BANKS-1:0] sf_trk_bank_ready,
    input  logic                     trk_sf_op_valid,
    input  sf_op_t                   trk_sf_op,
    input  logic                     trk_sf_int_valid,
    input  trk_t                     trk_sf_int_idx,
    input  cl_vec_t                  trk_sf_int_quota_ok,
    input  cl_vec_t                  fen_all_fenced,
    output logic                     sf_trk_dec_valid,
    output sf_decision_t             sf_trk_dec,
    output logic                     sf_trk_backinv_valid,
    output sf_backinv_t              sf_trk_backinv,
    output logic                     sf_scr_scrub_valid,
    output sf_scrub_t                sf_scr_scrub,
    output logic                     sf_scr_deferred,
    output logic                     sf_fen_walk_ack,
    output line_t                    sf_mem_chk_line,
    input  logic                     mem_sf_wr_hit,
    output logic                     sf_mem_rd_valid,
    output mem_req_t                 sf_mem_rd,
    output logic                     sf_reg_backinv_event
);

endmodule
