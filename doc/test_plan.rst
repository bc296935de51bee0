=========================
Jiujiang-DSP Test Plan
=========================

1 Approach
==========

Every expected value comes from the bit-exact NumPy model (``dv/model/jj_rx_model.py`` and
``dv/model/jj_decoder_model.py``), from a reference written from the specification inside a unit
testbench, or from the transmitted data. The model and the tests are written from the interface
specification without reading the RTL. Where the two disagree, the specification decides which is fixed.
Tests run on fixed seeds with assertions on, and the top-level tests start from random initial state.

2 Tests in the Suite
====================

The table below lists the test files of ``make test`` and ``make formal`` and what each covers.

==============================================  ==========================================================
File                                            Coverage
==============================================  ==========================================================
``dv/units/test_units.py``                      Front end, FFE with sum and gain, cancellers, tail DFE,
                                                pair map, alignment FIFO, reset synchronizer, phase stage
                                                (with random warning clocks of a core reset),
                                                register block, adaptation engine, reference generator,
                                                timing loop (also closed on a sampled pulse at +-200 ppm,
                                                and through 96 core resets while it moves the code),
                                                deskew search (the lock from every logical pair at both
                                                polarities and every offset, a badly deciding pair, the
                                                attempt restart), sequencer (the master's canceller freeze
                                                at detection, the lowest echo-only level with the far end
                                                at random clocks of a window, the four-window line level,
                                                the slave's settled gain windows, the canceller start and
                                                the timing freeze until the join), estimator and monitor,
                                                each against its own reference
``dv/units/decoder/test_decoder_unit.py``       Decoder on clean, noisy, saturated and restarted input,
                                                trellis enable in mid-stream, against the decoder model
``dv/units/decoder/test_decoder_relock.py``     Output stage rejoining the survivors after a noise burst
``dv/tests/test_top.py``                        Cable lengths, crossover with inversion and skew, latency
                                                at two starts, random initial state, phase walk (also
                                                through a core reset in mid-walk), gain
                                                override and AGC, DC restore, echo and NEXT, resets alone,
                                                random APB traffic, all against the model and the data
``dv/tests/test_adapt_top.py``                  Convergence of master and slave from the lock entry
                                                at 1, 50 and 100 m (EDGE) and 150 m (REACH), all marked
                                                ``regress``, a lane held at its
                                                limit, freeze of each class, step schedule in
                                                ADAPT_STATUS, APB write meeting a lane update, data-mode
                                                slots and rate with the direction of a missed update at a
                                                limit, the gain rule on zero targets, the entry load at
                                                the move into timing, both training sequences, the
                                                canceller stage kept into the reference phase, every
                                                clock against the model
``dv/tests/test_link.py``                       Master and slave back to back (section 6), both enabled in
                                                the same clock: link-up of EDGE at 100 m and +200 ppm and
                                                REACH at 150 m and -200 ppm with crossed, inverted and
                                                skewed pairs, error-free data within 2^21 periods,
                                                latency from the class origin within its limit and equal
                                                at every link-up, ``LINK_TIME``, applied map and skew, no
                                                overload, and the channel against a replay of its own
                                                traces
``dv/tests/test_link.py`` (``link_long``)       Link-up at 1 m and 50 m on both variants, the other offset
                                                sign, logical pair 0 on each physical pair (the timing
                                                pair included), REACH at 160 m, the slave enabled first
                                                with the master at a random clock up to 64 units later,
                                                phase-code wrap, latency at
                                                three link-ups, retrain of the master or the slave alone,
                                                a master failure while the slave is in its echo or
                                                decision phase, an open cable at both ends, and the monitor
                                                cases of a linked pair: a 64-symbol burst at 0 dB SNR
                                                (EDGE 100 m, REACH 150 m) and one timed to the trellis
                                                phase, a lasting fall to 0 dB, a cable cut and its return,
                                                and 10^6 quartets at 1 m with the line gain raised until
                                                the ADC clips, and the first 80,000 clocks of both traces
                                                of the EDGE 100 m run against the model, held values
                                                included
``dv/tests/test_seq_top.py``                    Automatic mode of the single block: open cable with each
                                                phase timeout, the far-end loss and the attempt limit,
                                                link-up at 1 m as slave and as master with a crossed,
                                                inverted and skewed far-end wiring, retrain with equal
                                                latency, timing loop in test mode, overload persistence,
                                                against the model and the ports. Cases marked
                                                ``link_long`` run outside CI: overload at gain code 0
                                                (events, no failure), and the cable-length bins of master
                                                and slave at 1, 10, 25, 50, 75, 100, 125, 150 and 160 m
                                                with the far end starting at a random clock of an
                                                estimator window, against the model's bins and the
                                                generator's expected range
