#!/usr/bin/env python3
# =============================================================================
# jj_rx_model.py
# Bit-exact receive path and trace comparison
# =============================================================================
"""Bit-exact model of the receive path, its adaptation and the trace check.

Adaptation study::

    result = adapt(adc, tx, registers=None, coefficients=None, variant="edge", master=1, writes=None, full=None,
                   loads=None)

adc [n, 4] and tx [n, 4] are the ADC samples and local transmit symbols of
clocks c0 .. c0 + n - 1 (tx all zero for a far-end-only channel). registers
maps register offsets to words and defaults to the reset values. The CTRL,
ADAPT_CTRL and FREEZE words may be arrays of n words, one per clock, every
other register is fixed. The path is taken to run in every clock.
coefficients holds the initial values, either as the window array
[class, pair, tap field] of shape [5, 4, 256] (class w[12:10], pair w[9:8]
and tap field w[7:0] of the word index, unmapped entries zero) or as a dict by
class name as from reset_coefficients(). It defaults to the reset values.
master is the synchronized master_select. writes maps a clock to APB
coefficient writes stored in it, [(class name, pair, index, value)].
Coefficients and writes carry the used bits, as the APB port does. full,
when given, holds the full-precision start values by class name, guard bits
included, and replaces coefficients. loads maps a clock to the writes of
the load path stored in it, as from entry_load_writes().

The result holds "window" (final used bits, [5, 4, 256]), "coefficients"
(the same by class name), "full" (final full-precision values), "e" and "d" (slicer error e_p[k] and slicer input
d_p[k] per sample, [n, 4], 2^-7 symbol), "lock" and "stage" per clock (the
stage of the clock before, as ADAPT_STATUS shows it),
"checksums" of the used values and "held_checksums" of the full-precision
values per clock [n, 5], and "words" (every word of the path).
The last ten samples see the coefficients held from clock c0 + n on.
slicer_mse(e, start, stop) gives the MSE per pair in symbol units. The
decoder is not run, so simulate() with the final coefficients gives the
decisions.

Trace replay of either mode (automatic mode in jj_auto_model.py)::

    python3 dv/model/jj_rx_model.py replay TRACE REGS --variant edge
    python3 dv/model/jj_rx_model.py --variant edge --case DIR
"""
import argparse
import functools
import json
import pathlib
import re
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
import jj_decoder_model as decoder  # noqa: E402
import jj_monitor_model as monitor_model  # noqa: E402
import jj_seq_model as seq_model  # noqa: E402
import jj_timing_model as timing  # noqa: E402

# -----------------------------------------------------------------------------
# Variant figures
# -----------------------------------------------------------------------------
FIGURES = {
    "edge":  {"echo_taps": 128, "dfe_first": 2, "id_variant": 0},
    "reach": {"echo_taps": 192, "dfe_first": 3, "id_variant": 1},
}

NUM_PAIRS     = 4
FFE_TAPS      = 16
FFE_CURSOR    = 2
NEXT_PATHS    = 3
NEXT_TAPS     = 64
DFE_TAPS      = 16
ECHO_LAG      = 1
REPLICA_CLOCK = 2
CAN_COEF_LEAD = 1
DC_DELAY      = 9
DFE_LEVEL_LAG = 8
PGA_DELAY     = 3
GAIN_RESET    = 16
GAIN_MAX      = 31
PHASE_STEPS   = 128
COUNTER_MAX   = 0xFFFF
MIN_WIN_LOG2  = 4

ADC_W         = 10
RES_W         = 14
SUM_W         = 16
REP_W         = 20
EQ_W          = 12
DC_W          = 24
FFE_COEF_W    = 16
CAN_COEF_W    = 18
GAIN_W        = 16
DFE_COEF_W    = 14

SUM_SCALE     = 16
FFE_SHIFT     = 13
CAN_SHIFT     = 4
GAIN_SHIFT    = 16
DFE_SHIFT     = 4
DC_SHIFT      = 14
EQ_ONE        = 128


def per_clock(value, n):
    """A configuration field as an array over clocks c0 .. c0 + n - 1."""
    value = np.asarray(value)
    if value.ndim == 0:
        return np.full(n, value.item())
    if value.shape[0] != n:
        raise ValueError(f"per-clock field has {value.shape[0]} clocks, {n} expected")
    return value


def figures(variant):
    if variant not in FIGURES:
        raise ValueError(f"variant must be 'edge' or 'reach', not {variant!r}")
    return FIGURES[variant]


# -----------------------------------------------------------------------------
# Fixed-point operators
# -----------------------------------------------------------------------------
def rnd(value, bits):
    return (np.asarray(value, dtype=np.int64) + (1 << (bits - 1))) >> bits


def sat(value, width):
    return np.clip(value, -(1 << (width - 1)), (1 << (width - 1)) - 1)


def _clip(value, low, high):
    return np.minimum(np.maximum(value, low), high)


# -----------------------------------------------------------------------------
# Register map
# -----------------------------------------------------------------------------
REG_ID           = 0x000
REG_CTRL         = 0x004
REG_COMMIT       = 0x008
REG_STATUS       = 0x00C
REG_IRQ_STATUS   = 0x010
REG_IRQ_MASK     = 0x014
REG_SHADOW_STATE = 0x018
REG_ALIGN        = 0x020
REG_PAIR_MAP     = 0x024
REG_SKEW         = 0x028
REG_PHASE_OVR    = 0x02C
REG_GAIN_OVR     = 0x030
REG_FREEZE       = 0x034
REG_AGC_CFG      = 0x038
REG_OVL_CFG      = 0x03C
REG_DC_CFG       = 0x040
REG_ADAPT_CTRL   = 0x044
REG_STEP_TIME    = 0x048
REG_STEP_FFE     = 0x04C
REG_STEP_GAIN    = 0x050
REG_STEP_ECHO    = 0x054
REG_STEP_NEXT    = 0x058
REG_STEP_DFE     = 0x05C
REG_STEP_DC      = 0x060
REG_LEAK         = 0x064
REG_OVL_FLAGS    = 0x080
REG_OVL_EVENTS   = 0x084
REG_GAIN_CODE    = 0x088
REG_PHASE_CODE   = 0x08C
REG_PATH_BREAKS  = 0x090
REG_ADAPT_STATUS = 0x094
REG_TIMING_CFG   = 0x100
REG_SEQ_CFG      = 0x104
REG_SEQ_TIMEOUT0 = 0x108
REG_SEQ_TIMEOUT1 = 0x10C
REG_SEQ_DWELL    = 0x110
REG_SEQ_THRESH0  = 0x114
REG_SEQ_THRESH1  = 0x118
REG_SEQ_AGC      = 0x11C
REG_DESKEW_CFG   = 0x120
REG_MON_CFG      = 0x124
REG_MON_THRESH   = 0x128
REG_SEQ_STATUS   = 0x140
REG_SEQ_COUNT    = 0x144
REG_LINK_TIME    = 0x148
REG_TIMING_STATUS = 0x14C
REG_MSE_01       = 0x150
REG_MSE_23       = 0x154
REG_DESKEW_MAP   = 0x158
REG_DESKEW_SKEW  = 0x15C
REG_MON_STATUS   = 0x160
REG_MON_EVENTS   = 0x164
REG_MON_ALARMS   = 0x168
REG_TIMING_CFG1  = 0x180
REG_SEARCH_CFG   = 0x184
REG_CLASS_STATUS = 0x188

COEF_BASE        = 0x8000

# shadowed registers: (writable mask, reset value)
SHADOW = {
    REG_CTRL:      (0x0000_00FF, 0x0000_0020),
    REG_ALIGN:     (0x0000_0007, 0x0000_0000),
    REG_PAIR_MAP:  (0x0000_0FFF, 0x0000_00E4),
    REG_SKEW:      (0x0000_7777, 0x0000_0000),
    REG_PHASE_OVR: (0x0000_017F, 0x0000_0000),
    REG_GAIN_OVR:  (0x9F1F_1F1F, 0x1010_1010),
    REG_FREEZE:     (0x0000_003F, 0x0000_0000),
    REG_AGC_CFG:    (0x03FF_F3FF, 0x0208_A048),
    REG_OVL_CFG:    (0x000F_FFFF, 0x000A_0004),
    REG_DC_CFG:     (0x0000_00FF, 0x0000_0010),
    REG_ADAPT_CTRL: (0x0000_71F7, 0x0000_0002),
    REG_STEP_TIME:  (0xFFFF_FFFF, 0x1000_0400),
    REG_STEP_FFE:   (0x0000_FFFF, 0x0000_DCA8),
    REG_STEP_GAIN:  (0x0000_FFFF, 0x0000_CA86),
    REG_STEP_ECHO:  (0x0000_FFFF, 0x0000_A743),
    REG_STEP_NEXT:  (0x0000_FFFF, 0x0000_A865),
    REG_STEP_DFE:   (0x0000_FFFF, 0x0000_B975),
    REG_STEP_DC:    (0x0000_FFFF, 0x0000_0000),
    REG_LEAK:       (0x001F_00FF, 0x001E_0000),
    REG_TIMING_CFG:   (0xFFFF_FFFF, 0x2010_2739),
    REG_SEQ_CFG:      (0x01FF_FFFF, 0x0010_443A),
    REG_SEQ_TIMEOUT0: (0xFFFF_FFFF, 0x1080_FF20),
    REG_SEQ_TIMEOUT1: (0xFFFF_FFFF, 0x0780_80E0),
    REG_SEQ_DWELL:    (0xFFFF_FFFF, 0x1008_0460),
    REG_SEQ_THRESH0:  (0xFFFF_FFFF, 0x028F_0666),
    REG_SEQ_THRESH1:  (0xFFFF_FFFF, 0x0666_1000),
    REG_SEQ_AGC:      (0x0000_03FF, 0x0000_0010),
    REG_DESKEW_CFG:   (0x0000_FF0F, 0x0000_4008),
    REG_MON_CFG:      (0x1FFF_3FFF, monitor_model.MON_CFG_RESET),
    REG_MON_THRESH:   (0x0000_FFFF, monitor_model.MON_THRESH_RESET),
    seq_model.REG_SEQ_FAREND:  (0x0FFF_00FF, seq_model.SEQ_FAREND_RESET),
    seq_model.REG_BIN_THRESH0: (0xFFFF_FFFF, 0),
    seq_model.REG_BIN_THRESH1: (0x17FF_FFFF, 0),
    REG_TIMING_CFG1:  (0x0000_00FF, 0x0000_0000),
    REG_SEARCH_CFG:   (0xFF0F_7777, 0x0800_0000),
}

# registers that the trace gives per clock
PER_CLOCK_WORDS = (REG_CTRL, REG_ADAPT_CTRL, REG_FREEZE)

READ_ONLY = {REG_ID, REG_STATUS, REG_SHADOW_STATE, REG_OVL_FLAGS, REG_OVL_EVENTS, REG_GAIN_CODE,
             REG_PHASE_CODE, REG_PATH_BREAKS, REG_ADAPT_STATUS, REG_SEQ_STATUS, REG_SEQ_COUNT, REG_LINK_TIME,
             REG_TIMING_STATUS, REG_MSE_01, REG_MSE_23, REG_DESKEW_MAP, REG_DESKEW_SKEW, REG_MON_STATUS,
             REG_MON_EVENTS, REG_MON_ALARMS, seq_model.REG_BIN_STATUS, seq_model.REG_LINE_LEVEL,
             seq_model.REG_OVL_MIN, seq_model.REG_CORR_01, seq_model.REG_CORR_23, REG_CLASS_STATUS}

# live registers of the sequencer and its units, which regs.txt cannot place in time
LIVE_AUTO = (REG_SEQ_STATUS, REG_SEQ_COUNT, REG_LINK_TIME, REG_TIMING_STATUS, REG_MSE_01, REG_MSE_23,
             REG_DESKEW_MAP, REG_DESKEW_SKEW, seq_model.REG_BIN_STATUS, seq_model.REG_LINE_LEVEL,
             seq_model.REG_OVL_MIN, seq_model.REG_CORR_01, seq_model.REG_CORR_23, REG_CLASS_STATUS)

# monitor words before the path has run, with the detector's rearm bit at its reset value
MON_STATUS_STOPPED = 0x0000_0004
IRQ_MASK_BITS      = 0x1FF

CLASSES = ("ffe", "gain", "echo", "next", "dfe")

STEP_REGISTERS = {
    "ffe":  REG_STEP_FFE,
    "gain": REG_STEP_GAIN,
    "echo": REG_STEP_ECHO,
    "next": REG_STEP_NEXT,
    "dfe":  REG_STEP_DFE,
    "dc":   REG_STEP_DC,
}

# class: (name, width, signed)
COEF_CLASS = {
    0: ("ffe",  FFE_COEF_W, True),
    1: ("gain", GAIN_W,     False),
    2: ("echo", CAN_COEF_W, True),
    3: ("next", CAN_COEF_W, True),
    4: ("dfe",  DFE_COEF_W, True),
}


