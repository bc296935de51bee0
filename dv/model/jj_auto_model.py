#!/usr/bin/env python3
# =============================================================================
# jj_auto_model.py
# Automatic-mode receive path with the startup sequencer
# =============================================================================
"""Bit-exact receive path in automatic mode (CTRL.auto = 1).

Whole trace::

    result = run_auto(adc, tx, link_enable, master_select, registers, variant="edge",
                      writes=None, retrains=(), coefficients=None, phase_initial=0)

adc [n, 4], tx [n, 4], link_enable [n] and master_select [n] are the port
values of every clock of the trace, from the clock in which link_enable is
first 1 at the port. registers maps every shadowed offset to its active word
(rm.SHADOW offsets, as returned by jj_rx_model.replay_regs()). writes maps a
clock to the APB coefficient writes stored in it, [(class name, pair, index,
value)], retrains lists the access clocks of COMMIT.retrain writes (each acts
one clock later), coefficients are the used values held in clock 0 with clear
guard bits (reset values when None), and phase_initial is the phase code held
in clock 0.

The result holds per clock: "valid", "rx" [n, 4], "pga" [n, 4], "phase",
"rx_status", "checksums" and "held_checksums" [n, 5], "seq_phase" (the phase held, 8 for the
hold-off), "running", "enables" (the lane classes the sequencer enables), "stages" [n, 2] (the
schedule stage of the main and of the canceller count in each clock, 0 while stopped), and "attempts", a list of dicts with the first clock
c0, the number of clocks the path ran, the failure code or None, the
clock and valid flag of every search done, and the applied map and found
flag of the deskew search when the path stopped.

Trace replay::

    report = replay(trace_path, regs_path, variant, limit=10, retrains=(), master=None, link=False)
    report, result = replay_auto(trace, registers, variant, coefficients=None, retrains=(), limit=10)

replay() takes a 36-column automatic-mode trace (or a 33-column test-mode
one, passed on to jj_rx_model.replay_test()) and its regs.txt. It replays
columns 1 to 8, 29 and 30 and the coefficient writes of columns 22 and 23,
and compares rx_valid, rx_symbol while valid, pga_gain, phase_code (from
clock 1), rx_status, the CTRL, ADAPT_CTRL and FREEZE words, the checksums
of the used and of the held values and irq in every clock. With link set
the trace must be a 36-column one, as each end of the back-to-back
testbench writes. IRQ_MASK is the value regs.txt leaves, and IRQ_STATUS is
taken as 0 in the first clock. report holds "passed", "compared" and "mismatches" per
signal, "first" (the first mismatching clocks as (clock, signal, text)),
"first_by_signal" and "attempts". From the command line::

    python3 dv/model/jj_rx_model.py replay TRACE REGS --variant edge [--retrain CLOCK] [--link]

exits with 0 on a match, 1 on a mismatch and 2 when the files cannot be
replayed.
"""
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
import jj_decoder_model as decoder  # noqa: E402
import jj_deskew_model as deskew  # noqa: E402
import jj_monitor_model as mon  # noqa: E402
import jj_rx_model as rm  # noqa: E402
import jj_seq_model as seq  # noqa: E402
import jj_timing_model as timing  # noqa: E402

SYNC_STAGES  = 2
SEARCH_AGE   = 9
DETECTOR_AGE = 10
SAMPLE_PAD   = 256
TAIL_ROWS    = rm.DFE_TAPS + 4


def _clip(value, low, high):
    return np.minimum(np.maximum(value, low), high)


class FlywheelGenerator(rm.ReferenceGenerator):
    """Reference generator with the flywheel input of the slave's echo phase."""

    def observe(self, index, value, flywheel=0):
        if flywheel and self.state == self.LOCKED:
            self.bit(index)
            self.count += 1
            self.misses = 0
            if self.count == rm.REF_WINDOW:
                self.count = 0
            return
        super().observe(index, value)


def map_of_registers(config):
    return {"phys": [int(v) for v in config["map_phys"]], "invert": [int(v) for v in config["map_invert"]],
            "skew": [int(v) for v in config["skew"]], "reference": 0}


def reference_sources_of(current):
    """(logical pair, sign) that supplies r_p of every physical pair, or None."""
    sources = []
    for physical in range(rm.NUM_PAIRS):
        logical = next((pair for pair in range(rm.NUM_PAIRS) if current["phys"][pair] == physical), None)
        sources.append(None if logical is None else (logical, -1 if current["invert"][logical] else 1))
    return sources


