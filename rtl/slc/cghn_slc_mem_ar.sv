// ============================================================================
// cghn_slc_mem_ar.sv : read queue, write-order park and AR register
// ============================================================================

module cghn_slc_mem_ar
  import cghn_slc_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst_n,
    input  inst_t                    soc_slc_instance,
    input  logic                     tag_res_valid_s3,
    // A read takes the entry and line of a result.
    /* verilator lint_off UNUSEDSIGNAL */
    input  tag_res_t                 tag_res_s3,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic     [OWT_DEPTH-1:0] table_valid,
    input  logic     [OWT_DEPTH-1:0] table_free,
    input  tag_t                     table_tag       [OWT_DEPTH],
    input  set_t                     table_set       [OWT_DEPTH],
    output logic                     slc_mem_arvalid,
    input  logic                     mem_slc_arready,
    output logic     [ MEM_ID_W-1:0] slc_mem_arid,
    output addr_t                    slc_mem_araddr,
    output logic     [          7:0] slc_mem_arlen,
    output logic     [          2:0] slc_mem_arsize,
    output logic     [          1:0] slc_mem_arburst
);

  localparam int unsigned PARK_DEPTH = OWT_DEPTH;
  localparam int unsigned PARK_W = $clog2(PARK_DEPTH);
  localparam logic [7:0] AXI_LEN_LINE = 8'd1;

  typedef logic [OWT_DEPTH-1:0] owt_vec_t;
  typedef logic [PARK_DEPTH-1:0] park_vec_t;
  typedef logic [PARK_W-1:0] park_t;

  typedef struct packed {
    trk_t entry;
    tag_t tag;
    set_t set;
  } read_t;

  localparam int unsigned READ_W = $bits(read_t);

  // New read of this cycle
  logic                                new_valid;
  read_t                               new_read;
  owt_vec_t                            new_match;
  owt_vec_t                            new_wait;
  logic                                new_to_ar;
  logic                                new_to_queue;

  // Wait masks, one per tracker entry
  owt_vec_t                            wait_q           [ TRK_DEPTH];

  // Queue
  logic                                queue_valid;
  logic                                queue_pop;
  logic      [             READ_W-1:0] queue_word;
  read_t                               queue_head;
  owt_vec_t                            head_wait;
  logic                                head_blocked;
  logic                                head_to_park;
  // The queue holds one read per tracker entry, so it is never full; the
  // checker watches push_ready.
  /* verilator lint_off UNUSEDSIGNAL */
  (* unused *)logic                                queue_push_ready;
  (* unused *)logic      [$clog2(TRK_DEPTH+1)-1:0] queue_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Park
  park_vec_t                           park_valid_q;
  read_t                               park_read_q      [PARK_DEPTH];
  owt_vec_t                            park_wait_q      [PARK_DEPTH];
  park_vec_t                           park_older_q     [PARK_DEPTH];
  park_vec_t                           park_ready;
  park_vec_t                           park_oldest;
  park_t                               park_pick;
  park_vec_t                           park_free_onehot;
  logic                                park_has_free;
  park_vec_t                           park_alloc_vec;
  park_vec_t                           park_take_vec;
  // Only the one-hot pick is needed
  /* verilator lint_off UNUSEDSIGNAL */
  (* unused *)park_t                               park_free_index;
  /* verilator lint_on UNUSEDSIGNAL */

  // AR register
  logic                                ar_valid_q;
  trk_t                                ar_entry_q;
  addr_t                               ar_addr_q;
  logic                                ar_free;
  logic                                ar_from_park;
  logic                                ar_from_queue;
  logic                                ar_load;
  read_t                               ar_next;

  // ==========================================================================
  // New read
  // ==========================================================================

  // The read waits for every write of its line now in the table, except one
  // whose response is taken in this cycle.
  assign new_valid      = tag_res_valid_s3 && tag_res_s3.mem_read;
  assign new_read.entry = trk_t'(tag_res_s3.entry);
  assign new_read.tag   = tag_res_s3.tag;
  assign new_read.set   = tag_res_s3.set;

  for (genvar i = 0; i < OWT_DEPTH; i++) begin : g_new_match
    assign new_match[i] = table_valid[i] && (table_tag[i] == new_read.tag)
        && (table_set[i] == new_read.set);
  end

  assign new_wait = new_match & ~table_free;

  // A read with nothing older waiting and no write ahead of it loads the AR
  // register in its result cycle.
  assign new_to_ar = new_valid && (new_wait == '0) && ar_free && (park_ready == '0) && !queue_valid;
  assign new_to_queue = new_valid && !new_to_ar;

  for (genvar e = 0; e < TRK_DEPTH; e++) begin : g_wait
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wait_q[e] <= '0;
      end else if (new_to_queue && (new_read.entry == trk_t'(e))) begin
        wait_q[e] <= new_wait;
      end else if (table_free != '0) begin
        wait_q[e] <= wait_q[e] & ~table_free;
      end
    end
  end

  // ==========================================================================
  // Queue
  // ==========================================================================

  cghn_fifo #(
      .DEPTH(TRK_DEPTH),
      .WIDTH(READ_W)
  ) u_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(new_to_queue),
      .push_ready(queue_push_ready),
      .push_data (new_read),
      .pop_valid (queue_valid),
      .pop_ready (queue_pop),
      .pop_data  (queue_word),
      .count     (queue_count)
  );

  assign queue_head   = queue_word;
  assign head_wait    = wait_q[queue_head.entry];
  assign head_blocked = head_wait != '0;

  // A head behind a write steps aside into the park, so that reads of other
  // lines keep flowing. With the park full it holds the queue.
  assign head_to_park = queue_valid && head_blocked && park_has_free;
  assign queue_pop    = ar_from_queue || head_to_park;

  // ==========================================================================
  // Park
  // ==========================================================================

  // Parked reads are older than every queued read. Among them the oldest
  // ready one goes first, by an age matrix.
  for (genvar i = 0; i < PARK_DEPTH; i++) begin : g_park_ready
    park_vec_t older_ready;

    assign park_ready[i] = park_valid_q[i] && (park_wait_q[i] == '0);

    for (genvar j = 0; j < PARK_DEPTH; j++) begin : g_older
      assign older_ready[j] = park_ready[j] && park_older_q[j][i];
    end

    assign park_oldest[i] = park_ready[i] && (older_ready == '0);
  end

  always_comb begin
    park_pick = '0;
    for (int unsigned i = 0; i < PARK_DEPTH; i++) begin
      if (park_oldest[i]) begin
        park_pick = park_pick | park_t'(i);
      end
    end
  end

  cghn_first_one #(
      .N(PARK_DEPTH)
  ) u_park_free (
      .first_vector(~park_valid_q),
      .first_found (park_has_free),
      .first_onehot(park_free_onehot),
      .first_index (park_free_index)
  );

  assign park_alloc_vec = head_to_park ? park_free_onehot : '0;
  assign park_take_vec  = ar_from_park ? park_oldest : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      park_valid_q <= '0;
    end else if (head_to_park || ar_from_park) begin
      park_valid_q <= (park_valid_q & ~park_take_vec) | park_alloc_vec;
    end
  end

  for (genvar i = 0; i < PARK_DEPTH; i++) begin : g_park
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        park_wait_q[i] <= '0;
      end else if (park_alloc_vec[i]) begin
        park_wait_q[i] <= head_wait & ~table_free;
      end else if (table_free != '0) begin
        park_wait_q[i] <= park_wait_q[i] & ~table_free;
      end
    end

    // A new read is younger than every read parked before it.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        park_older_q[i] <= '0;
      end else if (park_alloc_vec[i]) begin
        park_older_q[i] <= '0;
      end else if (head_to_park) begin
        park_older_q[i] <= park_older_q[i] | park_alloc_vec;
      end
    end

    always_ff @(posedge clk) begin
      if (park_alloc_vec[i]) begin
        park_read_q[i] <= queue_head;
      end
    end
  end

  // ==========================================================================
  // AR register
  // ==========================================================================

  assign ar_free       = !ar_valid_q || mem_slc_arready;
  assign ar_from_park  = ar_free && (park_ready != '0);
  assign ar_from_queue = ar_free && (park_ready == '0) && queue_valid && !head_blocked;
  assign ar_load       = ar_from_park || ar_from_queue || new_to_ar;

  always_comb begin
    if (ar_from_park) begin
      ar_next = park_read_q[park_pick];
    end else if (ar_from_queue) begin
      ar_next = queue_head;
    end else begin
      ar_next = new_read;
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
      ar_entry_q <= ar_next.entry;
      ar_addr_q  <= line_addr(ar_next.tag, ar_next.set, soc_slc_instance);
    end
  end

  assign slc_mem_arvalid = ar_valid_q;
  assign slc_mem_arid    = MEM_ID_W'(ar_entry_q);
  assign slc_mem_araddr  = ar_addr_q;
  assign slc_mem_arlen   = AXI_LEN_LINE;
  assign slc_mem_arsize  = AXI_SIZE_32;
  assign slc_mem_arburst = AXI_BURST_INCR;

endmodule
