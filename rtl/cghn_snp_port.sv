// ============================================================================
// cghn_snp_port.sv : snoop queue and credited SNP output of one cluster
// ============================================================================

module cghn_snp_port
  import cghn_pkg::*;
#(
    parameter int unsigned QUEUE_DEPTH = 4
) (
    input  logic      clk,
    input  logic      rst_n,
    input  inst_t     soc_hn_instance,
    // Queue input
    input  logic      port_push_valid,
    output logic      port_push_ready,
    input  snp_op_e   port_push_op,
    input  trk_t      port_push_trk_idx,
    input  way_t      port_push_way,
    input  line_t     port_push_line,
    // Cluster state
    input  logic      cluster_active,
    input  logic      cluster_fenced,
    input  logic      cluster_join,
    // SNP channel
    output logic      hn_cl_snp_valid,
    output snp_flit_t hn_cl_snp_flit,
    input  logic      cl_hn_snp_credit
);

  typedef struct packed {
    snp_op_e op;
    trk_t    trk_idx;
    way_t    way;
    line_t   line;
  } queue_entry_t;

  localparam int unsigned QUEUE_W = $bits(queue_entry_t);
  localparam int unsigned COUNT_W = $clog2(QUEUE_DEPTH + 1);

  queue_entry_t                push_entry;
  queue_entry_t                head_entry;
  logic                        head_valid;
  logic                        head_pop;
  // The queue's ready flag is enough; its count is not used.
  /* verilator lint_off UNUSEDSIGNAL */
  (* unused *)logic         [ COUNT_W-1:0] queue_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                        cluster_alive;
  logic                        credit_clear;
  logic                        credit_avail;
  // Only the nonzero flag of the count is used.
  /* verilator lint_off UNUSEDSIGNAL */
  (* unused *)logic         [CREDIT_W-1:0] credit_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                        send_s0;
  snp_flit_t                   flit_s0;

  // ==========================================================================
  // Snoop queue
  // ==========================================================================

  assign push_entry = '{
          op: port_push_op,
          trk_idx: port_push_trk_idx,
          way: port_push_way,
          line: port_push_line
      };

  cghn_fifo #(
      .DEPTH(QUEUE_DEPTH),
      .WIDTH(QUEUE_W)
  ) u_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(port_push_valid),
      .push_ready(port_push_ready),
      .push_data (push_entry),
      .pop_valid (head_valid),
      .pop_ready (head_pop),
      .pop_data  (head_entry),
      .count     (queue_count)
  );

  // A queue whose cluster is fenced or not joined drains without sending, so
  // it is empty again long before the cluster can rejoin.
  assign cluster_alive = cluster_active && !cluster_fenced;
  assign send_s0       = head_valid && cluster_alive && credit_avail;
  assign head_pop      = send_s0 || (head_valid && !cluster_alive);

  // ==========================================================================
  // Credits
  // ==========================================================================

  assign credit_clear  = !cluster_active || cluster_join;

  cghn_credit #(
      .MAX(DN_CREDIT_MAX)
  ) u_credit (
      .clk          (clk),
      .rst_n        (rst_n),
      .credit_clear (credit_clear),
      .credit_return(cl_hn_snp_credit),
      .credit_take  (send_s0),
      .credit_count (credit_count),
      .credit_avail (credit_avail)
  );

  // ==========================================================================
  // Output register
  // ==========================================================================

  always_comb begin
    flit_s0         = '0;
    flit_s0.op      = head_entry.op;
    flit_s0.trk_idx = head_entry.trk_idx;
    flit_s0.way     = head_entry.way;
    flit_s0.addr    = line_to_addr(head_entry.line, soc_hn_instance);
    flit_s0.parity  = ^flit_s0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hn_cl_snp_valid <= 1'b0;
    end else begin
      hn_cl_snp_valid <= send_s0;
    end
  end

  always_ff @(posedge clk) begin
    if (send_s0) begin
      hn_cl_snp_flit <= flit_s0;
    end
  end

endmodule
