==========================
Jiujiang-DSP Design Review
==========================

1 Findings on the Plan
======================

The architecture plan was reviewed before design work by reviewers who had only the requirements and the
plan. Each finding below was shown with a failing case, and the plan was fixed before the RTL was
written. The last column names the test or run that covers the finding, or states that the part it
concerns is not built yet. Test names are pytest node names under ``dv/``.

.. list-table:: Findings on the architecture plan
   :header-rows: 1
   :widths: 4 40 8 30 30

   * - No.
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 1
     - With pairs swapped, the decoder combines y of one physical pair with the first postcursor of
       another, leaving a residual term in every branch metric.
     - Serious
     - The pair map moves the decoder postcursors with y, permuted but not negated.
     - ``tests/test_top.py::test_crossover_skew_inversion`` (pairs swapped, two inverted, skew up to 6, a
       different f1 per pair), both variants.
   * - 2
     - The master trains its cancellers against the preset FFE, then only the FFE and DFE adapt, so
       residual echo grows with any FFE scale change and timing never acquires.
     - Serious
     - Positive slicer gain after the sum, FFE cursor held, cancellers adapt from their start in every
       phase, reference symbols in the reference phase.
     - ``tests/test_link.py::test_link_up`` (EDGE 100 m, REACH 150 m, master and slave back to back)
       and ``tests/test_seq_top.py`` (single block at 1 m as master and as slave, every clock against
       the bit-exact model), with ``tests/test_adapt_top.py::test_converge_from_reset``. No case links
       up yet: the slave passes gain, timing and align at 100 m but its reference phase ends above the
       MSE threshold, and the master's decision-directed acquisition does not converge. Listed as a
       known issue.
   * - 3
     - The slave sets its gain with its transmitter silent, so its own echo clips the ADC when it starts
       to transmit, and five-level data overloads both ends.
     - Serious
     - Gain targets with headroom for the local echo and five-level data, gain held after the gain
       phase, defined overload response.
     - ``tests/test_link.py::test_link_up[reach-150m-minus200ppm]`` checks that neither end counts an
       overload, but it cannot reach data start because the link does not come up (known issue).
       An overload at gain code 0 now raises an event and keeps the link (finding 21 below,
       ``tests/test_seq_top.py::test_overload_at_minimum_gain``). ADC saturation on a 1 m cable with
       link-up waits for the link.
   * - 4
     - A master retraining alone exits the echo phase at once on far-end energy with zero cancellers
       and repeats forever.
     - Serious
     - PHY control silences the transmitter on loss of loc_rcvr_ok, and the echo phase always dwells.
     - ``tests/test_link.py::test_master_retrain_alone`` (make link) retrains the master with the slave
       in data mode. It needs a first link-up and does not pass yet (known issue). The echo phase dwell
       and the PHY control rule are in the Interface Specification, sections 11 and 12.
   * - 5
     - Overload at the minimum gain code sends the master back to the echo phase forever, and each
       phase entry restarts its timeout, so the sequencer bound is false.
     - Serious
     - Overload handled within the phase, one attempt timer, overload at the minimum code is an
       event with no failure (Interface Specification, sections 12.2 and 12.6).
     - ``formal/test_formal.py`` (sequencer bound, k-induction at a unit of 4 clocks and 4-bit fields),
       the ``attempt_within_limit`` assertion in every simulation,
       ``units/test_units.py::test_unit[seq-UnitLog22]`` (overload at code 0 raises the event and keeps
       the link, step limit fails with code 9) and
       ``tests/test_seq_top.py::test_overload_at_minimum_gain`` (EDGE, ``make link``, outside CI).
   * - 6
     - A core reset while a coefficient read waits leaves PREADY low forever, and an APB reset lets a
       stale response land in the next transfer.
     - Serious
     - A waiting transfer completes with PSLVERR when the core reset asserts, and requests carry tags.
     - ``tests/test_regs_top.py::test_regs_top[reset_read]`` and the register unit testbench
       (``units/test_units.py::test_unit[regs-*]``).
   * - 7
     - A core reset returns phase_code from 64 to 0 in one clock, a 4 ns jump of the shared clock.
     - Serious
     - Phase-code output stage moves at most one step per clock and is reset only at power-on.
     - ``tests/test_regs_top.py::test_regs_top[phase]`` and
       ``tests/test_top.py::test_phase_override_walk``, with the one-step check on every clock.
   * - 8
     - Path metrics sized for the survivor spread let a candidate wrap, so the worse path wins.
     - Serious
     - Metric width set so that (connectivity depth + 1) times the largest branch metric stays below
       half the range, with candidate differences checked against an unbounded reference.
     - SymbiYosys candidate-bound proof in ``formal/decoder`` and
       ``units/decoder/test_decoder_unit.py::test_saturated_inputs``.
   * - 9
     - The planned test list needs far more than ten minutes of CI.
     - Serious
     - Cycle budget per test, converged starts loaded through APB, batched model, cached curves.
     - CI run time recorded in the README at each landing.
   * - 10
     - The r = 1 hybrid of "Design and FPGA Implementation of Decision Feedback Equalizer of Hybrid
       Architecture" (section 2.1) loses about 1.3 dB to the full-trellis decoder, above the 1.0 dB EDGE
       limit.
     - Serious
     - Floating-point study of the exact hybrid on the specified channels first, tail-tap leakage in
       the step schedule.
     - ``make ser`` and ``make ser-loop`` (floating point) and ``make ser-fixed`` (bit-exact). At the
       link phase with the lock entry the designed tail-weighted hybrid loses 0.55 dB (EDGE) and
       0.65 dB (REACH) over seeds 1 to 3 (specification, section 10.9). The bit-exact hybrid on adapted
       coefficients with the tail leak offset of -2 loses 1.75 dB (REACH, seed 1) at the earlier
       zero-hold link phase, and the other seeds had not finished (README, section 5.3). All are listed
       as known issues. The tail leak is tied to the step with the offset that the floating-point loop
       chose (finding 22). The held values with their guard bits are traced and compared with the model
       in every clock (``tests/test_adapt_top.py``, mutant row 47).
   * - 11
     - Thirty mutants that each rebuild the whole top level add hours of CPU time.
     - Serious
     - Short catching tests on unit testbenches, compiler cache.
     - ``make mutants`` on the unit testbenches with a compiler cache, run time in the README.
   * - 12
     - An APB reset alone drops the shadows to defaults, and the next commit loads them into the
       running link.
     - Minor
     - Shadows loaded from the active set when the APB reset ends.
     - ``tests/test_regs_top.py::test_regs_top[apb_reset]`` and the register unit testbench.
   * - 13
     - The kept state of the output stage starts at 0, so the first outputs are path breaks in seven
       cases of eight.
     - Minor
     - Kept state loaded from the best survivor at the first emission.
     - ``units/decoder/test_decoder_unit.py::test_clean_channel`` (no path break through trellis
       enable) and ``test_trellis_enable_toggles``.
   * - 14
     - A five-level slicer on the three-level training signal decides +1 plus ISI as +2, and a DC
       restore driven by that error wanders.
     - Minor
     - Three-level slicer until the trellis phase, DC restore driven by the per-pair error.
     - Both slicer modes in the tail DFE unit testbench, and
       ``tests/test_top.py::test_dc_restore_enabled``. Slave timing acquisition is not built yet.
   * - 15
     - Summing after the FFE spreads the echo past the last canceller tap.
     - Minor
     - None to the structure. The uncovered echo energy is reported from the cable model.
     - ``python3 dv/model/jj_float.py echo-span``: the echo beyond the span is 28.9 dB (100 m)
       and 29.8 dB (150 m) below the far-end signal after the FFE.
   * - 16
     - A 0 dB burst leaves energy in the averaged MSE after the flag drops and kicks the timing
       integrator.
     - Minor
     - Freezes for the flagged interval plus a 16-clock tail, the estimator window restarted in every
       held clock and no new flag until a full window has been measured (Interface Specification,
       section 13.2).
     - ``tests/test_monitor_top.py::test_burst_holds_mse_and_timing`` (MSE results equal to the last
       clean window, ``TIMING_STATUS`` unchanged through the hold), ``test_impulse_recovery`` (EDGE
       100 m and REACH 150 m) and ``test_impulse_on_trellis_enable``. The hold bounds are proved
       (``formal/test_formal.py``, task monitor). The same cases on a linked pair
       (``tests/test_link.py``) are expected failures until the link comes up.
   * - 17
     - The REACH decoder alone exceeds the 40,000-cell layout limit.
     - Minor
     - EDGE block at reduced size and the REACH decoder as two units in layout.
     - Not run yet (make pnr is not built).

