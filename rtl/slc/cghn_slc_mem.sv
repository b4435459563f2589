// ============================================================================
// cghn_slc_mem.sv : downstream AXI4 master with write ordering table
// ============================================================================

module cghn_slc_mem
  import cghn_slc_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    input  inst_t                     soc_slc_instance,
    input  logic                      tag_res_valid_s3,
    input  tag_res_t                  tag_res_s3,
    input  logic                      dat_wb_done_valid,
    input  wb_t                       dat_wb_done_slot,
    output logic                      mem_lbf_rbeat_valid,
    output trk_t                      mem_lbf_rbeat_entry,
    output logic                      mem_lbf_rbeat_half,
    output data_t                     mem_lbf_rbeat_data,
    output logic                      mem_lbf_wbeat_slot,
    output trk_t                      mem_lbf_wbeat_index,
    output logic                      mem_lbf_wbeat_half,
    input  data_t                     lbf_mem_wbeat_data,
    input  strb_t                     lbf_mem_wbeat_strb,
    output logic                      mem_trk_rdone_valid,
    output trk_t                      mem_trk_rdone_entry,
    output resp_t                     mem_trk_rdone_resp,
    output logic                      mem_trk_bdone_valid,
    output trk_t                      mem_trk_bdone_entry,
    output resp_t                     mem_trk_bdone_resp,
    output logic                      mem_tag_wb_free_valid,
    output wb_t                       mem_tag_wb_free_slot,
    output logic                      mem_tag_owt_free,
    output logic                      mem_mnt_walk_bdone,
    output logic                      mem_reg_log_valid,
    output log_entry_t                mem_reg_log_entry,
    output logic                      slc_mem_arvalid,
    input  logic                      mem_slc_arready,
    output logic       [MEM_ID_W-1:0] slc_mem_arid,
    output addr_t                     slc_mem_araddr,
    output logic       [         7:0] slc_mem_arlen,
    output logic       [         2:0] slc_mem_arsize,
    output logic       [         1:0] slc_mem_arburst,
    input  logic                      mem_slc_rvalid,
    output logic                      slc_mem_rready,
    input  logic       [MEM_ID_W-1:0] mem_slc_rid,
    input  data_t                     mem_slc_rdata,
    input  resp_t                     mem_slc_rresp,
    input  logic                      mem_slc_rlast,
    output logic                      slc_mem_awvalid,
    input  logic                      mem_slc_awready,
    output logic       [MEM_ID_W-1:0] slc_mem_awid,
    output addr_t                     slc_mem_awaddr,
    output logic       [         7:0] slc_mem_awlen,
    output logic       [         2:0] slc_mem_awsize,
    output logic       [         1:0] slc_mem_awburst,
    output logic                      slc_mem_wvalid,
    input  logic                      mem_slc_wready,
    output data_t                     slc_mem_wdata,
    output strb_t                     slc_mem_wstrb,
    output logic                      slc_mem_wlast,
    input  logic                      mem_slc_bvalid,
    output logic                      slc_mem_bready,
    input  logic       [MEM_ID_W-1:0] mem_slc_bid,
    input  resp_t                     mem_slc_bresp
);

  logic [OWT_DEPTH-1:0] table_valid;
  logic [OWT_DEPTH-1:0] table_free;
  logic [OWT_DEPTH-1:0] table_aw_eligible;
  tag_t                 table_tag         [OWT_DEPTH];
  set_t                 table_set         [OWT_DEPTH];
  logic [OWT_DEPTH-1:0] table_to_slot;
  trk_t                 table_index       [OWT_DEPTH];
  logic                 aw_take_valid;
  owt_t                 aw_take_id;

  // ==========================================================================
  // Outstanding-write table
  // ==========================================================================

  cghn_slc_mem_owt u_owt (
      .clk                (clk),
      .rst_n              (rst_n),
      .soc_slc_instance   (soc_slc_instance),
      .tag_res_valid_s3   (tag_res_valid_s3),
      .tag_res_s3         (tag_res_s3),
      .dat_wb_done_valid  (dat_wb_done_valid),
      .dat_wb_done_slot   (dat_wb_done_slot),
      .aw_take_valid      (aw_take_valid),
      .aw_take_id         (aw_take_id),
      .mem_slc_bvalid     (mem_slc_bvalid),
      .slc_mem_bready     (slc_mem_bready),
      .mem_slc_bid        (mem_slc_bid),
      .mem_slc_bresp      (mem_slc_bresp),
      .table_valid        (table_valid),
      .table_free         (table_free),
      .table_aw_eligible  (table_aw_eligible),
      .table_tag          (table_tag),
      .table_set          (table_set),
      .table_to_slot      (table_to_slot),
      .table_index        (table_index),
      .mem_trk_bdone_valid(mem_trk_bdone_valid),
      .mem_trk_bdone_entry(mem_trk_bdone_entry),
      .mem_trk_bdone_resp (mem_trk_bdone_resp),
      .mem_tag_owt_free   (mem_tag_owt_free),
      .mem_mnt_walk_bdone (mem_mnt_walk_bdone),
      .mem_reg_log_valid  (mem_reg_log_valid),
      .mem_reg_log_entry  (mem_reg_log_entry)
  );

  // ==========================================================================
  // Reads
  // ==========================================================================

  cghn_slc_mem_ar u_ar (
      .clk             (clk),
      .rst_n           (rst_n),
      .soc_slc_instance(soc_slc_instance),
      .tag_res_valid_s3(tag_res_valid_s3),
      .tag_res_s3      (tag_res_s3),
      .table_valid     (table_valid),
      .table_free      (table_free),
      .table_tag       (table_tag),
      .table_set       (table_set),
      .slc_mem_arvalid (slc_mem_arvalid),
      .mem_slc_arready (mem_slc_arready),
      .slc_mem_arid    (slc_mem_arid),
      .slc_mem_araddr  (slc_mem_araddr),
      .slc_mem_arlen   (slc_mem_arlen),
      .slc_mem_arsize  (slc_mem_arsize),
      .slc_mem_arburst (slc_mem_arburst)
  );

  cghn_slc_mem_r u_r (
      .clk                (clk),
      .rst_n              (rst_n),
      .mem_slc_rvalid     (mem_slc_rvalid),
      .slc_mem_rready     (slc_mem_rready),
      .mem_slc_rid        (mem_slc_rid),
      .mem_slc_rdata      (mem_slc_rdata),
      .mem_slc_rresp      (mem_slc_rresp),
      .mem_slc_rlast      (mem_slc_rlast),
      .mem_lbf_rbeat_valid(mem_lbf_rbeat_valid),
      .mem_lbf_rbeat_entry(mem_lbf_rbeat_entry),
      .mem_lbf_rbeat_half (mem_lbf_rbeat_half),
      .mem_lbf_rbeat_data (mem_lbf_rbeat_data),
      .mem_trk_rdone_valid(mem_trk_rdone_valid),
      .mem_trk_rdone_entry(mem_trk_rdone_entry),
      .mem_trk_rdone_resp (mem_trk_rdone_resp)
  );

  // ==========================================================================
  // Writes
  // ==========================================================================

  cghn_slc_mem_w u_w (
      .clk                  (clk),
      .rst_n                (rst_n),
      .soc_slc_instance     (soc_slc_instance),
      .table_aw_eligible    (table_aw_eligible),
      .table_tag            (table_tag),
      .table_set            (table_set),
      .table_to_slot        (table_to_slot),
      .table_index          (table_index),
      .aw_take_valid        (aw_take_valid),
      .aw_take_id           (aw_take_id),
      .mem_lbf_wbeat_slot   (mem_lbf_wbeat_slot),
      .mem_lbf_wbeat_index  (mem_lbf_wbeat_index),
      .mem_lbf_wbeat_half   (mem_lbf_wbeat_half),
      .lbf_mem_wbeat_data   (lbf_mem_wbeat_data),
      .lbf_mem_wbeat_strb   (lbf_mem_wbeat_strb),
      .mem_tag_wb_free_valid(mem_tag_wb_free_valid),
      .mem_tag_wb_free_slot (mem_tag_wb_free_slot),
      .slc_mem_awvalid      (slc_mem_awvalid),
      .mem_slc_awready      (mem_slc_awready),
      .slc_mem_awid         (slc_mem_awid),
      .slc_mem_awaddr       (slc_mem_awaddr),
      .slc_mem_awlen        (slc_mem_awlen),
      .slc_mem_awsize       (slc_mem_awsize),
      .slc_mem_awburst      (slc_mem_awburst),
      .slc_mem_wvalid       (slc_mem_wvalid),
      .mem_slc_wready       (mem_slc_wready),
      .slc_mem_wdata        (slc_mem_wdata),
      .slc_mem_wstrb        (slc_mem_wstrb),
      .slc_mem_wlast        (slc_mem_wlast)
  );

endmodule
