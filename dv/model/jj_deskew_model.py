# =============================================================================
# jj_deskew_model.py
# Deskew search over the tentative decisions
# =============================================================================
"""Bit-exact deskew search and the far end's training symbols.

DeskewSearch.clock() takes one clock's start request and observation and
returns (done, valid). The applied map is held in DeskewSearch.applied.
"""
import numpy as np

NUM_PAIRS      = 4
STATE_BITS     = 33
CHECK_COUNT    = 64
CHECK_MISSES   = 4
DELTA_MAX      = 7
DELTAS         = 2 * DELTA_MAX + 1
SCAN_CLOCKS    = NUM_PAIRS * DELTAS
WIN_LOG2_MIN   = 6
WIN_LOG2_MAX   = 12
SKEW_SPAN      = 7
PAIR_TAPS      = [(3, 8, 17), (11, 5, 26), (19, 2, 30)]
FAR_END_TAP    = {1: 20, 0: 13}

IDLE, LOCK, CORRELATE, DECIDE, DONE = range(5)


def deskew_fields(word):
    return {"win_log2": word & 0xF, "min_corr": (word >> 8) & 0xFF}


def window_log2(value):
    return min(WIN_LOG2_MAX, max(WIN_LOG2_MIN, int(value)))


def identity_map():
    return {"phys": [0, 1, 2, 3], "invert": [0, 0, 0, 0], "skew": [0, 0, 0, 0]}


class BitSequence:
    """The far end's bit sequence s[n], extended by the recursion on demand.

    bits holds s[base], s[base + 1], ... in order.
    """

    def __init__(self, tap, bits, base):
        self.tap = tap
        self.bits = list(bits)
        self.base = base

    def bit(self, index):
        offset = index - self.base
        if offset < 0:
            raise ValueError(f"sequence index {index} lies before the known bits")
        bits = self.bits
        while offset >= len(bits):
            bits.append(bits[-self.tap] ^ bits[-STATE_BITS])
        return bits[offset]

    def symbol(self, logical, index):
        """g_l[index], the far end's symbol of logical pair l after step index."""
        if logical == 0:
            return -1 if self.bit(index) else 1
        zero, first, second = PAIR_TAPS[logical - 1]
        if self.bit(index - zero):
            return 0
        return -1 if self.bit(index - first) ^ self.bit(index - second) else 1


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
    result = identity_map()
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
        self.runs = [0] * NUM_PAIRS
        self.signs = [[] for _ in range(NUM_PAIRS)]
        self.candidate = None

    def _predict(self, state):
        """Next bit of a predictor whose list holds the newest bit last."""
        return state[-self.tap] ^ state[-STATE_BITS]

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
                self.applied = self.result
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
        if self.candidate is None:
            for pair in range(NUM_PAIRS):
                value = int(quartet[pair])
                if value == 0:
                    self.runs[pair] = 0
                    self.signs[pair] = []
                else:
                    self.runs[pair] += 1
                    self.signs[pair].append(1 if value < 0 else 0)
                    del self.signs[pair][:-STATE_BITS]
            for pair in range(NUM_PAIRS):
                if self.runs[pair] >= STATE_BITS:
                    first = list(self.signs[pair])
                    self.candidate = pair
                    self.predictors = [first, [1 - bit for bit in first]]
                    self.misses = [0, 0]
                    self.checked = 0
                    break
            return

        value = int(quartet[self.candidate])
        observed = 1 if value < 0 else 0
        for index in range(2):
            state = self.predictors[index]
            predicted = self._predict(state)
            state.append(predicted)
            if index == 0:
                miss = value == 0 or observed != predicted
            else:
                miss = value == 0 or observed == predicted
            self.misses[index] += int(miss)
        self.checked += 1
        if self.checked < CHECK_COUNT:
            return
        chosen = next((index for index in range(2) if self.misses[index] <= CHECK_MISSES), None)
        if chosen is None:
            self._enter_lock()
            return
        bits = self.predictors[chosen]
        self.sequence = BitSequence(self.tap, bits, -len(bits))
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
