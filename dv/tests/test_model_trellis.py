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
CORRELATION_LAGS = 256
DESKEW_OFFSETS = range(-7, 8)
ROLES = ("master", "slave")
LOCK_FRAME_AGREEMENT = (0.45, 0.55)
MEAN_SQUARE_TOLERANCE = 0.01


# -----------------------------------------------------------------------------
# Register-level generator
# -----------------------------------------------------------------------------
def register_reference(role, steps):
    """Training symbols stepped bit by bit as a 33-bit shift register."""
    state = {"master": 0x1_2345_6789, "slave": 0x0_9876_5432}[role]
    tap = {"master": 13, "slave": 20}[role]
    taps = [(27, 4, 15), (3, 8, 17), (11, 5, 26), (19, 2, 30)]
    out = []
    for _ in range(steps):
        new_bit = ((state >> (tap - 1)) ^ (state >> 32)) & 1
        state = ((state << 1) | new_bit) & ((1 << 33) - 1)
        row = []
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
    worst = trellis.tsg_correlation(CORRELATION_LENGTH, CORRELATION_LAGS)
    for name, (value, label) in worst.items():
        assert value < CORRELATION_LIMIT, (name, value, label)


def test_correlation_check_sees_a_copy():
    symbols = trellis.tsg_symbols("master", 4096)
    for pair in range(4):
        delayed = np.roll(symbols[:, pair], 5)
        rho = trellis.normalized_correlation(symbols[:, pair], delayed, 6)
        assert np.abs(rho).max() > 0.99


def test_every_pair_mean_square_half():
    for role in ROLES:
        symbols = trellis.tsg_symbols(role, CORRELATION_LENGTH).astype(np.float64)
        assert set(np.unique(symbols)) == {-1.0, 0.0, 1.0}
        power = (symbols ** 2).mean(axis=0)
        assert np.all(np.abs(power - 0.5) < MEAN_SQUARE_TOLERANCE), (role, power)

        # over a whole period a primitive recursion holds 2^32 ones among 2^33 - 1 bits,
        # and a symbol is zero exactly when its zero tap reads a one
        assert trellis.recursion_is_primitive(role)


# -----------------------------------------------------------------------------
# Distinct pairs within the deskew offsets
# -----------------------------------------------------------------------------
def shifted_pairs(symbols, first, second, offset):
    """g_first[n] and g_second[n + offset] over their common steps."""
    n = symbols.shape[0]
    low = max(0, -offset)
    high = min(n, n - offset)
    return symbols[low:high, first], symbols[low + offset:high + offset, second]


def test_no_pair_equals_another_within_offsets():
    zero_taps = [taps[0] for taps in trellis.PAIR_TAPS]
    for first in range(4):
        for second in range(first + 1, 4):
            assert abs(zero_taps[first] - zero_taps[second]) > max(DESKEW_OFFSETS)

    for role in ROLES:
        symbols = trellis.tsg_symbols(role, 8192).astype(np.int64)
        for first in range(4):
            for second in range(4):
                if first == second:
                    continue
                for offset in DESKEW_OFFSETS:
                    upper, lower = shifted_pairs(symbols, first, second, offset)
                    assert ((upper == 0) != (lower == 0)).mean() > 0.4, (role, first, second, offset)
                    for polarity in (1, -1):
                        assert (upper != polarity * lower).mean() > 0.4, (role, first, second, offset, polarity)


def test_equality_check_sees_a_copy():
    symbols = trellis.tsg_symbols("slave", 8192).astype(np.int64)
    upper, lower = shifted_pairs(symbols, 2, 2, 0)
    assert (upper != -(-lower)).mean() == 0

    # pair 1 against pair 0 moved by the difference of their zero taps lines the zeros up
    upper, lower = shifted_pairs(symbols, 1, 0, 27 - 3)
    assert ((upper == 0) != (lower == 0)).mean() == 0


# -----------------------------------------------------------------------------
# Lock frame: zero flags of every pair lined up
# -----------------------------------------------------------------------------
def lock_frame(symbols):
    """h_l[i] = g_l[i + Zl] of every pair over the steps all four cover."""
    zero_taps = [taps[0] for taps in trellis.PAIR_TAPS]
    length = symbols.shape[0] - max(zero_taps)
    return np.stack([symbols[tap:tap + length, pair] for pair, tap in enumerate(zero_taps)], axis=1)


def test_lock_frame_distinct_by_simulation():
    for role in ROLES:
        frame = lock_frame(trellis.tsg_symbols(role, CORRELATION_LENGTH).astype(np.int64))
        zeros = frame == 0
        for pair in range(1, 4):
            assert np.array_equal(zeros[:, pair], zeros[:, 0]), (role, pair)
        signed = ~zeros[:, 0]
        for first in range(4):
            for second in range(first + 1, 4):
                agreement = (frame[signed, first] == frame[signed, second]).mean()
                low, high = LOCK_FRAME_AGREEMENT
                assert low < agreement < high, (role, first, second, agreement)


