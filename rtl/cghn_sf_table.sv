// ============================================================================
// cghn_sf_table.sv : home protocol decision table for one lookup
// ============================================================================

module cghn_sf_table
  import cghn_pkg::*;
(
    input  req_op_e    table_req_op,
    input  cl_t        table_requester,
    input  tag_t       table_tag,
    input  logic       table_hit,
    input  sf_entry_t  table_entry,
    input  cl_vec_t    table_fenced,
    input  logic       table_lost,
    output logic       table_poison,
    output logic       table_illegal,
    output logic       table_allocate,
    output logic       table_write,
    output sf_entry_t  table_new_entry,
    output snp_op_e    table_snp_op,
    output cl_vec_t    table_snp_targets,
    output logic       table_mem_read,
    output logic       table_mem_read_on_miss,
    output resp_kind_e table_resp,
    output grant_e     table_grant,
    output grant_e     table_grant_if_dirty,
    output logic       table_data_expected,
    output cl_t        table_data_source,
    output logic       table_wb_write,
    output logic       table_owner_present,
    output cl_t        table_owner,
    output cl_vec_t    table_holders,
    output sf_state_e  table_old_state
);

  // ==========================================================================
  // Entry as seen by the requester
  // ==========================================================================

  sf_state_e state;
  cl_t       owner;
  cl_vec_t   holders;
  cl_vec_t   requester_bit;
  cl_vec_t   owner_bit;
  cl_vec_t   others;
  cl_vec_t   owner_target;
  cl_vec_t   sharers;
  logic      owned;
  logic      owner_present;
  logic      poisoned;
  logic      requester_owns;
  logic      requester_holds;
  logic      is_sc;
  logic      is_uq;
  logic      is_ow;
  sf_entry_t unique_requester;
  sf_entry_t invalid_entry;

  // Fenced clusters are masked out of every presence vector read.
  assign state           = table_hit ? table_entry.state : SF_INV;
  assign owner           = table_entry.owner;
  assign holders         = table_hit ? table_entry.presence & ~table_fenced : '0;
  assign requester_bit   = cl_onehot(table_requester);
  assign owner_bit       = cl_onehot(owner);
  assign others          = holders & ~requester_bit;
  assign owned           = state == SF_UQ || state == SF_OW;
  assign owner_present   = owned && cl_bit(holders, owner);
  assign poisoned        = (owned && !cl_bit(holders, owner)) || table_lost;
  assign requester_owns  = owner_present && owner == table_requester;
  assign requester_holds = cl_bit(holders, table_requester);
  assign owner_target    = others & owner_bit;
  assign sharers         = holders & ~owner_bit;
  assign is_sc           = state == SF_SC;
  assign is_uq           = state == SF_UQ && owner_present && !requester_owns;
  assign is_ow           = state == SF_OW && owner_present;

  always_comb begin
    unique_requester          = '0;
    unique_requester.state    = SF_UQ;
    unique_requester.tag      = table_tag;
    unique_requester.presence = requester_bit;
    unique_requester.owner    = table_requester;
    invalid_entry             = '0;
    invalid_entry.tag         = table_tag;
  end

  // ==========================================================================
  // Outcome
  // ==========================================================================

  // Each branch names one cell of the table. UQ(R) and an SC entry with no
  // holder but R fall through to the INV cell for reads and upgrades; an SC
  // bit of R on a read is stale and counts as clear.
  always_comb begin
    table_poison             = 1'b0;
    table_illegal            = 1'b0;
    table_allocate           = 1'b0;
    table_write              = 1'b0;
    table_new_entry          = table_entry;
    table_new_entry.tag      = table_tag;
    table_new_entry.presence = holders;
    table_snp_op             = SNP_INVALID;
    table_snp_targets        = '0;
    table_mem_read           = 1'b0;
    table_mem_read_on_miss   = 1'b0;
    table_resp               = RESP_COMP;
    table_grant              = GRANT_I;
    table_grant_if_dirty     = GRANT_I;
    table_data_expected      = 1'b0;
    table_data_source        = owner;
    table_wb_write           = 1'b0;

    case (table_req_op)

      // ReadShared
      REQ_READ_SHARED: begin
        table_resp = RESP_DATA;
        if (poisoned) begin
          table_poison = 1'b1;
        end else if (state == SF_OW && requester_owns) begin
          table_illegal = 1'b1;
        end else if (is_ow || is_uq) begin
          table_write              = 1'b1;
          table_new_entry.state    = SF_OW;
          table_new_entry.presence = holders | requester_bit;
          table_snp_op             = SNP_SHARED;
          table_snp_targets        = owner_target;
          table_mem_read_on_miss   = is_uq;
          table_grant              = GRANT_SC;
          table_grant_if_dirty     = GRANT_SC;
          table_data_expected      = 1'b1;
        end else if (is_sc && others != '0) begin
          table_write              = 1'b1;
          table_new_entry.state    = SF_SC;
          table_new_entry.presence = others | requester_bit;
          table_new_entry.owner    = '0;
          table_mem_read           = 1'b1;
          table_grant              = GRANT_SC;
          table_grant_if_dirty     = GRANT_SC;
        end else begin
          table_allocate       = !table_hit;
          table_write          = 1'b1;
          table_new_entry      = unique_requester;
          table_mem_read       = 1'b1;
          table_grant          = GRANT_UC;
          table_grant_if_dirty = GRANT_UC;
        end
      end

      // ReadUnique, and Upgrade from a cluster the entry does not list
      REQ_READ_UNIQUE, REQ_UPGRADE: begin
        table_resp = RESP_DATA;
        if (poisoned) begin
          table_poison = 1'b1;
        end else if (state == SF_OW && requester_owns) begin
          if (table_req_op == REQ_UPGRADE) begin
            table_write          = 1'b1;
            table_new_entry      = unique_requester;
            table_snp_op         = SNP_INVALID;
            table_snp_targets    = others;
            table_resp           = RESP_COMP;
            table_grant          = GRANT_UD;
            table_grant_if_dirty = GRANT_UD;
          end else begin
            table_illegal = 1'b1;
          end
        end else if (is_ow) begin
          table_write          = 1'b1;
          table_new_entry      = unique_requester;
          table_snp_op         = SNP_UNIQUE;
          table_snp_targets    = others;
          table_grant          = GRANT_UD;
          table_grant_if_dirty = GRANT_UD;
          table_data_expected  = 1'b1;
        end else if (is_uq) begin
          table_write            = 1'b1;
          table_new_entry        = unique_requester;
          table_snp_op           = SNP_UNIQUE;
          table_snp_targets      = owner_target;
          table_mem_read_on_miss = 1'b1;
          table_grant            = GRANT_UC;
          table_grant_if_dirty   = GRANT_UD;
          table_data_expected    = 1'b1;
        end else if (is_sc && table_req_op == REQ_UPGRADE && requester_holds) begin
          table_write          = 1'b1;
          table_new_entry      = unique_requester;
          table_snp_op         = SNP_INVALID;
          table_snp_targets    = others;
          table_resp           = RESP_COMP;
          table_grant          = GRANT_UC;
          table_grant_if_dirty = GRANT_UC;
        end else if (is_sc && others != '0) begin
          table_write          = 1'b1;
          table_new_entry      = unique_requester;
          table_snp_op         = SNP_INVALID;
          table_snp_targets    = others;
          table_mem_read       = 1'b1;
          table_grant          = GRANT_UC;
          table_grant_if_dirty = GRANT_UC;
        end else begin
          table_allocate       = !table_hit;
          table_write          = 1'b1;
          table_new_entry      = unique_requester;
          table_mem_read       = 1'b1;
          table_grant          = GRANT_UC;
          table_grant_if_dirty = GRANT_UC;
        end
      end

      // WriteBackFull: the lookup already removes the owner
      REQ_WRITE_BACK: begin
        table_resp          = RESP_GRANT;
        table_data_expected = 1'b1;
        table_data_source   = table_requester;
        if (requester_owns) begin
          table_write    = 1'b1;
          table_wb_write = 1'b1;
          if (state == SF_OW && sharers != '0) begin
            table_new_entry.state    = SF_SC;
            table_new_entry.presence = sharers;
            table_new_entry.owner    = '0;
          end else begin
            table_new_entry = invalid_entry;
          end
        end
      end

      // Evict
      REQ_EVICT: begin
        if (state == SF_OW && requester_owns) begin
          table_illegal = 1'b1;
        end else if (state == SF_UQ && requester_owns) begin
          table_write     = 1'b1;
          table_new_entry = invalid_entry;
        end else if (is_sc) begin
          table_write              = 1'b1;
          table_new_entry.presence = others;
          table_new_entry.owner    = '0;
          if (others == '0) begin
            table_new_entry = invalid_entry;
          end
        end else if (state == SF_OW) begin
          table_write              = 1'b1;
          table_new_entry.presence = others;
        end
      end

      // Maintenance ops snoop the requester too, because it may hold the
      // line dirty and memory must end up with the latest value.
      // CleanShared
      REQ_CLEAN_SHARED: begin
        if (poisoned) begin
          table_poison = 1'b1;
        end else if (owner_present) begin
          table_snp_op        = SNP_CLEAN_SHARED;
          table_snp_targets   = owner_bit;
          table_data_expected = 1'b1;
          table_wb_write      = 1'b1;
          if (is_ow) begin
            table_write           = 1'b1;
            table_new_entry.state = SF_SC;
            table_new_entry.owner = '0;
          end
        end
      end

      // CleanInvalid
      REQ_CLEAN_INVALID: begin
        if (poisoned) begin
          table_poison = 1'b1;
        end else if (table_hit) begin
          table_write       = 1'b1;
          table_new_entry   = invalid_entry;
          table_snp_targets = holders;
          if (owned) begin
            table_snp_op        = SNP_CLEAN_INVALID;
            table_data_expected = 1'b1;
            table_wb_write      = 1'b1;
          end
        end
      end

      // MakeInvalid, which also clears poison
      REQ_MAKE_INVALID: begin
        if (table_hit) begin
          table_write       = 1'b1;
          table_new_entry   = invalid_entry;
          table_snp_targets = holders;
        end
      end

      // Opcodes above MakeInvalid never pass the ingress.
      default: begin
        table_illegal = 1'b1;
      end
    endcase
  end

  // Old entry for the tracker's update ops
  assign table_owner_present = owner_present;
  assign table_owner         = owner;
  assign table_holders       = holders;
  assign table_old_state     = state;

endmodule