``dv/tests/test_regs_top.py``                   Every coefficient written and read, random register
                                                traffic, each reset alone, resets during a coefficient
                                                read, held configuration, phase code through resets, irq,
                                                startup failures, retrain and their events in automatic
                                                mode without a far end, the monitor registers and
                                                interrupt bits, ``COMMIT.clear`` of every counter, also
                                                in the clock of an event, refused in a core reset and
                                                without effect in the warning clock of an APB reset
``dv/tests/test_monitor_top.py``                Monitor cases in test mode, one row each below
``test_impulse_recovery``                       64-symbol burst at 0 dB SNR on every pair, EDGE at 100 m
                                                (30 dB outside the burst) and REACH at 150 m (40 dB),
                                                from a loaded equalizer adapting in decision data mode
                                                with the AGC settled at code 16 (hysteresis 16).
                                                Error-free decisions within 512 symbols of the burst
                                                end, one impulse, no link fail, no gain step, flag and
                                                hold within their bounds. The recovery is printed
``test_impulse_on_trellis_enable``              The same burst in the first clock in which
                                                ``CTRL.trellis_en`` acts, the far end sending coded data
                                                from 32 clocks before and the gain code held. Same
                                                recovery bound, no link fail
``test_clipping_burst``                         The burst eight times larger, so it clips the ADC. No gain
                                                step, ``OVL_EVENTS`` unchanged, recovery as above
``test_lasting_disturbance``                    0 dB from one clock on. The first flag ends at its bound,
                                                the MSE of every pair rises above
                                                ``SEQ_THRESH1.retrain`` and link fails are counted within
                                                the bound of section 13.4 of the interface specification
``test_cable_cut``                              The far end falls silent. ``MON_STATUS.los`` within two
                                                windows and link fails within five windows of the cut
``test_saturation_short_cable``                 1 m with echo and NEXT at gain code 0, the ADC clipping now
                                                and then, decoded without error
``test_burst_holds_mse_and_timing``             Slave with the timing loop in test mode. MSE results after
                                                a burst carry no burst energy beyond the clocks before the
                                                flag, ``TIMING_STATUS`` holds through the hold
``dv/tests/test_model_*.py``                    Trellis tables, training sequence, cable model, monitor
                                                and the model's own arithmetic against direct
                                                implementations
``dv/tests/test_ser_fixed.py``                  Error counter of the bit-exact SER measurement
``dv/formal/test_formal.py``                    Alignment FIFO order and count, commit atomicity, update
                                                lane range, sequencer bound (link-up, hold-off or idle
                                                within the attempt limit), impulse flag and hold bounds
``dv/formal/decoder/test_formal_decoder.py``    Lookahead metrics equal the direct form, candidate and
                                                spread bounds, legal output path
==============================================  ==========================================================

Every case of ``test_monitor_top.py`` runs in test mode and compares every traced clock and every
register read with the bit-exact model, into which a reference of the monitor rules feeds the hold as a
freeze of every class. The trace must also pass the model's own replay.

The long runs are marked ``link_long``. ``make test`` leaves them out and ``make link`` runs those of
``test_link.py`` and ``test_seq_top.py`` two at a time.

The sequencer model (``dv/model/jj_seq_model.py``) is checked clock by clock against a second
implementation in ``test_model_seq.py``, a walk of the phase rules written as a priority table over
random input streams of both roles, which must reach every phase, every failure code and every
request. The monitor model is checked the same way in ``test_model_monitor.py``. In the single-block
tests the bins and line levels read from ``BIN_STATUS`` and ``LINE_LEVEL`` must equal those of the
model's replay, and each pair's bin must lie within the bins that ``jj_preset_gen.level_detail()``
gives over all sampling phases for the logical pair it carries at its settled gain code.

Other long cases are marked ``regress``, and ``make regress`` runs them and then ``make link``. They are
the convergence from reset coefficients in ``test_adapt_top.py`` and the EDGE link attempts at 1 m in
``test_seq_top.py``. CI keeps one link-up of each variant.

The AGC case of ``test_top.py`` runs with the impulse detector on and a 64-symbol burst at 0 dB after the
override release. The testbench's gain reference applies the window hold of the front end (section 6.1 of
the interface specification) and takes the hold itself from the monitor. The model checks the hold and
every gain code of the same run.

3 Planned Tests
===============

The test below waits for a first link-up.

=============================================  =============================================================
Case                                           Test
=============================================  =============================================================
Slave phase hold                               Slave in data mode for a long run started 10 phase steps off
                                               its converged phase, with FFE taps 0 and 1 held on the timing
                                               pair. The phase must return and stay, with no rise in SER.
