// ============================================================================
// cghn_tests_fencewin.svh : fence windows and leave walks against live work
// ============================================================================

  // ==========================================================================
  // Helpers
  // ==========================================================================

  // Errors that a cluster has received, over every code
  function automatic int errors_received(int cluster);
    int count;
    count = 0;
    for (int code = 0; code < 16; code++) count += cl[cluster].errors_seen[code];
    return count;
  endfunction

  // Quiet cycles on a line before a read that is checked exactly
  localparam int EXACT_QUIET = 80;

  // The read of a line that the outcome table fixes, checked exactly by the
  // reference model. A read that the model leaves unchecked fails, because
  // the presence bits are what the case is about.
  task automatic exact_read(int reader, line_key_t line, grant_e grant, string what);
    int checks_before;
    cycles(EXACT_QUIET);
    checks_before = rm.exact_checks;
    do_request(reader, REQ_READ_SHARED, line, END_DATA, grant);
    if (rm.exact_checks == checks_before) begin
      fail($sformatf("read of line %h by cluster %0d %s was not checked exactly", line, reader,
                     what));
    end
  endtask

  // A snoop of the line waiting in the cluster model, or -1
  function automatic int snoop_waiting(int cluster, line_key_t line);
    foreach (cl[cluster].snoops[i]) begin
      if (line_of(cl[cluster].snoops[i].flit.addr) == line) return i;
    end
    return -1;
  endfunction

  // ==========================================================================
  // Fence between CompAck and retirement
  // ==========================================================================

  // The CompAck of a read leaves the requester, and the home retires the
  // tracker entry some cycles later, once the owner update is written. The
  // requester is fenced for a snoop of another line that it leaves
  // unanswered, with a short timeout so that the fence falls within a few
  // cycles of where it is aimed. Each round aims the fence at one offset
  // after the CompAck, learned from the rounds before, until every offset
  // of the window has been met at the ports.
  typedef enum int {
    WINDOW_READ_UNIQUE,
    WINDOW_SHARED_OWNED,
    WINDOW_SHARED_ALONE
  } window_kind_e;

  localparam int ACK_WINDOW         = 14;
  localparam int ACK_WINDOW_ROUNDS  = 40;
  localparam int ACK_WINDOW_TIMEOUT = 16;
  localparam int ACK_WINDOW_SET     = 100;

  int     window_cluster    = -1;
  longint window_ack_cycle  = -1;
  longint window_fall_cycle = -1;
  bit     window_ack_high   = 1'b0;

  // CompAck and coh_ack fall of one cluster at its ports
  always @(posedge clk) begin
    if (window_cluster >= 0) begin
      if (cl_hn_srsp_valid[window_cluster] === 1'b1 &&
          cl_hn_srsp_flit[window_cluster].op == SRSP_COMP_ACK) begin
        window_ack_cycle = cycle;
      end
      if (window_ack_high && hn_cl_coh_ack[window_cluster] !== 1'b1) window_fall_cycle = cycle;
      window_ack_high = hn_cl_coh_ack[window_cluster] === 1'b1;
    end
  end

  // One round. A positive lead issues the bait read first, a negative one
  // the fenced cluster's read. The offset is the fence cycle minus the
  // CompAck cycle, or 0 when no CompAck left before the fence.
  task automatic ack_window_round(window_kind_e kind, int round, int lead, int skew,
                                  output int offset, output longint fence_delay,
                                  output longint ack_delay);
    line_key_t bait;
    line_key_t line;
    int        fenced;
    int        healthy;
    int        bait_ticket;
    int        ticket;
    longint    bait_at;
    longint    read_at;
    longint    start;
    bit        granted;
    bit        unique_read;
    logic [3:0] op;
    unique_read = kind == WINDOW_READ_UNIQUE;
    op          = unique_read ? REQ_READ_UNIQUE : REQ_READ_SHARED;
    fenced  = last_cluster();
    healthy = survivor(0);
    bait    = line_at(ACK_WINDOW_SET + 2 * round, 1);
    line    = line_at(ACK_WINDOW_SET + 2 * round + 1, 1);

    // The fenced cluster holds the bait E. For a ReadShared of an owned
    // line the healthy cluster owns it dirty, so the read is granted SC
    // with its data and the healthy cluster keeps O. A ReadShared of a line
    // nobody holds is granted UC.
    do_request(fenced, REQ_READ_UNIQUE, bait, END_DATA, GRANT_UC);
    if (kind == WINDOW_SHARED_OWNED) begin
      do_request(healthy, REQ_READ_UNIQUE, line, END_DATA, GRANT_UC, 1'b1);
    end
    wait_quiet();

    // Bait and read. The skew moves both against the tick of the timeout,
    // which the register write may restart.
    reg_write(REG_TIMEOUT, 32'(ACK_WINDOW_TIMEOUT));
    cycles(skew);
    window_ack_cycle  = -1;
    window_fall_cycle = -1;
    cl[fenced].missing_snoop_pct = 100;
    if (lead >= 0) begin
      bait_ticket = cl[healthy].read_shared(bait);
      bait_at = cycle;
      cycles(lead);
      ticket  = cl[fenced].request(op, line, unique_read);
      read_at = cycle;
    end else begin
      ticket  = cl[fenced].request(op, line, unique_read);
      read_at = cycle;
      cycles(-lead);
      bait_ticket = cl[healthy].read_shared(bait);
      bait_at = cycle;
    end
    start = cycle;
    while (window_fall_cycle < 0) begin
      cycles(1);
      if (cycle - start > 2000) fail($sformatf("round %0d: cluster %0d not fenced", round, fenced));
    end
    reg_write(REG_TIMEOUT, 32'd1024);
    cl[fenced].missing_snoop_pct = 0;
    fence_delay = window_fall_cycle - bait_at;
    ack_delay   = window_ack_cycle >= 0 ? window_ack_cycle - read_at : -1;
    offset      = window_ack_cycle >= 0 ? int'(window_fall_cycle - window_ack_cycle) : 0;
    granted     = cl[fenced].done(ticket) && cl[fenced].results[ticket].kind == END_DATA;
    $display("[%0d] ACK_WINDOW round %0d %s lead %0d skew %0d fence %0d after the bait, CompAck %0d after the read, offset %0d",
             cycle, round, kind.name(), lead, skew, fence_delay,
             ack_delay, offset);
    if (window_ack_cycle >= 0 && !granted) fail("CompAck sent for a read that was not granted");

    // The bait needed data that the fenced cluster never sent
    wait_done(healthy, bait_ticket);
    expect_result(healthy, bait_ticket, END_ERROR, GRANT_I, ERR_POISON);
    wait_walk_done();
    wait_idle(1 << healthy);

    // Outcome of the read
    if (kind != WINDOW_SHARED_OWNED) begin
      if (granted) begin
        expect_result(fenced, ticket, END_DATA, GRANT_UC);
        expect_poisoned(healthy, line, $sformatf("granted unique in round %0d", round));
      end else begin
        ticket = cl[healthy].read_shared(line);
        wait_done(healthy, ticket);
        if (!(cl[healthy].results[ticket].kind == END_DATA ||
              (cl[healthy].results[ticket].kind == END_ERROR &&
               cl[healthy].results[ticket].err == ERR_POISON))) begin
          fail($sformatf("line %h not granted before the fence: read ended %s err %0d", line,
                         cl[healthy].results[ticket].kind.name(),
                         cl[healthy].results[ticket].err));
        end
        do_request(healthy, REQ_MAKE_INVALID, line, END_COMP);
      end
    end else begin
      if (granted) begin
        expect_result(fenced, ticket, END_DATA, GRANT_SC);
        expect_state(healthy, line, CL_O);
      end else if (!(cl[healthy].state_of(line) inside {CL_M, CL_O})) begin
        fail($sformatf("owner of line %h holds it %s after a fenced ReadShared", line,
                       state_name(cl[healthy].state_of(line))));
      end
    end
    expect_poisoned(healthy, bait, "held E by the fenced cluster");

    // The fenced cluster joins again. Once the fence has settled, the
    // reference model checks the presence bits through exact outcomes: the
    // owner's Upgrade must snoop nobody, and a read of an invalid line must
    // be served from memory alone.
    rejoin_fenced(fenced);
    while (cycle - window_fall_cycle < SF_SETS + 128) cycles(16);
    if (kind != WINDOW_SHARED_OWNED) begin
      exact_read(healthy, line, GRANT_UC, "after the fence");
      do_request(healthy, REQ_MAKE_INVALID, line, END_COMP);
    end else begin
      int checks_before;
      checks_before = rm.exact_checks;
      if (cl[healthy].state_of(line) == CL_O) begin
        do_request(healthy, REQ_UPGRADE, line, END_COMP, GRANT_UD);
        if (granted && rm.exact_checks == checks_before) fail("Upgrade of the owner not checked exactly");
      end
      do_request(healthy, REQ_WRITE_BACK, line, END_GRANT);
    end
    wait_quiet();
  endtask

  // Runs one round unless that lead and skew were tried
  task automatic ack_window_try(window_kind_e kind, ref int round, input int lead, input int skew,
                                ref int seen[int], ref bit tried[int],
                                output longint fence_delay, output longint ack_delay);
    int offset;
    fence_delay = -1;
    ack_delay   = -1;
    if (tried.exists(2 * lead + skew)) return;
    tried[2*lead+skew] = 1'b1;
    ack_window_round(kind, round, lead, skew, offset, fence_delay, ack_delay);
    if (offset > 0) seen[offset] = seen.exists(offset) ? seen[offset] + 1 : 1;
    round++;
  endtask

  task automatic test_fence_ack_window(window_kind_e kind);
    int     seen   [int];
    bit     tried  [int];
    int     round;
    int     lead;
    int     base;
    longint fence_delay;
    longint ack_delay;
    need_clusters(2);
    window_cluster = last_cluster();
    u_mem.latency_min = 4;
    u_mem.latency_max = 4;
    foreach (cl[c]) begin
      cl[c].snoop_delay_min = 0;
      cl[c].snoop_delay_max = 0;
    end
    join_clusters(CL_ALL);

    // First rounds find the lead that puts the CompAck in the fence cycle
    round = 0;
    lead  = 0;
    do begin
      ack_window_try(kind, round, lead, 0, seen, tried, fence_delay, ack_delay);
      lead += 8;
      if (round > 4) fail("no CompAck left before the fence");
    end while (ack_delay < 0);
    base = int'(fence_delay - ack_delay);

    // A sweep of the CompAck across the window, then neighbouring leads and
    // the other skew for offsets that the tick of the timeout skipped
    for (int aim = 0; aim <= ACK_WINDOW + 1; aim++) begin
      ack_window_try(kind, round, base - aim, 0, seen, tried, fence_delay, ack_delay);
    end
    for (int d = 1; d <= ACK_WINDOW; d++) begin
      for (int step = 0; step < 10 && !seen.exists(d) && round < ACK_WINDOW_ROUNDS; step++) begin
        ack_window_try(kind, round, base - d + (step / 2) * ((step / 2) % 2 ? 1 : -1),
                       (step + 1) % 2, seen, tried, fence_delay, ack_delay);
      end
    end
    foreach (seen[d]) $display("ACK_WINDOW offset %0d rounds %0d", d, seen[d]);
    for (int d = 1; d <= ACK_WINDOW; d++) begin
      if (!seen.exists(d)) begin
        fail($sformatf("no round fenced the requester %0d cycles after its CompAck", d));
      end
    end
    window_cluster = -1;
    pass();
  endtask

  // ==========================================================================
  // Failed memory write of data a fenced requester collected
  // ==========================================================================

  // The requester's ReadUnique takes a line that another cluster owns
  // dirty. The owner answers SnpUnique late, and the requester is fenced
  // before the answer for a snoop of another line that it leaves
  // unanswered. The owner's dirty data is then the only copy, and the home
  // writes it to memory, which answers SLVERR. The write error names the
  // owner and the requester's tracker index, and raises IRQ_STATUS.MEM_WRITE.
  // The line may be left poisoned or not, because the grant never left the
  // home, and after MakeInvalid a read returns what memory holds.
  task automatic test_fence_collected_write_error();
    line_key_t   bait;
    line_key_t   line;
    int          fenced;
    int          owner;
    int          reader;
    int          ticket;
    int          bait_ticket;
    int          index;
    int          fences;
    int          errors;
    trk_t        trk;
    longint      start;
    logic [31:0] irq_status;
    logic [31:0] words[$];
    need_clusters(2);
    fenced = last_cluster();
    owner  = survivor(1);
    reader = survivor(0);
    bait   = line_at(140, 2);
    line   = line_at(141, 2);
    reg_write(REG_TIMEOUT, 32'd512);
    join_clusters(CL_ALL);
    do_request(fenced, REQ_READ_UNIQUE, bait, END_DATA, GRANT_UC);
    do_request(owner, REQ_READ_UNIQUE, line, END_DATA, GRANT_UC, 1'b1);
    wait_quiet();
    drain_syndromes(words);
    if (words.size() != 0) fail("syndrome entries before the case");
    fences = cl[owner].fences;
    errors = errors_received(owner);

    // Bait, then the read whose snoop the owner answers after the fence
    u_mem.bresp_error_line[line] = 1'b1;
    cl[owner].snoop_delay_min = 400;
    cl[owner].snoop_delay_max = 400;
    cl[fenced].missing_snoop_pct = 100;
    bait_ticket = cl[reader].read_shared(bait);
    cycles(150);
    ticket = cl[fenced].read_unique(line);
    start = cycle;
    index = snoop_waiting(owner, line);
    while (index < 0) begin
      cycles(1);
      index = snoop_waiting(owner, line);
      if (cycle - start > 200) fail("owner not snooped for the fenced cluster's read");
    end
    if (cl[owner].snoops[index].flit.op != SNP_UNIQUE) begin
      fail($sformatf("owner got %s for a ReadUnique", cl[owner].snoops[index].flit.op.name()));
    end
    trk = cl[owner].snoops[index].flit.trk_idx;
    wait_fenced(fenced);
    cl[fenced].missing_snoop_pct = 0;
    if (snoop_waiting(owner, line) < 0) fail("owner answered before the requester was fenced");
    if (cl[fenced].done(ticket) && cl[fenced].results[ticket].kind == END_DATA) begin
      fail("the fenced requester was granted before its owner answered");
    end
    wait_done(reader, bait_ticket);
    expect_result(reader, bait_ticket, END_ERROR, GRANT_I, ERR_POISON);

    // The owner's data is written and fails
    start = cycle;
    while (snoop_waiting(owner, line) >= 0) begin
      cycles(1);
      if (cycle - start > 1000) fail("owner never answered");
    end
    expect_state(owner, line, CL_I);
    wait_quiet();
    u_mem.bresp_error_line.delete(line);
    cl[owner].snoop_delay_min = 0;
    cl[owner].snoop_delay_max = 2;
    if (!rm.mem_write_error.exists(line)) fail("the collected dirty data was not written to memory");
    wait_walk_done();

    // Log and interrupt status
    reg_read(REG_IRQ_STATUS, irq_status);
    if (!irq_status[2]) fail($sformatf("IRQ_STATUS %h without MEM_WRITE", irq_status));
    drain_syndromes(words);
    expect_logged(words, SYN_MEM_WRITE, ERR_MEMORY, owner, line);
    expect_logged(words, SYN_FENCE, ERR_NONE, fenced, line, 1'b0);
    for (int i = 0; i + 1 < words.size(); i += 2) begin
      if (words[i][31:28] == SYN_MEM_WRITE && words[i][19:8] != 12'(trk)) begin
        fail($sformatf("memory write entry names tracker index %0d, the read used %0d",
                       words[i][19:8], trk));
      end
      if (!(words[i][31:28] inside {SYN_TIMEOUT, SYN_FENCE, SYN_POISON, SYN_MEM_WRITE})) begin
        fail($sformatf("unexpected syndrome entry %h %h", words[i], words[i+1]));
      end
    end
    reg_write(REG_IRQ_STATUS, 32'h7);

    // Later reads: poisoned until MakeInvalid, or served from memory
    ticket = cl[reader].read_shared(line);
    wait_done(reader, ticket);
    if (cl[reader].results[ticket].kind == END_ERROR &&
        cl[reader].results[ticket].err == ERR_POISON) begin
      $display("COLLECTED_WRITE line %h left poisoned", line);
      ticket = cl[reader].read_shared(line);
      wait_done(reader, ticket);
      expect_result(reader, ticket, END_ERROR, GRANT_I, ERR_POISON);
    end else begin
      expect_result(reader, ticket, END_DATA, GRANT_UC);
      $display("COLLECTED_WRITE line %h not poisoned", line);
    end
    do_request(reader, REQ_MAKE_INVALID, line, END_COMP);
    do_request(reader, REQ_READ_SHARED, line, END_DATA, GRANT_UC);
    do_request(reader, REQ_MAKE_INVALID, bait, END_COMP);
    if (cl[owner].fences != fences) fail("the owner was fenced");
    if (owner != reader && errors_received(owner) != errors) fail("the owner got an error");

    rejoin_fenced(fenced);
    do_request(fenced, REQ_READ_SHARED, line, END_DATA, GRANT_SC);
    wait_quiet();
    pass();
  endtask

  // ==========================================================================
  // Leave walk against live transactions
  // ==========================================================================

  // The leaving cluster holds lines of set SF_SETS-4, which the leave walk
  // reaches last, and drops them silently. Right after coh_req falls the
  // healthy cluster sends a request of one kind for such a line, and the
  // lookup snoops the leaving cluster before the walk reaches the set. The
  // leaver answers long after the walk has ended, so the walk passes the set
  // with the transaction live. A write-back instead keeps its transaction
  // live by holding its data back. The request must end as the outcome
  // table gives it, the leaver's coh_ack must fall only once it has
  // answered, no healthy cluster is fenced or gets an error, nothing is
  // logged, and later reads checked exactly by the reference model show
  // that no presence bit of the leaver is left.
  typedef enum int {
    WALK_READ_UNIQUE,
    WALK_UPGRADE,
    WALK_WRITE_BACK,
    WALK_MAKE_INVALID,
    WALK_CLEAN_SHARED,
    WALK_CLEAN_INVALID,
    WALK_BACK_INVALIDATION
  } walk_kind_e;

  localparam int WALK_SET = SF_SETS - 4;

  // A timeout well above the leaver's answer delay
  function automatic int walk_timeout();
    int limit;
    limit = 8 * SF_SETS + 1024;
    return limit > 65535 ? 65535 : limit;
  endfunction

  function automatic int walk_answer_delay();
    return 6 * SF_SETS;
  endfunction

  // Leaver answers its snoops late and drops clean lines silently, then
  // lowers coh_req. Returns the cycle coh_req fell.
  task automatic walk_start_leave(int leaver, output longint lowered);
    longint start;
    cl[leaver].silent_drop_pct = 100;
    cl[leaver].snoop_delay_min = walk_answer_delay();
    cl[leaver].snoop_delay_max = walk_answer_delay();
    cl[leaver].coh_leave();
    start = cycle;
    while (cl[leaver].link != LINK_LEAVING) begin
      cycles(1);
      if (cycle - start > 2000) fail("leaving cluster did not lower coh_req");
    end
    lowered = cycle;
  endtask

  // The snoop of the line reaches the leaver before the walk can have
  // reached its set, at most one set a cycle
  task automatic walk_expect_snoop(int leaver, line_key_t line, snp_op_e op, longint lowered);
    longint start;
    int     index;
    start = cycle;
    index = snoop_waiting(leaver, line);
    while (index < 0) begin
      cycles(1);
      index = snoop_waiting(leaver, line);
      if (cycle - start > 1000) fail($sformatf("leaver not snooped for line %h", line));
    end
    if (cl[leaver].snoops[index].flit.op != op) begin
      fail($sformatf("leaver got %s for line %h, expected %s",
                     cl[leaver].snoops[index].flit.op.name(), line, op.name()));
    end
    if (cl[leaver].snoops[index].received - lowered >= WALK_SET - 8) begin
      fail($sformatf("snoop of line %h reached the leaver %0d cycles after coh_req fell", line,
                     cl[leaver].snoops[index].received - lowered));
    end
  endtask

  // The walk is over and the leaver has not answered: it stays LEAVING
  task automatic walk_expect_held(int leaver);
    int state;
    wait_walk_done();
    read_coh_state(leaver, state);
    if (state != COH_FIELD_LEAVING) fail($sformatf("leaver in state %0d after its walk", state));
    if (hn_cl_coh_ack[leaver] !== 1'b1) fail("coh_ack fell with a snoop unanswered");
    if (cl[leaver].snoops.size() == 0) fail("leaver answered before its walk ended");
  endtask

  // coh_ack falls only once the leaver owes nothing, and the cluster is IDLE
  task automatic walk_expect_end(int leaver);
    longint start;
    int     state;
    start = cycle;
    while (cl[leaver].link != LINK_OFF || hn_cl_coh_ack[leaver] === 1'b1) begin
      if (hn_cl_coh_ack[leaver] !== 1'b1 && (cl[leaver].snoops.size() != 0 ||
                                              cl[leaver].srsp_q.size() != 0 ||
                                              cl[leaver].wdat_q.size() != 0)) begin
        fail("coh_ack fell while the leaver still owed a snoop answer");
      end
      cycles(1);
      if (cycle - start > 20 * SF_SETS) fail("leaver's coh_ack did not fall");
    end
    read_coh_state(leaver, state);
    if (state != COH_FIELD_IDLE) fail($sformatf("leaver in state %0d after coh_ack fell", state));
    cl[leaver].snoop_delay_min = 0;
    cl[leaver].snoop_delay_max = 2;
    cl[leaver].silent_drop_pct = 30;
  endtask

  // Healthy clusters kept their link and got no error, and nothing was
  // logged
  task automatic walk_expect_healthy(int leaver, int fences[N_CLUSTERS],
                                     int errors[N_CLUSTERS]);
    logic [31:0] words[$];
    for (int c = 0; c < N_CLUSTERS; c++) begin
      if (c == leaver) continue;
      if (cl[c].fences != fences[c]) fail($sformatf("healthy cluster %0d was fenced", c));
      if (errors_received(c) != errors[c]) fail($sformatf("healthy cluster %0d got an error", c));
    end
    drain_syndromes(words);
    if (words.size() != 0) fail($sformatf("%0d syndrome entries logged", words.size() / 2));
  endtask

  // Snoop answers of one cluster at its port
  int     answer_cluster = -1;
  longint answer_cycle   = -1;

  always @(posedge clk) begin
    if (answer_cluster >= 0 && cl_hn_srsp_valid[answer_cluster] === 1'b1 &&
        cl_hn_srsp_flit[answer_cluster].op != SRSP_COMP_ACK) begin
      answer_cycle = cycle;
    end
  end

  // One leave with the request of the kind live across the walk, on lines
  // of the given tag. With answer_at negative the leaver answers long after
  // the walk, and otherwise that many cycles after coh_req fell. The
  // leaver joins again at the end, and every line used is made invalid.
  task automatic leave_walk_round(walk_kind_e kind, int tag, int answer_at,
                                  output longint walk_cycles);
    line_key_t   line;
    line_key_t   held[$];
    int          leaver;
    int          healthy;
    int          ticket;
    int          index;
    int          fences[N_CLUSTERS];
    int          errors[N_CLUSTERS];
    bit          snooped;
    bit          released;
    snp_op_e     snoop;
    longint      lowered;
    logic [31:0] status;
    logic [31:0] words[$];
    leaver  = last_cluster();
    healthy = 0;
    line    = line_at(WALK_SET, tag);
    answer_cluster = leaver;
    answer_cycle   = -1;

    // Line held by the leaver: E alone, or S beside the healthy owner in O.
    // For a back-invalidation the leaver holds every way of the set E and
    // the healthy cluster misses in it.
    case (kind)
      WALK_UPGRADE, WALK_WRITE_BACK: begin
        do_request(healthy, REQ_READ_UNIQUE, line, END_DATA, GRANT_UC, 1'b1);
        do_request(leaver, REQ_READ_SHARED, line, END_DATA, GRANT_SC);
        expect_state(healthy, line, CL_O);
        held.push_back(line);
      end
      WALK_BACK_INVALIDATION: begin
        for (int way = 0; way < SF_WAYS; way++) begin
          held.push_back(line_at(WALK_SET, tag + way));
          do_request(leaver, REQ_READ_SHARED, held[way], END_DATA, GRANT_UC);
        end
        line = line_at(WALK_SET, tag + SF_WAYS + 1);
      end
      default: begin
        do_request(leaver, REQ_READ_SHARED, line, END_DATA, GRANT_UC);
        held.push_back(line);
      end
    endcase
    wait_quiet();
    drain_syndromes(words);
    for (int c = 0; c < N_CLUSTERS; c++) begin
      fences[c] = cl[c].fences;
      errors[c] = errors_received(c);
    end

    // Leave, and the healthy cluster's request right after coh_req falls
    walk_start_leave(leaver, lowered);
    snooped = 1'b1;
    case (kind)
      WALK_READ_UNIQUE: begin
        ticket = cl[healthy].read_unique(line);
        snoop  = SNP_UNIQUE;
      end
      WALK_UPGRADE: begin
        ticket = cl[healthy].upgrade(line);
        snoop  = SNP_INVALID;
      end
      WALK_WRITE_BACK: begin
        hold_wdat(healthy);
        ticket  = cl[healthy].write_back(line);
        snooped = 1'b0;
      end
      WALK_MAKE_INVALID: begin
        ticket = cl[healthy].request(REQ_MAKE_INVALID, line);
        snoop  = SNP_INVALID;
      end
      WALK_CLEAN_SHARED: begin
        ticket = cl[healthy].request(REQ_CLEAN_SHARED, line);
        snoop  = SNP_CLEAN_SHARED;
      end
      WALK_CLEAN_INVALID: begin
        ticket = cl[healthy].request(REQ_CLEAN_INVALID, line);
        snoop  = SNP_CLEAN_INVALID;
      end
      default: begin
        ticket = cl[healthy].read_shared(line);
        snoop  = SNP_CLEAN_INVALID;
      end
    endcase

    // The snoop waits at the leaver while the walk runs
    if (kind == WALK_BACK_INVALIDATION) begin
      longint start;
      int     victim;
      start  = cycle;
      victim = -1;
      while (victim < 0) begin
        foreach (held[i]) if (snoop_waiting(leaver, held[i]) >= 0) victim = i;
        cycles(1);
        if (cycle - start > 1000) fail("no back-invalidation reached the leaver");
      end
      walk_expect_snoop(leaver, held[victim], SNP_CLEAN_INVALID, lowered);
      index = snoop_waiting(leaver, held[victim]);
    end else if (snooped) begin
      walk_expect_snoop(leaver, line, snoop, lowered);
      index = snoop_waiting(leaver, line);
    end else begin
      wait_done(healthy, ticket);
      expect_result(healthy, ticket, END_GRANT);
    end
    if (snooped && answer_at >= 0) cl[leaver].snoops[index].due = lowered + answer_at;

    // Length of the walk, read back to back
    // Length of the walk, read back to back. Held write-back data leaves
    // at answer_at, or once the walk has ended.
    released = snooped;
    do begin
      reg_read(REG_STATUS, status);
      if (!released && answer_at >= 0 && cycle >= lowered + answer_at) begin
        release_wdat(healthy);
        released = 1'b1;
      end
    end while (status[STATUS_WALK_BUSY]);
    walk_cycles = cycle - lowered;
    if (snooped && answer_at < 0) walk_expect_held(leaver);
    if (!released && answer_at >= 0) begin
      while (cycle < lowered + answer_at) cycles(1);
    end
    if (!released) release_wdat(healthy);

    // The request ends as the table gives it, after the leaver's answer
    wait_done(healthy, ticket, 20 * SF_SETS);
    if (snooped && (answer_cycle < 0 || cl[healthy].results[ticket].ended <= answer_cycle)) begin
      fail($sformatf("request ended in cycle %0d, the leaver answered in cycle %0d",
                     cl[healthy].results[ticket].ended, answer_cycle));
    end
    case (kind)
      WALK_READ_UNIQUE:       expect_result(healthy, ticket, END_DATA, GRANT_UC);
      WALK_UPGRADE:           expect_result(healthy, ticket, END_COMP, GRANT_UD);
      WALK_WRITE_BACK:        expect_result(healthy, ticket, END_GRANT);
      WALK_BACK_INVALIDATION: expect_result(healthy, ticket, END_DATA, GRANT_UC);
      default:                expect_result(healthy, ticket, END_COMP);
    endcase
    walk_expect_end(leaver);
    wait_quiet();
    case (kind)
      WALK_READ_UNIQUE, WALK_UPGRADE: expect_state(healthy, line, CL_M);
      WALK_BACK_INVALIDATION:         expect_state(healthy, line, CL_E);
      default:                        expect_state(healthy, line, CL_I);
    endcase
    walk_expect_healthy(leaver, fences, errors);

    // Presence after the leave, through exact outcomes. The leaver joins
    // first, so that a bit of it left behind draws a snoop at its port.
    // After a back-invalidation the healthy cluster reads all but one of
    // the old lines, which fills the set without a victim.
    cycles(SF_SETS + 128);
    join_clusters(1 << leaver);
    case (kind)
      WALK_READ_UNIQUE, WALK_UPGRADE: ;
      WALK_BACK_INVALIDATION: begin
        for (int i = 0; i + 1 < held.size(); i++) exact_read(healthy, held[i], GRANT_UC, "after the leave");
      end
      default: exact_read(healthy, line, GRANT_UC, "after the leave");
    endcase
    exact_read(leaver, line, GRANT_SC, "after the leaver joined again");
    walk_expect_healthy(leaver, fences, errors);

    // Lines of the round made invalid for the next
    foreach (held[i]) do_request(healthy, REQ_MAKE_INVALID, held[i], END_COMP);
    if (kind == WALK_BACK_INVALIDATION) do_request(healthy, REQ_MAKE_INVALID, line, END_COMP);
    wait_quiet();
  endtask

  task automatic test_leave_walk(walk_kind_e kind);
    longint walk_cycles;
    need_clusters(2);
    reg_write(REG_TIMEOUT, 32'(walk_timeout()));
    cl[last_cluster()].cache_lines = 2 * SF_WAYS + 4;
    join_clusters(CL_ALL);
    leave_walk_round(kind, 0, -1, walk_cycles);
    pass();
  endtask

  // The leaver's answer swept across the end of the walk, from RACE_SPAN
  // cycles before it to a few after, so that the transaction's own update
  // of the set meets the walk's clear of the leaver's bit in the pipeline.
  // For a write-back the held data is released at those times instead.
  // The first round measures the walk. A request that must wait for the
  // answer is checked not to end before it in every round.
  localparam int RACE_SPAN = 40;
  localparam int RACE_STEP = 2;

  task automatic test_leave_race(walk_kind_e kind);
    longint walk_cycles;
    longint measured;
    int     round;
    need_clusters(2);
    reg_write(REG_TIMEOUT, 32'(walk_timeout()));
    cl[last_cluster()].cache_lines = 2 * SF_WAYS + 4;
    join_clusters(CL_ALL);
    leave_walk_round(kind, 0, -1, measured);
    $display("LEAVE_RACE walk of %0d cycles", measured);
    round = 1;
    for (int offset = -RACE_SPAN; offset <= 8; offset += RACE_STEP) begin
      leave_walk_round(kind, round * (SF_WAYS + 2), int'(measured) + offset, walk_cycles);
      $display("LEAVE_RACE round %0d answer %0d cycles from the walk's end, walk %0d", round,
               offset, walk_cycles);
      round++;
    end
    pass();
  endtask

  // ==========================================================================
  // Leave walk against a scrub move into the lost-line table
  // ==========================================================================

  // A fenced owner leaves an OW line poisoned with the leaver as its sharer,
  // in set SF_SETS-4. The scrub probe of that set moves the line into the
  // lost-line table and back-invalidates the leaver, which holds the
  // SnpCleanInvalid unanswered. The leave walk runs ahead of scrub probes,
  // so the move cannot start inside the walk. The leaver therefore drops its
  // copy and lowers coh_req with the snoop outstanding, as the handshake
  // allows, and the walk passes the set while the move's back-invalidation
  // is live. coh_ack falls after the answer, the table holds the line with
  // its owner, and the line answers error 8 until MakeInvalid.
  localparam int MOVE_INTERVAL = 8;

  task automatic test_leave_walk_scrub_move();
    line_key_t   line;
    line_key_t   bait;
    line_key_t   lost_line;
    int          leaver;
    int          owner;
    int          healthy;
    int          ticket;
    int          index;
    int          lost_owner;
    int          fences[N_CLUSTERS];
    int          errors[N_CLUSTERS];
    bit          valid;
    longint      lowered;
    longint      start;
    logic [31:0] words[$];
    need_clusters(2);
    leaver  = last_cluster();
    owner   = survivor(1);
    healthy = survivor(0);
    line    = line_at(WALK_SET, 0);
    bait    = line_at(40, 0);
    reg_write(REG_TIMEOUT, 32'd256);
    join_clusters(CL_ALL);

    // OW of the owner with the leaver as sharer, then the owner is fenced
    do_request(owner, REQ_READ_UNIQUE, line, END_DATA, GRANT_UC, 1'b1);
    do_request(leaver, REQ_READ_SHARED, line, END_DATA, GRANT_SC);
    do_request(owner, REQ_READ_UNIQUE, bait, END_DATA, GRANT_UC, 1'b1);
    expect_state(owner, line, CL_O);
    cl[owner].silent = 1'b1;
    ticket = cl[leaver].read_shared(bait);
    wait_done(leaver, ticket);
    expect_result(leaver, ticket, END_ERROR, GRANT_I, ERR_POISON);
    wait_fenced(owner);
    rejoin_fenced(owner);
    do_request(leaver, REQ_MAKE_INVALID, bait, END_COMP);
    expect_state(leaver, line, CL_S);
    expect_lost_status(0, 0, -1);
    wait_quiet();
    drain_syndromes(words);
    reg_write(REG_TIMEOUT, 32'(walk_timeout()));
    for (int c = 0; c < N_CLUSTERS; c++) begin
      fences[c] = cl[c].fences;
      errors[c] = errors_received(c);
    end

    // The scrubber reaches the set and moves the line
    cl[leaver].snoop_delay_min = walk_answer_delay();
    cl[leaver].snoop_delay_max = walk_answer_delay();
    reg_write(REG_SCRUB_INTERVAL, 32'(MOVE_INTERVAL));
    reg_write(REG_CTRL, 32'h1);
    start = cycle;
    index = snoop_waiting(leaver, line);
    while (index < 0) begin
      cycles(1);
      index = snoop_waiting(leaver, line);
      if (cycle - start > 4 * SF_SETS * MOVE_INTERVAL + 20000) fail("the poisoned line never moved");
    end
    if (cl[leaver].snoops[index].flit.op != SNP_CLEAN_INVALID) begin
      fail($sformatf("leaver got %s for the moved line", cl[leaver].snoops[index].flit.op.name()));
    end
    reg_write(REG_CTRL, 32'h0);

    // Leave with the back-invalidation unanswered
    cl[leaver].silent_drop_pct = 100;
    cl[leaver].random_on = 1'b0;
    cl[leaver].drop(line);
    cl[leaver].coh_req = 1'b0;
    cl[leaver].link = LINK_LEAVING;
    rm.unsettled_until = cycle + 64'd1_000_000;
    lowered = cycle;
    walk_expect_held(leaver);
    walk_expect_end(leaver);
    wait_quiet();
    walk_expect_healthy(leaver, fences, errors);

    // The line is in the table with its owner, and poisoned until MakeInvalid
    expect_lost_status(1, 0, -1);
    read_lost_entry(0, valid, lost_owner, lost_line);
    if (!valid || lost_owner != owner || lost_line != line) begin
      fail($sformatf("lost entry 0 valid %0d cluster %0d line %h, expected cluster %0d line %h",
                     valid, lost_owner, lost_line, owner, line));
    end
    ticket = cl[healthy].read_shared(line);
    wait_done(healthy, ticket);
    expect_result(healthy, ticket, END_ERROR, GRANT_I, ERR_POISON);
    do_request(healthy, REQ_MAKE_INVALID, line, END_COMP);
    expect_lost_status(0, 0, -1);
    drain_syndromes(words);
    expect_logged(words, SYN_POISON, ERR_POISON, healthy, line);
    if (words.size() != 2) fail($sformatf("%0d syndrome entries, expected 1", words.size() / 2));

    // Presence after the leave, through exact outcomes
    cycles(SF_SETS + 128);
    join_clusters(1 << leaver);
    exact_read(healthy, line, GRANT_UC, "after the move and the leave");
    exact_read(leaver, line, GRANT_SC, "after the leaver joined again");
    wait_quiet();
    pass();
  endtask
