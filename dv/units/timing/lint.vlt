// =============================================================================
// lint.vlt
// Lint waivers for the timing unit lint top
// =============================================================================

`verilator_config
// The shared package carries constants that no single unit uses.
lint_off -rule UNUSEDPARAM -file "*/jj_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*/jj_pkg.sv"
// Concurrent assertions use the asynchronous reset in disable iff, which Verilator counts as a synchronous use.
lint_off -rule SYNCASYNCNET
