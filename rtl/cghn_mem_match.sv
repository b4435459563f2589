// ============================================================================
// cghn_mem_match.sv : line compare against the outstanding-write table
// ============================================================================

module cghn_mem_match
  import cghn_pkg::*;
(
    input  line_t                      match_line,
    input  logic  [WR_TABLE_DEPTH-1:0] table_valid,
    input  line_t                      table_line [WR_TABLE_DEPTH],
    output logic  [WR_TABLE_DEPTH-1:0] match_hit
);

  for (genvar i = 0; i < WR_TABLE_DEPTH; i++) begin : g_entry
    assign match_hit[i] = table_valid[i] && (table_line[i] == match_line);
  end

endmodule
