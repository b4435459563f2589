// ============================================================================
// cghn_mem_b.sv : write responses, table release and write errors
// ============================================================================

module cghn_mem_b
  import cghn_pkg::*;
(
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 axi_hn_bvalid,
    output logic                 hn_axi_bready,
    // AWID sets only the table index bits, so BID carries no others.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic  [AXI_ID_W-1:0] axi_hn_bid,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic  [         1:0] axi_hn_bresp,
    input  line_t                table_line               [WR_TABLE_DEPTH],
    input  trk_t                 table_trk                [WR_TABLE_DEPTH],
    input  cl_t                  table_cluster            [WR_TABLE_DEPTH],
    output logic                 b_free_valid,
    output logic  [ WR_ID_W-1:0] b_free_id,
    output logic                 b_free_error,
    output logic                 b_synd_valid,
    output synd_t                b_synd,
    input  logic                 b_synd_take,
    output logic                 mem_reg_bresp_error_event
);

  localparam int SKID_DEPTH = 2;
  localparam logic [1:0] AXI_RESP_OKAY = 2'b00;

  typedef logic [WR_ID_W-1:0] wr_id_t;

  typedef struct packed {
    wr_id_t     id;
    logic [1:0] resp;
  } b_resp_t;

  b_resp_t                            resp_in;
  logic                               head_valid;
  b_resp_t                            head;
  logic                               head_error;
  logic                               head_pop;
  // Skid occupancy count not needed
  /* verilator lint_off UNUSEDSIGNAL */
  (* unused *)logic    [$clog2(SKID_DEPTH+1)-1:0] skid_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                               event_q;
  logic                               synd_valid_q;
  synd_t                              synd_q;

  // ==========================================================================
  // B skid
  // ==========================================================================

  // Only the table index bits of BID are kept; AWID never sets the others.
  assign resp_in.id   = wr_id_t'(axi_hn_bid);
  assign resp_in.resp = axi_hn_bresp;

  cghn_fifo #(
      .DEPTH(SKID_DEPTH),
      .WIDTH($bits(b_resp_t))
  ) u_skid (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(axi_hn_bvalid),
      .push_ready(hn_axi_bready),
      .push_data (resp_in),
      .pop_valid (head_valid),
      .pop_ready (head_pop),
      .pop_data  (head),
      .count     (skid_count)
  );

  // ==========================================================================
  // Release
  // ==========================================================================

  // A failed write waits for the syndrome register before it leaves.
  assign head_error   = head.resp != AXI_RESP_OKAY;
  assign head_pop     = head_valid && !(head_error && synd_valid_q);
  assign b_free_valid = head_pop;
  assign b_free_id    = head.id;
  assign b_free_error = head_error;

  // ==========================================================================
  // Errors
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_q <= 1'b0;
    end else begin
      event_q <= head_pop && head_error;
    end
  end

  assign mem_reg_bresp_error_event = event_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      synd_valid_q <= 1'b0;
    end else if ((head_pop && head_error) || b_synd_take) begin
      synd_valid_q <= head_pop && head_error;
    end
  end

  always_ff @(posedge clk) begin
    if (head_pop && head_error) begin
      synd_q.src     <= SYN_MEM_WRITE;
      synd_q.err     <= ERR_MEMORY;
      synd_q.cluster <= 4'(table_cluster[head.id]);
      synd_q.ident   <= 12'(table_trk[head.id]);
      synd_q.rsvd    <= '0;
      synd_q.line    <= 32'(table_line[head.id]);
    end
  end

  assign b_synd_valid = synd_valid_q;
  assign b_synd       = synd_q;

endmodule
