// ============================================================================
// cghn_mem_flush.sv : flush waits on outstanding writes to a line
// ============================================================================

module cghn_mem_flush
  import cghn_pkg::*;
(
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 trk_mem_flush_valid,
    input  mem_req_t                             trk_mem_flush,
    output logic                                 mem_trk_flush_ready,
    input  logic            [WR_TABLE_DEPTH-1:0] table_valid,
    input  line_t                                table_line              [WR_TABLE_DEPTH],
    input  logic            [WR_TABLE_DEPTH-1:0] table_free,
    input  logic                                 b_free_error,
    output logic                                 mem_trk_flush_done_valid,
    output mem_flush_done_t                      mem_trk_flush_done
);

  localparam int FLUSH_DEPTH = WR_TABLE_DEPTH;
  localparam int FLUSH_W = $clog2(FLUSH_DEPTH);

  typedef logic [WR_TABLE_DEPTH-1:0] wr_vec_t;
  typedef logic [FLUSH_DEPTH-1:0] flush_vec_t;
  typedef logic [FLUSH_W-1:0] flush_id_t;

  flush_vec_t      valid_q;
  wr_vec_t         wait_q       [FLUSH_DEPTH];
  logic            error_q      [FLUSH_DEPTH];
  trk_t            trk_q        [FLUSH_DEPTH];
  flush_vec_t      free_vec;
  // Only the one-hot pick is needed
  /* verilator lint_off UNUSEDSIGNAL */
  (* unused *)flush_id_t       alloc_id;
  /* verilator lint_on UNUSEDSIGNAL */
  flush_vec_t      alloc_vec;
  logic            alloc_fire;
  wr_vec_t         alloc_match;
  logic            alloc_error;
  flush_vec_t      done_req;
  flush_vec_t      done_pick;
  flush_id_t       done_pick_id;
  logic            done_fire;
  logic            done_valid_q;
  mem_flush_done_t done_q;

  // ==========================================================================
  // Allocation
  // ==========================================================================

  // Lowest free slot
  cghn_first_one #(
      .N(FLUSH_DEPTH)
  ) u_free (
      .first_vector(~valid_q),
      .first_found (mem_trk_flush_ready),
      .first_onehot(free_vec),
      .first_index (alloc_id)
  );

  assign alloc_fire = trk_mem_flush_valid && mem_trk_flush_ready;
  assign alloc_vec  = alloc_fire ? free_vec : '0;

  cghn_mem_match u_alloc_match (
      .match_line (trk_mem_flush.line),
      .table_valid(table_valid),
      .table_line (table_line),
      .match_hit  (alloc_match)
  );

  // A write answered in this cycle no longer needs waiting on, but its error
  // still counts.
  assign alloc_error = ((alloc_match & table_free) != '0) && b_free_error;

  // ==========================================================================
  // Slots
  // ==========================================================================

  for (genvar i = 0; i < FLUSH_DEPTH; i++) begin : g_slot
    assign done_req[i] = valid_q[i] && (wait_q[i] == '0);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wait_q[i]  <= '0;
        error_q[i] <= 1'b0;
      end else if (alloc_vec[i]) begin
        wait_q[i]  <= alloc_match & ~table_free;
        error_q[i] <= alloc_error;
      end else if (table_free != '0) begin
        wait_q[i]  <= wait_q[i] & ~table_free;
        error_q[i] <= error_q[i] || (((wait_q[i] & table_free) != '0) && b_free_error);
      end
    end

    always_ff @(posedge clk) begin
      if (alloc_vec[i]) begin
        trk_q[i] <= trk_mem_flush.trk_idx;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else if (alloc_fire || done_fire) begin
      valid_q <= (valid_q & ~(done_fire ? done_pick : '0)) | alloc_vec;
    end
  end

  // ==========================================================================
  // Completion
  // ==========================================================================

  cghn_rr_arb #(
      .N(FLUSH_DEPTH)
  ) u_done_arb (
      .clk          (clk),
      .rst_n        (rst_n),
      .arb_req      (done_req),
      .arb_advance  (done_fire),
      .arb_gnt      (done_pick),
      .arb_gnt_index(done_pick_id)
  );

  assign done_fire = done_req != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_valid_q <= 1'b0;
    end else begin
      done_valid_q <= done_fire;
    end
  end

  always_ff @(posedge clk) begin
    if (done_fire) begin
      done_q.trk_idx <= trk_q[done_pick_id];
      done_q.error   <= error_q[done_pick_id];
    end
  end

  assign mem_trk_flush_done_valid = done_valid_q;
  assign mem_trk_flush_done       = done_q;

endmodule
