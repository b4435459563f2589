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

endmodule
