// ============================================================================
// cghn_slc_mem_shadow_read.svh : memory port read shadow per tracker entry
// ============================================================================

// Included after cghn_slc_mem_shadow_owt.svh, whose handshakes, results
// and table it reads.

  owt_vec_t res_read_older;
  trk_vec_t read_pending_q;
  trk_vec_t read_sent_q;
  trk_vec_t read_beat_q;
  owt_vec_t read_older_q   [TRK_DEPTH];

  for (genvar i = 0; i < OWT_DEPTH; i++) begin : g_read_older
    assign res_read_older[i] = owt_live_q[i] && (owt_line_q[i] == res_read_line);
  end

  // ==========================================================================
  // Reads per tracker entry
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_pending_q <= '0;
      read_sent_q    <= '0;
      read_beat_q    <= '0;
    end else begin
      if (res_read) begin
        read_pending_q[trk_t'(tag_res_s3.entry)] <= 1'b1;
      end
      if (ar_fire) begin
        read_pending_q[ar_entry] <= 1'b0;
        read_sent_q[ar_entry]    <= 1'b1;
      end
      if (r_fire) begin
        read_beat_q[r_entry] <= !mem_slc_rlast;
        if (mem_slc_rlast) begin
          read_sent_q[r_entry] <= 1'b0;
        end
      end
    end
  end

  for (genvar e = 0; e < TRK_DEPTH; e++) begin : g_read
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        read_older_q[e] <= '0;
      end else if (res_read && (trk_t'(tag_res_s3.entry) == trk_t'(e))) begin
        read_older_q[e] <= res_read_older & ~b_vec;
      end else begin
        read_older_q[e] <= read_older_q[e] & ~b_vec;
      end
    end
  end

