// ============================================================================
// cghn_sf_init.sv : snoop filter init walk after reset
// ============================================================================

module cghn_sf_init
  import cghn_pkg::*;
(
    input  logic clk,
    input  logic rst_n,
    output logic init_bank_write,
    output row_t init_bank_row,
    output logic init_all_done
);

  localparam row_t LAST_ROW = row_t'(ROWS - 1);

  logic init_active_q;
  row_t init_row_q;

  // Row counter
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_active_q <= 1'b1;
      init_row_q    <= '0;
    end else if (init_active_q) begin
      init_row_q <= init_row_q + row_t'(1);
      if (init_row_q == LAST_ROW) begin
        init_active_q <= 1'b0;
      end
    end
  end

  assign init_bank_write = init_active_q;
  assign init_bank_row   = init_row_q;
  assign init_all_done   = !init_active_q;

endmodule
