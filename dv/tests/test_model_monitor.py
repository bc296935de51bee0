# =============================================================================
# test_model_monitor.py
# Monitor model against a direct reading of its rules
# =============================================================================
import pathlib
import sys

import numpy as np
import pytest

REPO = pathlib.Path(__file__).resolve().parents[2]
sys.path.insert(0, str(REPO / "dv" / "model"))
sys.path.insert(0, str(REPO / "dv" / "tests"))
import jj_monitor_model as mon  # noqa: E402
import jj_rx_model as rm  # noqa: E402
import test_model_rx as trx  # noqa: E402


# -----------------------------------------------------------------------------
# Reference, written from the rules as intervals and event clocks
# -----------------------------------------------------------------------------
WINDOW = 8
TAIL   = 16


def one(value):
    return value if value else 1


def reference_monitor(fields, stream):
    """Per-clock records of sections 6.13 and 13.1 to 13.5 for a list of clock inputs.

    The flag is kept as the first clock with F = 1, the tail as the clock whose
    edge ended the last flag, and the estimator window as its first clock, so
    the counts T and H and the window count are never stored.
    """
    n = len(stream)
    log2 = min(14, max(4, fields["mse_win_log2"]))
    size = 1 << log2
    running = [bool(item["running"]) for item in stream]
    trellis = [running[c] and bool(stream[c]["trellis"]) for c in range(n)]
    armed = trellis
    # only armed clocks count big errors
    big = [sum(abs(int(v)) >= fields["imp_level"] for v in item["e"]) if armed[c] else 0
           for c, item in enumerate(stream)]

    flag_since = None
    last_end = None
    rearmed = True
    run_start = None
    window_start = None
    results = ([0] * 4, [0] * 4, [0] * 4)
    done_in = set()
    los = 0
    alarm = [0] * 4
    bad = 0
    due = {"mse_alarm": set(), "link_fail": set()}
    counts = {"impulses": 0, "prop_runs": 0, "link_fails": 0, "mse_alarms": 0}
    records = []
    for c in range(n):
        flag = flag_since is not None and flag_since <= c
        tail = last_end is not None and last_end < c <= last_end + TAIL
        hold = int(flag or tail)
        record = {"hold": hold, "link_fail": 0, "impulse": 0, "mse_alarm": 0, "link_fail_event": 0}
        record["impulse"] = int(flag_since == c)
        record["mse_alarm"] = int(c in due["mse_alarm"])
        record["link_fail"] = record["link_fail_event"] = int(c in due["link_fail"])
        clear = bool(stream[c].get("clear"))
        for name, event in (("impulses", "impulse"), ("mse_alarms", "mse_alarm"), ("link_fails", "link_fail_event")):
            counts[name] = min(0xFFFF, (0 if clear else counts[name]) + record[event])
        if clear:
            counts["prop_runs"] = 0

        # window results of this clock
        done = running[c] and c in done_in
        if done:
            mse, sig, _ = results
            los = int(all(value < fields["thresh_signal"] for value in sig))
            bad_window = los or max(mse) > fields["thresh_retrain"]
            if armed[c]:
                alarm = [int(value > fields["mse_alarm"]) for value in mse]
                if any(alarm):
                    due["mse_alarm"].add(c + 1)
            # the window must have started after the sequencer's restart of the first trellis clock
            if c >= 2 and all(trellis[c - back] for back in range(3)):
                bad = min(15, bad + 1) if bad_window else 0
                if bad_window and bad >= one(fields["retrain_windows"]):
                    due["link_fail"].add(c + 1)
        if not trellis[c]:
            bad = 0

        if not running[c]:
            flag_since = last_end = run_start = window_start = None
            rearmed = True
            results = ([0] * 4, [0] * 4, [0] * 4)
        else:
            if run_start is None:
                run_start = c
                window_start = c
            works = armed[c] and fields["imp_en"]
            recent = sum(big[max(run_start, c - WINDOW):c])
            if not flag:
                if works and rearmed and recent >= one(fields["imp_count"]):
                    flag_since = c + 1
            elif not works or recent == 0 or c - flag_since == one(fields["imp_length"]) - 1:
                flag_since = None
                last_end = c
                rearmed = False
            if not hold and (not works or done):
                rearmed = True

            # the window that ends here is measured over its own clocks
            if c - window_start == size - 1:
                terms = range(window_start, c + 1)
                mse = [min(65535, sum(int(stream[t]["e"][p]) ** 2 for t in terms) >> log2) for p in range(4)]
                sig = [min(65535, sum(int(stream[t]["d"][p]) ** 2 for t in terms) >> log2) for p in range(4)]
                corr = [sum(int(stream[t]["d"][p]) * int(stream[t].get("r", [0] * 4)[p]) for t in terms) // size
                        for p in range(4)]
                results = (mse, sig, corr)
                done_in.add(c + 1)
                window_start = c + 1
            if hold or stream[c].get("restart"):
                window_start = c + 1

        record.update(los=los, alarm=list(alarm), bad=bad, counts=dict(counts), corr=list(results[2]))
        records.append(record)
    return records