=============================================  =============================================================

4 Observation Points
====================

The top-level testbench observes every coefficient at the hierarchical names below, which the RTL
keeps. The used values are those the filters see. The held values are the flip-flops of the coefficient
stores, guard bits included (interface specification, section 6.10), so every lane result is seen bit
for bit. The cancellers have no guard bits, so their used values are their held values. Every other
check uses the ports and the registers.

=====================================================  ========================================================
Name under ``jj_dsp``                                  Contents
=====================================================  ========================================================
``u_ffe_sum.ffe_coef[p][i]``                           FFE tap i of physical pair p, 16 bits, signed
``u_ffe_sum.gain_coef[p][0]``                          Slicer gain of pair p, 16 bits, unsigned
``u_canceller.g_pair[p].u_echo.coef[j]``               Echo tap j of pair p, 18 bits, signed
``u_canceller.g_pair[p].u_next.g_path[q].coef[j]``     NEXT path q, tap j, of pair p, 18 bits, signed
``u_tail_dfe.coef[p][n]``                              Tail DFE postcursor n (1 to 16) of pair p, 14 bits
``u_ffe_sum.ffe_held[p][i]``                           Held value of FFE tap i of pair p, 31 bits, signed
``u_ffe_sum.gain_held[p][0]``                          Held value of the slicer gain of pair p, 22 bits,
                                                       unsigned
``u_tail_dfe.held[p][n]``                              Held value of tail DFE postcursor n of pair p, 23 bits,
                                                       signed
=====================================================  ========================================================

5 Trace Format
==============

A top-level trace has one line per clock from c0, with the columns below. The model replays columns 1
to 8 and the configuration columns and compares every other column.

=======  ==================================================================================
Column   Contents
=======  ==================================================================================
0        Clock number from c0
1-4      adc_sample of pairs 0 to 3
5-8      tx_symbol of pairs 0 to 3
9        rx_valid
10-13    rx_symbol of pairs 0 to 3
14-17    pga_gain of pairs 0 to 3
18       phase_code
19       Active CTRL word held in this clock
20       Active ADAPT_CTRL word held in this clock
21       Active FREEZE word held in this clock
22       Coefficient word index (paddr[14:2]) stored by an APB write in this clock, or -1
23       Data of that write, or 0
24-28    Checksums of the FFE, gain, echo, NEXT and DFE used values in this clock
29       irq
30-32    Checksums of the FFE, gain and DFE held values in this clock
=======  ==================================================================================

A checksum is the sum over every coefficient of its class of (index + 1) times its value, with the
value signed (unsigned for the gain) and the index p x 16 + i (FFE), p (gain), p x T + j (echo),
p x 192 + 64 q + j (NEXT) and p x 16 + n - 1 (DFE). The used checksum takes the used value u and the
held checksum the held value C of section 6.10 of the interface specification.

A trace in automatic mode (``CTRL.auto`` = 1) has columns 0 to 28 above and then the seven below. Its first line is the
clock in which ``link_enable`` is first 1 at the port, after the configuration has been written and
committed, and column 0 counts clocks from there, because the path starts and stops with the sequencer.
Columns 1 to 8 hold the port values in every clock, also while the path is stopped. The model replays
columns 1 to 8, 22, 23, 29 and 30, and compares every other column. ``master_select`` must be stable
for at least two clocks before the first line, so the synchronized value is known from the start.

=======  ==================================================================================
Column   Contents
=======  ==================================================================================
29       link_enable at the port
30       master_select at the port
31       rx_status
32       irq
33-35    Checksums of the FFE, gain and DFE held values in this clock
=======  ==================================================================================

The back-to-back testbench writes all 36 columns of such a trace for each of its two blocks, so the
model replays the slave's recorded ADC samples with the phase codes that the slave produced, and its
replay (``replay --link``) compares the held values with their guard bits in every clock. The
configuration columns hold the words committed before ``link_enable`` rises, and the write columns are
always -1 and 0, because no coefficient is written during a link run.

The irq column is compared with ``IRQ_STATUS`` taken as 0 in the first line of the trace, in both modes.
No interrupt register (``IRQ_STATUS`` or ``IRQ_MASK``) is written while a trace is recorded.

6 Link Testbench
================

The link testbench ``dv/tb/tb_jj_link.sv`` connects two blocks of the same variant back to back, the
master on an ideal 8000 ps clock and the slave on its own oscillator offset by ``+ppm``. Each block is
configured over its own APB port with ``CTRL.auto`` = 1 and committed before ``link_enable`` rises.

