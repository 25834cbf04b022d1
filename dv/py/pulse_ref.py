"""Continuous pulses of the coefficient generator and the generated table"""

import importlib.util
import os
import sys

import numpy as np

SHAPES = 2
PHASES = 16
TAPS = 32
SAMPLE_RATE = 1996.8e6
DEFAULT_GENERATOR = os.path.join("rtl", "gen", "gen_coef_rom.py")
DEFAULT_TABLE = os.path.join("dv", "tests", "cases", "coef_rom.txt")

_generator = None


def generator():
    """Import the coefficient generator as a module."""
    global _generator
    if _generator is None:
        path = os.environ.get("GEN_COEF_ROM", DEFAULT_GENERATOR)
        if not os.path.exists(path):
            sys.exit(f"error: coefficient generator not found at {path}")
        spec = importlib.util.spec_from_file_location("gen_coef_rom", path)
        module = importlib.util.module_from_spec(spec)
        spec.loader.exec_module(module)
        _generator = module
    return _generator


def pulse_at(shape, x):
    """ROM-scaled continuous pulse at x samples after tap 0 of a phase-0 chip."""
    gen = generator()
    return gen.SCALE[shape] * np.asarray(gen.pulse(shape, np.asarray(x, dtype=float)), dtype=float)


def ideal_taps(shape, phase):
    """Unrounded ROM row: a chip at phase p lies p/16 sample after its tap-0 sample."""
    return pulse_at(shape, np.arange(TAPS) - phase / PHASES)


def table_path():
    return os.environ.get("COEF_TABLE", DEFAULT_TABLE)


def rom_table(path=None):
    """Generated table as an array [shape][phase][tap]."""
    path = path or table_path()
    table = np.zeros((SHAPES, PHASES, TAPS), dtype=int)
    seen = np.zeros_like(table, dtype=bool)
    try:
        lines = open(path).read().splitlines()
    except OSError as err:
        sys.exit(f"error: cannot read coefficient table: {err}")
    for number, line in enumerate(lines, 1):
        text = line.split("#", 1)[0].split()
        if not text:
            continue
        try:
            shape, phase, tap, value = (int(w, 0) for w in text)
        except ValueError:
            sys.exit(f"error: {path}:{number}: bad line")
        if seen[shape, phase, tap] or not -512 <= value <= 511:
            sys.exit(f"error: {path}:{number}: repeated entry or value out of range")
        table[shape, phase, tap] = value
        seen[shape, phase, tap] = True
    if not seen.all():
        sys.exit(f"error: {path}: {int(seen.sum())} of {seen.size} entries")
    return table
