// ============================================================================
// cghn_slc_ref_model.sv : transaction-level reference model of the slice
// ============================================================================

package cghn_slc_ref_pkg;

  import cghn_slc_pkg::*;
  import cghn_slc_tb_pkg::*;

  // ==========================================================================
  // One upstream request
  // ==========================================================================

  class cghn_slc_txn;

    int          index;
    bit          write;
    int          id;
    addr_t       addr;
    int          len;
    int          size;
    int          burst;
    logic [3:0]  cache;
    int          user;
    line_key_t   line;
    logic [1:0]  refuse;
    bit          full;
    data_t       beat_data[];
    strb_t       beat_strb[];
    line_value_t wdata;
    line_mask_t  wmask;

    // Progress at the port
    bit          accepted;
    longint      seq;
    longint      accept_cycle;
    longint      first_cycle;
    longint      done_cycle;
    int          beats;
    bit          done;
    bit          abandoned;

    // Memory traffic of its own, and whether the data may be checked
    int          mem_reads;
    int          mem_writes;
    bit          mem_error;
    bit          failed;
    bit          relaxed;

    // Outcome that the tag model predicts at acceptance
    bit          predicted;
    bit          pred_hit;
    bit          pred_mem;

    function new();
      accept_cycle = -1;
      first_cycle  = -1;
      done_cycle   = -1;
    endfunction

    // Half of the line that beat b carries
    function int beat_half(int b);
      int first;
      first = (burst == int'(AXI_BURST_INCR) && len == 1) ? 0 : int'(addr[5]);
      return (b % 2 == 0) ? first : 1 - first;
    endfunction

    function string name();
      return $sformatf("%s %0d (id %0d addr %h len %0d size %0d burst %0d user %0d cache %h)",
                       write ? "write" : "read", index, id, addr, len, size, burst, user, cache);
    endfunction

  endclass

  // An event in the history of a line: a write, or the loss of its value
  typedef struct {
    bit     forget;
    int     txn;
    longint seq;
  } hist_t;

  // One way of the tag model
  typedef struct {
    bit     valid;
    bit     dirty;
    longint tag;
    int     part;
    int     rrpv;
  } model_way_t;

  typedef struct {
    line_value_t value;
    line_mask_t  known;
  } wb_expect_t;

  localparam int MAX_PARTS = 32;

  // ==========================================================================
  // Model
  // ==========================================================================

  class cghn_slc_ref_model;

    int          errors;
    string       first_error;

    cghn_slc_txn txns[int];
    int          txn_count;
    longint      seq_next;

    // Requests in acceptance order per ID, and the read burst being returned
    int          read_q [int][$];
    int          write_q[int][$];
    int          r_current;

    // Line values: a base, then the writes and losses in acceptance order
    hist_t       hist      [line_key_t][$];
    line_value_t base      [line_key_t];
    line_mask_t  base_known[line_key_t];

    // Memory contents, which the memory model reads and writes
    line_value_t mem[line_key_t];

    // Planned memory errors by line
    int          read_error_plan[line_key_t];
    int          read_error_pred[line_key_t];
    bit          write_error_line[line_key_t];

    // Tag model, used where the order of decisions is the acceptance order
    bit          exact;
    model_way_t  ways[int];
    bit          locked_line[line_key_t];
    wb_expect_t  wb_expected[line_key_t][$];
    bit          ctrl_enable;
    bit          part_enable[MAX_PARTS];
    bit          part_ralloc[MAX_PARTS];
    bit          part_walloc[MAX_PARTS];
    longint      part_ways  [MAX_PARTS];
    longint      part_limit [MAX_PARTS];
    longint      part_occ   [MAX_PARTS];
    longint      part_hits  [MAX_PARTS];
    longint      part_misses[MAX_PARTS];

    // A walk under traffic may copy a line out before a write that hit it,
    // and an INVAL walk may drop the data of a write accepted while it runs
    bit          wb_any_prefix;
    bit          inval_walk;

    // Counts
    int          data_checks;
    int          wb_checks;
    int          mem_reads_seen;
    int          mem_writes_seen;

    function new();
      r_current = -1;
      reset_tags();
    endfunction

    function void fail(string msg);
      errors++;
      if (errors == 1) first_error = msg;
      $error("[%0d] %s", cycle, msg);
    endfunction

    // ========================================================================
    // Requests
    // ========================================================================

    // Refusal of a form, by the upstream rules
    function logic [1:0] form_resp(addr_t addr, int len, int size, int burst);
      if (addr[IL_LSB+:IL_W] != strap) return AXI_DECERR;
      if (size != int'(AXI_SIZE_32) || len > 1) return AXI_SLVERR;
      if (burst == int'(AXI_BURST_INCR)) return (len == 1 && addr[5]) ? AXI_SLVERR : AXI_OKAY;
      if (burst == int'(AXI_BURST_WRAP)) begin
        return (len == 0 || addr[4:0] != 0) ? AXI_SLVERR : AXI_OKAY;
      end
      return AXI_SLVERR;
    endfunction

    function cghn_slc_txn new_txn(bit write, int id, addr_t addr, int len, int size, int burst,
                                  logic [3:0] cache, int user);
      cghn_slc_txn t;
      t = new();
      t.index  = txn_count++;
      t.write  = write;
      t.id     = id;
      t.addr   = addr;
      t.len    = len;
      t.size   = size;
      t.burst  = burst;
      t.cache  = cache;
      t.user   = user;
      t.line   = line_of(addr);
      t.refuse = form_resp(addr, len, size, burst);
      t.wdata  = '0;
      t.wmask  = '0;
      t.beat_data = new[write ? len + 1 : 0];
      t.beat_strb = new[write ? len + 1 : 0];
      txns[t.index] = t;
      return t;
    endfunction

    // Bytes of the line a write gives, once its beats are set
    function void set_write_bytes(cghn_slc_txn t);
      t.wdata = '0;
      t.wmask = '0;
      t.full  = 1'b0;
      if (t.refuse != AXI_OKAY) return;
      for (int b = 0; b <= t.len; b++) begin
        int half;
        half = t.beat_half(b);
        for (int i = 0; i < STRB_W; i++) begin
          if (t.beat_strb[b][i]) begin
            t.wdata[half*DATA_W+i*8+:8] = t.beat_data[b][i*8+:8];
            t.wmask[half*STRB_W+i] = 1'b1;
          end
        end
      end
      t.full = t.len == 1 && t.beat_strb[0] == '1 && t.beat_strb[1] == '1;
    endfunction

    function void accept(int index);
      cghn_slc_txn t;
      t = txns[index];
      t.accepted     = 1'b1;
      t.seq          = seq_next++;
      t.accept_cycle = cycle;
      if (t.write) write_q[t.id].push_back(index);
      else read_q[t.id].push_back(index);
      if (t.refuse != AXI_OKAY) return;
      hist[t.line].push_back('{forget: 1'b0, txn: index, seq: t.seq});
      if (exact) predict(t);
      if (inval_walk && t.write) forget(t.line);
    endfunction

    function void w_beat(int index);
      cghn_slc_txn t;
      t = txns[index];
      if (!t.accepted) fail($sformatf("W beat of %s taken before its AW", t.name()));
      t.beats++;
    endfunction

    // ========================================================================
    // Line values
    // ========================================================================

    function line_value_t mem_value(line_key_t line);
      return mem.exists(line) ? mem[line] : initial_data(line);
    endfunction

    // Value of a line as a request of acceptance number seq sees it, and the
    // bytes of it that are known. A negative seq takes the whole history.
    function void golden(line_key_t line, longint seq, output line_value_t value,
                         output line_mask_t known);
      value = base.exists(line) ? base[line] : initial_data(line);
      known = base.exists(line) ? base_known[line] : '1;
      if (!hist.exists(line)) return;
      foreach (hist[line][i]) begin
        hist_t entry;
        entry = hist[line][i];
        if (seq >= 0 && entry.seq >= seq) break;
        apply(entry, value, known);
      end
    endfunction

    function void apply(hist_t entry, inout line_value_t value, inout line_mask_t known);
      cghn_slc_txn t;
      if (entry.forget) begin
        known = '0;
        return;
      end
      t = txns[entry.txn];
      if (!t.write || t.failed || t.abandoned) return;
      value = merge_bytes(value, t.wdata, t.wmask);
      known |= t.wmask;
    endfunction

    // Oldest request of a line that has not ended
    function int line_head(line_key_t line);
      if (!hist.exists(line)) return -1;
      foreach (hist[line][i]) begin
        cghn_slc_txn t;
        if (hist[line][i].forget) continue;
        t = txns[hist[line][i].txn];
        if (!t.done && !t.abandoned) return t.index;
      end
      return -1;
    endfunction

    // ========================================================================
    // Upstream responses
    // ========================================================================

    function void r_beat(int id, data_t data, logic [1:0] resp, logic last);
      cghn_slc_txn t;
      logic [1:0]  expect_resp;
      int          b;
      if (r_current >= 0) begin
        t = txns[r_current];
        if (t.id != id) begin
          fail($sformatf("R beat of ID %0d inside the burst of %s", id, t.name()));
          return;
        end
      end else begin
        if (!read_q.exists(id) || read_q[id].size() == 0) begin
          fail($sformatf("R beat of ID %0d with no read of that ID waiting", id));
          return;
        end
        t = txns[read_q[id][0]];
        r_current = t.index;
      end
      b = t.beats;
      if (b == 0) t.first_cycle = cycle;
      expect_resp = t.refuse != AXI_OKAY ? t.refuse : (t.mem_error ? AXI_SLVERR : AXI_OKAY);
      if (resp !== expect_resp) begin
        fail($sformatf("%s beat %0d RRESP %s, expected %s", t.name(), b, resp_name(resp),
                       resp_name(expect_resp)));
      end else if (expect_resp != AXI_OKAY) begin
        if (data !== '0) fail($sformatf("%s beat %0d error data %h is not zero", t.name(), b, data));
      end else if (!t.relaxed) begin
        line_value_t value;
        line_mask_t  known;
        int          half;
        half = t.beat_half(b);
        golden(t.line, t.seq, value, known);
        for (int i = 0; i < STRB_W; i++) begin
          if (known[half*STRB_W+i] && data[i*8+:8] !== value[half*DATA_W+i*8+:8]) begin
            fail($sformatf("%s beat %0d half %0d data %h, expected %h", t.name(), b, half, data,
                           value[half*DATA_W+:DATA_W]));
            break;
          end
        end
        data_checks++;
      end
      if (last !== (b == t.len)) begin
        fail($sformatf("%s beat %0d of %0d RLAST %b", t.name(), b, t.len + 1, last));
      end
      t.beats++;
      if (b == t.len) begin
        t.done       = 1'b1;
        t.done_cycle = cycle;
        void'(read_q[id].pop_front());
        r_current = -1;
        if (t.predicted && t.pred_mem != (t.mem_reads != 0)) begin
          fail($sformatf("%s predicted a %s, and it read memory %0d times", t.name(),
                         t.pred_hit ? "hit" : "miss", t.mem_reads));
        end
        if (t.mem_reads > 1) fail($sformatf("%s read memory %0d times", t.name(), t.mem_reads));
      end
    endfunction

    function void b_resp(int id, logic [1:0] resp);
      cghn_slc_txn t;
      logic [1:0]  expect_resp;
      if (!write_q.exists(id) || write_q[id].size() == 0) begin
        fail($sformatf("B of ID %0d with no write of that ID waiting", id));
        return;
      end
      t = txns[write_q[id].pop_front()];
      if (t.beats != t.len + 1) begin
        fail($sformatf("%s got B after %0d of its %0d W beats", t.name(), t.beats, t.len + 1));
      end
      expect_resp = t.refuse != AXI_OKAY ? t.refuse : (t.mem_error ? AXI_SLVERR : AXI_OKAY);
      if (resp !== expect_resp) begin
        fail($sformatf("%s BRESP %s, expected %s", t.name(), resp_name(resp),
                       resp_name(expect_resp)));
      end
      t.done       = 1'b1;
      t.done_cycle = cycle;
      t.first_cycle = cycle;
      if (t.predicted && t.pred_mem != (t.mem_writes != 0)) begin
        fail($sformatf("%s predicted %s, and it wrote memory %0d times", t.name(),
                       t.pred_hit ? "a hit" : (t.pred_mem ? "a memory write" : "an allocation"),
                       t.mem_writes));
      end
      if (t.mem_writes > 1) fail($sformatf("%s wrote memory %0d times", t.name(), t.mem_writes));
    endfunction

    // ========================================================================
    // Memory traffic
    // ========================================================================

    // The request a memory read of a line is made for
    function int mem_read_owner(line_key_t line);
      int head;
      mem_reads_seen++;
      head = line_head(line);
      if (head < 0 || txns[head].write || txns[head].mem_reads != 0) begin
        fail($sformatf("memory read of line %h, whose oldest live request is %s", line,
                       head < 0 ? "none" : txns[head].name()));
        return -1;
      end
      if (txns[head].predicted && !txns[head].pred_mem) begin
        fail($sformatf("%s predicted a hit, and it read memory", txns[head].name()));
      end
      txns[head].mem_reads++;
      return head;
    endfunction

    function bit take_read_error(line_key_t line);
      if (read_error_plan.exists(line) && read_error_plan[line] > 0) begin
        read_error_plan[line]--;
        return 1'b1;
      end
      return 1'b0;
    endfunction

    function void plan_read_error(line_key_t line, int count = 1);
      read_error_plan[line] += count;
      read_error_pred[line] += count;
    endfunction

    function void mem_read_result(int owner, bit error);
      if (owner >= 0 && error) txns[owner].mem_error = 1'b1;
    endfunction

    // One write of a line, as the memory took it. Returns nothing; the
    // memory model applies it when it is not an error.
    function void mem_write(line_key_t line, line_value_t data, line_mask_t strb, bit error);
      int          head;
      cghn_slc_txn t;
      mem_writes_seen++;
      head = line_head(line);
      t = head >= 0 ? txns[head] : null;
      if (strb != '1 || (t != null && t.write && t.full && t.mem_writes == 0 &&
                         data == t.wdata)) begin
        if (t == null || !t.write || t.mem_writes != 0) begin
          fail($sformatf("memory write of line %h with strobes %h, whose oldest live request is %s",
                         line, strb, t == null ? "none" : t.name()));
          return;
        end
        if (strb != t.wmask || !equal_on(data, t.wdata, t.wmask)) begin
          fail($sformatf("memory write of %s: strobes %h data %h, expected %h %h", t.name(), strb,
                         data, t.wmask, t.wdata));
        end
        if (t.predicted && !t.pred_mem) begin
          fail($sformatf("%s predicted %s, and it wrote memory", t.name(),
                         t.pred_hit ? "a hit" : "an allocation"));
        end
        t.mem_writes++;
        if (error) begin
          t.mem_error = 1'b1;
          t.failed    = 1'b1;
        end
      end else begin
        write_back(line, data, error);
      end
      if (!error) mem[line] = merge_bytes(mem_value(line), data, strb);
    endfunction

    function void write_back(line_key_t line, line_value_t data, bit error);
      line_value_t value;
      line_mask_t  known;
      wb_checks++;
      if (exact) begin
        wb_expect_t expect_wb;
        if (!wb_expected.exists(line) || wb_expected[line].size() == 0) begin
          fail($sformatf("write-back of line %h, none expected", line));
        end else begin
          expect_wb = wb_expected[line].pop_front();
          if (!equal_on(data, expect_wb.value, expect_wb.known)) begin
            fail($sformatf("write-back of line %h data %h, expected %h", line, data,
                           expect_wb.value));
          end
        end
      end else if (!wb_value_ok(line, data)) begin
        golden(line, -1, value, known);
        fail($sformatf("write-back of line %h data %h matches no value of its history, last %h",
                       line, data, value));
        dump_history(line);
      end
      if (error) forget(line);
    endfunction

    // Data written back must hold every write that has ended, and may hold
    // later ones.
    function bit wb_value_ok(line_key_t line, line_value_t data);
      line_value_t value;
      line_mask_t  known;
      int          first;
      value = base.exists(line) ? base[line] : initial_data(line);
      known = base.exists(line) ? base_known[line] : '1;
      first = 0;
      if (hist.exists(line) && !wb_any_prefix) begin
        foreach (hist[line][i]) begin
          if (!hist[line][i].forget && txns[hist[line][i].txn].done) first = i + 1;
        end
      end
      if ((first == 0 || reallocated(line, 0)) && equal_on(data, value, known)) return 1'b1;
      if (!hist.exists(line)) return 1'b0;
      foreach (hist[line][i]) begin
        apply(hist[line][i], value, known);
        if ((i + 1 >= first || reallocated(line, i + 1)) && equal_on(data, value, known)) begin
          return 1'b1;
        end
      end
      return 1'b0;
    endfunction

    // A victim write-back may lack a write that ended before it, when that
    // write was a full-line write that missed because the line had already
    // been evicted, and allocated the line again. Every later write then went
    // to the new copy.
    function bit reallocated(line_key_t line, int position);
      cghn_slc_txn t;
      if (!hist.exists(line) || position >= hist[line].size()) return 1'b0;
      if (hist[line][position].forget) return 1'b0;
      t = txns[hist[line][position].txn];
      return t.write && t.full;
    endfunction

    function void dump_history(line_key_t line);
      line_value_t value;
      line_mask_t  known;
      value = base.exists(line) ? base[line] : initial_data(line);
      known = base.exists(line) ? base_known[line] : '1;
      $display("  base %h", value);
      if (!hist.exists(line)) return;
      foreach (hist[line][i]) begin
        apply(hist[line][i], value, known);
        if (hist[line][i].forget) begin
          $display("  seq %0d value lost", hist[line][i].seq);
        end else if (txns[hist[line][i].txn].write) begin
          cghn_slc_txn t;
          t = txns[hist[line][i].txn];
          $display("  seq %0d %s accepted %0d done %0d failed %0d mask %h then %h", t.seq, t.name(),
                   t.accept_cycle, t.done_cycle, t.failed, t.wmask, value);
        end
      end
    endfunction

    // A write-back failed: the line's value is unknown from now, and reads
    // not yet answered are not compared.
    function void forget(line_key_t line);
      hist[line].push_back('{forget: 1'b1, txn: -1, seq: seq_next++});
      foreach (txns[i]) begin
        if (txns[i].line == line && !txns[i].write && !txns[i].done) txns[i].relaxed = 1'b1;
      end
    endfunction

    // ========================================================================
    // Tag model
    // ========================================================================

    function void reset_tags();
      ways.delete();
      locked_line.delete();
      wb_expected.delete();
      ctrl_enable = 1'b0;
      for (int p = 0; p < MAX_PARTS; p++) begin
        part_enable[p] = 1'b0;
        part_ralloc[p] = 1'b0;
        part_walloc[p] = 1'b0;
        part_ways[p]   = (longint'(1) << WAYS) - 1;
        part_limit[p]  = LINES;
        part_occ[p]    = 0;
        part_hits[p]   = 0;
        part_misses[p] = 0;
      end
    endfunction

    function model_way_t way_at(int set, int way);
      model_way_t entry;
      if (ways.exists(set * WAYS + way)) return ways[set*WAYS+way];
      entry = '{valid: 1'b0, dirty: 1'b0, tag: 0, part: 0, rrpv: 0};
      return entry;
    endfunction

    function line_key_t way_line(int set, int way);
      model_way_t entry;
      entry = way_at(set, way);
      return line_of(slice_addr(set, entry.tag));
    endfunction

    function int lookup(line_key_t line);
      int set;
      set = set_of_line(line);
      for (int w = 0; w < WAYS; w++) begin
        model_way_t entry;
        entry = way_at(set, w);
        if (entry.valid && entry.tag == tag_of_line(line)) return w;
      end
      return -1;
    endfunction

    // Victim of an allocation of partition part in a set, or -1
    function int victim(int set, int part);
      longint cand;
      longint valid;
      longint owned;
      int     highest;
      int     pick;
      valid = 0;
      owned = 0;
      cand  = part_ways[part];
      for (int w = 0; w < WAYS; w++) begin
        model_way_t entry;
        entry = way_at(set, w);
        if (entry.valid) valid |= longint'(1) << w;
        if (entry.valid && entry.part == part) owned |= longint'(1) << w;
        if (entry.valid && locked_line.exists(way_line(set, w))) cand &= ~(longint'(1) << w);
      end
      if (part_occ[part] >= part_limit[part]) begin
        cand &= owned;
      end else begin
        for (int w = 0; w < WAYS; w++) if (cand[w] && !valid[w]) return w;
      end
      if (cand == 0) return -1;
      highest = -1;
      pick    = -1;
      for (int w = 0; w < WAYS; w++) begin
        if (cand[w] && way_at(set, w).rrpv > highest) begin
          highest = way_at(set, w).rrpv;
          pick    = w;
        end
      end
      for (int w = 0; w < WAYS; w++) begin
        if (cand[w]) begin
          model_way_t entry;
          entry = way_at(set, w);
          entry.rrpv += RRPV_MAX - highest;
          ways[set*WAYS+w] = entry;
        end
      end
      return pick;
    endfunction

    function void predict(cghn_slc_txn t);
      int         set;
      int         hit_way;
      int         way;
      bit         in_range;
      bit         may;
      model_way_t entry;
      set      = set_of_line(t.line);
      hit_way  = lookup(t.line);
      in_range = t.user < PARTITIONS;
      t.predicted = 1'b1;
      t.pred_hit  = hit_way >= 0;
      if (in_range) begin
        if (t.pred_hit) part_hits[t.user]++;
        else part_misses[t.user]++;
      end
      if (t.pred_hit) begin
        entry = way_at(set, hit_way);
        entry.rrpv = 0;
        if (t.write) entry.dirty = 1'b1;
        ways[set*WAYS+hit_way] = entry;
        t.pred_mem = 1'b0;
        return;
      end
      if (t.write && !t.full) begin
        t.pred_mem = 1'b1;
        return;
      end
      may = ctrl_enable && in_range && part_enable[t.user] &&
          (t.write ? part_walloc[t.user] && t.cache[3] : part_ralloc[t.user] && t.cache[2]);
      way = may ? victim(set, t.user) : -1;
      t.pred_mem = !t.write || way < 0;
      if (way < 0) begin
        if (!t.write) void'(read_error_ahead(t.line));
        return;
      end
      entry = way_at(set, way);
      if (entry.valid) begin
        part_occ[entry.part]--;
        if (entry.dirty) begin
          line_key_t  victim_line;
          wb_expect_t expect_wb;
          victim_line = way_line(set, way);
          golden(victim_line, -1, expect_wb.value, expect_wb.known);
          wb_expected[victim_line].push_back(expect_wb);
        end
      end
      ways[set*WAYS+way] = '{valid: 1'b1, dirty: t.write, tag: tag_of_line(t.line),
                             part: t.user, rrpv: RRPV_INSERT};
      part_occ[t.user]++;
      if (!t.write && read_error_ahead(t.line)) begin
        ways[set*WAYS+way] = '{valid: 1'b0, dirty: 1'b0, tag: 0, part: 0, rrpv: 0};
        part_occ[t.user]--;
      end
    endfunction

    // A walk with no request live, where every way in scope is handled at
    // its set's visits and no lock is met
    function void walk(int kind, bit part_only, int part);
      foreach (ways[index]) begin
        model_way_t entry;
        line_key_t  line;
        entry = ways[index];
        if (!entry.valid || (part_only && entry.part != part)) continue;
        line = line_of(slice_addr(index / WAYS, entry.tag));
        if (entry.dirty && kind != MAINT_INVAL && exact) begin
          wb_expect_t expect_wb;
          golden(line, -1, expect_wb.value, expect_wb.known);
          wb_expected[line].push_back(expect_wb);
        end
        if (entry.dirty && kind == MAINT_INVAL) forget(line);
        if (kind == MAINT_CLEAN) begin
          entry.dirty = 1'b0;
        end else begin
          part_occ[entry.part]--;
          entry.valid = 1'b0;
          entry.dirty = 1'b0;
        end
        ways[index] = entry;
      end
    endfunction

    // Valid lines of a partition in the tag model
    function int owned_count(int part);
      int count;
      count = 0;
      foreach (ways[index]) if (ways[index].valid && ways[index].part == part) count++;
      return count;
    endfunction

    // Whether the next memory read of a line is planned to fail
    function bit read_error_ahead(line_key_t line);
      if (read_error_pred.exists(line) && read_error_pred[line] > 0) begin
        read_error_pred[line]--;
        return 1'b1;
      end
      return 1'b0;
    endfunction

    function bit holds(line_key_t line);
      return lookup(line) >= 0;
    endfunction

    function bit holds_dirty(line_key_t line);
      int way;
      way = lookup(line);
      return way >= 0 && way_at(set_of_line(line), way).dirty;
    endfunction

    // ========================================================================
    // Ends of a run
    // ========================================================================

    function int live_count();
      int count;
      count = 0;
      foreach (txns[i]) if (txns[i].accepted && !txns[i].done && !txns[i].abandoned) count++;
      return count;
    endfunction

    function int wb_expected_count();
      int count;
      count = 0;
      foreach (wb_expected[line]) count += wb_expected[line].size();
      return count;
    endfunction

    // Memory holds the value of every line, once every dirty line has been
    // written back
    function void check_memory();
      int checked;
      checked = 0;
      foreach (hist[line]) begin
        line_value_t value;
        line_mask_t  known;
        golden(line, -1, value, known);
        if (!equal_on(mem_value(line), value, known)) begin
          fail($sformatf("memory holds line %h as %h, expected %h (known bytes %h)", line,
                         mem_value(line), value, known));
        end
        checked++;
      end
      $display("memory check: %0d lines", checked);
    endfunction

    // Reset drops every request and every line the slice held; memory is
    // then the value of each line.
    function void reset_all();
      foreach (txns[i]) if (!txns[i].done) txns[i].abandoned = 1'b1;
      read_q.delete();
      write_q.delete();
      r_current = -1;
      foreach (hist[line]) begin
        base[line]       = mem_value(line);
        base_known[line] = '1;
      end
      foreach (base[line]) begin
        base[line]       = mem_value(line);
        base_known[line] = '1;
      end
      hist.delete();
      read_error_plan.delete();
      read_error_pred.delete();
      reset_tags();
    endfunction

  endclass

  cghn_slc_ref_model the_model;

  function automatic cghn_slc_ref_model ref_model();
    if (the_model == null) the_model = new();
    return the_model;
  endfunction

endpackage
