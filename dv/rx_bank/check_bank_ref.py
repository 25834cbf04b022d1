#!/usr/bin/env python3
# Correlator bank reference check

import sys

import numpy as np

SYMBOL_SAMPLES = 1016
PULSE_SAMPLES = 8
CODE_LEN = 127
POLYS = [0x83, 0x89, 0x8F, 0x91, 0x9D, 0xA7, 0xAB, 0xB9, 0xBF,
         0xC1, 0xCB, 0xD3, 0xD5, 0xE5, 0xEF, 0xF1, 0xF7, 0xFD]


def code_chips(code):
    """Preamble code as +1/-1, from the recurrence with a_0 .. a_6 = 1."""
    poly = POLYS[code]
    seq = [1] * 7
    while len(seq) < CODE_LEN:
        n = len(seq) - 7
        bit = 0
        for i in range(7):
            if (poly >> i) & 1:
                bit ^= seq[n + i]
        seq.append(bit)
    return np.array([1 if a else -1 for a in seq])


def complex_row(line):
    values = np.array([int(v) for v in line.split()], dtype=np.int64)
    return values[0::2] + 1j * values[1::2]


def preamble_results(samples, code, taps):
    """Circular correlation over the symbol, through the FFT."""
    kernel = np.zeros(SYMBOL_SAMPLES)
    kernel[0:PULSE_SAMPLES * CODE_LEN:PULSE_SAMPLES] = code_chips(code)
    spectrum = np.fft.fft(samples) * np.conj(np.fft.fft(kernel))
    corr = np.fft.ifft(spectrum)[:taps]
    return np.round(corr.real) + 1j * np.round(corr.imag)


def burst_results(samples, chips, taps):
    """Despreading with one chip every two samples."""
    weights = np.where(np.array(chips) == 1, -1, 1)
    span = 2 * len(weights)
    return np.array([np.dot(weights, samples[t:t + span:2]) for t in range(taps)])


def main():
    if len(sys.argv) != 2:
        print("usage: check_bank_ref.py VECTORS")
        print("0 passed, 1 failed")
        return 1
    passed = failed = 0
    counts = {"preamble": 0, "burst": 0}
    with open(sys.argv[1]) as handle:
        lines = handle.read().splitlines()
    row = 0
    while row < len(lines):
        head = lines[row].split()
        row += 1
        if head[0] == "preamble":
            code, taps = int(head[1]), int(head[2])
            samples = complex_row(lines[row])
            expected = complex_row(lines[row + 1])
            row += 2
            got = preamble_results(samples, code, taps)
        else:
            taps = int(head[2])
            chips = [int(c) for c in lines[row].split()]
            samples = complex_row(lines[row + 1])
            expected = complex_row(lines[row + 2])
            row += 3
            got = burst_results(samples, chips, taps)
        counts[head[0]] += 1
        if np.array_equal(got, expected):
            passed += 1
        else:
            failed += 1
            if failed <= 5:
                tap = int(np.argmax(got != expected))
                print(f"FAIL {head[0]} group {passed + failed}: tap {tap} bench {expected[tap]} numpy {got[tap]}")
    print(f"checked {counts['preamble']} preamble and {counts['burst']} burst groups against numpy")
    if passed + failed == 0:
        print("no vectors")
        failed = 1
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
