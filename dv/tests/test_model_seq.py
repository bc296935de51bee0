# =============================================================================
# test_model_seq.py
# Self-checks of the automatic-mode model
# =============================================================================
import pathlib
import sys

import numpy as np
import pytest

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1] / "model"))
import jj_auto_model as am  # noqa: E402
import jj_deskew_model as dk  # noqa: E402
import jj_rx_model as rm  # noqa: E402
import jj_seq_model as sq  # noqa: E402
import jj_timing_model as tm  # noqa: E402
import jj_trellis as trellis  # noqa: E402

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
import test_model_deskew as DESKEW_REFERENCE  # noqa: E402

SMALL_UNIT = 4


# -----------------------------------------------------------------------------
# Sequencer reference, a walk over a transition table
# -----------------------------------------------------------------------------
PHASES = (1, 2, 3, 4, 5, 6, 7)
START = "start"
HOLD = "hold"
ORDER = {1: [1, 2, 3, 4, 5, 6, 7], 0: [1, 3, 4, 5, 2, 6, 7]}
SEQUENCER_OUTPUTS = ("preset", "map_clear", "window_restart", "schedule_restart", "search_start", "gain_down",
                     "load", "bins", "levels", "link_up", "link_down", "startup_fail", "retrain", "ovl_min")


def one(value):
    return value if value else 1


def all_at_least(values, floor):
    return min(values) >= floor


def all_below(values, ceiling):
    return max(values) < ceiling


def shown(memory):
    return memory["counted"]


def exit_gain(memory, inp, fields, unit):
    settled = memory["role"] == 1 or memory["settled"] == 4
    return memory["settle_count"] >= unit * one(fields["gain_settle"]) - 1 and settled


def exit_timing(memory, inp, fields, unit):
    search = memory["search"]
    return search is not None and search["ended"] and all_below(search["scores"], fields["thresh_timing"]) and \
        all_at_least(search["levels"], fields["thresh_signal"]) and not inp["timing_acquire"]


def exit_align(memory, inp, fields, unit):
    return bool(inp["locked"]) and (fields["map_ovr"] == 1 or memory["applied"])


def exit_reference(memory, inp, fields, unit):
    waited = memory["role"] == 1 or memory["tx_ready"]
    return shown(memory) and bool(inp["locked"]) and all_below(inp["mse"], fields["thresh_reference"]) and waited


def exit_slave_echo(memory, inp, fields, unit):
    return memory["n"] >= unit * one(fields["echo_dwell"]) - 1 and shown(memory) and \
        all_below(inp["mse"], fields["thresh_reference"])


def coded_everywhere(memory, fields):
    return min(memory["hits"]) >= one(fields["data_count"])


def exit_decision(memory, inp, fields, unit):
    return coded_everywhere(memory, fields)


def qdb_reference(value):
    """Level code by the logarithm, checked against the table of the specification elsewhere."""
    if value == 0:
        return 0
    exponent = int(np.floor(np.log2(value)))
    mantissa = (value * 16 >> exponent) - 16
    return 12 * exponent + int(np.floor(40 * np.log10(1 + mantissa / 16) + 0.5))


def window_line(levels, codes):
    return [qdb_reference(level) + 32 - code for level, code in zip(levels, codes)]


def mean_of_windows(windows):
    """Line level of every pair from four window line levels, the floor of their mean."""
    return [int(np.floor(sum(window[pair] for window in windows) / 4)) for pair in range(4)]


def reference_bins(fields, line):
    if fields["force_en"]:
        return [fields["force_bin"]] * 4
    shared = int(np.sort(line)[1])
    return [sum(shared < threshold for threshold in fields["bin_thresh"])] * 4


# lane classes of the phase table, bits FFE, gain, echo, NEXT, DFE
ALL_FIVE = 0b11111
CANCELLERS = 0b01100
RECEIVER = 0b10011


def reference_classes(state, role, join, searching, frozen):
    """Enabled classes of a clock; the master's cancellers hold from the clock after its trigger."""
    if state not in PHASES or searching or state in (1, 3, 4):
        return 0
    if state == 2:
        if role == 1:
            return 0 if frozen else CANCELLERS
        return ALL_FIVE if join else CANCELLERS
    if state == 5:
        return ALL_FIVE if role == 1 else RECEIVER
    return ALL_FIVE


def quiet_outputs():
    return {"preset": 0, "map_clear": 0, "window_restart": 0, "schedule_restart": 0, "search_start": 0,
            "gain_down": [0, 0, 0, 0], "load": None, "bins": None, "levels": None,
            "link_up": 0, "link_down": 0, "startup_fail": 0, "retrain": 0, "ovl_min": 0}


# -----------------------------------------------------------------------------
# Phase-class search of the reference walk, by absolute clock
# -----------------------------------------------------------------------------
def settle_clocks(fields):
    return 8 * one(fields["settle"])


def cause_load(memory, fields, entries, now, due):
    """Load of the pairs with an entry; returns the clocks its settle lasts from now."""
    chosen = [pair for pair in range(4) if entries[pair] is not None]
    if not chosen:
        return settle_clocks(fields)
    due["load"] = {"pairs": [int(entries[pair] is not None) for pair in range(4)],
                   "entries": [entries[pair] if entries[pair] is not None else 0 for pair in range(4)],
                   "bin": memory["bin"]}
    for pair in chosen:
        memory["entries"][pair] = entries[pair]
    return 16 * len(chosen) + settle_clocks(fields)


def searched_pairs(fields, role):
    return [fields["class_force_en"][pair] == 0 and (role == 1 or pair != fields["timing_pair"]) for pair in range(4)]


def new_search(memory, fields, now, due, length=None):
    searched = searched_pairs(fields, memory["role"])
    if length is None:
        length = cause_load(memory, fields, [0 if chosen else None for chosen in searched], now, due)
    memory["search"] = {"class": 0, "final": False, "cause": now, "length": length, "searched": searched,
                        "scores": [0] * 4, "best": [0] * 4, "levels": [0] * 4, "ended": False,
                        "restart": False, "class_end": False}


def search_events(memory, inp, now):
    """Marks what the search sees in this clock: the settle's last clock, a class window's done, the end."""
    search = memory["search"]
    last = search["cause"] + search["length"] - 1
    search["restart"] = not search["final"] and now == last
    # the class window is the first whole window after the restart raised in last + 1
    search["class_end"] = not search["final"] and now >= last + 3 and bool(inp["done"])
    search["ended"] = search["final"] and now == last
    if search["class_end"]:
        k = search["class"]
        for pair in range(4):
            if search["searched"][pair] and (k == 0 or inp["mse"][pair] < search["scores"][pair]):
                search["scores"][pair] = inp["mse"][pair]
                search["best"][pair] = k
        if k == 7:
            search["scores"] = [score if chosen else inp["mse"][pair]
                                for pair, (score, chosen) in enumerate(zip(search["scores"], search["searched"]))]
            search["levels"] = list(inp["sig"])


def search_moves(memory, fields, now, due):
    search = memory["search"]
    if search["restart"]:
        due["window_restart"] = 1
    if search["ended"]:
        new_search(memory, fields, now, due)
    elif search["class_end"]:
        if search["class"] < 7:
            search["class"] += 1
            entries = [search["class"] if chosen else None for chosen in search["searched"]]
        else:
            search["final"] = True
            entries = [best if chosen else None for best, chosen in zip(search["best"], search["searched"])]
        search["cause"] = now
        search["length"] = cause_load(memory, fields, entries, now, due)


def reference_sequencer(fields, unit, stream):
    """Per-clock records of a direct walk of sections 12.1 to 12.6.

    Every rule writes what it causes into the next clock's outputs, so the
    record of a clock shows what that clock raises.
    """
    memory = {"state": 0, "fail": 0, "code": 0, "role": 0, "join": 0, "settle": 0, "tx_ready": 0,
              "link_count": 0, "link_time": 0, "attempts": 0, "failures": 0, "retrains": 0, "ovl_min": 0,
              "entries": [0] * 4, "search": None, "move_end": 0, "bin": 0}
    due = quiet_outputs()
    records = []
    for now, inp in enumerate(stream):
        state = memory["state"]
        running = state in PHASES
        record = {"state": state, "fail": memory["fail"], "join": memory["join"] if running else 0,
                  "settling": int(running and memory["settle"] > 0), "requests": due,
                  "entries": list(memory["entries"]), "searching": int(running and memory["search"] is not None)}
        record["classes"] = reference_classes(state, memory["role"], record["join"], record["searching"],
                                              state == 2 and memory.get("confirm") is not None)
        record["timing_freeze"] = int(state == 2 and memory["role"] == 0 and not record["join"])
        for name, key in (("failures", "startup_fail"), ("retrains", "retrain"), ("ovl_min", "ovl_min")):
            memory[name] = min(0xFFFF, memory[name] + due[key])
        record["counts"] = (memory["failures"], memory["retrains"], memory["ovl_min"])
        due = quiet_outputs()
        count_before = memory["link_count"]
        leave = state != 0 and ((not inp["enabled"]) or inp["master"] != memory["role"])

        if not inp["enabled"] and state == 0:
            target = ("stay", None)
        elif leave:
            target = ("idle", None)
        elif state == 0:
            target = ("start", None)
        elif state == HOLD:
            target = ("start", None) if memory["hold"] == unit * one(fields["holdoff"]) - 1 else ("stay", None)
        elif state == START:
            target = ("gain", None)
        else:
            phase = state
            n = memory["n"]
            role = memory["role"]
            signal = fields["thresh_signal"]
            if phase == 7 and n == 0:
                memory["link_time"] = count_before
            if phase == 1:
                memory["settle_count"] = 0 if (n == 0 or inp["codes"] != memory["codes_before"]) \
                    else memory["settle_count"] + 1
            # data windows of 64 clocks restart with the phase
            memory["hits"] = [(0 if n % 64 == 0 else before) + int(bool(hit))
                              for before, hit in zip(memory["hits"], inp["data_hits"])]
            counted = bool(inp["done"]) and n >= 2
            if counted:
                memory["counted"] = True

            # transmit wait, which elapses from the clock after the last onset of far-end energy
            memory["tx_ready"] = int(memory["energy"] is not None and memory["energy"] >= unit * fields["tx_wait"])
            if phase <= 6 and inp["done"]:
                if not all_at_least(inp["sig"], signal):
                    memory["energy"] = None
                elif memory["energy"] is None:
                    memory["energy"] = 0

            # far-end loss
            loss_fail = False
            checked = phase in (3, 4, 5, 6) or (phase == 2 and role == 0)
            if checked and counted:
                if phase in (2, 5):
                    gone = max(inp["corr"]) < fields["presence"]
                else:
                    gone = max(inp["sig"]) < signal
                memory["loss"] = min(15, memory["loss"] + 1) if gone else 0
                loss_fail = gone and memory["loss"] >= one(fields["retrain_windows"])
            if phase == 7 and n % 64 == 63:
                quiet = not coded_everywhere(memory, fields)
                memory["quiet"] = min(511, memory["quiet"] + 1) if quiet else 0
                loss_fail = quiet and memory["quiet"] >= 32 * one(fields["retrain_windows"])

            overload = []
            if phase != 1:
                if memory["settle"] > 0:
                    memory["settle"] -= 1
                elif inp["window_end"]:
                    memory["k"] = memory["k"] + 1 if inp["event"] else 0
                    if memory["k"] >= one(fields["ovl_persist"]):
                        memory["k"] = 0
                        pairs = [(flag, code) for flag, code in zip(inp["flags"], inp["codes"]) if flag]
                        if any(code == 0 for _, code in pairs):
                            overload.append("event")
                        if any(code > 0 for _, code in pairs):
                            overload.append("fail" if memory["steps"] >= fields["ovl_steps"] else "step")
            link_fail = phase == 7 and bool(inp["link_fail"])

            # master echo phase: lowest echo-only level after the dwell, trigger and four confirm windows
            trigger = False
            confirmed = False
            dwell = unit * one(fields["echo_dwell"])
            if phase == 2 and role == 1 and counted and n >= dwell + 1:
                lowest = memory["echo"]
                far = None if lowest is None else [max(0, value - echo) for value, echo in zip(inp["sig"], lowest)]
                present = far is not None and all_at_least(far, signal)
                if memory["confirm"] is not None:
                    if present:
                        memory["confirm"].append(window_line(far, inp["codes"]))
                        confirmed = len(memory["confirm"]) == 4
                        if confirmed:
                            memory["far"] = mean_of_windows(memory["confirm"])
                    else:
                        memory["confirm"] = None
                else:
                    # a level done, the trigger included
                    trigger = present
                    memory["echo"] = list(inp["sig"]) if lowest is None else \
                        [min(value, echo) for value, echo in zip(inp["sig"], lowest)]
            if phase == 1 and counted:
                memory["gain_windows"] = (memory["gain_windows"] + [window_line(inp["sig"], inp["codes"])])[-4:]
            if phase == 1:
                whole = counted and memory["settle_count"] >= 2 ** min(14, max(4, fields["mse_win_log2"]))
                memory["settled"] = 0 if memory["settle_count"] == 0 else min(4, memory["settled"] + int(whole))
            if phase == 3 and memory["search"] is not None:
                search_events(memory, inp, now)
            exits = {1: exit_gain, 3: exit_timing, 4: exit_align, 5: exit_reference, 6: exit_decision}
            if phase == 2:
                exited = confirmed if role == 1 else exit_slave_echo(memory, inp, fields, unit)
            elif phase == 7:
                exited = False
            else:
                exited = exits[phase](memory, inp, fields, unit)
            following = ORDER[role][ORDER[role].index(phase) + 1] if phase != 7 else None

            table = [
                (phase <= 6 and memory["a"] == unit * one(fields["attempt"]) - 1, ("fail", 7)),
                (phase <= 6 and fields["timeout"][phase] != 0 and n == unit * fields["timeout"][phase] - 1,
                 ("fail", phase)),
                (loss_fail, ("fail", 10)),
                ("fail" in overload, ("fail", 9)),
                (bool(inp["retrain"]) or link_fail, ("retrain", None)),
                (exited, ("exit", following)),
                (True, ("stay", None)),
            ]
            target = next(move for guard, move in table if guard)
            if "event" in overload:
                due["ovl_min"] = 1
            if phase == 2 and role == 0 and shown(memory) and all_below(inp["mse"], fields["thresh_timing"]):
                memory["join_next"] = 1
            if phase == 4 and not fields["map_ovr"] and inp["search_done"] and not inp["search_valid"] \
                    and target[0] == "stay":
                due["search_start"] = 1
            if phase == 4 and inp["search_done"] and inp["search_valid"]:
                memory["applied"] = True
            if target[0] in ("exit", "stay"):
                if "step" in overload:
                    due["gain_down"] = [int(bool(flag) and code > 0) for flag, code in zip(inp["flags"], inp["codes"])]
                    due["schedule_restart"] = 1
                    memory["steps"] += 1
                    memory["settle"] = unit * one(fields["ovl_settle"])
                if trigger:
                    due["window_restart"] = 1
                    memory["confirm"] = []
            if target[0] == "stay" and phase == 3:
                if memory["search"] is not None:
                    search_moves(memory, fields, now, due)
                elif role == 0 and counted and not inp["timing_acquire"] and \
                        inp["mse"][fields["timing_pair"]] < fields["thresh_timing"] and memory["move_end"] <= now:
                    new_search(memory, fields, now, due)
            if target[0] == "exit":
                memory["search"] = None
                due["window_restart"] = 1
                if following == 2 and role == 1:
                    due["schedule_restart"] = 1
                if following == 7:
                    due["link_up"] = 1
                if following == 4 and not fields["map_ovr"]:
                    due["search_start"] = 1
                if following == 3:
                    if role == 1:
                        line = memory["far"]
                    else:
                        line = mean_of_windows(memory["gain_windows"])
                    bins = reference_bins(fields, line)
                    due.update(bins=bins, levels=line)
                    memory["bin"] = bins[0]
                    start = 0 if role == 1 else 8
                    entries = [fields["force_class"][pair] if fields["class_force_en"][pair] else start
                               for pair in range(4)]
                    length = cause_load(memory, fields, entries, now, due)
                    memory["move_end"] = now + 16 * 4 + settle_clocks(fields)
                    if role == 1:
                        new_search(memory, fields, now, due, length)
            memory["n"] += 1
            memory["a"] += 1
            if memory["energy"] is not None:
                memory["energy"] = min((1 << 18) - 1, memory["energy"] + 1)
            memory["join"] = memory.get("join_next", memory["join"])
        memory["codes_before"] = list(inp["codes"])

        kind, value = target
        if kind != "idle" and not (kind == "stay" and state == 0) and not (kind == "start" and state == 0):
            memory["link_count"] = min(0xFFFF_FFFF, count_before + 1)
        if kind in ("idle", "fail", "retrain", "gain"):
            memory["search"] = None
        if kind == "idle":
            if state == 7:
                due["link_down"] = 1
            memory.update(state=0, fail=0, settle=0)
        elif kind == "start":
            due.update(preset=1, map_clear=1, window_restart=1,
                       load={"pairs": [0] * 4, "entries": [0] * 4, "bin": memory["bin"]})
            if state == 0:
                memory.update(link_count=0, attempts=0)
            memory.update(state=START, fail=0, role=inp["master"])
        elif kind == "gain":
            memory["attempts"] = min(255, memory["attempts"] + 1)
            memory.update(state=1, a=0, k=0, steps=0, settle=0, energy=None, tx_ready=0)
            memory.update(n=0, counted=False, applied=False, hits=[0] * 4, settle_count=0, loss=0, quiet=0, join=0,
                          join_next=0, echo=None, confirm=None, far=[0, 0, 0, 0], gain_windows=[],
                          settled=0)
        elif kind == "stay" and state == HOLD:
            memory["hold"] += 1
        elif kind in ("fail", "retrain"):
            if state == 7:
                due["link_down"] = 1
            due["startup_fail" if kind == "fail" else "retrain"] = 1
            memory.update(state=HOLD, hold=0, fail=int(kind == "fail"), settle=0)
            if kind == "fail":
                memory["code"] = value
        elif kind == "exit":
            memory.update(state=value, n=0, counted=False, applied=False, hits=[0] * 4, settle_count=0, loss=0,
                          quiet=0, join=0, join_next=0, echo=None, confirm=None)
        record["link_time"] = memory["link_time"]
        record["attempts"] = memory["attempts"]
        record["code"] = memory["code"]
        records.append(record)
    return records


