// ============================================================================
// cghn_sf_chk.sv : assertions for the snoop filter
// ============================================================================

// The checker reads only some fields of each message and entry.
/* verilator lint_off UNUSEDSIGNAL */
module cghn_sf_chk
  import cghn_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
    input logic                     sf_all_init_done,
    input logic         [BANKS-1:0] sf_trk_bank_ready,
    input logic                     trk_sf_op_valid,
    input sf_op_t                   trk_sf_op,
    input logic                     trk_sf_int_valid,
    input trk_t                     trk_sf_int_idx,
    input cl_vec_t                  fen_all_fenced,
    input logic                     sf_trk_dec_valid,
    input sf_decision_t             sf_trk_dec,
    input logic                     sf_trk_backinv_valid,
    input sf_backinv_t              sf_trk_backinv,
    input logic                     sf_scr_scrub_valid,
    input logic                     sf_scr_deferred,
    input logic                     sf_fen_walk_ack,
    input logic                     sf_mem_rd_valid,
    input logic                     sf_reg_backinv_event,
    input logic         [BANKS-1:0] bank_write_w,
    input logic                     valid_d,
    input sf_op_t                   op_d,
    input sf_set_t                  set_in_d,
    input way_vec_t                 touched_in_d,
    input way_vec_t                 tag_equal_in_d,
    input way_vec_t                 pinned_in_d,
    input logic                     dec_valid_d,
    input sf_decision_t             dec_d,
    input logic                     backinv_valid_d,
    input sf_backinv_t              backinv_d,
    input logic                     scrub_valid_d,
    input logic                     deferred_d,
    input logic                     walk_ack_d,
    input sf_set_t                  new_set_d,
    input way_vec_t                 new_touched_d,
    input logic                     lost_insert_d,
    input lost_line_t               lost_insert_entry_d
);

  // The disable iff samples the asynchronous reset, not a flop input.
  /* verilator lint_off SYNCASYNCNET */

  logic     [BANKS-1:0] read_bank_i;
  way_vec_t             valid_ways_d;
  way_vec_t             hit_ways_d;
  way_vec_t             poisoned_before_d;
  way_vec_t             poisoned_after_d;
  logic                 lookup_d;
  logic                 probe_d;
  logic                 spawn_d;
  logic                 spawn_w;
  logic                 unpoison_allowed_d;
  logic                 lookup_changes_nothing_d;
  way_vec_t             moved_ways_d;

  function automatic logic entry_poisoned(sf_entry_t entry, cl_vec_t fenced);
    cl_vec_t holders;
    holders = entry.presence & ~fenced;
    return (entry.state == SF_UQ || entry.state == SF_OW) && !holders[entry.owner];
  endfunction

  assign read_bank_i = trk_sf_op_valid ? BANKS'(1) << set_bank(line_set(trk_sf_op.line)) : '0;
  assign lookup_d    = valid_d && op_d.kind == OP_LOOKUP;
  assign probe_d     = valid_d && op_d.kind == OP_SCRUB_PROBE;
  assign spawn_d     = backinv_valid_d || scrub_valid_d;
  assign spawn_w     = sf_trk_backinv_valid || sf_scr_scrub_valid;

  for (genvar w = 0; w < SF_WAYS; w++) begin : g_way
    assign valid_ways_d[w] = set_in_d[w].state != SF_INV;
    assign poisoned_before_d[w] = entry_poisoned(set_in_d[w], fen_all_fenced);
    assign poisoned_after_d[w] = entry_poisoned(new_set_d[w], fen_all_fenced);
    assign moved_ways_d[w]      = lost_insert_d &&
        lost_insert_entry_d.line == {set_in_d[w].tag, line_set(
        op_d.line
    )};
  end

  assign hit_ways_d = tag_equal_in_d & valid_ways_d;
  assign unpoison_allowed_d = (lookup_d && op_d.req_op == REQ_MAKE_INVALID) ||
      (valid_d && op_d.kind == OP_UPDATE && (op_d.update.set_state || op_d.update.set_owner ||
                                                    op_d.update.add));
  assign lookup_changes_nothing_d = new_set_d == set_in_d && new_touched_d == touched_in_d;

  // ==========================================================================
  // Control known
  // ==========================================================================

  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {sf_all_init_done, sf_trk_bank_ready, trk_sf_op_valid}
  ))
  else $error("cghn_sf: unknown ready or op valid");

  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        sf_trk_dec_valid,
        sf_trk_backinv_valid,
        sf_scr_scrub_valid,
        sf_scr_deferred,
        sf_fen_walk_ack,
        sf_mem_rd_valid,
        sf_reg_backinv_event
      }
  ))
  else $error("cghn_sf: unknown output valid");

  // ==========================================================================
  // Bank slots
  // ==========================================================================

  // Issue only into a ready bank, never during the init walk
  assert property (@(posedge clk) disable iff (!rst_n)
      trk_sf_op_valid |-> (read_bank_i & ~sf_trk_bank_ready) == '0)
  else $error("cghn_sf: op issued into a bank that is not ready");

  assert property (@(posedge clk) disable iff (!rst_n) sf_all_init_done |=> sf_all_init_done)
  else $error("cghn_sf: init done fell");

  // A bank's read and write slots never meet
  assert property (@(posedge clk) disable iff (!rst_n) (read_bank_i & bank_write_w) == '0)
  else $error("cghn_sf: read and write slot in one bank");

  // ==========================================================================
  // Decision register
  // ==========================================================================

  // Every result of the decide stage leaves exactly one cycle later.
  assert property (@(posedge clk) disable iff (!rst_n)
      dec_valid_d |=> sf_trk_dec_valid && sf_trk_dec === $past(
      dec_d
  ))
  else $error("cghn_sf: decision not registered");

  assert property (@(posedge clk) disable iff (!rst_n) sf_trk_dec_valid |-> $past(dec_valid_d))
  else $error("cghn_sf: decision without a decide stage");

  assert property (@(posedge clk) disable iff (!rst_n)
      backinv_valid_d |=> sf_trk_backinv_valid && sf_trk_backinv === $past(
      backinv_d
  ))
  else $error("cghn_sf: back-invalidation not registered");

  assert property (@(posedge clk) disable iff (!rst_n) spawn_w |-> $past(
      spawn_d
  ) && sf_reg_backinv_event == sf_trk_backinv_valid)
  else $error("cghn_sf: spawn or event without a decide stage");

  assert property (@(posedge clk) disable iff (!rst_n)
      {sf_scr_scrub_valid, sf_scr_deferred, sf_fen_walk_ack} ==
      $past(
      {scrub_valid_d, deferred_d, walk_ack_d}
  ))
  else $error("cghn_sf: probe answer or walk acknowledge not registered");

  // One answer per op
  assert property (@(posedge clk) disable iff (!rst_n) lookup_d |-> dec_valid_d)
  else $error("cghn_sf: lookup without a decision");

  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {sf_trk_dec_valid, sf_scr_scrub_valid, sf_scr_deferred, sf_fen_walk_ack}
  ))
  else $error("cghn_sf: two answers in one cycle");

  assert property (@(posedge clk) disable iff (!rst_n) probe_d |-> scrub_valid_d || deferred_d)
  else $error("cghn_sf: scrub probe without an answer");

  // ==========================================================================
  // Decide stage
  // ==========================================================================

  // Update ops carry the tag of their recorded way
  assert property (@(posedge clk) disable iff (!rst_n)
      valid_d && op_d.kind == OP_UPDATE |-> set_in_d[op_d.way].tag == line_tag(
      op_d.line
  ))
  else $error("cghn_sf: update op tag differs from its way");

  // Tag compare
  assert property (@(posedge clk) disable iff (!rst_n) lookup_d |-> $onehot0(hit_ways_d))
  else $error("cghn_sf: line hits two ways");

  // Spawns only into an offered internal entry, never on a pinned way
  assert property (@(posedge clk) disable iff (!rst_n)
      backinv_valid_d |-> trk_sf_int_valid && backinv_d.trk_idx == trk_sf_int_idx &&
      !pinned_in_d[backinv_d.way])
  else $error("cghn_sf: back-invalidation without an entry or on a pinned way");

  // A poisoned victim only when its line moves into the lost-line table
  assert property (@(posedge clk) disable iff (!rst_n)
      backinv_valid_d |-> !poisoned_before_d[backinv_d.way] || moved_ways_d[backinv_d.way])
  else $error("cghn_sf: poisoned victim");

  assert property (@(posedge clk) disable iff (!rst_n) scrub_valid_d |-> trk_sf_int_valid)
  else $error("cghn_sf: scrub without an internal entry");

  // The entry offered in the decide cycle of a spawn is still offered in the
  // next one, so a second spawn there would take it twice.
  assert property (@(posedge clk) disable iff (!rst_n) spawn_w |-> !spawn_d)
  else $error("cghn_sf: spawn while a spawn is in the decision register");

  // Memory read only with a go decision that asks for it, which follows it
  assert property (@(posedge clk) disable iff (!rst_n)
      sf_mem_rd_valid |-> dec_valid_d && dec_d.result == DEC_GO && dec_d.mem_read)
  else $error("cghn_sf: memory read without a go decision");

  assert property (@(posedge clk) disable iff (!rst_n)
      dec_valid_d && dec_d.mem_read |-> sf_mem_rd_valid)
  else $error("cghn_sf: decision reports a memory read that was not sent");

  // A lookup of a fenced cluster's request decides nothing and sends nothing
  assert property (@(posedge clk) disable iff (!rst_n)
      lookup_d && fen_all_fenced[op_d.cluster] |-> dec_d.result == DEC_DONE && !spawn_d &&
      !sf_mem_rd_valid && !lost_insert_d)
  else $error("cghn_sf: lookup of a fenced requester went ahead");

  // A refused lookup changes nothing
  assert property (@(posedge clk) disable iff (!rst_n)
      lookup_d && dec_d.result != DEC_GO |-> lookup_changes_nothing_d)
  else $error("cghn_sf: refused lookup changed the set");

  // Touched bits are cleared only by a probe that is sent, and then all of them
  assert property (@(posedge clk) disable iff (!rst_n)
      valid_d && !(probe_d && scrub_valid_d) |-> (touched_in_d & ~new_touched_d) == '0)
  else $error("cghn_sf: touched bit cleared outside a probe");

  assert property (@(posedge clk) disable iff (!rst_n)
      probe_d |-> (scrub_valid_d ? new_touched_d == '0 : new_touched_d == touched_in_d))
  else $error("cghn_sf: probe left touched bits");

  // Poison is cleared only by MakeInvalid, by an update op that sets the
  // state or owner or adds a holder, or by a move into the lost-line table
  assert property (@(posedge clk) disable iff (!rst_n)
      valid_d && (poisoned_before_d & ~poisoned_after_d & ~moved_ways_d) != '0 |->
      unpoison_allowed_d)
  else $error("cghn_sf: poison erased");

  // A move takes the line of a poisoned way of the op's own set
  assert property (@(posedge clk) disable iff (!rst_n)
      lost_insert_d |-> valid_d && (moved_ways_d & poisoned_before_d) != '0)
  else $error("cghn_sf: lost-line table given a line that was not poisoned here");

endmodule
/* verilator lint_on UNUSEDSIGNAL */
