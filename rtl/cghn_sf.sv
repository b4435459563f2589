// ============================================================================
// cghn_sf.sv : snoop filter banks, pipeline and decision register
// ============================================================================

module cghn_sf
  import cghn_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst_n,
    output logic                     sf_all_init_done,
    output logic         [BANKS-1:0] sf_trk_bank_ready,
    input  logic                     trk_sf_op_valid,
    input  sf_op_t                   trk_sf_op,
    input  logic                     trk_sf_int_valid,
    input  trk_t                     trk_sf_int_idx,
    input  cl_vec_t                  trk_sf_int_quota_ok,
    input  cl_vec_t                  fen_all_fenced,
    output logic                     sf_trk_dec_valid,
    output sf_decision_t             sf_trk_dec,
    output logic                     sf_trk_backinv_valid,
    output sf_backinv_t              sf_trk_backinv,
    output logic                     sf_scr_scrub_valid,
    output sf_scrub_t                sf_scr_scrub,
    output logic                     sf_scr_deferred,
    output logic                     sf_fen_walk_ack,
    output line_t                    sf_mem_chk_line,
    input  logic                     mem_sf_wr_hit,
    output logic                     sf_mem_rd_valid,
    output mem_req_t                 sf_mem_rd,
    output logic                     sf_reg_backinv_event
);

  // ==========================================================================
  // Init walk and bank slots
  // ==========================================================================

  logic              init_write;
  row_t              init_row;
  logic              init_done;
  logic  [BANKS-1:0] bank_write_w;
  bank_t             op_bank_i;
  row_t              op_row_i;

  cghn_sf_init u_init (
      .clk            (clk),
      .rst_n          (rst_n),
      .init_bank_write(init_write),
      .init_bank_row  (init_row),
      .init_all_done  (init_done)
  );

  assign op_bank_i = set_bank(line_set(trk_sf_op.line));
  assign op_row_i  = set_row(line_set(trk_sf_op.line));

  cghn_sf_slots u_slots (
      .clk               (clk),
      .rst_n             (rst_n),
      .slots_init_done   (init_done),
      .slots_issue_valid (trk_sf_op_valid),
      .slots_issue_bank  (op_bank_i),
      .slots_write_bank_w(bank_write_w),
      .slots_bank_ready  (sf_trk_bank_ready)
  );

  assign sf_all_init_done = init_done;

  // ==========================================================================
  // Pipe registers
  // ==========================================================================

  logic     valid_r;
  sf_op_t   op_r;

  logic     valid_d;
  sf_op_t   op_d;
  sf_set_t  base_set_d;
  way_vec_t touched_d;
  way_vec_t tag_equal_d;
  way_vec_t pinned_d;
  logic     claimed_d;
  logic     follows_d;
  logic     same_line_d;
  logic     wr_pending_d;

  logic     valid_w;
  set_t     set_w;
  sf_set_t  new_set_w;
  way_vec_t new_touched_w;
  way_vec_t held_ways_w;
  way_vec_t install_ways_w;
  logic     victim_claim_w;
  tag_t     victim_tag_w;
  logic     set_claim_w;

  // ==========================================================================
  // Banks
  // ==========================================================================

  sf_set_t  bank_set_r     [BANKS];
  way_vec_t bank_touched_r [BANKS];

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    cghn_sf_bank u_bank (
        .clk                 (clk),
        .rst_n               (rst_n),
        .bank_init_write     (init_write),
        .bank_init_row       (init_row),
        .bank_read_i         (trk_sf_op_valid && op_bank_i == bank_t'(b)),
        .bank_read_row_i     (op_row_i),
        .bank_write_w        (bank_write_w[b]),
        .bank_write_row_w    (set_row(set_w)),
        .bank_write_set_w    (new_set_w),
        .bank_write_touched_w(new_touched_w),
        .bank_read_set_r     (bank_set_r[b]),
        .bank_read_touched_r (bank_touched_r[b])
    );
  end

  // ==========================================================================
  // Issue
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_r <= 1'b0;
    end else begin
      valid_r <= trk_sf_op_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (trk_sf_op_valid) begin
      op_r <= trk_sf_op;
    end
  end

  // ==========================================================================
  // Read stage
  // ==========================================================================

  set_t     set_r;
  tag_t     tag_r;
  sf_set_t  base_set_r;
  way_vec_t touched_r;
  way_vec_t tag_equal_r;
  logic     behind_write_r;
  logic     follows_r;
  logic     claimed_r;

  assign set_r          = line_set(op_r.line);
  assign tag_r          = line_tag(op_r.line);

  // The op in the write stage wrote after this op read its array, and the
  // op in the decide stage has not written yet; both are bypassed.
  assign behind_write_r = valid_w && set_w == set_r;
  assign follows_r      = valid_d && line_set(op_d.line) == set_r;

  assign base_set_r     = behind_write_r ? new_set_w : bank_set_r[set_bank(set_r)];
  assign touched_r      = behind_write_r ? new_touched_w : bank_touched_r[set_bank(set_r)];

  // Tag compare
  for (genvar w = 0; w < SF_WAYS; w++) begin : g_tag
    assign tag_equal_r[w] = base_set_r[w].tag == tag_r;
  end

  assign claimed_r = behind_write_r && (set_claim_w ||
      (victim_claim_w && victim_tag_w == tag_r && op_r.kind == OP_LOOKUP));

  assign sf_mem_chk_line = op_r.line;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_d <= 1'b0;
    end else begin
      valid_d <= valid_r;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_r) begin
      op_d         <= op_r;
      base_set_d   <= base_set_r;
      touched_d    <= touched_r;
      tag_equal_d  <= tag_equal_r;
      pinned_d     <= op_r.pinned | (behind_write_r ? held_ways_w : '0);
      claimed_d    <= claimed_r;
      follows_d    <= follows_r;
      same_line_d  <= tag_r == line_tag(op_d.line);
      wr_pending_d <= mem_sf_wr_hit;
    end
  end

  // ==========================================================================
  // Decide stage
  // ==========================================================================

  tag_t         tag_d;
  sf_set_t      set_in_d;
  way_vec_t     touched_in_d;
  way_vec_t     tag_equal_in_d;
  way_vec_t     pinned_in_d;
  logic         claimed_in_d;
  logic         int_offer_d;

  sf_set_t      new_set_d;
  way_vec_t     new_touched_d;
  way_vec_t     held_ways_d;
  way_vec_t     install_ways_d;
  logic         victim_claim_d;
  tag_t         victim_tag_d;
  logic         set_claim_d;

  logic         dec_valid_d;
  sf_decision_t dec_d;
  logic         backinv_valid_d;
  sf_backinv_t  backinv_d;
  logic         scrub_valid_d;
  // The scrub's set and tags are taken from the write stage.
  /* verilator lint_off UNUSEDSIGNAL */
  sf_scrub_t    scrub_d;
  /* verilator lint_on UNUSEDSIGNAL */
  logic         deferred_d;
  logic         walk_ack_d;

  logic         dec_valid_w;
  sf_decision_t dec_w;
  logic         backinv_valid_w;
  sf_backinv_t  backinv_w;
  logic         scrub_valid_w;
  trk_t         scrub_trk_idx_w;
  way_vec_t     scrub_query_w;
  cl_vec_t      scrub_holders_w [SF_WAYS];
  logic         deferred_w;
  logic         walk_ack_w;

  assign tag_d = line_tag(op_d.line);

  // The op ahead, now in the write stage, only changes a tag where it
  // installed its own line.
  always_comb begin
    set_in_d       = follows_d ? new_set_w : base_set_d;
    touched_in_d   = follows_d ? new_touched_w : touched_d;
    tag_equal_in_d = tag_equal_d;
    pinned_in_d    = pinned_d;
    claimed_in_d   = claimed_d;
    if (follows_d) begin
      pinned_in_d = pinned_d | held_ways_w;
      claimed_in_d = claimed_d || set_claim_w ||
          (victim_claim_w && victim_tag_w == tag_d && op_d.kind == OP_LOOKUP);
      tag_equal_in_d = (tag_equal_d & ~install_ways_w) | (same_line_d ? install_ways_w : '0);
    end
  end

  // The tracker allocates a spawned entry at the end of the write stage and
  // offers it until then, so no second spawn may take it in that cycle.
  assign int_offer_d = trk_sf_int_valid && !backinv_valid_w && !scrub_valid_w;

  cghn_sf_decide u_decide (
      .clk                  (clk),
      .rst_n                (rst_n),
      .decide_valid_d       (valid_d),
      .decide_op_d          (op_d),
      .decide_set_d         (set_in_d),
      .decide_touched_d     (touched_in_d),
      .decide_tag_equal_d   (tag_equal_in_d),
      .decide_pinned_d      (pinned_in_d),
      .decide_claimed_d     (claimed_in_d),
      .decide_wr_pending_d  (wr_pending_d),
      .decide_int_offer_d   (int_offer_d),
      .fen_all_fenced       (fen_all_fenced),
      .trk_sf_int_idx       (trk_sf_int_idx),
      .trk_sf_int_quota_ok  (trk_sf_int_quota_ok),
      .decide_new_set_d     (new_set_d),
      .decide_new_touched_d (new_touched_d),
      .decide_held_ways_d   (held_ways_d),
      .decide_install_ways_d(install_ways_d),
      .decide_victim_claim_d(victim_claim_d),
      .decide_victim_tag_d  (victim_tag_d),
      .decide_set_claim_d   (set_claim_d),
      .sf_trk_dec_valid     (dec_valid_d),
      .sf_trk_dec           (dec_d),
      .sf_trk_backinv_valid (backinv_valid_d),
      .sf_trk_backinv       (backinv_d),
      .sf_scr_scrub_valid   (scrub_valid_d),
      .sf_scr_scrub         (scrub_d),
      .sf_scr_deferred      (deferred_d),
      .sf_fen_walk_ack      (walk_ack_d),
      .sf_mem_rd_valid      (sf_mem_rd_valid),
      .sf_mem_rd            (sf_mem_rd)
  );

  // ==========================================================================
  // Write stage
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_w <= 1'b0;
    end else begin
      valid_w <= valid_d;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_d) begin
      set_w          <= line_set(op_d.line);
      new_set_w      <= new_set_d;
      new_touched_w  <= new_touched_d;
      held_ways_w    <= held_ways_d;
      install_ways_w <= install_ways_d;
      victim_claim_w <= victim_claim_d;
      victim_tag_w   <= victim_tag_d;
      set_claim_w    <= set_claim_d;
    end
  end

  // ==========================================================================
  // Decision register
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_valid_w     <= 1'b0;
      backinv_valid_w <= 1'b0;
      scrub_valid_w   <= 1'b0;
      deferred_w      <= 1'b0;
      walk_ack_w      <= 1'b0;
    end else begin
      dec_valid_w     <= dec_valid_d;
      backinv_valid_w <= backinv_valid_d;
      scrub_valid_w   <= scrub_valid_d;
      deferred_w      <= deferred_d;
      walk_ack_w      <= walk_ack_d;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_d) begin
      dec_w           <= dec_d;
      backinv_w       <= backinv_d;
      scrub_trk_idx_w <= scrub_d.trk_idx;
      scrub_query_w   <= scrub_d.query;
      for (int w = 0; w < SF_WAYS; w++) begin
        scrub_holders_w[w] <= scrub_d.holders[w];
      end
    end
  end

  // A probe leaves its set unchanged, so the scrub takes its set and tags
  // from the write stage rather than from registers of its own.
  always_comb begin
    sf_scr_scrub         = '0;
    sf_scr_scrub.trk_idx = scrub_trk_idx_w;
    sf_scr_scrub.set     = set_w;
    sf_scr_scrub.query   = scrub_query_w;
    for (int w = 0; w < SF_WAYS; w++) begin
      sf_scr_scrub.tags[w]    = new_set_w[w].tag;
      sf_scr_scrub.holders[w] = scrub_holders_w[w];
    end
  end

  assign sf_trk_dec_valid     = dec_valid_w;
  assign sf_trk_dec           = dec_w;
  assign sf_trk_backinv_valid = backinv_valid_w;
  assign sf_trk_backinv       = backinv_w;
  assign sf_scr_scrub_valid   = scrub_valid_w;
  assign sf_scr_deferred      = deferred_w;
  assign sf_fen_walk_ack      = walk_ack_w;
  assign sf_reg_backinv_event = backinv_valid_w;

endmodule