def random_fields(rng):
    fields = sq.seq_fields({offset: reset for offset, (_, reset) in rm.SHADOW.items()})
    fields["timeout"] = {phase: int(rng.integers(0, 7)) for phase in range(1, 7)}
    fields.update(
        attempt=int(rng.integers(0, 40)), gain_settle=int(rng.integers(0, 3)), echo_dwell=int(rng.integers(0, 3)),
        holdoff=int(rng.integers(0, 3)), ovl_settle=int(rng.integers(0, 3)), ovl_persist=int(rng.integers(0, 3)),
        ovl_steps=int(rng.integers(0, 3)), retrain_windows=int(rng.integers(0, 3)),
        data_count=int(rng.integers(0, 4)), map_ovr=int(rng.integers(0, 2)), tx_wait=int(rng.integers(0, 2)),
        presence=int(rng.integers(0, 30)), bin_thresh=sorted(rng.integers(0, 224, 7).tolist(), reverse=True),
        force_bin=int(rng.integers(0, 8)), force_en=int(rng.random() < 0.3), mse_win_log2=int(rng.integers(0, 6)),
        thresh_timing=500, thresh_reference=300, thresh_retrain=800, thresh_signal=400)
    # half of the walks leave the timing phase time for whole phase-class searches
    fields.update(settle=int(rng.integers(0, 3)), timing_pair=int(rng.integers(0, 4)),
                  class_force_en=[int(v) for v in rng.random(4) < 0.25],
                  force_class=[int(v) for v in rng.integers(0, 8, 4)])
    # the slave's four settled gain windows and the master's five far-end windows need longer phases
    fields["timeout"].update({phase: int(rng.choice([0, 3, 25, 40])) for phase in (sq.GAIN, sq.ECHO)})
    if rng.random() < 0.5:
        fields["timeout"][sq.TIMING] = 0
        fields["timeout"].update({phase: int(rng.choice([0, 15, 60])) for phase in (sq.ALIGN, sq.REFERENCE, sq.DECISION)})
        fields["attempt"] = int(rng.integers(300, 600))
    return fields


def random_stream(rng, n, master=None, calm=False):
    enabled = rng.random(n) > (0.0002 if calm else 0.002)
    events = 0.05 if calm else 0.6
    role = int(rng.integers(0, 2)) if master is None else master
    codes = [16, 16, 16, 16]
    locked = 0
    data_rate = 0.6
    # a far end that comes and goes for stretches lifts every level above the echo-only floor
    far = 0
    stream = []
    for clock in range(n):
        if master is None and rng.random() < 0.0005:
            role ^= 1
        if rng.random() < 0.003:
            data_rate = 0.6 - data_rate
        if rng.random() < 0.006:
            codes = list(codes)
            codes[int(rng.integers(0, 4))] = int(rng.integers(0, 3))
        if rng.random() < 0.01:
            locked ^= 1
        if rng.random() < 0.004:
            far = 700 - far
        window_end = clock % 8 == 7
        stream.append({
            "enabled": bool(enabled[clock]), "master": role, "codes": codes,
            "window_end": window_end, "event": bool(rng.random() < events),
            "flags": [int(v) for v in rng.random(4) < 0.4],
            "mse": [int(v) for v in rng.integers(0, 1000 if rng.random() < 0.5 else 320, 4)],
            "sig": [int(v) + far for v in rng.integers(200, 1000, 4)],
            "corr": [int(v) for v in rng.integers(-10, 80, 4)],
            "done": bool(rng.random() < 0.1), "locked": locked, "search_done": bool(rng.random() < 0.02),
            "search_valid": bool(rng.random() < 0.5), "timing_acquire": bool(rng.random() < 0.3),
            "data_hits": [bool(hit) for hit in rng.random(4) < data_rate],
            "retrain": bool(rng.random() < 0.001), "link_fail": bool(rng.random() < 0.002),
        })
    return stream


def walk_drop(fields):
    """Few link_enable drops and overload events where the timing phase has room for whole searches."""
    return fields["timeout"][sq.TIMING] == 0 and fields["attempt"] >= 300


def model_sequencer(fields, unit, stream):
    sequencer = sq.Sequencer(fields, unit)
    records = []
    previous = [16, 16, 16, 16]
    for inp in stream:
        state = {sq.START: START, sq.HOLDOFF: HOLD}.get(sequencer.state, sequencer.state)
        record = {"state": state, "fail": sequencer.fail_flag,
                  "join": sequencer.join if sequencer.running else 0, "settling": int(sequencer.settling),
                  "entries": list(sequencer.entries), "searching": sequencer.searching}
        record["classes"] = sequencer.controls()["adapt_en"] if sequencer.running else 0
        record["timing_freeze"] = sequencer.controls()["timing_freeze"]
        step = dict(inp, previous_codes=previous)
        out = sequencer.clock(step)
        previous = list(inp["codes"])
        record["requests"] = {key: out[key] for key in SEQUENCER_OUTPUTS}
        record["counts"] = (sequencer.failures, sequencer.retrains, sequencer.ovl_min)
        record["link_time"] = sequencer.link_time
        record["attempts"] = sequencer.attempts
        record["code"] = sequencer.fail_code
        records.append(record)
    return records, sequencer


def compare_walk(fields, stream, unit=SMALL_UNIT):
    got, sequencer = model_sequencer(fields, unit, stream)
    expected = reference_sequencer(fields, unit, stream)
    for clock, (mine, theirs) in enumerate(zip(got, expected)):
        assert mine == theirs, f"clock {clock}: model {mine} reference {theirs}"
    return got, sequencer


def visited(records):
    order = [records[0]["state"]]
    for record in records:
        if record["state"] != order[-1]:
            order.append(record["state"])
    return order


WALK_SEEDS = 40


def walk_of(seed):
    rng = np.random.default_rng(100 + seed)
    fields = random_fields(rng)
    stream = random_stream(rng, 8000, master=seed % 2 if seed < 16 else None, calm=walk_drop(fields))
    return fields, stream


@pytest.mark.parametrize("seed", range(WALK_SEEDS))
def test_sequencer_matches_transition_walk(seed):
    fields, stream = walk_of(seed)
    got, _ = compare_walk(fields, stream)
    states = {record["state"] for record in got}
    assert {0, START, 1, HOLD} <= states


def test_random_walks_reach_every_rule():
    # The seeds of the walk above reach every phase, request and load entry, searches that exit and
    # searches that start again, and every failure code but the timeouts of the reference and decision
    # phases, which the directed cases below reach.
    phases, codes, requests, entries = set(), set(), set(), set()
    ends = {"exit": 0, "again": 0}
    for seed in range(WALK_SEEDS):
        fields, stream = walk_of(seed)
        got, _ = model_sequencer(fields, SMALL_UNIT, stream)
        phases |= {record["state"] for record in got}
        codes |= {record["code"] for record in got}
        for clock, record in enumerate(got):
            requests |= {key for key, value in record["requests"].items()
                         if value is not None and value and value != [0, 0, 0, 0]}
            load = record["requests"]["load"]
            if load is not None:
                entries |= {entry for entry, chosen in zip(load["entries"], load["pairs"]) if chosen}
            if clock and got[clock - 1]["searching"] and got[clock - 1]["state"] == sq.TIMING:
                ends["exit"] += record["state"] == sq.ALIGN
                ends["again"] += bool(record["searching"] and load is not None and set(load["entries"]) == {0}
                                      and any(got[clock - 1]["entries"][pair] for pair in range(4)
                                              if load["pairs"][pair]))
    assert set(PHASES) <= phases
    assert {1, 2, 3, 4, 7, 9, 10} <= codes, codes
    assert set(SEQUENCER_OUTPUTS) <= requests, set(SEQUENCER_OUTPUTS) - requests
    assert set(range(9)) <= entries, entries
    assert ends["exit"] > 0 and ends["again"] > 0, ends


# Echo dwell of one unit from about clock 6, so the first level done of windows every 10 clocks is at 20
ECHO_ONLY_END = 30

# Every pair forced and the shortest settle, so a phase-class search of the directed walks lasts about
# 200 clocks.
FAST_SEARCH = {"class_force_en": [1] * 4, "settle": 1}


def walk_stream(n, master, **changes):
    inp = {"enabled": True, "master": master, "codes": [16] * 4, "window_end": False, "event": False,
           "flags": [0] * 4, "mse": [0] * 4, "sig": [999] * 4, "corr": [99] * 4, "done": False, "locked": 1,
           "search_done": False, "search_valid": False, "timing_acquire": False, "data_hits": [True] * 4,
           "retrain": False, "link_fail": False}
    inp.update(changes)
    return [dict(inp) for _ in range(n)]