def model_monitor(fields, stream):
    watch = mon.Monitor(fields)
    records = []
    for item in stream:
        out = watch.clock(item["running"], item["trellis"], item["e"], item["d"],
                          item.get("restart", 0), bool(item.get("clear")), item.get("r"))
        record = dict(out)
        record.update(los=watch.los, alarm=list(watch.mse_alarm), bad=watch.bad_windows,
                      counts=dict(watch.counters), corr=list(watch.estimator.corr))
        records.append(record)
    return records


def random_fields(rng):
    fields = dict(rm.reset_config()["monitor"])
    fields.update(imp_level=int(rng.integers(20, 60)), imp_count=int(rng.integers(0, 10)),
                  imp_length=int(rng.integers(0, 40)), imp_en=int(rng.random() > 0.15),
                  mse_alarm=int(rng.integers(200, 900)), mse_win_log2=int(rng.integers(0, 6)),
                  retrain_windows=int(rng.integers(0, 4)), thresh_retrain=int(rng.integers(300, 1200)),
                  thresh_signal=int(rng.integers(100, 2000)))
    return fields


def random_stream(rng, n):
    """Clock inputs with bursts of large errors, silent stretches, stops and control changes."""
    running = trellis = True
    burst = silent = 0
    stream = []
    for _ in range(n):
        if rng.random() < 0.003:
            running = not running
        if rng.random() < 0.004:
            trellis = not trellis
        if burst == 0 and rng.random() < 0.01:
            burst = int(rng.integers(1, 120))
        if silent == 0 and rng.random() < 0.003:
            silent = int(rng.integers(50, 400))
        spread = 70 if burst else 18
        e = [int(v) for v in rng.integers(-spread, spread + 1, 4)]
        d = [0] * 4 if silent else [int(v) for v in rng.integers(-300, 301, 4)]
        r = [int(v) for v in rng.integers(-1, 2, 4)]
        burst = max(0, burst - 1)
        silent = max(0, silent - 1)
        stream.append({"running": running, "trellis": trellis, "e": e, "d": d, "r": r,
                       "restart": int(rng.random() < 0.002), "clear": rng.random() < 0.002})
    return stream


# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
@pytest.mark.parametrize("seed", range(10))
def test_monitor_matches_interval_reference(seed):
    rng = np.random.default_rng(500 + seed)
    fields = random_fields(rng)
    stream = random_stream(rng, 6000)
    got = model_monitor(fields, stream)
    expected = reference_monitor(fields, stream)
    for clock, (mine, theirs) in enumerate(zip(got, expected)):
        assert mine == theirs, f"clock {clock}: model {mine} reference {theirs}"


def test_random_streams_reach_every_rule():
    seen = {"hold": 0, "impulse": 0, "mse_alarm": 0, "link_fail": 0, "link_fail_event": 0}
    for seed in range(10):
        rng = np.random.default_rng(500 + seed)
        fields = random_fields(rng)
        for record in model_monitor(fields, random_stream(rng, 6000)):
            for name in seen:
                seen[name] += record[name]
    assert all(count > 5 for count in seen.values()), seen


