// ============================================================================
// cghn_slc_mem_props.sv : slice memory port order and delivery properties
// ============================================================================

module cghn_slc_mem_props
  import cghn_slc_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    input inst_t                      soc_slc_instance,
    input logic                       tag_res_valid_s3,
    input tag_res_t                   tag_res_s3,
    input logic                       dat_wb_done_valid,
    input wb_t                        dat_wb_done_slot,
    input logic                       mem_lbf_rbeat_valid,
    input trk_t                       mem_lbf_rbeat_entry,
    input logic                       mem_lbf_rbeat_half,
    input data_t                      mem_lbf_rbeat_data,
    input logic                       mem_lbf_wbeat_slot,
    input trk_t                       mem_lbf_wbeat_index,
    input logic                       mem_lbf_wbeat_half,
    input data_t                      lbf_mem_wbeat_data,
    input strb_t                      lbf_mem_wbeat_strb,
    input logic                       mem_trk_rdone_valid,
    input trk_t                       mem_trk_rdone_entry,
    input resp_t                      mem_trk_rdone_resp,
    input logic                       mem_trk_bdone_valid,
    input trk_t                       mem_trk_bdone_entry,
    input resp_t                      mem_trk_bdone_resp,
    input logic                       mem_tag_wb_free_valid,
    input wb_t                        mem_tag_wb_free_slot,
    input logic                       mem_tag_owt_free,
    input logic                       mem_mnt_walk_bdone,
    input logic                       mem_reg_log_valid,
    input log_entry_t                 mem_reg_log_entry,
    input logic                       slc_mem_arvalid,
    input logic                       mem_slc_arready,
    input logic       [ MEM_ID_W-1:0] slc_mem_arid,
    input addr_t                      slc_mem_araddr,
    input logic                       mem_slc_rvalid,
    input logic                       slc_mem_rready,
    input logic       [ MEM_ID_W-1:0] mem_slc_rid,
    input data_t                      mem_slc_rdata,
    input resp_t                      mem_slc_rresp,
    input logic                       mem_slc_rlast,
    input logic                       slc_mem_awvalid,
    input logic                       mem_slc_awready,
    input logic       [ MEM_ID_W-1:0] slc_mem_awid,
    input addr_t                      slc_mem_awaddr,
    input logic                       slc_mem_wvalid,
    input logic                       mem_slc_wready,
    input data_t                      slc_mem_wdata,
    input strb_t                      slc_mem_wstrb,
    input logic                       slc_mem_wlast,
    input logic                       mem_slc_bvalid,
    input logic                       slc_mem_bready,
    input logic       [ MEM_ID_W-1:0] mem_slc_bid,
    input resp_t                      mem_slc_bresp,
    input logic       [OWT_DEPTH-1:0] table_alloc,
    input logic                       wbeat_load
);

  localparam int unsigned LINE_W = TAG_W + SET_W;
  localparam int unsigned COUNT_W = $clog2(OWT_DEPTH + 1);

  // Lines that differ only in these low bits, as the port only compares
  // them for equality
  localparam int unsigned SMALL_TAG_W = 1;
  localparam int unsigned SMALL_SET_W = 1;

  typedef logic [OWT_DEPTH-1:0] owt_vec_t;
  typedef logic [LINE_W-1:0] line_t;

  typedef struct packed {
    logic to_slot;
    trk_t index;
  } source_t;

  logic                    first_q;
  inst_t                   instance_q;

  // Handshakes
  logic                    ar_fire;
  logic                    r_fire;
  logic                    aw_fire;
  logic                    w_fire;
  logic                    b_fire;
  trk_t                    ar_entry;
  trk_t                    r_entry;
  owt_t                    aw_id;
  owt_t                    b_id;
  line_t                   ar_line;
  line_t                   aw_line;
  owt_vec_t                b_vec;

  // Results
  logic                    res_read;
  logic                    res_write;
  line_t                   res_read_line;
  line_t                   res_write_line;
  source_t                 res_source;
  owt_vec_t                res_read_older;
  owt_vec_t                res_write_older;

  // Reads per tracker entry
  trk_vec_t                read_pending_q;
  trk_vec_t                read_sent_q;
  trk_vec_t                read_beat_q;
  trk_vec_t                read_error_q;
  line_t                   read_line_q     [TRK_DEPTH];
  owt_vec_t                read_older_q    [TRK_DEPTH];

  // Writes per table entry
  owt_vec_t                owt_live_q;
  owt_vec_t                owt_sent_q;
  owt_vec_t                owt_filled_q;
  owt_vec_t                owt_walk_q;
  owt_vec_t                owt_wdone_q;
  line_t                   owt_line_q      [OWT_DEPTH];
  source_t                 owt_source_q    [OWT_DEPTH];
  owt_vec_t                owt_older_q     [OWT_DEPTH];
  owt_vec_t                owt_eligible;
  owt_vec_t                owt_eligible_q;
  owt_vec_t                aw_shown;
  logic                    aw_owed_q;
  logic     [ COUNT_W-1:0] owt_count_q;

  // Write-back slots
  logic     [WB_DEPTH-1:0] slot_busy_q;
  logic     [WB_DEPTH-1:0] slot_filled_q;

  // AW order, one table entry per AW shown on the bus
  logic                    aw_held_q;
  logic                    aw_new;
  owt_t                    order_id_q      [OWT_DEPTH];
  owt_t                    order_tail_q;
  owt_t                    load_head_q;
  owt_t                    fire_head_q;
  logic                    load_beat_q;
  logic                    fire_beat_q;
  logic     [ COUNT_W-1:0] order_count_q;
  logic     [ COUNT_W-1:0] load_count_q;
  owt_t                    load_id;
  source_t                 load_source;

  // Beat in the W register
  data_t                   wreg_data_q;
  strb_t                   wreg_strb_q;
  logic                    wreg_last_q;

  // Last B and last R beat
  logic                    b_fire_q;
  owt_t                    b_id_q;
  logic                    b_error_q;
  logic                    r_fire_q;
  trk_t                    r_entry_q;
  logic                    r_last_q;
  logic                    r_error_q;
  data_t                   r_data_q;

  assign ar_fire = slc_mem_arvalid && mem_slc_arready;
  assign r_fire = mem_slc_rvalid && slc_mem_rready;
  assign aw_fire = slc_mem_awvalid && mem_slc_awready;
  assign w_fire = slc_mem_wvalid && mem_slc_wready;
  assign b_fire = mem_slc_bvalid && slc_mem_bready;
  assign ar_entry = trk_t'(slc_mem_arid);
  assign r_entry = trk_t'(mem_slc_rid);
  assign aw_id = owt_t'(slc_mem_awid);
  assign b_id = owt_t'(mem_slc_bid);
  assign ar_line = slc_mem_araddr[ADDR_W-1:SET_LSB];
  assign aw_line = slc_mem_awaddr[ADDR_W-1:SET_LSB];
  assign b_vec = b_fire ? owt_vec_t'(1) << b_id : '0;
  assign aw_shown = slc_mem_awvalid ? owt_vec_t'(1) << aw_id : '0;

  assign res_read = tag_res_valid_s3 && tag_res_s3.mem_read;
  assign res_write = tag_res_valid_s3 && (tag_res_s3.victim_wb || tag_res_s3.mem_write);
  assign res_read_line = {tag_res_s3.tag, tag_res_s3.set};
  assign res_write_line = {
    tag_res_s3.victim_wb ? tag_res_s3.victim_tag : tag_res_s3.tag, tag_res_s3.set
  };
  assign res_source.to_slot = tag_res_s3.victim_wb;
  assign res_source.index   = tag_res_s3.victim_wb ? trk_t'(tag_res_s3.wb_slot)
                                                   : trk_t'(tag_res_s3.entry);

  for (genvar i = 0; i < OWT_DEPTH; i++) begin : g_older
    assign res_read_older[i] = owt_live_q[i] && (owt_line_q[i] == res_read_line);
    assign res_write_older[i] = owt_live_q[i] && (owt_line_q[i] == res_write_line);
    assign owt_eligible[i]    = owt_live_q[i] && !owt_sent_q[i] && owt_filled_q[i]
        && (owt_older_q[i] == '0);
  end

  // ==========================================================================
  // Free choices
  // ==========================================================================

  initial first_q = 1'b1;

  always_ff @(posedge clk) begin
    first_q <= 1'b0;
  end

  // Unreset and never loaded, so the solver picks it once for the whole run
  always_ff @(posedge clk) begin
    instance_q <= instance_q;
  end

  // ==========================================================================
  // Environment
  // ==========================================================================

  // The tag pipeline sends one memory write a result, reads only for
  // request entries without a read in the port, write-backs only into a
  // free slot and only while it holds a table credit.
  always_comb begin
    assume (rst_n == !first_q);
    if (rst_n) begin
      assume (soc_slc_instance == instance_q);
      assume (tag_res_s3.tag[TAG_W-1:SMALL_TAG_W] == '0);
      assume (tag_res_s3.victim_tag[TAG_W-1:SMALL_TAG_W] == '0);
      assume (tag_res_s3.set[SET_W-1:SMALL_SET_W] == '0);
      if (tag_res_valid_s3) begin
        assume (!(tag_res_s3.victim_wb && tag_res_s3.mem_write));
        assume (!(tag_res_s3.mem_read && tag_res_s3.mem_write));
        assume (!(tag_res_s3.victim_wb && tag_res_s3.kind == OP_WALK && tag_res_s3.mem_read));
        assume (!res_write || (owt_count_q < COUNT_W'(OWT_DEPTH)));
        assume (!(tag_res_s3.victim_wb && slot_busy_q[tag_res_s3.wb_slot]));
        assume (!(tag_res_s3.mem_read || tag_res_s3.mem_write)
                || (32'(tag_res_s3.entry) < TRK_DEPTH));
        assume (!tag_res_s3.mem_read || (!read_pending_q[trk_t'(tag_res_s3.entry)]
                                         && !read_sent_q[trk_t'(tag_res_s3.entry)]));
      end
      assume (!dat_wb_done_valid
              || (slot_busy_q[dat_wb_done_slot] && !slot_filled_q[dat_wb_done_slot]));
    end
  end

  // The memory answers only reads and writes it has taken, RLAST on beat 1,
  // one B a write after its last W beat, and holds a response until ready.
  always_comb begin
    if (rst_n) begin
      assume (!mem_slc_rvalid || ((32'(mem_slc_rid) < TRK_DEPTH) && read_sent_q[r_entry]
                                  && (mem_slc_rlast == read_beat_q[r_entry])));
      assume (!mem_slc_bvalid || ((32'(mem_slc_bid) < OWT_DEPTH) && owt_sent_q[b_id]
                                  && owt_wdone_q[b_id]));
      assume (slc_mem_rready || !mem_slc_rvalid);
      assume (slc_mem_bready || !mem_slc_bvalid);
    end
  end

  // ==========================================================================
  // Reads per tracker entry
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_pending_q <= '0;
      read_sent_q    <= '0;
      read_beat_q    <= '0;
      read_error_q   <= '0;
    end else begin
      if (res_read) begin
        read_pending_q[trk_t'(tag_res_s3.entry)] <= 1'b1;
      end
      if (ar_fire) begin
        read_pending_q[ar_entry] <= 1'b0;
        read_sent_q[ar_entry]    <= 1'b1;
        read_error_q[ar_entry]   <= 1'b0;
      end
      if (r_fire) begin
        read_beat_q[r_entry] <= !mem_slc_rlast;
        if (mem_slc_rlast) begin
          read_sent_q[r_entry] <= 1'b0;
        end else begin
          read_error_q[r_entry] <= mem_slc_rresp != AXI_OKAY;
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

    always_ff @(posedge clk) begin
      if (res_read && (trk_t'(tag_res_s3.entry) == trk_t'(e))) begin
        read_line_q[e] <= res_read_line;
      end
    end
  end

  // ==========================================================================
  // Writes per table entry
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owt_live_q  <= '0;
      owt_sent_q  <= '0;
      owt_wdone_q <= '0;
      owt_count_q <= '0;
    end else begin
      owt_live_q <= (owt_live_q & ~b_vec) | (res_write ? table_alloc : '0);
      owt_sent_q <= (owt_sent_q & ~b_vec) | (aw_fire ? owt_vec_t'(1) << aw_id : '0);
      owt_wdone_q <= (owt_wdone_q & ~b_vec)
          | ((w_fire && slc_mem_wlast) ? owt_vec_t'(1) << order_id_q[fire_head_q] : '0);
      owt_count_q <= owt_count_q + COUNT_W'(res_write) - COUNT_W'(mem_tag_owt_free);
    end
  end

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
        owt_walk_q[i]   <= tag_res_s3.kind == OP_WALK;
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
  // Write-back slots
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_busy_q   <= '0;
      slot_filled_q <= '0;
    end else begin
      for (int s = 0; s < WB_DEPTH; s++) begin
        if (res_write && tag_res_s3.victim_wb && (tag_res_s3.wb_slot == wb_t'(s))) begin
          slot_busy_q[s]   <= 1'b1;
          slot_filled_q[s] <= 1'b0;
        end else if (mem_tag_wb_free_valid && (mem_tag_wb_free_slot == wb_t'(s))) begin
          slot_busy_q[s]   <= 1'b0;
          slot_filled_q[s] <= 1'b0;
        end else if (dat_wb_done_valid && (dat_wb_done_slot == wb_t'(s))) begin
          slot_filled_q[s] <= 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // AW order and W beats
  // ==========================================================================

  assign aw_new      = slc_mem_awvalid && !aw_held_q;
  // A burst can start loading in the cycle its AW is first shown.
  assign load_id     = (load_count_q == '0) ? aw_id : order_id_q[load_head_q];
  assign load_source = owt_source_q[load_id];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_held_q     <= 1'b0;
      order_tail_q  <= '0;
      load_head_q   <= '0;
      fire_head_q   <= '0;
      load_beat_q   <= 1'b0;
      fire_beat_q   <= 1'b0;
      order_count_q <= '0;
      load_count_q  <= '0;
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
      if (w_fire) begin
        fire_beat_q <= !fire_beat_q;
      end
      if (w_fire && fire_beat_q) begin
        fire_head_q <= fire_head_q + 1'b1;
      end
      order_count_q <= order_count_q + COUNT_W'(aw_new) - COUNT_W'(w_fire && fire_beat_q);
      load_count_q  <= load_count_q + COUNT_W'(aw_new) - COUNT_W'(wbeat_load && load_beat_q);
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

  // ==========================================================================
  // Properties
  // ==========================================================================

  // Read and write groups are proved apart to keep each cone small.
`ifndef CGHN_FORMAL_WRITES_ONLY
  always_comb begin
    if (rst_n) begin
      // One AR a read, on its own line, after every older write of the line
      assert (!ar_fire || ((32'(slc_mem_arid) < TRK_DEPTH) && read_pending_q[ar_entry]));
      assert (!ar_fire || (ar_line == read_line_q[ar_entry]));
      assert (!slc_mem_arvalid || (read_older_q[ar_entry] == '0));
      assert (!slc_mem_arvalid || (slc_mem_araddr[SET_LSB-1:0] == {soc_slc_instance, OFFSET_W'(0)}));

      // Each R beat reaches the line buffer, and the last one the tracker
      assert (mem_lbf_rbeat_valid == r_fire_q);
      assert (!r_fire_q || ((mem_lbf_rbeat_entry == r_entry_q) && (mem_lbf_rbeat_half == r_last_q)
                            && (mem_lbf_rbeat_data == r_data_q)));
      assert (mem_trk_rdone_valid == (r_fire_q && r_last_q));
      assert (!mem_trk_rdone_valid || ((mem_trk_rdone_entry == r_entry_q)
                                       && (mem_trk_rdone_resp == (r_error_q ? AXI_SLVERR : AXI_OKAY))));
    end
  end
`endif

`ifndef CGHN_FORMAL_READS_ONLY
  always_comb begin
    if (rst_n) begin
      // One AW a write, on its own line, after its data and every older write
      assert (!slc_mem_awvalid || ((32'(slc_mem_awid) < OWT_DEPTH) && owt_live_q[aw_id]
                                   && !owt_sent_q[aw_id] && owt_filled_q[aw_id]));
      assert (!slc_mem_awvalid || (aw_line == owt_line_q[aw_id]));
      assert (!slc_mem_awvalid || (owt_older_q[aw_id] == '0));

      // The AW register never idles while a write may go
      assert (!aw_owed_q || slc_mem_awvalid);

      // W beats in AW order, each read from its own source in beat order
      assert (!wbeat_load || (load_count_q != '0) || aw_new);
      assert (!wbeat_load || ((mem_lbf_wbeat_slot == load_source.to_slot)
                              && (mem_lbf_wbeat_index == load_source.index)));
      assert (!wbeat_load || (mem_lbf_wbeat_half == load_beat_q));
      assert (!slc_mem_wvalid || ((slc_mem_wdata == wreg_data_q) && (slc_mem_wstrb == wreg_strb_q)
                                  && (slc_mem_wlast == wreg_last_q)));
      assert (!w_fire || (slc_mem_wlast == fire_beat_q));

      // Each B frees its entry and reaches its requester or the log
      assert (mem_tag_owt_free == b_fire_q);
      assert (mem_trk_bdone_valid == (b_fire_q && !owt_source_q[b_id_q].to_slot));
      assert (!mem_trk_bdone_valid || ((mem_trk_bdone_entry == owt_source_q[b_id_q].index)
                                       && (mem_trk_bdone_resp == (b_error_q ? AXI_SLVERR : AXI_OKAY))));
      assert (mem_mnt_walk_bdone == (b_fire_q && owt_walk_q[b_id_q]));
      assert (mem_reg_log_valid == (b_fire_q && owt_source_q[b_id_q].to_slot && b_error_q));
      assert (!mem_reg_log_valid || ((mem_reg_log_entry.cause == CAUSE_WRITEBACK)
                                     && (mem_reg_log_entry.addr[ADDR_W-1:SET_LSB] == owt_line_q[b_id_q])));
    end
  end
`endif

endmodule

bind cghn_slc_mem cghn_slc_mem_props u_cghn_slc_mem_props (
    .clk                  (clk),
    .rst_n                (rst_n),
    .soc_slc_instance     (soc_slc_instance),
    .tag_res_valid_s3     (tag_res_valid_s3),
    .tag_res_s3           (tag_res_s3),
    .dat_wb_done_valid    (dat_wb_done_valid),
    .dat_wb_done_slot     (dat_wb_done_slot),
    .mem_lbf_rbeat_valid  (mem_lbf_rbeat_valid),
    .mem_lbf_rbeat_entry  (mem_lbf_rbeat_entry),
    .mem_lbf_rbeat_half   (mem_lbf_rbeat_half),
    .mem_lbf_rbeat_data   (mem_lbf_rbeat_data),
    .mem_lbf_wbeat_slot   (mem_lbf_wbeat_slot),
    .mem_lbf_wbeat_index  (mem_lbf_wbeat_index),
    .mem_lbf_wbeat_half   (mem_lbf_wbeat_half),
    .lbf_mem_wbeat_data   (lbf_mem_wbeat_data),
    .lbf_mem_wbeat_strb   (lbf_mem_wbeat_strb),
    .mem_trk_rdone_valid  (mem_trk_rdone_valid),
    .mem_trk_rdone_entry  (mem_trk_rdone_entry),
    .mem_trk_rdone_resp   (mem_trk_rdone_resp),
    .mem_trk_bdone_valid  (mem_trk_bdone_valid),
    .mem_trk_bdone_entry  (mem_trk_bdone_entry),
    .mem_trk_bdone_resp   (mem_trk_bdone_resp),
    .mem_tag_wb_free_valid(mem_tag_wb_free_valid),
    .mem_tag_wb_free_slot (mem_tag_wb_free_slot),
    .mem_tag_owt_free     (mem_tag_owt_free),
    .mem_mnt_walk_bdone   (mem_mnt_walk_bdone),
    .mem_reg_log_valid    (mem_reg_log_valid),
    .mem_reg_log_entry    (mem_reg_log_entry),
    .slc_mem_arvalid      (slc_mem_arvalid),
    .mem_slc_arready      (mem_slc_arready),
    .slc_mem_arid         (slc_mem_arid),
    .slc_mem_araddr       (slc_mem_araddr),
    .mem_slc_rvalid       (mem_slc_rvalid),
    .slc_mem_rready       (slc_mem_rready),
    .mem_slc_rid          (mem_slc_rid),
    .mem_slc_rdata        (mem_slc_rdata),
    .mem_slc_rresp        (mem_slc_rresp),
    .mem_slc_rlast        (mem_slc_rlast),
    .slc_mem_awvalid      (slc_mem_awvalid),
    .mem_slc_awready      (mem_slc_awready),
    .slc_mem_awid         (slc_mem_awid),
    .slc_mem_awaddr       (slc_mem_awaddr),
    .slc_mem_wvalid       (slc_mem_wvalid),
    .mem_slc_wready       (mem_slc_wready),
    .slc_mem_wdata        (slc_mem_wdata),
    .slc_mem_wstrb        (slc_mem_wstrb),
    .slc_mem_wlast        (slc_mem_wlast),
    .mem_slc_bvalid       (mem_slc_bvalid),
    .slc_mem_bready       (slc_mem_bready),
    .mem_slc_bid          (mem_slc_bid),
    .mem_slc_bresp        (mem_slc_bresp),
    .table_alloc          (u_owt.alloc_vec),
    .wbeat_load           (u_w.w_load)
);