@pytest.mark.parametrize("master", [1, 0])
def test_sequencer_walks_every_phase(master):
    fields = random_fields(np.random.default_rng(7))
    fields["timeout"] = {phase: 0 for phase in range(1, 7)}
    fields.update(**FAST_SEARCH, attempt=400, gain_settle=1, echo_dwell=1, map_ovr=1, data_count=2, tx_wait=0, force_en=0)
    stream = walk_stream(700, master)
    for clock, inp in enumerate(stream):
        inp["done"] = clock % 10 == 0
        # the master's echo-only level through its first level done, then the far end
        if master and clock < ECHO_ONLY_END:
            inp["sig"] = [200] * 4
    got, _ = compare_walk(fields, stream)
    assert visited(got) == [0, START] + ORDER[master]


@pytest.mark.parametrize("master", [1, 0])
def test_decision_exit_needs_coded_data_on_every_pair(master):
    # three pairs full of five-level decisions and one pair without: the decision phase never ends
    fields = random_fields(np.random.default_rng(7))
    fields["timeout"] = {phase: 0 for phase in range(1, 7)}
    fields.update(**FAST_SEARCH, attempt=400, gain_settle=1, echo_dwell=1, map_ovr=1, data_count=20, tx_wait=0, force_en=0)
    stream = walk_stream(1000, master, data_hits=[True, True, False, True])
    for clock, inp in enumerate(stream):
        inp["done"] = clock % 10 == 0
        if master and clock < ECHO_ONLY_END:
            inp["sig"] = [200] * 4
    got, _ = compare_walk(fields, stream)
    assert visited(got)[-1] == 6
    decision = [clock for clock, record in enumerate(got) if record["state"] == 6]
    assert len(decision) > 3 * 64

    # twenty hits on every pair within one window of 64 clocks end it
    for inp in stream[decision[0] + 130:]:
        inp["data_hits"] = [True] * 4
    got, _ = compare_walk(fields, stream)
    first = [clock for clock, record in enumerate(got) if record["state"] == 7][0]
    window_start = decision[0] + 128
    assert first == window_start + 2 + 20, (first, window_start)


