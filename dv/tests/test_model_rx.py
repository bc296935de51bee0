# =============================================================================
# test_model_rx.py
# Self-checks of the bit-exact receive model
# =============================================================================
import pathlib
import sys

import numpy as np
import pytest

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1] / "model"))
import jj_decoder_model as dm  # noqa: E402
import jj_rx_model as rm  # noqa: E402
import jj_trellis as trellis  # noqa: E402

VARIANTS = ("edge", "reach")


# -----------------------------------------------------------------------------
# Scalar references
# -----------------------------------------------------------------------------
def rnd(value, bits):
    return (value + (1 << (bits - 1))) // (1 << bits)


def sat(value, width):
    return max(-(1 << (width - 1)), min((1 << (width - 1)) - 1, value))


def sign(value):
    return (value > 0) - (value < 0)


def at(array, index, pair):
    return int(array[index][pair]) if 0 <= index < len(array) else 0


def reference_ffe(x, coefficients):
    n = len(x)
    return [[sat(rnd(sum(int(coefficients[p][i]) * at(x, k + 2 - i, p) for i in range(16)), 9), 16)
             for p in range(4)] for k in range(n)]


def reference_replicas(tx, echo, near, align):
    n = len(tx)
    echo_out, next_out = [], []
    for k in range(n):
        echo_row, next_row = [], []
        for p in range(4):
            total = sum(int(echo[p][j]) * at(tx, k + 2 - align - j, p) for j in range(len(echo[p])))
            echo_row.append(sat(rnd(total, 4), 20))
            total = 0
            for q in range(3):
                source = (p + 1 + q) % 4
                total += sum(int(near[p][q][j]) * at(tx, k + 2 - align - j, source) for j in range(64))
            next_row.append(sat(rnd(total, 4), 20))
        echo_out.append(echo_row)
        next_out.append(next_row)
    return echo_out, next_out


