// ============================================================================
// cghn_slc_tag_bank.sv : one tag bank of the system cache slice
// ============================================================================

module cghn_slc_tag_bank
  import cghn_slc_pkg::*;
(
    input  logic     clk,
    input  logic     rst_n,
    input  logic     bank_read_s1,
    input  row_t     bank_read_row_s1,
    input  logic     bank_write_s3,
    input  row_t     bank_write_row_s3,
    input  tag_set_t bank_write_set_s3,
    output tag_set_t bank_read_set_s2
);

  logic                 ram_en;
  logic                 ram_we;
  row_t                 ram_addr;
  logic [TAG_SET_W-1:0] ram_wdata;
  logic [TAG_SET_W-1:0] ram_rdata;

  // Port select
  assign ram_en    = bank_read_s1 || bank_write_s3;
  assign ram_we    = bank_write_s3;
  assign ram_addr  = bank_write_s3 ? bank_write_row_s3 : bank_read_row_s1;
  assign ram_wdata = TAG_SET_W'(bank_write_set_s3);

  // Array
  cghn_ram_1p #(
      .DEPTH(ROWS),
      .WIDTH(TAG_SET_W)
  ) u_ram (
      .clk      (clk),
      .rst_n    (rst_n),
      .ram_en   (ram_en),
      .ram_we   (ram_we),
      .ram_addr (ram_addr),
      .ram_wdata(ram_wdata),
      .ram_rdata(ram_rdata)
  );

  assign bank_read_set_s2 = tag_set_t'(ram_rdata);

endmodule