@pytest.mark.parametrize("master", [1, 0])
@pytest.mark.parametrize("windows", [0, 1, 3])
def test_trellis_loses_the_far_end_without_coded_data(master, windows):
    fields = random_fields(np.random.default_rng(7))
    fields["timeout"] = {phase: 0 for phase in range(1, 7)}
    fields.update(**FAST_SEARCH, attempt=400, gain_settle=1, echo_dwell=1, map_ovr=1, data_count=8, tx_wait=0, force_en=0,
                  retrain_windows=windows, holdoff=40)
    needed = 32 * one(windows) * 64
    stream = walk_stream(needed + 1200, master)
    for clock, inp in enumerate(stream):
        inp["done"] = clock % 10 == 0
        if master and clock < ECHO_ONLY_END:
            inp["sig"] = [200] * 4
    got, _ = compare_walk(fields, stream)
    trellis = [clock for clock, record in enumerate(got) if record["state"] == 7][0]

    # seven hits a window on one pair are short of the count, the signal level stays up
    stop = trellis + 100
    for inp in stream[stop:]:
        inp["data_hits"] = [True, True, True, False]
    for clock in range(stop, len(stream), 64):
        for inp in stream[clock:clock + 7]:
            inp["data_hits"] = [True] * 4
    got, _ = compare_walk(fields, stream)
    failed = [clock for clock, record in enumerate(got) if record["requests"]["startup_fail"]][0]
    assert got[failed]["code"] == 10
    # the window of the stop is still coded, every later one counts
    first_quiet_end = trellis + 64 * ((stop - trellis) // 64 + 1) + 63
    assert failed == first_quiet_end + 64 * (32 * one(windows) - 1) + 1
    assert got[failed - 1]["state"] == 7 and got[failed]["state"] == HOLD
    assert got[failed]["requests"]["link_down"] == 1


def quiet_stream(n, master=0):
    return walk_stream(n, master, mse=[9999] * 4, sig=[0] * 4, corr=[0] * 4, locked=0, data_hits=[False] * 4)


def test_timeout_at_exactly_t_units():
    # gain settles never (codes change), so the gain timeout of 2 units fails at n = 2U - 1
    fields = random_fields(np.random.default_rng(1))
    fields["timeout"] = {phase: 2 for phase in range(1, 7)}
    fields.update(attempt=100, holdoff=1)
    stream = quiet_stream(200)
    for clock, inp in enumerate(stream):
        inp["codes"] = [clock % 2] * 4
    got, sequencer = compare_walk(fields, stream)
    assert [record["state"] for record in got[:3]] == [0, START, sq.GAIN]
    assert got[1]["requests"]["preset"] == 1 and got[1]["requests"]["window_restart"] == 1
    gain = [clock for clock, record in enumerate(got) if record["state"] == sq.GAIN]
    first = gain[0]
    assert gain[:2 * SMALL_UNIT] == list(range(first, first + 2 * SMALL_UNIT))
    failed = first + 2 * SMALL_UNIT
    assert got[failed]["state"] == HOLD and got[failed]["fail"] == 1
    # the failure event is raised in the first hold-off clock and counted at its end edge
    assert got[failed]["requests"]["startup_fail"] == 1 and got[failed]["counts"][0] == 1
    assert got[failed - 1]["requests"]["startup_fail"] == 0
    assert sequencer.fail_code == sq.GAIN
    # hold-off of one unit, then the start clock with the preset, then gain
    assert all(got[failed + index]["state"] == HOLD for index in range(SMALL_UNIT))
    assert got[failed + SMALL_UNIT]["state"] == START and got[failed + SMALL_UNIT]["requests"]["preset"] == 1
    assert got[failed + SMALL_UNIT + 1]["state"] == sq.GAIN


def test_attempt_limit_wins_over_phase_timeout():
    fields = random_fields(np.random.default_rng(2))
    fields["timeout"] = {phase: 3 for phase in range(1, 7)}
    fields.update(attempt=3, holdoff=1)
    stream = quiet_stream(100)
    for clock, inp in enumerate(stream):
        inp["codes"] = [clock % 2] * 4
    compare_walk(fields, stream)
    _, sequencer = model_sequencer(fields, SMALL_UNIT, stream[:2 + 3 * SMALL_UNIT])
    assert sequencer.state == sq.HOLDOFF and sequencer.fail_code == sq.FAIL_ATTEMPT


def test_attempt_limit_zero_acts_as_one():
    fields = random_fields(np.random.default_rng(3))
    fields["timeout"] = {phase: 0 for phase in range(1, 7)}
    fields.update(attempt=0, holdoff=1)
    stream = quiet_stream(40)
    for clock, inp in enumerate(stream):
        inp["codes"] = [clock % 2] * 4
    got, sequencer = compare_walk(fields, stream)
    assert [record["state"] for record in got[:3 + SMALL_UNIT]] == [0, START] + [sq.GAIN] * SMALL_UNIT + [HOLD]
    assert sequencer.fail_code == sq.FAIL_ATTEMPT


def test_overload_steps_then_failure():
    # master in the echo phase: two gain steps allowed, the third persistence fails with code 9
    fields = random_fields(np.random.default_rng(4))
    fields["timeout"] = {phase: 0 for phase in range(1, 7)}
    fields.update(attempt=1000, gain_settle=1, ovl_persist=2, ovl_steps=2, ovl_settle=1, holdoff=3)
    stream = quiet_stream(300, master=1)
    for clock, inp in enumerate(stream):
        inp.update(window_end=clock % 2 == 1, event=True, flags=[1, 0, 0, 1], codes=[5, 16, 16, 5])
    got, _ = compare_walk(fields, stream)
    failed = next(clock for clock, record in enumerate(got) if record["state"] == HOLD)
    downs = [clock for clock, record in enumerate(got[:failed]) if any(record["requests"]["gain_down"])]
    assert len(downs) == 2 and got[downs[0]]["requests"]["gain_down"] == [1, 0, 0, 1]
    assert got[downs[0]]["requests"]["schedule_restart"] == 1
    # the request is raised one clock after its window end, in the first clock of the settle interval
    assert stream[downs[0] - 1]["window_end"] and all(got[downs[0] + index]["settling"] for index in range(SMALL_UNIT))
    assert not got[downs[0] + SMALL_UNIT]["settling"]
    assert downs[1] - downs[0] == SMALL_UNIT + 4
    assert failed - downs[1] == SMALL_UNIT + 4
    _, sequencer = model_sequencer(fields, SMALL_UNIT, stream[:failed])
    assert sequencer.fail_code == sq.FAIL_STEPS


def test_overload_at_gain_floor_is_an_event():
    # a flagged pair at code 0 raises the minimum-gain event one clock later and fails nothing
    fields = random_fields(np.random.default_rng(5))
    fields["timeout"] = {phase: 0 for phase in range(1, 7)}
    fields.update(attempt=1000, gain_settle=1, ovl_persist=1, ovl_steps=5, holdoff=3)
    stream = quiet_stream(40, master=1)
    for clock, inp in enumerate(stream):
        inp.update(window_end=clock in (20, 30), event=True, flags=[0, 1, 0, 0], codes=[0, 0, 16, 16])
    got, sequencer = compare_walk(fields, stream)
    assert all(record["state"] == sq.ECHO for record in got[20:40])
    assert [clock for clock, record in enumerate(got) if record["requests"]["ovl_min"]] == [21, 31]
    assert sequencer.ovl_min == 2 and sequencer.failures == 0
    assert not any(any(record["requests"]["gain_down"]) for record in got)


def test_minimum_gain_event_and_step_failure_together():
    fields = random_fields(np.random.default_rng(5))
    fields["timeout"] = {phase: 0 for phase in range(1, 7)}
    fields.update(attempt=1000, gain_settle=1, ovl_persist=1, ovl_steps=0, holdoff=3)
    stream = quiet_stream(24, master=1)
    for clock, inp in enumerate(stream):
        inp.update(window_end=clock == 20, event=True, flags=[1, 1, 0, 0], codes=[0, 3, 16, 16])
    got, sequencer = compare_walk(fields, stream)
    assert got[21]["state"] == HOLD and got[21]["requests"]["ovl_min"] == 1
    assert got[21]["requests"]["startup_fail"] == 1 and sequencer.fail_code == sq.FAIL_STEPS


def test_master_change_and_link_enable_return_to_idle():
    fields = random_fields(np.random.default_rng(6))
    fields["timeout"] = {phase: 0 for phase in range(1, 7)}
    fields.update(attempt=1000)
    stream = quiet_stream(30, master=1)
    stream[10]["master"] = 0
    stream[20]["enabled"] = False
    got, _ = compare_walk(fields, stream)
    states = [record["state"] for record in got]
    assert states[10] in PHASES and states[11] == 0 and states[12] == START and states[13] == sq.GAIN
    assert states[21] == 0
    # master differs in clock 11 too, but idle starts a new attempt with it
    assert got[12]["requests"]["preset"] == 1


def test_controls_of_each_phase():
    # (mode, classes, agc_en, dc_en, five) of the phase table
    table = {
        (sq.GAIN, 1): (0, 0, 1, 0, 0), (sq.ECHO, 1): (0, 0b01100, 0, 1, 0), (sq.TIMING, 1): (2, 0, 0, 1, 0),
        (sq.TIMING, 0): (2, 0, 0, 1, 0), (sq.ALIGN, 0): (2, 0, 0, 1, 0), (sq.ALIGN, 1): (2, 0, 0, 1, 0),
        (sq.REFERENCE, 0): (1, 0b10011, 0, 1, 0), (sq.REFERENCE, 1): (1, 0b11111, 0, 1, 0),
        (sq.ECHO, 0): (1, 0b01100, 0, 1, 0), (sq.DECISION, 0): (2, 0b11111, 0, 1, 1),
        (sq.DECISION, 1): (2, 0b11111, 0, 1, 1), (sq.TRELLIS, 1): (2, 0b11111, 0, 1, 1),
    }
    for (phase, master), expected in table.items():
        ctl = sq.controls(phase, master, False)
        assert (ctl["mode"], ctl["adapt_en"], ctl["agc_en"], ctl["dc_en"], ctl["five_level"]) == expected
    assert sq.controls(sq.TIMING, 1, False, searching=1)["dc_en"] == 0
    assert sq.controls(sq.TIMING, 0, False, searching=1)["dc_en"] == 0
    assert sq.controls(sq.ECHO, 0, False, 1)["adapt_en"] == 0b11111
    assert sq.controls(sq.ECHO, 1, False, 1)["adapt_en"] == 0b01100
    assert sq.controls(sq.ECHO, 0, False)["flywheel"] == 1 and sq.controls(sq.ECHO, 1, False)["flywheel"] == 0
    assert sq.controls(sq.TRELLIS, 0, False)["data_mode"] == 1
    assert sq.controls(sq.TRELLIS, 0, True)["data_mode"] == 0
    assert sq.controls(sq.TIMING, 0, False)["timing_hold"] == 1
    assert sq.controls(sq.TIMING, 1, False)["timing_hold"] == 0
    assert "precursor_hold" not in sq.controls(sq.TIMING, 0, False)
    assert sq.controls(sq.GAIN, 0, False)["timing_en"] == 0 and sq.controls(sq.ECHO, 0, False)["timing_en"] == 1
    assert sq.controls(sq.DECISION, 1, False)["loc_ok"] == 1
    assert sq.controls(sq.REFERENCE, 1, False)["loc_ok"] == 0
    assert sq.controls(sq.START, 1, False)["run"] == 0 and sq.controls(sq.HOLDOFF, 1, False)["run"] == 0


# -----------------------------------------------------------------------------
# Far end, transmit wait, join and bins
# -----------------------------------------------------------------------------
def directed_fields(**changes):
    fields = random_fields(np.random.default_rng(9))
    fields["timeout"] = {phase: 0 for phase in range(1, 7)}
    fields.update(**FAST_SEARCH, attempt=1000, gain_settle=1, echo_dwell=2, holdoff=1, map_ovr=1,
                  retrain_windows=2, tx_wait=0, force_en=0, data_count=2)
    fields.update(changes)
    return fields


def far_end_stream(n, master, **changes):
    """Windows every 8 clocks, and on a master an echo-only level of 200 before the far end starts at 30."""
    stream = walk_stream(n, master, **changes)
    for clock, inp in enumerate(stream):
        inp["done"] = clock % 8 == 0
        if master and clock < 30:
            inp["sig"] = [200] * 4
    return stream


def phase_clocks(records, phase):
    return [clock for clock, record in enumerate(records) if record["state"] == phase]


@pytest.mark.parametrize("phase,master,quiet", [(sq.TIMING, 0, {"sig": [100] * 4}),
                                                (sq.REFERENCE, 1, {"corr": [3] * 4}),
                                                (sq.ECHO, 0, {"corr": [3] * 4}),
                                                (sq.DECISION, 1, {"sig": [100] * 4})])
def test_far_end_loss_fails_with_code_10(phase, master, quiet):
    # the far end leaves once the phase is reached; two absent windows in a row fail with code 10
    fields = directed_fields(thresh_reference=300, presence=24)
    stream = far_end_stream(600, master, data_hits=[False] * 4, mse=[100] * 4)
    reached = phase_clocks(model_sequencer(fields, SMALL_UNIT, stream)[0], phase)
    assert reached, f"phase {phase} not reached"
    for inp in stream[reached[0]:]:
        inp.update(quiet, mse=[400] * 4)
    got, sequencer = compare_walk(fields, stream)
    dones = [clock for clock in range(reached[0] + 2, 600) if stream[clock]["done"]]
    assert got[dones[1]]["state"] == phase and got[dones[1] + 1]["state"] == HOLD
    assert sequencer.fail_code == sq.FAIL_FAR_END


def test_master_echo_waits_without_a_loss_check():
    fields = directed_fields()
    stream = walk_stream(300, 1, sig=[500] * 4, data_hits=[False] * 4)
    for clock, inp in enumerate(stream):
        inp["done"] = clock % 8 == 0
    got, _ = compare_walk(fields, stream)
    assert visited(got) == [0, START, sq.GAIN, sq.ECHO]


def echo_stream(n, sig=300, codes=(16, 16, 16, 16), period=8):
    """A master with windows every period clocks and an echo-only level of sig."""
    stream = walk_stream(n, 1, sig=[sig] * 4, data_hits=[False] * 4, codes=list(codes))
    for clock, inp in enumerate(stream):
        inp["done"] = clock % period == 0
    return stream


def level_dones(fields, stream):
    """Clocks of the master's dones after the dwell, where the echo-only level is read."""
    echo = phase_clocks(model_sequencer(fields, SMALL_UNIT, stream)[0], sq.ECHO)[0]
    dwell = SMALL_UNIT * one(fields["echo_dwell"])
    return echo, [clock for clock in range(echo + dwell + 1, len(stream)) if stream[clock]["done"]]


def echo_restarts(got, echo, end):
    """Clocks of the far-end triggers, one before their window restart."""
    return [clock - 1 for clock in range(echo + 1, end) if got[clock]["requests"]["window_restart"]
            and got[clock]["state"] == sq.ECHO and got[clock - 1]["state"] == sq.ECHO]


def test_master_echo_trigger_confirm_and_bins():
    # echo-only level 300 in the first level window, then the far end adds 600 to 750: the second
    # level done triggers, the four dones after it confirm and their mean line level picks the bin
    thresholds = [200, 150, 120, 100, 80, 60, 40]
    fields = directed_fields(thresh_signal=400, bin_thresh=thresholds)
    stream = echo_stream(400, codes=[10, 11, 12, 13])
    echo, dones = level_dones(fields, stream)
    far = [600, 650, 700, 750]
    for clock in range(dones[0] + 1, 400):
        stream[clock]["sig"] = [300 + value for value in far]
    got, _ = compare_walk(fields, stream)
    assert echo_restarts(got, echo, 400) == [dones[1]]
    assert all(got[clock]["state"] == sq.ECHO for clock in range(echo, dones[5] + 1))
    assert got[dones[5] + 1]["state"] == sq.TIMING
    load = got[dones[5] + 1]["requests"]
    assert load["load"] == {"pairs": [1] * 4, "entries": fields["force_class"], "bin": load["bins"][0]}
    levels = [qdb_reference(value) + 32 - code for value, code in zip(far, [10, 11, 12, 13])]
    assert load["levels"] == levels
    second = sorted(levels)[1]
    assert load["bins"] == [sum(second < threshold for threshold in thresholds)] * 4


def test_master_cancellers_freeze_in_the_clock_after_the_trigger():
    # echo and NEXT train from the first echo clock through the trigger clock and hold from the next
    # clock through the confirm, timing and align phases; all five train again in the reference phase
    fields = directed_fields(thresh_signal=400)
    stream = echo_stream(600)
    echo, dones = level_dones(fields, stream)
    for clock in range(dones[0] + 1, 600):
        stream[clock]["sig"] = [900] * 4
    got, _ = compare_walk(fields, stream)
    trigger = dones[1]
    assert echo_restarts(got, echo, 600) == [trigger]
    assert all(got[clock]["classes"] == sq.CLASSES_CANCEL for clock in range(echo, trigger + 1))
    timing = phase_clocks(got, sq.TIMING)
    reference = phase_clocks(got, sq.REFERENCE)
    assert all(got[clock]["classes"] == 0 for clock in range(trigger + 1, reference[0]))
    assert got[timing[0] - 1]["state"] == sq.ECHO and got[reference[0]]["classes"] == sq.CLASSES_ALL
    assert got[reference[0] - 1]["state"] == sq.ALIGN


def test_one_bin_from_the_second_lowest_level():
    # one pair reads far above the others, so the bin follows the second lowest; ties count separately
    thresholds = [200, 150, 120, 100, 80, 60, 40]
    fields = directed_fields(thresh_signal=400, bin_thresh=thresholds)
    cases = [([9000, 300, 2000, 250], [4, 4, 4, 4]), ([300, 300, 9000, 9000], [2, 2, 2, 2]),
             ([40, 30, 900, 20], [10, 0, 16, 8]), ([65535, 1, 1, 65535], [0, 31, 31, 0])]
    for values, codes in cases:
        line = [qdb_reference(value) + 32 - code for value, code in zip(values, codes)]
        for role in (0, 1):
            raised = {}
            sequencer = sq.Sequencer(fields, SMALL_UNIT)
            sequencer.levels_source = list(line)
            sequencer.gain_windows = [list(line)] * 4
            sequencer._choose_bins(role, codes, raised)
            assert raised["levels"] == line
            second = sorted(line)[1]
            assert raised["bins"] == [sum(second < threshold for threshold in thresholds)] * 4
    forced = directed_fields(bin_thresh=thresholds, force_en=1, force_bin=5)
    raised = {}
    sequencer = sq.Sequencer(forced, SMALL_UNIT)
    sequencer.gain_windows = [[100] * 4] * 4
    sequencer._choose_bins(0, [0] * 4, raised)
    assert raised["bins"] == [5] * 4


def test_master_echo_confirm_fails_and_waits_again():
    # the far end shows for the trigger and one confirm window, then a window without it sends the
    # phase back to waiting, where the cancellers train again; that done is no level done, so the
    # echo-only level stays 300 and the far end's return triggers again
    fields = directed_fields(thresh_signal=400)
    stream = echo_stream(500)
    echo, dones = level_dones(fields, stream)
    for clock in range(dones[0] + 1, dones[2] + 1):
        stream[clock]["sig"] = [900] * 4
    for clock in range(dones[2] + 1, dones[3] + 1):
        stream[clock]["sig"] = [250, 900, 900, 900]
    for clock in range(dones[3] + 1, 500):
        stream[clock]["sig"] = [700] * 4
    got, _ = compare_walk(fields, stream)
    # trigger at dones[1], confirm at dones[2], failure at dones[3]; the echo-only level 300 makes
    # dones[4] a trigger (700 - 300 >= 400), confirmed at dones[5] to dones[8]
    assert echo_restarts(got, echo, 500) == [dones[1], dones[4]]
    assert all(got[clock]["classes"] == 0 for clock in range(dones[1] + 1, dones[3] + 1))
    assert all(got[clock]["classes"] == sq.CLASSES_CANCEL for clock in range(dones[3] + 1, dones[4] + 1))
    assert all(got[clock]["classes"] == 0 for clock in range(dones[4] + 1, dones[8] + 1))
    assert got[dones[8]]["state"] == sq.ECHO and got[dones[8] + 1]["state"] == sq.TIMING
    assert got[dones[8] + 1]["requests"]["levels"] == [qdb_reference(400) + 32 - 16] * 4


def test_master_needs_a_level_window_before_the_trigger():
    # the far end already fills the first level window, so it sets the echo-only level itself and
    # no later window triggers: the phase times out with code 2
    fields = directed_fields(thresh_signal=400)
    fields["timeout"][sq.ECHO] = 30
    stream = echo_stream(300)
    echo, dones = level_dones(fields, stream)
    for clock in range(dones[0] - 7, 300):
        stream[clock]["sig"] = [900] * 4
    got, sequencer = compare_walk(fields, stream)
    assert echo_restarts(got, echo, 300) == []
    assert got[echo + 30 * SMALL_UNIT]["state"] == HOLD and sequencer.fail_code == sq.ECHO


def level_of_code(code):
    """The smallest mean square whose level code is code."""
    return next(value for value in range(1, 65536) if qdb_reference(value) >= code)


# line-level offsets of four windows within the spread of one window (5 codes low to 3 high), whose
# mean is one code low while the last window alone reads 5 low
WINDOW_OFFSETS = (3, -1, 0, -5)
SPREAD_THRESHOLDS = [204, 198, 192, 186, 180, 174, 168]
SPREAD_LEVEL = 183


@pytest.mark.parametrize("master", [1, 0])
def test_bin_from_the_mean_of_four_windows(master):
    fields = directed_fields(thresh_signal=400, bin_thresh=SPREAD_THRESHOLDS, mse_win_log2=4)
    codes = [6, 6, 6, 6]
    windows = [[level_of_code(SPREAD_LEVEL + offset - 32 + code) for code in codes] for offset in WINDOW_OFFSETS]
    stream = walk_stream(600, master, sig=[300] * 4, data_hits=[False] * 4, codes=codes)
    for clock, inp in enumerate(stream):
        inp["done"] = clock % 16 == 0
    if master:
        echo, dones = level_dones(fields, stream)
        window_dones = dones[2:6]
        for clock in range(dones[0] + 1, 600):
            stream[clock]["sig"] = [300 + windows[0][pair] for pair in range(4)]
        for done, levels in zip(window_dones, windows):
            for clock in range(done - 15, done + 1):
                stream[clock]["sig"] = [300 + value for value in levels]
    else:
        gain = phase_clocks(model_sequencer(fields, SMALL_UNIT, stream)[0], sq.GAIN)
        dones = [clock for clock in gain if stream[clock]["done"] and clock - gain[0] >= 16]
        window_dones = dones[:4]
        stream[gain[0] + 2]["done"] = True
        stream[gain[0] + 2]["sig"] = [999] * 4
        for done, levels in zip(window_dones, windows):
            stream[done]["sig"] = list(levels)
    got, _ = compare_walk(fields, stream)
    move = window_dones[-1]
    assert got[move]["state"] == (sq.ECHO if master else sq.GAIN) and got[move + 1]["state"] == sq.TIMING
    raised = got[move + 1]["requests"]
    assert raised["levels"] == [SPREAD_LEVEL - 1] * 4
    bin_of = [sum(level < threshold for threshold in SPREAD_THRESHOLDS) for level in (SPREAD_LEVEL,
              SPREAD_LEVEL - 1, SPREAD_LEVEL + WINDOW_OFFSETS[-1])]
    assert bin_of[0] == bin_of[1] != bin_of[2]
    assert raised["bins"] == [bin_of[0]] * 4


def test_slave_reads_four_settled_gain_windows():
    # a code change in the middle of the gain phase: the dones before it and the first done after it,
    # whose window started before it, are not settled; the exit waits for four settled dones although the
    # settle time has passed, and the levels come from those four windows at the codes of the move
    fields = directed_fields(mse_win_log2=4, gain_settle=2)
    stream = walk_stream(400, 0, sig=[5000] * 4, data_hits=[False] * 4, codes=[6] * 4)
    gain = phase_clocks(model_sequencer(fields, SMALL_UNIT, stream)[0], sq.GAIN)[0]
    change = gain + 44
    for clock, inp in enumerate(stream):
        inp["done"] = (clock - gain - 8) % 16 == 0 and clock > gain
        inp["codes"] = [6] * 4 if clock < change else [9, 6, 6, 6]
    dones = [clock for clock in range(change, 400) if stream[clock]["done"]]
    values = [[1000 + 200 * index + 10 * pair for pair in range(4)] for index in range(6)]
    for done, value in zip(dones, values):
        stream[done]["sig"] = value
    got, _ = compare_walk(fields, stream)
    # dones[0] is 12 clocks after the change, so its window is not settled; dones[1] to dones[4] are
    assert got[dones[4]]["state"] == sq.GAIN and got[dones[4] + 1]["state"] == sq.TIMING
    assert dones[4] - change > 2 * SMALL_UNIT
    expected = [sum(qdb_reference(values[index][pair]) + 32 - [9, 6, 6, 6][pair] for index in range(1, 5)) // 4
                for pair in range(4)]
    assert got[dones[4] + 1]["requests"]["levels"] == expected


# -----------------------------------------------------------------------------
# Master's echo phase with a converging canceller, far end at 160 m
# -----------------------------------------------------------------------------
# The echo residual falls by 1/24 of its excess over the floor in every clock in which the sequencer
# enables the cancellers, so it is still falling after the dwell. Windows are 16 clocks and the dwell
# 16 units of 4 clocks (64 clocks).
RESIDUAL_START = 40000
RESIDUAL_FLOOR = 300
RESIDUAL_RATE  = 24
LONG_WINDOW    = 16
LONG_DWELL     = 16


@pytest.fixture(scope="module")
def far_level_160m():
    sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1] / "model"))
    import jj_preset_gen as preset
    detail = preset.level_detail(160, "master", code=0, logical_pair=1)
    return detail["level"], preset.acceptable_bins(160, "master", code=0), \
        [int(value) for value in sq.preset_tables("reach")["thresh"]]


