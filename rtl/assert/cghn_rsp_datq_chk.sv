// ============================================================================
// cghn_rsp_datq_chk.sv : assertions for the DAT output stage
// ============================================================================

module cghn_rsp_datq_chk
  import cghn_pkg::*;
(
    input logic      clk,
    input logic      rst_n,
    input logic      rsp_dbuf_rd_valid,
    input logic      dbuf_rsp_rd_data_valid,
    input logic      unpaid_s1,
    input logic      held_q,
    input logic      credit_avail,
    input logic      credit_take,
    input logic      fen_rsp_active,
    input logic      fen_rsp_ack_next,
    input logic      hn_cl_dat_valid,
    input dat_flit_t hn_cl_dat_flit
);

  // The disable iff samples the asynchronous reset, not a flop input.
  /* verilator lint_off SYNCASYNCNET */

  dat_flit_t flit_q;

  // Previous flit kept by hand, as in the response checker
  always_ff @(posedge clk) begin
    flit_q <= hn_cl_dat_flit;
  end

  // ==========================================================================
  // Control known
  // ==========================================================================

  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {unpaid_s1, held_q, credit_take, rsp_dbuf_rd_valid}
  ))
  else $error("cghn_rsp_datq: unknown control");

  // ==========================================================================
  // Holding stage
  // ==========================================================================

  // No read and no data while a beat is held or an unpaid beat is on its way
  assert property (@(posedge clk) disable iff (!rst_n) (held_q || unpaid_s1) |-> !rsp_dbuf_rd_valid)
  else $error("cghn_rsp_datq: buffer read while the output stage is taken");

  assert property (@(posedge clk) disable iff (!rst_n) held_q |-> !dbuf_rsp_rd_data_valid)
  else $error("cghn_rsp_datq: buffer data over a held beat");

  assert property (@(posedge clk) disable iff (!rst_n) unpaid_s1 |-> dbuf_rsp_rd_data_valid)
  else $error("cghn_rsp_datq: unpaid read without its data");

  assert property (@(posedge clk) disable iff (!rst_n) held_q |-> !unpaid_s1)
  else $error("cghn_rsp_datq: held beat and unpaid read together");

  // A held beat keeps its flit, and leaves in the cycle after a credit is there
  assert property (@(posedge clk) disable iff (!rst_n) held_q && $past(
      held_q
  ) |-> hn_cl_dat_flit == flit_q)
  else $error("cghn_rsp_datq: held flit changed");

  assert property (@(posedge clk) disable iff (!rst_n)
    held_q && credit_avail && fen_rsp_active && fen_rsp_ack_next |=> hn_cl_dat_valid && !held_q)
  else $error("cghn_rsp_datq: held beat not sent with a credit");

  assert property (@(posedge clk) disable iff (!rst_n) held_q && !fen_rsp_active |=> !held_q)
  else $error("cghn_rsp_datq: held beat kept for an inactive cluster");

  assert property (@(posedge clk) disable iff (!rst_n) credit_take |-> credit_avail)
  else $error("cghn_rsp_datq: credit taken without one");

  // The valid of a held beat is raised only once it has left the stage
  assert property (@(posedge clk) disable iff (!rst_n) held_q |-> !hn_cl_dat_valid)
  else $error("cghn_rsp_datq: held beat shown as valid");

endmodule
