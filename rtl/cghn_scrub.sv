// ============================================================================
// cghn_scrub.sv : background scrub of stale presence bits
// ============================================================================

module cghn_scrub
  import cghn_pkg::*;
(
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 reg_scr_enable,
    input  logic          [15:0] reg_scr_interval,
    output logic                 scr_trk_probe_valid,
    output set_t                 scr_trk_probe_set,
    input  logic                 trk_scr_probe_ready,
    input  logic                 sf_scr_scrub_valid,
    input  sf_scrub_t            sf_scr_scrub,
    input  logic                 sf_scr_deferred,
    output logic                 scr_snp_req_valid,
    output snp_req_t             scr_snp_req,
    input  logic                 snp_scr_req_ready,
    input  logic                 snp_scr_result_valid,
    // Only the invalid answers of a result matter here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  snp_result_t          snp_scr_result,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                 scr_trk_clear_valid,
    output scrub_update_t        scr_trk_clear,
    input  logic                 trk_scr_clear_ready,
    output logic                 scr_trk_done_valid,
    output trk_t                 scr_trk_done_idx,
    output logic                 scr_reg_probe_event,
    output logic                 scr_reg_deferred_event,
    output logic          [ 7:0] scr_reg_clear_count
);

  // ==========================================================================
  // Sizes and types
  // ==========================================================================

  // One slot per internal tracker entry. A scrub takes its slot when it is
  // spawned into a free entry, and a slot is freed before its entry retires,
  // so a spawn always finds a free slot and the probe never waits for one.
  localparam int SLOTS = INT_DEPTH;
  localparam int SLOT_W = $clog2(SLOTS);
  localparam int CLEAR_BITS = SF_WAYS * N_CLUSTERS;
  localparam int CLEAR_SUM_W = $clog2(CLEAR_BITS + 1);
  localparam int COUNT_OUT_W = 8;
  localparam int COUNT_OUT_MAX = (1 << COUNT_OUT_W) - 1;
  localparam int DUE_MAX = 4;
  localparam int DUE_W = $clog2(DUE_MAX + 1);
  localparam int INTERVAL_W = 16;

  typedef enum logic [2:0] {
    SLOT_IDLE      = 3'd0,
    SLOT_COLLECT   = 3'd1,
    SLOT_CLEAR     = 3'd2,
    SLOT_CLEAR_OUT = 3'd3,
    SLOT_DONE      = 3'd4
  } slot_state_e;

  // ==========================================================================
  // Declarations
  // ==========================================================================

  // Probe
  logic         [ INTERVAL_W-1:0] interval_count_q;
  logic                           interval_tick;
  logic         [      DUE_W-1:0] due_q;
  logic                           due_add;
  logic                           due_take;
  logic                           retry_hold_q;
  logic                           probe_wait_q;
  logic                           probe_start;
  logic                           probe_fire;

  // Query send
  way_vec_t                       send_left_q;
  trk_t                           send_trk_q;
  set_t                           send_set_q;
  tag_t         [    SF_WAYS-1:0] send_tags_q;
  cl_vec_t      [    SF_WAYS-1:0] send_holders_q;
  way_t                           send_way;
  way_vec_t                       send_onehot;
  // The way index and one-hot come from the pick; the found flag repeats valid.
  /* verilator lint_off UNUSEDSIGNAL */
  (* unused *)logic                           send_found;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                           send_fire;

  // Slots
  slot_state_e                    slot_state_q     [SLOTS];
  trk_t                           slot_trk_q       [SLOTS];
  set_t                           slot_set_q       [SLOTS];
  way_vec_t                       slot_wait_q      [SLOTS];
  scrub_clear_t                   slot_clear_q     [SLOTS];
  logic         [      SLOTS-1:0] slot_idle;
  logic         [      SLOTS-1:0] slot_idle_first;
  // Only the one-hot form of the free slot is used.
  /* verilator lint_off UNUSEDSIGNAL */
  (* unused *)logic                           slot_idle_found;
  (* unused *)logic         [     SLOT_W-1:0] slot_idle_index;
  /* verilator lint_on UNUSEDSIGNAL */
  logic         [      SLOTS-1:0] slot_alloc;
  logic         [      SLOTS-1:0] slot_result;
  logic         [      SLOTS-1:0] slot_want_clear;
  logic         [      SLOTS-1:0] slot_want_done;
  way_vec_t                       result_onehot;

  // Clear and done
  logic         [      SLOTS-1:0] clear_gnt;
  logic         [     SLOT_W-1:0] clear_gnt_index;
  logic                           clear_load;
  logic                           clear_fire;
  logic         [     SLOT_W-1:0] clear_slot_q;
  logic         [CLEAR_SUM_W-1:0] clear_sum;
  logic         [COUNT_OUT_W-1:0] clear_count;
  logic         [COUNT_OUT_W-1:0] clear_count_q;
  logic         [      SLOTS-1:0] done_gnt;
  logic         [     SLOT_W-1:0] done_gnt_index;
  logic                           done_load;

  // ==========================================================================
  // Probe timer and set walk
  // ==========================================================================

  // The interval runs freely while enabled, and every pass makes one probe
  // due. An interval of zero makes one due every cycle.
  assign interval_tick = reg_scr_enable &&
      ({1'b0, interval_count_q} + 1'b1 >= {1'b0, reg_scr_interval});
  assign probe_fire = scr_trk_probe_valid && trk_scr_probe_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      interval_count_q <= '0;
    end else if (!reg_scr_enable || interval_tick) begin
      interval_count_q <= '0;
    end else begin
      interval_count_q <= interval_count_q + 1'b1;
    end
  end

  // Due probes, counted up to DUE_MAX, leave only by a scrub. A deferred probe
  // stays due and waits for the next pass, so that a set the filter keeps
  // deferring does not take every op slot of the pipeline.
  assign due_add  = interval_tick && int'(due_q) < DUE_MAX;
  assign due_take = sf_scr_scrub_valid && due_q != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      due_q <= '0;
    end else if (!reg_scr_enable) begin
      due_q <= '0;
    end else if (due_add != due_take) begin
      due_q <= due_add ? due_q + 1'b1 : due_q - 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retry_hold_q <= 1'b0;
    end else if (sf_scr_deferred || interval_tick || !reg_scr_enable) begin
      retry_hold_q <= sf_scr_deferred && reg_scr_enable;
    end
  end

  // One probe at a time, and only once the previous scrub has sent all of
  // its queries.
  assign probe_start = reg_scr_enable && due_q != '0 && !retry_hold_q && !scr_trk_probe_valid &&
      !probe_wait_q && send_left_q == '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scr_trk_probe_valid <= 1'b0;
    end else if (probe_start || probe_fire) begin
      scr_trk_probe_valid <= probe_start;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      probe_wait_q <= 1'b0;
    end else if (probe_fire || sf_scr_scrub_valid || sf_scr_deferred) begin
      probe_wait_q <= probe_fire;
    end
  end

  // A deferred probe retries the same set.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scr_trk_probe_set <= '0;
    end else if (sf_scr_scrub_valid) begin
      scr_trk_probe_set <= scr_trk_probe_set + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scr_reg_probe_event    <= 1'b0;
      scr_reg_deferred_event <= 1'b0;
    end else begin
      scr_reg_probe_event    <= probe_fire;
      scr_reg_deferred_event <= sf_scr_deferred;
    end
  end

  // ==========================================================================
  // Query send
  // ==========================================================================

  // Lowest way still to send
  cghn_first_one #(
      .N(SF_WAYS)
  ) u_send_way (
      .first_vector(send_left_q),
      .first_found (send_found),
      .first_onehot(send_onehot),
      .first_index (send_way)
  );

  assign scr_snp_req_valid   = send_left_q != '0;
  assign scr_snp_req.trk_idx = send_trk_q;
  assign scr_snp_req.way     = send_way;
  assign scr_snp_req.op      = SNP_QUERY;
  assign scr_snp_req.line    = {send_tags_q[send_way], send_set_q};
  assign scr_snp_req.targets = send_holders_q[send_way];
  assign send_fire           = scr_snp_req_valid && snp_scr_req_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      send_left_q <= '0;
    end else if (sf_scr_scrub_valid) begin
      send_left_q <= sf_scr_scrub.query;
    end else if (send_fire) begin
      send_left_q <= send_left_q & ~send_onehot;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      send_trk_q     <= '0;
      send_set_q     <= '0;
      send_tags_q    <= '0;
      send_holders_q <= '0;
    end else if (sf_scr_scrub_valid) begin
      send_trk_q     <= sf_scr_scrub.trk_idx;
      send_set_q     <= sf_scr_scrub.set;
      send_tags_q    <= sf_scr_scrub.tags;
      send_holders_q <= sf_scr_scrub.holders;
    end
  end

  // ==========================================================================
  // Slots
  // ==========================================================================

  always_comb begin
    for (int k = 0; k < SLOTS; k++) begin
      slot_idle[k] = slot_state_q[k] == SLOT_IDLE;
      slot_result[k]     = snp_scr_result_valid && slot_state_q[k] == SLOT_COLLECT &&
          slot_trk_q[k] == snp_scr_result.trk_idx;
      slot_want_clear[k] = slot_state_q[k] == SLOT_CLEAR;
      slot_want_done[k] = slot_state_q[k] == SLOT_DONE;
    end
  end

  // Lowest idle slot
  cghn_first_one #(
      .N(SLOTS)
  ) u_slot_idle (
      .first_vector(slot_idle),
      .first_found (slot_idle_found),
      .first_onehot(slot_idle_first),
      .first_index (slot_idle_index)
  );

  assign slot_alloc = sf_scr_scrub_valid ? slot_idle_first : '0;

  always_comb begin
    result_onehot = '0;
    result_onehot[snp_scr_result.way] = 1'b1;
  end

  for (genvar k = 0; k < SLOTS; k++) begin : g_slot
    way_vec_t     wait_next;
    scrub_clear_t clear_next;

    always_comb begin
      wait_next  = slot_wait_q[k];
      clear_next = slot_clear_q[k];
      if (slot_result[k]) begin
        wait_next                      = slot_wait_q[k] & ~result_onehot;
        clear_next[snp_scr_result.way] = snp_scr_result.invalid;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        slot_state_q[k] <= SLOT_IDLE;
      end else begin
        case (slot_state_q[k])
          SLOT_IDLE: begin
            if (slot_alloc[k]) begin
              slot_state_q[k] <= SLOT_COLLECT;
            end
          end
          SLOT_COLLECT: begin
            if (wait_next == '0) begin
              slot_state_q[k] <= (clear_next != '0) ? SLOT_CLEAR : SLOT_DONE;
            end
          end
          SLOT_CLEAR: begin
            if (clear_load && clear_gnt[k]) begin
              slot_state_q[k] <= SLOT_CLEAR_OUT;
            end
          end
          SLOT_CLEAR_OUT: begin
            if (clear_fire && int'(clear_slot_q) == k) begin
              slot_state_q[k] <= SLOT_DONE;
            end
          end
          SLOT_DONE: begin
            if (done_gnt[k]) begin
              slot_state_q[k] <= SLOT_IDLE;
            end
          end
          default: begin
            slot_state_q[k] <= SLOT_IDLE;
          end
        endcase
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        slot_trk_q[k]   <= '0;
        slot_set_q[k]   <= '0;
        slot_wait_q[k]  <= '0;
        slot_clear_q[k] <= '0;
      end else if (slot_alloc[k]) begin
        slot_trk_q[k]   <= sf_scr_scrub.trk_idx;
        slot_set_q[k]   <= sf_scr_scrub.set;
        slot_wait_q[k]  <= sf_scr_scrub.query;
        slot_clear_q[k] <= '0;
      end else if (slot_result[k]) begin
        slot_wait_q[k]  <= wait_next;
        slot_clear_q[k] <= clear_next;
      end
    end
  end

  // ==========================================================================
  // Clear op
  // ==========================================================================

  cghn_rr_arb #(
      .N(SLOTS)
  ) u_clear_arb (
      .clk          (clk),
      .rst_n        (rst_n),
      .arb_req      (slot_want_clear),
      .arb_advance  (clear_load),
      .arb_gnt      (clear_gnt),
      .arb_gnt_index(clear_gnt_index)
  );

  assign clear_fire = scr_trk_clear_valid && trk_scr_clear_ready;
  assign clear_load = (!scr_trk_clear_valid || trk_scr_clear_ready) && slot_want_clear != '0;

  // Presence bits the picked slot clears
  always_comb begin
    clear_sum = '0;
    for (int w = 0; w < SF_WAYS; w++) begin
      for (int c = 0; c < N_CLUSTERS; c++) begin
        clear_sum = clear_sum + CLEAR_SUM_W'(slot_clear_q[clear_gnt_index][w][c]);
      end
    end
  end

  // The counter port saturates above 255 bits, reached only past 16 ways
  // of 16 clusters.
  assign clear_count = (int'(clear_sum) > COUNT_OUT_MAX) ? COUNT_OUT_W'(COUNT_OUT_MAX) :
      COUNT_OUT_W'(clear_sum);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scr_trk_clear_valid <= 1'b0;
    end else if (!scr_trk_clear_valid || trk_scr_clear_ready) begin
      scr_trk_clear_valid <= clear_load;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scr_trk_clear <= '0;
      clear_slot_q  <= '0;
      clear_count_q <= '0;
    end else if (clear_load) begin
      scr_trk_clear.trk_idx <= slot_trk_q[clear_gnt_index];
      scr_trk_clear.set     <= slot_set_q[clear_gnt_index];
      scr_trk_clear.clear   <= slot_clear_q[clear_gnt_index];
      clear_slot_q          <= clear_gnt_index;
      clear_count_q         <= clear_count;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scr_reg_clear_count <= '0;
    end else begin
      scr_reg_clear_count <= clear_fire ? clear_count_q : '0;
    end
  end

  // ==========================================================================
  // Done
  // ==========================================================================

  // The tracker releases the entry and the set lock on done, which therefore
  // follows the acceptance of the clear op by at least one cycle.
  cghn_rr_arb #(
      .N(SLOTS)
  ) u_done_arb (
      .clk          (clk),
      .rst_n        (rst_n),
      .arb_req      (slot_want_done),
      .arb_advance  (done_load),
      .arb_gnt      (done_gnt),
      .arb_gnt_index(done_gnt_index)
  );

  assign done_load = slot_want_done != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scr_trk_done_valid <= 1'b0;
    end else begin
      scr_trk_done_valid <= done_load;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scr_trk_done_idx <= '0;
    end else if (done_load) begin
      scr_trk_done_idx <= slot_trk_q[done_gnt_index];
    end
  end

endmodule
