// ============================================================================
// cghn_tests_rejoin.svh : leave and rejoin with queued error responses
// ============================================================================

  // ==========================================================================
  // Error responses queued at a leave
  // ==========================================================================

  // Refused requests sent with a credit while the home holds one RSP credit
  // of the cluster: one is answered with that credit, four fill the error
  // queue and four wait in the REQ input buffer behind it.
  localparam int REJOIN_REFUSED = 1 + 4 + 4;

  // Cycles that the cluster keeps its RSP credits back after coh_req falls,
  // well inside the timeout at its reset value
  localparam int REJOIN_HOLD = 300;

  // Cycles of traffic after the rejoin in which no old answer may come
  localparam int REJOIN_AFTER = 2000;

  // Error responses with the parity code at the port of the watched cluster,
  // and those that came while its coh_ack was low
  int rejoin_watch = -1;
  int rejoin_errors = 0;
  int rejoin_errors_ack_low = 0;

  always @(posedge clk) begin
    if (rejoin_watch >= 0 && hn_cl_rsp_valid[rejoin_watch] === 1'b1 &&
        hn_cl_rsp_flit[rejoin_watch].op == RSP_ERROR &&
        hn_cl_rsp_flit[rejoin_watch].err == ERR_PARITY) begin
      rejoin_errors++;
      if (hn_cl_coh_ack[rejoin_watch] !== 1'b1) rejoin_errors_ack_low++;
    end
  end

  // The last cluster keeps its RSP credits back and sends requests with bad
  // header parity, each with a credit, until its error queue and REQ input
  // buffer are full. It then lowers coh_req with every error response still
  // owed, and raises it again as soon as coh_ack falls. Section 10 has the
  // home end every request of the cluster, those still queued in the ingress
  // included, before coh_ack falls, and section 9.1 drops no error response
  // of a request sent with a credit. Every refused request must therefore
  // get exactly one error 1 while coh_ack is high in the old membership, none
  // may come after the rejoin, and no credit of the new membership is spent
  // on an old answer. The first round keeps the RSP credits back for
  // REJOIN_HOLD cycles after coh_req falls, and the second gives them back at
  // once, so that the queue drains across the fall of coh_req.
  task automatic test_leave_error_queue();
    int     leaver;
    int     other;
    int     fences;
    int     errors_before;
    int     tickets[$];
    int     reads  [$];
    line_key_t held[$];
    longint start;
    longint lowered;
    longint fell;
    need_clusters(2);
    leaver = last_cluster();
    other  = 0;
    make_pool(4, 4);
    cl[leaver].rsp_credits = 1;
    join_clusters(CL_ALL);
    rejoin_watch = leaver;

    for (int round = 0; round < 2; round++) begin
      spec_wait_credits(leaver);
      spec_clear_log();
      fences = cl[leaver].fences;
      errors_before = rejoin_errors;
      tickets.delete();

      // Refused requests until the queue and the input buffer are full
      cl[leaver].credit_pct = 0;
      for (int i = 0; i < REJOIN_REFUSED; i++) begin
        tickets.push_back(cl[leaver].request(REQ_READ_SHARED, pool[i % pool.size()], 1'b0,
                                             FAULT_PARITY));
      end
      start = cycle;
      while (cl[leaver].req_q.size() != 0) begin
        cycles(1);
        if (cycle - start > 1000) begin
          fail($sformatf("round %0d: %0d of %0d refused requests got no REQ credit", round,
                         cl[leaver].req_q.size(), REJOIN_REFUSED));
        end
      end
      cycles(20);
      $display("[%0d] REJOIN round %0d: %0d refused requests sent, %0d answered", cycle, round,
               REJOIN_REFUSED, rejoin_errors - errors_before);

      // Leave with the answers owed
      cl[leaver].random_on = 1'b0;
      cl[leaver].coh_req = 1'b0;
      cl[leaver].link = LINK_LEAVING;
      rm.unsettled_until = cycle + 64'd1_000_000;
      lowered = cycle;
      if (round == 0) begin
        while (cycle - lowered < REJOIN_HOLD) begin
          cycles(1);
          if (hn_cl_coh_ack[leaver] !== 1'b1) begin
            fail($sformatf({"round %0d: coh_ack fell %0d cycles after coh_req with %0d of %0d ",
                            "error responses owed"}, round, cycle - lowered,
                           REJOIN_REFUSED - (rejoin_errors - errors_before), REJOIN_REFUSED));
          end
        end
      end
      cl[leaver].credit_pct = 100;

      // Join again in the cycle after coh_ack falls
      start = cycle;
      while (cl[leaver].link != LINK_OFF) begin
        cycles(1);
        if (cycle - start > 20000) fail($sformatf("round %0d: coh_ack did not fall", round));
      end
      fell = cl[leaver].ack_fall_cycle;
      cl[leaver].coh_join();
      $display("[%0d] REJOIN round %0d: coh_req low at %0d, coh_ack low at %0d, %0d answered", cycle,
               round, lowered, fell, rejoin_errors - errors_before);
      if (cl[leaver].fences != fences) fail($sformatf("round %0d: the leaver was fenced", round));

      // Every refused request answered once, in the old membership
      foreach (tickets[i]) begin
        if (!cl[leaver].done(tickets[i])) begin
          fail($sformatf("round %0d: refused request %0d had no answer when coh_ack fell", round,
                         i));
        end else begin
          expect_result(leaver, tickets[i], END_ERROR, GRANT_I, ERR_PARITY);
          if (cl[leaver].results[tickets[i]].ended > fell) begin
            fail($sformatf("round %0d: refused request %0d answered at %0d, after coh_ack fell at %0d",
                           round, i, cl[leaver].results[tickets[i]].ended, fell));
          end
        end
      end
      wait_until_joined(1 << leaver);

      // Reads in the new membership, which an old answer would meet, while
      // the other cluster runs random traffic on the same lines
      reads.delete();
      cl[other].start_random(200);
      foreach (pool[i]) reads.push_back(cl[leaver].read_shared(pool[i]));
      foreach (reads[i]) begin
        wait_done(leaver, reads[i]);
        if (cl[leaver].results[reads[i]].kind != END_DATA) begin
          fail($sformatf("round %0d: read %0d after the rejoin ended %s error %0d", round, i,
                         cl[leaver].results[reads[i]].kind.name(),
                         cl[leaver].results[reads[i]].err));
        end
      end
      start = cycle;
      while (cycle - start < REJOIN_AFTER) cycles(1);
      wait_idle(CL_ALL);

      // Drop what the reads left, so that the next leave is clean
      held = cl[leaver].cache_order;
      foreach (held[i]) do_request(leaver, REQ_EVICT, held[i], END_COMP);
      $display("[%0d] REJOIN round %0d: %0d error responses with code 1, %0d with coh_ack low",
               cycle, round, rejoin_errors - errors_before, rejoin_errors_ack_low);

      if (rejoin_errors - errors_before != REJOIN_REFUSED) begin
        fail($sformatf("round %0d: %0d error responses with code 1 for %0d refused requests", round,
                       rejoin_errors - errors_before, REJOIN_REFUSED));
      end
      if (rejoin_errors_ack_low != 0) begin
        fail($sformatf("%0d error responses came while coh_ack was low", rejoin_errors_ack_low));
      end
      if (cl[leaver].fences != fences) fail($sformatf("round %0d: the leaver was fenced", round));

      // One ingress entry for each refused request, none marking a lost answer
      spec_drain_log();
      foreach (spec_word0[i]) begin
        if (spec_word0[i][31:28] == SYN_INGRESS && spec_word0[i][18]) begin
          fail($sformatf("round %0d: ingress entry %h marks a dropped error response", round,
                         spec_word0[i]));
        end
      end
      if (spec_count(SYN_INGRESS, leaver) != REJOIN_REFUSED) begin
        fail($sformatf("round %0d: %0d ingress entries for %0d refused requests", round,
                       spec_count(SYN_INGRESS, leaver), REJOIN_REFUSED));
      end
    end
    rejoin_watch = -1;
    wait_quiet();
    pass();
  endtask