def test_flag_length_tail_and_rearm():
    # a lasting disturbance: one flag of imp_length clocks, a 16-clock tail, no new flag before a done
    fields = dict(rm.reset_config()["monitor"])
    fields.update(imp_length=20, mse_win_log2=4, imp_count=8)
    stream = [{"running": True, "trellis": True, "e": [100] * 4, "d": [0] * 4}
              for _ in range(200)]
    got = model_monitor(fields, stream)
    hold = [record["hold"] for record in got]
    first = hold.index(1)
    # two clocks of four big errors reach the count of 8, the flag rises at the next edge
    assert first == 3 and got[first]["impulse"] == 1
    assert hold[first:first + 20 + 16] == [1] * 36 and hold[first + 36] == 0
    second = hold.index(1, first + 36)
    # the estimator needs a full window of 16 clocks after the hold, and its done comes one clock later
    assert second == first + 36 + 16 + 2
    assert got == reference_monitor(fields, stream)


def test_propagation_against_runs():
    rng = np.random.default_rng(40)
    n = 5000
    running = rng.random(n) > 0.001
    running[1000:1010] = False
    valid = running & (rng.random(n) > 0.05)
    rx = rng.integers(-2, 3, (n, 4))
    tent = rx.copy()
    for start in rng.integers(0, n - 30, 120):
        tent[start:start + int(rng.integers(1, 20)), int(rng.integers(0, 4))] += 1
    for target in (0, 1, 5, 15):
        counts, events = mon.propagation(running, valid, rx, tent, target)
        mismatch = valid & np.any(rx != tent, axis=1)
        expected = np.zeros(n, dtype=np.int64)
        start = None
        for clock in range(n + 1):
            inside = clock < n and mismatch[clock] and running[clock]
            if inside and start is None:
                start = clock
            if not inside and start is not None:
                length = clock - start
                fire = start + one(target)
                if length >= one(target) and fire < n and all(running[start:fire]):
                    expected[fire] = 1
                start = None
        assert np.array_equal(events, expected), target
        assert events.sum() > 3 or target == 15
        assert counts.max() <= 15


def test_irq_follows_masked_status_two_clocks_after_the_event():
    rng = np.random.default_rng(41)
    n = 400
    events = (rng.random((n, mon.IRQ_BITS)) < 0.01).astype(np.int64)
    for mask in (0x00, 0x01, 0x80, 0x5A, 0xFF):
        irq, status = mon.irq_line(events, mask)
        masked = np.flatnonzero((events * ((mask >> np.arange(mon.IRQ_BITS)) & 1)).any(axis=1))
        first = masked[0] if masked.size else n
        assert irq.tolist() == [int(clock >= first + 2) for clock in range(n)]
        assert status[0] == 0 and status[-1] == int(np.bitwise_or.reduce(
            (events[:-1] != 0).astype(np.int64) << np.arange(mon.IRQ_BITS), axis=None))


def test_counter_clear_counts_an_event_of_the_same_clock():
    events = [1, 0, 1, 1, 0, 1, 1]
    assert mon.counter_series(events, clears=[3]).tolist() == [0, 1, 1, 2, 1, 1, 2]


def test_overload_window_with_a_held_clock_ends_without_overload():
    # full-scale samples on pair 1 in every window, the hold covers one clock of the second window
    n = 64
    adc = np.zeros((n, 4), dtype=np.int64)
    adc[::2, 1] = 511
    config = rm.reset_config()
    config.update(ovl_win_log2=4, ovl_thresh=3, agc_en=1, gain_ovr_en=0)
    hold = np.zeros(n + 2, dtype=np.int64)
    hold[16 + 5 + 1] = 1
    gains = rm.gain_control(adc, np.zeros((n, 4), dtype=np.int64), config, hold)
    ends = np.flatnonzero(gains["overload_event"])
    assert ends.tolist() == [15, 47, 63]
    assert gains["ovl_flags"][31].tolist() == [False] * 4
    # the hold of the clock that counts the window's last sample, c0 + 31 + 1, also counts
    hold[:] = 0
    hold[32] = 1
    assert np.flatnonzero(rm.gain_control(adc, np.zeros((n, 4), dtype=np.int64), config, hold)
                          ["overload_event"]).tolist() == [15, 47, 63]
    hold[:] = 0
    hold[33] = 1
    assert np.flatnonzero(rm.gain_control(adc, np.zeros((n, 4), dtype=np.int64), config, hold)
                          ["overload_event"]).tolist() == [15, 31, 63]



