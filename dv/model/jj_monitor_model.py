# =============================================================================
# jj_monitor_model.py
# Link monitor, its estimator and the interrupt line
# =============================================================================
"""Bit-exact monitor: impulse detector and hold, estimator, loss of signal,
MSE alarm, link fail, error propagation, path breaks, counters and irq.

Monitor.clock() evaluates the rules of one clock on the values held in it
and moves the state at the end edge. The decoder-side rules (propagation and
path breaks) do not feed back into the path, so propagation() and
path_break_events() run over whole arrays after decoding. irq_line() turns
the events of every clock into the irq port.
"""
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
import jj_seq_model as seq  # noqa: E402

NUM_PAIRS   = 4
IMP_WINDOW  = 8
IMP_TAIL    = 16
RUN_MAX     = 15
BAD_MAX     = 15
COUNT_MAX   = 0xFFFF

REG_MON_CFG    = 0x124
REG_MON_THRESH = 0x128
MON_CFG_RESET    = 0x1860_0830
MON_THRESH_RESET = 0x0000_0800

# IRQ_STATUS bits
IRQ_OVERLOAD     = 0
IRQ_PATH_BREAK   = 1
IRQ_LINK_UP      = 2
IRQ_LINK_DOWN    = 3
IRQ_STARTUP_FAIL = 4
IRQ_IMPULSE      = 5
IRQ_PROPAGATION  = 6
IRQ_MSE_ALARM    = 7
IRQ_OVL_MIN      = 8
IRQ_BITS         = 9


def monitor_fields(registers):
    """Monitor fields from register words {offset: value}, reset values where missing."""
    mon = int(registers.get(REG_MON_CFG, MON_CFG_RESET))
    thresh = int(registers.get(REG_MON_THRESH, MON_THRESH_RESET))
    fields = seq.seq_fields(registers)
    return {
        "imp_level":       mon & 0xFF,
        "imp_count":       (mon >> 8) & 0x3F,
        "imp_length":      (mon >> 16) & 0xFF,
        "prop_run":        (mon >> 24) & 0xF,
        "imp_en":          (mon >> 28) & 1,
        "mse_alarm":       thresh & 0xFFFF,
        "mse_win_log2":    fields["mse_win_log2"],
        "retrain_windows": fields["retrain_windows"],
        "thresh_retrain":  fields["thresh_retrain"],
        "thresh_signal":   fields["thresh_signal"],
    }


def saturate(count, event, clear=False):
    return min(COUNT_MAX, (0 if clear else count) + int(event))


