// ============================================================================
// cghn_cluster.sv : behavioural MOESI cluster with misbehaviour knobs
// ============================================================================

package cghn_cluster_pkg;

  import cghn_pkg::*;
  import cghn_tb_pkg::*;
  import cghn_ref_pkg::*;

  // Link state of a cluster towards the home
  typedef enum int {
    LINK_OFF,
    LINK_JOINING,
    LINK_ON,
    LINK_DRAIN,
    LINK_LEAVING,
    LINK_STALE
  } link_e;

  class cghn_txn;
    int         txid;
    int         ticket;
    logic [3:0] op;
    line_key_t  line;
    longint     issued;
    bit         store_after;
    err_e       expect_err;
    bit         beat0_seen;
    data_t      beat0_data;
    trk_t       trk_idx;
    grant_e     grant;
    cl_state_e  state_at_issue;
    bit         holds_line;
    bit         crossed;
    int         synd_tag = -1;
    cl_vec_t    presence_at_issue;
    cl_vec_t    owners_at_issue;
    bit         alone_at_issue;
    longint     sent;
    bit         home_done;
    bit         unique_at_port;
  endclass

  typedef struct {
    req_flit_t flit;
    bit        no_credit;
    int        ticket;
    fault_e    fault;
    line_key_t line;
    int        dup_txid;
  } req_item_t;

  // A flit with bad_sources set is faulty, and the home may log it under
  // any of those syndrome sources
  typedef struct {
    srsp_flit_t flit;
    bit         is_ack;
    line_key_t  line;
    int         bad_sources;
  } srsp_item_t;

  typedef struct {
    wdat_flit_t flit;
    line_key_t  line;
    int         txid;
    bit         wb_last;
    int         bad_sources;
    bit         bad_optional;
  } wdat_item_t;

  typedef struct {
    snp_flit_t flit;
    longint    due;
    longint    received;
  } snoop_item_t;

  // Flit of a late snoop answer, sent when due whatever the link state
  typedef struct {
    bit         is_srsp;
    srsp_flit_t srsp;
    wdat_flit_t wdat;
    line_key_t  line;
    longint     due;
  } late_item_t;

  // Flit of a snoop answer decided at once and sent after a lag
  typedef struct {
    bit         is_srsp;
    srsp_item_t srsp;
    wdat_item_t wdat;
    longint     due;
  } lag_item_t;

  // Cycles before a fence in which a sent flit may still be discarded
  localparam int FENCE_DISCARD = 32;

  // Cycles by which a request must lead another one to be ahead of it at the
  // home whatever the ingress order
  localparam int ORDER_MARGIN = 16;

  class cghn_cluster;

    int id;
    cghn_ref_model rm;

    // ========================================================================
    // Knobs
    // ========================================================================

    // Downstream credits granted at join, and the chance per cycle that an
    // owed credit is returned
    int unsigned snp_credits      = 8;
    int unsigned rsp_credits      = 8;
    int unsigned dat_credits      = 8;
    int unsigned credit_pct       = 100;

    // Cycles before a snoop is answered
    int unsigned snoop_delay_min  = 0;
    int unsigned snoop_delay_max  = 2;
    // Cycles from a snoop's answer to its SRSP flit and to its WDAT beats.
    // The answer is decided when the snoop is due, and its flits may go
    // out after coh_req has fallen.
    int unsigned answer_lag       = 0;
    int unsigned data_lag         = 0;

    // Random traffic
    bit          random_on;
    int unsigned ops_left;
    int unsigned issue_pct        = 30;
    int unsigned store_pct        = 35;
    int unsigned evict_pct        = 12;
    int unsigned cmo_pct          = 3;
    bit          make_invalid_on  = 1'b0;
    bit          owner_cmo_on     = 1'b1;
    int unsigned silent_drop_pct  = 30;
    int unsigned max_outstanding  = 8;
    int unsigned cache_lines      = 8;
    line_key_t   pool[$];

    // Lines that random traffic never evicts to make room
    bit          keep_lines[line_key_t];

    // Misbehaviour
    bit          silent;
    bit          silent_after_read;
    int unsigned missing_snoop_pct;
    int unsigned wrong_snoop_pct;
    bit          keep_req_in_reset;

    // Misbehaviour in random traffic, each a chance in percent. A fault that
    // the home logs is sent only while few log entries are awaited.
    bit          misbehaving;
    int unsigned req_fault_pct;
    int unsigned join_fault_pct;
    int unsigned illegal_pct;
    int unsigned dup_id_pct;
    int unsigned srsp_parity_pct;
    int unsigned wdat_parity_pct;
    int unsigned missing_data_pct;
    int unsigned late_snoop_pct;
    int unsigned late_delay       = 2000;
    int unsigned fatal_quiet;
    int unsigned synd_room        = 6;
    bit          clear_poison_on;

    // Write-back data marked invalid while the line is still held dirty
    bit          wb_data_invalid;

    // Write-back data marked clean while the line is still held dirty
    bit          wb_data_clean;

    // SNP credits kept back while set, the other channels unaffected
    bit          snp_credits_held;

    // WriteBackFull of a line held S, as a sharer may send it
    bit          wb_shared_on;

    // ========================================================================
    // Port values
    // ========================================================================

    // Inputs, sampled at the clock edge
    bit          in_rst_n;
    bit          in_coh_ack;
    bit          in_req_credit;
    bit          in_srsp_credit;
    bit          in_wdat_credit;
    bit          in_snp_valid;
    snp_flit_t   in_snp_flit;
    bit          in_rsp_valid;
    rsp_flit_t   in_rsp_flit;
    bit          in_dat_valid;
    dat_flit_t   in_dat_flit;

    // Outputs for the next cycle
    bit          coh_req;
    bit          req_valid;
    req_flit_t   req_flit;
    bit          srsp_valid;
    srsp_flit_t  srsp_flit;
    bit          wdat_valid;
    wdat_flit_t  wdat_flit;
    bit          snp_credit;
    bit          rsp_credit;
    bit          dat_credit;

    // ========================================================================
    // State
    // ========================================================================

    link_e       link;
    bit          prev_ack;
    longint      ack_fall_cycle = -1000;
    int          low_cycles;
    bit          in_reset;

    cl_state_e   cache_state[line_key_t];
    line_data_t  cache_data [line_key_t];
    line_key_t   cache_order[$];
    cl_state_e   wbb_state  [line_key_t];
    line_data_t  wbb_data   [line_key_t];
    bit          wbb_illegal[line_key_t];

    cghn_txn     txns[int];
    int          busy[line_key_t];
    int          dup_owed[int];
    result_t     results[int];
    int          next_ticket;

    req_item_t   req_q[$];
    srsp_item_t  srsp_q[$];
    wdat_item_t  wdat_q[$];
    snoop_item_t snoops[$];
    late_item_t  late_q[$];
    lag_item_t   lag_q[$];

    // Lines whose snoop data was held back, dirty or clean
    bit          withheld[line_key_t];

    // Lines and cycles of dirty WDAT beats sent lately
    line_key_t   dirty_sent_line [$];
    longint      dirty_sent_cycle[$];

    // Requests sent and not yet answered by their final or error response,
    // and the slot order of the refused requests of each transaction ID
    int          home_requests;
    int          refused_seq[int][$];

    // First fault that leaves the home waiting, and first wait it owes
    longint      fatal_since = -1;
    longint      owed_since = -1;

    // Fence identifier bits that the faults so far allow: snoop, write data
    int          fence_bits;

    // Faults sent, by kind
    int          faults_sent[string];

    // Upstream credits held, downstream credits usable by the home
    int          req_count;
    int          srsp_count;
    int          wdat_count;
    int          snp_avail;
    int          rsp_avail;
    int          dat_avail;
    int          snp_owed;
    int          rsp_owed;
    int          dat_owed;

    // Statistics
    longint      join_cycle;
    longint      fence_cycle;
    int          fences;
    int          snoops_seen;
    snp_op_e     last_snoop[line_key_t];
    int          lines_read;
    int          lines_written_back;
    int          errors_seen[16];
    longint      last_req_sent;

    function new(int cluster);
      id = cluster;
      rm = ref_model();
      link = LINK_OFF;
      fence_cycle = -1;
      last_req_sent = -1;
    endfunction

    // ========================================================================
    // Test controls
    // ========================================================================

    function void coh_join();
      if (link != LINK_OFF) rm.fail($sformatf("cluster %0d: join in link state %s", id, link.name()));
      if (cache_state.size() != 0) rm.fail($sformatf("cluster %0d: join with lines held", id));
      link = LINK_JOINING;
    endfunction

    // Write back dirty lines, drop clean ones, then lower coh_req
    function void coh_leave();
      random_on = 1'b0;
      if (link == LINK_ON) link = LINK_DRAIN;
    endfunction

    // Drop coh_req that stayed high through a block reset
    function void drop_stale();
      coh_req = 1'b0;
      link = LINK_OFF;
    endfunction

    function void start_random(int unsigned ops);
      ops_left  = ops;
      random_on = 1'b1;
    endfunction

    function bit joined();
      return link == LINK_ON && in_coh_ack;
    endfunction

    function bit idle();
      return txns.size() == 0 && dup_owed.size() == 0 && wbb_state.size() == 0 && req_q.size() == 0 &&
          srsp_q.size() == 0 && wdat_q.size() == 0 && snoops.size() == 0 &&
          (!random_on || ops_left == 0);
    endfunction

    function bit done(int ticket);
      return results.exists(ticket) && results[ticket].kind != END_NONE;
    endfunction

    function cl_state_e state_of(line_key_t line);
      if (wbb_state.exists(line)) return wbb_state[line];
      if (cache_state.exists(line)) return cache_state[line];
      return CL_I;
    endfunction

    function int held_lines();
      return cache_state.size();
    endfunction

    // ========================================================================
    // Cache contents
    // ========================================================================

    // Position of a line in cache_order, or of the first larger line
    function int order_rank(line_key_t line);
      int low;
      int high;
      low  = 0;
      high = cache_order.size();
      while (low < high) begin
        int middle;
        middle = (low + high) >> 1;
        if (cache_order[middle] < line) low = middle + 1;
        else high = middle;
      end
      return low;
    endfunction

    function void cache_set(line_key_t line, cl_state_e state);
      if (!cache_state.exists(line)) cache_order.insert(order_rank(line), line);
      cache_state[line] = state;
    endfunction

    function void cache_remove(line_key_t line);
      if (cache_state.exists(line)) cache_order.delete(order_rank(line));
      cache_state.delete(line);
      cache_data.delete(line);
    endfunction

    // ========================================================================
    // Requests
    // ========================================================================

    function int free_txid();
      int start;
      start = $urandom_range(63);
      for (int i = 0; i < 64; i++) begin
        if (!txns.exists((start + i) % 64) && !dup_owed.exists((start + i) % 64)) begin
          return (start + i) % 64;
        end
      end
      return -1;
    endfunction

    // Queue a request. A faulty request changes nothing in the cache; a
    // duplicate reuses the ID of the transaction named by dup_ticket.
    function int request(logic [3:0] op, line_key_t line, bit store_after = 1'b0,
                         fault_e fault = FAULT_NONE, int dup_ticket = -1);
      cghn_txn txn;
      req_item_t item;
      int txid;
      int ticket;

      ticket = next_ticket++;
      results[ticket] = '{txid: -1, kind: END_NONE, grant: GRANT_I, err: ERR_NONE,
                          issued: cycle, ended: 0};

      // Duplicate of a live transaction, answered by error 5 at any time
      if (fault == FAULT_DUP_ID) begin
        txid = -1;
        foreach (txns[i]) if (txns[i].ticket == dup_ticket) txid = i;
        if (txid < 0) rm.fail($sformatf("cluster %0d: no live transaction to duplicate", id));
        if (!dup_owed.exists(txid)) dup_owed[txid] = 0;
        dup_owed[txid]++;
        results[ticket].kind = END_ERROR;
        results[ticket].err = ERR_DUP_ID;
      end else begin
        txid = free_txid();
        if (txid < 0) rm.fail($sformatf("cluster %0d: no free transaction ID", id));
        txn = new();
        txn.txid           = txid;
        txn.ticket         = ticket;
        txn.op             = op;
        txn.line           = line;
        txn.issued         = cycle;
        txn.store_after    = store_after;
        txn.state_at_issue = state_of(line);
        case (fault)
          FAULT_PARITY:    txn.expect_err = ERR_PARITY;
          FAULT_OPCODE:    txn.expect_err = ERR_OPCODE;
          FAULT_OFFSET:    txn.expect_err = ERR_FIELD;
          FAULT_QUARTER:   txn.expect_err = ERR_QUARTER;
          FAULT_NO_CREDIT: txn.expect_err = ERR_NO_CREDIT;
          FAULT_ILLEGAL_REQ: txn.expect_err = ERR_ILLEGAL;
          default:         txn.expect_err = ERR_NONE;
        endcase
        txns[txid] = txn;

        // Requests that reach the snoop filter hold the line
        if (txn.expect_err inside {ERR_NONE, ERR_ILLEGAL}) begin
          if (busy.exists(line)) begin
            rm.fail($sformatf("cluster %0d: request for busy line %h", id, line));
          end
          busy[line] = txid;
          txn.holds_line = 1'b1;
          if (!rm.pending.exists(line)) rm.pending[line] = 0;
          txn.alone_at_issue = rm.pending[line] == 0;
          rm.pending[line]++;
          txn.presence_at_issue = rm.presence_of(line);
          txn.owners_at_issue = rm.owners_of(line);
          rm.note(line, id, NOTE_REQUEST, int'(op), -1, CL_I, WDAT_INVALID);
          if (txn.expect_err == ERR_NONE) start_request(txn, fault);
        end
      end

      results[ticket].txid = txid;
      trace(line, $sformatf("cluster %0d issues op %0d id %0d fault %s in state %s", id, op, txid,
                            fault.name(), state_name(state_of(line))));
      item.flit.op     = req_op_e'(op);
      item.flit.txn_id = txid_t'(txid);
      item.flit.addr   = line_addr(line);
      item.flit        = req_with_parity(item.flit);
      item.no_credit   = fault == FAULT_NO_CREDIT;
      item.ticket      = ticket;
      item.fault       = fault;
      item.line        = line;
      item.dup_txid    = fault == FAULT_DUP_ID ? txid : -1;
      case (fault)
        FAULT_PARITY:  item.flit.parity = ~item.flit.parity;
        FAULT_OFFSET: begin
          item.flit.addr[OFFSET_W-1:0] = 6'(1 + $urandom_range(62));
          item.flit = req_with_parity(item.flit);
        end
        FAULT_QUARTER: begin
          item.flit.addr[IL_LSB+:IL_W] = strap + inst_t'(1 + $urandom_range(2));
          item.flit = req_with_parity(item.flit);
        end
        default: ;
      endcase
      req_q.push_back(item);
      return ticket;
    endfunction

    // Cache side of a request at issue
    function void start_request(cghn_txn txn, fault_e fault);
      line_key_t line;
      line = txn.line;
      case (txn.op)
        REQ_WRITE_BACK: begin
          if (fault == FAULT_ILLEGAL_WB) begin
            wbb_state[line]   = state_of(line);
            wbb_data[line]    = illegal_data();
            wbb_illegal[line] = 1'b1;
          end else begin
            if (!(state_of(line) inside {CL_M, CL_O}) &&
                !(wb_shared_on && state_of(line) == CL_S)) begin
              rm.fail($sformatf("cluster %0d: write-back of line %h in state %s", id, line,
                                state_name(state_of(line))));
            end
            wbb_state[line] = cache_state[line];
            wbb_data[line]  = cache_data[line];
          end
          cache_remove(line);
        end
        REQ_EVICT: begin
          if (state_of(line) inside {CL_M, CL_O}) begin
            rm.fail($sformatf("cluster %0d: evict of dirty line %h", id, line));
          end
          drop(line);
          cover_event(EV_EVICT);
        end
        default: ;
      endcase
    endfunction

    function int read_shared(line_key_t line);
      return request(REQ_READ_SHARED, line);
    endfunction

    function int read_unique(line_key_t line, bit store_after = 1'b1);
      return request(REQ_READ_UNIQUE, line, store_after);
    endfunction

    function int upgrade(line_key_t line, bit store_after = 1'b1);
      return request(REQ_UPGRADE, line, store_after);
    endfunction

    function int write_back(line_key_t line);
      return request(REQ_WRITE_BACK, line);
    endfunction

    function int evict(line_key_t line);
      return request(REQ_EVICT, line);
    endfunction

    // Write new data to a line held E or M
    function void store(line_key_t line);
      line_data_t data;
      if (!(state_of(line) inside {CL_E, CL_M}) || wbb_state.exists(line)) begin
        rm.fail($sformatf("cluster %0d: store to line %h in state %s", id, line,
                          state_name(state_of(line))));
      end
      data = random_data();
      trace(line, $sformatf("cluster %0d stores %h", id, data[BEATS*DATA_W-1-:32]));
      cache_set(line, CL_M);
      cache_data[line] = data;
      rm.set_hold(id, line, CL_M);
      rm.store(id, line, data);
    endfunction

    function void load(line_key_t line);
      rm.check_data(id, line, cache_data[line], $sformatf("load in state %s",
                                                           state_name(cache_state[line])));
    endfunction

    function void drop(line_key_t line);
      trace(line, $sformatf("cluster %0d drops the line", id));
      cache_remove(line);
      rm.set_hold(id, line, CL_I);
    endfunction

    // Clean lines go silently or with Evict, dirty ones are written back
    function void evict_line(line_key_t line);
      case (state_of(line))
        CL_S, CL_E: begin
          if ($urandom_range(99) < silent_drop_pct) begin
            drop(line);
            cover_event(EV_SILENT_DROP);
          end else begin
            void'(evict(line));
          end
        end
        CL_M, CL_O: void'(write_back(line));
        default: ;
      endcase
    endfunction

    // ========================================================================
    // Random traffic
    // ========================================================================

    function void random_op();
      line_key_t line;
      int roll;

      if (!random_on || ops_left == 0 || pool.size() == 0) return;
      if (txns.size() >= max_outstanding) return;
      if ($urandom_range(99) >= issue_pct) return;
      if (misbehaving && random_fault()) begin
        ops_left--;
        return;
      end

      line = pool[$urandom_range(pool.size() - 1)];
      if (busy.exists(line) || wbb_state.exists(line)) return;
      ops_left--;
      roll = $urandom_range(99);

      case (state_of(line))
        CL_I: begin
          if (held_lines() >= cache_lines) begin
            evict_some();
          end else if (roll < cmo_pct) begin
            random_cmo(line);
          end else if (roll < cmo_pct + store_pct) begin
            maybe_duplicate(read_unique(line));
          end else begin
            maybe_duplicate(read_shared(line));
          end
        end
        CL_S: begin
          if (roll < store_pct) void'(upgrade(line));
          else if (roll < store_pct + evict_pct) evict_line(line);
          else if (roll < store_pct + evict_pct + cmo_pct) begin
            // The home takes the requester's bit on a clean line as stale
            drop(line);
            random_cmo(line);
          end else load(line);
        end
        CL_E: begin
          if (roll < store_pct) store(line);
          else if (roll < store_pct + evict_pct) evict_line(line);
          else load(line);
        end
        CL_M: begin
          if (roll < store_pct) store(line);
          else if (roll < store_pct + evict_pct) evict_line(line);
          else load(line);
        end
        CL_O: begin
          if (roll < store_pct) void'(upgrade(line));
          else if (roll < store_pct + evict_pct) evict_line(line);
          else if (roll < store_pct + evict_pct + cmo_pct && owner_cmo_on) random_cmo(line);
          else load(line);
        end
        default: ;
      endcase
    endfunction

    function void random_cmo(line_key_t line);
      int roll;
      roll = $urandom_range(make_invalid_on ? 2 : 1);
      case (roll)
        0:       void'(request(REQ_CLEAN_SHARED, line));
        1:       void'(request(REQ_CLEAN_INVALID, line));
        default: void'(request(REQ_MAKE_INVALID, line));
      endcase
    endfunction

    // A random line that is neither busy nor kept, counted in key order.
    // The few lines left out are skipped by rank, which avoids a walk over
    // the whole cache for every miss of a full cache.
    function void evict_some();
      int skipped[$];
      int count;
      int pick;
      foreach (busy[line]) begin
        if (cache_state.exists(line) && !keep_lines.exists(line)) begin
          skipped.push_back(order_rank(line));
        end
      end
      foreach (keep_lines[line]) if (cache_state.exists(line)) skipped.push_back(order_rank(line));
      count = cache_order.size() - skipped.size();
      if (count == 0) return;
      pick = $urandom_range(count - 1);
      skipped.sort();
      foreach (skipped[i]) if (skipped[i] <= pick) pick++;
      evict_line(cache_order[pick]);
    endfunction

    // ========================================================================
    // Responses
    // ========================================================================

    function void finish(cghn_txn txn, end_kind_e kind, grant_e grant, err_e err);
      trace(txn.line, $sformatf("cluster %0d op %0d id %0d ends %s grant %s err %0d", id, txn.op,
                                txn.txid, kind.name(), grant.name(), err));
      results[txn.ticket].kind  = kind;
      results[txn.ticket].grant = grant;
      results[txn.ticket].err   = err;
      results[txn.ticket].ended = cycle;
      if (txn.holds_line) begin
        busy.delete(txn.line);
        rm.pending[txn.line]--;
        rm.note(txn.line, id, NOTE_END, int'(txn.op), int'(txn.trk_idx), CL_I, WDAT_INVALID);
      end
      txns.delete(txn.txid);

      // A duplicate not yet sent would now be a fresh request, so it is withdrawn
      for (int i = req_q.size() - 1; i >= 0; i--) begin
        if (req_q[i].dup_txid == txn.txid) begin
          results[req_q[i].ticket].ended = cycle;
          if (--dup_owed[txn.txid] == 0) dup_owed.delete(txn.txid);
          req_q.delete(i);
        end
      end
    endfunction

    function void queue_ack(trk_t trk_idx);
      srsp_item_t item;
      item.flit.op      = SRSP_COMP_ACK;
      item.flit.trk_idx = trk_idx;
      item.flit.way     = '0;
      item.flit.state   = CL_I;
      item.flit         = srsp_with_parity(item.flit);
      item.is_ack       = 1'b1;
      item.line         = '0;
      item.bad_sources  = 0;

      // A snoop response naming the index of this CompAck, which no snoop uses
      if (misbehaving && wrong_snoop_pct != 0 && $urandom_range(99) < wrong_snoop_pct && room()) begin
        srsp_item_t wrong;
        faults_sent["wrong identifier"]++;
        wrong.flit.op      = SRSP_SNP_RESP;
        wrong.flit.trk_idx = trk_idx;
        wrong.flit.way     = '0;
        wrong.flit.state   = CL_I;
        wrong.flit         = srsp_with_parity(wrong.flit);
        wrong.is_ack       = 1'b0;
        wrong.line         = '0;
        wrong.bad_sources  = 1 << SYN_BAD_SRSP;
        srsp_q.push_back(wrong);
      end
      push_srsp(item);
      rm.trk_claim(id, trk_idx, "CompAck");
    endfunction

    // Both beats of CompData are in
    function void read_done(cghn_txn txn, line_data_t data);
      cl_state_e state;
      line_key_t line;
      line = txn.line;
      if (txn.expect_err != ERR_NONE) served_faulty(txn);

      case (txn.op)
        REQ_READ_SHARED: begin
          if (!(txn.grant inside {GRANT_SC, GRANT_UC})) bad_grant(txn, "CompData");
          cover_event(txn.grant == GRANT_SC ? EV_READ_SHARED_SC : EV_READ_SHARED_UC);
        end
        REQ_READ_UNIQUE: begin
          if (!(txn.grant inside {GRANT_UC, GRANT_UD})) bad_grant(txn, "CompData");
          cover_event(txn.grant == GRANT_UC ? EV_READ_UNIQUE_UC : EV_READ_UNIQUE_UD);
        end
        REQ_UPGRADE: begin
          if (!(txn.grant inside {GRANT_UC, GRANT_UD})) bad_grant(txn, "CompData");
          cover_event(EV_UPGRADE_AS_READ_UNIQUE);
        end
        default: begin
          rm.fail($sformatf("cluster %0d: CompData for op %0d", id, txn.op));
        end
      endcase

      rm.check_not_poisoned(id, txn.op, line, txn.sent);
      rm.check_data(id, line, data, $sformatf("CompData for op %0d", txn.op));
      lines_read++;

      case (txn.grant)
        GRANT_SC: state = CL_S;
        GRANT_UC: state = CL_E;
        default:  state = CL_M;
      endcase
      cache_set(line, state);
      cache_data[line] = data;
      rm.set_hold(id, line, state);
      if (state != CL_S) rm.check_sole(id, line, txn.grant.name());
      if (txn.alone_at_issue) begin
        rm.exact_check(id, txn.op, line, txn.issued, txn.trk_idx, 1'b1, txn.grant,
                       txn.presence_at_issue, txn.owners_at_issue);
      end

      queue_ack(txn.trk_idx);
      if (silent_after_read) silent = 1'b1;
      finish(txn, END_DATA, txn.grant, ERR_NONE);
      if (txn.store_after && state != CL_S) store(line);
    endfunction

    function void bad_grant(cghn_txn txn, string what);
      rm.fail($sformatf("cluster %0d: %s with grant %s for op %0d line %h", id, what,
                        txn.grant.name(), txn.op, txn.line));
    endfunction

    function void take_dat(dat_flit_t flit);
      cghn_txn txn;
      if (!txns.exists(int'(flit.txn_id))) begin
        rm.fail($sformatf("cluster %0d: DAT for transaction ID %0d that is not live", id,
                          flit.txn_id));
        return;
      end
      txn = txns[int'(flit.txn_id)];
      if (!txn.beat0_seen) begin
        if (flit.beat != 1'b0) rm.fail($sformatf("cluster %0d: DAT beat 1 first", id));
        rm.trk_check(id, flit.trk_idx, "DAT");
        txn.beat0_seen = 1'b1;
        txn.beat0_data = flit.data;
        txn.trk_idx    = flit.trk_idx;
        txn.grant      = flit.grant;
      end else begin
        if (flit.beat != 1'b1 || flit.trk_idx != txn.trk_idx || flit.grant != txn.grant) begin
          rm.fail($sformatf("cluster %0d: DAT beat 1 does not match beat 0", id));
        end
        read_done(txn, {flit.data, txn.beat0_data});
      end
    endfunction

    function void take_rsp(rsp_flit_t flit);
      cghn_txn txn;
      if (flit.op == RSP_ERROR && flit.err == ERR_DUP_ID && dup_owed.exists(int'(flit.txn_id))) begin
        if (--dup_owed[int'(flit.txn_id)] == 0) dup_owed.delete(int'(flit.txn_id));
        errors_seen[ERR_DUP_ID]++;
        cover_event(EV_ERR_DUP_ID);
        return;
      end
      if (!txns.exists(int'(flit.txn_id))) begin
        rm.fail($sformatf("cluster %0d: RSP op %0d err %0d for transaction ID %0d that is not live",
                          id, flit.op, flit.err, flit.txn_id));
        return;
      end
      txn = txns[int'(flit.txn_id)];
      if (flit.op != RSP_ERROR && flit.err != ERR_NONE) begin
        rm.fail($sformatf("cluster %0d: RSP op %0d carries error code %0d", id, flit.op, flit.err));
      end

      case (flit.op)
        RSP_ERROR: take_error(txn, flit.err);
        RSP_COMP: begin
          if (txn.expect_err != ERR_NONE) served_faulty(txn);
          if (txn.expect_err == ERR_NONE) take_comp(txn, flit);
        end
        RSP_WR_GRANT: begin
          if (txn.expect_err != ERR_NONE) served_faulty(txn);
          else take_grant(txn, flit);
        end
        default: rm.fail($sformatf("cluster %0d: RSP op %0d", id, flit.op));
      endcase
    endfunction

    // An illegal request is legal again once a snoop took the owner's copy
    function void served_faulty(cghn_txn txn);
      if (txn.expect_err == ERR_ILLEGAL && txn.crossed) begin
        rm.cancel_synd(txn.synd_tag);
        txn.expect_err = ERR_NONE;
        return;
      end
      rm.fail($sformatf("cluster %0d: request ID %0d expecting error %0d was served", id, txn.txid,
                        txn.expect_err));
    endfunction

    function void take_comp(cghn_txn txn, rsp_flit_t flit);
      line_key_t line;
      cl_state_e state;
      line = txn.line;
      rm.check_not_poisoned(id, txn.op, line, txn.sent);

      case (txn.op)
        REQ_UPGRADE: begin
          state = state_of(line);
          if (!((state == CL_S && flit.grant == GRANT_UC) ||
                (state == CL_O && flit.grant == GRANT_UD))) begin
            rm.fail($sformatf("cluster %0d: Comp %s for Upgrade of line %h held %s", id,
                              flit.grant.name(), line, state_name(state)));
          end
          rm.trk_check(id, flit.trk_idx, "Comp");
          state = flit.grant == GRANT_UD ? CL_M : CL_E;
          cache_set(line, state);
          rm.set_hold(id, line, state);
          rm.check_sole(id, line, flit.grant.name());
          if (txn.alone_at_issue) begin
            rm.exact_check(id, txn.op, line, txn.issued, flit.trk_idx, 1'b0, flit.grant,
                           txn.presence_at_issue, txn.owners_at_issue);
          end
          cover_event(flit.grant == GRANT_UD ? EV_UPGRADE_COMP_UD : EV_UPGRADE_COMP_UC);
          queue_ack(flit.trk_idx);
          if (silent_after_read) silent = 1'b1;
          finish(txn, END_COMP, flit.grant, ERR_NONE);
          if (txn.store_after) store(line);
        end
        REQ_EVICT: begin
          // An Evict sent as an illegal request drops what the snoop left
          if (txn.crossed && state_of(line) != CL_I) drop(line);
          finish(txn, END_COMP, flit.grant, ERR_NONE);
        end
        REQ_CLEAN_SHARED, REQ_CLEAN_INVALID, REQ_MAKE_INVALID: begin
          case (txn.op)
            REQ_CLEAN_SHARED:  cover_event(EV_CLEAN_SHARED);
            REQ_CLEAN_INVALID: cover_event(EV_CLEAN_INVALID);
            default:           cover_event(EV_MAKE_INVALID);
          endcase
          if (txn.alone_at_issue) begin
            rm.exact_check(id, txn.op, line, txn.issued, flit.trk_idx, 1'b0, flit.grant,
                           txn.presence_at_issue, txn.owners_at_issue);
          end
          finish(txn, END_COMP, flit.grant, ERR_NONE);
        end
        default: begin
          rm.fail($sformatf("cluster %0d: Comp for op %0d line %h", id, txn.op, line));
        end
      endcase
    endfunction

    // Send the write-back data with the state held now
    function void take_grant(cghn_txn txn, rsp_flit_t flit);
      line_key_t   line;
      wdat_state_e data_state;
      wdat_item_t  item;
      line = txn.line;
      if (txn.op != REQ_WRITE_BACK) begin
        rm.fail($sformatf("cluster %0d: write grant for op %0d", id, txn.op));
        return;
      end
      if (wbb_illegal.exists(line)) begin
        data_state = WDAT_DIRTY;
      end else if (wb_data_invalid) begin
        data_state = WDAT_INVALID;
        if (wbb_state[line] inside {CL_M, CL_O}) rm.mark_lost(line);
      end else if (wb_data_clean && wbb_state[line] inside {CL_M, CL_O}) begin
        data_state = WDAT_CLEAN;
      end else begin
        case (wbb_state[line])
          CL_M, CL_O: data_state = WDAT_DIRTY;
          CL_E, CL_S: data_state = WDAT_CLEAN;
          default:    data_state = WDAT_INVALID;
        endcase
      end
      case (data_state)
        WDAT_DIRTY:   cover_event(EV_WB_DIRTY);
        WDAT_CLEAN:   cover_event(EV_WB_CLEAN);
        default:      cover_event(EV_WB_INVALID);
      endcase
      rm.trk_claim(id, flit.trk_idx, "write data");

      // The specification clears the bit of an owner that writes back dirty
      // data, and leaves it open for clean or invalid data. Dirty data of a
      // non-owner is logged once, as an illegal request.
      if (wbb_illegal.exists(line) || data_state != WDAT_DIRTY) rm.presence_unsure(line);
      else rm.presence_clear(id, line);
      for (int beat = 0; beat < BEATS; beat++) begin
        item.flit.trk_idx  = flit.trk_idx;
        item.flit.beat     = beat_t'(beat);
        item.flit.state    = data_state;
        item.flit.data     = data_state == WDAT_INVALID ? '0 : wbb_data[line][beat*DATA_W+:DATA_W];
        item.flit          = wdat_with_parity(item.flit);
        item.wb_last       = beat == BEATS - 1;
        item.line          = line;
        item.txid          = txn.txid;
        item.bad_sources   = wbb_illegal.exists(line) && beat == 0 ? 1 << SYN_ILLEGAL : 0;
        item.bad_optional  = 1'b0;
        push_wdat(item);
      end
      wbb_state.delete(line);
      wbb_data.delete(line);
      wbb_illegal.delete(line);
      rm.set_hold(id, line, CL_I);
      lines_written_back++;
      finish(txn, END_GRANT, GRANT_I, ERR_NONE);
    endfunction

    function void take_error(cghn_txn txn, err_e err);
      line_key_t line;
      line = txn.line;
      errors_seen[err]++;
      case (err)
        ERR_PARITY:    cover_event(EV_ERR_PARITY);
        ERR_OPCODE:    cover_event(EV_ERR_OPCODE);
        ERR_FIELD:     cover_event(EV_ERR_FIELD);
        ERR_QUARTER:   cover_event(EV_ERR_QUARTER);
        ERR_DUP_ID:    cover_event(EV_ERR_DUP_ID);
        ERR_NO_CREDIT: cover_event(EV_ERR_NO_CREDIT);
        ERR_ILLEGAL:   cover_event(EV_ERR_ILLEGAL);
        ERR_POISON:    cover_event(EV_ERR_POISON);
        ERR_MEMORY:    cover_event(EV_ERR_MEMORY);
        ERR_SET_FULL:  cover_event(EV_ERR_SET_FULL);
        default:       ;
      endcase

      if (txn.expect_err != ERR_NONE) begin
        if (err != txn.expect_err) begin
          rm.fail($sformatf("cluster %0d: ID %0d got error %0d, expected %0d", id, txn.txid, err,
                            txn.expect_err));
        end
        finish(txn, END_ERROR, GRANT_I, err);
        return;
      end

      // The line counts as not held after an error
      if (wbb_state.exists(line)) begin
        if (wbb_state[line] inside {CL_M, CL_O} && !wbb_illegal.exists(line)) rm.mark_lost(line);
        wbb_state.delete(line);
        wbb_data.delete(line);
        wbb_illegal.delete(line);
        rm.set_hold(id, line, CL_I);
      end
      if (cache_state.exists(line)) begin
        if (cache_state[line] inside {CL_M, CL_O}) rm.mark_lost(line);
        drop(line);
      end
      finish(txn, END_ERROR, GRANT_I, err);

      // Software clears the poison that a healthy requester met
      if (clear_poison_on && err == ERR_POISON && link == LINK_ON && !busy.exists(line)) begin
        void'(request(REQ_MAKE_INVALID, line));
      end
    endfunction

    // ========================================================================
    // Snoops
    // ========================================================================

    function void answer_snoop(snp_flit_t flit, longint received);
      line_key_t   line;
      bit          in_wbb;
      bit          late;
      bit          no_data;
      cl_state_e   state;
      cl_state_e   next;
      wdat_state_e data_state;
      srsp_item_t  response;
      wdat_item_t  beat_item;
      line_data_t  data;

      line = line_of(flit.addr);
      if (flit.addr[OFFSET_W-1:0] != '0 || flit.addr[IL_LSB+:IL_W] != strap) begin
        rm.fail($sformatf("cluster %0d: snoop address %h", id, flit.addr));
      end
      last_snoop[line] = flit.op;

      // Never answered
      if (fatal_allowed() && missing_snoop_pct != 0 && $urandom_range(99) < missing_snoop_pct) begin
        trace(line, $sformatf("cluster %0d leaves snoop trk %0d unanswered", id, flit.trk_idx));
        faults_sent["missing answer"]++;
        note_fatal(received, 1);
        rm.note(line, id, NOTE_SNOOP_ODD, int'(flit.op), int'(flit.trk_idx), CL_I, WDAT_INVALID);
        return;
      end

      in_wbb = wbb_state.exists(line);
      state  = state_of(line);
      data   = in_wbb ? wbb_data[line] : (cache_data.exists(line) ? cache_data[line] : '0);
      if (state == CL_I && busy.exists(line) &&
          txns[busy[line]].op inside {REQ_READ_SHARED, REQ_READ_UNIQUE}) begin
        cover_event(EV_SNP_PENDING_READ);
      end
      if (state == CL_I) cover_event(EV_SNP_MISS);
      if (in_wbb) cover_event(EV_WB_SNOOPED);

      next = state;
      data_state = WDAT_INVALID;
      case (flit.op)
        SNP_SHARED: begin
          cover_event(EV_SNP_SHARED);
          case (state)
            CL_E: begin next = CL_S; data_state = WDAT_CLEAN; end
            CL_M: begin next = CL_O; data_state = WDAT_DIRTY; end
            CL_O: begin next = CL_O; data_state = WDAT_DIRTY; end
            default: ;
          endcase
        end
        SNP_UNIQUE: begin
          cover_event(EV_SNP_UNIQUE);
          next = CL_I;
          case (state)
            CL_E:       data_state = WDAT_CLEAN;
            CL_M, CL_O: data_state = WDAT_DIRTY;
            default: ;
          endcase
        end
        SNP_INVALID: begin
          cover_event(EV_SNP_INVALID);
          next = CL_I;
        end
        SNP_CLEAN_SHARED: begin
          cover_event(EV_SNP_CLEAN_SHARED);
          case (state)
            CL_M: begin next = CL_E; data_state = WDAT_DIRTY; end
            CL_O: begin next = CL_S; data_state = WDAT_DIRTY; end
            default: ;
          endcase
        end
        SNP_CLEAN_INVALID: begin
          cover_event(EV_SNP_CLEAN_INVALID);
          if (!rm.pending.exists(line) || rm.pending[line] == 0) cover_event(EV_BACK_INVALIDATION);
          next = CL_I;
          if (state inside {CL_M, CL_O}) data_state = WDAT_DIRTY;
        end
        SNP_QUERY: begin
          cover_event(EV_SNP_QUERY);
          if (rm.pending.exists(line) && rm.pending[line] != 0) cover_event(EV_SNP_QUERY_CROSSING);
        end
        default: begin
          rm.fail($sformatf("cluster %0d: snoop op %0d", id, flit.op));
          return;
        end
      endcase
      trace(line, $sformatf("cluster %0d snoop %s trk %0d in state %s%s", id, flit.op.name(),
                            flit.trk_idx, state_name(state), in_wbb ? " (write-back buffer)" : ""));
      if (data_state == WDAT_DIRTY) cover_event(EV_SNP_DIRTY_DATA);
      if (data_state == WDAT_CLEAN) cover_event(EV_SNP_CLEAN_DATA);

      // Answer held back past the timeout, or data promised and never sent
      late = fatal_allowed() && late_snoop_pct != 0 && $urandom_range(99) < late_snoop_pct;
      no_data = !late && fatal_allowed() && data_state != WDAT_INVALID && missing_data_pct != 0 &&
          $urandom_range(99) < missing_data_pct;
      // Snoop data that never comes is a write data wait
      if (late || no_data) begin
        note_fatal(received, no_data ? 2 : 1);
        if (data_state != WDAT_INVALID) begin
          withheld[line] = (withheld.exists(line) && withheld[line]) || data_state == WDAT_DIRTY;
        end
        trace(line, $sformatf("cluster %0d %s trk %0d", id, late ? "answers late" :
                              "sends no snoop data", flit.trk_idx));
        faults_sent[late ? "late answer" : "missing data"]++;
      end
      rm.note(line, id, late || no_data ? NOTE_SNOOP_ODD : NOTE_SNOOP, int'(flit.op),
              int'(flit.trk_idx), flit.op == SNP_QUERY ? state : next, data_state);

      // New state, in the write-back buffer or the cache
      if (in_wbb) begin
        wbb_state[line] = next;
      end else if (next == CL_I) begin
        cache_remove(line);
      end else begin
        cache_set(line, next);
      end
      rm.set_hold(id, line, next);
      if (busy.exists(line) && txns[busy[line]].expect_err == ERR_ILLEGAL && next != CL_O) begin
        txns[busy[line]].crossed = 1'b1;
      end

      // A response that breaks the snoop table, followed by the right one
      if (!late && wrong_snoop_pct != 0 && $urandom_range(99) < wrong_snoop_pct && room()) begin
        wrong_response(flit, state, line);
      end

      response.flit.op      = data_state == WDAT_INVALID ? SRSP_SNP_RESP : SRSP_SNP_RESP_DATA;
      response.flit.trk_idx = flit.trk_idx;
      response.flit.way     = flit.way;
      response.flit.state   = flit.op == SNP_QUERY ? state : next;
      response.flit         = srsp_with_parity(response.flit);
      response.is_ack       = 1'b0;
      response.line         = line;
      response.bad_sources  = 0;
      if (late) late_q.push_back('{is_srsp: 1'b1, srsp: response.flit, wdat: '0, line: line,
                                   due: cycle + late_delay});
      else if (answer_lag != 0 || data_lag != 0) begin
        lag_q.push_back('{is_srsp: 1'b1, srsp: response, wdat: '{default: '0},
                          due: cycle + answer_lag});
      end else push_srsp(response);

      if (data_state != WDAT_INVALID && !no_data) begin
        for (int beat = 0; beat < BEATS; beat++) begin
          beat_item.flit.trk_idx = flit.trk_idx;
          beat_item.flit.beat    = beat_t'(beat);
          beat_item.flit.state   = data_state;
          beat_item.flit.data    = data[beat*DATA_W+:DATA_W];
          beat_item.flit         = wdat_with_parity(beat_item.flit);
          beat_item.wb_last      = 1'b0;
          beat_item.line         = line;
          beat_item.bad_sources  = 0;
          beat_item.bad_optional = 1'b0;
          if (late) late_q.push_back('{is_srsp: 1'b0, srsp: '0, wdat: beat_item.flit, line: line,
                                       due: cycle + late_delay});
          else if (answer_lag != 0 || data_lag != 0) begin
            lag_q.push_back('{is_srsp: 1'b0, srsp: '{default: '0}, wdat: beat_item,
                              due: cycle + data_lag});
          end else push_wdat(beat_item);
        end
      end
    endfunction

    // ========================================================================
    // Faults
    // ========================================================================

    // Room in the syndrome log for one more logged fault
    function bit room();
      return rm.synd_open() < int'(synd_room);
    endfunction

    // Faults that end in a fence wait a while after each join
    function bit fatal_allowed();
      return cycle - join_cycle > longint'(fatal_quiet);
    endfunction

    function void note_fatal(longint since, int bits);
      fence_bits |= bits;
      if (fatal_since < 0) fatal_since = since;
      if (owed_since < 0 || since < owed_since) owed_since = since;
    endfunction

    function void go_silent();
      silent = 1'b1;
      faults_sent["silent"]++;
      fence_bits |= 7;
      if (fatal_since < 0) fatal_since = cycle;
      if (owed_since < 0 && (srsp_q.size() != 0 || wdat_q.size() != 0 || snoops.size() != 0)) begin
        owed_since = cycle;
      end
    endfunction

    function err_e fault_code(fault_e fault);
      case (fault)
        FAULT_PARITY:      return ERR_PARITY;
        FAULT_OPCODE:      return ERR_OPCODE;
        FAULT_OFFSET:      return ERR_FIELD;
        FAULT_QUARTER:     return ERR_QUARTER;
        FAULT_NO_CREDIT:   return ERR_NO_CREDIT;
        FAULT_DUP_ID:      return ERR_DUP_ID;
        FAULT_ILLEGAL_REQ: return ERR_ILLEGAL;
        default:           return ERR_NONE;
      endcase
    endfunction

    // A state that no starting state gives for the snoop
    function cl_state_e wrong_state(snp_op_e op);
      case (op)
        SNP_SHARED:       return CL_M;
        SNP_CLEAN_SHARED: return CL_O;
        SNP_QUERY:        return cl_state_e'(3'd5 + 3'($urandom_range(2)));
        default:          return CL_S;
      endcase
    endfunction

    // A wrong state, or data for a snoop that never takes data
    function void wrong_response(snp_flit_t flit, cl_state_e state, line_key_t line);
      srsp_item_t response;
      wdat_item_t beat_item;
      bit         with_data;
      line_data_t bad_data;
      bad_data  = illegal_data();
      with_data = flit.op inside {SNP_INVALID, SNP_QUERY} && $urandom_range(1) == 1;
      faults_sent[with_data ? "data not due" : "wrong state"]++;
      response.flit.op      = with_data ? SRSP_SNP_RESP_DATA : SRSP_SNP_RESP;
      response.flit.trk_idx = flit.trk_idx;
      response.flit.way     = flit.way;
      response.flit.state   = with_data ? (flit.op == SNP_QUERY ? state : CL_I) : wrong_state(flit.op);
      response.flit         = srsp_with_parity(response.flit);
      response.is_ack       = 1'b0;
      response.line         = line;
      response.bad_sources  = 1 << SYN_BAD_SRSP;
      srsp_q.push_back(response);
      if (with_data) begin
        for (int beat = 0; beat < BEATS; beat++) begin
          beat_item.flit.trk_idx = flit.trk_idx;
          beat_item.flit.beat    = beat_t'(beat);
          beat_item.flit.state   = WDAT_DIRTY;
          beat_item.flit.data    = bad_data[beat*DATA_W+:DATA_W];
          beat_item.flit         = wdat_with_parity(beat_item.flit);
          beat_item.wb_last      = 1'b0;
          beat_item.line         = line;
          beat_item.bad_sources  = 1 << SYN_BAD_WDAT;
          beat_item.bad_optional = 1'b0;
          wdat_q.push_back(beat_item);
        end
      end
      trace(line, $sformatf("cluster %0d sends a wrong answer to trk %0d", id, flit.trk_idx));
    endfunction

    // Queue an SRSP flit, at times behind a copy with bad parity
    function void push_srsp(srsp_item_t item);
      if (misbehaving && srsp_parity_pct != 0 && $urandom_range(99) < srsp_parity_pct && room()) begin
        srsp_item_t copy;
        faults_sent["SRSP parity"]++;
        copy = item;
        copy.flit.parity = ~copy.flit.parity;
        copy.is_ack      = 1'b0;
        copy.bad_sources = item.is_ack ? (1 << SYN_BAD_SRSP) | (1 << SYN_BAD_COMP_ACK) :
            1 << SYN_BAD_SRSP;
        srsp_q.push_back(copy);
      end
      srsp_q.push_back(item);
    endfunction

    function void push_wdat(wdat_item_t item);
      if (misbehaving && wdat_parity_pct != 0 && $urandom_range(99) < wdat_parity_pct && room()) begin
        wdat_item_t copy;
        faults_sent["WDAT parity"]++;
        copy = item;
        copy.flit.parity  = ~copy.flit.parity;
        copy.wb_last      = 1'b0;
        copy.bad_sources  = 1 << SYN_BAD_WDAT;
        copy.bad_optional = 1'b0;
        wdat_q.push_back(copy);
      end
      wdat_q.push_back(item);
    endfunction

    // ========================================================================
    // Directed refusals
    // ========================================================================

    // A snoop response with bad parity, which the ingress refuses, or one
    // for a snoop that was never sent, which the snoop engine refuses
    function void refuse_srsp(trk_t trk_idx, bit parity_bad);
      srsp_item_t item;
      item.flit.op      = SRSP_SNP_RESP;
      item.flit.trk_idx = trk_idx;
      item.flit.way     = '0;
      item.flit.state   = CL_I;
      item.flit         = srsp_with_parity(item.flit);
      if (parity_bad) item.flit.parity = ~item.flit.parity;
      item.is_ack       = 1'b0;
      item.line         = '0;
      item.bad_sources  = 1 << SYN_BAD_SRSP;
      srsp_q.push_back(item);
    endfunction

    // A write data beat with bad parity, or one for a tracker index that
    // expects no data of the cluster, both refused by the ingress
    function void refuse_wdat(trk_t trk_idx, bit parity_bad);
      wdat_item_t item;
      item.flit.trk_idx = trk_idx;
      item.flit.beat    = beat_t'($urandom_range(1));
      item.flit.state   = WDAT_CLEAN;
      item.flit.data    = {8{$urandom}};
      item.flit         = wdat_with_parity(item.flit);
      if (parity_bad) item.flit.parity = ~item.flit.parity;
      item.wb_last      = 1'b0;
      item.line         = '0;
      item.txid         = -1;
      item.bad_sources  = 1 << SYN_BAD_WDAT;
      item.bad_optional = 1'b0;
      wdat_q.push_back(item);
    endfunction

    // One fault in place of a normal operation, or none
    function bit random_fault();
      line_key_t line;
      line_key_t held[$];
      fault_e    fault;
      logic [3:0] op;

      if (req_fault_pct != 0 && $urandom_range(99) < req_fault_pct && room()) begin
        case ($urandom_range(3))
          0:       fault = FAULT_PARITY;
          1:       fault = FAULT_OPCODE;
          2:       fault = FAULT_OFFSET;
          default: fault = FAULT_QUARTER;
        endcase
        line = pool[$urandom_range(pool.size() - 1)];
        op = fault == FAULT_OPCODE ? 4'(8 + $urandom_range(7)) : 4'($urandom_range(7));
        void'(request(op, line, 1'b0, fault));
        return 1'b1;
      end

      // Write-back of a shared line with dirty data, or a read or Evict from
      // the owner of an O line
      if (illegal_pct != 0 && $urandom_range(99) < illegal_pct && room()) begin
        foreach (cache_state[held_line]) begin
          if (!busy.exists(held_line) && cache_state[held_line] inside {CL_S, CL_O}) begin
            held.push_back(held_line);
          end
        end
        if (held.size() != 0) begin
          line = held[$urandom_range(held.size() - 1)];
          if (cache_state[line] == CL_S) begin
            faults_sent["FAULT_ILLEGAL_WB"]++;
            void'(request(REQ_WRITE_BACK, line, 1'b0, FAULT_ILLEGAL_WB));
          end else begin
            case ($urandom_range(2))
              0:       op = REQ_READ_SHARED;
              1:       op = REQ_READ_UNIQUE;
              default: op = REQ_EVICT;
            endcase
            void'(request(op, line, 1'b0, FAULT_ILLEGAL_REQ));
          end
          return 1'b1;
        end
      end
      return 1'b0;
    endfunction

    // A duplicate right behind a read, which waits on memory or a snoop
    function void maybe_duplicate(int ticket);
      int txid;
      if (!misbehaving || dup_id_pct == 0 || $urandom_range(99) >= dup_id_pct || !room()) return;
      txid = results[ticket].txid;
      if (!txns.exists(txid)) return;
      void'(request(txns[txid].op, txns[txid].line, 1'b0, FAULT_DUP_ID, ticket));
    endfunction

    // Log entries that a sent flit must produce. A refused request makes
    // its entry in the cycle after it is on the port when no other request
    // of the cluster is in the home, and later otherwise.
    function void expect_req_synd(req_item_t item);
      int txid;
      txid = int'(item.flit.txn_id);
      if (item.fault != FAULT_NONE) faults_sent[item.fault.name()]++;
      case (item.fault)
        FAULT_PARITY, FAULT_OPCODE, FAULT_OFFSET, FAULT_QUARTER, FAULT_NO_CREDIT, FAULT_DUP_ID: begin
          int tag;
          refused_seq[txid].push_back(rm.slot_count(id, SLOT_REQ));
          tag = rm.expect_refusal(SLOT_REQ, 1 << SYN_INGRESS, int'(fault_code(item.fault)), id,
                                  txid, 'h43f, longint'(item.line), item.fault.name(), cycle + 2,
                                  home_requests == 0 ? cycle + 2 : -1);
          if (item.fault != FAULT_DUP_ID && txns.exists(txid)) txns[txid].synd_tag = tag;
        end
        FAULT_ILLEGAL_REQ: begin
          if (txns.exists(txid)) begin
            txns[txid].synd_tag = rm.expect_synd(1 << SYN_ILLEGAL, int'(ERR_ILLEGAL), id, -1, 0,
                                                 longint'(item.line), 1'b1, "illegal request");
          end
        end
        default: ;
      endcase
    endfunction

    // The ingress refuses a flit with bad parity, and the snoop engine a
    // snoop response that breaks the rules. Either makes the entry in the
    // cycle after the flit is on the port.
    function void expect_srsp_synd(srsp_item_t item);
      bit parity_bad;
      if (item.bad_sources == 0) return;
      parity_bad = item.flit.parity != srsp_with_parity(item.flit).parity;
      void'(rm.expect_refusal(parity_bad ? SLOT_SRSP : SLOT_SNOOP, item.bad_sources, -1, id,
                              int'(item.flit.trk_idx), TRK_DEPTH - 1, longint'(32'(item.flit)),
                              parity_bad ? "SRSP with bad parity" : "refused snoop response",
                              cycle + 2, cycle + 2, 1'b1));
    endfunction

    // The ingress refuses write data with bad parity or not expected. Dirty
    // data of a non-owner is logged once as an illegal request, with the
    // write-back's transaction ID and line.
    function void expect_wdat_synd(wdat_item_t item);
      if (item.bad_sources == 0) return;
      if (item.bad_sources == (1 << SYN_BAD_WDAT)) begin
        void'(rm.expect_refusal(SLOT_WDAT, item.bad_sources, -1, id, int'(item.flit.trk_idx),
                                TRK_DEPTH - 1,
                                longint'(32'(item.flit[$bits(wdat_flit_t)-1:DATA_W])),
                                "refused WDAT", cycle + 2, cycle + 2, 1'b1));
      end else begin
        void'(rm.expect_synd(item.bad_sources, int'(ERR_ILLEGAL), id, item.txid, 'h3f,
                             longint'(item.line), !item.bad_optional,
                             "dirty data of a non-owner"));
      end
    endfunction

    // Lagged answer flits join their queues when due
    function void release_lagged();
      lag_item_t keep[$];
      foreach (lag_q[i]) begin
        if (lag_q[i].due > cycle) keep.push_back(lag_q[i]);
        else if (lag_q[i].is_srsp) push_srsp(lag_q[i].srsp);
        else push_wdat(lag_q[i].wdat);
      end
      lag_q = keep;
    endfunction

    // Late answers go out when due, after the fence, with or without credit
    function void send_late();
      bit srsp_sent;
      bit wdat_sent;
      srsp_sent = srsp_valid;
      wdat_sent = wdat_valid;
      while (late_q.size() != 0 && late_q[0].due <= cycle) begin
        if (late_q[0].is_srsp) begin
          if (srsp_sent) break;
          srsp_valid = 1'b1;
          srsp_flit  = late_q[0].srsp;
          srsp_sent  = 1'b1;
        end else begin
          if (wdat_sent) break;
          wdat_valid = 1'b1;
          wdat_flit  = late_q[0].wdat;
          wdat_sent  = 1'b1;
        end
        rm.late_answer(id);
        void'(late_q.pop_front());
      end
    endfunction

    // ========================================================================
    // Link
    // ========================================================================

    function void clear_link();
      req_count  = 0;
      srsp_count = 0;
      wdat_count = 0;
      snp_avail  = 0;
      rsp_avail  = 0;
      dat_avail  = 0;
      snp_owed   = 0;
      rsp_owed   = 0;
      dat_owed   = 0;
      home_requests = 0;
      refused_seq.delete();
      rm.slot_settle(id, cycle + FENCE_DISCARD);
    endfunction

    // Drop everything that belongs to the link and the cache
    function void abandon();
      foreach (txns[i]) begin
        results[txns[i].ticket].kind  = END_ERROR;
        results[txns[i].ticket].err   = ERR_NONE;
        results[txns[i].ticket].ended = cycle;
        if (txns[i].holds_line) rm.pending[txns[i].line]--;
      end
      txns.delete();
      dup_owed.delete();
      busy.delete();
      cache_state.delete();
      cache_data.delete();
      cache_order.delete();
      wbb_state.delete();
      wbb_data.delete();
      wbb_illegal.delete();
      req_q.delete();
      srsp_q.delete();
      // Dirty data that was handed over but never sent is lost with the link
      foreach (wdat_q[i]) begin
        if (wdat_q[i].flit.state == WDAT_DIRTY) rm.mark_lost(wdat_q[i].line);
      end
      wdat_q.delete();
      foreach (lag_q[i]) begin
        if (!lag_q[i].is_srsp && lag_q[i].wdat.flit.state == WDAT_DIRTY) begin
          rm.mark_lost(lag_q[i].wdat.line);
        end
      end
      lag_q.delete();
      snoops.delete();
      random_on = 1'b0;
      clear_link();
    endfunction

    // A request of this cluster that the ports show was not yet decided at
    // the fence: it waits behind an older live transaction of its line, for
    // a way of a set whose every way an older live read holds, or for a
    // back-invalidation in its set that a holder has not yet answered. A
    // request whose memory read or unique grant was seen is left out. Any
    // other request may have been decided or not.
    function bit undecided_at_fence(cghn_txn txn);
      bit     ways_live[line_key_t];
      bit     alone;
      bit     victim_wait;
      int     set;
      if (!txn.holds_line || txn.sent == 0 || txn.home_done || txn.unique_at_port) return 1'b0;
      if (rm.ar_between(txn.line, txn.sent, cycle + 1)) return 1'b0;
      set = rm.set_of(txn.line);
      alone = 1'b1;
      foreach (clusters[c]) begin
        foreach (clusters[c].txns[i]) begin
          cghn_txn other;
          other = clusters[c].txns[i];
          if (other == txn || !other.holds_line || other.sent == 0 || other.home_done) continue;
          if (rm.set_of(other.line) != set) continue;
          alone = 1'b0;
          if (other.line == txn.line && c != id &&
              (other.sent + ORDER_MARGIN <= txn.sent ||
               rm.ar_between(other.line, other.sent, txn.sent))) begin
            return 1'b1;
          end
          if (other.sent + ORDER_MARGIN > txn.sent) continue;
          if (other.line != txn.line &&
              other.op inside {REQ_READ_SHARED, REQ_READ_UNIQUE, REQ_UPGRADE} &&
              rm.ar_between(other.line, other.sent, txn.sent)) begin
            ways_live[other.line] = 1'b1;
          end
        end
      end
      if (txn.op inside {REQ_READ_SHARED, REQ_READ_UNIQUE} && rm.presence_of(txn.line) == '0 &&
          !rm.presence_doubt.exists(txn.line) && !rm.poison_possible(txn.line) &&
          ways_live.size() >= SF_WAYS) begin
        return 1'b1;
      end

      // The only request of its set, and a SnpCleanInvalid of another line of
      // the set with no request on it, sent after it and still unanswered
      victim_wait = 1'b0;
      if (alone) begin
        foreach (clusters[c]) begin
          if (c == id) continue;
          foreach (clusters[c].snoops[i]) begin
            line_key_t victim;
            victim = line_of(clusters[c].snoops[i].flit.addr);
            if (clusters[c].snoops[i].flit.op == SNP_CLEAN_INVALID && victim != txn.line &&
                rm.set_of(victim) == set && clusters[c].snoops[i].received > txn.sent &&
                (!rm.pending.exists(victim) || rm.pending[victim] == 0)) begin
              victim_wait = 1'b1;
            end
          end
        end
      end
      return victim_wait;
    endfunction

    function void fenced();
      bit undecided[int];
      foreach (txns[i]) undecided[i] = undecided_at_fence(txns[i]);
      rm.cluster_fenced(id);
      foreach (withheld[line]) rm.withheld_lost(line, withheld[line]);

      // Dirty data sent just before the fence may still be discarded in the
      // ingress, and then the line is poisoned as if the data never came
      foreach (dirty_sent_line[i]) begin
        if (dirty_sent_cycle[i] >= cycle - FENCE_DISCARD) begin
          rm.mark_lost(dirty_sent_line[i]);
          rm.poison_maybe(dirty_sent_line[i]);
        end
      end
      dirty_sent_line.delete();
      dirty_sent_cycle.delete();

      // A unique grant poisons its line once decided, delivered or not. A
      // grant seen at the port was decided, and so was a ReadUnique or
      // Upgrade whose memory read or snoop was seen. A request shown to be
      // undecided is discarded and poisons nothing. Otherwise whether the
      // home had decided a request sent earlier is not seen at the ports,
      // and a request never sent has no grant.
      foreach (txns[i]) begin
        if (undecided[i]) begin
          trace(txns[i].line, $sformatf("cluster %0d fenced, op %0d undecided", id, txns[i].op));
          if (txns[i].op == REQ_MAKE_INVALID) rm.mi_ended(id, txns[i].line);
          continue;
        end
        if (txns[i].holds_line && txns[i].op inside {REQ_READ_SHARED, REQ_READ_UNIQUE, REQ_UPGRADE}) begin
          if (txns[i].unique_at_port ||
              (txns[i].sent != 0 && txns[i].op != REQ_READ_SHARED &&
               rm.unique_decided(id, txns[i].line, txns[i].sent, cycle))) begin
            rm.unique_grant_fenced(txns[i].line);
          end else if (txns[i].sent != 0) begin
            rm.poison_maybe(txns[i].line);
          end
        end
      end

      // A MakeInvalid in flight may still discard dirty data and clear the
      // poison, before or after the fence poisons the line. One whose Comp
      // reached the port has already taken effect, and one never sent has
      // none.
      foreach (txns[i]) begin
        if (txns[i].holds_line && txns[i].op == REQ_MAKE_INVALID && !txns[i].home_done &&
            txns[i].sent != 0 && !undecided[i]) begin
          rm.fenced_make_invalid(id, txns[i].line);
        end
      end

      // Requests in flight still meet the snoop filter, and the home may log
      // what they meet although their answers are dropped. Flits sent just
      // before the fence and requests still in flight may be discarded.
      rm.relax_synd(id, cycle - FENCE_DISCARD);
      foreach (txns[i]) if (txns[i].synd_tag >= 0) rm.relax_tag(txns[i].synd_tag);
      foreach (txns[i]) begin
        if (txns[i].holds_line && !undecided[i]) begin
          void'(rm.expect_synd((1 << SYN_ILLEGAL) | (1 << SYN_POISON), -1, id, -1, 0,
                               longint'(txns[i].line), 1'b0, "request of a fenced cluster"));
          void'(rm.expect_synd(1 << SYN_SET_FULL, -1, id, int'(txns[i].line) % SF_SETS, 'hfff, -1,
                               1'b0, "request of a fenced cluster", 1'b1));
        end
      end
      withheld.delete();
      abandon();
      fences++;
      fence_cycle = cycle;
      coh_req = 1'b0;
      link = LINK_OFF;
      cover_event(EV_FENCE);
    endfunction

    function void block_reset();
      rm.release_cluster(id);
      abandon();
      rm.slot_reset(id);
      late_q.delete();
      withheld.delete();
      dirty_sent_line.delete();
      dirty_sent_cycle.delete();
      if (coh_req && keep_req_in_reset) begin
        link = LINK_STALE;
      end else begin
        coh_req = 1'b0;
        link = LINK_OFF;
      end
    endfunction

    function void link_update();
      if (in_coh_ack && !prev_ack) begin
        if (cycle - ack_fall_cycle < 5) begin
          rm.fail($sformatf("cluster %0d: coh_ack rose %0d cycles after it fell", id,
                            cycle - ack_fall_cycle));
        end
        if (link == LINK_JOINING) begin
          link = LINK_ON;
          join_cycle = cycle;
          fatal_since = -1;
          owed_since = -1;
          fence_bits = 0;
          clear_link();

          // A request sent ahead of the first credit
          if (misbehaving && join_fault_pct != 0 && $urandom_range(99) < join_fault_pct &&
              pool.size() != 0 && room()) begin
            void'(request(4'($urandom_range(7)), pool[$urandom_range(pool.size() - 1)], 1'b0,
                          FAULT_NO_CREDIT));
          end
          snp_owed = snp_credits;
          rsp_owed = rsp_credits;
          dat_owed = dat_credits;
          cover_event(EV_JOIN);
        end else begin
          rm.fail($sformatf("cluster %0d: coh_ack rose in link state %s", id, link.name()));
        end
      end else if (!in_coh_ack && prev_ack) begin
        ack_fall_cycle = cycle;
        case (link)
          LINK_LEAVING: begin
            rm.cluster_left(id);
            rm.presence_cluster_gone(id);
            clear_link();
            link = LINK_OFF;
            cover_event(EV_LEAVE);
          end
          LINK_ON, LINK_DRAIN: fenced();
          default: rm.fail($sformatf("cluster %0d: coh_ack fell in link state %s", id, link.name()));
        endcase
      end
    endfunction

    // Leaving: write back, drop, then lower coh_req once nothing is left
    function void drain();
      line_key_t lines[$];
      foreach (cache_state[line]) if (!busy.exists(line)) lines.push_back(line);
      foreach (lines[i]) begin
        if (txns.size() < 60) evict_line(lines[i]);
      end
      if (idle() && cache_state.size() == 0) begin
        coh_req = 1'b0;
        link = LINK_LEAVING;
        rm.unsettled_until = cycle + 64'd1_000_000;
      end
    endfunction

    // ========================================================================
    // Cycle
    // ========================================================================

    function void upstream_credit(bit pulse, ref int count, input int limit, input string name);
      if (!pulse) return;
      if (!in_coh_ack && prev_ack) return;
      if (!(in_coh_ack && prev_ack)) begin
        rm.fail($sformatf("cluster %0d: %s credit while coh_ack is low or rising", id, name));
      end
      count++;
      if (count > limit) begin
        rm.fail($sformatf("cluster %0d: %s credits exceed %0d", id, name, limit));
      end
    endfunction

    // A flit in the cycle that coh_ack fell for a fence is reported at the
    // end of the run, so that the rest of the run is still checked, and is
    // not taken
    function bit fence_cycle_flit(string channel);
      if (fence_cycle != cycle || link != LINK_OFF) return 1'b0;
      rm.fail_at_end($sformatf("cluster %0d: %s in the cycle coh_ack fell for a fence", id,
                               channel));
      return 1'b1;
    endfunction

    // Transaction that a response flit answers, or null for the answer to a
    // duplicate ID or a flit that names no live transaction
    function cghn_txn flit_txn(txid_t txn_id, bit dup_answer);
      if (dup_answer && dup_owed.exists(int'(txn_id))) return null;
      if (!txns.exists(int'(txn_id))) return null;
      return txns[int'(txn_id)];
    endfunction

    // Only a write grant and the Comp of an Upgrade leave a message owed to
    // the home. The Comp of an Evict or a maintenance request ends it all.
    function bit rsp_owes(cghn_txn txn, rsp_flit_t flit);
      if (txn == null) return 1'b0;
      return flit.op == RSP_WR_GRANT || (flit.op == RSP_COMP && txn.op == REQ_UPGRADE);
    endfunction

    function bit counts_served(cghn_txn txn);
      return txn.expect_err == ERR_NONE || (txn.expect_err == ERR_ILLEGAL && txn.crossed);
    endfunction

    // The home's side of a response, taken from the port after the requester
    // has had its turn, and whether or not it is silent
    function void home_rsp(cghn_txn txn, rsp_flit_t flit);
      if (txn == null) return;
      if (txn.op == REQ_MAKE_INVALID && flit.op inside {RSP_COMP, RSP_ERROR}) begin
        rm.mi_ended(id, txn.line);
      end
      case (flit.op)
        RSP_COMP: begin
          if (counts_served(txn)) begin
            txn.home_done = 1'b1;
            if (txn.op == REQ_UPGRADE && flit.grant inside {GRANT_UC, GRANT_UD}) begin
              txn.unique_at_port = 1'b1;
            end
            rm.home_comp(id, txn.op, txn.line, txn.issued, txn.sent, flit.grant);
          end
        end
        RSP_ERROR: begin
          if (txn.expect_err == ERR_NONE) rm.home_error(id, txn.op, txn.line, flit.err, txn.issued);
        end
        default: ;
      endcase
    endfunction

    function void home_dat(cghn_txn txn, dat_flit_t flit);
      if (txn != null && flit.grant inside {GRANT_UC, GRANT_UD}) txn.unique_at_port = 1'b1;
      if (txn == null || flit.beat != 1'b1 || !counts_served(txn)) return;
      if (!(txn.op inside {REQ_READ_SHARED, REQ_READ_UNIQUE, REQ_UPGRADE})) return;
      txn.home_done = 1'b1;
      rm.home_data(id, txn.line, txn.sent, flit.grant);
    endfunction

    // Every RSP flit is the final or error response of one request. The
    // entry of a refused request has been made once its error is at the
    // port.
    function void answered(rsp_flit_t flit);
      int txid;
      if (home_requests != 0) home_requests--;
      txid = int'(flit.txn_id);
      if (flit.op != RSP_ERROR || !refused_seq.exists(txid) ||
          !(flit.err inside {ERR_PARITY, ERR_OPCODE, ERR_FIELD, ERR_QUARTER, ERR_DUP_ID,
                             ERR_NO_CREDIT})) begin
        return;
      end
      rm.refusal_made_by(id, SLOT_REQ, refused_seq[txid].pop_front(), cycle);
      if (refused_seq[txid].size() == 0) refused_seq.delete(txid);
    endfunction

    function void receive();
      cghn_txn txn;
      if (in_snp_valid && !fence_cycle_flit("SNP")) begin
        snoops_seen++;
        rm.touch(line_of(in_snp_flit.addr));
        rm.port_snoop(line_of(in_snp_flit.addr), id, int'(in_snp_flit.op));
        if (!snp_parity_ok(in_snp_flit)) rm.fail($sformatf("cluster %0d: SNP parity", id));
        if (snp_avail == 0) rm.fail($sformatf("cluster %0d: SNP without a credit", id));
        snp_avail--;
        rm.trk_check(id, in_snp_flit.trk_idx, "SNP");
        if (!silent) begin
          snoops.push_back('{flit: in_snp_flit,
                             due: cycle + snoop_delay_min +
                                  $urandom_range(snoop_delay_max - snoop_delay_min),
                             received: cycle});
          snp_owed++;
        end else if (owed_since < 0) begin
          owed_since = cycle;
        end
      end
      if (in_rsp_valid && !fence_cycle_flit("RSP")) begin
        if (!rsp_parity_ok(in_rsp_flit)) rm.fail($sformatf("cluster %0d: RSP parity", id));
        if (rsp_avail == 0) rm.fail($sformatf("cluster %0d: RSP without a credit", id));
        rsp_avail--;
        answered(in_rsp_flit);
        txn = flit_txn(in_rsp_flit.txn_id, in_rsp_flit.op == RSP_ERROR &&
                       in_rsp_flit.err == ERR_DUP_ID);
        if (!silent) begin
          take_rsp(in_rsp_flit);
          rsp_owed++;
        end else if (owed_since < 0 && rsp_owes(txn, in_rsp_flit)) begin
          owed_since = cycle;
        end
        home_rsp(txn, in_rsp_flit);
      end
      if (in_dat_valid && !fence_cycle_flit("DAT")) begin
        if (!dat_parity_ok(in_dat_flit)) rm.fail($sformatf("cluster %0d: DAT parity", id));
        if (dat_avail == 0) rm.fail($sformatf("cluster %0d: DAT without a credit", id));
        dat_avail--;
        if (in_dat_flit.beat == 1'b1 && home_requests != 0) home_requests--;
        txn = flit_txn(in_dat_flit.txn_id, 1'b0);
        if (!silent) begin
          take_dat(in_dat_flit);
          dat_owed++;
        end else if (owed_since < 0) begin
          owed_since = cycle;
        end
        home_dat(txn, in_dat_flit);
      end
    endfunction

    function void send();
      if (silent) return;

      if (req_q.size() != 0) begin
        if (req_q[0].no_credit) begin
          if (req_count == 0) begin
            req_valid = 1'b1;
            req_flit  = req_q[0].flit;
          end
        end else if (req_count != 0) begin
          req_valid = 1'b1;
          req_flit  = req_q[0].flit;
          req_count--;
        end else begin
          cover_event(EV_CREDIT_STALL);
        end
        if (req_valid) begin
          last_req_sent = cycle + 1;
          if (txns.exists(int'(req_q[0].flit.txn_id)) && req_q[0].dup_txid < 0) begin
            txns[int'(req_q[0].flit.txn_id)].sent = cycle + 1;
            if (txns[int'(req_q[0].flit.txn_id)].holds_line &&
                req_q[0].flit.op == REQ_MAKE_INVALID) begin
              rm.mi_sent(id, req_q[0].line, cycle + 1);
            end
          end
          expect_req_synd(req_q[0]);
          home_requests++;
          void'(req_q.pop_front());
        end
      end

      if (srsp_q.size() != 0 && srsp_count != 0) begin
        srsp_valid = 1'b1;
        srsp_flit  = srsp_q[0].flit;
        srsp_count--;
        if (srsp_q[0].is_ack) rm.trk_release(srsp_q[0].flit.trk_idx);
        if (!srsp_q[0].is_ack) rm.touch(srsp_q[0].line);
        expect_srsp_synd(srsp_q[0]);
        void'(srsp_q.pop_front());
      end

      if (wdat_q.size() != 0 && wdat_count != 0) begin
        wdat_valid = 1'b1;
        wdat_flit  = wdat_q[0].flit;
        wdat_count--;
        if (wdat_q[0].wb_last) rm.trk_release(wdat_q[0].flit.trk_idx);
        rm.touch(wdat_q[0].line);
        expect_wdat_synd(wdat_q[0]);
        if (wdat_q[0].flit.state == WDAT_DIRTY) begin
          while (dirty_sent_cycle.size() != 0 && dirty_sent_cycle[0] < cycle - FENCE_DISCARD) begin
            void'(dirty_sent_line.pop_front());
            void'(dirty_sent_cycle.pop_front());
          end
          dirty_sent_line.push_back(wdat_q[0].line);
          dirty_sent_cycle.push_back(cycle);
        end
        void'(wdat_q.pop_front());
      end
    endfunction

    function void return_credits();
      if (silent || !(link inside {LINK_ON, LINK_DRAIN, LINK_LEAVING}) || !in_coh_ack) return;
      if (snp_owed != 0 && !snp_credits_held && $urandom_range(99) < credit_pct) begin
        snp_credit = 1'b1;
        snp_owed--;
      end
      if (rsp_owed != 0 && $urandom_range(99) < credit_pct) begin
        rsp_credit = 1'b1;
        rsp_owed--;
      end
      if (dat_owed != 0 && $urandom_range(99) < credit_pct) begin
        dat_credit = 1'b1;
        dat_owed--;
      end
    endfunction

    function void step();
      if (!in_rst_n) begin
        if (!in_reset) block_reset();
        in_reset   = 1'b1;
        low_cycles = 0;
        prev_ack   = 1'b0;
        req_valid  = 1'b0;
        srsp_valid = 1'b0;
        wdat_valid = 1'b0;
        snp_credit = 1'b0;
        rsp_credit = 1'b0;
        dat_credit = 1'b0;
        return;
      end
      in_reset = 1'b0;

      // coh_req rises once the home has seen it low out of reset
      if (!coh_req) low_cycles++;
      if (link == LINK_JOINING && !coh_req && low_cycles > 2) coh_req = 1'b1;
      if (coh_req) low_cycles = 0;

      link_update();
      if (link inside {LINK_ON, LINK_DRAIN, LINK_LEAVING}) begin
        upstream_credit(in_req_credit, req_count, REQ_CREDITS, "REQ");
        upstream_credit(in_srsp_credit, srsp_count, SRSP_CREDITS, "SRSP");
        upstream_credit(in_wdat_credit, wdat_count, WDAT_CREDITS, "WDAT");
      end else if (in_req_credit || in_srsp_credit || in_wdat_credit) begin
        if (!(!in_coh_ack && prev_ack)) begin
          rm.fail($sformatf("cluster %0d: credit pulse in link state %s", id, link.name()));
        end
      end

      // Credits granted in the cycle that just ended serve from the next
      receive();
      if (link inside {LINK_ON, LINK_DRAIN, LINK_LEAVING}) begin
        if (snp_credit) snp_avail++;
        if (rsp_credit) rsp_avail++;
        if (dat_credit) dat_avail++;
      end

      req_valid  = 1'b0;
      srsp_valid = 1'b0;
      wdat_valid = 1'b0;
      snp_credit = 1'b0;
      rsp_credit = 1'b0;
      dat_credit = 1'b0;

      // Snoops are answered in order once due
      while (!silent && snoops.size() != 0 && snoops[0].due <= cycle) begin
        answer_snoop(snoops[0].flit, snoops[0].received);
        void'(snoops.pop_front());
      end

      release_lagged();
      if (link == LINK_ON) random_op();
      if (link == LINK_DRAIN) drain();
      if (link inside {LINK_ON, LINK_DRAIN, LINK_LEAVING}) begin
        send();
        return_credits();
      end
      send_late();
      prev_ack = in_coh_ack;
    endfunction

  endclass

  cghn_cluster clusters[N_CLUSTERS];

endpackage
