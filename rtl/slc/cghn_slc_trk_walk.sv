// ============================================================================
// cghn_slc_trk_walk.sv : walk write-back entries and their way locks
// ============================================================================

module cghn_slc_trk_walk
  import cghn_slc_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  walk_alloc,
    input  set_t                  walk_alloc_set,
    input  way_t                  walk_alloc_way,
    input  wb_t                   walk_alloc_slot,
    input  logic                  dat_wb_done_valid,
    input  wb_t                   dat_wb_done_slot,
    output logic                  trk_tag_walk_free,
    output logic [WALK_DEPTH-1:0] walk_live,
    output set_t                  walk_set         [WALK_DEPTH],
    output way_t                  walk_way         [WALK_DEPTH]
);

  // ==========================================================================
  // Allocation
  // ==========================================================================

  wb_t                   walk_slot [WALK_DEPTH];
  logic [WALK_DEPTH-1:0] walk_take;
  logic [WALK_DEPTH-1:0] walk_done;

  // The tag pipeline holds a credit for every walk entry, so a write-back
  // always finds one free.
  always_comb begin
    logic taken;
    taken     = 1'b0;
    walk_take = '0;
    for (int w = 0; w < WALK_DEPTH; w++) begin
      if (!walk_live[w] && !taken) begin
        walk_take[w] = walk_alloc;
        taken        = 1'b1;
      end
      walk_done[w] = walk_live[w] && dat_wb_done_valid && (walk_slot[w] == dat_wb_done_slot);
    end
  end

  // ==========================================================================
  // Entries
  // ==========================================================================

  for (genvar w = 0; w < WALK_DEPTH; w++) begin : g_walk
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        walk_live[w] <= 1'b0;
      end else if (walk_take[w] || walk_done[w]) begin
        walk_live[w] <= walk_take[w];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        walk_set[w]  <= '0;
        walk_way[w]  <= '0;
        walk_slot[w] <= '0;
      end else if (walk_take[w]) begin
        walk_set[w]  <= walk_alloc_set;
        walk_way[w]  <= walk_alloc_way;
        walk_slot[w] <= walk_alloc_slot;
      end
    end
  end

  // Credit back to the tag pipeline
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_tag_walk_free <= 1'b0;
    end else begin
      trk_tag_walk_free <= walk_done != '0;
    end
  end

endmodule
