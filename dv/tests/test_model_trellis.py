# =============================================================================
# test_model_trellis.py
# Trellis tables and training generator checks
# =============================================================================
import copy
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1] / "model"))
import jj_trellis as trellis  # noqa: E402

CORRELATION_LIMIT = 0.03
CORRELATION_LENGTH = 1 << 16


# -----------------------------------------------------------------------------
# Register-level generator
# -----------------------------------------------------------------------------
def register_reference(role, steps):
    """Training symbols stepped bit by bit as a 33-bit shift register."""
    state = {"master": 0x1_2345_6789, "slave": 0x0_9876_5432}[role]
    tap = {"master": 13, "slave": 20}[role]
    taps = [(3, 8, 17), (11, 5, 26), (19, 2, 30)]
    out = []
    for _ in range(steps):
        new_bit = ((state >> (tap - 1)) ^ (state >> 32)) & 1
        state = ((state << 1) | new_bit) & ((1 << 33) - 1)
        row = [-1 if new_bit else 1]
        for zero_tap, sign_tap, sign_tap2 in taps:
            zero = (state >> zero_tap) & 1
            sign = ((state >> sign_tap) ^ (state >> sign_tap2)) & 1
            row.append(0 if zero else (-1 if sign else 1))
        out.append(row)
    return np.array(out), state


# -----------------------------------------------------------------------------
# Trellis
# -----------------------------------------------------------------------------
def test_free_distance_is_four():
    d2_free, d2_paths, d2_parallel = trellis.free_distance()
    assert d2_free == 4
    assert d2_paths == 4
    assert d2_parallel == 4


def test_rules_hold():
    rules = trellis.check_rules()
    assert all(rules.values()), rules
    assert trellis.connectivity_depth() == 2


def test_broken_tables_are_caught():
    subset = copy.deepcopy(trellis.SUBSET)
    subset[0][1] = subset[0][0]
    rules = trellis.check_rules(subset=subset)
    assert not rules["four_distinct_out"]

    subset = copy.deepcopy(trellis.SUBSET)
    subset[2][3] = 1
    assert not trellis.check_rules(subset=subset)["even_states_emit_even_subsets"]
    assert trellis.free_distance(subset=subset)[0] < 4

    next_state = [[state] * 4 for state in range(8)]
    assert trellis.connectivity_depth(next_state) == -1


def test_subset_distances():
    between, within = trellis.subset_distance_table()
    assert (within == 4).all()
    for first in range(8):
        for second in range(8):
            if first != second:
                assert between[first, second] == (2 if (first - second) % 2 == 0 else 1)


def test_encoder_follows_trellis():
    quartets, states = trellis.encode(np.random.default_rng(7), 5000)
    assert set(np.unique(quartets)) <= {-2, -1, 0, 1, 2}
    subsets = trellis.subset_of_quartet(quartets)
    for index in range(len(quartets)):
        branch = trellis.branch_of(states[index], subsets[index])
        assert branch >= 0
        assert trellis.NEXT_STATE[states[index]][branch] == states[index + 1]
    counts = np.bincount(subsets, minlength=8)
    assert counts.min() > 0.8 * len(quartets) / 8


# -----------------------------------------------------------------------------
# Training generator
# -----------------------------------------------------------------------------
def test_generator_matches_register_reference():
    for role in ("master", "slave"):
        expected, final = register_reference(role, 400)
        assert np.array_equal(trellis.tsg_symbols(role, 400), expected)
        assert trellis.lfsr_bits(role, 400)[1] == final


def test_cross_correlation_bound():
    worst = trellis.tsg_correlation(CORRELATION_LENGTH, 6)
    for name, (value, label) in worst.items():
        assert value < CORRELATION_LIMIT, (name, value, label)


def test_correlation_check_sees_a_copy():
    symbols = trellis.tsg_symbols("master", 4096)
    delayed = np.roll(symbols[:, 0], 5)
    rho = trellis.normalized_correlation(symbols[:, 0], delayed, 6)
    assert np.abs(rho).max() > 0.99


def test_lock_from_pair_zero_both_polarities():
    rng = np.random.default_rng(3)
    for role in ("master", "slave"):
        symbols = trellis.tsg_symbols(role, 3000)
        for start in (0, 517, 2000):
            for invert in (False, True):
                polarity = -1 if invert else 1
                amplitude = rng.uniform(0.2, 1.5, 33)
                signs = polarity * symbols[start:start + 33, 0] * amplitude
                state = trellis.lfsr_state_from_signs(signs, invert)
                following = trellis.tsg_from_state(role, state, 500)
                assert np.array_equal(following, symbols[start + 33:start + 533])

                observed = polarity * symbols[start:start + 80, 0]
                state, found = trellis.acquire(role, observed)
                assert found == invert
                assert np.array_equal(trellis.tsg_from_state(role, state, 300), symbols[start + 80:start + 380])


def test_master_differs_from_slave():
    master = trellis.tsg_symbols("master", 4096)
    slave = trellis.tsg_symbols("slave", 4096)
    for pair in range(4):
        assert (master[:, pair] != slave[:, pair]).mean() > 0.3

    raised = False
    try:
        trellis.acquire("slave", master[100:200, 0])
    except ValueError:
        raised = True
    assert raised


if __name__ == "__main__":
    failed = 0
    for name, function in list(globals().items()):
        if name.startswith("test_") and callable(function):
            try:
                function()
                print(f"PASS {name}")
            except AssertionError as error:
                failed += 1
                print(f"FAIL {name} {error}")
    sys.exit(1 if failed else 0)
