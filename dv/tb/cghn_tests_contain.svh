// ============================================================================
// cghn_tests_contain.svh : error containment, interrupts and parallel data
// ============================================================================

  // ==========================================================================
  // Helpers
  // ==========================================================================

  // Static methods, compiled once as the test steps are

  class syndrome_steps;

    // Pops every syndrome entry and returns them, word 0 then word 1
    static task drain_syndromes(output logic [31:0] words[$]);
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
    static function void expect_logged(logic [31:0] words[$], synd_src_e source, err_e err,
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

  endclass

  task automatic drain_syndromes(output logic [31:0] words[$]);
    syndrome_steps::drain_syndromes(words);
  endtask

  function automatic void expect_logged(logic [31:0] words[$], synd_src_e source, err_e err,
                                        int cluster, line_key_t line, bit match_line = 1'b1);
    syndrome_steps::expect_logged(words, source, err, cluster, line, match_line);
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
    rm.withheld_lost(line, 1'b1);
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

  // The wait of a snoop to cluster H starts in the cycle in which the request
  // that causes it is valid on REQ with a credit and ends with the SNP flit
  // of that request's line to H. While the request meets no other work in
  // the home, the wait may not exceed SNOOP_WAIT_BASE plus the SNP flits to
  // H and the cycles in which the home holds no SNP credit of H, both
  // counted strictly inside the wait.
  localparam int SNOOP_WAIT_BASE  = 10;
  localparam int SNOOP_WAIT_QUIET = 16;

  bit        snoop_wait_armed = 1'b0;
  int        snoop_wait_requester;
  int        snoop_wait_target;
  line_key_t snoop_wait_line;
  longint    snoop_wait_start = -1;
  longint    snoop_wait_end   = -1;
  int        snoop_wait_flits;
  int        snoop_wait_no_credit;
  longint    snp_credits_in   [N_CLUSTERS];
  longint    snp_flits_out    [N_CLUSTERS];
  cl_vec_t   snoop_ack_before;

  // SNP credits and flits of every cluster, counted since its join
  always @(posedge clk) begin
    for (int h = 0; h < N_CLUSTERS; h++) begin
      bit sent;
      bit no_credit;
      if (hn_cl_coh_ack[h] !== 1'b1 || !snoop_ack_before[h]) begin
        snp_credits_in[h] = 0;
        snp_flits_out[h]  = 0;
      end
      sent = hn_cl_snp_valid[h] === 1'b1;
      if (sent) snp_flits_out[h]++;
      no_credit = snp_credits_in[h] - snp_flits_out[h] <= 0;

      if (snoop_wait_armed && h == snoop_wait_target && snoop_wait_start >= 0 &&
          snoop_wait_end < 0) begin
        if (sent && line_of(hn_cl_snp_flit[h].addr) == snoop_wait_line) begin
          snoop_wait_end = cycle;
        end else if (cycle > snoop_wait_start) begin
          snoop_wait_flits     += int'(sent);
          snoop_wait_no_credit += int'(no_credit);
        end
      end
      if (cl_hn_snp_credit[h] === 1'b1) snp_credits_in[h]++;
    end
    snoop_ack_before = hn_cl_coh_ack;

    // The request enters
    if (snoop_wait_armed && snoop_wait_start < 0 &&
        cl_hn_req_valid[snoop_wait_requester] === 1'b1 &&
        line_of(cl_hn_req_flit[snoop_wait_requester].addr) == snoop_wait_line) begin
      snoop_wait_start = cycle;
    end
  end

  // Sends one request and measures the wait of its snoop to the target. The
  // home has had no other work for SNOOP_WAIT_QUIET cycles, apart from what
  // waits on other clusters.
  task automatic snoop_wait_measure(int requester, logic [3:0] op, line_key_t line, int target,
                                    int release_after, int release_cluster, output int ticket,
                                    output int slack);
    int wait_cycles;
    cycles(SNOOP_WAIT_QUIET + 4);
    snoop_wait_requester = requester;
    snoop_wait_target    = target;
    snoop_wait_line      = line;
    snoop_wait_start     = -1;
    snoop_wait_end       = -1;
    snoop_wait_flits     = 0;
    snoop_wait_no_credit = 0;
    snoop_wait_armed     = 1'b1;
    ticket = cl[requester].request(op, line);
    if (release_after >= 0) begin
      cycles(release_after);
      cl[release_cluster].snp_credits_held = 1'b0;
    end
    for (int i = 0; i < 4000 && snoop_wait_end < 0; i++) cycles(1);
    snoop_wait_armed = 1'b0;
    if (snoop_wait_start < 0) fail($sformatf("request for line %h never seen on REQ", line));
    if (snoop_wait_end < 0) fail($sformatf("no snoop of line %h reached cluster %0d", line, target));
    wait_cycles = int'(snoop_wait_end - snoop_wait_start);
    slack = SNOOP_WAIT_BASE + snoop_wait_flits + snoop_wait_no_credit - wait_cycles;
    $display("SNOOP_WAIT cluster %0d line %h waited %0d, flits %0d no credit %0d, slack %0d",
             target, line, wait_cycles, snoop_wait_flits, snoop_wait_no_credit, slack);
    if (slack < 0) begin
      fail($sformatf("snoop to cluster %0d waited %0d cycles, bound %0d", target, wait_cycles,
                     SNOOP_WAIT_BASE + snoop_wait_flits + snoop_wait_no_credit));
    end
  endtask

  // Rounds of three kinds, each on new lines with the scrubber off:
  //   plain     the owner H of a line is snooped for a ReadShared;
  //   credit    H has used its only SNP credit and keeps the return back
  //             for a while, so the snoop waits for it (Z above zero);
  //   other     H shares an OW line with owner W, which has no SNP credit
  //             left and keeps its returns back, and a ReadUnique snoops
  //             both. H's snoop may not wait for W.
  task automatic test_snoop_wait();
    int requester;
    int target;
    int other;
    int ticket;
    int slack;
    int worst;
    int rounds;
    requester = 0;
    target    = 1;
    other     = N_CLUSTERS > 2 ? 2 : -1;
    cl[target].snp_credits = 1;
    if (other >= 0) cl[other].snp_credits = 1;
    for (int c = 0; c < N_CLUSTERS; c++) cl[c].cache_lines = 64;
    foreach (snp_credits_in[h]) begin
      snp_credits_in[h] = 0;
      snp_flits_out[h]  = 0;
    end
    snoop_ack_before = '0;
    join_clusters(CL_ALL);
    worst  = 1 << 30;
    rounds = 0;

    for (int round = 0; round < 12; round++) begin
      line_key_t line;
      line_key_t spent;
      int        kind;
      kind  = round % 3;
      line  = line_at(700 + 4 * round, 0);
      spent = line_at(700 + 4 * round, 1);
      if (kind == 2 && other < 0) kind = 0;
      case (kind)
        0: begin
          do_request(target, REQ_READ_UNIQUE, line, END_DATA, GRANT_UC, 1'b1);
          wait_quiet();
          snoop_wait_measure(requester, REQ_READ_SHARED, line, target, -1, 0, ticket, slack);
          wait_done(requester, ticket);
          expect_result(requester, ticket, END_DATA, GRANT_SC);
        end
        1: begin
          do_request(target, REQ_READ_UNIQUE, line, END_DATA, GRANT_UC, 1'b1);
          do_request(target, REQ_READ_UNIQUE, spent, END_DATA, GRANT_UC, 1'b1);
          cl[target].snp_credits_held = 1'b1;
          do_request(requester, REQ_READ_SHARED, spent, END_DATA, GRANT_SC);
          wait_quiet();
          snoop_wait_measure(requester, REQ_READ_SHARED, line, target, 20 + 7 * round, target,
                             ticket, slack);
          wait_done(requester, ticket);
          expect_result(requester, ticket, END_DATA, GRANT_SC);
        end
        default: begin
          do_request(other, REQ_READ_UNIQUE, line, END_DATA, GRANT_UC, 1'b1);
          do_request(target, REQ_READ_SHARED, line, END_DATA, GRANT_SC);
          do_request(other, REQ_READ_UNIQUE, spent, END_DATA, GRANT_UC, 1'b1);
          cl[other].snp_credits_held = 1'b1;
          do_request(requester, REQ_READ_SHARED, spent, END_DATA, GRANT_SC);
          wait_quiet();
          snoop_wait_measure(requester, REQ_READ_UNIQUE, line, target, 30 + 5 * round, other,
                             ticket, slack);
          wait_done(requester, ticket);
          expect_result(requester, ticket, END_DATA, GRANT_UD);
        end
      endcase
      if (slack < worst) worst = slack;
      rounds++;
    end
    wait_quiet();
    $display("SNOOP_WAIT rounds %0d, worst slack %0d", rounds, worst);
    if (cl[target].fences != 0 || (other >= 0 && cl[other].fences != 0)) begin
      fail("a cluster that kept its SNP credits back was fenced");
    end
    pass();
  endtask

  // ==========================================================================
  // Lost-line table
  // ==========================================================================

  localparam logic [11:0] REG_LOST_STATUS = 12'h060;
  localparam logic [11:0] REG_LOST_SELECT = 12'h064;
  localparam logic [11:0] REG_LOST_INFO   = 12'h068;
  localparam logic [11:0] REG_LOST_LINE   = 12'h06c;
  localparam logic [11:0] REG_LOST_CLEAR  = 12'h070;
  localparam int          LOST_ENTRIES    = 16;

  // Compares LOST_STATUS. A negative value is not compared.
  task automatic expect_lost_status(int count, int full, int filter);
    logic [31:0] word;
    reg_read(REG_LOST_STATUS, word);
    if ((count >= 0 && word[5:0] != count) || (full >= 0 && word[8] != full[0]) ||
        (filter >= 0 && word[9] != filter[0]) || word[21:16] != LOST_ENTRIES) begin
      fail($sformatf("LOST_STATUS %h, expected count %0d full %0d filter %0d entries %0d", word,
                     count, full, filter, LOST_ENTRIES));
    end
  endtask

  task automatic read_lost_entry(int index, output bit valid, output int cluster,
                                 output line_key_t line);
    logic [31:0] info;
    logic [31:0] word;
    reg_write(REG_LOST_SELECT, 32'(index));
    reg_read(REG_LOST_INFO, info);
    reg_read(REG_LOST_LINE, word);
    valid   = info[0];
    cluster = int'(info[7:4]);
    line    = line_key_t'(word);
    if (!valid && (info != 32'h0 || word != 32'h0)) begin
      fail($sformatf("lost entry %0d invalid but reads %h %h", index, info, word));
    end
  endtask

  // Software gives the line up, so memory holds its value from now on
  task automatic lost_clear(line_key_t line);
    reg_write(REG_LOST_CLEAR, 32'(line));
    rm.make_invalid_done(line, cycle);
  endtask

  // The fenced cluster owns the lines dirty, goes silent and is fenced when
  // the reader's request for the first line times out.
  task automatic fence_owner_of(line_key_t lines[$], int fenced, int reader);
    int ticket;
    reg_write(REG_TIMEOUT, 32'd256);
    cl[fenced].cache_lines = lines.size() + 8;
    foreach (lines[i]) do_request(fenced, REQ_READ_UNIQUE, lines[i], END_DATA, GRANT_UC, 1'b1);
    cl[fenced].silent = 1'b1;
    ticket = cl[reader].read_shared(lines[0]);
    wait_done(reader, ticket);
    expect_result(reader, ticket, END_ERROR, GRANT_I, ERR_POISON);
    wait_fenced(fenced);
    wait_walk_done();
  endtask

  function automatic bit no_source(logic [31:0] words[$], synd_src_e source);
    for (int i = 0; i < words.size(); i += 2) if (words[i][31:28] == source) return 1'b0;
    return 1'b1;
  endfunction

  // Every way of a set poisoned: a miss in the set moves the lowest poisoned
  // way into the table and is served. The moved line stays poisoned until
  // MakeInvalid or a register clear.
  task automatic test_case_poison_full_set();
    line_key_t   new_line;
    line_key_t   moved;
    line_key_t   lines[$];
    logic [31:0] words[$];
    bit          valid;
    bit          found;
    int          owner;
    int          ticket;
    int          fenced;
    int          reader;
    fenced = last_cluster();
    reader = survivor(0);
    for (int tag = 0; tag < SF_WAYS; tag++) lines.push_back(line_at(91, tag));
    new_line = line_at(91, SF_WAYS + 3);
    join_clusters(CL_ALL);
    fence_owner_of(lines, fenced, reader);
    drain_syndromes(words);
    expect_lost_status(0, 0, 1);

    // The miss takes a way and one poisoned line moves
    do_request(reader, REQ_READ_SHARED, new_line, END_DATA, GRANT_UC);
    expect_lost_status(1, 0, 1);
    read_lost_entry(0, valid, owner, moved);
    found = 1'b0;
    foreach (lines[i]) if (lines[i] == moved) found = 1'b1;
    if (!valid || owner != fenced || !found) begin
      fail($sformatf("lost entry 0 valid %0d cluster %0d line %h, expected a line of set 91 of %0d",
                     valid, owner, moved, fenced));
    end
    read_lost_entry(1, valid, owner, moved);
    if (valid) fail("lost entry 1 valid after one move");
    read_lost_entry(0, valid, owner, moved);
    drain_syndromes(words);
    if (!no_source(words, SYN_SET_FULL)) fail("set-full syndrome for a miss that was served");

    // The moved line answers error 8 and is logged
    ticket = cl[reader].read_shared(moved);
    wait_done(reader, ticket);
    expect_result(reader, ticket, END_ERROR, GRANT_I, ERR_POISON);
    drain_syndromes(words);
    expect_logged(words, SYN_POISON, ERR_POISON, reader, moved);

    // A line still poisoned in the filter clears by MakeInvalid as before
    foreach (lines[i]) begin
      if (lines[i] != moved) begin
        do_request(reader, REQ_MAKE_INVALID, lines[i], END_COMP);
        break;
      end
    end

    // MakeInvalid of the moved line empties the table and the line reads
    // from memory again
    do_request(reader, REQ_MAKE_INVALID, moved, END_COMP);
    expect_lost_status(0, 0, -1);
    do_request(reader, REQ_READ_SHARED, moved, END_DATA, GRANT_UC);
    wait_quiet();
    pass();
  endtask

  // Seventeen sets of lines owned by a fenced cluster. Sixteen misses fill
  // the table, the seventeenth gets error 10, and a register clear makes
  // room again.
  task automatic test_lost_table_full();
    line_key_t   lines[$];
    line_key_t   misses[$];
    line_key_t   lost_line;
    logic [31:0] words[$];
    bit          valid;
    bit          found;
    int          owner;
    int          ticket;
    int          fenced;
    int          reader;
    int          full_set;
    fenced = last_cluster();
    reader = survivor(0);
    for (int s = 0; s <= LOST_ENTRIES; s++) begin
      for (int tag = 0; tag < SF_WAYS; tag++) lines.push_back(line_at(100 + 3 * s, tag));
      misses.push_back(line_at(100 + 3 * s, SF_WAYS + 1));
    end
    full_set = 100 + 3 * LOST_ENTRIES;
    join_clusters(CL_ALL);
    fence_owner_of(lines, fenced, reader);
    drain_syndromes(words);

    // One move a set until the table is full
    for (int s = 0; s < LOST_ENTRIES; s++) begin
      do_request(reader, REQ_READ_SHARED, misses[s], END_DATA, GRANT_UC);
      expect_lost_status(s + 1, s + 1 == LOST_ENTRIES, 1);
    end
    drain_syndromes(words);
    if (!no_source(words, SYN_SET_FULL)) fail("set-full syndrome while the table had room");

    // Full table: error 10, logged with the set, and nothing changes
    ticket = cl[reader].read_shared(misses[LOST_ENTRIES]);
    wait_done(reader, ticket);
    expect_result(reader, ticket, END_ERROR, GRANT_I, ERR_SET_FULL);
    expect_lost_status(LOST_ENTRIES, 1, 1);
    drain_syndromes(words);
    found = 1'b0;
    for (int i = 0; i + 1 < words.size(); i += 2) begin
      if (words[i][31:28] == SYN_SET_FULL && words[i][27:24] == ERR_SET_FULL &&
          words[i][23:20] == reader && words[i][19:8] == full_set) begin
        found = 1'b1;
      end
    end
    if (!found) fail($sformatf("no set-full syndrome naming set %0d", full_set));

    // A register clear makes room for one more move
    read_lost_entry(3, valid, owner, lost_line);
    if (!valid || owner != fenced) fail("lost entry 3 not valid after the table filled");
    lost_clear(lost_line);
    expect_lost_status(LOST_ENTRIES - 1, 0, 1);
    read_lost_entry(3, valid, owner, lost_line);
    if (valid) fail("lost entry 3 still valid after its line was cleared");
    do_request(reader, REQ_READ_SHARED, misses[LOST_ENTRIES], END_DATA, GRANT_UC);
    expect_lost_status(LOST_ENTRIES, 1, 1);
    read_lost_entry(3, valid, owner, lost_line);
    if (!valid || owner != fenced) fail("the lowest free entry was not taken by the move");
    wait_quiet();
    pass();
  endtask

  // After a fence, software runs the scrubber and reads out and clears the
  // table until it is empty and the filter holds no poison. Every line the
  // fenced cluster owned must be seen once, and each reads from memory after
  // its clear.
  task automatic test_lost_readout();
    line_key_t   dirty[$];
    line_key_t   clean[$];
    line_key_t   shared[$];
    line_key_t   owned[$];
    line_key_t   line;
    logic [31:0] words[$];
    logic [31:0] status;
    bit          seen[line_key_t];
    bit          valid;
    int          owner;
    int          ticket;
    int          fenced;
    int          reader;
    int          passes;
    fenced = last_cluster();
    reader = survivor(0);
    for (int i = 0; i < 12; i++) dirty.push_back(line_at(20 + 5 * i, 2));
    for (int i = 0; i < 4; i++) clean.push_back(line_at(90 + 5 * i, 2));
    for (int i = 0; i < 4; i++) shared.push_back(line_at(120 + 5 * i, 2));
    join_clusters(CL_ALL);
    reg_write(REG_TIMEOUT, 32'd256);
    cl[fenced].cache_lines = 32;
    cl[reader].cache_lines = 32;
    foreach (dirty[i]) do_request(fenced, REQ_READ_UNIQUE, dirty[i], END_DATA, GRANT_UC, 1'b1);
    foreach (clean[i]) do_request(fenced, REQ_READ_SHARED, clean[i], END_DATA, GRANT_UC);
    foreach (shared[i]) begin
      do_request(fenced, REQ_READ_UNIQUE, shared[i], END_DATA, GRANT_UC, 1'b1);
      do_request(reader, REQ_READ_SHARED, shared[i], END_DATA, GRANT_SC);
    end
    owned = {dirty, clean, shared};

    // The fence
    cl[fenced].silent = 1'b1;
    ticket = cl[reader].read_shared(dirty[0]);
    wait_done(reader, ticket);
    expect_result(reader, ticket, END_ERROR, GRANT_I, ERR_POISON);
    wait_fenced(fenced);
    drain_syndromes(words);

    // Software loop
    reg_write(REG_SCRUB_INTERVAL, 32'd1);
    reg_write(REG_CTRL, 32'h1);
    passes = 0;
    forever begin
      reg_read(REG_LOST_STATUS, status);
      if (status[5:0] == 0 && !status[9]) break;
      for (int index = 0; index < LOST_ENTRIES; index++) begin
        read_lost_entry(index, valid, owner, line);
        if (!valid) continue;
        if (owner != fenced) fail($sformatf("lost line %h names cluster %0d", line, owner));
        if (seen.exists(line)) fail($sformatf("lost line %h seen twice", line));
        seen[line] = 1'b1;
        lost_clear(line);
      end
      cycles(SF_SETS);
      if (++passes > 40) fail($sformatf("lost-line table not empty after %0d passes", passes));
    end
    reg_write(REG_CTRL, 32'h0);
    $display("LOST readout lines %0d of %0d after %0d passes", seen.size(), owned.size(), passes);
    foreach (owned[i]) begin
      if (!seen.exists(owned[i])) begin
        fail($sformatf("owned line %h never reached the table", owned[i]));
      end
    end
    if (seen.size() != owned.size()) fail("a line that the fenced cluster never owned was lost");

    // Every cleared line reads from memory, and the sharers were invalidated
    foreach (owned[i]) begin
      expect_state(reader, owned[i], CL_I);
      do_request(reader, REQ_READ_SHARED, owned[i], END_DATA, GRANT_UC);
    end
    drain_syndromes(words);
    wait_quiet();
    pass();
  endtask
