// ============================================================================
// tb_cghn_slc_top.sv : top-level testbench of the system cache slice
// ============================================================================

module tb_cghn_slc_top;

  import cghn_slc_pkg::*;
  import cghn_slc_tb_pkg::*;
  import cghn_slc_ref_pkg::*;

  localparam int HIT_TARGET  = 10;
  localparam int MISS_TARGET = 7;

  // ==========================================================================
  // Signals
  // ==========================================================================

  logic                  clk;
  logic                  rst_n;
  inst_t                 soc_slc_instance;

  logic                  up_slc_arvalid;
  logic                  slc_up_arready;
  id_t                   up_slc_arid;
  addr_t                 up_slc_araddr;
  logic [           7:0] up_slc_arlen;
  logic [           2:0] up_slc_arsize;
  logic [           1:0] up_slc_arburst;
  logic                  up_slc_arlock;
  logic [           3:0] up_slc_arcache;
  logic [           3:0] up_slc_arqos;
  part_t                 up_slc_aruser;
  logic                  slc_up_rvalid;
  logic                  up_slc_rready;
  id_t                   slc_up_rid;
  data_t                 slc_up_rdata;
  resp_t                 slc_up_rresp;
  logic                  slc_up_rlast;
  logic                  up_slc_awvalid;
  logic                  slc_up_awready;
  id_t                   up_slc_awid;
  addr_t                 up_slc_awaddr;
  logic [           7:0] up_slc_awlen;
  logic [           2:0] up_slc_awsize;
  logic [           1:0] up_slc_awburst;
  logic                  up_slc_awlock;
  logic [           3:0] up_slc_awcache;
  logic [           3:0] up_slc_awqos;
  part_t                 up_slc_awuser;
  logic                  up_slc_wvalid;
  logic                  slc_up_wready;
  data_t                 up_slc_wdata;
  strb_t                 up_slc_wstrb;
  logic                  up_slc_wlast;
  logic                  slc_up_bvalid;
  logic                  up_slc_bready;
  id_t                   slc_up_bid;
  resp_t                 slc_up_bresp;

  logic                  slc_mem_arvalid;
  logic                  mem_slc_arready;
  logic [  MEM_ID_W-1:0] slc_mem_arid;
  addr_t                 slc_mem_araddr;
  logic [           7:0] slc_mem_arlen;
  logic [           2:0] slc_mem_arsize;
  logic [           1:0] slc_mem_arburst;
  logic                  mem_slc_rvalid;
  logic                  slc_mem_rready;
  logic [  MEM_ID_W-1:0] mem_slc_rid;
  data_t                 mem_slc_rdata;
  resp_t                 mem_slc_rresp;
  logic                  mem_slc_rlast;
  logic                  slc_mem_awvalid;
  logic                  mem_slc_awready;
  logic [  MEM_ID_W-1:0] slc_mem_awid;
  addr_t                 slc_mem_awaddr;
  logic [           7:0] slc_mem_awlen;
  logic [           2:0] slc_mem_awsize;
  logic [           1:0] slc_mem_awburst;
  logic                  slc_mem_wvalid;
  logic                  mem_slc_wready;
  data_t                 slc_mem_wdata;
  strb_t                 slc_mem_wstrb;
  logic                  slc_mem_wlast;
  logic                  mem_slc_bvalid;
  logic                  slc_mem_bready;
  logic [  MEM_ID_W-1:0] mem_slc_bid;
  resp_t                 mem_slc_bresp;

  logic                  apb_slc_psel;
  logic                  apb_slc_penable;
  logic                  apb_slc_pwrite;
  logic [APB_ADDR_W-1:0] apb_slc_paddr;
  logic [APB_DATA_W-1:0] apb_slc_pwdata;
  logic [APB_DATA_W-1:0] slc_apb_prdata;
  logic                  slc_apb_pready;
  logic                  slc_apb_pslverr;
  logic                  slc_soc_irq;

  // ==========================================================================
  // Clock, cycle count and watchdog
  // ==========================================================================

  longint watchdog_cycles;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  always @(posedge clk) begin
    if (cycle > watchdog_cycles) begin
      ref_model().fail($sformatf("watchdog after %0d cycles", cycle));
      $display("TEST FAILED");
      $finish;
    end
  end

  // ==========================================================================
  // Design and models
  // ==========================================================================

  assign soc_slc_instance = strap;

  cghn_slc_top u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .soc_slc_instance(soc_slc_instance),
      .up_slc_arvalid  (up_slc_arvalid),
      .slc_up_arready  (slc_up_arready),
      .up_slc_arid     (up_slc_arid),
      .up_slc_araddr   (up_slc_araddr),
      .up_slc_arlen    (up_slc_arlen),
      .up_slc_arsize   (up_slc_arsize),
      .up_slc_arburst  (up_slc_arburst),
      .up_slc_arlock   (up_slc_arlock),
      .up_slc_arcache  (up_slc_arcache),
      .up_slc_arqos    (up_slc_arqos),
      .up_slc_aruser   (up_slc_aruser),
      .slc_up_rvalid   (slc_up_rvalid),
      .up_slc_rready   (up_slc_rready),
      .slc_up_rid      (slc_up_rid),
      .slc_up_rdata    (slc_up_rdata),
      .slc_up_rresp    (slc_up_rresp),
      .slc_up_rlast    (slc_up_rlast),
      .up_slc_awvalid  (up_slc_awvalid),
      .slc_up_awready  (slc_up_awready),
      .up_slc_awid     (up_slc_awid),
      .up_slc_awaddr   (up_slc_awaddr),
      .up_slc_awlen    (up_slc_awlen),
      .up_slc_awsize   (up_slc_awsize),
      .up_slc_awburst  (up_slc_awburst),
      .up_slc_awlock   (up_slc_awlock),
      .up_slc_awcache  (up_slc_awcache),
      .up_slc_awqos    (up_slc_awqos),
      .up_slc_awuser   (up_slc_awuser),
      .up_slc_wvalid   (up_slc_wvalid),
      .slc_up_wready   (slc_up_wready),
      .up_slc_wdata    (up_slc_wdata),
      .up_slc_wstrb    (up_slc_wstrb),
      .up_slc_wlast    (up_slc_wlast),
      .slc_up_bvalid   (slc_up_bvalid),
      .up_slc_bready   (up_slc_bready),
      .slc_up_bid      (slc_up_bid),
      .slc_up_bresp    (slc_up_bresp),
      .slc_mem_arvalid (slc_mem_arvalid),
      .mem_slc_arready (mem_slc_arready),
      .slc_mem_arid    (slc_mem_arid),
      .slc_mem_araddr  (slc_mem_araddr),
      .slc_mem_arlen   (slc_mem_arlen),
      .slc_mem_arsize  (slc_mem_arsize),
      .slc_mem_arburst (slc_mem_arburst),
      .mem_slc_rvalid  (mem_slc_rvalid),
      .slc_mem_rready  (slc_mem_rready),
      .mem_slc_rid     (mem_slc_rid),
      .mem_slc_rdata   (mem_slc_rdata),
      .mem_slc_rresp   (mem_slc_rresp),
      .mem_slc_rlast   (mem_slc_rlast),
      .slc_mem_awvalid (slc_mem_awvalid),
      .mem_slc_awready (mem_slc_awready),
      .slc_mem_awid    (slc_mem_awid),
      .slc_mem_awaddr  (slc_mem_awaddr),
      .slc_mem_awlen   (slc_mem_awlen),
      .slc_mem_awsize  (slc_mem_awsize),
      .slc_mem_awburst (slc_mem_awburst),
      .slc_mem_wvalid  (slc_mem_wvalid),
      .mem_slc_wready  (mem_slc_wready),
      .slc_mem_wdata   (slc_mem_wdata),
      .slc_mem_wstrb   (slc_mem_wstrb),
      .slc_mem_wlast   (slc_mem_wlast),
      .mem_slc_bvalid  (mem_slc_bvalid),
      .slc_mem_bready  (slc_mem_bready),
      .mem_slc_bid     (mem_slc_bid),
      .mem_slc_bresp   (mem_slc_bresp),
      .apb_slc_psel    (apb_slc_psel),
      .apb_slc_penable (apb_slc_penable),
      .apb_slc_pwrite  (apb_slc_pwrite),
      .apb_slc_paddr   (apb_slc_paddr),
      .apb_slc_pwdata  (apb_slc_pwdata),
      .slc_apb_prdata  (slc_apb_prdata),
      .slc_apb_pready  (slc_apb_pready),
      .slc_apb_pslverr (slc_apb_pslverr),
      .slc_soc_irq     (slc_soc_irq)
  );

  cghn_slc_axi_master u_master (
      .clk           (clk),
      .rst_n         (rst_n),
      .up_slc_arvalid(up_slc_arvalid),
      .slc_up_arready(slc_up_arready),
      .up_slc_arid   (up_slc_arid),
      .up_slc_araddr (up_slc_araddr),
      .up_slc_arlen  (up_slc_arlen),
      .up_slc_arsize (up_slc_arsize),
      .up_slc_arburst(up_slc_arburst),
      .up_slc_arlock (up_slc_arlock),
      .up_slc_arcache(up_slc_arcache),
      .up_slc_arqos  (up_slc_arqos),
      .up_slc_aruser (up_slc_aruser),
      .slc_up_rvalid (slc_up_rvalid),
      .up_slc_rready (up_slc_rready),
      .slc_up_rid    (slc_up_rid),
      .slc_up_rdata  (slc_up_rdata),
      .slc_up_rresp  (slc_up_rresp),
      .slc_up_rlast  (slc_up_rlast),
      .up_slc_awvalid(up_slc_awvalid),
      .slc_up_awready(slc_up_awready),
      .up_slc_awid   (up_slc_awid),
      .up_slc_awaddr (up_slc_awaddr),
      .up_slc_awlen  (up_slc_awlen),
      .up_slc_awsize (up_slc_awsize),
      .up_slc_awburst(up_slc_awburst),
      .up_slc_awlock (up_slc_awlock),
      .up_slc_awcache(up_slc_awcache),
      .up_slc_awqos  (up_slc_awqos),
      .up_slc_awuser (up_slc_awuser),
      .up_slc_wvalid (up_slc_wvalid),
      .slc_up_wready (slc_up_wready),
      .up_slc_wdata  (up_slc_wdata),
      .up_slc_wstrb  (up_slc_wstrb),
      .up_slc_wlast  (up_slc_wlast),
      .slc_up_bvalid (slc_up_bvalid),
      .up_slc_bready (up_slc_bready),
      .slc_up_bid    (slc_up_bid),
      .slc_up_bresp  (slc_up_bresp)
  );

  cghn_slc_axi_mem u_mem (
      .clk            (clk),
      .rst_n          (rst_n),
      .slc_mem_arvalid(slc_mem_arvalid),
      .mem_slc_arready(mem_slc_arready),
      .slc_mem_arid   (slc_mem_arid),
      .slc_mem_araddr (slc_mem_araddr),
      .slc_mem_arlen  (slc_mem_arlen),
      .slc_mem_arsize (slc_mem_arsize),
      .slc_mem_arburst(slc_mem_arburst),
      .mem_slc_rvalid (mem_slc_rvalid),
      .slc_mem_rready (slc_mem_rready),
      .mem_slc_rid    (mem_slc_rid),
      .mem_slc_rdata  (mem_slc_rdata),
      .mem_slc_rresp  (mem_slc_rresp),
      .mem_slc_rlast  (mem_slc_rlast),
      .slc_mem_awvalid(slc_mem_awvalid),
      .mem_slc_awready(mem_slc_awready),
      .slc_mem_awid   (slc_mem_awid),
      .slc_mem_awaddr (slc_mem_awaddr),
      .slc_mem_awlen  (slc_mem_awlen),
      .slc_mem_awsize (slc_mem_awsize),
      .slc_mem_awburst(slc_mem_awburst),
      .slc_mem_wvalid (slc_mem_wvalid),
      .mem_slc_wready (mem_slc_wready),
      .slc_mem_wdata  (slc_mem_wdata),
      .slc_mem_wstrb  (slc_mem_wstrb),
      .slc_mem_wlast  (slc_mem_wlast),
      .mem_slc_bvalid (mem_slc_bvalid),
      .slc_mem_bready (slc_mem_bready),
      .mem_slc_bid    (mem_slc_bid),
      .mem_slc_bresp  (mem_slc_bresp)
  );

  cghn_slc_apb_driver u_apb (
      .clk            (clk),
      .rst_n          (rst_n),
      .apb_slc_psel   (apb_slc_psel),
      .apb_slc_penable(apb_slc_penable),
      .apb_slc_pwrite (apb_slc_pwrite),
      .apb_slc_paddr  (apb_slc_paddr),
      .apb_slc_pwdata (apb_slc_pwdata),
      .slc_apb_prdata (slc_apb_prdata),
      .slc_apb_pready (slc_apb_pready),
      .slc_apb_pslverr(slc_apb_pslverr)
  );

  cghn_slc_tb_checker u_checker (
      .clk            (clk),
      .rst_n          (rst_n),
      .slc_up_arready (slc_up_arready),
      .slc_up_awready (slc_up_awready),
      .slc_up_wready  (slc_up_wready),
      .slc_up_rvalid  (slc_up_rvalid),
      .up_slc_rready  (up_slc_rready),
      .slc_up_rid     (slc_up_rid),
      .slc_up_rdata   (slc_up_rdata),
      .slc_up_rresp   (slc_up_rresp),
      .slc_up_rlast   (slc_up_rlast),
      .slc_up_bvalid  (slc_up_bvalid),
      .up_slc_bready  (up_slc_bready),
      .slc_up_bid     (slc_up_bid),
      .slc_up_bresp   (slc_up_bresp),
      .slc_mem_arvalid(slc_mem_arvalid),
      .mem_slc_arready(mem_slc_arready),
      .slc_mem_arid   (slc_mem_arid),
      .slc_mem_araddr (slc_mem_araddr),
      .slc_mem_arlen  (slc_mem_arlen),
      .slc_mem_arsize (slc_mem_arsize),
      .slc_mem_arburst(slc_mem_arburst),
      .mem_slc_rvalid (mem_slc_rvalid),
      .slc_mem_rready (slc_mem_rready),
      .slc_mem_awvalid(slc_mem_awvalid),
      .mem_slc_awready(mem_slc_awready),
      .slc_mem_awid   (slc_mem_awid),
      .slc_mem_awaddr (slc_mem_awaddr),
      .slc_mem_awlen  (slc_mem_awlen),
      .slc_mem_awsize (slc_mem_awsize),
      .slc_mem_awburst(slc_mem_awburst),
      .slc_mem_wvalid (slc_mem_wvalid),
      .mem_slc_wready (mem_slc_wready),
      .slc_mem_wdata  (slc_mem_wdata),
      .slc_mem_wstrb  (slc_mem_wstrb),
      .slc_mem_wlast  (slc_mem_wlast),
      .mem_slc_bvalid (mem_slc_bvalid),
      .slc_mem_bready (slc_mem_bready),
      .slc_apb_pready (slc_apb_pready),
      .slc_soc_irq    (slc_soc_irq)
  );

  // ==========================================================================
  // Test steps
  // ==========================================================================

  cghn_slc_ref_model rm;
  string             test_name;

  `include "cghn_slc_tests_steps.svh"
  `include "cghn_slc_tests.svh"
  `include "cghn_slc_tests_random.svh"
  `include "cghn_slc_tests_corner.svh"
  `include "cghn_slc_tests_table.svh"
  `include "cghn_slc_tests_probe.svh"
  `include "cghn_slc_tests_victim.svh"
  `include "cghn_slc_tests_walks.svh"

  // ==========================================================================
  // Run
  // ==========================================================================

  initial begin
    rm = ref_model();
    if (!$value$plusargs("test=%s", test_name)) test_name = "smoke_read_miss";
    if (!$value$plusargs("watchdog=%d", watchdog_cycles)) watchdog_cycles = 200000;
    void'($urandom(tb_seed()));

    // A falling edge before the first clock edge resets the reset
    // synchronizer, whose flops would otherwise start at random values.
    rst_n = 1'b1;
    #1;
    rst_n = 1'b0;
    $display("TEST %s seed %0d sets %0d ways %0d tracker %0d partitions %0d", test_name,
             tb_seed(), SETS, WAYS, TRK_DEPTH, PARTITIONS);
    slc_tests::run_test(test_name);
  end

endmodule
