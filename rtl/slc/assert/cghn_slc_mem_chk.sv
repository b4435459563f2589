// ============================================================================
// cghn_slc_mem_chk.sv : assertions for the memory port
// ============================================================================

module cghn_slc_mem_chk
  import cghn_slc_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
    input inst_t                    soc_slc_instance,
    input logic                     tag_res_valid_s3,
    // The checker reads the line, entry, slot and memory ops of a result.
    /* verilator lint_off UNUSEDSIGNAL */
    input tag_res_t                 tag_res_s3,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                     dat_wb_done_valid,
    input wb_t                      dat_wb_done_slot,
    input logic                     mem_lbf_rbeat_valid,
    input logic                     mem_trk_rdone_valid,
    input logic                     mem_trk_bdone_valid,
    input logic                     mem_tag_wb_free_valid,
    input wb_t                      mem_tag_wb_free_slot,
    input logic                     mem_tag_owt_free,
    input logic                     mem_reg_log_valid,
    input logic                     slc_mem_arvalid,
    input logic                     mem_slc_arready,
    input logic     [ MEM_ID_W-1:0] slc_mem_arid,
    input addr_t                    slc_mem_araddr,
    input logic     [          7:0] slc_mem_arlen,
    input logic     [          2:0] slc_mem_arsize,
    input logic     [          1:0] slc_mem_arburst,
    input logic                     mem_slc_rvalid,
    input logic                     slc_mem_rready,
    input logic     [ MEM_ID_W-1:0] mem_slc_rid,
    input logic                     mem_slc_rlast,
    input logic                     slc_mem_awvalid,
    input logic                     mem_slc_awready,
    input logic     [ MEM_ID_W-1:0] slc_mem_awid,
    input addr_t                    slc_mem_awaddr,
    input logic     [          7:0] slc_mem_awlen,
    input logic     [          2:0] slc_mem_awsize,
    input logic     [          1:0] slc_mem_awburst,
    input logic                     slc_mem_wvalid,
    input logic                     mem_slc_wready,
    input data_t                    slc_mem_wdata,
    input strb_t                    slc_mem_wstrb,
    input logic                     slc_mem_wlast,
    input logic                     mem_slc_bvalid,
    input logic                     slc_mem_bready,
    input logic     [ MEM_ID_W-1:0] mem_slc_bid,
    input logic     [OWT_DEPTH-1:0] table_alloc,
    input logic                     table_alloc_found,
    input logic                     read_push,
    input logic                     read_push_ready,
    input logic                     order_push,
    input logic                     order_push_ready
);

  // The disable iff samples the asynchronous reset, not a flop input.
  /* verilator lint_off SYNCASYNCNET */

  `include "cghn_slc_mem_shadow_owt.svh"
  `include "cghn_slc_mem_shadow_read.svh"

  localparam int unsigned COUNT_W = 32;

  // Handshakes
  logic                 w_fire;
  line_t                aw_line;

  // Write-back slots and W bursts
  logic  [WB_DEPTH-1:0] slot_filled_q;
  logic  [ COUNT_W-1:0] aw_count_q;
  logic  [ COUNT_W-1:0] w_burst_count_q;
  logic                 w_beat_q;

  assign w_fire  = slc_mem_wvalid && mem_slc_wready;
  assign aw_line = slc_mem_awaddr[ADDR_W-1:SET_LSB];

  // ==========================================================================
  // Write-back slots and W bursts
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_filled_q <= '0;
    end else begin
      if (mem_tag_wb_free_valid) begin
        slot_filled_q[mem_tag_wb_free_slot] <= 1'b0;
      end
      if (dat_wb_done_valid) begin
        slot_filled_q[dat_wb_done_slot] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_count_q      <= '0;
      w_burst_count_q <= '0;
      w_beat_q        <= 1'b0;
    end else begin
      aw_count_q      <= aw_count_q + COUNT_W'(aw_fire);
      w_burst_count_q <= w_burst_count_q + COUNT_W'(w_fire && slc_mem_wlast);
      if (w_fire) begin
        w_beat_q <= !w_beat_q;
      end
    end
  end

  // ==========================================================================
  // Control known
  // ==========================================================================

  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        slc_mem_arvalid,
        mem_slc_arready,
        mem_slc_rvalid,
        slc_mem_rready,
        slc_mem_awvalid,
        mem_slc_awready,
        slc_mem_wvalid,
        mem_slc_wready,
        mem_slc_bvalid,
        slc_mem_bready
      }
  ))
  else $error("cghn_slc_mem: unknown AXI control");

  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        tag_res_valid_s3,
        dat_wb_done_valid,
        mem_lbf_rbeat_valid,
        mem_trk_rdone_valid,
        mem_trk_bdone_valid,
        mem_tag_wb_free_valid,
        mem_tag_owt_free,
        mem_reg_log_valid
      }
  ))
  else $error("cghn_slc_mem: unknown unit control");

  // ==========================================================================
  // Results
  // ==========================================================================

  // The tag pipeline holds a credit for every table entry it hands out.
  assert property (@(posedge clk) disable iff (!rst_n) res_write |-> table_alloc_found)
  else $error("cghn_slc_mem: write result with the table full");

  assert property (@(posedge clk) disable iff (!rst_n)
    tag_res_valid_s3 |-> !(tag_res_s3.victim_wb && tag_res_s3.mem_write))
  else $error("cghn_slc_mem: result with two memory writes");

  assert property (@(posedge clk) disable iff (!rst_n)
    tag_res_valid_s3 && tag_res_s3.mem_read |->
        !read_pending_q[trk_t'(tag_res_s3.entry)] && !read_sent_q[trk_t'(tag_res_s3.entry)])
  else $error("cghn_slc_mem: second read for a tracker entry");

  assert property (@(posedge clk) disable iff (!rst_n) read_push |-> read_push_ready)
  else $error("cghn_slc_mem: read queue overflow");

  assert property (@(posedge clk) disable iff (!rst_n) order_push |-> order_push_ready)
  else $error("cghn_slc_mem: W order queue overflow");

  // ==========================================================================
  // AXI handshakes
  // ==========================================================================

  assert property (@(posedge clk) disable iff (!rst_n)
    slc_mem_arvalid && !mem_slc_arready |=> slc_mem_arvalid && $stable(
      {slc_mem_arid, slc_mem_araddr, slc_mem_arlen, slc_mem_arsize, slc_mem_arburst}
  ))
  else $error("cghn_slc_mem: AR dropped or changed while stalled");

  assert property (@(posedge clk) disable iff (!rst_n)
    slc_mem_awvalid && !mem_slc_awready |=> slc_mem_awvalid && $stable(
      {slc_mem_awid, slc_mem_awaddr, slc_mem_awlen, slc_mem_awsize, slc_mem_awburst}
  ))
  else $error("cghn_slc_mem: AW dropped or changed while stalled");

  assert property (@(posedge clk) disable iff (!rst_n)
    slc_mem_wvalid && !mem_slc_wready |=> slc_mem_wvalid && $stable(
      {slc_mem_wdata, slc_mem_wstrb, slc_mem_wlast}
  ))
  else $error("cghn_slc_mem: W dropped or changed while stalled");

  assert property (@(posedge clk) disable iff (!rst_n) slc_mem_arvalid |->
    (slc_mem_arlen == 8'd1) && (slc_mem_arsize == AXI_SIZE_32) && (slc_mem_arburst == AXI_BURST_INCR)
        && (slc_mem_araddr[SET_LSB-1:0] == {soc_slc_instance, OFFSET_W'(0)}))
  else $error("cghn_slc_mem: AR not a line burst of this slice");

  assert property (@(posedge clk) disable iff (!rst_n) slc_mem_awvalid |->
    (slc_mem_awlen == 8'd1) && (slc_mem_awsize == AXI_SIZE_32) && (slc_mem_awburst == AXI_BURST_INCR)
        && (slc_mem_awaddr[SET_LSB-1:0] == {soc_slc_instance, OFFSET_W'(0)})
        && (32'(slc_mem_awid) < OWT_DEPTH))
  else $error("cghn_slc_mem: AW not a line burst of this slice");

  // ==========================================================================
  // Reads
  // ==========================================================================

  assert property (@(posedge clk) disable iff (!rst_n)
    ar_fire |-> read_pending_q[ar_entry] && (32'(slc_mem_arid) < TRK_DEPTH))
  else $error("cghn_slc_mem: AR for an entry without a read");

  assert property (@(posedge clk) disable iff (!rst_n)
    slc_mem_arvalid |-> read_older_q[ar_entry] == '0)
  else $error("cghn_slc_mem: AR while an older write of its line has no response");

  assert property (@(posedge clk) disable iff (!rst_n)
    r_fire |-> read_sent_q[r_entry] && (32'(mem_slc_rid) < TRK_DEPTH))
  else $error("cghn_slc_mem: RID of no read in flight");

  assert property (@(posedge clk) disable iff (!rst_n) r_fire |-> mem_slc_rlast == read_beat_q[r_entry])
  else $error("cghn_slc_mem: RLAST not on the second beat");

  // ==========================================================================
  // Writes
  // ==========================================================================

  assert property (@(posedge clk) disable iff (!rst_n) slc_mem_awvalid |->
    owt_live_q[aw_id] && (owt_older_q[aw_id] == '0) && (owt_line_q[aw_id] == aw_line))
  else $error("cghn_slc_mem: AW while an older write of its line has no response");

  assert property (@(posedge clk) disable iff (!rst_n) aw_fire |-> !owt_sent_q[aw_id])
  else $error("cghn_slc_mem: second AW for a table entry");

  assert property (@(posedge clk) disable iff (!rst_n) slc_mem_awvalid |-> owt_filled_q[aw_id])
  else $error("cghn_slc_mem: write-back AW before its slot was filled");

  // W follows a loaded AW, two beats a burst, and never runs past the AW count.
  assert property (@(posedge clk) disable iff (!rst_n)
    slc_mem_wvalid |-> (aw_count_q + COUNT_W'(slc_mem_awvalid)) > w_burst_count_q)
  else $error("cghn_slc_mem: W without an AW");

  assert property (@(posedge clk) disable iff (!rst_n) w_fire |-> slc_mem_wlast == w_beat_q)
  else $error("cghn_slc_mem: WLAST not on the second beat");

  assert property (@(posedge clk) disable iff (!rst_n)
    b_fire |-> owt_sent_q[b_id] && (32'(mem_slc_bid) < OWT_DEPTH))
  else $error("cghn_slc_mem: BID of no write in flight");

  assert property (@(posedge clk) disable iff (!rst_n)
    mem_tag_wb_free_valid |-> slot_filled_q[mem_tag_wb_free_slot])
  else $error("cghn_slc_mem: slot freed before it was filled");

  assert property (@(posedge clk) disable iff (!rst_n) mem_tag_owt_free == $past(b_fire))
  else $error("cghn_slc_mem: table entry freed without a response");

  assert property (@(posedge clk) disable iff (!rst_n) mem_trk_bdone_valid |-> mem_tag_owt_free)
  else $error("cghn_slc_mem: write done without a response");

  assert property (@(posedge clk) disable iff (!rst_n) mem_trk_rdone_valid |-> mem_lbf_rbeat_valid)
  else $error("cghn_slc_mem: read done without its last beat");

endmodule
