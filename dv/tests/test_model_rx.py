# =============================================================================
# test_model_rx.py
# Self-checks of the bit-exact receive model
# =============================================================================
import copy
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


def reference_ffe(w, coefficients):
    n = len(w)
    return [[sat(rnd(sum(int(coefficients[p][i]) * at(w, k + 2 - i, p) for i in range(16)), 13), 16)
             for p in range(4)] for k in range(n)]


def reference_replicas(tx, echo, near, align):
    n = len(tx)
    echo_out, next_out = [], []
    for k in range(n):
        echo_row, next_row = [], []
        for p in range(4):
            total = sum(int(echo[p][j]) * at(tx, k - 1 - align - j, p) for j in range(len(echo[p])))
            echo_row.append(sat(rnd(total, 4), 20))
            total = 0
            for q in range(3):
                source = (p + 1 + q) % 4
                total += sum(int(near[p][q][j]) * at(tx, k - 1 - align - j, source) for j in range(64))
            next_row.append(sat(rnd(total, 4), 20))
        echo_out.append(echo_row)
        next_out.append(next_row)
    return echo_out, next_out


def reference_path(adc, r_echo, r_next, config, coefficients, variant):
    """Front end, sum, FFE and tail DFE evaluated one sample and pair at a time."""
    n = len(adc)
    first = 2 if variant == "edge" else 3
    level = 2 if config["trellis_en"] or config.get("five_level", 0) else 1
    ffe, gain, dfe = coefficients["ffe"], coefficients["gain"], coefficients["dfe"]
    words = {name: [[0] * 4 for _ in range(n)] for name in ("x", "w", "s", "z", "y", "d", "b", "e")}
    for p in range(4):
        dc = 0
        ws = {}

        def w_of(k):
            return ws.get(k, 0)

        for k in range(n + 2):
            # x is produced two samples ahead of the FFE output that needs it
            j = k
            if j < n:
                if config["dc_en"] and j - 9 >= 0:
                    dc = max(-(1 << 23), min((1 << 23) - 1, dc + sign(words["e"][j - 9][p]) * config["dc_step"]))
                x = sat(int(adc[j][p]) - rnd(dc, 14), 10) if config["dc_en"] else sat(int(adc[j][p]), 10)
                ws[j] = sat(16 * x - int(r_echo[j][p]) - int(r_next[j][p]), 14)
                words["x"][j][p] = x
                words["w"][j][p] = ws[j]
            m = k - 2
            if m < 0:
                continue
            s = sat(rnd(sum(int(ffe[p][i]) * w_of(m + 2 - i) for i in range(16)), 13), 16)
            z = sat(rnd(s * int(gain[p]), 16), 12)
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
    per_clock = np.ndim(config["agc_en"]) > 0
    for k in range(len(adc)):
        # the clock c0 + k + 2 decides on sample k
        agc_en = int(config["agc_en"][min(k + 2, len(adc) - 1)]) if per_clock else config["agc_en"]
        for p in range(4):
            count[p] += int(adc[k][p]) in (-512, 511)
            total[p] += abs(int(x[k][p]))
        ovl_end = (k % ovl_size) == ovl_size - 1
        agc_end = (k % agc_size) == agc_size - 1
        over = [ovl_end and config["ovl_thresh"] != 0 and count[p] >= config["ovl_thresh"] for p in range(4)]
        if any(over):
            event_count += 1
        for p in range(4):
            attack = over[p] and agc_en
            if attack:
                code[p] = max(0, code[p] - config["agc_attack"])
            elif agc_end and agc_en:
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
    w = rng.integers(-2 ** 13, 2 ** 13, (120, 4))
    w[5:9] = -2 ** 13
    w[30:34] = 2 ** 13 - 1
    coefficients = rng.integers(-2 ** 15, 2 ** 15, (4, 16))
    coefficients[0] = 2 ** 15 - 1
    coefficients[1] = -2 ** 15
    assert np.array_equal(rm.ffe(w, coefficients), np.array(reference_ffe(w, coefficients)))
    assert rm.ffe(w, coefficients)[:, :2].min() == -2 ** 15
    assert rm.ffe(w, coefficients)[:, :2].max() == 2 ** 15 - 1

    # cursor alone at 1.0 passes w through, 16 times the ADC word
    flat = np.zeros((4, 16), dtype=np.int64)
    flat[:, 2] = 8192
    assert np.array_equal(rm.ffe(w, flat), w)


def test_residual_saturates_with_its_sign():
    x = np.array([[511, -512, 100, 0], [511, -512, -100, 5]])
    r_echo = np.array([[-1, -1, 0, 2 ** 19 - 1], [0, 0, 9000, -8]])
    r_next = np.array([[0, 0, -2 ** 19, 0], [-100, 100, 0, 0]])
    assert rm.residual(x, r_echo, r_next).tolist() == [[8177, -8191, 8191, -8192], [8191, -8192, -8192, 88]]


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
@pytest.mark.parametrize("variant,dc_en,trellis_en,five_level", [("edge", 0, 0, 0), ("edge", 1, 1, 0),
                                                                 ("reach", 1, 0, 1), ("reach", 0, 1, 1)])
def test_path_matches_scalar_reference(variant, dc_en, trellis_en, five_level):
    rng = np.random.default_rng(20 + dc_en + 2 * trellis_en)
    n = 160
    coefficients = random_coefficients(rng, variant, scale=0.3)
    coefficients["echo"] //= 64
    coefficients["next"] //= 64
    coefficients["dfe"] //= 4
    adc = np.clip(rng.integers(-200, 200, (n, 4)) + 250, -512, 511)
    adc[50:60, 0] = 511
    tx = rng.integers(-2, 3, (n, 4))
    config = dict(rm.reset_config(), dc_en=dc_en, trellis_en=trellis_en, five_level=five_level, dc_step=200,
                  align_delay=3)
    r_echo = rm.echo_replica(tx, coefficients["echo"], 3)
    r_next = rm.next_replica(tx, coefficients["next"], 3)
    words = rm.equalize(adc, r_echo, r_next, config, coefficients, variant)
    reference = reference_path(adc, r_echo, r_next, config, coefficients, variant)
    for name in ("x", "w", "s", "z", "y", "d", "b", "e"):
        assert np.array_equal(words[name], reference[name]), name
    assert np.abs(words["b"]).max() == (2 if trellis_en or five_level else 1)
    assert np.abs(words["w"]).max() < 2 ** 13, "the residual must not saturate here"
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