2 Second Review of the Plan
===========================

A second reading of the plan and the requirements raised the cases below. Each was checked against the
design as it stands.

.. list-table:: Cases from the second review
   :header-rows: 1
   :widths: 4 40 8 30 30

   * - No.
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 1
     - The adaptive FFE and DFE cancel both terms of the Mueller-Muller timing function, so a slave's
       phase has no restoring force and wanders.
     - Serious
     - FFE taps 0 and 1 held on the slave's timing pair while the loop runs (Interface Specification,
       section 12).
     - Not built yet (timing loop). A long slave run with a phase offset is planned (Test Plan, section 3).
   * - 2
     - An APB reset alone moves the phase code from 64 to 0 because the output stage was in the APB
       reset domain.
     - Serious
     - The output stage is reset only at power-on (both resets low).
     - ``tests/test_regs_top.py::test_regs_top[phase]`` (code held at 64 through each reset
       alone) and the phase-stage unit testbench.
   * - 3
     - An impulse burst that clips the ADC lowers the gain by one code, which the cancellers cannot
       follow within 512 symbols, and later bursts exhaust the gain steps.
     - Serious
     - Overload ignored while an impulse is flagged, persistence over several windows after the gain
       phase (Interface Specification, section 12). An overload or AGC window that saw a held clock
       ends without a flag, event or gain step (section 6.1).
     - ``tests/test_monitor_top.py::test_clipping_burst``: a burst eight times the 0 dB level clips
       the ADC, and neither the gain code nor ``OVL_EVENTS`` changes. The held windows are also
       checked in the front-end unit testbench.
   * - 4
     - A reset of one domain asserting asynchronously corrupts flip-flops of the other domain that are
       capturing signals from it, which simulation and default timing do not show.
     - Serious
     - A lone reset asserts through a clocked path one clock after a warning that blocks crossings.
       Power-on keeps asynchronous assertion.
     - Reset synchronizer unit testbench (lone resets assert at the third edge after a warning
       clock), ``tests/test_regs_top.py::test_regs_top[core_reset]`` and ``[apb_reset]``.
   * - 5
     - A lasting disturbance keeps the impulse flag set, freezes the MSE and blocks retraining forever.
     - Serious
     - The flagged interval is limited, then every freeze is released and no flag is raised until a
       full MSE window (Interface Specification, section 13.2).
     - ``tests/test_monitor_top.py::test_lasting_disturbance`` (the flag ends at 96 clocks, the MSE of
       every pair rises above the retrain threshold and link fail is requested within the bound) and
       the monitor proof (flag and hold lengths). The retrain that follows on a linked pair
       (``tests/test_link.py``) is an expected failure until the link comes up.
   * - 6
     - A core reset between two related shadow writes starts the link on a mixture that was never
       committed.
     - Serious
     - An uncommitted flag skips the load at core reset release and sets cfg_hold until a commit.
     - ``tests/test_regs_top.py::test_regs_top[cfg_hold]`` and the register unit testbench.

