// ============================================================================
// cghn_cluster_model.sv : port wrapper of one behavioural cluster
// ============================================================================

module cghn_cluster_model
  import cghn_pkg::*;
  import cghn_tb_pkg::*;
  import cghn_cluster_pkg::*;
#(
    parameter int CLUSTER = 0
) (
    input  logic       clk,
    input  logic       rst_n,
    // Coherency handshake
    output logic       cl_hn_coh_req,
    input  logic       hn_cl_coh_ack,
    // Upstream channels
    output logic       cl_hn_req_valid,
    output req_flit_t  cl_hn_req_flit,
    input  logic       hn_cl_req_credit,
    output logic       cl_hn_srsp_valid,
    output srsp_flit_t cl_hn_srsp_flit,
    input  logic       hn_cl_srsp_credit,
    output logic       cl_hn_wdat_valid,
    output wdat_flit_t cl_hn_wdat_flit,
    input  logic       hn_cl_wdat_credit,
    // Downstream channels
    input  logic       hn_cl_snp_valid,
    input  snp_flit_t  hn_cl_snp_flit,
    output logic       cl_hn_snp_credit,
    input  logic       hn_cl_rsp_valid,
    input  rsp_flit_t  hn_cl_rsp_flit,
    output logic       cl_hn_rsp_credit,
    input  logic       hn_cl_dat_valid,
    input  dat_flit_t  hn_cl_dat_flit,
    output logic       cl_hn_dat_credit
);

  cghn_cluster cluster;
  bit          seeded = 1'b0;

  initial begin
    cluster = new(CLUSTER);
    clusters[CLUSTER] = cluster;
  end

  // Unknown control inputs count as low, so an undriven home looks idle
  always @(posedge clk or negedge rst_n) begin
    if (!seeded) begin
      void'($urandom(tb_seed() * 97 + CLUSTER + 1));
      seeded = 1'b1;
    end

    cluster.in_rst_n       = rst_n === 1'b1;
    cluster.in_coh_ack     = hn_cl_coh_ack === 1'b1;
    cluster.in_req_credit  = hn_cl_req_credit === 1'b1;
    cluster.in_srsp_credit = hn_cl_srsp_credit === 1'b1;
    cluster.in_wdat_credit = hn_cl_wdat_credit === 1'b1;
    cluster.in_snp_valid   = hn_cl_snp_valid === 1'b1;
    cluster.in_snp_flit    = hn_cl_snp_flit;
    cluster.in_rsp_valid   = hn_cl_rsp_valid === 1'b1;
    cluster.in_rsp_flit    = hn_cl_rsp_flit;
    cluster.in_dat_valid   = hn_cl_dat_valid === 1'b1;
    cluster.in_dat_flit    = hn_cl_dat_flit;
    cluster.step();

    cl_hn_coh_req    <= cluster.coh_req;
    cl_hn_req_valid  <= cluster.req_valid;
    cl_hn_req_flit   <= cluster.req_flit;
    cl_hn_srsp_valid <= cluster.srsp_valid;
    cl_hn_srsp_flit  <= cluster.srsp_flit;
    cl_hn_wdat_valid <= cluster.wdat_valid;
    cl_hn_wdat_flit  <= cluster.wdat_flit;
    cl_hn_snp_credit <= cluster.snp_credit;
    cl_hn_rsp_credit <= cluster.rsp_credit;
    cl_hn_dat_credit <= cluster.dat_credit;
  end

endmodule
