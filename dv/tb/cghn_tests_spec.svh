// ============================================================================
// cghn_tests_spec.svh : directed cases of the fault outcome rules
// ============================================================================

  // ==========================================================================
  // Helpers
  // ==========================================================================

  logic [31:0] spec_word0[$];
  logic [31:0] spec_word1[$];

  // Pops every log entry into the lists above
  task automatic spec_drain_log();
    logic [31:0] status;
    logic [31:0] word0;
    logic [31:0] word1;
    reg_read(REG_STATUS, status);
    while (status[STATUS_SYND_VALID]) begin
      reg_read(REG_SYND0, word0);
      reg_read(REG_SYND1, word1);
      reg_write(REG_SYND_POP, 32'h0);
      $display("[%0d] SPEC log source %0d error %0d cluster %0d ident %h word1 %h", cycle,
               word0[31:28], word0[27:24], word0[23:20], word0[19:8], word1);
      spec_word0.push_back(word0);
      spec_word1.push_back(word1);
      reg_read(REG_STATUS, status);
    end
  endtask

  task automatic spec_clear_log();
    spec_drain_log();
    spec_word0.delete();
    spec_word1.delete();
  endtask

  // Entries of one source and cluster popped so far
  function automatic int spec_count(synd_src_e source, int cluster);
    int count;
    count = 0;
    foreach (spec_word0[i]) begin
      if (spec_word0[i][31:28] == source && spec_word0[i][23:20] == cluster) count++;
    end
    return count;
  endfunction

  task automatic spec_wait_credits(int cluster);
    longint start;
    start = cycle;
    while (cl[cluster].dat_owed != 0 || cl[cluster].rsp_owed != 0 ||
           cl[cluster].snp_owed != 0) begin
      cycles(1);
      if (cycle - start > 1000) fail("downstream credits not granted after 1000 cycles");
    end
  endtask

  task automatic spec_wait_walk(longint since, longint limit, string what);
    logic [31:0] status;
    do begin
      reg_read(REG_STATUS, status);
      if (cycle - since > limit) begin
        fail($sformatf("%s: fence walk still busy %0d cycles after the fence, limit %0d", what,
                       cycle - since, limit));
      end
    end while (status[STATUS_WALK_BUSY]);
    $display("SPEC_WALK %s %0d cycles, limit %0d", what, cycle - since, limit);
  endtask

  // ==========================================================================
  // Unique grant held in the home at a fence
  // ==========================================================================

  // The fenced cluster grants one DAT credit and keeps its return back. A
  // ReadShared takes the credit with its first beat, and three more reads
  // are decided while their data waits in the home: a ReadUnique that reads
  // memory, a ReadUnique that takes a dirty line from its owner, and a
  // ReadShared granted SC. The credit wait then fences the cluster. Every
  // line granted unique is poisoned, delivered or not, and the SC line is
  // not.
  task automatic test_case_spec_undelivered_grant();
    int        fenced;
    int        reader;
    int        owner;
    int        tickets[4];
    line_key_t lines[4];
    int        ticket;
    int        txid;
    longint    start;
    longint    issued;
    string     names[4];

    need_clusters(2);
    fenced = last_cluster();
    reader = survivor(0);
    owner  = survivor(1);
    cl[fenced].dat_credits = 1;
    join_clusters(CL_ALL);
    spec_wait_credits(fenced);
    reg_write(REG_TIMEOUT, 32'd512);
    names = '{"delivered", "memory", "owner", "shared"};
    for (int i = 0; i < 4; i++) lines[i] = line_at(40 + i, 1);

    // A dirty owner, and a reader that keeps a clean copy
    do_request(owner, REQ_READ_UNIQUE, lines[2], END_DATA, GRANT_UC, 1'b1);
    do_request(reader, REQ_READ_SHARED, lines[3], END_DATA, GRANT_UC);

    // The first grant leaves with its first beat only
    cl[fenced].credit_pct = 0;
    tickets[0] = cl[fenced].read_shared(lines[0]);
    start = cycle;
    do begin
      cycles(1);
      txid = cl[fenced].results[tickets[0]].txid;
      if (cycle - start > 1000) fail("first DAT beat of the delivered grant not seen");
    end while (!(cl[fenced].txns.exists(txid) && cl[fenced].txns[txid].beat0_seen));
    if (!(cl[fenced].txns[txid].grant inside {GRANT_UC, GRANT_UD})) begin
      fail($sformatf("delivered grant is %s, expected UC", cl[fenced].txns[txid].grant.name()));
    end

    // Three grants decided and held for the credit
    issued = cycle;
    tickets[1] = cl[fenced].read_unique(lines[1], 1'b0);
    tickets[2] = cl[fenced].read_unique(lines[2], 1'b0);
    tickets[3] = cl[fenced].read_shared(lines[3]);
    start = cycle;
    while (cl[fenced].fences == 0) begin
      cycles(1);
      if (cycle - start > 4096) fail("cluster that keeps its DAT credit not fenced");
    end

    // Each was decided before the fence, as its memory read or snoop shows
    if (!rm.ar_cycles.exists(lines[1]) || rm.ar_cycles[lines[1]][$] < issued ||
        rm.ar_cycles[lines[1]][$] >= cl[fenced].fence_cycle) begin
      fail("memory read of the held ReadUnique not seen before the fence");
    end
    if (cl[owner].state_of(lines[2]) != CL_I) fail("owner not snooped before the fence");
    if (cl[reader].state_of(lines[3]) != CL_S) fail("sharer not snooped before the fence");

    // Healthy reads after the walk
    wait_walk_done();
    cycles(64);
    do_request(reader, REQ_EVICT, lines[3], END_COMP);
    for (int i = 0; i < 4; i++) begin
      ticket = cl[reader].read_shared(lines[i]);
      wait_done(reader, ticket);
      $display("SPEC %s grant: read ended %s err %0d", names[i],
               cl[reader].results[ticket].kind.name(), cl[reader].results[ticket].err);
      if (i < 3) expect_result(reader, ticket, END_ERROR, GRANT_I, ERR_POISON);
      else expect_result(reader, ticket, END_DATA, GRANT_UC);
      if (i < 3) do_request(reader, REQ_MAKE_INVALID, lines[i], END_COMP);
    end

    cl[fenced].credit_pct = 100;
    rejoin_fenced(fenced);
    wait_quiet();
    pass();
  endtask

  // ==========================================================================
  // Snoop data that never comes
  // ==========================================================================

  // The owner of a line answers a snoop with data (SRSP op 1) and sends no
  // data, once dirty and once clean: a write data wait, logged as a timeout
  // entry and a fence entry that both name write data alone. An owner that
  // never answers misses a snoop wait, and its fence entry names the snoop.
  task automatic test_case_spec_snoop_data_wait();
    int        fenced;
    int        reader;
    int        ticket;
    int        fences;
    bit        seen;
    longint    start;
    line_key_t line;

    need_clusters(2);
    fenced = last_cluster();
    reader = survivor(0);
    join_clusters(CL_ALL);
    reg_write(REG_TIMEOUT, 32'd256);

    for (int round = 0; round < 3; round++) begin
      line = line_at(60 + round, 1);
      do_request(fenced, REQ_READ_UNIQUE, line, END_DATA, GRANT_UC, round == 0);
      cycles(20);
      spec_clear_log();
      fences = cl[fenced].fences;
      if (round == 2) cl[fenced].missing_snoop_pct = 100;
      else cl[fenced].missing_data_pct = 100;
      ticket = cl[reader].read_shared(line);
      start = cycle;
      while (cl[fenced].fences == fences) begin
        cycles(1);
        if (cycle - start > 2000) fail("owner not fenced");
      end
      cl[fenced].missing_data_pct = 0;
      wait_done(reader, ticket);
      cycles(64);
      spec_drain_log();

      // Fence entry, with a timeout entry ahead of it for write data
      seen = 1'b0;
      foreach (spec_word0[i]) begin
        if (spec_word0[i][31:28] != SYN_FENCE || spec_word0[i][23:20] != fenced) continue;
        seen = 1'b1;
        if (spec_word0[i][19:8] != (round == 2 ? 12'h001 : 12'h002)) begin
          fail($sformatf("round %0d: fence entry names waits %h", round, spec_word0[i][19:8]));
        end
        if (round != 2 && (i == 0 || spec_word0[i-1][31:28] != SYN_TIMEOUT ||
                           spec_word0[i-1][23:20] != fenced || spec_word0[i-1][19:8] != 12'h002)) begin
          fail($sformatf("round %0d: no write data timeout entry ahead of the fence entry", round));
        end
      end
      if (!seen) fail($sformatf("round %0d: no fence entry", round));

      do_request(reader, REQ_MAKE_INVALID, line, END_COMP);
      rejoin_fenced(fenced);
    end
    wait_quiet();
    pass();
  endtask

  // ==========================================================================
  // Dirty write data from a cluster that is not the owner
  // ==========================================================================

  // A sharer of an SC line sends WriteBackFull with data marked dirty, with
  // another sharer present and alone. It gets its write grant, its data is
  // dropped, and one illegal entry names its transaction ID and the line.
  task automatic test_case_spec_nonowner_dirty();
    int        sharer;
    int        other;
    int        ticket;
    int        txid;
    line_key_t line;

    need_clusters(2);
    sharer = last_cluster();
    other  = survivor(0);
    join_clusters(CL_ALL);

    for (int round = 0; round < 2; round++) begin
      line = line_at(80 + round, 1);
      do_request(other, REQ_READ_SHARED, line, END_DATA, GRANT_UC);
      do_request(sharer, REQ_READ_SHARED, line, END_DATA, GRANT_SC);
      if (round == 1) do_request(other, REQ_EVICT, line, END_COMP);
      spec_clear_log();
      ticket = cl[sharer].request(REQ_WRITE_BACK, line, 1'b0, FAULT_ILLEGAL_WB);
      txid = cl[sharer].results[ticket].txid;
      wait_done(sharer, ticket);
      expect_result(sharer, ticket, END_GRANT);
      cycles(100);
      spec_drain_log();
      if (spec_count(SYN_BAD_WDAT, sharer) != 0) begin
        fail($sformatf("round %0d: dirty data of a non-owner logged as bad write data", round));
      end
      if (spec_word0.size() != 1 || spec_word0[0][31:28] != SYN_ILLEGAL ||
          spec_word0[0][27:24] != ERR_ILLEGAL || spec_word0[0][23:20] != sharer ||
          spec_word0[0][19:8] != 12'(txid) || spec_word1[0] != 32'(line)) begin
        fail($sformatf("round %0d: %0d entries, expected one illegal entry with ID %h and line %h",
                       round, spec_word0.size(), txid, line));
      end

      // Memory still holds the clean value, as the reference model checks
      ticket = cl[other].read_shared(line);
      wait_done(other, ticket);
      if (cl[other].results[ticket].kind != END_DATA) fail("read after the illegal data failed");
    end
    wait_quiet();
    pass();
  endtask

  // ==========================================================================
  // Error responses while the cluster keeps its RSP credits
  // ==========================================================================

  // The cluster grants one RSP credit and keeps the returns back for 300
  // cycles, well inside the timeout, while it sends twelve requests with bad
  // header parity, each with a credit. Every request must get its error
  // response once the credits come back, and none is logged as dropped.
  task automatic test_case_spec_error_queue();
    int        faulty;
    int        tickets[$];
    int        answered;
    int        fences;
    longint    start;

    need_clusters(2);
    faulty = last_cluster();
    make_pool(1, 4);
    cl[faulty].rsp_credits = 1;
    join_clusters(CL_ALL);
    spec_wait_credits(faulty);
    spec_clear_log();
    fences = cl[faulty].fences;
    cl[faulty].credit_pct = 0;
    for (int i = 0; i < 12; i++) begin
      tickets.push_back(cl[faulty].request(REQ_READ_SHARED, pool[i % pool.size()], 1'b0,
                                           FAULT_PARITY));
    end
    cycles(300);
    cl[faulty].credit_pct = 100;

    start = cycle;
    do begin
      cycles(1);
      answered = 0;
      foreach (tickets[i]) if (cl[faulty].done(tickets[i])) answered++;
    end while (answered < tickets.size() && cycle - start < 2000);
    spec_drain_log();
    $display("SPEC_ERRQ answered %0d of %0d", answered, tickets.size());
    if (cl[faulty].fences != fences) fail("cluster fenced while its RSP credits came back in time");
    foreach (tickets[i]) begin
      if (!cl[faulty].done(tickets[i])) begin
        fail($sformatf("request %0d with bad parity got no error response", i));
      end else begin
        expect_result(faulty, tickets[i], END_ERROR, GRANT_I, ERR_PARITY);
      end
    end
    foreach (spec_word0[i]) begin
      if (spec_word0[i][31:28] == SYN_INGRESS && spec_word0[i][18]) begin
        fail($sformatf("ingress entry %h marks a dropped error response", spec_word0[i]));
      end
    end
    if (spec_count(SYN_INGRESS, faulty) != tickets.size()) begin
      fail($sformatf("%0d ingress entries for %0d refused requests",
                     spec_count(SYN_INGRESS, faulty), tickets.size()));
    end
    pass();
  endtask

  // ==========================================================================
  // Fence walk length
  // ==========================================================================

  // A cluster is fenced on an idle block, then under heavy traffic of the
  // others. The walk must end within SF_SETS + 8 cycles of the fence on the
  // idle block and within 16 cycles a set under traffic.
  task automatic test_case_spec_fence_walk();
    int        fenced;
    int        reader;
    int        ticket;
    line_key_t line;
    longint    limit;
    longint    start;
    int        fences;

    need_clusters(2);
    fenced = last_cluster();
    reader = survivor(0);
    make_pool(8, 12);
    join_clusters(CL_ALL);
    reg_write(REG_TIMEOUT, 32'd256);

    for (int round = 0; round < 2; round++) begin
      line = line_at(100 + round, 1);
      do_request(fenced, REQ_READ_UNIQUE, line, END_DATA, GRANT_UC);
      if (round == 1) begin
        for (int c = 0; c < N_CLUSTERS; c++) begin
          if (c == fenced) continue;
          cl[c].issue_pct       = 80;
          cl[c].max_outstanding = 16;
          cl[c].start_random(3000);
        end
        cycles(500);
      end
      fences = cl[fenced].fences;
      cl[fenced].missing_snoop_pct = 100;
      ticket = cl[reader].read_shared(line);
      start = cycle;
      while (cl[fenced].fences == fences) begin
        cycles(1);
        if (cycle - start > 2000) fail("owner not fenced");
      end
      limit = round == 0 ? SF_SETS + WALK_IDLE_EXTRA : longint'(WALK_CYCLES_PER_SET) * SF_SETS;
      spec_wait_walk(cl[fenced].fence_cycle, limit, round == 0 ? "idle" : "traffic");
      wait_done(reader, ticket);
      wait_idle(all_but(fenced));
      rejoin_fenced(fenced);
    end
    wait_quiet();
    pass();
  endtask
