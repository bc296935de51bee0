#!/usr/bin/env python3
# =============================================================================
# gen_case.py
# Top-level test case generator
# =============================================================================

import argparse
import json
import pathlib
import sys

import numpy as np

MODEL_DIR = pathlib.Path(__file__).resolve().parents[1] / "model"
sys.path.insert(0, str(MODEL_DIR))

import jj_cable  # noqa: E402

import jj_float  # noqa: E402

# -----------------------------------------------------------------------------
# Formats and register map
# -----------------------------------------------------------------------------
VARIANTS           = {"edge": 0, "reach": 1}
ECHO_TAPS          = {"edge": 128, "reach": 192}
NEXT_TAPS          = 64
FFE_TAPS           = 16
FFE_CURSOR         = 2
DFE_TAPS           = 16
PHASES             = 128

FFE_ONE            = 8192
DFE_ONE            = 2048
FFE_RANGE          = (-(1 << 15), (1 << 15) - 1)
GAIN_RANGE         = (0, (1 << 16) - 1)
CAN_RANGE          = (-(1 << 17), (1 << 17) - 1)
DFE_RANGE          = (-(1 << 13), (1 << 13) - 1)
CAN_SCALE          = 256
ALIGN_MAX          = 7

REG_ID             = 0x000
REG_CTRL           = 0x004
REG_COMMIT         = 0x008
REG_SHADOW_STATE   = 0x018
REG_ALIGN          = 0x020
REG_PAIR_MAP       = 0x024
REG_SKEW           = 0x028
REG_PHASE_OVR      = 0x02C
REG_GAIN_OVR       = 0x030
REG_AGC_CFG        = 0x038
REG_DC_CFG         = 0x040
REG_IRQ_MASK       = 0x014
REG_PHASE_CODE     = 0x08C

CLASS_FFE          = 0
CLASS_GAIN         = 1
CLASS_ECHO         = 2
CLASS_NEXT         = 3
CLASS_DFE          = 4

CTRL_TRELLIS       = 1 << 1
CTRL_AGC           = 1 << 2
CTRL_DC            = 1 << 3
CTRL_LOC_OK        = 1 << 4
CTRL_AUTO          = 1 << 5
CTRL_TIMING        = 1 << 6
TIMING_RHO         = 16
TIMING_RHO_TRACK   = 0

# far-end symbols are uniform over the two halves of a subset, so each pair
# carries A and B points equally often
SYMBOL_VARIANCE    = 0.5 * 1.0 + 0.5 * 8.0 / 3.0

PEAK_MARGIN_V      = 0.95
GAIN_START         = 16
MAX_RESIDUAL       = 0.35


def coef_addr(cls, pair, tap):
    return 0x8000 + 4 * ((cls << 10) | (pair << 8) | tap)


# -----------------------------------------------------------------------------
# Channel
# -----------------------------------------------------------------------------
def far_table(length):
    """Symbol-spaced far-end taps [128, 64] of one cable length and the first tap index."""
    far = jj_cable.far_response(length)
    start = int(jj_cable.far_start(far))
    return jj_cable.symbol_taps(far, start, jj_cable.FAR_TAPS), start


def write_table(path, table, comment):
    scale = 1 << jj_cable.FILE_SCALE_BITS
    words = np.round(table * scale).astype(np.int64) & 0xFFFF_FFFF
    with open(path, "w") as handle:
        handle.write(f"// {comment}\n")
        handle.write(f"// rows phase 0..127, {table.shape[1]} taps each, volts per symbol unit "
                     f"* 2^{jj_cable.FILE_SCALE_BITS}\n")
        for row in words:
            handle.write(" ".join(f"{int(word):08x}" for word in row) + "\n")


def pga_gain(code):
    return 10.0 ** (float(jj_cable.pga_gain_db(code)) / 20.0)


def adc_lsb():
    return 2.0 * jj_cable.ADC_FULL_SCALE / (1 << jj_cable.ADC_BITS)


