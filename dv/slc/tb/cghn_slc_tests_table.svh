// ============================================================================
// cghn_slc_tests_table.svh : further checks of the request table rows
// ============================================================================

  class slc_table extends slc_directed;

    localparam int CAUSE_CODE_WRITE     = 4;
    localparam int CAUSE_CODE_WRITEBACK = 5;

    // Sets of the tests below
    localparam int HIT_SET   = 60;
    localparam int MISS_SET  = 70;
    localparam int MEM_B_SET = 90;
    localparam int WB_SET    = 100;
    localparam int FILL_SET  = 101;

    // Next unused tag of a test
    static int next_tag;

    static function addr_t fresh_line(int set);
      addr_t line;
      line = line_at(set, next_tag);
      next_tag++;
      return line;
    endfunction

    // Cycle of the last memory B of each line, and the line of each AW ID
    static longint    mem_b_cycle[line_key_t];
    static line_key_t mem_aw_line[int];

    // A B that is taken in the cycle of a new AW of its ID belongs to the
    // older write, so B is looked at before AW.
    static task watch_mem_b();
      forever begin
        @(posedge clk);
        if (mem_slc_bvalid === 1'b1 && slc_mem_bready === 1'b1) begin
          if (mem_aw_line.exists(int'(mem_slc_bid))) begin
            mem_b_cycle[mem_aw_line[int'(mem_slc_bid)]] = cycle;
          end
        end
        if (slc_mem_awvalid === 1'b1 && mem_slc_awready === 1'b1) begin
          mem_aw_line[int'(slc_mem_awid)] = line_of(slc_mem_awaddr);
        end
      end
    endtask

    static task expect_b_after_mem(cghn_slc_txn t);
      if (!mem_b_cycle.exists(t.line)) begin
        fail($sformatf("%s got B in cycle %0d with no memory B of its line", t.name(),
                       t.done_cycle));
      end else if (t.done_cycle <= mem_b_cycle[t.line]) begin
        fail($sformatf("%s got B in cycle %0d, the memory B of its line came in cycle %0d",
                       t.name(), t.done_cycle, mem_b_cycle[t.line]));
      end
    endtask

    // An out-of-range partition, or -1 when every user value is in range
    static function int out_of_range_part();
      return PARTITIONS < 32 ? PARTITIONS : -1;
    endfunction

    // ==========================================================================
    // Hits set the re-reference value to 0
    // ==========================================================================

    // Each set is filled with dirty lines of partition 0 at value 2, the line
    // of way 0 is hit, and WAYS allocations follow. The first takes way 1
    // and ages the hit line to 1, the next replace ways 2 and up, and the
    // last ages the hit line to 2 beside new lines at 3, so it takes way 1
    // again. Only an allocated value of 2 and a hit value of 0 keep the hit
    // line, whose eviction would show as its write-back.
    static task test_table_hit_rereference();
      int kinds;
      start_block();
      enable_parts(1);
      rm.exact = 1'b1;
      kinds = out_of_range_part() < 0 ? 4 : 5;
      for (int kind = 0; kind < kinds; kind++) begin
        int set;
        set = HIT_SET + kind;
        fill_set_dirty(set);

        case (kind)
          0: do_read(2, line_at(set, 0), 0, 4'hf, 1, INCR);
          1: do_write(2, line_at(set, 0) | 40'h20, 0, 4'h0, 1, WRAP);
          2: do_partial(2, line_at(set, 0), 1, random_strobes());
          3: begin
            set_ctrl(1'b0);
            set_part(1, 1'b0, 1'b0, 1'b0);
            do_read(2, line_at(set, 0), 1, 4'h0);
            set_ctrl(1'b1);
          end
          default: do_read(2, line_at(set, 0), out_of_range_part(), 4'h0);
        endcase

        for (int tag = WAYS; tag < 2 * WAYS; tag++) do_read(3, line_at(set, tag));
        do_read(4, line_at(set, 0));
        do_read(4, line_at(set, 2 * WAYS - 1));
      end
      wait_quiet();
      check_write_backs();
      check_part(0);
      check_part(1);
      flush_check();
      pass();
    endtask

    // ==========================================================================
    // Misses that do not allocate leave the set alone
    // ==========================================================================

    // A set full of dirty lines, way 0 hit last, meets every kind of miss
    // that does not allocate. The next allocation must still take way 1,
    // and every other line must still hit.
    static task test_table_miss_keeps_set();
      start_block();
      enable_parts(2);
      rm.exact = 1'b1;
      fill_set_dirty(MISS_SET);
      do_read(2, line_at(MISS_SET, 0));
      next_tag = WAYS + 1;

      // Reads and writes without the allocate hint, and a partial write
      do_read(3, fresh_line(MISS_SET), 0, 4'h0);
      do_write(3, fresh_line(MISS_SET), 0, 4'h7);
      do_partial(3, fresh_line(MISS_SET), 0, random_strobes());

      // Partition off, no write allocation, no ways, limit 0
      set_part(1, 1'b0, 1'b1, 1'b1);
      do_read(3, fresh_line(MISS_SET), 1);
      set_part(1, 1'b1, 1'b1, 1'b0);
      do_write(3, fresh_line(MISS_SET), 1);
      set_part(1, 1'b1, 1'b1, 1'b1, 0);
      do_read(3, fresh_line(MISS_SET), 1);
      set_part(1, 1'b1, 1'b1, 1'b1, -1, 0);
      do_write(3, fresh_line(MISS_SET), 1);

      // Slice off, and a partition out of range
      set_ctrl(1'b0);
      do_read(3, fresh_line(MISS_SET));
      do_write(3, fresh_line(MISS_SET));
      set_ctrl(1'b1);
      if (out_of_range_part() >= 0) do_read(3, fresh_line(MISS_SET), out_of_range_part());

      // The set as before: victim way 1, every other line still held
      do_read(4, line_at(MISS_SET, WAYS));
      for (int way = 0; way < WAYS; way++) begin
        if (way != 1) do_read(5, line_at(MISS_SET, way));
      end
      wait_quiet();
      check_write_backs();
      check_part(0);
      check_part(1);
      flush_check();
      pass();
    endtask

    // ==========================================================================
    // Writes that go to memory answer after the memory B
    // ==========================================================================

    static task write_to_memory(cghn_slc_txn t, bit error);
      if (error) rm.write_error_line[t.line] = 1'b1;
      void'(issue(t));
      wait_done(t);
      cycles(RETIRE_CYCLES);
      rm.write_error_line.delete(t.line);
      expect_b_after_mem(t);
      if (error) check_log(CAUSE_CODE_WRITE, t.id, t.user, addr_of(t.line));
    endtask

    // Full-line writes that may not allocate and partial write misses, each
    // with an OKAY and an error memory B that comes 60 to 80 cycles late
    static task test_table_write_miss_mem_b();
      cghn_slc_txn t;
      start_block();
      enable_parts(1);
      rm.exact = 1'b1;
      u_mem.b_latency_min = 60;
      u_mem.b_latency_max = 80;
      fork
        watch_mem_b();
      join_none
      next_tag = 0;
      for (int round = 0; round < 2; round++) begin
        t = make_write(1, fresh_line(MEM_B_SET), 0, 4'h7);
        write_to_memory(t, round == 1);
        t = make_write(2, fresh_line(MEM_B_SET) | 40'h20, 0, 4'h0, 1, WRAP);
        write_to_memory(t, round == 1);
        t = make_write(3, fresh_line(MEM_B_SET) | 40'h20, 0, 4'hf, 0, INCR);
        t.beat_strb[0] = random_strobes() & ~strb_t'(1);
        write_to_memory(t, round == 1);
        t = make_write(4, fresh_line(MEM_B_SET), 0, 4'hf, 1, INCR);
        t.beat_strb[0] = strb_t'(32'h00ff_ff00);
        t.beat_strb[1] = '0;
        write_to_memory(t, round == 1);
      end
      for (int tag = 0; tag < next_tag; tag++) do_read(5, line_at(MEM_B_SET, tag), 0, 4'h0);
      check_log_count(0);
      check_part(0);
      flush_check();
      pass();
    endtask

    // ==========================================================================
    // Victims of a failed write-back and of a failed fill
    // ==========================================================================

    // A dirty victim whose write-back fails is logged as WRITEBACK with ID
    // and user zero while its request gets OKAY. A failed allocating read
    // still displaces its dirty victim, which is written back, and leaves its
    // way invalid, so the next allocation of the set takes that way.
    static task test_table_victim_errors();
      start_block();
      enable_parts(1);
      rm.exact = 1'b1;

      // Failed victim write-back
      fill_set_dirty(WB_SET);
      rm.write_error_line[line_of(line_at(WB_SET, 0))] = 1'b1;
      do_read(1, line_at(WB_SET, WAYS));
      wait_quiet();
      rm.write_error_line.delete();
      check_write_backs();
      check_log(CAUSE_CODE_WRITEBACK, 0, 0, line_at(WB_SET, 0));
      do_read(2, line_at(WB_SET, 0));
      do_read(2, line_at(WB_SET, WAYS));

      // Failed fill over a dirty victim
      fill_set_dirty(FILL_SET);
      rm.plan_read_error(line_of(line_at(FILL_SET, WAYS)));
      do_read(3, line_at(FILL_SET, WAYS));
      check_part(0);
      wait_quiet();
      check_write_backs();
      check_log(CAUSE_READ, 3, 0, line_at(FILL_SET, WAYS));
      do_read(4, line_at(FILL_SET, 0));
      do_read(4, line_at(FILL_SET, 0));
      do_read(5, line_at(FILL_SET, WAYS));
      do_read(5, line_at(FILL_SET, WAYS));
      check_log_count(0);
      check_part(0);
      flush_check();
      pass();
    endtask

  endclass
