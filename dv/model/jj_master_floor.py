#!/usr/bin/env python3
# =============================================================================
# jj_master_floor.py
# Canceller floor of the master's echo phase
# =============================================================================
import argparse
import multiprocessing
import pathlib
import sys
import time

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
import jj_cable as cable  # noqa: E402
import jj_float as floating  # noqa: E402
import jj_loop_float as loop  # noqa: E402

# -----------------------------------------------------------------------------
# Settings
# -----------------------------------------------------------------------------
UNIT             = 1024          # clocks of one sequencer unit
RUN_UNITS        = 192
FLOOR_UNITS      = (128, 192)    # units of the echo phase averaged for the floor
REACHED_DB       = 0.5           # a running mean within this of the floor counts as reached
RUNNING_UNITS    = 4
LINK_SNR_DB      = 30.0          # SNR of the link-up runs and the preset design
MASTER_CODE      = 0             # gain code of the master on its own echo at every length
GAIN_TIMEOUT     = 32            # SEQ_TIMEOUT0.gain, units
DWELL_GRAIN      = 16            # units, the dwell and the wait are proposed in multiples of this
ENTRIES          = {"restart": 0, "gain 4 U": 4 * UNIT, "stage 1": loop.STAGE_ONE}
CASES            = (("edge", 100), ("reach", 150), ("edge", 160), ("reach", 160))
SEED             = 101


# -----------------------------------------------------------------------------
# Point
# -----------------------------------------------------------------------------
def master_point(variant, length, snr_db=LINK_SNR_DB, code=MASTER_CODE):
    """Channel, echo and NEXT of the master at the phase of the far-end pulse peak."""
    taps, power = floating.channel_phases(length)
    phase = int(np.argmax(np.abs(taps).max(axis=1)))
    lag = int(np.argmax(np.abs(taps[phase])))
    return {"variant": variant, "length": length, "snr_db": snr_db, "echo": True, "phase": phase, "lag": lag,
            "channel": taps[phase], "noise_variance": power / 10.0 ** (snr_db / 10.0), "code": code,
            "echo_taps": np.array([cable.sampled_channel(response, phase, 0, cable.ECHO_TAPS)
                                   for response in cable.echo_response(length)]),
            "next_taps": np.array([[cable.sampled_channel(response, phase, 0, cable.NEXT_TAPS)
                                    for response in paths] for paths in cable.next_response(length)])}


def past_span(point):
    """Echo and NEXT energy past the canceller span per pair, over the far-end peak energy."""
    span = floating.VARIANTS[point["variant"]]["echo_taps"]
    energy = (point["echo_taps"][:, span:] ** 2).sum(axis=1) \
        + (point["next_taps"][:, :, loop.NEXT_TAPS:] ** 2).sum(axis=(1, 2))
    return energy / point["channel"][point["lag"]] ** 2


# -----------------------------------------------------------------------------
# Run
# -----------------------------------------------------------------------------
def floor_job(job):
    """In-span misadjustment per pair and unit of the echo phase, over the far-end peak energy."""
    variant, length, entry = job
    loop.OPTIONS.update(quantized=True, local="training")
    point = master_point(variant, length)
    plan = [loop.segment(RUN_UNITS * UNIT, loop.MODE_ZERO, local=True, line=False, cancel=True, far=False,
                         dwell=ENTRIES[entry])]
    started = time.time()
    result = loop.adapt_loop(point, [(-2, {})], SEED, loop.STEPS, plan, UNIT)[0]
    peak = floating.SYMBOL_POWER * (point["channel"][point["lag"]] * loop.volts_to_lsb(point["code"])) ** 2
    inside = np.array([values["adc_echo"] + values["adc_next"] for _, values in result["probes"]]) / peak
    return {"variant": variant, "length": length, "entry": entry, "inside": inside, "past": past_span(point),
            "phase": point["phase"], "seconds": time.time() - started}


def decibel(value):
    return 10.0 * np.log10(value)


def reached_unit(curve, floor):
    """First unit from which the running mean stays within REACHED_DB of the floor."""
    running = np.convolve(curve, np.ones(RUNNING_UNITS) / RUNNING_UNITS)[RUNNING_UNITS - 1:curve.size]
    inside = decibel(running) <= decibel(floor) + REACHED_DB
    for unit in range(inside.size):
        if inside[unit:].all():
            return unit + 1
    return None