def test_agc_enable_per_clock():
    rng = np.random.default_rng(41)
    n = 4000
    adc = rng.integers(-512, 512, (n, 4))
    level = np.repeat(rng.integers(10, 500, n // 256 + 1), 256)[:n]
    x = (rng.integers(-1, 2, (n, 4)) * level[:, None]).clip(-512, 511)
    burst = rng.random((n, 4)) < 0.02
    adc[burst] = np.where(rng.random(burst.sum()) < 0.5, -512, 511)
    agc_en = np.ones(n, dtype=np.int64)
    agc_en[1000:2500] = 0
    agc_en[17] = 0
    config = dict(rm.reset_config(), agc_en=agc_en, agc_win_log2=4, ovl_win_log2=5, ovl_thresh=3, agc_attack=1,
                  agc_target=150, agc_hyst=10)
    gains = rm.gain_control(adc, x, config)
    codes, _ = reference_gain(adc, x, config)
    assert np.array_equal(gains["codes"], codes)
    assert np.array_equal(gains["codes"][998:2498], np.repeat(gains["codes"][997:998], 1500, axis=0))
    always = rm.gain_control(adc, x, dict(config, agc_en=1))["codes"]
    assert len(np.unique(always[998:2498, 0])) > 3 and len(np.unique(codes[2498:, 0])) > 3
    # sample 15 ends a window and is decided in clock 17, where the AGC is off
    assert np.array_equal(gains["codes"][15], gains["initial"])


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


@pytest.mark.parametrize("variant", VARIANTS)
def test_decoder_postcursors_per_step(variant):
    rng = np.random.default_rng(56)
    post = rng.integers(-900, 900, (4, dm.VARIANTS[variant]["post"]))
    y, _ = channel(rng, 800, variant, 16 * (post // 16), 60.0)
    fixed = dm.decode(y, post, True, variant, check=True)
    stepped = dm.decode(y, np.repeat(post[None], len(y), axis=0), True, variant, check=True)
    for first, second in zip(fixed, stepped):
        assert np.array_equal(first, second)

    # a change from step 400 on only moves decisions that depend on steps 400 or later
    changed = np.repeat(post[None], len(y), axis=0)
    changed[400:] += 300
    rx, valid, _ = dm.decode(y, changed, True, variant, check=True)
    depth = dm.VARIANTS[variant]["depth"]
    assert np.array_equal(rx[:400 - depth], fixed[0][:400 - depth])
    assert not np.array_equal(rx[400:], fixed[0][400:])
    with pytest.raises(ValueError):
        dm.decode(y, changed[:-1], True, variant)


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
        "R 0x0064 0x00150021",
        "R 0x0024 0x000006C9",
        "R 0x0030 0x8B150C1F",
        "R 0x0018 0x00000001",
        "R 0x0000 0x4A4A0101",
        "W 0x0000 0x12345678",
        "W 0x001C 0x00000001",
        "W 0x0004 0xFFFFFFF5",
        "R 0x0004 0x000000F5",
        "W 0x0180 0xFFFFFF9C",
        "W 0x0184 0xFFFFFFFF",
        "W 0x0188 0x00000001",
        "R 0x0180 0x0000009C",
        "R 0x0184 0xFF0F7777",
        "W 0x0124 0xF7403F25",
        "W 0x0128 0xABCD1234",
        "W 0x0014 0xFFFFFFA5",
        "R 0x0124 0x17403F25",
        "R 0x0014 0x000001A5",
        "W 0x0008 0x00000001",
        "R 0x0018 0x00000000",
    ]
    config, _, report = rm.parse_regs(write_regs(tmp_path, lines), "reach")
    assert report["mismatches"] == [] and report["checked"] == 12
    expected = {
        "run": 1, "trellis_en": 0, "five_level": 1, "agc_en": 1, "dc_en": 0, "loc_ok": 1, "align_delay": 5,
        "map_phys": [1, 2, 0, 3], "map_invert": [0, 1, 1, 0], "skew": [5, 1, 7, 3],
        "phase_ovr": 0x5A, "phase_ovr_en": 0, "gain_ovr": [31, 12, 21, 11], "gain_ovr_en": 1,
        "freeze": 0x35, "agc_target": 0x2B7, "agc_win_log2": 7, "agc_hyst": 0x5A, "agc_attack": 1,
        "ovl_thresh": 0xABCD, "ovl_win_log2": 9, "dc_step": 0x3C, "rho_trk": 0x9C,
        "mode": 1, "data_mode": 1, "adapt_en": 0x15, "timing_hold": 1, "timing_pair": 2,
        "step_t1": 0x5678, "step_t2": 0x1234,
        "steps": {"ffe": [1, 2, 3, 4], "gain": [0xF, 0xE, 0xD, 0xC], "echo": [0, 0, 0, 0], "next": [9, 0, 0, 7],
                  "dfe": [5, 6, 7, 8], "dc": [3, 2, 1, 0]},
        "leak": {"ffe": 1, "gain": 2, "echo": 0, "next": 0, "dfe": 0x15},
        "monitor": {"imp_level": 0x25, "imp_count": 0x3F, "imp_length": 0x40, "prop_run": 7, "imp_en": 1,
                    "mse_alarm": 0x1234, "mse_win_log2": 10, "retrain_windows": 4, "thresh_retrain": 4096,
                    "thresh_signal": 1638},
        "irq_mask": 0x1A5,
    }
    assert config == expected


def test_reset_values():
    config = rm.reset_config()
    assert (config["mode"], config["data_mode"], config["adapt_en"], config["freeze"]) == (2, 0, 0, 0)
    assert (config["step_t1"], config["step_t2"]) == (1024, 4096)
    assert config["steps"] == {"ffe": [8, 10, 12, 13], "gain": [6, 8, 10, 12], "echo": [3, 4, 7, 10],
                               "next": [5, 6, 8, 10], "dfe": [5, 7, 9, 11], "dc": [0, 0, 0, 0]}
    assert (config["five_level"], config["rho_trk"]) == (0, 0)
    registers = rm.RegisterFile("edge")
    assert registers.read(rm.REG_TIMING_CFG1) == (True, False, 0)
    assert registers.read(rm.REG_SEARCH_CFG) == (True, False, 0x0800_0000)
    assert registers.read(rm.REG_CLASS_STATUS) == (False, False, 0)
    assert not registers.write(rm.REG_CLASS_STATUS, 1)
    assert config["leak"] == {"ffe": 0, "gain": 0, "echo": 0, "next": 0, "dfe": 0x1E}
    assert [rm.tail_leak(step, config["leak"]["dfe"]) for step in config["steps"]["dfe"]] == [3, 5, 7, 9]
    assert config["map_phys"] == [0, 1, 2, 3] and config["map_invert"] == [0] * 4
    assert config["gain_ovr"] == [16] * 4 and config["gain_ovr_en"] == 0
    assert (config["agc_target"], config["agc_win_log2"], config["agc_hyst"], config["agc_attack"]) == (72, 10, 8, 2)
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
                             np.full(n, -1), np.zeros(n, dtype=np.int64), result["checksums"], result["irq"],
                             result["held_checksums"][:, rm.HELD_ORDER]])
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
    assert report["compared"]["coef"] == 1500 and report["compared"]["held"] == 1500 and not report["engine"]

    for column, clock in ((10, 700), (9, 20), (15, 900), (18, 40), (24, 5), (26, 1300), (28, 0), (29, 800),
                          (30, 300), (31, 1100), (32, 60)):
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
    with pytest.raises(ValueError, match="19 columns, 33 expected"):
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


@pytest.mark.parametrize("use_engine", [False, True])
def test_five_level_control_without_trellis(use_engine):
    rng = np.random.default_rng(63)
    n = 400
    quartets, _ = trellis.encode(rng, n)
    adc = 64 * quartets.astype(np.int64)
    five_level = np.zeros(n, dtype=np.int64)
    five_level[100:300] = 1
    config = dict(rm.reset_config(), five_level=five_level)
    result = rm.simulate(adc, np.zeros_like(adc), config, rm.reset_coefficients("edge"), "edge",
                         use_engine=use_engine)

    # M follows CTRL.five_level held in clock c0 + k + 8, and the decoder stays off
    wide = np.abs(result["b"]).max(axis=1) == 2
    assert np.flatnonzero(wide).min() == 92 and np.flatnonzero(wide).max() == 291
    assert np.array_equal(result["b"][92:292], quartets[92:292])
    assert not result["valid"].any()


# -----------------------------------------------------------------------------
# Adaptation references
# -----------------------------------------------------------------------------
class DirectGenerator:
    """Reference generator walked bit by bit with a 33-bit state register."""

    TAPS = [(27, 4, 15), (3, 8, 17), (11, 5, 26), (19, 2, 30)]

    def __init__(self, master, reference=0):
        self.tap = 20 if master else 13
        self.reference = reference
        self.mode = "acquire"
        self.state = 0
        self.newest = None
        self.run = 0
        self.count = 0
        self.misses = 0
        self.known = {}

    @property
    def locked(self):
        return self.mode == "locked"

    def predict(self, state):
        return ((state >> (self.tap - 1)) ^ (state >> 32)) & 1

    def shift(self, bit, index):
        self.state = ((self.state << 1) | bit) & ((1 << 33) - 1)
        self.newest = index
        self.known[index] = bit

    def symbol_of_state(self, logical):
        zero, first, second = self.TAPS[logical]
        if (self.state >> zero) & 1:
            return 0
        return -1 if ((self.state >> first) ^ (self.state >> second)) & 1 else 1

    def observe(self, index, value):
        if self.mode == "acquire":
            # zero flags shift in as s[index - Z]; Z more steps give the state after step index
            self.state = ((self.state << 1) | int(value == 0)) & ((1 << 33) - 1)
            self.run += 1
            if self.run == 33:
                zero = self.TAPS[self.reference][0]
                self.known = {index - zero - k: (self.state >> k) & 1 for k in range(33)}
                self.newest = index - zero
                for position in range(index - zero + 1, index + 1):
                    self.shift(self.predict(self.state), position)
                self.mode = "verify"
                self.count = self.misses = 0
            return
        self.shift(self.predict(self.state), index)
        self.count += 1
        self.misses += int(value != self.symbol_of_state(self.reference))
        if self.mode == "verify":
            if self.count == 64:
                self.mode = "locked" if self.misses <= 4 else "acquire"
                self.run = self.count = self.misses = 0
        elif self.misses == 64:
            self.mode = "acquire"
            self.run = self.count = self.misses = 0
        elif self.count == 256:
            self.count = self.misses = 0

    def bit(self, index):
        if index not in self.known:
            state, position = self.state, self.newest
            while position < index:
                bit = self.predict(state)
                state = ((state << 1) | bit) & ((1 << 33) - 1)
                position += 1
                self.known.setdefault(position, bit)
        return self.known[index]

    def symbol(self, logical, index):
        zero, first, second = self.TAPS[logical]
        if self.bit(index - zero):
            return 0
        return -1 if self.bit(index - first) ^ self.bit(index - second) else 1



def field(word, shift, bits):
    return (int(word) >> shift) & ((1 << bits) - 1)


# guard bits G and the range of the held value C of each class
HELD = {"ffe": (15, -2 ** 30, 2 ** 30 - 1), "gain": (6, 0, 2 ** 22 - 1), "echo": (9, -2 ** 26, 2 ** 26 - 1),
        "next": (9, -2 ** 26, 2 ** 26 - 1), "dfe": (9, -2 ** 22, 2 ** 22 - 1)}


def used(value, name):
    return value // 2 ** HELD[name][0]


def reference_adaptive(adc, tx, words, regs, coefficients, variant, writes, master, hold=None, held=None,
                       loads=None):
    """Whole path with adaptation, one clock and one coefficient at a time.

    words holds the CTRL, ADAPT_CTRL and FREEZE words of clocks -1 .. n-1
    (index c + 1), regs the fixed register words. Coefficients are kept as
    held values C, a full copy per clock, and every product reads floor(C / 2^G)
    of the copy of the clock named for it. coefficients and writes carry used
    values, and held, when given, the held start values instead. hold gives
    the impulse hold of clocks 0 .. n-1 (none when None). loads lists the
    writes of the load path per clock as (pair, index, ffe, dfe, gain or None).
    """
    n = len(adc)
    taps = 128 if variant == "edge" else 192
    first = 2 if variant == "edge" else 3
    align = field(regs[0x020], 0, 3)
    phys = [field(regs[0x024], 2 * l, 2) for l in range(4)]
    invert = [field(regs[0x024], 8 + l, 1) for l in range(4)]
    skew = [field(regs[0x028], 4 * p, 3) for p in range(4)]
    dc_step = field(regs[0x040], 0, 8)
    t1, t2 = field(regs[0x048], 0, 16), field(regs[0x048], 16, 16)
    steps = {name: [field(regs[offset], 4 * stage, 4) for stage in range(4)]
             for name, offset in (("ffe", 0x4C), ("gain", 0x50), ("echo", 0x54), ("next", 0x58), ("dfe", 0x5C),
                                  ("dc", 0x60))}
    leak_ffe, leak_gain = field(regs[0x064], 0, 4), field(regs[0x064], 4, 4)
    offset, tail_enable = field(regs[0x064], 16, 4), field(regs[0x064], 20, 1)
    offset -= 16 if offset >= 8 else 0
    ctrl, adapt, freeze = words

    # dwell count and stage of every clock, index c + 1
    stage = []
    dwell = 0
    for c in range(-1, n):
        mode = field(adapt[c + 1], 0, 2)
        mode_before = field(adapt[c], 0, 2)
        into_decision = mode_before == 1 and mode >= 2
        if c <= 0 or (mode != mode_before and not into_decision):
            dwell = 0
        else:
            dwell = min(dwell + 1, 2 ** 21 - 1)
        if field(adapt[c + 1], 2, 1):
            stage.append(3)
        else:
            stage.append(0 if dwell < 16 * t1 else (1 if dwell < 16 * t2 else 2))

    def tsym(k, p):
        return int(tx[k][p]) if 0 <= k < n else 0

    if held is None:
        held = {name: np.array(value, dtype=np.int64) * 2 ** HELD[name][0] for name, value in coefficients.items()}
    state = {name: np.array(value, dtype=np.int64).tolist() for name, value in held.items()}
    history = []
    out = {name: [[0] * 4 for _ in range(n)] for name in ("x", "w", "s", "z", "y", "d", "b", "e", "r", "phi",
                                                          "r_echo", "r_next", "tau")}
    sums, held_sums, locks = [], [], []
    clamped = [0]
    counts = {"gain_skips": 0, "tail_drains": 0}
    dc = [0] * 4
    x_done = 0
    gen = DirectGenerator(master)

    def copy_of(clock):
        return history[max(clock, 0)]

    def tap(clock, name, p, *index):
        value = copy_of(clock)[name][p]
        for item in index:
            value = value[item]
        return used(value, name)

    def w_of(j, p):
        return out["w"][j][p] if 0 <= j < x_done else 0

    for c in range(n):
        history.append(copy.deepcopy(state))
        locked = gen.mode == "locked"
        locks.append(locked)

        # checksums by the test plan's index rule, of the used and of the held values
        for view, out_sums in ((lambda value, name: used(value, name), sums), (lambda value, name: value, held_sums)):
            total = [0] * 5
            for p in range(4):
                total[0] += sum((p * 16 + i + 1) * view(state["ffe"][p][i], "ffe") for i in range(16))
                total[1] += (p + 1) * view(state["gain"][p], "gain")
                total[2] += sum((p * taps + j + 1) * view(state["echo"][p][j], "echo") for j in range(taps))
                total[3] += sum((p * 192 + 64 * q + j + 1) * view(state["next"][p][q][j], "next")
                                for q in range(3) for j in range(64))
                total[4] += sum((p * 16 + post) * view(state["dfe"][p][post], "dfe") for post in range(1, 17))
            out_sums.append(total)

        # sample c - 8, with x produced as far as it needs
        k = c - 8
        if k >= 0:
            while x_done <= min(k + 2, n - 1):
                # the DC step of clock u takes the controls, hold, lock and stage of clock u - 1
                u = x_done
                mode_before = field(adapt[u], 0, 2)
                if (u >= 9 and field(ctrl[u], 3, 1) and not field(freeze[u], 5, 1)
                        and (mode_before != 1 or locks[u - 1]) and not (hold is not None and hold[u - 1])):
                    for p in range(4):
                        dc[p] = max(-2 ** 23, min(2 ** 23 - 1, dc[p] + sign(out["e"][u - 9][p])
                                                  * (dc_step // 2 ** steps["dc"][stage[u]])))
                # replicas of sample u with the canceller coefficients held in clock u - 1
                for p in range(4):
                    out["x"][u][p] = sat(int(adc[u][p]) - rnd(dc[p], 14), 10)
                    r_echo = sat(rnd(sum(tap(u - 1, "echo", p, j) * tsym(u - 1 - align - j, p)
                                         for j in range(taps)), 4), 20)
                    r_next = sat(rnd(sum(tap(u - 1, "next", p, q, j) * tsym(u - 1 - align - j, (p + 1 + q) % 4)
                                         for q in range(3) for j in range(64)), 4), 20)
                    out["r_echo"][u][p] = r_echo
                    out["r_next"][u][p] = r_next
                    out["w"][u][p] = sat(16 * out["x"][u][p] - r_echo - r_next, 14)
                x_done += 1

            level = 2 if field(ctrl[c + 1], 1, 1) or field(ctrl[c + 1], 7, 1) else 1
            mode = field(adapt[c + 1], 0, 2)
            for p in range(4):
                s_word = sat(rnd(sum(tap(k + 4, "ffe", p, i) * w_of(k + 2 - i, p) for i in range(16)), 13), 16)
                z = sat(rnd(s_word * tap(k + 6, "gain", p), 16), 12)
                tail = sum(tap(k - i + 9, "dfe", p, i) * out["phi"][k - i][p] for i in range(first, 17) if k >= i)
                head = sum(tap(k - i + 9, "dfe", p, i) * out["phi"][k - i][p] for i in range(1, first) if k >= i)
                y = sat(z - rnd(tail, 4), 12)
                d = sat(rnd(16 * y - head, 4), 12)
                b = max(-level, min(level, (d + 64) // 128))
                r = 0
                if locked:
                    logical = [l for l in range(4) if phys[l] == p]
                    if logical:
                        r = (-1 if invert[logical[0]] else 1) * gen.symbol(logical[0], k + skew[p])
                reference_on = mode == 1 and locked
                phi = r if reference_on else b
                tau = 0 if mode == 0 else (r if reference_on else b)
                for name, value in (("s", s_word), ("z", z), ("y", y), ("d", d), ("b", b), ("r", r),
                                    ("phi", phi), ("e", sat(d - 128 * tau, 12)), ("tau", tau)):
                    out[name][k][p] = value

        # reference observation
        j = c - 9
        if j >= 0:
            gen.observe(j + skew[phys[0]], (-1 if invert[0] else 1) * out["b"][j][phys[0]])

        # command, from the controls of clock c - 1
        before = c
        enables = field(adapt[before], 4, 5)
        active = not field(adapt[before], 2, 1) or c % 16 < 4
        reference_ok = field(adapt[before], 0, 2) != 1 or (c >= 1 and locks[c - 1])
        if hold is not None and c >= 1 and hold[c - 1]:
            reference_ok = False
        slot = c % 4
        k = c - 10
        new = copy.deepcopy(state)
        if active and reference_ok:
            for index, name in enumerate(("ffe", "gain", "echo", "next", "dfe")):
                freeze_bit = {"ffe": 0, "echo": 1, "next": 2, "gain": 3, "dfe": 4}[name]
                if not (enables >> index) & 1 or field(freeze[before], freeze_bit, 1):
                    continue
                step = steps[name][stage[before]]
                guard, low, high = HELD[name]
                tail_shift = min(max(step + offset, 1), 15) if tail_enable else 0
                for p in range(4):
                    error = sign(out["e"][k][p]) if k >= 0 else 0

                    def lane(value, regressor, shift, direction, leak):
                        moved = regressor * 2 ** (shift + guard)
                        if step:
                            moved = (moved + 2 ** (step - 1)) // 2 ** step
                        drain = sign(value) * (abs(value) // 2 ** leak) if leak else 0
                        unclamped = value + direction * error * moved - drain
                        clamped[0] += not low <= unclamped <= high
                        return max(low, min(high, unclamped))

                    if name == "ffe":
                        for i in range(4 * slot, 4 * slot + 4):
                            held_tap = i == 2 or (field(adapt[before], 12, 1) and p == field(adapt[before], 13, 2)
                                                  and i < 2)
                            if not held_tap:
                                new["ffe"][p][i] = lane(state["ffe"][p][i], w_of(k + 2 - i, p), 0, -1, leak_ffe)
                    elif name == "gain" and slot == 0:
                        target = sign(out["tau"][k][p]) if k >= 0 else 0
                        if target:
                            new["gain"][p] = lane(state["gain"][p], target, 10, -1, leak_gain)
                        else:
                            counts["gain_skips"] += 1
                    elif name == "echo":
                        for t in range(slot * taps // 4, (slot + 1) * taps // 4):
                            new["echo"][p][t] = lane(state["echo"][p][t], tsym(k - 1 - align - t, p), 6, 1, 0)
                    elif name == "next":
                        for q in range(3):
                            for t in range(16 * slot, 16 * slot + 16):
                                new["next"][p][q][t] = lane(state["next"][p][q][t],
                                                            tsym(k - 1 - align - t, (p + 1 + q) % 4), 6, 1, 0)
                    elif name == "dfe":
                        for post in range(4 * slot + 1, 4 * slot + 5):
                            phi = out["phi"][k - post][p] if k - post >= 0 else 0
                            shift = tail_shift if post >= first else 0
                            new["dfe"][p][post] = lane(state["dfe"][p][post], phi, 10, 1, shift)
                            counts["tail_drains"] += bool(shift and abs(state["dfe"][p][post]) >= 2 ** shift)

        for name, p, index, value in writes.get(c, ()):
            value *= 2 ** HELD[name][0]
            if name == "gain":
                new["gain"][p] = value
            elif name == "next":
                new["next"][p][index[0]][index[1]] = value
            else:
                new[name][p][index] = value
        for p, index, ffe_value, dfe_value, gain in (loads or {}).get(c, ()):
            new["ffe"][p][index] = ffe_value * 2 ** HELD["ffe"][0]
            new["dfe"][p][index + 1] = dfe_value * 2 ** HELD["dfe"][0]
            if gain is not None:
                new["gain"][p] = gain * 2 ** HELD["gain"][0]
        state = new

    result = {name: np.array(value) for name, value in out.items()}
    result["checksums"] = np.array(sums)
    result["held_checksums"] = np.array(held_sums)
    result["lock"] = np.array(locks)
    result["final"] = state
    result["clamped"] = clamped[0]
    result.update(counts)
    return result


# -----------------------------------------------------------------------------
# Adaptation stimulus
# -----------------------------------------------------------------------------
ADAPT_PHYS   = [2, 0, 3, 1]
ADAPT_INVERT = [1, 0, 0, 1]
ADAPT_SKEW   = [3, 0, 6, 1]


def training_adc(rng, n, master, noise=3, offset=5, level=64):
    """Far-end training symbols on the physical pairs, skewed and inverted as the map expects."""
    symbols = trellis.tsg_symbols("slave" if master else "master", n + 8).astype(np.int64)
    adc = np.zeros((n, 4), dtype=np.int64)
    for logical, physical in enumerate(ADAPT_PHYS):
        lead = ADAPT_SKEW[physical]
        sign_value = -1 if ADAPT_INVERT[logical] else 1
        adc[:, physical] = sign_value * level * symbols[lead:lead + n, logical]
    adc += rng.integers(-noise, noise + 1, adc.shape) + offset
    return np.clip(adc, -512, 511), symbols


def adapt_registers(pair_map=True):
    regs = {offset: reset for offset, (_, reset) in rm.SHADOW.items()}
    if pair_map:
        regs[0x024] = sum(p << (2 * l) for l, p in enumerate(ADAPT_PHYS)) | sum(
            i << (8 + l) for l, i in enumerate(ADAPT_INVERT))
        regs[0x028] = sum(s << (4 * p) for p, s in enumerate(ADAPT_SKEW))
    regs.update({0x020: 3, 0x040: 0xC8, 0x048: (5 << 16) | 2, 0x04C: 0xCD4E, 0x050: 0xA8FC, 0x054: 0x7567,
                 0x058: 0x6576, 0x05C: 0xDBC9, 0x060: 0x1420, 0x064: 0x1AF0B9})
    # The detector would hold this unconverged start, so it is off here and the hold is covered in
    # test_model_monitor.py.
    regs[0x124] = rm.SHADOW[0x124][1] & ~(1 << 28)
    return regs


def adapt_words(n):
    """CTRL, ADAPT_CTRL and FREEZE of clocks -1 .. n-1 with mode, data-mode, freeze and hold changes."""
    clocks = np.arange(-1, n)
    ctrl = np.where(clocks < 180, 0x19, 0x1B)
    ctrl[(clocks >= 240) & (clocks < 252)] &= ~0x8
    mode = np.select([clocks < 20, clocks < 60, clocks < 150, clocks < 300, clocks < 340], [2, 1, 2, 1, 0], 2)
    data_mode = (clocks >= 260) & (clocks < 320)
    enables = np.where((clocks >= 60) & (clocks < 75), 0x0A, 0x1F)
    hold = (clocks >= 100) & (clocks < 200)
    adapt = mode | (data_mode << 2) | (enables << 4) | (hold << 12) | (2 << 13)
    freeze = np.select([(clocks >= 120) & (clocks < 140), (clocks >= 200) & (clocks < 231),
                        (clocks >= 350) & (clocks < 360)], [0x3F, 0x05, 0x2A], 0)
    return ctrl.astype(np.int64), adapt.astype(np.int64), freeze.astype(np.int64)


def adapt_coefficients(rng, variant):
    coefficients = rm.reset_coefficients(variant)
    coefficients["ffe"] += rng.integers(-60, 61, (4, 16))
    coefficients["ffe"][:, 2] = 8192
    coefficients["echo"] = rng.integers(-40, 41, coefficients["echo"].shape)
    coefficients["next"] = rng.integers(-40, 41, (4, 3, 64))
    coefficients["dfe"][:, 1:] = rng.integers(-20, 21, (4, 16))
    return coefficients


def adapt_writes(rng, variant, n):
    """Random coefficient writes, some on a coefficient whose lane updates in the same clock."""
    taps = 128 if variant == "edge" else 192
    writes = {}
    for clock in sorted(rng.choice(np.arange(12, n), 24, replace=False).tolist()):
        slot = clock % 4
        kind = rng.integers(0, 5)
        pair = int(rng.integers(0, 4))
        if kind == 0:
            tap = 4 * slot + int(rng.integers(0, 4))
            item = ("ffe", pair, tap, 8192 if tap == 2 else int(rng.integers(-200, 200)))
        elif kind == 1:
            item = ("gain", pair, 0, int(rng.integers(7800, 8600)))
        elif kind == 2:
            item = ("echo", pair, slot * taps // 4 + int(rng.integers(0, taps // 4)), int(rng.integers(-900, 900)))
        elif kind == 3:
            item = ("next", pair, (int(rng.integers(0, 3)), 16 * slot + int(rng.integers(0, 16))),
                    int(rng.integers(-900, 900)))
        else:
            item = ("dfe", pair, 4 * slot + 1 + int(rng.integers(0, 4)), int(rng.integers(-100, 100)))
        writes[clock] = [item]

    # Writes to a limit on pairs the reference does not observe. The next two updates of each still
    # see errors formed before the write, so some of them push past the limit.
    limits = [(33, ("ffe", 1, 5, -2 ** 15)), (47, ("ffe", 3, 13, 2 ** 15 - 1)),
              (50, ("echo", 0, 2 * taps // 4 + 3, 2 ** 17 - 1)), (54, ("echo", 3, 2 * taps // 4 + 8, -2 ** 17)),
              (243, ("next", 3, (2, 16 * 3 + 7), 2 ** 17 - 1)), (244, ("dfe", 1, 1, 2 ** 13 - 1)),
              (248, ("dfe", 3, 1, -2 ** 13)), (251, ("next", 0, (1, 16 * 3 + 9), 2 ** 17 - 1)),
              (97, ("ffe", 0, 6, 2 ** 15 - 1)), (101, ("ffe", 3, 4, -2 ** 15)), (186, ("ffe", 1, 9, 2 ** 15 - 1)),
              (189, ("echo", 1, taps // 4 + 1, -2 ** 17)), (378, ("ffe", 0, 10, -2 ** 15)),
              (383, ("echo", 3, 3 * taps // 4 + 2, 2 ** 17 - 1))]
    for clock, item in limits:
        writes[clock] = [item]
    return writes


def held_start(rng, coefficients):
    """Held values of the used start values with random guard bits below them."""
    return {name: np.asarray(value, dtype=np.int64) * 2 ** HELD[name][0]
            + rng.integers(0, 2 ** HELD[name][0], np.shape(value)) for name, value in coefficients.items()}


def run_engine(adc, tx, words, regs, coefficients, variant, writes, master, full=None, loads=None):
    config = rm.decode_config({**regs, 0x004: words[0][1:], 0x044: words[1][1:], 0x034: words[2][1:]})
    config["before"] = {name: value for name, value in rm.decode_words(words[0][0], words[1][0],
                                                                        words[2][0]).items()}
    return rm.simulate(adc, tx, config, coefficients, variant, writes=writes, master=master, full=full,
                       loads=loads)


# -----------------------------------------------------------------------------
# Adaptation tests
# -----------------------------------------------------------------------------
@pytest.mark.parametrize("variant,master", [("edge", 1), ("reach", 0)])
def test_adaptive_path_matches_slow_reference(variant, master):
    rng = np.random.default_rng(70 + master)
    n = 420
    adc, _ = training_adc(rng, n, master)
    tx = rng.integers(-2, 3, (n, 4))
    regs = adapt_registers()
    words = adapt_words(n)
    coefficients = adapt_coefficients(rng, variant)
    held = held_start(rng, coefficients)
    writes = adapt_writes(rng, variant, n)

    result = run_engine(adc, tx, words, regs, None, variant, writes, master, full=held)
    expected = reference_adaptive(adc, tx, words, regs, None, variant, writes, master, held=held)
    assert result["engine"]
    changed = np.diff(expected["held_checksums"], axis=0) != 0
    changed[[clock for clock in writes if clock < n - 1]] = False
    settled = n - 9
    for name in ("x", "w", "s", "r_echo", "r_next", "z", "y", "d", "b", "r", "phi", "e"):
        differs = np.flatnonzero((result[name][:settled] != expected[name][:settled]).any(axis=1))
        assert differs.size == 0, f"{name} differs from sample {differs[:5]}"
    assert np.array_equal(result["lock"], expected["lock"])
    for name in ("checksums", "held_checksums"):
        differs = np.flatnonzero((result[name] != expected[name]).any(axis=1))
        assert differs.size == 0, f"{name} differ from clock {differs[:5]}"
    for name in rm.CLASSES:
        final = np.array(expected["final"][name], dtype=np.int64)
        assert np.array_equal(result["full"][name], final), name
        assert np.array_equal(result["coefficients"][name], final // 2 ** HELD[name][0]), name

    # the run must reach what it claims to cover
    assert 100 < np.argmax(expected["lock"]) < 150 and expected["lock"][150:].all()
    assert not changed[21:61].any(), "reference mode must hold every class until the lock"
    assert np.any(expected["phi"][160:290] != expected["b"][160:290])
    assert changed.any(axis=0).all()
    assert not changed[121:141].any(), "a full freeze must hold every class"
    cursor = np.array(expected["final"]["ffe"])[:, 2]
    assert ((cursor == held["ffe"][:, 2]) | (cursor == 8192 * 2 ** 15)).all(), "the cursor moved other than by a write"
    assert expected["clamped"] > 0
    assert expected["gain_skips"] > 0 and expected["tail_drains"] > 0


def spoil(stream, positions):
    """Every listed observation made wrong: a zero becomes +1 and a sign flips."""
    for position in positions:
        stream[position] = -stream[position] if stream[position] else 1


@pytest.mark.parametrize("reference", range(4))
def test_reference_generator_matches_direct_walk(reference):
    rng = np.random.default_rng(72 + reference)
    for master in (0, 1):
        every = trellis.tsg_symbols("slave" if master else "master", 30008).astype(np.int64)
        symbols = every[:30000, reference]
        stream = symbols.copy()
        # single errors, a garbage stretch that loses lock, and a polarity flip
        spoil(stream, np.flatnonzero(rng.random(stream.size) < 0.01))
        stream[9000:10500] = rng.integers(-1, 2, 1500)
        stream[20000:] = -stream[20000:]
        offset = 5
        model = rm.ReferenceGenerator(master, reference)
        direct = DirectGenerator(master, reference)
        locks, transitions = [], 0
        for j, value in enumerate(stream.tolist()):
            model.observe(j + offset, value)
            direct.observe(j + offset, value)
            assert model.locked == (direct.mode == "locked"), j
            if locks and locks[-1] != model.locked:
                transitions += 1
            locks.append(model.locked)
            if model.locked and j % 7 == 0:
                for logical in range(4):
                    for ahead in (-5, 0, 3, 7):
                        expected = direct.symbol(logical, j + offset + ahead)
                        assert model.symbol(logical, j + offset + ahead) == expected
                        if j < 9000:
                            assert expected == every[j + ahead, logical]
        # lock, loss in the garbage, relock, and loss at the polarity flip, after which verify fails
        assert transitions == 4, transitions
        assert not any(locks[20400:])


def generator_walk(generator, stream):
    states = []
    for index, value in enumerate(stream):
        generator.observe(index, value)
        states.append(generator.locked)
    return states


@pytest.mark.parametrize("make", [rm.ReferenceGenerator, DirectGenerator])
@pytest.mark.parametrize("reference", range(4))
def test_reference_generator_thresholds(make, reference):
    symbols = trellis.tsg_symbols("master", 2000)[:, reference].astype(np.int64)

    # 33 zero flags, then 64 verify observations with 4 (locks) or 5 (back to acquire) mismatches
    for misses, locked in ((4, True), (5, False)):
        stream = symbols[:33 + 64 + 10].copy()
        spoil(stream, range(40, 40 + misses))
        states = generator_walk(make(0, reference), stream.tolist())
        assert not any(states[:33 + 63]) and states[33 + 63] == locked

    # a wrong zero flag in acquire gives a wrong state, so verify fails and the next 33 + 64 lock
    stream = symbols[:400].copy()
    stream[20] = 1 if stream[20] == 0 else 0
    states = generator_walk(make(0, reference), stream.tolist())
    assert not any(states[:2 * (33 + 64) - 1]) and states[2 * (33 + 64) - 1]

    # locked from observation 96: 63 mismatches in one window of 256 hold the lock, 64 lose it at once
    for misses, lost in ((63, False), (64, True)):
        stream = symbols[:2000].copy()
        spoil(stream, range(100, 100 + misses))
        states = generator_walk(make(0, reference), stream.tolist())
        assert states[96] and states[100 + misses - 2]
        assert states[100 + misses - 1] != lost

    # the count restarts with each window: 40 mismatches at the end of one and 40 at the start of the next
    stream = symbols[:2000].copy()
    spoil(stream, range(97 + 256 - 40, 97 + 256 + 40))
    assert all(generator_walk(make(0, reference), stream.tolist())[96:])


def test_reference_rebuilds_far_end_symbols():
    # map, inversion and skew on a clean training signal
    for master, variant in ((1, "edge"), (0, "reach")):
        rng = np.random.default_rng(73)
        n = 600
        adc, symbols = training_adc(rng, n, master, noise=0, offset=0)
        regs = adapt_registers()
        regs[0x044] = 0x1
        config = rm.decode_config(regs)
        result = rm.simulate(adc, np.zeros_like(adc), config, {}, variant, master=master)
        assert result["engine"]
        locked = np.flatnonzero(result["lock"])
        assert locked.size and locked[0] < 120 and result["lock"][locked[0]:].all()
        samples = np.arange(locked[0] - 8, n - 8)
        for physical in range(4):
            logical = ADAPT_PHYS.index(physical)
            sign_value = -1 if ADAPT_INVERT[logical] else 1
            expected = sign_value * symbols[samples + ADAPT_SKEW[physical], logical]
            assert np.array_equal(result["r"][samples, physical], expected), physical
        assert np.array_equal(result["phi"][samples], result["r"][samples])
        assert np.array_equal(result["e"][samples], np.clip(result["d"][samples] - 128 * result["r"][samples], -2048, 2047))
        assert not result["r"][:locked[0] - 8].any()


def test_reference_of_unmapped_pair_is_zero():
    rng = np.random.default_rng(74)
    n = 400
    adc, _ = training_adc(rng, n, 1, noise=0, offset=0)
    regs = adapt_registers()
    regs[0x024] = (regs[0x024] & ~0x3) | ADAPT_PHYS[1]
    regs[0x044] = 0x1
    result = rm.simulate(adc, np.zeros_like(adc), rm.decode_config(regs), {}, "edge", master=1)
    assert not result["r"][:, ADAPT_PHYS[0]].any()
    assert not result["lock"].any() or result["r"][:, ADAPT_PHYS[1]].any()


@pytest.mark.parametrize("name", rm.CLASSES)
def test_lane_update_matches_scalar_formula(name):
    rng = np.random.default_rng(75)
    guard, low, high = HELD[name]
    size = 3000
    coef = rng.integers(low, high + 1, size)
    coef[:50] = low
    coef[50:100] = high
    coef[100:200] = rng.integers(-2 ** 16, 2 ** 16, 100) if low < 0 else rng.integers(0, 2 ** 16, 100)
    sign_value = rng.integers(-1, 2, size)
    if name == "gain":
        regressor = rng.integers(-1, 2, size)
    elif name == "ffe":
        regressor = rng.integers(-2 ** 13, 2 ** 13, size)
    else:
        regressor = rng.integers(-2, 3, size)
    direction = -1 if name in ("ffe", "gain") else 1
    shift = {"ffe": 0, "gain": 10, "echo": 6, "next": 6, "dfe": 10}[name]
    for step in (0, 1, 7, 15):
        for leak in (0, 1, 9, 15):
            got = rm.lane_update(name, coef, sign_value, regressor, step, leak)
            for index in range(0, size, 7):
                value = int(coef[index])
                if name == "gain" and regressor[index] == 0:
                    assert got[index] == value, (index, step, leak)
                    continue
                moved = int(regressor[index]) * 2 ** (shift + guard)
                if step:
                    moved = (moved + 2 ** (step - 1)) // 2 ** step
                drain = sign(value) * (abs(value) // 2 ** leak) if leak else 0
                value = value + direction * int(sign_value[index]) * moved - drain
                assert got[index] == max(low, min(high, value)), (index, step, leak)


def test_leak_is_symmetric():
    values = np.array([-40, -33, -32, -31, -1, 0, 1, 31, 32, 33, 40], dtype=np.int64)
    drained = rm.lane_update("ffe", values, 0, 0, 0, 5)
    assert drained.tolist() == [-39, -32, -31, -31, -1, 0, 1, 31, 31, 32, 39]
    assert np.array_equal(drained, -rm.lane_update("ffe", -values, 0, 0, 0, 5))


def test_tail_leak_follows_the_step():
    # LEAK[20:16] holds dfe_leak_en and the offset O from -8 to +7
    assert [rm.tail_leak(step, 0x12) for step in (0, 5, 13, 14, 15)] == [2, 7, 15, 15, 15]
    assert [rm.tail_leak(step, 0x1E) for step in (0, 2, 3, 5, 11, 15)] == [1, 1, 1, 3, 9, 13]
    assert [rm.tail_leak(step, 0x18) for step in (0, 8, 9, 15)] == [1, 1, 1, 7]
    assert [rm.tail_leak(step, 0x10) for step in (0, 1, 15)] == [1, 1, 15]
    assert [rm.tail_leak(step, offset) for step in (0, 5, 15) for offset in (0x0, 0x2, 0xE)] == [0] * 9


# -----------------------------------------------------------------------------
# Hand-worked cases
# -----------------------------------------------------------------------------
def hand_run(n, adc_value, regs, coefficients=None, tx=None, variant="edge"):
    adc = np.full((n, 4), adc_value, dtype=np.int64)
    tx = np.zeros((n, 4), dtype=np.int64) if tx is None else np.asarray(tx, dtype=np.int64)
    return rm.adapt(adc, tx, regs, coefficients, variant)


def test_lane_saturates_at_its_limit():
    # Taps 0 and 1 cancel, so x = 100 still gives z = 200. With five levels b = 2 and e = -56,
    # and at S = 4 FFE taps rise by w / 16 = x. Taps 0, 1 and 3 are in slot 0, updated in clock 12 only.
    coefficients = rm.reset_coefficients("edge")
    coefficients["ffe"][0, :2] = [32700, -32700]
    coefficients["ffe"][1, :2] = [-32700, 32700]
    regs = {0x004: 0x3, 0x044: 0x12, 0x04C: 0xA864}
    out = hand_run(13, 100, regs, coefficients)
    assert out["e"][:3].tolist() == [[-56] * 4] * 3
    assert out["coefficients"]["ffe"][0, :4].tolist() == [32767, -32600, 8192, 100]
    assert out["coefficients"]["ffe"][1, :4].tolist() == [-32600, 32767, 8192, 100]
    assert out["window"][0, 1, 1] == 32767 and out["window"][0, 2, 0] == 100

    # with three levels b = 1 and e = +72, so the taps fall to the lower limit
    regs[0x004] = 0x1
    out = hand_run(13, 100, regs, coefficients)
    assert out["e"][:3].tolist() == [[72] * 4] * 3
    assert out["coefficients"]["ffe"][0, :2].tolist() == [32600, -32768]
    assert out["coefficients"]["ffe"][1, :2].tolist() == [-32768, 32600]


def test_tail_leak_drains_both_signs():
    # Zero input gives e = 0, so enabled DFE lanes only leak. LEAK.dfe_offset = 1 and the stage-0 DFE
    # step S = 5 give Lk = 6 on the tail, and f_1 never leaks. Slot 3 (postcursors 13 to 16) updates in
    # clocks 3, 7, 11, ..., and C = -5 x 2^9 = -2560 moves by 40, 39, 38, ...
    coefficients = rm.reset_coefficients("edge")
    coefficients["dfe"][0, 16] = -5
    coefficients["dfe"][1, 16] = 5
    coefficients["dfe"][2, 1] = -5
    coefficients["dfe"][3, 13] = -1
    regs = {0x004: 0x1, 0x044: 0x102, 0x064: 0x110000}
    runs = [hand_run(clocks, 0, regs, coefficients) for clocks in (4, 8, 12, 1600)]
    held = [run["full"]["dfe"] for run in runs]
    assert [int(value[0, 16]) for value in held[:3]] == [-2520, -2481, -2443]
    assert all(int(value[1, 16]) == -int(value[0, 16]) for value in held)
    assert all(int(value[2, 1]) == -2560 for value in held)

    # a held value below 2^Lk keeps its value, so -512 settles at -63 and its used value at -1
    assert int(held[-1][3, 13]) == -63 and int(held[-1][0, 16]) == -63 and int(held[-1][1, 16]) == 63
    assert runs[-1]["coefficients"]["dfe"][:, 16].tolist()[:2] == [-1, 0]

    # a clear dfe_leak_en turns the tail leak off whatever the offset
    regs[0x064] = 0x10000
    assert np.array_equal(hand_run(40, 0, regs, coefficients)["coefficients"]["dfe"], coefficients["dfe"])

    # O = -8 with S = 5 clamps Lk to 1, so the held value halves at every update
    regs[0x064] = 0x180000
    held = hand_run(8, 0, regs, coefficients)["full"]["dfe"]
    assert [int(held[0, 16]), int(held[1, 16])] == [-640, 640]


def test_step_rounds_half_up():
    # with P = 6 and 9 guard bits the canceller step t x 2^(15 - S) is exact at every shift
    zero = np.zeros(6, dtype=np.int64)
    assert rm.lane_update("echo", zero[:4], 1, [-1, 1, -2, 2], 15, 0).tolist() == [-1, 1, -2, 2]
    assert rm.lane_update("next", zero[:4], -1, [-1, 1, -2, 2], 0, 0).tolist() == [2 ** 15, -2 ** 15, 2 ** 16,
                                                                                  -2 ** 16]
    moved = rm.lane_update("echo", zero[:4], 1, [-1, 1, -2, 2], 6, 0)
    assert rm.used_coefficients({"echo": moved})["echo"].tolist() == [-1, 1, -2, 2]
    finest = rm.lane_update("echo", zero[:4], 1, [-1, 1, -2, 2], 15, 0)
    assert rm.used_coefficients({"echo": finest})["echo"].tolist() == [-1, 0, -1, 0]
    # with 15 guard bits the FFE step reg x 2^(15 - S) is exact
    moved = rm.lane_update("ffe", zero, -1, [-3, -2, -1, 1, 2, 3], 1, 0)
    assert moved.tolist() == [-49152, -32768, -16384, 16384, 32768, 49152]
    assert rm.used_coefficients({"ffe": moved})["ffe"].tolist() == [-2, -1, -1, 0, 1, 1]
    assert rm.lane_update("ffe", zero[:2], -1, [-7, 7], 0, 0).tolist() == [-7 * 2 ** 15, 7 * 2 ** 15]

    # x = 100 with three levels gives b = 1 and e = +72, so at S = 6 echo taps move by t used LSBs
    n = 14
    tx = np.tile([-1, 1, -2, 2], (n, 1))
    regs = {0x004: 0x1, 0x044: 0x42, 0x054: 0xEC86}
    out = hand_run(n, 100, regs, tx=tx)
    assert (out["e"][:4] == 72).all()
    # in clock 12 (slot 0, e[2]) tap 0 takes t[1] and tap 1 t[0], while tap 2 meets t[-1] = 0;
    # tap 32 (slot 1) updates in clock 13 with t[-30] = 0
    assert out["coefficients"]["echo"][:, 0].tolist() == [-1, 1, -2, 2]
    assert out["coefficients"]["echo"][:, 1].tolist() == [-1, 1, -2, 2]
    assert out["coefficients"]["echo"][:, 2].tolist() == [0, 0, 0, 0]
    assert out["coefficients"]["echo"][:, 32].tolist() == [0, 0, 0, 0]
    assert out["full"]["echo"][:, 0].tolist() == [-512, 512, -1024, 1024]


def test_gain_takes_no_update_on_a_zero_target():
    rng = np.random.default_rng(78)
    n = 400
    # small input gives z within +-40, so every decision is 0 while e = d is not: neither step nor leak
    adc = rng.integers(-20, 21, (n, 4))
    regs = {0x004: 0x1, 0x044: 0x22, 0x050: 0x0000, 0x064: 0x30}
    out = rm.adapt(adc, np.zeros_like(adc), regs, None, "edge")
    assert np.count_nonzero(out["e"]) > n and not out["words"]["b"].any()
    assert out["full"]["gain"].tolist() == [8192 * 64] * 4

    # zero mode has a zero target whatever the decision
    regs[0x044] = 0x20
    out = hand_run(n, 100, regs)
    assert (out["words"]["b"][:n - 10] == 1).all()
    assert out["full"]["gain"].tolist() == [8192 * 64] * 4

    # in decision mode only clocks with a nonzero decision move the gain, each by 2^(16 - S) less the leak
    regs[0x044] = 0x22
    adc = np.tile(np.array([[100], [0], [-100], [0], [0], [100], [0], [0]]), (n // 8, 4))
    out = rm.adapt(adc, np.zeros_like(adc), regs, None, "edge")
    moved = np.flatnonzero(np.diff(out["held_checksums"][:, 1]) != 0)
    tau = out["words"]["tau_sign"][:, 0]
    assert moved.size and moved.tolist() == [c for c in range(10, n - 1) if c % 4 == 0 and tau[c - 10] != 0]


def test_gain_settles_in_decision_mode():
    # three-level training at 64 ADC LSB puts a symbol at 128 for g = 8192; from g = 6000 the gain
    # must rise to that level and stay, although a third of the symbols on pairs 1 to 3 are zero
    rng = np.random.default_rng(79)
    n = 6000
    adc, _ = training_adc(rng, n, 1, noise=4, offset=0)
    coefficients = rm.reset_coefficients("edge")
    coefficients["gain"][:] = 6000
    regs = {0x004: 0x1, 0x044: 0x22, 0x050: 0x8888, 0x064: 0}
    out = rm.adapt(adc, np.zeros_like(adc), regs, coefficients, "edge")
    gain = out["coefficients"]["gain"]
    assert np.all(np.abs(gain - 8192) < 8192 * 0.03), gain.tolist()
    history = out["held_checksums"][:, 1]
    assert np.all(np.diff(history[:200]) >= 0)


def test_data_mode_activity_four_of_sixteen():
    # the gain lane updates in slot 0 only, so once per 4 clocks in training and once per 16 in data mode
    n = 200
    for data_mode, period in ((0, 4), (1, 16)):
        regs = {0x004: 0x1, 0x044: 0x22 | (data_mode << 2), 0x050: 0x0000}
        out = hand_run(n, 100, regs)
        moved = np.flatnonzero(np.diff(out["checksums"][:, 1]) != 0)
        assert moved.tolist() == [c for c in range(10, n - 1) if c % period == 0]

    # every FFE slot is active in phases 0 to 3 of each 16 clocks
    regs = {0x004: 0x1, 0x044: 0x16, 0x04C: 0x0000}
    out = hand_run(n, 100, regs)
    moved = np.flatnonzero(np.diff(out["checksums"][:, 0]) != 0)
    # the lowest tap of slot s is 4 s, whose regressor x[k + 2 - 4 s] must have a sample index of 0 or more
    assert moved.tolist() == [c for c in range(10, n - 1) if c % 16 < 4 and c - 10 + 2 - 4 * (c % 4) >= 0]


def test_dwell_restarts_on_mode_change():
    mode = np.array([2] * 5 + [0] * 3 + [0] * 2 + [1] + [2] * 4)
    assert rm.dwell_counts(mode).tolist() == [0, 1, 2, 3, 4, 0, 1, 2, 3, 4, 0, 1, 2, 3, 4]
    # the data-mode bit alone does not restart it
    adapt = np.array([2, 2, 6, 6, 2, 2])
    config = rm.decode_words(0, adapt, 0)
    assert rm.dwell_counts(config["mode"]).tolist() == [0, 1, 2, 3, 4, 5]
    assert rm.schedule_stages([0, 1, 2, 3, 4, 5], config["data_mode"], 0, 0).tolist() == [2, 2, 3, 3, 2, 2]
    long = rm.dwell_counts(np.full(2 ** 21 + 5, 2))
    assert long[2 ** 21 - 1] == 2 ** 21 - 1 and long[-1] == 2 ** 21 - 1


def test_dwell_kept_from_reference_to_decision():
    # reference to decision (2 or 3) keeps the count, every other move restarts it
    mode = np.array([1, 1, 1, 2, 2, 1, 1, 3, 3, 2, 2, 0, 0, 1, 1, 0, 0, 2])
    assert rm.dwell_counts(mode).tolist() == [0, 1, 2, 3, 4, 0, 1, 2, 3, 0, 1, 0, 1, 0, 1, 0, 1, 0]
    kept = {(1, 2), (1, 3)}
    for before in range(4):
        for now in range(4):
            restarts = before != now and (before, now) not in kept
            assert rm.schedule_restarts(before, now) == restarts, (before, now)

    # the per-clock rule of the automatic model agrees with the vector count
    rng = np.random.default_rng(7)
    mode = rng.choice(4, size=2000, p=[0.2, 0.4, 0.3, 0.1])
    mode = np.repeat(mode, rng.integers(1, 9, size=mode.size))
    dwell = [0]
    for before, now in zip(mode[:-1].tolist(), mode[1:].tolist()):
        dwell.append(0 if rm.schedule_restarts(before, now) else dwell[-1] + 1)
    assert rm.dwell_counts(mode).tolist() == dwell


def test_stage_boundaries():
    dwell = np.array([0, 15, 16, 31, 32, 47, 48, 1000])
    assert rm.schedule_stages(dwell, np.zeros(8), 1, 3).tolist() == [0, 0, 1, 1, 1, 1, 2, 2]
    assert rm.schedule_stages(dwell, np.ones(8), 1, 3).tolist() == [3] * 8
    assert rm.schedule_stages(dwell, np.zeros(8), 0, 2).tolist() == [1, 1, 1, 1, 2, 2, 2, 2]

    # gain steps S = 6, 8, 10 over stages 0 to 2 with t1 = 1 and t2 = 2 (clocks 16 and 32).
    # A command uses the stage of the clock before it, so clock 16 still takes stage 0.
    # x = 100, z = 200, b = 1, e = +72: the held gain falls by 2^(16 - S), 1024, 256, then 64
    regs = {0x004: 0x1, 0x044: 0x22, 0x048: (2 << 16) | 1, 0x050: 0x0A86}
    out = hand_run(45, 100, regs)
    gain = out["held_checksums"][:, 1] // 10
    moved = {clock: int(gain[clock] - gain[clock + 1]) for clock in range(44) if gain[clock] != gain[clock + 1]}
    # the stage of a clock is shown in the clock after it
    assert out["stage"][[16, 17, 32, 33]].tolist() == [0, 1, 1, 2]
    assert moved == {12: 1024, 16: 1024, 20: 256, 24: 256, 28: 256, 32: 256, 36: 64, 40: 64}
    # clock 44 takes a third stage-2 update, so the gain ends 51 LSBs below its reset value
    assert out["coefficients"]["gain"].tolist() == [8192 - 16 * 2 - 4 * 4 - 3] * 4


def test_dc_restore_uses_stage_of_the_clock_before():
    # DC steps of 200 >> S with S = 0, 2, 4 over the stages, sign of e = +72 throughout.
    # Stages 1 and 2 start in clocks 16 and 32, and the DC step follows one clock later.
    regs = {0x004: 0x9, 0x040: 200, 0x044: 0x2, 0x048: (2 << 16) | 1, 0x060: 0x0420}
    out = hand_run(40, 100, regs)
    dc = out["words"]["dc"][:, 0]
    assert dc[8] == 0 and dc[9] == 200 and dc[16] == 1600
    assert dc[17] - dc[16] == 50 and dc[32] - dc[31] == 50 and dc[33] - dc[32] == 12


def test_freeze_and_timing_hold():
    n = 60
    regs = {0x004: 0x3, 0x044: 0x12 | (1 << 12) | (3 << 13), 0x04C: 0x0000}
    out = hand_run(n, 100, regs)
    ffe = out["coefficients"]["ffe"]
    assert (ffe[3, :2] == 0).all() and (ffe[:3, :2] != 0).all()
    assert (ffe[:, 2] == 8192).all() and (ffe[:, 3] != 0).all()
    regs[0x034] = 0x1
    out = hand_run(n, 100, regs)
    assert np.array_equal(out["coefficients"]["ffe"], rm.reset_coefficients("edge")["ffe"])


def test_apb_write_discards_lane_result():
    # e = -56 throughout, so at S = 8 every FFE lane adds w x 2^7 = 1600 x 2^7 = 204800 to C, 6.25 LSBs
    # of u, in its slot (taps 0, 1, 3 in clocks 12, 16, ...).
    # The trellis state arms the detector, which would hold on these errors, so it is off.
    regs = {0x004: 0x3, 0x044: 0x12, 0x04C: 0x0008, 0x124: rm.SHADOW[0x124][1] & ~(1 << 28)}
    writes = {16: [("ffe", 1, 0, -50)], 17: [("ffe", 1, 1, 40)]}
    adc = np.full((30, 4), 100)
    tx = np.zeros_like(adc)
    held = rm.adapt(adc[:17], tx[:17], regs, None, "edge", writes=writes)["coefficients"]["ffe"]
    assert held[1, :4].tolist() == [-50, 12, 8192, 12]
    assert held[0, :4].tolist() == [12, 12, 8192, 12]
    out = rm.adapt(adc, tx, regs, None, "edge", writes=writes)
    assert out["e"][:20].max() < 0
    # the writes clear the guard bits, then three updates follow: -50 + 18.75 and 40 + 18.75, floored
    assert out["full"]["ffe"][1, :2].tolist() == [-50 * 2 ** 15 + 3 * 204800, 40 * 2 ** 15 + 3 * 204800]
    assert out["coefficients"]["ffe"][1, :2].tolist() == [-32, 58]
    assert out["held_checksums"][17, 0] - out["held_checksums"][16, 0] == sum(
        (p * 16 + i + 1) * 204800 for p in range(4) for i in (0, 1, 3)) + 17 * (-50 * 2 ** 15 - 2 * 204800)


def test_engine_without_adaptation_equals_fixed_path():
    for variant in VARIANTS:
        rng = np.random.default_rng(76)
        n = 900
        coefficients = random_coefficients(rng, variant, scale=0.3)
        coefficients["echo"] //= 64
        coefficients["next"] //= 64
        coefficients["dfe"] //= 4
        adc = np.clip(rng.integers(-200, 200, (n, 4)) + 50, -512, 511)
        tx = rng.integers(-2, 3, (n, 4))
        trellis_en = (np.arange(n) >= 300).astype(int)
        mode = np.where((np.arange(n) >= 400) & (np.arange(n) < 500), 0, 2)
        config = dict(rm.reset_config(), dc_en=1, trellis_en=trellis_en, dc_step=200, align_delay=3, mode=mode,
                      skew=[1, 0, 3, 2], map_phys=[1, 0, 3, 2], adapt_en=0x1F, freeze=0x1F, step_t1=3)
        config["steps"] = dict(config["steps"], dc=[0, 3, 1, 2])
        # the fixed path has no hold for DC restore, so the detector is off
        config["monitor"] = dict(config["monitor"], imp_en=0)
        fixed = rm.simulate(adc, tx, config, coefficients, variant, use_engine=False)
        assert not rm.adaptation_possible(rm.clock_controls(config, n))
        clocked = rm.simulate(adc, tx, config, coefficients, variant, use_engine=True)
        assert clocked["engine"] and not fixed["engine"]
        for name in ("x", "w", "s", "r_echo", "r_next", "z", "y", "d", "b", "e", "dc", "rx", "valid", "pga",
                     "checksums"):
            assert np.array_equal(fixed[name], clocked[name]), (variant, name)


# -----------------------------------------------------------------------------
# Preset entries and the load path
# -----------------------------------------------------------------------------
def test_preset_tables_match_the_generator():
    sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1] / "model"))
    import jj_preset_gen as generator
    table = generator.build_table()
    tables = rm.preset_tables()
    for name in ("ffe", "dfe", "gain"):
        assert tables[name].tolist() == np.asarray(table[name], dtype=np.int64).tolist(), name
    assert tables["scale"].tolist() == list(table["scale"])
    assert tables["ffe"].shape == (2, 8, 9, 16) and tables["gain"].shape == (2, 8, 9)


def synthetic_tables(rng):
    """Preset tables of the package shape with random words, cursor at 1.0."""
    ffe = rng.integers(-3000, 3000, (2, 8, 9, 16))
    ffe[..., 2] = 8192
    return {"ffe": ffe, "dfe": rng.integers(-2 ** 13, 2 ** 13, (2, 8, 9, 16)),
            "gain": rng.integers(2000, 20000, (2, 8, 9)), "scale": rng.integers(20000, 52000, 32)}


def test_entry_load_writes_pair_by_pair():
    rng = np.random.default_rng(82)
    tables = synthetic_tables(rng)
    entries = [0, 8, 5, 2]

    def codes(clock, pair):
        return (clock + 3 * pair) % 32

    writes = rm.entry_load_writes(40, [3, 1], 4, entries, "reach", codes, tables)
    assert sorted(writes) == list(range(42, 74))
    for order, pair in enumerate((1, 3)):
        for index in range(16):
            clock = 42 + 16 * order + index
            gain = None
            if index == 0:
                product = int(tables["gain"][1, 4, entries[pair]]) * int(tables["scale"][codes(clock - 1, pair)])
                gain = min(65535, (product + 2 ** 14) // 2 ** 15)
            assert writes[clock] == [(pair, index, int(tables["ffe"][1, 4, entries[pair], index]),
                                      int(tables["dfe"][1, 4, entries[pair], index]), gain)]

    # one pair takes 16 clocks, and the gain saturates at 65535
    tables["gain"][0, 7, 3] = 65000
    tables["scale"][0] = 51934
    tables["scale"][31] = 20000
    writes = rm.entry_load_writes(0, [2], 7, [0, 0, 3, 0], "edge", lambda clock, pair: 0, tables)
    assert sorted(writes) == list(range(2, 18)) and writes[2][0][4] == 65535
    assert writes[2][0][2] == int(tables["ffe"][0, 7, 3, 0]) and writes[17][0][3] == int(tables["dfe"][0, 7, 3, 15])
    assert rm.entry_gain(tables, "edge", 7, 3, 31) == (65000 * int(tables["scale"][31]) + 2 ** 14) // 2 ** 15


def test_entry_write_clears_guard_bits():
    rng = np.random.default_rng(83)
    start = held_start(rng, adapt_coefficients(rng, "edge"))
    full = {name: value.copy() for name, value in start.items()}
    rm.apply_entry_write(full, 2, 0, -1234, 567, 9000)
    rm.apply_entry_write(full, 2, 15, 321, -45, None)
    assert full["ffe"][2, 0] == -1234 * 2 ** 15 and full["ffe"][2, 15] == 321 * 2 ** 15
    assert full["dfe"][2, 1] == 567 * 2 ** 9 and full["dfe"][2, 16] == -45 * 2 ** 9
    assert full["gain"][2] == 9000 * 2 ** 6
    changed = {"ffe": [(2, 0), (2, 15)], "dfe": [(2, 1), (2, 16)], "gain": [(2,)]}
    for name in rm.CLASSES:
        keep = np.ones(start[name].shape, dtype=bool)
        for place in changed.get(name, ()):
            keep[place] = False
        assert np.array_equal(full[name][keep], start[name][keep]), name


@pytest.mark.parametrize("variant,master", [("edge", 1), ("reach", 0)])
def test_entry_load_matches_slow_reference(variant, master):
    rng = np.random.default_rng(84 + master)
    n = 200
    adc, _ = training_adc(rng, n, master)
    tx = rng.integers(-2, 3, (n, 4))
    regs = adapt_registers()
    words = adapt_words(n)
    held = held_start(rng, adapt_coefficients(rng, variant))
    tables = synthetic_tables(rng)

    # a request of pairs 2 and 0 raised in clock 148, so that they write from clock 150, with an APB write
    # to a loaded FFE tap and to the loaded gain in their load clocks; DFE lanes update f_3, f_8 and f_14
    # of pair 0 in their load clocks
    loads = rm.entry_load_writes(148, [2, 0], 3, [1, 0, 8, 0], variant, lambda clock, pair: 16 + pair, tables)
    writes = {150: [("gain", 0, 0, 9000)], 151: [("ffe", 0, 1, 77)], 183: [("ffe", 2, 1, -66)],
              120: [("echo", 1, 5, 300)], 130: [("next", 3, (1, 7), -300)]}

    result = run_engine(adc, tx, words, regs, None, variant, writes, master, full=held, loads=loads)
    expected = reference_adaptive(adc, tx, words, regs, None, variant, writes, master, held=held, loads=loads)
    for name in ("x", "w", "s", "z", "y", "d", "b", "e"):
        differs = np.flatnonzero((result[name][:n - 9] != expected[name][:n - 9]).any(axis=1))
        assert differs.size == 0, f"{name} differs from sample {differs[:5]}"
    for name in ("checksums", "held_checksums"):
        differs = np.flatnonzero((result[name] != expected[name]).any(axis=1))
        assert differs.size == 0, f"{name} differ from clock {differs[:5]}"
    for name in rm.CLASSES:
        assert np.array_equal(result["full"][name], np.array(expected["final"][name], dtype=np.int64)), name

    # pair 2 is the timing pair held in these clocks, so its taps 0 and 1 keep the loaded words
    loaded = tables["ffe"][rm.VARIANT_INDEX[variant], 3, 8]
    assert result["full"]["ffe"][2, :2].tolist() == [int(loaded[0]) * 2 ** 15, -66 * 2 ** 15]
    assert result["full"]["ffe"][0, 1] != 77 * 2 ** 15
    held_sums = expected["held_checksums"]
    assert np.any(held_sums[151] != held_sums[150]) and np.any(held_sums[182] != held_sums[166])


# -----------------------------------------------------------------------------
# Study interface
# -----------------------------------------------------------------------------
def test_window_layout_round_trip():
    rng = np.random.default_rng(77)
    for variant in VARIANTS:
        coefficients = random_coefficients(rng, variant)
        window = rm.window_from_coefficients(coefficients, variant)
        assert window.shape == (5, 4, 256)
        assert window[3, 2, (1 << 6) | 5] == coefficients["next"][2, 1, 5]
        assert window[4, 1, 16] == coefficients["dfe"][1, 16] and window[4, 1, 0] == 0
        assert window[1, 3, 0] == coefficients["gain"][3]
        back = rm.coefficients_from_window(window, variant)
        for name in rm.CLASSES:
            assert np.array_equal(back[name][:, 1:] if name == "dfe" else back[name],
                                  coefficients[name][:, 1:] if name == "dfe" else coefficients[name]), name
        window[2, 0, 3] = 2 ** 17
        with pytest.raises(ValueError):
            rm.coefficients_from_window(window, variant)


def test_slicer_mse():
    e = np.array([[128, 0, -64, 12], [0, 0, 64, -12], [256, 0, 0, 0]])
    assert rm.slicer_mse(e, 0, 2).tolist() == [0.5, 0.0, 0.25, (12 / 128) ** 2]
    assert rm.slicer_mse(e)[0] == pytest.approx(5 / 3)
    with pytest.raises(ValueError):
        rm.slicer_mse(e, 3, 3)


def test_reference_training_converges():
    # precursor and postcursors that close the eye for decisions, trained in reference mode
    rng = np.random.default_rng(78)
    n = 12000
    symbols = trellis.tsg_symbols("master", n).astype(np.float64)
    channel_taps = np.array([0.1, 1.0, 0.3, -0.1])
    volts = np.stack([np.convolve(symbols[:, p], channel_taps)[:n] for p in range(4)], axis=1)
    adc = np.clip(np.round(volts * 90 + rng.normal(0, 2, (n, 4)) + 6), -512, 511).astype(np.int64)
    # no tail leak, so the DFE cancels the -0.1 postcursor at tap 3 of the channel
    regs = {0x004: 0x9, 0x044: 0x1 | (0x13 << 4), 0x048: (200 << 16) | 50, 0x064: 0}
    coefficients = rm.reset_coefficients("edge")
    coefficients["gain"][:] = 5200
    out = rm.adapt(adc, np.zeros_like(adc), regs, rm.window_from_coefficients(coefficients, "edge"), "edge",
                   master=0)
    # Decisions of the closed eye can spoil an attempt, now that every pair sends zeros, so the
    # lock may take several acquire and verify rounds of 33 + 64 observations.
    first = int(np.argmax(out["lock"]))
    assert 0 < first < 9 + 10 * (33 + 64) and out["lock"][first:].all()
    start = rm.slicer_mse(out["e"], first, first + 500)
    end = rm.slicer_mse(out["e"], n - 2000, n - 10)
    assert (end < 0.004).all() and (end < start / 4).all(), (start, end)
    assert (np.abs(out["coefficients"]["dfe"][:, 1] - 0.3 * 2048 * 0.92) < 120).all()


# -----------------------------------------------------------------------------
# Trace with adaptation
# -----------------------------------------------------------------------------
def adaptive_case(folder, variant, n, rng, master=1):
    adc, _ = training_adc(rng, n, master)
    tx = rng.integers(-2, 3, (n, 4))
    regs = adapt_registers()
    lines = [f"W 0x{offset:04X} 0x{value:08X}" for offset, value in regs.items() if offset != 0x004]
    lines += ["W 0x0044 0x000001F2", "W 0x8404 0x00000123", "W 0x0004 0x00000019", "W 0x0008 0x00000001",
              "R 0x8404 0x00000123"]
    write_regs(folder, lines)
    config, coefficients, _ = rm.parse_regs(pathlib.Path(folder) / "regs.txt", variant)
    assert coefficients["ffe"][1, 1] == 0x123

    clocks = np.arange(n)
    ctrl = np.where(clocks < 300, 0x19, 0x1B)
    adapt = np.select([clocks < 150, clocks < 500], [0x1F2, 0x1F1], 0x1F6)
    freeze = np.where((clocks >= 400) & (clocks < 420), 0x10, 0)
    write_index = np.full(n, -1)
    write_data = np.zeros(n, dtype=np.int64)
    write_index[200] = (4 << 10) | (2 << 8) | 5
    write_data[200] = (-77) & 0xFFFF_FFFF
    write_index[333] = (3 << 10) | (1 << 8) | (2 << 6) | 17
    write_data[333] = 1000
    config.update(rm.decode_words(ctrl, adapt, freeze))
    config["before"] = {name: value for name, value in rm.decode_words(0x19, 0x1F2, 0).items()}
    writes = {200: [("dfe", 2, 5, -77)], 333: [("next", 1, (2, 17), 1000)]}
    result = rm.simulate(adc, tx, config, coefficients, variant, writes=writes, master=master)
    table = np.column_stack([clocks, adc, tx, result["valid"].astype(int), result["rx"], result["pga"],
                             result["phase"], ctrl, adapt, freeze, write_index, write_data, result["checksums"],
                             result["irq"], result["held_checksums"][:, rm.HELD_ORDER]])
    (pathlib.Path(folder) / "meta.json").write_text(f'{{"variant": "{variant}", "master": {master}}}\n')
    return table, result


@pytest.mark.parametrize("variant", VARIANTS)
def test_case_with_adaptation(tmp_path, variant):
    rng = np.random.default_rng(80)
    n = 900
    table, result = adaptive_case(tmp_path, variant, n, rng)
    assert result["engine"] and result["lock"][200:].all() and result["valid"].sum() > 0
    assert len({tuple(row) for row in result["checksums"].tolist()}) > 100
    write_trace(tmp_path, table)
    report = rm.run_case(tmp_path, variant)
    assert report["passed"], report
    assert report["engine"] and report["compared"]["coef"] == n and report["compared"]["held"] == n

    # a checksum, a stored write and a per-clock word each show up from their clock on
    for column, clock, value in ((27, 600, 1), (23, 200, 1), (20, 500, 0x1F2 - 0x1F6), (21, 410, -0x10)):
        corrupted = table.copy()
        corrupted[clock, column] += value
        write_trace(tmp_path, corrupted)
        report = rm.run_case(tmp_path, variant)
        assert not report["passed"]
        assert report["first"][0][0] >= clock and report["mismatches"]["coef"] > 0

    # one guard bit off in a held checksum is seen there alone
    for column, clock in ((30, 650), (31, 450), (32, 300)):
        corrupted = table.copy()
        corrupted[clock, column] += 1
        write_trace(tmp_path, corrupted)
        report = rm.run_case(tmp_path, variant)
        assert not report["passed"]
        assert report["mismatches"]["held"] == 1 and report["mismatches"]["coef"] == 0
        assert report["first"][0][:2] == (clock, "held")

    # the run must not stop inside the trace, and reference mode needs master_select
    stopped = table.copy()
    stopped[500, 19] = 0x18
    write_trace(tmp_path, stopped)
    with pytest.raises(ValueError, match="stops inside the trace"):
        rm.run_case(tmp_path, variant)
    write_trace(tmp_path, table)
    (tmp_path / "meta.json").write_text(f'{{"variant": "{variant}"}}\n')
    with pytest.raises(ValueError, match="master_select"):
        rm.run_case(tmp_path, variant)
    assert rm.run_case(tmp_path, variant, master=1)["passed"]
    assert not rm.run_case(tmp_path, variant, master=0)["passed"]

    bad = table.copy()
    bad[100, 22] = (4 << 10) | 17
    write_trace(tmp_path, bad)
    with pytest.raises(ValueError, match="not a coefficient"):
        rm.run_case(tmp_path, variant, master=1)


def test_echo_converges_in_zero_mode():
    # far end silent, echo of 0.3, -0.2, 0.1 of the local symbols at 90 ADC LSB per unit, from the
    # shortest supported delay of one symbol period on
    rng = np.random.default_rng(81)
    n = 6000
    tx = rng.integers(-2, 3, (n, 4))
    echo_taps = np.array([0.0, 0.3, -0.2, 0.1])
    volts = np.stack([np.convolve(tx[:, p], echo_taps)[:n] for p in range(4)], axis=1)
    adc = np.clip(np.round(volts * 90 + rng.normal(0, 2, (n, 4))), -512, 511).astype(np.int64)
    regs = {0x004: 0x1, 0x044: 0x0 | (0x04 << 4), 0x048: (300 << 16) | 100, 0x054: 0xA542}
    out = rm.adapt(adc, tx, regs, None, "edge")

    # with A = 0, echo tap j meets t[k - 1 - j], and one symbol unit at 90 ADC LSB is 90 * 16 * 16 words
    expected = 90 * 256 * echo_taps[1:]
    assert (np.abs(out["coefficients"]["echo"][:, 0:3] - expected) < 0.06 * 90 * 256).all()
    assert (np.abs(out["coefficients"]["echo"][:, 3:]) < 0.03 * 90 * 256).all()
    start = rm.slicer_mse(out["e"], 0, 500)
    end = rm.slicer_mse(out["e"], n - 500, n - 10)
    assert (end < 0.02).all() and (end < start / 5).all(), (start, end)
