#!/usr/bin/env python3
# =============================================================================
# jj_canceller_align.py
# Canceller regressor alignment against the adapted FFE
# =============================================================================
import argparse
import multiprocessing
import pathlib
import sys
import time

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
import jj_float as floating  # noqa: E402
import jj_loop_float as loop  # noqa: E402
import jj_ref_adapt as adapt  # noqa: E402
import jj_trellis as trellis  # noqa: E402

# -----------------------------------------------------------------------------
# Settings
# -----------------------------------------------------------------------------
FFE_TAPS         = 16
CURSOR_TAP       = 2
BAND_POINTS      = 513
FLOOR_DB         = {"edge": -33.8, "reach": -29.8}   # master floor in the span, re the far-end cursor (make ser-floor)
ECHO_STEPS       = (3, 4, 7, 10)                      # STEP_ECHO
REFERENCE_CLOCKS = 128 * 1024
DATA_CLOCKS      = 1024 * 1024
PROBE_EVERY      = 8192
SEED             = 11


# -----------------------------------------------------------------------------
# Alignment
# -----------------------------------------------------------------------------
def referred_real(ffe, delay):
    """Smallest real part over the band of the FFE response referred to tap 'delay', over c_2."""
    omega = np.linspace(0.0, np.pi, BAND_POINTS)
    response = np.exp(-1j * omega[:, None] * (np.arange(FFE_TAPS)[None, :] - delay)) @ ffe
    return response.real.min() / ffe[CURSOR_TAP]


def update_matrix(ffe, span, delay):
    """Mean update of the canceller misadjustment when the regressor is aligned to FFE tap 'delay'.

    Tap j of the span moves by the sum over i of c_i m[j + delay - i], so the misadjustment decays along
    every eigenvector whose eigenvalue has a positive real part and grows along the others.
    """
    matrix = np.zeros((span, span))
    for j in range(span):
        for i in range(FFE_TAPS):
            position = j + delay - i
            if 0 <= position < span:
                matrix[j, position] = ffe[i] / ffe[CURSOR_TAP]
    return matrix


def smallest_eigenvalue(ffe, span, delay):
    return np.linalg.eigvals(update_matrix(ffe, span, delay)).real.min()


def best_delay(ffe):
    return max(range(FFE_TAPS), key=lambda delay: referred_real(ffe, delay))


def energy_delay(ffe):
    """Tap nearest the FFE's delay, its energy centre."""
    return int(np.round((np.arange(FFE_TAPS) * ffe ** 2).sum() / (ffe ** 2).sum()))


# -----------------------------------------------------------------------------
# Drift of the misadjustment
# -----------------------------------------------------------------------------
def drift(job):
    """Echo misadjustment through a frozen FFE with sign-error lanes: reference phase from stage 0 on the
    master's training, then data mode on five-level data. Returns the in-span residual at the slicer
    (symbol^2, data symbol power) per probe."""
    variant, ffe, gain, cursor, mse, delay, reference, seed = job
    span = floating.VARIANTS[variant]["echo_taps"]
    reference_clocks = REFERENCE_CLOCKS if reference != "data" else 0
    rng = np.random.default_rng(seed)
    miss = rng.normal(0.0, 1.0, span)
    miss *= np.sqrt(10.0 ** (FLOOR_DB[variant] / 10.0) * cursor ** 2 / (miss ** 2).sum())
    total = reference_clocks + DATA_CLOCKS
    local = np.zeros(total + span + 32)
    local[span + 16:span + 16 + reference_clocks] = loop.training_symbols("master", reference_clocks)[:, 1]
    local[span + 16 + reference_clocks:span + 16 + total] = trellis.encode_batch(rng, 1, DATA_CLOCKS)[0][:, 1]
    noise = rng.normal(0.0, np.sqrt(mse), total)
    taps = gain * ffe
    residual = np.zeros(total + 32)
    errors = np.zeros(total)
    quarter = span // 4
    probes = []
    base = span + 16
    for k in range(total):
        # residual of sample k + 2, the newest the FFE takes; e[k] pairs tap i with w[k + 2 - i]
        newest = base + k + 2
        residual[k + 2 + 16] = miss @ local[newest - 1 - np.arange(span)]
        errors[k] = taps @ residual[k + 2 + 16 - np.arange(FFE_TAPS)] + noise[k]
        if k % PROBE_EVERY == 0:
            probes.append((k, floating.SYMBOL_POWER * (np.convolve(taps, miss) ** 2).sum()))
        sample = k - loop.ERROR_AGE
        data = k >= reference_clocks
        if sample < 0 or (data and k % 16 >= 4):
            continue
        stage = 3 if data else (0 if k < loop.STAGE_ONE else (1 if k < loop.STAGE_TWO else 2))
        if reference == "stage 2" and not data:
            stage = 2
        slot = k % 4
        index = np.arange(slot * quarter, (slot + 1) * quarter)
        regressor = local[base + sample - 1 - index - (delay - CURSOR_TAP)]
        miss[index] -= np.sign(errors[sample]) * regressor * 2.0 ** (loop.CAN_P - loop.CAN_FRAC - ECHO_STEPS[stage])
    probes.append((total, floating.SYMBOL_POWER * (np.convolve(taps, miss) ** 2).sum()))
    return probes


# -----------------------------------------------------------------------------
# Report
# -----------------------------------------------------------------------------
def decibel(value):
    return 10.0 * np.log10(value)