# -----------------------------------------------------------------------------
# Path of one attempt
# -----------------------------------------------------------------------------
class Path:
    """Sample buffers and pipeline state of the path from one start to its stop."""

    def __init__(self, block, length, master):
        self.block = block
        variant = block.variant
        fig = rm.figures(variant)
        self.taps = fig["echo_taps"]
        self.first = fig["dfe_first"]
        self.post = decoder.variant_figures(variant)["post"]
        self.master = master
        rows = SAMPLE_PAD + length + TAIL_ROWS
        self.rows = rows
        self.r = -1
        pad = SAMPLE_PAD

        # sample buffers, sample k at row pad + k
        self.source = np.zeros((rows, rm.SOURCE_COLUMNS), dtype=np.int64)
        self.source_flat = self.source.reshape(-1)
        self.x = self.source[:, rm.SOURCE_X:rm.SOURCE_X + rm.NUM_PAIRS]
        self.txp = self.source[:, rm.SOURCE_T:rm.SOURCE_T + rm.NUM_PAIRS]
        end = min(length, block.n - block.clock_now)
        self.txp[pad:pad + end] = block.tx[block.clock_now:block.clock_now + end]
        pairs_of = np.array([[(pair + 1 + path) % rm.NUM_PAIRS for path in range(rm.NEXT_PATHS)]
                             for pair in range(rm.NUM_PAIRS)])
        self.txn = self.txp[:, pairs_of]
        self.w = self.source[:, rm.SOURCE_W:rm.SOURCE_W + rm.NUM_PAIRS]
        self.phi = self.source[:, rm.SOURCE_PHI:rm.SOURCE_PHI + rm.NUM_PAIRS]
        self.tau_sign = self.source[:, rm.SOURCE_TAU:rm.SOURCE_TAU + rm.NUM_PAIRS]
        shape = (rows, rm.NUM_PAIRS)
        self.s = np.zeros(shape, dtype=np.int64)
        self.re = np.zeros(shape, dtype=np.int64)
        self.rn = np.zeros(shape, dtype=np.int64)
        self.z = np.zeros(shape, dtype=np.int64)
        self.y = np.zeros(shape, dtype=np.int64)
        self.d = np.zeros(shape, dtype=np.int64)
        self.b = np.zeros(shape, dtype=np.int64)
        self.e = np.zeros(shape, dtype=np.int64)
        self.ref = np.zeros(shape, dtype=np.int64)
        self.tail_acc = np.zeros(shape, dtype=np.int64)
        self.head_acc = np.zeros(shape, dtype=np.int64)
        self.y_log = np.zeros((length, rm.NUM_PAIRS), dtype=np.int64)
        self.tent_log = np.zeros((length, rm.NUM_PAIRS), dtype=np.int64)
        self.fd = np.zeros((length, rm.NUM_PAIRS, self.post), dtype=np.int64)
        self.trellis = np.zeros(length, dtype=bool)
        self.dc = np.zeros(rm.NUM_PAIRS, dtype=np.int64)
        self.zero_sign = np.zeros(rm.NUM_PAIRS, dtype=np.int64)

        # front-end windows
        self.ovl_count = [0] * rm.NUM_PAIRS
        self.ovl_held = False
        self.agc_sum = [0] * rm.NUM_PAIRS
        self.agc_held = False
        self.hold_before = 0

        # reference generator, timing detector and deskew FIFO clears
        self.generator = FlywheelGenerator(master)
        self.cleared = [0] * rm.NUM_PAIRS
        self.map_before = None
        self.u = 0
        self.dwell = 0
        self.canceller_dwell = 0
        self.stage_before = 0
        self.canceller_stage_before = 0
        self.ctl_before = None
        self.lock_before = 0

    # -- overload window of sample r - 2, visible in clock r; the sample was counted in clock r - 1
    def overload(self, r):
        block = self.block
        sample = r - 2
        if sample < 0:
            return False, False, None
        adc = block.adc[block.c0 + sample]
        self.ovl_held = self.ovl_held or bool(self.hold_before)
        for pair in range(rm.NUM_PAIRS):
            value = int(adc[pair])
            if value == -512 or value == 511:
                self.ovl_count[pair] += 1
            self.agc_sum[pair] += abs(int(self.x[SAMPLE_PAD + sample, pair]))
        mask = block.ovl_mask
        if sample & mask != mask:
            return False, False, None
        threshold = block.config["ovl_thresh"]
        flags = [int(threshold != 0 and count >= threshold and not self.ovl_held) for count in self.ovl_count]
        self.ovl_count = [0] * rm.NUM_PAIRS
        self.ovl_held = False
        return True, any(flags), flags

    # -- AGC step of sample r - 2 at the end of clock r
    def agc(self, r, ctl, over, codes, impulse_hold=0):
        block = self.block
        sample = r - 2
        self.agc_held = self.agc_held or bool(impulse_hold)
        if sample < 0:
            return codes
        mask = block.agc_mask
        agc_end = sample & mask == mask
        blocked = agc_end and self.agc_held
        if agc_end:
            self.agc_held = False
        if not ctl["agc_en"] or blocked:
            if agc_end:
                self.agc_sum = [0] * rm.NUM_PAIRS
            return codes
        config = block.config
        target = block.agc_target
        hysteresis = config["agc_hyst"]
        attack = config["agc_attack"]
        codes = list(codes)
        for pair in range(rm.NUM_PAIRS):
            if over is not None and over[pair]:
                codes[pair] = max(0, codes[pair] - attack)
            elif agc_end:
                mean = self.agc_sum[pair] >> block.agc_log2
                if mean > target + hysteresis:
                    codes[pair] = max(0, codes[pair] - 1)
                elif mean + hysteresis < target:
                    codes[pair] = min(rm.GAIN_MAX, codes[pair] + 1)
        if agc_end:
            self.agc_sum = [0] * rm.NUM_PAIRS
        return codes

    def visible(self, r):
        """Words of sample r - 9 visible in clock r: e, d, b and r (zero before sample 0)."""
        row = SAMPLE_PAD + r - SEARCH_AGE
        return self.e[row], self.d[row], self.b[row], self.ref[row]

    def detector(self, r, pair, rho):
        row = SAMPLE_PAD + r - DETECTOR_AGE
        return timing.detector(int(self.d[row, pair]), int(self.phi[row, pair]), int(self.d[row - 1, pair]),
                               int(self.phi[row - 1, pair]), rho)

    # -- one clock of the path
    def clock(self, r, ctl, current, schedule_restart, impulse_hold=0):
        """Clock c0 + r with the controls, map and impulse hold held in it.

        The stage of the clock, the dwell count and the command use the
        controls of the clock before, which the path keeps itself.
        """
        block = self.block
        pad = SAMPLE_PAD
        bank = block.bank
        coef = block.coef
        taps = self.taps
        first = self.first
        x = self.x
        self.r = r
        ctl_before = self.ctl_before
        if ctl_before is None or rm.schedule_restarts(ctl_before["mode"], ctl["mode"]):
            self.dwell = 0
        if ctl_before is None or ctl.get("canceller_start"):
            self.canceller_dwell = 0
        stage, canceller_stage = (int(value) for value in rm.schedule_stages(
            [self.dwell, self.canceller_dwell], [ctl["data_mode"]] * 2, block.config["step_t1"],
            block.config["step_t2"]))
        locked = self.generator.locked
        mode = ctl["mode"]
        ffe_coef, gain_coef, echo_coef, next_coef, dfe_coef = (coef[name] for name in rm.CLASSES)
        lo_eq, hi_eq = block.eq_range

        # decoder postcursors and the deskew FIFO clears of this clock
        if self.map_before is not None:
            for pair in range(rm.NUM_PAIRS):
                if current["skew"][pair] != self.map_before["skew"][pair]:
                    self.cleared[pair] = r

        # DC restore and input register, with the controls of the clock before
        lag = r - rm.DC_DELAY
        if (lag >= 0 and ctl_before["dc_en"] and not (block.freeze >> rm.FREEZE_BIT["dc"]) & 1
                and not self.hold_before and (ctl_before["mode"] != rm.MODE_REFERENCE or self.lock_before)):
            self.dc = _clip(self.dc + np.sign(self.e[pad + lag])
                            * (block.dc_step >> block.steps["dc"][self.stage_before]), block.dc_low, block.dc_high)
        clock = block.c0 + r
        if clock < block.n:
            x[pad + r] = _clip(block.adc[clock] - ((self.dc + (1 << (rm.DC_SHIFT - 1))) >> rm.DC_SHIFT),
                               -512, 511)

        # replicas of sample r + 1 with the canceller coefficients of this clock; the replica of
        # sample 0 meets only symbols of negative index and stays zero
        sample = r + rm.CAN_COEF_LEAD
        if 0 < sample and block.c0 + sample < block.n:
            row = pad + sample
            top = row - rm.ECHO_LAG - block.align
            raw = np.einsum("pj,jp->p", echo_coef, self.txp[top:top - taps:-1])
            self.re[row] = _clip((raw + 8) >> rm.CAN_SHIFT, block.rep_low, block.rep_high)
            raw = np.einsum("pqj,jpq->p", next_coef, self.txn[top:top - rm.NEXT_TAPS:-1])
            self.rn[row] = _clip((raw + 8) >> rm.CAN_SHIFT, block.rep_low, block.rep_high)

        # residual of sample r - 2
        sample = r - rm.REPLICA_CLOCK
        if sample >= 0:
            row = pad + sample
            self.w[row] = _clip(rm.SUM_SCALE * x[row] - self.re[row] - self.rn[row], block.res_low, block.res_high)

        # FFE of sample r - 4
        sample = r - 4
        if sample >= 0:
            top = pad + sample + rm.FFE_CURSOR
            raw = np.einsum("pi,ip->p", ffe_coef, self.w[top:top - rm.FFE_TAPS:-1])
            self.s[pad + sample] = _clip((raw + (1 << (rm.FFE_SHIFT - 1))) >> rm.FFE_SHIFT, block.sum_low,
                                         block.sum_high)

        # slicer gain of sample r - 6
        sample = r - 6
        if sample >= 0:
            self.z[pad + sample] = _clip((self.s[pad + sample] * gain_coef + (1 << (rm.GAIN_SHIFT - 1)))
                                         >> rm.GAIN_SHIFT, lo_eq, hi_eq)

        # DFE products of the feedback symbol first visible in this clock
        sample = r - rm.DFE_FEEDBACK
        if sample >= 0:
            row = pad + sample
            products = dfe_coef[:, 1:] * self.phi[row][:, None]
            self.tail_acc[row + first:row + rm.DFE_TAPS + 1] += products[:, first - 1:].T
            self.head_acc[row + 1:row + first] += products[:, :first - 1].T

        # pair map of sample r - 9, with the map held in this clock
        sample = r - SEARCH_AGE
        if sample >= 0:
            for logical in range(rm.NUM_PAIRS):
                physical = current["phys"][logical]
                delay = current["skew"][physical]
                if sample - delay < 0 or r - delay < self.cleared[physical]:
                    value = 0
                    tentative = 0
                else:
                    value = int(self.y[pad + sample - delay, physical])
                    tentative = int(self.b[pad + sample - delay, physical])
                    if current["invert"][logical]:
                        value = -value
                        tentative = -tentative
                self.y_log[sample, logical] = min(hi_eq, max(lo_eq, value))
                self.tent_log[sample, logical] = tentative
                self.fd[sample, logical] = dfe_coef[physical, 1:self.post + 1]

        # slicer of sample r - 8
        sample = r - rm.DFE_LEVEL_LAG
        if sample >= 0:
            row = pad + sample
            level = 2 if ctl["five_level"] else 1
            y_word = _clip(self.z[row] - ((self.tail_acc[row] + 8) >> rm.DFE_SHIFT), lo_eq, hi_eq)
            d_word = _clip((16 * y_word - self.head_acc[row] + 8) >> rm.DFE_SHIFT, lo_eq, hi_eq)
            b_word = _clip((d_word + 64) >> 7, -level, level)
            reference = np.zeros(rm.NUM_PAIRS, dtype=np.int64)
            if locked:
                before = self.map_before if self.map_before is not None else current
                sources = reference_sources_of(before)
                reference[:] = [0 if item is None
                                else item[1] * self.generator.symbol(item[0], sample + before["skew"][pair])
                                for pair, item in enumerate(sources)]
            target = reference if (locked and mode == rm.MODE_REFERENCE) else b_word
            self.phi[row] = target
            self.ref[row] = reference
            if mode == rm.MODE_ZERO:
                self.e[row] = d_word
            else:
                self.e[row] = _clip(d_word - rm.EQ_ONE * target, lo_eq, hi_eq)
                self.tau_sign[row] = np.sign(target)
            self.y[row] = y_word
            self.d[row] = d_word
            self.b[row] = b_word

        # reference observation of b[r - 9], with the map and reference pair held in this clock
        sample = r - rm.DFE_FEEDBACK
        if sample >= 0:
            reference = current.get("reference", 0)
            lead = current["phys"][reference]
            sign = -1 if current["invert"][reference] else 1
            self.generator.reference = reference
            self.generator.observe(sample + current["skew"][lead], sign * int(self.b[pad + sample, lead]),
                                   ctl["flywheel"])

        # command of this clock, built from the controls of the clock before
        changed = False
        if ctl_before is not None and ctl_before["run"] and not self.hold_before:
            enables = ctl_before["adapt_en"]
            if (enables and (not ctl_before["data_mode"] or r % rm.PHASE_COUNT < rm.DATA_ACTIVE)
                    and (ctl_before["mode"] != rm.MODE_REFERENCE or self.lock_before)):
                frozen = block.freeze
                enabled = tuple(name for name in rm.CLASSES
                                if (enables >> rm.ENABLE_BIT[name]) & 1 and not (frozen >> rm.FREEZE_BIT[name]) & 1)
                slot = r % rm.SLOTS
                hold = block.timing_pair if ctl_before["timing_hold"] else None
                key = (slot, enabled, self.stage_before, self.canceller_stage_before, hold)
                plan = block.plans.get(key)
                if plan is None:
                    plan = rm.lane_plan(block.table, slot, enabled, self.stage_before, hold, block.steps,
                                        block.leaks, first, self.canceller_stage_before)
                    block.plans[key] = plan
                if plan["flat"].size:
                    sample = r - rm.ERROR_AGE
                    sign = np.sign(self.e[pad + sample]) if sample >= 0 else self.zero_sign
                    flat = plan["flat"]
                    regressor = self.source_flat[(pad + sample) * rm.SOURCE_COLUMNS + plan["offset"]]
                    bank[flat] = rm.apply_lanes(bank[flat], sign[plan["pair"]], regressor, plan)
                    changed = True

        self.trellis[r] = bool(ctl["trellis_en"])
        self.ctl_before = ctl
        self.stage_before = stage
        self.canceller_stage_before = canceller_stage
        self.lock_before = locked
        self.map_before = current
        self.hold_before = impulse_hold
        self.dwell = 0 if schedule_restart else min(self.dwell + 1, rm.DWELL_MAX)
        self.canceller_dwell = 0 if schedule_restart else min(self.canceller_dwell + 1, rm.DWELL_MAX)
        return changed, stage

    def restart_generator(self):
        self.generator = FlywheelGenerator(self.master)

    def decode(self, variant):
        """(rx [R, 4], valid [R], path break [R], tent [R, 4]) by path clock for the R clocks the path ran.

        tent is the tentative quartet delayed to the clock that presents rx_symbol of its index.
        """
        runs = self.r + 1
        latency = decoder.lat_total(variant)
        rx = np.zeros((runs, rm.NUM_PAIRS), dtype=np.int64)
        valid = np.zeros(runs, dtype=bool)
        broken = np.zeros(runs, dtype=bool)
        tent = np.zeros((runs, rm.NUM_PAIRS), dtype=np.int64)
        count = max(0, runs - latency)
        tent[latency:latency + count] = self.tent_log[:count]
        emission = self.trellis[latency:latency + count]
        if count == 0 or not emission.any():
            return rx, valid, broken, tent
        depth = decoder.variant_figures(variant)["depth"]
        last = int(np.flatnonzero(emission)[-1])
        size = min(last + depth + 1, runs - SEARCH_AGE)
        enable = np.zeros(size, dtype=bool)
        enable[:min(size, count)] = emission[:min(size, count)]
        rx_index, valid_index, break_index = decoder.decode(self.y_log[:size], self.fd[:size], enable, variant)
        shown = min(size, count)
        rx[latency:latency + shown] = rx_index[:shown]
        valid[latency:latency + shown] = valid_index[:shown]
        broken[latency:latency + shown] = break_index[:shown]
        return rx, valid, broken, tent


