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
- Startup sequencer with the phases gain, echo (master), timing, align, reference, decision and
  trellis, a timeout per phase, one attempt timer that is never restarted, failure codes with an
  interrupt, a hold-off, coefficient preset at every attempt, overload handled within the phase by a
  persistence rule, and retrain on the monitor's link-fail request or a register request. It drives the error
  modes, class enables, step schedule restarts, slicer levels, trellis enable and `loc_rcvr_ok`. In test
  mode (`CTRL.auto` = 0) the same controls come from registers.
- Monitor, armed in the trellis state, with the error and signal estimator (a programmable window per
  pair, for the sequencer's exits), an impulse detector whose hold freezes adaptation, DC restore, the
  timing loop's integrator, the estimator, overload windows and AGC steps for at most `imp_length` + 16
  clocks, a count of error-propagation runs against the delayed tentative decisions, the path-break
  count, loss of signal, a per-pair MSE alarm and the link-fail request on consecutive bad windows
  (high MSE or loss of signal) that retrains the link. Its counters saturate and clear with
  `COMMIT.clear`, and impulse, propagation and MSE alarm have interrupt bits of their own.
- APB4 register block with shadowed configuration, atomic commit, uncommitted-shadow hold, tagged
  coefficient access to every coefficient, interrupt status and mask, and the C header
  `include/jj_dsp_regs.h`.
- Adaptation engine for time-shared sign-error LMS on the one error point at the tail DFE slicer
  input, with an error age of 10 clocks. It has zero, reference and decision error modes, a class enable,
  freeze and leak shift for each filter class (FFE, slicer gain, echo, NEXT, tail DFE, DC restore), and a
  step schedule of three training stages and a data-mode step. Every coefficient is refreshed every 4
  periods in training and every 16 in data mode.
- Update lanes, one for every four coefficients, in the FFE, gain, echo, NEXT and tail DFE units. Their
  arithmetic saturates. An APB write to a coefficient wins over a lane update of the same coefficient in
  the same clock. The FFE cursor never adapts. Taps 0 and 1 of the timing pair can be held. The decoder
  postcursors adapt without leakage.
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
| `make elab-units` | Yosys keeps every unit of the top as one module and lists the unit outputs not driven by a flip-flop, both variants (outside CI) |
| `make ci`      | `lint`, `elab`, `test`, `formal` and `mutants` in turn                          |
| `make test`    | Unit testbenches, top-level tests against the bit-exact model, model tests, the two CI link-ups |
| `make link`    | The long back-to-back link runs (other offsets, 1 m and 50 m, phase wrap, latency at three link-ups, master retrain, overload at gain code 0, the monitor cases), outside CI |
| `make formal`  | SymbiYosys proofs only                                                        |
| `make mutants` | The mutant table (deliberate test bugs) against its catching tests           |
| `make ser`     | Floating-point SER study on the cable model (outside CI)                      |
| `make ser-fixed` | SER of the bit-exact hybrid on adapted coefficients (outside CI)            |
| `make ser-leak` | Tail leak study with a fast adaptive loop (outside CI)                        |
| `make synth`   | Synthesis and timing at full size, unit by unit, both variants, one run at a time with a memory cap (outside CI) |
| `make synth-block` | Synthesis and timing of the whole block in one run, both variants, one module per unit (outside CI) |
| `make synth-units` | Unit synthesis and timing at the slow corner with the OpenROAD flow (outside CI) |

## 5 Measured Results

The figures below were measured on this machine (8 cores, 24 GB) with the commands named in the last
column. The CI run time was measured with nothing else running, and the synthesis runs on a machine
shared with other builds.
Each run is described in full in the section of the specification or the test it names.

| Figure | Measured | Target | Make target or command |
|---|---|---|---|
| Lint, Verilator -Wall and slang, both variants | clean | clean | `make lint` |
| Yosys elaboration, latches, loops, multiple drivers, output ports not driven by a flip-flop | none | none | `make elab` |
| Unit outputs of the top not driven straight by a flip-flop, EDGE and REACH | 28 ports in 11 units at commit `06048ee` and 20 in 10 units at `b5fc1aa`, the same in both variants (see known issues), fails | none | `make elab-units` |
| Unit, model and top-level tests | 359 passed, 8 expected failures (the convergence and link-up cases, see known issues), 55 min with 5 jobs beside the proofs | all pass | `make test` |
| Sample-to-decision latency, EDGE and REACH | 30 and 38, equal at two starts | 32 and 40 | `make test` (`test_latency_two_starts`) |
| Bit-exact match of every decision, gain code and phase code | every traced clock matches | exact | `make test` (`test_top.py`) |
| Bit-exact match of every coefficient after every lane update (checksum of each class in every clock) | every traced clock matches | exact | `make test` (`test_adapt_top.py`) |
| Lane at its limit, freeze of each class, step schedule, APB write meeting a lane update, data-mode rate | pass, both variants | pass | `make test` (`test_adapt_top.py`) |
| Convergence from reset coefficients, 1, 50, 100 m (EDGE) and 150 m (REACH), slicer MSE within 3 dB of the floating-point MMSE design | missed in every case, expected failure (see known issues) | within 3 dB, within 2^21 periods | `make test` (`test_adapt_top.py::test_converge_from_reset`) |
| Link-up of a master and a slave back to back, EDGE 100 m at +200 ppm and REACH 150 m at -200 ppm, 6 symbols of skew, swapped and inverted pairs, 30 dB SNR | no link-up within 2^21 periods, expected failure (see known issues) | data within 2^21 periods | `make test` (`test_link.py::test_link_up`) |
| Impulse recovery, 64-symbol burst at 0 dB on every pair, from a loaded equalizer adapting in test mode, EDGE 100 m and REACH 150 m | error-free 1 and 12 symbols after the burst end, one impulse, no link-fail request, no gain step | within 512 symbols, no retrain | `make test` (`test_monitor_top.py::test_impulse_recovery`) |
| Impulse on trellis enable, EDGE 100 m | error-free 55 symbols after the burst end (see known issues) | within 512 symbols | `make test` (`test_monitor_top.py::test_impulse_on_trellis_enable`) |
| Clipping burst, lasting 0 dB disturbance, cable cut, 1 m saturation, MSE and timing held through a burst | pass (gain and `OVL_EVENTS` unchanged by the clipping burst, first flag 96 clocks, link fail requested within the bound, 1 m decoded without error) | pass | `make test` (`test_monitor_top.py`) |
| Impulse, trellis-entry burst, lasting disturbance, cable cut, 1 m saturation and slave retrain on a linked pair | not reached, each needs a link-up first | pass | `make link` |
| Link-up at 1 m and 50 m, the other offsets, phase-code wrap, latency at three link-ups, master retrain | not reached, each needs a link-up first | pass | `make link` |
| Bit-exact match in automatic mode (sequencer, timing loop, deskew search, estimator), single block, open cable, 1 m link attempts, overload persistence | every traced clock matches | exact | `make test` (`test_seq_top.py`) |
| Open cable from enable: failure code, interrupt, hold-off and restart, attempt limit | pass (EDGE master and slave, REACH slave), at least three failed attempts in 40 units per run, never a hang | pass | `make test` (`test_seq_top.py::test_open_cable`) |
| Overload at gain code 0 (1 m, 12 dB extra line gain) | failure code 8 with the interrupt after 15,370 clocks, within the attempt bound | failure reported within the bound | `make link` (`test_link.py::test_overload_at_minimum_gain`) |
| Timing loop, closed loop on a sampled pulse at +200 and -200 ppm, 20 steps off, with and without noise of 0.1 symbol, seed 1 | lock within 6,051 clocks, settled frequency within 0.12 % of the offset, 12 or 13 wraps of the code, one step per clock | lock, one step per clock | `make test` (`test_units.py::test_unit[timing_loop-Seed1]`) |
| Deskew search time, default window | 406 clocks from start to done | inside the link-up budget | `make test` (`test_units.py::test_unit[deskew-*]`) |
| Sequencer bound, link-up or failure within L x U clocks of an attempt start | proved (k-induction, depth 70, unit of 4 clocks, 4-bit fields) | proved | `make formal` (`test_formal.py`, task seq) |
| SNR at SER 1e-4, floating-point full trellis, EDGE 100 m | 20.62 dB | reference | `make ser` |
| SNR at SER 1e-4, floating-point full trellis, REACH 150 m | 23.73 dB | reference | `make ser` |
| SNR at SER 1e-4, floating-point full trellis, mean of three noise seeds, EDGE and REACH | 20.58 and 23.98 dB (spans 0.11 and 0.65 dB) | reference | `make ser-fixed` |
| Loss of the bit-exact EDGE hybrid, adapted coefficients, tail leak 1 | 1.48 dB (22.06 dB, span 0.10 dB over three seeds), missed | 1.0 dB | `make ser-fixed` |
| Loss of the bit-exact REACH hybrid, adapted coefficients, tail leak 1 | 2.10 dB (26.08 dB, span 0.31 dB over three seeds), missed | 0.5 dB | `make ser-fixed` |
| Run time of the SER runs above, EDGE and REACH, without the echo case | 642 and 1,140 s (3 workers, shared machine) | none | `make ser-fixed` |
| Loss of the floating-point hybrid, plain MMSE FFE, EDGE and REACH | 2.10 and 3.55 dB | none | `make ser` |
| Echo energy beyond the canceller span after the FFE, 100 m and 150 m | 28.9 and 29.8 dB below the far end | none | `python3 dv/model/jj_float.py echo-span` |
| Whole block at full size in one run, EDGE, one module per unit, before the timing loop, deskew search, sequencer and monitor: cells, area, worst setup slack at the slow corner after synthesis (data pins) | 924,993 cells, 106,010 um2, 5.42 ns | positive at 8 ns | `make synth-block` |
| Whole block at full size in one run, REACH | stopped by the out-of-memory killer at 7.4 GB (see known issues) | positive at 8 ns | `make synth-block` |
| REACH at full size, unit by unit, commit `06048ee`: worst setup slack at the slow corner after synthesis (data pins), cells | every unit met, worst 3.09 ns (monitor, `run` to `link_fail`), canceller 4.42 ns (972,349 cells, 109,201 um2), 1,300,815 cells and 150,066 um2 in 13 units | positive at 8 ns | `make synth` |
| EDGE at full size, unit by unit, commit `06048ee`, every unit but the canceller | every unit met, worst 3.12 ns (monitor, `run` to `link_fail`), 273,071 cells and 33,813 um2 in 12 units, canceller not run | positive at 8 ns | `make synth` |
| Tail DFE and FFE with sum, EDGE, merged lanes and sequencer, commit `b5fc1aa`, other units not run there | 44,754 and 133,179 cells, worst slack 3.90 and 3.75 ns | positive at 8 ns | `make synth` (`syn/run_synth.sh UNIT edge DIR synth`) |
| Worst setup slack at the slow corner after floorplan, decoder EDGE and REACH | 3.73 and 3.75 ns | positive at 8 ns | `syn/run_synth.sh decoder edge DIR` (and `reach`) |
| Worst setup slack after floorplan, tail DFE, FFE with sum, registers | 4.84, 4.06, 3.89 ns | positive at 8 ns | `syn/run_synth.sh UNIT edge DIR` (and `reach`) |
| Worst setup slack after synthesis, canceller EDGE | 5.43 ns (513,352 cells) | positive at 8 ns | `syn/run_synth.sh canceller edge DIR synth` |
| Worst setup slack after synthesis and after floorplan, timing loop, deskew search, sequencer, estimator | 3.77, 3.39, 3.20, 3.78 ns (2,325, 28,651, 2,473, 14,229 cells), equal for EDGE and REACH | positive at 8 ns | `syn/run_synth.sh UNIT edge DIR` (and `reach`) |
| Worst setup slack after synthesis and after floorplan, monitor EDGE and REACH | 3.13 and 3.15 ns (15,916 and 15,839 cells) | positive at 8 ns | `syn/run_synth.sh monitor edge DIR` (and `reach`) |
| Proofs (alignment FIFO, commit, decoder metrics, bounds, legal output, update lane at 4-bit width, sequencer bound, monitor flag and hold bounds, equivalence check control) | 30 passed, 1 skipped (full-width REACH metric proof, see known issues), 18 min with 3 jobs beside the tests | all pass | `make formal` |
| Mutants (deliberate test bugs) in `dv/mutants/mutants.csv`, rows from every unit | 27 killed, 2 proved equivalent, 1 waived (row 33), of 30 | at most 2 waived | `make mutants` |
| CI run time, `bash .ci/run` (lint, elab, test, formal, mutants), clean clone with an empty HOME | 4,194 s (about 70 min), passed, missed | 30 min | `bash .ci/run` |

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
| EDGE and REACH SER targets | Missed with adapted coefficients. The bit-exact hybrid loses 1.48 dB (EDGE, target 1.0 dB) and 2.10 dB (REACH, target 0.5 dB) to the floating-point full-trellis decoder, mean of three seeds (`make ser-fixed`). Coefficients designed from the known channel with a tail-weighted FFE reached 0.44 and 0.55 dB in the earlier study, so most of the loss comes from the adaptation. The tail leak study (`make ser-leak`) finds no leak that brings the adapted loop near the designed one. Near SER 1e-4 the errors come in bursts of 50 to 150 quartets, so a point of 10^6 quartets holds only about ten bursts. |
| SER with echo and NEXT | Not measured. After the line trains with the local transmitter silent, the cancellers train in zero mode with the far end as noise (`jj_ser_fixed.py`). The residual stays near 0.3 to 0.4 symbol RMS after 131,072 clocks, so the reference generator does not lock again. Reference mode itself cannot train them, because the uncancelled echo (about 2 symbols RMS at 100 m) breaks the lock within one 256-observation window. |
| Adaptation start on REACH | From the reset slicer gain (8192) the REACH cursor reaches the slicer at about 0.5 symbol, decision-directed acquisition settles on a wrong solution and the reference generator never locks. The SER runs preset the gain to 16384 for REACH. |
| Convergence from reset coefficients | Fails, reported as an expected failure (`test_adapt_top.py::test_converge_from_reset`, 1, 50 and 100 m EDGE, 150 m REACH, DUT as master, 30 dB SNR, MSE margin 3 dB over the floating-point MMSE design). With the preset equalizer the reference generator locks only at 1 m; a decision-directed phase with the gain held first lets it lock at 50 and 100 m. In the decision-directed data phase the slicer gain then collapses on some pairs (at 100 m two pairs reach gain 0, the other two end 5.8 and 8.6 dB above the MMSE figure), and at 1 m the lock is lost during reference-directed training. Holding the gain in the data phase as well was tried and was worse (22 to 29 dB above). No acquisition sequence that meets the target has been found. The DUT as slave is not covered. |
| Link-up from enable | Missed. No back-to-back case links up (`test_link.py`, `test_seq_top.py`, expected failures). Two attempts were made. With the first defaults the slave never left its gain phase at 100 m (one AGC step per 1,024-clock window from code 16 to 31 takes longer than the 16-unit timeout), and at 1 m the slave's timing phase failed because the slicer gain is held until the reference phase while the AGC sits at code 0. With the gain timeout raised to 32 units and the AGC target lowered to 72 (now the defaults), the slave at 100 m and +200 ppm passes gain, timing and align, but its reference phase ends with an MSE of 0.09 to 0.22 symbol squared against the threshold of 0.04, and the master's decision-directed acquisition (gain set on its own echo, slicer gain held) does not converge before the slave's attempt ends. Reference-directed convergence is the same limit as the convergence known issue below. |
| Master gain and far-end level | The master sets its gain on its own echo, before the slave transmits. At 1 m the far end then overloads it, and the four gain-down steps of 0.25 dB cannot absorb it (failure code 9 in `test_seq_top.py::test_master_link_1m`). |
| Echo exit with an open cable | The master's own uncancelled echo can pass the far-end energy check of the echo phase when the cable is open. The attempt then fails later in the timing phase, so it is reported, but the echo exit does not tell echo from far end. |
| Impulse detector at trellis entry | The burst count S sums the eight clocks before, also clocks in which the monitor was not yet armed, so errors of the decision phase can raise the flag in the first trellis clocks and spend it. In `test_monitor_top.py::test_impulse_on_trellis_enable` the flag ended as the burst reached the slicer, only 17 of its 64 clocks were held, and the recovery took 55 symbols (inside the 512-symbol bound). Counting only armed clocks is the proposed fix, not made. |
| Burst clocks before the flag | The clocks of a burst before the flag rises (up to eight at the defaults and 0 dB) reach adaptation, the estimator and the timing loop. The tests bound their effect, but they are not held. |
| Monitor link cases | The impulse burst (EDGE 100 m, REACH 150 m), the burst at trellis entry, the lasting disturbance, the cable cut and the slave retrain (`test_link.py`, `make link`) are expected failures, because each needs a link-up first. |
| Mutant 33 | Waived, because it reads past the pair array, which has no defined value in simulation (`dv/mutants/waivers.csv`). |
| False lock of the reference generator | The verify rule (at most 4 mismatches in 64 observations) accepted a wrong sequence twice in the generator's unit testbench under heavy bursts of wrong decisions. The locked-state rule drops such a lock within one 256-observation window. |
| Leak rounding | `lk(c) = floor(c / 2^Lk)` drains a small negative coefficient to 0 by one LSB per update but leaves a positive one below 2^Lk untouched. |
| Largest step shift on symbol regressors | At a shift of 15 the rounded canceller and DFE steps are biased (rnd half up of -0.5 is 0). The default tables do not use it. |
| Data-mode rate check | The top-level rate test accepts a missed update while the coefficient sits at its limit without checking the update's direction. |
| ADC saturation on a 1 m cable | From a loaded equalizer in test mode, 1 m at gain code 0 with the ADC clipping now and then decodes without error (`test_monitor_top.py::test_saturation_short_cable`). On a linked pair (`test_link.py::test_saturation_1m`, `make link`) it is an expected failure, because the link does not come up at 1 m, and in the last run the ADC did not clip at the default line gain, so the case also needs more line gain. Overload at gain code 0 is reported with failure code 8 (`make link`). |
| Coverage target (`make coverage`) | Not built yet. |
| Full-width REACH decoder metric proof | Runs only with `JJ_FORMAL_LONG=1`. At induction depth 3 it had no result within 33 minutes, so CI proves it at reduced width and full width for EDGE only. |
| Coefficient tag check at the top level | A stale response cannot outlive the shortest legal reset pulse, so the tag comparison is exercised only by the register unit testbench. |
| Reset pulses shorter than three clocks | Outside the specification. Such a pulse can raise the warning without a reset and skip a release load. |
| Whole-block synthesis of REACH, and layout (`make synth-block`, `make pnr`) | The whole REACH block in one run was stopped twice by the kernel's out-of-memory killer on the shared 24 GB machine (7.2 and 7.4 GB), the second time while running alone with other jobs holding 8 to 11 GB. `make synth` therefore runs unit by unit, which times no path between two units. The EDGE canceller was not run at this commit for lack of time (about 75 minutes a run). Layout (`make pnr`) is not built. |
| CI run time | The 30-minute aim is missed (about 70 min). The proofs run beside the tests (18 min), but the test stage takes 55 min: two back-to-back link-ups run to their limit because the link does not come up, and each testbench build takes several minutes. The mutant stage takes about 15 min. |
| Synthesis wrappers | The wrappers in `syn/wrappers/` are elaborated by no CI target, so a port added to a unit leaves its wrapper stale until a synthesis run fails (the register wrapper lacked `count_clear` until the runs of commit `06048ee`). The deskew search holds 3,520 flip-flops. |
| Unit outputs without a register | `make elab-units` fails on 28 unit outputs that leave their unit from logic: `u_reset_sync` (`core_rst_warn`, `apb_rst_warn`), `u_regs` (`retrain_req`, `count_clear`, `trellis_en_next`, `auto_next`, the `coef_req` valid bit), `u_seq` (`run_next`, `trellis_next`, `phase`, `seq_pulse`, `seq_ctrl`, whose `master_target` is the `master` input passed through), `u_tail_dfe` (`feedback`), `u_ref_gen` (`locked`, `ref_symbol`), `u_adapt` (`adapt_cmd`, `dc_cmd`, `stage`), `u_deskew` (`done`, `done_valid`), `u_monitor` (`mse`, `sig`, `est_done`, `hold`, `link_fail`, `status`) and `u_timing` (`freq`, `active`). Most are a register gated by `run`. These are the ports of commit `06048ee`. At commit `b5fc1aa`, with the new lanes and sequencer, 20 remain, because the monitor's five ports and the sequencer's `phase`, `seq_pulse` and `seq_ctrl` are registered there. The target stays out of `make elab` and CI until they are registered or given a reason. |
| Cross-unit chain of link fail | The monitor's link-fail request and the sequencer's one-clock requests leave their units without a register, so the chain from the estimator through the sequencer to the units that take the requests is timed only in a whole-block run, which has not been made since. |
| `COMMIT.clear` while the APB reset is due | The clear is blocked, as a retrain is, but the specification does not give the response of such a transfer, and no test covers it. |
| AGC test with the detector off | `test_top.py::test_gain_override_and_agc` runs with `MON_CFG.imp_en` = 0, because the testbench's own gain reference does not model the impulse hold. The hold's effect on the AGC is checked by `test_monitor_top.py` and the front-end unit testbench. |
| Verible default format | It removes the column alignment of parameter lists, so those lists are not aligned. |
