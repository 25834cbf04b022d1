#!/usr/bin/env python3
"""Channel model against a NumPy waveform built from the pulse definition"""

import importlib.util
import math
import os
import subprocess
import sys

import numpy as np

# Time grid and carrier
DAC_RATE = 1996.8e6
UNIT_RATE = 16 * DAC_RATE
CARRIER_HZ = 7987.2e6
CHIP_UNITS = 64
SAMPLE_UNITS = 32
LANES = 5
SYMBOL_UNITS = 32512
SYMBOL_SAMPLES = 1016

# Pulse definition, in DAC samples
CENTRE = 15.0
HALF_SPAN = 12.0
ROLLOFF = 0.5
KAISER_BETA = 2.0
GAUSS_SIGMA = 1.8

TOLERANCE = 1e-9
GENERATOR = os.path.join("rtl", "gen", "gen_coef_rom.py")

passed = 0
failed = 0


def check(ok, name, detail):
    global passed, failed
    print(f"{'PASS' if ok else 'FAIL'} {name}: {detail}", flush=True)
    if ok:
        passed += 1
    else:
        failed += 1


def rrc(v):
    """Root-raised-cosine of unit chip period at v chips, unit peak."""
    b = ROLLOFF
    v = np.asarray(v, dtype=float)
    peak = 1.0 - b + 4.0 * b / math.pi
    edge = b / math.sqrt(2.0) * ((1.0 + 2.0 / math.pi) * math.sin(math.pi / (4.0 * b)) +
                                 (1.0 - 2.0 / math.pi) * math.cos(math.pi / (4.0 * b)))
    at_zero = np.abs(v) < 1e-12
    at_edge = np.abs(np.abs(4.0 * b * v) - 1.0) < 1e-12
    safe = np.where(at_zero | at_edge, 0.25, v)
    value = (np.sin(math.pi * safe * (1.0 - b)) + 4.0 * b * safe * np.cos(math.pi * safe * (1.0 + b))) / (
        math.pi * safe * (1.0 - (4.0 * b * safe)**2))
    value = np.where(at_zero, peak, np.where(at_edge, edge, value))
    return value / peak


def pulse(shape, t):
    """Unit-peak pulse, t in DAC samples after tap 0 of a phase-0 chip."""
    x = np.asarray(t, dtype=float) - CENTRE
    inside = np.abs(x) < HALF_SPAN
    if shape == 0:
        u = np.clip(np.abs(x) / HALF_SPAN, 0.0, 1.0)
        window = np.i0(KAISER_BETA * np.sqrt(1.0 - u * u)) / np.i0(KAISER_BETA)
        value = rrc(x / 4.0) * window
    else:
        value = np.exp(-0.5 * (x / GAUSS_SIGMA)**2)
    return np.where(inside, value, 0.0)


def run(command, text_input=None):
    done = subprocess.run(command, capture_output=True, text=True, input=text_input)
    if done.returncode != 0:
        sys.exit(f"error: {' '.join(command[:2])} failed: {done.stderr.strip()}")
    return done.stdout


def model_frame(fields):
    """Chips and PSDU from the transmitter's model command line."""
    cli = os.environ.get("MODEL_CLI", os.path.join("build", "model", "al_model_cli"))
    if not os.access(cli, os.X_OK):
        sys.exit(f"error: model command line not found at {cli}")
    words = " ".join(f"{k}={v}" for k, v in fields.items())
    out = run([cli, "batch"], f"frame-chips {words}\npsdu {words}\n").splitlines()
    if len(out) != 2:
        sys.exit("error: model command line gave no frame")
    parts = dict(w.split("=", 1) for w in out[0].split())
    lookup = {"+": 1, "-": -1, "0": 0}
    chips = np.array([lookup[c] for c in parts["chips"]], dtype=float)
    layout = []
    first = 0
    for item in parts["layout"].split(","):
        name, count = item.split(":")
        layout.append((name, first, int(count)))
        first += int(count)
    return chips, int(parts["rmarker"]), layout, out[1].strip()


def channel_dump(words, path):
    """Run the channel command line and read its header and rows."""
    cli = os.environ.get("CHANNEL_CLI", os.path.join("build", "rx_channel", "channel_cli"))
    if not os.access(cli, os.X_OK):
        sys.exit(f"error: channel command line not found at {cli}")
    run([cli] + words + [f"out={path}"])
    header = {}
    rows = []
    with open(path) as handle:
        for line in handle:
            if line.startswith("#"):
                key, _, value = line[1:].strip().partition(" ")
                header[key] = value
            elif line.strip():
                rows.append(line.split())
    return header, rows


