// ============================================================================
// cghn_slc_mem_w.sv : AW register, W order and W register
// ============================================================================

module cghn_slc_mem_w
  import cghn_slc_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
    input  inst_t                 soc_slc_instance,
    input  logic  [OWT_DEPTH-1:0] table_aw_eligible,
    input  tag_t                  table_tag            [OWT_DEPTH],
    input  set_t                  table_set            [OWT_DEPTH],
    input  logic  [OWT_DEPTH-1:0] table_to_slot,
    input  trk_t                  table_index          [OWT_DEPTH],
    output logic                  aw_take_valid,
    output owt_t                  aw_take_id,
    output logic                  mem_lbf_wbeat_slot,
    output trk_t                  mem_lbf_wbeat_index,
    output logic                  mem_lbf_wbeat_half,
    input  data_t                 lbf_mem_wbeat_data,
    input  strb_t                 lbf_mem_wbeat_strb,
    output logic                  mem_tag_wb_free_valid,
    output wb_t                   mem_tag_wb_free_slot,
    output logic                  slc_mem_awvalid,
    input  logic                  mem_slc_awready,
    output logic  [ MEM_ID_W-1:0] slc_mem_awid,
    output addr_t                 slc_mem_awaddr,
    output logic  [          7:0] slc_mem_awlen,
    output logic  [          2:0] slc_mem_awsize,
    output logic  [          1:0] slc_mem_awburst,
    output logic                  slc_mem_wvalid,
    input  logic                  mem_slc_wready,
    output data_t                 slc_mem_wdata,
    output strb_t                 slc_mem_wstrb,
    output logic                  slc_mem_wlast
);

  localparam logic [7:0] AXI_LEN_LINE = 8'd1;

  // Source of a write's beats: a write-back slot or a tracker entry
  typedef struct packed {
    logic to_slot;
    trk_t index;
  } source_t;

  localparam int unsigned SOURCE_W = $bits(source_t);

  // AW
  logic                              aw_valid_q;
  owt_t                              aw_id_q;
  addr_t                             aw_addr_q;
  logic                              aw_free;
  owt_t                              aw_pick;
  source_t                           aw_source;
  // The order queue holds one source per table entry, so it is never full;
  // the checker watches push_ready.
  /* verilator lint_off UNUSEDSIGNAL */
  (* unused *)logic    [          OWT_DEPTH-1:0] aw_pick_onehot;
  (* unused *)logic                              order_push_ready;
  (* unused *)logic    [$clog2(OWT_DEPTH+1)-1:0] order_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // W
  logic                              order_valid;
  logic    [           SOURCE_W-1:0] order_word;
  source_t                           order_head;
  logic                              beat_q;
  logic                              w_free;
  logic                              w_load;
  logic                              w_valid_q;
  data_t                             w_data_q;
  strb_t                             w_strb_q;
  logic                              w_last_q;
  logic                              wb_free_valid_q;
  wb_t                               wb_free_slot_q;

  // ==========================================================================
  // AW register
  // ==========================================================================

  cghn_rr_arb #(
      .N(OWT_DEPTH)
  ) u_aw_arb (
      .clk          (clk),
      .rst_n        (rst_n),
      .arb_req      (table_aw_eligible),
      .arb_advance  (aw_take_valid),
      .arb_gnt      (aw_pick_onehot),
      .arb_gnt_index(aw_pick)
  );

  assign aw_free           = !aw_valid_q || mem_slc_awready;
  assign aw_take_valid     = aw_free && (table_aw_eligible != '0);
  assign aw_take_id        = aw_pick;
  assign aw_source.to_slot = table_to_slot[aw_pick];
  assign aw_source.index   = table_index[aw_pick];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_valid_q <= 1'b0;
    end else if (aw_free) begin
      aw_valid_q <= aw_take_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (aw_take_valid) begin
      aw_id_q   <= aw_pick;
      aw_addr_q <= line_addr(table_tag[aw_pick], table_set[aw_pick], soc_slc_instance);
    end
  end

  assign slc_mem_awvalid = aw_valid_q;
  assign slc_mem_awid    = MEM_ID_W'(aw_id_q);
  assign slc_mem_awaddr  = aw_addr_q;
  assign slc_mem_awlen   = AXI_LEN_LINE;
  assign slc_mem_awsize  = AXI_SIZE_32;
  assign slc_mem_awburst = AXI_BURST_INCR;

  // ==========================================================================
  // W order
  // ==========================================================================

  // W beats follow the order in which the AW register was loaded.
  cghn_fifo #(
      .DEPTH(OWT_DEPTH),
      .WIDTH(SOURCE_W)
  ) u_order (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(aw_take_valid),
      .push_ready(order_push_ready),
      .push_data (aw_source),
      .pop_valid (order_valid),
      .pop_ready (w_load && beat_q),
      .pop_data  (order_word),
      .count     (order_count)
  );

  assign order_head          = order_word;

  // ==========================================================================
  // W register
  // ==========================================================================

  // The line buffer is read in the cycle the W register loads. A slot gives
  // all strobes set, an entry its own.
  assign mem_lbf_wbeat_slot  = order_head.to_slot;
  assign mem_lbf_wbeat_index = order_head.index;
  assign mem_lbf_wbeat_half  = beat_q;

  assign w_free              = !w_valid_q || mem_slc_wready;
  assign w_load              = w_free && order_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_q <= 1'b0;
    end else if (w_load) begin
      beat_q <= !beat_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_valid_q <= 1'b0;
    end else if (w_free) begin
      w_valid_q <= order_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (w_load) begin
      w_data_q <= lbf_mem_wbeat_data;
      w_strb_q <= lbf_mem_wbeat_strb;
      w_last_q <= beat_q;
    end
  end

  assign slc_mem_wvalid = w_valid_q;
  assign slc_mem_wdata  = w_data_q;
  assign slc_mem_wstrb  = w_strb_q;
  assign slc_mem_wlast  = w_last_q;

  // ==========================================================================
  // Slot release
  // ==========================================================================

  // A slot is free once its second beat is in the W register.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_free_valid_q <= 1'b0;
    end else begin
      wb_free_valid_q <= w_load && beat_q && order_head.to_slot;
    end
  end

  always_ff @(posedge clk) begin
    if (w_load && beat_q) begin
      wb_free_slot_q <= wb_t'(order_head.index);
    end
  end

  assign mem_tag_wb_free_valid = wb_free_valid_q;
  assign mem_tag_wb_free_slot  = wb_free_slot_q;

endmodule
