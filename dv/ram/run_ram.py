#!/usr/bin/env python3
# RAM wrapper test runs

import argparse
import os
import re
import shlex
import subprocess
import sys

SUMMARY = re.compile(r"^(\d+) passed, (\d+) failed$")
CHECKERS = 5

# Shapes of the shape bench, as depth and width, that have no macro and must stop elaboration
NO_MACRO_SHAPES = [(64, 30), (128, 20)]

# Illegal access of each expected-to-fail run and the assertion that must stop it. Such a run
# counts only with every checker passed, so that no other error can stand in for the assertion.
FAULTS = [
    ("energy:unknown_enable", "a_access_known"),
    ("energy:unknown_address", "a_access_known"),
    ("energy:unknown_write", "a_access_known"),
    ("result:unknown_address", "a_access_known"),
    ("buffer:unknown_write", "a_access_known"),
    ("flops:address_range", "a_addr_range"),
]


def simulate(command, sources, work, name, plusargs):
    log_path = os.path.join(work, name + ".log")
    try:
        with open(log_path, "w") as log:
            proc = subprocess.run(
                shlex.split(command) + [os.path.abspath(s) for s in sources] + plusargs,
                cwd=work,
                stdout=log,
                stderr=subprocess.STDOUT,
                stdin=subprocess.DEVNULL,
                timeout=600,
            )
        code = proc.returncode
    except subprocess.TimeoutExpired:
        code = None
    with open(log_path, errors="replace") as log:
        text = log.read()
    summary = None
    for line in text.splitlines():
        match = SUMMARY.match(line.strip())
        if match:
            summary = (int(match.group(1)), int(match.group(2)))
    return code, summary, text, log_path


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--sim", required=True, help="simulator command")
    parser.add_argument("--work", required=True)
    parser.add_argument("--rtl", nargs="+", required=True, help="wrapper and macro models")
    parser.add_argument("--bench", nargs="+", required=True)
    parser.add_argument("--shapes", required=True, help="bench of the shapes without a macro")
    args = parser.parse_args()
    sources = args.rtl + args.bench
    os.makedirs(args.work, exist_ok=True)
    passed = 0
    failed = 0

    # Run every checker with legal accesses only
    print("RAM wrappers: legal accesses", flush=True)
    code, summary, text, log_path = simulate(args.sim, sources, args.work, "legal", [])
    for line in text.splitlines():
        if line.startswith(("PASS:", "FAIL:")):
            print("  " + line)
    ok = code == 0 and summary == (CHECKERS, 0)
    print(f"{'PASS' if ok else 'FAIL'}: legal accesses, exit {code}, summary {summary}, log {log_path}", flush=True)
    passed, failed = (passed + 1, failed) if ok else (passed, failed + 1)

    # Run each illegal access on its own and expect its assertion to fail the run
    for fault, label in FAULTS:
        name = fault.replace(":", "-")
        code, summary, text, log_path = simulate(args.sim, sources, args.work, name, [f"+fault={fault}"])
        fired = label in text
        ok = code not in (0, None) and summary == (CHECKERS, 0) and fired
        print(
            f"{'PASS' if ok else 'FAIL'}: {fault} fails the run through {label} "
            f"(exit {code}, assertion {'seen' if fired else 'not seen'}, summary {summary})",
            flush=True,
        )
        passed, failed = (passed + 1, failed) if ok else (passed, failed + 1)

    # Elaborate the shapes without a macro and expect the wrapper to refuse each one
    code, _, text, log_path = simulate(args.sim, args.rtl + [args.shapes], args.work, "shapes", [])
    for depth, width in NO_MACRO_SHAPES:
        refused = f"{depth} x {width}" in text
        ok = code not in (0, None) and refused
        print(
            f"{'PASS' if ok else 'FAIL'}: {depth} x {width} has no macro and is refused "
            f"(exit {code}, {'refused' if refused else 'no refusal seen'}, log {log_path})",
            flush=True,
        )
        passed, failed = (passed + 1, failed) if ok else (passed, failed + 1)

    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
