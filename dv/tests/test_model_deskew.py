# =============================================================================
# test_model_deskew.py
# Deskew search model against a brute-force search
# =============================================================================
import pathlib
import sys

import numpy as np
import pytest

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1] / "model"))
import jj_deskew_model as dk  # noqa: E402
import jj_trellis as trellis  # noqa: E402

FLAGS = 33
ATTEMPT = 64
LIMIT = 4
SCAN = 60


# -----------------------------------------------------------------------------
# Brute-force search
# -----------------------------------------------------------------------------
def lock_attempt(quartets, first, role):
    """Mismatches [q][l][u] of the attempt whose first observation is row first, and the states.

    The state of (q, l) is the generator state after the step of the last flag before the
    attempt, in the frame of logical pair l.
    """
    misses = np.zeros((4, 4, 2), dtype=np.int64)
    states = {}
    for pair in range(4):
        flags = quartets[first - FLAGS:first, pair] == 0
        observed = quartets[first:first + ATTEMPT, pair]
        for logical in range(4):
            state = trellis.state_from_zero_flags(role, flags, logical)
            states[pair, logical] = state
            predicted = trellis.tsg_from_state(role, state, ATTEMPT)[:, logical].astype(np.int64)
            misses[pair, logical, 0] = np.sum(observed != predicted)
            misses[pair, logical, 1] = np.sum(observed != -predicted)
    return misses, states


def winner(misses):
    """(pair, logical, polarity) of the fewest mismatches at most 4, by the tie order, or None."""
    best = None
    for pair in range(4):
        for logical in range(4):
            for index, polarity in enumerate((1, -1)):
                count = int(misses[pair, logical, index])
                if count <= LIMIT and (best is None or count < best[0]):
                    best = (count, pair, logical, polarity)
    return None if best is None else best[1:]


def reference_search(quartets, start, role, win_log2=6, min_corr=64):
    """(done row, valid, map, lock) of a search started in row start."""
    size = 1 << min(12, max(6, win_log2))
    quartets = np.asarray(quartets, dtype=np.int64)
    first = start + 1 + FLAGS
    while True:
        misses, states = lock_attempt(quartets, first, role)
        lock = winner(misses)
        first += ATTEMPT
        if lock is not None:
            break
    pair, logical, _ = lock

    # state before step 0 of the frame in which the lock pair's row first carries index 0
    state = trellis.lfsr_step(role, states[pair, logical], ATTEMPT)
    symbols = trellis.tsg_from_state(role, trellis.lfsr_step(role, state, -7), size + 14).astype(np.int64)
    observed = quartets[first:first + size]
    correlators = np.zeros((4, 4, 15), dtype=np.int64)
    for delta in range(-7, 8):
        correlators[:, :, delta + 7] = observed.T @ symbols[delta + 7:delta + 7 + size]

    picks = []
    for q in range(4):
        best = None
        for lane in range(4):
            for delta in range(-7, 8):
                value = int(correlators[q, lane, delta + 7])
                if best is None or abs(value) > abs(best[2]):
                    best = (lane, delta, value)
        picks.append(best)
    done_row = first + size + SCAN
    lanes = [pick[0] for pick in picks]
    deltas = [pick[1] for pick in picks]
    valid = (sorted(lanes) == [0, 1, 2, 3] and min(abs(pick[2]) for pick in picks) >= min_corr * size // 256
             and max(deltas) - min(deltas) <= 7)
    if not valid:
        return done_row, False, None, lock
    result = {"phys": [0] * 4, "invert": [0] * 4, "skew": [0] * 4, "reference": logical}
    for q, (lane, delta, value) in enumerate(picks):
        result["phys"][lane] = q
        result["invert"][lane] = int(value < 0)
        result["skew"][q] = delta - min(deltas)
    return done_row, True, result, lock


# -----------------------------------------------------------------------------
# Stimulus
# -----------------------------------------------------------------------------
def far_end_quartets(role, n, phys, invert, skew, rng=None, noise=0.0, lead=40):
    """Physical pair phys[l] carries logical pair l, inverted when invert[l], at index row + skew."""
    symbols = trellis.tsg_symbols(role, n + 2 * lead).astype(np.int64)
    quartets = np.zeros((n, 4), dtype=np.int64)
    for lane in range(4):
        q = phys[lane]
        sign = -1 if invert[lane] else 1
        quartets[:, q] = sign * symbols[lead + skew[q]:lead + skew[q] + n, lane]
    if noise:
        flips = rng.random((n, 4)) < noise
        quartets[flips] = rng.integers(-1, 2, int(flips.sum()))
    return quartets


def spoil(quartets, rows, pair):
    """Every listed decision of one pair made wrong: a zero becomes +1 and a sign flips."""
    for row in rows:
        value = quartets[row, pair]
        quartets[row, pair] = 1 if value == 0 else -value


def run_search(quartets, start, master, win_log2=6, min_corr=64):
    search = dk.DeskewSearch(master, {"win_log2": win_log2, "min_corr": min_corr})
    for row in range(len(quartets)):
        done, valid = search.status()
        search.clock(True, row == start, quartets[row])
        if done:
            lock = search.lock
            return row, valid, dict(search.applied) if valid else None, (lock["pair"], lock["logical"],
                                                                        lock["polarity"])
    raise AssertionError("no done within the stimulus")


