// ============================================================================
// cghn_mem_formal_sva.sv : memory port write ordering properties
// ============================================================================

// The disable iff in these checkers samples the asynchronous reset.
/* verilator lint_off SYNCASYNCNET */

module cghn_mem_formal_sva
  import cghn_pkg::*;
(
    input logic                                 clk,
    input logic                                 rst_n,
    input logic                                 trk_mem_flush_valid,
    input mem_req_t                             trk_mem_flush,
    input logic                                 mem_trk_flush_ready,
    input logic                                 mem_trk_flush_done_valid,
    // Only the table index bits of the IDs and the flush index are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input mem_flush_done_t                      mem_trk_flush_done,
    input logic                                 mem_dbuf_rd_valid,
    input dbuf_rd_t                             mem_dbuf_rd,
    input logic                                 dbuf_mem_rd_ready,
    input logic                                 dbuf_mem_rd_data_valid,
    input data_t                                dbuf_mem_rd_data,
    input logic                                 hn_axi_arvalid,
    input logic                                 axi_hn_arready,
    input addr_t                                hn_axi_araddr,
    input logic                                 hn_axi_awvalid,
    input logic                                 axi_hn_awready,
    input logic            [      AXI_ID_W-1:0] hn_axi_awid,
    input logic            [      AXI_ID_W-1:0] axi_hn_bid,
    /* verilator lint_on UNUSEDSIGNAL */
    input addr_t                                hn_axi_awaddr,
    input logic                                 hn_axi_wvalid,
    input logic                                 axi_hn_wready,
    input data_t                                hn_axi_wdata,
    input logic                                 hn_axi_wlast,
    input logic                                 axi_hn_bvalid,
    input logic                                 hn_axi_bready,
    input logic            [WR_TABLE_DEPTH-1:0] table_valid,
    input line_t                                table_line              [WR_TABLE_DEPTH],
    input trk_t                                 table_trk               [WR_TABLE_DEPTH],
    input logic                                 aw_take_valid,
    input logic            [       WR_ID_W-1:0] aw_take_id
);

  localparam int DATA_DEPTH = 4;
  localparam int DATA_PTR_W = 2;

  typedef logic [WR_TABLE_DEPTH-1:0] wr_vec_t;
  typedef logic [WR_ID_W-1:0] wr_id_t;

  logic                      ar_fire;
  logic                      aw_fire;
  logic                      w_fire;
  logic                      b_fire;
  logic                      flush_fire;
  logic                      read_fire;
  line_t                     ar_line;
  line_t                     aw_line;
  wr_id_t                    aw_id;
  wr_id_t                    b_id;
  wr_vec_t                   b_now;
  wr_vec_t                   ar_match;
  wr_vec_t                   aw_match;
  wr_vec_t                   flush_match;

  // AW sent and BRESP not yet taken, per table entry
  wr_vec_t                   open_q;
  wr_vec_t                   b_seen_q;

  // Buffer read and W order, one table entry per loaded AW
  trk_t                      order_trk_q  [WR_TABLE_DEPTH];
  wr_id_t                    read_head_q;
  wr_id_t                    order_tail_q;
  logic                      read_beat_q;
  logic                      w_beat_q;

  // Buffer data on its way to W
  data_t                     data_q       [    DATA_DEPTH];
  logic     [DATA_PTR_W-1:0] data_head_q;
  logic     [DATA_PTR_W-1:0] data_tail_q;

  // Writes each pending flush still waits for
  wr_vec_t                   flush_wait_q [     TRK_DEPTH];
  trk_vec_t                  flush_live_q;

  assign ar_fire    = hn_axi_arvalid && axi_hn_arready;
  assign aw_fire    = hn_axi_awvalid && axi_hn_awready;
  assign w_fire     = hn_axi_wvalid && axi_hn_wready;
  assign b_fire     = axi_hn_bvalid && hn_axi_bready;
  assign flush_fire = trk_mem_flush_valid && mem_trk_flush_ready;
  assign read_fire  = mem_dbuf_rd_valid && dbuf_mem_rd_ready;
  assign ar_line    = addr_to_line(hn_axi_araddr);
  assign aw_line    = addr_to_line(hn_axi_awaddr);
  assign aw_id      = wr_id_t'(hn_axi_awid);
  assign b_id       = wr_id_t'(axi_hn_bid);

  for (genvar i = 0; i < WR_TABLE_DEPTH; i++) begin : g_entry
    assign b_now[i]       = b_fire && (b_id == wr_id_t'(i));
    assign ar_match[i]    = table_valid[i] && (table_line[i] == ar_line);
    assign aw_match[i]    = open_q[i] && (table_line[i] == aw_line);
    assign flush_match[i] = table_valid[i] && (table_line[i] == trk_mem_flush.line);
  end

  // ==========================================================================
  // Open writes
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q   <= '0;
      b_seen_q <= '0;
    end else begin
      open_q   <= (open_q & ~b_now) | (aw_fire ? wr_vec_t'(1) << aw_id : '0);
      b_seen_q <= (b_seen_q | b_now) & table_valid;
    end
  end

  // ==========================================================================
  // Buffer read and W order
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_head_q  <= '0;
      order_tail_q <= '0;
      read_beat_q  <= 1'b0;
      w_beat_q     <= 1'b0;
    end else begin
      if (aw_take_valid) begin
        order_tail_q <= order_tail_q + 1'b1;
      end
      if (read_fire) begin
        read_beat_q <= !read_beat_q;
      end
      if (read_fire && read_beat_q) begin
        read_head_q <= read_head_q + 1'b1;
      end
      if (w_fire) begin
        w_beat_q <= !w_beat_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (aw_take_valid) begin
      order_trk_q[order_tail_q] <= table_trk[aw_take_id];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_head_q <= '0;
      data_tail_q <= '0;
    end else begin
      if (dbuf_mem_rd_data_valid) begin
        data_tail_q <= data_tail_q + 1'b1;
      end
      if (w_fire) begin
        data_head_q <= data_head_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (dbuf_mem_rd_data_valid) begin
      data_q[data_tail_q] <= dbuf_mem_rd_data;
    end
  end

  // ==========================================================================
  // Flush waits
  // ==========================================================================

  for (genvar t = 0; t < TRK_DEPTH; t++) begin : g_flush
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        flush_live_q[t] <= 1'b0;
        flush_wait_q[t] <= '0;
      end else if (flush_fire && (trk_mem_flush.trk_idx == trk_t'(t))) begin
        flush_live_q[t] <= 1'b1;
        flush_wait_q[t] <= flush_match & ~b_seen_q & ~b_now;
      end else begin
        if (mem_trk_flush_done_valid && (mem_trk_flush_done.trk_idx == trk_t'(t))) begin
          flush_live_q[t] <= 1'b0;
        end
        flush_wait_q[t] <= flush_wait_q[t] & ~b_now;
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  assert property (@(posedge clk) disable iff (!rst_n) ar_fire |-> ar_match == '0)
  else $error("cghn_mem: AR to a line in the outstanding-write table");

  assert property (@(posedge clk) disable iff (!rst_n)
    aw_fire |-> (aw_match & ~(wr_vec_t'(1) << aw_id)) == '0)
  else $error("cghn_mem: AW to a line with an earlier write not answered");

  assert property (@(posedge clk) disable iff (!rst_n)
    read_fire |-> read_head_q != order_tail_q
                  && mem_dbuf_rd.trk_idx == order_trk_q[read_head_q]
                  && mem_dbuf_rd.beat == beat_t'(read_beat_q))
  else $error("cghn_mem: buffer read out of AW order");

  assert property (@(posedge clk) disable iff (!rst_n)
    w_fire |-> data_head_q != data_tail_q
               && hn_axi_wdata == data_q[data_head_q]
               && hn_axi_wlast == w_beat_q)
  else $error("cghn_mem: W beat out of order");

  assert property (@(posedge clk) disable iff (!rst_n)
    mem_trk_flush_done_valid |-> flush_live_q[mem_trk_flush_done.trk_idx]
                                 && flush_wait_q[mem_trk_flush_done.trk_idx] == '0)
  else $error("cghn_mem: flush done before an earlier write got BRESP");

endmodule

/* verilator lint_on SYNCASYNCNET */
