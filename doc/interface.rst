==========================================
Jiujiang-DSP Interface Specification
==========================================

1 Design
========

Jiujiang-DSP is the receive signal processor of one port of a four-pair 1 Gb/s copper PHY. It runs on one
125 MHz symbol clock, takes one 10-bit ADC sample per pair in every clock and delivers one decoded quartet
of five-level symbols per clock. The APB4 register port runs on the same clock. Nothing on the receive path
stalls, so every unit has a fixed latency.

The receive path of each physical pair contains the front end (input register, DC restore, overload
detection and AGC), the sum stage that subtracts the echo and NEXT replicas at ADC scale, the FFE with the
slicer gain, and the tail DFE. The deskew FIFOs and the pair map then move the four pairs into logical order for
the eight-state lookahead trellis decoder. The phase-code output stage drives the sampling phase of the
ADC clock interpolator.

Two variants are built from the same RTL. The top-level parameter ``VARIANT`` selects one of the two
constants of the configuration struct (``jj_pkg::JJ_CFG_EDGE`` or ``jj_pkg::JJ_CFG_REACH``). The figures
that differ are listed below.

=============================================  ==========  ==========
Figure                                         EDGE        REACH
=============================================  ==========  ==========
Echo taps per pair                             128         192
NEXT paths per pair, taps per path             3, 64       3, 64
FFE taps, cursor index                         16, 2       16, 2
Postcursors inside the decoder (P)             1           2
Tail DFE postcursors                           2 to 16     3 to 16
Lookahead values per pair and subset type      5           25
Survivor depth (D)                             16          24
Sample-to-decision latency (L)                 30          38
Latency limit                                  32          40
=============================================  ==========  ==========

Every adaptive coefficient is refreshed by the adaptation engine (section 6.10), a time-shared
sign-error LMS whose one error point is the tail DFE slicer input. The startup sequencer (section 12)
brings the link up from ``link_enable`` and drives the controls of every unit. It uses the timing loop
(section 6.11), the deskew search (section 6.12) and the error and signal estimator (section 6.13). In
test mode (``CTRL.auto`` = 0) the sequencer stays idle and the same controls are taken from registers.
The monitor (section 13) flags impulses and holds adaptation while they last, counts error propagation,
and decides link fail on high MSE or loss of signal.

2 Ports
=======

All ports are synchronous to ``clk``. On a slave the phase code moves ``clk`` with the ADC sampling
instant. A step of +1, 127 to 0 included, delays the next edge by 1/128 symbol, so a wrap neither skips
nor repeats a far-end symbol. Multi-pair ports are packed arrays with pair 0 in the least significant
element. Symbols are 3-bit two's complement values from -2 to +2.

==================  =====  ==========  ==============================================================
Port                Dir    Width       Description
==================  =====  ==========  ==============================================================
clk                 in     1           Symbol clock, also PCLK
rst_n               in     1           Core reset, active low, asynchronous input
presetn             in     1           APB reset, active low, asynchronous input
adc_sample          in     4 x 10      Signed ADC sample per physical pair
tx_symbol           in     4 x 3       Local transmit symbol per pair, -2 to +2
master_select       in     1           1 selects master timing (synchronized)
link_enable         in     1           Starts and holds the startup sequence (synchronized)
psel                in     1           APB select
penable             in     1           APB enable
pwrite              in     1           APB write
paddr               in     16          APB byte address
pwdata              in     32          APB write data
pstrb               in     4           APB write byte strobes
pprot               in     3           APB protection, accepted and ignored
prdata              out    32          APB read data, zero unless a read completes without error
pready              out    1           APB ready, driven by a flip-flop
pslverr             out    1           APB error, valid with pready
rx_symbol           out    4 x 3       Decoded quartet, logical pair order
rx_valid            out    1           rx_symbol valid
pga_gain            out    4 x 5       Gain code per physical pair
phase_code          out    7           ADC sampling phase, 128 steps per symbol
rx_status           out    8           Local receiver status (table below)
irq                 out    1           Level interrupt, driven by a flip-flop
==================  =====  ==========  ==============================================================

The fields of ``rx_status`` are listed below.

======  =============  ================================================================
Bits    Field          Meaning
======  =============  ================================================================
0       loc_rcvr_ok    Local receiver status (section 12), CTRL.loc_ok in test mode
3:1     phase          Sequencer phase (section 12), 0 in test mode
4       fail           Hold-off after a startup failure (section 12), 0 in test mode
7:5     reserved       Read 0
======  =============  ================================================================

3 Clocks and Resets
===================

3.1 Reset domains
-----------------

There is one clock. There are three internal reset domains.

=============  ==================================================================================
Domain         Contents
=============  ==================================================================================
core           Receive path state, coefficients, active configuration, live status, counters
APB            APB interface, shadow registers, uncommitted flag, interrupt status and mask, irq
power-on       Phase-code output stage, the reset synchronizers themselves
=============  ==================================================================================

The power-on reset is asserted asynchronously whenever ``rst_n`` and ``presetn`` are both low. It
asserts the core and APB internal resets at once, and it is released two clocks after either input rises.

A reset of one domain alone is applied through a clocked path to avoid corrupting flip-flops of the other
domain that are capturing signals from it. When ``rst_n`` falls while ``presetn`` is high, the internal
core reset asserts at the third rising edge of ``clk`` after the fall (two synchronizer stages and one
warning stage). In the clock before it asserts (the warning clock), every signal from the core into the
APB domain (interrupt events, coefficient responses) is blocked. Every transfer is decided in its setup
clock. A transfer to a core-backed location whose setup clock is the warning clock, or a clock in which
the internal core reset is asserted, completes with PSLVERR. A coefficient transfer whose first access
clock is the warning clock, or that is still waiting in it, also completes with PSLVERR, in the first
clock in which the internal core reset is asserted. The APB reset behaves the same way towards the core. The internal reset of a domain
is released at the second rising edge of ``clk`` after its input rises (the power-on reset after either
input rises). An input reset pulse must be at least three clocks long. The two inputs must never change
in opposite directions within three clocks of each other, and a power-on reset holds both low together
for at least three clocks.

3.2 Core reset alone
--------------------

A core reset stops the receive path, clears ``rx_valid`` and ``rx_status``, and returns every gain code
to its reset value (16) and every coefficient to its reset value (FFE tap 2 is 8192, slicer gain 8192,
every other coefficient 0). The sequencer returns to idle, and the status and counts of the sequencer and of the monitor are
cleared. The
phase code is not moved. Shadow registers, the interrupt status and mask
keep their contents. While the internal core reset is asserted, an APB access to a core-backed location
completes with PSLVERR and read data zero, and a transfer that is waiting for a coefficient response
completes with PSLVERR in the first clock in which the internal reset is asserted.

When the internal core reset is released, the active configuration is loaded from the shadow registers in
the first clock after release. If the uncommitted flag is set at that moment, the load is skipped, the
active configuration keeps its reset values and ``STATUS.cfg_hold`` is set. Software must then commit to
leave this state, because a mixture of committed and uncommitted shadows must never reach the link.
Neither load (this one, or the shadow load of section 3.3) takes place while the other domain's reset is
due (from its warning clock to its release). The domain released keeps its reset values, and
``STATUS.cfg_hold`` stays 0.
An access to a core-backed location in the first clock after ``rst_n`` rises still completes with
PSLVERR, because the internal reset is released two clocks later. Core-backed accesses complete normally
when their setup clock is the third clock after ``rst_n`` rises (the clock after the release) or later.

3.3 APB reset alone
-------------------

An APB reset alone leaves the link running on its active configuration and coefficients. It clears the
interrupt status, the interrupt mask, ``irq`` and the uncommitted flag, and aborts a transfer in
progress without a response when the internal APB reset asserts. Until then (two clocks after
``presetn`` falls) a waiting transfer can still complete, with ``pready`` raised even if the master has
already dropped ``psel``. Whether the write of such a transfer, or of one that the reset aborts, takes
place follows section 9.1. When the internal APB reset is released, the shadow registers are loaded from
the active configuration in the first clock after release, and ``pready`` stays low until that load is
done. A transfer presented in the first clock after ``presetn`` rises is therefore held with ``pready``
low and completes normally once the APB domain is out of reset. It is taken in the clock after the
shadow load, like a transfer first seen in its access phase (section 9.1), so a read returns the loaded
shadows. A coefficient response that arrives for a transfer aborted by an APB reset is discarded
because its tag does not match.

3.4 Synchronized inputs
-----------------------

``link_enable`` and ``master_select`` pass through a two-stage synchronizer in the core domain. In test
mode the receive path runs while the synchronized ``link_enable`` and ``CTRL.run`` are both 1. In
automatic mode it runs while the sequencer is in a phase other than idle (section 12).

4 Number Formats
================

Every word that crosses a unit boundary has a named width and a stated position of symbol level 1.0.
The widths are fields of ``jj_cfg_t``, so proofs can instantiate the units at small widths. Values are
two's complement unless marked unsigned. ``frac`` gives the weight of the least significant bit.

==================  =========================  ======  ===================================================
Word                Field (width, frac)        Bits    LSB weight
==================  =========================  ======  ===================================================
ADC sample a, x     adc_w                      10      1 ADC LSB
FFE coefficient     ffe_coef_w, ffe_coef_frac  16      2^-13 (1.0 = 8192)
FFE held value      ffe_coef_w + ffe_guard_w   31      2^-28
Residual w          res_w, sum_frac            14      2^-4 ADC LSB
FFE output s        sum_w, sum_frac            16      2^-4 ADC LSB
Canceller coef.     can_coef_w, can_coef_frac  18      2^-8 ADC LSB per symbol unit
Canceller held      can_coef_w + can_guard_w   27      2^-17 ADC LSB per symbol unit
Replica             rep_w                      20      2^-4 ADC LSB (sum point scale)
Slicer gain g       gain_w, gain_shift         16      unsigned, z = s * g / 2^16
Gain held value     gain_w + gain_guard_w      22      unsigned, 2^-6 of one LSB of g
Equalized z, y, d   eq_w, eq_frac              12      2^-7 symbol (symbol 1.0 = 128)
Slicer error e      eq_w, eq_frac              12      2^-7 symbol
DFE coefficient     dfe_coef_w, dfe_coef_frac  14      2^-11 symbol (1.0 = 2048)
DFE held value      dfe_coef_w + dfe_guard_w   23      2^-20 symbol
1D metric error     bm_err_w, bm_err_frac      6       unsigned, 2^-5 symbol
1D branch metric    2 * bm_err_w               12      unsigned, 2^-10 symbol squared
4D branch metric    2 * bm_err_w + 2           14      unsigned
Path metric         pm_w                       17      unsigned modulo 2^17
==================  =========================  ======  ===================================================

The held values are the full-precision coefficients that the update lanes work on. Every filter uses the
top bits of its held values (section 6.10).

The following operators are used in this specification, for integers v and k >= 1.

* ``rnd_k(v) = floor((v + 2^(k-1)) / 2^k)``, rounding half up.
* ``sat_W(v)`` clamps v to the range -2^(W-1) to 2^(W-1) - 1.
* ``sgn(v)`` is +1, 0 or -1.

5 Timing Reference
==================

The receive path is described by sample index. While the path is stopped (``CTRL.run`` = 0 or
``link_enable`` = 0, or the core in reset) every delay line, pipeline register, decision history,
accumulator, window counter, FIFO, path metric and survivor of the path is held at zero, and the DC
estimate is zero. ``pga_gain`` takes 16 (or the override codes) at the edge that ends the first stopped
clock, so in that clock it still shows the codes that the last running clock left. Coefficients and the
active configuration are not cleared by a stop.

In test mode the path runs from the second clock after the access clock of the commit that sets
``CTRL.run``, provided the synchronized ``link_enable`` is 1 by then and ``STATUS.cfg_hold`` is 0, and it
stops from the second clock after the access clock of the commit that clears ``CTRL.run``. It follows a
change of ``link_enable`` three clocks later.
``rx_status[0]`` equals ``CTRL.loc_ok`` from clock c0 + 1 through the clock after the path stops. In
automatic mode the path runs in every clock in which the sequencer holds a phase other than idle, so c0 is
the first clock of an attempt (section 12). Let c0 be the first clock in
which the path runs. The ADC samples presented in clock c0 + k are samples
a_p[k] and the transmit symbols presented in clock c0 + k are t_p[k], for k >= 0. Every word of the
path with a negative sample index (a, t, x, w, s, z, y, d, b, e, y_l and the replicas) is zero, even where
a filter tap could reach a sample of index 0 or more. The figures below give the clock in which each word of sample k is first
visible at the output of its unit.

==========================================  =================
Word                                        Clock
==========================================  =================
input register a_p[k]                       c0 + k + 1
front-end output x_p[k]                     c0 + k + 2
overload event, flags and count of window   c0 + k + 2
pga_gain after processing sample k          c0 + k + 3
replicas of sample k at the sum stage       c0 + k + 2
equalized z_p[k]                            c0 + k + 7
y_p[k], d_p[k], tentative decision, error   c0 + k + 9
logical y_l[k]                              c0 + k + 10
rx_symbol for index k                       c0 + k + L
==========================================  =================

L is 30 (EDGE) or 38 (REACH). Status words and counters (``OVL_FLAGS`` and every counter of section
9.3) are cleared by the core reset, and the counters that section 9.3 lists for ``COMMIT.clear`` also by
that write, so a stop leaves them unchanged, and no window ends while the path is stopped. The
configuration must not change while the path runs if a bit-exact comparison is made, with the one
exception of the phase override.

6 Receive Path
==============

6.1 Front end
-------------

The front end holds one input register, one DC restore, one overload counter and one AGC per physical
pair p. The DC estimate dc_p is a 24-bit accumulator with 2^-14 ADC LSB resolution.

* ``x_p[k] = sat_10(a_p[k] - rnd_14(dc_p))``, where dc_p is the value after the updates from the slicer
  errors e_p[m] with m <= k - 9.
* In the clock in which the error e_p[m] of the tail DFE (section 6.5) is first visible (c0 + m + 9),
  it updates ``dc_p = sat_24(dc_p + sgn(e_p[m]) * floor(DC_CFG.step / 2^S))`` when the DC class was
  enabled in the clock before. S is the DC step shift of the schedule stage of the clock before
  (section 6.10). The DC class is enabled in a clock in which ``CTRL.dc_en`` is 1, ``FREEZE.dc`` and the
  impulse hold of the monitor (section 13.2) are 0, and, in reference mode, the reference is locked.
  Otherwise dc_p holds. The DC control reaches the front end through a register of the adaptation engine,
  like the lane command, because the next values of these controls are not known in the engine. DC
  restore has no leakage, because the estimate must hold a real offset.

Because the update follows the decisions, the restore removes an offset below half a symbol level at the
slicer input. From a larger one it settles a whole number of levels away, with wrong decisions.

Overload detection counts full-scale samples (a_p[k] = -512 or +511) per pair. A window ends with
sample k when the low W bits of k are all ones, where W is ``OVL_CFG.win_log2`` (values below 4 act as
4). At the end of a window, ``over_p`` is 1 when the pair's count including sample k is at least
``OVL_CFG.thresh`` and the threshold is not zero. ``OVL_FLAGS[p]`` is set to over_p. If any over_p is 1,
one overload event is raised, the 16-bit saturating counter ``OVL_EVENTS`` increments and
``IRQ_STATUS.overload`` is set. The counts then restart. Sample k is counted in clock c0 + k + 1. When
the impulse hold of the monitor (section 13.2) is 1 in any clock in which a sample of the window is
counted, over_p is 0 for every pair at the end of that window, so an impulse changes neither the flags
nor the event count.

The AGC measures the mean absolute value of x_p over its own window of 2^Wa samples, where Wa is
``AGC_CFG.win_log2`` (values below 4 act as 4) and a window ends with sample k when the low Wa bits of k
are all ones. At the end of an AGC window, with mean = floor(sum of abs(x_p) / 2^Wa), target T and
hysteresis H from ``AGC_CFG``:

* if ``CTRL.agc_en`` is 1 and mean > T + H, the code decreases by one, not below 0;
* if ``CTRL.agc_en`` is 1 and mean + H < T, the code increases by one, not above 31.

At the end of an overload window with over_p = 1 and ``CTRL.agc_en`` = 1, the code of pair p decreases
by ``AGC_CFG.attack`` (0 to 3), not below 0. When an overload window and an AGC window end with the same
sample, a pair with over_p = 1 takes the attack (also when ``AGC_CFG.attack`` is 0) and skips the level
rule, and every other pair applies the level rule. The AGC window sum accumulates every sample while the
path runs, whatever ``CTRL.agc_en`` and ``GAIN_OVR.enable``. Overload detection, ``OVL_FLAGS`` and
``OVL_EVENTS`` do not depend on ``GAIN_OVR.enable``. While ``GAIN_OVR.enable`` is 1, the code of every
pair is loaded with its override field in every clock, so the AGC continues from the override value when
it is released. ``pga_gain`` presents the codes.

The clocks of an AGC window run from the one after its previous end through the one in which its end
acts (from the first clock in which the path runs, for the first window). When the impulse hold is 1 in
any of them, the AGC leaves every code unchanged at the end of that
window (neither the level rule nor the attack applies), so a burst never moves the gain. An overload
window that ends before the AGC window and counted no sample in a hold clock attacks as usual.

In automatic mode the target T is ``SEQ_AGC.master_target`` when the role of the attempt is master and
``AGC_CFG.target`` on a slave (section 12.1). A gain-down request of the sequencer for pair p in clock c lowers
the code of pair p by one, not below 0, at the edge that ends clock c. It wins over an AGC step of the
same clock, and the gain override and a stopped path win over it. The sequencer raises it only while
``CTRL.agc_en`` acts as 0.

6.2 Sum stage and FFE
---------------------

The sum stage subtracts the echo and NEXT replicas of pair p from the front-end output at ADC scale. The
FFE of pair p has 16 coefficients c_0 to c_15, with c_2 as the cursor, and filters the residual.

* ``w[k] = sat_14(16 * x[k] - r_echo[k] - r_next[k])``
* ``s[k] = sat_16(rnd_13(sum over i = 0..15 of c_i * w[k + 2 - i]))``
* ``z[k] = sat_12(rnd_16(s[k] * g))``, where g is the pair's slicer gain

The residual is formed in the clock in which x[k] is visible and enters the FFE delay line at the edge
that ends it, so the sum stage adds no clock to the latency. It saturates, so an untrained canceller
drives the residual to its limit with the sign of the error kept. The cancellers model only the analog
echo and NEXT paths, so a change of the FFE (an entry load, the phase-class search or adaptation) leaves
the cancellation unchanged.

6.3 Echo canceller
------------------

The echo canceller of pair p has T coefficients (T = 128 or 192) and uses the local transmit symbols of
the same pair, delayed by the alignment value A (``ALIGN.delay``, 0 to 7).

* ``r_echo[k] = sat_20(rnd_4(sum over j = 0..T-1 of ce_j * t_p[k - 1 - A - j]))``

Tap 0 with A = 0 therefore uses the symbol presented one clock before the ADC sample. The internal
latency of the canceller is one symbol period, so the shortest analog echo delay that the block supports
is one period: the echo of the symbol presented in clock c may first reach the sample presented in clock
c + 1. Software sets A to the analog echo delay in symbol periods minus one, so echo paths that start 1
to 8 periods after the symbol are covered from their first tap. Echo that reaches the ADC earlier is not
cancelled. The replica of sample 0 uses only symbols of negative index and is zero.

6.4 NEXT canceller
------------------

The NEXT canceller of receive pair p has three paths. Path q (0 to 2) is driven by transmit pair
(p + 1 + q) mod 4 and has 64 coefficients.

* ``r_next[k] = sat_20(rnd_4(sum over q, j of cn_q,j * t_((p+1+q) mod 4)[k - 1 - A - j]))``

The alignment value and the supported delays are those of the echo canceller.

6.5 Tail DFE
------------

The tail DFE of physical pair p holds postcursor coefficients f_1 to f_16. F is 2 (EDGE) or 3 (REACH),
so postcursors F to 16 are cancelled here and postcursors 1 to F-1 are left in y for the decoder.

* ``y[k] = sat_12(z[k] - rnd_4(sum over i = F..16 of f_i * phi[k - i]))``
* ``d[k] = sat_12(rnd_4(16 * y[k] - sum over i = 1..F-1 of f_i * phi[k - i]))``
* ``b[k] = clamp(floor((d[k] + 64) / 128), -M, +M)`` is the tentative decision, with M = 2 when the
  five-level control is 1 and M = 1 otherwise
* ``phi[k]`` is the feedback symbol, r[k] (section 6.9) in reference mode while the reference is
  locked, and b[k] otherwise
* ``e[k] = sat_12(d[k] - 128 * tau[k])`` is the slicer error, with the target tau[k] = 0 in zero mode, r[k] in
  reference mode while the reference is locked, and b[k] otherwise

The five-level control is 1 in test mode when ``CTRL.five_level`` or ``CTRL.trellis_en`` is 1, and in
automatic mode in the decision and trellis phases (section 12.1), so the far end's first coded data is
decided and fed back with five levels. M for b[k], the error mode (``ADAPT_CTRL.mode``) and the lock flag
for sample k are those held in clock c0 + k + 8. The error e[k] is the one error point of the block. It drives the DC restore of the same
pair and, through its sign, every update lane (section 6.10).

6.6 Deskew and pair map
-----------------------

Each physical pair has an alignment FIFO of depth 8 that delays y by ``SKEW.p`` (0 to 7) clocks. The pair
map gives, for every logical pair l, a physical pair m_l (``PAIR_MAP.phys_l``) and an inversion bit
(``PAIR_MAP.invert_l``). In automatic mode, unless ``SEQ_CFG.map_ovr`` is 1, map, inversion and skew
are those applied by the deskew search (section 6.12) instead of ``PAIR_MAP`` and ``SKEW``, in this unit,
in the reference generator and in the decoder alike. Everything below holds for either source.

* ``y_l[k] = sat_12(u_l * y_(m_l)[k - SKEW.(m_l)])``, with u_l = -1 when inverted and +1 otherwise
* ``fd_l,i = f_(m_l),i`` for i = 1..P, without any sign change, as held in clock c0 + k + 9 for index k

A change of a pair's skew while the path runs clears that pair's FIFO in the first clock in which the new
value is seen, so y_l[k] reads zero while clock c0 + k + 9 - SKEW lies before that clock. The postcursors move with y but keep their sign, because an inverted pair inverts both y and the symbols
that the postcursors multiply. The map need not be a permutation. The skew of the latest-arriving pair is
0, so it sets the latency.

The map comes with a reference pair l_ref, the logical pair that the reference generator observes
(section 6.9). It is the reference pair applied by the deskew search where the search's map is in use,
and logical pair 0 where ``PAIR_MAP`` and ``SKEW`` are in use (test mode or ``SEQ_CFG.map_ovr`` = 1).

