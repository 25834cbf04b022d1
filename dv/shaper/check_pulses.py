#!/usr/bin/env python3
"""Pulse table checks: SQNR per frame section and pulse spectra."""

import argparse
import math
import pathlib
import sys

import numpy as np
from scipy import signal

ROOT = pathlib.Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "rtl" / "gen"))
import gen_coef_rom as gen  # noqa: E402

SAMPLE_RATE_MHZ = 1996.8
CHIP_RATE_MHZ = SAMPLE_RATE_MHZ / gen.SAMPLES_PER_CHIP
GAIN = 63
SQNR_MIN_DB = 40.0
BANDWIDTH_TOL = 0.03
SEED = 20261220

# Design -10 dB bandwidths, from the unwindowed pulses
RRC_EDGE = (1.0 - gen.RRC_ROLLOFF) / 2.0 + gen.RRC_ROLLOFF / math.pi * math.acos(
    2.0 * 10.0**(-10.0 / 10.0) - 1.0)
GAUSS_EDGE = math.sqrt(math.log(10.0) / 2.0) / (math.pi * math.sqrt(2.0))
DESIGN_BW_MHZ = (
    2.0 * RRC_EDGE * CHIP_RATE_MHZ,
    2.0 * GAUSS_EDGE / gen.GAUSS_SIGMA * SAMPLE_RATE_MHZ,
)


def load_table(path):
    """Read the shape phase tap value lines of the table file."""
    table = np.full((gen.SHAPES, gen.PHASES, gen.TAPS), np.iinfo(np.int64).min)
    for number, line in enumerate(path.read_text().splitlines(), 1):
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        fields = line.split()
        if len(fields) != 4:
            sys.exit(f"{path}:{number}: cannot parse '{line}'")
        shape, phase, tap, value = (int(f) for f in fields)
        table[shape, phase, tap] = value
    if (table == np.iinfo(np.int64).min).any():
        sys.exit(f"{path}: table incomplete")
    return table


def m_sequence():
    """Length-127 m-sequence of x^7 + x^6 + 1, as +1 and -1."""
    state = [1] * 7
    out = []
    for _ in range(127):
        out.append(state[-1])
        state = [state[6] ^ state[5]] + state[:6]
    return np.array(out) * 2 - 1


def data_chips(rng, symbols, sym_chips, burst_chips, positions):
    """Data symbols with one random-polarity burst each."""
    chips = np.zeros(symbols * sym_chips)
    for sym in range(symbols):
        start = sym * sym_chips + rng.choice(positions)
        chips[start:start + burst_chips] = rng.choice([-1.0, 1.0], burst_chips)
    return chips


def sections(rng):
    """Chip streams of each frame section, 1,000 symbols each."""
    mseq = m_sequence()
    preamble_symbol = np.zeros(127 * 4)
    preamble_symbol[::4] = mseq
    preamble = np.tile(preamble_symbol, 1000)

    sts = np.zeros(1000 * 64)
    sts[::8] = rng.choice([-1.0, 1.0], 1000 * 8)

    # 62.4 MHz mode hops over the first two of four slots in each half
    data62 = data_chips(rng, 1000, 128, 16, [0, 16, 64, 80])
    # 124.8 MHz mode fills the first quarter of the chosen half
    data124 = data_chips(rng, 1000, 32, 8, [0, 16])

    sfd = np.concatenate([preamble_symbol * (-1 if i % 3 == 0 else 1)
                          for i in range(8)])
    frame = np.concatenate([np.tile(preamble_symbol, 64), sfd,
                            data_chips(rng, 1000, 128, 16, [0, 16, 64, 80])])
    return {
        "preamble": preamble,
        "STS": sts,
        "data 62.4 MHz": data62,
        "data 124.8 MHz": data124,
        "frame": frame,
    }


def chip_grid(chips):
    """Place chips on the sample grid, one every four samples."""
    samples = np.zeros(len(chips) * gen.SAMPLES_PER_CHIP)
    samples[::gen.SAMPLES_PER_CHIP] = chips
    return samples


def sqnr_db(grid, ideal_taps, rom_taps, gain):
    """SQNR of the quantized shaper against the double-precision model."""
    ideal = np.convolve(grid, ideal_taps) * gain / (1 << gen.SHAPER_SHIFT)
    acc = np.convolve(grid, rom_taps).astype(np.int64)
    out = np.clip((acc * gain + (1 << (gen.SHAPER_SHIFT - 1))) >> gen.SHAPER_SHIFT,
                  -128, 127)
    noise = np.sum((out - ideal)**2)
    return 10.0 * math.log10(np.sum(ideal**2) / noise)


