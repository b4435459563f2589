// ============================================================================
// cghn_mem_r.sv : read data into the buffer and read completion
// ============================================================================

module cghn_mem_r
  import cghn_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        ar_r_issue_valid,
    input  mem_req_t                    ar_r_issue,
    input  logic                        axi_hn_rvalid,
    output logic                        hn_axi_rready,
    input  logic         [AXI_ID_W-1:0] axi_hn_rid,
    input  data_t                       axi_hn_rdata,
    input  logic         [         1:0] axi_hn_rresp,
    input  logic                        axi_hn_rlast,
    output logic                        mem_dbuf_wr_valid,
    output dbuf_wr_t                    mem_dbuf_wr,
    input  logic                        dbuf_mem_wr_ready,
    output logic                        mem_trk_rd_done_valid,
    output mem_rd_done_t                mem_trk_rd_done,
    output logic                        r_synd_valid,
    output synd_t                       r_synd,
    input  logic                        r_synd_take
);

  localparam int SKID_DEPTH = 2;
  localparam logic [1:0] AXI_RESP_OKAY = 2'b00;

  typedef struct packed {
    trk_t       id;
    logic [1:0] resp;
    logic       last;
    data_t      data;
  } r_beat_t;

  logic                                    head_valid;
  r_beat_t                                 head;
  r_beat_t                                 beat_in;
  // Skid occupancy count not needed
  /* verilator lint_off UNUSEDSIGNAL */
  (* unused *)logic         [$clog2(SKID_DEPTH+1)-1:0] skid_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                    head_pop;
  logic                                    beat_error;
  logic                                    line_error;
  logic                                    head_needs_synd;
  trk_vec_t                                error_q;
  logic                                    done_valid_q;
  mem_rd_done_t                            done_q;
  logic                                    synd_valid_q;
  logic                                    synd_line_load_q;
  synd_t                                   synd_q;
  line_t                                   line_rdata;

  // ==========================================================================
  // R skid
  // ==========================================================================

  // The skid registers rready, so no path runs from rvalid through the
  // buffer arbiter back to rready.
  assign beat_in.id   = trk_t'(axi_hn_rid);
  assign beat_in.resp = axi_hn_rresp;
  assign beat_in.last = axi_hn_rlast;
  assign beat_in.data = axi_hn_rdata;

  cghn_fifo #(
      .DEPTH(SKID_DEPTH),
      .WIDTH($bits(r_beat_t))
  ) u_skid (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(axi_hn_rvalid),
      .push_ready(hn_axi_rready),
      .push_data (beat_in),
      .pop_valid (head_valid),
      .pop_ready (head_pop),
      .pop_data  (head),
      .count     (skid_count)
  );

  // ==========================================================================
  // Buffer write
  // ==========================================================================

  // The last beat of a failed read waits for the syndrome register.
  assign beat_error = head.resp != AXI_RESP_OKAY;
  assign line_error = beat_error || error_q[head.id];
  assign head_needs_synd = head.last && line_error;

  assign mem_dbuf_wr_valid = head_valid && !(head_needs_synd && (synd_valid_q || synd_line_load_q));
  assign mem_dbuf_wr.trk_idx = head.id;
  assign mem_dbuf_wr.beat = beat_t'(head.last);
  assign mem_dbuf_wr.data = head.data;
  assign head_pop = mem_dbuf_wr_valid && dbuf_mem_wr_ready;

  // Error of the first beat, per read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_q <= '0;
    end else if (head_pop) begin
      error_q[head.id] <= !head.last && beat_error;
    end
  end

  // ==========================================================================
  // Completion
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_valid_q <= 1'b0;
    end else begin
      done_valid_q <= head_pop && head.last;
    end
  end

  always_ff @(posedge clk) begin
    if (head_pop && head.last) begin
      done_q.trk_idx <= head.id;
      done_q.error   <= line_error;
    end
  end

  assign mem_trk_rd_done_valid = done_valid_q;
  assign mem_trk_rd_done       = done_q;

  // ==========================================================================
  // Syndrome
  // ==========================================================================

  // Line of each read, written when the read enters the AR register. A read
  // keeps its tracker index until its last beat, so the entry is still valid
  // when that beat fails.
  cghn_ram_1r1w #(
      .DEPTH(TRK_DEPTH),
      .WIDTH($bits(line_t))
  ) u_line (
      .clk      (clk),
      .rst_n    (rst_n),
      .ram_we   (ar_r_issue_valid),
      .ram_waddr(ar_r_issue.trk_idx),
      .ram_wdata(ar_r_issue.line),
      .ram_re   (head_pop && head_needs_synd),
      .ram_raddr(head.id),
      .ram_rdata(line_rdata)
  );

  // The entry waits one cycle for its line from the table.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      synd_line_load_q <= 1'b0;
      synd_valid_q     <= 1'b0;
    end else begin
      synd_line_load_q <= head_pop && head_needs_synd;
      if (synd_line_load_q || r_synd_take) begin
        synd_valid_q <= synd_line_load_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (head_pop && head_needs_synd) begin
      synd_q.src     <= SYN_MEM_READ;
      synd_q.err     <= ERR_MEMORY;
      synd_q.cluster <= '0;
      synd_q.ident   <= 12'(head.id);
      synd_q.rsvd    <= '0;
    end
    if (synd_line_load_q) begin
      synd_q.line <= 32'(line_rdata);
    end
  end

  assign r_synd_valid = synd_valid_q;
  assign r_synd       = synd_q;

endmodule
