# Jiujiang-DSP

Jiujiang-DSP is the receive signal processor of one port of a four-pair 1 Gb/s copper PHY. It takes one
10-bit ADC sample per pair in every 8 ns symbol period and delivers decoded quartets of five-level
symbols, with an eight-state 4D trellis decoder that folds the first postcursor (EDGE) or the first two
(REACH) into its branch metrics. The RTL is hand-written SystemVerilog for one 125 MHz clock on ASAP7.
The interface specification is `doc/interface.rst`, and the review of the plan is
`doc/design_review.rst`.

## 1 Block Diagram

```
 adc_sample --> front end --(-)--> FFE --> gain --> tail DFE --> deskew FIFO --> pair map --> lookahead --> rx_symbol
  (4 x 10)      DC restore   ^     16 taps         | y, d,      (depth 8)    y, f1 (f2)   decoder      rx_valid
                overload     |                     | b, e          ^  map, polarity, skew  8 states
 pga_gain <---- AGC          |                     +--> error e --> adaptation engine --> update lanes
                             |                     +--> b --> reference generator --> r (reference mode)
                             |                     +--> b --> deskew search ------+
                             |                     +--> d, phi --> timing loop --> phase-code output --> phase_code
                             |                     +--> e, d --> monitor: estimator, impulse hold, link fail
                             |                           b (logical) + rx_symbol --> error-propagation count
 tx_symbol --> alignment 0..7 --> echo (128 / 192 taps) and NEXT (3 x 64 taps) replicas, at ADC scale
 link_enable --> startup sequencer: phases, class search, timeouts, attempt limit, retrain --> controls, rx_status
                 preset ROM (8 bins x 9 entries) --> shared load path --> FFE, gain and DFE coefficients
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
- Sum stage that subtracts the echo and NEXT replicas from the front-end output at ADC scale, with a
  saturating 14-bit residual, in the clock of the FFE's input register, so it adds no latency. FFE of 16
  taps per pair on the residual with real multipliers and a pipelined tree, and the positive slicer gain
  with rounding and saturation.
- Echo canceller with alignment delay 0 to 7 and 128 or 192 shift-add taps per pair, and NEXT canceller
  with three 64-tap paths per pair. Each replica reaches the sum stage with its sample, so echo paths that
  start 1 to 8 symbol periods after the transmit symbol are covered from their first tap.
- Tail DFE for postcursors 2 (EDGE) or 3 (REACH) to 16, retimed so that the decision loop is one select,
  one add and the slicer, with a three-level slicer until the decision phase and a five-level one from
  then on (in test mode from `CTRL.five_level` or the trellis enable).
- Deskew FIFOs of depth 8 and the 4x4 pair map, which moves y with its sign and the decoder postcursors
  without it. Map, polarity and skew come from registers in this release.
- Eight-state lookahead trellis decoder with 1D metric precompute, survivor-selected muxes, modulo path
  metrics, register-exchange survivor memory and an output stage that keeps every emitted quartet on a
  legal trellis path.
- Timing recovery on the slave: Mueller-Muller detector at the slicer input of the timing pair, a
  second-order loop with acquisition and tracking gains, a frequency integrator that spans about
  +-977 ppm, and a 31-bit phase accumulator that drives the phase-code output stage. The detector bias
  is `TIMING_CFG.rho` while the loop acquires and `TIMING_CFG1.rho_trk` (0 at reset) once it tracks, so
  the loop settles where the equalized first precursor of the timing pair is zero. The code wraps
  between 127 and 0 and moves at most one step per clock. The stage is reset only at power-on, and the
  phase holds on a master.
- Three-level training on every logical pair (mean square 0.5), with the zero pattern of each pair the
  generator's bit sequence at its own delay, so that any pair rebuilds the generator state.
- Deskew search: lock to the far end's training sequence from the zero flags of whichever physical pair
  first verifies, at either polarity, with its logical pair told by its signs (32 candidates checked in
  parallel, the fewest mismatches winning), then 240 parallel correlators (every physical pair against every logical pair at offsets -7 to +7, six
  symbols of cable skew plus the one symbol of a class wrap), and a time-shared scan that writes pair
  map, polarity, skew and the reference pair of the reference generator. Its done and valid outputs are
  flip-flops. A search takes 414 clocks with the default window when the first attempt verifies.
- Startup sequencer with the master order gain, echo, timing, align, reference, decision, trellis and
  the slave order gain, timing, align, reference, echo, decision, trellis. It has a timeout per phase,
  one attempt timer that is never restarted, a start clock that presets the coefficients, failure codes
  with an interrupt and a hold-off. In the master's echo phase the cancellers train from its first clock
  until the far end is detected and freeze in the next clock. The detection subtracts the lowest
  echo-only level of any window since the dwell (112 units at reset) ended, and four full far-end
  windows then confirm it and give the line level. The slave leaves its reference
  phase only after a minimum transmit wait from the last onset of far-end energy, which a window
  without the far end restarts, and its echo phase trains the
  cancellers alone until the MSE passes the timing threshold, with the reference generator on its
  flywheel and the timing loop coasting on its held frequency. Loss of the far end fails an attempt from the timing phase on, by the signal level in
  decision mode, by the correlation with the reference in reference mode and, in the trellis phase, by
  the absence of five-level decisions. The decision phase ends on five-level decisions counted on every
  pair. Nothing adapts on decisions before the reference phase: in the timing and align phases the loaded
  entries stay frozen, only the slave's timing loop and the DC restore run, and the master's cancellers,
  trained against the zero target in its echo phase, are frozen until the reference phase. At the move
  into the timing phase every pair takes the cable-length bin of the second-lowest line level of the
  four, each level the mean of four estimator windows (on the slave, four windows of its gain phase with
  settled codes). The master then runs the phase-class search on every pair: it loads each of the eight class
  entries of the bin, lets it settle, measures one estimator window of the frozen three-level slicer
  error with every lane and the DC restore held, keeps the smallest (the lower class on a tie) and loads
  it. The slave loads the bin's lock entry into every pair and searches the three pairs other than its
  timing pair once the loop has settled on its tracking bias. The timing exit reads the search's scores.
  `SEARCH_CFG` forces the class of any pair, and `CLASS_STATUS` shows the entry of every pair. The
  five-level slicer runs from the decision phase on. Overload is handled within the phase. At gain code 0 it raises an event, an interrupt and a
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
  refreshed every 4 periods in training and every 16 in data mode. The data-mode steps (FFE 13 on the
  residual at 2^-4 ADC LSB, gain 12, DFE 11) and the tail leak offset of -2 reset to the values of the
  floating-point study of the adaptive loop, and the canceller steps (echo 3, 4, 7 and 10, NEXT 5, 6, 8
  and 10) to those of the quantized canceller study. The echo and NEXT classes keep a dwell count of their
  own, which a change of error mode does not restart, so the master's cancellers keep their finest
  training step from the echo phase into the reference phase.
- Update lanes, one for every four coefficients, in the FFE, gain, echo, NEXT and tail DFE units, all
  built from one lane module. The FFE, slicer gain, tail DFE and canceller coefficients hold 15, 6, 9 and
  9 guard bits below the bits their filters use, so every step shift is exact and the leak of a small tap
  moves them. The canceller lanes take the transmit symbol aligned to the FFE cursor as regressor. The leak
  rounds towards zero on both signs. The lane arithmetic saturates on the full-precision value. The
  slicer gain adapts on the sign of the target symbol and holds on a zero target. The cancellers and the
  decoder postcursors never leak. An APB write to a coefficient wins over a lane update of the same
  coefficient in the same clock and clears its guard bits. The FFE cursor never adapts. Taps 0 and 1 of
  the slave's timing pair hold the lock entry's values.
- Phase-class presets: the generated table `rtl/pkg/jj_preset_pkg.sv` holds, per variant and per
  cable-length bin, eight phase-class entries and a lock entry, each with 16 FFE taps, 16 DFE
  postcursors and a slicer gain (71,424 bits). One load path shared by the pairs reads it as a ROM of
  packed columns and writes one FFE tap and one DFE postcursor per clock, 16 clocks per pair, with the
  gain scaled to the pair's gain code.
- Reference generator that locks to the far end's training sequence from the zero flags and signs of
  the reference pair that the deskew search chose (logical pair 0 with the register map). It detects
  loss of lock and supplies the reference symbol of every pair, with the map, polarity and skew in use,
  for reference-directed training. In that mode it also drives the tail DFE feedback.
- Every block output is driven straight from a flip-flop, and so is every unit output of the top except
  those listed with their reasons in `rtl/lint/unit_outputs.txt`. `make elab` checks both.
- Reset synchronizers that assert a lone core or APB reset through a clocked path, and bit
  synchronizers for `link_enable` and `master_select`.

## 4 Build and Test

The tools are Verilator 5.052, slang, Verible, Yosys 0.69 with read_slang, SymbiYosys, Python 3 with
NumPy, pytest and pytest-xdist. The synthesis and layout targets also need the OpenROAD flow with the
ASAP7 platform (`FLOW_HOME`), `prlimit` and GNU time. The test command, which CI runs through `bash .ci/run`, is:

```
make ci
```

| Target         | What it runs                                                                  |
|----------------|-------------------------------------------------------------------------------|
| `make lint`    | Verilator -Wall and slang on both variants, slang on every synthesis wrapper, Verible format check |
| `make elab`    | Yosys reads the whole design for both variants, no latch, loop or multiple driver, every output port driven by a flip-flop, and every unit output of the top driven by a flip-flop or listed in `rtl/lint/unit_outputs.txt` |
| `make ci`      | `lint` and `elab` side by side, then the tests of `make test`, the proofs of `make formal` and the rows of `make mutants` in one pytest pool (`make ci-pool`) |
| `make elab-units` | Lists every unit output of the top not driven by a flip-flop, listed or not, both variants (outside CI) |
| `make test`    | Unit testbenches, top-level tests against the bit-exact model, model tests, the two CI link-ups |
| `make link`    | The long runs marked `link_long` in `test_link.py` and `test_seq_top.py` (other offsets, 1 m and 50 m, slave enabled first, phase wrap, latency at three link-ups, retrain of either end, master failure in the slave's startup, open cable, clipping at 1 m, the monitor cases, the cable-length bins, overload at gain code 0), outside CI |
| `make regress` | The cases marked `regress` (convergence from reset, the EDGE link attempts at 1 m in automatic mode, the cable lengths of `test_top.py` other than EDGE 100 m and REACH 150 m), then `make link`, outside CI (run time in section 5) |
| `make formal`  | SymbiYosys proofs only                                                        |
| `make mutants` | The mutant table (deliberate test bugs) against its catching tests           |
| `make ser`     | Floating-point SER study on the cable model: reference depth sweep (`ser-depth`), loss table (`ser-table`) and lock-entry phase scan (`ser-scan`), outside CI. `make ser-held` reruns the earlier study at the zero-hold link phase |
| `make ser-loop` | Floating-point model of the adaptive loop, SER of its frozen sets (outside CI) |
| `make ser-canceller` | Floating-point loop with the sum point before the FFE: canceller gradient through the FFE, lane sizing with quantized guard bits, and coefficient and replica ranges (outside CI, about 12 min on 2 workers) |
| `make master-study` | Bit-exact study of the master's class search and align phase at 16 arrival phases (EDGE 1, 50 and 100 m, REACH 150 m) and of the slave's lock phase against the lock entry's design phase (outside CI, about 15 min on 3 workers) |
| `make ser-fixed` | SER of the bit-exact hybrid on adapted coefficients at the reset steps and tail leak (outside CI). With `make ser-loop`, which sweeps the tail leak offset, it replaces the leak study of the previous lanes (`make ser-leak`) |
| `make synth`   | Synthesis and timing at full size, unit by unit (every instance of the top), both variants, one run at a time with a memory cap (outside CI) |
| `make synth-block` | Synthesis and timing of the whole block in one run, both variants (`SYN_VARIANTS` selects them), one module per unit (outside CI) |
| `make synth-units` | Unit synthesis to the floorplan and timing with the OpenROAD flow (outside CI) |
| `make gate`    | Gate-level test of the whole-block netlist of `make synth-block` in Icarus with the ASAP7 cell models: reset from X with every control output known, then register and coefficient accesses checked against the specification (outside CI, `GATE_VARIANT`, `GATE_NETLIST`) |
| `make pnr`     | Layout of every unit with the OpenROAD flow, both variants, the canceller, FFE and tail DFE at fewer taps, each checked for unrouted nets, router DRC violations and setup and hold at both corners after extraction (outside CI, `syn/README.rst` section 8) |
| `make build-cost` | CPU seconds of one testbench build with the compiler cache disabled, and the clocks per CPU second of the link CI case (outside CI) |

The three synthesis targets time setup and hold at the slow and the fast corner, and each stops with an
error when either is violated. `make pnr` goes on to the next unit after a failed or missed layout and
fails at the end.

Every stage of `make ci` takes its job count from `nproc`, so a 2-core machine runs two pytest workers.
The pool hands out the two link-ups, the two `acs_bound` bounds proofs, the builds of the top-level and
register testbenches (`test_builds.py`) and the mutant rows with an equivalence proof or a top-level
test first, in that order. The other mutant rows follow, and the cases that use the shared builds come
last, so that no worker waits on a build lock while other cases are left. Each testbench is verilated
once per variant, source digest and option set under `build/`, and every test file that uses it shares
the binary. Unit parameters that only steer the testbench (`Seed`, `Master`)
are plusargs, so both cases of such a unit share one build. The C++ compiler runs through ccache
(`OBJCACHE`), with its store in `build/ccache`. Sources are passed to Verilator relative to the
repository root, so the copies made by `make mutants` generate the same C++ for every unchanged file
and compile it from the cache. The initial process of the top-level testbench verilates to one C++
file of about 40 MB, which gcc had not compiled at -O1 after 11.8 CPU minutes. Generated files above
8 MB are therefore compiled at -O0 in that build. The process runs once per test and mostly waits on
clocks. The link testbench does its per-clock work in its initial process. It is compiled at -O1 in
parallel groups with half the machine's cores, because -O1 builds in less than half the CPU time of
-O2 and simulates no slower (section 6, CI run time). Every worker holds the case it runs and the
next one, so every long case is followed by a short one. Each mutant row is one pytest item of
`dv/mutants/test_mutants.py`, collected only with `--mutants all` or a list of row ids, and it runs
exactly as in `make mutants` with one compile job. The pool prints the mutant table at its end, and
it fails on a row that is neither killed, proved equivalent nor waived, on a selected row without a
result and on more than two waived rows.

## 5 Measured Results

The figures below were measured on this machine (8 cores, 24 GB) with the commands named in the last
column. Most runs shared the machine with other builds (load average 7 to 18), so run times are upper
bounds. Each run is described in full in the section of the specification or the test it names.

### 5.1 Checks of every landing

The table below lists the checks that CI runs.

| Figure | Measured | Target | Make target or command |
|---|---|---|---|
| Lint, Verilator -Wall and slang, both variants, slang on the synthesis wrappers, Verible format | clean | clean | `make lint` |
| Yosys elaboration, latches, loops, multiple drivers, block outputs not driven by a flip-flop, unit outputs not driven by a flip-flop and not listed | none | none | `make elab` |
| Unit, model and top-level tests (CI selection, markers `regress` and `link_long` left out) | 900 passed, 1 skipped (the full-width REACH metric proof, see known issues) and 62 expected failures (the two CI link-ups, 58 checks of the preset table, and the canceller-stage and timing-freeze cases, whose 1 m stimulus does not reach the phase they check, all listed in the known issues), with the proofs and the mutant rows in one pool of 8 workers in 1,688 s at commit `80a6fe9` | all pass | `make test` |
| Proofs (alignment FIFO, commit of all 35 shadow words, decoder metrics and bounds, legal output, update lane with guard bits at 4-bit width, sequencer bound, monitor flag and hold bounds, monitor bad-window count and its clears, equivalence check control) | every proof passes in the pool above (the two `acs_bound` bounds proofs 597 and 567 s), the sequencer proof now with the echo-only level, the canceller freeze while confirming, the canceller start and the timing freeze, except the full-width REACH metric proof, which is skipped | all pass | `make formal` |
| Mutants (deliberate test bugs) in `dv/mutants/mutants.csv`, rows from every unit | 65 killed, 3 proved equivalent, 1 waived (row 33), 0 failed, of 69, as items of the pool above at commit `80a6fe9` (the canceller proof rows 7 and 40 took 1,251 and 1,093 s) | at most 2 waived | `make ci` (`--mutants all`), or `make mutants` alone |
| CI run time, `bash .ci/run` on a clean clone with an empty HOME, 8 cores | 1,824 s (about 30.4 min), passed, at commit `80a6fe9` (lint and elaboration 136 s, tests, proofs and mutants 1,688 s), missed by 24 s, with no other job on the machine. At commit `32ce867` it passed in 3,516 s (900 passed, 1 skipped, 62 expected failures, mutants 65 killed, 3 proved equivalent, 1 waived of 69) beside the two whole-block syntheses of section 5.4, which held two to four of the eight cores, so that figure is not a run time of CI alone | 30 min | `bash .ci/run` |
| CI run time, `bash .ci/run` on a clean clone with an empty HOME, 2 cores | not run on this release. The last measurement, 6,448 s (about 107 min) at commit `31b5f09`, missed | 100 min | `taskset -c 6,7 bash .ci/run` |

### 5.2 Receive path, lanes and startup

The table below lists the functional results.

| Figure | Measured | Target | Make target or command |
|---|---|---|---|
| Sample-to-decision latency, EDGE and REACH | 30 and 38, equal at two starts | 32 and 40 | `make test` (`test_top.py`) |
| Bit-exact match of every decision, gain code and phase code in test mode | every traced clock matches, both variants | exact | `make test` (`test_top.py`) |
| Bit-exact match of every coefficient after every lane update, the used value of every class and the held value with its guard bits of the FFE, slicer gain and tail DFE (checksums of each in every clock), lanes with guard bits, symmetric leak, tail leak tied to the step and the gain rule | every traced clock matches in the directed cases of both variants | exact | `make test` (`test_adapt_top.py`) |
| Lane at its limit, freeze of each class, step schedule, APB write meeting a lane update, data-mode rate with the direction of a missed update at a limit, gain rule on zero targets, entry load at the move into timing, five-level control of test mode | pass, both variants | pass | `make test` (`test_adapt_top.py`, `test_top.py`) |
| Held values with guard bits against a separately written slow reference of the lanes | pass | exact | `make test` (`test_model_rx.py`) |
| Convergence from reset in test mode against the floating-point MMSE design | EDGE 1 m master 9.8 to 11.6 dB, EDGE 50 m and 100 m master 16.1 to 17.3 and 20.9 to 21.1 dB above the MMSE design (reference not locked), expected failures; the slave cases and REACH not run to the end on this design | within 3 dB, within 2^21 periods | `make regress` (`test_adapt_top.py::test_converge_from_reset`) |
| Bit-exact match in automatic mode (start clock, registered requests, both phase orders, far-end trigger, loss and transmit wait, bins, entry loads and the class search), single block | the CI cases match in every traced clock (open cable in both roles, overload persistence, timing loop), and both ends of the EDGE 100 m link run match over 114,466 clocks, through the entry loads, the class search, the align, reference and decision phases and the trellis phase. The 1 m single-block links were not rerun on this design | exact | `make test` (`test_seq_top.py`, `test_link.py`) |
| Open cable from enable, single block: failure code, interrupt, hold-off, start clock and restart, attempt limit | pass in both roles, at least three failed attempts in 40 units, never a hang, no echo exit on the open cable | pass | `make test` (`test_seq_top.py::test_open_cable`) |
| Open cable at both ends of a back-to-back pair, EDGE | the slave fails with code 10 (far-end loss) every 39,941 clocks and the master with code 2 after 276,491 clocks, each with the interrupt, and both start again | failure reported, no hang | `make link` (`test_link.py::test_open_cable`) |
| Overload at gain code 0 (1 m, master target 0, saturating bursts on two pairs) | `OVL_MIN` 2 and `IRQ_STATUS.ovl_min` set, codes held at 0, no failure, every clock matches the model | events, no failure | `make link` (`test_seq_top.py::test_overload_at_minimum_gain`) |
| Cable-length bins, master and slave, far end starting at a random clock of an estimator window, one bin for every pair from the second-lowest line level | EDGE 1 to 100 m, both roles (12 cases): `BIN_STATUS` and `LINE_LEVEL` equal to the model's, and the bin equal to the generator's expected bin except at 25 m, where both roles read bin 0 against 1 (line levels 207 and 208 against 205 and 204), inside the accepted bins 0 to 2. Masters at 1, 10 and 25 m read bin 0 at gain code 0. REACH at every length of the generator's listing, both roles (18 cases): equal to the model's and inside the accepted bins, bin 0 at 1 to 25 m, 2 at 50 m, 3 at 75 m (shared levels 191 on the master and 190 on the slave against 190), 4 at 100 m (184 and 183 against 184), 5 (master) and 6 (slave) at 125 m against the expected 6, 6 at 150 m (shared level 174, on the last threshold) against the expected 7, and 7 at 160 m. At 75 and 100 m every pair of both roles took the expected bin | the model's bin | `make link` (`test_seq_top.py::test_bins_at_every_length`) |
| Link-up of a master and a slave back to back, EDGE 100 m at +200 ppm and REACH 150 m at -200 ppm, pair skews of 0, 6, 3.4 and 1.6 symbols, swapped and inverted pairs, both ends enabled in the same clock | no error-free link, expected failures (see known issues). EDGE 100 m at +200 ppm: both ends reach the trellis phase at 279,694 and 279,802 clocks, latency 30 at both ends from the class origin, map, polarities and skews found on every pair, but master 76,271 and slave 87,922 of 100,000 quartets wrong. REACH 150 m: the slave fails its timing phase (code 3) in every attempt | data within 2^21 periods, then 10^5 quartets without error, no overload | `make test` (`test_link.py::test_link_up`) |
| Master class search and align phase, bit-exact model, 16 arrival phases, first preset package | on this release (three-level training, new presets, far end after the default dwell): the master leaves align with the map found at 64 of 64 arrival phases and lengths (EDGE 1, 50 and 100 m, REACH 150 m), with the reference locked from logical pair 0 in 62 runs and from pair 1 in 2, and the nearest class chosen on 199 of 256 pairs. Slave lock phase against the lock entry's design: EDGE 1, 50 and 100 m within 0.4 to 1.9 steps, REACH 150 m 27 to 58 steps away and no align | every phase leaves align with the map found | `make master-study` |
| Impulse recovery, 64-symbol burst at 0 dB on every pair, from a loaded equalizer adapting in test mode, EDGE 100 m and REACH 150 m | pass, one impulse, no link-fail request, no gain step | within 512 symbols, no retrain | `make test` (`test_monitor_top.py::test_impulse_recovery`) |
| Impulse on trellis enable, EDGE 100 m, burst sum on armed clocks only | error-free 0 symbols after the burst end, 60 of the 64 burst clocks at the slicer held | within 512 symbols | `make test` (`test_monitor_top.py::test_impulse_on_trellis_enable`) |
| Clipping burst, lasting 0 dB disturbance, cable cut, 1 m saturation from a loaded equalizer, MSE and timing held through a burst, AGC with the detector on | pass | pass | `make test` (`test_monitor_top.py`, `test_top.py`) |
| Sequencer and monitor models against a second implementation (a priority-table walk of the phase rules over random streams of both roles; an interval reference of the monitor) | pass | pass | `make test` (`test_model_seq.py`, `test_model_monitor.py`) |
| Decision exit on five-level decisions of every pair, and code 10 for a trellis phase without coded data (three pairs of data keep the decision phase, a far end that stops sending data in the trellis phase of either role) | pass, the unit testbench against its own reference at units of 4 and 1,024 clocks, and the model against its second implementation | pass | `make test` (`test_units.py::test_unit[seq-*]`, `test_model_seq.py`) |
| Sequencer bound, trellis phase, hold-off or idle within L x U clocks of the first gain clock of an attempt | proved on the new startup (k-induction, unit of 4 clocks, 4-bit fields), covers reached for far-end loss and the slave's echo phase | proved | `make formal` (`test_formal.py`, task seq) |
| Timing loop, closed loop on a sampled pulse at +200 and -200 ppm, default gains (`ki_acq` 3, gear time 32 units) | lock within 11,409 clocks, f within 5 % of the offset within 43,624 clocks, one step per clock | lock, one step per clock | `make test` (`test_units.py::test_unit[timing_loop-*]`) |
| Deskew search time, default window | 406 clocks from start to done | inside the link-up budget | `make test` (`test_units.py::test_unit[deskew-*]`) |

### 5.3 Equalizer and SER

The SER figures are for the far-end channel of the cable model without echo, NEXT or the transformer
high-pass (section 10.9 of the specification). The floating-point rows of `make ser` sample at the link
phase that the lock entry gives the timing loop, and the loop and bit-exact rows at the earlier link phase
with the timing pair's precursor taps held at zero. An error event is a run of wrong quartets with fewer
correct quartets between them than the survivor depth. The table below lists the figures.

| Figure | Measured | Target | Make target or command |
|---|---|---|---|
| SNR at SER 1e-4 of the floating-point reference (per-survivor processing with all 16 postcursors, depth 32), seeds 1 to 3, EDGE 100 m and REACH 150 m | EDGE 20.51, 20.39 and 20.53 dB, REACH 23.69, 23.89 and 23.82 dB, 31 to 47 events per bracketing point. Depths 16 to 64 move it by less than 0.01 dB | reference | `make ser-depth`, `make ser-table` |
| Loss of the floating-point hybrid at the link phase with the lock entry, weights 0.4 (EDGE) and 0.05 (REACH), slicer-fed tail, seeds 1 to 3 | EDGE 0.55 dB (0.45 to 0.66), met with 0.45 dB margin. REACH 0.65 dB (0.50 to 0.87), missed | 1.0 and 0.5 dB | `make ser-table` |
| Loss at the best phase with the timing pair's precursor taps held at zero (seeds 1 to 3), and at the raw-precursor lock point without a hold (seed 1), design weights, slicer-fed tail | EDGE 1.04 and 5.31 dB, REACH 1.73 and 6.21 dB. The REACH raw-precursor points stopped at 24 batches with 28 and 15 events | none | `make ser-table` |
| Bound of any tail feed, sent symbols, best phase, design weights, seeds 1 to 3 | EDGE 0.53 dB, REACH 0.57 dB | none | `make ser-table` |
| Run time of `make ser` from an empty cache, 2 workers | depth sweep 10 min, table on seed 1 39 min, seeds 2 and 3 about 60 min (short set first, then the other rows), phase scan 4 min, about 115 min in all. The raw-precursor rows and the REACH row without a weight and with a slicer-fed tail ran on seed 1 only. With the cache of build/ser/study a rerun takes under a minute | none | `make ser` |
| Floating-point adaptive loop, tail leak offset -2, data-mode shifts FFE 9, gain 12, DFE 11, loss over the designed set, seed 1 | EDGE 0.14 dB (offsets -3 to -1: 0.05 to 0.14 dB), REACH 0.72 dB from a flat FFE and 0.20 dB from the designed set | none | `make ser-loop` |
| SNR at SER 1e-4 of the floating-point loop with echo and NEXT, cancellers trained against the reference, data-mode canceller shift 15, seed 1 | EDGE 22.34 dB, REACH 27.76 dB (0.69 and 1.79 dB over the loop without them) | none (not the target) | `make ser-loop` |
| Loss of the bit-exact EDGE hybrid, adapted again at every point with the reset steps (data-mode shifts FFE 9, gain 12, DFE 11) and tail leak (offset -2, enabled), seeds 1 to 3 | Not finished. The reference of the run reached 20.59, 20.53 and 20.50 dB, with 32 to 56 events at every bracketing point. Seed 1 had an SER of 2.33e-4 at 21.25 dB (79 events in 10^6 quartets) and 1.60e-4 at 21.50 dB (52 events in 10^6 quartets), so its loss is above 0.91 dB, and the run stopped before its next point. Seeds 2 and 3 had no qualified point | 1.0 dB | `make ser-fixed` |
| Loss of the bit-exact REACH hybrid, same settings | Not finished. The reference of the run reached 23.69, 23.89 and 23.82 dB, with 31 to 35 events at every bracketing point (up to 6.2 M quartets). Seed 1 reached 1e-4 at 25.44 dB, a loss of 1.75 dB, missed, between 1.35e-4 at 25.25 dB (32 events in 2.0 M quartets) and 9.07e-5 at 25.50 dB (36 events in 4.0 M quartets). Seeds 2 and 3 had no qualified point yet | 0.5 dB | `make ser-fixed` |
| Run time of `make ser-fixed` at commit `9cd7c99`, 2 workers on two cores shared with other builds (load average 15 to 26) | float references of both variants and three seeds in 24 min, one adaptation in 434 to 518 s, 10^6 quartets of the frozen path in 16 to 27 worker minutes. The six hybrid walks had not finished 2 h after the start, when the run was stopped | none | `make ser-fixed` |
| Master canceller floor in the echo phase, three-level training, zero target, reset schedule, mean of four pairs | -33.8 dB (EDGE 100 m) and -29.8 dB (REACH 150 m) below the far-end cursor, reached within 98 and 100 units of the start of the phase, 106 units at the slowest case (EDGE 160 m) | within the echo dwell | `make ser-floor` |
| Reference training from the chosen class at 16 arrival phases, floating-point loop, EDGE 100 m and REACH 150 m | no cursor collapse (0.985 to 1.003), gap to the structure's MMSE 0.19 to 2.11 dB (EDGE) and 0.29 to 1.70 dB (REACH). A reference one symbol off the class's cursor ends at a cursor of 0.40 to 0.98 and a residual of 0.28 to 1.4 symbol, which matches review row 29 | no collapse | `make ser-reference` |
| Canceller residual through an adapted FFE with a negative real part (EDGE class 7 half a symbol off) | runs away to -0.65 dB in the reference phase with the stage-0 restart, -24.9 dB with the canceller count of this release | none | `make ser-align` |
| SER at the worst arrival phase, floating-point loop, seed 1 | EDGE 1.1e-2 at 33.5 dB, REACH 7.1e-4 at 36.25 dB, both more than 12 dB from the reference; at the best phase 0.73 dB (EDGE) and 1.63 dB (REACH) | reported beside the targets | `make ser-phase` |
| Echo energy beyond the canceller span after the FFE, EDGE and REACH | 30.4 and 31.8 dB below the symbol power | none | `make ser-loop` |

### 5.4 Synthesis

The slack figures are after synthesis, before placement, so they carry no wire delay or clock tree and
time data pins only. The rows of commit `f58776b` time setup and hold at the slow (WC) and the fast (BC)
corner, and the targets stop on a violation. The earlier rows time setup at the slow corner only. The
table below lists them.

| Figure | Measured | Target | Make target or command |
|---|---|---|---|
| Whole EDGE block in one run, commit `f58776b` (phase-code hold of a core reset), setup and hold at both corners | met. Worst setup slack 4.81 ns at WC (estimator level to the sequencer's class search, 64 cells) and 5.65 ns at BC, worst hold slack 67.2 ps at WC and 30.8 ps at BC (reset synchronizer, stage to stage). 1,194,086 cells, 138,189 um2 and 58,469 flip-flops; canceller 852,692 cells, FFE with sum 153,537, preset ROM and load path 5,853. 2 h 17 min and 6.1 GB peak, started with the REACH run and beside a CI run | setup and hold slack positive at 8 ns, both corners | `make synth-block SYN_VARIANTS=edge` |
| Whole REACH block in one run, same commit and conditions | met. Worst setup slack 4.88 ns at WC (same path, 62 cells) and 5.65 ns at BC, worst hold slack 67.2 ps at WC and 30.8 ps at BC. 1,415,976 cells, 164,078 um2 and 70,911 flip-flops; canceller 1,015,209 cells, decoder 110,464, preset ROM and load path 7,572. 2 h 37 min and 7.2 GB peak. Per unit in `syn/README.rst` section 7 | setup and hold slack positive at 8 ns, both corners | `make synth-block SYN_VARIANTS=reach` |
| REACH at full size, unit by unit, RTL of commit `06048ee` (before this release's lanes and startup), worst setup slack and cells | every unit met, worst 3.09 ns (monitor, `run` to `link_fail`), canceller 4.42 ns (972,349 cells, 109,201 um2, 76 min, 5.6 GB peak), 1,300,815 cells and 150,066 um2 in 13 units | positive at 8 ns | `make synth` |
| EDGE at full size, unit by unit, same RTL, without the canceller | every unit met, worst 3.12 ns (monitor, `run` to `link_fail`), 273,071 cells and 33,813 um2 in 12 units; the EDGE canceller was not run | positive at 8 ns | `make synth` |
| EDGE tail DFE and FFE with sum on the lanes of this release (commit `b5fc1aa`) | 44,754 cells, 3.90 ns and 133,179 cells, 3.75 ns (32 % and 19 % more cells than at `06048ee`, guard bits and the length preset); no other unit was run on this RTL | positive at 8 ns | `make synth` |
| EDGE small units with registered outputs (commit `d769288`), worst setup slack and cells | every unit met: sequencer 2.35 ns (6,175 cells, `cfg` to the `run_next` look-ahead), adaptation engine 3.38 ns (748), monitor 3.88 ns (17,610), reference generator 5.17 ns (1,531), registers 3.52 ns (7,512), timing with phase 4.81 ns (2,607), deskew search 3.39 ns (28,651, unchanged); REACH and the other units not run | positive at 8 ns | `make synth` (its `run_synth.sh` step per unit, EDGE only) |
| Whole REACH block in one run, commit `31b5f09` (lanes with guard bits and the new startup, before the registered unit outputs and the later startup changes), every unit at full size, paths between units timed | every path met, worst 4.19 ns (`run` to an FFE coefficient), 1,249,269 cells, 143,859 um2 and 55,387 flip-flops; canceller 889,390 cells and 5.23 ns, FFE with sum 131,146 cells, decoder 109,849 cells; 1 h 58 min, 6.4 GB peak. Two earlier runs were stopped by the out-of-memory killer (7.2 and 7.4 GB resident) | positive at 8 ns | `make synth-block` |
| Whole EDGE block in one run, commit `31b5f09`, every unit at full size, paths between units timed | every path met, worst 4.32 ns (`run` to an FFE coefficient), 1,041,427 cells, 119,909 um2 and 45,231 flip-flops; canceller 739,258 cells; 1 h 22 min, 5.4 GB peak | positive at 8 ns | `make synth-block` |
| Whole REACH and EDGE blocks in one run each, commit `70b38dd` (registered unit outputs, data detector, trellis far-end rule, transmit-wait restart, schedule rule, new reset values) | every path met in both. REACH worst 4.92 ns (adaptation command to an FFE coefficient), 1,243,150 cells, 143,455 um2, 55,448 flip-flops, 1 h 20 min, 6.4 GB peak. EDGE worst 4.94 ns (`psel` to the sequencer's transmit-ready flip-flop), 1,045,295 cells, 120,226 um2, 45,292 flip-flops, 1 h 03 min, 5.4 GB peak. Both ran at the same time. Per unit in `syn/README.rst` section 7 | positive at 8 ns | `make synth-block` |
| Unit outputs of the top not driven by a flip-flop, both variants | 6 ports of 4 units, each listed with its reason in `rtl/lint/unit_outputs.txt`: the tail DFE feedback and 5 look-aheads, all kept by design (section 6) | none | `make elab` |

In the whole REACH block of commit `31b5f09`, which keeps the FIR and lanes of every canceller path
apart, one of the 1,536 canceller taps costs 579.0 cells (64.7 um2). The coefficient's flip-flops with
their write and readback logic and the tap's share of the symbol lines and sums take 151.2 cells
(19.7 um2), the select and adder tree share 287.6 cells (31.1 um2), and the lane, which no longer holds
a leak, 140.2 cells (13.9 um2). At commit `06048ee` the same tap cost 633 cells, of which the lane with
its leak took 185.3. `syn/README.rst` gives every unit's figures.

### 5.5 Layout

The layouts are of single units with the stock OpenROAD flow on ASAP7 at 8 ns, checked after routing
and OpenRCX extraction (`syn/README.rst` section 8, which lists every unit). The units over 40,000
cells at full size are laid out with fewer taps: the canceller with 9 echo and 3 x 2 NEXT taps per
pair, the FFE with 5 taps and the tail DFE with 8. The decoder is laid out at full size. The table
below lists the results.

| Figure | Measured | Target | Make target or command |
|---|---|---|---|
| Units laid out, commit `4550112` (the bit synchronizer on this release) | 19 layouts met every check: deskew search, tail DFE, monitor, registers and sequencer (both variants), front end, preset load and pair map (both variants), timing with phase output, reference generator, adaptation engine, reset synchronizer and bit synchronizer. No unrouted net and no router DRC violation in any. Worst setup slack 2.09 ns at WC (sequencer), worst hold slack 8.7 ps at WC (timing) and 21.8 ps at BC (monitor) | every net routed, no router DRC violation, setup and hold slack positive at WC and BC | `make pnr` (its `syn/run_pnr.sh` step per unit) |
| Units not laid out | canceller, FFE with sum and decoder (both variants): stopped by the out-of-memory killer in detailed routing beside other layouts (section 6) | as above | `make pnr` |
| Gate-level test | not run on a synthesized netlist. `make gate` passed on a netlist of Yosys cells made from the RTL, which is a development vehicle only. The whole-block synthesis that would give the netlist was stopped by the out-of-memory killer | the synthesized netlist passes one top-level test and leaves reset from X with every control output known | `make gate` |

## 6 Known Issues

Every item below is a known issue, a missed target or a feature not yet built. Work may land with them,
but a release needs none.

| Item | Reason |
|---|---|
| Link-up from enable | Missed (`test_link.py::test_link_up`, strict expected failures, measured on the merged design of this release). EDGE 100 m at +200 ppm: both ends reach the trellis phase at 279,694 and 279,802 clocks, far inside 2^21, with the map, polarities and skews found on every pair and a latency of 30 at both ends from the class origin, but most decoded quartets are wrong (master 76,271 and slave 87,922 of 100,000). At the end the slicer MSE of the pairs reads 734 to 2,791 (master) and 1,792 to 2,246 (slave) in 2^-14 symbol squared, far above what five-level data needs. At -200 ppm (`make link`) the same run links up at 279,695 clocks, and both ends retrain after 11,728 and 17,568 quartets with 5,006 and 6,758 errors. The master leaves its reference phase on the MSE threshold after about 1,000 clocks, still at the coarse stage-0 steps, and a 1 m run with a lower threshold decoded without error, so the coefficient noise of the early exit is one suspected cause; it was not confirmed at 100 m, where the slave never met a threshold of 160 in its reference phase. REACH 150 m (both offsets): the slave fails its timing phase (code 3) in every attempt, because its loop holds 27 to 58 steps from the lock entry's design phase (`make master-study`), and the master waits in its echo phase |
| Faults seen in the link runs | The canceller and entry-load mismatches found by the first replays of this design were faults of the model, which now follows the specification. The link testbench now takes the cursor from the class origin of the bin and checks the latency against its limit and equal at every link-up (30 at both ends of the EDGE runs above) |
| Linked corner cases | Every `make link` case that needs a link-up (1 m and 50 m on both variants, the other offsets, slave enabled first, phase-code wrap, latency at three link-ups, retrain of either end, master failure in the slave's echo and decision phases, the burst on a linked pair and on trellis enable, lasting disturbance, cable cut, 10^6 quartets at 1 m with the ADC clipping) stays an expected failure and was not rerun on this design. The cases with logical pair 0 on each physical pair, the timing pair included, and the REACH link at 160 m are built (`make link`, strict expected failures) and were not run |
| Startup defaults | The echo dwell of both ends (112 units) and the transmit wait (160 units) come from the master canceller floor (`make ser-floor`), and the reference timeout (224 units) covers the transmit wait. Presence (24), the other timeouts and the bin thresholds are first values. `SEQ_CFG.data_count` (16) was checked against the slave's decision phase of an earlier EDGE 100 m run, whose training signal reached at most 11 on all four pairs at once. The factor of 32 data windows per retrain window of the trellis rule was chosen so that the monitor's loss of signal comes first, not from a run. `TIMING_CFG.ki_acq` (3) and `gear_time` (32) were set by REACH link runs (section 6.11 of the specification). The reference threshold (655) lets the master leave its reference phase at stage-0 steps (see the link-up row) |
| Convergence from reset | `test_adapt_top.py::test_converge_from_reset` (`make regress`, expected failures), now held at the lock phase of the bin: EDGE 1 m master 9.8 to 11.6 dB above the floating-point MMSE (every decision matches the model), EDGE 50 m and 100 m master 16.1 to 17.3 and 20.9 to 21.1 dB, with the reference never locked, because the test's echo time of 32,768 clocks leaves the cancellers far from their floor. The slave cases and REACH were not run to the end on this design. Target within 3 dB |
| Canceller steps with the far end present | The master's cancellers train from the start of their echo phase until the far end is detected and are frozen until the reference phase, and the slave's train only from its echo phase, so they never train on wrong decisions. The echo and NEXT classes keep a dwell count of their own, restarted at the start of the slave's echo phase and never by a change of error mode, so the master keeps its finest training step into the reference phase and the slave's cancellers start at stage 0. The slave's timing loop coasts on its held frequency until the join (specification 12.1). No link run has shown the slave's echo phase with these rules at REACH |
| Preset decisions at the master's phase | Missed after two design attempts of the preset generator (`python3 dv/model/jj_preset_gen.py --report`, `test_preset_gen.py`, strict expected failures). With three-level training on every pair, a design that charges the first postcursor against the cursor, and the decision check in slicer mode at every arrival phase and every length that can select the bin (bin from the mean of four windows), the class that the search chooses makes 0.097 to 0.40 three-level errors at its worst point in every bin. The worst points lie at the ends of the 33 to 50 m over which a bin can be selected, where no frozen class of the bin decides well (the best class against the sent symbols makes 0.097 to 0.21 there), and at arrival phases where the search prefers a class with the cursor split over two samples. A search rule that rejects classes by their zero fraction was built aside and measured with the generator's check: it changed no worst figure in the eight bins measured, so it was not taken. The lock entry decides within the limit in bins 0 to 4 and misses in bins 5 to 7 of both variants. The reference lock and the deskew search tolerate about 5e-2 with independent errors (one attempt succeeds with 14 % probability at that rate and is repeated every 64 observations) |
| Slave decision phase | The step schedule restarted at stage 0 when the error mode changed from reference to decision, so in the EDGE 100 m run the slave's MSE rose from 0.03 to about 0.2 symbol squared within 3,000 clocks of entering its decision phase, and its phase code moved at 0.044 to 0.05 steps per clock instead of the 0.0256 of the offset. That move now keeps the dwell count (specification section 6.10). A traced run of the first 150,000 clocks of the same case (`run_link` of `test_link.py` with `max_clocks=150000` and `JJ_LINK_TRACE`) was replayed through the model, which matched the slave's trace in every clock. Over the 67,051 clocks of the slave's decision phase its phase code moved at 0.0254 to 0.0260 steps per clock in spans of 10,000 clocks, and its MSE windows read 0.0075 to 0.019 symbol squared after the first quarter of the phase. Only this case was run, and the exit of the decision phase on coded data has not been seen in a link run, because the master never leaves its timing phase. |
| Level limit on short cables | The estimator's level still saturates at 65535, which logical pairs 1 to 3 reach only when their line level is 223 - g or more (the mean at 1 m is 213). The master target of 16 puts the master at gain code 0 to 2 on every cable of the generator's table (`python3 dv/model/jj_preset_gen.py --agc`), so no specified length reaches the limit at the defaults, and the EDGE masters at 1, 10 and 25 m read bin 0. A code of 10 or more on a 1 m cable, from a raised master target or a gain override, brings the limit back and reads a short cable as a longer one, and because one window reads up to 4 codes above the mean (217 at 1 m in the EDGE runs), a code of 6 can already reach it. The range of the level was not widened. |
| Bin tolerance | The line level is now the mean of four estimator windows, which the generator reads -3 to +2 codes around its mean against -5 to +5 for one window. `test_bins_at_every_length` (`make link`) was rerun on this rule at REACH 160 m (both roles), EDGE 100 m (master) and EDGE 50 m (slave) only, and the figures of the other lengths in section 5.2 are those of the one-window rule. |
| Decoded data of the single-block 1 m links | The slave's frequency integrator no longer runs to its limit at 1 m (f within -8,536 to 7,368 after trellis enable, both variants). The master's error burst after trellis enable remains in the 1 m cases of `test_seq_top.py` (`make regress`, expected failures), whose echo dwell of 4 units leaves the cancellers unconverged. In experiments outside the suite an echo dwell of 40 units gave no wrong quartet on either EDGE end, and a lower reference threshold removed the last errors of the REACH master, whose reference phase otherwise ends at stage-0 steps |
| SER targets | Missed on REACH. In floating point, at the link phase with the lock entry, the designed hybrid loses 0.55 dB on EDGE (target 1.0 dB, met) and 0.65 dB on REACH (target 0.5 dB) over seeds 1 to 3. No row of the loss table within the required REACH structure reaches 0.5 dB on the mean of three seeds, the sent-symbol bound of any tail feed loses 0.52 dB or more, and a survivor-fed tail at lag 3 gains at most 0.02 dB over the slicer, so it was not built (section 10.9 of the specification). The bit-exact hybrid on adapted coefficients with the reset steps and the tail leak offset of -2 has no three-seed figure yet, because `make ser-fixed` had not finished. On seed 1 REACH loses 1.75 dB, missed, and seeds 2 and 3 are open. EDGE seed 1 still had 1.60e-4 at 21.50 dB, 0.91 dB above its reference, so its loss is above 0.91 dB, and the run was stopped before the point that decides the 1.0 dB target. Earlier runs with an offset of +1 under the previous unsigned leak rule lost 1.06 and 1.12 dB (EDGE) and 1.78 dB (REACH). A REACH point near the target needs 2 M quartets or more for 30 events, and the bit-exact path takes 16 to 27 worker minutes per 10^6 quartets on a shared machine. The adaptation starts from a flat FFE and does not load the length preset. |
| SER at the worst arrival phase | A pair that arrives near half a symbol from the pulse peak cannot be equalized by 16 taps with two precursors: at the worst arrival phase the structure's own MMSE is -16.9 dB at 30 dB SNR, and the floating-point loop reaches only 1.1e-2 (EDGE, 33.5 dB) and 7.1e-4 (REACH, 36.25 dB), more than 12 dB from the reference (`make ser-phase`, seed 1). The targets stay measured as the specification states, at the link phase |
| SER with echo and NEXT, bit-exact | Not measured. In the floating-point loop with the sum point before the FFE and the quantized canceller lanes, the canceller noise costs 0.06 dB (EDGE 100 m) and 0.14 dB (REACH 150 m) at the slicer in data mode (`make ser-canceller`, one seed, an MSE figure, not an SER point) |
| Guard bits in the link traces | Both ends of the back-to-back testbench now trace the held FFE, gain and DFE checksums, and `replay --link` compares them in every clock and refuses a trace without them. Only the first 80,000 clocks of the EDGE 100 m run at +200 ppm were replayed (`make link`, `test_link.py::test_held_values_in_link_traces`). Both ends matched the model in every clock, with the slave in its timing, align, reference and echo phases and the master in its timing phase from clock 68,619, and a copy of the slave's trace with the held FFE checksum raised by 1 in clock 20,637, where only guard bits had moved, failed on that clock alone. No REACH trace and no trellis phase were compared, and the case is outside CI. |
| Slave echo phase in test mode | The reference generator's flywheel acts in automatic mode only, so the slave convergence case trains its cancellers in zero mode while the far end pauses. |
| Unit outputs | 6 ports of 4 units are not flip-flops, all kept by design: the tail DFE feedback closes the decision feedback loop, the run and trellis look-aheads of the sequencer (`run_next`, `trellis_next`) and the register block (`auto_next`, `trellis_en_next`) let `run` and `rx_valid` leave flip-flops in the clock they change, and the decoder's `break_event_next` lets the monitor register its path-break event without a clock of delay. The deskew search's `done` and `done_valid` are flip-flops, decided in the last scan clock, and a stop or clear in the done clock reports them but applies no result (specification section 6.12). `make elab` fails on any other such output and on a listed one that has become a flip-flop |
| Synthesis | The whole EDGE and REACH blocks of commit `f58776b` meet setup and hold at 8 ns at both corners in one run each (section 5.4), before placement, with an ideal clock. The preset ROM is read through one packed column per tap, because read as one table the flow inferred memories of up to 32,768 bits and stopped on its 4,096-bit memory limit. `make synth` runs unit by unit, every instance of the top with its own run, and those runs time no path between two units. Of the units added to it in this release (preset load, reset synchronizer and bit synchronizer) every run met setup and hold at both corners; the other units were not run again, and the whole of `make synth` was not run on this release |
| Layout (`make pnr`) | Missed. `make pnr` fails, because the layouts of the canceller, the FFE with sum and the decoder of both variants did not finish. Each was stopped by the out-of-memory killer in the detailed router while other layouts ran beside it on the 24 GB machine, and none was rerun alone in the time available: the canceller (43,548 cells) twice at 8.7 GB in the first routing iteration, the FFE with sum (54,531) at 14.4 GB, the EDGE decoder (55,598) at 12.5 GB at 70 % of the first iteration, and the REACH decoder (112,753) as routing began. Every unit laid out to the end met every check (section 5.5). The layouts are unit by unit, so no path between units is timed after placement, and the smaller canceller, FFE and tail DFE have shorter adder trees and lighter broadcast nets than at full size. The REACH netlists of the deskew search, front end, timing, reference generator, FFE and synchronizers were not compared with EDGE in this release. `make pnr` now runs one layout at a time by default |
| Gate-level test (`make gate`) | Not run on a synthesized netlist, because the whole-block synthesis of this release was stopped by the out-of-memory killer beside the layouts. On a netlist of Yosys cells made from the RTL it passed for both variants (482 and 487 clocks), and it failed as it should when run with the wrong variant and with `irq` forced to X. A test of the whole block in Icarus is estimated at about 14 GB to compile from a 112,753-cell decoder netlist (1.37 GB), which needs a machine with nothing else running |
| Reset recovery, removal and clear arcs | Not timed by any target. Before placement the reset nets have no buffers, so `run_synth.sh` times data pins only. The layouts time recovery and removal, but inside a unit every reset is a port with a false path, so no such path is timed. A domain reset alone is asserted and released by flip-flops on `clk`, and the flip-flops of the other domains that capture its signals hold off from its warning clock until its release (specification sections 3.1 and 6.8), so a path through a clear pin ends in the domain being reset |
| CI run time | Missed. The 8-core run of this release (commit `36a4196`, clean clone, nothing else running) took 3,016 s, over the 30-minute aim. The mutant rows 7 and 40 with an equivalence proof took 1,803 and 1,595 s of it and the REACH link-up 1,484 s, far longer than in earlier runs (section 5.1), and the cause was not examined. The test pools now run with one BLAS thread per worker: with a thread per core in every worker, the preset table tests of the first run of this release took 600 to 730 s each on the loaded machine, and 85 s in all with one thread. The 2-core aim was missed at commit `31b5f09` (6,448 s), and this release was not run on 2 cores. The figures below are from the earlier runs. In the 2-core pool the Verilator builds of the clean clone add up to 4,293 s (link testbench 822 and 838 s, top-level testbench 615 and 491 s, register testbench 234 and 198 s, canceller unit 218 and 257 s), the two link-ups simulate for about 820 and 960 s after their builds, and the two `acs_bound` bounds proofs take 576 and 559 s. The link-ups run to the 2^21-clock limit because no link comes up. No watchdog on failed attempts was added, because the specification bounds an attempt from above only. After a failure a new attempt can still link up in time while more clocks are left than the hold-off (16 units) and the shortest master attempt (gain settle and echo dwell, 20 units), and the last master failures of the recorded runs came at 1,953,840 (EDGE) and 1,830,957 (REACH) clocks, so such a watchdog would have ended neither run early. The four `test_adapt_top.py` cases of 570 to 630 s in the 8-core log spent that time building the top-level testbench or waiting on its lock, not simulating (3,000 to 6,656 clocks), so their cycle counts were kept. No faster setting was found for the bounds proofs. On the shared cores yices and boolector gave no result within 12 minutes of wall time, `abc pdr` none within 7 minutes and bitwuzla at induction depth 2 none within 25 minutes, so the proofs keep bitwuzla at depth 3. In the 2-core mutant stage the two canceller rows with an equivalence proof (rows 7 and 40) took 1,166 and 706 s, and row 40 ran last on its own. With those rows started first, a replay of the measured row times gave 1,598 s for that stage. The mutant rows are now items of the test pool, so they fill the cores that the pool left idle while the two link-ups and the two `acs_bound` proofs ran alone, about the last 15 minutes of the 8-core pool. The 8-core CI with the mutant rows in the pool took 1,665 s (section 5.1). The 2-core CI was estimated from the stage times above at about 5,800 to 6,000 s (97 to 100 min) before the link testbench moved to -O1, because on 2 cores the pool had little idle time to fill. That estimate was not measured. On a clean clone a mutant row can also start before the test that fills the compiler cache with its unit, and then compiles that unit itself, which the estimates leave out. The C++ levels of the link testbench were measured on two cores with the compiler cache disabled (user and system CPU seconds, JJ_BUILD_JOBS=2), by a script whose build and run steps `make build-cost` now keeps (for example `make build-cost COST_ARGS="link edge --fast=-O2"`). At -O2 for the fast path the EDGE build took 754 CPU s (37 s to verilate, 717 s to compile), and at -O1 it took 304 s (44 s and 259 s), and 367 s in a repeat through `make build-cost`. Run back to back on the CI case to 300,000 master clocks, the -O2 binary simulated 3,855 clocks per CPU second and the -O1 binary 4,121. The whole EDGE CI case, run side by side on the two cores, ended at 2,097,150 master clocks after 813 CPU s at -O2 and 761 CPU s at -O1, with the same log. Build and run together fell from 1,567 to 1,065 CPU s, so the link testbench is now compiled at -O1. The REACH build was not measured, because the build lock was not free in time. Both builds were made while other jobs shared the two cores, and a repeated canceller build read 130 and 253 CPU s under different loads, so every figure here carries that spread. The generated link model holds one `jj_dsp` class (80.6 of its 86.4 MB of C++) that both ends share, so no code is duplicated. For the canceller unit (EDGE) -Os (the default) took 130 CPU s to build and 7.6 s to run, -O1 116 s and 9.6 s, -O0 63 s and 80 s, and -fno-inline 173 s and 16 s. For REACH -Os took 250 s and 36 s and -O1 223 s and 42 s. The gain of -O1 lies inside the spread, so the unit levels were kept. The top-level and register testbenches were not measured. In the equivalence proofs of rows 7 and 40, `equiv_simple -seq 2` takes 90 to 95 % of each induction step (70 to 170 s per harness), and the whole proof took 650 and 479 CPU s. Without `equiv_simple`, `equiv_induct` gave no result within 12 CPU minutes on one harness, `equiv_simple -short` none within 3.5 minutes, and `equiv_simple` at depth 1 (173 s) and an `opt -fast` pass before `equiv_make` (169 s) proved the harness but were not cheaper than the 139 s of the current setting. The bounded reset checks spend 16 of their 20 s in Yosys, not in the solver, so the proof settings were kept. |
| Burst clocks before the flag | The clocks of a burst before the flag rises (up to eight at the defaults and 0 dB) reach adaptation, the estimator and the timing loop. The tests bound their effect, but they are not held. |
| Mutant 33 | Waived, because it reads past the pair array, which has no defined value in simulation (`dv/mutants/waivers.csv`). |
| False lock of the reference generator | The verify rule (at most 4 mismatches in 64 observations) accepted a wrong sequence twice in the generator's unit testbench under heavy bursts of wrong decisions. The locked-state rule drops such a lock within one 256-observation window. |
| Largest step shift of the cancellers | Settled. The canceller lanes hold 9 guard bits with a regressor shift of 6, so every step shift from 0 to 15 is exact and unbiased, and the data-mode shift of 10 is 32 times finer than the earlier shift of 15 |
| Gain reference of the top-level testbench | It takes the impulse hold from the monitor instead of computing it, so in `test_top.py::test_gain_override_and_agc` only the model checks the hold itself. |
| Top-level checks of the canceller stage and the timing freeze | `test_adapt_top.py::test_canceller_stage_kept_into_reference` and `test_seq_top.py::test_slave_timing_freeze_until_the_join` (strict expected failures) replay every clock against the model, but their 1 m stimulus never leaves the timing phase, so the reference phase of the master and the echo phase of the slave are not reached. The rules are checked clock by clock in the adaptation and sequencer unit testbenches and by mutant rows 86 to 89 and 94 |
| Coverage target (`make coverage`) | Not built yet. |
| Full-width REACH decoder metric proof | Runs only with `JJ_FORMAL_LONG=1`. At induction depth 3 it had no result within 33 minutes, so CI proves it at reduced width and full width for EDGE only. |
| Expected failures and errors | The expected failures of the link-up, convergence, 1 m link and preset cases accept only an `AssertionError`, so a build error, a missing file, a time-out or any other exception fails CI. A simulation that ends on a signal or without its closing line (`TEST PASSED` or `TEST FAILED` of the link testbench, `TB RESULT` of the top-level testbench) fails as well, and so does an exception of the model replay in the 1 m link cases. Within a run that reports, each case still gathers every failed check into one assertion. A design assertion in an expected link-up failure (fewer than the 50 errors that stop the run) or a mismatch against the model in an expected convergence or 1 m link failure therefore still reads as the expected failure. The rule was checked in an earlier release with a missing file and with stand-in simulators that crash or report a miss. In this release the 58 preset checks, the two CI link-ups and the two top-level cases below fail as expected with an `AssertionError` in the CI run of section 5.1. The durations that `make ci` prints show whether the link-ups ran to their watchdog. |
| Coefficient tag check at the top level | A stale response cannot outlive the shortest legal reset pulse, so the tag comparison is exercised only by the register unit testbench. |
| Reset pulses shorter than three clocks | Outside the specification. Such a pulse can raise the warning without a reset and skip a release load. |
| Verible default format | It removes the column alignment of parameter lists, so those lists are not aligned. |
