// ============================================================================
// cghn_snp_result_arb.sv : two-level round-robin pick of completed entries
// ============================================================================

// A flat round-robin over every entry puts two wide carry chains in series,
// so the entries are picked in groups: a round-robin over the groups with a
// request, and one within each group that moves only when its group wins.
module cghn_snp_result_arb #(
    parameter int unsigned N     = 16,
    parameter int unsigned GROUP = 8
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic [        N-1:0] arb_req,
    output logic [        N-1:0] arb_gnt,
    output logic [$clog2(N)-1:0] arb_gnt_index
);

  localparam int unsigned GROUPS = N / GROUP;
  localparam int unsigned GROUP_W = $clog2(GROUPS);
  localparam int unsigned MEMBER_W = $clog2(GROUP);

  logic [  GROUPS-1:0]               group_req;
  logic [  GROUPS-1:0]               group_gnt;
  logic [ GROUP_W-1:0]               group_index;
  logic [  GROUPS-1:0][   GROUP-1:0] member_gnt;
  logic [  GROUPS-1:0][MEMBER_W-1:0] member_index;
  logic [   GROUP-1:0]               chosen_gnt;
  logic [MEMBER_W-1:0]               chosen_index;

  if (GROUPS * GROUP != N || GROUPS < 2 || GROUP < 2) begin : g_size_check
    $error("cghn_snp_result_arb needs N to be GROUP times at least two groups");
  end

  // ==========================================================================
  // Groups
  // ==========================================================================

  for (genvar g = 0; g < GROUPS; g++) begin : g_group
    assign group_req[g] = arb_req[g*GROUP+:GROUP] != '0;

    cghn_rr_arb #(
        .N(GROUP)
    ) u_member_arb (
        .clk          (clk),
        .rst_n        (rst_n),
        .arb_req      (arb_req[g*GROUP+:GROUP]),
        .arb_advance  (group_gnt[g]),
        .arb_gnt      (member_gnt[g]),
        .arb_gnt_index(member_index[g])
    );
  end

  cghn_rr_arb #(
      .N(GROUPS)
  ) u_group_arb (
      .clk          (clk),
      .rst_n        (rst_n),
      .arb_req      (group_req),
      .arb_advance  (1'b1),
      .arb_gnt      (group_gnt),
      .arb_gnt_index(group_index)
  );

  // ==========================================================================
  // Grant
  // ==========================================================================

  always_comb begin
    chosen_gnt   = '0;
    chosen_index = '0;
    for (int unsigned g = 0; g < GROUPS; g++) begin
      if (group_gnt[g]) begin
        chosen_gnt   = chosen_gnt | member_gnt[g];
        chosen_index = chosen_index | member_index[g];
      end
    end
  end

  always_comb begin
    arb_gnt = '0;
    for (int unsigned g = 0; g < GROUPS; g++) begin
      arb_gnt[g*GROUP+:GROUP] = group_gnt[g] ? member_gnt[g] : '0;
    end
  end

  assign arb_gnt_index = {group_index, chosen_index};

endmodule
