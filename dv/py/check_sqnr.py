#!/usr/bin/env python3
"""SQNR script checked on dumps made from the model's own samples"""

import math
import os
import re
import subprocess
import sys

import numpy as np

import model_cli
import tally
import pulse_ref

INDEX_MASK = (1 << 36) - 1
TIME_MASK = (1 << 40) - 1
SQNR = os.path.join(os.path.dirname(os.path.abspath(__file__)), "sqnr.py")
BUILD = os.environ.get("PY_BUILD", os.path.join("build", "py"))

TALLY = tally.Tally()
check = TALLY.check


def model_samples(fields, phase):
    words = model_cli.desc_words(dict(fields, phase=phase, table=pulse_ref.table_path()))
    return [int(v) for v in model_cli.run("shape", words).split()]


def write_dump(path, fields, t_first, phase, samples, edit=None):
    first = t_first >> 4
    rows = [(((first + i) & INDEX_MASK), v) for i, v in enumerate(samples)]
    if edit:
        rows = edit(rows)
    header = dict(fields, t_first=t_first, phase=phase)
    with open(path, "w") as out:
        for key, value in header.items():
            out.write(f"# {key}={value}\n")
        for index, value in rows:
            out.write(f"{index} {value}\n")


def run_sqnr(path):
    done = subprocess.run([sys.executable, SQNR, path], capture_output=True, text=True)
    figures = {}
    for line in done.stdout.splitlines():
        match = re.match(r"SQNR (\S+)\s+(\S+)", line)
        if match and match.group(2) != "n/a":
            figures[match.group(1)] = float(match.group(2))
        match = re.search(r"max error ([0-9.]+) LSB", line)
        if match:
            figures["max_error"] = float(match.group(1))
    return done.returncode, figures, done.stdout + done.stderr