def reference_path(adc, r_echo, r_next, config, coefficients, variant):
    """Front end, FFE, sum and tail DFE evaluated one sample and pair at a time."""
    n = len(adc)
    first = 2 if variant == "edge" else 3
    level = 2 if config["trellis_en"] else 1
    ffe, gain, dfe = coefficients["ffe"], coefficients["gain"], coefficients["dfe"]
    words = {name: [[0] * 4 for _ in range(n)] for name in ("x", "s", "z", "y", "d", "b", "e")}
    for p in range(4):
        dc = 0
        xs = {}

        def x_of(k):
            return xs.get(k, 0)

        for k in range(n + 2):
            # x is produced two samples ahead of the FFE output that needs it
            j = k
            if j < n:
                if config["dc_en"] and j - 9 >= 0:
                    dc = max(-(1 << 23), min((1 << 23) - 1, dc + sign(words["e"][j - 9][p]) * config["dc_step"]))
                xs[j] = sat(int(adc[j][p]) - rnd(dc, 14), 10) if config["dc_en"] else sat(int(adc[j][p]), 10)
                words["x"][j][p] = xs[j]
            m = k - 2
            if m < 0:
                continue
            s = sat(rnd(sum(int(ffe[p][i]) * x_of(m + 2 - i) for i in range(16)), 9), 16)
            v = s - int(r_echo[m][p]) - int(r_next[m][p])
            z = sat(rnd(v * int(gain[p]), 16), 12)
            past = [words["b"][m - i][p] if m - i >= 0 else 0 for i in range(17)]
            y = sat(z - rnd(sum(int(dfe[p][i]) * past[i] for i in range(first, 17)), 4), 12)
            d = sat(rnd(16 * y - sum(int(dfe[p][i]) * past[i] for i in range(1, first)), 4), 12)
            b = max(-level, min(level, (d + 64) // 128))
            for name, value in (("s", s), ("z", z), ("y", y), ("d", d), ("b", b), ("e", d - 128 * b)):
                words[name][m][p] = value
    return {name: np.array(value) for name, value in words.items()}


def reference_gain(adc, x, config):
    """AGC and overload counters stepped once per sample."""
    ovl_size = 1 << max(4, config["ovl_win_log2"])
    agc_size = 1 << max(4, config["agc_win_log2"])
    code = list(config["gain_ovr"]) if config["gain_ovr_en"] else [16] * 4
    count = [0] * 4
    total = [0] * 4
    codes, events, event_count = [], [], 0
    for k in range(len(adc)):
        for p in range(4):
            count[p] += int(adc[k][p]) in (-512, 511)
            total[p] += abs(int(x[k][p]))
        ovl_end = (k % ovl_size) == ovl_size - 1
        agc_end = (k % agc_size) == agc_size - 1
        over = [ovl_end and config["ovl_thresh"] != 0 and count[p] >= config["ovl_thresh"] for p in range(4)]
        if any(over):
            event_count += 1
        for p in range(4):
            attack = over[p] and config["agc_en"]
            if attack:
                code[p] = max(0, code[p] - config["agc_attack"])
            elif agc_end and config["agc_en"]:
                mean = total[p] // agc_size
                if mean > config["agc_target"] + config["agc_hyst"]:
                    code[p] = max(0, code[p] - 1)
                elif mean + config["agc_hyst"] < config["agc_target"]:
                    code[p] = min(31, code[p] + 1)
            if config["gain_ovr_en"]:
                code[p] = config["gain_ovr"][p]
        if ovl_end:
            count = [0] * 4
        if agc_end:
            total = [0] * 4
        codes.append(list(code))
        events.append(event_count)
    return np.array(codes), np.array(events)


def reference_decode(y, post, variant):
    """Unbounded-metric decoder with list survivors, every index emitted."""
    depth = dm.VARIANTS[variant]["depth"]
    reach = variant == "reach"
    states = range(8)
    metric = [0] * 8
    survivor = [[((0, 0, 0, 0), 0)] * depth for _ in states]
    emitted, breaks = [], []
    kappa = None
    for k in range(len(y)):
        candidates = {}
        for s in states:
            h1 = survivor[s][0][0]
            h2 = survivor[s][1][0]
            best_points = {}
            one_d = []
            for l in range(4):
                t = 16 * int(y[k][l]) - int(post[l][0]) * h1[l] - (int(post[l][1]) * h2[l] if reach else 0)
                pa = 1 if t >= 0 else -1
                pb = 2 if t >= 2048 else (-2 if t < -2048 else 0)
                qa = min(63, (abs(t - 2048 * pa) + 32) // 64)
                qb = min(63, (abs(t - 2048 * pb) + 32) // 64)
                one_d.append(((pa, qa * qa), (pb, qb * qb)))
            for b in range(4):
                subset = trellis.SUBSET[s][b]
                pattern = trellis.SUBSET_PATTERN[subset]
                halves = []
                for half_pattern in (pattern, pattern ^ 0xF):
                    types = [(half_pattern >> l) & 1 for l in range(4)]
                    halves.append((sum(one_d[l][types[l]][1] for l in range(4)),
                                   tuple(one_d[l][types[l]][0] for l in range(4))))
                best_points[b] = halves[0] if halves[0][0] <= halves[1][0] else halves[1]
                target = trellis.NEXT_STATE[s][b]
                candidates.setdefault(target, []).append((metric[s] + best_points[b][0], s, best_points[b][1]))
        new_metric, new_survivor = [0] * 8, [None] * 8
        for target in states:
            options = sorted(candidates[target], key=lambda item: item[1])
            winner = min(options, key=lambda item: item[0])
            new_metric[target] = winner[0]
            new_survivor[target] = [(winner[2], winner[1])] + survivor[winner[1]][:depth - 1]
        metric, survivor = new_metric, new_survivor

        if k < depth - 1:
            continue
        best = min(states, key=lambda s: (metric[s], s))
        if kappa is None:
            kappa = survivor[best][-1][1]
        leaving = [s for s in states if survivor[s][-1][1] == kappa]
        if leaving:
            chosen = min(leaving, key=lambda s: (metric[s], s))
            quartet = survivor[chosen][-1][0]
            breaks.append(False)
        else:
            quartet = survivor[best][-1][0]
            breaks.append(True)
            pattern = sum(1 << l for l in range(4) if quartet[l] % 2 == 0)
            sigma, sigma1 = survivor[best][-1][1], survivor[best][-2][1]
            if kappa % 2 == sigma % 2:
                branches = [b for b in range(4) if trellis.NEXT_STATE[kappa][b] == sigma1]
            else:
                branches = [b for b in range(4) if trellis.NEXT_STATE[kappa][b] % 2 == sigma1 % 2]
            options = []
            for b in branches:
                subset = trellis.SUBSET[kappa][b]
                for half in (0, 1):
                    candidate = trellis.SUBSET_PATTERN[subset] ^ (0xF * half)
                    options.append((bin(candidate ^ pattern).count("1"), b, half, candidate))
            _, _, _, candidate = min(options)
            change = {-1: 0, 1: 0, -2: -1, 0: 1, 2: 1}
            quartet = tuple(change[quartet[l]] if ((candidate ^ pattern) >> l) & 1 else quartet[l]
                            for l in range(4))
        subset = trellis.subset_of_quartet(quartet)
        kappa = trellis.NEXT_STATE[kappa][trellis.branch_of(kappa, subset)]
        emitted.append(quartet)
    return np.array(emitted), np.array(breaks)


# -----------------------------------------------------------------------------
# Stimulus
# -----------------------------------------------------------------------------
def random_coefficients(rng, variant, scale=1.0):
    coefficients = rm.reset_coefficients(variant)
    coefficients["ffe"] = rng.integers(-int(1500 * scale), int(1500 * scale) + 1, (4, 16))
    coefficients["ffe"][:, 2] = rng.integers(6000, 10000, 4)
    coefficients["gain"] = rng.integers(4000, 12000, 4)
    coefficients["echo"] = rng.integers(-2 ** 17, 2 ** 17, coefficients["echo"].shape)
    coefficients["next"] = rng.integers(-2 ** 17, 2 ** 17, (4, 3, 64))
    coefficients["dfe"] = rng.integers(-2 ** 13, 2 ** 13, (4, 17))
    coefficients["dfe"][:, 0] = 0
    return coefficients


def channel(rng, n, variant, post, noise):
    """Logical y of trellis-coded data through a postcursor channel."""
    quartets, _ = trellis.encode(rng, n)
    quartets = quartets.astype(np.int64)
    y = 128 * quartets
    for i in range(post.shape[1]):
        earlier = np.zeros_like(quartets)
        earlier[i + 1:] = quartets[:n - i - 1]
        y = y + (post[:, i] * earlier) // 16
    y = y + np.round(rng.normal(0.0, noise, y.shape)).astype(np.int64)
    return np.clip(y, -2048, 2047), quartets


# -----------------------------------------------------------------------------
# Operators and FIR parts
# -----------------------------------------------------------------------------
def test_rounding_and_saturation():
    values = np.array([-25, -24, -9, -8, -7, 7, 8, 9, 23, 24])
    assert rm.rnd(values, 4).tolist() == [rnd(int(v), 4) for v in values]
    assert rm.rnd(np.array([-8, 8, -24]), 4).tolist() == [0, 1, -1]
    assert rm.sat(np.array([-5000, -2048, 2047, 5000]), 12).tolist() == [-2048, -2048, 2047, 2047]


@pytest.mark.parametrize("variant", VARIANTS)
def test_ffe_matches_scalar_sum(variant):
    rng = np.random.default_rng(11)
    x = rng.integers(-512, 512, (120, 4))
    x[5:9] = -512
    x[30:34] = 511
    coefficients = rng.integers(-2 ** 15, 2 ** 15, (4, 16))
    coefficients[0] = 2 ** 15 - 1
    coefficients[1] = -2 ** 15
    assert np.array_equal(rm.ffe(x, coefficients), np.array(reference_ffe(x, coefficients)))
    assert rm.ffe(x, coefficients)[:, :2].min() == -2 ** 15
    assert rm.ffe(x, coefficients)[:, :2].max() == 2 ** 15 - 1


@pytest.mark.parametrize("variant,align", [("edge", 0), ("edge", 5), ("reach", 2), ("reach", 7)])
def test_replicas_match_scalar_sum(variant, align):
    rng = np.random.default_rng(12 + align)
    coefficients = random_coefficients(rng, variant)
    tx = rng.integers(-2, 3, (90, 4))
    tx[20:80] = 2
    coefficients["echo"][1] = 2 ** 17 - 1
    echo, near = reference_replicas(tx, coefficients["echo"], coefficients["next"], align)
    assert np.array_equal(rm.echo_replica(tx, coefficients["echo"], align), np.array(echo))
    assert np.array_equal(rm.next_replica(tx, coefficients["next"], align), np.array(near))
    assert rm.echo_replica(tx, coefficients["echo"], align)[:, 1].max() == 2 ** 19 - 1


# -----------------------------------------------------------------------------
# Front end, sum and tail DFE
# -----------------------------------------------------------------------------
@pytest.mark.parametrize("variant,dc_en,trellis_en", [("edge", 0, 0), ("edge", 1, 1), ("reach", 1, 0),
                                                      ("reach", 0, 1)])
def test_path_matches_scalar_reference(variant, dc_en, trellis_en):
    rng = np.random.default_rng(20 + dc_en + 2 * trellis_en)
    n = 160
    coefficients = random_coefficients(rng, variant, scale=0.3)
    coefficients["echo"] //= 64
    coefficients["next"] //= 64
    coefficients["dfe"] //= 4
    adc = np.clip(rng.integers(-200, 200, (n, 4)) + 250, -512, 511)
    adc[50:60, 0] = 511
    tx = rng.integers(-2, 3, (n, 4))
    config = dict(rm.reset_config(), dc_en=dc_en, trellis_en=trellis_en, dc_step=200, align_delay=3)
    r_echo = rm.echo_replica(tx, coefficients["echo"], 3)
    r_next = rm.next_replica(tx, coefficients["next"], 3)
    words = rm.equalize(adc, r_echo, r_next, config, coefficients, variant)
    reference = reference_path(adc, r_echo, r_next, config, coefficients, variant)
    for name in ("x", "s", "z", "y", "d", "b", "e"):
        assert np.array_equal(words[name], reference[name]), name
    assert np.abs(words["b"]).max() == (2 if trellis_en else 1)
    if dc_en:
        assert np.any(words["x"] != adc)


def test_dc_loop_with_zero_step_equals_open_path():
    rng = np.random.default_rng(30)
    n = 2000
    coefficients = random_coefficients(rng, "edge", scale=0.3)
    adc = rng.integers(-512, 512, (n, 4))
    tx = rng.integers(-2, 3, (n, 4))
    r_echo = rm.echo_replica(tx, coefficients["echo"], 0)
    r_next = rm.next_replica(tx, coefficients["next"], 0)
    words = {}
    for dc_en in (0, 1):
        config = dict(rm.reset_config(), dc_en=dc_en, dc_step=0)
        words[dc_en] = rm.equalize(adc, r_echo, r_next, config, coefficients, "edge")
    for name in ("x", "s", "z", "y", "d", "b", "e"):
        assert np.array_equal(words[0][name], words[1][name]), name


def test_dc_estimate_settles():
    n = 4000
    adc = np.full((n, 4), 100)
    coefficients = rm.reset_coefficients("edge")
    config = dict(rm.reset_config(), dc_en=1, dc_step=255)
    zero = np.zeros((n, 4), dtype=np.int64)
    words = rm.equalize(adc, zero, zero, config, coefficients, "edge")

    # x = 100 gives z = 200 and e = 72, so the first update raises dc by one step
    assert words["dc"][8].tolist() == [0] * 4
    assert words["dc"][9].tolist() == [255] * 4
    assert words["dc"][10].tolist() == [510] * 4
    assert np.all(np.diff(words["dc"][:1500, 0]) >= 0)

    # the loop drives e to zero, which is x = 64
    settled = rm.rnd(words["dc"][-200:], 14)
    assert np.all(np.abs(settled - 36) <= 1)
    assert np.all(np.abs(words["x"][-200:] - 64) <= 1)


def test_dc_estimate_saturates():
    n = 34000
    adc = np.full((n, 4), -100)
    coefficients = rm.reset_coefficients("edge")
    coefficients["ffe"][:, 2] = -8192
    config = dict(rm.reset_config(), dc_en=1, dc_step=255)
    zero = np.zeros((n, 4), dtype=np.int64)
    words = rm.equalize(adc, zero, zero, config, coefficients, "edge")
    assert words["dc"].max() == 2 ** 23 - 1
    assert words["dc"][-1].tolist() == [2 ** 23 - 1] * 4
    assert words["x"][-1].tolist() == [-512] * 4


def test_deskew_map_and_inversion():
    rng = np.random.default_rng(31)
    n = 40
    y = rng.integers(-2048, 2048, (n, 4))
    y[10, 2] = -2048
    dfe = rng.integers(-2 ** 13, 2 ** 13, (4, 17))
    config = dict(rm.reset_config(), map_phys=[2, 2, 0, 1], map_invert=[1, 0, 0, 1], skew=[0, 3, 5, 0])
    y_log, fd = rm.pair_map(y, dfe, config, "reach")
    assert y_log[15, 0] == 2047
    assert y_log[15, 1] == -2048
    for logical, physical in enumerate([2, 2, 0, 1]):
        delay = [0, 3, 5, 0][physical]
        sign_value = -1 if [1, 0, 0, 1][logical] else 1
        assert y_log[:delay, logical].tolist() == [0] * delay
        expected = np.clip(sign_value * y[:n - delay, physical], -2048, 2047)
        assert np.array_equal(y_log[delay:, logical], expected)
        assert fd[logical].tolist() == dfe[physical, 1:3].tolist()


# -----------------------------------------------------------------------------
# Gain control and phase
# -----------------------------------------------------------------------------
@pytest.mark.parametrize("settings", [
    dict(agc_en=1, agc_win_log2=4, ovl_win_log2=5, ovl_thresh=3, agc_attack=3, agc_target=200, agc_hyst=10),
    dict(agc_en=1, agc_win_log2=2, ovl_win_log2=4, ovl_thresh=1, agc_attack=1, agc_target=100, agc_hyst=0),
    dict(agc_en=0, agc_win_log2=4, ovl_win_log2=4, ovl_thresh=2),
    dict(agc_en=1, agc_win_log2=6, ovl_win_log2=4, ovl_thresh=0, agc_target=50, agc_hyst=255),
    dict(agc_en=1, gain_ovr_en=1, gain_ovr=[3, 31, 0, 17], agc_win_log2=4, ovl_win_log2=4, ovl_thresh=1),
])
def test_gain_control_matches_counter_reference(settings):
    rng = np.random.default_rng(40)
    n = 4000
    adc = rng.integers(-512, 512, (n, 4))
    level = np.repeat(rng.integers(10, 500, n // 256 + 1), 256)[:n]
    x = (rng.integers(-1, 2, (n, 4)) * level[:, None]).clip(-512, 511)
    burst = rng.random((n, 4)) < 0.02
    adc[burst] = np.where(rng.random(burst.sum()) < 0.5, -512, 511)
    config = dict(rm.reset_config(), **settings)
    gains = rm.gain_control(adc, x, config)
    codes, events = reference_gain(adc, x, config)
    assert np.array_equal(gains["codes"], codes)
    assert np.array_equal(gains["ovl_events"], events)
    if settings.get("agc_en") and not settings.get("gain_ovr_en"):
        assert len(np.unique(codes)) > 2


def test_attack_wins_over_level_step():
    n = 64
    adc = np.zeros((n, 4), dtype=np.int64)
    adc[:8, 0] = 511
    x = np.zeros((n, 4), dtype=np.int64)
    config = dict(rm.reset_config(), agc_en=1, agc_win_log2=4, ovl_win_log2=4, ovl_thresh=8, agc_attack=3,
                  agc_target=100, agc_hyst=8)
    codes = rm.gain_control(adc, x, config)["codes"]
    assert codes[15].tolist() == [13, 17, 17, 17]
    assert codes[31].tolist() == [14, 18, 18, 18]


def test_pga_follows_sample_by_three_clocks():
    n = 80
    adc = np.zeros((n, 4), dtype=np.int64)
    config = dict(rm.reset_config(), agc_en=1, agc_win_log2=4, ovl_win_log2=10, agc_target=100)
    coefficients = rm.reset_coefficients("edge")
    result = rm.simulate(adc, adc, config, coefficients, "edge")
    assert result["pga"][:18, 0].tolist() == [16] * 18
    assert result["pga"][18:34, 0].tolist() == [17] * 16
    assert result["pga"][34, 0] == 18


def test_phase_steps_toward_override():
    config = dict(rm.reset_config(), phase_ovr_en=1, phase_ovr=64)
    codes = rm.phase_codes(70, 0, config)
    assert codes[:3].tolist() == [0, 1, 2]
    assert codes[64] == 64 and codes[69] == 64
    config["phase_ovr"] = 65
    codes = rm.phase_codes(70, 0, config)
    assert codes[:3].tolist() == [0, 127, 126]
    assert codes[63] == 65 and codes[69] == 65
    config["phase_ovr_en"] = 0
    assert rm.phase_codes(10, 37, config).tolist() == [37] * 10


# -----------------------------------------------------------------------------
# Decoder
# -----------------------------------------------------------------------------
def test_nearest_points_and_metric_boundaries():
    target = np.array([-2049, -2048, -1, 0, 2047, 2048])
    point_a, point_b = dm.nearest_points(target)
    assert point_a.tolist() == [-1, -1, -1, 1, 1, 1]
    assert point_b.tolist() == [-2, 0, 0, 0, 0, 2]
    error = np.array([0, 31, 32, 95, 96, 3999, 4000, 4063, 9999])
    assert dm.metric_1d(error, 0).tolist() == [0, 0, 1, 1, 4, 3844, 3969, 3969, 3969]
    assert dm.metric_1d(-error, 0).tolist() == dm.metric_1d(error, 0).tolist()


def test_equal_halves_choose_a_type():
    target = np.full((8, 4), 1024)
    metric, quartet = dm.branch_metrics(target)
    assert (metric == 4 * 16 * 16).all()
    for state in range(8):
        for branch in range(4):
            pattern = trellis.pattern_of(quartet[state, branch])
            assert pattern == trellis.SUBSET_PATTERN[trellis.SUBSET[state][branch]]
    target[:, 1] = 1100
    metric, quartet = dm.branch_metrics(target)
    b_type = trellis.pattern_of(quartet) ^ np.array(trellis.SUBSET_PATTERN)[np.array(trellis.SUBSET)]
    assert set(np.unique(b_type).tolist()) == {0, 0xF}


def test_predecessor_order():
    for state in range(8):
        parity = 1 if state >= 4 else 0
        assert dm.PRED_STATE[state].tolist() == [2 * k + parity for k in range(4)]
        assert dm.PRED_BRANCH[state].tolist() == [state % 4] * 4


@pytest.mark.parametrize("variant", VARIANTS)
def test_noiseless_channel_is_recovered(variant):
    rng = np.random.default_rng(50)
    post = 16 * rng.integers(-60, 61, (4, dm.VARIANTS[variant]["post"]))
    y, quartets = channel(rng, 6000, variant, post, 0.0)
    stats = {}
    rx, valid, path_break = dm.decode(y, post, np.ones(len(y), dtype=bool), variant, check=True, stats=stats)
    depth = dm.VARIANTS[variant]["depth"]
    assert valid.sum() == len(y) - depth + 1
    assert np.array_equal(rx[valid], quartets[valid])
    assert path_break.sum() == 0
    assert stats["path_breaks"] == 0


@pytest.mark.parametrize("variant", VARIANTS)
def test_decoder_matches_unbounded_reference(variant):
    rng = np.random.default_rng(51)
    post = rng.integers(-900, 900, (4, dm.VARIANTS[variant]["post"]))
    y, _ = channel(rng, 1500, variant, 16 * (post // 16), 70.0)
    stats = {}
    rx, valid, path_break = dm.decode(y, post, True, variant, check=True, stats=stats)
    expected, breaks = reference_decode(y, post, variant)
    assert np.array_equal(rx[valid], expected)
    assert np.array_equal(path_break[valid], breaks)
    assert breaks.sum() > 0
    assert 0 < stats["largest_spread"] < 2 ** 16


def test_lookahead_check_is_live(monkeypatch):
    rng = np.random.default_rng(55)
    post = 16 * rng.integers(-60, 61, (4, 2))
    y, _ = channel(rng, 200, "reach", post, 30.0)
    dm.decode(y, post, True, "reach", check=True)
    original = dm.lookahead_tables

    def corrupted(*args):
        tables = original(*args)
        tables[50] += 1
        return tables

    monkeypatch.setattr(dm, "lookahead_tables", corrupted)
    with pytest.raises(AssertionError, match="index 50"):
        dm.decode(y, post, True, "reach", check=True)


@pytest.mark.parametrize("variant", VARIANTS)
def test_heavy_noise_gives_legal_sequence(variant):
    rng = np.random.default_rng(52)
    n = 8000
    y, _ = channel(rng, n, variant, np.zeros((4, 1), dtype=np.int64), 150.0)
    post = rng.integers(-500, 500, (4, 2))
    trellis_en = np.ones(n, dtype=bool)
    trellis_en[3000:3400] = False
    rx, valid, path_break = dm.decode(y, post, trellis_en, variant, check=True)
    assert path_break.sum() > 20
    assert dm.is_legal_sequence(rx, valid)
    assert not valid[3000:3400].any()


def test_run_start_ignores_earlier_samples():
    rng = np.random.default_rng(53)
    post = np.zeros((4, 1), dtype=np.int64)
    y, _ = channel(rng, 500, "edge", post, 40.0)
    junk = rng.integers(-2048, 2048, (37, 4))
    rx, valid, _ = dm.decode(y, post, True, "edge")
    rx_late, valid_late, _ = dm.decode(np.vstack([junk, y]), post, True, "edge", run_start=37)
    assert not valid_late[:37].any()
    assert np.array_equal(valid_late[37:], valid)
    assert np.array_equal(rx_late[37:], rx)


def test_path_break_correction_rule():
    # same parity, tie between halves goes to the A-type half
    corrected, branch = dm.correct_to_path(np.array([1, 0, -1, 2]), 0, 2)
    assert corrected.tolist() == [1, 0, 0, 1] and branch == 1
    corrected, branch = dm.correct_to_path(np.array([-1, 1, 0, 2]), 4, 0)
    assert corrected.tolist() == [-1, 0, 0, 1] and branch == 3

    # different parity, tie between branches goes to the lower one
    corrected, branch = dm.correct_to_path(np.array([1, 0, -1, 2]), 1, 2)
    assert corrected.tolist() == [0, 0, -1, 2] and branch == 1
    corrected, branch = dm.correct_to_path(np.array([-2, 2, 1, -1]), 3, 6)
    assert corrected.tolist() == [-2, 2, 1, 0] and branch == 0

    with pytest.raises(ValueError):
        dm.correct_to_path(np.array([1, 1, 1, 1]), 0, 1)


# -----------------------------------------------------------------------------
# Path-break rule and relock
# -----------------------------------------------------------------------------
SPEC_PATTERNS = [0b0000, 0b0010, 0b0110, 0b0100, 0b1010, 0b1000, 0b1100, 0b1110]
SPEC_REPLACE = {-1: 0, 1: 0, -2: -1, 0: 1, 2: 1}


def spec_next(state, branch):
    return branch if state % 2 == 0 else 4 + branch


def spec_subset(state, branch):
    return 2 * ((state // 2 + branch) % 4) + state % 2


def spec_rule3(entry, kappa, sigma, sigma1):
    """Correction of the best entry written from the rule text alone."""
    pattern = sum(1 << pair for pair in range(4) if entry[pair] in (-2, 0, 2))
    if kappa % 2 == sigma % 2:
        branches = [b for b in range(4) if spec_next(kappa, b) == sigma1]
    else:
        branches = [b for b in range(4) if spec_next(kappa, b) % 2 == sigma1 % 2]
    options = []
    for b in branches:
        a_type = SPEC_PATTERNS[spec_subset(kappa, b)]
        for half, half_pattern in enumerate((a_type, a_type ^ 0xF)):
            options.append((bin(pattern ^ half_pattern).count("1"), b, half, half_pattern))
    _, branch, _, target = min(options)
    corrected = [SPEC_REPLACE[entry[pair]] if ((pattern ^ target) >> pair) & 1 else entry[pair]
                 for pair in range(4)]
    return corrected, branch


def test_rule3_matches_spec_enumeration():
    rng = np.random.default_rng(57)
    parities = {True: 0, False: 0}
    for _ in range(4000):
        sigma = int(rng.integers(0, 8))
        kappa = int((sigma + rng.integers(1, 8)) % 8)
        entry_branch = int(rng.integers(0, 4))
        a_type = SPEC_PATTERNS[spec_subset(sigma, entry_branch)]
        pattern = a_type ^ (0xF * int(rng.integers(0, 2)))
        entry = [int(rng.choice([-2, 0, 2])) if (pattern >> pair) & 1 else int(rng.choice([-1, 1]))
                 for pair in range(4)]
        sigma1 = spec_next(sigma, entry_branch)

        expected, expected_branch = spec_rule3(entry, kappa, sigma, sigma1)
        corrected, branch = dm.correct_to_path(np.array(entry), kappa, sigma)
        assert corrected.tolist() == expected and branch == expected_branch, (entry, kappa, sigma)

        # emitted branch is legal and heads back to the entry's path
        reached = spec_next(kappa, branch)
        assert trellis.subset_of_quartet(corrected) == spec_subset(kappa, branch)
        if kappa % 2 == sigma % 2:
            assert reached == sigma1
        else:
            assert reached % 2 == sigma1 % 2
        parities[kappa % 2 == sigma % 2] += 1
    assert min(parities.values()) > 1000


RELOCK_SAMPLES = 400
RELOCK_BURST_START = 200
RELOCK_BURST = {"edge": 17, "reach": 25}
RELOCK_NOISE = 100.0
RELOCK_MARGIN = 4
RELOCK_SEEDS = {"edge": (1, 4), "reach": (55, 1)}


def relock_stimulus(variant, seed):
    """Ideal y = 128 * a with one Gaussian burst; returns (y, post, quartets, burst end)."""
    rng = np.random.default_rng(seed)
    quartets, _ = trellis.encode(rng, RELOCK_SAMPLES)
    quartets = quartets.astype(np.int64)
    y = 128 * quartets
    end = RELOCK_BURST_START + RELOCK_BURST[variant]
    noise = rng.normal(0.0, RELOCK_NOISE, (end - RELOCK_BURST_START, 4))
    y[RELOCK_BURST_START:end] += np.round(noise).astype(np.int64)
    y = np.clip(y, -2048, 2047)
    post = np.zeros((4, dm.VARIANTS[variant]["post"]), dtype=np.int64)
    return y, post, quartets, end


@pytest.mark.parametrize("variant,seed", [(v, s) for v in VARIANTS for s in RELOCK_SEEDS[v]])
def test_relock_after_noise_burst(variant, seed):
    y, post, quartets, end = relock_stimulus(variant, seed)
    depth = dm.VARIANTS[variant]["depth"]
    stats = {}
    rx, valid, path_break = dm.decode(y, post, True, variant, check=True, stats=stats)
    assert np.array_equal(valid, np.arange(len(y)) < len(y) - depth + 1)
    assert dm.is_legal_sequence(rx, valid)

    # the burst must reach the path-break rule
    assert path_break[RELOCK_BURST_START - depth:end].any()
    assert stats["path_breaks"] == path_break.sum()

    clean_head = np.arange(len(y)) < RELOCK_BURST_START - depth
    assert not path_break[clean_head].any()
    assert np.array_equal(rx[clean_head], quartets[clean_head])

    tail = valid & (np.arange(len(y)) >= end + RELOCK_MARGIN)
    assert tail.sum() > 100
    assert not path_break[tail].any(), f"path breaks at {np.flatnonzero(path_break & tail)[:10]}"
    wrong = np.flatnonzero(tail & (rx != quartets).any(axis=1))
    assert wrong.size == 0, f"quartet errors after the burst at {wrong[:10]}"


def test_illegal_sequence_is_detected():
    quartets, _ = trellis.encode(np.random.default_rng(54), 50)
    valid = np.ones(50, dtype=bool)
    assert dm.is_legal_sequence(quartets, valid)
    broken = quartets.astype(np.int64).copy()
    broken[20, 0] = 0 if broken[20, 0] in (-1, 1) else 1
    assert dm.first_illegal(broken, valid) in range(20, 22)
    broken[20, 0] = 3
    assert dm.first_illegal(broken, valid) == 20


def test_latency_figures():
    assert dm.lat_total("edge") == 30 and dm.lat_total("reach") == 38


# -----------------------------------------------------------------------------
# Registers
# -----------------------------------------------------------------------------
def write_regs(folder, lines):
    path = pathlib.Path(folder) / "regs.txt"
    path.write_text("\n".join(lines) + "\n")
    return path


def test_register_fields(tmp_path):
    lines = [
        "# every field",
        "W 0x0024 0xFFFFF6C9",
        "W 0x0028 0xFFFF3715",
        "W 0x002C 0xFFFFFE5A",
        "W 0x0030 0x8B150C1F",
        "W 0x0034 0xFFFFFFF5",
        "W 0x0038 0xFD5A72B7",
        "W 0x003C 0xFFF9ABCD",
        "W 0x0040 0xFFFFFF3C",
        "W 0x0020 0xFFFFFFFD",
        "W 0x0044 0xFFFF5F55",
        "W 0x0048 0x12345678",
        "W 0x004C 0xFFFF4321",
        "W 0x0050 0x0000CDEF",
        "W 0x0054 0xFFFF0000",
        "W 0x0058 0x00007009",
        "W 0x005C 0x00008765",
        "W 0x0060 0x00000123",
        "W 0x0064 0xFFF54321",
        "R 0x0044 0x00005155",
        "R 0x0064 0x00054321",
        "R 0x0024 0x000006C9",
        "R 0x0030 0x8B150C1F",
        "R 0x0018 0x00000001",
        "R 0x0000 0x4A4A0101",
        "W 0x0000 0x12345678",
        "W 0x001C 0x00000001",
        "W 0x0004 0xFFFFFFF5",
        "R 0x0004 0x00000015",
        "W 0x0008 0x00000001",
        "R 0x0018 0x00000000",
    ]
    config, _, report = rm.parse_regs(write_regs(tmp_path, lines), "reach")
    assert report["mismatches"] == [] and report["checked"] == 8
    expected = {
        "run": 1, "trellis_en": 0, "agc_en": 1, "dc_en": 0, "loc_ok": 1, "align_delay": 5,
        "map_phys": [1, 2, 0, 3], "map_invert": [0, 1, 1, 0], "skew": [5, 1, 7, 3],
        "phase_ovr": 0x5A, "phase_ovr_en": 0, "gain_ovr": [31, 12, 21, 11], "gain_ovr_en": 1,
        "freeze": 0x35, "agc_target": 0x2B7, "agc_win_log2": 7, "agc_hyst": 0x5A, "agc_attack": 1,
        "ovl_thresh": 0xABCD, "ovl_win_log2": 9, "dc_step": 0x3C,
        "mode": 1, "data_mode": 1, "adapt_en": 0x15, "timing_hold": 1, "timing_pair": 2,
        "step_t1": 0x5678, "step_t2": 0x1234,
        "steps": {"ffe": [1, 2, 3, 4], "gain": [0xF, 0xE, 0xD, 0xC], "echo": [0, 0, 0, 0], "next": [9, 0, 0, 7],
                  "dfe": [5, 6, 7, 8], "dc": [3, 2, 1, 0]},
        "leak": {"ffe": 1, "gain": 2, "echo": 3, "next": 4, "dfe": 5},
    }
    assert config == expected


def test_reset_values():
    config = rm.reset_config()
    assert (config["mode"], config["data_mode"], config["adapt_en"], config["freeze"]) == (2, 0, 0, 0)
    assert (config["step_t1"], config["step_t2"]) == (1024, 4096)
    assert config["steps"] == {"ffe": [4, 6, 8, 10], "gain": [6, 8, 10, 12], "echo": [8, 10, 12, 14],
                               "next": [8, 10, 12, 14], "dfe": [5, 7, 9, 10], "dc": [0, 0, 0, 0]}
    assert set(config["leak"].values()) == {0}
    assert config["map_phys"] == [0, 1, 2, 3] and config["map_invert"] == [0] * 4
    assert config["gain_ovr"] == [16] * 4 and config["gain_ovr_en"] == 0
    assert (config["agc_target"], config["agc_win_log2"], config["agc_hyst"], config["agc_attack"]) == (96, 10, 8, 2)
    assert (config["ovl_thresh"], config["ovl_win_log2"], config["dc_step"]) == (4, 10, 16)
    coefficients = rm.reset_coefficients("edge")
    assert coefficients["ffe"][:, 2].tolist() == [8192] * 4 and coefficients["ffe"].sum() == 4 * 8192
    assert coefficients["gain"].tolist() == [8192] * 4


def test_coefficient_window(tmp_path):
    lines = [
        "W 0x8008 0xFFFF8000",
        "W 0x803C 0x00007FFF",
        "W 0x8040 0x00008000",
        "W 0x9400 0x0000FFFF",
        "W 0x9404 0x00000001",
        "W 0x9000 0x00010000",
        "W 0xA9FC 0x0001FFFF",
        "W 0xAA00 0x00000005",
        "W 0xBAFC 0xFFFE0000",
        "W 0xBB00 0x00000007",
        "W 0xC004 0x00001FFF",
        "W 0xC000 0x00000001",
        "W 0xC040 0xFFFFE000",
        "W 0xC044 0x00000001",
        "W 0xC008 0x00002000",
        "W 0xE000 0x00000001",
        "R 0x8008 0xFFFF8000",
        "R 0x9400 0x0000FFFF",
        "R 0xBAFC 0xFFFE0000",
        "R 0xC040 0xFFFFE000",
        "R 0x8040 0x00000000",
        "R 0x9404 0x00000000",
        "W 0x0004 0x00000001",
        "W 0x0008 0x00000001",
    ]
    _, coefficients, report = rm.parse_regs(write_regs(tmp_path, lines), "edge")
    assert report["mismatches"] == [] and report["checked"] == 6
    assert coefficients["ffe"][0, 2] == -32768 and coefficients["ffe"][0, 15] == 32767
    assert coefficients["ffe"][1, 0] == 0
    assert coefficients["gain"].tolist() == [8192, 65535, 8192, 8192]
    assert coefficients["echo"][2, 127] == 131071 and coefficients["echo"][2, 0] == 0
    assert coefficients["next"][2, 2, 63] == -131072 and coefficients["next"][2].sum() == -131072
    assert coefficients["dfe"][0, 1] == 8191 and coefficients["dfe"][0, 16] == -8192
    assert coefficients["dfe"].sum() == -1
    _, coefficients, _ = rm.parse_regs(write_regs(tmp_path, lines), "reach")
    assert coefficients["echo"][2, 128] == 5


def test_regs_errors(tmp_path):
    with pytest.raises(ValueError):
        rm.parse_regs(write_regs(tmp_path, ["W 0x0004 0x1"]), "edge")
    with pytest.raises(ValueError, match="0x02C"):
        rm.parse_regs(write_regs(tmp_path, ["W 0x0004 0x1", "W 0x0008 0x1", "W 0x002C 0x140", "W 0x0008 0x1"]),
                      "edge")

    # the trace gives CTRL, ADAPT_CTRL, FREEZE and the coefficients while the path runs
    config, coefficients, _ = rm.parse_regs(write_regs(tmp_path, [
        "W 0x0004 0x1", "W 0x0008 0x1", "W 0x0044 0x1F2", "W 0x0034 0x3", "W 0x0004 0x3", "W 0x0008 0x1",
        "W 0x8000 0x5", "R 0x8000 0x5"]), "edge")
    assert (config["adapt_en"], config["freeze"], config["trellis_en"]) == (0, 0, 0)
    assert coefficients["ffe"][0, 0] == 0
    with pytest.raises(ValueError):
        rm.parse_regs(write_regs(tmp_path, ["X 0x0004", "W 0x0004 0x1", "W 0x0008 0x1"]), "edge")
    _, _, report = rm.parse_regs(write_regs(tmp_path, ["R 0x0024 0x000000E5", "W 0x0004 0x1",
                                                        "W 0x0008 0x1"]), "edge")
    assert len(report["mismatches"]) == 1


# -----------------------------------------------------------------------------
# Case comparison
# -----------------------------------------------------------------------------
def make_case(folder, variant, n, rng):
    quartets, _ = trellis.encode(rng, n)
    adc = np.clip(quartets.astype(np.int64) * 90 + rng.integers(-6, 7, (n, 4)), -512, 511)
    adc[100:130, 1] = 511
    tx = rng.integers(-2, 3, (n, 4))
    lines = ["W 0x0038 0x01105050", "W 0x003C 0x00040002", "W 0x002C 0x00000150",
             "W 0x8014 0x00000200", "W 0xA008 0xFFFFF000", "W 0x0004 0x00000007", "W 0x0008 0x00000001"]
    write_regs(folder, lines)
    config, coefficients, _ = rm.parse_regs(pathlib.Path(folder) / "regs.txt", variant)
    result = rm.simulate(adc, tx, config, coefficients, variant, phase_initial=3)
    table = np.column_stack([np.arange(n), adc, tx, result["valid"].astype(int), result["rx"], result["pga"],
                             result["phase"], np.full(n, 7), np.full(n, 2), np.zeros(n, dtype=np.int64),
                             np.full(n, -1), np.zeros(n, dtype=np.int64), result["checksums"]])
    return table, result


def write_trace(folder, table):
    (pathlib.Path(folder) / "trace.txt").write_text("\n".join(" ".join(str(v) for v in row) for row in table) + "\n")


@pytest.mark.parametrize("variant", VARIANTS)
def test_case_comparison(tmp_path, variant):
    rng = np.random.default_rng(60)
    table, result = make_case(tmp_path, variant, 1500, rng)
    assert result["valid"].sum() == 1500 - dm.lat_total(variant)
    assert len(np.unique(result["pga"][:, 1])) > 1
    write_trace(tmp_path, table)
    report = rm.run_case(tmp_path, variant)
    assert report["passed"], report
    assert report["compared"]["rx"] == 1500 - dm.lat_total(variant)
    assert report["compared"]["pga"] == 1500 and report["compared"]["phase"] == 1499
    assert report["compared"]["coef"] == 1500 and not report["engine"]

    for column, clock in ((10, 700), (9, 20), (15, 900), (18, 40), (24, 5), (26, 1300), (28, 0)):
        corrupted = table.copy()
        corrupted[clock, column] = corrupted[clock, column] + 1 if column != 9 else 1
        write_trace(tmp_path, corrupted)
        report = rm.run_case(tmp_path, variant)
        assert not report["passed"]
        assert sum(report["mismatches"].values()) == 1
        assert report["first"][0][0] == clock

    write_trace(tmp_path, table[:0])
    with pytest.raises(ValueError):
        rm.run_case(tmp_path, variant)
    write_trace(tmp_path, table[:, :19])
    with pytest.raises(ValueError, match="19 columns, 29 expected"):
        rm.run_case(tmp_path, variant)
    assert rm.main(["--variant", variant, "--case", str(tmp_path)]) != 0


@pytest.mark.parametrize("variant", VARIANTS)
def test_clean_channel_through_whole_path(variant):
    rng = np.random.default_rng(61)
    n = 1200
    quartets, _ = trellis.encode(rng, n)
    quartets = quartets.astype(np.int64)
    phys = [2, 0, 3, 1]
    invert = [0, 1, 0, 1]
    skew = [0, 2, 0, 5]
    adc = np.zeros((n, 4), dtype=np.int64)
    for logical, physical in enumerate(phys):
        lead = skew[physical]
        sign_value = -1 if invert[logical] else 1
        adc[:n - lead, physical] = sign_value * 64 * quartets[lead:, logical]
    config = dict(rm.reset_config(), trellis_en=1, map_phys=phys, map_invert=invert, skew=skew)
    result = rm.simulate(adc, np.zeros_like(adc), config, rm.reset_coefficients(variant), variant)
    latency = dm.lat_total(variant)
    assert not result["valid"][:latency].any() and result["valid"][latency:].all()
    assert np.array_equal(result["y_log"][10:n - 10], 128 * quartets[10:n - 10])
    assert np.array_equal(result["rx"][latency + 40:], quartets[40:n - latency])
    assert result["path_breaks"][-1] == 0


def test_trellis_enable_timing():
    rng = np.random.default_rng(62)
    n = 400
    quartets, _ = trellis.encode(rng, n)
    adc = 64 * quartets.astype(np.int64)
    trellis_en = np.zeros(n, dtype=bool)
    trellis_en[100:] = True
    config = dict(rm.reset_config(), trellis_en=trellis_en)
    result = rm.simulate(adc, np.zeros_like(adc), config, rm.reset_coefficients("edge"), "edge")

    # b[k] takes the five-level range from the sample whose clock c0 + k + 8 sees trellis_en
    two = np.flatnonzero(np.abs(result["b"]).max(axis=1) == 2)
    assert two.min() == 92
    assert np.array_equal(np.abs(result["b"][:92]).max(axis=1) <= 1, np.ones(92, dtype=bool))
    assert np.array_equal(result["valid"], trellis_en)
    assert np.array_equal(result["rx"][140:], quartets[110:n - 30])
