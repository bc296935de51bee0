# =============================================================================
# jj_seq_model.py
# Startup sequencer and error and signal estimator
# =============================================================================
"""Bit-exact startup sequencer and error and signal estimator.

Sequencer.clock() evaluates the rules of one clock on the values held in it
and moves the state at the end edge. Its result holds the requests and
events raised in that clock, which the rules of the clock before caused.
Estimator.clock() adds one clock's words.
"""
import pathlib
import re

NUM_PAIRS    = 4
UNIT         = 1024
RESULT_MAX   = 65535
MSE_LOG2_MIN = 4
MSE_LOG2_MAX = 14
DATA_WINDOW  = 64
DATA_LEVEL   = 192
DATA_LOSS_MAX = 511
DATA_LOSS_WINDOWS = 32
ATTEMPTS_MAX = 255
COUNT_MAX    = 0xFFFF
LINK_TIME_MAX = 0xFFFF_FFFF
LOSS_MAX     = 15
WAIT_MAX     = (1 << 18) - 1
BINS         = 8
BIN_THRESHOLDS = 7
LINE_OFFSET  = 32
CLASSES      = 8
ENTRIES      = CLASSES + 1
LOCK_ENTRY   = CLASSES
TAPS         = 16
LOAD_CLOCKS  = 16
LOAD_DELAY   = 2
SETTLE_UNIT  = 8
WINDOW_AGE   = 3
BIN_WINDOWS  = 4

# phases as reported in rx_status[3:1]
IDLE, GAIN, ECHO, TIMING, ALIGN, REFERENCE, DECISION, TRELLIS = range(8)
HOLDOFF = 8
START   = 9

FAIL_ATTEMPT   = 7
FAIL_STEPS     = 9
FAIL_FAR_END   = 10

MODE_ZERO, MODE_REFERENCE, MODE_DECISION = 0, 1, 2

# class enable bits in the order FFE, gain, echo, NEXT, DFE
CLASS_FFE, CLASS_GAIN, CLASS_ECHO, CLASS_NEXT, CLASS_DFE = (1 << bit for bit in range(5))
CLASSES_ALL = 0x1F
CLASSES_CANCEL = CLASS_ECHO | CLASS_NEXT
CLASSES_RECEIVE = CLASS_FFE | CLASS_GAIN | CLASS_DFE

# phase order of each role
ORDER_MASTER = (GAIN, ECHO, TIMING, ALIGN, REFERENCE, DECISION, TRELLIS)
ORDER_SLAVE  = (GAIN, TIMING, ALIGN, REFERENCE, ECHO, DECISION, TRELLIS)

# registers of the new startup
REG_SEQ_FAREND  = 0x12C
REG_BIN_THRESH0 = 0x130
REG_BIN_THRESH1 = 0x134
REG_BIN_STATUS  = 0x16C
REG_LINE_LEVEL  = 0x170
REG_OVL_MIN     = 0x174
REG_CORR_01     = 0x178
REG_CORR_23     = 0x17C
REG_TIMING_CFG1 = 0x180
REG_SEARCH_CFG  = 0x184
REG_CLASS_STATUS = 0x188
SEQ_FAREND_RESET = (24 << 16) | 160
SEARCH_CFG_RESET = 8 << 24
REG_ADAPT_CTRL  = 0x044

# level code steps per quarter dB, round(40 log10(1 + m / 16))
QDB_STEP = (0, 1, 2, 3, 4, 5, 6, 6, 7, 8, 8, 9, 10, 10, 11, 11)


