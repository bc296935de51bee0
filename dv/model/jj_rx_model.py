#!/usr/bin/env python3
# =============================================================================
# jj_rx_model.py
# Bit-exact receive path and trace comparison
# =============================================================================
import argparse
import json
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
import jj_decoder_model as decoder  # noqa: E402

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
ECHO_LEAD     = 2
DC_DELAY      = 9
DFE_LEVEL_LAG = 8
PGA_DELAY     = 3
GAIN_RESET    = 16
GAIN_MAX      = 31
PHASE_STEPS   = 128
COUNTER_MAX   = 0xFFFF
MIN_WIN_LOG2  = 4

ADC_W         = 10
SUM_W         = 16
REP_W         = 20
EQ_W          = 12
DC_W          = 24
FFE_COEF_W    = 16
CAN_COEF_W    = 18
GAIN_W        = 16
DFE_COEF_W    = 14

FFE_SHIFT     = 9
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
REG_OVL_FLAGS    = 0x080
REG_OVL_EVENTS   = 0x084
REG_GAIN_CODE    = 0x088
REG_PHASE_CODE   = 0x08C
REG_PATH_BREAKS  = 0x090

COEF_BASE        = 0x8000

# shadowed registers: (writable mask, reset value)
SHADOW = {
    REG_CTRL:      (0x0000_001F, 0x0000_0000),
    REG_ALIGN:     (0x0000_0007, 0x0000_0000),
    REG_PAIR_MAP:  (0x0000_0FFF, 0x0000_00E4),
    REG_SKEW:      (0x0000_7777, 0x0000_0000),
    REG_PHASE_OVR: (0x0000_017F, 0x0000_0000),
    REG_GAIN_OVR:  (0x9F1F_1F1F, 0x1010_1010),
    REG_FREEZE:    (0x0000_001F, 0x0000_0000),
    REG_AGC_CFG:   (0x03FF_F3FF, 0x0208_A060),
    REG_OVL_CFG:   (0x000F_FFFF, 0x000A_0004),
    REG_DC_CFG:    (0x0000_00FF, 0x0000_0010),
}

READ_ONLY = {REG_ID, REG_STATUS, REG_SHADOW_STATE, REG_OVL_FLAGS, REG_OVL_EVENTS, REG_GAIN_CODE,
             REG_PHASE_CODE, REG_PATH_BREAKS}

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


def decode_config(registers):
    """Active configuration fields from register words {offset: value}."""
    ctrl = registers[REG_CTRL]
    pair_map = registers[REG_PAIR_MAP]
    skew = registers[REG_SKEW]
    phase = registers[REG_PHASE_OVR]
    gain = registers[REG_GAIN_OVR]
    agc = registers[REG_AGC_CFG]
    ovl = registers[REG_OVL_CFG]
    return {
        "run":          ctrl & 1,
        "trellis_en":   (ctrl >> 1) & 1,
        "agc_en":       (ctrl >> 2) & 1,
        "dc_en":        (ctrl >> 3) & 1,
        "loc_ok":       (ctrl >> 4) & 1,
        "align_delay":  registers[REG_ALIGN] & 0x7,
        "map_phys":     [(pair_map >> (2 * pair)) & 0x3 for pair in range(NUM_PAIRS)],
        "map_invert":   [(pair_map >> (8 + pair)) & 0x1 for pair in range(NUM_PAIRS)],
        "skew":         [(skew >> (4 * pair)) & 0x7 for pair in range(NUM_PAIRS)],
        "phase_ovr":    phase & 0x7F,
        "phase_ovr_en": (phase >> 8) & 1,
        "gain_ovr":     [(gain >> (8 * pair)) & 0x1F for pair in range(NUM_PAIRS)],
        "gain_ovr_en":  (gain >> 31) & 1,
        "freeze":       registers[REG_FREEZE] & 0x1F,
        "agc_target":   agc & 0x3FF,
        "agc_win_log2": (agc >> 12) & 0xF,
        "agc_hyst":     (agc >> 16) & 0xFF,
        "agc_attack":   (agc >> 24) & 0x3,
        "ovl_thresh":   ovl & 0xFFFF,
        "ovl_win_log2": (ovl >> 16) & 0xF,
        "dc_step":      registers[REG_DC_CFG] & 0xFF,
    }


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
            self.irq_mask = data & 0x3
            return True
        return False

    def read(self, address):
        """(modelled, PSLVERR, data) of a read before the path runs."""
        address &= 0xFFFC
        if address >= COEF_BASE:
            location = coefficient_address(address, self.variant)
            if location is None:
                return True, True, 0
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
        if address in (REG_STATUS, REG_PHASE_CODE):
            return False, False, 0
        if address in (REG_IRQ_STATUS, REG_OVL_FLAGS, REG_OVL_EVENTS, REG_GAIN_CODE, REG_PATH_BREAKS):
            # live words hold their stopped values until the path runs
            if self.running:
                return False, False, 0
            if address == REG_GAIN_CODE:
                config = decode_config(self.active)
                codes = config["gain_ovr"] if config["gain_ovr_en"] else [GAIN_RESET] * NUM_PAIRS
                return True, False, sum(code << (8 * pair) for pair, code in enumerate(codes))
            return True, False, 0
        return True, True, 0


