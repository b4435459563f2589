// ============================================================================
// cghn_top.sv : Congaree-HN coherent home node
// ============================================================================

module cghn_top
  import cghn_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    // Strap
    input  inst_t                       soc_hn_instance,
    // Coherency handshake
    input  cl_vec_t                     cl_hn_coh_req,
    output cl_vec_t                     hn_cl_coh_ack,
    // Upstream channels
    input  cl_vec_t                     cl_hn_req_valid,
    input  req_flit_t                   cl_hn_req_flit   [N_CLUSTERS],
    output cl_vec_t                     hn_cl_req_credit,
    input  cl_vec_t                     cl_hn_srsp_valid,
    input  srsp_flit_t                  cl_hn_srsp_flit  [N_CLUSTERS],
    output cl_vec_t                     hn_cl_srsp_credit,
    input  cl_vec_t                     cl_hn_wdat_valid,
    input  wdat_flit_t                  cl_hn_wdat_flit  [N_CLUSTERS],
    output cl_vec_t                     hn_cl_wdat_credit,
    // Downstream channels
    output cl_vec_t                     hn_cl_snp_valid,
    output snp_flit_t                   hn_cl_snp_flit   [N_CLUSTERS],
    input  cl_vec_t                     cl_hn_snp_credit,
    output cl_vec_t                     hn_cl_rsp_valid,
    output rsp_flit_t                   hn_cl_rsp_flit   [N_CLUSTERS],
    input  cl_vec_t                     cl_hn_rsp_credit,
    output cl_vec_t                     hn_cl_dat_valid,
    output dat_flit_t                   hn_cl_dat_flit   [N_CLUSTERS],
    input  cl_vec_t                     cl_hn_dat_credit,
    // AXI4 master
    output logic                        hn_axi_arvalid,
    input  logic                        axi_hn_arready,
    output logic       [  AXI_ID_W-1:0] hn_axi_arid,
    output addr_t                       hn_axi_araddr,
    output logic       [           7:0] hn_axi_arlen,
    output logic       [           2:0] hn_axi_arsize,
    output logic       [           1:0] hn_axi_arburst,
    input  logic                        axi_hn_rvalid,
    output logic                        hn_axi_rready,
    input  logic       [  AXI_ID_W-1:0] axi_hn_rid,
    input  data_t                       axi_hn_rdata,
    input  logic       [           1:0] axi_hn_rresp,
    input  logic                        axi_hn_rlast,
    output logic                        hn_axi_awvalid,
    input  logic                        axi_hn_awready,
    output logic       [  AXI_ID_W-1:0] hn_axi_awid,
    output addr_t                       hn_axi_awaddr,
    output logic       [           7:0] hn_axi_awlen,
    output logic       [           2:0] hn_axi_awsize,
    output logic       [           1:0] hn_axi_awburst,
    output logic                        hn_axi_wvalid,
    input  logic                        axi_hn_wready,
    output data_t                       hn_axi_wdata,
    output logic       [  DATA_W/8-1:0] hn_axi_wstrb,
    output logic                        hn_axi_wlast,
    input  logic                        axi_hn_bvalid,
    output logic                        hn_axi_bready,
    input  logic       [  AXI_ID_W-1:0] axi_hn_bid,
    input  logic       [           1:0] axi_hn_bresp,
    // APB slave
    input  logic                        apb_hn_psel,
    input  logic                        apb_hn_penable,
    input  logic                        apb_hn_pwrite,
    input  logic       [APB_ADDR_W-1:0] apb_hn_paddr,
    input  logic       [APB_DATA_W-1:0] apb_hn_pwdata,
    output logic       [APB_DATA_W-1:0] hn_apb_prdata,
    output logic                        hn_apb_pready,
    output logic                        hn_apb_pslverr,
    // Interrupt
    output logic                        hn_soc_irq
);

  // ==========================================================================
  // Unit connections
  // ==========================================================================

  cl_vec_t                         fen_all_active;
  cl_vec_t                         fen_all_ack_next;
  cl_vec_t                         fen_all_join;
  cl_vec_t                         ing_trk_req_valid;
  ing_req_t                        ing_trk_req                [N_CLUSTERS];
  cl_vec_t                         trk_ing_req_ready;
  logic                            ing_rsp_err_valid;
  ing_err_t                        ing_rsp_err;
  cl_vec_t                         rsp_ing_err_ready;
  cl_vec_t                         rsp_ing_rsp_free_valid;
  txid_t                           rsp_ing_rsp_free_txn       [N_CLUSTERS];
  cl_vec_t                         rsp_ing_dat_free_valid;
  txid_t                           rsp_ing_dat_free_txn       [N_CLUSTERS];
  cl_vec_t                         ing_snp_srsp_valid;
  srsp_msg_t                       ing_snp_srsp               [N_CLUSTERS];
  cl_vec_t                         ing_trk_ack_valid;
  trk_t                            ing_trk_ack_idx            [N_CLUSTERS];
  trk_vec_t                        trk_ing_wdat_expect_valid;
  cl_t                             trk_ing_wdat_expect_cluster[ TRK_DEPTH];
  cl_vec_t                         ing_dbuf_wr_valid;
  dbuf_wr_t                        ing_dbuf_wr                [N_CLUSTERS];
  cl_vec_t                         dbuf_ing_wr_ready;
  cl_vec_t                         ing_trk_wdat_valid;
  wdat_msg_t                       ing_trk_wdat               [N_CLUSTERS];
  logic                            ing_fen_synd_valid;
  synd_t                           ing_fen_synd;
  logic                            fen_ing_synd_ready;
  logic        [ 3*N_CLUSTERS-1:0] ing_reg_synd_drop;
  logic            [    BANKS-1:0] sf_trk_bank_ready;
  logic                            trk_sf_op_valid;
  sf_op_t                          trk_sf_op;
  logic                            trk_sf_int_valid;
  trk_t                            trk_sf_int_idx;
  cl_vec_t                         trk_sf_int_quota_ok;
  logic                            sf_trk_dec_valid;
  sf_decision_t                    sf_trk_dec;
  logic                            sf_trk_backinv_valid;
  sf_backinv_t                     sf_trk_backinv;
  logic                            sf_trk_scrub_valid;
  sf_scrub_t                       sf_trk_scrub;
  logic                            trk_snp_req_valid;
  snp_req_t                        trk_snp_req;
  logic                            snp_trk_req_ready;
  logic                            snp_trk_result_valid;
  snp_result_t                     snp_trk_result;
  logic                            trk_mem_rd_valid;
  mem_req_t                        trk_mem_rd;
  logic                            mem_trk_rd_ready;
  logic                            trk_mem_wr_valid;
  mem_wr_t                         trk_mem_wr;
  logic                            mem_trk_wr_ready;
  logic                            trk_mem_flush_valid;
  mem_req_t                        trk_mem_flush;
  logic                            mem_trk_flush_ready;
  logic                            mem_trk_rd_done_valid;
  mem_rd_done_t                    mem_trk_rd_done;
  logic                            mem_trk_wr_drained_valid;
  trk_t                            mem_trk_wr_drained_idx;
  logic                            mem_trk_flush_done_valid;
  mem_flush_done_t                 mem_trk_flush_done;
  logic                            trk_rsp_req_valid;
  rsp_req_t                        trk_rsp_req;
  cl_vec_t                         rsp_trk_req_ready;
  trk_vec_t                        rsp_trk_sent;
  cl_vec_t                         fen_all_fenced;
  logic                            fen_all_tick;
  logic                            fen_trk_walk_valid;
  fence_walk_t                     fen_trk_walk;
  logic                            trk_fen_walk_ready;
  cl_vec_t                         trk_fen_busy;
  cl_vec_t                         trk_fen_own_busy;
  cl_vec_t                         ing_fen_req_pending;
  cl_vec_t                         ing_fen_err_pending;
  cl_vec_t                         rsp_fen_err_pending;
  cl_vec_t                         rsp_fen_unique_dirty;
  cl_vec_t                         trk_fen_timeout;
  line_t                           trk_fen_line               [N_CLUSTERS];
  logic                            scr_trk_probe_valid;
  set_t                            scr_trk_probe_set;
  logic                            trk_scr_probe_ready;
  logic                            scr_trk_clear_valid;
  scrub_update_t                   scr_trk_clear;
  logic                            trk_scr_clear_ready;
  logic                            scr_trk_done_valid;
  trk_t                            scr_trk_done_idx;
  logic                            trk_fen_synd_valid;
  synd_t                           trk_fen_synd;
  logic                            fen_trk_synd_ready;
  logic                            sf_all_init_done;
  logic                            sf_scr_scrub_valid;
  sf_scrub_t                       sf_scr_scrub;
  logic                            sf_scr_deferred;
  logic                            sf_fen_walk_ack;
  line_t                           sf_mem_chk_line;
  logic                            mem_sf_wr_hit;
  logic                            sf_mem_rd_valid;
  mem_req_t                        sf_mem_rd;
  logic                            sf_reg_backinv_event;
  lost_select_t                    reg_sf_lost_select;
  logic                            reg_sf_lost_copy;
  logic                            reg_sf_lost_clear_valid;
  line_t                           reg_sf_lost_clear_line;
  lost_status_t                    sf_reg_lost_status;
  lost_entry_t                     sf_reg_lost_entry;
  logic                            scr_snp_req_valid;
  snp_req_t                        scr_snp_req;
  logic                            snp_scr_req_ready;
  logic                            snp_scr_result_valid;
  snp_result_t                     snp_scr_result;
  cl_vec_t                         snp_fen_timeout;
  cl_vec_t                         snp_fen_credit_timeout;
  line_t                           snp_fen_line               [N_CLUSTERS];
  cl_vec_t                         snp_fen_busy;
  cl_vec_t                         top_fen_busy;
  logic                            snp_fen_synd_valid;
  synd_t                           snp_fen_synd;
  logic                            fen_snp_synd_ready;
  logic        [ 2*N_CLUSTERS-1:0] snp_reg_synd_drop;
  logic                            reg_scr_enable;
  logic            [         15:0] reg_scr_interval;
  logic                            scr_reg_probe_event;
  logic                            scr_reg_deferred_event;
  logic            [          7:0] scr_reg_clear_count;
  logic                            mem_dbuf_wr_valid;
  dbuf_wr_t                        mem_dbuf_wr;
  logic                            dbuf_mem_wr_ready;
  logic                            mem_dbuf_rd_valid;
  dbuf_rd_t                        mem_dbuf_rd;
  logic                            dbuf_mem_rd_ready;
  logic                            dbuf_mem_rd_data_valid;
  data_t                           dbuf_mem_rd_data;
  logic                            mem_fen_synd_valid;
  synd_t                           mem_fen_synd;
  logic                            fen_mem_synd_ready;
  logic                            mem_reg_bresp_error_event;
  cl_vec_t                         rsp_dbuf_rd_valid;
  dbuf_rd_t                        rsp_dbuf_rd                [N_CLUSTERS];
  cl_vec_t                         dbuf_rsp_rd_ready;
  cl_vec_t                         dbuf_rsp_rd_data_valid;
  data_t                           dbuf_rsp_rd_data           [N_CLUSTERS];
  cl_vec_t                         rsp_fen_timeout;
  cl_vec_t                         rsp_trk_line_valid;
  trk_t                            rsp_trk_line_idx           [N_CLUSTERS];
  cl_vec_t                         rsp_fen_err_line_valid;
  line_t                           rsp_fen_err_line           [N_CLUSTERS];
  logic            [TIMEOUT_W-1:0] reg_all_timeout;
  logic                            reg_fen_unfence_valid;
  cl_t                             reg_fen_unfence_cluster;
  logic                            reg_fen_synd_pop;
  logic                            fen_reg_synd_valid;
  synd_t                           fen_reg_synd;
  logic                            fen_reg_synd_overflow;
  logic                            fen_reg_synd_event;
  synd_src_e                       fen_reg_synd_src;
  logic                            fen_reg_synd_drop;
  logic                            fen_reg_fence_event;
  logic        [   CL_COUNT_W-1:0] fen_reg_fence_count;
  coh_state_e                      fen_reg_coh_state          [N_CLUSTERS];
  logic                            fen_reg_walk_busy;

  // The scrub spawn goes to the scrubber and locks the set in the tracker
  assign sf_trk_scrub_valid = sf_scr_scrub_valid;
  assign sf_trk_scrub       = sf_scr_scrub;

  // A leave ends once no transaction of the cluster and no snoop to it is left
  assign top_fen_busy       = trk_fen_busy | snp_fen_busy;

  // ==========================================================================
  // Reset
  // ==========================================================================

  logic sync_all_rst_n;
  logic regs_apb_pready;

  cghn_rst_sync u_rst_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .sync_rst_n(sync_all_rst_n)
  );

  // The register block is in reset until the synchronized release, so the APB
  // port holds pready low until then and takes no transfer.
  assign hn_apb_pready = regs_apb_pready && sync_all_rst_n;

  // ==========================================================================
  // Units
  // ==========================================================================

  cghn_ingress u_ingress (
      .clk   (clk),
      .rst_n (sync_all_rst_n),
      .soc_hn_instance (soc_hn_instance),
      .cl_hn_req_valid (cl_hn_req_valid),
      .cl_hn_req_flit (cl_hn_req_flit),
      .hn_cl_req_credit (hn_cl_req_credit),
      .cl_hn_srsp_valid (cl_hn_srsp_valid),
      .cl_hn_srsp_flit (cl_hn_srsp_flit),
      .hn_cl_srsp_credit (hn_cl_srsp_credit),
      .cl_hn_wdat_valid (cl_hn_wdat_valid),
      .cl_hn_wdat_flit (cl_hn_wdat_flit),
      .hn_cl_wdat_credit (hn_cl_wdat_credit),
      .fen_all_active (fen_all_active),
      .fen_all_join (fen_all_join),
      .ing_trk_req_valid (ing_trk_req_valid),
      .ing_fen_req_pending (ing_fen_req_pending),
      .ing_fen_err_pending (ing_fen_err_pending),
      .ing_trk_req (ing_trk_req),
      .trk_ing_req_ready (trk_ing_req_ready),
      .ing_rsp_err_valid (ing_rsp_err_valid),
      .ing_rsp_err (ing_rsp_err),
      .rsp_ing_err_ready (rsp_ing_err_ready),
      .rsp_ing_rsp_free_valid (rsp_ing_rsp_free_valid),
      .rsp_ing_rsp_free_txn (rsp_ing_rsp_free_txn),
      .rsp_ing_dat_free_valid (rsp_ing_dat_free_valid),
      .rsp_ing_dat_free_txn (rsp_ing_dat_free_txn),
      .ing_snp_srsp_valid (ing_snp_srsp_valid),
      .ing_snp_srsp (ing_snp_srsp),
      .ing_trk_ack_valid (ing_trk_ack_valid),
      .ing_trk_ack_idx (ing_trk_ack_idx),
      .trk_ing_wdat_expect_valid (trk_ing_wdat_expect_valid),
      .trk_ing_wdat_expect_cluster (trk_ing_wdat_expect_cluster),
      .ing_dbuf_wr_valid (ing_dbuf_wr_valid),
      .ing_dbuf_wr (ing_dbuf_wr),
      .dbuf_ing_wr_ready (dbuf_ing_wr_ready),
      .ing_trk_wdat_valid (ing_trk_wdat_valid),
      .ing_trk_wdat (ing_trk_wdat),
      .ing_fen_synd_valid (ing_fen_synd_valid),
      .ing_fen_synd (ing_fen_synd),
      .fen_ing_synd_ready (fen_ing_synd_ready),
      .ing_reg_synd_drop (ing_reg_synd_drop)
  );

  cghn_tracker u_tracker (
      .clk   (clk),
      .rst_n (sync_all_rst_n),
      .ing_trk_req_valid (ing_trk_req_valid),
      .ing_trk_req (ing_trk_req),
      .trk_ing_req_ready (trk_ing_req_ready),
      .ing_trk_ack_valid (ing_trk_ack_valid),
      .ing_trk_ack_idx (ing_trk_ack_idx),
      .ing_trk_wdat_valid (ing_trk_wdat_valid),
      .ing_trk_wdat (ing_trk_wdat),
      .trk_ing_wdat_expect_valid (trk_ing_wdat_expect_valid),
      .trk_ing_wdat_expect_cluster (trk_ing_wdat_expect_cluster),
      .sf_trk_bank_ready (sf_trk_bank_ready),
      .trk_sf_op_valid (trk_sf_op_valid),
      .trk_sf_op (trk_sf_op),
      .trk_sf_int_valid (trk_sf_int_valid),
      .trk_sf_int_idx (trk_sf_int_idx),
      .trk_sf_int_quota_ok (trk_sf_int_quota_ok),
      .sf_trk_dec_valid (sf_trk_dec_valid),
      .sf_trk_dec (sf_trk_dec),
      .sf_trk_backinv_valid (sf_trk_backinv_valid),
      .sf_trk_backinv (sf_trk_backinv),
      .sf_trk_scrub_valid (sf_trk_scrub_valid),
      .sf_trk_scrub (sf_trk_scrub),
      .trk_snp_req_valid (trk_snp_req_valid),
      .trk_snp_req (trk_snp_req),
      .snp_trk_req_ready (snp_trk_req_ready),
      .snp_trk_result_valid (snp_trk_result_valid),
      .snp_trk_result (snp_trk_result),
      .trk_mem_rd_valid (trk_mem_rd_valid),
      .trk_mem_rd (trk_mem_rd),
      .mem_trk_rd_ready (mem_trk_rd_ready),
      .trk_mem_wr_valid (trk_mem_wr_valid),
      .trk_mem_wr (trk_mem_wr),
      .mem_trk_wr_ready (mem_trk_wr_ready),
      .trk_mem_flush_valid (trk_mem_flush_valid),
      .trk_mem_flush (trk_mem_flush),
      .mem_trk_flush_ready (mem_trk_flush_ready),
      .mem_trk_rd_done_valid (mem_trk_rd_done_valid),
      .mem_trk_rd_done (mem_trk_rd_done),
      .mem_trk_wr_drained_valid (mem_trk_wr_drained_valid),
      .mem_trk_wr_drained_idx (mem_trk_wr_drained_idx),
      .mem_trk_flush_done_valid (mem_trk_flush_done_valid),
      .mem_trk_flush_done (mem_trk_flush_done),
      .trk_rsp_req_valid (trk_rsp_req_valid),
      .trk_rsp_req (trk_rsp_req),
      .rsp_trk_req_ready (rsp_trk_req_ready),
      .rsp_trk_sent (rsp_trk_sent),
      .rsp_trk_line_valid (rsp_trk_line_valid),
      .rsp_trk_line_idx (rsp_trk_line_idx),
      .fen_all_active (fen_all_active),
      .fen_all_fenced (fen_all_fenced),
      .fen_all_tick (fen_all_tick),
      .fen_trk_walk_valid (fen_trk_walk_valid),
      .fen_trk_walk (fen_trk_walk),
      .trk_fen_walk_ready (trk_fen_walk_ready),
      .trk_fen_busy (trk_fen_busy),
      .trk_fen_own_busy (trk_fen_own_busy),
      .trk_fen_timeout (trk_fen_timeout),
      .trk_fen_line (trk_fen_line),
      .scr_trk_probe_valid (scr_trk_probe_valid),
      .scr_trk_probe_set (scr_trk_probe_set),
      .trk_scr_probe_ready (trk_scr_probe_ready),
      .scr_trk_clear_valid (scr_trk_clear_valid),
      .scr_trk_clear (scr_trk_clear),
      .trk_scr_clear_ready (trk_scr_clear_ready),
      .scr_trk_done_valid (scr_trk_done_valid),
      .scr_trk_done_idx (scr_trk_done_idx),
      .trk_fen_synd_valid (trk_fen_synd_valid),
      .trk_fen_synd (trk_fen_synd),
      .fen_trk_synd_ready (fen_trk_synd_ready)
  );

  cghn_sf u_sf (
      .clk   (clk),
      .rst_n (sync_all_rst_n),
      .sf_all_init_done (sf_all_init_done),
      .sf_trk_bank_ready (sf_trk_bank_ready),
      .trk_sf_op_valid (trk_sf_op_valid),
      .trk_sf_op (trk_sf_op),
      .trk_sf_int_valid (trk_sf_int_valid),
      .trk_sf_int_idx (trk_sf_int_idx),
      .trk_sf_int_quota_ok (trk_sf_int_quota_ok),
      .fen_all_fenced (fen_all_fenced),
      .sf_trk_dec_valid (sf_trk_dec_valid),
      .sf_trk_dec (sf_trk_dec),
      .sf_trk_backinv_valid (sf_trk_backinv_valid),
      .sf_trk_backinv (sf_trk_backinv),
      .sf_scr_scrub_valid (sf_scr_scrub_valid),
      .sf_scr_scrub (sf_scr_scrub),
      .sf_scr_deferred (sf_scr_deferred),
      .sf_fen_walk_ack (sf_fen_walk_ack),
      .sf_mem_chk_line (sf_mem_chk_line),
      .mem_sf_wr_hit (mem_sf_wr_hit),
      .sf_mem_rd_valid (sf_mem_rd_valid),
      .sf_mem_rd (sf_mem_rd),
      .sf_reg_backinv_event (sf_reg_backinv_event),
      .reg_sf_lost_select (reg_sf_lost_select),
      .reg_sf_lost_copy (reg_sf_lost_copy),
      .reg_sf_lost_clear_valid (reg_sf_lost_clear_valid),
      .reg_sf_lost_clear_line (reg_sf_lost_clear_line),
      .sf_reg_lost_status (sf_reg_lost_status),
      .sf_reg_lost_entry (sf_reg_lost_entry)
  );

  cghn_snoop u_snoop (
      .clk   (clk),
      .rst_n (sync_all_rst_n),
      .soc_hn_instance (soc_hn_instance),
      .trk_snp_req_valid (trk_snp_req_valid),
      .trk_snp_req (trk_snp_req),
      .snp_trk_req_ready (snp_trk_req_ready),
      .scr_snp_req_valid (scr_snp_req_valid),
      .scr_snp_req (scr_snp_req),
      .snp_scr_req_ready (snp_scr_req_ready),
      .hn_cl_snp_valid (hn_cl_snp_valid),
      .hn_cl_snp_flit (hn_cl_snp_flit),
      .cl_hn_snp_credit (cl_hn_snp_credit),
      .ing_snp_srsp_valid (ing_snp_srsp_valid),
      .ing_snp_srsp (ing_snp_srsp),
      .snp_trk_result_valid (snp_trk_result_valid),
      .snp_trk_result (snp_trk_result),
      .snp_scr_result_valid (snp_scr_result_valid),
      .snp_scr_result (snp_scr_result),
      .fen_all_active (fen_all_active),
      .fen_all_ack_next (fen_all_ack_next),
      .fen_all_join (fen_all_join),
      .fen_all_fenced (fen_all_fenced),
      .fen_all_tick (fen_all_tick),
      .snp_fen_timeout (snp_fen_timeout),
      .snp_fen_credit_timeout (snp_fen_credit_timeout),
      .snp_fen_line (snp_fen_line),
      .snp_fen_busy (snp_fen_busy),
      .snp_fen_synd_valid (snp_fen_synd_valid),
      .snp_fen_synd (snp_fen_synd),
      .fen_snp_synd_ready (fen_snp_synd_ready),
      .snp_reg_synd_drop (snp_reg_synd_drop)
  );

  cghn_scrub u_scrub (
      .clk   (clk),
      .rst_n (sync_all_rst_n),
      .reg_scr_enable (reg_scr_enable),
      .reg_scr_interval (reg_scr_interval),
      .scr_trk_probe_valid (scr_trk_probe_valid),
      .scr_trk_probe_set (scr_trk_probe_set),
      .trk_scr_probe_ready (trk_scr_probe_ready),
      .sf_scr_scrub_valid (sf_scr_scrub_valid),
      .sf_scr_scrub (sf_scr_scrub),
      .sf_scr_deferred (sf_scr_deferred),
      .scr_snp_req_valid (scr_snp_req_valid),
      .scr_snp_req (scr_snp_req),
      .snp_scr_req_ready (snp_scr_req_ready),
      .snp_scr_result_valid (snp_scr_result_valid),
      .snp_scr_result (snp_scr_result),
      .scr_trk_clear_valid (scr_trk_clear_valid),
      .scr_trk_clear (scr_trk_clear),
      .trk_scr_clear_ready (trk_scr_clear_ready),
      .scr_trk_done_valid (scr_trk_done_valid),
      .scr_trk_done_idx (scr_trk_done_idx),
      .scr_reg_probe_event (scr_reg_probe_event),
      .scr_reg_deferred_event (scr_reg_deferred_event),
      .scr_reg_clear_count (scr_reg_clear_count)
  );

  cghn_mem u_mem (
      .clk   (clk),
      .rst_n (sync_all_rst_n),
      .soc_hn_instance (soc_hn_instance),
      .sf_mem_chk_line (sf_mem_chk_line),
      .mem_sf_wr_hit (mem_sf_wr_hit),
      .sf_mem_rd_valid (sf_mem_rd_valid),
      .sf_mem_rd (sf_mem_rd),
      .trk_mem_rd_valid (trk_mem_rd_valid),
      .trk_mem_rd (trk_mem_rd),
      .mem_trk_rd_ready (mem_trk_rd_ready),
      .trk_mem_wr_valid (trk_mem_wr_valid),
      .trk_mem_wr (trk_mem_wr),
      .mem_trk_wr_ready (mem_trk_wr_ready),
      .trk_mem_flush_valid (trk_mem_flush_valid),
      .trk_mem_flush (trk_mem_flush),
      .mem_trk_flush_ready (mem_trk_flush_ready),
      .mem_trk_rd_done_valid (mem_trk_rd_done_valid),
      .mem_trk_rd_done (mem_trk_rd_done),
      .mem_trk_wr_drained_valid (mem_trk_wr_drained_valid),
      .mem_trk_wr_drained_idx (mem_trk_wr_drained_idx),
      .mem_trk_flush_done_valid (mem_trk_flush_done_valid),
      .mem_trk_flush_done (mem_trk_flush_done),
      .mem_dbuf_wr_valid (mem_dbuf_wr_valid),
      .mem_dbuf_wr (mem_dbuf_wr),
      .dbuf_mem_wr_ready (dbuf_mem_wr_ready),
      .mem_dbuf_rd_valid (mem_dbuf_rd_valid),
      .mem_dbuf_rd (mem_dbuf_rd),
      .dbuf_mem_rd_ready (dbuf_mem_rd_ready),
      .dbuf_mem_rd_data_valid (dbuf_mem_rd_data_valid),
      .dbuf_mem_rd_data (dbuf_mem_rd_data),
      .hn_axi_arvalid (hn_axi_arvalid),
      .axi_hn_arready (axi_hn_arready),
      .hn_axi_arid (hn_axi_arid),
      .hn_axi_araddr (hn_axi_araddr),
      .hn_axi_arlen (hn_axi_arlen),
      .hn_axi_arsize (hn_axi_arsize),
      .hn_axi_arburst (hn_axi_arburst),
      .axi_hn_rvalid (axi_hn_rvalid),
      .hn_axi_rready (hn_axi_rready),
      .axi_hn_rid (axi_hn_rid),
      .axi_hn_rdata (axi_hn_rdata),
      .axi_hn_rresp (axi_hn_rresp),
      .axi_hn_rlast (axi_hn_rlast),
      .hn_axi_awvalid (hn_axi_awvalid),
      .axi_hn_awready (axi_hn_awready),
      .hn_axi_awid (hn_axi_awid),
      .hn_axi_awaddr (hn_axi_awaddr),
      .hn_axi_awlen (hn_axi_awlen),
      .hn_axi_awsize (hn_axi_awsize),
      .hn_axi_awburst (hn_axi_awburst),
      .hn_axi_wvalid (hn_axi_wvalid),
      .axi_hn_wready (axi_hn_wready),
      .hn_axi_wdata (hn_axi_wdata),
      .hn_axi_wstrb (hn_axi_wstrb),
      .hn_axi_wlast (hn_axi_wlast),
      .axi_hn_bvalid (axi_hn_bvalid),
      .hn_axi_bready (hn_axi_bready),
      .axi_hn_bid (axi_hn_bid),
      .axi_hn_bresp (axi_hn_bresp),
      .mem_fen_synd_valid (mem_fen_synd_valid),
      .mem_fen_synd (mem_fen_synd),
      .fen_mem_synd_ready (fen_mem_synd_ready),
      .mem_reg_bresp_error_event (mem_reg_bresp_error_event)
  );

  cghn_dbuf u_dbuf (
      .clk   (clk),
      .rst_n (sync_all_rst_n),
      .ing_dbuf_wr_valid (ing_dbuf_wr_valid),
      .ing_dbuf_wr (ing_dbuf_wr),
      .dbuf_ing_wr_ready (dbuf_ing_wr_ready),
      .mem_dbuf_wr_valid (mem_dbuf_wr_valid),
      .mem_dbuf_wr (mem_dbuf_wr),
      .dbuf_mem_wr_ready (dbuf_mem_wr_ready),
      .rsp_dbuf_rd_valid (rsp_dbuf_rd_valid),
      .rsp_dbuf_rd (rsp_dbuf_rd),
      .dbuf_rsp_rd_ready (dbuf_rsp_rd_ready),
      .dbuf_rsp_rd_data_valid (dbuf_rsp_rd_data_valid),
      .dbuf_rsp_rd_data (dbuf_rsp_rd_data),
      .mem_dbuf_rd_valid (mem_dbuf_rd_valid),
      .mem_dbuf_rd (mem_dbuf_rd),
      .dbuf_mem_rd_ready (dbuf_mem_rd_ready),
      .dbuf_mem_rd_data_valid (dbuf_mem_rd_data_valid),
      .dbuf_mem_rd_data (dbuf_mem_rd_data)
  );

  cghn_rsp u_rsp (
      .clk   (clk),
      .rst_n (sync_all_rst_n),
      .trk_rsp_req_valid (trk_rsp_req_valid),
      .trk_rsp_req (trk_rsp_req),
      .rsp_trk_req_ready (rsp_trk_req_ready),
      .ing_rsp_err_valid (ing_rsp_err_valid),
      .ing_rsp_err (ing_rsp_err),
      .rsp_ing_err_ready (rsp_ing_err_ready),
      .rsp_fen_err_pending (rsp_fen_err_pending),
      .rsp_trk_sent (rsp_trk_sent),
      .rsp_ing_rsp_free_valid (rsp_ing_rsp_free_valid),
      .rsp_ing_rsp_free_txn (rsp_ing_rsp_free_txn),
      .rsp_ing_dat_free_valid (rsp_ing_dat_free_valid),
      .rsp_ing_dat_free_txn (rsp_ing_dat_free_txn),
      .rsp_dbuf_rd_valid (rsp_dbuf_rd_valid),
      .rsp_dbuf_rd (rsp_dbuf_rd),
      .dbuf_rsp_rd_ready (dbuf_rsp_rd_ready),
      .dbuf_rsp_rd_data_valid (dbuf_rsp_rd_data_valid),
      .dbuf_rsp_rd_data (dbuf_rsp_rd_data),
      .hn_cl_rsp_valid (hn_cl_rsp_valid),
      .hn_cl_rsp_flit (hn_cl_rsp_flit),
      .cl_hn_rsp_credit (cl_hn_rsp_credit),
      .hn_cl_dat_valid (hn_cl_dat_valid),
      .hn_cl_dat_flit (hn_cl_dat_flit),
      .cl_hn_dat_credit (cl_hn_dat_credit),
      .fen_all_active (fen_all_active),
      .fen_all_ack_next (fen_all_ack_next),
      .fen_all_join (fen_all_join),
      .fen_all_fenced (fen_all_fenced),
      .fen_all_tick (fen_all_tick),
      .rsp_fen_timeout (rsp_fen_timeout),
      .rsp_fen_unique_dirty (rsp_fen_unique_dirty),
      .rsp_trk_line_valid (rsp_trk_line_valid),
      .rsp_trk_line_idx (rsp_trk_line_idx),
      .rsp_fen_err_line_valid (rsp_fen_err_line_valid),
      .rsp_fen_err_line (rsp_fen_err_line)
  );

  cghn_fence u_fence (
      .clk   (clk),
      .rst_n (sync_all_rst_n),
      .cl_hn_coh_req (cl_hn_coh_req),
      .hn_cl_coh_ack (hn_cl_coh_ack),
      .sf_all_init_done (sf_all_init_done),
      .fen_all_active (fen_all_active),
      .fen_all_ack_next (fen_all_ack_next),
      .fen_all_join (fen_all_join),
      .fen_all_fenced (fen_all_fenced),
      .fen_all_tick (fen_all_tick),
      .reg_all_timeout (reg_all_timeout),
      .snp_fen_timeout (snp_fen_timeout),
      .snp_fen_credit_timeout (snp_fen_credit_timeout),
      .snp_fen_line (snp_fen_line),
      .trk_fen_timeout (trk_fen_timeout),
      .trk_fen_line (trk_fen_line),
      .rsp_fen_timeout (rsp_fen_timeout),
      .rsp_fen_err_line_valid (rsp_fen_err_line_valid),
      .rsp_fen_err_line (rsp_fen_err_line),
      .rsp_fen_unique_dirty (rsp_fen_unique_dirty),
      .trk_fen_busy (top_fen_busy),
      .trk_fen_own_busy (trk_fen_own_busy),
      .ing_fen_req_pending (ing_fen_req_pending),
      .ing_fen_err_pending (ing_fen_err_pending),
      .rsp_fen_err_pending (rsp_fen_err_pending),
      .fen_trk_walk_valid (fen_trk_walk_valid),
      .fen_trk_walk (fen_trk_walk),
      .trk_fen_walk_ready (trk_fen_walk_ready),
      .sf_fen_walk_ack (sf_fen_walk_ack),
      .reg_fen_unfence_valid (reg_fen_unfence_valid),
      .reg_fen_unfence_cluster (reg_fen_unfence_cluster),
      .ing_fen_synd_valid (ing_fen_synd_valid),
      .ing_fen_synd (ing_fen_synd),
      .fen_ing_synd_ready (fen_ing_synd_ready),
      .trk_fen_synd_valid (trk_fen_synd_valid),
      .trk_fen_synd (trk_fen_synd),
      .fen_trk_synd_ready (fen_trk_synd_ready),
      .snp_fen_synd_valid (snp_fen_synd_valid),
      .snp_fen_synd (snp_fen_synd),
      .fen_snp_synd_ready (fen_snp_synd_ready),
      .mem_fen_synd_valid (mem_fen_synd_valid),
      .mem_fen_synd (mem_fen_synd),
      .fen_mem_synd_ready (fen_mem_synd_ready),
      .reg_fen_synd_pop (reg_fen_synd_pop),
      .fen_reg_synd_valid (fen_reg_synd_valid),
      .fen_reg_synd (fen_reg_synd),
      .fen_reg_synd_overflow (fen_reg_synd_overflow),
      .fen_reg_synd_event (fen_reg_synd_event),
      .fen_reg_synd_src (fen_reg_synd_src),
      .fen_reg_synd_drop (fen_reg_synd_drop),
      .fen_reg_fence_event (fen_reg_fence_event),
      .fen_reg_fence_count (fen_reg_fence_count),
      .fen_reg_coh_state (fen_reg_coh_state),
      .fen_reg_walk_busy (fen_reg_walk_busy)
  );

  cghn_regs u_regs (
      .clk   (clk),
      .rst_n (sync_all_rst_n),
      .apb_hn_psel (apb_hn_psel),
      .apb_hn_penable (apb_hn_penable),
      .apb_hn_pwrite (apb_hn_pwrite),
      .apb_hn_paddr (apb_hn_paddr),
      .apb_hn_pwdata (apb_hn_pwdata),
      .hn_apb_prdata (hn_apb_prdata),
      .hn_apb_pready (regs_apb_pready),
      .hn_apb_pslverr (hn_apb_pslverr),
      .hn_soc_irq (hn_soc_irq),
      .soc_hn_instance (soc_hn_instance),
      .reg_scr_enable (reg_scr_enable),
      .reg_scr_interval (reg_scr_interval),
      .reg_all_timeout (reg_all_timeout),
      .reg_fen_unfence_valid (reg_fen_unfence_valid),
      .reg_fen_unfence_cluster (reg_fen_unfence_cluster),
      .reg_fen_synd_pop (reg_fen_synd_pop),
      .sf_all_init_done (sf_all_init_done),
      .fen_reg_coh_state (fen_reg_coh_state),
      .fen_reg_walk_busy (fen_reg_walk_busy),
      .fen_reg_synd_valid (fen_reg_synd_valid),
      .fen_reg_synd (fen_reg_synd),
      .fen_reg_synd_overflow (fen_reg_synd_overflow),
      .fen_reg_synd_event (fen_reg_synd_event),
      .fen_reg_synd_src (fen_reg_synd_src),
      .fen_reg_synd_drop (fen_reg_synd_drop),
      .ing_reg_synd_drop (ing_reg_synd_drop),
      .snp_reg_synd_drop (snp_reg_synd_drop),
      .fen_reg_fence_event (fen_reg_fence_event),
      .fen_reg_fence_count (fen_reg_fence_count),
      .sf_reg_backinv_event (sf_reg_backinv_event),
      .scr_reg_probe_event (scr_reg_probe_event),
      .scr_reg_deferred_event (scr_reg_deferred_event),
      .scr_reg_clear_count (scr_reg_clear_count),
      .mem_reg_bresp_error_event (mem_reg_bresp_error_event),
      .reg_sf_lost_select (reg_sf_lost_select),
      .reg_sf_lost_copy (reg_sf_lost_copy),
      .reg_sf_lost_clear_valid (reg_sf_lost_clear_valid),
      .reg_sf_lost_clear_line (reg_sf_lost_clear_line),
      .sf_reg_lost_status (sf_reg_lost_status),
      .sf_reg_lost_entry (sf_reg_lost_entry)
  );

endmodule