# -----------------------------------------------------------------------------
# Equalizer design
# -----------------------------------------------------------------------------
def channel_matrix(h, cursor):
    """Rows are FFE inputs x[k+2-i], columns symbols X[k-cursor-m] for m from m_min."""
    m_min = -FFE_CURSOR - cursor
    m_max = FFE_TAPS - 1 + h.size - 1 - FFE_CURSOR - cursor
    matrix = np.zeros((FFE_TAPS, m_max - m_min + 1))
    for i in range(FFE_TAPS):
        for j in range(h.size):
            matrix[i, i + j - FFE_CURSOR - cursor - m_min] = h[j]
    return matrix, m_min


def design_equalizer(h, noise_var):
    """MMSE FFE of the float model (unbiased, cursor at tap 2), decision delay and slicer SNR in dB."""
    design = jj_float.design_ffe(h, noise_var)
    return (np.asarray(design["weights"], dtype=np.float64), int(design["delay"]) - FFE_CURSOR,
            10.0 * np.log10(design["snr"]), "jj_float.design_ffe")


def mean_abs_adc(h, noise, seed, count=1 << 15):
    """Mean ADC magnitude of random five-level data through one pair's channel."""
    rng = np.random.default_rng(seed)
    symbols = np.where(rng.integers(0, 2, count) == 1, rng.choice([-2, 0, 2], count), rng.choice([-1, 1], count))
    samples = np.convolve(symbols, h)[:count] + rng.normal(0.0, noise, count)
    return float(np.abs(np.clip(np.round(samples), -512, 511)).mean())


def quantize(weights, h, cursor):
    """Coefficients in register formats and the residual ISI they leave."""
    # largest FFE tap at 1.0, the slicer gain carries the scale
    alpha = float(np.abs(weights).max()) / FFE_ONE
    ffe = np.round(weights / alpha).astype(np.int64)
    if ffe.min() < FFE_RANGE[0] or ffe.max() > FFE_RANGE[1]:
        raise ValueError(f"FFE tap out of range: {ffe}")
    gain = int(round(alpha * float(1 << 32)))
    if not GAIN_RANGE[0] <= gain <= GAIN_RANGE[1]:
        raise ValueError(f"slicer gain out of range: {gain}")

    # symbol-unit response from X[k - cursor - m] to z[k] with the quantized words
    matrix, m_min = channel_matrix(h, cursor)
    scale = gain / float(1 << 32)
    response = scale * (ffe.astype(np.float64) @ matrix)
    columns = np.arange(response.size) + m_min

    dfe = np.zeros(DFE_TAPS + 1, dtype=np.int64)
    for i in range(1, DFE_TAPS + 1):
        dfe[i] = int(round(response[columns == i][0] * DFE_ONE))
    if dfe.min() < DFE_RANGE[0] or dfe.max() > DFE_RANGE[1]:
        raise ValueError(f"DFE tap out of range: {dfe}")

    left = response.copy()
    left[columns == 0] -= 1.0
    for i in range(1, DFE_TAPS + 1):
        left[columns == i] -= dfe[i] / DFE_ONE
    return ffe, gain, dfe[1:], float(2.0 * np.abs(left).sum())


def detector_balance(table, code, design, rho=TIMING_RHO):
    """Expected Mueller-Muller output per phase, in symbols, for fixed FFE, gain and DFE words.

    With uncorrelated decisions the detector mean is proportional to the residual first
    postcursor at the slicer input minus the first precursor plus rho / 128.
    """
    ffe = np.array(design["ffe"], dtype=np.float64)
    scale = design["gain"] / float(1 << 32)
    balance = np.zeros(PHASES)
    for phase in range(PHASES):
        h = table[phase] * pga_gain(code) / adc_lsb()
        matrix, m_min = channel_matrix(h, design["cursor"])
        response = scale * (ffe @ matrix)
        columns = np.arange(response.size) + m_min
        post = float(response[columns == 1][0]) - design["dfe"][0] / DFE_ONE
        pre = float(response[columns == -1][0])
        balance[phase] = post - pre + rho / 128.0
    return balance


