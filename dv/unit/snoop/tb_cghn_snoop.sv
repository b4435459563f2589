// ============================================================================
// tb_cghn_snoop.sv : unit test of the snoop engine and scrubber
// ============================================================================

module tb_cghn_snoop;
  import cghn_pkg::*;

  localparam int HALF_PERIOD = 5;
  localparam int WAIT_LIMIT = 400;
  localparam inst_t INSTANCE = 2'd2;
  localparam int RESULT_KINDS = 10;
  localparam int WAIT_BASE = 4;
  localparam int SCR_IDS = TRK_DEPTH * SF_WAYS;

  typedef struct {
    srsp_msg_t msg;
    int        not_before;
  } resp_item_t;

  typedef struct {
    logic      deferred;
    sf_scrub_t scrub;
  } answer_item_t;

  // ==========================================================================
  // Signals
  // ==========================================================================

  logic                 clk;
  logic                 rst_n;
  logic                 trk_snp_req_valid;
  snp_req_t             trk_snp_req;
  logic                 snp_trk_req_ready;
  logic                 scr_snp_req_valid;
  snp_req_t             scr_snp_req;
  logic                 snp_scr_req_ready;
  cl_vec_t              hn_cl_snp_valid;
  snp_flit_t            hn_cl_snp_flit         [N_CLUSTERS];
  cl_vec_t              cl_hn_snp_credit;
  cl_vec_t              ing_snp_srsp_valid;
  srsp_msg_t            ing_snp_srsp           [N_CLUSTERS];
  logic                 snp_trk_result_valid;
  snp_result_t          snp_trk_result;
  logic                 snp_scr_result_valid;
  snp_result_t          snp_scr_result;
  cl_vec_t              fen_all_active;
  cl_vec_t              fen_all_join;
  cl_vec_t              fen_all_fenced;
  logic                 fen_all_tick;
  cl_vec_t              snp_fen_timeout;
  cl_vec_t              snp_fen_credit_timeout;
  line_t                snp_fen_line           [N_CLUSTERS];
  cl_vec_t              snp_fen_busy;
  logic                 snp_fen_synd_valid;
  synd_t                snp_fen_synd;
  logic                 fen_snp_synd_ready;
  logic                 reg_scr_enable;
  logic          [15:0] reg_scr_interval;
  logic                 scr_trk_probe_valid;
  set_t                 scr_trk_probe_set;
  logic                 trk_scr_probe_ready;
  logic                 sf_scr_scrub_valid;
  sf_scrub_t            sf_scr_scrub;
  logic                 sf_scr_deferred;
  logic                 scr_trk_clear_valid;
  scrub_update_t        scr_trk_clear;
  logic                 trk_scr_clear_ready;
  logic                 scr_trk_done_valid;
  trk_t                 scr_trk_done_idx;
  logic                 scr_reg_probe_event;
  logic                 scr_reg_deferred_event;
  logic          [ 7:0] scr_reg_clear_count;

  // ==========================================================================
  // Units under test
  // ==========================================================================

  cghn_snoop u_snoop (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .soc_hn_instance       (INSTANCE),
      .trk_snp_req_valid     (trk_snp_req_valid),
      .trk_snp_req           (trk_snp_req),
      .snp_trk_req_ready     (snp_trk_req_ready),
      .scr_snp_req_valid     (scr_snp_req_valid),
      .scr_snp_req           (scr_snp_req),
      .snp_scr_req_ready     (snp_scr_req_ready),
      .hn_cl_snp_valid       (hn_cl_snp_valid),
      .hn_cl_snp_flit        (hn_cl_snp_flit),
      .cl_hn_snp_credit      (cl_hn_snp_credit),
      .ing_snp_srsp_valid    (ing_snp_srsp_valid),
      .ing_snp_srsp          (ing_snp_srsp),
      .snp_trk_result_valid  (snp_trk_result_valid),
      .snp_trk_result        (snp_trk_result),
      .snp_scr_result_valid  (snp_scr_result_valid),
      .snp_scr_result        (snp_scr_result),
      .fen_all_active        (fen_all_active),
      .fen_all_ack_next      (fen_all_active),
      .fen_all_join          (fen_all_join),
      .fen_all_fenced        (fen_all_fenced),
      .fen_all_tick          (fen_all_tick),
      .snp_fen_timeout       (snp_fen_timeout),
      .snp_fen_credit_timeout(snp_fen_credit_timeout),
      .snp_fen_line          (snp_fen_line),
      .snp_fen_busy          (snp_fen_busy),
      .snp_fen_synd_valid    (snp_fen_synd_valid),
      .snp_fen_synd          (snp_fen_synd),
      .fen_snp_synd_ready    (fen_snp_synd_ready)
  );

  cghn_scrub u_scrub (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .reg_scr_enable        (reg_scr_enable),
      .reg_scr_interval      (reg_scr_interval),
      .scr_trk_probe_valid   (scr_trk_probe_valid),
      .scr_trk_probe_set     (scr_trk_probe_set),
      .trk_scr_probe_ready   (trk_scr_probe_ready),
      .sf_scr_scrub_valid    (sf_scr_scrub_valid),
      .sf_scr_scrub          (sf_scr_scrub),
      .sf_scr_deferred       (sf_scr_deferred),
      .scr_snp_req_valid     (scr_snp_req_valid),
      .scr_snp_req           (scr_snp_req),
      .snp_scr_req_ready     (snp_scr_req_ready),
      .snp_scr_result_valid  (snp_scr_result_valid),
      .snp_scr_result        (snp_scr_result),
      .scr_trk_clear_valid   (scr_trk_clear_valid),
      .scr_trk_clear         (scr_trk_clear),
      .trk_scr_clear_ready   (trk_scr_clear_ready),
      .scr_trk_done_valid    (scr_trk_done_valid),
      .scr_trk_done_idx      (scr_trk_done_idx),
      .scr_reg_probe_event   (scr_reg_probe_event),
      .scr_reg_deferred_event(scr_reg_deferred_event),
      .scr_reg_clear_count   (scr_reg_clear_count)
  );

  // ==========================================================================
  // Bench state
  // ==========================================================================

  int                   errors;
  int                   cycle = 0;
  logic          [31:0] lfsr_state;

  // Cluster models
  int                   credit_manual         [N_CLUSTERS];
  int                   credit_auto           [N_CLUSTERS];
  int                   credit_sent           [N_CLUSTERS];
  cl_vec_t              auto_credit;
  cl_vec_t              auto_answer;
  snp_flit_t            rx_q                  [N_CLUSTERS]          [         $];
  snp_flit_t            auto_q                [N_CLUSTERS]          [         $];
  resp_item_t           manual_q              [N_CLUSTERS]          [         $];
  cl_state_e            hold_state            [bit          [63:0]];

  // Captured outputs
  snp_result_t          trk_results           [         $];
  int                   trk_result_cycle      [         $];
  snp_result_t          scr_results           [         $];
  synd_t                synd_log              [         $];
  cl_vec_t              timeout_log           [         $];
  cl_vec_t              credit_timeout_log    [         $];
  line_t                fen_line_seen         [N_CLUSTERS];
  set_t                 probe_log             [         $];
  scrub_update_t        clear_log             [         $];
  trk_t                 done_log              [         $];
  int                   clear_count_sum = 0;
  int                   probe_events = 0;
  int                   deferred_events = 0;
  int                   deferred_answers = 0;

  // Snoop wait bound: flits and cycles without a credit, counted per cluster
  int                   credit_returned       [N_CLUSTERS];
  int                   flits_seen            [N_CLUSTERS];
  int                   flits_total           [N_CLUSTERS];
  int                   no_credit_total       [N_CLUSTERS];
  int                   dead_total            [N_CLUSTERS];
  int                   trk_start             [ TRK_DEPTH];
  int                   trk_start_flits       [ TRK_DEPTH]          [N_CLUSTERS];
  int                   trk_start_no_credit   [ TRK_DEPTH]          [N_CLUSTERS];
  int                   trk_start_dead        [ TRK_DEPTH]          [N_CLUSTERS];
  int                   scr_start             [   SCR_IDS];
  int                   scr_start_flits       [   SCR_IDS]          [N_CLUSTERS];
  int                   scr_start_no_credit   [   SCR_IDS]          [N_CLUSTERS];
  int                   scr_start_dead        [   SCR_IDS]          [N_CLUSTERS];
  int                   waits_checked = 0;
  int                   worst_slack = 1 << 30;

  // Slow clusters: credit and answer a fixed delay after each snoop
  int                   slow_delay            [N_CLUSTERS];
  int                   slow_credit_q         [N_CLUSTERS]          [         $];
  int                   tick_period = 0;

  // Tracker and snoop filter model of the scrub side
  answer_item_t         answer_q              [         $];
  int                   answer_due = -1;
  logic                 rate_mode = 1'b0;
  logic                 rate_defer = 1'b0;
  int                   scrubs_seen = 0;
  logic                 random_stall;

  // ==========================================================================
  // Clock, reset and random source
  // ==========================================================================

  initial begin
    clk = 1'b0;
    forever #HALF_PERIOD clk = ~clk;
  end

  // Own generator, so that both simulators see the same stalls
  function automatic logic [31:0] next_random(logic [31:0] state);
    logic [31:0] value;
    value = state ^ (state << 13);
    value = value ^ (value >> 17);
    value = value ^ (value << 5);
    return value;
  endfunction

  task automatic fail(input string message);
    errors++;
    if (errors <= 20) begin
      $error("cycle %0d: %s", cycle, message);
    end
  endtask

  function automatic bit [63:0] hold_key(int cluster, line_t line);
    return {cluster[31:0], line};
  endfunction

  // ==========================================================================
  // Monitors
  // ==========================================================================

  always @(posedge clk) begin
    if (rst_n) begin
      cycle <= cycle + 1;
      for (int c = 0; c < N_CLUSTERS; c++) begin
        if (hn_cl_snp_valid[c]) begin
          if (^hn_cl_snp_flit[c] !== 1'b0) begin
            fail($sformatf("odd parity on the snoop to cluster %0d", c));
          end
          if (hn_cl_snp_flit[c].addr[7:0] !== {INSTANCE, 6'd0}) begin
            fail($sformatf("snoop address %h to cluster %0d", hn_cl_snp_flit[c].addr, c));
          end
          rx_q[c].push_back(hn_cl_snp_flit[c]);
          if (auto_answer[c]) begin
            auto_q[c].push_back(hn_cl_snp_flit[c]);
          end
          if (auto_credit[c]) begin
            credit_auto[c]++;
          end
          if (slow_delay[c] != 0) begin
            resp_item_t item;
            item.msg.op      = SRSP_SNP_RESP;
            item.msg.trk_idx = hn_cl_snp_flit[c].trk_idx;
            item.msg.way     = hn_cl_snp_flit[c].way;
            item.msg.state   = CL_I;
            item.not_before  = cycle + slow_delay[c];
            manual_q[c].push_back(item);
            slow_credit_q[c].push_back(cycle + slow_delay[c]);
          end
        end
      end
      if (snp_trk_result_valid) begin
        trk_results.push_back(snp_trk_result);
        trk_result_cycle.push_back(cycle);
      end
      if (snp_scr_result_valid) begin
        scr_results.push_back(snp_scr_result);
      end
      if (snp_fen_synd_valid && fen_snp_synd_ready) begin
        synd_log.push_back(snp_fen_synd);
      end
      if (snp_fen_timeout != '0) begin
        timeout_log.push_back(snp_fen_timeout);
      end
      if (snp_fen_credit_timeout != '0) begin
        credit_timeout_log.push_back(snp_fen_credit_timeout);
      end
      // The line is valid only with its timeout flag
      for (int c = 0; c < N_CLUSTERS; c++) begin
        if (snp_fen_timeout[c] || snp_fen_credit_timeout[c]) begin
          fen_line_seen[c] = snp_fen_line[c];
        end
      end
      if (scr_trk_probe_valid && trk_scr_probe_ready) begin
        probe_log.push_back(scr_trk_probe_set);
        answer_due <= cycle + 2;
      end
      if (scr_trk_clear_valid && trk_scr_clear_ready) begin
        clear_log.push_back(scr_trk_clear);
      end
      if (scr_trk_done_valid) begin
        done_log.push_back(scr_trk_done_idx);
      end
      clear_count_sum <= clear_count_sum + int'(scr_reg_clear_count);
      probe_events    <= probe_events + int'(scr_reg_probe_event);
      deferred_events <= deferred_events + int'(scr_reg_deferred_event);
      deferred_answers <= deferred_answers + int'(sf_scr_deferred);
      scrubs_seen <= scrubs_seen + int'(sf_scr_scrub_valid);
    end
  end

  // A leave waits for every snoop sent to the cluster, scrub queries
  // included, so the engine reports the cluster busy from each snoop flit
  // until the answer arrives. A cluster that times out, is fenced or is out
  // of coherency is not checked again before its next join.
  typedef bit [TRK_W+WAY_W-1:0] snoop_key_t;

  bit      snoops_open     [N_CLUSTERS][snoop_key_t];
  cl_vec_t busy_unchecked;
  int      busy_checks = 0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_unchecked = '1;
      for (int c = 0; c < N_CLUSTERS; c++) begin
        snoops_open[c].delete();
      end
    end else begin
      for (int c = 0; c < N_CLUSTERS; c++) begin
        if (!fen_all_active[c] || fen_all_fenced[c] || snp_fen_timeout[c]
            || snp_fen_credit_timeout[c]) begin
          busy_unchecked[c] = 1'b1;
          snoops_open[c].delete();
        end else if (fen_all_join[c]) begin
          busy_unchecked[c] = 1'b0;
        end
        if (!busy_unchecked[c] && snoops_open[c].size() != 0) begin
          busy_checks++;
          if (!snp_fen_busy[c]) begin
            fail($sformatf(
                 "cluster %0d not busy with %0d snoops unanswered", c, snoops_open[c].size()));
          end
        end
        if (ing_snp_srsp_valid[c]) begin
          snoops_open[c].delete({ing_snp_srsp[c].trk_idx, ing_snp_srsp[c].way});
        end
        if (hn_cl_snp_valid[c] && !busy_unchecked[c]) begin
          snoops_open[c][{hn_cl_snp_flit[c].trk_idx, hn_cl_snp_flit[c].way}] = 1'b1;
        end
      end
    end
  end

  // The wait of every snoop, from the request handshake at the engine to its
  // flit, is checked against WAIT_BASE plus the flits sent to the same
  // cluster and the cycles it had no credit in between.
  task automatic check_wait(int cluster, int start, int start_flits, int start_no_credit,
                            int start_dead, snp_flit_t flit);
    int flits;
    int no_credit;
    int bound;
    if (start < 0 || dead_total[cluster] != start_dead) begin
      return;
    end
    flits     = flits_total[cluster] - start_flits;
    no_credit = no_credit_total[cluster] - start_no_credit;
    bound     = WAIT_BASE + flits + no_credit;
    waits_checked++;
    if (bound - (cycle - start) < worst_slack) begin
      worst_slack = bound - (cycle - start);
    end
    if (cycle - start > bound) begin
      fail($sformatf(
           "snoop %0d/%0d to cluster %0d waited %0d cycles, bound %0d (%0d flits, %0d without credit)",
           flit.trk_idx,
           flit.way,
           cluster,
           cycle - start,
           bound,
           flits,
           no_credit
           ));
    end
  endtask

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < N_CLUSTERS; c++) begin
        credit_returned[c] = 0;
        flits_seen[c]      = 0;
      end
      for (int r = 0; r < TRK_DEPTH; r++) begin
        trk_start[r] = -1;
      end
      for (int i = 0; i < SCR_IDS; i++) begin
        scr_start[i] = -1;
      end
    end else begin
      // Flits of this cycle end their waits, counted up to the cycle before
      for (int c = 0; c < N_CLUSTERS; c++) begin
        if (hn_cl_snp_valid[c]) begin
          int key;
          key = int'(hn_cl_snp_flit[c].trk_idx) * SF_WAYS + int'(hn_cl_snp_flit[c].way);
          if (hn_cl_snp_flit[c].op == SNP_QUERY) begin
            check_wait(c, scr_start[key], scr_start_flits[key][c], scr_start_no_credit[key][c],
                       scr_start_dead[key][c], hn_cl_snp_flit[c]);
          end else begin
            check_wait(c, trk_start[hn_cl_snp_flit[c].trk_idx],
                       trk_start_flits[hn_cl_snp_flit[c].trk_idx][c],
                       trk_start_no_credit[hn_cl_snp_flit[c].trk_idx][c],
                       trk_start_dead[hn_cl_snp_flit[c].trk_idx][c], hn_cl_snp_flit[c]);
          end
        end
      end

      // Credit state of this cycle, as the ports show it
      for (int c = 0; c < N_CLUSTERS; c++) begin
        flits_seen[c] += int'(hn_cl_snp_valid[c]);
        flits_total[c] += int'(hn_cl_snp_valid[c]);
        if (credit_returned[c] <= flits_seen[c]) begin
          no_credit_total[c]++;
        end
        if (!fen_all_active[c] || fen_all_fenced[c]) begin
          dead_total[c]++;
        end
        if (!fen_all_active[c] || fen_all_join[c]) begin
          credit_returned[c] = 0;
          flits_seen[c]      = 0;
        end else begin
          credit_returned[c] += int'(cl_hn_snp_credit[c]);
        end
      end

      // Requests taken in this cycle start their waits
      if (trk_snp_req_valid && snp_trk_req_ready) begin
        trk_start[trk_snp_req.trk_idx] = cycle;
        for (int c = 0; c < N_CLUSTERS; c++) begin
          trk_start_flits[trk_snp_req.trk_idx][c]     = flits_total[c];
          trk_start_no_credit[trk_snp_req.trk_idx][c] = no_credit_total[c];
          trk_start_dead[trk_snp_req.trk_idx][c]      = dead_total[c];
        end
      end
      if (scr_snp_req_valid && snp_scr_req_ready) begin
        int key;
        key = int'(scr_snp_req.trk_idx) * SF_WAYS + int'(scr_snp_req.way);
        scr_start[key] = cycle;
        for (int c = 0; c < N_CLUSTERS; c++) begin
          scr_start_flits[key][c]     = flits_total[c];
          scr_start_no_credit[key][c] = no_credit_total[c];
          scr_start_dead[key][c]      = dead_total[c];
        end
      end
    end
  end

  // ==========================================================================
  // Drivers
  // ==========================================================================

  // Credits, snoop responses and the scrub side of the tracker and filter all
  // change on the falling edge.
  always @(negedge clk) begin
    lfsr_state = next_random(lfsr_state);

    if (tick_period != 0) begin
      fen_all_tick = (cycle % tick_period) == 0;
    end
    for (int c = 0; c < N_CLUSTERS; c++) begin
      if (slow_credit_q[c].size() != 0 && slow_credit_q[c][0] <= cycle) begin
        void'(slow_credit_q[c].pop_front());
        credit_manual[c]++;
      end
      cl_hn_snp_credit[c] = 1'b0;
      if (!fen_all_active[c]) begin
        credit_sent[c] = credit_manual[c] + credit_auto[c];
      end else if (credit_sent[c] < credit_manual[c] + credit_auto[c]) begin
        cl_hn_snp_credit[c] = 1'b1;
        credit_sent[c]++;
      end

      ing_snp_srsp_valid[c] = 1'b0;
      ing_snp_srsp[c]       = '0;
      if (manual_q[c].size() != 0 && manual_q[c][0].not_before <= cycle) begin
        resp_item_t item;
        item                  = manual_q[c].pop_front();
        ing_snp_srsp_valid[c] = 1'b1;
        ing_snp_srsp[c]       = item.msg;
      end else if (auto_q[c].size() != 0 && lfsr_state[c]) begin
        snp_flit_t flit;
        line_t     line;
        flit = auto_q[c].pop_front();
        line = addr_to_line(flit.addr);
        ing_snp_srsp_valid[c] = 1'b1;
        ing_snp_srsp[c].op = SRSP_SNP_RESP;
        ing_snp_srsp[c].trk_idx = flit.trk_idx;
        ing_snp_srsp[c].way = flit.way;
        ing_snp_srsp[c].state = hold_state.exists(hold_key(c, line)) ?
            hold_state[hold_key(c, line)] : CL_I;
      end
    end

    fen_snp_synd_ready  = !random_stall || lfsr_state[8];
    trk_scr_probe_ready = !random_stall || lfsr_state[9];
    trk_scr_clear_ready = !random_stall || lfsr_state[10];

    sf_scr_scrub_valid  = 1'b0;
    sf_scr_deferred     = 1'b0;
    sf_scr_scrub        = '0;
    if (answer_due == cycle && rate_mode) begin
      // Every second probe is deferred, the others scrub a set with nothing
      // to query
      rate_defer = !rate_defer;
      if (rate_defer) begin
        sf_scr_deferred = 1'b1;
      end else begin
        sf_scr_scrub_valid = 1'b1;
        sf_scr_scrub       = make_scrub(6'd56 + 6'(scrubs_seen % 8), '0);
        sf_scr_scrub.set   = probe_log[probe_log.size()-1];
      end
    end else if (answer_due == cycle) begin
      if (answer_q.size() == 0 || answer_q[0].deferred) begin
        sf_scr_deferred = 1'b1;
        if (answer_q.size() != 0) begin
          void'(answer_q.pop_front());
        end
      end else begin
        answer_item_t item;
        item               = answer_q.pop_front();
        sf_scr_scrub_valid = 1'b1;
        sf_scr_scrub       = item.scrub;
        sf_scr_scrub.set   = probe_log[probe_log.size()-1];
      end
    end
  end

  // ==========================================================================
  // Helpers
  // ==========================================================================

  task automatic step(int cycles = 1);
    repeat (cycles) @(negedge clk);
  endtask

  task automatic trk_request(trk_t idx, way_t way, snp_op_e op, line_t line, cl_vec_t targets);
    int waited;
    trk_snp_req_valid   = 1'b1;
    trk_snp_req.trk_idx = idx;
    trk_snp_req.way     = way;
    trk_snp_req.op      = op;
    trk_snp_req.line    = line;
    trk_snp_req.targets = targets;
    waited              = 0;
    #1;
    while (!snp_trk_req_ready) begin
      step();
      #1;
      waited++;
      if (waited > WAIT_LIMIT) begin
        fail($sformatf("tracker request %0d never accepted", idx));
        break;
      end
    end
    step();
    trk_snp_req_valid = 1'b0;
  endtask

  task automatic respond(int cluster, trk_t idx, way_t way, cl_state_e state, logic data = 1'b0,
                         int delay = 0);
    resp_item_t item;
    item.msg.op      = data ? SRSP_SNP_RESP_DATA : SRSP_SNP_RESP;
    item.msg.trk_idx = idx;
    item.msg.way     = way;
    item.msg.state   = state;
    item.not_before  = cycle + delay;
    manual_q[cluster].push_back(item);
  endtask

  task automatic pulse_tick();
    fen_all_tick = 1'b1;
    step();
    fen_all_tick = 1'b0;
    step();
  endtask

  task automatic join_cluster(int cluster, int credits);
    fen_all_fenced[cluster] = 1'b0;
    fen_all_active[cluster] = 1'b1;
    fen_all_join[cluster]   = 1'b1;
    step();
    fen_all_join[cluster] = 1'b0;
    credit_manual[cluster] += credits;
  endtask

  task automatic fence_cluster(int cluster);
    fen_all_fenced[cluster] = 1'b1;
    fen_all_active[cluster] = 1'b0;
  endtask

  // Wait for the snoop of a request at one cluster and check its fields
  task automatic expect_snoop(int cluster, trk_t idx, way_t way, snp_op_e op, line_t line);
    snp_flit_t flit;
    int        waited;
    waited = 0;
    while (rx_q[cluster].size() == 0 && waited < WAIT_LIMIT) begin
      step();
      waited++;
    end
    if (rx_q[cluster].size() == 0) begin
      fail($sformatf("no snoop for %0d at cluster %0d", idx, cluster));
      return;
    end
    flit = rx_q[cluster].pop_front();
    if (flit.trk_idx !== idx || flit.way !== way || flit.op !== op || flit.addr !== line_to_addr(
            line, INSTANCE
        )) begin
      fail($sformatf(
           "cluster %0d got snoop %0d/%0d op %0d addr %h, expected %0d/%0d op %0d",
           cluster,
           flit.trk_idx,
           flit.way,
           flit.op,
           flit.addr,
           idx,
           way,
           op
           ));
    end
  endtask

  task automatic expect_no_snoop(int cluster);
    if (rx_q[cluster].size() != 0) begin
      fail($sformatf(
           "cluster %0d got an unexpected snoop for %0d", cluster, rx_q[cluster][0].trk_idx));
      rx_q[cluster].delete();
    end
  endtask

  task automatic expect_result(trk_t idx, cl_vec_t invalid, cl_vec_t kept, cl_vec_t timed_out,
                               logic data = 1'b0, cl_t source = '0, logic bad = 1'b0);
    int          waited;
    int          found;
    snp_result_t result;
    waited = 0;
    found  = -1;
    while (found < 0 && waited < WAIT_LIMIT) begin
      foreach (trk_results[i]) begin
        if (found < 0 && trk_results[i].trk_idx == idx) begin
          found = i;
        end
      end
      if (found < 0) begin
        step();
        waited++;
      end
    end
    if (found < 0) begin
      fail($sformatf("no result for %0d", idx));
      return;
    end
    result = trk_results[found];
    trk_results.delete(found);
    trk_result_cycle.delete(found);
    if (result.invalid !== invalid || result.kept !== kept || result.timed_out !== timed_out ||
        result.data !== data || (data && result.data_source !== source) || result.bad !== bad) begin
      fail($sformatf(
           {
             "result %0d: invalid %b kept %b timed out %b data %b/%0d bad %b, ",
             "expected %b %b %b %b/%0d %b"
           },
           idx,
           result.invalid,
           result.kept,
           result.timed_out,
           result.data,
           result.data_source,
           result.bad,
           invalid,
           kept,
           timed_out,
           data,
           source,
           bad
           ));
    end
  endtask

  task automatic expect_no_result(trk_t idx);
    foreach (trk_results[i]) begin
      if (trk_results[i].trk_idx == idx) begin
        fail($sformatf("early result for %0d", idx));
      end
    end
  endtask

  // Word 1 of a refused response is its SRSP flit header
  function automatic logic [31:0] srsp_header(srsp_op_e op, trk_t idx, way_t way, cl_state_e state);
    srsp_msg_t msg;
    msg = '{op: op, trk_idx: idx, way: way, state: state};
    return 32'({msg, ^msg});
  endfunction

  // The identifier is the tracker index; word 1 is checked when given.
  task automatic expect_synd(synd_src_e src, int cluster, trk_t idx, way_t way,
                             bit check_line = 1'b0, logic [31:0] line = '0);
    int waited;
    waited = 0;
    while (synd_log.size() == 0 && waited < 40) begin
      step();
      waited++;
    end
    if (synd_log.size() == 0) begin
      fail($sformatf("no syndrome for cluster %0d, %0d/%0d", cluster, idx, way));
      return;
    end
    if (synd_log[0].src !== src || int'(synd_log[0].cluster) != cluster ||
        synd_log[0].ident !== 12'(idx) || (check_line && synd_log[0].line !== line)) begin
      fail($sformatf(
           "syndrome src %0d cluster %0d ident %h word 1 %h, expected %0d %0d %h %h (way %0d)",
           synd_log[0].src,
           synd_log[0].cluster,
           synd_log[0].ident,
           synd_log[0].line,
           src,
           cluster,
           12'(idx),
           line,
           way
           ));
    end
    void'(synd_log.pop_front());
  endtask

  task automatic expect_quiet(string where);
    if (trk_results.size() != 0) begin
      fail($sformatf(
           "%s: %0d results left, first for %0d", where, trk_results.size(), trk_results[0].trk_idx
           ));
      trk_results.delete();
      trk_result_cycle.delete();
    end
    if (synd_log.size() != 0) begin
      fail($sformatf(
           "%s: %0d syndromes left, first src %0d cluster %0d",
           where,
           synd_log.size(),
           synd_log[0].src,
           synd_log[0].cluster
           ));
      synd_log.delete();
    end
    if (timeout_log.size() != 0) begin
      fail($sformatf("%s: timeout pulse %b", where, timeout_log[0]));
      timeout_log.delete();
    end
    for (int c = 0; c < N_CLUSTERS; c++) begin
      expect_no_snoop(c);
    end
  endtask

  // Reference of the response rule, from the cluster's snoop table
  function automatic logic rule_legal(snp_op_e op, cl_state_e state, logic data);
    logic [RESULT_KINDS-1:0] allowed;
    int                      kind;
    case (op)
      SNP_SHARED:        allowed = 10'b10_0100_0011;
      SNP_UNIQUE:        allowed = 10'b00_0010_0001;
      SNP_INVALID:       allowed = 10'b00_0000_0001;
      SNP_CLEAN_SHARED:  allowed = 10'b00_1100_0111;
      SNP_CLEAN_INVALID: allowed = 10'b00_0010_0001;
      SNP_QUERY:         allowed = 10'b00_0001_1111;
      default:           allowed = '0;
    endcase
    kind = int'(state) + (data ? 5 : 0);
    return allowed[kind];
  endfunction

  // ==========================================================================
  // Tests
  // ==========================================================================

  task automatic test_multicast();
    line_t line;
    line = 32'h0012_3456;
    trk_request(6'd5, 3'd2, SNP_SHARED, line, 6'b01_0101);
    expect_snoop(0, 6'd5, 3'd2, SNP_SHARED, line);
    expect_snoop(2, 6'd5, 3'd2, SNP_SHARED, line);
    expect_snoop(4, 6'd5, 3'd2, SNP_SHARED, line);
    step(3);
    expect_no_result(6'd5);
    respond(0, 6'd5, 3'd2, CL_I);
    respond(2, 6'd5, 3'd2, CL_S);
    respond(4, 6'd5, 3'd2, CL_O, 1'b1, 6);
    step(3);
    expect_no_result(6'd5);
    expect_result(6'd5, 6'b00_0001, 6'b01_0100, '0, 1'b1, 3'd4);

    // Back to back on different indices and ops
    trk_request(6'd6, 3'd0, SNP_UNIQUE, line + 1, 6'b10_0000);
    trk_request(6'd7, 3'd1, SNP_CLEAN_SHARED, line + 2, 6'b10_0001);
    expect_snoop(5, 6'd6, 3'd0, SNP_UNIQUE, line + 1);
    expect_snoop(5, 6'd7, 3'd1, SNP_CLEAN_SHARED, line + 2);
    expect_snoop(0, 6'd7, 3'd1, SNP_CLEAN_SHARED, line + 2);
    respond(5, 6'd6, 3'd0, CL_I, 1'b1);
    respond(5, 6'd7, 3'd1, CL_E, 1'b1);
    respond(0, 6'd7, 3'd1, CL_S);
    expect_result(6'd6, 6'b10_0000, '0, '0, 1'b1, 3'd5);
    expect_result(6'd7, '0, 6'b10_0001, '0, 1'b1, 3'd5);

    // No targets completes at once
    trk_request(6'd8, 3'd0, SNP_INVALID, line + 3, '0);
    expect_result(6'd8, '0, '0, '0);
    step(5);
    expect_quiet("multicast");
  endtask

  task automatic test_credits();
    line_t line;
    line = 32'h0000_0400;

    // Cluster 1 holds no credits, cluster 3 does
    trk_request(6'd10, 3'd0, SNP_INVALID, line, 6'b00_1010);
    expect_snoop(3, 6'd10, 3'd0, SNP_INVALID, line);
    trk_request(6'd11, 3'd0, SNP_INVALID, line + 1, 6'b00_1000);
    trk_request(6'd12, 3'd0, SNP_INVALID, line + 2, 6'b00_1001);
    expect_snoop(3, 6'd11, 3'd0, SNP_INVALID, line + 1);
    expect_snoop(3, 6'd12, 3'd0, SNP_INVALID, line + 2);
    expect_snoop(0, 6'd12, 3'd0, SNP_INVALID, line + 2);
    respond(3, 6'd11, 3'd0, CL_I);
    respond(3, 6'd12, 3'd0, CL_I);
    respond(0, 6'd12, 3'd0, CL_I);
    expect_result(6'd11, 6'b00_1000, '0, '0);
    expect_result(6'd12, 6'b00_1001, '0, '0);
    respond(3, 6'd10, 3'd0, CL_I);

    // More snoops for cluster 1 than it has credits for: each request is
    // taken at once and cluster 3 gets its part without waiting
    trk_request(6'd13, 3'd0, SNP_INVALID, line + 3, 6'b00_0010);
    trk_request(6'd14, 3'd0, SNP_INVALID, line + 4, 6'b00_0010);
    trk_request(6'd15, 3'd0, SNP_INVALID, line + 5, 6'b00_0010);
    trk_request(6'd16, 3'd0, SNP_INVALID, line + 6, 6'b00_1010);
    #1;
    if (!snp_trk_req_ready) begin
      fail("tracker not ready while only cluster 1 lacks credits");
    end
    step(3);
    expect_snoop(3, 6'd16, 3'd0, SNP_INVALID, line + 6);
    step(10);
    expect_no_snoop(1);
    expect_no_result(6'd10);

    // Two credits send exactly two snoops, lowest entries first
    credit_manual[1] += 2;
    step(10);
    if (rx_q[1].size() != 2) begin
      fail($sformatf("cluster 1 got %0d snoops for two credits", rx_q[1].size()));
    end
    expect_snoop(1, 6'd10, 3'd0, SNP_INVALID, line);
    expect_snoop(1, 6'd13, 3'd0, SNP_INVALID, line + 3);
    auto_credit[1] = 1'b1;
    credit_manual[1] += 2;
    expect_snoop(1, 6'd14, 3'd0, SNP_INVALID, line + 4);
    expect_snoop(1, 6'd15, 3'd0, SNP_INVALID, line + 5);
    expect_snoop(1, 6'd16, 3'd0, SNP_INVALID, line + 6);
    respond(1, 6'd10, 3'd0, CL_I);
    respond(1, 6'd13, 3'd0, CL_I);
    respond(1, 6'd14, 3'd0, CL_I);
    respond(1, 6'd15, 3'd0, CL_I);
    respond(1, 6'd16, 3'd0, CL_I);
    respond(3, 6'd16, 3'd0, CL_I);
    expect_result(6'd10, 6'b00_1010, '0, '0);
    expect_result(6'd13, 6'b00_0010, '0, '0);
    expect_result(6'd14, 6'b00_0010, '0, '0);
    expect_result(6'd15, 6'b00_0010, '0, '0);
    expect_result(6'd16, 6'b00_1010, '0, '0);
    step(5);
    expect_quiet("credits");
  endtask

  task automatic test_merge();
    line_t line;
    int    first_cycle;
    line = 32'h0000_0800;

    // Answers of one request in one cycle
    trk_request(6'd20, 3'd3, SNP_SHARED, line, 6'b11_0101);
    expect_snoop(0, 6'd20, 3'd3, SNP_SHARED, line);
    expect_snoop(2, 6'd20, 3'd3, SNP_SHARED, line);
    expect_snoop(4, 6'd20, 3'd3, SNP_SHARED, line);
    expect_snoop(5, 6'd20, 3'd3, SNP_SHARED, line);
    respond(0, 6'd20, 3'd3, CL_I, 1'b0, 2);
    respond(2, 6'd20, 3'd3, CL_S, 1'b1, 2);
    respond(4, 6'd20, 3'd3, CL_S, 1'b0, 2);
    respond(5, 6'd20, 3'd3, CL_I, 1'b0, 2);
    expect_result(6'd20, 6'b10_0001, 6'b01_0100, '0, 1'b1, 3'd2);

    // Requests completing together report one a cycle
    trk_request(6'd21, 3'd0, SNP_CLEAN_INVALID, line + 1, 6'b00_0001);
    trk_request(6'd22, 3'd0, SNP_CLEAN_INVALID, line + 2, 6'b00_0100);
    trk_request(6'd23, 3'd0, SNP_CLEAN_INVALID, line + 3, 6'b00_1000);
    trk_request(6'd24, 3'd0, SNP_CLEAN_INVALID, line + 4, 6'b01_0000);
    expect_snoop(0, 6'd21, 3'd0, SNP_CLEAN_INVALID, line + 1);
    expect_snoop(2, 6'd22, 3'd0, SNP_CLEAN_INVALID, line + 2);
    expect_snoop(3, 6'd23, 3'd0, SNP_CLEAN_INVALID, line + 3);
    expect_snoop(4, 6'd24, 3'd0, SNP_CLEAN_INVALID, line + 4);
    respond(0, 6'd21, 3'd0, CL_I, 1'b1, 2);
    respond(2, 6'd22, 3'd0, CL_I, 1'b0, 2);
    respond(3, 6'd23, 3'd0, CL_I, 1'b1, 2);
    respond(4, 6'd24, 3'd0, CL_I, 1'b0, 2);
    step(12);
    if (trk_results.size() != 4) begin
      fail($sformatf("%0d results of four completing together", trk_results.size()));
    end else begin
      first_cycle = trk_result_cycle[0];
      foreach (trk_result_cycle[i]) begin
        if (trk_result_cycle[i] != first_cycle + i) begin
          fail("results completing together were not reported on consecutive cycles");
        end
      end
    end
    expect_result(6'd21, 6'b00_0001, '0, '0, 1'b1, 3'd0);
    expect_result(6'd22, 6'b00_0100, '0, '0);
    expect_result(6'd23, 6'b00_1000, '0, '0, 1'b1, 3'd3);
    expect_result(6'd24, 6'b01_0000, '0, '0);
    step(5);
    expect_quiet("merge");
  endtask

  task automatic test_bad();
    line_t line;
    line = 32'h0000_0c00;

    // Not a target, data on SnpInvalid, a state SnpInvalid never leaves
    trk_request(6'd30, 3'd5, SNP_INVALID, line, 6'b00_0100);
    expect_snoop(2, 6'd30, 3'd5, SNP_INVALID, line);
    respond(3, 6'd30, 3'd5, CL_I);
    expect_synd(SYN_BAD_SRSP, 3, 6'd30, 3'd5, 1'b1, srsp_header(SRSP_SNP_RESP, 6'd30, 3'd5, CL_I));
    respond(2, 6'd30, 3'd5, CL_I, 1'b1);
    expect_synd(SYN_BAD_SRSP, 2, 6'd30, 3'd5);
    respond(2, 6'd30, 3'd5, CL_S);
    expect_synd(SYN_BAD_SRSP, 2, 6'd30, 3'd5, 1'b1, srsp_header(SRSP_SNP_RESP, 6'd30, 3'd5, CL_S));
    step(5);
    expect_no_result(6'd30);

    // Wrong way in the snoop ID
    respond(2, 6'd30, 3'd4, CL_I);
    expect_synd(SYN_BAD_SRSP, 2, 6'd30, 3'd4);
    respond(2, 6'd30, 3'd5, CL_I);
    expect_result(6'd30, 6'b00_0100, '0, '0, 1'b0, '0, 1'b1);

    // After completion the snoop ID is unexpected
    respond(2, 6'd30, 3'd5, CL_I, 1'b0, 3);
    expect_synd(SYN_BAD_SRSP, 2, 6'd30, 3'd5);

    // Duplicate while outstanding
    trk_request(6'd31, 3'd0, SNP_SHARED, line + 1, 6'b00_0011);
    expect_snoop(0, 6'd31, 3'd0, SNP_SHARED, line + 1);
    expect_snoop(1, 6'd31, 3'd0, SNP_SHARED, line + 1);
    respond(0, 6'd31, 3'd0, CL_S);
    respond(0, 6'd31, 3'd0, CL_S);
    expect_synd(SYN_BAD_SRSP, 0, 6'd31, 3'd0);
    respond(1, 6'd31, 3'd0, CL_I);
    expect_result(6'd31, 6'b00_0010, 6'b00_0001, '0, 1'b0, '0, 1'b1);

    // Never issued
    respond(4, 6'd50, 3'd1, CL_I);
    expect_synd(SYN_BAD_SRSP, 4, 6'd50, 3'd1);

    // CompAck routed here by mistake
    begin
      resp_item_t item;
      item.msg.op      = SRSP_COMP_ACK;
      item.msg.trk_idx = 6'd51;
      item.msg.way     = '0;
      item.msg.state   = CL_I;
      item.not_before  = cycle;
      manual_q[5].push_back(item);
    end
    expect_synd(SYN_BAD_SRSP, 5, 6'd51, 3'd0);
    step(5);
    expect_quiet("bad responses");
  endtask

  // Every op against every state, with and without data
  task automatic test_rule();
    int    idx;
    line_t line;
    logic  legal;
    line = 32'h0000_1000;
    idx  = 0;
    for (int op = 0; op <= int'(SNP_QUERY); op++) begin
      for (int kind = 0; kind < RESULT_KINDS; kind++) begin
        cl_state_e state;
        logic      data;
        state = cl_state_e'(kind % 5);
        data  = kind >= 5;
        legal = rule_legal(snp_op_e'(op), state, data);
        trk_request(trk_t'(idx), 3'd1, snp_op_e'(op), line, 6'b00_0001);
        expect_snoop(0, trk_t'(idx), 3'd1, snp_op_e'(op), line);
        respond(0, trk_t'(idx), 3'd1, state, data);
        if (legal) begin
          expect_result(trk_t'(idx), (state == CL_I) ? 6'b00_0001 : '0,
                        (state == CL_I) ? '0 : 6'b00_0001, '0, data, '0);
        end else begin
          expect_synd(SYN_BAD_SRSP, 0, trk_t'(idx), 3'd1);
          expect_no_result(trk_t'(idx));
          respond(0, trk_t'(idx), 3'd1, CL_I);
          expect_result(trk_t'(idx), 6'b00_0001, '0, '0, 1'b0, '0, 1'b1);
        end
        idx  = (idx + 1) % 48;
        line = line + 1;
      end
    end
    step(5);
    expect_quiet("response rule");
  endtask

  task automatic test_timeout();
    line_t line;
    line = 32'h0000_1400;
    trk_request(6'd40, 3'd6, SNP_INVALID, line, 6'b11_0000);
    expect_snoop(4, 6'd40, 3'd6, SNP_INVALID, line);
    expect_snoop(5, 6'd40, 3'd6, SNP_INVALID, line);
    respond(4, 6'd40, 3'd6, CL_I);
    for (int tick = 0; tick < 7; tick++) begin
      pulse_tick();
    end
    step(3);
    if (timeout_log.size() != 0) begin
      fail("timeout before the eighth tick");
    end
    expect_no_result(6'd40);
    pulse_tick();
    step(3);
    if (timeout_log.size() != 1 || timeout_log[0] !== 6'b10_0000) begin
      fail("no single timeout pulse for cluster 5 at the eighth tick");
    end
    timeout_log.delete();
    expect_fen_line(5, line);
    expect_synd(SYN_TIMEOUT, 5, 6'd40, 3'd6, 1'b1, 32'(line));
    expect_result(6'd40, 6'b11_0000, '0, 6'b10_0000);

    // A late answer is refused
    respond(5, 6'd40, 3'd6, CL_I);
    expect_synd(SYN_BAD_SRSP, 5, 6'd40, 3'd6);

    // The age restarts at issue
    trk_request(6'd40, 3'd6, SNP_INVALID, line, 6'b10_0000);
    expect_snoop(5, 6'd40, 3'd6, SNP_INVALID, line);
    for (int tick = 0; tick < 7; tick++) begin
      pulse_tick();
    end
    respond(5, 6'd40, 3'd6, CL_I);
    expect_result(6'd40, 6'b10_0000, '0, '0);
    pulse_tick();
    step(5);
    expect_quiet("timeout");
  endtask

  task automatic expect_fen_line(int cluster, line_t line);
    if (fen_line_seen[cluster] !== line) begin
      fail($sformatf(
           "fence line of cluster %0d is %h, expected %h", cluster, fen_line_seen[cluster], line));
    end
    fen_line_seen[cluster] = 'x;
  endtask

  // Two clusters whose snoops expire in one tick each name their own snoop
  task automatic test_timeout_two();
    line_t line_a;
    line_t line_b;
    line_a = 32'h0000_1480;
    line_b = 32'h0000_14c0;
    trk_request(6'd44, 3'd2, SNP_INVALID, line_a, 6'b00_1000);
    trk_request(6'd45, 3'd3, SNP_SHARED, line_b, 6'b01_0000);
    expect_snoop(3, 6'd44, 3'd2, SNP_INVALID, line_a);
    expect_snoop(4, 6'd45, 3'd3, SNP_SHARED, line_b);
    for (int tick = 0; tick < 8; tick++) begin
      pulse_tick();
    end
    step(3);
    if (timeout_log.size() != 1 || timeout_log[0] !== 6'b01_1000) begin
      fail("no single timeout pulse for clusters 3 and 4");
    end
    timeout_log.delete();
    expect_fen_line(3, line_a);
    expect_fen_line(4, line_b);
    step(10);
    if (synd_log.size() == 2 && int'(synd_log[0].cluster) == 4) begin
      synd_log.push_back(synd_log.pop_front());
    end
    expect_synd(SYN_TIMEOUT, 3, 6'd44, 3'd2, 1'b1, 32'(line_a));
    expect_synd(SYN_TIMEOUT, 4, 6'd45, 3'd3, 1'b1, 32'(line_b));
    expect_result(6'd44, 6'b00_1000, '0, 6'b00_1000);
    expect_result(6'd45, 6'b01_0000, '0, 6'b01_0000);
    step(5);
    expect_quiet("two timeouts");
  endtask

  task automatic test_fence();
    line_t line;
    line = 32'h0000_1800;

    // Fence while a snoop waits on the cluster
    trk_request(6'd41, 3'd0, SNP_UNIQUE, line, 6'b00_0110);
    expect_snoop(1, 6'd41, 3'd0, SNP_UNIQUE, line);
    expect_snoop(2, 6'd41, 3'd0, SNP_UNIQUE, line);
    respond(2, 6'd41, 3'd0, CL_I, 1'b1);
    step(4);
    expect_no_result(6'd41);
    fence_cluster(1);
    expect_result(6'd41, 6'b00_0110, '0, 6'b00_0010, 1'b1, 3'd2);

    // Nothing goes to a fenced cluster
    trk_request(6'd42, 3'd0, SNP_INVALID, line + 1, 6'b00_1010);
    trk_request(6'd43, 3'd0, SNP_INVALID, line + 2, 6'b00_0010);
    expect_result(6'd43, 6'b00_0010, '0, 6'b00_0010);
    expect_snoop(3, 6'd42, 3'd0, SNP_INVALID, line + 1);
    respond(3, 6'd42, 3'd0, CL_I);
    expect_result(6'd42, 6'b00_1010, '0, 6'b00_0010);
    step(10);
    expect_no_snoop(1);

    // A snoop queued without credits is dropped by the fence
    auto_credit[1] = 1'b0;
    join_cluster(1, 0);
    step(2);
    trk_request(6'd44, 3'd0, SNP_INVALID, line + 3, 6'b00_0010);
    step(10);
    expect_no_snoop(1);
    expect_no_result(6'd44);
    fence_cluster(1);
    expect_result(6'd44, 6'b00_0010, '0, 6'b00_0010);
    step(10);
    auto_credit[1] = 1'b1;
    join_cluster(1, 4);
    step(20);
    expect_no_snoop(1);
    trk_request(6'd45, 3'd0, SNP_INVALID, line + 4, 6'b00_0010);
    expect_snoop(1, 6'd45, 3'd0, SNP_INVALID, line + 4);
    respond(1, 6'd45, 3'd0, CL_I);
    expect_result(6'd45, 6'b00_0010, '0, '0);

    // A cluster that leaves without a fence counts as gone too
    trk_request(6'd46, 3'd0, SNP_INVALID, line + 5, 6'b00_1000);
    expect_snoop(3, 6'd46, 3'd0, SNP_INVALID, line + 5);
    step(4);
    fen_all_active[3] = 1'b0;
    expect_result(6'd46, 6'b00_1000, '0, 6'b00_1000);
    trk_request(6'd47, 3'd0, SNP_INVALID, line + 6, 6'b00_1000);
    expect_result(6'd47, 6'b00_1000, '0, 6'b00_1000);
    join_cluster(3, 4);
    step(5);
    expect_quiet("fence");
  endtask

  // Cluster 1 rejoins with no credits and gets none until told
  task automatic starve_cluster_1();
    auto_credit[1] = 1'b0;
    fence_cluster(1);
    step(6);
    join_cluster(1, 0);
    step(2);
  endtask

  // Snoops to a cluster without credits never hold back the others
  task automatic test_per_target();
    line_t   line;
    int      healthy  [40];
    int      start;
    cl_vec_t answered;
    bit      seen     [40];
    line = 32'h0000_2000;
    starve_cluster_1();
    auto_answer = 6'b11_1101;

    // Forty requests, each to cluster 1 and one other, one a cycle
    start       = cycle;
    for (int i = 0; i < 40; i++) begin
      healthy[i] = (i % 5 == 0) ? 0 : (i % 5) + 1;
      trk_request(trk_t'(i), 3'd0, SNP_UNIQUE, line + i, cl_vec_t'((1 << healthy[i]) | 2));
    end
    if (cycle - start != 40) begin
      fail($sformatf("forty requests took %0d cycles while cluster 1 had no credit", cycle - start
           ));
    end
    step(10);
    for (int i = 0; i < 40; i++) begin
      expect_snoop(healthy[i], trk_t'(i), 3'd0, SNP_UNIQUE, line + i);
    end
    expect_no_snoop(1);
    if (trk_results.size() != 0) begin
      fail("a result came while cluster 1 held every snoop");
    end

    // An answer to a snoop that has not left is refused
    respond(1, 6'd0, 3'd0, CL_I);
    expect_synd(SYN_BAD_SRSP, 1, 6'd0, 3'd0);
    step(3);
    expect_no_result(6'd0);

    // Credits come back and every held snoop leaves once
    auto_answer[1] = 1'b1;
    auto_credit[1] = 1'b1;
    credit_manual[1] += 4;
    start = cycle;
    while (rx_q[1].size() < 40 && cycle - start < WAIT_LIMIT) begin
      step();
    end
    step(5);
    if (rx_q[1].size() != 40) begin
      fail($sformatf("cluster 1 got %0d of 40 held snoops", rx_q[1].size()));
    end
    foreach (rx_q[1][i]) begin
      int idx;
      idx = int'(rx_q[1][i].trk_idx);
      if (idx >= 40 || seen[idx] || rx_q[1][i].addr !== line_to_addr(line + idx, INSTANCE)) begin
        fail($sformatf("cluster 1 got snoop %0d twice or with a wrong address", idx));
      end else begin
        seen[idx] = 1'b1;
      end
    end
    rx_q[1].delete();
    for (int i = 0; i < 40; i++) begin
      answered = cl_vec_t'((1 << healthy[i]) | 2);
      expect_result(trk_t'(i), answered, '0, '0, 1'b0, '0, i == 0);
    end
    auto_answer = '0;
    step(5);
    expect_quiet("per target");
  endtask

  // A multicast that has reached some targets when another is fenced
  task automatic test_unsent_fence();
    line_t line;
    line = 32'h0000_2400;
    starve_cluster_1();
    trk_request(6'd50, 3'd2, SNP_INVALID, line, 6'b01_0110);
    expect_snoop(2, 6'd50, 3'd2, SNP_INVALID, line);
    expect_snoop(4, 6'd50, 3'd2, SNP_INVALID, line);
    respond(2, 6'd50, 3'd2, CL_I);
    step(5);
    expect_no_result(6'd50);
    fence_cluster(1);
    step(5);
    expect_no_result(6'd50);
    respond(4, 6'd50, 3'd2, CL_I);
    expect_result(6'd50, 6'b01_0110, '0, 6'b00_0010);

    // The old snoop never reaches the cluster's next session
    step(6);
    auto_credit[1] = 1'b1;
    join_cluster(1, 4);
    step(20);
    expect_no_snoop(1);
    step(5);
    expect_quiet("unsent fence");
  endtask

  // A snoop still waiting for a credit times out and is never sent
  task automatic test_unsent_timeout();
    line_t line;
    line = 32'h0000_2800;
    starve_cluster_1();
    trk_request(6'd51, 3'd1, SNP_CLEAN_INVALID, line, 6'b00_0010);
    step(5);
    for (int tick = 0; tick < 7; tick++) begin
      pulse_tick();
    end
    step(3);
    if (credit_timeout_log.size() != 0) begin
      fail("unsent snoop timed out before the eighth tick");
    end
    pulse_tick();
    step(3);
    if (credit_timeout_log.size() != 1 || credit_timeout_log[0] !== 6'b00_0010) begin
      fail("no single credit timeout pulse for cluster 1 at the eighth tick");
    end
    credit_timeout_log.delete();
    if (timeout_log.size() != 0) begin
      fail($sformatf("credit wait raised a snoop answer timeout, pulse %b", timeout_log[0]));
      timeout_log.delete();
    end
    expect_fen_line(1, line);

    // A credit wait is logged by the fence unit, not here
    step(10);
    if (synd_log.size() != 0) begin
      fail($sformatf("credit wait logged by the snoop engine, source %0d", synd_log[0].src));
      synd_log.delete();
    end

    // The fence that follows completes the snoop, and it never leaves
    step(3);
    expect_no_result(6'd51);
    fence_cluster(1);
    expect_result(6'd51, 6'b00_0010, '0, 6'b00_0010);
    step(6);
    auto_credit[1] = 1'b1;
    join_cluster(1, 4);
    step(20);
    expect_no_snoop(1);
    step(5);
    expect_quiet("unsent timeout");
  endtask

  // A slow cluster that keeps to every timed wait is never fenced, however
  // long its backlog: 56 snoops, 4 credits, each credit and answer coming
  // 100 cycles after the snoop, and a tick every 128 cycles
  task automatic test_slow_cluster();
    line_t line;
    int    start;
    line = 32'h0000_3000;
    fence_cluster(2);
    step(6);
    auto_credit[2] = 1'b0;
    join_cluster(2, 4);
    slow_delay[2] = 100;
    tick_period   = 128;
    for (int i = 0; i < 56; i++) begin
      trk_request(trk_t'(i), 3'd0, SNP_SHARED, line + i, 6'b00_0100);
    end
    start = cycle;
    while (trk_results.size() < 56 && cycle - start < 3000) begin
      step();
    end
    if (timeout_log.size() != 0 || credit_timeout_log.size() != 0) begin
      fail("slow cluster timed out");
      timeout_log.delete();
      credit_timeout_log.delete();
    end
    for (int i = 0; i < 56; i++) begin
      expect_result(trk_t'(i), 6'b00_0100, '0, '0);
    end
    rx_q[2].delete();
    tick_period = 0;
    slow_delay[2] = 0;
    auto_credit[2] = 1'b1;
    step(120);
    expect_quiet("slow cluster");
  endtask

  // Block reset while snoops wait for credits and answers
  task automatic test_reset();
    line_t line;
    line = 32'h0000_2c00;
    starve_cluster_1();
    trk_request(6'd52, 3'd0, SNP_INVALID, line, 6'b00_1010);
    trk_request(6'd53, 3'd0, SNP_SHARED, line + 1, 6'b00_0010);
    expect_snoop(3, 6'd52, 3'd0, SNP_INVALID, line);
    step(2);

    rst_n = 1'b0;
    fen_all_active = '0;
    fen_all_fenced = '1;
    step(2);
    for (int c = 0; c < N_CLUSTERS; c++) begin
      rx_q[c].delete();
      auto_q[c].delete();
      manual_q[c].delete();
    end
    trk_results.delete();
    trk_result_cycle.delete();
    synd_log.delete();
    timeout_log.delete();
    credit_timeout_log.delete();
    rst_n = 1'b1;
    step(2);

    // First cycles after reset: nothing old leaves
    auto_credit = '1;
    for (int c = 0; c < N_CLUSTERS; c++) begin
      join_cluster(c, 4);
    end
    step(20);
    expect_quiet("reset");

    trk_request(6'd52, 3'd0, SNP_INVALID, line, 6'b00_1010);
    expect_snoop(1, 6'd52, 3'd0, SNP_INVALID, line);
    expect_snoop(3, 6'd52, 3'd0, SNP_INVALID, line);
    respond(1, 6'd52, 3'd0, CL_I);
    respond(3, 6'd52, 3'd0, CL_I);
    expect_result(6'd52, 6'b00_1010, '0, '0);
    step(5);
    expect_quiet("after reset");
  endtask

  function automatic sf_scrub_t make_scrub(trk_t idx, way_vec_t query);
    sf_scrub_t scrub;
    scrub         = '0;
    scrub.trk_idx = idx;
    scrub.query   = query;
    for (int w = 0; w < SF_WAYS; w++) begin
      scrub.tags[w] = tag_t'(32'h100 * (int'(idx) + 1) + w);
    end
    return scrub;
  endfunction

  function automatic line_t scrub_line(sf_scrub_t scrub, set_t set, int way);
    return {scrub.tags[way], set};
  endfunction

  task automatic answer_scrub(sf_scrub_t scrub);
    answer_item_t item;
    item.deferred = 1'b0;
    item.scrub    = scrub;
    answer_q.push_back(item);
  endtask

  task automatic answer_deferred();
    answer_item_t item;
    item.deferred = 1'b1;
    item.scrub    = '0;
    answer_q.push_back(item);
  endtask

  task automatic expect_clear(trk_t idx, set_t set, scrub_clear_t clear);
    int waited;
    int found;
    waited = 0;
    found  = -1;
    while (found < 0 && waited < WAIT_LIMIT) begin
      foreach (clear_log[i]) begin
        if (found < 0 && clear_log[i].trk_idx == idx) begin
          found = i;
        end
      end
      if (found < 0) begin
        step();
        waited++;
      end
    end
    if (found < 0) begin
      fail($sformatf("no scrub clear for %0d", idx));
      return;
    end
    if (clear_log[found].set !== set || clear_log[found].clear !== clear) begin
      fail($sformatf(
           "scrub clear for %0d: set %0d clear %h, expected %0d %h",
           idx,
           clear_log[found].set,
           clear_log[found].clear,
           set,
           clear
           ));
    end
    clear_log.delete(found);
  endtask

  task automatic expect_done(trk_t idx);
    int waited;
    int found;
    waited = 0;
    found  = -1;
    while (found < 0 && waited < WAIT_LIMIT) begin
      foreach (done_log[i]) begin
        if (found < 0 && done_log[i] == idx) begin
          found = i;
        end
      end
      if (found < 0) begin
        step();
        waited++;
      end
    end
    if (found < 0) begin
      fail($sformatf("no scrub done for %0d", idx));
      return;
    end
    done_log.delete(found);
  endtask

  task automatic test_scrub();
    sf_scrub_t    scrub_a;
    sf_scrub_t    scrub_b;
    sf_scrub_t    scrub_c;
    sf_scrub_t    scrub_d;
    scrub_clear_t clear;
    int           probes;

    // Entry 60 on set 0: ways 1, 3 and 6
    scrub_a                                                = make_scrub(6'd60, 8'b0100_1010);
    scrub_a.holders[1]                                     = 6'b00_0101;
    scrub_a.holders[3]                                     = 6'b00_0010;
    scrub_a.holders[6]                                     = 6'b00_1111;
    hold_state[hold_key(2, scrub_line(scrub_a, 11'd0, 1))] = CL_S;
    hold_state[hold_key(0, scrub_line(scrub_a, 11'd0, 6))] = CL_S;
    hold_state[hold_key(2, scrub_line(scrub_a, 11'd0, 6))] = CL_E;
    hold_state[hold_key(3, scrub_line(scrub_a, 11'd0, 6))] = CL_M;

    // Entry 61 on set 1 after a deferral: cluster 5 stays silent
    scrub_b                                                = make_scrub(6'd61, 8'b0000_0001);
    scrub_b.holders[0]                                     = 6'b11_0000;

    // Entry 62 on set 2 finishes while entry 61 waits
    scrub_c                                                = make_scrub(6'd62, 8'b0010_0100);
    scrub_c.holders[2]                                     = 6'b00_0011;
    scrub_c.holders[5]                                     = 6'b01_0000;
    hold_state[hold_key(4, scrub_line(scrub_c, 11'd2, 5))] = CL_O;
    hold_state[hold_key(1, scrub_line(scrub_c, 11'd2, 2))] = CL_S;

    // Entry 63 on set 3 has nothing to query
    scrub_d                                                = make_scrub(6'd63, 8'b0000_0000);

    answer_scrub(scrub_a);
    answer_deferred();
    answer_scrub(scrub_b);
    answer_scrub(scrub_c);
    answer_scrub(scrub_d);
    auto_answer      = 6'b01_1111;
    random_stall     = 1'b1;
    reg_scr_interval = 16'd16;
    reg_scr_enable   = 1'b1;

    // Entry 60: cluster 0 answered I on way 1, 1 on way 3, 1 on way 6
    clear            = '0;
    clear[1]         = 6'b00_0001;
    clear[3]         = 6'b00_0010;
    clear[6]         = 6'b00_0010;
    expect_clear(6'd60, 11'd0, clear);
    expect_done(6'd60);

    // Entry 62 clears cluster 0 of way 2
    clear    = '0;
    clear[2] = 6'b00_0001;
    expect_clear(6'd62, 11'd2, clear);
    expect_done(6'd62);
    expect_done(6'd63);
    reg_scr_enable = 1'b0;
    step(40);
    if (done_log.size() != 0 || clear_log.size() != 0) begin
      fail("entry 61 finished while cluster 5 was silent");
    end

    // Entry 61 times out on cluster 5 and clears it with cluster 4
    for (int tick = 0; tick < 8; tick++) begin
      pulse_tick();
    end
    clear    = '0;
    clear[0] = 6'b11_0000;
    expect_clear(6'd61, 11'd1, clear);
    expect_done(6'd61);
    step(5);
    if (timeout_log.size() != 1 || timeout_log[0] !== 6'b10_0000) begin
      fail("no timeout pulse for the silent cluster of the scrub");
    end
    timeout_log.delete();
    expect_synd(SYN_TIMEOUT, 5, 6'd61, 3'd0);

    // Probe order: 0, 1 deferred, 1, 2, 3, then set 4 deferred while enabled
    probes = probe_log.size();
    if (probes < 5 || probe_log[0] != 0 || probe_log[1] != 1 || probe_log[2] != 1 ||
        probe_log[3] != 2 || probe_log[4] != 3) begin
      fail($sformatf("probe sets %p", probe_log));
    end
    for (int i = 5; i < probes; i++) begin
      if (probe_log[i] != 4) begin
        fail($sformatf("probe sets %p", probe_log));
      end
    end
    if (probe_events != probes) begin
      fail($sformatf("%0d probe events for %0d probes", probe_events, probes));
    end
    if (clear_count_sum != 3 + 1 + 2) begin
      fail($sformatf("clear count %0d, expected 6", clear_count_sum));
    end
    if (scr_results.size() != 3 + 2 + 1) begin
      fail($sformatf("%0d query results, expected 6", scr_results.size()));
    end
    random_stall = 1'b0;
    auto_answer  = '0;
    rx_q[0].delete();
    rx_q[1].delete();
    rx_q[2].delete();
    rx_q[3].delete();
    rx_q[4].delete();
    rx_q[5].delete();
    step(5);
    expect_quiet("scrub");
  endtask

  // Half the probes deferred: the scrub rate still holds at one set per
  // interval
  task automatic test_scrub_rate();
    int start_scrubs;
    int scrubs;
    int deferrals;
    rate_mode        = 1'b1;
    reg_scr_interval = 16'd16;
    reg_scr_enable   = 1'b1;
    step(100);
    start_scrubs = scrubs_seen;
    deferrals    = deferred_answers;
    step(1600);
    scrubs    = scrubs_seen - start_scrubs;
    deferrals = deferred_answers - deferrals;
    $display("SCRUB_RATE %0d scrubs and %0d deferrals in 1600 cycles at an interval of 16", scrubs,
             deferrals);
    if (scrubs < 99 || scrubs > 101) begin
      fail($sformatf("%0d scrubs in 1600 cycles at an interval of 16, expected 100", scrubs));
    end
    if (deferrals < 90) begin
      fail($sformatf("only %0d probes deferred, every second one should be", deferrals));
    end
    reg_scr_enable = 1'b0;
    step(40);
    rate_mode = 1'b0;
    if (deferred_events != deferred_answers) begin
      fail($sformatf("%0d deferral events for %0d deferrals", deferred_events, deferred_answers));
    end
    step(5);
    expect_quiet("scrub rate");
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================

  initial begin
    errors            = 0;
    lfsr_state        = 32'h1234_5678;
    rst_n             = 1'b0;
    trk_snp_req_valid = 1'b0;
    trk_snp_req       = '0;
    fen_all_active    = '0;
    fen_all_join      = '0;
    fen_all_fenced    = '1;
    fen_all_tick      = 1'b0;
    reg_scr_enable    = 1'b0;
    reg_scr_interval  = 16'd16;
    auto_credit       = '1;
    auto_answer       = '0;
    random_stall      = 1'b0;
    for (int c = 0; c < N_CLUSTERS; c++) begin
      slow_delay[c]    = 0;
      credit_manual[c] = 0;
      credit_auto[c]   = 0;
      credit_sent[c]   = 0;
    end
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    step(2);

    // Cluster 1 joins without credits, the others with four
    for (int c = 0; c < N_CLUSTERS; c++) begin
      if (c == 1) begin
        auto_credit[c] = 1'b0;
        join_cluster(c, 0);
      end else begin
        join_cluster(c, 4);
      end
    end
    step(5);

    test_multicast();
    test_credits();
    test_merge();
    test_bad();
    test_rule();
    test_timeout();
    test_timeout_two();
    test_fence();
    test_per_target();
    test_unsent_fence();
    test_unsent_timeout();
    test_slow_cluster();
    test_reset();
    test_scrub();
    test_scrub_rate();

    step(10);
    if (waits_checked == 0) begin
      fail("no snoop wait was checked");
    end
    $display("SNOOP_WAIT %0d snoops checked, least slack to the bound %0d cycles", waits_checked,
             worst_slack);
    if (busy_checks == 0) begin
      fail("no busy report was checked");
    end
    $display("SNOOP_BUSY %0d cluster cycles checked with a snoop unanswered", busy_checks);
    if (errors != 0) begin
      $fatal(1, "FAIL tb_cghn_snoop: %0d errors", errors);
    end
    $display("PASS tb_cghn_snoop");
    $finish;
  end

  initial begin
    #2_000_000;
    $fatal(1, "FAIL tb_cghn_snoop: timeout");
  end

endmodule