def waveform(chips, k, case, t_first, chip_range=None):
    """Noise-free samples k before the ADC gain, by direct sums over chips and paths."""
    start = case["start"]
    eps = case["clock_ppm"] * 1e-6
    since_first = (start - t_first + SAMPLE_UNITS * k.astype(float)) + SAMPLE_UNITS * k * eps
    lo, hi = chip_range if chip_range else (0, len(chips))
    live = np.nonzero(chips[lo:hi])[0] + lo
    out = np.zeros(len(k), dtype=complex)
    base = k[0]
    period = SAMPLE_UNITS * (1.0 + eps)
    for delay, gain in case["paths"]:
        shift = case["tau"] + delay
        # Samples near each chip, then every pulse value at once
        nearest = np.floor((CHIP_UNITS * live + shift + 48.0 - (start - t_first)) / period).astype(np.int64)
        offsets = nearest[:, None] + np.arange(-1, 15)[None, :]
        index = offsets - base
        valid = (index >= 0) & (index < len(k))
        lag = since_first[np.clip(index, 0, len(k) - 1)] - shift - CHIP_UNITS * live[:, None]
        values = pulse(case["shape"], lag / 16.0) * chips[live][:, None]
        np.add.at(out, index[valid], gain * values[valid])
    angle = 2.0 * math.pi * (case["carrier_ppm"] * 1e-6 * CARRIER_HZ) * (since_first / UNIT_RATE)
    return out * np.exp(1j * (angle + case["phase"]))


def preamble_power(chips, case, t_first):
    """Mean power over one period of the endless preamble on the window's sample phase."""
    phase = (case["start"] - t_first) % SAMPLE_UNITS
    t = phase + SAMPLE_UNITS * np.arange(SYMBOL_SAMPLES, dtype=float)
    symbol = chips[:508]
    live = np.nonzero(symbol)[0]
    value = np.zeros(SYMBOL_SAMPLES, dtype=complex)
    for delay, gain in case["paths"]:
        lag = t[:, None] - CHIP_UNITS * live[None, :] - (case["tau"] + delay)
        lag = np.mod(lag, SYMBOL_UNITS)
        value += gain * (pulse(case["shape"], lag / 16.0) * symbol[live][None, :]).sum(axis=1)
    return float(np.mean(np.abs(value)**2))