def parse_regs(path, variant):
    """Replay regs.txt. Returns (config, coefficients, read_report)."""
    registers = RegisterFile(variant)
    report = {"checked": 0, "unchecked": 0, "mismatches": []}
    started = False
    for number, raw in enumerate(pathlib.Path(path).read_text().splitlines(), start=1):
        line = raw.split("#", 1)[0].strip()
        if not line:
            continue
        fields = line.split()
        kind = fields[0].upper()
        try:
            if kind == "W" and len(fields) == 3:
                address, data = int(fields[1], 16), int(fields[2], 16)
            elif kind == "R" and len(fields) == 3:
                address, data = int(fields[1], 16), int(fields[2], 16)
            elif kind == "C" and len(fields) == 2:
                address, data = int(fields[1], 16), None
            else:
                raise ValueError
        except ValueError:
            raise ValueError(f"{path}:{number}: cannot parse {raw!r}") from None

        if kind == "W":
            if started:
                raise ValueError(f"{path}:{number}: a write after the commit that starts the path "
                                 "cannot be placed in time by the model")
            registers.write(address, data)
            if (address & 0xFFFC) == REG_COMMIT and data & 1 and registers.active[REG_CTRL] & 1:
                started = True
                registers.running = True
        elif kind == "R":
            modelled, _, expected = registers.read(address)
            if not modelled:
                report["unchecked"] += 1
                continue
            report["checked"] += 1
            if expected != data:
                report["mismatches"].append(
                    f"regs.txt line {number}: read 0x{address:04X} expects 0x{data:08X}, "
                    f"model 0x{expected:08X}")
    if not started:
        raise ValueError(f"{path}: no commit sets CTRL.run, so the path never runs")
    return decode_config(registers.active), registers.coefficients, report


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


def ffe(x, coefficients):
    """s [n, 4] from x [n, 4]. Samples past the end of x are taken as zero."""
    x = np.asarray(x, dtype=np.int64)
    raw = np.stack([_convolve_ahead(x[:, pair], coefficients[pair], FFE_CURSOR)
                    for pair in range(NUM_PAIRS)], axis=1)
    return sat(rnd(raw, FFE_SHIFT), SUM_W)


def echo_replica(tx, coefficients, align):
    tx = np.asarray(tx, dtype=np.int64)
    raw = np.stack([_convolve_ahead(tx[:, pair], coefficients[pair], ECHO_LEAD - align)
                    for pair in range(NUM_PAIRS)], axis=1)
    return sat(rnd(raw, CAN_SHIFT), REP_W)


def next_replica(tx, coefficients, align):
    tx = np.asarray(tx, dtype=np.int64)
    raw = np.zeros(tx.shape, dtype=np.int64)
    for pair in range(NUM_PAIRS):
        for path in range(NEXT_PATHS):
            source = (pair + 1 + path) % NUM_PAIRS
            raw[:, pair] += _convolve_ahead(tx[:, source], coefficients[pair, path], ECHO_LEAD - align)
    return sat(rnd(raw, CAN_SHIFT), REP_W)


def sum_stage(s, r_echo, r_next, gain):
    v = np.asarray(s, dtype=np.int64) - r_echo - r_next
    return v, sat(rnd(v * np.asarray(gain, dtype=np.int64)[None, :], GAIN_SHIFT), EQ_W)