6.7 Lookahead decoder
---------------------

The decoder runs the trellis of section 8 on the logical quartet y_l[k]. Every state s keeps a survivor of
D entries, each holding a quartet and the state it leaves, and a path metric PM_s. At the start of the path
every path metric is 0 and every survivor entry holds the zero quartet and state 0.

The first add-compare-select step is that of index 0. Until y_l[0] is presented, every path metric and
survivor keeps its start value. The add-compare-select and the survivor memory run whenever the path
runs, and ``CTRL.trellis_en`` only gates ``rx_valid`` (in the clock that presents the quartet).

**Hypotheses.** For state s, pair l and step k, the hypothesis h1 is the pair-l symbol of the newest entry
of survivor s, and (REACH) h2 is that of the second newest entry.

**1D metrics.** For each pair l and type (A or B), with
``t = 16 * y_l[k] - fd_l,1 * h1 - fd_l,2 * h2`` (the h2 term only for REACH):

* nearest A point: +1 when t >= 0, otherwise -1;
* nearest B point: +2 when t >= 2048, -2 when t < -2048, otherwise 0;
* ``q = min(63, floor((abs(t - 2048 * point) + 32) / 64))``;
* ``m = q * q``.

The decoder precomputes m for every hypothesis (5 values of h1, or 25 pairs h1, h2) and each state selects
with its own survivor. The result equals this direct form for every survivor history. At other widths of
the configuration struct, 16, 2048, 64, 32 and 63 are 2^(dfe_coef_frac - eq_frac), 2^dfe_coef_frac,
2^(dfe_coef_frac - bm_err_frac), half of that, and 2^bm_err_w - 1.

**4D metrics.** For subset S with A-type pattern P_S (section 8), mA is the sum over the four pairs of m
for the type given by P_S, and mB the sum for the complementary pattern. The branch metric is
min(mA, mB), with the A-type half chosen when mA <= mB. The branch quartet holds the nearest points of the
chosen types.

**Add-compare-select.** For next state n, the four predecessors are taken in ascending state order
(k = 0 to 3). Candidate k is ``(PM_s + BM_s,S) mod 2^17``, where S is the subset of the branch from s to
n and BM_s,S is computed with the hypotheses of s. Candidate a is smaller than candidate b when
``(a - b) mod 2^17 >= 2^16``. The smallest candidate wins, and among equal candidates the lowest k. The
new survivor of n is the winning branch (its quartet and the state s it leaves) followed by the first D-1
entries of survivor s.

**Output stage.** After step k + D - 1, the oldest entry of every survivor belongs to index k. The output
stage keeps the state kappa reached by the last emitted quartet.

1. At the first emission after ``rx_valid`` rises, kappa is set to the state left by the oldest entry of
   the best survivor (smallest path metric by the comparison above, lowest state on a tie).
2. Among the survivors whose oldest entry leaves kappa, the one with the smallest path metric (lowest
   state on a tie) is emitted.
3. When no survivor leaves kappa, the oldest entry of the best survivor is corrected to a legal branch
   from kappa and a path break is counted. Let sigma be the state that entry leaves and sigma1 the state
   it reaches. When kappa and sigma have the same parity, the only candidate is the branch from kappa to
   sigma1. Otherwise the candidates are the two branches from kappa to states of the parity of sigma1.
   The type pattern of the entry is compared with both halves of the subset of every candidate branch.
   The half at the smallest Hamming distance wins, with ties to the lowest branch and then to the
   A-type half. Every pair whose type differs is replaced: -1 and +1 become 0, -2 becomes -1, 0 and +2
   become +1. A path break is counted whenever this rule applies, also when the correction leaves every
   symbol unchanged. Because the trellis has a connectivity depth of 2, kappa rejoins the best
   survivor's path within two emissions, so a burst of noise never leaves the output stage out of step
   with the survivors.
4. kappa moves to the next state of the emitted branch.

Every emitted quartet is therefore a legal branch from the previous one. ``rx_symbol`` and the path break are
undefined while ``rx_valid`` is 0, and ``CTRL.trellis_en`` and the run state that decide an emission are
those of the clock that presents the quartet. ``rx_valid`` is 1 in every clock
in which the path runs, ``CTRL.trellis_en`` is 1 and at least L clocks have passed since c0. Path breaks
while ``rx_valid`` is 1 increment the 16-bit saturating counter ``PATH_BREAKS`` and set
``IRQ_STATUS.path_break``.

**Metric bounds.** The largest 4D branch metric is 4 x 63^2 = 15876. The connectivity depth of the
trellis is 2, so candidate differences stay within 3 x 15876 = 47628, below half the 2^17 range. The
widths follow the configuration struct at other sizes under the same rule.

6.8 Phase-code output stage
---------------------------

The phase code steps by at most one per clock, modulo 128, toward its target. The target is
``PHASE_OVR.value`` while ``PHASE_OVR.enable`` is 1, the top seven bits of the timing loop's phase
accumulator theta held in the clock when the loop was engaged in the clock before (section 6.11), and the
current code otherwise. The engaged state reaches the output stage through a register, because the loop
enable, the role and the override have no look-ahead in the timing unit. The stage therefore follows
theta from the second clock in which the loop is engaged to the first clock after it lets go, and in that
last clock it can take one more step. Because theta is loaded with the code held in a clock in which the
loop is not engaged, a release of the override while the code is still moving can give one step back.
With delta = (target - code) mod 128, the code increases by one when delta is 1 to 64, decreases by one
when delta is 65 to 127, and holds when delta is 0. After a commit that changes the target, the first
step is presented in the second clock after the access clock of the commit. The stage is reset to 0 by
the power-on reset only, so neither reset alone moves the sampling clock.

The code holds from the warning clock of a core reset (section 3.1) until the internal core reset is
released. It does not change at the edge that ends the warning clock, nor at the edge that ends any clock
in which the internal core reset is asserted, whatever the target. From the clock that begins at the
release edge on, the stage follows its target again. The core reset clears the
override and the loop outputs through the clear pins of their flip-flops, and no timing step covers the
path from a clear pin into the stage, so the hold keeps that path from being captured.

6.9 Reference generator
-----------------------

The reference generator rebuilds the far end's training sequence (section 8.3) from the tentative
decisions and supplies the reference symbol r_p[k] of every physical pair. It runs the polynomial of
the far end, so a master (synchronized ``master_select`` = 1) runs the slave polynomial and a slave the
master polynomial. Pair map, inversion, skew and reference pair l_ref are those in use by the pair map
(section 6.6), so ``PAIR_MAP``, ``SKEW`` and l_ref = 0 in test mode or with ``SEQ_CFG.map_ovr`` = 1,
and the applied search result otherwise.

Let m be ``PAIR_MAP.phys_(l_ref)``, u = -1 when ``PAIR_MAP.invert_(l_ref)`` is 1 and +1 otherwise, and
Z the zero tap of logical pair l_ref (section 8.3). The observation of sample j is o[j] = u * b_m[j],
taken in clock c0 + j + 9, and it belongs to sequence index n = j + ``SKEW.m``. Clocks c0 to c0 + 8
carry no observation. The indices are those of the generator's own frame, which differs from the far end's step count by a constant. The zero flag of
an observation is 1 when o[j] is 0 and 0 otherwise, so without decision errors it equals s[n - Z]. The
generator has three states, with the rules below applied once per observation, j = 0, 1, 2 and so on.

=========  ================================================================================
State      Rule for observation j
=========  ================================================================================
acquire    The zero flag is shifted into a 33-bit history (bit 0 newest) and the
           observation count is incremented. At the 33rd observation the history holds
           s[n - Z - k] for k = 0 to 32. The generator takes from it the state s[n] to
           s[n - 32] by the far end's recursion (section 8.3) and moves to verify.
verify     The generator predicts s[n] from its state by the far end's recursion and
           shifts the prediction in. The prediction of the observation is g_lref[n],
           formed from the state after that shift. The observation mismatches when it
           differs from its prediction, zero and five-level values included. After 64
           observations the generator moves to locked when at most 4 mismatched, and to
           acquire (observation count 0) otherwise.
locked     Prediction and mismatch as in verify. Observations are counted in windows of
           256. When 64 mismatches are counted within one window, the generator moves to
           acquire (observation count 0) at once. The mismatch count restarts with every
           window.
=========  ================================================================================

The lock flag is 1 in the locked state. ``ADAPT_STATUS.ref_locked`` shows it. While the path is
stopped the generator is in acquire with a zero history and observation count, and the lock flag reads
0 from the first stopped clock. When the deskew search reports done with a valid result in clock c
(section 6.12) and ``SEQ_CFG.map_ovr`` is 0, the generator is in acquire with a zero history and
observation count in clock c + 1, the first clock of the new map and reference pair, so it locks again
with them. The observation of clock c is discarded. The window and the verify count start at 0 on entry
to their state.

While locked, the generator knows s[n] for every index, and the reference of physical pair p for
sample k is

* ``r_p[k] = u_l * g_l[k + SKEW.p]``, where l is the lowest logical pair with ``PAIR_MAP.phys_l`` = p
  and g_l[i] is the symbol of logical pair l after step i of the far end's generator (section 8.3).
  When no logical pair maps to p, r_p[k] is 0.

r_p[k] is presented to the tail DFE in clock c0 + k + 8, with the lock flag of that clock. It uses the
map, inversion, skew and reference pair held in the clock before. Indices ahead of the newest
observation are predicted by the recursion, so r_p[k] is defined for every skew from 0 to 7. While the
flag is 0, r_p[k] reads 0.

**Flywheel.** While the flywheel input is 1, a locked generator counts no mismatches, so it stays
locked. Its window count runs, and its mismatch count is held at 0. The rule for observation j uses the
flywheel input held in clock c0 + j + 9. The sequencer raises it in the slave's echo phase (section
12.1), in which the slave's own echo, not yet cancelled, corrupts the decisions. In test mode it is 0.
Verify and acquire do not use it.

6.10 Adaptation
---------------

**Classes and lanes.** The adaptive coefficients fall into five lane classes (FFE, slicer gain, echo,
NEXT, tail DFE) and the DC restore. Each filter holds one update lane for every four of its
coefficients. A lane reads one coefficient, adds the update and writes it back in one clock. The
coefficients of a filter with N taps (per pair, and per path for NEXT) are served by N/4 lanes. Lane
i serves taps i, i + N/4, i + N/2 and i + 3N/4, and the slot s selects tap i + s N/4. The slicer gain
of each pair has one lane that updates in slot 0 only. Tail DFE postcursor n is tap n - 1.

**Held value and guard bits.** Each coefficient is held as an integer C with G guard bits below the
bits that its filter uses. The filters, the decoder postcursors and the coefficient window (section 9.4)
use the value u = floor(C / 2^G), so the guard bits never reach the signal path. The coefficients of
sections 6.2 to 6.6 are these used values. Lanes update and leak C, so a step or a leak finer than one
LSB of u accumulates in the guard bits. The guard widths are fields of ``jj_cfg_t`` and take the values
below.

==============  ==============  ====  ==========  ==============================
Class           Guard field     G     Bits of C   Range of C
==============  ==============  ====  ==========  ==============================
FFE             ffe_guard_w     15    31          -2^30 to 2^30 - 1
Slicer gain     gain_guard_w    6     22          0 to 2^22 - 1
Echo, NEXT      can_guard_w     9     27          -2^26 to 2^26 - 1
Tail DFE        dfe_guard_w     9     23          -2^22 to 2^22 - 1
==============  ==============  ====  ==========  ==============================

Each G of the FFE, the gain and the DFE is the smallest width that meets two rules. P + G is at least
15, so the smallest nonzero regressor moves C at every step shift. A coefficient at 1 % of its largest
used magnitude (327 for the FFE, 655 for the gain, 82 for the DFE, in LSBs of u) still leaks by at least
1 at Lk = 15. The cancellers take no leak. Their coefficient noise enters before the FFE and reaches the
slicer through the FFE's white-noise gain, so their lanes take P = 6 and G = 9. A step shift S then
moves u by 2^(6 - S), from 64 LSB at S = 0 to 2^-9 LSB at S = 15, and every step is exact and
unbiased. The DC restore is not a lane class. Its estimate already holds 14 bits below the ADC LSB (section 6.1).

**Modes.** ``ADAPT_CTRL.mode`` selects zero mode (0), reference mode (1) or decision mode (2). The
value 3 acts as 2.

**Command.** In every clock in which the path runs, the engine broadcasts one command to every lane.
The command of clock c0 + k + 10 carries, for every pair, the error sign sgn(e_p[k]) and the target
sign sgn(tau_p[k]) of section 6.5 (so both have an error age of 10 clocks), the slot, and per class an
enable, a step shift S and a leak shift Lk. Let the phase counter be (c - c0) mod 16 in clock c. The
slot is the phase counter mod 4. A command is active when the phase counter is 0 to 3 in data mode
(``ADAPT_CTRL.data_mode`` = 1) and in every clock otherwise, so every coefficient is refreshed once in
each 4 clocks in training and once in each 16 in data mode. The class enable of a command is 1 when the
command is active, the class enable bit of ``ADAPT_CTRL`` is 1, its ``FREEZE`` bit is 0, the impulse
hold of the monitor (section 13.2) is 0, and, in reference mode, the reference is locked. The enable
bits, the freeze bits, the hold, the mode, the lock flag, the schedule stage and the leak fields that
build the command of clock c are those held in clock c - 1. Commands are active from clock c0.
Commands of clocks c0 to c0 + 9 carry the error and target of negative sample indices, which are zero,
so only the leak of the FFE and the tail taps acts in them and the gain holds. While the path is stopped no command is active, whatever was held in the
clock before.

**Update.** An enabled lane replaces the held value C by

* ``C' = sat(C + dir * sgn(e_p[k]) * rnd_S(reg * 2^(P + G)) - lk(C))``
* ``lk(C) = sgn(C) * floor(abs(C) / 2^Lk)`` for Lk = 1 to 15, and lk(C) = 0 for Lk = 0

where reg is the regressor of the coefficient for sample k, P and dir are fixed per class, G is the
guard width of the class, sat clamps to the range of C in the table above and rnd_0(v) is v. The leak
rounds towards zero, so positive and negative coefficients drain alike and a coefficient with
abs(C) < 2^Lk keeps its value. Because P + G >= 15 in every class, the step term is the exact product
reg * 2^(P + G - S). The new value is held from the next clock on. A
held coefficient keeps C, guard bits included.

======================  ===========================================  ====  ===  =========================
Class                   Regressor reg for sample k                   P     dir  Leak shift Lk
======================  ===========================================  ====  ===  =========================
FFE tap i               w_p[k + 2 - i]                               0     -1   ``LEAK.FFE``
Slicer gain             sgn(tau_p[k])                                10    -1   ``LEAK.gain``
Echo tap j              t_p[k - 1 - A - j]                           6     +1   0
NEXT path q, tap j      t_((p+1+q) mod 4)[k - 1 - A - j]             6     +1   0
DFE f_n, n = 1 to F-1   phi_p[k - n]                                 10    +1   0
DFE f_n, n = F to 16    phi_p[k - n]                                 10    +1   tail leak (below)
======================  ===========================================  ====  ===  =========================

The signs follow from the direction of each coefficient's gradient. The FFE and the gain scale the
signal towards the slicer, while the replicas and the DFE feedback are subtracted from it. The regressor
of a canceller tap is the symbol that reached the residual w[k] through that tap, the sample on the FFE
cursor for the error e[k]. The exact gradient would filter the symbol by the FFE. The cursor-aligned
regressor keeps its sign wherever the FFE response, referred to its cursor delay, has a positive real
part, which the preset generator checks for every entry (section 10.8).

**Slicer gain.** The regressor of the gain lane is the sign of the target tau_p[k], which is the
tentative decision in decision mode and the reference symbol in reference mode. A command whose target
sign is 0 leaves the gain unchanged, with neither step nor leak, and this covers every command in zero
mode. The sign of s is not used, because the noise around a zero symbol would lower the gain at every
zero decision and drive it towards 0 in decision mode.

**Tail leak.** While ``LEAK.dfe_leak_en`` is 1, the leak shift of the tail taps f_F to f_16 follows the
DFE step shift S of the same command, ``Lk = min(max(S + O, 1), 15)``, where O is ``LEAK.dfe_offset``
read as a two's complement number from -8 to +7. While ``LEAK.dfe_leak_en`` is 0 the tail taps take no
leak. The fixed point of a leaky sign-error update is set by the ratio of leak to step, so the tail
keeps one ratio in every schedule stage and in data mode while S + O stays within 1 to 15. The decoder
postcursors f_1 to f_(F-1) never leak. So the FFE, the slicer gain and the tail taps of the DFE are the
only coefficients that leak. The cancellers never leak, because the echo path is fixed and
uncorrelated with the far end, and the echo and NEXT fields of ``LEAK`` are reserved. O is a fixed
register value and does not follow the error level of the estimator (section 6.13). In the
floating-point study of the adaptive loop (``make ser-loop``), the adapted tail energy at a fixed
offset moved by about 1 dB over 20.5 to 22.5 dB SNR, less than the 2 to 3 dB of one step of O. The
same study set the default O = -2 for both variants, which gives an effective tail weight near 0.25.

**Holds.** The FFE cursor tap (tap 2) never adapts. FFE taps 0 and 1 of pair ``ADAPT_CTRL.timing_pair``
are held while ``ADAPT_CTRL.timing_hold`` is 1 in test mode, and on a slave in automatic mode from the
timing phase on (section 12.1). The timing detector measures the residual precursor at the slicer
input, so these taps keep the values of the lock entry (section 12.5), which set the lock point.

**Schedule.** Each class has a step table of four shifts (``STEP_FFE`` to ``STEP_DC``): three training
stages and the data-mode step. The stage of a class follows one of two dwell counts. The echo and NEXT
classes follow the canceller count, and the FFE, gain and tail DFE classes and the DC restore follow the
main count.

The main count is 0 in clock c0 and in every clock whose ``ADAPT_CTRL.mode`` differs from that of the
clock before, except that a move from reference mode (1) to decision mode (2 or 3) keeps the count. A
slave moving from its reference phase to its decision phase therefore keeps the stage reached against
the reference, because the stage-0 steps let its coefficients and timing drift on the training signal.

The canceller count is 0 in clock c0 and in every clock in which the canceller start control of the
sequencer is 1, which is the first clock of the slave's echo phase (section 12.1). A change of
``ADAPT_CTRL.mode`` never restarts it. The master's cancellers therefore keep the stage that they
reached in its echo phase when its align phase (decision mode) moves to the reference phase. A restart
there would put them back on the stage-0 steps, which lift them from their floor while the FFE trains
against the reference.

Both counts are 0 in the clock after a schedule restart request of the sequencer (section 12.2). Each
count increments in every other clock in which the path runs, saturating at 2^21 - 1, and is 0 in every
clock in which the path is stopped. The stage of a count is 0 while the count is below
16 x ``STEP_TIME.t1``, 1 while it is below 16 x ``STEP_TIME.t2``, and 2 after that. In data mode the
stage of both counts is 3 and the data-mode step applies. A command and the DC restore use the stage of
the clock before them, as they do every other control. ``ADAPT_STATUS.stage`` shows the stage of the
main count in the clock before, which is the stage of the FFE command in use, and in the clock after a
stopped clock the stage of a count of 0. The stage of the canceller count is not shown.

**Requests that meet.** A coefficient read returns the used value held in the clock after its first
access clock, so it may fall between two lane updates. An APB write to a coefficient and a lane update
of the same coefficient in the same clock store the APB value with its guard bits cleared, and the lane
result is discarded. The lane update discarded is that of the clock that stores the write, its first
access clock (section 9.1). A freeze holds every coefficient of its class bit for bit. Stopping the path
holds every coefficient.

**Preset.** A preset request of the sequencer in clock c loads every coefficient with its reset value
(section 9.4) and clears its guard bits at the edge that ends clock c, whether or not the path runs. It
wins over an APB write stored at the same edge, over an entry load and over a lane update of the same
clock. The sequencer raises it only while the path is stopped.

**Entry load.** The load path of the sequencer (section 12.5) writes one preset entry into one pair,
one FFE coefficient and one DFE postcursor per clock. A write of index i for pair p in clock c stores
``c_i`` and ``f_(i+1)`` of pair p, and with i = 0 also its slicer gain, at the edge that ends clock c,
whether or not the path runs, with their guard bits cleared. It wins over an APB write to the same
coefficient stored at that edge, which still completes, and over a lane update of the same clock. A
preset request in the same clock wins over it.

6.11 Timing recovery
--------------------

The timing loop runs on a slave only. It measures the sampling phase on the timing pair p
(``ADAPT_CTRL.timing_pair``) with a Mueller-Muller detector at the slicer input, filters the result with
a second-order loop and drives the phase-code output stage (section 6.8). The loop is engaged in clock c
when the path runs, the synchronized ``master_select`` is 0, ``PHASE_OVR.enable`` is 0 and the loop is
enabled, and it runs when it is engaged and the freeze input is 0. The sequencer enables it in every phase after the gain phase (section 12.1), and in test mode
``CTRL.timing_en`` enables it. The freeze input in clock c is 1 when the impulse hold of the monitor
(section 13.2) or the timing freeze control of the sequencer (section 12.1) held in clock c is 1.

The loop holds a phase accumulator theta of 31 bits (7 integer bits and 24 fraction bits of a phase step,
unsigned modulo 2^31) and a frequency integrator f of 22 bits (two's complement, LSB 2^-24 phase step per
clock). f saturates at +-(2^21 - 1), which is about +-0.125 step per clock or +-977 ppm, against the
0.0256 step per clock of a 200 ppm offset.

**Detector.** With d[k] the slicer input of pair p (section 6.5), a[k] its feedback symbol phi[k], and
the bias rho (unsigned, below), where p is the timing pair held in clock c0 + k + 9 for both d[k] and d[k-1]:

* ``u[k] = d[k] * a[k-1] - d[k-1] * a[k] + rho * a[k]^2`` (exact, within 15 bits)

d and a of a negative sample index are 0. The expected value of u is proportional to the residual first
postcursor minus the residual first precursor plus rho. The tail DFE removes the first postcursor, so the
loop settles where the residual precursor of the timing pair equals rho / 128 symbol. rho is
``TIMING_CFG.rho`` in a clock c = c0 + k + 10 whose gear count is below 1024 x ``TIMING_CFG.gear_time``
and ``TIMING_CFG1.rho_trk`` after that. The acquisition bias keeps the loop away from the late phases at
which the detector of a long cable loses its slope. The tracking bias, 0 at reset, lets the loop settle
where the equalized first precursor of the timing pair is zero, which is the point that the precursor
taps of the lock entry are designed for (section 12.5). A bias kept in tracking would also grow with the
symbol power, about three times larger for five-level data than for the training signal, and move the
lock point when coded data starts.

