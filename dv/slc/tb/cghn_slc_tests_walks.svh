// ============================================================================
// cghn_slc_tests_walks.svh : partition, walk, log and throughput tests
// ============================================================================

  `include "cghn_slc_tests_edge.svh"

  class slc_tests extends slc_corner;

    // ==========================================================================
    // Common steps
    // ==========================================================================

    static task check_parts();
      for (int p = 0; p < PARTITIONS; p++) check_part(p);
    endtask

    static task expect_occ(int part, int lines, string what);
      reg_expect(part_reg(part, PART_OCC), 32'(lines), what);
    endtask

    static task read_occ(int part, output int lines);
      logic [31:0] data;
      reg_read(part_reg(part, PART_OCC), data);
      lines = int'(data);
    endtask

    // Memory holds the model's value of each listed line
    static function void check_memory_of(line_key_t lines[$]);
      foreach (lines[i]) begin
        line_value_t value;
        line_mask_t  known;
        rm.golden(lines[i], -1, value, known);
        if (!equal_on(rm.mem_value(lines[i]), value, known)) begin
          fail($sformatf("memory holds line %h as %h, expected %h", lines[i],
                         rm.mem_value(lines[i]), value));
        end
      end
    endfunction

    static function void expect_mem_read(cghn_slc_txn t, bit read_memory);
      if ((t.mem_reads != 0) != read_memory) begin
        fail($sformatf("%s read memory %0d times, expected %s", t.name(), t.mem_reads,
                       read_memory ? "a read" : "a hit"));
      end
    endfunction

    static task start_walk(int kind, bit part_only = 1'b0, int part = 0);
      reg_write(REG_MAINT_CMD, {11'd0, 5'(part), 7'd0, part_only, 6'd0, 2'(kind)});
    endtask

    // ==========================================================================
    // Partitions
    // ==========================================================================

    // A partition at its limit replaces its own lines and never takes an
    // invalid way of the set.
    static task test_part_limit_invalid();
      int          set;
      cghn_slc_txn t;
      start_block();
      set_ctrl(1'b1);
      set_part(0, 1'b1, 1'b1, 1'b1, -1, 2);
      set_part(1, 1'b1, 1'b1, 1'b1);
      rm.exact = 1'b1;
      set = 40;

      // Two dirty lines of partition 0, the rest of the set invalid
      do_write(1, line_at(set, 0));
      do_write(1, line_at(set, 1));
      expect_occ(0, 2, "partition 0 at its limit");
      for (int tag = 2; tag < WAYS + 3; tag++) begin
        do_read(2, line_at(set, tag));
        expect_occ(0, 2, "partition 0 at its limit after a miss");
      end
      do_write(2, line_at(set, WAYS + 5));
      expect_occ(0, 2, "partition 0 at its limit after a write miss");

      // Another set holds no line of partition 0, so nothing allocates there
      t = issue_read(3, line_at(set + 1, 0));
      wait_done(t);
      cycles(RETIRE_CYCLES);
      t = issue_read(3, line_at(set + 1, 0));
      wait_done(t);
      cycles(RETIRE_CYCLES);
      expect_mem_read(t, 1'b1);

      // Partition 1 still takes the invalid ways
      for (int tag = 0; tag < WAYS - 2; tag++) do_read(4, line_at(set, 'h40 + tag), 1);
      expect_occ(1, WAYS - 2, "partition 1 in the invalid ways");
      do_read(4, line_at(set, 'h60), 0);
      wait_quiet();
      check_write_backs();
      check_parts();
      flush_check();
      pass();
    endtask

    // Mask and limit of partition 0 lowered while partition 1 misses into
    // way 0, then partition 0 misses in the same sets under the new values.
    static task test_part_lower_traffic();
      int          sets[$];
      int          high_way;
      int          limit;
      int          occupancy;
      int          previous;
      int          start_occ;
      cghn_slc_txn probes[$];
      start_block();
      set_ctrl(1'b1);
      set_part(0, 1'b1, 1'b1, 1'b1);
      set_part(1, 1'b1, 1'b1, 1'b1, 1);
      rm.exact = 1'b1;
      for (int k = 0; k < 4; k++) sets.push_back(20 + 7 * k);

      // Partition 0 fills the sets, and line tag w sits in way w
      foreach (sets[k]) for (int way = 0; way < WAYS; way++) do_write(1, line_at(sets[k], way));
      read_occ(0, start_occ);
      check_parts();
      high_way = WAYS / 2;
      limit    = start_occ - WAYS;
      rm.exact = 1'b0;
      fork
        for (int i = 0; i < 400; i++) begin
          int set;
          set = sets[$urandom_range(sets.size() - 1)];
          if (i == 40) set_part(0, 1'b1, 1'b1, 1'b1, (longint'(1) << high_way) - 1, limit);
          if (i > 40) begin
            if ($urandom_range(2) == 0) begin
              void'(issue_write($urandom_range(3), line_at(set, 'h80 + $urandom_range(15)), 0));
            end else begin
              void'(issue_read($urandom_range(3), line_at(set, 'h80 + $urandom_range(15)), 0));
            end
          end
          if ($urandom_range(5) == 0) begin
            void'(issue_read(4 + $urandom_range(1), line_at(set, 'hc0 + $urandom_range(7)), 1));
          end
          cycles($urandom_range(1, 3));
        end
        begin
          cycles(300);
          previous = LINES + 1;
          repeat (40) begin
            read_occ(0, occupancy);
            if (occupancy > previous && previous >= limit) begin
              fail($sformatf("occupancy of partition 0 rose from %0d to %0d at limit %0d",
                             previous, occupancy, limit));
            end
            previous = occupancy;
            cycles(20);
          end
        end
      join
      wait_all();
      cycles(RETIRE_CYCLES);
      read_occ(0, occupancy);
      $display("occupancy of partition 0 from %0d to %0d, limit %0d", start_occ, occupancy, limit);
      if (occupancy > start_occ - 2) fail($sformatf("occupancy of partition 0 fell only to %0d",
                                                    occupancy));

      // The lines of partition 0 in the upper ways are still held
      foreach (sets[k]) begin
        for (int way = high_way; way < WAYS; way++) begin
          probes.push_back(issue_read(6, line_at(sets[k], way), 0, 4'h0));
          wait_done(probes[$]);
          cycles(RETIRE_CYCLES);
        end
      end
      foreach (probes[i]) expect_mem_read(probes[i], 1'b0);
      flush_check();
      pass();
    endtask

    // Partition 0 disabled and flushed while partition 1 hits its lines
    static task test_part_disable_flush();
      line_key_t lines[$];
      int        sets;
      start_block();
      set_ctrl(1'b1);
      set_part(0, 1'b1, 1'b1, 1'b1);
      set_part(1, 1'b0, 1'b0, 1'b0);
      sets = SETS < 64 ? SETS : 64;
      for (int set = 0; set < sets; set++) begin
        for (int way = 0; way < 2; way++) begin
          void'(issue_write(1, line_at(set * (SETS / sets), way), 0));
          lines.push_back(line_of(line_at(set * (SETS / sets), way)));
        end
      end
      wait_quiet();
      expect_occ(0, 2 * sets, "partition 0 before the flush");
      rm.wb_any_prefix = 1'b1;
      set_part(0, 1'b0, 1'b1, 1'b1);
      start_walk(MAINT_CLEAN_INVAL, 1'b1, 0);
      fork
        for (int i = 0; i < 6 * sets; i++) begin
          addr_t addr;
          addr = addr_of(lines[$urandom_range(lines.size() - 1)]);
          if ($urandom_range(3) == 0) void'(issue_write(2 + $urandom_range(1), addr, 1));
          else void'(issue_read(4 + $urandom_range(1), addr, 1));
          cycles($urandom_range(1, 6));
        end
        maint_wait(MAINT_CLEAN_INVAL);
      join
      wait_quiet();
      expect_occ(1, 0, "partition 1, disabled, after hits on lines of partition 0");

      // A quiet second flush leaves partition 0 nothing
      maint(MAINT_CLEAN_INVAL, 1'b1, 0);
      wait_quiet();
      expect_occ(0, 0, "partition 0 after a quiet flush");
      check_memory_of(lines);
      foreach (lines[i]) if (i % 9 == 0) begin
        cghn_slc_txn t;
        t = issue_read(6, addr_of(lines[i]), 1);
        wait_done(t);
        expect_mem_read(t, 1'b1);
      end
      flush_check();
      pass();
    endtask

    // ==========================================================================
    // Walks
    // ==========================================================================

    // Lines of partitions 0 and 1, clean and dirty, several dirty in a set
    static task walk_setup(output line_key_t lines[$]);
      int parts;
      parts = PARTITIONS < 2 ? 1 : 2;
      lines.delete();
      for (int k = 0; k < 6; k++) begin
        int set;
        set = (k * 37 + 3) % SETS;
        for (int way = 0; way < WAYS - 1; way++) begin
          int part;
          part = way % parts;
          if (way % 3 == 2) do_read(1, line_at(set, way), part);
          else do_write(1, line_at(set, way), part);
          lines.push_back(line_of(line_at(set, way)));
        end
      end
    endtask

    static task test_walk_kinds();
      line_key_t lines[$];
      start_block();
      enable_parts(2);
      for (int kind = MAINT_CLEAN; kind <= MAINT_INVAL; kind++) begin
        for (int part_only = 0; part_only < 2; part_only++) begin
          line_key_t scope[$];
          rm.exact = 1'b1;
          walk_setup(lines);
          wait_quiet();
          check_write_backs();
          $display("[%0d] walk kind %0d part_only %0d", cycle, kind, part_only);
          rm.walk(kind, part_only, 1 % PARTITIONS);
          maint(kind, part_only, 1 % PARTITIONS);
          wait_quiet();
          check_write_backs();
          check_parts();
          foreach (lines[i]) begin
            int way;
            way = rm.lookup(lines[i]);
            if (!part_only || way < 0 || rm.way_at(set_of_line(lines[i]), way).part ==
                1 % PARTITIONS) begin
              if (!rm.holds_dirty(lines[i])) scope.push_back(lines[i]);
            end
          end
          if (kind != MAINT_INVAL) check_memory_of(scope);
          for (int p = 0; p < 2 && p < PARTITIONS; p++) begin
            if (rm.part_occ[p] != rm.owned_count(p)) begin
              fail($sformatf("model occupancy of partition %0d is %0d for %0d lines", p,
                             rm.part_occ[p], rm.owned_count(p)));
            end
          end

          // Hits and misses after the walk follow the model
          foreach (lines[i]) if (i % 4 == 0) do_read(2, addr_of(lines[i]), 0);
          wait_quiet();
          rm.exact = 1'b0;
          rm.walk(MAINT_CLEAN_INVAL, 1'b0, 0);
          maint(MAINT_CLEAN_INVAL);
          wait_quiet();
          check_parts();
        end
      end
      rm.exact = 1'b0;
      flush_check();
      pass();
    endtask

    // Two walks back to back, and commands refused while a walk runs
    static task test_walk_back_to_back();
      line_key_t   lines[$];
      logic [31:0] status;
      start_block();
      enable_parts(2);
      rm.exact = 1'b1;
      walk_setup(lines);
      wait_quiet();
      reg_write(REG_IRQ_ENABLE, 32'h1);

      // Refused while the walk runs: another walk, a partition walk and a
      // walk of a partition out of range
      rm.walk(MAINT_CLEAN, 1'b0, 0);
      start_walk(MAINT_CLEAN);
      reg_write_refused(REG_MAINT_CMD, 32'(MAINT_INVAL), "INVAL during a CLEAN walk");
      reg_write_refused(REG_MAINT_CMD, 32'h100 | MAINT_CLEAN_INVAL,
                        "partition CLEAN_INVAL during a CLEAN walk");
      reg_write(REG_MAINT_CMD, 32'h0);
      reg_read(REG_MAINT_STATUS, status);
      if (status[0] !== 1'b1 || status[3:2] != 2'(MAINT_CLEAN)) begin
        fail($sformatf("MAINT_STATUS %h after refused commands, expected a CLEAN walk running",
                       status));
      end
      maint_wait(MAINT_CLEAN);
      if (slc_soc_irq !== 1'b1) fail("interrupt low after a walk ended with WALK_DONE enabled");
      reg_write(REG_IRQ_STATUS, 32'h1);
      cycles(2);
      if (slc_soc_irq !== 1'b0) fail("interrupt high after WALK_DONE was cleared");
      wait_quiet();
      check_write_backs();
      check_parts();

      // Dirty again, then CLEAN_INVAL of partition 0 right after a CLEAN
      for (int i = 0; i < lines.size(); i += 2) do_write(3, addr_of(lines[i]), 1);
      rm.walk(MAINT_CLEAN, 1'b0, 0);
      rm.walk(MAINT_CLEAN_INVAL, 1'b1, 0);
      start_walk(MAINT_CLEAN);
      do begin
        reg_read(REG_MAINT_STATUS, status);
      end while (status[0] || !status[1]);
      start_walk(MAINT_CLEAN_INVAL, 1'b1, 0);
      reg_read(REG_MAINT_STATUS, status);
      if (status[0] !== 1'b1 || status[1] !== 1'b0 || status[3:2] != 2'(MAINT_CLEAN_INVAL)) begin
        fail($sformatf("MAINT_STATUS %h after the second command, expected BUSY and KIND 2",
                       status));
      end
      maint_wait(MAINT_CLEAN_INVAL);
      if (PARTITIONS < 32) begin
        reg_write_refused(REG_MAINT_CMD, {11'd0, 5'(PARTITIONS), 8'h1, 8'(MAINT_INVAL)},
                          "walk of a partition out of range");
      end
      reg_read(REG_MAINT_STATUS, status);
      if (status[3:2] != 2'(MAINT_CLEAN_INVAL)) fail("a refused command changed MAINT_STATUS");
      wait_quiet();
      check_write_backs();
      check_parts();
      foreach (lines[i]) if (i % 3 == 0) do_read(4, addr_of(lines[i]), 1);
      flush_check();
      pass();
    endtask

    // A CLEAN_INVAL walk meets full-line write misses that want ways of the
    // sets it is emptying.
    static task test_walk_inval_write_miss();
      int sets;
      start_block();
      enable_parts(1);
      sets = SETS < 32 ? SETS : 32;
      rm.wb_any_prefix = 1'b1;
      for (int offset = 0; offset < 24; offset += 4) begin
        for (int set = 0; set < sets; set++) begin
          for (int way = 0; way < WAYS; way++) void'(issue_write(1, line_at(set, way + offset)));
        end
        wait_quiet();
        start_walk(MAINT_CLEAN_INVAL);
        fork
          for (int i = 0; i < sets * 2; i++) begin
            if (i == 0) cycles(offset);
            void'(issue_write(i % 4, line_at(i / 2, 'h40 + offset + i % 2)));
            if (i % 2 == 1) cycles(WAYS / 2);
          end
          maint_wait(MAINT_CLEAN_INVAL);
        join
        wait_quiet();
        for (int set = 0; set < sets; set++) begin
          void'(issue_read(5, line_at(set, 'h40 + offset)));
          void'(issue_read(6, line_at(set, offset)));
        end
        wait_quiet();
      end
      flush_check();
      check_empty();
      pass();
    endtask

    // A CLEAN leaves a line clean, the line is evicted clean and read again
    // while the walk write-back may still lack its B.
    static task test_walk_clean_evict_read();
      start_block();
      enable_parts(1);
      rm.wb_any_prefix = 1'b1;
      for (int delay = 0; delay < 40; delay += 5) begin
        int set;
        set = delay / 5;
        u_mem.b_latency_min = 150;
        u_mem.b_latency_max = 200;
        do_write(1, line_at(set, 0));
        $display("[%0d] CLEAN with line %h dirty, reads after %0d cycles", cycle, line_at(set, 0),
                 delay);
        start_walk(MAINT_CLEAN);
        cycles(delay);
        for (int way = 1; way <= WAYS; way++) void'(issue_read(2, line_at(set, way)));
        void'(issue_read(3, line_at(set, 0)));
        maint_wait(MAINT_CLEAN);
        wait_quiet();
        u_mem.b_latency_min = 2;
        u_mem.b_latency_max = 20;
        do_read(4, line_at(set, 0));
        maint(MAINT_CLEAN_INVAL);
      end
      flush_check();
      pass();
    endtask

    // Pops count entries of cause READ, one for each listed line, in any
    // order, because errors close in time may enter the log in either order
    static task check_log_lines(int id, addr_t addrs[$]);
      for (int i = 0; i < addrs.size(); i++) begin
        logic [31:0] low;
        logic [31:0] high;
        logic [31:0] info;
        addr_t       addr;
        int          match;
        reg_read(REG_LOG_ADDR_LO, low);
        reg_read(REG_LOG_ADDR_HI, high);
        reg_read(REG_LOG_INFO, info);
        reg_write(REG_LOG_POP, 32'h1);
        addr  = {high[7:0], low};
        match = -1;
        foreach (addrs[k]) if (addrs[k] == addr) match = k;
        if (match < 0 || info != {13'd0, 3'(CAUSE_READ), 8'd0, 8'(id)}) begin
          fail($sformatf("syndrome entry addr %h info %h, expected cause READ id %0d", addr, info,
                         id));
        end
      end
    endtask

    // A walk meets allocating reads whose fills fail
    static task test_walk_failed_fill();
      addr_t failed[$];
      start_block();
      enable_parts(1);
      reg_write(REG_IRQ_ENABLE, 32'h2);
      rm.wb_any_prefix = 1'b1;
      slow_memory();
      for (int kind = MAINT_CLEAN; kind <= MAINT_INVAL; kind++) begin
        failed.delete();
        for (int k = 0; k < LOG_DEPTH; k++) begin
          void'(issue_write(1, line_at(k * (SETS / LOG_DEPTH), kind)));
          failed.push_back(line_at(k * (SETS / LOG_DEPTH), 'h20 + kind));
        end
        wait_quiet();
        rm.inval_walk = kind == MAINT_INVAL;
        if (rm.inval_walk) begin
          for (int k = 0; k < LOG_DEPTH; k++) rm.forget(line_of(line_at(k * (SETS / LOG_DEPTH),
                                                                        kind)));
        end
        start_walk(kind);
        fork
          foreach (failed[k]) begin
            rm.plan_read_error(line_of(failed[k]));
            void'(issue_read(2, failed[k]));
            void'(issue_read(3, failed[k]));
            cycles(SETS / LOG_DEPTH);
          end
          maint_wait(kind);
        join
        wait_quiet();
        rm.inval_walk = 1'b0;
        if (slc_soc_irq !== 1'b1) fail("interrupt low with logged read errors");
        check_log_lines(2, failed);
        check_log_count(0);
        clear_log();
        foreach (failed[k]) do_read(4, failed[k]);
      end
      flush_check();
      check_empty();
      pass();
    endtask

    // A reset while a walk runs keeps no line and no walk state
    static task test_walk_reset();
      start_block();
      enable_parts(1);
      for (int set = 0; set < SETS; set += SETS / 64) void'(issue_write(1, line_at(set, 0)));
      wait_quiet();
      start_walk(MAINT_CLEAN_INVAL);
      cycles(SETS / 3);
      reset_pulse(3);
      rm.exact = 1'b1;
      wait_init(SETS + 40);
      reg_expect(REG_STATUS, 32'h1, "STATUS after the init walk");
      reg_expect(REG_MAINT_STATUS, 32'h0, "MAINT_STATUS after reset");
      reg_expect(REG_IRQ_STATUS, 32'h0, "IRQ_STATUS after reset");
      check_parts();
      enable_parts(1);
      for (int set = 0; set < SETS; set += SETS / 16) do_read(2, line_at(set, 0));
      check_parts();
      rm.walk(MAINT_CLEAN, 1'b0, 0);
      maint(MAINT_CLEAN);
      reg_expect(REG_IRQ_STATUS, 32'h1, "IRQ_STATUS after the walk");
      rm.exact = 1'b0;
      flush_check();
      pass();
    endtask

    // A CLEAN of a clean slice ends within its bound while a master writes
    // full lines of one set at the full rate. Memory takes one W beat every
    // FLOOD_PERIOD cycles and answers B within FLOOD_LATENCY cycles.
    localparam int FLOOD_PERIOD  = 2;
    localparam int FLOOD_LATENCY = 20;

    static task test_walk_write_flood();
      longint bound;
      longint start;
      longint walk_cycles;
      bit     stop;
      start_block();
      enable_parts(1);
      rm.wb_any_prefix = 1'b1;
      bound = longint'(SETS + WAYS + TRK_DEPTH) * (8 + 2 * FLOOD_PERIOD + FLOOD_LATENCY) +
          longint'(TRK_DEPTH + OWT_DEPTH) * 2 * FLOOD_PERIOD + FLOOD_LATENCY;
      void'($value$plusargs("walk_bound=%d", bound));
      u_mem.w_ready_period = FLOOD_PERIOD;
      u_mem.latency_min    = 10;
      u_mem.latency_max    = 10;

      // The B comes two cycles after its due cycle at most
      u_mem.b_latency_min  = FLOOD_LATENCY - 2;
      u_mem.b_latency_max  = FLOOD_LATENCY - 2;
      reg_write(REG_IRQ_ENABLE, 32'h1);
      stop = 1'b0;
      start = cycle;
      start_walk(MAINT_CLEAN);
      fork
        begin
          int i;
          i = 0;
          while (!stop) begin
            if (u_master.aw_q.size() < 2) void'(issue_write(i % 4, line_at(5, i % (WAYS + 4))));
            i++;
            @(posedge clk);
          end
        end
        begin
          while (slc_soc_irq !== 1'b1 && cycle - start < 4 * bound) @(posedge clk);
          walk_cycles = cycle - 1 - start;
          stop = 1'b1;
        end
      join
      $display("WALK_FLOOD_CYCLES %0d bound %0d", walk_cycles, bound);
      if (slc_soc_irq !== 1'b1) begin
        fail($sformatf("CLEAN under the write flood not done after %0d cycles, bound %0d",
                       walk_cycles, bound));
      end else if (walk_cycles > bound) begin
        fail($sformatf("CLEAN under the write flood took %0d cycles, bound %0d", walk_cycles,
                       bound));
      end
      u_mem.w_ready_period = 0;
      wait_all();
      flush_check();
      pass();
    endtask

    // ==========================================================================
    // Syndrome log
    // ==========================================================================

    // More refusals than the log holds: count, LOST, pop order, interrupt
    static task test_log_full();
      logic [31:0] status;
      addr_t       addrs[$];
      start_block();
      enable_parts(1);
      reg_write(REG_IRQ_ENABLE, 32'h4);
      for (int i = 0; i < LOG_DEPTH + 3; i++) begin
        addr_t addr;
        addr = line_at(i, 0);
        if (i % 2 == 1) addr[IL_LSB+:IL_W] = strap + 2'd1;
        addrs.push_back(addr);
        if (i % 3 == 0) do_write(i, addr, i % 32, 4'hf, 2);
        else do_read(i, addr, i % 32, 4'hf, 3);
        if (i == LOG_DEPTH - 1) begin
          if (slc_soc_irq !== 1'b0) fail("interrupt high before an entry was lost");
          reg_expect(REG_IRQ_STATUS, 32'h2, "IRQ_STATUS with a full log");
        end
      end
      reg_expect(REG_LOG_STATUS, {16'd3, 16'(LOG_DEPTH)}, "LOG_STATUS after 11 errors");
      reg_expect(REG_IRQ_STATUS, 32'h6, "IRQ_STATUS after lost entries");
      if (slc_soc_irq !== 1'b1) fail("interrupt low after an entry was lost with LOST enabled");
      reg_write(REG_IRQ_ENABLE, 32'h0);
      cycles(2);
      if (slc_soc_irq !== 1'b0) fail("interrupt high with every enable clear");
      reg_write(REG_IRQ_ENABLE, 32'h2);
      cycles(2);
      if (slc_soc_irq !== 1'b1) fail("interrupt low with LOGGED set and enabled");

      // Pops in order, LOST kept until cleared
      for (int i = 0; i < LOG_DEPTH; i++) begin
        int cause;
        cause = addrs[i][IL_LSB+:IL_W] != strap ? CAUSE_ADDRESS : CAUSE_FORM;
        check_log(cause, i, i % 32, addrs[i]);
        if (i == 2) begin
          reg_expect(REG_LOG_STATUS, {16'd3, 16'(LOG_DEPTH - 3)}, "LOG_STATUS after pops");
        end
      end
      reg_expect(REG_LOG_STATUS, {16'd3, 16'd0}, "LOG_STATUS with the log empty");
      reg_expect(REG_LOG_INFO, 32'h0, "LOG_INFO with the log empty");
      reg_expect(REG_LOG_ADDR_LO, 32'h0, "LOG_ADDR_LO with the log empty");
      reg_write(REG_LOG_POP, 32'h1);
      reg_write(REG_LOG_POP, 32'h2);
      reg_expect(REG_LOG_STATUS, 32'h0, "LOG_STATUS after CLEAR_LOST");
      reg_write(REG_IRQ_STATUS, 32'h2);
      reg_expect(REG_IRQ_STATUS, 32'h4, "IRQ_STATUS after LOGGED was cleared");
      cycles(2);
      if (slc_soc_irq !== 1'b0) fail("interrupt high after LOGGED was cleared");
      reg_write(REG_IRQ_STATUS, 32'h4);
      reg_expect(REG_IRQ_STATUS, 32'h0, "IRQ_STATUS after every cause was cleared");
      check_part(0);
      pass();
    endtask

    // ==========================================================================
    // Throughput
    // ==========================================================================

    // Whole-line reads and writes, two reads for each write, from four IDs
    // over lines chosen at random from a footprint, with a few requests of
    // each ID live. Returns when the window ends.
    static task throughput_run(longint footprint, int warm_misses, int window,
                               output real lines_per_cycle);
      cghn_slc_txn live[$];
      longint      window_start;
      int          beats_start;
      bit          counting;
      bit          done;
      logic [31:0] misses;
      u_master.ar_gap_pct = 0;
      u_master.aw_gap_pct = 0;
      u_master.w_gap_pct  = 0;
      counting = 1'b0;
      done     = 1'b0;
      fork
        while (!done) begin
          while (live.size() != 0 && live[0].done) void'(live.pop_front());
          while (live.size() < 48 && u_master.ar_q.size() < 4 && u_master.aw_q.size() < 4) begin
            addr_t addr;
            longint index;
            index = (longint'($urandom) << 16 ^ longint'($urandom)) % footprint;
            addr  = slice_addr(int'(index % SETS), 'h400 + index / SETS);
            if ($urandom_range(2) == 0) live.push_back(issue_write($urandom_range(3), addr));
            else live.push_back(issue_read($urandom_range(3), addr));
          end
          @(posedge clk);
        end
        begin
          do begin
            cycles(256);
            reg_read(part_reg(0, PART_MISSES), misses);
          end while (misses < warm_misses);
          window_start = cycle;
          beats_start  = u_master.r_beats;
          cycles(window);
          lines_per_cycle = real'(u_master.r_beats - beats_start) / 2.0 /
              real'(cycle - window_start);
          done = 1'b1;
        end
      join
      wait_all(400000);
    endtask

    // R beats busy 85% of cycles is 0.425 lines a cycle
    localparam real THROUGHPUT_TARGET = 0.425;

    static task test_throughput_hit();
      real    figure;
      longint footprint;
      start_block();
      enable_parts(1);
      footprint = LINES / 2;
      u_mem.latency_min   = 40;
      u_mem.latency_max   = 40;
      u_mem.b_latency_min = 40;
      u_mem.b_latency_max = 40;

      // Warm: every line of the footprint read once
      for (longint index = 0; index < footprint; index++) begin
        while (u_master.ar_q.size() > 8) @(posedge clk);
        void'(issue_read(int'(index % 4), slice_addr(int'(index % SETS), 'h400 + index / SETS)));
      end
      wait_all(400000);
      reg_write(part_reg(0, PART_MISSES), 32'h0);
      throughput_run(footprint, 0, 4000, figure);
      $display("HIT_THROUGHPUT %0.3f", figure);
      if (figure < THROUGHPUT_TARGET) begin
        fail($sformatf("hit throughput %0.3f lines a cycle, target %0.3f", figure,
                       THROUGHPUT_TARGET));
      end
      pass();
    endtask

    // The window opens once the misses of partition 0, every one of which
    // allocates, reach the capacity, and counts read lines returned a cycle.
    static task test_throughput_miss();
      real figure;
      start_block();
      enable_parts(1);
      u_mem.latency_min   = 40;
      u_mem.latency_max   = 40;
      u_mem.b_latency_min = 40;
      u_mem.b_latency_max = 40;
      throughput_run(longint'(LINES) * 4, LINES, 4000, figure);
      $display("MISS_THROUGHPUT %0.3f", figure);
      if (figure < THROUGHPUT_TARGET) begin
        fail($sformatf("miss throughput %0.3f lines a cycle, target %0.3f", figure,
                       THROUGHPUT_TARGET));
      end
      pass();
    endtask


    // ==========================================================================
    // Test selection
    // ==========================================================================

    static task run_test(string name);
      case (name)
        "smoke_read_miss":             test_smoke_read_miss();
        "smoke_read_hit":              test_smoke_read_hit();
        "smoke_write_read":            test_smoke_write_read();
        "table_read_hit":              test_table_read_hit();
        "table_write_full_hit":        test_table_write_full_hit();
        "table_write_part_hit":        test_table_write_part_hit();
        "table_write_part_miss":       test_table_write_part_miss();
        "table_read_miss_alloc":       test_table_read_miss_alloc();
        "table_read_miss_noalloc":     test_table_read_miss_noalloc();
        "table_write_full_miss_alloc": test_table_write_full_miss_alloc();
        "table_write_full_miss_noalloc": test_table_write_full_miss_noalloc();
        "table_victim_wb":             test_table_victim_wb();
        "table_hit_rereference":       slc_table::test_table_hit_rereference();
        "table_miss_keeps_set":        slc_table::test_table_miss_keeps_set();
        "table_write_miss_mem_b":      slc_table::test_table_write_miss_mem_b();
        "table_victim_errors":         slc_table::test_table_victim_errors();
        "same_line_write_read":        test_same_line_write_read();
        "same_line_read_write":        test_same_line_read_write();
        "same_line_write_write":       test_same_line_write_write();
        "same_line_wb_miss":           test_same_line_wb_miss();
        "same_line_victim_live":       test_same_line_victim_live();
        "failed_fill_waiting":         test_failed_fill_waiting();
        "refused_forms":               test_refused_forms();
        "ar_aw_same_cycle":            test_ar_aw_same_cycle();
        "first_cycle_access":          test_first_cycle_access();
        "reset_mid_traffic":           test_reset_mid_traffic();
        "hit_latency":                 test_hit_latency();
        "miss_latency":                test_miss_latency();
        "registers":                   test_registers();
        "random_mix":                  test_random_mix();
        "random_walks":                test_random_walks();
        "walk_meets_alloc":            test_walk_meets_alloc();
        "walk_clean_hit":              test_walk_clean_hit();
        "victim_meets_hit":            test_victim_meets_hit();
        "random_hot":                  test_random_hot();
        "part_limit_invalid":          test_part_limit_invalid();
        "part_lower_traffic":          test_part_lower_traffic();
        "part_disable_flush":          test_part_disable_flush();
        "walk_kinds":                  test_walk_kinds();
        "walk_back_to_back":           test_walk_back_to_back();
        "walk_inval_write_miss":       test_walk_inval_write_miss();
        "walk_clean_evict_read":       test_walk_clean_evict_read();
        "walk_failed_fill":            test_walk_failed_fill();
        "walk_reset":                  test_walk_reset();
        "walk_write_flood":            test_walk_write_flood();
        "log_full":                    test_log_full();
        "throughput_hit":              test_throughput_hit();
        "throughput_miss":             test_throughput_miss();
        "part_reserved_words":         test_part_reserved_words();
        "log_lost_hold":               test_log_lost_hold();
        "fill_bank_busy":              test_fill_bank_busy();
        "probe_owt_full":              slc_probe::test_probe_owt_full();
        "probe_wb_w_stall":            slc_probe::test_probe_wb_w_stall();
        "probe_wb_slots_full":         slc_probe::test_probe_wb_slots_full();
        "probe_line_chain":            slc_probe::test_probe_line_chain();
        "probe_refused_order":         slc_probe::test_probe_refused_order();
        "probe_rb_stall":              slc_probe::test_probe_rb_stall();
        "victim_pending_write":        slc_victim::test_victim_pending_write();
        "walk_end_poll":               slc_edge::test_walk_end_poll();
        default: begin
          fail($sformatf("unknown test %s", name));
          $display("TEST FAILED");
          $finish;
        end
      endcase
    endtask

  endclass
