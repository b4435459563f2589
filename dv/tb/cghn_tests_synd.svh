// ============================================================================
// cghn_tests_synd.svh : refusals of several clusters against the log
// ============================================================================

  // ==========================================================================
  // Settings
  // ==========================================================================

  // Kinds of snoop response refused in a round
  typedef enum int {
    REFUSE_SRSP_PARITY,
    REFUSE_SRSP_SNOOP,
    REFUSE_SRSP_MIXED
  } refuse_srsp_e;

  localparam int SYND_ROUND_LIMIT = 4000;

  // ==========================================================================
  // State
  // ==========================================================================

  int synd_popped_count;
  int synd_trk_next;

  // ==========================================================================
  // Helpers
  // ==========================================================================

  // Pops every entry and matches it to a rule of the reference model. Each
  // refusal of the test has its rule before its entry is made, so an entry
  // without a rule fails at once. The log never holds more than one round.
  task automatic synd_pop_all();
    logic [31:0] status;
    logic [31:0] word0;
    logic [31:0] word1;
    reg_read(REG_STATUS, status);
    while (status[STATUS_SYND_VALID]) begin
      if (status[STATUS_SYND_OVERFLOW]) fail("syndrome log overflowed with one round in it");
      reg_read(REG_SYND0, word0);
      reg_read(REG_SYND1, word1);
      reg_write(REG_SYND_POP, 32'h0);
      $display("[%0d] SYND source %0d error %0d cluster %0d ident %h word1 %h", cycle,
               word0[31:28], word0[27:24], word0[23:20], word0[19:8], word1);
      synd_popped_count++;
      if (!rm.synd_match(word0, word1)) begin
        fail($sformatf("syndrome entry %h %h matches no refusal", word0, word1));
      end
      reg_read(REG_STATUS, status);
    end
    if (status[STATUS_SYND_OVERFLOW]) fail("SYND_OVERFLOW set with the log empty");
  endtask

  // Refused flits of one cluster, one on each channel
  function automatic int synd_refuse(int cluster, int index, refuse_srsp_e srsp_kind);
    bit snoop_engine;
    int ticket;
    snoop_engine = srsp_kind == REFUSE_SRSP_SNOOP ||
        (srsp_kind == REFUSE_SRSP_MIXED && (cluster + index) % 2 == 1);
    ticket = cl[cluster].request(REQ_READ_SHARED, pool[index % pool.size()], 1'b0, FAULT_PARITY);
    cl[cluster].refuse_srsp(trk_t'(synd_trk_next % TRK_DEPTH), !snoop_engine);
    cl[cluster].refuse_wdat(trk_t'((synd_trk_next + 1) % TRK_DEPTH), index % 2 == 1);
    synd_trk_next += 2;
    return ticket;
  endfunction

  // One round: count flits on each channel of every named cluster, the
  // clusters in the same cycles and each spacing cycles after the one
  // before (0 for back to back). Once every entry has settled, each entry
  // the slot gap guarantees is in the log with its exact fields, and
  // CNT_SYND_DROPS counts exactly the refusals that are not.
  task automatic synd_round(string name, int clusters[$], int count, int spacing,
                            refuse_srsp_e srsp_kind, int kept_least);
    int          tickets[$];
    int          owners[$];
    int          kept_before;
    int          popped_before;
    int          lower;
    int          upper;
    int          open;
    bit          busy;
    logic [31:0] drops;
    logic [31:0] errors;
    longint      start;

    // Flits are queued just after a clock edge, when every cluster has
    // stepped, so they leave at the next edge and exactly spacing apart
    kept_before   = rm.synd_kept_count;
    popped_before = synd_popped_count;
    cycles(1);
    for (int index = 0; index < count; index++) begin
      #1;
      foreach (clusters[i]) begin
        tickets.push_back(synd_refuse(clusters[i], index, srsp_kind));
        owners.push_back(clusters[i]);
      end
      if (spacing != 0) cycles(spacing);
    end

    // Every refused request gets its error, and then the block is idle
    foreach (tickets[i]) begin
      wait_done(owners[i], tickets[i], SYND_ROUND_LIMIT);
      expect_result(owners[i], tickets[i], END_ERROR, GRANT_I, ERR_PARITY);
    end
    start = cycle;
    do begin
      cycles(1);
      busy = 1'b0;
      foreach (clusters[i]) begin
        if (cl[clusters[i]].srsp_q.size() != 0 || cl[clusters[i]].wdat_q.size() != 0) busy = 1'b1;
      end
      if (cycle - start > SYND_ROUND_LIMIT) fail($sformatf("%s: refused flits not sent", name));
    end while (busy);
    cycles(SYND_SETTLE + 8);
    synd_pop_all();

    // Nothing is both logged and counted, or neither
    open = 0;
    foreach (rm.synd_rules[i]) if (rm.synd_rules[i].required) open++;
    if (open != 0) begin
      foreach (rm.synd_rules[i]) begin
        if (!rm.synd_rules[i].required) continue;
        $display("[%0d] no log entry for %s of cluster %0d, ident %0h, made at %0d", cycle,
                 rm.synd_rules[i].what, rm.synd_rules[i].cluster, rm.synd_rules[i].ident,
                 rm.synd_rules[i].since + 2);
      end
      fail($sformatf("%s: %0d refusals that the slot gap guarantees are not in the log", name,
                     open));
    end
    reg_read(REG_CNT_SYND_DROPS, drops);
    rm.synd_drop_bounds(0, 0, lower, upper);
    reg_read(REG_CNT_ERRORS, errors);
    $display("SYND_ROUND %s refusals %0d logged %0d guaranteed %0d drops %0d (total %0d)", name,
             3 * count * clusters.size(), synd_popped_count - popped_before,
             rm.synd_kept_count - kept_before, drops, lower);
    if (lower != upper) fail($sformatf("%s: entries in doubt, %0d to %0d lost", name, lower, upper));
    if (int'(drops) != lower) begin
      fail($sformatf("%s: CNT_SYND_DROPS %0d, refusals not logged %0d", name, drops, lower));
    end
    if (int'(errors) != synd_popped_count) begin
      fail($sformatf("%s: CNT_ERRORS %0d, entries logged %0d", name, errors, synd_popped_count));
    end
    if (rm.synd_kept_count - kept_before < kept_least) begin
      fail($sformatf("%s: %0d refusals guaranteed by the slot gap, at least %0d expected", name,
                     rm.synd_kept_count - kept_before, kept_least));
    end
  endtask

  // ==========================================================================
  // Test
  // ==========================================================================

  // Up to four clusters refuse flits on REQ (bad parity), SRSP (bad parity,
  // or an answer to a snoop that was never sent) and WDAT (bad parity, or
  // data that no tracker index expects) in the same cycles, alone, back to
  // back and spaced by the slot gap, with the log empty at the start of each
  // round. No round makes more than 12 entries, so the log never fills.
  task automatic test_log_refusals();
    int          group[$];
    int          pair[$];
    int          kept;
    logic [31:0] data;

    make_pool(1, 8);
    join_clusters(CL_ALL);
    for (int c = 0; c < N_CLUSTERS && c < 4; c++) group.push_back(c);
    pair = '{0, last_cluster()};
    reg_write(REG_CNT_ERRORS, 32'h0);
    reg_write(REG_CNT_SYND_DROPS, 32'h0);
    rm.synd_rules_on = 1'b1;

    // The first entry of every slot, then one after more than the gap
    kept = 3 * group.size();
    synd_round("together", group, 1, 0, REFUSE_SRSP_PARITY, kept);
    synd_round("together_snoop", group, 1, 0, REFUSE_SRSP_SNOOP, kept);

    // Back to back, where only the first of each slot is guaranteed
    synd_round("pair_back_to_back", pair, 2, 0, REFUSE_SRSP_MIXED, 3 * pair.size());
    synd_round("burst_snoop", '{last_cluster()}, 4, 0, REFUSE_SRSP_SNOOP, 3);
    synd_round("burst_parity", '{0}, 4, 0, REFUSE_SRSP_PARITY, 3);

    // Spaced by exactly the gap, so every SRSP and WDAT entry is guaranteed
    synd_round("pair_gap", pair, 2, SYND_SLOT_GAP, REFUSE_SRSP_MIXED, 2 * 2 * pair.size() +
               pair.size());
    synd_round("pair_short_gap", pair, 2, SYND_SLOT_GAP / 3, REFUSE_SRSP_MIXED,
               3 * pair.size());

    // The counter clears on a write
    reg_write(REG_CNT_SYND_DROPS, 32'h0);
    cycles(2);
    reg_read(REG_CNT_SYND_DROPS, data);
    if (data != 32'h0) fail($sformatf("CNT_SYND_DROPS %0d after a write", data));
    if (rm.header_misses != 0) begin
      fail($sformatf("%0d log entries whose identifier or SYND1 differ, first: %s",
                     rm.header_misses, rm.header_example));
    end
    wait_quiet();
    pass();
  endtask
