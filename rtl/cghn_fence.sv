// ============================================================================
// cghn_fence.sv : coherency handshake, fencing and syndrome log
// ============================================================================

module cghn_fence
  import cghn_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    input  cl_vec_t                     cl_hn_coh_req,
    output cl_vec_t                     hn_cl_coh_ack,
    input  logic                        sf_all_init_done,
    output cl_vec_t                     fen_all_active,
    output cl_vec_t                     fen_all_join,
    output cl_vec_t                     fen_all_fenced,
    output logic                        fen_all_tick,
    input  logic        [TIMEOUT_W-1:0] reg_all_timeout,
    input  cl_vec_t                     snp_fen_timeout,
    input  cl_vec_t                     trk_fen_timeout,
    input  cl_vec_t                     rsp_fen_timeout,
    input  cl_vec_t                     trk_fen_busy,
    output logic                        fen_trk_walk_valid,
    output fence_walk_t                 fen_trk_walk,
    input  logic                        trk_fen_walk_ready,
    input  logic                        sf_fen_walk_ack,
    input  logic                        reg_fen_unfence_valid,
    input  cl_t                         reg_fen_unfence_cluster,
    input  logic                        ing_fen_synd_valid,
    input  synd_t                       ing_fen_synd,
    output logic                        fen_ing_synd_ready,
    input  logic                        trk_fen_synd_valid,
    input  synd_t                       trk_fen_synd,
    output logic                        fen_trk_synd_ready,
    input  logic                        snp_fen_synd_valid,
    input  synd_t                       snp_fen_synd,
    output logic                        fen_snp_synd_ready,
    input  logic                        mem_fen_synd_valid,
    input  synd_t                       mem_fen_synd,
    output logic                        fen_mem_synd_ready,
    input  logic                        reg_fen_synd_pop,
    output logic                        fen_reg_synd_valid,
    output synd_t                       fen_reg_synd,
    output logic                        fen_reg_synd_overflow,
    output logic                        fen_reg_synd_event,
    output synd_src_e                   fen_reg_synd_src,
    output logic                        fen_reg_fence_event,
    output coh_state_e                  fen_reg_coh_state      [N_CLUSTERS],
    output logic                        fen_reg_walk_busy
);

endmodule
