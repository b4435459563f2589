// ============================================================================
// cghn_ing_idtable.sv : transaction IDs in use for one cluster
// ============================================================================

module cghn_ing_idtable
  import cghn_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  fen_ing_active,
    input  txid_t                 ing_lookup_txn_s1,
    output logic                  ing_lookup_in_use_s1,
    input  logic                  ing_set_valid_s1,
    input  txid_t                 ing_set_txn_s1,
    input  logic                  rsp_ing_rsp_free_valid,
    input  txid_t                 rsp_ing_rsp_free_txn,
    input  logic                  rsp_ing_dat_free_valid,
    input  txid_t                 rsp_ing_dat_free_txn,
    output logic  [2**TXID_W-1:0] ing_in_use_q
);

  localparam int unsigned IDS = 2 ** TXID_W;

  logic [IDS-1:0] set_mask;
  logic [IDS-1:0] free_mask;

  assign set_mask = ing_set_valid_s1 ? (IDS'(1) << ing_set_txn_s1) : '0;
  assign free_mask = (rsp_ing_rsp_free_valid ? (IDS'(1) << rsp_ing_rsp_free_txn) : '0)
                   | (rsp_ing_dat_free_valid ? (IDS'(1) << rsp_ing_dat_free_txn) : '0);

  // Every ID is free while the cluster is out of coherency, because it has
  // no live transaction left when it joins again.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_in_use_q <= '0;
    end else if (!fen_ing_active) begin
      ing_in_use_q <= '0;
    end else begin
      ing_in_use_q <= (ing_in_use_q & ~free_mask) | set_mask;
    end
  end

  assign ing_lookup_in_use_s1 = ing_in_use_q[ing_lookup_txn_s1];

endmodule
