# =============================================================================
# jj_seq_model.py
# Startup sequencer and error and signal estimator
# =============================================================================
"""Bit-exact startup sequencer and error and signal estimator.

Sequencer.clock() evaluates the rules of one clock on the values held in it
and moves the state at the end edge. Its result holds the requests of the
clock. Estimator.clock() adds one clock's words.
"""
NUM_PAIRS    = 4
UNIT         = 1024
RESULT_MAX   = 65535
MSE_LOG2_MIN = 4
MSE_LOG2_MAX = 14
DATA_WINDOW  = 64
DATA_LEVEL   = 192
ATTEMPTS_MAX = 255
COUNT_MAX    = 0xFFFF
LINK_TIME_MAX = 0xFFFF_FFFF

# phases as reported in rx_status[3:1]
IDLE, GAIN, ECHO, TIMING, ALIGN, REFERENCE, DECISION, TRELLIS = range(8)
HOLDOFF = 8

FAIL_ATTEMPT   = 7
FAIL_OVERLOAD  = 8
FAIL_STEPS     = 9

MODE_ZERO, MODE_REFERENCE, MODE_DECISION = 0, 1, 2

# class enable bits in the order FFE, gain, echo, NEXT, DFE
CLASS_FFE, CLASS_GAIN, CLASS_ECHO, CLASS_NEXT, CLASS_DFE = (1 << bit for bit in range(5))
CLASSES_ALL = 0x1F

# phase: (error mode, classes on a master, classes on a slave)
PHASE_TABLE = {
    GAIN:      (MODE_ZERO,      0, 0),
    ECHO:      (MODE_ZERO,      CLASS_ECHO | CLASS_NEXT, 0),
    TIMING:    (MODE_DECISION,  CLASS_FFE | CLASS_DFE | CLASS_ECHO | CLASS_NEXT, CLASS_FFE | CLASS_DFE),
    ALIGN:     (MODE_DECISION,  CLASS_FFE | CLASS_DFE | CLASS_ECHO | CLASS_NEXT, CLASS_FFE | CLASS_DFE),
    REFERENCE: (MODE_REFERENCE, CLASSES_ALL, CLASSES_ALL),
    DECISION:  (MODE_DECISION,  CLASSES_ALL, CLASSES_ALL),
    TRELLIS:   (MODE_DECISION,  CLASSES_ALL, CLASSES_ALL),
}


def seq_fields(registers):
    """Sequencer, estimator and AGC fields from register words {offset: value}."""
    cfg = registers[0x104]
    timeout0 = registers[0x108]
    timeout1 = registers[0x10C]
    dwell = registers[0x110]
    thresh0 = registers[0x114]
    thresh1 = registers[0x118]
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
    }


def at_least_one(value):
    return max(1, int(value))


# -----------------------------------------------------------------------------
# Error and signal estimator
# -----------------------------------------------------------------------------
class Estimator:
    """Windowed mean squares of e_p and d_p per physical pair."""

    def __init__(self, win_log2):
        self.log2 = min(MSE_LOG2_MAX, max(MSE_LOG2_MIN, int(win_log2)))
        self.last = (1 << self.log2) - 1
        self.clear()

    def clear(self):
        self.count = 0
        self.error_sum = [0] * NUM_PAIRS
        self.signal_sum = [0] * NUM_PAIRS
        self.mse = [0] * NUM_PAIRS
        self.sig = [0] * NUM_PAIRS
        self.done = 0

    def clock(self, running, restart, e, d):
        """Add one clock; the results and done flag move at the end edge."""
        if not running:
            self.clear()
            return
        done = 0
        error_sum = [total + int(value) * int(value) for total, value in zip(self.error_sum, e)]
        signal_sum = [total + int(value) * int(value) for total, value in zip(self.signal_sum, d)]
        if self.count == self.last:
            self.mse = [min(RESULT_MAX, total >> self.log2) for total in error_sum]
            self.sig = [min(RESULT_MAX, total >> self.log2) for total in signal_sum]
            done = 1
            error_sum = [0] * NUM_PAIRS
            signal_sum = [0] * NUM_PAIRS
            self.count = 0
        else:
            self.count += 1
        if restart:
            error_sum = [0] * NUM_PAIRS
            signal_sum = [0] * NUM_PAIRS
            self.count = 0
        self.error_sum = error_sum
        self.signal_sum = signal_sum
        self.done = done


