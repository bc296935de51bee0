# =============================================================================
# jj_decoder_model.py
# Direct-form trellis decoder, bit-exact reference
# =============================================================================
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
import jj_trellis as trellis  # noqa: E402

# -----------------------------------------------------------------------------
# Variant figures
# -----------------------------------------------------------------------------
VARIANTS = {
    "edge":  {"post": 1, "depth": 16, "hypotheses": 5},
    "reach": {"post": 2, "depth": 24, "hypotheses": 25},
}

LAT_FRONT_END = 2
LAT_FFE       = 5
LAT_DFE       = 2
LAT_MAP       = 1
LAT_METRIC    = 2
LAT_DEC_TAIL  = 2

NUM_STATES    = 8
NUM_PAIRS     = 4
PM_BITS       = 17
PM_MASK       = (1 << PM_BITS) - 1
PM_HALF       = 1 << (PM_BITS - 1)
BM_ERR_MAX    = 63
SYMBOL_ONE    = 2048
BRANCH_BM_MAX = NUM_PAIRS * BM_ERR_MAX * BM_ERR_MAX


def variant_figures(variant):
    if variant not in VARIANTS:
        raise ValueError(f"variant must be 'edge' or 'reach', not {variant!r}")
    return VARIANTS[variant]


def lat_decoder(variant):
    return LAT_METRIC + variant_figures(variant)["depth"] + LAT_DEC_TAIL


def lat_total(variant):
    """Clocks from c0 + k to the clock that presents rx_symbol of index k."""
    return LAT_FRONT_END + LAT_FFE + LAT_DFE + LAT_MAP + lat_decoder(variant)


# -----------------------------------------------------------------------------
# Trellis tables
# -----------------------------------------------------------------------------
NEXT_STATE = np.array(trellis.NEXT_STATE, dtype=np.int64)
BRANCH_SUBSET = np.array(trellis.SUBSET, dtype=np.int64)
SUBSET_PATTERN = np.array(trellis.SUBSET_PATTERN, dtype=np.int64)


def _predecessors():
    # Predecessors are collected by scanning states in ascending order, which
    # gives the candidate order k = 0..3 of the compare-select.
    states = np.zeros((NUM_STATES, 4), dtype=np.int64)
    branches = np.zeros((NUM_STATES, 4), dtype=np.int64)
    count = [0] * NUM_STATES
    for state in range(NUM_STATES):
        for branch in range(4):
            target = NEXT_STATE[state, branch]
            states[target, count[target]] = state
            branches[target, count[target]] = branch
            count[target] += 1
    if count != [4] * NUM_STATES:
        raise RuntimeError("every state must have four incoming branches")
    return states, branches


PRED_STATE, PRED_BRANCH = _predecessors()

# bit l of the A-type pattern of the branch from state s, [state, branch, pair]
BRANCH_TYPE_B = ((SUBSET_PATTERN[BRANCH_SUBSET][..., None] >> np.arange(NUM_PAIRS)) & 1).astype(bool)

NEXT_STATE_LIST = trellis.NEXT_STATE
BRANCH_OF = [[trellis.branch_of(state, subset) for subset in range(8)] for state in range(NUM_STATES)]
ROWS = np.arange(NUM_STATES)

TYPE_CHANGE = {-2: -1, -1: 0, 0: 1, 1: 0, 2: 1}


# -----------------------------------------------------------------------------
# Modulo path metrics
# -----------------------------------------------------------------------------
def modulo_less(first, second):
    return ((first - second) & PM_MASK) >= PM_HALF


def _modulo_best(metrics, states):
    # linear scan with a strict compare keeps the lowest state on a tie
    best = None
    for state in states:
        if best is None or modulo_less(metrics[state], metrics[best]):
            best = state
    return best


def _pattern(quartet):
    return sum(1 << pair for pair in range(NUM_PAIRS) if quartet[pair] % 2 == 0)


# -----------------------------------------------------------------------------
# 1D and 4D metrics
# -----------------------------------------------------------------------------
def nearest_points(target):
    point_a = np.where(target >= 0, 1, -1)
    point_b = np.where(target >= SYMBOL_ONE, 2, np.where(target < -SYMBOL_ONE, -2, 0))
    return point_a, point_b


def metric_1d(target, point):
    error = np.minimum(BM_ERR_MAX, (np.abs(target - SYMBOL_ONE * point) + 32) >> 6)
    return error * error


def branch_metrics(target):
    """4D metrics of every branch from a per-state 1D target [8, 4].

    Returns (metric [8, 4], quartet [8, 4, 4]) indexed by state and branch.
    """
    point_a, point_b = nearest_points(target)
    metric_a = metric_1d(target, point_a)
    metric_b = metric_1d(target, point_b)

    type_b = BRANCH_TYPE_B
    sum_a = np.where(type_b, metric_b[:, None, :], metric_a[:, None, :]).sum(axis=2)
    sum_b = np.where(type_b, metric_a[:, None, :], metric_b[:, None, :]).sum(axis=2)
    b_half = sum_b < sum_a

    chosen_b = type_b ^ b_half[..., None]
    quartet = np.where(chosen_b, point_b[:, None, :], point_a[:, None, :])
    return np.minimum(sum_a, sum_b), quartet