# -----------------------------------------------------------------------------
# Front end loop and tail DFE
# -----------------------------------------------------------------------------
def equalize(adc, r_echo, r_next, config, coefficients, variant):
    """DC restore, FFE, sum and tail DFE, sample by sample.

    The DC estimate closes a loop from the slicer error back to x nine samples
    later, so with dc_en set the FFE is evaluated inside the loop as well.
    """
    n = adc.shape[0]
    first = figures(variant)["dfe_first"]
    trellis_en = per_clock(config["trellis_en"], n)
    level = np.where(np.append(trellis_en, [trellis_en[-1]] * DFE_LEVEL_LAG)[DFE_LEVEL_LAG:], 2, 1)
    dc_en = bool(config["dc_en"])
    dc_step = int(config["dc_step"])
    ffe_coef = np.asarray(coefficients["ffe"], dtype=np.int64)
    gain = np.asarray(coefficients["gain"], dtype=np.int64)
    dfe = np.asarray(coefficients["dfe"], dtype=np.int64)

    # fixed taps, oldest sample first
    ffe_reversed = ffe_coef[:, ::-1].T
    tail_reversed = dfe[:, DFE_TAPS:first - 1:-1].T
    head_reversed = dfe[:, first - 1:0:-1].T

    # Both buffers carry leading zero rows, so a tap that reaches before sample 0
    # reads zero. x also has two trailing zero rows for the FFE lead.
    history = DFE_TAPS
    b = np.zeros((n + history, NUM_PAIRS), dtype=np.int64)
    x = np.zeros((n + FFE_TAPS + FFE_CURSOR, NUM_PAIRS), dtype=np.int64)
    words = {name: np.zeros((n, NUM_PAIRS), dtype=np.int64) for name in ("s", "v", "z", "y", "d", "e", "dc")}

    if not dc_en:
        x[FFE_TAPS:FFE_TAPS + n] = sat(adc, ADC_W)
        words["s"][:] = ffe(x[FFE_TAPS:FFE_TAPS + n], ffe_coef)
        words["v"][:], words["z"][:] = sum_stage(words["s"], r_echo, r_next, gain)

    dc = np.zeros(NUM_PAIRS, dtype=np.int64)
    dc_low, dc_high = -(1 << (DC_W - 1)), (1 << (DC_W - 1)) - 1
    eq_low, eq_high = -(1 << (EQ_W - 1)), (1 << (EQ_W - 1)) - 1

    next_x = 0
    for index in range(n):
        # DC restore and FFE inside the loop
        if dc_en:
            while next_x <= min(index + FFE_CURSOR, n - 1):
                source = next_x - DC_DELAY
                if source >= 0:
                    dc = np.clip(dc + np.sign(words["e"][source]) * dc_step, dc_low, dc_high)
                words["dc"][next_x] = dc
                restored = adc[next_x] - ((dc + (1 << (DC_SHIFT - 1))) >> DC_SHIFT)
                x[FFE_TAPS + next_x] = np.clip(restored, -(1 << (ADC_W - 1)), (1 << (ADC_W - 1)) - 1)
                next_x += 1
            window = x[index + FFE_CURSOR + 1:index + FFE_CURSOR + FFE_TAPS + 1]
            s_word = np.clip(((window * ffe_reversed).sum(axis=0) + (1 << (FFE_SHIFT - 1))) >> FFE_SHIFT,
                             -(1 << (SUM_W - 1)), (1 << (SUM_W - 1)) - 1)
            v_word = s_word - r_echo[index] - r_next[index]
            words["s"][index] = s_word
            words["v"][index] = v_word
            words["z"][index] = np.clip((v_word * gain + (1 << (GAIN_SHIFT - 1))) >> GAIN_SHIFT, eq_low, eq_high)

        # tail DFE
        base = index + history
        tail = (b[base - DFE_TAPS:base - first + 1] * tail_reversed).sum(axis=0)
        y_word = np.clip(words["z"][index] - ((tail + 8) >> DFE_SHIFT), eq_low, eq_high)
        head = (b[base - first + 1:base] * head_reversed).sum(axis=0)
        d_word = np.clip((16 * y_word - head + 8) >> DFE_SHIFT, eq_low, eq_high)
        b_word = np.clip((d_word + 64) >> 7, -level[index], level[index])
        words["y"][index] = y_word
        words["d"][index] = d_word
        words["e"][index] = d_word - EQ_ONE * b_word
        b[base] = b_word

    words["x"] = x[FFE_TAPS:FFE_TAPS + n].copy()
    words["b"] = b[history:].copy()
    return words


