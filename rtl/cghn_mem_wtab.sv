// ============================================================================
// cghn_mem_wtab.sv : outstanding-write table with same-line order
// ============================================================================

module cghn_mem_wtab
  import cghn_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         trk_mem_wr_valid,
    input  mem_wr_t                      trk_mem_wr,
    output logic                         mem_trk_wr_ready,
    input  logic                         aw_take_valid,
    input  logic    [       WR_ID_W-1:0] aw_take_id,
    input  logic                         b_free_valid,
    input  logic    [       WR_ID_W-1:0] b_free_id,
    output logic    [WR_TABLE_DEPTH-1:0] table_valid,
    output line_t                        table_line       [WR_TABLE_DEPTH],
    output trk_t                         table_trk        [WR_TABLE_DEPTH],
    output cl_t                          table_cluster    [WR_TABLE_DEPTH],
    output logic    [WR_TABLE_DEPTH-1:0] table_free,
    output logic    [WR_TABLE_DEPTH-1:0] table_aw_eligible
);

  typedef logic [WR_TABLE_DEPTH-1:0] wr_vec_t;
  typedef logic [WR_ID_W-1:0] wr_id_t;

  wr_vec_t valid_q;
  wr_vec_t sent_q;
  wr_vec_t wait_q      [WR_TABLE_DEPTH];
  line_t   line_q      [WR_TABLE_DEPTH];
  trk_t    trk_q       [WR_TABLE_DEPTH];
  cl_t     cluster_q   [WR_TABLE_DEPTH];
  wr_vec_t free_vec;
  // Only the one-hot pick is needed
  /* verilator lint_off UNUSEDSIGNAL */
  (* unused *)wr_id_t  alloc_id;
  /* verilator lint_on UNUSEDSIGNAL */
  wr_vec_t alloc_vec;
  wr_vec_t alloc_match;
  wr_vec_t alloc_wait;
  wr_vec_t take_vec;
  logic    alloc_fire;

  // ==========================================================================
  // Allocation
  // ==========================================================================

  // Lowest free entry
  cghn_first_one #(
      .N(WR_TABLE_DEPTH)
  ) u_free (
      .first_vector(~valid_q),
      .first_found (mem_trk_wr_ready),
      .first_onehot(free_vec),
      .first_index (alloc_id)
  );

  assign alloc_fire = trk_mem_wr_valid && mem_trk_wr_ready;
  assign alloc_vec  = alloc_fire ? free_vec : '0;
  assign table_free = b_free_valid ? wr_vec_t'(1) << b_free_id : '0;
  assign take_vec   = aw_take_valid ? wr_vec_t'(1) << aw_take_id : '0;

  // A new write waits for every older write to its line. An older write
  // whose response arrives in this cycle is already done.
  cghn_mem_match u_alloc_match (
      .match_line (trk_mem_wr.line),
      .table_valid(valid_q),
      .table_line (line_q),
      .match_hit  (alloc_match)
  );

  assign alloc_wait = alloc_match & ~table_free;

  // ==========================================================================
  // Entries
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else if (alloc_fire || b_free_valid) begin
      valid_q <= (valid_q | alloc_vec) & ~table_free;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sent_q <= '0;
    end else if (alloc_fire || aw_take_valid) begin
      sent_q <= (sent_q & ~alloc_vec) | take_vec;
    end
  end

  for (genvar i = 0; i < WR_TABLE_DEPTH; i++) begin : g_entry
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wait_q[i] <= '0;
      end else if (alloc_vec[i]) begin
        wait_q[i] <= alloc_wait;
      end else if (b_free_valid) begin
        wait_q[i] <= wait_q[i] & ~table_free;
      end
    end

    always_ff @(posedge clk) begin
      if (alloc_vec[i]) begin
        line_q[i]    <= trk_mem_wr.line;
        trk_q[i]     <= trk_mem_wr.trk_idx;
        cluster_q[i] <= trk_mem_wr.cluster;
      end
    end

    assign table_aw_eligible[i] = valid_q[i] && !sent_q[i] && (wait_q[i] == '0);
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  assign table_valid = valid_q;
  assign table_line = line_q;
  assign table_trk = trk_q;
  assign table_cluster = cluster_q;

endmodule
