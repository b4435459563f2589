// ============================================================================
// cghn_slc_lbuf.sv : line buffer and write-back slots in flops
// ============================================================================

module cghn_slc_lbuf
  import cghn_slc_pkg::*;
(
    input  logic       clk,
    // The storage is data only, and the reset serves the bound checker.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic       rst_n,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic       ing_lbf_clear_valid,
    input  trk_t       ing_lbf_clear_entry,
    input  logic       ing_lbf_wbeat_valid,
    input  trk_t       ing_lbf_wbeat_entry,
    input  logic       ing_lbf_wbeat_half,
    input  data_t      ing_lbf_wbeat_data,
    input  strb_t      ing_lbf_wbeat_strb,
    input  logic       mem_lbf_rbeat_valid,
    input  trk_t       mem_lbf_rbeat_entry,
    input  logic       mem_lbf_rbeat_half,
    input  data_t      mem_lbf_rbeat_data,
    input  logic       dat_lbf_line_valid,
    input  logic       dat_lbf_line_to_slot,
    input  trk_t       dat_lbf_line_index,
    input  logic       dat_lbf_line_merge,
    input  line_data_t dat_lbf_line_data,
    input  trk_t       dat_lbf_read_entry,
    output line_data_t lbf_dat_read_data,
    input  trk_t       rsp_lbf_rbeat_entry,
    input  logic       rsp_lbf_rbeat_half,
    output data_t      lbf_rsp_rbeat_data,
    input  logic       mem_lbf_wbeat_slot,
    input  trk_t       mem_lbf_wbeat_index,
    input  logic       mem_lbf_wbeat_half,
    output data_t      lbf_mem_wbeat_data,
    output strb_t      lbf_mem_wbeat_strb
);

  localparam int HALVES = LINE_DATA_W / DATA_W;

  // A line as two beat halves, half 0 in the low bits
  typedef data_t [HALVES-1:0] line_beats_t;
  typedef strb_t [HALVES-1:0] line_strbs_t;

  line_beats_t dat_beats;
  line_beats_t entry_line   [TRK_DEPTH];
  line_strbs_t entry_strb   [TRK_DEPTH];
  line_beats_t slot_line    [ WB_DEPTH];
  logic        dat_to_entry;
  logic        dat_to_slot;
  wb_t         dat_slot;
  wb_t         mem_slot;

  assign dat_beats    = line_beats_t'(dat_lbf_line_data);
  assign dat_to_entry = dat_lbf_line_valid && !dat_lbf_line_to_slot;
  assign dat_to_slot  = dat_lbf_line_valid && dat_lbf_line_to_slot;
  assign dat_slot     = dat_lbf_line_index[WB_W-1:0];

  // ==========================================================================
  // Entry lines
  // ==========================================================================

  // The writers of one entry never meet in a cycle, so each byte takes the
  // one writer that addresses it.
  for (genvar e = 0; e < TRK_DEPTH; e++) begin : g_entry
    logic                                 ing_hit;
    logic                                 mem_hit;
    logic                                 dat_hit;
    logic                                 clear_hit;
    logic        [HALVES-1:0][STRB_W-1:0] byte_write;
    line_beats_t                          byte_data;
    line_beats_t                          line_q;
    line_strbs_t                          strb_q;

    assign ing_hit   = ing_lbf_wbeat_valid && (ing_lbf_wbeat_entry == trk_t'(e));
    assign mem_hit   = mem_lbf_rbeat_valid && (mem_lbf_rbeat_entry == trk_t'(e));
    assign dat_hit   = dat_to_entry && (dat_lbf_line_index == trk_t'(e));
    assign clear_hit = ing_lbf_clear_valid && (ing_lbf_clear_entry == trk_t'(e));

    // A merge keeps the bytes that the write gave.
    always_comb begin
      for (int h = 0; h < HALVES; h++) begin
        for (int b = 0; b < STRB_W; b++) begin
          byte_write[h][b] = (ing_hit && (ing_lbf_wbeat_half == h[0]) && ing_lbf_wbeat_strb[b])
                          || (mem_hit && (mem_lbf_rbeat_half == h[0]))
                          || (dat_hit && !(dat_lbf_line_merge && strb_q[h][b]));
        end
        if (ing_hit) begin
          byte_data[h] = ing_lbf_wbeat_data;
        end else if (mem_hit) begin
          byte_data[h] = mem_lbf_rbeat_data;
        end else begin
          byte_data[h] = dat_beats[h];
        end
      end
    end

    always_ff @(posedge clk) begin
      for (int h = 0; h < HALVES; h++) begin
        for (int b = 0; b < STRB_W; b++) begin
          if (byte_write[h][b]) begin
            line_q[h][b*8+:8] <= byte_data[h][b*8+:8];
          end
        end
      end
    end

    // Strobes of the write data held by the entry
    always_ff @(posedge clk) begin
      if (clear_hit) begin
        strb_q <= '0;
      end else if (ing_hit) begin
        strb_q[ing_lbf_wbeat_half] <= strb_q[ing_lbf_wbeat_half] | ing_lbf_wbeat_strb;
      end
    end

    assign entry_line[e] = line_q;
    assign entry_strb[e] = strb_q;
  end

  // ==========================================================================
  // Write-back slots
  // ==========================================================================

  for (genvar s = 0; s < WB_DEPTH; s++) begin : g_slot
    line_beats_t line_q;

    always_ff @(posedge clk) begin
      if (dat_to_slot && (dat_slot == wb_t'(s))) begin
        line_q <= dat_beats;
      end
    end

    assign slot_line[s] = line_q;
  end

  // ==========================================================================
  // Read ports
  // ==========================================================================

  assign lbf_dat_read_data = line_data_t'(entry_line[dat_lbf_read_entry]);
  assign lbf_rsp_rbeat_data = entry_line[rsp_lbf_rbeat_entry][rsp_lbf_rbeat_half];

  // A slot always writes the whole line.
  assign mem_slot = mem_lbf_wbeat_index[WB_W-1:0];
  assign lbf_mem_wbeat_data = mem_lbf_wbeat_slot ? slot_line[mem_slot][mem_lbf_wbeat_half]
                                                 : entry_line[mem_lbf_wbeat_index][mem_lbf_wbeat_half];
  assign lbf_mem_wbeat_strb = mem_lbf_wbeat_slot ? '1
                                                 : entry_strb[mem_lbf_wbeat_index][mem_lbf_wbeat_half];

endmodule
