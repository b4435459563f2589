// ============================================================================
// cghn_mem_ar.sv : read queue, write-hazard park and AR register
// ============================================================================

module cghn_mem_ar
  import cghn_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    input  inst_t                         soc_hn_instance,
    input  logic                          sf_mem_rd_valid,
    input  mem_req_t                      sf_mem_rd,
    input  logic                          trk_mem_rd_valid,
    input  mem_req_t                      trk_mem_rd,
    output logic                          mem_trk_rd_ready,
    input  logic     [WR_TABLE_DEPTH-1:0] table_valid,
    input  line_t                         table_line      [WR_TABLE_DEPTH],
    input  logic     [WR_TABLE_DEPTH-1:0] table_free,
    output logic                          hn_axi_arvalid,
    input  logic                          axi_hn_arready,
    output logic     [      AXI_ID_W-1:0] hn_axi_arid,
    output addr_t                         hn_axi_araddr,
    output logic     [               7:0] hn_axi_arlen,
    output logic     [               2:0] hn_axi_arsize,
    output logic     [               1:0] hn_axi_arburst
);

  localparam int PARK_DEPTH = WR_TABLE_DEPTH;
  localparam int PARK_W = $clog2(PARK_DEPTH);
  localparam int REQ_W = $bits(mem_req_t);
  localparam int SKID_DEPTH = 2;
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;

  typedef logic [WR_TABLE_DEPTH-1:0] wr_vec_t;
  typedef logic [PARK_DEPTH-1:0] park_vec_t;
  typedef logic [PARK_W-1:0] park_id_t;

  // Tracker skid
  logic                                 skid_valid;
  logic                                 skid_pop;
  mem_req_t                             skid_head;
  // The queue occupancy counts are not needed here.
  /* verilator lint_off UNUSEDSIGNAL */
  (* unused *)logic      [$clog2(SKID_DEPTH+1)-1:0] skid_count;
  (* unused *)logic      [ $clog2(TRK_DEPTH+1)-1:0] queue_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Decide-stage read
  wr_vec_t                              sf_match;
  logic                                 sf_direct;
  logic                                 late_valid_q;
  mem_req_t                             late_q;

  // New read of this cycle
  logic                                 new_valid;
  mem_req_t                             new_req;
  wr_vec_t                              new_match;
  logic                                 new_hazard;
  logic                                 new_to_ar;
  logic                                 new_to_park;
  logic                                 new_to_queue;
  logic                                 new_taken;

  // Queue
  logic                                 queue_push_ready;
  logic                                 queue_valid;
  logic                                 queue_pop;
  mem_req_t                             queue_head;
  wr_vec_t                              head_match;
  logic                                 head_hazard;
  logic                                 head_to_park;

  // Park
  park_vec_t                            park_valid_q;
  mem_req_t                             park_req_q       [PARK_DEPTH];
  wr_vec_t                              park_wait_q      [PARK_DEPTH];
  park_vec_t                            park_ready;
  park_vec_t                            park_pick;
  park_id_t                             park_pick_id;
  park_vec_t                            park_free_vec;
  // Only the one-hot pick is needed
  /* verilator lint_off UNUSEDSIGNAL */
  (* unused *)park_id_t                             park_free_id;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                 park_has_free;
  logic                                 park_alloc;
  park_vec_t                            park_alloc_vec;
  mem_req_t                             park_alloc_req;
  wr_vec_t                              park_alloc_wait;

  // AR register
  logic                                 ar_valid_q;
  trk_t                                 ar_trk_q;
  addr_t                                ar_addr_q;
  logic                                 ar_free;
  logic                                 ar_from_park;
  logic                                 ar_from_queue;
  logic                                 ar_load;
  mem_req_t                             ar_next;

  // ==========================================================================
  // Tracker skid
  // ==========================================================================

  cghn_fifo #(
      .DEPTH(SKID_DEPTH),
      .WIDTH(REQ_W)
  ) u_skid (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(trk_mem_rd_valid),
      .push_ready(mem_trk_rd_ready),
      .push_data (trk_mem_rd),
      .pop_valid (skid_valid),
      .pop_ready (skid_pop),
      .pop_data  (skid_head),
      .count     (skid_count)
  );

  // ==========================================================================
  // Decide-stage read
  // ==========================================================================

  // A decide-stage read goes straight into the AR register on an idle port.
  // Otherwise it is registered first and queued a cycle later, because its
  // valid comes late in the cycle and the queue's write decode is wide.
  cghn_mem_match u_sf_match (
      .match_line (sf_mem_rd.line),
      .table_valid(table_valid),
      .table_line (table_line),
      .match_hit  (sf_match)
  );

  assign sf_direct = sf_mem_rd_valid && (sf_match == '0) && ar_free && (park_ready == '0)
      && !queue_valid && !new_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      late_valid_q <= 1'b0;
    end else begin
      late_valid_q <= sf_mem_rd_valid && !sf_direct;
    end
  end

  always_ff @(posedge clk) begin
    if (sf_mem_rd_valid) begin
      late_q <= sf_mem_rd;
    end
  end

  // ==========================================================================
  // New read
  // ==========================================================================

  // A registered decide-stage read has the new-read slot, so the skid waits
  // for a cycle without one.
  assign new_valid = late_valid_q || skid_valid;
  assign new_req   = late_valid_q ? late_q : skid_head;

  cghn_mem_match u_new_match (
      .match_line (new_req.line),
      .table_valid(table_valid),
      .table_line (table_line),
      .match_hit  (new_match)
  );

  assign new_hazard   = new_match != '0;
  assign new_to_ar    = new_valid && !new_hazard && ar_free && (park_ready == '0) && !queue_valid;
  assign new_to_park  = new_valid && new_hazard && park_has_free;
  assign new_to_queue = new_valid && !new_to_ar && !new_to_park;
  assign new_taken    = new_to_ar || new_to_park || (new_to_queue && queue_push_ready);
  assign skid_pop     = !late_valid_q && skid_valid && new_taken;

  // ==========================================================================
  // Queue
  // ==========================================================================

  cghn_fifo #(
      .DEPTH(TRK_DEPTH),
      .WIDTH(REQ_W)
  ) u_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(new_to_queue),
      .push_ready(queue_push_ready),
      .push_data (new_req),
      .pop_valid (queue_valid),
      .pop_ready (queue_pop),
      .pop_data  (queue_head),
      .count     (queue_count)
  );

  cghn_mem_match u_head_match (
      .match_line (queue_head.line),
      .table_valid(table_valid),
      .table_line (table_line),
      .match_hit  (head_match)
  );

  // A head behind a write steps aside into the park so that reads to other
  // lines keep flowing. With the park full it blocks the queue.
  assign head_hazard  = head_match != '0;
  assign head_to_park = queue_valid && head_hazard && park_has_free && !new_to_park;
  assign queue_pop    = ar_from_queue || head_to_park;

  // ==========================================================================
  // Park
  // ==========================================================================

  for (genvar i = 0; i < PARK_DEPTH; i++) begin : g_park_ready
    assign park_ready[i] = park_valid_q[i] && (park_wait_q[i] == '0);
  end

  // Lowest free slot
  cghn_first_one #(
      .N(PARK_DEPTH)
  ) u_park_free (
      .first_vector(~park_valid_q),
      .first_found (park_has_free),
      .first_onehot(park_free_vec),
      .first_index (park_free_id)
  );

  assign park_alloc      = new_to_park || head_to_park;
  assign park_alloc_vec  = park_alloc ? park_free_vec : '0;
  assign park_alloc_req  = new_to_park ? new_req : queue_head;
  assign park_alloc_wait = (new_to_park ? new_match : head_match) & ~table_free;

  cghn_rr_arb #(
      .N(PARK_DEPTH)
  ) u_park_arb (
      .clk          (clk),
      .rst_n        (rst_n),
      .arb_req      (park_ready),
      .arb_advance  (ar_from_park),
      .arb_gnt      (park_pick),
      .arb_gnt_index(park_pick_id)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      park_valid_q <= '0;
    end else if (park_alloc || ar_from_park) begin
      park_valid_q <= (park_valid_q & ~(ar_from_park ? park_pick : '0)) | park_alloc_vec;
    end
  end

  for (genvar i = 0; i < PARK_DEPTH; i++) begin : g_park
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        park_wait_q[i] <= '0;
      end else if (park_alloc_vec[i]) begin
        park_wait_q[i] <= park_alloc_wait;
      end else if (table_free != '0) begin
        park_wait_q[i] <= park_wait_q[i] & ~table_free;
      end
    end

    always_ff @(posedge clk) begin
      if (park_alloc_vec[i]) begin
        park_req_q[i] <= park_alloc_req;
      end
    end
  end

  // ==========================================================================
  // AR register
  // ==========================================================================

  // Parked reads are the oldest, then the queue, then a new read that
  // finds both empty.
  assign ar_free       = !ar_valid_q || axi_hn_arready;
  assign ar_from_park  = ar_free && (park_ready != '0);
  assign ar_from_queue = ar_free && (park_ready == '0) && queue_valid && !head_hazard;
  assign ar_load       = ar_from_park || ar_from_queue || new_to_ar || sf_direct;

  always_comb begin
    if (ar_from_park) begin
      ar_next = park_req_q[park_pick_id];
    end else if (ar_from_queue) begin
      ar_next = queue_head;
    end else if (new_to_ar) begin
      ar_next = new_req;
    end else begin
      ar_next = sf_mem_rd;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_valid_q <= 1'b0;
    end else if (ar_free) begin
      ar_valid_q <= ar_load;
    end
  end

  always_ff @(posedge clk) begin
    if (ar_load) begin
      ar_trk_q  <= ar_next.trk_idx;
      ar_addr_q <= line_to_addr(ar_next.line, soc_hn_instance);
    end
  end

  assign hn_axi_arvalid = ar_valid_q;
  assign hn_axi_arid    = ar_trk_q;
  assign hn_axi_araddr  = ar_addr_q;
  assign hn_axi_arlen   = 8'(AXI_LEN);
  assign hn_axi_arsize  = 3'(AXI_SIZE);
  assign hn_axi_arburst = AXI_BURST_INCR;

endmodule
