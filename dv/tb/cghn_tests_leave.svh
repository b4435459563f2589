// ============================================================================
// cghn_tests_leave.svh : leave and fence against other transactions
// ============================================================================

  // ==========================================================================
  // Scrub query outstanding at a leave
  // ==========================================================================

  // The leaving cluster holds a stale unique bit of one line and writes
  // back a dirty line as it leaves. The memory's outstanding-write table is
  // full of writes whose BRESP is held back, so that write-back stays live
  // and the leave walk cannot start, and a scrub query of the stale line
  // reaches the cluster after coh_req has fallen. The query is answered long
  // after the walk has ended, and the home must keep coh_ack high until then,
  // as it does for the snoops of transactions.
  task automatic test_leave_query_pending();
    line_key_t line;
    line_key_t dirty_line;
    line_key_t filler[$];
    int        leaver;
    int        other;
    int        seen;
    int        state;
    longint    start;
    need_clusters(2);
    leaver     = last_cluster();
    other      = 0;
    line       = line_at(1, 0);
    dirty_line = line_at(2, 0);
    for (int i = 0; i < WR_TABLE_DEPTH; i++) filler.push_back(line_at(4 + i, 1));
    reg_write(REG_TIMEOUT, 32'd16384);
    join_clusters(CL_ALL);
    do_request(leaver, REQ_READ_UNIQUE, dirty_line, END_DATA, GRANT_UC, 1'b1);
    do_request(leaver, REQ_READ_SHARED, line, END_DATA, GRANT_UC);
    foreach (filler[i]) do_request(other, REQ_READ_UNIQUE, filler[i], END_DATA, GRANT_UC, 1'b1);
    wait_quiet();

    // Writes that hold every entry of the table
    u_mem.b_valid_pct = 0;
    foreach (filler[i]) do_request(other, REQ_WRITE_BACK, filler[i], END_GRANT);
    cycles(100);

    cl[leaver].silent_drop_pct = 100;
    cl[leaver].snoop_delay_min = 6 * SF_SETS;
    cl[leaver].snoop_delay_max = 6 * SF_SETS;
    cl[leaver].coh_leave();
    start = cycle;
    while (cl[leaver].link != LINK_LEAVING) begin
      cycles(1);
      if (cycle - start > 2000) fail("leaving cluster did not lower coh_req");
    end

    // One scrub query to the leaving cluster, answered late
    seen = cl[leaver].snoops_seen;
    reg_write(REG_SCRUB_INTERVAL, 32'd1);
    reg_write(REG_CTRL, 32'h1);
    start = cycle;
    while (cl[leaver].snoops_seen == seen) begin
      cycles(1);
      if (cycle - start > 200) fail("no scrub query reached the leaving cluster");
    end
    reg_write(REG_CTRL, 32'h0);
    u_mem.b_valid_pct = 100;

    wait_walk_done();
    read_coh_state(leaver, state);
    if (state != COH_FIELD_LEAVING) begin
      fail($sformatf("leaver in state %0d after its walk with a scrub query unanswered", state));
    end
    wait_link_off(leaver);

    cl[leaver].snoop_delay_min = 0;
    cl[leaver].snoop_delay_max = 2;
    reg_write(REG_TIMEOUT, 32'd1024);
    do_request(other, REQ_READ_SHARED, line, END_DATA, GRANT_UC);
    do_request(other, REQ_READ_SHARED, dirty_line, END_DATA, GRANT_UC);
    wait_quiet();
    pass();
  endtask

  // ==========================================================================
  // Snoop data outstanding at a leave
  // ==========================================================================

  // The leaving cluster holds a line dirty and answers a ReadUnique's snoop
  // with its data before it lowers coh_req, but sends the answer after the
  // leave walk has ended and the data some cycles after the answer. The
  // home must keep coh_ack high until the data has arrived, so the reader
  // gets the dirty data unique and the line is not left waiting.
  task automatic test_leave_snoop_data();
    line_key_t line;
    int        leaver;
    int        reader;
    int        ticket;
    int        seen;
    longint    start;
    need_clusters(2);
    leaver = last_cluster();
    reader = 0;
    line   = line_at(SF_SETS / 2, 0);
    reg_write(REG_TIMEOUT, 32'd16384);
    join_clusters(CL_ALL);
    do_request(leaver, REQ_READ_UNIQUE, line, END_DATA, GRANT_UC, 1'b1);
    wait_quiet();

    cl[leaver].answer_lag = 3 * SF_SETS;
    cl[leaver].data_lag   = 3 * SF_SETS + 40;
    seen = cl[leaver].snoops_seen;
    ticket = cl[reader].read_unique(line);
    start = cycle;
    while (cl[leaver].snoops_seen == seen || cl[leaver].snoops.size() != 0) begin
      cycles(1);
      if (cycle - start > 200) fail("the snoop did not reach the leaving cluster");
    end

    cl[leaver].coh_leave();
    start = cycle;
    while (cl[leaver].link != LINK_LEAVING) begin
      cycles(1);
      if (cycle - start > 2000) fail("leaving cluster did not lower coh_req");
    end
    wait_done(reader, ticket, 20 * SF_SETS);
    expect_result(reader, ticket, END_DATA, GRANT_UD);
    wait_link_off(leaver);

    cl[leaver].answer_lag = 0;
    cl[leaver].data_lag   = 0;
    reg_write(REG_TIMEOUT, 32'd1024);
    do_request(reader, REQ_WRITE_BACK, line, END_GRANT);
    do_request(leaver == 1 ? 0 : 1, REQ_READ_SHARED, line, END_DATA, GRANT_UC);
    wait_quiet();
    pass();
  endtask

  // ==========================================================================
  // Two fences in one cycle
  // ==========================================================================

  // Two clusters each read a line that the other holds dirty and answer no
  // snoop, so their snoop waits start a cycle apart and end on one tick.
  // Both are fenced in the same cycle, and CNT_FENCES counts two.
  task automatic test_fence_two_at_once();
    line_key_t   line_a;
    line_key_t   line_b;
    int          a;
    int          b;
    int          ticket_a;
    int          ticket_b;
    logic [31:0] count;
    logic [31:0] words[$];
    need_clusters(2);
    a      = 0;
    b      = last_cluster();
    line_a = line_at(241, 0);
    line_b = line_at(242, 0);
    reg_write(REG_TIMEOUT, 32'd256);
    join_clusters(CL_ALL);
    do_request(a, REQ_READ_UNIQUE, line_a, END_DATA, GRANT_UC, 1'b1);
    do_request(b, REQ_READ_UNIQUE, line_b, END_DATA, GRANT_UC, 1'b1);
    wait_quiet();
    reg_write(REG_CNT_FENCES, 32'h0);

    cl[a].missing_snoop_pct = 100;
    cl[b].missing_snoop_pct = 100;
    ticket_a = cl[a].read_shared(line_b);
    ticket_b = cl[b].read_shared(line_a);
    wait_fenced(a);
    wait_fenced(b);
    cl[a].missing_snoop_pct = 0;
    cl[b].missing_snoop_pct = 0;
    if (cl[a].fence_cycle != cl[b].fence_cycle) begin
      fail($sformatf("clusters fenced in cycles %0d and %0d, not in one cycle",
                     cl[a].fence_cycle, cl[b].fence_cycle));
    end
    cycles(4);
    reg_read(REG_CNT_FENCES, count);
    if (count != 32'd2) fail($sformatf("CNT_FENCES %0d after two clusters were fenced", count));
    wait_walk_done();
    drain_syndromes(words);
    expect_logged(words, SYN_FENCE, ERR_NONE, a, line_b, 1'b0);
    expect_logged(words, SYN_FENCE, ERR_NONE, b, line_a, 1'b0);
    wait_quiet();
    pass();
  endtask
