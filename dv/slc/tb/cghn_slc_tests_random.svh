// ============================================================================
// cghn_slc_tests_random.svh : random traffic tests of the slice
// ============================================================================

  class slc_random extends slc_directed;

    // ==========================================================================
    // Traffic
    // ==========================================================================

    static addr_t pool[$];
    static bit    traffic_stop;
    static int    traffic_ids      = 6;
    static int    traffic_live     = 24;
    static int    refuse_pct       = 6;
    static int    write_pct        = 40;
    static int    full_pct         = 50;
    static int    other_user_pct   = 10;

    // Lines in a few sets, more tags than ways in each, and some spread wide
    static function void make_pool(int sets, int tags, int spread);
      pool.delete();
      for (int s = 0; s < sets; s++) begin
        int set;
        set = $urandom_range(SETS - 1);
        for (int tag = 0; tag < tags; tag++) pool.push_back(slice_addr(set, 'h200 + tag));
      end
      for (int i = 0; i < spread; i++) begin
        pool.push_back(slice_addr($urandom_range(SETS - 1), $urandom_range(1, 'hfff)));
      end
    endfunction

    static function cghn_slc_txn random_request();
      cghn_slc_txn t;
      addr_t       addr;
      bit          write;
      int          id;
      int          user;
      int          len;
      int          size;
      int          burst;
      id    = $urandom_range(traffic_ids - 1);
      addr  = pool[$urandom_range(pool.size() - 1)];
      write = $urandom_range(99) < write_pct;
      user  = $urandom_range(99) < other_user_pct ? $urandom_range(31) :
          $urandom_range(PARTITIONS - 1);
      size  = 5;
      case ($urandom_range(2))
        0: begin
          len   = 0;
          burst = 1;
          addr[5:0] = 6'($urandom);
        end
        1: begin
          len   = 1;
          burst = 1;
        end
        default: begin
          len   = 1;
          burst = 2;
          addr[5] = 1'($urandom);
        end
      endcase
      if ($urandom_range(99) < refuse_pct) begin
        case ($urandom_range(6))
          0: addr[IL_LSB+:IL_W] = strap + 2'($urandom_range(1, 3));
          1: size = $urandom_range(0, 4);
          2: len = $urandom_range(2, 5);
          3: burst = 0;
          4: burst = 3;
          5: begin
            burst = 2;
            len   = 0;
          end
          default: begin
            burst = 1;
            len   = 1;
            addr[5] = 1'b1;
          end
        endcase
      end
      if (!write) return make_read(id, addr, user, 4'($urandom), len, burst, size);
      t = make_write(id, addr, user, 4'($urandom), len, burst, size);
      if ($urandom_range(99) >= full_pct) begin
        for (int b = 0; b <= len; b++) t.beat_strb[b] = random_strobes();
      end
      return t;
    endfunction

    static task random_traffic(int ops);
      for (int op = 0; op < ops && !traffic_stop; op++) begin
        while (rm.live_count() + u_master.ar_q.size() + u_master.aw_q.size() >= traffic_live &&
               !traffic_stop) begin
          @(posedge clk);
        end
        if (traffic_stop) break;
        void'(issue(random_request()));
        if ($urandom_range(3) == 0) cycles($urandom_range(1, 4));
        else if ($urandom_range(1) == 0) @(posedge clk);
      end
    endtask

    // Partition table at random, the limits remembered for the checks
    static longint part_limit_set[32];

    static task random_partitions();
      set_ctrl($urandom_range(9) != 0);
      for (int p = 0; p < PARTITIONS; p++) begin
        longint mask;
        longint limit;
        mask  = $urandom_range(9) == 0 ? 0 : (longint'($urandom) & ((longint'(1) << WAYS) - 1));
        if (mask == 0 && $urandom_range(1) == 0) mask = (longint'(1) << WAYS) - 1;
        limit = $urandom_range(3) == 0 ? $urandom_range(0, 12) : LINES;
        part_limit_set[p] = limit;
        set_part(p, $urandom_range(4) != 0, $urandom_range(3) != 0, $urandom_range(3) != 0, mask,
                 limit);
      end
    endtask

    static task random_knobs();
      u_master.ar_gap_pct  = $urandom_range(0, 40);
      u_master.aw_gap_pct  = $urandom_range(0, 40);
      u_master.w_gap_pct   = $urandom_range(0, 40);
      u_master.r_ready_pct = $urandom_range(40, 100);
      u_master.b_ready_pct = $urandom_range(40, 100);
      u_master.w_early     = $urandom_range(1);
      u_mem.latency_min    = $urandom_range(2, 10);
      u_mem.latency_max    = $urandom_range(20, 60);
      u_mem.b_latency_min  = $urandom_range(2, 10);
      u_mem.b_latency_max  = $urandom_range(20, 60);
      u_mem.ar_ready_pct   = $urandom_range(50, 100);
      u_mem.aw_ready_pct   = $urandom_range(50, 100);
      u_mem.w_ready_pct    = $urandom_range(50, 100);
      u_mem.r_valid_pct    = $urandom_range(50, 100);
      u_mem.b_valid_pct    = $urandom_range(50, 100);
      u_mem.interleave     = $urandom_range(1);
    endtask

    // Occupancy stays within every limit
    static task check_limits();
      for (int p = 0; p < PARTITIONS; p++) begin
        logic [31:0] occupancy;
        reg_read(part_reg(p, PART_OCC), occupancy);
        if (occupancy > part_limit_set[p]) begin
          fail($sformatf("partition %0d holds %0d lines, its limit is %0d", p, occupancy,
                         part_limit_set[p]));
        end
      end
    endtask

    // One hit or miss for each served request of an in-range partition
    static task check_counts();
      int served[32];
      foreach (rm.txns[i]) begin
        if (rm.txns[i].accepted && !rm.txns[i].abandoned && rm.txns[i].refuse == AXI_OKAY &&
            rm.txns[i].user < PARTITIONS) begin
          served[rm.txns[i].user]++;
        end
      end
      for (int p = 0; p < PARTITIONS; p++) begin
        logic [31:0] hits;
        logic [31:0] misses;
        reg_read(part_reg(p, PART_HITS), hits);
        reg_read(part_reg(p, PART_MISSES), misses);
        if (hits + misses != served[p]) begin
          fail($sformatf("partition %0d counted %0d hits and %0d misses for %0d served requests", p,
                         hits, misses, served[p]));
        end
      end
    endtask

    // Every occupancy falls to zero when the slice is invalidated
    static task check_empty();
      maint(MAINT_INVAL);
      for (int p = 0; p < PARTITIONS; p++) begin
        reg_expect(part_reg(p, PART_OCC), 32'h0, $sformatf("occupancy of partition %0d after INVAL", p));
      end
    endtask

    // ==========================================================================
    // Tests
    // ==========================================================================

    static task test_random_mix();
      int ops;
      start_block();
      if (!$value$plusargs("ops=%d", ops)) ops = 1500;
      make_pool(3, WAYS + 4, 24);
      random_partitions();
      random_knobs();
      u_mem.rresp_error_pct = 2;
      u_mem.bresp_error_pct = 2;
      random_traffic(ops);
      wait_all();
      check_limits();

      // A second phase with the table changed under traffic
      fork
        random_traffic(ops / 3);
        random_partitions();
      join
      wait_all();
      u_mem.rresp_error_pct = 0;
      u_mem.bresp_error_pct = 0;
      check_counts();
      flush_check();
      check_empty();
      pass();
    endtask

    // Bytes of every pool line that an INVAL walk may drop
    static function void forget_pool();
      foreach (pool[i]) rm.forget(line_of(pool[i]));
    endfunction

    static task random_walks(int count);
      for (int i = 0; i < count; i++) begin
        int kind;
        bit part_only;
        int part;
        kind      = $urandom_range(MAINT_CLEAN, MAINT_INVAL);
        part_only = $urandom_range(1);
        part      = $urandom_range(PARTITIONS - 1);
        cycles($urandom_range(100, 1500));
        if ($urandom_range(1) == 0) random_partitions();
        rm.wb_any_prefix = 1'b1;
        rm.inval_walk = kind == MAINT_INVAL;
        if (rm.inval_walk) forget_pool();
        $display("[%0d] walk kind %0d part_only %0d part %0d", cycle, kind, part_only, part);
        maint(kind, part_only, part);
        $display("[%0d] walk done", cycle);
        if (rm.inval_walk) forget_pool();
        rm.inval_walk = 1'b0;
      end
    endtask

    // Walks of every kind and scope under random traffic
    static task test_random_walks();
      int ops;
      start_block();
      if (!$value$plusargs("ops=%d", ops)) ops = 1500;
      make_pool(3, WAYS + 4, 24);
      random_partitions();
      random_knobs();
      u_mem.rresp_error_pct = 1;
      u_mem.bresp_error_pct = 1;
      fork
        random_traffic(ops);
        random_walks(4);
      join
      wait_all();
      u_mem.rresp_error_pct = 0;
      u_mem.bresp_error_pct = 0;
      check_counts();
      flush_check();
      check_empty();
      pass();
    endtask

    // Few lines, few IDs and a full tracker, so that most requests meet
    static task test_random_hot();
      int ops;
      start_block();
      if (!$value$plusargs("ops=%d", ops)) ops = 1500;
      make_pool(1, WAYS + 2, 4);
      traffic_ids  = 3;
      traffic_live = TRK_DEPTH + 8;
      refuse_pct   = 10;
      random_partitions();
      random_knobs();
      u_mem.rresp_error_pct = 3;
      u_mem.bresp_error_pct = 3;
      random_traffic(ops);
      wait_all();
      check_limits();
      u_mem.rresp_error_pct = 0;
      u_mem.bresp_error_pct = 0;
      check_counts();
      flush_check();
      check_empty();
      pass();
    endtask

    static task test_reset_mid_traffic();
      start_block();
      make_pool(3, WAYS + 4, 16);
      enable_parts(PARTITIONS);
      random_knobs();
      fork
        random_traffic(100000);
      join_none
      cycles($urandom_range(300, 800));
      traffic_stop = 1'b1;
      reset_pulse($urandom_range(1, 6));
      traffic_stop = 1'b0;
      wait_init();
      enable_parts(PARTITIONS);
      random_traffic(400);
      wait_all();
      flush_check();
      pass();
    endtask

  endclass