def summary(result):
    mean = result["inside"].mean(axis=1)
    worst = result["inside"].max(axis=1)
    low, high = FLOOR_UNITS
    floor = mean[low:high].mean()
    return {"floor": floor, "worst": result["inside"][low:high].mean(axis=0).max(),
            "reached": reached_unit(mean, floor), "reached_worst": reached_unit(worst, worst[low:high].mean()),
            "mean": mean}


def report(results):
    lines = ["master echo phase: far end silent, zero target, flat FFE, quantized echo and NEXT lanes "
             f"(G {loop.CAN_GUARD}, P {loop.CAN_P}), STEP_ECHO {loop.STEPS['echo']}, STEP_NEXT {loop.STEPS['next']}, "
             f"STEP_TIME {loop.STAGE_ONE // 16}/{loop.STAGE_TWO // 16}, local three-level master training on every "
             f"pair, gain code {MASTER_CODE}, {LINK_SNR_DB:g} dB SNR, seed {SEED}, sampled at the far-end peak",
             "in-span residual echo and NEXT in dB re the far-end cursor energy (peak of the pulse), mean of the "
             f"four pairs; floor = mean over units {FLOOR_UNITS[0]}..{FLOOR_UNITS[1]} of the phase; reached = "
             f"first unit after which the {RUNNING_UNITS}-unit running mean stays within {REACHED_DB} dB of it",
             f"{'variant':>7s} {'length':>6s} {'entry':>9s} {'floor':>7s} {'worst':>7s} {'reached':>8s} "
             f"{'worst pr':>8s} {'past':>7s} " + " ".join(f"{unit:>6d}" for unit in (8, 16, 32, 48, 64, 80, 96, 128))]
    for result in results:
        figure = summary(result)
        lines.append(f"{result['variant']:>7s} {result['length']:6d} {result['entry']:>9s} "
                     f"{decibel(figure['floor']):7.2f} {decibel(figure['worst']):7.2f} "
                     f"{str(figure['reached']):>8s} {str(figure['reached_worst']):>8s} "
                     f"{decibel(result['past'].mean()):7.2f} "
                     + " ".join(f"{decibel(figure['mean'][unit - 1]):6.2f}" for unit in (8, 16, 32, 48, 64, 80, 96, 128) if unit <= figure["mean"].size))
    slowest = max(summary(result)["reached"] or RUN_UNITS for result in results)
    dwell = -(-slowest // DWELL_GRAIN) * DWELL_GRAIN
    wait = GAIN_TIMEOUT + dwell + DWELL_GRAIN
    lines.append(f"slowest reach {slowest} units: echo dwell {dwell} units (next multiple of {DWELL_GRAIN}), transmit "
                 f"wait {wait} units (gain timeout {GAIN_TIMEOUT} + dwell + {DWELL_GRAIN} for the echo-only windows)")
    lines.append("")
    lines.append("in-span residual per unit of the echo phase (dB, mean of the four pairs)")
    for result in results:
        figure = summary(result)
        lines.append(f"{result['variant']} {result['length']} m, entry {result['entry']}: "
                     + " ".join(f"{decibel(value):.1f}" for value in figure["mean"]))
    lines.append("run time per case (s): " + ", ".join(f"{result['seconds']:.0f}" for result in results))
    return lines


def main(argv=None):
    parser = argparse.ArgumentParser(description="canceller floor of the master's echo phase")
    parser.add_argument("--out", required=True)
    parser.add_argument("--workers", type=int, default=2)
    parser.add_argument("--entries", default=",".join(ENTRIES))
    parser.add_argument("--cases", default=",".join(f"{variant}:{length}" for variant, length in CASES))
    arguments = parser.parse_args(argv)
    cases = [(text.split(":")[0], int(text.split(":")[1])) for text in arguments.cases.split(",")]
    jobs = [(variant, length, entry) for variant, length in cases for entry in arguments.entries.split(",")]
    started = time.time()
    with multiprocessing.Pool(min(arguments.workers, 2)) as pool:
        results = pool.map(floor_job, jobs, chunksize=1)
    lines = report(results) + [f"total run time {time.time() - started:.0f} s"]
    text = "\n".join(lines) + "\n"
    pathlib.Path(arguments.out).parent.mkdir(parents=True, exist_ok=True)
    pathlib.Path(arguments.out).write_text(text)
    print(text, end="")
    return 0


if __name__ == "__main__":
    sys.exit(main())