def lock_point(balance, near):
    """Stable zero of the detector mean closest to a phase, where it falls as the phase rises."""
    best = None
    for phase in range(PHASES - 1):
        if balance[phase] > 0.0 >= balance[phase + 1]:
            point = phase + balance[phase] / (balance[phase] - balance[phase + 1])
            if best is None or abs(point - near) < abs(best - near):
                best = point
    if best is None:
        raise ValueError("the detector mean has no stable zero inside the symbol")
    return best


# -----------------------------------------------------------------------------
# Case
# -----------------------------------------------------------------------------
def parse_list(text, count, kind=int):
    values = [kind(item) for item in text.split(",")]
    if len(values) == 1:
        values = values * count
    if len(values) != count:
        raise ValueError(f"expected {count} values: {text}")
    return values


def options_noise(row, options):
    """Noise variance in ADC units for phase selection, before the PGA is chosen."""
    power = SYMBOL_VARIANCE * float((row ** 2).sum())
    return power / 10.0 ** (options.snr / 10.0) / adc_lsb() ** 2 + 1.0 / 12.0


def build_case(options):
    out = pathlib.Path(options.out)
    out.mkdir(parents=True, exist_ok=True)
    variant = options.variant
    lengths = parse_list(options.pair_lengths, 4, float) if options.pair_lengths else [options.length] * 4
    skews = parse_list(options.skew, 4)
    mapping = parse_list(options.map, 4)
    invert = parse_list(options.invert, 4)
    if sorted(mapping) != [0, 1, 2, 3]:
        raise ValueError("the channel crossover must be a permutation")
    if not 0 <= options.echo_lag <= ALIGN_MAX:
        raise ValueError(f"--echo-lag {options.echo_lag} is outside the alignment range 0 to {ALIGN_MAX}")

    # far-end tables per physical pair
    tables = []
    starts = []
    for pair in range(4):
        table, start = far_table(lengths[pair])
        tables.append(table)
        starts.append(start)
        write_table(out / f"far_p{pair}.hex", table,
                    f"far-end {lengths[pair]:g} m on physical pair {pair}, first tap is symbol {start}")

    # sampling phase with the best worst-pair slicer SNR
    if options.phase is not None:
        phase = options.phase
    else:
        merit = [min(design_equalizer(table[candidate] / adc_lsb(),
                                      options_noise(table[candidate], options))[2] for table in tables)
                 for candidate in range(PHASES)]
        phase = int(np.argmax(merit))

    # echo and NEXT tables from the cable model
    echo_peak = [0.0] * 4
    if options.echo:
        cable_length = lengths[0] if lengths[0] != int(lengths[0]) else int(lengths[0])
        jj_cable.write_files(cable_length, out / "cable")
        for pair in range(4):
            echo_peak[pair] = 2.0 * np.abs(load_cable_row(out / "cable", f"echo_p{pair}.hex", phase)).sum()
            for path in range(3):
                echo_peak[pair] += 2.0 * np.abs(load_cable_row(out / "cable", f"next_p{pair}_q{path}.hex",
                                                               phase)).sum()

    # PGA code per pair: largest code that keeps the worst-case peak inside the ADC
    signal_power = [SYMBOL_VARIANCE * float((table[phase] ** 2).sum()) for table in tables]
    noise_sigma = float(np.sqrt(np.mean(signal_power) / 10.0 ** (options.snr / 10.0)))
    codes = []
    for pair in range(4):
        peak = 2.0 * np.abs(tables[pair][phase]).sum() + echo_peak[pair] + 4.0 * noise_sigma
        fits = [code for code in range(32) if peak * pga_gain(code) <= PEAK_MARGIN_V * jj_cable.ADC_FULL_SCALE]
        codes.append(max(fits) if fits else 0)
    if options.pga_code is not None:
        codes = [options.pga_code] * 4
    if options.agc_hold and options.echo:
        raise ValueError("the AGC target of --agc-hold leaves out echo and NEXT")
    if options.agc_hold and codes != [GAIN_START] * 4:
        raise ValueError(f"the AGC starts at code {GAIN_START}, so --agc-hold needs --pga-code {GAIN_START}")

    # burst noise against the far-end power of section 10.7, averaged over every phase
    burst_sigma = None
    if options.burst_snr is not None:
        phase_power = np.mean([SYMBOL_VARIANCE * float((table ** 2).sum(axis=1).mean()) for table in tables])
        burst_sigma = float(np.sqrt(phase_power / 10.0 ** (options.burst_snr / 10.0)))

    # equalizer per physical pair in ADC units
    pairs = []
    for pair in range(4):
        h = tables[pair][phase] * pga_gain(codes[pair]) / adc_lsb()
        noise_var = (noise_sigma * pga_gain(codes[pair]) / adc_lsb()) ** 2 + 1.0 / 12.0
        weights, cursor, snr_out, source = design_equalizer(h, noise_var)
        ffe, gain, dfe, residual = quantize(weights, h, cursor)
        if residual > MAX_RESIDUAL and not options.preset and not options.auto:
            raise ValueError(f"pair {pair}: residual ISI peak {residual:.3f} symbol after quantization")
        pairs.append({"mean_abs_adc": mean_abs_adc(h, noise_sigma * pga_gain(codes[pair]) / adc_lsb(),
                                                   options.seed),
                      "cursor": cursor, "ffe": ffe.tolist(), "gain": gain, "dfe": dfe.tolist(),
                      "residual_peak": residual, "slicer_snr_db": float(snr_out), "design": source,
                      "pga_code": codes[pair], "start": starts[pair], "length_m": lengths[pair]})

    # skew registers bring every pair to the latest arrival
    arrival = [skews[pair] + pairs[pair]["cursor"] for pair in range(4)]
    latest = max(arrival)
    skew_reg = [latest - arrival[pair] for pair in range(4)]
    if max(skew_reg) > 7:
        raise ValueError(f"skew registers out of range: {skew_reg}")

    timing = None
    if options.timing_start is not None:
        balance = detector_balance(tables[0], codes[0], pairs[0])
        lock = lock_point(balance, phase)
        start = int(round(lock)) + options.timing_start
        if not 0 <= start < PHASES:
            raise ValueError(f"timing start {start} outside the code range")
        # the tracking gear takes TIMING_CFG1.rho_trk, left at its reset value
        track = lock_point(detector_balance(tables[0], codes[0], pairs[0], TIMING_RHO_TRACK), lock)
        timing = {"pair": 0, "lock": lock, "lock_track": track, "start": start, "rho": TIMING_RHO,
                  "rho_track": TIMING_RHO_TRACK,
                  "balance": [round(float(value), 6) for value in balance]}

    if options.agc_hold:
        level = np.mean([pair["mean_abs_adc"] for pair in pairs])
        options.agc_target = int(round(level))

    write_regs(out / "regs.txt", options, variant, phase, codes, mapping, invert, skew_reg, pairs, timing)

    plusargs = [f"+case={out}", f"+seed={options.seed}", f"+noise_volts={noise_sigma:.9e}",
                f"+cursor_delay={latest}", f"+pga_db0={jj_cable.PGA_GAIN_AT_ZERO}",
                f"+pga_step_db={jj_cable.PGA_STEP_DB}", f"+adc_full_scale={jj_cable.ADC_FULL_SCALE}",
                f"+far_taps={jj_cable.FAR_TAPS}", f"+master={options.master}"]
    for pair in range(4):
        plusargs.append(f"+skew{pair}={skews[pair]}")
    for logical in range(4):
        plusargs.append(f"+phys{logical}={mapping[logical]}")
        plusargs.append(f"+inv{logical}={invert[logical]}")
    if options.echo:
        plusargs += ["+echo=1", "+next=1", f"+echo_lag={options.echo_lag}",
                     f"+echo_taps={jj_cable.ECHO_TAPS}", f"+next_taps={jj_cable.NEXT_TAPS}"]
    if burst_sigma is not None:
        plusargs.append(f"+impulse_sigma={burst_sigma * options.burst_scale:.9e}")

    meta = {
        "variant": variant,
        "master": options.master,
        "seed": options.seed,
        "length_m": options.length,
        "pair_lengths_m": lengths,
        "snr_db": options.snr,
        "snr_definition": "far-end signal power at the ADC input over Gaussian noise power, "
                          "both before the PGA, at the chosen phase",
        "noise_volts": noise_sigma,
        "phase": phase,
        "channel_skew": skews,
        "map_phys": mapping,
        "map_invert": invert,
        "skew_reg": skew_reg,
        "cursor_delay": latest,
        "echo": bool(options.echo),
        "auto": bool(options.auto),
        "timing": timing,
        "burst_snr_db": options.burst_snr,
        "burst_scale": options.burst_scale,
        "burst_sigma_volts": burst_sigma,
        "agc_target": options.agc_target,
        "pairs": pairs,
        "plusargs": plusargs,
        "notes": "coefficients designed from the cable responses at the chosen phase, "
                 "never from the design's outputs",
    }
    (out / "meta.json").write_text(json.dumps(meta, indent=2) + "\n")
    return meta