def check_case(name, case, work):
    fields = {
        "psdu_len": case["psdu_len"], "sym_len": case["sym_len"], "burst_mode": case["burst"],
        "preamble_len": case["preamble"], "code_index": case["code"], "sfd": case["sfd"],
        "shape": case["shape"], "antd": case["antd"], "scr_seed": case["scr_seed"],
        "sched_time": case["sched_time"], "seq": case["seq"], "txbuf": case["txbuf"],
    }
    chips, rmarker, layout, psdu = model_frame(fields)
    t_r = case["sched_time"] + case["antd"]
    t_first = t_r - (case["preamble"] + 8) * SYMBOL_UNITS
    case = dict(case, start=t_first + case["start_offset"])
    paths = ",".join(f"{d}:{g.real!r}:{g.imag!r}" for d, g in case["paths"])
    words = [f"{k}={v}" for k, v in fields.items()] + [
        f"tau={case['tau']!r}", f"paths={paths}", f"carrier_ppm={case['carrier_ppm']!r}",
        f"carrier_phase={case['phase']!r}", f"clock_ppm={case['clock_ppm']!r}", f"start={case['start']}",
        f"words={case['words']}", f"adc_rms={case['adc_rms']!r}"
    ]
    print(f"== {name}: {len(chips)} chips, {case['words'] * LANES} samples", flush=True)

    # Unquantised samples
    header, rows = channel_dump(words + ["format=float"], os.path.join(work, f"{name}_float.txt"))
    k = np.array([int(r[0]) for r in rows], dtype=np.int64)
    got = np.array([float(r[1]) + 1j * float(r[2]) for r in rows])
    want = waveform(chips, k, case, t_first)
    error = float(np.max(np.abs(got - want)))
    check(error < TOLERANCE, f"{name} waveform", f"largest difference {error:.2e} over {len(k)} samples, "
          f"peak {np.max(np.abs(want)):.3f}")

    # Expected values in the header
    arrival = t_r + case["tau"] + min(d for d, _ in case["paths"])
    eps = case["clock_ppm"] * 1e-6
    arrival_rx = case["start"] + (arrival - case["start"]) / (1.0 + eps)
    check(abs(float(header["arrival"]) - arrival) < 1e-5 and abs(float(header["arrival_rx"]) - arrival_rx) < 1e-5,
          f"{name} arrival", f"T_r + tau {arrival:.6f}, on the receiver's clock {arrival_rx:.6f}")
    check(header["psdu"] == psdu, f"{name} PSDU", f"{len(psdu) // 2} bytes as the model sends them")

    # Payload energy per PSDU bit over the whole extended sample grid
    section = [s for s in layout if s[0] == "payload"][0]
    first, count = section[1], section[2]
    period = SAMPLE_UNITS * (1.0 + eps)
    k_lo = math.floor((t_first + CHIP_UNITS * first + case["tau"] - case["start"]) / period) - 2
    k_hi = math.ceil((t_first + CHIP_UNITS * (first + count) + case["tau"] + max(d for d, _ in case["paths"]) + 432 -
                      case["start"]) / period) + 2
    grid = np.arange(k_lo, k_hi + 1, dtype=np.int64)
    eb = float(np.sum(np.abs(waveform(chips, grid, case, t_first, (first, first + count)))**2)) / (8 *
                                                                                                    case["psdu_len"])
    power = preamble_power(chips, case, t_first)
    gain = case["adc_rms"] * math.sqrt(2.0 / power)
    eb_error = abs(float(header["eb"]) / eb - 1.0)
    power_error = abs(float(header["preamble_power"]) / power - 1.0)
    gain_error = abs(float(header["gain"]) / gain - 1.0)
    check(max(eb_error, power_error, gain_error) < TOLERANCE, f"{name} scale",
          f"Eb {eb:.6f}, preamble power {power:.6f}, ADC gain {gain:.6f}, largest relative difference "
          f"{max(eb_error, power_error, gain_error):.1e}")

    # ADC words from the same samples, skipping values within 1e-6 of a rounding tie
    header, rows = channel_dump(words + ["format=adc"], os.path.join(work, f"{name}_adc.txt"))
    times = np.array([int(r[0]) for r in rows], dtype=np.int64)
    codes = np.array([[int(v) for v in r[1:]] for r in rows])
    expected_times = case["start"] + SAMPLE_UNITS * LANES * np.arange(case["words"])
    check(np.array_equal(times, expected_times), f"{name} word times", "lane 0 at start + 160 m")
    scaled = want.reshape(-1, LANES) * gain
    mismatches = 0
    skipped = 0
    for part, column in ((scaled.real, codes[:, :LANES]), (scaled.imag, codes[:, LANES:])):
        level = np.floor(part + 0.5)
        tie = np.abs(part + 0.5 - np.round(part + 0.5)) < 1e-6
        level = np.clip(level, -32, 31)
        mismatches += int(np.sum((level != column) & ~tie))
        skipped += int(np.sum(tie))
    check(mismatches == 0, f"{name} ADC codes", f"{codes.size} codes, {mismatches} off the rounding rule, "
          f"{skipped} near a tie skipped, clamped {header.get('clamped', '?')}")

    # Noise level for a set Eb/N0
    short = [w for w in words if not w.startswith("words=")] + ["words=1", "ebn0=7.5", "format=adc"]
    header, _ = channel_dump(short, os.path.join(work, f"{name}_n0.txt"))
    n0 = eb / 10**0.75
    check(abs(float(header["n0"]) / n0 - 1.0) < TOLERANCE, f"{name} N0", f"Eb/N0 7.5 dB gives N0 {n0:.6f}")


def check_pulse():
    """The definition here against the coefficient generator's own pulse."""
    if not os.path.exists(GENERATOR):
        check(False, "pulse definition", f"generator not found at {GENERATOR}")
        return
    spec = importlib.util.spec_from_file_location("gen_coef_rom", GENERATOR)
    generator = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(generator)
    t = np.linspace(0.0, 31.0, 100003)
    for shape in (0, 1):
        error = float(np.max(np.abs(pulse(shape, t) - generator.pulse(shape, t))))
        check(error < 1e-12, f"pulse shape {shape}", f"against the coefficient generator: {error:.1e}")


def main():
    work = os.environ.get("WORK_DIR", os.path.join("build", "rx_channel", "py"))
    os.makedirs(work, exist_ok=True)
    print("== pulse definition", flush=True)
    check_pulse()

    common = {"code": 5, "sfd": 0xA7, "antd": 1234, "scr_seed": 0x2A5B, "seq": 17, "txbuf": "c3a1b7e0"}
    cases = {
        "offsets": dict(common, psdu_len=6, sym_len=1, burst=0, preamble=16, shape=0, sched_time=40000000,
                        tau=123.4567, paths=[(0.0, 0.9 + 0.2j), (161.25, -0.35 + 0.3j)], carrier_ppm=37.5,
                        phase=1.1, clock_ppm=-22.3, start_offset=-5003, words=26500, adc_rms=6.0),
        "whole_frame": dict(common, psdu_len=4, sym_len=1, burst=1, preamble=16, shape=1, sched_time=40000016,
                            tau=7.0, paths=[(0.0, 1.0 + 0.0j)], carrier_ppm=-40.0, phase=0.0, clock_ppm=40.0,
                            start_offset=-2000, words=26000, adc_rms=9.0),
    }
    for name, case in cases.items():
        check_case(name, case, work)

    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 and passed > 0 else 1


if __name__ == "__main__":
    sys.exit(main())
