#!/usr/bin/env python3
"""Spectra of the coefficient table against the continuous pulses"""

import sys

import numpy as np
from scipy import signal

import model_cli
import tally
import pulse_ref

FS = pulse_ref.SAMPLE_RATE
OVERSAMPLE = 16
POINTS = 2048

# Limits: table against continuous pulse, and the shaped frame's Welch estimate
PASSBAND_DB = 0.2
BANDWIDTH_REL = 0.005
WELCH_BANDWIDTH_REL = 0.02

TALLY = tally.Tally()
check = TALLY.check


def continuous_response(shape, phase, freqs):
    """Fourier transform of the continuous pulse, in the units of a tap sum."""
    x = np.arange(-4 * OVERSAMPLE, (pulse_ref.TAPS + 4) * OVERSAMPLE) / OVERSAMPLE
    values = pulse_ref.pulse_at(shape, x - phase / pulse_ref.PHASES)
    kernel = np.exp(-2j * np.pi * np.outer(freqs / FS, x))
    return kernel @ values / OVERSAMPLE


def bandwidth_10db(freqs, power_db):
    """Two-sided -10 dB bandwidth of a lowpass spectrum, by interpolation."""
    level = np.max(power_db) - 10.0
    above = np.nonzero(power_db >= level)[0]
    edge = above[-1]
    if edge + 1 >= len(freqs):
        return None
    f0, f1 = freqs[edge], freqs[edge + 1]
    p0, p1 = power_db[edge], power_db[edge + 1]
    return 2.0 * (f0 + (level - p0) * (f1 - f0) / (p1 - p0))


def db(values):
    return 20.0 * np.log10(np.maximum(np.abs(values), 1e-300))


def main():
    table = pulse_ref.rom_table()
    print(f"table {pulse_ref.table_path()}, {table.size} coefficients")
    freqs = np.linspace(0.0, FS / 2, POINTS, endpoint=False)

    for shape in range(pulse_ref.SHAPES):
        worst_db = 0.0
        worst_bw = 0.0
        rounding_ok = True
        for phase in range(pulse_ref.PHASES):
            ideal = pulse_ref.ideal_taps(shape, phase)
            rounding_ok &= bool(np.all(np.abs(table[shape, phase] - ideal) <= 0.5 + 1e-9))

            # Table response against the continuous pulse
            _, table_h = signal.freqz(table[shape, phase].astype(float), worN=freqs, fs=FS)
            cont_h = continuous_response(shape, phase, freqs)
            cont_db = db(cont_h)
            passband = cont_db >= np.max(cont_db) - 10.0
            worst_db = max(worst_db, float(np.max(np.abs(db(table_h)[passband] - cont_db[passband]))))
            bw_table = bandwidth_10db(freqs, db(table_h))
            bw_cont = bandwidth_10db(freqs, cont_db)
            if bw_table is None or bw_cont is None:
                check(False, f"shape {shape} phase {phase}: -10 dB edge not found below Nyquist")
                continue
            worst_bw = max(worst_bw, abs(bw_table / bw_cont - 1.0))
            if phase == 0:
                print(f"shape {shape}: -10 dB bandwidth {bw_cont / 1e6:.1f} MHz continuous, "
                      f"{bw_table / 1e6:.1f} MHz table")
        print(f"shape {shape}: worst passband deviation {worst_db:.4f} dB, worst bandwidth error {worst_bw:.4%}")
        check(rounding_ok, f"shape {shape}: every coefficient is the rounded pulse")
        check(worst_db <= PASSBAND_DB, f"shape {shape}: passband within {PASSBAND_DB} dB")
        check(worst_bw <= BANDWIDTH_REL, f"shape {shape}: -10 dB bandwidth within {BANDWIDTH_REL:.0%}")

        # Welch estimate of a shaped payload from the model
        fields = dict(timing=1, preamble_len=16, psdu_len=400, sym_len=2, burst_mode=1, scr_seed=0x2AB5, sfd=1,
                      shape=shape, gain=63, phase=5, table=pulse_ref.table_path())
        _, _, layout = model_cli.frame_chips({k: v for k, v in fields.items() if k != "table"})
        samples = np.array([int(v) for v in model_cli.run("shape", model_cli.desc_words(fields)).split()], dtype=float)
        first, end = model_cli.section_span(layout, "payload")
        payload = samples[4 * first:4 * end]
        welch_f, welch_p = signal.welch(payload, fs=FS, nperseg=1024)
        cont_db = db(continuous_response(shape, 5, welch_f))
        bw_welch = bandwidth_10db(welch_f, 10.0 * np.log10(np.maximum(welch_p, 1e-300)))
        bw_cont = bandwidth_10db(welch_f, cont_db)
        print(f"shape {shape}: Welch -10 dB bandwidth of a shaped payload {bw_welch / 1e6:.1f} MHz "
              f"against {bw_cont / 1e6:.1f} MHz")
        check(abs(bw_welch / bw_cont - 1.0) <= WELCH_BANDWIDTH_REL,
              f"shape {shape}: Welch bandwidth within {WELCH_BANDWIDTH_REL:.0%}")

    return TALLY.summary()


if __name__ == "__main__":
    sys.exit(main())
