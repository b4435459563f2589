// ============================================================================
// tb_cghn_sf_lost.sv : lost-line table unit testbench
// ============================================================================

module tb_cghn_sf_lost;
  import cghn_pkg::*;

  localparam int POOL = 2 * LOST_ENTRIES + 8;
  localparam int PROBE_LIMIT = LOST_ENTRIES - LOST_RESERVE;
  localparam int RANDOM_CYCLES = 40_000;

  logic         clk;
  logic         rst_n;
  logic         sf_lost_read_valid_r;
  line_t        sf_lost_read_line_r;
  logic         lost_sf_hit_d;
  logic         lost_sf_full_d;
  logic         lost_sf_probe_room_d;
  logic         sf_lost_insert_d;
  lost_line_t   sf_lost_insert_entry_d;
  logic         sf_lost_clear_d;
  logic         sf_lost_poison_d;
  logic         sf_lost_pass_end_d;
  cl_vec_t      fen_all_fenced;
  lost_select_t reg_sf_lost_select;
  logic         reg_sf_lost_copy;
  logic         reg_sf_lost_clear_valid;
  line_t        reg_sf_lost_clear_line;
  lost_status_t sf_reg_lost_status;
  lost_entry_t  sf_reg_lost_entry;

  // Reference model
  logic         model_valid             [LOST_ENTRIES];
  logic         model_seen              [LOST_ENTRIES];
  lost_line_t   model_entry             [LOST_ENTRIES];
  logic         model_match             [LOST_ENTRIES];
  logic         model_filter;
  logic         model_pass;
  cl_vec_t      model_fenced;

  line_t        pool                    [        POOL];
  int           errors;
  int           checks;
  int           inserts;
  int           full_inserts;
  int           hits;
  int           make_invalid_clears;
  int           register_clears;
  int           late_clears;

  // ==========================================================================
  // Design
  // ==========================================================================

  cghn_sf_lost dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .sf_lost_read_valid_r   (sf_lost_read_valid_r),
      .sf_lost_read_line_r    (sf_lost_read_line_r),
      .lost_sf_hit_d          (lost_sf_hit_d),
      .lost_sf_full_d         (lost_sf_full_d),
      .lost_sf_probe_room_d   (lost_sf_probe_room_d),
      .sf_lost_insert_d       (sf_lost_insert_d),
      .sf_lost_insert_entry_d (sf_lost_insert_entry_d),
      .sf_lost_clear_d        (sf_lost_clear_d),
      .sf_lost_poison_d       (sf_lost_poison_d),
      .sf_lost_pass_end_d     (sf_lost_pass_end_d),
      .fen_all_fenced         (fen_all_fenced),
      .reg_sf_lost_select     (reg_sf_lost_select),
      .reg_sf_lost_copy       (reg_sf_lost_copy),
      .reg_sf_lost_clear_valid(reg_sf_lost_clear_valid),
      .reg_sf_lost_clear_line (reg_sf_lost_clear_line),
      .sf_reg_lost_status     (sf_reg_lost_status),
      .sf_reg_lost_entry      (sf_reg_lost_entry)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  task automatic fail(string message);
    errors++;
    $error("tb_cghn_sf_lost: %s", message);
  endtask

  // ==========================================================================
  // Model
  // ==========================================================================

  function automatic int model_count();
    int count;
    count = 0;
    for (int i = 0; i < LOST_ENTRIES; i++) count += int'(model_valid[i]);
    return count;
  endfunction

  function automatic logic model_holds(line_t line);
    for (int i = 0; i < LOST_ENTRIES; i++) begin
      if (model_valid[i] && model_entry[i].line == line) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic logic model_hit();
    for (int i = 0; i < LOST_ENTRIES; i++) begin
      if (model_match[i] && model_valid[i]) return 1'b1;
    end
    return 1'b0;
  endfunction

  task automatic model_reset();
    for (int i = 0; i < LOST_ENTRIES; i++) begin
      model_valid[i] = 1'b0;
      model_seen[i]  = 1'b0;
      model_entry[i] = '0;
      model_match[i] = 1'b0;
    end
    model_filter = 1'b0;
    model_pass   = 1'b0;
    model_fenced = '1;
  endtask

  // Outputs of the current cycle against the model
  task automatic check_outputs();
    int   count;
    int   select;
    logic expect_valid;
    count = model_count();
    checks++;
    if (lost_sf_hit_d !== model_hit()) begin
      fail($sformatf("hit %b, expected %b", lost_sf_hit_d, model_hit()));
    end
    if (lost_sf_full_d !== (count == LOST_ENTRIES)) begin
      fail($sformatf("full %b with %0d entries", lost_sf_full_d, count));
    end
    if (lost_sf_probe_room_d !== (count < PROBE_LIMIT)) begin
      fail($sformatf("probe room %b with %0d entries", lost_sf_probe_room_d, count));
    end
    if (int'(sf_reg_lost_status.count) != count || sf_reg_lost_status.full !== (count == LOST_ENTRIES))
    begin
      fail($sformatf("status count %0d, expected %0d", sf_reg_lost_status.count, count));
    end
    if (sf_reg_lost_status.filter !== model_filter) begin
      fail($sformatf("filter flag %b, expected %b", sf_reg_lost_status.filter, model_filter));
    end
    select = int'(reg_sf_lost_select);
    expect_valid = select < LOST_ENTRIES && model_valid[select];
    if (sf_reg_lost_entry.valid !== expect_valid) begin
      fail($sformatf(
           "entry %0d valid %b, expected %b", select, sf_reg_lost_entry.valid, expect_valid));
    end else if (expect_valid && sf_reg_lost_entry.lost !== model_entry[select]) begin
      fail($sformatf(
           "entry %0d holds %h, expected %h", select, sf_reg_lost_entry.lost, model_entry[select]));
    end else if (!expect_valid && sf_reg_lost_entry !== '0) begin
      fail($sformatf("invalid entry %0d reads %h", select, sf_reg_lost_entry));
    end
  endtask

  // The model takes the clock edge that ends the current cycle.
  task automatic model_edge();
    logic clear     [LOST_ENTRIES];
    logic copy      [LOST_ENTRIES];
    logic next_match[LOST_ENTRIES];
    logic event_now;
    int   free;
    for (int i = 0; i < LOST_ENTRIES; i++) begin
      clear[i] = (sf_lost_clear_d && model_match[i] && model_valid[i]) ||
          (reg_sf_lost_clear_valid && model_valid[i] && model_seen[i] &&
           model_entry[i].line == reg_sf_lost_clear_line);
      copy[i] = reg_sf_lost_copy && model_valid[i] && int'(reg_sf_lost_select) == i;
      next_match[i] = model_valid[i] && model_entry[i].line == sf_lost_read_line_r;
    end
    free = -1;
    for (int i = LOST_ENTRIES - 1; i >= 0; i--) begin
      if (!model_valid[i]) free = i;
    end
    for (int i = 0; i < LOST_ENTRIES; i++) begin
      if (copy[i]) model_seen[i] = 1'b1;
      if (clear[i]) begin
        model_valid[i] = 1'b0;
        model_seen[i]  = 1'b0;
      end
    end
    if (sf_lost_insert_d && free >= 0) begin
      model_valid[free] = 1'b1;
      model_seen[free]  = 1'b0;
      model_entry[free] = sf_lost_insert_entry_d;
    end
    if (sf_lost_read_valid_r) begin
      for (int i = 0; i < LOST_ENTRIES; i++) model_match[i] = next_match[i];
    end
    event_now = sf_lost_poison_d || ((fen_all_fenced & ~model_fenced) != '0);
    if (sf_lost_pass_end_d) begin
      model_filter = model_pass || event_now;
      model_pass   = event_now;
    end else begin
      model_filter = model_filter || event_now;
      model_pass   = model_pass || event_now;
    end
    model_fenced = fen_all_fenced;
  endtask

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  task automatic idle_inputs();
    sf_lost_read_valid_r    = 1'b0;
    sf_lost_read_line_r     = '0;
    sf_lost_insert_d        = 1'b0;
    sf_lost_insert_entry_d  = '0;
    sf_lost_clear_d         = 1'b0;
    sf_lost_poison_d        = 1'b0;
    sf_lost_pass_end_d      = 1'b0;
    reg_sf_lost_clear_valid = 1'b0;
    reg_sf_lost_clear_line  = '0;
    reg_sf_lost_copy        = 1'b0;
  endtask

  // Software reads every entry: a copy of each in turn
  task automatic show_all();
    for (int i = 0; i < LOST_ENTRIES; i++) begin
      reg_sf_lost_select = lost_select_t'(i);
      reg_sf_lost_copy   = 1'b1;
      step();
    end
  endtask

  // One cycle: inputs were set before the call; check, then take the edge.
  task automatic step();
    #1;
    check_outputs();
    if (sf_lost_insert_d) begin
      inserts++;
      if (model_holds(sf_lost_insert_entry_d.line)) fail("stimulus inserts a held line");
    end
    if (sf_lost_clear_d && !model_hit()) fail("stimulus clears without a hit");
    if (sf_lost_clear_d && lost_sf_hit_d) make_invalid_clears++;
    if (reg_sf_lost_clear_valid) register_clears++;
    if (lost_sf_hit_d) hits++;
    @(posedge clk);
    model_edge();
    @(negedge clk);
    idle_inputs();
  endtask

  task automatic insert(line_t line, cl_t owner);
    sf_lost_insert_d       = 1'b1;
    sf_lost_insert_entry_d = '{line: line, owner: owner};
  endtask

  task automatic read(line_t line);
    sf_lost_read_valid_r = 1'b1;
    sf_lost_read_line_r  = line;
  endtask

  function automatic line_t free_pool_line();
    int start;
    start = $urandom_range(0, POOL - 1);
    for (int k = 0; k < POOL; k++) begin
      if (!model_holds(pool[(start+k)%POOL])) return pool[(start+k)%POOL];
    end
    return pool[0];
  endfunction

  // ==========================================================================
  // Directed cases
  // ==========================================================================

  task automatic directed_fill_and_clear();
    line_t kept;

    // Fill in order: the lowest free entry is taken each time.
    for (int i = 0; i < LOST_ENTRIES; i++) begin
      reg_sf_lost_select = lost_select_t'(i);
      insert(pool[i], cl_t'(i % N_CLUSTERS));
      step();
    end
    if (!lost_sf_full_d) fail("table not full after filling every entry");
    full_inserts++;
    for (int i = 0; i < LOST_ENTRIES; i++) begin
      reg_sf_lost_select = lost_select_t'(i);
      step();
      if (sf_reg_lost_entry.lost.line != pool[i]) fail($sformatf("entry %0d out of order", i));
    end
    reg_sf_lost_select = lost_select_t'(LOST_ENTRIES);
    step();

    // Every held line hits, one that is not held does not.
    for (int i = 0; i < LOST_ENTRIES; i++) begin
      read(pool[i]);
      step();
      if (!lost_sf_hit_d) fail($sformatf("held line %h missed", pool[i]));
    end
    read(pool[LOST_ENTRIES]);
    step();
    if (lost_sf_hit_d)
      fail(
          "line that is not held hit");    // A register clear of an entry software has not been shown changes
    // nothing. Once shown, the clear frees the entry and the next insert
    // takes it.
    reg_sf_lost_clear_valid = 1'b1;
    reg_sf_lost_clear_line  = pool[3];
    step();
    if (!lost_sf_full_d) fail("clear of an entry never shown removed it");
    show_all();
    reg_sf_lost_clear_valid = 1'b1;
    reg_sf_lost_clear_line  = pool[3];
    step();
    if (lost_sf_full_d) fail("table full after a clear");
    insert(pool[LOST_ENTRIES], '0);
    step();
    reg_sf_lost_select = lost_select_t'(3);
    step();
    if (sf_reg_lost_entry.lost.line != pool[LOST_ENTRIES]) fail("freed entry not reused");

    // A clear of a line that is not held changes nothing.
    reg_sf_lost_clear_valid = 1'b1;
    reg_sf_lost_clear_line  = pool[LOST_ENTRIES+1];
    step();
    if (!lost_sf_full_d) fail("clear of an absent line removed an entry");

    // MakeInvalid: a lookup that hit clears its entry in its decide cycle.
    read(pool[5]);
    step();
    sf_lost_clear_d = 1'b1;
    step();
    read(pool[5]);
    step();
    if (lost_sf_hit_d)
      fail(
          "line still held after MakeInvalid");    // A line lost again after software read it: the clear names the older
    // record and must leave the new one.
    read(pool[4]);
    step();
    sf_lost_clear_d = 1'b1;
    step();
    insert(pool[4], cl_t'(1));
    step();
    reg_sf_lost_clear_valid = 1'b1;
    reg_sf_lost_clear_line  = pool[4];
    step();
    read(pool[4]);
    step();
    if (!lost_sf_hit_d) fail("clear removed a record software was never shown");
    show_all();

    // A register clear between the compare and the decide cycle wins.
    kept = pool[6];
    read(kept);
    reg_sf_lost_clear_valid = 1'b1;
    reg_sf_lost_clear_line  = kept;
    step();
    if (lost_sf_hit_d) fail("hit on a line cleared after its compare");
    late_clears++;

    // MakeInvalid and a register clear of one entry in one cycle
    read(pool[7]);
    step();
    sf_lost_clear_d         = 1'b1;
    reg_sf_lost_clear_valid = 1'b1;
    reg_sf_lost_clear_line  = pool[7];
    step();  // Empty the table.
    show_all();
    for (int i = 0; i < POOL; i++) begin
      reg_sf_lost_clear_valid = 1'b1;
      reg_sf_lost_clear_line  = pool[i];
      step();
    end
    if (sf_reg_lost_status.count != '0) fail("table not empty after clearing every line");
  endtask

  task automatic directed_filter_flag();
    // Every cluster is fenced out of reset: no event until one rises again.
    fen_all_fenced = '0;
    step();
    step();
    if (sf_reg_lost_status.filter) fail("filter flag set by leaving the reset fence");
    fen_all_fenced = cl_vec_t'(1);
    step();
    if (!sf_reg_lost_status.filter) fail("filter flag not set by a fence");
    sf_lost_pass_end_d = 1'b1;
    step();
    if (!sf_reg_lost_status.filter)
      fail("filter flag cleared by a pass that began before the fence");
    sf_lost_pass_end_d = 1'b1;
    step();
    if (sf_reg_lost_status.filter) fail("filter flag not cleared by a clean pass");
    sf_lost_poison_d = 1'b1;
    step();
    sf_lost_pass_end_d = 1'b1;
    sf_lost_poison_d   = 1'b1;
    step();
    sf_lost_pass_end_d = 1'b1;
    step();
    if (!sf_reg_lost_status.filter) fail("filter flag cleared by a pass that left poison");
    sf_lost_pass_end_d = 1'b1;
    step();
    if (sf_reg_lost_status.filter) fail("filter flag not cleared after a clean pass");
  endtask

  // ==========================================================================
  // Random traffic
  // ==========================================================================

  task automatic random_cycle();
    int pick;
    if ($urandom_range(0, 1) == 0) read(pool[$urandom_range(0, POOL-1)]);
    pick = $urandom_range(0, 9);
    if (pick < 4 && model_count() < LOST_ENTRIES) begin
      insert(free_pool_line(), cl_t'($urandom_range(0, N_CLUSTERS - 1)));
    end else if (pick < 6 && model_hit()) begin
      sf_lost_clear_d = 1'b1;
    end
    if ($urandom_range(0, 7) == 0) begin
      reg_sf_lost_clear_valid = 1'b1;
      reg_sf_lost_clear_line  = pool[$urandom_range(0, POOL-1)];
    end
    if ($urandom_range(0, 31) == 0) sf_lost_poison_d = 1'b1;
    if ($urandom_range(0, 15) == 0) sf_lost_pass_end_d = 1'b1;
    if ($urandom_range(0, 63) == 0) fen_all_fenced = cl_vec_t'($urandom());
    reg_sf_lost_select = lost_select_t'($urandom());
    reg_sf_lost_copy   = $urandom_range(0, 1);
    if (model_count() == LOST_ENTRIES && sf_lost_insert_d)
      fail("stimulus inserts into a full table");
    if (sf_lost_insert_d && model_count() == LOST_ENTRIES - 1) full_inserts++;
    step();
  endtask

  // Reset in the middle of traffic, and a move and a lookup in the first
  // cycle after it
  task automatic reset_mid_traffic();
    repeat ($urandom_range(1, 40)) random_cycle();
    insert(free_pool_line(), '0);
    read(pool[0]);
    #2;
    rst_n = 1'b0;
    #1;
    model_reset();
    if (sf_reg_lost_status != '0 || lost_sf_full_d || !lost_sf_probe_room_d || lost_sf_hit_d) begin
      fail("outputs not at reset values during reset");
    end
    @(negedge clk);
    idle_inputs();
    @(negedge clk);
    rst_n = 1'b1;
    insert(pool[1], '0);
    read(pool[1]);
    step();
    read(pool[1]);
    step();
    if (!lost_sf_hit_d) fail("insert in the first cycle after reset not found");
  endtask

  // ==========================================================================
  // Main
  // ==========================================================================

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors              = 0;
    checks              = 0;
    inserts             = 0;
    full_inserts        = 0;
    hits                = 0;
    make_invalid_clears = 0;
    register_clears     = 0;
    late_clears         = 0;
    for (int i = 0; i < POOL; i++) begin
      pool[i] = line_t'({$urandom(), 8'(i)});
    end
    idle_inputs();
    fen_all_fenced     = '1;
    reg_sf_lost_select = '0;
    reg_sf_lost_copy   = 1'b0;
    model_reset();
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // Reset values in the first cycle after reset
    step();
    directed_fill_and_clear();
    directed_filter_flag();
    for (int i = 0; i < RANDOM_CYCLES; i++) random_cycle();
    repeat (4) reset_mid_traffic();
    for (int i = 0; i < RANDOM_CYCLES / 4; i++) random_cycle();

    if (hits == 0 || make_invalid_clears == 0 || register_clears == 0 || full_inserts == 0) begin
      fail($sformatf(
           "random traffic missed a case: %0d hits, %0d MakeInvalid clears, %0d full",
           hits,
           make_invalid_clears,
           full_inserts
           ));
    end
    if (errors != 0) begin
      $fatal(1, "FAIL tb_cghn_sf_lost: %0d errors in %0d checks", errors, checks);
    end
    $display("PASS tb_cghn_sf_lost: %0d checks, %0d inserts, %0d hits", checks, inserts, hits);
    $finish;
  end

  initial begin
    #20_000_000;
    $fatal(1, "FAIL tb_cghn_sf_lost: timeout");
  end

endmodule
