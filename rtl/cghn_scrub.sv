// ============================================================================
// cghn_scrub.sv : background scrub of stale presence bits
// ============================================================================

module cghn_scrub
  import cghn_pkg::*;
(
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 reg_scr_enable,
    input  logic          [15:0] reg_scr_interval,
    output logic                 scr_trk_probe_valid,
    output set_t                 scr_trk_probe_set,
    input  logic                 trk_scr_probe_ready,
    input  logic                 sf_scr_scrub_valid,
    input  sf_scrub_t            sf_scr_scrub,
    input  logic                 sf_scr_deferred,
    output logic                 scr_snp_req_valid,
    output snp_req_t             scr_snp_req,
    input  logic                 snp_scr_req_ready,
    input  logic                 snp_scr_result_valid,
    input  snp_result_t          snp_scr_result,
    output logic                 scr_trk_clear_valid,
    output scrub_update_t        scr_trk_clear,
    input  logic                 trk_scr_clear_ready,
    output logic                 scr_trk_done_valid,
    output trk_t                 scr_trk_done_idx,
    output logic                 scr_reg_probe_event,
    output logic          [ 7:0] scr_reg_clear_count
);

endmodule