3 Review of the Startup and Adaptation Redesign
===============================================

The first startup design did not link, and adapted coefficients lost 1.48 dB (EDGE) and 2.10 dB (REACH)
of SER. The startup and adaptation sections of the architecture plan were redesigned (guard bits, a
slicer gain rule on the sign of the target, a tail leak tied to the step, cable-length presets after the
sum point, and a slave echo phase after its reference phase) and reviewed once more against the
requirements, the plan and this specification. The plan was fixed for every case below before the RTL
was written. The last column states what each named run showed at the time of writing.

.. list-table:: Findings on the redesign
   :header-rows: 1
   :widths: 4 40 8 30 30

   * - No.
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 18
     - Both ends are enabled in the same clock at a mid length. The slave settles its gain fast and
       starts to transmit during the master's gain phase or echo dwell, so the master's cancellers train
       in zero mode against a full far end. A master that fails while the slave is past its reference
       phase leaves the slave transmitting into the master's new echo phase.
     - Serious
     - The slave leaves its reference phase no earlier than ``SEQ_FAREND.tx_wait`` units after the
       first far-end energy of its attempt (default 64, above the master's gain timeout plus echo dwell
       of 48). Loss of the far end fails the attempt in every phase in which it must be sending (code
       10), and in reference mode presence is the correlation of the slicer input with the reference
       (Interface Specification, sections 11 and 12.4).
     - Sequencer unit testbench (transmit wait, its restart at a new onset of far-end energy after a
       silent window, far-end loss by level and by correlation, both roles), mutant rows 42 and 44,
       ``tests/test_model_seq.py`` and ``tests/test_link.py::test_open_cable`` (the slave fails with
       code 10). The restart was added after a REACH link run in which a slave whose attempt started
       early transmitted into the echo dwell of a restarted master.
       ``tests/test_link.py::test_link_up`` (both ends enabled in the same clock),
       ``::test_slave_enabled_first`` and ``::test_master_failure_during_slave_startup`` (``make
       link``) do not link yet and are listed as known issues.
   * - 19
     - The master reads its length bin from the estimator window in which the far end first appears,
       partly filled, so about half of all link-ups read the level 3 dB or more low.
     - Serious
     - The estimator restarts on the first window with far-end energy, and the exit and the bin come
       from the next full window with the echo-only level stored at dwell end subtracted (section
       12.3).
     - ``tests/test_seq_top.py::test_bins_at_every_length`` (``make link``, master and slave at every
       specified length of each variant, far end starting at a random clock of a window) and the
       sequencer unit testbench. The design and the model agree on every line level in the 26 cases
       run, and the bin lies inside the accepted bins of the generator, which allow one estimator
       window of spread (known issue "Bin tolerance"). REACH 75 and 100 m were not run.
   * - 20
     - The slave's echo phase with FFE, gain and DFE frozen and the timing loop coasting never meets
       the reference threshold again, because the equalizer froze just under it and the integrator
       error drifts the phase.
     - Serious
     - The cancellers train alone until the MSE is under the timing threshold and then FFE, gain and
       DFE join, the reference generator flywheels, and the exit is on the reference threshold (section
       12.1). The timing loop tracks on reference symbols from the join on. Until the join it holds its
       frequency and coasts, because in a REACH 150 m run the uncancelled local echo raised the
       detector noise about twentyfold and ran the frequency integrator away within 12,000 clocks.
     - Sequencer unit testbench (join), reference generator unit testbench (flywheel) and the
       sequencer bound proof, which covers the slave's echo phase. The slave's echo phase at 100 m
       and 150 m is reached only by a link-up, which does not come up yet (known issue).
   * - 21
     - A 1 m cable with both ends at gain code 0 clips the ADC now and then in five-level data, three
       overload windows in a row fail the attempt with code 8, and every retrain ends the same way.
     - Serious
     - An overload at the minimum code raises an event, the interrupt bit ``ovl_min`` and the counter
       ``OVL_MIN``, and the link stays up. The gain-step limit still fails the attempt (section 12.6).
     - ``tests/test_seq_top.py::test_overload_at_minimum_gain`` (events counted, no failure, every
       clock against the model) and the sequencer bound proof, rerun on the new design.
       ``tests/test_link.py::test_saturation_1m`` (``make link``, 10^6 quartets with the ADC clipping)
       needs a link-up and is listed as a known issue.
   * - 22
     - The tail-weighted design that adaptation should reach measured 0.55 dB against the 0.5 dB REACH
       target, so guard bits and a tuned leak reach at best a miss, and a point of 10^6 quartets near
       1e-4 holds only about ten error bursts.
     - Serious
     - A floating-point study of the exact hybrid finds a tail weighting per variant, checks the
       fixed-point widths and sets the tail leak offset. SER points run until 30 independent error
       events. If no slicer-fed tail reaches the REACH target, the tail is fed from the best survivor.
     - ``make ser`` and ``make ser-loop`` (section 10.9): at the link phase with the lock entry, EDGE
       0.55 dB and REACH 0.65 dB with a slicer-fed tail over three seeds, and no tail weight, tail feed
       or lock-entry phase within the required structure reaches the REACH target on the mean of three
       seeds, not even the sent-symbol bound. A survivor-fed tail at lag 3 gains nothing over the
       slicer, so it was not built. The fixed-point widths hold. ``make ser-fixed`` measures the
       adapted hybrid and uses a point only with 30 events and 10^6 quartets (README, section 5.3).

