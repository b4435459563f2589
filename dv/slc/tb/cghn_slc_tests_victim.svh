// ============================================================================
// cghn_slc_tests_victim.svh : victim choice against a pending write hit
// ============================================================================

  class slc_victim extends slc_corner;

    // ==========================================================================
    // Victim behind a partial write hit
    // ==========================================================================

    // Partition 1 may take only the last way of a set, so once a partial write
    // has hit its line there the hit's lock is all that keeps a miss of the
    // same partition and set from taking that way. Read hits of other sets of
    // the same data bank are issued just ahead of the partial write, so that
    // its merge read and write queue behind them while the miss decides. The
    // miss follows the partial write at distances of 0 to 39 cycles, as a
    // read or as a full-line write. A miss that meets the live hit must not
    // allocate. One that decides after the hit has retired evicts the line,
    // and its write-back must carry the partial write's bytes. A read
    // accepted in the cycle of the partial write takes effect first, so it
    // evicts the line and the partial write misses.
    localparam int PENDING_SET       = 29;
    localparam int PENDING_FILLERS   = 6;
    localparam int PENDING_DISTANCES = 40;

    static function addr_t pending_filler(int index);
      return line_at(PENDING_SET + BANKS * (index + 1), 0);
    endfunction

    // The hot line in the last way, dirty, with no request of it live
    static task pending_restore(addr_t line);
      do_read(1, line, 1);
      do_write(1, line, 1);
    endtask

    static task test_victim_pending_write();
      addr_t       line;
      cghn_slc_txn partial;
      cghn_slc_txn miss;
      cghn_slc_txn again;
      cghn_slc_txn filler;
      int          met;
      int          after;
      start_block();
      set_ctrl(1'b1);
      set_part(0, 1'b1, 1'b1, 1'b1, (longint'(1) << (WAYS - 1)) - 1);
      set_part(1, 1'b1, 1'b1, 1'b1, longint'(1) << (WAYS - 1));
      line = line_at(PENDING_SET, 0);

      // Fillers of partition 0 in the hot line's bank
      for (int f = 0; f < PENDING_FILLERS; f++) do_read(2, pending_filler(f));
      pending_restore(line);

      met   = 0;
      after = 0;
      for (int kind = 0; kind < 2; kind++) begin
        for (int distance = 0; distance < PENDING_DISTANCES; distance++) begin
          addr_t other;
          other = line_at(PENDING_SET, 1 + kind * PENDING_DISTANCES + distance);

          // Bank load, the partial write hit, then the miss
          for (int f = 0; f < PENDING_FILLERS; f++) begin
            filler = issue_read(f % 4, pending_filler(f));
          end
          wait_accepted(filler);
          partial = issue_partial(4, line, $urandom_range(1), random_strobes(), 1);
          cycles(distance);
          if (kind == 0) miss = issue_read(5, other, 1);
          else miss = issue_write(5, other, 1);
          wait_done(partial);
          wait_done(miss);
          wait_all();
          cycles(RETIRE_CYCLES);

          // A miss that allocated hits now, one that met the lock misses
          again = issue_read(6, other, 1);
          wait_done(again);
          cycles(RETIRE_CYCLES);
          if (again.mem_reads == 0) after++;
          else met++;

          // The hot line holds the partial write either way
          do_read(7, line, 1);
          pending_restore(line);
        end
      end

      $display("VICTIM_PENDING rounds %0d met %0d after %0d", 2 * PENDING_DISTANCES, met, after);
      if (met == 0) fail("no miss met the partial write hit while it was live");
      flush_check();
      pass();
    endtask

  endclass
