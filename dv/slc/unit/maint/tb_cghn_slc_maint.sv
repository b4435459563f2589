// ============================================================================
// tb_cghn_slc_maint.sv : unit test of the walks and their status registers
// ============================================================================

`timescale 1ns / 1ps

module tb_cghn_slc_maint;
  import cghn_slc_pkg::*;

  // ==========================================================================
  // Settings
  // ==========================================================================

  localparam int WALKS_MIN = 8;
  localparam int WALKS_MAX = 48;
  localparam int WALK_CYCLES_MAX = 40 * SETS;
  localparam int INIT_CYCLES_MAX = 4 * SETS;
  localparam int B_LATENCY_MAX = 24;
  localparam int ERROR_MAX = 10;

  localparam logic [APB_ADDR_W-1:0] REG_STATUS = 12'h014;
  localparam logic [APB_ADDR_W-1:0] REG_MAINT_CMD = 12'h018;
  localparam logic [APB_ADDR_W-1:0] REG_MAINT_STATUS = 12'h01C;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_STATUS = 12'h020;

  // How the walk end is looked for, one mode a walk
  typedef enum int {
    POLL_MAINT_STATUS = 0,
    POLL_IRQ_STATUS   = 1,
    POLL_STATUS       = 2,
    POLL_COMMAND      = 3
  } poll_e;

  localparam int POLL_MODES = 4;

  // One op in the tag pipeline stub
  typedef struct packed {
    logic     valid;
    tag_op_t  op;
    way_vec_t remain;
    logic     locked;
    logic     victim_wb;
  } stage_t;

  // ==========================================================================
  // Clock, reset and DUT signals
  // ==========================================================================

  logic                        clk;
  logic                        rst_n;
  logic                        mnt_tag_op_valid;
  tag_op_t                     mnt_tag_op;
  logic                        tag_mnt_op_ready;
  logic                        mnt_tag_op_pending;
  logic       [     BANKS-1:0] tag_bank_free;
  logic                        tag_res_valid_s3;
  tag_res_t                    tag_res_s3;
  logic                        mem_mnt_walk_bdone;
  logic                        mnt_trk_hold_valid;
  set_t                        mnt_trk_hold_set;
  logic                        reg_mnt_cmd_valid;
  walk_kind_e                  reg_mnt_cmd_kind;
  logic                        reg_mnt_cmd_all;
  pidx_t                       reg_mnt_cmd_part;
  logic                        mnt_reg_busy;
  logic                        mnt_reg_done;
  logic                        mnt_reg_init_done;
  logic                        mnt_ing_init_done;
  logic                        apb_slc_psel;
  logic                        apb_slc_penable;
  logic                        apb_slc_pwrite;
  logic       [APB_ADDR_W-1:0] apb_slc_paddr;
  logic       [APB_DATA_W-1:0] apb_slc_pwdata;
  logic       [APB_DATA_W-1:0] slc_apb_prdata;
  logic                        slc_apb_pready;
  logic                        slc_apb_pslverr;
  logic                        slc_soc_irq;
  logic                        reg_tag_enable;
  logic       [PARTITIONS-1:0] reg_tag_part_enable;
  logic       [PARTITIONS-1:0] reg_tag_part_ralloc;
  logic       [PARTITIONS-1:0] reg_tag_part_walloc;
  way_vec_t                    reg_tag_part_ways    [PARTITIONS];
  occ_t                        reg_tag_part_limit   [PARTITIONS];
  occ_t                        tag_reg_part_occ     [PARTITIONS];
  cnt_t                        tag_reg_part_hits    [PARTITIONS];
  cnt_t                        tag_reg_part_misses  [PARTITIONS];
  logic       [PARTITIONS-1:0] reg_tag_hits_clear;
  logic       [PARTITIONS-1:0] reg_tag_misses_clear;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  cghn_slc_maint u_maint (
      .clk               (clk),
      .rst_n             (rst_n),
      .mnt_tag_op_valid  (mnt_tag_op_valid),
      .mnt_tag_op        (mnt_tag_op),
      .tag_mnt_op_ready  (tag_mnt_op_ready),
      .mnt_tag_op_pending(mnt_tag_op_pending),
      .tag_bank_free     (tag_bank_free),
      .tag_res_valid_s3  (tag_res_valid_s3),
      .tag_res_s3        (tag_res_s3),
      .mem_mnt_walk_bdone(mem_mnt_walk_bdone),
      .mnt_trk_hold_valid(mnt_trk_hold_valid),
      .mnt_trk_hold_set  (mnt_trk_hold_set),
      .reg_mnt_cmd_valid (reg_mnt_cmd_valid),
      .reg_mnt_cmd_kind  (reg_mnt_cmd_kind),
      .reg_mnt_cmd_all   (reg_mnt_cmd_all),
      .reg_mnt_cmd_part  (reg_mnt_cmd_part),
      .mnt_reg_busy      (mnt_reg_busy),
      .mnt_reg_done      (mnt_reg_done),
      .mnt_reg_init_done (mnt_reg_init_done),
      .mnt_ing_init_done (mnt_ing_init_done)
  );

  cghn_slc_regs u_regs (
      .clk                 (clk),
      .rst_n               (rst_n),
      .apb_slc_psel        (apb_slc_psel),
      .apb_slc_penable     (apb_slc_penable),
      .apb_slc_pwrite      (apb_slc_pwrite),
      .apb_slc_paddr       (apb_slc_paddr),
      .apb_slc_pwdata      (apb_slc_pwdata),
      .slc_apb_prdata      (slc_apb_prdata),
      .slc_apb_pready      (slc_apb_pready),
      .slc_apb_pslverr     (slc_apb_pslverr),
      .slc_soc_irq         (slc_soc_irq),
      .reg_tag_enable      (reg_tag_enable),
      .reg_tag_part_enable (reg_tag_part_enable),
      .reg_tag_part_ralloc (reg_tag_part_ralloc),
      .reg_tag_part_walloc (reg_tag_part_walloc),
      .reg_tag_part_ways   (reg_tag_part_ways),
      .reg_tag_part_limit  (reg_tag_part_limit),
      .tag_reg_part_occ    (tag_reg_part_occ),
      .tag_reg_part_hits   (tag_reg_part_hits),
      .tag_reg_part_misses (tag_reg_part_misses),
      .reg_tag_hits_clear  (reg_tag_hits_clear),
      .reg_tag_misses_clear(reg_tag_misses_clear),
      .reg_mnt_cmd_valid   (reg_mnt_cmd_valid),
      .reg_mnt_cmd_kind    (reg_mnt_cmd_kind),
      .reg_mnt_cmd_all     (reg_mnt_cmd_all),
      .reg_mnt_cmd_part    (reg_mnt_cmd_part),
      .mnt_reg_busy        (mnt_reg_busy),
      .mnt_reg_done        (mnt_reg_done),
      .mnt_reg_init_done   (mnt_reg_init_done),
      .ing_reg_log_valid   (1'b0),
      .ing_reg_log_entry   ('0),
      .trk_reg_log_valid   (1'b0),
      .trk_reg_log_entry   ('0),
      .mem_reg_log_valid   (1'b0),
      .mem_reg_log_entry   ('0)
  );

  // ==========================================================================
  // State
  // ==========================================================================

  longint     cycle;
  int         errors;
  stage_t     stage_s1;
  stage_t     stage_s2;
  stage_t     stage_s3;
  logic       fired;
  tag_op_t    fired_op;
  longint     b_due          [         $];

  // Register model, kept from the BUSY seen in each cycle
  logic       busy_last;
  logic       done_model;
  logic       irq_model;
  logic       irq_clear_next;
  walk_kind_e kind_model;
  logic       cmd_pending;
  logic       start_expected;
  longint     start_cycle;
  walk_kind_e start_kind;
  int         walk_ends;
  int         end_hits       [POLL_MODES];

  task automatic fail(string message);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, message);
    if (errors >= ERROR_MAX) begin
      $error("tb_cghn_slc_maint: too many errors");
      $finish;
    end
  endtask

  // ==========================================================================
  // Tag pipeline and memory stub
  // ==========================================================================

  // A visit leaves ways over now and then, and a revisit clears one more way,
  // so every set is left after a bounded number of visits.
  function automatic stage_t issue_stage(logic valid, tag_op_t op);
    stage_t stage;
    stage       = '0;
    stage.valid = valid;
    stage.op    = op;
    if (valid && (op.kind == OP_WALK)) begin
      if (($urandom_range(0, 7) == 0) && ($countones(op.way_mask) > 1)) begin
        stage.remain = op.way_mask & (op.way_mask - 1'b1);
        stage.locked = $urandom_range(0, 1) == 1;
      end
      stage.victim_wb = (op.walk != WALK_INVAL) && ($urandom_range(0, 3) == 0);
    end
    return stage;
  endfunction

  always @(negedge clk) begin
    cycle++;
    if (!rst_n) begin
      stage_s1           = '0;
      stage_s2           = '0;
      stage_s3           = '0;
      tag_mnt_op_ready   = 1'b0;
      tag_bank_free      = '0;
      mem_mnt_walk_bdone = 1'b0;
      b_due.delete();
    end else begin
      stage_s3 = stage_s2;
      stage_s2 = stage_s1;
      stage_s1 = issue_stage(fired, fired_op);
      tag_mnt_op_ready = $urandom_range(0, 7) != 0;
      for (int bank = 0; bank < BANKS; bank++) tag_bank_free[bank] = $urandom_range(0, 7) != 0;
      mem_mnt_walk_bdone = (b_due.size() != 0) && (b_due[0] <= cycle);
      if (mem_mnt_walk_bdone) void'(b_due.pop_front());
    end
    tag_res_valid_s3       = stage_s3.valid;
    tag_res_s3             = '0;
    tag_res_s3.kind        = stage_s3.op.kind;
    tag_res_s3.set         = stage_s3.op.set;
    tag_res_s3.walk        = stage_s3.op.walk;
    tag_res_s3.walk_remain = stage_s3.remain;
    tag_res_s3.walk_locked = stage_s3.locked;
    tag_res_s3.victim_wb   = stage_s3.victim_wb;
  end

  // ==========================================================================
  // Monitor
  // ==========================================================================

  // Every register read is checked against a model that sets DONE and
  // WALK_DONE in the first cycle in which BUSY reads 0 after a walk, so a
  // read that falls between the two is caught.
  always @(negedge clk) begin
    logic busy_now;
    logic fell;
    logic accepted;
    logic [APB_DATA_W-1:0] expected;
    #1;
    fired    = 1'b0;
    fired_op = '0;
    accepted = 1'b0;
    if (rst_n) begin
      fired    = mnt_tag_op_valid && tag_mnt_op_ready;
      fired_op = mnt_tag_op;
      if (tag_res_valid_s3 && tag_res_s3.victim_wb) begin
        b_due.push_back(cycle + longint'($urandom_range(1, B_LATENCY_MAX)));
      end

      // Walk end and start
      busy_now = mnt_reg_busy;
      fell     = busy_last && !busy_now;
      if (irq_clear_next) irq_model = 1'b0;
      irq_clear_next = 1'b0;
      if (fell) begin
        done_model = 1'b1;
        irq_model  = 1'b1;
        walk_ends++;
      end
      if (!busy_last && busy_now) begin
        if (!start_expected || (cycle != start_cycle + 2)) begin
          fail("BUSY rose without a command accepted two cycles before");
        end
        start_expected = 1'b0;
        done_model     = 1'b0;
        kind_model     = start_kind;
      end
      if (start_expected && (cycle > start_cycle + 2)) begin
        fail("accepted command started no walk");
        start_expected = 1'b0;
      end

      // Access phase
      if (apb_slc_psel && apb_slc_penable) begin
        if (!slc_apb_pready) fail("wait state");
        if (!apb_slc_pwrite) begin
          expected = '0;
          case (apb_slc_paddr)
            REG_STATUS:       expected = APB_DATA_W'({busy_now, mnt_reg_init_done});
            REG_MAINT_STATUS: expected = APB_DATA_W'({kind_model, done_model, busy_now});
            REG_IRQ_STATUS:   expected = APB_DATA_W'(irq_model);
            default:          fail($sformatf("read of %h, not a status register", apb_slc_paddr));
          endcase
          if (slc_apb_prdata !== expected) begin
            fail($sformatf(
                 "read of %h gave %h, expected %h (BUSY %0b, first cycle after the end %0b)",
                 apb_slc_paddr,
                 slc_apb_prdata,
                 expected,
                 busy_now,
                 fell
                 ));
          end
          if (fell) begin
            case (apb_slc_paddr)
              REG_MAINT_STATUS: end_hits[POLL_MAINT_STATUS]++;
              REG_IRQ_STATUS:   end_hits[POLL_IRQ_STATUS]++;
              REG_STATUS:       end_hits[POLL_STATUS]++;
              default:          ;
            endcase
          end
        end else begin
          if ((apb_slc_paddr == REG_MAINT_CMD) && (apb_slc_pwdata[1:0] != 2'd0)) begin
            logic refused;
            refused = busy_now || cmd_pending || !mnt_reg_init_done
                   || (apb_slc_pwdata[8] && (int'(apb_slc_pwdata[20:16]) >= PARTITIONS));
            if (slc_apb_pslverr !== refused) begin
              fail($sformatf(
                   "command %h %s, expected %s (BUSY %0b)",
                   apb_slc_pwdata,
                   slc_apb_pslverr ? "refused" : "taken",
                   refused ? "refused" : "taken",
                   busy_now
                   ));
            end
            if (!refused) begin
              accepted       = 1'b1;
              start_expected = 1'b1;
              start_cycle    = cycle;
              start_kind     = walk_kind_e'(apb_slc_pwdata[1:0]);
              if (fell) end_hits[POLL_COMMAND]++;
            end
          end else if (slc_apb_pslverr) begin
            fail("error on a write that is not a command");
          end
          if ((apb_slc_paddr == REG_IRQ_STATUS) && apb_slc_pwdata[0]) irq_clear_next = 1'b1;
        end
      end
      cmd_pending = accepted;
      busy_last   = busy_now;
    end
  end

  // ==========================================================================
  // APB master
  // ==========================================================================

  // One transfer, with its setup phase in the next cycle. Back-to-back
  // transfers access every second cycle.
  task automatic apb_transfer(input logic write, input logic [APB_ADDR_W-1:0] addr,
                              input logic [APB_DATA_W-1:0] wdata,
                              output logic [APB_DATA_W-1:0] rdata, output logic error);
    @(negedge clk);
    apb_slc_psel    = 1'b1;
    apb_slc_penable = 1'b0;
    apb_slc_pwrite  = write;
    apb_slc_paddr   = addr;
    apb_slc_pwdata  = write ? wdata : '0;
    @(negedge clk);
    apb_slc_penable = 1'b1;
    #2;
    rdata = slc_apb_prdata;
    error = slc_apb_pslverr;
  endtask

  task automatic apb_idle(int cycles);
    repeat (cycles) begin
      @(negedge clk);
      apb_slc_psel    = 1'b0;
      apb_slc_penable = 1'b0;
      apb_slc_pwrite  = 1'b0;
    end
  endtask

  task automatic reg_read(input logic [APB_ADDR_W-1:0] addr, output logic [APB_DATA_W-1:0] data);
    logic error;
    apb_transfer(1'b0, addr, '0, data, error);
  endtask

  task automatic reg_write(input logic [APB_ADDR_W-1:0] addr, input logic [APB_DATA_W-1:0] data,
                           output logic error);
    logic [APB_DATA_W-1:0] rdata;
    apb_transfer(1'b1, addr, data, rdata, error);
  endtask

  function automatic logic [APB_DATA_W-1:0] command(logic bad_part);
    logic [APB_DATA_W-1:0] value;
    value = '0;
    value[1:0] = 2'($urandom_range(1, 3));
    value[8] = bad_part || ($urandom_range(0, 1) == 1);
    value[20:16] = bad_part ? 5'(PARTITIONS + $urandom_range(0, 31 - PARTITIONS)) :
        5'($urandom_range(0, PARTITIONS - 1));
    return value;
  endfunction

  // ==========================================================================
  // Sequences
  // ==========================================================================

  task automatic init_walk();
    logic   [APB_DATA_W-1:0] data;
    logic                    error;
    longint                  start;
    reg_read(REG_MAINT_STATUS, data);
    if (data != '0) fail($sformatf("MAINT_STATUS %h after reset", data));
    reg_write(REG_MAINT_CMD, 32'h1, error);
    if (!error) fail("command taken during the init walk");
    start = cycle;
    do begin
      reg_read(REG_STATUS, data);
      if (cycle - start > INIT_CYCLES_MAX) begin
        fail("init walk did not end");
        return;
      end
    end while (!data[0]);
    if (data[1]) fail("STATUS.WALK_BUSY set at the end of the init walk");
  endtask

  // Looks for the end of the running walk in one way, with back-to-back
  // transfers whose phase against the end cycle varies from walk to walk.
  task automatic walk_poll(poll_e mode);
    logic   [APB_DATA_W-1:0] data;
    logic                    error;
    logic                    ended;
    longint                  start;
    start = cycle;
    apb_idle($urandom_range(0, 1));
    do begin
      case (mode)
        POLL_MAINT_STATUS: begin
          reg_read(REG_MAINT_STATUS, data);
          ended = !data[0];
        end
        POLL_IRQ_STATUS: begin
          reg_read(REG_IRQ_STATUS, data);
          ended = data[0];
        end
        POLL_STATUS: begin
          reg_read(REG_STATUS, data);
          ended = !data[1];
        end
        default: begin
          reg_write(REG_MAINT_CMD, command($urandom_range(0, 7) == 0), error);
          ended = !error;
        end
      endcase
      if (cycle - start > WALK_CYCLES_MAX) begin
        fail($sformatf("walk not seen to end in mode %0d", mode));
        return;
      end
    end while (!ended);
  endtask

  initial begin
    int unsigned                  seed;
    int                           walks;
    logic                         covered;
    logic        [APB_DATA_W-1:0] data;
    logic                         error;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_cghn_slc_maint: seed %0d, %0d sets", seed, SETS);

    cycle          = 0;
    errors         = 0;
    fired          = 1'b0;
    fired_op       = '0;
    busy_last      = 1'b0;
    done_model     = 1'b0;
    irq_model      = 1'b0;
    irq_clear_next = 1'b0;
    kind_model     = WALK_NONE;
    cmd_pending    = 1'b0;
    start_expected = 1'b0;
    start_cycle    = 0;
    start_kind     = WALK_NONE;
    walk_ends      = 0;
    foreach (end_hits[mode]) end_hits[mode] = 0;
    foreach (tag_reg_part_occ[part]) begin
      tag_reg_part_occ[part]    = '0;
      tag_reg_part_hits[part]   = '0;
      tag_reg_part_misses[part] = '0;
    end
    apb_slc_psel    = 1'b0;
    apb_slc_penable = 1'b0;
    apb_slc_pwrite  = 1'b0;
    apb_slc_paddr   = '0;
    apb_slc_pwdata  = '0;

    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    apb_idle(3);

    init_walk();

    // Walks, each polled in one mode, until every mode has read or written
    // in the first cycle after a walk end
    walks = 0;
    do begin
      reg_write(REG_IRQ_STATUS, 32'h1, error);
      if (!mnt_reg_busy && !start_expected) begin
        reg_write(REG_MAINT_CMD, command(1'b0), error);
        if (error) fail("command refused on an idle slice");
      end
      walk_poll(poll_e'(walks % POLL_MODES));
      walks++;
      covered = 1'b1;
      foreach (end_hits[mode]) covered &= end_hits[mode] != 0;
    end while ((walks < WALKS_MIN || !covered) && walks < WALKS_MAX && errors == 0);

    // The last mode may have started one more walk
    walk_poll(POLL_MAINT_STATUS);
    apb_idle(4);
    reg_read(REG_MAINT_STATUS, data);
    if (!data[1] || data[0]) fail($sformatf("MAINT_STATUS %h at the end", data));

    $display("tb_cghn_slc_maint: %0d walks in %0d cycles, first-cycle hits %0d %0d %0d %0d",
             walk_ends, cycle, end_hits[POLL_MAINT_STATUS], end_hits[POLL_IRQ_STATUS],
             end_hits[POLL_STATUS], end_hits[POLL_COMMAND]);
    if (!covered) fail("some mode never met the first cycle after a walk end");
    if (errors != 0) begin
      $fatal(1, "FAIL tb_cghn_slc_maint: %0d errors", errors);
    end
    $display("PASS tb_cghn_slc_maint");
    $finish;
  end

endmodule