def closed_echo_loop(fields, far_level, far_start, n):
    """Clock-by-clock master with the converging canceller; returns the recorded inputs."""
    sequencer = sq.Sequencer(fields, SMALL_UNIT)
    estimator = sq.Estimator(fields["mse_win_log2"])
    excess = float(RESIDUAL_START)
    previous = [0] * 4
    stream = []
    for clock in range(n):
        inp = {"enabled": True, "master": 1, "codes": [0] * 4, "window_end": False, "event": False,
               "flags": [0] * 4, "mse": list(estimator.mse), "sig": list(estimator.sig), "corr": [0] * 4,
               "done": bool(estimator.done), "locked": 0, "search_done": False, "search_valid": False,
               "timing_acquire": False, "data_hits": [False] * 4, "retrain": False, "link_fail": False}
        stream.append(inp)
        training = sequencer.running and sequencer.controls()["adapt_en"] & sq.CLASSES_CANCEL
        running = sequencer.running
        out = sequencer.clock(dict(inp, previous_codes=previous))
        previous = [0] * 4
        far = far_level if clock >= far_start else 0
        word = int(round((RESIDUAL_FLOOR + excess + far) ** 0.5))
        estimator.clock(running, out["window_restart"], [0] * 4, [word] * 4)
        if training:
            excess -= excess / RESIDUAL_RATE
    return stream


@pytest.mark.parametrize("seed", range(8))
def test_lowest_echo_level_finds_the_far_end_at_160m(seed, far_level_160m):
    far_level, accepted, thresholds = far_level_160m
    fields = directed_fields(mse_win_log2=4, echo_dwell=LONG_DWELL, thresh_signal=1638, bin_thresh=thresholds)
    fields["timeout"][sq.ECHO] = 200
    rng = np.random.default_rng(500 + seed)
    # the far end starts in a random clock of the second to fourth window after the dwell
    echo = 2 + SMALL_UNIT
    dwell = LONG_DWELL * SMALL_UNIT
    far_start = echo + dwell + LONG_WINDOW * int(rng.integers(2, 5)) + int(rng.integers(0, LONG_WINDOW))
    stream = closed_echo_loop(fields, far_level, far_start, 800)
    got, sequencer = compare_walk(fields, stream)
    assert got[echo]["state"] == sq.ECHO and got[echo - 1]["state"] == sq.GAIN
    timing = phase_clocks(got, sq.TIMING)
    assert timing and sequencer.failures == 0, f"far end from clock {far_start}: no exit to timing"
    move = timing[0] - 1
    assert got[move + 1]["requests"]["bins"][0] in accepted
    assert all(level <= qdb_reference(far_level) + 32 for level in got[move + 1]["requests"]["levels"])

    # the last dwell window's level, the rule before the lowest level, never lets the far end through
    dones = [clock for clock in range(echo, move + 1) if stream[clock]["done"]]
    last_dwell = max(clock for clock in dones if clock - echo <= dwell)
    old_echo = stream[last_dwell]["sig"]
    assert not any(all(value - level >= 1638 for value, level in zip(stream[clock]["sig"], old_echo))
                   for clock in dones if clock > last_dwell)


# a transmit wait that outlasts the timing phase with its search
WAIT_UNITS = 80


def test_slave_waits_before_transmitting():
    # the reference phase of a slave holds its exit until tx_wait units after the first far-end energy
    fields = directed_fields(tx_wait=WAIT_UNITS)
    stream = walk_stream(1400, 0, data_hits=[False] * 4, mse=[100] * 4)
    for clock, inp in enumerate(stream):
        inp["done"] = clock % 8 == 0
    got, sequencer = compare_walk(fields, stream)
    first_energy = next(clock for clock in range(1400) if got[clock]["state"] in PHASES and stream[clock]["done"])
    reference = phase_clocks(got, sq.REFERENCE)
    assert reference[-1] == first_energy + WAIT_UNITS * SMALL_UNIT
    assert sq.Sequencer(fields, SMALL_UNIT).tx_ready == 0
    assert got[reference[-1] + 1]["state"] == sq.ECHO


def test_slave_wait_restarts_after_a_silent_window():
    # one window without the far end in the reference phase restarts the wait from the next onset
    fields = directed_fields(tx_wait=WAIT_UNITS)
    stream = walk_stream(1400, 0, data_hit=False, mse=[100] * 4)
    for clock, inp in enumerate(stream):
        inp["done"] = clock % 8 == 0
    steady, _ = compare_walk(fields, stream)
    entry = phase_clocks(steady, sq.REFERENCE)[0]
    silent = next(clock for clock in range(entry + 2, 1400) if stream[clock]["done"])
    stream[silent]["sig"] = [999, 999, 100, 999]
    got, _ = compare_walk(fields, stream)
    reference = phase_clocks(got, sq.REFERENCE)
    assert reference[-1] == silent + 8 + WAIT_UNITS * SMALL_UNIT
    assert reference[-1] > phase_clocks(steady, sq.REFERENCE)[-1]
    assert got[reference[-1] + 1]["state"] == sq.ECHO


def test_slave_echo_joins_then_exits():
    fields = directed_fields(thresh_timing=500, thresh_reference=300)
    stream = walk_stream(800, 0, data_hits=[False] * 4, mse=[400] * 4)
    for clock, inp in enumerate(stream):
        inp["done"] = clock % 8 == 0
        inp["mse"] = [100] * 4
    echo = phase_clocks(model_sequencer(fields, SMALL_UNIT, stream)[0], sq.ECHO)[0]
    dones = [clock for clock in range(echo + 2, 800) if stream[clock]["done"]]
    first_low = next(clock for clock in dones if clock >= echo + 30)
    for clock in range(echo, 800):
        stream[clock]["mse"] = [400] * 4 if clock < first_low else [100] * 4
    got, _ = compare_walk(fields, stream)
    assert not any(got[clock]["join"] for clock in range(echo, dones[0] + 1))
    assert got[dones[0] + 1]["join"] == 1
    exit_clock = phase_clocks(got, sq.ECHO)[-1]
    assert exit_clock >= echo + 2 * SMALL_UNIT - 1 and got[exit_clock + 1]["state"] == sq.DECISION
    assert exit_clock == max(first_low, echo + 2 * SMALL_UNIT - 1)


def test_timing_freeze_until_the_join():
    # slave: 1 from the first echo clock through the clock whose done raises the join, 0 everywhere else
    fields = directed_fields(thresh_timing=500, thresh_reference=300)
    stream = walk_stream(800, 0, data_hits=[False] * 4, mse=[100] * 4)
    for clock, inp in enumerate(stream):
        inp["done"] = clock % 8 == 0
    echo = phase_clocks(model_sequencer(fields, SMALL_UNIT, stream)[0], sq.ECHO)[0]
    # mse above the join threshold, then between the two thresholds, then below the exit threshold
    join_done = next(clock for clock in range(echo + 20, 800) if stream[clock]["done"])
    first_low = next(clock for clock in range(echo + 60, 800) if stream[clock]["done"])
    for clock in range(echo, 800):
        stream[clock]["mse"] = [600] * 4 if clock < join_done else [400] * 4 if clock < first_low else [100] * 4
    got, _ = compare_walk(fields, stream)
    echo_clocks = phase_clocks(got, sq.ECHO)
    joined = next(clock for clock in echo_clocks if got[clock]["join"])
    assert joined == join_done + 1 and echo_clocks[-1] > joined + 30
    expected = [int(record["state"] == sq.ECHO and clock < joined) for clock, record in enumerate(got)]
    assert [record["timing_freeze"] for record in got] == expected
    assert sum(expected) == joined - echo
    assert got[-1]["state"] in (sq.DECISION, sq.TRELLIS)

    # master: its echo phase waits, triggers and confirms with the control at 0
    fields = random_fields(np.random.default_rng(7))
    fields["timeout"] = {phase: 0 for phase in range(1, 7)}
    fields.update(**FAST_SEARCH, attempt=400, gain_settle=1, echo_dwell=1, map_ovr=1, data_count=2, tx_wait=0,
                  force_en=0)
    stream = walk_stream(700, 1)
    for clock, inp in enumerate(stream):
        inp["done"] = clock % 10 == 0
        if clock < ECHO_ONLY_END:
            inp["sig"] = [200] * 4
    got, _ = compare_walk(fields, stream)
    assert visited(got) == [0, START] + ORDER[1]
    assert not any(record["timing_freeze"] for record in got)

    # idle, start and hold-off clocks, and the controls of every phase of a master or a joined slave
    for phase in (sq.IDLE, sq.START, sq.HOLDOFF):
        assert sq.controls(phase, 0, False)["timing_freeze"] == 0
    for phase in sq.ORDER_MASTER:
        assert sq.controls(phase, 1, False)["timing_freeze"] == 0
        assert sq.controls(phase, 0, False, 1)["timing_freeze"] == 0
        assert sq.controls(phase, 0, False, 0)["timing_freeze"] == int(phase == sq.ECHO)


def test_requests_one_clock_after_their_cause():
    fields = directed_fields(map_ovr=0)
    stream = far_end_stream(300, 0, data_hits=[False] * 4)
    got, _ = compare_walk(fields, stream)
    timing = phase_clocks(got, sq.TIMING)
    assert got[timing[0]]["requests"]["load"] is not None and got[timing[0]]["requests"]["window_restart"] == 1
    align = phase_clocks(got, sq.ALIGN)
    assert got[align[0]]["requests"]["search_start"] == 1
    assert sum(record["requests"]["search_start"] for record in got) == 1


def test_link_time_and_attempts():
    fields = directed_fields(retrain_windows=1)
    stream = far_end_stream(300, 1)
    got, sequencer = compare_walk(fields, stream)
    trellis = phase_clocks(got, sq.TRELLIS)[0]
    assert sequencer.link_time == trellis - 1 and sequencer.attempts == 1


def test_level_code_table():
    for value in list(range(0, 300)) + [1000, 1638, 4096, 40000, 65535]:
        assert sq.qdb(value) == qdb_reference(value), value
    assert sq.QDB_STEP == tuple(int(np.floor(40 * np.log10(1 + m / 16) + 0.5)) for m in range(16))
    assert sq.choose_bin(150, [200, 180, 160, 140, 120, 100, 80]) == 3
    assert sq.choose_bin(250, [200, 180, 160, 140, 120, 100, 80]) == 0
    assert sq.choose_bin(10, [200, 180, 160, 140, 120, 100, 80]) == 7


# -----------------------------------------------------------------------------
# Estimator
# -----------------------------------------------------------------------------
def reference_estimator(log2, running, restart, e, d, r=None):
    """mse, sig, corr and done held in every clock, from the window boundaries."""
    log2 = min(14, max(4, log2))
    size = 1 << log2
    n = len(running)
    r = np.zeros_like(np.asarray(d)) if r is None else r
    held = np.zeros((n + 1, 12), dtype=np.int64)
    done = np.zeros(n + 1, dtype=np.int64)
    start = None
    for clock in range(n):
        held[clock + 1] = held[clock]
        if not running[clock]:
            held[clock + 1] = 0
            start = None
            continue
        if start is None:
            start = clock
        if clock - start == size - 1:
            rows = slice(start, clock + 1)
            squares_e = (np.asarray(e[rows], dtype=np.int64) ** 2).sum(axis=0) // size
            squares_d = (np.asarray(d[rows], dtype=np.int64) ** 2).sum(axis=0) // size
            products = (np.asarray(d[rows], dtype=np.int64) * np.asarray(r[rows], dtype=np.int64)).sum(axis=0)
            held[clock + 1] = np.concatenate([np.minimum(65535, np.concatenate([squares_e, squares_d])),
                                              np.floor_divide(products, size)])
            done[clock + 1] = 1
            start = clock + 1
        if restart[clock]:
            start = clock + 1
    return held, done


@pytest.mark.parametrize("log2", [2, 4, 5, 15])
def test_estimator_matches_window_sums(log2):
    rng = np.random.default_rng(log2)
    n = 3000
    running = rng.random(n) > 0.01
    running[:5] = True
    restart = rng.random(n) < 0.003
    e = rng.integers(-2048, 2048, (n, 4))
    d = rng.integers(-300, 300, (n, 4))
    r = rng.integers(-2, 3, (n, 4))
    estimator = sq.Estimator(log2)
    held, done = reference_estimator(log2, running, restart, e, d, r)
    for clock in range(n):
        assert estimator.mse + estimator.sig + estimator.corr == held[clock].tolist(), f"clock {clock}"
        assert estimator.done == done[clock]
        estimator.clock(bool(running[clock]), bool(restart[clock]), e[clock], d[clock], r[clock])
    assert not done.any() or held[:, 8:].min() < 0 < held[:, 8:].max()