**Update.** In every clock c = c0 + k + 10 in which the loop runs, the detector output u[k] updates the
state at the edge that ends clock c:

* ``f' = clamp(f + u[k] * 2^Ki, -(2^21 - 1), 2^21 - 1)``
* ``theta' = (theta + u[k] * 2^(Kp + 8) + f) mod 2^31``, with the old f

Kp and Ki are ``TIMING_CFG.kp_acq`` and ``TIMING_CFG.ki_acq`` while the gear count is below 1024 x
``TIMING_CFG.gear_time``, and ``TIMING_CFG.kp_trk`` and ``TIMING_CFG.ki_trk`` after that. The gear count
is 0 in the first clock in which the loop is engaged after a clock in which it was not. In every later
clock it is the count of the clock before, plus one when the loop ran in the clock before, saturating at
2^21 - 1. In a clock in which the loop is
not engaged, theta is loaded with the phase code held in that clock in its integer bits and zero
fraction, and f holds. While the path is stopped f reads 0 in every clock. While the loop is engaged and
the freeze input is 1, the detector term is left out (``theta' = (theta + f) mod 2^31``), and f and the
gear count hold. ``TIMING_STATUS`` shows f. The output stage follows theta in every clock that follows a clock in which
the loop is engaged (section 6.8).

The phase code therefore follows theta[30:24] by at most one step per clock. u[k] reaches theta in clock
c0 + k + 11 and the phase code in clock c0 + k + 12. On a master the code holds.

**Acquisition flag.** The flag is 1 in clock c when the loop was engaged in clock c - 1 with a gear
count below 1024 x ``TIMING_CFG.gear_time``, and 0 otherwise (also after a core reset). It holds the
slave's timing exit (section 12.3) until the acquisition gear has ended. The proportional path alone
brings the residual precursor of the timing pair near rho / 128 long before the integrator reaches the
offset, so without the flag the MSE rule can end the phase with f still far from it (-74 ppm against
-200 ppm in a REACH 150 m run), and the align phase then times out. On a master, with the loop
overridden and with ``gear_time`` = 0 the flag stays 0. A slave's timing phase therefore lasts at
least ``gear_time`` units, and ``SEQ_TIMEOUT0.timing`` (128 units at reset) must be larger.

**Gain defaults.** ``ki_acq`` resets to 3 and ``gear_time`` to 32, from back-to-back runs of the
REACH case at 150 m (``test_link.py::test_link_up[reach-150m-minus200ppm]``, seeds 1 to 4, the first
60,000 to 80,000 clocks of each, and seed 1 at the opposite offset). At 150 m the detector output is
bounded above by the rho term and reaches far below it at a late phase, so a fast integrator is driven
past the offset. With ``ki_acq`` at 5, f ran to about -870 ppm (seed 1) and -900 ppm (seed 4) and
stayed there in the tracking gear. The slave then slipped one symbol every 1,500 clocks or less, and the
deskew search and the reference generator locked only between slips. With 3, f settled at the offset in
all five runs and in the first attempt of the full run of seed 1, and the timing phase ended 7,170 to 22,530
clocks after it began wherever every pair met its threshold. ``kp_acq`` stays at 9, because at 7 the phase drifted against
+200 ppm for the whole run. The lower ``ki_acq`` slows the frequency pull-in, so the acquisition gear
lasts 32 units, within which every closed-loop case of ``tb_jj_timing_loop`` locks.

6.12 Deskew search
------------------

The deskew search finds, from the tentative decisions b_q of the four physical pairs, which physical pair
carries each logical pair of the far end's training sequence, with which polarity and with which skew,
and chooses the reference pair of the reference generator. It runs when the sequencer requests it
(section 12) and applies its result to the pair map, the deskew FIFOs and the reference generator. An
observation is the quartet of tentative decisions visible in one clock in which the path runs, b_q[j]
for physical pair q, counted j = 0, 1, 2 from the first clock of a stage. Its zero flag z_q[j] is 1 when
b_q[j] is 0 and 0 otherwise. A search has the stages below.

=========  ================================================================================
Stage      Rule
=========  ================================================================================
idle       Nothing is observed. A start request in clock c moves the search to lock in
           clock c + 1, with every count cleared.
lock       Every physical pair q shifts z_q[j] of every observation into a 33-bit flag
           history F_q (bit 0 newest). Observations 0 to 32 only fill the histories. From
           observation 33 on, the search runs attempts of 64 observations on the four
           pairs in parallel. In the first observation of an attempt, the predictor P_q
           of every pair starts from F_q as held before that observation, the flags of
           the 33 observations before it. In every observation of the attempt, P_q
           predicts the next flag by the far end's recursion (section 8.3) and shifts the
           prediction in (bit 0 newest). Every physical pair q, logical pair l and
           polarity u (+1 or -1) form a candidate (q, l, u). It reads bit k of the
           shifted P_q as s[i - Zl - k] and predicts the decision u * g_l[i] for that
           index i, so the prediction is 0 when bit 0 is 1. The candidate mismatches
           when b_q[j] differs from its prediction, zero and five-level values included.
           After the 64th observation of the attempt, the candidates with at most 4
           mismatches qualify, and the one with the fewest mismatches wins, ties going to
           the lowest q, then the lowest l, then u = +1. The winner gives the lock pair
           q*, its logical pair l*, the polarity u* and the generator state, and the
           search moves to correlate. When no candidate qualifies, the next attempt
           starts with the next observation, and the histories keep shifting throughout.
correlate  The generator runs on from the winner's state, one step per observation, in
           the frame in which observation j of the lock pair carries index n = j, so that
           its decisions are u* x g_l*[j] and P_q* after the last observation of the lock
           held s[-1 - Zl* - k] in bit k. For every physical pair q, logical pair l and
           offset delta from -7 to +7, the correlator ``C[q][l][delta]`` accumulates
           ``b_q[j] * g_l[j + delta]`` over N = 2^W observations, where g_l is the symbol
           of logical pair l after each step of the far end's generator (section 8.3) and
           W is ``DESKEW_CFG.win_log2`` (values below 6 act as 6 and above 12 as 12). The
           240 correlators run in parallel.
decide     For every physical pair q in parallel, the entries are scanned one per clock in
           the order l = 0 to 3 and, within l, delta = -7 to +7. The first entry with the
           largest magnitude gives l_q, delta_q and the sign sigma_q of its sum. The scan
           takes 60 clocks.
=========  ================================================================================

The result is valid when the l_q are all different, every magnitude is at least
floor(``DESKEW_CFG.min_corr`` x N / 256), and the largest delta_q minus the smallest is at most 7. A
valid result sets ``phys_l = q`` and ``invert_l = (sigma_q < 0)`` for l = l_q, the skew of physical
pair q to delta_q minus the smallest delta_q, so the latest-arriving pair has skew 0, and the reference
pair to l*. In the clock after the scan ends the search reports done with the valid flag and returns to
idle, and a valid result is applied from the next clock on. An invalid result changes nothing. The
applied map, skew and reference pair are set to the identity map (``phys_l = l``, no inversion, skew 0)
and reference pair 0 by the sequencer's clear request, and while the path is stopped they hold. The
core reset sets the same values, with ``DESKEW_MAP.found`` 0. ``DESKEW_MAP`` and ``DESKEW_SKEW`` show
them.

While the path is stopped the search is in idle. A stop ends a search in progress without a done, and a
start in a stopped clock is ignored. A clear request also ends a search in progress without a done, and a
start in the same clock begins a new search. A start request outside idle is ignored. The search is in
idle in its done clock, so a start there is taken. The done and valid flags leave flip-flops, so they are
decided in the last clock of the scan, and a stop or a clear in that clock ends the search without a
done. A stop or a clear in the done clock itself leaves both flags as reported, but the result is not
applied, because a stopped path holds the map and a clear wins over a valid done in the same clock.
``DESKEW_CFG`` must not change during a search, because W is used during the correlation and
``min_corr`` in the last clock of the scan.

The generator polynomial is that of the far end, as for the reference generator. A pair whose FIFO skew
is s carries index j + s in its observation j, so delta_q grows with the skew. Every clock of a search
is an observation, so a start in clock c gives the done in clock c + 158 + N + 64 a, where a is the
number of attempts in which no candidate qualified. The earliest done is in clock c + 158 + N, clock
c + 414 with the default window of 256, which is small against the timeout of the align phase. The
offsets span 6 symbols of cable skew plus the one symbol by which a pair whose best phase class wraps
from 7 to 0 takes its cursor one sample later (section 12.5), and the FIFO depth of 8 holds the
resulting skews of 0 to 7.

6.13 Error and signal estimator
-------------------------------

The estimator measures, per physical pair p, the mean square of the slicer error e_p and of the slicer
input d_p (section 6.5), and the correlation of d_p with the reference symbol r_p (section 6.9), over
windows of 2^W clocks, where W is ``SEQ_CFG.mse_win_log2`` (values below 4 act as 4 and above 14 as 14).
In every clock in which the path runs it adds the terms of the words visible in that clock, so the clock
in which d_p[k] is visible adds ``e_p[k]^2``, ``d_p[k]^2`` and ``d_p[k] * r_p[k]``, with r_p[k] as
presented to the tail DFE in the clock before. The window count is 0 in the first clock of a window and
a window ends in the clock in which the count is 2^W - 1. At the end of a window

* ``mse_p = min(65535, floor(sum of e_p^2 / 2^W))``
* ``sig_p = min(65535, floor(sum of d_p^2 / 2^W))``
* ``corr_p = floor(sum of d_p * r_p / 2^W)`` (signed, -2048 to 2048)

are formed, including the terms of that clock, and held from the next clock on, with a done flag that is
1 in that next clock only, also when the path has stopped in it. The sums then restart. mse_p and sig_p
are in units of 2^-14 symbol squared, so 16384 stands for 1.0, and corr_p is in units of 2^-7 symbol, so
a far end at symbol level 1.0 gives about 64 on every logical pair, whose training symbols are half
zeros (section 8.3). A window restart
request in clock c makes clock c + 1 the first clock of a window and clears the sums. The sequencer
raises the request (section 12.2), and the monitor raises it in every clock in which the impulse hold is
1 (section 13.2). The estimator belongs to the monitor, and its results leave it through registers. In
the first clock in which the path is stopped the sums and the window count are cleared at the edge that
ends it, and the results keep their values. From the second stopped clock on the sums, the window count,
the three results and the done flag are 0. ``MSE_01`` and ``MSE_23`` show mse_p, and ``CORR_01`` and
``CORR_23`` show corr_p.

7 Latency
=========

Latency L is the number of clocks from the clock in which ``adc_sample`` of the latest-arriving pair is
presented to the clock in which ``rx_symbol`` presents the decision for it. The registering edge of the
sample is the first of these clocks' edges, so the count equals the number of register stages on the
path. Each unit publishes its share as a constant in ``jj_pkg``.

==========================================  =========  =========  ===================
Stage                                       EDGE       REACH      Constant
==========================================  =========  =========  ===================
Input register and front end                2          2          LatFrontEnd
FFE, sum and gain                           5          5          LatFfe
Tail DFE                                    2          2          LatDfe
Deskew FIFO (latest pair) and pair map      1          1          LatMap
1D metric precompute                        2          2          LatMetric
ACS and survivor memory                     16         24         surv_depth
Output stage and port register              2          2          LatDecTail
Total                                       30         38         lat_total()
==========================================  =========  =========  ===================

The latency is the same at every start because every delay in the path is fixed and the skew of the
latest pair is zero.

8 Trellis Code and Training Sequence
====================================

8.1 Subset partition
--------------------

The 1D partition is A = {-1, +1} and B = {-2, 0, +2}. A type pattern has bit j set when logical pair j
carries a B symbol. Each 4D subset is the union of an A-type pattern (pair 0 of type A) and its
complement. The tables are the project's own eight-state code. No IEEE 802.3 interoperability is claimed.

=======  ============================  ======================
Subset   A-type pattern (bits 3..0)    B-type pattern
=======  ============================  ======================
S0       0000                          1111
S1       0010                          1101
S2       0110                          1001
S3       0100                          1011
S4       1010                          0101
S5       1000                          0111
S6       1100                          0011
S7       1110                          0001
=======  ============================  ======================

8.2 Transitions
---------------

Every state s has four branches b = 0 to 3.

* Even state s = 2i: next state b, subset 2 x ((i + b) mod 4).
* Odd state s = 2i + 1: next state 4 + b, subset 2 x ((i + b) mod 4) + 1.

Even states emit even subsets, and every state has four outgoing and four incoming branches with distinct
subsets, so the minimum squared distance between paths is 4. The predecessors of state n are the even
states 0, 2, 4, 6 when n < 4 and the odd states 1, 3, 5, 7 otherwise, each taking branch n mod 4.

8.3 Training-sequence generator
-------------------------------

A 33-bit LFSR produces the bit sequence s[n]. The master uses s[n] = s[n-13] xor s[n-33] and the slave
s[n] = s[n-20] xor s[n-33]. State bit k holds s[n-1-k] before step n, and s[n] is shifted in at bit 0.
The seeds (state before the first step) are 33'h1_2345_6789 (master) and 33'h0_9876_5432 (slave).
After step n the symbol g_j[n] of logical pair j = 0 to 3 is 0 when s[n - Zj] is 1, otherwise -1 when
s[n - Gj] xor s[n - Hj] is 1 and +1 when it is 0. The taps are listed below.

======  ====  ====  ====
Pair    Zj    Gj    Hj
======  ====  ====  ====
0       27    4     15
1       3     8     17
2       11    5     26
3       19    2     30
======  ====  ====  ====

Every pair sends 0 at half of the steps and +1 and -1 at a quarter each, so every pair has mean square
0.5. The zero flags of pair j (1 when its symbol is 0) are the sequence s delayed by Zj, so 33
consecutive zero flags of any pair hold a state of the LFSR. Any other bit of s is a fixed XOR of those
33 bits, by the recursion run forwards or backwards (s[n-33] = s[n] xor s[n-13] for the master
polynomial, s[n-33] = s[n] xor s[n-20] for the slave), and the receivers use these constant transforms
to predict symbols from zero flags. The zero taps are 8 apart, so within offsets of -7 to +7 no pair's
zero pattern equals another pair's, and no pair's symbols or their negation equal another pair's.

9 Registers
===========

9.1 APB protocol
----------------

The port is an APB4 slave with a 16-bit byte address. ``paddr[1:0]`` and ``pprot`` are ignored.
``pready`` and ``pslverr`` are driven by flip-flops, so no input reaches them combinationally. A
configuration or status register access completes in its first access clock (no wait state), and a read
returns the contents held in the clock in which the transfer is first selected. A coefficient write is
stored at the edge that ends its first access clock and completes one clock later. A coefficient read
completes within eight wait states (five in this release). A coefficient access refused by section 9.5
completes in its first access clock, like a register access. A transfer first seen in its access phase,
without a setup clock, takes one extra wait state. It is decided in that clock as in a setup clock, so
its completion and the store of a coefficient write come one clock later.

A register write takes place only if ``psel`` and ``penable`` are 1 in the clock that raises ``pready``.
A coefficient write is issued at the edge that ends the clock that decides it, unless the next clock is
the warning clock of either reset (section 3.1). Once issued, it is stored even if ``psel`` falls or the
transfer is aborted. Write strobes apply per byte to every register outside the coefficient window, and
COMMIT and the write-one-to-clear bits act only when ``pstrb[0]`` is 1 (bit 8 of ``IRQ_STATUS`` also
needs ``pstrb[1]``). A coefficient write needs all four strobes.

9.2 Shadowed configuration
--------------------------

Configuration registers are written to shadow copies in the APB domain. Reads return the shadow. A write
of 1 to ``COMMIT.commit`` copies every shadow into the active set in one clock. The active set changes at
the edge that ends the commit's access clock. Any shadow write that completes without error sets the
uncommitted flag (``SHADOW_STATE.uncommitted``), whatever its strobes, and a commit clears it. A commit
whose setup clock falls in the clock before the internal core reset asserts, or later, is refused with
PSLVERR.

9.3 Register map
----------------

Every register is 32 bits wide. Reserved bits read 0 and ignore writes. The domain column gives the reset
domain, and "core" marks a core-backed location.

=======  =============  ======  ======  ==============================================================
Offset   Name           Access  Domain  Fields (reset value)
=======  =============  ======  ======  ==============================================================
0x000    ID             RO      APB     [31:16] 0x4A4A, [15:8] version 0x01, [0] variant (1 = REACH)
0x004    CTRL           RW      shadow  [0] run, [1] trellis_en, [2] agc_en, [3] dc_en, [4] loc_ok (0),
                                        [5] auto (1), [6] timing_en (0), [7] five_level (0)
0x008    COMMIT         WO      core    [0] commit, [1] retrain, [2] clear, reads 0
0x00C    STATUS         RO      core    [0] loc_rcvr_ok, [1] rx_valid, [2] master, [3] link_enable,
                                        [4] cfg_hold
0x010    IRQ_STATUS     W1C     APB     [0] overload, [1] path_break, [2] link_up, [3] link_down,
                                        [4] startup_fail, [5] impulse, [6] propagation, [7]
                                        mse_alarm, [8] ovl_min (0)
0x014    IRQ_MASK       RW      APB     [8:0] (0)
0x018    SHADOW_STATE   RO      APB     [0] uncommitted
0x020    ALIGN          RW      shadow  [2:0] delay (0)
0x024    PAIR_MAP       RW      shadow  [1:0] phys_0, [3:2] phys_1, [5:4] phys_2, [7:6] phys_3,
                                        [11:8] invert_0..3 (0x0E4)
0x028    SKEW           RW      shadow  [2:0] pair 0, [6:4] pair 1, [10:8] pair 2, [14:12] pair 3 (0)
0x02C    PHASE_OVR      RW      shadow  [6:0] value, [8] enable (0)
0x030    GAIN_OVR       RW      shadow  [4:0], [12:8], [20:16], [28:24] codes of pairs 0..3,
                                        [31] enable (0x1010_1010)
0x034    FREEZE         RW      shadow  [0] FFE, [1] echo, [2] NEXT, [3] gain, [4] DFE, [5] DC (0)
0x038    AGC_CFG        RW      shadow  [9:0] target (72), [15:12] win_log2 (10), [23:16] hysteresis
                                        (8), [25:24] attack (2)
0x03C    OVL_CFG        RW      shadow  [15:0] thresh (4), [19:16] win_log2 (10)
0x040    DC_CFG         RW      shadow  [7:0] step (16)
0x044    ADAPT_CTRL     RW      shadow  [1:0] mode (2, decision), [2] data_mode (0), [4] FFE, [5] gain,
                                        [6] echo, [7] NEXT, [8] DFE class enables (0),
                                        [12] timing_hold (0), [14:13] timing_pair (0)
0x048    STEP_TIME      RW      shadow  [15:0] t1 (1024), [31:16] t2 (4096), units of 16 clocks
0x04C    STEP_FFE       RW      shadow  [3:0] stage 0, [7:4] stage 1, [11:8] stage 2, [15:12] data
                                        (0xDCA8)
0x050    STEP_GAIN      RW      shadow  Fields as STEP_FFE (0xCA86)
0x054    STEP_ECHO      RW      shadow  Fields as STEP_FFE (0xA743)
0x058    STEP_NEXT      RW      shadow  Fields as STEP_FFE (0xA865)
0x05C    STEP_DFE       RW      shadow  Fields as STEP_FFE (0xB975)
0x060    STEP_DC        RW      shadow  Fields as STEP_FFE (0)
0x064    LEAK           RW      shadow  [3:0] FFE, [7:4] gain, 0 for no leak, [19:16] dfe_offset (0xE),
                                        [20] dfe_leak_en (1)
0x080    OVL_FLAGS      RO      core    [3:0] last-window flag per pair
0x084    OVL_EVENTS     RO      core    [15:0] overload windows, saturating
0x088    GAIN_CODE      RO      core    [4:0], [12:8], [20:16], [28:24] live gain codes
0x08C    PHASE_CODE     RO      POR     [6:0] live phase code
0x090    PATH_BREAKS    RO      core    [15:0] decoder path breaks, saturating
0x094    ADAPT_STATUS   RO      core    [1:0] stage of the main count, 3 in data mode, [2] ref_locked
0x100    TIMING_CFG     RW      shadow  [3:0] kp_acq (9), [7:4] ki_acq (3), [11:8] kp_trk (7),
                                        [15:12] ki_trk (2), [23:16] rho (16), [31:24] gear_time (32)
0x104    SEQ_CFG        RW      shadow  [3:0] mse_win_log2 (10), [7:4] ovl_persist (3), [11:8]
                                        ovl_steps (4), [15:12] retrain_windows (4), [23:16]
                                        data_count (16), [24] map_ovr (0)
0x108    SEQ_TIMEOUT0   RW      shadow  [7:0] gain (32), [15:8] echo (255), [23:16] timing (128),
                                        [31:24] align (16)
0x10C    SEQ_TIMEOUT1   RW      shadow  [7:0] reference (224), [15:8] decision (128), [31:16] attempt
                                        (1920)
0x110    SEQ_DWELL      RW      shadow  [7:0] echo_dwell (112), [15:8] gain_settle (4), [23:16]
                                        ovl_settle (8), [31:24] holdoff (16)
0x114    SEQ_THRESH0    RW      shadow  [15:0] timing (1638), [31:16] reference (655)
0x118    SEQ_THRESH1    RW      shadow  [15:0] retrain (4096), [31:16] signal (1638)
0x11C    SEQ_AGC        RW      shadow  [9:0] master_target (16)
0x120    DESKEW_CFG     RW      shadow  [3:0] win_log2 (8), [15:8] min_corr (64)
0x124    MON_CFG        RW      shadow  [7:0] imp_level (48), [13:8] imp_count (8), [23:16]
                                        imp_length (96), [27:24] prop_run (8), [28] imp_en (1)
0x128    MON_THRESH     RW      shadow  [15:0] mse_alarm (2048)
0x12C    SEQ_FAREND     RW      shadow  [7:0] tx_wait (160), [27:16] presence (24)
0x130    BIN_THRESH0    RW      shadow  [7:0] thresh_0, [15:8] thresh_1, [23:16] thresh_2, [31:24]
                                        thresh_3
0x134    BIN_THRESH1    RW      shadow  [7:0] thresh_4, [15:8] thresh_5, [23:16] thresh_6, [26:24]
                                        force_bin, [28] force_en
0x140    SEQ_STATUS     RO      core    [2:0] phase, [3] loc_rcvr_ok, [4] fail, [11:8] fail_code,
                                        [23:16] attempts, [24] join, [25] tx_ready
0x144    SEQ_COUNT      RO      core    [15:0] failures, [31:16] retrains, saturating
0x148    LINK_TIME      RO      core    [31:0] clocks from leaving idle to the last link-up
0x14C    TIMING_STATUS  RO      core    [21:0] frequency integrator f, sign extended
0x150    MSE_01         RO      core    [15:0] pair 0, [31:16] pair 1
0x154    MSE_23         RO      core    [15:0] pair 2, [31:16] pair 3
0x158    DESKEW_MAP     RO      core    [11:0] applied map in the PAIR_MAP layout, [16] found,
                                        [19:18] reference pair
0x15C    DESKEW_SKEW    RO      core    [14:0] applied skews in the SKEW layout
0x160    MON_STATUS     RO      core    [0] impulse flag, [1] hold, [2] rearmed, [3] armed, [4] los,
                                        [11:8] mse_alarm per pair, [15:12] bad windows
0x164    MON_EVENTS     RO      core    [15:0] impulses, [31:16] propagation runs, saturating
0x168    MON_ALARMS     RO      core    [15:0] link fails, [31:16] MSE alarms, saturating
0x16C    BIN_STATUS     RO      core    [2:0], [6:4], [10:8], [14:12] bin of pairs 0..3 at the last load
0x170    LINE_LEVEL     RO      core    [7:0], [15:8], [23:16], [31:24] line levels L_p at the last load
0x174    OVL_MIN        RO      core    [15:0] minimum-gain overload events, saturating
0x178    CORR_01        RO      core    [15:0] corr_0, [31:16] corr_1, each signed
0x17C    CORR_23        RO      core    [15:0] corr_2, [31:16] corr_3, each signed
0x180    TIMING_CFG1    RW      shadow  [7:0] rho_trk (0)
0x184    SEARCH_CFG     RW      shadow  [2:0], [6:4], [10:8], [14:12] forced class of pairs 0..3 (0),
                                        [19:16] force_en per pair (0), [31:24] settle, units of 8
                                        clocks (8)
0x188    CLASS_STATUS   RO      core    [3:0], [7:4], [11:8], [15:12] entry of pairs 0..3 at the last
                                        load (0 to 7 class, 8 lock entry), [16] search running
=======  =============  ======  ======  ==============================================================

In automatic mode the sequencer replaces ``CTRL.run``, ``trellis_en``, ``five_level``, ``agc_en``,
``dc_en`` and ``loc_ok``, and ``ADAPT_CTRL.mode``, ``data_mode``, the class enables and ``timing_hold`` (section 12.1).
Written values are kept and read back, and they act again in test mode. ``COMMIT.retrain`` acts in
automatic mode only, in the clock after its access clock, and needs ``pstrb[0]``. Like a commit, it is
refused with PSLVERR while the core reset is due or asserted, and it is blocked while the APB reset is
due. ``COMMIT.clear`` follows the same rules in both modes. It clears every counter (``OVL_EVENTS``,
``PATH_BREAKS``, ``SEQ_COUNT``, ``OVL_MIN``, ``MON_EVENTS`` and ``MON_ALARMS``) at the edge that ends the
clock after its access clock, so a read whose setup clock directly follows the write still returns the
counts before the clear. A count taken at the same edge as the clear is kept, and its counter then reads
one. The retrain and clear requests are registered, because ``psel`` and ``penable`` of the access clock
decide whether the write takes place. ``OVL_EVENTS`` takes an overload window at the edge that ends clock c0 + k + 1 of its last sample k, one clock before the
event is raised. The counters of the sequencer take their events at the edge that ends the event clock
(section 12.6).
Each bit of one COMMIT write follows its own rule. A write of 7 therefore commits the shadows at the edge
that ends its access clock, and requests a retrain and clears the counters one clock later. The retrain
is decided on the mode held in that later clock, after the commit has taken effect, so a write that
clears ``CTRL.auto`` and requests a retrain stops the sequencer without a retrain. A retrain that the
write causes is counted in ``SEQ_COUNT.retrains`` after the clear. ``DESKEW_MAP.found`` is 1 once a valid search result
has been applied since the last map clear request of the sequencer (section 6.12), and ``COMMIT.clear``
leaves it unchanged. The step tables and leak fields are read by the engine as the active configuration,
so they change only with a commit. ``LEAK.FFE`` and ``LEAK.gain`` are the leak shifts of their classes,
and ``LEAK.dfe_offset`` is the signed offset of the tail leak from the DFE step shift, which acts while
``LEAK.dfe_leak_en`` is 1 (section 6.10). Bits [15:8] of ``LEAK`` are reserved, because the cancellers
never leak. The data-mode fields of ``STEP_FFE``, ``STEP_GAIN`` and ``STEP_DFE`` reset to 13, 12 and 11
and the tail leak to an offset of -2 (0xE) with the leak enabled. These defaults were set by the
floating-point study of the adaptive loop (``make ser-loop``). The FFE regressor is the residual w at
2^-4 ADC LSB, 16 times the ADC sample that the study's shifts of 4, 6, 8 and 9 were set for, so every
field of ``STEP_FFE`` is 4 larger, for the same step on the line. ``STEP_ECHO`` resets to 3, 4 and 7 in
training and 10 in data mode, and ``STEP_NEXT`` to 5, 6 and 8 in training and 10 in data mode, from the canceller study of the
quantized loop (``make ser-canceller``, section 10.9), with which the canceller noise costs 0.06 dB
(EDGE 100 m) and 0.14 dB (REACH 150 m) at the slicer in data mode. The training stages of
the other classes keep their values. The threshold fields thresh_i of
``BIN_THRESH0`` and ``BIN_THRESH1`` reset to ``jj_preset_pkg::PresetThresh[v][i]`` of the variant v
(section 12.5), and ``force_bin`` and ``force_en`` to 0.

A COMMIT write whose access clock is the warning clock of the APB reset (section 3.1) completes without
PSLVERR, because its response was decided in its setup clock, before the warning. None of its bits acts.
The shadows are not committed, no retrain is requested and every counter keeps its value. The write is
not repeated after the release, so software must write COMMIT again once the APB domain is out of reset.
The APB reset is also the master's reset, and a master in reset drops ``psel``, so the response is never
relied on. A PSLVERR here would need the APB reset one clock before its synchronizer gives the warning.

9.4 Coefficient window
----------------------

Coefficients are reached through a direct-mapped window from 0x8000 to 0xFFFF. The word index
w = paddr[14:2] selects class w[12:10], physical pair w[9:8] and tap w[7:0]. The window reads and
writes the used value u of section 6.10, never the guard bits. Reads return u sign extended (zero
extended for the slicer gain). The write data is a 32-bit two's complement value for signed classes and
an unsigned value for the slicer gain, and it must lie in the coefficient's range without truncation. A
write of w stores the held value C = w * 2^G, so it clears the guard bits. The widths below are those of
u, and the reset values are values of u with the guard bits clear.

=======  ============  ==============================  ==========  ===========  =================
Class    Filter        Tap field                       Width       Signed       Reset
=======  ============  ==============================  ==========  ===========  =================
0        FFE           0 to 15                         16          yes          tap 2: 8192
1        Slicer gain   0                               16          no           8192
2        Echo          0 to 127 (EDGE), 191 (REACH)    18          yes          0
3        NEXT          [7:6] path 0 to 2, [5:0] tap    18          yes          0
4        Tail DFE      1 to 16 (postcursor number)     14          yes          0
=======  ============  ==============================  ==========  ===========  =================

A coefficient write is in use from the clock after its first access clock. While the path runs, each
product uses the coefficient held in the clock in which the product is formed. The FFE products of s[k]
use the coefficients held in clock c0 + k + 4 and z[k] uses the slicer gain held in clock c0 + k + 6. In
the tail DFE each product f_i * b[m] uses f_i as held in clock c0 + m + 9, the clock in which b[m] is first
visible. Every tap of the replicas of sample k uses the canceller coefficients held in clock c0 + k - 1. An APB write to a coefficient
wins over a lane update of the same coefficient in the same clock, and the lane result is discarded.

9.5 Errors
----------

An access completes with PSLVERR and read data zero, and changes nothing, in each of these cases:

* an unmapped address, including a class, pair, path or tap outside the table above;
* a coefficient write whose value is outside the coefficient's range, or without all four strobes;
* a write to a read-only register;
* an access to a core-backed location while the internal core reset is asserted or about to assert.

A transfer waiting for a coefficient response when the core reset asserts completes with PSLVERR in the
first clock in which the internal core reset is asserted. Each coefficient request carries a tag, and a response is accepted only when its tag matches
the waiting transfer, so a response to an aborted transfer is never returned to a later one.

9.6 Interrupt
-------------

``irq`` is 1 one clock after any bit of ``IRQ_STATUS AND IRQ_MASK`` is 1. An event sets its status bit at
the edge that ends the clock in which it occurs. A write of 1 clears a status bit, but an event in the same
clock leaves it set.

9.7 Requests that meet
----------------------

The outcome of every pair of requests that can meet on one register or coefficient is listed below.

==================================================  ==============================================
Requests in the same clock                          Outcome
==================================================  ==============================================
Event and write-one-to-clear on one status bit      Bit stays set
APB write and lane update of one coefficient        APB value is stored, lane result discarded
Commit and core reset assertion                     Commit refused with PSLVERR, active set reset
Shadow write and APB reset                          Write lost, shadow reloaded at release
Core reset release and uncommitted shadows          Load skipped, cfg_hold set until commit
Gain override and AGC step                          Override wins
Overload attack and AGC level step                  Attack applies, level step skipped
Preset request and APB coefficient write            Preset value is stored, write completes
Preset request and lane update                      Preset value is stored
Preset request and entry load write                 Preset value is stored
Entry load write and APB write, same coefficient    Loaded value is stored, write completes
Entry load write and lane update                    Loaded value is stored
Gain override and sequencer gain-down request       Override wins
Counter clear and a count at the same edge          Counter reads 1
COMMIT write and APB reset warning clock            No PSLVERR, no bit acts, counters kept
Phase exit and phase timeout or attempt limit       Failure
Phase exit and far-end loss                         Failure with code 10
Far-end loss and phase timeout or attempt limit     Failure with the timeout's code
Retrain and far-end loss                            Failure with code 10
Phase exit and overload step                        Both, the gain-down applies in the next phase
Overload step and a move to hold-off or idle        No step, no gain-down
Minimum-gain overload and gain-step failure         Event and failure
==================================================  ==============================================

10 Cable Model and Testbench Analog Front End
=============================================

The testbench drives the receive DSP with ADC samples built from three kinds of
impulse response: the far-end channel of each pair, the echo of each pair's own
transmitter, and the near-end crosstalk (NEXT) from the three other
transmitters. Every response is the line voltage at the receive input for one
transmitted symbol unit, computed in the frequency domain and sampled 128 times
per 8 ns symbol, which is the resolution of the phase interpolator. The
responses are generated for 1 m, 50 m, 100 m and 150 m by the cable model in
``dv/model/jj_cable.py`` and are fully defined by the parameters below.

10.1 Cable
----------

The cable is a minimum-phase transfer whose magnitude follows the Category 5e
style insertion loss per 100 m,
IL(f) = 1.967 sqrt(f) + 0.023 f + 0.050 / sqrt(f) dB with f in MHz, scaled
linearly with length. The phase is the minimum phase of that magnitude (real
cepstrum over the full 0 to 8 GHz grid), and a pure propagation delay is added.
The cable parameters are listed in the following table.

=============================== ======================= ====================================
Parameter                       Value                   Note
=============================== ======================= ====================================
Insertion loss coefficients     1.967, 0.023, 0.050     per 100 m, f in MHz
Loss below 1 MHz                IL(1 MHz)               formula held constant
Propagation delay               5.0 ns/m
Frequency grid                  2^19 points             16 GHz sampling, 4096 symbols
Band limit of responses         2 GHz                   spectrum set to zero above
=============================== ======================= ====================================

10.2 Transmitter and Receive Filters
------------------------------------

The far-end and local transmitters are identical. A DAC holds each symbol for
one period and a two-tap shaping filter is applied at the symbol rate. The
receive path has a first-order transformer high-pass and a third-order
Butterworth anti-alias low-pass, which apply to far-end, echo and NEXT alike.
The values are given in the following table.

=============================== ================== ====================================
Parameter                       Value              Note
=============================== ================== ====================================
Line level                      0.5 V per unit     symbol +2 launches 1.0 V
Transmit shaping                0.75 + 0.25 z^-1   symbol-spaced
DAC pulse                       rectangular, 8 ns
Transformer high-pass           50 kHz             first order
Anti-alias low-pass             80 MHz             third-order Butterworth
=============================== ================== ====================================

Note that the transformer high-pass leaves a baseline-wander tail of several
thousand symbols. About 0.2 % of the far-end energy at 1 m and about 1 % at
150 m lie past the 64-tap far-end file, so the testbench sees that tail only
through the 256-tap echo and NEXT files. The floating-point SER study leaves
the high-pass out, which stands for an ideal baseline-wander restore.

10.3 Echo
---------

The echo of a pair is the sum of a flat hybrid residual, structural return
loss along the cable, and the reflection at the far-end termination. Structural
return loss is modeled as reflection points every 0.5 m with Gaussian
coefficients, each shaped by a first-order high-pass and seen through the round
trip of cable to its position. The coefficient spread is set so that a 100 m
cable has 20 dB return loss at 100 MHz (power average). Each pair has its own
realisation. The echo parameters are listed in the following table.

=============================== ================== ====================================
Parameter                       Value              Note
=============================== ================== ====================================
Hybrid residual                 0.35               of the launched signal, flat
Structural return loss          20 dB at 100 MHz   100 m cable, expected value
Reflection point spacing        0.5 m
Reflection shaping              30 MHz             first-order high-pass
Far-end termination reflection  0.05               through 2L of cable
Random seed                     2000 + 16 L + p    L in m, receive pair p
=============================== ================== ====================================

10.4 NEXT
---------

NEXT is modeled as coupling points every 0.5 m along the cable, each a
differentiator with a Gaussian coefficient seen through the round trip of
cable to its position, plus one near-end connector term. Because the loss of
distant points rises with frequency, the sum falls at about 15 dB per decade.
Receive pair p has three NEXT paths q = 0, 1, 2, driven by transmit pair
(p + 1 + q) mod 4, and every one of the twelve paths has its own realisation.
The NEXT parameters are listed in the following table.

=============================== ======================= ====================================
Parameter                       Value                   Note
=============================== ======================= ====================================
NEXT loss                       35 dB at 100 MHz        100 m cable, expected value
Coupling point spacing          0.5 m                   coefficient spread per meter fixed
Connector NEXT                  50 dB at 100 MHz        20 dB per decade
Random seed                     1000 + 64 L + 4 p + q   L in m, receive pair p, path q
=============================== ======================= ====================================

10.5 Testbench Analog Front End
-------------------------------

The PGA scales the line voltage and the ADC rounds and clips it. The PGA law
is chosen so that the far-end signal plus the hybrid residual of a 100 m cable
fits the ADC near the middle of the code range, while a 1 m cable saturates
the ADC slightly at the lowest gain codes. The front-end values are given in
the following table.

=============================== ================== ====================================
Parameter                       Value              Note
=============================== ================== ====================================
PGA gain                        -3.0 + 0.25 c dB   5-bit code c = 0..31
ADC resolution                  10 bits            codes -512..511
ADC full scale                  +-1.0 V            at the ADC input, after the PGA
ADC conversion                  round, then clip   LSB = 1/512 V
=============================== ================== ====================================

10.6 File Formats
-----------------

``python3 dv/model/jj_cable.py --length L --out DIR`` writes the files listed
in the following table. Every coefficient file has two comment lines starting
with ``//`` and then 128 rows, one per phase 0 to 127, of space-separated
32-bit two's complement words in hexadecimal, so ``$readmemh`` loads it into a
flat array with index phase * taps + tap. A coefficient is the response in
volts per symbol unit multiplied by 2^20. Tap m of phase k is the response at
time (start + m) * 8 ns + k * 62.5 ps after the start of the transmitted
symbol, so the sample at symbol n is sum over m of coefficient[k][m] times
symbol[n - start - m].

=============================== ======== ==========================================
File                            Taps     Content
=============================== ======== ==========================================
``far.hex``                     64       far-end channel, shared by the four pairs
``echo_p<p>.hex``               256      echo of receive pair p, start 0
``next_p<p>_q<q>.hex``          256      NEXT into pair p from pair (p + 1 + q) mod 4
``cable.txt``                   -        key and integer value per line
=============================== ======== ==========================================

The keys of ``cable.txt`` are ``length_m``, ``phases``, ``scale_bits``,
``far_taps``, ``far_start`` (the start of the far-end file in symbols, which
holds the propagation delay), ``echo_taps``, ``next_taps``,
``tx_volts_x1000``, ``adc_bits``, ``adc_full_scale_mv``,
``pga_gain_at_zero_cdb`` and ``pga_step_cdb`` (gains in hundredths of a dB).
Pair skew is not part of the files and is added by the testbench.

10.7 SNR Definition
-------------------

SNR is the far-end signal power at the ADC input over the noise power. The
signal power is the mean square of the noise-free far-end ADC input, averaged
over all 128 sampling phases, with symbols of mean square 11/6 from the
trellis transmitter. The noise is white Gaussian noise added to every
symbol-rate ADC sample. Echo, NEXT and quantization are not part of this
definition.

10.8 Cable-Length Preset Table
------------------------------

The package ``jj_preset_pkg`` holds the entries that the pairs load at the move into the timing phase and
during the phase-class search (section 12.5). It is generated from the cable model of this section and
the number formats of section 4 by ``python3 dv/model/jj_preset_gen.py``, which also checks the committed
package (``--check``). Each variant has eight cable-length bins, and each bin has nine entries. Entries 0
to 7 are the phase classes 0 to 7, and entry 8 (``LockEntry``) is the bin's lock entry. An entry holds the
16 FFE taps of section 6.2 with the cursor on tap 2, the 16 postcursors of the tail DFE (section 6.5) and
the slicer gain. The loaded slicer gain is ``min(65535, rnd_15(PresetGain[v][b][e] *
PresetCodeScale[code]))``, where code is the pair's gain code, so the gain follows the PGA law of section
10.5 and the entry is independent of the code. The first index of every array is the variant (0 EDGE,
1 REACH). The constants are listed in the following table.

===================  ===========================  ==========================  ================================
Constant             Shape                        Format                      Content
===================  ===========================  ==========================  ================================
``PresetFfe``        [2][NumBins][9][16]          ffe_coef_w, ffe_coef_frac   tap i at index i, tap 2 = 8192
``PresetDfe``        [2][NumBins][9][16]          dfe_coef_w, dfe_coef_frac   postcursor n at index n - 1
``PresetGain``       [2][NumBins][9]              gain_w, unsigned            slicer gain at gain code 16
``PresetCodeScale``  [32]                         16 bits unsigned, 2^-15     rnd(2^15 x 10^(-(code - 16) / 80))
``PresetThresh``     [2][NumBins-1]               8 bits unsigned             default bin thresholds, line level
``NumClasses``       8                            int                         phase classes per bin
``PresetEntries``    9                            int                         entries per bin
``LockEntry``        8                            int                         index of the lock entry
===================  ===========================  ==========================  ================================

The three entry arrays hold 71,424 bits. The taps and postcursors are in the used bits of their
coefficients, and a load clears the guard bits below them.

**Signal model.** The FFE acts on the residual w of section 6.2 at ADC scale. The generator models it as
the far-end signal of sections 10.1 and 10.2 without the transformer high-pass, which the DC restore stands
for, plus white noise at 30 dB SNR (section 10.7, the SNR of the link-up runs) and the residual of the
cancellers, white at the sum point. Every logical pair trains three-level with mean square 0.5 (section
8.3), and the local training that drives the residual has the same mean square.

The master searches its classes in the timing phase with its cancellers frozen at the far-end detection
(section 12.1), after they have trained to their floor in the echo phase. The floor in the span is taken
33.8 dB (EDGE) and 29.8 dB (REACH) below the far-end cursor (``MASTER_FLOOR_DB``, the training-mode floor
at 100 m and 150 m that ``make ser-floor`` measures within the default dwell, section 10.9), plus the echo
and NEXT past the canceller span, 28.9 dB (EDGE) and 27.7 dB (REACH) below the far-end peak at 100 m and
150 m in the cable model, held at the ADC for every length. ``--report --floor EDGE,REACH``
runs the decision check on another floor without changing the design. The slave is silent until its echo
phase, so its search sees no residual of its own.

**Lengths of a bin.** The bin is read from the mean of four estimator windows (section 12.5). That mean
reads the line level of a pair up to 3 codes below and 2 codes above its level (``mean_line_levels``,
64 windows of the training at 10 to 160 m, three phases, every logical pair). With the phase dependence
of the level, a bin can be read at the lengths in the following table, on either end at any phase. Both
the entry design and the decision check of a bin take every length of its range (``SELECTING_RANGE``,
checked against the bin rule by the test of the generator).

=======  ======  ======  ======  ======  =======  =======  =======  =======
Bin      0       1       2       3       4        5        6        7
=======  ======  ======  ======  ======  =======  =======  =======  =======
Lengths  1-34 m  2-52 m  24-72   46-90   66-114   90-132   108-156  130-160
=======  ======  ======  ======  ======  =======  =======  =======  =======

**Phase classes.** Phase is counted in steps of 1/128 symbol past the peak of the far-end pulse of the
length. Class c of a bin is designed at origin + 16c + 8, the centre of its eighth of a symbol, and its
cursor is the sample of the arrival phase inside the symbol that starts at the origin, on FFE tap 2 in
every class. A class sees an arrival phase at the sample nearest its centre, so the classes of one bin
cover one symbol of sampling phase from the origin, and a sampling phase that passes the end of class 7
wraps to class 0 with its cursor one sample later. The origin of each bin is chosen from -192 to +64 in
steps of 8 as the one at which the best class, at the worst arrival phase (steps of 4) and length (steps
of 4 m) of the bin, has the smallest slicer error with correct feedback. Only origins at which every class
has an FFE with a DC gain and a real part of at least 0.1 (both over c_2, see the checks below) and no tap
of 3.99 or more over c_2 are taken. The origins from ``--report`` are listed in the following table.

=======  ======  ======  ======  ======  ======  ======  ======  ======
Variant  Bin 0   Bin 1   Bin 2   Bin 3   Bin 4   Bin 5   Bin 6   Bin 7
=======  ======  ======  ======  ======  ======  ======  ======  ======
EDGE     -88     -88     -80     -96     -96     -104    -120    -144
REACH    -80     -72     -80     -80     -88     -112    -120    -144
=======  ======  ======  ======  ======  ======  ======  ======  ======

**Entry design.** Every entry is the MMSE design of the hybrid, shared by the lengths of its bin (2 m
steps). The cost per length and phase is

* ``Es * (sum of e_n^2 outside n = 1..16) + Es * (sum of (c_n - f_n)^2 for n = 1..16) + w * Es * (sum of c_n^2 for n = P+1..16) + w_1 * Es * c_1^2 + N0 * (sum of FFE taps^2)``

where c is the combined response with the cursor target c_0 = 1, e_n is c_n minus that target, f_n are
the postcursors, Es = 0.5, N0 the noise of the design SNR plus the master's residual above, and P the
number of postcursors inside the decoder (1 for EDGE, 2 for REACH). The tail weight w is 0.2 for both
variants (``TAIL_WEIGHT``). The term w_1 charges the equalized first postcursor against the cursor, so
that the FFE keeps c_1, and with it f_1, small and a slicer error spreads little into the next
decisions. w_1 is 0.5 (``FIRST_POST_WEIGHT``), or a quarter of it, or 0, the first of these at which the
FFE meets the margins below. A class entry sums the cost over the lengths and over the phases centre - 8,
centre and centre + 7, and the lock entry over the lengths at its own phase. The FFE is then scaled to
c_2 = 1.0, the gain puts the mean cursor over the lengths at 1.0, and the postcursors follow that gain.
Taps are rounded to 2^-13, postcursors to 2^-11 and the gain to its LSB.

**Lock entry.** The Mueller-Muller detector of section 6.11 has the mean h_1 - f_1 - h_-1 at the slicer
input, with rho = 0 in the tracking gear. The lock entry adds ``10^4 * Es * c_-1^2 + W * Es * (c_1 -
f_1)^2`` to the cost of each length, so that h_-1 and h_1 - f_1 are both zero at the lock phase at every
length of the bin, and the loop settles there with the entry frozen and again once the reference trains
f_1. W is the first of 1000, 100 and 0 that leaves a phase with a healthy FFE. The lock phase is found by
designing the lock entry at every phase from -128 to +128, first in steps of 8 and then in steps of 1
within 7 of the best coarse phase, and keeping the phase with the smallest worst slicer error over the
bin's lengths among those whose FFE meets the margins above. The lock phases from ``--report`` are listed
in the following table, in the same units as the origins.

=======  ======  ======  ======  ======  ======  ======  ======  ======
Variant  Bin 0   Bin 1   Bin 2   Bin 3   Bin 4   Bin 5   Bin 6   Bin 7
=======  ======  ======  ======  ======  ======  ======  ======  ======
EDGE     -55     -60     -53     -56     -61     -120    -118    -130
REACH    -25     -58     -53     -56     -61     -112    -118    -131
=======  ======  ======  ======  ======  ======  ======  ======  ======

The lock point is where h_1 - f_1 - h_-1 falls through zero as the phase increases, found at the lengths of
the bin in 4 m steps within a symbol of the lock phase. ``--report`` lists it per length with the entry
frozen and with f_1 trained. The frozen lock point stays within 8 steps of the lock phase at every length
of bins 0 to 4, and the lock point with f_1 trained at every length of bins 0 to 3. Over the lengths that
can select bins 5 to 7 one entry cannot hold h_1 - f_1 at zero with a healthy FFE, so the frozen loop
settles further away or finds no stable point at some lengths, and with f_1 trained bins 4 to 7 miss the
8 steps (``tests/test_preset_gen.py``, expected failures).

**Checks.** ``--check`` compares the committed package with a fresh generation and checks every FFE entry.
``--report`` adds the lock points and the decision check. The FFE checks are listed in the following table.

============================================  ==========================================  ===========
Check                                         Rule                                        Command
============================================  ==========================================  ===========
DC gain                                       sum of the taps over c_2 above 0            ``--check``
Real part referred to the cursor delay        ``Re(sum of c_i exp(-j w (i - 2))) / c_2``  ``--check``
                                              above 0 for w from 0 to pi
Range                                         no tap, postcursor or gain clipped          ``--check``
Decision errors of the chosen class           at most 1e-2, see below                     ``--report``
Lock point                                    within 8 steps of the lock phase            ``--report``
============================================  ==========================================  ===========

The smallest DC gain and real part over c_2 are 0.133 (EDGE) and 0.100 (REACH), both at class 7 of bin
7. The largest tap is 2.53 times c_2 (REACH bin 5). The real part does not depend on the phase, so every phase of an entry's span meets it.

The decision check follows the search of section 12.5. At every arrival phase of the symbol in steps of 2,
at the lengths of the bin's range in 4 m steps and on logical pairs 0 to 3, every class runs frozen at the
phase nearest its centre on the far end's training (4,096 symbols per case after 256, noise seed 5), in
slicer mode with three-level decisions fed back through all 16 postcursors, so an error propagates. The
class with the smallest mean square of d - b (the estimator's error in the timing phase, against the
slicer's own decisions) is chosen, the lower class on a tie, and its error rate against the sent symbols
is the figure of that point. A decided stream that is one symbol early or late counts at that alignment,
because the deskew search absorbs it like the class wrap. The lock entry runs at the point where the
frozen loop settles on it. The taps, postcursors and gain are the table's integers, and the rest is
floating point without ADC rounding. ``--report`` lists the chosen class at every arrival phase, length
and pair. The worst figures per bin from ``--report`` are listed in the following table. Chosen is the
rule, and true takes the class with the smallest error against the sent symbols in place of the search's
choice. Above counts the points (arrival phase and length) where the chosen class exceeds 1e-2 on some
pair, out of all points of the bin.

The run of every bin on this table was not completed in this round. EDGE bin 0 gives 1.1e-01 (master,
class 0 at arrival -74, 34 m, 50 of 640 points above) and 9.7e-02 (slave, 47 points above), with the
true class at 1.1e-01 and 1.0e-01 and the lock entry at 0. The first design attempt, with the same
criterion on origins that differ by up to 24 steps, gave on the master's floor a chosen class at 1.1e-01
(EDGE bin 0) and 3.6e-01 to 4.0e-01 in every other bin, the true class at 9.7e-02 to 2.1e-01, and the
lock entry within the limit in bins 0 to 4 (up to 9.0e-03 in EDGE bin 4) and above it from bin 5 on. A
second attempt with three rounds of reweighting toward the worst point changed none of these by more
than a few points.

The rule is not met in any bin. Two causes are visible in the table.

* The lengths that can select a bin span 33 to 50 m, and one frozen entry cannot follow the cursor and
  postcursors over that span. At the ends of the range the best class (column true) leaves a slicer
  error of 0.05 to 0.1 with correct feedback, and its cursor is off by up to 20 % (1.21 at 8 m in EDGE
  bin 1, against 1.0 at the mean of the range).
* The search takes a class whose centre lies about half a symbol from the arrival. Its cursor is split
  over two samples (0.62 and 0.67 at 8 m in EDGE bin 1), so its decisions land near the three levels and
  its d - b falls below that of the right class with its cursor error, while about 40 % of its decisions
  are wrong. It also gives 39 % zero decisions against the 50 % that every training pair carries.

``dv/tests/test_preset_gen.py`` checks the chosen class and the lock entry of every bin on both residuals
and the lock points, and lists every bin that misses its limit as an expected failure.

**Thresholds and expected bins.** The level is taken as the estimator computes it (section 6.13) with d =
2x at the reset gain and the flat FFE, so the mean level of the far end is 4 E[x^2], limited to 65535. The
generator applies the rule of section 12.5. Each logical pair has its own gain code and line level, every
pair with mean square 0.5, and the second smallest of the four line levels picks the bin. A threshold is
that shared level at its length with every pair at gain code 16, averaged over the phases.

The level reaches its limit when the line level is 223 - g or more, with g the pair's gain code. The
strongest far end (1 m) gives the mean line level 213, so the mean shared level stays below the limit at
codes of 9 or below. The defaults give codes of 8 or below on cables up to 25 m (table below).

One estimator window of 1024 clocks reads the line level of a pair up to 5 codes below and 5 codes above
its mean, and the mean of four consecutive windows up to 3 codes below and 2 codes above (64 windows of the
training at 10, 25, 50, 75, 100, 125, 150 and 160 m, three phases and every logical pair). The second
smallest of four values rises and falls with each of them, so the shared level stays in the same range.
A bin test therefore accepts every bin that a shared level in that range gives, at any sampling phase
when the phase is not known. The generator provides ``expected_bin(length, role, code, phase,
logical_pair)`` and ``acceptable_bins`` with the same arguments. With logical_pair None they apply the
one-bin rule, and code can then hold the four codes of logical pairs 0 to 3. ``--bins`` prints the table
below. The AGC defaults (slave target 72, master target 16) stay, because the master's largest target
within the 1 m overload headroom is 17 with the three-level training (``--agc``).

The expected line levels and bins are listed in the following table, with the mean level over the
phases, the far end alone on the master and no noise. The gain codes are those that the register
defaults give in the generator's own AGC model (slave on the far end, master on its echo and NEXT,
phase 0), for logical pair 0 and for logical pairs 1 to 3. The line column gives the shared level, and
the window columns the bins that the mean of four windows can give.

========  ==========  ==========  ==========  ===========  ==========  ==========
Length    Slave       Slave line  Slave bin   Master       Master      Master bin
          codes                   (window)    codes        line        (window)
========  ==========  ==========  ==========  ===========  ==========  ==========
1 m       2, 1        213         0 (0)       0, 0         213         0 (0)
10 m      8, 6        210         0 (0-1)     0, 0         210         0 (0-1)
25 m      8, 7        204         1 (0-2)     0, 0         205         1 (0-2)
50 m      16, 16      197         2 (1-3)     0, 0         197         2 (1-3)
75 m      18, 16      190         3 (3-4)     0, 0         190         3 (3-4)
100 m     24, 22      184         4 (4-5)     0, 0         184         4 (4-5)
125 m     30, 27      178         6 (5-6)     0, 0         178         6 (5-6)
150 m     31, 31      172         7 (6-7)     0, 0         172         7 (6-7)
160 m     31, 31      170         7 (7)       0, 0         170         7 (7)
========  ==========  ==========  ==========  ===========  ==========  ==========

10.9 Equalizer Study
--------------------

The hybrid receiver is sized by a floating-point study on the far-end channel of sections 10.1 and 10.2
without the transformer high-pass, at the SNR of section 10.7. Every pair sees the same channel and the
same white noise level. No word is rounded or saturated, echo and NEXT are absent, and the FFE of every
point is designed at that point's own SNR. ``make ser`` runs the study (``dv/model/jj_ser_study.py``).

**Reference decoder.** The reference is built as per-survivor processing on the eight-state trellis of
section 6. Every state keeps its own survivor, and the 1D metric of each branch subtracts all 16
postcursors from the FFE output with that survivor's own symbols before it slices to the nearest A and B
point. It is not the maximum-likelihood detector of the full ISI trellis, which would need 8 x 5^64
states. The FFE has 16 taps and is the unbiased MMSE design with every postcursor free. The sampling
phase (1/128 symbol) and the cursor tap (1 to 4) are those of the highest MMSE-DFE SNR over three
symbols of cursor time. The decision is the depth-D entry of the survivor with the smallest path metric.
The survivor depth is set by a sweep on seed 1, listed in the following table (``make ser-depth``).

=====  ====================  ====================
D      EDGE 100 m (dB)       REACH 150 m (dB)
=====  ====================  ====================
16     20.51                 23.69
24     20.51                 23.69
32     20.51                 23.69
48     20.51                 23.69
64     20.51                 23.69
=====  ====================  ====================

The figures are the SNR at SER 1e-4, measured on the same batches of data and noise at every depth. The
bracketing points hold 47 and 37 events (EDGE) and 34 and 32 events (REACH), and their error counts differ
between depths by at most a few symbols in several hundred. The reference uses D = 32, past which a longer
survivor gains less than 0.01 dB.

**Hybrid.** The hybrid keeps postcursors 1 to P in its trellis (P = 1 for EDGE, 2 for REACH) with the
survivor depth of its variant (16 and 24), and cancels postcursors P + 1 to 16 before the decoder. Its FFE
has 16 taps with the cursor on tap 2 and minimizes

* ``Es * (sum of c_n^2 outside n = 0..16) + w * Es * (sum of c_n^2 for n = P+1..16) + N0 * (sum of FFE taps^2)``

where c is the combined response with c_0 = 1, Es = 11/6 and N0 the noise variance. The tail weight w
trades the tail that the DFE must cancel against the noise that the FFE gains by suppressing it, and w = 0
is the plain MMSE-DFE design. Every pair samples at the same phase, and only the timing pair (pair 0)
holds its precursor taps. The rows of the study vary four settings.

* Sampling phase. The best phase has the highest MMSE-DFE SNR with the cursor on tap 2 and no FFE tap
  above four times the cursor tap. The raw-precursor point is the latest phase before the pulse peak at
  which the raw pulse's first precursor is below 1e-3 of its cursor, where a Mueller-Muller loop with
  zero bias settles when the precursor taps are zero. The lock-entry point is where the same loop
  settles with the precursor taps of the lock entry, which is the design with c_-1 = 0 at the best phase
  and the SNR of the point.
  At every phase the other taps take their MMSE values with the held ratios, and the loop settles where
  the equalized first precursor crosses zero.
* Precursor hold of the timing pair. Taps 0 and 1 are zero, fixed to the cursor tap in the ratios of the
  lock entry, or free.
* Tail weight. The design weight is 0.4 (EDGE) and 0.05 (REACH), the weight of the earlier design, the
  smaller one 0.1 and 0.02, and none is w = 0.
* Tail feed. The tail is cancelled with the tail DFE's five-level slicer decisions, with the symbols of
  the survivor that has the smallest path metric after step k - L, or with the sent symbols. A lag L of
  1 is the least delay that any pipeline can reach. A lag of P + 1 (2 for EDGE, 3 for REACH) leaves the
  metric precompute in place, since the newest entry of that survivor is then the first tail symbol.
  EDGE has no lag 3, because the best survivor after step k - 3 does not yet hold symbol k - 2.

The phases of the study are listed in the following table, as cursor times in 1/128 symbol from the first
tap of the far-end channel file, with the cursor on FFE tap 2 (``make ser-depth``). They are the same at both SNRs of the report.

=======  =============  ==========  ====  ==========================
Variant  Raw precursor  Lock entry  Best  Lock entry, taps 0 and 1
=======  =============  ==========  ====  ==========================
EDGE     360            418         418   0.0037, -0.1045 (20.5 dB)
REACH    284            367         367   0.0098, -0.1500 (23.75 dB)
=======  =============  ==========  ====  ==========================

The tap values are ratios to the cursor tap at the design weight. The lock-entry point equals the best phase
to the step, because the taps after the cursor tap reach the first precursor only through the channel's
second and earlier precursors, which are near zero. With the precursor taps at zero the equalized first
precursor has no zero crossing and fades out at the raw-precursor point, 58 (EDGE) and 83 (REACH) steps
before the best phase. The reference samples at phase 33 or 34 (EDGE) and 111 (REACH), and the best phase
of the hybrid is 34 and 111.

**Points and events.** A batch holds 64 independent streams of 16,384 quartets, of which the first 256 and
the last D are not counted. The SNR grid has steps of 0.25 dB. A walk on single batches finds the two grid
points that bracket SER 1e-4, and both of them then run until they hold at least 10^6 counted quartets and
30 error events, or 24 batches. An error event is a run of erroneous quartets in which every gap between
two of them is shorter than the decoder's survivor depth D. SER counts 1D symbols, and the SNR at 1e-4 is
interpolated in log SER between the two bracketing points. Seeds select the data and the noise.

**Loss table.** The loss of the hybrid to the reference of the same seed is listed in the following table.
Every row is measured by ``make ser-table``. The first row gives the reference's own SNR at 1e-4, and every
other row the mean loss over the seeds of the row. The slowest rows, the raw-precursor point and REACH
without a weight and with a slicer-fed tail, run on seed 1 only, and the seeds column gives EDGE and REACH
apart where they differ. The events columns give the smallest event count of the bracketing points over
those seeds. A count below 30 marks a point that stopped at 24 batches (about
25 M quartets). Phases that share a line give the same cursor time and design, and so the same batches.

===================  ==========  =======  ==============  =======  ======  ========  ======  =========
Phase                Hold        Weight   Tail feed       EDGE dB  Events  REACH dB  Events  Seeds
===================  ==========  =======  ==============  =======  ======  ========  ======  =========
own best             -           -        in trellis      20.48    31      23.80     31      1,2,3
raw precursor        free        design   slicer          5.31     30      6.21      15      1
lock entry and best  free        design   slicer          0.57     43      0.62      31      1,2,3
best                 at zero     design   slicer          1.04     32      1.73      30      1,2,3
best and lock entry  lock entry  design   slicer          0.55     30      0.65      31      1,2,3
best                 free        design   survivor 1      0.54     44      0.65      30      1,2,3
best                 free        design   survivor P + 1  0.54     43      0.60      30      1,2,3
best                 free        design   sent            0.53     42      0.57      30      1,2,3
best                 free        smaller  slicer          0.59     41      0.60      30      1,2,3
best                 free        smaller  survivor 1      0.51     36      0.56      31      1,2,3
best                 free        smaller  survivor P + 1  0.53     37      0.58      31      1,2,3
best                 free        smaller  sent            0.49     31      0.52      30      1,2,3
best                 free        none     slicer          2.32     32      3.14      30      1,2,3 / 1
best                 free        none     survivor 1      1.56     31      1.10      30      1,2,3
best                 free        none     survivor P + 1  1.96     30      2.17      26      1,2,3
best                 free        none     sent            0.42     30      0.73      17      1,2,3
===================  ==========  =======  ==============  =======  ======  ========  ======  =========

The rows split the loss as follows. The sampling phase is by far the largest part. At the raw-precursor
point the hybrid loses 5.31 dB (EDGE) and 6.21 dB (REACH), and the lock entry removes all of it, since its
point is the best phase. The hold of the timing pair's precursor taps at zero costs 0.47 dB (EDGE) and
1.11 dB (REACH) at the best phase. Held at the lock entry's ratios it costs at most 0.03 dB, so the link
phase with the lock entry loses the same as the best phase without a hold. The tail weight matters only
against none. Without a weight a slicer-fed tail loses 2.32 dB (EDGE) and 3.14 dB (REACH) to error
propagation and a survivor-fed tail still 1.1 to 2.2 dB. With a slicer-fed tail the design and the smaller
weight lie within 0.02 dB of each other. The tail feed matters little once the tail is weighted. The sent
symbols gain 0.04 to 0.10 dB over the slicer, and the survivor feed between -0.03 and +0.08 dB at either
lag.

What remains is the structure. With the sent symbols as feed the REACH hybrid still loses 0.52 to
0.73 dB, and most without a weight. The reference's metric collects the energy of all 16 postcursors,
while the hybrid's collects that of the cursor and P postcursors. With w = 0 the tail that is cancelled
holds energy 2.2 dB below the cursor on REACH (3.8 dB on EDGE), and that energy is lost to the decoder.
With a weight the FFE suppresses the tail instead, and its MMSE-DFE SNR falls by 0.35 dB (REACH,
w = 0.05) and 0.5 dB (EDGE, w = 0.1 to 0.4). The REACH reference varies by 0.20 dB between seeds and the
hybrid rows by 0.05 to 0.17 dB, so much of the spread of the REACH losses comes from the reference.

**Design.** EDGE meets its 1.0 dB target and the design goal of 0.7 dB at the link phase with the lock
entry and the design weight of 0.4, with a mean loss of 0.55 dB over seeds 1 to 3 (0.45 to 0.66 dB). REACH
misses both its 0.5 dB target and the design goal of 0.35 dB. At the link phase with the lock entry,
the design weight and a slicer-fed tail it loses 0.65 dB (0.50 to 0.87 dB). No row within the required
structure (two decoder postcursors, survivor depth 24, two FFE precursors, 16 FFE taps) reaches 0.5 dB on
the mean of three seeds, and the sent-symbol bound, which no tail feed can beat, loses 0.52 dB or more at
every weight. Moving the lock entry's design phase does not help either. ``make ser-scan`` designs the lock
entry 16 and 32 steps before and after the best phase, with weights 0.02, 0.05 and 0.1 and the slicer and
sent-symbol feeds. At 24.25 dB (seed 1, two batches each) every offset raises the SER by a factor of 1.1
to 24 over the best phase. The table is therefore the evidence that the REACH target cannot be met in
floating point within the required structure, and the target stands.

The design keeps the lock entry at the best phase, a slicer-fed tail and tail weights of 0.4 (EDGE) and
0.05 (REACH) for the preset table. With a slicer-fed tail the loss moves by 0.02 dB between the two
weights of the table on either variant, and the scan puts a weight of 0.1 within 7 % of 0.05 in REACH SER
at the best phase. A survivor-fed tail is not recommended, because at lag P + 1, the
lag that the metric precompute allows, it gains at most 0.06 dB over the slicer.

The widths of section 4 hold at these designs. The check refers the FFE to a cursor tap of 1.0 and the
ADC input to the PGA code at which the far end's worst pattern fits 7/8 of full scale, at the link phase
with the lock entry at 20.5 dB (EDGE) and 23.75 dB (REACH). It is listed in the following table
(``make ser-depth``).

=====================================  =========  =========  ==========
Word                                   EDGE       REACH      Limit
=====================================  =========  =========  ==========
PGA code, far end alone                14         18         31
ADC peak, worst pattern (ADC LSB)      436        438        511
Largest FFE tap over the cursor tap    1.00       1.00       4
Sum point peak (ADC LSB)               200        194        2048
Slicer gain g                          9,474      16,014     65,535
Largest DFE postcursor (symbol)        0.67       1.12       4
z, y, d noise-free peak (symbol)       3.5        5.8        16
=====================================  =========  =========  ==========

**Earlier designs.** ``make ser-loop`` and ``make ser-fixed`` still run at the earlier link phase, which
``make ser-held`` measures. That phase holds the timing pair's precursor taps at zero and samples at the
best phase for that pair. There the designed hybrid needs 21.51 dB (EDGE) and 25.25 dB (REACH) on seed 1,
and without the hold 21.01 and 24.49 dB, and the adaptive-loop figures below are compared with those sets.

**Adaptive loop.** ``make ser-loop`` runs a floating-point model of the lanes of section 6.10: sign-error
LMS, quarter slots, a refresh every 4 clocks in training and every 16 in data mode, an error age of 10,
the step schedule, a leak of the tail taps only with a leak shift equal to the DFE step shift plus an
offset, no leak in the other classes, and a gain update of 2^(9 - S) times sgn(e) sgn(target). No word is
rounded, so the leak drains both signs alike, as the guard bits and symmetric rounding of the lanes
intend. Each pair adapts from a flat FFE, a gain that puts the cursor at slicer level and the channel's own
postcursors in the DFE, through 32,768 clocks of decision mode on the training signal, 81,920 clocks of
reference mode and 262,144 clocks of data mode on coded data, with noise seed 101 at the SNR of the point.
The adapted set is then frozen and counted like a designed one.

The tail leak sets the balance between the tail that the DFE cancels and the tail that the FFE must
suppress, and so acts as a tail weight. The following table gives the tail energy of the combined
response (postcursors P + 1 to 16, relative to the cursor, mean of pairs 1 to 3) of adapted sets with the
data-mode shifts FFE 9 and DFE 11, and the designed weight that gives the same tail energy.

==================  ========  =============  ========  =============
Setting             EDGE dB   EDGE weight    REACH dB  REACH weight
==================  ========  =============  ========  =============
Offset -3           -33.1     0.3            -30.6     0.18
Offset -2           -31.6     0.25           -30.0     0.17
Offset -1           -29.4     0.2            -28.6     0.13
Offset 0            -26.5     0.13           -26.2     0.09
Offset +1           -23.5     0.08           -23.4     0.05
Offset +2           -20.2     0.05           -20.8     below 0.05
Offset +4           -13.5     below 0.05     -14.1     below 0.05
==================  ========  =============  ========  =============

The EDGE figures are at 21.5 dB and the REACH figures at 25.25 dB. At a fixed offset the EDGE tail energy
stays within about 1 dB from 20.5 to 22.5 dB of SNR, while the slicer error RMS falls from 0.228 to 0.181
symbol. One offset step moves it by 1.5 to 3.3 dB, and the SER is flat over weights 0.1 to 0.4, so the offset
does not need to follow the estimator's error level.

The SER of frozen adapted sets is listed in the following table, on seed 1, against the designed set at
the earlier link phase (21.51 dB for EDGE, 25.25 dB for REACH, seed 1, ``make ser-held``).

=================================  ========  ===========  ==============================
Adapted set                        EDGE dB   Over design  REACH SER at 25.25 dB (events)
=================================  ========  ===========  ==============================
Offset -1, data shifts 7 and 10    21.68     0.17         -
Offset 0, data shifts 7 and 10     21.70     0.19         -
Offset +2, data shifts 7 and 10    21.86     0.35         -
Offset -3, data shifts 9 and 10    21.65     0.14         -
Offset -2, data shifts 9 and 10    21.72     0.21         -
Offset -1, data shifts 9 and 10    21.72     0.21         -
Offset -3, data shifts 9 and 11    21.56     0.05         3.9e-4 (38)
Offset -2, data shifts 9 and 11    21.65     0.14         4.3e-4 (33)
Offset -1, data shifts 9 and 11    21.61     0.10         4.2e-4 (36)
=================================  ========  ===========  ==============================

On EDGE the loop costs 0.05 to 0.2 dB over the designed set, and a data-mode DFE shift of 11 is better than
10.

On REACH the loop from a flat FFE reaches only 3.9e-4 to 4.3e-4 at 25.25 dB, where the designed set
reaches 1.0e-4. At offset -2 it needs 25.97 dB for 1e-4, 0.72 dB over the designed set. Neither the sign of the error nor decision errors cause this. With the error itself in
place of its sign (scaled by 5) the loop ends at 8.2e-4, and with a data mode against the sent symbols at
3.6e-4. Started from the designed set of weight 0.2, the same loop reaches 1e-4 at 25.45 dB, 0.20 dB over
the designed set, and ends with an MSE of -14.59 dB against -14.88 dB designed, where the flat start ends
at -13.93 dB. FFE training shifts of 2 to 4 in place of 4, 6 and 8 leave the flat start between -13.66 and
-13.86 dB. The REACH FFE therefore converges too slowly from flat within the 376,832 clocks of this
schedule, and REACH needs an FFE preset per cable-length bin, like the DFE and gain presets of the plan.

The loss to the reference therefore splits as listed in the following table, on seed 1. The reference
row comes from ``make ser-fixed`` and the designed rows from ``make ser-held``. The last two rows are bit-exact figures of ``make ser-fixed`` on seed 1 with the lanes of this specification, adapted
again at every point with the data-mode shifts above. The first of them used a tail leak offset of +1,
so its step from the float loop is only indicative. With the offset of -2 the EDGE run stopped at
21.50 dB, where the SER was still 1.6e-4.

=======================================================  ===========  ===========
Step                                                     EDGE dB      REACH dB
=======================================================  ===========  ===========
Reference, full trellis                                  20.59        23.69
Hybrid, designed, no timing hold, best phase             21.01        24.49
Hybrid, designed, earlier link phase with the zero hold  21.51        25.25
Float loop from a flat FFE, offset -2, shifts 9 and 11   21.65        25.97
Float loop from the designed set, offset -2              -            25.45
Bit-exact, adapted, tail leak offset +1                  21.65        25.47
Bit-exact, adapted, tail leak offset -2                  above 21.50  25.44
=======================================================  ===========  ===========

The recommended settings are a tail leak offset of -2 (leak shift = DFE step shift - 2) in every stage
and in data mode, for both variants, the training shifts of the reset tables (FFE 4, 6, 8, gain 6, 8, 10,
DFE 5, 7, 9), and data-mode shifts of 9 (FFE), 12 (gain) and 11 (DFE). The canceller data-mode shift is
given with the echo results below. Offset -2 gives weights of 0.25 (EDGE)
and 0.17 (REACH), inside the flat range.

**Echo and NEXT.** The replicas are subtracted at the sum point before the FFE (section 6.2), so each
canceller models its analog path of sections 10.3 and 10.4 at ADC scale. ``make ser-canceller`` runs the
loop above with these paths driven by random five-level local symbols, at the PGA code that ``make
ser-fixed`` fits to the RMS of the sum (7 for EDGE at 100 m, 13 for REACH at 150 m), at 21.5 dB (EDGE) and
25.25 dB (REACH) with noise seed 101. Every canceller lane takes the local symbol aligned to the FFE cursor
as its regressor and the error of the tail DFE slicer with the error age of the other lanes. The alignment
is taken as ideal, so canceller tap j covers tap j of the echo file. A lane moves its coefficient by
2^(P_can - 8 - S) ADC LSB per symbol unit at step shift S. The residuals below are the mean of pairs 1 to 3,
as the power of the replica error inside the span, scored with the symbol power of data. At the ADC it
is given below the far-end cursor power there, and at the slicer below the symbol power after the FFE and
the slicer gain.

**Gradient through the FFE.** Each pair first trains its line classes on the reference, once with the FFE
adapting and once with the FFE held at its flat preset. The cancellers then train alone against the
reference for 327,680 clocks from a restarted schedule, with FFE, gain and DFE frozen, at echo shifts 1, 3
and 5 and NEXT shifts 3, 5 and 7 with P_can = 6 and no rounding. Both runs see the same samples. The
residuals at the end of stage 2 (power averaged over the last 196,608 clocks) and the distance of the
coefficients averaged over the same clocks from the true response are listed in the following table.

=======  ============  ====================  ====================  =======================
Variant  FFE           Residual at the ADC   Residual at the       Averaged coefficients
                       (dB)                  slicer, final (dB)    from the response (dB)
=======  ============  ====================  ====================  =======================
EDGE     converged     -23.69                -23.69                -34.72
EDGE     flat          -20.34                -18.74                -29.18
REACH    converged     -19.80                -18.92                -33.43
REACH    flat          -14.91                -12.97                -24.42
=======  ============  ====================  ====================  =======================

The slicer column of the flat rows is scored through the flat FFE of that run. With the FFE at its
converged value the cancellers converge on both variants, and at the same steps they end 3.4 dB (EDGE) and
4.9 dB (REACH) lower at the ADC than with the flat FFE, because the cleaner error lowers the noise floor of
the sign-error update. The cursor-aligned gradient has the same stationary point in both cases. With the
converged FFE the mean update matrix of a span has eigenvalues whose real part is at least 0.60 (EDGE
echo), 0.52 (REACH echo) and 0.68 (NEXT), and its stationary point lies 57 dB or more below the far-end
cursor from the true response, which is the span-end effect of FFE taps 0 and 1. The averaged coefficients
are limited by the averaging of the step noise, not by a bias.

**Lane sizing.** The echo and NEXT lanes hold G = 9 guard bits (``can_guard_w``) below their 18 used bits
and take the regressor shift P_can = 6, so P_can + G = 15 and the step term t * 2^(P_can + G - S) is exact
and unbiased at every shift from 0 to 15 (2^-2 to 2^-17 ADC LSB per update). The sizing run rounds the ADC
samples and models the held values with their guard bits, the used value floor(C / 2^G), the replica
``sat_20(rnd_4(...))``, the residual ``sat_14`` and the lane rule of section 6.10. It follows the slave's
order: reference training, the echo phase from a restarted schedule (16,384 clocks with the cancellers
alone, then 49,152 with every class), 65,536 clocks of decision mode on training and 1,048,576 clocks of
data mode. The loss is 10 log10(1 + P / MSE), with P the residual inside the span at the slicer and MSE
the slicer error of the adapted set without echo. The recommended shifts and their results are listed in
the following table (``make ser-canceller``).

===========================================  ===============  ===============
Figure                                       EDGE 100 m       REACH 150 m
===========================================  ===============  ===============
``STEP_ECHO`` stages 0, 1, 2 and data        3, 4, 7, 10      3, 4, 7, 10
``STEP_NEXT`` stages 0, 1, 2 and data        5, 6, 8, 10      5, 6, 8, 10
Loss at the end of the cancellers alone      3.30 dB          7.34 dB
Loss at the end of the joined echo phase     1.76 dB          3.96 dB
Loss at the end of decision mode (stage 2)   0.33 dB          0.86 dB
Loss in data mode (last 131,072 clocks)      0.06 dB          0.14 dB
Worst pair in data mode                      0.07 dB          0.14 dB
Residual in the span, data mode (slicer)     -34.91 dB        -31.57 dB
Echo and NEXT past the span (slicer)         -30.34 dB        -28.82 dB
Loss below 0.41 dB from the echo phase on    100,352 clocks   287,744 clocks
Largest coefficient seen                     65.3 LSB         48.8 LSB
Largest replica seen                         238.9 LSB        274.1 LSB
===========================================  ===============  ===============

Coefficients are in ADC LSB per symbol unit and replicas in ADC LSB. A data-mode shift of 11 gives 0.07 dB
(EDGE) and 0.11 dB (REACH) but takes longer to leave the stage-2 level, and a stage-2 shift of 8 lowers the
REACH loss at the end of decision mode to 0.68 dB. The noise of a sign-error lane grows with its step, by
about 3 dB per shift, and stage 0 at an echo shift of 1 stays about 7 dB (EDGE) and 0 dB (REACH) below the
far-end cursor at the ADC, so the first stage must not be coarser than 3. The echo past the span is a fixed
cost of the span length, apart from the canceller noise.

**Convergence in the echo phase.** On the master the cancellers train against the zero target with the far
end silent and the FFE at its flat preset. The master's gain phase is also in zero mode and lasts 4 units
and about 16 AGC windows, so its echo phase normally starts in stage 1. The residual at the ADC after the
default dwell of 16 units (16,384 clocks) is listed in the following table (``make ser-canceller``).

=============================  ==============  ==============
Entry stage of the master      EDGE 100 m      REACH 150 m
=============================  ==============  ==============
Stage 0                        -16.91 dB       -11.57 dB
Stage 1                        -17.93 dB       -13.21 dB
Stage 1, after 32,768 clocks   -21.21 dB       -16.12 dB
=============================  ==============  ==============

**Master canceller floor.** With three-level training on every pair the master's cancellers are run from
the first clock of the echo phase to their floor at the stage-2 shifts (``make ser-floor``). The lanes are
quantized as in the sizing run, the local symbols are the master's training, the FFE stays flat, the far
end is silent, the gain code is 0 (the code that the master reaches on its own echo at every length of
section 10.8), the SNR is 30 dB and the echo and NEXT are sampled at the far-end pulse peak, on seed 101.
The residual is the replica error energy inside the span over the energy of the far-end cursor, which is
the same ratio at the ADC and at the slicer because the FFE is flat, as the mean of the four pairs. The
dwell count at the start of the phase is 0 (a restart), 4,096 (a gain phase of 4 units) or 16,384 (stage
1). The floor is the mean over units 128 to 192 of the phase, and the floor is reached in the first unit
after which the mean over four units stays within 0.5 dB of it. The results are listed in the following
table.

=======  ======  =========  ==========  ==========  ===============  ===============  ===============
Variant  Length  Floor      Stage 1     Past span   Reached, entry   Reached, entry   Reached, entry
                 (dB)       (dB)        (dB)        0 (units)        4,096 (units)    16,384 (units)
=======  ======  =========  ==========  ==========  ===============  ===============  ===============
EDGE     100 m   -33.8      -25.2       -28.2       98               107              83
REACH    150 m   -29.8      -20.4       -28.5       100              99               80
EDGE     160 m   -29.7      -20.9       -22.4       106              90               79
REACH    160 m   -29.1      -19.8       -27.4       95               88               73
=======  ======  =========  ==========  ==========  ===============  ===============  ===============

Stage 2 begins 64, 60 or 48 units after the start of the phase for the three entries, and the floor follows
25 to 47 units later at the shifts 7 (echo) and 8 (NEXT). The floor of the worst pair lies within 0.25 dB of
the mean floor. The stage-1 column is the level of the per-unit series between unit 30 and the start of
stage 2. That level holds from about unit 24 to the start of stage 2, so a dwell that ends before stage 2
leaves the residual about 9 dB above the floor. An echo dwell of 112 units covers the slowest entry, and the
transmit wait must then exceed the gain timeout plus the dwell (32 + 112 = 144 units), which 160 units
does with 16 units for the echo-only windows after the dwell.

The slave's echo phase is in reference mode, like its reference phase, so the dwell count and the stage
carry over (section 6.10). When the reference phase has lasted 65,536 clocks or more, the cancellers start
from zero at the stage-2 shift of 7 and need about 100,000 clocks. The residual at the slicer is then
+0.49 dB (REACH) after 65,536 clocks and -17.44 dB after 131,072, still within the echo timeout of 255
units. A schedule restart at the move into the echo phase removes this case.

**Ranges.** At gain code 31, the largest, over lengths of 1, 2, 3 and 5 to 150 m in steps of 5 m, every
pair and every sampling phase, the largest echo tap at the ADC is 131.8 ADC LSB per symbol unit and the
largest NEXT tap 1.9, against the coefficient range of 512. The worst-pattern replica is 839.7 ADC LSB
(echo, REACH span) and 87.8 (NEXT), against the replica range of 32,768 (``make ser-canceller``). Every
code that the AGC reaches is at or below code 31, so both ranges hold with a margin of at least 11 dB.

**Reference training at every arrival phase.** ``make ser-reference`` trains one pair against the
reference from the class entry that the search chooses, at 16 arrival phases one symbol apart in steps
of 8 from the bin's origin (EDGE 100 m, bin 4, and REACH 150 m, bin 7). The chosen class is that of the
generator's decision check on logical pair 1. The loop follows the lanes of section 6.10 in floating
point: sign-error updates with an error age of 10, quarter slots, the reset step tables (FFE 8, 10 and 12
for the residual at 2^-4 ADC LSB, gain 6, 8 and 10 with P = 10, DFE 5, 7 and 9), the schedule from a
dwell count of 0, the FFE cursor tap held, the gain adapting, the tail leak at an offset of -2 and the
ranges of the coefficients. The far end sends three-level training (mean square 0.5), the gain code is 0
(the master's), the noise is white at 30 dB SNR, and training lasts 131,072 clocks. The target is the
MMSE of the same structure at the class's cursor, with 16 free FFE taps, 16 postcursors and the tail
weighted by 0.25 (EDGE) or 0.17 (REACH), the weights that the leak offset of -2 gives. The gap is the
slicer MSE of the adapted set over that MMSE, both with correct feedback. The results are listed in the
following table, with the arrival phase in 1/128 symbol past the pulse peak.

=========  =====  ========  ========  ======  =========  =====  ========  ========  ======
EDGE                                          REACH
--------------------------------------------  --------------------------------------------
Arrival    Class  MMSE dB   Gap dB    Cursor  Arrival    Class  MMSE dB   Gap dB    Cursor
=========  =====  ========  ========  ======  =========  =====  ========  ========  ======
-88        0      -19.32    0.49      0.991   -120       0      -18.39    1.30      0.989
-80        0      -20.14    0.43      0.993   -112       0      -18.87    1.70      0.985
-72        1      -20.95    0.35      0.998   -104       1      -19.32    0.80      0.989
-64        1      -21.66    0.27      0.999   -96        1      -19.70    0.87      0.989
-56        2      -22.23    0.19      0.998   -88        2      -20.00    0.55      0.991
-48        2      -22.67    0.22      0.999   -80        2      -20.21    0.50      0.993
-40        3      -22.95    0.21      1.000   -72        3      -20.32    0.31      0.996
-32        3      -23.10    0.20      1.002   -64        4      -20.35    0.33      1.000
-24        4      -23.11    0.19      0.999   -56        4      -20.28    0.29      0.992
-16        4      -22.99    0.30      1.000   -48        4      -20.11    0.41      0.995
-8         5      -22.71    0.20      0.998   -40        5      -19.83    0.45      0.994
0          5      -22.24    0.33      0.999   -32        5      -19.42    0.64      0.995
8          6      -21.48    0.26      1.001   -24        6      -18.91    0.65      0.995
16         6      -20.41    0.69      1.003   -16        6      -18.42    1.02      0.994
24         7      -19.41    0.62      0.998   -8         7      -18.15    1.22      0.996
32         7      -19.09    2.11      0.997   0          0      -17.95    0.89      0.988
=========  =====  ========  ========  ======  =========  =====  ========  ========  ======

The cursor stays between 0.985 and 1.003 at every phase, and no lower than 0.953 during training, so
the lanes do not collapse the cursor. The gap is largest at the ends of the symbol. At EDGE +32 the MMSE
FFE of class 7 has a tap 2.88 times c_2, which the FFE approaches slowly at the stage-2 shift. Each
candidate cause of a collapse was changed in turn (``make ser-reference``): the cursor tap free, the gain
held with the cursor tap free, f_1 held at the entry, the error in place of its sign, no coefficient
range and a gain P of 9. The final cursor stays at 0.92 or more in every run. The mean gap moves by at
most 0.25 dB, except with the held gain on REACH (0.61 dB worse, cursor 0.92 to 0.96), and the held f_1
leaves 4.11 dB at REACH arrival 0. The error in place of its sign lowers the largest EDGE gap by 0.07 dB
and raises the mean REACH gap by 0.12 dB, so the sign-error bias is small. Neither the held cursor tap,
the gain adaptation, the feedback of f_1, the sign of the error nor the range collapses the cursor in the
floating-point loop.

**Reference off the class's cursor.** The reference generator and the deskew search lock on the frozen
decisions. Where the first postcursor at the slicer exceeds the cursor, the decisions follow that
postcursor, and the reference can lock one symbol late against the class's cursor. ``make
ser-reference`` trains the chosen classes against a reference one symbol late or early, with the MMSE,
the cursor and the MSE taken at the delay of that reference. The ranges over the 16 arrival phases are
listed in the following table.

================================  ============  ============  ============  ============  ============  =============
Rules                             EDGE gap dB   EDGE cursor   EDGE MSE dB   REACH gap dB  REACH cursor  REACH MSE dB
================================  ============  ============  ============  ============  ============  =============
Reference 1 symbol late           11.5 to 22.5  0.86 to 0.98  -8.0 to -0.1  9.8 to 15.8   0.91 to 0.95  -8.4 to -4.3
Reference 1 symbol early          10.2 to 22.0  0.40 to 0.93  -9.6 to 2.9   7.1 to 11.9   0.82 to 0.94  -11.1 to -5.6
Late, cursor tap free             10.4 to 15.3  0.80 to 0.88  -9.1 to -5.1  9.8 to 13.2   0.83 to 0.90  -8.4 to -6.9
Late, gain held, cursor tap free  9.9 to 13.8   0.67 to 0.75  -9.6 to -7.8  8.9 to 12.0   0.71 to 0.77  -9.3 to -8.2
================================  ============  ============  ============  ============  ============  =============

The MMSE of the structure at the shifted delay is close to that at the cursor (-17.5 to -23.1 dB), but it
needs the FFE's main tap one place over, with up to several hundred times c_2, and the loop does not move
there within 131,072 clocks, whatever rule is changed. Without the coefficient range the results are
those of the late reference, so the range is not what binds. The cursor ends at 0.40 to 0.98 and the
residual at 0.28 to 1.4 symbol RMS, which is the collapse of the design review (cursor 0.77, residual
0.87 symbol, on a pair whose first postcursor was above its cursor). A reference one symbol off the
class's cursor is therefore the cause that matches the review, and the fix lies before the loop: the
search must not leave a class whose first postcursor at the slicer exceeds its cursor, or the delay of the
reference must be checked against the class's cursor before training. No rule of the lanes repairs it.

With every class at every arrival phase (128 runs per variant, ``make ser-reference``) the cursor still
stays at 0.977 or more. A class used up to half a symbol from its centre keeps its gap of 3 to 15 dB
after the run, because its FFE must move far from the entry. The real part of the adapted FFE referred to
the cursor delay (the check of section 10.8) turns negative in one place. EDGE class 7 sampled at -32
to -8, half a symbol before its centre, ends at -0.25 to -0.03 over c_2. With that FFE the best tap for
the real part is tap 3 (real part up to 0.25). Every class that the search chooses keeps a real part of
0.39 or more on EDGE and 0.40 or more on REACH, and every class on REACH keeps 0.19 or more.

**Canceller regressor against the adapted FFE.** A canceller lane takes the symbol aligned to FFE tap 2
(section 6.10), so its mean update follows the FFE response referred to tap 2 and the misadjustment
grows along any frequency where that response has a negative real part. ``make ser-align`` follows the
echo misadjustment of one pair through a frozen adapted FFE with sign-error echo lanes (span of the
variant, error age 10, quarter slots), starting at the master's floor, with the other slicer error
Gaussian at the adapted MSE. The runs take 131,072 clocks of reference training on the master's
training with the schedule restarted at stage 0 (as the move from the align phase into the reference
phase restarts it), the same with the reference training at the stage-2 shift throughout (stage 2 in
the table), then 1,048,576 clocks of data mode at shift 10 on five-level data, or data mode alone. The
in-span residual at the slicer is listed in the following table, in dB below the data symbol power.

==================================  ===  =======  =========  ========  =========  =========  ==========  ==========
FFE (arrival, class)                Tap  Stages   Start      Clock     End of     After      Data mode   Data mode
                                                             16,384    reference  1 M data   alone,      alone,
                                                                       phase      clocks     262,144     1 M
==================================  ===  =======  =========  ========  =========  =========  ==========  ==========
EDGE -32, class 7 (real -0.25)      2    0 to 2   -27.64     -10.11    -0.65      0.33       -35.56      -32.98
EDGE -32, class 7                   2    2        -27.64     -29.87    -24.93     -20.23     -           -
EDGE -32, class 7                   3    0 to 2   -27.64     -9.61     -18.61     -29.12     -30.57      -32.90
REACH -64, class 7 (real 0.19)      2    0 to 2   -22.82     -6.40     -19.87     -28.98     -29.13      -31.69
REACH -64, class 7                  2    2        -22.82     -21.83    -21.68     -29.09     -           -
REACH -64, class 7                  3    0 to 2   -22.82     -3.99     6.16       7.16       -30.90      -28.61
EDGE -72, class 1 (chosen)          2    0 to 2   -30.06     -17.28    -29.34     -39.58     -38.07      -39.69
EDGE -72, class 1                   2    2        -30.06     -30.88    -29.55     -39.47     -           -
REACH -80, class 2 (chosen)         2    0 to 2   -26.16     -11.50    -26.90     -35.47     -35.29      -35.38
REACH -80, class 2                  2    2        -26.16     -25.54    -27.08     -35.65     -           -
==================================  ===  =======  =========  ========  =========  =========  ==========  ==========

With the negative real part the echo residual runs away in the reference phase, to -0.65 dB (0.93 symbol
RMS) within 131,072 clocks, and it stays there in data mode. This is the signature of the collapse of the
design review (a residual of 0.87 symbol after reference training on the master, whose cancellers adapt from
its reference phase on). It arises only for a class used half a symbol before its centre, which the search
does not choose at these lengths, so it is a second mechanism beside the reference offset above. In data
mode alone the same FFE lets the residual fall to -35.6 dB and then rise by 2.6 dB over the next 786,432
clocks, so the growth at shift 10 is slow. Aligning the regressor with tap 3, the tap nearest the delay of
that FFE, removes the growth. Tap 3 is wrong for the REACH FFE of the table, whose best tap is 2 and which
runs away to +7 dB with tap 3, so no fixed tap serves every FFE. The stage-0 restart at the reference phase
also raises every residual by 13 to 18 dB in the first 16,384 clocks, with a healthy FFE as well, because
the lanes return to the echo shift of 3. With the stage-2 shift through the reference phase that rise is
gone, and the EDGE FFE with the negative real part ends the reference phase at -24.93 dB in place of -0.65
dB, although its residual still grows in data mode, by 4.7 dB over 1,048,576 clocks.

The cancellers therefore need two things. Their stage must not return to 0 when the master moves from
the align phase into the reference phase, which a dwell count of the echo and NEXT classes of their own
gives (0 in clock c0, after a schedule restart request and at the start of the slave's echo phase, but
not at a change of ``ADAPT_CTRL.mode``). And the adapted FFE must keep a positive real part referred to
tap 2, which every class that the search chooses does here (0.39 or more) and which a class used half a
symbol from its centre does not. In every negative case of this study the real part has its minimum at
the Nyquist frequency, where it is the alternating sum of the taps over c_2.

**SER at the worst arrival phase.** ``make ser-phase`` trains the chosen class at the arrival phase whose
adapted set has the largest slicer MSE at 30 dB, at every SNR of the point as above, freezes it and counts
the SER with the hybrid decoder and a slicer-fed tail, every pair at that phase, on seed 1. The SNR walks
from the target's SNR in steps of 1 dB until the SER crosses 1e-4, over at most 13 points, and once it has
crossed, a point halfway between the last two follows. The best arrival phase is run the same way
(``--best``) to show the loop's own loss. The results are listed in the following table.

=======  ==================  =========  =================================  ============  ============
Variant  Arrival (class)     MSE at     SER                                SNR at 1e-4   Loss to the
                             30 dB                                                       reference
=======  ==================  =========  =================================  ============  ============
EDGE     +32 (7), worst      -16.98     3.4e-1 at 21.5, 1.1e-2 at 33.5     above 33.5    above 12.99
EDGE     -24 (4), best       -22.92     6.3e-4 at 20.5, 6.6e-5 at 21.5     21.24         0.73
REACH    -8 (7), worst       -16.94     3.5e-1 at 24.25, 7.1e-4 at 36.25   above 36.25   above 12.56
REACH    -64 (4), best       -20.02     1.3e-4 at 25.25, 2.0e-5 at 25.75   25.32         1.63
=======  ==================  =========  =================================  ============  ============

The reference decoder of seed 1 needs 20.51 dB (EDGE) and 23.69 dB (REACH). At the worst arrival phase
neither variant comes near its target (1.0 dB EDGE, 0.5 dB REACH), and the SER falls by less than a
decade per 3 dB. The structure itself limits these phases: at EDGE +32 the MMSE of the structure is
-16.9 dB for five-level data at 30 dB SNR, because the sample before the cursor is 0.53 of the peak and
the two precursor taps cannot remove it. The loop's own loss is the gap of the tables above. At the best
arrival phase EDGE loses 0.73 dB, within its target, and REACH loses 1.63 dB, near the 25.45 dB of the earlier loop
from the designed set.



11 PHY Control Assumptions
==========================

PHY control outside the block decides when each end transmits, from the phase and ``loc_rcvr_ok`` of
``rx_status``. The master sends training symbols in every phase from gain to trellis. The slave sends
training symbols only in its echo, decision and trellis phases (phase codes 2, 6 and 7 of a slave
attempt). Each end uses the generator of its own role (section 8.3). Both ends send coded data once both
report ``loc_rcvr_ok``, and how PHY control learns the far end's ``loc_rcvr_ok`` is outside the block.

Whenever ``loc_rcvr_ok`` drops or a failure is reported, PHY control silences the local transmitter for
longer than the far end's loss time. In startup this is ``SEQ_CFG.retrain_windows`` estimator windows
plus one window (section 12.4). In the trellis phase it is the same time for a silent far end (section
13.4), and 32 x ``SEQ_CFG.retrain_windows`` data windows plus one for a far end that no longer sends
coded data (section 12.4). A failure or retrain of one end therefore restarts the other. The phase of
``rx_status`` reads idle during the hold-off, whose default of 16 units exceeds the default loss times of
5 units and 8,256 clocks, so the rule on the phase alone silences the transmitter long enough.

The slave leaves its reference phase, and so starts to transmit, no earlier than ``SEQ_FAREND.tx_wait``
units after the last onset of far-end energy (section 12.4). The default of 160 units exceeds the
master's gain timeout plus its echo dwell (32 + 112 units at the defaults), so the far end is silent
through the master's dwell and its echo-only level (section 12.3). The slave's reference timeout
(``SEQ_TIMEOUT1.reference``) defaults to the wait plus 64 units, 224 units, because its reference phase
must outlast the wait. The master's echo timeout of 255 units covers the slave's acquisition up to its
echo phase. The testbench models these rules.

12 Startup Sequencer
====================

The sequencer brings the link up from ``link_enable`` through the phases below and drives the controls of
every unit. It runs while ``CTRL.auto`` is 1 (automatic mode). In test mode (``CTRL.auto`` = 0) it stays
idle and the controls come from ``CTRL`` and ``ADAPT_CTRL`` as written. The master trains its cancellers
first, against its own echo, and then acquires the far end. The slave acquires the far end with its
transmitter silent and trains its cancellers last, against the reference symbols, once its receiver has
converged. The phase order of each role is listed below.

======  ==================================================================
Role    Phases in order (code)
======  ==================================================================
master  gain (1), echo (2), timing (3), align (4), reference (5), decision (6), trellis (7)
slave   gain (1), timing (3), align (4), reference (5), echo (2), decision (6), trellis (7)
======  ==================================================================

The role of an attempt is the synchronized ``master_select`` in the clock that starts the attempt
(section 12.2).

12.1 Phases and controls
------------------------

The phase is reported in ``rx_status[3:1]`` and ``SEQ_STATUS``. The controls of a clock follow from the
phase, the role, the join bit, the far-end state of the master's echo phase (waiting or confirming,
section 12.3) and the search state held in that clock, and replace the fields of ``CTRL``
and ``ADAPT_CTRL`` named below. The column five is the five-level control of the tail DFE slicer
(section 6.5). The other configuration (step tables, leak, ``FREEZE``, overrides,
``ALIGN``, ``ADAPT_CTRL.timing_pair``) applies in both modes. The class columns of the table list the
enabled classes of ``ADAPT_CTRL``.

=====  ==========  ===========  ======================  ======================  ======  ======  ========  ========
Code   Phase       Error mode   Classes, master         Classes, slave          agc_en  five    loc_ok    trellis
=====  ==========  ===========  ======================  ======================  ======  ======  ========  ========
0      idle        -            path stopped            path stopped            -       0       0         0
1      gain        zero         none                    none                    1       0       0         0
2      echo        zero (M),    echo, NEXT while        echo, NEXT, and FFE,    0       0       0         0
                   reference    waiting, none while     gain, DFE once joined
                   (S)          confirming
3      timing      decision     none                    none                    0       0       0         0
4      align       decision     none                    none                    0       0       0         0
5      reference   reference    all five                FFE, gain, DFE          0       0       0         0
6      decision    decision     all five                all five                0       1       1         0
7      trellis     decision     all five                all five                0       1       1         1
=====  ==========  ===========  ======================  ======================  ======  ======  ========  ========

The other controls follow the rules below.

* ``CTRL.dc_en`` acts as 1 in every phase after the gain phase and 0 in the gain phase, except that it
  acts as 0 while the phase-class search runs (section 12.5).
* ``ADAPT_CTRL.data_mode`` acts as 1 in the trellis phase, except during an overload settle interval
  (section 12.6), and 0 in every other phase.
* The timing loop is enabled (section 6.11) in every phase after the gain phase. It runs on a slave
  only, and its gear count (section 6.11) is past the acquisition time when the slave's echo phase
  starts.
* The timing freeze control is 1 in every clock of the slave's echo phase whose join bit (the join bit
  held in that same clock) is 0, and 0 in every other clock and in test mode. It is therefore 1 from
  the first clock of the phase through the clock at whose end the join bit rises, and 0 from the next
  clock to the end of the phase. While it is 1 the timing loop keeps f and the gear count and advances
  its phase by f alone (section 6.11). The slave's own echo, not yet cancelled, swamps the timing detector until the
  cancellers have trained alone to the join point, and a loop that tracked on it would drive f far past
  the frequency offset. From the join on the loop tracks on the reference symbols.
