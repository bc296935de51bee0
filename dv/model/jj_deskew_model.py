# =============================================================================
# jj_deskew_model.py
# Deskew search over the tentative decisions
# =============================================================================
"""Bit-exact deskew search and the far end's training symbols.

DeskewSearch.clock() takes one clock's start request and observation and
returns (done, valid). The applied map and reference pair are held in
DeskewSearch.applied.
"""
import numpy as np

NUM_PAIRS      = 4
STATE_BITS     = 33
CHECK_COUNT    = 64
CHECK_MISSES   = 4
POLARITIES     = (1, -1)
DELTA_MAX      = 7
DELTAS         = 2 * DELTA_MAX + 1
SCAN_CLOCKS    = NUM_PAIRS * DELTAS
WIN_LOG2_MIN   = 6
WIN_LOG2_MAX   = 12
SKEW_SPAN      = 7
PAIR_TAPS      = [(27, 4, 15), (3, 8, 17), (11, 5, 26), (19, 2, 30)]
SIGN_LEAD      = max(zero - first for zero, first, _ in PAIR_TAPS)
FAR_END_TAP    = {1: 20, 0: 13}

IDLE, LOCK, CORRELATE, DECIDE, DONE = range(5)


def deskew_fields(word):
    return {"win_log2": word & 0xF, "min_corr": (word >> 8) & 0xFF}


def window_log2(value):
    return min(WIN_LOG2_MAX, max(WIN_LOG2_MIN, int(value)))


def identity_map():
    return {"phys": [0, 1, 2, 3], "invert": [0, 0, 0, 0], "skew": [0, 0, 0, 0], "reference": 0}


class BitSequence:
    """The far end's bit sequence s[n], extended by the recursion on demand.

    bits holds s[base], s[base + 1], ... in order. The recursion also runs
    back, s[n - 33] = s[n] xor s[n - tap].
    """

    def __init__(self, tap, bits, base):
        self.tap = tap
        self.bits = list(bits)
        self.base = base
        if len(self.bits) < STATE_BITS:
            raise ValueError("33 bits are needed")

    def bit(self, index):
        bits = self.bits
        while index < self.base:
            bits.insert(0, bits[STATE_BITS - 1] ^ bits[STATE_BITS - 1 - self.tap])
            self.base -= 1
        offset = index - self.base
        while offset >= len(bits):
            bits.append(bits[-self.tap] ^ bits[-STATE_BITS])
        return bits[offset]

    def symbol(self, logical, index):
        """g_l[index], the far end's symbol of logical pair l after step index."""
        zero, first, second = PAIR_TAPS[logical]
        if self.bit(index - zero):
            return 0
        return -1 if self.bit(index - first) ^ self.bit(index - second) else 1


def lock_predictions(tap, flags, count):
    """Zero flags and decisions predicted for the next `count` observations of one pair.

    flags are the pair's last 33 zero flags, oldest first, taken as the lock-frame
    bits t[0..32]. Returns (t, predicted) where t is extended by the recursion to
    cover every sign tap and predicted[l][k] is g_l at the index at which pair l's
    zero tap reads t[33 + k].
    """
    t = [int(flag) for flag in flags]
    while len(t) < STATE_BITS + count + SIGN_LEAD:
        t.append(t[-tap] ^ t[-STATE_BITS])
    predicted = []
    for zero, first, second in PAIR_TAPS:
        lead, lead2 = zero - first, zero - second
        row = []
        for k in range(STATE_BITS, STATE_BITS + count):
            row.append(0 if t[k] else (-1 if t[k + lead] ^ t[k + lead2] else 1))
        predicted.append(row)
    return t[:STATE_BITS + count], predicted


