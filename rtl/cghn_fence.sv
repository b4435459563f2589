// ============================================================================
// cghn_fence.sv : coherency handshake, fencing and syndrome log
// ============================================================================

module cghn_fence
  import cghn_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  cl_vec_t                      cl_hn_coh_req,
    output cl_vec_t                      hn_cl_coh_ack,
    input  logic                         sf_all_init_done,
    output cl_vec_t                      fen_all_active,
    output cl_vec_t                      fen_all_ack_next,
    output cl_vec_t                      fen_all_join,
    output cl_vec_t                      fen_all_fenced,
    output logic                         fen_all_tick,
    input  logic        [ TIMEOUT_W-1:0] reg_all_timeout,
    input  cl_vec_t                      snp_fen_timeout,
    input  cl_vec_t                      snp_fen_credit_timeout,
    input  line_t                        snp_fen_line           [N_CLUSTERS],
    input  cl_vec_t                      trk_fen_timeout,
    input  line_t                        trk_fen_line           [N_CLUSTERS],
    input  cl_vec_t                      rsp_fen_timeout,
    input  cl_vec_t                      rsp_fen_err_line_valid,
    input  line_t                        rsp_fen_err_line       [N_CLUSTERS],
    input  cl_vec_t                      rsp_fen_unique_dirty,
    input  cl_vec_t                      trk_fen_busy,
    input  cl_vec_t                      trk_fen_own_busy,
    input  cl_vec_t                      ing_fen_req_pending,
    input  cl_vec_t                      ing_fen_err_pending,
    input  cl_vec_t                      rsp_fen_err_pending,
    output logic                         fen_trk_walk_valid,
    output fence_walk_t                  fen_trk_walk,
    input  logic                         trk_fen_walk_ready,
    input  logic                         sf_fen_walk_ack,
    input  logic                         reg_fen_unfence_valid,
    input  cl_t                          reg_fen_unfence_cluster,
    input  logic                         ing_fen_synd_valid,
    input  synd_t                        ing_fen_synd,
    output logic                         fen_ing_synd_ready,
    input  logic                         trk_fen_synd_valid,
    input  synd_t                        trk_fen_synd,
    output logic                         fen_trk_synd_ready,
    input  logic                         snp_fen_synd_valid,
    input  synd_t                        snp_fen_synd,
    output logic                         fen_snp_synd_ready,
    input  logic                         mem_fen_synd_valid,
    input  synd_t                        mem_fen_synd,
    output logic                         fen_mem_synd_ready,
    input  logic                         reg_fen_synd_pop,
    output logic                         fen_reg_synd_valid,
    output synd_t                        fen_reg_synd,
    output logic                         fen_reg_synd_overflow,
    output logic                         fen_reg_synd_event,
    output synd_src_e                    fen_reg_synd_src,
    output logic                         fen_reg_synd_drop,
    output logic                         fen_reg_fence_event,
    output logic        [CL_COUNT_W-1:0] fen_reg_fence_count,
    output coh_state_e                   fen_reg_coh_state      [N_CLUSTERS],
    output logic                         fen_reg_walk_busy
);

  cl_vec_t timeout;
  cl_vec_t walk_done;
  cl_vec_t leave_start;
  cl_vec_t fence_start;
  cl_vec_t leaving;
  cl_vec_t leave_grant;

  // A UD grant that reaches a cluster after its coh_req fell cannot be
  // written back, so the cluster is fenced and the fence poisons the line.
  assign leave_grant = rsp_fen_unique_dirty & leaving;
  assign timeout     = snp_fen_timeout | snp_fen_credit_timeout | trk_fen_timeout
                     | rsp_fen_timeout | leave_grant;

  // ==========================================================================
  // Cluster handshakes
  // ==========================================================================

  for (genvar c = 0; c < N_CLUSTERS; c++) begin : g_cluster
    logic resp_owed;

    // A request still in the ingress or an error response still queued
    assign resp_owed = ing_fen_req_pending[c] || ing_fen_err_pending[c] || rsp_fen_err_pending[c];

    cghn_fen_coh u_coh (
        .clk             (clk),
        .rst_n           (rst_n),
        .cl_hn_coh_req   (cl_hn_coh_req[c]),
        .sf_all_init_done(sf_all_init_done),
        .fen_timeout     (timeout[c]),
        .trk_fen_busy    (trk_fen_busy[c]),
        .fen_own_busy    (trk_fen_own_busy[c] || ing_fen_req_pending[c]),
        .fen_resp_owed   (resp_owed),
        .fen_walk_done   (walk_done[c]),
        .reg_fen_unfence (reg_fen_unfence_valid && (reg_fen_unfence_cluster == cl_t'(c))),
        .fen_state_q     (fen_reg_coh_state[c]),
        .fen_fenced_q    (fen_all_fenced[c]),
        .hn_cl_coh_ack   (hn_cl_coh_ack[c]),
        .fen_ack_next    (fen_all_ack_next[c]),
        .fen_all_join    (fen_all_join[c]),
        .fen_leave_start (leave_start[c]),
        .fen_leaving     (leaving[c]),
        .fen_fence_start (fence_start[c])
    );
  end

  assign fen_all_active      = hn_cl_coh_ack;
  assign fen_reg_fence_event = fence_start != '0;

  // Clusters fenced in this cycle, for the fence counter
  always_comb begin
    fen_reg_fence_count = '0;
    for (int c = 0; c < N_CLUSTERS; c++) begin
      fen_reg_fence_count = fen_reg_fence_count + CL_COUNT_W'(fence_start[c]);
    end
  end

  // ==========================================================================
  // Walks
  // ==========================================================================

  cghn_fen_walk u_walk (
      .clk               (clk),
      .rst_n             (rst_n),
      .fen_leave_start   (leave_start),
      .fen_fence_start   (fence_start),
      .fen_walk_done     (walk_done),
      .fen_walk_busy     (fen_reg_walk_busy),
      .fen_trk_walk_valid(fen_trk_walk_valid),
      .fen_trk_walk      (fen_trk_walk),
      .trk_fen_walk_ready(trk_fen_walk_ready),
      .sf_fen_walk_ack   (sf_fen_walk_ack)
  );

  // ==========================================================================
  // Timeout tick
  // ==========================================================================

  cghn_fen_tick u_tick (
      .clk            (clk),
      .rst_n          (rst_n),
      .reg_all_timeout(reg_all_timeout),
      .fen_all_tick   (fen_all_tick)
  );

  // ==========================================================================
  // Syndrome log
  // ==========================================================================

  cghn_fen_synd u_synd (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .ing_fen_synd_valid    (ing_fen_synd_valid),
      .ing_fen_synd          (ing_fen_synd),
      .fen_ing_synd_ready    (fen_ing_synd_ready),
      .trk_fen_synd_valid    (trk_fen_synd_valid),
      .trk_fen_synd          (trk_fen_synd),
      .fen_trk_synd_ready    (fen_trk_synd_ready),
      .snp_fen_synd_valid    (snp_fen_synd_valid),
      .snp_fen_synd          (snp_fen_synd),
      .fen_snp_synd_ready    (fen_snp_synd_ready),
      .mem_fen_synd_valid    (mem_fen_synd_valid),
      .mem_fen_synd          (mem_fen_synd),
      .fen_mem_synd_ready    (fen_mem_synd_ready),
      .fen_fence_start       (fence_start),
      .snp_fen_timeout       (snp_fen_timeout),
      .snp_fen_credit_timeout(snp_fen_credit_timeout),
      .snp_fen_line          (snp_fen_line),
      .trk_fen_timeout       (trk_fen_timeout),
      .trk_fen_line          (trk_fen_line),
      .rsp_fen_timeout       (rsp_fen_timeout),
      .rsp_fen_err_line_valid(rsp_fen_err_line_valid),
      .rsp_fen_err_line      (rsp_fen_err_line),
      .fen_leave_grant       (leave_grant),
      .reg_fen_synd_pop      (reg_fen_synd_pop),
      .fen_reg_synd_valid    (fen_reg_synd_valid),
      .fen_reg_synd          (fen_reg_synd),
      .fen_reg_synd_overflow (fen_reg_synd_overflow),
      .fen_reg_synd_event    (fen_reg_synd_event),
      .fen_reg_synd_src      (fen_reg_synd_src),
      .fen_reg_synd_drop     (fen_reg_synd_drop)
  );

endmodule
