// ============================================================================
// cghn_slc_tracker.sv : slice transaction tracker, chains, locks and ops
// ============================================================================

module cghn_slc_tracker
  import cghn_slc_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,
    // Admission and write data
    input  logic                   ing_trk_adm_valid,
    input  adm_req_t               ing_trk_adm_req,
    output logic                   trk_ing_adm_ready,
    output trk_t                   trk_ing_adm_entry,
    input  logic                   ing_trk_wdone_valid,
    input  trk_t                   ing_trk_wdone_entry,
    input  logic                   ing_trk_wdone_full,
    // Tag pipeline
    input  logic       [BANKS-1:0] tag_bank_free,
    output logic                   trk_tag_op_valid,
    output tag_op_t                trk_tag_op,
    input  logic                   tag_trk_op_ready,
    input  logic                   tag_trk_lock_valid,
    input  set_t                   tag_trk_lock_set,
    output way_vec_t               trk_tag_lock_ways,
    input  logic                   tag_res_valid_s3,
    // Broadcast: the tracker keeps only the fields it acts on.
    /* verilator lint_off UNUSEDSIGNAL */
    input  tag_res_t               tag_res_s3,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                   trk_tag_walk_free,
    // Maintenance walk
    input  logic                   mnt_trk_hold_valid,
    input  set_t                   mnt_trk_hold_set,
    // Data array
    output logic                   trk_dat_fill_valid,
    output trk_t                   trk_dat_fill_entry,
    output set_t                   trk_dat_fill_set,
    output way_t                   trk_dat_fill_way,
    input  logic                   dat_trk_fill_ready,
    input  logic                   dat_trk_read_done_valid,
    input  trk_t                   dat_trk_read_done_entry,
    input  logic                   dat_trk_write_done_valid,
    input  trk_t                   dat_trk_write_done_entry,
    input  logic                   dat_wb_done_valid,
    input  wb_t                    dat_wb_done_slot,
    // Memory port
    input  logic                   mem_trk_rdone_valid,
    input  trk_t                   mem_trk_rdone_entry,
    input  resp_t                  mem_trk_rdone_resp,
    input  logic                   mem_trk_bdone_valid,
    input  trk_t                   mem_trk_bdone_entry,
    input  resp_t                  mem_trk_bdone_resp,
    // Response unit
    output trk_vec_t               trk_rsp_rvalid,
    output trk_vec_t               trk_rsp_bvalid,
    output rsp_info_t              trk_rsp_info            [TRK_DEPTH],
    input  logic                   rsp_trk_rdone_valid,
    input  trk_t                   rsp_trk_rdone_entry,
    input  logic                   rsp_trk_bdone_valid,
    input  trk_t                   rsp_trk_bdone_entry,
    // Syndrome log
    output logic                   trk_reg_log_valid,
    output log_entry_t             trk_reg_log_entry
);

  localparam int OP_W = $bits(tag_op_t);
  localparam int LOG_W = $bits(log_entry_t);

  // ==========================================================================
  // Entry view
  // ==========================================================================

  trk_vec_t   entry_live;
  trk_vec_t   entry_refused;
  trk_vec_t   entry_write;
  id_t        entry_id          [TRK_DEPTH];
  set_t       entry_set         [TRK_DEPTH];
  tag_t       entry_tag         [TRK_DEPTH];
  trk_vec_t   entry_line_tail;
  trk_vec_t   entry_id_tail;
  trk_vec_t   entry_rsp_sent;
  trk_vec_t   entry_lock;
  way_t       entry_way         [TRK_DEPTH];
  trk_vec_t   op_want;
  tag_op_t    op_payload        [TRK_DEPTH];
  trk_vec_t   fill_want;
  trk_vec_t   log_want;
  log_entry_t log_payload       [TRK_DEPTH];
  trk_vec_t   retire_want;

  // Read by the bound checker alone
  /* verilator lint_off UNUSEDSIGNAL */
  (* unused *)
  trk_vec_t   entry_line_wait;
  (* unused *)
  trk_t       entry_line_pred   [TRK_DEPTH];
  (* unused *)
  trk_vec_t   entry_id_wait;
  (* unused *)
  trk_t       entry_id_pred     [TRK_DEPTH];
  (* unused *)
  trk_vec_t   entry_issued;
  (* unused *)
  trk_vec_t   entry_fail_issued;
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // Event decode
  // ==========================================================================

  logic       res_request;
  logic       res_fail;
  trk_vec_t   wdone_vec;
  trk_vec_t   res_request_vec;
  trk_vec_t   res_fail_vec;
  trk_vec_t   read_done_vec;
  trk_vec_t   write_done_vec;
  trk_vec_t   mem_rdone_vec;
  trk_vec_t   mem_bdone_vec;
  trk_vec_t   rsp_rdone_vec;
  trk_vec_t   rsp_bdone_vec;

  assign res_request = tag_res_valid_s3 && (tag_res_s3.entry < ent_t'(TRK_DEPTH))
      && (tag_res_s3.kind inside {OP_READ, OP_WRITE_FULL, OP_WRITE_PART});
  assign res_fail = tag_res_valid_s3 && (tag_res_s3.entry < ent_t'(TRK_DEPTH))
      && (tag_res_s3.kind == OP_FILL_FAIL);

  always_comb begin
    for (int i = 0; i < TRK_DEPTH; i++) begin
      wdone_vec[i]       = ing_trk_wdone_valid && (ing_trk_wdone_entry == trk_t'(i));
      res_request_vec[i] = res_request && (trk_t'(tag_res_s3.entry) == trk_t'(i));
      res_fail_vec[i]    = res_fail && (trk_t'(tag_res_s3.entry) == trk_t'(i));
      read_done_vec[i]   = dat_trk_read_done_valid && (dat_trk_read_done_entry == trk_t'(i));
      write_done_vec[i]  = dat_trk_write_done_valid && (dat_trk_write_done_entry == trk_t'(i));
      mem_rdone_vec[i]   = mem_trk_rdone_valid && (mem_trk_rdone_entry == trk_t'(i));
      mem_bdone_vec[i]   = mem_trk_bdone_valid && (mem_trk_bdone_entry == trk_t'(i));
      rsp_rdone_vec[i]   = rsp_trk_rdone_valid && (rsp_trk_rdone_entry == trk_t'(i));
      rsp_bdone_vec[i]   = rsp_trk_bdone_valid && (rsp_trk_bdone_entry == trk_t'(i));
    end
  end

  // ==========================================================================
  // Retirement
  // ==========================================================================

  // One entry retires a cycle, so a waiter on the line compares one index.
  // Admission is one a cycle as well, so this keeps up.
  logic     retire_valid;
  trk_vec_t retire_grant;
  trk_t     retire_index;

  assign retire_valid = retire_want != '0;

  cghn_rr_arb #(
      .N(TRK_DEPTH)
  ) u_retire_pick (
      .clk          (clk),
      .rst_n        (rst_n),
      .arb_req      (retire_want),
      .arb_advance  (retire_valid),
      .arb_gnt      (retire_grant),
      .arb_gnt_index(retire_index)
  );

  // ==========================================================================
  // Admission
  // ==========================================================================

  trk_vec_t admit_onehot;
  logic     admit_line_wait;
  trk_t     admit_line_pred;
  logic     admit_id_wait;
  trk_t     admit_id_pred;
  trk_vec_t line_link;
  trk_vec_t id_link;

  cghn_slc_trk_admit u_admit (
      .clk              (clk),
      .rst_n            (rst_n),
      .ing_trk_adm_valid(ing_trk_adm_valid),
      .adm_write        (ing_trk_adm_req.write),
      .adm_id           (ing_trk_adm_req.id),
      .adm_set          (addr_set(ing_trk_adm_req.addr)),
      .adm_tag          (addr_tag(ing_trk_adm_req.addr)),
      .adm_refused      (ing_trk_adm_req.err != AXI_OKAY),
      .trk_ing_adm_ready(trk_ing_adm_ready),
      .trk_ing_adm_entry(trk_ing_adm_entry),
      .entry_live       (entry_live),
      .entry_refused    (entry_refused),
      .entry_write      (entry_write),
      .entry_id         (entry_id),
      .entry_set        (entry_set),
      .entry_tag        (entry_tag),
      .entry_line_tail  (entry_line_tail),
      .entry_id_tail    (entry_id_tail),
      .entry_rsp_sent   (entry_rsp_sent),
      .retire_grant     (retire_grant),
      .rsp_rdone_vec    (rsp_rdone_vec),
      .rsp_bdone_vec    (rsp_bdone_vec),
      .admit_onehot     (admit_onehot),
      .admit_line_wait  (admit_line_wait),
      .admit_line_pred  (admit_line_pred),
      .admit_id_wait    (admit_id_wait),
      .admit_id_pred    (admit_id_pred),
      .line_link        (line_link),
      .id_link          (id_link)
  );

  // ==========================================================================
  // Request entries
  // ==========================================================================

  trk_vec_t op_take;
  trk_vec_t fill_take;
  trk_vec_t log_take;
  logic     admit_walk_hold;

  // A request of a set that a walk holds waits until the walk leaves it.
  assign admit_walk_hold = mnt_trk_hold_valid && (ing_trk_adm_req.err == AXI_OKAY) && (addr_set(
      ing_trk_adm_req.addr
  ) == mnt_trk_hold_set);

  for (genvar i = 0; i < TRK_DEPTH; i++) begin : g_entry
    cghn_slc_trk_entry #(
        .ENTRY_INDEX(i)
    ) u_entry (
        .clk                (clk),
        .rst_n              (rst_n),
        .admit              (admit_onehot[i]),
        .admit_req          (ing_trk_adm_req),
        .admit_line_wait    (admit_line_wait),
        .admit_line_pred    (admit_line_pred),
        .admit_id_wait      (admit_id_wait),
        .admit_id_pred      (admit_id_pred),
        .admit_walk_hold    (admit_walk_hold),
        .walk_hold_valid    (mnt_trk_hold_valid),
        .line_link          (line_link[i]),
        .id_link            (id_link[i]),
        .retire_valid       (retire_valid),
        .retire_index       (retire_index),
        .retire_this        (retire_grant[i]),
        .wdone_hit          (wdone_vec[i]),
        .wdone_full         (ing_trk_wdone_full),
        .tag_bank_free      (tag_bank_free),
        .op_take            (op_take[i]),
        .res_request_hit    (res_request_vec[i]),
        .res_fail_hit       (res_fail_vec[i]),
        .res_hit            (tag_res_s3.hit),
        .res_alloc          (tag_res_s3.alloc),
        .res_way            (tag_res_s3.way),
        .read_done_hit      (read_done_vec[i]),
        .write_done_hit     (write_done_vec[i]),
        .mem_rdone_hit      (mem_rdone_vec[i]),
        .mem_rdone_error    (mem_trk_rdone_resp inside {AXI_SLVERR, AXI_DECERR}),
        .mem_bdone_hit      (mem_bdone_vec[i]),
        .mem_bdone_error    (mem_trk_bdone_resp inside {AXI_SLVERR, AXI_DECERR}),
        .rsp_rdone_hit      (rsp_rdone_vec[i]),
        .rsp_bdone_hit      (rsp_bdone_vec[i]),
        .rsp_trk_rdone_valid(rsp_trk_rdone_valid),
        .rsp_trk_rdone_entry(rsp_trk_rdone_entry),
        .rsp_trk_bdone_valid(rsp_trk_bdone_valid),
        .rsp_trk_bdone_entry(rsp_trk_bdone_entry),
        .fill_take          (fill_take[i]),
        .log_take           (log_take[i]),
        .entry_live         (entry_live[i]),
        .entry_refused      (entry_refused[i]),
        .entry_write        (entry_write[i]),
        .entry_id           (entry_id[i]),
        .entry_set          (entry_set[i]),
        .entry_tag          (entry_tag[i]),
        .entry_line_tail    (entry_line_tail[i]),
        .entry_line_wait    (entry_line_wait[i]),
        .entry_line_pred    (entry_line_pred[i]),
        .entry_id_tail      (entry_id_tail[i]),
        .entry_id_wait      (entry_id_wait[i]),
        .entry_id_pred      (entry_id_pred[i]),
        .entry_issued       (entry_issued[i]),
        .entry_fail_issued  (entry_fail_issued[i]),
        .entry_rsp_sent     (entry_rsp_sent[i]),
        .entry_lock         (entry_lock[i]),
        .entry_way          (entry_way[i]),
        .op_want            (op_want[i]),
        .op_payload         (op_payload[i]),
        .rsp_rvalid         (trk_rsp_rvalid[i]),
        .rsp_bvalid         (trk_rsp_bvalid[i]),
        .rsp_info           (trk_rsp_info[i]),
        .fill_want          (fill_want[i]),
        .log_want           (log_want[i]),
        .log_payload        (log_payload[i]),
        .retire_want        (retire_want[i])
    );
  end

  // ==========================================================================
  // Tag op pick
  // ==========================================================================

  // Round-robin over the entries whose bank may take an op in this cycle.
  // The pointer moves only on a transfer, so an entry that keeps asking is
  // served within one turn of the others that ask.
  trk_vec_t            op_grant;
  trk_t                op_index;
  logic     [OP_W-1:0] op_selected;
  logic                op_fire;

  cghn_rr_arb #(
      .N(TRK_DEPTH)
  ) u_op_pick (
      .clk          (clk),
      .rst_n        (rst_n),
      .arb_req      (op_want),
      .arb_advance  (op_fire),
      .arb_gnt      (op_grant),
      .arb_gnt_index(op_index)
  );

  always_comb begin
    op_selected = '0;
    for (int i = 0; i < TRK_DEPTH; i++) begin
      op_selected = op_selected | ({OP_W{op_grant[i]}} & OP_W'(op_payload[i]));
    end
  end

  always_comb begin
    trk_tag_op       = tag_op_t'(op_selected);
    trk_tag_op.entry = ent_t'(op_index);
  end

  assign trk_tag_op_valid = op_want != '0;
  assign op_fire          = trk_tag_op_valid && tag_trk_op_ready;
  assign op_take          = op_fire ? op_grant : '0;

  // ==========================================================================
  // Fill requests
  // ==========================================================================

  trk_vec_t fill_grant;
  trk_t     fill_index;
  logic     fill_load;
  set_t     fill_set;
  way_t     fill_way;

  assign fill_load = (fill_want != '0) && (!trk_dat_fill_valid || dat_trk_fill_ready);

  cghn_rr_arb #(
      .N(TRK_DEPTH)
  ) u_fill_pick (
      .clk          (clk),
      .rst_n        (rst_n),
      .arb_req      (fill_want),
      .arb_advance  (fill_load),
      .arb_gnt      (fill_grant),
      .arb_gnt_index(fill_index)
  );

  always_comb begin
    fill_set = '0;
    fill_way = '0;
    for (int i = 0; i < TRK_DEPTH; i++) begin
      fill_set = fill_set | (fill_grant[i] ? entry_set[i] : '0);
      fill_way = fill_way | (fill_grant[i] ? entry_way[i] : '0);
    end
  end

  assign fill_take = fill_load ? fill_grant : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_dat_fill_valid <= 1'b0;
    end else if (fill_load || dat_trk_fill_ready) begin
      trk_dat_fill_valid <= fill_load;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_dat_fill_entry <= '0;
      trk_dat_fill_set   <= '0;
      trk_dat_fill_way   <= '0;
    end else if (fill_load) begin
      trk_dat_fill_entry <= fill_index;
      trk_dat_fill_set   <= fill_set;
      trk_dat_fill_way   <= fill_way;
    end
  end

  // ==========================================================================
  // Syndrome log
  // ==========================================================================

  // The log takes an entry every cycle, so a pending entry leaves at once
  // unless two errors arrive together.
  trk_vec_t             log_grant;
  logic                 log_load;
  logic     [LOG_W-1:0] log_selected;

  /* verilator lint_off UNUSEDSIGNAL */
  (* unused *)
  trk_t                 log_index;
  /* verilator lint_on UNUSEDSIGNAL */

  assign log_load = log_want != '0;

  cghn_rr_arb #(
      .N(TRK_DEPTH)
  ) u_log_pick (
      .clk          (clk),
      .rst_n        (rst_n),
      .arb_req      (log_want),
      .arb_advance  (log_load),
      .arb_gnt      (log_grant),
      .arb_gnt_index(log_index)
  );

  always_comb begin
    log_selected = '0;
    for (int i = 0; i < TRK_DEPTH; i++) begin
      log_selected = log_selected | ({LOG_W{log_grant[i]}} & LOG_W'(log_payload[i]));
    end
  end

  assign log_take = log_load ? log_grant : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_reg_log_valid <= 1'b0;
    end else begin
      trk_reg_log_valid <= log_load;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_reg_log_entry <= '0;
    end else if (log_load) begin
      trk_reg_log_entry <= log_entry_t'(log_selected);
    end
  end

  // ==========================================================================
  // Walk entries
  // ==========================================================================

  logic                  walk_alloc;
  logic [WALK_DEPTH-1:0] walk_live;
  set_t                  walk_set   [WALK_DEPTH];
  way_t                  walk_way   [WALK_DEPTH];

  assign walk_alloc = tag_res_valid_s3 && (tag_res_s3.kind == OP_WALK) && tag_res_s3.victim_wb;

  cghn_slc_trk_walk u_walk (
      .clk              (clk),
      .rst_n            (rst_n),
      .walk_alloc       (walk_alloc),
      .walk_alloc_set   (tag_res_s3.set),
      .walk_alloc_way   (tag_res_s3.way),
      .walk_alloc_slot  (tag_res_s3.wb_slot),
      .dat_wb_done_valid(dat_wb_done_valid),
      .dat_wb_done_slot (dat_wb_done_slot),
      .trk_tag_walk_free(trk_tag_walk_free),
      .walk_live        (walk_live),
      .walk_set         (walk_set),
      .walk_way         (walk_way)
  );

  // ==========================================================================
  // Lock CAM
  // ==========================================================================

  ent_vec_t holder_lock;
  set_t     holder_set  [ENT_DEPTH];
  way_t     holder_way  [ENT_DEPTH];

  always_comb begin
    for (int i = 0; i < TRK_DEPTH; i++) begin
      holder_lock[i] = entry_live[i] && entry_lock[i];
      holder_set[i]  = entry_set[i];
      holder_way[i]  = entry_way[i];
    end
    for (int w = 0; w < WALK_DEPTH; w++) begin
      holder_lock[TRK_DEPTH+w] = walk_live[w];
      holder_set[TRK_DEPTH+w]  = walk_set[w];
      holder_way[TRK_DEPTH+w]  = walk_way[w];
    end
  end

  cghn_slc_trk_lock u_lock (
      .tag_trk_lock_valid(tag_trk_lock_valid),
      .tag_trk_lock_set  (tag_trk_lock_set),
      .holder_lock       (holder_lock),
      .holder_set        (holder_set),
      .holder_way        (holder_way),
      .trk_tag_lock_ways (trk_tag_lock_ways)
  );

endmodule