def reset_coefficients(variant):
    taps = figures(variant)["echo_taps"]
    ffe = np.zeros((NUM_PAIRS, FFE_TAPS), dtype=np.int64)
    ffe[:, FFE_CURSOR] = 8192
    return {
        "ffe":  ffe,
        "gain": np.full(NUM_PAIRS, 8192, dtype=np.int64),
        "echo": np.zeros((NUM_PAIRS, taps), dtype=np.int64),
        "next": np.zeros((NUM_PAIRS, NEXT_PATHS, NEXT_TAPS), dtype=np.int64),
        "dfe":  np.zeros((NUM_PAIRS, DFE_TAPS + 1), dtype=np.int64),
    }


def decode_words(ctrl, adapt, freeze):
    """Fields of CTRL, ADAPT_CTRL and FREEZE, each a word or an array of words over clocks."""
    ctrl = np.asarray(ctrl, dtype=np.int64)
    adapt = np.asarray(adapt, dtype=np.int64)
    freeze = np.asarray(freeze, dtype=np.int64)

    def field(word, shift, mask):
        value = (word >> shift) & mask
        return int(value) if value.ndim == 0 else value

    return {
        "run":          field(ctrl, 0, 1),
        "trellis_en":   field(ctrl, 1, 1),
        "agc_en":       field(ctrl, 2, 1),
        "dc_en":        field(ctrl, 3, 1),
        "loc_ok":       field(ctrl, 4, 1),
        "five_level":   field(ctrl, 7, 1),
        "freeze":       field(freeze, 0, 0x3F),
        "mode":         field(adapt, 0, 0x3),
        "data_mode":    field(adapt, 2, 1),
        "adapt_en":     field(adapt, 4, 0x1F),
        "timing_hold":  field(adapt, 12, 1),
        "timing_pair":  field(adapt, 13, 0x3),
    }


def decode_config(registers):
    """Active configuration fields from register words {offset: value}.

    CTRL, ADAPT_CTRL and FREEZE may be arrays of words over clocks.
    """
    pair_map = registers[REG_PAIR_MAP]
    skew = registers[REG_SKEW]
    phase = registers[REG_PHASE_OVR]
    gain = registers[REG_GAIN_OVR]
    agc = registers[REG_AGC_CFG]
    ovl = registers[REG_OVL_CFG]
    step_time = registers[REG_STEP_TIME]
    leak = registers[REG_LEAK]
    config = decode_words(registers[REG_CTRL], registers[REG_ADAPT_CTRL], registers[REG_FREEZE])
    config.update({
        "align_delay":  registers[REG_ALIGN] & 0x7,
        "map_phys":     [(pair_map >> (2 * pair)) & 0x3 for pair in range(NUM_PAIRS)],
        "map_invert":   [(pair_map >> (8 + pair)) & 0x1 for pair in range(NUM_PAIRS)],
        "skew":         [(skew >> (4 * pair)) & 0x7 for pair in range(NUM_PAIRS)],
        "phase_ovr":    phase & 0x7F,
        "phase_ovr_en": (phase >> 8) & 1,
        "gain_ovr":     [(gain >> (8 * pair)) & 0x1F for pair in range(NUM_PAIRS)],
        "gain_ovr_en":  (gain >> 31) & 1,
        "agc_target":   agc & 0x3FF,
        "agc_win_log2": (agc >> 12) & 0xF,
        "agc_hyst":     (agc >> 16) & 0xFF,
        "agc_attack":   (agc >> 24) & 0x3,
        "ovl_thresh":   ovl & 0xFFFF,
        "ovl_win_log2": (ovl >> 16) & 0xF,
        "dc_step":      registers[REG_DC_CFG] & 0xFF,
        "rho_trk":      registers.get(REG_TIMING_CFG1, 0) & 0xFF,
        "step_t1":      step_time & 0xFFFF,
        "step_t2":      (step_time >> 16) & 0xFFFF,
        "steps":        {name: [(registers[offset] >> (4 * stage)) & 0xF for stage in range(4)]
                         for name, offset in STEP_REGISTERS.items()},
        "leak":         {"ffe": leak & 0xF, "gain": (leak >> 4) & 0xF, "echo": 0, "next": 0,
                         "dfe": (leak >> 16) & 0x1F},
        "monitor":      monitor_model.monitor_fields(_scalar_words(registers)),
    })
    return config


def _scalar_words(registers):
    """Register words with reset values where missing, per-clock words left out."""
    words = {offset: reset for offset, (_, reset) in SHADOW.items()}
    words.update({offset: int(value) for offset, value in registers.items() if np.ndim(value) == 0})
    return words


def reset_config():
    return decode_config({offset: reset for offset, (_, reset) in SHADOW.items()})


def coefficient_address(address, variant):
    """(class name, pair, index) of a window address, or None when unmapped.

    index is the tap, (path, tap) for NEXT, or the postcursor number for DFE.
    """
    word = (address >> 2) & 0x1FFF
    klass = (word >> 10) & 0x7
    pair = (word >> 8) & 0x3
    tap = word & 0xFF
    if klass not in COEF_CLASS:
        return None
    name = COEF_CLASS[klass][0]
    if name == "ffe" and tap < FFE_TAPS:
        return name, pair, tap
    if name == "gain" and tap == 0:
        return name, pair, 0
    if name == "echo" and tap < figures(variant)["echo_taps"]:
        return name, pair, tap
    if name == "next" and (tap >> 6) < NEXT_PATHS:
        return name, pair, (tap >> 6, tap & 0x3F)
    if name == "dfe" and 1 <= tap <= DFE_TAPS:
        return name, pair, tap
    return None


class RegisterFile:
    """APB view of the shadow registers, the active set and the coefficients."""

    def __init__(self, variant):
        self.variant = variant
        self.shadow = {offset: reset for offset, (_, reset) in SHADOW.items()}
        self.shadow.update(seq_model.bin_thresh_resets(seq_model.preset_tables(variant)))
        self.active = dict(self.shadow)
        self.coefficients = reset_coefficients(variant)
        self.uncommitted = 0
        self.irq_mask = 0
        self.running = False

    def _coefficient_class(self, name):
        for klass, (class_name, width, signed) in COEF_CLASS.items():
            if class_name == name:
                return width, signed
        raise KeyError(name)

    def write(self, address, data):
        """Returns True when the access completes without PSLVERR."""
        address &= 0xFFFC
        data &= 0xFFFF_FFFF
        if address >= COEF_BASE:
            location = coefficient_address(address, self.variant)
            if location is None:
                return False
            name, pair, index = location
            width, signed = self._coefficient_class(name)
            value = data - (1 << 32) if signed and data >= (1 << 31) else data
            low, high = (-(1 << (width - 1)), (1 << (width - 1)) - 1) if signed else (0, (1 << width) - 1)
            if not low <= value <= high:
                return False
            store = self.coefficients[name]
            if name == "gain":
                store[pair] = value
            elif name == "next":
                store[pair, index[0], index[1]] = value
            else:
                store[pair, index] = value
            return True
        if address in SHADOW:
            mask, _ = SHADOW[address]
            self.shadow[address] = data & mask
            self.uncommitted = 1
            return True
        if address == REG_COMMIT:
            if data & 1:
                self.active = dict(self.shadow)
                self.uncommitted = 0
            return True
        if address == REG_IRQ_STATUS:
            return True
        if address == REG_IRQ_MASK:
            self.irq_mask = data & IRQ_MASK_BITS
            return True
        return False

    def read(self, address):
        """(modelled, PSLVERR, data) of a read before the path runs."""
        address &= 0xFFFC
        if address >= COEF_BASE:
            location = coefficient_address(address, self.variant)
            if location is None:
                return True, True, 0
            if self.running:
                return False, False, 0
            name, pair, index = location
            store = self.coefficients[name]
            if name == "gain":
                value = int(store[pair])
            elif name == "next":
                value = int(store[pair, index[0], index[1]])
            else:
                value = int(store[pair, index])
            return True, False, value & 0xFFFF_FFFF
        if address in SHADOW:
            return True, False, self.shadow[address]
        if address == REG_ID:
            return True, False, 0x4A4A_0100 | figures(self.variant)["id_variant"]
        if address == REG_COMMIT:
            return True, False, 0
        if address == REG_SHADOW_STATE:
            return True, False, self.uncommitted
        if address == REG_IRQ_MASK:
            return True, False, self.irq_mask
        if address in (REG_STATUS, REG_PHASE_CODE, REG_ADAPT_STATUS) + LIVE_AUTO:
            return False, False, 0
        if address in (REG_IRQ_STATUS, REG_OVL_FLAGS, REG_OVL_EVENTS, REG_GAIN_CODE, REG_PATH_BREAKS, REG_MON_STATUS,
                       REG_MON_EVENTS, REG_MON_ALARMS):
            # live words hold their stopped values until the path runs
            if self.running:
                return False, False, 0
            if address == REG_GAIN_CODE:
                config = decode_config(self.active)
                codes = config["gain_ovr"] if config["gain_ovr_en"] else [GAIN_RESET] * NUM_PAIRS
                return True, False, sum(code << (8 * pair) for pair, code in enumerate(codes))
            if address == REG_MON_STATUS:
                return True, False, MON_STATUS_STOPPED
            return True, False, 0
        return True, True, 0


def _regs_lines(path):
    """(line number, kind, address, data) of every command of regs.txt."""
    for number, raw in enumerate(pathlib.Path(path).read_text().splitlines(), start=1):
        line = raw.split("#", 1)[0].strip()
        if not line:
            continue
        fields = line.split()
        kind = fields[0].upper()
        try:
            if kind in ("W", "R") and len(fields) == 3:
                address, data = int(fields[1], 16), int(fields[2], 16)
            elif kind == "C" and len(fields) == 2:
                address, data = int(fields[1], 16), None
            else:
                raise ValueError
        except ValueError:
            raise ValueError(f"{path}:{number}: cannot parse {raw!r}") from None
        yield number, kind, address, data


def _check_read(registers, report, number, address, data):
    modelled, _, expected = registers.read(address)
    if not modelled:
        report["unchecked"] += 1
        return
    report["checked"] += 1
    if expected != data:
        report["mismatches"].append(
            f"regs.txt line {number}: read 0x{address:04X} expects 0x{data:08X}, model 0x{expected:08X}")


def replay_regs(path, variant):
    """Active words and coefficients after the whole of regs.txt, and the read report.

    This is the view of an automatic-mode run, whose regs.txt holds the
    configuration written and committed before the trace starts.
    """
    registers = RegisterFile(variant)
    report = {"checked": 0, "unchecked": 0, "mismatches": []}
    for number, kind, address, data in _regs_lines(path):
        if kind == "W":
            registers.write(address, data)
        elif kind == "R":
            _check_read(registers, report, number, address, data)
    coefficients = {name: value.copy() for name, value in registers.coefficients.items()}
    active = dict(registers.active)
    active[REG_IRQ_MASK] = registers.irq_mask
    return active, coefficients, report


def replay_test_regs(path, variant):
    """Active words and coefficients when the path starts in test mode, and the read report.

    Writes after the start may change CTRL, ADAPT_CTRL, FREEZE and the
    coefficients, which the trace gives clock by clock, so they are not
    applied here. A later commit that changes any other active register is
    refused, because the model cannot place it in time.
    """
    registers = RegisterFile(variant)
    report = {"checked": 0, "unchecked": 0, "mismatches": []}
    started = False
    start_coefficients = None
    start_active = None
    for number, kind, address, data in _regs_lines(path):
        if kind == "W":
            if started and (address & 0xFFFC) >= COEF_BASE:
                continue
            if started and (address & 0xFFFC) in (REG_IRQ_MASK, REG_IRQ_STATUS):
                raise ValueError(f"{path}:{number}: an interrupt write while the path runs, which the model "
                                 "cannot place in time")
            registers.write(address, data)
            if (address & 0xFFFC) != REG_COMMIT or not data & 1:
                continue
            if not started and registers.active[REG_CTRL] & 1:
                started = True
                registers.running = True
                start_active = dict(registers.active)
                start_active[REG_IRQ_MASK] = registers.irq_mask
                start_coefficients = {name: value.copy() for name, value in registers.coefficients.items()}
            elif started:
                changed = [f"0x{offset:03X}" for offset in SHADOW
                           if offset not in PER_CLOCK_WORDS and registers.active[offset] != start_active[offset]]
                if changed:
                    raise ValueError(f"{path}:{number}: a commit while the path runs changes {', '.join(changed)}, "
                                     "which the model holds fixed")
        elif kind == "R":
            _check_read(registers, report, number, address, data)
    if not started:
        raise ValueError(f"{path}: no commit sets CTRL.run, so the path never runs")
    return start_active, start_coefficients, report