def seq_fields(registers):
    """Sequencer, estimator and AGC fields from register words {offset: value}."""
    cfg = registers[0x104]
    timeout0 = registers[0x108]
    timeout1 = registers[0x10C]
    dwell = registers[0x110]
    thresh0 = registers[0x114]
    thresh1 = registers[0x118]
    farend = registers.get(REG_SEQ_FAREND, SEQ_FAREND_RESET)
    bins0 = registers.get(REG_BIN_THRESH0, 0)
    bins1 = registers.get(REG_BIN_THRESH1, 0)
    search = registers.get(REG_SEARCH_CFG, SEARCH_CFG_RESET)
    return {
        "mse_win_log2":    cfg & 0xF,
        "ovl_persist":     (cfg >> 4) & 0xF,
        "ovl_steps":       (cfg >> 8) & 0xF,
        "retrain_windows": (cfg >> 12) & 0xF,
        "data_count":      (cfg >> 16) & 0xFF,
        "map_ovr":         (cfg >> 24) & 1,
        "timeout":         {GAIN: timeout0 & 0xFF, ECHO: (timeout0 >> 8) & 0xFF, TIMING: (timeout0 >> 16) & 0xFF,
                            ALIGN: (timeout0 >> 24) & 0xFF, REFERENCE: timeout1 & 0xFF,
                            DECISION: (timeout1 >> 8) & 0xFF},
        "attempt":         (timeout1 >> 16) & 0xFFFF,
        "echo_dwell":      dwell & 0xFF,
        "gain_settle":     (dwell >> 8) & 0xFF,
        "ovl_settle":      (dwell >> 16) & 0xFF,
        "holdoff":         (dwell >> 24) & 0xFF,
        "thresh_timing":   thresh0 & 0xFFFF,
        "thresh_reference": (thresh0 >> 16) & 0xFFFF,
        "thresh_retrain":  thresh1 & 0xFFFF,
        "thresh_signal":   (thresh1 >> 16) & 0xFFFF,
        "master_target":   registers[0x11C] & 0x3FF,
        "tx_wait":         farend & 0xFF,
        "presence":        (farend >> 16) & 0xFFF,
        "bin_thresh":      [(bins0 >> (8 * index)) & 0xFF for index in range(4)]
                           + [(bins1 >> (8 * index)) & 0xFF for index in range(3)],
        "force_bin":       (bins1 >> 24) & 0x7,
        "force_en":        (bins1 >> 28) & 1,
        "force_class":     [(search >> (4 * pair)) & 0x7 for pair in range(NUM_PAIRS)],
        "class_force_en":  [(search >> (16 + pair)) & 1 for pair in range(NUM_PAIRS)],
        "settle":          (search >> 24) & 0xFF,
        "timing_pair":     (registers.get(REG_ADAPT_CTRL, 0x2) >> 13) & 0x3,
    }


def search_cfg_word(force_class=(0, 0, 0, 0), force_en=(0, 0, 0, 0), settle=8):
    """SEARCH_CFG from the forced classes, their enables and the settle field."""
    word = sum((int(value) & 0x7) << (4 * pair) for pair, value in enumerate(force_class))
    word |= sum((int(value) & 1) << (16 + pair) for pair, value in enumerate(force_en))
    return word | ((int(settle) & 0xFF) << 24)


def class_status_word(entries, running):
    """CLASS_STATUS from the entry of each pair at its last load and the search flag."""
    return sum((int(entry) & 0xF) << (4 * pair) for pair, entry in enumerate(entries)) | (int(running) << 16)


def bin_thresh_words(thresholds, force_bin=0, force_en=0):
    """BIN_THRESH0 and BIN_THRESH1 words from seven threshold codes."""
    low = sum((int(value) & 0xFF) << (8 * index) for index, value in enumerate(thresholds[:4]))
    high = sum((int(value) & 0xFF) << (8 * index) for index, value in enumerate(thresholds[4:7]))
    return low, high | ((force_bin & 0x7) << 24) | ((force_en & 1) << 28)


def at_least_one(value):
    return max(1, int(value))


# -----------------------------------------------------------------------------
# Level code, line level and bin
# -----------------------------------------------------------------------------
def qdb(value):
    """Level code of a 16-bit mean square in quarter dB."""
    value = int(value)
    if value <= 0:
        return 0
    exponent = value.bit_length() - 1
    if exponent >= 4:
        mantissa = (value >> (exponent - 4)) & 0xF
    else:
        mantissa = (value << (4 - exponent)) & 0xF
    return 12 * exponent + QDB_STEP[mantissa]


def line_level(level, code):
    return qdb(level) + LINE_OFFSET - int(code)


def choose_bin(level_code, thresholds):
    """Number of thresholds above the line level."""
    return sum(1 for threshold in thresholds if level_code < threshold)


def shared_level(levels):
    """Second smallest line level of the four pairs, equal values counted separately.

    Logical pair 0 carries only +1 and -1 in training, so its level reads about
    3 dB high, and one bin taken from the others serves every pair.
    """
    return sorted(int(level) for level in levels)[1]


# -----------------------------------------------------------------------------
# Preset tables of the generated package
# -----------------------------------------------------------------------------
PRESET_PACKAGE = pathlib.Path(__file__).resolve().parents[2] / "rtl" / "pkg" / "jj_preset_pkg.sv"
PRESET_SHAPES = {"PresetFfe": (2, BINS, ENTRIES, TAPS), "PresetDfe": (2, BINS, ENTRIES, TAPS),
                 "PresetGain": (2, BINS, ENTRIES), "PresetCodeScale": (32,), "PresetThresh": (2, BIN_THRESHOLDS)}
