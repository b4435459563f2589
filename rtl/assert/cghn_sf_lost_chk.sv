// ============================================================================
// cghn_sf_lost_chk.sv : assertions for the lost-line table
// ============================================================================

// The checker reads only some fields of the status and the moved entry.
/* verilator lint_off UNUSEDSIGNAL */
module cghn_sf_lost_chk
  import cghn_pkg::*;
(
    input logic                            clk,
    input logic                            rst_n,
    input logic                            sf_lost_insert_d,
    input lost_line_t                      sf_lost_insert_entry_d,
    input logic                            sf_lost_clear_d,
    input logic                            lost_sf_hit_d,
    input logic                            lost_sf_full_d,
    input logic                            lost_sf_probe_room_d,
    input logic                            sf_lost_poison_d,
    input lost_status_t                    sf_reg_lost_status,
    input logic         [LOST_ENTRIES-1:0] valid_q,
    input lost_line_t   [LOST_ENTRIES-1:0] entry_q,
    input logic         [LOST_ENTRIES-1:0] insert_onehot,
    input logic         [LOST_ENTRIES-1:0] clear_vector,
    input logic                            filter_q
);

  // The disable iff samples the asynchronous reset, not a flop input.
  /* verilator lint_off SYNCASYNCNET */

  localparam int PROBE_LIMIT = LOST_ENTRIES - LOST_RESERVE;

  logic duplicate;
  logic insert_present;

  always_comb begin
    duplicate      = 1'b0;
    insert_present = 1'b0;
    for (int i = 0; i < LOST_ENTRIES; i++) begin
      if (valid_q[i] && entry_q[i].line == sf_lost_insert_entry_d.line) begin
        insert_present = 1'b1;
      end
      for (int j = i + 1; j < LOST_ENTRIES; j++) begin
        if (valid_q[i] && valid_q[j] && entry_q[i].line == entry_q[j].line) begin
          duplicate = 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Table contents
  // ==========================================================================

  assert property (@(posedge clk) disable iff (!rst_n) !duplicate)
  else $error("cghn_sf_lost: one line held in two entries");

  assert property (@(posedge clk) disable iff (!rst_n) sf_lost_insert_d |-> !insert_present)
  else $error("cghn_sf_lost: inserted line already in the table");

  assert property (@(posedge clk) disable iff (!rst_n) sf_lost_insert_d |-> !lost_sf_full_d)
  else $error("cghn_sf_lost: insert into a full table");

  assert property (@(posedge clk) disable iff (!rst_n) sf_lost_insert_d |-> $onehot(insert_onehot))
  else $error("cghn_sf_lost: insert took no entry or more than one");

  assert property (@(posedge clk) disable iff (!rst_n) (insert_onehot & valid_q) == '0)
  else $error("cghn_sf_lost: insert over a valid entry");

  assert property (@(posedge clk) disable iff (!rst_n) (clear_vector & ~valid_q) == '0)
  else $error("cghn_sf_lost: clear of an invalid entry");

  assert property (@(posedge clk) disable iff (!rst_n) sf_lost_clear_d |-> lost_sf_hit_d)
  else $error("cghn_sf_lost: MakeInvalid clear without a hit");

  assert property (@(posedge clk) disable iff (!rst_n) sf_lost_clear_d |-> !sf_lost_insert_d)
  else $error("cghn_sf_lost: one op both moves and clears");

  // An entry changes only by its own insert or clear.
  for (genvar i = 0; i < LOST_ENTRIES; i++) begin : g_entry
    assert property (@(posedge clk) disable iff (!rst_n)
        valid_q[i] && !clear_vector[i] |=> valid_q[i] && $stable(
        entry_q[i]
    ))
    else $error("cghn_sf_lost: entry %0d changed without a clear", i);

    assert property (@(posedge clk) disable iff (!rst_n)
        !valid_q[i] && !insert_onehot[i] |=> !valid_q[i])
    else $error("cghn_sf_lost: entry %0d became valid without an insert", i);
  end

  // ==========================================================================
  // Status
  // ==========================================================================

  assert property (@(posedge clk) disable iff (!rst_n) int'(sf_reg_lost_status.count) == $countones(
      valid_q
  ))
  else $error("cghn_sf_lost: count differs from the valid entries");

  assert property (@(posedge clk) disable iff (!rst_n) lost_sf_full_d == (valid_q == '1))
  else $error("cghn_sf_lost: full flag differs from the valid entries");

  assert property (@(posedge clk) disable iff (!rst_n) lost_sf_probe_room_d == ($countones(
      valid_q
  ) < PROBE_LIMIT))
  else $error("cghn_sf_lost: probe room flag differs from the count");

  assert property (@(posedge clk) disable iff (!rst_n) sf_lost_poison_d |=> filter_q)
  else $error("cghn_sf_lost: poison left in the filter without the filter flag");

  // ==========================================================================
  // Covers
  // ==========================================================================

  cover property (@(posedge clk) disable iff (!rst_n) sf_lost_insert_d && !lost_sf_probe_room_d);
  cover property (@(posedge clk) disable iff (!rst_n) lost_sf_full_d);
  cover property (@(posedge clk) disable iff (!rst_n) sf_lost_clear_d);

endmodule
/* verilator lint_on UNUSEDSIGNAL */
