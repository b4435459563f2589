// ============================================================================
// cghn_formal_sva.sv : proved properties restated as concurrent assertions
// ============================================================================

// The disable iff in these checkers samples the asynchronous reset.
/* verilator lint_off SYNCASYNCNET */

// The checkers of every proved property are kept in this one file, next to
// the proofs they restate.
/* verilator lint_off DECLFILENAME */

// ============================================================================
// FIFO order
// ============================================================================

// The next push after the followed entry leaves is followed in turn.
module cghn_fifo_formal_sva #(
    parameter int unsigned DEPTH = 4,
    parameter int unsigned WIDTH = 32
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       push_valid,
    input logic                       push_ready,
    input logic [          WIDTH-1:0] push_data,
    input logic                       pop_valid,
    input logic                       pop_ready,
    input logic [          WIDTH-1:0] pop_data,
    input logic [$clog2(DEPTH+1)-1:0] count
);

  localparam int unsigned COUNT_WIDTH = $clog2(DEPTH + 1);

  logic                   push_fire;
  logic                   pop_fire;
  logic                   mark_push;
  logic                   mark_leaves;
  logic                   mark_live_q;
  logic [COUNT_WIDTH-1:0] mark_ahead_q;
  logic [      WIDTH-1:0] mark_data_q;

  assign push_fire   = push_valid && push_ready;
  assign pop_fire    = pop_valid && pop_ready;
  assign mark_push   = push_fire && !mark_live_q;
  assign mark_leaves = mark_live_q && pop_fire && (mark_ahead_q == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mark_live_q  <= 1'b0;
      mark_ahead_q <= '0;
    end else if (mark_push) begin
      mark_live_q  <= 1'b1;
      mark_ahead_q <= count - COUNT_WIDTH'(pop_fire);
    end else if (mark_leaves) begin
      mark_live_q <= 1'b0;
    end else if (mark_live_q && pop_fire) begin
      mark_ahead_q <= mark_ahead_q - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (mark_push) begin
      mark_data_q <= push_data;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) push_ready == (32'(count) != DEPTH))
  else $error("cghn_fifo: push_ready disagrees with count");

  assert property (@(posedge clk) disable iff (!rst_n) mark_live_q |-> mark_ahead_q < count)
  else $error("cghn_fifo: followed entry lost");

  assert property (@(posedge clk) disable iff (!rst_n) mark_leaves |-> pop_data == mark_data_q)
  else $error("cghn_fifo: entry left out of order or changed");

endmodule

// ============================================================================
// Credit counter range
// ============================================================================

module cghn_credit_formal_sva #(
    parameter int unsigned MAX = 4
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     credit_clear,
    input logic                     credit_return,
    input logic                     credit_take,
    input logic [$clog2(MAX+1)-1:0] credit_count
);

  int shadow_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_q <= 0;
    end else if (credit_clear) begin
      shadow_q <= 0;
    end else begin
      shadow_q <= shadow_q + int'(credit_return) - int'(credit_take);
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) shadow_q >= 0 && shadow_q <= int'(MAX))
  else $error("cghn_credit: credits out of range");

  assert property (@(posedge clk) disable iff (!rst_n) int'(credit_count) == shadow_q)
  else $error("cghn_credit: count wrapped");

endmodule

// ============================================================================
// Arbiter fairness
// ============================================================================

module cghn_rr_arb_formal_sva #(
    parameter int unsigned N = 4
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic [        N-1:0] arb_req,
    input logic                 arb_advance,
    input logic [        N-1:0] arb_gnt,
    input logic [$clog2(N)-1:0] arb_gnt_index
);

  localparam int unsigned WAIT_WIDTH = $clog2(N + 1);

  assert property (@(posedge clk) disable iff (!rst_n) (arb_gnt & (arb_gnt - 1'b1)) == '0)
  else $error("cghn_rr_arb: grant not one-hot");

  assert property (@(posedge clk) disable iff (!rst_n) (arb_gnt & ~arb_req) == '0)
  else $error("cghn_rr_arb: grant without request");

  assert property (@(posedge clk) disable iff (!rst_n) (arb_req != '0) == (arb_gnt != '0))
  else $error("cghn_rr_arb: request without grant");

  assert property (@(posedge clk) disable iff (!rst_n)
    (arb_gnt != '0) |-> arb_gnt[arb_gnt_index])
  else $error("cghn_rr_arb: index disagrees with grant");

  // Grants taken by others while each requester waits
  for (genvar i = 0; i < N; i++) begin : g_wait
    logic [WAIT_WIDTH-1:0] wait_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wait_q <= '0;
      end else if (!arb_req[i] || (arb_advance && arb_gnt[i])) begin
        wait_q <= '0;
      end else if (arb_advance) begin
        wait_q <= wait_q + 1'b1;
      end
    end

    assert property (@(posedge clk) disable iff (!rst_n) 32'(wait_q) < N)
    else $error("cghn_rr_arb: requester %0d passed over %0d times", i, N);
  end

endmodule

// ============================================================================
// Fence control
// ============================================================================

module cghn_fence_formal_sva
  import cghn_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input logic       sf_all_init_done,
    input cl_vec_t    hn_cl_coh_ack,
    input cl_vec_t    fen_all_join,
    input cl_vec_t    fen_all_fenced,
    input coh_state_e fen_reg_coh_state      [N_CLUSTERS],
    input logic       reg_fen_unfence_valid,
    input cl_t        reg_fen_unfence_cluster
);

  logic    init_seen_q;
  cl_vec_t fenced_q;
  cl_vec_t ack_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_seen_q <= 1'b0;
      ack_q       <= '0;
    end else begin
      init_seen_q <= init_seen_q || sf_all_init_done;
      ack_q       <= hn_cl_coh_ack;
    end
  end

  for (genvar c = 0; c < N_CLUSTERS; c++) begin : g_fenced
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        fenced_q[c] <= 1'b0;
      end else if (reg_fen_unfence_valid && (reg_fen_unfence_cluster == cl_t'(c))) begin
        fenced_q[c] <= 1'b0;
      end else if (fen_reg_coh_state[c] == COH_FENCED) begin
        fenced_q[c] <= 1'b1;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) (hn_cl_coh_ack != '0) |-> init_seen_q)
  else $error("cghn_fence: coh_ack before init done");

  assert property (@(posedge clk) disable iff (!rst_n) (hn_cl_coh_ack & fenced_q) == '0)
  else $error("cghn_fence: coh_ack to a fenced cluster");

  assert property (@(posedge clk) disable iff (!rst_n) (hn_cl_coh_ack & fen_all_fenced) == '0)
  else $error("cghn_fence: coh_ack while fenced");

  assert property (@(posedge clk) disable iff (!rst_n) fen_all_join == (hn_cl_coh_ack & ~ack_q))
  else $error("cghn_fence: join pulse not at the rise of coh_ack");

endmodule

// ============================================================================
// Ingress request channel
// ============================================================================

module cghn_ing_req_formal_sva
  import cghn_pkg::*;
(
    input logic                             clk,
    input logic                             rst_n,
    input logic                             cl_hn_req_valid,
    input logic                             hn_cl_req_credit,
    input logic                             fen_ing_active,
    input logic                             fen_ing_join,
    input logic                             accept_s1,
    input logic                             refuse_s1,
    input logic                             ing_set_valid_s1,
    input logic                             fifo_push_ready,
    input logic                             fifo_pop,
    input logic [$clog2(REQ_CREDITS+1)-1:0] fifo_count
);

  localparam int unsigned COUNT_W = $clog2(REQ_CREDITS + 1);

  logic [COUNT_W-1:0] expected_count_q;
  int                 held_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= 0;
    end else if (!fen_ing_active) begin
      held_q <= 0;
    end else begin
      held_q <= held_q + int'(hn_cl_req_credit) - int'(cl_hn_req_valid && (held_q > 0));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expected_count_q <= '0;
    end else begin
      expected_count_q <= fifo_count + COUNT_W'(accept_s1) - COUNT_W'(fifo_pop);
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) held_q <= REQ_CREDITS)
  else $error("cghn_ing_req: cluster holds more credits than granted");

  assert property (@(posedge clk) disable iff (!rst_n) accept_s1 |-> fifo_push_ready)
  else $error("cghn_ing_req: request FIFO overflow");

  assert property (@(posedge clk) disable iff (!rst_n) refuse_s1 |-> !accept_s1 && !ing_set_valid_s1)
  else $error("cghn_ing_req: refused request changed state");

  assert property (@(posedge clk) disable iff (!rst_n) ing_set_valid_s1 == accept_s1)
  else $error("cghn_ing_req: ID set without admission");

  assert property (@(posedge clk) disable iff (!rst_n) hn_cl_req_credit |-> fen_ing_active)
  else $error("cghn_ing_req: credit outside coherency");

  assert property (@(posedge clk) disable iff (!rst_n) fen_ing_join |-> fifo_count == '0)
  else $error("cghn_ing_req: requests of an earlier session left at join");

  assert property (@(posedge clk) disable iff (!rst_n) fifo_count == expected_count_q)
  else $error("cghn_ing_req: request FIFO changed without admission");

endmodule

// ============================================================================
// Ingress transaction IDs
// ============================================================================

module cghn_ingress_formal_sva
  import cghn_pkg::*;
(
    input logic    clk,
    input logic    rst_n,
    input cl_vec_t fen_all_active,
    input cl_vec_t id_set_valid_s1,
    input txid_t   id_set_txn_s1          [N_CLUSTERS],
    input cl_vec_t rsp_ing_rsp_free_valid,
    input txid_t   rsp_ing_rsp_free_txn   [N_CLUSTERS],
    input cl_vec_t rsp_ing_dat_free_valid,
    input txid_t   rsp_ing_dat_free_txn   [N_CLUSTERS]
);

  localparam int unsigned IDS = 2 ** TXID_W;

  // Live from admission until a response frees it or the cluster leaves
  for (genvar c = 0; c < N_CLUSTERS; c++) begin : g_cluster
    logic [IDS-1:0] live_q;
    logic [IDS-1:0] set_mask;
    logic [IDS-1:0] free_mask;

    assign set_mask  = id_set_valid_s1[c] ? (IDS'(1) << id_set_txn_s1[c]) : '0;
    assign free_mask = (rsp_ing_rsp_free_valid[c] ? (IDS'(1) << rsp_ing_rsp_free_txn[c]) : '0)
                     | (rsp_ing_dat_free_valid[c] ? (IDS'(1) << rsp_ing_dat_free_txn[c]) : '0);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        live_q <= '0;
      end else if (!fen_all_active[c]) begin
        live_q <= '0;
      end else begin
        live_q <= (live_q & ~free_mask) | set_mask;
      end
    end

    assert property (@(posedge clk) disable iff (!rst_n) (set_mask & live_q) == '0)
    else $error("cghn_ingress: cluster %0d admitted an ID in use", c);
  end

endmodule

// ============================================================================
// Data buffer banks
// ============================================================================

module cghn_dbuf_formal_sva
  import cghn_pkg::*;
#(
    parameter int unsigned PORTS = N_CLUSTERS + 1
) (
    input logic             clk,
    input logic             rst_n,
    input logic [PORTS-1:0] bank_wr_req [BEATS],
    input logic [PORTS-1:0] bank_wr_gnt [BEATS],
    input logic [PORTS-1:0] bank_rd_req [BEATS],
    input logic [PORTS-1:0] bank_rd_gnt [BEATS],
    input logic [PORTS-1:0] wr_ready,
    input logic [PORTS-1:0] rd_ready
);

  logic [PORTS-1:0] wr_gnt_any;
  logic [PORTS-1:0] rd_gnt_any;

  always_comb begin
    wr_gnt_any = '0;
    rd_gnt_any = '0;
    for (int b = 0; b < BEATS; b++) begin
      wr_gnt_any = wr_gnt_any | bank_wr_gnt[b];
      rd_gnt_any = rd_gnt_any | bank_rd_gnt[b];
    end
  end

  for (genvar b = 0; b < BEATS; b++) begin : g_bank
    assert property (@(posedge clk) disable iff (!rst_n)
      (bank_wr_gnt[b] & (bank_wr_gnt[b] - 1'b1)) == '0)
    else $error("cghn_dbuf: two write grants in bank %0d", b);

    assert property (@(posedge clk) disable iff (!rst_n)
      (bank_rd_gnt[b] & (bank_rd_gnt[b] - 1'b1)) == '0)
    else $error("cghn_dbuf: two read grants in bank %0d", b);

    assert property (@(posedge clk) disable iff (!rst_n)
      ((bank_wr_gnt[b] & ~bank_wr_req[b]) == '0) && ((bank_rd_gnt[b] & ~bank_rd_req[b]) == '0))
    else $error("cghn_dbuf: grant without request in bank %0d", b);

    assert property (@(posedge clk) disable iff (!rst_n)
      ((bank_wr_req[b] != '0) == (bank_wr_gnt[b] != '0))
      && ((bank_rd_req[b] != '0) == (bank_rd_gnt[b] != '0)))
    else $error("cghn_dbuf: bank %0d idle with a request", b);
  end

  assert property (@(posedge clk) disable iff (!rst_n) wr_ready == wr_gnt_any && rd_ready == rd_gnt_any)
  else $error("cghn_dbuf: ready disagrees with the bank grants");

endmodule

// ============================================================================
// Memory port write ordering
// ============================================================================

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
    input logic     [      AXI_ID_W-1:0]        hn_axi_awid,
    input logic     [      AXI_ID_W-1:0]        axi_hn_bid,
    /* verilator lint_on UNUSEDSIGNAL */
    input addr_t                                hn_axi_awaddr,
    input logic                                 hn_axi_wvalid,
    input logic                                 axi_hn_wready,
    input data_t                                hn_axi_wdata,
    input logic                                 hn_axi_wlast,
    input logic                                 axi_hn_bvalid,
    input logic                                 hn_axi_bready,
    input logic     [WR_TABLE_DEPTH-1:0]        table_valid,
    input line_t                                table_line              [WR_TABLE_DEPTH],
    input trk_t                                 table_trk               [WR_TABLE_DEPTH],
    input logic                                 aw_take_valid,
    input logic     [       WR_ID_W-1:0]        aw_take_id
);

  localparam int DATA_DEPTH = 4;
  localparam int DATA_PTR_W = 2;

  typedef logic [WR_TABLE_DEPTH-1:0] wr_vec_t;
  typedef logic [WR_ID_W-1:0] wr_id_t;

  logic                  ar_fire;
  logic                  aw_fire;
  logic                  w_fire;
  logic                  b_fire;
  logic                  flush_fire;
  logic                  read_fire;
  line_t                 ar_line;
  line_t                 aw_line;
  wr_id_t                aw_id;
  wr_id_t                b_id;
  wr_vec_t               b_now;
  wr_vec_t               ar_match;
  wr_vec_t               aw_match;
  wr_vec_t               flush_match;

  // AW sent and BRESP not yet taken, per table entry
  wr_vec_t               open_q;
  wr_vec_t               b_seen_q;

  // Buffer read and W order, one table entry per loaded AW
  trk_t                  order_trk_q    [WR_TABLE_DEPTH];
  wr_id_t                read_head_q;
  wr_id_t                order_tail_q;
  logic                  read_beat_q;
  logic                  w_beat_q;

  // Buffer data on its way to W
  data_t                 data_q         [DATA_DEPTH];
  logic [DATA_PTR_W-1:0] data_head_q;
  logic [DATA_PTR_W-1:0] data_tail_q;

  // Writes each pending flush still waits for
  wr_vec_t               flush_wait_q   [TRK_DEPTH];
  trk_vec_t              flush_live_q;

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

// ============================================================================
// Tracker line order and entry use
// ============================================================================

module cghn_tracker_formal_sva
  import cghn_pkg::*;
  import cghn_trk_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input trk_phase_e entry_phase     [TRK_DEPTH],
    input trk_kind_e  entry_kind      [TRK_DEPTH],
    input line_t      entry_line      [TRK_DEPTH],
    input logic       admit_new_valid,
    input trk_t       admit_new_idx,
    input logic       retire_valid,
    input trk_vec_t   retire_grant
);

  logic [31:0] admit_count_q;
  logic [31:0] entry_stamp_q    [TRK_DEPTH];
  trk_vec_t    head;
  trk_vec_t    request;
  trk_vec_t    internal_request;
  logic        two_heads;
  logic        retire_ahead;

  // Admission stamp of every request entry
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      admit_count_q <= '0;
    end else if (admit_new_valid) begin
      admit_count_q <= admit_count_q + 1'b1;
    end
  end

  for (genvar i = 0; i < TRK_DEPTH; i++) begin : g_entry
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        entry_stamp_q[i] <= '0;
      end else if (admit_new_valid && (admit_new_idx == trk_t'(i))) begin
        entry_stamp_q[i] <= admit_count_q;
      end
    end

    assign request[i] = (entry_kind[i] == KIND_REQ) && (entry_phase[i] != PH_FREE);
    assign head[i] = request[i] && (entry_phase[i] != PH_CHAIN);
    assign internal_request[i] = (i >= REQ_DEPTH) && request[i];
  end

  // Heads on one line, and a request that retires ahead of an older one
  always_comb begin
    two_heads    = 1'b0;
    retire_ahead = 1'b0;
    for (int i = 0; i < TRK_DEPTH; i++) begin
      for (int j = 0; j < TRK_DEPTH; j++) begin
        if ((i < j) && head[i] && head[j] && (entry_line[i] == entry_line[j])) begin
          two_heads = 1'b1;
        end
        if ((i != j) && retire_valid && retire_grant[i] && request[i] && request[j]
            && (entry_line[i] == entry_line[j]) && (entry_stamp_q[j] < entry_stamp_q[i])) begin
          retire_ahead = 1'b1;
        end
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) !two_heads)
  else $error("cghn_tracker: two chain heads on one line");

  assert property (@(posedge clk) disable iff (!rst_n) !retire_ahead)
  else $error("cghn_tracker: request retired ahead of an older one on its line");

  assert property (@(posedge clk) disable iff (!rst_n) internal_request == '0)
  else $error("cghn_tracker: request in an internal entry");

  assert property (@(posedge clk) disable iff (!rst_n)
    admit_new_valid |-> admit_new_idx < trk_t'(REQ_DEPTH))
  else $error("cghn_tracker: request admitted into an internal entry");

endmodule