VARIANT_INDEX = {"edge": 0, "reach": 1}
SV_NUMBER = re.compile(r"(-?)\s*(?:\d+)?'(s?)([dDhHbB])([0-9a-fA-F_]+)|(-?\d+)")
_preset_cache = {}


def _sv_values(text):
    values = []
    for sign, _, base, digits, plain in SV_NUMBER.findall(text):
        if plain:
            values.append(int(plain))
            continue
        radix = {"d": 10, "h": 16, "b": 2}[base.lower()]
        value = int(digits.replace("_", ""), radix)
        values.append(-value if sign else value)
    return values


def package_tables(path=PRESET_PACKAGE):
    """Every preset table of the package as flat lists, read from its initializers."""
    text = re.sub(r"//[^\n]*", "", pathlib.Path(path).read_text())
    tables = {}
    for name, shape in PRESET_SHAPES.items():
        match = re.search(rf"\b{name}\b[^=;]*=\s*'\{{(.*?)\}}\s*;", text, re.S)
        if match is None:
            raise ValueError(f"{path}: no initializer of {name}")
        values = _sv_values(match.group(1))
        size = 1
        for extent in shape:
            size *= extent
        if len(values) != size:
            raise ValueError(f"{path}: {name} holds {len(values)} values, {size} expected")
        tables[name] = values
    return tables


def preset_tables(variant, path=PRESET_PACKAGE):
    """ffe and dfe [bin][entry][16], gain [bin][entry], code_scale [32] and thresh [7] of one variant."""
    key = (variant, str(path))
    if key not in _preset_cache:
        tables = package_tables(path)
        index = VARIANT_INDEX[variant]

        def entries(name):
            size = BINS * ENTRIES * TAPS
            flat = tables[name][index * size:(index + 1) * size]
            return [[flat[(chosen * ENTRIES + entry) * TAPS:(chosen * ENTRIES + entry + 1) * TAPS]
                     for entry in range(ENTRIES)] for chosen in range(BINS)]

        gain = tables["PresetGain"][index * BINS * ENTRIES:(index + 1) * BINS * ENTRIES]
        _preset_cache[key] = {
            "ffe":        entries("PresetFfe"),
            "dfe":        entries("PresetDfe"),
            "gain":       [gain[chosen * ENTRIES:(chosen + 1) * ENTRIES] for chosen in range(BINS)],
            "code_scale": tables["PresetCodeScale"],
            "thresh":     tables["PresetThresh"][index * BIN_THRESHOLDS:(index + 1) * BIN_THRESHOLDS],
        }
    return _preset_cache[key]


def bin_thresh_resets(tables):
    low, high = bin_thresh_words(tables["thresh"])
    return {REG_BIN_THRESH0: low, REG_BIN_THRESH1: high}


def entry_gain(tables, chosen, entry, code):
    """Slicer gain of an entry load, min(65535, rnd_15(PresetGain * PresetCodeScale[g]))."""
    product = int(tables["gain"][chosen][entry]) * int(tables["code_scale"][int(code)])
    return min(RESULT_MAX, (product + (1 << 14)) >> 15)


def load_writes(request, start):
    """(clock, pair, entry, index) of every write of a load request raised in clock start.

    The gain of index 0 takes the code held in the clock before its write.
    """
    writes = []
    for order, pair in enumerate(pair for pair in range(NUM_PAIRS) if request["pairs"][pair]):
        for index in range(TAPS):
            writes.append((start + LOAD_DELAY + LOAD_CLOCKS * order + index, pair, request["entries"][pair], index))
    return writes


def empty_load(chosen=0):
    """The load request of the start clock, which writes nothing and ends the writes of an earlier load."""
    return {"pairs": [0] * NUM_PAIRS, "entries": [0] * NUM_PAIRS, "bin": chosen}


# -----------------------------------------------------------------------------
# Error and signal estimator
# -----------------------------------------------------------------------------
def window_log2(win_log2):
    return min(MSE_LOG2_MAX, max(MSE_LOG2_MIN, int(win_log2)))


