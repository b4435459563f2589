// ============================================================================
// cghn_tests_contain.svh : error containment, interrupts and parallel data
// ============================================================================

  // ==========================================================================
  // Helpers
  // ==========================================================================

  // Pops every syndrome entry and returns them, word 0 then word 1
  task automatic drain_syndromes(output logic [31:0] words[$]);
    logic [31:0] status;
    logic [31:0] word0;
    logic [31:0] word1;
    words.delete();
    for (int i = 0; i < SYND_FIFO_DEPTH; i++) begin
      reg_read(REG_STATUS, status);
      if (!status[STATUS_SYND_VALID]) break;
      reg_read(REG_SYND0, word0);
      reg_read(REG_SYND1, word1);
      reg_write(REG_SYND_POP, 32'h0);
      $display("SYNDROME source %0d error %0d cluster %0d ident %h line %h", word0[31:28],
               word0[27:24], word0[23:20], word0[19:8], word1);
      words.push_back(word0);
      words.push_back(word1);
    end
  endtask

  // An entry of this source, error and line is among the words. A negative
  // cluster is not compared.
  function automatic void expect_logged(logic [31:0] words[$], synd_src_e source, err_e err,
                                        int cluster, line_key_t line, bit match_line = 1'b1);
    for (int i = 0; i + 1 < words.size(); i += 2) begin
      if (words[i][31:28] == source && words[i][27:24] == err &&
          (cluster < 0 || words[i][23:20] == cluster) &&
          (!match_line || words[i+1] == 32'(line))) begin
        return;
      end
    end
    fail($sformatf("no syndrome of source %0d error %0d cluster %0d line %h", source, err,
                   cluster, line));
  endfunction

  // The interrupt output after the register has had a cycle to follow
  task automatic expect_irq(bit level, string what);
    cycles(2);
    if (hn_soc_irq !== level) fail($sformatf("hn_soc_irq is %b %s", hn_soc_irq, what));
  endtask

  // ==========================================================================
  // Memory errors and the interrupt
  // ==========================================================================

  // A read that meets RRESP SLVERR gets error 9 and leaves the requester out
  // of the entry. A CleanShared behind a write-back whose BRESP is SLVERR
  // gets error 9. Both are logged, and the enabled causes raise the
  // interrupt until software clears them.
  task automatic test_memory_errors();
    line_key_t   read_line;
    line_key_t   write_line;
    int          ticket;
    int          reader;
    int          writer;
    int          cleaner;
    logic [31:0] irq_status;
    logic [31:0] words[$];
    need_clusters(3);
    reader     = 0;
    writer     = 1;
    cleaner    = 2;
    read_line  = line_at(200, 0);
    write_line = line_at(201, 0);
    make_pool(1, 4);
    join_clusters(CL_ALL);
    expect_irq(1'b0, "before any cause");
    reg_write(REG_IRQ_ENABLE, 32'h7);
    expect_irq(1'b0, "with every cause enabled and none set");

    // Read error
    u_mem.rresp_error_pct = 100;
    ticket = cl[reader].read_shared(read_line);
    wait_done(reader, ticket);
    u_mem.rresp_error_pct = 0;
    expect_result(reader, ticket, END_ERROR, GRANT_I, ERR_MEMORY);
    expect_state(reader, read_line, CL_I);
    expect_irq(1'b1, "after a memory read error was logged");
    reg_read(REG_IRQ_STATUS, irq_status);
    if (irq_status != 32'h2) fail($sformatf("IRQ_STATUS %h after a read error", irq_status));
    reg_write(REG_IRQ_STATUS, 32'h2);
    expect_irq(1'b0, "after IRQ_STATUS was cleared");

    // The requester's bit is gone, so a new reader gets the line unique
    do_request(cleaner, REQ_READ_SHARED, read_line, END_DATA, GRANT_UC);
    expect_not_snooped(reader, read_line);

    // Write error seen by maintenance that follows the write-back
    do_request(writer, REQ_READ_UNIQUE, write_line, END_DATA, GRANT_UC, 1'b1);
    u_mem.latency_min     = 150;
    u_mem.latency_max     = 150;
    u_mem.bresp_error_pct = 100;
    ticket = cl[writer].write_back(write_line);
    wait_done(writer, ticket);
    expect_result(writer, ticket, END_GRANT);
    ticket = cl[cleaner].request(REQ_CLEAN_SHARED, write_line);
    wait_done(cleaner, ticket);
    expect_result(cleaner, ticket, END_ERROR, GRANT_I, ERR_MEMORY);
    wait_quiet();
    u_mem.bresp_error_pct = 0;
    u_mem.latency_min     = 2;
    u_mem.latency_max     = 20;
    expect_irq(1'b1, "after a memory write error");
    reg_read(REG_IRQ_STATUS, irq_status);
    if (!irq_status[2]) fail($sformatf("IRQ_STATUS %h after a write error", irq_status));

    drain_syndromes(words);
    expect_logged(words, SYN_MEM_READ, ERR_MEMORY, reader, read_line, 1'b0);
    expect_logged(words, SYN_MEM_WRITE, ERR_MEMORY, -1, write_line);
    reg_write(REG_IRQ_STATUS, 32'h7);
    expect_irq(1'b0, "after every cause was cleared");
    reg_read(REG_IRQ_STATUS, irq_status);
    if (irq_status != 32'h0) fail($sformatf("IRQ_STATUS %h after the clear", irq_status));

    // The line reads from memory again once maintenance has cleared it
    do_request(cleaner, REQ_MAKE_INVALID, write_line, END_COMP);
    do_request(reader, REQ_READ_SHARED, write_line, END_DATA, GRANT_UC);
    wait_quiet();
    pass();
  endtask

  // Word 1 of a memory read error entry holds the line number
  task automatic test_memory_error_line();
    line_key_t   read_line;
    int          ticket;
    logic [31:0] words[$];
    read_line = line_at(202, 0);
    join_clusters(CL_ALL);
    u_mem.rresp_error_pct = 100;
    ticket = cl[0].read_shared(read_line);
    wait_done(0, ticket);
    u_mem.rresp_error_pct = 0;
    expect_result(0, ticket, END_ERROR, GRANT_I, ERR_MEMORY);
    drain_syndromes(words);
    expect_logged(words, SYN_MEM_READ, ERR_MEMORY, 0, read_line);
    wait_quiet();
    pass();
  endtask

  // ==========================================================================
  // Parallel read data
  // ==========================================================================

  int dat_parallel_max = 0;

  always @(posedge clk) begin
    if ($countones(hn_cl_dat_valid) > dat_parallel_max) begin
      dat_parallel_max = $countones(hn_cl_dat_valid);
    end
  end

  // Every cluster owns a line dirty, and in one cycle each cluster reads
  // its neighbour's line, so snoop data comes in on every WDAT channel at
  // once and leaves on as many DAT channels. Each round uses new lines.
  task automatic test_dat_all_clusters();
    int        tickets[N_CLUSTERS];
    line_key_t lines  [N_CLUSTERS];
    need_clusters(3);
    make_pool(1, 4);
    for (int c = 0; c < N_CLUSTERS; c++) begin
      cl[c].snoop_delay_min = 0;
      cl[c].snoop_delay_max = 0;
      cl[c].cache_lines     = 64;
    end
    join_clusters(CL_ALL);
    for (int round = 0; round < 8; round++) begin
      for (int c = 0; c < N_CLUSTERS; c++) begin
        lines[c] = line_at(300 + round * N_CLUSTERS + c, 0);
        do_request(c, REQ_READ_UNIQUE, lines[c], END_DATA, GRANT_UC, 1'b1);
      end
      cycles(round % 4);
      for (int c = 0; c < N_CLUSTERS; c++) begin
        tickets[c] = cl[(c+1)%N_CLUSTERS].read_shared(lines[c]);
      end
      for (int c = 0; c < N_CLUSTERS; c++) begin
        wait_done((c + 1) % N_CLUSTERS, tickets[c]);
        expect_result((c + 1) % N_CLUSTERS, tickets[c], END_DATA, GRANT_SC);
        expect_state(c, lines[c], CL_O);
      end
    end

    // Reads from memory for every cluster in one cycle
    for (int round = 0; round < 8; round++) begin
      for (int c = 0; c < N_CLUSTERS; c++) begin
        lines[c]   = line_at(600 + round * N_CLUSTERS + c, 0);
        tickets[c] = cl[c].read_shared(lines[c]);
      end
      for (int c = 0; c < N_CLUSTERS; c++) begin
        wait_done(c, tickets[c]);
        expect_result(c, tickets[c], END_DATA, GRANT_UC);
      end
    end
    $display("DAT parallel cycles with more than two clusters %0d, most clusters in one cycle %0d",
             cover_prop_count[CP_DAT_ALL_CLUSTERS], dat_parallel_max);
    wait_quiet();
    pass();
  endtask

  // ==========================================================================
  // Invalid write-back data from the owner
  // ==========================================================================

  // The owner of an OW line sends its write-back data marked invalid. The
  // data is dropped and logged, and the line is poisoned until MakeInvalid.
  // The same data from the owner of a UQ line is only dropped.
  task automatic test_owner_invalid_wb();
    line_key_t   line;
    line_key_t   uq_line;
    int          owner;
    int          sharer;
    int          other;
    int          ticket;
    int          writes;
    int          state;
    logic [31:0] words[$];
    logic [31:0] irq_status;
    owner   = role(0);
    sharer  = role(1);
    other   = role(2);
    line    = line_at(210, 0);
    uq_line = line_at(211, 0);
    make_pool(1, 4);
    join_clusters(CL_ALL);

    // OW of the owner, with one sharer
    do_request(owner, REQ_READ_UNIQUE, line, END_DATA, GRANT_UC, 1'b1);
    do_request(sharer, REQ_READ_SHARED, line, END_DATA, GRANT_SC);
    expect_state(owner, line, CL_O);
    expect_snooped(owner, line, SNP_SHARED);

    // Write-back with its data marked invalid
    writes = u_mem.write_count;
    cl[owner].wb_data_invalid = 1'b1;
    ticket = cl[owner].write_back(line);
    wait_done(owner, ticket);
    expect_result(owner, ticket, END_GRANT);
    rm.poison_dirty[line] = 1'b1;
    wait_quiet();
    cl[owner].wb_data_invalid = 1'b0;
    if (u_mem.write_count != writes) fail("memory written from invalid write-back data");
    if (rm.mem_read(line) !== initial_data(line)) fail("memory changed by invalid write-back data");
    drain_syndromes(words);
    expect_logged(words, SYN_BAD_WDAT, ERR_POISON, owner, line, 1'b0);
    if (!no_source(words, SYN_FENCE)) fail("owner fenced for invalid write-back data");
    reg_read(REG_IRQ_STATUS, irq_status);
    if (irq_status[0]) fail("fence interrupt status set for invalid write-back data");
    read_coh_state(owner, state);
    if (state != COH_FIELD_JOINED || cl[owner].fences != 0) fail("owner left coherency");

    // The line is poisoned, and the sharer keeps its copy
    ticket = cl[other].read_shared(line);
    wait_done(other, ticket);
    expect_result(other, ticket, END_ERROR, GRANT_I, ERR_POISON);
    drain_syndromes(words);
    expect_logged(words, SYN_POISON, ERR_POISON, other, line);
    if (other != sharer) expect_state(sharer, line, CL_S);

    // MakeInvalid clears the poison and removes the sharer's copy
    do_request(other, REQ_MAKE_INVALID, line, END_COMP);
    expect_state(sharer, line, CL_I);
    do_request(other, REQ_READ_SHARED, line, END_DATA, GRANT_UC);

    // From the owner of a UQ line the data is dropped and nothing is logged
    do_request(owner, REQ_READ_UNIQUE, uq_line, END_DATA, GRANT_UC, 1'b1);
    writes = u_mem.write_count;
    cl[owner].wb_data_invalid = 1'b1;
    ticket = cl[owner].write_back(uq_line);
    wait_done(owner, ticket);
    expect_result(owner, ticket, END_GRANT);
    wait_quiet();
    cl[owner].wb_data_invalid = 1'b0;
    if (u_mem.write_count != writes) fail("memory written from invalid write-back data");
    drain_syndromes(words);
    if (words.size() != 0) fail("invalid write-back data of a UQ owner was logged");
    do_request(sharer, REQ_READ_SHARED, uq_line, END_DATA, GRANT_UC);
    wait_quiet();
    pass();
  endtask

  // ==========================================================================
  // Snoop wait of healthy clusters
  // ==========================================================================

  // A snoop to cluster H starts when the snoop engine takes its request and
  // ends with the SNP flit of that snoop ID to H. Its wait may not exceed
  // SNOOP_WAIT_BASE plus the SNP flits to H and the cycles in which the home
  // holds no SNP credit of H, both counted strictly inside the wait.
  localparam int SNOOP_WAIT_BASE = 4;

  typedef struct {
    trk_t   trk_idx;
    way_t   way;
    bit     query;
    longint start;
    int     flits;
    int     no_credit;
  } snoop_wait_t;

  bit          snoop_wait_on = 1'b0;
  cl_vec_t     snoop_wait_healthy;
  snoop_wait_t snoop_waits      [N_CLUSTERS][$];
  longint      snp_credits_in   [N_CLUSTERS];
  longint      snp_flits_out    [N_CLUSTERS];
  cl_vec_t     snoop_ack_before;
  longint      snoop_wait_count = 0;
  int          snoop_wait_max   = 0;
  int          snoop_wait_slack = 1 << 30;
  int          snoop_wait_late  = 0;

  function automatic void snoop_wait_start(snp_req_t request);
    for (int h = 0; h < N_CLUSTERS; h++) begin
      if (snoop_wait_healthy[h] && request.targets[h]) begin
        snoop_waits[h].push_back('{trk_idx: request.trk_idx, way: request.way,
                                   query: request.op == SNP_QUERY, start: cycle, flits: 0,
                                   no_credit: 0});
      end
    end
  endfunction

  function automatic void snoop_wait_step();
    for (int h = 0; h < N_CLUSTERS; h++) begin
      bit        sent;
      bit        no_credit;
      snp_flit_t flit;

      // The home's count of SNP credits restarts whenever the cluster joins
      if (hn_cl_coh_ack[h] !== 1'b1 || !snoop_ack_before[h]) begin
        snp_credits_in[h] = 0;
        snp_flits_out[h]  = 0;
      end
      sent = hn_cl_snp_valid[h] === 1'b1;
      flit = hn_cl_snp_flit[h];
      if (sent) snp_flits_out[h]++;
      no_credit = snp_credits_in[h] - snp_flits_out[h] <= 0;

      // The snoop that ends here
      if (sent) begin
        for (int i = 0; i < snoop_waits[h].size(); i++) begin
          if (snoop_waits[h][i].trk_idx == flit.trk_idx &&
              snoop_waits[h][i].query == (flit.op == SNP_QUERY) &&
              (!snoop_waits[h][i].query || snoop_waits[h][i].way == flit.way)) begin
            int wait_cycles;
            int slack;
            wait_cycles = int'(cycle - snoop_waits[h][i].start);
            slack = SNOOP_WAIT_BASE + snoop_waits[h][i].flits + snoop_waits[h][i].no_credit -
                wait_cycles;
            snoop_wait_count++;
            if (wait_cycles > snoop_wait_max) snoop_wait_max = wait_cycles;
            if (slack < snoop_wait_slack) snoop_wait_slack = slack;
            if (slack < 0) begin
              snoop_wait_late++;
              $display("[%0d] SNOOP_WAIT cluster %0d trk %0d waited %0d, flits %0d no credit %0d",
                       cycle, h, flit.trk_idx, wait_cycles, snoop_waits[h][i].flits,
                       snoop_waits[h][i].no_credit);
            end
            snoop_waits[h].delete(i);
            break;
          end
        end
      end

      // Terms of the snoops still waiting
      for (int i = 0; i < snoop_waits[h].size(); i++) begin
        if (snoop_waits[h][i].start < cycle) begin
          snoop_waits[h][i].flits     += int'(sent);
          snoop_waits[h][i].no_credit += int'(no_credit);
        end
      end
      if (cl_hn_snp_credit[h] === 1'b1) snp_credits_in[h]++;
    end
    snoop_ack_before = hn_cl_coh_ack;

    // Snoops that the engine takes in this cycle
    if (u_dut.u_snoop.trk_snp_req_valid === 1'b1 &&
        u_dut.u_snoop.snp_trk_req_ready === 1'b1) begin
      snoop_wait_start(u_dut.u_snoop.trk_snp_req);
    end
    if (u_dut.u_snoop.scr_snp_req_valid === 1'b1 &&
        u_dut.u_snoop.snp_scr_req_ready === 1'b1) begin
      snoop_wait_start(u_dut.u_snoop.scr_snp_req);
    end
  endfunction

  always @(posedge clk) begin
    if (snoop_wait_on) snoop_wait_step();
  end

  // The last cluster keeps its SNP credits back for stretches shorter than
  // the timeout while every cluster runs random traffic on one pool with the
  // scrubber on. The waits of snoops to the other clusters are checked.
  task automatic test_snoop_wait();
    int withholder;
    int stretches;
    int pending;
    withholder = last_cluster();
    make_pool(8, 8);
    reg_write(REG_SCRUB_INTERVAL, 32'd16);
    reg_write(REG_CTRL, 32'h1);
    join_clusters(CL_ALL);
    snoop_wait_healthy = cl_vec_t'(all_but(withholder));
    snoop_ack_before   = hn_cl_coh_ack;
    foreach (snp_credits_in[h]) begin
      snp_credits_in[h] = 0;
      snp_flits_out[h]  = 0;
    end
    snoop_wait_on = 1'b1;
    random_setup(1500);

    // Stretches of 100 to 400 cycles, well below the 1,024-cycle timeout
    stretches = 0;
    while (!cl[withholder].idle()) begin
      cl[withholder].snp_credits_held = 1'b1;
      cycles($urandom_range(400, 100));
      cl[withholder].snp_credits_held = 1'b0;
      cycles($urandom_range(200, 50));
      stretches++;
    end
    wait_idle(CL_ALL);
    reg_write(REG_CTRL, 32'h0);
    wait_quiet();
    snoop_wait_on = 1'b0;
    pending = 0;
    foreach (snoop_waits[h]) pending += snoop_waits[h].size();
    $display("SNOOP_WAIT max %0d cycles over %0d snoops, worst slack %0d", snoop_wait_max,
             snoop_wait_count, snoop_wait_slack);
    $display("SNOOP_WAIT stretches %0d snoops never sent %0d", stretches, pending);
    if (cl[withholder].fences != 0) fail("the cluster that kept its SNP credits back was fenced");
    if (snoop_wait_count == 0) fail("no snoop to a healthy cluster was measured");
    if (snoop_wait_late != 0) begin
      fail($sformatf("%0d snoops to healthy clusters waited past the bound", snoop_wait_late));
    end
    pass();
  endtask
