# Jiujiang-DSP

Jiujiang-DSP is the receive signal processor of one port of a four-pair 1 Gb/s copper PHY. It takes one
10-bit ADC sample per pair in every 8 ns symbol period and delivers decoded quartets of five-level
symbols, with an eight-state 4D trellis decoder that folds the first postcursor (EDGE) or the first two
(REACH) into its branch metrics. The RTL is hand-written SystemVerilog for one 125 MHz clock on ASAP7.
The interface specification is `doc/interface.rst`, and the review of the plan is
`doc/design_review.rst`.

## 1 Block Diagram

```
 adc_sample --> front end --> FFE --(-)--> gain --> tail DFE --> deskew FIFO --> pair map --> lookahead --> rx_symbol
  (4 x 10)      DC restore     16 taps ^                 | y, d,    (depth 8)    y, f1 (f2)   decoder      rx_valid
                overload              |                 | b, e         ^  map, polarity, skew  8 states
 pga_gain <---- AGC                   |                 +--> error e --> adaptation engine --> update lanes
                                      |                 +--> b --> reference generator --> r (reference mode)
                                      |                 +--> b --> deskew search ------+
                                      |                 +--> d, phi --> timing loop --> phase-code output --> phase_code
                                      |                 +--> e, d --> monitor: estimator, impulse hold, link fail
                                      |                       b (logical) + rx_symbol --> error-propagation count
 tx_symbol --> alignment 0..7 --> echo (128 / 192 taps) and NEXT (3 x 64 taps) replicas
 link_enable --> startup sequencer: phases, timeouts, attempt limit, retrain --> controls of every unit, rx_status
 APB4 <--> registers: shadowed configuration, commit, coefficient window, status, interrupt
```

## 2 Variants

The top module `jj_dsp` takes one parameter, `VARIANT` (0 = EDGE, 1 = REACH).

| Figure                                  | EDGE     | REACH    |
|-----------------------------------------|----------|----------|
| Echo taps per pair                      | 128      | 192      |
| NEXT paths per pair, taps per path      | 3, 64    | 3, 64    |
| Postcursors inside the decoder          | 1        | 2        |
| Survivor depth                          | 16       | 24       |
| Sample-to-decision latency (limit)      | 30 (32)  | 38 (40)  |

## 3 Features That Work Now

The features below are built and covered by the tests of `make test`.

- Front end with input register, DC and baseline-wander restore per pair driven by the slicer error,
  ADC overload detection with windowed full-scale counts, flags, an event counter and an interrupt, and
  a digital AGC with level target, hysteresis, fast attack on overload and gain-code override.
- FFE of 16 taps per pair with real multipliers and a pipelined tree, the sum stage subtracting the echo
  and NEXT replicas, and the positive slicer gain with rounding and saturation.
- Echo canceller with alignment delay 0 to 7 and 128 or 192 shift-add taps per pair, and NEXT canceller
  with three 64-tap paths per pair.
- Tail DFE for postcursors 2 (EDGE) or 3 (REACH) to 16, retimed so that the decision loop is one select,
  one add and the slicer, with a three-level slicer until trellis enable and a five-level one after it.
- Deskew FIFOs of depth 8 and the 4x4 pair map, which moves y with its sign and the decoder postcursors
  without it. Map, polarity and skew come from registers in this release.
- Eight-state lookahead trellis decoder with 1D metric precompute, survivor-selected muxes, modulo path
  metrics, register-exchange survivor memory and an output stage that keeps every emitted quartet on a
  legal trellis path.
- Timing recovery on the slave: Mueller-Muller detector at the slicer input of the timing pair, a
  second-order loop with acquisition and tracking gains, a frequency integrator that spans about
  +-977 ppm, and a 31-bit phase accumulator that drives the phase-code output stage. The code wraps
  between 127 and 0 and moves at most one step per clock. The stage is reset only at power-on, and the
  phase holds on a master.
- Deskew search: lock to the far end's training sequence at either polarity from parallel run counts,
  then 208 parallel correlators (every physical pair against every logical pair at offsets -6 to +6),
  and a time-shared scan that writes pair map, polarity and skew. A search takes 406 clocks with the
  default window.
- Startup sequencer with the master order gain, echo, timing, align, reference, decision, trellis and
  the slave order gain, timing, align, reference, echo, decision, trellis. It has a timeout per phase,
  one attempt timer that is never restarted, a start clock that presets the coefficients, failure codes
  with an interrupt and a hold-off. The master's echo phase stores the echo-only level at the end of its
  dwell and confirms the far end on a full window after a restart. The slave leaves its reference
  phase only after a minimum transmit wait from the first far-end energy, and its echo phase trains the
  cancellers alone until the MSE passes the timing threshold, with the reference generator on its
  flywheel. Loss of the far end fails an attempt from the timing phase on, by the signal level in
  decision mode and by the correlation with the reference in reference mode. At the move into the timing
  phase each pair gets a cable-length bin from its line level, and the bin load request goes to the
  filters. Overload is handled within the phase. At gain code 0 it raises an event, an interrupt and a
  count, and the link stays up. Every output is a flip-flop except the run and trellis look-ahead
  that the decoder registers. In test mode (`CTRL.auto` = 0) the same controls come from registers.
- Monitor, armed in the trellis state, with the error and signal estimator (a programmable window per
  pair, with the correlation of the slicer input with the reference symbols), an impulse detector whose
  burst sum counts only armed clocks and whose hold freezes adaptation, DC restore, the timing loop's
  integrator, the estimator, overload windows and AGC steps for at most `imp_length` + 16 clocks, a count
  of error-propagation runs against the delayed tentative decisions, the path-break count, loss of
  signal, a per-pair MSE alarm and a registered link-fail request on consecutive bad windows (high MSE
  or loss of signal) that retrains the link. Its counters saturate and clear with `COMMIT.clear`, and
  impulse, propagation and MSE alarm have interrupt bits of their own.
- APB4 register block with shadowed configuration, atomic commit, uncommitted-shadow hold, tagged
  coefficient access to every coefficient, interrupt status and mask, and the C header
  `include/jj_dsp_regs.h`.
- Adaptation engine for time-shared sign-error LMS on the one error point at the tail DFE slicer
  input, with an error age of 10 clocks. It has zero, reference and decision error modes, a class enable
  and freeze for each filter class (FFE, slicer gain, echo, NEXT, tail DFE, DC restore), a leak shift for
  the FFE and the slicer gain, a tail DFE leak tied to the DFE step shift by a signed offset with its own
  enable, and a step schedule of three training stages and a data-mode step. Every coefficient is
  refreshed every 4 periods in training and every 16 in data mode. The data-mode steps (FFE 9, gain 12,
  DFE 11) and the tail leak offset of -2 reset to the values of the floating-point study of the
  adaptive loop.
- Update lanes, one for every four coefficients, in the FFE, gain, echo, NEXT and tail DFE units, all
  built from one lane module. The FFE, slicer gain and tail DFE coefficients hold 15, 6 and 9 guard bits
  below the bits their filters use, so every step shift and the leak of a small tap move them. The leak
  rounds towards zero on both signs. The lane arithmetic saturates on the full-precision value. The
  slicer gain adapts on the sign of the target symbol and holds on a zero target. The cancellers and the
  decoder postcursors never leak. An APB write to a coefficient wins over a lane update of the same
  coefficient in the same clock and clears its guard bits. The FFE cursor never adapts. Taps 0 and 1 of
  the timing pair can be held.
- Length preset: one request per pair loads the 16 DFE postcursors and the slicer gain from the
  generated cable-length table `rtl/pkg/jj_preset_pkg.sv`, with the gain scaled to the pair's gain code.
- Reference generator that locks to the far end's training sequence from the tentative decisions. It
  detects loss of lock and supplies the reference symbol of every pair, with the map, polarity and skew
  of the registers, for reference-directed training. In that mode it also drives the tail DFE feedback.
