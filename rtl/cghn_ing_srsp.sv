// ============================================================================
// cghn_ing_srsp.sv : snoop response channel checks and routing
// ============================================================================

module cghn_ing_srsp
  import cghn_pkg::*;
#(
    parameter int unsigned CLUSTER = 0
) (
    input  logic       clk,
    input  logic       rst_n,
    input  logic       cl_hn_srsp_valid,
    input  srsp_flit_t cl_hn_srsp_flit,
    output logic       hn_cl_srsp_credit,
    input  logic       fen_ing_active,
    input  logic       fen_ing_join,
    output logic       ing_snp_srsp_valid,
    output srsp_msg_t  ing_snp_srsp,
    output logic       ing_trk_ack_valid,
    output trk_t       ing_trk_ack_idx,
    output logic       ing_synd_valid_s1,
    output synd_t      ing_synd_s1
);

  logic       arrive_s0;
  logic       arrive_credit_s0;
  logic       valid_s1;
  logic       credit_s1;
  srsp_flit_t flit_s1;
  logic       take_s1;
  err_e       err_s1;
  logic       pass_s1;

  // ==========================================================================
  // Capture
  // ==========================================================================

  assign arrive_s0 = cl_hn_srsp_valid && fen_ing_active;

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
      flit_s1 <= cl_hn_srsp_flit;
    end
  end

  // ==========================================================================
  // Checks and routing
  // ==========================================================================

  assign take_s1 = valid_s1 && fen_ing_active;

  always_comb begin
    if (!credit_s1) begin
      err_s1 = ERR_NO_CREDIT;
    end else if (^flit_s1) begin
      err_s1 = ERR_PARITY;
    end else if (!(flit_s1.op inside {SRSP_SNP_RESP, SRSP_SNP_RESP_DATA, SRSP_COMP_ACK})) begin
      err_s1 = ERR_OPCODE;
    end else begin
      err_s1 = ERR_NONE;
    end
  end

  assign pass_s1 = take_s1 && (err_s1 == ERR_NONE);

  assign ing_snp_srsp_valid = pass_s1 && (flit_s1.op != SRSP_COMP_ACK);
  assign ing_snp_srsp = '{
          op: flit_s1.op,
          trk_idx: flit_s1.trk_idx,
          way: flit_s1.way,
          state: flit_s1.state
      };

  assign ing_trk_ack_valid = pass_s1 && (flit_s1.op == SRSP_COMP_ACK);
  assign ing_trk_ack_idx = flit_s1.trk_idx;

  // ==========================================================================
  // Credits
  // ==========================================================================

  cghn_ing_credit #(
      .CREDITS(SRSP_CREDITS)
  ) u_credit (
      .clk                 (clk),
      .rst_n               (rst_n),
      .fen_ing_active      (fen_ing_active),
      .fen_ing_join        (fen_ing_join),
      .cl_ing_arrive_s0    (arrive_s0),
      .ing_arrive_credit_s0(arrive_credit_s0),
      .ing_credit_return   ({1'b0, take_s1 && credit_s1}),
      .hn_cl_credit        (hn_cl_srsp_credit)
  );

  // ==========================================================================
  // Syndrome
  // ==========================================================================

  assign ing_synd_valid_s1 = take_s1 && (err_s1 != ERR_NONE);
  assign ing_synd_s1 = '{
          src: SYN_BAD_SRSP,
          err: err_s1,
          cluster: 4'(CLUSTER),
          ident: 12'(flit_s1.trk_idx),
          rsvd: '0,
          line: 32'(flit_s1)
      };

endmodule
