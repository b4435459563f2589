// ============================================================================
// cghn_tests_logreview.svh : timeout lines, same-tick causes, bad data lines
// ============================================================================

  // ==========================================================================
  // Settings
  // ==========================================================================

  // Tick of the short timeout, and the leads of the credit sweep, in cycles
  // from the UD grant to the fall of coh_ack
  localparam int TIMED_TICK  = LOG_TIMEOUT_SHORT / 8;
  localparam int TIMED_LEADS = TIMED_TICK + 2;

  // Tick at the reset value of TIMEOUT
  localparam int TIMED_RESET_TICK = 1024 / 8;

  // Fixed memory latency, so that a read's data waits from the same cycle
  // of the tick in every round
  localparam int TIMED_MEMORY = 8;

  // Cycles from the first request of a round to the one that is granted UD.
  // The UD grant then waits from a later tick than the wait that times out.
  localparam int TIMED_READ_GAP    = 2 * TIMED_TICK;
  localparam int TIMED_UPGRADE_GAP = 4 * TIMED_TICK;

  // Cycles for a read's data to reach the home
  localparam int TIMED_DATA_WAIT = 64;

  // Snoop filter sets of the lines
  localparam int TIMED_SWEEP_SET   = 120;
  localparam int TIMED_TICK_SET    = 170;
  localparam int BAD_DATA_SET      = 20;
  localparam int BAD_DATA_READ_SET = 40;

  // Refused flits of each cluster while bad write data waits for the log,
  // and the reads that may take its tracker entry. The entries they can
  // make stay below the 16 of the log.
  localparam int BAD_DATA_FLOOD = 6;
  localparam int BAD_DATA_READS = 4;

  // Latest start of those reads after the data, and the cycles for which
  // their CompAcks are kept back
  localparam int BAD_DATA_DELAYS   = 10;
  localparam int BAD_DATA_ACK_HOLD = 100;

  // ==========================================================================
  // Port events
  // ==========================================================================

  // Of the watched cluster: coh_ack fall, first UD grant and first DAT or
  // RSP credit pulse
  int        timed_cluster = -1;
  bit        timed_ack_high;
  longint    timed_fall;
  longint    timed_grant;
  longint    timed_pulse;

  // Of the reading cluster: the line of each tracker index in its CompData
  int        bad_data_reader = -1;
  line_key_t bad_data_taken[int];

  always @(posedge clk) begin
    if (timed_cluster >= 0) begin
      if (timed_grant < 0 &&
          ((hn_cl_dat_valid[timed_cluster] === 1'b1 &&
            hn_cl_dat_flit[timed_cluster].grant == GRANT_UD) ||
           (hn_cl_rsp_valid[timed_cluster] === 1'b1 &&
            hn_cl_rsp_flit[timed_cluster].op == RSP_COMP &&
            hn_cl_rsp_flit[timed_cluster].grant == GRANT_UD))) begin
        timed_grant = cycle;
      end
      if (timed_pulse < 0 &&
          (cl_hn_dat_credit[timed_cluster] === 1'b1 ||
           cl_hn_rsp_credit[timed_cluster] === 1'b1)) begin
        timed_pulse = cycle;
      end
      if (timed_ack_high && hn_cl_coh_ack[timed_cluster] !== 1'b1 && timed_fall < 0) begin
        timed_fall = cycle;
      end
      timed_ack_high = hn_cl_coh_ack[timed_cluster] === 1'b1;
    end
    if (bad_data_reader >= 0 && hn_cl_dat_valid[bad_data_reader] === 1'b1 &&
        hn_cl_dat_flit[bad_data_reader].beat == 1'b0 &&
        cl[bad_data_reader].txns.exists(int'(hn_cl_dat_flit[bad_data_reader].txn_id))) begin
      bad_data_taken[int'(hn_cl_dat_flit[bad_data_reader].trk_idx)] =
          cl[bad_data_reader].txns[int'(hn_cl_dat_flit[bad_data_reader].txn_id)].line;
    end
  end

  // ==========================================================================
  // Helpers
  // ==========================================================================

  function automatic void timed_watch(int cluster);
    timed_cluster  = cluster;
    timed_ack_high = hn_cl_coh_ack[cluster] === 1'b1;
    timed_fall     = -1;
    timed_grant    = -1;
    timed_pulse    = -1;
  endfunction

  // Test steps change the cluster models between clock edges
  task automatic timed_align(int period, int phase);
    do @(negedge clk); while (cycle % period != phase);
  endtask

  task automatic timed_until(longint at);
    do @(negedge clk); while (cycle < at);
  endtask

  // As log_expect_entry, with word 1 any of the lines
  function automatic void review_expect_entry_among(string what, logic [31:0] word0,
                                                logic [31:0] word1, synd_src_e source, err_e err,
                                                int cluster, int ident, line_key_t lines[$]);
    log_expect_line_among(what, word1, lines);
    log_expect_fields(what, word0, source, err, cluster, ident);
  endfunction

  // Syndrome entries of a cluster once every entry made has been logged
  task automatic log_settled_entries(int cluster, output logic [31:0] word0[$],
                                    output logic [31:0] word1[$]);
    logic [31:0] words[$];
    logic [31:0] status;
    cycles(SYND_SETTLE + 8);
    reg_read(REG_STATUS, status);
    if (status[STATUS_SYND_OVERFLOW]) fail("the syndrome log overflowed, so entries may be lost");
    drain_syndromes(words);
    log_entries_of(words, cluster, word0, word1);
  endtask

  // ==========================================================================
  // UD grant in the cycle of a credit timeout
  // ==========================================================================

  // One round. F's first request waits for a downstream credit that never
  // comes: the Comp of a CleanShared of line A for an RSP credit, or, with
  // upgrade set, the CompData of a ReadShared of line A for a DAT credit.
  // Two ticks later F's second request is granted UD on line B, which H or
  // F owns: a ReadUnique whose CompData UD waits for DAT credits, or an
  // Upgrade of F's O line whose Comp UD waits for an RSP credit. F returns
  // the credits of the grant at credit_at cycles after the round starts,
  // or never when it is negative, and keeps coh_req high. The fence unit's
  // entries carry bit 10 alone and line A. Offsets are from the start.
  task automatic timed_ud_round(bit upgrade, int round, longint credit_at, output longint fall,
                                output longint grant, output longint pulse);
    line_key_t waited;
    line_key_t granted;
    int        fenced;
    int        holder;
    int        count;
    longint    start;
    string     what;
    string     waits;
    string     grants;
    fenced  = last_cluster();
    holder  = 0;
    waits   = "RSP";
    grants  = "as CompData";
    if (upgrade) begin
      waits  = "DAT";
      grants = "as a Comp";
    end
    waited  = line_at(TIMED_SWEEP_SET + 2 * round, 0);
    granted = line_at(TIMED_SWEEP_SET + 2 * round + 1, 0);
    if (!cl[fenced].joined()) log_rejoin(fenced);

    // Owner of line B, and F's downstream credits
    if (upgrade) begin
      cl[fenced].dat_owed = 2;
      start = cycle;
      while (cl[fenced].dat_avail != 2) begin
        cycles(1);
        if (cycle - start > 100) fail("two DAT credits of the fenced cluster not returned");
      end
      cl[fenced].credit_pct = 0;
      do_request(fenced, REQ_READ_UNIQUE, granted, END_DATA, GRANT_UC, 1'b1);
      do_request(holder, REQ_READ_SHARED, granted, END_DATA, GRANT_SC);
      expect_state(fenced, granted, CL_O);
      wait_quiet();
      cl[fenced].snp_owed = 0;
      cl[fenced].rsp_owed = 0;
      cl[fenced].dat_owed = 0;
      if (cl[fenced].dat_avail != 0 || cl[fenced].rsp_avail != 0) begin
        fail("the home still holds DAT or RSP credits of the fenced cluster");
      end
    end else begin
      do_request(holder, REQ_READ_UNIQUE, granted, END_DATA, GRANT_UC, 1'b1);
      wait_quiet();
    end

    // Both requests from one cycle of the tick, and the credits
    count = cl[fenced].fences + 1;
    timed_watch(fenced);
    timed_align(TIMED_TICK, 0);
    start = cycle;
    if (upgrade) begin
      void'(cl[fenced].read_shared(waited));
      timed_until(start + TIMED_UPGRADE_GAP);
      void'(cl[fenced].upgrade(granted));
    end else begin
      void'(cl[fenced].request(REQ_CLEAN_SHARED, waited));
      timed_until(start + TIMED_READ_GAP);
      void'(cl[fenced].read_unique(granted));
    end
    if (credit_at >= 0) begin
      timed_until(start + credit_at);
      if (upgrade) begin
        cl[fenced].rsp_owed   = 1;
        cl[fenced].credit_pct = 100;
      end else begin
        cl[fenced].dat_owed = 2;
      end
    end
    wait_fenced_again(fenced, count);
    cl[fenced].credit_pct = 100;
    cycles(2);
    timed_cluster = -1;
    fall  = timed_fall < 0 ? -1 : timed_fall - start;
    grant = timed_grant < 0 ? -1 : timed_grant - start;
    pulse = timed_pulse < 0 ? -1 : timed_pulse - start;
    $display("TIMED %s wait, round %0d: credit at %0d, pulse %0d, UD grant %0d, coh_ack fall %0d",
             waits, round, credit_at, pulse, grant, fall);
    if (fall < 0) fail($sformatf("round %0d: the fall of coh_ack was not seen", round));

    what = $sformatf({"%s credit wait of line %h, UD grant of line %h %s in round %0d (grant ",
                      "%0d cycles before the fall of coh_ack)"}, waits, waited, granted, grants,
                     round, grant < 0 ? -1 : fall - grant);
    log_check_fence_pair(what, fenced, LOG_WAIT_CREDIT, waited);

    // The unique grants left their lines poisoned
    do_request(holder, REQ_MAKE_INVALID, granted, END_COMP);
    if (upgrade) do_request(holder, REQ_MAKE_INVALID, waited, END_COMP);
    wait_quiet();
  endtask

  // The tick's phase is not seen at the ports. Every round starts on the
  // same cycle modulo the tick, which keeps the phase while the tick runs
  // freely after the TIMEOUT write. A round without credits gives the fall of
  // coh_ack, one with early credits the delay from the credit to the grant,
  // and the rounds after those put the grant 1 to TIMED_LEADS cycles ahead
  // of that fall, one cycle apart, which covers a whole tick.
  task automatic timed_ud_sweep(bit upgrade, ref int round);
    longint fall;
    longint first_fall;
    longint grant;
    longint pulse;
    longint delay;
    longint early;
    timed_ud_round(upgrade, round++, -1, first_fall, grant, pulse);
    if (grant >= 0) fail("a UD grant reached the cluster with no credit returned");

    early = first_fall - 3 * TIMED_TICK;
    timed_ud_round(upgrade, round++, early, fall, grant, pulse);
    if (grant < 0) fail("no UD grant reached the cluster with credits returned early");
    delay = grant - early;

    for (int lead = TIMED_LEADS; lead >= 1; lead--) begin
      timed_ud_round(upgrade, round++, first_fall - lead - delay, fall, grant, pulse);
    end
  endtask

  task automatic test_log_fence_credit_ud();
    int fenced;
    int round;
    need_clusters(2);
    fenced = last_cluster();
    reg_write(REG_TIMEOUT, 32'(LOG_TIMEOUT_SHORT));
    u_mem.fixed_latency = 1'b1;
    u_mem.fixed_cycles  = TIMED_MEMORY;
    cl[fenced].rsp_credits = 0;
    cl[fenced].dat_credits = 0;
    join_clusters(CL_ALL);

    round = 0;
    timed_ud_sweep(1'b0, round);
    timed_ud_sweep(1'b1, round);
    wait_quiet();
    pass();
  endtask

  // ==========================================================================
  // Causes that time out in one tick
  // ==========================================================================

  function automatic bit timed_is_snoop_entry(logic [31:0] word0, logic [31:0] word1, int trk,
                                              line_key_t line);
    return word0[31:28] == SYN_TIMEOUT && int'(word0[19:8]) == trk && word1 == 32'(line);
  endfunction

  // The entries of a fence for an unanswered snoop and an RSP credit wait.
  // The snoop engine logs a timeout of its own only if the snoop timed out
  // before the fence ended it, and the fence unit logs a timeout entry only
  // for a wait other than a snoop. An entry of each therefore means that
  // both waits timed out in one tick. Returns whether they did.
  function automatic bit timed_check_snoop_credit(string what, logic [31:0] word0[$],
                                                  logic [31:0] word1[$], int cluster,
                                                  int snoop_trk, line_key_t snooped,
                                                  line_key_t waited);
    int        timeouts[$];
    int        fence;
    int        fences;
    int        unit;
    line_key_t both[$];
    fence  = -1;
    fences = 0;
    foreach (word0[i]) begin
      case (word0[i][31:28])
        SYN_TIMEOUT: timeouts.push_back(i);
        SYN_FENCE: begin
          fence = i;
          fences++;
        end
        default: fail($sformatf("%s: entry %h %h of cluster %0d", what, word0[i], word1[i],
                                cluster));
      endcase
    end
    if (fences != 1 || timeouts.size() == 0 || timeouts.size() > 2) begin
      fail($sformatf("%s: %0d timeout and %0d fence entries of cluster %0d", what,
                     timeouts.size(), fences, cluster));
    end

    // Snoop wait alone
    if (timeouts.size() == 1 && int'(word0[fence][19:8]) == LOG_WAIT_SNOOP &&
        timed_is_snoop_entry(word0[timeouts[0]], word1[timeouts[0]], snoop_trk, snooped)) begin
      log_expect_entry({what, ", fence entry of the snoop wait"}, word0[fence], word1[fence],
                       SYN_FENCE, ERR_NONE, cluster, LOG_WAIT_SNOOP, snooped);
      return 1'b0;
    end

    // RSP credit wait alone
    if (timeouts.size() == 1) begin
      if (timeouts[0] > fence) fail({what, ": the timeout entry follows the fence entry"});
      log_expect_entry({what, ", timeout entry of the credit wait"}, word0[timeouts[0]],
                       word1[timeouts[0]], SYN_TIMEOUT, ERR_NONE, cluster, LOG_WAIT_CREDIT,
                       waited);
      log_expect_entry({what, ", fence entry of the credit wait"}, word0[fence], word1[fence],
                       SYN_FENCE, ERR_NONE, cluster, LOG_WAIT_CREDIT, waited);
      return 1'b0;
    end

    // Both, in one tick. The fence unit's timeout entry comes before its
    // fence entry, and the snoop engine's may come anywhere.
    unit = -1;
    for (int k = 1; k >= 0 && unit < 0; k--) begin
      if (timed_is_snoop_entry(word0[timeouts[1-k]], word1[timeouts[1-k]], snoop_trk, snooped) &&
          timeouts[k] < fence) begin
        unit = timeouts[k];
      end
    end
    if (unit < 0) begin
      fail($sformatf({"%s: two timeout entries of cluster %0d, and no pair of a snoop engine ",
                      "entry (tracker index %0d) and a fence unit entry ahead of the fence entry"},
                     what, cluster, snoop_trk));
    end
    both = '{snooped, waited};
    review_expect_entry_among({what, ", fence unit's timeout entry after the snoop engine's ",
                           "(both waits timed out in one tick)"}, word0[unit], word1[unit],
                          SYN_TIMEOUT, ERR_NONE, cluster, LOG_WAIT_SNOOP | LOG_WAIT_CREDIT, both);
    review_expect_entry_among({what, ", fence entry after the snoop engine's timeout entry ",
                           "(both waits timed out in one tick)"}, word0[fence], word1[fence],
                          SYN_FENCE, ERR_NONE, cluster, LOG_WAIT_SNOOP | LOG_WAIT_CREDIT, both);
    return 1'b1;
  endfunction

  // F owns a line dirty, and F has no RSP credits. In one cycle H reads the
  // line, so that F gets a snoop that it leaves unanswered, and F sends a
  // CleanShared of a line nobody holds, whose Comp waits for an RSP credit.
  task automatic timed_snoop_credit_round(int round, int phase, output bit same_tick);
    line_key_t   snooped;
    line_key_t   waited;
    int          fenced;
    int          reader;
    int          ticket;
    int          count;
    logic [31:0] word0[$];
    logic [31:0] word1[$];
    fenced  = last_cluster();
    reader  = 0;
    snooped = line_at(TIMED_TICK_SET + 2 * round, 0);
    waited  = line_at(TIMED_TICK_SET + 2 * round + 1, 0);
    if (!cl[fenced].joined()) log_rejoin(fenced);

    do_request(fenced, REQ_READ_UNIQUE, snooped, END_DATA, GRANT_UC, 1'b1);
    wait_quiet();
    count = cl[fenced].fences + 1;
    cl[fenced].missing_snoop_pct = 100;
    log_watch     = fenced;
    log_snoop_trk = -1;
    timed_align(TIMED_RESET_TICK, phase);
    ticket = cl[reader].read_shared(snooped);
    void'(cl[fenced].request(REQ_CLEAN_SHARED, waited));
    wait_done(reader, ticket);
    expect_result(reader, ticket, END_ERROR, GRANT_I, ERR_POISON);
    wait_fenced_again(fenced, count);
    log_watch = -1;
    if (log_snoop_trk < 0 || log_snoop_line != snooped) fail("no snoop of the line reached F");

    log_settled_entries(fenced, word0, word1);
    same_tick = timed_check_snoop_credit(
        $sformatf("snoop of line %h and RSP credit wait of line %h, round %0d", snooped, waited,
                  round), word0, word1, fenced, log_snoop_trk, snooped, waited);
    $display("TIMED snoop and credit round %0d, phase %0d: same tick %0d", round, phase,
             same_tick);

    do_request(reader, REQ_MAKE_INVALID, snooped, END_COMP);
    wait_quiet();
  endtask

  // F has no RSP or DAT credits. The CompData of its ReadShared waits for
  // DAT credits. In one cycle F returns two DAT credits and sends a
  // CleanShared of a line nobody holds, whose Comp waits for an RSP credit,
  // and F never sends the read's CompAck. Both waits start within a few
  // cycles.
  task automatic timed_ack_credit_round(int round, int phase, output bit same_tick);
    line_key_t   read_line;
    line_key_t   waited;
    line_key_t   lines[$];
    int          fenced;
    int          other;
    int          ticket;
    int          count;
    int          dropped;
    int          ident;
    string       what;
    logic [31:0] word0[$];
    logic [31:0] word1[$];
    fenced    = last_cluster();
    other     = 0;
    read_line = line_at(TIMED_TICK_SET + 2 * round, 0);
    waited    = line_at(TIMED_TICK_SET + 2 * round + 1, 0);
    if (!cl[fenced].joined()) log_rejoin(fenced);

    count = cl[fenced].fences + 1;
    hold_srsp(fenced);
    ticket = cl[fenced].read_shared(read_line);
    cycles(TIMED_DATA_WAIT);
    timed_align(TIMED_RESET_TICK, phase);
    cl[fenced].dat_owed = 2;
    void'(cl[fenced].request(REQ_CLEAN_SHARED, waited));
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
    wait_fenced_again(fenced, count);

    // The fence unit's timeout entry, then its fence entry, with the bits
    // of the waits that timed out in that tick
    log_settled_entries(fenced, word0, word1);
    what = $sformatf("CompAck wait of line %h and RSP credit wait of line %h, round %0d",
                     read_line, waited, round);
    if (word0.size() != 2) begin
      fail($sformatf("%s: %0d entries of cluster %0d, expected a timeout and a fence entry",
                     what, word0.size(), fenced));
    end
    ident = int'(word0[1][19:8]);
    case (ident)
      LOG_WAIT_DATA:                   lines = '{read_line};
      LOG_WAIT_CREDIT:                 lines = '{waited};
      LOG_WAIT_DATA | LOG_WAIT_CREDIT: lines = '{read_line, waited};
      default: begin
        fail($sformatf("%s: fence entry %h %h, expected identifier bits 9, 10 or both", what,
                       word0[1], word1[1]));
      end
    endcase
    review_expect_entry_among({what, ", timeout entry"}, word0[0], word1[0], SYN_TIMEOUT, ERR_NONE,
                          fenced, ident, lines);
    review_expect_entry_among({what, ", fence entry"}, word0[1], word1[1], SYN_FENCE, ERR_NONE,
                          fenced, ident, lines);
    same_tick = ident == (LOG_WAIT_DATA | LOG_WAIT_CREDIT);
    $display("TIMED CompAck and credit round %0d, phase %0d: identifier %h", round, phase,
             ident);

    // The UC grant left the line poisoned
    do_request(other, REQ_MAKE_INVALID, read_line, END_COMP);
    wait_quiet();
  endtask

  // Each pair of waits is met twice, half a tick apart at the reset value
  // of TIMEOUT. Waits that start within a few cycles can straddle a tick
  // in one round at most, so at least one round has both time out in one
  // tick. For the snoop the log shows which round that was.
  task automatic test_log_fence_same_tick();
    int fenced;
    int round;
    int together;
    bit same_tick;
    need_clusters(2);
    fenced = last_cluster();
    cl[fenced].rsp_credits = 0;
    join_clusters(CL_ALL);

    round    = 0;
    together = 0;
    for (int i = 0; i < 2; i++) begin
      timed_snoop_credit_round(round++, i * TIMED_RESET_TICK / 2, same_tick);
      together += same_tick;
    end
    if (together == 0) fail("the snoop and RSP credit waits never timed out in one tick");

    cl[fenced].dat_credits = 0;
    together = 0;
    for (int i = 0; i < 2; i++) begin
      timed_ack_credit_round(round++, i * TIMED_RESET_TICK / 2, same_tick);
      together += same_tick;
    end
    if (together == 0) begin
      fail({"no fence of the CompAck and RSP credit rounds carried bits 9 and 10, although ",
            "the waits start a few cycles apart and the rounds half a tick apart"});
    end
    wait_quiet();
    pass();
  endtask

  // ==========================================================================
  // Line of bad write data
  // ==========================================================================

  // F shares a line that H owns in O and writes it back with clean data,
  // which is not written, and sends both beats twice, back to back. The
  // second pair is bad write data. The ingress may refuse its beats, each
  // with the flit header in word 1, or the tracker may log both at once
  // with the line of its tracker entry.
  //
  // With busy set both clusters send bad CompAcks and refused SRSP flits in
  // the same cycles, so that the log is busy, and delay cycles after the
  // data H sends reads that can take the freed tracker entry. H keeps their
  // CompAcks back for a while, so the reads hold their entries. F's own bad
  // CompAck entries may then be waiting when the bad data comes, and the
  // specification can be read to let the tracker drop the data's entry in
  // that case, so a busy round does not require one.
  task automatic bad_data_round(bit busy, int round, int delay);
    line_key_t   line;
    line_key_t   taken;
    int          sender;
    int          owner;
    int          ticket;
    int          trk;
    int          tracker;
    int          refused;
    int          tickets[$];
    bit          header;
    string       what;
    string       later;
    wdat_item_t  beats[$];
    logic [31:0] headers[$];
    logic [31:0] word0[$];
    logic [31:0] word1[$];
    sender = last_cluster();
    owner  = 0;
    line   = line_at(BAD_DATA_SET + round, 0);

    do_request(owner, REQ_READ_UNIQUE, line, END_DATA, GRANT_UC, 1'b1);
    do_request(sender, REQ_READ_SHARED, line, END_DATA, GRANT_SC);
    expect_state(owner, line, CL_O);
    expect_state(sender, line, CL_S);
    wait_quiet();

    // Both beats wait behind the withheld credits and are queued again
    hold_wdat(sender);
    ticket = cl[sender].write_back(line);
    wait_done(sender, ticket);
    expect_result(sender, ticket, END_GRANT);
    foreach (cl[sender].wdat_q[i]) begin
      if (cl[sender].wdat_q[i].line == line) beats.push_back(cl[sender].wdat_q[i]);
    end
    if (beats.size() != BEATS) fail($sformatf("%0d beats of the write-back queued", beats.size()));
    trk = int'(beats[0].flit.trk_idx);
    foreach (beats[i]) begin
      wdat_item_t copy;
      copy             = beats[i];
      copy.wb_last     = 1'b0;
      copy.bad_sources = 0;
      cl[sender].wdat_q.push_back(copy);
      headers.push_back(32'(copy.flit[$bits(wdat_flit_t)-1:DATA_W]));
    end

    // Refusals of both clusters, the data, then the reads
    @(negedge clk);
    if (busy) begin
      bad_data_taken.delete();
      bad_data_reader = owner;
      for (int k = 0; k < BAD_DATA_FLOOD; k++) begin
        if (k % 2 == 0) begin
          log_send_comp_ack(sender, trk_t'((trk + TRK_DEPTH / 2 + k) % TRK_DEPTH));
          log_send_comp_ack(owner, trk_t'(TRK_DEPTH - 1 - k));
        end else begin
          cl[sender].refuse_srsp(trk_t'((trk + k) % TRK_DEPTH), k % 4 == 1);
          cl[owner].refuse_srsp(trk_t'((trk + k) % TRK_DEPTH), k % 4 == 3);
        end
      end
    end
    release_wdat(sender);
    if (busy) begin
      repeat (delay) @(negedge clk);
      for (int k = 0; k < BAD_DATA_READS; k++) begin
        line_key_t read_line;
        read_line = line_at(BAD_DATA_READ_SET + BAD_DATA_READS * round + k, 0);
        tickets.push_back(cl[owner].read_shared(read_line));
      end
      while (cl[owner].srsp_q.size() != 0) @(negedge clk);
      hold_srsp(owner);
      foreach (tickets[i]) begin
        wait_done(owner, tickets[i]);
        expect_result(owner, tickets[i], END_DATA, GRANT_UC);
      end
      cycles(BAD_DATA_ACK_HOLD);
      release_srsp(owner);
    end
    wait_quiet();
    bad_data_reader = -1;

    // Bad write data entries of F, among the entries of the refusals
    log_settled_entries(sender, word0, word1);
    taken = bad_data_taken.exists(trk) ? bad_data_taken[trk] : '0;
    what  = $sformatf("second pair of write data of line %h, tracker index %0d", line, trk);
    later = "";
    if (busy) begin
      what = $sformatf("%s, busy log, reads %0d cycles after the data", what, delay);
      if (bad_data_taken.exists(trk)) begin
        $display("BAD_DATA round %0d: tracker index %0d taken by the read of line %h", round, trk,
                 taken);
        later = " (the line of the read that took the entry later)";
      end
    end
    tracker = 0;
    refused = 0;
    foreach (word0[i]) begin
      if (word0[i][31:28] != SYN_BAD_WDAT) begin
        if (!busy) fail($sformatf("%s: entry %h %h of cluster %0d", what, word0[i], word1[i],
                                  sender));
        continue;
      end
      if (word0[i][27:24] != ERR_ILLEGAL || int'(word0[i][19:8]) != trk) begin
        fail($sformatf("%s: bad write data entry %h %h, expected error 7 and identifier %h",
                       what, word0[i], word1[i], trk));
      end
      header = 1'b0;
      foreach (headers[h]) if (word1[i] == headers[h]) header = 1'b1;
      if (header) begin
        refused++;
        continue;
      end
      tracker++;
      if (word1[i] != 32'(line)) begin
        if (word1[i] != 32'(taken)) later = "";
        fail($sformatf("%s: the tracker's entry %h %h carries word 1 %h%s, expected line %h",
                       what, word0[i], word1[i], word1[i], later, line));
      end
    end
    if (!busy && tracker + refused == 0) fail($sformatf("%s: no bad write data entry", what));
    if (tracker > 1) fail($sformatf("%s: %0d tracker entries, expected one", what, tracker));
  endtask

  // The idle round, then busy rounds whose reads leave one cycle later each
  task automatic test_log_bad_wdat_line();
    int round;
    need_clusters(2);
    cl[last_cluster()].wb_shared_on = 1'b1;
    u_mem.fixed_latency = 1'b1;
    u_mem.fixed_cycles  = TIMED_MEMORY;
    join_clusters(CL_ALL);
    round = 0;
    bad_data_round(1'b0, round++, 0);
    for (int delay = 0; delay <= BAD_DATA_DELAYS; delay++) begin
      bad_data_round(1'b1, round++, delay);
    end
    wait_quiet();
    pass();
  endtask
