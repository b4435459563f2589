// ============================================================================
// cghn_tests_undecided.svh : undecided requests of a fenced cluster
// ============================================================================

  // ==========================================================================
  // Fence causes and port watches
  // ==========================================================================

  typedef enum int {
    UNDECIDED_SNP_CREDIT,
    UNDECIDED_COMP_ACK,
    UNDECIDED_DAT_CREDIT,
    UNDECIDED_RSP_CREDIT,
    UNDECIDED_WRITE_DATA,
    UNDECIDED_SNOOP,
    UNDECIDED_CAUSES
  } undecided_cause_e;

  // First set of the lines of each round, and the cycles by which a cause's
  // wait starts ahead of the healthy cluster's request
  localparam int UNDECIDED_SET  = 40;
  localparam int UNDECIDED_LEAD = 48;

  // Snoops of one line seen at one cluster, and back-invalidations of one set
  int        undecided_watch = -1;
  line_key_t undecided_line;
  int        undecided_set = -1;
  int        undecided_snoops = 0;
  int        undecided_back_invalidations = 0;

  always @(posedge clk) begin
    if (undecided_watch >= 0 && hn_cl_snp_valid[undecided_watch] === 1'b1) begin
      if (line_of(hn_cl_snp_flit[undecided_watch].addr) == undecided_line) undecided_snoops++;
      if (hn_cl_snp_flit[undecided_watch].op == SNP_CLEAN_INVALID &&
          rm.set_of(line_of(hn_cl_snp_flit[undecided_watch].addr)) == undecided_set) begin
        undecided_back_invalidations++;
      end
    end
  end

  task automatic undecided_watch_on(int cluster, line_key_t line, int set = -1);
    undecided_watch = cluster;
    undecided_line = line;
    undecided_set = set;
    undecided_snoops = 0;
    undecided_back_invalidations = 0;
  endtask

  task automatic undecided_wait_fence(int cluster, int fences, int limit = 2000);
    longint start;
    start = cycle;
    while (cl[cluster].fences == fences) begin
      cycles(1);
      if (cycle - start > limit) fail($sformatf("cluster %0d not fenced", cluster));
    end
  endtask

  // The faulty cluster joins with the credits that its cause needs. It
  // grants no SNP credit, so a snoop of the shared line waits at the home,
  // except where the cause is a snoop left unanswered, which takes its one
  // credit.
  task automatic undecided_join(int faulty, undecided_cause_e cause, bit first);
    cl[faulty].snp_credits     = cause == UNDECIDED_SNOOP ? 1 : 0;
    cl[faulty].dat_credits     = cause == UNDECIDED_DAT_CREDIT ? 1 : 8;
    cl[faulty].rsp_credits     = cause == UNDECIDED_RSP_CREDIT ? 1 : 8;
    cl[faulty].credit_pct      = 100;
    cl[faulty].snoop_delay_min = 0;
    cl[faulty].snoop_delay_max = 2;
    if (first) join_clusters(CL_ALL);
    else unfence_and_join(faulty);
  endtask

  // Starts the wait that fences the faulty cluster. The CompAck and the write
  // data are held by taking away the cluster's upstream credits of their
  // channel, so they stay queued.
  task automatic undecided_start_cause(int healthy, int faulty, undecided_cause_e cause,
                                       line_key_t other, line_key_t spare,
                                       output int healthy_ticket);
    int ticket;
    healthy_ticket = -1;
    case (cause)
      UNDECIDED_COMP_ACK: begin
        ticket = cl[faulty].read_shared(other);
        while (cl[faulty].req_q.size() != 0) cycles(1);
        cl[faulty].srsp_count = 0;
        wait_done(faulty, ticket);
      end
      UNDECIDED_DAT_CREDIT: begin
        cl[faulty].credit_pct = 0;
        void'(cl[faulty].read_shared(other));
      end
      UNDECIDED_RSP_CREDIT: begin
        cl[faulty].credit_pct = 0;
        void'(cl[faulty].request(REQ_CLEAN_SHARED, other));
        void'(cl[faulty].request(REQ_CLEAN_SHARED, spare));
      end
      UNDECIDED_WRITE_DATA: begin
        cl[faulty].wdat_count = 0;
        void'(cl[faulty].write_back(other));
      end
      UNDECIDED_SNOOP: begin
        cl[faulty].snoop_delay_min = 1_000_000;
        cl[faulty].snoop_delay_max = 1_000_000;
        healthy_ticket = cl[healthy].read_shared(other);
      end
      default: ;
    endcase
  endtask

  // ==========================================================================
  // Requests queued behind a transaction of their line
  // ==========================================================================

  // H and F share line L, and H has dropped its copy silently. H's ReadUnique
  // of L snoops F, whose SnpInvalid cannot complete, and 10 cycles later F
  // sends its own request of L, which waits behind H's transaction. F is
  // fenced for the cause of the round, whose wait starts ahead of H's
  // request. F's request is then undecided and must be discarded: H gets
  // UC, keeps L in M with no further snoop of L, and its stored data comes
  // back from memory after its write-back.
  task automatic undecided_queued_round(logic [3:0] op, undecided_cause_e cause, int round);
    line_key_t line;
    line_key_t other;
    line_key_t spare;
    int        healthy;
    int        faulty;
    int        fences;
    int        unique_ticket;
    int        other_ticket;
    healthy = 0;
    faulty  = last_cluster();
    line    = line_at(UNDECIDED_SET, round);
    other   = line_at(UNDECIDED_SET + 1, round);
    spare   = line_at(UNDECIDED_SET + 2, round);
    undecided_join(faulty, cause, round == 0);
    reg_write(REG_TIMEOUT, 32'd1024);

    // L shared by H and F, then dropped by H
    do_request(healthy, REQ_READ_SHARED, line, END_DATA, GRANT_UC);
    do_request(faulty, REQ_READ_SHARED, line, END_DATA, GRANT_SC);
    if (cause inside {UNDECIDED_WRITE_DATA, UNDECIDED_SNOOP}) begin
      do_request(faulty, REQ_READ_UNIQUE, other, END_DATA, GRANT_UC, 1'b1);
    end
    cl[healthy].drop(line);
    wait_quiet();
    reg_write(REG_TIMEOUT, 32'd128);
    fences = cl[faulty].fences;

    // The cause, H's ReadUnique, then F's request of L
    undecided_start_cause(healthy, faulty, cause, other, spare, other_ticket);
    if (cause != UNDECIDED_SNP_CREDIT) cycles(UNDECIDED_LEAD);
    undecided_watch_on(healthy, line);
    unique_ticket = cl[healthy].read_unique(line, 1'b1);
    cycles(10);
    void'(cl[faulty].request(op, line));
    undecided_wait_fence(faulty, fences);
    $display("[%0d] round %0d op %0d cause %s: cluster %0d fenced", cycle, round, op, cause.name(),
             faulty);

    wait_done(healthy, unique_ticket);
    expect_result(healthy, unique_ticket, END_DATA, GRANT_UC);
    if (other_ticket >= 0) begin
      wait_done(healthy, other_ticket);
      expect_result(healthy, other_ticket, END_ERROR, GRANT_I, ERR_POISON);
    end
    cycles(400);
    wait_walk_done();
    cycles(64);
    if (undecided_snoops != 0) begin
      fail($sformatf("round %0d: %0d snoops of line %h reached cluster %0d after the fence of %0d",
                     round, undecided_snoops, line, healthy, faulty));
    end
    expect_state(healthy, line, CL_M);
    undecided_watch = -1;

    // H's data reaches memory and comes back
    do_request(healthy, REQ_WRITE_BACK, line, END_GRANT);
    do_request(healthy, REQ_READ_SHARED, line, END_DATA, GRANT_UC);
    if (cause inside {UNDECIDED_WRITE_DATA, UNDECIDED_SNOOP}) begin
      do_request(healthy, REQ_MAKE_INVALID, other, END_COMP);
    end
    reg_write(REG_TIMEOUT, 32'd1024);
  endtask

  task automatic test_undecided_queued(logic [3:0] op);
    int round;
    need_clusters(2);
    make_pool(1, 4);
    u_mem.latency_min = 4;
    u_mem.latency_max = 8;
    round = 0;
    for (int cause = 0; cause < UNDECIDED_CAUSES; cause++) begin
      undecided_queued_round(op, undecided_cause_e'(cause), round);
      round++;
    end
    wait_quiet();
    pass();
  endtask

  // ==========================================================================
  // Request parked for a way
  // ==========================================================================

  // H holds line X unique. F's ReadShared of X takes the CompData from H's
  // snoop and F never sends its CompAck. H then reads one line per way of
  // set S, whose memory reads take 2,000 cycles, and about 100 cycles later
  // F sends a ReadUnique of L in S, which finds no way to take and waits.
  // F is fenced for its CompAck, so its ReadUnique is undecided: no line of
  // H is back-invalidated for it, and once the reads end H's ReadShared of
  // L gets L's data from memory with UC.
  task automatic test_undecided_way();
    line_key_t held   [$];
    line_key_t line;
    line_key_t shared;
    int        tickets[$];
    int        healthy;
    int        faulty;
    int        fences;
    int        ticket;
    int        set;
    need_clusters(2);
    healthy = 0;
    faulty  = last_cluster();
    set     = UNDECIDED_SET;
    line    = line_at(set, SF_WAYS);
    shared  = line_at(set + 1, 0);
    make_pool(1, 4);
    u_mem.latency_min = 4;
    u_mem.latency_max = 4;
    cl[healthy].cache_lines = SF_WAYS + 8;
    join_clusters(CL_ALL);
    reg_write(REG_TIMEOUT, 32'd256);
    do_request(healthy, REQ_READ_UNIQUE, shared, END_DATA, GRANT_UC, 1'b0);
    wait_quiet();
    fences = cl[faulty].fences;

    // Every way of S used by a live read
    u_mem.latency_min = 2000;
    u_mem.latency_max = 2000;
    undecided_watch_on(healthy, line, set);
    for (int way = 0; way < SF_WAYS; way++) begin
      held.push_back(line_at(set, way));
      tickets.push_back(cl[healthy].read_shared(line_at(set, way)));
    end
    cycles(20);

    // F's CompAck held back, then its ReadUnique of L
    ticket = cl[faulty].read_shared(shared);
    while (cl[faulty].req_q.size() != 0) cycles(1);
    cl[faulty].srsp_count = 0;
    wait_done(faulty, ticket);
    expect_result(faulty, ticket, END_DATA, GRANT_SC);
    cycles(80);
    void'(cl[faulty].read_unique(line, 1'b1));
    undecided_wait_fence(faulty, fences);

    foreach (tickets[i]) begin
      wait_done(healthy, tickets[i], 4000);
      expect_result(healthy, tickets[i], END_DATA, GRANT_UC);
    end
    u_mem.latency_min = 4;
    u_mem.latency_max = 4;
    wait_walk_done();
    cycles(200);
    if (undecided_back_invalidations != 0) begin
      fail($sformatf("%0d back-invalidations of set %0d reached cluster %0d for a fenced request",
                     undecided_back_invalidations, set, healthy));
    end
    undecided_watch = -1;
    foreach (held[i]) expect_state(healthy, held[i], CL_E);

    // L was never held, so memory's data comes back
    do_request(healthy, REQ_READ_SHARED, line, END_DATA, GRANT_UC);
    reg_write(REG_TIMEOUT, 32'd1024);
    wait_quiet();
    pass();
  endtask

  // ==========================================================================
  // Request waiting for its victim's back-invalidation
  // ==========================================================================

  // H holds every way of set S unique and answers snoops 200 cycles late.
  // F takes a CompData and holds back its CompAck, and 120 cycles later
  // sends a ReadUnique of a new line L of S. Its victim, a line of H, gets a
  // SnpCleanInvalid, and F is fenced for its CompAck before H answers. F's
  // ReadUnique is then undecided: L is not poisoned, and H's ReadShared of L
  // afterwards gets memory's data.
  task automatic test_undecided_victim();
    line_key_t line;
    line_key_t other;
    int        tickets[$];
    int        healthy;
    int        faulty;
    int        fences;
    int        ticket;
    int        set;
    need_clusters(2);
    healthy = 0;
    faulty  = last_cluster();
    set     = UNDECIDED_SET + 3;
    line    = line_at(set, SF_WAYS);
    other   = line_at(set + 1, 0);
    make_pool(1, 4);
    u_mem.latency_min = 4;
    u_mem.latency_max = 4;
    cl[healthy].cache_lines = SF_WAYS + 8;
    join_clusters(CL_ALL);
    reg_write(REG_TIMEOUT, 32'd256);
    for (int way = 0; way < SF_WAYS; way++) begin
      tickets.push_back(cl[healthy].read_unique(line_at(set, way), 1'b0));
      while (cl[healthy].txns.size() >= 4) cycles(1);
    end
    foreach (tickets[i]) begin
      wait_done(healthy, tickets[i]);
      expect_result(healthy, tickets[i], END_DATA, GRANT_UC);
    end
    wait_quiet();
    fences = cl[faulty].fences;
    cl[healthy].snoop_delay_min = 200;
    cl[healthy].snoop_delay_max = 200;
    undecided_watch_on(healthy, line, set);

    // F's CompAck held back, then its ReadUnique of L
    ticket = cl[faulty].read_shared(other);
    while (cl[faulty].req_q.size() != 0) cycles(1);
    cl[faulty].srsp_count = 0;
    wait_done(faulty, ticket);
    expect_result(faulty, ticket, END_DATA, GRANT_UC);
    cycles(120);
    void'(cl[faulty].read_unique(line, 1'b1));
    undecided_wait_fence(faulty, fences, 1000);
    if (undecided_back_invalidations != 1) begin
      fail($sformatf("%0d back-invalidations of set %0d reached cluster %0d before the fence, expected one",
                     undecided_back_invalidations, set, healthy));
    end
    cl[healthy].snoop_delay_min = 0;
    cl[healthy].snoop_delay_max = 2;
    wait_idle(1 << healthy);
    wait_walk_done();
    cycles(200);
    undecided_watch = -1;

    // L was never held, so memory's data comes back without error 8
    do_request(healthy, REQ_READ_SHARED, line, END_DATA, GRANT_UC);
    reg_write(REG_TIMEOUT, 32'd1024);
    wait_quiet();
    pass();
  endtask
