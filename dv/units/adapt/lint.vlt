// =============================================================================
// lint.vlt
// Lint waivers for the adaptation engine and reference generator
// =============================================================================

`verilator_config
// The shared packages carry constants and helpers that no single unit uses in full.
lint_off -rule UNUSEDPARAM -file "*/jj_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*/jj_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*/jj_preset_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*/jj_trellis_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*/jj_trellis_pkg.sv"
// Concurrent assertions use the asynchronous reset in disable iff, which Verilator counts as a synchronous use.
lint_off -rule SYNCASYNCNET
