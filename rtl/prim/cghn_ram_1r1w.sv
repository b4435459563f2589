// ============================================================================
// cghn_ram_1r1w.sv : 1R1W RAM wrapper over flops or macros
// ============================================================================

// A read of the word written in the same cycle returns the old word, on flops
// and macros alike. Readers that need the new word bypass it themselves.
module cghn_ram_1r1w #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 256
) (
    input  logic                     clk,
    // Only the read select of a depth-tiled array is reset.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                     rst_n,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                     ram_we,
    input  logic [$clog2(DEPTH)-1:0] ram_waddr,
    input  logic [        WIDTH-1:0] ram_wdata,
    input  logic                     ram_re,
    input  logic [$clog2(DEPTH)-1:0] ram_raddr,
    output logic [        WIDTH-1:0] ram_rdata
);

  // ==========================================================================
  // Mapping
  // ==========================================================================

  localparam int unsigned ADDR_WIDTH = $clog2(DEPTH);
  localparam int unsigned MACRO_MIN_BITS = 4096;
  localparam bit USE_FLOPS = DEPTH * WIDTH < MACRO_MIN_BITS;
  localparam int unsigned MACRO_DEPTH = 64;
  localparam int unsigned MACRO_WIDTH = 64;
  localparam int unsigned MACRO_ADDR_WIDTH = $clog2(MACRO_DEPTH);
  localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int unsigned COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int unsigned PADDED_WIDTH = COLUMNS * MACRO_WIDTH;

  if (DEPTH < 2) begin : g_depth_check
    $error("cghn_ram_1r1w needs DEPTH of at least 2");
  end

  // ==========================================================================
  // Storage
  // ==========================================================================

  if (USE_FLOPS) begin : g_flops
    logic [WIDTH-1:0] memory[DEPTH];

    always_ff @(posedge clk) begin
      if (ram_we) begin
        memory[ram_waddr] <= ram_wdata;
      end
    end

    always_ff @(posedge clk) begin
      if (ram_re) begin
        ram_rdata <= memory[ram_raddr];
      end
    end
  end else begin : g_macros
    logic [MACRO_ADDR_WIDTH-1:0] macro_waddr_s0;
    logic [MACRO_ADDR_WIDTH-1:0] macro_raddr_s0;
    logic [PADDED_WIDTH-1:0] macro_wdata_s0;
    logic [ROWS-1:0] row_write_s0;
    logic [ROWS-1:0] row_read_s0;
    // The pad bits of the last column are never read.
    /* verilator lint_off UNUSEDSIGNAL */
    logic [ROWS-1:0][PADDED_WIDTH-1:0] row_rdata_s1;
    /* verilator lint_on UNUSEDSIGNAL */

    assign macro_waddr_s0 = MACRO_ADDR_WIDTH'(ram_waddr);
    assign macro_raddr_s0 = MACRO_ADDR_WIDTH'(ram_raddr);
    assign macro_wdata_s0 = PADDED_WIDTH'(ram_wdata);

    // Row select
    if (ROWS == 1) begin : g_one_row
      assign row_write_s0 = ram_we;
      assign row_read_s0  = ram_re;
      assign ram_rdata    = row_rdata_s1[0][WIDTH-1:0];
    end else begin : g_rows
      localparam int unsigned ROW_WIDTH = ADDR_WIDTH - MACRO_ADDR_WIDTH;

      logic [ROW_WIDTH-1:0] write_row_s0;
      logic [ROW_WIDTH-1:0] read_row_s0;
      logic [ROW_WIDTH-1:0] read_row_s1;

      assign write_row_s0 = ram_waddr[ADDR_WIDTH-1:MACRO_ADDR_WIDTH];
      assign read_row_s0  = ram_raddr[ADDR_WIDTH-1:MACRO_ADDR_WIDTH];

      for (genvar r = 0; r < ROWS; r++) begin : g_row_enable
        assign row_write_s0[r] = ram_we && (write_row_s0 == ROW_WIDTH'(r));
        assign row_read_s0[r]  = ram_re && (read_row_s0 == ROW_WIDTH'(r));
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          read_row_s1 <= '0;
        end else if (ram_re) begin
          read_row_s1 <= read_row_s0;
        end
      end

      assign ram_rdata = row_rdata_s1[read_row_s1][WIDTH-1:0];
    end

    // Macro tiles
    for (genvar r = 0; r < ROWS; r++) begin : g_row
      for (genvar c = 0; c < COLUMNS; c++) begin : g_column
        fakeregfile_64x64 u_macro (
            .wclk     (clk),
            .wen_in   (row_write_s0[r]),
            .waddr_in (macro_waddr_s0),
            .wdata_in (macro_wdata_s0[c*MACRO_WIDTH+:MACRO_WIDTH]),
            .wmask_in ({MACRO_WIDTH{1'b1}}),
            .rclk     (clk),
            .ren_in   (row_read_s0[r]),
            .raddr_in (macro_raddr_s0),
            .rdata_out(row_rdata_s1[r][c*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end
  end

endmodule