def step_postcursors(post, n, variant):
    """Decoder postcursors per step as ([n, 4], [n, 4]) from [4, P] or [n, 4, P]."""
    figures = variant_figures(variant)
    post = np.asarray(post, dtype=np.int64)
    if post.ndim != 3:
        post = np.broadcast_to(post.reshape(NUM_PAIRS, -1)[None], (n, NUM_PAIRS, post.size // NUM_PAIRS))
    if post.shape[0] != n or post.shape[2] < figures["post"]:
        raise ValueError(f"{variant} needs {figures['post']} postcursors per pair and step")
    post1 = post[:, :, 0]
    post2 = post[:, :, 1] if figures["post"] > 1 else np.zeros((n, NUM_PAIRS), dtype=np.int64)
    return post1, post2


def lookahead_tables(y, post, variant):
    """1D metrics of every hypothesis, [n, pair, type, hypothesis].

    Hypothesis index is h1 + 2 (EDGE) or 5 * (h1 + 2) + (h2 + 2) (REACH).
    post is [4, P], or [n, 4, P] when the postcursors change from step to step.
    """
    figures = variant_figures(variant)
    y = np.asarray(y, dtype=np.int64)
    symbols = np.arange(-2, 3)
    if figures["post"] == 1:
        h1 = symbols
        h2 = np.zeros_like(symbols)
    else:
        h1 = np.repeat(symbols, 5)
        h2 = np.tile(symbols, 5)
    post1, post2 = step_postcursors(post, y.shape[0], variant)
    target = (16 * y[:, :, None] - post1[:, :, None] * h1[None, None, :]
              - post2[:, :, None] * h2[None, None, :])
    point_a, point_b = nearest_points(target)
    return np.stack([metric_1d(target, point_a), metric_1d(target, point_b)], axis=2)


# -----------------------------------------------------------------------------
# Path-break correction
# -----------------------------------------------------------------------------
def correct_to_path(quartet, kappa, sigma):
    """Entry leaving sigma changed to the nearest branch from kappa back onto its path.

    Returns (quartet, branch), branch taken from kappa.
    """
    pattern = trellis.pattern_of(quartet)
    entry_branch = BRANCH_OF[sigma][trellis.PATTERN_SUBSET[pattern]]
    if entry_branch < 0:
        raise ValueError(f"quartet {list(quartet)} is not a branch of state {sigma}")
    sigma1 = NEXT_STATE_LIST[sigma][entry_branch]

    # candidate branches
    if kappa % 2 == sigma % 2:
        branches = [branch for branch in range(4) if NEXT_STATE_LIST[kappa][branch] == sigma1]
    else:
        branches = [branch for branch in range(4) if NEXT_STATE_LIST[kappa][branch] % 2 == sigma1 % 2]

    # nearest half
    best = None
    for branch in branches:
        subset = BRANCH_SUBSET[kappa, branch]
        for half in (0, 1):
            candidate = int(SUBSET_PATTERN[subset]) ^ (0xF * half)
            distance = bin(pattern ^ candidate).count("1")
            if best is None or distance < best[0]:
                best = (distance, branch, candidate)
    _, branch, target = best

    corrected = [int(symbol) for symbol in quartet]
    for pair in range(NUM_PAIRS):
        if ((pattern ^ target) >> pair) & 1:
            corrected[pair] = TYPE_CHANGE[corrected[pair]]
    return np.array(corrected, dtype=np.int64), branch


# -----------------------------------------------------------------------------
# Decoder
# -----------------------------------------------------------------------------
def decode(y, post, trellis_en, variant, run_start=0, check=False, stats=None):
    """Decode logical quartets y [n, 4] with postcursors post [4][P] or [n, 4, P].

    trellis_en [n] is CTRL.trellis_en in force when index k is emitted.
    Indices before run_start belong to the stopped path and are ignored, so
    index run_start is the first step. Indices whose emission needs samples
    beyond the end of y are returned with valid 0.
    Returns (rx [n, 4], valid [n], path_break [n]) indexed by sample index.
    With check set, the lookahead form of the 1D metrics is computed as well
    and compared with the direct form at every step, and the candidate spread
    is checked against the metric bound. stats, when a dict, receives the
    largest candidate spread and the path-break count.
    """
    figures = variant_figures(variant)
    depth = figures["depth"]
    y = np.asarray(y, dtype=np.int64)
    n = y.shape[0]
    post1, post2 = step_postcursors(post, n, variant)
    trellis_en = np.broadcast_to(np.asarray(trellis_en, dtype=bool), (n,))

    rx = np.zeros((n, NUM_PAIRS), dtype=np.int64)
    valid = np.zeros(n, dtype=bool)
    path_break = np.zeros(n, dtype=bool)

    tables = lookahead_tables(y, post, variant) if check else None
    pair_index = np.arange(NUM_PAIRS)

    # start of the path
    metric = np.zeros(NUM_STATES, dtype=np.int64)
    survivor = np.zeros((NUM_STATES, depth, NUM_PAIRS), dtype=np.int64)
    left_state = np.zeros((NUM_STATES, depth), dtype=np.int64)
    kappa = 0
    emitting = False
    largest_spread = 0
    breaks = 0

    for step in range(run_start, n):
        # per-state 1D targets
        newest = survivor[:, 0, :]
        second = survivor[:, 1, :]
        target = 16 * y[step][None, :] - post1[step][None, :] * newest - post2[step][None, :] * second

        if check:
            if figures["post"] == 1:
                hypothesis = newest + 2
            else:
                hypothesis = 5 * (newest + 2) + (second + 2)
            selected = tables[step][pair_index[None, :], :, hypothesis]
            point_a, point_b = nearest_points(target)
            direct = np.stack([metric_1d(target, point_a), metric_1d(target, point_b)], axis=2)
            if not np.array_equal(selected, direct):
                raise AssertionError(f"lookahead metric differs from direct form at index {step}")

        bm, quartet = branch_metrics(target)

        # add-compare-select
        candidate = (metric[PRED_STATE] + bm[PRED_STATE, PRED_BRANCH]) & PM_MASK
        centred = ((candidate - candidate[:, :1] + PM_HALF) & PM_MASK) - PM_HALF
        winner = centred.argmin(axis=1)
        if check:
            spread = int((centred.max(axis=1) - centred.min(axis=1)).max())
            largest_spread = max(largest_spread, spread)
            if spread >= PM_HALF:
                raise AssertionError(f"candidate spread {spread} at index {step}")
            state_spread = int(np.ptp(((metric - metric[0] + PM_HALF) & PM_MASK) - PM_HALF))
            if state_spread > 2 * BRANCH_BM_MAX:
                raise AssertionError(f"path metric spread {state_spread} at index {step}")
        origin = PRED_STATE[ROWS, winner]
        branch = PRED_BRANCH[ROWS, winner]
        metric = candidate[ROWS, winner]

        new_survivor = np.empty_like(survivor)
        new_survivor[:, 0, :] = quartet[origin, branch]
        new_survivor[:, 1:, :] = survivor[origin, :depth - 1, :]
        new_left = np.empty_like(left_state)
        new_left[:, 0] = origin
        new_left[:, 1:] = left_state[origin, :depth - 1]
        survivor = new_survivor
        left_state = new_left

        # output stage
        index = step - depth + 1
        if index < run_start:
            continue
        if not trellis_en[index]:
            emitting = False
            continue
        valid[index] = True
        metrics = metric.tolist()
        oldest_left = left_state[:, depth - 1].tolist()
        best = _modulo_best(metrics, range(NUM_STATES))
        if not emitting:
            kappa = oldest_left[best]
            emitting = True
        leaving = [state for state in range(NUM_STATES) if oldest_left[state] == kappa]
        if leaving:
            chosen = _modulo_best(metrics, leaving)
            emitted = survivor[chosen, depth - 1]
            out_branch = BRANCH_OF[kappa][trellis.PATTERN_SUBSET[_pattern(emitted.tolist())]]
            if out_branch < 0:
                raise AssertionError(f"survivor entry is not a branch of its own state at index {index}")
        else:
            sigma = int(left_state[best, depth - 1])
            emitted, out_branch = correct_to_path(survivor[best, depth - 1], kappa, sigma)
            path_break[index] = True
            breaks += 1
        rx[index] = emitted
        kappa = NEXT_STATE_LIST[kappa][out_branch]

    if stats is not None:
        stats["largest_spread"] = largest_spread
        stats["path_breaks"] = breaks
    return rx, valid, path_break


# -----------------------------------------------------------------------------
# Sequence legality
# -----------------------------------------------------------------------------
def first_illegal(rx, valid):
    """Index of the first emitted quartet that no trellis path can follow, or -1.

    The set of states that fit the emitted sequence is tracked, starting from
    every state at each rise of valid.
    """
    rx = np.asarray(rx)
    valid = np.asarray(valid, dtype=bool)
    possible = None
    for index in range(rx.shape[0]):
        if not valid[index]:
            possible = None
            continue
        quartet = rx[index]
        if np.any((quartet < -2) | (quartet > 2)):
            return index
        subset = trellis.subset_of_quartet(quartet)
        states = range(NUM_STATES) if possible is None else possible
        following = set()
        for state in states:
            branch = trellis.branch_of(state, subset)
            if branch >= 0:
                following.add(int(NEXT_STATE[state, branch]))
        if not following:
            return index
        possible = following
    return -1


def is_legal_sequence(rx, valid):
    return first_illegal(rx, valid) < 0
