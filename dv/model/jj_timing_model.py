# =============================================================================
# jj_timing_model.py
# Timing loop and phase-code output stage
# =============================================================================
"""Bit-exact timing loop and phase-code output stage.

TimingLoop.clock() takes the inputs of one clock and returns the phase code
of the next one. phase_trace() runs the pair over a test-mode trace.
"""
PHASE_STEPS    = 128
PHASE_HALF     = 64
THETA_BITS     = 31
THETA_MASK     = (1 << THETA_BITS) - 1
THETA_FRACTION = 24
F_WIDTH        = 22
F_HIGH         = (1 << (F_WIDTH - 1)) - 1
F_LOW          = -F_HIGH
GEAR_MAX       = (1 << 21) - 1
GEAR_UNIT      = 1024
KP_EXTRA       = 8
DETECTOR_AGE   = 10


def timing_fields(word, word1=0):
    """Fields of TIMING_CFG and TIMING_CFG1."""
    return {
        "kp_acq":    word & 0xF,
        "ki_acq":    (word >> 4) & 0xF,
        "kp_trk":    (word >> 8) & 0xF,
        "ki_trk":    (word >> 12) & 0xF,
        "rho":       (word >> 16) & 0xFF,
        "gear_time": (word >> 24) & 0xFF,
        "rho_trk":   word1 & 0xFF,
    }


def phase_step(code, target):
    """One step of the output stage toward target, modulo 128."""
    delta = (target - code) % PHASE_STEPS
    if delta == 0:
        return code
    if delta <= PHASE_HALF:
        return (code + 1) % PHASE_STEPS
    return (code - 1) % PHASE_STEPS


def detector(d, a, d_before, a_before, rho):
    """Mueller-Muller output u[k] from d[k], a[k], d[k-1] and a[k-1]."""
    return d * a_before - d_before * a + rho * a * a


class TimingLoop:
    """Phase accumulator theta, frequency integrator f, gear count, phase code and acquisition flag."""

    def __init__(self, fields, code):
        self.fields = dict(fields)
        self.code = int(code) % PHASE_STEPS
        self.theta = self.code << THETA_FRACTION
        self.f = 0
        self.gear = 0
        self.ran = False
        self.unfrozen = False
        self.acquiring = False

    def gains(self):
        """(Kp, Ki) for the gear count of the current clock."""
        if self.gear < GEAR_UNIT * self.fields["gear_time"]:
            return self.fields["kp_acq"], self.fields["ki_acq"]
        return self.fields["kp_trk"], self.fields["ki_trk"]

    def gear_now(self, engaged):
        """Gear count of the coming clock, given whether the loop is engaged in it."""
        if not engaged:
            return self.gear
        if not self.ran:
            return 0
        if self.unfrozen:
            return min(self.gear + 1, GEAR_MAX)
        return self.gear

    def bias(self, engaged):
        """rho of the coming clock: the acquisition bias in the acquisition gear, rho_trk after it."""
        if self.gear_now(engaged) < GEAR_UNIT * self.fields["gear_time"]:
            return self.fields["rho"]
        return self.fields.get("rho_trk", 0)

    def clock(self, path_runs, loop_runs, u, override_en=0, override=0, freeze=0):
        """Advance one clock and return the code held in the next clock.

        loop_runs is the run condition of the loop in this clock (path, role,
        override, freeze and enable already combined). u is the detector
        output of the sample whose update falls in this clock. The output
        stage follows the loop when it was engaged in the clock before.
        """
        if override_en:
            target = int(override)
        elif self.ran:
            target = self.theta >> THETA_FRACTION
        else:
            target = self.code

        if loop_runs:
            self.gear = self.gear_now(True)
            kp, ki = self.gains()
            old_f = self.f
            if freeze:
                self.theta = (self.theta + old_f) & THETA_MASK
            else:
                self.f = min(F_HIGH, max(F_LOW, old_f + (u << ki)))
                self.theta = (self.theta + (u << (kp + KP_EXTRA)) + old_f) & THETA_MASK
        else:
            self.theta = self.code << THETA_FRACTION
            if not path_runs:
                self.f = 0
        self.ran = bool(loop_runs)
        self.unfrozen = bool(loop_runs) and not freeze
        self.acquiring = bool(loop_runs) and self.gear < GEAR_UNIT * self.fields["gear_time"]
        self.code = phase_step(self.code, target)
        return self.code


def detector_series(d, a, rho):
    """u[k] for every sample of one pair, with d and a of negative index zero."""
    out = []
    d_before = 0
    a_before = 0
    for d_now, a_now in zip(d, a):
        d_now = int(d_now)
        a_now = int(a_now)
        out.append(detector(d_now, a_now, d_before, a_before, rho))
        d_before, a_before = d_now, a_now
    return out


def phase_trace(n, initial, override_en, override, loop_en, d, a, fields, master, freeze=None):
    """Phase code of clocks c0 .. c0 + n - 1 in test mode, the path running in every clock.

    override_en and override are PHASE_OVR, loop_en is CTRL.timing_en per
    clock, d and a are the slicer input and feedback symbol of the timing
    pair by sample, master the synchronized master_select and freeze the
    loop's freeze input per clock (0 when None).
    """
    acquire = detector_series(d, a, fields["rho"])
    track = detector_series(d, a, fields.get("rho_trk", 0))
    loop = TimingLoop(fields, initial)
    codes = [loop.code]
    for clock in range(n - 1):
        runs = bool(loop_en[clock]) and not master and not override_en
        sample = clock - DETECTOR_AGE
        u = acquire if loop.bias(runs) == fields["rho"] else track
        value = u[sample] if 0 <= sample < len(u) else 0
        held = 0 if freeze is None else int(freeze[clock])
        codes.append(loop.clock(True, runs, value, override_en, override, held))
    return codes
