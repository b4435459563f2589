// ============================================================================
// cghn_slc_regs.sv : slice APB registers, syndrome log and interrupt
// ============================================================================

module cghn_slc_regs
  import cghn_slc_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    // APB slave
    input  logic                        apb_slc_psel,
    input  logic                        apb_slc_penable,
    input  logic                        apb_slc_pwrite,
    input  logic       [APB_ADDR_W-1:0] apb_slc_paddr,
    input  logic       [APB_DATA_W-1:0] apb_slc_pwdata,
    output logic       [APB_DATA_W-1:0] slc_apb_prdata,
    output logic                        slc_apb_pready,
    output logic                        slc_apb_pslverr,
    output logic                        slc_soc_irq,
    // Partition table and counters
    output logic                        reg_tag_enable,
    output logic       [PARTITIONS-1:0] reg_tag_part_enable,
    output logic       [PARTITIONS-1:0] reg_tag_part_ralloc,
    output logic       [PARTITIONS-1:0] reg_tag_part_walloc,
    output way_vec_t                    reg_tag_part_ways   [PARTITIONS],
    output occ_t                        reg_tag_part_limit  [PARTITIONS],
    input  occ_t                        tag_reg_part_occ    [PARTITIONS],
    input  cnt_t                        tag_reg_part_hits   [PARTITIONS],
    input  cnt_t                        tag_reg_part_misses [PARTITIONS],
    output logic       [PARTITIONS-1:0] reg_tag_hits_clear,
    output logic       [PARTITIONS-1:0] reg_tag_misses_clear,
    // Maintenance
    output logic                        reg_mnt_cmd_valid,
    output walk_kind_e                  reg_mnt_cmd_kind,
    output logic                        reg_mnt_cmd_all,
    output pidx_t                       reg_mnt_cmd_part,
    input  logic                        mnt_reg_busy,
    input  logic                        mnt_reg_done,
    input  logic                        mnt_reg_init_done,
    // Syndrome log sources
    input  logic                        ing_reg_log_valid,
    input  log_entry_t                  ing_reg_log_entry,
    input  logic                        trk_reg_log_valid,
    input  log_entry_t                  trk_reg_log_entry,
    input  logic                        mem_reg_log_valid,
    input  log_entry_t                  mem_reg_log_entry
);

  // ==========================================================================
  // Address map
  // ==========================================================================

  localparam logic [APB_ADDR_W-1:0] ADDR_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] ADDR_PARAM0 = 12'h004;
  localparam logic [APB_ADDR_W-1:0] ADDR_PARAM1 = 12'h008;
  localparam logic [APB_ADDR_W-1:0] ADDR_PARAM2 = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] ADDR_CTRL = 12'h010;
  localparam logic [APB_ADDR_W-1:0] ADDR_STATUS = 12'h014;
  localparam logic [APB_ADDR_W-1:0] ADDR_MAINT_CMD = 12'h018;
  localparam logic [APB_ADDR_W-1:0] ADDR_MAINT_STATUS = 12'h01C;
  localparam logic [APB_ADDR_W-1:0] ADDR_IRQ_STATUS = 12'h020;
  localparam logic [APB_ADDR_W-1:0] ADDR_IRQ_ENABLE = 12'h024;
  localparam logic [APB_ADDR_W-1:0] ADDR_LOG_STATUS = 12'h030;
  localparam logic [APB_ADDR_W-1:0] ADDR_LOG_POP = 12'h034;
  localparam logic [APB_ADDR_W-1:0] ADDR_LOG_ADDR_LO = 12'h038;
  localparam logic [APB_ADDR_W-1:0] ADDR_LOG_ADDR_HI = 12'h03C;
  localparam logic [APB_ADDR_W-1:0] ADDR_LOG_INFO = 12'h040;

  // Partition P occupies 0x20 bytes from 0x100 + 0x20*P, room for 32
  localparam logic [APB_ADDR_W-1:0] ADDR_PART_BASE = 12'h100;
  localparam logic [APB_ADDR_W-1:0] PART_REGION_SIZE = 12'h400;
  localparam int unsigned PART_WORD_W = 5;
  localparam int unsigned PART_NUMBER_W = 5;

  localparam logic [APB_DATA_W-1:0] ID_VALUE = 32'h534C_0100;

  // Maintenance command fields
  localparam int unsigned CMD_KIND_LSB = 0;
  localparam int unsigned CMD_PART_ONLY = 8;
  localparam int unsigned CMD_PART_LSB = 16;

  // Interrupt bits
  localparam int unsigned IRQ_W = 3;
  localparam int unsigned IRQ_WALK_DONE = 0;
  localparam int unsigned IRQ_LOGGED = 1;
  localparam int unsigned IRQ_LOST = 2;

  // Log pop bits
  localparam int unsigned POP_HEAD = 0;
  localparam int unsigned POP_LOST_CLEAR = 1;

  localparam int unsigned LOG_COUNT_W = $clog2(LOG_DEPTH + 1);
  localparam int unsigned LOST_W = 16;

  logic                           ready_q;
  logic                           access;
  logic                           write;
  logic       [   APB_DATA_W-1:0] read_data;
  logic       [   APB_DATA_W-1:0] part_read_data;
  logic       [   APB_ADDR_W-1:0] part_offset;
  logic       [PART_NUMBER_W-1:0] part_number;
  logic                           part_select;
  pidx_t                          part_index;
  logic                           enable_q;
  walk_kind_e                     cmd_kind;
  logic                           cmd_part_only;
  logic       [PART_NUMBER_W-1:0] cmd_part;
  logic                           cmd_write;
  logic                           cmd_refused;
  logic                           cmd_accept;
  logic                           maint_done_q;
  walk_kind_e                     maint_kind_q;
  logic       [        IRQ_W-1:0] irq_status_q;
  logic       [        IRQ_W-1:0] irq_enable_q;
  logic       [        IRQ_W-1:0] irq_set;
  logic                           log_pop;
  logic                           log_lost_clear;
  log_entry_t                     log_head;
  logic       [  LOG_COUNT_W-1:0] log_count;
  logic       [       LOST_W-1:0] log_lost;
  logic                           log_pushed;
  logic                           log_dropped;

  // ==========================================================================
  // APB access
  // ==========================================================================

  // Ready rises the cycle after reset release, so no transfer completes while
  // the register block is held in reset.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
    end
  end

  assign access = apb_slc_psel && apb_slc_penable && ready_q;
  assign write = access && apb_slc_pwrite;

  assign part_offset = apb_slc_paddr - ADDR_PART_BASE;
  assign part_number = part_offset[PART_WORD_W+:PART_NUMBER_W];
  assign part_select = (apb_slc_paddr >= ADDR_PART_BASE) && (part_offset < PART_REGION_SIZE)
                    && (int'(part_number) < PARTITIONS);
  assign part_index = pidx_t'(part_number);

  // ==========================================================================
  // Control
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q <= 1'b0;
    end else if (write && (apb_slc_paddr == ADDR_CTRL)) begin
      enable_q <= apb_slc_pwdata[0];
    end
  end

  assign reg_tag_enable = enable_q;

  // ==========================================================================
  // Maintenance command
  // ==========================================================================

  assign cmd_kind = walk_kind_e'(apb_slc_pwdata[CMD_KIND_LSB+:2]);
  assign cmd_part_only = apb_slc_pwdata[CMD_PART_ONLY];
  assign cmd_part = apb_slc_pwdata[CMD_PART_LSB+:PART_NUMBER_W];
  assign cmd_write = write && (apb_slc_paddr == ADDR_MAINT_CMD) && (cmd_kind != WALK_NONE);

  // A command still on its way to the walk counts as a running walk
  assign cmd_refused = cmd_write && (mnt_reg_busy || reg_mnt_cmd_valid || !mnt_reg_init_done
                    || (cmd_part_only && (int'(cmd_part) >= PARTITIONS)));
  assign cmd_accept = cmd_write && !cmd_refused;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_mnt_cmd_valid <= 1'b0;
    end else begin
      reg_mnt_cmd_valid <= cmd_accept;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_mnt_cmd_kind <= WALK_NONE;
      reg_mnt_cmd_all  <= 1'b1;
      reg_mnt_cmd_part <= '0;
    end else if (cmd_accept) begin
      reg_mnt_cmd_kind <= cmd_kind;
      reg_mnt_cmd_all  <= !cmd_part_only;
      reg_mnt_cmd_part <= pidx_t'(cmd_part);
    end
  end

  // Done is set at the end of a walk and cleared by the next start
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      maint_done_q <= 1'b0;
    end else if (mnt_reg_done || reg_mnt_cmd_valid) begin
      maint_done_q <= mnt_reg_done;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      maint_kind_q <= WALK_NONE;
    end else if (reg_mnt_cmd_valid) begin
      maint_kind_q <= reg_mnt_cmd_kind;
    end
  end

  // ==========================================================================
  // Syndrome log
  // ==========================================================================

  assign log_pop = write && (apb_slc_paddr == ADDR_LOG_POP) && apb_slc_pwdata[POP_HEAD];
  assign log_lost_clear = write && (apb_slc_paddr == ADDR_LOG_POP)
                       && apb_slc_pwdata[POP_LOST_CLEAR];

  cghn_slc_reg_log u_log (
      .clk              (clk),
      .rst_n            (rst_n),
      .ing_reg_log_valid(ing_reg_log_valid),
      .ing_reg_log_entry(ing_reg_log_entry),
      .trk_reg_log_valid(trk_reg_log_valid),
      .trk_reg_log_entry(trk_reg_log_entry),
      .mem_reg_log_valid(mem_reg_log_valid),
      .mem_reg_log_entry(mem_reg_log_entry),
      .log_pop          (log_pop),
      .log_lost_clear   (log_lost_clear),
      .log_head         (log_head),
      .log_count        (log_count),
      .log_lost         (log_lost),
      .log_pushed       (log_pushed),
      .log_dropped      (log_dropped)
  );

  // ==========================================================================
  // Partition table
  // ==========================================================================

  cghn_slc_reg_part u_part (
      .clk                 (clk),
      .rst_n               (rst_n),
      .part_write          (write),
      .part_select         (part_select),
      .part_index          (part_index),
      .part_word           (part_offset[PART_WORD_W-1:0]),
      .part_write_data     (apb_slc_pwdata),
      .part_read_data      (part_read_data),
      .reg_tag_part_enable (reg_tag_part_enable),
      .reg_tag_part_ralloc (reg_tag_part_ralloc),
      .reg_tag_part_walloc (reg_tag_part_walloc),
      .reg_tag_part_ways   (reg_tag_part_ways),
      .reg_tag_part_limit  (reg_tag_part_limit),
      .tag_reg_part_occ    (tag_reg_part_occ),
      .tag_reg_part_hits   (tag_reg_part_hits),
      .tag_reg_part_misses (tag_reg_part_misses),
      .reg_tag_hits_clear  (reg_tag_hits_clear),
      .reg_tag_misses_clear(reg_tag_misses_clear)
  );

  // ==========================================================================
  // Interrupt
  // ==========================================================================

  assign irq_set[IRQ_WALK_DONE] = mnt_reg_done;
  assign irq_set[IRQ_LOGGED]    = log_pushed;
  assign irq_set[IRQ_LOST]      = log_dropped;

  // A new event wins over a clear in the same cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q <= '0;
    end else if (write && (apb_slc_paddr == ADDR_IRQ_STATUS)) begin
      irq_status_q <= (irq_status_q & ~apb_slc_pwdata[IRQ_W-1:0]) | irq_set;
    end else if (irq_set != '0) begin
      irq_status_q <= irq_status_q | irq_set;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_enable_q <= '0;
    end else if (write && (apb_slc_paddr == ADDR_IRQ_ENABLE)) begin
      irq_enable_q <= apb_slc_pwdata[IRQ_W-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slc_soc_irq <= 1'b0;
    end else begin
      slc_soc_irq <= (irq_status_q & irq_enable_q) != '0;
    end
  end

  // ==========================================================================
  // Read data
  // ==========================================================================

  always_comb begin
    read_data = '0;
    case (apb_slc_paddr)
      ADDR_ID:           read_data = ID_VALUE;
      ADDR_PARAM0:       read_data = {8'd0, 8'(WAYS), 16'(SETS)};
      ADDR_PARAM1:       read_data = {8'd0, 8'(PARTITIONS), 16'(TRK_DEPTH)};
      ADDR_PARAM2: begin
        read_data = {8'(LOG_DEPTH), 8'(WALK_DEPTH), 8'(OWT_DEPTH), 8'(WB_DEPTH)};
      end
      ADDR_CTRL:         read_data = APB_DATA_W'(enable_q);
      ADDR_STATUS:       read_data = APB_DATA_W'({mnt_reg_busy, mnt_reg_init_done});
      ADDR_MAINT_STATUS: read_data = APB_DATA_W'({maint_kind_q, maint_done_q, mnt_reg_busy});
      ADDR_IRQ_STATUS:   read_data = APB_DATA_W'(irq_status_q);
      ADDR_IRQ_ENABLE:   read_data = APB_DATA_W'(irq_enable_q);
      ADDR_LOG_STATUS:   read_data = {log_lost, 12'd0, 4'(log_count)};
      ADDR_LOG_ADDR_LO:  read_data = log_head.addr[APB_DATA_W-1:0];
      ADDR_LOG_ADDR_HI:  read_data = APB_DATA_W'(log_head.addr[ADDR_W-1:APB_DATA_W]);
      ADDR_LOG_INFO: begin
        read_data = {13'd0, log_head.cause, 3'd0, log_head.user, log_head.id};
      end
      default:           read_data = part_read_data;
    endcase
  end

  assign slc_apb_prdata  = (access && !apb_slc_pwrite) ? read_data : '0;
  assign slc_apb_pready  = ready_q;
  assign slc_apb_pslverr = cmd_refused;

endmodule
