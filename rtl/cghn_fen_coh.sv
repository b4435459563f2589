// ============================================================================
// cghn_fen_coh.sv : coherency handshake and fence state of one cluster
// ============================================================================

module cghn_fen_coh
  import cghn_pkg::*;
(
    input  logic       clk,
    input  logic       rst_n,
    input  logic       cl_hn_coh_req,
    input  logic       sf_all_init_done,
    input  logic       fen_timeout,
    input  logic       trk_fen_busy,
    input  logic       fen_own_busy,
    input  logic       fen_resp_owed,
    input  logic       fen_walk_done,
    input  logic       reg_fen_unfence,
    output coh_state_e fen_state_q,
    output logic       fen_fenced_q,
    output logic       hn_cl_coh_ack,
    output logic       fen_ack_next,
    output logic       fen_all_join,
    output logic       fen_leave_start,
    output logic       fen_leaving,
    output logic       fen_fence_start
);

  localparam int IDLE_MIN = REQ_CREDITS + 1;
  localparam int IDLE_W = $clog2(IDLE_MIN + 1);

  coh_state_e              state_d;
  logic                    seen_low_q;
  logic                    leave_walk_q;
  logic                    unfence_ok;
  logic       [IDLE_W-1:0] idle_cycles_q;
  logic                    idle_long;

  // ==========================================================================
  // State
  // ==========================================================================

  // Unfencing needs the cluster to have been reset, seen as coh_req low
  assign unfence_ok = reg_fen_unfence && fen_walk_done && !trk_fen_busy && seen_low_q;

  always_comb begin
    state_d = fen_state_q;
    case (fen_state_q)
      COH_RESET_FENCED: begin
        if (!cl_hn_coh_req) begin
          state_d = COH_IDLE;
        end
      end
      COH_IDLE: begin
        if (cl_hn_coh_req && sf_all_init_done && idle_long) begin
          state_d = COH_JOINED;
        end
      end
      COH_JOINED: begin
        if (fen_timeout) begin
          state_d = COH_FENCED;
        end else if (!cl_hn_coh_req) begin
          state_d = COH_LEAVING;
        end
      end
      // The error queues drop their entries once coh_ack is low, so a leave
      // also waits until every refused request has had its error response.
      COH_LEAVING: begin
        if (fen_timeout) begin
          state_d = COH_FENCED;
        end else if (leave_walk_q && fen_walk_done && !trk_fen_busy && !fen_resp_owed) begin
          state_d = COH_IDLE;
        end
      end
      COH_FENCED: begin
        if (unfence_ok) begin
          state_d = COH_IDLE;
        end
      end
      default: begin
        state_d = COH_RESET_FENCED;
      end
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fen_state_q <= COH_RESET_FENCED;
    end else begin
      fen_state_q <= state_d;
    end
  end

  // The fenced flag has a flop of its own, because it fans out to every
  // tracker and snoop entry at the start of the tracker's longest path.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fen_fenced_q <= 1'b1;
    end else begin
      fen_fenced_q <= (state_d == COH_FENCED) || (state_d == COH_RESET_FENCED);
    end
  end

  // A rejoin waits until the ingress has drained the request FIFO of the
  // old session, which it does one entry a cycle while inactive.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_cycles_q <= '0;
    end else if (fen_state_q != COH_IDLE) begin
      idle_cycles_q <= '0;
    end else if (!idle_long) begin
      idle_cycles_q <= idle_cycles_q + 1'b1;
    end
  end

  assign idle_long = idle_cycles_q == IDLE_W'(IDLE_MIN);

  // The leave walk starts once the cluster's own requests have ended. A
  // write-back that waits in the ingress or for a tracker entry keeps its
  // ownership, so its dirty data is written and not taken for a non-owner's.
  assign fen_leave_start = (fen_state_q == COH_LEAVING) && (state_d == COH_LEAVING)
                        && !leave_walk_q && !fen_own_busy;
  assign fen_fence_start = (fen_state_q != COH_FENCED) && (state_d == COH_FENCED);

  // coh_req has fallen while coh_ack is still high
  assign fen_leaving = (fen_state_q == COH_LEAVING)
                    || ((fen_state_q == COH_JOINED) && !cl_hn_coh_req);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      leave_walk_q <= 1'b0;
    end else if (fen_state_q != COH_LEAVING) begin
      leave_walk_q <= 1'b0;
    end else if (fen_leave_start) begin
      leave_walk_q <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_low_q <= 1'b0;
    end else if (fen_fence_start) begin
      seen_low_q <= 1'b0;
    end else if ((fen_state_q == COH_FENCED) && !cl_hn_coh_req) begin
      seen_low_q <= 1'b1;
    end
  end

  // ==========================================================================
  // Handshake outputs
  // ==========================================================================

  // The output ports stop on the next value, so that no flit leaves in the
  // cycle in which coh_ack falls.
  assign fen_ack_next = (state_d == COH_JOINED) || (state_d == COH_LEAVING);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hn_cl_coh_ack <= 1'b0;
      fen_all_join  <= 1'b0;
    end else begin
      hn_cl_coh_ack <= fen_ack_next;
      fen_all_join  <= (fen_state_q == COH_IDLE) && (state_d == COH_JOINED);
    end
  end

endmodule
