// ============================================================================
// cghn_ing_wdat.sv : write data channel checks and beat FIFO
// ============================================================================

module cghn_ing_wdat
  import cghn_pkg::*;
#(
    parameter int unsigned CLUSTER = 0
) (
    input  logic        clk,
    input  logic        rst_n,
    input  logic        cl_hn_wdat_valid,
    input  wdat_flit_t  cl_hn_wdat_flit,
    output logic        hn_cl_wdat_credit,
    input  logic        fen_ing_active,
    input  logic        fen_ing_join,
    input  trk_vec_t    trk_ing_wdat_expect_valid,
    input  cl_t         trk_ing_wdat_expect_cluster[TRK_DEPTH],
    output logic        ing_dbuf_wr_valid,
    output dbuf_wr_t    ing_dbuf_wr,
    input  logic        dbuf_ing_wr_ready,
    output wdat_state_e ing_dbuf_wr_state,
    output logic        ing_synd_valid_s1,
    output synd_t       ing_synd_s1
);

  localparam int unsigned COUNT_W = $clog2(WDAT_CREDITS + 1);

  typedef struct packed {
    dbuf_wr_t    wr;
    wdat_state_e state;
  } beat_entry_t;

  logic                      arrive_s0;
  logic                      arrive_credit_s0;
  logic                      valid_s1;
  logic                      credit_s1;
  wdat_flit_t                flit_s1;
  logic                      take_s1;
  logic                      expected_s1;
  err_e                      err_s1;
  logic                      accept_s1;
  logic                      fifo_pop_valid;
  logic                      fifo_pop;
  beat_entry_t               fifo_head;
  // The credits keep the FIFO from overflowing
  /* verilator lint_off UNUSEDSIGNAL */
  (* unused *)logic                      fifo_push_ready;
  (* unused *)logic        [COUNT_W-1:0] fifo_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // Capture
  // ==========================================================================

  assign arrive_s0 = cl_hn_wdat_valid && fen_ing_active;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1  <= 1'b0;
      credit_s1 <= 1'b0;
    end else begin
      valid_s1  <= arrive_s0;
      credit_s1 <= arrive_credit_s0;
    end
  end

  always_ff @(posedge clk) begin
    if (arrive_s0) begin
      flit_s1 <= cl_hn_wdat_flit;
    end
  end

  // ==========================================================================
  // Checks
  // ==========================================================================

  assign take_s1 = valid_s1 && fen_ing_active;
  assign expected_s1 = trk_ing_wdat_expect_valid[flit_s1.trk_idx]
                    && (trk_ing_wdat_expect_cluster[flit_s1.trk_idx] == cl_t'(CLUSTER));

  // Parity covers the header only
  always_comb begin
    if (!credit_s1) begin
      err_s1 = ERR_NO_CREDIT;
    end else if (^{flit_s1.trk_idx, flit_s1.beat, flit_s1.state, flit_s1.parity}) begin
      err_s1 = ERR_PARITY;
    end else if (!(flit_s1.state inside {WDAT_INVALID, WDAT_CLEAN, WDAT_DIRTY})) begin
      err_s1 = ERR_FIELD;
    end else if (!expected_s1) begin
      err_s1 = ERR_ILLEGAL;
    end else begin
      err_s1 = ERR_NONE;
    end
  end

  assign accept_s1 = take_s1 && (err_s1 == ERR_NONE);

  // ==========================================================================
  // Beat FIFO
  // ==========================================================================

  assign fifo_pop  = fifo_pop_valid && (dbuf_ing_wr_ready || !fen_ing_active);

  cghn_fifo #(
      .DEPTH(WDAT_CREDITS),
      .WIDTH($bits(beat_entry_t))
  ) u_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(accept_s1),
      .push_ready(fifo_push_ready),
      .push_data ({flit_s1.trk_idx, flit_s1.beat, flit_s1.data, flit_s1.state}),
      .pop_valid (fifo_pop_valid),
      .pop_ready (fifo_pop),
      .pop_data  (fifo_head),
      .count     (fifo_count)
  );

  assign ing_dbuf_wr_valid = fifo_pop_valid && fen_ing_active;
  assign ing_dbuf_wr       = fifo_head.wr;
  assign ing_dbuf_wr_state = fifo_head.state;

  // ==========================================================================
  // Credits
  // ==========================================================================

  cghn_ing_credit #(
      .CREDITS(WDAT_CREDITS)
  ) u_credit (
      .clk                 (clk),
      .rst_n               (rst_n),
      .fen_ing_active      (fen_ing_active),
      .fen_ing_join        (fen_ing_join),
      .cl_ing_arrive_s0    (arrive_s0),
      .ing_arrive_credit_s0(arrive_credit_s0),
      .ing_credit_return   ({fifo_pop && fen_ing_active, take_s1 && credit_s1 && !accept_s1}),
      .hn_cl_credit        (hn_cl_wdat_credit)
  );

  // ==========================================================================
  // Syndrome
  // ==========================================================================

  assign ing_synd_valid_s1 = take_s1 && (err_s1 != ERR_NONE);
  assign ing_synd_s1 = '{
          src: SYN_BAD_WDAT,
          err: err_s1,
          cluster: 4'(CLUSTER),
          ident: 12'(flit_s1.trk_idx),
          rsvd: '0,
          line: 32'({flit_s1.trk_idx, flit_s1.beat, flit_s1.state, flit_s1.parity})
      };

endmodule
