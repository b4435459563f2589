// ============================================================================
// cghn_fen_walk.sv : leave and fence walks over every set
// ============================================================================

module cghn_fen_walk
  import cghn_pkg::*;
(
    input  logic        clk,
    input  logic        rst_n,
    input  cl_vec_t     fen_leave_start,
    input  cl_vec_t     fen_fence_start,
    output cl_vec_t     fen_walk_done,
    output logic        fen_walk_busy,
    output logic        fen_trk_walk_valid,
    output fence_walk_t fen_trk_walk,
    input  logic        trk_fen_walk_ready,
    input  logic        sf_fen_walk_ack
);

  localparam int unsigned COUNT_W = SET_W + 1;
  localparam logic [COUNT_W-1:0] LAST_SET = COUNT_W'(SF_SETS - 1);

  cl_vec_t               leave_pending_q;
  cl_vec_t               fence_pending_q;
  logic                  running_q;
  cl_vec_t               mask_q;
  logic                  poison_q;
  logic    [COUNT_W-1:0] issue_q;
  logic    [COUNT_W-1:0] ack_q;
  logic                  start;
  logic                  start_fence;
  logic                  issue;
  logic                  finish;

  // ==========================================================================
  // Pending walks
  // ==========================================================================

  // A fence supersedes a pending leave of the same cluster. Fence walks go
  // first, and one walk takes every cluster pending for its kind.
  assign start = !running_q && ((fence_pending_q | leave_pending_q) != '0);
  assign start_fence = fence_pending_q != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fence_pending_q <= '0;
      leave_pending_q <= '0;
    end else begin
      fence_pending_q <= (fence_pending_q & ~((start && start_fence) ? fence_pending_q : '0))
                       | fen_fence_start;
      leave_pending_q <= (leave_pending_q & ~((start && !start_fence) ? leave_pending_q : '0)
                          & ~fen_fence_start) | fen_leave_start;
    end
  end

  // ==========================================================================
  // Running walk
  // ==========================================================================

  assign issue  = fen_trk_walk_valid && trk_fen_walk_ready;
  assign finish = running_q && sf_fen_walk_ack && (ack_q == LAST_SET);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q <= 1'b0;
      mask_q    <= '0;
      poison_q  <= 1'b0;
      issue_q   <= '0;
      ack_q     <= '0;
    end else if (start) begin
      running_q <= 1'b1;
      mask_q    <= start_fence ? fence_pending_q : leave_pending_q;
      poison_q  <= start_fence;
      issue_q   <= '0;
      ack_q     <= '0;
    end else begin
      if (finish) begin
        running_q <= 1'b0;
      end
      if (issue) begin
        issue_q <= issue_q + 1'b1;
      end
      if (sf_fen_walk_ack) begin
        ack_q <= ack_q + 1'b1;
      end
    end
  end

  assign fen_trk_walk_valid = running_q && !issue_q[SET_W];
  assign fen_trk_walk = '{set: issue_q[SET_W-1:0], fence_mask: mask_q, poison: poison_q};

  assign fen_walk_done = ~(fence_pending_q | leave_pending_q | (running_q ? mask_q : '0));
  assign fen_walk_busy = running_q || ((fence_pending_q | leave_pending_q) != '0);

endmodule
