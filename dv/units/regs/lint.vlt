`verilator_config
// concurrent assertions sample the asynchronous reset in disable iff
lint_off -rule SYNCASYNCNET -file "*rtl/reg/*.sv"
// the shared package holds constants for every unit
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/jj_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/pkg/jj_pkg.sv"
