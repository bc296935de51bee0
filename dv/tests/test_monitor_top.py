# =============================================================================
# test_monitor_top.py
# Top-level monitor tests of the receive DSP
# =============================================================================

import re
import sys
import time

import numpy as np
import pytest

from test_adapt_top import Schedule, model_text, run_tb
from test_top import REPO, VARIANTS, make_case, run_model, testbench  # noqa: F401

sys.path.insert(0, str(REPO / "dv" / "model"))
import jj_rx_model as model  # noqa: E402
import jj_seq_model as seq  # noqa: E402
import jj_timing_model as timing  # noqa: E402

# -----------------------------------------------------------------------------
# Targets, fixed before any run
# -----------------------------------------------------------------------------
# far-end signal over noise outside the bursts; at 30 dB the loaded REACH design
# leaves 23 dB at the slicer, about its SER 1e-4 point
SNR_DB          = {"edge": 30.0, "reach": 40.0}
BURST_SNR_DB    = 0.0      # burst power equal to the far-end power (section 10.7)
BURST_LENGTH    = 64
RECOVERY_LIMIT  = 512      # symbols from the burst end to error-free decoding
CLIP_SCALE      = 8.0      # clipping burst amplitude over the 0 dB burst
LENGTHS         = {"edge": 100, "reach": 150}
START_CODE      = 16       # AGC start code, the loaded equalizer is designed for it
AGC_HYSTERESIS  = 16       # the 1024-sample mean of this channel spreads by about 8 % of the level
WARMUP          = 128      # quartets from rx_valid before the decisions are scored
CYCLE_MARGIN    = 4096

# -----------------------------------------------------------------------------
# Register words and reset values of the monitor
# -----------------------------------------------------------------------------
REG_CTRL          = 0x004
REG_IRQ_MASK      = 0x014
REG_ADAPT_CTRL    = 0x044
REG_LEAK          = 0x064
REG_OVL_EVENTS    = 0x084
REG_GAIN_CODE     = 0x088
REG_TIMING_STATUS = 0x14C
REG_MSE_01        = 0x150
REG_MSE_23        = 0x154
REG_MON_STATUS    = 0x160
REG_MON_EVENTS    = 0x164
REG_MON_ALARMS    = 0x168

RUN, TRELLIS, AGC, DC, LOC_OK, TIMING_EN = 1, 2, 4, 8, 16, 64
MODE_DECISION   = 2
DATA_MODE       = 1 << 2
EN_ALL          = 0x1F << 4
FREEZE_ALL      = 0x3F
SILENT, TRAINING, DATA = 0, 1, 2

IMP_LEVEL       = 48       # MON_CFG reset values
IMP_COUNT       = 8
IMP_LENGTH      = 96
PROP_RUN        = 8
IMP_WINDOW      = 8        # jj_pkg::ImpWindow
IMP_TAIL        = 16       # jj_pkg::ImpTail
MSE_ALARM       = 2048     # MON_THRESH reset value
MSE_WIN_LOG2    = 10       # SEQ_CFG reset values
RETRAIN_WINDOWS = 4
RETRAIN_THRESH  = 4096     # SEQ_THRESH1 reset values
SIGNAL_THRESH   = 1638
COUNT_MAX       = 0xFFFF
RUN_MAX         = 15
ERROR_LIMIT     = (1 << 11) - 1
SLICER_VISIBLE  = 9        # e and d of sample k are first visible in clock c0 + k + 9
HOLD_PASSES     = 12

# registers the testbench reference does not yet hold are read outside it
MONITOR_READS   = (REG_MON_STATUS, REG_MON_EVENTS, REG_MON_ALARMS)


# -----------------------------------------------------------------------------
# Case and schedule
# -----------------------------------------------------------------------------
def monitor_case(name, variant, length, seed, *extra, agc=True):
    """Loaded coefficients, AGC settled at the start code (or the code held), decision data mode."""
    gain = ["--agc-hold", "1", "--agc-win", "10", "--agc-hyst", str(AGC_HYSTERESIS), "--agc-attack", "2"]
    return make_case(name, variant, "--length", str(length), "--snr", str(SNR_DB[variant]), "--seed", str(seed),
                     *(gain if agc else []),
                     "--pga-code", str(START_CODE), "--dc-en", "1", "--burst-snr", str(BURST_SNR_DB),
                     "--reg", f"0x{REG_IRQ_MASK:X}=0xFF",
                     "--reg", f"0x{REG_ADAPT_CTRL:X}={MODE_DECISION | DATA_MODE | EN_ALL}",
                     "--reg", f"0x{REG_LEAK:X}=0", *extra)


class MonitorSchedule(Schedule):
    """Schedule with reads of the monitor registers outside the register reference."""

    def read(self, clock, address):
        kind = "M" if address in MONITOR_READS else "R"
        self.lines.append((clock, f"{kind} {clock} 0x{address:04X}"))

    def reads(self, first, last, step, *addresses):
        for clock in range(first, last, step):
            for address in addresses:
                self.read(clock, address)


def register_reads(output):
    """(setup clock, address, data, pslverr) of every scheduled read, data as 32 bits unsigned."""
    found = []
    for line in output.splitlines():
        if line.startswith("TB READ "):
            fields = dict(re.findall(r"(\w+)=(\S+)", line))
            found.append((int(fields["setup"]), int(fields["addr"], 16), int(fields["data"]) & 0xFFFF_FFFF,
                          int(fields["pslverr"])))
    return found


