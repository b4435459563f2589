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

  // Refused requests until the error queue and the input buffer are full,
  // with the RSP credits kept back, then coh_req falls with the answers owed
  task automatic rejoin_fill_and_leave(int leaver, int round, ref int tickets[$],
                                       output longint lowered);
    longint start;
    int     errors_before;
    errors_before = rejoin_errors;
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

    cl[leaver].random_on = 1'b0;
    cl[leaver].coh_req = 1'b0;
    cl[leaver].link = LINK_LEAVING;
    rm.unsettled_until = cycle + 64'd1_000_000;
    lowered = cycle;
  endtask

  // Reads of the rejoined cluster, which an old answer would meet, while the
  // other cluster runs random traffic on the same lines. The lines are
  // dropped again after, so that the next leave is clean.
  task automatic rejoin_traffic(int leaver, int other, int round);
    int        reads[$];
    line_key_t held [$];
    longint    start;
    cl[other].start_random(200);
    foreach (pool[i]) reads.push_back(cl[leaver].read_shared(pool[i]));
    foreach (reads[i]) begin
      wait_done(leaver, reads[i]);
      if (cl[leaver].results[reads[i]].kind != END_DATA) begin
        fail($sformatf("round %0d: read %0d after the rejoin ended %s error %0d", round, i,
                       cl[leaver].results[reads[i]].kind.name(), cl[leaver].results[reads[i]].err));
      end
    end
    start = cycle;
    while (cycle - start < REJOIN_AFTER) cycles(1);
    wait_idle(CL_ALL);
    held = cl[leaver].cache_order;
    foreach (held[i]) do_request(leaver, REQ_EVICT, held[i], END_COMP);
  endtask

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

      rejoin_fill_and_leave(leaver, round, tickets, lowered);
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

      rejoin_traffic(leaver, other, round);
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

  // ==========================================================================
  // Error responses queued at a leave that ends in a fence
  // ==========================================================================

  // Timeout of the fence case, and the cycles that the fence may take to
  // reach coh_ack once its wait has timed out
  localparam int REJOIN_TIMEOUT    = 256;
  localparam int REJOIN_FENCE_PATH = 8;

  // Refused requests that leave the REQ input buffer before the fence: the
  // one answered and the four in the error queue
  localparam int REJOIN_CHECKED    = 1 + 4;

  // The same leave, but the cluster keeps its RSP credits back for good. The
  // error queue's wait for an RSP credit is a downstream-credit wait, timed
  // as every wait on a cluster is (section 9.3), and it started before
  // coh_req fell, so the cluster is fenced within the timeout of that fall.
  // From the fence nothing is sent to it (section 9.4): the answers still
  // queued are dropped, none comes after the unfence and rejoin, and the four
  // requests still in the REQ input buffer are discarded unchecked. The log
  // holds an ingress entry for each of the five requests that left the
  // buffer, then a timeout entry and a fence entry that name a downstream
  // credit.
  task automatic test_leave_error_queue_fence();
    int          leaver;
    int          other;
    int          errors_before;
    int          state;
    int          tickets[$];
    longint      start;
    longint      lowered;
    longint      fell;
    int          at_fall;
    need_clusters(2);
    leaver = last_cluster();
    other  = 0;
    make_pool(4, 4);
    cl[leaver].rsp_credits = 1;
    join_clusters(CL_ALL);
    rejoin_watch = leaver;
    spec_wait_credits(leaver);
    reg_write(REG_TIMEOUT, 32'(REJOIN_TIMEOUT));
    spec_clear_log();
    errors_before = rejoin_errors;

    rejoin_fill_and_leave(leaver, 0, tickets, lowered);
    start = cycle;
    while (cl[leaver].link != LINK_OFF) begin
      cycles(1);
      if (cycle - start > 20 * REJOIN_TIMEOUT) begin
        fail($sformatf("coh_ack still high %0d cycles after coh_req fell with the RSP credits kept",
                       cycle - start));
      end
    end
    fell = cl[leaver].ack_fall_cycle;
    at_fall = rejoin_errors - errors_before;
    $display("[%0d] REJOIN fence: coh_req low at %0d, coh_ack low at %0d, %0d answered", cycle,
             lowered, fell, at_fall);
    if (fell - lowered > REJOIN_TIMEOUT + REJOIN_FENCE_PATH) begin
      fail($sformatf("coh_ack fell %0d cycles after coh_req, beyond the timeout of %0d",
                     fell - lowered, REJOIN_TIMEOUT));
    end
    read_coh_state(leaver, state);
    if (state != COH_FIELD_FENCED) fail($sformatf("leaver in state %0d after coh_ack fell", state));

    // The cluster drops what it still waits for, as a fenced cluster does
    cl[leaver].abandon();
    cl[leaver].credit_pct = 100;
    reg_write(REG_TIMEOUT, 32'd1024);
    wait_walk_done();
    unfence_and_join(leaver);
    rejoin_traffic(leaver, other, 0);
    $display("[%0d] REJOIN fence: %0d error responses with code 1, %0d with coh_ack low", cycle,
             rejoin_errors - errors_before, rejoin_errors_ack_low);

    if (at_fall != 1) begin
      fail($sformatf("%0d error responses before the fence, expected the one of the RSP credit held",
                     at_fall));
    end
    if (rejoin_errors - errors_before != at_fall) begin
      fail($sformatf("%0d error responses with code 1 came after the fence",
                     rejoin_errors - errors_before - at_fall));
    end
    if (rejoin_errors_ack_low != 0) begin
      fail($sformatf("%0d error responses came while coh_ack was low", rejoin_errors_ack_low));
    end

    // The log: every refused request, then the credit timeout and the fence
    spec_drain_log();
    if (spec_count(SYN_INGRESS, leaver) != REJOIN_CHECKED) begin
      fail($sformatf("%0d ingress entries for the %0d refused requests that left the input buffer",
                     spec_count(SYN_INGRESS, leaver), REJOIN_CHECKED));
    end
    if (spec_count(SYN_TIMEOUT, leaver) != 1 || spec_count(SYN_FENCE, leaver) != 1) begin
      fail($sformatf("%0d timeout and %0d fence entries of the leaver, expected one each",
                     spec_count(SYN_TIMEOUT, leaver), spec_count(SYN_FENCE, leaver)));
    end
    foreach (spec_word0[i]) begin
      if (spec_word0[i][31:28] == SYN_INGRESS && spec_word0[i][18]) begin
        fail($sformatf("ingress entry %h marks an answer dropped for a full queue",
                       spec_word0[i]));
      end
      if (spec_word0[i][31:28] inside {SYN_TIMEOUT, SYN_FENCE} && spec_word0[i][10:8] != 3'b100) begin
        fail($sformatf("entry %h does not name a downstream credit alone", spec_word0[i]));
      end
    end
    rejoin_watch = -1;
    wait_quiet();
    pass();
  endtask
