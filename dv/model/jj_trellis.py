# =============================================================================
# jj_trellis.py
# Trellis tables, far-end encoder and training generator
# =============================================================================
"""Eight-state 4D trellis code and three-level training generator.

Tables (module constants, plain lists of int):
    A_POINTS, B_POINTS     1D points of type A and type B
    SUBSET_PATTERN[8]      A-type pattern of each subset, bit j = 1 when pair j is B
    NEXT_STATE[8][4]       next state for state s and branch b
    SUBSET[8][4]           subset emitted by state s on branch b

Functions:
    pattern_of(q)              type pattern of a quartet
    subset_of_quartet(q)       subset index of a quartet
    branch_of(state, subset)   branch b leaving state with that subset, or -1
    subset_points(subset)      all quartets of a subset, array [n, 4]
    encode(rng, n, state=0)    far-end transmitter, (quartets[n, 4], states[n + 1])
    tsg_symbols(role, n, seed=None)        training symbols [n, 4]
    tsg_from_state(role, state, n)         training symbols after a known state
    lfsr_step(role, state, steps)          state after further steps (negative steps run back)
    state_from_zero_flags(role, flags, l)  state from 33 zero flags of logical pair l
    lock_frame_offsets(l)                  sign taps of pair l in the frame of its zero flags
    acquisitions(role, decisions)          every (state, logical, polarity) that fits the decisions
    acquire(role, decisions)               the first of them by the order of the lock stage
    recursion_is_primitive(role)           whether the recursion has period 2^33 - 1
    linear_complexity(bits)                Berlekamp-Massey length of a bit sequence
    offsets_residue(role, offsets)         sum of x^e over the offsets modulo the recursion
    free_distance(next_state, subset)      squared free distance by path search
    check_rules(next_state, subset)        structural rules of the tables
    tsg_correlation(n, max_lag=6)          worst normalized cross-correlation
"""

import heapq
import itertools

import numpy as np

# -----------------------------------------------------------------------------
# Partition and trellis
# -----------------------------------------------------------------------------
A_POINTS = [-1, 1]
B_POINTS = [-2, 0, 2]

SUBSET_PATTERN = [0b0000, 0b0010, 0b0110, 0b0100, 0b1010, 0b1000, 0b1100, 0b1110]


def _build_trellis():
    next_state = [[0] * 4 for _ in range(8)]
    subset = [[0] * 4 for _ in range(8)]
    for state in range(8):
        half = state // 2
        for branch in range(4):
            if state % 2 == 0:
                next_state[state][branch] = branch
                subset[state][branch] = 2 * ((half + branch) % 4)
            else:
                next_state[state][branch] = 4 + branch
                subset[state][branch] = 2 * ((half + branch) % 4) + 1
    return next_state, subset


NEXT_STATE, SUBSET = _build_trellis()

# pattern -> (subset, half), half 0 = A-type, 1 = B-type
PATTERN_SUBSET = [0] * 16
PATTERN_HALF = [0] * 16
for _subset, _pattern in enumerate(SUBSET_PATTERN):
    PATTERN_SUBSET[_pattern] = _subset
    PATTERN_HALF[_pattern] = 0
    PATTERN_SUBSET[_pattern ^ 0xF] = _subset
    PATTERN_HALF[_pattern ^ 0xF] = 1


def is_type_b(symbol):
    """True for -2, 0, +2 (works on arrays)."""
    return np.asarray(symbol) % 2 == 0


def pattern_of(quartet):
    """Type pattern of a quartet (or of an array [..., 4] of quartets)."""
    quartet = np.asarray(quartet)
    bits = is_type_b(quartet).astype(np.int64)
    pattern = bits[..., 0] | (bits[..., 1] << 1) | (bits[..., 2] << 2) | (bits[..., 3] << 3)
    return int(pattern) if pattern.ndim == 0 else pattern


def subset_of_quartet(quartet):
    """Subset index 0..7 of a quartet (or array [..., 4])."""
    pattern = pattern_of(quartet)
    return np.asarray(PATTERN_SUBSET)[pattern] if isinstance(pattern, np.ndarray) else PATTERN_SUBSET[pattern]


def branch_of(state, subset, subset_table=None):
    """Branch leaving state that emits subset, or -1 when there is none."""
    table = SUBSET if subset_table is None else subset_table
    for branch in range(4):
        if table[state][branch] == subset:
            return branch
    return -1


