// ============================================================================
// cghn_mem_w.sv : AW register, buffer reads and W register
// ============================================================================

module cghn_mem_w
  import cghn_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    input  inst_t                         soc_hn_instance,
    input  logic     [WR_TABLE_DEPTH-1:0] table_aw_eligible,
    input  line_t                         table_line              [WR_TABLE_DEPTH],
    input  trk_t                          table_trk               [WR_TABLE_DEPTH],
    output logic                          aw_take_valid,
    output logic     [       WR_ID_W-1:0] aw_take_id,
    output logic                          mem_dbuf_rd_valid,
    output dbuf_rd_t                      mem_dbuf_rd,
    input  logic                          dbuf_mem_rd_ready,
    input  logic                          dbuf_mem_rd_data_valid,
    input  data_t                         dbuf_mem_rd_data,
    output logic                          mem_trk_wr_drained_valid,
    output trk_t                          mem_trk_wr_drained_idx,
    output logic                          hn_axi_awvalid,
    input  logic                          axi_hn_awready,
    output logic     [      AXI_ID_W-1:0] hn_axi_awid,
    output addr_t                         hn_axi_awaddr,
    output logic     [               7:0] hn_axi_awlen,
    output logic     [               2:0] hn_axi_awsize,
    output logic     [               1:0] hn_axi_awburst,
    output logic                          hn_axi_wvalid,
    input  logic                          axi_hn_wready,
    output data_t                         hn_axi_wdata,
    output logic     [      DATA_W/8-1:0] hn_axi_wstrb,
    output logic                          hn_axi_wlast
);

  localparam int SPILL_DEPTH = 2;
  localparam int W_SLOTS = SPILL_DEPTH + 1;
  localparam int SLOT_COUNT_W = $clog2(W_SLOTS + 1);
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;

  typedef logic [WR_ID_W-1:0] wr_id_t;

  typedef struct packed {
    logic  last;
    data_t data;
  } w_beat_t;

  // The order FIFO holds one index per table entry and the spill is guarded
  // by the slot count, so neither refuses a push; the checker watches them.
  /* verilator lint_off UNUSEDSIGNAL */
  (* unused *)logic    [          WR_TABLE_DEPTH-1:0] aw_pick;
  logic                                   order_push_ready;
  (* unused *)logic    [$clog2(WR_TABLE_DEPTH+1)-1:0] order_count;
  logic                                   spill_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  // AW
  logic                                   aw_valid_q;
  wr_id_t                                 aw_id_q;
  addr_t                                  aw_addr_q;
  logic                                   aw_free;
  wr_id_t                                 aw_pick_id;

  // W order and buffer reads
  logic                                   order_valid;
  wr_id_t                                 order_head;
  logic                                   beat_q;
  logic                                   read_fire;
  logic                                   read_inflight_q;
  logic                                   read_last_q;
  logic    [            SLOT_COUNT_W-1:0] slots_used;
  logic                                   drained_valid_q;
  trk_t                                   drained_idx_q;

  // W data
  w_beat_t                                beat_in;
  logic                                   spill_push;
  logic                                   spill_valid;
  logic                                   spill_pop;
  w_beat_t                                spill_head;
  logic    [   $clog2(SPILL_DEPTH+1)-1:0] spill_count;
  logic                                   w_valid_q;
  w_beat_t                                w_q;
  logic                                   w_free;

  // ==========================================================================
  // AW register
  // ==========================================================================

  cghn_rr_arb #(
      .N(WR_TABLE_DEPTH)
  ) u_aw_arb (
      .clk          (clk),
      .rst_n        (rst_n),
      .arb_req      (table_aw_eligible),
      .arb_advance  (aw_take_valid),
      .arb_gnt      (aw_pick),
      .arb_gnt_index(aw_pick_id)
  );

  assign aw_free       = !aw_valid_q || axi_hn_awready;
  assign aw_take_valid = aw_free && (table_aw_eligible != '0);
  assign aw_take_id    = aw_pick_id;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_valid_q <= 1'b0;
    end else if (aw_free) begin
      aw_valid_q <= aw_take_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (aw_take_valid) begin
      aw_id_q   <= aw_pick_id;
      aw_addr_q <= line_to_addr(table_line[aw_pick_id], soc_hn_instance);
    end
  end

  assign hn_axi_awvalid = aw_valid_q;
  assign hn_axi_awid    = AXI_ID_W'(aw_id_q);
  assign hn_axi_awaddr  = aw_addr_q;
  assign hn_axi_awlen   = 8'(AXI_LEN);
  assign hn_axi_awsize  = 3'(AXI_SIZE);
  assign hn_axi_awburst = AXI_BURST_INCR;

  // ==========================================================================
  // W order
  // ==========================================================================

  // W data follows the order in which the AW register was loaded.
  cghn_fifo #(
      .DEPTH(WR_TABLE_DEPTH),
      .WIDTH(WR_ID_W)
  ) u_order (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(aw_take_valid),
      .push_ready(order_push_ready),
      .push_data (aw_pick_id),
      .pop_valid (order_valid),
      .pop_ready (read_fire && beat_q),
      .pop_data  (order_head),
      .count     (order_count)
  );

  // ==========================================================================
  // Buffer reads
  // ==========================================================================

  // A beat is read only when a W slot is sure to be free for it, counting
  // the read whose data is still on its way.
  assign slots_used = SLOT_COUNT_W'(w_valid_q) + SLOT_COUNT_W'(spill_count) +
      SLOT_COUNT_W'(read_inflight_q);

  assign mem_dbuf_rd_valid = order_valid && (slots_used < SLOT_COUNT_W'(W_SLOTS));
  assign mem_dbuf_rd.trk_idx = table_trk[order_head];
  assign mem_dbuf_rd.beat = beat_t'(beat_q);
  assign read_fire = mem_dbuf_rd_valid && dbuf_mem_rd_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_q <= 1'b0;
    end else if (read_fire) begin
      beat_q <= !beat_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_inflight_q <= 1'b0;
      read_last_q     <= 1'b0;
    end else begin
      read_inflight_q <= read_fire;
      read_last_q     <= read_fire && beat_q;
    end
  end

  // Drained once the last beat has left the buffer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drained_valid_q <= 1'b0;
    end else begin
      drained_valid_q <= read_fire && beat_q;
    end
  end

  always_ff @(posedge clk) begin
    if (read_fire && beat_q) begin
      drained_idx_q <= mem_dbuf_rd.trk_idx;
    end
  end

  assign mem_trk_wr_drained_valid = drained_valid_q;
  assign mem_trk_wr_drained_idx   = drained_idx_q;

  // ==========================================================================
  // W register
  // ==========================================================================

  // Returning data goes straight to the W register when it and the spill
  // are empty, else behind the spill.
  assign beat_in.last             = read_last_q;
  assign beat_in.data             = dbuf_mem_rd_data;
  assign w_free                   = !w_valid_q || axi_hn_wready;
  assign spill_pop                = w_free && spill_valid;
  assign spill_push               = dbuf_mem_rd_data_valid && (spill_valid || !w_free);

  cghn_fifo #(
      .DEPTH(SPILL_DEPTH),
      .WIDTH($bits(w_beat_t))
  ) u_spill (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(spill_push),
      .push_ready(spill_push_ready),
      .push_data (beat_in),
      .pop_valid (spill_valid),
      .pop_ready (spill_pop),
      .pop_data  (spill_head),
      .count     (spill_count)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_valid_q <= 1'b0;
    end else if (w_free) begin
      w_valid_q <= spill_valid || dbuf_mem_rd_data_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (w_free && (spill_valid || dbuf_mem_rd_data_valid)) begin
      w_q <= spill_valid ? spill_head : beat_in;
    end
  end

  assign hn_axi_wvalid = w_valid_q;
  assign hn_axi_wdata  = w_q.data;
  assign hn_axi_wstrb  = '1;
  assign hn_axi_wlast  = w_q.last;

endmodule
