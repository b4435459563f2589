// ============================================================================
// cghn_ref_model.sv : transaction-level reference model and checks
// ============================================================================

package cghn_ref_pkg;

  import cghn_pkg::*;
  import cghn_tb_pkg::*;

  // Events on a line that decide whether a request met nothing else
  typedef enum int {
    NOTE_REQUEST,
    NOTE_END,
    NOTE_SNOOP,
    NOTE_SNOOP_ODD
  } note_e;

  typedef struct {
    longint      cycle;
    int          cluster;
    note_e       kind;
    int          op;
    int          trk;
    cl_state_e   state;
    wdat_state_e data;
  } note_t;

  // A snoop as the cluster's port showed it
  typedef struct {
    longint cycle;
    int     cluster;
    int     op;
  } port_snoop_t;

  // Place where a syndrome entry waits on its way to the log. The slots of
  // the ingress and the snoop engine keep their entries in order, and every
  // entry they lose is counted. An entry of no slot is lost only at the full
  // log. SLOT_ANY stands for a flit that any unit may refuse or discard,
  // the tracker included, which loses its entries uncounted.
  typedef enum int {
    SLOT_NONE,
    SLOT_REQ,
    SLOT_SRSP,
    SLOT_WDAT,
    SLOT_SNOOP,
    SLOT_TIMEOUT,
    SLOT_ANY
  } synd_slot_e;

  // A syndrome entry that the log must hold (required) or may hold. An entry
  // that was surely made (made) and that no log entry matches was lost.
  typedef struct {
    int         tag;
    int         sources;
    int         err;
    int         cluster;
    int         ident;
    int         ident_mask;
    longint     word1;
    bit         header;
    bit         required;
    string      what;
    longint     since;
    synd_slot_e slot;
    bit         made;
    int         seq;
  } synd_rule_t;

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

    // Clusters that held the line E, M or O, and when each last became owner
    cl_vec_t    owned_by [line_key_t];
    longint     own_since[line_key_t][int];

    // Poison from fencing: always for dirty lines, after the fence for clean
    // owned lines, and allowed for lines the fenced cluster may still own
    bit         poison_dirty[line_key_t];
    longint     poison_since[line_key_t];

    // Last time a fence may have poisoned each line
    longint     poison_may_since[line_key_t];
    longint     poison_after[line_key_t];
    bit         poison_may  [line_key_t];

    // MakeInvalids sent and not ended, and the fence of the requester of
    // one that may have been decided
    longint     mi_live        [line_key_t][int];
    longint     mi_fenced_since[line_key_t];

    // Lines whose memory read or write returned an error
    bit         mem_read_error [line_key_t];
    bit         mem_write_error[line_key_t];

    // Requests outstanding on each line, over every cluster
    int         pending[line_key_t];

    // Tracker indices that a cluster still owes CompAck or write data for
    int         trk_owner[int];
    string      trk_what [int];

    // Presence bits as the specification sets and clears them, stale bits
    // included, and lines where the home may differ from it
    cl_vec_t    presence[line_key_t];
    bit         presence_doubt[line_key_t];
    longint     unsettled_until;

    // Recent events of each line, last event of each set, and AR handshakes
    note_t      notes[line_key_t][$];
    port_snoop_t port_snoops[line_key_t][$];
    longint     set_touch[int];
    longint     ar_cycles[line_key_t][$];

    // Syndrome entries expected while a test drains the log
    bit         synd_rules_on;
    synd_rule_t synd_rules[$];
    int         synd_next_tag;
    int         header_misses;
    string      header_example;

    // Entries made in each slot since reset, the cycle by which the last one
    // was made (negative while unknown), and the since of the last one logged
    int         slot_made     [int];
    longint     slot_made_by  [int];
    int         slot_first_ruled[int];
    longint     slot_logged_since[int];

    // Late answers of each cluster, which any unit may refuse or discard
    longint     late_sent[int][$];

    // Rules of slot entries resolved as lost, surely made or in doubt, and
    // refusals that the slot gap guarantees
    int         synd_lost_made;
    int         synd_lost_doubt;
    int         synd_kept_count;
    bit         synd_full_seen;

    int         exact_checks;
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

    // A failure found in mid-run that the run reports at its end
    string      end_failures[$];

    function void fail_at_end(string msg);
      $display("[%0d] ERROR (reported at the end) %s", cycle, msg);
      end_failures.push_back(msg);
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
      if (!(hold[line][cluster] inside {CL_E, CL_M, CL_O}) && state inside {CL_E, CL_M, CL_O}) begin
        own_since[line][cluster] = cycle;
      end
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

    // Only a MakeInvalid sends SnpInvalid to the owner of a UQ or OW line,
    // and it removes the line in its lookup. Such a snoop at the owner's
    // port after it became owner shows that the owner was gone before its
    // fence, whether or not it answered.
    function bit owner_invalidated(int cluster, line_key_t line);
      port_snoop_t seen[$];
      if (!own_since.exists(line) || !own_since[line].exists(cluster)) return 1'b0;
      if (!port_snoops.exists(line)) return 1'b0;
      seen = port_snoops[line];
      foreach (seen[i]) begin
        if (seen[i].cluster == cluster && seen[i].op == int'(SNP_INVALID) &&
            seen[i].cycle >= own_since[line][cluster]) begin
          return 1'b1;
        end
      end
      return 1'b0;
    endfunction

    // A MakeInvalid in flight, or one whose requester was fenced before
    // the owner got the line, may have been decided with its snoop to the
    // owner still waiting for a SNP credit, so nothing at the ports tells.
    // A fenced requester's MakeInvalid was decided before that fence or was
    // discarded.
    function bit owner_maybe_invalidated(int cluster, line_key_t line);
      if (mi_live.exists(line) && mi_live[line].size() != 0) return 1'b1;
      if (!mi_fenced_since.exists(line)) return 1'b0;
      if (!own_since.exists(line) || !own_since[line].exists(cluster)) return 1'b0;
      return own_since[line][cluster] <= mi_fenced_since[line];
    endfunction

    function void cluster_fenced(int cluster);
      presence_cluster_gone(cluster);
      fence_seen[cluster]  = 1'b1;
      fence_cycle[cluster] = cycle;
      foreach (hold[line]) begin
        bit removed;
        bit unsure;
        removed = hold[line][cluster] inside {CL_E, CL_M, CL_O} &&
            owner_invalidated(cluster, line);
        unsure = !removed && hold[line][cluster] inside {CL_E, CL_M, CL_O} &&
            owner_maybe_invalidated(cluster, line);
        if (removed) trace(line, $sformatf("owner %0d fenced after SnpInvalid", cluster));
        if (unsure) trace(line, $sformatf("owner %0d fenced, MakeInvalid undecided", cluster));
        case (hold[line][cluster])
          CL_M, CL_O: begin
            if (unsure) begin
              poison_maybe(line);
            end else if (!removed) begin
              poison_dirty[line] = 1'b1;
              poison_since[line] = cycle;
            end
            mark_lost(line);
          end
          CL_E: begin
            if (unsure) poison_maybe(line);
            else if (!removed) poison_after[line] = cycle;
          end
          default: ;
        endcase
        set_hold(cluster, line, CL_I);
      end
      foreach (owned_by[line]) begin
        if (owned_by[line][cluster] && !owner_invalidated(cluster, line)) poison_maybe(line);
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
      own_since.delete();
      poison_dirty.delete();
      poison_after.delete();
      poison_may.delete();
      mi_live.delete();
      mi_fenced_since.delete();
      pending.delete();
      trk_owner.delete();
      trk_what.delete();
      presence.delete();
      presence_doubt.delete();
      notes.delete();
      port_snoops.delete();
      unsettled_until = cycle + SF_SETS;
    endfunction

    // ========================================================================
    // Errors
    // ========================================================================

    // A request sent before the fence may have been looked up before it
    function bit poisoned(line_key_t line, longint issued);
      if (poison_dirty.exists(line)) return issued > poison_since[line];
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

    // The line may be poisoned, in the snoop filter or the lost-line table
    function bit poison_possible(line_key_t line);
      return poison_dirty.exists(line) || poison_after.exists(line) || poison_may.exists(line);
    endfunction

    function void clear_poison(line_key_t line);
      poison_dirty.delete(line);
      poison_after.delete(line);
      poison_may.delete(line);
    endfunction

    function void fenced_make_invalid(int cluster, line_key_t line);
      mi_ended(cluster, line);
      mi_fenced_since[line] = cycle;
      mark_lost(line);
      if (poison_dirty.exists(line) || poison_after.exists(line)) poison_maybe(line);
      poison_dirty.delete(line);
      poison_after.delete(line);
    endfunction

    function void mi_sent(int cluster, line_key_t line, longint sent);
      mi_live[line][cluster] = sent;
    endfunction

    function void mi_ended(int cluster, line_key_t line);
      if (!mi_live.exists(line)) return;
      mi_live[line].delete(cluster);
      if (mi_live[line].size() == 0) mi_live.delete(line);
    endfunction

    // A unique grant that the fenced cluster was seen to get poisons the
    // line for every request sent after the fence
    function void unique_grant_fenced(line_key_t line);
      if (!poison_dirty.exists(line)) poison_after[line] = cycle;
    endfunction

    function void poison_maybe(line_key_t line);
      poison_may[line]       = 1'b1;
      poison_may_since[line] = cycle;
    endfunction

    // MakeInvalid discards dirty data, so memory holds the value from now.
    // One sent before a fence may have been served before the poison.
    // One in flight across the fence may clear the poison or not.
    function void make_invalid_done(line_key_t line, longint sent);
      bit      across;
      across = (poison_dirty.exists(line) && sent <= poison_since[line]) ||
          (poison_after.exists(line) && sent <= poison_after[line]) ||
          (poison_may.exists(line) && sent <= poison_may_since[line]);
      poison_dirty.delete(line);
      poison_after.delete(line);
      poison_may.delete(line);
      if (across) poison_maybe(line);
      golden[line] = mem_read(line);
      golden_since[line] = cycle;
      golden_lost.delete(line);
    endfunction

    // ========================================================================
    // Responses at the requester's port
    // ========================================================================

    // The home has finished its work on the line when it sends the final
    // response, so these take effect when the flit is on the port, also for
    // a requester that has gone silent and never takes it.

    // Comp of a request that the requester counts as served
    function void home_comp(int cluster, logic [3:0] op, line_key_t line, longint issued,
                            longint sent, grant_e grant);
      mi_fenced_retired(line, sent);
      case (op)
        REQ_UPGRADE: presence_granted(cluster, line, grant);
        REQ_EVICT:   presence_clear(cluster, line);
        REQ_CLEAN_SHARED: check_mem_current(cluster, line, issued, "CleanShared");
        REQ_CLEAN_INVALID: begin
          check_mem_current(cluster, line, issued, "CleanInvalid");
          check_gone(cluster, line, issued, "CleanInvalid");
          presence_none(line);
        end
        REQ_MAKE_INVALID: begin
          check_gone(cluster, line, issued, "MakeInvalid");
          make_invalid_done(line, sent);
          presence_none(line);
        end
        default: ;
      endcase
    endfunction

    // Last beat of CompData
    function void home_data(int cluster, line_key_t line, longint sent, grant_e grant);
      mi_fenced_retired(line, sent);
      presence_granted(cluster, line, grant);
    endfunction

    // A request sent after a fence is admitted after every request of the
    // fenced cluster, so its response shows that the MakeInvalid is done
    function void mi_fenced_retired(line_key_t line, longint sent);
      if (mi_fenced_since.exists(line) && sent > mi_fenced_since[line]) begin
        mi_fenced_since.delete(line);
      end
    endfunction

    // Error that no fault of the request explains: poison, memory or set
    // full, each logged by the home whether or not the requester hears of it
    function void home_error(int cluster, logic [3:0] op, line_key_t line, err_e err,
                             longint issued);
      if (!error_allowed(op, line, err, issued)) begin
        fail($sformatf("cluster %0d: op %0d of line %h got error %0d, holders %s", cluster, op,
                       line, err, holders_text(line)));
      end
      presence_unsure(line);
      if (err == ERR_POISON) begin
        void'(expect_synd(1 << SYN_POISON, -1, cluster, -1, 0, longint'(line), 1'b0, "poison"));
      end
      if (err == ERR_SET_FULL) begin
        void'(expect_synd(1 << SYN_SET_FULL, -1, cluster, int'(line) % SF_SETS, 'hfff, -1, 1'b0,
                          "set full", 1'b1));
      end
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

    // A line whose snoop data a fenced cluster held back: dirty data is
    // gone and the line must answer error 8, clean data may leave poison
    function void withheld_lost(line_key_t line, bit dirty);
      if (dirty) begin
        poison_dirty[line] = 1'b1;
        poison_since[line] = cycle;
        mark_lost(line);
      end else begin
        poison_maybe(line);
      end
    endfunction

    // ========================================================================
    // Line events
    // ========================================================================

    function int set_of(line_key_t line);
      return int'(line % SF_SETS);
    endfunction

    function void touch(line_key_t line);
      set_touch[set_of(line)] = cycle;
    endfunction

    // Last event of a set, or a time long past
    function longint last_touch(int set);
      if (!set_touch.exists(set)) return -1_000_000;
      return set_touch[set];
    endfunction

    function void note(line_key_t line, int cluster, note_e kind, int op, int trk,
                       cl_state_e state, wdat_state_e data);
      touch(line);
      notes[line].push_back('{cycle: cycle, cluster: cluster, kind: kind, op: op, trk: trk,
                              state: state, data: data});
      while (notes[line].size() > 64) void'(notes[line].pop_front());
      if (kind == NOTE_SNOOP && state == CL_I) presence_clear(cluster, line);
    endfunction

    function void port_snoop(line_key_t line, int cluster, int op);
      port_snoops[line].push_back('{cycle: cycle, cluster: cluster, op: op});
      while (port_snoops[line].size() > 32) void'(port_snoops[line].pop_front());
    endfunction

    function void ar_seen(line_key_t line);
      ar_cycles[line].push_back(cycle);
      while (ar_cycles[line].size() > 16) void'(ar_cycles[line].pop_front());
    endfunction

    // A memory read of the line was seen from cycle first up to before last
    function bit ar_between(line_key_t line, longint first, longint last);
      if (!ar_cycles.exists(line)) return 1'b0;
      foreach (ar_cycles[line][i]) begin
        if (ar_cycles[line][i] >= first && ar_cycles[line][i] < last) return 1'b1;
      end
      return 1'b0;
    endfunction

    // ========================================================================
    // Presence bits
    // ========================================================================

    function cl_vec_t presence_of(line_key_t line);
      if (!presence.exists(line)) return '0;
      return presence[line];
    endfunction

    function void presence_granted(int cluster, line_key_t line, grant_e grant);
      if (grant == GRANT_SC) begin
        presence[line] = presence_of(line) | (cl_vec_t'(1) << cluster);
      end else begin
        presence[line] = cl_vec_t'(1) << cluster;
        presence_doubt.delete(line);
      end
    endfunction

    function void presence_clear(int cluster, line_key_t line);
      if (presence.exists(line)) presence[line][cluster] = 1'b0;
    endfunction

    function void presence_none(line_key_t line);
      presence[line] = '0;
      presence_doubt.delete(line);
    endfunction

    function void presence_unsure(line_key_t line);
      presence_doubt[line] = 1'b1;
    endfunction

    // Fenced or left: the bits are masked at once and cleared by a walk
    function void presence_cluster_gone(int cluster);
      foreach (presence[line]) presence[line][cluster] = 1'b0;
      unsettled_until = cycle + SF_SETS;
    endfunction

    // ========================================================================
    // Exact outcomes
    // ========================================================================

    // Window before a request in which no other event on its line may fall,
    // because the snoop filter is written a few cycles after the ports see
    // the event
    localparam int ALONE_MARGIN = 64;

    // Cycles between a decision seen at the ports and a fence that surely
    // follows it
    localparam int DECIDE_MARGIN = 4;

    // A ReadUnique or Upgrade of a fenced cluster was decided before the
    // fence if its line, with no other request on it since, was read from
    // memory or snooped with SnpUnique or SnpInvalid a few cycles before the
    // fence. Every such grant is unique.
    function bit unique_decided(int cluster, line_key_t line, longint since, longint fence);
      bit evidence;
      if (!pending.exists(line) || pending[line] != 1 || mem_read_error.exists(line)) return 1'b0;
      evidence = ar_between(line, since, fence - DECIDE_MARGIN);
      if (!notes.exists(line)) return evidence;
      foreach (notes[line][i]) begin
        note_t event_note;
        event_note = notes[line][i];
        if (event_note.cycle < since - ALONE_MARGIN) continue;
        if (event_note.kind inside {NOTE_REQUEST, NOTE_END} && event_note.cluster != cluster) begin
          return 1'b0;
        end
        if (event_note.kind inside {NOTE_SNOOP, NOTE_SNOOP_ODD} && event_note.cycle >= since &&
            event_note.cycle < fence - DECIDE_MARGIN &&
            event_note.op inside {int'(SNP_UNIQUE), int'(SNP_INVALID)}) begin
          evidence = 1'b1;
        end
      end
      return evidence;
    endfunction

    // Checks the outcome that the outcome table fixes for a read, Upgrade or
    // maintenance request that met no other request, snoop or scrub query of
    // its line. The caller leaves out a request that found another one
    // pending. The snoops of the transaction are those that carried its
    // tracker index. An E, M or O holder at issue is the owner that the snoop
    // filter names, because only a request, a snoop or a write-back removes
    // it, and each of those shows on the ports.
    function void exact_check(int cluster, logic [3:0] op, line_key_t line, longint issued,
                              trk_t trk_idx, bit with_data, grant_e grant, cl_vec_t at_issue,
                              cl_vec_t owners_at_issue);
      cl_vec_t others;
      cl_vec_t owners;
      cl_vec_t snooped;
      int      snoop_ops;
      bit      data_seen;
      bit      dirty_seen;
      bit      miss_seen;
      int      reads;
      string   where;

      if (!(op inside {REQ_READ_SHARED, REQ_READ_UNIQUE, REQ_UPGRADE, REQ_CLEAN_SHARED,
                       REQ_CLEAN_INVALID, REQ_MAKE_INVALID})) begin
        return;
      end
      if (issued < unsettled_until + ALONE_MARGIN) return;
      if (presence_doubt.exists(line) || poison_dirty.exists(line) || poison_after.exists(line) ||
          poison_may.exists(line) || mem_read_error.exists(line) ||
          mem_write_error.exists(line)) begin
        return;
      end

      snooped    = '0;
      snoop_ops  = 0;
      data_seen  = 1'b0;
      dirty_seen = 1'b0;
      miss_seen  = 1'b0;
      foreach (notes[line][i]) begin
        note_t event_note;
        event_note = notes[line][i];
        if (event_note.cycle < issued - ALONE_MARGIN) continue;
        if (event_note.kind == NOTE_REQUEST && event_note.cluster == cluster &&
            event_note.cycle == issued) begin
          continue;
        end
        if (event_note.kind == NOTE_SNOOP && event_note.trk == int'(trk_idx) &&
            event_note.cycle >= issued && event_note.op != int'(SNP_QUERY)) begin
          snooped[event_note.cluster] = 1'b1;
          snoop_ops |= 1 << event_note.op;
          if (event_note.data != WDAT_INVALID) data_seen = 1'b1;
          if (event_note.data == WDAT_DIRTY) dirty_seen = 1'b1;
          if (event_note.state == CL_I && event_note.data == WDAT_INVALID) miss_seen = 1'b1;
          continue;
        end
        return;
      end
      reads = 0;
      if (ar_cycles.exists(line)) begin
        foreach (ar_cycles[line][i]) if (ar_cycles[line][i] >= issued) reads++;
      end

      exact_checks++;
      others = at_issue & ~(cl_vec_t'(1) << cluster);
      owners = owners_at_issue & ~(cl_vec_t'(1) << cluster);
      where = {$sformatf("cluster %0d op %0d line %h, presence %b, owners %b, ", cluster, op, line,
                         at_issue, owners_at_issue),
               $sformatf("snooped %b, snoops %b, reads %0d, grant %s", snooped, snoop_ops, reads,
                         grant.name())};

      // Maintenance requests snoop the requester as well
      if (op inside {REQ_CLEAN_SHARED, REQ_CLEAN_INVALID, REQ_MAKE_INVALID}) begin
        if (snooped & ~at_issue) fail({"exact: a cluster without a presence bit was snooped, ", where});
        if (reads != 0) fail({"exact: a maintenance request read memory, ", where});
      end else if (snooped & ~others) begin
        fail({"exact: a cluster without a presence bit was snooped, ", where});
      end

      case (op)
        REQ_READ_SHARED: begin
          if (snoop_ops & ~(1 << SNP_SHARED)) fail({"exact: ReadShared sent a snoop other than SnpShared, ", where});
          if (owners != '0 && snooped != owners) begin
            fail({"exact: ReadShared must snoop the owner and nobody else, ", where});
          end
          if (others == '0) begin
            if (grant != GRANT_UC || snooped != '0 || reads != 1) begin
              fail({"exact: ReadShared with no other presence bit must read memory once and get UC, ", where});
            end
          end else if (snooped == '0) begin
            if (grant != GRANT_SC || reads != 1) begin
              fail({"exact: ReadShared of a shared line must read memory once and get SC, ", where});
            end
          end else if ($countones(snooped) != 1) begin
            fail({"exact: ReadShared snooped more than one cluster, ", where});
          end else if (data_seen) begin
            if (grant != GRANT_SC || reads != 0) begin
              fail({"exact: ReadShared served by snoop data must get SC without a memory read, ",
                    where});
            end
          end else if (miss_seen) begin
            if (grant != GRANT_UC || reads != 1) begin
              fail({"exact: ReadShared after a snoop miss must read memory once and get UC, ",
                    where});
            end
          end
        end
        REQ_READ_UNIQUE, REQ_UPGRADE: begin
          if (op == REQ_READ_UNIQUE || with_data) begin
            if (snoop_ops & ~((1 << SNP_UNIQUE) | (1 << SNP_INVALID))) begin
              fail({"exact: ReadUnique sent a snoop other than SnpUnique or SnpInvalid, ", where});
            end
            if (snooped != others) fail({"exact: ReadUnique must snoop every other presence bit, ", where});
            if (owners != '0 && (snoop_ops & (1 << SNP_INVALID))) begin
              fail({"exact: ReadUnique of an owned line must snoop with SnpUnique, ", where});
            end
            if (others == '0 && grant != GRANT_UC) begin
              fail({"exact: ReadUnique with no other presence bit must get UC, ", where});
            end
            if (reads != (data_seen ? 0 : 1)) begin
              fail({"exact: ReadUnique must read memory once unless snoop data passed, ", where});
            end
            if ((grant == GRANT_UD) != dirty_seen) begin
              fail({"exact: ReadUnique grant must be UD exactly when dirty data passed, ", where});
            end
          end else begin
            if (snoop_ops & ~(1 << SNP_INVALID)) fail({"exact: Upgrade sent a snoop other than SnpInvalid, ", where});
            if (snooped != others) fail({"exact: Upgrade must snoop every other presence bit, ", where});
            if (reads != 0) fail({"exact: Upgrade answered by Comp read memory, ", where});
          end
        end
        REQ_CLEAN_SHARED: begin
          if (snoop_ops & ~(1 << SNP_CLEAN_SHARED)) begin
            fail({"exact: CleanShared sent a snoop other than SnpCleanShared, ", where});
          end
          if ($countones(snooped) > 1) fail({"exact: CleanShared snooped more than one cluster, ", where});
          if (owners_at_issue != '0 && snooped != owners_at_issue) begin
            fail({"exact: CleanShared must snoop the owner, ", where});
          end
        end
        REQ_CLEAN_INVALID: begin
          if (snoop_ops & ~((1 << SNP_INVALID) | (1 << SNP_CLEAN_INVALID))) begin
            fail({"exact: CleanInvalid sent a snoop other than SnpInvalid or SnpCleanInvalid, ",
                  where});
          end
          if (snooped != at_issue) fail({"exact: CleanInvalid must snoop every presence bit, ", where});
          if (owners_at_issue != '0 && (snoop_ops & (1 << SNP_INVALID))) begin
            fail({"exact: CleanInvalid of an owned line must snoop with SnpCleanInvalid, ", where});
          end
        end
        default: begin
          if (snoop_ops & ~(1 << SNP_INVALID)) begin
            fail({"exact: MakeInvalid sent a snoop other than SnpInvalid, ", where});
          end
          if (snooped != at_issue) fail({"exact: MakeInvalid must snoop every presence bit, ", where});
        end
      endcase
    endfunction

    // Clusters that hold the line E, M or O
    function cl_vec_t owners_of(line_key_t line);
      cl_vec_t owners;
      owners = '0;
      for (int i = 0; i < N_CLUSTERS; i++) begin
        if (hold_of(i, line) inside {CL_E, CL_M, CL_O}) owners[i] = 1'b1;
      end
      return owners;
    endfunction

    // ========================================================================
    // Syndrome log
    // ========================================================================

    // Returns a tag for cancel_synd, or -1 while no test drains the log. A
    // negative identifier mask asks for any of the identifier bits.
    function int expect_synd(int sources, int err, int cluster, int ident, int ident_mask,
                             longint word1, bit required, string what, bit header = 1'b0,
                             synd_slot_e slot = SLOT_NONE);
      synd_rule_t rule;
      if (!synd_rules_on) return -1;
      rule.tag        = synd_next_tag++;
      rule.sources    = sources;
      rule.err        = err;
      rule.cluster    = cluster;
      rule.ident      = ident;
      rule.ident_mask = ident_mask;
      rule.word1      = word1;
      rule.header     = header;
      rule.required   = required;
      rule.what       = what;
      rule.since      = cycle;
      rule.slot       = slot;
      rule.made       = required;
      rule.seq        = -1;
      synd_rules.push_back(rule);
      return rule.tag;
    endfunction

    // Entries of flits that a fence may have discarded need not appear, and
    // may not have been made
    function void relax_synd(int cluster, longint since);
      foreach (synd_rules[i]) begin
        if (synd_rules[i].cluster == cluster && synd_rules[i].since >= since) begin
          synd_rules[i].required = 1'b0;
          synd_rules[i].made     = 1'b0;
        end
      end
    endfunction

    function void relax_tag(int tag);
      foreach (synd_rules[i]) begin
        if (synd_rules[i].tag == tag) begin
          synd_rules[i].required = 1'b0;
          synd_rules[i].made     = 1'b0;
        end
      end
    endfunction

    // ========================================================================
    // Syndrome slots
    // ========================================================================

    function int slot_key(int cluster, synd_slot_e slot);
      return cluster * 8 + int'(slot);
    endfunction

    function int slot_count(int cluster, synd_slot_e slot);
      int key;
      key = slot_key(cluster, slot);
      return slot_made.exists(key) ? slot_made[key] : 0;
    endfunction

    // A flit that the ingress or the snoop engine refuses makes its entry no
    // earlier than made_from and no later than made_by (negative while
    // unknown). The entry must be logged when it is the first of its slot
    // since reset or the one before it was made SYND_SLOT_GAP cycles or more
    // earlier. The slot history is kept whether or not a test checks the log.
    function int expect_refusal(synd_slot_e slot, int sources, int err, int cluster, int ident,
                                int ident_mask, longint word1, string what, longint made_from,
                                longint made_by, bit header = 1'b0);
      int key;
      int seq;
      int tag;
      bit kept;
      key  = slot_key(cluster, slot);
      seq  = slot_count(cluster, slot);
      kept = seq == 0 ||
          (slot_made_by[key] >= 0 && made_from - slot_made_by[key] >= SYND_SLOT_GAP);
      slot_made[key]    = seq + 1;
      slot_made_by[key] = made_by;
      tag = expect_synd(sources, err, cluster, ident, ident_mask, word1, kept, what, header, slot);
      if (tag < 0) return tag;
      synd_rules[$].made = 1'b1;
      synd_rules[$].seq  = seq;
      if (!slot_first_ruled.exists(key)) slot_first_ruled[key] = seq;
      if (kept) synd_kept_count++;
      return tag;
    endfunction

    // The error response of refused request seq is at the port, so its
    // entry has been made
    function void refusal_made_by(int cluster, synd_slot_e slot, int seq, longint at);
      int key;
      key = slot_key(cluster, slot);
      if (seq != slot_count(cluster, slot) - 1) return;
      if (slot_made_by[key] < 0 || slot_made_by[key] > at) slot_made_by[key] = at;
    endfunction

    // A fence or a leave ends every flit of the cluster still in the home,
    // so an entry not yet made by then never will be
    function void slot_settle(int cluster, longint at);
      for (int slot = 0; slot < 8; slot++) begin
        int key;
        key = slot_key(cluster, synd_slot_e'(slot));
        if (slot_made_by.exists(key) && slot_made_by[key] < 0) slot_made_by[key] = at;
      end
    endfunction

    // After a block reset every slot starts empty
    function void slot_reset(int cluster);
      for (int slot = 0; slot < 8; slot++) begin
        int key;
        key = slot_key(cluster, synd_slot_e'(slot));
        slot_made.delete(key);
        slot_made_by.delete(key);
        slot_first_ruled.delete(key);
        slot_logged_since.delete(key);
      end
      late_sent.delete(cluster);
    endfunction

    function void late_answer(int cluster);
      late_sent[cluster].push_back(cycle);
      void'(expect_synd((1 << SYN_BAD_SRSP) | (1 << SYN_BAD_WDAT) | (1 << SYN_BAD_COMP_ACK), -1,
                        cluster, -1, 0, -1, 1'b0, "late answer", 1'b0, SLOT_ANY));
    endfunction

    // An entry lost at a slot counts in CNT_SYND_DROPS
    function bit slot_counted(synd_slot_e slot);
      return slot != SLOT_NONE;
    endfunction

    function bit slot_ordered(synd_slot_e slot);
      return slot inside {SLOT_REQ, SLOT_SRSP, SLOT_WDAT, SLOT_SNOOP};
    endfunction

    // Identifier bit 11 of an entry of rule index: an ingress entry carries
    // it exactly when the entry made just before it in its slot was lost at
    // the slot, and an entry of the snoop engine never does. A predecessor
    // that no entry matched was lost at the slot unless the log was full or
    // the predecessor may not have been made; a late answer in between may
    // have been the entry made just before.
    function bit mark_fits(int index, bit mark);
      synd_rule_t rule;
      int         key;
      int         pred;
      longint     pred_since;
      rule = synd_rules[index];
      if (rule.slot == SLOT_SNOOP) return !mark;
      key = slot_key(rule.cluster, rule.slot);
      if (rule.seq <= slot_first_ruled[key]) return rule.seq == 0 ? !mark : 1'b1;
      pred = -1;
      foreach (synd_rules[i]) begin
        if (synd_rules[i].cluster == rule.cluster && synd_rules[i].slot == rule.slot &&
            synd_rules[i].seq == rule.seq - 1) begin
          pred = i;
        end
      end
      pred_since = pred >= 0 ? synd_rules[pred].since :
          (slot_logged_since.exists(key) ? slot_logged_since[key] : -1);
      if (late_sent.exists(rule.cluster)) begin
        foreach (late_sent[rule.cluster][i]) begin
          if (late_sent[rule.cluster][i] >= pred_since &&
              late_sent[rule.cluster][i] <= rule.since) begin
            return 1'b1;
          end
        end
      end
      if (pred < 0) return !mark;
      if (!synd_rules[pred].made || synd_full_seen) return 1'b1;
      return mark;
    endfunction

    // The entry of an ordered slot is the first rule of its slot that it
    // fits, identifier bit 11 included. A fit with the wrong bit 11 is taken
    // when no other rule fits, and fails. A loose fit leaves the identifier
    // out, bit 11 included.
    function int slot_pick(logic [31:0] word0, logic [31:0] word1, bit loose);
      int wrong;
      wrong = -1;
      foreach (synd_rules[i]) begin
        if (!slot_ordered(synd_rules[i].slot)) continue;
        if (!synd_fits(synd_rules[i], word0, word1, loose)) continue;
        if (loose || mark_fits(i, word0[19])) return i;
        if (wrong < 0) wrong = i;
      end
      if (wrong >= 0) begin
        fail($sformatf({"%s of cluster %0d: entry %h %h has identifier bit 11 %0d, against ",
                        "the fate of the entry made before it in its slot"},
                       synd_rules[wrong].what, synd_rules[wrong].cluster, word0, word1,
                       word0[19]));
      end
      return wrong;
    endfunction

    // Rules of the slot made ahead of the logged one were lost
    function void slot_taken(int index);
      synd_rule_t rule;
      rule = synd_rules[index];
      slot_logged_since[slot_key(rule.cluster, rule.slot)] = rule.since;
      for (int i = synd_rules.size() - 1; i >= 0; i--) begin
        if (synd_rules[i].cluster != rule.cluster || synd_rules[i].slot != rule.slot ||
            synd_rules[i].seq >= rule.seq) begin
          continue;
        end
        if (synd_rules[i].required) begin
          fail($sformatf({"%s of cluster %0d since %0d, a refusal that the slot gap ",
                          "guarantees, was lost ahead of %s since %0d"}, synd_rules[i].what,
                         rule.cluster, synd_rules[i].since, rule.what, rule.since));
        end
        if (synd_rules[i].made) synd_lost_made++;
        else synd_lost_doubt++;
        if (i < index) index--;
        synd_rules.delete(i);
      end
      synd_rules.delete(index);
    endfunction

    // Bounds of CNT_SYND_DROPS once every entry has settled. Rules of
    // counted slots that no entry matched were lost at their slot or at the
    // full log, and entries that found the log full count too: full_other
    // entries other than fences, as CNT_ERRORS shows them, and full_fence
    // fence entries.
    function void synd_drop_bounds(int full_other, int full_fence, output int lower,
                                   output int upper);
      int made;
      int doubt;
      made  = synd_lost_made;
      doubt = synd_lost_doubt;
      foreach (synd_rules[i]) begin
        if (!slot_counted(synd_rules[i].slot)) continue;
        if (synd_rules[i].made) made++;
        else doubt++;
      end
      lower = (made > full_other ? made : full_other) + full_fence;
      upper = made + doubt + full_other + full_fence;
    endfunction

    function void cancel_synd(int tag);
      foreach (synd_rules[i]) begin
        if (synd_rules[i].tag == tag) begin
          synd_rules.delete(i);
          return;
        end
      end
    endfunction

    // Entries still to come: every required one, and refusals that may be
    // logged until they settle
    function int synd_open();
      int count;
      count = 0;
      foreach (synd_rules[i]) begin
        if (synd_rules[i].required ||
            (synd_rules[i].made && synd_rules[i].since > cycle - SYND_SETTLE)) begin
          count++;
        end
      end
      return count;
    endfunction

    // A loose fit leaves out the identifier and SYND1 of rules that name
    // a flit header or a set
    function bit synd_fits(synd_rule_t rule, logic [31:0] word0, logic [31:0] word1, bit loose);
      if (!rule.sources[word0[31:28]]) return 1'b0;
      if (rule.err >= 0 && word0[27:24] != 4'(rule.err)) return 1'b0;
      if (word0[23:20] != 4'(rule.cluster)) return 1'b0;
      if (loose && rule.header) return 1'b1;
      if (loose) return 1'b0;
      if (rule.ident >= 0 && rule.ident_mask < 0 && (int'(word0[19:8]) & rule.ident) == 0) begin
        return 1'b0;
      end
      if (rule.ident >= 0 && rule.ident_mask >= 0 &&
          (int'(word0[19:8]) & rule.ident_mask) != rule.ident) begin
        return 1'b0;
      end
      if (rule.word1 >= 0 && word1 != 32'(rule.word1)) return 1'b0;
      return 1'b1;
    endfunction

    // Takes the rule that an entry fits, required rules first and a full fit
    // ahead of a loose one. An entry that fits only loosely is counted and
    // reported at the end of the run, so that the other checks still take
    // place.
    // The most specific rule is taken, so that a rule naming any
    // identifier does not take the entry of a rule that names one.
    //
    // Entries of the ordered slots are taken first, and in slot order.
    function bit synd_match(logic [31:0] word0, logic [31:0] word1);
      int pick;
      pick = slot_pick(word0, word1, 1'b0);
      if (pick >= 0) begin
        slot_taken(pick);
        return 1'b1;
      end
      for (int pass = 0; pass < 5; pass++) begin
        int best;
        int best_score;
        best = -1;
        best_score = -1;
        if (pass == 3) begin
          pick = slot_pick(word0, word1, 1'b1);
          if (pick < 0) continue;
          if (header_misses++ == 0) begin
            header_example = $sformatf("%s: entry %h %h, identifier should be %h, SYND1 %h",
                                       synd_rules[pick].what, word0, word1,
                                       synd_rules[pick].ident, 32'(synd_rules[pick].word1));
          end
          slot_taken(pick);
          return 1'b1;
        end
        foreach (synd_rules[i]) begin
          int score;
          if (slot_ordered(synd_rules[i].slot)) continue;
          if (synd_rules[i].required != (pass < 2)) continue;
          if (!synd_fits(synd_rules[i], word0, word1, pass inside {1, 4})) continue;
          score = int'(synd_rules[i].ident >= 0) + int'(synd_rules[i].word1 >= 0) +
              int'(synd_rules[i].err >= 0);
          if (score > best_score) begin
            best = i;
            best_score = score;
          end
        end
        if (best < 0) continue;
        if (pass inside {1, 4} && header_misses++ == 0) begin
          header_example = $sformatf("%s: entry %h %h, identifier should be %h, SYND1 %h",
                                     synd_rules[best].what, word0, word1, synd_rules[best].ident,
                                     32'(synd_rules[best].word1));
        end
        synd_rules.delete(best);
        return 1'b1;
      end
      return 1'b0;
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
