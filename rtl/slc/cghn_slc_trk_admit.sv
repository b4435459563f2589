// ============================================================================
// cghn_slc_trk_admit.sv : free entry, line and ID chain CAMs
// ============================================================================

module cghn_slc_trk_admit
  import cghn_slc_pkg::*;
(
    input  logic     clk,
    input  logic     rst_n,
    input  logic     ing_trk_adm_valid,
    input  logic     adm_write,
    input  id_t      adm_id,
    input  set_t     adm_set,
    input  tag_t     adm_tag,
    input  logic     adm_refused,
    output logic     trk_ing_adm_ready,
    output trk_t     trk_ing_adm_entry,
    input  trk_vec_t entry_live,
    input  trk_vec_t entry_refused,
    input  trk_vec_t entry_write,
    input  id_t      entry_id         [TRK_DEPTH],
    input  set_t     entry_set        [TRK_DEPTH],
    input  tag_t     entry_tag        [TRK_DEPTH],
    input  trk_vec_t entry_line_tail,
    input  trk_vec_t entry_id_tail,
    input  trk_vec_t entry_rsp_sent,
    input  trk_vec_t retire_grant,
    input  trk_vec_t rsp_rdone_vec,
    input  trk_vec_t rsp_bdone_vec,
    output trk_vec_t admit_onehot,
    output logic     admit_line_wait,
    output trk_t     admit_line_pred,
    output logic     admit_id_wait,
    output trk_t     admit_id_pred,
    output trk_vec_t line_link,
    output trk_vec_t id_link
);

  // ==========================================================================
  // Free entry
  // ==========================================================================

  logic     free_valid_q;
  trk_vec_t free_onehot_q;
  trk_t     free_index_q;
  trk_vec_t free_vec;
  logic     free_next_valid;
  trk_vec_t free_next_onehot;
  trk_t     free_next_index;
  logic     admit_valid;

  // The entry for the next admission is chosen a cycle ahead from the free
  // entries, less the one taken in this cycle. An entry that retires in this
  // cycle is offered from the next.
  assign free_vec = ~entry_live & ~(admit_valid ? free_onehot_q : '0);

  cghn_first_one_prefix #(
      .N(TRK_DEPTH)
  ) u_free_pick (
      .first_vector(free_vec),
      .first_found (free_next_valid),
      .first_onehot(free_next_onehot),
      .first_index (free_next_index)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_valid_q  <= 1'b0;
      free_onehot_q <= '0;
      free_index_q  <= '0;
    end else begin
      free_valid_q  <= free_next_valid;
      free_onehot_q <= free_next_onehot;
      free_index_q  <= free_next_index;
    end
  end

  assign trk_ing_adm_ready = free_valid_q;
  assign trk_ing_adm_entry = free_index_q;
  assign admit_valid       = ing_trk_adm_valid && free_valid_q;
  assign admit_onehot      = admit_valid ? free_onehot_q : '0;

  // ==========================================================================
  // Line and ID CAMs
  // ==========================================================================

  trk_vec_t line_match;
  trk_vec_t id_match;
  trk_vec_t id_done;

  assign id_done = adm_write ? rsp_bdone_vec : rsp_rdone_vec;

  // Each line and each ID of a direction has at most one tail, so both
  // match vectors are one-hot and their indices are plain ORs.
  always_comb begin
    for (int i = 0; i < TRK_DEPTH; i++) begin
      line_match[i] = entry_live[i] && !entry_refused[i] && entry_line_tail[i]
          && (entry_set[i] == adm_set) && (entry_tag[i] == adm_tag);
      id_match[i] = entry_live[i] && entry_id_tail[i]
          && (entry_write[i] == adm_write) && (entry_id[i] == adm_id);
    end
  end

  always_comb begin
    admit_line_pred = '0;
    admit_id_pred   = '0;
    for (int i = 0; i < TRK_DEPTH; i++) begin
      if (line_match[i]) begin
        admit_line_pred = admit_line_pred | trk_t'(i);
      end
      if (id_match[i]) begin
        admit_id_pred = admit_id_pred | trk_t'(i);
      end
    end
  end

  // A tail that retires in this cycle leaves no wait behind it, and neither
  // does one that sends its last beat in this cycle.
  assign admit_line_wait = !adm_refused && ((line_match & ~retire_grant) != '0);
  assign admit_id_wait   = (id_match & ~entry_rsp_sent & ~id_done) != '0;

  assign line_link       = (admit_valid && !adm_refused) ? line_match : '0;
  assign id_link         = admit_valid ? id_match : '0;

endmodule
