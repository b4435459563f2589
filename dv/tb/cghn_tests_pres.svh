// ============================================================================
// cghn_tests_pres.svh : DAT output stage and presence-bit cases
// ============================================================================

  // ==========================================================================
  // DAT beats held for credits
  // ==========================================================================

  // Every cluster grants one DAT credit and keeps back its return, so the
  // second beat of each read waits in the output stage. The credits then come
  // back in one cycle, and the held beats leave together.
  task automatic test_dat_credit_release();
    int        tickets[N_CLUSTERS];
    line_key_t lines  [N_CLUSTERS];
    longint    start;
    bit        all;
    need_clusters(3);
    for (int c = 0; c < N_CLUSTERS; c++) begin
      cl[c].dat_credits     = 1;
      cl[c].snoop_delay_min = 0;
      cl[c].snoop_delay_max = 0;
      cl[c].cache_lines     = 64;
    end
    join_clusters(CL_ALL);
    for (int round = 0; round < 4; round++) begin
      // Credits granted, then kept back
      start = cycle;
      do begin
        @(posedge clk);
        all = 1'b1;
        for (int c = 0; c < N_CLUSTERS; c++) if (cl[c].dat_owed != 0) all = 1'b0;
        if (cycle - start > 1000) fail("DAT credits not granted after 1000 cycles");
      end while (!all);
      for (int c = 0; c < N_CLUSTERS; c++) cl[c].credit_pct = 0;

      for (int c = 0; c < N_CLUSTERS; c++) begin
        lines[c]   = line_at(700 + round * N_CLUSTERS + c, 0);
        tickets[c] = cl[c].read_shared(lines[c]);
      end

      // Beat 0 taken everywhere, beat 1 read into the output stage
      start = cycle;
      do begin
        @(posedge clk);
        all = 1'b1;
        for (int c = 0; c < N_CLUSTERS; c++) if (cl[c].dat_owed == 0) all = 1'b0;
        if (cycle - start > 2000) fail("first DAT beats not received after 2000 cycles");
      end while (!all);
      cycles(8);

      // Credits back in one cycle
      for (int c = 0; c < N_CLUSTERS; c++) cl[c].credit_pct = 100;
      for (int c = 0; c < N_CLUSTERS; c++) begin
        wait_done(c, tickets[c]);
        expect_result(c, tickets[c], END_DATA, GRANT_UC);
      end
    end
    $display("DAT parallel cycles with more than two clusters %0d, most clusters in one cycle %0d",
             cover_prop_count[CP_DAT_ALL_CLUSTERS], dat_parallel_max);
    if (cover_prop_count[CP_DAT_ALL_CLUSTERS] == 0) begin
      fail("no cycle with DAT beats to more than two clusters");
    end
    wait_quiet();
    pass();
  endtask