class Estimator:
    """Windowed mean squares of e_p and d_p and the correlation of d_p with r_p."""

    def __init__(self, win_log2):
        self.log2 = window_log2(win_log2)
        self.last = (1 << self.log2) - 1
        self.clear()

    def clear(self):
        self.count = 0
        self.error_sum = [0] * NUM_PAIRS
        self.signal_sum = [0] * NUM_PAIRS
        self.corr_sum = [0] * NUM_PAIRS
        self.mse = [0] * NUM_PAIRS
        self.sig = [0] * NUM_PAIRS
        self.corr = [0] * NUM_PAIRS
        self.done = 0

    def clock(self, running, restart, e, d, r=None):
        """Add one clock; the results and done flag move at the end edge.

        A stopped clock keeps the results for one clock, so they read 0 from
        the second stopped clock on.
        """
        if not running:
            self.clear()
            return
        r = r if r is not None else [0] * NUM_PAIRS
        done = 0
        error_sum = [total + int(value) * int(value) for total, value in zip(self.error_sum, e)]
        signal_sum = [total + int(value) * int(value) for total, value in zip(self.signal_sum, d)]
        corr_sum = [total + int(value) * int(symbol) for total, value, symbol in zip(self.corr_sum, d, r)]
        if self.count == self.last:
            self.mse = [min(RESULT_MAX, total >> self.log2) for total in error_sum]
            self.sig = [min(RESULT_MAX, total >> self.log2) for total in signal_sum]
            self.corr = [total >> self.log2 for total in corr_sum]
            done = 1
            error_sum = [0] * NUM_PAIRS
            signal_sum = [0] * NUM_PAIRS
            corr_sum = [0] * NUM_PAIRS
            self.count = 0
        else:
            self.count += 1
        if restart:
            error_sum = [0] * NUM_PAIRS
            signal_sum = [0] * NUM_PAIRS
            corr_sum = [0] * NUM_PAIRS
            self.count = 0
        self.error_sum = error_sum
        self.signal_sum = signal_sum
        self.corr_sum = corr_sum
        self.done = done


# -----------------------------------------------------------------------------
# Controls
# -----------------------------------------------------------------------------
def classes_of(phase, master, join, frozen=0):
    if phase in (GAIN, TIMING, ALIGN):
        return 0
    if phase == ECHO and master:
        return 0 if frozen else CLASSES_CANCEL
    if phase == ECHO:
        return CLASSES_CANCEL | (CLASSES_RECEIVE if join else 0)
    if phase == REFERENCE:
        return CLASSES_ALL if master else CLASSES_RECEIVE
    return CLASSES_ALL


def mode_of(phase, master):
    if phase == GAIN or (phase == ECHO and master):
        return MODE_ZERO
    if phase in (REFERENCE, ECHO):
        return MODE_REFERENCE
    return MODE_DECISION


def controls(phase, master, settle, join=0, searching=0, frozen=0):
    """Controls of a clock from its phase, the role of the attempt, the settle flag, the join bit, the
    search flag and the freeze of the master's confirm."""
    if phase not in ORDER_MASTER:
        return {"run": 0, "mode": MODE_DECISION, "adapt_en": 0, "agc_en": 0, "dc_en": 0, "loc_ok": 0,
                "trellis_en": 0, "five_level": 0, "data_mode": 0, "timing_hold": 0, "timing_en": 0,
                "flywheel": 0, "timing_freeze": 0}
    after_gain = int(phase != GAIN)
    return {
        "run":           1,
        "mode":          mode_of(phase, master),
        "adapt_en":      0 if searching else classes_of(phase, master, join, frozen),
        "agc_en":        int(phase == GAIN),
        "dc_en":         int(after_gain and not searching),
        "loc_ok":        int(phase in (DECISION, TRELLIS)),
        "trellis_en":    int(phase == TRELLIS),
        "five_level":    int(phase in (DECISION, TRELLIS)),
        "data_mode":     int(phase == TRELLIS and not settle),
        "timing_hold":   int(not master and after_gain),
        "timing_en":     after_gain,
        "flywheel":      int(phase == ECHO and not master),
        "timing_freeze": int(phase == ECHO and not master and not join),
    }


def next_phase_of(phase, master):
    order = ORDER_MASTER if master else ORDER_SLAVE
    return order[order.index(phase) + 1]


# -----------------------------------------------------------------------------
# Sequencer
# -----------------------------------------------------------------------------
def quiet_requests():
    return {"preset": 0, "map_clear": 0, "window_restart": 0, "schedule_restart": 0, "search_start": 0,
            "gain_down": [0] * NUM_PAIRS, "load": None, "bins": None, "levels": None,
            "link_up": 0, "link_down": 0, "startup_fail": 0, "retrain": 0, "ovl_min": 0}