def decide(correlators, window, min_corr):
    """Scan of the decide stage and the result check.

    correlators is [q][l][delta + 7]. Returns (valid, map) with map in the
    layout of identity_map(), or (False, None).
    """
    correlators = np.asarray(correlators, dtype=np.int64)
    picks = []
    for pair in range(NUM_PAIRS):
        flat = correlators[pair].reshape(-1)
        index = int(np.argmax(np.abs(flat)))
        picks.append((index // DELTAS, index % DELTAS - DELTA_MAX, int(flat[index])))
    floor = (int(min_corr) * window) // 256
    logical = [pick[0] for pick in picks]
    deltas = [pick[1] for pick in picks]
    valid = (len(set(logical)) == NUM_PAIRS and all(abs(pick[2]) >= floor for pick in picks)
             and max(deltas) - min(deltas) <= SKEW_SPAN)
    if not valid:
        return False, None
    result = {"phys": [0, 1, 2, 3], "invert": [0, 0, 0, 0], "skew": [0, 0, 0, 0]}
    low = min(deltas)
    for pair, (lane, delta, total) in enumerate(picks):
        result["phys"][lane] = pair
        result["invert"][lane] = 1 if total < 0 else 0
        result["skew"][pair] = delta - low
    return True, result


class DeskewSearch:
    """Lock, correlate and decide stages of one search, and the applied map."""

    def __init__(self, master, fields):
        self.tap = FAR_END_TAP[1 if master else 0]
        self.fields = dict(fields)
        self.applied = identity_map()
        self.found = 0
        self.stop()

    def stop(self):
        self.stage = IDLE
        self.count = 0
        self.result = None
        self.valid = False

    def clear_map(self):
        self.applied = identity_map()
        self.found = 0

    def status(self):
        """(done, valid) of the clock held now."""
        return self.stage == DONE, self.stage == DONE and self.valid

    def _enter_lock(self):
        self.stage = LOCK
        self.flags = [[] for _ in range(NUM_PAIRS)]
        self.seen = 0
        self.attempt = None
        self.attempts = 0
        self.lock = None

    def _start_attempt(self):
        self.attempt = [lock_predictions(self.tap, self.flags[pair], CHECK_COUNT) for pair in range(NUM_PAIRS)]
        self.misses = [[[0] * len(POLARITIES) for _ in range(NUM_PAIRS)] for _ in range(NUM_PAIRS)]
        self.checked = 0
        self.attempts += 1

    def clock(self, running, start, quartet):
        """One clock. Returns (done, valid) of this clock; the map moves at its end edge."""
        if not running:
            self.stop()
            return False, False

        stage = self.stage
        if stage == IDLE:
            if start:
                self._enter_lock()
            return False, False
        if stage == DONE:
            done, valid = True, self.valid
            if valid:
                self.applied = dict(self.result, reference=self.lock["logical"])
                self.found = 1
            self.stop()
            if start:
                self._enter_lock()
            return done, valid
        if stage == LOCK:
            self._lock(quartet)
        elif stage == CORRELATE:
            self.observed.append(list(quartet))
            if len(self.observed) == self.window:
                self._correlate()
                self.stage = DECIDE
                self.count = 0
        elif stage == DECIDE:
            self.count += 1
            if self.count == SCAN_CLOCKS:
                self.valid, self.result = decide(self.correlators, self.window, self.fields["min_corr"])
                self.stage = DONE
        return False, False

    def _lock(self, quartet):
        values = [int(value) for value in quartet]
        for pair in range(NUM_PAIRS):
            self.flags[pair].append(1 if values[pair] == 0 else 0)
            del self.flags[pair][:-STATE_BITS]
        self.seen += 1

        if self.attempt is not None:
            for pair in range(NUM_PAIRS):
                predicted = self.attempt[pair][1]
                for logical in range(NUM_PAIRS):
                    expected = predicted[logical][self.checked]
                    for index, polarity in enumerate(POLARITIES):
                        self.misses[pair][logical][index] += int(values[pair] != polarity * expected)
            self.checked += 1
            if self.checked == CHECK_COUNT:
                self._finish_attempt()
                return

        if self.attempt is None and self.seen >= STATE_BITS:
            self._start_attempt()

    def _finish_attempt(self):
        best = None
        for pair in range(NUM_PAIRS):
            for logical in range(NUM_PAIRS):
                for index, polarity in enumerate(POLARITIES):
                    misses = self.misses[pair][logical][index]
                    if misses <= CHECK_MISSES and (best is None or misses < best[0]):
                        best = (misses, pair, logical, polarity)
        if best is None:
            self.attempt = None
            self._start_attempt()
            return

        _, pair, logical, polarity = best
        self.lock = {"pair": pair, "logical": logical, "polarity": polarity}

        # The lock pair's zero flag of correlate observation j is t[97 + j] = s[j - Zl].
        t = self.attempt[pair][0]
        self.sequence = BitSequence(self.tap, t, -len(t) - PAIR_TAPS[logical][0])
        self.attempt = None
        self.window = 1 << window_log2(self.fields["win_log2"])
        self.observed = []
        self.stage = CORRELATE

    def _correlate(self):
        observed = np.asarray(self.observed, dtype=np.int64)
        n = observed.shape[0]
        symbols = np.array([[self.sequence.symbol(lane, index) for index in range(-DELTA_MAX, n + DELTA_MAX)]
                            for lane in range(NUM_PAIRS)], dtype=np.int64)
        correlators = np.zeros((NUM_PAIRS, NUM_PAIRS, DELTAS), dtype=np.int64)
        for shift in range(DELTAS):
            correlators[:, :, shift] = observed.T @ symbols[:, shift:shift + n].T
        self.correlators = correlators
