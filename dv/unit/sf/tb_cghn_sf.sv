// ============================================================================
// tb_cghn_sf.sv : unit test of the snoop filter against a set model
// ============================================================================

module tb_cghn_sf;
  import cghn_pkg::*;

  // ==========================================================================
  // Settings
  // ==========================================================================

  localparam int unsigned SEED = 32'h5f0c_1d2e;
  localparam int unsigned RANDOM_CYCLES = 40000;
  localparam int unsigned SET_POOL = 6;
  localparam int unsigned TAG_POOL = SF_WAYS + 4;
  localparam int unsigned LIVE_MAX = 24;
  localparam int unsigned CLASSES = 7;
  localparam int unsigned VICTIM_ORDER_CHECKS = 7;

  // Entry classes seen by a lookup
  localparam int unsigned CLASS_INV = 0;
  localparam int unsigned CLASS_SC = 1;
  localparam int unsigned CLASS_UQ_OTHER = 2;
  localparam int unsigned CLASS_OW_OTHER = 3;
  localparam int unsigned CLASS_UQ_OWN = 4;
  localparam int unsigned CLASS_OW_OWN = 5;
  localparam int unsigned CLASS_POISONED = 6;

  // Victim tiers
  localparam int unsigned TIER_FREE = 0;
  localparam int unsigned TIER_SC_UNTOUCHED = 1;
  localparam int unsigned TIER_UQ_UNTOUCHED = 2;
  localparam int unsigned TIER_OW_UNTOUCHED = 3;
  localparam int unsigned TIER_SC_TOUCHED = 4;
  localparam int unsigned TIER_ANY = 5;
  localparam int unsigned TIER_NONE = 6;
  localparam int unsigned TIER_COUNT = 7;

  // Live transaction kinds of the tracker model
  localparam int unsigned LIVE_LOOKUP = 0;
  localparam int unsigned LIVE_BACKINV = 1;
  localparam int unsigned LIVE_SCRUB = 2;

  // ==========================================================================
  // Types
  // ==========================================================================

  typedef struct {
    logic         dec_valid;
    sf_decision_t dec;
    logic         has_way;
    logic         backinv_valid;
    sf_backinv_t  backinv;
    logic         scrub_valid;
    sf_scrub_t    scrub;
    logic         deferred;
    logic         walk_ack;
    logic         mem_rd_valid;
    logic         victim_owned;
    logic         moved;
    lost_line_t   moved_line;
    logic         installed;
  } expect_t;

  typedef struct {
    sf_op_t      op;
    int unsigned issue_cycle;
    int          live_index;
    logic        checked_result;
    dec_result_e wanted_result;
    err_e        wanted_err;
    int          wanted_way;
  } pipe_t;

  typedef struct {
    int unsigned decide_cycle;
    set_t        set;
    way_vec_t    held;
    logic        victim_claim;
    line_t       victim_line;
    logic        set_claim;
  } history_t;

  typedef struct {
    logic        valid;
    int unsigned kind;
    line_t       line;
    way_t        way;
    logic        has_way;
    logic        owned_victim;
    int unsigned updates_in_pipe;
    logic        retire_after_update;
    cl_vec_t     scrub_holders[SF_WAYS];
    int unsigned visible_cycle;
  } live_t;

  // ==========================================================================
  // Design under test
  // ==========================================================================

  logic                     clk;
  logic                     rst_n;
  logic                     sf_all_init_done;
  logic         [BANKS-1:0] sf_trk_bank_ready;
  logic                     trk_sf_op_valid;
  sf_op_t                   trk_sf_op;
  logic                     trk_sf_int_valid;
  trk_t                     trk_sf_int_idx;
  cl_vec_t                  trk_sf_int_quota_ok;
  cl_vec_t                  fen_all_fenced;
  logic                     sf_trk_dec_valid;
  sf_decision_t             sf_trk_dec;
  logic                     sf_trk_backinv_valid;
  sf_backinv_t              sf_trk_backinv;
  logic                     sf_scr_scrub_valid;
  sf_scrub_t                sf_scr_scrub;
  logic                     sf_scr_deferred;
  logic                     sf_fen_walk_ack;
  line_t                    sf_mem_chk_line;
  logic                     mem_sf_wr_hit;
  logic                     sf_mem_rd_valid;
  mem_req_t                 sf_mem_rd;
  logic                     sf_reg_backinv_event;
  lost_select_t             reg_sf_lost_select;
  logic                     reg_sf_lost_copy;
  logic                     reg_sf_lost_clear_valid;
  line_t                    reg_sf_lost_clear_line;
  lost_status_t             sf_reg_lost_status;
  lost_entry_t              sf_reg_lost_entry;

  cghn_sf u_dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .sf_all_init_done       (sf_all_init_done),
      .sf_trk_bank_ready      (sf_trk_bank_ready),
      .trk_sf_op_valid        (trk_sf_op_valid),
      .trk_sf_op              (trk_sf_op),
      .trk_sf_int_valid       (trk_sf_int_valid),
      .trk_sf_int_idx         (trk_sf_int_idx),
      .trk_sf_int_quota_ok    (trk_sf_int_quota_ok),
      .fen_all_fenced         (fen_all_fenced),
      .sf_trk_dec_valid       (sf_trk_dec_valid),
      .sf_trk_dec             (sf_trk_dec),
      .sf_trk_backinv_valid   (sf_trk_backinv_valid),
      .sf_trk_backinv         (sf_trk_backinv),
      .sf_scr_scrub_valid     (sf_scr_scrub_valid),
      .sf_scr_scrub           (sf_scr_scrub),
      .sf_scr_deferred        (sf_scr_deferred),
      .sf_fen_walk_ack        (sf_fen_walk_ack),
      .sf_mem_chk_line        (sf_mem_chk_line),
      .mem_sf_wr_hit          (mem_sf_wr_hit),
      .sf_mem_rd_valid        (sf_mem_rd_valid),
      .sf_mem_rd              (sf_mem_rd),
      .sf_reg_backinv_event   (sf_reg_backinv_event),
      .reg_sf_lost_select     (reg_sf_lost_select),
      .reg_sf_lost_copy       (reg_sf_lost_copy),
      .reg_sf_lost_clear_valid(reg_sf_lost_clear_valid),
      .reg_sf_lost_clear_line (reg_sf_lost_clear_line),
      .sf_reg_lost_status     (sf_reg_lost_status),
      .sf_reg_lost_entry      (sf_reg_lost_entry)
  );

  // Outstanding-write hits follow a fixed function of the line.
  function automatic logic write_pending(line_t line);
    return line[0] ^ line[SET_W] ^ line[SET_W+1];
  endfunction

  assign mem_sf_wr_hit = write_pending(sf_mem_chk_line);

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // ==========================================================================
  // Model state
  // ==========================================================================

  sf_set_t     model_set           [     SF_SETS];
  way_vec_t    model_touched       [     SF_SETS];
  way_t        model_round;
  set_t        set_pool            [    SET_POOL];
  pipe_t       pipe                [           $];
  history_t    history             [           $];
  live_t       live                [    LIVE_MAX];
  int unsigned cycle;
  int unsigned errors;
  int unsigned issued;
  int unsigned cell_count          [           8] [CLASSES];
  int unsigned tier_count          [  TIER_COUNT];
  int unsigned result_count        [           5];
  int unsigned slot_count          [           4];
  int unsigned bypass_count        [           4];
  int unsigned kind_count          [           5];
  int unsigned backinv_count;
  int unsigned scrub_count;
  int unsigned deferred_count;
  int unsigned update_poison_count;
  bank_t       bank_at             [           3];
  logic        bank_valid_at       [           3];
  set_t        set_at              [           2];
  cl_vec_t     fenced_next;
  logic        tracking;
  logic        spawn_last;
  logic        held_valid;
  expect_t     held_want;
  sf_op_t      held_op;
  int          offer_forced;
  int          wanted_way_next;
  int unsigned order_checks;

  // Lost-line table model: lowest free entry first
  logic        lost_valid          [LOST_ENTRIES];
  lost_line_t  lost_entry          [LOST_ENTRIES];
  logic        lost_cleared        [LOST_ENTRIES];
  logic        lost_seen           [LOST_ENTRIES];
  logic        lost_copied         [LOST_ENTRIES];
  int unsigned lookup_move_count;
  int unsigned probe_move_count;
  int unsigned lost_hit_count;
  int unsigned lost_full_count;

  // ==========================================================================
  // Set model helpers
  // ==========================================================================

  function automatic cl_vec_t bit_of(cl_t cluster);
    return cl_vec_t'(1) << cluster;
  endfunction

  function automatic cl_vec_t holders_of(sf_entry_t entry);
    return entry.presence & ~fen_all_fenced;
  endfunction

  function automatic logic owned_of(sf_entry_t entry);
    return entry.state == SF_UQ || entry.state == SF_OW;
  endfunction

  function automatic logic poisoned_of(sf_entry_t entry);
    cl_vec_t holders;
    holders = holders_of(entry);
    return owned_of(entry) && !holders[entry.owner];
  endfunction

  function automatic sf_entry_t invalid_of(tag_t tag);
    sf_entry_t entry;
    entry     = '0;
    entry.tag = tag;
    return entry;
  endfunction

  function automatic sf_entry_t make_entry(sf_state_e state, tag_t tag, cl_vec_t presence,
                                           cl_t owner);
    sf_entry_t entry;
    entry.state    = state;
    entry.tag      = tag;
    entry.presence = presence;
    entry.owner    = owner;
    return entry;
  endfunction

  // Last-bit and owner rule, with the poison exemption
  function automatic sf_entry_t normalized(sf_entry_t entry, logic exempt);
    if (exempt) begin
      return entry;
    end
    case (entry.state)
      SF_SC:   if (entry.presence == '0) return invalid_of(entry.tag);
      SF_UQ:   if (!entry.presence[entry.owner]) return invalid_of(entry.tag);
      SF_OW: begin
        if (entry.presence == '0) return invalid_of(entry.tag);
        if (!entry.presence[entry.owner]) return make_entry(SF_SC, entry.tag, entry.presence, '0);
      end
      default: return invalid_of(entry.tag);
    endcase
    return entry;
  endfunction

  function automatic expect_t blank_expect();
    expect_t result;
    result.dec_valid     = 1'b0;
    result.dec           = '0;
    result.has_way       = 1'b0;
    result.backinv_valid = 1'b0;
    result.backinv       = '0;
    result.scrub_valid   = 1'b0;
    result.scrub         = '0;
    result.deferred      = 1'b0;
    result.walk_ack      = 1'b0;
    result.mem_rd_valid  = 1'b0;
    result.victim_owned  = 1'b0;
    result.moved         = 1'b0;
    result.moved_line    = '0;
    result.installed     = 1'b0;
    return result;
  endfunction

  function automatic way_vec_t touched(way_vec_t bits, way_t way);
    return bits | (way_vec_t'(1) << way);
  endfunction

  // ==========================================================================
  // Lost-line table model
  // ==========================================================================

  function automatic int lost_count();
    int count;
    count = 0;
    for (int i = 0; i < LOST_ENTRIES; i++) count += int'(lost_valid[i]);
    return count;
  endfunction

  function automatic int lost_index(line_t line);
    for (int i = 0; i < LOST_ENTRIES; i++) begin
      if (lost_valid[i] && lost_entry[i].line == line) return i;
    end
    return -1;
  endfunction

  function automatic void lost_insert(lost_line_t entry);
    for (int i = 0; i < LOST_ENTRIES; i++) begin
      if (!lost_valid[i]) begin
        lost_valid[i] = 1'b1;
        lost_seen[i]  = 1'b0;
        lost_entry[i] = entry;
        return;
      end
    end
  endfunction

  // Lowest poisoned way that no transaction pins
  function automatic void movable_way(input sf_set_t set, input way_vec_t pinned,
                                      output logic found, output way_t way);
    found = 1'b0;
    way   = '0;
    for (int w = SF_WAYS - 1; w >= 0; w--) begin
      if (poisoned_of(set[w]) && !pinned[w]) begin
        found = 1'b1;
        way   = way_t'(w);
      end
    end
  endfunction

  // ==========================================================================
  // Victim order
  // ==========================================================================

  // Groups in order, each searched from the round-robin pointer
  function automatic void choose_victim(
      input sf_set_t set, input way_vec_t touched_bits, input way_vec_t pinned, output logic found,
      output way_t way, output logic set_full, output int unsigned tier);
    logic candidate[SF_WAYS];
    logic healthy_pinned;
    found          = 1'b0;
    way            = '0;
    tier           = TIER_NONE;
    healthy_pinned = 1'b0;
    for (int w = 0; w < SF_WAYS; w++) begin
      candidate[w] = !pinned[w] && !poisoned_of(set[w]);
      if (pinned[w] && !poisoned_of(set[w])) healthy_pinned = 1'b1;
    end
    for (int t = TIER_FREE; t <= TIER_ANY && !found; t++) begin
      for (int step = 0; step < SF_WAYS && !found; step++) begin
        int   w;
        logic free;
        logic sc;
        logic match;
        w     = (int'(model_round) + step) % SF_WAYS;
        free  = set[w].state == SF_INV || (set[w].state == SF_SC && holders_of(set[w]) == '0);
        sc    = !free && set[w].state == SF_SC;
        match = 1'b0;
        case (t)
          TIER_FREE:         match = free;
          TIER_SC_UNTOUCHED: match = sc && !touched_bits[w];
          TIER_UQ_UNTOUCHED: match = set[w].state == SF_UQ && !touched_bits[w];
          TIER_OW_UNTOUCHED: match = set[w].state == SF_OW && !touched_bits[w];
          TIER_SC_TOUCHED:   match = sc;
          default:           match = 1'b1;
        endcase
        if (candidate[w] && match) begin
          found = 1'b1;
          way   = way_t'(w);
          tier  = t;
        end
      end
    end
    set_full = !found && !healthy_pinned;
  endfunction

  // ==========================================================================
  // Lookup model
  // ==========================================================================

  function automatic void model_lookup(
      input sf_op_t op, input way_vec_t pinned, input logic claimed, input logic int_valid,
      input trk_t int_idx, input cl_vec_t quota_ok, inout sf_set_t set,
      inout way_vec_t touched_bits, output expect_t result);
    cl_t          requester;
    tag_t         tag;
    logic         hit;
    way_t         hit_way;
    sf_entry_t    entry;
    cl_vec_t      holders;
    cl_vec_t      others;
    cl_vec_t      owner_bit;
    logic         owner_present;
    int unsigned  entry_class;
    logic         write;
    logic         allocate;
    logic         install;
    sf_entry_t    new_entry;
    sf_entry_t    unique_requester;
    sf_decision_t dec;
    way_t         way;

    requester = op.cluster;
    tag       = line_tag(op.line);
    hit       = 1'b0;
    hit_way   = '0;
    for (int w = 0; w < SF_WAYS; w++) begin
      if (set[w].state != SF_INV && set[w].tag == tag) begin
        hit     = 1'b1;
        hit_way = way_t'(w);
      end
    end
    entry         = hit ? set[hit_way] : '0;
    holders       = hit ? holders_of(entry) : '0;
    others        = holders & ~bit_of(requester);
    owner_bit     = bit_of(entry.owner) & others;
    owner_present = hit && owned_of(entry) && holders[entry.owner];

    if (lost_index(op.line) >= 0) entry_class = CLASS_POISONED;
    else if (!hit) entry_class = CLASS_INV;
    else if (poisoned_of(entry)) entry_class = CLASS_POISONED;
    else if (entry.state == SF_SC) entry_class = CLASS_SC;
    else if (entry.owner == requester)
      entry_class = (entry.state == SF_UQ) ? CLASS_UQ_OWN : CLASS_OW_OWN;
    else entry_class = (entry.state == SF_UQ) ? CLASS_UQ_OTHER : CLASS_OW_OTHER;

    cell_count[op.req_op][entry_class]++;
    if (lost_index(op.line) >= 0) lost_hit_count++;

    // Stale bits and UQ(R) make a read or upgrade see the INV column.
    if (entry_class == CLASS_UQ_OWN && op.req_op inside {REQ_READ_SHARED, REQ_READ_UNIQUE,
                                                          REQ_UPGRADE})
      entry_class = CLASS_INV;
    if (entry_class == CLASS_SC && others == '0 && op.req_op inside {REQ_READ_SHARED, REQ_READ_UNIQUE})
      entry_class = CLASS_INV;
    if (entry_class == CLASS_SC && others == '0 && op.req_op == REQ_UPGRADE && !holders[requester])
      entry_class = CLASS_INV;

    unique_requester   = make_entry(SF_UQ, tag, bit_of(requester), requester);
    write              = 1'b0;
    allocate           = 1'b0;
    install            = 1'b0;
    new_entry          = entry;
    dec                = '0;
    dec.result         = DEC_GO;
    dec.resp           = RESP_COMP;
    dec.grant          = GRANT_I;
    dec.grant_if_dirty = GRANT_I;
    dec.data_source    = entry.owner;

    case (op.req_op)
      REQ_READ_SHARED: begin
        dec.resp = RESP_DATA;
        case (entry_class)
          CLASS_INV: begin
            allocate = !hit;
            write = 1'b1;
            new_entry = unique_requester;
            dec.mem_read = 1'b1;
            dec.grant = GRANT_UC;
            dec.grant_if_dirty = GRANT_UC;
          end
          CLASS_SC: begin
            write = 1'b1;
            new_entry = make_entry(SF_SC, tag, others | bit_of(requester), '0);
            dec.mem_read = 1'b1;
            dec.grant = GRANT_SC;
            dec.grant_if_dirty = GRANT_SC;
          end
          CLASS_UQ_OTHER, CLASS_OW_OTHER: begin
            write = 1'b1;
            new_entry = make_entry(SF_OW, tag, holders | bit_of(requester), entry.owner);
            dec.snp_op = SNP_SHARED;
            dec.snp_targets = owner_bit;
            dec.mem_read_on_miss = entry_class == CLASS_UQ_OTHER;
            dec.grant = GRANT_SC;
            dec.grant_if_dirty = GRANT_SC;
            dec.data_expected = 1'b1;
          end
          CLASS_OW_OWN: begin
            dec.result = DEC_ERROR;
            dec.err    = ERR_ILLEGAL;
          end
          default: begin
            dec.result = DEC_ERROR;
            dec.err    = ERR_POISON;
          end
        endcase
      end

      REQ_READ_UNIQUE, REQ_UPGRADE: begin
        dec.resp = RESP_DATA;
        case (entry_class)
          CLASS_INV: begin
            allocate = !hit;
            write = 1'b1;
            new_entry = unique_requester;
            dec.mem_read = 1'b1;
            dec.grant = GRANT_UC;
            dec.grant_if_dirty = GRANT_UC;
          end
          CLASS_SC: begin
            write = 1'b1;
            new_entry = unique_requester;
            dec.snp_op = SNP_INVALID;
            dec.snp_targets = others;
            dec.grant = GRANT_UC;
            dec.grant_if_dirty = GRANT_UC;
            if (op.req_op == REQ_UPGRADE && holders[requester]) begin
              dec.resp = RESP_COMP;
            end else begin
              dec.mem_read = 1'b1;
            end
          end
          CLASS_UQ_OTHER: begin
            write = 1'b1;
            new_entry = unique_requester;
            dec.snp_op = SNP_UNIQUE;
            dec.snp_targets = owner_bit;
            dec.mem_read_on_miss = 1'b1;
            dec.grant = GRANT_UC;
            dec.grant_if_dirty = GRANT_UD;
            dec.data_expected = 1'b1;
          end
          CLASS_OW_OTHER: begin
            write = 1'b1;
            new_entry = unique_requester;
            dec.snp_op = SNP_UNIQUE;
            dec.snp_targets = others;
            dec.grant = GRANT_UD;
            dec.grant_if_dirty = GRANT_UD;
            dec.data_expected = 1'b1;
          end
          CLASS_OW_OWN: begin
            if (op.req_op == REQ_UPGRADE) begin
              write = 1'b1;
              new_entry = unique_requester;
              dec.snp_op = SNP_INVALID;
              dec.snp_targets = others;
              dec.resp = RESP_COMP;
              dec.grant = GRANT_UD;
              dec.grant_if_dirty = GRANT_UD;
            end else begin
              dec.result = DEC_ERROR;
              dec.err    = ERR_ILLEGAL;
            end
          end
          default: begin
            dec.result = DEC_ERROR;
            dec.err    = ERR_POISON;
          end
        endcase
      end

      REQ_WRITE_BACK: begin
        dec.resp = RESP_GRANT;
        dec.data_expected = 1'b1;
        dec.data_source = requester;
        if (entry_class == CLASS_UQ_OWN || entry_class == CLASS_OW_OWN) begin
          write = 1'b1;
          dec.wb_write = 1'b1;
          new_entry = (entry_class == CLASS_OW_OWN && others != '0) ?
              make_entry(SF_SC, tag, others, '0) : invalid_of(tag);
        end
      end

      REQ_EVICT: begin
        case (entry_class)
          CLASS_OW_OWN: begin
            dec.result = DEC_ERROR;
            dec.err    = ERR_ILLEGAL;
          end
          CLASS_UQ_OWN: begin
            write = 1'b1;
            new_entry = invalid_of(tag);
          end
          CLASS_SC: begin
            write = 1'b1;
            new_entry = (others == '0) ? invalid_of(tag) : make_entry(SF_SC, tag, others, '0);
          end
          CLASS_OW_OTHER: begin
            write = 1'b1;
            new_entry = make_entry(SF_OW, tag, others, entry.owner);
          end
          CLASS_POISONED: begin
            if (entry.state == SF_OW) begin
              write = 1'b1;
              new_entry = make_entry(SF_OW, tag, others, entry.owner);
            end
          end
          default: ;
        endcase
      end

      REQ_CLEAN_SHARED: begin
        case (entry_class)
          CLASS_POISONED: begin
            dec.result = DEC_ERROR;
            dec.err    = ERR_POISON;
          end
          CLASS_UQ_OTHER, CLASS_OW_OTHER, CLASS_UQ_OWN, CLASS_OW_OWN: begin
            dec.snp_op = SNP_CLEAN_SHARED;
            dec.snp_targets = bit_of(entry.owner) & holders;
            dec.data_expected = 1'b1;
            dec.wb_write = 1'b1;
            if (entry_class inside {CLASS_OW_OTHER, CLASS_OW_OWN}) begin
              write = 1'b1;
              new_entry = make_entry(SF_SC, tag, holders, '0);
            end
          end
          default: ;
        endcase
      end

      REQ_CLEAN_INVALID: begin
        case (entry_class)
          CLASS_POISONED: begin
            dec.result = DEC_ERROR;
            dec.err    = ERR_POISON;
          end
          CLASS_INV: ;
          CLASS_SC: begin
            write = 1'b1;
            new_entry = invalid_of(tag);
            dec.snp_op = SNP_INVALID;
            dec.snp_targets = holders;
          end
          default: begin
            write = 1'b1;
            new_entry = invalid_of(tag);
            dec.snp_op = SNP_CLEAN_INVALID;
            dec.snp_targets = holders;
            dec.data_expected = 1'b1;
            dec.wb_write = 1'b1;
          end
        endcase
      end

      default: begin
        if (hit) begin
          write = 1'b1;
          new_entry = invalid_of(tag);
          dec.snp_op = SNP_INVALID;
          dec.snp_targets = holders;
        end
      end
    endcase

    result           = blank_expect();
    result.dec_valid = 1'b1;
    way              = hit_way;

    // A request of a fenced cluster is discarded at its lookup.
    if (fen_all_fenced[requester]) begin
      dec.result = DEC_DONE;
      dec.err    = ERR_NONE;
    end else if (claimed) begin
      dec.result = DEC_RETRY;
      dec.err    = ERR_NONE;
    end else if (dec.result == DEC_GO && allocate) begin
      logic        found;
      way_t        victim;
      logic        set_full;
      int unsigned tier;
      logic        internal_ok;
      logic        move_found;
      way_t        move_way;
      logic        pinned_poisoned;
      choose_victim(set, touched_bits, pinned, found, victim, set_full, tier);
      movable_way(set, pinned, move_found, move_way);
      pinned_poisoned = 1'b0;
      for (int w = 0; w < SF_WAYS; w++) begin
        if (pinned[w] && poisoned_of(set[w])) pinned_poisoned = 1'b1;
      end
      tier_count[tier]++;
      way = victim;
      internal_ok = int_valid && (holders_of(set[victim]) & ~quota_ok) == '0;
      if (!found && move_found && lost_count() < LOST_ENTRIES) begin
        // A poisoned way moves into the lost-line table and is taken.
        way = move_way;
        internal_ok = int_valid && (holders_of(set[move_way]) & ~quota_ok) == '0;
        if (holders_of(set[move_way]) != '0 && !internal_ok) begin
          dec.result = DEC_PARK;
        end else begin
          install = 1'b1;
          result.moved = 1'b1;
          result.moved_line = '{
              line: {set[move_way].tag, line_set(op.line)},
              owner: set[move_way].owner
          };
          result.backinv_valid = holders_of(set[move_way]) != '0;
        end
      end else if (!found) begin
        if (move_found) lost_full_count++;
        dec.result = (set_full && !pinned_poisoned) ? DEC_ERROR : DEC_PARK;
        dec.err    = (set_full && !pinned_poisoned) ? ERR_SET_FULL : ERR_NONE;
      end else if (owned_of(set[victim])) begin
        dec.result = DEC_PARK;
        result.backinv_valid = internal_ok;
        result.victim_owned = 1'b1;
      end else if (set[victim].state == SF_SC && holders_of(set[victim]) != '0) begin
        dec.result = internal_ok ? DEC_GO : DEC_PARK;
        install = internal_ok;
        result.backinv_valid = internal_ok;
      end else begin
        install = 1'b1;
      end
      if (result.backinv_valid) begin
        result.backinv.trk_idx = int_idx;
        result.backinv.line    = {set[way].tag, line_set(op.line)};
        result.backinv.set     = line_set(op.line);
        result.backinv.way     = way;
        result.backinv.holders = holders_of(set[way]);
        result.backinv.state   = result.moved ? SF_SC : set[way].state;
        result.backinv.owner   = set[way].owner;
      end
      if ((install || result.backinv_valid) && !result.moved) begin
        model_round = victim + way_t'(1);
      end
    end

    // Non-go answers change nothing and carry no actions.
    dec.trk_idx       = op.trk_idx;
    dec.kind          = OP_LOOKUP;
    dec.set           = line_set(op.line);
    dec.tag           = tag;
    dec.way           = way;
    dec.wr_pending    = write_pending(op.line);
    dec.owner_present = owner_present;
    dec.owner         = entry.owner;
    dec.holders       = holders;
    dec.old_state     = hit ? entry.state : SF_INV;
    if (dec.result != DEC_GO) begin
      dec.snp_targets      = '0;
      dec.mem_read         = 1'b0;
      dec.mem_read_on_miss = 1'b0;
      dec.resp             = RESP_NONE;
      dec.grant            = GRANT_I;
      dec.grant_if_dirty   = GRANT_I;
      dec.data_expected    = 1'b0;
      dec.wb_write         = 1'b0;
    end else begin
      result.has_way   = hit || install;
      result.installed = install;
      if (write && result.has_way) begin
        set[way] = new_entry;
      end
      if (result.has_way) begin
        touched_bits = touched(touched_bits, way);
      end
    end
    result.dec          = dec;
    result.mem_rd_valid = dec.result == DEC_GO && dec.mem_read;

    // Table writes of the lookup
    if (dec.result == DEC_GO && result.moved) begin
      lost_insert(result.moved_line);
      lookup_move_count++;
    end
    if (dec.result == DEC_GO && op.req_op == REQ_MAKE_INVALID && lost_index(op.line) >= 0) begin
      lost_valid[lost_index(op.line)] = 1'b0;
    end
  endfunction

  // ==========================================================================
  // Other op models
  // ==========================================================================

  function automatic void model_update(input sf_op_t op, inout sf_set_t set,
                                       inout way_vec_t touched_bits, output expect_t result);
    sf_entry_t  entry;
    sf_entry_t  changed;
    sf_update_t change;
    logic       owner_fenced;
    entry = set[op.way];
    change = op.update;
    changed = entry;
    changed.presence = holders_of(entry) & ~change.clear;
    if (change.set_state) changed.state = change.state;
    if (change.set_owner) changed.owner = change.owner;
    if (change.add) changed.presence = changed.presence | bit_of(change.add_cluster);
    // A line owned by a fenced cluster stays poisoned even where the change
    // that made that cluster the owner arrives after the fence.
    owner_fenced = (changed.state == SF_UQ || changed.state == SF_OW) &&
        fen_all_fenced[changed.owner] && !change.clear[changed.owner];
    if (change.poison) begin
      changed.state    = (changed.state == SF_OW) ? SF_OW : SF_UQ;
      changed.presence = changed.presence & ~bit_of(changed.owner);
    end else begin
      changed = normalized(changed, (poisoned_of(entry) && !change.set_state) || owner_fenced);
    end
    set[op.way]              = changed;
    touched_bits             = touched(touched_bits, op.way);
    result                   = blank_expect();
    result.dec_valid         = 1'b1;
    result.dec.trk_idx       = op.trk_idx;
    result.dec.kind          = OP_UPDATE;
    result.dec.result        = DEC_DONE;
    result.dec.set           = line_set(op.line);
    result.dec.tag           = line_tag(op.line);
    result.dec.way           = op.way;
    result.dec.owner_present = owned_of(entry) && !poisoned_of(entry);
    result.dec.owner         = entry.owner;
    result.dec.holders       = holders_of(entry);
    result.dec.old_state     = entry.state;
  endfunction

  function automatic void model_walk(input sf_op_t op, inout sf_set_t set, output expect_t result);
    for (int w = 0; w < SF_WAYS; w++) begin
      sf_entry_t entry;
      logic      exempt;
      entry = set[w];
      exempt = poisoned_of(entry) ||
          (op.update.poison && owned_of(entry) && op.fence_mask[entry.owner]);
      entry.presence = holders_of(entry) & ~op.fence_mask;
      set[w] = normalized(entry, exempt);
    end
    result          = blank_expect();
    result.walk_ack = 1'b1;
  endfunction

  function automatic void model_clear(input sf_op_t op, inout sf_set_t set, output expect_t result);
    for (int w = 0; w < SF_WAYS; w++) begin
      sf_entry_t entry;
      logic      exempt;
      entry = set[w];
      exempt = poisoned_of(entry);
      entry.presence = holders_of(entry) & ~op.scrub_clear[w];
      set[w] = normalized(entry, exempt);
    end
    result             = blank_expect();
    result.dec_valid   = 1'b1;
    result.dec.trk_idx = op.trk_idx;
    result.dec.kind    = OP_SCRUB_CLEAR;
    result.dec.result  = DEC_DONE;
  endfunction

  function automatic void model_probe(input sf_op_t op, input way_vec_t pinned, input logic claimed,
                                      input logic int_valid, input trk_t int_idx,
                                      input cl_vec_t quota_ok, inout sf_set_t set,
                                      inout way_vec_t touched_bits, output expect_t result);
    cl_vec_t all_holders;
    logic    move_found;
    way_t    move_way;
    cl_vec_t move_holders;
    result = blank_expect();
    all_holders = '0;
    result.scrub.trk_idx = int_idx;
    result.scrub.set = line_set(op.line);
    for (int w = 0; w < SF_WAYS; w++) begin
      logic query;
      query = set[w].state != SF_INV && !pinned[w] && !poisoned_of(set[w]) &&
          holders_of(set[w]) != '0;
      result.scrub.query[w] = query;
      result.scrub.tags[w] = set[w].tag;
      result.scrub.holders[w] = query ? holders_of(set[w]) : '0;
      if (query) all_holders = all_holders | holders_of(set[w]);
    end
    movable_way(set, pinned, move_found, move_way);
    move_holders = holders_of(set[move_way]);
    result.moved = !claimed && move_found && lost_count() < LOST_ENTRIES - LOST_RESERVE &&
        (move_holders == '0 || (int_valid && (move_holders & ~quota_ok) == '0));
    result.scrub_valid = int_valid && !claimed && !(result.moved && move_holders != '0) &&
        (all_holders & ~quota_ok) == '0;
    result.deferred = !result.scrub_valid;
    if (result.moved) begin
      result.moved_line = '{
          line: {set[move_way].tag, line_set(op.line)},
          owner: set[move_way].owner
      };
      if (move_holders != '0) begin
        result.backinv_valid   = 1'b1;
        result.backinv.trk_idx = int_idx;
        result.backinv.line    = result.moved_line.line;
        result.backinv.set     = line_set(op.line);
        result.backinv.way     = move_way;
        result.backinv.holders = move_holders;
        result.backinv.state   = SF_SC;
        result.backinv.owner   = set[move_way].owner;
      end
      result.dec.way = move_way;
      set[move_way]  = invalid_of(set[move_way].tag);
      lost_insert(result.moved_line);
      probe_move_count++;
    end
    if (result.scrub_valid) touched_bits = '0;
  endfunction

  // ==========================================================================
  // Checks
  // ==========================================================================

  function automatic void fail(input string what);
    errors++;
    if (errors <= 20) begin
      $error("tb_cghn_sf: cycle %0d: %s", cycle, what);
    end
  endfunction

  function automatic void compare_decision(input expect_t want, input sf_op_t op);
    sf_decision_t got;
    sf_decision_t exp;
    got = sf_trk_dec;
    exp = want.dec;
    if (sf_trk_dec_valid !== want.dec_valid) begin
      fail($sformatf("decision valid %0b, expected %0b", sf_trk_dec_valid, want.dec_valid));
      return;
    end
    if (!want.dec_valid) return;
    if (got.trk_idx !== exp.trk_idx || got.kind !== exp.kind || got.result !== exp.result)
      fail($sformatf(
           "kind %0d op %0d: result %s, expected %s",
           op.kind,
           op.req_op,
           got.result.name(),
           exp.result.name()
           ));
    if (exp.kind == OP_SCRUB_CLEAR) return;
    if (got.err !== exp.err) fail($sformatf("err %0d, expected %0d", got.err, exp.err));
    if (got.set !== exp.set || got.tag !== exp.tag) fail("set or tag");
    if (exp.kind == OP_LOOKUP && exp.result == DEC_GO && got.way_valid !== want.has_way)
      fail($sformatf("way valid %0b, expected %0b", got.way_valid, want.has_way));
    if ((want.has_way || exp.kind == OP_UPDATE) && got.way !== exp.way)
      fail($sformatf("way %0d, expected %0d", got.way, exp.way));
    if (got.holders !== exp.holders || got.old_state !== exp.old_state ||
        got.owner_present !== exp.owner_present)
      fail("old entry fields");
    if (exp.owner_present && got.owner !== exp.owner) fail("owner");
    if (exp.kind != OP_LOOKUP) return;
    if (got.wr_pending !== exp.wr_pending) fail("wr_pending");
    if (got.snp_targets !== exp.snp_targets)
      fail($sformatf(
           "op %0d: snoop targets %b, expected %b", op.req_op, got.snp_targets, exp.snp_targets));
    if (exp.snp_targets != '0 && got.snp_op !== exp.snp_op)
      fail($sformatf("op %0d: snoop op %0d, expected %0d", op.req_op, got.snp_op, exp.snp_op));
    if (got.mem_read !== exp.mem_read || got.mem_read_on_miss !== exp.mem_read_on_miss)
      fail($sformatf(
           "op %0d: memory read %0b/%0b, expected %0b/%0b",
           op.req_op,
           got.mem_read,
           got.mem_read_on_miss,
           exp.mem_read,
           exp.mem_read_on_miss
           ));
    if (got.resp !== exp.resp || got.grant !== exp.grant ||
        got.grant_if_dirty !== exp.grant_if_dirty)
      fail($sformatf(
           "op %0d: response %0d grant %0d/%0d, expected %0d %0d/%0d",
           op.req_op,
           got.resp,
           got.grant,
           got.grant_if_dirty,
           exp.resp,
           exp.grant,
           exp.grant_if_dirty
           ));
    if (got.data_expected !== exp.data_expected || got.wb_write !== exp.wb_write)
      fail($sformatf(
           "op %0d: data expected %0b wb %0b, expected %0b %0b",
           op.req_op,
           got.data_expected,
           got.wb_write,
           exp.data_expected,
           exp.wb_write
           ));
    if (exp.data_expected && got.data_source !== exp.data_source) fail("data source");
  endfunction

  function automatic void compare_memory_read(input expect_t want, input sf_op_t op);
    if (sf_mem_rd_valid !== want.mem_rd_valid) begin
      fail($sformatf("memory read valid %0b, expected %0b", sf_mem_rd_valid, want.mem_rd_valid));
    end else if (want.mem_rd_valid &&
                 (sf_mem_rd.trk_idx !== op.trk_idx || sf_mem_rd.line !== op.line)) begin
      fail("memory read fields");
    end
  endfunction

  // Everything but the memory read leaves from the decision register.
  function automatic void compare_outputs(input expect_t want, input sf_op_t op);
    compare_decision(want, op);
    if (sf_trk_backinv_valid !== want.backinv_valid) begin
      fail($sformatf(
           "back-invalidation valid %0b, expected %0b", sf_trk_backinv_valid, want.backinv_valid));
    end else if (want.backinv_valid && sf_trk_backinv !== want.backinv) begin
      fail("back-invalidation fields");
    end
    if (sf_reg_backinv_event !== want.backinv_valid) fail("back-invalidation event");
    if (sf_scr_scrub_valid !== want.scrub_valid || sf_scr_deferred !== want.deferred) begin
      fail($sformatf(
           "scrub %0b deferred %0b, expected %0b %0b",
           sf_scr_scrub_valid,
           sf_scr_deferred,
           want.scrub_valid,
           want.deferred
           ));
    end else if (want.scrub_valid && sf_scr_scrub !== want.scrub) begin
      fail("scrub fields");
    end
    if (sf_fen_walk_ack !== want.walk_ack) fail("walk ack");
  endfunction

  // ==========================================================================
  // Decide-stage check of the oldest op in the pipe
  // ==========================================================================

  function automatic logic in_window(history_t entry, int unsigned issue_cycle, set_t set);
    return entry.decide_cycle >= issue_cycle && entry.set == set;
  endfunction

  // A victim, an installed way or a queried way is never one that a live
  // transaction holds, whether or not the tracker shows it yet.
  function automatic void check_held_ways(input set_t set, input expect_t want);
    for (int i = 0; i < LIVE_MAX; i++) begin
      if (live[i].valid && live[i].has_way && line_set(live[i].line) == set) begin
        if ((want.installed || want.backinv_valid) && want.dec.way == live[i].way)
          fail($sformatf("set %0d way %0d taken while a live transaction holds it", set, live[i].way
               ));
        if (want.scrub_valid && want.scrub.query[live[i].way])
          fail($sformatf(
               "set %0d way %0d queried while a live transaction holds it", set, live[i].way));
      end
    end
  endfunction

  // Results of the op decided in the previous cycle
  function automatic void registered_step();
    if (held_valid) begin
      compare_outputs(held_want, held_op);
    end else if (sf_trk_dec_valid || sf_trk_backinv_valid || sf_scr_scrub_valid ||
                 sf_scr_deferred || sf_fen_walk_ack || sf_reg_backinv_event) begin
      fail("registered output without an op decided in the previous cycle");
    end
    held_valid = 1'b0;
  endfunction

  function automatic void decide_step();
    pipe_t    item;
    set_t     set;
    way_vec_t pinned;
    logic     line_claimed;
    logic     set_claimed;
    logic     offer;
    expect_t  want;
    sf_set_t  set_value;
    way_vec_t touched_value;
    history_t record;
    logic     spawn;

    registered_step();
    spawn      = spawn_last;
    spawn_last = 1'b0;
    if (int'(sf_reg_lost_status.count) != lost_count())
      fail($sformatf(
           "lost-line table holds %0d, expected %0d", sf_reg_lost_status.count, lost_count()));
    if (pipe.size() == 0 || pipe[0].issue_cycle + 2 != cycle) begin
      if (sf_mem_rd_valid) fail("memory read without an op in the decide stage");
      return;
    end
    item         = pipe.pop_front();
    set          = line_set(item.op.line);

    // Older ops still in the pipe at issue
    pinned       = item.op.pinned;
    line_claimed = 1'b0;
    set_claimed  = 1'b0;
    foreach (history[i]) begin
      if (in_window(history[i], item.issue_cycle, set)) begin
        pinned = pinned | history[i].held;
        if (history[i].set_claim) set_claimed = 1'b1;
        if (history[i].victim_claim && history[i].victim_line == item.op.line) line_claimed = 1'b1;
      end
    end

    if (u_dut.set_in_d !== model_set[set]) fail($sformatf("set %0d read value", set));
    if (u_dut.touched_in_d !== model_touched[set])
      fail($sformatf("set %0d touched bits read", set));

    // The internal entry of a spawn in the decision register is still offered.
    offer         = trk_sf_int_valid && !spawn;
    set_value     = model_set[set];
    touched_value = model_touched[set];
    kind_count[item.op.kind]++;
    case (item.op.kind)
      OP_LOOKUP:
      model_lookup(item.op, pinned, line_claimed || set_claimed, offer, trk_sf_int_idx,
                   trk_sf_int_quota_ok, set_value, touched_value, want);
      OP_UPDATE: model_update(item.op, set_value, touched_value, want);
      OP_SCRUB_PROBE:
      model_probe(item.op, pinned, set_claimed, offer, trk_sf_int_idx, trk_sf_int_quota_ok,
                  set_value, touched_value, want);
      OP_SCRUB_CLEAR: model_clear(item.op, set_value, want);
      default: model_walk(item.op, set_value, want);
    endcase

    compare_memory_read(want, item.op);
    check_held_ways(set, want);
    if (u_dut.new_set_d !== set_value) fail($sformatf("set %0d written value", set));
    if (u_dut.new_touched_d !== touched_value) fail($sformatf("set %0d touched bits written", set));
    model_set[set]     = set_value;
    model_touched[set] = touched_value;
    held_valid         = 1'b1;
    held_want          = want;
    held_op            = item.op;
    spawn_last         = want.backinv_valid || want.scrub_valid;

    if (item.checked_result && (want.dec.result !== item.wanted_result ||
                                want.dec.err !== item.wanted_err)) begin
      fail($sformatf(
           "directed op on set %0d: result %s err %0d, wanted %s err %0d",
           set,
           want.dec.result.name(),
           want.dec.err,
           item.wanted_result.name(),
           item.wanted_err
           ));
    end
    if (item.wanted_way >= 0) begin
      order_checks++;
      if (int'(want.dec.way) != item.wanted_way)
        fail($sformatf(
             "directed victim on set %0d: way %0d, wanted %0d", set, want.dec.way, item.wanted_way
             ));
    end

    if (item.op.kind == OP_LOOKUP) result_count[want.dec.result]++;
    if (want.backinv_valid) backinv_count++;
    if (want.scrub_valid) scrub_count++;
    if (want.deferred) deferred_count++;

    record.decide_cycle = cycle;
    record.set          = set;
    record.held         = '0;
    if (item.op.kind == OP_LOOKUP && (want.has_way || want.backinv_valid))
      record.held = way_vec_t'(1) << want.dec.way;
    record.victim_claim = want.backinv_valid || want.moved;
    record.victim_line  = want.moved ? want.moved_line.line : want.backinv.line;
    record.set_claim    = want.scrub_valid;
    history.push_back(record);
    while (history.size() > 4) void'(history.pop_front());

    tracker_after_decide(item, want);
  endfunction

  // ==========================================================================
  // Tracker model: live transactions, pinned ways and line locks
  // ==========================================================================

  function automatic int free_live();
    for (int i = 0; i < LIVE_MAX; i++) begin
      if (!live[i].valid) return i;
    end
    return -1;
  endfunction

  function automatic void tracker_after_decide(input pipe_t item, input expect_t want);
    int slot;
    if (!tracking) return;
    if (item.live_index >= 0) begin
      live[item.live_index].updates_in_pipe--;
      if (live[item.live_index].retire_after_update && live[item.live_index].updates_in_pipe == 0)
        live[item.live_index].valid = 1'b0;
    end
    if (item.op.kind == OP_LOOKUP && want.dec.result == DEC_GO && want.has_way && $urandom_range(
            0, 1
        ) == 0) begin
      slot = free_live();
      if (slot >= 0) begin
        live[slot]               = '{default: '0};
        live[slot].valid         = 1'b1;
        live[slot].kind          = LIVE_LOOKUP;
        live[slot].visible_cycle = cycle + 2;
        live[slot].line          = item.op.line;
        live[slot].way           = want.dec.way;
        live[slot].has_way       = 1'b1;
      end
    end
    if (want.backinv_valid) begin
      slot = free_live();
      if (slot < 0) slot = 0;
      live[slot]               = '{default: '0};
      live[slot].valid         = 1'b1;
      live[slot].kind          = LIVE_BACKINV;
      live[slot].visible_cycle = cycle + 2;
      live[slot].line          = want.backinv.line;
      live[slot].way           = want.backinv.way;
      live[slot].has_way       = 1'b1;
      live[slot].owned_victim  = want.victim_owned;
    end
    if (want.scrub_valid) begin
      slot = free_live();
      if (slot < 0) slot = 0;
      live[slot] = '{default: '0};
      live[slot].valid = 1'b1;
      live[slot].kind = LIVE_SCRUB;
      live[slot].visible_cycle = cycle + 2;
      live[slot].line = line_t'(want.scrub.set);
      for (int w = 0; w < SF_WAYS; w++) live[slot].scrub_holders[w] = want.scrub.holders[w];
    end
  endfunction

  // The tracker shows a decision from the second cycle after the decide
  // cycle, because the decision leaves from a register.
  function automatic logic live_shown(int index);
    return live[index].valid && live[index].visible_cycle <= cycle;
  endfunction

  function automatic way_vec_t live_pins(set_t set);
    way_vec_t pins;
    pins = '0;
    for (int i = 0; i < LIVE_MAX; i++) begin
      if (live_shown(i) && live[i].has_way && line_set(live[i].line) == set)
        pins[live[i].way] = 1'b1;
    end
    return pins;
  endfunction

  function automatic logic line_locked(line_t line);
    for (int i = 0; i < LIVE_MAX; i++) begin
      if (live[i].valid && live[i].kind != LIVE_SCRUB && live[i].line == line) return 1'b1;
      if (live[i].valid && live[i].kind == LIVE_SCRUB && set_t'(live[i].line) == line_set(line))
        return 1'b1;
    end
    foreach (pipe[i]) begin
      if (pipe[i].op.kind == OP_LOOKUP && pipe[i].op.line == line) return 1'b1;
    end
    return 1'b0;
  endfunction

  // ==========================================================================
  // Op generation
  // ==========================================================================

  function automatic sf_op_t blank_op();
    sf_op_t op;
    op = '0;
    op.trk_idx = trk_t'($urandom());
    return op;
  endfunction

  // Half the requests come from two clusters so that owners ask again.
  function automatic cl_t random_cluster();
    cl_t cluster;
    for (int tries = 0; tries < 16; tries++) begin
      cluster = cl_t
          '(($urandom_range(0, 1) == 0) ? $urandom_range(0, 1) : $urandom_range(0, N_CLUSTERS - 1));
      if (!fen_all_fenced[cluster]) return cluster;
    end
    return cluster;
  endfunction

  function automatic req_op_e random_req_op();
    int unsigned pick;
    pick = $urandom_range(0, 99);
    if (pick < 22) return REQ_READ_SHARED;
    if (pick < 40) return REQ_READ_UNIQUE;
    if (pick < 50) return REQ_UPGRADE;
    if (pick < 62) return REQ_WRITE_BACK;
    if (pick < 72) return REQ_EVICT;
    if (pick < 81) return REQ_CLEAN_SHARED;
    if (pick < 90) return REQ_CLEAN_INVALID;
    return REQ_MAKE_INVALID;
  endfunction

  // Pick an op for one of the ready banks, or none.
  task automatic random_op(output logic valid, output sf_op_t op, output int live_index);
    int unsigned pick;
    set_t        set;
    valid      = 1'b0;
    op         = blank_op();
    live_index = -1;
    pick       = $urandom_range(0, 99);
    set        = set_pool[($urandom_range(0, 99)<60)?0 : $urandom_range(0, SET_POOL-1)];
    if (!sf_trk_bank_ready[set_bank(set)] || $urandom_range(0, 9) == 0) return;

    if (pick < 70) begin
      tag_t tag;
      tag = tag_t'($urandom_range(1, TAG_POOL));
      op.kind    = OP_LOOKUP;
      op.line    = {tag, set};
      op.cluster = random_cluster();
      op.req_op  = random_req_op();
      op.pinned  = live_pins(set);
      if (line_locked(op.line)) return;
      valid = 1'b1;
    end else if (pick < 86) begin
      int index;
      index = $urandom_range(0, LIVE_MAX - 1);
      if (!live_shown(
              index
          ) || live[index].retire_after_update || !live[index].has_way ||
              !sf_trk_bank_ready[set_bank(
              line_set(live[index].line)
          )])
        return;
      op.kind = OP_UPDATE;
      op.line = live[index].line;
      op.way  = live[index].way;
      if (live[index].kind == LIVE_BACKINV) begin
        live[index].retire_after_update = 1'b1;
        if (!live[index].owned_victim) begin
          live[index].valid = 1'b0;
          return;
        end
        if ($urandom_range(0, 3) == 0) begin
          op.update.poison = 1'b1;
          update_poison_count++;
        end else begin
          op.update.clear = '1;
        end
      end else begin
        op.update.clear       = cl_vec_t'($urandom()) & cl_vec_t'($urandom());
        op.update.set_state   = $urandom_range(0, 5) == 0;
        op.update.state       = sf_state_e'($urandom_range(0, 3));
        op.update.set_owner   = $urandom_range(0, 5) == 0;
        op.update.owner       = random_cluster();
        op.update.add         = $urandom_range(0, 3) == 0;
        op.update.add_cluster = random_cluster();
        op.update.poison      = $urandom_range(0, 15) == 0;
        if (op.update.poison) update_poison_count++;
        live[index].retire_after_update = $urandom_range(0, 1) == 0;
      end
      live[index].updates_in_pipe++;
      live_index = index;
      valid = 1'b1;
    end else if (pick < 91) begin
      op.kind = OP_SCRUB_PROBE;
      op.line = line_t'(set);
      op.pinned = live_pins(set);
      valid = 1'b1;
    end else if (pick < 95) begin
      int index;
      index = $urandom_range(0, LIVE_MAX - 1);
      if (!live_shown(
              index
          ) || live[index].kind != LIVE_SCRUB || !sf_trk_bank_ready[set_bank(
              set_t'(live[index].line)
          )])
        return;
      op.kind = OP_SCRUB_CLEAR;
      op.line = live[index].line;
      for (int w = 0; w < SF_WAYS; w++)
      op.scrub_clear[w] = live[index].scrub_holders[w] & cl_vec_t'($urandom());
      live[index].valid = 1'b0;
      valid = 1'b1;
    end else if (pick < 97) begin
      op.kind = OP_FENCE_WALK;
      op.line = line_t'(set);
      op.fence_mask = bit_of(cl_t'($urandom_range(0, N_CLUSTERS - 1)));
      op.update.poison = $urandom_range(0, 1) == 0;
      valid = 1'b1;
    end else begin
      // Retire a live lookup without an update.
      int index;
      index = $urandom_range(0, LIVE_MAX - 1);
      if (live[index].valid && live[index].kind == LIVE_LOOKUP && live[index].updates_in_pipe == 0)
        live[index].valid = 1'b0;
    end
  endtask

  // ==========================================================================
  // Cycle
  // ==========================================================================

  function automatic void issue(input logic valid, input sf_op_t op, input int live_index,
                                input logic checked, input dec_result_e wanted_result,
                                input err_e wanted_err);
    pipe_t item;
    trk_sf_op_valid = valid;
    trk_sf_op       = op;
    if (valid) begin
      bank_t bank;
      bank = set_bank(line_set(op.line));
      slot_count[{bank_valid_at[0]&&bank_at[0]==bank, bank_valid_at[1]&&bank_at[1]==bank}]++;
      bypass_count[{
        bank_valid_at[0]&&set_at[0]==line_set(op.line),
        bank_valid_at[1]&&set_at[1]==line_set(op.line)
      }]++;
      if (bank_valid_at[2] && bank_at[2] == bank) fail("issue into a bank with a write due");
      item.op             = op;
      item.issue_cycle    = cycle;
      item.live_index     = live_index;
      item.checked_result = checked;
      item.wanted_result  = wanted_result;
      item.wanted_err     = wanted_err;
      item.wanted_way     = wanted_way_next;
      wanted_way_next     = -1;
      pipe.push_back(item);
      issued++;
    end
    bank_at[2]       = bank_at[1];
    bank_valid_at[2] = bank_valid_at[1];
    bank_at[1]       = bank_at[0];
    bank_valid_at[1] = bank_valid_at[0];
    set_at[1]        = set_at[0];
    bank_at[0]       = set_bank(line_set(op.line));
    bank_valid_at[0] = valid;
    set_at[0]        = line_set(op.line);
  endfunction

  // Inputs change at the falling edge; the decide stage is checked once
  // they settle, before the rising edge.
  task automatic next_cycle();
    @(negedge clk);
    cycle++;
  endtask

  // A register clear of the cycle acts on the table as it was before the
  // cycle's own move.
  function automatic void lost_clear_pick();
    int index;
    reg_sf_lost_clear_valid = tracking && $urandom_range(0, 15) == 0;
    index = $urandom_range(0, LOST_ENTRIES - 1);
    reg_sf_lost_clear_line = ($urandom_range(0, 1) == 0 && lost_valid[index]) ?
        lost_entry[index].line : line_t'($urandom());
    reg_sf_lost_select = lost_select_t'($urandom_range(0, LOST_ENTRIES - 1));
    reg_sf_lost_copy = tracking && $urandom_range(0, 3) == 0;
    for (int i = 0; i < LOST_ENTRIES; i++) begin
      lost_cleared[i] = reg_sf_lost_clear_valid && lost_valid[i] && lost_seen[i] &&
          lost_entry[i].line == reg_sf_lost_clear_line;
      lost_copied[i] = reg_sf_lost_copy && lost_valid[i] && int'(reg_sf_lost_select) == i;
    end
  endfunction

  // Every directed step calls finish_cycle, and Verilator copies a task's
  // body into each call, so the model runs from class functions, which it
  // compiles once.
  class cycle_steps;

    static function void drive(input logic valid, input sf_op_t op, input int live_index,
                               input logic checked, input dec_result_e wanted_result,
                               input err_e wanted_err);
      fen_all_fenced = fenced_next;
      issue(valid, op, live_index, checked, wanted_result, wanted_err);
      trk_sf_int_valid = $urandom_range(0, 9) != 0 && free_live() >= 0;
      trk_sf_int_idx = trk_t'($urandom());
      trk_sf_int_quota_ok = ($urandom_range(0, 7) == 0) ?
          ~bit_of(cl_t'($urandom_range(0, N_CLUSTERS - 1))) : '1;
      lost_clear_pick();
      if (offer_forced >= 0) begin
        trk_sf_int_valid    = offer_forced != 0;
        trk_sf_int_quota_ok = '1;
      end
    endfunction

    static function void settle();
      decide_step();
      for (int i = 0; i < LOST_ENTRIES; i++) begin
        if (lost_copied[i]) lost_seen[i] = 1'b1;
        if (lost_cleared[i]) begin
          lost_valid[i] = 1'b0;
          lost_seen[i]  = 1'b0;
        end
      end
    endfunction

  endclass

  task automatic finish_cycle(input logic valid, input sf_op_t op, input int live_index,
                              input logic checked, input dec_result_e wanted_result,
                              input err_e wanted_err);
    cycle_steps::drive(valid, op, live_index, checked, wanted_result, wanted_err);
    #1;
    cycle_steps::settle();
  endtask

  task automatic idle(input int unsigned cycles);
    for (int i = 0; i < cycles; i++) begin
      next_cycle();
      finish_cycle(1'b0, blank_op(), -1, 1'b0, DEC_GO, ERR_NONE);
    end
  endtask

  // Directed op: waits for its bank and checks the result when asked.
  task automatic directed(input sf_op_t op, input logic checked, input dec_result_e wanted_result,
                          input err_e wanted_err);
    next_cycle();
    while (!sf_trk_bank_ready[set_bank(
        line_set(op.line)
    )]) begin
      finish_cycle(1'b0, blank_op(), -1, 1'b0, DEC_GO, ERR_NONE);
      next_cycle();
    end
    finish_cycle(1'b1, op, -1, checked, wanted_result, wanted_err);
  endtask

  task automatic lookup(input set_t set, input tag_t tag, input cl_t cluster, input req_op_e req_op,
                        input way_vec_t pinned, input logic checked,
                        input dec_result_e wanted_result, input err_e wanted_err);
    sf_op_t op;
    op         = blank_op();
    op.kind    = OP_LOOKUP;
    op.line    = {tag, set};
    op.cluster = cluster;
    op.req_op  = req_op;
    op.pinned  = pinned;
    directed(op, checked, wanted_result, wanted_err);
  endtask

  task automatic walk(input set_t set, input cl_vec_t mask, input logic poison);
    sf_op_t op;
    op               = blank_op();
    op.kind          = OP_FENCE_WALK;
    op.line          = line_t'(set);
    op.fence_mask    = mask;
    op.update.poison = poison;
    directed(op, 1'b0, DEC_GO, ERR_NONE);
  endtask

  // ==========================================================================
  // Directed sequences
  // ==========================================================================

  task automatic directed_all_poisoned();
    set_t     set;
    cl_t      fenced_cluster;
    cl_t      healthy;
    way_vec_t freed;
    set            = set_pool[SET_POOL-1];
    fenced_cluster = cl_t'(N_CLUSTERS - 1);
    healthy        = '0;
    // Fill every way with a line unique to one cluster, back to back.
    for (int w = 0; w < SF_WAYS; w++) begin
      lookup(set, tag_t'(100 + w), fenced_cluster, REQ_READ_UNIQUE, '0, 1'b1, DEC_GO, ERR_NONE);
    end
    idle(3);
    // Fence the owner: every entry reads as poisoned, then the walk writes it.
    fenced_next = bit_of(fenced_cluster);
    lookup(set, tag_t'(100), healthy, REQ_READ_SHARED, '0, 1'b1, DEC_ERROR, ERR_POISON);
    walk(set, bit_of(fenced_cluster), 1'b1);
    // No victim: the lowest unpinned poisoned way moves into the lost-line
    // table and the miss takes it.
    lookup(set, tag_t'(200), healthy, REQ_READ_SHARED, ~(way_vec_t'(1) << model_way(
           line_of(set, 101))), 1'b1, DEC_GO, ERR_NONE);
    idle(3);
    lookup(set, tag_t'(101), healthy, REQ_READ_SHARED, '0, 1'b1, DEC_ERROR, ERR_POISON);
    lookup(set, tag_t'(101), healthy, REQ_EVICT, '0, 1'b1, DEC_GO, ERR_NONE);
    lookup(set, tag_t'(101), healthy, REQ_CLEAN_SHARED, '0, 1'b1, DEC_ERROR, ERR_POISON);
    // MakeInvalid clears the poison and frees the way.
    lookup(set, tag_t'(102), healthy, REQ_MAKE_INVALID, '0, 1'b1, DEC_GO, ERR_NONE);
    idle(3);
    freed = way_vec_t'(1) << model_way(line_of(set, 102));
    lookup(set, tag_t'(201), healthy, REQ_READ_SHARED, freed, 1'b1, DEC_PARK, ERR_NONE);
    lookup(set, tag_t'(201), healthy, REQ_READ_SHARED, '0, 1'b1, DEC_GO, ERR_NONE);
    // Both healthy ways are pinned, one by the back-invalidation above, so a
    // poisoned way moves into the lost-line table instead of the miss waiting.
    lookup(set, tag_t'(202), healthy, REQ_READ_SHARED, freed, 1'b1, DEC_GO, ERR_NONE);
    // MakeInvalid of a lost line takes it out of the table, and the line is
    // then a plain miss.
    lookup(set, tag_t'(101), healthy, REQ_MAKE_INVALID, '0, 1'b1, DEC_GO, ERR_NONE);
    idle(3);
    if (lost_index({tag_t'(101), set}) >= 0) fail("MakeInvalid left the lost line in the table");
    idle(3);
    fenced_next = '0;
    walk(set, bit_of(fenced_cluster), 1'b1);
    idle(3);
  endtask

  // Fill the lost-line table from fully poisoned sets until a miss gets
  // error 10, then free one entry.
  task automatic directed_lost_table();
    cl_t fenced_cluster;
    cl_t healthy;
    int    room;
    line_t moved;
    set_t  sets[LOST_ENTRIES+1];
    fenced_cluster = cl_t'(N_CLUSTERS - 1);
    healthy        = '0;
    room           = LOST_ENTRIES - lost_count();
    $display("tb_cghn_sf: lost-line table test with %0d free entries", room);
    for (int i = 0; i <= room; i++) begin
      sets[i] = set_t'(SF_SETS - 1 - 2 * i);
      for (int w = 0; w < SF_WAYS; w++) begin
        lookup(sets[i], tag_t'(300 + w), fenced_cluster, REQ_READ_UNIQUE, '0, 1'b1, DEC_GO,
               ERR_NONE);
      end
    end
    idle(3);
    fenced_next = bit_of(fenced_cluster);
    idle(1);
    for (int i = 0; i < room; i++) begin
      lookup(sets[i], tag_t'(400), healthy, REQ_READ_SHARED, '0, 1'b1, DEC_GO, ERR_NONE);
    end
    idle(3);
    if (sf_reg_lost_status.count != LOST_COUNT_W'(LOST_ENTRIES) || !sf_reg_lost_status.full)
      fail("lost-line table not full after one move per set");
    lookup(sets[room], tag_t'(400), healthy, REQ_READ_SHARED, '0, 1'b1, DEC_ERROR, ERR_SET_FULL);
    // A pinned poisoned way waits rather than failing.
    lookup(sets[room], tag_t'(400), healthy, REQ_READ_SHARED, way_vec_t'(1), 1'b1, DEC_PARK,
           ERR_NONE);  // MakeInvalid of the line that moved out of the first set frees an entry.
    moved = '0;
    for (int i = 0; i < LOST_ENTRIES; i++) begin
      if (lost_valid[i] && line_set(lost_entry[i].line) == sets[0]) moved = lost_entry[i].line;
    end
    lookup(sets[0], line_tag(moved), healthy, REQ_MAKE_INVALID, '0, 1'b1, DEC_GO, ERR_NONE);
    idle(3);
    lookup(sets[room], tag_t'(400), healthy, REQ_READ_SHARED, '0, 1'b1, DEC_GO, ERR_NONE);
    idle(3);
    fenced_next = '0;
    for (int i = 0; i <= room; i++) walk(sets[i], bit_of(fenced_cluster), 1'b1);
    idle(3);
  endtask

  // Lookups of a fenced cluster's requests: a hit, a miss in a set of owned
  // lines and a write-back are all discarded and change nothing.
  task automatic directed_fenced_requester();
    set_t set;
    cl_t  fenced_cluster;
    cl_t  healthy;
    set            = set_t'(SF_SETS / 4 + 11);
    fenced_cluster = cl_t'(N_CLUSTERS - 1);
    healthy        = '0;
    for (int w = 0; w < SF_WAYS; w++) begin
      lookup(set, tag_t'(700 + w), healthy, REQ_READ_UNIQUE, '0, 1'b1, DEC_GO, ERR_NONE);
    end
    lookup(set, tag_t'(700), fenced_cluster, REQ_READ_SHARED, '0, 1'b1, DEC_GO, ERR_NONE);
    idle(3);
    fenced_next = bit_of(fenced_cluster);
    lookup(set, tag_t'(701), fenced_cluster, REQ_MAKE_INVALID, '0, 1'b1, DEC_DONE, ERR_NONE);
    lookup(set, tag_t'(700), fenced_cluster, REQ_READ_UNIQUE, '0, 1'b1, DEC_DONE, ERR_NONE);
    lookup(set, tag_t'(720), fenced_cluster, REQ_READ_UNIQUE, '0, 1'b1, DEC_DONE, ERR_NONE);
    lookup(set, tag_t'(721), fenced_cluster, REQ_CLEAN_INVALID, '0, 1'b1, DEC_DONE, ERR_NONE);
    lookup(set, tag_t'(702), fenced_cluster, REQ_WRITE_BACK, '0, 1'b1, DEC_DONE, ERR_NONE);
    // The healthy cluster still owns its lines, and its own miss goes ahead.
    lookup(set, tag_t'(701), healthy, REQ_CLEAN_SHARED, '0, 1'b1, DEC_GO, ERR_NONE);
    lookup(set, tag_t'(722), healthy, REQ_READ_SHARED, '0, 1'b1, DEC_PARK, ERR_NONE);
    idle(3);
    walk(set, bit_of(fenced_cluster), 1'b1);
    idle(3);
    fenced_next = '0;
    idle(3);
  endtask

  task automatic directed_bypass_and_victims();
    set_t set;
    set = set_pool[0];
    // Back-to-back ops on one set: every op sees the one before it.
    for (int w = 0; w < SF_WAYS; w++) begin
      lookup(set, tag_t'(1 + w), cl_t'(w % N_CLUSTERS), REQ_READ_SHARED, '0, 1'b1, DEC_GO,
             ERR_NONE);
    end
    lookup(set, tag_t'(1), cl_t'(1 % N_CLUSTERS), REQ_READ_SHARED, '0, 1'b0, DEC_GO, ERR_NONE);
    lookup(set, tag_t'(1), cl_t'(1 % N_CLUSTERS), REQ_READ_UNIQUE, '0, 1'b0, DEC_GO, ERR_NONE);
    lookup(set, tag_t'(2), cl_t'(0), REQ_READ_UNIQUE, '0, 1'b0, DEC_GO, ERR_NONE);
    // A full set: the next misses pick victims in order and spawn
    // back-invalidations.
    for (int i = 0; i < 2 * SF_WAYS; i++) begin
      lookup(set, tag_t'(TAG_POOL + 1 + i), cl_t'(i % N_CLUSTERS), REQ_READ_SHARED, '0, 1'b0,
             DEC_GO, ERR_NONE);
    end
    idle(4);
  endtask

  function automatic way_t model_way(line_t line);
    for (int w = 0; w < SF_WAYS; w++) begin
      if (model_set[line_set(line)][w].tag == line_tag(line)) return way_t'(w);
    end
    return '0;
  endfunction

  // One line per cell, built from its own set: A owns, B shares, C cleans.
  task automatic directed_table_sweep();
    cl_t    owner;
    cl_t    sharer;
    cl_t    cleaner;
    sf_op_t op;
    owner   = cl_t'(0);
    sharer  = cl_t'(1);
    cleaner = cl_t'(N_CLUSTERS - 1);
    for (int r = 0; r < 8; r++) begin
      for (int c = 0; c < CLASSES; c++) begin
        set_t set;
        tag_t tag;
        cl_t  requester;
        set = set_t'((SF_SETS / 2 + r * CLASSES + c) % SF_SETS);
        tag = tag_t'(500 + r);
        requester = (c == CLASS_UQ_OWN || c == CLASS_OW_OWN) ? owner : sharer;
        if (c != CLASS_INV) begin
          lookup(set, tag, owner, REQ_READ_UNIQUE, '0, 1'b0, DEC_GO, ERR_NONE);
        end
        if (c == CLASS_SC || c == CLASS_OW_OTHER || c == CLASS_OW_OWN) begin
          lookup(set, tag, sharer, REQ_READ_SHARED, '0, 1'b0, DEC_GO, ERR_NONE);
        end
        if (c == CLASS_SC) begin
          lookup(set, tag, cleaner, REQ_CLEAN_SHARED, '0, 1'b0, DEC_GO, ERR_NONE);
        end
        if (c == CLASS_POISONED) begin
          idle(3);
          op               = blank_op();
          op.kind          = OP_UPDATE;
          op.line          = {tag, set};
          op.way           = model_way(op.line);
          op.update.poison = 1'b1;
          directed(op, 1'b0, DEC_DONE, ERR_NONE);
        end
        lookup(set, tag, requester, req_op_e'(r), '0, 1'b0, DEC_GO, ERR_NONE);
      end
    end

    // Stale bit: R is the only holder of an SC line and reads it again.
    for (int r = 0; r < 3; r++) begin
      set_t set;
      tag_t tag;
      set = set_t'((SF_SETS / 2 + 8 * CLASSES + r) % SF_SETS);
      tag = tag_t'(600 + r);
      lookup(set, tag, owner, REQ_READ_UNIQUE, '0, 1'b0, DEC_GO, ERR_NONE);
      lookup(set, tag, sharer, REQ_READ_SHARED, '0, 1'b0, DEC_GO, ERR_NONE);
      lookup(set, tag, cleaner, REQ_CLEAN_SHARED, '0, 1'b0, DEC_GO, ERR_NONE);
      lookup(set, tag, owner, REQ_EVICT, '0, 1'b0, DEC_GO, ERR_NONE);
      lookup(set, tag, sharer, req_op_e'(r), '0, 1'b1, DEC_GO, ERR_NONE);
    end
    idle(4);
  endtask

  task automatic directed_owned_lines();
    set_t set;
    sf_op_t op;
    req_op_e owner_ops[8];
    set = set_pool[2];
    owner_ops = '{
        REQ_READ_SHARED,
        REQ_READ_UNIQUE,
        REQ_UPGRADE,
        REQ_WRITE_BACK,
        REQ_EVICT,
        REQ_CLEAN_SHARED,
        REQ_CLEAN_INVALID,
        REQ_MAKE_INVALID
    };
    // Every way OW(0) with cluster 1 sharing, then the owner's own requests
    for (int w = 0; w < SF_WAYS; w++) begin
      lookup(set, tag_t'(300 + w), cl_t'(0), REQ_READ_UNIQUE, '0, 1'b1, DEC_GO, ERR_NONE);
      lookup(set, tag_t'(300 + w), cl_t'(1), REQ_READ_SHARED, '0, 1'b1, DEC_GO, ERR_NONE);
    end
    lookup(set, tag_t'(300), cl_t'(N_CLUSTERS - 1), REQ_WRITE_BACK, '0, 1'b1, DEC_GO, ERR_NONE);
    for (int i = 0; i < 8; i++) begin
      lookup(set, tag_t'(300 + (i % SF_WAYS)), cl_t'(0), owner_ops[i], '0, 1'b0, DEC_GO, ERR_NONE);
    end
    // The write-back left SC(1): shared-line cells from another cluster
    lookup(set, tag_t'(303), cl_t'(2 % N_CLUSTERS), REQ_CLEAN_SHARED, '0, 1'b1, DEC_GO, ERR_NONE);
    lookup(set, tag_t'(303), cl_t'(2 % N_CLUSTERS), REQ_READ_SHARED, '0, 1'b1, DEC_GO, ERR_NONE);
    lookup(set, tag_t'(303), cl_t'(2 % N_CLUSTERS), REQ_WRITE_BACK, '0, 1'b1, DEC_GO, ERR_NONE);
    lookup(set, tag_t'(303), cl_t'(2 % N_CLUSTERS), REQ_EVICT, '0, 1'b1, DEC_GO, ERR_NONE);
    lookup(set, tag_t'(303), cl_t'(0), REQ_CLEAN_INVALID, '0, 1'b1, DEC_GO, ERR_NONE);
    // Rebuild, clear the ages with a probe, and miss: the victim is a
    // not-recently-used OW way.
    for (int w = 0; w < SF_WAYS; w++) begin
      lookup(set, tag_t'(300 + w), cl_t'(0), REQ_READ_UNIQUE, '0, 1'b0, DEC_GO, ERR_NONE);
      lookup(set, tag_t'(300 + w), cl_t'(1), REQ_READ_SHARED, '0, 1'b0, DEC_GO, ERR_NONE);
    end
    op      = blank_op();
    op.kind = OP_SCRUB_PROBE;
    op.line = line_t'(set);
    directed(op, 1'b0, DEC_GO, ERR_NONE);
    idle(3);
    lookup(set, tag_t'(400), cl_t'(2 % N_CLUSTERS), REQ_READ_SHARED, '0, 1'b1, DEC_PARK, ERR_NONE);
    idle(4);

    // A set full of SC lines: the miss takes a not-recently-used SC way.
    set = set_pool[3];
    for (int w = 0; w < SF_WAYS; w++) begin
      lookup(set, tag_t'(700 + w), cl_t'(0), REQ_READ_UNIQUE, '0, 1'b0, DEC_GO, ERR_NONE);
      lookup(set, tag_t'(700 + w), cl_t'(1), REQ_READ_SHARED, '0, 1'b0, DEC_GO, ERR_NONE);
      lookup(set, tag_t'(700 + w), cl_t'(N_CLUSTERS - 1), REQ_CLEAN_SHARED, '0, 1'b0, DEC_GO,
             ERR_NONE);
    end
    op      = blank_op();
    op.kind = OP_SCRUB_PROBE;
    op.line = line_t'(set);
    directed(op, 1'b0, DEC_GO, ERR_NONE);
    idle(3);
    lookup(set, tag_t'(800), cl_t'(2 % N_CLUSTERS), REQ_READ_SHARED, '0, 1'b0, DEC_GO, ERR_NONE);
    idle(4);
  endtask

  // First way from the round-robin pointer in a mask
  function automatic int next_round_way(way_vec_t mask);
    for (int step = 0; step < SF_WAYS; step++) begin
      int w;
      w = (int'(model_round) + step) % SF_WAYS;
      if (mask[w]) return w;
    end
    return -1;
  endfunction

  function automatic line_t line_of(set_t set, int unsigned tag);
    return {tag_t'(tag), set};
  endfunction

  task automatic probe(input set_t set);
    sf_op_t op;
    op      = blank_op();
    op.kind = OP_SCRUB_PROBE;
    op.line = line_t'(set);
    directed(op, 1'b0, DEC_GO, ERR_NONE);
    idle(3);
  endtask

  // Victim groups in order: free, untouched SC, UQ and OW, touched SC, any.
  // Each directed miss names the way it must take.
  task automatic directed_victim_order();
    set_t     set;
    way_vec_t pins;
    way_vec_t sc_ways;
    int       way_p;
    cl_t      cleaner;
    sf_op_t   op;
    cleaner      = cl_t'(N_CLUSTERS - 1);
    offer_forced = 1;

    // Every way UQ(0), then lines 0 and 1 SC and line 2 OW
    set          = set_pool[4];
    for (int w = 0; w < SF_WAYS; w++) begin
      lookup(set, tag_t'(900 + w), cl_t'(0), REQ_READ_UNIQUE, '0, 1'b1, DEC_GO, ERR_NONE);
    end
    for (int l = 0; l < 2; l++) begin
      lookup(set, tag_t'(900 + l), cl_t'(1), REQ_READ_SHARED, '0, 1'b1, DEC_GO, ERR_NONE);
      lookup(set, tag_t'(900 + l), cleaner, REQ_CLEAN_SHARED, '0, 1'b1, DEC_GO, ERR_NONE);
    end
    lookup(set, tag_t'(902), cl_t'(1), REQ_READ_SHARED, '0, 1'b1, DEC_GO, ERR_NONE);
    idle(3);

    // A sent probe clears every touched bit, and a hit sets one again.
    probe(set);
    lookup(set, tag_t'(900), cl_t'(2 % N_CLUSTERS), REQ_READ_SHARED, '0, 1'b1, DEC_GO, ERR_NONE);
    idle(3);

    // Untouched SC first
    wanted_way_next = model_way(line_of(set, 901));
    lookup(set, tag_t'(950), cl_t'(3 % N_CLUSTERS), REQ_READ_SHARED, '0, 1'b1, DEC_GO, ERR_NONE);
    idle(3);

    // Untouched UQ before touched SC, once the other UQ lines are hit again
    for (int l = 4; l < SF_WAYS; l++) begin
      lookup(set, tag_t'(900 + l), cl_t'(0), REQ_READ_UNIQUE, '0, 1'b1, DEC_GO, ERR_NONE);
    end
    idle(3);
    wanted_way_next = model_way(line_of(set, 903));
    lookup(set, tag_t'(951), cl_t'(3 % N_CLUSTERS), REQ_READ_SHARED, '0, 1'b1, DEC_PARK, ERR_NONE);
    idle(3);

    // Untouched OW next, with the UQ victim held by its back-invalidation
    pins = way_vec_t'(1) << model_way(line_of(set, 903));
    wanted_way_next = model_way(line_of(set, 902));
    lookup(set, tag_t'(951), cl_t'(3 % N_CLUSTERS), REQ_READ_SHARED, pins, 1'b1, DEC_PARK,
           ERR_NONE);
    idle(3);

    // Touched SC before touched UQ and OW
    pins = pins | (way_vec_t'(1) << model_way(line_of(set, 902)));
    wanted_way_next = model_way(line_of(set, 900));
    lookup(set, tag_t'(951), cl_t'(3 % N_CLUSTERS), REQ_READ_SHARED, pins, 1'b1, DEC_GO, ERR_NONE);
    idle(3);

    // Only touched owned lines are left: round-robin order from the pointer
    wanted_way_next = next_round_way(~pins);
    lookup(set, tag_t'(952), cl_t'(3 % N_CLUSTERS), REQ_READ_SHARED, pins, 1'b1, DEC_PARK,
           ERR_NONE);
    idle(3);

    // A set of touched SC lines
    set = set_pool[1];
    for (int w = 0; w < SF_WAYS; w++) begin
      lookup(set, tag_t'(1000 + w), cl_t'(0), REQ_READ_UNIQUE, '0, 1'b1, DEC_GO, ERR_NONE);
      lookup(set, tag_t'(1000 + w), cl_t'(1), REQ_READ_SHARED, '0, 1'b1, DEC_GO, ERR_NONE);
      lookup(set, tag_t'(1000 + w), cleaner, REQ_CLEAN_SHARED, '0, 1'b1, DEC_GO, ERR_NONE);
    end
    idle(3);

    // A deferred probe keeps the touched bits, so the miss takes the way at
    // the pointer.
    offer_forced = 0;
    probe(set);
    offer_forced = 1;
    wanted_way_next = next_round_way('1);
    lookup(set, tag_t'(1100), cl_t'(2 % N_CLUSTERS), REQ_READ_SHARED, '0, 1'b1, DEC_GO, ERR_NONE);
    idle(3);

    // After a sent probe, an update op touches the way at the pointer, so
    // the miss passes over it to the next untouched SC way.
    probe(set);
    way_p   = int'(model_round);
    op      = blank_op();
    op.kind = OP_UPDATE;
    op.line = {model_set[set][way_p].tag, set};
    op.way  = way_t'(way_p);
    directed(op, 1'b0, DEC_DONE, ERR_NONE);
    idle(3);
    sc_ways = '0;
    for (int w = 0; w < SF_WAYS; w++) begin
      sc_ways[w] = model_set[set][w].state == SF_SC && w != way_p;
    end
    wanted_way_next = next_round_way(sc_ways);
    lookup(set, tag_t'(1101), cl_t'(2 % N_CLUSTERS), REQ_READ_SHARED, '0, 1'b1, DEC_GO, ERR_NONE);
    idle(4);
    offer_forced = -1;
  endtask

  // ==========================================================================
  // Main
  // ==========================================================================

  initial begin
    sf_op_t op;
    logic   valid;
    int     live_index;
    logic   missing;

    void'($urandom(SEED));
    errors = 0;
    cycle = 0;
    issued = 0;
    model_round = '0;
    spawn_last = 1'b0;
    held_valid = 1'b0;
    offer_forced = -1;
    wanted_way_next = -1;
    order_checks = 0;
    for (int s = 0; s < SF_SETS; s++) begin
      model_set[s] = '0;
      model_touched[s] = '0;
    end
    for (int i = 0; i < LIVE_MAX; i++) live[i] = '{default: '0};
    for (int i = 0; i < 3; i++) begin
      bank_at[i] = '0;
      bank_valid_at[i] = 1'b0;
    end
    set_at[0] = '0;
    set_at[1] = '0;
    // Two sets share bank 0, the rest spread over the banks.
    for (int i = 0; i < SET_POOL; i++) begin
      set_pool[i] = set_t'((i * 5 + 4 * (i / 2) + 37) % SF_SETS);
    end
    set_pool[1] = set_t'((int'(set_pool[0]) + 4) % SF_SETS);
    trk_sf_op_valid = 1'b0;
    trk_sf_op = '0;
    trk_sf_int_valid = 1'b0;
    trk_sf_int_idx = '0;
    trk_sf_int_quota_ok = '1;
    fen_all_fenced = '0;
    fenced_next = '0;
    tracking = 1'b0;
    reg_sf_lost_clear_valid = 1'b0;
    reg_sf_lost_clear_line = '0;
    reg_sf_lost_select = '0;
    reg_sf_lost_copy = 1'b0;
    lookup_move_count = 0;
    probe_move_count = 0;
    lost_hit_count = 0;
    lost_full_count = 0;
    for (int i = 0; i < LOST_ENTRIES; i++) begin
      lost_valid[i]   = 1'b0;
      lost_entry[i]   = '0;
      lost_cleared[i] = 1'b0;
      lost_seen[i]    = 1'b0;
      lost_copied[i]  = 1'b0;
    end

    // Init walk: no bank is ready for exactly ROWS cycles.
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (int i = 0; i < ROWS - 1; i++) begin
      @(negedge clk);
      if (sf_all_init_done || sf_trk_bank_ready != '0) fail("ready during the init walk");
    end
    @(negedge clk);
    if (!sf_all_init_done || sf_trk_bank_ready != '1) fail("init walk did not end after ROWS");

    directed_bypass_and_victims();
    directed_all_poisoned();
    directed_lost_table();
    directed_owned_lines();
    directed_table_sweep();
    directed_victim_order();
    directed_fenced_requester();

    tracking = 1'b1;
    for (int i = 0; i < RANDOM_CYCLES; i++) begin
      if (i % 4000 == 1999) begin
        fenced_next = bit_of(cl_t'($urandom_range(0, N_CLUSTERS - 1)));
      end else if (i % 4000 == 2999) begin
        fenced_next = '0;
      end
      next_cycle();
      random_op(valid, op, live_index);
      finish_cycle(valid, op, live_index, 1'b0, DEC_GO, ERR_NONE);
    end
    idle(4);

    // Coverage of table cells, victim tiers, results and slot patterns
    missing = 1'b0;
    for (int r = 0; r < 8; r++) begin
      for (int c = 0; c < CLASSES; c++) begin
        if (cell_count[r][c] == 0) begin
          $display("tb_cghn_sf: table cell op %0d class %0d not reached", r, c);
          missing = 1'b1;
        end
      end
    end
    for (int t = 0; t < TIER_COUNT; t++)
    if (tier_count[t] == 0) begin
      $display("tb_cghn_sf: victim tier %0d not reached", t);
      missing = 1'b1;
    end
    for (int r = 0; r < 5; r++)
    if (result_count[r] == 0) begin
      $display("tb_cghn_sf: lookup result %0d not reached", r);
      missing = 1'b1;
    end
    for (int p = 0; p < 4; p++)
    if (slot_count[p] == 0 || bypass_count[p] == 0) begin
      $display("tb_cghn_sf: slot or bypass pattern %0d not reached", p);
      missing = 1'b1;
    end
    if (backinv_count == 0 || scrub_count == 0 || deferred_count == 0 || update_poison_count == 0)
      missing = 1'b1;
    if (order_checks != VICTIM_ORDER_CHECKS) begin
      $display("tb_cghn_sf: %0d directed victims checked, expected %0d", order_checks,
               VICTIM_ORDER_CHECKS);
      missing = 1'b1;
    end
    if (lookup_move_count == 0 || probe_move_count == 0 || lost_hit_count == 0 ||
        lost_full_count == 0) begin
      $display("tb_cghn_sf: lost-line moves %0d by lookups, %0d by probes, %0d hits, %0d full",
               lookup_move_count, probe_move_count, lost_hit_count, lost_full_count);
      missing = 1'b1;
    end
    if (missing) fail("coverage goals missed");

    $display("tb_cghn_sf: %0d ops, %0d back-invalidations, %0d scrubs, %0d deferred", issued,
             backinv_count, scrub_count, deferred_count);
    $display("tb_cghn_sf: results go %0d error %0d park %0d retry %0d discarded %0d",
             result_count[DEC_GO], result_count[DEC_ERROR], result_count[DEC_PARK],
             result_count[DEC_RETRY], result_count[DEC_DONE]);
    $display("tb_cghn_sf: lost-line moves %0d by lookups, %0d by probes, %0d hits",
             lookup_move_count, probe_move_count, lost_hit_count);
    $display("tb_cghn_sf: victim tiers %0d %0d %0d %0d %0d %0d none %0d, %0d directed victims",
             tier_count[0], tier_count[1], tier_count[2], tier_count[3], tier_count[4],
             tier_count[5], tier_count[6], order_checks);
    if (errors == 0) begin
      $display("PASS tb_cghn_sf");
    end else begin
      $display("FAIL tb_cghn_sf: %0d errors", errors);
    end
    $finish;
  end

endmodule
