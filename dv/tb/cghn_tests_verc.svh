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
