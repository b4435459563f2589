// ============================================================================
// cghn_fen_synd.sv : syndrome arbiter and log FIFO
// ============================================================================

module cghn_fen_synd
  import cghn_pkg::*;
(
    input  logic      clk,
    input  logic      rst_n,
    input  logic      ing_fen_synd_valid,
    input  synd_t     ing_fen_synd,
    output logic      fen_ing_synd_ready,
    input  logic      trk_fen_synd_valid,
    input  synd_t     trk_fen_synd,
    output logic      fen_trk_synd_ready,
    input  logic      snp_fen_synd_valid,
    input  synd_t     snp_fen_synd,
    output logic      fen_snp_synd_ready,
    input  logic      mem_fen_synd_valid,
    input  synd_t     mem_fen_synd,
    output logic      fen_mem_synd_ready,
    input  cl_vec_t   fen_fence_start,
    input  cl_vec_t   snp_fen_timeout,
    input  cl_vec_t   snp_fen_credit_timeout,
    input  line_t     snp_fen_line          [N_CLUSTERS],
    input  cl_vec_t   trk_fen_timeout,
    input  line_t     trk_fen_line          [N_CLUSTERS],
    input  cl_vec_t   rsp_fen_timeout,
    input  cl_vec_t   rsp_fen_err_line_valid,
    input  line_t     rsp_fen_err_line      [N_CLUSTERS],
    input  cl_vec_t   fen_leave_grant,
    input  logic      reg_fen_synd_pop,
    output logic      fen_reg_synd_valid,
    output synd_t     fen_reg_synd,
    output logic      fen_reg_synd_overflow,
    output logic      fen_reg_synd_event,
    output synd_src_e fen_reg_synd_src,
    output logic      fen_reg_synd_drop
);

  // Slots: the four unit sources, then the fence entries of this unit
  localparam int unsigned SLOTS = 5;
  localparam int unsigned SLOT_W = $clog2(SLOTS);
  localparam int unsigned FENCE_SLOT = 4;
  localparam int unsigned COUNT_W = $clog2(SYND_FIFO_DEPTH + 1);
  localparam int unsigned CAUSE_W = 4;
  localparam logic [CAUSE_W-1:0] WAIT_CAUSES = 4'b0111;
  localparam logic [COUNT_W-1:0] ONE_ENTRY = COUNT_W'(1);

  logic    [  SLOTS-1:0] slot_valid_q;
  synd_t                 slot_q            [     SLOTS];
  logic    [  SLOTS-1:0] slot_in_valid;
  synd_t                 slot_in           [     SLOTS];
  logic    [  SLOTS-1:0] slot_ready;
  logic    [  SLOTS-1:0] grant;
  logic    [ SLOT_W-1:0] grant_index;
  logic                  take;
  synd_t                 entry;
  logic                  fifo_push_ready;
  logic                  fifo_pop;
  logic    [COUNT_W-1:0] fifo_count;
  cl_vec_t               fence_pending_q;
  logic    [CAUSE_W-1:0] fence_cause_q     [N_CLUSTERS];
  line_t                 fence_line_q      [N_CLUSTERS];
  cl_vec_t               timeout_pending_q;
  cl_vec_t               grant_open_q;
  cl_vec_t               log_pending;
  cl_vec_t               fence_pick;
  // The slot takes its valid from the pending flags
  /* verilator lint_off UNUSEDSIGNAL */
  (* unused *)logic                  fence_found;
  /* verilator lint_on UNUSEDSIGNAL */
  cl_t                   fence_cluster;
  logic    [CAUSE_W-1:0] fence_cause;
  logic    [CAUSE_W-1:0] log_cause;
  line_t                 fence_line;
  logic                  log_timeout;

  // ==========================================================================
  // Fence entries
  // ==========================================================================

  // Each fence is kept per cluster until logged, with the units that timed
  // out. A timeout of a write-data, CompAck or credit wait is logged first as
  // a timeout entry, because only the snoop engine logs its own timeouts. A
  // snoop that waits for a SNP credit is a downstream-credit wait.
  //
  // The waits of a tick arrive in the cycle after the tick, but a UD grant
  // fences in its own cycle. A fence for a grant therefore stays open for
  // one more cycle and takes the waits that arrive then, with their line.
  for (genvar c = 0; c < N_CLUSTERS; c++) begin : g_fence
    logic  [CAUSE_W-1:0] cause_now;
    logic                late_now;
    logic                credit_now;
    logic                snoop_now;
    logic                error_now;
    line_t               early_line;
    line_t               line_now;

    assign credit_now = rsp_fen_timeout[c] || snp_fen_credit_timeout[c];
    assign cause_now  = {fen_leave_grant[c], credit_now, trk_fen_timeout[c], snp_fen_timeout[c]};

    // Line of one wait that timed out, or of the UD grant. The tracker's line
    // serves the response unit's causes as well, except for an error response
    // of a refused request, whose line comes from the response unit's error
    // queue. The tracker's line arrives late, so it takes the last mux alone.
    assign snoop_now  = snp_fen_timeout[c] || snp_fen_credit_timeout[c];
    assign error_now  = rsp_fen_err_line_valid[c] && !trk_fen_timeout[c];
    assign early_line = snoop_now ? snp_fen_line[c] : rsp_fen_err_line[c];
    assign line_now   = (snoop_now || error_now) ? early_line : trk_fen_line[c];

    assign late_now = grant_open_q[c] && ((cause_now & WAIT_CAUSES) != '0);

    always_ff @(posedge clk) begin
      if (fen_fence_start[c] || late_now) begin
        fence_line_q[c] <= line_now;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        grant_open_q[c] <= 1'b0;
      end else begin
        grant_open_q[c] <= fen_fence_start[c] && fen_leave_grant[c];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        fence_pending_q[c]   <= 1'b0;
        timeout_pending_q[c] <= 1'b0;
        fence_cause_q[c]     <= '0;
      end else if (fen_fence_start[c]) begin
        fence_pending_q[c]   <= 1'b1;
        timeout_pending_q[c] <= credit_now || trk_fen_timeout[c];
        fence_cause_q[c]     <= cause_now;
      end else if (late_now) begin
        timeout_pending_q[c] <= timeout_pending_q[c] || credit_now || trk_fen_timeout[c];
        fence_cause_q[c]     <= fence_cause_q[c] | cause_now;
      end else if (fence_pick[c] && slot_ready[FENCE_SLOT]) begin
        if (log_timeout) begin
          timeout_pending_q[c] <= 1'b0;
        end else begin
          fence_pending_q[c] <= 1'b0;
        end
      end
    end
  end

  assign log_timeout = timeout_pending_q != '0;
  assign log_pending = (log_timeout ? timeout_pending_q : fence_pending_q) & ~grant_open_q;

  cghn_first_one #(
      .N(N_CLUSTERS)
  ) u_fence_pick (
      .first_vector(log_pending),
      .first_found (fence_found),
      .first_onehot(fence_pick),
      .first_index (fence_cluster)
  );

  // Cause of the picked cluster, selected by the one-hot pick so that no
  // index can pass the end of the array
  always_comb begin
    fence_cause = '0;
    fence_line  = '0;
    for (int c = 0; c < N_CLUSTERS; c++) begin
      if (fence_pick[c]) begin
        fence_cause = fence_cause | fence_cause_q[c];
        fence_line  = fence_line | fence_line_q[c];
      end
    end
  end

  // A timeout entry carries the wait bits alone
  assign log_cause = log_timeout ? (fence_cause & WAIT_CAUSES) : fence_cause;

  // ==========================================================================
  // Source slots
  // ==========================================================================

  // Each source lands in a slot first, so that no ready depends on a valid
  assign slot_in_valid = {
    log_pending != '0,
    mem_fen_synd_valid,
    snp_fen_synd_valid,
    trk_fen_synd_valid,
    ing_fen_synd_valid
  };

  assign slot_in[0] = ing_fen_synd;
  assign slot_in[1] = trk_fen_synd;
  assign slot_in[2] = snp_fen_synd;
  assign slot_in[3] = mem_fen_synd;
  assign slot_in[FENCE_SLOT] = '{
          src: log_timeout ? SYN_TIMEOUT : SYN_FENCE,
          err: ERR_NONE,
          cluster: 4'(fence_cluster),
          ident: 12'(log_cause),
          rsvd: '0,
          line: 32'(fence_line)
      };

  assign slot_ready = ~slot_valid_q | grant;

  for (genvar s = 0; s < SLOTS; s++) begin : g_slot
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        slot_valid_q[s] <= 1'b0;
      end else if (slot_ready[s]) begin
        slot_valid_q[s] <= slot_in_valid[s];
      end
    end

    always_ff @(posedge clk) begin
      if (slot_ready[s] && slot_in_valid[s]) begin
        slot_q[s] <= slot_in[s];
      end
    end
  end

  assign fen_ing_synd_ready = slot_ready[0];
  assign fen_trk_synd_ready = slot_ready[1];
  assign fen_snp_synd_ready = slot_ready[2];
  assign fen_mem_synd_ready = slot_ready[3];

  // ==========================================================================
  // Log
  // ==========================================================================

  cghn_rr_arb #(
      .N(SLOTS)
  ) u_arb (
      .clk          (clk),
      .rst_n        (rst_n),
      .arb_req      (slot_valid_q),
      .arb_advance  (1'b1),
      .arb_gnt      (grant),
      .arb_gnt_index(grant_index)
  );

  assign take = slot_valid_q != '0;
  assign entry = (32'(grant_index) < SLOTS) ? slot_q[grant_index] : '0;

  // An entry that finds the log full is counted and lost
  assign fifo_pop = reg_fen_synd_pop && fen_reg_synd_valid;

  cghn_fifo #(
      .DEPTH(SYND_FIFO_DEPTH),
      .WIDTH($bits(synd_t))
  ) u_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(take),
      .push_ready(fifo_push_ready),
      .push_data (entry),
      .pop_valid (fen_reg_synd_valid),
      .pop_ready (fifo_pop),
      .pop_data  (fen_reg_synd),
      .count     (fifo_count)
  );

  // The overflow flag holds until software has drained the log
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fen_reg_synd_overflow <= 1'b0;
    end else if (take && !fifo_push_ready) begin
      fen_reg_synd_overflow <= 1'b1;
    end else if (fifo_pop && (fifo_count == ONE_ENTRY) && !take) begin
      fen_reg_synd_overflow <= 1'b0;
    end
  end

  assign fen_reg_synd_event = take;
  assign fen_reg_synd_src   = entry.src;
  assign fen_reg_synd_drop  = take && !fifo_push_ready;

endmodule
