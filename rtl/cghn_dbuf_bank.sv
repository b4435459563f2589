// ============================================================================
// cghn_dbuf_bank.sv : one beat bank with write and read arbiters
// ============================================================================

module cghn_dbuf_bank
  import cghn_pkg::*;
#(
    parameter int unsigned WRITERS = 2,
    parameter int unsigned READERS = 2
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic  [WRITERS-1:0] bank_wr_req,
    input  trk_t                bank_wr_idx [WRITERS],
    input  data_t               bank_wr_data[WRITERS],
    output logic  [WRITERS-1:0] bank_wr_gnt,
    input  logic  [READERS-1:0] bank_rd_req,
    input  trk_t                bank_rd_idx [READERS],
    output logic  [READERS-1:0] bank_rd_gnt,
    output data_t               bank_rd_data
);

  localparam int unsigned WRITER_W = $clog2(WRITERS);
  localparam int unsigned READER_W = $clog2(READERS);

  logic  [WRITER_W-1:0] wr_pick_id;
  logic  [READER_W-1:0] rd_pick_id;
  logic                 ram_we;
  trk_t                 ram_waddr;
  data_t                ram_wdata;
  logic                 ram_re;
  trk_t                 ram_raddr;

  // ==========================================================================
  // Arbiters
  // ==========================================================================

  // Every request is taken in the cycle it is granted, so both pointers
  // move on every grant.
  cghn_rr_arb #(
      .N(WRITERS)
  ) u_wr_arb (
      .clk          (clk),
      .rst_n        (rst_n),
      .arb_req      (bank_wr_req),
      .arb_advance  (ram_we),
      .arb_gnt      (bank_wr_gnt),
      .arb_gnt_index(wr_pick_id)
  );

  cghn_rr_arb #(
      .N(READERS)
  ) u_rd_arb (
      .clk          (clk),
      .rst_n        (rst_n),
      .arb_req      (bank_rd_req),
      .arb_advance  (ram_re),
      .arb_gnt      (bank_rd_gnt),
      .arb_gnt_index(rd_pick_id)
  );

  assign ram_we    = bank_wr_req != '0;
  assign ram_waddr = (32'(wr_pick_id) < WRITERS) ? bank_wr_idx[wr_pick_id] : '0;
  assign ram_wdata = (32'(wr_pick_id) < WRITERS) ? bank_wr_data[wr_pick_id] : '0;
  assign ram_re    = bank_rd_req != '0;
  assign ram_raddr = (32'(rd_pick_id) < READERS) ? bank_rd_idx[rd_pick_id] : '0;

  // ==========================================================================
  // Array
  // ==========================================================================

  // A read of the line written in the same cycle returns the old data. The
  // tracker never orders such a read, so no bypass is kept.
  cghn_ram_1r1w #(
      .DEPTH(TRK_DEPTH),
      .WIDTH(DATA_W)
  ) u_ram (
      .clk      (clk),
      .rst_n    (rst_n),
      .ram_we   (ram_we),
      .ram_waddr(ram_waddr),
      .ram_wdata(ram_wdata),
      .ram_re   (ram_re),
      .ram_raddr(ram_raddr),
      .ram_rdata(bank_rd_data)
  );

endmodule
