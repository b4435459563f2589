// ============================================================================
// tb_cghn_ingress.sv : unit test of the ingress checker
// ============================================================================

module tb_cghn_ingress;
  import cghn_pkg::*;

  localparam int unsigned SEED = 1;
  localparam inst_t INSTANCE = 2'd1;
  localparam int unsigned CHANNELS = 3;
  localparam int unsigned CH_REQ = 0;
  localparam int unsigned CH_SRSP = 1;
  localparam int unsigned CH_WDAT = 2;
  localparam int unsigned SETTLE = 8;
  localparam int unsigned RANDOM_REQUESTS = 400;
  localparam int unsigned ERR_QUEUE_DEPTH = 2;
  localparam int unsigned RESP_LOST_BIT = 10;

  typedef struct {
    int       cluster;
    ing_req_t req;
    int       cycle;
  } req_event_t;

  typedef struct {
    int        cluster;
    srsp_msg_t msg;
  } srsp_event_t;

  typedef struct {
    int       cluster;
    dbuf_wr_t wr;
  } wr_event_t;

  typedef struct {
    int        cluster;
    wdat_msg_t msg;
  } wdat_event_t;

  // ==========================================================================
  // Design under test
  // ==========================================================================

  logic       clk;
  logic       rst_n;
  cl_vec_t    cl_hn_req_valid;
  req_flit_t  cl_hn_req_flit             [N_CLUSTERS];
  cl_vec_t    hn_cl_req_credit;
  cl_vec_t    cl_hn_srsp_valid;
  srsp_flit_t cl_hn_srsp_flit            [N_CLUSTERS];
  cl_vec_t    hn_cl_srsp_credit;
  cl_vec_t    cl_hn_wdat_valid;
  wdat_flit_t cl_hn_wdat_flit            [N_CLUSTERS];
  cl_vec_t    hn_cl_wdat_credit;
  cl_vec_t    fen_all_active;
  cl_vec_t    fen_all_join;
  cl_vec_t    ing_trk_req_valid;
  cl_vec_t    ing_fen_err_pending;
  ing_req_t   ing_trk_req                [N_CLUSTERS];
  cl_vec_t    trk_ing_req_ready;
  logic       ing_rsp_err_valid;
  ing_err_t   ing_rsp_err;
  cl_vec_t    rsp_ing_err_ready;
  cl_vec_t    rsp_ing_rsp_free_valid;
  txid_t      rsp_ing_rsp_free_txn       [N_CLUSTERS];
  cl_vec_t    rsp_ing_dat_free_valid;
  txid_t      rsp_ing_dat_free_txn       [N_CLUSTERS];
  cl_vec_t    ing_snp_srsp_valid;
  srsp_msg_t  ing_snp_srsp               [N_CLUSTERS];
  cl_vec_t    ing_trk_ack_valid;
  trk_t       ing_trk_ack_idx            [N_CLUSTERS];
  trk_vec_t   trk_ing_wdat_expect_valid;
  cl_t        trk_ing_wdat_expect_cluster[ TRK_DEPTH];
  cl_vec_t    ing_dbuf_wr_valid;
  dbuf_wr_t   ing_dbuf_wr                [N_CLUSTERS];
  cl_vec_t    dbuf_ing_wr_ready;
  cl_vec_t    ing_trk_wdat_valid;
  wdat_msg_t  ing_trk_wdat               [N_CLUSTERS];
  cl_vec_t    ing_fen_req_pending;
  logic       ing_fen_synd_valid;
  synd_t      ing_fen_synd;
  logic       fen_ing_synd_ready;

  cghn_ingress u_dut (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .soc_hn_instance            (INSTANCE),
      .cl_hn_req_valid            (cl_hn_req_valid),
      .cl_hn_req_flit             (cl_hn_req_flit),
      .hn_cl_req_credit           (hn_cl_req_credit),
      .cl_hn_srsp_valid           (cl_hn_srsp_valid),
      .cl_hn_srsp_flit            (cl_hn_srsp_flit),
      .hn_cl_srsp_credit          (hn_cl_srsp_credit),
      .cl_hn_wdat_valid           (cl_hn_wdat_valid),
      .cl_hn_wdat_flit            (cl_hn_wdat_flit),
      .hn_cl_wdat_credit          (hn_cl_wdat_credit),
      .fen_all_active             (fen_all_active),
      .fen_all_join               (fen_all_join),
      .ing_fen_req_pending        (ing_fen_req_pending),
      .ing_trk_req_valid          (ing_trk_req_valid),
      .ing_fen_err_pending        (ing_fen_err_pending),
      .ing_trk_req                (ing_trk_req),
      .trk_ing_req_ready          (trk_ing_req_ready),
      .ing_rsp_err_valid          (ing_rsp_err_valid),
      .ing_rsp_err                (ing_rsp_err),
      .rsp_ing_err_ready          (rsp_ing_err_ready),
      .rsp_ing_rsp_free_valid     (rsp_ing_rsp_free_valid),
      .rsp_ing_rsp_free_txn       (rsp_ing_rsp_free_txn),
      .rsp_ing_dat_free_valid     (rsp_ing_dat_free_valid),
      .rsp_ing_dat_free_txn       (rsp_ing_dat_free_txn),
      .ing_snp_srsp_valid         (ing_snp_srsp_valid),
      .ing_snp_srsp               (ing_snp_srsp),
      .ing_trk_ack_valid          (ing_trk_ack_valid),
      .ing_trk_ack_idx            (ing_trk_ack_idx),
      .trk_ing_wdat_expect_valid  (trk_ing_wdat_expect_valid),
      .trk_ing_wdat_expect_cluster(trk_ing_wdat_expect_cluster),
      .ing_dbuf_wr_valid          (ing_dbuf_wr_valid),
      .ing_dbuf_wr                (ing_dbuf_wr),
      .dbuf_ing_wr_ready          (dbuf_ing_wr_ready),
      .ing_trk_wdat_valid         (ing_trk_wdat_valid),
      .ing_trk_wdat               (ing_trk_wdat),
      .ing_fen_synd_valid         (ing_fen_synd_valid),
      .ing_fen_synd               (ing_fen_synd),
      .fen_ing_synd_ready         (fen_ing_synd_ready)
  );

  // ==========================================================================
  // Clock and reset
  // ==========================================================================

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
  end

  // ==========================================================================
  // Monitors
  // ==========================================================================

  int          cycle;
  int          errors;
  int          granted        [N_CLUSTERS] [CHANNELS];
  int          held           [N_CLUSTERS] [CHANNELS];
  req_event_t  req_log        [         $];
  ing_err_t    err_log        [         $];
  synd_t       synd_log       [         $];
  srsp_event_t srsp_log       [         $];
  srsp_event_t ack_log        [         $];
  wr_event_t   wr_log         [         $];
  wdat_event_t wdat_log       [         $];
  logic        free_after_pop;

  // Requests of each cluster inside the ingress, counted from the flit to
  // the tracker's handshake. Only requests sent with a credit and good
  // parity are counted, and only while pending_watch is set.
  logic        pending_watch;
  int          pending_inside [N_CLUSTERS];
  int          pending_checks;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle <= 0;
    end else begin
      cycle <= cycle + 1;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      for (int c = 0; c < N_CLUSTERS; c++) begin
        if (hn_cl_req_credit[c]) begin
          granted[c][CH_REQ]++;
          held[c][CH_REQ]++;
        end
        if (hn_cl_srsp_credit[c]) begin
          granted[c][CH_SRSP]++;
          held[c][CH_SRSP]++;
        end
        if (hn_cl_wdat_credit[c]) begin
          granted[c][CH_WDAT]++;
          held[c][CH_WDAT]++;
        end
        if (ing_trk_req_valid[c] && trk_ing_req_ready[c]) begin
          req_log.push_back('{cluster: c, req: ing_trk_req[c], cycle: cycle});
        end
        if (ing_snp_srsp_valid[c]) begin
          srsp_log.push_back('{cluster: c, msg: ing_snp_srsp[c]});
        end
        if (ing_trk_ack_valid[c]) begin
          ack_log.push_back(
              '{cluster: c,
              msg: '{op: SRSP_COMP_ACK, trk_idx: ing_trk_ack_idx[c], way: '0, state: CL_I}});
        end
        if (ing_dbuf_wr_valid[c] && dbuf_ing_wr_ready[c]) begin
          wr_log.push_back('{cluster: c, wr: ing_dbuf_wr[c]});
        end
        if (ing_trk_wdat_valid[c]) begin
          wdat_log.push_back('{cluster: c, msg: ing_trk_wdat[c]});
        end
      end
      if (ing_rsp_err_valid && rsp_ing_err_ready[ing_rsp_err.cluster]) begin
        err_log.push_back(ing_rsp_err);
      end
      if (ing_fen_synd_valid && fen_ing_synd_ready) begin
        synd_log.push_back(ing_fen_synd);
      end
    end
  end

  // A leave waits for every request that the cluster sent, those still in
  // the ingress included, so the cluster shows a request pending in every
  // cycle in which one of its requests is inside.
  always @(posedge clk) begin
    if (rst_n && pending_watch) begin
      for (int c = 0; c < N_CLUSTERS; c++) begin
        if (pending_inside[c] > 0) begin
          pending_checks++;
          if (!ing_fen_req_pending[c]) begin
            fail($sformatf(
                 "request pending: cluster %0d shows none with %0d requests inside",
                 c,
                 pending_inside[c]
                 ));
          end
        end
        if (cl_hn_req_valid[c] && fen_all_active[c] && (^cl_hn_req_flit[c]) == 1'b0) begin
          pending_inside[c]++;
        end
        if (ing_trk_req_valid[c] && trk_ing_req_ready[c]) begin
          pending_inside[c]--;
        end
      end
    end
  end

  // The tracker model frees each request's ID the cycle after it takes it
  cl_vec_t popped;
  txid_t   popped_txn[N_CLUSTERS];

  always @(posedge clk) begin
    for (int c = 0; c < N_CLUSTERS; c++) begin
      popped[c]     <= ing_trk_req_valid[c] && trk_ing_req_ready[c];
      popped_txn[c] <= ing_trk_req[c].txn_id;
    end
  end

  always @(negedge clk) begin
    for (int c = 0; c < N_CLUSTERS; c++) begin
      rsp_ing_rsp_free_valid[c] <= free_after_pop && popped[c];
      rsp_ing_rsp_free_txn[c]   <= popped_txn[c];
    end
  end

  // ==========================================================================
  // Helpers
  // ==========================================================================

  task automatic fail(input string message);
    errors++;
    if (errors <= 20) begin
      $display("ERROR tb_cghn_ingress: %s", message);
    end
  endtask

  function automatic addr_t good_addr(input logic [LINE_W-1:0] line);
    return line_to_addr(line, INSTANCE);
  endfunction

  task automatic send_req(input int c, input logic [3:0] op, input txid_t txn, input addr_t addr,
                          input logic bad_parity = 1'b0);
    req_flit_t flit;
    flit = '{op: req_op_e'(op), txn_id: txn, addr: addr, parity: 1'b0};
    flit.parity = ^flit ^ bad_parity;
    cl_hn_req_valid[c] = 1'b1;
    cl_hn_req_flit[c] = flit;
    if (held[c][CH_REQ] > 0) begin
      held[c][CH_REQ]--;
    end
    @(negedge clk);
    cl_hn_req_valid[c] = 1'b0;
  endtask

  task automatic send_srsp(input int c, input srsp_op_e op, input trk_t idx, input way_t way,
                           input cl_state_e state, input logic bad_parity = 1'b0);
    srsp_flit_t flit;
    flit = '{op: op, trk_idx: idx, way: way, state: state, parity: 1'b0};
    flit.parity = ^flit ^ bad_parity;
    cl_hn_srsp_valid[c] = 1'b1;
    cl_hn_srsp_flit[c] = flit;
    if (held[c][CH_SRSP] > 0) begin
      held[c][CH_SRSP]--;
    end
    @(negedge clk);
    cl_hn_srsp_valid[c] = 1'b0;
  endtask

  task automatic send_wdat(input int c, input trk_t idx, input beat_t beat,
                           input wdat_state_e state, input data_t data,
                           input logic bad_parity = 1'b0);
    wdat_flit_t flit;
    flit = '{trk_idx: idx, beat: beat, state: state, parity: 1'b0, data: data};
    flit.parity = ^{flit.trk_idx, flit.beat, flit.state} ^ bad_parity;
    cl_hn_wdat_valid[c] = 1'b1;
    cl_hn_wdat_flit[c] = flit;
    if (held[c][CH_WDAT] > 0) begin
      held[c][CH_WDAT]--;
    end
    @(negedge clk);
    cl_hn_wdat_valid[c] = 1'b0;
  endtask

  task automatic join_cluster(input int c);
    fen_all_active[c] = 1'b1;
    fen_all_join[c]   = 1'b1;
    @(negedge clk);
    fen_all_join[c] = 1'b0;
  endtask

  task automatic leave_cluster(input int c);
    fen_all_active[c] = 1'b0;
    for (int h = 0; h < CHANNELS; h++) begin
      held[c][h] = 0;
    end
    @(negedge clk);
  endtask

  task automatic settle();
    repeat (SETTLE) @(negedge clk);
  endtask

  task automatic expect_error(input int c, input txid_t txn, input err_e err, input string what);
    synd_t    synd;
    ing_err_t got;
    logic     both;
    both = (err_log.size() != 0) && (synd_log.size() != 0);
    if (err_log.size() == 0) begin
      fail($sformatf("%s: no error response", what));
    end else begin
      got = err_log.pop_front();
      if (got.cluster != cl_t'(c) || got.txn_id != txn || got.err != err) begin
        fail(
            $sformatf(
            "%s: error response cluster %0d txn %0d err %0d", what, got.cluster, got.txn_id, got.err
            ));
      end
    end
    if (synd_log.size() == 0) begin
      fail($sformatf("%s: no syndrome", what));
    end else begin
      synd = synd_log.pop_front();
      if (synd.src != SYN_INGRESS || synd.err != err || synd.cluster != 4'(c)
          || synd.ident[TXID_W-1:0] != txn) begin
        fail($sformatf(
             "%s: syndrome src %0d err %0d cluster %0d", what, synd.src, synd.err, synd.cluster));
      end
    end
    if (both && (synd.line != 32'(got.line))) begin
      fail($sformatf("%s: error response line %h, syndrome line %h", what, got.line, synd.line));
    end
    if (req_log.size() != 0) begin
      fail($sformatf("%s: refused request reached the tracker", what));
      req_log.delete();
    end
  endtask

  // Line of the oldest error response, before expect_error takes it
  task automatic expect_error_line(input line_t line, input string what);
    if (err_log.size() != 0 && err_log[0].line != line) begin
      fail($sformatf("%s: error response line %h, not %h", what, err_log[0].line, line));
    end
  endtask

  task automatic expect_synd(input synd_src_e src, input err_e err, input int c, input string what);
    synd_t synd;
    if (synd_log.size() == 0) begin
      fail($sformatf("%s: no syndrome", what));
    end else begin
      synd = synd_log.pop_front();
      if (synd.src != src || synd.err != err || synd.cluster != 4'(c)) begin
        fail($sformatf(
             "%s: syndrome src %0d err %0d cluster %0d", what, synd.src, synd.err, synd.cluster));
      end
    end
  endtask

  task automatic expect_quiet(input string what);
    if (req_log.size() + err_log.size() + synd_log.size() + srsp_log.size() + ack_log.size()
        + wr_log.size() + wdat_log.size() != 0) begin
      fail($sformatf(
           "%s: unexpected output (req %0d err %0d synd %0d srsp %0d ack %0d wr %0d)",
           what,
           req_log.size(),
           err_log.size(),
           synd_log.size(),
           srsp_log.size(),
           ack_log.size(),
           wr_log.size()
           ));
      req_log.delete();
      err_log.delete();
      synd_log.delete();
      srsp_log.delete();
      ack_log.delete();
      wr_log.delete();
      wdat_log.delete();
    end
  endtask

  task automatic expect_credits_back(input int c, input string what);
    for (int h = 0; h < CHANNELS; h++) begin
      int limit;
      limit = (h == CH_REQ) ? REQ_CREDITS : (h == CH_SRSP) ? SRSP_CREDITS : WDAT_CREDITS;
      if (held[c][h] != limit) begin
        fail($sformatf("%s: cluster %0d channel %0d holds %0d credits", what, c, h, held[c][h]));
      end
    end
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================

  task automatic test_credits();
    for (int c = 0; c < N_CLUSTERS; c++) begin
      if (granted[c][CH_REQ] + granted[c][CH_SRSP] + granted[c][CH_WDAT] != 0) begin
        fail($sformatf("credits: cluster %0d got credits before its join", c));
      end
    end
    join_cluster(0);
    join_cluster(1);
    settle();
    expect_credits_back(0, "credits after join");
    expect_credits_back(1, "credits after join");
    for (int c = 2; c < N_CLUSTERS; c++) begin
      if (granted[c][CH_REQ] + granted[c][CH_SRSP] + granted[c][CH_WDAT] != 0) begin
        fail($sformatf("credits: inactive cluster %0d got credits", c));
      end
    end
  endtask

  task automatic test_good_request();
    int sent_cycle;
    sent_cycle = cycle;
    send_req(0, REQ_READ_SHARED, 6'd5, good_addr(32'h0001_2345));
    settle();
    if (req_log.size() != 1) begin
      fail($sformatf("good request: %0d requests at the tracker", req_log.size()));
    end else begin
      req_event_t got;
      got = req_log.pop_front();
      if (got.cluster != 0 || got.req.op != REQ_READ_SHARED || got.req.txn_id != 6'd5
          || got.req.line != 32'h0001_2345) begin
        fail("good request: wrong fields");
      end
      if (got.cycle != sent_cycle + 1) begin
        fail($sformatf("good request: head in cycle %0d, flit in cycle %0d", got.cycle, sent_cycle
             ));
      end
    end
    expect_quiet("good request");
    expect_credits_back(0, "good request");
  endtask

  task automatic test_errors();
    // Parity, opcode, field and quarter
    send_req(0, REQ_READ_UNIQUE, 6'd10, good_addr(32'h100), 1'b1);
    settle();
    expect_error_line(line_t'(32'h100), "parity");
    expect_error(0, 6'd10, ERR_PARITY, "parity");
    send_req(0, 4'd9, 6'd11, good_addr(32'h101));
    settle();
    expect_error_line(line_t'(32'h101), "opcode");
    expect_error(0, 6'd11, ERR_OPCODE, "opcode");
    send_req(0, REQ_EVICT, 6'd12, good_addr(32'h102) | addr_t'(6'h08));
    settle();
    expect_error_line(line_t'(32'h102), "field");
    expect_error(0, 6'd12, ERR_FIELD, "field");
    send_req(0, REQ_CLEAN_SHARED, 6'd13, line_to_addr(32'h103, INSTANCE + 2'd1));
    settle();
    expect_error_line(line_t'(32'h103), "quarter");
    expect_error(0, 6'd13, ERR_QUARTER, "quarter");
    expect_quiet("checks");
    expect_credits_back(0, "checks");

    // Duplicate ID, then the same ID again once freed
    trk_ing_req_ready[1] = 1'b0;
    send_req(1, REQ_READ_SHARED, 6'd20, good_addr(32'h200));
    send_req(1, REQ_READ_SHARED, 6'd20, good_addr(32'h201));
    settle();
    expect_error_line(line_t'(32'h201), "duplicate ID");
    expect_error(1, 6'd20, ERR_DUP_ID, "duplicate ID");
    trk_ing_req_ready[1] = 1'b1;
    settle();
    if (req_log.size() != 1 || req_log[0].req.line != 32'h200) begin
      fail("duplicate ID: first request lost");
    end
    req_log.delete();
    send_req(1, REQ_READ_SHARED, 6'd20, good_addr(32'h202));
    settle();
    expect_error(1, 6'd20, ERR_DUP_ID, "ID still in use");
    rsp_ing_dat_free_valid[1] = 1'b1;
    rsp_ing_dat_free_txn[1]   = 6'd20;
    @(negedge clk);
    rsp_ing_dat_free_valid[1] = 1'b0;
    send_req(1, REQ_READ_SHARED, 6'd20, good_addr(32'h203));
    settle();
    if (req_log.size() != 1 || req_log[0].req.line != 32'h203) begin
      fail("freed ID: request not accepted");
    end
    req_log.delete();
    expect_quiet("duplicate ID");

    // The tracker takes a request in its check cycle, and a duplicate of its
    // ID in the next cycle is refused while the request waits for admission
    send_req(0, REQ_READ_SHARED, 6'd22, good_addr(32'h210));
    send_req(0, REQ_READ_UNIQUE, 6'd22, good_addr(32'h211));
    settle();
    if (req_log.size() != 1 || req_log[0].req.line != 32'h210 || req_log[0].req.txn_id != 6'd22)
    begin
      fail("duplicate ID behind a taken request: first request not taken once");
    end
    req_log.delete();
    expect_error(0, 6'd22, ERR_DUP_ID, "duplicate ID behind a taken request");
    rsp_ing_dat_free_valid[0] = 1'b1;
    rsp_ing_dat_free_txn[0]   = 6'd22;
    @(negedge clk);
    rsp_ing_dat_free_valid[0] = 1'b0;
    expect_quiet("duplicate ID behind a taken request");
    expect_credits_back(0, "duplicate ID behind a taken request");

    // No credit: a fifth request with four credits and a stalled tracker
    trk_ing_req_ready[1] = 1'b0;
    for (int i = 0; i < REQ_CREDITS + 1; i++) begin
      send_req(1, REQ_READ_SHARED, txid_t'(30 + i), good_addr(32'h300 + i));
    end
    settle();
    expect_error_line(line_t'(32'h300 + REQ_CREDITS), "no credit");
    expect_error(1, txid_t'(30 + REQ_CREDITS), ERR_NO_CREDIT, "no credit");
    trk_ing_req_ready[1] = 1'b1;
    settle();
    if (req_log.size() != REQ_CREDITS) begin
      fail($sformatf("no credit: %0d of %0d requests passed", req_log.size(), REQ_CREDITS));
    end
    for (int i = 0; i < REQ_CREDITS && i < req_log.size(); i++) begin
      if (req_log[i].req.txn_id != txid_t'(30 + i)) begin
        fail("no credit: requests out of order");
      end
    end
    req_log.delete();
    expect_quiet("no credit");
    expect_credits_back(1, "no credit");
  endtask

  // Refusals of a cluster whose error responses cannot leave. The ingress
  // error queue holds two, and the input buffer keeps the later requests
  // sent with a credit, with their credits, until the queue drains.
  task automatic fill_error_queue(input int c, input int base);
    for (int i = 0; i < ERR_QUEUE_DEPTH; i++) begin
      send_req(c, REQ_READ_SHARED, txid_t'(base + i), good_addr(32'h600 + i), 1'b1);
    end
    settle();
    for (int i = 0; i < ERR_QUEUE_DEPTH; i++) begin
      synd_t synd;
      if (synd_log.size() == 0) begin
        fail("error queue hold: no syndrome for a queued refusal");
      end else begin
        synd = synd_log.pop_front();
        if (synd.err != ERR_PARITY || synd.ident[TXID_W-1:0] != txid_t'(base + i)
            || synd.ident[RESP_LOST_BIT]) begin
          fail("error queue hold: wrong syndrome for a queued refusal");
        end
      end
    end
    if (err_log.size() != 0) begin
      fail("error queue hold: error response without room");
    end
  endtask

  task automatic test_error_queue_hold();
    int c;
    c = 2;
    join_cluster(c);
    settle();
    rsp_ing_err_ready[c] = 1'b0;
    fill_error_queue(c, 0);
    expect_credits_back(c, "error queue hold: queued refusals");
    if (ing_fen_err_pending != cl_vec_t'(1 << c)) begin
      fail($sformatf("error queue hold: error responses owed %0h", ing_fen_err_pending));
    end

    // Three refusals and a good request wait with their credits
    for (int i = 0; i < REQ_CREDITS - 1; i++) begin
      send_req(c, REQ_READ_SHARED, txid_t'(10 + i), good_addr(32'h610 + i), 1'b1);
    end
    send_req(c, REQ_READ_SHARED, 6'd20, good_addr(32'h620));
    settle();
    if (held[c][CH_REQ] != 0) begin
      fail($sformatf("error queue hold: %0d credits back while held", held[c][CH_REQ]));
    end
    if (req_log.size() + err_log.size() + synd_log.size() != 0) begin
      fail("error queue hold: held request checked");
    end

    // Another cluster goes on meanwhile
    send_req(0, REQ_READ_SHARED, 6'd50, good_addr(32'h630));
    send_req(0, REQ_READ_SHARED, 6'd51, good_addr(32'h631), 1'b1);
    settle();
    if (req_log.size() != 1 || req_log[0].cluster != 0 || req_log[0].req.txn_id != 6'd50) begin
      fail("error queue hold: other cluster stalled");
    end
    req_log.delete();
    expect_error(0, 6'd51, ERR_PARITY, "error queue hold: other cluster refusal");
    rsp_ing_dat_free_valid[0] = 1'b1;
    rsp_ing_dat_free_txn[0]   = 6'd50;
    @(negedge clk);
    rsp_ing_dat_free_valid[0] = 1'b0;

    // Only a request sent without a credit loses its response
    send_req(c, REQ_READ_SHARED, 6'd30, good_addr(32'h640));
    settle();
    if (synd_log.size() != 1 || synd_log[0].err != ERR_NO_CREDIT
        || synd_log[0].ident[TXID_W-1:0] != 6'd30 || !synd_log[0].ident[RESP_LOST_BIT]) begin
      fail("error queue hold: no-credit request not logged as dropped");
    end
    synd_log.delete();

    // The queue drains and the held requests follow in order
    rsp_ing_err_ready[c] = 1'b1;
    settle();
    for (int i = 0; i < ERR_QUEUE_DEPTH; i++) begin
      if (err_log.size() == 0 || err_log[0].txn_id != txid_t'(i) || err_log[0].err != ERR_PARITY)
      begin
        fail("error queue hold: queued response lost");
      end
      if (err_log.size() != 0) void'(err_log.pop_front());
    end
    if (req_log.size() != 1 || req_log[0].req.txn_id != 6'd20 || req_log[0].req.line != 32'h620)
    begin
      fail("error queue hold: held request not admitted");
    end
    req_log.delete();
    for (int i = 0; i < REQ_CREDITS - 1; i++) begin
      expect_error_line(line_t'(32'h610 + i), "error queue hold: held refusal");
      expect_error(c, txid_t'(10 + i), ERR_PARITY, "error queue hold: held refusal");
    end
    expect_quiet("error queue hold");
    expect_credits_back(c, "error queue hold");
    if (ing_fen_err_pending != '0) begin
      fail("error queue hold: error responses still owed after the drain");
    end
    rsp_ing_dat_free_valid[c] = 1'b1;
    rsp_ing_dat_free_txn[c]   = 6'd20;
    @(negedge clk);
    rsp_ing_dat_free_valid[c] = 1'b0;

    // A leave clears the hold, the queue and the held requests
    rsp_ing_err_ready[c] = 1'b0;
    fill_error_queue(c, 0);
    for (int i = 0; i < REQ_CREDITS; i++) begin
      send_req(c, REQ_READ_SHARED, txid_t'(10 + i), good_addr(32'h650 + i), 1'b1);
    end
    settle();
    leave_cluster(c);
    rsp_ing_err_ready[c] = 1'b1;
    settle();
    expect_quiet("error queue hold: leave");
    if (ing_fen_err_pending != '0) begin
      fail("error queue hold: error responses still owed after the leave");
    end
    join_cluster(c);
    settle();
    expect_credits_back(c, "error queue hold: rejoin");
    send_req(c, REQ_READ_SHARED, 6'd40, good_addr(32'h660), 1'b1);
    settle();
    expect_error(c, 6'd40, ERR_PARITY, "error queue hold: refusal after rejoin");
    expect_quiet("error queue hold: rejoin");
    leave_cluster(c);
  endtask

  task automatic test_inactive();
    send_req(3, REQ_READ_SHARED, 6'd1, good_addr(32'h400));
    send_srsp(3, SRSP_SNP_RESP, trk_t'(3), '0, CL_I);
    send_wdat(3, trk_t'(3), 1'b0, WDAT_DIRTY, '1);
    settle();
    expect_quiet("inactive cluster");
    if (granted[3][CH_REQ] + granted[3][CH_SRSP] + granted[3][CH_WDAT] != 0) begin
      fail("inactive cluster: credits granted");
    end
  endtask

  task automatic test_srsp();
    send_srsp(0, SRSP_SNP_RESP, trk_t'(17), way_t'(5), CL_S);
    send_srsp(0, SRSP_SNP_RESP_DATA, trk_t'(18), way_t'(2), CL_I);
    send_srsp(0, SRSP_COMP_ACK, trk_t'(19), '0, CL_I);
    settle();
    if (srsp_log.size() != 2) begin
      fail($sformatf("snoop responses: %0d routed", srsp_log.size()));
    end else begin
      if (srsp_log[0].msg != srsp_msg_t
'{op: SRSP_SNP_RESP, trk_idx: trk_t'(17), way: way_t'(5), state: CL_S}
          || srsp_log[1].msg != srsp_msg_t
'{op: SRSP_SNP_RESP_DATA, trk_idx: trk_t'(18), way: way_t'(2), state: CL_I}
          ) begin
        fail("snoop responses: wrong fields");
      end
    end
    if (ack_log.size() != 1 || ack_log[0].msg.trk_idx != trk_t'(19)) begin
      fail("CompAck: not routed");
    end
    srsp_log.delete();
    ack_log.delete();
    send_srsp(0, SRSP_SNP_RESP, trk_t'(20), way_t'(1), CL_I, 1'b1);
    settle();
    expect_synd(SYN_BAD_SRSP, ERR_PARITY, 0, "snoop response parity");
    send_srsp(0, srsp_op_e'(2'd3), trk_t'(21), way_t'(1), CL_I);
    settle();
    expect_synd(SYN_BAD_SRSP, ERR_OPCODE, 0, "snoop response opcode");
    expect_quiet("snoop responses");
    expect_credits_back(0, "snoop responses");
  endtask

  task automatic test_wdat();
    data_t beat0;
    data_t beat1;
    beat0 = {8{32'hA5A5_0000 + $urandom_range(65535)}};
    beat1 = {8{32'h5A5A_0000 + $urandom_range(65535)}};
    trk_ing_wdat_expect_valid[9] = 1'b1;
    trk_ing_wdat_expect_cluster[9] = cl_t'(1);

    // Beat 1 first, with the buffer stalled for a while
    dbuf_ing_wr_ready[1] = 1'b0;
    send_wdat(1, trk_t'(9), 1'b1, WDAT_DIRTY, beat1);
    send_wdat(1, trk_t'(9), 1'b0, WDAT_DIRTY, beat0);
    settle();
    if (wr_log.size() != 0) begin
      fail("write data: written while the buffer was stalled");
    end
    dbuf_ing_wr_ready[1] = 1'b1;
    settle();
    if (wr_log.size() != 2 || wr_log[0].wr != dbuf_wr_t
'{trk_idx: trk_t'(9), beat: 1'b1, data: beat1}
        || wr_log[1].wr != dbuf_wr_t
'{trk_idx: trk_t'(9), beat: 1'b0, data: beat0}
        ) begin
      fail("write data: wrong buffer writes");
    end
    if (wdat_log.size() != 1 || wdat_log[0].cluster != 1 || wdat_log[0].msg.trk_idx != trk_t'(9)
        || wdat_log[0].msg.state != WDAT_DIRTY) begin
      fail("write data: no arrival message");
    end
    wr_log.delete();
    wdat_log.delete();
    trk_ing_wdat_expect_valid[9] = 1'b0;

    // Not expected, from the wrong cluster, and with bad parity
    send_wdat(1, trk_t'(9), 1'b0, WDAT_CLEAN, beat0);
    settle();
    expect_synd(SYN_BAD_WDAT, ERR_ILLEGAL, 1, "unexpected write data");
    trk_ing_wdat_expect_valid[12]   = 1'b1;
    trk_ing_wdat_expect_cluster[12] = cl_t'(1);
    send_wdat(0, trk_t'(12), 1'b0, WDAT_CLEAN, beat0);
    settle();
    expect_synd(SYN_BAD_WDAT, ERR_ILLEGAL, 0, "write data from the wrong cluster");
    send_wdat(1, trk_t'(12), 1'b0, WDAT_CLEAN, beat0, 1'b1);
    settle();
    expect_synd(SYN_BAD_WDAT, ERR_PARITY, 1, "write data parity");
    trk_ing_wdat_expect_valid[12] = 1'b0;
    expect_quiet("write data errors");
    expect_credits_back(0, "write data");
    expect_credits_back(1, "write data");
  endtask

  task automatic test_leave_and_rejoin();
    trk_ing_req_ready[0] = 1'b0;
    send_req(0, REQ_READ_SHARED, 6'd40, good_addr(32'h500));
    send_req(0, REQ_READ_SHARED, 6'd41, good_addr(32'h501));
    settle();
    leave_cluster(0);
    settle();
    trk_ing_req_ready[0] = 1'b1;
    settle();
    expect_quiet("leave drops queued requests");
    join_cluster(0);
    settle();
    expect_credits_back(0, "rejoin");
    send_req(0, REQ_READ_SHARED, 6'd40, good_addr(32'h502));
    settle();
    if (req_log.size() != 1 || req_log[0].req.line != 32'h502) begin
      fail("rejoin: ID not free after leave");
    end
    req_log.delete();
    rsp_ing_dat_free_valid[0] = 1'b1;
    rsp_ing_dat_free_txn[0]   = 6'd40;
    @(negedge clk);
    rsp_ing_dat_free_valid[0] = 1'b0;
  endtask

  // Requests inside the ingress keep the cluster pending: one passed on in
  // its capture cycle, two held back by the tracker, and one held in the
  // input buffer behind a full error queue.
  task automatic test_req_pending();
    int c;
    c = 0;
    free_after_pop = 1'b1;
    for (int i = 0; i < N_CLUSTERS; i++) begin
      pending_inside[i] = 0;
    end
    pending_checks = 0;
    pending_watch  = 1'b1;

    // Passed on at once
    send_req(c, REQ_READ_SHARED, 6'd1, good_addr(32'h700));
    settle();

    // Held by the tracker
    trk_ing_req_ready[c] = 1'b0;
    send_req(c, REQ_READ_SHARED, 6'd2, good_addr(32'h701));
    send_req(c, REQ_READ_SHARED, 6'd3, good_addr(32'h702));
    settle();
    trk_ing_req_ready[c] = 1'b1;
    settle();
    if (req_log.size() != 3) begin
      fail($sformatf("request pending: %0d of 3 requests at the tracker", req_log.size()));
    end
    req_log.delete();

    // Held in the input buffer
    rsp_ing_err_ready[c] = 1'b0;
    fill_error_queue(c, 8);
    send_req(c, REQ_READ_SHARED, 6'd4, good_addr(32'h703));
    settle();
    if (req_log.size() != 0) begin
      fail("request pending: request passed a full error queue");
    end
    rsp_ing_err_ready[c] = 1'b1;
    settle();
    if (req_log.size() != 1 || req_log[0].req.txn_id != 6'd4) begin
      fail("request pending: held request not admitted");
    end
    req_log.delete();
    for (int i = 0; i < ERR_QUEUE_DEPTH; i++) begin
      if (err_log.size() == 0 || err_log[0].txn_id != txid_t'(8 + i)) begin
        fail("request pending: queued response lost");
      end
      if (err_log.size() != 0) void'(err_log.pop_front());
    end

    pending_watch = 1'b0;
    if (pending_checks == 0) begin
      fail("request pending: no cycle checked");
    end
    if (pending_inside[c] != 0 || ing_fen_req_pending[c]) begin
      fail($sformatf("request pending: still pending with %0d requests inside", pending_inside[c]));
    end
    free_after_pop = 1'b0;
    expect_quiet("request pending");
    expect_credits_back(c, "request pending");
  endtask

  // Random requests on two clusters with a random tracker stall. The
  // cluster model keeps to its credits and to free IDs.
  task automatic test_random();
    int           sent    [2];
    int           received[2];
    logic  [63:0] in_use  [2];
    txid_t        order   [2] [$];
    line_t        lines   [2] [$];
    // A leave and a join free every ID left in use by the earlier tests
    leave_cluster(0);
    leave_cluster(1);
    join_cluster(0);
    join_cluster(1);
    settle();
    free_after_pop = 1'b1;
    for (int c = 0; c < 2; c++) begin
      sent[c]     = 0;
      received[c] = 0;
      in_use[c]   = '0;
    end
    fork
      begin
        for (int n = 0; n < 8 * RANDOM_REQUESTS; n++) begin
          trk_ing_req_ready[0] = ($urandom_range(99) < 60);
          trk_ing_req_ready[1] = ($urandom_range(99) < 30);
          @(negedge clk);
        end
        trk_ing_req_ready[1:0] = 2'b11;
      end
      for (int c = 0; c < 2; c++) begin
        automatic int cl = c;
        while (sent[cl] < RANDOM_REQUESTS) begin
          if (held[cl][CH_REQ] > 0 && $urandom_range(99) < 70) begin
            txid_t txn;
            line_t line;
            txn = txid_t'($urandom_range(63));
            if (in_use[cl][txn]) begin
              @(negedge clk);
            end else begin
              line = line_t'({$urandom, $urandom});
              in_use[cl][txn] = 1'b1;
              order[cl].push_back(txn);
              lines[cl].push_back(line);
              sent[cl]++;
              send_req(cl, req_op_e'($urandom_range(7)), txn, good_addr(line));
            end
          end else begin
            @(negedge clk);
          end
        end
      end
      begin
        while (received[0] + received[1] < 2 * RANDOM_REQUESTS) begin
          @(posedge clk);
          #1;
          while (req_log.size() != 0) begin
            req_event_t got;
            int cl;
            got = req_log.pop_front();
            cl  = got.cluster;
            if (cl > 1 || order[cl].size() == 0) begin
              fail("random: request from nowhere");
            end else begin
              txid_t txn;
              line_t line;
              txn  = order[cl].pop_front();
              line = lines[cl].pop_front();
              if (got.req.txn_id != txn || got.req.line != line) begin
                fail($sformatf("random: cluster %0d request out of order", cl));
              end
              in_use[cl][txn] = 1'b0;
              received[cl]++;
            end
          end
        end
      end
    join
    free_after_pop = 1'b0;
    settle();
    expect_quiet("random");
    expect_credits_back(0, "random");
    expect_credits_back(1, "random");
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================

  initial begin
    void'($urandom(SEED));
    errors                    = 0;
    free_after_pop            = 1'b0;
    pending_watch             = 1'b0;
    cl_hn_req_valid           = '0;
    cl_hn_srsp_valid          = '0;
    cl_hn_wdat_valid          = '0;
    fen_all_active            = '0;
    fen_all_join              = '0;
    trk_ing_req_ready         = '1;
    rsp_ing_err_ready         = '1;
    rsp_ing_dat_free_valid    = '0;
    trk_ing_wdat_expect_valid = '0;
    dbuf_ing_wr_ready         = '1;
    fen_ing_synd_ready        = 1'b1;
    for (int c = 0; c < N_CLUSTERS; c++) begin
      cl_hn_req_flit[c]       = '0;
      cl_hn_srsp_flit[c]      = '0;
      cl_hn_wdat_flit[c]      = '0;
      rsp_ing_dat_free_txn[c] = '0;
      for (int h = 0; h < CHANNELS; h++) begin
        granted[c][h] = 0;
        held[c][h]    = 0;
      end
    end
    for (int i = 0; i < TRK_DEPTH; i++) begin
      trk_ing_wdat_expect_cluster[i] = '0;
    end
    wait (rst_n);
    repeat (4) @(negedge clk);

    test_credits();
    test_good_request();
    test_errors();
    test_error_queue_hold();
    test_inactive();
    test_srsp();
    test_wdat();
    test_leave_and_rejoin();
    test_random();
    test_req_pending();

    if (errors != 0) begin
      $fatal(1, "FAIL tb_cghn_ingress: %0d errors", errors);
    end
    $display("PASS tb_cghn_ingress");
    $finish;
  end

  initial begin
    #2_000_000;
    $fatal(1, "FAIL tb_cghn_ingress: timeout");
  end

endmodule
