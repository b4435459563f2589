// ============================================================================
// cghn_tests_snoopw.svh : snoop wait of healthy clusters under traffic
// ============================================================================

  // ==========================================================================
  // Limits and stimulus
  // ==========================================================================

  // Margins of the rule under traffic: one turn of the admission arbiter on
  // the mean, and one for every REQ credit on the 99th percentile
  localparam int WITHHOLD_BASE        = 10;
  localparam int WITHHOLD_MEAN_MARGIN = N_CLUSTERS;
  localparam int WITHHOLD_P99_MARGIN  = REQ_CREDITS * N_CLUSTERS;

  // Stretches stay well inside the shortest credit timeout at the reset
  // value (seven eighths of 1,024 cycles after the first tick)
  localparam int WITHHOLD_HOLD_MIN    = 256;
  localparam int WITHHOLD_HOLD_MAX    = 640;
  localparam int WITHHOLD_GAP_MIN     = 8;
  localparam int WITHHOLD_GAP_MAX     = 48;
  localparam int WITHHOLD_SNP_CREDITS = 2;

  // Sets and tags of the two pools, and operations per phase
  localparam int WITHHOLD_SHARED_SETS = 6;
  localparam int WITHHOLD_SHARED_TAGS = SF_WAYS + SF_WAYS / 2;
  localparam int WITHHOLD_OWN_SETS    = 2;
  localparam int WITHHOLD_OWN_TAGS    = 2 * SF_WAYS;
  localparam int WITHHOLD_WARM_OPS    = 200;
  localparam int WITHHOLD_PHASE_OPS   = 500;
  localparam int WITHHOLD_ROUNDS      = 2;

  // Least evidence that the run compared anything
  localparam int WITHHOLD_MIN_SNOOPS  = 500;
  localparam int WITHHOLD_MIN_HELD    = 8;

  // Per-cycle history of the counters, and how long ended events are kept
  localparam int WITHHOLD_HISTORY     = 16384;
  localparam int WITHHOLD_KEEP        = 20000;
  localparam int WITHHOLD_RELEASE_RUN = 128;

  typedef enum int {
    WITHHOLD_IDLE,
    WITHHOLD_BEHAVING,
    WITHHOLD_HOLDING
  } withhold_mode_e;

  typedef struct {
    int         id;
    int         cluster;
    line_key_t  line;
    logic [3:0] op;
    longint     start;
    int         mode;
  } withhold_req_t;

  typedef struct {
    int         target;
    int         trk;
    longint     sent;
    longint     flits;
    longint     dry;
  } withhold_snoop_t;

  // ==========================================================================
  // Port monitor
  // ==========================================================================

  bit              withhold_armed = 1'b0;
  withhold_mode_e  withhold_mode  = WITHHOLD_IDLE;
  int              withhold_cluster;
  int              withhold_next_id;
  bit              withhold_shared_line[line_key_t];

  // Requests until their final response, then until CompAck or write data
  withhold_req_t   withhold_live  [int];
  withhold_req_t   withhold_acking[int];
  longint          withhold_ended [int];
  withhold_req_t   withhold_lines [line_key_t][$];
  withhold_snoop_t withhold_snoops[line_key_t][$];

  // SNP flits and cycles without a credit, cumulative, and the balance
  // since the join that decides whether the home holds a credit
  longint          withhold_flits     [N_CLUSTERS];
  longint          withhold_dry       [N_CLUSTERS];
  longint          withhold_in        [N_CLUSTERS];
  longint          withhold_out       [N_CLUSTERS];
  bit              withhold_ack_before[N_CLUSTERS];
  longint          withhold_flits_at  [N_CLUSTERS][WITHHOLD_HISTORY];
  longint          withhold_dry_at    [N_CLUSTERS][WITHHOLD_HISTORY];

  // Results by mode: wait, and wait beyond the port terms
  int              withhold_waits     [3][$];
  int              withhold_excess    [3][$];
  int              withhold_line_waits[3];
  int              withhold_dry_waits [3];
  int              withhold_own_snoops[3];

  // Snoops to the withholding cluster that waited for a stretch to end
  longint          withhold_dry_run;
  longint          withhold_dry_longest;
  longint          withhold_release = -1000;
  int              withhold_held_snoops;

  function automatic int withhold_set(int index);
    return (16 + 37 * index) % SF_SETS;
  endfunction

  function automatic bit withhold_reads(logic [3:0] op);
    return op == REQ_READ_SHARED || op == REQ_READ_UNIQUE || op == REQ_UPGRADE;
  endfunction

  // Last cycle, up to the snoop, in which an earlier request of the line was
  // open at the ports. Requests accepted in the same cycle count as earlier,
  // because their order is free.
  function automatic longint withhold_line_busy(withhold_req_t request, longint sent);
    withhold_req_t others[$];
    longint        last;
    last   = request.start;
    others = withhold_lines[request.line];
    foreach (others[i]) begin
      longint ended;
      if (others[i].id == request.id || others[i].start > request.start) continue;
      ended = withhold_ended.exists(others[i].id) ? withhold_ended[others[i].id] : sent - 1;
      if (ended > sent - 1) ended = sent - 1;
      if (ended > last) last = ended;
    end
    return last - request.start;
  endfunction

  function automatic void withhold_measure(withhold_req_t request, withhold_snoop_t snoop);
    int     slot;
    int     wait_cycles;
    longint flits;
    longint dry;
    longint busy;
    if (snoop.target == withhold_cluster) begin
      if (withhold_shared_line.exists(request.line)) begin
        fail($sformatf("a request of shared line %h snooped the withholding cluster",
                       request.line));
      end
      withhold_own_snoops[request.mode]++;
      return;
    end
    wait_cycles = int'(snoop.sent - request.start);
    if (wait_cycles >= WITHHOLD_HISTORY) begin
      fail($sformatf("snoop of line %h to cluster %0d waited %0d cycles", request.line,
                     snoop.target, wait_cycles));
    end
    slot  = int'(request.start % WITHHOLD_HISTORY);
    flits = snoop.flits - withhold_flits_at[snoop.target][slot];
    dry   = snoop.dry - withhold_dry_at[snoop.target][slot];
    busy  = withhold_line_busy(request, snoop.sent);
    withhold_waits[request.mode].push_back(wait_cycles);
    withhold_excess[request.mode].push_back(int'(wait_cycles - WITHHOLD_BASE - flits - dry - busy));
    if (busy != 0) withhold_line_waits[request.mode]++;
    if (dry != 0) withhold_dry_waits[request.mode]++;
  endfunction

  // The final response names the tracker index, which picks the request's
  // own snoops out of those of its line. A back-invalidation of the line
  // can carry the same index only before the request was admitted, so the
  // latest snoop to each target is taken.
  function automatic void withhold_resolve(withhold_req_t request, int trk, longint final_cycle);
    withhold_snoop_t kept[$];
    withhold_snoop_t snoops[$];
    int              pick[N_CLUSTERS];
    if (!withhold_snoops.exists(request.line)) return;
    snoops = withhold_snoops[request.line];
    foreach (pick[h]) pick[h] = -1;
    foreach (snoops[i]) begin
      if (snoops[i].trk == trk && snoops[i].sent > request.start &&
          snoops[i].sent <= final_cycle) begin
        pick[snoops[i].target] = i;
      end
    end
    foreach (pick[h]) begin
      if (pick[h] >= 0 && request.mode != WITHHOLD_IDLE) withhold_measure(request, snoops[pick[h]]);
    end
    foreach (snoops[i]) begin
      bit taken;
      taken = 1'b0;
      foreach (pick[h]) if (pick[h] == i) taken = 1'b1;
      if (!taken && snoops[i].sent > final_cycle - WITHHOLD_KEEP) kept.push_back(snoops[i]);
    end
    withhold_snoops[request.line] = kept;
  endfunction

  function automatic void withhold_accept(int cluster, req_flit_t flit);
    withhold_req_t request;
    line_key_t     line;
    line = line_of(flit.addr);
    request = '{id: withhold_next_id, cluster: cluster, line: line, op: flit.op, start: cycle,
                mode: withhold_mode};
    withhold_next_id++;
    withhold_live[cluster*64+int'(flit.txn_id)] = request;

    // Ended requests of the line that no open request can still overlap
    while (withhold_lines[line].size() != 0 &&
           withhold_ended.exists(withhold_lines[line][0].id) &&
           withhold_ended[withhold_lines[line][0].id] < cycle - WITHHOLD_KEEP) begin
      withhold_ended.delete(withhold_lines[line][0].id);
      void'(withhold_lines[line].pop_front());
    end
    withhold_lines[line].push_back(request);
  endfunction

  function automatic void withhold_final(int cluster, int txn_id, int trk, bit is_error,
                                         bit is_grant);
    withhold_req_t request;
    int            key;
    key = cluster * 64 + txn_id;
    if (!withhold_live.exists(key)) return;
    request = withhold_live[key];
    withhold_live.delete(key);
    if (!is_error) withhold_resolve(request, trk, cycle);
    if (!is_error && (is_grant || withhold_reads(request.op))) begin
      withhold_acking[cluster*TRK_DEPTH+trk] = request;
    end else begin
      withhold_ended[request.id] = cycle;
    end
  endfunction

  function automatic void withhold_last_message(int cluster, int trk, bit is_data);
    int key;
    key = cluster * TRK_DEPTH + trk;
    if (!withhold_acking.exists(key)) return;
    if (is_data != (withhold_acking[key].op == REQ_WRITE_BACK)) return;
    withhold_ended[withhold_acking[key].id] = cycle;
    withhold_acking.delete(key);
  endfunction

  function automatic void withhold_step();
    int slot;
    slot = int'(cycle % WITHHOLD_HISTORY);

    // SNP credits and flits, and the snoops of every line
    for (int h = 0; h < N_CLUSTERS; h++) begin
      bit sent;
      bit no_credit;
      if (hn_cl_coh_ack[h] !== 1'b1 || !withhold_ack_before[h]) begin
        withhold_in[h]  = 0;
        withhold_out[h] = 0;
      end
      sent = hn_cl_snp_valid[h] === 1'b1;
      if (sent && hn_cl_snp_flit[h].op != SNP_QUERY) begin
        withhold_snoop_t snoop;
        snoop.target = h;
        snoop.trk    = int'(hn_cl_snp_flit[h].trk_idx);
        snoop.sent   = cycle;
        snoop.flits  = withhold_flits[h];
        snoop.dry    = withhold_dry[h];
        withhold_snoops[line_of(hn_cl_snp_flit[h].addr)].push_back(snoop);
      end
      if (sent) withhold_out[h]++;
      no_credit = withhold_in[h] - withhold_out[h] <= 0;
      withhold_flits[h] += longint'(sent);
      withhold_dry[h]   += longint'(no_credit);
      withhold_flits_at[h][slot] = withhold_flits[h];
      withhold_dry_at[h][slot]   = withhold_dry[h];

      // Stretches of the withholding cluster, seen at the ports
      if (h == withhold_cluster) begin
        if (sent && withhold_mode == WITHHOLD_HOLDING && cycle - withhold_release <= 4) begin
          withhold_held_snoops++;
        end
        if (no_credit) begin
          withhold_dry_run++;
        end else begin
          withhold_dry_run = 0;
        end
        if (withhold_mode == WITHHOLD_HOLDING && withhold_dry_run > withhold_dry_longest) begin
          withhold_dry_longest = withhold_dry_run;
        end
        if (cl_hn_snp_credit[h] === 1'b1 && withhold_dry_run >= WITHHOLD_RELEASE_RUN) begin
          withhold_release = cycle;
        end
      end
      if (cl_hn_snp_credit[h] === 1'b1) withhold_in[h]++;
      withhold_ack_before[h] = hn_cl_coh_ack[h] === 1'b1;
    end

    // Requests, final responses, CompAck and write data
    for (int c = 0; c < N_CLUSTERS; c++) begin
      if (cl_hn_req_valid[c] === 1'b1) withhold_accept(c, cl_hn_req_flit[c]);
      if (hn_cl_rsp_valid[c] === 1'b1) begin
        withhold_final(c, int'(hn_cl_rsp_flit[c].txn_id), int'(hn_cl_rsp_flit[c].trk_idx),
                       hn_cl_rsp_flit[c].op == RSP_ERROR, hn_cl_rsp_flit[c].op == RSP_WR_GRANT);
      end
      if (hn_cl_dat_valid[c] === 1'b1 && hn_cl_dat_flit[c].beat == 1'b1) begin
        withhold_final(c, int'(hn_cl_dat_flit[c].txn_id), int'(hn_cl_dat_flit[c].trk_idx), 1'b0,
                       1'b0);
      end
      if (cl_hn_srsp_valid[c] === 1'b1 && cl_hn_srsp_flit[c].op == SRSP_COMP_ACK) begin
        withhold_last_message(c, int'(cl_hn_srsp_flit[c].trk_idx), 1'b0);
      end
      if (cl_hn_wdat_valid[c] === 1'b1 && cl_hn_wdat_flit[c].beat == 1'b1) begin
        withhold_last_message(c, int'(cl_hn_wdat_flit[c].trk_idx), 1'b1);
      end
    end
  endfunction

  always @(posedge clk) begin
    if (withhold_armed) withhold_step();
  end

  // ==========================================================================
  // Stretches and phases
  // ==========================================================================

  bit withhold_stretching = 1'b0;

  task automatic withhold_stretches();
    while (withhold_stretching) begin
      int hold;
      int gap;
      hold = $urandom_range(WITHHOLD_HOLD_MAX, WITHHOLD_HOLD_MIN);
      gap  = $urandom_range(WITHHOLD_GAP_MAX, WITHHOLD_GAP_MIN);
      cl[withhold_cluster].snp_credits_held = 1'b1;
      for (int i = 0; i < hold && withhold_stretching; i++) @(posedge clk);
      cl[withhold_cluster].snp_credits_held = 1'b0;
      for (int i = 0; i < gap && withhold_stretching; i++) @(posedge clk);
    end
  endtask

  // Every phase ends with every cluster idle, so no request of one phase
  // meets a request of the next
  task automatic withhold_phase(withhold_mode_e mode, int unsigned ops);
    longint start;
    start = cycle;
    withhold_mode = mode;
    if (mode == WITHHOLD_HOLDING) begin
      withhold_stretching = 1'b1;
      fork
        withhold_stretches();
      join_none
    end
    random_setup(ops);
    wait_idle(CL_ALL);
    withhold_mode       = WITHHOLD_IDLE;
    withhold_stretching = 1'b0;
    cycles(2);
    cl[withhold_cluster].snp_credits_held = 1'b0;
    cycles(200);
    $display("[%0d] SNOOP_WITHHOLD phase %s took %0d cycles", cycle, mode.name(), cycle - start);
  endtask

  // Count, mean, 99th percentile and maximum of one list
  function automatic void withhold_figures(int values[$], output int count, output real mean,
                                           output int p99, output int worst);
    real sum;
    int  lowest;
    count = values.size();
    mean  = 0.0;
    p99   = 0;
    worst = 0;
    if (count == 0) return;

    // A queue of int is sorted as if unsigned in Verilator, so the values
    // are moved above zero for the sort
    lowest = values[0];
    foreach (values[i]) if (values[i] < lowest) lowest = values[i];
    foreach (values[i]) values[i] -= lowest;
    values.sort();
    foreach (values[i]) values[i] += lowest;

    sum = 0.0;
    foreach (values[i]) sum += real'(values[i]);
    mean  = sum / real'(count);
    p99   = values[(count*99+99)/100-1];
    worst = values[count-1];
  endfunction

  // ==========================================================================
  // Test
  // ==========================================================================

  // One cluster, W, keeps its SNP credits back in stretches shorter than the
  // credit timeout while the others run the random mix on lines of sets that
  // W never uses, and W runs it on lines of its own sets. Every snoop of a
  // request to a healthy cluster is measured from the ports as section 7.4
  // defines its wait. Phases with W returning its credits at once alternate
  // with phases of stretches, on the same pools, rates and operation counts.
  task automatic test_snoop_withhold_traffic();
    line_key_t shared_pool[$];
    line_key_t own_pool[$];
    int        count   [3];
    real       mean    [3];
    int        p99     [3];
    int        worst   [3];
    int        e_count [3];
    real       e_mean  [3];
    int        e_p99   [3];
    int        e_worst [3];
    bit        failed;

    need_clusters(3);
    withhold_cluster = last_cluster();

    // Pools in separate sets
    for (int s = 0; s < WITHHOLD_SHARED_SETS; s++) begin
      for (int t = 0; t < WITHHOLD_SHARED_TAGS; t++) begin
        shared_pool.push_back(line_at(withhold_set(s), t));
        withhold_shared_line[line_at(withhold_set(s), t)] = 1'b1;
      end
    end
    for (int s = 0; s < WITHHOLD_OWN_SETS; s++) begin
      for (int t = 0; t < WITHHOLD_OWN_TAGS; t++) begin
        own_pool.push_back(line_at(withhold_set(WITHHOLD_SHARED_SETS + s), t));
      end
    end
    foreach (cl[c]) begin
      if (c == withhold_cluster) cl[c].pool = own_pool;
      else cl[c].pool = shared_pool;
    end

    // W holds more of its lines than its sets have ways, so its misses
    // back-invalidate its own lines
    cl[withhold_cluster].snp_credits = WITHHOLD_SNP_CREDITS;
    cl[withhold_cluster].cache_lines = 3 * SF_WAYS;
    reg_write(REG_SCRUB_INTERVAL, 32'd16);
    reg_write(REG_CTRL, 32'h1);
    withhold_armed = 1'b1;
    join_clusters(CL_ALL);

    withhold_phase(WITHHOLD_IDLE, WITHHOLD_WARM_OPS);
    for (int round = 0; round < WITHHOLD_ROUNDS; round++) begin
      withhold_phase(WITHHOLD_BEHAVING, WITHHOLD_PHASE_OPS);
      withhold_phase(WITHHOLD_HOLDING, WITHHOLD_PHASE_OPS);
    end
    withhold_armed = 1'b0;

    // Figures
    for (int m = WITHHOLD_BEHAVING; m <= WITHHOLD_HOLDING; m++) begin
      withhold_mode_e mode;
      mode = withhold_mode_e'(m);
      withhold_figures(withhold_waits[m], count[m], mean[m], p99[m], worst[m]);
      withhold_figures(withhold_excess[m], e_count[m], e_mean[m], e_p99[m], e_worst[m]);
      $display("SNOOP_WITHHOLD %s wait count %0d mean %.2f p99 %0d max %0d", mode.name(),
               count[m], mean[m], p99[m], worst[m]);
      $display("SNOOP_WITHHOLD %s excess count %0d mean %.2f p99 %0d max %0d", mode.name(),
               e_count[m], e_mean[m], e_p99[m], e_worst[m]);
      $display("SNOOP_WITHHOLD %s line waits %0d credit waits %0d snoops to W %0d", mode.name(),
               withhold_line_waits[m], withhold_dry_waits[m], withhold_own_snoops[m]);
    end
    $display("SNOOP_WITHHOLD W cluster %0d held snoops %0d longest run without credit %0d",
             withhold_cluster, withhold_held_snoops, withhold_dry_longest);

    // Checks
    foreach (cl[c]) begin
      if (cl[c].fences != 0) fail($sformatf("cluster %0d was fenced", c));
    end
    if (count[WITHHOLD_BEHAVING] < WITHHOLD_MIN_SNOOPS ||
        count[WITHHOLD_HOLDING] < WITHHOLD_MIN_SNOOPS) begin
      fail($sformatf("too few snoops to healthy clusters to compare, %0d and %0d",
                     count[WITHHOLD_BEHAVING], count[WITHHOLD_HOLDING]));
    end
    if (withhold_held_snoops < WITHHOLD_MIN_HELD) begin
      fail($sformatf("only %0d snoops to cluster %0d waited for a stretch", withhold_held_snoops,
                     withhold_cluster));
    end
    failed = 1'b0;
    if (mean[WITHHOLD_HOLDING] > mean[WITHHOLD_BEHAVING] + real'(WITHHOLD_MEAN_MARGIN)) begin
      $display("SNOOP_WITHHOLD mean wait %.2f with stretches, %.2f without, margin %0d",
               mean[WITHHOLD_HOLDING], mean[WITHHOLD_BEHAVING], WITHHOLD_MEAN_MARGIN);
      failed = 1'b1;
    end
    if (p99[WITHHOLD_HOLDING] > p99[WITHHOLD_BEHAVING] + WITHHOLD_P99_MARGIN) begin
      $display("SNOOP_WITHHOLD 99th percentile %0d with stretches, %0d without, margin %0d",
               p99[WITHHOLD_HOLDING], p99[WITHHOLD_BEHAVING], WITHHOLD_P99_MARGIN);
      failed = 1'b1;
    end
    if (failed) fail("snoops to healthy clusters waited longer while a cluster kept its credits");
    wait_quiet();
    pass();
  endtask
