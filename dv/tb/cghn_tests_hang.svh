// ============================================================================
// cghn_tests_hang.svh : directed cases of snoop filter way hand-off
// ============================================================================

  // ==========================================================================
  // Inherited way
  // ==========================================================================

  localparam int TABLE_FILL_FIRST_SET = 180;

  // Poisons every way but the first tag's of each listed set through a
  // fenced owner. The lost-line table is then filled from sets of its own,
  // so that no poisoned way of a listed set can move out to make room.
  task automatic poison_sets_table_full(int sets[$], int fenced, int reader);
    line_key_t lines[$];
    foreach (sets[i]) begin
      for (int tag = 1; tag < SF_WAYS; tag++) lines.push_back(line_at(sets[i], tag));
    end
    for (int set = 0; set < cghn_pkg::LOST_ENTRIES; set++) begin
      for (int tag = 0; tag < SF_WAYS; tag++) begin
        lines.push_back(line_at(TABLE_FILL_FIRST_SET + set, tag));
      end
    end
    fence_owner_of(lines, fenced, reader);
    cl[reader].cache_lines = cghn_pkg::LOST_ENTRIES + 8;
    for (int set = 0; set < cghn_pkg::LOST_ENTRIES; set++) begin
      do_request(reader, REQ_READ_SHARED, line_at(TABLE_FILL_FIRST_SET + set, SF_WAYS), END_DATA,
                 GRANT_UC);
    end
    expect_lost_status(cghn_pkg::LOST_ENTRIES, 1, -1);
  endtask

  // A read of line A chains behind the back-invalidation of A and inherits
  // its emptied way. Every other way of the set is poisoned, so that way is
  // the only one that the read of A, and after it the read of B, can take,
  // because the lost-line table is full.
  task automatic test_case_hang_inherited_way();
    int        fenced;
    int        owner;
    int        read_a;
    int        read_b;
    int        set;
    line_key_t line_a;
    line_key_t line_b;
    longint    start;
    need_clusters(2);
    fenced = last_cluster();
    owner  = 0;
    set    = 90;
    line_a = line_at(set, 0);
    line_b = line_at(set, SF_WAYS);
    join_clusters(CL_ALL);
    poison_sets_table_full('{set}, fenced, owner);

    // A dirty in the last healthy way
    do_request(owner, REQ_READ_UNIQUE, line_a, END_DATA, GRANT_UC, 1'b1);

    // The read of B back-invalidates A, whose memory write is held so that
    // the read of A is admitted behind the back-invalidation
    u_mem.w_ready_pct = 0;
    read_b = cl[owner].read_shared(line_b);
    start  = cycle;
    while (cl[owner].state_of(line_a) != CL_I) begin
      cycles(1);
      if (cycle - start > 2000) fail("A not back-invalidated");
    end
    read_a = cl[owner].read_shared(line_a);
    cycles(100);
    u_mem.w_ready_pct = 100;

    wait_done(owner, read_a);
    wait_done(owner, read_b);
    expect_result(owner, read_a, END_DATA, GRANT_UC);
    expect_result(owner, read_b, END_DATA, GRANT_UC);
    wait_idle(all_but(fenced));
    wait_quiet();
    pass();
  endtask

  // ==========================================================================
  // Wake-up at admission
  // ==========================================================================

  localparam int ADMIT_WAKE_ATTEMPTS = 40;
  localparam int ADMIT_WAKE_FIRST_SET = 40;

  // A read of B is admitted while the read of A holds the only healthy way
  // of the set and the lost-line table is full, so B parks and the
  // retirement of A must wake it. The gap between the two reads is swept
  // over the life of A, so that A retires in the admission cycle of B in
  // one of the attempts.
  task automatic test_case_hang_admit_wake();
    int fenced;
    int owner;
    int sets[$];
    fenced = last_cluster();
    owner  = 0;
    need_clusters(2);
    u_mem.fixed_latency = 1'b1;
    u_mem.fixed_cycles  = 8;
    join_clusters(CL_ALL);
    for (int attempt = 0; attempt < ADMIT_WAKE_ATTEMPTS; attempt++) begin
      sets.push_back(ADMIT_WAKE_FIRST_SET + attempt);
    end
    poison_sets_table_full(sets, fenced, owner);

    cl[owner].cache_lines = cghn_pkg::LOST_ENTRIES + 2 * ADMIT_WAKE_ATTEMPTS;
    for (int attempt = 0; attempt < ADMIT_WAKE_ATTEMPTS; attempt++) begin
      line_key_t line_a;
      line_key_t line_b;
      int        read_a;
      int        read_b;
      line_a = line_at(ADMIT_WAKE_FIRST_SET + attempt, 0);
      line_b = line_at(ADMIT_WAKE_FIRST_SET + attempt, SF_WAYS);
      read_a = cl[owner].read_shared(line_a);
      cycles(attempt);
      read_b = cl[owner].read_shared(line_b);
      wait_done(owner, read_a);
      wait_done(owner, read_b);
      expect_result(owner, read_a, END_DATA, GRANT_UC);
      expect_result(owner, read_b, END_DATA, GRANT_UC);
      wait_idle(all_but(fenced));
    end
    wait_quiet();
    pass();
  endtask

  // ==========================================================================
  // One set under owned victims
  // ==========================================================================

  // Every cluster stores to lines of one set and answers snoops slowly, so
  // that owned victims are back-invalidated while their lines are asked for
  // again and the internal entries stay at their per-cluster quota.
  task automatic test_hang_one_set_owned();
    pool.delete();
    for (int tag = 0; tag < 2 * SF_WAYS; tag++) pool.push_back(line_at(77, tag));
    for (int c = 0; c < N_CLUSTERS; c++) begin
      cl[c].pool            = pool;
      cl[c].issue_pct       = 50;
      cl[c].store_pct       = 70;
      cl[c].cache_lines     = SF_WAYS;
      cl[c].snoop_delay_min = 10;
      cl[c].snoop_delay_max = 60;
    end
    join_clusters(CL_ALL);
    random_setup(400);
    wait_idle(CL_ALL);
    wait_quiet();
    if (cov_count[EV_BACK_INVALIDATION] == 0) fail("no back-invalidation seen");
    pass();
  endtask