def bandwidth_mhz(freq_mhz, magnitude):
    """Two-sided -10 dB bandwidth of a low-pass magnitude response."""
    level = 20.0 * np.log10(magnitude / magnitude.max() + 1e-300)
    below = np.nonzero(level < -10.0)[0]
    first = below[0]
    # Interpolate the crossing between the two bins
    f0, f1 = freq_mhz[first - 1], freq_mhz[first]
    l0, l1 = level[first - 1], level[first]
    return 2.0 * (f0 + (f1 - f0) * (-10.0 - l0) / (l1 - l0))


def continuous_response(shape, freq_mhz):
    """Spectrum of the double-precision pulse, sampled finely."""
    oversample = 64
    t = np.arange(0.0, gen.TAPS, 1.0 / oversample)
    taps = gen.pulse(shape, t)
    _, h = signal.freqz(taps, worN=freq_mhz, fs=SAMPLE_RATE_MHZ * oversample)
    return np.abs(h) / oversample


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", type=pathlib.Path,
                        default=ROOT / "dv" / "tests" / "cases" / "coef_rom.txt")
    args = parser.parse_args()

    passed = 0
    failed = 0

    def result(ok, text):
        nonlocal passed, failed
        print(("PASS " if ok else "FAIL ") + text, flush=True)
        if ok:
            passed += 1
        else:
            failed += 1

    # Table file against the generator
    print(f"reading {args.table}", flush=True)
    table = load_table(args.table)
    result(np.array_equal(table, gen.coef_table()),
           "table file matches the generator")
    result(table.min() >= gen.COEF_MIN and table.max() <= gen.COEF_MAX,
           f"coefficients within {gen.COEF_MIN}..{gen.COEF_MAX}")

    # Worst chip pattern at full gain
    for shape, acc in enumerate(gen.worst_acc(table)):
        top = min(127, (acc * GAIN + 128) >> gen.SHAPER_SHIFT)
        result(acc <= gen.ACC_MAX,
               f"shape {shape}: worst |accumulator| {acc} of {gen.ACC_MAX},"
               f" top sample {top} at gain {GAIN}")

    # SQNR per section, every phase
    rng = np.random.default_rng(SEED)
    streams = {name: chip_grid(chips) for name, chips in sections(rng).items()}
    ideal = gen.ideal_table()
    for shape in range(gen.SHAPES):
        for name, grid in streams.items():
            figures = [sqnr_db(grid, ideal[shape, phase], table[shape, phase], GAIN)
                       for phase in range(gen.PHASES)]
            worst = int(np.argmin(figures))
            result(min(figures) >= SQNR_MIN_DB,
                   f"shape {shape} {name}: SQNR {min(figures):.2f} dB"
                   f" (phase {worst}) to {max(figures):.2f} dB")

    # Spectra against the continuous pulses
    freq = np.linspace(0.0, SAMPLE_RATE_MHZ / 2.0, 8193)
    for shape in range(gen.SHAPES):
        design = DESIGN_BW_MHZ[shape]
        reference = continuous_response(shape, freq)
        bw_cont = bandwidth_mhz(freq, reference)
        result(abs(bw_cont - design) <= BANDWIDTH_TOL * design,
               f"shape {shape} continuous: -10 dB bandwidth {bw_cont:.1f} MHz,"
               f" design {design:.1f} MHz")
        widths = []
        deviation = 0.0
        for phase in range(gen.PHASES):
            _, h = signal.freqz(table[shape, phase] / gen.SCALE[shape], worN=freq,
                                fs=SAMPLE_RATE_MHZ)
            widths.append(bandwidth_mhz(freq, np.abs(h)))
            # Compare in the band down to -20 dB
            band = reference > reference.max() * 0.1
            error = 20.0 * np.log10(np.abs(h[band]) / reference[band])
            deviation = max(deviation, float(np.abs(error).max()))
        result(all(abs(w - design) <= BANDWIDTH_TOL * design for w in widths),
               f"shape {shape} table: -10 dB bandwidth {min(widths):.1f} to"
               f" {max(widths):.1f} MHz over 16 phases")
        result(deviation <= 0.2,
               f"shape {shape} table: largest in-band deviation {deviation:.3f} dB")

    print(f"{passed} passed, {failed} failed", flush=True)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
