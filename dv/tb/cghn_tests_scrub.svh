// ============================================================================
// cghn_tests_scrub.svh : directed scrub queries crossing requests
// ============================================================================

  // ==========================================================================
  // Settings
  // ==========================================================================

  // The marker line sits this many sets ahead of the target in the walk, so
  // its query tells when the target set will be probed
  localparam int CROSS_MARKER_GAP   = 2;

  // Cycles that the setup of one round may take before the walk reaches it
  localparam int CROSS_SETUP_CYCLES = 400;

  // Answer delay of the slow holder, which keeps the query of its set open
  localparam int CROSS_SLOW_ANSWER  = 20;

  // Request placement around the predicted query of the target set
  localparam int CROSS_OFFSET_FIRST = -14;
  localparam int CROSS_OFFSET_LAST  = 8;
  localparam int CROSS_OFFSET_STEP  = 2;

  localparam int CROSS_MISS_LIMIT   = 20;
  localparam int CROSS_BEACONS      = 8;

  typedef enum int {
    CROSS_READ_SHARED,
    CROSS_READ_STALE,
    CROSS_READ_UNIQUE,
    CROSS_WRITE_BACK,
    CROSS_MAKE_INVALID,
    CROSS_KINDS
  } cross_kind_e;

  // ==========================================================================
  // Port events
  // ==========================================================================

  typedef enum int {
    SEEN_QUERY,
    SEEN_SNOOP,
    SEEN_ANSWER,
    SEEN_REQUEST
  } seen_kind_e;

  typedef struct {
    longint     cycle;
    seen_kind_e kind;
    int         cluster;
    line_key_t  line;
    int         op;
    int         trk;
    int         way;
    int         state;
  } seen_t;

  bit     cross_watch_on = 1'b0;
  seen_t  cross_seen[$];
  int     cross_last_set = -1;
  longint cross_last_cycle;
  int     cross_queries;
  int     cross_idle_answers;
  bit     cross_open_query[int];

  function automatic int query_key(int cluster, int trk, int way);
    return (cluster << 16) | (trk << 8) | way;
  endfunction

  // Snoops, query answers and requests of every cluster, as seen at the
  // ports. The last query seen gives the position of the walk.
  always @(posedge clk) begin
    if (cross_watch_on && rst_n === 1'b1) begin
      for (int c = 0; c < N_CLUSTERS; c++) begin
        seen_t seen;
        seen.cycle   = cycle;
        seen.cluster = c;
        if (hn_cl_snp_valid[c] === 1'b1) begin
          seen.line  = line_of(hn_cl_snp_flit[c].addr);
          seen.op    = int'(hn_cl_snp_flit[c].op);
          seen.trk   = int'(hn_cl_snp_flit[c].trk_idx);
          seen.way   = int'(hn_cl_snp_flit[c].way);
          seen.state = -1;
          if (hn_cl_snp_flit[c].op == SNP_QUERY) begin
            seen.kind = SEEN_QUERY;
            cross_last_set   = int'(seen.line % SF_SETS);
            cross_last_cycle = cycle;
            cross_queries++;
            cross_open_query[query_key(c, seen.trk, seen.way)] = 1'b1;
          end else begin
            seen.kind = SEEN_SNOOP;
          end
          cross_seen.push_back(seen);
        end
        if (cl_hn_srsp_valid[c] === 1'b1 && cl_hn_srsp_flit[c].op != SRSP_COMP_ACK) begin
          seen.kind  = SEEN_ANSWER;
          seen.line  = '0;
          seen.op    = int'(cl_hn_srsp_flit[c].op);
          seen.trk   = int'(cl_hn_srsp_flit[c].trk_idx);
          seen.way   = int'(cl_hn_srsp_flit[c].way);
          seen.state = int'(cl_hn_srsp_flit[c].state);
          if (cross_open_query.exists(query_key(c, seen.trk, seen.way))) begin
            cross_open_query.delete(query_key(c, seen.trk, seen.way));
            if (cl_hn_srsp_flit[c].state == CL_I) cross_idle_answers++;
          end
          cross_seen.push_back(seen);
        end
        if (cl_hn_req_valid[c] === 1'b1) begin
          seen.kind  = SEEN_REQUEST;
          seen.line  = line_of(cl_hn_req_flit[c].addr);
          seen.op    = int'(cl_hn_req_flit[c].op);
          seen.trk   = -1;
          seen.way   = -1;
          seen.state = -1;
          cross_seen.push_back(seen);
        end
      end
    end
  end

  // First event of a kind and line from a cycle on, of one cluster or of
  // any (cluster -1), or -1
  function automatic int seen_find(seen_kind_e kind, line_key_t line, int cluster, longint from);
    foreach (cross_seen[i]) begin
      if (cross_seen[i].kind == kind && cross_seen[i].line == line && cross_seen[i].cycle >= from &&
          (cluster < 0 || cross_seen[i].cluster == cluster)) begin
        return i;
      end
    end
    return -1;
  endfunction

  // Answer to the query at an index, or -1 while it is open
  function automatic int seen_answer(int query);
    for (int i = query + 1; i < cross_seen.size(); i++) begin
      if (cross_seen[i].kind == SEEN_ANSWER && cross_seen[i].cluster == cross_seen[query].cluster &&
          cross_seen[i].trk == cross_seen[query].trk && cross_seen[i].way == cross_seen[query].way) begin
        return i;
      end
    end
    return -1;
  endfunction

  // Set that the walk probes at the current cycle, from the last query seen
  function automatic int walk_position(int interval);
    return int'((longint'(cross_last_set) + (cycle - cross_last_cycle) / interval) % SF_SETS);
  endfunction

  task automatic wait_query(line_key_t line, longint from, int limit, output int index);
    longint start;
    start = cycle;
    index = seen_find(SEEN_QUERY, line, -1, from);
    while (index < 0) begin
      @(posedge clk);
      if (cycle - start > limit) fail($sformatf("no scrub query of line %h after %0d cycles", line,
                                                limit));
      index = seen_find(SEEN_QUERY, line, -1, from);
    end
  endtask

  task automatic wait_answer(int query, int limit, output int index);
    longint start;
    start = cycle;
    index = seen_answer(query);
    while (index < 0) begin
      @(posedge clk);
      if (cycle - start > limit) fail($sformatf("scrub query of line %h not answered",
                                                cross_seen[query].line));
      index = seen_answer(query);
    end
  endtask

  // ==========================================================================
  // Rounds
  // ==========================================================================

  int cross_before[CROSS_KINDS];
  int cross_after [CROSS_KINDS];
  int cross_apart [CROSS_KINDS];
  int cross_misses;

  // Snoops of a line other than queries, from a cycle on, as one bit per
  // snoop type of each cluster
  function automatic void line_snoops(line_key_t line, longint from, output int count,
                                      output int ops[N_CLUSTERS], output longint first);
    count = 0;
    first = -1;
    for (int c = 0; c < N_CLUSTERS; c++) ops[c] = 0;
    foreach (cross_seen[i]) begin
      if (cross_seen[i].kind != SEEN_SNOOP || cross_seen[i].line != line) continue;
      if (cross_seen[i].cycle < from) continue;
      count++;
      ops[cross_seen[i].cluster] |= 1 << cross_seen[i].op;
      if (first < 0) first = cross_seen[i].cycle;
    end
  endfunction

  // One request of a kind on line A of the target set, placed offset cycles
  // from the predicted query of the set. The holder keeps A, the other
  // holder keeps B in the same set so that the set is queried whatever
  // happens to A, and the marker holder keeps M two sets ahead.
  task automatic cross_round(cross_kind_e kind, int offset, int interval, bit slow,
                             output bit placed);
    int          requester;
    int          holder;
    int          other;
    int          marker_holder;
    int          actor;
    int          lead;
    int          set;
    line_key_t   line;
    line_key_t   other_line;
    line_key_t   marker;
    longint      start;
    longint      setup_end;
    longint      issue_at;
    longint      marker_query;
    longint      request_cycle;
    longint      ended;
    longint      first_snoop;
    int          index;
    int          ticket;
    int          other_query;
    int          other_answer;
    int          line_query;
    int          line_answer;
    int          snoop_count;
    int          snoop_ops[N_CLUSTERS];
    int          request_index;
    line_data_t  mem_before;
    string       where;

    requester     = 0;
    holder        = role(1);
    other         = role(2);
    marker_holder = role(3);

    // Target set far enough ahead of the walk for the setup to end first
    lead = (CROSS_SETUP_CYCLES + interval - 1) / interval + CROSS_MARKER_GAP + 1;
    set = (walk_position(interval) + lead) % SF_SETS;
    line       = line_at(set, 0);
    other_line = line_at(set, 1);
    marker     = line_at((set - CROSS_MARKER_GAP + SF_SETS) % SF_SETS, 0);
    where = $sformatf("kind %s offset %0d interval %0d slow %0d line %h", kind.name(), offset,
                      interval, slow, line);

    cross_seen.delete();
    start = cycle;
    cl[other].snoop_delay_min = slow ? CROSS_SLOW_ANSWER : 0;
    cl[other].snoop_delay_max = slow ? CROSS_SLOW_ANSWER : 2;

    // Holders
    do_request(marker_holder, REQ_READ_SHARED, marker, END_DATA, GRANT_UC);
    do_request(other, REQ_READ_SHARED, other_line, END_DATA, GRANT_UC);
    if (kind == CROSS_READ_STALE) begin
      do_request(holder, REQ_READ_SHARED, line, END_DATA, GRANT_UC);
      cl[holder].drop(line);
    end else begin
      do_request(holder, REQ_READ_UNIQUE, line, END_DATA, GRANT_UC, 1'b1);
    end
    setup_end = cycle;

    // The marker's query fixes the time of the target's probe. A walk that
    // reached the marker during the setup leaves the round unplaced.
    wait_query(marker, start, 4 * lead * interval + 1000, index);
    marker_query = cross_seen[index].cycle;
    placed = marker_query > setup_end;
    if (placed) begin
      issue_at = marker_query + CROSS_MARKER_GAP * interval + offset;
      while (cycle < issue_at) @(posedge clk);
      mem_before = rm.mem_read(line);
      actor = kind == CROSS_WRITE_BACK ? holder : requester;
      case (kind)
        CROSS_READ_SHARED, CROSS_READ_STALE: ticket = cl[requester].read_shared(line);
        CROSS_READ_UNIQUE:  ticket = cl[requester].read_unique(line);
        CROSS_WRITE_BACK:   ticket = cl[holder].write_back(line);
        default:            ticket = cl[requester].request(REQ_MAKE_INVALID, line);
      endcase
      wait_done(actor, ticket);
      ended = cl[actor].results[ticket].ended;

      // Outcome of the table, which holds in either order
      case (kind)
        CROSS_READ_SHARED: begin
          expect_result(requester, ticket, END_DATA, GRANT_SC);
          expect_state(requester, line, CL_S);
          expect_state(holder, line, CL_O);
        end
        CROSS_READ_STALE: begin
          expect_result(requester, ticket, END_DATA, GRANT_UC);
          expect_state(requester, line, CL_E);
        end
        CROSS_READ_UNIQUE: begin
          expect_result(requester, ticket, END_DATA, GRANT_UD);
          expect_state(requester, line, CL_M);
          expect_state(holder, line, CL_I);
        end
        CROSS_WRITE_BACK: begin
          expect_result(holder, ticket, END_GRANT);
          expect_state(holder, line, CL_I);
        end
        default: begin
          expect_result(requester, ticket, END_COMP);
          expect_state(holder, line, CL_I);
        end
      endcase

      // The probe of the target set, seen by the query of B
      wait_query(other_line, marker_query + 1, 8 * interval + 200, other_query);
      wait_answer(other_query, 4 * CROSS_SLOW_ANSWER + 200, other_answer);
      line_query = -1;
      foreach (cross_seen[i]) begin
        if (line_query < 0 && cross_seen[i].kind == SEEN_QUERY && cross_seen[i].line == line &&
            cross_seen[i].cycle >= cross_seen[other_query].cycle - 16 &&
            cross_seen[i].cycle <= cross_seen[other_query].cycle + 16) begin
          line_query = i;
        end
      end
      line_answer = -1;
      if (line_query >= 0) wait_answer(line_query, 4 * CROSS_SLOW_ANSWER + 200, line_answer);
      cycles(16);

      request_index = seen_find(SEEN_REQUEST, line, actor, issue_at);
      if (request_index < 0) fail({"request not seen on REQ, ", where});
      request_cycle = cross_seen[request_index].cycle;
      line_snoops(line, request_cycle, snoop_count, snoop_ops, first_snoop);
      where = $sformatf("%s, request %0d, query of B %0d, query of A %0d answered %0d, snoop %0d, end %0d",
                        where, request_cycle, cross_seen[other_query].cycle,
                        line_query < 0 ? -1 : cross_seen[line_query].cycle,
                        line_answer < 0 ? -1 : cross_seen[line_answer].cycle, first_snoop, ended);

      // A request that comes after the probe finds A's way queried and is
      // served once the query has its answer. One that comes before is
      // served first, and A's way is left out.
      if (line_query < 0 && request_cycle >= cross_seen[other_query].cycle) begin
        fail({"request after the probe and its line not queried, ", where});
      end
      if (line_query >= 0 && request_cycle <= cross_seen[line_answer].cycle &&
          ended > cross_seen[line_query].cycle) begin
        if (first_snoop >= 0 && first_snoop <= cross_seen[line_answer].cycle) begin
          fail({"request snooped its line before the query of the line ended, ", where});
        end
        if (ended <= cross_seen[line_answer].cycle) begin
          fail({"request answered before the query of its line ended, ", where});
        end
        cross_after[kind]++;
      end else if (line_query < 0 && ended > cross_seen[other_query].cycle - 8) begin
        cross_before[kind]++;
      end else begin
        cross_apart[kind]++;
      end

      // Snoops of the table. A stale bit cleared by the query is not snooped.
      case (kind)
        CROSS_READ_SHARED: begin
          if (snoop_count != 1 || snoop_ops[holder] != 1 << SNP_SHARED) begin
            fail({"ReadShared must send one SnpShared to the holder, ", where});
          end
        end
        CROSS_READ_STALE: begin
          if (line_query >= 0 && cross_seen[line_answer].state != int'(CL_I)) begin
            fail({"stale holder answered its query as holding the line, ", where});
          end
          if (line_query >= 0 && request_cycle <= cross_seen[line_answer].cycle &&
              snoop_count != 0) begin
            fail({"ReadShared snooped a bit that the query cleared, ", where});
          end
          if (line_query < 0 && (snoop_count != 1 || snoop_ops[holder] != 1 << SNP_SHARED)) begin
            fail({"ReadShared of a stale UQ line must send one SnpShared to the holder, ", where});
          end
        end
        CROSS_READ_UNIQUE: begin
          if (snoop_count != 1 || snoop_ops[holder] != 1 << SNP_UNIQUE) begin
            fail({"ReadUnique must send one SnpUnique to the holder, ", where});
          end
        end
        CROSS_WRITE_BACK: begin
          if (snoop_count != 0) fail({"WriteBackFull of a UQ line snooped a cluster, ", where});
        end
        default: begin
          if (snoop_count != 1 || snoop_ops[holder] != 1 << SNP_INVALID) begin
            fail({"MakeInvalid must send one SnpInvalid to the holder, ", where});
          end
        end
      endcase

      // Memory gets the written-back line and keeps its value through a
      // MakeInvalid, whose discarded data must not come back
      if (kind inside {CROSS_WRITE_BACK, CROSS_MAKE_INVALID}) begin
        wait_quiet();
        if (kind == CROSS_WRITE_BACK) begin
          rm.check_mem_current(holder, line, 0, "WriteBackFull");
        end else if (rm.mem_read(line) !== mem_before) begin
          fail({"memory written by a MakeInvalid, ", where});
        end
        if (kind == CROSS_MAKE_INVALID) begin
          do_request(requester, REQ_READ_SHARED, line, END_DATA, GRANT_UC);
        end
      end
    end

    // Leave the sets empty
    case (cl[requester].state_of(line))
      CL_S, CL_E: do_request(requester, REQ_EVICT, line, END_COMP);
      CL_M, CL_O: do_request(requester, REQ_WRITE_BACK, line, END_GRANT);
      default: ;
    endcase
    case (cl[holder].state_of(line))
      CL_S, CL_E: do_request(holder, REQ_EVICT, line, END_COMP);
      CL_M, CL_O: do_request(holder, REQ_WRITE_BACK, line, END_GRANT);
      default: ;
    endcase
    do_request(other, REQ_EVICT, other_line, END_COMP);
    do_request(marker_holder, REQ_EVICT, marker, END_COMP);
    cl[other].snoop_delay_min = 0;
    cl[other].snoop_delay_max = 2;
    for (int c = 0; c < N_CLUSTERS; c++) begin
      cl[c].last_snoop.delete(line);
      cl[c].last_snoop.delete(other_line);
      cl[c].last_snoop.delete(marker);
    end
  endtask

  // ==========================================================================
  // Test
  // ==========================================================================

  // Each request kind is placed on a line of the set that the scrubber is
  // about to query, over a sweep of cycles that spans the probe, at two
  // scrub rates. The register map gives the rate and the enable but not
  // the position, so the position is taken from the queries seen on the
  // ports: beacon lines spread over the sets give a first one, and a marker
  // line two sets ahead of each target gives the time of its probe.
  task automatic test_case_scrub_crossing();
    int          intervals[2];
    int          marker_holder;
    int          round;
    longint      enabled_cycles;
    longint      enable_start;
    longint      due_probes;
    line_key_t   beacons[$];
    logic [31:0] probes;
    logic [31:0] deferred;
    logic [31:0] clears;
    logic [31:0] word;

    intervals[0]  = 16;
    intervals[1]  = 9;
    marker_holder = role(3);
    due_probes    = 0;
    cross_misses  = 0;
    join_clusters(CL_ALL);
    cross_watch_on = 1'b1;

    for (int b = 0; b < CROSS_BEACONS; b++) begin
      beacons.push_back(line_at(b * (SF_SETS / CROSS_BEACONS) + 5, 2));
      do_request(marker_holder, REQ_READ_SHARED, beacons[b], END_DATA, GRANT_UC);
    end

    round = 0;
    foreach (intervals[phase]) begin
      reg_write(REG_SCRUB_INTERVAL, 32'(intervals[phase]));
      reg_write(REG_CTRL, 32'h1);
      enable_start = cycle;
      while (cross_last_cycle < enable_start) begin
        @(posedge clk);
        if (cycle - enable_start > 2 * SF_SETS * intervals[phase]) fail("no scrub query of a beacon");
      end
      for (int kind = 0; kind < CROSS_KINDS; kind++) begin
        for (int offset = CROSS_OFFSET_FIRST; offset <= CROSS_OFFSET_LAST;
             offset += CROSS_OFFSET_STEP) begin
          bit placed;
          do begin
            cross_round(cross_kind_e'(kind), offset, intervals[phase], round % 2 == 1, placed);
            if (!placed && ++cross_misses > CROSS_MISS_LIMIT) begin
              fail($sformatf("%0d rounds not placed ahead of the walk", cross_misses));
            end
          end while (!placed);
          round++;
        end
      end
      reg_write(REG_CTRL, 32'h0);
      enabled_cycles = cycle - enable_start;
      due_probes += enabled_cycles / intervals[phase];
    end
    foreach (beacons[b]) do_request(marker_holder, REQ_EVICT, beacons[b], END_COMP);
    cross_watch_on = 1'b0;
    wait_quiet();

    // Counters
    reg_read(REG_CNT_PROBES, probes);
    reg_read(REG_CNT_DEFERRED, deferred);
    reg_read(REG_CNT_CLEARS, clears);
    $display("CROSS rounds %0d misses %0d queries %0d probes %0d deferred %0d due %0d clears %0d",
             round, cross_misses, cross_queries, probes, deferred, due_probes, clears);
    for (int kind = 0; kind < CROSS_KINDS; kind++) begin
      cross_kind_e kind_name;
      kind_name = cross_kind_e'(kind);
      $display("CROSS %s before %0d after %0d apart %0d", kind_name.name(), cross_before[kind],
               cross_after[kind], cross_apart[kind]);
      if (cross_before[kind] == 0 || cross_after[kind] == 0) begin
        fail($sformatf("%s was not placed on both sides of a probe", kind_name.name()));
      end
    end
    if (clears != 32'(cross_idle_answers)) begin
      fail($sformatf("CNT_CLEARS %0d, queries answered I %0d", clears, cross_idle_answers));
    end
    if (longint'(probes) - longint'(deferred) > due_probes + 2 * $size(intervals)) begin
      fail($sformatf("%0d probes completed in %0d intervals", probes - deferred, due_probes));
    end
    if (2 * deferred < probes &&
        longint'(probes) - longint'(deferred) < due_probes - 6 * $size(intervals)) begin
      fail($sformatf("%0d probes completed in %0d intervals with %0d deferred", probes - deferred,
                     due_probes, deferred));
    end

    // No poison, fence, error or back-invalidation
    reg_read(REG_CNT_FENCES, word);
    if (word != 0) fail($sformatf("CNT_FENCES %0d", word));
    reg_read(REG_CNT_ERRORS, word);
    if (word != 0) fail($sformatf("CNT_ERRORS %0d", word));
    reg_read(REG_CNT_BACKINV, word);
    if (word != 0) fail($sformatf("CNT_BACKINV %0d", word));
    reg_read(REG_LOST_STATUS, word);
    if (word[9:0] != 0) fail($sformatf("LOST_STATUS %h", word));
    reg_read(REG_STATUS, word);
    if (word[STATUS_SYND_VALID]) fail("syndrome log holds an entry");
    reg_read(REG_IRQ_STATUS, word);
    if (word != 0) fail($sformatf("IRQ_STATUS %h", word));
    for (int c = 0; c < N_CLUSTERS; c++) begin
      int state;
      read_coh_state(c, state);
      if (state != COH_FIELD_JOINED || cl[c].fences != 0) begin
        fail($sformatf("cluster %0d in state %0d after %0d fences", c, state, cl[c].fences));
      end
    end
    pass();
  endtask