# -----------------------------------------------------------------------------
# Overload detection and AGC
# -----------------------------------------------------------------------------
def _window_totals(values, log2):
    size = 1 << log2
    windows = values.shape[0] // size
    return values[:windows * size].reshape(windows, size, NUM_PAIRS).sum(axis=1, dtype=np.int64)


def gain_control(adc, x, config):
    """Gain code after every sample and the overload window results."""
    n = adc.shape[0]
    ovl_log2 = max(MIN_WIN_LOG2, int(config["ovl_win_log2"]))
    agc_log2 = max(MIN_WIN_LOG2, int(config["agc_win_log2"]))
    full_scale = (adc == -(1 << (ADC_W - 1))) | (adc == (1 << (ADC_W - 1)) - 1)
    counts = _window_totals(full_scale.astype(np.int64), ovl_log2)
    means = _window_totals(np.abs(np.asarray(x, dtype=np.int64)), agc_log2) >> agc_log2

    threshold = int(config["ovl_thresh"])
    target = int(config["agc_target"])
    hysteresis = int(config["agc_hyst"])
    attack = int(config["agc_attack"])
    agc_en = bool(config["agc_en"])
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
            current_flags = over
            if any(over):
                overload_event[sample] = True
                event_count = min(COUNTER_MAX, event_count + 1)

        for pair in range(NUM_PAIRS):
            if override:
                code[pair] = override_codes[pair]
            elif not agc_en:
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


# -----------------------------------------------------------------------------
# Receive path
# -----------------------------------------------------------------------------
def simulate(adc, tx, config, coefficients, variant, phase_initial=0, check=False):
    """Run the path from c0 on adc [n, 4] and tx [n, 4].

    config["trellis_en"] may be an array over clocks from c0, the other fields
    must stay constant.
    Words x to y_log and the decoder results rx_index, valid_index and
    path_break_index are indexed by sample k. rx, valid, pga, phase,
    path_break and path_breaks are indexed by clock c0 + k, as in trace.txt.
    """
    merged = reset_config()
    merged.update(config)
    config = merged
    merged_coefficients = reset_coefficients(variant)
    merged_coefficients.update({name: np.asarray(value, dtype=np.int64) for name, value in coefficients.items()})
    coefficients = merged_coefficients

    adc = np.asarray(adc, dtype=np.int64)
    tx = np.asarray(tx, dtype=np.int64)
    n = adc.shape[0]
    if adc.shape != (n, NUM_PAIRS) or tx.shape != (n, NUM_PAIRS):
        raise ValueError("adc and tx must both be [n, 4]")
    if coefficients["echo"].shape[1] != figures(variant)["echo_taps"]:
        raise ValueError(f"{variant} has {figures(variant)['echo_taps']} echo taps")

    # cancellers
    align = int(config["align_delay"])
    r_echo = echo_replica(tx, coefficients["echo"], align)
    r_next = next_replica(tx, coefficients["next"], align)

    # front end, FFE, sum and tail DFE
    words = equalize(adc, r_echo, r_next, config, coefficients, variant)
    words["r_echo"] = r_echo
    words["r_next"] = r_next
    gains = gain_control(adc, words["x"], config)

    # deskew, map and decoder
    y_log, fd = pair_map(words["y"], coefficients["dfe"], config, variant)
    latency = decoder.lat_total(variant)
    trellis_en = per_clock(config["trellis_en"], n).astype(bool)
    emission_en = np.zeros(n, dtype=bool)
    emission_en[:max(0, n - latency)] = trellis_en[latency:]
    rx_index, valid_index, break_index = decoder.decode(y_log, fd, emission_en, variant, check=check)

    # per-clock outputs
    rx = np.zeros((n, NUM_PAIRS), dtype=np.int64)
    valid = np.zeros(n, dtype=bool)
    path_break = np.zeros(n, dtype=bool)
    if n > latency:
        rx[latency:] = rx_index[:n - latency]
        valid[latency:] = valid_index[:n - latency]
        path_break[latency:] = break_index[:n - latency]
    path_breaks = np.minimum(np.cumsum(path_break & valid), COUNTER_MAX)

    pga = np.empty((n, NUM_PAIRS), dtype=np.int64)
    pga[:min(n, PGA_DELAY)] = gains["initial"]
    if n > PGA_DELAY:
        pga[PGA_DELAY:] = gains["codes"][:n - PGA_DELAY]

    result = dict(words)
    result.update({
        "y_log": y_log, "post": fd,
        "rx_index": rx_index, "valid_index": valid_index, "path_break_index": break_index,
        "gain_code": gains["codes"], "overload_event": gains["overload_event"],
        "ovl_flags": gains["ovl_flags"], "ovl_events": gains["ovl_events"],
        "rx": rx, "valid": valid, "path_break": path_break, "path_breaks": path_breaks,
        "pga": pga, "phase": phase_codes(n, phase_initial, config), "latency": latency,
    })
    return result


