// ============================================================================
// cghn_tests_logfields.svh : fence log fields and the scrub probe rate
// ============================================================================

  // ==========================================================================
  // Settings
  // ==========================================================================

  // Fence cause bits of the identifier, bits 8 to 11 of word 0
  localparam int LOG_WAIT_SNOOP  = 'h001;
  localparam int LOG_WAIT_DATA   = 'h002;
  localparam int LOG_WAIT_CREDIT = 'h004;

  localparam int LOG_TIMEOUT_SHORT = 64;
  localparam int LOG_TIMEOUT_LONG  = 128;

  // Refused requests of the RSP credit case, the RSP credits that the
  // cluster grants and the illegal opcode they carry
  localparam int         LOG_REFUSED    = 6;
  localparam int         LOG_RSP_HELD   = 4;
  localparam logic [3:0] LOG_REFUSED_OP = 4'd12;
  localparam int         LOG_SEND_LIMIT = 200;

  // Cycles after which a second bad CompAck entry of a cluster is kept
  localparam int LOG_ACK_GAP = 5 * (TRK_DEPTH + 2 * N_CLUSTERS + 8) + 16;

  // Scrub rate: interval, intervals enabled, and the allowance at the ends
  // of the window. Up to four due probes are dropped when the scrubber is
  // disabled, and the window need not start on an interval edge.
  localparam int RATE_INTERVAL    = 16;
  localparam int RATE_INTERVALS   = 1000;
  localparam int RATE_MARGIN_LOW  = 5;
  localparam int RATE_MARGIN_HIGH = 1;
  localparam int RATE_LINES       = 200;
  localparam int RATE_SETS        = 60;
  localparam int RATE_BUSY_DELAY  = 60;

  // ==========================================================================
  // Snoops seen by one cluster
  // ==========================================================================

  int        log_watch = -1;
  int        log_snoop_trk = -1;
  line_key_t log_snoop_line;

  always @(posedge clk) begin
    if (log_watch >= 0 && hn_cl_snp_valid[log_watch] === 1'b1) begin
      log_snoop_trk  = int'(hn_cl_snp_flit[log_watch].trk_idx);
      log_snoop_line = line_of(hn_cl_snp_flit[log_watch].addr);
    end
  end

  // ==========================================================================
  // Helpers
  // ==========================================================================

  // Entries of one cluster among drained words, in log order
  function automatic void log_entries_of(logic [31:0] words[$], int cluster,
                                         ref logic [31:0] word0[$], ref logic [31:0] word1[$]);
    word0.delete();
    word1.delete();
    for (int i = 0; i + 1 < words.size(); i += 2) begin
      if (int'(words[i][23:20]) != cluster) continue;
      word0.push_back(words[i]);
      word1.push_back(words[i+1]);
    end
  endfunction

  // Source, error, cluster, identifier and word 1 of one entry
  function automatic void log_expect_entry(string what, logic [31:0] word0, logic [31:0] word1,
                                           synd_src_e source, err_e err, int cluster, int ident,
                                           line_key_t line);
    logic [23:0] expected;
    expected = {4'(source), 4'(err), 4'(cluster), 12'(ident)};
    if (word0[31:8] != expected || word1 != 32'(line)) begin
      fail($sformatf({"%s: entry %h %h (source %0d error %0d cluster %0d ident %h), expected ",
                      "source %0d error %0d cluster %0d ident %h word 1 %h"}, what, word0, word1,
                     word0[31:28], word0[27:24], word0[23:20], word0[19:8], source, err, cluster,
                     ident, line));
    end
  endfunction

  // Source, error, cluster and identifier of one entry, word 1 left out
  function automatic void log_expect_fields(string what, logic [31:0] word0, synd_src_e source,
                                            err_e err, int cluster, int ident);
    logic [23:0] expected;
    expected = {4'(source), 4'(err), 4'(cluster), 12'(ident)};
    if (word0[31:8] != expected) begin
      fail($sformatf({"%s: word 0 %h (source %0d error %0d cluster %0d ident %h), expected ",
                      "source %0d error %0d cluster %0d ident %h"}, what, word0, word0[31:28],
                     word0[27:24], word0[23:20], word0[19:8], source, err, cluster, ident));
    end
  endfunction

  // Word 1 of an entry holds one of the lines given
  function automatic void log_expect_line_among(string what, logic [31:0] word1,
                                                line_key_t lines[$]);
    string names;
    foreach (lines[i]) begin
      if (word1 == 32'(lines[i])) return;
      names = {names, i == 0 ? "" : " or ", $sformatf("%h", 32'(lines[i]))};
    end
    fail($sformatf("%s: word 1 %h, expected %s", what, word1, names));
  endfunction

  // A fence for a wait other than a snoop answer: the fence unit's timeout
  // entry, then the fence entry, both with the wait bits and its line, and
  // no other entry of the cluster
  task automatic log_check_fence_pair(string what, int cluster, int bits, line_key_t line);
    logic [31:0] words[$];
    logic [31:0] word0[$];
    logic [31:0] word1[$];
    cycles(SYND_SETTLE + 8);
    drain_syndromes(words);
    log_entries_of(words, cluster, word0, word1);
    if (word0.size() != 2) begin
      fail($sformatf("%s: %0d entries of cluster %0d, expected a timeout and a fence entry", what,
                     word0.size(), cluster));
    end
    log_expect_entry({what, ", timeout entry"}, word0[0], word1[0], SYN_TIMEOUT, ERR_NONE,
                     cluster, bits, line);
    log_expect_entry({what, ", fence entry"}, word0[1], word1[1], SYN_FENCE, ERR_NONE, cluster,
                     bits, line);
  endtask

  // The fenced cluster joins again with the credit knobs as set
  task automatic log_rejoin(int cluster);
    cl[cluster].missing_snoop_pct = 0;
    unfence_and_join(cluster);
  endtask

  task automatic wait_fenced_again(int cluster, int count, int limit = 5000);
    longint start;
    start = cycle;
    while (cl[cluster].fences < count) begin
      cycles(1);
      if (cycle - start > limit) fail($sformatf("cluster %0d not fenced", cluster));
    end
  endtask

  // ==========================================================================
  // CompAck timeout
  // ==========================================================================

  // F takes the CompData of a ReadShared and never sends its CompAck. Both
  // entries carry bit 9 and the line.
  task automatic test_log_fence_comp_ack();
    line_key_t line;
    int        fenced;
    int        ticket;
    int        dropped;
    need_clusters(2);
    fenced = last_cluster();
    line   = line_at(241, 0);
    reg_write(REG_TIMEOUT, 32'(LOG_TIMEOUT_SHORT));
    join_clusters(CL_ALL);

    hold_srsp(fenced);
    ticket = cl[fenced].read_shared(line);
    wait_done(fenced, ticket);
    expect_result(fenced, ticket, END_DATA, GRANT_UC);
    dropped = 0;
    for (int i = cl[fenced].srsp_q.size() - 1; i >= 0; i--) begin
      if (cl[fenced].srsp_q[i].is_ack) begin
        cl[fenced].srsp_q.delete(i);
        dropped++;
      end
    end
    if (dropped != 1) fail($sformatf("%0d CompAcks queued, expected 1", dropped));
    release_srsp(fenced);
    wait_fenced(fenced);
    log_check_fence_pair("CompAck timeout", fenced, LOG_WAIT_DATA, line);

    // The unique grant left the line poisoned
    do_request(0, REQ_MAKE_INVALID, line, END_COMP);
    wait_quiet();
    pass();
  endtask

  // ==========================================================================
  // Snoop timeout
  // ==========================================================================

  // F owns a line dirty and leaves the snoop of H's read unanswered. The
  // snoop engine logs its own timeout entry with the snoop's tracker index,
  // and the fence entry carries bit 8 and the snoop's line. H's entries are
  // not counted here.
  task automatic test_log_fence_snoop();
    line_key_t   line;
    int          fenced;
    int          reader;
    int          ticket;
    int          timeouts;
    int          fences;
    logic [31:0] words[$];
    logic [31:0] word0[$];
    logic [31:0] word1[$];
    need_clusters(2);
    fenced = last_cluster();
    reader = 0;
    line   = line_at(242, 0);
    reg_write(REG_TIMEOUT, 32'(LOG_TIMEOUT_SHORT));
    join_clusters(CL_ALL);

    do_request(fenced, REQ_READ_UNIQUE, line, END_DATA, GRANT_UC, 1'b1);
    wait_quiet();
    cl[fenced].missing_snoop_pct = 100;
    log_watch     = fenced;
    log_snoop_trk = -1;
    ticket = cl[reader].read_shared(line);
    wait_done(reader, ticket);
    expect_result(reader, ticket, END_ERROR, GRANT_I, ERR_POISON);
    wait_fenced(fenced);
    log_watch = -1;
    if (log_snoop_trk < 0 || log_snoop_line != line) fail("no snoop of the line reached F");

    cycles(SYND_SETTLE + 8);
    drain_syndromes(words);
    log_entries_of(words, fenced, word0, word1);
    timeouts = 0;
    fences   = 0;
    foreach (word0[i]) begin
      case (word0[i][31:28])
        SYN_TIMEOUT: begin
          timeouts++;
          log_expect_entry("snoop timeout entry", word0[i], word1[i], SYN_TIMEOUT, ERR_NONE,
                           fenced, log_snoop_trk, line);
        end
        SYN_FENCE: begin
          fences++;
          log_expect_entry("fence entry of a snoop timeout", word0[i], word1[i], SYN_FENCE,
                           ERR_NONE, fenced, LOG_WAIT_SNOOP, line);
        end
        default: fail($sformatf("entry %h %h of cluster %0d", word0[i], word1[i], fenced));
      endcase
    end
    if (timeouts != 1 || fences != 1) begin
      fail($sformatf("%0d timeout and %0d fence entries of cluster %0d, expected one each",
                     timeouts, fences, fenced));
    end

    do_request(reader, REQ_MAKE_INVALID, line, END_COMP);
    wait_quiet();
    pass();
  endtask

  // ==========================================================================
  // SNP credit wait
  // ==========================================================================

  // F grants no SNP credit. H and F share a line, H drops it and sends
  // ReadUnique, and its SnpInvalid to F waits for a credit. That is a
  // downstream credit wait, bit 10, logged by the fence unit alone.
  task automatic test_log_fence_snp_credit();
    line_key_t line;
    int        fenced;
    int        writer;
    int        ticket;
    need_clusters(2);
    fenced = last_cluster();
    writer = 0;
    line   = line_at(243, 0);
    reg_write(REG_TIMEOUT, 32'(LOG_TIMEOUT_LONG));
    cl[fenced].snp_credits_held = 1'b1;
    join_clusters(CL_ALL);

    do_request(writer, REQ_READ_SHARED, line, END_DATA, GRANT_UC);
    do_request(fenced, REQ_READ_SHARED, line, END_DATA, GRANT_SC);
    expect_state(writer, line, CL_S);
    wait_quiet();
    cl[writer].drop(line);
    ticket = cl[writer].read_unique(line);
    wait_fenced(fenced);
    wait_done(writer, ticket);
    expect_result(writer, ticket, END_DATA, GRANT_UC);
    log_check_fence_pair("SNP credit wait", fenced, LOG_WAIT_CREDIT, line);
    cl[fenced].snp_credits_held = 1'b0;
    wait_quiet();
    pass();
  endtask

  // ==========================================================================
  // Other waits
  // ==========================================================================

  // F is fenced in turn for a DAT credit, an RSP credit and the data of a
  // granted write-back, each on its own line, and joins again after each.
  task automatic test_log_fence_waits();
    line_key_t dat_line;
    line_key_t rsp_line;
    line_key_t data_line;
    int        fenced;
    int        other;
    int        ticket;
    need_clusters(2);
    fenced    = last_cluster();
    other     = 0;
    dat_line  = line_at(244, 0);
    rsp_line  = line_at(245, 0);
    data_line = line_at(246, 0);
    reg_write(REG_TIMEOUT, 32'(LOG_TIMEOUT_SHORT));

    // CompData that waits for a DAT credit
    cl[fenced].dat_credits = 0;
    join_clusters(CL_ALL);
    void'(cl[fenced].read_shared(dat_line));
    wait_fenced(fenced);
    log_check_fence_pair("DAT credit wait", fenced, LOG_WAIT_CREDIT, dat_line);

    // Comp that waits for an RSP credit
    cl[fenced].dat_credits = 8;
    cl[fenced].rsp_credits = 0;
    log_rejoin(fenced);
    void'(cl[fenced].request(REQ_CLEAN_SHARED, rsp_line));
    wait_fenced_again(fenced, 2);
    log_check_fence_pair("RSP credit wait", fenced, LOG_WAIT_CREDIT, rsp_line);
    cl[fenced].rsp_credits = 8;
    log_rejoin(fenced);

    // Write-back data that never leaves
    do_request(fenced, REQ_READ_UNIQUE, data_line, END_DATA, GRANT_UC, 1'b1);
    wait_quiet();
    cl[fenced].wdat_count = 0;
    ticket = cl[fenced].write_back(data_line);
    wait_done(fenced, ticket);
    expect_result(fenced, ticket, END_GRANT);
    wait_fenced_again(fenced, 3);
    log_check_fence_pair("write data wait", fenced, LOG_WAIT_DATA, data_line);

    // The unique grants left two lines poisoned
    do_request(other, REQ_MAKE_INVALID, dat_line, END_COMP);
    do_request(other, REQ_MAKE_INVALID, data_line, END_COMP);
    wait_quiet();
    pass();
  endtask

  // ==========================================================================
  // RSP credit wait of refused requests
  // ==========================================================================

  // F grants four RSP credits at the join and returns none. It sends six
  // requests with opcode 12 on six lines, each with a REQ credit. The four
  // credits carry four error responses, and the two left in the error queue
  // wait for a credit until F is fenced for the downstream credit wait. The
  // timeout and fence entries carry bit 10 and the line of a request whose
  // error response waits, as the RSP port shows them. Word 1 is checked
  // last so that a wrong line does not hide the other checks.
  task automatic test_log_fence_refused_rsp();
    line_key_t   lines  [LOG_REFUSED];
    int          tickets[LOG_REFUSED];
    int          txids  [LOG_REFUSED];
    int          logged [LOG_REFUSED];
    line_key_t   waiting[$];
    int          fenced;
    int          other;
    int          answered;
    int          ingress;
    int          index;
    longint      start;
    longint      sent;
    logic [31:0] drops;
    logic [31:0] words[$];
    logic [31:0] word0[$];
    logic [31:0] word1[$];
    logic [31:0] wait0[$];
    logic [31:0] wait1[$];
    need_clusters(2);
    fenced = last_cluster();
    other  = 0;
    reg_write(REG_TIMEOUT, 32'(LOG_TIMEOUT_SHORT));
    cl[fenced].rsp_credits = LOG_RSP_HELD;
    join_clusters(CL_ALL);
    spec_wait_credits(fenced);
    cl[fenced].credit_pct = 0;
    reg_write(REG_CNT_SYND_DROPS, 32'h0);

    // Six refused requests, each sent once a REQ credit allows
    for (int i = 0; i < LOG_REFUSED; i++) begin
      lines[i]   = line_at(250 + i, 0);
      tickets[i] = cl[fenced].request(LOG_REFUSED_OP, lines[i], 1'b0, FAULT_OPCODE);
      txids[i]   = cl[fenced].results[tickets[i]].txid;
      logged[i]  = 0;
    end
    start = cycle;
    while (cl[fenced].req_q.size() != 0 && cl[fenced].fences == 0) begin
      cycles(1);
      if (cycle - start > LOG_SEND_LIMIT) begin
        fail($sformatf("%0d of %0d refused requests got no REQ credit", cl[fenced].req_q.size(),
                       LOG_REFUSED));
      end
    end
    if (cl[fenced].fences != 0) fail("F fenced before its last refused request was sent");
    sent = cycle;
    wait_fenced(fenced, 2 * LOG_TIMEOUT_SHORT);
    $display("[%0d] LOG refused requests sent by %0d, F fenced at %0d", cycle, sent,
             cl[fenced].fence_cycle);

    // Four answered with the credits held, two left waiting
    answered = 0;
    foreach (tickets[i]) begin
      if (cl[fenced].results[tickets[i]].err == ERR_OPCODE) begin
        answered++;
      end else begin
        waiting.push_back(lines[i]);
      end
    end
    if (answered != LOG_RSP_HELD) begin
      fail($sformatf("%0d error responses with %0d RSP credits held", answered, LOG_RSP_HELD));
    end

    // The log: an ingress entry for each request, or a count of its loss,
    // then the timeout and the fence entry
    cycles(SYND_SETTLE + 8);
    drain_syndromes(words);
    reg_read(REG_CNT_SYND_DROPS, drops);
    log_entries_of(words, fenced, word0, word1);
    if (2 * word0.size() != words.size()) begin
      fail($sformatf("%0d entries, %0d of cluster %0d", words.size() / 2, word0.size(), fenced));
    end
    ingress = 0;
    foreach (word0[i]) begin
      case (word0[i][31:28])
        SYN_INGRESS: begin
          index = -1;
          foreach (txids[r]) if (int'(word0[i][13:8]) == txids[r] && logged[r] == 0) index = r;
          if (index < 0) begin
            fail($sformatf("ingress entry %h %h names no refused request", word0[i], word1[i]));
          end
          logged[index]++;
          ingress++;
          log_expect_entry($sformatf("ingress entry of refused request %0d", index), word0[i],
                           word1[i], SYN_INGRESS, ERR_OPCODE, fenced,
                           txids[index] | (drops != 0 ? int'(word0[i][19]) << 11 : 0),
                           lines[index]);
        end
        SYN_TIMEOUT, SYN_FENCE: begin
          wait0.push_back(word0[i]);
          wait1.push_back(word1[i]);
        end
        default: fail($sformatf("entry %h %h of cluster %0d", word0[i], word1[i], fenced));
      endcase
    end
    $display("LOG ingress entries %0d, CNT_SYND_DROPS %0d", ingress, drops);
    if (ingress + int'(drops) != LOG_REFUSED) begin
      fail($sformatf("%0d ingress entries and %0d lost for %0d refused requests", ingress, drops,
                     LOG_REFUSED));
    end
    if (wait0.size() != 2) begin
      fail($sformatf("%0d timeout and fence entries of cluster %0d, expected two", wait0.size(),
                     fenced));
    end
    log_expect_fields("RSP credit wait, timeout entry", wait0[0], SYN_TIMEOUT, ERR_NONE, fenced,
                      LOG_WAIT_CREDIT);
    log_expect_fields("RSP credit wait, fence entry", wait0[1], SYN_FENCE, ERR_NONE, fenced,
                      LOG_WAIT_CREDIT);

    // The other clusters still work
    do_request(other, REQ_READ_SHARED, lines[LOG_REFUSED - 1], END_DATA, GRANT_UC);
    wait_quiet();

    // Word 1 holds the line of a waiting error response
    log_expect_line_among("RSP credit wait, timeout entry", wait1[0], waiting);
    log_expect_line_among("RSP credit wait, fence entry", wait1[1], waiting);
    pass();
  endtask

  // ==========================================================================
  // Bad CompAck
  // ==========================================================================

  // F sends CompAcks that no tracker entry expects of it: on an idle block,
  // with the index of H's read that awaits its CompAck, and with the index
  // of H's write-back that awaits its data. Each entry carries error 7, the
  // flit's index and the entry's line, or 0 for a free entry.
  task automatic test_log_bad_comp_ack();
    line_key_t   read_line;
    line_key_t   write_line;
    int          sender;
    int          holder;
    int          ticket;
    int          held;
    int          read_trk;
    int          write_trk;
    int          idle_trk;
    logic [31:0] words[$];
    logic [31:0] word0[$];
    logic [31:0] word1[$];
    need_clusters(2);
    sender     = last_cluster();
    holder     = 0;
    read_line  = line_at(247, 0);
    write_line = line_at(248, 0);
    idle_trk   = 1;
    join_clusters(CL_ALL);
    wait_quiet();

    // Every entry is free on an idle block
    log_send_comp_ack(sender, trk_t'(idle_trk));
    cycles(LOG_ACK_GAP);

    // An entry that awaits the CompAck of H's read
    hold_srsp(holder);
    ticket = cl[holder].read_shared(read_line);
    wait_done(holder, ticket);
    expect_result(holder, ticket, END_DATA, GRANT_UC);
    read_trk = -1;
    foreach (cl[holder].srsp_q[i]) begin
      if (cl[holder].srsp_q[i].is_ack) read_trk = int'(cl[holder].srsp_q[i].flit.trk_idx);
    end
    if (read_trk < 0) fail("no CompAck of the read queued");
    log_send_comp_ack(sender, trk_t'(read_trk));
    cycles(8);
    release_srsp(holder);
    cycles(LOG_ACK_GAP);

    // An entry that awaits the data of H's write-back
    do_request(holder, REQ_READ_UNIQUE, write_line, END_DATA, GRANT_UC, 1'b1);
    wait_quiet();
    held = cl[holder].wdat_count;
    cl[holder].wdat_count = 0;
    ticket = cl[holder].write_back(write_line);
    wait_done(holder, ticket);
    expect_result(holder, ticket, END_GRANT);
    write_trk = -1;
    foreach (cl[holder].wdat_q[i]) begin
      if (cl[holder].wdat_q[i].line == write_line) begin
        write_trk = int'(cl[holder].wdat_q[i].flit.trk_idx);
      end
    end
    if (write_trk < 0) fail("no write data queued");
    log_send_comp_ack(sender, trk_t'(write_trk));
    cycles(8);
    cl[holder].wdat_count += held;
    wait_quiet();

    cycles(SYND_SETTLE + 8);
    drain_syndromes(words);
    log_entries_of(words, sender, word0, word1);
    if (word0.size() != 3 || words.size() != 6) begin
      fail($sformatf("%0d entries, %0d of cluster %0d, expected three bad CompAck entries",
                     words.size() / 2, word0.size(), sender));
    end
    log_expect_entry("CompAck to a free entry", word0[0], word1[0], SYN_BAD_COMP_ACK,
                     ERR_ILLEGAL, sender, idle_trk, line_key_t'(0));
    log_expect_entry("CompAck to another cluster's read", word0[1], word1[1], SYN_BAD_COMP_ACK,
                     ERR_ILLEGAL, sender, read_trk, read_line);
    log_expect_entry("CompAck to a write-back", word0[2], word1[2], SYN_BAD_COMP_ACK,
                     ERR_ILLEGAL, sender, write_trk, write_line);
    pass();
  endtask

  // A CompAck that the cluster does not owe, sent behind its queued flits
  function automatic void log_send_comp_ack(int cluster, trk_t trk_idx);
    srsp_item_t item;
    item.flit.op      = SRSP_COMP_ACK;
    item.flit.trk_idx = trk_idx;
    item.flit.way     = '0;
    item.flit.state   = CL_I;
    item.flit         = srsp_with_parity(item.flit);
    item.is_ack       = 1'b0;
    item.line         = '0;
    item.bad_sources  = 0;
    cl[cluster].srsp_q.push_back(item);
  endfunction

  // ==========================================================================
  // Scrub probe rate under traffic
  // ==========================================================================

  // Two clusters send random reads, write-backs and maintenance on 200
  // lines in 60 sets while the scrubber runs for 1,000 intervals of 16
  // cycles. Every completed probe is counted in CNT_PROBES and not in
  // CNT_DEFERRED, so the sets probed are their difference. While fewer than
  // half of the probes are deferred, one set is probed per interval. The
  // busy form issues a request whenever one may go and answers snoops after
  // up to 60 cycles, so scrub queries and back-invalidations stay longer in
  // the home.
  task automatic test_scrub_rate_traffic(bit busy);
    line_key_t   lines[$];
    int          tags[RATE_SETS];
    int          mask;
    longint      enabled;
    longint      window;
    longint      due;
    longint      probed;
    logic [31:0] probes;
    logic [31:0] deferred;
    logic [31:0] word;
    need_clusters(2);
    mask = 3;

    // Lines fall in the sets at random, so some sets hold more lines than
    // a small build has ways
    for (int i = 0; i < RATE_LINES; i++) begin
      int set;
      set = $urandom_range(RATE_SETS - 1);
      lines.push_back(line_at((16 + set * 37) % SF_SETS, tags[set]++));
    end
    pool = lines;
    for (int c = 0; c < 2; c++) begin
      cl[c].pool            = lines;
      cl[c].issue_pct       = 25;
      cl[c].max_outstanding = 16;
      cl[c].cache_lines     = 16;
      cl[c].cmo_pct         = 5;
      if (busy) begin
        cl[c].issue_pct       = 100;
        cl[c].snoop_delay_max = RATE_BUSY_DELAY;
      end
    end
    join_clusters(mask);
    reg_write(REG_SCRUB_INTERVAL, 32'(RATE_INTERVAL));
    for (int c = 0; c < 2; c++) cl[c].start_random(1000000);
    cycles(500);

    // Counters cleared, then the window
    reg_write(REG_CNT_PROBES, 32'h0);
    reg_write(REG_CNT_DEFERRED, 32'h0);
    reg_write(REG_CTRL, 32'h1);
    enabled = cycle;
    cycles(RATE_INTERVAL * RATE_INTERVALS);
    reg_write(REG_CTRL, 32'h0);
    window = cycle - enabled;
    due = window / RATE_INTERVAL;
    for (int c = 0; c < 2; c++) cl[c].random_on = 1'b0;
    wait_idle(mask);
    wait_quiet();

    reg_read(REG_CNT_PROBES, probes);
    reg_read(REG_CNT_DEFERRED, deferred);
    probed = longint'(probes) - longint'(deferred);
    $display("RATE window %0d cycles, due %0d, probes %0d, deferred %0d, sets probed %0d", window,
             due, probes, deferred, probed);
    if (cl[0].lines_read + cl[1].lines_read < RATE_INTERVALS) begin
      fail($sformatf("%0d lines read in the window, the traffic did not run",
                     cl[0].lines_read + cl[1].lines_read));
    end
    if (2 * longint'(deferred) >= longint'(probes)) begin
      fail($sformatf("%0d of %0d probes deferred, the rule gives no rate", deferred, probes));
    end
    if (probed < due - RATE_MARGIN_LOW || probed > due + RATE_MARGIN_HIGH) begin
      fail($sformatf("%0d sets probed in %0d intervals with %0d of %0d probes deferred", probed,
                     due, deferred, probes));
    end
    reg_read(REG_CNT_BACKINV, word);
    $display("RATE backinv %0d", word);
    reg_read(REG_CNT_FENCES, word);
    if (word != 0) fail($sformatf("CNT_FENCES %0d", word));
    pass();
  endtask
