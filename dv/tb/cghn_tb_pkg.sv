// ============================================================================
// cghn_tb_pkg.sv : testbench helpers, cycle count and cover events
// ============================================================================

package cghn_tb_pkg;

  import cghn_pkg::*;

  // ==========================================================================
  // Types
  // ==========================================================================

  typedef logic [BEATS*DATA_W-1:0] line_data_t;
  typedef bit [LINE_W-1:0] line_key_t;

  // Faults a cluster model can put on a request
  typedef enum int {
    FAULT_NONE,
    FAULT_PARITY,
    FAULT_OPCODE,
    FAULT_OFFSET,
    FAULT_QUARTER,
    FAULT_NO_CREDIT,
    FAULT_DUP_ID,
    FAULT_ILLEGAL_WB,
    FAULT_ILLEGAL_REQ
  } fault_e;

  // How a transaction ended
  typedef enum int {
    END_NONE,
    END_DATA,
    END_COMP,
    END_GRANT,
    END_ERROR
  } end_kind_e;

  typedef struct {
    int        txid;
    end_kind_e kind;
    grant_e    grant;
    err_e      err;
    longint    issued;
    longint    ended;
  } result_t;

  // Events that the cover group counts
  typedef enum int {
    EV_READ_SHARED_SC,
    EV_READ_SHARED_UC,
    EV_READ_UNIQUE_UC,
    EV_READ_UNIQUE_UD,
    EV_UPGRADE_COMP_UC,
    EV_UPGRADE_COMP_UD,
    EV_UPGRADE_AS_READ_UNIQUE,
    EV_WB_DIRTY,
    EV_WB_CLEAN,
    EV_WB_INVALID,
    EV_WB_SNOOPED,
    EV_EVICT,
    EV_SILENT_DROP,
    EV_CLEAN_SHARED,
    EV_CLEAN_INVALID,
    EV_MAKE_INVALID,
    EV_SNP_SHARED,
    EV_SNP_UNIQUE,
    EV_SNP_INVALID,
    EV_SNP_CLEAN_SHARED,
    EV_SNP_CLEAN_INVALID,
    EV_SNP_QUERY,
    EV_SNP_QUERY_CROSSING,
    EV_SNP_MISS,
    EV_SNP_DIRTY_DATA,
    EV_SNP_CLEAN_DATA,
    EV_SNP_PENDING_READ,
    EV_BACK_INVALIDATION,
    EV_ERR_PARITY,
    EV_ERR_OPCODE,
    EV_ERR_FIELD,
    EV_ERR_QUARTER,
    EV_ERR_DUP_ID,
    EV_ERR_NO_CREDIT,
    EV_ERR_ILLEGAL,
    EV_ERR_POISON,
    EV_ERR_MEMORY,
    EV_ERR_SET_FULL,
    EV_FENCE,
    EV_LEAVE,
    EV_JOIN,
    EV_CREDIT_STALL,
    EV_NUM
  } cov_event_e;

  // ==========================================================================
  // Registers
  // ==========================================================================

  localparam logic [11:0] REG_ID             = 12'h000;
  localparam logic [11:0] REG_PARAM          = 12'h004;
  localparam logic [11:0] REG_CTRL           = 12'h008;
  localparam logic [11:0] REG_SCRUB_INTERVAL = 12'h00c;
  localparam logic [11:0] REG_TIMEOUT        = 12'h010;
  localparam logic [11:0] REG_STATUS         = 12'h014;
  localparam logic [11:0] REG_COH_STATE0     = 12'h018;
  localparam logic [11:0] REG_COH_STATE1     = 12'h01c;
  localparam logic [11:0] REG_UNFENCE        = 12'h020;
  localparam logic [11:0] REG_IRQ_STATUS     = 12'h024;
  localparam logic [11:0] REG_IRQ_ENABLE     = 12'h028;
  localparam logic [11:0] REG_SYND0          = 12'h030;
  localparam logic [11:0] REG_SYND1          = 12'h034;
  localparam logic [11:0] REG_SYND_POP       = 12'h038;
  localparam logic [11:0] REG_CNT_ERRORS     = 12'h040;
  localparam logic [11:0] REG_CNT_FENCES     = 12'h044;
  localparam logic [11:0] REG_CNT_BACKINV    = 12'h048;
  localparam logic [11:0] REG_CNT_PROBES     = 12'h04c;
  localparam logic [11:0] REG_CNT_CLEARS     = 12'h050;
  localparam logic [11:0] REG_CNT_SYND_DROPS = 12'h058;

  localparam logic [31:0] ID_VALUE           = 32'h4347_4e01;

  localparam int STATUS_INIT_DONE     = 0;
  localparam int STATUS_WALK_BUSY     = 1;
  localparam int STATUS_SYND_VALID    = 2;
  localparam int STATUS_SYND_OVERFLOW = 3;

  // Syndrome entries: gap after which an entry is never lost at its slot,
  // and idle time after which every entry is logged or counted as lost
  localparam int SYND_SLOT_GAP = 15 * N_CLUSTERS;
  localparam int SYND_SETTLE   = 5 * (TRK_DEPTH + 3 * N_CLUSTERS) + 64;

  // Identifier bit of an ingress entry whose slot lost the entry before it
  localparam int SYND_IDENT_SLOT_LOST = 'h800;

  // Coherency state field values
  localparam int COH_FIELD_RESET_FENCED = 0;
  localparam int COH_FIELD_IDLE         = 1;
  localparam int COH_FIELD_JOINED       = 2;
  localparam int COH_FIELD_LEAVING      = 3;
  localparam int COH_FIELD_FENCED       = 4;

  // ==========================================================================
  // Run state
  // ==========================================================================

  // Index of the current clock cycle, counted from time zero
  longint cycle = 0;

  inst_t  strap = inst_t'(2);

  // Seed of the run, from +seed
  function automatic int tb_seed();
    int value;
    if (!$value$plusargs("seed=%d", value)) value = 1;
    return value;
  endfunction

  // Line whose events are printed, from +trace_line
  function automatic bit traced(line_key_t line);
    static bit     loaded;
    static bit     enabled;
    static int unsigned value;
    if (!loaded) begin
      enabled = $value$plusargs("trace_line=%h", value);
      loaded  = 1'b1;
    end
    return enabled && line == line_key_t'(value);
  endfunction

  function automatic void trace(line_key_t line, string msg);
    if (traced(line)) $display("[%0d] TRACE %h %s", cycle, line, msg);
  endfunction

  // Events of the current cycle, drained by the cover group
  cov_event_e cov_events[$];
  int unsigned cov_count[EV_NUM];

  function automatic void cover_event(cov_event_e event_kind);
    cov_events.push_back(event_kind);
    cov_count[event_kind]++;
  endfunction

  // Cover properties at the ports, counted by name
  typedef enum int {
    CP_ALL_JOINED,
    CP_SNOOP_MULTICAST,
    CP_DAT_ALL_CLUSTERS,
    CP_AXI_READ_WRITE,
    CP_AXI_RREADY_LOW,
    CP_ACK_DROP,
    CP_IRQ,
    CP_NUM
  } cover_prop_e;

  int unsigned cover_prop_count[CP_NUM];

  function automatic void cover_prop_hit(cover_prop_e prop);
    cover_prop_count[prop]++;
  endfunction

  function automatic string cover_prop_name(cover_prop_e prop);
    case (prop)
      CP_ALL_JOINED:       return "cover_all_joined";
      CP_SNOOP_MULTICAST:  return "cover_snoop_multicast";
      CP_DAT_ALL_CLUSTERS: return "cover_dat_all_clusters";
      CP_AXI_READ_WRITE:   return "cover_axi_read_write";
      CP_AXI_RREADY_LOW:   return "cover_axi_rready_low";
      CP_ACK_DROP:         return "cover_ack_drop";
      default:             return "cover_irq";
    endcase
  endfunction

  // ==========================================================================
  // Header parity
  // ==========================================================================

  function automatic req_flit_t req_with_parity(req_flit_t flit);
    flit.parity = 1'b0;
    flit.parity = ^flit;
    return flit;
  endfunction

  function automatic srsp_flit_t srsp_with_parity(srsp_flit_t flit);
    flit.parity = 1'b0;
    flit.parity = ^flit;
    return flit;
  endfunction

  function automatic wdat_flit_t wdat_with_parity(wdat_flit_t flit);
    flit.parity = 1'b0;
    flit.parity = ^(flit[$bits(wdat_flit_t)-1:DATA_W]);
    return flit;
  endfunction

  function automatic bit snp_parity_ok(snp_flit_t flit);
    return (^flit) == 1'b0;
  endfunction

  function automatic bit rsp_parity_ok(rsp_flit_t flit);
    return (^flit) == 1'b0;
  endfunction

  function automatic bit dat_parity_ok(dat_flit_t flit);
    return (^(flit[$bits(dat_flit_t)-1:DATA_W])) == 1'b0;
  endfunction

  // ==========================================================================
  // Lines and data
  // ==========================================================================

  function automatic addr_t line_addr(line_key_t line);
    return line_to_addr(line_t'(line), strap);
  endfunction

  function automatic line_key_t line_of(addr_t addr);
    return line_key_t'(addr_to_line(addr));
  endfunction

  // Memory content of a line never written
  function automatic line_data_t initial_data(line_key_t line);
    line_data_t data;
    for (int word = 0; word < BEATS * DATA_W / 32; word++) begin
      data[word*32+:32] = line ^ (32'h9e37_79b9 * (word + 1));
    end
    return data;
  endfunction

  function automatic line_data_t random_data();
    line_data_t data;
    for (int word = 0; word < BEATS * DATA_W / 32; word++) begin
      data[word*32+:32] = $urandom;
    end

    // Store data never carries the marker of illegal write-back data
    data[BEATS*DATA_W-1-:16] = 16'h5a00 | (data[BEATS*DATA_W-9-:8]);
    return data;
  endfunction

  // Dirty data that a cluster sends without owning the line
  localparam logic [15:0] ILLEGAL_MARKER = 16'hdead;

  function automatic line_data_t illegal_data();
    line_data_t data;
    data = random_data();
    data[BEATS*DATA_W-1-:16] = ILLEGAL_MARKER;
    return data;
  endfunction

  function automatic string state_name(cl_state_e state);
    case (state)
      CL_I:    return "I";
      CL_S:    return "S";
      CL_E:    return "E";
      CL_M:    return "M";
      CL_O:    return "O";
      default: return "?";
    endcase
  endfunction

endpackage