def run_case(binary, variant, folder, meta, steps, cycles, *plusargs):
    steps.write(folder)
    far = folder / "far.txt"
    ok, text, output, seconds = run_tb(binary, variant, folder, meta["plusargs"] + [
        "+test=adapt", f"+cycles={cycles}", f"+far_dump={far}", f"+warmup={WARMUP}"] + list(plusargs),
        cycles + CYCLE_MARGIN + 8192)
    problems = [] if ok else ["testbench:\n" + text]
    return problems, output, seconds


# -----------------------------------------------------------------------------
# Monitor reference, section 13 of the interface specification
# -----------------------------------------------------------------------------
def visible(words, clock_lag):
    """Per-clock view of a per-sample word first visible clock_lag clocks after its sample."""
    out = np.zeros_like(words)
    out[clock_lag:] = words[:words.shape[0] - clock_lag]
    return out


def tentative_logical(b, config):
    """tent_l[k] through the deskew FIFOs and the pair map, as y_l."""
    n = b.shape[0]
    tent = np.zeros_like(b)
    skews = [int(value) for value in config["skew"]]
    for logical in range(4):
        phys = int(config["map_phys"][logical])
        sign = -1 if int(config["map_invert"][logical]) else 1
        lag = skews[phys]
        tent[lag:, logical] = sign * b[:n - lag, phys]
    return tent


def monitor_reference(result, trace, config):
    """Every state, count and register word of the monitor per clock from c0."""
    n = trace.shape[0]
    latency = result["latency"]
    ctrl = trace[:, model.COL_CTRL]
    trellis = ((ctrl >> 1) & 1).astype(bool)
    armed = trellis
    e_vis = visible(result["e"], SLICER_VISIBLE)
    d_vis = visible(result["d"], SLICER_VISIBLE)
    # only armed clocks count big errors
    big = (np.abs(e_vis) >= IMP_LEVEL).sum(axis=1) * armed

    tent = tentative_logical(result["b"], config)
    tent_late = visible(tent, latency)
    mismatch = result["valid"] & np.any(result["rx"] != tent_late, axis=1)

    estimator = seq.Estimator(MSE_WIN_LOG2)
    flag, length, tail, rearm = 0, 0, 0, 1
    run = 0
    impulses = prop_runs = link_fails = mse_alarms = 0
    los = 0
    alarm = [0] * 4
    bad = 0
    pending_alarm = pending_fail = pending_prop = False
    out = {name: np.zeros(n, dtype=np.int64) for name in (
        "flag", "hold", "rearm", "armed", "los", "bad", "impulses", "prop_runs", "link_fails", "mse_alarms",
        "done", "status", "events", "alarms", "link_fail_request")}
    out["mse"] = np.zeros((n, 4), dtype=np.int64)
    out["sig"] = np.zeros((n, 4), dtype=np.int64)
    done = 0
    mse = [0] * 4
    sig = [0] * 4
    for clock in range(n):
        hold = int(flag == 1 or tail != 0)
        if not trellis[clock]:
            bad = 0
        works = bool(armed[clock])
        window_sum = int(big[max(0, clock - IMP_WINDOW):clock].sum())

        # words held in this clock
        out["flag"][clock] = flag
        out["hold"][clock] = hold
        out["rearm"][clock] = rearm
        out["armed"][clock] = int(works)
        out["los"][clock] = los
        out["bad"][clock] = bad
        out["done"][clock] = done
        out["mse"][clock] = mse
        out["sig"][clock] = sig
        out["impulses"][clock] = impulses
        out["prop_runs"][clock] = prop_runs
        out["link_fails"][clock] = link_fails
        out["mse_alarms"][clock] = mse_alarms
        out["status"][clock] = (flag | hold << 1 | rearm << 2 | int(works) << 3 | los << 4
                                | sum(bit << (8 + pair) for pair, bit in enumerate(alarm)) | bad << 12)
        out["events"][clock] = impulses | prop_runs << 16
        out["alarms"][clock] = link_fails | mse_alarms << 16

        # events raised in this clock count at its end edge
        if pending_alarm:
            mse_alarms = min(COUNT_MAX, mse_alarms + 1)
        if pending_fail:
            link_fails = min(COUNT_MAX, link_fails + 1)
        if pending_prop:
            prop_runs = min(COUNT_MAX, prop_runs + 1)
        if flag == 1 and clock > 0 and out["flag"][clock - 1] == 0:
            impulses = min(COUNT_MAX, impulses + 1)
        pending_alarm = pending_fail = False

        # results of a window presented in this clock
        if done:
            window_los = int(all(value < SIGNAL_THRESH for value in sig))
            los = window_los
            window_bad = window_los or any(value > RETRAIN_THRESH for value in mse)
            if works:
                alarm = [int(value > MSE_ALARM) for value in mse]
                pending_alarm = any(alarm)
            # the window must lie after the restart of the first trellis clock, and the request
            # leaves the monitor through a register, in the next clock
            if clock >= 2 and trellis[clock] and trellis[clock - 1] and trellis[clock - 2]:
                bad = min(RUN_MAX, bad + 1) if window_bad else 0
                if window_bad and bad >= max(1, RETRAIN_WINDOWS):
                    pending_fail = True
                    if clock + 1 < n:
                        out["link_fail_request"][clock + 1] = 1

        # error propagation
        previous = run
        run = min(RUN_MAX, run + 1) if mismatch[clock] else 0
        pending_prop = previous != PROP_RUN and run == PROP_RUN

        # impulse detector
        next_flag, next_length, next_tail, next_rearm = flag, length, tail, rearm
        if flag == 0:
            if tail:
                next_tail = tail - 1
            if works and rearm and window_sum >= max(1, IMP_COUNT):
                next_flag, next_length = 1, 0
        elif not works or window_sum == 0 or length == max(1, IMP_LENGTH) - 1:
            next_flag, next_tail, next_rearm = 0, IMP_TAIL, 0
        else:
            next_length = length + 1
        if not hold and (not works or done):
            next_rearm = 1
        flag, length, tail, rearm = next_flag, next_length, next_tail, next_rearm

        # estimator, restarted in every hold clock
        estimator.clock(True, hold, e_vis[clock], d_vis[clock])
        done = estimator.done
        mse = list(estimator.mse)
        sig = list(estimator.sig)
    return out


