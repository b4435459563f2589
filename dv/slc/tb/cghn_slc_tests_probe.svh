// ============================================================================
// cghn_slc_tests_probe.svh : shared-resource and order probes of the slice
// ============================================================================

  class slc_probe extends slc_corner;

    // ==========================================================================
    // Common steps
    // ==========================================================================

    typedef struct {
      int    cause;
      int    id;
      int    user;
      addr_t addr;
    } log_entry_t;

    static longint live_peak;
    static bit     live_watch;

    // Highest number of accepted, unanswered requests while the watch runs
    static task watch_live();
      live_peak  = 0;
      live_watch = 1'b1;
      fork
        while (live_watch) begin
          @(posedge clk);
          if (rm.live_count() > live_peak) live_peak = rm.live_count();
        end
      join_none
    endtask

    static function void check_live_peak(string what);
      live_watch = 1'b0;
      if (live_peak > TRK_DEPTH + 2) begin
        fail($sformatf("%s: %0d requests accepted and unanswered, above TRK_DEPTH + 2 (%0d)", what,
                       live_peak, TRK_DEPTH + 2));
      end
    endfunction

    // Pops count entries and matches them to the expected ones in any order,
    // because errors close together may enter the log in either order.
    static task check_log_set(log_entry_t expected[$]);
      log_entry_t left[$];
      left = expected;
      repeat (expected.size()) begin
        logic [31:0] status;
        logic [31:0] low;
        logic [31:0] high;
        logic [31:0] info;
        int          found;
        reg_read(REG_LOG_STATUS, status);
        if (status[3:0] == 0) begin
          fail($sformatf("syndrome log empty with %0d entries still expected", left.size()));
          return;
        end
        reg_read(REG_LOG_ADDR_LO, low);
        reg_read(REG_LOG_ADDR_HI, high);
        reg_read(REG_LOG_INFO, info);
        reg_write(REG_LOG_POP, 32'h1);
        found = -1;
        foreach (left[i]) begin
          if (found < 0 && {high[7:0], low} === left[i].addr && info[18:16] == left[i].cause &&
              info[7:0] == left[i].id && info[12:8] == left[i].user) begin
            found = i;
          end
        end
        if (found < 0) begin
          fail($sformatf("syndrome entry addr %h info %h matches no expected entry",
                         {high[7:0], low}, info));
        end else begin
          left.delete(found);
        end
      end
    endtask

    // ==========================================================================
    // Outstanding-write table full
    // ==========================================================================

    // Sixteen partial write misses hold every outstanding-write entry while
    // memory keeps B back. A 17th write, a hit and a read of a written line
    // must wait without loss, and each memory write waits for no B of
    // another line.
    static task test_probe_owt_full();
      cghn_slc_txn writes[$];
      cghn_slc_txn extra;
      cghn_slc_txn hit;
      cghn_slc_txn reread;
      int          taken;
      start_block();
      enable_parts(1);
      rm.exact = 1'b1;
      do_write(1, line_at(200, 0));
      wait_quiet();

      u_mem.b_valid_pct = 0;
      for (int i = 0; i < OWT_DEPTH; i++) begin
        writes.push_back(issue_partial(2 + i % 4, line_at(210 + i, 0), i % 2, random_strobes(), 0,
                                       4'h0));
      end
      for (int wait_cycles = 0; wait_cycles < 4000 && u_mem.write_count < OWT_DEPTH;
           wait_cycles++) begin
        @(posedge clk);
      end
      if (u_mem.write_count != OWT_DEPTH) begin
        fail($sformatf("%0d of %0d partial write misses reached memory with B held",
                       u_mem.write_count, OWT_DEPTH));
      end

      // The table is full from here until B comes back
      taken  = u_mem.write_count;
      extra  = issue_partial(9, line_at(240, 0), 0, strb_t'(32'h00ff_00ff), 0, 4'h0);
      hit    = issue_read(10, line_at(200, 0));
      reread = issue_read(11, line_at(210, 0));
      cycles(3000);
      if (u_mem.write_count != taken) begin
        fail($sformatf("%0d memory writes taken with every outstanding-write entry waiting for B",
                       u_mem.write_count - taken));
      end
      foreach (writes[i]) begin
        if (writes[i].done) fail($sformatf("%s answered before its memory B", writes[i].name()));
      end

      u_mem.b_valid_pct = 100;
      foreach (writes[i]) wait_done(writes[i]);
      wait_done(extra);
      wait_done(hit);
      wait_done(reread);
      cycles(RETIRE_CYCLES);
      foreach (writes[i]) do_read(12, line_at(210 + i, 0), 0, 4'h0);
      do_read(12, line_at(240, 0), 0, 4'h0);
      check_part(0);
      flush_check();
      pass();
    endtask

    // ==========================================================================
    // Write-back slot with memory W stalled
    // ==========================================================================

    // Dirty victims wait in their write-back slots while memory takes no W
    // beat. Reads and a partial write of the victim lines miss and must
    // reach memory only after the B of the write-back. The same is then done
    // with a write-back that fails and with a fill that fails.
    static task test_probe_wb_w_stall();
      cghn_slc_txn first_new;
      cghn_slc_txn second_new;
      cghn_slc_txn waiting[$];
      start_block();
      enable_parts(1);
      rm.exact = 1'b1;
      fill_set_dirty(300);
      wait_quiet();

      u_mem.w_ready_pct = 0;
      fork
        begin
          cycles(2500);
          u_mem.w_ready_pct = 100;
        end
      join_none
      first_new = issue_read(1, line_at(300, WAYS));
      wait_done(first_new);
      cycles(RETIRE_CYCLES);
      waiting.push_back(issue_read(2, line_at(300, 0), 0, 4'h0));
      waiting.push_back(issue_partial(3, line_at(300, 0), 1, strb_t'(32'hf0f0_0ff0), 0, 4'h0));
      waiting.push_back(issue_read(4, line_at(300, 0), 0, 4'h0, 0, INCR));
      second_new = issue_read(5, line_at(300, WAYS + 1));
      wait_done(second_new);
      cycles(RETIRE_CYCLES);
      waiting.push_back(issue_read(6, line_at(300, 1), 0, 4'h0));
      waiting.push_back(issue_write(7, line_at(300, 1), 0, 4'h0));
      waiting.push_back(issue_read(6, line_at(300, 1), 0, 4'h0));
      cycles(300);
      if (u_mem.w_ready_pct == 0) begin
        foreach (waiting[i]) begin
          if (waiting[i].done) fail($sformatf("%s answered while the write-back of its line had no W",
                                              waiting[i].name()));
        end
      end
      foreach (waiting[i]) wait_done(waiting[i]);
      cycles(RETIRE_CYCLES);
      do_read(8, line_at(300, 0), 0, 4'h0);
      do_read(8, line_at(300, 1), 0, 4'h0);
      check_part(0);
      wb_error_waiting();
      fill_error_dirty_victim();
      two_write_backs();
      check_part(0);
      check_part(1);
      flush_check();
      pass();
    endtask

    // A victim write-back fails while misses of its line wait behind it, and
    // a non-allocating full-line write fails beside it.
    static task wb_error_waiting();
      cghn_slc_txn first_new;
      cghn_slc_txn waiting[$];
      log_entry_t  expected[$];
      fill_set_dirty(301);
      wait_quiet();
      rm.write_error_line[line_of(line_at(301, 0))] = 1'b1;
      rm.write_error_line[line_of(line_at(302, 0))] = 1'b1;
      u_mem.w_ready_pct = 0;
      fork
        begin
          cycles(1500);
          u_mem.w_ready_pct = 100;
        end
      join_none
      first_new = issue_read(1, line_at(301, WAYS));
      wait_done(first_new);
      cycles(RETIRE_CYCLES);
      waiting.push_back(issue_read(2, line_at(301, 0), 0, 4'h0));
      waiting.push_back(issue_partial(3, line_at(301, 0), 0, strb_t'(32'h0000_ffff), 0, 4'h0));
      waiting.push_back(issue_read(4, line_at(301, 0), 0, 4'h0));
      waiting.push_back(issue_write(5, line_at(302, 0), 0, 4'h0));
      foreach (waiting[i]) wait_done(waiting[i]);
      cycles(RETIRE_CYCLES);
      rm.write_error_line.delete();
      expected.push_back('{cause: CAUSE_WRITEBACK, id: 0, user: 0, addr: line_at(301, 0)});
      expected.push_back('{cause: CAUSE_WRITE, id: 3, user: 0, addr: line_at(301, 0)});
      expected.push_back('{cause: CAUSE_WRITE, id: 5, user: 0, addr: line_at(302, 0)});
      check_log_set(expected);
      check_log_count(0);
      do_read(6, line_at(301, 0), 0, 4'h0);
    endtask

    // An allocating read whose fill fails has displaced a dirty victim, and
    // a partial write and a read of its line wait behind it.
    static task fill_error_dirty_victim();
      cghn_slc_txn failed;
      cghn_slc_txn waiting[$];
      log_entry_t  expected[$];
      fill_set_dirty(303);
      wait_quiet();
      rm.plan_read_error(line_of(line_at(303, WAYS)));
      u_mem.w_ready_pct = 0;
      fork
        begin
          cycles(1500);
          u_mem.w_ready_pct = 100;
        end
      join_none
      failed = issue_read(1, line_at(303, WAYS));
      waiting.push_back(issue_partial(2, line_at(303, WAYS), 1, strb_t'(32'hff00_ff00), 0, 4'h0));
      waiting.push_back(issue_read(3, line_at(303, WAYS)));
      wait_done(failed);
      waiting.push_back(issue_read(4, line_at(303, 0), 0, 4'h0));
      foreach (waiting[i]) wait_done(waiting[i]);
      cycles(RETIRE_CYCLES);
      expected.push_back('{cause: CAUSE_READ, id: 1, user: 0, addr: line_at(303, WAYS)});
      check_log_set(expected);
      check_log_count(0);
      do_read(5, line_at(303, WAYS));
      do_read(5, line_at(303, 0), 0, 4'h0);
    endtask

    // A line is written back, allocated again by a full-line write and
    // evicted again while memory holds the B of the first write-back, so
    // the second write-back must wait for that B. Partition 1 may allocate
    // only into the way that the write takes.
    static task two_write_backs();
      cghn_slc_txn first_new;
      cghn_slc_txn again;
      cghn_slc_txn second_new;
      cghn_slc_txn reread;
      longint      hold_end;
      fill_set_dirty(305);
      wait_quiet();
      set_part(1, 1'b1, 1'b1, 1'b1, 2, -1);
      u_mem.b_valid_pct = 0;
      fork
        begin
          cycles(3000);
          u_mem.b_valid_pct = 100;
          hold_end = cycle;
        end
      join_none
      first_new = issue_read(1, line_at(305, WAYS));
      wait_done(first_new);
      cycles(RETIRE_CYCLES);
      again = issue_write(2, line_at(305, 0));
      wait_done(again);
      cycles(RETIRE_CYCLES);
      second_new = issue_read(3, line_at(305, WAYS + 1), 1);
      wait_done(second_new);
      cycles(RETIRE_CYCLES);
      reread = issue_read(4, line_at(305, 0), 0, 4'h0);
      wait_done(reread);
      cycles(RETIRE_CYCLES);
      $display("two write-backs: second eviction accepted in cycle %0d, memory B held until cycle %0d",
               second_new.accept_cycle, hold_end);
    endtask

    // ==========================================================================
    // Every write-back slot full
    // ==========================================================================

    localparam int WB_SETS = WB_DEPTH + 4;

    // Memory takes no AW, so the dirty victims of WB_DEPTH + 4 allocating
    // misses fill every write-back slot. The misses past the slots, hits and
    // reads of the victim lines wait, and all of them end once AW opens.
    static task test_probe_wb_slots_full();
      cghn_slc_txn misses[WB_SETS];
      cghn_slc_txn others[$];
      bit          probed[WB_SETS];
      start_block();
      enable_parts(1);
      rm.exact = 1'b1;
      for (int s = 0; s < WB_SETS; s++) fill_set_dirty(400 + s);
      do_write(1, line_at(420, 0));
      do_read(1, line_at(421, 0));
      wait_quiet();

      u_mem.aw_ready_pct = 0;
      for (int s = 0; s < WB_SETS; s++) misses[s] = issue_read(1 + s % 4, line_at(400 + s, WAYS));
      others.push_back(issue_read(6, line_at(421, 0)));
      others.push_back(issue_write(7, line_at(420, 0)));
      others.push_back(issue_read(6, line_at(420, 0)));
      cycles(1500);

      // A victim line read once its miss has decided, so the read sees it gone
      for (int s = 0; s < WB_SETS; s++) begin
        probed[s] = misses[s].done;
        if (probed[s]) others.push_back(issue_read(8, line_at(400 + s, 0), 0, 4'h0));
      end
      cycles(1500);

      u_mem.aw_ready_pct = 100;
      foreach (misses[s]) wait_done(misses[s]);
      foreach (others[i]) wait_done(others[i]);
      cycles(RETIRE_CYCLES);
      for (int s = 0; s < WB_SETS; s++) do_read(9, line_at(400 + s, 0), 0, 4'h0);
      $display("write-back slots: %0d of %0d misses ended with AW held", count_probed(probed),
               WB_SETS);
      check_part(0);
      flush_check();
      pass();
    endtask

    static function int count_probed(bit probed[WB_SETS]);
      int count;
      count = 0;
      foreach (probed[s]) count += probed[s];
      return count;
    endfunction

    // ==========================================================================
    // Tracker full on one line
    // ==========================================================================

    // TRK_DEPTH + 8 requests of one line from four IDs are offered at once.
    // The first half find the line absent and do not allocate, so each goes
    // to memory behind the one before, then an allocating read takes the
    // line and the rest hit it. A refused read and a refused write of the
    // line on other IDs are offered three quarters of the way in.
    static function cghn_slc_txn chain_request(addr_t line, int id, logic [3:0] cache);
      cghn_slc_txn t;
      addr_t       addr;
      addr = line;
      case ($urandom_range(5))
        0: return make_read(id, addr, 0, cache);
        1: begin
          addr[5] = 1'($urandom);
          return make_read(id, addr, 0, cache, 0, INCR);
        end
        2: begin
          addr[5] = 1'($urandom);
          return make_read(id, addr, 0, cache, 1, WRAP);
        end
        3: begin
          addr[5] = 1'($urandom);
          t = make_write(id, addr, 0, cache, 0, INCR);
          t.beat_strb[0] = random_strobes();
          return t;
        end
        4: return make_write(id, addr, 0, cache);
        default: begin
          t = make_write(id, addr, 0, cache, 1, INCR);
          t.beat_strb[0] = random_strobes();
          t.beat_strb[1] = random_strobes();
          return t;
        end
      endcase
    endfunction

    // A refused request ends before the last request of its line that was
    // accepted ahead of it
    static function void check_refusal_ahead(cghn_slc_txn refused, cghn_slc_txn chain[$]);
      longint last_done;
      last_done = -1;
      foreach (chain[i]) begin
        if (chain[i].seq < refused.seq && chain[i].done_cycle > last_done) begin
          last_done = chain[i].done_cycle;
        end
      end
      if (refused.done_cycle > last_done) begin
        fail($sformatf("%s accepted in cycle %0d ended in cycle %0d, after every request of its line accepted ahead of it (last %0d)",
                       refused.name(), refused.accept_cycle, refused.done_cycle, last_done));
      end
    endfunction

    static task test_probe_line_chain();
      cghn_slc_txn chain[$];
      cghn_slc_txn bad_read;
      cghn_slc_txn bad_write;
      log_entry_t  expected[$];
      addr_t       line;
      int          count;
      start_block();
      enable_parts(1);
      rm.exact = 1'b1;
      u_mem.latency_min   = 10;
      u_mem.latency_max   = 30;
      u_mem.b_latency_min = 10;
      u_mem.b_latency_max = 30;
      u_master.r_ready_pct = 70;
      u_master.b_ready_pct = 70;
      line  = line_at(500, 0);
      count = TRK_DEPTH + 8;
      watch_live();
      for (int i = 0; i < count; i++) begin
        cghn_slc_txn t;
        if (i < count / 2) t = chain_request(line, i % 4, 4'h0);
        else if (i == count / 2) t = make_read(i % 4, line, 0, 4'hf);
        else t = chain_request(line, i % 4, 4'($urandom));
        chain.push_back(issue(t));

        // Refused requests of the line on IDs of their own
        if (i == 3 * count / 4) begin
          bad_read  = issue(make_read(9, line, 0, 4'hf, 1, INCR, 4));
          bad_write = issue(make_write(10, line | 40'h20, 0, 4'hf, 1, INCR));
        end
      end
      foreach (chain[i]) wait_done(chain[i], 60000);
      wait_done(bad_read);
      wait_done(bad_write);
      check_live_peak("one-line chain");
      cycles(RETIRE_CYCLES);

      // Neither refusal waits for the chain of its line
      check_refusal_ahead(bad_read, chain);
      check_refusal_ahead(bad_write, chain);
      expected.push_back('{cause: CAUSE_FORM, id: 9, user: 0, addr: line});
      expected.push_back('{cause: CAUSE_FORM, id: 10, user: 0, addr: line | 40'h20});
      check_log_set(expected);
      check_log_count(0);
      u_master.r_ready_pct = 100;
      u_master.b_ready_pct = 100;
      do_read(5, line);
      $display("line chain: %0d requests, at most %0d live", count, live_peak);
      check_part(0);
      flush_check();
      pass();
    endtask

    // ==========================================================================
    // Refused forms behind slow misses of their ID
    // ==========================================================================

    // Each refused request sits between a slow memory access and a hit of
    // the same ID, so a refusal answered at once would overtake the miss.
    static task test_probe_refused_order();
      form_t      forms[$];
      log_entry_t expected[$];
      addr_t      held_read;
      addr_t      held_write;
      start_block();
      enable_parts(1);
      rm.exact = 1'b1;
      held_read  = line_at(620, 0);
      held_write = line_at(621, 0);
      do_read(1, held_read);
      do_write(1, held_write);
      u_mem.latency_min   = 150;
      u_mem.latency_max   = 200;
      u_mem.b_latency_min = 150;
      u_mem.b_latency_max = 200;

      forms.push_back('{offset: 0, other_slice: 1, len: 1, size: 5, burst: INCR});
      forms.push_back('{offset: 0, other_slice: 0, len: 1, size: 4, burst: INCR});
      forms.push_back('{offset: 0, other_slice: 0, len: 3, size: 5, burst: INCR});
      forms.push_back('{offset: 'h20, other_slice: 0, len: 1, size: 5, burst: INCR});
      forms.push_back('{offset: 0, other_slice: 0, len: 0, size: 5, burst: WRAP});

      foreach (forms[f]) begin
        addr_t       addr;
        int          user;
        cghn_slc_txn read_miss;
        cghn_slc_txn bad_read;
        cghn_slc_txn read_hit;
        cghn_slc_txn write_miss;
        cghn_slc_txn bad_write;
        cghn_slc_txn write_hit;
        addr = line_at(600 + f, 0) | forms[f].offset;
        if (forms[f].other_slice) addr[IL_LSB+:IL_W] = strap + 1;
        user = $urandom_range(31);

        read_miss  = issue_read(7, line_at(600 + f, 0), 0, 4'h0);
        bad_read   = issue(make_read(7, addr, user, 4'hf, forms[f].len, forms[f].burst,
                                     forms[f].size));
        read_hit   = issue_read(7, held_read);
        write_miss = issue_partial(8, line_at(600 + f, 1), 0, strb_t'(32'h3c3c_3c3c), 0, 4'h0);
        bad_write  = issue(make_write(8, addr, user, 4'hf, forms[f].len, forms[f].burst,
                                      forms[f].size));
        write_hit  = issue_write(8, held_write, 0, 4'hf, 0, INCR);
        wait_all();
        cycles(RETIRE_CYCLES);

        if (bad_read.refuse == AXI_OKAY) fail($sformatf("form %0d is not a refused form", f));
        if (!(read_miss.done_cycle < bad_read.first_cycle &&
              bad_read.done_cycle < read_hit.first_cycle)) begin
          fail($sformatf("form %0d: R of ID 7 out of order, miss ends %0d, refusal %0d to %0d, hit starts %0d",
                         f, read_miss.done_cycle, bad_read.first_cycle, bad_read.done_cycle,
                         read_hit.first_cycle));
        end
        if (!(write_miss.done_cycle < bad_write.done_cycle &&
              bad_write.done_cycle < write_hit.done_cycle)) begin
          fail($sformatf("form %0d: B of ID 8 out of order, miss %0d, refusal %0d, hit %0d", f,
                         write_miss.done_cycle, bad_write.done_cycle, write_hit.done_cycle));
        end
        expected.delete();
        expected.push_back('{cause: bad_read.refuse == AXI_DECERR ? CAUSE_ADDRESS : CAUSE_FORM,
                             id: 7, user: user, addr: addr});
        expected.push_back('{cause: bad_write.refuse == AXI_DECERR ? CAUSE_ADDRESS : CAUSE_FORM,
                             id: 8, user: user, addr: addr});
        check_log_set(expected);
      end
      check_log_count(0);
      check_part(0);
      flush_check();
      pass();
    endtask

    // ==========================================================================
    // Upstream R and B held back
    // ==========================================================================

    // R and B stay low for 5,000 cycles under more requests than the tracker
    // holds, which then must stop at TRK_DEPTH plus the two input registers
    // and all end once the ready comes back. Then B alone is held, and reads
    // accepted behind the held writes must still return.
    static task test_probe_rb_stall();
      cghn_slc_txn reads[$];
      cghn_slc_txn writes[$];
      int          held;
      start_block();
      enable_parts(PARTITIONS);
      make_pool(2, WAYS + 2, 8);
      traffic_ids    = 8;
      write_pct      = 50;
      full_pct       = 50;
      refuse_pct     = 10;
      other_user_pct = 10;

      u_master.r_ready_pct = 0;
      u_master.b_ready_pct = 0;
      watch_live();
      for (int i = 0; i < TRK_DEPTH + 40; i++) void'(issue(random_request()));
      cycles(5000);
      held = rm.live_count();
      $display("R and B held: %0d requests accepted, tracker %0d", held, TRK_DEPTH);
      if (held < TRK_DEPTH) begin
        fail($sformatf("only %0d requests accepted with %0d offered and no response taken", held,
                       TRK_DEPTH + 40));
      end
      u_master.r_ready_pct = 100;
      u_master.b_ready_pct = 100;
      wait_all(60000);
      check_live_peak("R and B held");
      cycles(RETIRE_CYCLES);

      // B alone held: R is independent of B
      u_master.b_ready_pct = 0;
      for (int i = 0; i < 6; i++) writes.push_back(issue(random_write(i, pool[i])));
      for (int i = 0; i < 6; i++) begin
        reads.push_back(issue_read(8 + i, pool[pool.size() - 1 - i], 0, 4'($urandom)));
      end
      foreach (reads[i]) wait_done(reads[i], 5000);
      foreach (writes[i]) begin
        if (writes[i].done) fail($sformatf("%s answered with BREADY low", writes[i].name()));
      end
      u_master.b_ready_pct = 100;
      wait_all(20000);
      cycles(RETIRE_CYCLES);
      flush_check();
      pass();
    endtask

    static function cghn_slc_txn random_write(int id, addr_t line);
      cghn_slc_txn t;
      t = make_write(id, line, 0, 4'($urandom));
      if ($urandom_range(1) == 0) t.beat_strb[1] = random_strobes();
      return t;
    endfunction

  endclass
