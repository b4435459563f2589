// ============================================================================
// cghn_slc_tests.svh : directed tests of the slice
// ============================================================================

  class slc_directed extends slc_steps;

    localparam int INCR = 1;
    localparam int WRAP = 2;

    // Line of this slice at a set, with a tag apart from the zero tag
    static function addr_t line_at(int set, int tag);
      return slice_addr(set % SETS, 'h100 + tag);
    endfunction

    static task reg_write_refused(logic [11:0] addr, logic [31:0] data, string what);
      logic slverr;
      u_apb.write(addr, data, slverr);
      if (slverr !== 1'b1) fail($sformatf("%s: APB write of %h to %h was not refused", what, data,
                                          addr));
    endtask

    // ==========================================================================
    // First tests
    // ==========================================================================

    static task test_smoke_read_miss();
      start_block();
      rm.exact = 1'b1;
      do_read(1, line_at(5, 0));
      do_read(2, line_at(6, 0), 0, 4'hf, 0, INCR);
      check_part(0);
      pass();
    endtask

    static task test_smoke_read_hit();
      start_block();
      enable_parts(1);
      rm.exact = 1'b1;
      do_read(1, line_at(5, 0));
      do_read(2, line_at(5, 0));
      check_part(0);
      pass();
    endtask

    static task test_smoke_write_read();
      start_block();
      enable_parts(1);
      rm.exact = 1'b1;
      do_write(1, line_at(5, 0));
      do_read(1, line_at(5, 0));
      do_partial(2, line_at(9, 1), 1, random_strobes());
      do_read(2, line_at(9, 1));
      check_part(0);
      flush_check();
      pass();
    endtask

    // ==========================================================================
    // Request table
    // ==========================================================================

    static task test_table_read_hit();
      addr_t line;
      start_block();
      enable_parts(2);
      rm.exact = 1'b1;
      line = line_at(12, 0);
      do_read(1, line);

      // Every accepted form, other partitions and no allocate hint
      do_read(2, line, 0, 4'hf, 0, INCR);
      do_read(2, line | 40'h2c, 0, 4'hf, 0, INCR);
      do_read(3, line, 0, 4'hf, 1, INCR);
      do_read(3, line, 0, 4'hf, 1, WRAP);
      do_read(4, line | 40'h20, 0, 4'hf, 1, WRAP);
      do_read(5, line, 1, 4'h0, 1, INCR);
      do_read(5, line, PARTITIONS - 1, 4'h0, 1, INCR);
      check_part(0);
      check_part(1);
      pass();
    endtask

    static task test_table_write_full_hit();
      addr_t line;
      start_block();
      enable_parts(1);
      rm.exact = 1'b1;
      line = line_at(13, 0);
      do_read(1, line);
      do_write(2, line, 0, 4'h0, 1, INCR);
      do_read(1, line);
      do_write(3, line | 40'h20, 0, 4'h0, 1, WRAP);
      do_read(1, line, 0, 4'hf, 1, WRAP);
      check_part(0);
      flush_check();
      pass();
    endtask

    static task test_table_write_part_hit();
      addr_t       line;
      cghn_slc_txn t;
      start_block();
      enable_parts(1);
      rm.exact = 1'b1;
      line = line_at(14, 0);
      do_read(1, line);
      do_partial(2, line, 0, random_strobes());
      do_partial(2, line, 1, strb_t'(32'h0000_ff0f));
      do_read(1, line);

      // Two beats, one with holes
      t = make_write(3, line, 0, 4'hf, 1, INCR);
      t.beat_strb[1] = strb_t'(32'hfff0_ffff);
      void'(issue(t));
      wait_done(t);
      cycles(RETIRE_CYCLES);
      t = make_write(3, line | 40'h20, 0, 4'hf, 1, WRAP);
      t.beat_strb[0] = '0;
      void'(issue(t));
      wait_done(t);
      cycles(RETIRE_CYCLES);
      do_read(1, line);
      check_part(0);
      flush_check();
      pass();
    endtask

    static task test_table_write_part_miss();
      cghn_slc_txn t;
      start_block();
      enable_parts(1);
      rm.exact = 1'b1;
      do_partial(2, line_at(15, 0), 1, random_strobes());
      do_read(1, line_at(15, 0));
      do_read(1, line_at(15, 0));
      t = make_write(3, line_at(16, 0), 0, 4'hf, 1, INCR);
      t.beat_strb[0] = strb_t'(32'h7fff_ffff);
      void'(issue(t));
      wait_done(t);
      cycles(RETIRE_CYCLES);
      do_partial(4, line_at(17, 0), 0, '0);
      do_read(1, line_at(16, 0), 0, 4'h0);
      do_read(1, line_at(17, 0), 0, 4'h0);
      check_part(0);
      flush_check();
      pass();
    endtask

    static task test_table_read_miss_alloc();
      start_block();
      enable_parts(2);
      rm.exact = 1'b1;
      do_read(1, line_at(20, 0));
      do_read(1, line_at(20, 0));
      do_read(2, line_at(21, 0), 0, 4'h4, 0, INCR);
      do_read(2, line_at(21, 0), 0, 4'h4, 1, INCR);

      // A partition that may use one way only
      set_part(1, 1'b1, 1'b1, 1'b0, 64'h4);
      for (int tag = 0; tag < 3; tag++) begin
        do_read(3, line_at(22, tag), 1);
        do_read(3, line_at(22, tag), 1);
      end
      do_read(3, line_at(22, 0), 1);
      check_part(0);
      check_part(1);
      pass();
    endtask

    // Each way of not allocating, on reads or on full-line writes, for a
    // first request and a second one to the same line
    static task no_alloc_cases(bit write);
      int line_index;
      line_index = 0;
      for (int kind = 0; kind < 7; kind++) begin
        int          user;
        logic [3:0]  cache;
        addr_t       line;
        cghn_slc_txn t;
        user  = 1;
        cache = 4'hf;
        set_ctrl(kind != 0);
        case (kind)
          1: set_part(1, 1'b0, 1'b1, 1'b1);
          2: set_part(1, 1'b1, write, !write);
          3: begin
            set_part(1, 1'b1, 1'b1, 1'b1);
            cache = write ? 4'h7 : 4'hb;
          end
          4: user = PARTITIONS < 32 ? PARTITIONS : 1;
          5: set_part(1, 1'b1, 1'b1, 1'b1, 0);
          6: set_part(1, 1'b1, 1'b1, 1'b1, -1, 0);
          default: set_part(1, 1'b1, 1'b1, 1'b1);
        endcase
        for (int repeat_index = 0; repeat_index < 2; repeat_index++) begin
          line = line_at(30 + kind, repeat_index);
          if (write) begin
            t = issue_write(2, line, user, cache);
            wait_done(t);
            cycles(RETIRE_CYCLES);
            do_read(3, line, user, 4'h0);
          end else begin
            do_read(3, line, user, cache);
            do_read(3, line, user, cache, 0, INCR);
          end
        end
      end
      set_ctrl(1'b1);
      check_part(1);
    endtask

    static task test_table_read_miss_noalloc();
      start_block();
      rm.exact = 1'b1;
      no_alloc_cases(1'b0);
      pass();
    endtask

    static task test_table_write_full_miss_alloc();
      start_block();
      enable_parts(2);
      rm.exact = 1'b1;
      do_write(1, line_at(40, 0));
      do_read(2, line_at(40, 0));
      do_write(1, line_at(41, 0) | 40'h20, 1, 4'h8, 1, WRAP);
      do_read(2, line_at(41, 0), 1, 4'h0);
      check_part(0);
      check_part(1);
      flush_check();
      pass();
    endtask

    static task test_table_write_full_miss_noalloc();
      start_block();
      rm.exact = 1'b1;
      no_alloc_cases(1'b1);
      flush_check();
      pass();
    endtask

    // Fill one set with dirty lines, then allocate past it
    static task fill_set_dirty(int set, int first_tag = 0);
      for (int way = 0; way < WAYS; way++) do_write(1, line_at(set, first_tag + way));
    endtask

    static task test_table_victim_wb();
      start_block();
      enable_parts(1);
      rm.exact = 1'b1;
      fill_set_dirty(50);
      do_read(2, line_at(50, WAYS));
      do_write(2, line_at(50, WAYS + 1));
      do_read(2, line_at(50, 0));
      do_read(2, line_at(50, WAYS));

      // Clean victims are dropped without a write
      for (int tag = 0; tag < WAYS + 2; tag++) do_read(3, line_at(51, tag));
      wait_quiet();
      check_write_backs();
      check_part(0);
      flush_check();
      pass();
    endtask

    // ==========================================================================
    // Requests that meet on one line
    // ==========================================================================

    static task slow_memory();
      u_mem.latency_min   = 30;
      u_mem.latency_max   = 60;
      u_mem.b_latency_min = 30;
      u_mem.b_latency_max = 60;
    endtask

    // Two requests of one line, the second offered once the first is accepted
    static task pair(cghn_slc_txn first, cghn_slc_txn second);
      void'(issue(first));
      wait_accepted(first);
      void'(issue(second));
      wait_done(first);
      wait_done(second);
      cycles(RETIRE_CYCLES);
      if (second.seq < first.seq) fail($sformatf("%s accepted ahead of %s", second.name(),
                                                 first.name()));
    endtask

    static task test_same_line_write_read();
      start_block();
      enable_parts(1);
      rm.exact = 1'b1;
      slow_memory();
      do_read(1, line_at(60, 0));
      pair(make_write(1, line_at(60, 0)), make_read(2, line_at(60, 0)));
      pair(make_write(1, line_at(61, 0), 0, 4'h0), make_read(2, line_at(61, 0)));
      pair(make_write(1, line_at(62, 0) | 40'h20, 0, 4'hf, 0, INCR), make_read(2, line_at(62, 0)));
      pair(make_write(1, line_at(60, 0), 0, 4'h0, 0, INCR), make_read(2, line_at(60, 0), 0, 4'h0,
                                                                       0, INCR));
      pair(make_write(3, line_at(63, 0)), make_read(3, line_at(63, 0)));
      flush_check();
      pass();
    endtask

    static task test_same_line_read_write();
      start_block();
      enable_parts(1);
      rm.exact = 1'b1;
      slow_memory();
      pair(make_read(1, line_at(64, 0)), make_write(2, line_at(64, 0)));
      pair(make_read(1, line_at(65, 0), 0, 4'h0), make_write(2, line_at(65, 0), 0, 4'h0));
      pair(make_read(1, line_at(66, 0), 0, 4'h0), make_write(2, line_at(66, 0), 0, 4'hf, 0, INCR));
      pair(make_read(1, line_at(64, 0)), make_write(2, line_at(64, 0) | 40'h20, 0, 4'h0, 0, INCR));
      do_read(3, line_at(64, 0));
      do_read(3, line_at(65, 0));
      do_read(3, line_at(66, 0));
      flush_check();
      pass();
    endtask

    static task test_same_line_write_write();
      cghn_slc_txn first;
      cghn_slc_txn second;
      start_block();
      enable_parts(1);
      rm.exact = 1'b1;
      slow_memory();

      // Partial writes of a line not held, then of a line held
      for (int held = 0; held < 2; held++) begin
        addr_t line;
        line = line_at(67 + held, 0);
        if (held != 0) do_read(1, line);
        first  = make_write(1, line, 0, 4'hf, 1, INCR);
        second = make_write(2, line, 0, 4'hf, 1, INCR);
        first.beat_strb[0]  = strb_t'(32'h00ff_ff00);
        first.beat_strb[1]  = strb_t'(32'hf0f0_f0f0);
        second.beat_strb[0] = strb_t'(32'h0ff0_0ff0);
        second.beat_strb[1] = strb_t'(32'h0000_ffff);
        pair(first, second);
        do_read(3, line);
      end

      // Full-line writes, allocating and not
      pair(make_write(1, line_at(69, 0)), make_write(2, line_at(69, 0)));
      pair(make_write(1, line_at(70, 0), 0, 4'h0), make_write(2, line_at(70, 0), 0, 4'h0));
      do_read(3, line_at(69, 0));
      do_read(3, line_at(70, 0));
      flush_check();
      pass();
    endtask

    // A dirty victim's write-back still waits for its B when its line misses
    // again, by a read and by a partial write.
    static task test_same_line_wb_miss();
      cghn_slc_txn read_new;
      cghn_slc_txn read_old;
      cghn_slc_txn write_old;
      int          writes;
      start_block();
      enable_parts(1);
      rm.exact = 1'b1;
      fill_set_dirty(72);
      wait_quiet();
      u_mem.b_latency_min = 200;
      u_mem.b_latency_max = 250;
      writes = u_mem.write_count;
      read_new = issue_read(1, line_at(72, WAYS));
      while (u_mem.write_count == writes) @(posedge clk);
      read_old = issue_read(2, line_at(72, 0));
      writes = u_mem.write_count;
      while (u_mem.write_count == writes) @(posedge clk);
      write_old = issue_partial(3, line_at(72, 1), 0, strb_t'(32'h0f0f_0f0f), 0, 4'h0);
      wait_done(read_new);
      wait_done(read_old);
      wait_done(write_old);
      cycles(RETIRE_CYCLES);
      do_read(4, line_at(72, 1), 0, 4'h0);
      flush_check();
      pass();
    endtask

    // The first-choice victim is held by a read whose R waits
    static task test_same_line_victim_live();
      cghn_slc_txn held;
      cghn_slc_txn miss;
      int          writes;
      start_block();
      enable_parts(1);
      rm.exact = 1'b1;
      fill_set_dirty(74);
      for (int way = 0; way < WAYS; way++) do_read(2, line_at(74, way));
      wait_quiet();
      u_master.r_ready_pct = 0;
      held = issue_read(3, line_at(74, 0));
      wait_accepted(held);
      cycles(60);
      rm.locked_line[line_of(line_at(74, 0))] = 1'b1;
      writes = u_mem.write_count;
      miss = issue_read(4, line_at(74, WAYS));
      wait_accepted(miss);
      for (int wait_cycles = 0; wait_cycles < 2000 && u_mem.write_count == writes; wait_cycles++) begin
        @(posedge clk);
      end
      cycles(20);
      rm.locked_line.delete();
      u_master.r_ready_pct = 100;
      wait_done(held);
      wait_done(miss);
      cycles(RETIRE_CYCLES);
      do_read(5, line_at(74, 0));
      do_read(5, line_at(74, 1));
      flush_check();
      pass();
    endtask

    // A CLEAN walk writes back dirty lines of sets where allocating reads pick
    // their victims, so that walk write-backs and victim choices meet.
    static task test_walk_meets_alloc();
      int sets;
      start_block();
      enable_parts(1);
      sets = SETS / 16 < 16 ? SETS / 16 : 16;
      for (int k = 0; k < sets; k++) begin
        for (int way = 0; way < WAYS; way++) void'(issue_write(1, line_at(16 * k + 3, way)));
      end
      wait_quiet();
      reg_write(REG_MAINT_CMD, 32'(MAINT_CLEAN));
      rm.wb_any_prefix = 1'b1;
      fork
        for (int i = 0; i < 40 * sets; i++) begin
          void'(issue_read($urandom_range(3), line_at(16 * (i % sets) + 3, WAYS + i / sets)));
          @(posedge clk);
        end
        maint_wait(MAINT_CLEAN);
      join
      wait_all();
      flush_check();
      pass();
    endtask

    // Reads hit dirty lines just behind a CLEAN walk, so that some hits come
    // while the walk write-back of their line still holds its way.
    static task test_walk_clean_hit();
      int sets;
      start_block();
      enable_parts(1);
      sets = SETS < 128 ? SETS : 128;
      rm.wb_any_prefix = 1'b1;
      for (int offset = 0; offset < 16; offset += 3) begin
        for (int set = 0; set < sets; set++) void'(issue_write(1, line_at(set, 0)));
        wait_quiet();
        reg_write(REG_MAINT_CMD, 32'(MAINT_CLEAN));
        fork
          for (int i = 0; i < sets + offset; i++) begin
            if (i >= offset) void'(issue_read(i % 8, line_at(i - offset, 0)));
            @(posedge clk);
          end
          maint_wait(MAINT_CLEAN);
        join
        wait_all();
      end
      flush_check();
      pass();
    endtask

    // A write hits the first-choice victim of a set while a read miss of the
    // same set decides a few cycles later, over a range of distances.
    static task test_victim_meets_hit();
      start_block();
      enable_parts(1);
      for (int kind = 0; kind < 2; kind++) begin
        for (int distance = 0; distance < 10; distance++) begin
          int          set;
          cghn_slc_txn hit;
          cghn_slc_txn miss;
          set = 300 + kind * 16 + distance;
          for (int way = 0; way < WAYS; way++) do_read(1, line_at(set, way));
          if (kind == 0) hit = issue_partial(2, line_at(set, 0), 1, strb_t'(32'h00ff_ff00));
          else hit = issue_write(2, line_at(set, 0));
          cycles(distance);
          miss = issue_read(3, line_at(set, WAYS));
          wait_done(hit);
          wait_done(miss);
          cycles(RETIRE_CYCLES);
          do_read(4, line_at(set, WAYS));
          do_read(4, line_at(set, 0));
        end
      end
      flush_check();
      pass();
    endtask

    // ==========================================================================
    // Errors
    // ==========================================================================

    static task test_failed_fill_waiting();
      cghn_slc_txn first;
      cghn_slc_txn second;
      start_block();
      enable_parts(1);
      reg_write(REG_IRQ_ENABLE, 32'h2);
      rm.exact = 1'b1;
      slow_memory();

      // A read waits behind the failed fill
      rm.plan_read_error(line_of(line_at(80, 0)));
      first  = issue_read(1, line_at(80, 0));
      second = issue_read(2, line_at(80, 0));
      wait_done(first);
      wait_done(second);
      cycles(RETIRE_CYCLES);
      do_read(3, line_at(80, 0));
      check_part(0);
      if (slc_soc_irq !== 1'b1) fail("interrupt low with a logged error enabled");
      check_log(CAUSE_READ, 1, 0, line_at(80, 0));

      // A full-line write waits behind the failed fill
      rm.plan_read_error(line_of(line_at(81, 0)));
      first  = issue_read(4, line_at(81, 0));
      second = issue_write(5, line_at(81, 0));
      wait_done(first);
      wait_done(second);
      cycles(RETIRE_CYCLES);
      do_read(6, line_at(81, 0));
      check_log(CAUSE_READ, 4, 0, line_at(81, 0));

      // A read and a full-line write both wait behind one failed fill
      begin
        cghn_slc_txn third;
        rm.plan_read_error(line_of(line_at(84, 0)));
        first  = issue_read(10, line_at(84, 0));
        second = issue_read(11, line_at(84, 0));
        third  = issue_write(12, line_at(84, 0));
        wait_done(first);
        wait_done(second);
        wait_done(third);
        cycles(RETIRE_CYCLES);
        do_read(13, line_at(84, 0));
        check_log(CAUSE_READ, 10, 0, line_at(84, 0));
      end

      // A failed read that does not allocate, and a failed partial write
      rm.plan_read_error(line_of(line_at(82, 0)));
      do_read(7, line_at(82, 0), 0, 4'h0);
      rm.write_error_line[line_of(line_at(83, 0))] = 1'b1;
      do_partial(8, line_at(83, 0), 1, strb_t'(32'hff));
      rm.write_error_line.delete();
      do_read(9, line_at(83, 0), 0, 4'h0);
      check_log(CAUSE_READ, 7, 0, line_at(82, 0));
      check_log(CAUSE_WRITE, 8, 0, line_at(83, 0));
      check_log_count(0);
      check_part(0);
      flush_check();
      pass();
    endtask

    // ==========================================================================
    // Refused forms
    // ==========================================================================

    typedef struct {
      addr_t offset;
      bit    other_slice;
      int    len;
      int    size;
      int    burst;
    } form_t;

    static task test_refused_forms();
      form_t       forms[$];
      addr_t       line;
      cghn_slc_txn t;
      start_block();
      enable_parts(1);
      rm.exact = 1'b1;
      line = line_at(90, 0);
      do_read(1, line);
      do_write(1, line);

      forms.push_back('{offset: 0, other_slice: 1, len: 1, size: 5, burst: INCR});
      forms.push_back('{offset: 0, other_slice: 1, len: 3, size: 4, burst: 0});
      forms.push_back('{offset: 0, other_slice: 0, len: 1, size: 4, burst: INCR});
      forms.push_back('{offset: 0, other_slice: 0, len: 0, size: 6, burst: INCR});
      forms.push_back('{offset: 0, other_slice: 0, len: 2, size: 5, burst: INCR});
      forms.push_back('{offset: 0, other_slice: 0, len: 255, size: 5, burst: INCR});
      forms.push_back('{offset: 'h20, other_slice: 0, len: 1, size: 5, burst: INCR});
      forms.push_back('{offset: 'h10, other_slice: 0, len: 1, size: 5, burst: WRAP});
      forms.push_back('{offset: 'h24, other_slice: 0, len: 1, size: 5, burst: WRAP});
      forms.push_back('{offset: 0, other_slice: 0, len: 0, size: 5, burst: WRAP});
      forms.push_back('{offset: 0, other_slice: 0, len: 0, size: 5, burst: 0});
      forms.push_back('{offset: 0, other_slice: 0, len: 1, size: 5, burst: 3});
      forms.push_back('{offset: 0, other_slice: 0, len: 15, size: 5, burst: WRAP});

      foreach (forms[f]) begin
        addr_t       addr;
        int          user;
        cghn_slc_txn bad_read;
        cghn_slc_txn bad_write;
        addr = line | forms[f].offset;
        if (forms[f].other_slice) addr[IL_LSB+:IL_W] = strap + 1;
        user = $urandom_range(31);

        // Legal requests of the same IDs around each refused one
        void'(issue_read(7, line));
        bad_read = issue(make_read(7, addr, user, 4'hf, forms[f].len, forms[f].burst,
                                   forms[f].size));
        void'(issue_read(7, line));
        void'(issue_write(8, line, 0, 4'hf, 0, INCR));
        bad_write = issue(make_write(8, addr, user, 4'hf, forms[f].len, forms[f].burst,
                                     forms[f].size));
        void'(issue_write(8, line | 40'h20, 0, 4'hf, 0, INCR));
        wait_all();
        if (bad_read.refuse == AXI_OKAY) fail($sformatf("form %0d is not a refused form", f));
        check_log(bad_read.refuse == AXI_DECERR ? CAUSE_ADDRESS : CAUSE_FORM, 7, user, addr);
        check_log(bad_write.refuse == AXI_DECERR ? CAUSE_ADDRESS : CAUSE_FORM, 8, user, addr);
      end
      check_log_count(0);
      do_read(1, line);
      check_part(0);
      flush_check();
      pass();
    endtask

    // ==========================================================================
    // Order and reset
    // ==========================================================================

    static task same_cycle(cghn_slc_txn read, cghn_slc_txn write);
      void'(issue(read));
      void'(issue(write));
      wait_done(read);
      wait_done(write);
      cycles(RETIRE_CYCLES);
      if (read.accept_cycle != write.accept_cycle) begin
        fail($sformatf("%s accepted in cycle %0d and %s in cycle %0d, not in one cycle", read.name(),
                       read.accept_cycle, write.name(), write.accept_cycle));
      end
    endtask

    static task test_ar_aw_same_cycle();
      start_block();
      enable_parts(1);
      rm.exact = 1'b1;
      do_read(1, line_at(100, 0));
      same_cycle(make_read(1, line_at(100, 0)), make_write(2, line_at(100, 0)));
      do_read(1, line_at(100, 0));
      same_cycle(make_read(1, line_at(101, 0), 0, 4'h0), make_write(2, line_at(101, 0), 0, 4'h0,
                                                                     0, INCR));
      do_read(1, line_at(101, 0));
      same_cycle(make_read(1, line_at(102, 0)), make_write(2, line_at(102, 0)));
      do_read(1, line_at(102, 0));
      flush_check();
      pass();
    endtask

    // The init walk ends by cycle SETS + 10 after release; the rest covers the
    // testbench's own register stages.
    localparam int INIT_SLACK = 14;

    static task test_first_cycle_access();
      cghn_slc_txn read;
      cghn_slc_txn write;
      longint      release_cycle;
      rm.exact = 1'b1;
      read  = issue_read(1, line_at(110, 0));
      write = issue_write(2, line_at(111, 0));
      reset_release();
      release_cycle = cycle;
      wait_done(read, 4 * SETS + 1000);
      wait_done(write, 4 * SETS + 1000);
      if (read.accept_cycle > release_cycle + SETS + INIT_SLACK ||
          write.accept_cycle > release_cycle + SETS + INIT_SLACK) begin
        fail($sformatf("requests offered from reset accepted in cycles %0d and %0d after release",
                       read.accept_cycle - release_cycle, write.accept_cycle - release_cycle));
      end
      wait_init();
      do_read(3, line_at(111, 0));

      // Again after a reset in the idle slice
      wait_quiet();
      reset_pulse();
      read  = issue_read(4, line_at(111, 0));
      write = issue_partial(5, line_at(110, 0), 1, random_strobes());
      wait_done(read, 4 * SETS + 1000);
      wait_done(write, 4 * SETS + 1000);
      do_read(6, line_at(110, 0));
      pass();
    endtask

    // ==========================================================================
    // Latency
    // ==========================================================================

    static task test_hit_latency();
      cghn_slc_txn t;
      int          latency;
      start_block();
      enable_parts(1);
      do_read(1, line_at(120, 0));
      wait_quiet();
      cycles(20);
      t = issue_read(2, line_at(120, 0));
      wait_done(t);
      latency = int'(t.first_cycle - t.accept_cycle);
      $display("HIT_LATENCY %0d", latency);
      if (latency > HIT_TARGET) fail($sformatf("hit latency %0d cycles, the target is %0d", latency,
                                               HIT_TARGET));
      pass();
    endtask

    static task test_miss_latency();
      cghn_slc_txn t;
      int          latency;
      start_block();
      cycles(20);
      t = issue_read(1, line_at(121, 0));
      wait_done(t);
      latency = int'(u_mem.ar_seen_cycle - t.accept_cycle);
      $display("MISS_LATENCY %0d", latency);
      if (latency > MISS_TARGET) begin
        fail($sformatf("miss latency %0d cycles, the target is %0d", latency, MISS_TARGET));
      end
      pass();
    endtask

    // ==========================================================================
    // Registers
    // ==========================================================================

    static task test_registers();
      logic [31:0] data;
      reset_release();
      reg_read(REG_STATUS, data);
      if (data[0]) fail("STATUS.INIT_DONE set at the start of the init walk");
      reg_write_refused(REG_MAINT_CMD, 32'(MAINT_CLEAN), "command during the init walk");
      wait_init();
      reg_expect(REG_ID, ID_VALUE, "ID");
      reg_expect(REG_PARAM0, {8'd0, 8'(WAYS), 16'(SETS)}, "PARAM0");
      reg_expect(REG_PARAM1, {8'd0, 8'(PARTITIONS), 16'(TRK_DEPTH)}, "PARAM1");
      reg_expect(REG_PARAM2, {8'(LOG_DEPTH), 8'(WALK_DEPTH), 8'(OWT_DEPTH), 8'(WB_DEPTH)}, "PARAM2");
      reg_expect(REG_CTRL, 32'h0, "CTRL after reset");
      reg_write(REG_CTRL, 32'h1);
      reg_expect(REG_CTRL, 32'h1, "CTRL");
      reg_write(REG_CTRL, 32'h0);
      reg_expect(REG_STATUS, 32'h1, "STATUS");
      reg_expect(REG_MAINT_STATUS, 32'h0, "MAINT_STATUS after reset");
      reg_expect(REG_IRQ_STATUS, 32'h0, "IRQ_STATUS after reset");
      reg_expect(REG_IRQ_ENABLE, 32'h0, "IRQ_ENABLE after reset");
      reg_expect(REG_LOG_STATUS, 32'h0, "LOG_STATUS after reset");
      reg_expect(REG_LOG_ADDR_LO, 32'h0, "LOG_ADDR_LO of an empty log");
      reg_expect(REG_LOG_INFO, 32'h0, "LOG_INFO of an empty log");

      for (int p = 0; p < 32; p++) begin
        bit in_range;
        in_range = p < PARTITIONS;
        reg_expect(part_reg(p, PART_CFG), 32'h0, $sformatf("PART_CFG %0d after reset", p));
        reg_expect(part_reg(p, PART_WAYS), in_range ? 32'((longint'(1) << WAYS) - 1) : 32'h0,
                   $sformatf("PART_WAYS %0d after reset", p));
        reg_expect(part_reg(p, PART_LIMIT), in_range ? 32'(LINES) : 32'h0,
                   $sformatf("PART_LIMIT %0d after reset", p));
        reg_expect(part_reg(p, PART_OCC), 32'h0, $sformatf("PART_OCC %0d after reset", p));
        reg_write(part_reg(p, PART_CFG), 32'h7);
        reg_write(part_reg(p, PART_WAYS), 32'h3);
        reg_write(part_reg(p, PART_LIMIT), 32'h5);
        reg_expect(part_reg(p, PART_CFG), in_range ? 32'h7 : 32'h0, $sformatf("PART_CFG %0d", p));
        reg_expect(part_reg(p, PART_WAYS), in_range ? 32'h3 : 32'h0, $sformatf("PART_WAYS %0d", p));
        reg_expect(part_reg(p, PART_LIMIT), in_range ? 32'h5 : 32'h0,
                   $sformatf("PART_LIMIT %0d", p));
        set_part(p, 1'b0, 1'b0, 1'b0);
      end
      reg_expect(12'h028, 32'h0, "unlisted offset 0x028");
      reg_write(12'h028, 32'hffff_ffff);
      reg_expect(12'h028, 32'h0, "unlisted offset 0x028 after a write");
      reg_expect(12'h0f0, 32'h0, "unlisted offset 0x0f0");
      reg_expect(REG_MAINT_CMD, 32'h0, "MAINT_CMD");
      if (PARTITIONS < 32) begin
        reg_write_refused(REG_MAINT_CMD, {11'd0, 5'(PARTITIONS), 7'd0, 1'b1, 8'd1},
                          "walk of a partition out of range");
      end

      // A walk, its interrupt, and a command refused while it runs
      reg_write(REG_IRQ_ENABLE, 32'h1);
      reg_write(REG_MAINT_CMD, 32'(MAINT_INVAL));
      reg_write_refused(REG_MAINT_CMD, 32'(MAINT_CLEAN), "command during a walk");
      reg_read(REG_STATUS, data);
      if (!data[1]) fail("STATUS.WALK_BUSY low during a walk");
      maint_wait(MAINT_INVAL);
      reg_read(REG_IRQ_STATUS, data);
      if (!data[IRQ_WALK_DONE]) fail("IRQ_STATUS.WALK_DONE not set after a walk");
      cycles(2);
      if (slc_soc_irq !== 1'b1) fail("interrupt low with WALK_DONE set and enabled");
      reg_write(REG_IRQ_STATUS, 32'h1);
      reg_expect(REG_IRQ_STATUS, 32'h0, "IRQ_STATUS after clearing");
      cycles(2);
      if (slc_soc_irq !== 1'b0) fail("interrupt high after WALK_DONE was cleared");

      // Counters clear on a write
      enable_parts(1);
      rm.exact = 1'b1;
      do_read(1, line_at(130, 0));
      do_read(1, line_at(130, 0));
      check_part(0);
      reg_write(part_reg(0, PART_HITS), 32'h0);
      reg_write(part_reg(0, PART_MISSES), 32'h0);
      rm.part_hits[0]   = 0;
      rm.part_misses[0] = 0;
      check_part(0);
      pass();
    endtask

  endclass
