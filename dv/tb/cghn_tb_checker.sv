// ============================================================================
// cghn_tb_checker.sv : cycle checks and cover points at the ports
// ============================================================================

module cghn_tb_checker
  import cghn_pkg::*;
  import cghn_tb_pkg::*;
  import cghn_ref_pkg::*;
(
    input logic    clk,
    input logic    rst_n,
    input cl_vec_t cl_hn_coh_req,
    input cl_vec_t hn_cl_coh_ack,
    input cl_vec_t cl_hn_req_valid,
    input cl_vec_t hn_cl_req_credit,
    input cl_vec_t hn_cl_srsp_credit,
    input cl_vec_t hn_cl_wdat_credit,
    input cl_vec_t hn_cl_snp_valid,
    input cl_vec_t hn_cl_rsp_valid,
    input cl_vec_t hn_cl_dat_valid,
    input logic    hn_axi_arvalid,
    input logic    hn_axi_awvalid,
    input logic    hn_axi_wvalid,
    input logic    hn_axi_rready,
    input logic    hn_axi_bready,
    input logic    hn_apb_pready,
    input logic    hn_soc_irq
);

  localparam int INIT_CYCLES = SF_SETS / 4;

  cghn_ref_model rm;
  longint        reset_release;
  bit            request_seen;
  bit            checks_on;

  initial rm = ref_model();

  // ==========================================================================
  // Reset and initialization
  // ==========================================================================

  always @(posedge clk or negedge rst_n) begin
    if (rst_n !== 1'b1) begin
      reset_release = -1;
      request_seen  = 1'b0;
      checks_on     = 1'b0;
    end else begin
      if (reset_release < 0) reset_release = cycle;
      checks_on = 1'b1;

      if ($isunknown({hn_cl_coh_ack, hn_cl_req_credit, hn_cl_srsp_credit, hn_cl_wdat_credit,
                      hn_cl_snp_valid, hn_cl_rsp_valid, hn_cl_dat_valid, hn_soc_irq})) begin
        rm.fail("cluster-side control output of the home is unknown after reset");
      end

      // The snoop filter walk keeps every cluster out
      if (cycle - reset_release < INIT_CYCLES - 2 &&
          (|{hn_cl_coh_ack, hn_cl_req_credit, hn_cl_srsp_credit, hn_cl_wdat_credit})) begin
        rm.fail($sformatf("coh_ack or credit %0d cycles after reset, the walk takes %0d",
                          cycle - reset_release, INIT_CYCLES));
      end

      // Memory is touched only for a cluster request
      if (|cl_hn_req_valid) request_seen = 1'b1;
      if (!request_seen && (hn_axi_arvalid === 1'b1 || hn_axi_awvalid === 1'b1)) begin
        rm.fail("AXI request issued before any cluster request");
      end
    end
  end

  // ==========================================================================
  // Invariants over the cluster models
  // ==========================================================================

  always @(negedge clk) begin
    if (rst_n === 1'b1) rm.check_touched();
  end

  // ==========================================================================
  // Cover points
  // ==========================================================================

  covergroup cg_events with function sample (cov_event_e event_kind);
    cp_event: coverpoint event_kind {
      bins seen[] = {[EV_READ_SHARED_SC : EV_CREDIT_STALL]};
    }
  endgroup

  cg_events events_cg = new();

  always @(negedge clk) begin
    while (cov_events.size() != 0) events_cg.sample(cov_events.pop_front());
  end

  // The conditions are counted by the testbench as well, because not every
  // simulator runs the action of a cover property.
  cl_vec_t             coh_ack_before;
  logic                irq_before;
  logic [CP_NUM-1:0]   cover_now;

  always @(posedge clk) begin
    coh_ack_before <= hn_cl_coh_ack;
    irq_before     <= hn_soc_irq;
  end

  assign cover_now[CP_ALL_JOINED]       = hn_cl_coh_ack == {N_CLUSTERS{1'b1}};
  assign cover_now[CP_SNOOP_MULTICAST]  = $countones(hn_cl_snp_valid) > 1;
  assign cover_now[CP_DAT_ALL_CLUSTERS] = $countones(hn_cl_dat_valid) > 2;
  assign cover_now[CP_AXI_READ_WRITE]   = hn_axi_arvalid && hn_axi_awvalid;
  assign cover_now[CP_AXI_RREADY_LOW]   = !hn_axi_rready;
  assign cover_now[CP_ACK_DROP]         = |(~hn_cl_coh_ack & coh_ack_before);
  assign cover_now[CP_IRQ]              = hn_soc_irq && irq_before === 1'b0;

  always @(posedge clk) begin
    if (rst_n === 1'b1) begin
      for (int p = 0; p < CP_NUM; p++) if (cover_now[p] === 1'b1) cover_prop_hit(cover_prop_e'(p));
    end
  end

  cover_all_joined: cover property (@(posedge clk) disable iff (rst_n !== 1'b1)
    cover_now[CP_ALL_JOINED]);

  cover_snoop_multicast: cover property (@(posedge clk) disable iff (rst_n !== 1'b1)
    cover_now[CP_SNOOP_MULTICAST]);

  cover_dat_all_clusters: cover property (@(posedge clk) disable iff (rst_n !== 1'b1)
    cover_now[CP_DAT_ALL_CLUSTERS]);

  cover_axi_read_write: cover property (@(posedge clk) disable iff (rst_n !== 1'b1)
    cover_now[CP_AXI_READ_WRITE]);

  cover_axi_rready_low: cover property (@(posedge clk) disable iff (rst_n !== 1'b1)
    cover_now[CP_AXI_RREADY_LOW]);

  cover_ack_drop: cover property (@(posedge clk) disable iff (rst_n !== 1'b1)
    cover_now[CP_ACK_DROP]);

  cover_irq: cover property (@(posedge clk) disable iff (rst_n !== 1'b1)
    cover_now[CP_IRQ]);

endmodule