def gain_reference(adc, x, config, hold):
    """Gain codes and OVL_EVENTS by sample, overload and AGC windows voided by the hold (section 6.1).

    Sample k is counted in clock c0 + k + 1 and the window ending with it acts
    in clock c0 + k + 2. An AGC window holds the clocks after the one in which
    the previous window acted, from c0 for the first.
    """
    n = adc.shape[0]
    ovl_size = 1 << max(4, int(config["ovl_win_log2"]))
    agc_size = 1 << max(4, int(config["agc_win_log2"]))
    full_scale = (adc == -512) | (adc == 511)
    agc_en = bool(np.all(model.per_clock(config["agc_en"], n)))
    override = bool(config["gain_ovr_en"])
    code = [int(value) for value in config["gain_ovr"]] if override else [model.GAIN_RESET] * 4
    initial = list(code)
    codes = np.zeros((n, 4), dtype=np.int64)
    events = np.zeros(n, dtype=np.int64)
    count = [0] * 4
    total = [0] * 4
    voided = False
    agc_voided = bool(np.any(hold[:2]))
    event_count = 0
    for sample in range(n):
        for pair in range(4):
            count[pair] += int(full_scale[sample, pair])
            total[pair] += abs(int(x[sample, pair]))
        voided = voided or bool(hold[sample + 1] if sample + 1 < n else 0)
        agc_voided = agc_voided or bool(hold[sample + 2] if sample + 2 < n else 0)
        ovl_end = (sample + 1) % ovl_size == 0
        agc_end = (sample + 1) % agc_size == 0
        over = [False] * 4
        if ovl_end:
            threshold = int(config["ovl_thresh"])
            over = [threshold != 0 and count[pair] >= threshold and not voided for pair in range(4)]
            if any(over):
                event_count = min(COUNT_MAX, event_count + 1)
            count = [0] * 4
            voided = False
        for pair in range(4):
            if override:
                code[pair] = int(config["gain_ovr"][pair])
            elif not agc_en or (agc_end and agc_voided):
                continue
            elif over[pair]:
                code[pair] = max(0, code[pair] - int(config["agc_attack"]))
            elif agc_end:
                mean = total[pair] // agc_size
                if mean > int(config["agc_target"]) + int(config["agc_hyst"]):
                    code[pair] = max(0, code[pair] - 1)
                elif mean + int(config["agc_hyst"]) < int(config["agc_target"]):
                    code[pair] = min(31, code[pair] + 1)
        if agc_end:
            total = [0] * 4
            agc_voided = False
        codes[sample] = code
        events[sample] = event_count
    pga = np.zeros((n, 4), dtype=np.int64)
    pga[:3] = initial
    pga[3:] = codes[:n - 3]
    return pga, events


def timing_reference(result, config, trace, master, hold):
    """Phase code and frequency integrator f per clock with the hold as the freeze input."""
    n = trace.shape[0]
    fields = config.get("timing_fields") or timing.timing_fields(model.SHADOW[model.REG_TIMING_CFG][1])
    pair = int(np.asarray(config["timing_pair"]).reshape(-1)[0])
    loop_en = ((trace[:, model.COL_CTRL] >> model.CTRL_TIMING_EN) & 1).astype(bool)
    override = bool(config["phase_ovr_en"])
    biases = {fields["rho"], fields.get("rho_trk", 0)}
    series = {rho: timing.detector_series(result["d"][:, pair], result["phi"][:, pair], rho) for rho in biases}
    loop = timing.TimingLoop(fields, int(trace[0, model.COL_PHASE]))
    codes = [loop.code]
    freq = [0]
    for clock in range(n - 1):
        runs = bool(loop_en[clock]) and not master and not override
        sample = clock - timing.DETECTOR_AGE
        u = series[loop.bias(runs)]
        value = u[sample] if 0 <= sample < len(u) else 0
        codes.append(loop.clock(True, runs, value, override, int(config["phase_ovr"]), int(hold[clock])))
        freq.append(loop.f)
    return np.array(codes, dtype=np.int64), np.array(freq, dtype=np.int64)


