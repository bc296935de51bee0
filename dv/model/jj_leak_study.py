#!/usr/bin/env python3
# =============================================================================
# jj_leak_study.py
# Tail leak study of the adapted hybrid
# =============================================================================
"""The fast loop is not cycle exact, so its rows rank the leaks and the
--exact rows, from the model's own adaptation, are the figures of record."""
import argparse
import multiprocessing
import pathlib
import sys
import time

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
import jj_adapt_fast as fast  # noqa: E402
import jj_float as floating  # noqa: E402
import jj_rx_model as model  # noqa: E402
import jj_ser_fixed as fixed  # noqa: E402
import jj_trellis as trellis  # noqa: E402

# -----------------------------------------------------------------------------
# Settings
# -----------------------------------------------------------------------------
LEAKS            = tuple(range(0, 16))
STUDY_QUARTETS   = 200_000
STUDY_CHUNKS     = 3


# -----------------------------------------------------------------------------
# Study
# -----------------------------------------------------------------------------
def default_schedule(variant, data_clocks):
    """Step tables of the variant, reference training through stage 2, then data mode on coded data."""
    words = {"ffe": 0xA864, "gain": 0xCA86, "dfe": 0xA975}
    chosen = fixed.VARIANTS[variant].get("steps", {})
    for name, offset in (("ffe", model.REG_STEP_FFE), ("gain", model.REG_STEP_GAIN), ("dfe", model.REG_STEP_DFE)):
        words[name] = chosen.get(offset, words[name])
    decoded = {name: [(word >> (4 * stage)) & 0xF for stage in range(4)] for name, word in words.items()}
    decide = fixed.TRAIN_CLOCKS
    return {"steps": decoded, "t1": 1024, "t2": 4096, "decide": decide, "data_start": decide,
            "clocks": decide + data_clocks}


def reference_of(symbols, lag):
    reference = np.zeros_like(symbols)
    reference[lag:] = symbols[:-lag]
    return reference


def _adapt_exact(job):
    point, leak = job
    return fixed.adapt(point, leak)