* On a slave ``ADAPT_CTRL.timing_hold`` acts as 1 in every phase after the gain phase, because the
  detector measures the residual precursor that FFE taps 0 and 1 of the timing pair would remove. On a
  master it acts as 0.
* The flywheel input of the reference generator (section 6.9) is 1 in the slave's echo phase and 0
  otherwise, so the generator keeps its lock while the slave's own echo corrupts the decisions.
* The canceller start control is 1 in the first clock of the slave's echo phase and 0 in every other
  clock, and in test mode. It restarts the canceller count of the schedule (section 6.10), so the
  slave's cancellers start from the stage-0 steps whatever the length of its reference phase.
* In the gain phase the AGC target is ``SEQ_AGC.master_target`` when the role of the attempt is master and
  ``AGC_CFG.target`` on a slave, so both ends leave headroom for their own echo and for five-level data.

The master sets its codes on its own echo and NEXT while the far end is silent, so its target must leave
room for the strongest far end. The default master target of 16 is one below the largest target (17) at
which, for every pair and sampling phase, the code that the AGC reaches on the echo of the master's
training is no higher than the highest code at which a 1 m far end sending five-level data, together with
the echo and NEXT of the master's own data, trips no overload window (``python3 dv/model/jj_preset_gen.py
--agc``). That headroom is code 0 to 3 at 1 m, and the master settles at code 0 to 2 on every cable of
section 10.8. An overload at code 0 is an event and not a failure (section 12.6).