Rising edge n of an end starts its clock n. The ADC sample presented in clock n is taken at that edge and
the transmit symbol of clock n is launched from it. Edge n of the master lies at n x 8000 ps. Edge n of
the slave lies at 1234.5 ps + n x 8000 ps / (1 + ppm x 10^-6) + 62.5 ps x s, where s is the unwrapped
phase code held in clock n - 1, so a step of +1 (also 127 to 0) delays the edge by 62.5 ps.

Master pair q reaches slave pair ``+wire<q>`` over a cable pair with its own polarity (``+inv<q>``) and
skew of 0 to 6 symbols (``+skew<q>``), and the slave pair sends back over the same cable pair. Each
far-end symbol is weighted by the tap and phase of ``far.hex`` at the floor of its exact delay in
62.5 ps steps. Echo and NEXT of the own transmitter use the same rule on the own edge times, with the
delay measured from ``+echo_delay`` periods (1 by default, the shortest that the block supports) after
the symbol's edge, and each end writes ``ALIGN`` = echo_delay - 1. Every one of the 256 echo and NEXT
taps is summed, on the slow and on the fast end. Noise,
PGA and ADC follow sections 10.5 and 10.7 of the interface specification.

PHY control follows section 11 of the interface specification. The master sends training in every
phase from gain to trellis, the slave in its echo, decision and trellis phases, and an end whose
``loc_rcvr_ok`` falls or whose fail bit rises stays silent for 8192 clocks. Both ends are configured,
then each raises ``link_enable`` ``enable_delay_master`` or ``enable_delay_slave`` clocks after a common
start, so both enable in the same clock up to the offset of the two oscillators when both delays
are 0. The main cursor of a symbol is the far-end tap of
largest magnitude at its delay on the latest cable pair. The sample that carries it marks the symbol, and
the decision alignment found after link-up is the sample-to-decision latency. A run ends when an end
misses its link-up limit.

A burst or a lasting disturbance adds Gaussian noise of the given SNR to the receive pairs of the chosen
ends, from a generator of its own, so the line noise stays the same as in a run without it. Errors of a
burst end are allowed from its first sample for ``burst_window`` symbols plus the latency, and its gain
codes must not move from the first burst sample to the end of the run. Under a lasting disturbance each
end must drop ``rx_valid`` within ``drop_limit`` clocks and keep it low. A cable cut removes the far-end
signal in both directions and leaves the echo and NEXT of each end. The testbench settings are listed
below.

===================================================  ========================================================================
Plusarg                                              Meaning
===================================================  ========================================================================
``cable``                                            Folder of the cable files of section 10.6 of the interface specification
``ppm``, ``snr_db``                                  Slave offset in ppm, SNR in dB
``wire<q>``, ``inv<q>``                              Slave pair reached by master pair q, and its inversion
``skew<q>``                                          Skew of cable pair q in symbols
``line_gain_db``                                     Gain ahead of both PGAs
``quartets``                                         Quartets compared per end after each link-up
``link_ups``                                         Link-ups per run, a ``COMMIT.retrain`` on ``retrain_end`` or a cut between
``max_clocks``                                       Watchdog in master clocks, an expiry is a failure
``link_limit``                                       Clocks from enable, retrain or cut within which each end must link up
``event_after``                                      Quartets compared by the master before the burst starts
``event_at_trellis``                                 1 starts the burst with the first sample after ``rx_status`` shows trellis
``event_end``                                        End of the burst or disturbance, 0 master, 1 slave, 2 both
``event_snr_db``                                     SNR of the burst or the lasting disturbance in dB
``burst_len``, ``burst_window``                      Burst length, and the symbols from its start in which errors are allowed
``disturb_clocks``                                   Lasting disturbance after the data check, and its length in master clocks
``cut_clocks``                                       Cable cut after every data check but the last, and its length
``drop_limit``                                       Clocks from a disturbance or cut within which ``rx_valid`` must fall
``poll_clocks``                                      Period of the ``MON_STATUS``, ``MSE_01`` and ``MSE_23`` reads of each end
``enable_delay_master``, ``enable_delay_slave``      Clocks from the common start to ``link_enable`` of each end
``inject_phase``, ``inject_delay``                   Slave phase code, and clocks in it, at which the master gets a ``COMMIT.retrain``, which
                                                     silences it as a failure does; the link-up limit then counts from there
``open_cable``                                       1 removes the far-end signal in both directions for the whole run
``expect_fail``, ``fail_end``                        1 ends the run after the first failure of ``fail_end`` and a hold-off, 2 also waits for
                                                     a failure of the other end
``regs_master``, ``regs_slave``                      Register file, one address and value in hexadecimal per line
``trace_master``, ``trace_slave``, ``trace_clocks``  Trace files of section 5 and their clock limit
===================================================  ========================================================================
