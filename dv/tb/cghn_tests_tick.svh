// ============================================================================
// cghn_tests_tick.svh : causes of waits that time out at one tick
// ============================================================================

  // ==========================================================================
  // Settings
  // ==========================================================================

  // TIMEOUT at its reset value, its tick, and the ticks from the tick that
  // follows a wait's start to its timeout
  localparam int TICK_TIMEOUT = 1024;
  localparam int TICK_PERIOD  = TICK_TIMEOUT / 8;
  localparam int TICK_AGE     = 7;

  // The specification gives no phase for the tick. The ports show a tick
  // in the cycle in which the logic leaves reset, two cycles after rst_n
  // rises (section 10), and every TICK_PERIOD cycles after it, and no test
  // here writes TIMEOUT. A case whose fence does not follow the tick that
  // it aims at fails.
  localparam int TICK_RELEASE = 2;

  // Offsets of the waits' starts from the tick before them
  localparam int TICK_MID   = 66;
  localparam int TICK_LATE  = 98;
  localparam int TICK_EARLY = 34;

  // Cycles that a start keeps from either tick of its interval, and the
  // latest fall of coh_ack after the tick of the timeout
  localparam int TICK_MARGIN    = 16;
  localparam int TICK_FALL_LATE = 8;

  // Memory latency, and the cycles from a ReadShared on REQ to the last
  // beat of its CompData on an idle block
  localparam int TICK_MEMORY    = 20;
  localparam int TICK_READ_LEAD = 33;

  // RSP credits that F grants at its join and never returns
  localparam int TICK_RSP_CREDITS = 4;

  // Snoop filter sets of the lines
  localparam int TICK_SET         = 40;
  localparam int TICK_REFUSED_SET = 48;
  localparam int TICK_SPARE_SET   = 56;

  // ==========================================================================
  // Port events
  // ==========================================================================

  // First cycle with rst_n high after the last reset
  longint    tick_release = -1;
  bit        tick_rst_high;

  // Last event of each cluster at its ports
  longint    tick_req     [N_CLUSTERS];
  longint    tick_beat0   [N_CLUSTERS];
  longint    tick_beat1   [N_CLUSTERS];
  longint    tick_grant   [N_CLUSTERS];
  longint    tick_snoop   [N_CLUSTERS];
  int        tick_snoop_trk [N_CLUSTERS];
  snp_op_e   tick_snoop_op  [N_CLUSTERS];
  line_key_t tick_snoop_line[N_CLUSTERS];

  always @(posedge clk) begin
    if (rst_n === 1'b1 && !tick_rst_high) tick_release = cycle;
    tick_rst_high = rst_n === 1'b1;
    for (int c = 0; c < N_CLUSTERS; c++) begin
      if (cl_hn_req_valid[c] === 1'b1) tick_req[c] = cycle;
      if (hn_cl_dat_valid[c] === 1'b1) begin
        if (hn_cl_dat_flit[c].beat == 1'b0) tick_beat0[c] = cycle;
        else tick_beat1[c] = cycle;
      end
      if (hn_cl_rsp_valid[c] === 1'b1 && hn_cl_rsp_flit[c].op == RSP_WR_GRANT) begin
        tick_grant[c] = cycle;
      end
      if (hn_cl_snp_valid[c] === 1'b1) begin
        tick_snoop[c]      = cycle;
        tick_snoop_trk[c]  = int'(hn_cl_snp_flit[c].trk_idx);
        tick_snoop_op[c]   = hn_cl_snp_flit[c].op;
        tick_snoop_line[c] = line_of(hn_cl_snp_flit[c].addr);
      end
    end
  end

  // ==========================================================================
  // Tick phase
  // ==========================================================================

  function automatic longint tick_at(int index);
    if (tick_release < 0) fail("the release of rst_n was not seen, so the tick phase is unknown");
    return tick_release + TICK_RELEASE + longint'(index) * TICK_PERIOD;
  endfunction

  // Earliest interval in which a start at offset can still be aimed at
  // from now, with stimulus sent lead cycles ahead of it
  function automatic int tick_interval_for(int offset, longint lead);
    int index;
    index = 0;
    while (tick_at(index) + offset - lead < cycle + 2) index++;
    return index;
  endfunction

  // Returns in the cycle before at, so that a flit queued now is valid on
  // its port in cycle at
  task automatic tick_send_at(longint at, string what);
    if (cycle >= at - 1) begin
      fail($sformatf("%s: aimed at cycle %0d, too late in cycle %0d", what, at, cycle));
    end
    do @(negedge clk); while (cycle < at - 1);
  endtask

  // Two cycles for the port events of a flit just queued to be recorded
  task automatic tick_settle();
    repeat (2) @(negedge clk);
  endtask

  // A wait that starts at its port event in cycle at lies in the interval
  // given, clear of both of its ticks
  function automatic void tick_expect_start(string what, longint at, int index);
    longint from;
    from = tick_at(index);
    if (at - from < TICK_MARGIN || from + TICK_PERIOD - at < TICK_MARGIN) begin
      fail($sformatf({"%s starts in cycle %0d, %0d cycles after the tick at %0d, outside the ",
                      "interval from %0d to %0d that the case is aimed at"}, what, at, at - from,
                     from, from + TICK_MARGIN, from + TICK_PERIOD - TICK_MARGIN));
    end
  endfunction

  // F falls out of coherency just after the tick at which waits started in
  // the interval given time out. A fall outside that window means that the
  // tick runs at another phase than the one assumed, and the case then
  // tests nothing.
  function automatic void tick_expect_fall(string what, int fenced, int index);
    longint timeout;
    longint fall;
    timeout = tick_at(index + 1 + TICK_AGE);
    fall    = cl[fenced].fence_cycle;
    $display("TICK %s: waits from interval %0d (tick at %0d), timeout tick %0d, coh_ack low from %0d",
             what, index, tick_at(index), timeout, fall);
    if (fall <= timeout || fall > timeout + TICK_FALL_LATE) begin
      fail($sformatf({"%s: coh_ack of cluster %0d fell in cycle %0d, expected within %0d cycles ",
                      "after the timeout tick at %0d of waits that started after the tick at %0d"},
                     what, fenced, fall, TICK_FALL_LATE, timeout, tick_at(index)));
    end
  endfunction

  // ==========================================================================
  // Helpers
  // ==========================================================================

  // F spends its RSP credits on refused requests, each of which takes one
  // with its error response
  task automatic tick_spend_rsp(int fenced, int count, ref line_key_t refused[$]);
    int tickets[$];
    int held;
    held = cl[fenced].rsp_avail;
    for (int i = 0; i < count; i++) begin
      line_key_t line;
      line = line_at(TICK_REFUSED_SET + refused.size(), 0);
      refused.push_back(line);
      tickets.push_back(cl[fenced].request(LOG_REFUSED_OP, line, 1'b0, FAULT_OPCODE));
    end
    foreach (tickets[i]) begin
      wait_done(fenced, tickets[i]);
      expect_result(fenced, tickets[i], END_ERROR, GRANT_I, ERR_OPCODE);
    end
    cycles(4);
    if (cl[fenced].rsp_avail != held - count) begin
      fail($sformatf("the home holds %0d RSP credits of cluster %0d, expected %0d",
                     cl[fenced].rsp_avail, fenced, held - count));
    end
  endtask

  // The request whose error response waits for an RSP credit
  function automatic void tick_refuse(int fenced, line_key_t line, ref line_key_t refused[$]);
    refused.push_back(line);
    void'(cl[fenced].request(LOG_REFUSED_OP, line, 1'b0, FAULT_OPCODE));
  endfunction

  // Waits at the negedge of the cycle in which beat 0 of CompData is valid
  task automatic tick_wait_beat0(int cluster, string what);
    longint start;
    start = cycle;
    do begin
      @(negedge clk);
      if (cycle - start > 1000) fail($sformatf("%s: no CompData reached cluster %0d", what, cluster));
    end while (!(hn_cl_dat_valid[cluster] === 1'b1 && hn_cl_dat_flit[cluster].beat == 1'b0));
  endtask

  // Removes the CompAck that the cluster has queued, and lets its SRSP
  // flits go again
  function automatic void tick_drop_comp_ack(int cluster);
    int dropped;
    dropped = 0;
    for (int i = cl[cluster].srsp_q.size() - 1; i >= 0; i--) begin
      if (cl[cluster].srsp_q[i].is_ack) begin
        cl[cluster].srsp_q.delete(i);
        dropped++;
      end
    end
    if (dropped != 1) fail($sformatf("%0d CompAcks queued, expected 1", dropped));
    release_srsp(cluster);
  endfunction

  function automatic string tick_lines_text(line_key_t lines[$]);
    string text;
    text = "";
    foreach (lines[i]) text = {text, i == 0 ? "" : " or ", $sformatf("%h", lines[i])};
    return text;
  endfunction

  function automatic bit tick_line_among(logic [31:0] word1, line_key_t lines[$]);
    foreach (lines[i]) if (word1 == 32'(lines[i])) return 1'b1;
    return 1'b0;
  endfunction

  // One entry of the fence unit against its source, bits and lines. Returns
  // what is wrong with it, or an empty string.
  function automatic string tick_entry_problem(string name, logic [31:0] word0, logic [31:0] word1,
                                               synd_src_e source, int cluster, int bits,
                                               line_key_t lines[$]);
    logic [23:0] expected;
    string       problem;
    expected = {4'(source), 4'(ERR_NONE), 4'(cluster), 12'(bits)};
    problem  = "";
    if (word0[31:8] != expected) begin
      problem = $sformatf({"%s word 0 %h (source %0d error %0d cluster %0d identifier %h), ",
                           "expected source %0d error 0 cluster %0d identifier %h"}, name, word0,
                          word0[31:28], word0[27:24], word0[23:20], word0[19:8], source, cluster,
                          12'(bits));
    end
    if (!tick_line_among(word1, lines)) begin
      problem = {problem, problem == "" ? "" : ", and ",
                 $sformatf("%s word 1 %h, expected %s", name, word1, tick_lines_text(lines))};
    end
    return problem;
  endfunction

  // F's entries once every entry made has been logged. The fence unit's
  // timeout entry comes before its fence entry, both with error 0, the bits
  // given and the line of one of the waits that timed out. With snoop_trk
  // set the snoop engine's own timeout entry is required as well, with the
  // snoop's tracker index and line. Ingress entries of the refused requests
  // are allowed, and any other entry of F fails. Every fault is gathered
  // into one message.
  task automatic tick_check_log(string what, int fenced, int bits, line_key_t lines[$],
                                line_key_t refused[$], int snoop_trk = -1,
                                line_key_t snooped = '0);
    logic [31:0] word0[$];
    logic [31:0] word1[$];
    int          timeouts[$];
    int          fences[$];
    int          unit;
    int          engine;
    string       problems[$];
    string       message;
    log_settled_entries(fenced, word0, word1);

    foreach (word0[i]) begin
      case (word0[i][31:28])
        SYN_INGRESS: begin
          if (word0[i][27:24] != ERR_OPCODE || !tick_line_among(word1[i], refused)) begin
            problems.push_back($sformatf("ingress entry %h %h names no refused request", word0[i],
                                         word1[i]));
          end
        end
        SYN_TIMEOUT: timeouts.push_back(i);
        SYN_FENCE:   fences.push_back(i);
        default: problems.push_back($sformatf("entry %h %h (source %0d) of cluster %0d", word0[i],
                                              word1[i], word0[i][31:28], fenced));
      endcase
    end

    // Timeout entries: the snoop engine's, and the fence unit's. The snoop
    // engine's is taken from the end, so that the fence unit's ahead of
    // the fence entry is not taken for it when the tracker index equals
    // the bits.
    unit   = -1;
    engine = -1;
    if (snoop_trk >= 0) begin
      for (int k = timeouts.size() - 1; k >= 0 && engine < 0; k--) begin
        if (int'(word0[timeouts[k]][19:8]) == snoop_trk && word1[timeouts[k]] == 32'(snooped) &&
            word0[timeouts[k]][27:24] == ERR_NONE) begin
          engine = timeouts[k];
        end
      end
      if (engine < 0) begin
        problems.push_back($sformatf({"no timeout entry of the snoop engine with tracker index ",
                                      "%0d and line %h"}, snoop_trk, snooped));
      end
    end
    foreach (timeouts[k]) begin
      if (timeouts[k] != engine && unit < 0) unit = timeouts[k];
    end
    if (timeouts.size() != (snoop_trk >= 0 ? 2 : 1)) begin
      problems.push_back($sformatf("%0d timeout entries of cluster %0d, expected %0d",
                                   timeouts.size(), fenced, snoop_trk >= 0 ? 2 : 1));
    end
    if (fences.size() != 1) begin
      problems.push_back($sformatf("%0d fence entries of cluster %0d, expected 1", fences.size(),
                                   fenced));
    end

    // The fence unit's pair
    if (unit >= 0) begin
      message = tick_entry_problem("timeout entry", word0[unit], word1[unit], SYN_TIMEOUT, fenced,
                                   bits, lines);
      if (message != "") problems.push_back(message);
      if (fences.size() != 0 && unit > fences[0]) begin
        problems.push_back("the fence unit's timeout entry follows the fence entry");
      end
    end
    if (fences.size() != 0) begin
      message = tick_entry_problem("fence entry", word0[fences[0]], word1[fences[0]], SYN_FENCE,
                                   fenced, bits, lines);
      if (message != "") problems.push_back(message);
    end

    if (problems.size() != 0) begin
      message = what;
      foreach (problems[i]) message = {message, i == 0 ? ": " : "; ", problems[i]};
      fail(message);
    end
  endtask

  // ==========================================================================
  // CompAck and RSP credit waits
  // ==========================================================================

  // Cluster F (cluster 0) grants four RSP credits at its join and returns
  // none. Four requests with opcode 12 are refused with error 2, and their
  // error responses take the four credits. F then sends a ReadShared of a
  // line nobody holds, aimed so that the last beat of its CompData is valid
  // offset cycles after a tick, and never sends the CompAck. In that cycle
  // F sends a fifth request with opcode 12, whose error response waits for
  // an RSP credit. Both waits time out at one tick, and both entries of the
  // fence unit carry bits 9 and 10. With apart set the fifth request goes a
  // tick later, the CompAck wait times out alone, and both entries carry
  // bit 9 and the read's line.
  task automatic test_log_tick_ack(int offset, bit apart);
    line_key_t read_line;
    line_key_t error_line;
    line_key_t refused[$];
    line_key_t lines[$];
    int        fenced;
    int        other;
    int        ticket;
    int        index;
    int        bits;
    longint    beat;
    longint    sent;
    string     what;
    need_clusters(2);
    fenced     = 0;
    other      = 1;
    read_line  = line_at(TICK_SET, 0);
    error_line = line_at(TICK_SET + 1, 0);
    u_mem.fixed_latency = 1'b1;
    u_mem.fixed_cycles  = TICK_MEMORY;
    cl[fenced].rsp_credits = TICK_RSP_CREDITS;
    join_clusters(CL_ALL);
    spec_wait_credits(fenced);
    cl[fenced].credit_pct = 0;
    tick_spend_rsp(fenced, TICK_RSP_CREDITS, refused);

    // The read, aimed at the offset
    index = tick_interval_for(offset, TICK_READ_LEAD);
    hold_srsp(fenced);
    tick_send_at(tick_at(index) + offset - TICK_READ_LEAD, "ReadShared");
    ticket = cl[fenced].read_shared(read_line);

    // The fifth request with the last beat, or a tick after it
    tick_wait_beat0(fenced, "ReadShared");
    if (!apart) tick_refuse(fenced, error_line, refused);
    wait_done(fenced, ticket);
    expect_result(fenced, ticket, END_DATA, GRANT_UC);
    tick_drop_comp_ack(fenced);
    beat = tick_beat1[fenced];
    if (apart) begin
      tick_send_at(beat + TICK_PERIOD, "request a tick after the CompData");
      tick_refuse(fenced, error_line, refused);
    end
    tick_settle();
    sent = tick_req[fenced];
    what = $sformatf({"CompAck wait of line %h from cycle %0d and RSP credit wait of the error ",
                      "response of line %h from cycle %0d"}, read_line, beat, error_line, sent);
    $display("TICK %s, ticks at %0d and %0d", what, tick_at(index), tick_at(index + 1));
    if (sent != beat + (apart ? TICK_PERIOD : 0)) begin
      fail($sformatf("%s: the request was aimed at cycle %0d", what,
                     beat + (apart ? TICK_PERIOD : 0)));
    end
    tick_expect_start("the CompAck wait", beat, index);
    tick_expect_start("the RSP credit wait", sent, index + int'(apart));

    wait_fenced(fenced, 2 * TICK_TIMEOUT);
    tick_expect_fall(what, fenced, index);
    if (apart) begin
      bits  = LOG_WAIT_DATA;
      lines = '{read_line};
    end else begin
      bits  = LOG_WAIT_DATA | LOG_WAIT_CREDIT;
      lines = '{read_line, error_line};
    end
    tick_check_log(what, fenced, bits, lines, refused);

    // The UC grant left the line poisoned
    do_request(other, REQ_MAKE_INVALID, read_line, END_COMP);
    wait_quiet();
    pass();
  endtask

  // ==========================================================================
  // Snoop and RSP credit waits
  // ==========================================================================

  // F and H share a line SC. H drops it and sends ReadUnique, so F gets a
  // SnpInvalid, which it never answers, and in the cycle the snoop reaches
  // F, F sends a request with opcode 12 whose error response waits for an
  // RSP credit. The lead from H's ReadUnique to the snoop is taken first
  // from the same steps with the roles swapped. The snoop engine logs its
  // own timeout entry, and both entries of the fence unit carry bits 8 and
  // 10.
  task automatic test_log_tick_snoop();
    line_key_t snooped;
    line_key_t error_line;
    line_key_t spare;
    line_key_t refused[$];
    int        fenced;
    int        holder;
    int        ticket;
    int        index;
    longint    lead;
    longint    sent;
    longint    snoop;
    string     what;
    need_clusters(2);
    fenced     = 0;
    holder     = 1;
    snooped    = line_at(TICK_SET, 0);
    error_line = line_at(TICK_SET + 1, 0);
    spare      = line_at(TICK_SPARE_SET, 0);
    u_mem.fixed_latency = 1'b1;
    u_mem.fixed_cycles  = TICK_MEMORY;
    cl[fenced].rsp_credits = TICK_RSP_CREDITS;
    join_clusters(CL_ALL);
    spec_wait_credits(fenced);

    // Lead of the snoop, with F as the requester
    do_request(fenced, REQ_READ_SHARED, spare, END_DATA, GRANT_UC);
    do_request(holder, REQ_READ_SHARED, spare, END_DATA, GRANT_SC);
    wait_quiet();
    cl[fenced].drop(spare);
    ticket = cl[fenced].read_unique(spare, 1'b0);
    wait_done(fenced, ticket);
    expect_result(fenced, ticket, END_DATA, GRANT_UC);
    if (tick_snoop_line[holder] != spare || tick_snoop_op[holder] != SNP_INVALID) begin
      fail($sformatf("no SnpInvalid of line %h reached cluster %0d", spare, holder));
    end
    lead = tick_snoop[holder] - tick_req[fenced];
    do_request(fenced, REQ_EVICT, spare, END_COMP);

    // The shared line, then F's credits spent
    do_request(holder, REQ_READ_SHARED, snooped, END_DATA, GRANT_UC);
    do_request(fenced, REQ_READ_SHARED, snooped, END_DATA, GRANT_SC);
    expect_state(holder, snooped, CL_S);
    expect_state(fenced, snooped, CL_S);
    wait_quiet();
    spec_wait_credits(fenced);
    cl[fenced].credit_pct = 0;
    tick_spend_rsp(fenced, TICK_RSP_CREDITS, refused);

    // H's ReadUnique, and F's request in the cycle of the snoop
    cl[fenced].missing_snoop_pct = 100;
    index = tick_interval_for(TICK_MID, lead);
    cl[holder].drop(snooped);
    tick_send_at(tick_at(index) + TICK_MID - lead, "ReadUnique");
    ticket = cl[holder].read_unique(snooped, 1'b0);
    tick_send_at(tick_at(index) + TICK_MID, "request in the cycle of the snoop");
    tick_refuse(fenced, error_line, refused);
    tick_settle();
    sent  = tick_req[fenced];
    snoop = tick_snoop[fenced];
    what  = $sformatf({"snoop wait of line %h from cycle %0d and RSP credit wait of the error ",
                       "response of line %h from cycle %0d"}, snooped, snoop, error_line, sent);
    $display("TICK %s, snoop lead %0d, ticks at %0d and %0d", what, lead, tick_at(index),
             tick_at(index + 1));
    if (tick_snoop_line[fenced] != snooped || tick_snoop_op[fenced] != SNP_INVALID) begin
      fail($sformatf("%s: no SnpInvalid of the line reached cluster %0d", what, fenced));
    end
    if (snoop != sent) fail($sformatf("%s: the request was aimed at the snoop's cycle", what));
    tick_expect_start("the snoop wait", snoop, index);
    tick_expect_start("the RSP credit wait", sent, index);

    wait_fenced(fenced, 2 * TICK_TIMEOUT);
    tick_expect_fall(what, fenced, index);
    wait_done(holder, ticket);
    expect_result(holder, ticket, END_DATA, GRANT_UC);
    tick_check_log(what, fenced, LOG_WAIT_SNOOP | LOG_WAIT_CREDIT, '{snooped, error_line},
                   refused, tick_snoop_trk[fenced], snooped);
    wait_quiet();
    pass();
  endtask

  // ==========================================================================
  // Write data and RSP credit waits
  // ==========================================================================

  // F owns a line dirty and spends three of its four RSP credits on refused
  // requests. Its WriteBackFull takes the last credit with the write grant,
  // and F sends no data. In the cycle of the grant F sends a request with
  // opcode 12, whose error response waits for an RSP credit. The lead from
  // WriteBackFull to the grant is taken first from a write-back of H. Both
  // entries of the fence unit carry bits 9 and 10.
  task automatic test_log_tick_write_data();
    line_key_t written;
    line_key_t error_line;
    line_key_t spare;
    line_key_t refused[$];
    int        fenced;
    int        other;
    int        ticket;
    int        index;
    longint    lead;
    longint    sent;
    longint    grant;
    string     what;
    need_clusters(2);
    fenced     = 0;
    other      = 1;
    written    = line_at(TICK_SET, 0);
    error_line = line_at(TICK_SET + 1, 0);
    spare      = line_at(TICK_SPARE_SET, 0);
    u_mem.fixed_latency = 1'b1;
    u_mem.fixed_cycles  = TICK_MEMORY;
    cl[fenced].rsp_credits = TICK_RSP_CREDITS;
    join_clusters(CL_ALL);
    spec_wait_credits(fenced);

    // Lead of the grant, from H
    do_request(other, REQ_READ_UNIQUE, spare, END_DATA, GRANT_UC, 1'b1);
    wait_quiet();
    ticket = cl[other].write_back(spare);
    wait_done(other, ticket);
    expect_result(other, ticket, END_GRANT);
    lead = tick_grant[other] - tick_req[other];
    wait_quiet();

    // F's dirty line, then three credits spent
    do_request(fenced, REQ_READ_UNIQUE, written, END_DATA, GRANT_UC, 1'b1);
    expect_state(fenced, written, CL_M);
    wait_quiet();
    spec_wait_credits(fenced);
    cl[fenced].credit_pct = 0;
    tick_spend_rsp(fenced, TICK_RSP_CREDITS - 1, refused);

    // The write-back, and the request in the cycle of its grant
    hold_wdat(fenced);
    index = tick_interval_for(TICK_MID, lead);
    tick_send_at(tick_at(index) + TICK_MID - lead, "WriteBackFull");
    ticket = cl[fenced].write_back(written);
    tick_send_at(tick_at(index) + TICK_MID, "request in the cycle of the write grant");
    tick_refuse(fenced, error_line, refused);
    wait_done(fenced, ticket);
    expect_result(fenced, ticket, END_GRANT);
    tick_settle();
    sent  = tick_req[fenced];
    grant = tick_grant[fenced];
    what  = $sformatf({"write data wait of line %h from cycle %0d and RSP credit wait of the ",
                       "error response of line %h from cycle %0d"}, written, grant, error_line,
                      sent);
    $display("TICK %s, grant lead %0d, ticks at %0d and %0d", what, lead, tick_at(index),
             tick_at(index + 1));
    if (grant != sent) fail($sformatf("%s: the request was aimed at the grant's cycle", what));
    tick_expect_start("the write data wait", grant, index);
    tick_expect_start("the RSP credit wait", sent, index);

    wait_fenced(fenced, 2 * TICK_TIMEOUT);
    tick_expect_fall(what, fenced, index);
    tick_check_log(what, fenced, LOG_WAIT_DATA | LOG_WAIT_CREDIT, '{written, error_line},
                   refused);

    // F owned the line and its data never came
    do_request(other, REQ_MAKE_INVALID, written, END_COMP);
    wait_quiet();
    pass();
  endtask

  // ==========================================================================
  // CompAck and DAT credit waits
  // ==========================================================================

  // F grants two DAT credits at its join and returns none. It sends two
  // ReadShared of lines nobody holds, a cycle apart. The CompData of the
  // first takes both credits and F never sends its CompAck, and the
  // CompData of the second waits for a DAT credit from about the cycle of
  // the first one's last beat. Both entries of the fence unit carry bits 9
  // and 10.
  task automatic test_log_tick_dat_credit();
    line_key_t read_line;
    line_key_t waiting_line;
    line_key_t none[$];
    int        fenced;
    int        other;
    int        ticket;
    int        waiting;
    int        index;
    longint    beat;
    longint    sent;
    string     what;
    need_clusters(2);
    fenced       = 0;
    other        = 1;
    read_line    = line_at(TICK_SET, 0);
    waiting_line = line_at(TICK_SET + 1, 0);
    u_mem.fixed_latency = 1'b1;
    u_mem.fixed_cycles  = TICK_MEMORY;
    cl[fenced].dat_credits = BEATS;
    join_clusters(CL_ALL);
    spec_wait_credits(fenced);
    cl[fenced].credit_pct = 0;

    // Both reads, the first aimed at the offset
    index = tick_interval_for(TICK_MID, TICK_READ_LEAD);
    hold_srsp(fenced);
    tick_send_at(tick_at(index) + TICK_MID - TICK_READ_LEAD, "first ReadShared");
    ticket = cl[fenced].read_shared(read_line);
    tick_send_at(tick_at(index) + TICK_MID - TICK_READ_LEAD + 1, "second ReadShared");
    waiting = cl[fenced].read_shared(waiting_line);
    wait_done(fenced, ticket);
    expect_result(fenced, ticket, END_DATA, GRANT_UC);
    tick_drop_comp_ack(fenced);
    tick_settle();
    beat  = tick_beat1[fenced];
    sent  = tick_req[fenced];
    what  = $sformatf({"CompAck wait of line %h from cycle %0d and DAT credit wait of the ",
                       "CompData of line %h, requested in cycle %0d"}, read_line, beat,
                      waiting_line, sent);
    $display("TICK %s, ticks at %0d and %0d", what, tick_at(index), tick_at(index + 1));
    tick_expect_start("the CompAck and DAT credit waits", beat, index);

    wait_fenced(fenced, 2 * TICK_TIMEOUT);
    tick_expect_fall(what, fenced, index);
    if (cl[fenced].results[waiting].kind == END_DATA) begin
      fail($sformatf("%s: the second read got its CompData", what));
    end
    tick_check_log(what, fenced, LOG_WAIT_DATA | LOG_WAIT_CREDIT, '{read_line, waiting_line},
                   none);

    // Both reads were decided as unique grants to F
    do_request(other, REQ_MAKE_INVALID, read_line, END_COMP);
    do_request(other, REQ_MAKE_INVALID, waiting_line, END_COMP);
    wait_quiet();
    pass();
  endtask
