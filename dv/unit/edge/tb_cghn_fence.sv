// ============================================================================
// tb_cghn_fence.sv : unit test of fence and error control
// ============================================================================

module tb_cghn_fence;
  import cghn_pkg::*;

  localparam int unsigned SEED = 1;
  localparam int unsigned TICK_TIMEOUT = 64;
  localparam int unsigned AGE_TICKS = 2 ** AGE_W;

  // ==========================================================================
  // Design under test
  // ==========================================================================

  logic                         clk;
  logic                         rst_n;
  cl_vec_t                      cl_hn_coh_req;
  cl_vec_t                      hn_cl_coh_ack;
  logic                         sf_all_init_done;
  cl_vec_t                      fen_all_active;
  cl_vec_t                      fen_all_join;
  cl_vec_t                      fen_all_fenced;
  logic                         fen_all_tick;
  logic        [ TIMEOUT_W-1:0] reg_all_timeout;
  cl_vec_t                      snp_fen_timeout;
  cl_vec_t                      snp_fen_credit_timeout;
  line_t                        snp_fen_line            [N_CLUSTERS];
  cl_vec_t                      trk_fen_timeout;
  line_t                        trk_fen_timeout_line    [N_CLUSTERS];
  line_t                        trk_fen_line            [N_CLUSTERS];
  cl_vec_t                      rsp_fen_timeout;
  line_t                        rsp_fen_line            [N_CLUSTERS];
  cl_vec_t                      rsp_fen_unique_dirty;
  cl_vec_t                      trk_fen_busy;
  cl_vec_t                      trk_fen_own_busy;
  cl_vec_t                      ing_fen_req_pending;
  cl_vec_t                      ing_fen_err_pending;
  cl_vec_t                      rsp_fen_err_pending;
  logic                         fen_trk_walk_valid;
  fence_walk_t                  fen_trk_walk;
  logic                         trk_fen_walk_ready;
  logic                         sf_fen_walk_ack;
  logic                         reg_fen_unfence_valid;
  cl_t                          reg_fen_unfence_cluster;
  logic                         ing_fen_synd_valid;
  synd_t                        ing_fen_synd;
  logic                         fen_ing_synd_ready;
  logic                         trk_fen_synd_valid;
  synd_t                        trk_fen_synd;
  logic                         fen_trk_synd_ready;
  logic                         snp_fen_synd_valid;
  synd_t                        snp_fen_synd;
  logic                         fen_snp_synd_ready;
  logic                         mem_fen_synd_valid;
  synd_t                        mem_fen_synd;
  logic                         fen_mem_synd_ready;
  logic                         reg_fen_synd_pop;
  logic                         fen_reg_synd_valid;
  synd_t                        fen_reg_synd;
  logic                         fen_reg_synd_overflow;
  logic                         fen_reg_synd_event;
  synd_src_e                    fen_reg_synd_src;
  logic                         fen_reg_fence_event;
  logic        [CL_COUNT_W-1:0] fen_reg_fence_count;
  coh_state_e                   fen_reg_coh_state       [N_CLUSTERS];
  logic                         fen_reg_walk_busy;
  cl_vec_t                      fen_all_ack_next;

  // Response unit, whose UD grant report joins the driven one
  logic                         trk_rsp_req_valid;
  rsp_req_t                     trk_rsp_req;
  cl_vec_t                      rsp_trk_req_ready;
  logic                         ing_rsp_err_valid;
  ing_err_t                     ing_rsp_err;
  cl_vec_t                      rsp_ing_err_ready;
  cl_vec_t                      rsp_unit_err_pending;
  trk_vec_t                     rsp_trk_sent;
  cl_vec_t                      rsp_ing_rsp_free_valid;
  txid_t                        rsp_ing_rsp_free_txn    [N_CLUSTERS];
  cl_vec_t                      rsp_ing_dat_free_valid;
  txid_t                        rsp_ing_dat_free_txn    [N_CLUSTERS];
  cl_vec_t                      rsp_dbuf_rd_valid;
  dbuf_rd_t                     rsp_dbuf_rd             [N_CLUSTERS];
  cl_vec_t                      dbuf_rsp_rd_data_valid;
  data_t                        dbuf_rsp_rd_data        [N_CLUSTERS];
  cl_vec_t                      hn_cl_rsp_valid;
  rsp_flit_t                    hn_cl_rsp_flit          [N_CLUSTERS];
  cl_vec_t                      cl_hn_rsp_credit;
  cl_vec_t                      hn_cl_dat_valid;
  dat_flit_t                    hn_cl_dat_flit          [N_CLUSTERS];
  cl_vec_t                      rsp_unit_timeout;
  cl_vec_t                      rsp_unit_unique_dirty;
  cl_vec_t                      rsp_unit_line_valid;
  trk_t                         rsp_unit_line_idx       [N_CLUSTERS];
  cl_vec_t                      rsp_unit_err_line_valid;
  line_t                        rsp_unit_err_line       [N_CLUSTERS];
  line_t                        trk_rsp_entry_line      [ TRK_DEPTH];

  cghn_fence u_dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .cl_hn_coh_req          (cl_hn_coh_req),
      .hn_cl_coh_ack          (hn_cl_coh_ack),
      .sf_all_init_done       (sf_all_init_done),
      .fen_all_active         (fen_all_active),
      .fen_all_ack_next       (fen_all_ack_next),
      .fen_all_join           (fen_all_join),
      .fen_all_fenced         (fen_all_fenced),
      .fen_all_tick           (fen_all_tick),
      .reg_all_timeout        (reg_all_timeout),
      .snp_fen_timeout        (snp_fen_timeout),
      .snp_fen_credit_timeout (snp_fen_credit_timeout),
      .snp_fen_line           (snp_fen_line),
      .trk_fen_timeout        (trk_fen_timeout),
      .trk_fen_line           (trk_fen_line),
      .rsp_fen_timeout        (rsp_fen_timeout | rsp_unit_timeout),
      .rsp_fen_err_line_valid (rsp_unit_err_line_valid),
      .rsp_fen_err_line       (rsp_unit_err_line),
      .rsp_fen_unique_dirty   (rsp_fen_unique_dirty | rsp_unit_unique_dirty),
      .trk_fen_busy           (trk_fen_busy),
      .trk_fen_own_busy       (trk_fen_own_busy),
      .ing_fen_req_pending    (ing_fen_req_pending),
      .ing_fen_err_pending    (ing_fen_err_pending),
      .rsp_fen_err_pending    (rsp_fen_err_pending),
      .fen_trk_walk_valid     (fen_trk_walk_valid),
      .fen_trk_walk           (fen_trk_walk),
      .trk_fen_walk_ready     (trk_fen_walk_ready),
      .sf_fen_walk_ack        (sf_fen_walk_ack),
      .reg_fen_unfence_valid  (reg_fen_unfence_valid),
      .reg_fen_unfence_cluster(reg_fen_unfence_cluster),
      .ing_fen_synd_valid     (ing_fen_synd_valid),
      .ing_fen_synd           (ing_fen_synd),
      .fen_ing_synd_ready     (fen_ing_synd_ready),
      .trk_fen_synd_valid     (trk_fen_synd_valid),
      .trk_fen_synd           (trk_fen_synd),
      .fen_trk_synd_ready     (fen_trk_synd_ready),
      .snp_fen_synd_valid     (snp_fen_synd_valid),
      .snp_fen_synd           (snp_fen_synd),
      .fen_snp_synd_ready     (fen_snp_synd_ready),
      .mem_fen_synd_valid     (mem_fen_synd_valid),
      .mem_fen_synd           (mem_fen_synd),
      .fen_mem_synd_ready     (fen_mem_synd_ready),
      .reg_fen_synd_pop       (reg_fen_synd_pop),
      .fen_reg_synd_valid     (fen_reg_synd_valid),
      .fen_reg_synd           (fen_reg_synd),
      .fen_reg_synd_overflow  (fen_reg_synd_overflow),
      .fen_reg_synd_event     (fen_reg_synd_event),
      .fen_reg_synd_src       (fen_reg_synd_src),
      .fen_reg_fence_event    (fen_reg_fence_event),
      .fen_reg_fence_count    (fen_reg_fence_count),
      .fen_reg_coh_state      (fen_reg_coh_state),
      .fen_reg_walk_busy      (fen_reg_walk_busy)
  );

  cghn_rsp u_rsp (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .trk_rsp_req_valid     (trk_rsp_req_valid),
      .trk_rsp_req           (trk_rsp_req),
      .rsp_trk_req_ready     (rsp_trk_req_ready),
      .ing_rsp_err_valid     (ing_rsp_err_valid),
      .ing_rsp_err           (ing_rsp_err),
      .rsp_ing_err_ready     (rsp_ing_err_ready),
      .rsp_fen_err_pending   (rsp_unit_err_pending),
      .rsp_trk_sent          (rsp_trk_sent),
      .rsp_ing_rsp_free_valid(rsp_ing_rsp_free_valid),
      .rsp_ing_rsp_free_txn  (rsp_ing_rsp_free_txn),
      .rsp_ing_dat_free_valid(rsp_ing_dat_free_valid),
      .rsp_ing_dat_free_txn  (rsp_ing_dat_free_txn),
      .rsp_dbuf_rd_valid     (rsp_dbuf_rd_valid),
      .rsp_dbuf_rd           (rsp_dbuf_rd),
      .dbuf_rsp_rd_ready     ('1),
      .dbuf_rsp_rd_data_valid(dbuf_rsp_rd_data_valid),
      .dbuf_rsp_rd_data      (dbuf_rsp_rd_data),
      .hn_cl_rsp_valid       (hn_cl_rsp_valid),
      .hn_cl_rsp_flit        (hn_cl_rsp_flit),
      .cl_hn_rsp_credit      (cl_hn_rsp_credit),
      .hn_cl_dat_valid       (hn_cl_dat_valid),
      .hn_cl_dat_flit        (hn_cl_dat_flit),
      .cl_hn_dat_credit      ('0),
      .fen_all_active        (fen_all_active),
      .fen_all_ack_next      (fen_all_ack_next),
      .fen_all_join          (fen_all_join),
      .fen_all_fenced        (fen_all_fenced),
      .fen_all_tick          (fen_all_tick),
      .rsp_fen_timeout       (rsp_unit_timeout),
      .rsp_fen_unique_dirty  (rsp_unit_unique_dirty),
      .rsp_trk_line_valid    (rsp_unit_line_valid),
      .rsp_trk_line_idx      (rsp_unit_line_idx),
      .rsp_fen_err_line_valid(rsp_unit_err_line_valid),
      .rsp_fen_err_line      (rsp_unit_err_line)
  );

  // Tracker line model: a tracker timeout first, then the entry that the
  // response unit names, else the driven line
  always_comb begin
    for (int c = 0; c < N_CLUSTERS; c++) begin
      if (trk_fen_timeout[c]) begin
        trk_fen_line[c] = trk_fen_timeout_line[c];
      end else if (rsp_unit_line_valid[c]) begin
        trk_fen_line[c] = trk_rsp_entry_line[rsp_unit_line_idx[c]];
      end else begin
        trk_fen_line[c] = rsp_fen_line[c];
      end
    end
  end

  // Tracker entry lines
  always_comb begin
    for (int i = 0; i < TRK_DEPTH; i++) begin
      trk_rsp_entry_line[i] = line_t'(32'h0005_0000 + i);
    end
  end

  // ==========================================================================
  // Clock, reset and walk model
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

  int            errors;
  int            joins         [N_CLUSTERS];
  int            fence_events;
  int            ticks;
  int            walk_ops;
  int            wait_cycles;
  int            comps_sent;
  int            errors_sent;
  logic          walk_poison;
  cl_vec_t       walk_mask;
  logic          walk_order_ok;

  // The snoop filter acknowledges each walk op two cycles after issue
  logic    [1:0] ack_pipe;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ack_pipe <= '0;
    end else begin
      ack_pipe <= {ack_pipe[0], fen_trk_walk_valid && trk_fen_walk_ready};
    end
  end

  assign sf_fen_walk_ack = ack_pipe[1];

  // The data buffer answers a read in the next cycle
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dbuf_rsp_rd_data_valid <= '0;
    end else begin
      dbuf_rsp_rd_data_valid <= rsp_dbuf_rd_valid;
    end
  end

  always_comb begin
    for (int c = 0; c < N_CLUSTERS; c++) begin
      dbuf_rsp_rd_data[c] = '0;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      for (int c = 0; c < N_CLUSTERS; c++) begin
        if (fen_all_join[c]) begin
          joins[c]++;
        end
      end
      if (fen_reg_fence_event) begin
        fence_events++;
      end
      if (fen_all_tick) begin
        ticks++;
      end
      if (hn_cl_rsp_valid[0] && hn_cl_rsp_flit[0].op == RSP_COMP) begin
        comps_sent++;
      end
      if (hn_cl_rsp_valid[0] && hn_cl_rsp_flit[0].op == RSP_ERROR) begin
        errors_sent++;
      end
      if (fen_trk_walk_valid && trk_fen_walk_ready) begin
        if (fen_trk_walk.set != set_t'(walk_ops % SF_SETS)) begin
          walk_order_ok = 1'b0;
        end
        walk_ops++;
        walk_poison = fen_trk_walk.poison;
        walk_mask   = fen_trk_walk.fence_mask;
      end
    end
  end

  // ==========================================================================
  // Helpers
  // ==========================================================================

  task automatic fail(input string message);
    errors++;
    if (errors <= 20) begin
      $display("ERROR tb_cghn_fence: %s", message);
    end
  endtask

  task automatic expect_state(input int c, input coh_state_e state, input string what);
    if (fen_reg_coh_state[c] != state) begin
      fail($sformatf("%s: cluster %0d in state %0d, not %0d", what, c, fen_reg_coh_state[c], state
           ));
    end
    if (hn_cl_coh_ack[c] != (state inside {COH_JOINED, COH_LEAVING})) begin
      fail($sformatf("%s: cluster %0d coh_ack %0b", what, c, hn_cl_coh_ack[c]));
    end
  endtask

  task automatic cycles(input int n);
    repeat (n) @(negedge clk);
  endtask

  task automatic wait_walk_done();
    int guard;
    guard = 0;
    while (fen_reg_walk_busy && guard < 4 * SF_SETS) begin
      @(negedge clk);
      guard++;
    end
    if (fen_reg_walk_busy) begin
      fail("walk never finished");
    end
  endtask

  task automatic unfence(input int c);
    reg_fen_unfence_valid   = 1'b1;
    reg_fen_unfence_cluster = cl_t'(c);
    @(negedge clk);
    reg_fen_unfence_valid = 1'b0;
    @(negedge clk);
  endtask

  task automatic send_comp(input int c, input grant_e grant, input string what);
    int guard;
    trk_rsp_req = '{
        cluster: cl_t'(c),
        kind: RESP_COMP,
        error: 1'b0,
        err: ERR_NONE,
        txn_id: txid_t'(5),
        trk_idx: trk_t'(3),
        grant: grant,
        final_resp: 1'b1
    };
    while (!rsp_trk_req_ready[c]) begin
      @(negedge clk);
    end
    trk_rsp_req_valid = 1'b1;
    @(negedge clk);
    trk_rsp_req_valid = 1'b0;
    guard = 0;
    while (!(hn_cl_rsp_valid[c] && hn_cl_rsp_flit[c].op == RSP_COMP) && guard < 20) begin
      @(negedge clk);
      guard++;
    end
    if (guard == 20) begin
      fail($sformatf("%s: Comp never sent", what));
    end
    @(negedge clk);
  endtask

  // Checks the head of the log and pops it
  task automatic expect_entry(input synd_src_e src, input int c, input logic [11:0] ident,
                              input line_t line, input string what);
    if (!fen_reg_synd_valid) begin
      fail($sformatf("%s: no log entry", what));
      return;
    end
    if (fen_reg_synd.src != src || fen_reg_synd.err != ERR_NONE
        || fen_reg_synd.cluster != 4'(c) || fen_reg_synd.ident != ident
        || fen_reg_synd.line != 32'(line)) begin
      fail($sformatf(
           "%s: entry src %0d err %0d cluster %0d ident %h line %h, expected %0d 0 %0d %h %h",
           what,
           fen_reg_synd.src,
           fen_reg_synd.err,
           fen_reg_synd.cluster,
           fen_reg_synd.ident,
           fen_reg_synd.line,
           src,
           c,
           ident,
           line
           ));
    end
    reg_fen_synd_pop = 1'b1;
    @(negedge clk);
    reg_fen_synd_pop = 1'b0;
    @(negedge clk);
  endtask

  // Checks a timeout entry and the fence entry after it, both with one
  // identifier and line, and that no entry follows them
  task automatic expect_fence_pair(input int c, input logic [11:0] ident, input line_t line,
                                   input string what);
    expect_entry(SYN_TIMEOUT, c, ident, line, {what, ": timeout entry"});
    expect_entry(SYN_FENCE, c, ident, line, {what, ": fence entry"});
    if (fen_reg_synd_valid) begin
      fail({what, ": a third log entry"});
    end
  endtask

  task automatic join_cluster(input int c);
    cl_hn_coh_req[c] = 1'b0;
    cycles(2);
    cl_hn_coh_req[c] = 1'b1;
    cycles(REQ_CREDITS + 3);
    expect_state(c, COH_JOINED, "join for a log case");
  endtask

  // Unfences a fenced cluster through its reset and joins it again
  task automatic unfence_after_reset(input int c);
    wait_walk_done();
    cl_hn_coh_req[c] = 1'b0;
    cycles(2);
    unfence(c);
    expect_state(c, COH_IDLE, "unfence for a log case");
    cl_hn_coh_req[c] = 1'b1;
    cycles(REQ_CREDITS + 3);
    expect_state(c, COH_JOINED, "rejoin for a log case");
  endtask

  // A tracker response handed to the response unit, not waited for
  task automatic push_resp(input int c, input resp_kind_e kind, input grant_e grant,
                           input trk_t idx);
    trk_rsp_req = '{
        cluster: cl_t'(c),
        kind: kind,
        error: 1'b0,
        err: ERR_NONE,
        txn_id: txid_t'(idx),
        trk_idx: idx,
        grant: grant,
        final_resp: 1'b1
    };
    while (!rsp_trk_req_ready[c]) begin
      @(negedge clk);
    end
    trk_rsp_req_valid = 1'b1;
    @(negedge clk);
    trk_rsp_req_valid = 1'b0;
  endtask

  // Returns in the cycle of the n-th tick from now
  task automatic wait_ticks(input int n);
    int seen;
    seen = 0;
    while (seen < n) begin
      @(negedge clk);
      if (fen_all_tick) begin
        seen++;
      end
    end
  endtask

  // An error response of a refused request, handed to the response unit
  task automatic send_error(input int c, input txid_t txn, input line_t line);
    ing_rsp_err = '{cluster: cl_t'(c), txn_id: txn, err: ERR_OPCODE, line: line};
    while (!rsp_ing_err_ready[c]) begin
      @(negedge clk);
    end
    ing_rsp_err_valid = 1'b1;
    @(negedge clk);
    ing_rsp_err_valid = 1'b0;
  endtask

  task automatic push_synd(input int n);
    for (int i = 0; i < n; i++) begin
      ing_fen_synd_valid = 1'b1;
      ing_fen_synd = '{
          src: SYN_INGRESS,
          err: ERR_PARITY,
          cluster: 4'd1,
          ident: 12'(i),
          rsvd: '0,
          line: 32'(i)
      };
      do @(posedge clk); while (!fen_ing_synd_ready);
      @(negedge clk);
    end
    ing_fen_synd_valid = 1'b0;
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================

  initial begin
    void'($urandom(SEED));
    errors                 = 0;
    fence_events           = 0;
    ticks                  = 0;
    walk_ops               = 0;
    walk_poison            = 1'b0;
    walk_mask              = '0;
    walk_order_ok          = 1'b1;
    cl_hn_coh_req          = '1;
    sf_all_init_done       = 1'b0;
    reg_all_timeout        = 16'(TIMEOUT_RESET);
    snp_fen_timeout        = '0;
    snp_fen_credit_timeout = '0;
    trk_fen_timeout        = '0;
    rsp_fen_timeout        = '0;
    for (int c = 0; c < N_CLUSTERS; c++) begin
      snp_fen_line[c]         = line_t'(32'h0001_0000 + c);
      trk_fen_timeout_line[c] = line_t'(32'h0002_0000 + c);
      rsp_fen_line[c]         = line_t'(32'h0003_0000 + c);
    end
    rsp_fen_unique_dirty    = '0;
    trk_fen_busy            = '0;
    trk_fen_own_busy        = '0;
    ing_fen_req_pending     = '0;
    ing_fen_err_pending     = '0;
    rsp_fen_err_pending     = '0;
    trk_rsp_req_valid       = 1'b0;
    trk_rsp_req             = '0;
    ing_rsp_err_valid       = 1'b0;
    ing_rsp_err             = '0;
    cl_hn_rsp_credit        = '0;
    comps_sent              = 0;
    trk_fen_walk_ready      = 1'b1;
    reg_fen_unfence_valid   = 1'b0;
    reg_fen_unfence_cluster = '0;
    ing_fen_synd_valid      = 1'b0;
    ing_fen_synd            = '0;
    trk_fen_synd_valid      = 1'b0;
    trk_fen_synd            = '0;
    snp_fen_synd_valid      = 1'b0;
    snp_fen_synd            = '0;
    mem_fen_synd_valid      = 1'b0;
    mem_fen_synd            = '0;
    reg_fen_synd_pop        = 1'b0;
    for (int c = 0; c < N_CLUSTERS; c++) begin
      joins[c] = 0;
    end
    wait (rst_n);
    @(negedge clk);

    // Reset fence: coh_req held high through reset gets no ack
    sf_all_init_done = 1'b1;
    cycles(10);
    for (int c = 0; c < N_CLUSTERS; c++) begin
      expect_state(c, COH_RESET_FENCED, "reset");
      if (!fen_all_fenced[c] || fen_all_active[c]) begin
        fail("reset: cluster not fenced");
      end
    end

    // Cluster 0 drops coh_req and joins, cluster 1 waits for init done
    cl_hn_coh_req[0] = 1'b0;
    cl_hn_coh_req[1] = 1'b0;
    sf_all_init_done = 1'b0;
    cycles(2);
    expect_state(0, COH_IDLE, "coh_req low");
    cl_hn_coh_req[0] = 1'b1;
    cl_hn_coh_req[1] = 1'b1;
    cycles(5);
    expect_state(1, COH_IDLE, "before init done");
    sf_all_init_done = 1'b1;
    cycles(3);
    expect_state(0, COH_JOINED, "join");
    expect_state(1, COH_JOINED, "join after init done");
    if (joins[0] != 1 || joins[1] != 1) begin
      fail($sformatf("join: %0d and %0d join pulses", joins[0], joins[1]));
    end

    // Leave: the walk waits for the cluster's own requests and clears
    // without poison, then coh_ack drops once idle
    walk_ops            = 0;
    trk_fen_busy[0]     = 1'b1;
    trk_fen_own_busy[0] = 1'b1;
    cl_hn_coh_req[0]    = 1'b0;
    cycles(2);
    expect_state(0, COH_LEAVING, "leave");
    cycles(10);
    if (fen_reg_walk_busy || walk_ops != 0) begin
      fail("leave walk started while a request of the cluster was live");
    end
    trk_fen_own_busy[0]    = 1'b0;
    ing_fen_req_pending[0] = 1'b1;
    cycles(10);
    if (fen_reg_walk_busy || walk_ops != 0) begin
      fail("leave walk started while a request of the cluster was queued");
    end
    ing_fen_req_pending[0] = 1'b0;
    cycles(2);
    wait_walk_done();
    if (walk_ops != SF_SETS || walk_poison || walk_mask != cl_vec_t'(1) || !walk_order_ok) begin
      fail($sformatf("leave walk: %0d ops, poison %0b, mask %0h", walk_ops, walk_poison, walk_mask
           ));
    end
    cycles(5);
    expect_state(0, COH_LEAVING, "leave with a live transaction");
    trk_fen_busy[0] = 1'b0;
    cycles(2);
    expect_state(0, COH_IDLE, "leave done");

    // Fence from a timeout
    walk_ops = 0;
    cl_hn_coh_req[0] = 1'b1;
    cycles(REQ_CREDITS + 3);
    expect_state(0, COH_JOINED, "rejoin");
    rsp_fen_timeout[1] = 1'b1;
    @(negedge clk);
    rsp_fen_timeout[1] = 1'b0;
    @(negedge clk);
    expect_state(1, COH_FENCED, "fence");
    if (fence_events != 1) begin
      fail("fence: no fence event");
    end
    cycles(4);
    expect_entry(SYN_TIMEOUT, 1, 12'h004, line_t'(32'h0003_0001), "fence: timeout entry");
    expect_entry(SYN_FENCE, 1, 12'h004, line_t'(32'h0003_0001), "fence: fence entry");

    // Unfence before the cluster was reset is refused
    wait_walk_done();
    if (walk_ops != SF_SETS || !walk_poison || walk_mask != cl_vec_t'(2)) begin
      fail($sformatf("fence walk: %0d ops, poison %0b, mask %0h", walk_ops, walk_poison, walk_mask
           ));
    end
    unfence(1);
    expect_state(1, COH_FENCED, "unfence before reset");
    cl_hn_coh_req[1] = 1'b0;
    trk_fen_busy[1]  = 1'b1;
    cycles(2);
    unfence(1);
    expect_state(1, COH_FENCED, "unfence with a live transaction");
    trk_fen_busy[1] = 1'b0;
    unfence(1);
    expect_state(1, COH_IDLE, "unfence");
    cl_hn_coh_req[1] = 1'b1;
    cycles(REQ_CREDITS + 3);
    expect_state(1, COH_JOINED, "join after unfence");

    // Tick period at one eighth of the timeout
    reg_all_timeout = 16'(TICK_TIMEOUT);
    cycles(20);
    ticks = 0;
    cycles(10 * TICK_TIMEOUT / 8);
    if (ticks != 10) begin
      fail($sformatf("tick: %0d ticks in ten periods", ticks));
    end

    // Syndrome log overflow and drain
    push_synd(SYND_FIFO_DEPTH + 3);
    cycles(4);
    if (!fen_reg_synd_overflow) begin
      fail("log: no overflow");
    end
    for (int i = 0; i < SYND_FIFO_DEPTH; i++) begin
      if (!fen_reg_synd_valid || fen_reg_synd.ident != 12'(i)) begin
        fail($sformatf("log: entry %0d wrong", i));
      end
      reg_fen_synd_pop = 1'b1;
      @(negedge clk);
      reg_fen_synd_pop = 1'b0;
      @(negedge clk);
    end
    if (fen_reg_synd_valid || fen_reg_synd_overflow) begin
      fail("log: not empty after the drain");
    end

    // A leave ends only once every error response owed to the cluster has
    // been sent, in the ingress or the response unit, and once no request
    // of the cluster is left in the ingress
    walk_ops               = 0;
    ing_fen_err_pending[0] = 1'b1;
    rsp_fen_err_pending[0] = 1'b1;
    cl_hn_coh_req[0]       = 1'b0;
    cycles(2);
    expect_state(0, COH_LEAVING, "leave with error responses owed");
    wait_walk_done();
    if (walk_ops != SF_SETS || walk_poison) begin
      fail($sformatf(
           "leave walk with error responses owed: %0d ops, poison %0b", walk_ops, walk_poison));
    end
    cycles(5);
    expect_state(0, COH_LEAVING, "leave with error responses in both queues");
    ing_fen_err_pending[0] = 1'b0;
    cycles(5);
    expect_state(0, COH_LEAVING, "leave with an error response in the response unit");
    rsp_fen_err_pending[0] = 1'b0;
    ing_fen_req_pending[0] = 1'b1;
    cycles(5);
    expect_state(0, COH_LEAVING, "leave with a request in the ingress");
    ing_fen_req_pending[0] = 1'b0;
    cycles(2);
    expect_state(0, COH_IDLE, "leave done once nothing is owed");

    // A fence does not wait for the error responses, which are dropped
    cl_hn_coh_req[0] = 1'b1;
    cycles(REQ_CREDITS + 3);
    expect_state(0, COH_JOINED, "rejoin before a fence");
    rsp_fen_err_pending[0] = 1'b1;
    rsp_fen_timeout[0]     = 1'b1;
    @(negedge clk);
    rsp_fen_timeout[0] = 1'b0;
    @(negedge clk);
    expect_state(0, COH_FENCED, "fence with an error response owed");
    rsp_fen_err_pending[0] = 1'b0;
    cycles(4);
    for (int i = 0; i < 2; i++) begin
      if (!fen_reg_synd_valid || fen_reg_synd.cluster != 4'd0 || fen_reg_synd.ident != 12'b100
          || fen_reg_synd.line != 32'h0003_0000
          || fen_reg_synd.src != ((i == 0) ? SYN_TIMEOUT : SYN_FENCE)) begin
        fail($sformatf("fence with an error response owed: log entry %0d wrong", i));
      end
      reg_fen_synd_pop = 1'b1;
      @(negedge clk);
      reg_fen_synd_pop = 1'b0;
      @(negedge clk);
    end

    // A UD grant fences its cluster once coh_req has fallen, in the cycle
    // of the fall as well, and with a fence entry of its own
    rsp_fen_unique_dirty[1] = 1'b1;
    @(negedge clk);
    rsp_fen_unique_dirty[1] = 1'b0;
    cycles(4);
    expect_state(1, COH_JOINED, "UD grant while joined");
    if (fen_reg_synd_valid) begin
      fail("UD grant while joined: log entry");
    end
    cl_hn_coh_req[1]        = 1'b0;
    rsp_fen_unique_dirty[1] = 1'b1;
    @(negedge clk);
    rsp_fen_unique_dirty[1] = 1'b0;
    expect_state(1, COH_FENCED, "UD grant in the cycle coh_req falls");
    cycles(4);
    expect_entry(SYN_FENCE, 1, 12'h008, line_t'(32'h0003_0001),
                 "UD grant in the cycle coh_req falls");
    if (fen_reg_synd_valid) begin
      fail("UD grant in the cycle coh_req falls: a second log entry");
    end

    // Later in the leave too, while the walk waits for the cluster's read
    wait_walk_done();
    cl_hn_coh_req[0] = 1'b0;
    cycles(2);
    unfence(0);
    cl_hn_coh_req[0] = 1'b1;
    cycles(REQ_CREDITS + 3);
    expect_state(0, COH_JOINED, "rejoin after the fences");
    trk_fen_busy[0]     = 1'b1;
    trk_fen_own_busy[0] = 1'b1;
    cl_hn_coh_req[0]    = 1'b0;
    cycles(5);
    expect_state(0, COH_LEAVING, "leave with a read outstanding");
    rsp_fen_unique_dirty[0] = 1'b1;
    @(negedge clk);
    rsp_fen_unique_dirty[0] = 1'b0;
    expect_state(0, COH_FENCED, "UD grant during the leave");
    trk_fen_busy[0]     = 1'b0;
    trk_fen_own_busy[0] = 1'b0;
    cycles(4);
    expect_entry(SYN_FENCE, 0, 12'h008, line_t'(32'h0003_0000), "UD grant during the leave");

    // A leave with nothing else to wait for keeps coh_ack until its walk
    // has passed every set
    wait_walk_done();
    unfence(0);
    expect_state(0, COH_IDLE, "unfence before a quiet leave");
    cl_hn_coh_req[0] = 1'b1;
    cycles(REQ_CREDITS + 3);
    expect_state(0, COH_JOINED, "rejoin before a quiet leave");
    walk_ops         = 0;
    cl_hn_coh_req[0] = 1'b0;
    cycles(2);
    wait_cycles = 0;
    while (fen_reg_coh_state[0] == COH_LEAVING && wait_cycles < 4 * SF_SETS) begin
      @(negedge clk);
      wait_cycles++;
    end
    if (walk_ops != SF_SETS || fen_reg_walk_busy) begin
      fail($sformatf("quiet leave: coh_ack fell after %0d of %0d walk ops", walk_ops, SF_SETS));
    end
    expect_state(0, COH_IDLE, "quiet leave done");

    // Through the response unit: a Comp UC to a cluster whose coh_req has
    // fallen loses nothing and does not fence it, and a Comp UD does
    cl_hn_coh_req[0] = 1'b1;
    cycles(REQ_CREDITS + 3);
    expect_state(0, COH_JOINED, "rejoin before the response unit's grants");
    cl_hn_rsp_credit[0] = 1'b1;
    cycles(3);
    cl_hn_rsp_credit[0] = 1'b0;
    comps_sent          = 0;
    send_comp(0, GRANT_UC, "Comp UC while joined");
    expect_state(0, COH_JOINED, "Comp UC while joined");
    trk_fen_busy[0]     = 1'b1;
    trk_fen_own_busy[0] = 1'b1;
    cl_hn_coh_req[0]    = 1'b0;
    cycles(2);
    expect_state(0, COH_LEAVING, "leave with a read outstanding at the response unit");
    send_comp(0, GRANT_UC, "Comp UC during the leave");
    cycles(3);
    expect_state(0, COH_LEAVING, "Comp UC during the leave");
    send_comp(0, GRANT_UD, "Comp UD during the leave");
    expect_state(0, COH_FENCED, "Comp UD during the leave");
    if (comps_sent != 3) begin
      fail($sformatf("response unit: %0d of 3 Comp flits sent", comps_sent));
    end
    trk_fen_busy[0]     = 1'b0;
    trk_fen_own_busy[0] = 1'b0;

    // Log fields of each cause
    cycles(4);
    expect_entry(SYN_FENCE, 0, 12'h008, line_t'(32'h0005_0003), "Comp UD during the leave");
    if (fen_reg_synd_valid) begin
      fail("Comp UD during the leave: a second log entry");
    end

    // A snoop answer timeout makes the fence entry alone
    join_cluster(2);
    snp_fen_timeout[2] = 1'b1;
    @(negedge clk);
    snp_fen_timeout[2] = 1'b0;
    snp_fen_line[2]    = '0;
    cycles(4);
    expect_entry(SYN_FENCE, 2, 12'h001, line_t'(32'h0001_0002), "snoop answer timeout");
    if (fen_reg_synd_valid) begin
      fail("snoop answer timeout: a second log entry");
    end

    // A snoop that waits for a SNP credit is a downstream-credit wait
    join_cluster(3);
    snp_fen_credit_timeout[3] = 1'b1;
    @(negedge clk);
    snp_fen_credit_timeout[3] = 1'b0;
    expect_state(3, COH_FENCED, "snoop credit timeout");
    cycles(4);
    expect_entry(SYN_TIMEOUT, 3, 12'h004, line_t'(32'h0001_0003), "snoop credit: timeout entry");
    expect_entry(SYN_FENCE, 3, 12'h004, line_t'(32'h0001_0003), "snoop credit: fence entry");

    // CompAck or write data, together with a snoop answer in one cycle
    join_cluster(4);
    trk_fen_timeout[4] = 1'b1;
    snp_fen_timeout[4] = 1'b1;
    @(negedge clk);
    trk_fen_timeout[4] = 1'b0;
    snp_fen_timeout[4] = 1'b0;
    cycles(4);
    expect_entry(SYN_TIMEOUT, 4, 12'h003, line_t'(32'h0001_0004), "two waits: timeout entry");
    expect_entry(SYN_FENCE, 4, 12'h003, line_t'(32'h0001_0004), "two waits: fence entry");

    // Two clusters fenced in one cycle each keep their own line
    join_cluster(5);
    unfence_after_reset(2);
    trk_fen_timeout[5] = 1'b1;
    trk_fen_timeout[2] = 1'b1;
    @(negedge clk);
    trk_fen_timeout = '0;
    trk_fen_timeout_line[2] = '0;
    trk_fen_timeout_line[5] = '0;
    cycles(4);
    expect_entry(SYN_TIMEOUT, 2, 12'h002, line_t'(32'h0002_0002), "two clusters: cluster 2");
    expect_entry(SYN_TIMEOUT, 5, 12'h002, line_t'(32'h0002_0005), "two clusters: cluster 5");
    expect_entry(SYN_FENCE, 2, 12'h002, line_t'(32'h0002_0002), "two clusters: fence 2");
    expect_entry(SYN_FENCE, 5, 12'h002, line_t'(32'h0002_0005), "two clusters: fence 5");

    // An error response of a refused request that waits for a RSP credit
    // names its own line, as it has no tracker entry. The first of two
    // leaves with the only credit, and the second times out.
    unfence_after_reset(0);
    cl_hn_rsp_credit[0] = 1'b1;
    @(negedge clk);
    cl_hn_rsp_credit[0] = 1'b0;
    errors_sent = 0;
    send_error(0, txid_t'(7), line_t'(32'h0004_0A00));
    send_error(0, txid_t'(8), line_t'(32'h0004_0B00));
    wait_cycles = 0;
    while (fen_reg_coh_state[0] != COH_FENCED && wait_cycles < 4 * TICK_TIMEOUT) begin
      @(negedge clk);
      wait_cycles++;
    end
    expect_state(0, COH_FENCED, "error response credit timeout");
    if (errors_sent != 1) begin
      fail($sformatf("error response credit timeout: %0d of 1 error flits sent", errors_sent));
    end
    cycles(4);
    expect_fence_pair(0, 12'h004, line_t'(32'h0004_0B00), "error response credit timeout");

    // The response unit raises a credit timeout in the cycle after its tick,
    // with the line of the response's tracker entry. A wait that starts just
    // after a tick times out at the tick that ends its eighth period.
    unfence_after_reset(5);
    wait_ticks(1);
    push_resp(5, RESP_COMP, GRANT_UC, trk_t'(9));
    wait_ticks(AGE_TICKS);
    expect_state(5, COH_JOINED, "RSP credit timeout: tick cycle");
    @(negedge clk);
    expect_state(5, COH_JOINED, "RSP credit timeout: cycle after the tick");
    @(negedge clk);
    expect_state(5, COH_FENCED, "RSP credit timeout: fence");
    cycles(4);
    expect_entry(SYN_TIMEOUT, 5, 12'h004, line_t'(32'h0005_0009),
                 "RSP credit timeout: timeout entry");
    expect_entry(SYN_FENCE, 5, 12'h004, line_t'(32'h0005_0009), "RSP credit timeout: fence entry");

    // A tracker CompAck or write-data wait that times out at the same tick
    // as a RSP credit wait joins its fence
    unfence_after_reset(1);
    wait_ticks(1);
    push_resp(1, RESP_COMP, GRANT_UC, trk_t'(9));
    wait_ticks(AGE_TICKS);
    @(negedge clk);
    trk_fen_timeout[1] = 1'b1;
    @(negedge clk);
    trk_fen_timeout[1] = 1'b0;
    expect_state(1, COH_FENCED, "credit and CompAck in one tick");
    cycles(4);
    expect_fence_pair(1, 12'h006, line_t'(32'h0002_0001), "credit and CompAck in one tick");

    // So does a snoop answer timeout, with the snoop's line
    unfence_after_reset(3);
    wait_ticks(1);
    push_resp(3, RESP_COMP, GRANT_UC, trk_t'(9));
    wait_ticks(AGE_TICKS);
    @(negedge clk);
    snp_fen_timeout[3] = 1'b1;
    @(negedge clk);
    snp_fen_timeout[3] = 1'b0;
    expect_state(3, COH_FENCED, "credit and snoop in one tick");
    cycles(4);
    expect_fence_pair(3, 12'h005, line_t'(32'h0001_0003), "credit and snoop in one tick");

    // The line is that of the response that waited at the tick, not of a
    // tracker response that reaches the queue head in the tick cycle
    unfence_after_reset(4);
    wait_ticks(1);
    send_error(4, txid_t'(9), line_t'(32'h0004_0C00));
    wait_ticks(AGE_TICKS);
    trk_rsp_req = '{
        cluster: cl_t'(4),
        kind: RESP_COMP,
        error: 1'b0,
        err: ERR_NONE,
        txn_id: txid_t'(12),
        trk_idx: trk_t'(12),
        grant: GRANT_UC,
        final_resp: 1'b1
    };
    trk_rsp_req_valid = 1'b1;
    @(negedge clk);
    trk_rsp_req_valid = 1'b0;
    @(negedge clk);
    expect_state(4, COH_FENCED, "error line kept from the tick");
    cycles(4);
    expect_entry(SYN_TIMEOUT, 4, 12'h004, line_t'(32'h0004_0C00),
                 "error line kept from the tick: timeout entry");
    expect_entry(SYN_FENCE, 4, 12'h004, line_t'(32'h0004_0C00),
                 "error line kept from the tick: fence entry");

    // A timeout names its own line ahead of a UD grant in the same cycle.
    // The CompData's beat is read and held for a DAT credit that never
    // comes, and the Comp UD is timed to leave in the cycle after the tick.
    unfence_after_reset(2);
    cl_hn_rsp_credit[2] = 1'b1;
    @(negedge clk);
    cl_hn_rsp_credit[2] = 1'b0;
    wait_ticks(1);
    push_resp(2, RESP_DATA, GRANT_UC, trk_t'(10));
    wait_ticks(AGE_TICKS - 1);
    cycles(TICK_TIMEOUT / AGE_TICKS - 1);
    push_resp(2, RESP_COMP, GRANT_UD, trk_t'(11));
    if (!fen_all_tick) begin
      fail("timeout beside a UD grant: the Comp UD was not pushed before the tick");
    end
    @(negedge clk);
    if (!(hn_cl_rsp_valid[2] && hn_cl_rsp_flit[2].grant == GRANT_UD)) begin
      fail("timeout beside a UD grant: no Comp UD in the cycle after the tick");
    end
    @(negedge clk);
    expect_state(2, COH_FENCED, "timeout beside a UD grant");
    cycles(4);
    expect_fence_pair(2, 12'h004, line_t'(32'h0005_000A), "timeout beside a UD grant");

    // A UD grant fences in its own cycle, which can be a tick cycle. A
    // CompAck wait of that tick arrives in the cycle after and joins the
    // fence, so the fence entry carries both bits and the wait's line.
    unfence_after_reset(1);
    trk_fen_busy[1]     = 1'b1;
    trk_fen_own_busy[1] = 1'b1;
    cl_hn_coh_req[1]    = 1'b0;
    cycles(2);
    expect_state(1, COH_LEAVING, "UD grant and CompAck wait of one tick: leave");
    rsp_fen_unique_dirty[1] = 1'b1;
    @(negedge clk);
    rsp_fen_unique_dirty[1] = 1'b0;
    trk_fen_timeout[1]      = 1'b1;
    @(negedge clk);
    trk_fen_timeout[1]  = 1'b0;
    trk_fen_busy[1]     = 1'b0;
    trk_fen_own_busy[1] = 1'b0;
    expect_state(1, COH_FENCED, "UD grant and CompAck wait of one tick");
    cycles(4);
    expect_entry(SYN_TIMEOUT, 1, 12'h002, line_t'(32'h0002_0001),
                 "UD grant and CompAck wait of one tick: timeout entry");
    expect_entry(SYN_FENCE, 1, 12'h00A, line_t'(32'h0002_0001),
                 "UD grant and CompAck wait of one tick: fence entry");
    if (fen_reg_synd_valid) begin
      fail("UD grant and CompAck wait of one tick: a third log entry");
    end

    if (errors != 0) begin
      $fatal(1, "FAIL tb_cghn_fence: %0d errors", errors);
    end
    $display("PASS tb_cghn_fence");
    $finish;
  end

  initial begin
    #2_000_000;
    $fatal(1, "FAIL tb_cghn_fence: timeout");
  end

endmodule
