// ============================================================================
// cghn_slc_tests_steps.svh : common steps of the slice tests
// ============================================================================

  class slc_steps;

    // ==========================================================================
    // Run control
    // ==========================================================================

    static function void fail(string msg);
      rm.fail(msg);
    endfunction

    static task cycles(int count);
      repeat (count) @(posedge clk);
    endtask

    static task reset_release(int count = 5);
      cycles(count);
      @(posedge clk);
      rst_n <= 1'b1;
    endtask

    // Reset in the middle of a cycle, then released at a clock edge
    static task reset_pulse(int count = 5);
      #3;
      rst_n = 1'b0;
      u_master.clear();
      rm.reset_all();
      reset_release(count);
    endtask

    // ==========================================================================
    // Registers
    // ==========================================================================

    static task reg_read(logic [11:0] addr, output logic [31:0] data);
      logic slverr;
      u_apb.read(addr, data, slverr);
      if (slverr) fail($sformatf("APB read of register %h got pslverr", addr));
    endtask

    static task reg_write(logic [11:0] addr, logic [31:0] data);
      logic slverr;
      u_apb.write(addr, data, slverr);
      if (slverr) fail($sformatf("APB write of register %h got pslverr", addr));
    endtask

    static task reg_expect(logic [11:0] addr, logic [31:0] value, string what);
      logic [31:0] data;
      reg_read(addr, data);
      if (data !== value) fail($sformatf("%s: register %h reads %h, expected %h", what, addr, data,
                                         value));
    endtask

    static task wait_init(int limit = 4 * SETS + 2000);
      logic [31:0] status;
      longint      start;
      start = cycle;
      do begin
        reg_read(REG_STATUS, status);
        if (cycle - start > limit) begin
          fail($sformatf("STATUS.INIT_DONE not set %0d cycles after reset", limit));
          return;
        end
      end while (!status[0]);
    endtask

    static task start_block();
      reset_release();
      wait_init();
    endtask

    static task set_ctrl(bit enable);
      reg_write(REG_CTRL, 32'(enable));
      rm.ctrl_enable = enable;
    endtask

    // Partition table entry, in the slice and in the model
    static task set_part(int part, bit enable, bit read_alloc, bit write_alloc,
                            longint way_mask = -1, longint limit = -1);
      if (way_mask < 0) way_mask = (longint'(1) << WAYS) - 1;
      if (limit < 0) limit = LINES;
      reg_write(part_reg(part, PART_CFG), {29'd0, write_alloc, read_alloc, enable});
      reg_write(part_reg(part, PART_WAYS), 32'(way_mask));
      reg_write(part_reg(part, PART_LIMIT), 32'(limit));
      if (part < PARTITIONS) begin
        rm.part_enable[part] = enable;
        rm.part_ralloc[part] = read_alloc;
        rm.part_walloc[part] = write_alloc;
        rm.part_ways[part]   = way_mask;
        rm.part_limit[part]  = limit;
      end
    endtask

    // Slice on, the first partitions allocating on reads and writes
    static task enable_parts(int count = 1);
      set_ctrl(1'b1);
      for (int p = 0; p < count && p < PARTITIONS; p++) begin
        reg_write(part_reg(p, PART_CFG), 32'h7);
        rm.part_enable[p] = 1'b1;
        rm.part_ralloc[p] = 1'b1;
        rm.part_walloc[p] = 1'b1;
      end
    endtask

    static task check_part(int part);
      if (part >= PARTITIONS) return;
      reg_expect(part_reg(part, PART_OCC), 32'(rm.part_occ[part]),
                 $sformatf("occupancy of partition %0d", part));
      reg_expect(part_reg(part, PART_HITS), 32'(rm.part_hits[part]),
                 $sformatf("hits of partition %0d", part));
      reg_expect(part_reg(part, PART_MISSES), 32'(rm.part_misses[part]),
                 $sformatf("misses of partition %0d", part));
    endtask

    // Pops the head of the syndrome log and compares it
    static task check_log(int cause, int id, int user, addr_t addr);
      logic [31:0] status;
      logic [31:0] low;
      logic [31:0] high;
      logic [31:0] info;
      reg_read(REG_LOG_STATUS, status);
      if (status[3:0] == 0) begin
        fail($sformatf("syndrome log empty, expected cause %0d id %0d user %0d addr %h", cause, id,
                       user, addr));
        return;
      end
      reg_read(REG_LOG_ADDR_LO, low);
      reg_read(REG_LOG_ADDR_HI, high);
      reg_read(REG_LOG_INFO, info);
      reg_write(REG_LOG_POP, 32'h1);
      if ({high[7:0], low} !== addr || info[18:16] != cause || info[7:0] != id ||
          info[12:8] != user) begin
        fail($sformatf("syndrome entry addr %h info %h, expected addr %h cause %0d id %0d user %0d",
                       {high[7:0], low}, info, addr, cause, id, user));
      end
    endtask

    static task check_log_count(int count);
      logic [31:0] status;
      reg_read(REG_LOG_STATUS, status);
      if (status[3:0] != count) begin
        fail($sformatf("syndrome log holds %0d entries, expected %0d", status[3:0], count));
      end
    endtask

    static task clear_log();
      logic [31:0] status;
      reg_read(REG_LOG_STATUS, status);
      repeat (status[3:0]) reg_write(REG_LOG_POP, 32'h1);
      reg_write(REG_LOG_POP, 32'h2);
      reg_write(REG_IRQ_STATUS, 32'h7);
    endtask

    // A walk of the slice or of one partition, to its end
    static task maint(int kind, bit part_only = 1'b0, int part = 0, int limit = 400000);
      reg_write(REG_MAINT_CMD, {11'd0, 5'(part), 7'd0, part_only, 6'd0, 2'(kind)});
      maint_wait(kind, limit);
    endtask

    static task maint_wait(int kind, int limit = 400000);
      logic [31:0] status;
      longint      start;
      start = cycle;
      do begin
        cycles(16);
        reg_read(REG_MAINT_STATUS, status);
        if (cycle - start > limit) begin
          fail($sformatf("walk of kind %0d not done after %0d cycles", kind, limit));
          return;
        end
      end while (status[0] || !status[1]);
      if (status[3:2] != 2'(kind)) fail($sformatf("MAINT_STATUS.KIND %0d, expected %0d", status[3:2],
                                                  kind));
    endtask

    // ==========================================================================
    // Requests
    // ==========================================================================

    static function cghn_slc_txn make_read(int id, addr_t addr, int user = 0,
                                              logic [3:0] cache = 4'hf, int len = 1,
                                              int burst = 1, int size = 5);
      return rm.new_txn(1'b0, id, addr, len, size, burst, cache, user);
    endfunction

    // A write of random data, every strobe set
    static function cghn_slc_txn make_write(int id, addr_t addr, int user = 0,
                                               logic [3:0] cache = 4'hf, int len = 1,
                                               int burst = 1, int size = 5);
      cghn_slc_txn t;
      t = rm.new_txn(1'b1, id, addr, len, size, burst, cache, user);
      for (int b = 0; b <= len; b++) begin
        t.beat_data[b] = random_beat();
        t.beat_strb[b] = '1;
      end
      return t;
    endfunction

    static function cghn_slc_txn issue(cghn_slc_txn t);
      if (t.write) rm.set_write_bytes(t);
      u_master.send(t);
      return t;
    endfunction

    static function cghn_slc_txn issue_read(int id, addr_t addr, int user = 0,
                                               logic [3:0] cache = 4'hf, int len = 1,
                                               int burst = 1, int size = 5);
      return issue(make_read(id, addr, user, cache, len, burst, size));
    endfunction

    static function cghn_slc_txn issue_write(int id, addr_t addr, int user = 0,
                                                logic [3:0] cache = 4'hf, int len = 1,
                                                int burst = 1, int size = 5);
      return issue(make_write(id, addr, user, cache, len, burst, size));
    endfunction

    // One beat into one half, with the given strobes
    static function cghn_slc_txn issue_partial(int id, addr_t addr, int half, strb_t strb,
                                                  int user = 0, logic [3:0] cache = 4'hf);
      cghn_slc_txn t;
      addr[5] = half[0];
      t = make_write(id, addr, user, cache, 0, 1, 5);
      t.beat_strb[0] = strb;
      return issue(t);
    endfunction

    static task wait_accepted(cghn_slc_txn t, int limit = 20000);
      longint start;
      start = cycle;
      while (!t.accepted) begin
        @(posedge clk);
        if (cycle - start > limit) begin
          fail($sformatf("%s not accepted after %0d cycles", t.name(), limit));
          return;
        end
      end
    endtask

    static task wait_done(cghn_slc_txn t, int limit = 20000);
      longint start;
      start = cycle;
      while (!t.done) begin
        @(posedge clk);
        if (cycle - start > limit) begin
          fail($sformatf("%s not answered after %0d cycles", t.name(), limit));
          return;
        end
      end
    endtask

    static task wait_all(int limit = 100000);
      longint start;
      start = cycle;
      while (!u_master.idle() || rm.live_count() != 0) begin
        @(posedge clk);
        if (cycle - start > limit) begin
          fail($sformatf("%0d requests not answered after %0d cycles", rm.live_count(), limit));
          return;
        end
      end
    endtask

    // Every request answered and the memory port idle for a while
    static task wait_quiet(int limit = 100000);
      longint start;
      wait_all(limit);
      start = cycle;
      while (!(u_mem.quiet() && cycle - u_mem.last_activity > 64 && slc_mem_arvalid !== 1'b1 &&
               slc_mem_awvalid !== 1'b1 && slc_mem_wvalid !== 1'b1)) begin
        @(posedge clk);
        if (cycle - start > limit) begin
          fail("memory port not quiet");
          return;
        end
      end
    endtask

    // A request retires within RETIRE_CYCLES of its last response, and the
    // next one waits that long so that the decisions follow acceptance order
    // with no lock held.
    localparam int RETIRE_CYCLES = 20;

    static task do_read(int id, addr_t addr, int user = 0, logic [3:0] cache = 4'hf,
                           int len = 1, int burst = 1);
      cghn_slc_txn t;
      t = issue_read(id, addr, user, cache, len, burst);
      wait_done(t);
      cycles(RETIRE_CYCLES);
    endtask

    static task do_write(int id, addr_t addr, int user = 0, logic [3:0] cache = 4'hf,
                            int len = 1, int burst = 1);
      cghn_slc_txn t;
      t = issue_write(id, addr, user, cache, len, burst);
      wait_done(t);
      cycles(RETIRE_CYCLES);
    endtask

    static task do_partial(int id, addr_t addr, int half, strb_t strb, int user = 0,
                              logic [3:0] cache = 4'hf);
      cghn_slc_txn t;
      t = issue_partial(id, addr, half, strb, user, cache);
      wait_done(t);
      cycles(RETIRE_CYCLES);
    endtask

    // Predicted write-backs have all come
    static function void check_write_backs();
      if (rm.exact && rm.wb_expected_count() != 0) begin
        foreach (rm.wb_expected[line]) begin
          if (rm.wb_expected[line].size() != 0) fail($sformatf("write-back of line %h did not come",
                                                               line));
        end
      end
    endfunction

    // Every dirty line written back, then memory compared with the model
    static task flush_check();
      wait_quiet();
      check_write_backs();
      rm.exact = 1'b0;
      maint(MAINT_CLEAN);
      wait_quiet();
      rm.check_memory();
    endtask

    // A run that has failed already ends without waiting for the memory port
    // to go quiet, because a fault that keeps the port busy would otherwise
    // hold it to the wait limit while the checkers report every cycle.
    static task pass();
      if (rm.errors == 0) begin
        wait_quiet();
        check_write_backs();
      end
      $display("STATS cycles %0d requests %0d data_checks %0d write_backs %0d mem_reads %0d mem_writes %0d",
               cycle, rm.txn_count, rm.data_checks, rm.wb_checks, rm.mem_reads_seen,
               rm.mem_writes_seen);
      if (rm.errors == 0) begin
        $display("TEST PASSED");
      end else begin
        $display("TEST FAILED: %0d errors, first: %s", rm.errors, rm.first_error);
      end
      $finish;
    endtask

  endclass