def subset_points(subset):
    """All quartets of one subset, int8 array [n, 4]."""
    points = []
    for pattern in (SUBSET_PATTERN[subset], SUBSET_PATTERN[subset] ^ 0xF):
        choices = [B_POINTS if (pattern >> pair) & 1 else A_POINTS for pair in range(4)]
        points.extend(itertools.product(*choices))
    return np.array(points, dtype=np.int8)


# -----------------------------------------------------------------------------
# Far-end transmitter
# -----------------------------------------------------------------------------
def encode(rng, n, state=0):
    """Trellis-coded quartets from a seeded numpy Generator.

    Every period draws a branch, then the A-type or B-type half, then every
    coordinate among the points of its type, all uniformly.
    Returns (quartets int8 [n, 4], states int64 [n + 1]), states[0] = state.
    """
    branches = rng.integers(0, 4, n)
    halves = rng.integers(0, 2, n)
    a_draw = rng.integers(0, 2, (n, 4))
    b_draw = rng.integers(0, 3, (n, 4))

    states = np.empty(n + 1, dtype=np.int64)
    states[0] = state
    next_table = np.array(NEXT_STATE)
    for index in range(n):
        states[index + 1] = next_table[states[index], branches[index]]

    subsets = np.array(SUBSET)[states[:-1], branches]
    patterns = np.array(SUBSET_PATTERN)[subsets] ^ (0xF * halves)
    type_b = ((patterns[:, None] >> np.arange(4)) & 1).astype(bool)
    quartets = np.where(type_b, np.array(B_POINTS)[b_draw], np.array(A_POINTS)[a_draw])
    return quartets.astype(np.int8), states


def encode_batch(rng, streams, n):
    """Independent encoder streams, int8 [streams, n, 4], each from state 0."""
    branches = rng.integers(0, 4, (streams, n))
    halves = rng.integers(0, 2, (streams, n))
    a_draw = rng.integers(0, 2, (streams, n, 4))
    b_draw = rng.integers(0, 3, (streams, n, 4))

    next_table = np.array(NEXT_STATE)
    subset_table = np.array(SUBSET)
    states = np.zeros(streams, dtype=np.int64)
    subsets = np.empty((streams, n), dtype=np.int64)
    for index in range(n):
        subsets[:, index] = subset_table[states, branches[:, index]]
        states = next_table[states, branches[:, index]]

    patterns = np.array(SUBSET_PATTERN)[subsets] ^ (0xF * halves)
    type_b = ((patterns[..., None] >> np.arange(4)) & 1).astype(bool)
    quartets = np.where(type_b, np.array(B_POINTS)[b_draw], np.array(A_POINTS)[a_draw])
    return quartets.astype(np.int8)


# -----------------------------------------------------------------------------
# Training-sequence generator
# -----------------------------------------------------------------------------
LFSR_BITS = 33
LFSR_MASK = (1 << LFSR_BITS) - 1
LFSR_SEED = {"master": 0x1_2345_6789, "slave": 0x0_9876_5432}
LFSR_TAP = {"master": 13, "slave": 20}

# (Zj, Gj, Hj) for pairs 0..3
PAIR_TAPS = [(27, 4, 15), (3, 8, 17), (11, 5, 26), (19, 2, 30)]


def _role(role):
    if role not in LFSR_SEED:
        raise ValueError(f"role must be 'master' or 'slave', not {role!r}")
    return role


def lfsr_bits(role, n, state=None):
    """LFSR bits s[-33..n-1] as uint8 [n + 33] and the state after step n-1.

    Bit k of a state holds s[m - k] after step m, so the seed (state before
    step 0) holds s[-1 - k] in bit k.
    """
    role = _role(role)
    state = LFSR_SEED[role] if state is None else int(state) & LFSR_MASK
    tap = LFSR_TAP[role]
    bits = np.empty(n + LFSR_BITS, dtype=np.uint8)
    for k in range(LFSR_BITS):
        bits[LFSR_BITS - 1 - k] = (state >> k) & 1
    sequence = bits.tolist()
    for index in range(LFSR_BITS, n + LFSR_BITS):
        sequence[index] = sequence[index - tap] ^ sequence[index - LFSR_BITS]
    bits = np.array(sequence, dtype=np.uint8)

    final = 0
    for k in range(LFSR_BITS):
        final |= int(bits[n + LFSR_BITS - 1 - k]) << k
    return bits, final


