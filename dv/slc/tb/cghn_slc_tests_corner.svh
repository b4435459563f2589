// ============================================================================
// cghn_slc_tests_corner.svh : corner-case tests of the slice
// ============================================================================

  class slc_corner extends slc_random;

    // ==========================================================================
    // Reserved partition words
    // ==========================================================================

    localparam logic [11:0] PART_RESERVED_0 = 12'h018;
    localparam logic [11:0] PART_RESERVED_1 = 12'h01c;

    static task part_expect_table(int part, logic [31:0] cfg, logic [31:0] ways,
                                  logic [31:0] limit, string what);
      reg_expect(part_reg(part, PART_CFG), cfg, $sformatf("PART_CFG %0d %s", part, what));
      reg_expect(part_reg(part, PART_WAYS), ways, $sformatf("PART_WAYS %0d %s", part, what));
      reg_expect(part_reg(part, PART_LIMIT), limit, $sformatf("PART_LIMIT %0d %s", part, what));
      check_part(part);
    endtask

    // A reserved word reads zero without PSLVERR before and after writes of
    // all ones and of zero.
    static task reserved_word(logic [11:0] addr, string what);
      reg_expect(addr, 32'h0, what);
      reg_write(addr, 32'hffff_ffff);
      reg_expect(addr, 32'h0, {what, " after a write of ones"});
      reg_write(addr, 32'h0);
      reg_expect(addr, 32'h0, {what, " after a write of zero"});
    endtask

    static task test_part_reserved_words();
      int          parts[$];
      logic [31:0] cfg  [int];
      logic [31:0] ways [int];
      logic [31:0] limit[int];
      start_block();
      set_ctrl(1'b1);
      rm.exact = 1'b1;
      parts.push_back(0);
      if (PARTITIONS > 2) parts.push_back(PARTITIONS / 2);
      parts.push_back(PARTITIONS - 1);

      // Table values away from reset, and counts and occupancy not zero
      foreach (parts[i]) begin
        int p;
        p = parts[i];
        cfg[p]   = 32'h3;
        ways[p]  = 32'((longint'(1) << WAYS) - 2);
        limit[p] = 32'(LINES - 1 - i);
        set_part(p, 1'b1, 1'b1, 1'b0, ways[p], limit[p]);
        do_read(1, line_at(140 + i, 0), p);
        do_read(1, line_at(140 + i, 0), p);
        do_read(1, line_at(140 + i, 1), p, 4'h0);
        part_expect_table(p, cfg[p], ways[p], limit[p], "before the reserved words");
      end

      foreach (parts[i]) begin
        int p;
        p = parts[i];
        reserved_word(part_reg(p, PART_RESERVED_0), $sformatf("reserved word 0x18 of partition %0d",
                                                              p));
        reserved_word(part_reg(p, PART_RESERVED_1), $sformatf("reserved word 0x1c of partition %0d",
                                                              p));
      end
      foreach (parts[i]) begin
        part_expect_table(parts[i], cfg[parts[i]], ways[parts[i]], limit[parts[i]],
                          "after the reserved words");
      end

      // Every word of a partition at or above PARTITIONS, up to partition 32
      for (int offset = 0; offset < PART_STRIDE; offset += 4) begin
        reserved_word(part_reg(PARTITIONS, 12'(offset)),
                      $sformatf("word %h of partition %0d, out of range", offset, PARTITIONS));
      end
      foreach (parts[i]) begin
        part_expect_table(parts[i], cfg[parts[i]], ways[parts[i]], limit[parts[i]],
                          "after the out-of-range words");
      end
      reg_expect(REG_CTRL, 32'h1, "CTRL after the reserved words");
      reg_expect(REG_IRQ_ENABLE, 32'h0, "IRQ_ENABLE after the reserved words");

      // The entries still decide as written
      foreach (parts[i]) begin
        do_read(2, line_at(150 + i, 0), parts[i]);
        do_read(2, line_at(150 + i, 0), parts[i]);
        check_part(parts[i]);
      end
      pass();
    endtask

    // ==========================================================================
    // Lost count of the syndrome log
    // ==========================================================================

    localparam int LOST_HOLD = 65535;

    // Refusals at the full upstream rate: one AR a cycle with a size of 16
    // bytes (SLVERR), one AW a cycle to another slice (DECERR).
    static task refusal_flood(int count);
      cghn_slc_txn live[$];
      int          issued;
      issued = 0;
      while (issued < count || live.size() != 0 || !u_master.idle()) begin
        while (issued < count && u_master.ar_q.size() < 4) begin
          live.push_back(issue_read(1, line_at(issued, 0), 1, 4'hf, 0, INCR, 4));
          issued++;
        end
        while (issued < count && u_master.aw_q.size() < 4) begin
          addr_t addr;
          addr = line_at(issued, 0);
          addr[IL_LSB+:IL_W] = strap + 2'd2;
          live.push_back(issue_write(2, addr, 2, 4'hf, 0, INCR));
          issued++;
        end

        // Answered refusals leave the model, whose end-of-run scans visit
        // every request it holds.
        while (live.size() != 0 && live[0].done) begin
          rm.txns.delete(live[0].index);
          void'(live.pop_front());
        end
        @(posedge clk);
      end
    endtask

    static task expect_log_status(int count, int lost, string what);
      cycles(RETIRE_CYCLES);
      reg_expect(REG_LOG_STATUS, {16'(lost), 12'd0, 4'(count)}, what);
    endtask

    static task test_log_lost_hold();
      addr_t       addrs[$];
      logic [31:0] low;
      logic [31:0] high;
      logic [31:0] info;
      int          first_lot;
      int          cycles_per_refusal;
      longint      start;
      start_block();
      reg_write(REG_IRQ_ENABLE, 32'h4);

      // The whole flood, at a generous four cycles a refusal
      first_lot = LOST_HOLD - 1000;
      if (watchdog_cycles < cycle + 4 * (LOST_HOLD + 4000) + 50000) begin
        watchdog_cycles = cycle + 4 * (LOST_HOLD + 4000) + 50000;
      end

      // Log filled one refusal at a time, in a known order
      for (int i = 0; i < LOG_DEPTH; i++) begin
        addr_t       addr;
        cghn_slc_txn t;
        addr = line_at(160 + i, 0);
        if (i % 2 == 1) addr[IL_LSB+:IL_W] = strap + 2'd1;
        addrs.push_back(addr);
        if (i % 2 == 0) t = issue_read(i, addr, i, 4'hf, 0, INCR, 4);
        else t = issue_write(i, addr, i, 4'hf, 0, INCR);
        wait_done(t);
        cycles(RETIRE_CYCLES);
      end
      expect_log_status(LOG_DEPTH, 0, "LOG_STATUS with the log full");
      reg_expect(REG_IRQ_STATUS, 32'h2, "IRQ_STATUS with the log full");
      if (slc_soc_irq !== 1'b0) fail("interrupt high before an entry was lost");

      // Below the hold value the count is exact
      start = cycle;
      refusal_flood(first_lot);
      cycles_per_refusal = int'((cycle - start) / first_lot);
      $display("LOST_FLOOD refusals %0d cycles %0d", first_lot, cycle - start);
      expect_log_status(LOG_DEPTH, first_lot, "LOG_STATUS below the hold value");
      reg_expect(REG_IRQ_STATUS, 32'h6, "IRQ_STATUS after lost entries");
      cycles(2);
      if (slc_soc_irq !== 1'b1) fail("interrupt low after an entry was lost with LOST enabled");

      // Past the hold value, then further still
      refusal_flood(1000);
      expect_log_status(LOG_DEPTH, LOST_HOLD, "LOG_STATUS at the hold value");
      refusal_flood(2000);
      expect_log_status(LOG_DEPTH, LOST_HOLD, "LOG_STATUS held past the hold value");

      // The interrupt cause clears apart from the count and comes back on
      // the next loss
      reg_write(REG_IRQ_STATUS, 32'h4);
      reg_expect(REG_IRQ_STATUS, 32'h2, "IRQ_STATUS after LOST was cleared");
      cycles(2);
      if (slc_soc_irq !== 1'b0) fail("interrupt high after LOST was cleared");
      expect_log_status(LOG_DEPTH, LOST_HOLD, "LOG_STATUS after the LOST cause was cleared");
      refusal_flood(1);
      reg_expect(REG_IRQ_STATUS, 32'h6, "IRQ_STATUS after one more loss");
      cycles(2);
      if (slc_soc_irq !== 1'b1) fail("interrupt low after one more loss");

      // CLEAR_LOST alone keeps the entries
      reg_write(REG_LOG_POP, 32'h2);
      expect_log_status(LOG_DEPTH, 0, "LOG_STATUS after CLEAR_LOST");
      reg_expect(REG_IRQ_STATUS, 32'h6, "IRQ_STATUS after CLEAR_LOST");
      refusal_flood(3);
      expect_log_status(LOG_DEPTH, 3, "LOG_STATUS after three losses from zero");

      // POP with CLEAR_LOST removes the oldest entry and clears the count
      reg_read(REG_LOG_ADDR_LO, low);
      reg_read(REG_LOG_ADDR_HI, high);
      reg_read(REG_LOG_INFO, info);
      reg_write(REG_LOG_POP, 32'h3);
      if ({high[7:0], low} !== addrs[0] || info[18:16] != CAUSE_FORM || info[7:0] != 0 ||
          info[12:8] != 0) begin
        fail($sformatf("oldest entry addr %h info %h, expected addr %h cause %0d id 0 user 0",
                       {high[7:0], low}, info, addrs[0], CAUSE_FORM));
      end
      expect_log_status(LOG_DEPTH - 1, 0, "LOG_STATUS after POP with CLEAR_LOST");

      // The first entries, in order, then an empty log
      for (int i = 1; i < LOG_DEPTH; i++) begin
        check_log(i % 2 == 1 ? CAUSE_ADDRESS : CAUSE_FORM, i, i, addrs[i]);
      end
      expect_log_status(0, 0, "LOG_STATUS with the log empty");
      reg_write(REG_IRQ_STATUS, 32'h6);
      reg_expect(REG_IRQ_STATUS, 32'h0, "IRQ_STATUS after every cause was cleared");
      cycles(2);
      if (slc_soc_irq !== 1'b0) fail("interrupt high with every cause clear");

      // A refusal into the empty log is logged, not counted
      refusal_flood(1);
      expect_log_status(1, 0, "LOG_STATUS after one refusal into an empty log");
      reg_expect(REG_IRQ_STATUS, 32'h2, "IRQ_STATUS after one refusal into an empty log");
      $display("LOST_FLOOD cycles_per_refusal %0d", cycles_per_refusal);
      pass();
    endtask

    // ==========================================================================
    // Fills against a busy data array
    // ==========================================================================

    // Hot lines of partition 0 fill every way but the last of eight sets of
    // one bank (set bits 1:0). Read misses of partition 1, which may take
    // the last way only, allocate into the same sets while hits and partial
    // writes to the hot lines keep AR and AW busy in every cycle. A second
    // read of each miss line waits for the fill and then hits it. The
    // interface gives no bank mapping, so the bank is taken from the
    // package's set_bank.
    localparam int HOT_SETS      = 8;
    localparam int HOT_BANK      = 2;
    localparam int FILL_COUNT    = 32;
    localparam int FILL_GAP      = 24;
    localparam int SETTLE_CYCLES = 100;

    static function addr_t hot_line(int index);
      return line_at(HOT_BANK + BANKS * (index % HOT_SETS), index / HOT_SETS);
    endfunction

    static task test_fill_bank_busy();
      int          hot_count;
      bit          done;
      cghn_slc_txn misses[$];
      cghn_slc_txn after[$];
      start_block();
      set_ctrl(1'b1);
      set_part(0, 1'b1, 1'b1, 1'b1, (longint'(1) << (WAYS - 1)) - 1);
      set_part(1, 1'b1, 1'b1, 1'b0, longint'(1) << (WAYS - 1));
      hot_count = HOT_SETS * (WAYS - 1);

      // Hot lines, dirty
      for (int i = 0; i < hot_count; i++) void'(issue_write(i % 4, hot_line(i)));
      wait_quiet();

      u_mem.latency_min   = 30;
      u_mem.latency_max   = 40;
      u_master.ar_gap_pct = 0;
      u_master.aw_gap_pct = 0;
      u_master.w_gap_pct  = 0;
      done = 1'b0;
      fork
        begin
          for (int m = 0; m < FILL_COUNT; m++) begin
            addr_t line;

            // The hit behind the last miss of the set locks the last way
            // until it retires, and a miss that finds it locked does not
            // allocate. Under this load retirement is allowed well past the
            // idle bound of 16 cycles.
            if (m >= HOT_SETS) begin
              wait_done(after[m-HOT_SETS]);
              cycles(SETTLE_CYCLES);
            end
            line = line_at(HOT_BANK + BANKS * (m % HOT_SETS), WAYS + m);
            misses.push_back(issue_read(8, line, 1));
            cycles(3);
            after.push_back(issue_read(9, line, 1));
            cycles(FILL_GAP - 3);
          end
          done = 1'b1;
        end
        while (!done) begin
          while (u_master.ar_q.size() < 3) begin
            void'(issue_read($urandom_range(3), hot_line($urandom_range(hot_count - 1))));
          end
          while (u_master.aw_q.size() < 3) begin
            void'(issue_partial(4 + $urandom_range(3), hot_line($urandom_range(hot_count - 1)),
                                $urandom_range(1), random_strobes()));
          end
          @(posedge clk);
        end
      join
      wait_all();

      // Each fill came from memory, and the read behind it hit the array
      foreach (misses[m]) begin
        if (misses[m].mem_reads != 1) fail($sformatf("%s read memory %0d times, expected once",
                                                     misses[m].name(), misses[m].mem_reads));
        if (after[m].mem_reads != 0) fail($sformatf("%s read memory behind its line's fill",
                                                    after[m].name()));
      end
      $display("FILL_BANK_BUSY requests %0d cycles %0d", rm.txn_count, cycle);
      flush_check();
      pass();
    endtask

  endclass