def test_estimator_window_end_with_restart():
    estimator = sq.Estimator(4)
    ones = [1, 2, 3, 4]
    for clock in range(15):
        estimator.clock(True, False, ones, [0] * 4)
    # the 16th clock ends the window and restarts it at once
    estimator.clock(True, True, ones, [0] * 4)
    assert estimator.done == 1 and estimator.mse == [1, 4, 9, 16]
    estimator.clock(True, True, [8] * 4, [0] * 4)
    assert estimator.done == 0 and estimator.count == 0 and estimator.error_sum == [0] * 4
    for clock in range(16):
        estimator.clock(True, False, [4] * 4, [400] * 4)
    assert estimator.mse == [16] * 4 and estimator.sig == [65535] * 4


def test_correlation_of_a_reference_far_end():
    # a far end at level 1.0 on every logical pair, each of mean square 0.5
    symbols = trellis.tsg_symbols("master", 4096).astype(np.int64)
    estimator = sq.Estimator(10)
    for row in symbols[:1024]:
        estimator.clock(True, False, [0] * 4, 128 * row, row)
    expected = (128 * symbols[:1024] ** 2).sum(axis=0) // 1024
    assert estimator.done and estimator.corr == expected.tolist()
    assert 40 <= min(estimator.corr) <= max(estimator.corr) <= 90
    for row in symbols[1024:2048]:
        estimator.clock(True, False, [0] * 4, 128 * row, -row)
    expected = (-128 * symbols[1024:2048] ** 2).sum(axis=0) // 1024
    assert estimator.corr == expected.tolist() and max(estimator.corr) < 0


def test_flywheel_keeps_the_lock():
    # locked on a clean sequence, then a five-level value that never matches: the flywheel holds the
    # lock, a plain generator loses it after 64 mismatches of one window
    sequence = trellis.tsg_symbols("master", 2000)[:, 0].astype(np.int64)
    generators = [am.FlywheelGenerator(0), am.FlywheelGenerator(0)]
    for index in range(200):
        for generator in generators:
            generator.observe(index, int(sequence[index]), 0)
    assert all(generator.locked for generator in generators)
    for index in range(200, 600):
        generators[0].observe(index, 2, 1)
        generators[1].observe(index, 2, 0)
    assert generators[0].locked and not generators[1].locked

    # predictions run on: the flywheel generator still predicts the three-level sequence of pair 0
    assert all(generators[0].symbol(0, index) == sequence[index] for index in range(600, 700))


# -----------------------------------------------------------------------------
# Timing loop
# -----------------------------------------------------------------------------
def reference_loop(fields, code, path, runs, u, override_en, override, freeze=None):
    """Phase code per clock by the recursion of sections 6.8 and 6.11.

    runs is the engaged condition and freeze the freeze input of each clock.
    """
    theta = code * 2 ** 24
    f = 0
    gear = None
    ran_before = False
    engaged_before = False
    codes = [code]
    for clock in range(len(runs)):
        # the output stage takes the loop's target one clock after the loop engages
        if override_en:
            target = override
        elif engaged_before:
            target = theta // 2 ** 24
        else:
            target = code
        frozen = freeze is not None and freeze[clock]
        if runs[clock]:
            # the gear count of this clock counts the clocks before it in which the loop ran
            gear = 0 if gear is None else min(gear + int(ran_before), 2 ** 21 - 1)
        ran_before = bool(runs[clock]) and not frozen
        engaged_before = bool(runs[clock])
        if runs[clock] and frozen:
            theta = (theta + f) % 2 ** 31
        elif runs[clock]:
            acquire = gear < 1024 * fields["gear_time"]
            kp = fields["kp_acq"] if acquire else fields["kp_trk"]
            ki = fields["ki_acq"] if acquire else fields["ki_trk"]
            theta = (theta + u[clock] * 2 ** (kp + 8) + f) % 2 ** 31
            f = max(-(2 ** 21 - 1), min(2 ** 21 - 1, f + u[clock] * 2 ** ki))
        else:
            gear = None
            theta = code * 2 ** 24
            if not path[clock]:
                f = 0
        delta = (target - code) % 128
        if 1 <= delta <= 64:
            code = (code + 1) % 128
        elif delta >= 65:
            code = (code - 1) % 128
        codes.append(code)
    return codes


@pytest.mark.parametrize("seed", range(6))
def test_timing_loop_matches_recursion(seed):
    rng = np.random.default_rng(200 + seed)
    fields = tm.timing_fields(int(rng.integers(0, 1 << 32)))
    fields.update(kp_acq=int(rng.integers(0, 6)), kp_trk=int(rng.integers(0, 6)), ki_acq=int(rng.integers(0, 4)),
                  ki_trk=int(rng.integers(0, 4)), gear_time=int(rng.integers(0, 2)))
    n = 4000
    path = rng.random(n) > 0.02
    runs = path & (rng.random(n) > 0.05)
    u = [int(v) for v in rng.integers(-9000, 9000, n)]
    override_en = int(seed == 5)
    code = int(rng.integers(0, 128))
    loop = tm.TimingLoop(fields, code)
    codes = [loop.code] + [loop.clock(bool(path[c]), bool(runs[c]), u[c], override_en, 17) for c in range(n)]
    assert codes == reference_loop(fields, code, path, runs, u, override_en, 17)


@pytest.mark.parametrize("seed", range(4))
def test_timing_loop_freeze_input(seed):
    # impulse holds of 1 to 120 clocks while the loop is engaged, with short gear times so
    # that a held gear count changes the gains
    rng = np.random.default_rng(260 + seed)
    fields = dict(kp_acq=3, ki_acq=2, kp_trk=1, ki_trk=0, rho=0, gear_time=int(rng.integers(1, 3)))
    n = 6000
    path = np.ones(n, dtype=bool)
    runs = rng.random(n) > 0.002
    freeze = np.zeros(n, dtype=bool)
    for start in rng.integers(0, n, 25):
        freeze[start:start + int(rng.integers(1, 121))] = True
    u = [int(v) for v in rng.integers(-9000, 9000, n)]
    code = int(rng.integers(0, 128))
    loop = tm.TimingLoop(fields, code)
    codes = [loop.code] + [loop.clock(True, bool(runs[c]), u[c], 0, 0, int(freeze[c])) for c in range(n)]
    assert codes == reference_loop(fields, code, path, runs, u, 0, 0, freeze)
    assert codes != reference_loop(fields, code, path, runs, u, 0, 0)


def test_detector_formula():
    d = [100, -300, 50, 0]
    a = [1, -2, 0, 2]
    assert tm.detector_series(d, a, 16) == [
        100 * 0 - 0 * 1 + 16,
        -300 * 1 - 100 * -2 + 16 * 4,
        50 * -2 - (-300) * 0 + 0,
        0 * 0 - 50 * 2 + 16 * 4]


def test_frequency_integrator_saturates():
    fields = dict(kp_acq=0, ki_acq=15, kp_trk=0, ki_trk=15, rho=0, gear_time=0)
    loop = tm.TimingLoop(fields, 0)
    for step in range(1, 4):
        loop.clock(True, True, 20)
        assert loop.f == step * (20 << 15)
    loop.clock(True, True, 20)
    assert loop.f == (1 << 21) - 1
    for _ in range(3):
        loop.clock(True, True, -9000)
    assert loop.f == -((1 << 21) - 1)
    loop.clock(True, False, 0)
    assert loop.f == -((1 << 21) - 1)
    loop.clock(False, False, 0)
    assert loop.f == 0


def test_theta_wraps_and_code_steps_across_zero():
    fields = dict(kp_acq=0, ki_acq=0, kp_trk=0, ki_trk=0, rho=0, gear_time=0)
    loop = tm.TimingLoop(fields, 127)
    # u * 2^8 moves theta by 2^8 per unit of u; 2^16 lifts it by one code step
    loop.clock(True, True, 1 << 16)
    assert loop.theta == 0 and loop.code == 127
    loop.clock(True, True, 0)
    assert loop.code == 0
    assert loop.theta == 1 << 16
    # below zero theta wraps to code 127, and f (-2^16) pulls it to 126 one clock later
    loop = tm.TimingLoop(fields, 0)
    loop.clock(True, True, -(1 << 16))
    assert loop.theta == 127 << 24 and loop.f == -(1 << 16)
    codes = [loop.clock(True, True, 0) for _ in range(3)]
    assert codes == [127, 126, 126]
    assert loop.theta == (127 << 24) - 3 * (1 << 16)


def test_gear_moves_to_tracking():
    fields = dict(kp_acq=3, ki_acq=2, kp_trk=1, ki_trk=0, rho=0, gear_time=1)
    loop = tm.TimingLoop(fields, 0)
    for _ in range(1024):
        loop.clock(True, True, 0)
    assert loop.gear == 1023 and loop.gains() == (3, 2)
    loop.clock(True, True, 1)
    assert loop.gear == 1024 and loop.f == 1 and loop.theta == 1 << 9
    # a clock without the loop restarts the gear count
    loop.clock(True, False, 0)
    loop.clock(True, True, 1)
    assert loop.gear == 0 and loop.f == 1 + (1 << 2)


# -----------------------------------------------------------------------------
# Deskew search
# -----------------------------------------------------------------------------
def reference_search(quartets, start, role, win_log2, min_corr):
    """(done clock, valid, map) of a search started in clock start, by the brute-force search of the
    zero-flag lock in test_model_deskew.py, which is written apart from the model."""
    done, valid, result, _ = DESKEW_REFERENCE.reference_search(quartets, start, role, win_log2, min_corr)
    return done, valid, result


def far_end_quartets(role, n, phys, invert, skew, rng, noise=0.0, lead=40):
    symbols = trellis.tsg_symbols(role, n + 2 * lead).astype(np.int64)
    quartets = np.zeros((n, 4), dtype=np.int64)
    for lane in range(4):
        q = phys[lane]
        sign = -1 if invert[lane] else 1
        quartets[:, q] = sign * symbols[lead + skew[q]:lead + skew[q] + n, lane]
    flips = rng.random((n, 4)) < noise
    quartets[flips] = rng.integers(-1, 2, int(flips.sum()))
    return quartets


def run_search(quartets, start, master, win_log2=6, min_corr=64):
    search = dk.DeskewSearch(master, {"win_log2": win_log2, "min_corr": min_corr})
    for clock in range(len(quartets)):
        done, valid = search.status()
        search.clock(True, clock == start, quartets[clock])
        if done:
            return clock, valid, search.applied if valid else None
    raise AssertionError("no done within the stimulus")


@pytest.mark.parametrize("case", [
    ([0, 1, 2, 3], [0, 0, 0, 0], [0, 0, 0, 0]),
    ([2, 0, 3, 1], [1, 0, 0, 1], [0, 3, 6, 1]),
    ([1, 0, 3, 2], [0, 1, 1, 0], [4, 4, 2, 0]),
    ([3, 2, 1, 0], [1, 1, 1, 1], [6, 0, 5, 2]),
])
@pytest.mark.parametrize("master", [0, 1])
def test_search_finds_swapped_inverted_skewed_map(case, master):
    phys, invert, skew = case
    rng = np.random.default_rng(sum(phys) + 10 * master)
    role = "master" if master == 0 else "slave"
    quartets = far_end_quartets(role, 1200, phys, invert, skew, rng)
    done, valid, result = run_search(quartets, 5, master)
    low = min(skew)
    # on a clean line every candidate of physical pair 0 ties at no mismatch, so its own logical pair wins
    assert valid and result == {"phys": phys, "invert": invert, "skew": [s - low for s in skew],
                                "reference": phys.index(0)}
    assert (done, valid, result) == reference_search(quartets, 5, role, 6, 64)


@pytest.mark.parametrize("seed", range(8))
def test_search_matches_brute_force(seed):
    rng = np.random.default_rng(300 + seed)
    master = seed % 2
    role = "master" if master == 0 else "slave"
    phys = [int(v) for v in rng.permutation(4)]
    invert = [int(v) for v in rng.integers(0, 2, 4)]
    skew = [int(v) for v in rng.integers(0, 7, 4)]
    quartets = far_end_quartets(role, 3000, phys, invert, skew, rng, noise=[0.0, 0.005, 0.02, 0.05][seed % 4])
    if seed == 3:
        quartets[:, 2] = quartets[:, 1]
    win = 6 + seed % 2
    start = int(rng.integers(0, 50))
    assert run_search(quartets, start, master, win, 64) == reference_search(quartets, start, role, win, 64)


def test_search_restarts_lock_after_failed_check():
    # random decisions on every pair during the first attempt make it fail, so the lock stage starts over
    rng = np.random.default_rng(9)
    quartets = far_end_quartets("master", 1500, [0, 1, 2, 3], [0] * 4, [0] * 4, rng)
    quartets[:104] = rng.integers(-1, 2, (104, 4))
    result = run_search(quartets, 0, 0)
    assert result == reference_search(quartets, 0, "master", 6, 64)
    assert result[1] and result[0] > 104 + 64 + 52


def test_decide_scan_order_and_checks():
    window = 256
    correlators = np.zeros((4, 4, 15), dtype=np.int64)
    # pair 0: equal magnitudes, the first in scan order (lane 1, delta -2) wins over lane 1, +3 and lane 3
    correlators[0, 1, 5] = -100
    correlators[0, 1, 10] = 100
    correlators[0, 3, 1] = -100
    correlators[1, 0, 7] = 64
    correlators[2, 2, 11] = -70
    correlators[3, 3, 6] = 90
    valid, result = dk.decide(correlators, window, 64)
    assert valid and result == {"phys": [1, 0, 2, 3], "invert": [0, 1, 1, 0], "skew": [0, 2, 6, 1]}
    # magnitude one below floor(min_corr * N / 256)
    correlators[1, 0, 7] = 63
    assert dk.decide(correlators, window, 64) == (False, None)
    correlators[1, 0, 7] = 64
    assert dk.decide(correlators, window, 65)[0] is False
    # a skew span of 7 from offset -7 is the widest valid one, a span of 8 is not
    correlators[0, 1, 5] = 0
    correlators[0, 1, 10] = 0
    correlators[0, 3, 1] = 0
    correlators[0, 1, 0] = -100
    correlators[2, 2, 11] = 0
    correlators[2, 2, 7] = -70
    valid, result = dk.decide(correlators, window, 64)
    assert valid and result["skew"] == [0, 7, 7, 6]
    correlators[2, 2, 7] = 0
    correlators[2, 2, 8] = -70
    assert dk.decide(correlators, window, 64) == (False, None)


