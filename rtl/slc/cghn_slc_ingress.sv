// ============================================================================
// cghn_slc_ingress.sv : upstream AR/AW checks, admission and write data
// ============================================================================

module cghn_slc_ingress
  import cghn_slc_pkg::*;
(
    input  logic             clk,
    input  logic             rst_n,
    input  inst_t            soc_slc_instance,
    input  logic             mnt_ing_init_done,
    input  logic             up_slc_arvalid,
    output logic             slc_up_arready,
    input  id_t              up_slc_arid,
    input  addr_t            up_slc_araddr,
    input  logic       [7:0] up_slc_arlen,
    input  logic       [2:0] up_slc_arsize,
    input  logic       [1:0] up_slc_arburst,
    // Lock and QoS are ignored, and only the allocate hint of the cache
    // attributes is used.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic             up_slc_arlock,
    input  logic       [3:0] up_slc_arcache,
    input  logic       [3:0] up_slc_arqos,
    /* verilator lint_on UNUSEDSIGNAL */
    input  part_t            up_slc_aruser,
    input  logic             up_slc_awvalid,
    output logic             slc_up_awready,
    input  id_t              up_slc_awid,
    input  addr_t            up_slc_awaddr,
    input  logic       [7:0] up_slc_awlen,
    input  logic       [2:0] up_slc_awsize,
    input  logic       [1:0] up_slc_awburst,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic             up_slc_awlock,
    input  logic       [3:0] up_slc_awcache,
    input  logic       [3:0] up_slc_awqos,
    /* verilator lint_on UNUSEDSIGNAL */
    input  part_t            up_slc_awuser,
    input  logic             up_slc_wvalid,
    output logic             slc_up_wready,
    input  data_t            up_slc_wdata,
    input  strb_t            up_slc_wstrb,
    // The beat count comes from AWLEN, so WLAST is not checked.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic             up_slc_wlast,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic             ing_trk_adm_valid,
    output adm_req_t         ing_trk_adm_req,
    input  logic             trk_ing_adm_ready,
    input  trk_t             trk_ing_adm_entry,
    output logic             ing_lbf_clear_valid,
    output trk_t             ing_lbf_clear_entry,
    output logic             ing_lbf_wbeat_valid,
    output trk_t             ing_lbf_wbeat_entry,
    output logic             ing_lbf_wbeat_half,
    output data_t            ing_lbf_wbeat_data,
    output strb_t            ing_lbf_wbeat_strb,
    output logic             ing_trk_wdone_valid,
    output trk_t             ing_trk_wdone_entry,
    output logic             ing_trk_wdone_full,
    output logic             ing_reg_log_valid,
    output log_entry_t       ing_reg_log_entry
);

  localparam int BEAT_OFFSET_W = $clog2(STRB_W);
  localparam int HALF_BIT = BEAT_OFFSET_W;
  localparam int WRITE_DEPTH = 8;

  // Address channel fields kept by the input registers
  typedef struct packed {
    id_t        id;
    addr_t      addr;
    logic [7:0] len;
    logic [2:0] size;
    logic [1:0] burst;
    logic       alloc_hint;
    part_t      user;
  } ax_req_t;

  logic    init_done_q;
  logic    ar_take;
  logic    aw_take;
  logic    ar_valid_q;
  logic    aw_valid_q;
  ax_req_t ar_q;
  ax_req_t aw_q;
  logic    aw_older_q;
  logic    ar_keep;
  logic    aw_keep;
  logic    pick_write;
  ax_req_t pick_req;
  logic    form_ok;
  resp_t   pick_err;
  logic    write_room;
  logic    adm_fire;
  logic    ar_admit;
  logic    aw_admit;
  logic    pick_refused;

  // ==========================================================================
  // Input registers
  // ==========================================================================

  // Nothing is taken upstream until the init walk has ended.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_done_q <= 1'b0;
    end else begin
      init_done_q <= mnt_ing_init_done;
    end
  end

  assign slc_up_arready = init_done_q && (!ar_valid_q || ar_admit);
  assign slc_up_awready = init_done_q && (!aw_valid_q || aw_admit);
  assign ar_take        = up_slc_arvalid && slc_up_arready;
  assign aw_take        = up_slc_awvalid && slc_up_awready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_valid_q <= 1'b0;
    end else if (ar_take || ar_admit) begin
      ar_valid_q <= ar_take;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_valid_q <= 1'b0;
    end else if (aw_take || aw_admit) begin
      aw_valid_q <= aw_take;
    end
  end

  always_ff @(posedge clk) begin
    if (ar_take) begin
      ar_q <= '{
          id: up_slc_arid,
          addr: up_slc_araddr,
          len: up_slc_arlen,
          size: up_slc_arsize,
          burst: up_slc_arburst,
          alloc_hint: up_slc_arcache[2],
          user: up_slc_aruser
      };
    end
  end

  always_ff @(posedge clk) begin
    if (aw_take) begin
      aw_q <= '{
          id: up_slc_awid,
          addr: up_slc_awaddr,
          len: up_slc_awlen,
          size: up_slc_awsize,
          burst: up_slc_awburst,
          alloc_hint: up_slc_awcache[3],
          user: up_slc_awuser
      };
    end
  end

  // ==========================================================================
  // Acceptance order
  // ==========================================================================

  // Set while both registers hold and the AW was taken in an earlier cycle
  // than the AR. Requests taken in one cycle leave AR first.
  assign ar_keep = ar_valid_q && !ar_admit;
  assign aw_keep = aw_valid_q && !aw_admit;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_older_q <= 1'b0;
    end else begin
      aw_older_q <= aw_keep && (ar_take || (ar_keep && aw_older_q));
    end
  end

  // ==========================================================================
  // Checks
  // ==========================================================================

  assign pick_write = aw_valid_q && (!ar_valid_q || aw_older_q);
  assign pick_req   = pick_write ? aw_q : ar_q;

  // One 32-byte beat or two beats that stay in the line
  always_comb begin
    form_ok = 1'b0;
    if (pick_req.size == AXI_SIZE_32) begin
      if (pick_req.burst == AXI_BURST_INCR) begin
        form_ok = (pick_req.len == 8'd0) || ((pick_req.len == 8'd1) && !pick_req.addr[HALF_BIT]);
      end else if (pick_req.burst == AXI_BURST_WRAP) begin
        form_ok = (pick_req.len == 8'd1) && (pick_req.addr[BEAT_OFFSET_W-1:0] == '0);
      end
    end
  end

  always_comb begin
    if (pick_req.addr[IL_LSB+:IL_W] != soc_slc_instance) begin
      pick_err = AXI_DECERR;
    end else if (!form_ok) begin
      pick_err = AXI_SLVERR;
    end else begin
      pick_err = AXI_OKAY;
    end
  end

  assign pick_refused = pick_err != AXI_OKAY;

  // ==========================================================================
  // Admission
  // ==========================================================================

  // A write also needs a place in the write data queue. The older request
  // waits for it even when the other register could go, to keep admission
  // in acceptance order.
  assign ing_trk_adm_valid = (ar_valid_q || aw_valid_q) && (!pick_write || write_room);
  assign ing_trk_adm_req = '{
          write: pick_write,
          id: pick_req.id,
          addr: pick_req.addr,
          len: pick_req.len,
          user: pick_req.user,
          alloc_hint: pick_req.alloc_hint,
          err: pick_err
      };

  assign adm_fire = ing_trk_adm_valid && trk_ing_adm_ready;
  assign ar_admit = adm_fire && !pick_write;
  assign aw_admit = adm_fire && pick_write;

  assign ing_lbf_clear_valid = aw_admit && !pick_refused;
  assign ing_lbf_clear_entry = trk_ing_adm_entry;

  // Refusal log
  assign ing_reg_log_valid = adm_fire && pick_refused;
  assign ing_reg_log_entry = '{
          cause: (pick_err == AXI_DECERR) ? CAUSE_ADDRESS : CAUSE_FORM,
          id: pick_req.id,
          user: pick_req.user,
          addr: pick_req.addr
      };

  // ==========================================================================
  // Write data
  // ==========================================================================

  cghn_slc_ing_wdat #(
      .DEPTH(WRITE_DEPTH)
  ) u_wdat (
      .clk                (clk),
      .rst_n              (rst_n),
      .init_done          (init_done_q),
      .write_push         (aw_admit),
      .write_room         (write_room),
      .write_entry        (trk_ing_adm_entry),
      .write_len          (pick_req.len),
      .write_half         (pick_req.addr[HALF_BIT]),
      .write_refused      (pick_refused),
      .up_slc_wvalid      (up_slc_wvalid),
      .slc_up_wready      (slc_up_wready),
      .up_slc_wdata       (up_slc_wdata),
      .up_slc_wstrb       (up_slc_wstrb),
      .ing_lbf_wbeat_valid(ing_lbf_wbeat_valid),
      .ing_lbf_wbeat_entry(ing_lbf_wbeat_entry),
      .ing_lbf_wbeat_half (ing_lbf_wbeat_half),
      .ing_lbf_wbeat_data (ing_lbf_wbeat_data),
      .ing_lbf_wbeat_strb (ing_lbf_wbeat_strb),
      .ing_trk_wdone_valid(ing_trk_wdone_valid),
      .ing_trk_wdone_entry(ing_trk_wdone_entry),
      .ing_trk_wdone_full (ing_trk_wdone_full)
  );

endmodule