# -----------------------------------------------------------------------------
# Whole block
# -----------------------------------------------------------------------------
class Block:
    """Sequencer, path, front end, timing loop and coefficients of one block."""

    def __init__(self, adc, tx, registers, variant, coefficients, presets=None):
        self.adc = np.asarray(adc, dtype=np.int64)
        self.tx = np.asarray(tx, dtype=np.int64)
        self.n = self.adc.shape[0]
        self.variant = variant
        self.presets = presets
        self.registers = dict(registers)
        if seq.REG_BIN_THRESH0 not in self.registers:
            self.registers.update(seq.bin_thresh_resets(self._tables()))
        config = rm.decode_config(self.registers)
        self.config = config
        self.seq_fields = seq.seq_fields(self.registers)
        self.timing_fields = timing.timing_fields(self.registers[rm.REG_TIMING_CFG],
                                                  self.registers.get(seq.REG_TIMING_CFG1, 0))
        self.deskew_fields = deskew.deskew_fields(self.registers[rm.REG_DESKEW_CFG])
        self.freeze = int(config["freeze"])
        self.timing_pair = int(config["timing_pair"])
        self.align = int(config["align_delay"])
        self.dc_step = int(config["dc_step"])
        self.steps = {name: [int(v) for v in config["steps"][name]] for name in config["steps"]}
        self.leaks = {name: int(config["leak"][name]) for name in rm.CLASSES}
        self.ovl_mask = (1 << max(rm.MIN_WIN_LOG2, int(config["ovl_win_log2"]))) - 1
        self.agc_log2 = max(rm.MIN_WIN_LOG2, int(config["agc_win_log2"]))
        self.agc_mask = (1 << self.agc_log2) - 1
        self.eq_range = (-(1 << (rm.EQ_W - 1)), (1 << (rm.EQ_W - 1)) - 1)
        self.dc_low, self.dc_high = -(1 << (rm.DC_W - 1)), (1 << (rm.DC_W - 1)) - 1
        self.sum_low, self.sum_high = -(1 << (rm.SUM_W - 1)), (1 << (rm.SUM_W - 1)) - 1
        self.res_low, self.res_high = -(1 << (rm.RES_W - 1)), (1 << (rm.RES_W - 1)) - 1
        self.rep_low, self.rep_high = -(1 << (rm.REP_W - 1)), (1 << (rm.REP_W - 1)) - 1
        self.registers_map = map_of_registers(config)

        # The lanes update the held values in bank. The filters and the decoder
        # postcursors read the used values in used_bank.
        start = rm.reset_coefficients(variant) if coefficients is None else coefficients
        self.bank, self.held, self.starts = rm.coefficient_bank(rm.full_coefficients(start), variant)
        self.guard = rm.guard_bank(variant)
        self.used_bank, self.coef, _ = rm.coefficient_bank(rm.used_coefficients(self.held), variant)
        weights = rm.checksum_weights(variant)
        self.weight_bank, _, _ = rm.coefficient_bank(weights, variant)
        self.class_starts = [self.starts[name] for name in rm.CHECKSUM_ORDER]
        reset_bank, _, _ = rm.coefficient_bank(rm.full_coefficients(rm.reset_coefficients(variant)), variant)
        self.reset_bank = reset_bank
        self.table = rm.lane_table(variant, self.align, self.starts)
        self.plans = {}
        self.c0 = 0
        self.clock_now = 0

    def refresh(self):
        """Used values from the held values, after any change of the held values."""
        np.right_shift(self.bank, self.guard, out=self.used_bank)

    def checksum(self):
        return np.add.reduceat(self.weight_bank * self.used_bank, self.class_starts)

    def held_checksum(self):
        return np.add.reduceat(self.weight_bank * self.bank, self.class_starts)

    def _tables(self):
        if self.presets is None:
            self.presets = seq.preset_tables(self.variant)
        return self.presets

    def load_entry(self, pair, chosen, entry, index, code):
        """One write of the load path: c_i, f_(i+1) and with index 0 the slicer gain, guard bits cleared."""
        tables = self._tables()
        self.held["ffe"][pair, index] = int(tables["ffe"][chosen][entry][index]) << rm.GUARD_BITS["ffe"]
        self.held["dfe"][pair, index + 1] = int(tables["dfe"][chosen][entry][index]) << rm.GUARD_BITS["dfe"]
        if index == 0:
            self.held["gain"][pair] = seq.entry_gain(tables, chosen, entry, code) << rm.GUARD_BITS["gain"]

    def write_flat(self, name, pair, index):
        place = (pair,) + (tuple(index) if name == "next" else (() if name == "gain" else (index,)))
        return self.starts[name] + int(np.ravel_multi_index(place, self.coef[name].shape))