def role_of(master):
    """The far end's role, whose polynomial the search runs."""
    return "slave" if master else "master"


# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
@pytest.mark.parametrize("master", [0, 1])
@pytest.mark.parametrize("logical", range(4))
@pytest.mark.parametrize("inverted", [0, 1])
def test_every_logical_pair_locks_at_every_offset(master, logical, inverted):
    role = role_of(master)
    for delta in range(-7, 8):
        phys = [(lane - logical) % 4 for lane in range(4)]
        invert = [0, 1, 1, 0]
        invert[logical] = inverted
        skew = [7, 7, 7, 7]
        skew[1 + (delta + 7) % 3] = 7 + delta
        quartets = far_end_quartets(role, 600, phys, invert, skew)
        row, valid, result, lock = run_search(quartets, 3, master)
        assert lock == (0, logical, -1 if inverted else 1), delta
        assert row == 3 + 158 + 64
        low = min(skew)
        assert valid and result == {"phys": phys, "invert": invert, "skew": [s - low for s in skew],
                                    "reference": logical}, delta
        assert (row, valid, result, lock) == reference_search(quartets, 3, role)


@pytest.mark.parametrize("master", [0, 1])
def test_tie_and_limit_rules(master):
    role = role_of(master)
    phys, invert, skew = [2, 1, 3, 0], [0, 1, 1, 0], [2, 3, 0, 4]
    shapes = [
        ([1, 0, 0, 0], 1),
        ([2, 2, 2, 2], 0),
        ([4, 5, 5, 5], 0),
        ([5, 4, 5, 5], 1),
        ([5, 5, 3, 3], 2),
        ([3, 4, 4, 2], 3),
    ]
    for misses, expected in shapes:
        quartets = far_end_quartets(role, 800, phys, invert, skew)
        start = 2
        for pair, count in enumerate(misses):
            spoil(quartets, [start + 1 + FLAGS + 3 + 11 * index + pair for index in range(count)], pair)
        row, valid, result, lock = run_search(quartets, start, master)
        assert lock[0] == expected and lock[1] == phys.index(expected), (misses, lock)
        assert result["reference"] == phys.index(expected)
        assert row == start + 158 + 64
        assert (row, valid, result, lock) == reference_search(quartets, start, role)


@pytest.mark.parametrize("master", [0, 1])
def test_attempt_restarts(master):
    role = role_of(master)
    phys, invert, skew = [3, 0, 1, 2], [1, 1, 0, 0], [0, 5, 3, 1]
    quartets = far_end_quartets(role, 1000, phys, invert, skew)
    start = 0
    for pair in range(4):
        spoil(quartets, [start + 1 + FLAGS + 6 * index for index in range(LIMIT + 1)], pair)
    row, valid, result, lock = run_search(quartets, start, master)
    assert row == start + 158 + 64 + ATTEMPT
    assert lock == (0, 1, -1) and valid and result["reference"] == 1
    assert (row, valid, result, lock) == reference_search(quartets, start, role)

    # a wrong zero flag in the state of pair 0 leaves pair 1 the winner
    quartets = far_end_quartets(role, 1000, phys, invert, skew)
    quartets[start + 1 + 20, 0] = 1 if quartets[start + 1 + 20, 0] == 0 else 0
    row, valid, result, lock = run_search(quartets, start, master)
    assert lock == (1, 2, 1) and result["reference"] == 2 and row == start + 158 + 64


@pytest.mark.parametrize("seed", range(8))
def test_search_matches_brute_force(seed):
    rng = np.random.default_rng(300 + seed)
    master = seed % 2
    role = role_of(master)
    phys = [int(v) for v in rng.permutation(4)]
    invert = [int(v) for v in rng.integers(0, 2, 4)]
    skew = [int(v) for v in rng.integers(0, 8, 4)]
    quartets = far_end_quartets(role, 3000, phys, invert, skew, rng, noise=[0.0, 0.005, 0.02, 0.05][seed % 4])
    if seed == 3:
        quartets[:, 2] = quartets[:, 1]
    win = 6 + seed % 2
    start = int(rng.integers(0, 50))
    assert run_search(quartets, start, master, win, 64) == reference_search(quartets, start, role, win, 64)


def test_brute_force_sees_a_wrong_polarity():
    quartets = far_end_quartets("master", 400, [0, 1, 2, 3], [1, 0, 0, 0], [0, 0, 0, 0])
    misses, _ = lock_attempt(quartets, 50, "master")
    assert misses[0, 0, 1] == 0 and misses[0, 0, 0] > 20
    assert (np.delete(misses[0].reshape(-1), 1) > 10).all()


def test_bit_sequence_runs_both_ways():
    for master in (0, 1):
        role = role_of(master)
        bits, _ = trellis.lfsr_bits(role, 300)
        sequence = dk.BitSequence(dk.FAR_END_TAP[master], bits[150:183].tolist(), 150)
        assert [sequence.bit(index) for index in range(0, 333)] == bits[:333].tolist()
