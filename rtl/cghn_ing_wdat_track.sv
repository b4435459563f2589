// ============================================================================
// cghn_ing_wdat_track.sv : line completion of written data beats
// ============================================================================

module cghn_ing_wdat_track
  import cghn_pkg::*;
(
    input  logic        clk,
    input  logic        rst_n,
    input  cl_vec_t     ing_wr_fire,
    input  dbuf_wr_t    ing_dbuf_wr              [N_CLUSTERS],
    input  wdat_state_e ing_dbuf_wr_state        [N_CLUSTERS],
    input  trk_vec_t    trk_ing_wdat_expect_valid,
    output cl_vec_t     ing_trk_wdat_valid,
    output wdat_msg_t   ing_trk_wdat             [N_CLUSTERS]
);

  logic        [    BEATS-1:0] seen_q          [ TRK_DEPTH];
  logic        [    BEATS-1:0] seen_d          [ TRK_DEPTH];
  wdat_state_e                 last_state_q    [ TRK_DEPTH];
  logic        [TRK_DEPTH-1:0] last_state_load;
  wdat_state_e                 last_state_d    [ TRK_DEPTH];
  cl_vec_t                     complete;
  wdat_msg_t                   message         [N_CLUSTERS];

  // ==========================================================================
  // Completion
  // ==========================================================================

  // Beats of one line may come in either order and interleaved with other
  // lines, so each buffer line keeps which beats have been written.
  for (genvar c = 0; c < N_CLUSTERS; c++) begin : g_cluster
    trk_t  index;
    beat_t beat;

    assign index = ing_dbuf_wr[c].trk_idx;
    assign beat = ing_dbuf_wr[c].beat;
    assign complete[c] = ing_wr_fire[c] && seen_q[index][~beat];
    assign message[c] = '{
            trk_idx: index,
            state: (beat == 1'b1) ? ing_dbuf_wr_state[c] : last_state_q[index]
        };
  end

  // Each line reads completion from its own flags, so that its next state
  // does not wait for the mux over every line that complete takes.
  always_comb begin
    for (int i = 0; i < TRK_DEPTH; i++) begin
      seen_d[i] = seen_q[i];
      last_state_load[i] = 1'b0;
      last_state_d[i] = last_state_q[i];
      for (int c = 0; c < N_CLUSTERS; c++) begin
        if (ing_wr_fire[c] && (ing_dbuf_wr[c].trk_idx == trk_t'(i))) begin
          if (seen_q[i][~ing_dbuf_wr[c].beat]) begin
            seen_d[i] = '0;
          end else begin
            seen_d[i][ing_dbuf_wr[c].beat] = 1'b1;
          end
          if (ing_dbuf_wr[c].beat == 1'b1) begin
            last_state_load[i] = 1'b1;
            last_state_d[i] = ing_dbuf_wr_state[c];
          end
        end
      end
      if (!trk_ing_wdat_expect_valid[i]) begin
        seen_d[i] = '0;
      end
    end
  end

  for (genvar i = 0; i < TRK_DEPTH; i++) begin : g_line
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        seen_q[i] <= '0;
      end else begin
        seen_q[i] <= seen_d[i];
      end
    end

    always_ff @(posedge clk) begin
      if (last_state_load[i]) begin
        last_state_q[i] <= last_state_d[i];
      end
    end
  end

  // ==========================================================================
  // Arrival message
  // ==========================================================================

  // The message leaves a cycle after the last write so that the line is in
  // the buffer before the tracker can read it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_trk_wdat_valid <= '0;
    end else begin
      ing_trk_wdat_valid <= complete;
    end
  end

  for (genvar c = 0; c < N_CLUSTERS; c++) begin : g_message
    always_ff @(posedge clk) begin
      if (complete[c]) begin
        ing_trk_wdat[c] <= message[c];
      end
    end
  end

endmodule
