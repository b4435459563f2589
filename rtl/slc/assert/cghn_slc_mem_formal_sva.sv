// ============================================================================
// cghn_slc_mem_formal_sva.sv : memory port order and delivery properties
// ============================================================================

module cghn_slc_mem_formal_sva
  import cghn_slc_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    input logic                       tag_res_valid_s3,
    // The checker reads the line, entry, slot, kind and memory ops of a result.
    /* verilator lint_off UNUSEDSIGNAL */
    input tag_res_t                   tag_res_s3,
    /* verilator lint_on UNUSEDSIGNAL */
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
    input logic                       mem_mnt_walk_bdone,
    input logic                       mem_reg_log_valid,
    // Only the cause and line of a log entry and the index bits of the IDs
    // are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input log_entry_t                 mem_reg_log_entry,
    input addr_t                      slc_mem_araddr,
    input logic       [ MEM_ID_W-1:0] slc_mem_arid,
    input logic       [ MEM_ID_W-1:0] mem_slc_rid,
    input logic       [ MEM_ID_W-1:0] slc_mem_awid,
    input logic       [ MEM_ID_W-1:0] mem_slc_bid,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                       slc_mem_arvalid,
    input logic                       mem_slc_arready,
    input logic                       mem_slc_rvalid,
    input logic                       slc_mem_rready,
    input data_t                      mem_slc_rdata,
    input resp_t                      mem_slc_rresp,
    input logic                       mem_slc_rlast,
    input logic                       slc_mem_awvalid,
    input logic                       mem_slc_awready,
    input logic                       slc_mem_wvalid,
    input data_t                      slc_mem_wdata,
    input strb_t                      slc_mem_wstrb,
    input logic                       slc_mem_wlast,
    input logic                       mem_slc_bvalid,
    input logic                       slc_mem_bready,
    input resp_t                      mem_slc_bresp,
    input logic       [OWT_DEPTH-1:0] table_alloc,
    input logic                       wbeat_load
);

  // The disable iff samples the asynchronous reset, not a flop input.
  /* verilator lint_off SYNCASYNCNET */

  localparam int unsigned LINE_W = TAG_W + SET_W;
  localparam int unsigned COUNT_W = $clog2(OWT_DEPTH + 1);
  localparam int unsigned WAIT_W = $clog2(OWT_DEPTH + 2);

  // The round-robin pick loads an eligible write within OWT_DEPTH free
  // cycles of the AW register. One more is allowed because the B is
  // registered before it clears the table's wait masks.
  localparam int unsigned AW_BOUND = OWT_DEPTH + 1;

  typedef logic [OWT_DEPTH-1:0] owt_vec_t;
  typedef logic [LINE_W-1:0] line_t;

  typedef struct packed {
    logic to_slot;
    trk_t index;
  } source_t;

  // Handshakes
  logic                   ar_fire;
  logic                   r_fire;
  logic                   aw_fire;
  logic                   b_fire;
  trk_t                   ar_entry;
  trk_t                   r_entry;
  owt_t                   aw_id;
  owt_t                   b_id;
  line_t                  ar_line;
  owt_vec_t               b_vec;

  // Results
  logic                   res_read;
  logic                   res_write;
  line_t                  res_write_line;
  source_t                res_source;
  owt_vec_t               res_write_older;

  // Reads per tracker entry
  trk_vec_t               read_error_q;
  line_t                  read_line_q     [TRK_DEPTH];

  // Writes per table entry
  owt_vec_t               owt_live_q;
  owt_vec_t               owt_sent_q;
  owt_vec_t               owt_filled_q;
  owt_vec_t               owt_walk_q;
  line_t                  owt_line_q      [OWT_DEPTH];
  source_t                owt_source_q    [OWT_DEPTH];
  owt_vec_t               owt_older_q     [OWT_DEPTH];
  logic     [ WAIT_W-1:0] owt_wait_q      [OWT_DEPTH];
  owt_vec_t               owt_eligible;
  owt_vec_t               owt_eligible_q;
  owt_vec_t               aw_shown;
  logic                   aw_owed_q;

  // AW order, one table entry per AW shown on the bus
  logic                   aw_held_q;
  logic                   aw_new;
  owt_t                   order_id_q      [OWT_DEPTH];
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

  assign ar_fire = slc_mem_arvalid && mem_slc_arready;
  assign r_fire = mem_slc_rvalid && slc_mem_rready;
  assign aw_fire = slc_mem_awvalid && mem_slc_awready;
  assign b_fire = mem_slc_bvalid && slc_mem_bready;
  assign ar_entry = trk_t'(slc_mem_arid);
  assign r_entry = trk_t'(mem_slc_rid);
  assign aw_id = owt_t'(slc_mem_awid);
  assign b_id = owt_t'(mem_slc_bid);
  assign ar_line = slc_mem_araddr[ADDR_W-1:SET_LSB];
  assign b_vec = b_fire ? owt_vec_t'(1) << b_id : '0;
  assign aw_shown = slc_mem_awvalid ? owt_vec_t'(1) << aw_id : '0;

  assign res_read = tag_res_valid_s3 && tag_res_s3.mem_read;
  assign res_write = tag_res_valid_s3 && (tag_res_s3.victim_wb || tag_res_s3.mem_write);
  assign res_write_line = {
    tag_res_s3.victim_wb ? tag_res_s3.victim_tag : tag_res_s3.tag, tag_res_s3.set
  };
  assign res_source.to_slot = tag_res_s3.victim_wb;
  assign res_source.index = tag_res_s3.victim_wb ? trk_t'(tag_res_s3.wb_slot)
                                                 : trk_t'(tag_res_s3.entry);

  for (genvar i = 0; i < OWT_DEPTH; i++) begin : g_older
    assign res_write_older[i] = owt_live_q[i] && (owt_line_q[i] == res_write_line);
    assign owt_eligible[i]    = owt_live_q[i] && !owt_sent_q[i] && owt_filled_q[i]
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

  always_ff @(posedge clk) begin
    if (res_read) begin
      read_line_q[trk_t'(tag_res_s3.entry)] <= {tag_res_s3.tag, tag_res_s3.set};
    end
  end

  // ==========================================================================
  // Writes per table entry
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owt_live_q <= '0;
      owt_sent_q <= '0;
    end else begin
      owt_live_q <= (owt_live_q & ~b_vec) | (res_write ? table_alloc : '0);
      owt_sent_q <= (owt_sent_q & ~b_vec) | (aw_fire ? owt_vec_t'(1) << aw_id : '0);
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

    // AW register free cycles that an eligible write spends off the bus
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        owt_wait_q[i] <= '0;
      end else if (!owt_eligible[i] || (slc_mem_awvalid && (aw_id == owt_t'(i)))) begin
        owt_wait_q[i] <= '0;
      end else if ((!slc_mem_awvalid || mem_slc_awready) && (owt_wait_q[i] <= WAIT_W'(AW_BOUND))) begin
        owt_wait_q[i] <= owt_wait_q[i] + 1'b1;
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

  // ==========================================================================
  // Reads
  // ==========================================================================

  assert property (@(posedge clk) disable iff (!rst_n) ar_fire |-> ar_line == read_line_q[ar_entry])
  else $error("cghn_slc_mem: AR for another line than its read");

  assert property (@(posedge clk) disable iff (!rst_n) mem_lbf_rbeat_valid == r_fire_q)
  else $error("cghn_slc_mem: R beat lost or added on its way to the line buffer");

  assert property (@(posedge clk) disable iff (!rst_n)
    r_fire_q |-> (mem_lbf_rbeat_entry == r_entry_q) && (mem_lbf_rbeat_half == r_last_q)
        && (mem_lbf_rbeat_data === r_data_q))
  else $error("cghn_slc_mem: R beat written to the wrong entry, half or data");

  assert property (@(posedge clk) disable iff (!rst_n)
    mem_trk_rdone_valid == (r_fire_q && r_last_q))
  else $error("cghn_slc_mem: read done without its last beat, or lost");

  assert property (@(posedge clk) disable iff (!rst_n)
    mem_trk_rdone_valid |-> (mem_trk_rdone_entry == r_entry_q)
        && (mem_trk_rdone_resp == (r_error_q ? AXI_SLVERR : AXI_OKAY)))
  else $error("cghn_slc_mem: read done for the wrong entry or with the wrong response");

  // ==========================================================================
  // Writes
  // ==========================================================================

  for (genvar i = 0; i < OWT_DEPTH; i++) begin : g_bound
    assert property (@(posedge clk) disable iff (!rst_n) owt_wait_q[i] <= WAIT_W'(AW_BOUND))
    else $error("cghn_slc_mem: eligible write %0d not on AW within %0d free cycles", i, AW_BOUND);
  end

  assert property (@(posedge clk) disable iff (!rst_n) aw_owed_q |-> slc_mem_awvalid)
  else $error("cghn_slc_mem: AW register idle while a write may go");

  assert property (@(posedge clk) disable iff (!rst_n)
    wbeat_load |-> (load_count_q != '0) || aw_new)
  else $error("cghn_slc_mem: W beat loaded without an AW");

  assert property (@(posedge clk) disable iff (!rst_n)
    wbeat_load |-> (mem_lbf_wbeat_slot == load_source.to_slot)
        && (mem_lbf_wbeat_index == load_source.index) && (mem_lbf_wbeat_half == load_beat_q))
  else $error("cghn_slc_mem: W beat read from a source out of AW order");

  assert property (@(posedge clk) disable iff (!rst_n)
    slc_mem_wvalid |-> (slc_mem_wdata === wreg_data_q) && (slc_mem_wstrb === wreg_strb_q)
        && (slc_mem_wlast == wreg_last_q))
  else $error("cghn_slc_mem: W beat differs from the line buffer read");

  assert property (@(posedge clk) disable iff (!rst_n)
    mem_trk_bdone_valid == (b_fire_q && !owt_source_q[b_id_q].to_slot))
  else $error("cghn_slc_mem: request write done lost or added");

  assert property (@(posedge clk) disable iff (!rst_n)
    mem_trk_bdone_valid |-> (mem_trk_bdone_entry == owt_source_q[b_id_q].index)
        && (mem_trk_bdone_resp == (b_error_q ? AXI_SLVERR : AXI_OKAY)))
  else $error("cghn_slc_mem: write done for the wrong entry or with the wrong response");

  assert property (@(posedge clk) disable iff (!rst_n)
    mem_mnt_walk_bdone == (b_fire_q && owt_walk_q[b_id_q]))
  else $error("cghn_slc_mem: walk write-back B lost or added");

  assert property (@(posedge clk) disable iff (!rst_n)
    mem_reg_log_valid == (b_fire_q && owt_source_q[b_id_q].to_slot && b_error_q))
  else $error("cghn_slc_mem: write-back error not logged, or logged without one");

  assert property (@(posedge clk) disable iff (!rst_n)
    mem_reg_log_valid |-> (mem_reg_log_entry.cause == CAUSE_WRITEBACK)
        && (mem_reg_log_entry.addr[ADDR_W-1:SET_LSB] == owt_line_q[b_id_q]))
  else $error("cghn_slc_mem: write-back error logged with the wrong line");

endmodule
