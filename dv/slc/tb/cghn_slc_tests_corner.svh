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

  endclass
