// ============================================================================
// cghn_slc_axi_mem.sv : AXI4 memory model of the slice's downstream port
// ============================================================================

module cghn_slc_axi_mem
  import cghn_slc_pkg::*;
  import cghn_slc_tb_pkg::*;
  import cghn_slc_ref_pkg::*;
(
    input  logic                clk,
    input  logic                rst_n,
    // Read address
    input  logic                slc_mem_arvalid,
    output logic                mem_slc_arready,
    input  logic [MEM_ID_W-1:0] slc_mem_arid,
    input  addr_t               slc_mem_araddr,
    input  logic [         7:0] slc_mem_arlen,
    input  logic [         2:0] slc_mem_arsize,
    input  logic [         1:0] slc_mem_arburst,
    // Read data
    output logic                mem_slc_rvalid,
    input  logic                slc_mem_rready,
    output logic [MEM_ID_W-1:0] mem_slc_rid,
    output data_t               mem_slc_rdata,
    output resp_t               mem_slc_rresp,
    output logic                mem_slc_rlast,
    // Write address
    input  logic                slc_mem_awvalid,
    output logic                mem_slc_awready,
    input  logic [MEM_ID_W-1:0] slc_mem_awid,
    input  addr_t               slc_mem_awaddr,
    input  logic [         7:0] slc_mem_awlen,
    input  logic [         2:0] slc_mem_awsize,
    input  logic [         1:0] slc_mem_awburst,
    // Write data
    input  logic                slc_mem_wvalid,
    output logic                mem_slc_wready,
    input  data_t               slc_mem_wdata,
    input  strb_t               slc_mem_wstrb,
    input  logic                slc_mem_wlast,
    // Write response
    output logic                mem_slc_bvalid,
    input  logic                slc_mem_bready,
    output logic [MEM_ID_W-1:0] mem_slc_bid,
    output resp_t               mem_slc_bresp
);

  // ==========================================================================
  // Knobs
  // ==========================================================================

  int unsigned latency_min     = 2;
  int unsigned latency_max     = 20;
  int unsigned b_latency_min   = 2;
  int unsigned b_latency_max   = 20;
  int unsigned ar_ready_pct    = 100;
  int unsigned aw_ready_pct    = 100;
  int unsigned w_ready_pct     = 100;
  int unsigned w_ready_period  = 0;
  int unsigned r_valid_pct     = 100;
  int unsigned b_valid_pct     = 100;
  int unsigned rresp_error_pct = 0;
  int unsigned bresp_error_pct = 0;

  // R beats of different IDs may interleave
  bit          interleave      = 1'b1;

  // ==========================================================================
  // State
  // ==========================================================================

  typedef struct {
    int          id;
    line_key_t   line;
    longint      due;
    line_value_t data;
    bit [1:0]    error;
    int          beat;
  } read_t;

  typedef struct {
    int        id;
    line_key_t line;
  } write_t;

  typedef struct {
    data_t data;
    strb_t strb;
    logic  last;
  } wbeat_t;

  typedef struct {
    int        id;
    line_key_t line;
    longint    due;
    bit        error;
  } bresp_t;

  read_t     reads[$];
  int        read_now;
  write_t    aw_q[$];
  wbeat_t    w_q[$];
  bresp_t    b_q[$];
  bresp_t    b_now;
  bit        b_active;
  int        write_open[line_key_t];
  int        read_open [line_key_t];
  bit        read_id_open [int];
  bit        write_id_open[int];

  int        read_count;
  int        write_count;
  int        error_reads;
  int        error_writes;
  longint    last_activity;
  longint    ar_seen_cycle;

  cghn_slc_ref_model rm;
  bit                seeded = 1'b0;
  bit                trace_on;

  initial begin
    rm = ref_model();
    trace_on = $test$plusargs("mem_trace");
  end

  function automatic longint latency(int unsigned low, int unsigned high);
    return longint'(low + $urandom_range(high - low));
  endfunction

  function automatic bit roll(int unsigned pct);
    return $urandom_range(99) < pct;
  endfunction

  function automatic void check_request(string name, addr_t addr, logic [7:0] len,
                                        logic [2:0] size, logic [1:0] burst);
    if (addr[OFFSET_W-1:0] != '0 || addr[IL_LSB+:IL_W] != strap) begin
      rm.fail($sformatf("memory %s address %h is not a line of this slice", name, addr));
    end
    if (len != 8'd1 || size != AXI_SIZE_32 || burst != AXI_BURST_INCR) begin
      rm.fail($sformatf("memory %s len %0d size %0d burst %0d", name, len, size, burst));
    end
  endfunction

  // A read is the next of its ID when no older read of the ID has beats left
  function automatic bit read_eligible(int index);
    if (reads[index].due > cycle + 1) return 1'b0;
    for (int i = 0; i < index; i++) if (reads[i].id == reads[index].id) return 1'b0;
    return 1'b1;
  endfunction

  function automatic bit b_eligible(int index);
    if (b_q[index].due > cycle + 1) return 1'b0;
    for (int i = 0; i < index; i++) if (b_q[i].id == b_q[index].id) return 1'b0;
    return 1'b1;
  endfunction

  function automatic void clear();
    reads.delete();
    aw_q.delete();
    w_q.delete();
    b_q.delete();
    write_open.delete();
    read_open.delete();
    read_id_open.delete();
    write_id_open.delete();
    read_now = -1;
    b_active = 1'b0;
  endfunction

  function automatic bit quiet();
    return reads.size() == 0 && aw_q.size() == 0 && w_q.size() == 0 && b_q.size() == 0 &&
        !b_active;
  endfunction

  // ==========================================================================
  // Cycle
  // ==========================================================================

  always @(posedge clk or negedge rst_n) begin
    if (!seeded) begin
      void'($urandom(tb_seed() * 131 + 7));
      seeded = 1'b1;
    end

    // Transfers in flight are dropped, the contents stay
    if (rst_n !== 1'b1) begin
      clear();
      mem_slc_arready <= 1'b0;
      mem_slc_awready <= 1'b0;
      mem_slc_wready  <= 1'b0;
      mem_slc_rvalid  <= 1'b0;
      mem_slc_bvalid  <= 1'b0;
      mem_slc_rid     <= '0;
      mem_slc_rdata   <= '0;
      mem_slc_rresp   <= '0;
      mem_slc_rlast   <= 1'b0;
      mem_slc_bid     <= '0;
      mem_slc_bresp   <= '0;
    end else begin

      // Write responses taken; the line is open to other traffic again
      if (mem_slc_bvalid && slc_mem_bready === 1'b1) begin
        write_open[b_now.line]--;
        if (write_open[b_now.line] == 0) write_open.delete(b_now.line);
        write_id_open.delete(b_now.id);
        b_active = 1'b0;
        last_activity = cycle;
      end

      // Read address
      if (slc_mem_arvalid === 1'b1 && mem_slc_arready) begin
        read_t read;
        int    owner;
        check_request("AR", slc_mem_araddr, slc_mem_arlen, slc_mem_arsize, slc_mem_arburst);
        read.id   = int'(slc_mem_arid);
        read.line = line_of(slc_mem_araddr);
        read.due  = cycle + latency(latency_min, latency_max);
        read.data = rm.mem_value(read.line);
        read.beat = 0;
        if (write_open.exists(read.line)) begin
          rm.fail($sformatf("memory read of line %h while its write has no B", read.line));
        end
        if (read_open.exists(read.line)) begin
          rm.fail($sformatf("memory read of line %h while another read of it is outstanding",
                            read.line));
        end
        if (read.id >= TRK_DEPTH || read_id_open.exists(read.id)) begin
          rm.fail($sformatf("memory read ID %0d out of range or outstanding", read.id));
        end
        read_open[read.line]++;
        read_id_open[read.id] = 1'b1;
        owner = rm.mem_read_owner(read.line);
        read.error = '0;
        if (rm.take_read_error(read.line) || roll(rresp_error_pct)) begin
          read.error = 2'($urandom_range(1, 3));
          error_reads++;
        end
        rm.mem_read_result(owner, read.error != 0);
        reads.push_back(read);
        if (trace_on) $display("[%0d] memory AR id %0d line %h error %b", cycle, read.id, read.line,
                               read.error);
        read_count++;
        ar_seen_cycle = cycle;
        last_activity = cycle;
      end

      // Write address
      if (slc_mem_awvalid === 1'b1 && mem_slc_awready) begin
        write_t write;
        check_request("AW", slc_mem_awaddr, slc_mem_awlen, slc_mem_awsize, slc_mem_awburst);
        write.id   = int'(slc_mem_awid);
        write.line = line_of(slc_mem_awaddr);
        if (write_open.exists(write.line) || read_open.exists(write.line)) begin
          rm.fail($sformatf("memory write of line %h while another transfer of it is outstanding",
                            write.line));
        end
        if (write.id >= OWT_DEPTH || write_id_open.exists(write.id)) begin
          rm.fail($sformatf("memory write ID %0d out of range or outstanding", write.id));
        end
        write_id_open[write.id] = 1'b1;
        write_open[write.line]++;
        aw_q.push_back(write);
        last_activity = cycle;
      end

      // Write data, paired with the addresses in order
      if (slc_mem_wvalid === 1'b1 && mem_slc_wready) begin
        w_q.push_back('{data: slc_mem_wdata, strb: slc_mem_wstrb, last: slc_mem_wlast});
        last_activity = cycle;
      end
      while (aw_q.size() != 0 && w_q.size() >= 2) begin
        write_t      write;
        line_value_t data;
        line_mask_t  strb;
        bit          error;
        write = aw_q.pop_front();
        for (int beat = 0; beat < 2; beat++) begin
          wbeat_t wbeat;
          wbeat = w_q.pop_front();
          if (wbeat.last !== (beat == 1)) rm.fail("memory WLAST not on the second beat");
          data[beat*DATA_W+:DATA_W] = wbeat.data;
          strb[beat*STRB_W+:STRB_W] = wbeat.strb;
        end
        error = rm.write_error_line.exists(write.line) || roll(bresp_error_pct);
        if (error) error_writes++;
        if (trace_on) $display("[%0d] memory W id %0d line %h strobes %h error %b", cycle, write.id,
                               write.line, strb, error);
        rm.mem_write(write.line, data, strb, error);
        b_q.push_back('{id: write.id, line: write.line, due: cycle + latency(b_latency_min,
                        b_latency_max), error: error});
        write_count++;
      end

      // Read data: one beat a cycle, in order within an ID
      if (mem_slc_rvalid && slc_mem_rready === 1'b1) begin
        read_t done_read;
        done_read = reads[read_now];
        if (trace_on) $display("[%0d] memory R id %0d beat %0d", cycle, done_read.id,
                               done_read.beat);
        done_read.beat++;
        if (done_read.beat == 2) begin
          read_open[done_read.line]--;
          if (read_open[done_read.line] == 0) read_open.delete(done_read.line);
          read_id_open.delete(done_read.id);
          reads.delete(read_now);
        end else begin
          reads[read_now] = done_read;
        end
        read_now = -1;
        last_activity = cycle;
      end
      if (!mem_slc_rvalid || slc_mem_rready === 1'b1) begin
        int ready[$];
        int pick;
        ready.delete();
        pick = -1;
        foreach (reads[i]) begin
          if (reads[i].beat == 1 && !interleave) pick = i;
          if (read_eligible(i)) ready.push_back(i);
        end
        if (pick < 0 && ready.size() != 0 && roll(r_valid_pct)) begin
          pick = ready[$urandom_range(ready.size() - 1)];
        end
        if (pick >= 0) begin
          read_t read;
          read = reads[pick];
          read_now = pick;
          mem_slc_rvalid <= 1'b1;
          mem_slc_rid    <= MEM_ID_W'(read.id);
          mem_slc_rdata  <= read.error[read.beat] ? random_beat() :
              read.data[read.beat*DATA_W+:DATA_W];
          mem_slc_rresp  <= read.error[read.beat] ? ($urandom_range(1) ? AXI_SLVERR : AXI_DECERR) :
              AXI_OKAY;
          mem_slc_rlast  <= read.beat == 1;
        end else begin
          mem_slc_rvalid <= 1'b0;
        end
      end

      // Write responses, any order between IDs
      if (!b_active) begin
        int ready[$];
        ready.delete();
        foreach (b_q[i]) if (b_eligible(i)) ready.push_back(i);
        if (ready.size() != 0 && roll(b_valid_pct)) begin
          int pick;
          pick = ready[$urandom_range(ready.size() - 1)];
          b_now = b_q[pick];
          b_q.delete(pick);
          b_active = 1'b1;
          mem_slc_bid   <= MEM_ID_W'(b_now.id);
          mem_slc_bresp <= b_now.error ? ($urandom_range(1) ? AXI_SLVERR : AXI_DECERR) : AXI_OKAY;
        end
      end
      mem_slc_bvalid <= b_active;

      mem_slc_arready <= roll(ar_ready_pct);
      mem_slc_awready <= roll(aw_ready_pct);
      mem_slc_wready  <= w_ready_period != 0 ? cycle % w_ready_period == 0 : roll(w_ready_pct);
    end
  end

endmodule
