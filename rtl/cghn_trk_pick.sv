// ============================================================================
// cghn_trk_pick.sv : two-level round-robin pick over tracker entries
// ============================================================================

module cghn_trk_pick #(
    parameter int unsigned N     = 64,
    parameter int unsigned WIDTH = 1
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic [        N-1:0]            pick_req,
    input  logic [        N-1:0][WIDTH-1:0] pick_data,
    input  logic                            pick_advance,
    output logic [        N-1:0]            pick_gnt,
    output logic [$clog2(N)-1:0]            pick_gnt_index,
    output logic [    WIDTH-1:0]            pick_gnt_data
);

  localparam int unsigned GROUP = 8;
  localparam int unsigned GROUP_W = $clog2(GROUP);
  localparam int unsigned GROUPS = (N + GROUP - 1) / GROUP;
  localparam int unsigned GROUPS_W = (GROUPS > 1) ? $clog2(GROUPS) : 1;
  localparam int unsigned PADDED = GROUPS * GROUP;
  localparam int unsigned INDEX_W = $clog2(N);

  if (N <= 2 * GROUP) begin : g_flat

    // A short vector is picked in one level.
    cghn_rr_arb #(
        .N(N)
    ) u_arb (
        .clk          (clk),
        .rst_n        (rst_n),
        .arb_req      (pick_req),
        .arb_advance  (pick_advance),
        .arb_gnt      (pick_gnt),
        .arb_gnt_index(pick_gnt_index)
    );

    always_comb begin
      pick_gnt_data = '0;
      for (int i = 0; i < N; i++) begin
        pick_gnt_data = pick_gnt_data | ({WIDTH{pick_gnt[i]}} & pick_data[i]);
      end
    end

  end else begin : g_tree

    // A flat round-robin over this many requesters does not fit the clock
    // behind the entries' request logic. Groups of eight are picked in
    // parallel, and a second round-robin picks the group, so every
    // requester still waits at most one turn of each level.
    logic [          PADDED-1:0]              req_padded;
    logic [          PADDED-1:0][  WIDTH-1:0] data_padded;
    logic [          GROUPS-1:0]              group_req;
    logic [          GROUPS-1:0]              group_gnt;
    logic [        GROUPS_W-1:0]              group_index;
    logic [          GROUPS-1:0][  GROUP-1:0] local_gnt;
    logic [          GROUPS-1:0][GROUP_W-1:0] local_index;
    logic [          GROUPS-1:0][  WIDTH-1:0] local_data;
    logic [GROUPS_W+GROUP_W-1:0]              index_padded;

    assign req_padded = PADDED'(pick_req);

    for (genvar i = 0; i < PADDED; i++) begin : g_pad
      if (i < N) begin : g_entry
        assign data_padded[i] = pick_data[i];
      end else begin : g_spare
        assign data_padded[i] = '0;
      end
    end

    for (genvar g = 0; g < GROUPS; g++) begin : g_group
      logic [GROUP-1:0][WIDTH-1:0] group_slots;
      logic [WIDTH-1:0]            group_data;

      assign group_req[g] = req_padded[g*GROUP+:GROUP] != '0;
      assign group_slots  = data_padded[g*GROUP+:GROUP];

      cghn_rr_arb #(
          .N(GROUP)
      ) u_local (
          .clk          (clk),
          .rst_n        (rst_n),
          .arb_req      (req_padded[g*GROUP+:GROUP]),
          .arb_advance  (pick_advance && group_gnt[g]),
          .arb_gnt      (local_gnt[g]),
          .arb_gnt_index(local_index[g])
      );

      // The group's payload is selected by its local grant while the group
      // pick still settles, so only the last level waits for the group grant.
      always_comb begin
        group_data = '0;
        for (int k = 0; k < GROUP; k++) begin
          group_data = group_data | ({WIDTH{local_gnt[g][k]}} & group_slots[k]);
        end
      end

      assign local_data[g] = group_data;
    end

    for (genvar i = 0; i < N; i++) begin : g_gnt
      assign pick_gnt[i] = group_gnt[i/GROUP] && local_gnt[i/GROUP][i%GROUP];
    end

    cghn_rr_arb #(
        .N(GROUPS)
    ) u_group (
        .clk          (clk),
        .rst_n        (rst_n),
        .arb_req      (group_req),
        .arb_advance  (pick_advance),
        .arb_gnt      (group_gnt),
        .arb_gnt_index(group_index)
    );

    assign index_padded = {
      group_index, (32'(group_index) < GROUPS) ? local_index[group_index] : '0
    };
    assign pick_gnt_index = INDEX_W'(index_padded);

    always_comb begin
      pick_gnt_data = '0;
      for (int g = 0; g < GROUPS; g++) begin
        pick_gnt_data = pick_gnt_data | ({WIDTH{group_gnt[g]}} & local_data[g]);
      end
    end

  end

endmodule
