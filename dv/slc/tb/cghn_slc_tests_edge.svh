// ============================================================================
// cghn_slc_tests_edge.svh : walk status polled through the end of a walk
// ============================================================================

  class slc_edge extends slc_corner;

    // ==========================================================================
    // Settings
    // ==========================================================================

    // Registers polled, one a round
    localparam int POLL_MAINT  = 0;
    localparam int POLL_STATUS = 1;
    localparam int POLL_IRQ    = 2;

    // Reads taken after the first one that shows the end
    localparam int POLL_AFTER_END = 8;

    // A quiet walk ends well within this many cycles
    localparam int POLL_LIMIT = 4 * SETS + 2000;

    // Write responses of the walk write-backs, fixed so that both offsets
    // of a round meet the same end cycle
    localparam int POLL_B_LATENCY = 12;

    // Failures reported in full at the end of the run
    localparam int POLL_SHOWN = 6;

    // ==========================================================================
    // Interrupt and reads
    // ==========================================================================

    // The interrupt is high in the cycle after IRQ_STATUS.WALK_DONE is set
    // with its enable, so with WALK_DONE alone enabled it shows WALK_DONE
    // of every cycle.
    static bit     irq_on;
    static bit     irq_at[longint];
    static string  poll_failures[$];
    static int     poll_failed;

    static task irq_monitor();
      fork
        forever begin
          @(posedge clk);
          if (irq_on) irq_at[cycle] = slc_soc_irq === 1'b1;
        end
      join_none
    endtask

    static function bit irq_in(longint at);
      return irq_at.exists(at) && irq_at[at];
    endfunction

    static function void poll_fail(string msg);
      poll_failed++;
      $display("[%0d] POLL %s", cycle, msg);
      if (poll_failures.size() < POLL_SHOWN) poll_failures.push_back(msg);
    endfunction

    // One read in the cycles right after the previous access phase, with no
    // idle cycle between. Called at the clock edge that ends the previous
    // access phase, or at any edge for the first read. Returns the data and
    // the cycle of the access phase.
    static task poll_read(logic [11:0] addr, output logic [31:0] data, output longint at);
      u_apb.apb_slc_psel    <= 1'b1;
      u_apb.apb_slc_penable <= 1'b0;
      u_apb.apb_slc_pwrite  <= 1'b0;
      u_apb.apb_slc_paddr   <= addr;
      @(posedge clk);
      u_apb.apb_slc_penable <= 1'b1;
      do @(posedge clk); while (slc_apb_pready !== 1'b1);
      at   = cycle;
      data = slc_apb_prdata;
      if ($isunknown(data) || slc_apb_pslverr !== 1'b0) begin
        poll_fail($sformatf("read of %h in cycle %0d returned %h with pslverr %b", addr, at, data,
                            slc_apb_pslverr));
      end
    endtask

    static task poll_stop();
      u_apb.apb_slc_psel    <= 1'b0;
      u_apb.apb_slc_penable <= 1'b0;
      @(posedge clk);
    endtask

    static function logic [11:0] poll_addr(int polled);
      case (polled)
        POLL_MAINT:  return REG_MAINT_STATUS;
        POLL_STATUS: return REG_STATUS;
        default:     return REG_IRQ_STATUS;
      endcase
    endfunction

    static function string poll_name(int polled);
      case (polled)
        POLL_MAINT:  return "MAINT_STATUS";
        POLL_STATUS: return "STATUS";
        default:     return "IRQ_STATUS";
      endcase
    endfunction

    // Whether a read shows the walk ended: DONE, WALK_BUSY clear or
    // WALK_DONE
    static function bit poll_ended(int polled, logic [31:0] data);
      case (polled)
        POLL_MAINT:  return data[1];
        POLL_STATUS: return !data[1];
        default:     return data[IRQ_WALK_DONE];
      endcase
    endfunction

    // ==========================================================================
    // Checks of one read
    // ==========================================================================

    // Section 14.3: at the end of the walk BUSY clears and DONE and
    // IRQ_STATUS.WALK_DONE are set, one event. A read may show the state of
    // its access phase or of the cycle before, so a bit that has been seen
    // set is compared with the interrupt of the next cycle, and one seen
    // clear with the interrupt of the access phase.
    static function void poll_check(string what, int polled, int kind, logic [31:0] data,
                                    longint at);
      bit busy;
      bit done;
      case (polled)
        POLL_MAINT: begin
          busy = data[0];
          done = data[1];
          if (busy && done) begin
            poll_fail($sformatf("%s: MAINT_STATUS %h in cycle %0d has BUSY and DONE both set",
                                what, data, at));
          end
          if (!busy && !done) begin
            poll_fail($sformatf("%s: MAINT_STATUS %h in cycle %0d has BUSY and DONE both clear",
                                what, data, at));
          end
          if (data[3:2] != 2'(kind)) begin
            poll_fail($sformatf("%s: MAINT_STATUS %h in cycle %0d has KIND %0d, expected %0d", what,
                                data, at, data[3:2], kind));
          end
          if (done && !irq_in(at + 1)) begin
            poll_fail($sformatf({"%s: MAINT_STATUS %h in cycle %0d has DONE set, and ",
                                 "IRQ_STATUS.WALK_DONE is clear (interrupt low in cycle %0d)"},
                                what, data, at, at + 1));
          end
          if (!done && irq_in(at)) begin
            poll_fail($sformatf({"%s: MAINT_STATUS %h in cycle %0d has DONE clear, and ",
                                 "IRQ_STATUS.WALK_DONE was set (interrupt high in cycle %0d)"},
                                what, data, at, at));
          end
        end
        POLL_STATUS: begin
          busy = data[1];
          if (!data[0]) begin
            poll_fail($sformatf("%s: STATUS %h in cycle %0d has INIT_DONE clear", what, data, at));
          end
          if (!busy && !irq_in(at + 1)) begin
            poll_fail($sformatf({"%s: STATUS %h in cycle %0d has WALK_BUSY clear, and ",
                                 "IRQ_STATUS.WALK_DONE is clear (interrupt low in cycle %0d)"},
                                what, data, at, at + 1));
          end
          if (busy && irq_in(at)) begin
            poll_fail($sformatf({"%s: STATUS %h in cycle %0d has WALK_BUSY set, and ",
                                 "IRQ_STATUS.WALK_DONE was set (interrupt high in cycle %0d)"},
                                what, data, at, at));
          end
        end
        default: begin
          done = data[IRQ_WALK_DONE];
          if (data[IRQ_LOGGED] || data[IRQ_LOST]) begin
            poll_fail($sformatf("%s: IRQ_STATUS %h in cycle %0d has a log cause set", what, data,
                                at));
          end
          if (done && !irq_in(at + 1)) begin
            poll_fail($sformatf("%s: IRQ_STATUS %h in cycle %0d, interrupt low in cycle %0d",
                                what, data, at, at + 1));
          end
          if (!done && irq_in(at)) begin
            poll_fail($sformatf("%s: IRQ_STATUS %h in cycle %0d, interrupt high in cycle %0d",
                                what, data, at, at));
          end
        end
      endcase
    endfunction

    // ==========================================================================
    // One walk
    // ==========================================================================

    // Dirty lines in the first and last sets, so that CLEAN and CLEAN_INVAL
    // end on the write response of a walk write-back
    static task poll_dirty(int part, int round);
      do_write(1, line_at(0, round), part);
      do_write(1, line_at(SETS - 1, round), part);
      do_write(1, line_at(SETS - 1, round + 'h40), part);
      wait_quiet();
      check_write_backs();
    endtask

    // A walk started by a MAINT_CMD write, and reads of one register back to back
    // from offset cycles after its access phase until the walk has ended
    static task poll_walk(int kind, bit part_only, int part, int polled, int offset,
                          string what);
      logic [31:0] data;
      logic [31:0] values[$];
      longint      ats[$];
      longint      command;
      longint      at;
      longint      ended;
      longint      last_open;
      longint      rise;
      int          after;

      // WALK_DONE clear and recorded from here
      reg_write(REG_IRQ_STATUS, 32'h1 << IRQ_WALK_DONE);
      irq_at.delete();
      irq_on = 1'b1;
      rm.walk(kind, part_only, part);
      reg_write(REG_MAINT_CMD, {11'd0, 5'(part), 7'd0, part_only, 6'd0, 2'(kind)});
      command = cycle;
      if (offset != 0) cycles(offset);

      ended     = -1;
      last_open = -1;
      after     = 0;
      while (after < POLL_AFTER_END) begin
        poll_read(poll_addr(polled), data, at);
        values.push_back(data);
        ats.push_back(at);
        if (poll_ended(polled, data)) begin
          if (ended < 0) ended = at;
          after++;
        end else begin
          if (ended >= 0) begin
            poll_fail($sformatf({"%s: %s %h in cycle %0d shows the walk running again, after ",
                                 "the end in cycle %0d"}, what, poll_name(polled), data, at,
                                ended));
          end
          last_open = at;
        end
        if (at - command > POLL_LIMIT) begin
          poll_stop();
          fail($sformatf("%s: the walk has not ended %0d cycles after the command", what,
                         POLL_LIMIT));
          return;
        end
      end
      poll_stop();
      cycles(2);
      irq_on = 1'b0;

      foreach (values[i]) poll_check(what, polled, kind, values[i], ats[i]);
      rise = -1;
      foreach (irq_at[c]) if (irq_at[c] && c > command && (rise < 0 || c < rise)) rise = c;
      $display("%s", $sformatf({"POLL %s: command in cycle %0d, last read before the end ",
                                "%0d, first read of the end %0d, interrupt from %0d"}, what,
                               command, last_open, ended, rise));
      if (rise < 0) poll_fail($sformatf("%s: the interrupt never rose", what));
      wait_quiet();
      check_write_backs();
    endtask

    // ==========================================================================
    // Init walk
    // ==========================================================================

    // The init walk has no busy flag. STATUS is polled from the release of
    // reset: INIT_DONE, once set, stays set, WALK_BUSY stays clear and the
    // interrupt stays low, and the walk registers are left at reset.
    static task poll_init();
      logic [31:0] data;
      longint      at;
      longint      done_at;
      int          after;
      done_at = -1;
      after   = 0;
      reset_release();
      while (after < POLL_AFTER_END) begin
        poll_read(REG_STATUS, data, at);
        if (data[1]) poll_fail($sformatf("init walk: STATUS %h in cycle %0d has WALK_BUSY set",
                                         data, at));
        if (slc_soc_irq !== 1'b0) begin
          poll_fail($sformatf("init walk: interrupt high in cycle %0d", at));
        end
        if (data[0]) begin
          if (done_at < 0) done_at = at;
          after++;
        end else if (done_at >= 0) begin
          poll_fail($sformatf("init walk: STATUS %h in cycle %0d, INIT_DONE fell after cycle %0d",
                              data, at, done_at));
        end
        if (at > POLL_LIMIT) begin
          poll_stop();
          fail("init walk: STATUS.INIT_DONE never set");
          return;
        end
      end
      poll_stop();
      $display("POLL init walk: INIT_DONE first read set in cycle %0d", done_at);
      reg_read(REG_MAINT_STATUS, data);
      if (data != 32'h0) poll_fail($sformatf("init walk: MAINT_STATUS %h after it", data));
      reg_read(REG_IRQ_STATUS, data);
      if (data != 32'h0) poll_fail($sformatf("init walk: IRQ_STATUS %h after it", data));
    endtask

    // ==========================================================================
    // Test
    // ==========================================================================

    typedef struct packed {
      logic [1:0] kind;
      logic       dirty;
      logic       part_only;
      logic [1:0] polled;
      logic       offset;
    } poll_round_t;

    // Every kind of walk with MAINT_STATUS and STATUS polled at both
    // parities of the access phases and IRQ_STATUS at one, then CLEAN and
    // CLEAN_INVAL ending on the write response of a walk write-back, and a
    // partition walk.
    static task test_walk_end_poll();
      int          part;
      poll_round_t plan[$];
      string       scope;
      string       lines;
      irq_monitor();
      poll_init();
      enable_parts(2);
      reg_write(REG_IRQ_ENABLE, 32'h1 << IRQ_WALK_DONE);
      u_mem.b_latency_min = POLL_B_LATENCY;
      u_mem.b_latency_max = POLL_B_LATENCY;
      rm.exact = 1'b1;
      part = 1 % PARTITIONS;

      // Rounds
      for (int kind = MAINT_CLEAN; kind <= MAINT_INVAL; kind++) begin
        for (int polled = POLL_MAINT; polled <= POLL_IRQ; polled++) begin
          for (int offset = 0; offset < (polled == POLL_IRQ ? 1 : 2); offset++) begin
            plan.push_back('{kind: 2'(kind), dirty: 1'b0, part_only: 1'b0, polled: 2'(polled),
                             offset: offset[0]});
          end
        end
      end
      for (int kind = MAINT_CLEAN; kind <= MAINT_CLEAN_INVAL; kind++) begin
        for (int offset = 0; offset < 2; offset++) begin
          plan.push_back('{kind: 2'(kind), dirty: 1'b1, part_only: 1'b0, polled: 2'(POLL_MAINT),
                           offset: offset[0]});
        end
      end
      plan.push_back('{kind: 2'(MAINT_CLEAN_INVAL), dirty: 1'b1, part_only: 1'b1,
                       polled: 2'(POLL_MAINT), offset: 1'b0});

      // Each walk is bounded by its own limit, so the run may outlast the
      // default watchdog at the larger builds.
      if (watchdog_cycles < cycle + longint'(plan.size() + 2) * POLL_LIMIT) begin
        watchdog_cycles = cycle + longint'(plan.size() + 2) * POLL_LIMIT;
      end

      foreach (plan[round]) begin
        poll_round_t step;
        step  = plan[round];
        scope = step.part_only ? $sformatf("partition %0d", part) : "slice";
        lines = "quiet";
        if (step.dirty) lines = "dirty lines";
        if (step.dirty) poll_dirty(step.part_only ? part : 0, round);
        poll_walk(int'(step.kind), step.part_only, step.part_only ? part : 0, int'(step.polled),
                  int'(step.offset),
                  $sformatf("walk %0d (kind %0d of the %s, %s, %s, offset %0d)", round,
                            step.kind, scope, lines, poll_name(int'(step.polled)),
                            step.offset));
      end

      if (poll_failed != 0) begin
        string text;
        foreach (poll_failures[i]) text = {text, i == 0 ? "" : "; ", poll_failures[i]};
        fail($sformatf("%0d failed checks of the walk status, the first %0d: %s", poll_failed,
                       poll_failures.size(), text));
      end
      rm.exact = 1'b0;
      flush_check();
      pass();
    endtask

  endclass
