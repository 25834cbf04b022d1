#!/usr/bin/env python3
"""SQNR of a shaped frame against a double-precision model"""

import argparse
import math
import sys

import numpy as np

import model_cli
import pulse_ref

INDEX_MASK = (1 << 36) - 1
STS_KEYS = ("sts_key0", "sts_key1", "sts_key2", "sts_key3", "sts_iv0", "sts_iv1", "sts_iv2")
STS_BYTES = {"sts_key": ("sts_key", 4), "sts_iv": ("sts_iv", 3)}

# Keys the dump header may carry, besides t_first
FRAME_KEYS = {
    "timing", "sched_time", "slot_offset", "buffer", "psdu_len", "auto_hdr", "tag_id", "sym_len", "burst_mode",
    "preamble_len", "code_index", "sfd", "sts_mode", "sts_segments", "shape", "gain", "antd", "scr_seed", "lead",
    "lag", "seq", "txbuf", "phase",
} | set(STS_KEYS) | set(STS_BYTES)


def read_dump(path):
    """Header fields and {index: sample} of a dump."""
    header = {}
    samples = {}
    try:
        lines = open(path).read().splitlines()
    except OSError as err:
        sys.exit(f"error: cannot read dump: {err}")
    for number, line in enumerate(lines, 1):
        text = line.strip()
        if not text:
            continue
        if text.startswith("#"):
            body = text[1:].strip()
            if "=" not in body:
                sys.exit(f"error: {path}:{number}: header line without 'key = value': {text}")
            key, value = body.split("=", 1)
            header[key.strip()] = value.strip()
            continue
        words = text.split()
        if len(words) != 2:
            sys.exit(f"error: {path}:{number}: expected 'index value': {text}")
        try:
            index, value = int(words[0], 0), int(words[1], 0)
        except ValueError:
            sys.exit(f"error: {path}:{number}: not a number: {text}")
        if not -128 <= value <= 127:
            sys.exit(f"error: {path}:{number}: sample out of 8-bit range: {value}")
        if index in samples:
            sys.exit(f"error: {path}:{number}: sample {index} given twice")
        samples[index] = value
    for key in ("t_first", "phase", "shape", "gain", "preamble_len", "psdu_len"):
        if key not in header:
            sys.exit(f"error: dump header lacks {key}")
    unknown = set(header) - FRAME_KEYS - {"t_first"}
    if unknown:
        sys.exit(f"error: dump header has unknown keys: {', '.join(sorted(unknown))}")

    # Key and IV as byte strings, byte 0 first, become register words (byte 0 is bits 31:24 of the top word)
    for key, (prefix, words) in STS_BYTES.items():
        if key not in header:
            continue
        text = header.pop(key)
        try:
            data = bytes.fromhex(text)
        except ValueError:
            data = b""
        if len(data) != 4 * words:
            sys.exit(f"error: dump header {key} must be {8 * words} hex digits: {text}")
        for i in range(words):
            header[f"{prefix}{words - 1 - i}"] = hex(int.from_bytes(data[4 * i:4 * i + 4], "big"))

    # Without its key and IV an STS would be rebuilt from zeros and only look like a bad frame
    if int(header.get("sts_mode", "0"), 0) != 0:
        missing = [key for key in STS_KEYS if key not in header]
        if missing:
            sys.exit(f"error: dump of a frame with an STS lacks {', '.join(missing)}")
    return header, samples


def ideal_signal(chips, taps, gain):
    """Chips on a 4-sample grid through unrounded taps, scaled by gain/256."""
    grid = np.zeros(4 * (len(chips) - 1) + 1)
    grid[::4] = chips
    return np.convolve(grid, taps) * (gain / 256.0)


def sqnr_db(signal, error):
    noise = float(np.sum(error * error))
    power = float(np.sum(signal * signal))
    if power == 0.0:
        return None
    if noise == 0.0:
        return math.inf
    return 10.0 * math.log10(power / noise)


def measure(header, samples):
    """Whole-frame and per-section SQNR, with error statistics."""
    fields = {k: v for k, v in header.items() if k != "t_first"}
    chips, rmarker, layout = model_cli.frame_chips(fields)
    names = [name for name, _, _ in layout]
    covered = sum(count for _, _, count in layout)
    if covered != len(chips) or names[:2] != ["preamble", "SFD"] or rmarker != layout[1][1] + layout[1][2]:
        sys.exit("error: model sections do not cover the frame")
    shape, phase, gain = int(header["shape"], 0), int(header["phase"], 0), int(header["gain"], 0)
    t_first = int(header["t_first"], 0)
    if t_first & 15 != phase:
        sys.exit(f"error: phase {phase} is not t_first mod 16 ({t_first & 15})")

    ideal = ideal_signal(np.array(chips, dtype=float), pulse_ref.ideal_taps(shape, phase), gain)

    # Place the dump on the frame's sample grid, allowing for an index wrap
    first = t_first >> 4
    measured = np.zeros(len(ideal))
    present = np.zeros(len(ideal), dtype=bool)
    stray = 0
    for index, value in samples.items():
        offset = (index - first) & INDEX_MASK
        if offset < len(ideal):
            measured[offset] = value
            present[offset] = True
        elif value != 0:
            stray += 1
    missing = int(np.count_nonzero(~present))

    error = measured - ideal
    saturated = (measured == 127) | (measured == -128)
    result = {
        "samples": len(ideal),
        "missing": missing,
        "stray": stray,
        "saturated": int(np.count_nonzero(saturated)),
        "max_error": float(np.max(np.abs(error[~saturated]))) if np.any(~saturated) else 0.0,
        "frame": sqnr_db(ideal, error),
    }

    # Each sample belongs to the section of the last chip started at or before it
    owner = np.minimum(np.arange(len(ideal)) // 4, len(chips) - 1)
    result["sections"] = names
    for name, first, count in layout:
        mask = (owner >= first) & (owner < first + count)
        result[name] = sqnr_db(ideal[mask], error[mask]) if np.any(mask) else None
    return result


def show(value):
    if value is None:
        return "n/a"
    return "inf" if math.isinf(value) else f"{value:.2f} dB"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("dump", help="sample dump of one frame")
    parser.add_argument("--min-db", type=float, default=40.0, help="whole-frame SQNR limit")
    args = parser.parse_args()

    print(f"reading {args.dump}")
    header, samples = read_dump(args.dump)
    print(f"{len(samples)} samples, shape {header['shape']}, phase {header['phase']}, gain {header['gain']}")
    result = measure(header, samples)

    print(f"frame samples {result['samples']}, missing {result['missing']}, stray nonzero {result['stray']}, "
          f"saturated {result['saturated']}, max error {result['max_error']:.3f} LSB")
    # Sections in frame order, the STS only where the frame has one
    for name in ["frame"] + result["sections"]:
        print(f"SQNR {name:8s} {show(result[name])}")

    failures = []
    if result["missing"]:
        failures.append(f"{result['missing']} frame samples missing from the dump")
    if result["stray"]:
        failures.append(f"{result['stray']} nonzero samples outside the frame")
    if result["frame"] is None or result["frame"] < args.min_db:
        failures.append(f"frame SQNR below {args.min_db} dB")
    for text in failures:
        print(f"FAIL {text}")
    print(f"{0 if failures else 1} passed, {1 if failures else 0} failed")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
