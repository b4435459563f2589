// ============================================================================
// cghn_top_gates.sv : netlist of the top behind the RTL ports
// ============================================================================

module cghn_top
  import cghn_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    // Strap
    input  inst_t                       soc_hn_instance,
    // Coherency handshake
    input  cl_vec_t                     cl_hn_coh_req,
    output cl_vec_t                     hn_cl_coh_ack,
    // Upstream channels
    input  cl_vec_t                     cl_hn_req_valid,
    input  req_flit_t                   cl_hn_req_flit   [N_CLUSTERS],
    output cl_vec_t                     hn_cl_req_credit,
    input  cl_vec_t                     cl_hn_srsp_valid,
    input  srsp_flit_t                  cl_hn_srsp_flit  [N_CLUSTERS],
    output cl_vec_t                     hn_cl_srsp_credit,
    input  cl_vec_t                     cl_hn_wdat_valid,
    input  wdat_flit_t                  cl_hn_wdat_flit  [N_CLUSTERS],
    output cl_vec_t                     hn_cl_wdat_credit,
    // Downstream channels
    output cl_vec_t                     hn_cl_snp_valid,
    output snp_flit_t                   hn_cl_snp_flit   [N_CLUSTERS],
    input  cl_vec_t                     cl_hn_snp_credit,
    output cl_vec_t                     hn_cl_rsp_valid,
    output rsp_flit_t                   hn_cl_rsp_flit   [N_CLUSTERS],
    input  cl_vec_t                     cl_hn_rsp_credit,
    output cl_vec_t                     hn_cl_dat_valid,
    output dat_flit_t                   hn_cl_dat_flit   [N_CLUSTERS],
    input  cl_vec_t                     cl_hn_dat_credit,
    // AXI4 master
    output logic                        hn_axi_arvalid,
    input  logic                        axi_hn_arready,
    output logic       [  AXI_ID_W-1:0] hn_axi_arid,
    output addr_t                       hn_axi_araddr,
    output logic       [           7:0] hn_axi_arlen,
    output logic       [           2:0] hn_axi_arsize,
    output logic       [           1:0] hn_axi_arburst,
    input  logic                        axi_hn_rvalid,
    output logic                        hn_axi_rready,
    input  logic       [  AXI_ID_W-1:0] axi_hn_rid,
    input  data_t                       axi_hn_rdata,
    input  logic       [           1:0] axi_hn_rresp,
    input  logic                        axi_hn_rlast,
    output logic                        hn_axi_awvalid,
    input  logic                        axi_hn_awready,
    output logic       [  AXI_ID_W-1:0] hn_axi_awid,
    output addr_t                       hn_axi_awaddr,
    output logic       [           7:0] hn_axi_awlen,
    output logic       [           2:0] hn_axi_awsize,
    output logic       [           1:0] hn_axi_awburst,
    output logic                        hn_axi_wvalid,
    input  logic                        axi_hn_wready,
    output data_t                       hn_axi_wdata,
    output logic       [  DATA_W/8-1:0] hn_axi_wstrb,
    output logic                        hn_axi_wlast,
    input  logic                        axi_hn_bvalid,
    output logic                        hn_axi_bready,
    input  logic       [  AXI_ID_W-1:0] axi_hn_bid,
    input  logic       [           1:0] axi_hn_bresp,
    // APB slave
    input  logic                        apb_hn_psel,
    input  logic                        apb_hn_penable,
    input  logic                        apb_hn_pwrite,
    input  logic       [APB_ADDR_W-1:0] apb_hn_paddr,
    input  logic       [APB_DATA_W-1:0] apb_hn_pwdata,
    output logic       [APB_DATA_W-1:0] hn_apb_prdata,
    output logic                        hn_apb_pready,
    output logic                        hn_apb_pslverr,
    // Interrupt
    output logic                        hn_soc_irq
);

  localparam int unsigned REQ_FLIT_W = $bits(req_flit_t);
  localparam int unsigned SRSP_FLIT_W = $bits(srsp_flit_t);
  localparam int unsigned WDAT_FLIT_W = $bits(wdat_flit_t);
  localparam int unsigned SNP_FLIT_W = $bits(snp_flit_t);
  localparam int unsigned RSP_FLIT_W = $bits(rsp_flit_t);
  localparam int unsigned DAT_FLIT_W = $bits(dat_flit_t);

  // The netlist flattens each per-cluster array into one vector, cluster 0
  // in the highest bits.
  logic [ N_CLUSTERS*REQ_FLIT_W-1:0] cl_hn_req_flit_flat;
  logic [N_CLUSTERS*SRSP_FLIT_W-1:0] cl_hn_srsp_flit_flat;
  logic [N_CLUSTERS*WDAT_FLIT_W-1:0] cl_hn_wdat_flit_flat;
  logic [ N_CLUSTERS*SNP_FLIT_W-1:0] hn_cl_snp_flit_flat;
  logic [ N_CLUSTERS*RSP_FLIT_W-1:0] hn_cl_rsp_flit_flat;
  logic [ N_CLUSTERS*DAT_FLIT_W-1:0] hn_cl_dat_flit_flat;

  for (genvar c = 0; c < N_CLUSTERS; c++) begin : g_cl_hn_req_flit
    assign cl_hn_req_flit_flat[(N_CLUSTERS-1-c)*REQ_FLIT_W+:REQ_FLIT_W] = cl_hn_req_flit[c];
  end

  for (genvar c = 0; c < N_CLUSTERS; c++) begin : g_cl_hn_srsp_flit
    assign cl_hn_srsp_flit_flat[(N_CLUSTERS-1-c)*SRSP_FLIT_W+:SRSP_FLIT_W] = cl_hn_srsp_flit[c];
  end

  for (genvar c = 0; c < N_CLUSTERS; c++) begin : g_cl_hn_wdat_flit
    assign cl_hn_wdat_flit_flat[(N_CLUSTERS-1-c)*WDAT_FLIT_W+:WDAT_FLIT_W] = cl_hn_wdat_flit[c];
  end

  for (genvar c = 0; c < N_CLUSTERS; c++) begin : g_hn_cl_snp_flit
    assign hn_cl_snp_flit[c] = hn_cl_snp_flit_flat[(N_CLUSTERS-1-c)*SNP_FLIT_W+:SNP_FLIT_W];
  end

  for (genvar c = 0; c < N_CLUSTERS; c++) begin : g_hn_cl_rsp_flit
    assign hn_cl_rsp_flit[c] = hn_cl_rsp_flit_flat[(N_CLUSTERS-1-c)*RSP_FLIT_W+:RSP_FLIT_W];
  end

  for (genvar c = 0; c < N_CLUSTERS; c++) begin : g_hn_cl_dat_flit
    assign hn_cl_dat_flit[c] = hn_cl_dat_flit_flat[(N_CLUSTERS-1-c)*DAT_FLIT_W+:DAT_FLIT_W];
  end

  cghn_top_netlist u_netlist (
      .clk(clk),
      .rst_n(rst_n),
      .soc_hn_instance(soc_hn_instance),
      .cl_hn_coh_req(cl_hn_coh_req),
      .hn_cl_coh_ack(hn_cl_coh_ack),
      .cl_hn_req_valid(cl_hn_req_valid),
      .cl_hn_req_flit(cl_hn_req_flit_flat),
      .hn_cl_req_credit(hn_cl_req_credit),
      .cl_hn_srsp_valid(cl_hn_srsp_valid),
      .cl_hn_srsp_flit(cl_hn_srsp_flit_flat),
      .hn_cl_srsp_credit(hn_cl_srsp_credit),
      .cl_hn_wdat_valid(cl_hn_wdat_valid),
      .cl_hn_wdat_flit(cl_hn_wdat_flit_flat),
      .hn_cl_wdat_credit(hn_cl_wdat_credit),
      .hn_cl_snp_valid(hn_cl_snp_valid),
      .hn_cl_snp_flit(hn_cl_snp_flit_flat),
      .cl_hn_snp_credit(cl_hn_snp_credit),
      .hn_cl_rsp_valid(hn_cl_rsp_valid),
      .hn_cl_rsp_flit(hn_cl_rsp_flit_flat),
      .cl_hn_rsp_credit(cl_hn_rsp_credit),
      .hn_cl_dat_valid(hn_cl_dat_valid),
      .hn_cl_dat_flit(hn_cl_dat_flit_flat),
      .cl_hn_dat_credit(cl_hn_dat_credit),
      .hn_axi_arvalid(hn_axi_arvalid),
      .axi_hn_arready(axi_hn_arready),
      .hn_axi_arid(hn_axi_arid),
      .hn_axi_araddr(hn_axi_araddr),
      .hn_axi_arlen(hn_axi_arlen),
      .hn_axi_arsize(hn_axi_arsize),
      .hn_axi_arburst(hn_axi_arburst),
      .axi_hn_rvalid(axi_hn_rvalid),
      .hn_axi_rready(hn_axi_rready),
      .axi_hn_rid(axi_hn_rid),
      .axi_hn_rdata(axi_hn_rdata),
      .axi_hn_rresp(axi_hn_rresp),
      .axi_hn_rlast(axi_hn_rlast),
      .hn_axi_awvalid(hn_axi_awvalid),
      .axi_hn_awready(axi_hn_awready),
      .hn_axi_awid(hn_axi_awid),
      .hn_axi_awaddr(hn_axi_awaddr),
      .hn_axi_awlen(hn_axi_awlen),
      .hn_axi_awsize(hn_axi_awsize),
      .hn_axi_awburst(hn_axi_awburst),
      .hn_axi_wvalid(hn_axi_wvalid),
      .axi_hn_wready(axi_hn_wready),
      .hn_axi_wdata(hn_axi_wdata),
      .hn_axi_wstrb(hn_axi_wstrb),
      .hn_axi_wlast(hn_axi_wlast),
      .axi_hn_bvalid(axi_hn_bvalid),
      .hn_axi_bready(hn_axi_bready),
      .axi_hn_bid(axi_hn_bid),
      .axi_hn_bresp(axi_hn_bresp),
      .apb_hn_psel(apb_hn_psel),
      .apb_hn_penable(apb_hn_penable),
      .apb_hn_pwrite(apb_hn_pwrite),
      .apb_hn_paddr(apb_hn_paddr),
      .apb_hn_pwdata(apb_hn_pwdata),
      .hn_apb_prdata(hn_apb_prdata),
      .hn_apb_pready(hn_apb_pready),
      .hn_apb_pslverr(hn_apb_pslverr),
      .hn_soc_irq(hn_soc_irq)
  );

endmodule