def direct_sqnr(chips, samples, shape, phase, gain, span=None):
    """Sum every pulse sample by sample, from the generator's own ideal table, over the frame or one chip span."""
    taps = pulse_ref.generator().ideal_table()[shape, phase]
    ideal = np.zeros(len(samples))
    for i, chip in enumerate(chips):
        if chip:
            ideal[4 * i:4 * i + 32] += chip * taps * gain / 256.0
    error = np.array(samples, dtype=float) - ideal
    if span:
        owner = np.minimum(np.arange(len(samples)) // 4, len(chips) - 1)
        keep = (owner >= span[0]) & (owner < span[1])
        ideal, error = ideal[keep], error[keep]
    return sqnr_of(ideal, error)


def sts_words(mode, segments, seed):
    rng = np.random.default_rng(seed)
    words = dict(sts_mode=mode, sts_segments=segments)
    words.update({f"sts_key{i}": hex(int(w)) for i, w in enumerate(rng.integers(0, 1 << 32, 4))})
    words.update({f"sts_iv{i}": hex(int(w)) for i, w in enumerate(rng.integers(0, 1 << 32, 3))})
    return words


def byte_header(fields):
    """Key and IV as the testbench writes them, byte strings with byte 0 first."""
    plain = {k: v for k, v in fields.items() if not k.startswith(("sts_key", "sts_iv"))}
    key = b"".join(int(fields[f"sts_key{i}"], 0).to_bytes(4, "big") for i in (3, 2, 1, 0))
    iv = b"".join(int(fields[f"sts_iv{i}"], 0).to_bytes(4, "big") for i in (2, 1, 0))
    return dict(plain, sts_key=key.hex(), sts_iv=iv.hex())


def table_sqnr(chips, table, shape, phase, gain):
    """SQNR of the ROM and output rounding for a chip pattern, from the shaper formula in NumPy."""
    grid = np.zeros(4 * (len(chips) - 1) + 1)
    grid[::4] = chips
    row = table[shape, phase].astype(float)
    output = np.clip(np.floor((np.convolve(grid, row) * gain + 128) / 256), -128, 127)
    ideal = np.convolve(grid, pulse_ref.ideal_taps(shape, phase)) * (gain / 256.0)
    return sqnr_of(ideal, output - ideal)


def sqnr_of(signal, error):
    return 10.0 * math.log10(np.sum(signal**2) / np.sum(error**2))


def section_types():
    """Worst SQNR over every shape and phase, per section pattern, at full gain."""
    rng = np.random.default_rng(77)

    def pattern(pulses, on, period):
        signs = rng.choice([-1, 1], size=(pulses, on))
        return np.concatenate([np.concatenate([row, np.zeros(period - on)]) for row in signs])

    types = {
        "preamble (pulse every 4 chips)": pattern(2048, 1, 4),
        "STS (pulse every 8 chips)": pattern(1024, 1, 8),
        "burst of 4 chips per 32": pattern(256, 4, 32),
        "burst of 128 chips per 512": pattern(16, 128, 512),
    }
    table = pulse_ref.rom_table()
    print("table SQNR per section type at gain 63, worst phase")
    for name, chips in types.items():
        for shape in range(pulse_ref.SHAPES):
            figures = [table_sqnr(chips, table, shape, phase, 63) for phase in range(pulse_ref.PHASES)]
            worst = int(np.argmin(figures))
            print(f"  {name:30s} shape {shape}: {figures[worst]:.2f} dB at phase {worst}, best {max(figures):.2f} dB")
            check(figures[worst] >= 40.0, f"{name}, shape {shape}: worst phase reaches 40 dB")


def main():
    os.makedirs(BUILD, exist_ok=True)
    section_types()

    # A frame of over 1,000 data symbols, starting at lane 4 phase 11 just before the time wraps
    cases = [
        ("long", dict(timing=1, preamble_len=64, psdu_len=120, sym_len=1, burst_mode=1, code_index=9, sfd=0x5A,
                      scr_seed=0x3C3C, auto_hdr=1, tag_id=0x0042, seq=17, shape=0, gain=63,
                      txbuf=bytes(range(117)).hex()), ((1 << 40) - 100 * 80 + 4 * 16 + 11) & TIME_MASK, 11),
        ("gauss", dict(timing=1, preamble_len=16, psdu_len=30, sym_len=2, burst_mode=0, code_index=17, sfd=0xFF,
                       scr_seed=0x0001, shape=1, gain=63, txbuf="a5" * 28), 123456789 * 16 + 15, 15),
        ("low gain", dict(timing=1, preamble_len=16, psdu_len=0, sym_len=0, burst_mode=0, code_index=3, sfd=0x81,
                          scr_seed=0x7FFF, shape=0, gain=21), 80 * 1000, 0),
        ("STS before PHR", dict(timing=1, preamble_len=16, psdu_len=24, sym_len=2, burst_mode=0, code_index=5,
                                sfd=0x33, scr_seed=0x1111, shape=0, gain=63, txbuf="5a" * 22,
                                **sts_words(1, 0, 1)), 80 * 5000 + 3 * 16 + 6, 6),
        ("STS after PHR", dict(timing=1, preamble_len=16, psdu_len=0, sym_len=1, burst_mode=1, code_index=12,
                               sfd=0xC0, scr_seed=0x2222, shape=1, gain=63, **sts_words(2, 1, 2)),
         80 * 7000 + 1 * 16 + 9, 9),
    ]

    for name, fields, t_first, phase in cases:
        print(f"case {name}: shape {fields['shape']}, gain {fields['gain']}, phase {phase}")
        samples = model_samples(fields, phase)
        chips, _, layout = model_cli.frame_chips(fields)
        path = os.path.join(BUILD, f"sqnr_self_{name.replace(' ', '_')}.txt")
        header = byte_header(fields) if fields.get("sts_mode") == 2 else fields
        write_dump(path, header, t_first, phase, samples)
        code, figures, text = run_sqnr(path)
        print("  " + "\n  ".join(line for line in text.splitlines() if line.startswith("SQNR")))

        # Agreement with a direct sum, and the error bound of two roundings
        expected = direct_sqnr(chips, samples, fields["shape"], phase, fields["gain"])
        bound = 0.5 + fields["gain"] / 256.0 * 0.5 * 8
        if fields["gain"] == 63:
            check(code == 0, f"{name}: model output meets the 40 dB target")
        else:
            print(f"  {name}: the 40 dB target holds at full gain only, so gain {fields['gain']} is not judged by it "
                  f"(sqnr exit {code})")
        check("frame" in figures and abs(figures["frame"] - expected) < 0.01,
              f"{name}: frame SQNR {figures.get('frame')} equals the direct sum {expected:.2f} dB")
        check(figures.get("max_error", math.inf) <= bound, f"{name}: error within {bound:.2f} LSB")

        # Sparse STS pulses through the table, at full gain
        span = model_cli.section_span(layout, "STS")
        if fields.get("sts_mode"):
            sts_expected = direct_sqnr(chips, samples, fields["shape"], phase, fields["gain"], span)
            check(span is not None and "STS" in figures and abs(figures["STS"] - sts_expected) < 0.01,
                  f"{name}: STS SQNR {figures.get('STS')} equals the direct sum {sts_expected:.2f} dB")
            check(figures.get("STS", 0.0) >= 40.0, f"{name}: STS SQNR {figures.get('STS')} dB reaches 40 dB")
        else:
            check(span is None and "STS" not in figures, f"{name}: no STS section reported")

    # Faults the script must catch, on the long frame
    name, fields, t_first, phase = cases[0]
    samples = model_samples(fields, phase)
    faults = {
        "shifted by one sample": lambda rows: [((i + 1) & INDEX_MASK, v) for i, v in rows],
        "one sample missing": lambda rows: rows[:1000] + rows[1001:],
        "negated preamble symbol": lambda rows: [(i, -v if 4 * 508 * 3 <= n < 4 * 508 * 4 else v)
                                                 for n, (i, v) in enumerate(rows)],
    }
    for fault, edit in faults.items():
        path = os.path.join(BUILD, "sqnr_self_fault.txt")
        write_dump(path, fields, t_first, phase, samples, edit)
        code, figures, _ = run_sqnr(path)
        print(f"fault {fault}: exit {code}, frame {figures.get('frame')}, preamble {figures.get('preamble')}")
        if fault == "negated preamble symbol":
            check(figures.get("preamble", math.inf) < 20.0, f"{fault}: preamble SQNR falls")
        else:
            check(code != 0, f"{fault}: script fails")

    write_dump(os.path.join(BUILD, "sqnr_self_fault.txt"), dict(fields, phase=3), t_first, 3, samples)
    code, _, _ = run_sqnr(os.path.join(BUILD, "sqnr_self_fault.txt"))
    check(code != 0, "phase that is not t_first mod 16: script fails")
    code, _, _ = run_sqnr(os.path.join(BUILD, "no_such_dump.txt"))
    check(code != 0, "missing dump: script fails")

    # A wrong keystream must show in the STS section alone
    name, fields, t_first, phase = cases[3]
    samples = model_samples(fields, phase)
    path = os.path.join(BUILD, "sqnr_self_fault.txt")
    write_dump(path, dict(fields, sts_key0=hex(int(fields["sts_key0"], 0) ^ 1)), t_first, phase, samples)
    code, figures, _ = run_sqnr(path)
    print(f"fault STS key bit flipped: exit {code}, STS {figures.get('STS')}, PHR {figures.get('PHR')}")
    check(figures.get("STS", math.inf) < 10.0 and figures.get("PHR", 0.0) >= 40.0,
          "STS key bit flipped: STS SQNR falls, PHR unchanged")
    write_dump(path, {k: v for k, v in fields.items() if k != "sts_iv1"}, t_first, phase, samples)
    code, _, _ = run_sqnr(path)
    check(code != 0, "dump of an STS frame without its IV: script fails")
    write_dump(path, dict(byte_header(fields), sts_iv="00" * 11), t_first, phase, samples)
    code, _, _ = run_sqnr(path)
    check(code != 0, "dump with an 11-byte IV: script fails")

    return TALLY.summary()


if __name__ == "__main__":
    sys.exit(main())
