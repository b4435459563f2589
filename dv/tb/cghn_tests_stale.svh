// ============================================================================
// cghn_tests_stale.svh : stale presence bits at full cache size
// ============================================================================

  // ==========================================================================
  // Settings
  // ==========================================================================

  // Each cluster keeps 512 KB of L2, and a quarter of its 64-byte lines map
  // to this instance.
  localparam int STALE_CACHE_LINES  = 2048;
  localparam int STALE_SCRUB_CYCLES = 16;
  localparam int STALE_SAMPLE_GAP   = 1024;

  localparam logic [11:0] REG_CNT_DEFERRED = 12'h054;

  // ==========================================================================
  // Measurement
  // ==========================================================================

  // Six clusters, each caching up to 2,048 lines, run the random read and
  // write mix over a pool twice their combined capacity and spread over
  // every set. Thirty percent of clean lines are dropped silently, and the
  // scrubber probes once every 16 cycles. The first warm_walks walks of the
  // scrubber are left out, and the snoop filter is sampled over the next
  // sample_walks walks.
  task automatic run_stale_full(string label, int warm_walks, int sample_walks);
    int          stale_bits;
    int          valid_entries;
    int          held_bits;
    longint      stale_sum;
    longint      valid_sum;
    longint      held_sum;
    longint      walk_stale;
    longint      walk_valid;
    longint      walk_cycles;
    longint      start_cycle;
    int          samples;
    int          pool_tags;
    real         stale_pct;
    logic [31:0] probes;
    logic [31:0] clears;
    logic [31:0] deferred;
    need_clusters(STALE_CLUSTERS);

    // Pool twice the combined capacity, every set equally
    pool_tags = (2 * STALE_CLUSTERS * STALE_CACHE_LINES + SF_SETS - 1) / SF_SETS;
    make_pool(SF_SETS, pool_tags, 0, 1);
    for (int c = 0; c < STALE_CLUSTERS; c++) begin
      cl[c].silent_drop_pct = 30;
      cl[c].cache_lines     = STALE_CACHE_LINES;
      cl[c].cmo_pct         = 0;
    end
    reg_write(REG_SCRUB_INTERVAL, 32'(STALE_SCRUB_CYCLES));
    reg_write(REG_CTRL, 32'h1);
    join_clusters(CL_ALL);
    reg_write(REG_CNT_PROBES, 32'h0);
    reg_write(REG_CNT_CLEARS, 32'h0);
    reg_write(REG_CNT_DEFERRED, 32'h0);
    start_cycle = cycle;
    for (int c = 0; c < STALE_CLUSTERS; c++) cl[c].start_random(32'hffff_ffff);

    // Warm-up
    walk_cycles = longint'(STALE_SCRUB_CYCLES) * SF_SETS;
    cycles(int'(warm_walks * walk_cycles));
    begin
      int held;
      held = 0;
      for (int c = 0; c < STALE_CLUSTERS; c++) held += cl[c].held_lines();
      $display("STALE warm-up cycles %0d lines held %0d pool %0d", cycle - start_cycle, held,
               pool.size());
    end

    // Samples, with a figure per walk for the record
    stale_sum = 0;
    valid_sum = 0;
    held_sum  = 0;
    samples   = 0;
    for (int walk = 0; walk < sample_walks; walk++) begin
      walk_stale = 0;
      walk_valid = 0;
      repeat (walk_cycles / STALE_SAMPLE_GAP) begin
        cycles(STALE_SAMPLE_GAP);
        count_stale_bits(stale_bits, valid_entries, held_bits);
        stale_sum  += stale_bits;
        valid_sum  += valid_entries;
        held_sum   += held_bits;
        walk_stale += stale_bits;
        walk_valid += valid_entries;
        samples++;
      end
      $display("STALE walk %0d stale_bits %0d valid_entries %0d pct %0.2f", warm_walks + walk,
               walk_stale, walk_valid,
               walk_valid == 0 ? 0.0 : 100.0 * real'(walk_stale) / real'(walk_valid));
    end
    if (valid_sum == 0) fail("no valid snoop filter entry sampled");
    stale_pct = 100.0 * real'(stale_sum) / real'(valid_sum);
    reg_read(REG_CNT_PROBES, probes);
    reg_read(REG_CNT_CLEARS, clears);
    reg_read(REG_CNT_DEFERRED, deferred);
    $display("STALE_PCT %0.2f", stale_pct);
    $display("STALE %s stale_bits %0d held_bits %0d valid_entries %0d samples %0d", label,
             stale_sum, held_sum, valid_sum, samples);
    $display("STALE probes %0d deferred %0d clears %0d cycles %0d", probes, deferred, clears,
             cycle - start_cycle);

    for (int c = 0; c < N_CLUSTERS; c++) cl[c].ops_left = 0;
    wait_idle(CL_ALL);
    reg_write(REG_CTRL, 32'h0);
    wait_quiet();
    if (clears == 0) fail("the scrubber cleared no stale presence bit");
    if (stale_pct >= STALE_TARGET) begin
      fail($sformatf("stale presence bits %0.2f%% of valid entries, the target is under %0.1f%%",
                     stale_pct, STALE_TARGET));
    end
    pass();
  endtask

  // The measurement: two walks of warm-up, two walks sampled
  task automatic test_stale_bits();
    run_stale_full("measure", 2, 2);
  endtask

  // Shortened form for the per-landing runs: the same warm-up, one walk sampled
  task automatic test_stale_bits_short();
    run_stale_full("short", 2, 1);
  endtask