def run_auto(adc, tx, link_enable, master_select, registers, variant="edge", writes=None, retrains=(),
             coefficients=None, phase_initial=0, keep_words=False, clears=(), presets=None):
    """Run a whole automatic-mode trace (see the module docstring).

    keep_words adds the y [R, 4] and y_log [R, 4] words by sample of each attempt to its entry. clears
    lists the access clocks of COMMIT.clear writes, and like retrains they act one clock later. presets replaces the preset tables of the package (see
    jj_seq_model.preset_tables()).
    """
    block = Block(adc, tx, registers, variant, coefficients, presets)
    n = block.n
    link_enable = np.asarray(link_enable, dtype=np.int64)
    master_select = np.asarray(master_select, dtype=np.int64)
    if link_enable.shape != (n,) or master_select.shape != (n,):
        raise ValueError("link_enable and master_select must have one value per clock")
    writes = writes or {}
    retrain_clocks = {int(clock) + 1 for clock in retrains}
    write_plan = {int(clock): [(block.write_flat(name, pair, index), int(value) << rm.GUARD_BITS[name])
                               for name, pair, index, value in items] for clock, items in writes.items()}

    config = block.config
    ctrl_word = block.registers[rm.REG_CTRL]
    auto = (ctrl_word >> 5) & 1
    if not auto:
        raise ValueError("CTRL.auto is 0, so the trace is not an automatic-mode trace")
    override_en = int(config["gain_ovr_en"])
    override_codes = [int(v) for v in config["gain_ovr"]]
    phase_ovr_en = int(config["phase_ovr_en"])
    phase_ovr = int(config["phase_ovr"])
    map_ovr = block.seq_fields["map_ovr"]

    sequencer = seq.Sequencer(seq.seq_fields(block.registers))
    watch = mon.Monitor(config["monitor"])
    estimator = watch.estimator
    clear_clocks = {int(clock) + 1 for clock in clears}
    loop = timing.TimingLoop(block.timing_fields, phase_initial)
    search = deskew.DeskewSearch(0, block.deskew_fields)
    stopped_codes = override_codes if override_en else [rm.GAIN_RESET] * rm.NUM_PAIRS
    codes = list(stopped_codes)
    previous_codes = list(codes)
    running_sum = block.checksum()
    running_held = block.held_checksum()
    status = 0

    out_valid = np.zeros(n, dtype=bool)
    out_rx = np.zeros((n, rm.NUM_PAIRS), dtype=np.int64)
    out_pga = np.zeros((n, rm.NUM_PAIRS), dtype=np.int64)
    out_phase = np.zeros(n, dtype=np.int64)
    out_status = np.zeros(n, dtype=np.int64)
    out_sums = np.zeros((n, len(rm.CHECKSUM_ORDER)), dtype=np.int64)
    out_held = np.zeros((n, len(rm.CHECKSUM_ORDER)), dtype=np.int64)
    out_seq = np.zeros(n, dtype=np.int64)
    out_running = np.zeros(n, dtype=bool)
    out_hold = np.zeros(n, dtype=np.int64)
    out_link_fail = np.zeros(n, dtype=np.int64)
    out_tent = np.zeros((n, rm.NUM_PAIRS), dtype=np.int64)
    out_break = np.zeros(n, dtype=bool)
    out_seq_status = np.zeros(n, dtype=np.int64)
    out_estimates = np.zeros((n, 3, rm.NUM_PAIRS), dtype=np.int64)
    out_bins = np.zeros((n, rm.NUM_PAIRS), dtype=np.int64)
    out_levels = np.zeros((n, rm.NUM_PAIRS), dtype=np.int64)
    out_class = np.zeros(n, dtype=np.int64)
    out_enables = np.zeros(n, dtype=np.int64)
    out_stages = np.zeros((n, 2), dtype=np.int64)
    load_plan = {}
    bin_status = [0] * rm.NUM_PAIRS
    level_status = [0] * rm.NUM_PAIRS
    events = np.zeros((n + 1, mon.IRQ_BITS), dtype=np.int64)
    attempts = []
    path = None
    zero_words = [0] * rm.NUM_PAIRS

    def finish(path, search):
        rx, valid, broken, tent = path.decode(variant)
        runs = path.r + 1
        out_rx[block.c0:block.c0 + runs] = rx
        out_valid[block.c0:block.c0 + runs] = valid
        out_break[block.c0:block.c0 + runs] = broken
        out_tent[block.c0:block.c0 + runs] = tent
        attempts[-1].update(clocks=runs, map=dict(search.applied), found=search.found)
        if keep_words:
            attempts[-1].update(y=path.y[SAMPLE_PAD:SAMPLE_PAD + runs].copy(), y_log=path.y_log[:runs].copy())

    for clock in range(n):
        block.clock_now = clock
        le_sync = int(link_enable[clock - SYNC_STAGES]) if clock >= SYNC_STAGES else 0
        ms_sync = int(master_select[max(0, clock - SYNC_STAGES)])

        # values held in this clock
        state = sequencer.state
        running = sequencer.running
        reported = sequencer.phase
        fail_held = sequencer.fail_flag
        role = sequencer.role
        ctl = sequencer.controls()
        ctl["canceller_start"] = int(running and state == seq.ECHO and not role and sequencer.phase_count == 0)
        hold = watch.hold
        out_hold[clock] = hold
        out_pga[clock] = codes
        out_phase[clock] = loop.code
        out_status[clock] = status
        out_sums[clock] = running_sum
        out_held[clock] = running_held
        out_seq[clock] = state
        out_running[clock] = running
        out_seq_status[clock] = sequencer.status_word()
        out_estimates[clock] = (estimator.mse, estimator.sig, estimator.corr)
        out_bins[clock] = bin_status
        out_levels[clock] = level_status
        out_class[clock] = sequencer.class_status()
        out_enables[clock] = ctl["adapt_en"] if running else 0
        block.agc_target = block.seq_fields["master_target"] if role else int(config["agc_target"])

        # the path starts with a fresh search and stops with its decoder run
        if running and path is None:
            block.c0 = clock
            path = Path(block, n - clock, role)
            search = deskew.DeskewSearch(role, block.deskew_fields)
            attempts.append({"c0": clock, "clocks": 0, "failure": None, "searches": [], "role": role,
                             "bins": None, "levels": None, "loads": [], "move_clock": None, "move_codes": None})
        if not running and path is not None:
            finish(path, search)
            path = None
        current = block.registers_map if map_ovr else search.applied
        r = clock - block.c0

        # inputs of the sequencer
        if running:
            window_end, event, flags = path.overload(r)
            e_vis, d_vis, b_vis, r_vis = path.visible(r)
            data_hits = [abs(int(value)) >= seq.DATA_LEVEL for value in d_vis]
            locked = path.generator.locked
        else:
            window_end, event, flags = False, False, None
            e_vis = d_vis = b_vis = r_vis = zero_words
            data_hits = [False] * rm.NUM_PAIRS
            locked = False
        search_done, search_valid = search.status()
        if search_done:
            attempts[-1]["searches"].append((clock, bool(search_valid)))
        seen = watch.evaluate(running, ctl["trellis_en"], e_vis, d_vis, clock in clear_clocks, r_vis)
        out_link_fail[clock] = seen["link_fail"]
        events[clock, mon.IRQ_IMPULSE] = seen["impulse"]
        events[clock, mon.IRQ_MSE_ALARM] = seen["mse_alarm"]
        events[clock, mon.IRQ_OVERLOAD] = int(bool(window_end and event))
        requests = sequencer.clock({
            "enabled": le_sync == 1, "master": ms_sync, "codes": codes, "previous_codes": previous_codes,
            "window_end": window_end, "event": event, "flags": flags or zero_words,
            "mse": estimator.mse, "sig": estimator.sig, "corr": estimator.corr, "done": estimator.done,
            "locked": locked, "search_done": search_done, "search_valid": search_valid,
            "timing_acquire": loop.acquiring, "data_hits": data_hits,
            "retrain": clock in retrain_clocks and running, "link_fail": seen["link_fail"],
        })
        if sequencer.pending["startup_fail"] and attempts:
            attempts[-1]["failure"] = sequencer.fail_code
        if sequencer.pending["bins"] is not None:
            bin_status = list(sequencer.pending["bins"])
            level_status = list(sequencer.pending["levels"])
            if attempts:
                attempts[-1].update(bins=bin_status, levels=level_status, move_clock=clock, move_codes=list(codes))
        if requests["load"] is not None:
            # a new request ends the writes of an earlier load after its own clock
            load_plan = {when: plan for when, plan in load_plan.items() if when <= clock}
            for write in seq.load_writes(requests["load"], clock):
                load_plan.setdefault(write[0], []).append(write[1:] + (requests["load"]["bin"],))
            if attempts and any(requests["load"]["pairs"]):
                attempts[-1]["loads"].append((clock, requests["load"]))
        events[clock, mon.IRQ_LINK_UP] = requests["link_up"]
        events[clock, mon.IRQ_LINK_DOWN] = requests["link_down"]
        events[clock, mon.IRQ_STARTUP_FAIL] = requests["startup_fail"]
        events[clock, mon.IRQ_OVL_MIN] = requests["ovl_min"]

        # path and the units around it
        changed = False
        if running:
            changed, _ = path.clock(r, ctl, current, requests["schedule_restart"], hold)
            out_stages[clock] = (path.stage_before, path.canceller_stage_before)
            next_codes = path.agc(r, ctl, flags if window_end else None, codes, hold)
            for pair in range(rm.NUM_PAIRS):
                if requests["gain_down"][pair]:
                    next_codes[pair] = max(0, next_codes[pair] - 1)
            if override_en:
                next_codes = list(override_codes)
            loop_runs = bool(ctl["timing_en"]) and not ms_sync and not phase_ovr_en
            rho = loop.bias(loop_runs)
            u = path.detector(r, block.timing_pair, rho) if r >= DETECTOR_AGE else 0
            watch.advance(requests["window_restart"])
            search.clock(True, requests["search_start"], b_vis)
            if search_done and search_valid:
                path.restart_generator()
        else:
            next_codes = list(stopped_codes)
            u = 0
            loop_runs = False
            watch.advance(0)
            search.clock(False, 0, zero_words)
        freeze = int(hold or ctl["timing_freeze"])
        loop.clock(running, loop_runs, u, phase_ovr_en, phase_ovr, freeze)
        if requests["map_clear"]:
            search.clear_map()

        # coefficient writes, then the load path and the preset, at the end edge
        for flat, value in write_plan.get(clock, ()):
            block.bank[flat] = value
            changed = True
        for pair, entry, index, chosen in load_plan.pop(clock, ()):
            block.load_entry(pair, chosen, entry, index, previous_codes[pair])
            changed = True
        if requests["preset"]:
            block.bank[:] = block.reset_bank
            changed = True
        if changed:
            block.refresh()
            running_sum = block.checksum()
            running_held = block.held_checksum()
        previous_codes = codes
        codes = next_codes

        status = int(reported >= seq.DECISION) | (reported << 1) | (fail_held << 4)

    if path is not None:
        finish(path, search)

    # decoder-side monitor rules and the interrupt line
    prop_count, prop_event = mon.propagation(out_running, out_valid, out_rx, out_tent,
                                             config["monitor"]["prop_run"])
    events = events[:n]
    events[:, mon.IRQ_PATH_BREAK] = mon.path_break_events(out_valid, out_break)
    events[:, mon.IRQ_PROPAGATION] = prop_event
    irq, irq_status = mon.irq_line(events, int(block.registers.get(rm.REG_IRQ_MASK, 0)))
    path_breaks = mon.counter_series(events[:, mon.IRQ_PATH_BREAK], sorted(clear_clocks))
    prop_runs = mon.counter_series(prop_event, sorted(clear_clocks))
    return {"valid": out_valid, "rx": out_rx, "pga": out_pga, "phase": out_phase, "rx_status": out_status,
            "checksums": out_sums, "seq_phase": out_seq, "running": out_running, "attempts": attempts,
            "held_checksums": out_held,
            "sequencer": sequencer, "monitor": watch, "hold": out_hold, "link_fail": out_link_fail,
            "tent": out_tent, "path_break": out_break, "prop_count": prop_count, "events": events, "irq": irq,
            "irq_status": irq_status, "path_breaks": path_breaks, "prop_runs": prop_runs,
            "seq_status": out_seq_status, "bins": out_bins, "levels": out_levels, "estimates": out_estimates,
            "class_status": out_class, "enables": out_enables, "stages": out_stages}


