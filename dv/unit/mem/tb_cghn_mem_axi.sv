// ============================================================================
// tb_cghn_mem_axi.sv : AXI4 slave memory with random latency and stalls
// ============================================================================

// Writes take effect when their response is handshaken and reads sample the
// memory at a random point between AR and their first beat, so a read or
// write let through before an older write's response can see the wrong data.
module tb_cghn_mem_axi
  import cghn_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    input  int unsigned                knob_ar_ready_pct,
    input  int unsigned                knob_r_valid_pct,
    input  int unsigned                knob_aw_ready_pct,
    input  int unsigned                knob_w_ready_pct,
    input  int unsigned                knob_b_valid_pct,
    input  int unsigned                knob_latency_max,
    input  int unsigned                knob_rresp_error_pct,
    input  int unsigned                knob_bresp_error_pct,
    input  logic                       knob_hold_b,
    input  logic                       hn_axi_arvalid,
    output logic                       axi_hn_arready,
    input  logic        [AXI_ID_W-1:0] hn_axi_arid,
    input  addr_t                      hn_axi_araddr,
    output logic                       axi_hn_rvalid,
    input  logic                       hn_axi_rready,
    output logic        [AXI_ID_W-1:0] axi_hn_rid,
    output data_t                      axi_hn_rdata,
    output logic        [         1:0] axi_hn_rresp,
    output logic                       axi_hn_rlast,
    input  logic                       hn_axi_awvalid,
    output logic                       axi_hn_awready,
    input  logic        [AXI_ID_W-1:0] hn_axi_awid,
    input  addr_t                      hn_axi_awaddr,
    input  logic                       hn_axi_wvalid,
    output logic                       axi_hn_wready,
    input  data_t                      hn_axi_wdata,
    input  logic                       hn_axi_wlast,
    output logic                       axi_hn_bvalid,
    input  logic                       hn_axi_bready,
    output logic        [AXI_ID_W-1:0] axi_hn_bid,
    output logic        [         1:0] axi_hn_bresp
);

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  typedef logic [BEATS*DATA_W-1:0] line_data_t;

  typedef struct {
    logic [AXI_ID_W-1:0] id;
    line_t               line;
    longint unsigned     sample_cycle;
    longint unsigned     ready_cycle;
    bit                  sampled;
    line_data_t          data;
    int unsigned         beat;
  } read_t;

  typedef struct {
    logic [AXI_ID_W-1:0] id;
    line_t               line;
  } aw_t;

  typedef struct {
    logic [AXI_ID_W-1:0] id;
    line_t               line;
    line_data_t          data;
    longint unsigned     ready_cycle;
  } write_t;

  line_data_t      memory       [line_t];
  read_t           reads        [     $];
  aw_t             aw_queue     [     $];
  line_data_t      w_bursts     [     $];
  write_t          writes       [     $];
  data_t           w_beat0;
  bit              w_have_beat0;
  longint unsigned cycle;
  int              r_index_q;
  int              b_index_q;

  // Contents of a line never written
  function automatic line_data_t initial_data(line_t line);
    line_data_t value;
    for (int i = 0; i < BEATS * DATA_W / 32; i++) begin
      value[i*32+:32] = line ^ (32'h9e37_79b9 * (i + 1));
    end
    return value;
  endfunction

  function automatic line_data_t read_line(line_t line);
    if (memory.exists(line)) begin
      return memory[line];
    end
    return initial_data(line);
  endfunction

  function automatic bit chance(int unsigned percent);
    return ($urandom_range(99, 0) < percent);
  endfunction

  function automatic longint unsigned delay();
    return longint'($urandom_range(knob_latency_max, 0));
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      axi_hn_arready <= 1'b0;
      axi_hn_rvalid  <= 1'b0;
      axi_hn_rid     <= '0;
      axi_hn_rdata   <= '0;
      axi_hn_rresp   <= RESP_OKAY;
      axi_hn_rlast   <= 1'b0;
      axi_hn_awready <= 1'b0;
      axi_hn_wready  <= 1'b0;
      axi_hn_bvalid  <= 1'b0;
      axi_hn_bid     <= '0;
      axi_hn_bresp   <= RESP_OKAY;
      w_have_beat0 = 1'b0;
      cycle        = 0;
      r_index_q    = -1;
      b_index_q    = -1;
    end else begin
      cycle++;

      // B handshake commits the write
      if (axi_hn_bvalid && hn_axi_bready) begin
        memory[writes[b_index_q].line] = writes[b_index_q].data;
        writes.delete(b_index_q);
        b_index_q = -1;
      end

      // AR
      if (hn_axi_arvalid && axi_hn_arready) begin
        read_t read;
        read.id           = hn_axi_arid;
        read.line         = addr_to_line(hn_axi_araddr);
        read.sample_cycle = cycle + delay();
        read.ready_cycle  = read.sample_cycle + delay();
        read.sampled      = 1'b0;
        read.data         = '0;
        read.beat         = 0;
        reads.push_back(read);
      end

      // Reads sample memory at their own time
      foreach (reads[i]) begin
        if (!reads[i].sampled && (reads[i].sample_cycle <= cycle)) begin
          reads[i].data    = read_line(reads[i].line);
          reads[i].sampled = 1'b1;
        end
      end

      // R beats, interleaved between reads
      if (axi_hn_rvalid && hn_axi_rready) begin
        reads[r_index_q].beat++;
        if (reads[r_index_q].beat == BEATS) begin
          reads.delete(r_index_q);
        end
        r_index_q = -1;
      end
      if (r_index_q < 0) begin
        int candidates[$];
        candidates.delete();
        axi_hn_rvalid <= 1'b0;
        foreach (reads[i]) begin
          if (reads[i].sampled && (reads[i].ready_cycle <= cycle)) begin
            candidates.push_back(i);
          end
        end
        if ((candidates.size() != 0) && chance(knob_r_valid_pct)) begin
          int pick;
          pick      = candidates[$urandom_range(candidates.size()-1, 0)];
          r_index_q = pick;
          axi_hn_rvalid <= 1'b1;
          axi_hn_rid    <= reads[pick].id;
          axi_hn_rdata  <= reads[pick].data[reads[pick].beat*DATA_W+:DATA_W];
          axi_hn_rresp  <= chance(knob_rresp_error_pct) ? RESP_SLVERR : RESP_OKAY;
          axi_hn_rlast  <= reads[pick].beat == BEATS - 1;
        end
      end

      // AW and W, paired in order
      if (hn_axi_awvalid && axi_hn_awready) begin
        aw_queue.push_back('{id: hn_axi_awid, line: addr_to_line(hn_axi_awaddr)});
      end
      if (hn_axi_wvalid && axi_hn_wready) begin
        if (!hn_axi_wlast) begin
          w_beat0      = hn_axi_wdata;
          w_have_beat0 = 1'b1;
        end else begin
          if (!w_have_beat0) begin
            $error("tb_cghn_mem_axi: WLAST on the first beat");
          end
          w_bursts.push_back({hn_axi_wdata, w_beat0});
          w_have_beat0 = 1'b0;
        end
      end
      while ((aw_queue.size() != 0) && (w_bursts.size() != 0)) begin
        write_t write;
        write.id          = aw_queue[0].id;
        write.line        = aw_queue[0].line;
        write.data        = w_bursts[0];
        write.ready_cycle = cycle + 1 + delay();
        writes.push_back(write);
        void'(aw_queue.pop_front());
        void'(w_bursts.pop_front());
      end

      // B, in any order between writes
      if (b_index_q < 0) begin
        int candidates[$];
        candidates.delete();
        axi_hn_bvalid <= 1'b0;
        foreach (writes[i]) begin
          if (writes[i].ready_cycle <= cycle) begin
            candidates.push_back(i);
          end
        end
        if ((candidates.size() != 0) && !knob_hold_b && chance(knob_b_valid_pct)) begin
          int pick;
          pick      = candidates[$urandom_range(candidates.size()-1, 0)];
          b_index_q = pick;
          axi_hn_bvalid <= 1'b1;
          axi_hn_bid    <= writes[pick].id;
          axi_hn_bresp  <= chance(knob_bresp_error_pct) ? RESP_SLVERR : RESP_OKAY;
        end
      end

      axi_hn_arready <= chance(knob_ar_ready_pct);
      axi_hn_awready <= chance(knob_aw_ready_pct);
      axi_hn_wready  <= chance(knob_w_ready_pct);
    end
  end

endmodule
