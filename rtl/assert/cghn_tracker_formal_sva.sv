// ============================================================================
// cghn_tracker_formal_sva.sv : tracker line order and entry use
// ============================================================================

// The disable iff in these checkers samples the asynchronous reset.
/* verilator lint_off SYNCASYNCNET */

module cghn_tracker_formal_sva
  import cghn_pkg::*;
  import cghn_trk_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input trk_phase_e entry_phase    [TRK_DEPTH],
    input trk_kind_e  entry_kind     [TRK_DEPTH],
    input line_t      entry_line     [TRK_DEPTH],
    input logic       admit_new_valid,
    input trk_t       admit_new_idx,
    input logic       retire_valid,
    input trk_vec_t   retire_grant
);

  logic     [31:0] admit_count_q;
  logic     [31:0] entry_stamp_q    [TRK_DEPTH];
  trk_vec_t        head;
  trk_vec_t        request;
  trk_vec_t        internal_request;
  logic            two_heads;
  logic            retire_ahead;

  // Admission stamp of every request entry
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      admit_count_q <= '0;
    end else if (admit_new_valid) begin
      admit_count_q <= admit_count_q + 1'b1;
    end
  end

  for (genvar i = 0; i < TRK_DEPTH; i++) begin : g_entry
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        entry_stamp_q[i] <= '0;
      end else if (admit_new_valid && (admit_new_idx == trk_t'(i))) begin
        entry_stamp_q[i] <= admit_count_q;
      end
    end

    assign request[i] = (entry_kind[i] == KIND_REQ) && (entry_phase[i] != PH_FREE);
    assign head[i] = request[i] && (entry_phase[i] != PH_CHAIN);
    assign internal_request[i] = (i >= REQ_DEPTH) && request[i];
  end

  // Heads on one line, and a request that retires ahead of an older one
  always_comb begin
    two_heads    = 1'b0;
    retire_ahead = 1'b0;
    for (int i = 0; i < TRK_DEPTH; i++) begin
      for (int j = 0; j < TRK_DEPTH; j++) begin
        if ((i < j) && head[i] && head[j] && (entry_line[i] == entry_line[j])) begin
          two_heads = 1'b1;
        end
        if ((i != j) && retire_valid && retire_grant[i] && request[i] && request[j]
            && (entry_line[i] == entry_line[j]) && (entry_stamp_q[j] < entry_stamp_q[i])) begin
          retire_ahead = 1'b1;
        end
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) !two_heads)
  else $error("cghn_tracker: two chain heads on one line");

  assert property (@(posedge clk) disable iff (!rst_n) !retire_ahead)
  else $error("cghn_tracker: request retired ahead of an older one on its line");

  assert property (@(posedge clk) disable iff (!rst_n) internal_request == '0)
  else $error("cghn_tracker: request in an internal entry");

  assert property (@(posedge clk) disable iff (!rst_n)
    admit_new_valid |-> admit_new_idx < trk_t'(REQ_DEPTH))
  else $error("cghn_tracker: request admitted into an internal entry");

endmodule

/* verilator lint_on SYNCASYNCNET */
