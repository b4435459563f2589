// ============================================================================
// cghn_slc_ing_chk.sv : assertions for the slice ingress
// ============================================================================

// A checker reads only the fields it checks.
/* verilator lint_off UNUSEDSIGNAL */
module cghn_slc_ing_chk
  import cghn_slc_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
    input inst_t            soc_slc_instance,
    input logic             mnt_ing_init_done,
    input logic             up_slc_arvalid,
    input logic             slc_up_arready,
    input id_t              up_slc_arid,
    input addr_t            up_slc_araddr,
    input logic       [7:0] up_slc_arlen,
    input logic       [2:0] up_slc_arsize,
    input logic       [1:0] up_slc_arburst,
    input logic             up_slc_arlock,
    input logic       [3:0] up_slc_arcache,
    input logic       [3:0] up_slc_arqos,
    input part_t            up_slc_aruser,
    input logic             up_slc_awvalid,
    input logic             slc_up_awready,
    input id_t              up_slc_awid,
    input addr_t            up_slc_awaddr,
    input logic       [7:0] up_slc_awlen,
    input logic       [2:0] up_slc_awsize,
    input logic       [1:0] up_slc_awburst,
    input logic             up_slc_awlock,
    input logic       [3:0] up_slc_awcache,
    input logic       [3:0] up_slc_awqos,
    input part_t            up_slc_awuser,
    input logic             up_slc_wvalid,
    input logic             slc_up_wready,
    input data_t            up_slc_wdata,
    input strb_t            up_slc_wstrb,
    input logic             up_slc_wlast,
    input logic             ing_trk_adm_valid,
    input adm_req_t         ing_trk_adm_req,
    input logic             trk_ing_adm_ready,
    input trk_t             trk_ing_adm_entry,
    input logic             ing_lbf_clear_valid,
    input trk_t             ing_lbf_clear_entry,
    input logic             ing_lbf_wbeat_valid,
    input trk_t             ing_lbf_wbeat_entry,
    input logic             ing_lbf_wbeat_half,
    input data_t            ing_lbf_wbeat_data,
    input strb_t            ing_lbf_wbeat_strb,
    input logic             ing_trk_wdone_valid,
    input trk_t             ing_trk_wdone_entry,
    input logic             ing_trk_wdone_full,
    input logic             ing_reg_log_valid,
    input log_entry_t       ing_reg_log_entry
);

  // The disable iff samples the asynchronous reset, not a flop input.
  /* verilator lint_off SYNCASYNCNET */

  localparam int HALF_BIT = $clog2(STRB_W);
  localparam int QUEUE_DEPTH = TRK_DEPTH;

  // Address channel as accepted
  typedef struct packed {
    id_t        id;
    addr_t      addr;
    logic [7:0] len;
    logic [2:0] size;
    logic [1:0] burst;
    logic       lock;
    logic [3:0] cache;
    logic [3:0] qos;
    part_t      user;
  } ax_t;

  // Admitted write, in admission order
  typedef struct packed {
    trk_t       entry;
    logic [7:0] len;
    logic       half;
    logic       refused;
  } write_t;

  ax_t    ar;
  ax_t    aw;
  logic   ar_take;
  logic   aw_take;
  logic   w_take;
  logic   adm_fire;
  logic   ar_held_q;
  logic   aw_held_q;
  ax_t    ar_held;
  ax_t    aw_held;
  longint cycle_q;
  longint ar_stamp_q;
  longint aw_stamp_q;
  ax_t    admitted;
  logic   form_ok;
  resp_t  expected_err;
  write_t queue_q        [QUEUE_DEPTH];
  int     tail_q;
  int     beat_ptr_q;
  int     done_ptr_q;
  int     beat_q;
  logic   full_q;
  write_t beat_write;
  logic   beat_last;
  logic   beat_full;
  logic   expect_wbeat_q;
  logic   expect_wdone_q;
  trk_t   expect_entry_q;
  logic   expect_half_q;
  data_t  expect_data_q;
  strb_t  expect_strb_q;
  logic   expect_full_q;

  assign ar = '{
          id: up_slc_arid,
          addr: up_slc_araddr,
          len: up_slc_arlen,
          size: up_slc_arsize,
          burst: up_slc_arburst,
          lock: up_slc_arlock,
          cache: up_slc_arcache,
          qos: up_slc_arqos,
          user: up_slc_aruser
      };
  assign aw = '{
          id: up_slc_awid,
          addr: up_slc_awaddr,
          len: up_slc_awlen,
          size: up_slc_awsize,
          burst: up_slc_awburst,
          lock: up_slc_awlock,
          cache: up_slc_awcache,
          qos: up_slc_awqos,
          user: up_slc_awuser
      };

  assign ar_take = up_slc_arvalid && slc_up_arready;
  assign aw_take = up_slc_awvalid && slc_up_awready;
  assign w_take = up_slc_wvalid && slc_up_wready;
  assign adm_fire = ing_trk_adm_valid && trk_ing_adm_ready;

  // ==========================================================================
  // Upstream handshakes
  // ==========================================================================

  assert property (@(posedge clk) disable iff (!rst_n)
    up_slc_arvalid && !slc_up_arready |=> up_slc_arvalid && $stable(
      ar
  ))
  else $error("cghn_slc_ingress: AR changed before it was taken");

  assert property (@(posedge clk) disable iff (!rst_n)
    up_slc_awvalid && !slc_up_awready |=> up_slc_awvalid && $stable(
      aw
  ))
  else $error("cghn_slc_ingress: AW changed before it was taken");

  assert property (@(posedge clk) disable iff (!rst_n)
    up_slc_wvalid && !slc_up_wready
    |=> up_slc_wvalid && $stable(
      {up_slc_wdata, up_slc_wstrb, up_slc_wlast}
  ))
  else $error("cghn_slc_ingress: W changed before it was taken");

  // Nothing is taken before the init walk ends.
  assert property (@(posedge clk) disable iff (!rst_n)
    !mnt_ing_init_done |-> !slc_up_arready && !slc_up_awready && !slc_up_wready)
  else $error("cghn_slc_ingress: ready before init done");

  assert property (@(posedge clk) disable iff (!rst_n) mnt_ing_init_done |=> mnt_ing_init_done)
  else $error("cghn_slc_ingress: init done fell");

  // ==========================================================================
  // Admission
  // ==========================================================================

  assert property (@(posedge clk) disable iff (!rst_n)
    ing_trk_adm_valid && !trk_ing_adm_ready |=> ing_trk_adm_valid && $stable(
      ing_trk_adm_req
  ))
  else $error("cghn_slc_ingress: admission changed while stalled");

  // Model of the input registers with the cycle of each acceptance
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_q <= 0;
    end else begin
      cycle_q <= cycle_q + 1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_held_q <= 1'b0;
      aw_held_q <= 1'b0;
    end else begin
      if (ar_take) begin
        ar_held_q <= 1'b1;
      end else if (adm_fire && !ing_trk_adm_req.write) begin
        ar_held_q <= 1'b0;
      end
      if (aw_take) begin
        aw_held_q <= 1'b1;
      end else if (adm_fire && ing_trk_adm_req.write) begin
        aw_held_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ar_take) begin
      ar_held    <= ar;
      ar_stamp_q <= cycle_q;
    end
    if (aw_take) begin
      aw_held    <= aw;
      aw_stamp_q <= cycle_q;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
    adm_fire |-> (ing_trk_adm_req.write ? aw_held_q : ar_held_q))
  else $error("cghn_slc_ingress: admission without an accepted request");

  // Older first, and AR first when both were taken in one cycle
  assert property (@(posedge clk) disable iff (!rst_n)
    adm_fire && ing_trk_adm_req.write |-> !ar_held_q || (aw_stamp_q < ar_stamp_q))
  else $error("cghn_slc_ingress: write admitted ahead of an older read");

  assert property (@(posedge clk) disable iff (!rst_n)
    adm_fire && !ing_trk_adm_req.write |-> !aw_held_q || (ar_stamp_q <= aw_stamp_q))
  else $error("cghn_slc_ingress: read admitted ahead of an older write");

  // Fields and checks of the admitted request
  assign admitted = ing_trk_adm_req.write ? aw_held : ar_held;

  always_comb begin
    form_ok = 1'b0;
    if ((admitted.size == AXI_SIZE_32) && (admitted.len < 8'd2)) begin
      case (admitted.burst)
        AXI_BURST_INCR: form_ok = (admitted.len == 8'd0) || !admitted.addr[HALF_BIT];
        AXI_BURST_WRAP: form_ok = (admitted.len == 8'd1) && (admitted.addr[HALF_BIT-1:0] == '0);
        default: form_ok = 1'b0;
      endcase
    end
    if (admitted.addr[7:6] != soc_slc_instance) begin
      expected_err = AXI_DECERR;
    end else begin
      expected_err = form_ok ? AXI_OKAY : AXI_SLVERR;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
    adm_fire |-> (ing_trk_adm_req.id == admitted.id) && (ing_trk_adm_req.addr == admitted.addr)
      && (ing_trk_adm_req.len == admitted.len) && (ing_trk_adm_req.user == admitted.user)
      && (ing_trk_adm_req.alloc_hint
          == (ing_trk_adm_req.write ? admitted.cache[3] : admitted.cache[2])))
  else $error("cghn_slc_ingress: admitted fields differ from the accepted request");

  assert property (@(posedge clk) disable iff (!rst_n)
    adm_fire |-> ing_trk_adm_req.err == expected_err)
  else $error("cghn_slc_ingress: wrong check result");

  // Refusal log and strobe clear
  assert property (@(posedge clk) disable iff (!rst_n)
    ing_reg_log_valid == (adm_fire && (ing_trk_adm_req.err != AXI_OKAY)))
  else $error("cghn_slc_ingress: log entry without a refused admission");

  assert property (@(posedge clk) disable iff (!rst_n)
    ing_reg_log_valid |-> (ing_reg_log_entry.cause
                           == ((ing_trk_adm_req.err == AXI_DECERR) ? CAUSE_ADDRESS : CAUSE_FORM))
      && (ing_reg_log_entry.id == ing_trk_adm_req.id)
      && (ing_reg_log_entry.user == ing_trk_adm_req.user)
      && (ing_reg_log_entry.addr == ing_trk_adm_req.addr))
  else $error("cghn_slc_ingress: wrong log entry");

  assert property (@(posedge clk) disable iff (!rst_n)
    ing_lbf_clear_valid
    == (adm_fire && ing_trk_adm_req.write && (ing_trk_adm_req.err == AXI_OKAY)))
  else $error("cghn_slc_ingress: strobe clear without a write admission");

  assert property (@(posedge clk) disable iff (!rst_n)
    ing_lbf_clear_valid |-> ing_lbf_clear_entry == trk_ing_adm_entry)
  else $error("cghn_slc_ingress: strobe clear of another entry");

  // ==========================================================================
  // Write beats
  // ==========================================================================

  // Admitted writes in order, with one pointer for the beats taken and one
  // for the write completions
  always_ff @(posedge clk) begin
    if (adm_fire && ing_trk_adm_req.write) begin
      queue_q[tail_q%QUEUE_DEPTH] <= '{
          entry: trk_ing_adm_entry,
          len: ing_trk_adm_req.len,
          half: ing_trk_adm_req.addr[HALF_BIT],
          refused: ing_trk_adm_req.err != AXI_OKAY
      };
    end
  end

  assign beat_write = queue_q[beat_ptr_q%QUEUE_DEPTH];
  assign beat_last  = beat_q == int'(beat_write.len);
  assign beat_full  = !beat_write.refused && (beat_write.len == 8'd1) && full_q && (&up_slc_wstrb);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail_q     <= 0;
      beat_ptr_q <= 0;
      done_ptr_q <= 0;
      beat_q     <= 0;
      full_q     <= 1'b1;
    end else begin
      if (adm_fire && ing_trk_adm_req.write) begin
        tail_q <= tail_q + 1;
      end
      if (w_take) begin
        beat_ptr_q <= beat_last ? beat_ptr_q + 1 : beat_ptr_q;
        beat_q     <= beat_last ? 0 : beat_q + 1;
        full_q     <= beat_last || (full_q && (&up_slc_wstrb));
      end
      if (ing_trk_wdone_valid) begin
        done_ptr_q <= done_ptr_q + 1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expect_wbeat_q <= 1'b0;
      expect_wdone_q <= 1'b0;
    end else begin
      expect_wbeat_q <= w_take && !beat_write.refused;
      expect_wdone_q <= w_take && beat_last;
    end
  end

  always_ff @(posedge clk) begin
    if (w_take) begin
      expect_entry_q <= beat_write.entry;
      expect_half_q  <= beat_write.half ^ beat_q[0];
      expect_data_q  <= up_slc_wdata;
      expect_strb_q  <= up_slc_wstrb;
      expect_full_q  <= beat_full;
    end
  end

  // No W before its AW
  assert property (@(posedge clk) disable iff (!rst_n) w_take |-> beat_ptr_q < tail_q)
  else $error("cghn_slc_ingress: W taken before its write was admitted");

  assert property (@(posedge clk) disable iff (!rst_n) tail_q - done_ptr_q <= QUEUE_DEPTH)
  else $error("cghn_slc_ingress: more writes waiting for data than entries");

  // Beats of refused writes do not reach the line buffer.
  assert property (@(posedge clk) disable iff (!rst_n) ing_lbf_wbeat_valid == expect_wbeat_q)
  else $error("cghn_slc_ingress: line buffer beat without a taken beat");

  assert property (@(posedge clk) disable iff (!rst_n)
    ing_lbf_wbeat_valid |-> (ing_lbf_wbeat_entry == expect_entry_q)
      && (ing_lbf_wbeat_half == expect_half_q) && (ing_lbf_wbeat_data == expect_data_q)
      && (ing_lbf_wbeat_strb == expect_strb_q))
  else $error("cghn_slc_ingress: wrong line buffer beat");

  assert property (@(posedge clk) disable iff (!rst_n) ing_trk_wdone_valid == expect_wdone_q)
  else $error("cghn_slc_ingress: write done without its last beat");

  assert property (@(posedge clk) disable iff (!rst_n)
    ing_trk_wdone_valid |-> (ing_trk_wdone_entry == queue_q[done_ptr_q%QUEUE_DEPTH].entry)
      && (ing_trk_wdone_entry == expect_entry_q) && (ing_trk_wdone_full == expect_full_q))
  else $error("cghn_slc_ingress: wrong write done");

  // ==========================================================================
  // Control known
  // ==========================================================================

  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        slc_up_arready,
        slc_up_awready,
        slc_up_wready,
        ing_trk_adm_valid,
        ing_lbf_clear_valid,
        ing_lbf_wbeat_valid,
        ing_trk_wdone_valid,
        ing_reg_log_valid
      }
  ))
  else $error("cghn_slc_ingress: unknown control");

  assert property (@(posedge clk) disable iff (!rst_n) ing_trk_adm_valid |-> !$isunknown(
      ing_trk_adm_req
  ))
  else $error("cghn_slc_ingress: unknown admission");

endmodule
