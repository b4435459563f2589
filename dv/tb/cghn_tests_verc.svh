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
