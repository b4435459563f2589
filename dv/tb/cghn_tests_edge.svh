// ============================================================================
// cghn_tests_edge.svh : answers a few cycles ahead of the timeout tick
// ============================================================================

  // ==========================================================================
  // Settings
  // ==========================================================================

  // TIMEOUT keeps its reset value, so the tick runs from reset undisturbed
  localparam int EDGE_LIMIT = 1024;
  localparam int EDGE_TICK  = EDGE_LIMIT / 8;

  // Leads of the answer ahead of the timeout tick, in cycles
  localparam int EDGE_LEAD_FIRST = 1;
  localparam int EDGE_LEAD_LAST  = 4;

  // A wait must start at least this far from a tick for its first tick to
  // be known from the ports
  localparam int EDGE_TICK_MARGIN = 8;

  // Cycles after the timeout tick within which a missed wait has fenced
  localparam int EDGE_FENCE_GUARD = 64;

  // Fixed memory latency, so that every round's wait starts at one phase
  localparam int EDGE_MEMORY = 8;

  // Snoop filter sets of the lines
  localparam int EDGE_CREDIT_SET = 180;
  localparam int EDGE_ROUND_SET  = 182;

  // ==========================================================================
  // Port events of the watched cluster
  // ==========================================================================

  // Final response (beat 1 of CompData or a write grant), CompAck, write
  // data beats and the fall of coh_ack, as port cycles
  int     edge_cluster = -1;
  bit     edge_ack_high;
  longint edge_final;
  longint edge_ack;
  longint edge_beats[$];
  longint edge_fall;

  always @(posedge clk) begin
    if (edge_cluster >= 0) begin
      if (hn_cl_dat_valid[edge_cluster] === 1'b1 && hn_cl_dat_flit[edge_cluster].beat == 1'b1) begin
        edge_final = cycle;
      end
      if (hn_cl_rsp_valid[edge_cluster] === 1'b1 &&
          hn_cl_rsp_flit[edge_cluster].op == RSP_WR_GRANT) begin
        edge_final = cycle;
      end
      if (cl_hn_srsp_valid[edge_cluster] === 1'b1 &&
          cl_hn_srsp_flit[edge_cluster].op == SRSP_COMP_ACK) begin
        edge_ack = cycle;
      end
      if (cl_hn_wdat_valid[edge_cluster] === 1'b1) edge_beats.push_back(cycle);
      if (edge_ack_high && hn_cl_coh_ack[edge_cluster] !== 1'b1 && edge_fall < 0) begin
        edge_fall = cycle;
      end
      edge_ack_high = hn_cl_coh_ack[edge_cluster] === 1'b1;
    end
  end

  // ==========================================================================
  // Helpers
  // ==========================================================================

  function automatic void edge_watch(int cluster);
    edge_cluster  = cluster;
    edge_ack_high = hn_cl_coh_ack[cluster] === 1'b1;
    edge_final    = -1;
    edge_ack      = -1;
    edge_fall     = -1;
    edge_beats.delete();
  endfunction

  function automatic longint edge_mod(longint value);
    return ((value % EDGE_TICK) + EDGE_TICK) % EDGE_TICK;
  endfunction

  // First tick strictly after a cycle, and the last tick at or before it
  function automatic longint edge_tick_after(longint at, int phase);
    longint gap;
    gap = edge_mod(longint'(phase) - at);
    return at + (gap == 0 ? EDGE_TICK : gap);
  endfunction

  function automatic longint edge_tick_until(longint at, int phase);
    return at - edge_mod(at - longint'(phase));
  endfunction

  // Test steps change the cluster models between clock edges
  task automatic edge_align(int phase);
    do @(negedge clk); while (edge_mod(cycle) != phase);
  endtask

  task automatic edge_until(longint at);
    do @(negedge clk); while (cycle < at);
  endtask

  // Timeout and fence entries of a cluster once every entry made is logged
  task automatic edge_fence_entries(int cluster, output int count);
    logic [31:0] words[$];
    logic [31:0] word0[$];
    logic [31:0] word1[$];
    cycles(SYND_SETTLE + 8);
    drain_syndromes(words);
    log_entries_of(words, cluster, word0, word1);
    count = 0;
    foreach (word0[i]) begin
      if (word0[i][31:28] inside {SYN_TIMEOUT, SYN_FENCE}) count++;
    end
  endtask

  // The wait must start far enough from a tick that its first tick is the
  // one after its port cycle
  function automatic void edge_check_margin(string what, longint start, int phase);
    longint to_next;
    longint from_last;
    to_next   = edge_tick_after(start, phase) - start;
    from_last = start - edge_tick_until(start, phase);
    if (to_next < EDGE_TICK_MARGIN || from_last < EDGE_TICK_MARGIN) begin
      fail($sformatf("%s: the wait starts in cycle %0d, %0d cycles after a tick and %0d before one",
                     what, start, from_last, to_next));
    end
  endfunction

  // ==========================================================================
  // Calibration
  // ==========================================================================

  // The tick's phase is not seen at the ports. A wait that times out fences
  // its cluster in the cycle after the tick, and coh_ack is low from the
  // cycle after that (section 9.3), so the fall of coh_ack is two cycles
  // after a tick.
  // F joins with no RSP credit and sends a CleanShared of a line that nobody
  // holds, whose Comp waits for a credit that never comes.
  task automatic edge_tick_phase(int fenced, output int phase);
    int count;
    count = cl[fenced].fences + 1;
    edge_watch(fenced);
    void'(cl[fenced].request(REQ_CLEAN_SHARED, line_at(EDGE_CREDIT_SET, 0)));
    wait_fenced_again(fenced, count, 4 * EDGE_LIMIT);
    edge_cluster = -1;
    if (edge_fall < 0) fail("the fall of coh_ack at the RSP credit timeout was not seen");
    phase = int'(edge_mod(edge_fall - 2));
    $display("EDGE tick: RSP credit wait fenced, coh_ack low from cycle %0d, tick phase %0d of %0d",
             edge_fall, phase, EDGE_TICK);
    cl[fenced].rsp_credits = 8;
    log_rejoin(fenced);
    wait_quiet();
  endtask

  // F takes a unique grant and keeps its answer back for good, so that the
  // wait times out. Returns the cycles from the first tick after the start
  // to the timeout tick, which section 9.3 gives as seven eighths of the
  // limit.
  task automatic edge_calibrate(bit data, int fenced, int other, int phase, line_key_t line,
                                output longint wait_ticks);
    int          count;
    int          ticket;
    longint      start;
    longint      timeout;
    longint      first;
    string       what;
    logic [31:0] words[$];
    what  = data ? "write data" : "CompAck";
    count = cl[fenced].fences + 1;
    if (data) begin
      do_request(fenced, REQ_READ_UNIQUE, line, END_DATA, GRANT_UC, 1'b1);
      wait_quiet();
    end

    edge_align((phase + EDGE_TICK / 2) % EDGE_TICK);
    edge_watch(fenced);
    if (data) begin
      hold_wdat(fenced);
      ticket = cl[fenced].write_back(line);
      wait_done(fenced, ticket);
      expect_result(fenced, ticket, END_GRANT);
    end else begin
      hold_srsp(fenced);
      ticket = cl[fenced].read_unique(line);
      wait_done(fenced, ticket);
      expect_result(fenced, ticket, END_DATA, GRANT_UC);
    end
    start = edge_final;
    if (start < 0) fail($sformatf("%s calibration: the final response was not seen", what));
    edge_check_margin({what, " calibration"}, start, phase);
    wait_fenced_again(fenced, count, 4 * EDGE_LIMIT);
    edge_cluster = -1;
    if (edge_fall < 0) fail($sformatf("%s calibration: the fall of coh_ack was not seen", what));

    // The held flits went with the fence, and so did their credits
    held_srsp_credits[fenced] = 0;
    held_wdat_credits[fenced] = 0;

    first      = edge_tick_after(start, phase);
    timeout    = edge_tick_until(edge_fall - 1, phase);
    wait_ticks = timeout - first;
    $display("%s", $sformatf({"EDGE %s calibration: wait from cycle %0d, first tick %0d, ",
                              "timeout tick %0d (%0d ticks later), coh_ack low from cycle %0d"},
                             what, start, first, timeout, wait_ticks / EDGE_TICK, edge_fall));
    if (wait_ticks != 7 * EDGE_TICK && wait_ticks != 8 * EDGE_TICK) begin
      fail($sformatf({"%s calibration: the wait timed out %0d cycles after the tick that ",
                      "follows its start, expected seven or eight eighths of %0d"}, what,
                     wait_ticks, EDGE_LIMIT));
    end

    // The unique grant or the missing data left the line poisoned
    do_request(other, REQ_MAKE_INVALID, line, END_COMP);
    wait_quiet();
    log_rejoin(fenced);
    cycles(SYND_SETTLE + 8);
    drain_syndromes(words);
  endtask

  // ==========================================================================
  // One round
  // ==========================================================================

  // F takes a unique grant: the CompData UC of a ReadUnique, or with data
  // set the write grant of a write-back of its M line. It keeps the CompAck
  // or both beats back and sends them so that the last one is valid at its
  // port lead cycles before the tick at which the wait would time out. Then
  // F must not be fenced, nothing of F is logged, and a read of the line by
  // another cluster gets data. Returns a description of a failure, or "".
  task automatic edge_round(bit data, int fenced, int other, int phase, longint wait_ticks,
                            int lead, line_key_t line, output string failure);
    int     count;
    int     ticket;
    int     entries;
    int     reader;
    longint start;
    longint timeout;
    longint sent;
    longint release_at;
    bit     was_fenced;
    string  what;
    string  seen;
    what    = data ? "write data" : "CompAck";
    failure = "";
    count   = cl[fenced].fences;
    if (data) begin
      do_request(fenced, REQ_READ_UNIQUE, line, END_DATA, GRANT_UC, 1'b1);
      wait_quiet();
    end

    // The unique grant, with the answer held
    edge_align((phase + EDGE_TICK / 2) % EDGE_TICK);
    edge_watch(fenced);
    if (data) begin
      hold_wdat(fenced);
      ticket = cl[fenced].write_back(line);
      wait_done(fenced, ticket);
      expect_result(fenced, ticket, END_GRANT);
    end else begin
      hold_srsp(fenced);
      ticket = cl[fenced].read_unique(line);
      wait_done(fenced, ticket);
      expect_result(fenced, ticket, END_DATA, GRANT_UC);
    end
    start = edge_final;
    if (start < 0) fail($sformatf("%s lead %0d: the final response was not seen", what, lead));
    edge_check_margin($sformatf("%s lead %0d", what, lead), start, phase);
    timeout = edge_tick_after(start, phase) + wait_ticks;

    // The answer, its last flit lead cycles ahead of the tick. A flit queued
    // between two edges is valid in the cycle after the next edge.
    release_at = timeout - lead - (data ? BEATS : 1);
    if (cycle >= release_at) begin
      fail($sformatf("%s lead %0d: cycle %0d already passed when the answer was due", what, lead,
                     release_at));
    end
    edge_until(release_at);
    if (data) release_wdat(fenced);
    else release_srsp(fenced);
    edge_until(timeout + EDGE_FENCE_GUARD);
    edge_cluster = -1;

    sent = data ? (edge_beats.size() != 0 ? edge_beats[$] : -1) : edge_ack;
    if (sent != timeout - lead || (data && edge_beats.size() != BEATS)) begin
      fail($sformatf("%s lead %0d: the answer left in cycle %0d with %0d beats, planned for %0d",
                     what, lead, sent, edge_beats.size(), timeout - lead));
    end
    was_fenced = cl[fenced].fences != count;
    edge_fence_entries(fenced, entries);

    // Another cluster reads the line
    reader = other;
    ticket = cl[reader].read_shared(line);
    wait_done(reader, ticket);
    seen = "";
    if (was_fenced) seen = $sformatf("fenced, coh_ack low from cycle %0d", edge_fall);
    if (entries != 0) begin
      seen = {seen, seen == "" ? "" : ", ",
              $sformatf("%0d timeout or fence entries of cluster %0d", entries, fenced)};
    end
    if (cl[reader].results[ticket].kind != END_DATA) begin
      seen = {seen, seen == "" ? "" : ", ",
              $sformatf("the read of cluster %0d ended %s with error %0d", reader,
                        cl[reader].results[ticket].kind.name(), cl[reader].results[ticket].err)};
    end
    $display("%s", $sformatf({"EDGE %s lead %0d: wait from cycle %0d, timeout tick %0d, ",
                              "last flit in cycle %0d, %s"}, what, lead, start, timeout, sent,
                             seen == "" ? "no fence" : seen));
    if (seen != "") begin
      failure = $sformatf({"%s valid in cycle %0d, %0d cycles before the timeout tick %0d of ",
                           "the wait that started in cycle %0d (line %h): %s"}, what, sent,
                          lead, timeout, start, line, seen);
    end

    // A poisoned line is cleared and a fenced cluster joins again
    if (cl[reader].results[ticket].kind != END_DATA) begin
      do_request(other, REQ_MAKE_INVALID, line, END_COMP);
    end
    wait_quiet();
    if (!cl[fenced].joined()) log_rejoin(fenced);
    wait_quiet();
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================

  // Section 9.3: a cluster that answers within the limit is never fenced.
  // The answer comes 1 to 4 cycles ahead of the tick at which the wait
  // would time out, one round each, on fresh lines.
  task automatic test_edge_before_timeout(bit data);
    int        fenced;
    int        other;
    int        phase;
    int        round;
    longint    wait_ticks;
    string     failure;
    string     failures[$];
    need_clusters(2);
    fenced = last_cluster();
    other  = 0;
    u_mem.fixed_latency    = 1'b1;
    u_mem.fixed_cycles     = EDGE_MEMORY;
    cl[fenced].rsp_credits = 0;
    join_clusters(CL_ALL);

    edge_tick_phase(fenced, phase);
    round = 0;
    edge_calibrate(data, fenced, other, phase, line_at(EDGE_ROUND_SET + round++, 0), wait_ticks);
    for (int lead = EDGE_LEAD_FIRST; lead <= EDGE_LEAD_LAST; lead++) begin
      edge_round(data, fenced, other, phase, wait_ticks, lead,
                 line_at(EDGE_ROUND_SET + round++, 0), failure);
      if (failure != "") failures.push_back(failure);
    end

    if (failures.size() != 0) begin
      string text;
      foreach (failures[i]) text = {text, i == 0 ? "" : "; ", failures[i]};
      fail($sformatf("%0d of %0d rounds fenced an answer within the limit: %s", failures.size(),
                     EDGE_LEAD_LAST - EDGE_LEAD_FIRST + 1, text));
    end
    wait_quiet();
    pass();
  endtask
