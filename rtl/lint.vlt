// ============================================================================
// lint.vlt : lint waivers, each with its reason
// ============================================================================

`verilator_config

// Shared package
// The package holds the widths and helpers of every build, and one build or
// unit uses only some of them.
lint_off -rule UNUSEDPARAM -file "*/cghn_pkg.sv"

// The field helpers take a whole address or set and return some of its bits.
lint_off -rule UNUSEDSIGNAL -file "*/cghn_pkg.sv"

// System cache slice package, for the same reasons
lint_off -rule UNUSEDPARAM -file "*/cghn_slc_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*/cghn_slc_pkg.sv"
