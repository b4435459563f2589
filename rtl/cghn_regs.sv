// ============================================================================
// cghn_regs.sv : APB registers, counters and interrupt
// ============================================================================

module cghn_regs
  import cghn_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        apb_hn_psel,
    input  logic                        apb_hn_penable,
    input  logic                        apb_hn_pwrite,
    input  logic       [APB_ADDR_W-1:0] apb_hn_paddr,
    input  logic       [APB_DATA_W-1:0] apb_hn_pwdata,
    output logic       [APB_DATA_W-1:0] hn_apb_prdata,
    output logic                        hn_apb_pready,
    output logic                        hn_apb_pslverr,
    output logic                        hn_soc_irq,
    input  inst_t                       soc_hn_instance,
    output logic                        reg_scr_enable,
    output logic       [          15:0] reg_scr_interval,
    output logic       [ TIMEOUT_W-1:0] reg_all_timeout,
    output logic                        reg_fen_unfence_valid,
    output cl_t                         reg_fen_unfence_cluster,
    output logic                        reg_fen_synd_pop,
    input  logic                        sf_all_init_done,
    input  coh_state_e                  fen_reg_coh_state        [N_CLUSTERS],
    input  logic                        fen_reg_walk_busy,
    input  logic                        fen_reg_synd_valid,
    input  synd_t                       fen_reg_synd,
    input  logic                        fen_reg_synd_overflow,
    input  logic                        fen_reg_synd_event,
    input  synd_src_e                   fen_reg_synd_src,
    input  logic                        fen_reg_fence_event,
    input  logic                        sf_reg_backinv_event,
    input  logic                        scr_reg_probe_event,
    input  logic       [           7:0] scr_reg_clear_count,
    input  logic                        mem_reg_bresp_error_event
);

endmodule
