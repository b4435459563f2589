// ============================================================================
// cghn_slc_tracker_shadow_order.svh : tracker handshakes and ID order shadow
// ============================================================================

// Included in the body of a checker bound to cghn_slc_tracker. It reads the
// ports of that module by name, and the fields of the tag result as
// tag_res_kind, tag_res_entry and so on.

  // Handshakes
  logic     admit_fire;
  trk_vec_t admit_vec;
  set_t     admit_set;
  logic     res_request_any;
  logic     res_request;
  trk_t     res_entry;
  logic     walk_alloc;
  trk_vec_t rdone_vec;
  trk_vec_t bdone_vec;
  trk_vec_t admit_older;

  // Requests in admission order
  trk_vec_t pending_q;
  trk_vec_t write_q;
  id_t      id_q            [TRK_DEPTH];
  trk_vec_t older_q         [TRK_DEPTH];
  set_t     set_q           [TRK_DEPTH];

  assign admit_fire = ing_trk_adm_valid && trk_ing_adm_ready;
  assign admit_vec = admit_fire ? trk_vec_t'(1) << trk_ing_adm_entry : '0;
  assign admit_set = addr_set(ing_trk_adm_req.addr);
  // A request result is taken only when it names a tracker entry. The proof
  // assumes that every one does, on res_request_any.
  assign res_request_any = tag_res_valid_s3
      && (tag_res_kind inside {OP_READ, OP_WRITE_FULL, OP_WRITE_PART});
  assign res_request = res_request_any && (tag_res_entry < ent_t'(TRK_DEPTH));
  assign res_entry = trk_t'(tag_res_entry);
  assign walk_alloc = tag_res_valid_s3 && (tag_res_kind == OP_WALK) && tag_res_victim_wb;
  assign rdone_vec = rsp_trk_rdone_valid ? trk_vec_t'(1) << rsp_trk_rdone_entry : '0;
  assign bdone_vec = rsp_trk_bdone_valid ? trk_vec_t'(1) << rsp_trk_bdone_entry : '0;

  // Older requests of the same ID and direction still without a response
  for (genvar e = 0; e < TRK_DEPTH; e++) begin : g_admit_older
    assign admit_older[e] = pending_q[e] && (write_q[e] == ing_trk_adm_req.write)
        && (id_q[e] == ing_trk_adm_req.id)
        && !(ing_trk_adm_req.write ? bdone_vec[e] : rdone_vec[e]);
  end

  // ==========================================================================
  // Requests in admission order
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= '0;
    end else begin
      pending_q <= (pending_q & ~rdone_vec & ~bdone_vec) | admit_vec;
    end
  end

  for (genvar e = 0; e < TRK_DEPTH; e++) begin : g_order
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        older_q[e] <= '0;
      end else if (admit_vec[e]) begin
        older_q[e] <= admit_older;
      end else begin
        older_q[e] <= older_q[e] & ~(write_q[e] ? bdone_vec : rdone_vec);
      end
    end

    always_ff @(posedge clk) begin
      if (admit_vec[e]) begin
        write_q[e] <= ing_trk_adm_req.write;
        id_q[e]    <= ing_trk_adm_req.id;
        set_q[e]   <= admit_set;
      end
    end
  end