Nothing adapts on decisions before the reference has locked. In the timing and align phases every entry
that the load path placed stays frozen, and only the slave's timing loop and the DC restore run, because
decision-directed training from a roughly right start can settle in a false solution (a cursor split
over two symbols, or a third of the decisions wrong) that the MSE exit does not see. Each entry must
therefore decide well enough by itself for the reference lock and the deskew search, which the preset
generator checks (section 10.8). From the reference phase on every class trains against the known
symbols. The master's cancellers train against the zero target from the first clock of its echo phase
until the far end is detected. They are frozen from the clock after the trigger through the confirm
windows and the timing and align phases, and adapt again from the reference phase on, so they never
train on wrong decisions or on the far end. A confirm that fails returns the phase to waiting, and they
train again from the next clock (section 12.3). The slave's cancellers adapt from its echo phase on. **Join.** In the slave's echo phase
the cancellers first train alone. The join bit is 0 in the first clock of the phase and becomes 1 at the
edge that ends the first clock of the phase in which the estimator shows mse_p < ``SEQ_THRESH0.timing``
on every pair (section 12.3). From the next clock on, to the end of the phase, FFE, gain and DFE adapt
as well. The join bit reads 0 in every other phase and is shown in ``SEQ_STATUS.join``.

12.2 Attempts, timers and requests
----------------------------------

