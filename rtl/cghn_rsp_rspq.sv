// ============================================================================
// cghn_rsp_rspq.sv : dataless response queue of one cluster
// ============================================================================

module cghn_rsp_rspq
  import cghn_pkg::*;
#(
    parameter int unsigned TRK_QUEUE_DEPTH = 4,
    parameter int unsigned ERR_QUEUE_DEPTH = 2
) (
    input  logic       clk,
    input  logic       rst_n,
    input  logic       trk_rsp_push_valid,
    input  resp_kind_e trk_rsp_push_kind,
    input  logic       trk_rsp_push_error,
    input  err_e       trk_rsp_push_err,
    input  txid_t      trk_rsp_push_txn,
    input  trk_t       trk_rsp_push_idx,
    input  grant_e     trk_rsp_push_grant,
    input  logic       trk_rsp_push_final,
    output logic       rsp_trk_push_ready,
    input  logic       ing_rsp_push_valid,
    input  txid_t      ing_rsp_push_txn,
    input  err_e       ing_rsp_push_err,
    input  line_t      ing_rsp_push_line,
    output logic       rsp_ing_push_ready,
    output logic       rsp_err_pending,
    output logic       hn_cl_rsp_valid,
    output rsp_flit_t  hn_cl_rsp_flit,
    input  logic       cl_hn_rsp_credit,
    input  logic       fen_rsp_active,
    input  logic       fen_rsp_ack_next,
    input  logic       fen_rsp_join,
    input  logic       fen_all_tick,
    output logic       rsp_fen_timeout,
    output logic       rsp_wait_trk,
    output trk_t       rsp_wait_idx,
    output line_t      rsp_wait_line,
    output logic       rsp_sent_valid,
    output trk_t       rsp_sent_idx,
    output logic       rsp_ing_free_valid,
    output txid_t      rsp_ing_free_txn
);

  localparam int unsigned TRK_COUNT_W = $clog2(TRK_QUEUE_DEPTH + 1);
  localparam int unsigned ERR_COUNT_W = $clog2(ERR_QUEUE_DEPTH + 1);

  typedef struct packed {
    resp_kind_e kind;
    logic       error;
    err_e       err;
    txid_t      txn_id;
    trk_t       trk_idx;
    grant_e     grant;
    logic       final_resp;
  } trk_entry_t;

  typedef struct packed {
    txid_t txn_id;
    err_e  err;
    line_t line;
  } err_entry_t;

  logic                         trk_head_valid;
  trk_entry_t                   trk_head;
  logic                         trk_pop;
  logic                         err_head_valid;
  err_entry_t                   err_head;
  logic                         err_pop;
  logic                         pick_err_s0;
  logic                         head_valid_s0;
  logic                         send_s0;
  logic                         drop_s0;
  logic                         prefer_err_q;
  rsp_flit_t                    flit_s0;
  logic                         credit_avail;
  // Occupancy is not needed here
  /* verilator lint_off UNUSEDSIGNAL */
  (* unused *)logic       [TRK_COUNT_W-1:0] trk_count;
  (* unused *)logic       [ERR_COUNT_W-1:0] err_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // Queues
  // ==========================================================================

  // The push valid is decoded late from the tracker's pick, so the free slot
  // takes the push bus in every cycle instead of waiting for it.
  cghn_fifo #(
      .DEPTH     (TRK_QUEUE_DEPTH),
      .WIDTH     ($bits(trk_entry_t)),
      .WRITE_FREE(1'b1)
  ) u_trk_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(trk_rsp_push_valid),
      .push_ready(rsp_trk_push_ready),
      .push_data({
        trk_rsp_push_kind,
        trk_rsp_push_error,
        trk_rsp_push_err,
        trk_rsp_push_txn,
        trk_rsp_push_idx,
        trk_rsp_push_grant,
        trk_rsp_push_final
      }),
      .pop_valid(trk_head_valid),
      .pop_ready(trk_pop),
      .pop_data(trk_head),
      .count(trk_count)
  );

  cghn_fifo #(
      .DEPTH(ERR_QUEUE_DEPTH),
      .WIDTH($bits(err_entry_t))
  ) u_err_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(ing_rsp_push_valid),
      .push_ready(rsp_ing_push_ready),
      .push_data ({ing_rsp_push_txn, ing_rsp_push_err, ing_rsp_push_line}),
      .pop_valid (err_head_valid),
      .pop_ready (err_pop),
      .pop_data  (err_head),
      .count     (err_count)
  );

  // ==========================================================================
  // Head select
  // ==========================================================================

  // The two queues take turns when both hold a response
  assign pick_err_s0 = err_head_valid && (!trk_head_valid || prefer_err_q);
  assign head_valid_s0 = trk_head_valid || err_head_valid;
  assign rsp_err_pending = err_head_valid;

  // A response to an inactive cluster leaves at once without a flit
  assign send_s0 = head_valid_s0 && fen_rsp_active && credit_avail;
  assign drop_s0 = head_valid_s0 && !fen_rsp_active;
  assign trk_pop = (send_s0 || drop_s0) && !pick_err_s0;
  assign err_pop = (send_s0 || drop_s0) && pick_err_s0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prefer_err_q <= 1'b0;
    end else if (send_s0 || drop_s0) begin
      prefer_err_q <= !pick_err_s0;
    end
  end

  // ==========================================================================
  // Flit
  // ==========================================================================

  always_comb begin
    if (pick_err_s0) begin
      flit_s0 = '{
          op: RSP_ERROR,
          txn_id: err_head.txn_id,
          trk_idx: '0,
          grant: GRANT_I,
          err: err_head.err,
          parity: 1'b0
      };
    end else if (trk_head.error) begin
      flit_s0 = '{
          op: RSP_ERROR,
          txn_id: trk_head.txn_id,
          trk_idx: trk_head.trk_idx,
          grant: GRANT_I,
          err: trk_head.err,
          parity: 1'b0
      };
    end else begin
      flit_s0 = '{
          op: (trk_head.kind == RESP_GRANT) ? RSP_WR_GRANT : RSP_COMP,
          txn_id: trk_head.txn_id,
          trk_idx: trk_head.trk_idx,
          grant: trk_head.grant,
          err: ERR_NONE,
          parity: 1'b0
      };
    end
    flit_s0.parity = ^flit_s0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hn_cl_rsp_valid <= 1'b0;
    end else begin
      hn_cl_rsp_valid <= send_s0 && fen_rsp_ack_next;
    end
  end

  always_ff @(posedge clk) begin
    if (send_s0) begin
      hn_cl_rsp_flit <= flit_s0;
    end
  end

  // ==========================================================================
  // Completion reports
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_sent_valid     <= 1'b0;
      rsp_ing_free_valid <= 1'b0;
    end else begin
      rsp_sent_valid     <= trk_pop;
      rsp_ing_free_valid <= trk_pop && trk_head.final_resp;
    end
  end

  always_ff @(posedge clk) begin
    if (trk_pop) begin
      rsp_sent_idx     <= trk_head.trk_idx;
      rsp_ing_free_txn <= trk_head.txn_id;
    end
  end

  // ==========================================================================
  // Credits and timeout
  // ==========================================================================

  cghn_credit_sat #(
      .MAX(DN_CREDIT_MAX)
  ) u_credit (
      .clk          (clk),
      .rst_n        (rst_n),
      .credit_clear (!fen_rsp_active || fen_rsp_join),
      .credit_return(cl_hn_rsp_credit),
      .credit_take  (send_s0),
      .credit_avail (credit_avail)
  );

  cghn_rsp_age u_age (
      .clk         (clk),
      .rst_n       (rst_n),
      .rsp_wait    (head_valid_s0 && fen_rsp_active && !credit_avail),
      .fen_all_tick(fen_all_tick),
      .rsp_timeout (rsp_fen_timeout)
  );

  // A tracker response waiting at the head names the line of a timeout
  // through its tracker entry. An error response of a refused request has no
  // entry and names the line that the ingress logged for it.
  assign rsp_wait_trk  = trk_head_valid;
  assign rsp_wait_idx  = trk_head.trk_idx;
  assign rsp_wait_line = err_head.line;

endmodule
