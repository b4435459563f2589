// ============================================================================
// cghn_slc_reg_part.sv : partition table and counter registers
// ============================================================================

module cghn_slc_reg_part
  import cghn_slc_pkg::*;
#(
    localparam int unsigned WORD_W = 5
) (
    input  logic                      clk,
    input  logic                      rst_n,
    // Register access
    input  logic                      part_write,
    input  logic                      part_select,
    input  pidx_t                     part_index,
    input  logic     [    WORD_W-1:0] part_word,
    input  logic     [APB_DATA_W-1:0] part_write_data,
    output logic     [APB_DATA_W-1:0] part_read_data,
    // Tag pipeline
    output logic     [PARTITIONS-1:0] reg_tag_part_enable,
    output logic     [PARTITIONS-1:0] reg_tag_part_ralloc,
    output logic     [PARTITIONS-1:0] reg_tag_part_walloc,
    output way_vec_t                  reg_tag_part_ways   [PARTITIONS],
    output occ_t                      reg_tag_part_limit  [PARTITIONS],
    input  occ_t                      tag_reg_part_occ    [PARTITIONS],
    input  cnt_t                      tag_reg_part_hits   [PARTITIONS],
    input  cnt_t                      tag_reg_part_misses [PARTITIONS],
    output logic     [PARTITIONS-1:0] reg_tag_hits_clear,
    output logic     [PARTITIONS-1:0] reg_tag_misses_clear
);

  // Byte offsets inside one partition's block
  localparam logic [WORD_W-1:0] WORD_CFG = 5'h00;
  localparam logic [WORD_W-1:0] WORD_WAYS = 5'h04;
  localparam logic [WORD_W-1:0] WORD_LIMIT = 5'h08;
  localparam logic [WORD_W-1:0] WORD_OCC = 5'h0C;
  localparam logic [WORD_W-1:0] WORD_HITS = 5'h10;
  localparam logic [WORD_W-1:0] WORD_MISSES = 5'h14;

  localparam int unsigned CFG_ENABLE = 0;
  localparam int unsigned CFG_READ_ALLOC = 1;
  localparam int unsigned CFG_WRITE_ALLOC = 2;

  localparam occ_t LIMIT_RESET = occ_t'(LINES);

  logic [PARTITIONS-1:0] part_hit;
  logic [PARTITIONS-1:0] hits_clear;
  logic [PARTITIONS-1:0] misses_clear;

  always_comb begin
    part_hit = '0;
    if (part_select) begin
      part_hit[part_index] = 1'b1;
    end
  end

  // ==========================================================================
  // Table
  // ==========================================================================

  for (genvar p = 0; p < PARTITIONS; p++) begin : g_part

    logic cfg_write;
    logic ways_write;
    logic limit_write;

    assign cfg_write   = part_write && part_hit[p] && (part_word == WORD_CFG);
    assign ways_write  = part_write && part_hit[p] && (part_word == WORD_WAYS);
    assign limit_write = part_write && part_hit[p] && (part_word == WORD_LIMIT);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        reg_tag_part_enable[p] <= 1'b0;
        reg_tag_part_ralloc[p] <= 1'b0;
        reg_tag_part_walloc[p] <= 1'b0;
      end else if (cfg_write) begin
        reg_tag_part_enable[p] <= part_write_data[CFG_ENABLE];
        reg_tag_part_ralloc[p] <= part_write_data[CFG_READ_ALLOC];
        reg_tag_part_walloc[p] <= part_write_data[CFG_WRITE_ALLOC];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        reg_tag_part_ways[p] <= '1;
      end else if (ways_write) begin
        reg_tag_part_ways[p] <= part_write_data[WAYS-1:0];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        reg_tag_part_limit[p] <= LIMIT_RESET;
      end else if (limit_write) begin
        reg_tag_part_limit[p] <= part_write_data[OCC_W-1:0];
      end
    end

    assign hits_clear[p]   = part_write && part_hit[p] && (part_word == WORD_HITS);
    assign misses_clear[p] = part_write && part_hit[p] && (part_word == WORD_MISSES);

  end

  // Counter clears leave as pulses the cycle after the write
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_tag_hits_clear   <= '0;
      reg_tag_misses_clear <= '0;
    end else begin
      reg_tag_hits_clear   <= hits_clear;
      reg_tag_misses_clear <= misses_clear;
    end
  end

  // ==========================================================================
  // Read data
  // ==========================================================================

  always_comb begin
    part_read_data = '0;
    if (part_select) begin
      case (part_word)
        WORD_CFG: begin
          part_read_data[CFG_ENABLE]      = reg_tag_part_enable[part_index];
          part_read_data[CFG_READ_ALLOC]  = reg_tag_part_ralloc[part_index];
          part_read_data[CFG_WRITE_ALLOC] = reg_tag_part_walloc[part_index];
        end
        WORD_WAYS:   part_read_data = APB_DATA_W'(reg_tag_part_ways[part_index]);
        WORD_LIMIT:  part_read_data = APB_DATA_W'(reg_tag_part_limit[part_index]);
        WORD_OCC:    part_read_data = APB_DATA_W'(tag_reg_part_occ[part_index]);
        WORD_HITS:   part_read_data = tag_reg_part_hits[part_index];
        WORD_MISSES: part_read_data = tag_reg_part_misses[part_index];
        default:     part_read_data = '0;
      endcase
    end
  end

endmodule
