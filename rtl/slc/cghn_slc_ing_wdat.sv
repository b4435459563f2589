// ============================================================================
// cghn_slc_ing_wdat.sv : write beats in AW order into the line buffer
// ============================================================================

module cghn_slc_ing_wdat
  import cghn_slc_pkg::*;
#(
    parameter int unsigned DEPTH = 8
) (
    input  logic        clk,
    input  logic        rst_n,
    input  logic        init_done,
    input  logic        write_push,
    output logic        write_room,
    input  trk_t        write_entry,
    input  logic  [7:0] write_len,
    input  logic        write_half,
    input  logic        write_refused,
    input  logic        up_slc_wvalid,
    output logic        slc_up_wready,
    input  data_t       up_slc_wdata,
    input  strb_t       up_slc_wstrb,
    output logic        ing_lbf_wbeat_valid,
    output trk_t        ing_lbf_wbeat_entry,
    output logic        ing_lbf_wbeat_half,
    output data_t       ing_lbf_wbeat_data,
    output strb_t       ing_lbf_wbeat_strb,
    output logic        ing_trk_wdone_valid,
    output trk_t        ing_trk_wdone_entry,
    output logic        ing_trk_wdone_full
);

  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  // One admitted write still owed beats
  typedef struct packed {
    trk_t       entry;
    logic [7:0] len;
    logic       half;
    logic       refused;
  } write_t;

  write_t               push_data;
  logic                 head_valid;
  write_t               head;
  logic                 head_pop;
  logic   [        7:0] beat_q;
  logic                 beat_last;
  logic                 strb_full_q;
  logic                 beat_full;
  logic                 w_take;
  logic                 wbeat_valid_q;
  trk_t                 wbeat_entry_q;
  logic                 wbeat_half_q;
  data_t                wbeat_data_q;
  strb_t                wbeat_strb_q;
  logic                 wdone_valid_q;
  logic                 wdone_full_q;
  /* verilator lint_off UNUSEDSIGNAL */
  (* unused *)logic   [COUNT_W-1:0] count;
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // Admitted writes
  // ==========================================================================

  assign push_data = '{
          entry: write_entry,
          len: write_len,
          half: write_half,
          refused: write_refused
      };

  cghn_fifo #(
      .DEPTH(DEPTH),
      .WIDTH($bits(write_t))
  ) u_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(write_push),
      .push_ready(write_room),
      .push_data (push_data),
      .pop_valid (head_valid),
      .pop_ready (head_pop),
      .pop_data  (head),
      .count     (count)
  );

  // ==========================================================================
  // Beat count
  // ==========================================================================

  assign slc_up_wready = init_done && head_valid;
  assign w_take        = up_slc_wvalid && slc_up_wready;
  assign beat_last     = beat_q == head.len;
  assign head_pop      = w_take && beat_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_q <= '0;
    end else if (w_take) begin
      beat_q <= beat_last ? '0 : beat_q + 8'd1;
    end
  end

  // Set while every beat of the head write so far had all strobes set
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      strb_full_q <= 1'b1;
    end else if (w_take) begin
      strb_full_q <= beat_last || (strb_full_q && (&up_slc_wstrb));
    end
  end

  assign beat_full = !head.refused && (head.len == 8'd1) && strb_full_q && (&up_slc_wstrb);

  // ==========================================================================
  // Beat register
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wbeat_valid_q <= 1'b0;
      wdone_valid_q <= 1'b0;
    end else begin
      wbeat_valid_q <= w_take && !head.refused;
      wdone_valid_q <= head_pop;
    end
  end

  always_ff @(posedge clk) begin
    if (w_take) begin
      wbeat_entry_q <= head.entry;
      wbeat_half_q  <= head.half ^ beat_q[0];
      wdone_full_q  <= beat_full;
    end
  end

  // A refused write's beats are dropped, so its data is not loaded.
  always_ff @(posedge clk) begin
    if (w_take && !head.refused) begin
      wbeat_data_q <= up_slc_wdata;
      wbeat_strb_q <= up_slc_wstrb;
    end
  end

  assign ing_lbf_wbeat_valid = wbeat_valid_q;
  assign ing_lbf_wbeat_entry = wbeat_entry_q;
  assign ing_lbf_wbeat_half  = wbeat_half_q;
  assign ing_lbf_wbeat_data  = wbeat_data_q;
  assign ing_lbf_wbeat_strb  = wbeat_strb_q;

  assign ing_trk_wdone_valid = wdone_valid_q;
  assign ing_trk_wdone_entry = wbeat_entry_q;
  assign ing_trk_wdone_full  = wdone_full_q;

endmodule
