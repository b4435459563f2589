// ============================================================================
// cghn_slc_tb_checker.sv : handshake and reset checks at the slice ports
// ============================================================================

module cghn_slc_tb_checker
  import cghn_slc_pkg::*;
  import cghn_slc_tb_pkg::*;
  import cghn_slc_ref_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
    input logic                slc_up_arready,
    input logic                slc_up_awready,
    input logic                slc_up_wready,
    input logic                slc_up_rvalid,
    input logic                up_slc_rready,
    input id_t                 slc_up_rid,
    input data_t               slc_up_rdata,
    input resp_t               slc_up_rresp,
    input logic                slc_up_rlast,
    input logic                slc_up_bvalid,
    input logic                up_slc_bready,
    input id_t                 slc_up_bid,
    input resp_t               slc_up_bresp,
    input logic                slc_mem_arvalid,
    input logic                mem_slc_arready,
    input logic [MEM_ID_W-1:0] slc_mem_arid,
    input addr_t               slc_mem_araddr,
    input logic [         7:0] slc_mem_arlen,
    input logic [         2:0] slc_mem_arsize,
    input logic [         1:0] slc_mem_arburst,
    input logic                mem_slc_rvalid,
    input logic                slc_mem_rready,
    input logic                slc_mem_awvalid,
    input logic                mem_slc_awready,
    input logic [MEM_ID_W-1:0] slc_mem_awid,
    input addr_t               slc_mem_awaddr,
    input logic [         7:0] slc_mem_awlen,
    input logic [         2:0] slc_mem_awsize,
    input logic [         1:0] slc_mem_awburst,
    input logic                slc_mem_wvalid,
    input logic                mem_slc_wready,
    input data_t               slc_mem_wdata,
    input strb_t               slc_mem_wstrb,
    input logic                slc_mem_wlast,
    input logic                mem_slc_bvalid,
    input logic                slc_mem_bready,
    input logic                slc_apb_pready,
    input logic                slc_soc_irq
);

  // Cycles of the init walk, before which nothing may be accepted
  localparam int INIT_CYCLES = SETS;

  typedef logic [ID_W+DATA_W+2+1-1:0] r_payload_t;
  typedef logic [ID_W+2-1:0] b_payload_t;
  typedef logic [MEM_ID_W+ADDR_W+8+3+2-1:0] a_payload_t;
  typedef logic [DATA_W+STRB_W+1-1:0] w_payload_t;

  cghn_slc_ref_model rm;
  longint            reset_release;
  longint            first_ready;

  bit                r_wait;
  bit                b_wait;
  bit                ar_wait;
  bit                aw_wait;
  bit                w_wait;
  r_payload_t        r_held;
  b_payload_t        b_held;
  a_payload_t        ar_held;
  a_payload_t        aw_held;
  w_payload_t        w_held;

  initial rm = ref_model();

  wire r_payload_t r_now  = {slc_up_rid, slc_up_rdata, slc_up_rresp, slc_up_rlast};
  wire b_payload_t b_now  = {slc_up_bid, slc_up_bresp};
  wire a_payload_t ar_now = {slc_mem_arid, slc_mem_araddr, slc_mem_arlen, slc_mem_arsize,
                             slc_mem_arburst};
  wire a_payload_t aw_now = {slc_mem_awid, slc_mem_awaddr, slc_mem_awlen, slc_mem_awsize,
                             slc_mem_awburst};
  wire w_payload_t w_now  = {slc_mem_wdata, slc_mem_wstrb, slc_mem_wlast};

  // Bytes whose strobe is clear carry no defined value
  function automatic bit w_known();
    if ($isunknown({slc_mem_wstrb, slc_mem_wlast})) return 1'b0;
    for (int i = 0; i < STRB_W; i++) begin
      if (slc_mem_wstrb[i] && $isunknown(slc_mem_wdata[i*8+:8])) return 1'b0;
    end
    return 1'b1;
  endfunction

  // ==========================================================================
  // Reset and init walk
  // ==========================================================================

  always @(posedge clk or negedge rst_n) begin
    if (rst_n !== 1'b1) begin
      reset_release = -1;
      first_ready   = -1;
      r_wait  = 1'b0;
      b_wait  = 1'b0;
      ar_wait = 1'b0;
      aw_wait = 1'b0;
      w_wait  = 1'b0;
    end else begin
      if (reset_release < 0) reset_release = cycle;

      if ($isunknown({slc_up_arready, slc_up_awready, slc_up_wready, slc_up_rvalid,
                      slc_up_bvalid, slc_mem_arvalid, slc_mem_awvalid, slc_mem_wvalid,
                      slc_mem_rready, slc_mem_bready, slc_apb_pready, slc_soc_irq})) begin
        rm.fail("a valid, ready or interrupt output of the slice is unknown");
      end
      if (first_ready < 0 && (slc_up_arready || slc_up_awready || slc_up_wready)) begin
        first_ready = cycle;
        if (cycle - reset_release < INIT_CYCLES) begin
          rm.fail($sformatf("upstream ready %0d cycles after reset, the init walk takes %0d",
                            cycle - reset_release, INIT_CYCLES));
        end
      end

      // Every valid is held with its payload until ready
      if (r_wait && (slc_up_rvalid !== 1'b1 || r_now !== r_held)) begin
        rm.fail("upstream R changed or dropped before rready");
      end
      if (b_wait && (slc_up_bvalid !== 1'b1 || b_now !== b_held)) begin
        rm.fail("upstream B changed or dropped before bready");
      end
      if (ar_wait && (slc_mem_arvalid !== 1'b1 || ar_now !== ar_held)) begin
        rm.fail("memory AR changed or dropped before arready");
      end
      if (aw_wait && (slc_mem_awvalid !== 1'b1 || aw_now !== aw_held)) begin
        rm.fail("memory AW changed or dropped before awready");
      end
      if (w_wait && (slc_mem_wvalid !== 1'b1 || w_now !== w_held)) begin
        rm.fail("memory W changed or dropped before wready");
      end
      if (slc_up_rvalid === 1'b1 && $isunknown(r_now)) rm.fail("upstream R payload unknown");
      if (slc_up_bvalid === 1'b1 && $isunknown(b_now)) rm.fail("upstream B payload unknown");
      if (slc_mem_arvalid === 1'b1 && $isunknown(ar_now)) rm.fail("memory AR payload unknown");
      if (slc_mem_awvalid === 1'b1 && $isunknown(aw_now)) rm.fail("memory AW payload unknown");
      if (slc_mem_wvalid === 1'b1 && !w_known()) rm.fail("memory W strobes or strobed data unknown");
      r_wait  = slc_up_rvalid === 1'b1 && up_slc_rready !== 1'b1;
      b_wait  = slc_up_bvalid === 1'b1 && up_slc_bready !== 1'b1;
      ar_wait = slc_mem_arvalid === 1'b1 && mem_slc_arready !== 1'b1;
      aw_wait = slc_mem_awvalid === 1'b1 && mem_slc_awready !== 1'b1;
      w_wait  = slc_mem_wvalid === 1'b1 && mem_slc_wready !== 1'b1;
      r_held  = r_now;
      b_held  = b_now;
      ar_held = ar_now;
      aw_held = aw_now;
      w_held  = w_now;
    end
  end

  // Ports in reset. The first edge in reset is not checked, because a flop
  // whose reset net starts low in a two-state simulation sees no falling
  // edge and is cleared only at that clock edge.
  bit reset_edge_seen;

  always @(posedge clk) begin
    if (rst_n !== 1'b0) reset_edge_seen = 1'b0;
    else if (!reset_edge_seen) reset_edge_seen = 1'b1;
    else begin
      if (slc_up_arready !== 1'b0 || slc_up_awready !== 1'b0 || slc_up_wready !== 1'b0) begin
        rm.fail("upstream ready high in reset");
      end
      if (slc_up_rvalid !== 1'b0 || slc_up_bvalid !== 1'b0 || slc_mem_arvalid !== 1'b0 ||
          slc_mem_awvalid !== 1'b0 || slc_mem_wvalid !== 1'b0 || slc_mem_rready !== 1'b0 ||
          slc_mem_bready !== 1'b0) begin
        rm.fail("a valid or ready output of the slice is high in reset");
      end
      if (slc_apb_pready !== 1'b0) rm.fail("pready high in reset");
    end
  end

endmodule
