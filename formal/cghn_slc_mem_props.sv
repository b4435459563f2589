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

  `include "cghn_slc_mem_shadow_owt.svh"
  `include "cghn_slc_mem_shadow_read.svh"
  `include "cghn_slc_mem_shadow_order.svh"

  // Lines that differ only in these low bits, as the port only compares
  // them for equality
  localparam int unsigned SMALL_TAG_W = 1;
  localparam int unsigned SMALL_SET_W = 1;

  logic                    first_q;
  inst_t                   instance_q;

  // Handshakes
  logic                    w_fire;
  line_t                   aw_line;

  // Writes per table entry
  owt_vec_t                owt_wdone_q;
  logic     [ COUNT_W-1:0] owt_count_q;

  // Write-back slots
  logic     [WB_DEPTH-1:0] slot_busy_q;
  logic     [WB_DEPTH-1:0] slot_filled_q;

  // W beats on the bus, in AW order
  owt_t                    fire_head_q;
  logic                    fire_beat_q;

  assign w_fire  = slc_mem_wvalid && mem_slc_wready;
  assign aw_line = slc_mem_awaddr[ADDR_W-1:SET_LSB];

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
  // Writes per table entry
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owt_wdone_q <= '0;
      owt_count_q <= '0;
    end else begin
      owt_wdone_q <= (owt_wdone_q & ~b_vec)
          | ((w_fire && slc_mem_wlast) ? owt_vec_t'(1) << order_id_q[fire_head_q] : '0);
      owt_count_q <= owt_count_q + COUNT_W'(res_write) - COUNT_W'(mem_tag_owt_free);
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
  // W beats on the bus
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fire_head_q <= '0;
      fire_beat_q <= 1'b0;
    end else begin
      if (w_fire) begin
        fire_beat_q <= !fire_beat_q;
      end
      if (w_fire && fire_beat_q) begin
        fire_head_q <= fire_head_q + 1'b1;
      end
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
