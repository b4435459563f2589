// ============================================================================
// cghn_tests_verc.svh : pipeline cases and newly specified rules
// ============================================================================

  // ==========================================================================
  // Lookup one op behind a move into the lost-line table
  // ==========================================================================

  // Every way of several sets is poisoned by one fence. In each set a miss
  // moves the lowest poisoned way into the table while a read of a poisoned
  // line of the set follows at once, from another cluster in the same
  // cycle or from the same cluster in the next. The read never gets data,
  // whether it meets its line in the filter or in the table.
  task automatic test_case_sfpipe_move_claim();
    line_key_t   lines[$];
    line_key_t   misses[$];
    line_key_t   moved;
    logic [31:0] words[$];
    logic [31:0] status;
    bit          valid;
    int          owner;
    int          fenced;
    int          mover;
    int          reader;
    int          attempts;
    int          behind;
    int          miss_ticket;
    int          read_ticket;
    fenced   = last_cluster();
    mover    = survivor(0);
    reader   = survivor(1);
    attempts = SF_WAYS < LOST_ENTRIES ? SF_WAYS : LOST_ENTRIES;
    for (int s = 0; s < attempts; s++) begin
      for (int tag = 0; tag < SF_WAYS; tag++) lines.push_back(line_at(400 + 5 * s, tag));
      misses.push_back(line_at(400 + 5 * s, SF_WAYS + 2));
    end
    join_clusters(CL_ALL);
    fence_owner_of(lines, fenced, mover);
    drain_syndromes(words);

    behind = 0;
    for (int s = 0; s < attempts; s++) begin
      line_key_t target;
      target      = lines[s * SF_WAYS + s];
      miss_ticket = cl[mover].read_shared(misses[s]);
      read_ticket = cl[reader].read_shared(target);
      wait_done(mover, miss_ticket);
      wait_done(reader, read_ticket);
      expect_result(mover, miss_ticket, END_DATA, GRANT_UC);
      expect_result(reader, read_ticket, END_ERROR, GRANT_I, ERR_POISON);
      drain_syndromes(words);
      expect_logged(words, SYN_POISON, ERR_POISON, reader, target);

      // The move took the lowest free entry, which is entry s
      read_lost_entry(s, valid, owner, moved);
      if (!valid || owner != fenced) fail($sformatf("no lost entry %0d after the move", s));
      if (moved == target) behind++;
    end
    reg_read(REG_LOST_STATUS, status);
    if (status[5:0] != attempts) begin
      fail($sformatf("LOST_STATUS count %0d after %0d moves", status[5:0], attempts));
    end
    $display("MOVE_CLAIM attempts %0d, read of the moved line %0d", attempts, behind);

    // The lines read from memory again once software clears them
    for (int s = 0; s < attempts; s++) begin
      read_lost_entry(s, valid, owner, moved);
      lost_clear(moved);
      do_request(mover, REQ_READ_SHARED, moved, END_DATA, GRANT_UC);
    end
    wait_quiet();
    pass();
  endtask

  // ==========================================================================
  // Clean write-back data from the owner of an OW line
  // ==========================================================================

  // The owner of an OW line still holds it dirty but marks its write-back
  // data clean. The data is written to memory as if dirty and nothing is
  // logged, so a later read gets the owner's value with a clean status.
  task automatic test_rule_owner_clean_data();
    line_key_t   line;
    logic [31:0] words[$];
    int          owner;
    int          sharer;
    int          reader;
    int          ticket;
    int          writes;
    owner  = role(0);
    sharer = role(1);
    reader = role(2);
    line   = line_at(230, 0);
    make_pool(1, 4);
    join_clusters(CL_ALL);
    do_request(owner, REQ_READ_UNIQUE, line, END_DATA, GRANT_UC, 1'b1);
    do_request(sharer, REQ_READ_SHARED, line, END_DATA, GRANT_SC);
    expect_state(owner, line, CL_O);
    drain_syndromes(words);

    writes = u_mem.write_count;
    cl[owner].wb_data_clean = 1'b1;
    ticket = cl[owner].write_back(line);
    wait_done(owner, ticket);
    expect_result(owner, ticket, END_GRANT);
    wait_quiet();
    cl[owner].wb_data_clean = 1'b0;
    if (u_mem.write_count != writes + 1) begin
      fail($sformatf("%0d memory writes for clean data of the OW owner, expected 1",
                     u_mem.write_count - writes));
    end
    rm.check_mem_current(owner, line, 0, "write-back marked clean from the OW owner");
    drain_syndromes(words);
    if (words.size() != 0) fail("clean write-back data of the OW owner was logged");

    // The sharer keeps its copy, and a new reader gets the owner's value
    expect_state(sharer, line, CL_S);
    ticket = cl[reader].read_shared(line);
    wait_done(reader, ticket);
    expect_result(reader, ticket, END_DATA, GRANT_SC);
    wait_quiet();
    pass();
  endtask

  // ==========================================================================
  // Memory error entries name the cluster
  // ==========================================================================

  function automatic int memory_entry_cluster(logic [31:0] words[$], synd_src_e source,
                                              line_key_t line);
    for (int i = 0; i + 1 < words.size(); i += 2) begin
      if (words[i][31:28] == source && words[i][27:24] == ERR_MEMORY &&
          words[i+1] == 32'(line)) begin
        return int'(words[i][23:20]);
      end
    end
    return -1;
  endfunction

  // A read error names the requester. A write error names the cluster that
  // sent the data: the writer of a write-back, and the snooped owner when a
  // CleanShared or CleanInvalid of another cluster flushes the line.
  task automatic test_rule_memory_error_cluster();
    line_key_t   read_line;
    line_key_t   wb_line;
    line_key_t   clean_line;
    line_key_t   inval_line;
    logic [31:0] words[$];
    int          requester;
    int          owner;
    int          ticket;
    int          named;
    requester  = role(0);
    owner      = role(1);
    read_line  = line_at(240, 0);
    wb_line    = line_at(241, 0);
    clean_line = line_at(242, 0);
    inval_line = line_at(243, 0);
    make_pool(1, 4);
    join_clusters(CL_ALL);
    drain_syndromes(words);

    // Read error of the requester
    u_mem.rresp_error_pct = 100;
    ticket = cl[requester].read_shared(read_line);
    wait_done(requester, ticket);
    u_mem.rresp_error_pct = 0;
    expect_result(requester, ticket, END_ERROR, GRANT_I, ERR_MEMORY);
    wait_quiet();
    drain_syndromes(words);
    named = memory_entry_cluster(words, SYN_MEM_READ, read_line);
    if (named != requester) begin
      fail($sformatf("memory read error entry names cluster %0d, expected %0d", named, requester));
    end

    // Write error of a write-back
    do_request(owner, REQ_READ_UNIQUE, wb_line, END_DATA, GRANT_UC, 1'b1);
    u_mem.bresp_error_pct = 100;
    do_request(owner, REQ_WRITE_BACK, wb_line, END_GRANT);
    wait_quiet();
    u_mem.bresp_error_pct = 0;
    drain_syndromes(words);
    named = memory_entry_cluster(words, SYN_MEM_WRITE, wb_line);
    if (named != owner) begin
      fail($sformatf("write-back error entry names cluster %0d, expected the writer %0d", named,
                     owner));
    end

    // Write errors of flushes from the snooped owner
    if (requester != owner) begin
      do_request(owner, REQ_READ_UNIQUE, clean_line, END_DATA, GRANT_UC, 1'b1);
      u_mem.bresp_error_pct = 100;
      ticket = cl[requester].request(REQ_CLEAN_SHARED, clean_line);
      wait_done(requester, ticket);
      wait_quiet();
      u_mem.bresp_error_pct = 0;
      expect_result(requester, ticket, END_ERROR, GRANT_I, ERR_MEMORY);
      drain_syndromes(words);
      named = memory_entry_cluster(words, SYN_MEM_WRITE, clean_line);
      if (named != owner) begin
        fail($sformatf("CleanShared flush error entry names cluster %0d, expected the owner %0d",
                       named, owner));
      end

      do_request(owner, REQ_READ_UNIQUE, inval_line, END_DATA, GRANT_UC, 1'b1);
      u_mem.bresp_error_pct = 100;
      ticket = cl[requester].request(REQ_CLEAN_INVALID, inval_line);
      wait_done(requester, ticket);
      wait_quiet();
      u_mem.bresp_error_pct = 0;
      expect_result(requester, ticket, END_ERROR, GRANT_I, ERR_MEMORY);
      drain_syndromes(words);
      named = memory_entry_cluster(words, SYN_MEM_WRITE, inval_line);
      if (named != owner) begin
        fail($sformatf("CleanInvalid flush error entry names cluster %0d, expected the owner %0d",
                       named, owner));
      end
    end
    wait_quiet();
    pass();
  endtask

  // ==========================================================================
  // Fenced requester with a unique grant
  // ==========================================================================

  // Unfences a fenced cluster once the home accepts it and joins it again
  task automatic rejoin_fenced(int cluster);
    int     state;
    longint start;
    cl[cluster].silent            = 1'b0;
    cl[cluster].silent_after_read = 1'b0;
    cl[cluster].missing_snoop_pct = 0;
    wait_walk_done();
    start = cycle;
    while (cl[cluster].late_q.size() != 0) cycles(16);
    do begin
      cycles(64);
      reg_write(REG_UNFENCE, 32'(cluster));
      read_coh_state(cluster, state);
      if (cycle - start > 20000) fail($sformatf("cluster %0d not unfenced", cluster));
    end while (state != COH_FIELD_IDLE);
    cl[cluster].coh_join();
    wait_until_joined(1 << cluster);
  endtask

  // A read of the line by a healthy cluster after the fence
  task automatic expect_poisoned(int reader, line_key_t line, string what);
    int ticket;
    ticket = cl[reader].read_shared(line);
    wait_done(reader, ticket);
    if (cl[reader].results[ticket].kind != END_ERROR ||
        cl[reader].results[ticket].err != ERR_POISON) begin
      fail($sformatf("line %h %s: read ended %s err %0d, expected error 8", line, what,
                     cl[reader].results[ticket].kind.name(), cl[reader].results[ticket].err));
    end
    do_request(reader, REQ_MAKE_INVALID, line, END_COMP);
  endtask

  // A requester that had a unique grant (UC or UD) may have written the
  // line, so a fence poisons it whether or not its CompAck had arrived:
  //   1. it goes silent on the data, so no CompAck is sent;
  //   2. it sends CompAck and later leaves a snoop of the line unanswered;
  //   3. it sends CompAck near the fence caused by a snoop of another line
  //      that it leaves unanswered, at offsets that sweep the fence across
  //      the CompAck and the transaction's end.
  task automatic test_rule_fenced_unique_grant();
    line_key_t line;
    line_key_t bait;
    int        fenced;
    int        reader;
    int        ticket;
    int        bait_ticket;
    int        granted;
    int        refused;
    fenced = last_cluster();
    reader = survivor(0);
    reg_write(REG_TIMEOUT, 32'd256);
    make_pool(1, 4);
    join_clusters(CL_ALL);

    // 1. No CompAck, with and without a store
    for (int dirty = 0; dirty < 2; dirty++) begin
      line = line_at(250 + dirty, 0);
      cl[fenced].silent_after_read = 1'b1;
      do_request(fenced, REQ_READ_UNIQUE, line, END_DATA, GRANT_UC, dirty[0]);
      wait_fenced(fenced);
      expect_poisoned(reader, line, "granted unique before the CompAck");
      rejoin_fenced(fenced);
    end

    // 2. CompAck sent, the line held clean, then a snoop of it unanswered
    line = line_at(252, 0);
    do_request(fenced, REQ_READ_UNIQUE, line, END_DATA, GRANT_UC);
    cycles(40);
    cl[fenced].missing_snoop_pct = 100;
    ticket = cl[reader].read_shared(line);
    wait_done(reader, ticket);
    expect_result(reader, ticket, END_ERROR, GRANT_I, ERR_POISON);
    wait_fenced(fenced);
    expect_poisoned(reader, line, "owned after the CompAck");
    rejoin_fenced(fenced);

    // 3. The fence sweeps across the CompAck
    granted = 0;
    refused = 0;
    for (int round = 0; round < 12; round++) begin
      int fences_before;
      line = line_at(260 + 2 * round, 0);
      bait = line_at(261 + 2 * round, 0);
      do_request(fenced, REQ_READ_UNIQUE, bait, END_DATA, GRANT_UC);
      cycles(40);
      fences_before = cl[fenced].fences;
      cl[fenced].missing_snoop_pct = 100;
      bait_ticket = cl[reader].read_shared(bait);
      cycles(190 + 6 * round);
      ticket = cl[fenced].read_unique(line);
      for (int i = 0; i < 5000 && cl[fenced].fences == fences_before; i++) cycles(1);
      if (cl[fenced].fences == fences_before) fail("the unanswered snoop did not fence");
      wait_done(reader, bait_ticket);
      expect_result(reader, bait_ticket, END_ERROR, GRANT_I, ERR_POISON);
      wait_walk_done();
      cycles(64);
      if (cl[fenced].done(ticket) && cl[fenced].results[ticket].kind == END_DATA) begin
        granted++;
        expect_poisoned(reader, line, $sformatf("granted unique in round %0d", round));
      end else begin
        refused++;
        ticket = cl[reader].read_shared(line);
        wait_done(reader, ticket);
        if (!(cl[reader].results[ticket].kind == END_DATA ||
              (cl[reader].results[ticket].kind == END_ERROR &&
               cl[reader].results[ticket].err == ERR_POISON))) begin
          fail($sformatf("line %h not granted before the fence: read ended %s err %0d", line,
                         cl[reader].results[ticket].kind.name(), cl[reader].results[ticket].err));
        end
        do_request(reader, REQ_MAKE_INVALID, line, END_COMP);
      end
      rejoin_fenced(fenced);
    end
    $display("FENCED_GRANT rounds with the grant delivered %0d, without %0d", granted, refused);
    if (granted == 0) fail("no round delivered the unique grant before the fence");
    wait_quiet();
    pass();
  endtask

  // ==========================================================================
  // Nothing reaches a cluster without coh_ack
  // ==========================================================================

  bit     ack_low_check_on = 1'b0;
  longint ack_low_flits    = 0;
  longint ack_fall_count   = 0;
  longint ack_fall_waiting = 0;
  bit     ack_seen_high    [N_CLUSTERS];

  // A flit or credit to a cluster in a cycle in which its coh_ack is low
  always @(posedge clk) begin
    if (ack_low_check_on) begin
      for (int c = 0; c < N_CLUSTERS; c++) begin
        bit out_any;
        out_any = hn_cl_snp_valid[c] === 1'b1 || hn_cl_rsp_valid[c] === 1'b1 ||
            hn_cl_dat_valid[c] === 1'b1 || hn_cl_req_credit[c] === 1'b1 ||
            hn_cl_srsp_credit[c] === 1'b1 || hn_cl_wdat_credit[c] === 1'b1;
        if (hn_cl_coh_ack[c] !== 1'b1 && out_any) begin
          ack_low_flits++;
          $display("[%0d] ERROR cluster %0d gets snp %b rsp %b dat %b credits %b%b%b with coh_ack low",
                   cycle, c, hn_cl_snp_valid[c], hn_cl_rsp_valid[c], hn_cl_dat_valid[c],
                   hn_cl_req_credit[c], hn_cl_srsp_credit[c], hn_cl_wdat_credit[c]);
        end
        if (hn_cl_coh_ack[c] !== 1'b1 && ack_seen_high[c]) begin
          ack_fall_count++;
          if (cl[c].snoops.size() != 0 || cl[c].txns.size() != 0) ack_fall_waiting++;
        end
        ack_seen_high[c] = hn_cl_coh_ack[c] === 1'b1;
      end
    end
  end

  // The last cluster gives few downstream credits and returns them slowly,
  // so snoops, responses and data wait for it in the home, and it is fenced
  // again and again for snoops that it leaves unanswered. After each fence
  // it joins again. Nothing may reach it while its coh_ack is low, and the
  // traffic of every cluster, its own after the last join included, must
  // complete without another fence: a credit counted across the fence would
  // leave one side short.
  task automatic test_rule_fence_stops_flits();
    line_key_t bait;
    int        fenced;
    int        reader;
    int        fences;
    int        ticket;
    fenced = last_cluster();
    reader = survivor(0);
    reg_write(REG_TIMEOUT, 32'd256);
    make_pool(2, 6);
    cl[fenced].snp_credits = 1;
    cl[fenced].rsp_credits = 1;
    cl[fenced].dat_credits = 1;
    cl[fenced].credit_pct  = 25;
    foreach (ack_seen_high[c]) ack_seen_high[c] = 1'b0;
    ack_low_check_on = 1'b1;
    join_clusters(CL_ALL);
    for (int round = 0; round < 6; round++) begin
      random_setup(150);
      cycles(200 + 50 * round);

      // The fenced cluster owns a line outside the pool and leaves its
      // snoop unanswered while its other traffic waits for credits
      bait = line_at(600 + round, 0);
      ticket = cl[fenced].read_unique(bait);
      wait_done(fenced, ticket);
      fences = cl[fenced].fences;
      cl[fenced].missing_snoop_pct = 100;
      ticket = cl[reader].read_shared(bait);
      for (int i = 0; i < 20000 && cl[fenced].fences == fences; i++) cycles(1);
      if (cl[fenced].fences == fences) fail($sformatf("round %0d: no fence", round));
      wait_done(reader, ticket);
      rejoin_fenced(fenced);
      do_request(reader, REQ_MAKE_INVALID, bait, END_COMP);
    end
    random_setup(150);
    fences = cl[fenced].fences;
    wait_idle(CL_ALL);
    wait_quiet();
    ack_low_check_on = 1'b0;
    $display("ACK_LOW flits %0d, falls %0d, falls with work waiting %0d", ack_low_flits,
             ack_fall_count, ack_fall_waiting);
    if (ack_low_flits != 0) fail($sformatf("%0d flits or credits with coh_ack low", ack_low_flits));
    if (cl[fenced].fences != fences) fail("the cluster was fenced again after its last join");
    for (int c = 0; c < N_CLUSTERS; c++) begin
      if (c != fenced && cl[c].fences != 0) fail($sformatf("healthy cluster %0d fenced", c));
    end
    pass();
  endtask
