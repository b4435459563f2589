// ============================================================================
// cghn_ingress_props.sv : transaction ID in-use properties
// ============================================================================

module cghn_ingress_props
  import cghn_pkg::*;
(
    input logic     clk,
    input logic     rst_n,
    input cl_vec_t  fen_all_active,
    input cl_vec_t  id_set_valid_s1,
    input txid_t    id_set_txn_s1         [N_CLUSTERS],
    input cl_vec_t  rsp_ing_rsp_free_valid,
    input txid_t    rsp_ing_rsp_free_txn  [N_CLUSTERS],
    input cl_vec_t  rsp_ing_dat_free_valid,
    input txid_t    rsp_ing_dat_free_txn  [N_CLUSTERS],
    input cl_vec_t  err_lost_s1,
    input ing_err_t err_s1                [N_CLUSTERS]
);

  logic    first_q;
  cl_vec_t watch_set;
  cl_vec_t watch_free;
  cl_vec_t watch_live_q;
  txid_t   watch_txn;


  // ==========================================================================
  // Environment
  // ==========================================================================

  initial first_q = 1'b1;

  always_ff @(posedge clk) begin
    first_q <= 1'b0;
  end

  always_comb begin
    assume (rst_n == !first_q);
  end

  // Unreset and never loaded, so the solver picks it once for the whole run
  always_ff @(posedge clk) begin
    watch_txn <= watch_txn;
  end

  // ==========================================================================
  // Watched ID of each cluster
  // ==========================================================================

  // Live from its admission until a response frees it or the cluster leaves
  for (genvar c = 0; c < N_CLUSTERS; c++) begin : g_watch
    assign watch_set[c] = id_set_valid_s1[c] && (id_set_txn_s1[c] == watch_txn);
    assign watch_free[c] = (rsp_ing_rsp_free_valid[c] && (rsp_ing_rsp_free_txn[c] == watch_txn))
                        || (rsp_ing_dat_free_valid[c] && (rsp_ing_dat_free_txn[c] == watch_txn));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        watch_live_q[c] <= 1'b0;
      end else if (!fen_all_active[c]) begin
        watch_live_q[c] <= 1'b0;
      end else if (watch_set[c] || watch_free[c]) begin
        watch_live_q[c] <= watch_set[c];
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  always_comb begin
    if (rst_n) begin
      assert ((watch_set & watch_live_q) == '0);
      for (int c = 0; c < N_CLUSTERS; c++) begin
        assert (!err_lost_s1[c] || (err_s1[c].err == ERR_NO_CREDIT));
      end
    end
  end

endmodule

bind cghn_ingress cghn_ingress_props u_cghn_ingress_props (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .fen_all_active        (fen_all_active),
    .id_set_valid_s1       (id_set_valid_s1),
    .id_set_txn_s1         (id_set_txn_s1),
    .rsp_ing_rsp_free_valid(rsp_ing_rsp_free_valid),
    .rsp_ing_rsp_free_txn  (rsp_ing_rsp_free_txn),
    .rsp_ing_dat_free_valid(rsp_ing_dat_free_valid),
    .rsp_ing_dat_free_txn  (rsp_ing_dat_free_txn),
    .err_lost_s1           (err_lost_s1),
    .err_s1                (err_s1)
);