def replay(variant, folder):
    """Bit-exact replay with the monitor hold fed back as a freeze of every class.

    The hold of clock c depends on slicer errors of earlier clocks only, so the
    passes settle from the first clock on.
    """
    active, coefficients, regs = model.replay_test_regs(folder / "regs.txt", variant)
    config = model.decode_config(active)
    config["timing_fields"] = timing.timing_fields(active[model.REG_TIMING_CFG], active[model.REG_TIMING_CFG1])
    config["irq_mask"] = active.get(REG_IRQ_MASK, 0)
    path = folder / "trace.txt"
    trace = model.read_trace(path, model.trace_columns(path))
    config = model.trace_config(trace, config)
    writes = model.trace_writes(trace, variant)
    master = model.case_master(folder)
    traced_freeze = np.asarray(config["freeze"], dtype=np.int64).copy()
    hold = np.zeros(trace.shape[0], dtype=np.int64)
    for _ in range(HOLD_PASSES):
        config["freeze"] = traced_freeze | np.where(hold == 1, FREEZE_ALL, 0)
        result = model.simulate(trace[:, model.COL_ADC], trace[:, model.COL_TX], config, coefficients, variant,
                                phase_initial=int(trace[0, model.COL_PHASE]), writes=writes, master=master,
                                use_engine=True)
        monitor = monitor_reference(result, trace, config)
        if np.array_equal(monitor["hold"], hold):
            break
        hold = monitor["hold"]
    else:
        raise AssertionError(f"the monitor hold did not settle in {HOLD_PASSES} passes")
    config["freeze"] = traced_freeze
    result["pga"], monitor["ovl_events"] = gain_reference(trace[:, model.COL_ADC], result["x"], config, hold)
    result["phase"], monitor["freq"] = timing_reference(result, config, trace, master, hold)
    report = model.compare_trace(trace, result, config)
    report["compared"]["regs"] = regs["checked"]
    report["mismatches"]["regs"] = len(regs["mismatches"])
    report["passed"] = report["passed"] and not regs["mismatches"]
    return report, result, monitor, trace, config


def register_word(monitor, address, clock):
    """Value of a live register held in a clock, from the reference."""
    if address == REG_MON_STATUS:
        return int(monitor["status"][clock])
    if address == REG_MON_EVENTS:
        return int(monitor["events"][clock])
    if address == REG_MON_ALARMS:
        return int(monitor["alarms"][clock])
    if address in (REG_MSE_01, REG_MSE_23):
        first = 0 if address == REG_MSE_01 else 2
        return int(monitor["mse"][clock, first]) | int(monitor["mse"][clock, first + 1]) << 16
    if address == REG_OVL_EVENTS:
        return int(monitor["ovl_events"][clock - 2]) if clock >= 2 else 0
    if address == REG_TIMING_STATUS:
        return int(monitor["freq"][clock]) & 0xFFFF_FFFF
    return None


def check_reads(reads, monitor, problems):
    """Every read completes without PSLVERR and equals the reference in its setup clock."""
    wrong = []
    for clock, address, data, error in reads:
        if error:
            problems.append(f"read 0x{address:03X} in clock {clock} completed with PSLVERR")
            continue
        expected = register_word(monitor, address, clock)
        if expected is not None and expected != data:
            wrong.append((clock, f"0x{address:03X}", f"0x{data:08X}", f"0x{expected:08X}"))
    if wrong:
        problems.append(f"{len(wrong)} register reads differ from the reference (clock, register, read, "
                        f"reference): {wrong[:12]}")


def reads_at(reads, address):
    return [(clock, data) for clock, addr, data, error in reads if addr == address and not error]


def episodes(values):
    """(first, last) clock of every run of ones."""
    values = np.asarray(values, dtype=np.int64)
    edges = np.diff(np.concatenate([[0], values, [0]]))
    return list(zip(np.flatnonzero(edges == 1).tolist(), (np.flatnonzero(edges == -1) - 1).tolist()))


# -----------------------------------------------------------------------------
# Decisions against the transmitted quartets
# -----------------------------------------------------------------------------
def wrong_samples(trace, folder, meta, variant, first_sample=0):
    """Sample indices k from first_sample whose decoded quartet differs from the far end's, and those compared."""
    latency = VARIANTS[variant]["latency"]
    rows = np.loadtxt(folder / "far.txt", dtype=np.int64)
    far = {int(row[0]): row[1:] for row in rows}
    valid = trace[:, model.COL_VALID].astype(bool)
    first = int(np.flatnonzero(valid)[0]) + WARMUP if np.any(valid) else trace.shape[0]
    wrong = []
    compared = []
    for clock in range(first, trace.shape[0]):
        if not valid[clock]:
            continue
        sample = clock - latency
        sent = far.get(sample - meta["cursor_delay"])
        if sent is None or sample < first_sample:
            continue
        compared.append(sample)
        if np.any(trace[clock, model.COL_RX] != sent):
            wrong.append(sample)
    return np.array(wrong, dtype=np.int64), np.array(compared, dtype=np.int64)


def recovery(wrong, compared, start, end, problems, label):
    """Symbols from the burst end to the last wrong quartet, with error-free decoding before the burst."""
    before = wrong[wrong < start]
    if before.size:
        problems.append(f"{label}: {before.size} wrong quartets before the burst, first at sample {before[0]}")
    if compared.size == 0 or compared[-1] < end + RECOVERY_LIMIT + 256:
        problems.append(f"{label}: decisions not compared far enough past the burst")
    after = wrong[wrong >= end]
    measured = int(after[-1] - end + 1) if after.size else 0
    if measured > RECOVERY_LIMIT:
        problems.append(f"{label}: last wrong quartet {measured} symbols after the burst end, "
                        f"limit {RECOVERY_LIMIT}")
    return measured, int(wrong[(wrong >= start) & (wrong < end)].size)


def gain_unchanged(trace, problems, label):
    codes = trace[:, model.COL_PGA]
    moves = np.flatnonzero(np.any(codes[1:] != codes[:-1], axis=1)) + 1
    if moves.size:
        steps = [(int(clock), codes[clock].tolist()) for clock in moves[:6]]
        problems.append(f"{label}: gain codes moved from {codes[0].tolist()}, (clock, codes): {steps}")


