// ============================================================================
// cghn_slc_data.sv : data array banks, op queues and scheduler
// ============================================================================

module cghn_slc_data
  import cghn_slc_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   tag_res_valid_s3,
    // The array takes the set, way, entry, slot and data ops of a result.
    /* verilator lint_off UNUSEDSIGNAL */
    input  tag_res_t               tag_res_s3,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                   trk_dat_fill_valid,
    input  trk_t                   trk_dat_fill_entry,
    input  set_t                   trk_dat_fill_set,
    input  way_t                   trk_dat_fill_way,
    output logic                   dat_trk_fill_ready,
    output logic       [BANKS-1:0] dat_tag_bank_room,
    output logic                   dat_trk_read_done_valid,
    output trk_t                   dat_trk_read_done_entry,
    output logic                   dat_trk_write_done_valid,
    output trk_t                   dat_trk_write_done_entry,
    output logic                   dat_wb_done_valid,
    output wb_t                    dat_wb_done_slot,
    output logic                   dat_lbf_line_valid,
    output logic                   dat_lbf_line_to_slot,
    output trk_t                   dat_lbf_line_index,
    output logic                   dat_lbf_line_merge,
    output line_data_t             dat_lbf_line_data,
    output trk_t                   dat_lbf_read_entry,
    input  line_data_t             lbf_dat_read_data
);

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam int unsigned QUEUE_DEPTH = 16;
  localparam int unsigned QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned PUSHES = 4;
  localparam int unsigned RAM_DEPTH = ROWS * WAYS;
  localparam int unsigned RAM_ADDR_W = $clog2(RAM_DEPTH);

  // Push ports in queue order
  localparam int unsigned PUSH_VICTIM = 0;
  localparam int unsigned PUSH_READ = 1;
  localparam int unsigned PUSH_WRITE = 2;
  localparam int unsigned PUSH_FILL = 3;

  // Room thresholds, counted after this cycle's result pushes. The tag room
  // is registered, with this cycle's fill counted, to keep the result decode
  // out of the issue path. It covers the ops in s1, s2 and s3 when it is
  // used and the op issued with it, two entries each, and one fill. A fill
  // alone needs its own entry above what s1 and s2 may still bring.
  localparam int unsigned OP_ENTRIES = 2;
  localparam int unsigned ROOM_MIN = 4 * OP_ENTRIES + 1;
  localparam int unsigned FILL_ROOM_MIN = 2 * OP_ENTRIES + 1;

  typedef logic [QUEUE_COUNT_W-1:0] queue_count_t;
  typedef logic [RAM_ADDR_W-1:0] ram_addr_t;
  typedef logic [BANKS-1:0] bank_vec_t;

  typedef enum logic [1:0] {
    DAT_VICTIM = 2'd0,
    DAT_READ   = 2'd1,
    DAT_WRITE  = 2'd2
  } dat_kind_e;

  // One bank op. A victim read names its write-back slot in the low bits of
  // index, every other op a tracker entry.
  typedef struct packed {
    dat_kind_e kind;
    logic      merge;
    row_t      row;
    way_t      way;
    trk_t      index;
  } dat_op_t;

  localparam int unsigned OP_W = $bits(dat_op_t);

  // Enqueue
  bank_t                     res_bank_s3;
  bank_t                     fill_bank;
  logic                      res_victim_s3;
  logic                      res_read_s3;
  logic                      res_write_s3;
  dat_op_t                   push_op        [PUSHES];
  logic         [PUSHES-1:0] bank_push_valid[ BANKS];
  logic         [  OP_W-1:0] push_word      [PUSHES];
  queue_count_t              res_pushes     [ BANKS];
  queue_count_t              queue_count    [ BANKS];
  queue_count_t              queue_used     [ BANKS];
  bank_vec_t                 fill_room;
  logic                      fill_fire;

  // Queue heads
  bank_vec_t                 head_valid;
  logic         [  OP_W-1:0] head_word      [ BANKS];
  dat_op_t                   head_op        [ BANKS];
  bank_vec_t                 head_pop;

  // Scheduler
  bank_vec_t                 write_busy;
  bank_vec_t                 read_req;
  bank_vec_t                 write_req;
  bank_vec_t                 read_gnt;
  bank_vec_t                 write_gnt;
  bank_t                     read_pick;
  bank_t                     write_pick;
  logic                      read_fire;
  logic                      write_fire;
  logic                      read_to_slot;
  logic                      read_merge;
  trk_t                      read_index;
  ram_addr_t                 write_addr;
  trk_t                      write_index;

  // Banks
  bank_vec_t                 ram_en;
  ram_addr_t                 ram_addr       [ BANKS];
  line_data_t                ram_rdata      [ BANKS];

  // Read stage
  logic                      read_valid_q;
  bank_t                     read_bank_q;
  logic                      read_to_slot_q;
  logic                      read_merge_q;
  trk_t                      read_index_q;

  // Write stage
  logic                      write_valid_q;
  bank_t                     write_bank_q;
  ram_addr_t                 write_addr_q;
  trk_t                      write_index_q;

  // ==========================================================================
  // Enqueue
  // ==========================================================================

  // A result queues the victim read first, then the read of a hit or merge,
  // then the write. A merge is both a read and the write behind it.
  assign res_bank_s3   = set_bank(tag_res_s3.set);
  assign fill_bank     = set_bank(trk_dat_fill_set);
  assign res_victim_s3 = tag_res_valid_s3 && tag_res_s3.victim_wb;
  assign res_read_s3   = tag_res_valid_s3 && (tag_res_s3.data_read || tag_res_s3.data_merge);
  assign res_write_s3  = tag_res_valid_s3 && (tag_res_s3.data_write || tag_res_s3.data_merge);

  always_comb begin
    push_op[PUSH_VICTIM]       = '0;
    push_op[PUSH_VICTIM].kind  = DAT_VICTIM;
    push_op[PUSH_VICTIM].row   = set_row(tag_res_s3.set);
    push_op[PUSH_VICTIM].way   = tag_res_s3.way;
    push_op[PUSH_VICTIM].index = trk_t'(tag_res_s3.wb_slot);

    push_op[PUSH_READ]         = '0;
    push_op[PUSH_READ].kind    = DAT_READ;
    push_op[PUSH_READ].merge   = tag_res_s3.data_merge;
    push_op[PUSH_READ].row     = set_row(tag_res_s3.set);
    push_op[PUSH_READ].way     = tag_res_s3.way;
    push_op[PUSH_READ].index   = trk_t'(tag_res_s3.entry);

    push_op[PUSH_WRITE]        = '0;
    push_op[PUSH_WRITE].kind   = DAT_WRITE;
    push_op[PUSH_WRITE].row    = set_row(tag_res_s3.set);
    push_op[PUSH_WRITE].way    = tag_res_s3.way;
    push_op[PUSH_WRITE].index  = trk_t'(tag_res_s3.entry);

    push_op[PUSH_FILL]         = '0;
    push_op[PUSH_FILL].kind    = DAT_WRITE;
    push_op[PUSH_FILL].row     = set_row(trk_dat_fill_set);
    push_op[PUSH_FILL].way     = trk_dat_fill_way;
    push_op[PUSH_FILL].index   = trk_dat_fill_entry;
  end

  for (genvar i = 0; i < PUSHES; i++) begin : g_push_word
    assign push_word[i] = push_op[i];
  end

  // Fills enter the bank queue behind every op queued before them, so a
  // victim read of the way is never passed.
  assign dat_trk_fill_ready = fill_room[fill_bank];
  assign fill_fire          = trk_dat_fill_valid && dat_trk_fill_ready;

  for (genvar b = 0; b < BANKS; b++) begin : g_enqueue
    logic res_here;

    assign res_here = res_bank_s3 == bank_t'(b);

    assign bank_push_valid[b][PUSH_VICTIM] = res_here && res_victim_s3;
    assign bank_push_valid[b][PUSH_READ] = res_here && res_read_s3;
    assign bank_push_valid[b][PUSH_WRITE] = res_here && res_write_s3;
    assign bank_push_valid[b][PUSH_FILL] = fill_fire && (fill_bank == bank_t'(b));

    assign res_pushes[b] = queue_count_t'(bank_push_valid[b][PUSH_VICTIM])
        + queue_count_t'(bank_push_valid[b][PUSH_READ])
        + queue_count_t'(bank_push_valid[b][PUSH_WRITE]);

    // Room
    assign queue_used[b] = queue_count[b] + res_pushes[b];
    assign fill_room[b] = queue_used[b] <= queue_count_t'(QUEUE_DEPTH - FILL_ROOM_MIN);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        dat_tag_bank_room[b] <= 1'b0;
      end else begin
        dat_tag_bank_room[b] <= queue_used[b] + queue_count_t'(bank_push_valid[b][PUSH_FILL])
            <= queue_count_t'(QUEUE_DEPTH - ROOM_MIN);
      end
    end

    cghn_slc_data_queue #(
        .DEPTH (QUEUE_DEPTH),
        .PUSHES(PUSHES),
        .WIDTH (OP_W)
    ) u_queue (
        .clk       (clk),
        .rst_n     (rst_n),
        .push_valid(bank_push_valid[b]),
        .push_data (push_word),
        .pop_valid (head_valid[b]),
        .pop_ready (head_pop[b]),
        .pop_data  (head_word[b]),
        .count     (queue_count[b])
    );

    assign head_op[b] = head_word[b];
  end

  // ==========================================================================
  // Scheduler
  // ==========================================================================

  // One read and one write leave the queues a cycle, each from its own bank.
  // A write is picked a cycle ahead of its array access, so its bank takes no
  // read in that next cycle. A merge write reaches the head only after its
  // read has left, so it reads the line buffer two cycles after the array
  // read at the earliest, once the merged line is in.
  for (genvar b = 0; b < BANKS; b++) begin : g_request
    assign write_busy[b] = write_valid_q && (write_bank_q == bank_t'(b));
    assign read_req[b]   = head_valid[b] && (head_op[b].kind != DAT_WRITE) && !write_busy[b];
    assign write_req[b]  = head_valid[b] && (head_op[b].kind == DAT_WRITE);
  end

  assign read_fire  = read_req != '0;
  assign write_fire = write_req != '0;

  cghn_rr_arb #(
      .N(BANKS)
  ) u_read_arb (
      .clk          (clk),
      .rst_n        (rst_n),
      .arb_req      (read_req),
      .arb_advance  (read_fire),
      .arb_gnt      (read_gnt),
      .arb_gnt_index(read_pick)
  );

  cghn_rr_arb #(
      .N(BANKS)
  ) u_write_arb (
      .clk          (clk),
      .rst_n        (rst_n),
      .arb_req      (write_req),
      .arb_advance  (write_fire),
      .arb_gnt      (write_gnt),
      .arb_gnt_index(write_pick)
  );

  assign head_pop = (read_fire ? read_gnt : '0) | (write_fire ? write_gnt : '0);
  assign read_to_slot = head_op[read_pick].kind == DAT_VICTIM;
  assign read_merge = head_op[read_pick].merge;
  assign read_index = head_op[read_pick].index;
  assign write_addr = {head_op[write_pick].row, head_op[write_pick].way};
  assign write_index = head_op[write_pick].index;

  // ==========================================================================
  // Write stage
  // ==========================================================================

  // The picked write's entry is registered, so the line-buffer read in the
  // next cycle starts from a flop and its data goes straight to the macros.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_valid_q <= 1'b0;
    end else begin
      write_valid_q <= write_fire;
    end
  end

  always_ff @(posedge clk) begin
    if (write_fire) begin
      write_bank_q  <= write_pick;
      write_addr_q  <= write_addr;
      write_index_q <= write_index;
    end
  end

  assign dat_lbf_read_entry       = write_index_q;
  assign dat_trk_write_done_valid = write_valid_q;
  assign dat_trk_write_done_entry = write_index_q;

  // ==========================================================================
  // Banks
  // ==========================================================================

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    assign ram_en[b]   = write_busy[b] || (read_fire && read_gnt[b]);
    assign ram_addr[b] = write_busy[b] ? write_addr_q : {head_op[b].row, head_op[b].way};

    cghn_ram_1p #(
        .DEPTH(RAM_DEPTH),
        .WIDTH(LINE_DATA_W)
    ) u_ram (
        .clk      (clk),
        .rst_n    (rst_n),
        .ram_en   (ram_en[b]),
        .ram_we   (write_busy[b]),
        .ram_addr (ram_addr[b]),
        .ram_wdata(lbf_dat_read_data),
        .ram_rdata(ram_rdata[b])
    );
  end

  // ==========================================================================
  // Read stage
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q <= 1'b0;
    end else begin
      read_valid_q <= read_fire;
    end
  end

  always_ff @(posedge clk) begin
    if (read_fire) begin
      read_bank_q    <= read_pick;
      read_to_slot_q <= read_to_slot;
      read_merge_q   <= read_merge;
      read_index_q   <= read_index;
    end
  end

  assign dat_lbf_line_valid      = read_valid_q;
  assign dat_lbf_line_to_slot    = read_to_slot_q;
  assign dat_lbf_line_index      = read_index_q;
  assign dat_lbf_line_merge      = read_merge_q;
  assign dat_lbf_line_data       = ram_rdata[read_bank_q];

  assign dat_trk_read_done_valid = read_valid_q && !read_to_slot_q;
  assign dat_trk_read_done_entry = read_index_q;
  assign dat_wb_done_valid       = read_valid_q && read_to_slot_q;
  assign dat_wb_done_slot        = wb_t'(read_index_q);

endmodule