def rows_of(saved, variant, rule="engine"):
    cases = saved[f"{variant}_{rule}_cases"]
    return [{"arrival": int(case[0]), "class": int(case[1]), "phase": int(case[2]),
             "ffe": saved[f"{variant}_{rule}_ffe"][row], "gain": float(saved[f"{variant}_{rule}_gain"][row]),
             "post": saved[f"{variant}_{rule}_post"][row], "mmse": float(saved[f"{variant}_{rule}_mse"][row])}
            for row, case in enumerate(cases)]


def main(argv=None):
    parser = argparse.ArgumentParser(description="canceller regressor alignment against the adapted FFE")
    parser.add_argument("--sets", required=True, nargs="+", help="npz files of jj_ref_adapt.py --save")
    parser.add_argument("--out", required=True)
    parser.add_argument("--workers", type=int, default=2)
    arguments = parser.parse_args(argv)
    started = time.time()
    lines = ["adapted FFE of jj_ref_adapt.py (engine rules, reference training): smallest real part of the "
             "response referred to tap d over c_2 for d = 2 (the cursor, today's regressor) and for the best d; "
             "smallest real eigenvalue of the mean update matrix of the echo span with the regressor aligned to "
             "tap 2, to the energy centre of the FFE and to the best tap"]
    jobs, labels = [], []
    for path in arguments.sets:
        saved = np.load(path)
        for variant in ("edge", "reach"):
            if f"{variant}_engine_cases" not in saved:
                continue
            span = floating.VARIANTS[variant]["echo_taps"]
            length = adapt.STUDY_LENGTH[variant]
            lines += ["", f"{variant} {length} m, {path}",
                      f"{'arrival':>7s} {'class':>5s} {'real d=2':>8s} {'best d':>6s} {'real':>6s} {'centre':>6s} "
                      f"{'eig d=2':>8s} {'eig centre':>10s} {'eig best':>8s}"]
            rows = rows_of(saved, variant)
            worst = None
            for row in rows:
                ffe = row["ffe"]
                best = best_delay(ffe)
                centre = energy_delay(ffe)
                figure = (referred_real(ffe, CURSOR_TAP), best, referred_real(ffe, best), centre,
                          smallest_eigenvalue(ffe, span, CURSOR_TAP), smallest_eigenvalue(ffe, span, centre),
                          smallest_eigenvalue(ffe, span, best))
                lines.append(f"{row['arrival']:7d} {row['class']:5d} {figure[0]:8.3f} {figure[1]:6d} "
                             f"{figure[2]:6.3f} {figure[3]:6d} {figure[4]:8.3f} {figure[5]:10.3f} {figure[6]:8.3f}")
                if worst is None or figure[0] < worst[1][0]:
                    worst = (row, figure)
            row, figure = worst
            channel = adapt.channel_of(length, row["phase"])
            mse = adapt.slicer_mse(channel, adapt.noise_of(length), row["ffe"], row["gain"], row["post"])
            for delay in sorted({CURSOR_TAP, figure[1], figure[3]}):
                for reference in ("ref", "data") + (("stage 2",) if delay == CURSOR_TAP else ()):
                    jobs.append((variant, row["ffe"], row["gain"], channel[adapt.gen.PRE_SAMPLES], mse, delay,
                                 reference, SEED))
                    labels.append((variant, path, row["arrival"], row["class"], delay, mse, reference))
    with multiprocessing.Pool(min(arguments.workers, 2)) as pool:
        results = pool.map(drift, jobs, chunksize=1)
    lines += ["", "echo misadjustment through the FFE of the smallest real part at d = 2, with the regressor aligned "
              f"to tap d, from the master's floor: 'ref' runs {REFERENCE_CLOCKS} clocks of reference training from "
              f"stage 0 (shifts {ECHO_STEPS[:3]}, master's training) and then data mode, 'st2' the same with the "
              "reference training at the stage-2 shift throughout, 'data' starts in data mode; "
              f"data mode runs {DATA_CLOCKS} clocks at shift {ECHO_STEPS[3]} on five-level data. In-span residual at "
              "the slicer in dB re the symbol (data symbol power) at the given clock; FFE, gain and the other error "
              "frozen at the adapted set"]
    for reference in ("ref", "data"):
        start = REFERENCE_CLOCKS if reference == "ref" else 0
        marks = ([0, 8192, 16384, 65536, 131072] if start else [0]) + [start + 262144, start + 524288,
                                                                        start + 1048576]
        lines.append(f"{'variant':>7s} {'arrival':>7s} {'class':>5s} {'d':>2s} {'MSE':>6s} {'run':>4s} "
                     + " ".join(f"{mark:>8d}" for mark in marks))
        for (variant, path, arrival, cls, delay, mse, kind), probes in zip(labels, results):
            if (kind == "data") != (reference == "data"):
                continue
            values = dict(probes)
            lines.append(f"{variant:>7s} {arrival:7d} {cls:5d} {delay:2d} {decibel(mse):6.2f} "
                         f"{kind[:2] + kind[-1] if kind == 'stage 2' else kind:>4s} "
                         + " ".join(f"{decibel(values[mark]):8.2f}" if mark in values else f"{'-':>8s}"
                                    for mark in marks))
    lines.append(f"total run time {time.time() - started:.0f} s")
    text = "\n".join(lines) + "\n"
    pathlib.Path(arguments.out).parent.mkdir(parents=True, exist_ok=True)
    pathlib.Path(arguments.out).write_text(text)
    print(text, end="")
    return 0


if __name__ == "__main__":
    sys.exit(main())