def test_duplicate_lane_is_invalid():
    rng = np.random.default_rng(10)
    quartets = far_end_quartets("slave", 1200, [0, 1, 2, 3], [0] * 4, [0] * 4, rng)
    quartets[:, 3] = quartets[:, 2]
    done, valid, result = run_search(quartets, 0, 1)
    assert not valid and result is None
    assert (done, valid, result) == reference_search(quartets, 0, "slave", 6, 64)


# -----------------------------------------------------------------------------
# Whole block against the test-mode path
# -----------------------------------------------------------------------------
def training_stimulus(n, master, data_from, phys=(0, 1, 2, 3), invert=(0, 0, 0, 0), skew=(0, 0, 0, 0), seed=1,
                      level=64, noise=3, far_from=0):
    rng = np.random.default_rng(seed)
    lead = 8
    far = trellis.tsg_symbols("slave" if master else "master", n + 2 * lead).astype(np.int64)
    quartets, _ = trellis.encode(rng, n + 2 * lead)
    far[data_from:] = quartets[data_from:]
    far[:far_from] = 0
    adc = np.zeros((n, 4), dtype=np.int64)
    for lane in range(4):
        q = phys[lane]
        sign = -1 if invert[lane] else 1
        adc[:, q] = sign * level * far[lead + skew[q]:lead + skew[q] + n, lane]
    adc += rng.integers(-noise, noise + 1, (n, 4))
    tx = rng.integers(-2, 3, (n, 4))
    return np.clip(adc, -512, 511), tx, far


def auto_registers(changes=None):
    registers = rm.RegisterFile("edge").active
    registers[rm.REG_AGC_CFG] = (registers[rm.REG_AGC_CFG] & ~0xFF03FF) | 50 | (40 << 16)
    registers[rm.REG_SEQ_AGC] = 50
    registers.update(changes or {})
    return registers


def short_gear_word(units=2):
    """TIMING_CFG with a short acquisition gear, so that a slave's timing exit falls inside a short trace."""
    return (rm.SHADOW[rm.REG_TIMING_CFG][1] & 0x00FF_FFFF) | (units << 24)


def phase_words(phases, master, timing_pair=0, searching=None, frozen=None):
    ctrl, adapt = [], []
    searching = np.zeros(len(phases), dtype=np.int64) if searching is None else searching
    frozen = np.zeros(len(phases), dtype=np.int64) if frozen is None else frozen
    for phase, search, held in zip(phases, searching, frozen):
        ctl = sq.controls(int(phase), master, False, searching=int(search), frozen=int(held))
        assert not ctl["flywheel"], "the test-mode path has no flywheel input"
        ctrl.append(ctl["run"] | ctl["trellis_en"] << 1 | ctl["agc_en"] << 2 | ctl["dc_en"] << 3
                    | ctl["loc_ok"] << 4 | ctl["timing_en"] << 6)
        adapt.append(ctl["mode"] | ctl["data_mode"] << 2 | ctl["adapt_en"] << 4 | ctl["timing_hold"] << 12
                     | timing_pair << 13)
    return np.array(ctrl, dtype=np.int64), np.array(adapt, dtype=np.int64)


# An entry for the ideal channel of training_stimulus(), which has no PGA and no ISI: the reset gain
# at every code and no postcursors. The package's entries are designed for the cable model.
IDEAL_FFE = [0, 0, 8192] + [0] * 13
IDEAL_PRESETS = {"ffe": [[list(IDEAL_FFE) for _ in range(sq.ENTRIES)] for _ in range(sq.BINS)],
                 "dfe": [[[0] * 16 for _ in range(sq.ENTRIES)] for _ in range(sq.BINS)],
                 "gain": [[8192] * sq.ENTRIES for _ in range(sq.BINS)], "code_scale": [32768] * 32,
                 "thresh": [200, 180, 160, 140, 120, 100, 80]}


@pytest.fixture
def ideal_package(monkeypatch):
    """The ideal entries in place of the package's, for every block run that reads the package."""
    for variant in ("edge", "reach"):
        monkeypatch.setitem(sq._preset_cache, (variant, str(sq.PRESET_PACKAGE)), IDEAL_PRESETS)


def entry_loads(attempt, pga, tables=IDEAL_PRESETS):
    """The load requests of an attempt as writes of the load path by clock from c0, for rm.simulate()."""
    c0 = attempt["c0"]
    loads = {}
    for raised, request in attempt["loads"]:
        for clock, pair, entry, index in sq.load_writes(request, raised):
            chosen = request["bin"]
            gain = sq.entry_gain(tables, chosen, entry, pga[clock - 1][pair]) if index == 0 else None
            loads.setdefault(clock - c0, []).append((pair, index, tables["ffe"][chosen][entry][index],
                                                     tables["dfe"][chosen][entry][index], gain))
    return loads


@pytest.mark.parametrize("master", [0, 1])
def test_attempts_match_test_mode_path(master, ideal_package):
    # link_enable drops in the middle of the first attempt; before the align phase both attempts
    # must equal the test-mode engine driven with the controls of the phases the sequencer held,
    # with the bin load given as coefficient writes of its edge
    n = 9000
    adc, tx, _ = training_stimulus(n, master, n)
    link = np.ones(n, dtype=np.int64)
    link[3500:3505] = 0
    if master:
        # the far end is silent through the gain phase, the dwell and the first level window of each attempt
        for c0 in (4, 3509):
            adc[c0:c0 + 2200] = np.random.default_rng(c0).integers(-3, 4, (2200, 4))
    # windows of 64 clocks, so the four settled gain windows and the confirm windows fit the attempts
    registers = auto_registers({rm.REG_SEQ_DWELL: 0x0108_0101, rm.REG_ADAPT_CTRL: 0x2 | (1 << 13),
                                rm.REG_SEQ_CFG: (rm.SHADOW[rm.REG_SEQ_CFG][1] & ~0xF) | 6})
    result = am.run_auto(adc, tx, link, np.full(n, master), registers, "edge", phase_initial=40)
    attempts = result["attempts"]
    # idle sees link_enable in clock 2, the start clock is 3 and c0 is 4
    assert [attempt["c0"] for attempt in attempts] == [4, 3509]
    # link_enable is seen low from clock 3502, so the path runs in clocks 4 to 3502
    assert attempts[0]["clocks"] == 3499 and attempts[0]["failure"] is None
    moved = 0
    for attempt in attempts:
        c0 = attempt["c0"]
        phases = result["seq_phase"][c0:c0 + attempt["clocks"]]
        stop = int(np.argmax(phases >= sq.ALIGN)) if np.any(phases >= sq.ALIGN) else phases.size
        assert np.any(phases[:stop] == sq.TIMING)
        span = slice(c0, c0 + stop)
        searching = (result["class_status"][c0:c0 + stop] >> 16) & 1
        # the master's cancellers hold from the clock after the far-end trigger to the end of the phase
        frozen = (phases[:stop] == sq.ECHO) & (result["enables"][c0:c0 + stop] == 0)
        if master:
            echo = np.flatnonzero(phases[:stop] == sq.ECHO)
            held = int(np.argmax(frozen))
            assert frozen[held:echo[-1] + 1].all() and not frozen[:held].any()
            # four whole confirm windows of 64 clocks from two clocks after the trigger, the exit at the fourth
            assert echo[-1] - held + 1 == 2 + 4 * 64
        ctrl, adapt = phase_words(phases[:stop], master, timing_pair=1, searching=searching, frozen=frozen)
        words = dict(registers)
        words.update({rm.REG_CTRL: ctrl, rm.REG_ADAPT_CTRL: adapt})
        config = rm.decode_config(words)
        config["before"] = {field: 0 for field in rm.CONTROL_FIELDS}
        config["before"]["mode"] = sq.MODE_DECISION
        config["timing_en"] = (ctrl >> 6) & 1
        config["timing_fields"] = tm.timing_fields(registers[rm.REG_TIMING_CFG])
        loads = {clock: items for clock, items in entry_loads(attempt, result["pga"]).items() if clock < stop}
        expected = rm.simulate(adc[span], tx[span], config, rm.reset_coefficients("edge"), "edge",
                               phase_initial=int(result["phase"][c0]), master=master, use_engine=True,
                               loads=loads)
        assert np.array_equal(result["pga"][span], expected["pga"])
        assert np.array_equal(result["checksums"][span], expected["checksums"])
        assert np.array_equal(result["phase"][span], expected["phase"])
        moved += int(np.ptp(result["phase"][span]) > 0)
    # the loop runs on a slave only
    assert moved == (0 if master else 2)
    assert not result["running"][3503:3509].any() and np.all(result["pga"][3504:3510] == 16)
    assert np.all(result["rx_status"][3504:3510] == 0) and result["rx_status"][3510] == 0x02


def test_master_change_restarts_after_the_synchronizer(ideal_package):
    n = 2600
    adc, tx, _ = training_stimulus(n, 0, n)
    master = np.zeros(n, dtype=np.int64)
    master[2000:] = 1
    result = am.run_auto(adc, tx, np.ones(n, dtype=np.int64), master, auto_registers(), "edge")
    attempts = result["attempts"]
    # the change reaches the sequencer in clock 2002, so idle is 2003, the start clock 2004
    assert [attempt["c0"] for attempt in attempts] == [4, 2005]
    assert attempts[0]["clocks"] == 1999 and attempts[1]["role"] == 1
    assert result["seq_phase"][2003] == 0 and result["seq_phase"][2004] == sq.START
    assert result["rx_status"][2005] == 0 and result["rx_status"][2006] == 2


def test_overload_gain_down_in_the_timing_phase(ideal_package):
    # full-scale samples on pair 2 from sample 4200: events end windows 5119, 6143 and 7167,
    # and the third one (persistence 3) raises the gain-down request in the next clock, which
    # lowers pair 2 by one code at the edge ending that clock
    n = 9000
    adc, tx, _ = training_stimulus(n, 0, n)
    c0 = 4
    hits = np.arange(c0 + 4200, n, 100)
    adc[hits, 2] = 511
    result = am.run_auto(adc, tx, np.ones(n, dtype=np.int64), np.zeros(n, dtype=np.int64), auto_registers(),
                         "edge")
    assert result["attempts"][0]["c0"] == c0
    # the fourth settled window of the slave's gain phase ends with its done in clock n = 4096
    assert result["seq_phase"][c0 + 4096] == sq.GAIN and result["seq_phase"][c0 + 4097] == sq.TIMING
    third = c0 + 7167 + 2
    pga = result["pga"]
    assert np.all(pga[c0:third + 2] == 16)
    assert np.all(pga[third + 2:] == [16, 16, 15, 16])


def test_schedule_restart_after_gain_down_matches_test_mode(ideal_package):
    # With short stages, the gain-down request restarts the dwell count. The test-mode engine sees the
    # same restart when ADAPT_CTRL.mode moves from 2 to 3 (which acts as 2) in the next clock. Nothing
    # adapts in the timing phase and the search holds the DC restore, so this run does not show the
    # restart itself, only that the automatic run equals the test-mode run with it.
    n = 8400
    adc, tx, _ = training_stimulus(n, 0, n)
    c0 = 4
    adc[np.arange(c0 + 4200, n, 100), 2] = 511
    registers = auto_registers({rm.REG_STEP_TIME: (200 << 16) | 100, rm.REG_ADAPT_CTRL: 0x2 | (1 << 13),
                                rm.REG_STEP_DC: 0x0C84, rm.REG_DC_CFG: 255})
    result = am.run_auto(adc, tx, np.ones(n, dtype=np.int64), np.zeros(n, dtype=np.int64), registers, "edge")
    request = c0 + 7167 + 3
    assert result["pga"][request + 1].tolist() == [16, 16, 15, 16] and result["pga"][request].tolist() == [16] * 4
    phases = result["seq_phase"][c0:]
    assert np.all(phases[4097:] == sq.TIMING)
    ctrl, adapt = phase_words(phases, 0, timing_pair=1, searching=(result["class_status"][c0:] >> 16) & 1)
    restarted = adapt.copy()
    restarted[request + 1 - c0:] |= 0x3
    for words, same in ((restarted, True),):
        table = dict(registers)
        table.update({rm.REG_CTRL: ctrl, rm.REG_ADAPT_CTRL: words})
        config = rm.decode_config(table)
        config["before"] = {field: 0 for field in rm.CONTROL_FIELDS}
        config["before"]["mode"] = sq.MODE_DECISION
        config["timing_en"] = (ctrl >> 6) & 1
        config["timing_fields"] = tm.timing_fields(registers[rm.REG_TIMING_CFG])
        expected = rm.simulate(adc[c0:], tx[c0:], config, rm.reset_coefficients("edge"), "edge",
                               phase_initial=int(result["phase"][c0]), master=0, use_engine=True,
                               loads=entry_loads(result["attempts"][0], result["pga"]))
        assert np.array_equal(result["checksums"][c0:], expected["checksums"])
        assert np.array_equal(result["phase"][c0:], expected["phase"]) == same


