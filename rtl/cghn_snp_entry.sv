// ============================================================================
// cghn_snp_entry.sv : answer collection for one snoop request
// ============================================================================

module cghn_snp_entry
  import cghn_pkg::*;
(
    input  logic      clk,
    input  logic      rst_n,
    // Allocation
    input  logic      entry_alloc,
    input  snp_op_e   alloc_op,
    input  cl_vec_t   alloc_send,
    input  cl_vec_t   alloc_dead,
    // Responses carrying this entry's snoop ID
    input  cl_vec_t   resp_hit,
    input  cl_vec_t   resp_data,
    input  cl_state_e resp_state     [N_CLUSTERS],
    // Snoops leaving on the SNP ports
    input  cl_vec_t   entry_sent,
    // Fences and timeout
    input  cl_vec_t   cluster_dead,
    input  logic      timeout_tick,
    // Result
    input  logic      entry_report,
    output logic      entry_live,
    output logic      entry_complete,
    output cl_vec_t   entry_unsent,
    output cl_vec_t   entry_pending,
    output cl_vec_t   entry_accept,
    output cl_vec_t   entry_expire,
    output cl_vec_t   entry_invalid,
    output cl_vec_t   entry_kept,
    output cl_vec_t   entry_timed_out,
    output cl_vec_t   entry_data_from,
    output logic      entry_bad
);

  localparam logic [AGE_W-1:0] AGE_LAST = '1;

  snp_op_e             op_q;
  cl_vec_t             pending_q;
  cl_vec_t             unsent_q;
  logic    [AGE_W-1:0] age_q;

  cl_vec_t             legal;
  cl_vec_t             answer_invalid;
  cl_vec_t             pending_answered;
  cl_vec_t             pending_dead;
  cl_vec_t             pending_left;
  logic                expire;
  cl_vec_t             gone;
  logic                refused;
  logic                update_en;
  logic                live_next;
  cl_vec_t             pending_next;

  // ==========================================================================
  // Response rule
  // ==========================================================================

  // The states a cluster may be left in by each snoop, with or without data,
  // taken from every starting state of the cluster's snoop table.
  function automatic logic response_legal(snp_op_e op, cl_state_e state, logic data);
    logic legal_state;
    case (op)
      SNP_SHARED: begin
        legal_state = data ? (state == CL_S || state == CL_O) : (state == CL_I || state == CL_S);
      end
      SNP_UNIQUE, SNP_CLEAN_INVALID: begin
        legal_state = state == CL_I;
      end
      SNP_INVALID: begin
        legal_state = !data && state == CL_I;
      end
      SNP_CLEAN_SHARED: begin
        legal_state = data ? (state == CL_S || state == CL_E)
                           : (state == CL_I || state == CL_S || state == CL_E);
      end
      SNP_QUERY: begin
        legal_state = !data &&
            (state == CL_I || state == CL_S || state == CL_E || state == CL_M || state == CL_O);
      end
      default: begin
        legal_state = 1'b0;
      end
    endcase
    return legal_state;
  endfunction

  always_comb begin
    for (int c = 0; c < N_CLUSTERS; c++) begin
      legal[c]          = response_legal(op_q, resp_state[c], resp_data[c]);
      answer_invalid[c] = resp_state[c] == CL_I;
    end
  end

  // ==========================================================================
  // Answers, fences and age
  // ==========================================================================

  // An answer to a snoop that has not left yet is refused.
  assign entry_accept     = {N_CLUSTERS{entry_live}} & resp_hit & pending_q & ~unsent_q & legal;
  assign pending_answered = pending_q & ~entry_accept;
  assign pending_dead     = pending_answered & cluster_dead;
  assign pending_left     = pending_answered & ~cluster_dead;
  assign expire           = entry_live && timeout_tick && age_q == AGE_LAST && pending_left != '0;
  assign entry_expire     = expire ? pending_left : '0;
  assign gone             = pending_dead | entry_expire;
  assign refused          = (resp_hit & ~entry_accept) != '0;
  assign update_en        = entry_live && (resp_hit != '0 || pending_q != '0 || timeout_tick);
  assign entry_unsent     = unsent_q;
  assign entry_pending    = pending_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_live <= 1'b0;
    end else if (entry_alloc) begin
      entry_live <= 1'b1;
    end else if (entry_report) begin
      entry_live <= 1'b0;
    end
  end

  // Completion is registered from the next state, so that the result
  // arbiter starts at a flop. It equals entry_live && pending_q == 0.
  assign live_next = entry_alloc || (entry_live && !entry_report);
  assign pending_next = entry_alloc ? alloc_send :
      (update_en ? (expire ? '0 : pending_left) : pending_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_complete <= 1'b0;
    end else begin
      entry_complete <= live_next && pending_next == '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_q            <= SNP_SHARED;
      pending_q       <= '0;
      unsent_q        <= '0;
      age_q           <= '0;
      entry_invalid   <= '0;
      entry_kept      <= '0;
      entry_timed_out <= '0;
      entry_data_from <= '0;
      entry_bad       <= 1'b0;
    end else if (entry_alloc) begin
      op_q            <= alloc_op;
      pending_q       <= alloc_send;
      unsent_q        <= alloc_send;
      age_q           <= '0;
      entry_invalid   <= alloc_dead;
      entry_kept      <= '0;
      entry_timed_out <= alloc_dead;
      entry_data_from <= '0;
      entry_bad       <= 1'b0;
    end else if (update_en) begin
      pending_q       <= expire ? '0 : pending_left;
      unsent_q        <= expire ? '0 : unsent_q & pending_left & ~entry_sent;
      entry_invalid   <= entry_invalid | (entry_accept & answer_invalid) | gone;
      entry_kept      <= entry_kept | (entry_accept & ~answer_invalid);
      entry_timed_out <= entry_timed_out | gone;
      entry_data_from <= entry_data_from | (entry_accept & resp_data);
      entry_bad       <= entry_bad || refused;
      // The answer wait starts once the snoop has left to every target.
      if (timeout_tick && age_q != AGE_LAST && unsent_q == '0) begin
        age_q <= age_q + 1'b1;
      end
    end
  end

endmodule
