// ============================================================================
// cghn_sf_norm.sv : snoop filter entry normalization rule
// ============================================================================

module cghn_sf_norm
  import cghn_pkg::*;
(
    input  sf_entry_t norm_entry_in,
    input  logic      norm_exempt,
    output sf_entry_t norm_entry_out
);

  logic owner_held;
  logic empty;
  logic to_invalid;

  assign owner_held = cl_bit(norm_entry_in.presence, norm_entry_in.owner);
  assign empty      = norm_entry_in.presence == '0;

  // A poisoned entry keeps its state with any presence, even none.
  always_comb begin
    to_invalid = 1'b0;
    case (norm_entry_in.state)
      SF_INV:  to_invalid = 1'b1;
      SF_SC:   to_invalid = empty;
      SF_UQ:   to_invalid = !owner_held;
      SF_OW:   to_invalid = empty;
      default: to_invalid = 1'b1;
    endcase
  end

  always_comb begin
    norm_entry_out = norm_entry_in;
    if (!norm_exempt) begin
      if (to_invalid) begin
        norm_entry_out.state    = SF_INV;
        norm_entry_out.presence = '0;
        norm_entry_out.owner    = '0;
      end else if (norm_entry_in.state == SF_OW && !owner_held) begin
        norm_entry_out.state = SF_SC;
        norm_entry_out.owner = '0;
      end
    end
  end

endmodule
