// ============================================================================
// cghn_ing_err.sv : per-cluster error response queues
// ============================================================================

module cghn_ing_err
  import cghn_pkg::*;
#(
    parameter int unsigned DEPTH = 2
) (
    input  logic     clk,
    input  logic     rst_n,
    input  cl_vec_t  fen_all_active,
    input  cl_vec_t  ing_err_valid_s1,
    input  ing_err_t ing_err_s1       [N_CLUSTERS],
    output cl_vec_t  ing_err_full,
    output cl_vec_t  ing_err_pending,
    output cl_vec_t  ing_err_lost_s1,
    output logic     ing_rsp_err_valid,
    output ing_err_t ing_rsp_err,
    input  cl_vec_t  rsp_ing_err_ready
);

  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  cl_vec_t                push_ready;
  cl_vec_t                pop_valid;
  cl_vec_t                pop;
  ing_err_t               head        [N_CLUSTERS];
  cl_vec_t                request;
  cl_vec_t                grant;
  cl_t                    grant_index;
  // Occupancy is not needed here
  /* verilator lint_off UNUSEDSIGNAL */
  (* unused *)logic     [COUNT_W-1:0] count       [N_CLUSTERS];
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // Queues
  // ==========================================================================

  for (genvar c = 0; c < N_CLUSTERS; c++) begin : g_cluster
    cghn_fifo #(
        .DEPTH(DEPTH),
        .WIDTH($bits(ing_err_t))
    ) u_fifo (
        .clk       (clk),
        .rst_n     (rst_n),
        .push_valid(ing_err_valid_s1[c]),
        .push_ready(push_ready[c]),
        .push_data (ing_err_s1[c]),
        .pop_valid (pop_valid[c]),
        .pop_ready (pop[c]),
        .pop_data  (head[c]),
        .count     (count[c])
    );
  end

  // A cluster out of coherency gets no response, so its queue is emptied
  assign pop             = grant | (pop_valid & ~fen_all_active);
  assign ing_err_full    = ~push_ready;
  assign ing_err_pending = pop_valid;
  assign ing_err_lost_s1 = ing_err_valid_s1 & ~push_ready;

  // ==========================================================================
  // Output
  // ==========================================================================

  // Only a cluster whose response queue has room competes, so that one
  // cluster without downstream credits never holds the others.
  assign request         = pop_valid & rsp_ing_err_ready & fen_all_active;

  cghn_rr_arb #(
      .N(N_CLUSTERS)
  ) u_arb (
      .clk          (clk),
      .rst_n        (rst_n),
      .arb_req      (request),
      .arb_advance  (1'b1),
      .arb_gnt      (grant),
      .arb_gnt_index(grant_index)
  );

  assign ing_rsp_err_valid = request != '0;
  assign ing_rsp_err       = (32'(grant_index) < N_CLUSTERS) ? head[grant_index] : '0;

endmodule
