// ============================================================================
// cghn_tests_faults.svh : random traffic with misbehaving clusters
// ============================================================================

  // ==========================================================================
  // Settings
  // ==========================================================================

  // Cycles from the first wait a cluster misses to its fence, beyond the
  // timeout, for the fence to reach coh_ack
  localparam int FENCE_SLACK   = 16;

  // Cycles an entry may wait in the log ahead of the event that explains it
  localparam int SYND_DEFER    = 400;
  localparam int DRAIN_PERIOD  = 24;
  localparam int SETTLE_LIMIT  = 100000;
  localparam int HEALTHY_OPS   = 1500;
  localparam int FAULTY_OPS    = 1000000;

  // Fence walk limits of the specification: cycles beyond SF_SETS on an
  // idle block, and cycles a set under traffic
  localparam int WALK_IDLE_EXTRA     = 8;
  localparam int WALK_CYCLES_PER_SET = 16;
  localparam int WALK_POLL           = 64;

  // ==========================================================================
  // State
  // ==========================================================================

  bit          faulty          [N_CLUSTERS];
  int          fences_handled  [N_CLUSTERS];
  bit          fault_running;
  bit          fault_traffic;
  bit          fault_silence;
  int          fault_timeout;
  int          fault_fences;
  longint      fence_irq_cleared = -1;
  int          synd_other;
  int          synd_fence;
  int          synd_overflows;
  logic [31:0] synd_word0      [$];
  logic [31:0] synd_word1      [$];
  longint      synd_popped     [$];

  // ==========================================================================
  // Syndrome log
  // ==========================================================================

  // Pops every entry and pairs it with a rule of the reference model. An
  // entry may be logged before the cluster model sees the event behind it,
  // so an unmatched entry waits for a while before it fails.
  //
  // Requests that waited behind a fenced owner can meet its poison all at
  // once, faster than the log drains, and the entries that then find the log
  // full are lost. An overflow is therefore allowed, but every entry that
  // the model requires must still be found by the end of the run.
  task automatic fault_drain_log();
    logic [31:0] status;
    logic [31:0] word0;
    logic [31:0] word1;
    logic [31:0] irq;
    int          index;

    reg_read(REG_STATUS, status);
    while (status[STATUS_SYND_VALID]) begin
      if (status[STATUS_SYND_OVERFLOW]) begin
        rm.synd_full_seen = 1'b1;
        if (synd_overflows++ == 0) begin
          $display("[%0d] syndrome log overflowed with %0d required entries awaited", cycle,
                   rm.synd_open());
        end
      end
      reg_read(REG_SYND0, word0);
      reg_read(REG_SYND1, word1);
      reg_write(REG_SYND_POP, 32'h0);
      if (word0[31:28] == SYN_FENCE) synd_fence++;
      else synd_other++;
      if ($test$plusargs("synd_trace")) $display("[%0d] SYND %h %h", cycle, word0, word1);
      synd_word0.push_back(word0);
      synd_word1.push_back(word1);
      synd_popped.push_back(cycle);
      reg_read(REG_STATUS, status);
    end

    index = 0;
    while (index < synd_word0.size()) begin
      if (rm.synd_match(synd_word0[index], synd_word1[index])) begin
        synd_word0.delete(index);
        synd_word1.delete(index);
        synd_popped.delete(index);
      end else if (cycle - synd_popped[index] > SYND_DEFER) begin
        foreach (rm.synd_rules[i]) begin
          if (rm.synd_rules[i].cluster != int'(synd_word0[index][23:20])) continue;
          $display("[%0d] awaited: %s sources %h ident %0d word1 %0h required %0d since %0d", cycle,
                   rm.synd_rules[i].what, rm.synd_rules[i].sources, rm.synd_rules[i].ident,
                   rm.synd_rules[i].word1, rm.synd_rules[i].required, rm.synd_rules[i].since);
        end
        fail($sformatf({"syndrome entry %h %h (source %0d error %0d cluster %0d ident %h), ",
                        "popped at %0d, matches no fault"}, synd_word0[index], synd_word1[index],
                       synd_word0[index][31:28], synd_word0[index][27:24],
                       synd_word0[index][23:20], synd_word0[index][19:8], synd_popped[index]));
        index++;
      end else begin
        index++;
      end
    end

    // The interrupt follows the logged entries
    reg_read(REG_IRQ_STATUS, irq);
    if (irq[1:0] != 2'b00) begin
      @(posedge clk);
      if (hn_soc_irq !== 1'b1) fail($sformatf("IRQ_STATUS %h with enables set, interrupt low", irq));
    end
    if (irq[1]) reg_write(REG_IRQ_STATUS, 32'h2);
  endtask

  task automatic fault_log_process();
    while (fault_running) begin
      cycles(DRAIN_PERIOD);
      fault_drain_log();
    end
  endtask

  // Required rules that no entry matched, listed before the run fails
  function automatic void fault_open_rules(string when);
    int open;
    open = 0;
    foreach (rm.synd_rules[i]) begin
      if (!rm.synd_rules[i].required) continue;
      open++;
      $display("[%0d] no log entry for %s of cluster %0d (sources %h, ident %0d, line %0h) since %0d",
               cycle, rm.synd_rules[i].what, rm.synd_rules[i].cluster, rm.synd_rules[i].sources,
               rm.synd_rules[i].ident, rm.synd_rules[i].word1, rm.synd_rules[i].since);
    end
    if (open != 0) fail($sformatf("%0d faults without their syndrome entry %s", open, when));
  endfunction

  // Every entry that settled is logged or counted in CNT_SYND_DROPS, never
  // both. Rules that no entry matched give the count, within the entries
  // that may never have been made.
  task automatic fault_check_drops(int full_other, int full_fence);
    logic [31:0] drops;
    int          lower;
    int          upper;
    reg_read(REG_CNT_SYND_DROPS, drops);
    rm.synd_drop_bounds(full_other, full_fence, lower, upper);
    $display("FAULTS drops %0d, expected %0d to %0d, guaranteed refusals %0d", drops, lower,
             upper, rm.synd_kept_count);
    if (int'(drops) < lower || int'(drops) > upper) begin
      fail($sformatf("CNT_SYND_DROPS %0d, entries lost %0d to %0d", drops, lower, upper));
    end
  endtask

  // ==========================================================================
  // Fences
  // ==========================================================================

  // A fence needs a wait that the cluster missed, and a missed wait needs a
  // fence within the timeout
  task automatic fault_fence_monitor();
    int seen[N_CLUSTERS];
    for (int c = 0; c < N_CLUSTERS; c++) seen[c] = cl[c].fences;
    while (fault_running) begin
      @(posedge clk);
      for (int c = 0; c < N_CLUSTERS; c++) begin
        if (cl[c].fences != seen[c]) begin
          seen[c] = cl[c].fences;
          fault_fences++;
          if (!faulty[c] || cl[c].fatal_since < 0) begin
            fail($sformatf("cluster %0d fenced without a missed wait", c));
          end
          $display("[%0d] FENCE cluster %0d, first missed wait at %0d", cycle, c,
                   cl[c].owed_since);
          void'(rm.expect_synd(1 << SYN_FENCE, -1, c, cl[c].fence_bits, -1, -1, 1'b1, "fence"));
          void'(rm.expect_synd(1 << SYN_TIMEOUT, -1, c, -1, 0, -1, 1'b1, "timeout", 1'b0,
                               SLOT_TIMEOUT));
          repeat (3) begin
            void'(rm.expect_synd(1 << SYN_TIMEOUT, -1, c, -1, 0, -1, 1'b0, "timeout", 1'b0,
                                 SLOT_TIMEOUT));
          end
        end
        if (cl[c].link == LINK_ON && cl[c].owed_since >= 0 &&
            cycle - cl[c].owed_since > fault_timeout + FENCE_SLACK) begin
          fail($sformatf("cluster %0d missed a wait at cycle %0d and is not fenced after %0d cycles",
                         c, cl[c].owed_since, cycle - cl[c].owed_since));
        end
      end
    end
  endtask

  // Walks run one at a time, so each fence moves the end of the last walk
  // on by one walk's limit. A fence seen just before a poll may not have set
  // WALK_BUSY yet, so a low bit ends the count only after a margin.
  task automatic fault_walk_monitor();
    logic [31:0] status;
    int          seen[N_CLUSTERS];
    longint      deadline;
    longint      last_fence;
    deadline   = -1;
    last_fence = -1;
    for (int c = 0; c < N_CLUSTERS; c++) seen[c] = cl[c].fences;
    while (fault_running) begin
      cycles(WALK_POLL);
      for (int c = 0; c < N_CLUSTERS; c++) begin
        if (cl[c].fences == seen[c]) continue;
        seen[c] = cl[c].fences;
        deadline = (deadline > cl[c].fence_cycle ? deadline : cl[c].fence_cycle) +
            longint'(WALK_CYCLES_PER_SET) * SF_SETS;
        if (cl[c].fence_cycle > last_fence) last_fence = cl[c].fence_cycle;
      end
      if (deadline < 0) continue;
      reg_read(REG_STATUS, status);
      if (!status[STATUS_WALK_BUSY] && cycle - last_fence > FENCE_SLACK) begin
        deadline = -1;
      end else if (status[STATUS_WALK_BUSY] && cycle > deadline) begin
        fail($sformatf("fence walk still busy at %0d, %0d cycles a set after each fence allowed",
                       cycle, WALK_CYCLES_PER_SET));
        deadline = -1;
      end
    end
  endtask

  // After each fence: the status and interrupt, then unfence and join again
  task automatic fault_recover(int cluster);
    logic [31:0] data;
    int          state;
    longint      start;
    while (fault_running) begin
      @(posedge clk);
      if (cl[cluster].fences == fences_handled[cluster]) continue;
      fences_handled[cluster] = cl[cluster].fences;

      // Another fence handled since may have cleared the status bit already
      reg_read(REG_IRQ_STATUS, data);
      if (!data[0] && fence_irq_cleared < cl[cluster].fence_cycle) begin
        fail($sformatf("cluster %0d fenced and IRQ_STATUS.FENCE clear", cluster));
      end
      reg_write(REG_IRQ_STATUS, 32'h1);
      fence_irq_cleared = cycle;
      read_coh_state(cluster, state);
      if (state != COH_FIELD_FENCED) begin
        fail($sformatf("fenced cluster %0d reads coherency state %0d", cluster, state));
      end

      cl[cluster].silent = 1'b0;
      start = cycle;
      while (cl[cluster].late_q.size() != 0) cycles(16);
      do begin
        cycles(64);
        reg_write(REG_UNFENCE, 32'(cluster));
        read_coh_state(cluster, state);
        if (cycle - start > SETTLE_LIMIT) fail($sformatf("cluster %0d not unfenced", cluster));
      end while (state != COH_FIELD_IDLE);

      $display("[%0d] cluster %0d unfenced", cycle, cluster);
      cl[cluster].coh_join();
      wait_until_joined(1 << cluster);
      if (fault_traffic) cl[cluster].start_random(FAULTY_OPS);
    end
  endtask

  // Now and then a misbehaving cluster stops answering altogether
  task automatic fault_silence_process(int cluster);
    while (fault_running) begin
      cycles(3000 + $urandom_range(4000));
      if (fault_silence && fault_traffic && cl[cluster].joined() && cl[cluster].fatal_since < 0) begin
        $display("[%0d] cluster %0d goes silent", cycle, cluster);
        cl[cluster].go_silent();
      end
    end
  endtask

  // ==========================================================================
  // Test
  // ==========================================================================

  // A cluster is settled once it is joined and idle, with no fault pending
  function automatic bit fault_settled(int cluster);
    return cl[cluster].joined() && cl[cluster].idle() && cl[cluster].fatal_since < 0 &&
        cl[cluster].late_q.size() == 0 && !cl[cluster].silent;
  endfunction

  function automatic void fault_knobs(int cluster, string name);
    cghn_cluster model;
    model = cl[cluster];
    model.misbehaving = 1'b1;
    case (name)
      "fault_recoverable": begin
        model.req_fault_pct   = 4;
        model.join_fault_pct  = 50;
        model.illegal_pct     = 6;
        model.dup_id_pct      = 5;
        model.srsp_parity_pct = 3;
        model.wdat_parity_pct = 3;
        model.wrong_snoop_pct = 6;
      end
      "fault_fatal": begin
        model.missing_snoop_pct = 1;
        model.missing_data_pct  = 4;
        model.late_snoop_pct    = 1;
      end
      "fault_dup_full_load": begin
        model.req_fault_pct   = 2;
        model.join_fault_pct  = 50;
        model.dup_id_pct      = 12;
      end
      default: begin
        model.req_fault_pct     = 2;
        model.join_fault_pct    = 50;
        model.illegal_pct       = 3;
        model.dup_id_pct        = 3;
        model.srsp_parity_pct   = 2;
        model.wdat_parity_pct   = 2;
        model.wrong_snoop_pct   = 3;
        model.missing_snoop_pct = 1;
        model.missing_data_pct  = 2;
        model.late_snoop_pct    = 1;
        model.fatal_quiet       = 2000 + $urandom_range(4000);
      end
    endcase
  endfunction

  function automatic void fault_knobs_off(int cluster);
    cghn_cluster model;
    model = cl[cluster];
    model.req_fault_pct     = 0;
    model.join_fault_pct    = 0;
    model.illegal_pct       = 0;
    model.dup_id_pct        = 0;
    model.srsp_parity_pct   = 0;
    model.wdat_parity_pct   = 0;
    model.wrong_snoop_pct   = 0;
    model.missing_snoop_pct = 0;
    model.missing_data_pct  = 0;
    model.late_snoop_pct    = 0;
  endfunction

  // One or two clusters, drawn from the seed, misbehave while the others
  // run the random mix. Every response a healthy cluster sees is checked by
  // the reference model, every fault must get its error response, syndrome
  // entry or fence, and the healthy clusters must finish.
  task automatic test_faults(string name);
    int          count;
    int          healthy;
    logic [31:0] data;
    longint      start;
    bit          settled;

    // The pool is large enough that the poison a fence leaves is met
    // slower than the log is drained
    make_pool(8, 12);
    fault_timeout = name inside {"fault_fatal", "fault_mix"} ? 256 : TIMEOUT_RESET;
    reg_write(REG_TIMEOUT, 32'(fault_timeout));
    reg_write(REG_SCRUB_INTERVAL, 32'd16);
    reg_write(REG_CTRL, 32'h1);
    reg_write(REG_IRQ_ENABLE, 32'h3);
    reg_write(REG_CNT_ERRORS, 32'h0);
    reg_write(REG_CNT_FENCES, 32'h0);
    reg_write(REG_CNT_SYND_DROPS, 32'h0);
    rm.synd_rules_on = 1'b1;

    // The reads that carry a duplicate ID wait on memory for longer than the
    // duplicate takes to arrive
    u_mem.latency_min = 16;
    u_mem.latency_max = 40;

    count = N_CLUSTERS >= 3 ? 1 + $urandom_range(1) : 1;
    while (count != 0) begin
      int pick;
      pick = ($urandom + tb_seed() * 5 + count) % N_CLUSTERS;
      if (faulty[pick]) continue;
      faulty[pick] = 1'b1;
      count--;
    end
    healthy = 0;
    for (int c = 0; c < N_CLUSTERS; c++) begin
      cl[c].silent_drop_pct = 30;
      cl[c].make_invalid_on = 1'b1;
      cl[c].cmo_pct         = 4;
      cl[c].clear_poison_on = 1'b1;
      if (name == "fault_dup_full_load") begin
        cl[c].issue_pct       = 80;
        cl[c].max_outstanding = 16;
      end
      if (faulty[c]) begin
        fault_knobs(c, name);
        $display("FAULTY cluster %0d", c);
      end else begin
        healthy |= 1 << c;
      end
    end

    join_clusters(CL_ALL);
    fault_running = 1'b1;
    fault_traffic = 1'b1;
    fault_silence = name inside {"fault_fatal", "fault_mix"};
    fork
      fault_log_process();
      fault_fence_monitor();
      fault_walk_monitor();
    join_none
    for (int c = 0; c < N_CLUSTERS; c++) begin
      if (!faulty[c]) continue;
      fences_handled[c] = cl[c].fences;
      fork
        automatic int cluster = c;
        fault_recover(cluster);
        fault_silence_process(cluster);
      join_none
    end
    for (int c = 0; c < N_CLUSTERS; c++) cl[c].start_random(faulty[c] ? FAULTY_OPS : HEALTHY_OPS);

    // Every healthy transaction completes
    wait_idle(healthy);
    $display("[%0d] healthy clusters done", cycle);

    // The misbehaving clusters stop, answer for what they did and settle
    fault_traffic = 1'b0;
    fault_silence = 1'b0;
    for (int c = 0; c < N_CLUSTERS; c++) begin
      if (!faulty[c]) continue;
      fault_knobs_off(c);
      cl[c].ops_left = 0;

      // Silence that nothing met is simply lifted
      if (cl[c].silent && cl[c].owed_since < 0) begin
        cl[c].silent      = 1'b0;
        cl[c].fatal_since = -1;
      end
    end
    start = cycle;
    do begin
      cycles(32);
      settled = 1'b1;
      for (int c = 0; c < N_CLUSTERS; c++) if (faulty[c] && !fault_settled(c)) settled = 1'b0;
      if (cycle - start > SETTLE_LIMIT) fail("misbehaving clusters did not settle");
    end while (!settled);
    wait_idle(CL_ALL);
    wait_quiet();
    cycles(PRESENCE_QUIET + 8);
    check_presence();

    for (int c = 0; c < N_CLUSTERS; c++) begin
      foreach (cl[c].faults_sent[kind]) begin
        $display("FAULTS cluster %0d sent %0d %s", c, cl[c].faults_sent[kind], kind);
      end
    end
    for (int c = 0; c < N_CLUSTERS; c++) begin
      $display("FAULTS cluster %0d faulty %0d errors parity %0d opcode %0d field %0d quarter %0d dup %0d no_credit %0d illegal %0d poison %0d set_full %0d",
               c, faulty[c], cl[c].errors_seen[ERR_PARITY], cl[c].errors_seen[ERR_OPCODE],
               cl[c].errors_seen[ERR_FIELD], cl[c].errors_seen[ERR_QUARTER],
               cl[c].errors_seen[ERR_DUP_ID], cl[c].errors_seen[ERR_NO_CREDIT],
               cl[c].errors_seen[ERR_ILLEGAL], cl[c].errors_seen[ERR_POISON],
               cl[c].errors_seen[ERR_SET_FULL]);
    end

    // Every fault has its entry, and the counters agree with the log. The
    // scrubber stops first, because its queries keep entries from settling.
    fault_running = 1'b0;
    reg_write(REG_CTRL, 32'h0);
    cycles(DRAIN_PERIOD + 64 + SYND_SETTLE);
    for (int i = 0; i < 4; i++) begin
      fault_drain_log();
      cycles(SYND_DEFER / 4);
    end
    fault_drain_log();
    if (synd_word0.size() != 0) begin
      fail($sformatf("%0d syndrome entries match no fault", synd_word0.size()));
    end
    fault_open_rules("at the end");
    reg_read(REG_CNT_FENCES, data);
    if (data != 32'(fault_fences)) fail($sformatf("CNT_FENCES %0d, fences seen %0d", data,
                                                  fault_fences));
    // Entries that found the log full are counted
    reg_read(REG_CNT_ERRORS, data);
    if (data < 32'(synd_other) || (synd_overflows == 0 && data != 32'(synd_other))) begin
      fail($sformatf("CNT_ERRORS %0d, entries other than fences %0d, overflows seen %0d", data,
                     synd_other, synd_overflows));
    end
    $display("FAULTS fences %0d log entries %0d fence entries %0d", fault_fences, synd_other,
             synd_fence);
    fault_check_drops(int'(data) - synd_other, fault_fences - synd_fence);
    if (rm.header_misses != 0) begin
      rm.fail_at_end($sformatf("%0d log entries whose identifier or SYND1 differ, first: %s",
                               rm.header_misses, rm.header_example));
    end
    pass();
  endtask

  // ==========================================================================
  // Fence across an owner update
  // ==========================================================================

  localparam int OWNER_UPDATE_ATTEMPTS = 3;
  localparam int OWNER_UPDATE_LINES    = 64;
  localparam int OWNER_UPDATE_LEAD     = 150;
  localparam int OWNER_UPDATE_NEAR     = 16;

  // The recorded owner of each line has dropped it silently, so a ReadShared
  // of the line is granted UC and its owner update leaves the tracker after
  // CompAck. The requester misses a snoop of another line and is fenced
  // while it reads such lines back to back, so some update reaches the snoop
  // filter after the fence. Every line whose CompAck went out before the
  // fence was held by the fenced cluster and must answer error 8.
  task automatic test_case_fence_owner_update();
    line_key_t lines[$];
    line_key_t other;
    int        tickets[$];
    int        owner;
    int        reader;
    int        fenced;
    int        ticket;
    int        near;
    int        state;
    longint    snoop_start;
    longint    fence_at;
    result_t   result;

    need_clusters(2);
    fenced = last_cluster();
    owner  = survivor(0);
    reader = survivor(1);
    make_pool(1, 4);
    reg_write(REG_TIMEOUT, 32'd256);
    u_mem.latency_min = 4;
    u_mem.latency_max = 4;
    cl[owner].cache_lines  = OWNER_UPDATE_LINES + 8;
    cl[fenced].cache_lines = OWNER_UPDATE_LINES + 8;
    join_clusters(CL_ALL);
    near = 0;

    for (int attempt = 0; attempt < OWNER_UPDATE_ATTEMPTS; attempt++) begin
      lines.delete();
      tickets.delete();
      for (int i = 0; i < OWNER_UPDATE_LINES; i++) lines.push_back(line_at(24 + i, 1 + attempt));
      other = line_at(8, 1 + attempt);

      // Stale owners, and a line of the requester that it will not give up
      foreach (lines[i]) begin
        do_request(owner, REQ_READ_UNIQUE, lines[i], END_DATA, GRANT_UC);
        cl[owner].drop(lines[i]);
      end
      do_request(fenced, REQ_READ_UNIQUE, other, END_DATA, GRANT_UC);
      cl[fenced].missing_snoop_pct = 100;
      void'(cl[reader].read_shared(other));
      snoop_start = cycle;

      // Reads back to back until the fence
      cycles(OWNER_UPDATE_LEAD + attempt);
      foreach (lines[i]) begin
        if (cl[fenced].fences != attempt) break;
        while (cl[fenced].req_q.size() > 1 && cl[fenced].fences == attempt) cycles(1);
        if (cl[fenced].fences != attempt) break;
        tickets.push_back(cl[fenced].read_shared(lines[i]));
        cycles(1);
      end
      while (cl[fenced].fences == attempt) begin
        cycles(1);
        if (cycle - snoop_start > 4096) fail("requester not fenced after its missed snoop");
      end
      fence_at = cl[fenced].fence_cycle;
      cl[fenced].missing_snoop_pct = 0;
      wait_walk_done();
      wait_idle(all_but(fenced));

      // A line granted and acknowledged before the fence is poisoned
      foreach (tickets[i]) begin
        result = cl[fenced].results[tickets[i]];
        if (result.kind != END_DATA || result.ended >= fence_at) continue;
        if (fence_at - result.ended <= OWNER_UPDATE_NEAR) near++;
        ticket = cl[reader].read_shared(lines[i]);
        wait_done(reader, ticket);
        expect_result(reader, ticket, END_ERROR, GRANT_I, ERR_POISON);
      end

      // Software unfences the requester, which joins again
      do begin
        reg_write(REG_UNFENCE, 32'(fenced));
        read_coh_state(fenced, state);
        if (state != COH_FIELD_IDLE) cycles(64);
        if (cycle - snoop_start > 100000) fail("requester not unfenced");
      end while (state != COH_FIELD_IDLE);
      join_clusters(1 << fenced);
    end

    if (near == 0) fail("no CompAck went out just before a fence");
    $display("OWNER_UPDATE near %0d", near);
    wait_quiet();
    pass();
  endtask

  // ==========================================================================
  // Fence as a victim is chosen
  // ==========================================================================

  localparam int VICTIM_FENCE_ATTEMPTS = 6;
  localparam int VICTIM_FENCE_SETS     = 32;
  localparam int VICTIM_FENCE_LEAD     = 190;
  localparam int VICTIM_FENCE_BATCH    = 8;

  // The fenced cluster holds every way of a run of sets E. Its data for a
  // snoop of another line never comes, and the other clusters miss in those
  // sets back to back until the fence, so each miss back-invalidates one of
  // its lines. A victim chosen just before the fence must still leave its
  // line poisoned, so every line the cluster held at the fence answers
  // error 8 afterwards, as the reference model requires.
  task automatic test_case_fence_victim_owner();
    line_key_t owned[$];
    line_key_t misses[$];
    line_key_t other;
    int        tickets[$];
    int        readers[$];
    int        fenced;
    int        reader;
    int        state;
    int        first_set;
    longint    snoop_start;

    need_clusters(2);
    fenced = last_cluster();
    for (int c = 0; c < N_CLUSTERS; c++) if (c != fenced) readers.push_back(c);
    make_pool(1, 4);
    reg_write(REG_TIMEOUT, 32'd256);
    u_mem.latency_min = 4;
    u_mem.latency_max = 4;
    cl[fenced].cache_lines = VICTIM_FENCE_SETS * SF_WAYS + 8;
    foreach (readers[i]) cl[readers[i]].cache_lines = VICTIM_FENCE_SETS + 8;
    join_clusters(CL_ALL);

    for (int attempt = 0; attempt < VICTIM_FENCE_ATTEMPTS; attempt++) begin
      owned.delete();
      misses.delete();
      tickets.delete();
      first_set = 16 + attempt * VICTIM_FENCE_SETS;
      for (int s = 0; s < VICTIM_FENCE_SETS; s++) begin
        for (int way = 0; way < SF_WAYS; way++) owned.push_back(line_at(first_set + s, way));
        misses.push_back(line_at(first_set + s, SF_WAYS + 1));
      end
      other = line_at(8 + attempt, 1);

      // Every way of the sets held E, and one line held M
      foreach (owned[i]) begin
        while (cl[fenced].txns.size() >= VICTIM_FENCE_BATCH) cycles(1);
        tickets.push_back(cl[fenced].read_unique(owned[i], 1'b0));
      end
      foreach (tickets[i]) begin
        wait_done(fenced, tickets[i]);
        expect_result(fenced, tickets[i], END_DATA, GRANT_UC);
      end
      tickets.delete();
      do_request(fenced, REQ_READ_UNIQUE, other, END_DATA, GRANT_UC, 1'b1);
      cl[fenced].missing_data_pct = 100;
      void'(cl[readers[0]].read_shared(other));
      snoop_start = cycle;

      // Misses back to back until the fence
      cycles(VICTIM_FENCE_LEAD + attempt);
      foreach (misses[i]) begin
        reader = readers[i % readers.size()];
        while (cl[reader].req_q.size() > 1 && cl[fenced].fences == attempt) cycles(1);
        if (cl[fenced].fences != attempt) break;
        void'(cl[reader].read_shared(misses[i]));
        cycles(1);
      end
      while (cl[fenced].fences == attempt) begin
        cycles(1);
        if (cycle - snoop_start > 4096) fail("owner not fenced after its missing snoop data");
      end
      cl[fenced].missing_data_pct = 0;
      wait_walk_done();
      foreach (readers[i]) wait_idle(1 << readers[i]);

      // The reference model checks every outcome
      foreach (owned[i]) begin
        reader = readers[i % readers.size()];
        while (cl[reader].txns.size() >= VICTIM_FENCE_BATCH) cycles(1);
        tickets.push_back(cl[reader].read_shared(owned[i]));
      end
      foreach (tickets[i]) wait_done(readers[i % readers.size()], tickets[i]);

      // Software unfences the owner, which joins again
      do begin
        reg_write(REG_UNFENCE, 32'(fenced));
        read_coh_state(fenced, state);
        if (state != COH_FIELD_IDLE) cycles(64);
        if (cycle - snoop_start > 100000) fail("owner not unfenced");
      end while (state != COH_FIELD_IDLE);
      join_clusters(1 << fenced);
    end

    wait_quiet();
    pass();
  endtask
