// =============================================================================
// canceller.vlt
// Lint waivers for the canceller unit checks
// =============================================================================

`verilator_config

// The shared package carries constants and helpers for every unit, and one unit uses few of them.
lint_off -rule UNUSEDPARAM -file "*jj_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*jj_pkg.sv"

// Assertions disable on the asynchronous reset, which Verilator counts as a synchronous use.
lint_off -rule SYNCASYNCNET

// Testbench helpers take int arguments and use only their low bits.
lint_off -rule UNUSEDSIGNAL -file "*tb_jj_canceller.sv"