def _symbols_from_bits(bits, n):
    offset = LFSR_BITS
    symbols = np.empty((n, 4), dtype=np.int8)
    for pair, (zero_tap, sign_tap, sign_tap2) in enumerate(PAIR_TAPS):
        zero = bits[offset - zero_tap:offset - zero_tap + n]
        sign = bits[offset - sign_tap:offset - sign_tap + n] ^ bits[offset - sign_tap2:offset - sign_tap2 + n]
        symbols[:, pair] = np.where(zero == 1, 0, 1 - 2 * sign.astype(np.int8))
    return symbols


def tsg_symbols(role, n, seed=None):
    """Training symbols of steps 0..n-1, int8 [n, 4] in -1, 0, +1.

    role is 'master' or 'slave'; seed overrides the state before step 0.
    """
    bits, _ = lfsr_bits(role, n, seed)
    return _symbols_from_bits(bits, n)


def tsg_from_state(role, state, n):
    """Training symbols of the n steps that follow a known LFSR state."""
    return tsg_symbols(role, n, seed=state)


def lfsr_step(role, state, steps):
    """LFSR state after `steps` further steps, or before them when steps is negative."""
    tap = LFSR_TAP[_role(role)]
    state = int(state) & LFSR_MASK
    for _ in range(max(0, steps)):
        new_bit = ((state >> (tap - 1)) ^ (state >> (LFSR_BITS - 1))) & 1
        state = ((state << 1) | new_bit) & LFSR_MASK
    for _ in range(max(0, -steps)):
        # s[n - 33] = s[n] xor s[n - tap], with s[n] in bit 0
        oldest = (state ^ (state >> tap)) & 1
        state = (state >> 1) | (oldest << (LFSR_BITS - 1))
    return state


def state_from_zero_flags(role, flags, logical):
    """LFSR state after the step of the last of 33 consecutive zero flags of one logical pair.

    A zero flag is 1 when the symbol is 0. The flags of pair l after steps n-32..n
    are s[n-32-Zl]..s[n-Zl], a whole state Zl steps back.
    """
    flags = np.asarray(flags).reshape(-1)[-LFSR_BITS:]
    if flags.size != LFSR_BITS:
        raise ValueError("33 zero flags are needed")
    state = 0
    for k in range(LFSR_BITS):
        state |= int(flags[LFSR_BITS - 1 - k] != 0) << k
    return lfsr_step(role, state, PAIR_TAPS[logical][0])


def lock_frame_offsets(logical):
    """(Zl - Gl, Zl - Hl): pair l's sign is t[i + a] xor t[i + b] when its zero flag is t[i]."""
    zero_tap, sign_tap, sign_tap2 = PAIR_TAPS[logical]
    return zero_tap - sign_tap, zero_tap - sign_tap2


def acquisitions(role, decisions):
    """Every (state, logical, polarity) under which 33 or more decisions of one pair are exact.

    decisions are three-level values of consecutive steps. The state is the one after
    the step of the last decision, so tsg_from_state(role, state, k)[:, logical] times
    polarity continues them. The order is that of the tie rule of the lock stage:
    lowest logical pair first, then polarity +1.
    """
    decisions = np.asarray(decisions).reshape(-1).astype(np.int64)
    if decisions.size < LFSR_BITS:
        raise ValueError("33 decisions are needed")
    flags = (decisions[:LFSR_BITS] == 0).astype(np.int64)
    found = []
    for logical in range(4):
        start = state_from_zero_flags(role, flags, logical)
        earlier = lfsr_step(role, start, -LFSR_BITS)
        predicted = tsg_from_state(role, earlier, decisions.size)[:, logical].astype(np.int64)
        for polarity in (1, -1):
            if np.array_equal(polarity * predicted, decisions):
                found.append((lfsr_step(role, start, decisions.size - LFSR_BITS), logical, polarity))
    return found


def acquire(role, decisions):
    """(state, logical, polarity) of the first fit of acquisitions(); ValueError when none fits."""
    found = acquisitions(role, decisions)
    if not found:
        raise ValueError("the decisions fit no logical pair at either polarity")
    return found[0]


# -----------------------------------------------------------------------------
# Algebra of the recursion
# -----------------------------------------------------------------------------
PERIOD = (1 << LFSR_BITS) - 1
PERIOD_FACTORS = (7, 23, 89, 599479)


def recursion_polynomial(role):
    """x^33 + x^(33 - tap) + 1 as a bit mask, the characteristic polynomial of s."""
    return (1 << LFSR_BITS) | (1 << (LFSR_BITS - LFSR_TAP[_role(role)])) | 1


def _reduce(value, modulus):
    degree = modulus.bit_length() - 1
    while value and value.bit_length() - 1 >= degree:
        value ^= modulus << (value.bit_length() - 1 - degree)
    return value


