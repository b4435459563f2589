// ============================================================================
// tb_cghn_top.sv : top-level testbench of the home node
// ============================================================================

module tb_cghn_top;

  import cghn_pkg::*;
  import cghn_tb_pkg::*;
  import cghn_ref_pkg::*;
  import cghn_cluster_pkg::*;

  localparam int CL_ALL      = (1 << N_CLUSTERS) - 1;
  localparam int INIT_CYCLES = SF_SETS / 4;
  localparam int MISS_TARGET = 6;
  localparam real THROUGHPUT_TARGET = 0.425;
  localparam real STALE_TARGET = 10.0;

  // ==========================================================================
  // Signals
  // ==========================================================================

  logic                  clk;
  logic                  rst_n;
  inst_t                 soc_hn_instance;

  cl_vec_t               cl_hn_coh_req;
  cl_vec_t               hn_cl_coh_ack;
  cl_vec_t               cl_hn_req_valid;
  req_flit_t             cl_hn_req_flit    [N_CLUSTERS];
  cl_vec_t               hn_cl_req_credit;
  cl_vec_t               cl_hn_srsp_valid;
  srsp_flit_t            cl_hn_srsp_flit   [N_CLUSTERS];
  cl_vec_t               hn_cl_srsp_credit;
  cl_vec_t               cl_hn_wdat_valid;
  wdat_flit_t            cl_hn_wdat_flit   [N_CLUSTERS];
  cl_vec_t               hn_cl_wdat_credit;
  cl_vec_t               hn_cl_snp_valid;
  snp_flit_t             hn_cl_snp_flit    [N_CLUSTERS];
  cl_vec_t               cl_hn_snp_credit;
  cl_vec_t               hn_cl_rsp_valid;
  rsp_flit_t             hn_cl_rsp_flit    [N_CLUSTERS];
  cl_vec_t               cl_hn_rsp_credit;
  cl_vec_t               hn_cl_dat_valid;
  dat_flit_t             hn_cl_dat_flit    [N_CLUSTERS];
  cl_vec_t               cl_hn_dat_credit;

  logic                  hn_axi_arvalid;
  logic                  axi_hn_arready;
  logic [  AXI_ID_W-1:0] hn_axi_arid;
  addr_t                 hn_axi_araddr;
  logic [           7:0] hn_axi_arlen;
  logic [           2:0] hn_axi_arsize;
  logic [           1:0] hn_axi_arburst;
  logic                  axi_hn_rvalid;
  logic                  hn_axi_rready;
  logic [  AXI_ID_W-1:0] axi_hn_rid;
  data_t                 axi_hn_rdata;
  logic [           1:0] axi_hn_rresp;
  logic                  axi_hn_rlast;
  logic                  hn_axi_awvalid;
  logic                  axi_hn_awready;
  logic [  AXI_ID_W-1:0] hn_axi_awid;
  addr_t                 hn_axi_awaddr;
  logic [           7:0] hn_axi_awlen;
  logic [           2:0] hn_axi_awsize;
  logic [           1:0] hn_axi_awburst;
  logic                  hn_axi_wvalid;
  logic                  axi_hn_wready;
  data_t                 hn_axi_wdata;
  logic [  DATA_W/8-1:0] hn_axi_wstrb;
  logic                  hn_axi_wlast;
  logic                  axi_hn_bvalid;
  logic                  hn_axi_bready;
  logic [  AXI_ID_W-1:0] axi_hn_bid;
  logic [           1:0] axi_hn_bresp;

  logic                  apb_hn_psel;
  logic                  apb_hn_penable;
  logic                  apb_hn_pwrite;
  logic [APB_ADDR_W-1:0] apb_hn_paddr;
  logic [APB_DATA_W-1:0] apb_hn_pwdata;
  logic [APB_DATA_W-1:0] hn_apb_prdata;
  logic                  hn_apb_pready;
  logic                  hn_apb_pslverr;
  logic                  hn_soc_irq;

  // ==========================================================================
  // Clock, cycle count and watchdog
  // ==========================================================================

  longint watchdog_cycles;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  always @(posedge clk) begin
    if (cycle > watchdog_cycles) ref_model().fail($sformatf("watchdog after %0d cycles", cycle));
  end

  // ==========================================================================
  // Design and models
  // ==========================================================================

  assign soc_hn_instance = strap;

  cghn_top u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .soc_hn_instance  (soc_hn_instance),
      .cl_hn_coh_req    (cl_hn_coh_req),
      .hn_cl_coh_ack    (hn_cl_coh_ack),
      .cl_hn_req_valid  (cl_hn_req_valid),
      .cl_hn_req_flit   (cl_hn_req_flit),
      .hn_cl_req_credit (hn_cl_req_credit),
      .cl_hn_srsp_valid (cl_hn_srsp_valid),
      .cl_hn_srsp_flit  (cl_hn_srsp_flit),
      .hn_cl_srsp_credit(hn_cl_srsp_credit),
      .cl_hn_wdat_valid (cl_hn_wdat_valid),
      .cl_hn_wdat_flit  (cl_hn_wdat_flit),
      .hn_cl_wdat_credit(hn_cl_wdat_credit),
      .hn_cl_snp_valid  (hn_cl_snp_valid),
      .hn_cl_snp_flit   (hn_cl_snp_flit),
      .cl_hn_snp_credit (cl_hn_snp_credit),
      .hn_cl_rsp_valid  (hn_cl_rsp_valid),
      .hn_cl_rsp_flit   (hn_cl_rsp_flit),
      .cl_hn_rsp_credit (cl_hn_rsp_credit),
      .hn_cl_dat_valid  (hn_cl_dat_valid),
      .hn_cl_dat_flit   (hn_cl_dat_flit),
      .cl_hn_dat_credit (cl_hn_dat_credit),
      .hn_axi_arvalid   (hn_axi_arvalid),
      .axi_hn_arready   (axi_hn_arready),
      .hn_axi_arid      (hn_axi_arid),
      .hn_axi_araddr    (hn_axi_araddr),
      .hn_axi_arlen     (hn_axi_arlen),
      .hn_axi_arsize    (hn_axi_arsize),
      .hn_axi_arburst   (hn_axi_arburst),
      .axi_hn_rvalid    (axi_hn_rvalid),
      .hn_axi_rready    (hn_axi_rready),
      .axi_hn_rid       (axi_hn_rid),
      .axi_hn_rdata     (axi_hn_rdata),
      .axi_hn_rresp     (axi_hn_rresp),
      .axi_hn_rlast     (axi_hn_rlast),
      .hn_axi_awvalid   (hn_axi_awvalid),
      .axi_hn_awready   (axi_hn_awready),
      .hn_axi_awid      (hn_axi_awid),
      .hn_axi_awaddr    (hn_axi_awaddr),
      .hn_axi_awlen     (hn_axi_awlen),
      .hn_axi_awsize    (hn_axi_awsize),
      .hn_axi_awburst   (hn_axi_awburst),
      .hn_axi_wvalid    (hn_axi_wvalid),
      .axi_hn_wready    (axi_hn_wready),
      .hn_axi_wdata     (hn_axi_wdata),
      .hn_axi_wstrb     (hn_axi_wstrb),
      .hn_axi_wlast     (hn_axi_wlast),
      .axi_hn_bvalid    (axi_hn_bvalid),
      .hn_axi_bready    (hn_axi_bready),
      .axi_hn_bid       (axi_hn_bid),
      .axi_hn_bresp     (axi_hn_bresp),
      .apb_hn_psel      (apb_hn_psel),
      .apb_hn_penable   (apb_hn_penable),
      .apb_hn_pwrite    (apb_hn_pwrite),
      .apb_hn_paddr     (apb_hn_paddr),
      .apb_hn_pwdata    (apb_hn_pwdata),
      .hn_apb_prdata    (hn_apb_prdata),
      .hn_apb_pready    (hn_apb_pready),
      .hn_apb_pslverr   (hn_apb_pslverr),
      .hn_soc_irq       (hn_soc_irq)
  );

  for (genvar c = 0; c < N_CLUSTERS; c++) begin : g_cluster
    cghn_cluster_model #(
        .CLUSTER(c)
    ) u_cluster (
        .clk              (clk),
        .rst_n            (rst_n),
        .cl_hn_coh_req    (cl_hn_coh_req[c]),
        .hn_cl_coh_ack    (hn_cl_coh_ack[c]),
        .cl_hn_req_valid  (cl_hn_req_valid[c]),
        .cl_hn_req_flit   (cl_hn_req_flit[c]),
        .hn_cl_req_credit (hn_cl_req_credit[c]),
        .cl_hn_srsp_valid (cl_hn_srsp_valid[c]),
        .cl_hn_srsp_flit  (cl_hn_srsp_flit[c]),
        .hn_cl_srsp_credit(hn_cl_srsp_credit[c]),
        .cl_hn_wdat_valid (cl_hn_wdat_valid[c]),
        .cl_hn_wdat_flit  (cl_hn_wdat_flit[c]),
        .hn_cl_wdat_credit(hn_cl_wdat_credit[c]),
        .hn_cl_snp_valid  (hn_cl_snp_valid[c]),
        .hn_cl_snp_flit   (hn_cl_snp_flit[c]),
        .cl_hn_snp_credit (cl_hn_snp_credit[c]),
        .hn_cl_rsp_valid  (hn_cl_rsp_valid[c]),
        .hn_cl_rsp_flit   (hn_cl_rsp_flit[c]),
        .cl_hn_rsp_credit (cl_hn_rsp_credit[c]),
        .hn_cl_dat_valid  (hn_cl_dat_valid[c]),
        .hn_cl_dat_flit   (hn_cl_dat_flit[c]),
        .cl_hn_dat_credit (cl_hn_dat_credit[c])
    );
  end

  cghn_axi_mem u_mem (
      .clk           (clk),
      .rst_n         (rst_n),
      .hn_axi_arvalid(hn_axi_arvalid),
      .axi_hn_arready(axi_hn_arready),
      .hn_axi_arid   (hn_axi_arid),
      .hn_axi_araddr (hn_axi_araddr),
      .hn_axi_arlen  (hn_axi_arlen),
      .hn_axi_arsize (hn_axi_arsize),
      .hn_axi_arburst(hn_axi_arburst),
      .axi_hn_rvalid (axi_hn_rvalid),
      .hn_axi_rready (hn_axi_rready),
      .axi_hn_rid    (axi_hn_rid),
      .axi_hn_rdata  (axi_hn_rdata),
      .axi_hn_rresp  (axi_hn_rresp),
      .axi_hn_rlast  (axi_hn_rlast),
      .hn_axi_awvalid(hn_axi_awvalid),
      .axi_hn_awready(axi_hn_awready),
      .hn_axi_awid   (hn_axi_awid),
      .hn_axi_awaddr (hn_axi_awaddr),
      .hn_axi_awlen  (hn_axi_awlen),
      .hn_axi_awsize (hn_axi_awsize),
      .hn_axi_awburst(hn_axi_awburst),
      .hn_axi_wvalid (hn_axi_wvalid),
      .axi_hn_wready (axi_hn_wready),
      .hn_axi_wdata  (hn_axi_wdata),
      .hn_axi_wstrb  (hn_axi_wstrb),
      .hn_axi_wlast  (hn_axi_wlast),
      .axi_hn_bvalid (axi_hn_bvalid),
      .hn_axi_bready (hn_axi_bready),
      .axi_hn_bid    (axi_hn_bid),
      .axi_hn_bresp  (axi_hn_bresp)
  );

  cghn_apb_driver u_apb (
      .clk           (clk),
      .rst_n         (rst_n),
      .apb_hn_psel   (apb_hn_psel),
      .apb_hn_penable(apb_hn_penable),
      .apb_hn_pwrite (apb_hn_pwrite),
      .apb_hn_paddr  (apb_hn_paddr),
      .apb_hn_pwdata (apb_hn_pwdata),
      .hn_apb_prdata (hn_apb_prdata),
      .hn_apb_pready (hn_apb_pready),
      .hn_apb_pslverr(hn_apb_pslverr)
  );

  cghn_tb_checker u_checker (
      .clk              (clk),
      .rst_n            (rst_n),
      .cl_hn_coh_req    (cl_hn_coh_req),
      .hn_cl_coh_ack    (hn_cl_coh_ack),
      .cl_hn_req_valid  (cl_hn_req_valid),
      .hn_cl_req_credit (hn_cl_req_credit),
      .hn_cl_srsp_credit(hn_cl_srsp_credit),
      .hn_cl_wdat_credit(hn_cl_wdat_credit),
      .hn_cl_snp_valid  (hn_cl_snp_valid),
      .hn_cl_rsp_valid  (hn_cl_rsp_valid),
      .hn_cl_dat_valid  (hn_cl_dat_valid),
      .hn_axi_arvalid   (hn_axi_arvalid),
      .hn_axi_awvalid   (hn_axi_awvalid),
      .hn_axi_wvalid    (hn_axi_wvalid),
      .hn_axi_rready    (hn_axi_rready),
      .hn_axi_bready    (hn_axi_bready),
      .hn_apb_pready    (hn_apb_pready),
      .hn_soc_irq       (hn_soc_irq)
  );

  // ==========================================================================
  // Measurements
  // ==========================================================================

  // Miss latency: cycle of the first REQ of cluster 0 to the first arvalid
  bit     measure_miss = 1'b0;
  longint miss_req_cycle = -1;
  longint miss_ar_cycle = -1;

  always @(posedge clk) begin
    if (measure_miss) begin
      if (cl_hn_req_valid[0] && miss_req_cycle < 0) miss_req_cycle = cycle;
      if (hn_axi_arvalid === 1'b1 && miss_req_cycle >= 0 && miss_ar_cycle < 0) begin
        miss_ar_cycle = cycle;
      end
    end
  end

  // Beats that leave the data buffers, to a cluster on DAT or to memory on
  // W. Snoop data forwarded to a requester counts once, and write data that
  // the home drops does not count.
  longint data_beats = 0;

  always @(posedge clk) begin
    data_beats += $countones(hn_cl_dat_valid) +
        int'(hn_axi_wvalid === 1'b1 && axi_hn_wready === 1'b1);
  end

  // ==========================================================================
  // Snoop filter image
  // ==========================================================================

  // The stale-bit measurement alone reads the entry arrays of the snoop
  // filter, through the storage of their RAM tiles. Every build keeps the
  // entry arrays in 256 by 256 macros.
  localparam int ENTRY_RAM_WIDTH   = SF_WAYS * ENTRY_W;
  localparam int TILE_ROWS         = 256;
  localparam int TILE_BITS         = 256;
  localparam int ENTRY_RAM_TILES   = (ROWS + TILE_ROWS - 1) / TILE_ROWS;
  localparam int ENTRY_RAM_COLUMNS = (ENTRY_RAM_WIDTH + TILE_BITS - 1) / TILE_BITS;

  logic [ENTRY_RAM_COLUMNS*TILE_BITS-1:0] sf_image[SF_SETS];
  bit                                     sf_image_take = 1'b0;

  // A netlist has no hierarchy to read the macros through.
`ifndef CGHN_GATES
  for (genvar b = 0; b < BANKS; b++) begin : g_sf_bank
    for (genvar r = 0; r < ENTRY_RAM_TILES; r++) begin : g_tile
      for (genvar c = 0; c < ENTRY_RAM_COLUMNS; c++) begin : g_column
        always @(negedge clk) begin
          if (sf_image_take) begin
            for (int a = 0; a < TILE_ROWS && r * TILE_ROWS + a < ROWS; a++) begin
              sf_image[(r*TILE_ROWS+a)*BANKS+b][c*TILE_BITS+:TILE_BITS] =
                  u_dut.u_sf.g_bank[b].u_bank.u_entry_ram.g_macros.g_row[r].g_column[c]
                  .g_wide.u_macro.memory[a];
            end
          end
        end
      end
    end
  end
`endif

  // AR handshakes by line, for the exact outcome checks
  always @(posedge clk) begin
    if (rst_n === 1'b1 && hn_axi_arvalid === 1'b1 && axi_hn_arready === 1'b1) begin
      ref_model().ar_seen(line_of(hn_axi_araddr));
    end
  end

  // ==========================================================================
  // Test steps
  // ==========================================================================

  cghn_cluster    cl        [N_CLUSTERS];
  int             presence_checks = 0;

  // Presence checks: period, and quiet time of a set before it is checked
  localparam int PRESENCE_PERIOD = 1024;
  localparam int PRESENCE_QUIET  = 256;

  // A netlist has no filter image to check against
`ifdef CGHN_GATES
  bit             presence_on = 1'b0;
`else
  bit             presence_on = 1'b1;
`endif
  cghn_ref_model  rm;
  string          test_name;
  line_key_t      pool      [$];

  function automatic void fail(string msg);
    rm.fail(msg);
  endfunction

  task automatic cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic reset_block(int count = 5);
    rst_n = 1'b0;
    cycles(count);
    @(posedge clk);
    rst_n <= 1'b1;
  endtask

  // Line of the pool at a snoop filter set and tag
  function automatic line_key_t line_at(int set, int tag);
    return line_key_t'(32'h0001_0000 + set + tag * SF_SETS);
  endfunction

  // A module's task or function is copied by Verilator into every call, and
  // the tests call these steps hundreds of times, so their bodies are static
  // methods of a class, which it compiles once. The tasks and functions of
  // the same names after the class forward to them.

  class test_steps;

    // Lines in a few sets, several tags each, shared by every cluster
    static function void make_pool(int sets, int tags, int first_set = 16, int stride = 37);
      pool.delete();
      for (int set = 0; set < sets; set++) begin
        for (int tag = 0; tag < tags; tag++) pool.push_back(line_at(first_set + set * stride, tag));
      end
      foreach (cl[c]) cl[c].pool = pool;
    endfunction

    static task wait_until_joined(int mask, int limit = 20000);
      longint start;
      bit     all;
      start = cycle;
      do begin
        @(posedge clk);
        all = 1'b1;
        for (int c = 0; c < N_CLUSTERS; c++) begin
          if (mask[c] && !(cl[c].joined() && cl[c].req_count == REQ_CREDITS &&
                           cl[c].srsp_count == SRSP_CREDITS &&
                           cl[c].wdat_count == WDAT_CREDITS)) begin
            all = 1'b0;
          end
        end
        if (cycle - start > limit) fail($sformatf("clusters %b not joined after %0d cycles", mask,
                                                  limit));
      end while (!all);
    endtask

    static task join_clusters(int mask);
      for (int c = 0; c < N_CLUSTERS; c++) if (mask[c]) cl[c].coh_join();
      wait_until_joined(mask);
    endtask

    static task wait_done(int cluster, int ticket, int limit = 20000);
      longint start;
      start = cycle;
      while (!cl[cluster].done(ticket)) begin
        @(posedge clk);
        if (cycle - start > limit) begin
          fail($sformatf("cluster %0d request %0d not answered after %0d cycles", cluster, ticket,
                         limit));
        end
      end
    endtask

    static task wait_idle(int mask, int limit = 200000);
      longint start;
      bit     all;
      start = cycle;
      do begin
        @(posedge clk);
        all = 1'b1;
        for (int c = 0; c < N_CLUSTERS; c++) if (mask[c] && !cl[c].idle()) all = 1'b0;
        if (cycle - start > limit) begin
          for (int c = 0; c < N_CLUSTERS; c++) begin
            $display("cluster %0d: txns %0d wbb %0d req_q %0d srsp_q %0d wdat_q %0d snoops %0d ops %0d",
                     c, cl[c].txns.size(), cl[c].wbb_state.size(), cl[c].req_q.size(),
                     cl[c].srsp_q.size(), cl[c].wdat_q.size(), cl[c].snoops.size(),
                     cl[c].ops_left);
          end
          fail($sformatf("clusters %b not idle after %0d cycles", mask, limit));
        end
      end while (!all);
    endtask

    // Nothing on the memory port for a while. The quiet time counts from the
    // call, because write data that has just left a cluster may still be on
    // its way to the memory port.
    static task wait_quiet(int limit = 20000);
      longint start;
      start = cycle;
      while (!(u_mem.quiet() && cycle - u_mem.last_activity > 64 &&
               cycle - start > 64)) begin
        @(posedge clk);
        if (cycle - start > limit) fail("memory port not quiet");
      end
    endtask

    static function void expect_result(int cluster, int ticket, end_kind_e kind,
                                         grant_e grant = GRANT_I, err_e err = ERR_NONE);
      result_t result;
      result = cl[cluster].results[ticket];
      if (result.kind != kind || (kind == END_DATA && result.grant != grant) ||
          (kind == END_COMP && grant != GRANT_I && result.grant != grant) ||
          (kind == END_ERROR && result.err != err)) begin
        fail($sformatf("cluster %0d request %0d ended %s grant %s err %0d, expected %s grant %s err %0d",
                       cluster, ticket, result.kind.name(), result.grant.name(), result.err,
                       kind.name(), grant.name(), err));
      end
    endfunction

    static task do_request(int cluster, logic [3:0] op, line_key_t line, end_kind_e kind,
                             grant_e grant = GRANT_I, bit store_after = 1'b0);
      int ticket;
      ticket = cl[cluster].request(op, line, store_after);
      wait_done(cluster, ticket);
      expect_result(cluster, ticket, kind, grant);
    endtask

    static function void expect_state(int cluster, line_key_t line, cl_state_e state);
      if (cl[cluster].state_of(line) != state) begin
        fail($sformatf("cluster %0d holds line %h as %s, expected %s", cluster, line,
                       state_name(cl[cluster].state_of(line)), state_name(state)));
      end
    endfunction

    static function void random_setup(int unsigned ops);
      for (int c = 0; c < N_CLUSTERS; c++) cl[c].start_random(ops);
    endfunction

    static function void report();
      int covered;
      covered = 0;
      for (int e = 0; e < EV_NUM; e++) if (cov_count[e] != 0) covered++;
      $display("STATS cycles %0d data_checks %0d lost_skips %0d axi_reads %0d axi_writes %0d",
               cycle, rm.data_checks, rm.lost_skips, u_mem.read_count, u_mem.write_count);
      $display("STATS exact_checks %0d presence_checks %0d", rm.exact_checks, presence_checks);
      for (int c = 0; c < N_CLUSTERS; c++) begin
        $display("STATS cluster %0d lines_read %0d written_back %0d snoops %0d fences %0d", c,
                 cl[c].lines_read, cl[c].lines_written_back, cl[c].snoops_seen, cl[c].fences);
      end
      for (int p = 0; p < CP_NUM; p++) if (cover_prop_count[p] != 0) covered++;
      $display("COVER points %0d of %0d", covered, EV_NUM + CP_NUM);
      for (int e = 0; e < EV_NUM; e++) begin
        cov_event_e event_kind;
        event_kind = cov_event_e'(e);
        $display("COVER %s %0d", event_kind.name(), cov_count[e]);
      end
      for (int p = 0; p < CP_NUM; p++) begin
        $display("COVER %s %0d", cover_prop_name(cover_prop_e'(p)), cover_prop_count[p]);
      end
    endfunction

    static task pass();
      if (presence_on) begin
        cycles(PRESENCE_QUIET + 8);
        settle_presence();
      end
      rm.check_all();
      rm.check_memory_final();
      report();
      if (rm.end_failures.size() != 0) begin
        fail($sformatf("%0d failures held to the end of the run, first: %s", rm.end_failures.size(),
                       rm.end_failures[0]));
      end
      if (rm.errors != 0) fail("errors were reported");
      $display("TEST PASSED");
      $finish;
    endtask

  endclass

  function automatic void make_pool(int sets, int tags, int first_set = 16, int stride = 37);
    test_steps::make_pool(sets, tags, first_set, stride);
  endfunction

  task automatic wait_until_joined(int mask, int limit = 20000);
    test_steps::wait_until_joined(mask, limit);
  endtask

  task automatic join_clusters(int mask);
    test_steps::join_clusters(mask);
  endtask

  task automatic wait_done(int cluster, int ticket, int limit = 20000);
    test_steps::wait_done(cluster, ticket, limit);
  endtask

  task automatic wait_idle(int mask, int limit = 200000);
    test_steps::wait_idle(mask, limit);
  endtask

  task automatic wait_quiet(int limit = 20000);
    test_steps::wait_quiet(limit);
  endtask

  function automatic void expect_result(int cluster, int ticket, end_kind_e kind,
                                        grant_e grant = GRANT_I, err_e err = ERR_NONE);
    test_steps::expect_result(cluster, ticket, kind, grant, err);
  endfunction

  task automatic do_request(int cluster, logic [3:0] op, line_key_t line, end_kind_e kind,
                            grant_e grant = GRANT_I, bit store_after = 1'b0);
    test_steps::do_request(cluster, op, line, kind, grant, store_after);
  endtask

  function automatic void expect_state(int cluster, line_key_t line, cl_state_e state);
    test_steps::expect_state(cluster, line, state);
  endfunction

  function automatic void random_setup(int unsigned ops);
    test_steps::random_setup(ops);
  endfunction

  function automatic void report();
    test_steps::report();
  endfunction

  task automatic pass();
    test_steps::pass();
  endtask

  // ==========================================================================
  // Presence bits
  // ==========================================================================

  // Every cluster that holds a line has its presence bit set, and a cluster
  // that holds it E, M or O is its owner. A set is checked only when no
  // request, snoop or answer of any of its lines has been seen for a while,
  // because the snoop filter is written some cycles after the ports see an
  // event.
  //
  // Two entries leave the snoop filter before their holders are snooped: an
  // SC victim, and a poisoned entry moved into the lost-line table, whose
  // remaining sharers then get SnpCleanInvalid. A scrub probe can make the
  // move with nothing seen on the ports first. A cluster may therefore hold a
  // line in S with no entry, as a gap that the SnpCleanInvalid closes. A gap
  // that is still open GAP_LIMIT cycles after it was first seen fails, as
  // does a missing entry of an owner, which keeps its way until it answers.
  // GAP_LIMIT is the bound within which a silent cluster is fenced, and a
  // fenced cluster is not checked.
  localparam int GAP_LIMIT = 4096;

  longint presence_gap[longint];

  function automatic longint gap_key(int cluster, line_key_t line);
    return (longint'(cluster) << 32) | longint'(line);
  endfunction

  // Static methods, compiled once as the test steps are

  class presence_steps;

    static function void presence_missing(int cluster, line_key_t line, cl_state_e state);
      longint key;
      string  cause;
      key = gap_key(cluster, line);
      cause = rm.poison_possible(line) ? "its move into the lost-line table" :
          "its back-invalidation as an SC victim";
      if (state != CL_S) begin
        fail($sformatf("cluster %0d holds line %h %s and the snoop filter has no entry", cluster,
                       line, state_name(state)));
        return;
      end
      if (!presence_gap.exists(key)) begin
        $display("[%0d] cluster %0d holds line %h S with no snoop filter entry, until %s", cycle,
                 cluster, line, cause);
        presence_gap[key] = cycle;
        return;
      end
      if (cycle - presence_gap[key] > GAP_LIMIT) begin
        fail($sformatf({"cluster %0d holds line %h S with no snoop filter entry since cycle %0d, ",
                        "and the SnpCleanInvalid of %s has not come"}, cluster, line,
                       presence_gap[key], cause));
      end
    endfunction

    static function bit set_quiet(int set);
      if (cycle - rm.last_touch(set) <= PRESENCE_QUIET) return 1'b0;
      for (int c = 0; c < N_CLUSTERS; c++) begin
        foreach (cl[c].busy[line]) if (rm.set_of(line) == set) return 1'b0;
        foreach (cl[c].snoops[i]) begin
          if (rm.set_of(line_of(cl[c].snoops[i].flit.addr)) == set) return 1'b0;
        end
        foreach (cl[c].late_q[i]) if (rm.set_of(cl[c].late_q[i].line) == set) return 1'b0;
      end
      return 1'b1;
    endfunction

    // Once traffic has stopped, an open gap is checked even in a set that scrub
    // queries keep busy.
    static function void check_line_presence(int cluster, line_key_t line, cl_state_e state,
                                               bit settle = 1'b0);
      sf_set_t entries;
      int      set;
      int      found;
      set = rm.set_of(line);
      if (!set_quiet(set) && !(settle && presence_gap.exists(gap_key(cluster, line)))) return;
      entries = sf_set_t'(sf_image[set][ENTRY_RAM_WIDTH-1:0]);
      found = -1;
      for (int way = 0; way < SF_WAYS; way++) begin
        if (entries[way].state != SF_INV && entries[way].tag == tag_t'(line >> SET_W)) begin
          if (found >= 0) begin
            fail($sformatf("line %h has snoop filter entries in ways %0d and %0d", line, found,
                           way));
          end
          found = way;
        end
      end
      presence_checks++;
      if (found < 0) begin
        presence_missing(cluster, line, state);
        return;
      end
      presence_gap.delete(gap_key(cluster, line));
      if (!entries[found].presence[cluster]) begin
        fail($sformatf("cluster %0d holds line %h %s and its presence bit is clear (entry %s %b owner %0d)",
                       cluster, line, state_name(state), entries[found].state.name(),
                       entries[found].presence, entries[found].owner));
      end
      if ((state inside {CL_E, CL_M} && entries[found].state != SF_UQ) ||
          (state == CL_O && entries[found].state != SF_OW) ||
          (state inside {CL_E, CL_M, CL_O} && int'(entries[found].owner) != cluster) ||
          (state == CL_S && !(entries[found].state inside {SF_SC, SF_OW}))) begin
        fail($sformatf("cluster %0d holds line %h %s and the entry is %s owner %0d presence %b",
                       cluster, line, state_name(state), entries[found].state.name(),
                       entries[found].owner, entries[found].presence));
      end
    endfunction

    static task check_presence(bit settle = 1'b0);
      longint ended[$];
      sf_image_take = 1'b1;
      @(negedge clk);
      #1;
      sf_image_take = 1'b0;

      // Gaps whose holder has let the line go, or taken it again since
      foreach (presence_gap[key]) begin
        int        cluster;
        line_key_t line;
        cluster = int'(key >> 32);
        line    = line_key_t'(key);
        if (cl[cluster].link != LINK_ON || rm.hold_of(cluster, line) == CL_I ||
            rm.hold_since[line][cluster] > presence_gap[key]) begin
          ended.push_back(key);
        end
      end
      foreach (ended[i]) presence_gap.delete(ended[i]);

      for (int c = 0; c < N_CLUSTERS; c++) begin
        if (cl[c].link != LINK_ON) continue;
        foreach (cl[c].cache_state[line]) begin
          check_line_presence(c, line, cl[c].state_of(line), settle);
        end
        foreach (cl[c].wbb_state[line]) begin
          if (cl[c].wbb_state[line] != CL_I) begin
            check_line_presence(c, line, cl[c].wbb_state[line], settle);
          end
        end
      end
    endtask

    // At the end of a test every gap must close within GAP_LIMIT
    static task settle_presence();
      longint start;
      start = cycle;
      check_presence(1'b1);
      while (presence_gap.size() != 0 && cycle - start <= GAP_LIMIT + PRESENCE_QUIET) begin
        cycles(PRESENCE_QUIET);
        check_presence(1'b1);
      end
    endtask

  endclass

  task automatic check_presence(bit settle = 1'b0);
    presence_steps::check_presence(settle);
  endtask

  task automatic settle_presence();
    presence_steps::settle_presence();
  endtask

  task automatic presence_monitor();
    forever begin
      repeat (PRESENCE_PERIOD) @(posedge clk);
      if (rst_n === 1'b1 && presence_on) check_presence();
    end
  endtask

  // ==========================================================================
  // Registers
  // ==========================================================================

  // Tests that access registers from several processes take turns
  bit apb_busy = 1'b0;

  // Static methods, compiled once as the test steps are

  class register_steps;

    static task apb_take();
      while (apb_busy) @(posedge clk);
      apb_busy = 1'b1;
    endtask

    static task reg_read(logic [11:0] addr, output logic [31:0] data);
      logic slverr;
      apb_take();
      u_apb.read(addr, data, slverr);
      apb_busy = 1'b0;
      if (slverr) fail($sformatf("APB read of register %h got pslverr", addr));
    endtask

    static task reg_write(logic [11:0] addr, logic [31:0] data);
      logic slverr;
      apb_take();
      u_apb.write(addr, data, slverr);
      apb_busy = 1'b0;
      if (slverr) fail($sformatf("APB write of register %h got pslverr", addr));
    endtask

    static function int coh_field(logic [31:0] state0, logic [31:0] state1, int cluster);
      logic [31:0] word;
      word = cluster < 8 ? state0 : state1;
      return int'(word[(cluster%8)*4+:3]);
    endfunction

    static task read_coh_state(int cluster, output int state);
      logic [31:0] word;
      reg_read(cluster < 8 ? REG_COH_STATE0 : REG_COH_STATE1, word);
      state = int'(word[(cluster%8)*4+:3]);
    endtask

    // Pops the oldest syndrome entry and compares it. A negative identifier
    // is not compared.
    static task check_syndrome(synd_src_e source, err_e err, int cluster, int ident,
                                 line_key_t line);
      logic [31:0] status;
      logic [31:0] word0;
      logic [31:0] word1;
      reg_read(REG_STATUS, status);
      if (!status[STATUS_SYND_VALID]) begin
        fail($sformatf("syndrome log empty, expected source %0d error %0d of cluster %0d", source,
                       err, cluster));
      end
      reg_read(REG_SYND0, word0);
      reg_read(REG_SYND1, word1);
      reg_write(REG_SYND_POP, 32'h0);
      if (word0[31:28] != source || word0[27:24] != err || word0[23:20] != cluster ||
          (ident >= 0 && word0[13:8] != ident[5:0]) || word1 != line) begin
        fail($sformatf({"syndrome %h %h, expected source %0d error %0d cluster %0d ident %0d ",
                        "line %h"}, word0, word1, source, err, cluster, ident, line));
      end
    endtask

  endclass

  task automatic reg_read(logic [11:0] addr, output logic [31:0] data);
    register_steps::reg_read(addr, data);
  endtask

  task automatic reg_write(logic [11:0] addr, logic [31:0] data);
    register_steps::reg_write(addr, data);
  endtask

  function automatic int coh_field(logic [31:0] state0, logic [31:0] state1, int cluster);
    return register_steps::coh_field(state0, state1, cluster);
  endfunction

  task automatic read_coh_state(int cluster, output int state);
    register_steps::read_coh_state(cluster, state);
  endtask

  task automatic check_syndrome(synd_src_e source, err_e err, int cluster, int ident,
                                line_key_t line);
    register_steps::check_syndrome(source, err, cluster, ident, line);
  endtask

  `include "cghn_tests.svh"

  // ==========================================================================
  // Run
  // ==========================================================================

  initial begin
    int owner_cmo;
    int mem_latency;
    rm = ref_model();
    if (!$value$plusargs("test=%s", test_name)) test_name = "smoke_read_miss";
    if (!$value$plusargs("watchdog=%d", watchdog_cycles)) watchdog_cycles = 400000;
    void'($urandom(tb_seed()));
    // A falling edge before the first clock edge resets the reset
    // synchronizer, whose flops would otherwise keep a random start value
    // until that clock edge.
    rst_n = 1'b1;
    #1;
    rst_n = 1'b0;
    foreach (cl[c]) cl[c] = clusters[c];
    if ($value$plusargs("owner_cmo=%d", owner_cmo)) foreach (cl[c]) cl[c].owner_cmo_on = owner_cmo != 0;
    if ($value$plusargs("mem_latency=%d", mem_latency)) begin
      u_mem.latency_min = mem_latency;
      u_mem.latency_max = mem_latency;
    end
    $display("TEST %s seed %0d clusters %0d sets %0d ways %0d tracker %0d", test_name, tb_seed(),
             N_CLUSTERS, SF_SETS, SF_WAYS, TRK_DEPTH);
    reset_block();
    fork
      presence_monitor();
    join_none
    run_test(test_name);
  end

endmodule
