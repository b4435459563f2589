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

  // ==========================================================================
  // Held DAT beat at a fence
  // ==========================================================================

  // The last cluster grants one DAT credit and keeps it back after the first
  // beat of a read, so the second beat waits in the output stage until the
  // credit wait times out. The held beat is discarded at the fence, the read
  // ends, another cluster reads the line, and the cluster joins again.
  task automatic test_dat_held_fence();
    int        fenced;
    int        reader;
    int        ticket;
    int        state;
    longint    start;
    line_key_t line;
    need_clusters(2);
    fenced = last_cluster();
    reader = survivor(0);
    make_pool(3, 8);
    cl[fenced].dat_credits = 1;
    join_clusters(CL_ALL);
    start = cycle;
    while (cl[fenced].dat_owed != 0 || cl[fenced].rsp_owed != 0 || cl[fenced].snp_owed != 0) begin
      cycles(1);
      if (cycle - start > 1000) fail("downstream credits not granted after 1000 cycles");
    end
    reg_write(REG_TIMEOUT, 32'd64);
    cl[fenced].credit_pct = 0;
    line = line_at(500, 1);
    ticket = cl[fenced].read_shared(line);

`ifndef CGHN_GATES
    start = cycle;
    while (u_dut.u_rsp.g_cluster[N_CLUSTERS-1].u_datq.held_q !== 1'b1) begin
      cycles(1);
      if (cycle - start > 1000) fail("second beat not held in the output stage");
    end
`endif

    start = cycle;
    while (cl[fenced].fences == 0) begin
      cycles(1);
      if (cycle - start > 4096) fail("cluster that keeps its DAT credit not fenced");
    end
    $display("FENCE_CYCLES %0d", cl[fenced].fence_cycle - start);
    reg_write(REG_TIMEOUT, 32'd1024);
    wait_quiet();
    check_syndrome_source(SYN_TIMEOUT, fenced);

    // Another cluster reads the line
    ticket = cl[reader].read_shared(line);
    wait_done(reader, ticket);

    // Software unfences the cluster, which joins again with its credits back
    cl[fenced].credit_pct = 100;
    start = cycle;
    do begin
      reg_write(REG_UNFENCE, 32'(fenced));
      read_coh_state(fenced, state);
      if (state == COH_FIELD_IDLE) break;
      if (state != COH_FIELD_FENCED) fail($sformatf("fenced cluster in coherency state %0d", state));
      cycles(100);
    end while (cycle - start < 100000);
    join_clusters(1 << fenced);
    for (int c = 0; c < N_CLUSTERS; c++) cl[c].start_random(200);
    wait_idle(CL_ALL);
    wait_quiet();
    pass();
  endtask
