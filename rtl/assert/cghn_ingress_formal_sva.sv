// ============================================================================
// cghn_ingress_formal_sva.sv : ingress transaction ID properties
// ============================================================================

// The disable iff in these checkers samples the asynchronous reset.
/* verilator lint_off SYNCASYNCNET */

module cghn_ingress_formal_sva
  import cghn_pkg::*;
(
    input logic    clk,
    input logic    rst_n,
    input cl_vec_t fen_all_active,
    input cl_vec_t id_set_valid_s1,
    input txid_t   id_set_txn_s1         [N_CLUSTERS],
    input cl_vec_t rsp_ing_rsp_free_valid,
    input txid_t   rsp_ing_rsp_free_txn  [N_CLUSTERS],
    input cl_vec_t rsp_ing_dat_free_valid,
    input txid_t   rsp_ing_dat_free_txn  [N_CLUSTERS]
);

  localparam int unsigned IDS = 2 ** TXID_W;

  // Live from admission until a response frees it or the cluster leaves
  for (genvar c = 0; c < N_CLUSTERS; c++) begin : g_cluster
    logic [IDS-1:0] live_q;
    logic [IDS-1:0] set_mask;
    logic [IDS-1:0] free_mask;

    assign set_mask = id_set_valid_s1[c] ? (IDS'(1) << id_set_txn_s1[c]) : '0;
    assign free_mask = (rsp_ing_rsp_free_valid[c] ? (IDS'(1) << rsp_ing_rsp_free_txn[c]) : '0)
                     | (rsp_ing_dat_free_valid[c] ? (IDS'(1) << rsp_ing_dat_free_txn[c]) : '0);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        live_q <= '0;
      end else if (!fen_all_active[c]) begin
        live_q <= '0;
      end else begin
        live_q <= (live_q & ~free_mask) | set_mask;
      end
    end

    assert property (@(posedge clk) disable iff (!rst_n) (set_mask & live_q) == '0)
    else $error("cghn_ingress: cluster %0d admitted an ID in use", c);
  end

endmodule

/* verilator lint_on SYNCASYNCNET */
