// ============================================================================
// fakeram7_256x256.sv : simulation model of the 256x256 one-port macro
// ============================================================================

module fakeram7_256x256 (
    input  logic         clk,
    input  logic         ce_in,
    input  logic         we_in,
    input  logic [  7:0] addr_in,
    input  logic [255:0] wd_in,
    output logic [255:0] rd_out
);

  localparam int unsigned DEPTH = 256;
  localparam int unsigned WIDTH = 256;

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
