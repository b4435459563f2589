// ============================================================================
// cghn_slc_tag_count.sv : partition occupancy, hit and miss counters
// ============================================================================

module cghn_slc_tag_count
  import cghn_slc_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      count_hit_s2,
    input  logic                      count_miss_s2,
    input  pidx_t                     count_part_s2,
    input  logic                      count_take_s2,
    input  logic                      count_drop_s2,
    input  pidx_t                     count_drop_part_s2,
    input  way_vec_t                  count_walk_drop_s2,
    input  pidx_t                     count_way_part_s2   [      WAYS],
    input  pidx_t                     count_look_part_s1,
    input  occ_t                      count_look_limit_s1,
    output logic                      count_look_full_s1,
    input  logic     [PARTITIONS-1:0] reg_tag_hits_clear,
    input  logic     [PARTITIONS-1:0] reg_tag_misses_clear,
    output occ_t                      tag_reg_part_occ    [PARTITIONS],
    output cnt_t                      tag_reg_part_hits   [PARTITIONS],
    output cnt_t                      tag_reg_part_misses [PARTITIONS]
);

  typedef logic [WAY_W:0] way_count_t;
  typedef logic [OCC_W:0] occ_wide_t;

  logic       walk_drop;
  way_count_t walk_counts[PARTITIONS];
  assign walk_drop = count_walk_drop_s2 != '0;

  // Balanced adder tree over the ways, to keep the count off a ripple chain
  function automatic way_count_t way_count(way_vec_t ways);
    way_count_t sums[WAYS];
    for (int w = 0; w < WAYS; w++) begin
      sums[w] = way_count_t'(ways[w]);
    end
    for (int step = 1; step < WAYS; step = step * 2) begin
      for (int w = 0; w + step < WAYS; w = w + 2 * step) begin
        sums[w] = sums[w] + sums[w+step];
      end
    end
    return sums[0];
  endfunction

  for (genvar p = 0; p < PARTITIONS; p++) begin : g_part
    logic       hit;
    logic       miss;
    logic       take;
    logic       drop;
    way_vec_t   walk_ways;
    way_count_t walk_count;
    logic       occ_change;
    occ_t       occ_up;
    occ_t       occ_down;
    occ_t       occ_walk;
    logic       select_walk;
    logic       select_up;
    logic       select_down;
    occ_t       occ_next;
    occ_t       occ_q;
    cnt_t       hits_q;
    cnt_t       misses_q;

    assign hit  = count_hit_s2 && count_part_s2 == pidx_t'(p);
    assign miss = count_miss_s2 && count_part_s2 == pidx_t'(p);
    assign take = count_take_s2 && count_part_s2 == pidx_t'(p);
    assign drop = count_drop_s2 && count_drop_part_s2 == pidx_t'(p);

    // ========================================================================
    // Occupancy
    // ========================================================================

    for (genvar w = 0; w < WAYS; w++) begin : g_way
      assign walk_ways[w] = count_walk_drop_s2[w] && count_way_part_s2[w] == pidx_t'(p);
    end

    assign walk_count = way_count(walk_ways);
    assign walk_counts[p] = walk_count;
    // A walk drops lines and never takes one. A request takes at most one
    // and drops at most one. Each outcome is summed from the flops and the
    // decide only selects one, which keeps the adders off the late victim
    // choice.
    assign occ_up = occ_q + occ_t'(1);
    assign occ_down = occ_q - occ_t'(1);
    assign occ_walk = occ_q - OCC_W'(walk_count);
    assign select_walk = walk_drop && walk_ways != '0;
    assign select_up = !walk_drop && take && !drop;
    assign select_down = !walk_drop && drop && !take;
    assign occ_change = select_walk || select_up || select_down;
    assign occ_next    = ({OCC_W{select_walk}} & occ_walk) | ({OCC_W{select_up}} & occ_up) |
        ({OCC_W{select_down}} & occ_down);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        occ_q <= '0;
      end else if (occ_change) begin
        occ_q <= occ_next;
      end
    end

    // ========================================================================
    // Hits and misses
    // ========================================================================

    // A clear and a count in one cycle leave zero, and the count is lost.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        hits_q <= '0;
      end else if (reg_tag_hits_clear[p]) begin
        hits_q <= '0;
      end else if (hit) begin
        hits_q <= hits_q + cnt_t'(1);
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        misses_q <= '0;
      end else if (reg_tag_misses_clear[p]) begin
        misses_q <= '0;
      end else if (miss) begin
        misses_q <= misses_q + cnt_t'(1);
      end
    end

    assign tag_reg_part_occ[p]    = occ_q;
    assign tag_reg_part_hits[p]   = hits_q;
    assign tag_reg_part_misses[p] = misses_q;
  end

  // ==========================================================================
  // Limit look-ahead
  // ==========================================================================

  // The op in s1 learns whether its partition will be at its limit once the
  // op in s2 has changed the occupancy. Every outcome is compared from the
  // flops, and the late outcome of the decide only selects one.
  occ_t       look_occ;
  occ_wide_t  look_limit;
  logic       look_take;
  logic       look_drop;
  way_count_t look_walk_count;
  logic       look_full_same;
  logic       look_full_up;
  logic       look_full_down;
  logic       look_full_walk;

  assign look_occ        = tag_reg_part_occ[count_look_part_s1];
  assign look_limit      = occ_wide_t'(count_look_limit_s1);
  assign look_take       = count_take_s2 && count_part_s2 == count_look_part_s1;
  assign look_drop       = count_drop_s2 && count_drop_part_s2 == count_look_part_s1;
  assign look_walk_count = walk_counts[count_look_part_s1];

  assign look_full_same  = occ_wide_t'(look_occ) >= look_limit;
  assign look_full_up    = occ_wide_t'(look_occ) + occ_wide_t'(1) >= look_limit;
  assign look_full_down  = occ_wide_t'(look_occ) > look_limit;
  assign look_full_walk  = occ_wide_t'(look_occ) >= look_limit + occ_wide_t'(look_walk_count);

  always_comb begin
    if (walk_drop) begin
      count_look_full_s1 = look_full_walk;
    end else if (look_take && !look_drop) begin
      count_look_full_s1 = look_full_up;
    end else if (look_drop && !look_take) begin
      count_look_full_s1 = look_full_down;
    end else begin
      count_look_full_s1 = look_full_same;
    end
  end

endmodule
