// ============================================================================
// cghn_sf_lost.sv : lost-line table beside the snoop filter
// ============================================================================

module cghn_sf_lost
  import cghn_pkg::*;
(
    input  logic         clk,
    input  logic         rst_n,
    input  logic         sf_lost_read_valid_r,
    input  line_t        sf_lost_read_line_r,
    output logic         lost_sf_hit_d,
    output logic         lost_sf_full_d,
    output logic         lost_sf_probe_room_d,
    input  logic         sf_lost_insert_d,
    input  lost_line_t   sf_lost_insert_entry_d,
    input  logic         sf_lost_clear_d,
    input  logic         sf_lost_poison_d,
    input  logic         sf_lost_pass_end_d,
    input  cl_vec_t      fen_all_fenced,
    input  lost_select_t reg_sf_lost_select,
    input  logic         reg_sf_lost_copy,
    input  logic         reg_sf_lost_clear_valid,
    input  line_t        reg_sf_lost_clear_line,
    output lost_status_t sf_reg_lost_status,
    output lost_entry_t  sf_reg_lost_entry
);

  typedef logic [LOST_ENTRIES-1:0] lost_vec_t;
  typedef logic [LOST_COUNT_W-1:0] count_t;

  localparam logic [LOST_COUNT_W-1:0] PROBE_LIMIT = LOST_COUNT_W'(LOST_ENTRIES - LOST_RESERVE);

  lost_vec_t                     valid_q;
  lost_line_t [LOST_ENTRIES-1:0] entry_q;
  lost_vec_t                     read_match_r;
  lost_vec_t                     match_d;
  lost_vec_t                     register_match;
  lost_vec_t                     free_onehot;
  logic                          free_found;
  lost_vec_t                     insert_onehot;
  lost_vec_t                     clear_vector;
  lost_vec_t                     valid_next;
  lost_vec_t                     register_clear;
  logic                          make_invalid_other;
  logic       [LOST_COUNT_W-1:0] count_base;
  logic       [LOST_COUNT_W-1:0] count_up;
  logic       [LOST_COUNT_W-1:0] count_down;
  logic                          full_next;
  logic                          probe_room_next;
  lost_vec_t                     seen_q;
  lost_vec_t                     copy_onehot;
  logic       [LOST_COUNT_W-1:0] count_next;
  logic       [LOST_COUNT_W-1:0] count_q;
  logic                          full_q;
  logic                          probe_room_q;
  cl_vec_t                       fenced_q;
  logic                          poison_event;
  logic                          filter_q;
  logic                          pass_q;

  // ==========================================================================
  // Read stage compare
  // ==========================================================================

  for (genvar i = 0; i < LOST_ENTRIES; i++) begin : g_match
    assign read_match_r[i] = valid_q[i] && entry_q[i].line == sf_lost_read_line_r;
    assign register_match[i] = valid_q[i] && seen_q[i] && entry_q[i].line == reg_sf_lost_clear_line;
    assign copy_onehot[i] = reg_sf_lost_copy && valid_q[i] &&
        reg_sf_lost_select == LOST_SELECT_W'(i);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      match_d <= '0;
    end else if (sf_lost_read_valid_r) begin
      match_d <= read_match_r;
    end
  end

  // An entry cleared after the compare no longer hits.
  assign lost_sf_hit_d = (match_d & valid_q) != '0;

  // ==========================================================================
  // Insert and clear
  // ==========================================================================

  // Lowest free entry
  assign free_found = valid_q != '1;
  assign free_onehot = ~valid_q & (valid_q + lost_vec_t'(1));

  assign insert_onehot = (sf_lost_insert_d && free_found) ? free_onehot : '0;

  // An insert takes a free entry and a clear only a valid one, so the two
  // never meet in one entry.
  assign register_clear = reg_sf_lost_clear_valid ? register_match : '0;
  assign clear_vector = (sf_lost_clear_d ? (match_d & valid_q) : '0) | register_clear;

  assign valid_next = (valid_q & ~clear_vector) | insert_onehot;

  // Count and flags
  // The move and the MakeInvalid clear arrive late in the decide cycle, so the
  // three possible next counts are formed from flops and the late signals only
  // select one. Both never come in one cycle, because they are one op.
  assign make_invalid_other = (match_d & valid_q & ~register_clear) != '0;
  assign count_base = count_q - count_t'($countones(register_clear));
  assign count_up = count_base + count_t'(1);
  assign count_down = count_base - count_t'(1);

  always_comb begin
    if (sf_lost_insert_d && free_found) begin
      count_next = count_up;
    end else if (sf_lost_clear_d && make_invalid_other) begin
      count_next = count_down;
    end else begin
      count_next = count_base;
    end
  end

  always_comb begin
    if (sf_lost_insert_d && free_found) begin
      full_next       = count_up == LOST_COUNT_W'(LOST_ENTRIES);
      probe_room_next = count_up < PROBE_LIMIT;
    end else if (sf_lost_clear_d && make_invalid_other) begin
      full_next       = 1'b0;
      probe_room_next = count_down < PROBE_LIMIT;
    end else begin
      full_next       = count_base == LOST_COUNT_W'(LOST_ENTRIES);
      probe_room_next = count_base < PROBE_LIMIT;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q      <= '0;
      count_q      <= '0;
      full_q       <= 1'b0;
      probe_room_q <= 1'b1;
    end else begin
      valid_q      <= valid_next;
      count_q      <= count_next;
      full_q       <= full_next;
      probe_room_q <= probe_room_next;
    end
  end

  // The lowest free entry takes the decide stage's line every cycle, so its
  // enable comes from flops and only the valid bit waits for the late move.
  for (genvar i = 0; i < LOST_ENTRIES; i++) begin : g_entry
    always_ff @(posedge clk) begin
      if (free_onehot[i]) begin
        entry_q[i] <= sf_lost_insert_entry_d;
      end
    end
  end

  // A register clear needs the entry to have been shown to software since it
  // was filled, so a line lost again after software read it is not cleared
  // with the older record.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_q <= '0;
    end else begin
      seen_q <= (seen_q | copy_onehot) & ~insert_onehot & ~clear_vector;
    end
  end

  assign lost_sf_full_d       = full_q;
  assign lost_sf_probe_room_d = probe_room_q;

  // ==========================================================================
  // Filter flag
  // ==========================================================================

  // Every cluster is fenced out of reset, which is not a new fence.
  assign poison_event         = sf_lost_poison_d || ((fen_all_fenced & ~fenced_q) != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fenced_q <= '1;
      filter_q <= 1'b0;
      pass_q   <= 1'b0;
    end else begin
      fenced_q <= fen_all_fenced;
      if (sf_lost_pass_end_d) begin
        filter_q <= pass_q || poison_event;
        pass_q   <= poison_event;
      end else begin
        filter_q <= filter_q || poison_event;
        pass_q   <= pass_q || poison_event;
      end
    end
  end

  // ==========================================================================
  // Register view
  // ==========================================================================

  assign sf_reg_lost_status = '{count: count_q, full: full_q, filter: filter_q};

  always_comb begin
    sf_reg_lost_entry = '0;
    for (int i = 0; i < LOST_ENTRIES; i++) begin
      if (reg_sf_lost_select == LOST_SELECT_W'(i) && valid_q[i]) begin
        sf_reg_lost_entry = '{valid: 1'b1, lost: entry_q[i]};
      end
    end
  end

endmodule