def write_regs(path, options, variant, phase, codes, mapping, invert, skew_reg, pairs, timing):
    lines = []

    def write(addr, data, note=None):
        if note:
            lines.append(f"# {note}")
        lines.append(f"W 0x{addr:04X} 0x{data & 0xFFFF_FFFF:08X}")

    def read(addr, data):
        lines.append(f"R 0x{addr:04X} 0x{data & 0xFFFF_FFFF:08X}")

    read(REG_ID, 0x4A4A_0100 | VARIANTS[variant])
    read(REG_SHADOW_STATE, 0)

    if options.auto:
        write_auto(lines, write, read, options, phase)
        path.write_text("\n".join(lines) + "\n")
        return

    # sampling phase and gains first, so the phase walk ends before the path starts
    if options.preset and options.gain_ovr:
        write(REG_PHASE_OVR, (1 << 8) | phase, "phase and gain overrides")
        write(REG_GAIN_OVR, (1 << 31) | sum(code << (8 * pair) for pair, code in enumerate(codes)))
    elif options.preset:
        write(REG_PHASE_OVR, (1 << 8) | phase, "phase override, gain from the AGC")
    elif options.agc_hold:
        write(REG_PHASE_OVR, (1 << 8) | phase, f"phase override, AGC settled at code {GAIN_START}")
    else:
        write(REG_PHASE_OVR, (1 << 8) | phase, "phase and gain overrides")
        write(REG_GAIN_OVR, (1 << 31) | sum(code << (8 * pair) for pair, code in enumerate(codes)))
    read(REG_SHADOW_STATE, 1)
    write(REG_COMMIT, 1)
    read(REG_SHADOW_STATE, 0)

    pair_map = sum(mapping[logical] << (2 * logical) for logical in range(4))
    pair_map |= sum(invert[logical] << (8 + logical) for logical in range(4))
    write(REG_PAIR_MAP, pair_map, "map, skew and alignment")
    write(REG_SKEW, sum(skew_reg[pair] << (4 * pair) for pair in range(4)))
    write(REG_ALIGN, options.echo_lag if options.echo else 0)
    if options.agc_target_db is not None:
        target = int(round(pairs[0]["mean_abs_adc"] * 10.0 ** (options.agc_target_db / 20.0)))
        write(REG_AGC_CFG, min(target, 1023) | (options.agc_win << 12) | (options.agc_hyst << 16)
              | (options.agc_attack << 24), "AGC")

    if options.agc_target is not None:
        write(REG_AGC_CFG, options.agc_target | (options.agc_win << 12) | (options.agc_hyst << 16)
              | (options.agc_attack << 24), "AGC")

    if options.dc_step is not None:
        write(REG_DC_CFG, options.dc_step, "DC restore")

    for text in options.reg:
        address, value = (int(item, 0) for item in text.split("="))
        write(address, value)

    if options.preset:
        write_start(lines, write, options)
        path.write_text("\n".join(lines) + "\n")
        return

    for pair, design in enumerate(pairs):
        lines.append(f"# coefficients of physical pair {pair}")
        for tap, value in enumerate(design["ffe"]):
            write(coef_addr(CLASS_FFE, pair, tap), value)
        write(coef_addr(CLASS_GAIN, pair, 0), design["gain"])
        for tap, value in enumerate(design["dfe"], start=1):
            write(coef_addr(CLASS_DFE, pair, tap), value)

    if options.echo:
        write_canceller_coefs(lines, write, options, variant, phase, codes)

    lines.append("# readback")
    for pair, design in enumerate(pairs):
        for tap, value in enumerate(design["ffe"]):
            read(coef_addr(CLASS_FFE, pair, tap), value)
        read(coef_addr(CLASS_GAIN, pair, 0), design["gain"])
        for tap, value in enumerate(design["dfe"], start=1):
            read(coef_addr(CLASS_DFE, pair, tap), value)

    if timing is not None:
        write_phase_walk(lines, write, read, timing["start"])

    write_start(lines, write, options)
    path.write_text("\n".join(lines) + "\n")


