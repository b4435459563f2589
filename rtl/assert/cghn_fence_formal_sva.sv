// ============================================================================
// cghn_fence_formal_sva.sv : fence control properties
// ============================================================================

// The disable iff in these checkers samples the asynchronous reset.
/* verilator lint_off SYNCASYNCNET */

module cghn_fence_formal_sva
  import cghn_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input logic       sf_all_init_done,
    input cl_vec_t    hn_cl_coh_ack,
    input cl_vec_t    fen_all_join,
    input cl_vec_t    fen_all_fenced,
    input coh_state_e fen_reg_coh_state      [N_CLUSTERS],
    input cl_vec_t    ing_fen_req_pending,
    input cl_vec_t    ing_fen_err_pending,
    input cl_vec_t    rsp_fen_err_pending,
    input cl_vec_t    cl_hn_coh_req,
    input cl_vec_t    rsp_fen_unique_dirty,
    input logic       reg_fen_unfence_valid,
    input cl_t        reg_fen_unfence_cluster
);

  logic    init_seen_q;
  cl_vec_t fenced_q;
  cl_vec_t ack_q;
  cl_vec_t owed_q;
  cl_vec_t leaving_q;
  cl_vec_t leave_end;
  cl_vec_t leave_grant_q;
  cl_vec_t fenced_now;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_seen_q <= 1'b0;
      ack_q       <= '0;
    end else begin
      init_seen_q <= init_seen_q || sf_all_init_done;
      ack_q       <= hn_cl_coh_ack;
    end
  end

  // A leave ends with no request in the ingress and no error response
  // queued, and a UD grant after coh_req fell fences the cluster
  for (genvar c = 0; c < N_CLUSTERS; c++) begin : g_leave
    logic owed;
    logic leave_grant;

    assign owed = ing_fen_req_pending[c] || ing_fen_err_pending[c] || rsp_fen_err_pending[c];
    assign leave_grant = rsp_fen_unique_dirty[c] && ((fen_reg_coh_state[c] == COH_LEAVING)
        || ((fen_reg_coh_state[c] == COH_JOINED) && !cl_hn_coh_req[c]));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        owed_q[c]        <= 1'b0;
        leaving_q[c]     <= 1'b0;
        leave_grant_q[c] <= 1'b0;
      end else begin
        owed_q[c]        <= owed;
        leaving_q[c]     <= fen_reg_coh_state[c] == COH_LEAVING;
        leave_grant_q[c] <= leave_grant;
      end
    end

    assign leave_end[c]  = leaving_q[c] && (fen_reg_coh_state[c] == COH_IDLE);
    assign fenced_now[c] = fen_reg_coh_state[c] == COH_FENCED;
  end

  for (genvar c = 0; c < N_CLUSTERS; c++) begin : g_fenced
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        fenced_q[c] <= 1'b0;
      end else if (reg_fen_unfence_valid && (reg_fen_unfence_cluster == cl_t'(c))) begin
        fenced_q[c] <= 1'b0;
      end else if (fen_reg_coh_state[c] == COH_FENCED) begin
        fenced_q[c] <= 1'b1;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) (hn_cl_coh_ack != '0) |-> init_seen_q)
  else $error("cghn_fence: coh_ack before init done");

  assert property (@(posedge clk) disable iff (!rst_n) (hn_cl_coh_ack & fenced_q) == '0)
  else $error("cghn_fence: coh_ack to a fenced cluster");

  assert property (@(posedge clk) disable iff (!rst_n) (hn_cl_coh_ack & fen_all_fenced) == '0)
  else $error("cghn_fence: coh_ack while fenced");

  assert property (@(posedge clk) disable iff (!rst_n) fen_all_join == (hn_cl_coh_ack & ~ack_q))
  else $error("cghn_fence: join pulse not at the rise of coh_ack");

  assert property (@(posedge clk) disable iff (!rst_n) (leave_end & owed_q) == '0)
  else $error("cghn_fence: leave ended with a response owed");

  assert property (@(posedge clk) disable iff (!rst_n) (leave_grant_q & ~fenced_now) == '0)
  else $error("cghn_fence: UD grant after coh_req fell without a fence");

endmodule

/* verilator lint_on SYNCASYNCNET */
