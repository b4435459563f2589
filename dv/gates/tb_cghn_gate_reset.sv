// ============================================================================
// tb_cghn_gate_reset.sv : control outputs known after reset from X
// ============================================================================

module tb_cghn_gate_reset
  import cghn_pkg::*;
;

  localparam int RESET_CYCLES = 4;
  localparam int CHECK_CYCLES = 40;

  logic                        clk;
  logic                        rst_n;

  // Idle inputs
  inst_t                       soc_hn_instance;
  cl_vec_t                     cl_hn_coh_req;
  cl_vec_t                     cl_hn_req_valid;
  req_flit_t                   cl_hn_req_flit    [N_CLUSTERS];
  cl_vec_t                     cl_hn_srsp_valid;
  srsp_flit_t                  cl_hn_srsp_flit   [N_CLUSTERS];
  cl_vec_t                     cl_hn_wdat_valid;
  wdat_flit_t                  cl_hn_wdat_flit   [N_CLUSTERS];
  cl_vec_t                     cl_hn_snp_credit;
  cl_vec_t                     cl_hn_rsp_credit;
  cl_vec_t                     cl_hn_dat_credit;
  logic                        axi_hn_arready;
  logic                        axi_hn_rvalid;
  logic       [  AXI_ID_W-1:0] axi_hn_rid;
  data_t                       axi_hn_rdata;
  logic       [           1:0] axi_hn_rresp;
  logic                        axi_hn_rlast;
  logic                        axi_hn_awready;
  logic                        axi_hn_wready;
  logic                        axi_hn_bvalid;
  logic       [  AXI_ID_W-1:0] axi_hn_bid;
  logic       [           1:0] axi_hn_bresp;
  logic                        apb_hn_psel;
  logic                        apb_hn_penable;
  logic                        apb_hn_pwrite;
  logic       [APB_ADDR_W-1:0] apb_hn_paddr;
  logic       [APB_DATA_W-1:0] apb_hn_pwdata;

  // Outputs
  cl_vec_t                     hn_cl_coh_ack;
  cl_vec_t                     hn_cl_req_credit;
  cl_vec_t                     hn_cl_srsp_credit;
  cl_vec_t                     hn_cl_wdat_credit;
  cl_vec_t                     hn_cl_snp_valid;
  snp_flit_t                   hn_cl_snp_flit    [N_CLUSTERS];
  cl_vec_t                     hn_cl_rsp_valid;
  rsp_flit_t                   hn_cl_rsp_flit    [N_CLUSTERS];
  cl_vec_t                     hn_cl_dat_valid;
  dat_flit_t                   hn_cl_dat_flit    [N_CLUSTERS];
  logic                        hn_axi_arvalid;
  logic       [  AXI_ID_W-1:0] hn_axi_arid;
  addr_t                       hn_axi_araddr;
  logic       [           7:0] hn_axi_arlen;
  logic       [           2:0] hn_axi_arsize;
  logic       [           1:0] hn_axi_arburst;
  logic                        hn_axi_rready;
  logic                        hn_axi_awvalid;
  logic       [  AXI_ID_W-1:0] hn_axi_awid;
  addr_t                       hn_axi_awaddr;
  logic       [           7:0] hn_axi_awlen;
  logic       [           2:0] hn_axi_awsize;
  logic       [           1:0] hn_axi_awburst;
  logic                        hn_axi_wvalid;
  data_t                       hn_axi_wdata;
  logic       [  DATA_W/8-1:0] hn_axi_wstrb;
  logic                        hn_axi_wlast;
  logic                        hn_axi_bready;
  logic       [APB_DATA_W-1:0] hn_apb_prdata;
  logic                        hn_apb_pready;
  logic                        hn_apb_pslverr;
  logic                        hn_soc_irq;

  cghn_top u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .soc_hn_instance  (soc_hn_instance),
      .cl_hn_coh_req    (cl_hn_coh_req),
      .hn_cl_coh_ack    (hn_cl_coh_ack),
      .cl_hn_req_valid  (cl_hn_req_valid),
      .cl_hn_req_flit   (cl_hn_req_flit),
      .hn_cl_req_credit (hn_cl_req_credit),
      .cl_hn_srsp_valid (cl_hn_srsp_valid),
      .cl_hn_srsp_flit  (cl_hn_srsp_flit),
      .hn_cl_srsp_credit(hn_cl_srsp_credit),
      .cl_hn_wdat_valid (cl_hn_wdat_valid),
      .cl_hn_wdat_flit  (cl_hn_wdat_flit),
      .hn_cl_wdat_credit(hn_cl_wdat_credit),
      .hn_cl_snp_valid  (hn_cl_snp_valid),
      .hn_cl_snp_flit   (hn_cl_snp_flit),
      .cl_hn_snp_credit (cl_hn_snp_credit),
      .hn_cl_rsp_valid  (hn_cl_rsp_valid),
      .hn_cl_rsp_flit   (hn_cl_rsp_flit),
      .cl_hn_rsp_credit (cl_hn_rsp_credit),
      .hn_cl_dat_valid  (hn_cl_dat_valid),
      .hn_cl_dat_flit   (hn_cl_dat_flit),
      .cl_hn_dat_credit (cl_hn_dat_credit),
      .hn_axi_arvalid   (hn_axi_arvalid),
      .axi_hn_arready   (axi_hn_arready),
      .hn_axi_arid      (hn_axi_arid),
      .hn_axi_araddr    (hn_axi_araddr),
      .hn_axi_arlen     (hn_axi_arlen),
      .hn_axi_arsize    (hn_axi_arsize),
      .hn_axi_arburst   (hn_axi_arburst),
      .axi_hn_rvalid    (axi_hn_rvalid),
      .hn_axi_rready    (hn_axi_rready),
      .axi_hn_rid       (axi_hn_rid),
      .axi_hn_rdata     (axi_hn_rdata),
      .axi_hn_rresp     (axi_hn_rresp),
      .axi_hn_rlast     (axi_hn_rlast),
      .hn_axi_awvalid   (hn_axi_awvalid),
      .axi_hn_awready   (axi_hn_awready),
      .hn_axi_awid      (hn_axi_awid),
      .hn_axi_awaddr    (hn_axi_awaddr),
      .hn_axi_awlen     (hn_axi_awlen),
      .hn_axi_awsize    (hn_axi_awsize),
      .hn_axi_awburst   (hn_axi_awburst),
      .hn_axi_wvalid    (hn_axi_wvalid),
      .axi_hn_wready    (axi_hn_wready),
      .hn_axi_wdata     (hn_axi_wdata),
      .hn_axi_wstrb     (hn_axi_wstrb),
      .hn_axi_wlast     (hn_axi_wlast),
      .axi_hn_bvalid    (axi_hn_bvalid),
      .hn_axi_bready    (hn_axi_bready),
      .axi_hn_bid       (axi_hn_bid),
      .axi_hn_bresp     (axi_hn_bresp),
      .apb_hn_psel      (apb_hn_psel),
      .apb_hn_penable   (apb_hn_penable),
      .apb_hn_pwrite    (apb_hn_pwrite),
      .apb_hn_paddr     (apb_hn_paddr),
      .apb_hn_pwdata    (apb_hn_pwdata),
      .hn_apb_prdata    (hn_apb_prdata),
      .hn_apb_pready    (hn_apb_pready),
      .hn_apb_pslverr   (hn_apb_pslverr),
      .hn_soc_irq       (hn_soc_irq)
  );

  // ==========================================================================
  // Control outputs
  // ==========================================================================

  // Every valid, ready, credit, handshake and interrupt output; flit payloads,
  // addresses and data are left out, because they are only read under a valid.
  logic [8*N_CLUSTERS+8-1:0] control;

  assign control = {
    hn_cl_coh_ack,
    hn_cl_req_credit,
    hn_cl_srsp_credit,
    hn_cl_wdat_credit,
    hn_cl_snp_valid,
    hn_cl_rsp_valid,
    hn_cl_dat_valid,
    hn_axi_arvalid,
    hn_axi_rready,
    hn_axi_awvalid,
    hn_axi_wvalid,
    hn_axi_bready,
    hn_apb_pready,
    hn_apb_pslverr,
    hn_soc_irq
  };

  // ==========================================================================
  // Test
  // ==========================================================================

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    int errors;
    errors           = 0;

    soc_hn_instance  = '0;
    cl_hn_coh_req    = '0;
    cl_hn_req_valid  = '0;
    cl_hn_srsp_valid = '0;
    cl_hn_wdat_valid = '0;
    cl_hn_snp_credit = '0;
    cl_hn_rsp_credit = '0;
    cl_hn_dat_credit = '0;
    foreach (cl_hn_req_flit[c]) cl_hn_req_flit[c] = '0;
    foreach (cl_hn_srsp_flit[c]) cl_hn_srsp_flit[c] = '0;
    foreach (cl_hn_wdat_flit[c]) cl_hn_wdat_flit[c] = '0;
    axi_hn_arready = 1'b0;
    axi_hn_rvalid  = 1'b0;
    axi_hn_rid     = '0;
    axi_hn_rdata   = '0;
    axi_hn_rresp   = '0;
    axi_hn_rlast   = 1'b0;
    axi_hn_awready = 1'b0;
    axi_hn_wready  = 1'b0;
    axi_hn_bvalid  = 1'b0;
    axi_hn_bid     = '0;
    axi_hn_bresp   = '0;
    apb_hn_psel    = 1'b0;
    apb_hn_penable = 1'b0;
    apb_hn_pwrite  = 1'b0;
    apb_hn_paddr   = '0;
    apb_hn_pwdata  = '0;

    // Every register starts unknown, and rst_n too until the first edge
    rst_n          = 1'bx;
    @(negedge clk);
    rst_n = 1'b0;
    repeat (RESET_CYCLES) @(negedge clk);
    if ($isunknown(control)) begin
      $error("control outputs unknown in reset: %b", control);
      errors++;
    end

    rst_n = 1'b1;
    for (int n = 0; n < CHECK_CYCLES; n++) begin
      @(negedge clk);
      if ($isunknown(control)) begin
        $error("control outputs unknown %0d cycles after reset: %b", n, control);
        errors++;
      end
    end

    if (errors != 0) begin
      $fatal(1, "FAIL tb_cghn_gate_reset: %0d errors", errors);
    end
    $display("PASS tb_cghn_gate_reset");
    $finish;
  end

endmodule