class Sequencer:
    """Phases, timers, far-end checks, overload handling and status of the startup sequencer."""

    def __init__(self, fields, unit=UNIT):
        self.fields = dict(fields)
        self.unit = unit
        self.state = IDLE
        self.role = 0
        self.fail_flag = 0
        self.fail_code = 0
        self.failures = 0
        self.retrains = 0
        self.ovl_min = 0
        self.attempts = 0
        self.link_time = 0
        self.link_count = 0
        self.settle_left = 0
        self.levels_source = [0] * NUM_PAIRS
        self.energy_seen = False
        self.wait_count = 0
        self.bins = [0] * NUM_PAIRS
        self.levels = [0] * NUM_PAIRS
        self.entries = [0] * NUM_PAIRS
        self.search = None
        self.move_left = 0
        self.chosen_bin = 0
        self.pending = quiet_requests()
        self._new_phase()

    @property
    def phase(self):
        """Phase as reported, idle in the start clock and the hold-off."""
        return self.state if self.state in ORDER_MASTER else IDLE

    @property
    def running(self):
        return self.state in ORDER_MASTER

    @property
    def settling(self):
        return self.running and self.settle_left > 0

    @property
    def searching(self):
        return int(self.running and self.search is not None)

    @property
    def frozen(self):
        """The master's cancellers held from the clock after the far-end trigger through its confirm."""
        return int(self.state == ECHO and self.role == 1 and self.confirming)

    def controls(self):
        """Controls of the clock held now."""
        return controls(self.state, self.role, self.settling, self.join, self.searching, self.frozen)

    def class_status(self):
        """CLASS_STATUS as held now."""
        return class_status_word(self.entries, self.searching)

    @property
    def tx_ready(self):
        return int(self.running and self.energy_seen
                   and self.wait_count >= self.unit * self.fields["tx_wait"])

    def status_word(self):
        """SEQ_STATUS as held now."""
        word = self.phase | (int(self.phase in (DECISION, TRELLIS)) << 3) | (self.fail_flag << 4)
        word |= (self.fail_code & 0xF) << 8 | (self.attempts << 16)
        return word | (self.join << 24) | (self.tx_ready << 25)

    def _new_phase(self):
        self.phase_count = 0
        self.gain_settle = 0
        self.shown = False
        self.data_counts = [0] * NUM_PAIRS
        self.data_loss = 0
        self.applied = False
        self.loss = 0
        self.join = 0
        self.echo_level = [0] * NUM_PAIRS
        self.echo_seen = False
        self.confirming = False
        self.confirm_count = 0
        self.level_sum = [0] * NUM_PAIRS
        self.gain_windows = []
        self.settled_windows = 0

    def _start_attempt(self):
        self.state = GAIN
        self.search = None
        self.attempt_count = 0
        self.persist = 0
        self.steps_taken = 0
        self.settle_left = 0
        self.energy_seen = False
        self.wait_count = 0
        self.attempts = min(ATTEMPTS_MAX, self.attempts + 1)
        self._new_phase()

    def _to_holdoff(self, failure_code, raised):
        self.state = HOLDOFF
        self.holdoff_count = 0
        self.settle_left = 0
        self.join = 0
        self.search = None
        if failure_code:
            self.fail_flag = 1
            self.fail_code = failure_code
            raised["startup_fail"] = 1
        else:
            self.fail_flag = 0
            raised["retrain"] = 1

    def _count_events(self, out):
        # counters take the events raised in this clock at its end edge
        self.failures = min(COUNT_MAX, self.failures + out["startup_fail"])
        self.retrains = min(COUNT_MAX, self.retrains + out["retrain"])
        self.ovl_min = min(COUNT_MAX, self.ovl_min + out["ovl_min"])

    def clock(self, inputs):
        """Evaluate one clock.

        inputs: enabled, master (synchronized), codes (pga_gain of this
        clock), previous_codes, window_end and event (overload window
        visible in this clock), flags (OVL_FLAGS of this clock), mse, sig,
        corr and done (estimator held in this clock), locked, search_done,
        search_valid, timing_acquire (the timing loop's acquisition flag
        held in this clock), data_hits (per pair, abs(d) >= 192 in this clock),
        retrain (COMMIT.retrain in this clock) and link_fail (the monitor's
        request raised in this clock).
        Returns the requests and events raised in this clock.
        """
        out = self.pending
        if not self.running:
            out["gain_down"] = [0] * NUM_PAIRS
            out["schedule_restart"] = 0
        self._count_events(out)
        raised = quiet_requests()
        self.pending = raised
        self.move_left = max(0, self.move_left - 1)
        self._evaluate(inputs, raised)
        return out

    def _evaluate(self, inputs, raised):
        fields = self.fields
        unit = self.unit
        state = self.state
        enabled = inputs["enabled"]
        master = inputs["master"]

        # link time, 0 in the start clock after idle and counting across hold-offs
        held_link_count = self.link_count
        if not enabled or (state != IDLE and master != self.role):
            if state == TRELLIS:
                raised["link_down"] = 1
            if state != IDLE:
                self.state = IDLE
                self.fail_flag = 0
                self.settle_left = 0
                self.join = 0
                self.search = None
            return

        if state == IDLE or (state == HOLDOFF and self.holdoff_count == unit * at_least_one(fields["holdoff"]) - 1):
            if state == IDLE:
                self.attempts = 0
                self.link_count = 0
            else:
                self.link_count = min(LINK_TIME_MAX, held_link_count + 1)
            self.state = START
            self.role = master
            self.fail_flag = 0
            raised.update(preset=1, map_clear=1, window_restart=1, load=empty_load(self.chosen_bin))
            return
        self.link_count = min(LINK_TIME_MAX, held_link_count + 1)
        if state == HOLDOFF:
            self.holdoff_count += 1
            return
        if state == START:
            self._start_attempt()
            return

        # running phases
        phase = state
        role = self.role
        n = self.phase_count
        attempt = self.attempt_count
        signal = fields["thresh_signal"]
        sig = inputs["sig"]
        mse = inputs["mse"]
        if phase == TRELLIS and n == 0:
            self.link_time = held_link_count
        counted = bool(inputs["done"]) and n >= 2
        if phase == GAIN:
            changed = inputs["codes"] != inputs["previous_codes"]
            self.gain_settle = 0 if n == 0 or changed else self.gain_settle + 1

            # windows that lie entirely at unchanged codes
            settled = counted and self.gain_settle >= 1 << window_log2(fields["mse_win_log2"])
            if self.gain_settle == 0:
                self.settled_windows = 0
            elif settled:
                self.settled_windows = min(BIN_WINDOWS, self.settled_windows + 1)
            if counted:
                self.gain_windows = (self.gain_windows + [[line_level(value, code) for value, code
                                                           in zip(sig, inputs["codes"])]])[-BIN_WINDOWS:]
        if counted:
            self.shown = True
        shown = self.shown

        # transmit wait from the last onset of far-end energy, restarted by a window without it
        wait = self.wait_count
        elapsed = self.energy_seen and wait >= unit * fields["tx_wait"]
        if phase != TRELLIS and inputs["done"]:
            if not all(value >= signal for value in sig):
                self.energy_seen = False
                self.wait_count = 0
            elif not self.energy_seen:
                self.energy_seen = True
                wait = 0
        if self.energy_seen:
            self.wait_count = min(WAIT_MAX, wait + 1)

        failure = 0
        if phase != TRELLIS:
            if attempt == unit * at_least_one(fields["attempt"]) - 1:
                failure = FAIL_ATTEMPT
            elif fields["timeout"][phase] and n == unit * fields["timeout"][phase] - 1:
                failure = phase

        # far-end presence from the timing phase on, in the slave's echo phase too
        checked = phase in (TIMING, ALIGN, REFERENCE, DECISION) or (phase == ECHO and not role)
        if checked and counted:
            if phase in (REFERENCE, ECHO):
                absent = all(value < fields["presence"] for value in inputs["corr"])
            else:
                absent = all(value < signal for value in sig)
            self.loss = min(LOSS_MAX, self.loss + 1) if absent else 0
            if absent and self.loss >= at_least_one(fields["retrain_windows"]):
                failure = failure or FAIL_FAR_END

        # coded data on every pair within a data window, and its loss in the trellis phase
        slot = n % DATA_WINDOW
        self.data_counts = [(0 if slot == 0 else count) + int(bool(hit))
                            for count, hit in zip(self.data_counts, inputs["data_hits"])]
        data_seen = all(count >= at_least_one(fields["data_count"]) for count in self.data_counts)
        if phase == TRELLIS and slot == DATA_WINDOW - 1:
            self.data_loss = 0 if data_seen else min(DATA_LOSS_MAX, self.data_loss + 1)
            if not data_seen and self.data_loss >= DATA_LOSS_WINDOWS * at_least_one(fields["retrain_windows"]):
                failure = failure or FAIL_FAR_END

        # overload from the phase after the gain phase on
        step_pairs = None
        if phase != GAIN:
            if self.settle_left:
                self.settle_left -= 1
            elif inputs["window_end"]:
                self.persist = self.persist + 1 if inputs["event"] else 0
                if self.persist >= at_least_one(fields["ovl_persist"]):
                    self.persist = 0
                    flagged = [bool(flag) for flag in inputs["flags"]]
                    codes = inputs["codes"]
                    if any(flag and code == 0 for flag, code in zip(flagged, codes)):
                        raised["ovl_min"] = 1
                    above = [int(flag and code > 0) for flag, code in zip(flagged, codes)]
                    if any(above):
                        if self.steps_taken >= fields["ovl_steps"]:
                            failure = failure or FAIL_STEPS
                        else:
                            step_pairs = above

        # link fail of the monitor in the trellis phase
        link_fail = phase == TRELLIS and bool(inputs["link_fail"])

        # phase-class search of the timing phase
        search_plan = self._search_plan(inputs) if phase == TIMING and self.search is not None else None

        # exit of the phase
        next_phase = None
        trigger = False
        dwell = unit * at_least_one(fields["echo_dwell"])
        if phase == GAIN:
            if (self.gain_settle >= unit * at_least_one(fields["gain_settle"]) - 1
                    and (role or self.settled_windows >= BIN_WINDOWS)):
                next_phase = next_phase_of(GAIN, role)
        elif phase == ECHO and role:
            far = [max(0, value - level) for value, level in zip(sig, self.echo_level)]
            if counted and n >= dwell + 1:
                present = all(value >= signal for value in far)
                if self.confirming:
                    if present:
                        self.confirm_count += 1
                        self.level_sum = [total + line_level(value, code)
                                          for total, value, code in zip(self.level_sum, far, inputs["codes"])]
                        if self.confirm_count == BIN_WINDOWS:
                            next_phase = TIMING
                            self.levels_source = [total // BIN_WINDOWS for total in self.level_sum]
                    else:
                        self.confirming = False
                else:
                    trigger = present and self.echo_seen

                    # lowest echo-only level since the dwell, which the far end can only raise
                    self.echo_level = ([min(value, level) for value, level in zip(sig, self.echo_level)]
                                       if self.echo_seen else list(sig))
                    self.echo_seen = True
        elif phase == ECHO:
            if n >= dwell - 1 and shown and all(value < fields["thresh_reference"] for value in mse):
                next_phase = DECISION
        elif phase == TIMING:
            if search_plan is not None and search_plan["ended"]:
                scores, levels = search_plan["scores"], search_plan["levels"]
                if (all(value < fields["thresh_timing"] for value in scores)
                        and all(value >= signal for value in levels) and not inputs["timing_acquire"]):
                    next_phase = ALIGN
        elif phase == ALIGN:
            if inputs["locked"] and (fields["map_ovr"] or self.applied):
                next_phase = REFERENCE
        elif phase == REFERENCE:
            if (shown and inputs["locked"] and all(value < fields["thresh_reference"] for value in mse)
                    and (role or elapsed)):
                next_phase = next_phase_of(REFERENCE, role)
        elif phase == DECISION and data_seen:
            next_phase = TRELLIS

        # join of the slave's echo phase
        join_next = self.join
        if phase == ECHO and not role and shown and all(value < fields["thresh_timing"] for value in mse):
            join_next = 1

        # search requests and the applied flag of the align phase
        search_retry = False
        if phase == ALIGN:
            search_retry = bool(inputs["search_done"]) and not inputs["search_valid"] and not fields["map_ovr"]
            if inputs["search_done"] and inputs["search_valid"]:
                self.applied = True

        self.phase_count += 1
        self.attempt_count += 1
        self.join = join_next

        if failure:
            self._to_holdoff(failure, raised)
            raised["link_down"] = int(phase == TRELLIS)
            return
        if inputs["retrain"] or link_fail:
            self._to_holdoff(0, raised)
            raised["link_down"] = int(phase == TRELLIS)
            return
        if step_pairs is not None:
            raised["gain_down"] = step_pairs
            raised["schedule_restart"] = 1
            self.steps_taken += 1
            self.settle_left = unit * at_least_one(fields["ovl_settle"])
        if trigger:
            raised["window_restart"] = 1
            self.confirming = True
            self.confirm_count = 0
            self.level_sum = [0] * NUM_PAIRS
        if search_retry and next_phase is None:
            raised["search_start"] = 1
        if next_phase is not None:
            raised["window_restart"] = 1
            if next_phase == ECHO and role:
                raised["schedule_restart"] = 1
            if next_phase == TRELLIS:
                raised["link_up"] = 1
            if next_phase == ALIGN and not fields["map_ovr"]:
                raised["search_start"] = 1
            self.search = None
            if next_phase == TIMING:
                self._choose_bins(role, inputs["codes"], raised)
                self._move_load(role, raised)
            self.state = next_phase
            self._new_phase()
            if next_phase == TIMING and role:
                self._start_search(raised, first=True)
            return

        if search_plan is not None:
            self._apply_search(search_plan, raised)
        elif (phase == TIMING and not role and self.search is None and counted and not inputs["timing_acquire"]
              and mse[fields["timing_pair"]] < fields["thresh_timing"] and self.move_left == 0):
            self._start_search(raised)

    def _choose_bins(self, role, codes, raised):
        fields = self.fields
        if role:
            levels = list(self.levels_source)
        else:
            windows = self.gain_windows
            levels = [sum(window[pair] for window in windows) // BIN_WINDOWS for pair in range(NUM_PAIRS)]
        if fields["force_en"]:
            bins = [fields["force_bin"]] * NUM_PAIRS
        else:
            bins = [choose_bin(shared_level(levels), fields["bin_thresh"])] * NUM_PAIRS
        self.chosen_bin = bins[0]
        raised.update(bins=bins, levels=levels)

    # -- loads and the phase-class search
    def _settle(self):
        return SETTLE_UNIT * at_least_one(self.fields["settle"])

    def _cause_load(self, entries, raised):
        """Cause a load of the pairs whose entry is not None; return the settle length."""
        pairs = [int(entry is not None) for entry in entries]
        count = sum(pairs)
        if count == 0:
            return self._settle()
        for pair, entry in enumerate(entries):
            if entry is not None:
                self.entries[pair] = entry
        raised["load"] = {"pairs": pairs, "entries": [0 if entry is None else entry for entry in entries],
                          "bin": self.chosen_bin}
        return LOAD_CLOCKS * count + self._settle()

    def _move_load(self, role, raised):
        fields = self.fields
        start = 0 if role else LOCK_ENTRY
        entries = [fields["force_class"][pair] if fields["class_force_en"][pair] else start
                   for pair in range(NUM_PAIRS)]
        self.move_settle = self._cause_load(entries, raised)

        # the slave's first search waits for the settle of a four-pair load
        self.move_left = LOAD_CLOCKS * NUM_PAIRS + self._settle()

    def _searched(self):
        fields = self.fields
        return [not fields["class_force_en"][pair] and (self.role or pair != fields["timing_pair"])
                for pair in range(NUM_PAIRS)]

    def _start_search(self, raised, first=False):
        """Step 0 of a search; the master's first one is the load of the move into timing."""
        searched = self._searched()
        if first:
            length = self.move_settle
        else:
            length = self._cause_load([0 if chosen else None for chosen in searched], raised)
        self.search = {"step": 0, "timer": 1, "length": length, "searched": searched,
                       "scores": [0] * NUM_PAIRS, "best": [0] * NUM_PAIRS, "levels": [0] * NUM_PAIRS}

    def _search_plan(self, inputs):
        """What the search does in this clock, applied only while the phase stays."""
        search = self.search
        timer = search["timer"]
        length = search["length"]
        plan = {"restart": False, "step_end": False, "ended": False, "scores": search["scores"],
                "levels": search["levels"]}
        if search["step"] < CLASSES:
            plan["restart"] = timer == length - 1
            if timer >= length - 1 + WINDOW_AGE and inputs["done"]:
                plan["step_end"] = True
                step = search["step"]
                scores = list(search["scores"])
                best = list(search["best"])
                for pair in range(NUM_PAIRS):
                    if search["searched"][pair] and (step == 0 or inputs["mse"][pair] < scores[pair]):
                        scores[pair] = int(inputs["mse"][pair])
                        best[pair] = step
                levels = search["levels"]
                if step == CLASSES - 1:
                    scores = [score if chosen else int(value)
                              for score, chosen, value in zip(scores, search["searched"], inputs["mse"])]
                    levels = [int(value) for value in inputs["sig"]]
                plan.update(scores=scores, best=best, levels=levels)
        else:
            plan["ended"] = timer == length - 1
        return plan

    def _apply_search(self, plan, raised):
        search = self.search
        if plan["restart"]:
            raised["window_restart"] = 1
        if plan["ended"]:
            self._start_search(raised)
            return
        if plan["step_end"]:
            search.update(scores=plan["scores"], best=plan["best"], levels=plan["levels"])
            search["step"] += 1
            if search["step"] < CLASSES:
                entries = [search["step"] if chosen else None for chosen in search["searched"]]
            else:
                entries = [best if chosen else None for best, chosen in zip(search["best"], search["searched"])]
            search["length"] = self._cause_load(entries, raised)
            search["timer"] = 1
            return
        search["timer"] += 1