4 Review of the Sum Point and Phase-Class Presets
=================================================

The second startup design did not link either. The master, which cannot move its sampling phase, failed
its timing phase at 100 m: from a flat FFE and one preset per bin, decision-directed acquisition failed
at about half of the arrival phases, and with the cancellers after the FFE every FFE change made them
retrain on wrong decisions. The plan was changed (echo and NEXT subtracted before the FFE, master
cancellers frozen until the reference locks, eight phase classes per bin with a search per pair, a lock
entry per bin, a tracking bias of the timing detector, a five-level slicer from the decision phase) and
reviewed once against the requirements, the plan, this specification and the measured results. The plan
was fixed for every case below. The move of the sum point also settles finding 15 and replaces the fix of
finding 2. The last column states what each named run showed at the time of writing, and row 29 is a
fault that the runs of the new design found in it.

.. list-table:: Findings on the sum point and phase-class presets
   :header-rows: 1
   :widths: 4 40 8 30 30

   * - No.
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 23
     - EDGE 100 m, master timing phase: decision-directed acquisition from a searched entry passed at 7
       to 13 of 16 arrival phases and ended with pairs under the MSE exit at 26 to 39 % wrong decisions.
       The arrival phase is fixed by the cable, so every attempt repeats the failure.
     - Serious
     - Nothing adapts on decisions before the reference locks. The chosen entries stay frozen through
       the timing and align phases, the timing exit reads the search's own windows, the reference and
       the deskew search lock on the frozen decisions, and every class trains against the reference
       from the reference phase on.
     - Built (specification 12.1 to 12.5). ``units/test_units.py::test_unit[seq-*]`` checks the phase
       table and the search clock by clock, and ``tests/test_model_seq.py`` checks the model against a
       second implementation. ``make master-study`` (first table, on the first preset package): EDGE
       left align with the map found at 36 of 48 arrival phases and lengths, REACH 150 m at none. The
       generator's decision check (``tests/test_preset_gen.py``, strict expected failures) misses 1e-2
       at every bin. The two CI link-ups (``tests/test_link.py::test_link_up``) stay expected
       failures, see row 29.
   * - 24
     - Per-pair bins: the pair carrying logical pair 0 sends only +1 and -1 in training, reads about
       3 dB high and takes a bin two or three short at 100 m, which also moves the lock point of the
       whole link when it is the slave's timing pair.
     - Serious
     - One bin for all four pairs from the second-lowest line level. Only the phase class is chosen
       per pair.
     - The bin rule is unchanged from the previous design and ``tests/test_seq_top.py::
       test_bins_at_every_length`` (``make link``) covers it. The case with logical pair 0 on each
       physical pair, the timing pair included, was not built in this round.
   * - 25
     - Echo and NEXT in data mode, worst at REACH 150 m: the coefficient noise of 1,280 or 1,536
       canceller taps enters before the FFE and gains its white-noise gain. The loop lost 0.69 and
       1.79 dB at a rounded, biased step shift of 15.
     - Serious
     - Guard bits in the canceller lanes (G = 9) with a regressor shift of 6, so every step shift is
       exact and unbiased, and data-mode shifts of 10, sized with the floating-point loop with the
       residual scored at the slicer.
     - ``make ser-canceller`` (specification 10.9): 0.06 dB (EDGE 100 m) and 0.14 dB (REACH 150 m)
       at the slicer in data mode. With the FFE at its converged value the cancellers converge to the
       stationary point of a flat FFE. ``units/test_units.py::test_unit[canceller-*]`` checks the
       lanes with guard bits. The bit-exact SER with echo and NEXT was not run.
   * - 26
     - Every slave lock: the loop settles where the detector output equals its bias, so the timing pair
       keeps an eighth of a symbol of precursor that its held taps cannot remove.
     - Serious
     - A tracking value of the bias (``TIMING_CFG1.rho_trk``, 0 at reset) takes over with the tracking
       gear. The slave's search starts after the loop has settled on it.
     - ``units/test_units.py::test_unit[timing_loop-*]``: the tracking bias of 0 moves the lock point by
       15.4 steps and the loop relocks within about 700 clocks. ``make master-study`` (first table): the
       EDGE 100 m slave holds at -86.6 steps past the pulse peak against a design phase of -74 of the
       first package, REACH 150 m did not settle. The second package moves the frozen lock point to
       within 2 steps of its design in bins 0 to 5 (``python3 dv/model/jj_preset_gen.py --report``).
   * - 27
     - REACH 150 m SER: no branch measured so far meets 0.5 dB, and the reference decoder's survivor
       depth and phase were not stated.
     - Serious
     - The reference decoder is defined and the loss is decomposed in every combination of tail
       weighting and tail feed at the best phase.
     - ``make ser`` (specification 10.9): the reference decoder is per-survivor processing on the code
       trellis with all 16 postcursors, its own best phase and FFE, and a survivor depth of 32 (16 to 64
       give the same SNR at 1e-4). At the link phase with the lock entry, seeds 1 to 3, the designed
       hybrid loses 0.55 dB (EDGE, target 1.0 dB) and 0.65 dB (REACH, target 0.5 dB), and the
       sent-symbol bound on REACH still loses 0.52 to 0.73 dB, so the REACH target is missed within the
       required structure. The sampling phase is the largest part (5 to 6 dB at the raw-precursor
       point), and the lock entry removes it. The bit-exact SER on adapted coefficients
       (``make ser-fixed``) was not rerun on this design.
   * - 29
     - EDGE 100 m back to back: both ends reach the trellis phase at about 105,700 clocks, but a pair
       whose arrival phase lies half a symbol from the pulse peak keeps a class next to the 7-to-0 wrap
       with its first postcursor above its cursor, and after reference training its cursor falls from
       1.02 to 0.77 symbol and its residual rises to 0.87 symbol, so most decoded quartets are wrong.
       The search also prefers a split-cursor class on the pair that carries logical pair 0, whose
       +1 and -1 read as clean three-level symbols half a symbol off.
     - Serious
     - The plan was revised and reviewed again (section 5, findings 30 to 34): three-level training on
       every logical pair, so that no pair sends only +1 and -1, class designs that charge the first
       postcursor, the master's cancellers trained to their floor, and the bin from four windows. The
       floating-point loop traces the collapse to a reference one symbol off the class's cursor, not
       to a rule of the lanes (``make ser-reference``).
     - ``tests/test_link.py::test_link_up[edge-100m-plus200ppm]`` (expected failure, both ends replayed
       bit for bit against the model over 114,466 clocks), ``make master-study`` and the generator's
       decision check (``python3 dv/model/jj_preset_gen.py --report``).

