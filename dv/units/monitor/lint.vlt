// =============================================================================
// lint.vlt
// Lint waivers for the monitor alone
// =============================================================================

`verilator_config
// The shared packages carry constants and helpers that no single unit uses in full.
lint_off -rule UNUSEDPARAM -file "*/jj_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*/jj_trellis_pkg.sv"
// Concurrent assertions use the asynchronous reset in disable iff, which Verilator counts as a synchronous use.
lint_off -rule SYNCASYNCNET -file "*dv/units/monitor/jj_monitor_lint.sv"