def start_control(options):
    if options.ctrl is not None:
        control = options.ctrl
    else:
        control = CTRL_TRELLIS | CTRL_LOC_OK
        control |= CTRL_AGC if options.agc_target_db is not None or options.agc_hold else 0
        control |= CTRL_DC if options.dc_en else 0
    if options.timing_start is not None:
        control |= CTRL_TIMING
    return control & ~CTRL_AUTO


# The testbench polls a PHASE_CODE read until it matches, so the override
# walk ends before the release and the code holds the start phase.
def write_phase_walk(lines, write, read, start):
    write(REG_PHASE_OVR, (1 << 8) | start, f"walk the phase code to {start}, then release it")
    write(REG_COMMIT, 1)
    read(REG_PHASE_CODE, start)
    write(REG_PHASE_OVR, start)
    write(REG_COMMIT, 1)


def write_auto(lines, write, read, options, phase):
    start = options.phase_start if options.phase_start is not None else phase
    write_phase_walk(lines, write, read, start)
    write(REG_PAIR_MAP, 0x0E4, "automatic mode, map and coefficients from the search and the preset")
    if options.echo:
        write(REG_ALIGN, options.echo_lag)
    for text in options.reg:
        address, value = (int(item, 0) for item in text.split("="))
        write(address, value)
    write(REG_IRQ_MASK, options.irq_mask)
    control = (options.ctrl if options.ctrl is not None else 0) | CTRL_AUTO
    write(REG_CTRL, control)
    write(REG_COMMIT, 1)