5 Review of the Every-Arrival-Phase Revision
============================================

On the phase-class design both ends of the EDGE 100 m link reached the trellis phase, but most of the
master's decoded quartets were wrong, the REACH master never left its timing phase, and the preset
generator's decision check missed 1e-2 in every bin (row 29). The plan was revised (three-level training
on every logical pair, the master's cancellers training until the far end is detected, the bin from
several windows, the handling of every arrival phase) and reviewed once against the requirements, the
plan, the specification and the measured results. A first draft widened the FFE's precursor span, which
finding 30 removed. The plan was fixed for every case below, and the last column states what each named
run showed at the time of writing.

.. list-table:: Findings on the every-arrival-phase revision
   :header-rows: 1
   :widths: 4 40 8 30 30

   * - No.
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 30
     - A draft gave the FFE 4 to 8 precursors and up to 24 taps. The latency becomes 28 + P (EDGE),
       33 to 36 at P = 5 to 8 against the required 32, and the requirements fix the FFE at 16 taps with
       two precursors.
     - Serious
     - Reverted. The FFE keeps 16 taps with two precursors, the latency limits stay 32 and 40, and
       every arrival phase is handled within that structure.
     - The latency is unchanged (30 and 38, ``tests/test_top.py``). The link testbench takes the cursor
       from the class origin and checks the latency against its limit at every link-up
       (``tests/test_link.py``), but no link-up delivers data yet, see row 29.
   * - 31
     - REACH 150 m slave: one estimator window reads 5 codes low to 3 high, about 12 m short to 21 m
       long at that end. The timing pair, which never searches, holds a neighbouring bin's lock entry
       with no stable point there, and the attempt fails in timing (code 3).
     - Serious
     - The line level is the mean of four window levels (specification 12.5). The master reads it from
       four full far-end windows after the trigger, the slave from four windows of its gain phase with
       settled codes. The generator checks every bin over every length that can select it.
     - ``tests/test_model_seq.py::test_bin_from_the_mean_of_four_windows`` and the sequencer unit
       testbench (window offsets of +3, -1, 0 and -5 codes). The generator reads -3 to +2 codes for
       the mean of four windows against -5 to +5 for one, and its check covers the selecting lengths.
       ``tests/test_seq_top.py::test_bins_at_every_length`` (``make link``) ran at REACH 160 m (both
       roles), EDGE 100 m (master) and EDGE 50 m (slave) against the model, not at the other lengths.
       Mutant rows 82, 83, 84 and 85 (deliberate test bugs) are killed.
   * - 32
     - A design criterion of MMSE with correct feedback cannot see row 29's case (a first postcursor of
       1.1 against a cursor of 1.02 costs nothing with correct feedback yet spreads every slicer
       error), and a 1 dB phase allowance exceeds the REACH target and the EDGE margin.
     - Serious
     - The class designs charge the first equalized postcursor against the cursor, the decision check
       runs in slicer mode with three-level feedback at every arrival phase and every selecting length,
       the collapse of row 29 is treated as an adaptation fault, and the SER at the worst arrival phase
       is measured beside the targets.
     - Built. The check (``python3 dv/model/jj_preset_gen.py --report``,
       ``tests/test_preset_gen.py``) still misses 1e-2: the chosen class makes up to 0.1 to 0.4
       errors at the ends of the selecting lengths, where no frozen class of the bin decides well
       (strict expected failures). ``make ser-reference``: from the chosen class at 16 arrival phases
       the floating-point loop never collapses the cursor (0.985 to 1.003, gap 0.19 to 2.11 dB), and
       the collapse of row 29 is reproduced only with a reference one symbol off the class's cursor.
       ``make ser-phase``: at the worst arrival phase neither variant reaches 1e-4 within 12 dB of
       the reference, because the structure's MMSE there is -16.9 dB.
   * - 33
     - An FFE that acts as a fractional advance has a real part, referred to its cursor delay, that
       turns negative near Nyquist. The cancellers' cursor-aligned regressor then has the wrong sign in
       that band, and the residual grows.
     - Serious
     - The floating-point loop checks the real part at 16 arrival phases. Where it turns negative, the
       canceller lanes of that pair take the regressor aligned to the FFE tap nearest the FFE's delay.
     - ``make ser-reference`` and ``make ser-align``: the real part turns negative only for EDGE class 7
       used half a symbol before its centre, which the search does not choose at the studied lengths
       (every chosen class keeps 0.39 or more). No fixed tap serves every FFE (tap 3 repairs that case
       and makes a healthy REACH FFE run away to +7 dB), so the regressor was not moved. The same study
       found the stage-0 restart of the cancellers at the reference phase, which a canceller dwell count
       of its own now removes (specification 6.10, mutant rows 86 to 89).
   * - 34
     - Master echo exit, REACH 150 to 160 m: with the level of the last window before the far end
       subtracted, a far end that starts mid-window splits its energy over two windows, both stay
       under the threshold, the subtracted level then holds the far end, and the echo timeout fails
       the attempt (code 2).
     - Serious
     - The exit subtracts the lowest echo-only level of any window since the dwell ended, and the
       cancellers freeze in the clock after the detection.
     - ``tests/test_model_seq.py::test_lowest_echo_level_finds_the_far_end_at_160m`` (8 seeds, far end
       at a random clock of a window at the REACH 160 m level, with an assertion that the old rule
       would never trigger) and the sequencer unit testbench (6 closed-loop runs), the sequencer proof
       (the level never rises, the cancellers frozen while confirming), and mutant rows 80 and 81.

