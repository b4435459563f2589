// ============================================================================
// cghn_tests_rev.svh : admission register and coherency handshake cases
// ============================================================================

  // ==========================================================================
  // Leave with a write-back still queued in the request FIFO
  // ==========================================================================

  // Reads of the other clusters fill every request entry and wait for memory
  // data that is held back, so the admission register holds one of them.
  // The leaving cluster then sends the write-back of its dirty line and
  // lowers coh_req, as the handshake allows: it may still send the write
  // data of a transaction it started before. The write-back waits in the
  // cluster's FIFO behind the admission register. The home must answer it
  // before coh_ack falls, and the line must read back with the stored data.
  // With queued low, the reads take exactly every request entry, and the
  // write-back waits in the admission register instead.
  task automatic test_leave_queued_write_back(bit queued = 1'b1);
    line_key_t dirty_line;
    int        leaver;
    int        fillers;
    int        total;
    int        sent;
    int        wb_ticket;
    int        tickets  [$];
    int        owners   [$];
    longint    lowered;
    longint    limit;
    int        reader;
    int        read_ticket;
    need_clusters(2);
    leaver     = last_cluster();
    fillers    = N_CLUSTERS - 1;
    reader     = survivor(0);
    dirty_line = line_at(32, 0);
    join_clusters(CL_ALL);

    // Dirty line in the leaving cluster
    do_request(leaver, REQ_READ_UNIQUE, dirty_line, END_DATA, GRANT_UC, 1'b1);
    cycles(20);
    expect_state(leaver, dirty_line, CL_M);

    // Every request entry taken by reads that wait for memory data
    u_mem.r_valid_pct = 0;
    total = queued ? REQ_DEPTH + 2 + fillers : REQ_DEPTH;
    for (int k = 0; k < total; k++) begin
      int owner;
      owner = survivor(k % fillers);
      owners.push_back(owner);
      tickets.push_back(cl[owner].read_shared(line_at(64 + k, 1)));
    end
    cycles(600);

    // Write-back, then coh_req low with the write-back unanswered
    wb_ticket = cl[leaver].write_back(dirty_line);
    while (cl[leaver].req_q.size() != 0) cycles(1);
    cycles(4);
    if (cl[leaver].done(wb_ticket)) fail("write-back answered while every request entry is held");
    cl[leaver].random_on = 1'b0;
    cl[leaver].coh_req = 1'b0;
    cl[leaver].link = LINK_LEAVING;
    rm.unsettled_until = cycle + 64'd1_000_000;
    lowered = cycle;
    $display("LEAVE_QUEUED coh_req of cluster %0d low at %0d, write-back ticket %0d, %s", leaver,
             lowered, wb_ticket, queued ? "in the FIFO" : "in the admission register");

    // The walk ends long before this, and the write-back is still live
    limit = 4 * SF_SETS + 2000;
    while (cycle - lowered < limit) begin
      if (!hn_cl_coh_ack[leaver] && !cl[leaver].done(wb_ticket)) begin
        fail($sformatf({"coh_ack of cluster %0d fell at %0d for a leave while its write-back ",
                        "of line %h, accepted before coh_req fell, was unanswered"}, leaver,
                       cycle, dirty_line));
      end
      cycles(1);
    end
    if (!hn_cl_coh_ack[leaver]) fail("coh_ack fell while a request entry was still needed");

    // Memory data released, everything ends
    u_mem.r_valid_pct = 100;
    wait_done(leaver, wb_ticket);
    expect_result(leaver, wb_ticket, END_GRANT);
    wait_link_off(leaver);
    foreach (tickets[k]) wait_done(owners[k], tickets[k]);
    wait_idle(all_but(leaver));
    wait_quiet();

    // The stored data is read back by another cluster
    read_ticket = cl[reader].read_shared(dirty_line);
    wait_done(reader, read_ticket);
    wait_idle(all_but(leaver));
    wait_quiet();
    pass();
  endtask