# -----------------------------------------------------------------------------
# Clocked part
# -----------------------------------------------------------------------------
class Monitor:
    """Impulse detector, estimator, loss of signal, MSE alarm and link fail."""

    def __init__(self, fields):
        self.fields = dict(fields)
        self.estimator = seq.Estimator(fields["mse_win_log2"])
        self.level = int(fields["imp_level"])
        self.count_min = seq.at_least_one(fields["imp_count"])
        self.length_last = seq.at_least_one(fields["imp_length"]) - 1
        self.windows_min = seq.at_least_one(fields["retrain_windows"])
        self.counters = {"impulses": 0, "prop_runs": 0, "link_fails": 0, "mse_alarms": 0}
        self.los = 0
        self.mse_alarm = [0] * NUM_PAIRS
        self._estimator_inputs = (False, 0, [0] * NUM_PAIRS, [0] * NUM_PAIRS, [0] * NUM_PAIRS)
        self._reset()

    def _reset(self):
        self.flag = 0
        self.length = 0
        self.tail = 0
        self.rearmed = 1
        self.history = [0] * IMP_WINDOW
        self.flag_before = 0
        self.trellis_before = 0
        self.trellis_before2 = 0
        self.bad_windows = 0
        self.alarm_due = 0
        self.link_fail_due = 0
        self.armed = 0

    @property
    def hold(self):
        return int(self.flag == 1 or self.tail != 0)

    def status_word(self):
        """MON_STATUS as held now."""
        word = self.flag | (self.hold << 1) | (self.rearmed << 2) | (self.armed << 3) | (self.los << 4)
        word |= sum(bit << (8 + pair) for pair, bit in enumerate(self.mse_alarm))
        return word | (self.bad_windows << 12)

    def clock(self, running, trellis, e, d, seq_restart=0, clear=False, r=None):
        """evaluate() and advance() of one clock."""
        out = self.evaluate(running, trellis, e, d, clear, r)
        self.advance(seq_restart)
        return out

    def advance(self, seq_restart):
        """Move the estimator at the end edge, with the sequencer's window restart request of the clock."""
        running, hold, e, d, r = self._estimator_inputs
        if running:
            self.estimator.clock(True, int(bool(seq_restart or hold)), e, d, r)
        else:
            self.estimator.clock(False, 0, [0] * NUM_PAIRS, [0] * NUM_PAIRS)

    def evaluate(self, running, trellis, e, d, clear=False, r=None):
        """Evaluate one clock and move every state but the estimator's.

        running and trellis are the run state and the acting CTRL.trellis_en
        of the clock, e and d the slicer error and input visible in it, r
        the reference symbols of the same samples, and clear a COMMIT.clear
        in its access clock. Returns the hold, the
        link-fail request and the events of this clock. advance() must follow
        in the same clock.
        """
        fields = self.fields
        estimator = self.estimator
        hold = self.hold
        out = {"hold": hold, "link_fail": 0, "impulse": 0, "mse_alarm": 0, "link_fail_event": 0}

        # Events decided in the last clock of a run are still raised in the first stopped clock,
        # because a link fail stops the path at the edge that ends its request clock.
        out["impulse"] = int(self.flag == 1 and self.flag_before == 0)
        out["mse_alarm"] = self.alarm_due
        out["link_fail"] = self.link_fail_due
        out["link_fail_event"] = self.link_fail_due
        counters = self.counters
        counters["impulses"] = saturate(counters["impulses"], out["impulse"], clear)
        counters["mse_alarms"] = saturate(counters["mse_alarms"], out["mse_alarm"], clear)
        counters["link_fails"] = saturate(counters["link_fails"], out["link_fail_event"], clear)
        counters["prop_runs"] = saturate(counters["prop_runs"], 0, clear)

        # estimator results held in this clock
        done = estimator.done if running else 0
        trellis_now = int(bool(running and trellis))
        armed = trellis_now
        alarm_due = 0
        link_fail_due = 0
        if done:
            los = int(all(value < fields["thresh_signal"] for value in estimator.sig))
            bad = los or any(value > fields["thresh_retrain"] for value in estimator.mse)
            self.los = los
            if armed:
                self.mse_alarm = [int(value > fields["mse_alarm"]) for value in estimator.mse]
                alarm_due = int(any(self.mse_alarm))
            if trellis_now and self.trellis_before and self.trellis_before2:
                count = min(BAD_MAX, self.bad_windows + 1) if bad else 0
                link_fail_due = int(bad and count >= self.windows_min)
                self.bad_windows = count
        if not trellis_now:
            self.bad_windows = 0

        self._estimator_inputs = (bool(running), hold, e, d, r if r is not None else [0] * NUM_PAIRS)
        if not running:
            self.armed = 0
            self._reset()
            return out

        # impulse detector
        works = armed and self.fields["imp_en"]
        window_sum = sum(self.history)
        flag, length, tail, rearmed = self.flag, self.length, self.tail, self.rearmed
        if self.flag == 0:
            if works and self.rearmed and window_sum >= self.count_min:
                flag, length = 1, 0
            if self.tail:
                tail = self.tail - 1
        elif not works or window_sum == 0 or self.length == self.length_last:
            flag, tail, rearmed = 0, IMP_TAIL, 0
        else:
            length = self.length + 1
        if not hold and (not works or done):
            rearmed = 1
        big = sum(1 for value in e if abs(int(value)) >= self.level) if armed else 0
        self.history = self.history[1:] + [big]

        self.flag_before = self.flag
        self.flag, self.length, self.tail, self.rearmed = flag, length, tail, rearmed
        self.trellis_before2 = self.trellis_before
        self.trellis_before = trellis_now
        self.alarm_due = alarm_due
        self.link_fail_due = link_fail_due
        self.armed = armed
        return out


