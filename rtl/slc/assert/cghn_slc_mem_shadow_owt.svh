// ============================================================================
// cghn_slc_mem_shadow_owt.svh : memory port handshakes and write table shadow
// ============================================================================

// Included in the body of a checker bound to cghn_slc_mem, and reads the
// ports of that module by name.

  localparam int unsigned LINE_W = TAG_W + SET_W;

  typedef logic [OWT_DEPTH-1:0] owt_vec_t;
  typedef logic [LINE_W-1:0] line_t;

  typedef struct packed {
    logic to_slot;
    trk_t index;
  } source_t;

  // Handshakes
  logic     ar_fire;
  logic     r_fire;
  logic     aw_fire;
  logic     b_fire;
  trk_t     ar_entry;
  trk_t     r_entry;
  owt_t     aw_id;
  owt_t     b_id;
  owt_vec_t b_vec;

  // Results
  logic     res_read;
  logic     res_write;
  line_t    res_read_line;
  line_t    res_write_line;
  source_t  res_source;
  owt_vec_t res_write_older;

  // Writes per table entry
  owt_vec_t owt_live_q;
  owt_vec_t owt_sent_q;
  owt_vec_t owt_filled_q;
  line_t    owt_line_q      [OWT_DEPTH];
  source_t  owt_source_q    [OWT_DEPTH];
  owt_vec_t owt_older_q     [OWT_DEPTH];

  assign ar_fire = slc_mem_arvalid && mem_slc_arready;
  assign r_fire = mem_slc_rvalid && slc_mem_rready;
  assign aw_fire = slc_mem_awvalid && mem_slc_awready;
  assign b_fire = mem_slc_bvalid && slc_mem_bready;
  assign ar_entry = trk_t'(slc_mem_arid);
  assign r_entry = trk_t'(mem_slc_rid);
  assign aw_id = owt_t'(slc_mem_awid);
  assign b_id = owt_t'(mem_slc_bid);
  assign b_vec = b_fire ? owt_vec_t'(1) << b_id : '0;

  assign res_read = tag_res_valid_s3 && tag_res_s3.mem_read;
  assign res_write = tag_res_valid_s3 && (tag_res_s3.victim_wb || tag_res_s3.mem_write);
  assign res_read_line = {tag_res_s3.tag, tag_res_s3.set};
  assign res_write_line = {
    tag_res_s3.victim_wb ? tag_res_s3.victim_tag : tag_res_s3.tag, tag_res_s3.set
  };
  assign res_source.to_slot = tag_res_s3.victim_wb;
  assign res_source.index   = tag_res_s3.victim_wb ? trk_t'(tag_res_s3.wb_slot)
                                                   : trk_t'(tag_res_s3.entry);

  // Older writes of a line without their response
  for (genvar i = 0; i < OWT_DEPTH; i++) begin : g_older
    assign res_write_older[i] = owt_live_q[i] && (owt_line_q[i] == res_write_line);
  end

  // ==========================================================================
  // Writes per table entry
  // ==========================================================================

  // A write is live from its table entry to its response handshake.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owt_live_q <= '0;
      owt_sent_q <= '0;
    end else begin
      owt_live_q <= (owt_live_q & ~b_vec) | (res_write ? table_alloc : '0);
      owt_sent_q <= (owt_sent_q & ~b_vec) | (aw_fire ? owt_vec_t'(1) << aw_id : '0);
    end
  end

  // An older write leaves the masks at its response, before its index can
  // be taken again.
  for (genvar i = 0; i < OWT_DEPTH; i++) begin : g_owt
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        owt_filled_q[i] <= 1'b0;
        owt_older_q[i]  <= '0;
      end else if (res_write && table_alloc[i]) begin
        owt_filled_q[i] <= !tag_res_s3.victim_wb;
        owt_older_q[i]  <= res_write_older & ~b_vec;
      end else begin
        if (dat_wb_done_valid && owt_source_q[i].to_slot
            && (owt_source_q[i].index == trk_t'(dat_wb_done_slot))) begin
          owt_filled_q[i] <= 1'b1;
        end
        owt_older_q[i] <= owt_older_q[i] & ~b_vec;
      end
    end

    always_ff @(posedge clk) begin
      if (res_write && table_alloc[i]) begin
        owt_line_q[i]   <= res_write_line;
        owt_source_q[i] <= res_source;
      end
    end
  end

