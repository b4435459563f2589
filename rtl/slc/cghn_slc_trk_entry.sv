// ============================================================================
// cghn_slc_trk_entry.sv : one request entry of the slice tracker
// ============================================================================

module cghn_slc_trk_entry
  import cghn_slc_pkg::*;
#(
    parameter int unsigned ENTRY_INDEX = 0
) (
    input  logic                   clk,
    input  logic                   rst_n,
    // Admission and chains
    input  logic                   admit,
    input  adm_req_t               admit_req,
    input  logic                   admit_line_wait,
    input  trk_t                   admit_line_pred,
    input  logic                   admit_id_wait,
    input  trk_t                   admit_id_pred,
    input  logic                   admit_walk_hold,
    input  logic                   walk_hold_valid,
    input  logic                   line_link,
    input  logic                   id_link,
    input  logic                   retire_valid,
    input  trk_t                   retire_index,
    input  logic                   retire_this,
    // Events, each decoded for this entry
    input  logic                   wdone_hit,
    input  logic                   wdone_full,
    input  logic       [BANKS-1:0] tag_bank_free,
    input  logic                   op_take,
    input  logic                   res_request_hit,
    input  logic                   res_fail_hit,
    input  logic                   res_hit,
    input  logic                   res_alloc,
    input  way_t                   res_way,
    input  logic                   read_done_hit,
    input  logic                   write_done_hit,
    input  logic                   mem_rdone_hit,
    input  logic                   mem_rdone_error,
    input  logic                   mem_bdone_hit,
    input  logic                   mem_bdone_error,
    input  logic                   rsp_rdone_hit,
    input  logic                   rsp_bdone_hit,
    input  logic                   rsp_trk_rdone_valid,
    input  trk_t                   rsp_trk_rdone_entry,
    input  logic                   rsp_trk_bdone_valid,
    input  trk_t                   rsp_trk_bdone_entry,
    input  logic                   fill_take,
    input  logic                   log_take,
    // Status
    output logic                   entry_live,
    output logic                   entry_refused,
    output logic                   entry_write,
    output id_t                    entry_id,
    output set_t                   entry_set,
    output tag_t                   entry_tag,
    output logic                   entry_line_tail,
    output logic                   entry_line_wait,
    output trk_t                   entry_line_pred,
    output logic                   entry_id_tail,
    output logic                   entry_id_wait,
    output trk_t                   entry_id_pred,
    output logic                   entry_issued,
    output logic                   entry_fail_issued,
    output logic                   entry_rsp_sent,
    output logic                   entry_lock,
    output way_t                   entry_way,
    // Requests
    output logic                   op_want,
    output tag_op_t                op_payload,
    output logic                   rsp_rvalid,
    output logic                   rsp_bvalid,
    output rsp_info_t              rsp_info,
    output logic                   fill_want,
    output logic                   log_want,
    output log_entry_t             log_payload,
    output logic                   retire_want
);

  localparam int LINE_W = ADDR_W - OFFSET_W;

  // ==========================================================================
  // Entry state
  // ==========================================================================

  typedef struct packed {
    logic              live;
    logic              write;
    logic              refused;
    resp_t             resp;
    id_t               id;
    logic [LINE_W-1:0] line;
    logic              half;
    logic [7:0]        len;
    part_t             user;
    logic              alloc_hint;
    logic              line_tail;
    logic              line_wait;
    trk_t              line_pred;
    logic              id_tail;
    logic              id_wait;
    trk_t              id_pred;
    logic              wdone;
    logic              full;
    logic              issued;
    logic              alloc;
    logic              lock;
    way_t              way;
    logic              rsp_ready;
    logic              rsp_sent;
    logic              fill_pend;
    logic              fill_wait;
    logic              fail_pend;
    logic              fail_wait;
    logic              fail_issued;
    logic              log_pend;
    logic              walk_hold;
  } entry_t;

  entry_t entry_q;
  entry_t entry_d;
  addr_t  entry_addr;
  logic   line_wake;
  logic   id_wake;
  logic   request_ready;

  assign entry_addr = {entry_q.line, {OFFSET_W{1'b0}}};

  // ==========================================================================
  // Chain wake-up
  // ==========================================================================

  assign line_wake = entry_q.line_wait && retire_valid && (retire_index == entry_q.line_pred);
  assign id_wake = entry_q.id_wait && (entry_q.write
      ? (rsp_trk_bdone_valid && (rsp_trk_bdone_entry == entry_q.id_pred))
      : (rsp_trk_rdone_valid && (rsp_trk_rdone_entry == entry_q.id_pred)));

  // ==========================================================================
  // Next state
  // ==========================================================================

  always_comb begin
    entry_d = entry_q;

    // New request
    if (admit) begin
      entry_d            = '0;
      entry_d.live       = 1'b1;
      entry_d.write      = admit_req.write;
      entry_d.refused    = admit_req.err != AXI_OKAY;
      entry_d.resp       = admit_req.err;
      entry_d.id         = admit_req.id;
      entry_d.line       = admit_req.addr[ADDR_W-1:OFFSET_W];
      entry_d.half       = admit_req.addr[OFFSET_W-1];
      entry_d.len        = admit_req.len;
      entry_d.user       = admit_req.user;
      entry_d.alloc_hint = admit_req.alloc_hint;
      entry_d.line_tail  = admit_req.err == AXI_OKAY;
      entry_d.line_wait  = admit_line_wait;
      entry_d.line_pred  = admit_line_pred;
      entry_d.id_tail    = 1'b1;
      entry_d.id_wait    = admit_id_wait;
      entry_d.id_pred    = admit_id_pred;
      entry_d.walk_hold  = admit_walk_hold;
      // A refused read has its error response at once.
      entry_d.rsp_ready  = !admit_req.write && (admit_req.err != AXI_OKAY);
    end

    // Chains
    if (line_link) begin
      entry_d.line_tail = 1'b0;
    end
    if (id_link) begin
      entry_d.id_tail = 1'b0;
    end
    if (line_wake) begin
      entry_d.line_wait = 1'b0;
    end
    if (id_wake) begin
      entry_d.id_wait = 1'b0;
    end
    if (!walk_hold_valid) begin
      entry_d.walk_hold = 1'b0;
    end

    // Write data complete. The last beat may be taken in the admission
    // cycle, so this follows the admission above.
    if (wdone_hit) begin
      entry_d.wdone = 1'b1;
      entry_d.full  = wdone_full;
      if (entry_d.refused) begin
        entry_d.rsp_ready = 1'b1;
      end
    end

    // Tag ops
    if (op_take) begin
      if (entry_q.fail_pend) begin
        entry_d.fail_pend   = 1'b0;
        entry_d.fail_wait   = 1'b1;
        entry_d.fail_issued = 1'b1;
      end else begin
        entry_d.issued = 1'b1;
      end
    end
    if (res_request_hit) begin
      entry_d.alloc = res_alloc;
      entry_d.lock  = res_hit || res_alloc;
      entry_d.way   = res_way;
    end
    if (res_fail_hit) begin
      entry_d.fail_wait = 1'b0;
    end

    // Data array
    if (read_done_hit && !entry_q.write) begin
      entry_d.rsp_ready = 1'b1;
      entry_d.resp      = AXI_OKAY;
    end
    if (write_done_hit) begin
      if (entry_q.write) begin
        entry_d.rsp_ready = 1'b1;
        entry_d.resp      = AXI_OKAY;
      end else begin
        entry_d.fill_wait = 1'b0;
      end
    end

    // Memory port. A failed fill keeps its lock and its place at the head of
    // the line until its invalidate has passed the decide stage.
    if (mem_rdone_hit) begin
      entry_d.rsp_ready = 1'b1;
      entry_d.resp      = mem_rdone_error ? AXI_SLVERR : AXI_OKAY;
      entry_d.log_pend  = mem_rdone_error;
      entry_d.fill_pend = entry_q.alloc && !mem_rdone_error;
      entry_d.fail_pend = entry_q.alloc && mem_rdone_error;
    end
    if (mem_bdone_hit) begin
      entry_d.rsp_ready = 1'b1;
      entry_d.resp      = mem_bdone_error ? AXI_SLVERR : AXI_OKAY;
      entry_d.log_pend  = mem_bdone_error;
    end
    if (fill_take) begin
      entry_d.fill_pend = 1'b0;
      entry_d.fill_wait = 1'b1;
    end

    // Response and log
    if (rsp_rdone_hit || rsp_bdone_hit) begin
      entry_d.rsp_sent = 1'b1;
    end
    if (log_take) begin
      entry_d.log_pend = 1'b0;
    end

    if (retire_this) begin
      entry_d = '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_q <= '0;
    end else begin
      entry_q <= entry_d;
    end
  end

  // ==========================================================================
  // Tag op
  // ==========================================================================

  assign request_ready = !entry_q.refused && !entry_q.issued && !entry_q.line_wait
      && !entry_q.walk_hold && (!entry_q.write || entry_q.wdone);
  assign op_want = entry_q.live && (request_ready || entry_q.fail_pend) && tag_bank_free[set_bank(
      addr_set(entry_addr)
  )];

  always_comb begin
    op_payload            = '0;
    op_payload.entry      = ent_t'(ENTRY_INDEX);
    op_payload.set        = addr_set(entry_addr);
    op_payload.tag        = addr_tag(entry_addr);
    op_payload.user       = entry_q.user;
    op_payload.alloc_hint = entry_q.alloc_hint;
    op_payload.walk       = WALK_NONE;
    if (entry_q.fail_pend) begin
      op_payload.kind = OP_FILL_FAIL;
      op_payload.way  = entry_q.way;
    end else if (!entry_q.write) begin
      op_payload.kind = OP_READ;
    end else if (entry_q.full) begin
      op_payload.kind = OP_WRITE_FULL;
    end else begin
      op_payload.kind = OP_WRITE_PART;
    end
  end

  // ==========================================================================
  // Response, fill and log
  // ==========================================================================

  assign rsp_rvalid = entry_q.live && !entry_q.write && entry_q.rsp_ready && !entry_q.id_wait
      && !entry_q.rsp_sent;
  assign rsp_bvalid = entry_q.live && entry_q.write && entry_q.rsp_ready && !entry_q.id_wait
      && !entry_q.rsp_sent;

  assign rsp_info = '{id: entry_q.id, half: entry_q.half, len: entry_q.len, resp: entry_q.resp};

  assign fill_want = entry_q.fill_pend;
  assign log_want = entry_q.log_pend;
  assign log_payload = '{
          cause: entry_q.write ? CAUSE_WRITE : CAUSE_READ,
          id: entry_q.id,
          user: entry_q.user,
          addr: entry_addr
      };

  assign retire_want = entry_q.live && entry_q.rsp_sent && !entry_q.fill_pend
      && !entry_q.fill_wait && !entry_q.fail_pend && !entry_q.fail_wait && !entry_q.log_pend;

  // ==========================================================================
  // Status
  // ==========================================================================

  assign entry_live = entry_q.live;
  assign entry_refused = entry_q.refused;
  assign entry_write = entry_q.write;
  assign entry_id = entry_q.id;
  assign entry_set = addr_set(entry_addr);
  assign entry_tag = addr_tag(entry_addr);
  assign entry_line_tail = entry_q.line_tail;
  assign entry_line_wait = entry_q.line_wait;
  assign entry_line_pred = entry_q.line_pred;
  assign entry_id_tail = entry_q.id_tail;
  assign entry_id_wait = entry_q.id_wait;
  assign entry_id_pred = entry_q.id_pred;
  assign entry_issued = entry_q.issued;
  assign entry_fail_issued = entry_q.fail_issued;
  assign entry_rsp_sent = entry_q.rsp_sent;
  assign entry_lock = entry_q.lock;
  assign entry_way = entry_q.way;

endmodule
