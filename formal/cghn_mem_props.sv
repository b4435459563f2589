// ============================================================================
// cghn_mem_props.sv : memory port write ordering and hazard properties
// ============================================================================

module cghn_mem_props
  import cghn_pkg::*;
(
    input logic                      clk,
    input logic                      rst_n,
    input logic                      sf_mem_rd_valid,
    input mem_req_t                  sf_mem_rd,
    input logic                      sf_rd_taken,
    input logic                      trk_mem_rd_valid,
    input mem_req_t                  trk_mem_rd,
    input logic                      mem_trk_rd_ready,
    input logic                      trk_mem_wr_valid,
    input mem_wr_t                   trk_mem_wr,
    input logic                      mem_trk_wr_ready,
    input logic                      trk_mem_flush_valid,
    input mem_req_t                  trk_mem_flush,
    input logic                      mem_trk_flush_ready,
    input logic                      mem_trk_flush_done_valid,
    input mem_flush_done_t           mem_trk_flush_done,
    input logic                      mem_dbuf_rd_valid,
    input dbuf_rd_t                  mem_dbuf_rd,
    input logic                      dbuf_mem_rd_ready,
    input logic                      dbuf_mem_rd_data_valid,
    input data_t                     dbuf_mem_rd_data,
    input logic                      hn_axi_arvalid,
    input logic                      axi_hn_arready,
    input addr_t                     hn_axi_araddr,
    input logic                      hn_axi_awvalid,
    input logic                      axi_hn_awready,
    input logic [AXI_ID_W-1:0]       hn_axi_awid,
    input addr_t                     hn_axi_awaddr,
    input logic                      hn_axi_wvalid,
    input logic                      axi_hn_wready,
    input data_t                     hn_axi_wdata,
    input logic                      hn_axi_wlast,
    input logic                      axi_hn_bvalid,
    input logic                      hn_axi_bready,
    input logic [AXI_ID_W-1:0]       axi_hn_bid,
    input logic [WR_TABLE_DEPTH-1:0] table_valid,
    input line_t                     table_line               [WR_TABLE_DEPTH],
    input trk_t                      table_trk                [WR_TABLE_DEPTH],
    input logic                      aw_take_valid,
    input logic [ WR_ID_W-1:0]       aw_take_id
);

  localparam int TAG_BITS = TRK_W + BEAT_W;
  localparam int OPEN_W = $clog2(WR_TABLE_DEPTH + 1);
  localparam int READS_W = $clog2(TRK_DEPTH + 3);

  // Lines that differ only in these low bits, as equality is all the port
  // does with a line
  localparam int SMALL_LINE_W = 2;

  typedef logic [WR_TABLE_DEPTH-1:0] wr_vec_t;
  typedef logic [WR_ID_W-1:0] wr_id_t;
  typedef logic [TAG_BITS-1:0] tag_t;

  logic                first_q;
  line_t               watch_line;

  // Left undriven, so the solver chooses it freely in every cycle
  logic                watch_pick;

  // Handshakes
  logic                ar_fire;
  logic                aw_fire;
  logic                w_fire;
  logic                b_fire;
  logic                wr_fire;
  logic                trk_rd_fire;
  logic                flush_fire;
  logic                read_fire;
  line_t               ar_line;
  line_t               aw_line;
  wr_id_t              aw_id;
  wr_id_t              b_id;
  logic                ar_on_watch;
  logic                aw_on_watch;
  logic                b_on_watch;
  wr_vec_t             table_on_watch;

  // Reads of the watched line inside the port, and all reads
  logic [ READS_W-1:0] reads_q;
  logic [ READS_W-1:0] watch_reads_q;

  // Writes to the watched line with AW sent and no BRESP yet
  logic [  OPEN_W-1:0] watch_open_q;

  // AXI slave view of each write ID
  wr_vec_t             aw_sent_q;
  wr_vec_t             w_done_q;
  wr_vec_t             b_seen_q;
  wr_vec_t             b_now;

  // W order, one table ID per loaded AW
  wr_id_t              order_id_q   [WR_TABLE_DEPTH];
  trk_t                order_trk_q  [WR_TABLE_DEPTH];
  logic [ WR_ID_W-1:0] order_head_q;
  logic [ WR_ID_W-1:0] order_tail_q;
  logic                w_beat_q;
  tag_t                w_tag;

  // Buffer reads in flight
  logic                read_q;
  tag_t                read_tag_q;

  // Watched flush
  logic                flush_live_q;
  trk_t                flush_trk_q;
  logic [  OPEN_W-1:0] flush_wait_q;
  trk_vec_t            flush_pending_q;
  logic                flush_mark;

  assign ar_fire     = hn_axi_arvalid && axi_hn_arready;
  assign aw_fire     = hn_axi_awvalid && axi_hn_awready;
  assign w_fire      = hn_axi_wvalid && axi_hn_wready;
  assign b_fire      = axi_hn_bvalid && hn_axi_bready;
  assign wr_fire     = trk_mem_wr_valid && mem_trk_wr_ready;
  assign trk_rd_fire = trk_mem_rd_valid && mem_trk_rd_ready;
  assign flush_fire  = trk_mem_flush_valid && mem_trk_flush_ready;
  assign read_fire   = mem_dbuf_rd_valid && dbuf_mem_rd_ready;
  assign ar_line     = addr_to_line(hn_axi_araddr);
  assign aw_line     = addr_to_line(hn_axi_awaddr);
  assign aw_id       = wr_id_t'(hn_axi_awid);
  assign b_id        = wr_id_t'(axi_hn_bid);
  assign ar_on_watch = ar_fire && (ar_line == watch_line);
  assign aw_on_watch = aw_fire && (aw_line == watch_line);
  assign b_on_watch  = b_fire && (table_line[b_id] == watch_line);
  assign w_tag       = hn_axi_wdata[TAG_BITS-1:0];

  for (genvar i = 0; i < WR_TABLE_DEPTH; i++) begin : g_table_watch
    assign table_on_watch[i] = table_valid[i] && (table_line[i] == watch_line);
    assign b_now[i]          = b_fire && (b_id == wr_id_t'(i));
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
    watch_line <= watch_line;
  end

  // ==========================================================================
  // Environment
  // ==========================================================================

  // Lines are drawn from a few, and every group takes only the assumptions
  // that its properties need, to keep each cone of influence small.
  always_comb begin
    assume (rst_n == !first_q);
    assume (watch_line[LINE_W-1:SMALL_LINE_W] == '0);
    if (rst_n) begin
      assume (sf_mem_rd.line[LINE_W-1:SMALL_LINE_W] == '0);
      assume (trk_mem_rd.line[LINE_W-1:SMALL_LINE_W] == '0);
      assume (trk_mem_wr.line[LINE_W-1:SMALL_LINE_W] == '0);
      assume (trk_mem_flush.line[LINE_W-1:SMALL_LINE_W] == '0);
    end
  end

  // The tracker keeps at most TRK_DEPTH reads in the port and sends no write
  // to a line whose read waits for AR or arrives in the same cycle.
`ifndef CGHN_FORMAL_WRITES_ONLY
  always_comb begin
    if (rst_n) begin
      assume (!sf_mem_rd_valid || (32'(reads_q) < TRK_DEPTH));
      assume (!trk_mem_rd_valid || (32'(reads_q) < TRK_DEPTH));
      assume (!(trk_mem_wr_valid && (trk_mem_wr.line == watch_line))
              || ((watch_reads_q == '0) && !(sf_mem_rd_valid && (sf_mem_rd.line == watch_line))
                  && !(trk_mem_rd_valid && (trk_mem_rd.line == watch_line))));
    end
  end
`endif

  // The tracker reuses no flush index before its completion. The buffer
  // answers a read in the next cycle with the beat tagged by index and beat
  // number. The slave answers each ID once, after its AW and its last W beat.
`ifndef CGHN_FORMAL_READS_ONLY
  always_comb begin
    if (rst_n) begin
      assume (!trk_mem_flush_valid || !flush_pending_q[trk_mem_flush.trk_idx]);
      assume (dbuf_mem_rd_data_valid == read_q);
      assume (!read_q || (dbuf_mem_rd_data[TAG_BITS-1:0] == read_tag_q));
      assume (!axi_hn_bvalid || ((32'(axi_hn_bid) < WR_TABLE_DEPTH)
                                 && aw_sent_q[b_id] && w_done_q[b_id]));
    end
  end
`endif

  // ==========================================================================
  // Reads in the port
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reads_q       <= '0;
      watch_reads_q <= '0;
    end else begin
      reads_q <= reads_q + READS_W'(sf_mem_rd_valid) + READS_W'(trk_rd_fire) - READS_W'(ar_fire);
      watch_reads_q <= watch_reads_q
          + READS_W'(sf_mem_rd_valid && (sf_mem_rd.line == watch_line))
          + READS_W'(trk_rd_fire && (trk_mem_rd.line == watch_line))
          - READS_W'(ar_on_watch);
    end
  end

  // ==========================================================================
  // Writes on the bus
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watch_open_q <= '0;
    end else begin
      watch_open_q <= watch_open_q + OPEN_W'(aw_on_watch) - OPEN_W'(b_on_watch);
    end
  end

  // Table entries whose BRESP has been taken but not yet released
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_seen_q <= '0;
    end else begin
      b_seen_q <= (b_seen_q | b_now) & table_valid;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_sent_q <= '0;
      w_done_q  <= '0;
    end else begin
      for (int i = 0; i < WR_TABLE_DEPTH; i++) begin
        if (b_fire && (b_id == wr_id_t'(i))) begin
          aw_sent_q[i] <= 1'b0;
          w_done_q[i]  <= 1'b0;
        end else begin
          if (aw_fire && (aw_id == wr_id_t'(i))) begin
            aw_sent_q[i] <= 1'b1;
          end
          if (w_fire && hn_axi_wlast && (order_id_q[order_head_q] == wr_id_t'(i))) begin
            w_done_q[i] <= 1'b1;
          end
        end
      end
    end
  end

  // ==========================================================================
  // W order
  // ==========================================================================

  // Each loaded AW owes two W beats, read from its buffer line in beat order.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_head_q <= '0;
      order_tail_q <= '0;
      w_beat_q     <= 1'b0;
    end else begin
      if (aw_take_valid) begin
        order_tail_q <= order_tail_q + 1'b1;
      end
      if (w_fire) begin
        w_beat_q <= !w_beat_q;
      end
      if (w_fire && w_beat_q) begin
        order_head_q <= order_head_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (aw_take_valid) begin
      order_id_q[order_tail_q]  <= aw_take_id;
      order_trk_q[order_tail_q] <= table_trk[aw_take_id];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_q <= 1'b0;
    end else begin
      read_q <= read_fire;
    end
  end

  always_ff @(posedge clk) begin
    if (read_fire) begin
      read_tag_q <= {mem_dbuf_rd.trk_idx, mem_dbuf_rd.beat};
    end
  end

  // ==========================================================================
  // Watched flush
  // ==========================================================================

  assign flush_mark = flush_fire && watch_pick && !flush_live_q
                   && (trk_mem_flush.line == watch_line);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_pending_q <= '0;
    end else begin
      for (int i = 0; i < TRK_DEPTH; i++) begin
        if (flush_fire && (trk_mem_flush.trk_idx == trk_t'(i))) begin
          flush_pending_q[i] <= 1'b1;
        end else if (mem_trk_flush_done_valid && (mem_trk_flush_done.trk_idx == trk_t'(i))) begin
          flush_pending_q[i] <= 1'b0;
        end
      end
    end
  end

  // The watched flush waits for every write to its line already accepted.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_live_q <= 1'b0;
      flush_wait_q <= '0;
    end else if (flush_mark) begin
      flush_live_q <= 1'b1;
      flush_wait_q <= OPEN_W'($countones(table_on_watch & ~b_seen_q & ~b_now));
    end else begin
      if (mem_trk_flush_done_valid && (mem_trk_flush_done.trk_idx == flush_trk_q)) begin
        flush_live_q <= 1'b0;
      end
      if (flush_live_q && b_on_watch && (flush_wait_q != '0)) begin
        flush_wait_q <= flush_wait_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (flush_mark) begin
      flush_trk_q <= trk_mem_flush.trk_idx;
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  // Read-side and write-side groups are proved separately to keep each
  // cone of influence small.
`ifndef CGHN_FORMAL_WRITES_ONLY
  always_comb begin
    if (rst_n) begin
      // No AR to a line in the outstanding-write table
      assert (!ar_on_watch || (table_on_watch == '0));

      // A decide-stage read is never refused
      assert (!sf_mem_rd_valid || sf_rd_taken);
    end
  end
`endif

`ifndef CGHN_FORMAL_READS_ONLY
  always_comb begin
    if (rst_n) begin
      // No AW to a line with an earlier write not yet answered
      assert (!aw_on_watch || (watch_open_q == '0));

      // W beats in AW order, each line's beats in order
      assert (!w_fire || (hn_axi_wlast == w_beat_q));
      assert (!w_fire || (order_head_q != order_tail_q));
      assert (!w_fire || (w_tag == {order_trk_q[order_head_q], w_beat_q}));

      // Flush only after every earlier write to its line got BRESP
      assert (!(flush_live_q && mem_trk_flush_done_valid
                && (mem_trk_flush_done.trk_idx == flush_trk_q)) || (flush_wait_q == '0));
    end
  end
`endif

endmodule

bind cghn_mem cghn_mem_props u_cghn_mem_props (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .sf_mem_rd_valid         (sf_mem_rd_valid),
    .sf_mem_rd               (sf_mem_rd),
    .sf_rd_taken             (!u_ar.late_valid_q || u_ar.new_taken),
    .trk_mem_rd_valid        (trk_mem_rd_valid),
    .trk_mem_rd              (trk_mem_rd),
    .mem_trk_rd_ready        (mem_trk_rd_ready),
    .trk_mem_wr_valid        (trk_mem_wr_valid),
    .trk_mem_wr              (trk_mem_wr),
    .mem_trk_wr_ready        (mem_trk_wr_ready),
    .trk_mem_flush_valid     (trk_mem_flush_valid),
    .trk_mem_flush           (trk_mem_flush),
    .mem_trk_flush_ready     (mem_trk_flush_ready),
    .mem_trk_flush_done_valid(mem_trk_flush_done_valid),
    .mem_trk_flush_done      (mem_trk_flush_done),
    .mem_dbuf_rd_valid       (mem_dbuf_rd_valid),
    .mem_dbuf_rd             (mem_dbuf_rd),
    .dbuf_mem_rd_ready       (dbuf_mem_rd_ready),
    .dbuf_mem_rd_data_valid  (dbuf_mem_rd_data_valid),
    .dbuf_mem_rd_data        (dbuf_mem_rd_data),
    .hn_axi_arvalid          (hn_axi_arvalid),
    .axi_hn_arready          (axi_hn_arready),
    .hn_axi_araddr           (hn_axi_araddr),
    .hn_axi_awvalid          (hn_axi_awvalid),
    .axi_hn_awready          (axi_hn_awready),
    .hn_axi_awid             (hn_axi_awid),
    .hn_axi_awaddr           (hn_axi_awaddr),
    .hn_axi_wvalid           (hn_axi_wvalid),
    .axi_hn_wready           (axi_hn_wready),
    .hn_axi_wdata            (hn_axi_wdata),
    .hn_axi_wlast            (hn_axi_wlast),
    .axi_hn_bvalid           (axi_hn_bvalid),
    .hn_axi_bready           (hn_axi_bready),
    .axi_hn_bid              (axi_hn_bid),
    .table_valid             (table_valid),
    .table_line              (table_line),
    .table_trk               (table_trk),
    .aw_take_valid           (aw_take_valid),
    .aw_take_id              (aw_take_id)
);
