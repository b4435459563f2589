// ============================================================================
// tb_cghn_slc_tracker.sv : unit test of the slice tracker
// ============================================================================

module tb_cghn_slc_tracker;

  import cghn_slc_pkg::*;

  localparam int RANDOM_TXNS = 3000;
  localparam int MAX_TXNS = RANDOM_TXNS + 1;
  localparam int TIMEOUT_CYCLES = 200_000;
  localparam int IDS = 4;
  localparam int PHASE_TXNS = 250;
  localparam int LOCK_CHECKS_MIN = 100;

  // ==========================================================================
  // Clock, reset and DUT signals
  // ==========================================================================

  logic                   clk;
  logic                   rst_n;
  logic                   ing_trk_adm_valid;
  adm_req_t               ing_trk_adm_req;
  logic                   trk_ing_adm_ready;
  trk_t                   trk_ing_adm_entry;
  logic                   ing_trk_wdone_valid;
  trk_t                   ing_trk_wdone_entry;
  logic                   ing_trk_wdone_full;
  logic       [BANKS-1:0] tag_bank_free;
  logic                   trk_tag_op_valid;
  tag_op_t                trk_tag_op;
  logic                   tag_trk_op_ready;
  logic                   tag_trk_lock_valid;
  set_t                   tag_trk_lock_set;
  way_vec_t               trk_tag_lock_ways;
  logic                   tag_res_valid_s3;
  tag_res_t               tag_res_s3;
  logic                   trk_tag_walk_free;
  logic                   mnt_trk_hold_valid;
  set_t                   mnt_trk_hold_set;
  logic                   trk_dat_fill_valid;
  trk_t                   trk_dat_fill_entry;
  set_t                   trk_dat_fill_set;
  way_t                   trk_dat_fill_way;
  logic                   dat_trk_fill_ready;
  logic                   dat_trk_read_done_valid;
  trk_t                   dat_trk_read_done_entry;
  logic                   dat_trk_write_done_valid;
  trk_t                   dat_trk_write_done_entry;
  logic                   dat_wb_done_valid;
  wb_t                    dat_wb_done_slot;
  logic                   mem_trk_rdone_valid;
  trk_t                   mem_trk_rdone_entry;
  resp_t                  mem_trk_rdone_resp;
  logic                   mem_trk_bdone_valid;
  trk_t                   mem_trk_bdone_entry;
  resp_t                  mem_trk_bdone_resp;
  trk_vec_t               trk_rsp_rvalid;
  trk_vec_t               trk_rsp_bvalid;
  rsp_info_t              trk_rsp_info             [TRK_DEPTH];
  logic                   rsp_trk_rdone_valid;
  trk_t                   rsp_trk_rdone_entry;
  logic                   rsp_trk_bdone_valid;
  trk_t                   rsp_trk_bdone_entry;
  logic                   trk_reg_log_valid;
  log_entry_t             trk_reg_log_entry;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  cghn_slc_tracker u_dut (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .ing_trk_adm_valid       (ing_trk_adm_valid),
      .ing_trk_adm_req         (ing_trk_adm_req),
      .trk_ing_adm_ready       (trk_ing_adm_ready),
      .trk_ing_adm_entry       (trk_ing_adm_entry),
      .ing_trk_wdone_valid     (ing_trk_wdone_valid),
      .ing_trk_wdone_entry     (ing_trk_wdone_entry),
      .ing_trk_wdone_full      (ing_trk_wdone_full),
      .tag_bank_free           (tag_bank_free),
      .trk_tag_op_valid        (trk_tag_op_valid),
      .trk_tag_op              (trk_tag_op),
      .tag_trk_op_ready        (tag_trk_op_ready),
      .tag_trk_lock_valid      (tag_trk_lock_valid),
      .tag_trk_lock_set        (tag_trk_lock_set),
      .trk_tag_lock_ways       (trk_tag_lock_ways),
      .tag_res_valid_s3        (tag_res_valid_s3),
      .tag_res_s3              (tag_res_s3),
      .trk_tag_walk_free       (trk_tag_walk_free),
      .mnt_trk_hold_valid      (mnt_trk_hold_valid),
      .mnt_trk_hold_set        (mnt_trk_hold_set),
      .trk_dat_fill_valid      (trk_dat_fill_valid),
      .trk_dat_fill_entry      (trk_dat_fill_entry),
      .trk_dat_fill_set        (trk_dat_fill_set),
      .trk_dat_fill_way        (trk_dat_fill_way),
      .dat_trk_fill_ready      (dat_trk_fill_ready),
      .dat_trk_read_done_valid (dat_trk_read_done_valid),
      .dat_trk_read_done_entry (dat_trk_read_done_entry),
      .dat_trk_write_done_valid(dat_trk_write_done_valid),
      .dat_trk_write_done_entry(dat_trk_write_done_entry),
      .dat_wb_done_valid       (dat_wb_done_valid),
      .dat_wb_done_slot        (dat_wb_done_slot),
      .mem_trk_rdone_valid     (mem_trk_rdone_valid),
      .mem_trk_rdone_entry     (mem_trk_rdone_entry),
      .mem_trk_rdone_resp      (mem_trk_rdone_resp),
      .mem_trk_bdone_valid     (mem_trk_bdone_valid),
      .mem_trk_bdone_entry     (mem_trk_bdone_entry),
      .mem_trk_bdone_resp      (mem_trk_bdone_resp),
      .trk_rsp_rvalid          (trk_rsp_rvalid),
      .trk_rsp_bvalid          (trk_rsp_bvalid),
      .trk_rsp_info            (trk_rsp_info),
      .rsp_trk_rdone_valid     (rsp_trk_rdone_valid),
      .rsp_trk_rdone_entry     (rsp_trk_rdone_entry),
      .rsp_trk_bdone_valid     (rsp_trk_bdone_valid),
      .rsp_trk_bdone_entry     (rsp_trk_bdone_entry),
      .trk_reg_log_valid       (trk_reg_log_valid),
      .trk_reg_log_entry       (trk_reg_log_entry)
  );

  // ==========================================================================
  // Model state
  // ==========================================================================

  typedef enum int {
    OUT_NONE,
    OUT_READ_HIT,
    OUT_READ_FILL,
    OUT_READ_MEM,
    OUT_WRITE_DATA,
    OUT_WRITE_MEM
  } outcome_e;

  typedef struct {
    int         entry;
    int         admit_cycle;
    logic       write;
    id_t        id;
    set_t       set;
    tag_t       tag;
    addr_t      addr;
    logic [7:0] len;
    part_t      user;
    resp_t      err;
    logic       refused;
    logic       wdone;
    logic       full;
    logic       issued;
    logic       decided;
    outcome_e   outcome;
    logic       locked;
    way_t       way;
    logic       rsp_ready;
    resp_t      rsp_resp;
    int         rsp_ready_cycle;
    logic       rsp_started;
    logic       rsp_done;
    logic       fill_needed;
    logic       fill_sent;
    logic       fill_done;
    logic       fail_needed;
    logic       fail_issued;
    logic       fail_done;
    logic       retired;
    logic       held;
  } txn_t;

  typedef struct {
    int   due;
    int   index;
    logic error;
  } event_t;

  typedef struct packed {
    logic     valid;
    logic     walk;
    tag_op_t  op;
    tag_res_t res;
  } stage_t;

  txn_t       txns                   [ MAX_TXNS];
  int         txn_count;
  int         oldest_live;
  int         entry_txn              [TRK_DEPTH];
  event_t     read_done_queue        [        $];
  event_t     write_done_queue       [        $];
  event_t     mem_rdone_queue        [        $];
  event_t     mem_bdone_queue        [        $];
  event_t     wb_done_queue          [        $];
  event_t     wdone_queue            [        $];
  log_entry_t log_expected           [        $];
  stage_t     stage_s1;
  stage_t     stage_s2;
  stage_t     stage_s3;
  stage_t     fired;
  logic       walk_slot_used         [ WB_DEPTH];
  logic       walk_lock_valid        [ WB_DEPTH];
  set_t       walk_lock_set          [ WB_DEPTH];
  way_t       walk_lock_way          [ WB_DEPTH];
  int         walk_credits;
  int         walk_frees_expected;
  int         cycle;
  int         errors;
  int         lock_checks;
  int         walk_count;
  int         fill_fail_count;
  int         fill_count;
  int         chain_waits;
  int         held_count;
  int         line_links;
  int         retire_races;
  int         id_races;
  logic       r_busy;
  int         r_entry;
  int         r_due;
  logic       b_busy;
  int         b_entry;
  int         b_due;
  logic       adm_pending;
  adm_req_t   adm_next;
  logic       adm_wdone_same;
  int         budget_read_done_cycle;
  logic       budget_offer_seen;
  int         ready_percent;
  int         bank_percent;
  int         admit_percent;
  int         pool_sets;
  int         pool_tags;

  // ==========================================================================
  // Helpers
  // ==========================================================================

  function automatic int rand_range(int low, int high);
    return low + int'($urandom % (high - low + 1));
  endfunction

  function automatic logic chance(int percent);
    return rand_range(0, 99) < percent;
  endfunction

  task automatic fail(string message);
    errors++;
    $error("tb_cghn_slc_tracker: cycle %0d: %s", cycle, message);
  endtask

  function automatic adm_req_t random_request();
    adm_req_t request;
    set_t     set;
    tag_t     tag;
    request            = '0;
    request.write      = chance(40);
    request.id         = id_t'(rand_range(0, IDS - 1));
    set                = set_t'(rand_range(0, pool_sets - 1));
    tag                = tag_t'(rand_range(1, pool_tags));
    request.addr       = line_addr(tag, set, '0) | addr_t'(rand_range(0, 1) << 5);
    request.len        = 8'(rand_range(0, 1));
    request.user       = part_t'(rand_range(0, PARTITIONS - 1));
    request.alloc_hint = chance(70);
    if (chance(8)) begin
      request.err = chance(50) ? AXI_SLVERR : AXI_DECERR;
    end
    return request;
  endfunction

  function automatic int pop_due(ref event_t queue[$], output event_t item);
    for (int i = 0; i < queue.size(); i++) begin
      if (queue[i].due <= cycle) begin
        item = queue[i];
        queue.delete(i);
        return 1;
      end
    end
    return 0;
  endfunction

  function automatic way_vec_t model_locks(set_t set);
    way_vec_t ways;
    ways = '0;
    for (int s = oldest_live; s < txn_count; s++) begin
      if (!txns[s].retired && txns[s].locked && (txns[s].set == set)) begin
        ways[txns[s].way] = 1'b1;
      end
    end
    for (int w = 0; w < WB_DEPTH; w++) begin
      if (walk_lock_valid[w] && (walk_lock_set[w] == set)) begin
        ways[walk_lock_way[w]] = 1'b1;
      end
    end
    return ways;
  endfunction

  function automatic way_vec_t stage_ways(stage_t stage, set_t set);
    if (stage.valid && (stage.res.set == set) && (stage.res.hit || stage.res.alloc
        || stage.res.victim_wb)) begin
      return way_vec_t'(1) << stage.res.way;
    end
    return '0;
  endfunction

  function automatic int pick_way(way_vec_t busy);
    int start;
    start = rand_range(0, WAYS - 1);
    for (int k = 0; k < WAYS; k++) begin
      if (!busy[(start+k)%WAYS]) begin
        return (start + k) % WAYS;
      end
    end
    return -1;
  endfunction

  // ==========================================================================
  // Tag decision at s1
  // ==========================================================================

  task automatic decide_s1();
    way_vec_t busy;
    int       way;
    int       serial;
    int       roll;
    tag_res_t res;

    busy = trk_tag_lock_ways | stage_ways(stage_s2, stage_s1.op.set) |
        stage_ways(stage_s3, stage_s1.op.set);
    way = pick_way(busy);
    res = '0;
    res.kind = stage_s1.op.kind;
    res.entry = stage_s1.op.entry;
    res.set = stage_s1.op.set;
    res.tag = stage_s1.op.tag;
    res.walk = stage_s1.op.walk;

    if (stage_s1.walk) begin
      if (way >= 0) begin
        int slot;
        slot = -1;
        for (int w = WB_DEPTH - 1; w >= 0; w--) begin
          if (!walk_slot_used[w]) slot = w;
        end
        res.victim_wb        = 1'b1;
        res.way              = way_t'(way);
        res.victim_tag       = res.tag;
        res.wb_slot          = wb_t'(slot);
        walk_slot_used[slot] = 1'b1;
      end
      stage_s1.res = res;
      return;
    end

    serial = entry_txn[trk_t'(stage_s1.op.entry)];
    roll   = (serial == 0) ? 0 : rand_range(0, 99);
    case (stage_s1.op.kind)
      OP_READ: begin
        if (way >= 0 && roll < 40) begin
          res.hit       = 1'b1;
          res.way       = way_t'(way);
          res.data_read = 1'b1;
        end else if (way >= 0 && roll < 70) begin
          res.alloc     = 1'b1;
          res.way       = way_t'(way);
          res.mem_read  = 1'b1;
          res.victim_wb = chance(30);
        end else begin
          res.mem_read = 1'b1;
        end
      end
      OP_WRITE_FULL: begin
        if (way >= 0 && roll < 60) begin
          res.hit        = roll < 30;
          res.alloc      = roll >= 30;
          res.way        = way_t'(way);
          res.data_write = 1'b1;
        end else begin
          res.mem_write = 1'b1;
        end
      end
      OP_WRITE_PART: begin
        if (way >= 0 && roll < 50) begin
          res.hit        = 1'b1;
          res.way        = way_t'(way);
          res.data_read  = 1'b1;
          res.data_merge = 1'b1;
          res.data_write = 1'b1;
        end else begin
          res.mem_write = 1'b1;
        end
      end
      OP_FILL_FAIL: begin
        res.way = stage_s1.op.way;
      end
      default: begin
        fail("op of an unknown kind");
      end
    endcase
    if (serial < 0) begin
      fail("op for a free entry");
    end
    stage_s1.res = res;
  endtask

  // ==========================================================================
  // Events at the clock edge
  // ==========================================================================

  task automatic take_result();
    int serial;
    int delay;
    if (!stage_s3.valid) return;
    if (stage_s3.walk) begin
      if (stage_s3.res.victim_wb) begin
        int slot;
        slot                  = int'(stage_s3.res.wb_slot);
        walk_lock_valid[slot] = 1'b1;
        walk_lock_set[slot]   = stage_s3.res.set;
        walk_lock_way[slot]   = stage_s3.res.way;
        wb_done_queue.push_back('{cycle + rand_range(2, 12), slot, 1'b0});
        walk_count++;
      end else begin
        walk_credits++;
      end
      return;
    end
    serial = entry_txn[trk_t'(stage_s3.res.entry)];
    if (serial < 0) begin
      fail("result for a free entry");
      return;
    end
    if (stage_s3.res.kind == OP_FILL_FAIL) begin
      txns[serial].fail_done = 1'b1;
      return;
    end
    txns[serial].decided = 1'b1;
    txns[serial].locked  = stage_s3.res.hit || stage_s3.res.alloc;
    txns[serial].way     = stage_s3.res.way;
    delay                = (serial == 0) ? 2 : rand_range(2, 9);
    if (!txns[serial].write) begin
      if (stage_s3.res.hit) begin
        txns[serial].outcome = OUT_READ_HIT;
        read_done_queue.push_back('{cycle + delay, txns[serial].entry, 1'b0});
        if (serial == 0) budget_read_done_cycle = cycle + delay;
      end else begin
        txns[serial].outcome = stage_s3.res.alloc ? OUT_READ_FILL : OUT_READ_MEM;
        mem_rdone_queue.push_back('{cycle + rand_range(3, 30), txns[serial].entry, chance(20)});
      end
    end else if (stage_s3.res.data_write) begin
      txns[serial].outcome = OUT_WRITE_DATA;
      if (stage_s3.res.data_merge) begin
        read_done_queue.push_back('{cycle + delay, txns[serial].entry, 1'b0});
      end
      write_done_queue.push_back('{cycle + delay + rand_range(1, 4), txns[serial].entry, 1'b0});
    end else begin
      txns[serial].outcome = OUT_WRITE_MEM;
      mem_bdone_queue.push_back('{cycle + rand_range(3, 30), txns[serial].entry, chance(20)});
    end
  endtask

  task automatic rsp_ready_now(int serial, resp_t resp);
    txns[serial].rsp_ready       = 1'b1;
    txns[serial].rsp_resp        = resp;
    txns[serial].rsp_ready_cycle = cycle + 1;
  endtask

  task automatic expect_log(int serial);
    log_entry_t entry;
    entry       = '0;
    entry.cause = txns[serial].write ? CAUSE_WRITE : CAUSE_READ;
    entry.id    = txns[serial].id;
    entry.user  = txns[serial].user;
    entry.addr  = line_addr(txns[serial].tag, txns[serial].set, '0);
    log_expected.push_back(entry);
  endtask

  // ==========================================================================
  // Checks of DUT outputs
  // ==========================================================================

  task automatic check_op();
    int   serial;
    logic op_fire;
    op_fire = trk_tag_op_valid && tag_trk_op_ready;
    if (!op_fire) return;
    serial = entry_txn[trk_t'(trk_tag_op.entry)];
    if (serial < 0) begin
      fail("op for a free entry");
      return;
    end
    if (!tag_bank_free[set_bank(trk_tag_op.set)]) fail("op into a busy bank");
    if (trk_tag_op.set != txns[serial].set || trk_tag_op.tag != txns[serial].tag) begin
      fail("op line differs from its request");
    end
    if (trk_tag_op.kind == OP_FILL_FAIL) begin
      if (!txns[serial].fail_needed || txns[serial].fail_issued) fail("unexpected fill fail op");
      if (trk_tag_op.way != txns[serial].way) fail("fill fail op names another way");
      txns[serial].fail_issued = 1'b1;
      fill_fail_count++;
    end else begin
      if (txns[serial].issued || txns[serial].refused) fail("second or refused request op");
      if (txns[serial].write && !txns[serial].wdone) fail("write op before its data");
      if (txns[serial].held) fail("request op of a set that a walk holds");
      if (txns[serial].write && (trk_tag_op.kind
          != (txns[serial].full ? OP_WRITE_FULL : OP_WRITE_PART))) begin
        fail("write op of the wrong kind");
      end
      if (!txns[serial].write && trk_tag_op.kind != OP_READ) fail("read op of the wrong kind");
      if (trk_tag_op.user != txns[serial].user) fail("op partition differs");
      // Line order: every older entry of the line has retired.
      for (int s = oldest_live; s < serial; s++) begin
        if (!txns[s].retired && !txns[s].refused && txns[s].set == txns[serial].set
            && txns[s].tag == txns[serial].tag) begin
          fail($sformatf("op of request %0d ahead of older request %0d of its line", serial, s));
        end
      end
      if (cycle > txns[serial].admit_cycle + 1) chain_waits++;
      if (serial == 0 && cycle != txns[0].admit_cycle + 1) begin
        fail("idle read not picked in the cycle after admission");
      end
      txns[serial].issued = 1'b1;
    end
    fired.valid = 1'b1;
    fired.op    = trk_tag_op;
  endtask

  task automatic check_log();
    logic found;
    if (!trk_reg_log_valid) return;
    found = 1'b0;
    for (int i = 0; i < log_expected.size(); i++) begin
      if (log_expected[i] == trk_reg_log_entry) begin
        log_expected.delete(i);
        found = 1'b1;
        break;
      end
    end
    if (!found) fail("log entry that no error asked for");
  endtask

  task automatic check_retire();
    for (int e = 0; e < TRK_DEPTH; e++) begin
      int serial;
      if (!u_dut.retire_grant[e]) continue;
      serial = entry_txn[e];
      if (serial < 0) begin
        fail("retirement of a free entry");
        continue;
      end
      if (!txns[serial].rsp_done) fail("retirement before the response");
      if (txns[serial].fill_needed && !txns[serial].fill_done) fail("retirement before the fill");
      if (txns[serial].fail_needed && !txns[serial].fail_done) begin
        fail("failed fill retired before its invalidate passed decide");
      end
      txns[serial].retired = 1'b1;
      entry_txn[e]         = -1;
    end
    while (oldest_live < txn_count && txns[oldest_live].retired) oldest_live++;
  endtask

  task automatic check_responses();
    for (int e = 0; e < TRK_DEPTH; e++) begin
      int serial;
      if (!trk_rsp_rvalid[e] && !trk_rsp_bvalid[e]) continue;
      serial = entry_txn[e];
      if (serial < 0) begin
        fail("response offered by a free entry");
        continue;
      end
      if (!txns[serial].rsp_ready || cycle < txns[serial].rsp_ready_cycle) begin
        fail($sformatf("response of request %0d offered before it was ready", serial));
      end
      if (trk_rsp_bvalid[e] != txns[serial].write) fail("response on the wrong channel");
      if (txns[serial].rsp_done) fail("response offered after it was sent");
      if (serial == 0 && !budget_offer_seen) begin
        budget_offer_seen = 1'b1;
        if (cycle != budget_read_done_cycle + 1) begin
          fail("idle read hit not offered in the cycle after its read");
        end
      end
    end
  endtask

  task automatic start_response(logic write);
    trk_vec_t offered;
    int       start;
    int       entry;
    int       serial;
    offered = write ? trk_rsp_bvalid : trk_rsp_rvalid;
    if (offered == '0) return;
    start = rand_range(0, TRK_DEPTH - 1);
    entry = -1;
    for (int k = 0; k < TRK_DEPTH; k++) begin
      if (offered[(start+k)%TRK_DEPTH]) begin
        entry = (start + k) % TRK_DEPTH;
        break;
      end
    end
    serial = entry_txn[entry];
    if (serial < 0) return;
    for (int s = oldest_live; s < serial; s++) begin
      if (!txns[s].rsp_done && txns[s].id == txns[serial].id
          && txns[s].write == txns[serial].write) begin
        fail($sformatf("response of request %0d ahead of older request %0d of its ID", serial, s));
      end
    end
    if (trk_rsp_info[entry].id != txns[serial].id || trk_rsp_info[entry].len != txns[serial].len
        || trk_rsp_info[entry].half != txns[serial].addr[5]) begin
      fail("response information differs from the request");
    end
    if (trk_rsp_info[entry].resp != txns[serial].rsp_resp) begin
      fail($sformatf(
           "request %0d responds %0d, expected %0d",
           serial,
           trk_rsp_info[entry].resp,
           txns[serial].rsp_resp
           ));
    end
    txns[serial].rsp_started = 1'b1;
    if (write) begin
      b_busy  = 1'b1;
      b_entry = entry;
      b_due   = cycle + rand_range(1, 4);
    end else begin
      r_busy  = 1'b1;
      r_entry = entry;
      r_due   = cycle + int'(txns[serial].len) + rand_range(1, 4);
    end
  endtask

  // ==========================================================================
  // Cycle
  // ==========================================================================

  // Each phase of the run draws its own load, so both long chains and
  // chains that empty between requests are seen.
  task automatic new_phase();
    ready_percent = rand_range(50, 95);
    bank_percent  = rand_range(50, 95);
    admit_percent = rand_range(5, 90);
    pool_sets     = rand_range(1, 8);
    pool_tags     = rand_range(1, 3);
  endtask

  task automatic drive_inputs();
    event_t item;

    ing_trk_adm_valid        = 1'b0;
    ing_trk_wdone_valid      = 1'b0;
    tag_trk_lock_valid       = 1'b0;
    tag_res_valid_s3         = 1'b0;
    dat_trk_read_done_valid  = 1'b0;
    dat_trk_write_done_valid = 1'b0;
    dat_wb_done_valid        = 1'b0;
    mem_trk_rdone_valid      = 1'b0;
    mem_trk_bdone_valid      = 1'b0;
    rsp_trk_rdone_valid      = 1'b0;
    rsp_trk_bdone_valid      = 1'b0;
    adm_wdone_same           = 1'b0;

    // Walk holds on one set of the pool, now and then
    if (mnt_trk_hold_valid) begin
      mnt_trk_hold_valid = !chance(3);
    end else if (txn_count > 0 && chance(1)) begin
      mnt_trk_hold_valid = 1'b1;
      mnt_trk_hold_set   = set_t'(rand_range(0, pool_sets - 1));
    end

    // Tag pipeline stages
    stage_s3 = stage_s2;
    stage_s2 = stage_s1;
    stage_s1 = fired;
    fired    = '0;
    if (stage_s1.valid) begin
      tag_trk_lock_valid = 1'b1;
      tag_trk_lock_set   = stage_s1.op.set;
    end
    if (stage_s3.valid) begin
      tag_res_valid_s3 = 1'b1;
      tag_res_s3       = stage_s3.res;
    end

    // Issue slot, now and then taken by a walk step
    tag_bank_free = '0;
    for (int b = 0; b < BANKS; b++) tag_bank_free[b] = chance(bank_percent);
    tag_trk_op_ready = chance(ready_percent);
    if (txn_count > 1 && walk_credits > 0 && chance(4)) begin
      tag_trk_op_ready = 1'b0;
      walk_credits--;
      fired.valid    = 1'b1;
      fired.walk     = 1'b1;
      fired.op       = '0;
      fired.op.kind  = OP_WALK;
      fired.op.entry = ent_t'(TRK_DEPTH);
      fired.op.set   = set_t'(rand_range(0, pool_sets - 1));
      fired.op.tag   = tag_t'(rand_range(1, pool_tags));
      fired.op.walk  = WALK_CLEAN;
    end
    if (txn_count == 0 || (txn_count == 1 && !txns[0].issued)) begin
      tag_bank_free    = '1;
      tag_trk_op_ready = 1'b1;
    end

    // Admission
    if (!adm_pending && txn_count < MAX_TXNS && (txn_count == 0 || chance(admit_percent))) begin
      if (txn_count % PHASE_TXNS == 0) new_phase();
      adm_pending = 1'b1;
      adm_next    = random_request();
      if (txn_count == 0) begin
        adm_next.write = 1'b0;
        adm_next.err   = AXI_OKAY;
      end
    end
    if (adm_pending && (txn_count > 0 || cycle > 4)) begin
      ing_trk_adm_valid = 1'b1;
      ing_trk_adm_req   = adm_next;
    end

    // Write data ends, in admission order
    if (wdone_queue.size() > 0 && wdone_queue[0].due <= cycle) begin
      ing_trk_wdone_valid = 1'b1;
      ing_trk_wdone_entry = trk_t'(txns[wdone_queue[0].index].entry);
      ing_trk_wdone_full  = txns[wdone_queue[0].index].len == 8'd1 && chance(60);
    end else if (wdone_queue.size() == 0 && ing_trk_adm_valid && trk_ing_adm_ready
                 && adm_next.write && chance(
            30
        )) begin
      adm_wdone_same      = 1'b1;
      ing_trk_wdone_valid = 1'b1;
      ing_trk_wdone_entry = trk_ing_adm_entry;
      ing_trk_wdone_full  = adm_next.len == 8'd1 && chance(60);
    end

    // Data array, memory and write-back events
    if (pop_due(read_done_queue, item) != 0) begin
      dat_trk_read_done_valid = 1'b1;
      dat_trk_read_done_entry = trk_t'(item.index);
    end
    if (pop_due(write_done_queue, item) != 0) begin
      dat_trk_write_done_valid = 1'b1;
      dat_trk_write_done_entry = trk_t'(item.index);
    end
    if (pop_due(mem_rdone_queue, item) != 0) begin
      mem_trk_rdone_valid = 1'b1;
      mem_trk_rdone_entry = trk_t'(item.index);
      mem_trk_rdone_resp  = item.error ? (chance(50) ? AXI_SLVERR : AXI_DECERR) : AXI_OKAY;
    end
    if (pop_due(mem_bdone_queue, item) != 0) begin
      mem_trk_bdone_valid = 1'b1;
      mem_trk_bdone_entry = trk_t'(item.index);
      mem_trk_bdone_resp  = item.error ? (chance(50) ? AXI_SLVERR : AXI_DECERR) : AXI_OKAY;
    end
    if (pop_due(wb_done_queue, item) != 0) begin
      dat_wb_done_valid = 1'b1;
      dat_wb_done_slot  = wb_t'(item.index);
    end
    dat_trk_fill_ready = chance(70);

    // Response unit
    if (r_busy && r_due <= cycle) begin
      rsp_trk_rdone_valid = 1'b1;
      rsp_trk_rdone_entry = trk_t'(r_entry);
    end
    if (b_busy && b_due <= cycle) begin
      rsp_trk_bdone_valid = 1'b1;
      rsp_trk_bdone_entry = trk_t'(b_entry);
    end
  endtask

  task automatic sample_outputs();
    int serial;

    // Lock CAM against the model, before this edge changes either
    if (stage_s1.valid) begin
      if (trk_tag_lock_ways != model_locks(stage_s1.op.set)) begin
        fail($sformatf(
             "lock ways %b for set %0d, expected %b",
             trk_tag_lock_ways,
             stage_s1.op.set,
             model_locks(
                 stage_s1.op.set
             )
             ));
      end
      lock_checks++;
      decide_s1();
    end

    check_responses();
    check_op();
    check_log();
    check_retire();
    take_result();

    // A hold that is off frees every request it held from the next cycle
    if (!mnt_trk_hold_valid) begin
      for (int t = oldest_live; t < txn_count; t++) txns[t].held = 1'b0;
    end

    // Fill requests
    if (trk_dat_fill_valid && dat_trk_fill_ready) begin
      serial = entry_txn[trk_dat_fill_entry];
      if (serial < 0 || !txns[serial].fill_needed || txns[serial].fill_sent) begin
        fail("fill request that no read asked for");
      end else begin
        if (trk_dat_fill_set != txns[serial].set || trk_dat_fill_way != txns[serial].way) begin
          fail("fill request names another line or way");
        end
        txns[serial].fill_sent = 1'b1;
        write_done_queue.push_back('{cycle + rand_range(2, 6), txns[serial].entry, 1'b0});
        fill_count++;
      end
    end

    // Admission
    if (ing_trk_adm_valid && trk_ing_adm_ready) begin
      if (u_dut.line_link != '0) line_links++;
      if ((u_dut.line_link & u_dut.retire_grant) != '0) retire_races++;
      if ((u_dut.id_link & (rsp_trk_rdone_valid || rsp_trk_bdone_valid ? '1 : '0)
          & ((trk_vec_t'(rsp_trk_rdone_valid) << rsp_trk_rdone_entry)
          | (trk_vec_t'(rsp_trk_bdone_valid) << rsp_trk_bdone_entry))) != '0) begin
        id_races++;
      end
      serial = txn_count;
      if (entry_txn[trk_ing_adm_entry] >= 0) fail("admission into a live entry");
      txns[serial] = '{outcome: OUT_NONE, default: '0};
      txns[serial].entry = int'(trk_ing_adm_entry);
      txns[serial].admit_cycle = cycle;
      txns[serial].write = adm_next.write;
      txns[serial].id = adm_next.id;
      txns[serial].set = addr_set(adm_next.addr);
      txns[serial].tag = addr_tag(adm_next.addr);
      txns[serial].addr = adm_next.addr;
      txns[serial].len = adm_next.len;
      txns[serial].user = adm_next.user;
      txns[serial].err = adm_next.err;
      txns[serial].refused = adm_next.err != AXI_OKAY;
      txns[serial].held            = mnt_trk_hold_valid && !txns[serial].refused
          && (txns[serial].set == mnt_trk_hold_set);
      if (txns[serial].held) held_count++;
      txns[serial].outcome         = OUT_NONE;
      entry_txn[trk_ing_adm_entry] = serial;
      txn_count++;
      adm_pending = 1'b0;
      if (txns[serial].refused && !txns[serial].write) rsp_ready_now(serial, txns[serial].err);
      if (txns[serial].write && !adm_wdone_same) begin
        wdone_queue.push_back('{cycle + rand_range(0, 12), serial, 1'b0});
      end
    end

    // Write data ends
    if (ing_trk_wdone_valid) begin
      serial = entry_txn[ing_trk_wdone_entry];
      if (!adm_wdone_same) void'(wdone_queue.pop_front());
      txns[serial].wdone = 1'b1;
      txns[serial].full  = ing_trk_wdone_full;
      if (txns[serial].refused) rsp_ready_now(serial, txns[serial].err);
    end

    // Data array and memory events
    if (dat_trk_read_done_valid) begin
      serial = entry_txn[dat_trk_read_done_entry];
      if (!txns[serial].write) rsp_ready_now(serial, AXI_OKAY);
    end
    if (dat_trk_write_done_valid) begin
      serial = entry_txn[dat_trk_write_done_entry];
      if (txns[serial].write) begin
        rsp_ready_now(serial, AXI_OKAY);
      end else begin
        txns[serial].fill_done = 1'b1;
      end
    end
    if (mem_trk_rdone_valid) begin
      logic error;
      serial = entry_txn[mem_trk_rdone_entry];
      error  = mem_trk_rdone_resp != AXI_OKAY;
      rsp_ready_now(serial, error ? AXI_SLVERR : AXI_OKAY);
      if (error) expect_log(serial);
      if (txns[serial].outcome == OUT_READ_FILL) begin
        txns[serial].fill_needed = !error;
        txns[serial].fail_needed = error;
      end
    end
    if (mem_trk_bdone_valid) begin
      logic error;
      serial = entry_txn[mem_trk_bdone_entry];
      error  = mem_trk_bdone_resp != AXI_OKAY;
      rsp_ready_now(serial, error ? AXI_SLVERR : AXI_OKAY);
      if (error) expect_log(serial);
    end
    if (dat_wb_done_valid) begin
      walk_lock_valid[dat_wb_done_slot] = 1'b0;
      walk_slot_used[dat_wb_done_slot]  = 1'b0;
      walk_frees_expected++;
    end
    if (trk_tag_walk_free) begin
      if (walk_frees_expected == 0) fail("walk credit without a write-back done");
      walk_frees_expected--;
      walk_credits++;
    end

    // Response unit
    if (rsp_trk_rdone_valid) begin
      txns[entry_txn[rsp_trk_rdone_entry]].rsp_done = 1'b1;
      r_busy = 1'b0;
    end else if (!r_busy) begin
      start_response(1'b0);
    end
    if (rsp_trk_bdone_valid) begin
      txns[entry_txn[rsp_trk_bdone_entry]].rsp_done = 1'b1;
      b_busy = 1'b0;
    end else if (!b_busy) begin
      start_response(1'b1);
    end
  endtask

  // ==========================================================================
  // Main sequence
  // ==========================================================================

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    new_phase();
    $display("tb_cghn_slc_tracker: seed %0d, %0d entries, %0d ways", seed, TRK_DEPTH, WAYS);

    txn_count              = 0;
    oldest_live            = 0;
    errors                 = 0;
    cycle                  = 0;
    lock_checks            = 0;
    walk_count             = 0;
    fill_fail_count        = 0;
    fill_count             = 0;
    chain_waits            = 0;
    line_links             = 0;
    retire_races           = 0;
    id_races               = 0;
    walk_credits           = WALK_DEPTH;
    walk_frees_expected    = 0;
    r_busy                 = 1'b0;
    b_busy                 = 1'b0;
    adm_pending            = 1'b0;
    budget_read_done_cycle = -1;
    budget_offer_seen      = 1'b0;
    stage_s1               = '0;
    stage_s2               = '0;
    stage_s3               = '0;
    fired                  = '0;
    foreach (entry_txn[e]) entry_txn[e] = -1;
    foreach (walk_slot_used[w]) begin
      walk_slot_used[w]  = 1'b0;
      walk_lock_valid[w] = 1'b0;
    end

    ing_trk_adm_valid        = 1'b0;
    ing_trk_adm_req          = '0;
    ing_trk_wdone_valid      = 1'b0;
    ing_trk_wdone_entry      = '0;
    ing_trk_wdone_full       = 1'b0;
    tag_bank_free            = '0;
    tag_trk_op_ready         = 1'b0;
    tag_trk_lock_valid       = 1'b0;
    tag_trk_lock_set         = '0;
    tag_res_valid_s3         = 1'b0;
    tag_res_s3               = '0;
    dat_trk_fill_ready       = 1'b0;
    dat_trk_read_done_valid  = 1'b0;
    dat_trk_read_done_entry  = '0;
    dat_trk_write_done_valid = 1'b0;
    dat_trk_write_done_entry = '0;
    dat_wb_done_valid        = 1'b0;
    dat_wb_done_slot         = '0;
    mem_trk_rdone_valid      = 1'b0;
    mem_trk_rdone_entry      = '0;
    mem_trk_rdone_resp       = '0;
    mem_trk_bdone_valid      = 1'b0;
    mem_trk_bdone_entry      = '0;
    mem_trk_bdone_resp       = '0;
    rsp_trk_rdone_valid      = 1'b0;
    rsp_trk_rdone_entry      = '0;
    rsp_trk_bdone_valid      = 1'b0;
    rsp_trk_bdone_entry      = '0;
    mnt_trk_hold_valid       = 1'b0;
    mnt_trk_hold_set         = '0;

    rst_n                    = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    while (cycle < TIMEOUT_CYCLES && (txn_count < MAX_TXNS || oldest_live < txn_count)) begin
      @(negedge clk);
      cycle++;
      drive_inputs();
      #1;
      sample_outputs();
    end

    if (oldest_live < txn_count) begin
      fail($sformatf(
           "%0d of %0d requests did not finish, oldest %0d (entry %0d)",
           txn_count - oldest_live,
           txn_count,
           oldest_live,
           txns[oldest_live].entry
           ));
    end
    if (log_expected.size() != 0) fail($sformatf("%0d log entries missing", log_expected.size()));
    if (lock_checks < LOCK_CHECKS_MIN) fail("too few lock checks");
    if (fill_fail_count == 0 || fill_count == 0 || walk_count == 0 || held_count == 0) begin
      fail("a failed fill, a fill, a walk write-back or a walk hold was never seen");
    end

    $display("tb_cghn_slc_tracker: %0d requests in %0d cycles, %0d fills, %0d failed fills",
             txn_count, cycle, fill_count, fill_fail_count);
    $display("tb_cghn_slc_tracker: %0d walk write-backs, %0d lock checks, %0d delayed ops",
             walk_count, lock_checks, chain_waits);
    $display("tb_cghn_slc_tracker: %0d line links, %0d beside a retirement, %0d beside a last beat",
             line_links, retire_races, id_races);
    $display("tb_cghn_slc_tracker: %0d requests held by a walk", held_count);
    if (errors != 0) begin
      $fatal(1, "FAIL tb_cghn_slc_tracker: %0d errors", errors);
    end
    $display("PASS tb_cghn_slc_tracker");
    $finish;
  end

endmodule
