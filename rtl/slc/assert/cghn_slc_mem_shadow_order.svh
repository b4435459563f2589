// ============================================================================
// cghn_slc_mem_shadow_order.svh : memory port AW order and response shadow
// ============================================================================

// Included after cghn_slc_mem_shadow_owt.svh, whose handshakes, results
// and table it reads.

  localparam int unsigned COUNT_W = $clog2(OWT_DEPTH + 1);

  // Reads per tracker entry
  line_t                  ar_line;
  trk_vec_t               read_error_q;
  line_t                  read_line_q    [TRK_DEPTH];

  // Writes per table entry
  owt_vec_t               owt_walk_q;
  owt_vec_t               owt_eligible;
  owt_vec_t               owt_eligible_q;
  owt_vec_t               aw_shown;
  logic                   aw_owed_q;

  // AW order, one table entry per AW shown on the bus
  logic                   aw_held_q;
  logic                   aw_new;
  owt_t                   order_id_q     [OWT_DEPTH];
  owt_t                   order_tail_q;
  owt_t                   load_head_q;
  logic                   load_beat_q;
  logic     [COUNT_W-1:0] load_count_q;
  owt_t                   load_id;
  source_t                load_source;

  // Beat in the W register
  data_t                  wreg_data_q;
  strb_t                  wreg_strb_q;
  logic                   wreg_last_q;

  // Last B and last R beat
  logic                   b_fire_q;
  owt_t                   b_id_q;
  logic                   b_error_q;
  logic                   r_fire_q;
  trk_t                   r_entry_q;
  logic                   r_last_q;
  logic                   r_error_q;
  data_t                  r_data_q;

  assign ar_line  = slc_mem_araddr[ADDR_W-1:SET_LSB];
  assign aw_shown = slc_mem_awvalid ? owt_vec_t'(1) << aw_id : '0;

  for (genvar i = 0; i < OWT_DEPTH; i++) begin : g_eligible
    assign owt_eligible[i] = owt_live_q[i] && !owt_sent_q[i] && owt_filled_q[i]
        && (owt_older_q[i] == '0);
  end

  // ==========================================================================
  // Reads per tracker entry
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_error_q <= '0;
    end else begin
      if (ar_fire) begin
        read_error_q[ar_entry] <= 1'b0;
      end
      if (r_fire && !mem_slc_rlast) begin
        read_error_q[r_entry] <= mem_slc_rresp != AXI_OKAY;
      end
    end
  end

  for (genvar e = 0; e < TRK_DEPTH; e++) begin : g_read_line
    always_ff @(posedge clk) begin
      if (res_read && (trk_t'(tag_res_s3.entry) == trk_t'(e))) begin
        read_line_q[e] <= res_read_line;
      end
    end
  end

  // ==========================================================================
  // Writes per table entry
  // ==========================================================================

  for (genvar i = 0; i < OWT_DEPTH; i++) begin : g_walk
    always_ff @(posedge clk) begin
      if (res_write && table_alloc[i]) begin
        owt_walk_q[i] <= tag_res_s3.kind == OP_WALK;
      end
    end
  end

  // A write that may go for two cycles is past the registered B and fill,
  // so a free AW register must load one of them.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owt_eligible_q <= '0;
      aw_owed_q      <= 1'b0;
    end else begin
      owt_eligible_q <= owt_eligible;
      aw_owed_q      <= (!slc_mem_awvalid || mem_slc_awready)
          && ((owt_eligible & owt_eligible_q & ~aw_shown) != '0);
    end
  end

  // ==========================================================================
  // AW order and W beats
  // ==========================================================================

  // A burst can start loading in the cycle its AW is first shown.
  assign aw_new      = slc_mem_awvalid && !aw_held_q;
  assign load_id     = (load_count_q == '0) ? aw_id : order_id_q[load_head_q];
  assign load_source = owt_source_q[load_id];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_held_q    <= 1'b0;
      order_tail_q <= '0;
      load_head_q  <= '0;
      load_beat_q  <= 1'b0;
      load_count_q <= '0;
    end else begin
      aw_held_q <= slc_mem_awvalid && !mem_slc_awready;
      if (aw_new) begin
        order_tail_q <= order_tail_q + 1'b1;
      end
      if (wbeat_load) begin
        load_beat_q <= !load_beat_q;
      end
      if (wbeat_load && load_beat_q) begin
        load_head_q <= load_head_q + 1'b1;
      end
      load_count_q <= load_count_q + COUNT_W'(aw_new) - COUNT_W'(wbeat_load && load_beat_q);
    end
  end

  always_ff @(posedge clk) begin
    if (aw_new) begin
      order_id_q[order_tail_q] <= aw_id;
    end
  end

  always_ff @(posedge clk) begin
    if (wbeat_load) begin
      wreg_data_q <= lbf_mem_wbeat_data;
      wreg_strb_q <= lbf_mem_wbeat_strb;
      wreg_last_q <= load_beat_q;
    end
  end

  // ==========================================================================
  // Responses
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_fire_q <= 1'b0;
      r_fire_q <= 1'b0;
    end else begin
      b_fire_q <= b_fire;
      r_fire_q <= r_fire;
    end
  end

  always_ff @(posedge clk) begin
    if (b_fire) begin
      b_id_q    <= b_id;
      b_error_q <= mem_slc_bresp != AXI_OKAY;
    end
    if (r_fire) begin
      r_entry_q <= r_entry;
      r_last_q  <= mem_slc_rlast;
      r_error_q <= (mem_slc_rresp != AXI_OKAY) || (mem_slc_rlast && read_error_q[r_entry]);
      r_data_q  <= mem_slc_rdata;
    end
  end

