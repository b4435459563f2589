// ============================================================================
// tb_cghn_mem.sv : unit test of the memory port and data buffer
// ============================================================================

module tb_cghn_mem;
  import cghn_pkg::*;

  localparam int LINES = 12;
  localparam int ENTRIES = TRK_DEPTH;
  localparam int FLUSH_WINDOW = 4;
  localparam int STALL_LIMIT = 20000;
  localparam int MAX_ERRORS = 20;
  localparam inst_t INSTANCE = 2'd2;
  localparam logic [1:0] RESP_OKAY = 2'b00;

  typedef logic [BEATS*DATA_W-1:0] line_data_t;

  typedef enum int {
    E_FREE,
    E_READ,
    E_READ_CHECK,
    E_FILL,
    E_WRITE_REQ,
    E_WRITE_WAIT,
    E_FLUSH
  } entry_state_e;

  typedef struct {
    int    entry;
    beat_t beat;
  } beat_ref_t;

  // ==========================================================================
  // Design under test
  // ==========================================================================

  logic                           clk;
  logic                           rst_n;
  line_t                          sf_mem_chk_line;
  logic                           mem_sf_wr_hit;
  logic                           sf_mem_rd_valid;
  mem_req_t                       sf_mem_rd;
  logic                           trk_mem_rd_valid;
  mem_req_t                       trk_mem_rd;
  logic                           mem_trk_rd_ready;
  logic                           trk_mem_wr_valid;
  mem_wr_t                        trk_mem_wr;
  logic                           mem_trk_wr_ready;
  logic                           trk_mem_flush_valid;
  mem_req_t                       trk_mem_flush;
  logic                           mem_trk_flush_ready;
  logic                           mem_trk_rd_done_valid;
  mem_rd_done_t                   mem_trk_rd_done;
  logic                           mem_trk_wr_drained_valid;
  trk_t                           mem_trk_wr_drained_idx;
  logic                           mem_trk_flush_done_valid;
  mem_flush_done_t                mem_trk_flush_done;
  logic                           mem_dbuf_wr_valid;
  dbuf_wr_t                       mem_dbuf_wr;
  logic                           dbuf_mem_wr_ready;
  logic                           mem_dbuf_rd_valid;
  dbuf_rd_t                       mem_dbuf_rd;
  logic                           dbuf_mem_rd_ready;
  logic                           dbuf_mem_rd_data_valid;
  data_t                          dbuf_mem_rd_data;
  logic                           hn_axi_arvalid;
  logic                           axi_hn_arready;
  logic            [AXI_ID_W-1:0] hn_axi_arid;
  addr_t                          hn_axi_araddr;
  logic            [         7:0] hn_axi_arlen;
  logic            [         2:0] hn_axi_arsize;
  logic            [         1:0] hn_axi_arburst;
  logic                           axi_hn_rvalid;
  logic                           hn_axi_rready;
  logic            [AXI_ID_W-1:0] axi_hn_rid;
  data_t                          axi_hn_rdata;
  logic            [         1:0] axi_hn_rresp;
  logic                           axi_hn_rlast;
  logic                           hn_axi_awvalid;
  logic                           axi_hn_awready;
  logic            [AXI_ID_W-1:0] hn_axi_awid;
  addr_t                          hn_axi_awaddr;
  logic            [         7:0] hn_axi_awlen;
  logic            [         2:0] hn_axi_awsize;
  logic            [         1:0] hn_axi_awburst;
  logic                           hn_axi_wvalid;
  logic                           axi_hn_wready;
  data_t                          hn_axi_wdata;
  logic            [DATA_W/8-1:0] hn_axi_wstrb;
  logic                           hn_axi_wlast;
  logic                           axi_hn_bvalid;
  logic                           hn_axi_bready;
  logic            [AXI_ID_W-1:0] axi_hn_bid;
  logic            [         1:0] axi_hn_bresp;
  logic                           mem_fen_synd_valid;
  synd_t                          mem_fen_synd;
  logic                           fen_mem_synd_ready;
  logic                           mem_reg_bresp_error_event;
  cl_vec_t                        ing_dbuf_wr_valid;
  dbuf_wr_t                       ing_dbuf_wr               [N_CLUSTERS];
  cl_vec_t                        dbuf_ing_wr_ready;
  cl_vec_t                        rsp_dbuf_rd_valid;
  dbuf_rd_t                       rsp_dbuf_rd               [N_CLUSTERS];
  cl_vec_t                        dbuf_rsp_rd_ready;
  cl_vec_t                        dbuf_rsp_rd_data_valid;
  data_t                          dbuf_rsp_rd_data          [N_CLUSTERS];

  // Slave knobs
  int unsigned                    knob_ar_ready_pct;
  int unsigned                    knob_r_valid_pct;
  int unsigned                    knob_aw_ready_pct;
  int unsigned                    knob_w_ready_pct;
  int unsigned                    knob_b_valid_pct;
  int unsigned                    knob_latency_max;
  int unsigned                    knob_rresp_error_pct;
  int unsigned                    knob_bresp_error_pct;
  logic                           knob_hold_b;

  cghn_mem u_mem (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .soc_hn_instance          (INSTANCE),
      .sf_mem_chk_line          (sf_mem_chk_line),
      .mem_sf_wr_hit            (mem_sf_wr_hit),
      .sf_mem_rd_valid          (sf_mem_rd_valid),
      .sf_mem_rd                (sf_mem_rd),
      .trk_mem_rd_valid         (trk_mem_rd_valid),
      .trk_mem_rd               (trk_mem_rd),
      .mem_trk_rd_ready         (mem_trk_rd_ready),
      .trk_mem_wr_valid         (trk_mem_wr_valid),
      .trk_mem_wr               (trk_mem_wr),
      .mem_trk_wr_ready         (mem_trk_wr_ready),
      .trk_mem_flush_valid      (trk_mem_flush_valid),
      .trk_mem_flush            (trk_mem_flush),
      .mem_trk_flush_ready      (mem_trk_flush_ready),
      .mem_trk_rd_done_valid    (mem_trk_rd_done_valid),
      .mem_trk_rd_done          (mem_trk_rd_done),
      .mem_trk_wr_drained_valid (mem_trk_wr_drained_valid),
      .mem_trk_wr_drained_idx   (mem_trk_wr_drained_idx),
      .mem_trk_flush_done_valid (mem_trk_flush_done_valid),
      .mem_trk_flush_done       (mem_trk_flush_done),
      .mem_dbuf_wr_valid        (mem_dbuf_wr_valid),
      .mem_dbuf_wr              (mem_dbuf_wr),
      .dbuf_mem_wr_ready        (dbuf_mem_wr_ready),
      .mem_dbuf_rd_valid        (mem_dbuf_rd_valid),
      .mem_dbuf_rd              (mem_dbuf_rd),
      .dbuf_mem_rd_ready        (dbuf_mem_rd_ready),
      .dbuf_mem_rd_data_valid   (dbuf_mem_rd_data_valid),
      .dbuf_mem_rd_data         (dbuf_mem_rd_data),
      .hn_axi_arvalid           (hn_axi_arvalid),
      .axi_hn_arready           (axi_hn_arready),
      .hn_axi_arid              (hn_axi_arid),
      .hn_axi_araddr            (hn_axi_araddr),
      .hn_axi_arlen             (hn_axi_arlen),
      .hn_axi_arsize            (hn_axi_arsize),
      .hn_axi_arburst           (hn_axi_arburst),
      .axi_hn_rvalid            (axi_hn_rvalid),
      .hn_axi_rready            (hn_axi_rready),
      .axi_hn_rid               (axi_hn_rid),
      .axi_hn_rdata             (axi_hn_rdata),
      .axi_hn_rresp             (axi_hn_rresp),
      .axi_hn_rlast             (axi_hn_rlast),
      .hn_axi_awvalid           (hn_axi_awvalid),
      .axi_hn_awready           (axi_hn_awready),
      .hn_axi_awid              (hn_axi_awid),
      .hn_axi_awaddr            (hn_axi_awaddr),
      .hn_axi_awlen             (hn_axi_awlen),
      .hn_axi_awsize            (hn_axi_awsize),
      .hn_axi_awburst           (hn_axi_awburst),
      .hn_axi_wvalid            (hn_axi_wvalid),
      .axi_hn_wready            (axi_hn_wready),
      .hn_axi_wdata             (hn_axi_wdata),
      .hn_axi_wstrb             (hn_axi_wstrb),
      .hn_axi_wlast             (hn_axi_wlast),
      .axi_hn_bvalid            (axi_hn_bvalid),
      .hn_axi_bready            (hn_axi_bready),
      .axi_hn_bid               (axi_hn_bid),
      .axi_hn_bresp             (axi_hn_bresp),
      .mem_fen_synd_valid       (mem_fen_synd_valid),
      .mem_fen_synd             (mem_fen_synd),
      .fen_mem_synd_ready       (fen_mem_synd_ready),
      .mem_reg_bresp_error_event(mem_reg_bresp_error_event)
  );

  cghn_dbuf u_dbuf (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .ing_dbuf_wr_valid     (ing_dbuf_wr_valid),
      .ing_dbuf_wr           (ing_dbuf_wr),
      .dbuf_ing_wr_ready     (dbuf_ing_wr_ready),
      .mem_dbuf_wr_valid     (mem_dbuf_wr_valid),
      .mem_dbuf_wr           (mem_dbuf_wr),
      .dbuf_mem_wr_ready     (dbuf_mem_wr_ready),
      .rsp_dbuf_rd_valid     (rsp_dbuf_rd_valid),
      .rsp_dbuf_rd           (rsp_dbuf_rd),
      .dbuf_rsp_rd_ready     (dbuf_rsp_rd_ready),
      .dbuf_rsp_rd_data_valid(dbuf_rsp_rd_data_valid),
      .dbuf_rsp_rd_data      (dbuf_rsp_rd_data),
      .mem_dbuf_rd_valid     (mem_dbuf_rd_valid),
      .mem_dbuf_rd           (mem_dbuf_rd),
      .dbuf_mem_rd_ready     (dbuf_mem_rd_ready),
      .dbuf_mem_rd_data_valid(dbuf_mem_rd_data_valid),
      .dbuf_mem_rd_data      (dbuf_mem_rd_data)
  );

  tb_cghn_mem_axi u_axi (
      .clk                 (clk),
      .rst_n               (rst_n),
      .knob_ar_ready_pct   (knob_ar_ready_pct),
      .knob_r_valid_pct    (knob_r_valid_pct),
      .knob_aw_ready_pct   (knob_aw_ready_pct),
      .knob_w_ready_pct    (knob_w_ready_pct),
      .knob_b_valid_pct    (knob_b_valid_pct),
      .knob_latency_max    (knob_latency_max),
      .knob_rresp_error_pct(knob_rresp_error_pct),
      .knob_bresp_error_pct(knob_bresp_error_pct),
      .knob_hold_b         (knob_hold_b),
      .hn_axi_arvalid      (hn_axi_arvalid),
      .axi_hn_arready      (axi_hn_arready),
      .hn_axi_arid         (hn_axi_arid),
      .hn_axi_araddr       (hn_axi_araddr),
      .axi_hn_rvalid       (axi_hn_rvalid),
      .hn_axi_rready       (hn_axi_rready),
      .axi_hn_rid          (axi_hn_rid),
      .axi_hn_rdata        (axi_hn_rdata),
      .axi_hn_rresp        (axi_hn_rresp),
      .axi_hn_rlast        (axi_hn_rlast),
      .hn_axi_awvalid      (hn_axi_awvalid),
      .axi_hn_awready      (axi_hn_awready),
      .hn_axi_awid         (hn_axi_awid),
      .hn_axi_awaddr       (hn_axi_awaddr),
      .hn_axi_wvalid       (hn_axi_wvalid),
      .axi_hn_wready       (axi_hn_wready),
      .hn_axi_wdata        (hn_axi_wdata),
      .hn_axi_wlast        (hn_axi_wlast),
      .axi_hn_bvalid       (axi_hn_bvalid),
      .hn_axi_bready       (hn_axi_bready),
      .axi_hn_bid          (axi_hn_bid),
      .axi_hn_bresp        (axi_hn_bresp)
  );

  // ==========================================================================
  // Test state
  // ==========================================================================

  // Lines and expected memory
  line_t        pool               [         LINES];
  bit           locked             [         LINES];
  bit           known              [         LINES];
  line_data_t   expected           [         LINES];
  int           wr_accepted        [         LINES];
  int           wr_answered        [         LINES];
  int           wr_released        [         LINES];
  line_data_t   wr_data_queue      [         LINES] [$];
  bit           b_error            [         LINES] [$];
  longint       b_cycle            [         LINES] [$];

  // Tracker entries
  entry_state_e entry_state        [       ENTRIES];
  int           entry_line         [       ENTRIES];
  line_data_t   entry_data         [       ENTRIES];
  bit           entry_known        [       ENTRIES];
  bit           entry_rresp_error  [       ENTRIES];
  int           entry_beats        [       ENTRIES];
  longint       entry_start        [       ENTRIES];
  int           flush_low          [       ENTRIES];
  int           flush_target       [       ENTRIES];

  // Request queues toward the ports
  int           sf_queue           [             $];
  int           trk_rd_queue       [             $];
  int           trk_wr_queue       [             $];
  int           flush_queue        [             $];
  beat_ref_t    wdat_queue         [    N_CLUSTERS] [$];
  beat_ref_t    dat_queue          [    N_CLUSTERS] [$];
  bit           wdat_shown         [    N_CLUSTERS];
  bit           dat_shown          [    N_CLUSTERS];
  bit           dat_wait           [    N_CLUSTERS];
  beat_ref_t    dat_wait_ref       [    N_CLUSTERS];

  // Bus monitor
  line_t        aw_line_of         [WR_TABLE_DEPTH];
  line_data_t   aw_data_of         [WR_TABLE_DEPTH];
  int           aw_order           [             $];
  line_data_t   w_bursts           [             $];
  data_t        w_beat0;
  bit           w_have_beat0;
  line_t        synd_write_queue   [             $];
  int           bresp_errors;
  int           bresp_events;

  // Generator settings
  bit           gen_enable;
  int unsigned  gen_sf_read_pct;
  int unsigned  gen_trk_read_pct;
  int unsigned  gen_write_pct;
  int unsigned  gen_flush_pct;
  int unsigned  gen_cluster_pct;
  int unsigned  gen_synd_ready_pct;

  // Counters
  longint       cycle;
  int           errors;
  int           reads_done;
  int           reads_failed;
  int           writes_done;
  int           flushes_done;
  int           flushes_failed;
  int           ar_count;
  int           aw_count;

  // Idle AR latency probe
  bit           probe_armed;
  bit           probe_active;
  longint       probe_cycle;
  int           probe_entry;
  event         cycle_done;
  int           chk_index;

  // ==========================================================================
  // Helpers
  // ==========================================================================

  function automatic void fail(input string message);
    errors++;
    if (errors <= MAX_ERRORS) begin
      $error("tb_cghn_mem cycle %0d: %s", cycle, message);
    end
  endfunction

  function automatic bit chance(int unsigned percent);
    return ($urandom_range(99, 0) < percent);
  endfunction

  function automatic line_data_t random_line_data();
    line_data_t value;
    for (int i = 0; i < BEATS * DATA_W / 32; i++) begin
      value[i*32+:32] = $urandom();
    end
    return value;
  endfunction

  function automatic int pool_index(line_t line);
    for (int k = 0; k < LINES; k++) begin
      if (pool[k] == line) begin
        return k;
      end
    end
    return -1;
  endfunction

  function automatic int free_entry();
    int candidates[$];
    for (int e = 0; e < ENTRIES; e++) begin
      if (entry_state[e] == E_FREE) begin
        candidates.push_back(e);
      end
    end
    if (candidates.size() == 0) begin
      return -1;
    end
    return candidates[$urandom_range(candidates.size()-1, 0)];
  endfunction

  function automatic int free_line();
    int candidates[$];
    for (int k = 0; k < LINES; k++) begin
      if (!locked[k]) begin
        candidates.push_back(k);
      end
    end
    if (candidates.size() == 0) begin
      return -1;
    end
    return candidates[$urandom_range(candidates.size()-1, 0)];
  endfunction

  function automatic int start_entry(int line, entry_state_e state);
    int e;
    e = free_entry();
    if ((e < 0) || locked[line]) begin
      return -1;
    end
    locked[line]         = 1'b1;
    entry_state[e]       = state;
    entry_line[e]        = line;
    entry_beats[e]       = 0;
    entry_start[e]       = cycle;
    entry_rresp_error[e] = 1'b0;
    return e;
  endfunction

  function automatic void finish_entry(int e);
    locked[entry_line[e]] = 1'b0;
    entry_state[e]        = E_FREE;
  endfunction

  // ==========================================================================
  // Operations
  // ==========================================================================

  function automatic int new_read(int line, bit from_decide);
    int e;
    e = start_entry(line, E_READ);
    if (e >= 0) begin
      entry_data[e]  = expected[line];
      entry_known[e] = known[line];
      if (from_decide) begin
        sf_queue.push_back(e);
      end else begin
        trk_rd_queue.push_back(e);
      end
    end
    return e;
  endfunction

  function automatic int new_write(int line);
    int e;
    int c;
    e = start_entry(line, E_FILL);
    if (e >= 0) begin
      entry_data[e] = random_line_data();
      c             = $urandom_range(N_CLUSTERS - 1, 0);
      wdat_queue[c].push_back('{entry: e, beat: 1'b0});
      wdat_queue[c].push_back('{entry: e, beat: 1'b1});
    end
    return e;
  endfunction

  function automatic int new_flush(int line);
    int e;
    e = start_entry(line, E_FLUSH);
    if (e >= 0) begin
      flush_queue.push_back(e);
    end
    return e;
  endfunction

  function automatic int busy_entries();
    int count;
    count = 0;
    for (int e = 0; e < ENTRIES; e++) begin
      count += (entry_state[e] != E_FREE) ? 1 : 0;
    end
    return count;
  endfunction

  function automatic bit writes_answered();
    for (int k = 0; k < LINES; k++) begin
      if (wr_answered[k] != wr_accepted[k]) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // ==========================================================================
  // Drive, half a cycle before the edge
  // ==========================================================================

  task automatic drive();
    int line;
    if (gen_enable) begin
      line = free_line();
      if ((line >= 0) && chance(gen_sf_read_pct)) begin
        void'(new_read(line, 1'b1));
      end
      line = free_line();
      if ((line >= 0) && chance(gen_trk_read_pct)) begin
        void'(new_read(line, 1'b0));
      end
      line = free_line();
      if ((line >= 0) && chance(gen_write_pct)) begin
        void'(new_write(line));
      end
      line = free_line();
      if ((line >= 0) && chance(gen_flush_pct)) begin
        void'(new_flush(line));
      end
    end

    chk_index       = $urandom_range(LINES - 1, 0);
    sf_mem_chk_line = pool[chk_index];

    sf_mem_rd_valid = sf_queue.size() != 0;
    if (sf_mem_rd_valid) begin
      sf_mem_rd.trk_idx = trk_t'(sf_queue[0]);
      sf_mem_rd.line    = pool[entry_line[sf_queue[0]]];
    end

    trk_mem_rd_valid = trk_rd_queue.size() != 0;
    if (trk_mem_rd_valid) begin
      trk_mem_rd.trk_idx = trk_t'(trk_rd_queue[0]);
      trk_mem_rd.line    = pool[entry_line[trk_rd_queue[0]]];
    end

    trk_mem_wr_valid = trk_wr_queue.size() != 0;
    if (trk_mem_wr_valid) begin
      trk_mem_wr.trk_idx = trk_t'(trk_wr_queue[0]);
      trk_mem_wr.cluster = cl_t'(trk_wr_queue[0] % N_CLUSTERS);
      trk_mem_wr.line    = pool[entry_line[trk_wr_queue[0]]];
    end

    trk_mem_flush_valid = flush_queue.size() != 0;
    if (trk_mem_flush_valid) begin
      trk_mem_flush.trk_idx = trk_t'(flush_queue[0]);
      trk_mem_flush.line    = pool[entry_line[flush_queue[0]]];
    end

    // Cluster ports hold a shown request until it is granted.
    for (int c = 0; c < N_CLUSTERS; c++) begin
      if (!wdat_shown[c] && (wdat_queue[c].size() != 0) && chance(gen_cluster_pct)) begin
        wdat_shown[c] = 1'b1;
      end
      ing_dbuf_wr_valid[c] = wdat_shown[c];
      if (wdat_shown[c]) begin
        ing_dbuf_wr[c].trk_idx = trk_t'(wdat_queue[c][0].entry);
        ing_dbuf_wr[c].beat = wdat_queue[c][0].beat;
        ing_dbuf_wr[c].data    = entry_data[wdat_queue[c][0].entry][wdat_queue[c][0].beat*DATA_W+:DATA_W];
      end

      if (!dat_shown[c] && (dat_queue[c].size() != 0) && chance(gen_cluster_pct)) begin
        dat_shown[c] = 1'b1;
      end
      rsp_dbuf_rd_valid[c] = dat_shown[c];
      if (dat_shown[c]) begin
        rsp_dbuf_rd[c].trk_idx = trk_t'(dat_queue[c][0].entry);
        rsp_dbuf_rd[c].beat    = dat_queue[c][0].beat;
      end
    end

    fen_mem_synd_ready = chance(gen_synd_ready_pct);
  endtask

  // ==========================================================================
  // Observe, just before the edge
  // ==========================================================================

  task automatic observe_requests();
    int e;
    int line;
    if (sf_mem_rd_valid && probe_armed) begin
      probe_armed  = 1'b0;
      probe_active = 1'b1;
      probe_cycle  = cycle;
      probe_entry  = sf_queue[0];
    end
    if (sf_mem_rd_valid) begin
      void'(sf_queue.pop_front());
    end
    if (trk_mem_rd_valid && mem_trk_rd_ready) begin
      void'(trk_rd_queue.pop_front());
    end

    // The flush is taken before a write of the same cycle.
    if (trk_mem_flush_valid && mem_trk_flush_ready) begin
      e               = flush_queue.pop_front();
      line            = entry_line[e];
      flush_low[e]    = wr_answered[line];
      flush_target[e] = wr_accepted[line];
      entry_start[e]  = cycle;
    end

    if (trk_mem_wr_valid && mem_trk_wr_ready) begin
      e              = trk_wr_queue.pop_front();
      line           = entry_line[e];
      expected[line] = entry_data[e];
      known[line]    = 1'b1;
      wr_accepted[line]++;
      wr_data_queue[line].push_back(entry_data[e]);
      entry_state[e] = E_WRITE_WAIT;
    end
  endtask

  task automatic observe_buffer();
    beat_ref_t request;
    for (int c = 0; c < N_CLUSTERS; c++) begin
      if (ing_dbuf_wr_valid[c] && dbuf_ing_wr_ready[c]) begin
        request       = wdat_queue[c].pop_front();
        wdat_shown[c] = 1'b0;
        entry_beats[request.entry]++;
        if (entry_beats[request.entry] == BEATS) begin
          entry_state[request.entry] = E_WRITE_REQ;
          trk_wr_queue.push_back(request.entry);
        end
      end

      if (dat_wait[c] != dbuf_rsp_rd_data_valid[c]) begin
        fail($sformatf(
             "cluster %0d read data valid %0b, expected %0b",
             c,
             dbuf_rsp_rd_data_valid[c],
             dat_wait[c]
             ));
      end
      if (dat_wait[c]) begin
        request = dat_wait_ref[c];
        if (entry_known[request.entry] &&
            (dbuf_rsp_rd_data[c] !== entry_data[request.entry][request.beat*DATA_W+:DATA_W])) begin
          fail($sformatf("entry %0d beat %0d read back wrong data", request.entry, request.beat));
        end
        entry_beats[request.entry]++;
        if (entry_beats[request.entry] == BEATS) begin
          reads_done++;
          finish_entry(request.entry);
        end
      end
      dat_wait[c] = 1'b0;

      if (rsp_dbuf_rd_valid[c] && dbuf_rsp_rd_ready[c]) begin
        dat_wait_ref[c] = dat_queue[c].pop_front();
        dat_wait[c]     = 1'b1;
        dat_shown[c]    = 1'b0;
      end
    end
  endtask

  task automatic observe_results();
    int e;
    int line;
    int c;
    bit must;
    bit may;
    if (mem_trk_rd_done_valid) begin
      e = int'(mem_trk_rd_done.trk_idx);
      if (entry_state[e] != E_READ) begin
        fail($sformatf("read done for entry %0d in state %s", e, entry_state[e].name()));
      end else if (mem_trk_rd_done.error !== entry_rresp_error[e]) begin
        fail($sformatf(
             "read done error %0b for entry %0d, expected %0b",
             mem_trk_rd_done.error,
             e,
             entry_rresp_error[e]
             ));
      end else if (mem_trk_rd_done.error) begin
        reads_failed++;
        finish_entry(e);
      end else begin
        entry_state[e] = E_READ_CHECK;
        entry_beats[e] = 0;
        c              = $urandom_range(N_CLUSTERS - 1, 0);
        dat_queue[c].push_back('{entry: e, beat: 1'b0});
        c = $urandom_range(N_CLUSTERS - 1, 0);
        dat_queue[c].push_back('{entry: e, beat: 1'b1});
      end
    end

    if (mem_trk_wr_drained_valid) begin
      e = int'(mem_trk_wr_drained_idx);
      if (entry_state[e] != E_WRITE_WAIT) begin
        fail($sformatf("drained for entry %0d in state %s", e, entry_state[e].name()));
      end else begin
        writes_done++;
        finish_entry(e);
      end
    end

    // The flush may or may not see an error answered in the last few
    // cycles before it was taken; every older error is already gone.
    if (mem_trk_flush_done_valid) begin
      e = int'(mem_trk_flush_done.trk_idx);
      if ((entry_state[e] != E_FLUSH) || ((flush_queue.size() != 0) && (flush_queue[0] == e))) begin
        fail($sformatf("flush done for entry %0d not flushing", e));
      end else begin
        line = entry_line[e];
        must = 1'b0;
        may  = 1'b0;
        if (wr_answered[line] < flush_target[e]) begin
          fail($sformatf(
               "flush of entry %0d done before %0d write responses",
               e,
               flush_target[e] - wr_answered[line]
               ));
        end
        for (int s = 0; s < flush_target[e] && s < b_error[line].size(); s++) begin
          if (s >= flush_low[e]) begin
            must |= b_error[line][s];
          end else if (b_cycle[line][s] >= entry_start[e] - longint'(FLUSH_WINDOW)) begin
            may |= b_error[line][s];
          end
        end
        if ((mem_trk_flush_done.error !== must) && !(may && mem_trk_flush_done.error)) begin
          fail($sformatf(
               "flush of entry %0d error %0b, expected %0b", e, mem_trk_flush_done.error, must));
        end
        if ((flush_low[e] == flush_target[e]) && (cycle - entry_start[e] > 16)) begin
          fail($sformatf(
               "flush of entry %0d with no write took %0d cycles", e, cycle - entry_start[e]));
        end
        flushes_done++;
        flushes_failed += mem_trk_flush_done.error ? 1 : 0;
        finish_entry(e);
      end
    end

    if (mem_fen_synd_valid && fen_mem_synd_ready) begin
      int found;
      found = -1;
      // Read errors are logged by the tracker, so only write errors come here.
      // A write carries the cluster of its tracker index modulo N_CLUSTERS.
      if (mem_fen_synd.src == SYN_MEM_WRITE) begin
        foreach (synd_write_queue[i]) begin
          if ((found < 0) && (line_t'(mem_fen_synd.line) == synd_write_queue[i])) begin
            found = i;
          end
        end
        if (found >= 0) begin
          synd_write_queue.delete(found);
          if (32'(mem_fen_synd.cluster) != 32'(mem_fen_synd.ident) % N_CLUSTERS) begin
            fail($sformatf("write error of entry %0d names cluster %0d", mem_fen_synd.ident,
                           mem_fen_synd.cluster));
          end
        end
      end
      if ((found < 0) || (mem_fen_synd.err != ERR_MEMORY)) begin
        fail($sformatf("unexpected syndrome %p", mem_fen_synd));
      end
    end

    if (mem_reg_bresp_error_event) begin
      bresp_events++;
    end
  endtask

  task automatic observe_axi();
    int         e;
    int         line;
    int         id;
    line_data_t oldest;
    if (probe_active && (cycle == probe_cycle + 1)) begin
      probe_active = 1'b0;
      if (!hn_axi_arvalid || (int'(hn_axi_arid) != probe_entry)) begin
        fail("decide-stage read not on AR in the next cycle");
      end
    end

    if (hn_axi_arvalid && axi_hn_arready) begin
      ar_count++;
      e = int'(hn_axi_arid);
      if (entry_state[e] != E_READ) begin
        fail($sformatf("AR for entry %0d in state %s", e, entry_state[e].name()));
      end else if (addr_to_line(hn_axi_araddr) != pool[entry_line[e]]) begin
        fail($sformatf("AR for entry %0d to the wrong line", e));
      end
    end

    if (axi_hn_rvalid && hn_axi_rready) begin
      e = int'(axi_hn_rid);
      if (axi_hn_rresp != RESP_OKAY) begin
        entry_rresp_error[e] = 1'b1;
      end else if (entry_known[e] &&
                   (axi_hn_rdata !== entry_data[e][int'(axi_hn_rlast)*DATA_W+:DATA_W])) begin
        fail($sformatf("R data for entry %0d differs from the last write to its line", e));
      end
    end

    if (hn_axi_awvalid && axi_hn_awready) begin
      aw_count++;
      id             = int'(hn_axi_awid);
      aw_line_of[id] = addr_to_line(hn_axi_awaddr);
      aw_order.push_back(id);
    end

    if (hn_axi_wvalid && axi_hn_wready) begin
      if (!w_have_beat0) begin
        w_beat0      = hn_axi_wdata;
        w_have_beat0 = 1'b1;
      end else begin
        w_bursts.push_back({hn_axi_wdata, w_beat0});
        w_have_beat0 = 1'b0;
      end
    end
    while ((aw_order.size() != 0) && (w_bursts.size() != 0)) begin
      aw_data_of[aw_order.pop_front()] = w_bursts.pop_front();
    end

    // Writes to one line must be answered in the order they were taken.
    if (axi_hn_bvalid && hn_axi_bready) begin
      id   = int'(axi_hn_bid);
      line = pool_index(aw_line_of[id]);
      if (line < 0) begin
        fail("B for a line outside the pool");
      end else begin
        if (wr_data_queue[line].size() == 0) begin
          fail($sformatf("B for line %0d with no write taken", line));
        end else begin
          oldest = wr_data_queue[line].pop_front();
          if (aw_data_of[id] !== oldest) begin
            fail($sformatf("write to line %0d reached memory out of order or with wrong data", line
                 ));
          end
        end
        wr_answered[line]++;
        b_error[line].push_back(axi_hn_bresp != RESP_OKAY);
        b_cycle[line].push_back(cycle);
        if (axi_hn_bresp != RESP_OKAY) begin
          bresp_errors++;
          synd_write_queue.push_back(aw_line_of[id]);
        end
      end
    end
  endtask

  // The table holds a line from the write's acceptance until the port has
  // taken the write's response, which is watched inside the port.
  task automatic observe_hit();
    int k;
    k = chk_index;
    if (mem_sf_wr_hit !== (wr_accepted[k] != wr_released[k])) begin
      fail($sformatf(
           "write hit %0b for line %0d with %0d writes in the table",
           mem_sf_wr_hit,
           k,
           wr_accepted[k] - wr_released[k]
           ));
    end
    if (u_mem.b_free_valid) begin
      k = pool_index(aw_line_of[u_mem.b_free_id]);
      if (k >= 0) begin
        wr_released[k]++;
      end
    end
  endtask

  task automatic observe();
    observe_hit();
    observe_axi();
    observe_requests();
    observe_buffer();
    observe_results();

    for (int e = 0; e < ENTRIES; e++) begin
      if ((entry_state[e] != E_FREE) && (cycle - entry_start[e] > longint'(STALL_LIMIT))) begin
        fail($sformatf("entry %0d stuck in state %s", e, entry_state[e].name()));
        entry_start[e] = cycle;
      end
    end
  endtask

  task automatic step();
    @(cycle_done);
  endtask

  task automatic run(int cycles);
    repeat (cycles) step();
  endtask

  // Runs until every entry is free, every write answered and every syndrome out.
  task automatic drain(string name);
    int waited;
    gen_enable         = 1'b0;
    gen_synd_ready_pct = 100;
    knob_hold_b        = 1'b0;
    waited             = 0;
    while ((busy_entries() != 0) || !writes_answered() ||
           (synd_write_queue.size() != 0)) begin
      step();
      waited++;
      if (waited > 4 * STALL_LIMIT) begin
        fail($sformatf("%s: no drain, %0d entries busy", name, busy_entries()));
        break;
      end
    end
    run(10);
  endtask

  task automatic set_slave(int unsigned ready_pct, int unsigned latency, int unsigned rresp_pct,
                           int unsigned bresp_pct);
    knob_ar_ready_pct    = ready_pct;
    knob_r_valid_pct     = ready_pct;
    knob_aw_ready_pct    = ready_pct;
    knob_w_ready_pct     = ready_pct;
    knob_b_valid_pct     = ready_pct;
    knob_latency_max     = latency;
    knob_rresp_error_pct = rresp_pct;
    knob_bresp_error_pct = bresp_pct;
  endtask

  task automatic wait_state(int e, entry_state_e state, string name);
    int waited;
    waited = 0;
    while (entry_state[e] != state) begin
      step();
      waited++;
      if (waited > 1000) begin
        fail($sformatf("%s: entry %0d never reached %s", name, e, state.name()));
        break;
      end
    end
  endtask

  task automatic wait_free(int e, string name);
    wait_state(e, E_FREE, name);
  endtask

  // ==========================================================================
  // Directed cases
  // ==========================================================================

  // A decide-stage read on an idle block has arvalid in the next cycle.
  task automatic case_idle_latency();
    int e;
    set_slave(100, 2, 0, 0);
    probe_armed = 1'b1;
    e           = new_read(0, 1'b1);
    wait_free(e, "idle latency");
    if (probe_armed || probe_active) begin
      fail("idle latency probe never ran");
    end
    drain("idle latency");
  endtask

  // A read behind a held write parks while a read of another line passes,
  // and sees the write's data once the response comes.
  task automatic case_read_after_write();
    int write_entry;
    int parked;
    int other;
    int ar_before;
    set_slave(100, 2, 0, 0);
    knob_hold_b = 1'b1;
    write_entry = new_write(1);
    wait_free(write_entry, "read after write");
    run(10);
    ar_before = ar_count;
    parked    = new_read(1, 1'b1);
    step();
    other = new_read(2, 1'b1);
    wait_free(other, "read after write");
    run(20);
    if (entry_state[parked] != E_READ) begin
      fail("read of a line with a write before its response completed early");
    end
    if (ar_count != ar_before + 1) begin
      fail("parked read reached AR before the write response");
    end
    knob_hold_b = 1'b0;
    wait_free(parked, "read after write");
    drain("read after write");
  endtask

  // A second write to a line waits for the first one's response.
  task automatic case_write_after_write();
    int first;
    int second;
    int aw_before;
    set_slave(100, 2, 0, 0);
    knob_hold_b = 1'b1;
    first       = new_write(3);
    wait_free(first, "write after write");
    aw_before = aw_count;
    second    = new_write(3);
    run(40);
    if (aw_count != aw_before) begin
      fail("second write to a line sent AW before the first response");
    end
    if (entry_state[second] != E_WRITE_WAIT) begin
      fail("second write to a line drained before the first response");
    end
    knob_hold_b = 1'b0;
    wait_free(second, "write after write");
    drain("write after write");
  endtask

  // A flush completes after the response of an older write, with its error.
  task automatic case_flush(bit with_error);
    int write_entry;
    int flush_entry;
    set_slave(100, 2, 0, with_error ? 100 : 0);
    knob_hold_b = 1'b1;
    write_entry = new_write(4);
    wait_free(write_entry, "flush");
    flush_entry = new_flush(4);
    run(40);
    if (entry_state[flush_entry] != E_FLUSH) begin
      fail("flush completed before the write response");
    end
    knob_hold_b = 1'b0;
    wait_free(flush_entry, "flush");
    if (with_error && (flushes_failed == 0)) begin
      fail("flush after a failed write reported no error");
    end
    drain("flush");
    knob_bresp_error_pct = 0;
  endtask

  // A flush with no write outstanding completes at once.
  task automatic case_flush_idle();
    int flush_entry;
    set_slave(100, 2, 0, 0);
    flush_entry = new_flush(5);
    wait_free(flush_entry, "idle flush");
    drain("idle flush");
  endtask

  // Every failed read beat reports the error and a syndrome.
  task automatic case_read_error();
    int e;
    int failed_before;
    set_slave(100, 2, 100, 0);
    failed_before = reads_failed;
    e = new_read(6, 1'b0);
    wait_free(e, "read error");
    if (reads_failed != failed_before + 1) begin
      fail("read with an error response not reported");
    end
    drain("read error");
  endtask

  // Writes every line once so that later reads have known data.
  task automatic prime_lines();
    set_slave(100, 4, 0, 0);
    for (int k = 0; k < LINES; k++) begin
      void'(new_write(k));
    end
    drain("prime");
  endtask

  // ==========================================================================
  // Random phases
  // ==========================================================================

  task automatic phase(string name, int cycles, int unsigned ready_pct, int unsigned latency,
                       int unsigned rresp_pct, int unsigned bresp_pct, int unsigned load_pct,
                       int unsigned cluster_pct, int unsigned synd_pct);
    int ar_start;
    int aw_start;
    set_slave(ready_pct, latency, rresp_pct, bresp_pct);
    gen_sf_read_pct    = load_pct;
    gen_trk_read_pct   = load_pct / 2;
    gen_write_pct      = load_pct;
    gen_flush_pct      = load_pct / 4;
    gen_cluster_pct    = cluster_pct;
    gen_synd_ready_pct = synd_pct;
    ar_start           = ar_count;
    aw_start           = aw_count;
    gen_enable         = 1'b1;
    run(cycles);
    $display("tb_cghn_mem: %s: %0d AR and %0d AW in %0d cycles", name, ar_count - ar_start,
             aw_count - aw_start, cycles);
    drain(name);
  endtask

  // ==========================================================================
  // Main
  // ==========================================================================

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // One thread drives and observes every cycle; the cases wait on it.
  initial begin
    wait (rst_n);
    forever begin
      @(negedge clk);
      drive();
      #4;
      observe();
      cycle++;
      ->cycle_done;
    end
  end

  initial begin
    void'($urandom(32'd1234));
    probe_armed         = 1'b0;
    probe_active        = 1'b0;
    rst_n               = 1'b0;
    cycle               = 0;
    errors              = 0;
    gen_enable          = 1'b0;
    gen_cluster_pct     = 100;
    gen_synd_ready_pct  = 100;
    knob_hold_b         = 1'b0;
    w_have_beat0        = 1'b0;
    bresp_errors        = 0;
    bresp_events        = 0;
    reads_done          = 0;
    reads_failed        = 0;
    writes_done         = 0;
    flushes_done        = 0;
    flushes_failed      = 0;
    ar_count            = 0;
    aw_count            = 0;
    sf_mem_rd_valid     = 1'b0;
    trk_mem_rd_valid    = 1'b0;
    trk_mem_wr_valid    = 1'b0;
    trk_mem_flush_valid = 1'b0;
    ing_dbuf_wr_valid   = '0;
    rsp_dbuf_rd_valid   = '0;
    fen_mem_synd_ready  = 1'b1;
    sf_mem_chk_line     = '0;
    chk_index           = 0;
    sf_mem_rd           = '0;
    trk_mem_rd          = '0;
    trk_mem_wr          = '0;
    trk_mem_flush       = '0;
    for (int c = 0; c < N_CLUSTERS; c++) begin
      ing_dbuf_wr[c] = '0;
      rsp_dbuf_rd[c] = '0;
      wdat_shown[c]  = 1'b0;
      dat_shown[c]   = 1'b0;
      dat_wait[c]    = 1'b0;
    end
    for (int e = 0; e < ENTRIES; e++) begin
      entry_state[e] = E_FREE;
    end
    // Lines spread over the line number, two of them in one set
    for (int k = 0; k < LINES; k++) begin
      pool[k]        = line_t'($urandom());
      locked[k]      = 1'b0;
      known[k]       = 1'b0;
      wr_accepted[k] = 0;
      wr_answered[k] = 0;
      wr_released[k] = 0;
    end
    pool[LINES-1] = pool[0] ^ line_t'(1 << SET_W);
    set_slave(100, 2, 0, 0);

    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    case_idle_latency();
    prime_lines();
    case_read_after_write();
    case_write_after_write();
    case_flush(1'b0);
    case_flush(1'b1);
    case_flush_idle();
    case_read_error();

    //    name                 cycles ready latency rresp bresp load cluster synd
    phase("full speed", 4000, 100, 4, 0, 0, 60, 100, 100);
    phase("mixed stalls", 6000, 60, 40, 2, 3, 30, 70, 80);
    phase("heavy stalls", 6000, 25, 60, 5, 5, 30, 40, 50);
    phase("slow responses", 4000, 90, 150, 0, 10, 40, 90, 100);
    phase("syndrome pressure", 4000, 80, 20, 20, 20, 30, 80, 10);

    if (bresp_events != bresp_errors) begin
      fail($sformatf("%0d write error events for %0d write errors", bresp_events, bresp_errors));
    end
    $display("tb_cghn_mem: %0d reads (%0d failed), %0d writes, %0d flushes (%0d failed)",
             reads_done + reads_failed, reads_failed, writes_done, flushes_done, flushes_failed);
    if (errors != 0) begin
      $fatal(1, "FAIL tb_cghn_mem: %0d errors", errors);
    end
    $display("PASS tb_cghn_mem");
    $finish;
  end

endmodule