def replay_checks(variant, folder, reads, problems):
    """Trace against the model with the monitor reference, reads against the reference,
    and the trace against the model's own monitor."""
    start = time.monotonic()
    report, result, monitor, trace, config = replay(variant, folder)
    if not report["passed"]:
        problems.append("bit-exact model with the monitor reference:\n" + model_text(report))
    check_reads(reads, monitor, problems)
    model_ok, text = run_model(variant, folder)
    if not model_ok:
        problems.append("bit-exact model replay of the case:\n" + text)
    return result, monitor, trace, time.monotonic() - start


def report_line(name, seconds, problems, extra=""):
    print(f"\n{name}: {seconds:.1f} s, {'pass' if not problems else 'FAIL'} {extra}")


# -----------------------------------------------------------------------------
# Impulse recovery
# -----------------------------------------------------------------------------
BURST_AT = 4200


def burst_schedule(burst, cycles, status_from=None):
    steps = MonitorSchedule()
    steps.reads(burst - 400, burst - 399, 1, REG_MON_EVENTS, REG_MON_ALARMS, REG_OVL_EVENTS, REG_MSE_01,
                REG_MSE_23, REG_GAIN_CODE)
    first = burst - 16 if status_from is None else status_from
    steps.reads(first, burst + IMP_LENGTH + IMP_TAIL + 48, 6, REG_MON_STATUS)
    steps.reads(burst + 400, burst + 401, 1, REG_MON_EVENTS, REG_MON_ALARMS, REG_OVL_EVENTS, REG_MSE_01,
                REG_MSE_23, REG_MON_STATUS)
    steps.reads(cycles - 64, cycles - 63, 1, REG_MON_EVENTS, REG_MON_ALARMS, REG_OVL_EVENTS, REG_GAIN_CODE)
    return steps


def burst_counts(reads, burst, address, mask=0xFFFF):
    before = [data & mask for clock, data in reads_at(reads, address) if clock < burst]
    after = [data & mask for clock, data in reads_at(reads, address) if clock > burst]
    return before, after


def flag_checks(monitor, reads, burst, problems, label):
    """Flag and hold within their bounds, in the reference and in the reads."""
    flags = [(first, last) for first, last in episodes(monitor["flag"]) if last >= burst]
    holds = [(first, last) for first, last in episodes(monitor["hold"]) if last >= burst]
    for first, last in flags:
        if last - first + 1 > IMP_LENGTH:
            problems.append(f"{label}: flag lasts {last - first + 1} clocks, at most {IMP_LENGTH}")
    for first, last in holds:
        if last - first + 1 > IMP_LENGTH + IMP_TAIL:
            problems.append(f"{label}: hold lasts {last - first + 1} clocks, at most {IMP_LENGTH + IMP_TAIL}")
    seen = [clock for clock, data in reads_at(reads, REG_MON_STATUS) if clock >= burst and data & 1]
    if not seen:
        problems.append(f"{label}: MON_STATUS never read the impulse flag after the burst")
    elif seen[-1] - seen[0] + 1 > IMP_LENGTH:
        problems.append(f"{label}: MON_STATUS read the flag from clock {seen[0]} to {seen[-1]}")
    return flags, holds


@pytest.mark.parametrize("variant", VARIANTS)
def test_impulse_recovery(testbench, variant):
    """A 64-symbol burst at 0 dB on every pair: one impulse, no link fail, no gain step, recovery."""
    binary = testbench(variant)
    length = LENGTHS[variant]
    folder, meta = monitor_case(f"mon_{variant}_impulse", variant, length, 601)
    cycles = BURST_AT + BURST_LENGTH + RECOVERY_LIMIT + 1600
    problems, output, seconds = run_case(binary, variant, folder, meta, burst_schedule(BURST_AT, cycles), cycles,
                                         f"+impulse_at={BURST_AT}", f"+impulse_length={BURST_LENGTH}")
    reads = register_reads(output)
    result, monitor, trace, model_seconds = replay_checks(variant, folder, reads, problems)

    end = BURST_AT + BURST_LENGTH
    wrong, compared = wrong_samples(trace, folder, meta, variant)
    measured, inside = recovery(wrong, compared, BURST_AT, end, problems, variant)
    gain_unchanged(trace, problems, variant)
    flags, holds = flag_checks(monitor, reads, BURST_AT, problems, variant)
    impulses = burst_counts(reads, BURST_AT, REG_MON_EVENTS)
    fails = burst_counts(reads, BURST_AT, REG_MON_ALARMS)
    if not impulses[0] or not impulses[1] or impulses[1][0] - impulses[0][-1] != 1:
        problems.append(f"MON_EVENTS.impulses before and after the burst {impulses}, one impulse expected")
    if not fails[0] or not fails[1] or len(set(fails[0] + fails[1])) != 1:
        problems.append(f"MON_ALARMS.link_fails before and after the burst {fails}, no change expected")
    report_line(f"impulse {variant} {length} m", seconds + model_seconds, problems,
                f"(recovery {measured} symbols after the burst end, {inside} wrong quartets inside the burst, "
                f"flags {flags}, holds {holds})")
    print(f"RECOVERY {variant} {length} m: {measured} symbols")
    assert not problems, "\n".join(problems)


# -----------------------------------------------------------------------------
# Impulse on trellis enable
# -----------------------------------------------------------------------------
DATA_LEAD = 32     # far-end data reaches the receiver this far ahead of the trellis state


