// ============================================================================
// cghn_tests.svh : top-level tests, included in the testbench module
// ============================================================================

  // ==========================================================================
  // Syndrome expectations
  // ==========================================================================

  typedef struct {
    synd_src_e source;
    err_e      err;
    int        cluster;
    int        ident;
    line_key_t line;
  } synd_expect_t;

  synd_expect_t synd_expected[$];

  function automatic void expect_syndrome(synd_src_e source, err_e err, int cluster, int ident,
                                          line_key_t line);
    synd_expected.push_back('{source: source, err: err, cluster: cluster, ident: ident,
                              line: line});
  endfunction

  task automatic check_syndromes();
    foreach (synd_expected[i]) begin
      check_syndrome(synd_expected[i].source, synd_expected[i].err, synd_expected[i].cluster,
                     synd_expected[i].ident, synd_expected[i].line);
    end
    synd_expected.delete();
  endtask

  // ==========================================================================
  // Cluster roles
  // ==========================================================================

  // A role folds onto the clusters of the build, so two roles can share a
  // cluster in a small build.
  function automatic int role(int preferred);
    return preferred % N_CLUSTERS;
  endfunction

  function automatic int last_cluster();
    return N_CLUSTERS - 1;
  endfunction

  // Role among the clusters other than the last one
  function automatic int survivor(int preferred);
    return N_CLUSTERS > 1 ? preferred % (N_CLUSTERS - 1) : 0;
  endfunction

  function automatic int all_but(int cluster);
    return CL_ALL & ~(1 << cluster);
  endfunction

  // A test whose roles cannot share a cluster fails on a smaller build
  function automatic void need_clusters(int count);
    if (N_CLUSTERS < count) begin
      fail($sformatf("test %s needs %0d clusters, the build has %0d", test_name, count,
                     N_CLUSTERS));
    end
  endfunction

  // ==========================================================================
  // First tests
  // ==========================================================================

  task automatic test_smoke_read_miss();
    line_key_t line;
    make_pool(1, 4);
    join_clusters(CL_ALL);
    line = pool[0];
    do_request(0, REQ_READ_SHARED, line, END_DATA, GRANT_UC);
    expect_state(0, line, CL_E);
    wait_quiet();
    pass();
  endtask

  task automatic test_write_back();
    line_key_t line;
    int        reader;
    int        writer;
    bit        crossed;

    make_pool(1, 32);
    join_clusters(CL_ALL);

    // Store, write back, read back elsewhere
    line = pool[0];
    do_request(0, REQ_READ_UNIQUE, line, END_DATA, GRANT_UC, 1'b1);
    expect_state(0, line, CL_M);
    do_request(0, REQ_WRITE_BACK, line, END_GRANT);
    expect_state(0, line, CL_I);
    wait_quiet();
    rm.check_mem_current(0, line, 0, "WriteBackFull");
    do_request(1, REQ_READ_SHARED, line, END_DATA, GRANT_UC);

    // A ReadUnique snoops the line out of the write-back buffer, so the
    // write-back data goes out marked invalid.
    for (int attempt = 0; attempt < 24 && !crossed; attempt++) begin
      int wb_invalid_before;
      line = pool[1+attempt];
      do_request(0, REQ_READ_UNIQUE, line, END_DATA, GRANT_UC, 1'b1);
      wb_invalid_before = cov_count[EV_WB_INVALID];
      reader = cl[1].read_unique(line);
      cycles(attempt % 4);
      writer = cl[0].write_back(line);
      wait_done(1, reader);
      wait_done(0, writer);
      expect_result(0, writer, END_GRANT);
      crossed = cov_count[EV_WB_INVALID] > wb_invalid_before;
      expect_result(1, reader, END_DATA, crossed ? GRANT_UD : GRANT_UC);
    end
    if (!crossed) fail("no write-back crossed a snoop in 24 attempts");

    wait_quiet();
    for (int i = 0; i < 25; i++) rm.check_mem_current(0, pool[i], 0, "write-back");
    pass();
  endtask

  task automatic test_miss_latency();
    int     ticket;
    longint latency;
    make_pool(1, 4);
    join_clusters(CL_ALL);
    cycles(20);
    measure_miss = 1'b1;
    ticket = cl[0].read_shared(pool[0]);
    wait_done(0, ticket);
    measure_miss = 1'b0;
    expect_result(0, ticket, END_DATA, GRANT_UC);
    if (miss_req_cycle < 0 || miss_ar_cycle < 0) fail("miss latency not measured");
    latency = miss_ar_cycle - miss_req_cycle;
    $display("MISS_LATENCY %0d", latency);
    if (latency > MISS_TARGET) begin
      fail($sformatf("miss latency %0d cycles, the limit is %0d", latency, MISS_TARGET));
    end
    wait_quiet();
    pass();
  endtask

  task automatic test_ingress_errors();
    line_key_t   line;
    int          ticket;
    int          snoops;
    int          reader;
    fault_e      faults[4];
    err_e        codes[4];
    logic [31:0] data;

    make_pool(1, 8);
    reader = N_CLUSTERS > 2 ? 2 : 0;
    line = pool[0];
    join_clusters(CL_ALL & ~1);

    // The first REQ after the join goes ahead of the first credit
    ticket = cl[0].request(REQ_READ_SHARED, pool[5], 1'b0, FAULT_NO_CREDIT);
    cl[0].coh_join();
    wait_done(0, ticket);
    expect_result(0, ticket, END_ERROR, GRANT_I, ERR_NO_CREDIT);
    expect_syndrome(SYN_INGRESS, ERR_NO_CREDIT, 0, cl[0].results[ticket].txid, pool[5]);
    wait_until_joined(1);

    // Cluster 1 owns the line dirty while cluster 0 sends bad requests. They
    // go out one slot gap apart, so the log keeps every entry.
    do_request(1, REQ_READ_UNIQUE, line, END_DATA, GRANT_UC, 1'b1);
    snoops = cl[1].snoops_seen;
    faults = '{FAULT_PARITY, FAULT_OPCODE, FAULT_OFFSET, FAULT_QUARTER};
    codes  = '{ERR_PARITY, ERR_OPCODE, ERR_FIELD, ERR_QUARTER};
    foreach (faults[i]) begin
      logic [3:0] op;
      op = faults[i] == FAULT_OPCODE ? 4'(8 + $urandom_range(7)) : 4'(REQ_READ_UNIQUE);
      cycles(SYND_SLOT_GAP);
      ticket = cl[0].request(op, line, 1'b0, faults[i]);
      wait_done(0, ticket);
      expect_result(0, ticket, END_ERROR, GRANT_I, codes[i]);
      expect_syndrome(SYN_INGRESS, codes[i], 0, cl[0].results[ticket].txid, line);
    end

    // Parity is checked ahead of the opcode
    cycles(SYND_SLOT_GAP);
    ticket = cl[0].request(4'(8 + $urandom_range(7)), line, 1'b0, FAULT_PARITY);
    wait_done(0, ticket);
    expect_result(0, ticket, END_ERROR, GRANT_I, ERR_PARITY);
    expect_syndrome(SYN_INGRESS, ERR_PARITY, 0, cl[0].results[ticket].txid, line);

    // Nothing changed: no snoop, and the owner is still found
    cycles(50);
    if (cl[1].snoops_seen != snoops) fail("a refused request snooped the owner");
    expect_state(1, line, CL_M);
    do_request(reader, REQ_READ_SHARED, line, END_DATA, GRANT_SC);
    expect_state(1, line, CL_O);
    expect_state(reader, line, CL_S);

    wait_quiet();
    check_syndromes();
    cycles(SYND_SETTLE);
    reg_read(REG_CNT_SYND_DROPS, data);
    if (data != 32'h0) fail($sformatf("CNT_SYND_DROPS %0d with every entry logged", data));
    pass();
  endtask

  task automatic test_dup_id_full_load();
    line_key_t line;
    int        original;
    int        duplicate;
    bit        queued;

    make_pool(4, 12);
    line = line_at(999, 0);
    join_clusters(CL_ALL);
    do_request(1, REQ_READ_UNIQUE, line, END_DATA, GRANT_UC, 1'b1);

    // Cluster 1 keeps the line dirty, so the original meets UQ(1)
    cl[1].keep_lines[line] = 1'b1;
    for (int c = 0; c < N_CLUSTERS; c++) begin
      cl[c].issue_pct       = 80;
      cl[c].max_outstanding = 16;
    end
    random_setup(400);
    cycles(300);

    // The original waits on a slow snoop while the duplicate arrives
    cl[0].random_on = 1'b0;
    cl[1].snoop_delay_min = 150;
    cl[1].snoop_delay_max = 200;
    original = cl[0].read_shared(line);
    do begin
      cycles(1);
      queued = 1'b0;
      foreach (cl[0].req_q[i]) if (cl[0].req_q[i].ticket == original) queued = 1'b1;
    end while (queued);
    cycles(3);
    duplicate = cl[0].request(REQ_READ_SHARED, line, 1'b0, FAULT_DUP_ID, original);
    wait_done(0, original);
    expect_result(0, original, END_DATA, GRANT_SC);
    expect_state(1, line, CL_O);
    cl[1].snoop_delay_min = 0;
    cl[1].snoop_delay_max = 2;

    wait_idle(CL_ALL);
    wait_quiet();
    pass();
  endtask

  task automatic test_axi_backpressure();
    make_pool(4, 10);
    u_mem.ar_ready_pct = 35;
    u_mem.aw_ready_pct = 35;
    u_mem.w_ready_pct  = 50;
    u_mem.r_valid_pct  = 50;
    u_mem.b_valid_pct  = 40;
    u_mem.latency_min  = 1;
    u_mem.latency_max  = 80;
    join_clusters(CL_ALL);
    random_setup(500);
    wait_idle(CL_ALL);
    wait_quiet();
    pass();
  endtask

  task automatic test_credit_backpressure();
    make_pool(4, 10);
    for (int c = 0; c < N_CLUSTERS; c++) begin
      cl[c].snp_credits     = 1 + $urandom_range(1);
      cl[c].rsp_credits     = 1 + $urandom_range(1);
      cl[c].dat_credits     = 1 + $urandom_range(1);
      cl[c].credit_pct      = 20;
      cl[c].snoop_delay_max = 20;
    end
    join_clusters(CL_ALL);
    random_setup(400);
    wait_idle(CL_ALL);
    wait_quiet();
    pass();
  endtask

  task automatic wait_link_off(int cluster, int limit = 20000);
    longint start;
    start = cycle;
    while (cl[cluster].link != LINK_OFF || hn_cl_coh_ack[cluster]) begin
      cycles(1);
      if (cycle - start > limit) fail($sformatf("cluster %0d did not leave", cluster));
    end
  endtask

  task automatic test_join_leave();
    make_pool(3, 10);
    join_clusters(CL_ALL);
    random_setup(800);
    cycles(1500);

    // Leave in mid-traffic, then join again
    cl[role(2)].coh_leave();
    wait_link_off(role(2));
    cycles(200);
    join_clusters(1 << role(2));
    cl[role(2)].start_random(300);
    cycles(1000);

    // Leave for good while the others finish
    cl[role(4)].coh_leave();
    wait_link_off(role(4));
    wait_idle(CL_ALL);
    wait_quiet();
    pass();
  endtask

  // First cycles of the ports after reset, counted from cycle 0, the first
  // cycle with rst_n high
  localparam int APB_FIRST_READY = 2;
  localparam int ACK_FIRST       = INIT_CYCLES + 3;
  localparam int CREDIT_FIRST    = INIT_CYCLES + 4;

  // Block reset in mid-traffic, twice. After the first release an APB read
  // starts its setup phase in cycle 0 and must wait for cycle 2; after the
  // second its access phase falls in cycle 2 and must not wait. A request
  // that cluster 0 queued during reset goes out in the cycle after its
  // first credit.
  task automatic test_reset_mid_traffic();
    int stale;
    stale = last_cluster();
    make_pool(3, 10);
    join_clusters(CL_ALL);
    for (int round = 0; round < 2; round++) begin
      logic [APB_DATA_W-1:0] data;
      logic                  slverr;
      logic                  pready_at [APB_FIRST_READY+1];
      longint                release_cycle;
      longint                ack_first;
      longint                credit_first;
      longint                req_first;
      int                    first;

      random_setup(100000);
      cycles(1200 + $urandom_range(400));

      // Reset in the middle of a cycle; the last cluster keeps coh_req high
      cl[stale].keep_req_in_reset = 1'b1;
      @(negedge clk);
      rst_n = 1'b0;
      cycles(1);
      rm.block_reset();
      cycles(3);
      @(posedge clk);
      rst_n <= 1'b1;
      release_cycle = cycle + 1;
      ack_first    = -1;
      credit_first = -1;
      req_first    = -1;

      fork
        begin
          u_apb.read(REG_ID, data, slverr, round == 0);
          if (data != ID_VALUE || slverr) begin
            fail($sformatf("ID read %h slverr %0d as the first access after reset", data, slverr));
          end
          if (u_apb.wait_cycles != (round == 0 ? 1 : 0)) begin
            fail($sformatf("first APB access after reset with its setup phase in cycle %0d waited %0d cycles",
                           round, u_apb.wait_cycles));
          end
        end
        begin
          while (req_first < 0 && cycle - release_cycle < ACK_FIRST + 64) begin
            longint number;
            @(posedge clk);
            number = cycle - release_cycle;
            if (number <= APB_FIRST_READY) pready_at[number] = hn_apb_pready;
            if (ack_first < 0 && hn_cl_coh_ack[0] === 1'b1) ack_first = number;
            if (credit_first < 0 && hn_cl_req_credit[0] === 1'b1) credit_first = number;
            if (req_first < 0 && cl_hn_req_valid[0] === 1'b1) req_first = number;
          end
        end
        begin
          // A request waits in cluster 0 for the first credit after the walk
          first = cl[0].read_shared(pool[0]);
          for (int c = 0; c < N_CLUSTERS; c++) if (c != stale) cl[c].coh_join();
        end
      join

      for (int number = 0; number < APB_FIRST_READY; number++) begin
        if (pready_at[number] !== 1'b0) fail($sformatf("pready high in cycle %0d after reset", number));
      end
      if (pready_at[APB_FIRST_READY] !== 1'b1) fail("pready low in cycle 2 after reset");
      $display("JOIN_AFTER_RESET coh_ack %0d credit %0d request %0d", ack_first, credit_first,
               req_first);
      if (ack_first != ACK_FIRST || credit_first != CREDIT_FIRST || req_first != credit_first + 1) begin
        fail($sformatf("after reset coh_ack rose in cycle %0d, the first credit came in %0d and the request went in %0d, expected %0d, %0d and %0d",
                       ack_first, credit_first, req_first, ACK_FIRST, CREDIT_FIRST,
                       CREDIT_FIRST + 1));
      end
      wait_until_joined(all_but(stale));
      wait_done(0, first);
      if (cl[0].results[first].kind != END_DATA) fail("first request after reset failed");

      // The stale cluster gets no coh_ack until it drops coh_req and joins again
      cycles(500);
      if (hn_cl_coh_ack[stale]) begin
        fail("coh_ack for a cluster whose coh_req stayed high through reset");
      end
      cl[stale].keep_req_in_reset = 1'b0;
      cl[stale].drop_stale();
      cycles(4);
      join_clusters(1 << stale);
    end

    random_setup(300);
    wait_idle(CL_ALL);
    wait_quiet();
    pass();
  endtask

  task automatic test_random_mix();
    make_pool(4, 10);
    reg_write(REG_SCRUB_INTERVAL, 32'd16);
    reg_write(REG_CTRL, 32'h1);
    for (int c = 0; c < N_CLUSTERS; c++) begin
      cl[c].silent_drop_pct = 30;
      cl[c].make_invalid_on = 1'b1;
      cl[c].cmo_pct         = 4;
    end
    join_clusters(CL_ALL);
    random_setup(1500);
    wait_idle(CL_ALL);
    wait_quiet();
    pass();
  endtask

  // ==========================================================================
  // Fencing
  // ==========================================================================

  task automatic test_silent_cluster();
    longint    silent_start;
    int        others;
    int        silent;
    line_key_t owned[4];
    make_pool(3, 8);
    join_clusters(CL_ALL);
    silent = last_cluster();
    others = all_but(silent);

    // The last cluster owns lines outside the pool dirty, so random traffic
    // cannot take them before it stops answering
    foreach (owned[i]) begin
      owned[i] = line_at(400 + i, 1);
      do_request(silent, REQ_READ_UNIQUE, owned[i], END_DATA, GRANT_UC, 1'b1);
    end
    for (int c = 0; c < silent; c++) cl[c].start_random(400);
    cycles(100);
    cl[silent].silent = 1'b1;
    silent_start = cycle;
    foreach (owned[i]) void'(cl[survivor(i)].read_shared(owned[i]));
    while (cl[silent].fences == 0) begin
      cycles(1);
      if (cycle - silent_start > 4096) fail("silent cluster not fenced within 4096 cycles");
    end
    $display("FENCE_CYCLES %0d", cl[silent].fence_cycle - silent_start);
    wait_idle(others);
    wait_quiet();
    check_syndrome_source(SYN_TIMEOUT, silent);

    // Software unfences the cluster, which then joins again
    cl[silent].silent = 1'b0;
    do begin
      int state;
      reg_write(REG_UNFENCE, 32'(silent));
      read_coh_state(silent, state);
      if (state == COH_FIELD_IDLE) break;
      if (state != COH_FIELD_FENCED) fail($sformatf("fenced cluster in coherency state %0d", state));
      cycles(100);
    end while (cycle - silent_start < 100000);
    join_clusters(1 << silent);
    for (int c = 0; c < N_CLUSTERS; c++) cl[c].start_random(200);
    wait_idle(CL_ALL);
    wait_quiet();
    pass();
  endtask

  // The log holds an entry of this source and cluster
  task automatic check_syndrome_source(synd_src_e source, int cluster);
    logic [31:0] status;
    logic [31:0] word0;
    bit          found;
    for (int i = 0; i < SYND_FIFO_DEPTH; i++) begin
      reg_read(REG_STATUS, status);
      if (!status[STATUS_SYND_VALID]) break;
      reg_read(REG_SYND0, word0);
      reg_write(REG_SYND_POP, 32'h0);
      $display("SYNDROME source %0d error %0d cluster %0d ident %h", word0[31:28], word0[27:24],
               word0[23:20], word0[19:8]);
      if (word0[31:28] == source && word0[23:20] == cluster) found = 1'b1;
    end
    if (!found) fail($sformatf("no syndrome of source %0d for cluster %0d", source, cluster));
  endtask

  // ==========================================================================
  // Registers
  // ==========================================================================

  task automatic test_registers();
    logic [31:0] data;
    logic        slverr;
    logic [31:0] expected_param;

    // Reset values, with the walk still running
    reg_read(REG_ID, data);
    if (data != ID_VALUE) fail($sformatf("ID %h", data));
    if (u_apb.wait_cycles != 0) fail("APB access with wait states");
    expected_param = '0;
    expected_param[4:0]   = 5'(N_CLUSTERS);
    expected_param[12:8]  = 5'(SF_WAYS);
    expected_param[19:16] = 4'($clog2(SF_SETS));
    expected_param[23:20] = 4'($clog2(TRK_DEPTH));
    expected_param[25:24] = strap;
    reg_read(REG_PARAM, data);
    if (data != expected_param) fail($sformatf("PARAM %h, expected %h", data, expected_param));
    reg_read(REG_CTRL, data);
    if (data != 32'h0) fail($sformatf("CTRL reset %h", data));
    reg_read(REG_SCRUB_INTERVAL, data);
    if (data != 32'h10) fail($sformatf("SCRUB_INTERVAL reset %h", data));
    reg_read(REG_TIMEOUT, data);
    if (data != 32'h400) fail($sformatf("TIMEOUT reset %h", data));
    reg_read(REG_STATUS, data);
    if (data[STATUS_INIT_DONE]) fail("INIT_DONE set while the walk runs");
    // The clusters hold coh_req low from reset, so each leaves RESET_FENCED
    reg_read(REG_COH_STATE0, data);
    for (int c = 0; c < 8; c++) begin
      if (c < N_CLUSTERS && !(data[c*4+:4] inside {COH_FIELD_RESET_FENCED, COH_FIELD_IDLE}) ||
          c >= N_CLUSTERS && data[c*4+:4] != 0) begin
        fail($sformatf("COH_STATE0 %h after reset", data));
      end
    end
    reg_read(REG_IRQ_STATUS, data);
    if (data != 32'h0) fail($sformatf("IRQ_STATUS reset %h", data));
    reg_read(REG_CNT_SYND_DROPS, data);
    if (data != 32'h0) fail($sformatf("CNT_SYND_DROPS reset %h", data));

    // Unlisted offsets
    for (int i = 0; i < 4; i++) begin
      logic [11:0] addr;
      addr = i == 0 ? 12'h02c : (i == 1 ? 12'h03c : (i == 2 ? 12'h05c : 12'hffc));
      u_apb.read(addr, data, slverr);
      if (!slverr || data != 32'h0) fail($sformatf("unlisted offset %h read %h slverr %0d", addr,
                                                  data, slverr));
    end

    // Read-write fields
    reg_write(REG_SCRUB_INTERVAL, 32'h0000_1234);
    reg_read(REG_SCRUB_INTERVAL, data);
    if (data != 32'h1234) fail($sformatf("SCRUB_INTERVAL read back %h", data));
    reg_write(REG_TIMEOUT, 32'h0000_0800);
    reg_read(REG_TIMEOUT, data);
    if (data != 32'h800) fail($sformatf("TIMEOUT read back %h", data));
    reg_write(REG_ID, 32'h0);
    reg_read(REG_ID, data);
    if (data != ID_VALUE) fail("ID changed by a write");

    // Init walk, then the clusters join
    cycles(INIT_CYCLES + 10);
    reg_read(REG_STATUS, data);
    if (!data[STATUS_INIT_DONE]) fail("INIT_DONE clear after the walk");
    reg_read(REG_COH_STATE0, data);
    for (int c = 0; c < N_CLUSTERS && c < 8; c++) begin
      if (data[c*4+:3] != COH_FIELD_IDLE) fail($sformatf("cluster %0d state %0d with coh_req low",
                                                         c, data[c*4+:3]));
    end
    join_clusters(CL_ALL);
    reg_read(REG_COH_STATE0, data);
    for (int c = 0; c < N_CLUSTERS && c < 8; c++) begin
      if (data[c*4+:3] != COH_FIELD_JOINED) fail($sformatf("cluster %0d state %0d after join", c,
                                                           data[c*4+:3]));
    end
    pass();
  endtask

  // ==========================================================================
  // Outcome table
  // ==========================================================================

  // Static methods, compiled once as the test steps are

  class table_steps;

    // States of clusters 0 to 3, one letter each
    static function void expect_states(line_key_t line, string states);
      for (int c = 0; c < states.len() && c < N_CLUSTERS; c++) begin
        cl_state_e state;
        case (states[c])
          "S":     state = CL_S;
          "E":     state = CL_E;
          "M":     state = CL_M;
          "O":     state = CL_O;
          default: state = CL_I;
        endcase
        expect_state(c, line, state);
      end
    endfunction

    static function void expect_snooped(int cluster, line_key_t line, snp_op_e op);
      if (!cl[cluster].last_snoop.exists(line) || cl[cluster].last_snoop[line] != op) begin
        fail($sformatf("cluster %0d did not get %s for line %h", cluster, op.name(), line));
      end
    endfunction

    static function void expect_not_snooped(int cluster, line_key_t line);
      if (cl[cluster].last_snoop.exists(line)) begin
        fail($sformatf("cluster %0d got %s for line %h", cluster,
                       cl[cluster].last_snoop[line].name(), line));
      end
    endfunction

    // Snoop filter states built from requests. X is cluster 1, the sharers
    // are clusters 2 and 3, and the requester is cluster 0.
    static task build_state(string state, line_key_t line);
      case (state)
        "INV": ;
        "SC", "SC_R": begin
          do_request(1, REQ_READ_SHARED, line, END_DATA, GRANT_UC);
          do_request(2, REQ_READ_SHARED, line, END_DATA, GRANT_SC);
          do_request(3, REQ_READ_SHARED, line, END_DATA, GRANT_SC);
          if (state == "SC_R") do_request(0, REQ_READ_SHARED, line, END_DATA, GRANT_SC);
        end
        "UQ_DIRTY": do_request(1, REQ_READ_UNIQUE, line, END_DATA, GRANT_UC, 1'b1);
        "UQ_CLEAN": do_request(1, REQ_READ_SHARED, line, END_DATA, GRANT_UC);
        "UQ_STALE": begin
          do_request(1, REQ_READ_SHARED, line, END_DATA, GRANT_UC);
          cl[1].drop(line);
        end
        "OW", "OW_S": begin
          do_request(1, REQ_READ_UNIQUE, line, END_DATA, GRANT_UC, 1'b1);
          do_request(2, REQ_READ_SHARED, line, END_DATA, GRANT_SC);
          if (state == "OW_S") do_request(0, REQ_READ_SHARED, line, END_DATA, GRANT_SC);
        end
        "UQ_R": do_request(0, REQ_READ_UNIQUE, line, END_DATA, GRANT_UC, 1'b1);
        "UQ_R_CLEAN": do_request(0, REQ_READ_SHARED, line, END_DATA, GRANT_UC);
        "OW_R": begin
          do_request(0, REQ_READ_UNIQUE, line, END_DATA, GRANT_UC, 1'b1);
          do_request(2, REQ_READ_SHARED, line, END_DATA, GRANT_SC);
        end
        default: fail($sformatf("unknown state %s", state));
      endcase
      for (int c = 0; c < N_CLUSTERS; c++) cl[c].last_snoop.delete(line);
    endtask

  endclass

  function automatic void expect_states(line_key_t line, string states);
    table_steps::expect_states(line, states);
  endfunction

  function automatic void expect_snooped(int cluster, line_key_t line, snp_op_e op);
    table_steps::expect_snooped(cluster, line, op);
  endfunction

  function automatic void expect_not_snooped(int cluster, line_key_t line);
    table_steps::expect_not_snooped(cluster, line);
  endfunction

  task automatic build_state(string state, line_key_t line);
    table_steps::build_state(state, line);
  endtask

  // Clusters that a table test names
  function automatic int table_clusters(string table_name);
    case (table_name)
      "table_rs_inv", "table_rs_uq_dirty", "table_rs_uq_clean", "table_rs_uq_miss",
      "table_ru_inv", "table_ru_uq_dirty", "table_ru_uq_clean", "table_ru_uq_miss",
      "table_wb_inv", "table_wb_uq", "table_ev_inv", "table_ev_uq", "table_cs_inv",
      "table_cs_uq_dirty", "table_ci_inv", "table_ci_uq_dirty", "table_mi_inv",
      "table_mi_uq_dirty":
      return 2;
      "table_ev_sc": return 5;
      default: return 4;
    endcase
  endfunction

  task automatic test_table(string table_name);
    line_key_t  line;
    line_data_t mem_before;
    int         ticket;
    int         snoops;

    need_clusters(table_clusters(table_name));
    make_pool(1, 4);
    line = line_at(300, 1);
    join_clusters(CL_ALL);

    case (table_name)
      // ReadShared
      "table_rs_inv": begin
        do_request(0, REQ_READ_SHARED, line, END_DATA, GRANT_UC);
        expect_states(line, "EIII");
      end
      "table_rs_sc": begin
        build_state("SC", line);
        do_request(0, REQ_READ_SHARED, line, END_DATA, GRANT_SC);
        expect_states(line, "SSSS");
      end
      "table_rs_uq_dirty": begin
        build_state("UQ_DIRTY", line);
        do_request(0, REQ_READ_SHARED, line, END_DATA, GRANT_SC);
        expect_snooped(1, line, SNP_SHARED);
        expect_states(line, "SOII");
      end
      "table_rs_uq_clean": begin
        build_state("UQ_CLEAN", line);
        do_request(0, REQ_READ_SHARED, line, END_DATA, GRANT_SC);
        expect_snooped(1, line, SNP_SHARED);
        expect_states(line, "SSII");
      end
      "table_rs_uq_miss": begin
        build_state("UQ_STALE", line);
        do_request(0, REQ_READ_SHARED, line, END_DATA, GRANT_UC);
        expect_snooped(1, line, SNP_SHARED);
        expect_states(line, "EIII");
      end
      "table_rs_ow": begin
        build_state("OW", line);
        do_request(0, REQ_READ_SHARED, line, END_DATA, GRANT_SC);
        expect_snooped(1, line, SNP_SHARED);
        expect_states(line, "SOSI");
      end

      // ReadUnique
      "table_ru_inv": begin
        do_request(0, REQ_READ_UNIQUE, line, END_DATA, GRANT_UC);
        expect_states(line, "EIII");
      end
      "table_ru_sc": begin
        build_state("SC", line);
        do_request(0, REQ_READ_UNIQUE, line, END_DATA, GRANT_UC);
        for (int c = 1; c < 4; c++) expect_snooped(c, line, SNP_INVALID);
        expect_states(line, "EIII");
      end
      "table_ru_uq_dirty": begin
        build_state("UQ_DIRTY", line);
        do_request(0, REQ_READ_UNIQUE, line, END_DATA, GRANT_UD);
        expect_snooped(1, line, SNP_UNIQUE);
        expect_states(line, "MIII");
      end
      "table_ru_uq_clean": begin
        build_state("UQ_CLEAN", line);
        do_request(0, REQ_READ_UNIQUE, line, END_DATA, GRANT_UC);
        expect_snooped(1, line, SNP_UNIQUE);
        expect_states(line, "EIII");
      end
      "table_ru_uq_miss": begin
        build_state("UQ_STALE", line);
        do_request(0, REQ_READ_UNIQUE, line, END_DATA, GRANT_UC);
        expect_snooped(1, line, SNP_UNIQUE);
        expect_states(line, "EIII");
      end
      "table_ru_ow": begin
        build_state("OW", line);
        do_request(0, REQ_READ_UNIQUE, line, END_DATA, GRANT_UD);
        expect_snooped(1, line, SNP_UNIQUE);
        expect_snooped(2, line, SNP_UNIQUE);
        expect_states(line, "MIII");
      end

      // Upgrade
      "table_up_sc": begin
        build_state("SC_R", line);
        do_request(0, REQ_UPGRADE, line, END_COMP, GRANT_UC);
        for (int c = 1; c < 4; c++) expect_snooped(c, line, SNP_INVALID);
        expect_states(line, "EIII");
      end
      "table_up_ow_owner": begin
        build_state("OW_R", line);
        do_request(0, REQ_UPGRADE, line, END_COMP, GRANT_UD);
        expect_snooped(2, line, SNP_INVALID);
        expect_states(line, "MIII");
      end
      "table_up_ow_sharer": begin
        build_state("OW_S", line);
        do_request(0, REQ_UPGRADE, line, END_DATA, GRANT_UD);
        expect_snooped(1, line, SNP_UNIQUE);
        expect_snooped(2, line, SNP_UNIQUE);
        expect_states(line, "MIII");
      end
      "table_up_uq": begin
        int first;
        int second;
        build_state("SC_R", line);
        cl[2].drop(line);
        cl[3].drop(line);

        // Two sharers upgrade at once, so the later one meets UQ
        first  = cl[1].upgrade(line);
        second = cl[0].upgrade(line);
        wait_done(1, first);
        wait_done(0, second);
        if (cl[1].results[first].kind == END_COMP) begin
          expect_result(0, second, END_DATA, GRANT_UD);
          expect_states(line, "MIII");
        end else begin
          expect_result(0, second, END_COMP, GRANT_UC);
          expect_result(1, first, END_DATA, GRANT_UD);
          expect_states(line, "IMII");
        end
      end

      // WriteBackFull
      "table_wb_inv": begin
        build_state("UQ_R", line);
        do_request(1, REQ_READ_UNIQUE, line, END_DATA, GRANT_UD, 1'b1);
        do_request(1, REQ_WRITE_BACK, line, END_GRANT);
        do_request(0, REQ_READ_SHARED, line, END_DATA, GRANT_UC);
      end
      "table_wb_uq": begin
        build_state("UQ_R", line);
        do_request(0, REQ_WRITE_BACK, line, END_GRANT);
        wait_quiet();
        rm.check_mem_current(0, line, 0, "WriteBackFull");
        do_request(1, REQ_READ_UNIQUE, line, END_DATA, GRANT_UC);
        expect_not_snooped(0, line);
      end
      "table_wb_ow": begin
        build_state("OW_R", line);
        do_request(0, REQ_WRITE_BACK, line, END_GRANT);
        wait_quiet();
        rm.check_mem_current(0, line, 0, "WriteBackFull");
        expect_states(line, "IISI");
        do_request(3, REQ_READ_SHARED, line, END_DATA, GRANT_SC);
        expect_not_snooped(2, line);
      end
      "table_wb_illegal": begin
        build_state("SC_R", line);
        mem_before = rm.mem_read(line);
        ticket = cl[0].request(REQ_WRITE_BACK, line, 1'b0, FAULT_ILLEGAL_WB);
        wait_done(0, ticket);
        expect_result(0, ticket, END_GRANT);
        wait_quiet();
        if (rm.mem_read(line) !== mem_before) fail("dirty data of a non-owner was written");
        expect_states(line, "ISSS");
      end

      // Evict
      "table_ev_inv": begin
        do_request(0, REQ_EVICT, line, END_COMP);
      end
      "table_ev_sc": begin
        build_state("SC_R", line);
        do_request(0, REQ_EVICT, line, END_COMP);
        do_request(4, REQ_READ_UNIQUE, line, END_DATA, GRANT_UC);
        expect_not_snooped(0, line);
        expect_states(line, "IIII");
      end
      "table_ev_uq": begin
        build_state("UQ_R_CLEAN", line);
        do_request(0, REQ_EVICT, line, END_COMP);
        do_request(1, REQ_READ_SHARED, line, END_DATA, GRANT_UC);
        expect_not_snooped(0, line);
      end
      "table_ev_ow_sharer": begin
        build_state("OW_S", line);
        do_request(0, REQ_EVICT, line, END_COMP);
        do_request(3, REQ_READ_UNIQUE, line, END_DATA, GRANT_UD);
        expect_not_snooped(0, line);
        expect_states(line, "IIIM");
      end

      // CleanShared
      "table_cs_inv": do_request(0, REQ_CLEAN_SHARED, line, END_COMP);
      "table_cs_sc": begin
        build_state("SC", line);
        do_request(0, REQ_CLEAN_SHARED, line, END_COMP);
        expect_states(line, "ISSS");
      end
      "table_cs_uq_dirty": begin
        build_state("UQ_DIRTY", line);
        do_request(0, REQ_CLEAN_SHARED, line, END_COMP);
        expect_snooped(1, line, SNP_CLEAN_SHARED);
        expect_states(line, "IEII");
      end
      "table_cs_ow": begin
        build_state("OW", line);
        do_request(0, REQ_CLEAN_SHARED, line, END_COMP);
        expect_snooped(1, line, SNP_CLEAN_SHARED);
        expect_states(line, "ISSI");
      end

      // CleanInvalid
      "table_ci_inv": do_request(0, REQ_CLEAN_INVALID, line, END_COMP);
      "table_ci_sc": begin
        build_state("SC", line);
        do_request(0, REQ_CLEAN_INVALID, line, END_COMP);
        for (int c = 1; c < 4; c++) expect_snooped(c, line, SNP_INVALID);
        expect_states(line, "IIII");
      end
      "table_ci_uq_dirty": begin
        build_state("UQ_DIRTY", line);
        do_request(0, REQ_CLEAN_INVALID, line, END_COMP);
        expect_snooped(1, line, SNP_CLEAN_INVALID);
        expect_states(line, "IIII");
      end
      "table_ci_ow": begin
        build_state("OW", line);
        do_request(0, REQ_CLEAN_INVALID, line, END_COMP);
        expect_snooped(1, line, SNP_CLEAN_INVALID);
        expect_snooped(2, line, SNP_CLEAN_INVALID);
        expect_states(line, "IIII");
      end

      // MakeInvalid
      "table_mi_inv": do_request(0, REQ_MAKE_INVALID, line, END_COMP);
      "table_mi_sc": begin
        build_state("SC", line);
        do_request(0, REQ_MAKE_INVALID, line, END_COMP);
        for (int c = 1; c < 4; c++) expect_snooped(c, line, SNP_INVALID);
        expect_states(line, "IIII");
      end
      "table_mi_uq_dirty": begin
        build_state("UQ_DIRTY", line);
        mem_before = rm.mem_read(line);
        do_request(0, REQ_MAKE_INVALID, line, END_COMP);
        expect_snooped(1, line, SNP_INVALID);
        expect_states(line, "IIII");
        wait_quiet();
        if (rm.mem_read(line) !== mem_before) fail("MakeInvalid wrote the discarded data");
      end
      "table_mi_ow": begin
        build_state("OW", line);
        do_request(0, REQ_MAKE_INVALID, line, END_COMP);
        expect_snooped(1, line, SNP_INVALID);
        expect_snooped(2, line, SNP_INVALID);
        expect_states(line, "IIII");
      end

      // Maintenance from the owner of an OW line
      "table_cs_ow_owner": begin
        build_state("OW_R", line);
        do_request(0, REQ_CLEAN_SHARED, line, END_COMP);
        expect_snooped(0, line, SNP_CLEAN_SHARED);
        expect_states(line, "SISI");
      end
      "table_ci_ow_owner": begin
        build_state("OW_R", line);
        do_request(0, REQ_CLEAN_INVALID, line, END_COMP);
        expect_snooped(0, line, SNP_CLEAN_INVALID);
        expect_snooped(2, line, SNP_CLEAN_INVALID);
        expect_states(line, "IIII");
      end
      "table_mi_ow_owner": begin
        build_state("OW_R", line);
        do_request(0, REQ_MAKE_INVALID, line, END_COMP);
        expect_snooped(0, line, SNP_INVALID);
        expect_snooped(2, line, SNP_INVALID);
        expect_states(line, "IIII");
      end

      // Requests illegal against the snoop filter change nothing
      "table_illegal_owner": begin
        build_state("OW_R", line);
        snoops = cl[2].snoops_seen;
        for (int i = 0; i < 3; i++) begin
          logic [3:0] op;
          op = i == 0 ? 4'(REQ_READ_SHARED) : (i == 1 ? 4'(REQ_READ_UNIQUE) : 4'(REQ_EVICT));
          ticket = cl[0].request(op, line, 1'b0, FAULT_ILLEGAL_REQ);
          wait_done(0, ticket);
          expect_result(0, ticket, END_ERROR, GRANT_I, ERR_ILLEGAL);
          expect_syndrome(SYN_ILLEGAL, ERR_ILLEGAL, 0, -1, line);
        end
        if (cl[2].snoops_seen != snoops) fail("an illegal request snooped a sharer");
        expect_states(line, "OIS");
        do_request(3, REQ_READ_SHARED, line, END_DATA, GRANT_SC);
        expect_snooped(0, line, SNP_SHARED);
        expect_states(line, "OISS");
      end

      default: fail($sformatf("unknown test %s", table_name));
    endcase

    wait_quiet();
    check_syndromes();
    pass();
  endtask

  // ==========================================================================
  // Corner cases
  // ==========================================================================

  // Scrub queries at the highest rate on two sets that every cluster uses
  task automatic test_scrub_crossing();
    make_pool(2, 6, 1, 1);
    reg_write(REG_SCRUB_INTERVAL, 32'd1);
    reg_write(REG_CTRL, 32'h1);
    for (int c = 0; c < N_CLUSTERS; c++) begin
      cl[c].silent_drop_pct = 60;
      cl[c].issue_pct       = 4;
    end
    join_clusters(CL_ALL);

    // The walk is longer on a larger snoop filter, so the traffic lasts longer.
    // With few clusters a round can pass without a crossing, so the traffic
    // goes on for up to four rounds until one is seen.
    for (int round = 0; round < 4 && cov_count[EV_SNP_QUERY_CROSSING] == 0; round++) begin
      random_setup(SF_SETS > 2048 ? 800 * SF_SETS / 2048 : 800);
      wait_idle(CL_ALL);
    end
    wait_quiet();
    begin
      logic [31:0] probes;
      logic [31:0] clears;
      reg_read(REG_CNT_PROBES, probes);
      reg_read(REG_CNT_CLEARS, clears);
      $display("SCRUB probes %0d clears %0d queries %0d", probes, clears, cov_count[EV_SNP_QUERY]);
    end
    if (cov_count[EV_SNP_QUERY_CROSSING] == 0) fail("no scrub query met a request of its line");
    pass();
  endtask

  // Stale bits of silently dropped lines are found and cleared by the walk
  task automatic test_scrub_stale();
    logic [31:0] clears;
    int          holders[$];
    int          reader;
    make_pool(4, 2, 1, 1);
    for (int c = 1; c <= 2 && c < N_CLUSTERS; c++) holders.push_back(c);
    reader = N_CLUSTERS > 3 ? 3 : 0;
    join_clusters(CL_ALL);
    foreach (pool[i]) begin
      foreach (holders[h]) begin
        do_request(holders[h], REQ_READ_SHARED, pool[i], END_DATA, h == 0 ? GRANT_UC : GRANT_SC);
      end
      foreach (holders[h]) cl[holders[h]].drop(pool[i]);
    end
    foreach (pool[i]) foreach (holders[h]) cl[holders[h]].last_snoop.delete(pool[i]);
    reg_write(REG_SCRUB_INTERVAL, 32'd1);
    reg_write(REG_CTRL, 32'h1);
    cycles(4 * SF_SETS);
    reg_write(REG_CTRL, 32'h0);
    reg_read(REG_CNT_CLEARS, clears);
    $display("SCRUB clears %0d queries %0d", clears, cov_count[EV_SNP_QUERY]);
    foreach (pool[i]) foreach (holders[h]) expect_snooped(holders[h], pool[i], SNP_QUERY);
    if (clears < holders.size() * pool.size()) begin
      fail($sformatf("scrubber cleared %0d stale bits of %0d", clears,
                     holders.size() * pool.size()));
    end

    // Cleared bits are not snooped again
    foreach (pool[i]) begin
      foreach (holders[h]) cl[holders[h]].last_snoop.delete(pool[i]);
      do_request(reader, REQ_READ_UNIQUE, pool[i], END_DATA, GRANT_UC);
      foreach (holders[h]) expect_not_snooped(holders[h], pool[i]);
    end
    wait_quiet();
    pass();
  endtask

  // One set with twice as many lines as ways forces victims with live
  // transactions on the set
  task automatic test_sf_victim();
    pool.delete();
    for (int tag = 0; tag < 2 * SF_WAYS; tag++) pool.push_back(line_at(77, tag));
    for (int c = 0; c < N_CLUSTERS; c++) begin
      cl[c].pool        = pool;
      cl[c].issue_pct   = 50;
      cl[c].cache_lines = SF_WAYS;
    end
    join_clusters(CL_ALL);
    random_setup(600);
    wait_idle(CL_ALL);
    wait_quiet();
    if (cov_count[EV_BACK_INVALIDATION] == 0) fail("no back-invalidation seen");
    pass();
  endtask

  // The last cluster is fenced while it owns dirty lines; the lines answer
  // error 8 until MakeInvalid, which leaves the memory value
  task automatic test_fence_dirty_lines();
    int ticket;
    int fenced;
    make_pool(1, 8);
    fenced = last_cluster();
    reg_write(REG_TIMEOUT, 32'd256);
    join_clusters(CL_ALL);
    for (int i = 0; i < 3; i++) begin
      do_request(fenced, REQ_READ_UNIQUE, pool[i], END_DATA, GRANT_UC, 1'b1);
    end
    do_request(fenced, REQ_READ_SHARED, pool[3], END_DATA, GRANT_UC);
    cl[fenced].silent = 1'b1;

    // The first read waits on the silent owner and ends the wait by the fence
    ticket = cl[survivor(0)].read_shared(pool[0]);
    wait_done(survivor(0), ticket);
    expect_result(survivor(0), ticket, END_ERROR, GRANT_I, ERR_POISON);
    if (cl[fenced].fences == 0) fail("silent owner not fenced");
    for (int i = 0; i < 4; i++) begin
      ticket = cl[survivor(1)].read_unique(pool[i], 1'b0);
      wait_done(survivor(1), ticket);
      expect_result(survivor(1), ticket, END_ERROR, GRANT_I, ERR_POISON);
    end
    do_request(survivor(2), REQ_EVICT, pool[1], END_COMP);

    // MakeInvalid clears the poison
    for (int i = 0; i < 4; i++) begin
      do_request(survivor(2), REQ_MAKE_INVALID, pool[i], END_COMP);
      do_request(survivor(3), REQ_READ_SHARED, pool[i], END_DATA, GRANT_UC);
    end
    wait_quiet();
    check_syndrome_source(SYN_FENCE, fenced);
    pass();
  endtask

  // ==========================================================================
  // Throughput
  // ==========================================================================

  localparam int THROUGHPUT_CLUSTERS = 6;

  // Six clusters send a random read and write mix to a 40-cycle memory
  task automatic test_throughput();
    longint start_cycle;
    longint start_beats;
    real    lines_per_cycle;
    need_clusters(THROUGHPUT_CLUSTERS);
    make_pool(64, 8, 0);
    u_mem.fixed_latency = 1'b1;
    u_mem.fixed_cycles  = 40;
    for (int c = 0; c < THROUGHPUT_CLUSTERS; c++) begin
      cl[c].issue_pct       = 100;
      cl[c].max_outstanding = 16;
      cl[c].cache_lines     = 64;
      cl[c].cmo_pct         = 0;
      cl[c].snoop_delay_max = 0;
    end
    join_clusters(CL_ALL);
    for (int c = 0; c < THROUGHPUT_CLUSTERS; c++) cl[c].start_random(100000);
    cycles(2000);
    start_cycle = cycle;
    start_beats = data_beats;
    cycles(5000);
    lines_per_cycle = real'(data_beats - start_beats) / BEATS / real'(cycle - start_cycle);
    $display("THROUGHPUT %0.3f lines per cycle", lines_per_cycle);
    for (int c = 0; c < N_CLUSTERS; c++) cl[c].ops_left = 0;
    wait_idle(CL_ALL);
    wait_quiet();
    if (lines_per_cycle < THROUGHPUT_TARGET) begin
      fail($sformatf("throughput %0.3f lines per cycle, the target is %0.3f", lines_per_cycle,
                     THROUGHPUT_TARGET));
    end
    pass();
  endtask

  // ==========================================================================
  // Directed cases of the protocol model
  // ==========================================================================

  // Static methods, compiled once as the test steps are

  class fence_steps;

    static task wait_fenced(int cluster, int limit = 5000);
      longint start;
      start = cycle;
      while (cl[cluster].fences == 0) begin
        cycles(1);
        if (cycle - start > limit) fail($sformatf("cluster %0d not fenced", cluster));
      end
    endtask

    static task wait_walk_done();
      logic [31:0] status;
      do begin
        cycles(16);
        reg_read(REG_STATUS, status);
      end while (status[STATUS_WALK_BUSY]);
    endtask

  endclass

  task automatic wait_fenced(int cluster, int limit = 5000);
    fence_steps::wait_fenced(cluster, limit);
  endtask

  task automatic wait_walk_done();
    fence_steps::wait_walk_done();
  endtask

  // The last sharer of a poisoned line evicts it; the poison stays. The last
  // cluster is the one fenced in each case below.
  task automatic test_case_poison_last_sharer();
    line_key_t line;
    int        ticket;
    int        fenced;
    need_clusters(4);
    fenced = last_cluster();
    make_pool(1, 4);
    line = pool[0];
    reg_write(REG_TIMEOUT, 32'd256);
    join_clusters(CL_ALL);
    do_request(fenced, REQ_READ_UNIQUE, line, END_DATA, GRANT_UC, 1'b1);
    do_request(1, REQ_READ_SHARED, line, END_DATA, GRANT_SC);
    cl[fenced].silent = 1'b1;
    ticket = cl[2].read_shared(line);
    wait_done(2, ticket);
    expect_result(2, ticket, END_ERROR, GRANT_I, ERR_POISON);
    wait_fenced(fenced);
    wait_walk_done();
    do_request(1, REQ_EVICT, line, END_COMP);
    ticket = cl[3].read_shared(line);
    wait_done(3, ticket);
    expect_result(3, ticket, END_ERROR, GRANT_I, ERR_POISON);
    do_request(3, REQ_MAKE_INVALID, line, END_COMP);
    do_request(3, REQ_READ_SHARED, line, END_DATA, GRANT_UC);
    wait_quiet();
    pass();
  endtask

  // The requester is fenced between its shared grant and CompAck
  task automatic test_case_fence_shared_requester(bit dirty);
    line_key_t line;
    int        ticket;
    int        fenced;
    need_clusters(3);
    fenced = last_cluster();
    make_pool(1, 4);
    line = pool[0];
    reg_write(REG_TIMEOUT, 32'd256);
    join_clusters(CL_ALL);
    if (dirty) do_request(1, REQ_READ_UNIQUE, line, END_DATA, GRANT_UC, 1'b1);
    else do_request(1, REQ_READ_SHARED, line, END_DATA, GRANT_UC);
    cl[fenced].silent_after_read = 1'b1;
    do_request(fenced, REQ_READ_SHARED, line, END_DATA, GRANT_SC);
    wait_fenced(fenced);
    expect_state(1, line, dirty ? CL_O : CL_S);
    do_request(2, REQ_READ_UNIQUE, line, END_DATA, dirty ? GRANT_UD : GRANT_UC);
    expect_snooped(1, line, dirty ? SNP_UNIQUE : SNP_INVALID);
    expect_state(1, line, CL_I);
    wait_quiet();
    pass();
  endtask

  // An upgrading sharer of an OW line is fenced before its CompAck
  task automatic test_case_upgrade_sharer_fenced();
    line_key_t line;
    int        ticket;
    int        fenced;
    need_clusters(3);
    fenced = last_cluster();
    make_pool(1, 4);
    line = pool[0];
    reg_write(REG_TIMEOUT, 32'd256);
    join_clusters(CL_ALL);
    do_request(1, REQ_READ_UNIQUE, line, END_DATA, GRANT_UC, 1'b1);
    do_request(fenced, REQ_READ_SHARED, line, END_DATA, GRANT_SC);
    cl[fenced].silent_after_read = 1'b1;
    do_request(fenced, REQ_UPGRADE, line, END_DATA, GRANT_UD);
    expect_snooped(1, line, SNP_UNIQUE);
    wait_fenced(fenced);
    ticket = cl[2].read_shared(line);
    wait_done(2, ticket);
    expect_result(2, ticket, END_ERROR, GRANT_I, ERR_POISON);
    wait_quiet();
    pass();
  endtask

  // Back-invalidation of a dirty line whose owner times out
  task automatic test_case_binv_owner_timeout();
    line_key_t owned;
    line_key_t others[$];
    line_key_t new_line;
    int        ticket;
    int        fenced;
    need_clusters(5);
    fenced = last_cluster();
    owned = line_at(93, 0);
    for (int tag = 1; tag < SF_WAYS; tag++) others.push_back(line_at(93, tag));
    new_line = line_at(93, SF_WAYS + 1);
    make_pool(1, 4);
    reg_write(REG_TIMEOUT, 32'd256);
    join_clusters(CL_ALL);

    // The UQ line is the oldest and the other ways hold OW lines, so the
    // UQ line is the victim
    do_request(fenced, REQ_READ_UNIQUE, owned, END_DATA, GRANT_UC, 1'b1);
    cl[1].cache_lines = 2 * SF_WAYS;
    cl[2].cache_lines = 2 * SF_WAYS;
    foreach (others[i]) begin
      do_request(1, REQ_READ_UNIQUE, others[i], END_DATA, GRANT_UC, 1'b1);
      do_request(2, REQ_READ_SHARED, others[i], END_DATA, GRANT_SC);
    end
    cl[fenced].silent = 1'b1;

    ticket = cl[3].read_shared(new_line);
    wait_done(3, ticket);
    if (cl[3].results[ticket].kind != END_DATA && cl[3].results[ticket].err != ERR_SET_FULL) begin
      fail("request behind the back-invalidation neither served nor refused as set full");
    end
    wait_fenced(fenced);
    ticket = cl[4].read_shared(owned);
    wait_done(4, ticket);
    expect_result(4, ticket, END_ERROR, GRANT_I, ERR_POISON);
    wait_quiet();
    pass();
  endtask

  // ==========================================================================
  // Stale presence bits
  // ==========================================================================

  localparam int STALE_CLUSTERS = 6;
  localparam int STALE_SAMPLE   = 256;

  // Counts valid entries, and presence bits whose cluster holds no copy and
  // has no request outstanding for the line
  task automatic count_stale_bits(output int stale_bits, output int valid_entries,
                                 output int held_bits);
    sf_image_take = 1'b1;
    @(negedge clk);
    #1;
    sf_image_take = 1'b0;
    stale_bits    = 0;
    valid_entries = 0;
    held_bits     = 0;
    for (int set = 0; set < SF_SETS; set++) begin
      sf_set_t entries;
      entries = sf_set_t'(sf_image[set][ENTRY_RAM_WIDTH-1:0]);
      for (int way = 0; way < SF_WAYS; way++) begin
        line_key_t line;
        if (entries[way].state == SF_INV) continue;
        valid_entries++;
        line = line_key_t'({entries[way].tag, set_t'(set)});
        for (int c = 0; c < N_CLUSTERS; c++) begin
          if (!entries[way].presence[c]) continue;
          if (cl[c].state_of(line) != CL_I) held_bits++;
          else if (!cl[c].busy.exists(line)) stale_bits++;
        end
      end
    end
  endtask

  // Stress run: six clusters of 64 lines on a pool of 1,024 lines in 256
  // sets drop 30% of their clean lines silently while the scrubber probes
  // once every 16 cycles. The first two walks of the scrubber are left out
  // of the figure.
  task automatic test_stale_bits_stress();
    int     stale_bits;
    int     valid_entries;
    int     held_bits;
    longint stale_sum;
    longint valid_sum;
    longint held_sum;
    longint walk_cycles;
    real    stale_pct;
    need_clusters(STALE_CLUSTERS);
    make_pool(256, 4, 0, SF_SETS / 256);
    for (int c = 0; c < STALE_CLUSTERS; c++) begin
      cl[c].silent_drop_pct = 30;
      cl[c].cache_lines     = 64;
      cl[c].cmo_pct         = 0;
    end
    reg_write(REG_SCRUB_INTERVAL, 32'd16);
    reg_write(REG_CTRL, 32'h1);
    join_clusters(CL_ALL);
    for (int c = 0; c < STALE_CLUSTERS; c++) cl[c].start_random(1000000);

    walk_cycles = 16 * SF_SETS;
    cycles(2 * walk_cycles);
    stale_sum = 0;
    valid_sum = 0;
    held_sum  = 0;
    repeat (2 * walk_cycles / STALE_SAMPLE) begin
      cycles(STALE_SAMPLE);
      count_stale_bits(stale_bits, valid_entries, held_bits);
      stale_sum += stale_bits;
      valid_sum += valid_entries;
      held_sum  += held_bits;
    end
    if (valid_sum == 0) fail("no valid snoop filter entry sampled");
    stale_pct = 100.0 * real'(stale_sum) / real'(valid_sum);
    $display("STALE_PCT %0.2f", stale_pct);
    $display("STALE stale_bits %0d held_bits %0d valid_entries %0d samples %0d", stale_sum,
             held_sum, valid_sum, 2 * walk_cycles / STALE_SAMPLE);

    for (int c = 0; c < N_CLUSTERS; c++) cl[c].ops_left = 0;
    wait_idle(CL_ALL);
    reg_write(REG_CTRL, 32'h0);
    wait_quiet();
    if (stale_pct >= STALE_TARGET) begin
      fail($sformatf("stale presence bits %0.2f%% of valid entries, the target is under %0.1f%%",
                     stale_pct, STALE_TARGET));
    end
    pass();
  endtask

  // ==========================================================================
  // Review cases
  // ==========================================================================

  // Fills every way of a set but the first tag's with OW lines
  task automatic fill_owned(int set, int owner, int sharer);
    for (int tag = 1; tag < SF_WAYS; tag++) begin
      do_request(owner, REQ_READ_UNIQUE, line_at(set, tag), END_DATA, GRANT_UC, 1'b1);
      do_request(sharer, REQ_READ_SHARED, line_at(set, tag), END_DATA, GRANT_SC);
    end
  endtask

  function automatic bit query_waiting(int cluster, line_key_t line);
    foreach (cl[cluster].snoops[i]) begin
      if (cl[cluster].snoops[i].flit.op == SNP_QUERY &&
          line_of(cl[cluster].snoops[i].flit.addr) == line) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // A woken read waits to replay while its line is chosen as a victim. A
  // slow scrub query holds the set, so the read of A and the read of B are
  // both woken when it ends. The read of A must get the value X last wrote.
  task automatic test_case_replay_victim();
    int owner;
    int reader;
    int other;
    int victims;
    owner  = role(1);
    reader = 0;
    other  = role(2);
    victims = 0;
    reg_write(REG_SCRUB_INTERVAL, 32'd1);
    join_clusters(CL_ALL);
    for (int attempt = 0; attempt < 8; attempt++) begin
      line_key_t line_a;
      line_key_t line_b;
      int        set;
      int        first;
      int        second;
      longint    start;
      set    = 120 + attempt * 7;
      line_a = line_at(set, 0);
      line_b = line_at(set, SF_WAYS);

      // A is the only UQ way, so it is the preferred victim
      fill_owned(set, owner, reader);
      do_request(owner, REQ_READ_UNIQUE, line_a, END_DATA, GRANT_UC, 1'b1);
      cl[owner].snoop_delay_min = 40 + 10 * attempt;
      cl[owner].snoop_delay_max = 40 + 10 * attempt;
      reg_write(REG_CTRL, 32'h1);
      start = cycle;
      while (!query_waiting(owner, line_a)) begin
        cycles(1);
        if (cycle - start > 40 * SF_SETS) fail("no scrub query of the line");
      end

      first = cl[reader].read_shared(line_a);
      cycles(attempt % 3);
      second = cl[other].read_shared(line_b);
      reg_write(REG_CTRL, 32'h0);
      wait_done(reader, first);
      wait_done(other, second);
      expect_result(other, second, END_DATA, GRANT_UC);
      if (cl[reader].results[first].kind != END_DATA ||
          cl[reader].results[first].grant == GRANT_UD) begin
        fail($sformatf("read of the woken line ended %s grant %s",
                       cl[reader].results[first].kind.name(),
                       cl[reader].results[first].grant.name()));
      end
      if (cl[reader].results[first].grant == GRANT_UC) victims++;
      cl[owner].snoop_delay_min = 0;
      cl[owner].snoop_delay_max = 2;
      wait_idle(CL_ALL);
    end
    $display("CASE replay_victim attempts 8 served_after_back_invalidation %0d", victims);
    wait_quiet();
    pass();
  endtask

  // Second op on an empty set two cycles after the first
  task automatic test_case_sfpipe_bypass_gap();
    int first_cluster;
    int second_cluster;
    first_cluster  = 0;
    second_cluster = role(1);
    join_clusters(CL_ALL);
    for (int pass_number = 0; pass_number < 2; pass_number++) begin
      if (pass_number == 1) begin
        reg_write(REG_SCRUB_INTERVAL, 32'd1);
        reg_write(REG_CTRL, 32'h1);
      end
      for (int gap = 0; gap < 6; gap++) begin
        line_key_t line_a;
        line_key_t line_b;
        int        first;
        int        second;
        line_a = line_at(200 + 8 * gap + 64 * pass_number, 0);
        line_b = line_at(200 + 8 * gap + 64 * pass_number, 1);
        first  = cl[first_cluster].read_shared(line_a);
        cycles(gap);
        second = cl[second_cluster].read_shared(line_b);
        wait_done(first_cluster, first);
        wait_done(second_cluster, second);
        expect_result(first_cluster, first, END_DATA, GRANT_UC);
        expect_result(second_cluster, second, END_DATA, GRANT_UC);

        // Both entries are still there
        do_request(second_cluster, REQ_READ_SHARED, line_a, END_DATA, GRANT_SC);
        expect_snooped(first_cluster, line_a, SNP_SHARED);
        do_request(first_cluster, REQ_READ_SHARED, line_b, END_DATA, GRANT_SC);
        expect_snooped(second_cluster, line_b, SNP_SHARED);
      end
    end
    reg_write(REG_CTRL, 32'h0);
    wait_quiet();
    pass();
  endtask

  // A read of A admitted while the back-invalidation of A is being created
  task automatic test_case_sfpipe_claim_window();
    int requester;
    int sharer;
    int other;
    int verifier;
    requester = 0;
    sharer    = role(1);
    other     = role(2);
    verifier  = role(3) == requester ? sharer : role(3);
    join_clusters(CL_ALL);
    for (int c = 0; c < N_CLUSTERS; c++) cl[c].cache_lines = 16 * SF_WAYS;
    for (int gap = -2; gap < 5; gap++) begin
      line_key_t line_a;
      line_key_t line_b;
      int        set;
      int        read_a;
      int        read_b;
      set    = 300 + 8 * (gap + 2);
      line_a = line_at(set, 0);
      line_b = line_at(set, SF_WAYS);

      // A in SC with one sharer, the other ways OW
      fill_owned(set, sharer, requester);
      do_request(sharer, REQ_READ_SHARED, line_a, END_DATA, GRANT_UC);
      do_request(requester, REQ_READ_SHARED, line_a, END_DATA, GRANT_SC);
      do_request(requester, REQ_EVICT, line_a, END_COMP);

      if (gap < 0) begin
        read_a = cl[requester].read_shared(line_a);
        cycles(-gap);
        read_b = cl[other].read_shared(line_b);
      end else begin
        read_b = cl[other].read_shared(line_b);
        cycles(gap);
        read_a = cl[requester].read_shared(line_a);
      end
      wait_done(requester, read_a);
      wait_done(other, read_b);
      if (cl[requester].results[read_a].kind != END_DATA) fail("read of A not served");
      if (cl[other].results[read_b].kind != END_DATA) fail("read of B not served");

      // A later writer of A must find every copy
      do_request(verifier, REQ_READ_UNIQUE, line_a, END_DATA, GRANT_UC);
      if (cl[requester].state_of(line_a) != CL_I) fail("requester kept A past a ReadUnique");
      wait_idle(CL_ALL);
    end
    wait_quiet();
    pass();
  endtask

  // A read of B admitted while the read of A takes the only usable way
  task automatic test_case_sfpipe_pinned_window();
    int        fenced;
    int        first_cluster;
    int        second_cluster;
    int        ticket;
    line_key_t probe;
    need_clusters(3);
    fenced         = last_cluster();
    first_cluster  = 0;
    second_cluster = 1;
    reg_write(REG_TIMEOUT, 32'd256);
    join_clusters(CL_ALL);

    // Every way but one of each set is poisoned by a fenced owner
    cl[fenced].cache_lines = 16 * SF_WAYS;
    for (int attempt = 0; attempt < 6; attempt++) begin
      for (int tag = 1; tag < SF_WAYS; tag++) begin
        do_request(fenced, REQ_READ_UNIQUE, line_at(500 + 8 * attempt, tag), END_DATA, GRANT_UC,
                   1'b1);
      end
    end
    cl[fenced].silent = 1'b1;
    probe  = line_at(500, 1);
    ticket = cl[first_cluster].read_shared(probe);
    wait_done(first_cluster, ticket);
    expect_result(first_cluster, ticket, END_ERROR, GRANT_I, ERR_POISON);
    wait_fenced(fenced);
    wait_walk_done();

    reg_write(REG_SCRUB_INTERVAL, 32'd1);
    reg_write(REG_CTRL, 32'h1);
    for (int attempt = 0; attempt < 6; attempt++) begin
      line_key_t line_a;
      line_key_t line_b;
      int        read_a;
      int        read_b;
      line_a = line_at(500 + 8 * attempt, 0);
      line_b = line_at(500 + 8 * attempt, SF_WAYS);
      read_a = cl[first_cluster].read_shared(line_a);
      cycles(attempt);
      read_b = cl[second_cluster].read_shared(line_b);
      wait_done(first_cluster, read_a);
      wait_done(second_cluster, read_b);
      expect_result(first_cluster, read_a, END_DATA, GRANT_UC);
      expect_result(second_cluster, read_b, END_DATA, GRANT_UC);

      // Only one of A and B holds the way, and its holder is still snooped
      if (cl[first_cluster].state_of(line_a) != CL_I) begin
        do_request(second_cluster, REQ_READ_UNIQUE, line_a, END_DATA, GRANT_UC);
        if (cl[first_cluster].state_of(line_a) != CL_I) fail("A kept past a ReadUnique");
      end
      wait_idle(CL_ALL & ~(1 << fenced));
    end
    reg_write(REG_CTRL, 32'h0);
    wait_quiet();
    pass();
  endtask

  `include "cghn_tests_hang.svh"
  `include "cghn_tests_faults.svh"
  `include "cghn_tests_stale.svh"
  `include "cghn_tests_contain.svh"
  `include "cghn_tests_verc.svh"
  `include "cghn_tests_known.svh"
  `include "cghn_tests_pres.svh"
  `include "cghn_tests_rev.svh"
  `include "cghn_tests_spec.svh"
  `include "cghn_tests_scrub.svh"
  `include "cghn_tests_snoopw.svh"
  `include "cghn_tests_leave.svh"
  `include "cghn_tests_fencewin.svh"
  `include "cghn_tests_rejoin.svh"
  `include "cghn_tests_rules.svh"
  `include "cghn_tests_synd.svh"
  `include "cghn_tests_undecided.svh"
  `include "cghn_tests_logfields.svh"
  `include "cghn_tests_logprobe.svh"
  `include "cghn_tests_logreview.svh"
  `include "cghn_tests_tick.svh"
  `include "cghn_tests_edge.svh"
  `include "cghn_tests_tickprobe.svh"

  // ==========================================================================
  // Dispatch
  // ==========================================================================

  task automatic run_test(string name);
    case (name)
      "smoke_read_miss":     test_smoke_read_miss();
      "write_back":          test_write_back();
      "miss_latency":        test_miss_latency();
      "ingress_errors":      test_ingress_errors();
      "dup_id_full_load":    test_dup_id_full_load();
      "axi_backpressure":    test_axi_backpressure();
      "credit_backpressure": test_credit_backpressure();
      "join_leave":          test_join_leave();
      "leave_queued_write_back": test_leave_queued_write_back();
      "leave_register_write_back": test_leave_queued_write_back(1'b0);
      "reset_mid_traffic":   test_reset_mid_traffic();
      "random_mix":          test_random_mix();
      "silent_cluster":      test_silent_cluster();
      "registers":           test_registers();
      "scrub_crossing":      test_scrub_crossing();
      "sf_victim":           test_sf_victim();
      "scrub_stale":         test_scrub_stale();
      "fence_dirty_lines":   test_fence_dirty_lines();
      "throughput":          test_throughput();
      "case_poison_last_sharer":       test_case_poison_last_sharer();
      "case_poison_full_set":          test_case_poison_full_set();
      "case_fence_shared_clean":       test_case_fence_shared_requester(1'b0);
      "case_fence_shared_dirty":       test_case_fence_shared_requester(1'b1);
      "case_upgrade_sharer_fenced":    test_case_upgrade_sharer_fenced();
      "case_binv_owner_timeout":       test_case_binv_owner_timeout();
      "case_replay_victim":            test_case_replay_victim();
      "case_sfpipe_bypass_gap":        test_case_sfpipe_bypass_gap();
      "case_sfpipe_claim_window":      test_case_sfpipe_claim_window();
      "case_sfpipe_pinned_window":     test_case_sfpipe_pinned_window();
      "stale_bits_stress":             test_stale_bits_stress();
      "stale_bits":                    test_stale_bits();
      "case_hang_inherited_way":       test_case_hang_inherited_way();
      "case_hang_admit_wake":          test_case_hang_admit_wake();
      "hang_one_set_owned":            test_hang_one_set_owned();
      "fault_recoverable",
      "fault_fatal",
      "fault_dup_full_load",
      "fault_mix":                     test_faults(name);
      "log_refusals":                  test_log_refusals();
      "case_fence_owner_update":       test_case_fence_owner_update();
      "case_fence_victim_owner":       test_case_fence_victim_owner();
      "stale_bits_short":              test_stale_bits_short();
      "memory_errors":                 test_memory_errors();
      "memory_error_line":             test_memory_error_line();
      "dat_all_clusters":              test_dat_all_clusters();
      "owner_invalid_wb":              test_owner_invalid_wb();
      "snoop_wait":                    test_snoop_wait();
      "lost_table_full":               test_lost_table_full();
      "lost_readout":                  test_lost_readout();
      "case_sfpipe_move_claim":        test_case_sfpipe_move_claim();
      "rule_owner_clean_data":         test_rule_owner_clean_data();
      "rule_memory_error_cluster":     test_rule_memory_error_cluster();
      "rule_fenced_unique_grant":      test_rule_fenced_unique_grant();
      "rule_fence_stops_flits":        test_rule_fence_stops_flits();
      "owner_clean_wb":                test_owner_clean_wb();
      "memory_error_cluster":          test_memory_error_cluster();
      "fence_before_ack":              test_fence_before_ack();
      "fence_after_ack":               test_fence_after_ack();
      "fence_flits_rejoin":            test_fence_flits_rejoin();
      "snoop_wait_ports":              test_snoop_wait_ports();
      "leave_snoop_pending":           test_leave_snoop_pending();
      "leave_query_pending":           test_leave_query_pending();
      "leave_snoop_data":              test_leave_snoop_data();
      "fence_two_at_once":             test_fence_two_at_once();
      "dat_credit_release":            test_dat_credit_release();
      "dat_held_fence":                test_dat_held_fence();
      "snoop_withhold_traffic":        test_snoop_withhold_traffic();
      "case_spec_undelivered_grant":   test_case_spec_undelivered_grant();
      "case_spec_snoop_data_wait":     test_case_spec_snoop_data_wait();
      "case_spec_nonowner_dirty":      test_case_spec_nonowner_dirty();
      "case_spec_error_queue":         test_case_spec_error_queue();
      "case_spec_fence_walk":          test_case_spec_fence_walk();
      "case_scrub_crossing":           test_case_scrub_crossing();
      "fence_ack_window_unique":       test_fence_ack_window(WINDOW_READ_UNIQUE);
      "fence_ack_window_shared":       test_fence_ack_window(WINDOW_SHARED_OWNED);
      "fence_ack_window_shared_uc":    test_fence_ack_window(WINDOW_SHARED_ALONE);
      "fence_collected_write_error":   test_fence_collected_write_error();
      "leave_walk_read_unique":        test_leave_walk(WALK_READ_UNIQUE);
      "leave_walk_upgrade":            test_leave_walk(WALK_UPGRADE);
      "leave_walk_write_back":         test_leave_walk(WALK_WRITE_BACK);
      "leave_walk_make_invalid":       test_leave_walk(WALK_MAKE_INVALID);
      "leave_walk_clean_shared":       test_leave_walk(WALK_CLEAN_SHARED);
      "leave_walk_clean_invalid":      test_leave_walk(WALK_CLEAN_INVALID);
      "leave_walk_victim":             test_leave_walk(WALK_BACK_INVALIDATION);
      "leave_walk_scrub_move":         test_leave_walk_scrub_move();
      "leave_race_read_unique":        test_leave_race(WALK_READ_UNIQUE);
      "leave_race_upgrade":            test_leave_race(WALK_UPGRADE);
      "leave_race_write_back":         test_leave_race(WALK_WRITE_BACK);
      "leave_race_make_invalid":       test_leave_race(WALK_MAKE_INVALID);
      "leave_race_clean_shared":       test_leave_race(WALK_CLEAN_SHARED);
      "leave_race_clean_invalid":      test_leave_race(WALK_CLEAN_INVALID);
      "leave_race_victim":             test_leave_race(WALK_BACK_INVALIDATION);
      "leave_error_queue":             test_leave_error_queue();
      "leave_error_queue_fence":       test_leave_error_queue_fence();
      "leave_read_unique_dirty",
      "fence_readshared_owner_o",
      "fence_sharer_write_back":       test_rules(name);
      "undecided_make_invalid":        test_undecided_queued(REQ_MAKE_INVALID);
      "undecided_read_unique":         test_undecided_queued(REQ_READ_UNIQUE);
      "undecided_clean_invalid":       test_undecided_queued(REQ_CLEAN_INVALID);
      "undecided_way":                 test_undecided_way();
      "undecided_victim":              test_undecided_victim();
      "log_fence_comp_ack":            test_log_fence_comp_ack();
      "log_fence_snoop":               test_log_fence_snoop();
      "log_fence_snp_credit":          test_log_fence_snp_credit();
      "log_fence_waits":               test_log_fence_waits();
      "log_fence_refused_rsp":         test_log_fence_refused_rsp();
      "log_bad_comp_ack":              test_log_bad_comp_ack();
      "log_probe_parity":              test_log_probe_refusal(FAULT_PARITY);
      "log_probe_offset":              test_log_probe_refusal(FAULT_OFFSET);
      "log_probe_quarter":             test_log_probe_refusal(FAULT_QUARTER);
      "log_probe_no_credit":           test_log_probe_no_credit();
      "log_probe_dup_id":              test_log_probe_dup_id();
      "log_probe_error_order":         test_log_probe_error_order();
      "log_probe_error_then_comp":     test_log_probe_comp(PROBE_ERROR_FIRST);
      "log_probe_comp_then_error":     test_log_probe_comp(PROBE_TRACKER_FIRST);
      "log_probe_error_beside_comp":   test_log_probe_comp(PROBE_TOGETHER);
      "log_probe_illegal":             test_log_probe_illegal();
      "log_probe_write_grant":         test_log_probe_write_grant();
      "log_probe_error_then_dat":      test_log_probe_dat(PROBE_ERROR_FIRST);
      "log_probe_dat_then_error":      test_log_probe_dat(PROBE_TRACKER_FIRST);
      "log_probe_two_errors":          test_log_probe_two_clusters(1'b1);
      "log_probe_error_and_comp":      test_log_probe_two_clusters(1'b0);
      "log_fence_credit_ud":           test_log_fence_credit_ud();
      "log_fence_same_tick":           test_log_fence_same_tick();
      "log_bad_wdat_line":             test_log_bad_wdat_line();
      "scrub_rate_traffic":            test_scrub_rate_traffic(1'b0);
      "scrub_rate_busy":               test_scrub_rate_traffic(1'b1);
      "log_tick_ack_mid":              test_log_tick_ack(TICK_MID, 1'b0);
      "log_tick_ack_late":             test_log_tick_ack(TICK_LATE, 1'b0);
      "log_tick_ack_early":            test_log_tick_ack(TICK_EARLY, 1'b0);
      "log_tick_ack_apart":            test_log_tick_ack(TICK_MID, 1'b1);
      "log_tick_snoop":                test_log_tick_snoop();
      "log_tick_write_data":           test_log_tick_write_data();
      "log_tick_dat_credit":           test_log_tick_dat_credit();
      "log_tick_probe_snoop_ack":      test_log_tick_probe_pair(name, TICKPROBE_SNOOP, TICKPROBE_COMP_ACK);
      "log_tick_probe_snoop_rsp":      test_log_tick_probe_pair(name, TICKPROBE_SNOOP, TICKPROBE_RSP_CREDIT);
      "log_tick_probe_ack_rsp":        test_log_tick_probe_pair(name, TICKPROBE_COMP_ACK, TICKPROBE_RSP_CREDIT);
      "log_tick_probe_wb_snp":         test_log_tick_probe_pair(name, TICKPROBE_WB_DATA, TICKPROBE_SNP_CREDIT);
      "log_tick_probe_snoop_read":     test_log_tick_probe_pair(name, TICKPROBE_SNOOP, TICKPROBE_READ_ACK);
      "log_tick_probe_at_once":        test_log_tick_probe_pair(name, TICKPROBE_SNOOP_NOW, TICKPROBE_READ_ACK);
      "log_tick_probe_data_rsp":       test_log_tick_probe_pair(name, TICKPROBE_SNOOP_DATA, TICKPROBE_RSP_CREDIT);
      "log_tick_probe_snp_ack":        test_log_tick_probe_pair(name, TICKPROBE_SNP_CREDIT, TICKPROBE_COMP_ACK);
      "log_tick_probe_three":          test_log_tick_probe_three();
      "log_tick_probe_two_clusters":   test_log_tick_probe_two_clusters();
      "log_tick_probe_min_timeout":    test_log_tick_probe_min_timeout();
      "log_tick_probe_tick_cycle":     test_log_tick_probe_tick_cycle();
      "ack_before_timeout":            test_edge_before_timeout(1'b0);
      "wdat_before_timeout":           test_edge_before_timeout(1'b1);
      default: begin
        if (name.substr(0, 5) == "table_") test_table(name);
        else fail($sformatf("unknown test %s", name));
      end
    endcase
  endtask