def exact_rows(point, measured, leaks, quartets, pool):
    """SER of the frozen bit-exact path after the model's own adaptation, one row per leak."""
    adapted = pool.map(_adapt_exact, [(point, leak) for leak in leaks], chunksize=1)
    jobs = []
    for run in adapted:
        jobs += [(measured, run["coefficients"], quartets // STUDY_CHUNKS, 11, chunk)
                 for chunk in range(STUDY_CHUNKS)]
    done = pool.map(fixed.run_frozen, jobs, chunksize=1)
    rows = []
    for position, (leak, run) in enumerate(zip(leaks, adapted)):
        total = fixed.total_of(done[position * STUDY_CHUNKS:(position + 1) * STUDY_CHUNKS])
        rows.append((leak, total, float(np.mean(run["final_error_rms"])), run["coefficients"]["dfe"][1, 1:]))
    return rows


def main(argv=None):
    parser = argparse.ArgumentParser(description="tail leak exploration")
    parser.add_argument("--variant", choices=sorted(fixed.VARIANTS), required=True)
    parser.add_argument("--snr", type=float, required=True, help="SNR of the adaptation")
    parser.add_argument("--measure-snr", type=float, default=None, help="SNR of the SER count (default --snr)")
    parser.add_argument("--out", required=True)
    parser.add_argument("--leaks", default=",".join(str(value) for value in LEAKS))
    parser.add_argument("--quartets", type=int, default=STUDY_QUARTETS)
    parser.add_argument("--workers", type=int, default=3)
    parser.add_argument("--data-clocks", type=int, default=fixed.DATA_CLOCKS)
    parser.add_argument("--exact", action="store_true", help="adapt with the bit-exact model instead")
    parser.add_argument("--toward-zero", action="store_true",
                        help="fast loop only: leak rounded toward zero instead of the floor of the lanes")
    arguments = parser.parse_args(argv)

    variant = arguments.variant
    leaks = [int(value) for value in arguments.leaks.split(",")]
    schedule = default_schedule(variant, arguments.data_clocks)
    point = fixed.link_point(variant, arguments.snr, False)
    measure_snr = arguments.snr if arguments.measure_snr is None else arguments.measure_snr
    _, power = floating.channel_phases(fixed.VARIANTS[variant]["length"])
    measured = dict(point, snr_db=measure_snr, noise_variance=power / 10.0 ** (measure_snr / 10.0))
    started = time.time()
    if arguments.exact:
        with multiprocessing.Pool(arguments.workers) as pool:
            rows = exact_rows(point, measured, leaks, arguments.quartets, pool)
        header = "bit-exact adaptation of jj_ser_fixed.adapt"
    else:
        rows = fast_rows(point, measured, variant, leaks, schedule, arguments)
        header = (f"fast loop with ideal reference for {schedule['decide']} clocks, then "
                  f"{arguments.data_clocks} clocks of data mode"
                  + (", leak rounded toward zero (not the lanes' floor)" if arguments.toward_zero else ""))

    lines = [f"variant {variant}, adapted at {arguments.snr:.2f} dB, counted at {measure_snr:.2f} dB, "
             f"phase {point['phase']}, lag {point['lag']}, "
             f"PGA code {point['code']}, {arguments.quartets} quartets per leak, {header}",
             f"{'leak':>4s} {'SER':>9s} {'errors':>7s} {'by pair':>24s} {'breaks':>7s} {'err rms':>8s}  "
             f"DFE f1..f16 (pair 1)"]
    for leak, total, error_rms, dfe in rows:
        lines.append(f"{leak:4d} {total['ser']:9.2e} {total['errors']:7d} "
                     f"{' '.join(str(value) for value in total['pair_errors']):>24s} {total['path_breaks']:7d} "
                     f"{error_rms:8.4f}  " + " ".join(str(value) for value in dfe))
    lines.append(f"run time {time.time() - started:.0f} s")
    text = "\n".join(lines) + "\n"
    pathlib.Path(arguments.out).parent.mkdir(parents=True, exist_ok=True)
    pathlib.Path(arguments.out).write_text(text)
    print(text, end="")
    return 0


def fast_rows(point, measured, variant, leaks, schedule, arguments):
    """SER of the frozen bit-exact path after the fast loop, one row per leak."""
    started = time.time()

    # training symbols, then coded data
    rng = np.random.default_rng([fixed.ADAPT_SEED, 0])
    far = trellis.encode_batch(rng, 1, schedule["clocks"])[0].astype(np.int64)
    far[:schedule["decide"]] = trellis.tsg_symbols("master", schedule["decide"])
    adc = fixed.received(point, far, np.zeros_like(far), rng)
    adapted = fast.adapt_fast(adc, reference_of(far, point["lag"]), variant, leaks, schedule, fixed.TIMING_PAIR,
                              arguments.toward_zero)
    print(f"adaptation {time.time() - started:.0f} s", flush=True)

    jobs = []
    for coefficients in adapted:
        frozen = {name: coefficients[name] for name in ("ffe", "gain", "dfe")}
        jobs += [(measured, frozen, arguments.quartets // STUDY_CHUNKS, 11, chunk) for chunk in range(STUDY_CHUNKS)]
    with multiprocessing.Pool(arguments.workers) as pool:
        done = pool.map(fixed.run_frozen, jobs, chunksize=1)

    rows = []
    for position, (leak, coefficients) in enumerate(zip(leaks, adapted)):
        total = fixed.total_of(done[position * STUDY_CHUNKS:(position + 1) * STUDY_CHUNKS])
        rows.append((leak, total, float(coefficients["error_rms"].mean()), coefficients["dfe"][1, 1:]))
    return rows


if __name__ == "__main__":
    sys.exit(main())