def test_failure_holds_off_and_presets(ideal_package):
    n = 9000
    adc, tx, _ = training_stimulus(n, 1, n)
    registers = auto_registers({rm.REG_SEQ_TIMEOUT0: 0x1080_FF03, rm.REG_SEQ_DWELL: 0x0108_0402})
    result = am.run_auto(adc, tx, np.ones(n, dtype=np.int64), np.ones(n, dtype=np.int64), registers, "edge")
    attempts = result["attempts"]
    assert attempts[0]["failure"] == sq.GAIN and attempts[0]["clocks"] == 3 * 1024
    # a hold-off of one unit, then the start clock
    assert attempts[1]["c0"] == attempts[0]["c0"] + 4 * 1024 + 1
    holdoff = np.arange(attempts[0]["c0"] + 3 * 1024, attempts[1]["c0"] - 1)
    assert np.all(result["seq_phase"][holdoff] == sq.HOLDOFF)
    assert result["seq_phase"][attempts[1]["c0"] - 1] == sq.START
    assert np.all(result["pga"][holdoff[1:]] == 16) and not result["valid"][holdoff].any()
    assert np.all(result["rx_status"][holdoff[1:]] == 0x10)
    assert result["rx_status"][attempts[1]["c0"]] == 0 and result["rx_status"][attempts[1]["c0"] + 1] == 0x02
    assert np.array_equal(result["checksums"][attempts[1]["c0"]], rm.checksums(rm.reset_coefficients("edge"), "edge"))


@pytest.mark.parametrize("master", [0, 1])
def test_link_up_decodes_far_end_data(master, ideal_package):
    # a dwell of 2 units; the master's far end starts after it, and the slave waits 1 unit to transmit
    # the master's AGC climbs to code 31 on the silent line, so its gain phase ends near clock 19500
    n = 52000 if master else 40000
    data_from = n - 12000
    adc, tx, far = training_stimulus(n, master, data_from, phys=(2, 0, 3, 1), invert=(0, 1, 0, 1),
                                     skew=(0, 3, 1, 5), far_from=22000 if master else 0)
    tx[:] = 0

    registers = auto_registers({rm.REG_SEQ_DWELL: 0x1008_0402, sq.REG_SEQ_FAREND: (24 << 16) | 1,
                                rm.REG_TIMING_CFG: short_gear_word()})
    result = am.run_auto(adc, tx, np.ones(n, dtype=np.int64), np.full(n, master), registers, "edge",
                         keep_words=True, presets=IDEAL_PRESETS)
    phases = [int(p) for p in result["seq_phase"]]
    visited = [phases[0]] + [p for before, p in zip(phases, phases[1:]) if p != before]
    assert visited == [0, sq.START] + list(sq.ORDER_MASTER if master else sq.ORDER_SLAVE)
    attempt = result["attempts"][0]
    assert attempt["found"] == 1
    # every pair locks without a mismatch on this clean line, so the tie goes to physical pair 0, which
    # carries logical pair 1, and that pair becomes the reference
    assert attempt["map"] == {"phys": [2, 0, 3, 1], "invert": [0, 1, 0, 1], "skew": [0, 3, 1, 5],
                              "reference": [2, 0, 3, 1].index(0)}
    assert attempt["bins"] is not None and attempt["move_clock"] == phases.index(sq.TIMING) - 1
    assert attempt["loads"][0] == (phases.index(sq.TIMING), {"pairs": [1] * 4, "entries": [0 if master else 8] * 4,
                                                              "bin": attempt["bins"][0]})

    # the generator restarts with the new map: 33 zero flags, 64 checks, then the align exit
    done = [clock for clock, valid in attempt["searches"] if valid]
    assert len(done) == 1
    assert phases.index(sq.REFERENCE) == done[0] + 1 + 33 + 64 + 1

    # FIFO clears: y_l of a pair at skew s reads zero for s clocks after the map is applied
    c0 = attempt["c0"]
    applied = done[0] + 1 - c0
    y, y_log = attempt["y"], attempt["y_log"]
    cleared = []
    for lane, (physical, sign) in enumerate(zip([2, 0, 3, 1], [1, -1, 1, -1])):
        skew = [0, 3, 1, 5][physical]
        for r in range(applied, applied + 12):
            k = r - 9
            expected = 0 if r - skew < applied else sign * y[k - skew, physical]
            assert y_log[k, lane] == expected, (lane, r)
        cleared.extend(y[applied - 9 - skew:applied - 9, physical])

    # half of the training symbols are 0, so the clear shows only in the cleared words taken together
    assert np.any(np.array(cleared) != 0)
    valid = np.flatnonzero(result["valid"])
    assert valid.size > 5000
    c0 = result["attempts"][0]["c0"]
    assert valid[0] >= c0 + rm.decoder.lat_total("edge")
    errors = [np.mean(np.any(result["rx"][valid] != far[valid + offset], axis=1)) for offset in range(-60, 0)]
    assert min(errors) < 1e-3
    status = result["rx_status"]
    assert np.all(status[valid[1:]] == 0x0F)


# -----------------------------------------------------------------------------
# Replay of a 33-column trace
# -----------------------------------------------------------------------------
def write_auto_case(folder, registers, result, adc, tx, link, master):
    n = adc.shape[0]
    rows = np.zeros((n, am.AUTO_COLUMNS), dtype=np.int64)
    rows[:, 0] = np.arange(n)
    rows[:, rm.COL_ADC] = adc
    rows[:, rm.COL_TX] = tx
    rows[:, rm.COL_VALID] = result["valid"]
    rows[:, rm.COL_RX] = np.where(result["valid"][:, None], result["rx"], 0)
    rows[:, rm.COL_PGA] = result["pga"]
    rows[:, rm.COL_PHASE] = result["phase"]
    rows[:, rm.COL_CTRL] = registers[rm.REG_CTRL]
    rows[:, rm.COL_ADAPT_CTRL] = registers[rm.REG_ADAPT_CTRL]
    rows[:, rm.COL_FREEZE] = registers[rm.REG_FREEZE]
    rows[:, rm.COL_WRITE_WORD] = rm.NO_WRITE
    rows[:, rm.COL_CHECKSUMS] = result["checksums"]
    rows[:, am.COL_LINK_ENABLE] = link
    rows[:, am.COL_MASTER] = master
    rows[:, am.COL_RX_STATUS] = result["rx_status"]
    rows[:, am.COL_IRQ] = result["irq"]
    rows[:, am.COL_HELD] = result["held_checksums"][:, rm.HELD_ORDER]
    folder = pathlib.Path(folder)
    (folder / "trace.txt").write_text("\n".join(" ".join(str(v) for v in row) for row in rows) + "\n")
    lines = [f"W 0x{offset:04X} 0x{value:08X}" for offset, value in registers.items()
             if offset in rm.SHADOW and value != rm.SHADOW[offset][1]]
    if rm.REG_IRQ_MASK in registers:
        lines.append(f"W 0x{rm.REG_IRQ_MASK:04X} 0x{registers[rm.REG_IRQ_MASK]:08X}")
    lines += ["W 0x0008 0x00000001", f"R 0x0004 0x{registers[rm.REG_CTRL]:08X}"]
    (folder / "regs.txt").write_text("\n".join(lines) + "\n")
    return rows


def test_replay_of_a_trace_and_its_mismatch_report(tmp_path, ideal_package):
    n = 7000
    adc, tx, _ = training_stimulus(n, 0, n)
    registers = auto_registers({rm.REG_SEQ_TIMEOUT0: 0x1080_FF03, rm.REG_SEQ_DWELL: 0x0108_0402})
    registers[rm.REG_IRQ_MASK] = 0xFF
    link = np.ones(n, dtype=np.int64)
    link[6000:] = 0
    result = am.run_auto(adc, tx, link, np.zeros(n, dtype=np.int64), registers, "edge", phase_initial=3)
    assert result["irq"].any() and not result["irq"][:3].any()
    rows = write_auto_case(tmp_path, registers, result, adc, tx, link, 0)
    report = am.replay(tmp_path / "trace.txt", tmp_path / "regs.txt", "edge")
    assert report["passed"] and report["compared"]["regs"] == 1 and report["compared"]["irq"] == n
    assert report["compared"]["rx_status"] == n and report["compared"]["held"] == n
    assert report["mismatches"]["pga"] == 0
    assert not result["running"][6003:].any() and result["running"][5000]
    assert rm.main(["replay", str(tmp_path / "trace.txt"), str(tmp_path / "regs.txt"), "--variant", "edge"]) == 0

    # a link trace compares the held checksums, and one without them is refused
    report = am.replay(tmp_path / "trace.txt", tmp_path / "regs.txt", "edge", link=True)
    assert report["passed"] and report["compared"]["held"] == n
    short_rows = rows[:, :rm.TRACE_COLUMNS]
    (tmp_path / "link.txt").write_text("\n".join(" ".join(str(v) for v in row) for row in short_rows) + "\n")
    with pytest.raises(ValueError, match="columns"):
        am.replay(tmp_path / "link.txt", tmp_path / "regs.txt", "edge", link=True)
    with pytest.raises(ValueError, match="CTRL"):
        am.replay(tmp_path / "link.txt", tmp_path / "regs.txt", "edge")
    assert rm.main(["replay", str(tmp_path / "link.txt"), str(tmp_path / "regs.txt"), "--variant", "edge",
                    "--link"]) == 2

    rows[4321, am.COL_RX_STATUS] ^= 2
    rows[5000, rm.COL_PHASE] = (rows[5000, rm.COL_PHASE] + 1) % 128
    rows[5500, am.COL_HELD.start + 2] += 1
    (tmp_path / "trace.txt").write_text("\n".join(" ".join(str(v) for v in row) for row in rows) + "\n")
    report = am.replay(tmp_path / "trace.txt", tmp_path / "regs.txt", "edge")
    assert not report["passed"]
    assert report["mismatches"]["rx_status"] == 1 and report["mismatches"]["phase"] == 1
    assert report["mismatches"]["held"] == 1 and report["mismatches"]["coef"] == 0
    assert [entry[:2] for entry in report["first"]] == [(4321, "rx_status"), (5000, "phase"), (5500, "held")]
    assert rm.main(["replay", str(tmp_path / "trace.txt"), str(tmp_path / "regs.txt"), "--variant", "edge"]) == 1


def test_replay_refuses_broken_traces(tmp_path, ideal_package):
    (tmp_path / "regs.txt").write_text("W 0x0008 0x00000001\n")
    (tmp_path / "trace.txt").write_text(" ".join(["0"] * am.AUTO_COLUMNS) + "\n")
    with pytest.raises(ValueError, match="link_enable"):
        am.replay(tmp_path / "trace.txt", tmp_path / "regs.txt", "edge")
    (tmp_path / "trace.txt").write_text(" ".join(["0"] * (am.AUTO_COLUMNS - 1)) + "\n")
    with pytest.raises(ValueError, match="columns"):
        am.replay(tmp_path / "trace.txt", tmp_path / "regs.txt", "edge")
    row = ["0"] * am.AUTO_COLUMNS
    row[am.COL_LINK_ENABLE] = "1"
    (tmp_path / "trace.txt").write_text(" ".join(row) + "\n")
    (tmp_path / "regs.txt").write_text("W 0x0004 0x00000001\nW 0x0008 0x00000001\n")
    with pytest.raises(ValueError, match="auto"):
        am.replay(tmp_path / "trace.txt", tmp_path / "regs.txt", "edge")


def test_test_mode_replay_with_the_timing_loop(tmp_path, ideal_package):
    # CTRL.timing_en on a slave in test mode: the phase code follows the loop, checked
    # against the direct recursion on the traced path words
    n = 3000
    adc, tx, _ = training_stimulus(n, 0, n)
    ctrl = 0x01 | 0x02 | 0x08 | 0x40
    lines = ["W 0x0004 0x%08X" % ctrl, "W 0x0100 0x10102755", "W 0x0008 0x00000001"]
    (tmp_path / "regs.txt").write_text("\n".join(lines) + "\n")
    config, coefficients, _ = rm.parse_regs(tmp_path / "regs.txt", "edge")
    config["timing_en"] = 1
    config["timing_fields"] = tm.timing_fields(0x10102755)
    result = rm.simulate(adc, tx, config, coefficients, "edge", phase_initial=90, master=0)
    u = tm.detector_series(result["d"][:, 0], result["phi"][:, 0], 16)
    runs = [True] * n
    shifted = [0] * 10 + u[:n - 10]
    expected = reference_loop(config["timing_fields"], 90, runs, runs, shifted, 0, 0)[:n]
    assert result["phase"].tolist() == expected and len(set(expected)) > 3

    table = np.column_stack([np.arange(n), adc, tx, result["valid"].astype(int), result["rx"], result["pga"],
                             result["phase"], np.full(n, ctrl), np.full(n, 2), np.zeros(n, dtype=np.int64),
                             np.full(n, -1), np.zeros(n, dtype=np.int64), result["checksums"], result["irq"],
                             result["held_checksums"][:, rm.HELD_ORDER]])
    (tmp_path / "trace.txt").write_text("\n".join(" ".join(str(v) for v in row) for row in table) + "\n")
    report = am.replay(tmp_path / "trace.txt", tmp_path / "regs.txt", "edge", master=0)
    assert report["passed"] and report["mode"] == "test" and report["compared"]["phase"] == n - 1
    report = am.replay(tmp_path / "trace.txt", tmp_path / "regs.txt", "edge", master=1)
    assert not report["passed"] and report["mismatches"]["phase"] > 0
    with pytest.raises(ValueError, match="timing_en"):
        am.replay(tmp_path / "trace.txt", tmp_path / "regs.txt", "edge")
