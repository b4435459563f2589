// ============================================================================
// cghn_slc_axi_master.sv : AXI4 master model of the slice's upstream port
// ============================================================================

module cghn_slc_axi_master
  import cghn_slc_pkg::*;
  import cghn_slc_tb_pkg::*;
  import cghn_slc_ref_pkg::*;
(
    input  logic        clk,
    input  logic        rst_n,
    // Read address
    output logic        up_slc_arvalid,
    input  logic        slc_up_arready,
    output id_t         up_slc_arid,
    output addr_t       up_slc_araddr,
    output logic [ 7:0] up_slc_arlen,
    output logic [ 2:0] up_slc_arsize,
    output logic [ 1:0] up_slc_arburst,
    output logic        up_slc_arlock,
    output logic [ 3:0] up_slc_arcache,
    output logic [ 3:0] up_slc_arqos,
    output part_t       up_slc_aruser,
    // Read data
    input  logic        slc_up_rvalid,
    output logic        up_slc_rready,
    input  id_t         slc_up_rid,
    input  data_t       slc_up_rdata,
    input  resp_t       slc_up_rresp,
    input  logic        slc_up_rlast,
    // Write address
    output logic        up_slc_awvalid,
    input  logic        slc_up_awready,
    output id_t         up_slc_awid,
    output addr_t       up_slc_awaddr,
    output logic [ 7:0] up_slc_awlen,
    output logic [ 2:0] up_slc_awsize,
    output logic [ 1:0] up_slc_awburst,
    output logic        up_slc_awlock,
    output logic [ 3:0] up_slc_awcache,
    output logic [ 3:0] up_slc_awqos,
    output part_t       up_slc_awuser,
    // Write data
    output logic        up_slc_wvalid,
    input  logic        slc_up_wready,
    output data_t       up_slc_wdata,
    output strb_t       up_slc_wstrb,
    output logic        up_slc_wlast,
    // Write response
    input  logic        slc_up_bvalid,
    output logic        up_slc_bready,
    input  id_t         slc_up_bid,
    input  resp_t       slc_up_bresp
);

  // ==========================================================================
  // Knobs
  // ==========================================================================

  int unsigned ar_gap_pct  = 0;
  int unsigned aw_gap_pct  = 0;
  int unsigned w_gap_pct   = 0;
  int unsigned r_ready_pct = 100;
  int unsigned b_ready_pct = 100;

  // W beats of a write may be offered before its AW is accepted
  bit          w_early     = 1'b0;

  // ==========================================================================
  // State
  // ==========================================================================

  int          ar_q[$];
  int          aw_q[$];
  int          w_q[$];
  int          w_beat;
  bit          ar_active;
  bit          aw_active;
  bit          w_active;
  int          ar_now;
  int          aw_now;
  int          w_now;

  longint      ar_cycle;
  longint      aw_cycle;
  int          r_beats;
  int          b_count;

  cghn_slc_ref_model rm;
  bit                trace_on;

  initial begin
    rm = ref_model();
    trace_on = $test$plusargs("up_trace");
  end

  function automatic bit roll(int unsigned pct);
    return $urandom_range(99) < pct;
  endfunction

  // ==========================================================================
  // Requests of the tests
  // ==========================================================================

  function automatic void send(cghn_slc_txn t);
    if (t.write) begin
      aw_q.push_back(t.index);
      w_q.push_back(t.index);
    end else begin
      ar_q.push_back(t.index);
    end
  endfunction

  function automatic void clear();
    ar_q.delete();
    aw_q.delete();
    w_q.delete();
    ar_active = 1'b0;
    aw_active = 1'b0;
    w_active  = 1'b0;
    w_beat    = 0;
  endfunction

  function automatic bit idle();
    return ar_q.size() == 0 && aw_q.size() == 0 && w_q.size() == 0 && !ar_active &&
        !aw_active && !w_active;
  endfunction

  // ==========================================================================
  // Cycle
  // ==========================================================================

  always @(posedge clk or negedge rst_n) begin
    if (rst_n !== 1'b1) begin
      ar_active = 1'b0;
      aw_active = 1'b0;
      w_active  = 1'b0;
      w_beat    = 0;
      up_slc_arvalid <= 1'b0;
      up_slc_awvalid <= 1'b0;
      up_slc_wvalid  <= 1'b0;
      up_slc_rready  <= 1'b0;
      up_slc_bready  <= 1'b0;
    end else begin

      // Handshakes of the cycle that ends; AR takes effect ahead of AW
      if (up_slc_arvalid && slc_up_arready === 1'b1) begin
        rm.accept(ar_now);
        if (trace_on) $display("[%0d] accept %s", cycle, rm.txns[ar_now].name());
        ar_cycle = cycle;
        void'(ar_q.pop_front());
        ar_active = 1'b0;
      end
      if (up_slc_awvalid && slc_up_awready === 1'b1) begin
        rm.accept(aw_now);
        if (trace_on) $display("[%0d] accept %s", cycle, rm.txns[aw_now].name());
        aw_cycle = cycle;
        void'(aw_q.pop_front());
        aw_active = 1'b0;
      end
      if (up_slc_wvalid && slc_up_wready === 1'b1) begin
        rm.w_beat(w_now);
        w_active = 1'b0;
        w_beat++;
        if (w_beat > rm.txns[w_now].len) begin
          void'(w_q.pop_front());
          w_beat = 0;
        end
      end
      if (slc_up_rvalid === 1'b1 && up_slc_rready) begin
        if (trace_on) $display("[%0d] R id %0d resp %0d last %0d", cycle, slc_up_rid, slc_up_rresp,
                               slc_up_rlast);
        rm.r_beat(int'(slc_up_rid), slc_up_rdata, slc_up_rresp, slc_up_rlast);
        r_beats++;
      end
      if (slc_up_bvalid === 1'b1 && up_slc_bready) begin
        if (trace_on) $display("[%0d] B id %0d resp %0d", cycle, slc_up_bid, slc_up_bresp);
        rm.b_resp(int'(slc_up_bid), slc_up_bresp);
        b_count++;
      end

      // Read address
      if (!ar_active && ar_q.size() != 0 && !roll(ar_gap_pct)) begin
        cghn_slc_txn t;
        t = rm.txns[ar_q[0]];
        ar_now    = t.index;
        ar_active = 1'b1;
        up_slc_arid    <= id_t'(t.id);
        up_slc_araddr  <= t.addr;
        up_slc_arlen   <= 8'(t.len);
        up_slc_arsize  <= 3'(t.size);
        up_slc_arburst <= 2'(t.burst);
        up_slc_arlock  <= 1'($urandom);
        up_slc_arcache <= t.cache;
        up_slc_arqos   <= 4'($urandom);
        up_slc_aruser  <= part_t'(t.user);
      end
      up_slc_arvalid <= ar_active;

      // Write address
      if (!aw_active && aw_q.size() != 0 && !roll(aw_gap_pct)) begin
        cghn_slc_txn t;
        t = rm.txns[aw_q[0]];
        aw_now    = t.index;
        aw_active = 1'b1;
        up_slc_awid    <= id_t'(t.id);
        up_slc_awaddr  <= t.addr;
        up_slc_awlen   <= 8'(t.len);
        up_slc_awsize  <= 3'(t.size);
        up_slc_awburst <= 2'(t.burst);
        up_slc_awlock  <= 1'($urandom);
        up_slc_awcache <= t.cache;
        up_slc_awqos   <= 4'($urandom);
        up_slc_awuser  <= part_t'(t.user);
      end
      up_slc_awvalid <= aw_active;

      // Write data in AW order
      if (!w_active && w_q.size() != 0 && !roll(w_gap_pct) &&
          (w_early || rm.txns[w_q[0]].accepted)) begin
        cghn_slc_txn t;
        t = rm.txns[w_q[0]];
        w_now    = t.index;
        w_active = 1'b1;
        up_slc_wdata <= t.beat_data[w_beat];
        up_slc_wstrb <= t.beat_strb[w_beat];
        up_slc_wlast <= w_beat == t.len;
      end
      up_slc_wvalid <= w_active;

      up_slc_rready <= roll(r_ready_pct);
      up_slc_bready <= roll(b_ready_pct);
    end
  end

endmodule
