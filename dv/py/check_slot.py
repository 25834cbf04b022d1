#!/usr/bin/env python3
"""Slot starts and jitter of the reference model against exact integer arithmetic"""

import random
import sys

import model_cli
import tally

TIME_MASK = (1 << 40) - 1
PERIOD_100US = 3194880
PPM_200 = 858993

TALLY = tally.Tally()
check = TALLY.check


def slot_start(start, period, corr, k):
    """S_k with Python's unbounded integers, // being floor division."""
    return (start + k * period + (k * period * corr) // (1 << 32)) & TIME_MASK


def jitter_cycle(seed):
    states = [seed]
    while True:
        x = states[-1]
        feedback = bin(x & 0xB400).count("1") & 1
        x = ((x << 1) | feedback) & 0xFFFF
        if x == seed:
            return states
        states.append(x)


def slot_words(start, period, corr, k, jitter=0, width=0, seed=0):
    return f"slot start={start} period={period} corr={corr} k={k} jitter={jitter} width={width} seed={seed}"


def main():
    rng = random.Random(9001)

    # Random settings, slot indices up to 2^64 - 1
    cases = []
    for n in range(400):
        start = rng.getrandbits(40)
        period = rng.choice([65536, PERIOD_100US, 0xFFFFFFFF, rng.randint(65536, 0xFFFFFFFF)])
        corr = rng.choice([0, 1, -1, PPM_200, -PPM_200, -(1 << 31), (1 << 31) - 1, rng.randint(-(1 << 31), (1 << 31) - 1)])
        k = rng.choice([0, 1, 2, rng.randrange(1 << 20), 10**6, rng.randrange(1 << 40), rng.randrange(1 << 64),
                        (1 << 64) - 1])
        cases.append((start, period, corr, k))
    print(f"slot starts of {len(cases)} settings")
    answers = model_cli.run_batch([slot_words(*c) for c in cases])
    bad = [(c, a) for c, a in zip(cases, answers) if int(a.split()[0]) != slot_start(*c)]
    for case, answer in bad[:4]:
        print(f"  {case}: model {answer.split()[0]}, expected {slot_start(*case)}")
    check(not bad, "S_k equals the exact floor form over random settings and indices")

    # Jitter of several seeds and widths, far along the sequence
    print("slot jitter")
    jitter_cases = []
    for seed in (1, 0xACE1, 0xFFFF, rng.randint(1, 0xFFFF)):
        cycle = jitter_cycle(seed)
        check(len(cycle) == 65535, f"jitter LFSR from seed {seed:#x} has period {len(cycle)}")
        for width in (0, 3, 8, 16):
            for k in (0, 1, 65534, 65535, 65536, rng.randrange(1 << 40)):
                jitter_cases.append((seed, width, k, cycle[k % len(cycle)] & ((1 << width) - 1)))
    answers = model_cli.run_batch([slot_words(0, 65536, 0, k, 1, width, seed) for seed, width, k, _ in jitter_cases])
    check(all(int(a.split()[1]) == j for (_, _, _, j), a in zip(jitter_cases, answers)),
          f"J_k of {len(jitter_cases)} cases equals the LFSR masked to JITTER_WIDTH")
    off = model_cli.run(slot_words(0, 65536, 0, 77, 0, 16, 0xACE1))
    check(off.split()[1] == "0", "J_k is 0 without JITTER")

    # Enable rule
    t = TIME_MASK - 1000 * 80 + 16
    rules = [
        (dict(start=(t + 5120) & TIME_MASK, period=65536), 1),
        (dict(start=(t + 5119) & TIME_MASK, period=65536), 0),
        (dict(start=(t + (1 << 39) - 1) & TIME_MASK, period=65536), 1),
        (dict(start=(t + (1 << 39)) & TIME_MASK, period=65536), 0),
        (dict(start=(t + 9999) & TIME_MASK, period=65535), 0),
        (dict(start=(t + 9999) & TIME_MASK, period=65536, jitter=1, seed=0, width=4), 0),
        (dict(start=(t + 9999) & TIME_MASK, period=65536, jitter=1, seed=5, width=16), 1),
        (dict(start=(t + 9999) & TIME_MASK, period=65536, jitter=1, seed=5, width=17), 0),
        (dict(start=(t + 9999) & TIME_MASK, period=65536, jitter=0, seed=0, width=31), 1),
    ]
    answers = model_cli.run_batch(["slot-valid t=" + str(t) + " " + model_cli.desc_words(r) for r, _ in rules])
    check(all(int(a) == want for (_, want), a in zip(rules, answers)), "enabling write accepted and refused as specified")

    return TALLY.summary()


if __name__ == "__main__":
    sys.exit(main())
