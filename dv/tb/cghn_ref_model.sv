// ============================================================================
// cghn_ref_model.sv : transaction-level reference model and checks
// ============================================================================

package cghn_ref_pkg;

  import cghn_pkg::*;
  import cghn_tb_pkg::*;

  class cghn_ref_model;

    // ========================================================================
    // State
    // ========================================================================

    // Last written value of each line, and lines whose value is gone
    line_data_t golden      [line_key_t];
    longint     golden_since[line_key_t];
    bit         golden_lost [line_key_t];

    // Memory content, shared with the memory model
    line_data_t mem[line_key_t];

    // What each cluster model holds, cache and write-back buffer together
    cl_state_e  hold      [line_key_t][N_CLUSTERS];
    longint     hold_since[line_key_t][N_CLUSTERS];

    // Lines whose holders changed since the last per-cycle check
    bit         touched[line_key_t];

    // Clusters that held the line E, M or O
    cl_vec_t    owned_by[line_key_t];

    // Poison from fencing: always for dirty lines, after the fence for clean
    // owned lines, and allowed for lines the fenced cluster may still own
    bit         poison_dirty[line_key_t];
    longint     poison_after[line_key_t];
    bit         poison_may  [line_key_t];

    // Lines whose memory read or write returned an error
    bit         mem_read_error [line_key_t];
    bit         mem_write_error[line_key_t];

    // Requests outstanding on each line, over every cluster
    int         pending[line_key_t];

    // Tracker indices that a cluster still owes CompAck or write data for
    int         trk_owner[int];
    string      trk_what [int];

    int         errors;
    int         data_checks;
    int         lost_skips;
    bit         fence_seen[N_CLUSTERS];
    longint     fence_cycle[N_CLUSTERS];

    // ========================================================================
    // Reporting
    // ========================================================================

    // With +keep_going the run goes on after a failed check, for debugging
    function void fail(string msg);
      errors++;
      $display("[%0d] ERROR %s", cycle, msg);
      if ($test$plusargs("keep_going") && errors < 20) return;
      $display("TEST FAILED");
      $error("%s", msg);
      $finish;
    endfunction

    // ========================================================================
    // Memory and golden values
    // ========================================================================

    function line_data_t mem_read(line_key_t line);
      if (mem.exists(line)) return mem[line];
      return initial_data(line);
    endfunction

    function void mem_write(line_key_t line, line_data_t data);
      if (data[BEATS*DATA_W-1-:16] == ILLEGAL_MARKER) begin
        fail($sformatf("line %h: write data of an illegal write-back reached memory", line));
      end
      mem[line] = data;
    endfunction

    function line_data_t golden_of(line_key_t line);
      if (golden.exists(line)) return golden[line];
      return initial_data(line);
    endfunction

    function void store(int cluster, line_key_t line, line_data_t data);
      if (hold_of(cluster, line) != CL_M) begin
        fail($sformatf("cluster %0d stores line %h in state %s", cluster, line,
                       state_name(hold_of(cluster, line))));
      end
      golden[line] = data;
      golden_since[line] = cycle;
      golden_lost.delete(line);
    endfunction

    function void mark_lost(line_key_t line);
      golden_lost[line] = 1'b1;
    endfunction

    function void check_data(int cluster, line_key_t line, line_data_t data, string what);
      if (golden_lost.exists(line)) begin
        lost_skips++;
        return;
      end
      data_checks++;
      if (data !== golden_of(line)) begin
        fail($sformatf("cluster %0d line %h: %s carries %h, last written value is %h", cluster,
                       line, what, data, golden_of(line)));
      end
    endfunction

    // Memory must hold the last written value unless a store came later
    function void check_mem_current(int cluster, line_key_t line, longint since, string what);
      if (golden_lost.exists(line) || mem_write_error.exists(line)) return;
      if (golden_since.exists(line) && golden_since[line] > since) return;
      if (mem_read(line) !== golden_of(line)) begin
        fail($sformatf("cluster %0d line %h: %s completed, memory holds %h, last written %h",
                       cluster, line, what, mem_read(line), golden_of(line)));
      end
    endfunction

    // ========================================================================
    // Holders
    // ========================================================================

    function cl_state_e hold_of(int cluster, line_key_t line);
      if (!hold.exists(line)) return CL_I;
      return hold[line][cluster];
    endfunction

    function void set_hold(int cluster, line_key_t line, cl_state_e state);
      if (!hold.exists(line)) begin
        for (int i = 0; i < N_CLUSTERS; i++) begin
          hold[line][i] = CL_I;
          hold_since[line][i] = 0;
        end
      end
      if (hold[line][cluster] == CL_I && state != CL_I) hold_since[line][cluster] = cycle;
      hold[line][cluster] = state;
      touched[line] = 1'b1;
      if (state inside {CL_E, CL_M, CL_O}) begin
        if (!owned_by.exists(line)) owned_by[line] = '0;
        owned_by[line][cluster] = 1'b1;
      end
    endfunction

    function string holders_text(line_key_t line);
      string text;
      text = "";
      for (int i = 0; i < N_CLUSTERS; i++) text = {text, state_name(hold_of(i, line))};
      return text;
    endfunction

    // Single writer or many readers, and at most one dirty owner
    function void check_line(line_key_t line);
      int writers;
      int owners;
      int readers;
      writers = 0;
      owners  = 0;
      readers = 0;
      for (int i = 0; i < N_CLUSTERS; i++) begin
        case (hold_of(i, line))
          CL_E, CL_M: writers++;
          CL_O:       owners++;
          CL_S:       readers++;
          default:    ;
        endcase
      end
      if (writers > 1 || (writers == 1 && owners + readers > 0) || owners > 1) begin
        fail($sformatf("line %h held as %s by clusters 0 up", line, holders_text(line)));
      end
    endfunction

    function void check_all();
      foreach (hold[line]) check_line(line);
      touched.delete();
    endfunction

    // Only a change of holders can break the invariant, so the per-cycle
    // check visits the lines changed since the last one.
    function void check_touched();
      foreach (touched[line]) check_line(line);
      touched.delete();
    endfunction

    // A cluster granted UC or UD is the only holder
    function void check_sole(int cluster, line_key_t line, string what);
      for (int i = 0; i < N_CLUSTERS; i++) begin
        if (i != cluster && hold_of(i, line) != CL_I) begin
          fail($sformatf("cluster %0d got %s for line %h while cluster %0d holds it %s", cluster,
                         what, line, i, state_name(hold_of(i, line))));
        end
      end
    endfunction

    // Nobody may keep a copy that it held before the request was issued
    function void check_gone(int cluster, line_key_t line, longint since, string what);
      for (int i = 0; i < N_CLUSTERS; i++) begin
        if (hold_of(i, line) != CL_I && hold_since[line][i] < since) begin
          fail($sformatf("cluster %0d: %s of line %h completed, cluster %0d still holds it %s",
                         cluster, what, line, i, state_name(hold_of(i, line))));
        end
      end
    endfunction

    // ========================================================================
    // Fencing, leaving and reset
    // ========================================================================

    function void cluster_fenced(int cluster);
      fence_seen[cluster]  = 1'b1;
      fence_cycle[cluster] = cycle;
      foreach (hold[line]) begin
        case (hold[line][cluster])
          CL_M, CL_O: begin
            poison_dirty[line] = 1'b1;
            mark_lost(line);
          end
          CL_E: poison_after[line] = cycle;
          default: ;
        endcase
        set_hold(cluster, line, CL_I);
      end
      foreach (owned_by[line]) begin
        if (owned_by[line][cluster]) poison_may[line] = 1'b1;
      end
      release_cluster(cluster);
    endfunction

    function void release_cluster(int cluster);
      int keys[$];
      foreach (trk_owner[trk]) begin
        if (trk_owner[trk] == cluster) keys.push_back(trk);
      end
      foreach (keys[i]) begin
        trk_owner.delete(keys[i]);
        trk_what.delete(keys[i]);
      end
    endfunction

    function void cluster_left(int cluster);
      foreach (hold[line]) begin
        if (hold[line][cluster] != CL_I) begin
          fail($sformatf("cluster %0d left holding line %h", cluster, line));
        end
      end
      foreach (owned_by[line]) owned_by[line][cluster] = 1'b0;
      release_cluster(cluster);
    endfunction

    // Dirty data in the caches and writes in flight are lost, so the
    // memory content becomes the value of every line.
    function void block_reset();
      golden.delete();
      golden_since.delete();
      golden_lost.delete();
      foreach (mem[line]) begin
        golden[line] = mem[line];
        golden_since[line] = cycle;
      end
      hold.delete();
      hold_since.delete();
      touched.delete();
      owned_by.delete();
      poison_dirty.delete();
      poison_after.delete();
      poison_may.delete();
      pending.delete();
      trk_owner.delete();
      trk_what.delete();
    endfunction

    // ========================================================================
    // Errors
    // ========================================================================

    function bit poisoned(line_key_t line, longint issued);
      if (poison_dirty.exists(line)) return 1'b1;
      return poison_after.exists(line) && issued > poison_after[line];
    endfunction

    function bit error_allowed(logic [3:0] op, line_key_t line, err_e err, longint issued);
      case (err)
        ERR_POISON:
        return poison_dirty.exists(line) || poison_after.exists(line) || poison_may.exists(line);
        ERR_MEMORY:   return mem_read_error.exists(line) || mem_write_error.exists(line);
        ERR_SET_FULL: return poison_dirty.size() + poison_after.size() + poison_may.size() > 0;
        default:      return 1'b0;
      endcase
    endfunction

    // A request that must meet the poison completed without error 8
    function void check_not_poisoned(int cluster, logic [3:0] op, line_key_t line,
                                     longint issued);
      if (op inside {REQ_READ_SHARED, REQ_READ_UNIQUE, REQ_UPGRADE, REQ_CLEAN_SHARED,
                     REQ_CLEAN_INVALID} && poisoned(line, issued)) begin
        fail($sformatf("cluster %0d: op %0d of poisoned line %h completed without error 8",
                       cluster, op, line));
      end
    endfunction

    function void clear_poison(line_key_t line);
      poison_dirty.delete(line);
      poison_after.delete(line);
      poison_may.delete(line);
    endfunction

    // MakeInvalid discards dirty data, so memory holds the value from now
    function void make_invalid_done(line_key_t line);
      clear_poison(line);
      golden[line] = mem_read(line);
      golden_since[line] = cycle;
      golden_lost.delete(line);
    endfunction

    // ========================================================================
    // Tracker indices
    // ========================================================================

    function void trk_check(int cluster, trk_t trk_idx, string what);
      if (trk_owner.exists(int'(trk_idx))) begin
        fail($sformatf("%s to cluster %0d uses tracker index %0d while cluster %0d owes its %s",
                       what, cluster, trk_idx, trk_owner[int'(trk_idx)],
                       trk_what[int'(trk_idx)]));
      end
    endfunction

    function void trk_claim(int cluster, trk_t trk_idx, string what);
      trk_check(cluster, trk_idx, what);
      trk_owner[int'(trk_idx)] = cluster;
      trk_what[int'(trk_idx)]  = what;
    endfunction

    function void trk_release(trk_t trk_idx);
      trk_owner.delete(int'(trk_idx));
      trk_what.delete(int'(trk_idx));
    endfunction

    // ========================================================================
    // End of test
    // ========================================================================

    // Memory holds the last written value of every line that no cache
    // holds dirty.
    function void check_memory_final();
      line_key_t lines[$];
      foreach (golden[line]) lines.push_back(line);
      foreach (mem[line]) if (!golden.exists(line)) lines.push_back(line);
      foreach (lines[i]) begin
        bit dirty;
        dirty = 1'b0;
        for (int c = 0; c < N_CLUSTERS; c++) begin
          if (hold_of(c, lines[i]) inside {CL_M, CL_O}) dirty = 1'b1;
        end
        if (!dirty && !golden_lost.exists(lines[i]) && !mem_write_error.exists(lines[i]) &&
            mem_read(lines[i]) !== golden_of(lines[i])) begin
          fail($sformatf("line %h: memory holds %h at the end, last written value is %h",
                         lines[i], mem_read(lines[i]), golden_of(lines[i])));
        end
      end
    endfunction

  endclass

  cghn_ref_model the_model;

  function automatic cghn_ref_model ref_model();
    if (the_model == null) the_model = new();
    return the_model;
  endfunction

endpackage
