// ============================================================================
// cghn_slc_tracker_line_view.svh : tracker entries served on one line
// ============================================================================

// Included in the body of a checker bound to cghn_slc_tracker, and reads
// the entry state of that module by name.

  logic line_twice;

  always_comb begin
    line_twice = 1'b0;
    for (int i = 0; i < TRK_DEPTH; i++) begin
      for (int j = i + 1; j < TRK_DEPTH; j++) begin
        if (entry_live[i] && entry_live[j] && !entry_refused[i] && !entry_refused[j]
            && !entry_line_wait[i] && !entry_line_wait[j]
            && (entry_set[i] == entry_set[j]) && (entry_tag[i] == entry_tag[j])) begin
          line_twice = 1'b1;
        end
      end
    end
  end