def run_monitor(fields, running, trellis, e_visible, d_visible, seq_restart=None, clears=()):
    """Monitor over whole arrays of clocks, for a path whose words do not depend on the hold.

    Returns per clock: hold, link_fail, the impulse, mse_alarm and link_fail
    events, and the final Monitor.
    """
    n = len(running)
    monitor = Monitor(fields)
    clear_clocks = {int(clock) for clock in clears}
    out = {name: np.zeros(n, dtype=np.int64) for name in ("hold", "link_fail", "impulse", "mse_alarm",
                                                          "link_fail_event")}
    for clock in range(n):
        result = monitor.clock(running[clock], trellis[clock], e_visible[clock], d_visible[clock],
                               0 if seq_restart is None else seq_restart[clock], clock in clear_clocks)
        for name in out:
            out[name][clock] = result[name]
    out["monitor"] = monitor
    return out


# -----------------------------------------------------------------------------
# Decoder-side rules
# -----------------------------------------------------------------------------
def propagation(running, valid, rx, tent, prop_run):
    """Run count and propagation event per clock.

    rx [n, 4] is rx_symbol and tent [n, 4] the tentative quartet delayed to
    the same clock.
    """
    n = len(running)
    target = seq.at_least_one(prop_run)
    mismatch = np.asarray(valid, dtype=bool) & np.any(np.asarray(rx) != np.asarray(tent), axis=1)
    runs = np.zeros(n, dtype=np.int64)
    events = np.zeros(n, dtype=np.int64)
    run = 0
    due = 0
    for clock in range(n):
        events[clock] = due
        if not running[clock]:
            run = 0
            due = 0
            runs[clock] = 0
            continue
        runs[clock] = run
        new = min(RUN_MAX, run + 1) if mismatch[clock] else 0
        due = int(run < target <= new)
        run = new
    return runs, events


def path_break_events(valid, path_break):
    return (np.asarray(valid, dtype=bool) & np.asarray(path_break, dtype=bool)).astype(np.int64)


def counter_series(events, clears=()):
    """Saturating count held in every clock, from events counted at the end edge of their clock."""
    n = len(events)
    clear_clocks = {int(clock) for clock in clears}
    held = np.zeros(n, dtype=np.int64)
    count = 0
    for clock in range(n):
        held[clock] = count
        count = saturate(count, events[clock], clock in clear_clocks)
    return held


def irq_line(events, mask, status=0):
    """irq of every clock from the events [n, 8] raised in each clock.

    An event sets its status bit at the edge that ends its clock, and irq
    follows the masked status one clock later. status is IRQ_STATUS held in
    the first clock, and the status held in the clock before it is taken as
    the same.
    """
    events = np.asarray(events, dtype=np.int64)
    n = events.shape[0]
    bits = (events != 0).astype(np.int64) << np.arange(IRQ_BITS)[None, :]
    words = np.bitwise_or.reduce(bits, axis=1) if n else np.zeros(0, dtype=np.int64)
    held = np.zeros(n, dtype=np.int64)
    current = int(status)
    for clock in range(n):
        held[clock] = current
        current |= int(words[clock])
    irq = np.zeros(n, dtype=np.int64)
    if n:
        irq[0] = int(bool(int(status) & mask))
        irq[1:] = (held[:-1] & int(mask)) != 0
    return irq, held