def agc_codes(config, adc, x, hold_clocks):
    hold = np.zeros(adc.shape[0] + 2, dtype=np.int64)
    hold[list(hold_clocks)] = 1
    return rm.gain_control(adc, x, config, hold)


def test_agc_window_with_a_held_clock_takes_no_step():
    # every free window lowers the gain by one; the window ending with sample k acts in clock
    # c0 + k + 2 and its clocks start after the previous one acted (at c0 for the first window)
    n = 64
    adc = np.zeros((n, 4), dtype=np.int64)
    x = np.full((n, 4), 300, dtype=np.int64)
    config = rm.reset_config()
    config.update(agc_win_log2=4, agc_target=100, agc_hyst=4, agc_attack=2, ovl_win_log2=4, ovl_thresh=0,
                  agc_en=1, gain_ovr_en=0)
    ends = [15, 31, 47, 63]

    def steps(codes):
        return [int(codes[end, 0]) for end in ends]

    assert steps(agc_codes(config, adc, x, [])["codes"]) == [15, 14, 13, 12]
    for clock in (0, 17):
        assert steps(agc_codes(config, adc, x, [clock])["codes"]) == [16, 15, 14, 13], clock
    for clock in (18, 33):
        assert steps(agc_codes(config, adc, x, [clock])["codes"]) == [15, 15, 14, 13], clock
    assert steps(agc_codes(config, adc, x, [34, 65])["codes"]) == [15, 14, 14, 14]

    # the overload window ending with sample 31 counts clocks c0 + 17 .. c0 + 32, so a hold in
    # c0 + 33 leaves its event but still blocks the attack of that clock; the hold falls in the
    # next overload window, which ends without overload, so pair 1 takes the level rule there
    adc[::2, 1] = 511
    config.update(ovl_thresh=3)
    gains = agc_codes(config, adc, x, [33])
    assert np.flatnonzero(gains["overload_event"]).tolist() == [15, 31, 63]
    assert [int(gains["codes"][end, 1]) for end in ends] == [14, 14, 13, 11]
    assert steps(gains["codes"]) == [15, 15, 14, 13]


@pytest.mark.parametrize("variant,master", [("edge", 1), ("reach", 0)])
def test_engine_hold_matches_slow_reference(variant, master):
    # with the trellis state armed throughout, the unconverged start raises impulses; the slow
    # reference, given the model's hold, must produce the same path, and the hold must follow from its errors
    rng = np.random.default_rng(70 + master)
    n = 420
    adc, _ = trx.training_adc(rng, n, master, noise=40)
    tx = rng.integers(-2, 3, (n, 4))
    regs = trx.adapt_registers()
    regs[0x124] = rm.SHADOW[0x124][1] | (1 << 28)
    regs[0x124] = (regs[0x124] & ~0xFF00FF) | 40 | (30 << 16)
    words = trx.adapt_words(n)
    words = (words[0] | 0x2, words[1], words[2])
    coefficients = trx.adapt_coefficients(rng, variant)
    writes = trx.adapt_writes(rng, variant, n)
    result = trx.run_engine(adc, tx, words, regs, coefficients, variant, writes, master)
    hold = result["hold"]
    assert result["engine"] and 20 < hold[:n].sum() < n - 100, hold[:n].sum()
    expected = trx.reference_adaptive(adc, tx, words, regs, coefficients, variant, writes, master, hold=hold)
    settled = n - 9
    for name in ("x", "y", "d", "b", "phi", "e"):
        differs = np.flatnonzero((result[name][:settled] != expected[name][:settled]).any(axis=1))
        assert differs.size == 0, f"{name} differs from sample {differs[:5]}"
    assert np.array_equal(result["checksums"], expected["checksums"])

    # the hold of the reference's own errors
    fields = rm.decode_config(regs)["monitor"]
    e = np.asarray(expected["e"])
    d = np.asarray(expected["d"])
    stream = []
    for clock in range(n):
        sample = clock - 9
        stream.append({"running": True, "trellis": (words[0][clock + 1] >> 1) & 1,
                       "e": e[sample].tolist() if sample >= 0 else [0] * 4,
                       "d": d[sample].tolist() if sample >= 0 else [0] * 4})
    reference = [record["hold"] for record in reference_monitor(fields, stream)]
    assert reference == hold[:n].tolist()
    unheld = trx.reference_adaptive(adc, tx, words, regs, coefficients, variant, writes, master)
    assert not np.array_equal(unheld["checksums"], expected["checksums"])


