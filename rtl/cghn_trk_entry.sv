// ============================================================================
// cghn_trk_entry.sv : one tracker entry, phase and per-channel flags
// ============================================================================

module cghn_trk_entry
  import cghn_pkg::*;
  import cghn_trk_pkg::*;
#(
    parameter int unsigned ENTRY_INDEX = 0
) (
    input  logic            clk,
    input  logic            rst_n,
    // Admission and chaining
    input  logic            admit_new,
    input  logic            admit_replay,
    input  trk_mode_e       admit_mode,
    input  cl_t             admit_cluster,
    input  ing_req_t        admit_req,
    input  logic            admit_park_wake,
    input  logic            admit_set_wake,
    input  logic            link_admit,
    input  trk_t            link_admit_idx,
    input  logic            link_retry,
    input  trk_t            link_retry_idx,
    input  logic            queue_push,
    input  logic            retry_resolve,
    input  trk_mode_e       retry_mode,
    // Broadcast messages: each entry keeps only the fields it needs.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic            sf_trk_dec_valid,
    input  sf_decision_t    sf_trk_dec,
    input  logic            sf_trk_backinv_valid,
    input  sf_backinv_t     sf_trk_backinv,
    input  logic            sf_trk_scrub_valid,
    input  sf_scrub_t       sf_trk_scrub,
    // Retirement
    input  logic            retire_this,
    input  logic            retire_valid,
    input  set_t            retire_set,
    input  logic            retire_internal,
    input  cl_vec_t         retire_quota,
    input  logic            wake_chain,
    input  logic            inherit_way_valid,
    input  way_t            inherit_way,
    // Channel takes
    input  logic            snp_take,
    input  logic            rd_take,
    input  logic            wr_take,
    input  logic            flush_take,
    input  logic            upd_take,
    input  logic            rsp_take,
    input  logic            synd_take,
    // Unit events
    input  logic            snp_trk_result_valid,
    input  snp_result_t     snp_trk_result,
    /* verilator lint_on UNUSEDSIGNAL */
    input  cl_vec_t         ing_trk_wdat_valid,
    input  wdat_msg_t       ing_trk_wdat            [N_CLUSTERS],
    input  cl_vec_t         ing_trk_ack_valid,
    input  trk_t            ing_trk_ack_idx         [N_CLUSTERS],
    input  logic            mem_trk_rd_done_valid,
    input  mem_rd_done_t    mem_trk_rd_done,
    input  logic            mem_trk_wr_drained_valid,
    input  trk_t            mem_trk_wr_drained_idx,
    input  logic            mem_trk_flush_done_valid,
    input  mem_flush_done_t mem_trk_flush_done,
    input  logic            rsp_sent,
    input  logic            scr_trk_done_valid,
    input  trk_t            scr_trk_done_idx,
    input  cl_vec_t         fen_all_fenced,
    input  logic            fen_all_tick,
    // Status
    output trk_phase_e      entry_phase,
    output req_op_e         entry_op,
    output trk_kind_e       entry_kind,
    output line_t           entry_line,
    output cl_t             entry_cluster,
    output logic            entry_tail,
    output logic            entry_way_valid,
    output way_t            entry_way,
    output logic            entry_succ_valid,
    output trk_t            entry_succ_idx,
    output cl_vec_t         entry_quota_wait,
    output cl_vec_t         entry_quota_clusters,
    output logic            entry_ack_expect,
    output logic            entry_wdat_expect,
    output cl_t             entry_wdat_cluster,
    output logic            entry_requester_live,
    output cl_vec_t         entry_snoop_wait,
    // Channel requests
    output logic            snp_want,
    output snp_req_t        snp_payload,
    output logic            rd_want,
    output logic            wr_want,
    output logic            flush_want,
    output logic            upd_want,
    output trk_update_t     upd_payload,
    output logic            rsp_want,
    output rsp_req_t        rsp_payload,
    output logic            synd_want,
    output synd_t           synd_payload,
    output logic            wake_want,
    output logic            retire_want,
    output logic            timeout_valid,
    output cl_t             timeout_cluster
);

  localparam trk_t ME = trk_t'(ENTRY_INDEX);

  // ==========================================================================
  // Entry state
  // ==========================================================================

  typedef struct packed {
    trk_phase_e       phase;
    trk_kind_e        kind;
    cl_t              cluster;
    txid_t            txn_id;
    req_op_e          op;
    line_t            line;
    logic             tail;
    logic             succ_valid;
    trk_t             succ_idx;
    logic             way_valid;
    way_t             way;
    logic             wake_seen;
    logic             seen_internal;
    cl_vec_t          seen_quota;
    logic             park_internal;
    cl_vec_t          park_quota;
    snp_op_e          snp_op;
    cl_vec_t          targets;
    resp_kind_e       resp;
    grant_e           grant;
    grant_e           grant_if_dirty;
    cl_t              data_source;
    logic             wb_write;
    logic             owner_present;
    cl_t              owner;
    sf_state_e        old_state;
    logic             read_on_miss;
    err_e             dec_err;
    cl_vec_t          scrub_holders;
    logic             snp_issued;
    logic             snp_done;
    cl_vec_t          snp_invalid;
    cl_vec_t          snp_timed_out;
    logic             snp_data;
    logic             rd_need;
    logic             rd_issued;
    logic             rd_done;
    logic             rd_error;
    logic             wdat_wait;
    logic             data_have;
    wdat_state_e      data_state;
    logic             data_lost;
    logic             wr_issued;
    logic             wr_drained;
    logic             flush_issued;
    logic             flush_done;
    logic             flush_error;
    logic             rsp_issued;
    logic             rsp_sent;
    logic             ack_need;
    logic             ack_done;
    logic             upd_issued;
    logic             upd_done;
    logic             synd_pend;
    synd_src_e        synd_src;
    err_e             synd_err;
    logic             scrub_done;
    logic [AGE_W-1:0] age;
  } entry_t;

  entry_t      entry_q;
  entry_t      entry_d;

  logic        run;
  logic        is_req;
  logic        is_backinv;
  logic        is_scrub;
  logic        is_read;
  logic        is_wb;
  logic        maint;
  logic        maint_flush;
  logic        req_fenced;
  logic        source_fenced;
  logic        snp_need;
  logic        snp_ok;
  logic        rd_ok;
  logic        collected;
  logic        dirty;
  logic        owned_old;
  logic        owner_gone;
  logic        owner_timed;
  logic        owner_fenced_miss;
  logic        owner_upgrade_fenced;
  logic        unique_granted;
  logic        granted_fenced;
  logic        requester_poison;
  logic        poison;
  logic        read_owner_miss;
  err_e        err_final;
  logic        need_write;
  logic        rsp_need;
  logic        rsp_gate;
  logic        ack_wait;
  logic        finished;
  cl_vec_t     requester_bit;
  sf_update_t  update;
  logic        upd_needed;
  logic        req_fenced_now;
  logic        req_fenced_q;
  logic        wait_active;
  cl_t         wait_cluster;

  // ==========================================================================
  // Event decode
  // ==========================================================================

  logic        dec_hit;
  logic        dec_lookup;
  logic        dec_update_done;
  logic        backinv_hit;
  logic        scrub_hit;
  logic        result_hit;
  logic        wdat_hit;
  wdat_state_e wdat_state;
  logic        ack_hit;
  logic        rd_done_hit;
  logic        drained_hit;
  logic        flush_done_hit;
  logic        scrub_done_hit;
  logic        park_wake_now;
  logic        retire_on_set;
  cl_vec_t     retire_quota_now;
  logic        park_release;
  logic        park_seen;
  synd_ident_t synd_ident;

  assign dec_hit = sf_trk_dec_valid && (sf_trk_dec.trk_idx == ME);
  assign dec_lookup = dec_hit && (sf_trk_dec.kind == OP_LOOKUP) && (entry_q.phase == PH_LOOKUP);
  assign dec_update_done = dec_hit && (sf_trk_dec.kind == OP_UPDATE) && entry_q.upd_issued;
  assign backinv_hit = sf_trk_backinv_valid && (sf_trk_backinv.trk_idx == ME);
  assign scrub_hit = sf_trk_scrub_valid && (sf_trk_scrub.trk_idx == ME);
  assign result_hit = snp_trk_result_valid && (snp_trk_result.trk_idx == ME) && run;
  assign rd_done_hit = mem_trk_rd_done_valid && (mem_trk_rd_done.trk_idx == ME) && run;
  assign drained_hit = mem_trk_wr_drained_valid && (mem_trk_wr_drained_idx == ME) && run;
  assign flush_done_hit = mem_trk_flush_done_valid && (mem_trk_flush_done.trk_idx == ME) && run;
  assign scrub_done_hit = scr_trk_done_valid && (scr_trk_done_idx == ME) && run;
  assign retire_on_set = retire_valid && (retire_set == line_set(entry_q.line));
  assign retire_quota_now = retire_internal ? retire_quota : '0;
  assign park_wake_now = retire_on_set || retire_internal;

  // A parked lookup waits for its set, and for an internal entry or for the
  // internal entries that count against the victim's holders. Retirements
  // met during the lookup are kept apart, so that the decision wakes the
  // entry only for one that it waits on.
  assign park_release = retire_on_set ||
      (retire_internal && (entry_q.park_internal || (retire_quota & entry_q.park_quota) != '0));
  assign park_seen = entry_q.wake_seen || retire_on_set ||
      ((entry_q.seen_internal || retire_internal) && sf_trk_dec.park_internal) ||
      (((entry_q.seen_quota | retire_quota_now) & sf_trk_dec.park_quota) != '0);

  always_comb begin
    wdat_hit   = 1'b0;
    wdat_state = WDAT_INVALID;
    ack_hit    = 1'b0;
    for (int c = 0; c < N_CLUSTERS; c++) begin
      if (ing_trk_wdat_valid[c] && (ing_trk_wdat[c].trk_idx == ME) && entry_wdat_expect
          && (entry_q.data_source == cl_t'(c))) begin
        wdat_hit   = 1'b1;
        wdat_state = ing_trk_wdat[c].state;
      end
      if (ing_trk_ack_valid[c] && (ing_trk_ack_idx[c] == ME) && entry_ack_expect
          && (entry_q.cluster == cl_t'(c))) begin
        ack_hit = 1'b1;
      end
    end
  end

  // ==========================================================================
  // Progress terms
  // ==========================================================================

  assign run = entry_q.phase == PH_RUN;
  assign is_req = entry_q.kind == KIND_REQ;
  assign is_backinv = entry_q.kind == KIND_BACKINV;
  assign is_scrub = entry_q.kind == KIND_SCRUB;
  assign is_read = is_req && (entry_q.op inside {REQ_READ_SHARED, REQ_READ_UNIQUE, REQ_UPGRADE});
  assign is_wb = is_req && (entry_q.op == REQ_WRITE_BACK);
  assign maint = is_req
      && (entry_q.op inside {REQ_CLEAN_SHARED, REQ_CLEAN_INVALID, REQ_MAKE_INVALID});
  assign maint_flush = maint && (entry_q.dec_err == ERR_NONE);
  // The retire cycle sees the requester's fence as it was at the pick, so a
  // fence that arrives in between adds no write or update to a finished entry.
  // The fence walk then clears the fenced cluster's bits.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_fenced_q <= 1'b0;
    end else begin
      req_fenced_q <= req_fenced_now;
    end
  end

  assign req_fenced_now = is_req && cl_bit(fen_all_fenced, entry_q.cluster);
  assign req_fenced = retire_this ? req_fenced_q : req_fenced_now;
  assign source_fenced = cl_bit(fen_all_fenced, entry_q.data_source);
  assign requester_bit = cl_onehot(entry_q.cluster);

  assign snp_need = entry_q.targets != '0;
  assign snp_ok = !snp_need || entry_q.snp_done;
  assign rd_ok = (!entry_q.rd_need || entry_q.rd_issued) && (!entry_q.rd_issued || entry_q.rd_done);
  assign collected = run && snp_ok && rd_ok && !entry_q.wdat_wait;
  assign dirty = entry_q.data_have && (entry_q.data_state == WDAT_DIRTY);

  // Outcome of the owner's snoop
  assign owned_old = entry_q.old_state inside {SF_UQ, SF_OW};
  assign owner_gone = cl_bit(entry_q.snp_invalid | entry_q.snp_timed_out, entry_q.owner);
  assign owner_timed = cl_bit(entry_q.snp_timed_out, entry_q.owner);
  assign owner_fenced_miss = owned_old && entry_q.owner_present && cl_bit(
      entry_q.targets, entry_q.owner
  ) && entry_q.snp_done && !entry_q.snp_data && owner_timed &&
      !(is_req && (entry_q.op == REQ_MAKE_INVALID));
  // The owner of an OW line that upgrades holds the only dirty copy, so
  // losing it to a fence poisons the line instead of leaving it INV.
  assign owner_upgrade_fenced = req_fenced && is_read && (entry_q.old_state == SF_OW)
      && entry_q.owner_present && (entry_q.owner == entry_q.cluster);
  // A fenced requester that had a unique grant may have written the line, so
  // its entry is poisoned rather than cleared. This holds after its CompAck
  // as well, because an update op that makes it the owner comes after the
  // fence and would otherwise leave the entry INV.
  assign unique_granted = entry_q.ack_need && (read_owner_miss
      || ((dirty ? entry_q.grant_if_dirty : entry_q.grant) inside {GRANT_UC, GRANT_UD}));
  assign granted_fenced = req_fenced && is_read && unique_granted;
  assign requester_poison = owner_upgrade_fenced || granted_fenced;
  assign poison = owner_fenced_miss || requester_poison
      || (entry_q.data_lost && (is_wb ? entry_q.wb_write : owned_old));
  assign read_owner_miss = is_req && (entry_q.op == REQ_READ_SHARED)
      && (entry_q.old_state == SF_UQ) && entry_q.owner_present && entry_q.snp_done
      && !entry_q.snp_data && owner_gone && !owner_timed;

  always_comb begin
    if (entry_q.dec_err != ERR_NONE) begin
      err_final = entry_q.dec_err;
    end else if (poison) begin
      err_final = ERR_POISON;
    end else if (entry_q.rd_error || entry_q.flush_error) begin
      err_final = ERR_MEMORY;
    end else begin
      err_final = ERR_NONE;
    end
  end

  // Dirty data goes to memory unless a live requester took it over
  assign need_write = dirty && (maint || is_backinv || (is_wb && entry_q.wb_write)
      || (req_fenced && is_read));

  assign rsp_need = is_req;
  assign rsp_gate = run && rsp_need && !entry_q.rsp_issued
      && ((is_wb && (entry_q.dec_err == ERR_NONE))
          || (collected && (!maint_flush || entry_q.flush_done)));
  assign ack_wait = entry_q.ack_need && !entry_q.ack_done && !req_fenced;
  assign finished = collected && (!rsp_need || entry_q.rsp_sent) && !ack_wait
      && (!need_write || entry_q.wr_drained) && (!maint_flush || entry_q.flush_done)
      && (!is_scrub || entry_q.scrub_done);

  // ==========================================================================
  // Update op
  // ==========================================================================

  always_comb begin
    update = '0;
    if (entry_q.snp_op inside {SNP_SHARED, SNP_CLEAN_SHARED}) begin
      update.clear = (entry_q.snp_invalid | entry_q.snp_timed_out) & entry_q.targets;
    end
    if (is_req && entry_q.rd_error) begin
      update.clear = update.clear | requester_bit;
    end
    if (req_fenced && is_read) begin
      update.clear = update.clear | requester_bit;
    end
    if (read_owner_miss) begin
      update.set_owner = 1'b1;
      update.owner     = entry_q.cluster;
      update.set_state = 1'b1;
      update.state     = SF_UQ;
    end
    if (is_req && (entry_q.op == REQ_READ_SHARED) && (entry_q.old_state == SF_UQ)
        && entry_q.data_have && (entry_q.data_state == WDAT_CLEAN)) begin
      update.set_state = 1'b1;
      update.state     = SF_SC;
    end
    if (is_backinv && owned_old && !poison) begin
      update.set_state = 1'b1;
      update.state     = SF_INV;
    end
    if (poison) begin
      update.poison    = 1'b1;
      update.set_state = 1'b1;
      update.state     = (owned_old && !granted_fenced) ? entry_q.old_state : SF_UQ;
      update.set_owner = 1'b1;
      update.owner     = (is_wb || requester_poison) ? entry_q.cluster : entry_q.owner;
      update.clear     = update.clear | cl_onehot(update.owner) | (is_read ? requester_bit : '0);
    end
  end

  // A request that the filter refused holds no way, so it has nothing to update
  // even when its requester is fenced before it retires.
  assign upd_needed = (entry_q.dec_err == ERR_NONE)
      && ((update.clear != '0) || update.set_state || update.set_owner || update.poison);

  // ==========================================================================
  // Next state
  // ==========================================================================

  always_comb begin
    entry_d = entry_q;

    // Back-invalidation of a victim
    if (backinv_hit) begin
      entry_d               = '0;
      entry_d.kind          = KIND_BACKINV;
      entry_d.phase         = PH_RUN;
      entry_d.line          = sf_trk_backinv.line;
      entry_d.tail          = 1'b1;
      entry_d.old_state     = sf_trk_backinv.state;
      entry_d.owner         = sf_trk_backinv.owner;
      entry_d.owner_present = cl_bit(sf_trk_backinv.holders, sf_trk_backinv.owner);
      entry_d.snp_op        = SNP_CLEAN_INVALID;
      // The holders were masked when the victim was chosen. A holder fenced
      // since stays a target, so the snoop engine completes it as timed out
      // and an owner lost to that fence poisons the victim in its way.
      entry_d.targets       = sf_trk_backinv.holders;
      entry_d.data_source   = sf_trk_backinv.owner;
      entry_d.resp          = RESP_NONE;
      if (sf_trk_backinv.state inside {SF_UQ, SF_OW}) begin
        entry_d.way_valid = 1'b1;
        entry_d.way       = sf_trk_backinv.way;
        entry_d.wdat_wait = cl_bit(entry_d.targets, sf_trk_backinv.owner);
      end
    end

    // Scrub set lock
    if (scrub_hit) begin
      entry_d       = '0;
      entry_d.kind  = KIND_SCRUB;
      entry_d.phase = PH_RUN;
      entry_d.line  = line_t'(sf_trk_scrub.set);
      entry_d.resp  = RESP_NONE;
      for (int w = 0; w < SF_WAYS; w++) begin
        if (sf_trk_scrub.query[w]) begin
          entry_d.scrub_holders = entry_d.scrub_holders | sf_trk_scrub.holders[w];
        end
      end
    end

    // Links to a successor on the line
    if (link_admit) begin
      entry_d.succ_valid = 1'b1;
      entry_d.succ_idx   = link_admit_idx;
      entry_d.tail       = 1'b0;
    end
    if (link_retry) begin
      entry_d.succ_valid = 1'b1;
      entry_d.succ_idx   = link_retry_idx;
      entry_d.tail       = 1'b0;
    end

    // Waiting phases
    case (entry_q.phase)
      PH_CHAIN: begin
        if (wake_chain) begin
          entry_d.phase = PH_WAKE;
        end
      end
      PH_PARK: begin
        if (park_release) begin
          entry_d.phase = PH_WAKE;
        end
      end
      PH_WAKE: begin
        if (queue_push) begin
          entry_d.phase = PH_QUEUED;
        end
      end
      PH_QUEUED: begin
        if (admit_replay) begin
          entry_d.wake_seen     = retire_on_set;
          entry_d.seen_internal = retire_internal;
          entry_d.seen_quota    = retire_quota_now;
          entry_d.park_internal = 1'b1;
          entry_d.park_quota    = '0;
          case (admit_mode)
            MODE_CHAIN: entry_d.phase = PH_CHAIN;
            MODE_PARK:  entry_d.phase = park_wake_now ? PH_WAKE : PH_PARK;
            MODE_WAKE:  entry_d.phase = PH_WAKE;
            default:    entry_d.phase = PH_LOOKUP;
          endcase
        end
      end
      PH_RETRY: begin
        if (retry_resolve) begin
          entry_d.park_internal = 1'b1;
          entry_d.park_quota    = '0;
          case (retry_mode)
            MODE_CHAIN: entry_d.phase = PH_CHAIN;
            MODE_PARK:  entry_d.phase = park_wake_now ? PH_WAKE : PH_PARK;
            default:    entry_d.phase = PH_WAKE;
          endcase
        end
      end
      PH_LOOKUP: begin
        entry_d.wake_seen     = entry_q.wake_seen || retire_on_set;
        entry_d.seen_internal = entry_q.seen_internal || retire_internal;
        entry_d.seen_quota    = entry_q.seen_quota | retire_quota_now;
      end
      default: begin
      end
    endcase

    if (wake_chain && inherit_way_valid) begin
      entry_d.way_valid = 1'b1;
      entry_d.way       = inherit_way;
    end

    // Lookup result
    if (dec_lookup) begin
      case (sf_trk_dec.result)
        DEC_GO: begin
          entry_d.phase          = PH_RUN;
          entry_d.way_valid      = sf_trk_dec.way_valid;
          entry_d.way            = sf_trk_dec.way;
          entry_d.snp_op         = sf_trk_dec.snp_op;
          entry_d.targets        = sf_trk_dec.snp_targets;
          entry_d.resp           = sf_trk_dec.resp;
          entry_d.grant          = sf_trk_dec.grant;
          entry_d.grant_if_dirty = sf_trk_dec.grant_if_dirty;
          entry_d.data_source    = sf_trk_dec.data_source;
          entry_d.wb_write       = sf_trk_dec.wb_write;
          entry_d.owner_present  = sf_trk_dec.owner_present;
          entry_d.owner          = sf_trk_dec.owner;
          entry_d.old_state      = sf_trk_dec.old_state;
          entry_d.read_on_miss   = sf_trk_dec.mem_read_on_miss;
          entry_d.wdat_wait      = sf_trk_dec.data_expected;
          entry_d.rd_issued      = sf_trk_dec.mem_read;
        end
        DEC_ERROR: begin
          entry_d.phase     = PH_RUN;
          entry_d.dec_err   = (sf_trk_dec.err == ERR_NONE) ? ERR_ILLEGAL : sf_trk_dec.err;
          entry_d.synd_pend = 1'b1;
          entry_d.synd_err  = entry_d.dec_err;
          case (entry_d.dec_err)
            ERR_SET_FULL: entry_d.synd_src = SYN_SET_FULL;
            ERR_POISON:   entry_d.synd_src = SYN_POISON;
            default:      entry_d.synd_src = SYN_ILLEGAL;
          endcase
        end
        DEC_RETRY: begin
          entry_d.phase = PH_RETRY;
        end
        // The requester was fenced before the lookup decided the request, so
        // it is discarded. Its response, flush and update count as done, and
        // the entry retires with none of them.
        DEC_DONE: begin
          entry_d.phase        = PH_RUN;
          entry_d.rsp_issued   = 1'b1;
          entry_d.rsp_sent     = 1'b1;
          entry_d.flush_issued = 1'b1;
          entry_d.flush_done   = 1'b1;
          entry_d.upd_issued   = 1'b1;
          entry_d.upd_done     = 1'b1;
        end
        default: begin
          entry_d.phase         = park_seen ? PH_WAKE : PH_PARK;
          entry_d.park_internal = sf_trk_dec.park_internal;
          entry_d.park_quota    = sf_trk_dec.park_quota;
        end
      endcase
    end

    // Snoop
    if (snp_take) begin
      entry_d.snp_issued = 1'b1;
    end
    if (result_hit) begin
      entry_d.snp_done      = 1'b1;
      entry_d.snp_invalid   = snp_trk_result.invalid;
      entry_d.snp_timed_out = snp_trk_result.timed_out;
      entry_d.snp_data      = snp_trk_result.data;
      if (!snp_trk_result.data) begin
        entry_d.wdat_wait = 1'b0;
        entry_d.rd_need   = entry_q.read_on_miss;
      end
    end

    // Write data
    if (wdat_hit) begin
      entry_d.wdat_wait  = 1'b0;
      entry_d.data_have  = 1'b1;
      entry_d.data_state = wdat_state;
      if (is_wb && !entry_q.wb_write && (wdat_state == WDAT_DIRTY)) begin
        entry_d.synd_pend = 1'b1;
        entry_d.synd_src  = SYN_ILLEGAL;
        entry_d.synd_err  = ERR_ILLEGAL;
      end
      // The lookup has already left SC of the sharers over stale memory, so
      // invalid data from the owner of an OW line poisons the line, and clean
      // data from it is written as if it were dirty.
      if (is_wb && entry_q.wb_write && (entry_q.old_state == SF_OW)
          && (wdat_state == WDAT_CLEAN)) begin
        entry_d.data_state = WDAT_DIRTY;
      end
      if (is_wb && entry_q.wb_write && (entry_q.old_state == SF_OW)
          && (wdat_state == WDAT_INVALID)) begin
        entry_d.data_lost = 1'b1;
        entry_d.synd_pend = 1'b1;
        entry_d.synd_src  = SYN_BAD_WDAT;
        entry_d.synd_err  = ERR_POISON;
      end
    end else if (run && entry_q.wdat_wait && source_fenced
                 && (is_wb || (entry_q.snp_done && entry_q.snp_data))) begin
      entry_d.wdat_wait = 1'b0;
      entry_d.data_lost = 1'b1;
    end

    // Memory
    if (rd_take) begin
      entry_d.rd_issued = 1'b1;
    end
    if (rd_done_hit) begin
      entry_d.rd_done  = 1'b1;
      entry_d.rd_error = mem_trk_rd_done.error;
      if (mem_trk_rd_done.error) begin
        entry_d.synd_pend = 1'b1;
        entry_d.synd_src  = SYN_MEM_READ;
        entry_d.synd_err  = ERR_MEMORY;
      end
    end
    if (wr_take) begin
      entry_d.wr_issued = 1'b1;
    end
    if (drained_hit) begin
      entry_d.wr_drained = 1'b1;
    end
    if (flush_take) begin
      entry_d.flush_issued = 1'b1;
    end
    if (flush_done_hit) begin
      entry_d.flush_done  = 1'b1;
      entry_d.flush_error = mem_trk_flush_done.error;
    end

    // Response, dropped while the requester is fenced
    if (rsp_take) begin
      entry_d.rsp_issued = 1'b1;
      entry_d.ack_need   = is_read && (err_final == ERR_NONE);
    end else if (rsp_gate && req_fenced) begin
      entry_d.rsp_issued = 1'b1;
      entry_d.rsp_sent   = 1'b1;
    end
    if (rsp_sent && entry_q.rsp_issued) begin
      entry_d.rsp_sent = 1'b1;
    end
    if (ack_hit) begin
      entry_d.ack_done = 1'b1;
    end

    // Update op, syndrome and scrub end
    if (upd_take) begin
      entry_d.upd_issued = 1'b1;
    end
    if (dec_update_done) begin
      entry_d.upd_done = 1'b1;
    end
    if (synd_take) begin
      entry_d.synd_pend = 1'b0;
    end
    if (scrub_done_hit) begin
      entry_d.scrub_done = 1'b1;
    end

    // Age of a wait on a cluster
    if (!wait_active) begin
      entry_d.age = '0;
    end else if (fen_all_tick && (entry_q.age != '1)) begin
      entry_d.age = entry_q.age + 1'b1;
    end

    // New request. The entry was free, so no other event applies to it but
    // a way handed over by a predecessor that retires in this cycle. It is
    // applied last to keep the hazard result near the register.
    if (admit_new) begin
      entry_d               = '0;
      entry_d.kind          = KIND_REQ;
      entry_d.cluster       = admit_cluster;
      entry_d.txn_id        = admit_req.txn_id;
      entry_d.op            = admit_req.op;
      entry_d.line          = admit_req.line;
      entry_d.tail          = 1'b1;
      entry_d.phase         = PH_LOOKUP;
      entry_d.wake_seen     = admit_set_wake;
      entry_d.seen_internal = retire_internal;
      entry_d.seen_quota    = retire_quota_now;
      entry_d.park_internal = 1'b1;
      if (admit_mode == MODE_CHAIN) begin
        entry_d.phase = PH_CHAIN;
      end else if (admit_mode == MODE_PARK) begin
        entry_d.phase = admit_park_wake ? PH_WAKE : PH_PARK;
      end else if (admit_mode == MODE_WAKE) begin
        entry_d.phase = PH_WAKE;
      end
      if (wake_chain && inherit_way_valid) begin
        entry_d.way_valid = 1'b1;
        entry_d.way       = inherit_way;
      end
    end

    if (retire_this) begin
      entry_d = '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_q <= '0;
    end else begin
      entry_q <= entry_d;
    end
  end

  // ==========================================================================
  // Timeout
  // ==========================================================================

  always_comb begin
    wait_active  = 1'b0;
    wait_cluster = entry_q.data_source;
    if (run && ack_wait && entry_q.rsp_sent) begin
      wait_active  = 1'b1;
      wait_cluster = entry_q.cluster;
    end else if (run && entry_q.wdat_wait && !source_fenced
                 && (is_wb ? entry_q.rsp_sent : (entry_q.snp_done && entry_q.snp_data))) begin
      wait_active = 1'b1;
    end
  end

  assign timeout_valid   = wait_active && fen_all_tick && (entry_q.age == '1);
  assign timeout_cluster = wait_cluster;

  // ==========================================================================
  // Status
  // ==========================================================================

  // The data of a snoop answer may follow the answer on its own channel, so
  // its source stays busy until the data has arrived.
  cl_vec_t answer_wait;
  cl_vec_t data_wait;

  assign answer_wait          = (run && snp_need && !entry_q.snp_done) ? entry_q.targets : '0;
  assign data_wait            = (run && entry_q.wdat_wait) ? cl_onehot(entry_q.data_source) : '0;

  assign entry_phase          = entry_q.phase;
  assign entry_kind           = entry_q.kind;
  assign entry_line           = entry_q.line;
  assign entry_op             = entry_q.op;
  assign entry_cluster        = entry_q.cluster;
  assign entry_tail           = entry_q.tail;
  assign entry_way_valid      = entry_q.way_valid;
  assign entry_way            = entry_q.way;
  assign entry_succ_valid     = entry_q.succ_valid;
  assign entry_succ_idx       = entry_q.succ_idx;
  assign entry_ack_expect     = run && entry_q.rsp_issued && entry_q.ack_need && !entry_q.ack_done;
  assign entry_wdat_expect    = run && entry_q.wdat_wait;
  assign entry_wdat_cluster   = entry_q.data_source;
  assign entry_requester_live = is_req && (entry_q.phase != PH_FREE);
  assign entry_snoop_wait     = answer_wait | data_wait;

  always_comb begin
    entry_quota_wait = '0;
    if (run && is_backinv) begin
      if (!entry_q.snp_done) begin
        entry_quota_wait = entry_q.targets;
      end
      if (entry_q.wdat_wait) begin
        entry_quota_wait = entry_quota_wait | cl_onehot(entry_q.data_source);
      end
    end else if (run && is_scrub && !entry_q.scrub_done) begin
      entry_quota_wait = entry_q.scrub_holders;
    end
  end

  // Every cluster that this internal entry may have counted against, read
  // at its retirement to wake the lookups parked on those clusters' shares
  always_comb begin
    entry_quota_clusters = '0;
    if (is_backinv) begin
      entry_quota_clusters = entry_q.targets | cl_onehot(entry_q.data_source);
    end else if (is_scrub) begin
      entry_quota_clusters = entry_q.scrub_holders;
    end
  end

  // ==========================================================================
  // Channel requests
  // ==========================================================================

  assign snp_want = run && snp_need && !entry_q.snp_issued;
  assign snp_payload = '{
          trk_idx: ME,
          way: entry_q.way,
          op: entry_q.snp_op,
          line: entry_q.line,
          targets: entry_q.targets
      };

  assign rd_want = run && entry_q.rd_need && !entry_q.rd_issued;
  assign wr_want = collected && need_write && !entry_q.wr_issued;
  // The flush must reach the memory port after the entry's own write, which
  // is certain once the write has drained from the data buffer.
  assign flush_want = collected && maint_flush && (!need_write || entry_q.wr_drained)
      && !entry_q.flush_issued;

  assign upd_want = finished && upd_needed && !entry_q.upd_issued;
  assign upd_payload = '{trk_idx: ME, line: entry_q.line, way: entry_q.way, update: update};

  assign rsp_want = rsp_gate && !req_fenced;

  always_comb begin
    rsp_payload            = '0;
    rsp_payload.cluster    = entry_q.cluster;
    rsp_payload.txn_id     = entry_q.txn_id;
    rsp_payload.trk_idx    = ME;
    rsp_payload.final_resp = 1'b1;
    if (err_final != ERR_NONE) begin
      rsp_payload.kind  = RESP_COMP;
      rsp_payload.error = 1'b1;
      rsp_payload.err   = err_final;
      rsp_payload.grant = GRANT_I;
    end else begin
      rsp_payload.kind = entry_q.resp;
      if (read_owner_miss) begin
        rsp_payload.grant = GRANT_UC;
      end else if (dirty) begin
        rsp_payload.grant = entry_q.grant_if_dirty;
      end else begin
        rsp_payload.grant = entry_q.grant;
      end
    end
  end

  // Bad write data and memory reads name the entry, like the tracker's other
  // write data entries, a set-full error its set, and every other source the
  // transaction.
  always_comb begin
    case (entry_q.synd_src)
      SYN_BAD_WDAT: synd_ident = SYND_IDENT_W'(ME);
      SYN_MEM_READ: synd_ident = SYND_IDENT_W'(ME);
      SYN_SET_FULL: synd_ident = SYND_IDENT_W'(line_set(entry_q.line));
      default:      synd_ident = SYND_IDENT_W'(entry_q.txn_id);
    endcase
  end

  assign synd_want = entry_q.synd_pend;
  assign synd_payload = '{
          src: entry_q.synd_src,
          err: entry_q.synd_err,
          cluster: SYND_CL_W'(entry_q.cluster),
          ident: synd_ident,
          rsvd: '0,
          line: 32'(entry_q.line)
      };

  assign wake_want = entry_q.phase == PH_WAKE;
  assign retire_want = finished && (!upd_needed || entry_q.upd_done) && !entry_q.synd_pend;

endmodule