def write_start(lines, write, options):
    control = start_control(options)
    write(REG_CTRL, control, "start")
    write(REG_COMMIT, 1)
    write(REG_CTRL, control | 1)
    write(REG_COMMIT, 1)


def load_cable_row(folder, name, phase):
    """One phase row of a cable-model table, volts per symbol unit."""
    rows = [line.split() for line in open(pathlib.Path(folder) / name) if not line.startswith("//")]
    words = np.array([int(word, 16) for word in rows[phase]], dtype=np.int64)
    words = np.where(words >= 1 << 31, words - (1 << 32), words)
    return words / float(1 << jj_cable.FILE_SCALE_BITS)


def write_canceller_coefs(lines, write, options, variant, phase, codes):
    """Echo and NEXT words equal to the analog responses at ADC scale."""
    cable = pathlib.Path(options.out) / "cable"
    taps = ECHO_TAPS[variant]

    def load(name):
        return load_cable_row(cable, name, phase)

    for pair in range(4):
        scale = pga_gain(codes[pair]) / adc_lsb()

        # The testbench delays table tap m by 1 + ALIGN symbols, where canceller tap m meets it,
        # and one ADC LSB per symbol unit is 256 coefficient LSBs.
        def words(response, count):
            coefs = np.round(response[:count] * scale * CAN_SCALE).astype(np.int64)
            coefs = np.concatenate([coefs, np.zeros(count - coefs.size, dtype=np.int64)])
            return np.clip(coefs, *CAN_RANGE)

        lines.append(f"# echo canceller of physical pair {pair}")
        for tap, value in enumerate(words(load(f"echo_p{pair}.hex"), taps)):
            write(coef_addr(CLASS_ECHO, pair, tap), int(value))
        for path in range(3):
            for tap, value in enumerate(words(load(f"next_p{pair}_q{path}.hex"), NEXT_TAPS)):
                write(coef_addr(CLASS_NEXT, pair, (path << 6) | tap), int(value))


