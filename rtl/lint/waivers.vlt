// =============================================================================
// waivers.vlt
// Lint waivers for Verilator, each with its reason
// =============================================================================

`verilator_config

// package helpers take whole words, and each caller uses only some bits
lint_off -rule UNUSEDSIGNAL -file "*rtl/pkg/*.sv"

// training-sequence seeds describe the far end's transmitter, and the receiver locks from data
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/jj_trellis_pkg.sv" -match "*TsgSeed*"

// power-on reset releases the domain synchronizers, which sample it as data
lint_off -rule SYNCASYNCNET -file "*rtl/wrap/jj_reset_sync.sv"

// the adaptation command carries the fields of every class, and the cancellers use their own
lint_off -rule UNUSEDSIGNAL -file "*rtl/fir/jj_canceller.sv" -match "*adapt_cmd*"

// the sequencer takes the whole sequencer struct, whose window size, AGC target and link-fail fields serve the monitor and front end
lint_off -rule UNUSEDSIGNAL -file "*rtl/seq/jj_seq.sv" -match "*'cfg'*"

// the monitor takes the whole sequencer struct and reads its window size, retrain count and thresholds
lint_off -rule UNUSEDSIGNAL -file "*rtl/mon/jj_monitor.sv" -match "*'seq_cfg'*"

// the sequencer's loss counters act only on the limit, and only the monitor shows its count
lint_off -rule PINCONNECTEMPTY -file "*rtl/seq/jj_seq*.sv" -match "*'count_next'*"
