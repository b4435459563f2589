// ============================================================================
// cghn_tests_logprobe.svh : lines of credit waits in fence entries
// ============================================================================

  // ==========================================================================
  // Settings
  // ==========================================================================

  // Timeout and the gaps between the waits of the ordered cases. A gap of
  // more than two ticks of the age (32 cycles each) makes the older wait time
  // out in an earlier cycle, and the younger waits start well inside the
  // seven ticks of the limit. The gap of two waits leaves room for the
  // longer path of a tracker response, and three error responses take the
  // same path, so their gap is shorter.
  localparam int PROBE_TIMEOUT   = 256;
  localparam int PROBE_GAP       = 120;
  localparam int PROBE_GAP_SHORT = 80;

  // Memory latency that keeps a read live past the timeout
  localparam int PROBE_SLOW_MEMORY = 800;

  // Downstream credits granted at join, spent before each case
  localparam int PROBE_RSP_CREDITS = 1;
  localparam int PROBE_DAT_CREDITS = 2;

  // ==========================================================================
  // Helpers
  // ==========================================================================

  // Joins every cluster, with the starved ones granting one RSP credit and
  // one CompData of DAT credits
  task automatic probe_join(int starved_mask);
    reg_write(REG_TIMEOUT, 32'(PROBE_TIMEOUT));
    for (int c = 0; c < N_CLUSTERS; c++) begin
      if (!starved_mask[c]) continue;
      cl[c].rsp_credits = PROBE_RSP_CREDITS;
      cl[c].dat_credits = PROBE_DAT_CREDITS;
    end
    join_clusters(CL_ALL);
    for (int c = 0; c < N_CLUSTERS; c++) if (starved_mask[c]) spec_wait_credits(c);
  endtask

  // The cluster stops returning credits, then spends its RSP and DAT credits
  // on a read and an Evict of a line of its own, so that it holds nothing
  // and the home holds no RSP or DAT credit of it
  task automatic probe_starve(int cluster, line_key_t spare);
    cl[cluster].credit_pct = 0;
    do_request(cluster, REQ_READ_SHARED, spare, END_DATA, GRANT_UC);
    do_request(cluster, REQ_EVICT, spare, END_COMP);
    cycles(16);
  endtask

  // A refused request of the given fault, its error response owed
  function automatic int probe_refused(int cluster, fault_e fault, line_key_t line);
    logic [3:0] op;
    op = fault == FAULT_OPCODE ? 4'(8 + $urandom_range(7)) : 4'(REQ_READ_SHARED);
    return cl[cluster].request(op, line, 1'b0, fault);
  endfunction

  task automatic probe_drain(output logic [31:0] words[$]);
    cycles(SYND_SETTLE + 8);
    drain_syndromes(words);
  endtask

  // The fence unit's timeout entry and then its fence entry for the
  // cluster, each with error 0, an identifier among the allowed ones and a
  // line among the allowed ones. Other entries of the cluster are not
  // checked here.
  function automatic void probe_check_pair(logic [31:0] words[$], string what, int cluster,
                                           line_key_t lines[$], int idents[$]);
    logic [31:0] word0[$];
    logic [31:0] word1[$];
    string       allowed;
    logic [31:0] entries0[$];
    logic [31:0] entries1[$];
    log_entries_of(words, cluster, entries0, entries1);
    foreach (entries0[i]) begin
      if (!(entries0[i][31:28] inside {SYN_TIMEOUT, SYN_FENCE})) continue;
      word0.push_back(entries0[i]);
      word1.push_back(entries1[i]);
    end
    if (word0.size() != 2 || word0[0][31:28] != SYN_TIMEOUT || word0[1][31:28] != SYN_FENCE) begin
      fail($sformatf("%s: %0d timeout and fence entries of cluster %0d, expected a timeout entry then a fence entry",
                     what, word0.size(), cluster));
      return;
    end
    allowed = "";
    foreach (lines[i]) allowed = {allowed, $sformatf(" %h", lines[i])};
    foreach (word0[i]) begin
      string kind;
      kind = i == 0 ? "timeout entry" : "fence entry";
      if (word0[i][27:24] != ERR_NONE || int'(word0[i][23:20]) != cluster ||
          !(int'(word0[i][19:8]) inside {idents})) begin
        fail($sformatf("%s, %s: word 0 %h (error %0d cluster %0d ident %h), expected error 0 cluster %0d ident %h",
                       what, kind, word0[i], word0[i][27:24], word0[i][23:20], word0[i][19:8],
                       cluster, idents[0]));
      end
      if (!(line_key_t'(word1[i]) inside {lines})) begin
        fail($sformatf("%s, %s: word 1 %h, expected the line of the wait, one of%s", what, kind,
                       word1[i], allowed));
      end
    end
  endfunction

  task automatic probe_expect_pair(string what, int cluster, line_key_t lines[$],
                                   int idents[$] = '{LOG_WAIT_CREDIT});
    logic [31:0] words[$];
    probe_drain(words);
    probe_check_pair(words, what, cluster, lines, idents);
  endtask

  // ==========================================================================
  // One refused request of each ingress check
  // ==========================================================================

  // F's RSP credits are spent, and F sends one request that the ingress
  // refuses. Its error response waits for an RSP credit until F is fenced.
  // Both entries carry bit 10 and the line of the refused request, which is
  // bits 39:8 of the address that the flit carries.
  task automatic test_log_probe_refusal(fault_e fault);
    line_key_t line;
    int        fenced;
    need_clusters(2);
    fenced = last_cluster();
    line   = line_at(221, 1);
    probe_join(1 << fenced);
    probe_starve(fenced, line_at(220, 0));
    void'(probe_refused(fenced, fault, line));
    wait_fenced(fenced);
    probe_expect_pair({"error response of a ", fault.name()}, fenced, '{line});
    wait_quiet();
    pass();
  endtask

  // The first request after the join goes ahead of the first REQ credit,
  // and F grants no downstream credit at the join. The error 6 response
  // waits for an RSP credit.
  task automatic test_log_probe_no_credit();
    line_key_t line;
    int        fenced;
    need_clusters(2);
    fenced = last_cluster();
    line   = line_at(222, 1);
    reg_write(REG_TIMEOUT, 32'(PROBE_TIMEOUT));
    join_clusters(all_but(fenced));
    cl[fenced].credit_pct = 0;
    void'(cl[fenced].request(REQ_READ_SHARED, line, 1'b0, FAULT_NO_CREDIT));
    cl[fenced].coh_join();
    wait_fenced(fenced);
    probe_expect_pair("error response of a request sent without a credit", fenced, '{line});
    wait_quiet();
    pass();
  endtask

  // F's ReadShared waits for a slow memory read, and a request of another
  // line reuses its ID. The error 5 response of the duplicate waits for an
  // RSP credit, and its line is the duplicate's, not that of the live
  // transaction.
  task automatic test_log_probe_dup_id();
    line_key_t live_line;
    line_key_t dup_line;
    int        fenced;
    int        other;
    int        original;
    need_clusters(2);
    fenced    = last_cluster();
    other     = 0;
    live_line = line_at(223, 0);
    dup_line  = line_at(224, 1);
    probe_join(1 << fenced);
    probe_starve(fenced, line_at(220, 0));

    u_mem.latency_min = PROBE_SLOW_MEMORY;
    u_mem.latency_max = PROBE_SLOW_MEMORY;
    original = cl[fenced].read_shared(live_line);
    cycles(32);
    void'(cl[fenced].request(REQ_READ_SHARED, dup_line, 1'b0, FAULT_DUP_ID, original));
    wait_fenced(fenced);
    probe_expect_pair("error response of a duplicate ID", fenced, '{dup_line});

    // The read was decided as a unique grant to F
    u_mem.latency_min = 2;
    u_mem.latency_max = 20;
    do_request(other, REQ_MAKE_INVALID, live_line, END_COMP);
    wait_quiet();
    pass();
  endtask

  // Three refused requests of different lines, each PROBE_GAP_SHORT cycles
  // after the one before. The RSP credit wait is one wait of the channel, so
  // the line of any of the three responses may be logged.
  task automatic test_log_probe_error_order();
    line_key_t lines[3];
    fault_e    faults[3];
    int        fenced;
    need_clusters(2);
    fenced = last_cluster();
    faults = '{FAULT_OPCODE, FAULT_PARITY, FAULT_QUARTER};
    foreach (lines[i]) lines[i] = line_at(225 + i, 1);
    probe_join(1 << fenced);
    probe_starve(fenced, line_at(220, 0));
    foreach (lines[i]) begin
      void'(probe_refused(fenced, faults[i], lines[i]));
      if (i != 2) cycles(PROBE_GAP_SHORT);
    end
    wait_fenced(fenced);
    probe_expect_pair("three error responses", fenced, '{lines[0], lines[1], lines[2]});
    wait_quiet();
    pass();
  endtask

  // ==========================================================================
  // Error responses and tracker responses
  // ==========================================================================

  typedef enum int {
    PROBE_ERROR_FIRST,
    PROBE_TRACKER_FIRST,
    PROBE_TOGETHER
  } probe_order_e;

  // An error response of a refused request and the Comp of a CleanShared of
  // an INV line both wait for RSP credits. Both wait for the one credit of the
  // channel, so either line is allowed in every order.
  task automatic test_log_probe_comp(probe_order_e order);
    line_key_t error_line;
    line_key_t comp_line;
    line_key_t lines[$];
    int        fenced;
    need_clusters(2);
    fenced     = last_cluster();
    error_line = line_at(228, 1);
    comp_line  = line_at(229, 1);
    probe_join(1 << fenced);
    probe_starve(fenced, line_at(220, 0));
    case (order)
      PROBE_ERROR_FIRST: begin
        void'(probe_refused(fenced, FAULT_OPCODE, error_line));
        cycles(PROBE_GAP);
        void'(cl[fenced].request(REQ_CLEAN_SHARED, comp_line));
        lines = '{error_line, comp_line};
      end
      PROBE_TRACKER_FIRST: begin
        void'(cl[fenced].request(REQ_CLEAN_SHARED, comp_line));
        cycles(PROBE_GAP);
        void'(probe_refused(fenced, FAULT_OPCODE, error_line));
        lines = '{error_line, comp_line};
      end
      default: begin
        void'(probe_refused(fenced, FAULT_OPCODE, error_line));
        void'(cl[fenced].request(REQ_CLEAN_SHARED, comp_line));
        lines = '{error_line, comp_line};
      end
    endcase
    wait_fenced(fenced);
    probe_expect_pair({"error response and Comp, ", order.name()}, fenced, lines);
    wait_quiet();
    pass();
  endtask

  // F owns a line in O with a sharer and sends a ReadShared of it, which is
  // illegal (rule 3 of section 8.3). The error 7 response is a tracker
  // response and waits for an RSP credit.
  task automatic test_log_probe_illegal();
    line_key_t line;
    int        fenced;
    int        other;
    need_clusters(2);
    fenced = last_cluster();
    other  = 0;
    line   = line_at(230, 1);
    probe_join(1 << fenced);
    do_request(fenced, REQ_READ_UNIQUE, line, END_DATA, GRANT_UC, 1'b1);
    do_request(other, REQ_READ_SHARED, line, END_DATA, GRANT_SC);
    expect_state(fenced, line, CL_O);
    probe_starve(fenced, line_at(220, 0));
    void'(cl[fenced].request(REQ_READ_SHARED, line, 1'b0, FAULT_ILLEGAL_REQ));
    wait_fenced(fenced);
    probe_expect_pair("error 7 response", fenced, '{line});

    // F owned the line dirty
    do_request(other, REQ_MAKE_INVALID, line, END_COMP);
    wait_quiet();
    pass();
  endtask

  // F sends a WriteBackFull of a line it does not hold, which is granted
  // (section 8.2). The write grant waits for an RSP credit. Whether the wait
  // for the data starts before the grant is sent is not stated, so bit 9 is
  // allowed beside bit 10.
  task automatic test_log_probe_write_grant();
    line_key_t line;
    int        fenced;
    need_clusters(2);
    fenced = last_cluster();
    line   = line_at(231, 1);
    probe_join(1 << fenced);
    probe_starve(fenced, line_at(220, 0));
    void'(cl[fenced].request(REQ_WRITE_BACK, line, 1'b0, FAULT_ILLEGAL_WB));
    wait_fenced(fenced);
    probe_expect_pair("write grant", fenced, '{line},
                      '{LOG_WAIT_CREDIT, LOG_WAIT_CREDIT | LOG_WAIT_DATA});
    wait_quiet();
    pass();
  endtask

  // ==========================================================================
  // Error response and a DAT credit wait
  // ==========================================================================

  // An error response waits for an RSP credit and the CompData of a
  // ReadShared for a DAT credit. The older wait gives the line.
  task automatic test_log_probe_dat(probe_order_e order);
    line_key_t error_line;
    line_key_t read_line;
    line_key_t lines[$];
    int        fenced;
    int        other;
    need_clusters(2);
    fenced     = last_cluster();
    other      = 0;
    error_line = line_at(232, 1);
    read_line  = line_at(233, 1);
    probe_join(1 << fenced);
    probe_starve(fenced, line_at(220, 0));
    if (order == PROBE_ERROR_FIRST) begin
      void'(probe_refused(fenced, FAULT_OFFSET, error_line));
      cycles(PROBE_GAP);
      void'(cl[fenced].read_shared(read_line));
      lines = '{error_line};
    end else begin
      void'(cl[fenced].read_shared(read_line));
      cycles(PROBE_GAP);
      void'(probe_refused(fenced, FAULT_OFFSET, error_line));
      lines = '{read_line};
    end
    wait_fenced(fenced);
    probe_expect_pair({"error response and CompData, ", order.name()}, fenced, lines);

    // The read was decided as a unique grant to F
    do_request(other, REQ_MAKE_INVALID, read_line, END_COMP);
    wait_quiet();
    pass();
  endtask

  // ==========================================================================
  // Two clusters fenced in one window
  // ==========================================================================

  // A and B spend their credits, then in one cycle A sends a refused
  // request and B either a refused request or a CleanShared of an INV line.
  // Both are fenced for an RSP credit wait, and each entry names its own
  // cluster and line.
  task automatic test_log_probe_two_clusters(bit both_refused);
    line_key_t   line_a;
    line_key_t   line_b;
    int          a;
    int          b;
    logic [31:0] words[$];
    need_clusters(2);
    a      = last_cluster();
    b      = 0;
    line_a = line_at(234, 1);
    line_b = line_at(235, 1);
    probe_join((1 << a) | (1 << b));
    probe_starve(a, line_at(220, 0));
    probe_starve(b, line_at(220, 1));
    void'(probe_refused(a, FAULT_OPCODE, line_a));
    if (both_refused) void'(probe_refused(b, FAULT_PARITY, line_b));
    else void'(cl[b].request(REQ_CLEAN_SHARED, line_b));
    wait_fenced(a);
    wait_fenced(b);
    probe_drain(words);
    probe_check_pair(words, "cluster A, error response", a, '{line_a}, '{LOG_WAIT_CREDIT});
    probe_check_pair(words, both_refused ? "cluster B, error response" : "cluster B, Comp", b,
                     '{line_b}, '{LOG_WAIT_CREDIT});
    wait_quiet();
    pass();
  endtask