# -----------------------------------------------------------------------------
# Command line
# -----------------------------------------------------------------------------
def main(argv=None):
    parser = argparse.ArgumentParser(description="top-level test case for the Jiujiang-DSP testbench")
    parser.add_argument("--variant", choices=sorted(VARIANTS), required=True)
    parser.add_argument("--length", type=float, default=100.0, help="cable length in m")
    parser.add_argument("--pair-lengths", help="length per physical pair, comma separated")
    parser.add_argument("--snr", type=float, default=40.0, help="dB at the ADC input")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--skew", default="0", help="channel skew per physical pair in symbols")
    parser.add_argument("--map", default="0,1,2,3", help="physical pair of each logical pair")
    parser.add_argument("--invert", default="0", help="inversion of each logical pair")
    parser.add_argument("--phase", type=int, help="sampling phase, chosen from the cable if absent")
    parser.add_argument("--echo", type=int, default=0, help="1 adds echo and NEXT with cancellers")
    parser.add_argument("--echo-lag", type=int, default=0,
                        help="analog echo delay in symbols beyond the shortest of one, 0 to 7, written to ALIGN")
    parser.add_argument("--master", type=int, default=1)
    parser.add_argument("--dc-en", type=int, default=0, help="1 sets CTRL.dc_en")
    parser.add_argument("--dc-step", type=int, help="DC_CFG.step to write")
    parser.add_argument("--agc-target-db", type=float,
                        help="enables the AGC with its target this far from the mean level of pair 0")
    parser.add_argument("--agc-win", type=int, default=6, help="AGC window, log2 samples")
    parser.add_argument("--agc-hyst", type=int, default=4)
    parser.add_argument("--agc-attack", type=int, default=2)
    parser.add_argument("--agc-target", type=int, help="AGC_CFG target in ADC LSB, enables the AGC fields")
    parser.add_argument("--preset", type=int, default=0,
                        help="1 leaves every coefficient at its reset value and the gain to the AGC")
    parser.add_argument("--gain-ovr", type=int, default=0, help="1 holds the chosen gain codes with --preset 1")
    parser.add_argument("--ctrl", type=lambda text: int(text, 0), help="CTRL word of the start, run bit added")
    parser.add_argument("--reg", action="append", default=[], help="ADDR=VALUE written before the start")
    parser.add_argument("--auto", type=int, default=0,
                        help="1 writes the configuration of an automatic-mode run, no coefficients")
    parser.add_argument("--phase-start", type=int, help="phase code at link_enable in automatic mode")
    parser.add_argument("--irq-mask", type=lambda text: int(text, 0), default=0x10,
                        help="IRQ_MASK of an automatic-mode run")
    parser.add_argument("--timing-start", type=int,
                        help="test mode with CTRL.timing_en, the code started this far from the lock point")
    parser.add_argument("--pga-code", type=int, help="gain code of every pair instead of the largest that fits")
    parser.add_argument("--agc-hold", type=int, default=0,
                        help="1 leaves the gain to the AGC, its target at the mean level of the start code")
    parser.add_argument("--burst-snr", type=float, help="noise burst power in dB below the far-end power")
    parser.add_argument("--burst-scale", type=float, default=1.0, help="factor on the burst amplitude")
    parser.add_argument("--out", required=True)
    options = parser.parse_args(argv)
    meta = build_case(options)
    print(f"wrote {options.out}: phase {meta['phase']}, cursor delay {meta['cursor_delay']}, "
          f"pga {[pair['pga_code'] for pair in meta['pairs']]}, "
          f"residual {[round(pair['residual_peak'], 3) for pair in meta['pairs']]}, "
          f"slicer SNR {[round(pair['slicer_snr_db'], 1) for pair in meta['pairs']]}")


if __name__ == "__main__":
    main()