def test_lock_frame_offsets_match_the_generator():
    for role in ROLES:
        bits, _ = trellis.lfsr_bits(role, 4096)
        frame = lock_frame(trellis.tsg_symbols(role, 4096).astype(np.int64))
        zero_taps = [taps[0] for taps in trellis.PAIR_TAPS]
        origin = trellis.LFSR_BITS
        length = frame.shape[0] - 40
        for pair in range(4):
            # t[i] is the zero flag of frame row i, which is s[i + Zl - Zl] = s[i]
            flags = bits[origin:origin + length]
            first, second = trellis.lock_frame_offsets(pair)
            sign = bits[origin + first:origin + first + length] ^ bits[origin + second:origin + second + length]
            expected = np.where(flags == 1, 0, 1 - 2 * sign.astype(np.int64))
            assert np.array_equal(frame[:length, pair], expected), (role, pair)
        assert all(tap >= 0 for tap in zero_taps)


def test_lock_frame_distinct_by_span():
    """Two sign functionals agree on every nonzero symbol only when their sum is 0 or t itself.

    The sum of the functionals of pairs l and l' is sum t[i + e] over their four offsets. Under
    a primitive recursion of degree 33 it is the zero sequence when x^e summed is a multiple of
    the recursion polynomial, and t itself when it is 1 modulo that polynomial. Any other sum is a
    shift of t, which agrees with the zero flags half of the time. A sum whose offsets span fewer
    than 33 indices is a nonzero polynomial of lower degree than the recursion, so it is neither.
    """
    for role in ROLES:
        assert trellis.recursion_is_primitive(role)
        assert trellis.linear_complexity(trellis.lfsr_bits(role, 200)[0]) == trellis.LFSR_BITS
        for first in range(4):
            for second in range(first + 1, 4):
                offsets = list(trellis.lock_frame_offsets(first)) + list(trellis.lock_frame_offsets(second))
                residue = trellis.offsets_residue(role, offsets)
                assert residue not in (0, 1), (role, first, second)
                if max(offsets) - min(offsets) < trellis.LFSR_BITS:
                    polynomial = 0
                    for offset in offsets:
                        polynomial ^= 1 << (offset - min(offsets))
                    assert polynomial not in (0, 1 << -min(offsets)), (role, first, second)


def test_span_check_sees_equal_functionals():
    for role in ROLES:
        # the same functional twice sums to the zero sequence
        assert trellis.offsets_residue(role, [23, 12, 23, 12]) == 0

        # s[i] xor s[i - tap] xor s[i - 33] is zero under the recursion
        tap = trellis.LFSR_TAP[role]
        assert trellis.offsets_residue(role, [0, -tap, -33]) == 0
        assert trellis.offsets_residue(role, [0, -tap, -33, 0]) == 1


# -----------------------------------------------------------------------------
# Acquisition
# -----------------------------------------------------------------------------
def test_zero_flags_give_the_state():
    for role in ROLES:
        symbols = trellis.tsg_symbols(role, 3000)
        for logical in range(4):
            for start in (0, 517, 2000):
                flags = symbols[start:start + 33, logical] == 0
                state = trellis.state_from_zero_flags(role, flags, logical)
                following = trellis.tsg_from_state(role, state, 500)
                assert np.array_equal(following, symbols[start + 33:start + 533])


def test_lfsr_runs_back():
    for role in ROLES:
        _, state = trellis.lfsr_bits(role, 700)
        earlier = trellis.lfsr_step(role, state, -300)
        assert earlier == trellis.lfsr_bits(role, 400)[1]
        assert trellis.lfsr_step(role, earlier, 300) == state


def test_acquire_every_pair_both_polarities():
    for role in ROLES:
        symbols = trellis.tsg_symbols(role, 3000).astype(np.int64)
        for logical in range(4):
            for start in (0, 517, 2000):
                for polarity in (1, -1):
                    observed = polarity * symbols[start:start + 80, logical]
                    state, found, sign = trellis.acquire(role, observed)
                    assert (found, sign) == (logical, polarity), (role, logical, start, polarity)
                    assert len(trellis.acquisitions(role, observed)) == 1
                    following = trellis.tsg_from_state(role, state, 300)
                    assert np.array_equal(following, symbols[start + 80:start + 380])

                    # with 33 decisions the truth is among the fits
                    short = trellis.acquisitions(role, observed[:33])
                    assert any(item[1:] == (logical, polarity) for item in short)


def test_master_differs_from_slave():
    master = trellis.tsg_symbols("master", 4096)
    slave = trellis.tsg_symbols("slave", 4096)
    for pair in range(4):
        assert (master[:, pair] != slave[:, pair]).mean() > 0.3

    for pair in range(4):
        raised = False
        try:
            trellis.acquire("slave", master[100:200, pair])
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
