// ============================================================================
// cghn_mem.sv : AXI4 memory port with write ordering table
// ============================================================================

module cghn_mem
  import cghn_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  inst_t                          soc_hn_instance,
    input  line_t                          sf_mem_chk_line,
    output logic                           mem_sf_wr_hit,
    input  logic                           sf_mem_rd_valid,
    input  mem_req_t                       sf_mem_rd,
    input  logic                           trk_mem_rd_valid,
    input  mem_req_t                       trk_mem_rd,
    output logic                           mem_trk_rd_ready,
    input  logic                           trk_mem_wr_valid,
    input  mem_wr_t                        trk_mem_wr,
    output logic                           mem_trk_wr_ready,
    input  logic                           trk_mem_flush_valid,
    input  mem_req_t                       trk_mem_flush,
    output logic                           mem_trk_flush_ready,
    output logic                           mem_trk_rd_done_valid,
    output mem_rd_done_t                   mem_trk_rd_done,
    output logic                           mem_trk_wr_drained_valid,
    output trk_t                           mem_trk_wr_drained_idx,
    output logic                           mem_trk_flush_done_valid,
    output mem_flush_done_t                mem_trk_flush_done,
    output logic                           mem_dbuf_wr_valid,
    output dbuf_wr_t                       mem_dbuf_wr,
    input  logic                           dbuf_mem_wr_ready,
    output logic                           mem_dbuf_rd_valid,
    output dbuf_rd_t                       mem_dbuf_rd,
    input  logic                           dbuf_mem_rd_ready,
    input  logic                           dbuf_mem_rd_data_valid,
    input  data_t                          dbuf_mem_rd_data,
    output logic                           hn_axi_arvalid,
    input  logic                           axi_hn_arready,
    output logic            [AXI_ID_W-1:0] hn_axi_arid,
    output addr_t                          hn_axi_araddr,
    output logic            [         7:0] hn_axi_arlen,
    output logic            [         2:0] hn_axi_arsize,
    output logic            [         1:0] hn_axi_arburst,
    input  logic                           axi_hn_rvalid,
    output logic                           hn_axi_rready,
    input  logic            [AXI_ID_W-1:0] axi_hn_rid,
    input  data_t                          axi_hn_rdata,
    input  logic            [         1:0] axi_hn_rresp,
    input  logic                           axi_hn_rlast,
    output logic                           hn_axi_awvalid,
    input  logic                           axi_hn_awready,
    output logic            [AXI_ID_W-1:0] hn_axi_awid,
    output addr_t                          hn_axi_awaddr,
    output logic            [         7:0] hn_axi_awlen,
    output logic            [         2:0] hn_axi_awsize,
    output logic            [         1:0] hn_axi_awburst,
    output logic                           hn_axi_wvalid,
    input  logic                           axi_hn_wready,
    output data_t                          hn_axi_wdata,
    output logic            [DATA_W/8-1:0] hn_axi_wstrb,
    output logic                           hn_axi_wlast,
    input  logic                           axi_hn_bvalid,
    output logic                           hn_axi_bready,
    input  logic            [AXI_ID_W-1:0] axi_hn_bid,
    input  logic            [         1:0] axi_hn_bresp,
    output logic                           mem_fen_synd_valid,
    output synd_t                          mem_fen_synd,
    input  logic                           fen_mem_synd_ready,
    output logic                           mem_reg_bresp_error_event
);

  logic  [WR_TABLE_DEPTH-1:0] table_valid;
  line_t                      table_line        [WR_TABLE_DEPTH];
  trk_t                       table_trk         [WR_TABLE_DEPTH];
  cl_t                        table_cluster     [WR_TABLE_DEPTH];
  logic  [WR_TABLE_DEPTH-1:0] table_free;
  logic  [WR_TABLE_DEPTH-1:0] table_aw_eligible;
  logic  [WR_TABLE_DEPTH-1:0] chk_match;
  logic                       aw_take_valid;
  logic  [       WR_ID_W-1:0] aw_take_id;
  logic                       b_free_valid;
  logic  [       WR_ID_W-1:0] b_free_id;
  logic                       b_free_error;
  logic                       b_synd_valid;
  synd_t                      b_synd;
  logic                       b_synd_take;

  // ==========================================================================
  // Outstanding-write table
  // ==========================================================================

  cghn_mem_wtab u_wtab (
      .clk              (clk),
      .rst_n            (rst_n),
      .trk_mem_wr_valid (trk_mem_wr_valid),
      .trk_mem_wr       (trk_mem_wr),
      .mem_trk_wr_ready (mem_trk_wr_ready),
      .aw_take_valid    (aw_take_valid),
      .aw_take_id       (aw_take_id),
      .b_free_valid     (b_free_valid),
      .b_free_id        (b_free_id),
      .table_valid      (table_valid),
      .table_line       (table_line),
      .table_trk        (table_trk),
      .table_cluster    (table_cluster),
      .table_free       (table_free),
      .table_aw_eligible(table_aw_eligible)
  );

  // Read-stage compare for the snoop filter
  cghn_mem_match u_chk_match (
      .match_line (sf_mem_chk_line),
      .table_valid(table_valid),
      .table_line (table_line),
      .match_hit  (chk_match)
  );

  assign mem_sf_wr_hit = chk_match != '0;

  // ==========================================================================
  // Reads
  // ==========================================================================

  cghn_mem_ar u_ar (
      .clk             (clk),
      .rst_n           (rst_n),
      .soc_hn_instance (soc_hn_instance),
      .sf_mem_rd_valid (sf_mem_rd_valid),
      .sf_mem_rd       (sf_mem_rd),
      .trk_mem_rd_valid(trk_mem_rd_valid),
      .trk_mem_rd      (trk_mem_rd),
      .mem_trk_rd_ready(mem_trk_rd_ready),
      .table_valid     (table_valid),
      .table_line      (table_line),
      .table_free      (table_free),
      .hn_axi_arvalid  (hn_axi_arvalid),
      .axi_hn_arready  (axi_hn_arready),
      .hn_axi_arid     (hn_axi_arid),
      .hn_axi_araddr   (hn_axi_araddr),
      .hn_axi_arlen    (hn_axi_arlen),
      .hn_axi_arsize   (hn_axi_arsize),
      .hn_axi_arburst  (hn_axi_arburst)
  );

  cghn_mem_r u_r (
      .clk                  (clk),
      .rst_n                (rst_n),
      .axi_hn_rvalid        (axi_hn_rvalid),
      .hn_axi_rready        (hn_axi_rready),
      .axi_hn_rid           (axi_hn_rid),
      .axi_hn_rdata         (axi_hn_rdata),
      .axi_hn_rresp         (axi_hn_rresp),
      .axi_hn_rlast         (axi_hn_rlast),
      .mem_dbuf_wr_valid    (mem_dbuf_wr_valid),
      .mem_dbuf_wr          (mem_dbuf_wr),
      .dbuf_mem_wr_ready    (dbuf_mem_wr_ready),
      .mem_trk_rd_done_valid(mem_trk_rd_done_valid),
      .mem_trk_rd_done      (mem_trk_rd_done)
  );

  // ==========================================================================
  // Writes
  // ==========================================================================

  cghn_mem_w u_w (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .soc_hn_instance         (soc_hn_instance),
      .table_aw_eligible       (table_aw_eligible),
      .table_line              (table_line),
      .table_trk               (table_trk),
      .aw_take_valid           (aw_take_valid),
      .aw_take_id              (aw_take_id),
      .mem_dbuf_rd_valid       (mem_dbuf_rd_valid),
      .mem_dbuf_rd             (mem_dbuf_rd),
      .dbuf_mem_rd_ready       (dbuf_mem_rd_ready),
      .dbuf_mem_rd_data_valid  (dbuf_mem_rd_data_valid),
      .dbuf_mem_rd_data        (dbuf_mem_rd_data),
      .mem_trk_wr_drained_valid(mem_trk_wr_drained_valid),
      .mem_trk_wr_drained_idx  (mem_trk_wr_drained_idx),
      .hn_axi_awvalid          (hn_axi_awvalid),
      .axi_hn_awready          (axi_hn_awready),
      .hn_axi_awid             (hn_axi_awid),
      .hn_axi_awaddr           (hn_axi_awaddr),
      .hn_axi_awlen            (hn_axi_awlen),
      .hn_axi_awsize           (hn_axi_awsize),
      .hn_axi_awburst          (hn_axi_awburst),
      .hn_axi_wvalid           (hn_axi_wvalid),
      .axi_hn_wready           (axi_hn_wready),
      .hn_axi_wdata            (hn_axi_wdata),
      .hn_axi_wstrb            (hn_axi_wstrb),
      .hn_axi_wlast            (hn_axi_wlast)
  );

  cghn_mem_b u_b (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .axi_hn_bvalid            (axi_hn_bvalid),
      .hn_axi_bready            (hn_axi_bready),
      .axi_hn_bid               (axi_hn_bid),
      .axi_hn_bresp             (axi_hn_bresp),
      .table_line               (table_line),
      .table_trk                (table_trk),
      .table_cluster            (table_cluster),
      .b_free_valid             (b_free_valid),
      .b_free_id                (b_free_id),
      .b_free_error             (b_free_error),
      .b_synd_valid             (b_synd_valid),
      .b_synd                   (b_synd),
      .b_synd_take              (b_synd_take),
      .mem_reg_bresp_error_event(mem_reg_bresp_error_event)
  );

  cghn_mem_flush u_flush (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .trk_mem_flush_valid     (trk_mem_flush_valid),
      .trk_mem_flush           (trk_mem_flush),
      .mem_trk_flush_ready     (mem_trk_flush_ready),
      .table_valid             (table_valid),
      .table_line              (table_line),
      .table_free              (table_free),
      .b_free_error            (b_free_error),
      .mem_trk_flush_done_valid(mem_trk_flush_done_valid),
      .mem_trk_flush_done      (mem_trk_flush_done)
  );

  // ==========================================================================
  // Write error syndromes
  // ==========================================================================

  // A read error is logged by the tracker entry of the read, which knows its
  // requester and line, so only write errors leave here.
  assign mem_fen_synd_valid = b_synd_valid;
  assign mem_fen_synd       = b_synd;
  assign b_synd_take        = b_synd_valid && fen_mem_synd_ready;

endmodule