@pytest.mark.parametrize("variant", ["edge"])
def test_impulse_on_trellis_enable(testbench, variant):
    """The burst starts in the first clock in which CTRL.trellis_en acts."""
    binary = testbench(variant)
    length = LENGTHS[variant]
    folder, meta = monitor_case(f"mon_{variant}_trellis", variant, length, 602, "--ctrl", str(LOC_OK | DC),
                                agc=False)
    cycles = BURST_AT + BURST_LENGTH + RECOVERY_LIMIT + 1600
    steps = burst_schedule(BURST_AT, cycles, BURST_AT + 2)
    steps.far(BURST_AT - DATA_LEAD, DATA)
    steps.commit(BURST_AT - 1, (REG_CTRL, RUN | TRELLIS | LOC_OK | DC))
    problems, output, seconds = run_case(binary, variant, folder, meta, steps, cycles, f"+far_mode={TRAINING}",
                                         f"+impulse_at={BURST_AT}", f"+impulse_length={BURST_LENGTH}")
    reads = register_reads(output)
    result, monitor, trace, model_seconds = replay_checks(variant, folder, reads, problems)

    trellis_from = np.flatnonzero((trace[:, model.COL_CTRL] >> 1) & 1)
    if trellis_from.size == 0 or trellis_from[0] != BURST_AT:
        problems.append(f"trellis_en first acts in clock {trellis_from[:1].tolist()}, the burst starts in {BURST_AT}")
    end = BURST_AT + BURST_LENGTH
    wrong, compared = wrong_samples(trace, folder, meta, variant, BURST_AT)
    measured, inside = recovery(wrong, compared, BURST_AT, end, problems, variant)
    flags, holds = flag_checks(monitor, reads, BURST_AT, problems, variant)
    fails = burst_counts(reads, BURST_AT, REG_MON_ALARMS)
    if not fails[0] or not fails[1] or len(set(fails[0] + fails[1])) != 1:
        problems.append(f"MON_ALARMS.link_fails before and after the burst {fails}, no change expected")
    impulses = burst_counts(reads, BURST_AT, REG_MON_EVENTS)
    slicer = slice(BURST_AT + 9, BURST_AT + 9 + BURST_LENGTH)
    held = int(monitor["hold"][slicer].sum())
    report_line(f"trellis enable {variant} {length} m", seconds + model_seconds, problems,
                f"(recovery {measured} symbols, impulses read {impulses}, flags {flags}, holds {holds}, "
                f"{held} of {BURST_LENGTH} burst clocks at the slicer held)")
    assert not problems, "\n".join(problems)


# -----------------------------------------------------------------------------
# Clipping burst
# -----------------------------------------------------------------------------
@pytest.mark.parametrize("variant", ["edge"])
def test_clipping_burst(testbench, variant):
    """The burst clips the ADC: no gain step, no overload event, recovery as for a burst."""
    binary = testbench(variant)
    length = LENGTHS[variant]
    folder, meta = monitor_case(f"mon_{variant}_clip", variant, length, 603, "--burst-scale", str(CLIP_SCALE))
    cycles = BURST_AT + BURST_LENGTH + RECOVERY_LIMIT + 1600
    problems, output, seconds = run_case(binary, variant, folder, meta, burst_schedule(BURST_AT, cycles), cycles,
                                         f"+impulse_at={BURST_AT}", f"+impulse_length={BURST_LENGTH}")
    reads = register_reads(output)
    result, monitor, trace, model_seconds = replay_checks(variant, folder, reads, problems)

    adc = trace[BURST_AT:BURST_AT + BURST_LENGTH, model.COL_ADC]
    clipped = int(np.sum((adc == 511) | (adc == -512)))
    if clipped < 16:
        problems.append(f"only {clipped} full-scale samples in the burst, the case must clip the ADC")
    end = BURST_AT + BURST_LENGTH
    wrong, compared = wrong_samples(trace, folder, meta, variant)
    measured, inside = recovery(wrong, compared, BURST_AT, end, problems, variant)
    gain_unchanged(trace, problems, variant)
    overloads = burst_counts(reads, BURST_AT, REG_OVL_EVENTS)
    if not overloads[0] or not overloads[1] or len(set(overloads[0] + overloads[1])) != 1:
        problems.append(f"OVL_EVENTS before and after the burst {overloads}, no change expected")
    report_line(f"clipping {variant} {length} m", seconds + model_seconds, problems,
                f"(full-scale samples {clipped}, recovery {measured} symbols, OVL_EVENTS {overloads})")
    assert not problems, "\n".join(problems)


# -----------------------------------------------------------------------------
# Lasting disturbance and cable cut
# -----------------------------------------------------------------------------
WINDOW = 1 << MSE_WIN_LOG2

# Each bad window needs a full estimator window without hold, and a rearmed
# detector can take one more flag and tail out of the clocks that follow.
LINK_FAIL_BOUND = IMP_LENGTH + IMP_TAIL + WINDOW + RETRAIN_WINDOWS * (WINDOW + IMP_LENGTH + IMP_TAIL) + 16
DISTURB_AT = 3100


def first_read(reads, address, test):
    for clock, data in reads_at(reads, address):
        if test(data):
            return clock
    return None


