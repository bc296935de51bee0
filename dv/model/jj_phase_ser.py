#!/usr/bin/env python3
# =============================================================================
# jj_phase_ser.py
# SER of the adapted hybrid at the worst arrival phase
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
import jj_preset_gen as gen  # noqa: E402
import jj_ref_adapt as adapt  # noqa: E402

# -----------------------------------------------------------------------------
# Settings
# -----------------------------------------------------------------------------
START_DB         = {"edge": 21.5, "reach": 24.25}    # the target's SNR on seed 1
WALK_STEP        = 1.0
WALK_LIMIT       = 12
REFERENCE_DB     = {"edge": 20.51, "reach": 23.69}    # reference decoder, seed 1 (make ser-depth)
TARGET_DB        = {"edge": 1.0, "reach": 0.5}
SEED             = 1


# -----------------------------------------------------------------------------
# Points
# -----------------------------------------------------------------------------
def worst_case(variant, table, best=False):
    """Arrival phase whose chosen class ends reference training with the largest slicer MSE (30 dB SNR), or
    with the smallest when best is set."""
    index, cases = adapt.study_cases(variant, table)
    result = adapt.train([case["channel"] for case in cases], [case["noise"] for case in cases],
                         [case["entry"] for case in cases], adapt.DECODER_POST[variant], {})
    errors = [adapt.slicer_mse(case["channel"], case["noise"], result["ffe"][row], result["gain"][row],
                               result["post"][row]) for row, case in enumerate(cases)]
    return index, cases[int(np.argmin(errors) if best else np.argmax(errors))], errors


def adapted_designs(variant, case, snrs):
    """Reference training of the chosen class at every SNR, one row per SNR, frozen and given as designs."""
    length = adapt.STUDY_LENGTH[variant]
    noises = [case["noise"] * 10.0 ** ((gen.DESIGN_SNR_DB - snr) / 10.0) for snr in snrs]
    result = adapt.train([case["channel"]] * len(snrs), noises, [case["entry"]] * len(snrs),
                         adapt.DECODER_POST[variant], {})
    designs = []
    for row, noise in enumerate(noises):
        weights = result["gain"][row] * result["ffe"][row]
        designs.append({"weights": np.tile(weights, (4, 1)), "post": np.tile(result["post"][row], (4, 1)),
                        "channel": case["channel"], "delay": adapt.CURSOR, "noise_variance": noise,
                        "mse": adapt.slicer_mse(case["channel"], noise, result["ffe"][row], result["gain"][row],
                                                result["post"][row]), "length": length})
    return designs


def main(argv=None):
    parser = argparse.ArgumentParser(description="SER of the adapted hybrid at the worst arrival phase")
    parser.add_argument("--out", required=True)
    parser.add_argument("--variants", default="edge,reach")
    parser.add_argument("--workers", type=int, default=2)
    parser.add_argument("--best", action="store_true", help="the best arrival phase instead of the worst")
    arguments = parser.parse_args(argv)
    started = time.time()
    table = gen.build_table()
    lines = [f"every pair at the {'best' if arguments.best else 'worst'} arrival phase of the study length, the chosen class trained on the reference "
             f"({adapt.REFERENCE_CLOCKS} clocks, engine rules, gain code {adapt.MASTER_CODE}) at the SNR of the point "
             f"and frozen; hybrid decoder with a slicer-fed tail; seed {SEED}; SER of 1D symbols"]
    with multiprocessing.Pool(min(arguments.workers, 2)) as pool:
        for variant in arguments.variants.split(","):
            figures = floating.VARIANTS[variant]
            index, case, errors = worst_case(variant, table, arguments.best)
            lines += ["", f"{variant} {adapt.STUDY_LENGTH[variant]} m, bin {index}: "
                      f"{'best' if arguments.best else 'worst'} arrival {case['arrival']} "
                      f"(class {case['class']}, sampling phase {case['phase']}), adapted slicer MSE at 30 dB from "
                      f"{10 * np.log10(min(errors)):.2f} dB (best arrival) to {10 * np.log10(max(errors)):.2f} dB "
                      "(worst arrival)",
                      f"{'SNR':>6s} {'MSE dB':>7s} {'SER':>9s} {'events':>6s} {'quartets':>9s}"]
            points = []

            def run(snr):
                design = adapted_designs(variant, case, [snr])[0]
                total = loop.frozen_point(design, figures["inside"], figures["depth"], SEED, pool)
                points.append((snr, total["ser"], total["symbols"]))
                lines.append(f"{snr:6.2f} {10 * np.log10(design['mse']):7.2f} {total['ser']:9.2e} "
                             f"{total['events']:6d} {total['quartets']:9d}")
                print(lines[-1], flush=True)
                return total["ser"]

            # walk from the target's SNR until the SER crosses 1e-4, then halve the bracketing step
            snr = START_DB[variant]
            step = WALK_STEP if run(snr) >= floating.TARGET_SER else -WALK_STEP
            bracketed = False
            for _ in range(WALK_LIMIT):
                snr += step
                if (run(snr) < floating.TARGET_SER) == (step > 0):
                    bracketed = True
                    break
            if bracketed:
                run(snr - step / 2)
            floor_value = 1.0 / min(point[2] for point in points)
            snr_db, bounded = floating.snr_at_target([(point[0], point[1]) for point in points], floor_value)
            if snr_db is None:
                lines.append("SNR at 1e-4: not bracketed")
            else:
                loss = snr_db - REFERENCE_DB[variant]
                lines.append(f"SNR at 1e-4: {snr_db:.2f} dB{'*' if bounded else ''}, reference {REFERENCE_DB[variant]:.2f} "
                             f"dB, loss {loss:.2f} dB against the target of {TARGET_DB[variant]:.1f} dB: "
                             + ("met" if loss <= TARGET_DB[variant] else "missed"))
    lines.append(f"total run time {time.time() - started:.0f} s")
    text = "\n".join(lines) + "\n"
    pathlib.Path(arguments.out).parent.mkdir(parents=True, exist_ok=True)
    pathlib.Path(arguments.out).write_text(text)
    print(text, end="")
    return 0


if __name__ == "__main__":
    sys.exit(main())
