// ============================================================================
// cghn_dbuf.sv : line data buffer with beat banks and arbiters
// ============================================================================

module cghn_dbuf
  import cghn_pkg::*;
(
    input  logic     clk,
    input  logic     rst_n,
    input  cl_vec_t  ing_dbuf_wr_valid,
    input  dbuf_wr_t ing_dbuf_wr           [N_CLUSTERS],
    output cl_vec_t  dbuf_ing_wr_ready,
    input  logic     mem_dbuf_wr_valid,
    input  dbuf_wr_t mem_dbuf_wr,
    output logic     dbuf_mem_wr_ready,
    input  cl_vec_t  rsp_dbuf_rd_valid,
    input  dbuf_rd_t rsp_dbuf_rd           [N_CLUSTERS],
    output cl_vec_t  dbuf_rsp_rd_ready,
    output cl_vec_t  dbuf_rsp_rd_data_valid,
    output data_t    dbuf_rsp_rd_data      [N_CLUSTERS],
    input  logic     mem_dbuf_rd_valid,
    input  dbuf_rd_t mem_dbuf_rd,
    output logic     dbuf_mem_rd_ready,
    output logic     dbuf_mem_rd_data_valid,
    output data_t    dbuf_mem_rd_data
);

  localparam int unsigned PORTS = N_CLUSTERS + 1;
  localparam int unsigned PORT_MEM = N_CLUSTERS;

  typedef logic [PORTS-1:0] port_vec_t;

  // Requests of all ports, clusters first and the memory port last
  port_vec_t wr_valid;
  dbuf_wr_t  wr_req          [PORTS];
  trk_t      wr_idx          [PORTS];
  data_t     wr_data         [PORTS];
  port_vec_t wr_ready;
  port_vec_t rd_valid;
  dbuf_rd_t  rd_req          [PORTS];
  trk_t      rd_idx          [PORTS];
  port_vec_t rd_ready;
  port_vec_t bank_wr_req     [BEATS];
  port_vec_t bank_wr_gnt     [BEATS];
  port_vec_t bank_rd_req     [BEATS];
  port_vec_t bank_rd_gnt     [BEATS];
  data_t     bank_rd_data    [BEATS];
  port_vec_t rd_data_valid_q;
  beat_t     rd_bank_q       [PORTS];

  // ==========================================================================
  // Ports
  // ==========================================================================

  for (genvar c = 0; c < N_CLUSTERS; c++) begin : g_cluster
    assign wr_req[c] = ing_dbuf_wr[c];
    assign rd_req[c] = rsp_dbuf_rd[c];
  end

  assign wr_valid         = {mem_dbuf_wr_valid, ing_dbuf_wr_valid};
  assign wr_req[PORT_MEM] = mem_dbuf_wr;
  assign rd_valid         = {mem_dbuf_rd_valid, rsp_dbuf_rd_valid};
  assign rd_req[PORT_MEM] = mem_dbuf_rd;

  for (genvar p = 0; p < PORTS; p++) begin : g_port
    assign wr_idx[p]  = wr_req[p].trk_idx;
    assign wr_data[p] = wr_req[p].data;
    assign rd_idx[p]  = rd_req[p].trk_idx;

    for (genvar b = 0; b < BEATS; b++) begin : g_beat
      assign bank_wr_req[b][p] = wr_valid[p] && (wr_req[p].beat == beat_t'(b));
      assign bank_rd_req[b][p] = rd_valid[p] && (rd_req[p].beat == beat_t'(b));
    end

  end

  // A port is granted in the bank of its beat only.
  always_comb begin
    wr_ready = '0;
    rd_ready = '0;
    for (int b = 0; b < BEATS; b++) begin
      wr_ready = wr_ready | bank_wr_gnt[b];
      rd_ready = rd_ready | bank_rd_gnt[b];
    end
  end

  // ==========================================================================
  // Banks
  // ==========================================================================

  for (genvar b = 0; b < BEATS; b++) begin : g_bank
    cghn_dbuf_bank #(
        .WRITERS(PORTS),
        .READERS(PORTS)
    ) u_bank (
        .clk         (clk),
        .rst_n       (rst_n),
        .bank_wr_req (bank_wr_req[b]),
        .bank_wr_idx (wr_idx),
        .bank_wr_data(wr_data),
        .bank_wr_gnt (bank_wr_gnt[b]),
        .bank_rd_req (bank_rd_req[b]),
        .bank_rd_idx (rd_idx),
        .bank_rd_gnt (bank_rd_gnt[b]),
        .bank_rd_data(bank_rd_data[b])
    );
  end

  // ==========================================================================
  // Read return
  // ==========================================================================

  // Data comes from the bank that granted the read in the cycle before.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_data_valid_q <= '0;
    end else begin
      rd_data_valid_q <= rd_ready;
    end
  end

  for (genvar p = 0; p < PORTS; p++) begin : g_return
    always_ff @(posedge clk) begin
      if (rd_ready[p]) begin
        rd_bank_q[p] <= rd_req[p].beat;
      end
    end
  end

  for (genvar c = 0; c < N_CLUSTERS; c++) begin : g_cluster_data
    assign dbuf_rsp_rd_data[c] = bank_rd_data[rd_bank_q[c]];
  end

  assign dbuf_ing_wr_ready      = wr_ready[N_CLUSTERS-1:0];
  assign dbuf_mem_wr_ready      = wr_ready[PORT_MEM];
  assign dbuf_rsp_rd_ready      = rd_ready[N_CLUSTERS-1:0];
  assign dbuf_rsp_rd_data_valid = rd_data_valid_q[N_CLUSTERS-1:0];
  assign dbuf_mem_rd_ready      = rd_ready[PORT_MEM];
  assign dbuf_mem_rd_data_valid = rd_data_valid_q[PORT_MEM];
  assign dbuf_mem_rd_data       = bank_rd_data[rd_bank_q[PORT_MEM]];

endmodule