@pytest.mark.parametrize("variant", ["edge"])
def test_lasting_disturbance(testbench, variant):
    """0 dB from a clock on: the flag ends at its bound, the MSE rises and link fail is requested."""
    binary = testbench(variant)
    length = LENGTHS[variant]
    folder, meta = monitor_case(f"mon_{variant}_lasting", variant, length, 604)
    cycles = DISTURB_AT + LINK_FAIL_BOUND + 1024
    steps = MonitorSchedule()
    steps.reads(DISTURB_AT - 300, DISTURB_AT - 299, 1, REG_MON_ALARMS, REG_MSE_01, REG_MSE_23)
    steps.reads(DISTURB_AT - 8, DISTURB_AT + IMP_LENGTH + 40, 4, REG_MON_STATUS)
    steps.reads(DISTURB_AT + 200, cycles - 64, 128, REG_MON_ALARMS, REG_MON_STATUS, REG_MSE_01, REG_MSE_23)
    problems, output, seconds = run_case(binary, variant, folder, meta, steps, cycles,
                                         f"+impulse_at={DISTURB_AT}", "+impulse_length=-1")
    reads = register_reads(output)
    result, monitor, trace, model_seconds = replay_checks(variant, folder, reads, problems)

    flags = [(first, last) for first, last in episodes(monitor["flag"]) if first >= DISTURB_AT]
    if not flags or flags[0][1] - flags[0][0] + 1 != IMP_LENGTH:
        problems.append(f"flags of the reference {flags[:3]}, the first must end at its bound of {IMP_LENGTH}")
    seen = [clock for clock, data in reads_at(reads, REG_MON_STATUS)
            if DISTURB_AT <= clock < DISTURB_AT + IMP_LENGTH + 40 and data & 1]
    if not seen or seen[-1] - seen[0] + 1 > IMP_LENGTH or seen[-1] < DISTURB_AT + IMP_LENGTH - 8:
        problems.append(f"MON_STATUS read the flag in clocks {seen[:1] + seen[-1:]}, ending near its bound expected")
    late_mse = [data for clock, data in reads_at(reads, REG_MSE_01) + reads_at(reads, REG_MSE_23)
                if clock >= DISTURB_AT + LINK_FAIL_BOUND]
    if not late_mse or any(min(data & 0xFFFF, data >> 16) <= RETRAIN_THRESH for data in late_mse):
        problems.append(f"MSE reads at the end {late_mse}, every pair above {RETRAIN_THRESH} expected")
    before = [data & 0xFFFF for clock, data in reads_at(reads, REG_MON_ALARMS) if clock < DISTURB_AT]
    failed = first_read(reads, REG_MON_ALARMS, lambda data: (data & 0xFFFF) > (before[0] if before else 0))
    if failed is None or failed > DISTURB_AT + LINK_FAIL_BOUND + 128:
        problems.append(f"link_fails first counted in a read of clock {failed}, "
                        f"bound clock {DISTURB_AT + LINK_FAIL_BOUND}")
    requests = np.flatnonzero(monitor["link_fail_request"]).tolist()
    report_line(f"lasting {variant} {length} m", seconds + model_seconds, problems,
                f"(flags {flags[:4]}, link-fail requests of the reference in clocks {requests[:4]}, "
                f"first counted in the read of clock {failed})")
    assert not problems, "\n".join(problems)


@pytest.mark.parametrize("variant", ["edge"])
def test_cable_cut(testbench, variant):
    """The far end's signal is removed: MON_STATUS.los and link-fail requests follow."""
    binary = testbench(variant)
    length = LENGTHS[variant]
    folder, meta = monitor_case(f"mon_{variant}_cut", variant, length, 605)
    bound = (RETRAIN_WINDOWS + 1) * WINDOW + 64
    cycles = DISTURB_AT + bound + 1024
    steps = MonitorSchedule()
    steps.far(DISTURB_AT, SILENT)
    steps.reads(DISTURB_AT - 300, DISTURB_AT - 299, 1, REG_MON_ALARMS, REG_MON_STATUS)
    steps.reads(DISTURB_AT + 64, cycles - 64, 128, REG_MON_ALARMS, REG_MON_STATUS)
    problems, output, seconds = run_case(binary, variant, folder, meta, steps, cycles)
    reads = register_reads(output)
    result, monitor, trace, model_seconds = replay_checks(variant, folder, reads, problems)

    before = [data for clock, data in reads_at(reads, REG_MON_STATUS) if clock < DISTURB_AT]
    if not before or before[0] & 0x10:
        problems.append(f"MON_STATUS before the cut {before}, los must be 0")
    los = first_read(reads, REG_MON_STATUS, lambda data: data & 0x10)
    if los is None or los > DISTURB_AT + 2 * WINDOW + 128:
        problems.append(f"MON_STATUS.los first read in clock {los}, within two windows of the cut expected")
    alarms = [data & 0xFFFF for clock, data in reads_at(reads, REG_MON_ALARMS) if clock < DISTURB_AT]
    failed = first_read(reads, REG_MON_ALARMS, lambda data: (data & 0xFFFF) > (alarms[0] if alarms else 0))
    if failed is None or failed > DISTURB_AT + bound + 128:
        problems.append(f"link_fails first counted in a read of clock {failed}, bound clock {DISTURB_AT + bound}")
    report_line(f"cable cut {variant} {length} m", seconds + model_seconds, problems,
                f"(los read from clock {los}, link fail counted from the read of clock {failed})")
    assert not problems, "\n".join(problems)


