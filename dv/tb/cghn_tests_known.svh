// ============================================================================
// cghn_tests_known.svh : directed cases of owner data, fences and errors
// ============================================================================

  // ==========================================================================
  // Helpers
  // ==========================================================================

  // Holds a cluster's WDAT or SRSP flits back by taking its upstream credits
  // away, and gives the credits back later
  int held_wdat_credits[N_CLUSTERS];
  int held_srsp_credits[N_CLUSTERS];

  function automatic void hold_wdat(int cluster);
    held_wdat_credits[cluster] = cl[cluster].wdat_count;
    cl[cluster].wdat_count     = 0;
  endfunction

  function automatic void release_wdat(int cluster);
    cl[cluster].wdat_count += held_wdat_credits[cluster];
    held_wdat_credits[cluster] = 0;
  endfunction

  function automatic void hold_srsp(int cluster);
    held_srsp_credits[cluster] = cl[cluster].srsp_count;
    cl[cluster].srsp_count     = 0;
  endfunction

  function automatic void release_srsp(int cluster);
    cl[cluster].srsp_count += held_srsp_credits[cluster];
    held_srsp_credits[cluster] = 0;
  endfunction

  // Unfences a cluster once the home accepts it, then joins it again
  task automatic unfence_and_join(int cluster);
    int     state;
    longint start;
    start = cycle;
    do begin
      cycles(64);
      reg_write(REG_UNFENCE, 32'(cluster));
      read_coh_state(cluster, state);
      if (cycle - start > 40000) fail($sformatf("cluster %0d not unfenced", cluster));
    end while (state != COH_FIELD_IDLE);
    cl[cluster].coh_join();
    wait_until_joined(1 << cluster);
  endtask

  // ==========================================================================
  // Clean write-back data from the owner of an OW line
  // ==========================================================================

  // The owner of an OW line sends its write-back data marked clean. Memory is
  // stale under the sharers' SC entry, so the data is written as if it were
  // dirty, nothing is logged, and a reader from memory gets the owner's data.
  task automatic test_owner_clean_wb();
    line_key_t   line;
    int          owner;
    int          sharer;
    int          reader;
    int          ticket;
    int          writes;
    int          marked;
    logic [31:0] words[$];
    need_clusters(2);
    owner  = 0;
    sharer = 1;
    reader = role(2);
    line   = line_at(212, 0);
    join_clusters(CL_ALL);

    // OW of the owner, with one sharer
    do_request(owner, REQ_READ_UNIQUE, line, END_DATA, GRANT_UC, 1'b1);
    do_request(sharer, REQ_READ_SHARED, line, END_DATA, GRANT_SC);
    expect_state(owner, line, CL_O);

    // The write data waits until its state field reads clean
    writes = u_mem.write_count;
    hold_wdat(owner);
    ticket = cl[owner].write_back(line);
    wait_done(owner, ticket);
    expect_result(owner, ticket, END_GRANT);
    marked = 0;
    foreach (cl[owner].wdat_q[i]) begin
      if (cl[owner].wdat_q[i].line == line) begin
        if (cl[owner].wdat_q[i].flit.state != WDAT_DIRTY) fail("owner data not dirty");
        cl[owner].wdat_q[i].flit.state = WDAT_CLEAN;
        cl[owner].wdat_q[i].flit       = wdat_with_parity(cl[owner].wdat_q[i].flit);
        marked++;
      end
    end
    if (marked != BEATS) fail($sformatf("%0d write data beats found for the line", marked));
    release_wdat(owner);
    wait_quiet();
    if (u_mem.write_count != writes + 1) begin
      fail($sformatf("%0d memory writes for clean data of an OW owner, expected 1",
                     u_mem.write_count - writes));
    end
    drain_syndromes(words);
    if (words.size() != 0) fail("clean write-back data of an OW owner was logged");

    // The sharer keeps its copy, and a reader gets the owner's data from
    // memory
    do_request(reader, REQ_READ_SHARED, line, END_DATA, GRANT_SC);
    expect_state(sharer, line, CL_S);
    wait_quiet();
    pass();
  endtask

  // ==========================================================================
  // Cluster of memory error entries
  // ==========================================================================

  // A read error names its requester, and a write error the cluster whose
  // data was written: the writer of a write-back, and the owner whose dirty
  // data a CleanShared collected. Only the cleaner is cluster 0.
  task automatic test_memory_error_cluster();
    line_key_t   read_line;
    line_key_t   write_line;
    line_key_t   clean_line;
    int          reader;
    int          writer;
    int          owner;
    int          cleaner;
    int          ticket;
    logic [31:0] words[$];
    need_clusters(2);
    reader     = last_cluster();
    writer     = N_CLUSTERS > 2 ? 1 : last_cluster();
    owner      = N_CLUSTERS > 3 ? 2 : last_cluster();
    cleaner    = 0;
    read_line  = line_at(220, 0);
    write_line = line_at(221, 0);
    clean_line = line_at(222, 0);
    join_clusters(CL_ALL);

    // Read error
    u_mem.rresp_error_pct = 100;
    ticket = cl[reader].read_shared(read_line);
    wait_done(reader, ticket);
    u_mem.rresp_error_pct = 0;
    expect_result(reader, ticket, END_ERROR, GRANT_I, ERR_MEMORY);

    // Write error of a write-back
    do_request(writer, REQ_READ_UNIQUE, write_line, END_DATA, GRANT_UC, 1'b1);
    u_mem.bresp_error_pct = 100;
    ticket = cl[writer].write_back(write_line);
    wait_done(writer, ticket);
    expect_result(writer, ticket, END_GRANT);
    wait_quiet();
    u_mem.bresp_error_pct = 0;

    // Write error of the owner's data that a CleanShared writes
    do_request(owner, REQ_READ_UNIQUE, clean_line, END_DATA, GRANT_UC, 1'b1);
    u_mem.bresp_error_pct = 100;
    ticket = cl[cleaner].request(REQ_CLEAN_SHARED, clean_line);
    wait_done(cleaner, ticket);
    expect_result(cleaner, ticket, END_ERROR, GRANT_I, ERR_MEMORY);
    wait_quiet();
    u_mem.bresp_error_pct = 0;

    drain_syndromes(words);
    expect_logged(words, SYN_MEM_READ, ERR_MEMORY, reader, read_line);
    expect_logged(words, SYN_MEM_WRITE, ERR_MEMORY, writer, write_line);
    expect_logged(words, SYN_MEM_WRITE, ERR_MEMORY, owner, clean_line);
    if (words.size() != 6) fail($sformatf("%0d entries logged, expected 3", words.size() / 2));

    // Memory may hold old data of the failed writes until MakeInvalid
    do_request(cleaner, REQ_MAKE_INVALID, write_line, END_COMP);
    do_request(cleaner, REQ_MAKE_INVALID, clean_line, END_COMP);
    do_request(reader, REQ_READ_SHARED, read_line, END_DATA, GRANT_UC);
    wait_quiet();
    pass();
  endtask

  // ==========================================================================
  // Fence of a unique requester around its CompAck
  // ==========================================================================

  // The requester takes a line unique and writes it. Before its CompAck
  // leaves it is fenced for the missing CompAck, and the line is poisoned.
  task automatic test_fence_before_ack();
    line_key_t   line;
    int          fenced;
    int          reader;
    int          ticket;
    int          dropped;
    logic [31:0] words[$];
    need_clusters(2);
    fenced = last_cluster();
    reader = 0;
    line   = line_at(230, 0);
    reg_write(REG_TIMEOUT, 32'd256);
    join_clusters(CL_ALL);

    // The CompAck is taken out of the queue before it can leave
    hold_srsp(fenced);
    ticket = cl[fenced].request(REQ_READ_UNIQUE, line, 1'b1);
    wait_done(fenced, ticket);
    expect_result(fenced, ticket, END_DATA, GRANT_UC);
    dropped = 0;
    for (int i = cl[fenced].srsp_q.size() - 1; i >= 0; i--) begin
      if (cl[fenced].srsp_q[i].is_ack) begin
        cl[fenced].srsp_q.delete(i);
        dropped++;
      end
    end
    if (dropped != 1) fail($sformatf("%0d CompAcks queued, expected 1", dropped));
    release_srsp(fenced);
    wait_fenced(fenced);

    ticket = cl[reader].read_shared(line);
    wait_done(reader, ticket);
    expect_result(reader, ticket, END_ERROR, GRANT_I, ERR_POISON);
    wait_walk_done();
    ticket = cl[reader].read_shared(line);
    wait_done(reader, ticket);
    expect_result(reader, ticket, END_ERROR, GRANT_I, ERR_POISON);
    drain_syndromes(words);
    expect_logged(words, SYN_TIMEOUT, ERR_NONE, fenced, line, 1'b0);
    expect_logged(words, SYN_FENCE, ERR_NONE, fenced, line, 1'b0);
    expect_logged(words, SYN_POISON, ERR_POISON, reader, line);

    do_request(reader, REQ_MAKE_INVALID, line, END_COMP);
    do_request(reader, REQ_READ_SHARED, line, END_DATA, GRANT_UC);
    wait_quiet();
    pass();
  endtask

  // The requester takes a line unique, writes it and sends its CompAck. It
  // is then fenced for a snoop of another line that it leaves unanswered,
  // and the first line is poisoned as a line that it owned.
  task automatic test_fence_after_ack();
    line_key_t   line;
    line_key_t   other_line;
    int          fenced;
    int          reader;
    int          ticket;
    logic [31:0] words[$];
    need_clusters(2);
    fenced     = last_cluster();
    reader     = 0;
    line       = line_at(231, 0);
    other_line = line_at(232, 0);
    reg_write(REG_TIMEOUT, 32'd256);
    join_clusters(CL_ALL);

    do_request(fenced, REQ_READ_UNIQUE, line, END_DATA, GRANT_UC, 1'b1);
    do_request(fenced, REQ_READ_UNIQUE, other_line, END_DATA, GRANT_UC, 1'b1);
    wait_quiet();
    cl[fenced].missing_snoop_pct = 100;
    ticket = cl[reader].read_shared(other_line);
    wait_done(reader, ticket);
    expect_result(reader, ticket, END_ERROR, GRANT_I, ERR_POISON);
    wait_fenced(fenced);
    cl[fenced].missing_snoop_pct = 0;

    ticket = cl[reader].read_shared(line);
    wait_done(reader, ticket);
    expect_result(reader, ticket, END_ERROR, GRANT_I, ERR_POISON);
    wait_walk_done();
    ticket = cl[reader].read_shared(line);
    wait_done(reader, ticket);
    expect_result(reader, ticket, END_ERROR, GRANT_I, ERR_POISON);
    drain_syndromes(words);
    expect_logged(words, SYN_FENCE, ERR_NONE, fenced, line, 1'b0);
    expect_logged(words, SYN_POISON, ERR_POISON, reader, line);

    do_request(reader, REQ_MAKE_INVALID, line, END_COMP);
    do_request(reader, REQ_MAKE_INVALID, other_line, END_COMP);
    do_request(reader, REQ_READ_SHARED, line, END_DATA, GRANT_UC);
    wait_quiet();
    pass();
  endtask

  // ==========================================================================
  // Flits to a cluster that is fenced, then joins again
  // ==========================================================================

  // Flits that an output port takes in the cycle in which the next value of
  // coh_ack is low never reach the cluster. Counted per channel from inside
  // the block, because the ports cannot show a flit that did not leave.
  int suppressed_snp = 0;
  int suppressed_rsp = 0;
  int suppressed_dat = 0;

  // A netlist has none of these signals, so netlist runs count nothing.
`ifndef CGHN_GATES
  for (genvar c = 0; c < N_CLUSTERS; c++) begin : g_suppressed
    always @(posedge clk) begin
      if (u_dut.u_snoop.g_port[c].u_port.send_s0 === 1'b1 &&
          u_dut.fen_all_ack_next[c] === 1'b0) begin
        suppressed_snp++;
      end
      if (u_dut.u_rsp.g_cluster[c].u_rspq.send_s0 === 1'b1 &&
          u_dut.fen_all_ack_next[c] === 1'b0) begin
        suppressed_rsp++;
      end
      if (u_dut.u_rsp.g_cluster[c].u_datq.send_s1 === 1'b1 &&
          u_dut.fen_all_ack_next[c] === 1'b0) begin
        suppressed_dat++;
      end
    end
  end
`endif

  typedef enum int {
    FLIT_SNP,
    FLIT_RSP,
    FLIT_DAT
  } flit_channel_e;

  localparam int FLIT_CYCLE_LIMIT = 300000;
  localparam int FLIT_STREAM      = 56;
  localparam int FLIT_HELD        = 48;
  localparam int FLIT_FIRST_SET   = 100;
  localparam int FLIT_LEAD        = 8;
  localparam int FLIT_TIMEOUT     = 16;
  localparam int FLIT_SNP_TIMEOUT = 64;
  localparam int FLIT_SNP_CREDITS = 4;
  localparam int FLIT_SNP_EARLY   = 12;
  localparam int FLIT_HISTORY     = 64;
  localparam int FLIT_TRACE       = 12;

  // Flits at the port of the watched cluster, and its valid bits of the last
  // cycles (bit 0 SNP, bit 1 RSP, bit 2 DAT)
  int         flit_watch = -1;
  int         flit_seen    [3];
  logic [2:0] flit_history [FLIT_HISTORY];

  always @(posedge clk) begin
    if (flit_watch >= 0) begin
      logic [2:0] valid;
      valid = {hn_cl_dat_valid[flit_watch] === 1'b1, hn_cl_rsp_valid[flit_watch] === 1'b1,
               hn_cl_snp_valid[flit_watch] === 1'b1};
      for (int ch = 0; ch < 3; ch++) flit_seen[ch] += int'(valid[ch]);
      flit_history[int'(cycle%FLIT_HISTORY)] = valid;
    end
  end

  function automatic int flit_stopped(flit_channel_e channel);
    case (channel)
      FLIT_SNP: return suppressed_snp;
      FLIT_RSP: return suppressed_rsp;
      default:  return suppressed_dat;
    endcase
  endfunction

  // Valid bits at the port in the cycles up to the fence
  function automatic string flit_trace(longint last);
    string text;
    text = "";
    for (longint c = last - FLIT_TRACE + 1; c <= last; c++) begin
      text = {text, $sformatf("%0d", flit_history[int'(c%FLIT_HISTORY)])};
    end
    return text;
  endfunction

  // The helper reads a line that the fenced cluster holds unique, and the
  // fenced cluster leaves that one snoop unanswered
  task automatic flit_miss_snoop(int fenced, int helper, line_key_t line, ref int tickets[$],
                                 ref int owners[$], output longint missed_at);
    int     missed;
    longint start;
    missed = cl[fenced].faults_sent.exists("missing answer") ?
        cl[fenced].faults_sent["missing answer"] : 0;
    cl[fenced].missing_snoop_pct = 100;
    owners.push_back(helper);
    tickets.push_back(cl[helper].read_shared(line));
    start = cycle;
    while (!cl[fenced].faults_sent.exists("missing answer") ||
           cl[fenced].faults_sent["missing answer"] == missed) begin
      cycles(1);
      if (cycle - start > 2000) fail("the snoop to leave unanswered did not reach the cluster");
    end
    cl[fenced].missing_snoop_pct = 0;
    missed_at = cycle;
  endtask

  // Each round aims at a channel that has not yet had a flit stopped in the
  // fence cycle and keeps a stream to the fenced cluster running on it across
  // the fence. DAT carries the beats of a stream of reads that miss and RSP
  // the Comps of a stream of CleanShared requests for lines nobody holds.
  // Both streams outrun their port, and the snoop left unanswered is sent
  // once the stream has begun. A cluster gets at most one snoop from a
  // transaction, so SNP is filled from a backlog instead: after the
  // unanswered snoop the fenced cluster keeps its SNP credits back while the
  // helper reads its lines, and returns them FLIT_SNP_EARLY cycles before the
  // fence is due, as the last such round measured it. Whether the port takes
  // a flit in the fence cycle also depends on the phase of the timeout tick,
  // so each round of a channel starts its unanswered snoop one cycle later
  // than the last. The fenced cluster then joins again and runs random
  // traffic with the others, which must complete without a second fence: a
  // credit lost at the fence would stall it. Each round uses lines of a new
  // tag, and rounds go on until every channel has been reached, which must
  // take less than FLIT_CYCLE_LIMIT cycles.
  task automatic test_fence_flits_rejoin();
    int            fenced;
    int            rounds;
    int            helper;
    int            tag;
    int            seen_at_start;
    int            delay;
    int            snp_delay;
    int            tries   [3];
    longint        start;
    longint        test_start;
    longint        missed_at;
    longint        release_at;
    flit_channel_e aim;
    int            tickets [$];
    int            owners  [$];
    need_clusters(2);
    fenced = last_cluster();
    helper = 0;
    make_pool(2, 6);
    u_mem.latency_min = 4;
    u_mem.latency_max = 8;
    cl[fenced].snp_credits = FLIT_SNP_CREDITS;
    cl[fenced].rsp_credits = 15;
    cl[fenced].dat_credits = 15;
    join_clusters(CL_ALL);
    for (int c = 0; c < N_CLUSTERS; c++) begin
      cl[c].snoop_delay_min = 0;
      cl[c].snoop_delay_max = 0;
      cl[c].cache_lines     = FLIT_HELD + FLIT_STREAM;
      cl[c].max_outstanding = FLIT_STREAM;
    end
    flit_watch = fenced;
    foreach (tries[ch]) tries[ch] = 0;

    rounds     = 0;
    snp_delay  = 7 * FLIT_SNP_TIMEOUT / 8;
    test_start = cycle;
    while (flit_stopped(FLIT_SNP) == 0 || flit_stopped(FLIT_RSP) == 0 ||
           flit_stopped(FLIT_DAT) == 0) begin
      if (cycle - test_start > FLIT_CYCLE_LIMIT) begin
        fail($sformatf({"%0d rounds in %0d cycles left a channel with no flit stopped in the ",
                        "fence cycle: SNP %0d RSP %0d DAT %0d"}, rounds, cycle - test_start,
                       suppressed_snp, suppressed_rsp, suppressed_dat));
      end
      aim = FLIT_DAT;
      for (int step = 2; step >= 0; step--) begin
        if (flit_stopped(flit_channel_e'((rounds + step) % 3)) == 0) begin
          aim = flit_channel_e'((rounds + step) % 3);
        end
      end
      tag = 8 + 4 * rounds;
      tickets.delete();
      owners.delete();

      // Lines that the fenced cluster holds unique for the helper to snoop
      for (int i = 0; i < FLIT_HELD; i++) begin
        do_request(fenced, REQ_READ_UNIQUE, line_at(FLIT_FIRST_SET + i, tag), END_DATA, GRANT_UC);
      end
      wait_quiet();

      case (aim)
        FLIT_SNP: begin
          reg_write(REG_TIMEOUT, 32'(FLIT_SNP_TIMEOUT));
          cycles(tries[aim] % (FLIT_SNP_TIMEOUT / 8));
          flit_miss_snoop(fenced, helper, line_at(FLIT_FIRST_SET, tag), tickets, owners,
                          missed_at);
          cl[fenced].snp_credits_held = 1'b1;
          release_at = missed_at + snp_delay - FLIT_SNP_EARLY;
          for (int i = 1; i < FLIT_HELD; i++) begin
            owners.push_back(helper);
            tickets.push_back(cl[helper].read_shared(line_at(FLIT_FIRST_SET + i, tag)));
            cycles(1);
            if (cycle >= release_at) cl[fenced].snp_credits_held = 1'b0;
            if (cl[fenced].fences != rounds) break;
          end
        end
        default: begin
          reg_write(REG_TIMEOUT, 32'(FLIT_TIMEOUT));
          seen_at_start = flit_seen[aim];
          for (int i = 0; i < FLIT_STREAM; i++) begin
            if (aim == FLIT_DAT) begin
              void'(cl[fenced].read_shared(line_at(FLIT_FIRST_SET + i, tag + 2)));
            end else begin
              void'(cl[fenced].request(REQ_CLEAN_SHARED, line_at(FLIT_FIRST_SET + i, tag + 1)));
            end
          end
          start = cycle;
          while (flit_seen[aim] - seen_at_start < FLIT_LEAD) begin
            cycles(1);
            if (cycle - start > 2000) begin
              fail($sformatf("no %s stream reached the cluster to be fenced", aim.name()));
            end
          end
          cycles(tries[aim] % (2 * FLIT_TIMEOUT / 8));
          flit_miss_snoop(fenced, helper, line_at(FLIT_FIRST_SET, tag), tickets, owners,
                          missed_at);
        end
      endcase

      start = cycle;
      while (cl[fenced].fences == rounds) begin
        cycles(1);
        if (cycle - start > 5000) fail($sformatf("cluster %0d not fenced in round %0d", fenced,
                                                 rounds));
        if (aim == FLIT_SNP && cycle >= release_at) cl[fenced].snp_credits_held = 1'b0;
      end
      cl[fenced].snp_credits_held = 1'b0;
      if (cl[fenced].fences != rounds + 1) fail("fenced more than once in a round");
      delay = int'(cl[fenced].fence_cycle - missed_at);
      if (aim == FLIT_SNP) snp_delay = delay;
      tries[aim]++;
      $display("[%0d] round %0d on %s, fenced %0d cycles after the unanswered snoop, port %s",
               cycle, rounds, aim.name(), delay, flit_trace(cl[fenced].fence_cycle));
      reg_write(REG_TIMEOUT, 32'd1024);
      foreach (tickets[i]) wait_done(owners[i], tickets[i]);
      wait_idle(all_but(fenced));
      wait_walk_done();
      $display("[%0d] round %0d fenced, stopped flits SNP %0d RSP %0d DAT %0d", cycle, rounds,
               suppressed_snp, suppressed_rsp, suppressed_dat);

      // Join again, clear the poison and run traffic on every cluster
      unfence_and_join(fenced);
      for (int i = 0; i < FLIT_HELD; i++) begin
        do_request(0, REQ_MAKE_INVALID, line_at(FLIT_FIRST_SET + i, tag), END_COMP);
      end
      if (aim == FLIT_DAT) begin
        for (int i = 0; i < FLIT_STREAM; i++) begin
          do_request(0, REQ_MAKE_INVALID, line_at(FLIT_FIRST_SET + i, tag + 2), END_COMP);
        end
      end
      random_setup(150);
      wait_idle(CL_ALL);
      if (cl[fenced].fences != rounds + 1) fail("fenced again after it joined");
      rounds++;
    end
    flit_watch = -1;
    $display("FLITS rounds %0d, stopped in the fence cycle: SNP %0d RSP %0d DAT %0d", rounds,
             suppressed_snp, suppressed_rsp, suppressed_dat);
    if (suppressed_snp == 0 || suppressed_rsp == 0 || suppressed_dat == 0) begin
      fail("a channel never had a flit stopped in the cycle in which coh_ack fell");
    end
    wait_quiet();
    pass();
  endtask

  // ==========================================================================
  // Snoop wait at the ports
  // ==========================================================================

  // Cycles from the REQ flit of a request to the SNP flit of its snoop at a
  // healthy target on a quiet block, as the specification gives them
  localparam int SNOOP_PORT_BASE = 10;

  bit        port_wait_armed = 1'b0;
  int        port_wait_cluster;
  int        port_wait_requester;
  line_key_t port_wait_line;
  bit        port_wait_started;
  bit        port_wait_done;
  longint    port_wait_start;
  int        port_wait_cycles;
  int        port_wait_flits;
  int        port_wait_no_credit;
  longint    port_credits_in;
  longint    port_flits_out;

  // The home holds no SNP credit of the cluster in a cycle where the credits
  // returned before it, counted since the join, equal the flits sent up to
  // and including it. Both terms count strictly inside the wait.
  function automatic void port_wait_step();
    bit        sent;
    bit        no_credit;
    snp_flit_t flit;
    req_flit_t request;
    sent    = hn_cl_snp_valid[port_wait_cluster] === 1'b1;
    flit    = hn_cl_snp_flit[port_wait_cluster];
    request = cl_hn_req_flit[port_wait_requester];
    if (sent) port_flits_out++;
    no_credit = port_credits_in - port_flits_out <= 0;
    if (!port_wait_started) begin
      if (cl_hn_req_valid[port_wait_requester] === 1'b1 && request.op == REQ_READ_UNIQUE &&
          addr_to_line(request.addr) == line_t'(port_wait_line)) begin
        port_wait_started = 1'b1;
        port_wait_start   = cycle;
      end
    end else if (!port_wait_done) begin
      if (sent && addr_to_line(flit.addr) == line_t'(port_wait_line)) begin
        port_wait_done   = 1'b1;
        port_wait_cycles = int'(cycle - port_wait_start);
      end else begin
        port_wait_flits     += int'(sent);
        port_wait_no_credit += int'(no_credit);
      end
    end
    if (cl_hn_snp_credit[port_wait_cluster] === 1'b1) port_credits_in++;
  endfunction

  always @(posedge clk) begin
    if (port_wait_armed) port_wait_step();
  end

  // Two clusters share a line, and one of them holds its SNP credits back
  // with none left at the home. A ReadUnique from a third cluster snoops
  // both, and its snoop reaches the healthy cluster's port within the bound
  // of the specification, whatever the other cluster does.
  task automatic test_snoop_wait_ports();
    line_key_t line;
    line_key_t spend_line;
    int        requester;
    int        healthy;
    int        withholder;
    int        ticket;
    int        worst;
    longint    start;
    need_clusters(3);
    requester           = 0;
    healthy             = 1;
    withholder          = last_cluster();
    port_wait_cluster   = healthy;
    port_wait_requester = requester;
    port_credits_in     = 0;
    port_flits_out      = 0;
    port_wait_started   = 1'b1;
    port_wait_done      = 1'b1;
    port_wait_armed     = 1'b1;
    cl[withholder].snp_credits = 1;
    join_clusters(CL_ALL);
    worst = 0;
    for (int round = 0; round < 8; round++) begin
      line       = line_at(260 + round, 0);
      spend_line = line_at(280 + round, 0);
      do_request(healthy, REQ_READ_SHARED, line, END_DATA, GRANT_UC);
      do_request(withholder, REQ_READ_SHARED, line, END_DATA, GRANT_SC);
      do_request(withholder, REQ_READ_SHARED, spend_line, END_DATA, GRANT_UC);

      // The withholder's one SNP credit goes to a snoop of another line
      cl[withholder].snp_credits_held = 1'b1;
      do_request(requester, REQ_READ_SHARED, spend_line, END_DATA, GRANT_SC);
      wait_quiet();

      // Request and wait
      port_wait_line      = line;
      port_wait_flits     = 0;
      port_wait_no_credit = 0;
      port_wait_started   = 1'b0;
      port_wait_done      = 1'b0;
      ticket = cl[requester].request(REQ_READ_UNIQUE, line);
      start = cycle;
      while (!port_wait_done) begin
        cycles(1);
        if (cycle - start > 2000) fail("snoop to the healthy cluster not sent");
      end
      if (port_wait_cycles > worst) worst = port_wait_cycles;
      $display("[%0d] SNOOP_PORT round %0d waited %0d, flits %0d no credit %0d", cycle, round,
               port_wait_cycles, port_wait_flits, port_wait_no_credit);
      if (port_wait_cycles > SNOOP_PORT_BASE + port_wait_flits + port_wait_no_credit) begin
        fail($sformatf("snoop to cluster %0d waited %0d cycles, past the bound", healthy,
                       port_wait_cycles));
      end

      // The withholder returns its credits and the request completes
      cycles(40);
      cl[withholder].snp_credits_held = 1'b0;
      wait_done(requester, ticket);
      expect_result(requester, ticket, END_DATA, GRANT_UC);
      wait_quiet();
    end
    port_wait_armed = 1'b0;
    $display("SNOOP_PORT worst wait %0d, base %0d", worst, SNOOP_PORT_BASE);
    pass();
  endtask

  // ==========================================================================
  // Leave with a snoop outstanding
  // ==========================================================================

  // The leaving cluster drops a unique clean line of one of the last sets
  // silently. A read of that line is looked up before the leave walk reaches
  // its set and snoops the leaving cluster, which answers long after the
  // walk has ended. The leave waits for the answer, so the read misses at
  // the owner and gets the line unique instead of error 8.
  task automatic test_leave_snoop_pending();
    line_key_t line;
    int        leaver;
    int        reader;
    int        ticket;
    int        state;
    longint    start;
    need_clusters(2);
    leaver = last_cluster();
    reader = 0;
    line   = line_at(SF_SETS - 4, 0);
    reg_write(REG_TIMEOUT, 32'd16384);
    join_clusters(CL_ALL);
    do_request(leaver, REQ_READ_SHARED, line, END_DATA, GRANT_UC);
    wait_quiet();

    cl[leaver].silent_drop_pct = 100;
    cl[leaver].snoop_delay_min = 6 * SF_SETS;
    cl[leaver].snoop_delay_max = 6 * SF_SETS;
    cl[leaver].coh_leave();
    start = cycle;
    while (cl[leaver].link != LINK_LEAVING) begin
      cycles(1);
      if (cycle - start > 2000) fail("leaving cluster did not lower coh_req");
    end
    ticket = cl[reader].read_shared(line);

    // The walk ends while the snoop is unanswered, and the cluster stays in
    // coherency until it answers
    wait_walk_done();
    read_coh_state(leaver, state);
    if (state != COH_FIELD_LEAVING) fail($sformatf("leaver in state %0d after its walk", state));
    wait_done(reader, ticket, 20 * SF_SETS);
    expect_result(reader, ticket, END_DATA, GRANT_UC);
    wait_link_off(leaver);
    cl[leaver].snoop_delay_min = 0;
    cl[leaver].snoop_delay_max = 2;
    reg_write(REG_TIMEOUT, 32'd1024);
    do_request(reader, REQ_READ_SHARED, line_at(SF_SETS - 3, 0), END_DATA, GRANT_UC);
    wait_quiet();
    pass();
  endtask