# -----------------------------------------------------------------------------
# Trace replay
# -----------------------------------------------------------------------------
AUTO_COLUMNS    = 36
COL_LINK_ENABLE = 29
COL_MASTER      = 30
COL_RX_STATUS   = 31
COL_IRQ         = 32
COL_HELD        = slice(33, 36)
CONTROL_COLUMNS = ((rm.COL_CTRL, rm.REG_CTRL), (rm.COL_ADAPT_CTRL, rm.REG_ADAPT_CTRL), (rm.COL_FREEZE, rm.REG_FREEZE))


def read_auto_trace(path, columns=AUTO_COLUMNS):
    """An automatic-mode trace as an int array [n, 36]."""
    trace = rm.read_trace(path, columns)
    ports = trace[:, COL_LINK_ENABLE:COL_MASTER + 1]
    if np.any((ports != 0) & (ports != 1)):
        raise ValueError(f"{path}: link_enable and master_select must be 0 or 1")
    if trace[0, COL_LINK_ENABLE] != 1:
        raise ValueError(f"{path}: link_enable must be 1 in the first clock of an automatic-mode trace")
    return trace


def compare_auto(trace, result, registers, limit=10):
    """Compare a trace [n, 36] with run_auto() results, as rm.compare_trace() does."""
    if trace.shape[1] != AUTO_COLUMNS:
        raise ValueError(f"{trace.shape[1]} trace columns, {AUTO_COLUMNS} expected")
    n = trace.shape[0]
    clocks = np.arange(n)
    expected_words = np.array([registers[offset] for _, offset in CONTROL_COLUMNS], dtype=np.int64)
    model = {
        "rx_valid":  result["valid"].astype(np.int64),
        "rx":        result["rx"],
        "pga":       result["pga"],
        "phase":     result["phase"],
        "rx_status": result["rx_status"],
        "config":    np.tile(expected_words, (n, 1)),
        "coef":      result["checksums"],
        "held":      result["held_checksums"][:, rm.HELD_ORDER],
        "irq":       result["irq"],
    }
    traced = {
        "rx_valid":  trace[:, rm.COL_VALID],
        "rx":        trace[:, rm.COL_RX],
        "pga":       trace[:, rm.COL_PGA],
        "phase":     trace[:, rm.COL_PHASE],
        "rx_status": trace[:, COL_RX_STATUS],
        "config":    trace[:, rm.COL_CTRL:rm.COL_FREEZE + 1],
        "coef":      trace[:, rm.COL_CHECKSUMS],
        "held":      trace[:, COL_HELD],
        "irq":       trace[:, COL_IRQ],
    }
    masks = {
        "rx_valid":  np.ones(n, dtype=bool),
        "rx":        result["valid"],
        "pga":       np.ones(n, dtype=bool),
        "phase":     clocks >= 1,
        "rx_status": np.ones(n, dtype=bool),
        "config":    np.ones(n, dtype=bool),
        "coef":      np.ones(n, dtype=bool),
        "held":      np.ones(n, dtype=bool),
        "irq":       np.ones(n, dtype=bool),
    }
    report = {"clocks": n, "compared": {}, "mismatches": {}, "first": [], "first_by_signal": {}, "problems": []}
    for signal in model:
        differs = model[signal] != traced[signal]
        if differs.ndim > 1:
            differs = differs.any(axis=1)
        bad = np.flatnonzero(masks[signal] & differs)
        report["compared"][signal] = int(masks[signal].sum())
        report["mismatches"][signal] = int(bad.size)
        entries = [(int(clock), signal, f"trace {np.atleast_1d(traced[signal][clock]).tolist()} "
                                        f"model {np.atleast_1d(model[signal][clock]).tolist()}")
                   for clock in bad[:limit]]
        report["first_by_signal"][signal] = entries
        report["first"].extend(entries)
    report["first"].sort()
    report["first"] = report["first"][:limit]
    report["passed"] = not any(report["mismatches"].values())
    return report


