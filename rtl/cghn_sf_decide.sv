// ============================================================================
// cghn_sf_decide.sv : snoop filter decide stage
// ============================================================================

module cghn_sf_decide
  import cghn_pkg::*;
(
    input  logic         clk,
    input  logic         rst_n,
    input  logic         decide_valid_d,
    // The op's own pinned ways arrive merged into decide_pinned_d.
    /* verilator lint_off UNUSEDSIGNAL */
    input  sf_op_t       decide_op_d,
    /* verilator lint_on UNUSEDSIGNAL */
    input  sf_set_t      decide_set_d,
    input  way_vec_t     decide_touched_d,
    input  way_vec_t     decide_tag_equal_d,
    input  way_vec_t     decide_pinned_d,
    input  logic         decide_claimed_d,
    input  logic         decide_wr_pending_d,
    input  logic         decide_int_offer_d,
    input  cl_vec_t      fen_all_fenced,
    input  trk_t         trk_sf_int_idx,
    input  cl_vec_t      trk_sf_int_quota_ok,
    input  logic         lost_sf_hit_d,
    input  logic         lost_sf_full_d,
    input  logic         lost_sf_probe_room_d,
    output sf_set_t      decide_new_set_d,
    output way_vec_t     decide_new_touched_d,
    output way_vec_t     decide_held_ways_d,
    output way_vec_t     decide_install_ways_d,
    output logic         decide_victim_claim_d,
    output tag_t         decide_victim_tag_d,
    output logic         decide_set_claim_d,
    output logic         sf_trk_dec_valid,
    output sf_decision_t sf_trk_dec,
    output logic         sf_trk_backinv_valid,
    output sf_backinv_t  sf_trk_backinv,
    output logic         sf_scr_scrub_valid,
    output sf_scrub_t    sf_scr_scrub,
    output logic         sf_scr_deferred,
    output logic         sf_fen_walk_ack,
    output logic         sf_mem_rd_valid,
    output mem_req_t     sf_mem_rd,
    output logic         sf_lost_insert_d,
    output lost_line_t   sf_lost_insert_entry_d,
    output logic         sf_lost_clear_d,
    output logic         sf_lost_poison_d,
    output logic         sf_lost_pass_end_d
);

  // ==========================================================================
  // Op and per-way view
  // ==========================================================================

  logic                   is_lookup;
  logic                   is_update;
  logic                   is_probe;
  logic                   is_clear;
  logic                   is_walk;
  set_t                   op_set;
  tag_t                   op_tag;

  cl_vec_t  [SF_WAYS-1:0] way_holders;
  way_vec_t               way_valid;
  way_vec_t               way_free;
  way_vec_t               way_sc;
  way_vec_t               way_uq;
  way_vec_t               way_ow;
  way_vec_t               way_poisoned;
  way_vec_t               way_has_holders;
  sf_set_t                walk_set;
  sf_set_t                clear_set;

  assign is_lookup = decide_valid_d && decide_op_d.kind == OP_LOOKUP;
  assign is_update = decide_valid_d && decide_op_d.kind == OP_UPDATE;
  assign is_probe  = decide_valid_d && decide_op_d.kind == OP_SCRUB_PROBE;
  assign is_clear  = decide_valid_d && decide_op_d.kind == OP_SCRUB_CLEAR;
  assign is_walk   = decide_valid_d && decide_op_d.kind == OP_FENCE_WALK;
  assign op_set    = line_set(decide_op_d.line);
  assign op_tag    = line_tag(decide_op_d.line);

  for (genvar w = 0; w < SF_WAYS; w++) begin : g_way
    cghn_sf_way u_way (
        .way_entry       (decide_set_d[w]),
        .way_fenced      (fen_all_fenced),
        .way_fence_mask  (decide_op_d.fence_mask),
        .way_fence_poison(decide_op_d.update.poison),
        .way_scrub_clear (decide_op_d.scrub_clear[w]),
        .way_holders     (way_holders[w]),
        .way_valid       (way_valid[w]),
        .way_free        (way_free[w]),
        .way_sc          (way_sc[w]),
        .way_uq          (way_uq[w]),
        .way_ow          (way_ow[w]),
        .way_poisoned    (way_poisoned[w]),
        .way_walk_entry  (walk_set[w]),
        .way_clear_entry (clear_set[w])
    );

    assign way_has_holders[w] = way_holders[w] != '0;
  end

  // ==========================================================================
  // Hit and selected entry
  // ==========================================================================

  way_vec_t  hit_ways;
  logic      hit;
  way_t      hit_way;
  way_vec_t  op_way_onehot;
  way_vec_t  select_ways;
  sf_entry_t select_entry;
  cl_vec_t   select_holders;
  logic      select_poisoned;
  // A line hits at most one way, so the pick's one-hot copy is not needed.
  /* verilator lint_off UNUSEDSIGNAL */
  (* unused *)way_vec_t  hit_onehot;
  /* verilator lint_on UNUSEDSIGNAL */

  assign hit_ways = decide_tag_equal_d & way_valid;

  cghn_first_one #(
      .N(SF_WAYS)
  ) u_hit_index (
      .first_vector(hit_ways),
      .first_found (hit),
      .first_onehot(hit_onehot),
      .first_index (hit_way)
  );

  // The entry is selected by one-hot vectors, which keeps an index encode
  // and decode off the read-modify-write loop.
  assign op_way_onehot = way_vec_t'(1) << decide_op_d.way;
  assign select_ways   = (decide_op_d.kind == OP_UPDATE) ? op_way_onehot : hit_ways;

  always_comb begin
    select_entry    = '0;
    select_holders  = '0;
    select_poisoned = 1'b0;
    for (int w = 0; w < SF_WAYS; w++) begin
      if (select_ways[w]) begin
        select_entry    = select_entry | decide_set_d[w];
        select_holders  = select_holders | way_holders[w];
        select_poisoned = select_poisoned | way_poisoned[w];
      end
    end
  end

  // ==========================================================================
  // Protocol table
  // ==========================================================================

  logic       table_poison;
  logic       table_illegal;
  logic       table_allocate;
  logic       table_write;
  sf_entry_t  table_new_entry;
  snp_op_e    table_snp_op;
  cl_vec_t    table_snp_targets;
  logic       table_mem_read;
  logic       table_mem_read_on_miss;
  resp_kind_e table_resp;
  grant_e     table_grant;
  grant_e     table_grant_if_dirty;
  logic       table_data_expected;
  cl_t        table_data_source;
  logic       table_wb_write;
  logic       table_owner_present;
  cl_t        table_owner;
  cl_vec_t    table_holders;
  sf_state_e  table_old_state;

  cghn_sf_table u_table (
      .table_req_op          (decide_op_d.req_op),
      .table_requester       (decide_op_d.cluster),
      .table_tag             (op_tag),
      .table_hit             (hit),
      .table_entry           (select_entry),
      .table_fenced          (fen_all_fenced),
      .table_lost            (lost_sf_hit_d),
      .table_poison          (table_poison),
      .table_illegal         (table_illegal),
      .table_allocate        (table_allocate),
      .table_write           (table_write),
      .table_new_entry       (table_new_entry),
      .table_snp_op          (table_snp_op),
      .table_snp_targets     (table_snp_targets),
      .table_mem_read        (table_mem_read),
      .table_mem_read_on_miss(table_mem_read_on_miss),
      .table_resp            (table_resp),
      .table_grant           (table_grant),
      .table_grant_if_dirty  (table_grant_if_dirty),
      .table_data_expected   (table_data_expected),
      .table_data_source     (table_data_source),
      .table_wb_write        (table_wb_write),
      .table_owner_present   (table_owner_present),
      .table_owner           (table_owner),
      .table_holders         (table_holders),
      .table_old_state       (table_old_state)
  );

  // ==========================================================================
  // Victim and back-invalidation
  // ==========================================================================

  logic      victim_found;
  way_vec_t  victim_onehot;
  way_t      victim_way;
  logic      victim_set_full;
  logic      victim_owned;
  logic      victim_shared;
  cl_vec_t   victim_holders;
  sf_entry_t victim_entry;
  logic      victim_taken;
  logic      internal_ok;

  cghn_sf_victim u_victim (
      .clk            (clk),
      .rst_n          (rst_n),
      .victim_free    (way_free),
      .victim_sc      (way_sc),
      .victim_uq      (way_uq),
      .victim_ow      (way_ow),
      .victim_poisoned(way_poisoned),
      .victim_touched (decide_touched_d),
      .victim_pinned  (decide_pinned_d),
      .victim_advance (victim_taken),
      .victim_found   (victim_found),
      .victim_onehot  (victim_onehot),
      .victim_way     (victim_way),
      .victim_set_full(victim_set_full)
  );

  always_comb begin
    victim_holders = '0;
    victim_entry   = '0;
    for (int w = 0; w < SF_WAYS; w++) begin
      if (victim_onehot[w]) begin
        victim_holders = victim_holders | way_holders[w];
        victim_entry   = victim_entry | decide_set_d[w];
      end
    end
  end

  assign victim_owned  = (victim_onehot & (way_uq | way_ow)) != '0;
  assign victim_shared = (victim_onehot & way_sc) != '0;
  assign internal_ok   = decide_int_offer_d && (victim_holders & ~trk_sf_int_quota_ok) == '0;

  // ==========================================================================
  // Move into the lost-line table
  // ==========================================================================

  // A poisoned way that no transaction pins can give its line to the lost-line
  // table. Holders left on it are back-invalidated as for an SC victim.
  way_vec_t movable_ways;
  way_vec_t move_onehot;
  logic     move_found;
  way_t     move_way;
  cl_vec_t  move_holders;
  tag_t     move_tag;
  cl_t      move_owner;
  logic     move_backinv;
  logic     move_internal_ok;
  logic     lookup_move;
  logic     probe_move;
  logic     move_taken;
  logic     move_select;
  way_vec_t alloc_onehot;
  way_t     alloc_way;
  cl_vec_t  alloc_holders;
  tag_t     alloc_tag;
  cl_t      alloc_owner;
  assign movable_ways = way_poisoned & ~decide_pinned_d;

  cghn_first_one #(
      .N(SF_WAYS)
  ) u_move (
      .first_vector(movable_ways),
      .first_found (move_found),
      .first_onehot(move_onehot),
      .first_index (move_way)
  );

  always_comb begin
    move_holders = '0;
    move_tag     = '0;
    move_owner   = '0;
    for (int w = 0; w < SF_WAYS; w++) begin
      if (move_onehot[w]) begin
        move_holders = move_holders | way_holders[w];
        move_tag     = move_tag | decide_set_d[w].tag;
        move_owner   = move_owner | decide_set_d[w].owner;
      end
    end
  end

  assign move_backinv     = move_holders != '0;
  assign move_internal_ok = decide_int_offer_d && (move_holders & ~trk_sf_int_quota_ok) == '0;

  // ==========================================================================
  // Lookup result
  // ==========================================================================

  dec_result_e lookup_result;
  err_e        lookup_err;
  logic        lookup_go;
  logic        lookup_install;
  logic        lookup_backinv;
  logic        lookup_has_way;
  way_t        lookup_way;
  way_vec_t    lookup_ways;
  logic        lookup_full;
  logic        park_internal;
  cl_vec_t     park_quota;
  cl_vec_t     victim_park_quota;
  logic        requester_fenced;

  // A set with no victim and no movable way is full only when nothing in it
  // is pinned, because a pinned way frees up at its retirement.
  assign lookup_full = victim_set_full && (decide_pinned_d & way_poisoned) == '0;

  assign requester_fenced = cl_bit(fen_all_fenced, decide_op_d.cluster);

  // Holders whose share of internal entries holds back a victim
  assign victim_park_quota = (decide_int_offer_d && !internal_ok) ?
      victim_holders & ~trk_sf_int_quota_ok : '0;

  // An owned victim is not replaced: its back-invalidation empties the way
  // and the request parks until that retires. A lookup parked for want of
  // an internal entry is woken by any internal retirement, and one parked
  // only for the internal-entry share of the victim's holders by the
  // retirement of an internal entry that waited on one of them. A request
  // whose cluster is fenced before this lookup is not decided at all. It
  // ends as DEC_DONE and leaves the set, the victim order and the lost-line
  // table as they were.
  always_comb begin
    lookup_result  = DEC_GO;
    lookup_err     = ERR_NONE;
    lookup_install = 1'b0;
    lookup_backinv = 1'b0;
    lookup_move    = 1'b0;
    park_internal  = 1'b0;
    park_quota     = '0;
    if (requester_fenced) begin
      lookup_result = DEC_DONE;
    end else if (decide_claimed_d) begin
      lookup_result = DEC_RETRY;
    end else if (table_poison) begin
      lookup_result = DEC_ERROR;
      lookup_err    = ERR_POISON;
    end else if (table_illegal) begin
      lookup_result = DEC_ERROR;
      lookup_err    = ERR_ILLEGAL;
    end else if (table_allocate) begin
      if (!victim_found && move_found && !lost_sf_full_d) begin
        if (move_backinv && !move_internal_ok) begin
          lookup_result = DEC_PARK;
          park_internal = !decide_int_offer_d;
          park_quota    = decide_int_offer_d ? move_holders & ~trk_sf_int_quota_ok : '0;
        end else begin
          lookup_install = 1'b1;
          lookup_backinv = move_backinv;
          lookup_move    = 1'b1;
        end
      end else if (!victim_found) begin
        lookup_result = lookup_full ? DEC_ERROR : DEC_PARK;
        lookup_err    = lookup_full ? ERR_SET_FULL : ERR_NONE;
      end else if (victim_owned) begin
        lookup_result  = DEC_PARK;
        lookup_backinv = internal_ok;
        park_internal  = !decide_int_offer_d;
        park_quota     = victim_park_quota;
      end else if (victim_shared) begin
        lookup_result  = internal_ok ? DEC_GO : DEC_PARK;
        lookup_install = internal_ok;
        lookup_backinv = internal_ok;
        park_internal  = !decide_int_offer_d;
        park_quota     = victim_park_quota;
      end else begin
        lookup_install = 1'b1;
      end
    end
  end

  assign lookup_go      = is_lookup && lookup_result == DEC_GO;
  assign lookup_has_way = lookup_go && (hit || lookup_install);
  assign lookup_way     = table_allocate ? alloc_way : hit_way;
  assign lookup_ways    = table_allocate ? alloc_onehot : hit_ways;
  assign victim_taken   = is_lookup && !lookup_move && (lookup_install || lookup_backinv);

  // Victim or moved way, for the install, claim and back-invalidation
  assign move_select    = is_probe || lookup_move;
  assign alloc_onehot   = move_select ? move_onehot : victim_onehot;
  assign alloc_way      = move_select ? move_way : victim_way;
  assign alloc_holders  = move_select ? move_holders : victim_holders;
  assign alloc_tag      = move_select ? move_tag : victim_entry.tag;
  assign alloc_owner    = move_select ? move_owner : victim_entry.owner;

  // ==========================================================================
  // Scrub probe
  // ==========================================================================

  way_vec_t query_ways;
  cl_vec_t  query_holders;
  logic     scrub_ok;

  assign query_ways = way_valid & ~decide_pinned_d & ~way_poisoned & way_has_holders;

  always_comb begin
    query_holders = '0;
    for (int w = 0; w < SF_WAYS; w++) begin
      if (query_ways[w]) begin
        query_holders = query_holders | way_holders[w];
      end
    end
  end

  // A probe that moves a way with holders gives its internal entry to that
  // back-invalidation and is deferred, so the set is probed again.
  assign probe_move = is_probe && !decide_claimed_d && move_found && lost_sf_probe_room_d &&
      (!move_backinv || move_internal_ok);

  assign scrub_ok = decide_int_offer_d && !decide_claimed_d && !(probe_move && move_backinv) &&
      (query_holders & ~trk_sf_int_quota_ok) == '0;

  // ==========================================================================
  // Update op
  // ==========================================================================

  sf_entry_t update_new_entry;

  cghn_sf_update u_update (
      .update_entry    (select_entry),
      .update_holders  (select_holders),
      .update_poisoned (select_poisoned),
      .update_change   (decide_op_d.update),
      .update_fenced   (fen_all_fenced),
      .update_new_entry(update_new_entry)
  );

  // ==========================================================================
  // New set and touched bits
  // ==========================================================================

  always_comb begin
    decide_new_set_d     = decide_set_d;
    decide_new_touched_d = decide_touched_d;
    case (decide_op_d.kind)
      OP_LOOKUP: begin
        for (int w = 0; w < SF_WAYS; w++) begin
          if (lookup_go && table_write && lookup_ways[w] && (hit || lookup_install)) begin
            decide_new_set_d[w] = table_new_entry;
          end
        end
        if (lookup_has_way) begin
          decide_new_touched_d = decide_touched_d | lookup_ways;
        end
      end
      OP_UPDATE: begin
        for (int w = 0; w < SF_WAYS; w++) begin
          if (op_way_onehot[w]) begin
            decide_new_set_d[w] = update_new_entry;
          end
        end
        decide_new_touched_d = decide_touched_d | op_way_onehot;
      end
      OP_SCRUB_PROBE: begin
        if (scrub_ok) begin
          decide_new_touched_d = '0;
        end
        for (int w = 0; w < SF_WAYS; w++) begin
          if (probe_move && move_onehot[w]) begin
            decide_new_set_d[w].state    = SF_INV;
            decide_new_set_d[w].presence = '0;
            decide_new_set_d[w].owner    = '0;
          end
        end
      end
      OP_SCRUB_CLEAR: begin
        decide_new_set_d = clear_set;
      end
      OP_FENCE_WALK: begin
        decide_new_set_d = walk_set;
      end
      default: ;
    endcase
  end

  // Ways and lines that younger ops in the pipe must respect
  assign decide_held_ways_d = (lookup_has_way || (is_lookup && lookup_backinv)) ? lookup_ways : '0;
  assign decide_install_ways_d = (lookup_go && lookup_install) ? alloc_onehot : '0;
  assign decide_victim_claim_d = (is_lookup && lookup_backinv) || move_taken;
  assign decide_victim_tag_d = alloc_tag;
  assign decide_set_claim_d = is_probe && scrub_ok;

  // ==========================================================================
  // Decision
  // ==========================================================================

  always_comb begin
    sf_trk_dec             = '0;
    sf_trk_dec.trk_idx     = decide_op_d.trk_idx;
    sf_trk_dec.kind        = decide_op_d.kind;
    sf_trk_dec.set         = op_set;
    sf_trk_dec.tag         = op_tag;
    sf_trk_dec.wr_pending  = decide_wr_pending_d;
    sf_trk_dec.resp        = RESP_NONE;
    sf_trk_dec.snp_op      = table_snp_op;
    sf_trk_dec.data_source = table_data_source;
    if (decide_op_d.kind == OP_LOOKUP) begin
      sf_trk_dec.result        = lookup_result;
      sf_trk_dec.err           = lookup_err;
      sf_trk_dec.way_valid     = lookup_has_way;
      sf_trk_dec.way           = lookup_way;
      sf_trk_dec.owner_present = table_owner_present;
      sf_trk_dec.owner         = table_owner;
      sf_trk_dec.holders       = table_holders;
      sf_trk_dec.old_state     = table_old_state;
      sf_trk_dec.park_internal = park_internal;
      sf_trk_dec.park_quota    = park_quota;
      if (lookup_result == DEC_GO) begin
        sf_trk_dec.snp_targets      = table_snp_targets;
        sf_trk_dec.mem_read         = table_mem_read;
        sf_trk_dec.mem_read_on_miss = table_mem_read_on_miss;
        sf_trk_dec.resp             = table_resp;
        sf_trk_dec.grant            = table_grant;
        sf_trk_dec.grant_if_dirty   = table_grant_if_dirty;
        sf_trk_dec.data_expected    = table_data_expected;
        sf_trk_dec.wb_write         = table_wb_write;
      end
    end else begin
      sf_trk_dec.result = DEC_DONE;
      sf_trk_dec.way = decide_op_d.way;
      sf_trk_dec.owner_present = (select_entry.state == SF_UQ || select_entry.state == SF_OW) &&
          !select_poisoned;
      sf_trk_dec.owner = select_entry.owner;
      sf_trk_dec.holders = select_holders;
      sf_trk_dec.old_state = select_entry.state;
    end
  end

  assign sf_trk_dec_valid = is_lookup || is_update || is_clear;

  // ==========================================================================
  // Spawned transactions and memory read
  // ==========================================================================

  assign sf_trk_backinv_valid = (is_lookup && lookup_backinv) || (probe_move && move_backinv);

  // The holders of a moved line get the SC victim treatment.
  always_comb begin
    sf_trk_backinv         = '0;
    sf_trk_backinv.trk_idx = trk_sf_int_idx;
    sf_trk_backinv.line    = {alloc_tag, op_set};
    sf_trk_backinv.set     = op_set;
    sf_trk_backinv.way     = alloc_way;
    sf_trk_backinv.holders = alloc_holders;
    sf_trk_backinv.state   = move_taken ? SF_SC : victim_entry.state;
    sf_trk_backinv.owner   = alloc_owner;
  end

  assign sf_scr_scrub_valid = is_probe && scrub_ok;
  assign sf_scr_deferred    = is_probe && !scrub_ok;

  always_comb begin
    sf_scr_scrub         = '0;
    sf_scr_scrub.trk_idx = trk_sf_int_idx;
    sf_scr_scrub.set     = op_set;
    sf_scr_scrub.query   = query_ways;
    for (int w = 0; w < SF_WAYS; w++) begin
      sf_scr_scrub.tags[w]    = decide_set_d[w].tag;
      sf_scr_scrub.holders[w] = query_ways[w] ? way_holders[w] : '0;
    end
  end

  assign sf_fen_walk_ack = is_walk;

  assign sf_mem_rd_valid = lookup_go && table_mem_read;

  // ==========================================================================
  // Lost-line table
  // ==========================================================================

  assign move_taken = (lookup_go && lookup_move) || probe_move;
  assign sf_lost_insert_d = move_taken;
  assign sf_lost_insert_entry_d = '{line: {move_tag, op_set}, owner: move_owner};
  assign sf_lost_clear_d = lookup_go && lost_sf_hit_d && decide_op_d.req_op == REQ_MAKE_INVALID;

  // Poison that stays in the filter keeps the filter flag of the table set.
  assign sf_lost_poison_d = (is_update && decide_op_d.update.poison) ||
      (is_probe && (way_poisoned & ~(probe_move ? move_onehot : '0)) != '0);
  assign sf_lost_pass_end_d = is_probe && scrub_ok && op_set == set_t'(SF_SETS - 1);

  always_comb begin
    sf_mem_rd         = '0;
    sf_mem_rd.trk_idx = decide_op_d.trk_idx;
    sf_mem_rd.line    = decide_op_d.line;
  end

endmodule
