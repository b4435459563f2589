// ============================================================================
// cghn_tests_rules.svh : fence outcomes of leaves, owners and sharers
// ============================================================================

  // ==========================================================================
  // Port watches
  // ==========================================================================

  // Cluster whose DAT port and coh_ack are watched, and the samples of its
  // first beat 0 with grant UD, counted in clock edges of this block
  int        rules_watch = -1;
  longint    rules_tick = 0;
  longint    rules_ud_at = -1;
  bit        rules_ud_req_low;
  longint    rules_ack_low_at = -1;
  int        rules_beat1 = 0;

  // Line whose AXI writes are counted, with the cycle of each AW
  line_key_t rules_aw_line;
  bit        rules_aw_on = 1'b0;
  longint    rules_aw_at[$];

  always @(posedge clk) begin
    rules_tick++;
    if (rules_watch >= 0) begin
      if (hn_cl_dat_valid[rules_watch] === 1'b1) begin
        if (hn_cl_dat_flit[rules_watch].beat == 1'b0 &&
            hn_cl_dat_flit[rules_watch].grant == GRANT_UD && rules_ud_at < 0) begin
          rules_ud_at      = rules_tick;
          rules_ud_req_low = cl_hn_coh_req[rules_watch] === 1'b0;
        end
        if (hn_cl_dat_flit[rules_watch].beat == 1'b1) rules_beat1++;
      end
      if (rules_ud_at >= 0 && rules_ack_low_at < 0 && hn_cl_coh_ack[rules_watch] !== 1'b1) begin
        rules_ack_low_at = rules_tick;
      end
    end
    if (rules_aw_on && hn_axi_awvalid === 1'b1 && axi_hn_awready === 1'b1 &&
        line_of(hn_axi_awaddr) == rules_aw_line) begin
      rules_aw_at.push_back(cycle);
    end
  end

  // Fence identifier bits of the syndrome log, bits 19:8 of word 0. The
  // write data bit also names a CompAck wait.
  localparam int RULES_ID_WRITE_DATA = 12'h002;
  localparam int RULES_ID_UD_GRANT   = 12'h008;

  // The single fence entry of a cluster among the popped entries
  task automatic rules_fence_entry(int cluster, output logic [31:0] word0,
                                   output logic [31:0] word1);
    int found;
    found = 0;
    foreach (spec_word0[i]) begin
      if (spec_word0[i][31:28] == SYN_FENCE && spec_word0[i][23:20] == cluster) begin
        word0 = spec_word0[i];
        word1 = spec_word1[i];
        found++;
      end
    end
    if (found != 1) fail($sformatf("%0d fence entries of cluster %0d, expected one", found, cluster));
  endtask

  function automatic void rules_no_source(synd_src_e source, string what);
    foreach (spec_word0[i]) begin
      if (spec_word0[i][31:28] == source) begin
        fail($sformatf("entry %h %h %s", spec_word0[i], spec_word1[i], what));
      end
    end
  endfunction

  // ==========================================================================
  // UD grant after coh_req fell
  // ==========================================================================

  // Cluster B sends a ReadUnique of a line that A holds M and lowers coh_req
  // in the next cycles, before A answers its SnpUnique with the dirty data.
  // Beat 0 of the CompData UD then reaches B with coh_req low, so the home
  // fences B: coh_ack is low in the next cycle, beat 1 never comes, and the
  // log holds one fence entry with identifier bit 11 alone and no timeout
  // entry of B. The line is poisoned, so A's ReadShared gets error 8 and a
  // poison entry until A's MakeInvalid, and then memory's value, unique.
  // The model keeps B's link state on, so it takes the fall of coh_ack as
  // the fence that it is and poisons the line as for a unique grant seen at
  // the port.
  task automatic test_leave_read_unique_dirty();
    line_key_t   line;
    int          owner;
    int          leaver;
    int          ticket;
    int          fences;
    longint      start;
    logic [31:0] word0;
    logic [31:0] word1;
    need_clusters(2);
    owner  = 0;
    leaver = last_cluster();
    line   = line_at(57, 0);
    reg_write(REG_TIMEOUT, 32'd1024);
    join_clusters(CL_ALL);
    do_request(owner, REQ_READ_UNIQUE, line, END_DATA, GRANT_UC, 1'b1);
    expect_state(owner, line, CL_M);
    wait_quiet();
    spec_clear_log();
    fences = cl[leaver].fences;

    // The ReadUnique, then coh_req falls with its answer owed
    cl[owner].snoop_delay_min = 24;
    cl[owner].snoop_delay_max = 24;
    rules_watch = leaver;
    ticket = cl[leaver].read_unique(line, 1'b0);
    start = cycle;
    while (cl[leaver].req_q.size() != 0) begin
      cycles(1);
      if (cycle - start > 200) fail("ReadUnique not sent");
    end
    cl[leaver].coh_req = 1'b0;
    rm.unsettled_until = cycle + 64'd1_000_000;

    start = cycle;
    while (cl[leaver].link != LINK_OFF) begin
      cycles(1);
      if (cycle - start > 2000) fail("coh_ack still high 2000 cycles after coh_req fell");
    end
    cl[owner].snoop_delay_min = 0;
    cl[owner].snoop_delay_max = 2;
    $display("[%0d] RULES UD beat 0 at tick %0d with coh_req %s, coh_ack low at tick %0d", cycle,
             rules_ud_at, rules_ud_req_low ? "low" : "high", rules_ack_low_at);
    if (rules_ud_at < 0) fail("no beat 0 with grant UD reached the leaving cluster");
    if (!rules_ud_req_low) fail("beat 0 of the UD grant came while coh_req was still high");
    if (rules_ack_low_at != rules_ud_at + 1) begin
      fail($sformatf("coh_ack fell %0d cycles after beat 0 of the UD grant, expected the next",
                     rules_ack_low_at - rules_ud_at));
    end
    if (cl[leaver].fences != fences + 1) fail("the leaving cluster was not fenced");
    expect_snooped(owner, line, SNP_UNIQUE);
    expect_state(owner, line, CL_I);

    // The line is poisoned until MakeInvalid
    wait_walk_done();
    ticket = cl[owner].read_shared(line);
    wait_done(owner, ticket);
    expect_result(owner, ticket, END_ERROR, GRANT_I, ERR_POISON);
    wait_quiet();
    spec_drain_log();
    do_request(owner, REQ_MAKE_INVALID, line, END_COMP);
    do_request(owner, REQ_READ_SHARED, line, END_DATA, GRANT_UC);
    wait_quiet();
    if (rules_beat1 != 0) fail($sformatf("%0d beats 1 reached the fenced cluster", rules_beat1));
    rules_watch = -1;

    // One fence entry naming the UD grant, no timeout, one poison entry
    rules_fence_entry(leaver, word0, word1);
    if (word0[31:8] != {4'(SYN_FENCE), 4'(ERR_NONE), 4'(leaver), 12'(RULES_ID_UD_GRANT)}) begin
      fail($sformatf("fence entry %h, expected %h", word0,
                     {4'(SYN_FENCE), 4'(ERR_NONE), 4'(leaver), 12'(RULES_ID_UD_GRANT), 8'h00}));
    end
    if (spec_count(SYN_TIMEOUT, leaver) != 0) fail("a timeout entry came with the UD grant fence");
    if (spec_count(SYN_POISON, owner) != 1) begin
      fail($sformatf("%0d poison entries of the reader, expected one", spec_count(SYN_POISON, owner)));
    end
    pass();
  endtask

  // ==========================================================================
  // Fenced ReadShared requester whose owner kept O
  // ==========================================================================

  // A holds the line M. F's ReadShared takes A's dirty data while A keeps O,
  // and F never sends its CompAck, so F is fenced for it. F's transaction
  // then ends and writes the dirty data it collected to memory: one AXI
  // write of the line after F's CompData and none before, and memory then
  // equals A's copy. A stays the owner of the OW line, so a later
  // ReadShared snoops A and gets its data SC without a write or an error,
  // and A's write-back is written as the owner's.
  task automatic test_fence_readshared_owner_o();
    line_key_t   line;
    int          owner;
    int          fenced;
    int          reader;
    int          ticket;
    longint      served;
    logic [31:0] word0;
    logic [31:0] word1;
    need_clusters(2);
    owner  = 0;
    fenced = last_cluster();
    line   = line_at(58, 0);
    reg_write(REG_TIMEOUT, 32'd256);
    join_clusters(CL_ALL);
    do_request(owner, REQ_READ_UNIQUE, line, END_DATA, GRANT_UC, 1'b1);
    expect_state(owner, line, CL_M);
    wait_quiet();
    spec_clear_log();
    rules_aw_line = line;
    rules_aw_at.delete();
    rules_aw_on = 1'b1;

    // The ReadShared, answered dirty by the owner, and no CompAck
    cl[fenced].silent_after_read = 1'b1;
    ticket = cl[fenced].read_shared(line);
    wait_done(fenced, ticket);
    expect_result(fenced, ticket, END_DATA, GRANT_SC);
    served = cl[fenced].results[ticket].ended;
    expect_snooped(owner, line, SNP_SHARED);
    expect_state(owner, line, CL_O);
    wait_fenced(fenced);
    wait_walk_done();
    wait_quiet();

    // One write of the owner's data, after the fenced requester's data
    if (rules_aw_at.size() != 1) begin
      fail($sformatf("%0d AXI writes of the line after the fence, expected one", rules_aw_at.size()));
    end else if (rules_aw_at[0] <= served) begin
      fail($sformatf("AXI write of the line at %0d, before the fenced requester's data at %0d",
                     rules_aw_at[0], served));
    end
    if (rm.mem_read(line) !== cl[owner].cache_data[line]) begin
      fail("memory does not hold the owner's copy after the fence");
    end
    expect_state(owner, line, CL_O);

    // The owner still owns the line
    rejoin_fenced(fenced);
    reader = N_CLUSTERS > 2 ? 1 : fenced;
    cl[owner].last_snoop.delete(line);
    do_request(reader, REQ_READ_SHARED, line, END_DATA, GRANT_SC);
    expect_snooped(owner, line, SNP_SHARED);
    expect_state(owner, line, CL_O);
    if (cl[reader].cache_data[line] !== cl[owner].cache_data[line]) begin
      fail("the reader did not get the owner's copy");
    end
    wait_quiet();
    if (rules_aw_at.size() != 1) fail("an AXI write of the line for a ReadShared of an OW line");
    do_request(owner, REQ_WRITE_BACK, line, END_GRANT);
    wait_quiet();
    if (rules_aw_at.size() != 2) begin
      fail($sformatf("%0d AXI writes of the line after the owner's write-back, expected two",
                     rules_aw_at.size()));
    end
    rules_aw_on = 1'b0;

    // A fence entry naming the CompAck wait, and nothing poisoned
    spec_drain_log();
    rules_fence_entry(fenced, word0, word1);
    if (word0[19:8] != 12'(RULES_ID_WRITE_DATA)) begin
      fail($sformatf("fence entry %h names waits %h, expected a CompAck", word0, word0[19:8]));
    end
    rules_no_source(SYN_POISON, "poisons the line of a fenced ReadShared");
    rules_no_source(SYN_MEM_WRITE, "for the collected data");
    pass();
  endtask

  // ==========================================================================
  // Fenced sharer's write-back without data
  // ==========================================================================

  // F is a sharer of two lines: one SC with memory's value, which A also
  // holds S, and one OW, whose owner A holds it O with newer data. F sends
  // a WriteBackFull of each, gets both write grants and sends no data, so F
  // is fenced for write data. F was no owner at either lookup, so nothing
  // is poisoned: A keeps S and O, a later ReadShared of the SC line gets
  // memory's value SC, one of the OW line is snooped to A and gets its data
  // SC, and the log has no poison entry.
  task automatic test_fence_sharer_write_back();
    line_key_t   shared_line;
    line_key_t   owned_line;
    int          other;
    int          fenced;
    int          reader;
    int          tickets[2];
    logic [31:0] word0;
    logic [31:0] word1;
    need_clusters(2);
    other       = 0;
    fenced      = last_cluster();
    shared_line = line_at(59, 0);
    owned_line  = line_at(60, 0);
    reg_write(REG_TIMEOUT, 32'd256);
    join_clusters(CL_ALL);
    do_request(other, REQ_READ_SHARED, shared_line, END_DATA, GRANT_UC);
    do_request(fenced, REQ_READ_SHARED, shared_line, END_DATA, GRANT_SC);
    do_request(other, REQ_READ_UNIQUE, owned_line, END_DATA, GRANT_UC, 1'b1);
    do_request(fenced, REQ_READ_SHARED, owned_line, END_DATA, GRANT_SC);
    expect_state(other, shared_line, CL_S);
    expect_state(fenced, shared_line, CL_S);
    expect_state(other, owned_line, CL_O);
    expect_state(fenced, owned_line, CL_S);
    wait_quiet();
    spec_clear_log();

    // Both write-backs are granted and their data held back
    cl[fenced].wb_shared_on = 1'b1;
    hold_wdat(fenced);
    tickets[0] = cl[fenced].write_back(shared_line);
    tickets[1] = cl[fenced].write_back(owned_line);
    foreach (tickets[i]) begin
      wait_done(fenced, tickets[i]);
      expect_result(fenced, tickets[i], END_GRANT);
    end
    wait_fenced(fenced);
    held_wdat_credits[fenced] = 0;
    cl[fenced].wb_shared_on = 1'b0;
    wait_walk_done();
    expect_state(other, shared_line, CL_S);
    expect_state(other, owned_line, CL_O);

    // Nothing poisoned
    rejoin_fenced(fenced);
    reader = N_CLUSTERS > 2 ? 1 : fenced;
    do_request(reader, REQ_READ_SHARED, shared_line, END_DATA, GRANT_SC);
    cl[other].last_snoop.delete(owned_line);
    do_request(reader, REQ_READ_SHARED, owned_line, END_DATA, GRANT_SC);
    expect_snooped(other, owned_line, SNP_SHARED);
    if (cl[reader].cache_data[owned_line] !== cl[other].cache_data[owned_line]) begin
      fail("the reader did not get the owner's copy");
    end
    expect_state(other, shared_line, CL_S);
    expect_state(other, owned_line, CL_O);
    wait_quiet();
    spec_drain_log();
    rules_fence_entry(fenced, word0, word1);
    if (word0[19:8] != 12'(RULES_ID_WRITE_DATA)) begin
      fail($sformatf("fence entry %h names waits %h, expected write data", word0, word0[19:8]));
    end
    rules_no_source(SYN_POISON, "poisons the line of a sharer's write-back");
    pass();
  endtask

  // ==========================================================================
  // Dispatch
  // ==========================================================================

  task automatic test_rules(string name);
    case (name)
      "leave_read_unique_dirty":  test_leave_read_unique_dirty();
      "fence_readshared_owner_o": test_fence_readshared_owner_o();
      "fence_sharer_write_back":  test_fence_sharer_write_back();
      default:                    fail($sformatf("unknown test %s", name));
    endcase
  endtask