def parse_regs(path, variant):
    """Replay regs.txt of a test-mode run. Returns (config, coefficients, read_report).

    config and coefficients are those active when the path starts (see
    replay_test_regs()).
    """
    active, coefficients, report = replay_test_regs(path, variant)
    config = decode_config(active)
    config["irq_mask"] = active.get(REG_IRQ_MASK, 0)
    return config, coefficients, report


# -----------------------------------------------------------------------------
# FIR parts
# -----------------------------------------------------------------------------
def _convolve_ahead(signal, taps, lead):
    """out[k] = sum_j taps[j] * signal[k + lead - j], signal zero outside [0, n)."""
    n = signal.shape[0]
    full = np.convolve(signal, taps)
    out = np.zeros(n, dtype=np.int64)
    first = max(0, -lead)
    last = min(n, full.shape[0] - lead)
    if last > first:
        out[first:last] = full[first + lead:last + lead]
    return out


def residual(x, r_echo, r_next):
    """w [n, 4], the front-end output at sum point scale less both replicas."""
    return sat(SUM_SCALE * np.asarray(x, dtype=np.int64) - r_echo - r_next, RES_W)


def ffe(w, coefficients):
    """s [n, 4] from w [n, 4]. Samples past the end of w are taken as zero."""
    w = np.asarray(w, dtype=np.int64)
    raw = np.stack([_convolve_ahead(w[:, pair], coefficients[pair], FFE_CURSOR)
                    for pair in range(NUM_PAIRS)], axis=1)
    return sat(rnd(raw, FFE_SHIFT), SUM_W)


def echo_replica(tx, coefficients, align):
    tx = np.asarray(tx, dtype=np.int64)
    raw = np.stack([_convolve_ahead(tx[:, pair], coefficients[pair], -ECHO_LAG - align)
                    for pair in range(NUM_PAIRS)], axis=1)
    return sat(rnd(raw, CAN_SHIFT), REP_W)


def next_replica(tx, coefficients, align):
    tx = np.asarray(tx, dtype=np.int64)
    raw = np.zeros(tx.shape, dtype=np.int64)
    for pair in range(NUM_PAIRS):
        for path in range(NEXT_PATHS):
            source = (pair + 1 + path) % NUM_PAIRS
            raw[:, pair] += _convolve_ahead(tx[:, source], coefficients[pair, path], -ECHO_LAG - align)
    return sat(rnd(raw, CAN_SHIFT), REP_W)


def slicer_gain(s, gain):
    return sat(rnd(np.asarray(s, dtype=np.int64) * np.asarray(gain, dtype=np.int64)[None, :], GAIN_SHIFT), EQ_W)


def five_level_control(controls):
    """M = 2 in test mode while CTRL.five_level or CTRL.trellis_en is 1."""
    return (np.asarray(controls["five_level"]) != 0) | (np.asarray(controls["trellis_en"]) != 0)


# -----------------------------------------------------------------------------
# Front end loop and tail DFE
# -----------------------------------------------------------------------------
def dc_amounts(config, controls):
    """DC step applied in each clock from c0 (0 when the DC class is off), without reference mode.

    The step of a clock comes from the controls and the stage of the clock before.
    """
    stages = np.concatenate([
        schedule_stages([0], controls["data_mode"][:1], config["step_t1"], config["step_t2"]),
        schedule_stages(dwell_counts(controls["mode"][1:]), controls["data_mode"][1:], config["step_t1"],
                        config["step_t2"])])[:-1]
    shifts = np.asarray(config["steps"]["dc"], dtype=np.int64)[stages]
    enabled = (controls["dc_en"][:-1] == 1) & (((controls["freeze"][:-1] >> FREEZE_BIT["dc"]) & 1) == 0)
    return np.where(enabled, int(config["dc_step"]) >> shifts, 0)


def equalize(adc, r_echo, r_next, config, coefficients, variant):
    """DC restore, sum, FFE and tail DFE, sample by sample, with fixed coefficients.

    The DC estimate closes a loop from the slicer error back to x nine samples
    later, so with dc_en set the FFE is evaluated inside the loop as well.
    Reference mode is not handled here (see engine()).
    """
    n = adc.shape[0]
    first = figures(variant)["dfe_first"]
    controls = clock_controls(config, n)
    if np.any(controls["mode"] == MODE_REFERENCE):
        raise ValueError("reference mode needs the clock-by-clock engine")
    five = five_level_control(controls)[1:]
    level = np.where(np.append(five, [five[-1]] * DFE_LEVEL_LAG)[DFE_LEVEL_LAG:], 2, 1)
    modes = controls["mode"][1:]
    zero_mode = np.append(modes, [modes[-1]] * DFE_LEVEL_LAG)[DFE_LEVEL_LAG:] == MODE_ZERO
    dc_amount = dc_amounts(config, controls)
    dc_en = bool(np.any(controls["dc_en"][1:]))
    ffe_coef = np.asarray(coefficients["ffe"], dtype=np.int64)
    gain = np.asarray(coefficients["gain"], dtype=np.int64)
    dfe = np.asarray(coefficients["dfe"], dtype=np.int64)

    # fixed taps, oldest sample first
    ffe_reversed = ffe_coef[:, ::-1].T
    tail_reversed = dfe[:, DFE_TAPS:first - 1:-1].T
    head_reversed = dfe[:, first - 1:0:-1].T

    # Both buffers carry leading zero rows, so a tap that reaches before sample 0
    # reads zero. w also has two trailing zero rows for the FFE lead.
    history = DFE_TAPS
    b = np.zeros((n + history, NUM_PAIRS), dtype=np.int64)
    x = np.zeros((n, NUM_PAIRS), dtype=np.int64)
    w = np.zeros((n + FFE_TAPS + FFE_CURSOR, NUM_PAIRS), dtype=np.int64)
    words = {name: np.zeros((n, NUM_PAIRS), dtype=np.int64) for name in ("s", "z", "y", "d", "e", "dc")}
    r_echo = np.asarray(r_echo, dtype=np.int64)
    r_next = np.asarray(r_next, dtype=np.int64)

    if not dc_en:
        x[:] = sat(adc, ADC_W)
        w[FFE_TAPS:FFE_TAPS + n] = residual(x, r_echo, r_next)
        words["s"][:] = ffe(w[FFE_TAPS:FFE_TAPS + n], ffe_coef)
        words["z"][:] = slicer_gain(words["s"], gain)

    dc = np.zeros(NUM_PAIRS, dtype=np.int64)
    dc_low, dc_high = -(1 << (DC_W - 1)), (1 << (DC_W - 1)) - 1
    eq_low, eq_high = -(1 << (EQ_W - 1)), (1 << (EQ_W - 1)) - 1
    res_low, res_high = -(1 << (RES_W - 1)), (1 << (RES_W - 1)) - 1

    next_x = 0
    for index in range(n):
        # DC restore, sum and FFE inside the loop
        if dc_en:
            while next_x <= min(index + FFE_CURSOR, n - 1):
                source = next_x - DC_DELAY
                if source >= 0 and dc_amount[next_x]:
                    dc = np.clip(dc + np.sign(words["e"][source]) * dc_amount[next_x], dc_low, dc_high)
                words["dc"][next_x] = dc
                restored = adc[next_x] - ((dc + (1 << (DC_SHIFT - 1))) >> DC_SHIFT)
                x[next_x] = np.clip(restored, -(1 << (ADC_W - 1)), (1 << (ADC_W - 1)) - 1)
                w[FFE_TAPS + next_x] = np.clip(SUM_SCALE * x[next_x] - r_echo[next_x] - r_next[next_x],
                                               res_low, res_high)
                next_x += 1
            window = w[index + FFE_CURSOR + 1:index + FFE_CURSOR + FFE_TAPS + 1]
            s_word = np.clip(((window * ffe_reversed).sum(axis=0) + (1 << (FFE_SHIFT - 1))) >> FFE_SHIFT,
                             -(1 << (SUM_W - 1)), (1 << (SUM_W - 1)) - 1)
            words["s"][index] = s_word
            words["z"][index] = np.clip((s_word * gain + (1 << (GAIN_SHIFT - 1))) >> GAIN_SHIFT, eq_low, eq_high)

        # tail DFE
        base = index + history
        tail = (b[base - DFE_TAPS:base - first + 1] * tail_reversed).sum(axis=0)
        y_word = np.clip(words["z"][index] - ((tail + 8) >> DFE_SHIFT), eq_low, eq_high)
        head = (b[base - first + 1:base] * head_reversed).sum(axis=0)
        d_word = np.clip((16 * y_word - head + 8) >> DFE_SHIFT, eq_low, eq_high)
        b_word = np.clip((d_word + 64) >> 7, -level[index], level[index])
        words["y"][index] = y_word
        words["d"][index] = d_word
        words["e"][index] = d_word if zero_mode[index] else d_word - EQ_ONE * b_word
        b[base] = b_word

    words["x"] = x
    words["w"] = w[FFE_TAPS:FFE_TAPS + n].copy()
    words["b"] = b[history:].copy()
    return words


# -----------------------------------------------------------------------------
# Overload detection and AGC
# -----------------------------------------------------------------------------
def _window_totals(values, log2):
    size = 1 << log2
    windows = values.shape[0] // size
    return values[:windows * size].reshape(windows, size, NUM_PAIRS).sum(axis=1, dtype=np.int64)