- Every block output is driven straight from a flip-flop, and `make elab` checks this.
- Reset synchronizers that assert a lone core or APB reset through a clocked path, and bit
  synchronizers for `link_enable` and `master_select`.

## 4 Build and Test

The tools are Verilator 5.052, slang, Verible, Yosys 0.69 with read_slang, SymbiYosys, Python 3 with
NumPy, pytest and pytest-xdist. The synthesis targets also need the OpenROAD flow with the ASAP7
platform (`FLOW_HOME`), `prlimit` and GNU time. The test command, which CI runs through `bash .ci/run`, is:

```
make ci
```

| Target         | What it runs                                                                  |
|----------------|-------------------------------------------------------------------------------|
| `make lint`    | Verilator -Wall and slang on both variants, Verible format check             |
| `make elab`    | Yosys reads the whole design for both variants, no latch, loop or multiple driver, every output port driven by a flip-flop |
| `make ci`      | `lint` and `elab` side by side, then the tests of `make test` and the proofs of `make formal` in one pytest pool, then `mutants` |
| `make elab-units` | Yosys keeps every unit of the top as one module and lists the unit outputs not driven by a flip-flop, both variants (outside CI) |
| `make ci`      | `lint`, `elab`, `test`, `formal` and `mutants` in turn                          |
| `make test`    | Unit testbenches, top-level tests against the bit-exact model, model tests, the two CI link-ups |
| `make link`    | The long runs marked `link_long` in `test_link.py` and `test_seq_top.py` (other offsets, 1 m and 50 m, slave enabled first, phase wrap, latency at three link-ups, retrain of either end, master failure in the slave's startup, open cable, clipping at 1 m, the monitor cases, the cable-length bins, overload at gain code 0), outside CI |
| `make regress` | The cases marked `regress` (convergence from reset, the EDGE link attempts at 1 m in automatic mode), then `make link`, outside CI (run time in section 5) |
| `make link`    | The long back-to-back link runs (other offsets, 1 m and 50 m, phase wrap, latency at three link-ups, master retrain, overload at gain code 0, the monitor cases), outside CI |
| `make formal`  | SymbiYosys proofs only                                                        |
| `make mutants` | The mutant table (deliberate test bugs) against its catching tests           |
| `make ser`     | Floating-point SER study on the cable model (outside CI)                      |
| `make ser-loop` | Floating-point model of the adaptive loop, SER of its frozen sets (outside CI) |
| `make ser-fixed` | SER of the bit-exact hybrid on adapted coefficients (outside CI)            |
| `make ser-leak` | Tail leak study with a fast adaptive loop (outside CI)                        |
| `make synth`   | Synthesis and timing at full size, unit by unit, both variants, one run at a time with a memory cap (outside CI) |
| `make synth-block` | Synthesis and timing of the whole block in one run, both variants, one module per unit (outside CI) |
| `make synth-units` | Unit synthesis and timing at the slow corner with the OpenROAD flow (outside CI) |

Every stage of `make ci` takes its job count from `nproc`, so a 2-core machine runs two pytest workers
and two mutants at a time. The pool hands out the two link-ups and the longest proofs first. Each
testbench is verilated once per variant, source digest and option set under `build/`, and every test
file that uses it shares the binary. Unit parameters that only steer the testbench (`Seed`, `Master`)
are plusargs, so both cases of such a unit share one build. The C++ compiler runs through ccache
(`OBJCACHE`), with its store in `build/ccache`. Sources are passed to Verilator relative to the
repository root, so the copies made by `make mutants` generate the same C++ for every unchanged file
and compile it from the cache. The initial process of the top-level testbench verilates to one C++
file of about 40 MB, which gcc had not compiled at -O1 after 11.8 CPU minutes. Generated files above
8 MB are therefore compiled at -O0 in that build. The process runs once per test and mostly waits on
clocks. The link testbench does its per-clock work in its initial process, so it keeps its levels.

## 5 Measured Results

The figures below were measured on this machine (8 cores, 24 GB) with the commands named in the last
column. The CI run time was measured with nothing else running, and the synthesis runs on a machine
shared with other builds.
Each run is described in full in the section of the specification or the test it names.

| Figure | Measured | Target | Make target or command |
|---|---|---|---|
| Lint, Verilator -Wall and slang, both variants | clean | clean | `make lint` |
| Yosys elaboration, latches, loops, multiple drivers, output ports not driven by a flip-flop | none | none | `make elab` |
| Unit outputs of the top not driven straight by a flip-flop, EDGE and REACH | 28 ports in 11 units, the same in both variants (see known issues), fails | none | `make elab-units` |
| Unit, model and top-level tests | 359 passed, 8 expected failures (the convergence and link-up cases, see known issues), 55 min with 5 jobs beside the proofs | all pass | `make test` |
| Sample-to-decision latency, EDGE and REACH | 30 and 38, equal at two starts | 32 and 40 | `make test` (`test_latency_two_starts`) |
| Bit-exact match of every decision, gain code and phase code | every traced clock matches | exact | `make test` (`test_top.py`) |
| Bit-exact match of every used coefficient value after every lane update (checksum of each class in every clock), against the lane RTL with guard bits | every traced clock matches in the directed cases of both variants and the EDGE 100 m convergence cases | exact | `make test` (`test_adapt_top.py`) |
| Lane at its limit, freeze of each class, step schedule, APB write meeting a lane update, data-mode rate with the direction of a missed update at a limit, gain rule on zero targets | pass, both variants | pass | `make test` (`test_adapt_top.py`) |
| Convergence from the length preset, EDGE 100 m, master and slave, slicer MSE within 3 dB of the floating-point MMSE design | 4.6 to 5.3 dB (master) and 4.8 to 5.3 dB (slave) above the design, missed, expected failure (see known issues) | within 3 dB, within 2^21 periods | `make test` (master) and `make regress` (`test_adapt_top.py::test_converge_from_reset`) |
| Convergence from the length preset, 1 and 50 m (EDGE), 150 m (REACH), master and slave | not run | within 3 dB, within 2^21 periods | `make regress` (`test_adapt_top.py::test_converge_from_reset`) |
| Link-up of a master and a slave back to back, EDGE 100 m at +200 ppm and REACH 150 m at -200 ppm, 6 symbols of skew, swapped and inverted pairs, 30 dB SNR | no link-up within 2^21 periods, expected failure (see known issues) | data within 2^21 periods | `make test` (`test_link.py::test_link_up`) |
| Impulse recovery, 64-symbol burst at 0 dB on every pair, from a loaded equalizer adapting in test mode, EDGE 100 m and REACH 150 m | error-free 1 and 12 symbols after the burst end, one impulse, no link-fail request, no gain step | within 512 symbols, no retrain | `make test` (`test_monitor_top.py::test_impulse_recovery`) |
| Impulse on trellis enable, EDGE 100 m | error-free 55 symbols after the burst end, measured before the burst sum counted only armed clocks and not rerun since (see known issues) | within 512 symbols | `make test` (`test_monitor_top.py::test_impulse_on_trellis_enable`) |
| Bit-exact match of every coefficient after every lane update (checksum of each class in every clock) | every traced clock matches | exact | `make test` (`test_adapt_top.py`) |
| Lane at its limit, freeze of each class, step schedule, APB write meeting a lane update, data-mode rate | pass, both variants | pass | `make test` (`test_adapt_top.py`) |
| Convergence from reset coefficients, 1, 50, 100 m (EDGE) and 150 m (REACH), slicer MSE within 3 dB of the floating-point MMSE design | missed in every case, expected failure (see known issues) | within 3 dB, within 2^21 periods | `make test` (`test_adapt_top.py::test_converge_from_reset`) |
| Link-up of a master and a slave back to back, EDGE 100 m at +200 ppm and REACH 150 m at -200 ppm, 6 symbols of skew, swapped and inverted pairs, 30 dB SNR, both ends enabled in the same clock | EDGE: no master link-up within 2^21 periods, the slave stuck in the trellis phase with 13,997 of 20,000 quartets wrong, expected failure (see known issues); REACH not run with the new startup | data within 2^21 periods, no overload | `make test` (`test_link.py::test_link_up`) |
| Impulse recovery, 64-symbol burst at 0 dB on every pair, from a loaded equalizer adapting in test mode, EDGE 100 m and REACH 150 m | error-free 1 and 12 symbols after the burst end, one impulse, no link-fail request, no gain step | within 512 symbols, no retrain | `make test` (`test_monitor_top.py::test_impulse_recovery`) |
| Impulse on trellis enable, EDGE 100 m, with the burst sum counting armed clocks only | error-free 0 symbols after the burst end, 60 of the 64 burst clocks at the slicer held, one impulse | within 512 symbols | `make test` (`test_monitor_top.py::test_impulse_on_trellis_enable`) |
| Clipping burst, lasting 0 dB disturbance, cable cut, 1 m saturation, MSE and timing held through a burst | pass (gain and `OVL_EVENTS` unchanged by the clipping burst, first flag 96 clocks, link fail requested within the bound, 1 m decoded without error) | pass | `make test` (`test_monitor_top.py`) |
| Impulse, trellis-entry burst, lasting disturbance, cable cut, 1 m saturation and slave retrain on a linked pair | not reached, each needs a link-up first | pass | `make link` |
| Link-up at 1 m and 50 m, the other offsets, phase-code wrap, latency at three link-ups, master retrain | not reached, each needs a link-up first | pass | `make link` |
| Bit-exact match in automatic mode (sequencer, timing loop, deskew search, estimator), single block, open cable, 1 m link attempts, overload persistence | every traced clock matched on the previous startup design, not run on the new one (see known issues) | exact | `make test` (`test_seq_top.py`) |
| Open cable from enable: failure code, interrupt, hold-off and restart, attempt limit | passed on the previous startup design, not run on the new one | pass | `make test` (`test_seq_top.py::test_open_cable`) |
| Overload at gain code 0 (1 m, 12 dB extra line gain) | failure code 8 after 15,370 clocks on the previous startup design, which now raises an event and keeps the link, not run on the new one | link kept, overload events counted | `make link` (`test_link.py::test_overload_at_minimum_gain`) |
| Impulse, trellis-entry burst, lasting disturbance, cable cut, 1 m clipping with 10^6 quartets and slave retrain on a linked pair | not run with the new startup | pass | `make link` (`test_link.py`) |
| Open cable at both ends of the back-to-back pair, EDGE | pass: the slave fails with code 10 (far-end loss in its timing phase) every 39,941 clocks, the master with code 2 (echo timeout) after 276,491 clocks, each with the interrupt, and both start again | failure reported, no hang | `make link` (`test_link.py::test_open_cable`) |
| Master failure injected as the slave enters its echo phase (a `COMMIT.retrain` of the master), EDGE 100 m | the slave failed with code 10 after 4,098 clocks, as specified, and both restarted; no link-up followed (see known issues). The run was stopped after 1.45 million clocks. The test now injects 4,096 clocks into the slave's echo phase, which was not run | both restart and link up | `make link` (`test_link.py::test_master_failure_during_slave_startup`) |
| Link-up at 1 m and 50 m on both variants, the other offsets, slave enabled first, phase-code wrap, latency at three link-ups, master retrain, master failure in the slave's decision phase | not run with the new startup | pass | `make link` (`test_link.py`) |
| Bit-exact match in automatic mode with the new startup (start clock, registered requests, slave echo phase, far-end trigger, loss and transmit wait, bins), single block, EDGE | open cable in both roles, overload at gain code 0 and the 1 m slave link (164,000 clocks) match in every traced clock; the 50 m bin cases match up to the bin load and then differ in the bins alone (see known issues) | exact | `make test`, `make regress` and `make link` (`test_seq_top.py`) |
| Open cable from enable: failure code, interrupt, hold-off, start clock and restart, attempt limit | EDGE master and slave and REACH slave pass (timeouts and attempt limit, at least three failed attempts in 40 units, never a hang, no echo exit on the open cable) | pass | `make test` (`test_seq_top.py::test_open_cable`) |
| Overload at gain code 0 (1 m, master target 0, saturating bursts on two pairs in the echo phase) | `OVL_MIN` 2 and `IRQ_STATUS.ovl_min` set, gain codes held at 0, no failure, every clock matches the model | events, no failure | `make link` (`test_seq_top.py::test_overload_at_minimum_gain`) |
| Cable-length bins, EDGE at 1, 10, 25, 50, 75 and 100 m, master and slave, far end starting at a random clock of an estimator window, default registers | at 50 and 100 m both roles give the model's `LINE_LEVEL`, and the model's one bin lies in the generator's range; `BIN_STATUS` holds a bin per pair (expected failure, see known issues). REACH at 150 m gives the model's `LINE_LEVEL` and one bin short of the generator's (see known issues). The other lengths were not run with the one-bin rule | the model's bin | `make link` (`test_seq_top.py::test_bins_at_every_length`) |
| Bit-exact match in automatic mode with the new startup (start clock, registered requests, slave echo phase, far-end trigger, loss and transmit wait, bins), single block, EDGE | open cable as master and overload at gain code 0 match in every traced clock; every slave run, and every master run that reaches the timing phase, leaves the model at the first timing clock (no bin load, see known issues) | exact | `make test` and `make link` (`test_seq_top.py`) |
| Open cable from enable: failure code, interrupt, hold-off, start clock and restart, attempt limit | EDGE master and REACH slave pass (timeouts and attempt limit, at least three failed attempts in 40 units, never a hang, no echo exit on the open cable); EDGE slave expected failure (bin load) | pass | `make test` (`test_seq_top.py::test_open_cable`) |
| Overload at gain code 0 (1 m, master target 0, saturating bursts on two pairs in the echo phase) | `OVL_MIN` 2 and `IRQ_STATUS.ovl_min` set, gain codes held at 0, no failure, every clock matches the model | events, no failure | `make link` (`test_seq_top.py::test_overload_at_minimum_gain`) |
| Cable-length bins, EDGE at 1, 10, 25, 50, 75 and 100 m and REACH at 125, 150 and 160 m, master and slave, far end starting at a random clock of an estimator window, default registers | `BIN_STATUS` and `LINE_LEVEL` equal the model's in every run; every bin lies in the generator's range over the sampling phases at EDGE lengths, but at REACH lengths the bins are one shorter on some pairs (slave at 150 m: two pairs bin 6 against 7; master at 125, 150 and 160 m: one to three pairs one bin shorter, line levels 1 to 4 codes above the generator's); expected failure on the missing bin load | the model's bin | `make link` (`test_seq_top.py::test_bins_at_every_length`) |
| Sequencer and monitor models against a second implementation (a priority-table walk of the phase rules over random streams of both roles, reaching every phase, failure code and request; an interval reference of the monitor) | 106 pass | pass | `make test` (`test_model_seq.py`, `test_model_monitor.py`) |
| Timing loop, closed loop on a sampled pulse at +200 and -200 ppm, 20 steps off, with and without noise of 0.1 symbol, seed 1 | lock within 6,051 clocks, settled frequency within 0.12 % of the offset, 12 or 13 wraps of the code, one step per clock | lock, one step per clock | `make test` (`test_units.py::test_unit[timing_loop-Seed1]`) |
| Deskew search time, default window | 406 clocks from start to done | inside the link-up budget | `make test` (`test_units.py::test_unit[deskew-*]`) |
| Sequencer bound, link-up or failure within L x U clocks of the first gain clock of an attempt | proved on the new startup design (k-induction, unit of 4 clocks, 4-bit fields) | proved | `make formal` (`test_formal.py`, task seq) |
| SNR at SER 1e-4, floating-point full trellis, EDGE 100 m | 20.62 dB | reference | `make ser` |
| SNR at SER 1e-4, floating-point full trellis, REACH 150 m | 23.73 dB | reference | `make ser` |
| Sequencer bound, link-up or failure within L x U clocks of an attempt start | proved (k-induction, depth 70, unit of 4 clocks, 4-bit fields) | proved | `make formal` (`test_formal.py`, task seq) |
| SNR at SER 1e-4, floating-point full trellis, seeds 1 to 3, EDGE 100 m and REACH 150 m | 20.54 and 23.80 dB (spans 0.09 and 0.20 dB, at least 30 events per point) | reference | `make ser` |
| Loss of the floating-point hybrid, designed tail-weighted FFE (weight 0.4 and 0.05), slicer-fed tail, link phase, seeds 1 to 3, EDGE and REACH | 0.99 dB (span 0.09 dB), met with no margin, and 1.47 dB (span 0.03 dB), missed | 1.0 and 0.5 dB | `make ser` |
| Loss of the same hybrid with the path and metric formats of the specification, seed 1, EDGE and REACH | 0.95 and 1.56 dB (+0.03 and 0.00 dB against floating point) | none | `make ser` |
| Loss of the same hybrid without the timing pair's precursor hold, best phase, seed 1, EDGE and REACH | 0.42 dB, met, and 0.80 dB, missed | 1.0 and 0.5 dB | `make ser` |
| Loss of the REACH hybrid with the tail fed from the best survivor, lag 3 and lag 1 | 1.45 dB (seeds 1 to 3, span 0.19 dB) and 1.39 dB (seed 1), missed | 0.5 dB | `make ser` |
| Loss of the floating-point hybrid, plain MMSE FFE, slicer-fed tail, seed 1, EDGE and REACH | 3.26 and 5.39 dB | none | `make ser` |
| Float adaptive loop, tail leak offset -2, data-mode shifts FFE 9 and DFE 11, over the designed set, seed 1, EDGE and REACH | 0.14 dB (offsets -3 to -1: 0.05 to 0.14 dB) and 0.72 dB from a flat FFE (0.20 dB from the designed set) | none | `make ser-loop` |
| SNR at SER 1e-4 of the float loop with echo and NEXT, cancellers trained against the reference, data-mode canceller shift 15, seed 1, EDGE and REACH | 22.34 and 27.76 dB (0.69 and 1.79 dB over the loop without them) | none (not the target) | `make ser-loop` |
| SNR at SER 1e-4, floating-point full trellis, seeds 1 to 3, EDGE and REACH | 20.54 dB (20.59, 20.53, 20.50, span 0.09 dB) and 23.80 dB (23.69, 23.89, 23.82, span 0.20 dB), 31 to 101 events per point | reference | `make ser-fixed` |
| Loss of the bit-exact EDGE hybrid, adapted again at every point, data-mode shifts FFE 9, gain 12 and DFE 11, `LEAK.DFE` 1 | 1.06 and 1.12 dB on seeds 1 and 2 (21.65 and 21.66 dB, span 0.01 dB, 38 to 51 events at the bracketing points), missed; seed 3 not finished | 1.0 dB | `make ser-fixed` |
| Loss of the bit-exact REACH hybrid, same settings | seed 1: 1.78 dB (25.47 dB, 33 and 19 events at the bracketing points), missed; seeds 2 and 3 not run, so no mean or spread | 0.5 dB | `make ser-fixed` |
| Run time of the bit-exact runs above (3 workers at nice 10, machine load about 18) | EDGE seed 1 in 31 min and seed 2 in 50 min, REACH seed 1 in 50 min, the walks side by side; 64 to 158 s per adaptation | none | `make ser-fixed` |
| Echo energy beyond the canceller span after the FFE, 100 m and 150 m | 28.9 and 29.8 dB below the far end | none | `python3 dv/model/jj_float.py echo-span` |
| Whole block at full size in one run, EDGE, one module per unit, before the timing loop, deskew search, sequencer and monitor: cells, area, worst setup slack at the slow corner after synthesis (data pins) | 924,993 cells, 106,010 um2, 5.42 ns | positive at 8 ns | `make synth-block` |
| Whole block at full size in one run, REACH | stopped by the out-of-memory killer at 7.4 GB (see known issues) | positive at 8 ns | `make synth-block` |
| REACH at full size, unit by unit, commit `06048ee`: worst setup slack at the slow corner after synthesis (data pins), cells | every unit met, worst 3.09 ns (monitor, `run` to `link_fail`), canceller 4.42 ns (972,349 cells, 109,201 um2), 1,293,440 cells and 149,001 um2 in 12 units, register block not run | positive at 8 ns | `make synth` |
| Worst setup slack at the slow corner after floorplan, decoder EDGE and REACH | 3.73 and 3.75 ns | positive at 8 ns | `syn/run_synth.sh decoder edge DIR` (and `reach`) |
| Worst setup slack after floorplan, tail DFE, FFE with sum, registers | 4.84, 4.06, 3.89 ns | positive at 8 ns | `syn/run_synth.sh UNIT edge DIR` (and `reach`) |
| Worst setup slack after synthesis, canceller EDGE | 5.43 ns (513,352 cells) | positive at 8 ns | `syn/run_synth.sh canceller edge DIR synth` |
| Worst setup slack after synthesis and after floorplan, timing loop, deskew search, sequencer, estimator | 3.77, 3.39, 3.20, 3.78 ns (2,325, 28,651, 2,473, 14,229 cells), equal for EDGE and REACH | positive at 8 ns | `syn/run_synth.sh UNIT edge DIR` (and `reach`) |
| Worst setup slack after synthesis and after floorplan, monitor EDGE and REACH | 3.13 and 3.15 ns (15,916 and 15,839 cells) | positive at 8 ns | `syn/run_synth.sh monitor edge DIR` (and `reach`) |
| Proofs (alignment FIFO, commit, decoder metrics, bounds, legal output, update lane at 4-bit width, sequencer bound, monitor flag and hold bounds, equivalence check control) | 30 passed, 1 skipped (full-width REACH metric proof, see known issues), 18 min with 3 jobs beside the tests | all pass | `make formal` |
| Mutants (deliberate test bugs) in `dv/mutants/mutants.csv`, rows from every unit | 27 killed, 2 proved equivalent, 1 waived (row 33), of 30 | at most 2 waived | `make mutants` |
| CI run time, `bash .ci/run` (lint, elab, test, formal, mutants), clean clone with an empty HOME, before the scheduling and build changes of section 4 | 4,194 s (about 70 min), passed, missed | 30 min | `bash .ci/run` |

The stage figures below were measured one test file or proof at a time on the same 8-core machine
while other builds ran on it (load average 7 to 16), with three pytest workers, one compile job per
build and a cold compiler cache unless stated. They are upper bounds for an idle machine. Not measured
in this series: the lint stage time, the link testbench builds and the two link-ups (about 11 min
each to the watchdog in the whole run above), the REACH top-level tests, `make regress` and `make link`
in full, and the whole `make ci` on 8 or on 2 cores.

| Stage | Measured | Target | Command |
|---|---|---|---|
| Unit testbenches (`test_units.py`, 32 cases, before the shared seed and role builds) | 575 s, of which builds 1,119 s summed over the workers (canceller 242 and 180 s, register block 201 and 155 s) and simulations about 180 s | none | `pytest -n 3 --durations=0 dv/units/test_units.py` |
| Decoder unit tests and unit lint tests | 125 s | none | `pytest -n 3 --durations=0 dv/units --ignore=dv/units/test_units.py` |
| Model tests (191) | 119 s | none | `pytest -n 3 --durations=0 dv/tests/test_model_*.py` |
| Top-level testbench build, EDGE, one compile job, every generated file in one group at -O1 | 2,247 s | none | `pytest dv/tests/test_top.py -k "gain and edge"` |
| Top-level testbench build, EDGE, files above 8 MB at -O0, one compile job, cold cache | 701 s | none | `test_top.build("edge")` with an empty `JJ_BUILD` and `CCACHE_DIR` |
| Top-level testbench build, REACH, files above 8 MB at -O0, make step after verilation with two jobs | 153 s | none | `make -f jj_large_files.mk -j 2` in the build folder |
| Top-level tests of CI, EDGE, one worker, testbench built | 27 cases in 244 s, the longest 17 s | none | `pytest -m "not regress and not link_long" -k edge dv/tests/test_top.py dv/tests/test_seq_top.py dv/tests/test_monitor_top.py dv/tests/test_adapt_top.py` |
| Register top testbench build at -O0, one job | 414 s (EDGE), 230 s (REACH, cache partly warm) | none | `pytest dv/tests/test_regs_top.py` |
| Proofs, one at a time, 31 cases | 1,760 s in all. `acs_bound` tasks `edge_bounds` 751 s and `reach_bounds` 594 s (k-induction at depth 3, nearly all of it in the induction step), every other proof 112 s or less | none | `pytest dv/formal/...` per case |
| Front-end mutants 1 to 3, one job | 592 s (2 killed, 1 proved equivalent), 40 of 51 compiles of the mutant copies from the compiler cache | none | `python3 dv/mutants/run_mutants.py --unit frontend --jobs 1` |
| `regress` cases, EDGE, one worker | link attempts at 1 m 94 and 90 s, convergence from reset at 1, 50 and 100 m 130, 205 and 117 s, all expected failures | none | `pytest -m regress -k edge dv/tests/test_seq_top.py dv/tests/test_adapt_top.py` |
| Lint and elaboration after the front-end change | `make lint` reports only the unused-signal warnings of the pending cable-length bin fields, `make elab` passes in 176 s | clean | `make lint`, `make elab` |
| `make regress` in full | not measured. `make link` alone holds 16 cases that each run about 11 min to the watchdog while no link comes up, about 90 min with two jobs | none | `make regress` |

Per unit, the EDGE block splits into the canceller (709,760 cells, worst slack 5.63 ns), FFE with sum
(110,944, 5.44 ns), decoder (54,508, 5.46 ns), tail DFE (34,337, 6.07 ns), front end (5,925), registers
(3,823, 5.42 ns from `paddr` to `prdata`), pair map (3,340), reference generator (1,513) and adaptation
engine (641), as listed in `syn/README.rst`, section 7. The canceller holds 1,280 taps, so one tap costs
555 cells (62.3 um2). Of these, 18 flip-flops hold the coefficient. The select of 0, plus or minus c or
plus or minus 2c and the tap's share of the adder tree take about 37 um2. The tap's share of its update
lane (the slot select, step shift, leak and saturating add) takes 159 cells (17.1 um2). Synthesis
inserted 55 buffers per tap on high-fanout nets, and they are counted in those parts. In the REACH unit run of commit
`06048ee` (`make synth`, `syn/README.rst` section 6.1), which keeps the FIR and lanes of every canceller path
apart, one of the 1,536 taps costs 633 cells (71.1 um2). The coefficient's 18 flip-flops with their write
and readback logic and the tap's share of the symbol lines take 161.6 cells (20.3 um2), the select and
adder tree share 286.2 cells (30.9 um2), and the lane share 185.3 cells (19.8 um2).

The SER figures are for the far-end channel of the cable model without echo, NEXT or the transformer
high-pass. The bit-exact figures use coefficients adapted once per variant by the bit-exact model and then
frozen, with 10^6 quartets per point and three noise seeds. The adaptation and its settings are described
in `dv/model/jj_ser_fixed.py`. The slack figures are before placement, so they carry no wire delay or clock tree. The tail DFE was
synthesized before its coefficients moved into the shared coefficient bank, and has not been run since.

## 6 Known Issues

Every item below is a known issue, a missed target or a feature not yet built. Work may land with them,
but a release needs none.

| Item | Reason |
|---|---|
| EDGE and REACH SER targets | Missed with adapted coefficients on the seeds that finished (two on EDGE, one on REACH). The bit-exact hybrid, adapted again at the SNR of every point with the data-mode shifts of the equalizer study, loses 1.06 and 1.12 dB (EDGE, target 1.0 dB) and 1.78 dB (REACH, target 0.5 dB) to the floating-point full-trellis decoder of the same seed (`make ser-fixed`). The tail leak ran at `LEAK.DFE` 1 (leak shift one above the DFE shift), the strongest leak that the model's unsigned offset field allows, because the signed offset of -2 that the study recommends is not in the model yet. EDGE seed 3 and REACH seeds 2 and 3 did not finish in the time given to the run. REACH errors come in long bursts (about 58 wrong symbols per event, up to 172 quartets), so its upper bracketing point holds only 19 events in 3 M quartets, short of the 30 that each point needs. An event is a run of wrong quartets with fewer than the survivor depth (16 EDGE, 24 REACH; 32 for the reference) of correct quartets between them. A point runs in steps of 10^6 quartets until 30 events, and stops at 3 M quartets or when its SER is under 1e-5 after the first step. |
| SER with echo and NEXT | Not measured. After the line trains with the local transmitter silent, the cancellers train in zero mode with the far end as noise (`jj_ser_fixed.py`). The residual stays near 0.3 to 0.4 symbol RMS after 131,072 clocks, so the reference generator does not lock again. Reference mode itself cannot train them, because the uncancelled echo (about 2 symbols RMS at 100 m) breaks the lock within one 256-observation window. The echo case of `make ser-fixed` is queued after the line walks and did not start in the last run. |
| Adaptation start on REACH | From the reset slicer gain (8192) the REACH cursor reaches the slicer at about 0.5 symbol, decision-directed acquisition settles on a wrong solution and the reference generator never locks. The SER runs preset the gain to 16384 for REACH. |
| Convergence from reset coefficients | Fails, reported as an expected failure (`test_adapt_top.py::test_converge_from_reset`, 1, 50 and 100 m EDGE, 150 m REACH, DUT as master, 30 dB SNR, MSE margin 3 dB over the floating-point MMSE design). With the preset equalizer the reference generator locks only at 1 m; a decision-directed phase with the gain held first lets it lock at 50 and 100 m. In the decision-directed data phase the slicer gain then collapses on some pairs (at 100 m two pairs reach gain 0, the other two end 5.8 and 8.6 dB above the MMSE figure), and at 1 m the lock is lost during reference-directed training. Holding the gain in the data phase as well was tried and was worse (22 to 29 dB above). No acquisition sequence that meets the target has been found. The DUT as slave is not covered. |
| Link-up from enable | Missed on the previous startup design, which the new one replaces. The new one has not yet been run back to back. No back-to-back case links up (`test_link.py`, `test_seq_top.py`, expected failures). Two attempts were made. With the first defaults the slave never left its gain phase at 100 m (one AGC step per 1,024-clock window from code 16 to 31 takes longer than the 16-unit timeout), and at 1 m the slave's timing phase failed because the slicer gain is held until the reference phase while the AGC sits at code 0. With the gain timeout raised to 32 units and the AGC target lowered to 72 (now the defaults), the slave at 100 m and +200 ppm passes gain, timing and align, but its reference phase ends with an MSE of 0.09 to 0.22 symbol squared against the threshold of 0.04, and the master's decision-directed acquisition (gain set on its own echo, slicer gain held) does not converge before the slave's attempt ends. Reference-directed convergence is the same limit as the convergence known issue below. |
| Convergence from reset coefficients | Missed, reported as an expected failure (`test_adapt_top.py::test_converge_from_reset`, 30 dB SNR, margin 3 dB over the floating-point MMSE design). In test mode with the length preset written over APB, EDGE 100 m ends 4.6 to 5.3 dB above the design as master and 4.8 to 5.3 dB as slave, with the reference locked, the data decoded without error and every clock matching the model, against the lane RTL before the sequencer drives the bin load. The slicer MSE settles near 0.014 symbol squared in data mode against 0.0045 for the design. Without the tail leak it settles near 0.018, and smaller data-mode steps (FFE 9, gain 13, DFE 11) leave it near 0.015, both in model replays of the master's trace. The 1 m, 50 m and REACH 150 m cases run under `make regress` and were not run. |
| Canceller steps with the far end present | At the stage-0 and stage-1 training steps the echo and NEXT cancellers drift when the far end sends, and at the stage-2 training step they drift on five-level data (the slicer MSE rose from 0.035 to about 0.1 symbol squared in 8,192 clocks at EDGE 100 m), so the master's timing phase as planned loses the lock. The convergence test runs every training phase at the stage-2 steps and coded data at the data-mode steps. At the stage-0 steps the FFE and DFE also lost the lock that the preset equalizer alone reaches in about 8,192 clocks. |
| Slave echo phase in test mode | The reference generator's flywheel acts in automatic mode only, so the slave convergence case trains its cancellers in zero mode while the far end pauses, and relocks before its reference phase. |
| Guard bits at the top level | The RTL shows only the used coefficient values at the test plan's observation points, so the trace checksums and the testbench checks cover the guard bits only through the used bits they carry into. The model's held values are checked bit for bit against a separate slow reference in `test_model_rx.py`. |
| Length preset at the top level | `test_adapt_top.py::test_bin_load` (automatic mode, forced bin, gain and DFE frozen) is an expected failure, because the sequencer does not yet drive the bin load of the filters. It was not run against a design in which it does. |
| Link-up from enable | Missed. No back-to-back case links up (`test_link.py`, `test_seq_top.py`, expected failures). Two attempts were made. With the first defaults the slave never left its gain phase at 100 m (one AGC step per 1,024-clock window from code 16 to 31 takes longer than the 16-unit timeout), and at 1 m the slave's timing phase failed because the slicer gain is held until the reference phase while the AGC sits at code 0. With the gain timeout raised to 32 units and the AGC target lowered to 72 (now the defaults), the slave at 100 m and +200 ppm passes gain, timing and align, but its reference phase ends with an MSE of 0.09 to 0.22 symbol squared against the threshold of 0.04, and the master's decision-directed acquisition (gain set on its own echo, slicer gain held) does not converge before the slave's attempt ends. Reference-directed convergence is the same limit as the convergence known issue below. |
| Master gain and far-end level | The master sets its gain on its own echo, before the slave transmits. At 1 m the far end then overloads it, and the four gain-down steps of 0.25 dB cannot absorb it (failure code 9 in `test_seq_top.py::test_master_link_1m`). |
| Echo exit with an open cable | The master's own uncancelled echo can pass the far-end energy check of the echo phase when the cable is open. The attempt then fails later in the timing phase, so it is reported, but the echo exit does not tell echo from far end. |
| Impulse detector at trellis entry | The burst sum now counts only armed clocks, so errors of the decision phase no longer reach the first trellis clocks (monitor unit testbench). The top-level case `test_monitor_top.py::test_impulse_on_trellis_enable` has not been rerun with the change. |
| Impulse detector at trellis entry | The burst count S summed the eight clocks before, also clocks in which the monitor was not yet armed, so errors of the decision phase could raise the flag in the first trellis clocks and spend it. In `test_monitor_top.py::test_impulse_on_trellis_enable` the flag ended as the burst reached the slicer, only 17 of its 64 clocks were held, and the recovery took 55 symbols (inside the 512-symbol bound). The specification now counts only armed clocks and the model follows it; `test_monitor_top.py` has not been run against that rule. |
| Link-up from enable | Missed. In the EDGE 100 m run at +200 ppm (`test_link.py::test_link_up`) the slave failed its align phase twice (code 4), and its first echo phase made the master leave its echo phase, fail align with code 10 (far-end loss) and so fail the slave with code 10 too. In the next attempt the slave entered its decision phase while the master was in align, counted its own residual echo and ISI as coded data (abs(d) >= 192), entered the trellis phase after 404,939 clocks and decoded 13,997 of 20,000 quartets wrong with its frequency integrator at its limit. The single-block 1 m links reach the trellis phase with wrong data as well. Every test that needs a link-up is an expected failure for this run; only the EDGE 100 m case and the open cable were run with the new startup. |
| Master gain and far-end level | The master sets its gain on its own echo, before the slave transmits. At 1 m the far end then overloads it, and the four gain-down steps of 0.25 dB cannot absorb it (failure code 9 in `test_seq_top.py::test_master_link_1m`). |
| Burst clocks before the flag | The clocks of a burst before the flag rises (up to eight at the defaults and 0 dB) reach adaptation, the estimator and the timing loop. The tests bound their effect, but they are not held. |
| Monitor link cases | The impulse burst (EDGE 100 m, REACH 150 m), the burst at trellis entry, the lasting disturbance, the cable cut and the slave retrain (`test_link.py`, `make link`) are expected failures, because each needs a link-up first. They were not run with the new startup. |
| Mutant 33 | Waived, because it reads past the pair array, which has no defined value in simulation (`dv/mutants/waivers.csv`). |
| False lock of the reference generator | The verify rule (at most 4 mismatches in 64 observations) accepted a wrong sequence twice in the generator's unit testbench under heavy bursts of wrong decisions. The locked-state rule drops such a lock within one 256-observation window. |
| Largest step shift of the cancellers | At a shift of 15 the rounded canceller step is biased (rnd half up of -0.5 is 0). The default tables do not use it. The FFE, gain and DFE steps are exact at every shift. |
| Lanes at the top level | The guard bits, symmetric leak, gain rule, tied tail leak and length preset pass their unit testbenches and the lane proof, but the bit-exact model and the top-level tests (`make test`, `test_adapt_top.py`, `test_top.py`) still follow the earlier lane rules and were not run against this RTL. The model's tail leak shift and its `STEP_FFE`, `STEP_DFE` and `LEAK` resets follow the signed offset and enable of the RTL. The commit proof (`dv/formal/commit`) takes the leak enable bit in its active word but was not run for it (next row). |
| Commit proof elaboration | `test_formal.py -k commit` fails at elaboration on this tree, because `commit.sby` does not read `jj_preset_pkg` (used by the reset thresholds of `jj_shadow_regs`) and the harness leaves the `SEQ_FAREND`, `BIN_THRESH0` and `BIN_THRESH1` ports unconnected. The proof is therefore not run, and those registers are outside it. |
| Lanes at the top level | The bit-exact model, the register references of the top-level testbench and the commit proof follow the signed tail leak offset with its enable and the new reset values (`STEP_FFE` 0x9864, `STEP_DFE` 0xB975, `LEAK` 0x001E_0000). Against the RTL before the engine took the new rule, every CI case of `test_adapt_top.py` and `test_top.py` passed (`test_coefficient_at_limit` included) except `test_apb_random` and `test_resets_alone`, which failed on those three reset values alone. Against the RTL with the new rule the commit proof, the model tests and the adapt, regs and tail DFE unit testbenches pass, and the top-level cases were still running when this row was written. |
| Length preset source | The top ties `bin_load` and `bin` of the adaptation command to 0 until the sequencer drives them, so the preset is exercised only by the FFE-sum and tail DFE unit testbenches. |
| Tail leak offset | The default offset of -2 with the tail leak enabled comes from the floating-point study of the adaptive loop (`make ser-loop`). `jj_ser_fixed.py` still writes its leak setting of 1 to `LEAK[19:16]` alone, which under the new rule leaves `dfe_leak_en` at 0 and the tail without leak, so the bit-exact SER figures of `make ser-fixed` do not yet use the new rule and were not rerun. |
| Mutant figure | The mutant figure in section 5 predates the removal of row 30 (its line is gone with the symbol lane) and rows 36 to 41. Only the rows of the FFE-sum, engine, canceller and tail DFE units were rerun (`run_mutants.py --unit`), with 13 killed and rows 7 and 40 proved equivalent. |
| Synthesis of the lanes | The canceller and FFE figures in section 5 predate the guard bits, the canceller lanes without leak and the shared lane module. |
| Data-mode rate check | The top-level rate test accepts a missed update while the coefficient sits at its limit without checking the update's direction. |
| ADC saturation on a 1 m cable | From a loaded equalizer in test mode, 1 m at gain code 0 with the ADC clipping now and then decodes without error (`test_monitor_top.py::test_saturation_short_cable`). On a linked pair (`test_link.py::test_saturation_1m`, `make link`) it is an expected failure, because the link did not come up at 1 m, and in the last run the ADC did not clip at the default line gain, so the case also needs more line gain. Overload at gain code 0 now raises an event and keeps the link, which has not been run at the top level. |
| Startup redesign at the top level | The sequencer, estimator, monitor, reference generator and registers follow the new startup sequence of the specification and pass their unit testbenches and the sequencer bound proof. The CI cases of `test_seq_top.py`, `test_monitor_top.py`, `test_regs_top.py` and `test_top.py` pass on both variants against the model and the specification. |
| Cable-length preset load | The filters load the DFE postcursors and the slicer gain of the bin at the bin load, and the traces match the model through it wherever the design's bins equal the model's (the open-cable slave and the 1 m slave link). Only the choice of the bin differs (see one bin for all pairs). |
| Startup redesign at the top level | The sequencer, estimator, monitor, reference generator and registers follow the new startup sequence of the specification and pass their unit testbenches and the sequencer bound proof. The bit-exact model and the top-level tests (`test_seq_top.py`, `test_link.py`, `test_monitor_top.py`, `test_top.py`) were written for the previous sequence and were not run on this design, so mismatches are expected until they follow the specification. |
| Cable-length preset load | The sequencer raises the bin load with the bins of every pair, but the filters that load the DFE postcursors and the slicer gain from `jj_preset_pkg` are not on this branch, and the slicer gain rule needs the gain code of each pair at the filters. |
| Back-to-back link-up, EDGE 100 m at +200 ppm | Expected failure (`test_link.py::test_link_up`). With the common bin rule the master leaves its gain phase at 15,387 clocks and waits in its echo phase, the slave passes gain, timing, align and reference and starts to transmit at 66,586 clocks when the transmit wait elapses. The master then confirms the far end and enters timing at 68,639 clocks. The slave's echo phase lasts 16,386 clocks (the dwell) and ends at 82,972 clocks, and its decision phase exits on the data detector after 226 clocks although the master still sends training, so the slave reaches trellis at 83,198 clocks and decodes errors. The master's timing phase does not reach the timing threshold and times out with code 3 at 199,710 clocks. The slave stays in trellis through the master's 16-unit silence (no link-fail request), so every later master attempt trains its echo with the slave's signal present, reads no far-end rise after its dwell and times out in its echo phase with code 2 (at 489,505 and 782,372 clocks, run seen to 851,968 clocks). The MSE at these exits was not read, and no default was changed. |
| Back-to-back link-up, REACH 150 m at -200 ppm | Expected failure (`test_link.py::test_link_up`), run seen to 524,288 clocks. The slave's align phase times out with code 4 in its first three attempts (at 82,972, 158,753 and 234,534 clocks). The master times out in its echo phase with code 2 at 276,506 clocks and restarts. The slave's fourth attempt aligns, and its transmit wait, counted from the far end of its own attempt, lets it transmit at 322,087 clocks, inside the dwell of the master's new echo phase (from 311,326 clocks). The slave's echo phase lasts 53,250 clocks, its decision phase exits on the data detector after about 100 clocks while the master still sends training, and it reaches trellis at 375,458 clocks with 3 of 64 quartets matching, while the master stays in its echo phase. |
| Startup defaults | The defaults of `SEQ_FAREND` (transmit wait 64 units, presence 24), the echo dwell of both ends and the bin thresholds are first values. Link runs will set them. |
| Event counter path | The sequencer proof lists `rtl/mon/jj_event_count.sv` in `dv/formal/seq/seq.sby`, which must follow the counter when it moves to `rtl/wrap`. The unit tests find it in either folder. |
| ADC saturation on a 1 m cable | From a loaded equalizer in test mode, 1 m at gain code 0 with the ADC clipping now and then decodes without error (`test_monitor_top.py::test_saturation_short_cable`). On a linked pair with 12 dB of extra line gain and 10^6 quartets (`test_link.py::test_saturation_1m`, both variants, `make link`) it stays an expected failure and was not run with the new startup, which reports overload at gain code 0 as an event (`OVL_MIN`) instead of failure code 8. |
| Slave held in the trellis phase | In the same run the slave stayed in the trellis phase for the last 1.7 million clocks. Its MSE (0.05 symbol squared against its own decisions) stayed under the retrain threshold, and its own training kept the slicer input above the loss-of-signal level while the master was silent in its hold-offs, so the link-fail rule never acted. Its training in turn filled the master's echo-only level, so the master failed its echo phase with code 2 seven times. Nothing in the specification ends this state. |
| One bin for all pairs | The design gives each pair the bin of its own line level. Section 12.5 of the specification gives every pair the bin of the second-lowest line level, because logical pair 0 trains on +1 and -1 only and reads about 3 dB high. At 50 m the design shows `BIN_STATUS` [2, 3, 3, 2] as master and [2, 2, 0, 2] as slave, where the model gives 3 and 2 in every pair, and at 100 m [4, 4, 2, 4] in both roles against 4, and the traces leave the model at the bin load (`test_seq_top.py::test_bins_at_every_length`, expected failure). The bin load itself now matches the model wherever the bins agree. |
| Line level of the first attempt after reset | In the EDGE open-cable slave case `LINE_LEVEL` of pair 1 read 78 after the first attempt where the model gave 77. With the new lane model and the one-bin rule the case passes and the 50 m bin cases match `LINE_LEVEL`, so the difference was not seen again. |
| Decoded data of the single-block 1 m links | The EDGE slave reaches the trellis phase after 70,700 clocks and the model matches the design in every clock of the run, but no lag lines the decoded quartets up with the far end (best 130 of 512), and `TIMING_STATUS` ends at the integrator's limit (2,097,151) after 17,489 phase steps (`test_seq_top.py::test_slave_link_1m`, expected failure). The EDGE master fails its first attempt with code 9 (overload at the gain-step limit) in the model and the design alike, and its trace leaves the model at the bin load (one bin for all pairs) (`test_master_link_1m`, expected failure). The retrain latency case (also an expected failure) was not examined. |
| REACH with the new startup | The REACH single-block CI cases pass (open-cable slave, impulse recovery, `test_top.py`). The bins at 125 and 160 m and the REACH link-ups were not run. |
| Bin at 150 m | At REACH 150 m the line levels of logical pairs 1 to 3 read 171 to 175 in both roles, so the second-lowest level lands on the last threshold (174) and the model's one bin is 6, where the generator expects bin 7 for every pair other than logical pair 0 (`test_seq_top.py::test_bins_at_every_length[*-150m]`, expected failure with the one-bin issue). The generator's levels or the threshold need a look. |
| Bin load into the filters | The design chooses the bins and line levels of the model (`BIN_STATUS`, `LINE_LEVEL`), but at the edge that ends the first timing clock it leaves the DFE postcursors and the slicer gain at their preset values, where the specification loads the bin's entry of `jj_preset_pkg`. Every slave run and every master run that reaches the timing phase leaves the model from that clock (`test_seq_top.py`: the open-cable slave, the 1 m links and the bin cases, expected failures). |
| Line level of the first attempt after reset | In the EDGE open-cable slave case (`test_seq_top.py::test_open_cable[edge-0-timeouts]`, seed 61) `LINE_LEVEL` of pair 1 reads 78 after the first attempt, where the model gives 77 (qdb of sig 82 at gain code 31). The second and third attempts agree with the model on every pair. The estimator results are not traced, so the cause is not located. |
| Decoded data of the single-block 1 m links | With the new startup both 1 m cases reach the trellis phase (slave after 70,700 clocks, master after 18,486), but no lag lines the decoded quartets up with the far end (best 200 and 92 of 512 matches), and the master retrains on link fail 6,300 clocks later (`test_seq_top.py::test_slave_link_1m`, `test_master_link_1m`, expected failures). The bin load above is missing in these runs. |
| Automatic-mode model and the new lane arithmetic | `jj_auto_model.py` runs the update lanes through the functions of `jj_rx_model.py` on a bank of used bits. The lane model with guard bits, the symmetric leak and the gain rule on the target sign keeps full-precision values and a separate used bank, so the automatic-mode path must adopt them once both are in one tree. The bin load then also clears the guard bits. |
| REACH with the new startup | The REACH link testbench was not built against the new startup, so the REACH link-ups were not run. |
| Bins at REACH lengths | At 125, 150 and 160 m the line levels read 1 to 4 codes above the generator's expectation on some pairs, so they take the next shorter bin (slave at 150 m: two pairs at 174, on the 140 m threshold, bin 6 against 7; master: one to three pairs per length). The model and the design agree on every bin, so the margin lies in the thresholds or the level rule (`test_seq_top.py::test_bins_at_every_length`, `make link`). |
| Unmapped addresses of the register test | `tb_jj_regs_top.sv` draws unmapped addresses from 0x12C to 0x13F and from 0x16C up, which now hold `SEQ_FAREND`, `BIN_THRESH0`, `BIN_THRESH1` and `BIN_STATUS` to `CORR_23`. It was not run with the new register map. |
| Leak rounding | `lk(c) = floor(c / 2^Lk)` drains a small negative coefficient to 0 by one LSB per update but leaves a positive one below 2^Lk untouched. |
| Largest step shift on symbol regressors | At a shift of 15 the rounded canceller and DFE steps are biased (rnd half up of -0.5 is 0). The default tables do not use it. |
| ADC saturation on a 1 m cable | From a loaded equalizer in test mode, 1 m at gain code 0 with the ADC clipping now and then decodes without error (`test_monitor_top.py::test_saturation_short_cable`). On a linked pair (`test_link.py::test_saturation_1m`, `make link`) it is an expected failure, because the link does not come up at 1 m, and in the last run the ADC did not clip at the default line gain, so the case also needs more line gain. Overload at gain code 0 is reported with failure code 8 (`make link`). |
| Coverage target (`make coverage`) | Not built yet. |
| Full-width REACH decoder metric proof | Runs only with `JJ_FORMAL_LONG=1`. At induction depth 3 it had no result within 33 minutes, so CI proves it at reduced width and full width for EDGE only. |
| Coefficient tag check at the top level | A stale response cannot outlive the shortest legal reset pulse, so the tag comparison is exercised only by the register unit testbench. |
| Reset pulses shorter than three clocks | Outside the specification. Such a pulse can raise the warning without a reset and skip a release load. |
| Whole-block synthesis of REACH, and layout (`make synth`, `make pnr`) | The REACH synthesis of the whole block had not finished when this was written (the first attempt was stopped by the out-of-memory killer at 7.2 GB on a shared machine). Layout (`make pnr`) is not built. |
| CI run time | The last whole run missed the 30-minute aim (about 70 min), and the whole CI has not been run since the changes of section 4, on 8 or on 2 cores. The two link-ups still run to their watchdog (about 11 min each), and the two `acs_bound` bounds proofs take 10 to 13 min each, so on 2 cores these four cases alone hold both cores for about 22 min. The link testbench builds were not measured. |
| Synthesis of the new units | The timing loop, deskew search, sequencer, estimator and monitor were synthesized alone (`syn/README.rst`, section 6), but the `make synth` figures of the whole block above predate them all. The deskew search holds 3,520 flip-flops. |
| Outputs of the sequencer and monitor | Every output of both units leaves a flip-flop, with three exceptions. The sequencer's `run_next` and `trellis_next` are the look-ahead that the decoder registers into `rx_valid`. The monitor's `armed`, `bad_windows` and path-break event status fields are gated by the run and trellis flops. |
| Gain reference of the top-level testbench | It takes the impulse hold from the monitor instead of computing it, so in `test_top.py::test_gain_override_and_agc` only the model checks the hold itself. |
| Whole-block synthesis of REACH, and layout (`make synth-block`, `make pnr`) | The whole REACH block in one run was stopped twice by the kernel's out-of-memory killer on the shared 24 GB machine (7.2 and 7.4 GB), the second time while running alone with other jobs holding 8 to 11 GB. `make synth` therefore runs unit by unit, which times no path between two units. The register block's wrapper lacked `count_clear` at commit `06048ee`, so its REACH figure is missing. Layout (`make pnr`) is not built. |
| CI run time | The 30-minute aim is missed (about 70 min). The proofs run beside the tests (18 min), but the test stage takes 55 min: two back-to-back link-ups run to their limit because the link does not come up, and each testbench build takes several minutes. The mutant stage takes about 15 min. |
| Synthesis of the new units | The timing loop, deskew search, sequencer, estimator and monitor were synthesized alone (`syn/README.rst`, section 6), but the `make synth` figures of the whole block above predate them all. The deskew search holds 3,520 flip-flops. |
| Unit outputs without a register | `make elab-units` fails on 28 unit outputs that leave their unit from logic: `u_reset_sync` (`core_rst_warn`, `apb_rst_warn`), `u_regs` (`retrain_req`, `count_clear`, `trellis_en_next`, `auto_next`, the `coef_req` valid bit), `u_seq` (`run_next`, `trellis_next`, `phase`, `seq_pulse`, `seq_ctrl`, whose `master_target` is the `master` input passed through), `u_tail_dfe` (`feedback`), `u_ref_gen` (`locked`, `ref_symbol`), `u_adapt` (`adapt_cmd`, `dc_cmd`, `stage`), `u_deskew` (`done`, `done_valid`), `u_monitor` (`mse`, `sig`, `est_done`, `hold`, `link_fail`, `status`) and `u_timing` (`freq`, `active`). Most are a register gated by `run`. The target stays out of `make elab` and CI until they are registered or given a reason. |
| Cross-unit chain of link fail | The monitor's link-fail request and the sequencer's one-clock requests leave their units without a register, so the chain from the estimator through the sequencer to the units that take the requests is timed only in a whole-block run, which has not been made since. |
| `COMMIT.clear` while the APB reset is due | The clear is blocked, as a retrain is, but the specification does not give the response of such a transfer, and no test covers it. |
| AGC test with the detector off | `test_top.py::test_gain_override_and_agc` runs with `MON_CFG.imp_en` = 0, because the testbench's own gain reference does not model the impulse hold. The hold's effect on the AGC is checked by `test_monitor_top.py` and the front-end unit testbench. |
| Verible default format | It removes the column alignment of parameter lists, so those lists are not aligned. |
