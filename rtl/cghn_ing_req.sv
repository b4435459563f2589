// ============================================================================
// cghn_ing_req.sv : request channel checks and FIFOs of one cluster
// ============================================================================

module cghn_ing_req
  import cghn_pkg::*;
#(
    parameter int unsigned CLUSTER = 0
) (
    input  logic      clk,
    input  logic      rst_n,
    input  inst_t     soc_hn_instance,
    input  logic      cl_hn_req_valid,
    input  req_flit_t cl_hn_req_flit,
    output logic      hn_cl_req_credit,
    input  logic      fen_ing_active,
    input  logic      fen_ing_join,
    output logic      ing_trk_req_valid,
    output logic      ing_fen_req_pending,
    output ing_req_t  ing_trk_req,
    input  logic      trk_ing_req_ready,
    output txid_t     ing_lookup_txn_s1,
    input  logic      ing_lookup_in_use_s1,
    output logic      ing_set_valid_s1,
    output txid_t     ing_set_txn_s1,
    input  logic      ing_err_full,
    output logic      ing_err_valid_s1,
    output ing_err_t  ing_err_s1,
    output logic      ing_synd_valid_s1,
    output synd_t     ing_synd_s1
);

  localparam int unsigned COUNT_W = $clog2(REQ_CREDITS + 1);

  // Request with the result of the checks that need no state
  typedef struct packed {
    err_e     err;
    ing_req_t req;
  } in_entry_t;

  logic                    arrive_s0;
  logic                    arrive_credit_s0;
  logic                    valid_s1;
  logic                    credit_s1;
  req_flit_t               flit_s1;
  logic                    take_s1;
  logic                    no_credit_s1;
  logic                    enter_s1;
  err_e                    flit_err_s1;
  in_entry_t               entry_s1;
  logic                    in_push;
  logic                    in_pop_valid;
  in_entry_t               in_pop_data;
  logic                    in_pop;
  logic                    head_valid_s1;
  in_entry_t               head_s1;
  logic                    check_s1;
  err_e                    err_s1;
  logic                    accept_s1;
  logic                    refuse_s1;
  logic                    check_refuse_s1;
  ing_req_t                request_s1;
  logic                    bypass_s1;
  logic                    bypass_take_s1;
  logic                    fifo_push;
  logic                    fifo_pop_valid;
  ing_req_t                fifo_pop_data;
  logic                    fifo_pop;
  logic                    req_take;
  // The credits keep both FIFOs from overflowing
  /* verilator lint_off UNUSEDSIGNAL */
  (* unused *)logic                    in_push_ready;
  (* unused *)logic      [COUNT_W-1:0] in_count;
  (* unused *)logic                    fifo_push_ready;
  (* unused *)logic      [COUNT_W-1:0] fifo_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [        1:0] credit_return;

  // ==========================================================================
  // Capture
  // ==========================================================================

  assign arrive_s0 = cl_hn_req_valid && fen_ing_active;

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
      flit_s1 <= cl_hn_req_flit;
    end
  end

  assign take_s1      = valid_s1 && fen_ing_active;
  assign no_credit_s1 = take_s1 && !credit_s1;
  assign enter_s1     = take_s1 && credit_s1;

  // ==========================================================================
  // Flit checks
  // ==========================================================================

  always_comb begin
    if (^flit_s1) begin
      flit_err_s1 = ERR_PARITY;
    end else if (flit_s1.op[3]) begin
      flit_err_s1 = ERR_OPCODE;
    end else if (flit_s1.addr[OFFSET_W-1:0] != '0) begin
      flit_err_s1 = ERR_FIELD;
    end else if (flit_s1.addr[IL_LSB+:IL_W] != soc_hn_instance) begin
      flit_err_s1 = ERR_QUARTER;
    end else begin
      flit_err_s1 = ERR_NONE;
    end
  end

  assign entry_s1 = '{
          err: flit_err_s1,
          req: '{op: flit_s1.op, txn_id: flit_s1.txn_id, line: addr_to_line(flit_s1.addr)}
      };

  // ==========================================================================
  // Input buffer
  // ==========================================================================

  // Requests sent with a credit wait here while the cluster's error queue is
  // full, so that a refusal always finds room for its error response. Their
  // credits stay with the home until the queue drains. A flit that finds the
  // buffer empty and the queue open is checked in its capture cycle.
  assign head_valid_s1 = in_pop_valid || enter_s1;
  assign head_s1 = in_pop_valid ? in_pop_data : entry_s1;

  // A flit sent without a credit has no place in the buffer and takes the
  // error port in its capture cycle, so the buffer head waits a cycle.
  assign check_s1 = head_valid_s1 && fen_ing_active && !ing_err_full && !no_credit_s1;

  assign in_push = enter_s1 && (in_pop_valid || !check_s1);
  assign in_pop = in_pop_valid && (check_s1 || !fen_ing_active);

  cghn_fifo #(
      .DEPTH(REQ_CREDITS),
      .WIDTH($bits(in_entry_t))
  ) u_in_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(in_push),
      .push_ready(in_push_ready),
      .push_data (entry_s1),
      .pop_valid (in_pop_valid),
      .pop_ready (in_pop),
      .pop_data  (in_pop_data),
      .count     (in_count)
  );

  // ==========================================================================
  // Transaction ID check
  // ==========================================================================

  assign ing_lookup_txn_s1 = head_s1.req.txn_id;

  always_comb begin
    if (head_s1.err != ERR_NONE) begin
      err_s1 = head_s1.err;
    end else if (ing_lookup_in_use_s1) begin
      err_s1 = ERR_DUP_ID;
    end else begin
      err_s1 = ERR_NONE;
    end
  end

  assign accept_s1       = check_s1 && (err_s1 == ERR_NONE);
  assign check_refuse_s1 = check_s1 && (err_s1 != ERR_NONE);
  assign refuse_s1       = check_refuse_s1 || no_credit_s1;
  assign request_s1      = head_s1.req;

  // ==========================================================================
  // Request FIFO
  // ==========================================================================

  // A request that finds the FIFO empty is offered to the tracker in its
  // check cycle and is written to the FIFO only if the tracker does not
  // take it, so the FIFO adds no cycle ahead of the admission register.
  assign bypass_s1       = accept_s1 && !fifo_pop_valid;
  assign bypass_take_s1  = bypass_s1 && trk_ing_req_ready;
  assign fifo_push       = accept_s1 && !bypass_take_s1;

  // A cluster that leaves coherency loses the requests still queued here, so
  // the FIFO drains while the cluster is inactive.
  assign fifo_pop        = fifo_pop_valid && (trk_ing_req_ready || !fen_ing_active);

  cghn_fifo #(
      .DEPTH(REQ_CREDITS),
      .WIDTH($bits(ing_req_t))
  ) u_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(fifo_push),
      .push_ready(fifo_push_ready),
      .push_data (request_s1),
      .pop_valid (fifo_pop_valid),
      .pop_ready (fifo_pop),
      .pop_data  (fifo_pop_data),
      .count     (fifo_count)
  );

  assign ing_trk_req_valid   = (fifo_pop_valid && fen_ing_active) || bypass_s1;
  assign ing_fen_req_pending = valid_s1 || in_pop_valid || fifo_pop_valid;
  assign ing_trk_req         = fifo_pop_valid ? fifo_pop_data : request_s1;
  assign req_take            = ing_trk_req_valid && trk_ing_req_ready;
  assign ing_set_valid_s1    = accept_s1;
  assign ing_set_txn_s1      = request_s1.txn_id;

  // ==========================================================================
  // Credits
  // ==========================================================================

  // A refused request frees its credit once it leaves the input buffer. One
  // sent without a credit consumed none.
  assign credit_return       = {req_take, check_refuse_s1};

  cghn_ing_credit #(
      .CREDITS(REQ_CREDITS)
  ) u_credit (
      .clk                 (clk),
      .rst_n               (rst_n),
      .fen_ing_active      (fen_ing_active),
      .fen_ing_join        (fen_ing_join),
      .cl_ing_arrive_s0    (arrive_s0),
      .ing_arrive_credit_s0(arrive_credit_s0),
      .ing_credit_return   (credit_return),
      .hn_cl_credit        (hn_cl_req_credit)
  );

  // ==========================================================================
  // Error response and syndrome
  // ==========================================================================

  assign ing_err_valid_s1 = refuse_s1;

  always_comb begin
    if (no_credit_s1) begin
      ing_err_s1 = '{
          cluster: cl_t'(CLUSTER),
          txn_id: entry_s1.req.txn_id,
          err: ERR_NO_CREDIT,
          line: entry_s1.req.line
      };
    end else begin
      ing_err_s1 = '{
          cluster: cl_t'(CLUSTER),
          txn_id: request_s1.txn_id,
          err: err_s1,
          line: request_s1.line
      };
    end
  end

  assign ing_synd_valid_s1 = refuse_s1;

  always_comb begin
    ing_synd_s1 = '{
        src: SYN_INGRESS,
        err: ing_err_s1.err,
        cluster: 4'(CLUSTER),
        ident: 12'(ing_err_s1.txn_id),
        rsvd: '0,
        line: 32'(ing_err_s1.line)
    };
  end

endmodule