# -----------------------------------------------------------------------------
# ADC saturation on a short cable
# -----------------------------------------------------------------------------
@pytest.mark.parametrize("variant", ["edge"])
def test_saturation_short_cable(testbench, variant):
    """1 m at gain code 0, with echo and NEXT, clips now and then and decodes without error."""
    binary = testbench(variant)
    folder, meta = make_case(f"mon_{variant}_short", variant, "--length", "1", "--snr", str(SNR_DB[variant]),
                             "--seed", "606",
                             "--echo", "1", "--echo-lag", "2", "--pga-code", "0", "--dc-en", "1",
                             "--reg", f"0x{REG_IRQ_MASK:X}=0xFF",
                             "--reg", f"0x{REG_ADAPT_CTRL:X}={MODE_DECISION | DATA_MODE | EN_ALL}",
                             "--reg", f"0x{REG_LEAK:X}=0")
    cycles = 8000
    steps = MonitorSchedule()
    steps.reads(cycles - 64, cycles - 63, 1, REG_MON_EVENTS, REG_MON_ALARMS, REG_OVL_EVENTS)
    problems, output, seconds = run_case(binary, variant, folder, meta, steps, cycles)
    reads = register_reads(output)
    result, monitor, trace, model_seconds = replay_checks(variant, folder, reads, problems)

    adc = trace[:, model.COL_ADC]
    clipped = int(np.sum((adc == 511) | (adc == -512)))
    if clipped == 0:
        problems.append("no full-scale sample, the case must clip the ADC now and then")
    wrong, compared = wrong_samples(trace, folder, meta, variant)
    if wrong.size:
        problems.append(f"{wrong.size} wrong quartets of {compared.size}, first at sample {wrong[0]}")
    report_line(f"short cable {variant}", seconds + model_seconds, problems,
                f"({clipped} full-scale samples in {adc.size}, {wrong.size} wrong quartets of {compared.size})")
    assert not problems, "\n".join(problems)


# -----------------------------------------------------------------------------
# MSE and timing loop held through a burst
# -----------------------------------------------------------------------------
HELD_AT = 4500


@pytest.mark.parametrize("variant", ["edge"])
def test_burst_holds_mse_and_timing(testbench, variant):
    """On a slave with the timing loop running, the burst leaves MSE and TIMING_STATUS as they were."""
    binary = testbench(variant)
    length = LENGTHS[variant]
    folder, meta = monitor_case(f"mon_{variant}_held", variant, length, 607, "--master", "0",
                                "--timing-start", "0")
    cycles = HELD_AT + 3 * WINDOW
    steps = MonitorSchedule()
    steps.reads(HELD_AT - 2 * WINDOW, cycles - 64, 64, REG_MSE_01, REG_MSE_23)
    steps.reads(HELD_AT - 64, HELD_AT + IMP_LENGTH + IMP_TAIL + 64, 6, REG_TIMING_STATUS)
    steps.reads(HELD_AT - 8, HELD_AT + IMP_LENGTH + IMP_TAIL + 16, 8, REG_MON_STATUS)
    problems, output, seconds = run_case(binary, variant, folder, meta, steps, cycles,
                                         f"+impulse_at={HELD_AT}", f"+impulse_length={BURST_LENGTH}")
    reads = register_reads(output)
    result, monitor, trace, model_seconds = replay_checks(variant, folder, reads, problems)

    holds = [(first, last) for first, last in episodes(monitor["hold"]) if last >= HELD_AT]
    if not holds:
        problems.append("the reference raised no hold for the burst")
        assert not problems, "\n".join(problems)
    first, last = holds[0]

    # MSE: the window in progress is restarted in every hold clock, so the results after the hold are
    # those of the last window that ended before it. That window holds the burst clocks that reached
    # the slicer before the hold (burst samples are visible from clock HELD_AT + 9), and each of them
    # adds at most 2048^2 to a sum of 2^W clocks. Reads after the hold and before the next window
    # ends may exceed the last clean window by that much and no more.
    dones = np.flatnonzero(monitor["done"])
    last_done = int(dones[dones <= first][-1])
    next_done = int(dones[dones > last][0])
    early = max(0, last_done - (HELD_AT + 9))
    clean_done = last_done if early == 0 else int(dones[dones < last_done][-1])
    clean = monitor["mse"][clean_done]
    allowed = early * (ERROR_LIMIT + 1) ** 2 // WINDOW
    held = [(clock, address, data) for clock, address, data, error in reads
            if address in (REG_MSE_01, REG_MSE_23) and not error and last < clock < next_done]
    if not held:
        problems.append("MSE_01 and MSE_23 were not read between the hold and the next window end")
    for clock, address, data in held:
        for half in (0, 1):
            pair = half + (0 if address == REG_MSE_01 else 2)
            rise = ((data >> (16 * half)) & 0xFFFF) - int(clean[pair])
            if rise > allowed:
                problems.append(f"MSE of pair {pair} read in clock {clock} is {rise} above the clean window, "
                                f"{allowed} allowed for {early} burst clocks before the hold")

    # timing: f holds in every clock of the hold
    inside = [data for clock, data in reads_at(reads, REG_TIMING_STATUS) if first < clock <= last + 1]
    outside = [data for clock, data in reads_at(reads, REG_TIMING_STATUS) if clock < first or clock > last + 1]
    if len(inside) < 4 or len(set(inside)) != 1:
        problems.append(f"TIMING_STATUS through the hold {sorted(set(inside))[:6]} ({len(inside)} reads), "
                        f"one value expected")
    report_line(f"held {variant} {length} m", seconds + model_seconds, problems,
                f"(hold {first}..{last}, results from clocks {last_done} and {next_done}, clean MSE "
                f"{clean.tolist()} read after the hold {[data for _, _, data in held[:2]]}, TIMING_STATUS in the hold "
                f"{sorted(set(inside))[:3]}, outside {len(set(outside))} values)")
    assert not problems, "\n".join(problems)
