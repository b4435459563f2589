// ============================================================================
// cghn_regs.sv : APB registers, counters and interrupt
// ============================================================================

module cghn_regs
  import cghn_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            apb_hn_psel,
    input  logic                            apb_hn_penable,
    input  logic                            apb_hn_pwrite,
    input  logic         [  APB_ADDR_W-1:0] apb_hn_paddr,
    input  logic         [  APB_DATA_W-1:0] apb_hn_pwdata,
    output logic         [  APB_DATA_W-1:0] hn_apb_prdata,
    output logic                            hn_apb_pready,
    output logic                            hn_apb_pslverr,
    output logic                            hn_soc_irq,
    input  inst_t                           soc_hn_instance,
    output logic                            reg_scr_enable,
    output logic         [            15:0] reg_scr_interval,
    output logic         [   TIMEOUT_W-1:0] reg_all_timeout,
    output logic                            reg_fen_unfence_valid,
    output cl_t                             reg_fen_unfence_cluster,
    output logic                            reg_fen_synd_pop,
    input  logic                            sf_all_init_done,
    input  coh_state_e                      fen_reg_coh_state        [N_CLUSTERS],
    input  logic                            fen_reg_walk_busy,
    input  logic                            fen_reg_synd_valid,
    input  synd_t                           fen_reg_synd,
    input  logic                            fen_reg_synd_overflow,
    input  logic                            fen_reg_synd_event,
    input  synd_src_e                       fen_reg_synd_src,
    input  logic                            fen_reg_synd_drop,
    input  logic         [3*N_CLUSTERS-1:0] ing_reg_synd_drop,
    input  logic         [2*N_CLUSTERS-1:0] snp_reg_synd_drop,
    input  logic                            fen_reg_fence_event,
    input  logic         [  CL_COUNT_W-1:0] fen_reg_fence_count,
    input  logic                            sf_reg_backinv_event,
    input  logic                            scr_reg_probe_event,
    input  logic                            scr_reg_deferred_event,
    input  logic         [             7:0] scr_reg_clear_count,
    input  logic                            mem_reg_bresp_error_event,
    output lost_select_t                    reg_sf_lost_select,
    output logic                            reg_sf_lost_copy,
    output logic                            reg_sf_lost_clear_valid,
    output line_t                           reg_sf_lost_clear_line,
    input  lost_status_t                    sf_reg_lost_status,
    input  lost_entry_t                     sf_reg_lost_entry
);

  // ==========================================================================
  // Address map
  // ==========================================================================

  localparam logic [APB_ADDR_W-1:0] ADDR_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] ADDR_PARAM = 12'h004;
  localparam logic [APB_ADDR_W-1:0] ADDR_CTRL = 12'h008;
  localparam logic [APB_ADDR_W-1:0] ADDR_SCRUB_INTERVAL = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] ADDR_TIMEOUT = 12'h010;
  localparam logic [APB_ADDR_W-1:0] ADDR_STATUS = 12'h014;
  localparam logic [APB_ADDR_W-1:0] ADDR_COH_STATE0 = 12'h018;
  localparam logic [APB_ADDR_W-1:0] ADDR_COH_STATE1 = 12'h01C;
  localparam logic [APB_ADDR_W-1:0] ADDR_UNFENCE = 12'h020;
  localparam logic [APB_ADDR_W-1:0] ADDR_IRQ_STATUS = 12'h024;
  localparam logic [APB_ADDR_W-1:0] ADDR_IRQ_ENABLE = 12'h028;
  localparam logic [APB_ADDR_W-1:0] ADDR_SYND0 = 12'h030;
  localparam logic [APB_ADDR_W-1:0] ADDR_SYND1 = 12'h034;
  localparam logic [APB_ADDR_W-1:0] ADDR_SYND_POP = 12'h038;
  localparam logic [APB_ADDR_W-1:0] ADDR_CNT_ERRORS = 12'h040;
  localparam logic [APB_ADDR_W-1:0] ADDR_CNT_FENCES = 12'h044;
  localparam logic [APB_ADDR_W-1:0] ADDR_CNT_BACKINV = 12'h048;
  localparam logic [APB_ADDR_W-1:0] ADDR_CNT_PROBES = 12'h04C;
  localparam logic [APB_ADDR_W-1:0] ADDR_CNT_CLEARS = 12'h050;
  localparam logic [APB_ADDR_W-1:0] ADDR_CNT_DEFERRED = 12'h054;
  localparam logic [APB_ADDR_W-1:0] ADDR_CNT_SYND_DROPS = 12'h058;
  localparam logic [APB_ADDR_W-1:0] ADDR_LOST_STATUS = 12'h060;
  localparam logic [APB_ADDR_W-1:0] ADDR_LOST_SELECT = 12'h064;
  localparam logic [APB_ADDR_W-1:0] ADDR_LOST_INFO = 12'h068;
  localparam logic [APB_ADDR_W-1:0] ADDR_LOST_LINE = 12'h06C;
  localparam logic [APB_ADDR_W-1:0] ADDR_LOST_CLEAR = 12'h070;

  localparam logic [APB_DATA_W-1:0] ID_VALUE = 32'h4347_4E01;
  localparam logic [15:0] SCRUB_INTERVAL_RESET = 16'd16;
  localparam logic [TIMEOUT_W-1:0] TIMEOUT_RESET_VALUE = TIMEOUT_W'(TIMEOUT_RESET);

  // Coherency state fields are four bits wide, eight clusters a word
  localparam int STATE_FIELD_W = 4;

  localparam int unsigned IRQ_W = 3;
  localparam int unsigned IRQ_FENCE = 0;
  localparam int unsigned IRQ_SYND = 1;
  localparam int unsigned IRQ_MEM_WRITE = 2;
  localparam logic [APB_DATA_W-1:0] CLUSTERS = N_CLUSTERS;

  localparam int unsigned COUNTERS = 7;
  localparam int unsigned CNT_ERRORS = 0;
  localparam int unsigned CNT_FENCES = 1;
  localparam int unsigned CNT_BACKINV = 2;
  localparam int unsigned CNT_PROBES = 3;
  localparam int unsigned CNT_CLEARS = 4;
  localparam int unsigned CNT_DEFERRED = 5;
  localparam int unsigned CNT_SYND_DROPS = 6;

  // Syndrome entries can be dropped at every ingress and snoop slot and at
  // the log in one cycle
  localparam int DROP_SOURCES = 5 * N_CLUSTERS + 1;
  localparam int DROP_COUNT_W = $clog2(DROP_SOURCES + 1);
  localparam int DROP_LEAVES = 2 ** $clog2(DROP_SOURCES);

  typedef struct packed {
    logic                    errors;
    logic [CL_COUNT_W-1:0]   fences;
    logic                    backinv;
    logic                    probes;
    logic                    deferred;
    logic [7:0]              clears;
    logic [DROP_COUNT_W-1:0] drops;
  } counter_event_t;

  logic                              access;
  logic                              write;
  logic                              mapped;
  logic           [  APB_DATA_W-1:0] read_data;
  logic           [  APB_DATA_W-1:0] param_word;
  logic           [2*APB_DATA_W-1:0] state_words;
  logic           [       IRQ_W-1:0] irq_status_q;
  logic           [       IRQ_W-1:0] irq_enable_q;
  logic           [       IRQ_W-1:0] irq_set;
  logic           [    COUNTERS-1:0] counter_clear;
  counter_event_t                    counter_event;
  counter_event_t                    counter_event_q;
  logic           [  APB_DATA_W-1:0] counter_q        [     COUNTERS];
  lost_entry_t                       lost_shown_q;
  logic           [  APB_DATA_W-1:0] lost_status_word;
  logic           [  APB_DATA_W-1:0] lost_info_word;
  logic           [DROP_SOURCES-1:0] drop_vector;
  logic           [ DROP_LEAVES-1:0] drop_leaf;
  logic           [DROP_COUNT_W-1:0] drop_tree        [2*DROP_LEAVES];
  logic           [DROP_COUNT_W-1:0] drop_count;

  assign access = apb_hn_psel && apb_hn_penable;
  assign write  = access && apb_hn_pwrite;

  // ==========================================================================
  // Control
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_scr_enable   <= 1'b0;
      reg_scr_interval <= SCRUB_INTERVAL_RESET;
      reg_all_timeout  <= TIMEOUT_RESET_VALUE;
    end else if (write) begin
      if (apb_hn_paddr == ADDR_CTRL) begin
        reg_scr_enable <= apb_hn_pwdata[0];
      end
      if (apb_hn_paddr == ADDR_SCRUB_INTERVAL) begin
        reg_scr_interval <= apb_hn_pwdata[15:0];
      end
      if (apb_hn_paddr == ADDR_TIMEOUT) begin
        reg_all_timeout <= apb_hn_pwdata[TIMEOUT_W-1:0];
      end
    end
  end

  // Unfence and pop leave as pulses the cycle after the write
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_fen_unfence_valid   <= 1'b0;
      reg_fen_unfence_cluster <= '0;
      reg_fen_synd_pop        <= 1'b0;
    end else begin
      reg_fen_unfence_valid <= write && (apb_hn_paddr == ADDR_UNFENCE)
                            && (apb_hn_pwdata < CLUSTERS);
      reg_fen_synd_pop <= write && (apb_hn_paddr == ADDR_SYND_POP);
      if (write && (apb_hn_paddr == ADDR_UNFENCE)) begin
        reg_fen_unfence_cluster <= apb_hn_pwdata[CL_W-1:0];
      end
    end
  end

  // ==========================================================================
  // Interrupt
  // ==========================================================================

  assign irq_set[IRQ_FENCE]     = fen_reg_fence_event;
  assign irq_set[IRQ_SYND]      = fen_reg_synd_event;
  assign irq_set[IRQ_MEM_WRITE] = mem_reg_bresp_error_event;

  // A new event wins over a clear in the same cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q <= '0;
      irq_enable_q <= '0;
      hn_soc_irq   <= 1'b0;
    end else begin
      if (write && (apb_hn_paddr == ADDR_IRQ_STATUS)) begin
        irq_status_q <= (irq_status_q & ~apb_hn_pwdata[IRQ_W-1:0]) | irq_set;
      end else begin
        irq_status_q <= irq_status_q | irq_set;
      end
      if (write && (apb_hn_paddr == ADDR_IRQ_ENABLE)) begin
        irq_enable_q <= apb_hn_pwdata[IRQ_W-1:0];
      end
      hn_soc_irq <= (irq_status_q & irq_enable_q) != '0;
    end
  end

  // ==========================================================================
  // Counters
  // ==========================================================================

  assign counter_clear[CNT_ERRORS] = write && (apb_hn_paddr == ADDR_CNT_ERRORS);
  assign counter_clear[CNT_FENCES] = write && (apb_hn_paddr == ADDR_CNT_FENCES);
  assign counter_clear[CNT_BACKINV] = write && (apb_hn_paddr == ADDR_CNT_BACKINV);
  assign counter_clear[CNT_PROBES] = write && (apb_hn_paddr == ADDR_CNT_PROBES);
  assign counter_clear[CNT_CLEARS] = write && (apb_hn_paddr == ADDR_CNT_CLEARS);
  assign counter_clear[CNT_DEFERRED] = write && (apb_hn_paddr == ADDR_CNT_DEFERRED);
  assign counter_clear[CNT_SYND_DROPS] = write && (apb_hn_paddr == ADDR_CNT_SYND_DROPS);

  // Dropped syndrome entries of this cycle
  assign drop_vector = {fen_reg_synd_drop, snp_reg_synd_drop, ing_reg_synd_drop};
  assign drop_leaf = DROP_LEAVES'(drop_vector);

  // Balanced adder tree, leaves from DROP_LEAVES up, sum at node 1
  always_comb begin
    drop_tree[0] = '0;
    for (int l = 0; l < DROP_LEAVES; l++) begin
      drop_tree[DROP_LEAVES+l] = DROP_COUNT_W'(drop_leaf[l]);
    end
    for (int n = DROP_LEAVES - 1; n > 0; n--) begin
      drop_tree[n] = drop_tree[2*n] + drop_tree[2*n+1];
    end
  end

  assign drop_count = drop_tree[1];

  // Every event is registered before its counter, so that no counter adds at
  // the end of another unit's logic. Each count lags its event by a cycle.
  // Fence entries of the log have a counter of their own.
  assign counter_event = '{
          errors: fen_reg_synd_event && (fen_reg_synd_src != SYN_FENCE),
          fences: fen_reg_fence_count,
          backinv: sf_reg_backinv_event,
          probes: scr_reg_probe_event,
          deferred: scr_reg_deferred_event,
          clears: scr_reg_clear_count,
          drops: drop_count
      };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      counter_event_q <= '0;
    end else begin
      counter_event_q <= counter_event;
    end
  end

  cghn_reg_counter u_cnt_errors (
      .clk        (clk),
      .rst_n      (rst_n),
      .reg_clear  (counter_clear[CNT_ERRORS]),
      .reg_add    (counter_event_q.errors),
      .reg_count_q(counter_q[CNT_ERRORS])
  );

  cghn_reg_counter #(
      .INCREMENT(CL_COUNT_W)
  ) u_cnt_fences (
      .clk        (clk),
      .rst_n      (rst_n),
      .reg_clear  (counter_clear[CNT_FENCES]),
      .reg_add    (counter_event_q.fences),
      .reg_count_q(counter_q[CNT_FENCES])
  );

  cghn_reg_counter u_cnt_backinv (
      .clk        (clk),
      .rst_n      (rst_n),
      .reg_clear  (counter_clear[CNT_BACKINV]),
      .reg_add    (counter_event_q.backinv),
      .reg_count_q(counter_q[CNT_BACKINV])
  );

  cghn_reg_counter u_cnt_probes (
      .clk        (clk),
      .rst_n      (rst_n),
      .reg_clear  (counter_clear[CNT_PROBES]),
      .reg_add    (counter_event_q.probes),
      .reg_count_q(counter_q[CNT_PROBES])
  );

  cghn_reg_counter #(
      .INCREMENT(8)
  ) u_cnt_clears (
      .clk        (clk),
      .rst_n      (rst_n),
      .reg_clear  (counter_clear[CNT_CLEARS]),
      .reg_add    (counter_event_q.clears),
      .reg_count_q(counter_q[CNT_CLEARS])
  );

  cghn_reg_counter u_cnt_deferred (
      .clk        (clk),
      .rst_n      (rst_n),
      .reg_clear  (counter_clear[CNT_DEFERRED]),
      .reg_add    (counter_event_q.deferred),
      .reg_count_q(counter_q[CNT_DEFERRED])
  );

  cghn_reg_counter #(
      .INCREMENT(DROP_COUNT_W)
  ) u_cnt_synd_drops (
      .clk        (clk),
      .rst_n      (rst_n),
      .reg_clear  (counter_clear[CNT_SYND_DROPS]),
      .reg_add    (counter_event_q.drops),
      .reg_count_q(counter_q[CNT_SYND_DROPS])
  );

  // ==========================================================================
  // Lost-line table
  // ==========================================================================

  // The selected entry is copied in the cycle after the select write, before
  // the next access can read it, so the two reads describe one entry.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_sf_lost_select      <= '0;
      reg_sf_lost_copy        <= 1'b0;
      reg_sf_lost_clear_valid <= 1'b0;
    end else begin
      if (write && (apb_hn_paddr == ADDR_LOST_SELECT)) begin
        reg_sf_lost_select <= apb_hn_pwdata[LOST_SELECT_W-1:0];
      end
      reg_sf_lost_copy        <= write && (apb_hn_paddr == ADDR_LOST_SELECT);
      reg_sf_lost_clear_valid <= write && (apb_hn_paddr == ADDR_LOST_CLEAR);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lost_shown_q <= '0;
    end else if (reg_sf_lost_copy) begin
      lost_shown_q <= sf_reg_lost_entry;
    end
  end

  always_ff @(posedge clk) begin
    if (write && (apb_hn_paddr == ADDR_LOST_CLEAR)) begin
      reg_sf_lost_clear_line <= apb_hn_pwdata[LINE_W-1:0];
    end
  end

  assign lost_status_word = {
    10'd0,
    6'(LOST_ENTRIES),
    6'd0,
    sf_reg_lost_status.filter,
    sf_reg_lost_status.full,
    2'd0,
    6'(sf_reg_lost_status.count)
  };

  assign lost_info_word = {24'd0, 4'(lost_shown_q.lost.owner), 3'd0, lost_shown_q.valid};

  // ==========================================================================
  // Read data
  // ==========================================================================

  assign param_word = {
    6'd0,
    soc_hn_instance,
    4'($clog2(TRK_DEPTH)),
    4'($clog2(SF_SETS)),
    3'd0,
    5'(SF_WAYS),
    3'd0,
    5'(N_CLUSTERS)
  };

  always_comb begin
    state_words = '0;
    for (int c = 0; c < N_CLUSTERS; c++) begin
      state_words[c*STATE_FIELD_W+:STATE_FIELD_W] = STATE_FIELD_W'(fen_reg_coh_state[c]);
    end
  end

  always_comb begin
    mapped    = 1'b1;
    read_data = '0;
    case (apb_hn_paddr)
      ADDR_ID:             read_data = ID_VALUE;
      ADDR_PARAM:          read_data = param_word;
      ADDR_CTRL:           read_data = APB_DATA_W'(reg_scr_enable);
      ADDR_SCRUB_INTERVAL: read_data = APB_DATA_W'(reg_scr_interval);
      ADDR_TIMEOUT:        read_data = APB_DATA_W'(reg_all_timeout);
      ADDR_STATUS: begin
        read_data = APB_DATA_W'({
          fen_reg_synd_overflow, fen_reg_synd_valid, fen_reg_walk_busy, sf_all_init_done
        });
      end
      ADDR_COH_STATE0:     read_data = state_words[0+:APB_DATA_W];
      ADDR_COH_STATE1:     read_data = state_words[APB_DATA_W+:APB_DATA_W];
      ADDR_UNFENCE:        read_data = '0;
      ADDR_IRQ_STATUS:     read_data = APB_DATA_W'(irq_status_q);
      ADDR_IRQ_ENABLE:     read_data = APB_DATA_W'(irq_enable_q);
      ADDR_SYND0: begin
        read_data = fen_reg_synd_valid ? fen_reg_synd[2*APB_DATA_W-1:APB_DATA_W] : '0;
      end
      ADDR_SYND1: begin
        read_data = fen_reg_synd_valid ? fen_reg_synd[APB_DATA_W-1:0] : '0;
      end
      ADDR_SYND_POP:       read_data = '0;
      ADDR_CNT_ERRORS:     read_data = counter_q[CNT_ERRORS];
      ADDR_CNT_FENCES:     read_data = counter_q[CNT_FENCES];
      ADDR_CNT_BACKINV:    read_data = counter_q[CNT_BACKINV];
      ADDR_CNT_PROBES:     read_data = counter_q[CNT_PROBES];
      ADDR_CNT_CLEARS:     read_data = counter_q[CNT_CLEARS];
      ADDR_CNT_DEFERRED:   read_data = counter_q[CNT_DEFERRED];
      ADDR_CNT_SYND_DROPS: read_data = counter_q[CNT_SYND_DROPS];
      ADDR_LOST_STATUS:    read_data = lost_status_word;
      ADDR_LOST_SELECT:    read_data = APB_DATA_W'(reg_sf_lost_select);
      ADDR_LOST_INFO:      read_data = lost_info_word;
      ADDR_LOST_LINE:      read_data = APB_DATA_W'(lost_shown_q.lost.line);
      ADDR_LOST_CLEAR:     read_data = '0;
      default:             mapped = 1'b0;
    endcase
  end

  assign hn_apb_prdata  = (access && !apb_hn_pwrite) ? read_data : '0;
  assign hn_apb_pready  = 1'b1;
  assign hn_apb_pslverr = access && !mapped;

endmodule
