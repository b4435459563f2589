// ============================================================================
// cghn_tests_tickprobe.svh : waits of one tick, their fence bits and lines
// ============================================================================

  // ==========================================================================
  // Settings
  // ==========================================================================

  // Timeouts of two waits, of three and the smallest
  localparam int TICKPROBE_TIMEOUT       = 64;
  localparam int TICKPROBE_TIMEOUT_THREE = 32;
  localparam int TICKPROBE_TIMEOUT_MIN   = 16;

  // Fixed memory latency
  localparam int TICKPROBE_MEMORY = 8;

  // Plan lead, stage margin and sample spacing
  localparam int TICKPROBE_LEAD         = 6;
  localparam int TICKPROBE_STAGE_MARGIN = 3;
  localparam int TICKPROBE_SPACING      = 3;

  // Lookup guard around a request trigger
  localparam int TICKPROBE_LOOKUP_GUARD = 12;

  // Latency guesses before the first sample
  localparam int TICKPROBE_PULSE_GUESS   = 3;
  localparam int TICKPROBE_RELEASE_GUESS = 2;

  localparam int TICKPROBE_START_LIMIT = 400;
  localparam int TICKPROBE_FENCE_LIMIT = 2000;
  localparam int TICKPROBE_ROUNDS_MAX  = 8;
  localparam int TICKPROBE_TRIES       = 2;

  localparam int TICKPROBE_FIRST_SET = 32;

  // Downstream channels of the credit pulses
  localparam int TICKPROBE_SNP      = 0;
  localparam int TICKPROBE_RSP      = 1;
  localparam int TICKPROBE_DAT      = 2;
  localparam int TICKPROBE_CHANNELS = 3;

  // ==========================================================================
  // Kinds of wait
  // ==========================================================================

  // F is the cluster that is fenced and H the one that reads F's lines.
  // Before a round F stops returning credits and spends those of the
  // channel that the wait needs. A staged message then waits for the
  // trigger, which F times, and the wait starts at a port event a fixed
  // number of cycles after it.
  //
  //   Kind             Staged                          Trigger        Start seen
  //   snoop answer     H reads F's dirty line          SNP credit     SNP to F
  //   CompAck          F reads a line                  2 DAT credits  CompData beat 0
  //   write-back data  -                               WriteBackFull  write grant
  //   snoop data       H reads F's dirty line          SRSP released  F's answer
  //   RSP credit       -                               refused REQ    the REQ flit
  //   DAT credit       F reads two lines               2 DAT credits  CompData beat 0
  //   SNP credit       H reads two lines that F owns   SNP credit     SNP to F
  //   CompAck at once  -                               F reads        CompData beat 0
  //   snoop at once    -                               H reads        SNP to F
  //
  // The credit kinds wait on the message that is left over, whose wait
  // restarts while the home holds the credit. The last two kinds send their
  // CompData and snoop as soon as they are ready, with no credit wait first.
  typedef enum int {
    TICKPROBE_SNOOP,
    TICKPROBE_COMP_ACK,
    TICKPROBE_WB_DATA,
    TICKPROBE_SNOOP_DATA,
    TICKPROBE_RSP_CREDIT,
    TICKPROBE_DAT_CREDIT,
    TICKPROBE_SNP_CREDIT,
    TICKPROBE_READ_ACK,
    TICKPROBE_SNOOP_NOW
  } tickprobe_kind_e;

  localparam int TICKPROBE_KINDS = 9;

  typedef struct {
    tickprobe_kind_e kind;
    int         slot;
    int         group;
    int         position;
    bit         slack;
  } tickprobe_spec_t;

  typedef struct {
    tickprobe_kind_e kind;
    int         slot;
    int         cluster;
    int         requester;
    line_key_t  line;
    line_key_t  other;
    line_key_t  spare;
    int         group;
    int         position;
    bit         slack;
    int         ticket;
    int         ticket_other;
    int         txid;
    int         txid_other;
    int         snoop_trk;
    int         fences;
    bit         hold_ack;
    bit         stripped;
    longint     plan_stage;
    longint     plan_trigger;
    longint     stage;
    longint     trigger;
    longint     target;
    longint     anchor;
  } tickprobe_wait_t;

  typedef struct {
    tickprobe_kind_e kind;
    longint     anchor;
    longint     fall;
  } tickprobe_sample_t;

  // ==========================================================================
  // State
  // ==========================================================================

  int           tickprobe_period = 8;
  int           tickprobe_helper = 0;
  int           tickprobe_lines = 0;
  int           tickprobe_round = 0;
  string        tickprobe_test = "";
  bit           tickprobe_monitor_on = 1'b0;
  longint       tickprobe_last_fall = -100000;

  // Stage and trigger latencies by kind
  int           tickprobe_stage_latency[TICKPROBE_KINDS];
  int           tickprobe_low[TICKPROBE_KINDS];
  int           tickprobe_high[TICKPROBE_KINDS];
  bit           tickprobe_seen[TICKPROBE_KINDS];

  longint       tickprobe_origin[TICKPROBE_KINDS];
  tickprobe_sample_t tickprobe_samples[$];
  tickprobe_wait_t   tickprobe_waits[$];
  string        tickprobe_failures[$];

  bit           tickprobe_fresh[N_CLUSTERS];
  longint       tickprobe_fence_cycle[N_CLUSTERS];
  longint       tickprobe_fall[N_CLUSTERS];
  bit           tickprobe_ack_high[N_CLUSTERS];

  // Credit pulse state
  int           tickprobe_give[N_CLUSTERS][TICKPROBE_CHANNELS];
  int           tickprobe_stash[N_CLUSTERS][TICKPROBE_CHANNELS];
  bit           tickprobe_armed[N_CLUSTERS][TICKPROBE_CHANNELS];
  bit           tickprobe_giving[N_CLUSTERS];
  longint       tickprobe_credit_cycle[N_CLUSTERS];

  // ==========================================================================
  // Credit pulses
  // ==========================================================================

  function automatic int tickprobe_owed(int cluster, int channel);
    case (channel)
      TICKPROBE_SNP: return cl[cluster].snp_owed;
      TICKPROBE_RSP: return cl[cluster].rsp_owed;
      default:  return cl[cluster].dat_owed;
    endcase
  endfunction

  function automatic void tickprobe_set_owed(int cluster, int channel, int count);
    case (channel)
      TICKPROBE_SNP: cl[cluster].snp_owed = count;
      TICKPROBE_RSP: cl[cluster].rsp_owed = count;
      default:  cl[cluster].dat_owed = count;
    endcase
  endfunction

  // The model returns one owed credit a channel in each step while
  // credit_pct is 100. For the next step the channels still to give keep
  // their counts and the others are set aside, and after it the pulses are
  // counted and the counts come back.
  function automatic void tickprobe_credit_step(int cluster);
    bit any;
    if (!tickprobe_giving[cluster]) return;
    if (tickprobe_credit_cycle[cluster] != cycle) begin
      tickprobe_credit_cycle[cluster] = cycle;
      for (int channel = 0; channel < TICKPROBE_CHANNELS; channel++) begin
        if (tickprobe_armed[cluster][channel]) tickprobe_give[cluster][channel]--;
        tickprobe_armed[cluster][channel] = 1'b0;
      end
    end
    any = 1'b0;
    for (int channel = 0; channel < TICKPROBE_CHANNELS; channel++) begin
      tickprobe_set_owed(cluster, channel, tickprobe_owed(cluster, channel) + tickprobe_stash[cluster][channel]);
      tickprobe_stash[cluster][channel] = 0;
      if (tickprobe_give[cluster][channel] > 0) any = 1'b1;
    end
    if (!any) begin
      cl[cluster].credit_pct = 0;
      tickprobe_giving[cluster]   = 1'b0;
      return;
    end
    for (int channel = 0; channel < TICKPROBE_CHANNELS; channel++) begin
      if (tickprobe_give[cluster][channel] > 0) begin
        if (tickprobe_owed(cluster, channel) == 0) begin
          fail($sformatf("cluster %0d owes no credit to give", cluster));
        end
        tickprobe_armed[cluster][channel] = 1'b1;
      end else begin
        tickprobe_stash[cluster][channel] = tickprobe_owed(cluster, channel);
        tickprobe_set_owed(cluster, channel, 0);
      end
    end
    cl[cluster].credit_pct = 100;
  endfunction

  function automatic void tickprobe_pulse(int cluster, int channel, int count);
    tickprobe_give[cluster][channel] += count;
    tickprobe_giving[cluster] = 1'b1;
    tickprobe_credit_step(cluster);
  endfunction

  // ==========================================================================
  // Port events
  // ==========================================================================

  function automatic void tickprobe_swap_lines(int i);
    line_key_t line;
    int        ticket;
    int        txid;
    line   = tickprobe_waits[i].line;
    ticket = tickprobe_waits[i].ticket;
    txid   = tickprobe_waits[i].txid;
    tickprobe_waits[i].line         = tickprobe_waits[i].other;
    tickprobe_waits[i].ticket       = tickprobe_waits[i].ticket_other;
    tickprobe_waits[i].txid         = tickprobe_waits[i].txid_other;
    tickprobe_waits[i].other        = line;
    tickprobe_waits[i].ticket_other = ticket;
    tickprobe_waits[i].txid_other   = txid;
  endfunction

  // The credit kinds keep the line of the message left waiting in line
  function automatic void tickprobe_observe(int i);
    int c;
    int r;
    c = tickprobe_waits[i].cluster;
    r = tickprobe_waits[i].requester;
    if (tickprobe_waits[i].anchor >= 0 || (tickprobe_waits[i].stage < 0 && tickprobe_waits[i].trigger < 0)) return;
    case (tickprobe_waits[i].kind)
      TICKPROBE_SNOOP, TICKPROBE_SNOOP_NOW: begin
        if (hn_cl_snp_valid[c] === 1'b1 &&
            line_of(hn_cl_snp_flit[c].addr) == tickprobe_waits[i].line) begin
          tickprobe_waits[i].snoop_trk = int'(hn_cl_snp_flit[c].trk_idx);
          tickprobe_waits[i].anchor    = cycle;
        end
      end
      TICKPROBE_SNOOP_DATA: begin
        if (tickprobe_waits[i].snoop_trk >= 0 && cl_hn_srsp_valid[c] === 1'b1 &&
            cl_hn_srsp_flit[c].op == SRSP_SNP_RESP_DATA &&
            int'(cl_hn_srsp_flit[c].trk_idx) == tickprobe_waits[i].snoop_trk) begin
          tickprobe_waits[i].anchor = cycle;
        end
        if (hn_cl_snp_valid[c] === 1'b1 &&
            line_of(hn_cl_snp_flit[c].addr) == tickprobe_waits[i].line) begin
          tickprobe_waits[i].snoop_trk = int'(hn_cl_snp_flit[c].trk_idx);
        end
      end
      TICKPROBE_COMP_ACK, TICKPROBE_READ_ACK: begin
        if (hn_cl_dat_valid[c] === 1'b1 && hn_cl_dat_flit[c].beat == 1'b0 &&
            int'(hn_cl_dat_flit[c].txn_id) == tickprobe_waits[i].txid) begin
          tickprobe_waits[i].anchor = cycle;
        end
      end
      TICKPROBE_WB_DATA: begin
        if (hn_cl_rsp_valid[c] === 1'b1 && hn_cl_rsp_flit[c].op == RSP_WR_GRANT &&
            int'(hn_cl_rsp_flit[c].txn_id) == tickprobe_waits[i].txid) begin
          tickprobe_waits[i].anchor = cycle;
        end
      end
      TICKPROBE_RSP_CREDIT: begin
        if (cl_hn_req_valid[r] === 1'b1 &&
            int'(cl_hn_req_flit[r].txn_id) == tickprobe_waits[i].txid) begin
          tickprobe_waits[i].anchor = cycle;
        end
      end
      TICKPROBE_DAT_CREDIT: begin
        if (hn_cl_dat_valid[c] === 1'b1 && hn_cl_dat_flit[c].beat == 1'b0 &&
            int'(hn_cl_dat_flit[c].txn_id) inside {tickprobe_waits[i].txid,
                                                    tickprobe_waits[i].txid_other}) begin
          if (int'(hn_cl_dat_flit[c].txn_id) == tickprobe_waits[i].txid) tickprobe_swap_lines(i);
          tickprobe_waits[i].anchor = cycle;
        end
      end
      default: begin
        if (hn_cl_snp_valid[c] === 1'b1 &&
            line_of(hn_cl_snp_flit[c].addr) inside {tickprobe_waits[i].line, tickprobe_waits[i].other}) begin
          if (line_of(hn_cl_snp_flit[c].addr) == tickprobe_waits[i].line) tickprobe_swap_lines(i);
          tickprobe_waits[i].anchor = cycle;
        end
      end
    endcase
  endfunction

  always @(posedge clk) begin
    if (tickprobe_monitor_on) begin
      foreach (tickprobe_waits[i]) tickprobe_observe(i);
      for (int c = 0; c < N_CLUSTERS; c++) begin
        if (tickprobe_ack_high[c] && hn_cl_coh_ack[c] !== 1'b1 && tickprobe_fall[c] < 0) tickprobe_fall[c] = cycle;
        tickprobe_ack_high[c] = hn_cl_coh_ack[c] === 1'b1;
      end
    end
  end

  // The CompAck of a kept read leaves the SRSP queue once the read is done,
  // and the SRSP credits come back for the other answers
  function automatic void tickprobe_strip(int i);
    int c;
    c = tickprobe_waits[i].cluster;
    if (!tickprobe_waits[i].hold_ack || tickprobe_waits[i].stripped || tickprobe_waits[i].ticket < 0) return;
    if (cl[c].fences != tickprobe_waits[i].fences) begin
      tickprobe_waits[i].stripped = 1'b1;
      return;
    end
    if (!cl[c].done(tickprobe_waits[i].ticket)) return;
    for (int k = cl[c].srsp_q.size() - 1; k >= 0; k--) begin
      if (cl[c].srsp_q[k].is_ack) cl[c].srsp_q.delete(k);
    end
    release_srsp(c);
    tickprobe_waits[i].stripped = 1'b1;
  endfunction

  always @(negedge clk) begin
    if (tickprobe_monitor_on) begin
      for (int c = 0; c < N_CLUSTERS; c++) tickprobe_credit_step(c);
      foreach (tickprobe_waits[i]) tickprobe_strip(i);
    end
  end

  // ==========================================================================
  // Helpers
  // ==========================================================================

  function automatic int tickprobe_bits(tickprobe_kind_e kind);
    case (kind)
      TICKPROBE_SNOOP, TICKPROBE_SNOOP_NOW:                   return LOG_WAIT_SNOOP;
      TICKPROBE_COMP_ACK, TICKPROBE_WB_DATA, TICKPROBE_SNOOP_DATA,
      TICKPROBE_READ_ACK:                                return LOG_WAIT_DATA;
      default:                                      return LOG_WAIT_CREDIT;
    endcase
  endfunction

  function automatic string tickprobe_name(tickprobe_kind_e kind);
    case (kind)
      TICKPROBE_SNOOP:      return "snoop answer";
      TICKPROBE_COMP_ACK:   return "CompAck";
      TICKPROBE_WB_DATA:    return "write-back data";
      TICKPROBE_SNOOP_DATA: return "snoop data";
      TICKPROBE_RSP_CREDIT: return "RSP credit";
      TICKPROBE_DAT_CREDIT: return "DAT credit";
      TICKPROBE_SNP_CREDIT: return "SNP credit";
      TICKPROBE_READ_ACK:   return "CompAck of CompData sent at once";
      default:         return "snoop answer of a snoop sent at once";
    endcase
  endfunction

  function automatic bit tickprobe_by_helper(tickprobe_kind_e kind);
    return kind inside {TICKPROBE_SNOOP, TICKPROBE_SNOOP_DATA, TICKPROBE_SNP_CREDIT, TICKPROBE_SNOOP_NOW};
  endfunction

  function automatic bit tickprobe_is_snoop(tickprobe_kind_e kind);
    return kind inside {TICKPROBE_SNOOP, TICKPROBE_SNOOP_NOW};
  endfunction

  // Request triggers
  function automatic bit tickprobe_by_request(tickprobe_kind_e kind);
    return kind inside {TICKPROBE_WB_DATA, TICKPROBE_RSP_CREDIT, TICKPROBE_READ_ACK, TICKPROBE_SNOOP_NOW};
  endfunction

  // Request triggers looked up in the snoop filter
  function automatic bit tickprobe_by_lookup(tickprobe_kind_e kind);
    return kind inside {TICKPROBE_WB_DATA, TICKPROBE_READ_ACK, TICKPROBE_SNOOP_NOW};
  endfunction

  // Requests of a stage
  function automatic int tickprobe_stage_requests(tickprobe_kind_e kind);
    if (tickprobe_by_request(kind)) return 0;
    return kind inside {TICKPROBE_DAT_CREDIT, TICKPROBE_SNP_CREDIT} ? 2 : 1;
  endfunction

  function automatic longint tickprobe_floor(longint value, longint period);
    if (value >= 0) return value / period;
    return -((-value + period - 1) / period);
  endfunction

  function automatic line_key_t tickprobe_new_line();
    tickprobe_lines++;
    return line_at(TICKPROBE_FIRST_SET + tickprobe_lines, 0);
  endfunction

  function automatic string tickprobe_entry_text(logic [31:0] word0, logic [31:0] word1);
    return $sformatf("[source %0d error %0d cluster %0d ident %h line %h]", word0[31:28],
                     word0[27:24], word0[23:20], word0[19:8], word1);
  endfunction

  function automatic string tickprobe_lines_text(line_key_t lines[$]);
    string text;
    text = "";
    foreach (lines[i]) text = {text, i == 0 ? "" : " or ", $sformatf("%h", 32'(lines[i]))};
    return text;
  endfunction

  // Group and position of a start
  function automatic longint tickprobe_group_of(tickprobe_kind_e kind, longint anchor);
    return tickprobe_floor(anchor - tickprobe_origin[kind], tickprobe_period);
  endfunction

  function automatic int tickprobe_position_of(tickprobe_kind_e kind, longint anchor);
    return int'(anchor - tickprobe_origin[kind] - tickprobe_period * tickprobe_group_of(kind, anchor));
  endfunction

  // Trigger to start, the longer one for the late positions of a group so
  // that a cycle of jitter keeps the start in its group
  function automatic int tickprobe_latency_at(tickprobe_kind_e kind, int position);
    return 2 * position < tickprobe_period ? tickprobe_low[kind] : tickprobe_high[kind];
  endfunction

  function automatic int tickprobe_stage_lead(tickprobe_kind_e kind);
    if (tickprobe_by_request(kind)) return 0;
    return tickprobe_stage_latency[kind] + TICKPROBE_STAGE_MARGIN;
  endfunction

  function automatic void tickprobe_note_latency(tickprobe_kind_e kind, int latency);
    if (!tickprobe_seen[kind] || latency < tickprobe_low[kind]) tickprobe_low[kind] = latency;
    if (!tickprobe_seen[kind] || latency > tickprobe_high[kind]) tickprobe_high[kind] = latency;
    tickprobe_seen[kind] = 1'b1;
  endfunction

  // ==========================================================================
  // Clusters
  // ==========================================================================

  function automatic void tickprobe_clear_pulses(int cluster);
    tickprobe_giving[cluster]       = 1'b0;
    tickprobe_credit_cycle[cluster] = -1;
    for (int channel = 0; channel < TICKPROBE_CHANNELS; channel++) begin
      tickprobe_give[cluster][channel]  = 0;
      tickprobe_stash[cluster][channel] = 0;
      tickprobe_armed[cluster][channel] = 1'b0;
    end
  endfunction

  // A cluster that may be fenced grants the fewest downstream credits that
  // it may: one snoop, one response and one CompData
  function automatic void tickprobe_victim_knobs(int cluster);
    cl[cluster].snp_credits       = 1;
    cl[cluster].rsp_credits       = 1;
    cl[cluster].dat_credits       = 2;
    cl[cluster].credit_pct        = 100;
    cl[cluster].snoop_delay_min   = 0;
    cl[cluster].snoop_delay_max   = 0;
    cl[cluster].missing_snoop_pct = 0;
    cl[cluster].missing_data_pct  = 0;
    held_srsp_credits[cluster]    = 0;
    held_wdat_credits[cluster]    = 0;
    tickprobe_clear_pulses(cluster);
  endfunction

  // Every cluster joins. The helper, if any, is never fenced.
  task automatic tickprobe_start(string name, int timeout, int helper);
    need_clusters(2);
    tickprobe_test   = name;
    tickprobe_helper = helper;
    tickprobe_period = timeout / 8;
    reg_write(REG_TIMEOUT, 32'(timeout));
    u_mem.fixed_latency = 1'b1;
    u_mem.fixed_cycles  = TICKPROBE_MEMORY;
    for (int c = 0; c < N_CLUSTERS; c++) begin
      tickprobe_fresh[c]       = c != helper;
      tickprobe_fence_cycle[c] = -1;
      tickprobe_fall[c]        = 0;
      tickprobe_clear_pulses(c);
      if (c != helper) tickprobe_victim_knobs(c);
    end
    for (int k = 0; k < TICKPROBE_KINDS; k++) begin
      tickprobe_seen[k] = 1'b0;
      tickprobe_low[k]  = k inside {TICKPROBE_SNOOP_DATA} ? TICKPROBE_RELEASE_GUESS : TICKPROBE_PULSE_GUESS;
      tickprobe_high[k] = tickprobe_low[k];
    end
    join_clusters(CL_ALL);
    for (int c = 0; c < N_CLUSTERS; c++) if (c != helper) spec_wait_credits(c);
    tickprobe_monitor_on = 1'b1;
  endtask

  task automatic tickprobe_rejoin(int cluster);
    tickprobe_victim_knobs(cluster);
    log_rejoin(cluster);
    spec_wait_credits(cluster);
    tickprobe_fresh[cluster] = 1'b1;
  endtask

  // Next cluster to fence
  task automatic tickprobe_take_victim(ref int taken[$], output int victim);
    victim = -1;
    for (int c = 0; c < N_CLUSTERS && victim < 0; c++) begin
      if (c != tickprobe_helper && !(c inside {taken}) && tickprobe_fresh[c]) victim = c;
    end
    if (victim < 0) begin
      for (int c = 0; c < N_CLUSTERS; c++) begin
        if (c == tickprobe_helper || (c inside {taken}) || tickprobe_fence_cycle[c] < 0) continue;
        if (victim < 0 || tickprobe_fence_cycle[c] < tickprobe_fence_cycle[victim]) victim = c;
      end
      if (victim < 0) begin
        fail("no cluster left to fence");
        return;
      end
      tickprobe_rejoin(victim);
    end
    tickprobe_fresh[victim] = 1'b0;
    taken.push_back(victim);
  endtask

  function automatic int tickprobe_room();
    int room;
    room = 0;
    for (int c = 0; c < N_CLUSTERS; c++) if (c != tickprobe_helper) room++;
    return room;
  endfunction

  // ==========================================================================
  // One wait
  // ==========================================================================

  function automatic tickprobe_wait_t tickprobe_new_wait(tickprobe_spec_t spec);
    tickprobe_wait_t w;
    w.kind         = spec.kind;
    w.slot         = spec.slot;
    w.cluster      = -1;
    w.requester    = -1;
    w.line         = tickprobe_new_line();
    w.other        = tickprobe_new_line();
    w.spare        = tickprobe_new_line();
    w.group        = spec.group;
    w.position     = spec.position;
    w.slack        = spec.slack;
    w.ticket       = -1;
    w.ticket_other = -1;
    w.txid         = -1;
    w.txid_other   = -1;
    w.snoop_trk    = -1;
    w.fences       = 0;
    w.hold_ack     = 1'b0;
    w.stripped     = 1'b0;
    w.plan_stage   = -1;
    w.plan_trigger = -1;
    w.stage        = -1;
    w.trigger      = -1;
    w.target       = -1;
    w.anchor       = -1;
    return w;
  endfunction

  function automatic void tickprobe_set_cluster(int i, int cluster);
    tickprobe_waits[i].cluster   = cluster;
    tickprobe_waits[i].requester = tickprobe_by_helper(tickprobe_waits[i].kind) ? tickprobe_helper : cluster;
    tickprobe_waits[i].fences    = cl[cluster].fences;
    if (tickprobe_waits[i].requester < 0) begin
      fail({"a ", tickprobe_name(tickprobe_waits[i].kind), " wait needs a cluster that reads F's lines"});
    end
  endfunction

  // Setup with credits flowing
  task automatic tickprobe_setup(int i);
    int c;
    c = tickprobe_waits[i].cluster;
    case (tickprobe_waits[i].kind)
      TICKPROBE_SNOOP: begin
        do_request(c, REQ_READ_UNIQUE, tickprobe_waits[i].line, END_DATA, GRANT_UC, 1'b1);
        do_request(c, REQ_READ_SHARED, tickprobe_waits[i].spare, END_DATA, GRANT_UC);
      end
      TICKPROBE_SNOOP_DATA, TICKPROBE_WB_DATA, TICKPROBE_SNOOP_NOW: begin
        do_request(c, REQ_READ_UNIQUE, tickprobe_waits[i].line, END_DATA, GRANT_UC, 1'b1);
      end
      TICKPROBE_SNP_CREDIT: begin
        do_request(c, REQ_READ_SHARED, tickprobe_waits[i].line, END_DATA, GRANT_UC);
        do_request(c, REQ_READ_SHARED, tickprobe_waits[i].other, END_DATA, GRANT_UC);
        do_request(c, REQ_READ_SHARED, tickprobe_waits[i].spare, END_DATA, GRANT_UC);
      end
      default: ;
    endcase
  endtask

  // Credits of the waited channel spent
  task automatic tickprobe_spend(int i);
    int c;
    c = tickprobe_waits[i].cluster;
    case (tickprobe_waits[i].kind)
      TICKPROBE_SNOOP, TICKPROBE_SNP_CREDIT: begin
        do_request(tickprobe_helper, REQ_READ_SHARED, tickprobe_waits[i].spare, END_DATA, GRANT_SC);
      end
      TICKPROBE_COMP_ACK, TICKPROBE_DAT_CREDIT: begin
        do_request(c, REQ_READ_SHARED, tickprobe_waits[i].spare, END_DATA, GRANT_UC);
      end
      TICKPROBE_RSP_CREDIT: do_request(c, REQ_EVICT, tickprobe_waits[i].spare, END_COMP);
      default: ;
    endcase
  endtask

  // What F keeps back
  function automatic void tickprobe_arm(int i);
    int c;
    c = tickprobe_waits[i].cluster;
    case (tickprobe_waits[i].kind)
      TICKPROBE_SNOOP, TICKPROBE_SNOOP_NOW: cl[c].missing_snoop_pct = 100;
      TICKPROBE_SNOOP_DATA:            cl[c].missing_data_pct = 100;
      TICKPROBE_COMP_ACK, TICKPROBE_READ_ACK: begin
        hold_srsp(c);
        tickprobe_waits[i].hold_ack = 1'b1;
      end
      TICKPROBE_WB_DATA:               hold_wdat(c);
      default: ;
    endcase
  endfunction

  // Staged messages
  function automatic void tickprobe_stage(int i, bit rehearsal);
    int c;
    int r;
    c = tickprobe_waits[i].cluster;
    r = tickprobe_waits[i].requester;
    case (tickprobe_waits[i].kind)
      TICKPROBE_SNOOP_DATA: begin
        if (!rehearsal) hold_srsp(c);
        tickprobe_waits[i].ticket = cl[r].read_shared(tickprobe_waits[i].line);
      end
      TICKPROBE_DAT_CREDIT, TICKPROBE_SNP_CREDIT: begin
        tickprobe_waits[i].ticket       = cl[r].read_shared(tickprobe_waits[i].line);
        tickprobe_waits[i].ticket_other = cl[r].read_shared(tickprobe_waits[i].other);
        tickprobe_waits[i].txid_other   = cl[r].results[tickprobe_waits[i].ticket_other].txid;
      end
      default: tickprobe_waits[i].ticket = cl[r].read_shared(tickprobe_waits[i].line);
    endcase
    tickprobe_waits[i].txid  = cl[r].results[tickprobe_waits[i].ticket].txid;
    tickprobe_waits[i].stage = cycle;
  endfunction

  function automatic void tickprobe_trigger(int i);
    int c;
    int r;
    c = tickprobe_waits[i].cluster;
    r = tickprobe_waits[i].requester;
    case (tickprobe_waits[i].kind)
      TICKPROBE_SNOOP, TICKPROBE_SNP_CREDIT:    tickprobe_pulse(c, TICKPROBE_SNP, 1);
      TICKPROBE_COMP_ACK, TICKPROBE_DAT_CREDIT: tickprobe_pulse(c, TICKPROBE_DAT, 2);
      TICKPROBE_SNOOP_DATA:                release_srsp(c);
      TICKPROBE_WB_DATA:    tickprobe_waits[i].ticket = cl[c].write_back(tickprobe_waits[i].line);
      TICKPROBE_RSP_CREDIT: begin
        tickprobe_waits[i].ticket = cl[c].request(4'(8 + $urandom_range(7)), tickprobe_waits[i].line, 1'b0,
                                             FAULT_OPCODE);
      end
      default:         tickprobe_waits[i].ticket = cl[r].read_shared(tickprobe_waits[i].line);
    endcase
    if (tickprobe_by_request(tickprobe_waits[i].kind)) tickprobe_waits[i].txid = cl[r].results[tickprobe_waits[i].ticket].txid;
    tickprobe_waits[i].trigger = cycle;
  endfunction

  // ==========================================================================
  // One round
  // ==========================================================================

  // The upstream credits of the spent requests back at F, so that a hold
  // of SRSP or WDAT credits keeps every flit
  task automatic tickprobe_wait_upstream(int cluster);
    longint start;
    start = cycle;
    while (cl[cluster].req_count != REQ_CREDITS || cl[cluster].srsp_count != SRSP_CREDITS ||
           cl[cluster].wdat_count != WDAT_CREDITS) begin
      cycles(1);
      if (cycle - start > 200) fail($sformatf("upstream credits of cluster %0d not back", cluster));
    end
  endtask

  // Setup, spend and arm
  task automatic tickprobe_prepare();
    int clusters[$];
    foreach (tickprobe_waits[i]) begin
      if (!(tickprobe_waits[i].cluster inside {clusters})) clusters.push_back(tickprobe_waits[i].cluster);
    end
    foreach (tickprobe_waits[i]) tickprobe_setup(i);
    foreach (clusters[k]) begin
      spec_wait_credits(clusters[k]);
      cl[clusters[k]].credit_pct = 0;
      tickprobe_fall[clusters[k]] = -1;
    end
    foreach (tickprobe_waits[i]) tickprobe_spend(i);
    foreach (clusters[k]) tickprobe_wait_upstream(clusters[k]);
    foreach (tickprobe_waits[i]) tickprobe_arm(i);
  endtask

  // Stage and trigger of each wait from its planned start. A stage that
  // would queue a request of the cluster ahead of a request trigger is
  // moved earlier, and so is one whose reads would still be in the snoop
  // filter pipeline when a request trigger is looked up, which delays its
  // response by several cycles.
  function automatic void tickprobe_schedule();
    foreach (tickprobe_waits[i]) begin
      tickprobe_waits[i].plan_trigger = tickprobe_waits[i].target -
          tickprobe_latency_at(tickprobe_waits[i].kind, tickprobe_waits[i].position);
      tickprobe_waits[i].plan_stage = tickprobe_by_request(tickprobe_waits[i].kind) ? -1 :
          tickprobe_waits[i].plan_trigger - tickprobe_stage_lead(tickprobe_waits[i].kind);
    end
    foreach (tickprobe_waits[i]) begin
      if (!tickprobe_by_request(tickprobe_waits[i].kind)) continue;
      foreach (tickprobe_waits[j]) begin
        int count;
        count = tickprobe_stage_requests(tickprobe_waits[j].kind);
        if (j == i || count == 0 || tickprobe_waits[j].requester != tickprobe_waits[i].requester) continue;
        if (tickprobe_waits[j].plan_stage > tickprobe_waits[i].plan_trigger - count &&
            tickprobe_waits[j].plan_stage <= tickprobe_waits[i].plan_trigger) begin
          tickprobe_waits[j].plan_stage = tickprobe_waits[i].plan_trigger - count;
        end
      end
      if (!tickprobe_by_lookup(tickprobe_waits[i].kind)) continue;
      foreach (tickprobe_waits[j]) begin
        int count;
        count = tickprobe_stage_requests(tickprobe_waits[j].kind);
        if (j == i || count == 0) continue;
        if (tickprobe_waits[j].plan_stage > tickprobe_waits[i].plan_trigger - count - TICKPROBE_LOOKUP_GUARD &&
            tickprobe_waits[j].plan_stage <= tickprobe_waits[i].plan_trigger + TICKPROBE_LOOKUP_GUARD) begin
          tickprobe_waits[j].plan_stage = tickprobe_waits[i].plan_trigger - count - TICKPROBE_LOOKUP_GUARD;
        end
      end
    end
  endfunction

  // Stages and triggers at their cycles
  task automatic tickprobe_run();
    longint times[$];
    foreach (tickprobe_waits[i]) begin
      if (tickprobe_waits[i].plan_stage >= 0 && !(tickprobe_waits[i].plan_stage inside {times})) begin
        times.push_back(tickprobe_waits[i].plan_stage);
      end
      if (!(tickprobe_waits[i].plan_trigger inside {times})) times.push_back(tickprobe_waits[i].plan_trigger);
    end
    times.sort();
    foreach (times[k]) begin
      do @(negedge clk); while (cycle < times[k]);
      if (cycle != times[k]) begin
        fail($sformatf("action planned for cycle %0d came at %0d", times[k], cycle));
      end
      foreach (tickprobe_waits[i]) if (tickprobe_waits[i].plan_stage == times[k]) tickprobe_stage(i, 1'b0);
      foreach (tickprobe_waits[i]) if (tickprobe_waits[i].plan_trigger == times[k]) tickprobe_trigger(i);
    end
  endtask

  task automatic tickprobe_wait_starts();
    longint start;
    bit     all;
    start = cycle;
    do begin
      cycles(1);
      all = 1'b1;
      foreach (tickprobe_waits[i]) if (tickprobe_waits[i].anchor < 0) all = 1'b0;
      if (!all && cycle - start > TICKPROBE_START_LIMIT) begin
        foreach (tickprobe_waits[i]) begin
          if (tickprobe_waits[i].anchor < 0) begin
            fail($sformatf("%s wait of cluster %0d on line %h: its start was not seen at the ports",
                           tickprobe_name(tickprobe_waits[i].kind), tickprobe_waits[i].cluster,
                           32'(tickprobe_waits[i].line)));
          end
        end
      end
    end while (!all);
  endtask

  function automatic void tickprobe_note_starts();
    foreach (tickprobe_waits[i]) begin
      tickprobe_note_latency(tickprobe_waits[i].kind, int'(tickprobe_waits[i].anchor - tickprobe_waits[i].trigger));
      $display("TICK %s: %s wait of cluster %0d: stage %0d, trigger %0d, start %0d", tickprobe_test,
               tickprobe_name(tickprobe_waits[i].kind), tickprobe_waits[i].cluster, tickprobe_waits[i].stage,
               tickprobe_waits[i].trigger, tickprobe_waits[i].anchor);
    end
  endfunction

  task automatic tickprobe_wait_fences();
    longint start;
    bit     all;
    start = cycle;
    do begin
      cycles(1);
      all = 1'b1;
      foreach (tickprobe_waits[i]) if (tickprobe_fall[tickprobe_waits[i].cluster] < 0) all = 1'b0;
      if (!all && cycle - start > TICKPROBE_FENCE_LIMIT) begin
        foreach (tickprobe_waits[i]) begin
          if (tickprobe_fall[tickprobe_waits[i].cluster] < 0) begin
            fail($sformatf("cluster %0d not fenced %0d cycles after its %s wait started",
                           tickprobe_waits[i].cluster, cycle - tickprobe_waits[i].anchor,
                           tickprobe_name(tickprobe_waits[i].kind)));
          end
        end
      end
    end while (!all);
    foreach (tickprobe_waits[i]) begin
      tickprobe_fence_cycle[tickprobe_waits[i].cluster] = tickprobe_fall[tickprobe_waits[i].cluster];
      if (tickprobe_fall[tickprobe_waits[i].cluster] > tickprobe_last_fall) begin
        tickprobe_last_fall = tickprobe_fall[tickprobe_waits[i].cluster];
      end
    end
  endtask

  // The helper's reads end once the fence has ended their snoops
  task automatic tickprobe_finish();
    foreach (tickprobe_waits[i]) begin
      if (tickprobe_by_helper(tickprobe_waits[i].kind)) begin
        wait_done(tickprobe_helper, tickprobe_waits[i].ticket, 4000);
        if (tickprobe_waits[i].ticket_other >= 0) begin
          wait_done(tickprobe_helper, tickprobe_waits[i].ticket_other, 4000);
        end
      end
      tickprobe_victim_knobs(tickprobe_waits[i].cluster);
      cl[tickprobe_waits[i].cluster].credit_pct = 0;
    end
  endtask

  // ==========================================================================
  // Calibration
  // ==========================================================================

  // A start at anchor a falls in the group of its kind that begins at the
  // last anchor of one residue up to a, and its cluster is fenced a fixed
  // number of cycles after the tick at which that group times out. A residue
  // fits the samples of a kind when the fence cycle less one period a group
  // is the same for every sample.
  function automatic bit tickprobe_fits(tickprobe_kind_e kind, int residue, output longint base);
    bit first;
    first = 1'b1;
    base  = 0;
    foreach (tickprobe_samples[i]) begin
      longint rest;
      if (tickprobe_samples[i].kind != kind) continue;
      rest = tickprobe_samples[i].fall -
          tickprobe_period * tickprobe_floor(tickprobe_samples[i].anchor - residue, tickprobe_period);
      if (first) base = rest;
      else if (rest != base) return 1'b0;
      first = 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic int tickprobe_sample_count(tickprobe_kind_e kind);
    int count;
    count = 0;
    foreach (tickprobe_samples[i]) if (tickprobe_samples[i].kind == kind) count++;
    return count;
  endfunction

  function automatic void tickprobe_residues(tickprobe_kind_e kind, ref int residues[$]);
    longint base;
    residues.delete();
    for (int residue = 0; residue < tickprobe_period; residue++) begin
      if (tickprobe_fits(kind, residue, base)) residues.push_back(residue);
    end
  endfunction

  // The start from earliest on, within one period, whose fence cycle splits
  // the residues still possible most evenly
  function automatic longint tickprobe_pick_anchor(tickprobe_kind_e kind, longint earliest);
    int     residues[$];
    longint best;
    int     best_size;
    tickprobe_residues(kind, residues);
    best = earliest;
    if (tickprobe_sample_count(kind) == 0) return best;
    best_size = residues.size() + 1;
    for (int offset = 0; offset < tickprobe_period; offset++) begin
      longint predicted[$];
      int     largest;
      largest = 0;
      foreach (residues[k]) begin
        longint base;
        void'(tickprobe_fits(kind, residues[k], base));
        predicted.push_back(base +
                            tickprobe_period * tickprobe_floor(earliest + offset - residues[k], tickprobe_period));
      end
      foreach (predicted[k]) begin
        int count;
        count = 0;
        foreach (predicted[m]) if (predicted[m] == predicted[k]) count++;
        if (count > largest) largest = count;
      end
      if (largest < best_size) begin
        best_size = largest;
        best      = earliest + offset;
      end
    end
    return best;
  endfunction

  // Each kind gets its residue, then its frame moves by whole periods so
  // that its group 0 times out at the first kind's tick of group 0. The
  // fence paths of two kinds are taken to differ by less than half a period.
  function automatic void tickprobe_resolve(tickprobe_kind_e kinds[$]);
    longint base_first;
    foreach (kinds[k]) begin
      int     residues[$];
      longint base;
      longint diff;
      longint shift;
      tickprobe_residues(kinds[k], residues);
      void'(tickprobe_fits(kinds[k], residues[0], base));
      if (k == 0) begin
        base_first = base;
        shift      = 0;
      end else begin
        diff  = base_first - base;
        shift = tickprobe_floor(diff + tickprobe_period / 2, tickprobe_period);
        if (diff - tickprobe_period * tickprobe_floor(diff, tickprobe_period) == tickprobe_period / 2) begin
          fail($sformatf({"the fences of %s waits come half a tick period (%0d cycles) away from ",
                          "those of %s waits, so their ticks cannot be told apart"},
                         tickprobe_name(kinds[k]), tickprobe_period / 2, tickprobe_name(kinds[0])));
        end
      end
      tickprobe_origin[kinds[k]] = residues[0] + tickprobe_period * shift;
      $display("TICK %s: %s waits begin groups at starts of residue %0d (origin %0d), group 0 is fenced at %0d, trigger to start %0d to %0d cycles",
               tickprobe_test, tickprobe_name(kinds[k]), residues[0], tickprobe_origin[kinds[k]],
               base + tickprobe_period * shift, tickprobe_low[kinds[k]], tickprobe_high[kinds[k]]);
    end
  endfunction

  // Calibration rounds of one wait a kind
  task automatic tickprobe_calibrate(tickprobe_kind_e kinds[$]);
    int rounds;
    rounds = 0;
    forever begin
      tickprobe_kind_e  pending[$];
      int          taken[$];
      longint      earliest;
      logic [31:0] words[$];
      foreach (kinds[k]) begin
        int residues[$];
        tickprobe_residues(kinds[k], residues);
        if (residues.size() == 0) begin
          fail($sformatf("no tick of period %0d fits the fences of the %s samples", tickprobe_period,
                         tickprobe_name(kinds[k])));
        end
        if ((tickprobe_sample_count(kinds[k]) == 0 || residues.size() > 1) &&
            pending.size() < tickprobe_room()) begin
          pending.push_back(kinds[k]);
        end
      end
      if (pending.size() == 0) break;
      if (rounds++ >= TICKPROBE_ROUNDS_MAX * kinds.size()) fail("calibration did not settle");

      tickprobe_waits.delete();
      foreach (pending[k]) begin
        int victim;
        tickprobe_waits.push_back(tickprobe_new_wait('{kind: pending[k], slot: k, group: 0, position: 0,
                                             slack: 1'b0}));
        tickprobe_take_victim(taken, victim);
        tickprobe_set_cluster(k, victim);
      end
      tickprobe_prepare();
      earliest = cycle + TICKPROBE_LEAD;
      foreach (tickprobe_waits[i]) begin
        earliest += tickprobe_stage_lead(tickprobe_waits[i].kind) + tickprobe_high[tickprobe_waits[i].kind];
        tickprobe_waits[i].target = tickprobe_pick_anchor(tickprobe_waits[i].kind, earliest);
        earliest = tickprobe_waits[i].target + TICKPROBE_SPACING * tickprobe_period;
      end
      tickprobe_schedule();
      tickprobe_run();
      tickprobe_wait_starts();
      tickprobe_note_starts();
      tickprobe_wait_fences();
      foreach (tickprobe_waits[i]) begin
        tickprobe_samples.push_back('{kind: tickprobe_waits[i].kind, anchor: tickprobe_waits[i].anchor,
                                 fall: tickprobe_fall[tickprobe_waits[i].cluster]});
        $display("TICK %s calibration: %s wait of cluster %0d starts at %0d (residue %0d), fenced at %0d",
                 tickprobe_test, tickprobe_name(tickprobe_waits[i].kind), tickprobe_waits[i].cluster,
                 tickprobe_waits[i].anchor, int'(tickprobe_waits[i].anchor % tickprobe_period),
                 tickprobe_fall[tickprobe_waits[i].cluster]);
      end
      tickprobe_finish();
      tickprobe_waits.delete();
      drain_syndromes(words);
    end
    tickprobe_resolve(kinds);
  endtask

  // One served wait a kind
  task automatic tickprobe_rehearse(tickprobe_kind_e kinds[$]);
    int victim;
    victim = -1;
    for (int c = 0; c < N_CLUSTERS && victim < 0; c++) if (c != tickprobe_helper) victim = c;
    foreach (kinds[k]) begin
      tickprobe_waits.delete();
      tickprobe_waits.push_back(tickprobe_new_wait('{kind: kinds[k], slot: 0, group: 0, position: 0,
                                           slack: 1'b0}));
      tickprobe_set_cluster(0, victim);
      tickprobe_setup(0);
      @(negedge clk);
      if (tickprobe_by_request(kinds[k])) tickprobe_trigger(0);
      else tickprobe_stage(0, 1'b1);
      tickprobe_wait_starts();
      if (tickprobe_by_request(kinds[k])) begin
        tickprobe_note_latency(kinds[k], int'(tickprobe_waits[0].anchor - tickprobe_waits[0].trigger));
        $display("TICK %s: %s wait starts %0d cycles after its request", tickprobe_test,
                 tickprobe_name(kinds[k]), tickprobe_waits[0].anchor - tickprobe_waits[0].trigger);
      end else begin
        tickprobe_stage_latency[kinds[k]] = int'(tickprobe_waits[0].anchor - tickprobe_waits[0].stage);
        $display("TICK %s: %s wait starts %0d cycles after its staged request, with credits",
                 tickprobe_test, tickprobe_name(kinds[k]), tickprobe_stage_latency[kinds[k]]);
      end
      wait_done(tickprobe_waits[0].requester, tickprobe_waits[0].ticket);
      if (tickprobe_waits[0].ticket_other >= 0) begin
        wait_done(tickprobe_waits[0].requester, tickprobe_waits[0].ticket_other);
      end
      cycles(16);
    end
    tickprobe_waits.delete();
  endtask

  // ==========================================================================
  // Probe rounds
  // ==========================================================================

  tickprobe_spec_t tickprobe_specs[$];

  function automatic void tickprobe_add(tickprobe_kind_e kind, int slot, int group, int position,
                                   bit slack = 1'b0);
    tickprobe_specs.push_back('{kind: kind, slot: slot, group: group, position: position,
                           slack: slack});
  endfunction

  // Starts in the first groups within reach
  function automatic void tickprobe_place();
    longint first;
    first = -(64'sd1 << 60);
    foreach (tickprobe_waits[i]) begin
      longint need;
      longint group;
      need = cycle + TICKPROBE_LEAD + TICKPROBE_LOOKUP_GUARD + 2 + tickprobe_stage_lead(tickprobe_waits[i].kind) +
          tickprobe_latency_at(tickprobe_waits[i].kind, tickprobe_waits[i].position) -
          tickprobe_origin[tickprobe_waits[i].kind] - tickprobe_waits[i].position;
      group = tickprobe_floor(need + tickprobe_period - 1, tickprobe_period) - tickprobe_waits[i].group;
      if (group > first) first = group;
    end
    foreach (tickprobe_waits[i]) begin
      tickprobe_waits[i].target = tickprobe_origin[tickprobe_waits[i].kind] +
          tickprobe_period * (first + tickprobe_waits[i].group) + tickprobe_waits[i].position;
    end
  endfunction

  // Two request triggers of one cluster cannot share a cycle, so a wait
  // with slack moves by a cycle within its group, and two fixed waits swap
  // their positions
  function automatic void tickprobe_plan();
    for (int attempt = 0; attempt < 8; attempt++) begin
      int clash_a;
      int clash_b;
      tickprobe_place();
      tickprobe_schedule();
      clash_a = -1;
      clash_b = -1;
      foreach (tickprobe_waits[i]) begin
        foreach (tickprobe_waits[j]) begin
          if (j > i && clash_a < 0 && tickprobe_by_request(tickprobe_waits[i].kind) &&
              tickprobe_by_request(tickprobe_waits[j].kind) &&
              tickprobe_waits[i].requester == tickprobe_waits[j].requester &&
              tickprobe_waits[i].plan_trigger == tickprobe_waits[j].plan_trigger) begin
            clash_a = i;
            clash_b = j;
          end
        end
      end
      if (clash_a < 0) return;
      if (tickprobe_waits[clash_b].slack) begin
        tickprobe_waits[clash_b].position += tickprobe_waits[clash_b].position + 1 < tickprobe_period - 1 ? 1 : -1;
      end else if (tickprobe_waits[clash_a].slack) begin
        tickprobe_waits[clash_a].position += tickprobe_waits[clash_a].position + 1 < tickprobe_period - 1 ? 1 : -1;
      end else begin
        int swap;
        swap = tickprobe_waits[clash_a].position;
        tickprobe_waits[clash_a].position = tickprobe_waits[clash_b].position;
        tickprobe_waits[clash_b].position = swap;
      end
    end
    fail("two requests of one cluster fall in one cycle in every plan tried");
  endfunction

  // Log emptied and drop count cleared
  task automatic tickprobe_clear_log();
    logic [31:0] words[$];
    longint      since;
    since = cycle - tickprobe_last_fall;
    if (since < SYND_SETTLE + 8) cycles(int'(SYND_SETTLE + 8 - since));
    drain_syndromes(words);
    reg_write(REG_CNT_SYND_DROPS, 32'h0);
  endtask

  // The entries of one fenced cluster. The waits whose starts fall in its
  // earliest group time out in one tick. The snoop engine logs each snoop
  // among them, the fence unit logs a timeout entry when a wait other than
  // a snoop is among them and then the fence entry, both with the bits of
  // every kind among them and the line of one of them. A refused request
  // has its ingress entry as well.
  function automatic void tickprobe_check_cluster(int cluster, logic [31:0] words[$], ref bit used[$],
                                             ref int expected, ref string problems[$],
                                             output string outcome);
    int        index[$];
    int        rest[$];
    longint    low;
    int        bits;
    int        want;
    bit        timeout_due;
    line_key_t lines[$];
    for (int k = 0; 2 * k + 1 < words.size(); k++) begin
      if (int'(words[2*k][23:20]) == cluster) index.push_back(k);
    end
    low = 64'sd1 << 60;
    foreach (tickprobe_waits[i]) begin
      if (tickprobe_waits[i].cluster == cluster &&
          tickprobe_group_of(tickprobe_waits[i].kind, tickprobe_waits[i].anchor) < low) begin
        low = tickprobe_group_of(tickprobe_waits[i].kind, tickprobe_waits[i].anchor);
      end
    end
    bits        = 0;
    timeout_due = 1'b0;
    foreach (tickprobe_waits[i]) begin
      if (tickprobe_waits[i].cluster != cluster ||
          tickprobe_group_of(tickprobe_waits[i].kind, tickprobe_waits[i].anchor) != low) begin
        continue;
      end
      bits |= tickprobe_bits(tickprobe_waits[i].kind);
      lines.push_back(tickprobe_waits[i].line);

      // A DAT credit whose first CompData did not get out whole may leave
      // either read waiting
      if (tickprobe_waits[i].kind == TICKPROBE_DAT_CREDIT &&
          cl[cluster].results[tickprobe_waits[i].ticket_other].kind != END_DATA) begin
        lines.push_back(tickprobe_waits[i].other);
      end
      if (!tickprobe_is_snoop(tickprobe_waits[i].kind)) timeout_due = 1'b1;
    end
    outcome = $sformatf("cluster %0d: bits %03b, line %s", cluster, bits[2:0],
                        tickprobe_lines_text(lines));

    // Refused requests
    foreach (tickprobe_waits[i]) begin
      int found;
      if (tickprobe_waits[i].cluster != cluster || tickprobe_waits[i].kind != TICKPROBE_RSP_CREDIT) continue;
      expected++;
      found = -1;
      foreach (index[k]) begin
        if (found < 0 && !used[index[k]] && words[2*index[k]][31:8] ==
            {4'(SYN_INGRESS), 4'(ERR_OPCODE), 4'(cluster), 12'(tickprobe_waits[i].txid)} &&
            words[2*index[k]+1] == 32'(tickprobe_waits[i].line)) begin
          found = index[k];
        end
      end
      if (found < 0) begin
        problems.push_back($sformatf("no ingress entry of the refused request of line %h",
                                     32'(tickprobe_waits[i].line)));
      end else begin
        used[found] = 1'b1;
      end
    end

    // The snoop engine's timeouts, taken from the end so that an identical
    // fence unit entry stays ahead of the fence entry
    foreach (tickprobe_waits[i]) begin
      int found;
      if (tickprobe_waits[i].cluster != cluster || !tickprobe_is_snoop(tickprobe_waits[i].kind) ||
          tickprobe_group_of(tickprobe_waits[i].kind, tickprobe_waits[i].anchor) != low) begin
        continue;
      end
      expected++;
      found = -1;
      foreach (index[k]) begin
        if (!used[index[k]] && words[2*index[k]][31:8] ==
            {4'(SYN_TIMEOUT), 4'(ERR_NONE), 4'(cluster), 12'(tickprobe_waits[i].snoop_trk)} &&
            words[2*index[k]+1] == 32'(tickprobe_waits[i].line)) begin
          found = index[k];
        end
      end
      if (found < 0) begin
        problems.push_back($sformatf("no snoop engine timeout entry (tracker index %0d, line %h)",
                                     tickprobe_waits[i].snoop_trk, 32'(tickprobe_waits[i].line)));
      end else begin
        used[found] = 1'b1;
      end
    end

    // The fence unit's entries, in log order
    foreach (index[k]) if (!used[index[k]]) rest.push_back(index[k]);
    want = timeout_due ? 2 : 1;
    expected += want;
    foreach (rest[k]) used[rest[k]] = 1'b1;
    if (rest.size() != want) begin
      problems.push_back($sformatf("%0d other entries of cluster %0d, expected %s", rest.size(),
                                   cluster, timeout_due ? "a timeout entry then a fence entry" :
                                   "a fence entry alone"));
      return;
    end
    foreach (rest[k]) begin
      synd_src_e source;
      string     kind;
      source = k == want - 1 ? SYN_FENCE : SYN_TIMEOUT;
      kind   = k == want - 1 ? "fence entry" : "fence unit's timeout entry";
      if (words[2*rest[k]][31:8] != {4'(source), 4'(ERR_NONE), 4'(cluster), 12'(bits)}) begin
        problems.push_back($sformatf("%s %s, expected source %0d ident %03h", kind,
                                     tickprobe_entry_text(words[2*rest[k]], words[2*rest[k]+1]),
                                     source, bits));
      end
      if (!(line_key_t'(words[2*rest[k]+1]) inside {lines})) begin
        problems.push_back($sformatf("%s word 1 %h, expected %s", kind, words[2*rest[k]+1],
                                     tickprobe_lines_text(lines)));
      end
    end
  endfunction

  // Every entry of the round is one of the fenced clusters' own, and the
  // entries logged and those counted in CNT_SYND_DROPS add up to those made
  task automatic tickprobe_check_log(string what, int victims[$], bit counted);
    logic [31:0] status;
    logic [31:0] drops;
    logic [31:0] words[$];
    bit          used[$];
    string       problems[$];
    string       seen;
    string       outcome;
    int          expected;
    int          logged;
    cycles(SYND_SETTLE + 8);
    reg_read(REG_STATUS, status);
    drain_syndromes(words);
    reg_read(REG_CNT_SYND_DROPS, drops);
    logged = words.size() / 2;
    for (int k = 0; k < logged; k++) used.push_back(1'b0);
    expected = 0;
    outcome  = "";
    foreach (victims[v]) begin
      string one;
      tickprobe_check_cluster(victims[v], words, used, expected, problems, one);
      outcome = {outcome, v == 0 ? "" : "; ", one};
    end
    seen = "";
    for (int k = 0; k < logged; k++) begin
      seen = {seen, " ", tickprobe_entry_text(words[2*k], words[2*k+1])};
      if (!used[k]) begin
        problems.push_back({"unexpected entry ", tickprobe_entry_text(words[2*k], words[2*k+1])});
      end
    end
    if (status[STATUS_SYND_OVERFLOW]) problems.push_back("the log overflowed");
    if (logged + int'(drops) != expected || drops != 0) begin
      problems.push_back($sformatf("%0d entries logged and %0d counted in CNT_SYND_DROPS for %0d made",
                                   logged, drops, expected));
    end
    $display("TICK %s %s: expected %s; logged%s", tickprobe_test, what, outcome, seen);
    if (problems.size() == 0) begin
      $display("TICK %s %s: passed", tickprobe_test, what);
    end else begin
      string text;
      text = "";
      foreach (problems[k]) text = {text, k == 0 ? "" : ", ", problems[k]};
      $display("TICK %s %s: FAILED: %s", tickprobe_test, what, text);
      if (counted) tickprobe_failures.push_back($sformatf("%s: expected %s; seen %s", what, outcome, text));
    end
  endtask

  // Runs the waits added since the last round, each slot a cluster to
  // fence. The outcome follows the starts seen at the ports. A round whose
  // starts leave their planned groups runs again once, and fails if they
  // leave them again.
  task automatic tickprobe_probe(string what);
    tickprobe_spec_t specs[$];
    specs = tickprobe_specs;
    tickprobe_specs.delete();
    tickprobe_round++;
    for (int attempt = 1; attempt <= TICKPROBE_TRIES; attempt++) begin
      int     slots[$];
      int     victims[$];
      int     taken[$];
      string  plan;
      string  missed;
      longint first;
      tickprobe_waits.delete();
      foreach (specs[k]) tickprobe_waits.push_back(tickprobe_new_wait(specs[k]));
      foreach (specs[k]) if (!(specs[k].slot inside {slots})) slots.push_back(specs[k].slot);
      slots.sort();
      foreach (slots[s]) begin
        int victim;
        tickprobe_take_victim(taken, victim);
        victims.push_back(victim);
      end
      foreach (tickprobe_waits[i]) begin
        foreach (slots[s]) if (tickprobe_waits[i].slot == slots[s]) tickprobe_set_cluster(i, victims[s]);
      end
      tickprobe_clear_log();
      tickprobe_prepare();
      tickprobe_plan();
      tickprobe_run();
      tickprobe_wait_starts();
      tickprobe_note_starts();
      tickprobe_wait_fences();

      plan   = "";
      missed = "";
      first  = tickprobe_group_of(tickprobe_waits[0].kind, tickprobe_waits[0].target);
      foreach (tickprobe_waits[i]) begin
        longint planned;
        longint seen;
        int     position;
        planned  = tickprobe_group_of(tickprobe_waits[i].kind, tickprobe_waits[i].target);
        seen     = tickprobe_group_of(tickprobe_waits[i].kind, tickprobe_waits[i].anchor);
        position = tickprobe_position_of(tickprobe_waits[i].kind, tickprobe_waits[i].anchor);
        plan = {plan, $sformatf("%s%s of cluster %0d line %h at tick %0d cycle %0d",
                                i == 0 ? "" : ", ", tickprobe_name(tickprobe_waits[i].kind),
                                tickprobe_waits[i].cluster, 32'(tickprobe_waits[i].line), seen - first,
                                position)};
        if (seen != planned || position != tickprobe_waits[i].position) begin
          $display("TICK %s %s: %s wait planned at tick %0d cycle %0d, started at tick %0d cycle %0d",
                   tickprobe_test, what, tickprobe_name(tickprobe_waits[i].kind), planned - first,
                   tickprobe_waits[i].position, seen - first, position);
        end
        if (seen != planned) begin
          missed = $sformatf("%s wait planned at tick %0d cycle %0d started at tick %0d cycle %0d",
                             tickprobe_name(tickprobe_waits[i].kind), planned - first,
                             tickprobe_waits[i].position, seen - first, position);
        end
      end
      $display("TICK %s round %0d (%s), attempt %0d: %s (tick period %0d)", tickprobe_test, tickprobe_round,
               what, attempt, plan, tickprobe_period);
      tickprobe_finish();
      tickprobe_check_log($sformatf("round %0d (%s; %s)", tickprobe_round, what, plan), victims,
                     missed == "" || attempt == TICKPROBE_TRIES);
      tickprobe_waits.delete();
      if (missed == "") break;
      if (attempt == TICKPROBE_TRIES) begin
        tickprobe_failures.push_back($sformatf("round %0d (%s): the starts left their plan, %s",
                                          tickprobe_round, what, missed));
      end
    end
  endtask

  task automatic tickprobe_end();
    if (tickprobe_failures.size() != 0) begin
      foreach (tickprobe_failures[k]) $display("TICK %s FAILED %s", tickprobe_test, tickprobe_failures[k]);
      fail($sformatf("%0d probe rounds failed, first: %s", tickprobe_failures.size(), tickprobe_failures[0]));
    end
    wait_quiet();
    pass();
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================

  // Two waits of different kinds on one cluster: in the middle of one tick
  // interval, at both of its edges (the second in the tick cycle, the first
  // in the last cycle before the next tick), and one tick apart
  task automatic test_log_tick_probe_pair(string name, tickprobe_kind_e first, tickprobe_kind_e second);
    int quarter;
    tickprobe_start(name, TICKPROBE_TIMEOUT, 0);
    tickprobe_rehearse('{first, second});
    tickprobe_calibrate('{first, second});
    quarter = tickprobe_period / 4;

    tickprobe_add(first, 0, 0, quarter, 1'b1);
    tickprobe_add(second, 0, 0, tickprobe_period - 1 - quarter, 1'b1);
    tickprobe_probe("one interval");

    tickprobe_add(second, 0, 0, 0);
    tickprobe_add(first, 0, 0, tickprobe_period - 1);
    tickprobe_probe("both edges of one interval");

    tickprobe_add(first, 0, 0, tickprobe_period / 2, 1'b1);
    tickprobe_add(second, 0, 1, tickprobe_period / 2, 1'b1);
    tickprobe_probe("one tick apart");
    tickprobe_end();
  endtask

  // Three waits on one cluster with ticks of 4 cycles: all in one interval,
  // then one of them a tick after the other two
  task automatic test_log_tick_probe_three();
    tickprobe_start("log_tick_probe_three", TICKPROBE_TIMEOUT_THREE, 0);
    tickprobe_rehearse('{TICKPROBE_SNOOP, TICKPROBE_COMP_ACK, TICKPROBE_RSP_CREDIT});
    tickprobe_calibrate('{TICKPROBE_SNOOP, TICKPROBE_COMP_ACK, TICKPROBE_RSP_CREDIT});

    tickprobe_add(TICKPROBE_SNOOP, 0, 0, 0);
    tickprobe_add(TICKPROBE_COMP_ACK, 0, 0, 1, 1'b1);
    tickprobe_add(TICKPROBE_RSP_CREDIT, 0, 0, tickprobe_period - 1);
    tickprobe_probe("three in one interval");

    tickprobe_add(TICKPROBE_COMP_ACK, 0, 0, 1, 1'b1);
    tickprobe_add(TICKPROBE_RSP_CREDIT, 0, 0, 2, 1'b1);
    tickprobe_add(TICKPROBE_SNOOP, 0, 1, 1, 1'b1);
    tickprobe_probe("snoop answer a tick after the other two");

    tickprobe_add(TICKPROBE_SNOOP, 0, 0, 2, 1'b1);
    tickprobe_add(TICKPROBE_RSP_CREDIT, 0, 0, 1, 1'b1);
    tickprobe_add(TICKPROBE_COMP_ACK, 0, 1, 2, 1'b1);
    tickprobe_probe("CompAck a tick after the other two");
    tickprobe_end();
  endtask

  // Two clusters, one waiting for an RSP credit and the other for a
  // CompAck, fenced in one tick. Every cluster may be fenced.
  task automatic test_log_tick_probe_two_clusters();
    tickprobe_start("log_tick_probe_two_clusters", TICKPROBE_TIMEOUT, -1);
    tickprobe_rehearse('{TICKPROBE_RSP_CREDIT, TICKPROBE_COMP_ACK});
    tickprobe_calibrate('{TICKPROBE_RSP_CREDIT, TICKPROBE_COMP_ACK});

    tickprobe_add(TICKPROBE_RSP_CREDIT, 0, 0, tickprobe_period / 4, 1'b1);
    tickprobe_add(TICKPROBE_COMP_ACK, 1, 0, tickprobe_period - 1 - tickprobe_period / 4, 1'b1);
    tickprobe_probe("two clusters in one interval");

    tickprobe_add(TICKPROBE_COMP_ACK, 1, 0, 0);
    tickprobe_add(TICKPROBE_RSP_CREDIT, 0, 0, tickprobe_period - 1);
    tickprobe_probe("two clusters at both edges of one interval");
    tickprobe_end();
  endtask

  // The smallest timeout ticks every 2 cycles, where a difference of one
  // cycle between the fence paths could not be told from a tick. The
  // distance between the starts of the two kinds is taken with ticks of 4
  // cycles, and at the smaller timeout only the snoop wait is calibrated.
  task automatic test_log_tick_probe_min_timeout();
    longint offset;
    tickprobe_start("log_tick_probe_min_timeout", TICKPROBE_TIMEOUT_THREE, 0);
    tickprobe_rehearse('{TICKPROBE_SNOOP, TICKPROBE_RSP_CREDIT});
    tickprobe_calibrate('{TICKPROBE_SNOOP, TICKPROBE_RSP_CREDIT});
    offset = tickprobe_origin[TICKPROBE_RSP_CREDIT] - tickprobe_origin[TICKPROBE_SNOOP];

    reg_write(REG_TIMEOUT, 32'(TICKPROBE_TIMEOUT_MIN));
    tickprobe_period = TICKPROBE_TIMEOUT_MIN / 8;
    tickprobe_samples.delete();
    tickprobe_calibrate('{TICKPROBE_SNOOP});
    tickprobe_origin[TICKPROBE_RSP_CREDIT] = tickprobe_origin[TICKPROBE_SNOOP] + offset;
    $display("TICK %s: RSP credit waits begin groups at origin %0d", tickprobe_test,
             tickprobe_origin[TICKPROBE_RSP_CREDIT]);

    tickprobe_add(TICKPROBE_SNOOP, 0, 0, 0);
    tickprobe_add(TICKPROBE_RSP_CREDIT, 0, 0, 1);
    tickprobe_probe("snoop answer in the tick cycle, RSP credit in the cycle after");

    tickprobe_add(TICKPROBE_RSP_CREDIT, 0, 0, 0);
    tickprobe_add(TICKPROBE_SNOOP, 0, 0, 1);
    tickprobe_probe("RSP credit in the tick cycle, snoop answer in the cycle after");

    tickprobe_add(TICKPROBE_SNOOP, 0, 0, 1);
    tickprobe_add(TICKPROBE_RSP_CREDIT, 0, 1, 0);
    tickprobe_probe("snoop answer in the cycle before the tick, RSP credit in the tick cycle");
    tickprobe_end();
  endtask

  // A wait that starts in the tick cycle belongs to the interval that the
  // tick opens. With another wait of that cycle it times out together, and
  // a wait that starts one cycle earlier times out a tick ahead of it.
  task automatic test_log_tick_probe_tick_cycle();
    tickprobe_start("log_tick_probe_tick_cycle", TICKPROBE_TIMEOUT, 0);
    tickprobe_rehearse('{TICKPROBE_DAT_CREDIT, TICKPROBE_SNOOP});
    tickprobe_calibrate('{TICKPROBE_DAT_CREDIT, TICKPROBE_SNOOP});

    tickprobe_add(TICKPROBE_DAT_CREDIT, 0, 0, 0);
    tickprobe_add(TICKPROBE_SNOOP, 0, 0, 0);
    tickprobe_probe("both in the tick cycle");

    tickprobe_add(TICKPROBE_DAT_CREDIT, 0, 0, tickprobe_period - 1);
    tickprobe_add(TICKPROBE_SNOOP, 0, 1, 0);
    tickprobe_probe("DAT credit in the cycle before the tick, snoop answer in the tick cycle");

    tickprobe_add(TICKPROBE_SNOOP, 0, 0, tickprobe_period - 1);
    tickprobe_add(TICKPROBE_DAT_CREDIT, 0, 1, 0);
    tickprobe_probe("snoop answer in the cycle before the tick, DAT credit in the tick cycle");
    tickprobe_end();
  endtask
