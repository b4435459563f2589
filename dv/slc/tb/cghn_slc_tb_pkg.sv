// ============================================================================
// cghn_slc_tb_pkg.sv : slice testbench types, registers and helpers
// ============================================================================

package cghn_slc_tb_pkg;

  import cghn_slc_pkg::*;

  // ==========================================================================
  // Types
  // ==========================================================================

  // A line is named by address bits [39:6], slice bits included
  typedef longint line_key_t;

  typedef logic [LINE_DATA_W-1:0] line_value_t;
  typedef logic [LINE_STRB_W-1:0] line_mask_t;

  // ==========================================================================
  // Registers
  // ==========================================================================

  localparam logic [11:0] REG_ID           = 12'h000;
  localparam logic [11:0] REG_PARAM0       = 12'h004;
  localparam logic [11:0] REG_PARAM1       = 12'h008;
  localparam logic [11:0] REG_PARAM2       = 12'h00c;
  localparam logic [11:0] REG_CTRL         = 12'h010;
  localparam logic [11:0] REG_STATUS       = 12'h014;
  localparam logic [11:0] REG_MAINT_CMD    = 12'h018;
  localparam logic [11:0] REG_MAINT_STATUS = 12'h01c;
  localparam logic [11:0] REG_IRQ_STATUS   = 12'h020;
  localparam logic [11:0] REG_IRQ_ENABLE   = 12'h024;
  localparam logic [11:0] REG_LOG_STATUS   = 12'h030;
  localparam logic [11:0] REG_LOG_POP      = 12'h034;
  localparam logic [11:0] REG_LOG_ADDR_LO  = 12'h038;
  localparam logic [11:0] REG_LOG_ADDR_HI  = 12'h03c;
  localparam logic [11:0] REG_LOG_INFO     = 12'h040;
  localparam logic [11:0] REG_PART_BASE    = 12'h100;
  localparam int          PART_STRIDE      = 'h20;
  localparam logic [11:0] PART_CFG         = 12'h000;
  localparam logic [11:0] PART_WAYS        = 12'h004;
  localparam logic [11:0] PART_LIMIT       = 12'h008;
  localparam logic [11:0] PART_OCC         = 12'h00c;
  localparam logic [11:0] PART_HITS        = 12'h010;
  localparam logic [11:0] PART_MISSES      = 12'h014;

  localparam logic [31:0] ID_VALUE         = 32'h534c_0100;

  localparam int MAINT_CLEAN       = 1;
  localparam int MAINT_CLEAN_INVAL = 2;
  localparam int MAINT_INVAL       = 3;

  localparam int IRQ_WALK_DONE = 0;
  localparam int IRQ_LOGGED    = 1;
  localparam int IRQ_LOST      = 2;

  function automatic logic [11:0] part_reg(int part, logic [11:0] offset);
    return REG_PART_BASE + 12'(part * PART_STRIDE) + offset;
  endfunction

  // ==========================================================================
  // Run state
  // ==========================================================================

  longint cycle = 0;

  inst_t  strap = inst_t'(1);

  function automatic int tb_seed();
    int value;
    if (!$value$plusargs("seed=%d", value)) value = 1;
    return value;
  endfunction

  // ==========================================================================
  // Addresses and data
  // ==========================================================================

  function automatic line_key_t line_of(addr_t addr);
    return line_key_t'(addr >> OFFSET_W);
  endfunction

  function automatic addr_t addr_of(line_key_t line);
    return addr_t'(line) << OFFSET_W;
  endfunction

  // Address of a line of this slice at a set and tag
  function automatic addr_t slice_addr(int set, longint tag);
    return line_addr(tag_t'(tag), set_t'(set), strap);
  endfunction

  function automatic int set_of_line(line_key_t line);
    return int'(addr_set(addr_of(line)));
  endfunction

  function automatic longint tag_of_line(line_key_t line);
    return longint'(addr_tag(addr_of(line)));
  endfunction

  // Memory content of a line never written
  function automatic line_value_t initial_data(line_key_t line);
    line_value_t data;
    for (int word = 0; word < LINE_DATA_W / 32; word++) begin
      data[word*32+:32] = 32'(line) ^ (32'h9e37_79b9 * (word + 1)) ^ 32'(line >> 32);
    end
    return data;
  endfunction

  function automatic data_t random_beat();
    data_t data;
    for (int word = 0; word < DATA_W / 32; word++) data[word*32+:32] = $urandom;
    return data;
  endfunction

  function automatic strb_t random_strobes();
    strb_t strb;
    case ($urandom_range(3))
      0: strb = '1;
      1: strb = strb_t'($urandom);
      2: strb = strb_t'($urandom) & strb_t'($urandom);
      default: strb = ~strb_t'(1 << $urandom_range(STRB_W - 1));
    endcase
    return strb;
  endfunction

  // Bytes of a line where a mask is set
  function automatic line_value_t merge_bytes(line_value_t base, line_value_t data,
                                              line_mask_t mask);
    for (int b = 0; b < LINE_STRB_W; b++) if (mask[b]) base[b*8+:8] = data[b*8+:8];
    return base;
  endfunction

  function automatic bit equal_on(line_value_t a, line_value_t b, line_mask_t mask);
    for (int i = 0; i < LINE_STRB_W; i++) if (mask[i] && a[i*8+:8] !== b[i*8+:8]) return 1'b0;
    return 1'b1;
  endfunction

  function automatic string resp_name(logic [1:0] resp);
    case (resp)
      AXI_OKAY:   return "OKAY";
      AXI_EXOKAY: return "EXOKAY";
      AXI_SLVERR: return "SLVERR";
      AXI_DECERR: return "DECERR";
      default:    return "X";
    endcase
  endfunction

endpackage
