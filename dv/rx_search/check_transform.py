#!/usr/bin/env python3
"""Fast m-sequence transform of the search against direct correlation, for every code index."""

import pathlib
import sys

import numpy as np
from scipy.linalg import hadamard

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1] / "py"))
from tally import Tally  # noqa: E402

POLYS = [0x83, 0x89, 0x8F, 0x91, 0x9D, 0xA7, 0xAB, 0xB9, 0xBF, 0xC1, 0xCB, 0xD3, 0xD5, 0xE5, 0xEF, 0xF1, 0xF7, 0xFD]
SYMBOL_CHIPS = 508
CODE_LEN = 127
POINTS = 128
CHIP_MIN = -64
CHIP_MAX = 62
RESULT_LIMIT = 8128
TRIALS = 20


def sequence(poly):
    """Preamble elements from seven ones and the recurrence of the interface specification."""
    a = [1] * 7
    while len(a) < CODE_LEN:
        n = len(a) - 7
        a.append(sum(((poly >> i) & 1) * a[n + i] for i in range(7)) & 1)
    return np.array(a)


def direct(x, code):
    """y[p] = sum over k of c_k x[(p + 4k) mod 508]."""
    c = np.where(code == 1, 1, -1)
    positions = (np.arange(SYMBOL_CHIPS)[:, None] + 4 * np.arange(CODE_LEN)[None, :]) % SYMBOL_CHIPS
    return (np.asarray(x, dtype=np.int64)[positions] * c[None, :]).sum(axis=1)


def input_states(poly):
    """S_0 = 0x7F and S_{n+1} = {XOR(p & S_n), S_n[6:1]}."""
    taps = poly & 0x7F
    state = 0x7F
    states = []
    for _ in range(CODE_LEN):
        states.append(state)
        feedback = bin(taps & state).count("1") & 1
        state = (feedback << 6) | (state >> 1)
    return states


def output_indices(poly):
    """h_{-s} for s = 0 .. 126, stepped backwards from h_0 = 1 as the readout does."""
    taps = poly & 0x7F
    index = 1
    indices = []
    for _ in range(CODE_LEN):
        indices.append(index)
        top = index & 1
        index = (top << 6) | ((index >> 1) ^ ((taps >> 1) if top else 0))
    return indices


def forward_indices(poly):
    """h_0 = 1 and h_{j+1} = (2 h_j mod 128) XOR (h_j[6] ? p : 0)."""
    taps = poly & 0x7F
    index = 1
    out = []
    for _ in range(CODE_LEN):
        out.append(index)
        index = ((index << 1) & 0x7F) ^ (taps if index & 0x40 else 0)
    return out


def fast(x, poly):
    matrix = hadamard(POINTS, dtype=np.int64)
    states = input_states(poly)
    indices = output_indices(poly)
    y = np.zeros(SYMBOL_CHIPS, dtype=np.int64)
    for offset in range(4):
        u = np.zeros(POINTS, dtype=np.int64)
        for n in range(CODE_LEN):
            u[states[n]] = x[4 * n + offset]
        transform = matrix @ u
        for shift in range(CODE_LEN):
            y[4 * shift + offset] = -transform[indices[shift]]
    return y


def main():
    rng = np.random.default_rng(508)
    tally = Tally()
    for index, poly in enumerate(POLYS):
        code = sequence(poly)
        forward = forward_indices(poly)
        backward = output_indices(poly)
        tally.check(all(backward[s] == forward[(-s) % CODE_LEN] for s in range(CODE_LEN)),
                    f"code {index}: backward readout steps")
        tally.check(sorted(input_states(poly)) == list(range(1, POINTS)), f"code {index}: input states")
        inputs = [rng.integers(CHIP_MIN, CHIP_MAX + 1, SYMBOL_CHIPS) for _ in range(TRIALS)]
        inputs.append(np.full(SYMBOL_CHIPS, CHIP_MIN))
        inputs.append(np.full(SYMBOL_CHIPS, CHIP_MAX))
        aligned = np.zeros(SYMBOL_CHIPS, dtype=np.int64)
        aligned[0::4] = np.where(code == 1, CHIP_MAX, CHIP_MIN)
        inputs.append(aligned)
        largest = 0
        good = True
        for x in inputs:
            want = direct(x, code)
            got = fast(x, poly)
            good = good and np.array_equal(want, got)
            largest = max(largest, int(np.abs(got).max()))
        tally.check(good, f"code {index}: fast transform equals direct correlation")
        tally.check(largest <= RESULT_LIMIT, f"code {index}: largest result {largest}")
        print(f"code {index}: {len(inputs)} symbols, largest result {largest}")
    return tally.summary()


if __name__ == "__main__":
    raise SystemExit(main())