def gain_control(adc, x, config, hold=None):
    """Gain code after every sample and the overload window results.

    hold is the impulse hold of clocks c0 .. c0 + n + 1 (sample k is counted
    in clock c0 + k + 1 and an AGC window ending with it acts in c0 + k + 2),
    none when None.
    """
    n = adc.shape[0]
    held = np.zeros(n + 1, dtype=np.int64)
    agc_held = np.zeros(n + 3, dtype=np.int64)
    if hold is not None:
        hold = np.asarray(hold, dtype=np.int64) != 0
        if hold.size < n + 2:
            raise ValueError("the impulse hold must cover clocks c0 .. c0 + n + 1")
        held[1:] = np.cumsum(hold[1:n + 1])
        agc_held[1:] = np.cumsum(hold[:n + 2])
    ovl_log2 = max(MIN_WIN_LOG2, int(config["ovl_win_log2"]))
    agc_log2 = max(MIN_WIN_LOG2, int(config["agc_win_log2"]))
    full_scale = (adc == -(1 << (ADC_W - 1))) | (adc == (1 << (ADC_W - 1)) - 1)
    counts = _window_totals(full_scale.astype(np.int64), ovl_log2)
    means = _window_totals(np.abs(np.asarray(x, dtype=np.int64)), agc_log2) >> agc_log2

    threshold = int(config["ovl_thresh"])
    target = int(config["agc_target"])
    hysteresis = int(config["agc_hyst"])
    attack = int(config["agc_attack"])
    # AGC enable of the clock that decides on sample k, c0 + k + 2
    agc_clock = per_clock(config["agc_en"], n).astype(bool)
    agc_en = np.append(agc_clock, [agc_clock[-1]] * (PGA_DELAY - 1))[PGA_DELAY - 1:]
    override = bool(config["gain_ovr_en"])
    override_codes = [int(code) for code in config["gain_ovr"]]

    initial = override_codes if override else [GAIN_RESET] * NUM_PAIRS
    code = list(initial)
    codes = np.empty((n, NUM_PAIRS), dtype=np.int64)
    overload_event = np.zeros(n, dtype=bool)
    flags = np.zeros((n, NUM_PAIRS), dtype=bool)
    events = np.zeros(n, dtype=np.int64)
    current_flags = [False] * NUM_PAIRS
    event_count = 0

    ovl_size = 1 << ovl_log2
    agc_size = 1 << agc_log2
    ends = sorted(set(range(ovl_size - 1, n, ovl_size)) | set(range(agc_size - 1, n, agc_size)))
    start = 0
    for sample in ends:
        codes[start:sample] = code
        flags[start:sample] = current_flags
        events[start:sample] = event_count

        ovl_end = (sample + 1) % ovl_size == 0
        agc_end = (sample + 1) % agc_size == 0
        over = [False] * NUM_PAIRS
        if ovl_end:
            window = (sample + 1) // ovl_size - 1
            over = [threshold != 0 and int(counts[window, pair]) >= threshold for pair in range(NUM_PAIRS)]
            if held[sample + 1] != held[sample + 1 - ovl_size]:
                over = [False] * NUM_PAIRS
            current_flags = over
            if any(over):
                overload_event[sample] = True
                event_count = min(COUNTER_MAX, event_count + 1)

        # An AGC window whose clocks saw the hold takes no step, not even an attack.
        agc_first = 0 if sample + 1 == agc_size else sample + 3 - agc_size
        agc_blocked = agc_end and agc_held[sample + 3] != agc_held[agc_first]

        for pair in range(NUM_PAIRS):
            if override:
                code[pair] = override_codes[pair]
            elif not agc_en[sample] or agc_blocked:
                continue
            elif over[pair]:
                code[pair] = max(0, code[pair] - attack)
            elif agc_end:
                mean = int(means[(sample + 1) // agc_size - 1, pair])
                if mean > target + hysteresis:
                    code[pair] = max(0, code[pair] - 1)
                elif mean + hysteresis < target:
                    code[pair] = min(GAIN_MAX, code[pair] + 1)

        codes[sample] = code
        flags[sample] = current_flags
        events[sample] = event_count
        start = sample + 1
    codes[start:] = code
    flags[start:] = current_flags
    events[start:] = event_count
    return {"codes": codes, "initial": np.array(initial, dtype=np.int64), "overload_event": overload_event,
            "ovl_flags": flags, "ovl_events": events}


# -----------------------------------------------------------------------------
# Deskew and pair map
# -----------------------------------------------------------------------------
def pair_map(y, dfe, config, variant):
    """Logical y_l [n, 4] and decoder postcursors fd [4, P]."""
    y = np.asarray(y, dtype=np.int64)
    post = decoder.variant_figures(variant)["post"]
    y_log = np.zeros_like(y)
    fd = np.zeros((NUM_PAIRS, post), dtype=np.int64)
    for logical in range(NUM_PAIRS):
        physical = int(config["map_phys"][logical])
        delay = int(config["skew"][physical])
        sign = -1 if config["map_invert"][logical] else 1
        delayed = np.zeros(y.shape[0], dtype=np.int64)
        delayed[delay:] = y[:y.shape[0] - delay, physical]
        y_log[:, logical] = sat(sign * delayed, EQ_W)
        fd[logical] = np.asarray(dfe, dtype=np.int64)[physical, 1:post + 1]
    return y_log, fd


# -----------------------------------------------------------------------------
# Phase-code output stage
# -----------------------------------------------------------------------------
def phase_codes(n, initial, config):
    codes = np.zeros(n, dtype=np.int64)
    code = int(initial) % PHASE_STEPS
    for clock in range(n):
        if clock:
            target = int(config["phase_ovr"]) if config["phase_ovr_en"] else code
            delta = (target - code) % PHASE_STEPS
            if 1 <= delta <= PHASE_STEPS // 2:
                code = (code + 1) % PHASE_STEPS
            elif delta > PHASE_STEPS // 2:
                code = (code - 1) % PHASE_STEPS
        codes[clock] = code
    return codes


def path_phase_codes(n, initial, config, words, master, freeze=None):
    """Phase code per clock, from the timing loop where CTRL.timing_en runs it on a slave.

    freeze is the impulse hold of every clock, the loop's freeze input.
    """
    loop_en = per_clock(config.get("timing_en", 0), n)
    if master or config["phase_ovr_en"] or not np.any(loop_en):
        return phase_codes(n, initial, config)
    fields = dict(config.get("timing_fields") or timing.timing_fields(SHADOW[REG_TIMING_CFG][1]))
    fields["rho_trk"] = int(config.get("rho_trk", 0))
    pair = int(np.asarray(config["timing_pair"]).reshape(-1)[0])
    codes = timing.phase_trace(n, initial, 0, 0, loop_en, words["d"][:, pair], words["phi"][:, pair], fields,
                               master, freeze)
    return np.array(codes, dtype=np.int64)


# -----------------------------------------------------------------------------
# Adaptation constants
# -----------------------------------------------------------------------------
# ADAPT_CTRL.mode codes. Only decision has a stated code, so zero and reference take 0 and 1
# in the order the error modes are listed, and 3 acts as decision.
MODE_ZERO      = 0
MODE_REFERENCE = 1
MODE_DECISION  = 2

ERROR_AGE      = 10
PHASE_COUNT    = 16
DATA_ACTIVE    = 4
SLOTS          = 4
DWELL_MAX      = (1 << 21) - 1
DWELL_UNIT     = 16
STAGE_DATA     = 3
DFE_FEEDBACK   = 9
DECODER_FD_LAG = 9
OVERLOAD_VISIBLE = 2

FREEZE_BIT = {"ffe": 0, "echo": 1, "next": 2, "gain": 3, "dfe": 4, "dc": 5}
ENABLE_BIT = {name: index for index, name in enumerate(CLASSES)}

# regressor shift P and direction of each class
REGRESSOR_SHIFT = {"ffe": 0, "gain": 10, "echo": 6, "next": 6, "dfe": 10}
DIRECTION       = {"ffe": -1, "gain": -1, "echo": 1, "next": 1, "dfe": 1}
COEF_RANGE = {
    "ffe":  (-(1 << (FFE_COEF_W - 1)), (1 << (FFE_COEF_W - 1)) - 1),
    "gain": (0, (1 << GAIN_W) - 1),
    "echo": (-(1 << (CAN_COEF_W - 1)), (1 << (CAN_COEF_W - 1)) - 1),
    "next": (-(1 << (CAN_COEF_W - 1)), (1 << (CAN_COEF_W - 1)) - 1),
    "dfe":  (-(1 << (DFE_COEF_W - 1)), (1 << (DFE_COEF_W - 1)) - 1),
}

# guard bits below the used bits of each class
GUARD_BITS = {"ffe": 15, "gain": 6, "echo": 9, "next": 9, "dfe": 9}
LEAK_MAX   = 15

# range of the full-precision value, guard bits included
FULL_RANGE = {name: (low << GUARD_BITS[name], ((high + 1) << GUARD_BITS[name]) - 1)
              for name, (low, high) in COEF_RANGE.items()}

# reference generator
REF_BITS       = 33
REF_VERIFY     = 64
REF_VERIFY_MAX = 4
REF_WINDOW     = 256
REF_LOSS       = 64
FAR_END_TAP    = {1: 20, 0: 13}          # far end's recursion tap by master_select
REF_PAIR_TAPS  = [(27, 4, 15), (3, 8, 17), (11, 5, 26), (19, 2, 30)]

# per-clock outputs of the monitor kept by the engine
MONITOR_EVENTS = ("hold", "link_fail", "impulse", "mse_alarm", "link_fail_event")

CONTROL_FIELDS = ("run", "trellis_en", "five_level", "agc_en", "dc_en", "loc_ok", "freeze", "mode", "data_mode",
                  "adapt_en", "timing_hold", "timing_pair")


# -----------------------------------------------------------------------------
# Lane arithmetic
# -----------------------------------------------------------------------------
def lane_constants(names, steps, leaks):
    """Per-lane constants of the update for arrays of class names, step shifts S and leak shifts Lk."""
    steps = np.asarray(steps, dtype=np.int64)
    leaks = np.asarray(leaks, dtype=np.int64)
    gated = np.array([name == "gain" for name in names], dtype=bool)
    return {
        "scale":     np.array([1 << (REGRESSOR_SHIFT[name] + GUARD_BITS[name]) for name in names], dtype=np.int64),
        "direction": np.array([DIRECTION[name] for name in names], dtype=np.int64),
        "half":      np.where(steps > 0, np.left_shift(1, np.maximum(steps - 1, 0)), 0),
        "shift":     steps,
        "leak":      leaks,
        "drain":     (leaks > 0).astype(np.int64),
        "leaky":     bool(np.any(leaks > 0)),
        "gated":     gated,
        "gating":    bool(np.any(gated)),
        "low":       np.array([FULL_RANGE[name][0] for name in names], dtype=np.int64),
        "high":      np.array([FULL_RANGE[name][1] for name in names], dtype=np.int64),
    }


def apply_lanes(coef, sign, regressor, lanes):
    """C' = sat(C + dir * sgn(e) * rnd_S(reg * 2^(P + G)) - lk(C)) on full-precision values.

    lk(C) = sgn(C) * floor(abs(C) / 2^Lk), 0 for Lk = 0. A gain lane whose
    regressor (the target sign) is 0 keeps its value, leak included.
    """
    change = (regressor * lanes["scale"] + lanes["half"]) >> lanes["shift"]
    new = coef + (sign * lanes["direction"]) * change
    if lanes["leaky"]:
        new = new - np.sign(coef) * (np.abs(coef) >> lanes["leak"]) * lanes["drain"]
    new = _clip(new, lanes["low"], lanes["high"])
    if lanes["gating"]:
        new = np.where(lanes["gated"] & (regressor == 0), coef, new)
    return new


def tail_leak(step, field):
    """Leak shift of the tail taps for the DFE step shift S and LEAK[20:16].

    Bit 4 of the field is dfe_leak_en and bits 3:0 are the offset O in two's
    complement, so Lk = min(max(S + O, 1), 15) while enabled and 0 otherwise.
    """
    field = int(field)
    if not field & 0x10:
        return 0
    offset = (field & 0xF) - ((field & 0x8) << 1)
    return min(max(int(step) + offset, 1), LEAK_MAX)


def lane_update(name, coef, sign, regressor, step, leak):
    """apply_lanes() for one class over arrays of equal shape, full-precision values, leak shift Lk."""
    coef = np.asarray(coef, dtype=np.int64)
    size = coef.size
    lanes = lane_constants([name] * size, np.full(size, step), np.full(size, leak))
    shaped = {key: value.reshape(coef.shape) if isinstance(value, np.ndarray) else value
              for key, value in lanes.items()}
    return apply_lanes(coef, np.asarray(sign, dtype=np.int64), np.asarray(regressor, dtype=np.int64), shaped)


# -----------------------------------------------------------------------------
# Controls over clocks and the schedule
# -----------------------------------------------------------------------------
def clock_controls(config, n):
    """Per-clock control fields as int arrays [n + 1], entry 0 being the clock before c0.

    A field may be a value or an array over clocks c0 .. c0 + n - 1. The clock
    before c0 takes config["before"][field] when given, else the value of c0.
    """
    before = config.get("before", {}) or {}
    controls = {}
    for field in CONTROL_FIELDS:
        values = per_clock(config[field], n).astype(np.int64)
        first = int(before[field]) if field in before else int(values[0])
        controls[field] = np.concatenate([[first], values])
    return controls


def dwell_counts(mode):
    """Dwell count of every clock from c0 for the mode of each clock."""
    mode = np.asarray(mode, dtype=np.int64)
    clocks = np.arange(mode.size)
    change = np.ones(mode.size, dtype=bool)
    kept = (mode[:-1] == MODE_REFERENCE) & (mode[1:] != MODE_ZERO)
    change[1:] = (mode[1:] != mode[:-1]) & ~kept
    start = np.maximum.accumulate(np.where(change, clocks, 0))
    return np.minimum(clocks - start, DWELL_MAX)


def schedule_restarts(mode_before, mode):
    """True when a move between the modes of two clocks restarts the dwell count.

    Leaving reference mode for decision mode (2, or 3 which acts as 2) keeps the count.
    """
    if mode == mode_before:
        return False
    return not (mode_before == MODE_REFERENCE and mode != MODE_ZERO)


def schedule_stages(dwell, data_mode, t1, t2):
    dwell = np.asarray(dwell, dtype=np.int64)
    stage = np.where(dwell < DWELL_UNIT * int(t1), 0, np.where(dwell < DWELL_UNIT * int(t2), 1, 2))
    return np.where(np.asarray(data_mode, dtype=bool), STAGE_DATA, stage)


# -----------------------------------------------------------------------------
# Reference generator
# -----------------------------------------------------------------------------
class ReferenceGenerator:
    """Acquire, verify and locked states and the rebuilt far-end bit sequence.

    reference is the logical pair l_ref whose observations the generator takes.
    """

    ACQUIRE, VERIFY, LOCKED = 0, 1, 2

    def __init__(self, master, reference=0):
        self.tap = FAR_END_TAP[1 if master else 0]
        self.reference = int(reference)
        self.state = self.ACQUIRE
        self.run = 0
        self.recent = []
        self.base = 0
        self.bits = []
        self.count = 0
        self.misses = 0

    @property
    def locked(self):
        return self.state == self.LOCKED

    def bit(self, index):
        """s[index] of the rebuilt sequence, running the recursion forward or back as needed."""
        bits = self.bits
        tap = self.tap
        while index < self.base:
            bits.insert(0, bits[REF_BITS - 1] ^ bits[REF_BITS - 1 - tap])
            self.base -= 1
        offset = index - self.base
        while offset >= len(bits):
            bits.append(bits[-tap] ^ bits[-REF_BITS])
        return bits[offset]

    def restart(self):
        """Acquire with a zero history and count."""
        self.state = self.ACQUIRE
        self.run = 0
        self.recent = []
        self.count = 0
        self.misses = 0

    def observe(self, index, value):
        if self.state == self.ACQUIRE:
            # The zero flags of pair l at indices n - 32 to n are s[n - 32 - Zl] to s[n - Zl].
            self.recent.append(1 if value == 0 else 0)
            del self.recent[:-REF_BITS]
            self.run += 1
            if self.run >= REF_BITS:
                self.base = index - (REF_BITS - 1) - REF_PAIR_TAPS[self.reference][0]
                self.bits = list(self.recent)
                self.state = self.VERIFY
                self.count = 0
                self.misses = 0
            return

        predicted = self.symbol(self.reference, index)
        self.count += 1
        if value != predicted:
            self.misses += 1
        if self.state == self.VERIFY:
            if self.count == REF_VERIFY:
                if self.misses <= REF_VERIFY_MAX:
                    self.state = self.LOCKED
                else:
                    self.restart()
                self.count = 0
                self.misses = 0
        elif self.misses >= REF_LOSS:
            self.restart()
        elif self.count == REF_WINDOW:
            self.count = 0
            self.misses = 0

    def symbol(self, logical, index):
        """Far-end symbol g_l[index] of a logical pair."""
        zero, first, second = REF_PAIR_TAPS[logical]
        if self.bit(index - zero):
            return 0
        return -1 if self.bit(index - first) ^ self.bit(index - second) else 1


def reference_sources(config):
    """(logical pair, sign) that supplies r_p of every physical pair, or None."""
    sources = []
    for physical in range(NUM_PAIRS):
        logical = next((pair for pair in range(NUM_PAIRS) if int(config["map_phys"][pair]) == physical), None)
        if logical is None:
            sources.append(None)
        else:
            sources.append((logical, -1 if config["map_invert"][logical] else 1))
    return sources


# -----------------------------------------------------------------------------
# Clock-by-clock path with adaptation
# -----------------------------------------------------------------------------
CHECKSUM_ORDER = CLASSES
CLASS_ORDER = {name: index for index, name in enumerate(CLASSES)}


def checksum_weights(variant):
    """(index + 1) of every coefficient in the layout of reset_coefficients()."""
    taps = figures(variant)["echo_taps"]
    pairs = np.arange(NUM_PAIRS)
    dfe = np.zeros((NUM_PAIRS, DFE_TAPS + 1), dtype=np.int64)
    dfe[:, 1:] = pairs[:, None] * DFE_TAPS + np.arange(1, DFE_TAPS + 1)[None, :]
    return {
        "ffe":  pairs[:, None] * FFE_TAPS + np.arange(FFE_TAPS)[None, :] + 1,
        "gain": pairs + 1,
        "echo": pairs[:, None] * taps + np.arange(taps)[None, :] + 1,
        "next": (pairs[:, None, None] * NEXT_PATHS * NEXT_TAPS + NEXT_TAPS * np.arange(NEXT_PATHS)[None, :, None]
                 + np.arange(NEXT_TAPS)[None, None, :] + 1),
        "dfe":  dfe,
    }


def checksums(coefficients, variant):
    weights = checksum_weights(variant)
    return np.array([int((weights[name] * np.asarray(coefficients[name], dtype=np.int64)).sum())
                     for name in CHECKSUM_ORDER], dtype=np.int64)


def coefficient_bank(coefficients, variant):
    """One flat array holding every class, and views of it in the usual layout."""
    taps = figures(variant)["echo_taps"]
    shapes = {"ffe": (NUM_PAIRS, FFE_TAPS), "gain": (NUM_PAIRS,), "echo": (NUM_PAIRS, taps),
              "next": (NUM_PAIRS, NEXT_PATHS, NEXT_TAPS), "dfe": (NUM_PAIRS, DFE_TAPS + 1)}
    starts = {}
    size = 0
    for name in CLASSES:
        starts[name] = size
        size += int(np.prod(shapes[name]))
    bank = np.zeros(size, dtype=np.int64)
    views = {}
    for name in CLASSES:
        views[name] = bank[starts[name]:starts[name] + int(np.prod(shapes[name]))].reshape(shapes[name])
        views[name][...] = np.asarray(coefficients[name], dtype=np.int64)
    return bank, views, starts


def full_coefficients(coefficients):
    """Used values by class name as full-precision values with the guard bits cleared."""
    return {name: np.asarray(value, dtype=np.int64) << GUARD_BITS[name] for name, value in coefficients.items()}


def used_coefficients(full):
    """The bits the filters multiply with, from full-precision values by class name."""
    return {name: np.asarray(value, dtype=np.int64) >> GUARD_BITS[name] for name, value in full.items()}


def guard_bank(variant):
    """Guard bits of every position of coefficient_bank()."""
    shifts = {name: np.full(np.shape(value), GUARD_BITS[name], dtype=np.int64)
              for name, value in reset_coefficients(variant).items()}
    return coefficient_bank(shifts, variant)[0]


# -----------------------------------------------------------------------------
# Preset entries and the load path
# -----------------------------------------------------------------------------
PRESET_PACKAGE = pathlib.Path(__file__).resolve().parents[2] / "rtl" / "pkg" / "jj_preset_pkg.sv"
PRESET_BINS    = 8
PRESET_ENTRIES = 9
LOCK_ENTRY     = 8
PRESET_CODES   = 32
PRESET_FRAC    = 15
LOAD_WRITES    = 16
LOAD_DELAY     = 2
VARIANT_INDEX  = {"edge": 0, "reach": 1}


def _package_array(text, name, count, path):
    """Values of one localparam array of the package, in declaration order."""
    match = re.search(rf"\b{name}\b\s*\[[^=]*=\s*'\{{(.*?)\}};", text, re.S)
    if match is None:
        raise ValueError(f"{path.name}: {name} not found")
    body = re.sub(r"//[^\n]*", "", match.group(1))
    values = [(-1 if sign else 1) * int(digits)
              for sign, digits in re.findall(r"(-?)\s*\d+'s?d(\d+)", body)]
    if len(values) != count:
        raise ValueError(f"{path.name}: {name} holds {len(values)} values, {count} expected")
    return np.array(values, dtype=np.int64)


@functools.lru_cache(maxsize=4)
def preset_tables(path=PRESET_PACKAGE):
    """PresetFfe and PresetDfe [2, bins, entries, 16], PresetGain [2, bins, entries], PresetCodeScale [32]."""
    path = pathlib.Path(path)
    text = path.read_text()
    shape = (2, PRESET_BINS, PRESET_ENTRIES)
    size = int(np.prod(shape))
    return {
        "ffe":   _package_array(text, "PresetFfe", size * FFE_TAPS, path).reshape(shape + (FFE_TAPS,)),
        "dfe":   _package_array(text, "PresetDfe", size * DFE_TAPS, path).reshape(shape + (DFE_TAPS,)),
        "gain":  _package_array(text, "PresetGain", size, path).reshape(shape),
        "scale": _package_array(text, "PresetCodeScale", PRESET_CODES, path),
    }


def entry_gain(tables, variant, length_bin, entry, code):
    """min(65535, rnd_15(PresetGain[V][b][e] * PresetCodeScale[q]))."""
    product = int(tables["gain"][VARIANT_INDEX[variant], length_bin, entry]) * int(tables["scale"][int(code)])
    return min((product + (1 << (PRESET_FRAC - 1))) >> PRESET_FRAC, COEF_RANGE["gain"][1])


def entry_load_writes(request_clock, pairs, length_bin, entries, variant, gain_codes, tables=None):
    """Writes of one load request raised in request_clock, as {clock: [(pair, index, ffe, dfe, gain)]}.

    pairs is the set of pairs (any order), entries the entry of every pair
    (indexed by pair) and gain_codes(clock, pair) the gain code held in a
    clock. The m-th pair in increasing order writes index i in clock
    request_clock + 2 + 16 m + i, and its gain, scaled by the code held in the
    clock before that write, with index 0 (gain is None for the other
    indices). Values are used bits.
    """
    tables = preset_tables() if tables is None else tables
    variant_index = VARIANT_INDEX[variant]
    writes = {}
    for order, pair in enumerate(sorted(set(int(item) for item in pairs))):
        entry = int(entries[pair])
        for index in range(LOAD_WRITES):
            clock = int(request_clock) + LOAD_DELAY + LOAD_WRITES * order + index
            gain = None
            if index == 0:
                gain = entry_gain(tables, variant, length_bin, entry, gain_codes(clock - 1, pair))
            writes.setdefault(clock, []).append(
                (pair, index, int(tables["ffe"][variant_index, length_bin, entry, index]),
                 int(tables["dfe"][variant_index, length_bin, entry, index]), gain))
    return writes


def apply_entry_write(full, pair, index, ffe_value, dfe_value, gain):
    """One write of the load path into held values {name: array}: c_i, f_(i+1) and, with index 0, g.

    The guard bits are cleared. Call it after the lane update and the APB
    writes of the clock, because the load wins over both.
    """
    full["ffe"][pair, index] = int(ffe_value) << GUARD_BITS["ffe"]
    full["dfe"][pair, index + 1] = int(dfe_value) << GUARD_BITS["dfe"]
    if gain is not None:
        full["gain"][pair] = int(gain) << GUARD_BITS["gain"]
    return full


# regressor source columns per sample row: x, w, t, phi and sgn(tau) of the four pairs
SOURCE_X, SOURCE_W, SOURCE_T, SOURCE_PHI, SOURCE_TAU = 0, 4, 8, 12, 16
SOURCE_COLUMNS = 20

# the FFE lanes take the residual w[k + 2 - i], the word in the FFE delay line
FFE_REGRESSOR = SOURCE_W


def lane_table(variant, align, starts):
    """Per coefficient: class, pair, slot, regressor offset (row * 20 + column) and its tap number."""
    taps = figures(variant)["echo_taps"]
    entries = []

    def add(name, flat, pair, lanes, tap, row, column):
        entries.append((CLASS_ORDER[name], starts[name] + flat, pair, tap // lanes, row * SOURCE_COLUMNS + column,
                        tap))

    for pair in range(NUM_PAIRS):
        for tap in range(FFE_TAPS):
            add("ffe", pair * FFE_TAPS + tap, pair, FFE_TAPS // SLOTS, tap, FFE_CURSOR - tap, FFE_REGRESSOR + pair)
        entries.append((CLASS_ORDER["gain"], starts["gain"] + pair, pair, 0, SOURCE_TAU + pair, 0))
        for tap in range(taps):
            add("echo", pair * taps + tap, pair, taps // SLOTS, tap, -ECHO_LAG - align - tap, SOURCE_T + pair)
        for path in range(NEXT_PATHS):
            source = (pair + 1 + path) % NUM_PAIRS
            for tap in range(NEXT_TAPS):
                add("next", (pair * NEXT_PATHS + path) * NEXT_TAPS + tap, pair, NEXT_TAPS // SLOTS, tap,
                    -ECHO_LAG - align - tap, SOURCE_T + source)
        for post in range(1, DFE_TAPS + 1):
            add("dfe", pair * (DFE_TAPS + 1) + post, pair, DFE_TAPS // SLOTS, post - 1, -post, SOURCE_PHI + pair)
    table = np.array(entries, dtype=np.int64)
    return {"klass": table[:, 0], "flat": table[:, 1], "pair": table[:, 2], "slot": table[:, 3],
            "offset": table[:, 4], "tap": table[:, 5]}


def lane_plan(table, slot, enabled, stage, hold, steps, leaks, first):
    """Index and per-coefficient constants of one command."""
    klass = table["klass"]
    chosen = (table["slot"] == slot) & np.isin(klass, [CLASS_ORDER[name] for name in enabled])
    ffe = klass == CLASS_ORDER["ffe"]
    chosen &= ~(ffe & (table["tap"] == FFE_CURSOR))
    if hold is not None:
        chosen &= ~(ffe & np.isin(table["pair"], hold) & (table["tap"] < FFE_CURSOR))
    names = [CLASSES[value] for value in klass[chosen]]
    shifts = {"ffe": leaks["ffe"], "gain": leaks["gain"], "echo": 0, "next": 0,
              "dfe": tail_leak(steps["dfe"][stage], leaks["dfe"])}
    tail = np.array([name != "dfe" or tap + 1 >= first for name, tap in zip(names, table["tap"][chosen])],
                    dtype=bool)
    plan = lane_constants(names, [steps[name][stage] for name in names],
                          np.where(tail, [shifts[name] for name in names], 0))
    plan.update({"flat": table["flat"][chosen], "pair": table["pair"][chosen], "offset": table["offset"][chosen]})
    return plan


def engine(adc, tx, config, controls, coefficients, variant, writes, master, full=None, loads=None):
    """Front end, cancellers, sum, FFE, tail DFE, reference and adaptation, one clock at a time.

    Clock c (from c0) presents sample c at the input, forms the replicas of
    sample c + 1, the residual of sample c - 2, the FFE sum of c - 4, the gain
    product of c - 6, the DFE products of c - 9 and the slicer of c - 8, observes
    b[c - 9] for the reference and issues the command with the error of
    c - 10. The run is extended past the trace so that every sample reaches
    the slicer, with the coefficients held from clock c0 + n on. loads holds
    the writes of the load path by clock, as from entry_load_writes().
    """
    n = adc.shape[0]
    fig = figures(variant)
    taps = fig["echo_taps"]
    first = fig["dfe_first"]
    post = decoder.variant_figures(variant)["post"]
    total = n + DFE_LEVEL_LAG
    align = int(config["align_delay"])
    pad = 256
    rows = pad + total + DFE_TAPS + 4

    # The bank holds the full-precision values, which the lanes update and the
    # checksums cover. The filters read the used bits from a second bank.
    start = full_coefficients(coefficients) if full is None else full
    bank, full_views, starts = coefficient_bank(start, variant)
    guard = guard_bank(variant)
    used_bank, coef, _ = coefficient_bank(used_coefficients(start), variant)
    weights = checksum_weights(variant)
    weight_bank, _, _ = coefficient_bank(weights, variant)
    class_starts = [starts[name] for name in CHECKSUM_ORDER]
    table = lane_table(variant, align, starts)

    # sample buffers, sample k at row pad + k; x, w, t and phi share one array for the lane gather
    source = np.zeros((rows, SOURCE_COLUMNS), dtype=np.int64)
    source_flat = source.reshape(-1)
    x = source[:, SOURCE_X:SOURCE_X + NUM_PAIRS]
    txp = source[:, SOURCE_T:SOURCE_T + NUM_PAIRS]
    txp[pad:pad + n] = tx
    pairs_of = np.array([[(pair + 1 + path) % NUM_PAIRS for path in range(NEXT_PATHS)] for pair in range(NUM_PAIRS)])
    txn = txp[:, pairs_of]
    words = {name: np.zeros((rows, NUM_PAIRS), dtype=np.int64)
             for name in ("s", "r_echo", "r_next", "z", "y", "d", "b", "e", "r", "dc")}
    words["w"] = source[:, SOURCE_W:SOURCE_W + NUM_PAIRS]
    words["phi"] = source[:, SOURCE_PHI:SOURCE_PHI + NUM_PAIRS]
    words["tau_sign"] = source[:, SOURCE_TAU:SOURCE_TAU + NUM_PAIRS]
    tail_acc = np.zeros((rows, NUM_PAIRS), dtype=np.int64)
    head_acc = np.zeros((rows, NUM_PAIRS), dtype=np.int64)
    sums = np.zeros((n, len(CHECKSUM_ORDER)), dtype=np.int64)
    held_sums = np.zeros((n, len(CHECKSUM_ORDER)), dtype=np.int64)
    fd_clock = np.zeros((total, NUM_PAIRS, post), dtype=np.int64)
    locks = np.zeros(total + 1, dtype=np.int64)
    holds = np.zeros(total + 1, dtype=np.int64)
    watch = monitor_model.Monitor(config["monitor"])
    watch_events = {name: np.zeros(total, dtype=np.int64) for name in MONITOR_EVENTS}

    # per-clock controls, index c + 1 for clock c, extended past the trace
    def extend(values):
        values = np.asarray(values, dtype=np.int64)
        return np.concatenate([values, np.full(total + 1 - values.size, values[-1])]).tolist()

    ctl = {field: extend(controls[field]) for field in CONTROL_FIELDS}
    ctl["five"] = extend(five_level_control(controls).astype(np.int64))

    dwell = dwell_counts(np.asarray(ctl["mode"][1:]))
    stage_list = [int(v) for v in np.concatenate([
        schedule_stages([0], [ctl["data_mode"][0]], config["step_t1"], config["step_t2"]),
        schedule_stages(dwell, ctl["data_mode"][1:], config["step_t1"], config["step_t2"])])]
    steps = {name: [int(v) for v in config["steps"][name]] for name in config["steps"]}
    leaks = {name: int(config["leak"][name]) for name in CLASSES}
    dc_step = int(config["dc_step"])
    plans = {}

    # reference generator
    generator = ReferenceGenerator(master)
    ref_sources = reference_sources(config)
    skew = [int(value) for value in config["skew"]]
    lead_phys = int(config["map_phys"][0])
    lead_sign = -1 if config["map_invert"][0] else 1
    lead_skew = skew[lead_phys]

    # write targets in the bank
    write_plan = {}
    for clock, items in writes.items():
        for name, pair, index, value in items:
            place = (pair,) + (tuple(index) if name == "next" else (() if name == "gain" else (index,)))
            flat = starts[name] + int(np.ravel_multi_index(place, coef[name].shape))
            write_plan.setdefault(int(clock), []).append((flat, int(value) << GUARD_BITS[name]))
    load_plan = {}
    for clock, items in (loads or {}).items():
        for pair, index, ffe_value, dfe_value, gain in items:
            targets = [(starts["ffe"] + pair * FFE_TAPS + index, int(ffe_value) << GUARD_BITS["ffe"]),
                       (starts["dfe"] + pair * (DFE_TAPS + 1) + index + 1, int(dfe_value) << GUARD_BITS["dfe"])]
            if gain is not None:
                targets.append((starts["gain"] + pair, int(gain) << GUARD_BITS["gain"]))
            load_plan.setdefault(int(clock), []).extend(targets)

    dc_low, dc_high = -(1 << (DC_W - 1)), (1 << (DC_W - 1)) - 1
    eq_low, eq_high = -(1 << (EQ_W - 1)), (1 << (EQ_W - 1)) - 1
    sum_low, sum_high = -(1 << (SUM_W - 1)), (1 << (SUM_W - 1)) - 1
    res_low, res_high = -(1 << (RES_W - 1)), (1 << (RES_W - 1)) - 1
    rep_low, rep_high = -(1 << (REP_W - 1)), (1 << (REP_W - 1)) - 1
    adc_low, adc_high = -(1 << (ADC_W - 1)), (1 << (ADC_W - 1)) - 1

    # checksums of the used and of the held values
    running = np.add.reduceat(weight_bank * used_bank, class_starts)
    running_held = np.add.reduceat(weight_bank * bank, class_starts)
    dc = np.zeros(NUM_PAIRS, dtype=np.int64)
    zero_sign = np.zeros(NUM_PAIRS, dtype=np.int64)
    ws, ww, wre, wrn, wz = words["s"], words["w"], words["r_echo"], words["r_next"], words["z"]
    wy, wd, wb, we, wphi, wr, wdc = (words[name] for name in ("y", "d", "b", "e", "phi", "r", "dc"))
    wtau = words["tau_sign"]
    ffe_coef, gain_coef, echo_coef, next_coef, dfe_coef = (coef[name] for name in CLASSES)

    for clock in range(total):
        now = clock + 1
        locked = generator.locked
        locks[now] = locked
        hold = watch.hold
        holds[now] = hold
        mode = ctl["mode"][now]

        if clock < n:
            sums[clock] = running
            held_sums[clock] = running_held
        fd_clock[clock] = dfe_coef[:, 1:post + 1]

        # DC restore and input register, with the controls of the clock before
        lag = clock - DC_DELAY
        before = now - 1
        if (lag >= 0 and ctl["dc_en"][before] and not (ctl["freeze"][before] >> FREEZE_BIT["dc"]) & 1
                and not holds[before] and (ctl["mode"][before] != MODE_REFERENCE or locks[before])):
            dc = _clip(dc + np.sign(we[pad + lag]) * (dc_step >> steps["dc"][stage_list[before]]), dc_low, dc_high)
        wdc[pad + clock] = dc
        if clock < n:
            x[pad + clock] = _clip(adc[clock] - ((dc + (1 << (DC_SHIFT - 1))) >> DC_SHIFT), adc_low, adc_high)

        # replicas of sample clock + 1 with the canceller coefficients of this clock, none past the trace;
        # the replica of sample 0 meets only symbols of negative index and stays zero
        sample = clock + CAN_COEF_LEAD
        if 0 < sample < n:
            top = pad + sample - ECHO_LAG - align
            raw = np.einsum("pj,jp->p", echo_coef, txp[top:top - taps:-1])
            wre[pad + sample] = _clip((raw + 8) >> CAN_SHIFT, rep_low, rep_high)
            raw = np.einsum("pqj,jpq->p", next_coef, txn[top:top - NEXT_TAPS:-1])
            wrn[pad + sample] = _clip((raw + 8) >> CAN_SHIFT, rep_low, rep_high)

        # residual of sample clock - 2
        sample = clock - REPLICA_CLOCK
        if 0 <= sample < n:
            ww[pad + sample] = _clip(SUM_SCALE * x[pad + sample] - wre[pad + sample] - wrn[pad + sample],
                                     res_low, res_high)

        # FFE of sample clock - 4
        sample = clock - 4
        if sample >= 0:
            top = pad + sample + FFE_CURSOR
            raw = np.einsum("pi,ip->p", ffe_coef, ww[top:top - FFE_TAPS:-1])
            ws[pad + sample] = _clip((raw + (1 << (FFE_SHIFT - 1))) >> FFE_SHIFT, sum_low, sum_high)

        # slicer gain of sample clock - 6
        sample = clock - 6
        if sample >= 0:
            wz[pad + sample] = _clip((ws[pad + sample] * gain_coef + (1 << (GAIN_SHIFT - 1))) >> GAIN_SHIFT,
                                     eq_low, eq_high)

        # DFE products of the feedback symbol first visible in this clock
        sample = clock - DFE_FEEDBACK
        if sample >= 0:
            row = pad + sample
            products = dfe_coef[:, 1:] * wphi[row][:, None]
            tail_acc[row + first:row + DFE_TAPS + 1] += products[:, first - 1:].T
            head_acc[row + 1:row + first] += products[:, :first - 1].T

        # slicer of sample clock - 8
        sample = clock - DFE_LEVEL_LAG
        if sample >= 0:
            row = pad + sample
            level = 2 if ctl["five"][now] else 1
            y_word = _clip(wz[row] - ((tail_acc[row] + 8) >> DFE_SHIFT), eq_low, eq_high)
            d_word = _clip((16 * y_word - head_acc[row] + 8) >> DFE_SHIFT, eq_low, eq_high)
            b_word = _clip((d_word + 64) >> 7, -level, level)
            if locked:
                wr[row] = [0 if item is None else item[1] * generator.symbol(item[0], sample + skew[pair])
                           for pair, item in enumerate(ref_sources)]
            use_reference = locked and mode == MODE_REFERENCE
            target = wr[row] if use_reference else b_word
            wphi[row] = target
            if mode == MODE_ZERO:
                we[row] = d_word
            else:
                we[row] = sat(d_word - EQ_ONE * target, EQ_W)
                wtau[row] = np.sign(target)
            wy[row] = y_word
            wd[row] = d_word
            wb[row] = b_word

        # reference observation of b[clock - 9]
        sample = clock - DFE_FEEDBACK
        if sample >= 0:
            generator.observe(sample + lead_skew, lead_sign * int(wb[pad + sample, lead_phys]))

        # monitor on the words of sample clock - 9
        row = pad + clock - DFE_FEEDBACK
        seen = watch.clock(True, ctl["trellis_en"][now], we[row], wd[row])
        for name in MONITOR_EVENTS:
            watch_events[name][clock] = seen[name]

        # Commands and writes stop with the trace, so the final coefficients are
        # those held in clock c0 + n. The extra clocks only flush the slicer.
        if clock >= n:
            continue

        # command of this clock, built from the controls of the clock before
        before = now - 1
        enables = ctl["adapt_en"][before]
        changed = False
        if (enables and not holds[before] and (not ctl["data_mode"][before] or clock % PHASE_COUNT < DATA_ACTIVE)
                and (ctl["mode"][before] != MODE_REFERENCE or locks[before])):
            frozen = ctl["freeze"][before]
            enabled = tuple(name for name in CLASSES
                            if (enables >> ENABLE_BIT[name]) & 1 and not (frozen >> FREEZE_BIT[name]) & 1)
            slot = clock % SLOTS
            hold = ctl["timing_pair"][before] if ctl["timing_hold"][before] else None
            key = (slot, enabled, stage_list[before], hold)
            plan = plans.get(key)
            if plan is None:
                plan = lane_plan(table, slot, enabled, stage_list[before], hold, steps, leaks, first)
                plans[key] = plan
            if plan["flat"].size:
                sample = clock - ERROR_AGE
                sign = np.sign(we[pad + sample]) if sample >= 0 else zero_sign
                flat = plan["flat"]
                regressor = source_flat[(pad + sample) * SOURCE_COLUMNS + plan["offset"]]
                bank[flat] = apply_lanes(bank[flat], sign[plan["pair"]], regressor, plan)
                changed = True

        # APB writes stored in this clock replace the lane result, and the load path wins over both
        for flat, value in write_plan.get(clock, ()):
            bank[flat] = value
            changed = True
        for flat, value in load_plan.get(clock, ()):
            bank[flat] = value
            changed = True
        if changed:
            np.right_shift(bank, guard, out=used_bank)
            running = np.add.reduceat(weight_bank * used_bank, class_starts)
            running_held = np.add.reduceat(weight_bank * bank, class_starts)

    result = {name: value[pad:pad + n].copy() for name, value in words.items()}
    result["x"] = x[pad:pad + n].copy()
    result["checksums"] = sums
    result["held_checksums"] = held_sums
    result["fd_clock"] = fd_clock
    result["lock"] = locks[1:n + 1].astype(bool)
    result["hold"] = holds[1:].copy()
    result["monitor"] = {name: values[:n].copy() for name, values in watch_events.items()}
    result["stage"] = np.array(stage_list[0:n], dtype=np.int64)
    result["coefficients"] = {name: coef[name].copy() for name in CLASSES}
    result["full"] = {name: full_views[name].copy() for name in CLASSES}
    return result


# -----------------------------------------------------------------------------
# Receive path
# -----------------------------------------------------------------------------
def adaptation_possible(controls):
    """True when some class could update in some clock (ignoring the lock flag)."""
    for name in CLASSES:
        enabled = (controls["adapt_en"] >> ENABLE_BIT[name]) & 1
        frozen = (controls["freeze"] >> FREEZE_BIT[name]) & 1
        if np.any(enabled & (1 - frozen)):
            return True
    return False


def detector_possible(config, controls):
    """True when the impulse detector could work in some clock."""
    return bool(config["monitor"]["imp_en"]) and bool(np.any(controls["trellis_en"][1:]))


def watch_fixed_path(words, controls, config, clocks):
    """Monitor over a run whose words do not depend on the hold (no adaptation, DC restore or reference)."""
    e = np.asarray(words["e"], dtype=np.int64)
    d = np.asarray(words["d"], dtype=np.int64)
    n = e.shape[0]
    visible_e = np.zeros((clocks, NUM_PAIRS), dtype=np.int64)
    visible_d = np.zeros((clocks, NUM_PAIRS), dtype=np.int64)
    count = max(0, min(n, clocks - DFE_FEEDBACK))
    visible_e[DFE_FEEDBACK:DFE_FEEDBACK + count] = e[:count]
    visible_d[DFE_FEEDBACK:DFE_FEEDBACK + count] = d[:count]

    def lasting(values):
        values = np.asarray(values[1:], dtype=np.int64)
        return np.concatenate([values, np.full(clocks - values.size, values[-1])])

    watch = monitor_model.run_monitor(config["monitor"], np.ones(clocks, dtype=bool), lasting(controls["trellis_en"]),
                                      visible_e, visible_d)
    watch.pop("monitor")
    hold = watch.pop("hold")
    return {"hold": hold, "monitor": dict(watch, hold=hold)}


def merge_inputs(config, coefficients, variant):
    merged = reset_config()
    merged.update(config)
    merged_coefficients = reset_coefficients(variant)
    merged_coefficients.update({name: np.asarray(value, dtype=np.int64) for name, value in coefficients.items()})
    if merged_coefficients["echo"].shape[1] != figures(variant)["echo_taps"]:
        raise ValueError(f"{variant} has {figures(variant)['echo_taps']} echo taps")
    return merged, merged_coefficients


def simulate(adc, tx, config, coefficients, variant, phase_initial=0, check=False, writes=None, master=1,
             use_engine=None, full=None, loads=None):
    """Run the path from c0 on adc [n, 4] and tx [n, 4].

    The CTRL, ADAPT_CTRL and FREEZE fields of config may be arrays over clocks
    from c0, and config["before"] may give their values in the clock before c0.
    The other fields must stay constant. writes maps a clock to the APB
    coefficient writes stored in it, as (class name, pair, index, value).
    master is the synchronized master_select, which picks the far end's
    polynomial for the reference generator. coefficients holds the used bits
    of every coefficient, and full, when given, the full-precision start
    values with their guard bits, which then take the place of coefficients.
    loads holds the writes of the load path by clock (see entry_load_writes()).

    The clock-by-clock engine runs whenever a coefficient can change or
    reference mode is used, otherwise the faster fixed-coefficient path runs
    (use_engine forces the choice).
    Words x to y_log and the decoder results rx_index, valid_index and
    path_break_index are indexed by sample k. rx, valid, pga, phase,
    path_break, path_breaks, checksums, lock, stage, hold, tent, events
    ([n, 8] in IRQ_STATUS bit order) and irq are indexed by clock c0 + k, as
    in trace.txt. config["irq_mask"] is IRQ_MASK, and IRQ_STATUS starts at 0.
    """
    if full is not None:
        coefficients = used_coefficients(full)
    config, coefficients = merge_inputs(config, coefficients, variant)
    if full is None:
        full = full_coefficients(coefficients)
    adc = np.asarray(adc, dtype=np.int64)
    tx = np.asarray(tx, dtype=np.int64)
    n = adc.shape[0]
    if adc.shape != (n, NUM_PAIRS) or tx.shape != (n, NUM_PAIRS):
        raise ValueError("adc and tx must both be [n, 4]")
    writes = writes or {}
    controls = clock_controls(config, n)
    if use_engine is None:
        use_engine = (bool(writes) or bool(loads) or adaptation_possible(controls) or bool(np.any(controls["mode"] == MODE_REFERENCE))
                      or (bool(np.any(controls["dc_en"])) and detector_possible(config, controls)))

    latency = decoder.lat_total(variant)
    post_count = decoder.variant_figures(variant)["post"]
    if use_engine:
        words = engine(adc, tx, config, controls, coefficients, variant, writes, master, full, loads)
        final = words.pop("coefficients")
        final_full = words.pop("full")
        fd_clock = words.pop("fd_clock")
        clocks = np.minimum(np.arange(n) + DECODER_FD_LAG, fd_clock.shape[0] - 1)
        phys = [int(value) for value in config["map_phys"]]
        post = fd_clock[clocks][:, phys, :]
        y_log, _ = pair_map(words["y"], reset_coefficients(variant)["dfe"], config, variant)
    else:
        align = int(config["align_delay"])
        r_echo = echo_replica(tx, coefficients["echo"], align)
        r_next = next_replica(tx, coefficients["next"], align)
        words = equalize(adc, r_echo, r_next, config, coefficients, variant)
        words["r_echo"] = r_echo
        words["r_next"] = r_next
        words["phi"] = words["b"]
        final = {name: value.copy() for name, value in coefficients.items()}
        final_full = {name: np.asarray(value, dtype=np.int64).copy() for name, value in full.items()}
        words["checksums"] = np.tile(checksums(final, variant), (n, 1))
        words["held_checksums"] = np.tile(checksums(final_full, variant), (n, 1))
        y_log, post = pair_map(words["y"], coefficients["dfe"], config, variant)
        words.update(watch_fixed_path(words, controls, config, n + DFE_LEVEL_LAG))
    hold = words.pop("hold")
    watch = words.pop("monitor")
    gains = gain_control(adc, words["x"], config, hold)

    # decoder
    trellis_en = per_clock(config["trellis_en"], n).astype(bool)
    emission_en = np.zeros(n, dtype=bool)
    emission_en[:max(0, n - latency)] = trellis_en[latency:]
    rx_index, valid_index, break_index = decoder.decode(y_log, post, emission_en, variant, check=check)

    # per-clock outputs
    rx = np.zeros((n, NUM_PAIRS), dtype=np.int64)
    valid = np.zeros(n, dtype=bool)
    path_break = np.zeros(n, dtype=bool)
    if n > latency:
        rx[latency:] = rx_index[:n - latency]
        valid[latency:] = valid_index[:n - latency]
        path_break[latency:] = break_index[:n - latency]
    path_breaks = np.minimum(np.cumsum(path_break & valid), COUNTER_MAX)

    # monitor rules on the decoder output, and the interrupt line
    tent_log, _ = pair_map(words["b"], reset_coefficients(variant)["dfe"], config, variant)
    tent = np.zeros((n, NUM_PAIRS), dtype=np.int64)
    if n > latency:
        tent[latency:] = tent_log[:n - latency]
    running = np.ones(n, dtype=bool)
    prop_count, prop_event = monitor_model.propagation(running, valid, rx, tent, config["monitor"]["prop_run"])
    events = np.zeros((n, monitor_model.IRQ_BITS), dtype=np.int64)
    events[OVERLOAD_VISIBLE:, monitor_model.IRQ_OVERLOAD] = gains["overload_event"][:max(0, n - OVERLOAD_VISIBLE)]
    events[:, monitor_model.IRQ_PATH_BREAK] = monitor_model.path_break_events(valid, path_break)
    events[:, monitor_model.IRQ_IMPULSE] = watch["impulse"][:n]
    events[:, monitor_model.IRQ_PROPAGATION] = prop_event
    events[:, monitor_model.IRQ_MSE_ALARM] = watch["mse_alarm"][:n]
    irq, irq_status = monitor_model.irq_line(events, int(config.get("irq_mask", 0)))

    pga = np.empty((n, NUM_PAIRS), dtype=np.int64)
    pga[:min(n, PGA_DELAY)] = gains["initial"]
    if n > PGA_DELAY:
        pga[PGA_DELAY:] = gains["codes"][:n - PGA_DELAY]

    result = dict(words)
    result.update({
        "y_log": y_log, "post": post[:, :post_count] if post.ndim == 2 else post[:, :, :post_count],
        "rx_index": rx_index, "valid_index": valid_index, "path_break_index": break_index,
        "gain_code": gains["codes"], "overload_event": gains["overload_event"],
        "ovl_flags": gains["ovl_flags"], "ovl_events": gains["ovl_events"],
        "rx": rx, "valid": valid, "path_break": path_break, "path_breaks": path_breaks,
        "pga": pga, "phase": path_phase_codes(n, phase_initial, config, words, master, hold[:n]),
        "latency": latency, "coefficients": final, "full": final_full, "engine": use_engine,
        "hold": hold[:n], "tent": tent, "prop_count": prop_count, "events": events, "irq": irq,
        "irq_status": irq_status, "monitor": {name: values[:n] for name, values in watch.items()},
    })
    return result


# -----------------------------------------------------------------------------
# Adaptation study interface
# -----------------------------------------------------------------------------
WINDOW_CLASSES = len(CLASSES)
WINDOW_TAPS    = 256


def window_from_coefficients(coefficients, variant):
    """Coefficients by class name as the window array [class, pair, tap field]."""
    taps = figures(variant)["echo_taps"]
    window = np.zeros((WINDOW_CLASSES, NUM_PAIRS, WINDOW_TAPS), dtype=np.int64)
    window[0, :, :FFE_TAPS] = coefficients["ffe"]
    window[1, :, 0] = coefficients["gain"]
    window[2, :, :taps] = coefficients["echo"]
    for path in range(NEXT_PATHS):
        window[3, :, path * NEXT_TAPS:(path + 1) * NEXT_TAPS] = np.asarray(coefficients["next"])[:, path]
    window[4, :, 1:DFE_TAPS + 1] = np.asarray(coefficients["dfe"])[:, 1:]
    return window


def coefficients_from_window(window, variant):
    """The window array [class, pair, tap field] as coefficients by class name."""
    window = np.asarray(window, dtype=np.int64)
    if window.shape != (WINDOW_CLASSES, NUM_PAIRS, WINDOW_TAPS):
        raise ValueError(f"window must be [{WINDOW_CLASSES}, {NUM_PAIRS}, {WINDOW_TAPS}]")
    taps = figures(variant)["echo_taps"]
    coefficients = reset_coefficients(variant)
    coefficients["ffe"][:] = window[0, :, :FFE_TAPS]
    coefficients["gain"][:] = window[1, :, 0]
    coefficients["echo"][:] = window[2, :, :taps]
    for path in range(NEXT_PATHS):
        coefficients["next"][:, path] = window[3, :, path * NEXT_TAPS:(path + 1) * NEXT_TAPS]
    coefficients["dfe"][:, 1:] = window[4, :, 1:DFE_TAPS + 1]
    for name in CLASSES:
        low, high = COEF_RANGE[name]
        if np.any((coefficients[name] < low) | (coefficients[name] > high)):
            raise ValueError(f"{name} coefficient outside its range")
    return coefficients


def study_config(registers, n):
    """Active configuration from {offset: word}, reset values for the rest.

    CTRL, ADAPT_CTRL and FREEZE may be arrays of n words over clocks.
    """
    words = {offset: reset for offset, (_, reset) in SHADOW.items()}
    for offset, value in (registers or {}).items():
        if offset not in SHADOW:
            raise ValueError(f"0x{offset:03X} is not a configuration register")
        mask = SHADOW[offset][0]
        if offset in PER_CLOCK_WORDS:
            words[offset] = per_clock(value, n).astype(np.int64) & mask
        elif np.ndim(value):
            raise ValueError(f"0x{offset:03X} must stay fixed during a run")
        else:
            words[offset] = int(value) & mask
    return decode_config(words)


def adapt(adc, tx, registers=None, coefficients=None, variant="edge", master=1, writes=None, full=None,
          loads=None):
    """Adapt the coefficients with the bit-exact path (see the module docstring)."""
    adc = np.asarray(adc, dtype=np.int64)
    tx = np.asarray(tx, dtype=np.int64)
    n = adc.shape[0]
    if adc.shape != (n, NUM_PAIRS) or tx.shape != (n, NUM_PAIRS) or n == 0:
        raise ValueError("adc and tx must both be [n, 4] with n > 0")
    config = study_config(registers, n)
    if coefficients is None:
        initial = reset_coefficients(variant)
    elif isinstance(coefficients, dict):
        initial = coefficients
    else:
        initial = coefficients_from_window(coefficients, variant)
    if full is not None:
        initial = used_coefficients(full)
    config, initial = merge_inputs(config, initial, variant)
    controls = clock_controls(config, n)
    words = engine(adc, tx, config, controls, initial, variant, writes or {}, master, full, loads)
    final = words["coefficients"]
    return {
        "window": window_from_coefficients(final, variant),
        "coefficients": final,
        "full": words["full"],
        "e": words["e"],
        "d": words["d"],
        "lock": words["lock"],
        "stage": words["stage"],
        "checksums": words["checksums"],
        "held_checksums": words["held_checksums"],
        "words": words,
    }


def slicer_mse(e, start=0, stop=None):
    """Mean of e^2 per pair in symbol units over samples start .. stop - 1 (e in 2^-7 symbol)."""
    e = np.asarray(e, dtype=np.float64)[start:stop]
    if e.shape[0] == 0:
        raise ValueError("the MSE range holds no samples")
    return ((e / EQ_ONE) ** 2).mean(axis=0)


# -----------------------------------------------------------------------------
# Trace comparison
# -----------------------------------------------------------------------------
TRACE_COLUMNS  = 33
COL_ADC        = slice(1, 5)
COL_TX         = slice(5, 9)
COL_VALID      = 9
COL_RX         = slice(10, 14)
COL_PGA        = slice(14, 18)
COL_PHASE      = 18
COL_CTRL       = 19
COL_ADAPT_CTRL = 20
COL_FREEZE     = 21
COL_WRITE_WORD = 22
COL_WRITE_DATA = 23
COL_CHECKSUMS  = slice(24, 29)
COL_IRQ        = 29
COL_HELD       = slice(30, 33)
HELD_CLASSES   = ("ffe", "gain", "dfe")
HELD_ORDER     = [CLASS_ORDER[name] for name in HELD_CLASSES]
NO_WRITE       = -1
CTRL_AUTO      = 5
CTRL_TIMING_EN = 6


def trace_columns(path):
    """Column count of the first clock line of a trace."""
    for raw in pathlib.Path(path).read_text().splitlines():
        line = raw.split("#", 1)[0].strip()
        if line:
            return len(line.split())
    raise ValueError(f"{path}: no clocks in the trace")


def read_trace(path, columns=TRACE_COLUMNS):
    rows = []
    for number, raw in enumerate(pathlib.Path(path).read_text().splitlines(), start=1):
        line = raw.split("#", 1)[0].strip()
        if not line:
            continue
        fields = line.split()
        if len(fields) != columns:
            raise ValueError(f"{path}:{number}: {len(fields)} columns, {columns} expected")
        try:
            rows.append([int(field) for field in fields])
        except ValueError:
            raise ValueError(f"{path}:{number}: cannot parse {raw!r}") from None
    if not rows:
        raise ValueError(f"{path}: no clocks in the trace")
    trace = np.array(rows, dtype=np.int64)
    if not np.array_equal(trace[:, 0], np.arange(trace.shape[0])):
        raise ValueError(f"{path}: clock numbers must run 0, 1, 2, ... without gaps")
    if np.any(np.abs(trace[:, COL_TX]) > 2) or np.any((trace[:, COL_ADC] < -512) | (trace[:, COL_ADC] > 511)):
        raise ValueError(f"{path}: adc or tx value out of range")
    words = trace[:, COL_CTRL:COL_FREEZE + 1]
    if np.any((words < 0) | (words > 0xFFFF_FFFF)):
        raise ValueError(f"{path}: CTRL, ADAPT_CTRL or FREEZE word out of range")
    index = trace[:, COL_WRITE_WORD]
    if np.any((index != NO_WRITE) & ((index < 0) | (index > 0x1FFF))):
        raise ValueError(f"{path}: coefficient word index out of range")
    return trace


def trace_writes(trace, variant):
    """APB coefficient writes of the trace as {clock: [(class name, pair, index, value)]}."""
    writes = {}
    for clock in np.flatnonzero(trace[:, COL_WRITE_WORD] != NO_WRITE):
        word = int(trace[clock, COL_WRITE_WORD])
        data = int(trace[clock, COL_WRITE_DATA])
        location = coefficient_address(COEF_BASE | (word << 2), variant)
        if location is None:
            raise ValueError(f"trace clock {clock}: word index 0x{word:04X} is not a coefficient")
        name, pair, index = location
        low, high = COEF_RANGE[name]
        value = data
        if name != "gain" and data >= (1 << 31):
            value = data - (1 << 32)
        if not low <= value <= high:
            raise ValueError(f"trace clock {clock}: data {data} is outside the range of {name}")
        writes.setdefault(int(clock), []).append((name, pair, index, value))
    return writes


def trace_config(trace, config):
    """config with the per-clock CTRL, ADAPT_CTRL and FREEZE fields of the trace.

    The active words of regs.txt stand for the clock before c0.
    """
    n = trace.shape[0]
    stopped = np.flatnonzero((trace[:, COL_CTRL] & 1) == 0)
    if stopped.size and stopped[0] < n - 1:
        raise ValueError(f"CTRL.run is 0 in clock {int(stopped[0])}, so the path stops inside the trace, "
                         "which the model does not replay")
    merged = dict(config)
    merged["before"] = {field: config[field] for field in CONTROL_FIELDS}
    merged.update(decode_words(trace[:, COL_CTRL], trace[:, COL_ADAPT_CTRL], trace[:, COL_FREEZE]))
    merged["timing_en"] = (trace[:, COL_CTRL] >> CTRL_TIMING_EN) & 1
    return merged


def compare_trace(trace, result, config, limit=10):
    """Compare a trace [n, 33] with simulate() results."""
    n = trace.shape[0]
    clocks = np.arange(n)
    trace_valid = trace[:, COL_VALID].astype(bool)
    trace_rx = trace[:, COL_RX]
    trace_pga = trace[:, COL_PGA]
    trace_phase = trace[:, COL_PHASE]
    trace_sums = trace[:, COL_CHECKSUMS]
    trace_held = trace[:, COL_HELD]
    model_held = result["held_checksums"][:, HELD_ORDER]
    trace_irq = trace[:, COL_IRQ]

    checks = {
        "rx_valid": (np.ones(n, dtype=bool), trace_valid != result["valid"]),
        "rx":       (result["valid"], np.any(trace_rx != result["rx"], axis=1)),
        "pga":      (np.ones(n, dtype=bool), np.any(trace_pga != result["pga"], axis=1)),
        "phase":    (clocks >= 1, trace_phase != result["phase"]),
        "coef":     (np.ones(n, dtype=bool), np.any(trace_sums != result["checksums"], axis=1)),
        "held":     (np.ones(n, dtype=bool), np.any(trace_held != model_held, axis=1)),
        "irq":      (np.ones(n, dtype=bool), trace_irq != result["irq"]),
    }
    report = {"clocks": n, "compared": {}, "mismatches": {}, "first": []}
    for signal, (mask, differs) in checks.items():
        report["compared"][signal] = int(mask.sum())
        bad = np.flatnonzero(mask & differs)
        report["mismatches"][signal] = int(bad.size)
        for clock in bad[:limit]:
            if signal == "rx_valid":
                detail = f"trace {int(trace_valid[clock])} model {int(result['valid'][clock])}"
            elif signal == "rx":
                detail = f"trace {trace_rx[clock].tolist()} model {result['rx'][clock].tolist()}"
            elif signal == "pga":
                detail = f"trace {trace_pga[clock].tolist()} model {result['pga'][clock].tolist()}"
            elif signal == "coef":
                detail = ", ".join(f"{name} trace {int(trace_sums[clock, column])} "
                                   f"model {int(result['checksums'][clock, column])}"
                                   for column, name in enumerate(CHECKSUM_ORDER)
                                   if trace_sums[clock, column] != result["checksums"][clock, column])
            elif signal == "held":
                detail = ", ".join(f"{name} trace {int(trace_held[clock, column])} "
                                   f"model {int(model_held[clock, column])}"
                                   for column, name in enumerate(HELD_CLASSES)
                                   if trace_held[clock, column] != model_held[clock, column])
            elif signal == "irq":
                detail = f"trace {int(trace_irq[clock])} model {int(result['irq'][clock])}"
            else:
                detail = f"trace {int(trace_phase[clock])} model {int(result['phase'][clock])}"
            report["first"].append((int(clock), signal, detail))
    report["first"].sort()
    report["first"] = report["first"][:limit]

    problems = []
    if np.any(config["trellis_en"]) and report["compared"]["rx"] == 0:
        problems.append("trellis_en is set but no rx clock was compared")
    report["problems"] = problems
    report["passed"] = not problems and not any(report["mismatches"].values())
    return report


def case_master(case_dir, master=None):
    """master_select of a case: the argument, else meta.json ("master" or the +master plusarg), else None."""
    if master is not None:
        return int(master)
    meta_path = pathlib.Path(case_dir) / "meta.json"
    if not meta_path.exists():
        return None
    meta = json.loads(meta_path.read_text())
    if "master" in meta:
        return int(meta["master"])
    for item in meta.get("plusargs", []):
        if str(item).startswith("+master="):
            return int(str(item).split("=", 1)[1])
    return None


def run_case(case_dir, variant, limit=10, check=False, master=None):
    case_dir = pathlib.Path(case_dir)
    meta_path = case_dir / "meta.json"
    if meta_path.exists():
        meta_variant = str(json.loads(meta_path.read_text()).get("variant", variant)).lower()
        if meta_variant != variant:
            raise ValueError(f"{meta_path} is for variant {meta_variant}, not {variant}")

    return replay_test(case_dir / "trace.txt", case_dir / "regs.txt", variant, limit, check,
                       case_master(case_dir, master))


def replay_test(trace_path, regs_path, variant, limit=10, check=False, master=None):
    """Replay a 33-column test-mode trace against its regs.txt and return the report."""
    active, coefficients, regs = replay_test_regs(regs_path, variant)
    config = decode_config(active)
    config["irq_mask"] = active.get(REG_IRQ_MASK, 0)
    config["timing_fields"] = timing.timing_fields(active[REG_TIMING_CFG], active[REG_TIMING_CFG1])
    trace = read_trace(trace_path)
    config = trace_config(trace, config)
    writes = trace_writes(trace, variant)
    role = master
    if role is None:
        modes = np.append(config["mode"], config["before"]["mode"])
        if np.any(modes == MODE_REFERENCE):
            raise ValueError("reference mode needs master_select, found neither in meta.json nor on the command line")
        if np.any(config["timing_en"]):
            raise ValueError("CTRL.timing_en needs master_select, found neither in meta.json nor on the command line")
        role = 1
    result = simulate(trace[:, COL_ADC], trace[:, COL_TX], config, coefficients, variant,
                      phase_initial=int(trace[0, COL_PHASE]), check=check, writes=writes, master=role)
    report = compare_trace(trace, result, config, limit)
    report["variant"] = variant
    report["engine"] = result["engine"]
    report["compared"]["regs"] = regs["checked"]
    report["mismatches"]["regs"] = len(regs["mismatches"])
    report["unchecked_reads"] = regs["unchecked"]
    report["first"] = [(-1, "regs", text) for text in regs["mismatches"][:limit]] + report["first"]
    report["passed"] = report["passed"] and not regs["mismatches"]
    return report


def print_report(report, stream=sys.stdout):
    path = "clock-by-clock engine" if report.get("engine") else "fixed-coefficient path"
    print(f"variant {report['variant']}, {report['clocks']} clocks, {path}", file=stream)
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


# -----------------------------------------------------------------------------
# Command line
# -----------------------------------------------------------------------------
def main(argv=None):
    argv = list(sys.argv[1:] if argv is None else argv)
    if argv and argv[0] == "replay":
        import jj_auto_model
        return jj_auto_model.main(argv[1:])
    parser = argparse.ArgumentParser(description="Compare a test case trace with the bit-exact model.")
    parser.add_argument("--variant", required=True, choices=sorted(FIGURES))
    parser.add_argument("--case", required=True, help="folder holding regs.txt and trace.txt")
    parser.add_argument("--limit", type=int, default=10, help="mismatches listed")
    parser.add_argument("--check", action="store_true", help="check the decoder lookahead form as well")
    parser.add_argument("--master", type=int, choices=(0, 1), help="master_select, if meta.json lacks it")
    args = parser.parse_args(argv)
    try:
        report = run_case(args.case, args.variant, args.limit, args.check, args.master)
    except (OSError, ValueError, AssertionError) as error:
        print(f"FAIL: {error}", file=sys.stderr)
        return 2
    print_report(report)
    return 0 if report["passed"] else 1


if __name__ == "__main__":
    sys.exit(main())
