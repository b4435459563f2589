// ============================================================================
// cghn_ingress_chk.sv : assertions for the ingress checker
// ============================================================================

// A checker reads only the fields it checks.
/* verilator lint_off UNUSEDSIGNAL */
module cghn_ingress_chk
  import cghn_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
    input cl_vec_t                  fen_all_active,
    input cl_vec_t                  fen_all_join,
    input cl_vec_t                  cl_hn_req_valid,
    input cl_vec_t                  cl_hn_srsp_valid,
    input cl_vec_t                  cl_hn_wdat_valid,
    input cl_vec_t                  hn_cl_req_credit,
    input cl_vec_t                  hn_cl_srsp_credit,
    input cl_vec_t                  hn_cl_wdat_credit,
    input cl_vec_t                  ing_trk_req_valid,
    input ing_req_t                 ing_trk_req       [N_CLUSTERS],
    input cl_vec_t                  trk_ing_req_ready,
    input logic                     ing_rsp_err_valid,
    input ing_err_t                 ing_rsp_err,
    input cl_vec_t                  rsp_ing_err_ready,
    input logic                     ing_fen_synd_valid,
    input synd_t                    ing_fen_synd,
    input logic                     fen_ing_synd_ready,
    input cl_vec_t                  ing_dbuf_wr_valid,
    input dbuf_wr_t                 ing_dbuf_wr       [N_CLUSTERS],
    input cl_vec_t                  dbuf_ing_wr_ready,
    input cl_vec_t                  id_set_valid_s1,
    input txid_t                    id_set_txn_s1     [N_CLUSTERS],
    input logic     [2**TXID_W-1:0] id_in_use_q       [N_CLUSTERS],
    input cl_vec_t                  err_valid_s1,
    input ing_err_t                 err_s1            [N_CLUSTERS],
    input cl_vec_t                  err_lost_s1,
    input cl_vec_t                  req_synd_valid_s1,
    input synd_t                    req_synd_s1       [N_CLUSTERS]
);

  // The disable iff samples the asynchronous reset, not a flop input.
  /* verilator lint_off SYNCASYNCNET */

  localparam int unsigned CHANNELS = 3;
  localparam int unsigned LIMIT[CHANNELS] = '{REQ_CREDITS, SRSP_CREDITS, WDAT_CREDITS};

  // ==========================================================================
  // Upstream credits
  // ==========================================================================

  // A model of the credits each cluster holds, from the pulses and the flits
  for (genvar c = 0; c < N_CLUSTERS; c++) begin : g_cluster
    logic     [CHANNELS-1:0] pulse;
    logic     [CHANNELS-1:0] arrive;
    int                      held_q    [CHANNELS];
    ing_req_t                request;
    dbuf_wr_t                write;
    ing_req_t                request_q;
    dbuf_wr_t                write_q;

    // Previous values kept by hand, for $stable on a generate-local signal
    // is not sampled correctly by every simulator
    assign request = ing_trk_req[c];
    assign write   = ing_dbuf_wr[c];

    always_ff @(posedge clk) begin
      request_q <= request;
      write_q   <= write;
    end

    assign pulse  = {hn_cl_wdat_credit[c], hn_cl_srsp_credit[c], hn_cl_req_credit[c]};
    assign arrive = {cl_hn_wdat_valid[c], cl_hn_srsp_valid[c], cl_hn_req_valid[c]};

    for (genvar h = 0; h < CHANNELS; h++) begin : g_channel
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          held_q[h] <= 0;
        end else if (!fen_all_active[c]) begin
          held_q[h] <= 0;
        end else begin
          held_q[h] <= held_q[h] + int'(pulse[h]) - int'(arrive[h] && (held_q[h] > 0));
        end
      end

      assert property (@(posedge clk) disable iff (!rst_n) held_q[h] <= int'(LIMIT[h]))
      else $error("cghn_ingress: cluster %0d channel %0d holds too many credits", c, h);

      assert property (@(posedge clk) disable iff (!rst_n)
        pulse[h] |-> fen_all_active[c] && !fen_all_join[c])
      else $error("cghn_ingress: credit to cluster %0d outside coherency", c);
    end

    // ID table
    assert property (@(posedge clk) disable iff (!rst_n)
      id_set_valid_s1[c] |-> !id_in_use_q[c][id_set_txn_s1[c]])
    else $error("cghn_ingress: cluster %0d ID set while in use", c);

    // Handshakes
    assert property (@(posedge clk) disable iff (!rst_n)
      ing_trk_req_valid[c] && !trk_ing_req_ready[c]
      |=> !fen_all_active[c] || (ing_trk_req_valid[c] && (request == request_q)))
    else $error("cghn_ingress: cluster %0d request changed while stalled", c);

    assert property (@(posedge clk) disable iff (!rst_n)
      ing_dbuf_wr_valid[c] && !dbuf_ing_wr_ready[c]
      |=> !fen_all_active[c] || (ing_dbuf_wr_valid[c] && (write == write_q)))
    else $error("cghn_ingress: cluster %0d buffer write changed while stalled", c);

    assert property (@(posedge clk) disable iff (!rst_n) ing_trk_req_valid[c] |-> fen_all_active[c])
    else $error("cghn_ingress: request from inactive cluster %0d", c);

    // Error queue hold
    assert property (@(posedge clk) disable iff (!rst_n)
      err_lost_s1[c] |-> err_valid_s1[c] && (err_s1[c].err == ERR_NO_CREDIT))
    else $error("cghn_ingress: cluster %0d error response of a credited request dropped", c);

    // Error response and syndrome entry of one refusal name one line
    assert property (@(posedge clk) disable iff (!rst_n)
      err_valid_s1[c] |-> req_synd_valid_s1[c] && (req_synd_s1[c].line == 32'(err_s1[c].line)))
    else $error("cghn_ingress: cluster %0d error response line differs from its entry", c);
  end

  // ==========================================================================
  // Error responses and syndromes
  // ==========================================================================

  assert property (@(posedge clk) disable iff (!rst_n)
    ing_rsp_err_valid |-> rsp_ing_err_ready[ing_rsp_err.cluster])
  else $error("cghn_ingress: error response without room");

  assert property (@(posedge clk) disable iff (!rst_n)
    ing_rsp_err_valid |-> ing_rsp_err.err != ERR_NONE)
  else $error("cghn_ingress: error response without an error");

  assert property (@(posedge clk) disable iff (!rst_n)
    ing_fen_synd_valid && !fen_ing_synd_ready |=> ing_fen_synd_valid && $stable(
      ing_fen_synd
  ))
  else $error("cghn_ingress: syndrome changed while stalled");

  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        ing_trk_req_valid,
        ing_rsp_err_valid,
        ing_fen_synd_valid,
        ing_dbuf_wr_valid,
        hn_cl_req_credit,
        hn_cl_srsp_credit,
        hn_cl_wdat_credit
      }
  ))
  else $error("cghn_ingress: unknown control");

endmodule
