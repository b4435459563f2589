// ============================================================================
// cghn_slc_mem_formal_sva.sv : memory port order and delivery properties
// ============================================================================

module cghn_slc_mem_formal_sva
  import cghn_slc_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    input logic                       tag_res_valid_s3,
    // The checker reads the line, entry, slot, kind and memory ops of a result.
    /* verilator lint_off UNUSEDSIGNAL */
    input tag_res_t                   tag_res_s3,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                       dat_wb_done_valid,
    input wb_t                        dat_wb_done_slot,
    input logic                       mem_lbf_rbeat_valid,
    input trk_t                       mem_lbf_rbeat_entry,
    input logic                       mem_lbf_rbeat_half,
    input data_t                      mem_lbf_rbeat_data,
    input logic                       mem_lbf_wbeat_slot,
    input trk_t                       mem_lbf_wbeat_index,
    input logic                       mem_lbf_wbeat_half,
    input data_t                      lbf_mem_wbeat_data,
    input strb_t                      lbf_mem_wbeat_strb,
    input logic                       mem_trk_rdone_valid,
    input trk_t                       mem_trk_rdone_entry,
    input resp_t                      mem_trk_rdone_resp,
    input logic                       mem_trk_bdone_valid,
    input trk_t                       mem_trk_bdone_entry,
    input resp_t                      mem_trk_bdone_resp,
    input logic                       mem_mnt_walk_bdone,
    input logic                       mem_reg_log_valid,
    // Only the cause and line of a log entry and the index bits of the IDs
    // are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input log_entry_t                 mem_reg_log_entry,
    input addr_t                      slc_mem_araddr,
    input logic       [ MEM_ID_W-1:0] slc_mem_arid,
    input logic       [ MEM_ID_W-1:0] mem_slc_rid,
    input logic       [ MEM_ID_W-1:0] slc_mem_awid,
    input logic       [ MEM_ID_W-1:0] mem_slc_bid,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                       slc_mem_arvalid,
    input logic                       mem_slc_arready,
    input logic                       mem_slc_rvalid,
    input logic                       slc_mem_rready,
    input data_t                      mem_slc_rdata,
    input resp_t                      mem_slc_rresp,
    input logic                       mem_slc_rlast,
    input logic                       slc_mem_awvalid,
    input logic                       mem_slc_awready,
    input logic                       slc_mem_wvalid,
    input data_t                      slc_mem_wdata,
    input strb_t                      slc_mem_wstrb,
    input logic                       slc_mem_wlast,
    input logic                       mem_slc_bvalid,
    input logic                       slc_mem_bready,
    input resp_t                      mem_slc_bresp,
    input logic       [OWT_DEPTH-1:0] table_alloc,
    input logic                       wbeat_load
);

  // The disable iff samples the asynchronous reset, not a flop input.
  /* verilator lint_off SYNCASYNCNET */

  `include "cghn_slc_mem_shadow_owt.svh"
  `include "cghn_slc_mem_shadow_order.svh"

  localparam int unsigned WAIT_W = $clog2(OWT_DEPTH + 2);

  // The round-robin pick loads an eligible write within OWT_DEPTH free
  // cycles of the AW register. One more is allowed because the B is
  // registered before it clears the table's wait masks.
  localparam int unsigned AW_BOUND = OWT_DEPTH + 1;

  // AW register free cycles that an eligible write spends off the bus
  logic [WAIT_W-1:0] owt_wait_q[OWT_DEPTH];

  for (genvar i = 0; i < OWT_DEPTH; i++) begin : g_wait
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        owt_wait_q[i] <= '0;
      end else if (!owt_eligible[i] || (slc_mem_awvalid && (aw_id == owt_t'(i)))) begin
        owt_wait_q[i] <= '0;
      end else if ((!slc_mem_awvalid || mem_slc_awready) && (owt_wait_q[i] <= WAIT_W'(AW_BOUND))) begin
        owt_wait_q[i] <= owt_wait_q[i] + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Reads
  // ==========================================================================

  assert property (@(posedge clk) disable iff (!rst_n) ar_fire |-> ar_line == read_line_q[ar_entry])
  else $error("cghn_slc_mem: AR for another line than its read");

  assert property (@(posedge clk) disable iff (!rst_n) mem_lbf_rbeat_valid == r_fire_q)
  else $error("cghn_slc_mem: R beat lost or added on its way to the line buffer");

  assert property (@(posedge clk) disable iff (!rst_n)
    r_fire_q |-> (mem_lbf_rbeat_entry == r_entry_q) && (mem_lbf_rbeat_half == r_last_q)
        && (mem_lbf_rbeat_data === r_data_q))
  else $error("cghn_slc_mem: R beat written to the wrong entry, half or data");

  assert property (@(posedge clk) disable iff (!rst_n)
    mem_trk_rdone_valid == (r_fire_q && r_last_q))
  else $error("cghn_slc_mem: read done without its last beat, or lost");

  assert property (@(posedge clk) disable iff (!rst_n)
    mem_trk_rdone_valid |-> (mem_trk_rdone_entry == r_entry_q)
        && (mem_trk_rdone_resp == (r_error_q ? AXI_SLVERR : AXI_OKAY)))
  else $error("cghn_slc_mem: read done for the wrong entry or with the wrong response");

  // ==========================================================================
  // Writes
  // ==========================================================================

  for (genvar i = 0; i < OWT_DEPTH; i++) begin : g_bound
    assert property (@(posedge clk) disable iff (!rst_n) owt_wait_q[i] <= WAIT_W'(AW_BOUND))
    else $error("cghn_slc_mem: eligible write %0d not on AW within %0d free cycles", i, AW_BOUND);
  end

  assert property (@(posedge clk) disable iff (!rst_n) aw_owed_q |-> slc_mem_awvalid)
  else $error("cghn_slc_mem: AW register idle while a write may go");

  assert property (@(posedge clk) disable iff (!rst_n)
    wbeat_load |-> (load_count_q != '0) || aw_new)
  else $error("cghn_slc_mem: W beat loaded without an AW");

  assert property (@(posedge clk) disable iff (!rst_n)
    wbeat_load |-> (mem_lbf_wbeat_slot == load_source.to_slot)
        && (mem_lbf_wbeat_index == load_source.index) && (mem_lbf_wbeat_half == load_beat_q))
  else $error("cghn_slc_mem: W beat read from a source out of AW order");

  assert property (@(posedge clk) disable iff (!rst_n)
    slc_mem_wvalid |-> (slc_mem_wdata === wreg_data_q) && (slc_mem_wstrb === wreg_strb_q)
        && (slc_mem_wlast == wreg_last_q))
  else $error("cghn_slc_mem: W beat differs from the line buffer read");

  assert property (@(posedge clk) disable iff (!rst_n)
    mem_trk_bdone_valid == (b_fire_q && !owt_source_q[b_id_q].to_slot))
  else $error("cghn_slc_mem: request write done lost or added");

  assert property (@(posedge clk) disable iff (!rst_n)
    mem_trk_bdone_valid |-> (mem_trk_bdone_entry == owt_source_q[b_id_q].index)
        && (mem_trk_bdone_resp == (b_error_q ? AXI_SLVERR : AXI_OKAY)))
  else $error("cghn_slc_mem: write done for the wrong entry or with the wrong response");

  assert property (@(posedge clk) disable iff (!rst_n)
    mem_mnt_walk_bdone == (b_fire_q && owt_walk_q[b_id_q]))
  else $error("cghn_slc_mem: walk write-back B lost or added");

  assert property (@(posedge clk) disable iff (!rst_n)
    mem_reg_log_valid == (b_fire_q && owt_source_q[b_id_q].to_slot && b_error_q))
  else $error("cghn_slc_mem: write-back error not logged, or logged without one");

  assert property (@(posedge clk) disable iff (!rst_n)
    mem_reg_log_valid |-> (mem_reg_log_entry.cause == CAUSE_WRITEBACK)
        && (mem_reg_log_entry.addr[ADDR_W-1:SET_LSB] == owt_line_q[b_id_q]))
  else $error("cghn_slc_mem: write-back error logged with the wrong line");

endmodule
