// ============================================================================
// cghn_axi_mem.sv : AXI4 slave memory model with protocol checks
// ============================================================================

module cghn_axi_mem
  import cghn_pkg::*;
  import cghn_tb_pkg::*;
  import cghn_ref_pkg::*;
(
    input  logic                clk,
    input  logic                rst_n,
    // Read address
    input  logic                hn_axi_arvalid,
    output logic                axi_hn_arready,
    input  logic [AXI_ID_W-1:0] hn_axi_arid,
    input  addr_t               hn_axi_araddr,
    input  logic [         7:0] hn_axi_arlen,
    input  logic [         2:0] hn_axi_arsize,
    input  logic [         1:0] hn_axi_arburst,
    // Read data
    output logic                axi_hn_rvalid,
    input  logic                hn_axi_rready,
    output logic [AXI_ID_W-1:0] axi_hn_rid,
    output data_t               axi_hn_rdata,
    output logic [         1:0] axi_hn_rresp,
    output logic                axi_hn_rlast,
    // Write address
    input  logic                hn_axi_awvalid,
    output logic                axi_hn_awready,
    input  logic [AXI_ID_W-1:0] hn_axi_awid,
    input  addr_t               hn_axi_awaddr,
    input  logic [         7:0] hn_axi_awlen,
    input  logic [         2:0] hn_axi_awsize,
    input  logic [         1:0] hn_axi_awburst,
    // Write data
    input  logic                hn_axi_wvalid,
    output logic                axi_hn_wready,
    input  data_t               hn_axi_wdata,
    input  logic [DATA_W/8-1:0] hn_axi_wstrb,
    input  logic                hn_axi_wlast,
    // Write response
    output logic                axi_hn_bvalid,
    input  logic                hn_axi_bready,
    output logic [AXI_ID_W-1:0] axi_hn_bid,
    output logic [         1:0] axi_hn_bresp
);

  localparam logic [1:0] RESP_OKAY   = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] BURST_INCR  = 2'b01;

  // ==========================================================================
  // Knobs
  // ==========================================================================

  int unsigned latency_min     = 2;
  int unsigned latency_max     = 20;
  bit          fixed_latency   = 1'b0;
  int unsigned fixed_cycles    = 40;
  int unsigned ar_ready_pct    = 100;
  int unsigned aw_ready_pct    = 100;
  int unsigned w_ready_pct     = 100;
  int unsigned r_valid_pct     = 100;
  int unsigned b_valid_pct     = 100;
  int unsigned rresp_error_pct = 0;
  int unsigned bresp_error_pct = 0;

  // Lines whose every write is answered with SLVERR
  bit          bresp_error_line[line_key_t];

  // ==========================================================================
  // State
  // ==========================================================================

  typedef struct {
    int         id;
    line_key_t  line;
    longint     due;
    line_data_t data;
    bit         error;
  } read_t;

  typedef struct {
    int        id;
    line_key_t line;
  } write_t;

  typedef struct {
    data_t                data;
    logic [DATA_W/8-1:0]  strb;
    logic                 last;
  } wbeat_t;

  typedef struct {
    int        id;
    line_key_t line;
    longint    due;
    bit        error;
  } bresp_t;

  read_t       reads[$];
  read_t       read_now;
  bit          read_active;
  int          read_beat;
  write_t      aw_q[$];
  wbeat_t      w_q[$];
  bresp_t      b_q[$];
  bresp_t      b_now;
  bit          b_active;
  line_key_t   write_lines[int];

  // Payloads held while a valid waits for ready
  bit          ar_wait;
  bit          aw_wait;
  bit          w_wait;
  logic [$bits(addr_t)+AXI_ID_W+13-1:0] ar_held;
  logic [$bits(addr_t)+AXI_ID_W+13-1:0] aw_held;
  logic [DATA_W+DATA_W/8:0]             w_held;

  // Statistics
  int          read_count = 0;
  int          write_count = 0;
  longint      first_ar_cycle = -1;
  longint      last_activity = 0;

  cghn_ref_model rm;
  bit            seeded = 1'b0;

  initial begin
    rm = ref_model();
  end

  function automatic longint latency();
    if (fixed_latency) return fixed_cycles;
    return latency_min + $urandom_range(latency_max - latency_min);
  endfunction

  function automatic bit roll(int unsigned pct);
    if (fixed_latency) return 1'b1;
    return $urandom_range(99) < pct;
  endfunction

  function automatic void check_address(string name, addr_t addr, logic [7:0] len,
                                        logic [2:0] size, logic [1:0] burst);
    if (addr[OFFSET_W-1:0] != '0 || addr[IL_LSB+:IL_W] != strap) begin
      rm.fail($sformatf("AXI %s address %h is not a line of this instance", name, addr));
    end
    if (len != 8'(AXI_LEN) || size != 3'(AXI_SIZE) || burst != BURST_INCR) begin
      rm.fail($sformatf("AXI %s burst len %0d size %0d burst %0d", name, len, size, burst));
    end
  endfunction

  function automatic bit line_written(line_key_t line);
    foreach (write_lines[id]) if (write_lines[id] == line) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit id_older_pending(int index);
    for (int i = 0; i < index; i++) if (reads[i].id == reads[index].id) return 1'b1;
    return 1'b0;
  endfunction

  // ==========================================================================
  // Cycle
  // ==========================================================================

  always @(posedge clk or negedge rst_n) begin
    if (!seeded) begin
      void'($urandom(tb_seed() * 131 + 7));
      seeded = 1'b1;
    end

    // Transfers in flight are abandoned, the content stays
    if (rst_n !== 1'b1) begin
      reads.delete();
      aw_q.delete();
      w_q.delete();
      b_q.delete();
      write_lines.delete();
      read_active = 1'b0;
      b_active    = 1'b0;
      ar_wait     = 1'b0;
      aw_wait     = 1'b0;
      w_wait      = 1'b0;
      axi_hn_arready <= 1'b0;
      axi_hn_awready <= 1'b0;
      axi_hn_wready  <= 1'b0;
      axi_hn_rvalid  <= 1'b0;
      axi_hn_bvalid  <= 1'b0;
      axi_hn_rid     <= '0;
      axi_hn_rdata   <= '0;
      axi_hn_rresp   <= '0;
      axi_hn_rlast   <= 1'b0;
      axi_hn_bid     <= '0;
      axi_hn_bresp   <= '0;
    end else begin

      // Valid held stable until ready
      if (ar_wait && (hn_axi_arvalid !== 1'b1 ||
          {hn_axi_araddr, hn_axi_arid, hn_axi_arlen, hn_axi_arsize, hn_axi_arburst} !== ar_held)) begin
        rm.fail("AXI AR changed or dropped before arready");
      end
      if (aw_wait && (hn_axi_awvalid !== 1'b1 ||
          {hn_axi_awaddr, hn_axi_awid, hn_axi_awlen, hn_axi_awsize, hn_axi_awburst} !== aw_held)) begin
        rm.fail("AXI AW changed or dropped before awready");
      end
      if (w_wait && (hn_axi_wvalid !== 1'b1 ||
          {hn_axi_wdata, hn_axi_wstrb, hn_axi_wlast} !== w_held)) begin
        rm.fail("AXI W changed or dropped before wready");
      end
      if ($isunknown({hn_axi_arvalid, hn_axi_awvalid, hn_axi_wvalid, hn_axi_rready,
                      hn_axi_bready})) begin
        rm.fail("AXI valid or ready of the master is unknown");
      end
      ar_wait = hn_axi_arvalid === 1'b1 && !axi_hn_arready;
      aw_wait = hn_axi_awvalid === 1'b1 && !axi_hn_awready;
      w_wait  = hn_axi_wvalid === 1'b1 && !axi_hn_wready;
      ar_held = {hn_axi_araddr, hn_axi_arid, hn_axi_arlen, hn_axi_arsize, hn_axi_arburst};
      aw_held = {hn_axi_awaddr, hn_axi_awid, hn_axi_awlen, hn_axi_awsize, hn_axi_awburst};
      w_held  = {hn_axi_wdata, hn_axi_wstrb, hn_axi_wlast};

      if (hn_axi_arvalid === 1'b1 && first_ar_cycle < 0) first_ar_cycle = cycle;

      // Read address
      if (hn_axi_arvalid === 1'b1 && axi_hn_arready) begin
        read_t read;
        check_address("AR", hn_axi_araddr, hn_axi_arlen, hn_axi_arsize, hn_axi_arburst);
        read.id    = int'(hn_axi_arid);
        read.line  = line_of(hn_axi_araddr);
        read.due   = cycle + latency();
        read.data  = rm.mem_read(read.line);
        read.error = rresp_error_pct != 0 && $urandom_range(99) < rresp_error_pct;
        if (line_written(read.line)) begin
          rm.fail($sformatf("AXI read of line %h while its write waits for BRESP", read.line));
        end
        if (read.error) rm.mem_read_error[read.line] = 1'b1;
        trace(read.line, $sformatf("AXI read id %0d returns %h", read.id,
                                   read.data[BEATS*DATA_W-1-:32]));
        reads.push_back(read);
        read_count++;
        last_activity = cycle;
      end

      // Write address
      if (hn_axi_awvalid === 1'b1 && axi_hn_awready) begin
        write_t write;
        check_address("AW", hn_axi_awaddr, hn_axi_awlen, hn_axi_awsize, hn_axi_awburst);
        write.id   = int'(hn_axi_awid);
        write.line = line_of(hn_axi_awaddr);
        if (write.id >= WR_TABLE_DEPTH) rm.fail($sformatf("AXI AWID %0d", write.id));
        if (write_lines.exists(write.id)) begin
          rm.fail($sformatf("AXI AWID %0d reused before its BRESP", write.id));
        end
        if (line_written(write.line)) begin
          rm.fail($sformatf("AXI write of line %h while its last write waits for BRESP",
                            write.line));
        end
        write_lines[write.id] = write.line;
        aw_q.push_back(write);
        last_activity = cycle;
      end

      // Write data, paired with the addresses in order
      if (hn_axi_wvalid === 1'b1 && axi_hn_wready) begin
        if (hn_axi_wstrb !== '1) rm.fail("AXI write strobes not all set");
        w_q.push_back('{data: hn_axi_wdata, strb: hn_axi_wstrb, last: hn_axi_wlast});
        last_activity = cycle;
      end
      while (aw_q.size() != 0 && w_q.size() >= BEATS) begin
        write_t     write;
        line_data_t data;
        bit         error;
        write = aw_q.pop_front();
        for (int beat = 0; beat < BEATS; beat++) begin
          wbeat_t wbeat;
          wbeat = w_q.pop_front();
          if (wbeat.last !== (beat == BEATS - 1)) rm.fail("AXI wlast not on the second beat");
          data[beat*DATA_W+:DATA_W] = wbeat.data;
        end
        error = bresp_error_pct != 0 && $urandom_range(99) < bresp_error_pct;
        if (bresp_error_line.exists(write.line)) error = 1'b1;
        trace(write.line, $sformatf("AXI write id %0d data %h", write.id, data[BEATS*DATA_W-1-:32]));
        if (error) begin
          rm.mem_write_error[write.line] = 1'b1;
          rm.mark_lost(write.line);
        end else begin
          rm.mem_write(write.line, data);
        end
        b_q.push_back('{id: write.id, line: write.line, due: cycle + latency(), error: error});
        write_count++;
      end

      // Read data, one burst at a time, any order across IDs
      if (axi_hn_rvalid && hn_axi_rready === 1'b1) begin
        read_beat++;
        if (read_beat == BEATS) read_active = 1'b0;
        last_activity = cycle;
      end
      if (!read_active) begin
        int ready[$];
        ready.delete();
        foreach (reads[i]) begin
          if (reads[i].due <= cycle + 1 && !id_older_pending(i)) ready.push_back(i);
        end
        if (ready.size() != 0) begin
          int pick;
          pick = ready[fixed_latency ? 0 : $urandom_range(ready.size() - 1)];
          read_now = reads[pick];
          reads.delete(pick);
          read_active = 1'b1;
          read_beat = 0;
        end
      end
      if (read_active && ((axi_hn_rvalid && hn_axi_rready !== 1'b1) || roll(r_valid_pct))) begin
        axi_hn_rvalid <= 1'b1;
        axi_hn_rid    <= AXI_ID_W'(read_now.id);
        axi_hn_rdata  <= read_now.data[read_beat*DATA_W+:DATA_W];
        axi_hn_rresp  <= read_now.error ? RESP_SLVERR : RESP_OKAY;
        axi_hn_rlast  <= read_beat == BEATS - 1;
      end else begin
        axi_hn_rvalid <= 1'b0;
      end

      // Write responses, any order
      if (axi_hn_bvalid && hn_axi_bready === 1'b1) begin
        trace(b_now.line, $sformatf("AXI BRESP id %0d", b_now.id));
        write_lines.delete(b_now.id);
        b_active = 1'b0;
        last_activity = cycle;
      end
      if (!b_active) begin
        int ready[$];
        ready.delete();
        foreach (b_q[i]) if (b_q[i].due <= cycle + 1) ready.push_back(i);
        if (ready.size() != 0) begin
          int pick;
          pick = ready[fixed_latency ? 0 : $urandom_range(ready.size() - 1)];
          b_now = b_q[pick];
          b_q.delete(pick);
          b_active = 1'b1;
        end
      end
      if (b_active && ((axi_hn_bvalid && hn_axi_bready !== 1'b1) || roll(b_valid_pct))) begin
        axi_hn_bvalid <= 1'b1;
        axi_hn_bid    <= AXI_ID_W'(b_now.id);
        axi_hn_bresp  <= b_now.error ? RESP_SLVERR : RESP_OKAY;
      end else begin
        axi_hn_bvalid <= 1'b0;
      end

      axi_hn_arready <= roll(ar_ready_pct);
      axi_hn_awready <= roll(aw_ready_pct);
      axi_hn_wready  <= roll(w_ready_pct);
    end
  end

  function automatic bit quiet();
    return reads.size() == 0 && !read_active && aw_q.size() == 0 && w_q.size() == 0 &&
        b_q.size() == 0 && !b_active && write_lines.size() == 0;
  endfunction

endmodule
