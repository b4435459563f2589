// ============================================================================
// tb_cghn_tracker_env.sv : tracker neighbours, scoreboard and test cases
// ============================================================================

module tb_cghn_tracker_env
  import cghn_pkg::*;
  import cghn_trk_pkg::*;
(
    input  logic                        clk,
    output logic                        rst_n,
    output cl_vec_t                     ing_trk_req_valid,
    output ing_req_t                    ing_trk_req              [N_CLUSTERS],
    input  cl_vec_t                     trk_ing_req_ready,
    output cl_vec_t                     ing_trk_ack_valid,
    output trk_t                        ing_trk_ack_idx          [N_CLUSTERS],
    output cl_vec_t                     ing_trk_wdat_valid,
    output wdat_msg_t                   ing_trk_wdat             [N_CLUSTERS],
    input  trk_vec_t                    trk_ing_wdat_expect_valid,
    output logic            [BANKS-1:0] sf_trk_bank_ready,
    input  logic                        trk_sf_op_valid,
    input  sf_op_t                      trk_sf_op,
    input  logic                        trk_sf_int_valid,
    input  trk_t                        trk_sf_int_idx,
    input  cl_vec_t                     trk_sf_int_quota_ok,
    output logic                        sf_trk_dec_valid,
    output sf_decision_t                sf_trk_dec,
    output logic                        sf_trk_backinv_valid,
    output sf_backinv_t                 sf_trk_backinv,
    output logic                        sf_trk_scrub_valid,
    output sf_scrub_t                   sf_trk_scrub,
    input  logic                        trk_snp_req_valid,
    input  snp_req_t                    trk_snp_req,
    output logic                        snp_trk_req_ready,
    output logic                        snp_trk_result_valid,
    output snp_result_t                 snp_trk_result,
    input  logic                        trk_mem_rd_valid,
    input  mem_req_t                    trk_mem_rd,
    output logic                        mem_trk_rd_ready,
    input  logic                        trk_mem_wr_valid,
    input  mem_wr_t                     trk_mem_wr,
    output logic                        mem_trk_wr_ready,
    input  logic                        trk_mem_flush_valid,
    input  mem_req_t                    trk_mem_flush,
    output logic                        mem_trk_flush_ready,
    output logic                        mem_trk_rd_done_valid,
    output mem_rd_done_t                mem_trk_rd_done,
    output logic                        mem_trk_wr_drained_valid,
    output trk_t                        mem_trk_wr_drained_idx,
    output logic                        mem_trk_flush_done_valid,
    output mem_flush_done_t             mem_trk_flush_done,
    input  logic                        trk_rsp_req_valid,
    input  rsp_req_t                    trk_rsp_req,
    output cl_vec_t                     rsp_trk_req_ready,
    output trk_vec_t                    rsp_trk_sent,
    output cl_vec_t                     fen_all_active,
    output cl_vec_t                     fen_all_fenced,
    output logic                        fen_all_tick,
    output logic                        fen_trk_walk_valid,
    output fence_walk_t                 fen_trk_walk,
    input  logic                        trk_fen_walk_ready,
    input  cl_vec_t                     trk_fen_busy,
    input  cl_vec_t                     trk_fen_timeout,
    output logic                        scr_trk_probe_valid,
    output set_t                        scr_trk_probe_set,
    input  logic                        trk_scr_probe_ready,
    output logic                        scr_trk_clear_valid,
    output scrub_update_t               scr_trk_clear,
    input  logic                        trk_scr_clear_ready,
    output logic                        scr_trk_done_valid,
    output trk_t                        scr_trk_done_idx,
    input  logic                        trk_fen_synd_valid,
    input  synd_t                       trk_fen_synd,
    output logic                        fen_trk_synd_ready
);

  // ==========================================================================
  // Model state
  // ==========================================================================

  typedef enum int {
    SNOOP_DIRTY = 0,
    SNOOP_CLEAN = 1,
    SNOOP_MISS  = 2,
    SNOOP_HOLD  = 3
  } snoop_mode_e;

  typedef enum int {
    EV_RD_DONE,
    EV_SNP_RESULT,
    EV_WDAT,
    EV_ACK,
    EV_SENT,
    EV_DRAINED,
    EV_FLUSH_DONE
  } event_kind_e;

  typedef struct {
    int          due;
    event_kind_e kind;
    int          idx;
    int          cluster;
    int          aux;
  } event_t;

  typedef struct {
    cl_t   cluster;
    txid_t txn_id;
  } order_t;

  int unsigned  seed;
  int           cycle;
  int           errors;
  event_t       events                [         $];
  ing_req_t     req_queue             [N_CLUSTERS] [$];
  int           txn_next              [N_CLUSTERS];

  // Snoop filter model, one entry per line
  sf_state_e    model_state           [    line_t];
  cl_vec_t      model_presence        [    line_t];
  cl_t          model_owner           [    line_t];

  // Knobs per line
  snoop_mode_e  snoop_mode            [    line_t];
  logic         rresp_error           [    line_t];
  wdat_state_e  wb_state              [    line_t];
  dec_result_e  force_result          [    line_t] [$];
  err_e         force_err             [    line_t];
  cl_vec_t      force_share           [    line_t];
  sf_backinv_t  backinv_on            [    line_t];
  logic         way_on                [    line_t];
  way_t         park_on_pin           [    line_t];

  // Per entry records
  sf_decision_t entry_dec             [ TRK_DEPTH];
  line_t        entry_line            [ TRK_DEPTH];
  cl_t          entry_cluster         [ TRK_DEPTH];
  req_op_e      entry_op              [ TRK_DEPTH];
  logic         expect_valid          [ TRK_DEPTH];
  resp_kind_e   expect_kind           [ TRK_DEPTH];
  grant_e       expect_grant          [ TRK_DEPTH];
  err_e         expect_err            [ TRK_DEPTH];
  snoop_mode_e  entry_snoop           [ TRK_DEPTH];
  int           held_snoops           [         $];

  // Order of admission per line
  order_t       line_order            [    line_t] [$];

  // Logs
  int           lookup_count          [    line_t];
  int           lookup_cycle          [    line_t];
  int           retry_cycle           [    line_t];
  int           scrub_spawn_cycle;
  trk_t         scrub_spawn_idx;
  int           admit_log             [         $];
  int           write_count;
  int           flush_count;
  sf_op_t       update_log            [         $];
  synd_t        synd_log              [         $];
  int           response_count;
  int           last_retire_cycle;
  int           internal_retire_cycle;

  // Retirement alignments seen, and the pins of the first lookup of a line
  int           seen_link_pick;
  int           seen_link_retire;
  int           seen_retry_retire;
  int           seen_admit_noted;
  int           admit_chain_count     [    line_t];
  int           admit_cycles          [    line_t] [$];
  way_vec_t     first_pinned          [    line_t];
  logic         handover_q;
  trk_t         handover_idx_q;
  way_t         handover_way_q;

  // Write data sent again in the retire cycle of one line's entry
  logic         repeat_on;
  line_t        repeat_line;
  int           repeat_cluster;
  trk_t         repeat_idx;

  // Outputs that name one watched line, counted while the watch is on
  logic         watch_on;
  line_t        watch_line;
  int           watch_count;

  // Pipeline of the snoop filter model
  logic         op_pending;
  sf_op_t       op_pending_data;
  logic         spawn_last;
  logic         probe_taken;
  logic         ack_silent            [N_CLUSTERS];
  cl_vec_t      timeout_seen;
  logic         grant_seen            [N_CLUSTERS];
  int           rsp_ready_percent;
  int           snp_ready_percent;

  // ==========================================================================
  // Helpers
  // ==========================================================================

  function automatic line_t make_line(int tag, int set);
    return line_t'({tag_t'(tag), set_t'(set)});
  endfunction

  function automatic int rand_range(int low, int high);
    return low + int'($urandom(seed) % (high - low + 1));
  endfunction

  task automatic fail(string message);
    errors++;
    $error("tb_cghn_tracker: cycle %0d: %s", cycle, message);
  endtask

  function automatic sf_state_e state_of(line_t line);
    return model_state.exists(line) ? model_state[line] : SF_INV;
  endfunction

  function automatic cl_vec_t presence_of(line_t line);
    return model_presence.exists(line) ? model_presence[line] : '0;
  endfunction

  function automatic cl_t owner_of(line_t line);
    return model_owner.exists(line) ? model_owner[line] : '0;
  endfunction

  function automatic snoop_mode_e snoop_of(line_t line);
    return snoop_mode.exists(line) ? snoop_mode[line] : SNOOP_DIRTY;
  endfunction

  task automatic set_model(line_t line, sf_state_e state, cl_vec_t presence, cl_t owner);
    model_state[line]    = state;
    model_presence[line] = presence;
    model_owner[line]    = owner;
  endtask

  // A discarded request is never answered, so it leaves the order of its line.
  task automatic drop_order(line_t line, cl_t cluster);
    if (line_order.exists(line)) begin
      for (int i = 0; i < line_order[line].size(); i++) begin
        if (line_order[line][i].cluster == cluster) begin
          line_order[line].delete(i);
          return;
        end
      end
    end
  endtask

  // ==========================================================================
  // Protocol table of the model
  // ==========================================================================

  // Fills the decision of a lookup and the response the requester must get.
  task automatic decide(input sf_op_t op, output sf_decision_t dec);
    line_t       line;
    sf_state_e   state;
    cl_vec_t     presence;
    cl_t         owner;
    cl_vec_t     r_bit;
    cl_vec_t     others;
    snoop_mode_e mode;
    int          idx;

    line               = op.line;
    idx                = int'(op.trk_idx);
    state              = state_of(line);
    presence           = presence_of(line);
    owner              = owner_of(line);
    r_bit              = cl_onehot(op.cluster);
    others             = presence & ~r_bit & ~fen_all_fenced;
    mode               = snoop_of(line);

    dec                = '0;
    dec.trk_idx        = op.trk_idx;
    dec.kind           = OP_LOOKUP;
    dec.result         = DEC_GO;
    dec.set            = line_set(line);
    dec.way            = way_t'(line[SET_W+:WAY_W]);
    dec.tag            = line_tag(line);
    dec.old_state      = state;
    dec.owner          = owner;
    dec.owner_present  = presence[owner];
    dec.holders        = presence;
    dec.resp           = RESP_DATA;
    dec.grant          = GRANT_UC;
    dec.grant_if_dirty = GRANT_UD;

    entry_line[idx]    = line;
    entry_cluster[idx] = op.cluster;
    entry_op[idx]      = op.req_op;
    entry_snoop[idx]   = mode;
    expect_valid[idx]  = 1'b1;
    expect_err[idx]    = ERR_NONE;

    // A request of a fenced cluster is discarded at its lookup.
    if (fen_all_fenced[op.cluster]) begin
      dec.result        = DEC_DONE;
      expect_valid[idx] = 1'b0;
      drop_order(line, op.cluster);
      entry_dec[idx] = dec;
      return;
    end

    if (way_on.exists(line)) begin
      dec.way_valid = 1'b1;
    end

    // Every other way of the set is poisoned, so the lookup parks while the
    // way of the line's transaction is pinned.
    if (park_on_pin.exists(line) && op.pinned[park_on_pin[line]]) begin
      dec.result     = DEC_PARK;
      dec.way_valid  = 1'b0;
      entry_dec[idx] = dec;
      return;
    end

    if (force_result.exists(line) && (force_result[line].size() != 0)) begin
      dec.result = force_result[line].pop_front();
      if (dec.result == DEC_ERROR) begin
        dec.err          = force_err.exists(line) ? force_err[line] : ERR_ILLEGAL;
        expect_kind[idx] = RESP_COMP;
        expect_err[idx]  = dec.err;
      end
      // A forced park stands for a lookup without an internal entry, which
      // any internal retirement wakes, or for one on the share of the named
      // holders.
      dec.park_internal = (dec.result == DEC_PARK) && !force_share.exists(line);
      dec.park_quota = ((dec.result == DEC_PARK) && force_share.exists(line)) ?
          force_share[line] : '0;
      entry_dec[idx] = dec;
      return;
    end

    // UQ(R) reads as INV for a read from R
    if ((state == SF_UQ) && (owner == op.cluster)
        && (op.req_op inside {REQ_READ_SHARED, REQ_READ_UNIQUE, REQ_UPGRADE})) begin
      state = SF_INV;
    end

    case (op.req_op)
      REQ_READ_SHARED: begin
        if (state == SF_INV) begin
          dec.mem_read = 1'b1;
          set_model(line, SF_UQ, r_bit, op.cluster);
        end else if (state == SF_SC) begin
          dec.mem_read = 1'b1;
          dec.grant    = GRANT_SC;
          set_model(line, SF_SC, presence | r_bit, owner);
        end else begin
          dec.snp_op           = SNP_SHARED;
          dec.snp_targets      = cl_onehot(owner) & ~fen_all_fenced;
          dec.data_expected    = 1'b1;
          dec.data_source      = owner;
          dec.mem_read_on_miss = 1'b1;
          dec.grant            = GRANT_SC;
          dec.grant_if_dirty   = GRANT_SC;
          set_model(line, SF_OW, presence | r_bit, owner);
        end
      end
      REQ_READ_UNIQUE, REQ_UPGRADE: begin
        if (state == SF_INV) begin
          dec.mem_read = 1'b1;
        end else if (state == SF_SC) begin
          dec.mem_read    = 1'b1;
          dec.snp_op      = SNP_INVALID;
          dec.snp_targets = others;
        end else begin
          dec.snp_op           = SNP_UNIQUE;
          dec.snp_targets      = others;
          dec.data_expected    = 1'b1;
          dec.data_source      = owner;
          dec.mem_read_on_miss = 1'b1;
        end
        set_model(line, SF_UQ, r_bit, op.cluster);
      end
      REQ_WRITE_BACK: begin
        dec.resp = RESP_GRANT;
        dec.grant = GRANT_I;
        dec.data_expected = 1'b1;
        dec.data_source = op.cluster;
        dec.wb_write      = (state inside {SF_UQ, SF_OW}) && (owner == op.cluster)
            && presence[op.cluster];
        if (dec.wb_write && (state == SF_OW)) begin
          set_model(line, SF_SC, presence & ~r_bit, owner);
        end else if (dec.wb_write) begin
          set_model(line, SF_INV, '0, owner);
        end
      end
      REQ_EVICT: begin
        dec.resp  = RESP_COMP;
        dec.grant = GRANT_I;
        if (state == SF_SC) begin
          set_model(line, ((presence & ~r_bit) == '0) ? SF_INV : SF_SC, presence & ~r_bit, owner);
        end
      end
      default: begin
        dec.resp = RESP_COMP;
        dec.grant = GRANT_I;
        dec.grant_if_dirty = GRANT_I;
        if (state != SF_INV) begin
          dec.snp_targets = presence & ~fen_all_fenced;
          if (op.req_op == REQ_CLEAN_SHARED) begin
            dec.snp_op = SNP_CLEAN_SHARED;
            dec.snp_targets = (state == SF_SC) ? '0 : cl_onehot(owner) & ~fen_all_fenced;
          end else if ((op.req_op == REQ_CLEAN_INVALID) && (state != SF_SC)) begin
            dec.snp_op = SNP_CLEAN_INVALID;
          end else begin
            dec.snp_op = SNP_INVALID;
          end
          if ((state inside {SF_UQ, SF_OW}) && (op.req_op != REQ_MAKE_INVALID)) begin
            dec.data_expected = 1'b1;
            dec.data_source   = owner;
          end
        end
        if (op.req_op == REQ_CLEAN_SHARED) begin
          if (state != SF_INV) begin
            set_model(line, SF_SC, presence, owner);
          end
        end else begin
          set_model(line, SF_INV, '0, owner);
        end
      end
    endcase

    // Expected response
    expect_kind[idx]  = dec.resp;
    expect_grant[idx] = dec.grant;
    if (dec.data_expected && (dec.snp_targets != '0) && (mode == SNOOP_DIRTY)) begin
      expect_grant[idx] = dec.grant_if_dirty;
    end
    if (dec.data_expected && (dec.snp_targets != '0) && (mode == SNOOP_MISS)
        && (op.req_op == REQ_READ_SHARED)) begin
      expect_grant[idx] = GRANT_UC;
    end
    if ((dec.mem_read || dec.mem_read_on_miss) && rresp_error.exists(
            line
        ) && rresp_error[line]) begin
      expect_err[idx] = ERR_MEMORY;
    end
    entry_dec[idx] = dec;
  endtask

  // ==========================================================================
  // Hazard monitor
  // ==========================================================================

  // A lookup may issue only while no other transaction holds its line and
  // no scrub holds its set.
  task automatic check_lookup(sf_op_t op);
    for (int i = 0; i < TRK_DEPTH; i++) begin
      if ((trk_t'(i) != op.trk_idx) && (tb_cghn_tracker.dut.entry_phase[i] != PH_FREE)) begin
        if ((tb_cghn_tracker.dut.entry_kind[i] == KIND_REQ)
            && (tb_cghn_tracker.dut.entry_phase[i] == PH_RUN)
            && (tb_cghn_tracker.dut.entry_line[i] == op.line)) begin
          fail($sformatf("lookup of line %h while entry %0d holds it", op.line, i));
        end
        if ((tb_cghn_tracker.dut.entry_kind[i] == KIND_BACKINV)
            && (tb_cghn_tracker.dut.entry_line[i] == op.line)) begin
          fail($sformatf("lookup of line %h while back-invalidation %0d locks it", op.line, i));
        end
        if ((tb_cghn_tracker.dut.entry_kind[i] == KIND_SCRUB) && (line_set(
                tb_cghn_tracker.dut.entry_line[i]
            ) == line_set(
                op.line
            ))) begin
          fail($sformatf("lookup of line %h while scrub %0d locks its set", op.line, i));
        end
      end
    end
  endtask

  // ==========================================================================
  // Neighbour models
  // ==========================================================================

  function automatic logic channel_busy(event_kind_e kind, int cluster, ref logic used[int]);
    int key;
    key = int'(kind) * 64 + cluster;
    if (used.exists(key)) begin
      return 1'b1;
    end
    used[key] = 1'b1;
    return 1'b0;
  endfunction

  task automatic schedule(event_kind_e kind, int delay, int idx, int cluster, int aux);
    event_t item;
    item.due     = cycle + delay;
    item.kind    = kind;
    item.idx     = idx;
    item.cluster = cluster;
    item.aux     = aux;
    events.push_back(item);
  endtask

  task automatic send_result(int idx);
    snp_result_t  result;
    sf_decision_t dec;
    dec = entry_dec[idx];
    result = '0;
    result.trk_idx = trk_t'(idx);
    result.way = dec.way;
    for (int c = 0; c < N_CLUSTERS; c++) begin
      if (dec.snp_targets[c]) begin
        if (fen_all_fenced[c]) begin
          result.timed_out[c] = 1'b1;
        end else if (dec.data_expected && (dec.data_source == cl_t'(c))) begin
          if (entry_snoop[idx] == SNOOP_MISS) begin
            result.invalid[c] = 1'b1;
          end else begin
            result.data = 1'b1;
            result.data_source = cl_t'(c);
            if (dec.snp_op inside {SNP_SHARED, SNP_CLEAN_SHARED}) begin
              result.kept[c] = 1'b1;
            end else begin
              result.invalid[c] = 1'b1;
            end
          end
        end else if (dec.snp_op inside {SNP_SHARED, SNP_CLEAN_SHARED}) begin
          result.kept[c] = 1'b1;
        end else begin
          result.invalid[c] = 1'b1;
        end
      end
    end
    snp_trk_result_valid <= 1'b1;
    snp_trk_result       <= result;
    if (result.data) begin
      schedule(EV_WDAT, 2, idx, int'(dec.data_source),
               (entry_snoop[idx] == SNOOP_CLEAN) ? int'(WDAT_CLEAN) : int'(WDAT_DIRTY));
    end
  endtask

  always @(posedge clk) begin
    logic         used    [int];
    event_t       keep    [$];
    sf_decision_t dec;
    trk_vec_t     sent;
    logic         spawned;

    cycle = cycle + 1;
    used.delete();
    keep.delete();

    // One-cycle outputs
    sf_trk_dec_valid         <= 1'b0;
    sf_trk_backinv_valid     <= 1'b0;
    sf_trk_scrub_valid       <= 1'b0;
    snp_trk_result_valid     <= 1'b0;
    mem_trk_rd_done_valid    <= 1'b0;
    mem_trk_wr_drained_valid <= 1'b0;
    mem_trk_flush_done_valid <= 1'b0;
    ing_trk_ack_valid        <= '0;
    ing_trk_wdat_valid       <= '0;
    sent = '0;
    spawned = 1'b0;

    if (rst_n) begin
      // Admission
      for (int c = 0; c < N_CLUSTERS; c++) begin
        if (ing_trk_req_valid[c] && trk_ing_req_ready[c]) begin
          order_t item;
          item.cluster = cl_t'(c);
          item.txn_id  = req_queue[c][0].txn_id;
          line_order[req_queue[c][0].line].push_back(item);
          admit_log.push_back(c);
          void'(req_queue[c].pop_front());
        end
      end

      // Retirements seen in the tracker
      if (tb_cghn_tracker.dut.retire_valid_q) begin
        last_retire_cycle = cycle;
        if (tb_cghn_tracker.dut.retire_internal) begin
          internal_retire_cycle = cycle;
        end
      end

      // Alignments of admission and retry with the two retirement cycles
      if (tb_cghn_tracker.dut.admit_link_valid && tb_cghn_tracker.dut.retire_pick_valid
          && ((tb_cghn_tracker.dut.admit_link_hit & tb_cghn_tracker.dut.retire_pick) != '0)) begin
        seen_link_pick++;
      end
      if (tb_cghn_tracker.dut.admit_link_valid && tb_cghn_tracker.dut.admit_pred_retiring) begin
        seen_link_retire++;
      end
      if (tb_cghn_tracker.dut.retry_q && tb_cghn_tracker.dut.retry_claim_retiring
          && (tb_cghn_tracker.dut.retry_backinv_hit != '0)) begin
        seen_retry_retire++;
      end
      if (tb_cghn_tracker.dut.admit_new_valid && tb_cghn_tracker.dut.admit_park_wake
          && !tb_cghn_tracker.dut.admit_link_valid) begin
        seen_admit_noted++;
      end

      // New admissions from the admission register, by line
      if (tb_cghn_tracker.dut.admit_new_valid) begin
        admit_cycles[tb_cghn_tracker.dut.admit_req.line].push_back(cycle);
        if (tb_cghn_tracker.dut.admit_mode == MODE_CHAIN) begin
          admit_chain_count[tb_cghn_tracker.dut.admit_req.line] =
              admit_chain_count.exists(tb_cghn_tracker.dut.admit_req.line) ?
              admit_chain_count[tb_cghn_tracker.dut.admit_req.line] + 1 : 1;
        end
      end

      // The successor holds the retiring entry's way from the next cycle
      if (handover_q && (!tb_cghn_tracker.dut.entry_way_valid[handover_idx_q]
                         || (tb_cghn_tracker.dut.entry_way[handover_idx_q] != handover_way_q))) begin
        fail($sformatf("entry %0d did not take over way %0d", handover_idx_q, handover_way_q));
      end
      handover_q = tb_cghn_tracker.dut.retire_succ_valid && tb_cghn_tracker.dut.retire_way_valid;
      handover_idx_q = tb_cghn_tracker.dut.retire_succ_idx;
      handover_way_q = tb_cghn_tracker.dut.retire_way;

      // Decide stage of the previous op
      if (op_pending) begin
        case (op_pending_data.kind)
          OP_LOOKUP: begin
            if (backinv_on.exists(
                    op_pending_data.line
                ) && (backinv_on[op_pending_data.line].state inside {SF_UQ, SF_OW})) begin
              force_result[op_pending_data.line].push_front(DEC_PARK);
            end
            decide(op_pending_data, dec);
            sf_trk_dec_valid <= 1'b1;
            sf_trk_dec       <= dec;
            if (dec.result == DEC_RETRY) begin
              retry_cycle[op_pending_data.line] = cycle;
            end
            if (dec.result == DEC_GO && dec.mem_read) begin
              schedule(EV_RD_DONE, rand_range(4, 12), int'(dec.trk_idx), 0, (rresp_error.exists(
                       op_pending_data.line) && rresp_error[op_pending_data.line]) ? 1 : 0);
            end
            if ((dec.result inside {DEC_GO, DEC_PARK}) && backinv_on.exists(
                    op_pending_data.line
                )) begin
              sf_backinv_t spawn;
              spawn = backinv_on[op_pending_data.line];
              backinv_on.delete(op_pending_data.line);
              if (!trk_sf_int_valid || spawn_last) begin
                fail("back-invalidation without a free internal entry");
              end
              spawn.trk_idx = trk_sf_int_idx;
              spawned = 1'b1;
              sf_trk_backinv_valid <= 1'b1;
              sf_trk_backinv <= spawn;
              entry_dec[trk_sf_int_idx] = '0;
              entry_dec[trk_sf_int_idx].snp_op = SNP_CLEAN_INVALID;
              entry_dec[trk_sf_int_idx].snp_targets = spawn.holders & ~fen_all_fenced;
              entry_dec[trk_sf_int_idx].way = spawn.way;
              entry_dec[trk_sf_int_idx].data_expected = spawn.state inside {SF_UQ, SF_OW};
              entry_dec[trk_sf_int_idx].data_source = spawn.owner;
              entry_snoop[trk_sf_int_idx] = snoop_of(spawn.line);
              entry_line[trk_sf_int_idx] = spawn.line;
              expect_valid[trk_sf_int_idx] = 1'b0;
              set_model(spawn.line, SF_INV, '0, '0);
            end
          end
          OP_UPDATE: begin
            dec = '0;
            dec.trk_idx = op_pending_data.trk_idx;
            dec.kind = OP_UPDATE;
            dec.result = DEC_DONE;
            sf_trk_dec_valid <= 1'b1;
            sf_trk_dec <= dec;
          end
          OP_SCRUB_PROBE: begin
            sf_scrub_t scrub;
            scrub = '0;
            scrub.trk_idx = trk_sf_int_idx;
            scrub.set = line_set(op_pending_data.line);
            scrub.query = '1;
            scrub.holders[0] = cl_vec_t'(1);
            sf_trk_scrub_valid <= trk_sf_int_valid;
            sf_trk_scrub <= scrub;
            scrub_spawn_cycle = cycle;
            scrub_spawn_idx   = trk_sf_int_idx;
          end
          default: begin
          end
        endcase
      end
      spawn_last = spawned;

      // Watched line at the unit's outputs
      if (watch_on) begin
        if (trk_sf_op_valid && (trk_sf_op.kind == OP_LOOKUP) && (trk_sf_op.line == watch_line)) begin
          watch_count++;
        end
        if (trk_snp_req_valid && (trk_snp_req.line == watch_line)) begin
          watch_count++;
        end
        if (trk_mem_rd_valid && (trk_mem_rd.line == watch_line)) begin
          watch_count++;
        end
        if (trk_mem_wr_valid && (trk_mem_wr.line == watch_line)) begin
          watch_count++;
        end
        if (trk_mem_flush_valid && (trk_mem_flush.line == watch_line)) begin
          watch_count++;
        end
        if (trk_rsp_req_valid && (entry_line[trk_rsp_req.trk_idx] == watch_line)) begin
          watch_count++;
        end
      end

      // Issue stage
      op_pending = trk_sf_op_valid;
      op_pending_data = trk_sf_op;
      if (trk_sf_op_valid) begin
        if (!sf_trk_bank_ready[set_bank(line_set(trk_sf_op.line))]) begin
          fail("op into a bank that is not ready");
        end
        if (trk_sf_op.kind == OP_LOOKUP) begin
          check_lookup(trk_sf_op);
          if (!first_pinned.exists(trk_sf_op.line)) begin
            first_pinned[trk_sf_op.line] = trk_sf_op.pinned;
          end
          lookup_count[trk_sf_op.line] = (lookup_count.exists(trk_sf_op.line) ?
                                          lookup_count[trk_sf_op.line] : 0) + 1;
          lookup_cycle[trk_sf_op.line] = cycle;
        end
        if (trk_sf_op.kind == OP_UPDATE) begin
          update_log.push_back(trk_sf_op);
          if (trk_sf_op.line != entry_line[trk_sf_op.trk_idx]) begin
            fail("update op with a line that is not its entry's");
          end
        end
      end

      // Snoop engine
      if (trk_snp_req_valid && snp_trk_req_ready) begin
        if (trk_snp_req.targets != entry_dec[trk_snp_req.trk_idx].snp_targets) begin
          fail("snoop targets differ from the decision");
        end
        if (entry_dec[trk_snp_req.trk_idx].data_expected
            && !trk_ing_wdat_expect_valid[trk_snp_req.trk_idx]) begin
          fail("snoop sent before write data is expected");
        end
        if (entry_snoop[trk_snp_req.trk_idx] == SNOOP_HOLD) begin
          held_snoops.push_back(int'(trk_snp_req.trk_idx));
        end else begin
          schedule(EV_SNP_RESULT, rand_range(2, 8), int'(trk_snp_req.trk_idx), 0, 0);
        end
      end

      // Memory port
      if (trk_mem_rd_valid && mem_trk_rd_ready) begin
        schedule(EV_RD_DONE, rand_range(4, 12), int'(trk_mem_rd.trk_idx), 0, (rresp_error.exists(
                 trk_mem_rd.line) && rresp_error[trk_mem_rd.line]) ? 1 : 0);
      end
      if (trk_mem_wr_valid && mem_trk_wr_ready) begin
        write_count++;
        schedule(EV_DRAINED, rand_range(2, 5), int'(trk_mem_wr.trk_idx), 0, 0);
      end
      if (trk_mem_flush_valid && mem_trk_flush_ready) begin
        flush_count++;
        schedule(EV_FLUSH_DONE, rand_range(2, 6), int'(trk_mem_flush.trk_idx), 0, 0);
      end

      // Response return and the requesting cluster
      if (trk_rsp_req_valid) begin
        int idx;
        order_t head;
        idx = int'(trk_rsp_req.trk_idx);
        response_count++;
        if (!rsp_trk_req_ready[trk_rsp_req.cluster]) begin
          fail("response to a cluster that is not ready");
        end
        if (fen_all_fenced[trk_rsp_req.cluster]) begin
          fail("response to a fenced cluster");
        end
        if (!expect_valid[idx]) begin
          fail($sformatf("unexpected response from entry %0d", idx));
        end else begin
          if (trk_rsp_req.error != (expect_err[idx] != ERR_NONE)
              || (trk_rsp_req.error && (trk_rsp_req.err != expect_err[idx]))) begin
            fail($sformatf(
                 "entry %0d error %0d, expected %0d", idx, trk_rsp_req.err, expect_err[idx]));
          end else if (!trk_rsp_req.error && ((trk_rsp_req.kind != expect_kind[idx])
                       || (trk_rsp_req.grant != expect_grant[idx]))) begin
            fail($sformatf(
                 "entry %0d response %0d grant %0d, expected %0d grant %0d",
                 idx,
                 trk_rsp_req.kind,
                 trk_rsp_req.grant,
                 expect_kind[idx],
                 expect_grant[idx]
                 ));
          end
          if (!trk_rsp_req.final_resp) begin
            fail("response not final");
          end
        end
        expect_valid[idx] = 1'b0;
        if (!line_order.exists(entry_line[idx]) || (line_order[entry_line[idx]].size() == 0)) begin
          fail("response for a line with no admitted request");
        end else begin
          head = line_order[entry_line[idx]].pop_front();
          if ((head.cluster != trk_rsp_req.cluster) || (head.txn_id != trk_rsp_req.txn_id)) begin
            fail($sformatf("line %h answered out of arrival order", entry_line[idx]));
          end
        end
        schedule(EV_SENT, rand_range(1, 3), idx, 0, 0);
        if (!trk_rsp_req.error && (entry_op[idx] inside {REQ_READ_SHARED, REQ_READ_UNIQUE,
                                                         REQ_UPGRADE})) begin
          if (!ack_silent[trk_rsp_req.cluster]) begin
            schedule(EV_ACK, rand_range(4, 8), idx, int'(trk_rsp_req.cluster), 0);
          end
        end
        if (!trk_rsp_req.error && (trk_rsp_req.kind == RESP_GRANT)) begin
          schedule(EV_WDAT, rand_range(4, 8), idx, int'(trk_rsp_req.cluster), wb_state.exists(
                   entry_line[idx]) ? int'(wb_state[entry_line[idx]]) : int'(WDAT_DIRTY));
        end
      end

      timeout_seen = timeout_seen | trk_fen_timeout;
      if (scr_trk_probe_valid && trk_scr_probe_ready) begin
        probe_taken = 1'b1;
      end
      if (trk_rsp_req_valid && (trk_rsp_req.kind == RESP_GRANT)) begin
        grant_seen[trk_rsp_req.cluster] = 1'b1;
      end

      // Syndromes
      if (trk_fen_synd_valid && fen_trk_synd_ready) begin
        synd_log.push_back(trk_fen_synd);
      end

      // Due events, one per channel and cycle
      keep = events;
      events.delete();
      foreach (keep[e]) begin
        event_t item;
        item = keep[e];
        if (item.due > cycle) begin
          events.push_back(item);
        end else if (channel_busy(item.kind, item.cluster, used)) begin
          events.push_back(item);
        end else begin
          case (item.kind)
            EV_RD_DONE: begin
              mem_trk_rd_done_valid <= 1'b1;
              mem_trk_rd_done       <= '{trk_idx: trk_t'(item.idx), error: item.aux != 0};
            end
            EV_SNP_RESULT: begin
              send_result(item.idx);
            end
            EV_WDAT: begin
              if (!fen_all_fenced[item.cluster]) begin
                ing_trk_wdat_valid[item.cluster] <= 1'b1;
                ing_trk_wdat[item.cluster] <= '{
                    trk_idx: trk_t'(item.idx),
                    state: wdat_state_e'(item.aux)
                };
              end
            end
            EV_ACK: begin
              if (!fen_all_fenced[item.cluster]) begin
                ing_trk_ack_valid[item.cluster] <= 1'b1;
                ing_trk_ack_idx[item.cluster]   <= trk_t'(item.idx);
              end
            end
            EV_SENT: begin
              sent[item.idx] = 1'b1;
            end
            EV_DRAINED: begin
              mem_trk_wr_drained_valid <= 1'b1;
              mem_trk_wr_drained_idx   <= trk_t'(item.idx);
            end
            default: begin
              mem_trk_flush_done_valid <= 1'b1;
              mem_trk_flush_done       <= '{trk_idx: trk_t'(item.idx), error: 1'b0};
            end
          endcase
        end
      end

      // The entry is picked to retire in this cycle, so the message is valid
      // in its retire cycle, while the entry still holds the line.
      if (repeat_on && tb_cghn_tracker.dut.retire_pick_valid
          && (tb_cghn_tracker.dut.entry_line[tb_cghn_tracker.dut.retire_pick_idx] == repeat_line))
          begin
        repeat_on  = 1'b0;
        repeat_idx = tb_cghn_tracker.dut.retire_pick_idx;
        ing_trk_wdat_valid[repeat_cluster] <= 1'b1;
        ing_trk_wdat[repeat_cluster] <= '{trk_idx: repeat_idx, state: WDAT_CLEAN};
      end
    end

    rsp_trk_sent <= sent;

    // Request FIFO heads
    for (int c = 0; c < N_CLUSTERS; c++) begin
      ing_trk_req_valid[c] <= req_queue[c].size() != 0;
      if (req_queue[c].size() != 0) begin
        ing_trk_req[c] <= req_queue[c][0];
      end
    end

    // Ready knobs
    for (int c = 0; c < N_CLUSTERS; c++) begin
      rsp_trk_req_ready[c] <= rand_range(1, 100) <= rsp_ready_percent;
    end
    snp_trk_req_ready   <= rand_range(1, 100) <= snp_ready_percent;
    mem_trk_rd_ready    <= rand_range(1, 100) <= 80;
    mem_trk_wr_ready    <= rand_range(1, 100) <= 80;
    mem_trk_flush_ready <= rand_range(1, 100) <= 80;
  end

  // ==========================================================================
  // Test driver tasks
  // ==========================================================================

  task automatic send(int cluster, req_op_e op, line_t line);
    ing_req_t item;
    item.op           = op;
    item.txn_id       = txid_t'(txn_next[cluster]);
    item.line         = line;
    txn_next[cluster] = (txn_next[cluster] + 1) % (1 << TXID_W);
    req_queue[cluster].push_back(item);
  endtask

  function automatic logic tracker_idle();
    if (tb_cghn_tracker.dut.u_admit.stage_valid_q) begin
      return 1'b0;
    end
    for (int i = 0; i < TRK_DEPTH; i++) begin
      if (tb_cghn_tracker.dut.entry_phase[i] != PH_FREE) begin
        return 1'b0;
      end
    end
    for (int c = 0; c < N_CLUSTERS; c++) begin
      if (req_queue[c].size() != 0) begin
        return 1'b0;
      end
    end
    return (events.size() == 0) && !op_pending;
  endfunction

  task automatic wait_idle(string name);
    int waited;
    waited = 0;
    repeat (4) @(negedge clk);
    while (!tracker_idle() && (waited < 20000)) begin
      @(negedge clk);
      waited++;
    end
    if (!tracker_idle()) begin
      for (int i = 0; i < TRK_DEPTH; i++) begin
        if (tb_cghn_tracker.dut.entry_phase[i] != PH_FREE) begin
          $display("entry %0d phase %s kind %s line %h", i,
                   tb_cghn_tracker.dut.entry_phase[i].name(),
                   tb_cghn_tracker.dut.entry_kind[i].name(), tb_cghn_tracker.dut.entry_line[i]);
        end
      end
      $display("events %0d held %0d", events.size(), held_snoops.size());
      fail($sformatf("%s: tracker did not drain", name));
    end
  endtask

  // Answers the held snoops of one line only
  task automatic release_line(line_t line);
    int keep[$];
    while (held_snoops.size() != 0) begin
      int idx;
      idx = held_snoops.pop_front();
      if (entry_line[idx] == line) begin
        entry_snoop[idx] = SNOOP_DIRTY;
        schedule(EV_SNP_RESULT, 1, idx, 0, 0);
      end else begin
        keep.push_back(idx);
      end
    end
    held_snoops = keep;
    snoop_mode[line] = SNOOP_DIRTY;
  endtask

  task automatic release_held();
    foreach (snoop_mode[line]) begin
      if (snoop_mode[line] == SNOOP_HOLD) begin
        snoop_mode[line] = SNOOP_DIRTY;
      end
    end
    while (held_snoops.size() != 0) begin
      int idx;
      idx = held_snoops.pop_front();
      entry_snoop[idx] = SNOOP_DIRTY;
      schedule(EV_SNP_RESULT, 1, idx, 0, 0);
    end
  endtask

  function automatic int count_updates(line_t line);
    int n;
    n = 0;
    foreach (update_log[i]) begin
      if (update_log[i].line == line) begin
        n++;
      end
    end
    return n;
  endfunction

  function automatic logic find_update(line_t line, output sf_update_t update);
    update = '0;
    foreach (update_log[i]) begin
      if (update_log[i].line == line) begin
        update = update_log[i].update;
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic int count_synd(synd_src_e src);
    int n;
    n = 0;
    foreach (synd_log[i]) begin
      if (synd_log[i].src == src) begin
        n++;
      end
    end
    return n;
  endfunction

  // ==========================================================================
  // Test cases
  // ==========================================================================

  task automatic case_basic();
    line_t full_line;
    int writes;
    int responses;
    // Misses from every cluster, then hits, evictions and write-backs
    for (int c = 0; c < N_CLUSTERS; c++) begin
      send(c, REQ_READ_SHARED, make_line(c + 1, 16 + c));
      send(c, REQ_READ_UNIQUE, make_line(c + 1, 32 + c));
    end
    wait_idle("basic reads");
    writes = write_count;
    for (int c = 0; c < N_CLUSTERS; c++) begin
      send(c, REQ_WRITE_BACK, make_line(c + 1, 32 + c));
      send(c, REQ_EVICT, make_line(c + 1, 48 + c));
    end
    wait_idle("basic write-backs");
    if (write_count != writes + N_CLUSTERS) begin
      fail($sformatf("write-backs wrote %0d lines, expected %0d", write_count - writes, N_CLUSTERS
           ));
    end

    // Write-back data marked invalid is dropped, dirty data from a
    // non-owner is logged and dropped
    writes = write_count;
    wb_state[make_line(1, 16)] = WDAT_INVALID;
    send(0, REQ_WRITE_BACK, make_line(1, 16));
    send(2, REQ_WRITE_BACK, make_line(2, 17));
    wait_idle("write-back drops");
    if (write_count != writes) begin
      fail("a dropped write-back reached memory");
    end
    if (count_synd(SYN_ILLEGAL) != 1) begin
      fail("dirty write data from a non-owner not logged");
    end

    // Decide errors
    responses = response_count;
    force_result[make_line(7, 70)].push_back(DEC_ERROR);
    force_err[make_line(7, 70)] = ERR_SET_FULL;
    send(3, REQ_READ_SHARED, make_line(7, 70));
    wait_idle("decide error");
    if (count_synd(SYN_SET_FULL) != 1) begin
      fail("set-full error not logged");
    end
    full_line = make_line(7, 70);
    foreach (synd_log[i]) begin
      if (synd_log[i].src == SYN_SET_FULL
          && (synd_log[i].ident != 12'(70) || synd_log[i].cluster != 4'(3)
              || synd_log[i].line != 32'(full_line))) begin
        fail($sformatf(
             "set-full entry ident %h cluster %0d line %h, expected the set 046",
             synd_log[i].ident,
             synd_log[i].cluster,
             synd_log[i].line
             ));
      end
    end
    if (response_count != responses + 1) begin
      fail("decide error gave no response");
    end
  endtask

  task automatic case_maintenance();
    int writes;
    int flushes;
    line_t line;
    line = make_line(9, 90);

    // CleanInvalid of a dirty owned line writes it, then flushes
    writes = write_count;
    flushes = flush_count;
    send(1, REQ_READ_UNIQUE, line);
    wait_idle("maintenance setup");
    send(2, REQ_CLEAN_INVALID, line);
    wait_idle("clean invalid");
    if ((write_count != writes + 1) || (flush_count != flushes + 1)) begin
      fail("CleanInvalid did not write and flush");
    end

    // CleanShared and MakeInvalid of an invalid line only flush
    send(3, REQ_CLEAN_SHARED, line);
    send(4, REQ_MAKE_INVALID, line);
    wait_idle("clean shared");
    if (flush_count != flushes + 3) begin
      fail("CleanShared or MakeInvalid did not flush");
    end
  endtask

  task automatic case_updates();
    line_t      line_clean;
    line_t      line_miss;
    line_t      line_error;
    sf_update_t update;
    bit         found;

    // ReadShared on UQ(X) with clean data sets SC
    line_clean = make_line(11, 100);
    send(0, REQ_READ_SHARED, line_clean);
    wait_idle("update setup clean");
    snoop_mode[line_clean] = SNOOP_CLEAN;
    send(1, REQ_READ_SHARED, line_clean);
    wait_idle("update clean");
    if (!find_update(line_clean, update) || !update.set_state || (update.state != SF_SC)) begin
      fail("clean snoop data did not set SC");
    end

    // ReadShared on UQ(X) with a miss clears X and makes R the owner
    line_miss = make_line(12, 101);
    send(2, REQ_READ_SHARED, line_miss);
    wait_idle("update setup miss");
    snoop_mode[line_miss] = SNOOP_MISS;
    send(3, REQ_READ_SHARED, line_miss);
    wait_idle("update miss");
    if (!find_update(
            line_miss, update
        ) || !update.set_owner || (update.owner != cl_t'(3)) || !update.clear[2] ||
            (update.state != SF_UQ)) begin
      fail("owner miss did not move the owner");
    end

    // A read error removes the requester
    line_error = make_line(13, 102);
    rresp_error[line_error] = 1'b1;
    send(4, REQ_READ_UNIQUE, line_error);
    wait_idle("read error");
    if (!find_update(line_error, update) || !update.clear[4]) begin
      fail("read error did not clear the requester");
    end
    rresp_error[line_error] = 1'b0;

    // The entry logs the read error with its requester and line
    found = 1'b0;
    foreach (synd_log[i]) begin
      if ((synd_log[i].src == SYN_MEM_READ) && (synd_log[i].err == ERR_MEMORY)
          && (synd_log[i].cluster == 4'd4) && (synd_log[i].line == 32'(line_error))
          && (synd_log[i].ident < 12'(TRK_DEPTH))) begin
        found = 1'b1;
      end
    end
    if (!found) begin
      fail("read error not logged with its requester and line");
    end
  endtask

  task automatic case_chain();
    line_t line;
    int    lookups;
    line = make_line(20, 200);

    // Every cluster on one line, repeatedly: answered in arrival order, one
    // lookup at a time
    for (int round = 0; round < 3; round++) begin
      for (int c = 0; c < N_CLUSTERS; c++) begin
        case ((c + round) % 4)
          0: send(c, REQ_READ_SHARED, line);
          1: send(c, REQ_READ_UNIQUE, line);
          2: send(c, REQ_READ_SHARED, line);
          default: send(c, REQ_CLEAN_SHARED, line);
        endcase
      end
    end
    wait_idle("wait chain");
    lookups = lookup_count[line];
    if (lookups != 3 * N_CLUSTERS) begin
      fail($sformatf("wait chain made %0d lookups, expected %0d", lookups, 3 * N_CLUSTERS));
    end
  endtask

  task automatic case_park();
    line_t line_parked;
    line_t line_other;
    int    lookups;
    int    retire_seen;

    // A parked lookup waits for a retirement on its set and does not poll
    line_parked = make_line(30, 300);
    line_other  = make_line(31, 300);
    set_model(line_other, SF_UQ, cl_vec_t'(1) << 5, cl_t'(5));
    snoop_mode[line_other] = SNOOP_HOLD;
    send(1, REQ_READ_SHARED, line_other);
    repeat (30) @(negedge clk);
    force_result[line_parked].push_back(DEC_PARK);
    send(2, REQ_READ_SHARED, line_parked);
    repeat (60) @(negedge clk);
    lookups = lookup_count[line_parked];
    if (lookups != 1) begin
      fail($sformatf("parked lookup replayed %0d times without a wake-up", lookups - 1));
    end
    retire_seen = cycle;
    release_held();
    wait_idle("park on set");
    if (lookup_count[line_parked] != 2) begin
      fail("parked lookup did not replay once");
    end
    if (lookup_cycle[line_parked] < retire_seen) begin
      fail("parked lookup replayed before a retirement on its set");
    end
  endtask

  task automatic case_backinv();
    line_t       line_new;
    line_t       victim;
    line_t       line_park;
    sf_backinv_t spawn;
    int          writes;
    int          internal_before;

    // Victim owned by cluster 5: snooped, written back, its way set INV,
    // and a request for the victim waits until the back-invalidation retires
    line_new = make_line(40, 400);
    victim = make_line(41, 400);
    spawn = '0;
    spawn.line = victim;
    spawn.set = line_set(victim);
    spawn.way = way_t'(3);
    spawn.holders = cl_vec_t'(1) << 5;
    spawn.state = SF_UQ;
    spawn.owner = cl_t'(5);
    backinv_on[line_new] = spawn;
    snoop_mode[victim] = SNOOP_HOLD;
    writes = write_count;
    send(0, REQ_READ_SHARED, line_new);
    repeat (12) @(negedge clk);
    send(1, REQ_READ_SHARED, victim);

    // A lookup parked for lack of an internal entry wakes on the retirement
    line_park = make_line(42, 401);
    force_result[line_park].push_back(DEC_PARK);
    send(2, REQ_READ_UNIQUE, line_park);
    repeat (40) @(negedge clk);
    if (lookup_count.exists(victim)) begin
      fail("victim line looked up while its back-invalidation is live");
    end
    if (lookup_count[line_park] != 1) begin
      fail("parked lookup replayed without a wake-up");
    end
    internal_before = internal_retire_cycle;
    release_held();
    wait_idle("back-invalidation");
    if (internal_retire_cycle == internal_before) begin
      fail("back-invalidation did not retire");
    end
    if (write_count != writes + 1) begin
      fail("dirty victim data not written");
    end
    if (count_updates(victim) != 1) begin
      fail("owned victim sent no update op");
    end
    if (lookup_count[line_new] != 2) begin
      fail("requester parked behind an owned victim did not replay once");
    end
    if (lookup_count[line_park] != 2) begin
      fail("lookup parked on the internal entry did not replay once");
    end
  endtask

  // A lookup parked only on the share of internal entries of one cluster is
  // not woken by the retirement of an internal entry of another cluster,
  // and is woken by one that waited on its cluster.
  task automatic case_park_share();
    line_t       line_share;
    line_t       line_other;
    line_t       line_park;
    line_t       victim_share;
    line_t       victim_other;
    sf_backinv_t spawn;
    int          internal_before;

    line_share   = make_line(110, 1100);
    victim_share = make_line(111, 1101);
    line_other   = make_line(112, 1102);
    victim_other = make_line(113, 1103);
    line_park    = make_line(114, 1104);
    spawn = '0;
    spawn.line = victim_share;
    spawn.set = line_set(victim_share);
    spawn.holders = cl_vec_t'(1) << 5;
    spawn.state = SF_SC;
    backinv_on[line_share] = spawn;
    snoop_mode[victim_share] = SNOOP_HOLD;
    send(0, REQ_READ_SHARED, line_share);
    repeat (20) @(negedge clk);
    spawn.line = victim_other;
    spawn.set = line_set(victim_other);
    spawn.holders = cl_vec_t'(1) << 3;
    backinv_on[line_other] = spawn;
    snoop_mode[victim_other] = SNOOP_HOLD;
    send(1, REQ_READ_SHARED, line_other);
    repeat (20) @(negedge clk);

    force_result[line_park].push_back(DEC_PARK);
    force_share[line_park] = cl_vec_t'(1) << 5;
    send(2, REQ_READ_UNIQUE, line_park);
    repeat (40) @(negedge clk);
    if (lookup_count[line_park] != 1) begin
      fail("lookup parked on a share replayed without a wake-up");
    end

    // Another cluster's back-invalidation retires
    internal_before = internal_retire_cycle;
    release_line(victim_other);
    repeat (60) @(negedge clk);
    if (internal_retire_cycle == internal_before) begin
      fail("back-invalidation of the other cluster did not retire");
    end
    if (lookup_count[line_park] != 1) begin
      fail("lookup parked on a share woken by another cluster's internal entry");
    end

    release_held();
    wait_idle("park on a share");
    force_share.delete(line_park);
    if (lookup_count[line_park] != 2) begin
      fail("lookup parked on a share did not replay once");
    end
  endtask

  task automatic case_retry();
    line_t       line_new;
    line_t       victim;
    sf_backinv_t spawn;

    // The victim's lookup is already in the pipe when the back-invalidation
    // spawns: it gets DEC_RETRY and must wait behind the claiming entry.
    line_new = make_line(50, 500);
    victim = make_line(51, 500);
    spawn = '0;
    spawn.line = victim;
    spawn.set = line_set(victim);
    spawn.holders = cl_vec_t'(1) << 4;
    spawn.state = SF_SC;
    backinv_on[line_new] = spawn;
    snoop_mode[victim] = SNOOP_HOLD;
    force_result[victim].push_back(DEC_RETRY);
    send(0, REQ_READ_SHARED, line_new);
    @(negedge clk);
    send(1, REQ_READ_SHARED, victim);
    repeat (8) @(negedge clk);
    send(2, REQ_READ_UNIQUE, victim);
    repeat (40) @(negedge clk);
    if (lookup_count[victim] != 1) begin
      fail("retried lookup replayed before the claiming entry retired");
    end
    release_held();
    wait_idle("retry");
    if (lookup_count[victim] != 3) begin
      fail($sformatf("retried line made %0d lookups, expected 3", lookup_count[victim]));
    end
  endtask

  task automatic case_scrub();
    line_t line;
    int    scrub_idx;

    // A scrub set lock holds back every lookup in the set until done
    line = make_line(60, 600);
    @(negedge clk);
    scr_trk_probe_valid = 1'b1;
    scr_trk_probe_set = line_set(line);
    probe_taken = 1'b0;
    do @(negedge clk); while (!probe_taken);
    scr_trk_probe_valid = 1'b0;
    repeat (4) @(negedge clk);
    scrub_idx = -1;
    for (int i = REQ_DEPTH; i < TRK_DEPTH; i++) begin
      if (tb_cghn_tracker.dut.entry_kind[i] == KIND_SCRUB) begin
        scrub_idx = i;
      end
    end
    if (scrub_idx < 0) begin
      fail("scrub probe made no set lock");
    end
    send(3, REQ_READ_SHARED, line);
    send(4, REQ_READ_SHARED, make_line(61, 600));
    repeat (30) @(negedge clk);
    if (lookup_count.exists(line)) begin
      fail("lookup in a scrub-locked set");
    end
    scr_trk_done_valid = 1'b1;
    scr_trk_done_idx   = trk_t'(scrub_idx);
    @(negedge clk);
    scr_trk_done_valid = 1'b0;
    wait_idle("scrub lock");
    if (!lookup_count.exists(line)) begin
      fail("request parked on a scrub lock never ran");
    end
  endtask

  task automatic case_fairness();
    int first [N_CLUSTERS];
    int start;

    // Every cluster queues requests to distinct lines: the first round of
    // admissions takes each cluster once
    start = admit_log.size();
    for (int c = 0; c < N_CLUSTERS; c++) begin
      for (int n = 0; n < 4; n++) begin
        send(c, REQ_READ_SHARED, make_line(70 + n, 700 + c * 8 + n));
      end
    end
    wait_idle("fairness");
    foreach (first[c]) first[c] = 0;
    for (int n = 0; n < N_CLUSTERS; n++) begin
      first[admit_log[start+n]]++;
    end
    foreach (first[c]) begin
      if (first[c] != 1) begin
        fail("admission is not round robin over clusters");
      end
    end
  endtask

  task automatic case_capacity();
    int live;
    int peak;

    // More requests than request entries: admission stops at the request
    // depth, internal entries stay free, and every request completes
    rsp_ready_percent = 0;
    for (int n = 0; n < REQ_DEPTH + 8; n++) begin
      send(n % N_CLUSTERS, REQ_READ_SHARED, make_line(80 + n, 800 + n));
    end
    peak = 0;
    repeat (300) begin
      @(negedge clk);
      live = 0;
      for (int i = 0; i < TRK_DEPTH; i++) begin
        if (tb_cghn_tracker.dut.entry_phase[i] != PH_FREE) begin
          live++;
        end
      end
      if (live > peak) begin
        peak = live;
      end
      if (!trk_sf_int_valid) begin
        fail("request traffic took an internal entry");
      end
    end
    if (peak != REQ_DEPTH) begin
      fail($sformatf("peak of %0d live entries, expected %0d", peak, REQ_DEPTH));
    end
    rsp_ready_percent = 70;
    wait_idle("capacity");
  endtask

  task automatic case_quota();
    line_t       line_new;
    sf_backinv_t spawn;

    // Back-invalidations waiting on one cluster use up its quota
    for (int n = 0; n < INT_PER_CL; n++) begin
      line_new = make_line(90 + n, 900 + n);
      spawn = '0;
      spawn.line = make_line(95 + n, 900 + n);
      spawn.set = line_set(spawn.line);
      spawn.holders = cl_vec_t'(1) << 2;
      spawn.state = SF_SC;
      backinv_on[line_new] = spawn;
      snoop_mode[spawn.line] = SNOOP_HOLD;
      send(n % N_CLUSTERS, REQ_READ_SHARED, line_new);
      repeat (20) @(negedge clk);
    end
    if (trk_sf_int_quota_ok[2]) begin
      fail("quota still open with every allowed entry waiting on the cluster");
    end
    if (!trk_sf_int_quota_ok[3]) begin
      fail("quota closed for a cluster nothing waits on");
    end
    release_held();
    wait_idle("quota");
    if (trk_sf_int_quota_ok != '1) begin
      fail("quota not restored");
    end
  endtask

  task automatic case_fence();
    line_t      line;
    line_t      line_wb;
    sf_update_t update;
    int         responses;

    // A fenced requester's read keeps its entry until memory answers, gets
    // no response, and its presence bit is removed
    line = make_line(100, 1000);
    responses = response_count;
    send(5, REQ_READ_UNIQUE, line);
    do @(negedge clk); while (!lookup_count.exists(line));
    repeat (2) @(negedge clk);
    fen_all_fenced[5] = 1'b1;
    wait_idle("fenced requester");
    if (!find_update(line, update) || !update.clear[5]) begin
      fail("fenced requester not removed");
    end
    if (response_count != responses) begin
      fail("response sent to a fenced cluster");
    end
    void'(line_order[line].pop_front());
    fen_all_fenced[5] = 1'b0;

    // A granted write-back whose data never comes poisons the line
    line_wb = make_line(101, 1001);
    send(4, REQ_READ_UNIQUE, line_wb);
    wait_idle("fence setup");
    wb_state[line_wb] = WDAT_DIRTY;
    grant_seen[4] = 1'b0;
    send(4, REQ_WRITE_BACK, line_wb);
    do @(negedge clk); while (!grant_seen[4]);
    fen_all_fenced[4] = 1'b1;
    wait_idle("fenced write-back");
    if (!find_update(line_wb, update) || !update.poison) begin
      fail("lost write-back data did not poison the line");
    end
    fen_all_fenced[4] = 1'b0;
  endtask

  task automatic case_fence_undecided();
    line_t       line;
    line_t       line_park;
    line_t       line_new;
    line_t       victim;
    sf_backinv_t spawn;
    int          responses;
    int          writes;
    int          flushes;

    // Requests of cluster 4 wait behind a held transaction of their line and
    // parked for a way when the cluster is fenced. Each is discarded at its
    // lookup with no snoop, memory access, update op or response, and the
    // request chained behind one of them is served.
    line      = make_line(230, 1230);
    line_park = make_line(231, 1230);
    set_model(line, SF_UQ, cl_vec_t'(1) << 3, cl_t'(3));
    snoop_mode[line] = SNOOP_HOLD;
    send(1, REQ_READ_UNIQUE, line);
    repeat (20) @(negedge clk);
    if (held_snoops.size() != 1) begin
      fail("snoop to the owner not held");
    end else begin
      expect_grant[held_snoops[0]] = GRANT_UD;
    end
    send(4, REQ_MAKE_INVALID, line);
    force_result[line_park].push_back(DEC_PARK);
    send(4, REQ_READ_UNIQUE, line_park);
    repeat (10) @(negedge clk);
    send(2, REQ_READ_SHARED, line);
    repeat (30) @(negedge clk);
    if ((lookup_count[line] != 1) || (lookup_count[line_park] != 1)) begin
      fail("waiting requests looked up before the fence");
    end
    responses         = response_count;
    writes            = write_count;
    flushes           = flush_count;
    watch_line        = line_park;
    watch_count       = 0;
    watch_on          = 1'b1;
    fen_all_fenced[4] = 1'b1;
    release_held();
    wait_idle("undecided requests of a fenced cluster");
    watch_on = 1'b0;
    if (lookup_count[line] != 3) begin
      fail($sformatf(
           "line of the discarded request looked up %0d times, expected 3", lookup_count[line]));
    end
    if ((lookup_count[line_park] != 2) || (watch_count != 1)) begin
      fail("parked request of a fenced cluster did not end at its lookup");
    end
    if ((response_count != responses + 2) || (flush_count != flushes) || (write_count != writes))
    begin
      fail("discarded requests were answered or reached memory");
    end
    if (count_updates(line_park) != 0) begin
      fail("discarded request sent an update op");
    end
    fen_all_fenced[4]    = 1'b0;

    // A request parked behind the back-invalidation of its owned victim is
    // discarded once its cluster is fenced. The back-invalidation still
    // writes the victim back and sets its way INV.
    line_new             = make_line(232, 1240);
    victim               = make_line(233, 1240);
    spawn                = '0;
    spawn.line           = victim;
    spawn.set            = line_set(victim);
    spawn.way            = way_t'(2);
    spawn.holders        = cl_vec_t'(1) << 5;
    spawn.state          = SF_UQ;
    spawn.owner          = cl_t'(5);
    backinv_on[line_new] = spawn;
    snoop_mode[victim]   = SNOOP_HOLD;
    writes               = write_count;
    send(4, REQ_READ_SHARED, line_new);
    repeat (30) @(negedge clk);
    if (lookup_count[line_new] != 1) begin
      fail("request behind an owned victim not parked");
    end
    fen_all_fenced[4] = 1'b1;
    release_held();
    wait_idle("fenced requester behind its victim");
    if ((write_count != writes + 1) || (count_updates(victim) != 1)) begin
      fail("back-invalidation of the victim did not complete");
    end
    if ((lookup_count[line_new] != 2) || (count_updates(line_new) != 0)) begin
      fail("request behind its victim not discarded at its lookup");
    end
    fen_all_fenced[4] = 1'b0;
  endtask

  task automatic case_invalid_wb();
    line_t      line_ow;
    line_t      line_uq;
    sf_update_t update;
    int         writes;
    int         logged;
    logic       found;

    // Invalid write data from the owner of an OW line poisons the line and
    // logs bad write data with the entry's index; from the owner of a UQ
    // line it is only dropped
    line_ow = make_line(105, 1050);
    line_uq = make_line(106, 1051);
    set_model(line_ow, SF_OW, cl_vec_t'(6), cl_t'(1));
    set_model(line_uq, SF_UQ, cl_vec_t'(8), cl_t'(3));
    wb_state[line_ow] = WDAT_INVALID;
    wb_state[line_uq] = WDAT_INVALID;
    writes = write_count;
    send(1, REQ_WRITE_BACK, line_ow);
    send(3, REQ_WRITE_BACK, line_uq);
    wait_idle("invalid write-back data");
    if (write_count != writes) begin
      fail("invalid write-back data reached memory");
    end
    found = find_update(line_ow, update);
    if (!found || !update.poison || !update.set_owner || (update.owner != cl_t'(1))
        || !update.clear[1] || !update.set_state || (update.state != SF_OW)) begin
      fail("invalid data from the OW owner did not poison the line");
    end
    if (count_updates(line_uq) != 0) begin
      fail("invalid data from the UQ owner changed the entry");
    end
    logged = 0;
    foreach (synd_log[i]) begin
      if ((synd_log[i].src == SYN_BAD_WDAT) && (synd_log[i].err == ERR_POISON)) begin
        if ((synd_log[i].line != 32'(line_ow)) || (synd_log[i].cluster != 4'd1)
            || (synd_log[i].ident >= 12'(TRK_DEPTH))
            || (entry_line[int'(synd_log[i].ident)] != line_ow)) begin
          fail("poisoning write data logged with the wrong line, cluster or index");
        end
        logged++;
      end
    end
    if (logged != 1) begin
      fail($sformatf("poisoning write data logged %0d times, expected once", logged));
    end
  endtask

  task automatic case_fenced_owner();
    line_t line;
    int    held;

    // The owner is fenced while its snoop is outstanding: the snoop ends as
    // a miss, the line is poisoned and the requester gets ERR_POISON
    line = make_line(110, 1100);
    send(3, REQ_READ_UNIQUE, line);
    wait_idle("fenced owner setup");
    snoop_mode[line] = SNOOP_HOLD;
    send(1, REQ_READ_SHARED, line);
    repeat (20) @(negedge clk);
    if (held_snoops.size() != 1) begin
      fail("snoop to the owner not held");
    end else begin
      held = held_snoops[0];
      expect_err[held] = ERR_POISON;
    end
    fen_all_fenced[3] = 1'b1;
    release_held();
    wait_idle("fenced owner");
    if (count_updates(line) != 1) begin
      fail("fenced owner's line not poisoned");
    end
    fen_all_fenced[3] = 1'b0;
  endtask

  task automatic case_timeout();
    line_t line;

    // A requester that never sends CompAck is reported after eight ticks,
    // and its entry leaves once the cluster is fenced
    line = make_line(120, 1200);
    ack_silent[2] = 1'b1;
    send(2, REQ_READ_SHARED, line);
    repeat (40) @(negedge clk);
    if (!trk_fen_busy[2]) begin
      fail("requester not busy while its transaction is live");
    end
    repeat (9) begin
      fen_all_tick = 1'b1;
      @(negedge clk);
      fen_all_tick = 1'b0;
      repeat (3) @(negedge clk);
    end
    if (!timeout_seen[2] || (timeout_seen & ~(cl_vec_t'(1) << 2)) != '0) begin
      fail("CompAck timeout not reported for its cluster");
    end
    fen_all_fenced[2] = 1'b1;
    wait_idle("timeout");
    if (trk_fen_busy[2]) begin
      fail("fenced requester still busy");
    end
    fen_all_fenced[2] = 1'b0;
    ack_silent[2] = 1'b0;
  endtask

  task automatic case_bad_ack();
    line_t line;
    int    idx;
    int    logged;

    // A CompAck from a cluster that does not own the entry is logged with the
    // entry's index and leaves the transaction waiting for its own CompAck
    line = make_line(121, 1210);
    ack_silent[2] = 1'b1;
    send(2, REQ_READ_SHARED, line);
    repeat (60) @(negedge clk);
    idx = -1;
    for (int i = 0; i < TRK_DEPTH; i++) begin
      if ((tb_cghn_tracker.dut.entry_phase[i] != PH_FREE)
          && (tb_cghn_tracker.dut.entry_line[i] == line)) begin
        idx = i;
      end
    end
    if (idx < 0) begin
      fail("bad CompAck: no live entry for the read");
    end else begin
      schedule(EV_ACK, 1, idx, 3, 0);
      repeat (20) @(negedge clk);
      logged = 0;
      foreach (synd_log[i]) begin
        if ((synd_log[i].src == SYN_BAD_COMP_ACK) && (synd_log[i].cluster == 4'd3)
            && (synd_log[i].ident == 12'(idx))) begin
          logged++;
          if (synd_log[i].line != 32'(line)) begin
            fail($sformatf("bad CompAck logged with line %h, expected %h", synd_log[i].line, line));
          end
        end
      end
      if (logged != 1) begin
        fail("CompAck from the wrong cluster not logged with the entry's index");
      end
      if (!trk_fen_busy[2]) begin
        fail("CompAck from the wrong cluster ended the transaction");
      end
      schedule(EV_ACK, 1, idx, 2, 0);
    end
    ack_silent[2] = 1'b0;
    wait_idle("bad CompAck");
  endtask

  // Exactly one entry of the given source made since the first index, with
  // the given cluster, identifier and line
  task automatic check_tracker_entry(int first, synd_src_e src, int cluster, int idx, line_t line,
                                     string name);
    int logged;
    logged = 0;
    for (int i = first; i < synd_log.size(); i++) begin
      if (synd_log[i].src == src) begin
        logged++;
        if ((synd_log[i].err != ERR_ILLEGAL) || (synd_log[i].cluster != 4'(cluster))
            || (synd_log[i].ident != 12'(idx)) || (synd_log[i].line != 32'(line))) begin
          fail($sformatf(
               "%s: entry cluster %0d ident %0d line %h, expected %0d, %0d and %h",
               name,
               synd_log[i].cluster,
               synd_log[i].ident,
               synd_log[i].line,
               cluster,
               idx,
               line
               ));
        end
      end
    end
    if (logged != 1) begin
      fail($sformatf("%s: %0d entries of source %s, expected one", name, logged, src.name()));
    end
  endtask

  task automatic case_wdat_line();
    line_t line_idle;
    line_t line_busy;
    line_t line_read;
    int    first;
    int    waited;
    int    read_idx;
    int    free_idx;

    // A write-back of a sharer with clean data is not written, and its data
    // sent again arrives in the retire cycle. The entry is logged after the
    // tracker entry is free and still gives the write-back's line.
    line_idle = make_line(123, 1230);
    set_model(line_idle, SF_OW, cl_onehot(cl_t'(1)) | cl_onehot(cl_t'(4)), cl_t'(1));
    wb_state[line_idle] = WDAT_CLEAN;
    first               = synd_log.size();
    repeat_line         = line_idle;
    repeat_cluster      = 4;
    repeat_on           = 1'b1;
    send(4, REQ_WRITE_BACK, line_idle);
    wait_idle("write data again");
    repeat (8) @(negedge clk);
    if (repeat_on) begin
      fail("write data again: the write-back did not retire");
      repeat_on = 1'b0;
    end else begin
      check_tracker_entry(first, SYN_BAD_WDAT, 4, int'(repeat_idx), line_idle, "write data again");
    end

    // The same with the log held busy by a bad CompAck on a free entry. A
    // read of another cluster takes the freed entry before the write data
    // entry is logged.
    line_busy = make_line(124, 1240);
    line_read = make_line(125, 1250);
    set_model(line_busy, SF_OW, cl_onehot(cl_t'(1)) | cl_onehot(cl_t'(4)), cl_t'(1));
    wb_state[line_busy] = WDAT_CLEAN;
    first               = synd_log.size();
    free_idx            = REQ_DEPTH - 1;
    fen_trk_synd_ready  = 1'b0;
    schedule(EV_ACK, 1, free_idx, 5, 0);
    repeat (6) @(negedge clk);
    if (!trk_fen_synd_valid) begin
      fail("write data again, log busy: the bad CompAck does not hold the log stage");
    end
    repeat_line = line_busy;
    repeat_on   = 1'b1;
    send(4, REQ_WRITE_BACK, line_busy);
    waited = 0;
    while (repeat_on && (waited < 2000)) begin
      @(negedge clk);
      waited++;
    end
    if (repeat_on) begin
      fail("write data again, log busy: the write-back did not retire");
      repeat_on = 1'b0;
    end
    repeat (2) @(negedge clk);
    ack_silent[2] = 1'b1;
    send(2, REQ_READ_SHARED, line_read);
    repeat (40) @(negedge clk);
    read_idx = live_index(line_read);
    if (read_idx != int'(repeat_idx)) begin
      fail($sformatf(
           "write data again, log busy: the read took entry %0d, not the freed entry %0d",
           read_idx,
           repeat_idx
           ));
    end
    fen_trk_synd_ready = 1'b1;
    repeat (8) @(negedge clk);
    check_tracker_entry(first, SYN_BAD_COMP_ACK, 5, free_idx, '0, "bad CompAck on a free entry");
    check_tracker_entry(first, SYN_BAD_WDAT, 4, int'(repeat_idx), line_busy,
                        "write data again, log busy");
    ack_silent[2] = 1'b0;
    if (read_idx >= 0) begin
      schedule(EV_ACK, 1, read_idx, 2, 0);
    end
    wait_idle("write data again, log busy");

    // Write data for a free entry gives line 0
    first    = synd_log.size();
    free_idx = REQ_DEPTH - 2;
    schedule(EV_WDAT, 1, free_idx, 3, int'(WDAT_CLEAN));
    repeat (10) @(negedge clk);
    check_tracker_entry(first, SYN_BAD_WDAT, 3, free_idx, '0, "write data on a free entry");
  endtask

  function automatic int live_index(line_t line);
    for (int i = 0; i < TRK_DEPTH; i++) begin
      if ((tb_cghn_tracker.dut.entry_phase[i] != PH_FREE)
          && (tb_cghn_tracker.dut.entry_line[i] == line)) begin
        return i;
      end
    end
    return -1;
  endfunction

  // Hold the transaction of a line at its CompAck, then let the CompAck go
  // and send the next request a given number of cycles later. The entry
  // asks to retire two cycles after the CompAck is scheduled, is picked in
  // that cycle and retires in the next, so offsets 1 to 3 admit the next
  // request before, in the pick cycle and in the retire cycle.
  task automatic retire_then_send(int holder, line_t line, int offset, int cluster,
                                  line_t next_line);
    int idx;
    repeat (40) @(negedge clk);
    idx = live_index(line);
    if (idx < 0) begin
      fail($sformatf("no live entry for line %h", line));
      return;
    end
    ack_silent[holder] = 1'b0;
    schedule(EV_ACK, 1, idx, holder, 0);
    repeat (offset) @(negedge clk);
    send(cluster, REQ_READ_SHARED, next_line);
  endtask

  task automatic case_retire_line();
    line_t line;
    int    link_pick;
    int    link_retire;

    // A request on the line of a retiring entry, from before the pick to
    // after the retire cycle: it links and is woken, or goes straight to
    // the replay queue, or looks up, and is answered after the first
    link_pick   = seen_link_pick;
    link_retire = seen_link_retire;
    for (int offset = 0; offset < 6; offset++) begin
      line = make_line(130 + offset, 1300 + offset);
      ack_silent[0] = 1'b1;
      send(0, REQ_READ_SHARED, line);
      retire_then_send(0, line, offset, 1, line);
      wait_idle("retire on the line");
      if (lookup_count[line] != 2) begin
        fail($sformatf("offset %0d: %0d lookups, expected 2", offset, lookup_count[line]));
      end
    end
    if (seen_link_pick == link_pick) begin
      fail("no request linked in the pick cycle of its predecessor");
    end
    if (seen_link_retire == link_retire) begin
      fail("no request admitted in the retire cycle of its predecessor");
    end
  endtask

  task automatic case_retire_set();
    line_t line;
    line_t other;
    way_t  way;
    int    noted;

    // A lookup of the set of a retiring entry that holds the only usable
    // way parks while that way is pinned. Admitted in the retire cycle, its
    // pins still hold the way, so it must note the retirement or never wake.
    noted = seen_admit_noted;
    for (int offset = 0; offset < 6; offset++) begin
      line = make_line(140 + offset, 1400 + offset);
      other = make_line(141 + offset + 8, 1400 + offset);
      way = way_t'(line[SET_W+:WAY_W]);
      way_on[line] = 1'b1;
      park_on_pin[other] = way;
      ack_silent[0] = 1'b1;
      send(0, REQ_READ_SHARED, line);
      retire_then_send(0, line, offset, 2, other);
      wait_idle("retire on the set");
      if (lookup_count[other] > 2) begin
        fail($sformatf(
             "offset %0d: parked lookup replayed %0d times", offset, lookup_count[other] - 1));
      end
    end
    if (seen_admit_noted == noted) begin
      fail("no lookup admitted in the retire cycle of its set");
    end
  endtask

  task automatic case_retire_scrub();
    line_t line;
    int    scrub_idx;
    int    noted;

    // A request parked behind a scrub lock that retires in its admission
    // cycle goes to the replay queue instead of waiting for another
    // retirement
    noted = seen_admit_noted;
    for (int offset = 0; offset < 5; offset++) begin
      line = make_line(150 + offset, 1500 + offset);
      @(negedge clk);
      scr_trk_probe_valid = 1'b1;
      scr_trk_probe_set = line_set(line);
      probe_taken = 1'b0;
      do @(negedge clk); while (!probe_taken);
      scr_trk_probe_valid = 1'b0;
      repeat (4) @(negedge clk);
      scrub_idx = -1;
      for (int i = REQ_DEPTH; i < TRK_DEPTH; i++) begin
        if ((tb_cghn_tracker.dut.entry_kind[i] == KIND_SCRUB)
            && (tb_cghn_tracker.dut.entry_phase[i] != PH_FREE)) begin
          scrub_idx = i;
        end
      end
      if (scrub_idx < 0) begin
        fail("scrub probe made no set lock");
        return;
      end
      // The request spends a cycle in the admission register, so it is
      // sent from the cycle of the scrub end on.
      fork
        begin
          scr_trk_done_valid = 1'b1;
          scr_trk_done_idx   = trk_t'(scrub_idx);
          @(negedge clk);
          scr_trk_done_valid = 1'b0;
        end
        begin
          repeat (offset) @(negedge clk);
          send(3, REQ_READ_SHARED, line);
        end
      join
      wait_idle("retire of a scrub lock");
      if (!lookup_count.exists(line)) begin
        fail($sformatf("offset %0d: request parked on a scrub lock never ran", offset));
      end
    end
    if (seen_admit_noted == noted) begin
      fail("no request admitted in the retire cycle of a scrub lock");
    end
  endtask

  task automatic case_retire_retry();
    line_t       line_new;
    line_t       victim;
    sf_backinv_t spawn;
    int          retry_retire;
    int          link_retire;

    // A back-invalidation with no holders finishes at once, so a lookup of
    // its line that is in the pipe at the spawn resolves its retry in the
    // retire cycle. Later offsets link in the pick or retire cycle.
    retry_retire = seen_retry_retire;
    link_retire  = seen_link_retire;
    for (int offset = 0; offset < 4; offset++) begin
      line_new = make_line(160 + offset, 1600 + offset);
      victim = make_line(168 + offset, 1600 + offset);
      spawn = '0;
      spawn.line = victim;
      spawn.set = line_set(victim);
      spawn.state = SF_SC;
      backinv_on[line_new] = spawn;
      force_result[victim].push_back(DEC_RETRY);
      send(0, REQ_READ_SHARED, line_new);
      repeat (offset + 1) @(negedge clk);
      send(1, REQ_READ_SHARED, victim);
      wait_idle("retire of a claimer");
      force_result.delete(victim);
      if (!lookup_count.exists(victim)) begin
        fail($sformatf("offset %0d: request on the victim line never ran", offset));
      end
    end
    if (seen_retry_retire == retry_retire) begin
      fail("no retry resolved in the retire cycle of its claimer");
    end
    if (seen_link_retire == link_retire) begin
      fail("no request admitted in the retire cycle of a back-invalidation");
    end
  endtask

  task automatic case_retire_handover();
    line_t line;
    line_t other;
    way_t  way;

    // The way of a retiring entry passes to its successor with no cycle in
    // which a lookup of the set sees it unpinned
    for (int offset = 0; offset < 6; offset++) begin
      line = make_line(170 + offset, 1700 + offset);
      other = make_line(178 + offset, 1700 + offset);
      way = way_t'(line[SET_W+:WAY_W]);
      way_on[line] = 1'b1;
      park_on_pin[other] = way;
      ack_silent[0] = 1'b1;
      ack_silent[1] = 1'b1;
      send(0, REQ_READ_SHARED, line);
      repeat (4) @(negedge clk);
      send(1, REQ_READ_SHARED, line);
      retire_then_send(0, line, offset, 2, other);
      repeat (40) @(negedge clk);
      if (!first_pinned.exists(other) || !first_pinned[other][way]) begin
        fail($sformatf("offset %0d: lookup of the set saw way %0d unpinned", offset, way));
      end
      ack_silent[1] = 1'b0;
      if (live_index(line) >= 0) begin
        schedule(EV_ACK, 1, live_index(line), 1, 0);
      end
      wait_idle("way hand-over");
    end
  endtask

  // Reset the tracker and drop what the models hold for it
  task automatic enter_reset();
    rst_n = 1'b0;
    events.delete();
    held_snoops.delete();
    foreach (req_queue[c]) req_queue[c].delete();
    line_order.delete();
    foreach (expect_valid[i]) expect_valid[i] = 1'b0;
    op_pending = 1'b0;
    handover_q = 1'b0;
    repeat (2) @(negedge clk);
  endtask

  task automatic case_retire_reset();
    line_t line;

    // Reset between the pick and the retire cycle, then a request in the
    // first cycles after reset
    for (int offset = 1; offset < 4; offset++) begin
      line = make_line(180 + offset, 1800 + offset);
      ack_silent[0] = 1'b1;
      send(0, REQ_READ_SHARED, line);
      repeat (40) @(negedge clk);
      ack_silent[0] = 1'b0;
      schedule(EV_ACK, 1, live_index(line), 0, 0);
      repeat (offset) @(negedge clk);
      enter_reset();
      if (tb_cghn_tracker.dut.retire_valid_q || !tracker_idle()) begin
        fail("tracker not idle in reset");
      end
      rst_n = 1'b1;
      send(1, REQ_READ_UNIQUE, line);
      wait_idle("request after reset");
      if (lookup_count[line] != 2) begin
        fail($sformatf("offset %0d: request after reset did not look up", offset));
      end
    end
  endtask

  // Wait until a request of the cluster is in the admission register
  task automatic wait_staged(int cluster, string name);
    int waited;
    waited = 0;
    while (!(tb_cghn_tracker.dut.u_admit.stage_valid_q
             && (tb_cghn_tracker.dut.u_admit.stage_cluster_q == cl_t'(cluster)))
           && (waited < 50)) begin
      @(negedge clk);
      waited++;
    end
    if (waited >= 50) begin
      fail($sformatf("%s: no request of cluster %0d in the admission register", name, cluster));
    end
  endtask

  task automatic case_stage_same_line();
    line_t line;
    int    first;
    int    second;

    // Two clusters' heads on one line in one cycle. The second is chosen in
    // the admit cycle of the first, sees its entry and links behind it.
    for (int round = 0; round < 4; round++) begin
      line   = make_line(190 + round, 1900 + round);
      first  = round % N_CLUSTERS;
      second = (round + 1) % N_CLUSTERS;
      send(first, (round % 2 == 0) ? REQ_READ_SHARED : REQ_READ_UNIQUE, line);
      send(second, REQ_READ_UNIQUE, line);
      wait_idle("two heads on one line");
      if (!admit_cycles.exists(line) || (admit_cycles[line].size() != 2)) begin
        fail($sformatf("round %0d: two heads on one line not admitted twice", round));
      end else if (admit_cycles[line][1] != admit_cycles[line][0] + 1) begin
        fail($sformatf(
             "round %0d: second head admitted %0d cycles after the first",
             round,
             admit_cycles[line][1] - admit_cycles[line][0]
             ));
      end
      if (!admit_chain_count.exists(line) || (admit_chain_count[line] != 1)) begin
        fail($sformatf("round %0d: second head did not link behind the first", round));
      end
      if (lookup_count[line] != 2) begin
        fail($sformatf("round %0d: %0d lookups, expected 2", round, lookup_count[line]));
      end
    end
  endtask

  task automatic case_stage_fence();
    line_t line;
    line_t other;
    int    responses;

    // The requester loses coh_ack while its request waits in the admission
    // register for a busy bank. The request is dropped like those in its
    // FIFO, a waiting request of another cluster is admitted, and the
    // cluster's next session starts clean.
    for (int offset = 0; offset < 3; offset++) begin
      line = make_line(200 + offset, 2000 + offset);
      other = make_line(204 + offset, 2004 + offset);
      responses = response_count;
      sf_trk_bank_ready = '0;
      send(2, REQ_READ_UNIQUE, line);
      wait_staged(2, "fence in the stage");
      send(3, REQ_READ_SHARED, other);
      repeat (offset + 1) @(negedge clk);
      if (tb_cghn_tracker.dut.trk_fen_busy[2] != 1'b1) begin
        fail("request in the admission register not counted as live");
      end
      fen_all_active[2] = 1'b0;
      fen_all_fenced[2] = 1'b1;
      @(negedge clk);
      if (tb_cghn_tracker.dut.u_admit.stage_valid_q
          && (tb_cghn_tracker.dut.u_admit.stage_cluster_q == cl_t'(2))) begin
        fail("request of an inactive cluster kept in the admission register");
      end
      sf_trk_bank_ready = '1;
      wait_idle("fence in the stage");
      if (lookup_count.exists(line)) begin
        fail($sformatf("offset %0d: request of a fenced cluster was admitted", offset));
      end
      if (!lookup_count.exists(other)) begin
        fail($sformatf("offset %0d: request behind a dropped one never ran", offset));
      end
      if (response_count != responses + 1) begin
        fail($sformatf("offset %0d: %0d responses, expected 1", offset, response_count - responses
             ));
      end
      void'(line_order[line].pop_front());
      fen_all_fenced[2] = 1'b0;
      fen_all_active[2] = 1'b1;
      send(2, REQ_READ_UNIQUE, line);
      wait_idle("request after the fence");
      if (lookup_count[line] != 1) begin
        fail($sformatf("offset %0d: request of the next session did not look up", offset));
      end
    end
  endtask

  task automatic case_stage_reset();
    line_t line;

    // Reset while a request waits in the admission register, then a request
    // in the first cycles after reset
    for (int offset = 0; offset < 3; offset++) begin
      line = make_line(210 + offset, 2100 + offset);
      sf_trk_bank_ready = '0;
      send(1, REQ_READ_SHARED, line);
      wait_staged(1, "reset in the stage");
      send(4, REQ_READ_SHARED, make_line(214 + offset, 2104 + offset));
      repeat (offset) @(negedge clk);
      enter_reset();
      if (tb_cghn_tracker.dut.u_admit.stage_valid_q || !tracker_idle()) begin
        fail("admission register not cleared in reset");
      end
      sf_trk_bank_ready = '1;
      rst_n = 1'b1;
      send(0, REQ_READ_UNIQUE, line);
      wait_idle("request after a reset in the stage");
      if (lookup_count.exists(make_line(214 + offset, 2104 + offset))) begin
        fail($sformatf("offset %0d: request from before reset was admitted", offset));
      end
      if (lookup_count[line] != 1) begin
        fail($sformatf("offset %0d: %0d lookups after reset, expected 1", offset, lookup_count[line]
             ));
      end
    end
  endtask

  task automatic case_retry_scrub();
    line_t line_free;
    line_t line_locked;
    line_t burst_line [10];
    int    burst_cycle[10];
    int    retire_before;
    int    done_cycle;
    int    first;
    int    last;

    // A retry with no claimer and no scrub lock goes straight to the replay
    // queue. No entry retires meanwhile, so a parked entry would never wake.
    line_free = make_line(220, 1960);
    force_result[line_free].push_back(DEC_RETRY);
    retire_before = last_retire_cycle;
    send(1, REQ_READ_SHARED, line_free);
    for (int waited = 0; waited < 30; waited++) begin
      @(negedge clk);
      if (lookup_count.exists(line_free) && (lookup_count[line_free] == 2)) begin
        break;
      end
    end
    if (last_retire_cycle != retire_before) begin
      fail("retry with no lock: an entry retired before the replay");
    end
    if (!retry_cycle.exists(line_free)) begin
      fail("retry with no lock: the lookup was not retried");
    end else if (!lookup_count.exists(line_free) || (lookup_count[line_free] != 2)) begin
      fail("retry with no lock: no second lookup within 30 cycles");
    end else if (lookup_cycle[line_free] > retry_cycle[line_free] + 8) begin
      fail($sformatf(
           "retry with no lock: replayed %0d cycles after the retry, expected 8 at most",
           lookup_cycle[line_free] - retry_cycle[line_free]
           ));
    end
    wait_idle("retry with no lock");
    force_result.delete(line_free);

    // The probe is taken in the first cycle, with the admission register
    // empty, and the lookup follows two cycles later, before the scrub entry
    // is written. The lookup is then retried behind the probe's set claim and
    // finds the lock at its retry resolution.
    line_locked = make_line(221, 1961);
    force_result[line_locked].push_back(DEC_RETRY);
    scrub_spawn_cycle = 0;
    probe_taken = 1'b0;
    scr_trk_probe_valid = 1'b1;
    scr_trk_probe_set = line_set(line_locked);
    send(3, REQ_READ_SHARED, line_locked);
    @(negedge clk);
    scr_trk_probe_valid = 1'b0;
    if (!probe_taken) begin
      fail("retry behind a scrub lock: probe not taken in its first cycle");
    end

    // Requests of other sets, admitted back to back across the retry
    for (int n = 0; n < 10; n++) begin
      burst_line[n] = make_line(222 + n, 1962 + n);
      send((n % 2 == 0) ? 0 : 4, REQ_READ_SHARED, burst_line[n]);
    end
    for (int waited = 0; waited < 10; waited++) begin
      @(negedge clk);
      if (retry_cycle.exists(line_locked)) begin
        break;
      end
    end
    if (!retry_cycle.exists(line_locked)) begin
      fail("retry behind a scrub lock: the lookup was not retried");
    end else if ((scrub_spawn_cycle == 0) || (scrub_spawn_cycle >= retry_cycle[line_locked])) begin
      fail("retry behind a scrub lock: the lock was not live at the retry");
    end

    // The retried entry stays parked while the lock holds
    watch_on    = 1'b1;
    watch_line  = line_locked;
    watch_count = 0;
    repeat (40) @(negedge clk);
    watch_on = 1'b0;
    if (watch_count != 0) begin
      fail($sformatf("retry behind a scrub lock: %0d outputs for the line while parked", watch_count
           ));
    end
    if (lookup_count[line_locked] != 1) begin
      fail($sformatf(
           "retry behind a scrub lock: %0d lookups while locked, expected 1",
           lookup_count[line_locked]
           ));
    end

    // A parked entry is not in the replay queue, so it takes no admission
    // slot from the requests waiting in the admission register
    foreach (burst_line[n]) begin
      burst_cycle[n] = lookup_cycle.exists(burst_line[n]) ? lookup_cycle[burst_line[n]] : -1;
    end
    first = burst_cycle[0];
    last  = burst_cycle[0];
    foreach (burst_cycle[n]) begin
      if (burst_cycle[n] < 0) begin
        fail($sformatf("retry behind a scrub lock: request %0d of the burst never looked up", n));
      end
      first = (burst_cycle[n] < first) ? burst_cycle[n] : first;
      last  = (burst_cycle[n] > last) ? burst_cycle[n] : last;
    end
    if (last - first != 9) begin
      fail($sformatf(
           "retry behind a scrub lock: 10 waiting requests looked up over %0d cycles",
           last - first + 1
           ));
    end
    if ((first > retry_cycle[line_locked] + 1) || (last < retry_cycle[line_locked] + 6)) begin
      fail("retry behind a scrub lock: the burst did not span the retry");
    end

    // The end of the scrub wakes the entry, which looks up once more
    done_cycle = cycle;
    scr_trk_done_valid = 1'b1;
    scr_trk_done_idx = scrub_spawn_idx;
    @(negedge clk);
    scr_trk_done_valid = 1'b0;
    wait_idle("retry behind a scrub lock");
    if (lookup_count[line_locked] != 2) begin
      fail($sformatf("retry behind a scrub lock: %0d lookups, expected 2", lookup_count[line_locked]
           ));
    end else if ((lookup_cycle[line_locked] <= done_cycle)
                 || (lookup_cycle[line_locked] > done_cycle + 16)) begin
      fail($sformatf(
           "retry behind a scrub lock: replayed %0d cycles after the scrub end",
           lookup_cycle[line_locked] - done_cycle
           ));
    end
    force_result.delete(line_locked);
  endtask

  // ==========================================================================
  // Main sequence
  // ==========================================================================

  initial begin
    seed                  = 32'h5eed_1234;
    cycle                 = 0;
    errors                = 0;
    write_count           = 0;
    flush_count           = 0;
    response_count        = 0;
    last_retire_cycle     = 0;
    internal_retire_cycle = 0;
    seen_link_pick        = 0;
    seen_link_retire      = 0;
    seen_retry_retire     = 0;
    seen_admit_noted      = 0;
    handover_q            = 1'b0;
    watch_on              = 1'b0;
    repeat_on             = 1'b0;
    watch_count           = 0;
    scrub_spawn_cycle     = 0;
    op_pending            = 1'b0;
    spawn_last            = 1'b0;
    rsp_ready_percent     = 70;
    snp_ready_percent     = 70;
    probe_taken           = 1'b0;
    foreach (grant_seen[c]) grant_seen[c] = 1'b0;
    foreach (ack_silent[c]) ack_silent[c] = 1'b0;
    timeout_seen = '0;
    foreach (txn_next[c]) txn_next[c] = 0;
    foreach (expect_valid[i]) expect_valid[i] = 1'b0;

    rst_n               = 1'b0;
    sf_trk_bank_ready   = '1;
    fen_all_active      = '1;
    fen_all_fenced      = '0;
    fen_all_tick        = 1'b0;
    fen_trk_walk_valid  = 1'b0;
    fen_trk_walk        = '0;
    scr_trk_probe_valid = 1'b0;
    scr_trk_probe_set   = '0;
    scr_trk_clear_valid = 1'b0;
    scr_trk_clear       = '0;
    scr_trk_done_valid  = 1'b0;
    scr_trk_done_idx    = '0;
    fen_trk_synd_ready  = 1'b1;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(negedge clk);

    case_basic();
    case_maintenance();
    case_updates();
    case_chain();
    case_park();
    case_backinv();
    case_park_share();
    case_retry();
    case_scrub();
    case_fairness();
    case_capacity();
    case_quota();
    case_fence();
    case_fence_undecided();
    case_invalid_wb();
    case_fenced_owner();
    case_timeout();
    case_bad_ack();
    case_wdat_line();
    case_retire_line();
    case_retire_set();
    case_retire_scrub();
    case_retire_retry();
    case_retire_handover();
    case_retire_reset();
    case_stage_same_line();
    case_stage_fence();
    case_stage_reset();
    case_retry_scrub();

    if (errors != 0) begin
      $fatal(1, "FAIL tb_cghn_tracker: %0d errors", errors);
    end
    $display("tb_cghn_tracker: %0d cycles, %0d responses, %0d writes, %0d updates, %0d syndromes",
             cycle, response_count, write_count, update_log.size(), synd_log.size());
    $display("PASS tb_cghn_tracker");
    $finish;
  end

endmodule
