// ============================================================================
// tb_cghn_slc_tag.sv : unit test of the tag pipeline against a set model
// ============================================================================

`timescale 1ns / 1ps

module tb_cghn_slc_tag;
  import cghn_slc_pkg::*;

  // ==========================================================================
  // Settings
  // ==========================================================================

  localparam int unsigned RANDOM_CYCLES = 30000;
  localparam int unsigned DRAIN_CYCLES = 300;
  localparam int unsigned SET_POOL = 6;
  localparam int unsigned TAG_POOL = 2 * WAYS + 2;
  localparam int unsigned ERROR_MAX = 10;
  localparam int unsigned RRPV_TOP = 3;

  // ==========================================================================
  // Types
  // ==========================================================================

  // One op from issue to decide, with what it saw in s1
  typedef struct {
    tag_op_t  op;
    longint   issue;
    logic     need_wb;
    logic     need_owt;
    logic     need_walk;
    way_vec_t lock_s1;
    logic     in_range;
    logic     alloc_allowed;
    way_vec_t part_ways;
    occ_t     part_limit;
  } op_rec_t;

  typedef struct {
    longint   issue;
    set_t     set;
    way_vec_t hold;
  } hold_rec_t;

  typedef struct {
    tag_res_t res;
    tag_set_t set;
    logic     return_wb;
    logic     return_owt;
    logic     return_walk;
  } expect_t;

  // A lock held by the tracker model. A failed fill holds its way until
  // the result of its own op, the others until a cycle.
  typedef struct {
    set_t   set;
    way_t   way;
    longint until_cycle;
    logic   fill_fail;
    logic   walk;
  } lock_t;

  typedef struct {
    longint due;
    wb_t    slot;
  } slot_free_t;

  // ==========================================================================
  // Design under test
  // ==========================================================================

  logic                      clk;
  logic                      rst_n;
  logic                      trk_tag_op_valid;
  tag_op_t                   trk_tag_op;
  logic                      tag_trk_op_ready;
  logic                      mnt_tag_op_valid;
  tag_op_t                   mnt_tag_op;
  logic                      tag_mnt_op_ready;
  logic                      mnt_tag_op_pending;
  logic     [     BANKS-1:0] dat_tag_bank_room;
  logic     [     BANKS-1:0] tag_bank_free;
  logic                      tag_trk_lock_valid;
  set_t                      tag_trk_lock_set;
  way_vec_t                  trk_tag_lock_ways;
  logic                      tag_res_valid_s3;
  tag_res_t                  tag_res_s3;
  logic                      trk_tag_walk_free;
  logic                      mem_tag_wb_free_valid;
  wb_t                       mem_tag_wb_free_slot;
  logic                      mem_tag_owt_free;
  logic                      reg_tag_enable;
  logic     [PARTITIONS-1:0] reg_tag_part_enable;
  logic     [PARTITIONS-1:0] reg_tag_part_ralloc;
  logic     [PARTITIONS-1:0] reg_tag_part_walloc;
  way_vec_t                  reg_tag_part_ways     [PARTITIONS];
  occ_t                      reg_tag_part_limit    [PARTITIONS];
  occ_t                      tag_reg_part_occ      [PARTITIONS];
  cnt_t                      tag_reg_part_hits     [PARTITIONS];
  cnt_t                      tag_reg_part_misses   [PARTITIONS];
  logic     [PARTITIONS-1:0] reg_tag_hits_clear;
  logic     [PARTITIONS-1:0] reg_tag_misses_clear;

  cghn_slc_tag dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .trk_tag_op_valid     (trk_tag_op_valid),
      .trk_tag_op           (trk_tag_op),
      .tag_trk_op_ready     (tag_trk_op_ready),
      .mnt_tag_op_valid     (mnt_tag_op_valid),
      .mnt_tag_op           (mnt_tag_op),
      .tag_mnt_op_ready     (tag_mnt_op_ready),
      .mnt_tag_op_pending   (mnt_tag_op_pending),
      .dat_tag_bank_room    (dat_tag_bank_room),
      .tag_bank_free        (tag_bank_free),
      .tag_trk_lock_valid   (tag_trk_lock_valid),
      .tag_trk_lock_set     (tag_trk_lock_set),
      .trk_tag_lock_ways    (trk_tag_lock_ways),
      .tag_res_valid_s3     (tag_res_valid_s3),
      .tag_res_s3           (tag_res_s3),
      .trk_tag_walk_free    (trk_tag_walk_free),
      .mem_tag_wb_free_valid(mem_tag_wb_free_valid),
      .mem_tag_wb_free_slot (mem_tag_wb_free_slot),
      .mem_tag_owt_free     (mem_tag_owt_free),
      .reg_tag_enable       (reg_tag_enable),
      .reg_tag_part_enable  (reg_tag_part_enable),
      .reg_tag_part_ralloc  (reg_tag_part_ralloc),
      .reg_tag_part_walloc  (reg_tag_part_walloc),
      .reg_tag_part_ways    (reg_tag_part_ways),
      .reg_tag_part_limit   (reg_tag_part_limit),
      .tag_reg_part_occ     (tag_reg_part_occ),
      .tag_reg_part_hits    (tag_reg_part_hits),
      .tag_reg_part_misses  (tag_reg_part_misses),
      .reg_tag_hits_clear   (reg_tag_hits_clear),
      .reg_tag_misses_clear (reg_tag_misses_clear)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ==========================================================================
  // Model state
  // ==========================================================================

  tag_set_t                  model_set          [      SETS];
  occ_t                      model_occ          [PARTITIONS];
  cnt_t                      model_hits         [PARTITIONS];
  cnt_t                      model_misses       [PARTITIONS];
  int                        model_wb_count;
  int                        model_owt_count;
  int                        model_walk_count;
  logic       [WB_DEPTH-1:0] model_free_slots;
  logic                      prefer_mnt;

  op_rec_t                   pipe               [         $];
  expect_t                   expect_q           [         $];
  hold_rec_t                 holds              [         $];
  lock_t                     locks              [         $];
  slot_free_t                slot_frees         [         $];
  longint                    owt_frees          [         $];
  tag_op_t                   fill_fail_q        [         $];

  set_t                      set_pool           [  SET_POOL];
  longint                    cycle;
  int                        errors;
  logic                      init_done;
  int                        init_next;
  logic                      traffic;
  logic                      walk_pending;
  logic                      walk_free_now;
  set_t                      last_set;

  // Counts of what the run reached
  int                        seen_hits;
  int                        seen_allocs;
  int                        seen_victim_wb;
  int                        seen_limit_allocs;
  int                        seen_no_alloc;
  int                        seen_bypass;
  int                        seen_walk_wb;
  int                        seen_walk_remain;
  int                        seen_walk_locked;
  int                        seen_walk_priority;
  int                        seen_fill_fail;
  int                        seen_credit_stall;

  // ==========================================================================
  // Helpers
  // ==========================================================================

  function automatic logic chance(int unsigned percent);
    return $urandom_range(999) < percent * 10;
  endfunction

  function automatic logic chance_permille(int unsigned permille);
    return $urandom_range(999) < permille;
  endfunction

  task automatic fail(string message);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, message);
    if (errors >= ERROR_MAX) begin
      $error("tb_cghn_slc_tag: too many errors");
      $finish;
    end
  endtask

  function automatic string res_text(tag_res_t res);
    return $sformatf(
        "kind %0d entry %0d set %0d tag %0h hit %b alloc %b way %0d rd %b mg %b wr %b mr %b mw %b vwb %b vtag %0h slot %0d walk %0d remain %b locked %b",
        res.kind,
        res.entry,
        res.set,
        res.tag,
        res.hit,
        res.alloc,
        res.way,
        res.data_read,
        res.data_merge,
        res.data_write,
        res.mem_read,
        res.mem_write,
        res.victim_wb,
        res.victim_tag,
        res.wb_slot,
        res.walk,
        res.walk_remain,
        res.walk_locked
    );
  endfunction

  function automatic logic [2:0] op_needs(tag_op_t op);
    logic walk_wb;
    logic need_wb;
    walk_wb = op.kind == OP_WALK && (op.walk == WALK_CLEAN || op.walk == WALK_CLEAN_INVAL);
    need_wb = op.kind == OP_READ || op.kind == OP_WRITE_FULL || walk_wb;
    return {walk_wb, need_wb || op.kind == OP_WRITE_PART, need_wb};
  endfunction

  function automatic logic op_fits(tag_op_t op, logic [BANKS-1:0] bank_free);
    logic [2:0] need;
    need = op_needs(op);
    return bank_free[set_bank(
        op.set
    )] && !(need[0] && model_wb_count == 0) && !(need[1] && model_owt_count == 0) &&
        !(need[2] && model_walk_count == 0);
  endfunction

  function automatic logic [BANKS-1:0] model_bank_free();
    logic [BANKS-1:0] busy;
    busy = '0;
    foreach (pipe[i]) begin
      if (pipe[i].issue == cycle - 2) begin
        busy[set_bank(pipe[i].op.set)] = 1'b1;
      end
    end
    return dat_tag_bank_room & ~busy;
  endfunction

  function automatic way_vec_t lock_ways(set_t set);
    way_vec_t ways;
    ways = '0;
    foreach (locks[i]) begin
      if (locks[i].set == set) begin
        ways[locks[i].way] = 1'b1;
      end
    end
    return ways;
  endfunction

  function automatic way_vec_t random_ways();
    way_vec_t ways;
    ways = way_vec_t'({$urandom, $urandom});
    if (chance(30)) begin
      ways = '1;
    end else if (chance(40)) begin
      ways = '0;
      ways[$urandom_range(WAYS-1)] = 1'b1;
      ways[$urandom_range(WAYS-1)] = 1'b1;
    end else if (ways == '0 && chance(80)) begin
      ways[0] = 1'b1;
    end
    return ways;
  endfunction

  function automatic tag_op_t random_request();
    tag_op_t op;
    int unsigned pick;
    op = tag_op_t'({$urandom, $urandom, $urandom, $urandom});
    pick = $urandom_range(99);
    op.kind = pick < 50 ? OP_READ : (pick < 75 ? OP_WRITE_FULL : OP_WRITE_PART);
    op.set = set_pool[$urandom_range(SET_POOL-1)];
    op.tag = tag_t'($urandom_range(TAG_POOL - 1));
    op.user = part_t'($urandom_range(PARTITIONS - 1));
    if (PARTITIONS < 32 && chance(5)) begin
      op.user = part_t'($urandom_range(31, PARTITIONS));
    end
    op.alloc_hint = chance(85);
    return op;
  endfunction

  function automatic tag_op_t random_walk();
    tag_op_t op;
    int unsigned pick;
    op = tag_op_t'({$urandom, $urandom, $urandom, $urandom});
    op.kind = OP_WALK;
    op.set = set_pool[$urandom_range(SET_POOL-1)];
    pick = $urandom_range(99);
    op.walk = pick < 5 ? WALK_NONE : (pick < 40 ? WALK_CLEAN :
                                      (pick < 75 ? WALK_CLEAN_INVAL : WALK_INVAL));
    op.walk_all = chance(50);
    op.walk_part = pidx_t'($urandom_range(PARTITIONS - 1));
    op.way_mask = chance(50) ? '1 : way_vec_t'({$urandom, $urandom});
    op.walk_first = op.way_mask == '1;
    return op;
  endfunction

  task automatic random_row(int p);
    reg_tag_part_enable[p] = chance(90);
    reg_tag_part_ralloc[p] = chance(85);
    reg_tag_part_walloc[p] = chance(75);
    reg_tag_part_ways[p]   = random_ways();
    if (chance(25)) begin
      reg_tag_part_limit[p] = occ_t'(LINES);
    end else begin
      reg_tag_part_limit[p] = occ_t'($urandom_range(2 * SET_POOL * WAYS / PARTITIONS + 2));
    end
  endtask

  // ==========================================================================
  // Decide model
  // ==========================================================================

  task automatic invalidate(inout tag_set_t set, input int way);
    model_occ[set[way].part]--;
    set[way] = '0;
  endtask

  task automatic model_decide(input op_rec_t r, input way_vec_t locked, output expect_t e,
                              output way_vec_t hold);
    tag_op_t  op;
    tag_set_t cur;
    tag_set_t nxt;
    tag_res_t res;
    pidx_t    part;
    int       hit_way;
    int       victim;
    int       best;
    int       first_dirty;
    logic     at_limit;
    way_vec_t candidate;
    way_vec_t recorded;
    way_vec_t handled;
    way_vec_t done;
    int       slot;

    op        = r.op;
    cur       = model_set[op.set];
    nxt       = cur;
    res       = '0;
    res.kind  = op.kind;
    res.entry = op.entry;
    res.set   = op.set;
    res.tag   = op.tag;
    res.walk  = op.walk;
    hold      = '0;
    part      = pidx_t'(op.user);
    slot      = -1;
    for (int s = WB_DEPTH - 1; s >= 0; s--) begin
      if (model_free_slots[s]) begin
        slot = s;
      end
    end
    res.wb_slot = wb_t'(slot < 0 ? 0 : slot);

    case (op.kind)
      OP_READ, OP_WRITE_FULL, OP_WRITE_PART: begin
        hit_way = -1;
        for (int w = 0; w < WAYS; w++) begin
          if (cur[w].valid && cur[w].tag == op.tag) begin
            if (hit_way >= 0) fail("model set holds a line twice");
            hit_way = w;
          end
        end
        if (r.in_range) begin
          if (hit_way >= 0) model_hits[part]++;
          else model_misses[part]++;
        end
        if (hit_way >= 0) begin
          seen_hits++;
          res.hit = 1'b1;
          res.way = way_t'(hit_way);
          nxt[hit_way].rrpv = '0;
          if (op.kind != OP_READ) nxt[hit_way].dirty = 1'b1;
          res.data_read  = op.kind == OP_READ;
          res.data_write = op.kind == OP_WRITE_FULL;
          res.data_merge = op.kind == OP_WRITE_PART;
          hold[hit_way]  = 1'b1;
        end else begin
          victim = -1;
          if (r.alloc_allowed) begin
            at_limit = model_occ[part] >= r.part_limit;
            for (int w = 0; w < WAYS; w++) begin
              candidate[w] = r.part_ways[w] && !locked[w] &&
                  (!at_limit || (cur[w].valid && cur[w].part == part));
            end
            if (!at_limit) begin
              for (int w = WAYS - 1; w >= 0; w--) begin
                if (candidate[w] && !cur[w].valid) victim = w;
              end
            end
            if (victim < 0) begin
              best = -1;
              for (int w = 0; w < WAYS; w++) begin
                if (candidate[w] && cur[w].valid && int'(cur[w].rrpv) > best) begin
                  best   = int'(cur[w].rrpv);
                  victim = w;
                end
              end
              for (int w = 0; w < WAYS; w++) begin
                if (candidate[w] && cur[w].valid) begin
                  nxt[w].rrpv = rrpv_t'(int'(cur[w].rrpv) + int'(RRPV_TOP) - best);
                end
              end
            end
            if (victim >= 0 && at_limit) seen_limit_allocs++;
            if (victim < 0) seen_no_alloc++;
          end
          if (victim >= 0) begin
            seen_allocs++;
            res.alloc = 1'b1;
            res.way   = way_t'(victim);
            if (cur[victim].valid) begin
              model_occ[cur[victim].part]--;
              if (cur[victim].dirty) begin
                res.victim_wb  = 1'b1;
                res.victim_tag = cur[victim].tag;
              end
            end
            model_occ[part]++;
            nxt[victim].valid = 1'b1;
            nxt[victim].dirty = op.kind == OP_WRITE_FULL;
            nxt[victim].tag   = op.tag;
            nxt[victim].part  = part;
            nxt[victim].rrpv  = rrpv_t'(RRPV_INSERT);
            hold[victim]      = 1'b1;
          end
          res.mem_read   = op.kind == OP_READ;
          res.data_write = op.kind == OP_WRITE_FULL && victim >= 0;
          res.mem_write  = op.kind == OP_WRITE_PART || (op.kind == OP_WRITE_FULL && victim < 0);
        end
      end
      OP_FILL_FAIL: begin
        seen_fill_fail++;
        if (!(cur[op.way].valid && cur[op.way].tag == op.tag)) begin
          fail("failed fill names a way without its line");
        end
        res.way = op.way;
        if (cur[op.way].valid) model_occ[cur[op.way].part]--;
        nxt[op.way] = '0;
      end
      OP_INIT: begin
        nxt = '0;
      end
      OP_WALK: begin
        first_dirty = -1;
        for (int w = 0; w < WAYS; w++) begin
          recorded[w] = op.way_mask[w] && cur[w].valid &&
              (op.walk_all || cur[w].part == op.walk_part);
          handled[w] = recorded[w] && !locked[w];
          if (handled[w] && cur[w].dirty && first_dirty < 0) first_dirty = w;
        end
        done = op.walk == WALK_NONE ? recorded : '0;
        for (int w = 0; w < WAYS; w++) begin
          if (handled[w]) begin
            case (op.walk)
              WALK_INVAL: begin
                invalidate(nxt, w);
                done[w] = 1'b1;
              end
              WALK_CLEAN: begin
                if (!cur[w].dirty || w == first_dirty) begin
                  nxt[w].dirty = 1'b0;
                  done[w] = 1'b1;
                end
              end
              WALK_CLEAN_INVAL: begin
                if (!cur[w].dirty || w == first_dirty) begin
                  invalidate(nxt, w);
                  done[w] = 1'b1;
                end
              end
              default: ;
            endcase
          end
        end
        if (first_dirty >= 0 && (op.walk == WALK_CLEAN || op.walk == WALK_CLEAN_INVAL)) begin
          seen_walk_wb++;
          res.victim_wb     = 1'b1;
          res.victim_tag    = cur[first_dirty].tag;
          res.way           = way_t'(first_dirty);
          hold[first_dirty] = 1'b1;
        end
        res.walk_remain = recorded & ~done;
        res.walk_locked = (recorded & locked) != '0;
        if (res.walk_remain != '0) seen_walk_remain++;
        if (res.walk_locked) seen_walk_locked++;
      end
      default: fail("unknown op kind");
    endcase

    if (res.victim_wb) begin
      if (slot < 0) fail("write-back with no free slot");
      else model_free_slots[slot] = 1'b0;
      if (op.kind != OP_WALK) seen_victim_wb++;
    end

    model_set[op.set] = nxt;
    e.res = res;
    e.set = nxt;
    e.return_wb = r.need_wb && !res.victim_wb;
    e.return_owt = r.need_owt && !(res.victim_wb || res.mem_write);
    e.return_walk = r.need_walk && !res.victim_wb;
  endtask

  // ==========================================================================
  // Drive, at the falling edge
  // ==========================================================================

  task automatic drive();
    logic [BANKS-1:0] bank_free;
    int               due;

    reg_tag_hits_clear   = '0;
    reg_tag_misses_clear = '0;
    if (init_done) begin
      for (int p = 0; p < PARTITIONS; p++) begin
        reg_tag_hits_clear[p]   = chance_permille(3);
        reg_tag_misses_clear[p] = chance_permille(3);
      end
      if (chance(2)) begin
        random_row($urandom_range(PARTITIONS - 1));
      end
      if (chance_permille(2)) begin
        reg_tag_enable = !reg_tag_enable || chance(50);
      end
    end

    for (int b = 0; b < BANKS; b++) begin
      dat_tag_bank_room[b] = chance(90);
    end
    bank_free = model_bank_free();

    // Memory port and walk entries give credits back
    mem_tag_wb_free_valid = 1'b0;
    mem_tag_wb_free_slot = '0;
    due = -1;
    foreach (slot_frees[i]) begin
      if (due < 0 && slot_frees[i].due <= cycle) due = i;
    end
    if (due >= 0) begin
      mem_tag_wb_free_valid = 1'b1;
      mem_tag_wb_free_slot  = slot_frees[due].slot;
      slot_frees.delete(due);
    end
    mem_tag_owt_free = 1'b0;
    due = -1;
    foreach (owt_frees[i]) begin
      if (due < 0 && owt_frees[i] <= cycle) due = i;
    end
    if (due >= 0) begin
      mem_tag_owt_free = 1'b1;
      owt_frees.delete(due);
    end
    trk_tag_walk_free = walk_free_now;

    // Tracker ops
    trk_tag_op_valid  = 1'b0;
    if (init_done && traffic) begin
      if (fill_fail_q.size() > 0 && chance(60)) begin
        trk_tag_op = fill_fail_q[0];
        trk_tag_op_valid = 1'b1;
      end else if (chance(80)) begin
        trk_tag_op = random_request();
        if (chance(40)) trk_tag_op.set = last_set;
        for (
            int tries = 0; tries < 4 && chance(90) && !bank_free[set_bank(trk_tag_op.set)]; tries++
        ) begin
          trk_tag_op.set = set_pool[$urandom_range(SET_POOL-1)];
        end
        trk_tag_op_valid = 1'b1;
      end
    end

    // Maintenance ops: the init walk, then walk steps now and then
    // A walk op stays pending while its bank is busy, as in the walk unit
    mnt_tag_op_pending = 1'b0;
    if (!init_done) begin
      mnt_tag_op       = '0;
      mnt_tag_op.kind  = OP_INIT;
      mnt_tag_op.set   = set_t'(init_next);
      mnt_tag_op_valid = 1'b1;
    end else if (walk_pending) begin
      mnt_tag_op_valid   = !chance(2);
      mnt_tag_op_pending = 1'b1;
      walk_pending       = mnt_tag_op_valid;
    end else if (traffic && chance(6)) begin
      mnt_tag_op         = random_walk();
      mnt_tag_op_valid   = 1'b1;
      mnt_tag_op_pending = 1'b1;
      walk_pending       = 1'b1;
    end else begin
      mnt_tag_op_valid = 1'b0;
    end

    trk_tag_lock_ways = lock_ways(tag_trk_lock_set);
  endtask

  // ==========================================================================
  // Sample, late in the cycle
  // ==========================================================================

  task automatic sample ();
    logic      [BANKS-1:0] bank_free;
    logic                  trk_fits;
    logic                  mnt_fits;
    logic                  expect_trk;
    logic                  expect_mnt;
    logic                  trk_take;
    logic                  mnt_take;
    op_rec_t               rec;
    expect_t               e;
    way_vec_t              locked;
    way_vec_t              hold;
    hold_rec_t             h;
    pidx_t                 part;
    logic      [      2:0] need;

    // Counters as left by the last cycle
    for (int p = 0; p < PARTITIONS; p++) begin
      if (tag_reg_part_occ[p] !== model_occ[p]) begin
        fail($sformatf(
             "partition %0d occupancy %0d, model %0d", p, tag_reg_part_occ[p], model_occ[p]));
      end
      if (tag_reg_part_hits[p] !== model_hits[p]) begin
        fail($sformatf("partition %0d hits %0d, model %0d", p, tag_reg_part_hits[p], model_hits[p]
             ));
      end
      if (tag_reg_part_misses[p] !== model_misses[p]) begin
        fail($sformatf(
             "partition %0d misses %0d, model %0d", p, tag_reg_part_misses[p], model_misses[p]));
      end
    end

    // Issue
    bank_free = model_bank_free();
    if (tag_bank_free !== bank_free) begin
      fail($sformatf("bank free %b, model %b", tag_bank_free, bank_free));
    end
    trk_fits = trk_tag_op_valid && op_fits(trk_tag_op, bank_free);
    mnt_fits = mnt_tag_op_valid && op_fits(mnt_tag_op, bank_free);
    // A walk op that waits for credits keeps request ops that need any out
    if (trk_fits && op_needs(
            trk_tag_op
        ) != '0 && mnt_tag_op_pending && !op_fits(
            mnt_tag_op, '1
        )) begin
      trk_fits = 1'b0;
      seen_walk_priority++;
    end
    expect_trk = trk_fits && !(mnt_fits && prefer_mnt);
    expect_mnt = mnt_fits && !(trk_fits && !prefer_mnt);
    if (tag_trk_op_ready !== expect_trk || tag_mnt_op_ready !== expect_mnt) begin
      fail($sformatf(
           "ready trk %b mnt %b, model %b %b",
           tag_trk_op_ready,
           tag_mnt_op_ready,
           expect_trk,
           expect_mnt
           ));
    end
    if ((trk_tag_op_valid && bank_free[set_bank(
            trk_tag_op.set
        )] && !trk_fits) || (mnt_tag_op_valid && bank_free[set_bank(
            mnt_tag_op.set
        )] && !mnt_fits)) begin
      seen_credit_stall++;
    end
    trk_take = trk_tag_op_valid && tag_trk_op_ready;
    mnt_take = mnt_tag_op_valid && tag_mnt_op_ready;

    // Read stage: the lock request and the partition row
    foreach (pipe[i]) begin
      if (pipe[i].issue == cycle - 1) begin
        if (tag_trk_lock_valid !== 1'b1 || tag_trk_lock_set !== pipe[i].op.set) begin
          fail("lock request missing or for another set");
        end
        part = pidx_t'(pipe[i].op.user);
        pipe[i].lock_s1 = trk_tag_lock_ways;
        pipe[i].in_range = int'(pipe[i].op.user) < PARTITIONS;
        pipe[i].alloc_allowed = reg_tag_enable && pipe[i].in_range &&
            reg_tag_part_enable[part] && pipe[i].op.alloc_hint &&
            ((pipe[i].op.kind == OP_READ && reg_tag_part_ralloc[part]) ||
             (pipe[i].op.kind == OP_WRITE_FULL && reg_tag_part_walloc[part]));
        pipe[i].part_ways = reg_tag_part_ways[part];
        pipe[i].part_limit = reg_tag_part_limit[part];
      end
    end

    // Write stage: compare the result and the written set
    if (tag_res_valid_s3 !== (expect_q.size() > 0)) begin
      fail($sformatf("result valid %b with %0d results due", tag_res_valid_s3, expect_q.size()));
    end
    if (tag_res_valid_s3 === 1'b1 && expect_q.size() > 0) begin
      e = expect_q.pop_front();
      if (tag_res_s3 !== e.res) begin
        fail($sformatf("result %s\n      model  %s", res_text(tag_res_s3), res_text(e.res)));
      end
      if (dut.new_set_s3 !== e.set) begin
        fail($sformatf("set %0d written %p, model %p", e.res.set, dut.new_set_s3, e.set));
      end
      model_wb_count += int'(e.return_wb);
      model_owt_count += int'(e.return_owt);
      model_walk_count += int'(e.return_walk);
      track_result(e.res);
    end

    // Decide stage
    if (dut.bypass_s2 === 1'b1 && dut.valid_s2 === 1'b1) seen_bypass++;
    if (pipe.size() > 0 && pipe[0].issue == cycle - 2) begin
      rec    = pipe.pop_front();
      locked = rec.lock_s1;
      foreach (holds[i]) begin
        if (holds[i].issue == rec.issue - 1 && holds[i].set == rec.op.set) begin
          locked |= holds[i].hold;
        end
      end
      model_decide(rec, locked, e, hold);
      expect_q.push_back(e);
      h.issue = rec.issue;
      h.set   = rec.op.set;
      h.hold  = hold;
      holds.push_back(h);
      while (holds.size() > 4) void'(holds.pop_front());
    end

    // Issue takes credits
    if (trk_take || mnt_take) begin
      rec    = '{default: '0};
      rec.op = trk_take ? trk_tag_op : mnt_tag_op;
      rec.issue = cycle;
      need = op_needs(rec.op);
      rec.need_wb = need[0];
      rec.need_owt = need[1];
      rec.need_walk = need[2];
      model_wb_count -= int'(need[0]);
      model_owt_count -= int'(need[1]);
      model_walk_count -= int'(need[2]);
      pipe.push_back(rec);
      last_set   = rec.op.set;
      prefer_mnt = trk_take;
      if (trk_take && trk_tag_op.kind == OP_FILL_FAIL) void'(fill_fail_q.pop_front());
      if (mnt_take && !init_done) begin
        init_next++;
        if (init_next == SETS) init_done = 1'b1;
      end
      if (mnt_take && init_done && mnt_tag_op.kind == OP_WALK) walk_pending = 1'b0;
    end

    // Credits given back this cycle
    if (mem_tag_wb_free_valid) begin
      model_free_slots[mem_tag_wb_free_slot] = 1'b1;
      model_wb_count++;
    end
    if (mem_tag_owt_free) model_owt_count++;
    if (trk_tag_walk_free) model_walk_count++;

    // A clear wins over a count of the same cycle
    for (int p = 0; p < PARTITIONS; p++) begin
      if (reg_tag_hits_clear[p]) model_hits[p] = '0;
      if (reg_tag_misses_clear[p]) model_misses[p] = '0;
    end

    // Locks of the tracker model run out
    walk_free_now = 1'b0;
    for (int i = locks.size() - 1; i >= 0; i--) begin
      if (!locks[i].fill_fail && locks[i].until_cycle <= cycle && !(locks[i].walk && walk_free_now))
          begin
        walk_free_now = walk_free_now || locks[i].walk;
        locks.delete(i);
      end
    end
  endtask

  // Tracker and memory port models take up each result
  task automatic track_result(tag_res_t res);
    lock_t      lock;
    slot_free_t free;
    tag_op_t    op;

    lock.set         = res.set;
    lock.way         = res.way;
    lock.fill_fail   = 1'b0;
    lock.walk        = 1'b0;
    lock.until_cycle = cycle + longint'($urandom_range(30, 1));

    if (res.kind == OP_FILL_FAIL) begin
      foreach (locks[i]) begin
        if (locks[i].fill_fail && locks[i].set == res.set && locks[i].way == res.way) begin
          locks[i].fill_fail   = 1'b0;
          locks[i].until_cycle = cycle;
        end
      end
    end else if (res.kind == OP_READ && res.alloc && chance(25)) begin
      lock.fill_fail = 1'b1;
      locks.push_back(lock);
      op       = '0;
      op.kind  = OP_FILL_FAIL;
      op.entry = res.entry;
      op.set   = res.set;
      op.tag   = res.tag;
      op.way   = res.way;
      op.user  = part_t'($urandom_range(31));
      fill_fail_q.push_back(op);
    end else if (res.kind == OP_WALK && res.victim_wb) begin
      lock.walk = 1'b1;
      locks.push_back(lock);
    end else if ((res.hit || res.alloc) && chance(60)) begin
      locks.push_back(lock);
    end

    if (res.victim_wb) begin
      free.due  = cycle + longint'($urandom_range(40, 2));
      free.slot = res.wb_slot;
      slot_frees.push_back(free);
    end
    if (res.victim_wb || res.mem_write) begin
      owt_frees.push_back(cycle + longint'($urandom_range(60, 2)));
    end
  endtask

  // ==========================================================================
  // Run
  // ==========================================================================

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_cghn_slc_tag: seed %0d, %0d sets, %0d ways, %0d partitions", seed, SETS, WAYS,
             PARTITIONS);

    set_pool[0] = set_t'(0);
    set_pool[1] = set_t'(1);
    set_pool[2] = set_t'(2);
    set_pool[3] = set_t'(3);
    set_pool[4] = set_t'(4);
    set_pool[5] = set_t'(SETS - 1);

    for (int s = 0; s < SETS; s++) model_set[s] = '0;
    for (int p = 0; p < PARTITIONS; p++) begin
      model_occ[p]    = '0;
      model_hits[p]   = '0;
      model_misses[p] = '0;
      random_row(p);
    end
    model_wb_count        = WB_DEPTH;
    model_owt_count       = OWT_DEPTH;
    model_walk_count      = WALK_DEPTH;
    model_free_slots      = '1;
    prefer_mnt            = 1'b0;
    cycle                 = 0;
    errors                = 0;
    init_done             = 1'b0;
    init_next             = 0;
    traffic               = 1'b1;
    walk_pending          = 1'b0;
    walk_free_now         = 1'b0;
    last_set              = '0;
    reg_tag_enable        = 1'b1;
    trk_tag_op_valid      = 1'b0;
    trk_tag_op            = '0;
    mnt_tag_op_valid      = 1'b0;
    mnt_tag_op_pending    = 1'b0;
    mnt_tag_op            = '0;
    dat_tag_bank_room     = '1;
    trk_tag_lock_ways     = '0;
    trk_tag_walk_free     = 1'b0;
    mem_tag_wb_free_valid = 1'b0;
    mem_tag_wb_free_slot  = '0;
    mem_tag_owt_free      = 1'b0;
    reg_tag_hits_clear    = '0;
    reg_tag_misses_clear  = '0;

    rst_n                 = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    while (!init_done || cycle < longint'(SETS + RANDOM_CYCLES)) begin
      @(negedge clk);
      drive();
      #3;
      sample ();
      cycle++;
    end

    // Drain: no new ops, every lock and credit comes back
    traffic = 1'b0;
    foreach (locks[i]) begin
      if (locks[i].fill_fail) locks[i].until_cycle = cycle;
      locks[i].fill_fail = 1'b0;
    end
    fill_fail_q.delete();
    repeat (DRAIN_CYCLES) begin
      @(negedge clk);
      drive();
      #3;
      sample ();
      cycle++;
    end

    if (model_wb_count != WB_DEPTH || model_owt_count != OWT_DEPTH ||
        model_walk_count != WALK_DEPTH || model_free_slots != '1) begin
      fail("credits not all back after the drain");
    end
    if (dut.credit_wb_count != WB_DEPTH || dut.credit_owt_count != OWT_DEPTH ||
        dut.credit_walk_count != WALK_DEPTH || dut.credit_free_slots != '1) begin
      fail("design credits not all back after the drain");
    end

    $display("tb_cghn_slc_tag: hits %0d, allocations %0d (%0d at the limit), no victim %0d",
             seen_hits, seen_allocs, seen_limit_allocs, seen_no_alloc);
    $display("tb_cghn_slc_tag: victim write-backs %0d, walk write-backs %0d, revisits %0d",
             seen_victim_wb, seen_walk_wb, seen_walk_remain);
    $display("tb_cghn_slc_tag: failed fills %0d, bypasses %0d, credit stalls %0d", seen_fill_fail,
             seen_bypass, seen_credit_stall);
    $display("tb_cghn_slc_tag: walk visits with a lock %0d, request ops behind a walk op %0d",
             seen_walk_locked, seen_walk_priority);
    if (seen_hits == 0 || seen_allocs == 0 || seen_limit_allocs == 0 || seen_victim_wb == 0 ||
        seen_walk_wb == 0 || seen_fill_fail == 0 || seen_bypass == 0 || seen_walk_locked == 0 ||
        seen_walk_priority == 0) begin
      fail("a case was never reached");
    end

    if (errors == 0) begin
      $display("PASS tb_cghn_slc_tag");
    end else begin
      $error("FAIL tb_cghn_slc_tag: %0d errors", errors);
    end
    $finish;
  end

endmodule
