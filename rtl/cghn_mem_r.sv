// ============================================================================
// cghn_mem_r.sv : read data into the buffer and read completion
// ============================================================================

module cghn_mem_r
  import cghn_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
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
    output mem_rd_done_t                mem_trk_rd_done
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
  trk_vec_t                                error_q;
  logic                                    done_valid_q;
  mem_rd_done_t                            done_q;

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

  assign beat_error = head.resp != AXI_RESP_OKAY;
  assign line_error = beat_error || error_q[head.id];

  assign mem_dbuf_wr_valid = head_valid;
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

endmodule