def test_link_rides_a_burst_and_retrains_on_loss_of_signal():
    # slave link-up, a 64-symbol burst in the trellis phase, then the far end falls silent
    import jj_auto_model as am
    import jj_seq_model as sq
    import test_model_seq as tsq

    n = 47000
    burst, silence = 36000, 41000
    adc, tx, _ = tsq.training_stimulus(n, 0, 28000)
    tx[:] = 0
    rng = np.random.default_rng(9)
    adc[burst:burst + 64] = np.clip(adc[burst:burst + 64] + rng.normal(0, 200, (64, 4)).astype(np.int64), -512, 511)
    adc[silence:] = rng.integers(-3, 4, (n - silence, 4))
    # a dwell of 2 units, a transmit wait of 1 unit and an acquisition gear of 2 units
    registers = tsq.auto_registers({rm.REG_SEQ_DWELL: 0x1008_0402, sq.REG_SEQ_FAREND: (24 << 16) | 1,
                                    rm.REG_TIMING_CFG: tsq.short_gear_word()})
    registers[rm.REG_IRQ_MASK] = 0x1FF
    result = am.run_auto(adc, tx, np.ones(n, dtype=np.int64), np.zeros(n, dtype=np.int64), registers, "edge",
                         presets=tsq.IDEAL_PRESETS)
    phase = result["seq_phase"]
    events = result["events"]
    assert np.all(phase[burst - 2000:silence + 1000] == sq.TRELLIS)

    # one flag, raised within the detection latency, and every hold released within 96 + 16 clocks
    impulses = np.flatnonzero(events[burst:silence, mon.IRQ_IMPULSE]) + burst
    assert impulses.size == 1 and burst + 9 < impulses[0] <= burst + 9 + 8
    held = np.flatnonzero(result["hold"][burst:silence]) + burst
    assert held[0] == impulses[0] and held[-1] - held[0] + 1 <= 96 + 16
    assert held.size == held[-1] - held[0] + 1
    # the burst neither moves a gain, nor raises an MSE alarm or a bad window
    assert np.all(result["pga"][burst:silence] == result["pga"][burst - 1])
    assert not events[burst:silence, mon.IRQ_MSE_ALARM].any() and not result["link_fail"][burst:silence].any()

    # loss of signal: the fourth or fifth window after the silence requests link fail, and the
    # sequencer holds off from the next clock with a link-down event and the count of the monitor
    request = np.flatnonzero(result["link_fail"])
    assert request.size == 1 and silence + 3 * 1024 < request[0] <= silence + 5 * 1024 + 20
    assert phase[request[0]] == sq.TRELLIS and phase[request[0] + 1] == sq.HOLDOFF
    assert events[request[0] + 1, mon.IRQ_LINK_DOWN] == 1
    assert result["sequencer"].retrains == 1 and result["sequencer"].failures == 0
    assert result["monitor"].counters["link_fails"] == 1 and result["monitor"].los == 1
    assert result["irq"][request[0] + 3] == 1 and result["irq_status"][-1] & (1 << mon.IRQ_IMPULSE)