6 Review of the Startup RTL
===========================

A review of the startup RTL compared the loss and link-fail rules of the sequencer and the monitor.
The finding below was fixed in the RTL without a change of cycle behaviour.

.. list-table:: Findings on the startup RTL
   :header-rows: 1
   :widths: 4 40 8 30 30

   * - No.
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 28
     - The far-end loss count, the trellis data-loss count and the monitor's bad-window count each
       carried their own copy of one rule (count consecutive windows in which a condition holds,
       return to 0 on a window where it does not, report when the count including the window reaches
       a limit), so a fix to one copy could miss the others.
     - Minor
     - One counter module (``rtl/wrap/jj_window_count.sv``) serves all three. Width and limit are set
       where it is placed, and the clear and the counted window stay local rules.
     - ``units/test_units.py`` (sequencer, estimator and monitor unit testbenches, both parameter
       sets), the sequencer bound proof, the CI cases of ``tests/test_seq_top.py`` (every traced clock
       against the bit-exact model), every case of ``tests/test_monitor_top.py``, and mutant row 51
       (a deliberate test bug in the limit compare), which the sequencer unit testbench kills.

7 Review of the Reset Paths
===========================

A review of the synthesis timing traced the paths that start at a reset flip-flop and pass through the
clear pins of the flip-flops that it resets, which no timing step of the project covers.

.. list-table:: Findings on the reset paths
   :header-rows: 1
   :widths: 4 40 8 30 30

   * - No.
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 35
     - A core reset alone asserts while the slave's timing loop or the phase override moves the code.
       The hold flip-flop of the core reset clears the override and the loop's ``active`` and
       ``target`` through clear pins, and the phase-code stage of the power-on domain captures them at
       the next edge. A slow reset net would let that edge capture a partly cleared value and move the
       sampling clock, although a core reset alone must never move it.
     - Serious
     - The stage holds its code from the core reset's warning clock until the release (Interface
       Specification, section 6.8), so nothing launched through a clear pin reaches it. The APB
       domain blocks the core signals in the same clocks (section 3.1).
     - ``units/test_units.py::test_unit[timing_loop-Seed1]`` and ``[timing_loop-Seed2]`` (96 core
       resets alone, each while the closed loop moves the code, with the code checked unchanged from
       the warning clock to the release), ``units/test_units.py::test_unit[phase_out]`` (random
       warning clocks against the stage's own model),
       ``tests/test_top.py::test_phase_override_walk`` (a core reset alone in the middle of an override
       walk, both variants), and the ``holds_in_core_reset`` assertion in every simulation.
