# =============================================================================
# test_ser_fixed.py
# Error counting and adaptation hand-off of the SER run
# =============================================================================
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1] / "model"))
import jj_cable as cable  # noqa: E402
import jj_decoder_model as decoder  # noqa: E402
import jj_rx_model as model  # noqa: E402
import jj_ser_fixed as ser  # noqa: E402
import jj_trellis as trellis  # noqa: E402

QUARTETS = 6000
LAG = 3
CODE = 16


# -----------------------------------------------------------------------------
# Flat channel
# -----------------------------------------------------------------------------
def flat_point(snr_db, echo=False):
    """Channel without ISI whose cursor is 64 ADC LSB, so the reset gain puts a symbol at 128."""
    volts_per_lsb = 2.0 * cable.ADC_FULL_SCALE / (1 << cable.ADC_BITS) / 10.0 ** (cable.pga_gain_db(CODE) / 20.0)
    channel = np.zeros(8)
    channel[LAG] = 64.0 * volts_per_lsb
    power = 11.0 / 6.0 * channel[LAG] ** 2
    point = {"variant": "edge", "snr_db": snr_db, "echo": echo, "phase": 0, "lag": LAG, "channel": channel,
             "noise_variance": power / 10.0 ** (snr_db / 10.0), "code": CODE}
    if echo:
        point["echo_taps"] = np.zeros((model.NUM_PAIRS, 4))
        point["next_taps"] = np.zeros((model.NUM_PAIRS, model.NEXT_PATHS, 4))
    return point


def reset_set():
    return {name: value for name, value in model.reset_coefficients("edge").items()}


def direct_count(point, seed, chunk, counted):
    """Errors of one frozen run, counted here from the symbols and the model's decoder output."""
    latency = decoder.lat_total("edge")
    n = ser.WARMUP + counted + latency + LAG
    rng = np.random.default_rng([seed, chunk])
    far = trellis.encode_batch(rng, 1, n)[0].astype(np.int64)
    local = np.zeros_like(far)
    adc = ser.received(point, far, local, rng)
    result = model.simulate(adc, local, ser.path_config(point), reset_set(), "edge")
    decided = result["rx_index"][ser.WARMUP:ser.WARMUP + counted]
    sent = far[ser.WARMUP - LAG:ser.WARMUP - LAG + counted]
    return decided != sent


def direct_events(wrong, gap):
    """Events counted quartet by quartet: a new event starts after gap or more clean quartets."""
    events, clean = 0, None
    for bad in wrong.any(axis=1):
        if bad:
            if clean is None or clean >= gap:
                events += 1
            clean = 0
        elif clean is not None:
            clean += 1
    return events


# -----------------------------------------------------------------------------
# Counting
# -----------------------------------------------------------------------------
def test_clean_at_high_snr():
    total = ser.run_frozen((flat_point(40.0), reset_set(), QUARTETS, 1, 0))
    assert total["symbols"] == 4 * QUARTETS
    assert total["errors"] == 0
    assert total["path_breaks"] == 0
    assert total["adc_clips"] == 0


def test_count_matches_direct_count():
    point = flat_point(9.0)
    total = ser.run_frozen((point, reset_set(), QUARTETS, 5, 2))
    wrong = direct_count(point, 5, 2, QUARTETS)
    assert total["errors"] == int(wrong.sum())
    assert total["events"] == direct_events(wrong, decoder.variant_figures("edge")["depth"])
    assert 0 < total["events"] <= total["quartet_errors"]
    assert 1e-3 < total["errors"] / total["symbols"] < 0.5
    assert sum(total["pair_errors"]) == total["errors"]
    assert total["quartet_errors"] <= total["errors"] <= 4 * total["quartet_errors"]


def test_totals_and_bracket():
    runs = [ser.run_frozen((flat_point(9.0), reset_set(), 2000, 5, chunk)) for chunk in range(2)]
    total = ser.total_of(runs)
    assert total["symbols"] == 2 * 4 * 2000
    assert total["errors"] == runs[0]["errors"] + runs[1]["errors"]

    # log-linear SER model, crossing 1e-4 at 20.4 dB
    def measure(snr_db):
        return 10.0 ** (-4.0 - (snr_db - 20.4))

    points = ser.bracket(measure, 19.0)
    low, high = ser.bracketing({snr: {"ser": ser_value} for snr, ser_value in points.items()})
    assert high - low == ser.SNR_GRID
    assert low < 20.4 < high


def test_short_points_left_out():
    def point(ser_value, events, quartets=ser.QUARTETS):
        return {"ser": ser_value, "events": events, "quartets": quartets}

    # 1e-4 crossed at 21.5 dB on a log-linear curve of one decade per dB
    points = {21.0: point(10 ** -3.5, 400), 21.25: point(10 ** -3.75, 200), 21.75: point(10 ** -4.25, 29),
              22.0: point(10 ** -4.5, 30)}
    snr_db, used = ser.crossing(points)
    assert used == (21.25, 22.0)
    assert abs(snr_db - 21.5) < 1e-9

    points[22.0] = point(10 ** -4.5, 30, ser.QUARTETS - 1)
    assert ser.crossing(points) == (None, ())
    points[21.75]["events"] = 30
    assert ser.crossing(points)[1] == (21.25, 21.75)


def test_line_run_registers_at_reset():
    point = flat_point(30.0)
    registers = ser.adaptation_inputs(point, ser.RESET_LEAK, clocks_scale=0.01)[2]
    assert registers[model.REG_LEAK] == model.SHADOW[model.REG_LEAK][1]
    for offset in model.STEP_REGISTERS.values():
        assert offset not in registers
    # the study's FFE shift of 9 on the ADC sample is 13 on the residual at 2^-4 ADC LSB
    assert model.SHADOW[model.REG_STEP_FFE][1] >> 12 == 13
    assert model.SHADOW[model.REG_STEP_GAIN][1] >> 12 == 12
    assert model.SHADOW[model.REG_STEP_DFE][1] >> 12 == 11
    assert ser.RESET_LEAK == 0x1E


# -----------------------------------------------------------------------------
# Adaptation hand-off
# -----------------------------------------------------------------------------
def test_adaptation_hand_off():
    point = flat_point(30.0)
    run = ser.adapt(point, 8, clocks_scale=0.1)
    coefficients = run["coefficients"]

    # holds and lock
    assert (coefficients["ffe"][:, model.FFE_CURSOR] == 8192).all()
    assert (coefficients["ffe"][ser.TIMING_PAIR, :model.FFE_CURSOR] == 0).all()
    plan = ser.adaptation_inputs(point, 8, clocks_scale=0.1)[3]
    training = slice(plan[0][0] + plan[1][0] // 2, plan[0][0] + plan[1][0])
    assert plan[1][3] == model.MODE_REFERENCE
    assert run["lock"][training].all()
    assert max(run["final_error_rms"]) < 0.15
    assert run["clocks"] == len(run["errors"])

    # the frozen run uses exactly the adapted set
    stored = ser._decode(ser._encode(coefficients))
    for name, value in coefficients.items():
        assert np.array_equal(stored[name], value)
    total = ser.run_frozen((point, stored, 2000, 1, 0))
    assert total["errors"] == 0
