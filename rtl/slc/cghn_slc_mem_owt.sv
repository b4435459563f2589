// ============================================================================
// cghn_slc_mem_owt.sv : outstanding-write table and write responses
// ============================================================================

module cghn_slc_mem_owt
  import cghn_slc_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    input  inst_t                      soc_slc_instance,
    input  logic                       tag_res_valid_s3,
    // The table takes the line, entry, slot and write kind of a result.
    /* verilator lint_off UNUSEDSIGNAL */
    input  tag_res_t                   tag_res_s3,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                       dat_wb_done_valid,
    input  wb_t                        dat_wb_done_slot,
    input  logic                       aw_take_valid,
    input  owt_t                       aw_take_id,
    input  logic                       mem_slc_bvalid,
    output logic                       slc_mem_bready,
    // AWID sets only the table index bits, so BID carries no others.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic       [ MEM_ID_W-1:0] mem_slc_bid,
    /* verilator lint_on UNUSEDSIGNAL */
    input  resp_t                      mem_slc_bresp,
    output logic       [OWT_DEPTH-1:0] table_valid,
    output logic       [OWT_DEPTH-1:0] table_free,
    output logic       [OWT_DEPTH-1:0] table_aw_eligible,
    output tag_t                       table_tag          [OWT_DEPTH],
    output set_t                       table_set          [OWT_DEPTH],
    output logic       [OWT_DEPTH-1:0] table_to_slot,
    output trk_t                       table_index        [OWT_DEPTH],
    output logic                       mem_trk_bdone_valid,
    output trk_t                       mem_trk_bdone_entry,
    output resp_t                      mem_trk_bdone_resp,
    output logic                       mem_tag_owt_free,
    output logic                       mem_mnt_walk_bdone,
    output logic                       mem_reg_log_valid,
    output log_entry_t                 mem_reg_log_entry
);

  typedef logic [OWT_DEPTH-1:0] owt_vec_t;

  // Entries
  owt_vec_t valid_q;
  owt_vec_t sent_q;
  owt_vec_t ready_q;
  owt_vec_t to_slot_q;
  owt_vec_t walk_q;
  owt_vec_t wait_q        [OWT_DEPTH];
  tag_t     tag_q         [OWT_DEPTH];
  set_t     set_q         [OWT_DEPTH];
  trk_t     index_q       [OWT_DEPTH];

  // Allocation
  logic     alloc_fire;
  logic     alloc_to_slot;
  tag_t     alloc_tag;
  trk_t     alloc_index;
  owt_vec_t free_onehot;
  owt_vec_t alloc_vec;
  owt_vec_t alloc_match;
  owt_vec_t alloc_wait;
  owt_vec_t take_vec;
  owt_vec_t done_vec;
  // Only the one-hot pick is needed
  /* verilator lint_off UNUSEDSIGNAL */
  (* unused *)owt_t     free_index;
  (* unused *)logic     free_found;
  /* verilator lint_on UNUSEDSIGNAL */

  // Write responses
  logic     bready_q;
  logic     b_valid_q;
  owt_t     b_id_q;
  logic     b_error_q;

  // ==========================================================================
  // Allocation
  // ==========================================================================

  // The tag pipeline holds a credit for every entry, so a result that writes
  // always finds one free. A victim or walk line waits for its slot to fill,
  // a request write has its data in the line buffer already.
  assign alloc_fire = tag_res_valid_s3 && (tag_res_s3.victim_wb || tag_res_s3.mem_write);
  assign alloc_to_slot = tag_res_s3.victim_wb;
  assign alloc_tag = tag_res_s3.victim_wb ? tag_res_s3.victim_tag : tag_res_s3.tag;
  assign alloc_index = tag_res_s3.victim_wb ? trk_t'(tag_res_s3.wb_slot) : trk_t'(tag_res_s3.entry);

  cghn_first_one #(
      .N(OWT_DEPTH)
  ) u_free (
      .first_vector(~valid_q),
      .first_found (free_found),
      .first_onehot(free_onehot),
      .first_index (free_index)
  );

  assign alloc_vec = alloc_fire ? free_onehot : '0;
  assign take_vec  = aw_take_valid ? owt_vec_t'(1) << aw_take_id : '0;

  // A new write waits for every older write of its line. One whose response
  // is taken in this cycle is already done.
  for (genvar i = 0; i < OWT_DEPTH; i++) begin : g_alloc_match
    assign alloc_match[i] = valid_q[i] && (tag_q[i] == alloc_tag) && (set_q[i] == tag_res_s3.set);
    assign done_vec[i]    = dat_wb_done_valid && valid_q[i] && to_slot_q[i]
        && (index_q[i] == trk_t'(dat_wb_done_slot));
  end

  assign alloc_wait = alloc_match & ~table_free;

  // ==========================================================================
  // Entries
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else if (alloc_fire || b_valid_q) begin
      valid_q <= (valid_q & ~table_free) | alloc_vec;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sent_q <= '0;
    end else if (alloc_fire || aw_take_valid) begin
      sent_q <= (sent_q & ~alloc_vec) | take_vec;
    end
  end

  // A slot is filled once per victim, so a done that meets an older entry of
  // the same slot, whose data has long left, changes nothing.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= '0;
    end else if (alloc_fire || dat_wb_done_valid) begin
      ready_q <= (ready_q & ~alloc_vec) | (alloc_to_slot ? '0 : alloc_vec) | done_vec;
    end
  end

  for (genvar i = 0; i < OWT_DEPTH; i++) begin : g_entry
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wait_q[i] <= '0;
      end else if (alloc_vec[i]) begin
        wait_q[i] <= alloc_wait;
      end else if (b_valid_q) begin
        wait_q[i] <= wait_q[i] & ~table_free;
      end
    end

    always_ff @(posedge clk) begin
      if (alloc_vec[i]) begin
        to_slot_q[i] <= alloc_to_slot;
        walk_q[i]    <= tag_res_s3.kind == OP_WALK;
        tag_q[i]     <= alloc_tag;
        set_q[i]     <= tag_res_s3.set;
        index_q[i]   <= alloc_index;
      end
    end

    assign table_aw_eligible[i] = valid_q[i] && !sent_q[i] && ready_q[i] && (wait_q[i] == '0);
  end

  assign table_valid   = valid_q;
  assign table_tag     = tag_q;
  assign table_set     = set_q;
  assign table_to_slot = to_slot_q;
  assign table_index   = index_q;

  // ==========================================================================
  // Write responses
  // ==========================================================================

  // Every response is taken at once, so bready is high from reset release
  // and the response is registered before it reaches the table.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bready_q <= 1'b0;
    end else begin
      bready_q <= 1'b1;
    end
  end

  assign slc_mem_bready = bready_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_valid_q <= 1'b0;
    end else begin
      b_valid_q <= mem_slc_bvalid && bready_q;
    end
  end

  // Every response but OKAY counts as an error.
  always_ff @(posedge clk) begin
    if (mem_slc_bvalid && bready_q) begin
      b_id_q    <= owt_t'(mem_slc_bid);
      b_error_q <= mem_slc_bresp != AXI_OKAY;
    end
  end

  assign table_free          = b_valid_q ? owt_vec_t'(1) << b_id_q : '0;
  assign mem_tag_owt_free    = b_valid_q;
  assign mem_mnt_walk_bdone  = b_valid_q && walk_q[b_id_q];

  assign mem_trk_bdone_valid = b_valid_q && !to_slot_q[b_id_q];
  assign mem_trk_bdone_entry = index_q[b_id_q];
  assign mem_trk_bdone_resp  = b_error_q ? AXI_SLVERR : AXI_OKAY;

  // A write-back has no requester left, so its error goes to the log.
  assign mem_reg_log_valid   = b_valid_q && to_slot_q[b_id_q] && b_error_q;

  always_comb begin
    mem_reg_log_entry       = '0;
    mem_reg_log_entry.cause = CAUSE_WRITEBACK;
    mem_reg_log_entry.addr  = line_addr(tag_q[b_id_q], set_q[b_id_q], soc_slc_instance);
  end

endmodule