def replay_auto(trace, registers, variant, coefficients=None, retrains=(), limit=10):
    """Replay an automatic-mode trace array [n, 36] with the active words and coefficients of its start."""
    trace = np.asarray(trace, dtype=np.int64)
    writes = rm.trace_writes(trace, variant)
    result = run_auto(trace[:, rm.COL_ADC], trace[:, rm.COL_TX], trace[:, COL_LINK_ENABLE], trace[:, COL_MASTER],
                      registers, variant, writes=writes, retrains=retrains, coefficients=coefficients,
                      phase_initial=int(trace[0, rm.COL_PHASE]))
    report = compare_auto(trace, result, registers, limit)
    report["variant"] = variant
    report["attempts"] = result["attempts"]
    return report, result


def replay(trace_path, regs_path, variant, limit=10, retrains=(), master=None, check=False, link=False):
    """Replay a trace file against its regs.txt and return the report.

    A 36-column trace is replayed in automatic mode, a 33-column one in test
    mode (master gives master_select there, as in jj_rx_model.run_case()).
    link refuses any trace other than a 36-column automatic-mode one, as the
    back-to-back testbench writes.
    """
    columns = rm.trace_columns(trace_path)
    if columns == rm.TRACE_COLUMNS and not link:
        report = rm.replay_test(trace_path, regs_path, variant, limit, check, master)
        report["mode"] = "test"
        return report
    active, coefficients, regs = rm.replay_regs(regs_path, variant)
    trace = read_auto_trace(trace_path)
    report, _ = replay_auto(trace, active, variant, coefficients, retrains, limit)
    report["mode"] = "automatic"
    report["engine"] = True
    report["compared"]["regs"] = regs["checked"]
    report["mismatches"]["regs"] = len(regs["mismatches"])
    report["unchecked_reads"] = regs["unchecked"]
    report["first"] = [(-1, "regs", text) for text in regs["mismatches"][:limit]] + report["first"]
    report["passed"] = report["passed"] and not regs["mismatches"]
    return report


