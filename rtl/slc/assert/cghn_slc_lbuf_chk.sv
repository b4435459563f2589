// ============================================================================
// cghn_slc_lbuf_chk.sv : assertions for the slice line buffer
// ============================================================================

// A checker reads only the fields it checks.
/* verilator lint_off UNUSEDSIGNAL */
module cghn_slc_lbuf_chk
  import cghn_slc_pkg::*;
(
    input logic  clk,
    input logic  rst_n,
    input logic  ing_lbf_clear_valid,
    input trk_t  ing_lbf_clear_entry,
    input logic  ing_lbf_wbeat_valid,
    input trk_t  ing_lbf_wbeat_entry,
    input logic  ing_lbf_wbeat_half,
    input strb_t ing_lbf_wbeat_strb,
    input logic  mem_lbf_rbeat_valid,
    input trk_t  mem_lbf_rbeat_entry,
    input logic  mem_lbf_rbeat_half,
    input logic  dat_lbf_line_valid,
    input logic  dat_lbf_line_to_slot,
    input trk_t  dat_lbf_line_index,
    input logic  dat_lbf_line_merge
);

  // The disable iff samples the asynchronous reset, not a flop input.
  /* verilator lint_off SYNCASYNCNET */

  logic dat_entry_valid;
  logic dat_slot_valid;

  assign dat_entry_valid = dat_lbf_line_valid && !dat_lbf_line_to_slot;
  assign dat_slot_valid  = dat_lbf_line_valid && dat_lbf_line_to_slot;

  // ==========================================================================
  // One writer an entry
  // ==========================================================================

  assert property (@(posedge clk) disable iff (!rst_n)
    ing_lbf_clear_valid && ing_lbf_wbeat_valid |-> ing_lbf_clear_entry != ing_lbf_wbeat_entry)
  else $error("cghn_slc_lbuf: clear and write beat on one entry");

  assert property (@(posedge clk) disable iff (!rst_n)
    ing_lbf_clear_valid && mem_lbf_rbeat_valid |-> ing_lbf_clear_entry != mem_lbf_rbeat_entry)
  else $error("cghn_slc_lbuf: clear and memory beat on one entry");

  assert property (@(posedge clk) disable iff (!rst_n)
    ing_lbf_clear_valid && dat_entry_valid |-> ing_lbf_clear_entry != dat_lbf_line_index)
  else $error("cghn_slc_lbuf: clear and array line on one entry");

  assert property (@(posedge clk) disable iff (!rst_n)
    ing_lbf_wbeat_valid && mem_lbf_rbeat_valid |-> ing_lbf_wbeat_entry != mem_lbf_rbeat_entry)
  else $error("cghn_slc_lbuf: write beat and memory beat on one entry");

  assert property (@(posedge clk) disable iff (!rst_n)
    ing_lbf_wbeat_valid && dat_entry_valid |-> ing_lbf_wbeat_entry != dat_lbf_line_index)
  else $error("cghn_slc_lbuf: write beat and array line on one entry");

  assert property (@(posedge clk) disable iff (!rst_n)
    mem_lbf_rbeat_valid && dat_entry_valid |-> mem_lbf_rbeat_entry != dat_lbf_line_index)
  else $error("cghn_slc_lbuf: memory beat and array line on one entry");

  // ==========================================================================
  // Indices
  // ==========================================================================

  assert property (@(posedge clk) disable iff (!rst_n) dat_slot_valid |-> !dat_lbf_line_merge)
  else $error("cghn_slc_lbuf: merge into a write-back slot");

  // ==========================================================================
  // Control known
  // ==========================================================================

  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {ing_lbf_clear_valid, ing_lbf_wbeat_valid, mem_lbf_rbeat_valid, dat_lbf_line_valid}
  ))
  else $error("cghn_slc_lbuf: unknown control");

  assert property (@(posedge clk) disable iff (!rst_n) ing_lbf_wbeat_valid |-> !$isunknown(
      {ing_lbf_wbeat_entry, ing_lbf_wbeat_half, ing_lbf_wbeat_strb}
  ))
  else $error("cghn_slc_lbuf: unknown write beat index");

  assert property (@(posedge clk) disable iff (!rst_n) mem_lbf_rbeat_valid |-> !$isunknown(
      {mem_lbf_rbeat_entry, mem_lbf_rbeat_half}
  ))
  else $error("cghn_slc_lbuf: unknown memory beat index");

  assert property (@(posedge clk) disable iff (!rst_n) dat_lbf_line_valid |-> !$isunknown(
      {dat_lbf_line_to_slot, dat_lbf_line_index, dat_lbf_line_merge}
  ))
  else $error("cghn_slc_lbuf: unknown array line index");

endmodule
