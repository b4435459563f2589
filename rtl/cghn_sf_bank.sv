// ============================================================================
// cghn_sf_bank.sv : one snoop filter bank, entry and touched arrays
// ============================================================================

module cghn_sf_bank
  import cghn_pkg::*;
(
    input  logic     clk,
    input  logic     rst_n,
    input  logic     bank_init_write,
    input  row_t     bank_init_row,
    input  logic     bank_read_i,
    input  row_t     bank_read_row_i,
    input  logic     bank_write_w,
    input  row_t     bank_write_row_w,
    input  sf_set_t  bank_write_set_w,
    input  way_vec_t bank_write_touched_w,
    output sf_set_t  bank_read_set_r,
    output way_vec_t bank_read_touched_r
);

  localparam int unsigned SET_BITS = SF_WAYS * ENTRY_W;

  logic                    ram_en;
  logic                    ram_we;
  row_t                    ram_addr;
  logic     [SET_BITS-1:0] entry_wdata;
  logic     [SET_BITS-1:0] entry_rdata;
  way_vec_t                touch_wdata;
  way_vec_t                touch_rdata;

  // Port select
  always_comb begin
    ram_en      = bank_init_write || bank_write_w || bank_read_i;
    ram_we      = bank_init_write || bank_write_w;
    ram_addr    = bank_read_row_i;
    entry_wdata = SET_BITS'(bank_write_set_w);
    touch_wdata = bank_write_touched_w;
    if (bank_init_write) begin
      ram_addr    = bank_init_row;
      entry_wdata = '0;
      touch_wdata = '0;
    end else if (bank_write_w) begin
      ram_addr = bank_write_row_w;
    end
  end

  // Arrays
  cghn_ram_1p #(
      .DEPTH(ROWS),
      .WIDTH(SET_BITS)
  ) u_entry_ram (
      .clk      (clk),
      .rst_n    (rst_n),
      .ram_en   (ram_en),
      .ram_we   (ram_we),
      .ram_addr (ram_addr),
      .ram_wdata(entry_wdata),
      .ram_rdata(entry_rdata)
  );

  cghn_ram_1p #(
      .DEPTH(ROWS),
      .WIDTH(SF_WAYS)
  ) u_touched_ram (
      .clk      (clk),
      .rst_n    (rst_n),
      .ram_en   (ram_en),
      .ram_we   (ram_we),
      .ram_addr (ram_addr),
      .ram_wdata(touch_wdata),
      .ram_rdata(touch_rdata)
  );

  assign bank_read_set_r = sf_set_t'(entry_rdata);
  assign bank_read_touched_r = touch_rdata;

endmodule
