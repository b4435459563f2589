// ============================================================================
// cghn_rsp_datq.sv : read data queue of one cluster
// ============================================================================

module cghn_rsp_datq
  import cghn_pkg::*;
#(
    parameter int unsigned QUEUE_DEPTH = 2
) (
    input  logic      clk,
    input  logic      rst_n,
    input  logic      trk_dat_push_valid,
    input  txid_t     trk_dat_push_txn,
    input  trk_t      trk_dat_push_idx,
    input  grant_e    trk_dat_push_grant,
    input  logic      trk_dat_push_final,
    output logic      rsp_trk_push_ready,
    output logic      rsp_dbuf_rd_valid,
    output dbuf_rd_t  rsp_dbuf_rd,
    input  logic      dbuf_rsp_rd_ready,
    input  logic      dbuf_rsp_rd_data_valid,
    input  data_t     dbuf_rsp_rd_data,
    output logic      hn_cl_dat_valid,
    output dat_flit_t hn_cl_dat_flit,
    input  logic      cl_hn_dat_credit,
    input  logic      fen_rsp_active,
    input  logic      fen_rsp_ack_next,
    input  logic      fen_rsp_join,
    input  logic      fen_all_tick,
    output logic      rsp_fen_timeout,
    output trk_t      rsp_wait_idx,
    output logic      rsp_sent_valid,
    output trk_t      rsp_sent_idx,
    output logic      rsp_drop_valid,
    output trk_t      rsp_drop_idx,
    output logic      rsp_ing_free_valid,
    output txid_t     rsp_ing_free_txn
);

  localparam int unsigned COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam beat_t LAST_BEAT = beat_t'(BEATS - 1);

  typedef struct packed {
    txid_t  txn_id;
    trk_t   trk_idx;
    grant_e grant;
    logic   final_resp;
  } dat_entry_t;

  typedef struct packed {
    txid_t  txn_id;
    trk_t   trk_idx;
    beat_t  beat;
    grant_e grant;
    logic   last;
    logic   final_resp;
  } beat_header_t;

  logic                       head_valid;
  dat_entry_t                 head;
  logic                       head_pop;
  beat_t                      beat_q;
  logic                       read_s0;
  logic                       drop_s0;
  beat_header_t               header_s1;
  dat_flit_t                  flit_s1;
  logic                       credit_avail;
  logic                       credit_take;
  logic                       unpaid_s1;
  logic                       hold_s1;
  logic                       release_s1;
  logic                       done_s1;
  logic                       send_s1;
  logic                       pay_s1;
  logic                       held_q;
  // Occupancy is not needed here
  /* verilator lint_off UNUSEDSIGNAL */
  (* unused *)logic         [COUNT_W-1:0] count;
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // Queue
  // ==========================================================================

  // The push valid is decoded late from the tracker's pick, so the free slot
  // takes the push bus in every cycle instead of waiting for it.
  cghn_fifo #(
      .DEPTH     (QUEUE_DEPTH),
      .WIDTH     ($bits(dat_entry_t)),
      .WRITE_FREE(1'b1)
  ) u_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(trk_dat_push_valid),
      .push_ready(rsp_trk_push_ready),
      .push_data ({trk_dat_push_txn, trk_dat_push_idx, trk_dat_push_grant, trk_dat_push_final}),
      .pop_valid (head_valid),
      .pop_ready (head_pop),
      .pop_data  (head),
      .count     (count)
  );

  // ==========================================================================
  // Buffer reads
  // ==========================================================================

  // A beat is read whether or not a credit is held. A read with a credit
  // takes it at the grant and its flit leaves with the data a cycle later. A
  // read without one is unpaid, and its beat waits in the output register
  // until a credit comes, so no further read is made until it has left.
  assign rsp_dbuf_rd_valid = head_valid && fen_rsp_active && !held_q && !unpaid_s1;
  assign rsp_dbuf_rd = '{trk_idx: head.trk_idx, beat: beat_q};
  assign read_s0 = rsp_dbuf_rd_valid && dbuf_rsp_rd_ready;
  assign drop_s0 = head_valid && !fen_rsp_active;
  assign head_pop = (read_s0 && (beat_q == LAST_BEAT)) || drop_s0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_q <= '0;
    end else if (head_pop) begin
      beat_q <= '0;
    end else if (read_s0) begin
      beat_q <= beat_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unpaid_s1 <= 1'b0;
    end else begin
      unpaid_s1 <= read_s0 && !credit_avail;
    end
  end

  always_ff @(posedge clk) begin
    if (read_s0) begin
      header_s1 <= '{
          txn_id: head.txn_id,
          trk_idx: head.trk_idx,
          beat: beat_q,
          grant: head.grant,
          last: beat_q == LAST_BEAT,
          final_resp: head.final_resp
      };
    end
  end

  // ==========================================================================
  // Output stage
  // ==========================================================================

  // An unpaid beat is held if no credit has come by its data cycle. A held
  // beat leaves once a credit is there, and is discarded if its cluster
  // leaves coherency.
  assign hold_s1 = dbuf_rsp_rd_data_valid && unpaid_s1 && !credit_avail && fen_rsp_active;
  assign release_s1 = held_q && (credit_avail || !fen_rsp_active);
  assign done_s1 = (dbuf_rsp_rd_data_valid && !hold_s1) || release_s1;
  assign pay_s1 = fen_rsp_active && credit_avail && ((dbuf_rsp_rd_data_valid && unpaid_s1) || held_q);
  assign send_s1 = (dbuf_rsp_rd_data_valid && !unpaid_s1) || pay_s1;
  assign credit_take = (read_s0 && credit_avail) || pay_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= 1'b0;
    end else if (hold_s1) begin
      held_q <= 1'b1;
    end else if (release_s1) begin
      held_q <= 1'b0;
    end
  end

  always_comb begin
    flit_s1 = '{
        txn_id: header_s1.txn_id,
        trk_idx: header_s1.trk_idx,
        beat: header_s1.beat,
        grant: header_s1.grant,
        parity: 1'b0,
        data: dbuf_rsp_rd_data
    };
    flit_s1.parity = ^{flit_s1.txn_id, flit_s1.trk_idx, flit_s1.beat, flit_s1.grant};
  end

  // A beat whose cluster leaves coherency while it is read is discarded
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hn_cl_dat_valid <= 1'b0;
    end else begin
      hn_cl_dat_valid <= send_s1 && fen_rsp_ack_next;
    end
  end

  // The output register is the holding stage. No beat arrives while one is
  // held, because no read is made then.
  always_ff @(posedge clk) begin
    if (dbuf_rsp_rd_data_valid) begin
      hn_cl_dat_flit <= flit_s1;
    end
  end

  // ==========================================================================
  // Completion reports
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_sent_valid     <= 1'b0;
      rsp_drop_valid     <= 1'b0;
      rsp_ing_free_valid <= 1'b0;
    end else begin
      rsp_sent_valid <= done_s1 && header_s1.last;
      rsp_drop_valid <= drop_s0;
      rsp_ing_free_valid <= (done_s1 && header_s1.last && header_s1.final_resp)
                          || (drop_s0 && head.final_resp);
    end
  end

  always_ff @(posedge clk) begin
    if (done_s1 && header_s1.last) begin
      rsp_sent_idx <= header_s1.trk_idx;
    end
    if (drop_s0) begin
      rsp_drop_idx <= head.trk_idx;
    end
    if (done_s1 && header_s1.last) begin
      rsp_ing_free_txn <= header_s1.txn_id;
    end else if (drop_s0) begin
      rsp_ing_free_txn <= head.txn_id;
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
      .credit_return(cl_hn_dat_credit),
      .credit_take  (credit_take),
      .credit_avail (credit_avail)
  );

  cghn_rsp_age u_age (
      .clk         (clk),
      .rst_n       (rst_n),
      .rsp_wait    ((head_valid || held_q) && fen_rsp_active && !credit_avail),
      .fen_all_tick(fen_all_tick),
      .rsp_timeout (rsp_fen_timeout)
  );

  // A held beat waits ahead of the head
  assign rsp_wait_idx = held_q ? header_s1.trk_idx : head.trk_idx;

endmodule
