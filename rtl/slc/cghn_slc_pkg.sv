// ============================================================================
// cghn_slc_pkg.sv : system cache slice parameters, widths and unit messages
// ============================================================================

`ifndef CGHN_SLC_SETS
`define CGHN_SLC_SETS 2048
`endif
`ifndef CGHN_SLC_WAYS
`define CGHN_SLC_WAYS 16
`endif
`ifndef CGHN_SLC_TRK_DEPTH
`define CGHN_SLC_TRK_DEPTH 64
`endif
`ifndef CGHN_SLC_PARTITIONS
`define CGHN_SLC_PARTITIONS 16
`endif

package cghn_slc_pkg;

  // ==========================================================================
  // Build parameters
  // ==========================================================================

  localparam int SETS = `CGHN_SLC_SETS;
  localparam int WAYS = `CGHN_SLC_WAYS;
  localparam int TRK_DEPTH = `CGHN_SLC_TRK_DEPTH;
  localparam int PARTITIONS = `CGHN_SLC_PARTITIONS;

  // Fixed sizes
  localparam int ID_W = 8;
  localparam int WALK_DEPTH = 2;
  localparam int WB_DEPTH = 8;
  localparam int OWT_DEPTH = 16;
  localparam int LOG_DEPTH = 8;

  // ==========================================================================
  // Address map
  // ==========================================================================

  // The slice select bits sit directly above the line offset, as in the home
  // node, and the set index and tag leave them out.
  localparam int ADDR_W = 40;
  localparam int OFFSET_W = 6;
  localparam int IL_LSB = 6;
  localparam int IL_W = 2;
  localparam int SET_LSB = OFFSET_W + IL_W;
  localparam int SET_W = $clog2(SETS);
  localparam int TAG_LSB = SET_LSB + SET_W;
  localparam int TAG_W = ADDR_W - TAG_LSB;
  localparam int BANKS = 4;
  localparam int BANK_W = 2;
  localparam int ROW_W = SET_W - BANK_W;
  localparam int ROWS = SETS / BANKS;

  // ==========================================================================
  // Derived widths
  // ==========================================================================

  localparam int WAY_W = $clog2(WAYS);
  localparam int TRK_W = $clog2(TRK_DEPTH);
  localparam int ENT_DEPTH = TRK_DEPTH + WALK_DEPTH;
  localparam int ENT_W = $clog2(ENT_DEPTH);
  localparam int WB_W = $clog2(WB_DEPTH);
  localparam int OWT_W = $clog2(OWT_DEPTH);
  localparam int PART_W = 5;
  localparam int PIDX_W = (PARTITIONS > 1) ? $clog2(PARTITIONS) : 1;
  localparam int LINES = SETS * WAYS;
  localparam int OCC_W = $clog2(LINES + 1);
  localparam int CNT_W = 32;
  localparam int RRPV_W = 2;
  localparam int RRPV_INSERT = 2;
  localparam int RRPV_MAX = 3;
  localparam int DATA_W = 256;
  localparam int STRB_W = DATA_W / 8;
  localparam int LINE_DATA_W = 512;
  localparam int LINE_STRB_W = LINE_DATA_W / 8;
  localparam int MEM_ID_W = 8;
  localparam int APB_ADDR_W = 12;
  localparam int APB_DATA_W = 32;

  // AXI encodings
  localparam logic [2:0] AXI_SIZE_32 = 3'd5;
  localparam logic [1:0] AXI_BURST_FIXED = 2'd0;
  localparam logic [1:0] AXI_BURST_INCR = 2'd1;
  localparam logic [1:0] AXI_BURST_WRAP = 2'd2;
  localparam logic [1:0] AXI_OKAY = 2'd0;
  localparam logic [1:0] AXI_EXOKAY = 2'd1;
  localparam logic [1:0] AXI_SLVERR = 2'd2;
  localparam logic [1:0] AXI_DECERR = 2'd3;

  // ==========================================================================
  // Basic types
  // ==========================================================================

  typedef logic [ADDR_W-1:0] addr_t;
  typedef logic [SET_W-1:0] set_t;
  typedef logic [ROW_W-1:0] row_t;
  typedef logic [BANK_W-1:0] bank_t;
  typedef logic [TAG_W-1:0] tag_t;
  typedef logic [WAY_W-1:0] way_t;
  typedef logic [WAYS-1:0] way_vec_t;
  typedef logic [ENT_W-1:0] ent_t;
  typedef logic [ENT_DEPTH-1:0] ent_vec_t;
  typedef logic [TRK_W-1:0] trk_t;
  typedef logic [TRK_DEPTH-1:0] trk_vec_t;
  typedef logic [WB_W-1:0] wb_t;
  typedef logic [OWT_W-1:0] owt_t;
  typedef logic [ID_W-1:0] id_t;
  typedef logic [PART_W-1:0] part_t;
  typedef logic [PIDX_W-1:0] pidx_t;
  typedef logic [OCC_W-1:0] occ_t;
  typedef logic [CNT_W-1:0] cnt_t;
  typedef logic [RRPV_W-1:0] rrpv_t;
  typedef logic [DATA_W-1:0] data_t;
  typedef logic [STRB_W-1:0] strb_t;
  typedef logic [LINE_DATA_W-1:0] line_data_t;
  typedef logic [LINE_STRB_W-1:0] line_strb_t;
  typedef logic [IL_W-1:0] inst_t;
  typedef logic [1:0] resp_t;

  // ==========================================================================
  // Tag array
  // ==========================================================================

  typedef struct packed {
    logic  valid;
    logic  dirty;
    tag_t  tag;
    pidx_t part;
    rrpv_t rrpv;
  } tag_way_t;

  typedef tag_way_t [WAYS-1:0] tag_set_t;

  localparam int TAG_WAY_W = $bits(tag_way_t);
  localparam int TAG_SET_W = $bits(tag_set_t);

  // ==========================================================================
  // Admission, ingress to tracker
  // ==========================================================================

  // Beat 0 is the half that addr[5] names in every accepted form, and a
  // second beat takes the other half.
  typedef struct packed {
    logic       write;
    id_t        id;
    addr_t      addr;
    logic [7:0] len;
    part_t      user;
    logic       alloc_hint;
    resp_t      err;
  } adm_req_t;

  // ==========================================================================
  // Tag pipeline ops and results
  // ==========================================================================

  typedef enum logic [2:0] {
    OP_READ       = 3'd0,
    OP_WRITE_FULL = 3'd1,
    OP_WRITE_PART = 3'd2,
    OP_FILL_FAIL  = 3'd3,
    OP_INIT       = 3'd4,
    OP_WALK       = 3'd5
  } op_kind_e;

  typedef enum logic [1:0] {
    WALK_NONE        = 2'd0,
    WALK_CLEAN       = 2'd1,
    WALK_CLEAN_INVAL = 2'd2,
    WALK_INVAL       = 2'd3
  } walk_kind_e;

  // One op toward the tag pipeline. For a walk step, way_mask holds the
  // ways still to handle (all ones on the first visit of a set).
  typedef struct packed {
    op_kind_e   kind;
    ent_t       entry;
    set_t       set;
    tag_t       tag;
    part_t      user;
    logic       alloc_hint;
    way_t       way;
    walk_kind_e walk;
    logic       walk_first;
    logic       walk_all;
    pidx_t      walk_part;
    way_vec_t   way_mask;
  } tag_op_t;

  // The decision of one op, broadcast in the write-back stage.
  typedef struct packed {
    op_kind_e   kind;
    ent_t       entry;
    set_t       set;
    tag_t       tag;
    logic       hit;
    logic       alloc;
    way_t       way;
    logic       data_read;
    logic       data_merge;
    logic       data_write;
    logic       mem_read;
    logic       mem_write;
    logic       victim_wb;
    tag_t       victim_tag;
    wb_t        wb_slot;
    walk_kind_e walk;
    way_vec_t   walk_remain;
    logic       walk_locked;
  } tag_res_t;

  // ==========================================================================
  // Per-entry view for the response unit
  // ==========================================================================

  typedef struct packed {
    id_t        id;
    logic       half;
    logic [7:0] len;
    resp_t      resp;
  } rsp_info_t;

  // ==========================================================================
  // Syndrome log
  // ==========================================================================

  typedef enum logic [2:0] {
    CAUSE_NONE      = 3'd0,
    CAUSE_FORM      = 3'd1,
    CAUSE_ADDRESS   = 3'd2,
    CAUSE_READ      = 3'd3,
    CAUSE_WRITE     = 3'd4,
    CAUSE_WRITEBACK = 3'd5
  } cause_e;

  typedef struct packed {
    cause_e cause;
    id_t    id;
    part_t  user;
    addr_t  addr;
  } log_entry_t;

  // ==========================================================================
  // Helpers
  // ==========================================================================

  function automatic set_t addr_set(addr_t addr);
    return addr[SET_LSB+:SET_W];
  endfunction

  function automatic tag_t addr_tag(addr_t addr);
    return addr[TAG_LSB+:TAG_W];
  endfunction

  function automatic bank_t set_bank(set_t set);
    return set[BANK_W-1:0];
  endfunction

  function automatic row_t set_row(set_t set);
    return set[SET_W-1:BANK_W];
  endfunction

  // Line address of a tag and set in this slice
  function automatic addr_t line_addr(tag_t tag, set_t set, inst_t inst);
    return {tag, set, inst, {OFFSET_W{1'b0}}};
  endfunction

endpackage