Times are counted in clocks. A unit U is 1024 clocks. Let n be the phase count (0 in the first clock of a
phase) and A the attempt count (0 in the first gain clock of an attempt, incremented in every later clock
of it). Every rule below is evaluated in clock c on the values held in clock c, and the move it causes
takes effect at the edge that ends clock c.

* **Enable.** The sequencer is enabled while ``CTRL.auto`` is 1, the synchronized ``link_enable`` is 1 and
  ``STATUS.cfg_hold`` is 0. When it is not enabled, or the synchronized ``master_select`` differs from the
  role of the attempt, it moves to idle from any state other than idle.
* **Attempt start.** From idle while enabled, or in the last clock of the hold-off, the sequencer moves to
  the start clock, and the role of the attempt is the synchronized ``master_select`` of that move's
  clock. The start clock is one clock long, reads phase idle and fail flag 0, and the path is stopped in
  it. Its requests (below) are the preset (section 6.10), the map clear (section 6.12) and the window
  restart (section 6.13). The next clock is the first gain clock, c0 of the attempt, which therefore sees
  the preset coefficients, the identity map and the first clock of a window.
* **Phase timeout.** In the gain to decision phases, when n = T x U - 1 with T the phase's field of
  ``SEQ_TIMEOUT0`` or ``SEQ_TIMEOUT1`` and T not 0, the attempt fails with the phase code as failure code.
  A field of 0 disables that timeout. The slave's echo phase uses ``SEQ_TIMEOUT0.echo``.
