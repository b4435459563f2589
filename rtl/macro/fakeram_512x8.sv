// ============================================================================
// fakeram_512x8.sv : simulation model of the 512x8 one-port macro
// ============================================================================

module fakeram_512x8 (
    input  logic       clk,
    input  logic       ce_in,
    input  logic       we_in,
    input  logic [8:0] addr_in,
    input  logic [7:0] wd_in,
    output logic [7:0] rd_out
);

  localparam int unsigned DEPTH = 512;
  localparam int unsigned WIDTH = 8;

  logic [WIDTH-1:0] memory[DEPTH];

  // A write replaces the whole word and leaves rd_out unchanged.
  always_ff @(posedge clk) begin
    if (ce_in && we_in) begin
      memory[addr_in] <= wd_in;
    end
  end

  always_ff @(posedge clk) begin
    if (ce_in && !we_in) begin
      rd_out <= memory[addr_in];
    end
  end

endmodule