def _multiply(first, second, modulus):
    product = 0
    while second:
        if second & 1:
            product ^= first
        second >>= 1
        first = _reduce(first << 1, modulus)
    return _reduce(product, modulus)


def _power(base, exponent, modulus):
    result = 1
    while exponent:
        if exponent & 1:
            result = _multiply(result, base, modulus)
        base = _multiply(base, base, modulus)
        exponent >>= 1
    return result


def recursion_is_primitive(role):
    """True when x has order 2^33 - 1 modulo the recursion polynomial."""
    product = 1
    for factor in PERIOD_FACTORS:
        assert all(factor % divisor for divisor in range(2, int(factor ** 0.5) + 1))
        product *= factor
    assert product == PERIOD
    modulus = recursion_polynomial(role)
    if _power(2, PERIOD, modulus) != 1:
        return False
    return all(_power(2, PERIOD // factor, modulus) != 1 for factor in PERIOD_FACTORS)


def linear_complexity(bits):
    """Length of the shortest linear recursion that produces the bits (Berlekamp-Massey)."""
    bits = [int(bit) & 1 for bit in bits]
    current, previous = [1], [1]
    length, shift = 0, 1
    for index, bit in enumerate(bits):
        discrepancy = bit
        for k in range(1, length + 1):
            discrepancy ^= current[k] & bits[index - k]
        if discrepancy == 0:
            shift += 1
            continue
        update = current + [0] * max(0, len(previous) + shift - len(current))
        for k, value in enumerate(previous):
            update[k + shift] ^= value
        if 2 * length <= index:
            previous, length, shift = current, index + 1 - length, 1
        else:
            shift += 1
        current = update
    return length


def offsets_residue(role, offsets):
    """Sum of x^e over the offsets, reduced modulo the recursion polynomial.

    Multiplying by x advances the sequence by one step, so the sequence
    sum t[i + e] is zero when the residue is 0 and equals t when it is 1.
    """
    modulus = recursion_polynomial(role)
    tap = LFSR_TAP[_role(role)]
    inverse = (1 << (LFSR_BITS - 1)) | (1 << (LFSR_BITS - 1 - tap))
    residue = 0
    for offset in offsets:
        base = 2 if offset >= 0 else inverse
        residue ^= _power(base, abs(int(offset)), modulus)
    return residue


# -----------------------------------------------------------------------------
# Distance checks
# -----------------------------------------------------------------------------
def subset_distance_table():
    """Minimum squared distance between points of every pair of subsets.

    Returns (between[8][8], within[8]); between[s][s] is 0 (same point) and
    within[s] is the smallest distance between two distinct points of s.
    """
    points = [subset_points(subset).astype(np.int64) for subset in range(8)]
    between = np.zeros((8, 8), dtype=np.int64)
    within = np.zeros(8, dtype=np.int64)
    for first in range(8):
        for second in range(8):
            difference = points[first][:, None, :] - points[second][None, :, :]
            distance = (difference ** 2).sum(axis=2)
            if first == second:
                within[first] = distance[distance > 0].min()
            else:
                between[first, second] = distance.min()
    return between, within


def free_distance(next_state=None, subset=None):
    """Squared free distance of the trellis by a shortest-path search.

    Pairs of paths leave a common state on different branches and are followed
    through the product trellis until they first meet again (Dijkstra on the
    accumulated subset distances). Parallel transitions add the smallest
    distance inside a subset. Returns (d2_free, d2_paths, d2_parallel).
    """
    next_state = NEXT_STATE if next_state is None else next_state
    subset = SUBSET if subset is None else subset
    between, within = subset_distance_table()
    states = len(next_state)
    branches = len(next_state[0])

    parallel = int(min(within[subset[state][branch]] for state in range(states) for branch in range(branches)))

    heap = []
    for state in range(states):
        for first, second in itertools.permutations(range(branches), 2):
            cost = int(between[subset[state][first], subset[state][second]])
            if subset[state][first] == subset[state][second]:
                cost = 0
            heapq.heappush(heap, (cost, next_state[state][first], next_state[state][second]))
    best = {}
    paths = None
    while heap:
        cost, upper, lower = heapq.heappop(heap)
        if upper == lower:
            paths = cost
            break
        if best.get((upper, lower), 1 << 30) <= cost:
            continue
        best[(upper, lower)] = cost
        for first in range(branches):
            for second in range(branches):
                step = int(between[subset[upper][first], subset[lower][second]])
                heapq.heappush(heap, (cost + step, next_state[upper][first], next_state[lower][second]))
    paths = 1 << 30 if paths is None else paths
    return min(paths, parallel), paths, parallel


def connectivity_depth(next_state=None):
    """Smallest k such that every state reaches every state in exactly k steps."""
    next_state = NEXT_STATE if next_state is None else next_state
    states = len(next_state)
    step = np.zeros((states, states), dtype=np.int64)
    for state in range(states):
        for target in next_state[state]:
            step[state, target] = 1
    reach = np.eye(states, dtype=np.int64)
    for depth in range(1, states + 1):
        reach = np.minimum(reach @ step, 1)
        if reach.all():
            return depth
    return -1


def check_rules(next_state=None, subset=None):
    """Structural rules of the tables, as a dict of name -> bool."""
    next_state = NEXT_STATE if next_state is None else next_state
    subset = SUBSET if subset is None else subset
    states = len(next_state)
    incoming = {state: [] for state in range(states)}
    for state in range(states):
        for branch in range(4):
            incoming[next_state[state][branch]].append(subset[state][branch])

    patterns_even = all(bin(pattern).count("1") % 2 == subset_index % 2
                        for subset_index, pattern in enumerate(SUBSET_PATTERN))
    return {
        "even_states_emit_even_subsets": all(
            subset[state][branch] % 2 == state % 2 for state in range(states) for branch in range(4)),
        "four_distinct_out": all(len(set(subset[state])) == 4 for state in range(states)),
        "four_distinct_in": all(len(incoming[state]) == 4 and len(set(incoming[state])) == 4
                                and len({item % 2 for item in incoming[state]}) == 1
                                for state in range(states)),
        "subset_parity_matches_pattern": patterns_even,
        "connectivity_depth_2": connectivity_depth(next_state) == 2,
    }


# -----------------------------------------------------------------------------
# Training-sequence correlation
# -----------------------------------------------------------------------------
def normalized_correlation(first, second, max_lag):
    """Normalized cross-correlation of two sequences at lags -max_lag..max_lag.

    Value at lag l is sum(first[n] * second[n + l]) over the overlap divided by
    the root of the product of the two overlap energies.
    """
    first = np.asarray(first, dtype=np.float64)
    second = np.asarray(second, dtype=np.float64)
    n = min(first.size, second.size)
    values = []
    for lag in range(-max_lag, max_lag + 1):
        if lag >= 0:
            upper, lower = first[:n - lag], second[lag:n]
        else:
            upper, lower = first[-lag:n], second[:n + lag]
        energy = np.sqrt((upper ** 2).sum() * (lower ** 2).sum())
        values.append((upper * lower).sum() / energy)
    return np.array(values)


def tsg_correlation(n=1 << 16, max_lag=6):
    """Worst normalized correlation of the training symbols within +-max_lag.

    Covers every pair of distinct logical pairs of one role, every pair
    combination of master against slave, and every pair against itself at
    nonzero lags. Returns dict of group -> (worst |rho|, label of the worst).
    """
    sequences = {role: tsg_symbols(role, n) for role in ("master", "slave")}
    groups = {"cross_pair": [], "master_slave": [], "auto": []}
    for role in ("master", "slave"):
        for first in range(4):
            for second in range(4):
                rho = normalized_correlation(sequences[role][:, first], sequences[role][:, second], max_lag)
                if first == second:
                    rho = np.delete(rho, max_lag)
                    groups["auto"].append((np.abs(rho).max(), f"{role} {first}"))
                elif first < second:
                    groups["cross_pair"].append((np.abs(rho).max(), f"{role} {first}-{second}"))
    for first in range(4):
        for second in range(4):
            rho = normalized_correlation(sequences["master"][:, first], sequences["slave"][:, second], max_lag)
            groups["master_slave"].append((np.abs(rho).max(), f"master {first} slave {second}"))
    return {name: max(items) for name, items in groups.items()}


# -----------------------------------------------------------------------------
# Command line
# -----------------------------------------------------------------------------
if __name__ == "__main__":
    d2_free, d2_paths, d2_parallel = free_distance()
    print(f"free distance squared   {d2_free}  (paths {d2_paths}, parallel {d2_parallel})")
    for name, passed in check_rules().items():
        print(f"{name:32s} {passed}")
    print(f"connectivity depth      {connectivity_depth()}")
    for name, (worst, label) in tsg_correlation().items():
        print(f"max |rho| {name:14s} {worst:.4f}  ({label})")