* **Attempt limit.** In the gain to decision phases, when A = L x U - 1 with L = ``SEQ_TIMEOUT1.attempt``
  (0 acts as 1), the attempt fails with code 7.
* **Failure.** The sequencer moves to the hold-off, sets the fail flag (``rx_status[4]``), stores the code
  in ``SEQ_STATUS.fail_code`` and raises the startup failure event.
* **Hold-off.** The path is stopped and the phase reads idle. The hold-off lasts ``SEQ_DWELL.holdoff`` x U
  clocks (0 acts as 1 unit), and its last clock starts a new attempt. The fail flag is 0 in a hold-off
  that follows a retrain.
* **Retrain.** A write of 1 to ``COMMIT.retrain`` whose request (section 9.3) falls in any phase from
  gain to trellis, or the link-fail request of the monitor (section 13.4) in the trellis phase, moves
  the sequencer to the hold-off and raises the retrain event. It is not a failure.

When several rules apply in one clock, the first of this order wins: the attempt limit, the phase
timeout, the far-end loss (section 12.4), the overload failure (section 12.6), a retrain, the exit of
the phase. The failure codes are listed below.

=====  ================================================================
Code   Failure
=====  ================================================================
1-6    Timeout of the phase with that code
7      Attempt limit
8      Not raised (overload at the minimum gain code is an event, section 12.6)
9      Overload with the gain-step limit reached
10     Far-end loss
=====  ================================================================

The attempt limit bounds the time from the first gain clock of an attempt to the trellis phase or a
failure to L x U clocks, and the formal proof checks exactly this bound (section 12.7). With the default
limit of 1920 units an attempt ends within 1,966,080 clocks, inside 2^21.

**Requests.** The sequencer's one-clock requests leave it through a register. A request is raised in the
clock after the clock whose rule causes it, and the unit that takes it acts as its own section states
for a request raised in that clock. The causes are listed below.

==================  ====================================================  ============================
Request             Cause (clock c)                                       Raised in
==================  ====================================================  ============================
preset, map clear   Move into the start clock, which also raises an       the start clock
                    entry load with an empty set (section 12.5)
window restart      Move into the start clock, or from one phase to       c + 1
                    another (gain to trellis), or the far-end trigger
                    of the master's echo phase (section 12.3), or the
                    end of a class settle (section 12.5)
search start        Move into the align phase, or a search done            c + 1
                    without a valid result in the align phase (not on
                    the move out of it)
gain-down           Overload step (section 12.6)                          c + 1
schedule restart    Overload step, or move into the master's echo         c + 1
                    phase
entry load          Move into the timing phase, a step of the phase-      c + 1
                    class search (section 12.5)
==================  ====================================================  ============================

The first window of every phase therefore starts in the phase's second clock. A schedule restart
restarts both dwell counts of the schedule (section 6.10), so the canceller count of the master is 0
in the second clock of its echo phase. That of the slave is 0 in the first clock of its echo phase,
through the canceller start control (section 12.1). The search start (of the
deskew search) is never raised when ``SEQ_CFG.map_ovr`` is 1. The far-end trigger and the overload step are taken only in a
clock whose next clock holds a phase from gain to trellis, so every request other than those of the
start clock is raised in a clock in which the path runs.

12.3 Phase exits
----------------

Each exit is evaluated in every clock of its phase, on the values held in that clock (a hit of the data
detector counts in its own clock). A counted done is a clock of the phase with n >= 2 in which the
estimator's done flag is 1, so its window started in the phase. "The estimator shows" a condition when a
counted done has occurred in the phase, in the current clock or before, and the results held in the
current clock meet the condition.

==========  ======================================================================  ==============
Phase       Exit condition                                                          Next phase
==========  ======================================================================  ==============
gain        No ``pga_gain`` code has changed for ``SEQ_DWELL.gain_settle`` x U      echo (master),
            clocks (0 acts as 1 unit). The settle count is 0 in the first clock     timing (slave)
            of the phase and in every clock whose codes differ from those of
            the clock before, and it must reach gain_settle x U - 1. On the
            slave the settled-window count must also have reached 4 (below)
echo        Master: the far-end energy is confirmed (below)                         timing
(master)
timing      A phase-class search ends (section 12.5) with a score below             align
            ``SEQ_THRESH0.timing`` on every pair and sig_p >=
            ``SEQ_THRESH1.signal`` on every pair in the last window of the search
            (no exit on silence), and the acquisition flag of the timing loop
            (section 6.11) is 0
align       The reference generator is locked and a valid search result has         reference
            been applied in this phase, or, with ``SEQ_CFG.map_ovr`` = 1, the
            reference generator is locked
reference   The estimator shows mse_p < ``SEQ_THRESH0.reference`` on every pair     decision
            and the reference generator is locked. On a slave the transmit wait     (master),
            must also have elapsed (section 12.4)                                   echo (slave)
echo        Slave: n >= D - 1 and the estimator shows mse_p <                       decision
(slave)     ``SEQ_THRESH0.reference`` on every pair
decision    The far end sends coded data: within one data window, the count of      trellis
            clocks in which abs(d_p) >= 192 reaches ``SEQ_CFG.data_count`` (0
            acts as 1, above 64 never) on every pair
trellis     Retrain (section 12.2)                                                  hold-off
==========  ======================================================================  ==============

D is the echo dwell ``SEQ_DWELL.echo_dwell`` x U (0 acts as 1 unit) at both ends. Data windows are 64
clocks long, the first starting with the first clock of the decision or trellis phase, and the count of
each pair restarts with every window. Training symbols never exceed magnitude 1, so coded data reaches
the count on every pair, in about a third of the clocks (21 of 64) when the data is uniformly drawn. The
count is kept per pair because a three-level signal with a large residual on one pair crosses 1.5 symbol
on that pair alone in many clocks. The default of 16 was checked on the slave of the EDGE 100 m
back-to-back run (``test_link.py::test_link_up``, its trace replayed through the bit-exact model). Over
266 data windows of its decision phase, with the master still sending training, the smallest of the four
counts of a window never exceeded 11 and the largest single count was 19.

**Slave's gain windows.** The slave reads its line levels from the last four counted dones of its gain
phase (section 12.5), and every one of those windows must lie entirely at the codes of the move. W is the
window length exponent of the estimator (``SEQ_CFG.mse_win_log2`` with values below 4 acting as 4 and
above 14 as 14, section 6.13). A settled done is a counted done of the gain phase in a clock whose settle
count is at least 2^W, so no code has changed from the first clock of its window to its done clock. The
settled-window count is 0 in every clock whose settle count is 0. In every other clock it is the count of
the clock before, plus 1 when the clock has a settled done, saturating at 4. Because the settle count
only grows between two code changes, every counted done after the first settled done is settled, so at
the exit the last four counted dones are settled and share the codes of the move. With the default
window of 1024 clocks and settle time of 4 units, the rule lengthens the slave's gain phase by at most
one window. The rule does not apply to the master, which reads its levels in its echo phase.

**Master echo phase.** The master's echo and NEXT cancellers train against the zero target while the far
end is silent (section 11) and until it is detected. The phase starts in the waiting state. Let D be the
echo dwell above. The schedule restart request is caused at the move into the phase (section 12.2), so
the dwell count of the schedule (section 6.10) is 0 in clock n = 1 and the finest training stage (stage
2) begins in clock n = 16 x ``STEP_TIME.t2`` + 1. The dwell must be longer than that, which the defaults
meet (65,537 against D = 98,304 clocks). An overload step in the phase restarts the schedule again, and
the cancellers then reach stage 2 later, possibly after the dwell, while they keep training until the
trigger.

The echo-only level E_p of pair p is the lowest sig_p of the windows that ended after the dwell and
before the far end was detected. A level done is a counted done with n >= D + 1 in the waiting state,
whose window therefore ended after the last dwell clock (n = D - 1). E_p is 0 and unknown in the first
clock of the phase. At a level done E_p takes min(E_p, sig_p), or sig_p when it is unknown, and becomes
known, at the edge that ends that clock. E_p changes at no other clock of the phase, so once known it
never rises. The far-end level of pair p is ``F_p = max(0, sig_p - E_p)``, from sig_p and E_p held in the
same clock, so a level done judges F_p with E_p as held before its own update. Because E_p is a minimum,
a window that the far end fills only in part raises neither E_p nor the level against which later
windows are judged, and the next full window triggers. The far end must not start to transmit before the
dwell has ended, because E_p would then take in the far end. ``SEQ_FAREND.tx_wait`` on the slave avoids
this (section 12.4). After the dwell the phase detects the far end in two steps.

* **Trigger.** A level done at which E_p is known in that clock, so after at least one earlier level
  done, and F_p >= ``SEQ_THRESH1.signal`` on every pair. It causes the window restart, so
  the next window starts two clocks later and is full of far-end signal, and the state becomes
  confirming with a confirm count of 0 at the edge that ends the trigger clock. In the controls
  (section 12.1) the echo and NEXT class enables are 1 in every clock of the phase whose state is
  waiting and 0 in every clock whose state is confirming, so with the trigger in clock t they are 0 from
  clock t + 1. The last canceller update is then that of the command of clock t + 1 (section 6.10).
