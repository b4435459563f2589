// ============================================================================
// cghn_snp_port.sv : snoop pick and credited SNP output of one cluster
// ============================================================================

module cghn_snp_port
  import cghn_pkg::*;
#(
    parameter int unsigned ENTRIES = 8
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  inst_t                   soc_hn_instance,
    // Entries with a snoop still to send to this cluster, and their snoops
    input  logic      [ENTRIES-1:0] port_unsent,
    // The target field of a payload is not used here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  snp_req_t                port_payload       [ENTRIES],
    /* verilator lint_on UNUSEDSIGNAL */
    output logic      [ENTRIES-1:0] port_sent,
    output snp_req_t                port_pick,
    // Cluster state
    input  logic                    cluster_active,
    input  logic                    cluster_ack_next,
    input  logic                    cluster_fenced,
    input  logic                    cluster_join,
    // Credit wait timeout
    input  logic                    timeout_tick,
    output logic                    port_credit_timeout,
    // SNP channel
    output logic                    hn_cl_snp_valid,
    output snp_flit_t               hn_cl_snp_flit,
    input  logic                    cl_hn_snp_credit
);

  logic      [        ENTRIES-1:0] pick_onehot;
  // The one-hot grant selects the payload; its index is not needed.
  /* verilator lint_off UNUSEDSIGNAL */
  (* unused *)logic      [$clog2(ENTRIES)-1:0] pick_index;
  /* verilator lint_on UNUSEDSIGNAL */
  snp_req_t                        pick_payload;
  logic                            cluster_alive;
  logic                            credit_clear;
  logic                            credit_avail;
  logic                            send_s0;
  snp_flit_t                       flit_s0;

  // ==========================================================================
  // Pick
  // ==========================================================================

  // Round-robin over the entries, so that an unsent snoop waits at most one
  // send for every other entry with a snoop for this cluster.
  cghn_rr_arb #(
      .N(ENTRIES)
  ) u_pick_arb (
      .clk          (clk),
      .rst_n        (rst_n),
      .arb_req      (port_unsent),
      .arb_advance  (send_s0),
      .arb_gnt      (pick_onehot),
      .arb_gnt_index(pick_index)
  );

  always_comb begin
    pick_payload = '0;
    for (int e = 0; e < ENTRIES; e++) begin
      if (pick_onehot[e]) begin
        pick_payload = pick_payload | port_payload[e];
      end
    end
  end

  assign cluster_alive = cluster_active && !cluster_fenced;
  assign send_s0       = port_unsent != '0 && cluster_alive && credit_avail;
  assign port_sent     = send_s0 ? pick_onehot : '0;
  assign port_pick     = pick_payload;

  // ==========================================================================
  // Credits
  // ==========================================================================

  assign credit_clear  = !cluster_active || cluster_join;

  // Returns past the most a cluster may grant are dropped, not wrapped.
  cghn_credit_sat #(
      .MAX(DN_CREDIT_MAX)
  ) u_credit (
      .clk          (clk),
      .rst_n        (rst_n),
      .credit_clear (credit_clear),
      .credit_return(cl_hn_snp_credit),
      .credit_take  (send_s0),
      .credit_avail (credit_avail)
  );

  // A snoop that waits for a credit is a downstream-credit wait of its own,
  // so a cluster that keeps returning credits is never fenced for the
  // length of its backlog, and one that holds them back is.
  cghn_rsp_age u_credit_age (
      .clk         (clk),
      .rst_n       (rst_n),
      .rsp_wait    (port_unsent != '0 && cluster_alive && !credit_avail),
      .fen_all_tick(timeout_tick),
      .rsp_timeout (port_credit_timeout)
  );

  // ==========================================================================
  // Output register
  // ==========================================================================

  always_comb begin
    flit_s0         = '0;
    flit_s0.op      = pick_payload.op;
    flit_s0.trk_idx = pick_payload.trk_idx;
    flit_s0.way     = pick_payload.way;
    flit_s0.addr    = line_to_addr(pick_payload.line, soc_hn_instance);
    flit_s0.parity  = ^flit_s0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hn_cl_snp_valid <= 1'b0;
    end else begin
      hn_cl_snp_valid <= send_s0 && cluster_ack_next;
    end
  end

  always_ff @(posedge clk) begin
    if (send_s0) begin
      hn_cl_snp_flit <= flit_s0;
    end
  end

endmodule
