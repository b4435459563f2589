// ============================================================================
// cghn_mem_chk.sv : assertions for the memory port
// ============================================================================

module cghn_mem_chk
  import cghn_pkg::*;
(
    input logic                                 clk,
    input logic                                 rst_n,
    input inst_t                                soc_hn_instance,
    input logic                                 sf_mem_rd_valid,
    input mem_req_t                             sf_mem_rd,
    input logic                                 sf_rd_taken,
    input logic                                 trk_mem_rd_valid,
    input mem_req_t                             trk_mem_rd,
    input logic                                 mem_trk_rd_ready,
    input logic                                 trk_mem_wr_valid,
    input mem_wr_t                              trk_mem_wr,
    input logic                                 mem_trk_wr_ready,
    input logic                                 trk_mem_flush_valid,
    input mem_req_t                             trk_mem_flush,
    input logic                                 mem_trk_flush_ready,
    input logic                                 mem_trk_rd_done_valid,
    input mem_rd_done_t                         mem_trk_rd_done,
    input logic                                 mem_trk_wr_drained_valid,
    input trk_t                                 mem_trk_wr_drained_idx,
    input logic                                 mem_trk_flush_done_valid,
    input mem_flush_done_t                      mem_trk_flush_done,
    input logic                                 mem_dbuf_wr_valid,
    input dbuf_wr_t                             mem_dbuf_wr,
    input logic                                 dbuf_mem_wr_ready,
    input logic                                 mem_dbuf_rd_valid,
    input dbuf_rd_t                             mem_dbuf_rd,
    input logic                                 dbuf_mem_rd_ready,
    input logic                                 dbuf_mem_rd_data_valid,
    input logic                                 hn_axi_arvalid,
    input logic                                 axi_hn_arready,
    input logic            [      AXI_ID_W-1:0] hn_axi_arid,
    input addr_t                                hn_axi_araddr,
    input logic            [               7:0] hn_axi_arlen,
    input logic            [               2:0] hn_axi_arsize,
    input logic            [               1:0] hn_axi_arburst,
    input logic                                 axi_hn_rvalid,
    input logic                                 hn_axi_rready,
    input logic            [      AXI_ID_W-1:0] axi_hn_rid,
    input logic                                 axi_hn_rlast,
    input logic                                 hn_axi_awvalid,
    input logic                                 axi_hn_awready,
    input logic            [      AXI_ID_W-1:0] hn_axi_awid,
    input addr_t                                hn_axi_awaddr,
    input logic            [               7:0] hn_axi_awlen,
    input logic            [               2:0] hn_axi_awsize,
    input logic            [               1:0] hn_axi_awburst,
    input logic                                 hn_axi_wvalid,
    input logic                                 axi_hn_wready,
    input data_t                                hn_axi_wdata,
    input logic            [      DATA_W/8-1:0] hn_axi_wstrb,
    input logic                                 hn_axi_wlast,
    input logic                                 axi_hn_bvalid,
    input logic                                 hn_axi_bready,
    input logic            [      AXI_ID_W-1:0] axi_hn_bid,
    input logic                                 mem_fen_synd_valid,
    input synd_t                                mem_fen_synd,
    input logic                                 fen_mem_synd_ready,
    input logic            [WR_TABLE_DEPTH-1:0] table_valid,
    input line_t                                table_line              [WR_TABLE_DEPTH],
    input logic            [WR_TABLE_DEPTH-1:0] table_aw_eligible,
    input logic                                 aw_take_valid,
    input logic            [       WR_ID_W-1:0] aw_take_id,
    input logic                                 order_push_ready,
    input logic                                 spill_push,
    input logic                                 spill_push_ready
);

  // The disable iff samples the asynchronous reset, not a flop input.
  /* verilator lint_off SYNCASYNCNET */

  localparam logic [1:0] AXI_BURST_INCR = 2'b01;
  localparam int COUNT_W = 32;

  typedef logic [WR_TABLE_DEPTH-1:0] wr_vec_t;

  logic                   ar_fire;
  logic                   r_fire;
  logic                   aw_fire;
  logic                   w_fire;
  logic                   b_fire;
  logic                   trk_rd_fire;
  logic                   wr_fire;
  logic                   flush_fire;
  line_t                  ar_line;
  line_t                  aw_line;
  trk_t                   r_id;
  logic     [WR_ID_W-1:0] b_id;
  logic     [WR_ID_W-1:0] aw_id;

  // Shadow state
  trk_vec_t               rd_req_live_q;
  trk_vec_t               rd_axi_live_q;
  trk_vec_t               rd_beat_q;
  trk_vec_t               wr_live_q;
  trk_vec_t               flush_live_q;
  wr_vec_t                aw_live_q;
  line_t                  aw_line_q       [WR_TABLE_DEPTH];
  logic     [COUNT_W-1:0] aw_count_q;
  logic     [COUNT_W-1:0] w_burst_count_q;
  logic     [COUNT_W-1:0] b_count_q;
  logic                   w_beat_q;
  logic                   ar_in_table;
  logic                   ar_in_flight;
  logic                   aw_in_flight;

  assign ar_fire     = hn_axi_arvalid && axi_hn_arready;
  assign r_fire      = axi_hn_rvalid && hn_axi_rready;
  assign aw_fire     = hn_axi_awvalid && axi_hn_awready;
  assign w_fire      = hn_axi_wvalid && axi_hn_wready;
  assign b_fire      = axi_hn_bvalid && hn_axi_bready;
  assign trk_rd_fire = trk_mem_rd_valid && mem_trk_rd_ready;
  assign wr_fire     = trk_mem_wr_valid && mem_trk_wr_ready;
  assign flush_fire  = trk_mem_flush_valid && mem_trk_flush_ready;
  assign ar_line     = addr_to_line(hn_axi_araddr);
  assign aw_line     = addr_to_line(hn_axi_awaddr);
  assign r_id        = trk_t'(axi_hn_rid);
  assign b_id        = WR_ID_W'(axi_hn_bid);
  assign aw_id       = WR_ID_W'(hn_axi_awid);

  // ==========================================================================
  // Shadow state
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_req_live_q <= '0;
    end else begin
      if (mem_trk_rd_done_valid) begin
        rd_req_live_q[mem_trk_rd_done.trk_idx] <= 1'b0;
      end
      if (sf_mem_rd_valid) begin
        rd_req_live_q[sf_mem_rd.trk_idx] <= 1'b1;
      end
      if (trk_rd_fire) begin
        rd_req_live_q[trk_mem_rd.trk_idx] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_axi_live_q <= '0;
      rd_beat_q     <= '0;
    end else begin
      if (r_fire) begin
        rd_beat_q[r_id] <= !axi_hn_rlast;
        if (axi_hn_rlast) begin
          rd_axi_live_q[r_id] <= 1'b0;
        end
      end
      if (ar_fire) begin
        rd_axi_live_q[hn_axi_arid] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_live_q    <= '0;
      flush_live_q <= '0;
    end else begin
      if (mem_trk_wr_drained_valid) begin
        wr_live_q[mem_trk_wr_drained_idx] <= 1'b0;
      end
      if (wr_fire) begin
        wr_live_q[trk_mem_wr.trk_idx] <= 1'b1;
      end
      if (mem_trk_flush_done_valid) begin
        flush_live_q[mem_trk_flush_done.trk_idx] <= 1'b0;
      end
      if (flush_fire) begin
        flush_live_q[trk_mem_flush.trk_idx] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_live_q <= '0;
    end else begin
      if (b_fire) begin
        aw_live_q[b_id] <= 1'b0;
      end
      if (aw_fire) begin
        aw_live_q[aw_id] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (aw_fire) begin
      aw_line_q[aw_id] <= aw_line;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_count_q      <= '0;
      w_burst_count_q <= '0;
      b_count_q       <= '0;
      w_beat_q        <= 1'b0;
    end else begin
      aw_count_q      <= aw_count_q + COUNT_W'(aw_fire);
      w_burst_count_q <= w_burst_count_q + COUNT_W'(w_fire && hn_axi_wlast);
      b_count_q       <= b_count_q + COUNT_W'(b_fire);
      if (w_fire) begin
        w_beat_q <= !w_beat_q;
      end
    end
  end

  always_comb begin
    ar_in_table  = 1'b0;
    ar_in_flight = 1'b0;
    aw_in_flight = 1'b0;
    for (int i = 0; i < WR_TABLE_DEPTH; i++) begin
      if (table_valid[i] && (table_line[i] == ar_line)) begin
        ar_in_table = 1'b1;
      end
      if (aw_live_q[i] && (aw_line_q[i] == ar_line)) begin
        ar_in_flight = 1'b1;
      end
      if (aw_live_q[i] && (aw_line_q[i] == aw_line) && (WR_ID_W'(i) != aw_id)) begin
        aw_in_flight = 1'b1;
      end
    end
  end

  // ==========================================================================
  // Control known
  // ==========================================================================

  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        sf_mem_rd_valid,
        trk_mem_rd_valid,
        trk_mem_wr_valid,
        trk_mem_flush_valid,
        mem_trk_rd_ready,
        mem_trk_wr_ready,
        mem_trk_flush_ready,
        mem_trk_rd_done_valid,
        mem_trk_wr_drained_valid,
        mem_trk_flush_done_valid,
        mem_dbuf_wr_valid,
        mem_dbuf_rd_valid,
        mem_fen_synd_valid
      }
  ))
  else $error("cghn_mem: unknown unit control");

  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        hn_axi_arvalid,
        axi_hn_arready,
        axi_hn_rvalid,
        hn_axi_rready,
        hn_axi_awvalid,
        axi_hn_awready,
        hn_axi_wvalid,
        axi_hn_wready,
        axi_hn_bvalid,
        hn_axi_bready
      }
  ))
  else $error("cghn_mem: unknown AXI control");

  assert property (@(posedge clk) disable iff (!rst_n) mem_trk_rd_done_valid |-> !$isunknown(
      mem_trk_rd_done
  ))
  else $error("cghn_mem: unknown read done");

  assert property (@(posedge clk) disable iff (!rst_n) mem_trk_flush_done_valid |-> !$isunknown(
      mem_trk_flush_done
  ))
  else $error("cghn_mem: unknown flush done");

  // ==========================================================================
  // Unit handshakes
  // ==========================================================================

  assert property (@(posedge clk) disable iff (!rst_n)
    trk_mem_rd_valid && !mem_trk_rd_ready |=> trk_mem_rd_valid && $stable(
      trk_mem_rd
  ))
  else $error("cghn_mem: trk_mem_rd dropped or changed while stalled");

  assert property (@(posedge clk) disable iff (!rst_n)
    trk_mem_wr_valid && !mem_trk_wr_ready |=> trk_mem_wr_valid && $stable(
      trk_mem_wr
  ))
  else $error("cghn_mem: trk_mem_wr dropped or changed while stalled");

  assert property (@(posedge clk) disable iff (!rst_n)
    trk_mem_flush_valid && !mem_trk_flush_ready |=> trk_mem_flush_valid && $stable(
      trk_mem_flush
  ))
  else $error("cghn_mem: trk_mem_flush dropped or changed while stalled");

  assert property (@(posedge clk) disable iff (!rst_n)
    mem_dbuf_wr_valid && !dbuf_mem_wr_ready |=> mem_dbuf_wr_valid && $stable(
      mem_dbuf_wr
  ))
  else $error("cghn_mem: buffer write dropped or changed while stalled");

  assert property (@(posedge clk) disable iff (!rst_n)
    mem_dbuf_rd_valid && !dbuf_mem_rd_ready |=> mem_dbuf_rd_valid && $stable(
      mem_dbuf_rd
  ))
  else $error("cghn_mem: buffer read dropped or changed while stalled");

  assert property (@(posedge clk) disable iff (!rst_n)
    mem_fen_synd_valid && !fen_mem_synd_ready |=> mem_fen_synd_valid && $stable(
      mem_fen_synd
  ))
  else $error("cghn_mem: syndrome dropped or changed while stalled");

  assert property (@(posedge clk) disable iff (!rst_n) dbuf_mem_rd_data_valid == $past(
      mem_dbuf_rd_valid && dbuf_mem_rd_ready
  ))
  else $error("cghn_mem: buffer data without a granted read");

  // ==========================================================================
  // Reads
  // ==========================================================================

  assert property (@(posedge clk) disable iff (!rst_n) sf_mem_rd_valid |-> sf_rd_taken)
  else $error("cghn_mem: registered decide-stage read overwritten");

  assert property (@(posedge clk) disable iff (!rst_n)
    sf_mem_rd_valid |-> !rd_req_live_q[sf_mem_rd.trk_idx])
  else $error("cghn_mem: second read for a tracker entry");

  assert property (@(posedge clk) disable iff (!rst_n)
    trk_rd_fire |-> !rd_req_live_q[trk_mem_rd.trk_idx] &&
        !(sf_mem_rd_valid && (sf_mem_rd.trk_idx == trk_mem_rd.trk_idx)))
  else $error("cghn_mem: second read for a tracker entry");

  assert property (@(posedge clk) disable iff (!rst_n)
    mem_trk_rd_done_valid |-> rd_req_live_q[mem_trk_rd_done.trk_idx])
  else $error("cghn_mem: read done for an entry without a read");

  // A read and a write of one line in one cycle have no defined order.
  assert property (@(posedge clk) disable iff (!rst_n)
    wr_fire && sf_mem_rd_valid |-> trk_mem_wr.line != sf_mem_rd.line)
  else $error("cghn_mem: read and write of one line in one cycle");

  assert property (@(posedge clk) disable iff (!rst_n)
    wr_fire && trk_rd_fire |-> trk_mem_wr.line != trk_mem_rd.line)
  else $error("cghn_mem: read and write of one line in one cycle");

  // ==========================================================================
  // AXI read channels
  // ==========================================================================

  assert property (@(posedge clk) disable iff (!rst_n)
    hn_axi_arvalid && !axi_hn_arready |=> hn_axi_arvalid && $stable(
      {hn_axi_arid, hn_axi_araddr, hn_axi_arlen, hn_axi_arsize, hn_axi_arburst}
  ))
  else $error("cghn_mem: AR dropped or changed while stalled");

  assert property (@(posedge clk) disable iff (!rst_n) hn_axi_arvalid |->
    (hn_axi_arlen == 8'(AXI_LEN)) && (hn_axi_arsize == 3'(AXI_SIZE)) &&
        (hn_axi_arburst == AXI_BURST_INCR) &&
        (hn_axi_araddr[OFFSET_W+IL_W-1:0] == {soc_hn_instance, OFFSET_W'(0)}))
  else $error("cghn_mem: AR not a full-line burst of this instance");

  assert property (@(posedge clk) disable iff (!rst_n) ar_fire |-> !rd_axi_live_q[hn_axi_arid])
  else $error("cghn_mem: ARID already in flight");

  assert property (@(posedge clk) disable iff (!rst_n) hn_axi_arvalid |-> !ar_in_table)
  else $error("cghn_mem: AR to a line in the outstanding-write table");

  assert property (@(posedge clk) disable iff (!rst_n) hn_axi_arvalid |-> !ar_in_flight)
  else $error("cghn_mem: AR to a line with a write before its response");

  assert property (@(posedge clk) disable iff (!rst_n)
    axi_hn_rvalid && !hn_axi_rready |=> axi_hn_rvalid && $stable(
      {axi_hn_rid, axi_hn_rlast}
  ))
  else $error("cghn_mem: R dropped or changed while stalled");

  assert property (@(posedge clk) disable iff (!rst_n) r_fire |-> rd_axi_live_q[r_id])
  else $error("cghn_mem: RID of no live read");

  assert property (@(posedge clk) disable iff (!rst_n) r_fire |-> axi_hn_rlast == rd_beat_q[r_id])
  else $error("cghn_mem: RLAST not on the second beat");

  // ==========================================================================
  // AXI write channels
  // ==========================================================================

  assert property (@(posedge clk) disable iff (!rst_n)
    hn_axi_awvalid && !axi_hn_awready |=> hn_axi_awvalid && $stable(
      {hn_axi_awid, hn_axi_awaddr, hn_axi_awlen, hn_axi_awsize, hn_axi_awburst}
  ))
  else $error("cghn_mem: AW dropped or changed while stalled");

  assert property (@(posedge clk) disable iff (!rst_n)
    hn_axi_wvalid && !axi_hn_wready |=> hn_axi_wvalid && $stable(
      {hn_axi_wdata, hn_axi_wstrb, hn_axi_wlast}
  ))
  else $error("cghn_mem: W dropped or changed while stalled");

  assert property (@(posedge clk) disable iff (!rst_n) hn_axi_awvalid |->
    (hn_axi_awlen == 8'(AXI_LEN)) && (hn_axi_awsize == 3'(AXI_SIZE)) &&
        (hn_axi_awburst == AXI_BURST_INCR) && (32'(hn_axi_awid) < WR_TABLE_DEPTH) &&
        (hn_axi_awaddr[OFFSET_W+IL_W-1:0] == {soc_hn_instance, OFFSET_W'(0)}))
  else $error("cghn_mem: AW not a full-line burst of this instance");

  assert property (@(posedge clk) disable iff (!rst_n) hn_axi_wvalid |-> (&hn_axi_wstrb))
  else $error("cghn_mem: W strobes not all set");

  assert property (@(posedge clk) disable iff (!rst_n) w_fire |-> hn_axi_wlast == w_beat_q)
  else $error("cghn_mem: WLAST not on the second beat");

  assert property (@(posedge clk) disable iff (!rst_n) aw_fire |-> !aw_live_q[aw_id])
  else $error("cghn_mem: AWID already has a write before its response");

  assert property (@(posedge clk) disable iff (!rst_n) hn_axi_awvalid |-> !aw_in_flight)
  else $error("cghn_mem: AW to a line with a write before its response");

  // W follows a loaded AW and never runs past the AW count.
  assert property (@(posedge clk) disable iff (!rst_n)
    hn_axi_wvalid |-> (aw_count_q + COUNT_W'(hn_axi_awvalid)) > w_burst_count_q)
  else $error("cghn_mem: W without an AW");

  assert property (@(posedge clk) disable iff (!rst_n)
    axi_hn_bvalid && !hn_axi_bready |=> axi_hn_bvalid && $stable(
      axi_hn_bid
  ))
  else $error("cghn_mem: B dropped or changed while stalled");

  assert property (@(posedge clk) disable iff (!rst_n) b_fire |->
    aw_live_q[b_id] && (axi_hn_bid == AXI_ID_W'(b_id)) && (b_count_q < w_burst_count_q))
  else $error("cghn_mem: BID of no complete write");

  // ==========================================================================
  // Write table
  // ==========================================================================

  assert property (@(posedge clk) disable iff (!rst_n) mem_trk_wr_ready == !(&table_valid))
  else $error("cghn_mem: write ready disagrees with the table");

  assert property (@(posedge clk) disable iff (!rst_n) wr_fire |-> !wr_live_q[trk_mem_wr.trk_idx])
  else $error("cghn_mem: second write for a tracker entry");

  assert property (@(posedge clk) disable iff (!rst_n)
    mem_trk_wr_drained_valid |-> wr_live_q[mem_trk_wr_drained_idx])
  else $error("cghn_mem: drained for an entry without a write");

  assert property (@(posedge clk) disable iff (!rst_n)
    aw_take_valid |-> table_aw_eligible[aw_take_id] && order_push_ready)
  else $error("cghn_mem: AW taken from an entry not eligible");

  assert property (@(posedge clk) disable iff (!rst_n) spill_push |-> spill_push_ready)
  else $error("cghn_mem: W spill overflow");

  // ==========================================================================
  // Flush
  // ==========================================================================

  assert property (@(posedge clk) disable iff (!rst_n)
    flush_fire |-> !flush_live_q[trk_mem_flush.trk_idx])
  else $error("cghn_mem: second flush for a tracker entry");

  assert property (@(posedge clk) disable iff (!rst_n)
    mem_trk_flush_done_valid |-> flush_live_q[mem_trk_flush_done.trk_idx])
  else $error("cghn_mem: flush done for an entry without a flush");

endmodule