* **Confirm.** In the confirming state E_p holds. At every counted done, when F_p >=
  ``SEQ_THRESH1.signal`` on every pair, the done is a confirm window. The confirm count increments,
  and the phase exits to timing at the fourth confirm window (BinWindows = 4, ``jj_pkg::BinWindows``),
  whose clock is the clock of the move. The four windows give the line levels of section 12.5.
  Otherwise the state returns to waiting and the confirm count to 0 at the edge that ends that clock,
  and the cancellers train again from the next clock. That done is neither a trigger nor a level done.

At every phase move the state returns to waiting, E_p to 0 and unknown, and the confirm count to 0.

12.4 Far end
------------

**Presence and loss.** From the timing phase to the decision phase, on both ends, the sequencer checks at
every counted done that the far end is still sending. On the slave this includes its echo phase. The
master's echo phase waits for the far end and does not check. The far end is absent in a window when,
on every pair:

* in the timing, align and decision phases (decision mode), sig_p < ``SEQ_THRESH1.signal``;
* in the reference phase and the slave's echo phase (reference mode), corr_p < ``SEQ_FAREND.presence``,
  where corr_p is the correlation of the slicer input with the reference symbols (section 6.13), which
  the local echo cannot raise.

The loss count is 0 in the first clock of every phase. At every checked counted done it increments
(saturating at 15) when the far end is absent and becomes 0 otherwise. When the count including that
window reaches ``SEQ_CFG.retrain_windows`` (0 acts as 1), the attempt fails with code 10 in that clock.
The trellis phase has no such check and uses the rule below, together with the link-fail rule of the
monitor (section 13.4).

**Coded data in the trellis phase.** In the trellis phase the far end sends coded data (section 11). A
data window (section 12.3) shows coded data when the count of every pair has reached
``SEQ_CFG.data_count`` (0 acts as 1) in its last clock. The quiet count is 0 in the first clock of the
phase. In the last clock of every data window it becomes 0 when the window shows coded data and
increments (saturating at 511) otherwise. When the count including that window reaches 32 x
``SEQ_CFG.retrain_windows`` (0 acts as 1), the attempt fails with code 10 in that clock. A far end that
has gone silent or back to training symbols fails the rule, and the local echo cannot mask it, because
a residual echo large enough to cross 1.5 symbol on every pair would also fail the MSE rule of the
monitor. At the default estimator window the rule takes twice as long as the loss of signal of the
monitor, so a far end that falls silent is normally seen first as a retrain (section 13.4).

**Transmit wait.** The wait is counted from the last onset of far-end energy, so that it also covers a
far end that restarts its attempt during this one. An energy window is a clock of the gain to decision
phases in which the estimator's done flag is 1 and sig_p >= ``SEQ_THRESH1.signal`` on every pair, and a
silent window is such a clock with the done flag at 1 and sig_p below that level on some pair. An onset
is the first energy window of the attempt or the first energy window after a silent window. The wait
count is 0 in the onset clock and increments in every later clock of the attempt, saturating at
2^18 - 1. A silent window clears it, and it stays 0 until the next onset. The count runs on after the
attempt ends and is 0 in the next start clock. The wait has elapsed in every clock after an onset whose
wait count is at least ``SEQ_FAREND.tx_wait`` x U and that has had no silent window since, so it elapses
in the clock after the onset at the earliest, also when ``tx_wait`` is 0.
Only the slave uses it, in the exit of its reference phase. ``SEQ_STATUS.tx_ready`` shows it. A master
that fails or retrains is silent for its hold-off (section 11), which the slave sees as silent windows,
so the slave's wait starts again when the master's new gain phase begins to transmit.

12.5 Presets and phase-class search
-----------------------------------

At the move into the timing phase the sequencer chooses one cable-length bin for the four pairs from
their far-end levels referred to the line, and the load path places one preset entry of that bin in
every pair. The master then searches the phase class of every pair, and the slave that of every pair
other than its timing pair.

The level code of a 16-bit unsigned mean square x is qdb(x), in steps of 0.25 dB. qdb(0) = 0. For
x >= 1, let e = floor(log2 x) and m the four bits of x below its leading one (``floor(x / 2^(e-4)) mod
16`` when e >= 4, and ``(x * 2^(4-e)) mod 16`` when e < 4). Then qdb(x) = 12 e + T[m], with T from the
table below (round(40 log10(1 + m/16))).

=====  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==
m      0   1   2   3   4   5   6   7   8   9   10  11  12  13  14  15
T[m]   0   1   2   3   4   5   6   6   7   8   8   9   10  10  11  11
=====  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==

The line level of pair p is read from four estimator windows w = 1 to 4 (BinWindows), because one
window of a three-level training signal spreads by about one bin. Each window gives the window line
level ``Lw_p = qdb(level_p,w) + 32 - g_p,w`` (1 to 223), with g_p,w the gain code of pair p held in the
clock of the window's done. On the master the windows are the four confirm windows of its echo phase
and level_p,w is F_p of that done (section 12.3). On the slave they are the last four counted dones of
its gain phase, all settled, and level_p,w is sig_p of that done. The line level is the mean
``L_p = floor((Lw_p,1 + Lw_p,2 + Lw_p,3 + Lw_p,4) / 4)`` (8 bits, 1 to 223). On both ends the last of
the four dones can fall in the clock of the move, and on the master it always does. Let L be the second
smallest of L_0 to L_3
(with equal values counted separately). Every pair takes the same bin, the number of i from 0 to 6 with
L < thresh_i, where thresh_0 to thresh_6 are the fields of ``BIN_THRESH0`` and ``BIN_THRESH1``. The
thresholds decrease with i, so bin 0 is the shortest cable. One bin serves the four pairs, read from
the second-lowest level, so that one weak or strong pair does not move it. When ``BIN_THRESH1.force_en`` is 1, every
pair takes the bin ``BIN_THRESH1.force_bin`` instead. The reset values of the thresholds are
``jj_preset_pkg::PresetThresh[v]`` for variant v.

**Entries.** The preset tables are the constants of the package ``jj_preset_pkg``, generated by
``dv/model/jj_preset_gen.py`` from the cable model of section 10 (section 10.8 gives their design). Each
variant v and bin b has nine entries e. Entries 0 to 7 are the phase classes, which split one symbol
period of sampling phase from the bin's class origin into eighths, and entry 8 is the bin's lock entry.
Every entry is designed for all cable lengths at which the bin can be read, and every class takes as its
cursor the sample of the arrival phase inside the symbol that starts at the origin. An entry holds 16 FFE
coefficients ``PresetFfe[v][b][e][i]`` (FFE format, cursor on tap 2), 16 DFE postcursors
``PresetDfe[v][b][e][n-1]`` (DFE format) and a slicer gain ``PresetGain[v][b][e]`` (slicer gain format,
unsigned). ``PresetCodeScale[32]`` (unsigned, 1.0 = 32768) scales the gain to the gain code, and
``PresetThresh[2][7]`` holds the default bin thresholds.

**Load path.** One load path serves the four pairs, so the table is read as a ROM, one coefficient of
each kind per clock. A load request names a set of pairs with one entry each. When the request is
raised in clock r (section 12.2), the m-th pair p of the set in increasing order (m = 0, 1, 2, 3) writes
index i = 0 to 15 of its entry e in clock r + 2 + 16 m + i:

* ``c_i = PresetFfe[v][b][e][i]`` and ``f_(i+1) = PresetDfe[v][b][e][i]``;
* with i = 0 also the slicer gain ``min(65535, rnd_15(PresetGain[v][b][e] * PresetCodeScale[g_p]))``, with
  g_p the gain code of pair p held in the clock before the write.

The two clocks between the request and the first write are the table read and the gain product, and the
write leaves the load path through a register, so the gain takes the code of the clock before the write.
Section 6.10 gives the filter side. The cancellers are not loaded, so the master's trained cancellers
stay valid through every load. A load of s pairs writes in 16 s clocks. A new request is raised only after
the last write of the one before, with one exception. The sequencer raises a request with an empty set
in every start clock, together with the preset request. A request ends every write of an earlier load
that would fall after its own clock, so no write of an earlier attempt follows the preset, and a request
with an empty set writes nothing.

**Loads at the move into timing.** In the clock of the move into the timing phase the sequencer causes
a load of every pair with its start entry, the bin of that clock, and the search state below. A pair p
whose bit of ``SEARCH_CFG.force_en`` is 1 takes its forced class ``SEARCH_CFG.class_p``. On the master
every other pair takes class 0. On the slave every other pair takes the lock entry, so that the timing
pair locks at the phase that the lock entry was designed for, and the other pairs decide on the same
entry until their own search.

**Phase-class search.** The searched pairs are the pairs whose bit of ``SEARCH_CFG.force_en`` is 0, and
on the slave also other than ``ADAPT_CTRL.timing_pair``. A search has eight class steps k = 0 to 7 and a
final step. Each step causes a load (the load of the move into timing is step 0 of the master's first
search), and its settle lasts 16 s + 8 x ``SEARCH_CFG.settle`` clocks from the clock that causes the load
(settle 0 acts as 1), with s the number of pairs loaded. Step k loads class k into the searched pairs.
In the last clock of a class step's settle the window restart is caused (section 12.2), so the class
window is one full estimator window (section 6.13) of the frozen entry. With the restart caused in
clock t, the first clock of the class window is t + 2, and a done flag in that clock or before belongs
to an earlier window. At the first clock from t + 3 on in which the estimator's done flag is 1, the
class step ends: for every searched pair p, when k is 0 or mse_p is below the score of pair p, the score
takes mse_p and the best class of pair p takes k, so the lower class wins a tie. In the same clock the next step is caused. After class 7, the scores of
the pairs that are not searched take their mse_p, every pair's signal level takes sig_p, and the final
step loads every searched pair with its best class. A step that loads no pair causes no request and
settles for 8 x ``SEARCH_CFG.settle`` clocks. The search ends in the last clock of the final step's
settle, and the timing exit (section 12.3) is evaluated in that clock on the scores and signal levels.
When the exit is not taken, the next search starts in the same clock with its step 0.

On the master the first search starts at the move into timing. On the slave the load of the move into
timing settles like a step (16 x 4 + 8 x ``SEARCH_CFG.settle`` clocks from the clock of the move), so
that its writes end before any other request. A search then starts in the first clock of the timing
phase, after that settle, in which no search runs, the acquisition flag of the timing loop is 0 and
the estimator shows, at a counted done of that clock, mse_p below ``SEQ_THRESH0.timing`` for the
timing pair, so the loop has settled on its tracking bias. A search runs from the clock after the
clock that causes its step 0 to the clock in which it ends, and the search state of section 12.1 is 1
in exactly these clocks. The DC restore is then held and every lane class stays disabled, so each
window measures the entry alone. A phase move ends a search. With the default window of 1024 clocks
and a settle of 64 clocks a search of four pairs takes about 9,400 clocks (8 class steps of 1154 clocks
and a final settle of 128).

Each entry's slicer gain brings the far end to symbol level, so the windows of the classes compare
directly. A pair whose best class wraps from 7 to 0 takes its cursor one sample later than a pair of
the next class down, which the deskew search absorbs as one symbol of skew (section 6.12). The entry of
every pair at its last load, and whether a search runs, are shown in ``CLASS_STATUS`` from the clock
after the clock that causes the load. ``CLASS_STATUS`` is 0 after a core reset.

The bins and line levels are held from the edge that ends the clock of the move, so ``BIN_STATUS`` and
``LINE_LEVEL`` show those of the last load from the load clock on. Both are 0 after a core reset and
keep their values otherwise.

12.6 Overload, link fail and events
-----------------------------------

**Overload.** In every phase after the gain phase the gain code is held and the sequencer handles
overload within the phase. The persistence count K counts consecutive overload windows that end with an
overload event (section 6.1), and it reaches a value in the clock of that event. A window end without an
event clears it. When K reaches ``SEQ_CFG.ovl_persist`` (0 acts as 1), K restarts, and with the pairs
flagged in ``OVL_FLAGS`` in that clock:

* if a flagged pair has gain code 0, the minimum-gain overload event is raised in the next clock. The
  link stays up, because the decoder runs through the rare clipping of a short cable at code 0, and the
  MSE link-fail rule decides whether the link is lost;
* if a flagged pair has a gain code above 0 and ``SEQ_CFG.ovl_steps`` gain steps have already been taken
  in this attempt, the attempt fails with code 9;
* otherwise, if a flagged pair has a gain code above 0, the overload step is taken: each such pair gets a
  gain-down request (section 6.1), the schedule restart request of section 6.10 is raised, the step
  count increments and a settle interval of ``SEQ_DWELL.ovl_settle`` x U clocks (0 acts as 1 unit)
  starts in the clock after. During it overload windows are not counted and the trellis phase runs at
  training refresh (``data_mode`` acts as 0).

The first rule can apply together with the second or third. The overload step applies together with an
exit, and it is not taken in a clock that moves to the hold-off or idle (section 12.2). K, the settle interval and the count of
gain steps carry across phase moves and restart with every attempt. Because each overload window is
longer than a 64-symbol burst, a burst alone never reaches the persistence count at its default of 3.

**Link fail.** A link-fail request of the monitor (section 13.4) in the trellis phase retrains the link
(section 12.2).

**Events and status.** Every event of the sequencer is raised in the first clock after the move or rule
that causes it, the clock in which the status first shows the move. Each counter takes its event at the
edge that ends the event clock, like the counters of the monitor (section 13.5). Entering the trellis
phase raises the link-up event and leaving it raises the link-down event. A failure increments
``SEQ_COUNT.failures``, a retrain ``SEQ_COUNT.retrains``, and the minimum-gain overload event
``OVL_MIN`` and sets ``IRQ_STATUS.ovl_min``. The link time count is 0 in the start clock that
follows idle and increments in every later clock until the sequencer returns to idle, across hold-offs,
so a retrain does not restart it. ``LINK_TIME`` takes the count of the first trellis clock.
``SEQ_STATUS.attempts`` is 0 in the start clock that follows idle and increments with every move from a
start clock into the gain phase, saturating at 255. ``rx_status`` is registered, so in clock c + 1 it
shows ``loc_rcvr_ok`` = 1 when the phase of clock c is decision or trellis, the phase of clock c, and
the fail flag of clock c. ``SEQ_STATUS`` shows the values held in the clock in which the transfer is
first selected, one clock ahead of ``rx_status`` and ``STATUS.loc_rcvr_ok``. In test mode
``SEQ_STATUS.loc_rcvr_ok`` is ``CTRL.loc_ok`` in every clock in which the path runs, and 0 otherwise.

12.7 Proof
----------

A SymbiYosys proof of the sequencer, at a unit of 4 clocks and 4-bit timeout and attempt fields, shows
that from the first gain clock of an attempt the sequencer reaches the trellis phase, the hold-off or
idle within L x U clocks, for every input sequence. The same property runs as concurrent SVA in
Verilator.

13 Monitor
==========

The monitor watches the slicer error, the slicer input and the decoder output of a running link. It holds
the error and signal estimator of section 6.13, flags impulses and holds adaptation while they last,
counts error propagation and path breaks, detects loss of signal and decides link fail. Every rule below
is evaluated in clock c on the values held in clock c, and the move it causes takes effect at the edge
that ends clock c. While the path is stopped every state of the monitor except its counters and
``MON_STATUS.los`` and ``mse_alarm`` is at its reset value, and a stopped clock causes no event. The
impulse detector (F, T, H and R below) and the results of the estimator are the exception, because they
leave the monitor through registers. They keep their values in the first stopped clock and take their
reset values at the edge that ends it. An event or request that a running clock causes for the next
clock is raised in that clock even when the path has stopped in it.

13.1 Arming
-----------

The trellis state of clock c is ``CTRL.trellis_en`` as it acts in clock c, with the path running (the
trellis phase in automatic mode, section 12.1). The monitor is armed in every clock whose trellis state is
1, and the impulse detector works while the monitor is armed and ``MON_CFG.imp_en`` is 1. Before the
trellis phase the slicer error is large by nature, also in the decision phase, where the far end's coded
data meets the three-level slicer. A detector armed there would spend its flag and leave the first window
of the trellis phase unprotected.

13.2 Impulse detector and hold
------------------------------

A big error is a slicer error e_p (section 6.5) with abs(e_p) >= ``MON_CFG.imp_level``, in units of
1/128 symbol. Let n(c) be the number of pairs with a big error visible in clock c when the monitor is
armed in clock c, and 0 when it is not, and S(c) the sum of n over the eight clocks c - 8 to c - 1.
Clocks before c0, clocks in which the path was stopped and clocks in which the monitor was not armed
count 0, so the errors of the decision phase never reach the first trellis clocks. The detector holds a
flag F, a length count T, a tail count H and a rearm bit R, with F = 0, T = 0, H = 0 and R = 1 at reset
and from the second stopped clock on. In the first stopped clock they keep their values, and none of
the rules below applies.

* **Raise.** When F = 0, the detector works, R = 1 and S(c) >= ``MON_CFG.imp_count`` (0 acts as 1), F
  becomes 1 and T becomes 0.
* **End.** When F = 1 and the detector does not work, or S(c) = 0, or T = ``MON_CFG.imp_length`` - 1
  (0 acts as 1), F becomes 0, H becomes 16 (``ImpTail``) and R becomes 0. Otherwise, while F = 1, T
  increments.
* **Tail.** When F = 0 and H is not 0, H decrements.
* **Rearm.** R becomes 1 in a clock in which the hold is 0 and either the detector does not work or
  the estimator's done flag is 1, that is when a full window has been measured after the hold. A flag
  therefore never rises while a tail runs.

The impulse hold is 1 in every clock in which F = 1 or H is not 0. So a flag lasts at most
``MON_CFG.imp_length`` clocks (default 96, slightly longer than a 64-symbol burst), and the hold at most
16 clocks longer. The detection latency is covered by the tail, which is longer than both the
eight-clock detection window and the error age of the adaptation command. While the hold is 1:

* adaptation and DC restore hold (section 6.10);
* the timing loop's frequency integrator and gear count hold, and the detector term leaves the phase
  accumulator (section 6.11);
* the estimator restarts its window in every clock (section 6.13), so its results stay at the values of
  the last window measured before the impulse;
* overload windows that count a sample in such a clock end without an overload (section 6.1).

After the flag ends, no new flag can be raised until the tail has run out and then either a full
estimator window has been measured or the detector has been off. A lasting disturbance therefore
releases every hold within ``MON_CFG.imp_length`` + 16 clocks, after which its windows raise the MSE and
the link-fail rule retrains the link. The clocks of a burst that come before the flag rises (at most
eight with the defaults at 0 dB) are not held.

The impulse event is raised in the clock after a raise, which is the first clock with F = 1 unless the
path has stopped. It increments ``MON_EVENTS.impulses`` and sets ``IRQ_STATUS.impulse``.

13.3 Error propagation and path breaks
--------------------------------------

The pair map carries the tentative decision b of every pair (section 6.5) through the deskew FIFOs and
the map exactly as it carries y, with the same inversion, so ``tent_l[k] = u_l * b_(m_l)[k -
SKEW.(m_l)]`` is presented with y_l[k] and reads 0 where y_l[k] reads 0. The monitor delays it by the
decoder latency (``lat_decoder``, 20 for EDGE and 28 for REACH) to the clock that presents rx_symbol for
index k.

A mismatch is a clock in which ``rx_valid`` is 1 and ``rx_symbol`` differs from the delayed tent_l on some
pair. The run count is 0 at reset and while the path is stopped, becomes 0 after every clock without a
mismatch, and increments with every mismatch, saturating at 15. A propagation event is raised in the
clock after the mismatch that brings the run count to ``MON_CFG.prop_run`` (0 acts as 1), so a run of
mismatches raises at most one event. It increments ``MON_EVENTS.prop_runs`` and sets
``IRQ_STATUS.propagation``. Isolated mismatches are the decoder correcting the tail slicer and are not
counted.

A path break of the decoder (section 6.7) in a clock with ``rx_valid`` = 1 is an event of that clock. It
increments ``PATH_BREAKS`` at the edge that ends the clock and sets ``IRQ_STATUS.path_break``.

13.4 Loss of signal, MSE alarm and link fail
--------------------------------------------

Every clock in which the path runs and the estimator's done flag is 1 presents the results of a window
(section 6.13). In such a clock:

* loss of signal is every pair at sig_p < ``SEQ_THRESH1.signal``, and ``MON_STATUS.los`` takes its value;
* a window is bad when some pair has mse_p > ``SEQ_THRESH1.retrain`` or the window shows loss of signal;
* when the monitor is armed, ``MON_STATUS.mse_alarm[p]`` takes the value of mse_p >
  ``MON_THRESH.mse_alarm``, and if any of them is 1 an MSE alarm event is raised in the next clock. It
  increments ``MON_ALARMS.mse_alarms`` and sets ``IRQ_STATUS.mse_alarm``.

A done counts for link fail when the trellis state is 1 in its clock and in the two clocks before,
because a window that ended before the second clock of the trellis state belongs to an earlier phase
(the sequencer's window restart reaches the estimator in the first trellis clock, section 12.2). The bad-window count
(``MON_STATUS.bad_windows``) is 0 at reset and in every clock whose trellis state is 0, and at a counted
done it increments (saturating at 15) when the window is bad and becomes 0 otherwise. The link-fail
request leaves the monitor through a register. It is raised in the clock after a counted bad done whose
count, including that window, is at least ``SEQ_CFG.retrain_windows`` (0 acts as 1), and it reaches the
sequencer in that clock (section 12.2). The request is also the link-fail event, which increments
``MON_ALARMS.link_fails``. In test mode the request is counted but retrains nothing, and every further
bad window requests it again.

13.5 Counters
-------------

Every counter of the monitor is 16 bits wide, saturates at 65535, is cleared by the core reset and by
``COMMIT.clear`` (section 9.3) and keeps its value while the path is stopped. Each counter takes its event at the
edge that ends the clock in which the event is raised (the event clock), so an event in the clock of a
clear is counted after the clear.

13.6 Proof
----------

A SymbiYosys proof of the impulse detector at full widths shows, for every input sequence with a
constant ``MON_CFG.imp_length``, that a flag lasts at most ``MON_CFG.imp_length`` clocks (0 acts as 1),
that the hold lasts at most 16 clocks longer and that no flag rises in the clock after one with R = 0.
A second proof, of the whole monitor at full widths, shows for every input sequence that
``MON_STATUS.bad_windows`` is 0 in every clock whose trellis state is 0, that a counted done raises it by
one when the window is bad, saturating at 15, and clears it otherwise, that it holds between counted
dones, and that the link-fail request is raised exactly in the clock after a counted bad done whose
count, including that window, reaches ``SEQ_CFG.retrain_windows`` (0 acts as 1).
