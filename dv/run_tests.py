#!/usr/bin/env python3
# Test target runner

import argparse
import concurrent.futures
import os
import re
import subprocess
import sys
import time

SUMMARY = re.compile(r"^(?:[\w ]+:\s*)?(\d+) passed, (\d+) failed")


def load_known(path):
    known = {}
    if not os.path.exists(path):
        return known
    with open(path) as handle:
        for line in handle:
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            name, _, reason = line.partition(" ")
            known[name] = reason.strip()
    return known


def run_target(target, log_dir):
    log_path = os.path.join(log_dir, target + ".log")
    start = time.time()
    with open(log_path, "w") as log:
        proc = subprocess.run(
            ["make", "--no-print-directory", target],
            stdout=log,
            stderr=subprocess.STDOUT,
            stdin=subprocess.DEVNULL,
        )
    elapsed = time.time() - start
    passed = failed = None
    with open(log_path, errors="replace") as log:
        for line in log:
            match = SUMMARY.match(line.strip())
            if match:
                passed, failed = int(match.group(1)), int(match.group(2))
    return target, proc.returncode, passed, failed, elapsed, log_path


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--known", default="dv/known_failures.txt")
    parser.add_argument("--log-dir", default="build/logs")
    parser.add_argument("targets", nargs="*")
    args = parser.parse_args()

    if not args.targets:
        print("no test targets given")
        print("0 passed, 1 failed")
        return 1

    # Run each target as its own make, in parallel
    os.makedirs(args.log_dir, exist_ok=True)
    known = load_known(args.known)
    workers = max(1, min(args.jobs, len(args.targets)))
    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=workers) as pool:
        futures = [pool.submit(run_target, t, args.log_dir) for t in args.targets]
        for future in concurrent.futures.as_completed(futures):
            target, code, passed, failed, elapsed, log_path = future.result()
            ok = code == 0 and passed is not None and passed > 0 and failed == 0
            if ok:
                verdict = "PASS"
            elif target in known:
                verdict = "KNOWN-FAIL"
            else:
                verdict = "FAIL"
            counts = "no summary line" if passed is None else f"{passed} passed, {failed} failed"
            print(f"{verdict:10s} {target:28s} {counts:28s} {elapsed:7.1f} s  {log_path}", flush=True)
            results.append((target, verdict))

    # Summarise; a known failure is reported but does not fail the run
    n_pass = sum(1 for _, v in results if v == "PASS")
    n_fail = sum(1 for _, v in results if v == "FAIL")
    n_known = sum(1 for _, v in results if v == "KNOWN-FAIL")
    for target, verdict in results:
        if verdict == "KNOWN-FAIL":
            print(f"known failure {target}: {known[target]}")
    print(f"known failures: {n_known}")
    print(f"{n_pass} passed, {n_fail} failed")
    return 1 if n_fail else 0


if __name__ == "__main__":
    sys.exit(main())
