// ============================================================================
// cghn_slc_data_chk.sv : assertions for the data array
// ============================================================================

module cghn_slc_data_chk
  import cghn_slc_pkg::*;
#(
    parameter int unsigned QUEUE_DEPTH = 16,
    parameter int unsigned PUSHES      = 4
) (
    input logic                                 clk,
    input logic                                 rst_n,
    input logic                                 tag_res_valid_s3,
    // The checker reads the set, way and data ops of a result.
    /* verilator lint_off UNUSEDSIGNAL */
    input tag_res_t                             tag_res_s3,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                 trk_dat_fill_valid,
    input trk_t                                 trk_dat_fill_entry,
    input set_t                                 trk_dat_fill_set,
    input way_t                                 trk_dat_fill_way,
    input logic                                 dat_trk_fill_ready,
    input logic     [                BANKS-1:0] dat_tag_bank_room,
    input logic                                 dat_trk_read_done_valid,
    input logic                                 dat_trk_write_done_valid,
    input logic                                 dat_wb_done_valid,
    input logic                                 dat_lbf_line_valid,
    input logic                                 dat_lbf_line_to_slot,
    input trk_t                                 dat_lbf_line_index,
    input trk_t                                 dat_lbf_read_entry,
    input logic     [               PUSHES-1:0] bank_push_valid         [BANKS],
    input logic     [$clog2(QUEUE_DEPTH+1)-1:0] queue_count             [BANKS],
    input logic     [                BANKS-1:0] head_valid,
    input logic     [                BANKS-1:0] head_pop,
    input logic     [                BANKS-1:0] read_gnt,
    input logic                                 read_fire,
    input logic                                 read_to_slot,
    input logic     [                BANKS-1:0] write_gnt,
    input logic                                 write_fire,
    input logic     [                BANKS-1:0] write_busy,
    input logic     [                BANKS-1:0] ram_en,
    input logic     [          ROW_W+WAY_W-1:0] ram_addr                [BANKS],
    input bank_t                                read_pick,
    input logic                                 write_valid_q,
    input bank_t                                write_bank_q,
    input logic     [          ROW_W+WAY_W-1:0] write_addr_q
);

  // The disable iff samples the asynchronous reset, not a flop input.
  /* verilator lint_off SYNCASYNCNET */

  localparam int unsigned COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned LOC_W = BANK_W + ROW_W + WAY_W;

  typedef logic [LOC_W-1:0] loc_t;

  // Victim order shadow
  typedef struct {
    loc_t        loc;
    int unsigned victims;
  } write_mark_t;

  int unsigned               victims_queued   [loc_t];
  int unsigned               victims_read     [loc_t];
  write_mark_t               write_marks      [BANKS] [$];
  logic                      write_order_ok;
  logic                      write_mark_found;

  logic        [        1:0] res_ops;
  logic        [COUNT_W-1:0] bank_pushes      [BANKS];
  logic        [  BANKS-1:0] bank_overflow;
  logic                      fill_fire;
  loc_t                      res_loc;
  loc_t                      fill_loc;
  loc_t                      read_loc;
  loc_t                      write_loc;

  assign res_ops = 2'(tag_res_s3.victim_wb) + 2'(tag_res_s3.data_read || tag_res_s3.data_merge)
      + 2'(tag_res_s3.data_write || tag_res_s3.data_merge);
  assign fill_fire = trk_dat_fill_valid && dat_trk_fill_ready;
  assign res_loc = {set_bank(tag_res_s3.set), set_row(tag_res_s3.set), tag_res_s3.way};
  assign fill_loc = {set_bank(trk_dat_fill_set), set_row(trk_dat_fill_set), trk_dat_fill_way};
  assign read_loc = {read_pick, ram_addr[read_pick]};
  assign write_loc = {write_bank_q, write_addr_q};

  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      bank_pushes[b] = '0;
      for (int i = 0; i < PUSHES; i++) begin
        bank_pushes[b] = bank_pushes[b] + COUNT_W'(bank_push_valid[b][i]);
      end
      bank_overflow[b] = (32'(queue_count[b]) + 32'(bank_pushes[b])) > QUEUE_DEPTH;
    end
  end

  // ==========================================================================
  // Victim order shadow
  // ==========================================================================

  // Every write remembers how many victim reads of its place were queued
  // before it, and finds at least that many done when it reaches the array.
  always_comb begin
    write_order_ok   = 1'b1;
    write_mark_found = 1'b1;
    if (write_valid_q) begin
      if (write_marks[write_bank_q].size() == 0) begin
        write_mark_found = 1'b0;
      end else if (write_marks[write_bank_q][0].loc != write_loc) begin
        write_mark_found = 1'b0;
      end else if (victims_read.exists(write_loc)) begin
        write_order_ok = victims_read[write_loc] >= write_marks[write_bank_q][0].victims;
      end else begin
        write_order_ok = write_marks[write_bank_q][0].victims == 0;
      end
    end
  end

  // Shadow queues are updated in order within the edge, so blocking
  // assignments are used here.
  /* verilator lint_off BLKSEQ */
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      victims_queued.delete();
      victims_read.delete();
      for (int b = 0; b < BANKS; b++) begin
        write_marks[b].delete();
      end
    end else begin
      int unsigned queued;
      write_mark_t mark;
      if (write_valid_q && (write_marks[write_bank_q].size() != 0)) begin
        void'(write_marks[write_bank_q].pop_front());
      end
      if (read_fire && read_to_slot) begin
        victims_read[read_loc] = victims_read.exists(read_loc) ? victims_read[read_loc] + 1 : 1;
      end
      queued = victims_queued.exists(res_loc) ? victims_queued[res_loc] : 0;
      if (tag_res_valid_s3 && tag_res_s3.victim_wb) begin
        queued = queued + 1;
        victims_queued[res_loc] = queued;
      end
      if (tag_res_valid_s3 && (tag_res_s3.data_write || tag_res_s3.data_merge)) begin
        mark.loc     = res_loc;
        mark.victims = queued;
        write_marks[set_bank(tag_res_s3.set)].push_back(mark);
      end
      if (fill_fire) begin
        mark.loc     = fill_loc;
        mark.victims = victims_queued.exists(fill_loc) ? victims_queued[fill_loc] : 0;
        write_marks[set_bank(trk_dat_fill_set)].push_back(mark);
      end
    end
  end
  /* verilator lint_on BLKSEQ */

  // ==========================================================================
  // Control known
  // ==========================================================================

  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        tag_res_valid_s3,
        trk_dat_fill_valid,
        dat_trk_fill_ready,
        dat_tag_bank_room,
        dat_trk_read_done_valid,
        dat_trk_write_done_valid,
        dat_wb_done_valid,
        dat_lbf_line_valid,
        head_pop,
        ram_en
      }
  ))
  else $error("cghn_slc_data: unknown control");

  // ==========================================================================
  // Inputs
  // ==========================================================================

  // The room rule counts two queue entries for each op.
  assert property (@(posedge clk) disable iff (!rst_n) tag_res_valid_s3 |-> res_ops <= 2'd2)
  else $error("cghn_slc_data: result with more than two data ops");

  assert property (@(posedge clk) disable iff (!rst_n)
    trk_dat_fill_valid && !dat_trk_fill_ready |=> trk_dat_fill_valid && $stable(
      {trk_dat_fill_entry, trk_dat_fill_set, trk_dat_fill_way}
  ))
  else $error("cghn_slc_data: fill dropped or changed while stalled");

  // ==========================================================================
  // Queues
  // ==========================================================================

  assert property (@(posedge clk) disable iff (!rst_n) bank_overflow == '0)
  else $error("cghn_slc_data: bank queue overflow");

  assert property (@(posedge clk) disable iff (!rst_n) (head_pop & ~head_valid) == '0)
  else $error("cghn_slc_data: pop of an empty bank queue");

  // ==========================================================================
  // Scheduler
  // ==========================================================================

  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(read_gnt) && $onehot0(write_gnt))
  else $error("cghn_slc_data: more than one line read or line write");

  assert property (@(posedge clk) disable iff (!rst_n)
    read_fire && write_fire |-> (read_gnt & write_gnt) == '0)
  else $error("cghn_slc_data: two ops from one bank queue");

  assert property (@(posedge clk) disable iff (!rst_n) (write_busy & (read_fire ? read_gnt : '0)) == '0)
  else $error("cghn_slc_data: read and write of one bank in one cycle");

  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(write_busy))
  else $error("cghn_slc_data: two bank writes in one cycle");

  // A line read of an entry into the buffer and a line write from it in one
  // cycle would write the array with the old line.
  assert property (@(posedge clk) disable iff (!rst_n)
    write_valid_q && dat_lbf_line_valid && !dat_lbf_line_to_slot |->
        dat_lbf_line_index != dat_lbf_read_entry)
  else $error("cghn_slc_data: array write from an entry still taking its read");

  assert property (@(posedge clk) disable iff (!rst_n) write_valid_q |-> write_mark_found)
  else $error("cghn_slc_data: array write out of bank order");

  assert property (@(posedge clk) disable iff (!rst_n) write_valid_q |-> write_order_ok)
  else $error("cghn_slc_data: array write ahead of a victim read of its way");

endmodule
