// ============================================================================
// tb_cghn_regs.sv : register block unit testbench
// ============================================================================

module tb_cghn_regs;
  import cghn_pkg::*;

  localparam logic [APB_ADDR_W-1:0] ADDR_CTRL = 12'h008;
  localparam logic [APB_ADDR_W-1:0] ADDR_SCRUB_INTERVAL = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] ADDR_TIMEOUT = 12'h010;
  localparam logic [APB_ADDR_W-1:0] ADDR_UNFENCE = 12'h020;
  localparam logic [APB_ADDR_W-1:0] ADDR_CNT_ERRORS = 12'h040;
  localparam logic [APB_ADDR_W-1:0] ADDR_CNT_FENCES = 12'h044;
  localparam logic [APB_ADDR_W-1:0] ADDR_CNT_BACKINV = 12'h048;
  localparam logic [APB_ADDR_W-1:0] ADDR_CNT_PROBES = 12'h04C;
  localparam logic [APB_ADDR_W-1:0] ADDR_CNT_CLEARS = 12'h050;
  localparam logic [APB_ADDR_W-1:0] ADDR_CNT_DEFERRED = 12'h054;
  localparam int COUNTERS = 6;
  localparam logic [APB_ADDR_W-1:0] ADDR_UNMAPPED = 12'hFFC;
  localparam logic [APB_ADDR_W-1:0] ADDR_LOST_STATUS = 12'h060;
  localparam logic [APB_ADDR_W-1:0] ADDR_LOST_SELECT = 12'h064;
  localparam logic [APB_ADDR_W-1:0] ADDR_LOST_INFO = 12'h068;
  localparam logic [APB_ADDR_W-1:0] ADDR_LOST_LINE = 12'h06C;
  localparam logic [APB_ADDR_W-1:0] ADDR_LOST_CLEAR = 12'h070;
  localparam logic [APB_ADDR_W-1:0] ADDR_LOST_SPARE = 12'h074;

  logic                          clk;
  logic                          rst_n;
  logic                          apb_hn_psel;
  logic                          apb_hn_penable;
  logic                          apb_hn_pwrite;
  logic         [APB_ADDR_W-1:0] apb_hn_paddr;
  logic         [APB_DATA_W-1:0] apb_hn_pwdata;
  logic         [APB_DATA_W-1:0] hn_apb_prdata;
  logic                          hn_apb_pready;
  logic                          hn_apb_pslverr;
  logic                          hn_soc_irq;
  logic                          reg_scr_enable;
  logic         [          15:0] reg_scr_interval;
  logic         [ TIMEOUT_W-1:0] reg_all_timeout;
  logic                          reg_fen_unfence_valid;
  cl_t                           reg_fen_unfence_cluster;
  logic                          reg_fen_synd_pop;
  coh_state_e                    fen_reg_coh_state       [N_CLUSTERS];
  logic                          fen_reg_fence_event;
  logic         [CL_COUNT_W-1:0] fen_reg_fence_count;
  logic                          fen_reg_synd_event;
  synd_src_e                     fen_reg_synd_src;
  logic                          sf_reg_backinv_event;
  logic                          scr_reg_probe_event;
  logic                          scr_reg_deferred_event;
  logic         [           7:0] scr_reg_clear_count;
  lost_select_t                  reg_sf_lost_select;
  logic                          reg_sf_lost_copy;
  int                            lost_copies;
  logic                          reg_sf_lost_clear_valid;
  line_t                         reg_sf_lost_clear_line;
  lost_status_t                  sf_reg_lost_status;
  lost_entry_t                   sf_reg_lost_entry;
  lost_entry_t                   lost_table              [        32];
  int                            lost_clears;
  line_t                         lost_clear_last;

  int                            errors;
  int                            unfences;
  cl_t                           unfence_last;

  // ==========================================================================
  // Design
  // ==========================================================================

  cghn_regs dut (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .apb_hn_psel              (apb_hn_psel),
      .apb_hn_penable           (apb_hn_penable),
      .apb_hn_pwrite            (apb_hn_pwrite),
      .apb_hn_paddr             (apb_hn_paddr),
      .apb_hn_pwdata            (apb_hn_pwdata),
      .hn_apb_prdata            (hn_apb_prdata),
      .hn_apb_pready            (hn_apb_pready),
      .hn_apb_pslverr           (hn_apb_pslverr),
      .hn_soc_irq               (hn_soc_irq),
      .soc_hn_instance          (2'd1),
      .reg_scr_enable           (reg_scr_enable),
      .reg_scr_interval         (reg_scr_interval),
      .reg_all_timeout          (reg_all_timeout),
      .reg_fen_unfence_valid    (reg_fen_unfence_valid),
      .reg_fen_unfence_cluster  (reg_fen_unfence_cluster),
      .reg_fen_synd_pop         (reg_fen_synd_pop),
      .sf_all_init_done         (1'b1),
      .fen_reg_coh_state        (fen_reg_coh_state),
      .fen_reg_walk_busy        (1'b0),
      .fen_reg_synd_valid       (1'b0),
      .fen_reg_synd             ('0),
      .fen_reg_synd_overflow    (1'b0),
      .fen_reg_synd_event       (fen_reg_synd_event),
      .fen_reg_synd_src         (fen_reg_synd_src),
      .fen_reg_fence_event      (fen_reg_fence_event),
      .fen_reg_fence_count      (fen_reg_fence_count),
      .sf_reg_backinv_event     (sf_reg_backinv_event),
      .scr_reg_probe_event      (scr_reg_probe_event),
      .scr_reg_deferred_event   (scr_reg_deferred_event),
      .scr_reg_clear_count      (scr_reg_clear_count),
      .mem_reg_bresp_error_event(1'b0),
      .reg_sf_lost_select       (reg_sf_lost_select),
      .reg_sf_lost_copy         (reg_sf_lost_copy),
      .reg_sf_lost_clear_valid  (reg_sf_lost_clear_valid),
      .reg_sf_lost_clear_line   (reg_sf_lost_clear_line),
      .sf_reg_lost_status       (sf_reg_lost_status),
      .sf_reg_lost_entry        (sf_reg_lost_entry)
  );

  // Table view as the snoop filter gives it: the selected entry, combinational
  assign sf_reg_lost_entry = lost_table[reg_sf_lost_select];

  // ==========================================================================
  // Clock, reset and monitors
  // ==========================================================================

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    if (rst_n && reg_sf_lost_copy) lost_copies++;
    if (rst_n && reg_sf_lost_clear_valid) begin
      lost_clears++;
      lost_clear_last = reg_sf_lost_clear_line;
    end
  end

  always @(posedge clk) begin
    if (rst_n && reg_fen_unfence_valid) begin
      unfences++;
      unfence_last = reg_fen_unfence_cluster;
    end
  end

  task automatic fail(string message);
    errors++;
    $error("tb_cghn_regs: %s", message);
  endtask

  // ==========================================================================
  // APB access
  // ==========================================================================

  task automatic apb_write(logic [APB_ADDR_W-1:0] addr, logic [APB_DATA_W-1:0] data);
    @(negedge clk);
    apb_hn_psel   = 1'b1;
    apb_hn_pwrite = 1'b1;
    apb_hn_paddr  = addr;
    apb_hn_pwdata = data;
    @(negedge clk);
    apb_hn_penable = 1'b1;
    while (!hn_apb_pready) @(negedge clk);
    @(negedge clk);
    apb_hn_psel    = 1'b0;
    apb_hn_penable = 1'b0;
    apb_hn_pwrite  = 1'b0;
  endtask

  task automatic apb_read(logic [APB_ADDR_W-1:0] addr, output logic [APB_DATA_W-1:0] data,
                          output logic slverr);
    @(negedge clk);
    apb_hn_psel   = 1'b1;
    apb_hn_pwrite = 1'b0;
    apb_hn_paddr  = addr;
    @(negedge clk);
    apb_hn_penable = 1'b1;
    #1;
    while (!hn_apb_pready) @(negedge clk);
    data   = hn_apb_prdata;
    slverr = hn_apb_pslverr;
    @(negedge clk);
    apb_hn_psel    = 1'b0;
    apb_hn_penable = 1'b0;
  endtask

  // ==========================================================================
  // Counters
  // ==========================================================================

  function automatic logic [APB_ADDR_W-1:0] counter_addr(int counter);
    case (counter)
      0:       return ADDR_CNT_ERRORS;
      1:       return ADDR_CNT_FENCES;
      2:       return ADDR_CNT_BACKINV;
      3:       return ADDR_CNT_PROBES;
      4:       return ADDR_CNT_CLEARS;
      default: return ADDR_CNT_DEFERRED;
    endcase
  endfunction

  // One event of a counter in the current cycle, with an amount for the
  // clear count
  task automatic drive_event(int counter, int amount);
    fen_reg_synd_event     = counter == 0;
    fen_reg_synd_src       = SYN_TIMEOUT;
    fen_reg_fence_event    = counter == 1;
    fen_reg_fence_count    = CL_COUNT_W'(counter == 1);
    sf_reg_backinv_event   = counter == 2;
    scr_reg_probe_event    = counter == 3;
    scr_reg_clear_count    = (counter == 4) ? 8'(amount) : 8'd0;
    scr_reg_deferred_event = counter == 5;
  endtask

  task automatic drive_idle();
    fen_reg_synd_event     = 1'b0;
    fen_reg_synd_src       = SYN_INGRESS;
    fen_reg_fence_event    = 1'b0;
    fen_reg_fence_count    = '0;
    sf_reg_backinv_event   = 1'b0;
    scr_reg_probe_event    = 1'b0;
    scr_reg_clear_count    = 8'd0;
    scr_reg_deferred_event = 1'b0;
  endtask

  // Each counter counts its own events only, clears on a write, and shows an
  // event in the second cycle after it
  task automatic test_counters();
    logic [APB_DATA_W-1:0] data;
    logic                  slverr;
    int                    expected;
    for (int counter = 0; counter < COUNTERS; counter++) begin
      apb_write(counter_addr(counter), 32'h0);
    end
    for (int counter = 0; counter < COUNTERS; counter++) begin
      expected = 0;
      for (int n = 0; n < 5; n++) begin
        @(negedge clk);
        drive_event(counter, 3 + n);
        expected += (counter == 4) ? 3 + n : 1;
        @(negedge clk);
        drive_idle();
      end
      repeat (2) @(negedge clk);
      for (int other = 0; other < COUNTERS; other++) begin
        apb_read(counter_addr(other), data, slverr);
        if (slverr || data != 32'((other == counter) ? expected : 0)) begin
          fail($sformatf("counter %0d reads %0d after events of counter %0d", other, data, counter
               ));
        end
      end
      apb_write(counter_addr(counter), 32'hFFFF_FFFF);
      apb_read(counter_addr(counter), data, slverr);
      if (data != 32'd0) fail($sformatf("counter %0d reads %0d after a clear", counter, data));
    end

    // Fence entries of the log do not count as errors
    @(negedge clk);
    fen_reg_synd_event = 1'b1;
    fen_reg_synd_src   = SYN_FENCE;
    @(negedge clk);
    drive_idle();
    repeat (2) @(negedge clk);
    apb_read(ADDR_CNT_ERRORS, data, slverr);
    if (data != 32'd0) fail($sformatf("a fence entry counted as an error, %0d", data));

    // The event lag: a read held over the cycles after one deferral
    @(negedge clk);
    apb_hn_psel    = 1'b1;
    apb_hn_penable = 1'b1;
    apb_hn_pwrite  = 1'b0;
    apb_hn_paddr   = ADDR_CNT_DEFERRED;
    scr_reg_deferred_event = 1'b1;
    @(negedge clk);
    scr_reg_deferred_event = 1'b0;
    if (hn_apb_prdata != 32'd0) fail("deferral counted in the first cycle after it");
    @(negedge clk);
    if (hn_apb_prdata != 32'd1) fail("deferral not counted in the second cycle after it");
    apb_hn_psel    = 1'b0;
    apb_hn_penable = 1'b0;
    apb_write(ADDR_CNT_DEFERRED, 32'h0);
  endtask

  // ==========================================================================
  // Test
  // ==========================================================================

  initial begin
    logic [APB_DATA_W-1:0] data;
    logic                  slverr;

    errors         = 0;
    unfences       = 0;
    unfence_last   = '0;
    rst_n          = 1'b0;
    apb_hn_psel    = 1'b0;
    apb_hn_penable = 1'b0;
    apb_hn_pwrite  = 1'b0;
    apb_hn_paddr   = '0;
    apb_hn_pwdata  = '0;
    drive_idle();
    lost_clears        = 0;
    lost_copies        = 0;
    lost_clear_last    = '0;
    sf_reg_lost_status = '0;
    foreach (lost_table[i]) lost_table[i] = '0;
    foreach (fen_reg_coh_state[c]) fen_reg_coh_state[c] = COH_IDLE;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // Reset values, read in the first cycle after reset
    apb_read(ADDR_TIMEOUT, data, slverr);
    if (data != 32'(TIMEOUT_RESET) || slverr) fail($sformatf("timeout reset %0d", data));
    apb_read(ADDR_SCRUB_INTERVAL, data, slverr);
    if (data != 32'd16) fail($sformatf("scrub interval reset %0d", data));
    if (reg_scr_enable) fail("scrub enabled out of reset");

    // Control fields
    apb_write(ADDR_CTRL, 32'h1);
    apb_write(ADDR_SCRUB_INTERVAL, 32'd40);
    apb_write(ADDR_TIMEOUT, 32'd256);
    if (!reg_scr_enable || reg_scr_interval != 16'd40 || reg_all_timeout != TIMEOUT_W'(256)) begin
      fail("control fields not written");
    end

    // Unfence: every cluster number gives one pulse, and a number that is not
    // a cluster of this build gives none, even where its low bits name one
    for (int c = 0; c < N_CLUSTERS; c++) begin
      unfences = 0;
      apb_write(ADDR_UNFENCE, 32'(c));
      repeat (2) @(negedge clk);
      if (unfences != 1 || unfence_last != cl_t'(c)) begin
        fail($sformatf("unfence of cluster %0d gave %0d pulses", c, unfences));
      end
    end
    for (int value = N_CLUSTERS; value < 16; value++) begin
      unfences = 0;
      apb_write(ADDR_UNFENCE, 32'(value));
      repeat (2) @(negedge clk);
      if (unfences != 0) fail($sformatf("unfence of %0d, not a cluster, gave a pulse", value));
    end

    // Fence counter, one cluster at a time and then every cluster at once
    repeat (3) begin
      @(negedge clk);
      fen_reg_fence_event = 1'b1;
      fen_reg_fence_count = CL_COUNT_W'(1);
      @(negedge clk);
      fen_reg_fence_event = 1'b0;
      fen_reg_fence_count = '0;
    end
    apb_read(ADDR_CNT_FENCES, data, slverr);
    if (data != 32'd3) fail($sformatf("fence counter %0d", data));
    @(negedge clk);
    fen_reg_fence_event = 1'b1;
    fen_reg_fence_count = CL_COUNT_W'(N_CLUSTERS);
    @(negedge clk);
    fen_reg_fence_event = 1'b0;
    fen_reg_fence_count = '0;
    apb_read(ADDR_CNT_FENCES, data, slverr);
    if (data != 32'(3 + N_CLUSTERS)) begin
      fail($sformatf("fence counter %0d after %0d clusters fenced at once", data, N_CLUSTERS));
    end

    test_counters();

    // Lost-line table status: the entry count is fixed, the rest comes from
    // the table
    apb_read(ADDR_LOST_STATUS, data, slverr);
    if (data != (32'(LOST_ENTRIES) << 16) || slverr) fail($sformatf("lost status %h", data));
    sf_reg_lost_status = '{count: LOST_COUNT_W'(5), full: 1'b0, filter: 1'b1};
    apb_read(ADDR_LOST_STATUS, data, slverr);
    if (data != ((32'(LOST_ENTRIES) << 16) | 32'h0000_0205)) begin
      fail($sformatf("lost status %h with five entries and the filter flag", data));
    end
    sf_reg_lost_status = '{count: LOST_COUNT_W'(LOST_ENTRIES), full: 1'b1, filter: 1'b0};
    apb_read(ADDR_LOST_STATUS, data, slverr);
    if (data != ((32'(LOST_ENTRIES) << 16) | 32'h0000_0100 | 32'(LOST_ENTRIES))) begin
      fail($sformatf("lost status %h when full", data));
    end

    // Readout: a select write copies the entry, which then holds still
    apb_read(ADDR_LOST_INFO, data, slverr);
    if (data != '0 || slverr) fail("lost info not zero out of reset");
    lost_table[2] = '{valid: 1'b1, lost: '{line: 32'hA5A5_1234, owner: cl_t'(N_CLUSTERS - 1)}};
    apb_write(ADDR_LOST_SELECT, 32'd2);
    apb_read(ADDR_LOST_SELECT, data, slverr);
    if (data != 32'd2) fail($sformatf("lost select reads %0d", data));
    lost_table[2] = '{valid: 1'b1, lost: '{line: 32'h0000_0001, owner: '0}};
    apb_read(ADDR_LOST_INFO, data, slverr);
    if (data != ((32'(N_CLUSTERS - 1) << 4) | 32'h1)) fail($sformatf("lost info %h", data));
    apb_read(ADDR_LOST_LINE, data, slverr);
    if (data != 32'hA5A5_1234) fail($sformatf("lost line %h, not the copy", data));
    apb_write(ADDR_LOST_SELECT, 32'd2);
    apb_read(ADDR_LOST_LINE, data, slverr);
    if (data != 32'h0000_0001) fail($sformatf("lost line %h after a new select", data));
    if (lost_copies != 2) fail($sformatf("%0d copy pulses for two select writes", lost_copies));
    apb_write(ADDR_LOST_SELECT, 32'd3);
    apb_read(ADDR_LOST_INFO, data, slverr);
    if (data != '0) fail($sformatf("lost info %h for an invalid entry", data));
    apb_read(ADDR_LOST_LINE, data, slverr);
    if (data != '0) fail($sformatf("lost line %h for an invalid entry", data));

    // Clear: one pulse with the written line, reads as zero
    apb_write(ADDR_LOST_CLEAR, 32'hDEAD_BEEF);
    repeat (2) @(negedge clk);
    if (lost_clears != 1 || lost_clear_last != 32'hDEAD_BEEF) begin
      fail($sformatf("lost clear gave %0d pulses, line %h", lost_clears, lost_clear_last));
    end
    apb_read(ADDR_LOST_CLEAR, data, slverr);
    if (data != '0 || slverr) fail("lost clear does not read as zero");
    apb_read(ADDR_LOST_SPARE, data, slverr);
    if (!slverr) fail("offset 0x074 is mapped");

    // Unmapped address
    apb_read(ADDR_UNMAPPED, data, slverr);
    if (!slverr) fail("unmapped read without an error");

    if (errors != 0) begin
      $fatal(1, "FAIL tb_cghn_regs: %0d errors", errors);
    end
    $display("PASS tb_cghn_regs");
    $finish;
  end

  initial begin
    #1_000_000;
    $fatal(1, "FAIL tb_cghn_regs: timeout");
  end

endmodule
