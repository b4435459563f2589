// ============================================================================
// cghn_pkg.sv : shared parameters, widths, flits and unit messages
// ============================================================================

`ifndef CGHN_N_CLUSTERS
`define CGHN_N_CLUSTERS 6
`endif
`ifndef CGHN_SF_SETS
`define CGHN_SF_SETS 2048
`endif
`ifndef CGHN_SF_WAYS
`define CGHN_SF_WAYS 8
`endif
`ifndef CGHN_TRK_DEPTH
`define CGHN_TRK_DEPTH 64
`endif
`ifndef CGHN_LOST_ENTRIES
`define CGHN_LOST_ENTRIES 16
`endif

package cghn_pkg;

  // ==========================================================================
  // Build parameters
  // ==========================================================================

  localparam int N_CLUSTERS = `CGHN_N_CLUSTERS;
  localparam int SF_SETS = `CGHN_SF_SETS;
  localparam int SF_WAYS = `CGHN_SF_WAYS;
  localparam int TRK_DEPTH = `CGHN_TRK_DEPTH;
  localparam int LOST_ENTRIES = `CGHN_LOST_ENTRIES;

  // ==========================================================================
  // Address map
  // ==========================================================================

  // The instance interleave bits sit directly above the line offset, so
  // consecutive lines go to consecutive instances.
  localparam int ADDR_W = 40;
  localparam int OFFSET_W = 6;
  localparam int IL_LSB = 6;
  localparam int IL_W = 2;
  localparam int LINE_W = ADDR_W - OFFSET_W - IL_W;
  localparam int SET_W = $clog2(SF_SETS);
  localparam int BANKS = 4;
  localparam int BANK_W = 2;
  localparam int ROW_W = SET_W - BANK_W;
  localparam int ROWS = SF_SETS / BANKS;
  localparam int TAG_W = LINE_W - SET_W;

  // ==========================================================================
  // Derived widths
  // ==========================================================================

  localparam int CL_W = (N_CLUSTERS > 1) ? $clog2(N_CLUSTERS) : 1;
  localparam int CL_COUNT_W = $clog2(N_CLUSTERS + 1);
  localparam int WAY_W = $clog2(SF_WAYS);
  localparam int TRK_W = $clog2(TRK_DEPTH);
  // At least four internal entries, so that a scrub can be spawned while the
  // previous one still waits for its answers. With fewer, the probe rate
  // falls behind the interval at the small builds. One cluster may hold a
  // quarter of them, or an equal share where that is more, which the probe
  // rate needs at two clusters. A larger share lets a cluster that keeps its
  // SNP credits back delay the other clusters' lookups.
  localparam int INT_DEPTH = (TRK_DEPTH / 8 > 4) ? TRK_DEPTH / 8 : 4;
  localparam int REQ_DEPTH = TRK_DEPTH - INT_DEPTH;
  localparam int INT_QUARTER = (INT_DEPTH / 4 > 1) ? INT_DEPTH / 4 : 1;
  localparam int INT_SHARE = INT_DEPTH / N_CLUSTERS;
  localparam int INT_PER_CL = (INT_SHARE > INT_QUARTER) ? INT_SHARE : INT_QUARTER;
  localparam int TXID_W = 6;
  localparam int DATA_W = 256;
  localparam int BEATS = 2;
  localparam int BEAT_W = 1;
  localparam int AXI_ID_W = TRK_W;
  localparam int AXI_LEN = BEATS - 1;
  localparam int AXI_SIZE = 5;
  localparam int APB_ADDR_W = 12;
  localparam int APB_DATA_W = 32;

  // Credits the home grants on each upstream channel at join
  localparam int REQ_CREDITS = 4;
  localparam int SRSP_CREDITS = 4;
  localparam int WDAT_CREDITS = 4;

  // Largest credit count a cluster may grant on a downstream channel
  localparam int DN_CREDIT_MAX = 15;
  localparam int CREDIT_W = 4;

  // Outstanding memory writes, each with its own AWID
  localparam int WR_TABLE_DEPTH = 8;
  localparam int WR_ID_W = 3;

  // Timeout age, advanced by a tick at one eighth of the timeout
  localparam int AGE_W = 3;
  localparam int TIMEOUT_RESET = 1024;
  localparam int TIMEOUT_W = 16;

  localparam int SYND_FIFO_DEPTH = 16;

  // Lost-line table: entry index, count, the entries a scrub probe leaves
  // free for lookups, and the register field of the selected index
  localparam int LOST_W = $clog2(LOST_ENTRIES);
  localparam int LOST_COUNT_W = $clog2(LOST_ENTRIES + 1);
  localparam int LOST_RESERVE = LOST_ENTRIES / 4;
  localparam int LOST_SELECT_W = 5;

  // ==========================================================================
  // Basic types
  // ==========================================================================

  typedef logic [ADDR_W-1:0] addr_t;
  typedef logic [LINE_W-1:0] line_t;
  typedef logic [SET_W-1:0] set_t;
  typedef logic [ROW_W-1:0] row_t;
  typedef logic [BANK_W-1:0] bank_t;
  typedef logic [TAG_W-1:0] tag_t;
  typedef logic [CL_W-1:0] cl_t;
  typedef logic [N_CLUSTERS-1:0] cl_vec_t;
  typedef logic [WAY_W-1:0] way_t;
  typedef logic [SF_WAYS-1:0] way_vec_t;
  typedef logic [TRK_W-1:0] trk_t;
  typedef logic [TRK_DEPTH-1:0] trk_vec_t;
  typedef logic [TXID_W-1:0] txid_t;
  typedef logic [DATA_W-1:0] data_t;
  typedef logic [BEAT_W-1:0] beat_t;
  typedef logic [IL_W-1:0] inst_t;

  // ==========================================================================
  // Cluster interface opcodes
  // ==========================================================================

  typedef enum logic [3:0] {
    REQ_READ_SHARED   = 4'd0,
    REQ_READ_UNIQUE   = 4'd1,
    REQ_UPGRADE       = 4'd2,
    REQ_WRITE_BACK    = 4'd3,
    REQ_EVICT         = 4'd4,
    REQ_CLEAN_SHARED  = 4'd5,
    REQ_CLEAN_INVALID = 4'd6,
    REQ_MAKE_INVALID  = 4'd7
  } req_op_e;

  typedef enum logic [2:0] {
    SNP_SHARED        = 3'd0,
    SNP_UNIQUE        = 3'd1,
    SNP_INVALID       = 3'd2,
    SNP_CLEAN_SHARED  = 3'd3,
    SNP_CLEAN_INVALID = 3'd4,
    SNP_QUERY         = 3'd5
  } snp_op_e;

  // Snoop response and CompAck share the SRSP channel
  typedef enum logic [1:0] {
    SRSP_SNP_RESP      = 2'd0,
    SRSP_SNP_RESP_DATA = 2'd1,
    SRSP_COMP_ACK      = 2'd2
  } srsp_op_e;

  // Cluster cache state after a snoop, or held when answering a query
  typedef enum logic [2:0] {
    CL_I = 3'd0,
    CL_S = 3'd1,
    CL_E = 3'd2,
    CL_M = 3'd3,
    CL_O = 3'd4
  } cl_state_e;

  // State of the data on WDAT
  typedef enum logic [1:0] {
    WDAT_INVALID = 2'd0,
    WDAT_CLEAN   = 2'd1,
    WDAT_DIRTY   = 2'd2
  } wdat_state_e;

  typedef enum logic [1:0] {
    RSP_COMP     = 2'd0,
    RSP_WR_GRANT = 2'd1,
    RSP_ERROR    = 2'd2
  } rsp_op_e;

  // Granted state in CompData and Comp
  typedef enum logic [1:0] {
    GRANT_I  = 2'd0,
    GRANT_SC = 2'd1,
    GRANT_UC = 2'd2,
    GRANT_UD = 2'd3
  } grant_e;

  typedef enum logic [3:0] {
    ERR_NONE      = 4'd0,
    ERR_PARITY    = 4'd1,
    ERR_OPCODE    = 4'd2,
    ERR_FIELD     = 4'd3,
    ERR_QUARTER   = 4'd4,
    ERR_DUP_ID    = 4'd5,
    ERR_NO_CREDIT = 4'd6,
    ERR_ILLEGAL   = 4'd7,
    ERR_POISON    = 4'd8,
    ERR_MEMORY    = 4'd9,
    ERR_SET_FULL  = 4'd10
  } err_e;

  // ==========================================================================
  // Cluster interface flits
  // ==========================================================================

  // Every header carries even parity: the XOR of all header bits, parity
  // included, is zero. Data beats are not covered.

  typedef struct packed {
    req_op_e op;
    txid_t   txn_id;
    addr_t   addr;
    logic    parity;
  } req_flit_t;

  typedef struct packed {
    srsp_op_e  op;
    trk_t      trk_idx;
    way_t      way;
    cl_state_e state;
    logic      parity;
  } srsp_flit_t;

  typedef struct packed {
    trk_t        trk_idx;
    beat_t       beat;
    wdat_state_e state;
    logic        parity;
    data_t       data;
  } wdat_flit_t;

  typedef struct packed {
    snp_op_e op;
    trk_t    trk_idx;
    way_t    way;
    addr_t   addr;
    logic    parity;
  } snp_flit_t;

  typedef struct packed {
    rsp_op_e op;
    txid_t   txn_id;
    trk_t    trk_idx;
    grant_e  grant;
    err_e    err;
    logic    parity;
  } rsp_flit_t;

  typedef struct packed {
    txid_t  txn_id;
    trk_t   trk_idx;
    beat_t  beat;
    grant_e grant;
    logic   parity;
    data_t  data;
  } dat_flit_t;

  // ==========================================================================
  // Snoop filter entry
  // ==========================================================================

  // UQ or OW with the owner's presence bit clear is the poison encoding.
  typedef enum logic [1:0] {
    SF_INV = 2'd0,
    SF_SC  = 2'd1,
    SF_UQ  = 2'd2,
    SF_OW  = 2'd3
  } sf_state_e;

  typedef struct packed {
    sf_state_e state;
    tag_t      tag;
    cl_vec_t   presence;
    cl_t       owner;
  } sf_entry_t;

  localparam int ENTRY_W = $bits(sf_entry_t);

  typedef sf_entry_t [SF_WAYS-1:0] sf_set_t;

  // ==========================================================================
  // Snoop filter ops
  // ==========================================================================

  // Presence bits a scrub clears, one row per way
  typedef cl_vec_t [SF_WAYS-1:0] scrub_clear_t;

  typedef enum logic [2:0] {
    OP_LOOKUP      = 3'd0,
    OP_UPDATE      = 3'd1,
    OP_SCRUB_PROBE = 3'd2,
    OP_SCRUB_CLEAR = 3'd3,
    OP_FENCE_WALK  = 3'd4
  } sf_op_e;

  // Changes an update op applies to its recorded way. The decide stage clears
  // the bits, then applies the state and owner, then normalizes the entry.
  typedef struct packed {
    cl_vec_t   clear;
    logic      set_state;
    sf_state_e state;
    logic      set_owner;
    cl_t       owner;
    logic      add;
    cl_t       add_cluster;
    logic      poison;
  } sf_update_t;

  typedef struct packed {
    sf_op_e       kind;
    trk_t         trk_idx;
    cl_t          cluster;
    req_op_e      req_op;
    line_t        line;
    way_t         way;
    way_vec_t     pinned;
    sf_update_t   update;
    cl_vec_t      fence_mask;
    scrub_clear_t scrub_clear;
  } sf_op_t;

  // ==========================================================================
  // Decide stage result
  // ==========================================================================

  typedef enum logic [2:0] {
    DEC_GO    = 3'd0,
    DEC_ERROR = 3'd1,
    DEC_PARK  = 3'd2,
    DEC_DONE  = 3'd3,
    DEC_RETRY = 3'd4
  } dec_result_e;

  typedef enum logic [1:0] {
    RESP_DATA  = 2'd0,
    RESP_COMP  = 2'd1,
    RESP_GRANT = 2'd2,
    RESP_NONE  = 2'd3
  } resp_kind_e;

  // What a lookup decided for its transaction. The memory read marked
  // mem_read has already been sent to the memory port by the decide stage.
  typedef struct packed {
    trk_t        trk_idx;
    sf_op_e      kind;
    dec_result_e result;
    err_e        err;
    set_t        set;
    logic        way_valid;
    way_t        way;
    tag_t        tag;
    snp_op_e     snp_op;
    cl_vec_t     snp_targets;
    logic        mem_read;
    logic        mem_read_on_miss;
    logic        wr_pending;
    resp_kind_e  resp;
    grant_e      grant;
    grant_e      grant_if_dirty;
    logic        data_expected;
    cl_t         data_source;
    logic        wb_write;
    logic        owner_present;
    cl_t         owner;
    cl_vec_t     holders;
    sf_state_e   old_state;
    logic        park_internal;
    cl_vec_t     park_quota;
  } sf_decision_t;

  // Back-invalidation of a victim, spawned into an internal tracker entry
  typedef struct packed {
    trk_t      trk_idx;
    line_t     line;
    set_t      set;
    way_t      way;
    cl_vec_t   holders;
    sf_state_e state;
    cl_t       owner;
  } sf_backinv_t;

  // Scrub transaction, spawned into an internal tracker entry
  typedef struct packed {
    trk_t                  trk_idx;
    set_t                  set;
    way_vec_t              query;
    tag_t [SF_WAYS-1:0]    tags;
    cl_vec_t [SF_WAYS-1:0] holders;
  } sf_scrub_t;

  typedef logic [LOST_SELECT_W-1:0] lost_select_t;

  // Line moved into the lost-line table, with the owner it was lost with
  typedef struct packed {
    line_t line;
    cl_t   owner;
  } lost_line_t;

  // Lost-line table entry as software sees it
  typedef struct packed {
    logic       valid;
    lost_line_t lost;
  } lost_entry_t;

  typedef struct packed {
    logic [LOST_COUNT_W-1:0] count;
    logic                    full;
    logic                    filter;
  } lost_status_t;

  // ==========================================================================
  // Tracker and unit messages
  // ==========================================================================

  // Request at the head of a cluster's request FIFO
  typedef struct packed {
    req_op_e op;
    txid_t   txn_id;
    line_t   line;
  } ing_req_t;

  // Error response for a request refused at the ingress, with the line of
  // its syndrome entry
  typedef struct packed {
    cl_t   cluster;
    txid_t txn_id;
    err_e  err;
    line_t line;
  } ing_err_t;

  // Snoop response routed from a cluster's SRSP channel
  typedef struct packed {
    srsp_op_e  op;
    trk_t      trk_idx;
    way_t      way;
    cl_state_e state;
  } srsp_msg_t;

  // Write data arrival, reported once both beats are in the data buffer
  typedef struct packed {
    trk_t        trk_idx;
    wdat_state_e state;
  } wdat_msg_t;

  // Snoop request to the snoop engine
  typedef struct packed {
    trk_t    trk_idx;
    way_t    way;
    snp_op_e op;
    line_t   line;
    cl_vec_t targets;
  } snp_req_t;

  // Snoop result, one per request once every target has answered or timed out
  typedef struct packed {
    trk_t    trk_idx;
    way_t    way;
    cl_vec_t invalid;
    cl_vec_t kept;
    cl_vec_t timed_out;
    logic    data;
    cl_t     data_source;
    logic    bad;
  } snp_result_t;

  // Response request to the response return unit
  typedef struct packed {
    cl_t        cluster;
    resp_kind_e kind;
    logic       error;
    err_e       err;
    txid_t      txn_id;
    trk_t       trk_idx;
    grant_e     grant;
    logic       final_resp;
  } rsp_req_t;

  // Memory read and write requests
  typedef struct packed {
    trk_t  trk_idx;
    line_t line;
  } mem_req_t;

  // Memory write request, with the cluster that sent the data
  typedef struct packed {
    trk_t  trk_idx;
    cl_t   cluster;
    line_t line;
  } mem_wr_t;

  typedef struct packed {
    trk_t trk_idx;
    logic error;
  } mem_rd_done_t;

  typedef struct packed {
    line_t line;
    logic  error;
  } mem_bresp_t;

  // Data buffer read port request and return
  typedef struct packed {
    trk_t  trk_idx;
    beat_t beat;
  } dbuf_rd_t;

  // Data buffer write port
  typedef struct packed {
    trk_t  trk_idx;
    beat_t beat;
    data_t data;
  } dbuf_wr_t;

  // Flush: completes once no write to the line is outstanding
  typedef struct packed {
    trk_t trk_idx;
    logic error;
  } mem_flush_done_t;

  // Fence or leave walk op for one set. A leave clears owned lines, a
  // fence poisons them.
  typedef struct packed {
    set_t    set;
    cl_vec_t fence_mask;
    logic    poison;
  } fence_walk_t;

  // Scrub update op, clears every bit whose holder answered invalid
  typedef struct packed {
    trk_t         trk_idx;
    set_t         set;
    scrub_clear_t clear;
  } scrub_update_t;

  // Per-cluster coherency and fence status
  typedef enum logic [2:0] {
    COH_RESET_FENCED = 3'd0,
    COH_IDLE         = 3'd1,
    COH_JOINED       = 3'd2,
    COH_LEAVING      = 3'd3,
    COH_FENCED       = 3'd4
  } coh_state_e;

  // ==========================================================================
  // Syndrome log
  // ==========================================================================

  typedef enum logic [3:0] {
    SYN_INGRESS      = 4'd0,
    SYN_ILLEGAL      = 4'd1,
    SYN_SET_FULL     = 4'd2,
    SYN_BAD_SRSP     = 4'd3,
    SYN_BAD_WDAT     = 4'd4,
    SYN_BAD_COMP_ACK = 4'd5,
    SYN_TIMEOUT      = 4'd6,
    SYN_FENCE        = 4'd7,
    SYN_POISON       = 4'd8,
    SYN_MEM_READ     = 4'd9,
    SYN_MEM_WRITE    = 4'd10
  } synd_src_e;

  // Logged as two 32-bit words: word 0 holds source, error, cluster and
  // identifier, word 1 the line number.
  typedef struct packed {
    synd_src_e   src;
    err_e        err;
    logic [3:0]  cluster;
    logic [11:0] ident;
    logic [7:0]  rsvd;
    logic [31:0] line;
  } synd_t;

  localparam int SYND_SOURCES = 6;

  // ==========================================================================
  // Helpers
  // ==========================================================================

  function automatic line_t addr_to_line(addr_t addr);
    return addr[ADDR_W-1:OFFSET_W+IL_W];
  endfunction

  function automatic addr_t line_to_addr(line_t line, inst_t inst);
    return {line, inst, {OFFSET_W{1'b0}}};
  endfunction

  function automatic set_t line_set(line_t line);
    return line[SET_W-1:0];
  endfunction

  function automatic tag_t line_tag(line_t line);
    return line[LINE_W-1:SET_W];
  endfunction

  function automatic bank_t set_bank(set_t set);
    return set[BANK_W-1:0];
  endfunction

  function automatic row_t set_row(set_t set);
    return set[SET_W-1:BANK_W];
  endfunction

  function automatic cl_vec_t cl_onehot(cl_t cluster);
    return cl_vec_t'(1) << cluster;
  endfunction

  // A cluster number past the last cluster reads 0, where an index gives x.
  function automatic logic cl_bit(cl_vec_t vec, cl_t cluster);
    return (vec & cl_onehot(cluster)) != '0;
  endfunction

endpackage
