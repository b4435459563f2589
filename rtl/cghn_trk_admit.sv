// ============================================================================
// cghn_trk_admit.sv : op arbiter, hazard CAM and replay queue
// ============================================================================

module cghn_trk_admit
  import cghn_pkg::*;
  import cghn_trk_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    // Entry view
    input  trk_phase_e                entry_phase        [ TRK_DEPTH],
    input  trk_kind_e                 entry_kind         [ TRK_DEPTH],
    input  line_t                     entry_line         [ TRK_DEPTH],
    input  cl_t                       entry_cluster      [ TRK_DEPTH],
    input  req_op_e                   entry_op           [ TRK_DEPTH],
    input  trk_vec_t                  entry_tail,
    input  trk_vec_t                  entry_way_valid,
    input  way_t                      entry_way          [ TRK_DEPTH],
    input  trk_vec_t                  entry_wake,
    // Sources
    input  cl_vec_t                   ing_trk_req_valid,
    input  ing_req_t                  ing_trk_req        [N_CLUSTERS],
    output cl_vec_t                   trk_ing_req_ready,
    input  cl_vec_t                   fen_all_active,
    input  logic                      upd_valid,
    input  trk_update_t               upd_data,
    output logic                      upd_ready,
    input  logic                      scr_trk_clear_valid,
    input  scrub_update_t             scr_trk_clear,
    output logic                      trk_scr_clear_ready,
    input  logic                      fen_trk_walk_valid,
    input  fence_walk_t               fen_trk_walk,
    output logic                      trk_fen_walk_ready,
    input  logic                      scr_trk_probe_valid,
    input  set_t                      scr_trk_probe_set,
    output logic                      trk_scr_probe_ready,
    // Snoop filter op
    input  logic          [BANKS-1:0] sf_trk_bank_ready,
    output logic                      trk_sf_op_valid,
    output sf_op_t                    trk_sf_op,
    // Internal entry offer
    output logic                      int_free_valid,
    output trk_t                      int_free_idx,
    // Admission events
    output logic                      admit_new_valid,
    output trk_t                      admit_new_idx,
    output cl_t                       admit_cluster,
    output ing_req_t                  admit_req,
    output logic                      admit_replay_valid,
    output trk_t                      admit_replay_idx,
    output trk_mode_e                 admit_mode,
    output logic                      admit_link_valid,
    output trk_vec_t                  admit_link_hit,
    output trk_vec_t                  queue_push,
    output cl_vec_t                   stage_busy
);

  localparam int REPLAY_DEPTH = 2;
  localparam int REPLAY_W = $bits(trk_replay_t);

  // ==========================================================================
  // Free entries
  // ==========================================================================

  localparam int REQ_W = $clog2(REQ_DEPTH);

  logic [REQ_DEPTH-1:0] req_free;
  logic [REQ_DEPTH-1:0] req_free_kept;
  logic                 req_free_all_valid;
  logic [    REQ_W-1:0] req_free_all_idx;
  logic                 req_free_kept_valid;
  logic [    REQ_W-1:0] req_free_kept_idx;
  logic                 req_free_next_valid;
  logic [    REQ_W-1:0] req_free_next_idx;
  logic                 req_free_valid;
  trk_t                 req_free_idx;

  // The picks are used by index only.
  /* verilator lint_off UNUSEDSIGNAL */
  (* unused *)
  logic [REQ_DEPTH-1:0] req_free_all_onehot;
  (* unused *)
  logic [REQ_DEPTH-1:0] req_free_kept_onehot;
  /* verilator lint_on UNUSEDSIGNAL */

  // The request entry for the next admission is chosen a cycle ahead, so
  // that admission starts from a register. The entry taken in this cycle is
  // left out, and an entry freed in this cycle is offered from the next.
  always_comb begin
    for (int i = 0; i < REQ_DEPTH; i++) begin
      req_free[i] = entry_phase[i] == PH_FREE;
    end
  end

  always_comb begin
    int_free_valid = 1'b0;
    int_free_idx   = '0;
    for (int i = TRK_DEPTH - 1; i >= REQ_DEPTH; i--) begin
      if (entry_phase[i] == PH_FREE) begin
        int_free_valid = 1'b1;
        int_free_idx   = trk_t'(i);
      end
    end
  end

  // ==========================================================================
  // Replay queue
  // ==========================================================================

  trk_vec_t                                 wake_grant;
  trk_t                                     wake_index;
  logic                                     replay_push_ready;
  logic                                     replay_push;
  trk_replay_t                              replay_in;
  logic                                     replay_valid;
  logic                                     replay_pop;
  trk_replay_t                              replay_head;

  // The wake picker waits on push_ready, so the occupancy is not needed.
  /* verilator lint_off UNUSEDSIGNAL */
  (* unused *)logic        [$clog2(REPLAY_DEPTH+1)-1:0] replay_count;
  (* unused *)logic                                     wake_data;
  /* verilator lint_on UNUSEDSIGNAL */

  cghn_trk_pick #(
      .N(TRK_DEPTH)
  ) u_wake_pick (
      .clk           (clk),
      .rst_n         (rst_n),
      .pick_req      (entry_wake),
      .pick_data     ('0),
      .pick_advance  (replay_push),
      .pick_gnt      (wake_grant),
      .pick_gnt_index(wake_index),
      .pick_gnt_data (wake_data)
  );

  assign replay_push = (entry_wake != '0) && replay_push_ready;
  assign queue_push = replay_push_ready ? wake_grant : '0;
  assign replay_in = '{
          trk_idx: wake_index,
          cluster: entry_cluster[wake_index],
          op: entry_op[wake_index],
          line: entry_line[wake_index]
      };

  cghn_fifo #(
      .DEPTH(REPLAY_DEPTH),
      .WIDTH(REPLAY_W)
  ) u_replay_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(replay_push),
      .push_ready(replay_push_ready),
      .push_data (replay_in),
      .pop_valid (replay_valid),
      .pop_ready (replay_pop),
      .pop_data  (replay_head),
      .count     (replay_count)
  );

  // ==========================================================================
  // Candidates
  // ==========================================================================

  logic new_ok;
  logic sel_update;
  logic sel_clear;
  logic sel_replay;
  logic sel_new;
  logic sel_walk;
  logic sel_probe;
  logic walk_ok;
  logic probe_ok;
  logic background_first;

  localparam int BACKGROUND_LIMIT = 8;
  localparam int BACKGROUND_W = $clog2(BACKGROUND_LIMIT + 1);

  logic [BACKGROUND_W-1:0] background_wait_q;

  // ==========================================================================
  // Admission register
  // ==========================================================================

  localparam int REQ_W_BITS = $bits(ing_req_t);

  logic     [REQ_W_BITS-1:0] head_bits;
  ing_req_t                  head_req;
  cl_vec_t                   cluster_grant;
  cl_t                       cluster_index;
  logic                      head_any;
  logic                      stage_valid_q;
  cl_vec_t                   stage_grant_q;
  cl_t                       stage_cluster_q;
  ing_req_t                  stage_req_q;
  logic                      stage_active;
  logic                      stage_load;

  // The cluster is chosen a cycle ahead of admission, among valid heads
  // alone, and its request waits in the register while its bank is busy.
  // Admission then starts from registers, and the head data, the cluster
  // choice and the bank lookup stay off the path into the hazard CAM.
  cghn_rr_arb #(
      .N(N_CLUSTERS)
  ) u_cluster_arb (
      .clk          (clk),
      .rst_n        (rst_n),
      .arb_req      (ing_trk_req_valid),
      .arb_advance  (stage_load && head_any),
      .arb_gnt      (cluster_grant),
      .arb_gnt_index(cluster_index)
  );

  assign head_any = ing_trk_req_valid != '0;

  // The granted head is selected by the one-hot grant, which is ready before
  // its index.
  always_comb begin
    head_bits = '0;
    for (int c = 0; c < N_CLUSTERS; c++) begin
      head_bits = head_bits | ({REQ_W_BITS{cluster_grant[c]}} & REQ_W_BITS'(ing_trk_req[c]));
    end
  end

  assign head_req = ing_req_t'(head_bits);

  // A request whose cluster has lost coh_ack is dropped, like the requests
  // in that cluster's FIFO.
  assign stage_active = (stage_grant_q & fen_all_active) != '0;
  assign stage_load = !stage_valid_q || !stage_active || sel_new;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid_q <= 1'b0;
    end else if (stage_load) begin
      stage_valid_q <= head_any;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_grant_q   <= '0;
      stage_cluster_q <= '0;
      stage_req_q     <= '0;
    end else if (stage_load && head_any) begin
      stage_grant_q   <= cluster_grant;
      stage_cluster_q <= cluster_index;
      stage_req_q     <= head_req;
    end
  end

  assign stage_busy = stage_valid_q ? (stage_grant_q & fen_all_active) : '0;

  // ==========================================================================
  // Op arbiter
  // ==========================================================================

  assign sel_update = upd_valid && sf_trk_bank_ready[set_bank(line_set(upd_data.line))];
  assign sel_clear = !sel_update && scr_trk_clear_valid && sf_trk_bank_ready[set_bank(
      scr_trk_clear.set
  )];
  assign sel_replay = !sel_update && !sel_clear && replay_valid && sf_trk_bank_ready[set_bank(
      line_set(replay_head.line)
  )];
  // Background ops yield to new requests, but one that has waited
  // BACKGROUND_LIMIT cycles goes first, because steady request traffic would
  // otherwise hold the fence walk and the scrubber off for good.
  assign walk_ok = fen_trk_walk_valid && sf_trk_bank_ready[set_bank(fen_trk_walk.set)];
  assign probe_ok = scr_trk_probe_valid && int_free_valid && sf_trk_bank_ready[set_bank(
      scr_trk_probe_set
  )];
  assign background_first = (background_wait_q == BACKGROUND_W'(BACKGROUND_LIMIT))
      && (walk_ok || probe_ok);

  assign new_ok = stage_valid_q && stage_active && req_free_valid && sf_trk_bank_ready[set_bank(
      line_set(stage_req_q.line)
  )];
  // A new request waits while the replay queue holds an entry, even one
  // whose bank is busy, so that the hazard CAM takes its line from
  // registers and never through the bank check.
  assign sel_new = !sel_update && !sel_clear && !replay_valid && !background_first && new_ok;
  assign sel_walk = !sel_update && !sel_clear && !sel_replay && !sel_new && walk_ok;
  assign sel_probe = !sel_update && !sel_clear && !sel_replay && !sel_new && !sel_walk && probe_ok;

  // Both picks start from registers, and the admission only selects one.
  assign req_free_kept = req_free & ~({{(REQ_DEPTH - 1) {1'b0}}, 1'b1} << req_free_idx);

  cghn_first_one #(
      .N(REQ_DEPTH)
  ) u_req_free_all (
      .first_vector(req_free),
      .first_found (req_free_all_valid),
      .first_onehot(req_free_all_onehot),
      .first_index (req_free_all_idx)
  );

  cghn_first_one #(
      .N(REQ_DEPTH)
  ) u_req_free_kept (
      .first_vector(req_free_kept),
      .first_found (req_free_kept_valid),
      .first_onehot(req_free_kept_onehot),
      .first_index (req_free_kept_idx)
  );

  assign req_free_next_valid = sel_new ? req_free_kept_valid : req_free_all_valid;
  assign req_free_next_idx   = sel_new ? req_free_kept_idx : req_free_all_idx;

  // Every request entry is free after reset, so entry 0 is offered first.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_free_valid <= 1'b1;
      req_free_idx   <= '0;
    end else begin
      req_free_valid <= req_free_next_valid;
      req_free_idx   <= trk_t'(req_free_next_idx);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      background_wait_q <= '0;
    end else if (sel_walk || sel_probe) begin
      background_wait_q <= '0;
    end else if ((walk_ok || probe_ok) && !background_first) begin
      background_wait_q <= background_wait_q + 1'b1;
    end
  end

  // ==========================================================================
  // Hazard CAM
  // ==========================================================================

  line_t    lookup_line;
  trk_vec_t new_line_equal;
  trk_vec_t new_set_equal;
  trk_vec_t replay_line_equal;
  trk_vec_t replay_set_equal;
  trk_vec_t set_equal;
  trk_vec_t probe_set_equal;
  trk_vec_t req_tail_hit;
  trk_vec_t backinv_tail_hit;
  trk_vec_t scrub_hit;
  trk_vec_t pred_hit;
  trk_vec_t lookup_self;
  way_vec_t lookup_pinned;
  way_vec_t probe_pinned;
  logic     lookup_hit;

  assign lookup_line = replay_valid ? replay_head.line : stage_req_q.line;

  // The admission register and the replay head are compared side by side,
  // each straight from its register, and the replay select picks the
  // result per entry. Selecting the line ahead of the compare put the select
  // fan-out in series with the CAM. Back-invalidations live in internal
  // entries only, so the replay compares its whole line with those alone.
  always_comb begin
    for (int i = 0; i < TRK_DEPTH; i++) begin
      logic live;
      logic line_equal;
      live = entry_phase[i] != PH_FREE;
      new_line_equal[i] = entry_line[i] == stage_req_q.line;
      new_set_equal[i] = line_set(entry_line[i]) == line_set(stage_req_q.line);
      replay_line_equal[i] = (i >= REQ_DEPTH) && (entry_line[i] == replay_head.line);
      replay_set_equal[i] = line_set(entry_line[i]) == line_set(replay_head.line);
      line_equal = replay_valid ? replay_line_equal[i] : new_line_equal[i];
      set_equal[i] = live && (replay_valid ? replay_set_equal[i] : new_set_equal[i]);
      probe_set_equal[i] = live && (line_set(entry_line[i]) == scr_trk_probe_set);
      req_tail_hit[i] = live && entry_tail[i] && (entry_kind[i] == KIND_REQ) && new_line_equal[i];
      backinv_tail_hit[i] = live && entry_tail[i] && (entry_kind[i] == KIND_BACKINV) && line_equal;
      scrub_hit[i] = set_equal[i] && (entry_kind[i] == KIND_SCRUB);
    end
  end

  // A replay is the head of its own chain, so it compares with internal
  // entries only and never with itself or its followers.
  assign pred_hit = (!replay_valid && (req_tail_hit != '0)) ? req_tail_hit : backinv_tail_hit;

  // A replay leaves its own way out of its pinned ways, because a way taken
  // over from a retired back-invalidation is empty and the replay may have
  // to allocate it. Pinned against itself, the replay would park holding the
  // way, and parked holders can take every way of a set for good.
  assign lookup_self = replay_valid ? trk_vec_t'(1) << replay_head.trk_idx : '0;

  always_comb begin
    lookup_pinned = '0;
    probe_pinned  = '0;
    for (int i = 0; i < TRK_DEPTH; i++) begin
      if (set_equal[i] && entry_way_valid[i] && !lookup_self[i]) begin
        lookup_pinned[entry_way[i]] = 1'b1;
      end
      if (probe_set_equal[i] && entry_way_valid[i]) begin
        probe_pinned[entry_way[i]] = 1'b1;
      end
    end
  end

  always_comb begin
    if (pred_hit != '0) begin
      admit_mode = MODE_CHAIN;
    end else if (scrub_hit != '0) begin
      admit_mode = MODE_PARK;
    end else begin
      admit_mode = MODE_LOOKUP;
    end
  end

  assign lookup_hit = admit_mode != MODE_LOOKUP;

  // ==========================================================================
  // Op
  // ==========================================================================

  always_comb begin
    trk_sf_op = '0;
    if (sel_update) begin
      trk_sf_op.kind    = OP_UPDATE;
      trk_sf_op.trk_idx = upd_data.trk_idx;
      trk_sf_op.line    = upd_data.line;
      trk_sf_op.way     = upd_data.way;
      trk_sf_op.update  = upd_data.update;
    end else if (sel_clear) begin
      trk_sf_op.kind        = OP_SCRUB_CLEAR;
      trk_sf_op.trk_idx     = scr_trk_clear.trk_idx;
      trk_sf_op.line        = line_t'(scr_trk_clear.set);
      trk_sf_op.scrub_clear = scr_trk_clear.clear;
    end else if (sel_replay || sel_new) begin
      trk_sf_op.kind    = OP_LOOKUP;
      trk_sf_op.trk_idx = sel_replay ? replay_head.trk_idx : req_free_idx;
      trk_sf_op.cluster = sel_replay ? replay_head.cluster : stage_cluster_q;
      trk_sf_op.req_op  = sel_replay ? replay_head.op : stage_req_q.op;
      trk_sf_op.line    = lookup_line;
      trk_sf_op.pinned  = lookup_pinned;
    end else if (sel_walk) begin
      trk_sf_op.kind          = OP_FENCE_WALK;
      trk_sf_op.line          = line_t'(fen_trk_walk.set);
      trk_sf_op.fence_mask    = fen_trk_walk.fence_mask;
      trk_sf_op.update.poison = fen_trk_walk.poison;
    end else if (sel_probe) begin
      trk_sf_op.kind    = OP_SCRUB_PROBE;
      trk_sf_op.trk_idx = int_free_idx;
      trk_sf_op.line    = line_t'(scr_trk_probe_set);
      trk_sf_op.pinned  = probe_pinned;
    end
  end

  assign trk_sf_op_valid = sel_update || sel_clear || ((sel_replay || sel_new) && !lookup_hit)
      || sel_walk || sel_probe;

  // ==========================================================================
  // Handshakes and events
  // ==========================================================================

  assign upd_ready = sel_update;
  assign trk_scr_clear_ready = sel_clear;
  assign trk_fen_walk_ready = sel_walk;
  assign trk_scr_probe_ready = sel_probe;
  assign replay_pop = sel_replay;
  assign trk_ing_req_ready = stage_load ? cluster_grant : '0;

  assign admit_new_valid = sel_new;
  assign admit_new_idx = req_free_idx;
  assign admit_cluster = stage_cluster_q;
  assign admit_req = stage_req_q;
  assign admit_replay_valid = sel_replay;
  assign admit_replay_idx = replay_head.trk_idx;
  assign admit_link_valid = (sel_new || sel_replay) && (pred_hit != '0);
  assign admit_link_hit = pred_hit;

endmodule
