// ============================================================================
// cghn_slc_top.sv : system cache slice
// ============================================================================

module cghn_slc_top
  import cghn_slc_pkg::*;
(
    // Clock, reset and strap
    input  logic                   clk,
    input  logic                   rst_n,
    input  inst_t                  soc_slc_instance,
    // Upstream read address
    input  logic                   up_slc_arvalid,
    output logic                   slc_up_arready,
    input  id_t                    up_slc_arid,
    input  addr_t                  up_slc_araddr,
    input  logic  [           7:0] up_slc_arlen,
    input  logic  [           2:0] up_slc_arsize,
    input  logic  [           1:0] up_slc_arburst,
    input  logic                   up_slc_arlock,
    input  logic  [           3:0] up_slc_arcache,
    input  logic  [           3:0] up_slc_arqos,
    input  part_t                  up_slc_aruser,
    // Upstream read data
    output logic                   slc_up_rvalid,
    input  logic                   up_slc_rready,
    output id_t                    slc_up_rid,
    output data_t                  slc_up_rdata,
    output resp_t                  slc_up_rresp,
    output logic                   slc_up_rlast,
    // Upstream write address
    input  logic                   up_slc_awvalid,
    output logic                   slc_up_awready,
    input  id_t                    up_slc_awid,
    input  addr_t                  up_slc_awaddr,
    input  logic  [           7:0] up_slc_awlen,
    input  logic  [           2:0] up_slc_awsize,
    input  logic  [           1:0] up_slc_awburst,
    input  logic                   up_slc_awlock,
    input  logic  [           3:0] up_slc_awcache,
    input  logic  [           3:0] up_slc_awqos,
    input  part_t                  up_slc_awuser,
    // Upstream write data and response
    input  logic                   up_slc_wvalid,
    output logic                   slc_up_wready,
    input  data_t                  up_slc_wdata,
    input  strb_t                  up_slc_wstrb,
    input  logic                   up_slc_wlast,
    output logic                   slc_up_bvalid,
    input  logic                   up_slc_bready,
    output id_t                    slc_up_bid,
    output resp_t                  slc_up_bresp,
    // Memory read
    output logic                   slc_mem_arvalid,
    input  logic                   mem_slc_arready,
    output logic  [  MEM_ID_W-1:0] slc_mem_arid,
    output addr_t                  slc_mem_araddr,
    output logic  [           7:0] slc_mem_arlen,
    output logic  [           2:0] slc_mem_arsize,
    output logic  [           1:0] slc_mem_arburst,
    input  logic                   mem_slc_rvalid,
    output logic                   slc_mem_rready,
    input  logic  [  MEM_ID_W-1:0] mem_slc_rid,
    input  data_t                  mem_slc_rdata,
    input  resp_t                  mem_slc_rresp,
    input  logic                   mem_slc_rlast,
    // Memory write
    output logic                   slc_mem_awvalid,
    input  logic                   mem_slc_awready,
    output logic  [  MEM_ID_W-1:0] slc_mem_awid,
    output addr_t                  slc_mem_awaddr,
    output logic  [           7:0] slc_mem_awlen,
    output logic  [           2:0] slc_mem_awsize,
    output logic  [           1:0] slc_mem_awburst,
    output logic                   slc_mem_wvalid,
    input  logic                   mem_slc_wready,
    output data_t                  slc_mem_wdata,
    output strb_t                  slc_mem_wstrb,
    output logic                   slc_mem_wlast,
    input  logic                   mem_slc_bvalid,
    output logic                   slc_mem_bready,
    input  logic  [  MEM_ID_W-1:0] mem_slc_bid,
    input  resp_t                  mem_slc_bresp,
    // APB slave and interrupt
    input  logic                   apb_slc_psel,
    input  logic                   apb_slc_penable,
    input  logic                   apb_slc_pwrite,
    input  logic  [APB_ADDR_W-1:0] apb_slc_paddr,
    input  logic  [APB_DATA_W-1:0] apb_slc_pwdata,
    output logic  [APB_DATA_W-1:0] slc_apb_prdata,
    output logic                   slc_apb_pready,
    output logic                   slc_apb_pslverr,
    output logic                   slc_soc_irq
);

  // ==========================================================================
  // Unit connections
  // ==========================================================================

  // Ingress
  logic                        ing_trk_adm_valid;
  adm_req_t                    ing_trk_adm_req;
  logic                        trk_ing_adm_ready;
  trk_t                        trk_ing_adm_entry;
  logic                        ing_lbf_clear_valid;
  trk_t                        ing_lbf_clear_entry;
  logic                        ing_lbf_wbeat_valid;
  trk_t                        ing_lbf_wbeat_entry;
  logic                        ing_lbf_wbeat_half;
  data_t                       ing_lbf_wbeat_data;
  strb_t                       ing_lbf_wbeat_strb;
  logic                        ing_trk_wdone_valid;
  trk_t                        ing_trk_wdone_entry;
  logic                        ing_trk_wdone_full;
  logic                        ing_reg_log_valid;
  log_entry_t                  ing_reg_log_entry;
  logic                        mnt_ing_init_done;

  // Tag pipeline
  logic                        trk_tag_op_valid;
  tag_op_t                     trk_tag_op;
  logic                        tag_trk_op_ready;
  logic       [     BANKS-1:0] tag_bank_free;
  logic       [     BANKS-1:0] dat_tag_bank_room;
  set_t                        tag_trk_lock_set;
  logic                        tag_trk_lock_valid;
  way_vec_t                    trk_tag_lock_ways;
  logic                        tag_res_valid_s3;
  tag_res_t                    tag_res_s3;
  logic                        trk_tag_walk_free;
  logic                        mem_tag_wb_free_valid;
  wb_t                         mem_tag_wb_free_slot;
  logic                        mem_tag_owt_free;
  logic                        mem_mnt_walk_bdone;
  logic                        mnt_tag_op_pending;
  logic                        mnt_trk_hold_valid;
  set_t                        mnt_trk_hold_set;
  logic                        mnt_tag_op_valid;
  tag_op_t                     mnt_tag_op;
  logic                        tag_mnt_op_ready;

  // Partition table and counters
  logic                        reg_tag_enable;
  logic       [PARTITIONS-1:0] reg_tag_part_enable;
  logic       [PARTITIONS-1:0] reg_tag_part_ralloc;
  logic       [PARTITIONS-1:0] reg_tag_part_walloc;
  way_vec_t                    reg_tag_part_ways        [PARTITIONS];
  occ_t                        reg_tag_part_limit       [PARTITIONS];
  occ_t                        tag_reg_part_occ         [PARTITIONS];
  cnt_t                        tag_reg_part_hits        [PARTITIONS];
  cnt_t                        tag_reg_part_misses      [PARTITIONS];
  logic       [PARTITIONS-1:0] reg_tag_hits_clear;
  logic       [PARTITIONS-1:0] reg_tag_misses_clear;

  // Tracker and data array
  logic                        trk_dat_fill_valid;
  trk_t                        trk_dat_fill_entry;
  set_t                        trk_dat_fill_set;
  way_t                        trk_dat_fill_way;
  logic                        dat_trk_fill_ready;
  logic                        dat_trk_read_done_valid;
  trk_t                        dat_trk_read_done_entry;
  logic                        dat_trk_write_done_valid;
  trk_t                        dat_trk_write_done_entry;
  logic                        dat_wb_done_valid;
  wb_t                         dat_wb_done_slot;

  // Line buffer
  logic                        dat_lbf_line_valid;
  logic                        dat_lbf_line_to_slot;
  trk_t                        dat_lbf_line_index;
  logic                        dat_lbf_line_merge;
  line_data_t                  dat_lbf_line_data;
  trk_t                        dat_lbf_read_entry;
  line_data_t                  lbf_dat_read_data;
  logic                        mem_lbf_rbeat_valid;
  trk_t                        mem_lbf_rbeat_entry;
  logic                        mem_lbf_rbeat_half;
  data_t                       mem_lbf_rbeat_data;
  logic                        mem_lbf_wbeat_slot;
  trk_t                        mem_lbf_wbeat_index;
  logic                        mem_lbf_wbeat_half;
  data_t                       lbf_mem_wbeat_data;
  strb_t                       lbf_mem_wbeat_strb;
  trk_t                        rsp_lbf_rbeat_entry;
  logic                        rsp_lbf_rbeat_half;
  data_t                       lbf_rsp_rbeat_data;

  // Memory port results
  logic                        mem_trk_rdone_valid;
  trk_t                        mem_trk_rdone_entry;
  resp_t                       mem_trk_rdone_resp;
  logic                        mem_trk_bdone_valid;
  trk_t                        mem_trk_bdone_entry;
  resp_t                       mem_trk_bdone_resp;
  logic                        mem_reg_log_valid;
  log_entry_t                  mem_reg_log_entry;

  // Responses
  trk_vec_t                    trk_rsp_rvalid;
  trk_vec_t                    trk_rsp_bvalid;
  rsp_info_t                   trk_rsp_info             [ TRK_DEPTH];
  logic                        rsp_trk_rdone_valid;
  trk_t                        rsp_trk_rdone_entry;
  logic                        rsp_trk_bdone_valid;
  trk_t                        rsp_trk_bdone_entry;
  logic                        trk_reg_log_valid;
  log_entry_t                  trk_reg_log_entry;

  // Maintenance commands
  logic                        reg_mnt_cmd_valid;
  walk_kind_e                  reg_mnt_cmd_kind;
  logic                        reg_mnt_cmd_all;
  pidx_t                       reg_mnt_cmd_part;
  logic                        mnt_reg_busy;
  logic                        mnt_reg_done;
  logic                        mnt_reg_init_done;

  // ==========================================================================
  // Reset
  // ==========================================================================

  logic                        sync_rst_n;

  cghn_rst_sync u_rst_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .sync_rst_n(sync_rst_n)
  );

  // ==========================================================================
  // Units
  // ==========================================================================

  cghn_slc_ingress u_ingress (
      .clk                (clk),
      .rst_n              (sync_rst_n),
      .soc_slc_instance   (soc_slc_instance),
      .mnt_ing_init_done  (mnt_ing_init_done),
      .up_slc_arvalid     (up_slc_arvalid),
      .slc_up_arready     (slc_up_arready),
      .up_slc_arid        (up_slc_arid),
      .up_slc_araddr      (up_slc_araddr),
      .up_slc_arlen       (up_slc_arlen),
      .up_slc_arsize      (up_slc_arsize),
      .up_slc_arburst     (up_slc_arburst),
      .up_slc_arlock      (up_slc_arlock),
      .up_slc_arcache     (up_slc_arcache),
      .up_slc_arqos       (up_slc_arqos),
      .up_slc_aruser      (up_slc_aruser),
      .up_slc_awvalid     (up_slc_awvalid),
      .slc_up_awready     (slc_up_awready),
      .up_slc_awid        (up_slc_awid),
      .up_slc_awaddr      (up_slc_awaddr),
      .up_slc_awlen       (up_slc_awlen),
      .up_slc_awsize      (up_slc_awsize),
      .up_slc_awburst     (up_slc_awburst),
      .up_slc_awlock      (up_slc_awlock),
      .up_slc_awcache     (up_slc_awcache),
      .up_slc_awqos       (up_slc_awqos),
      .up_slc_awuser      (up_slc_awuser),
      .up_slc_wvalid      (up_slc_wvalid),
      .slc_up_wready      (slc_up_wready),
      .up_slc_wdata       (up_slc_wdata),
      .up_slc_wstrb       (up_slc_wstrb),
      .up_slc_wlast       (up_slc_wlast),
      .ing_trk_adm_valid  (ing_trk_adm_valid),
      .ing_trk_adm_req    (ing_trk_adm_req),
      .trk_ing_adm_ready  (trk_ing_adm_ready),
      .trk_ing_adm_entry  (trk_ing_adm_entry),
      .ing_lbf_clear_valid(ing_lbf_clear_valid),
      .ing_lbf_clear_entry(ing_lbf_clear_entry),
      .ing_lbf_wbeat_valid(ing_lbf_wbeat_valid),
      .ing_lbf_wbeat_entry(ing_lbf_wbeat_entry),
      .ing_lbf_wbeat_half (ing_lbf_wbeat_half),
      .ing_lbf_wbeat_data (ing_lbf_wbeat_data),
      .ing_lbf_wbeat_strb (ing_lbf_wbeat_strb),
      .ing_trk_wdone_valid(ing_trk_wdone_valid),
      .ing_trk_wdone_entry(ing_trk_wdone_entry),
      .ing_trk_wdone_full (ing_trk_wdone_full),
      .ing_reg_log_valid  (ing_reg_log_valid),
      .ing_reg_log_entry  (ing_reg_log_entry)
  );

  cghn_slc_tracker u_tracker (
      .clk                     (clk),
      .rst_n                   (sync_rst_n),
      .ing_trk_adm_valid       (ing_trk_adm_valid),
      .ing_trk_adm_req         (ing_trk_adm_req),
      .trk_ing_adm_ready       (trk_ing_adm_ready),
      .trk_ing_adm_entry       (trk_ing_adm_entry),
      .ing_trk_wdone_valid     (ing_trk_wdone_valid),
      .ing_trk_wdone_entry     (ing_trk_wdone_entry),
      .ing_trk_wdone_full      (ing_trk_wdone_full),
      .trk_tag_op_valid        (trk_tag_op_valid),
      .trk_tag_op              (trk_tag_op),
      .tag_trk_op_ready        (tag_trk_op_ready),
      .tag_bank_free           (tag_bank_free),
      .tag_trk_lock_set        (tag_trk_lock_set),
      .tag_trk_lock_valid      (tag_trk_lock_valid),
      .trk_tag_lock_ways       (trk_tag_lock_ways),
      .tag_res_valid_s3        (tag_res_valid_s3),
      .tag_res_s3              (tag_res_s3),
      .trk_tag_walk_free       (trk_tag_walk_free),
      .mnt_trk_hold_valid      (mnt_trk_hold_valid),
      .mnt_trk_hold_set        (mnt_trk_hold_set),
      .trk_dat_fill_valid      (trk_dat_fill_valid),
      .trk_dat_fill_entry      (trk_dat_fill_entry),
      .trk_dat_fill_set        (trk_dat_fill_set),
      .trk_dat_fill_way        (trk_dat_fill_way),
      .dat_trk_fill_ready      (dat_trk_fill_ready),
      .dat_trk_read_done_valid (dat_trk_read_done_valid),
      .dat_trk_read_done_entry (dat_trk_read_done_entry),
      .dat_trk_write_done_valid(dat_trk_write_done_valid),
      .dat_trk_write_done_entry(dat_trk_write_done_entry),
      .dat_wb_done_valid       (dat_wb_done_valid),
      .dat_wb_done_slot        (dat_wb_done_slot),
      .mem_trk_rdone_valid     (mem_trk_rdone_valid),
      .mem_trk_rdone_entry     (mem_trk_rdone_entry),
      .mem_trk_rdone_resp      (mem_trk_rdone_resp),
      .mem_trk_bdone_valid     (mem_trk_bdone_valid),
      .mem_trk_bdone_entry     (mem_trk_bdone_entry),
      .mem_trk_bdone_resp      (mem_trk_bdone_resp),
      .trk_rsp_rvalid          (trk_rsp_rvalid),
      .trk_rsp_bvalid          (trk_rsp_bvalid),
      .trk_rsp_info            (trk_rsp_info),
      .rsp_trk_rdone_valid     (rsp_trk_rdone_valid),
      .rsp_trk_rdone_entry     (rsp_trk_rdone_entry),
      .rsp_trk_bdone_valid     (rsp_trk_bdone_valid),
      .rsp_trk_bdone_entry     (rsp_trk_bdone_entry),
      .trk_reg_log_valid       (trk_reg_log_valid),
      .trk_reg_log_entry       (trk_reg_log_entry)
  );

  cghn_slc_tag u_tag (
      .clk                  (clk),
      .rst_n                (sync_rst_n),
      .trk_tag_op_valid     (trk_tag_op_valid),
      .trk_tag_op           (trk_tag_op),
      .tag_trk_op_ready     (tag_trk_op_ready),
      .mnt_tag_op_valid     (mnt_tag_op_valid),
      .mnt_tag_op           (mnt_tag_op),
      .tag_mnt_op_ready     (tag_mnt_op_ready),
      .mnt_tag_op_pending   (mnt_tag_op_pending),
      .tag_bank_free        (tag_bank_free),
      .dat_tag_bank_room    (dat_tag_bank_room),
      .tag_trk_lock_set     (tag_trk_lock_set),
      .tag_trk_lock_valid   (tag_trk_lock_valid),
      .trk_tag_lock_ways    (trk_tag_lock_ways),
      .tag_res_valid_s3     (tag_res_valid_s3),
      .tag_res_s3           (tag_res_s3),
      .trk_tag_walk_free    (trk_tag_walk_free),
      .mem_tag_wb_free_valid(mem_tag_wb_free_valid),
      .mem_tag_wb_free_slot (mem_tag_wb_free_slot),
      .mem_tag_owt_free     (mem_tag_owt_free),
      .reg_tag_enable       (reg_tag_enable),
      .reg_tag_part_enable  (reg_tag_part_enable),
      .reg_tag_part_ralloc  (reg_tag_part_ralloc),
      .reg_tag_part_walloc  (reg_tag_part_walloc),
      .reg_tag_part_ways    (reg_tag_part_ways),
      .reg_tag_part_limit   (reg_tag_part_limit),
      .tag_reg_part_occ     (tag_reg_part_occ),
      .tag_reg_part_hits    (tag_reg_part_hits),
      .tag_reg_part_misses  (tag_reg_part_misses),
      .reg_tag_hits_clear   (reg_tag_hits_clear),
      .reg_tag_misses_clear (reg_tag_misses_clear)
  );

  cghn_slc_data u_data (
      .clk                     (clk),
      .rst_n                   (sync_rst_n),
      .tag_res_valid_s3        (tag_res_valid_s3),
      .tag_res_s3              (tag_res_s3),
      .dat_tag_bank_room       (dat_tag_bank_room),
      .trk_dat_fill_valid      (trk_dat_fill_valid),
      .trk_dat_fill_entry      (trk_dat_fill_entry),
      .trk_dat_fill_set        (trk_dat_fill_set),
      .trk_dat_fill_way        (trk_dat_fill_way),
      .dat_trk_fill_ready      (dat_trk_fill_ready),
      .dat_trk_read_done_valid (dat_trk_read_done_valid),
      .dat_trk_read_done_entry (dat_trk_read_done_entry),
      .dat_trk_write_done_valid(dat_trk_write_done_valid),
      .dat_trk_write_done_entry(dat_trk_write_done_entry),
      .dat_wb_done_valid       (dat_wb_done_valid),
      .dat_wb_done_slot        (dat_wb_done_slot),
      .dat_lbf_line_valid      (dat_lbf_line_valid),
      .dat_lbf_line_to_slot    (dat_lbf_line_to_slot),
      .dat_lbf_line_index      (dat_lbf_line_index),
      .dat_lbf_line_merge      (dat_lbf_line_merge),
      .dat_lbf_line_data       (dat_lbf_line_data),
      .dat_lbf_read_entry      (dat_lbf_read_entry),
      .lbf_dat_read_data       (lbf_dat_read_data)
  );

  cghn_slc_lbuf u_lbuf (
      .clk                 (clk),
      .rst_n               (sync_rst_n),
      .ing_lbf_clear_valid (ing_lbf_clear_valid),
      .ing_lbf_clear_entry (ing_lbf_clear_entry),
      .ing_lbf_wbeat_valid (ing_lbf_wbeat_valid),
      .ing_lbf_wbeat_entry (ing_lbf_wbeat_entry),
      .ing_lbf_wbeat_half  (ing_lbf_wbeat_half),
      .ing_lbf_wbeat_data  (ing_lbf_wbeat_data),
      .ing_lbf_wbeat_strb  (ing_lbf_wbeat_strb),
      .mem_lbf_rbeat_valid (mem_lbf_rbeat_valid),
      .mem_lbf_rbeat_entry (mem_lbf_rbeat_entry),
      .mem_lbf_rbeat_half  (mem_lbf_rbeat_half),
      .mem_lbf_rbeat_data  (mem_lbf_rbeat_data),
      .dat_lbf_line_valid  (dat_lbf_line_valid),
      .dat_lbf_line_to_slot(dat_lbf_line_to_slot),
      .dat_lbf_line_index  (dat_lbf_line_index),
      .dat_lbf_line_merge  (dat_lbf_line_merge),
      .dat_lbf_line_data   (dat_lbf_line_data),
      .dat_lbf_read_entry  (dat_lbf_read_entry),
      .lbf_dat_read_data   (lbf_dat_read_data),
      .rsp_lbf_rbeat_entry (rsp_lbf_rbeat_entry),
      .rsp_lbf_rbeat_half  (rsp_lbf_rbeat_half),
      .lbf_rsp_rbeat_data  (lbf_rsp_rbeat_data),
      .mem_lbf_wbeat_slot  (mem_lbf_wbeat_slot),
      .mem_lbf_wbeat_index (mem_lbf_wbeat_index),
      .mem_lbf_wbeat_half  (mem_lbf_wbeat_half),
      .lbf_mem_wbeat_data  (lbf_mem_wbeat_data),
      .lbf_mem_wbeat_strb  (lbf_mem_wbeat_strb)
  );

  cghn_slc_mem u_mem (
      .clk                  (clk),
      .rst_n                (sync_rst_n),
      .soc_slc_instance     (soc_slc_instance),
      .slc_mem_arvalid      (slc_mem_arvalid),
      .mem_slc_arready      (mem_slc_arready),
      .slc_mem_arid         (slc_mem_arid),
      .slc_mem_araddr       (slc_mem_araddr),
      .slc_mem_arlen        (slc_mem_arlen),
      .slc_mem_arsize       (slc_mem_arsize),
      .slc_mem_arburst      (slc_mem_arburst),
      .mem_slc_rvalid       (mem_slc_rvalid),
      .slc_mem_rready       (slc_mem_rready),
      .mem_slc_rid          (mem_slc_rid),
      .mem_slc_rdata        (mem_slc_rdata),
      .mem_slc_rresp        (mem_slc_rresp),
      .mem_slc_rlast        (mem_slc_rlast),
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
      .slc_mem_wlast        (slc_mem_wlast),
      .mem_slc_bvalid       (mem_slc_bvalid),
      .slc_mem_bready       (slc_mem_bready),
      .mem_slc_bid          (mem_slc_bid),
      .mem_slc_bresp        (mem_slc_bresp),
      .tag_res_valid_s3     (tag_res_valid_s3),
      .tag_res_s3           (tag_res_s3),
      .dat_wb_done_valid    (dat_wb_done_valid),
      .dat_wb_done_slot     (dat_wb_done_slot),
      .mem_lbf_rbeat_valid  (mem_lbf_rbeat_valid),
      .mem_lbf_rbeat_entry  (mem_lbf_rbeat_entry),
      .mem_lbf_rbeat_half   (mem_lbf_rbeat_half),
      .mem_lbf_rbeat_data   (mem_lbf_rbeat_data),
      .mem_lbf_wbeat_slot   (mem_lbf_wbeat_slot),
      .mem_lbf_wbeat_index  (mem_lbf_wbeat_index),
      .mem_lbf_wbeat_half   (mem_lbf_wbeat_half),
      .lbf_mem_wbeat_data   (lbf_mem_wbeat_data),
      .lbf_mem_wbeat_strb   (lbf_mem_wbeat_strb),
      .mem_trk_rdone_valid  (mem_trk_rdone_valid),
      .mem_trk_rdone_entry  (mem_trk_rdone_entry),
      .mem_trk_rdone_resp   (mem_trk_rdone_resp),
      .mem_trk_bdone_valid  (mem_trk_bdone_valid),
      .mem_trk_bdone_entry  (mem_trk_bdone_entry),
      .mem_trk_bdone_resp   (mem_trk_bdone_resp),
      .mem_tag_wb_free_valid(mem_tag_wb_free_valid),
      .mem_tag_wb_free_slot (mem_tag_wb_free_slot),
      .mem_tag_owt_free     (mem_tag_owt_free),
      .mem_mnt_walk_bdone   (mem_mnt_walk_bdone),
      .mem_reg_log_valid    (mem_reg_log_valid),
      .mem_reg_log_entry    (mem_reg_log_entry)
  );

  cghn_slc_rsp u_rsp (
      .clk                (clk),
      .rst_n              (sync_rst_n),
      .trk_rsp_rvalid     (trk_rsp_rvalid),
      .trk_rsp_bvalid     (trk_rsp_bvalid),
      .trk_rsp_info       (trk_rsp_info),
      .rsp_trk_rdone_valid(rsp_trk_rdone_valid),
      .rsp_trk_rdone_entry(rsp_trk_rdone_entry),
      .rsp_trk_bdone_valid(rsp_trk_bdone_valid),
      .rsp_trk_bdone_entry(rsp_trk_bdone_entry),
      .rsp_lbf_rbeat_entry(rsp_lbf_rbeat_entry),
      .rsp_lbf_rbeat_half (rsp_lbf_rbeat_half),
      .lbf_rsp_rbeat_data (lbf_rsp_rbeat_data),
      .slc_up_rvalid      (slc_up_rvalid),
      .up_slc_rready      (up_slc_rready),
      .slc_up_rid         (slc_up_rid),
      .slc_up_rdata       (slc_up_rdata),
      .slc_up_rresp       (slc_up_rresp),
      .slc_up_rlast       (slc_up_rlast),
      .slc_up_bvalid      (slc_up_bvalid),
      .up_slc_bready      (up_slc_bready),
      .slc_up_bid         (slc_up_bid),
      .slc_up_bresp       (slc_up_bresp)
  );

  cghn_slc_maint u_maint (
      .clk               (clk),
      .rst_n             (sync_rst_n),
      .mnt_tag_op_valid  (mnt_tag_op_valid),
      .mnt_tag_op        (mnt_tag_op),
      .tag_mnt_op_ready  (tag_mnt_op_ready),
      .tag_bank_free     (tag_bank_free),
      .tag_res_valid_s3  (tag_res_valid_s3),
      .tag_res_s3        (tag_res_s3),
      .mnt_tag_op_pending(mnt_tag_op_pending),
      .mem_mnt_walk_bdone(mem_mnt_walk_bdone),
      .mnt_trk_hold_valid(mnt_trk_hold_valid),
      .mnt_trk_hold_set  (mnt_trk_hold_set),
      .reg_mnt_cmd_valid (reg_mnt_cmd_valid),
      .reg_mnt_cmd_kind  (reg_mnt_cmd_kind),
      .reg_mnt_cmd_all   (reg_mnt_cmd_all),
      .reg_mnt_cmd_part  (reg_mnt_cmd_part),
      .mnt_reg_busy      (mnt_reg_busy),
      .mnt_reg_done      (mnt_reg_done),
      .mnt_reg_init_done (mnt_reg_init_done),
      .mnt_ing_init_done (mnt_ing_init_done)
  );

  cghn_slc_regs u_regs (
      .clk                 (clk),
      .rst_n               (sync_rst_n),
      .apb_slc_psel        (apb_slc_psel),
      .apb_slc_penable     (apb_slc_penable),
      .apb_slc_pwrite      (apb_slc_pwrite),
      .apb_slc_paddr       (apb_slc_paddr),
      .apb_slc_pwdata      (apb_slc_pwdata),
      .slc_apb_prdata      (slc_apb_prdata),
      .slc_apb_pready      (slc_apb_pready),
      .slc_apb_pslverr     (slc_apb_pslverr),
      .slc_soc_irq         (slc_soc_irq),
      .reg_tag_enable      (reg_tag_enable),
      .reg_tag_part_enable (reg_tag_part_enable),
      .reg_tag_part_ralloc (reg_tag_part_ralloc),
      .reg_tag_part_walloc (reg_tag_part_walloc),
      .reg_tag_part_ways   (reg_tag_part_ways),
      .reg_tag_part_limit  (reg_tag_part_limit),
      .tag_reg_part_occ    (tag_reg_part_occ),
      .tag_reg_part_hits   (tag_reg_part_hits),
      .tag_reg_part_misses (tag_reg_part_misses),
      .reg_tag_hits_clear  (reg_tag_hits_clear),
      .reg_tag_misses_clear(reg_tag_misses_clear),
      .reg_mnt_cmd_valid   (reg_mnt_cmd_valid),
      .reg_mnt_cmd_kind    (reg_mnt_cmd_kind),
      .reg_mnt_cmd_all     (reg_mnt_cmd_all),
      .reg_mnt_cmd_part    (reg_mnt_cmd_part),
      .mnt_reg_busy        (mnt_reg_busy),
      .mnt_reg_done        (mnt_reg_done),
      .mnt_reg_init_done   (mnt_reg_init_done),
      .ing_reg_log_valid   (ing_reg_log_valid),
      .ing_reg_log_entry   (ing_reg_log_entry),
      .trk_reg_log_valid   (trk_reg_log_valid),
      .trk_reg_log_entry   (trk_reg_log_entry),
      .mem_reg_log_valid   (mem_reg_log_valid),
      .mem_reg_log_entry   (mem_reg_log_entry)
  );

endmodule