# -----------------------------------------------------------------------------
# Trace comparison
# -----------------------------------------------------------------------------
TRACE_COLUMNS = 19


def read_trace(path):
    rows = []
    for number, raw in enumerate(pathlib.Path(path).read_text().splitlines(), start=1):
        line = raw.split("#", 1)[0].strip()
        if not line:
            continue
        fields = line.split()
        if len(fields) != TRACE_COLUMNS:
            raise ValueError(f"{path}:{number}: {len(fields)} columns, {TRACE_COLUMNS} expected")
        try:
            rows.append([int(field) for field in fields])
        except ValueError:
            raise ValueError(f"{path}:{number}: cannot parse {raw!r}") from None
    if not rows:
        raise ValueError(f"{path}: no clocks in the trace")
    trace = np.array(rows, dtype=np.int64)
    if not np.array_equal(trace[:, 0], np.arange(trace.shape[0])):
        raise ValueError(f"{path}: clock numbers must run 0, 1, 2, ... without gaps")
    if np.any(np.abs(trace[:, 5:9]) > 2) or np.any((trace[:, 1:5] < -512) | (trace[:, 1:5] > 511)):
        raise ValueError(f"{path}: adc or tx value out of range")
    return trace


def compare_trace(trace, result, config, limit=10):
    """Compare a trace [n, 19] with simulate() results."""
    n = trace.shape[0]
    clocks = np.arange(n)
    trace_valid = trace[:, 9].astype(bool)
    trace_rx = trace[:, 10:14]
    trace_pga = trace[:, 14:18]
    trace_phase = trace[:, 18]

    checks = {
        "rx_valid": (np.ones(n, dtype=bool), trace_valid != result["valid"]),
        "rx":       (result["valid"], np.any(trace_rx != result["rx"], axis=1)),
        "pga":      (np.ones(n, dtype=bool), np.any(trace_pga != result["pga"], axis=1)),
        "phase":    (clocks >= 1, trace_phase != result["phase"]),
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


def run_case(case_dir, variant, limit=10, check=False):
    case_dir = pathlib.Path(case_dir)
    meta_path = case_dir / "meta.json"
    if meta_path.exists():
        meta_variant = str(json.loads(meta_path.read_text()).get("variant", variant)).lower()
        if meta_variant != variant:
            raise ValueError(f"{meta_path} is for variant {meta_variant}, not {variant}")

    config, coefficients, regs = parse_regs(case_dir / "regs.txt", variant)
    trace = read_trace(case_dir / "trace.txt")
    result = simulate(trace[:, 1:5], trace[:, 5:9], config, coefficients, variant,
                      phase_initial=int(trace[0, 18]), check=check)
    report = compare_trace(trace, result, config, limit)
    report["variant"] = variant
    report["compared"]["regs"] = regs["checked"]
    report["mismatches"]["regs"] = len(regs["mismatches"])
    report["unchecked_reads"] = regs["unchecked"]
    report["first"] = [(-1, "regs", text) for text in regs["mismatches"][:limit]] + report["first"]
    report["passed"] = report["passed"] and not regs["mismatches"]
    return report


def print_report(report, stream=sys.stdout):
    print(f"variant {report['variant']}, {report['clocks']} clocks", file=stream)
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
    parser = argparse.ArgumentParser(description="Compare a test case trace with the bit-exact model.")
    parser.add_argument("--variant", required=True, choices=sorted(FIGURES))
    parser.add_argument("--case", required=True, help="folder holding regs.txt and trace.txt")
    parser.add_argument("--limit", type=int, default=10, help="mismatches listed")
    parser.add_argument("--check", action="store_true", help="check the decoder lookahead form as well")
    args = parser.parse_args(argv)
    try:
        report = run_case(args.case, args.variant, args.limit, args.check)
    except (OSError, ValueError, AssertionError) as error:
        print(f"FAIL: {error}", file=sys.stderr)
        return 2
    print_report(report)
    return 0 if report["passed"] else 1


if __name__ == "__main__":
    sys.exit(main())
