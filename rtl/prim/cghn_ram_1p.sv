// ============================================================================
// cghn_ram_1p.sv : one-port RAM wrapper over flops or macros
// ============================================================================

module cghn_ram_1p #(
    parameter int unsigned DEPTH = 512,
    parameter int unsigned WIDTH = 256
) (
    input  logic                     clk,
    // Only the read select of a depth-tiled array is reset.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                     rst_n,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                     ram_en,
    input  logic                     ram_we,
    input  logic [$clog2(DEPTH)-1:0] ram_addr,
    input  logic [        WIDTH-1:0] ram_wdata,
    output logic [        WIDTH-1:0] ram_rdata
);

  // ==========================================================================
  // Mapping
  // ==========================================================================

  localparam int unsigned ADDR_WIDTH = $clog2(DEPTH);
  // An array of 4,096 bits or more maps onto macros, so the default age
  // array of 512 by 8 takes one fakeram_512x8.
  localparam int unsigned MACRO_MIN_BITS = 4096;
  localparam bit USE_FLOPS = DEPTH * WIDTH < MACRO_MIN_BITS;
  localparam int unsigned WIDE_MIN_WIDTH = 64;
  localparam bit USE_WIDE = WIDTH >= WIDE_MIN_WIDTH;
  localparam int unsigned MACRO_DEPTH = USE_WIDE ? 256 : 512;
  localparam int unsigned MACRO_WIDTH = USE_WIDE ? 256 : 8;
  localparam int unsigned MACRO_ADDR_WIDTH = $clog2(MACRO_DEPTH);
  localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int unsigned COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int unsigned PADDED_WIDTH = COLUMNS * MACRO_WIDTH;

  if (DEPTH < 2) begin : g_depth_check
    $error("cghn_ram_1p needs DEPTH of at least 2");
  end

  // ==========================================================================
  // Storage
  // ==========================================================================

  if (USE_FLOPS) begin : g_flops
    logic [WIDTH-1:0] memory[DEPTH];

    always_ff @(posedge clk) begin
      if (ram_en && ram_we) begin
        memory[ram_addr] <= ram_wdata;
      end
    end

    always_ff @(posedge clk) begin
      if (ram_en && !ram_we) begin
        ram_rdata <= memory[ram_addr];
      end
    end
  end else begin : g_macros
    logic [MACRO_ADDR_WIDTH-1:0] macro_addr_s0;
    logic [PADDED_WIDTH-1:0] macro_wdata_s0;
    logic [ROWS-1:0] row_enable_s0;
    // The pad bits of the last column are never read.
    /* verilator lint_off UNUSEDSIGNAL */
    logic [ROWS-1:0][PADDED_WIDTH-1:0] row_rdata_s1;
    /* verilator lint_on UNUSEDSIGNAL */

    assign macro_addr_s0  = MACRO_ADDR_WIDTH'(ram_addr);
    assign macro_wdata_s0 = PADDED_WIDTH'(ram_wdata);

    // Row select
    if (ROWS == 1) begin : g_one_row
      assign row_enable_s0 = ram_en;
      assign ram_rdata     = row_rdata_s1[0][WIDTH-1:0];
    end else begin : g_rows
      localparam int unsigned ROW_WIDTH = ADDR_WIDTH - MACRO_ADDR_WIDTH;

      logic [ROW_WIDTH-1:0] row_s0;
      logic [ROW_WIDTH-1:0] read_row_s1;

      assign row_s0 = ram_addr[ADDR_WIDTH-1:MACRO_ADDR_WIDTH];

      for (genvar r = 0; r < ROWS; r++) begin : g_row_enable
        assign row_enable_s0[r] = ram_en && (row_s0 == ROW_WIDTH'(r));
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          read_row_s1 <= '0;
        end else if (ram_en && !ram_we) begin
          read_row_s1 <= row_s0;
        end
      end

      assign ram_rdata = row_rdata_s1[read_row_s1][WIDTH-1:0];
    end

    // Macro tiles
    for (genvar r = 0; r < ROWS; r++) begin : g_row
      for (genvar c = 0; c < COLUMNS; c++) begin : g_column
        if (USE_WIDE) begin : g_wide
          fakeram7_256x256 u_macro (
              .clk    (clk),
              .ce_in  (row_enable_s0[r]),
              .we_in  (ram_we),
              .addr_in(macro_addr_s0),
              .wd_in  (macro_wdata_s0[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (row_rdata_s1[r][c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else begin : g_narrow
          fakeram_512x8 u_macro (
              .clk    (clk),
              .ce_in  (row_enable_s0[r]),
              .we_in  (ram_we),
              .addr_in(macro_addr_s0),
              .wd_in  (macro_wdata_s0[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (row_rdata_s1[r][c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end
      end
    end
  end

endmodule