# -----------------------------------------------------------------------------
# Sequencer
# -----------------------------------------------------------------------------
def controls(phase, master, settle):
    """Controls of a clock from its phase, the role and the overload settle flag."""
    if phase in (IDLE, HOLDOFF):
        return {"run": 0, "mode": MODE_DECISION, "adapt_en": 0, "agc_en": 0, "dc_en": 0, "loc_ok": 0,
                "trellis_en": 0, "data_mode": 0, "timing_hold": 0, "timing_en": 0}
    mode, master_classes, slave_classes = PHASE_TABLE[phase]
    return {
        "run":         1,
        "mode":        mode,
        "adapt_en":    master_classes if master else slave_classes,
        "agc_en":      int(phase == GAIN),
        "dc_en":       int(phase >= ECHO),
        "loc_ok":      int(phase >= DECISION),
        "trellis_en":  int(phase == TRELLIS),
        "data_mode":   int(phase == TRELLIS and not settle),
        "timing_hold": int(not master and phase >= TIMING),
        "timing_en":   int(phase >= TIMING),
    }


class Sequencer:
    """Phases, timers, overload handling and status of the startup sequencer."""

    def __init__(self, fields, unit=UNIT):
        self.fields = dict(fields)
        self.unit = unit
        self.state = IDLE
        self.fail_flag = 0
        self.fail_code = 0
        self.failures = 0
        self.retrains = 0
        self.attempts = 0
        self.link_time = 0
        self.link_count = 0
        self.counting = False
        self.attempt_master = 0
        self.search_done_before = 0
        self.search_valid_before = 0
        self.settle_left = 0
        self._new_phase()

    @property
    def phase(self):
        """Phase as reported, idle during the hold-off."""
        return IDLE if self.state == HOLDOFF else self.state

    @property
    def running(self):
        return self.state not in (IDLE, HOLDOFF)

    @property
    def settling(self):
        return self.running and self.settle_left > 0

    def _new_phase(self):
        self.phase_count = 0
        self.gain_settle = 0
        self.shown = False
        self.data_hits = 0
        self.applied = False

    def _start_attempt(self, master):
        self.state = GAIN
        self.attempt_count = 0
        self.attempt_master = master
        self.persist = 0
        self.steps_taken = 0
        self.settle_left = 0
        self.holdoff_count = 0
        self.attempts = min(ATTEMPTS_MAX, self.attempts + 1)
        self.fail_flag = 0
        self._new_phase()

    def _to_holdoff(self, failure_code):
        self.state = HOLDOFF
        self.holdoff_count = 0
        if failure_code:
            self.fail_flag = 1
            self.fail_code = failure_code
            self.failures = min(COUNT_MAX, self.failures + 1)
        else:
            self.fail_flag = 0
            self.retrains = min(COUNT_MAX, self.retrains + 1)

    def clock(self, inputs):
        """Evaluate one clock.

        inputs: enabled, master (synchronized), codes (pga_gain of this
        clock), previous_codes, window_end and event (overload window
        visible in this clock), flags (OVL_FLAGS of this clock), mse, sig and
        done (estimator held in this clock), locked, search_done,
        search_valid, data_hit (some pair with abs(d) >= 192 in this clock),
        retrain (COMMIT.retrain in this clock) and link_fail (the monitor's
        request of this clock).
        Returns the requests of this clock.
        """
        fields = self.fields
        out = {"preset": 0, "map_clear": 0, "window_restart": 0, "schedule_restart": 0, "search_start": 0,
               "gain_down": [0] * NUM_PAIRS, "link_up": 0, "link_down": 0, "startup_fail": 0}
        state = self.state
        enabled = inputs["enabled"]
        master = inputs["master"]

        # link time runs from the first gain clock after idle, across hold-offs
        if self.counting:
            self.link_count = min(LINK_TIME_MAX, self.link_count + 1)

        if not enabled or (state != IDLE and master != self.attempt_master):
            if state == TRELLIS:
                out["link_down"] = 1
            if state != IDLE:
                self.state = IDLE
                self.fail_flag = 0
                self.counting = False
            return out

        if state == IDLE or (state == HOLDOFF and self.holdoff_count == self.unit * at_least_one(fields["holdoff"]) - 1):
            if state == IDLE:
                self.attempts = 0
                self.link_count = -1
                self.counting = True
            out.update(preset=1, map_clear=1, window_restart=1)
            self._start_attempt(master)
            return out
        if state == HOLDOFF:
            self.holdoff_count += 1
            return out

        # running phases
        phase = state
        n = self.phase_count
        attempt = self.attempt_count
        if phase == GAIN:
            changed = inputs["codes"] != inputs["previous_codes"]
            self.gain_settle = 0 if n == 0 or changed else self.gain_settle + 1
        if inputs["done"] and n > 0:
            self.shown = True

        failure = 0
        if phase <= DECISION:
            if attempt == self.unit * at_least_one(fields["attempt"]) - 1:
                failure = FAIL_ATTEMPT
            elif fields["timeout"][phase] and n == self.unit * fields["timeout"][phase] - 1:
                failure = phase

        # overload from the phase after the gain phase on
        gain_down = None
        if phase > GAIN:
            if self.settle_left:
                self.settle_left -= 1
            elif inputs["window_end"]:
                self.persist = self.persist + 1 if inputs["event"] else 0
                if self.persist >= at_least_one(fields["ovl_persist"]):
                    self.persist = 0
                    flagged = [bool(flag) for flag in inputs["flags"]]
                    if any(flag and code == 0 for flag, code in zip(flagged, inputs["codes"])):
                        failure = failure or FAIL_OVERLOAD
                    elif self.steps_taken >= fields["ovl_steps"]:
                        failure = failure or FAIL_STEPS
                    else:
                        gain_down = [int(flag) for flag in flagged]

        # link fail of the monitor in the trellis phase
        link_fail = phase == TRELLIS and bool(inputs["link_fail"])

        # exit of the phase
        shown = self.shown
        next_phase = None
        if phase == GAIN:
            if self.gain_settle >= self.unit * at_least_one(fields["gain_settle"]) - 1:
                next_phase = ECHO if master else TIMING
        elif phase == ECHO:
            if (n >= self.unit * fields["echo_dwell"] - 1 and shown
                    and all(value >= fields["thresh_signal"] for value in inputs["sig"])):
                next_phase = TIMING
        elif phase == TIMING:
            if (shown and all(value < fields["thresh_timing"] for value in inputs["mse"])
                    and all(value >= fields["thresh_signal"] for value in inputs["sig"])):
                next_phase = ALIGN
        elif phase == ALIGN:
            if inputs["locked"] and (fields["map_ovr"] or self.applied):
                next_phase = REFERENCE
        elif phase == REFERENCE:
            if shown and inputs["locked"] and all(value < fields["thresh_reference"] for value in inputs["mse"]):
                next_phase = DECISION
        elif phase == DECISION:
            hits = (0 if n % DATA_WINDOW == 0 else self.data_hits) + int(inputs["data_hit"])
            self.data_hits = hits
            if hits >= at_least_one(fields["data_count"]):
                next_phase = TRELLIS

        # search requests and the applied flag of the align phase
        if phase == ALIGN:
            if n == 0 or (self.search_done_before and not self.search_valid_before):
                out["search_start"] = 1
            if inputs["search_done"] and inputs["search_valid"]:
                self.applied = True
        self.search_done_before = inputs["search_done"]
        self.search_valid_before = inputs["search_valid"]

        self.phase_count += 1
        self.attempt_count += 1

        if failure:
            out["startup_fail"] = 1
            out["link_down"] = int(phase == TRELLIS)
            self._to_holdoff(failure)
            return out
        if inputs["retrain"] or link_fail:
            out["link_down"] = int(phase == TRELLIS)
            self._to_holdoff(0)
            return out
        if gain_down is not None:
            out["gain_down"] = gain_down
            out["schedule_restart"] = 1
            self.steps_taken += 1
            self.settle_left = self.unit * at_least_one(fields["ovl_settle"])
        if next_phase is not None:
            out["window_restart"] = 1
            if next_phase == TRELLIS:
                out["link_up"] = 1
                self.link_time = self.link_count
            self.state = next_phase
            self._new_phase()
        return out