def print_auto_report(report, stream=sys.stdout):
    if report.get("mode") == "test":
        rm.print_report(report, stream)
        return
    print(f"variant {report['variant']}, {report['clocks']} clocks, automatic mode", file=stream)
    for attempt in report["attempts"]:
        failure = "" if attempt["failure"] is None else f", failure code {attempt['failure']}"
        applied = attempt.get("map")
        mapping = "" if applied is None else (f", map phys={applied['phys']} invert={applied['invert']} "
                                              f"skew={applied['skew']} reference={applied['reference']}")
        print(f"  attempt from clock {attempt['c0']}, {attempt['clocks']} clocks{failure}{mapping}", file=stream)
    print(f"{'signal':10s} {'compared':>10s} {'mismatches':>11s}", file=stream)
    for signal, count in report["compared"].items():
        print(f"{signal:10s} {count:10d} {report['mismatches'][signal]:11d}", file=stream)
    if report["unchecked_reads"]:
        print(f"{report['unchecked_reads']} reads of live registers were not checked", file=stream)
    for clock, signal, detail in report["first"]:
        where = "regs" if clock < 0 else f"clock {clock}"
        print(f"  {where}: {signal} {detail}", file=stream)
    for problem in report["problems"]:
        print(f"  {problem}", file=stream)
    print("PASS" if report["passed"] else "FAIL", file=stream)


def main(argv=None):
    import argparse
    parser = argparse.ArgumentParser(prog="jj_rx_model.py replay",
                                     description="Replay a 33- or 36-column trace against the bit-exact model.")
    parser.add_argument("trace")
    parser.add_argument("regs")
    parser.add_argument("--variant", required=True, choices=sorted(rm.FIGURES))
    parser.add_argument("--limit", type=int, default=10, help="mismatches listed")
    parser.add_argument("--retrain", type=int, action="append", default=[],
                        help="access clock of a COMMIT.retrain write, acting one clock later (repeatable)")
    parser.add_argument("--master", type=int, choices=(0, 1), help="master_select of a test-mode trace")
    parser.add_argument("--link", action="store_true",
                        help="36-column automatic-mode trace of one end of the back-to-back testbench")
    args = parser.parse_args(argv)
    try:
        report = replay(args.trace, args.regs, args.variant, args.limit, args.retrain, args.master,
                        link=args.link)
    except (OSError, ValueError, AssertionError) as error:
        print(f"FAIL: {error}", file=sys.stderr)
        return 2
    print_auto_report(report)
    return 0 if report["passed"] else 1


if __name__ == "__main__":
    sys.exit(main())
