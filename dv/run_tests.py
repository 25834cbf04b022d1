#!/usr/bin/env python3
# Test target runner

import argparse
import concurrent.futures
import os
import re
import subprocess
import sys
import threading
import time

import slots

SUMMARY = re.compile(r"^(?:[\w ]+:\s*)?(\d+) passed, (\d+) failed")
MAKE_ERROR = re.compile(r"\*\*\* \[.*\] (.*)$")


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


def run_target(target, log_dir, fanout, after, finished):
    log_path = os.path.join(log_dir, target + ".log")
    for prerequisite in after.get(target, []):
        finished[prerequisite].wait()
    start = time.time()

    # A target that runs its cases in slots of their own holds none itself. One that
    # holds a slot builds with one job, so a slot stays one core.
    command = ["make", "--no-print-directory", target]
    run = slots.run
    if target in fanout:
        run = subprocess.run
    elif slots.enabled():
        command.insert(2, "JOBS=1")
    try:
        with open(log_path, "w") as log:
            proc = run(
                command,
                stdout=log,
                stderr=subprocess.STDOUT,
                stdin=subprocess.DEVNULL,
            )
    finally:
        finished[target].set()
    elapsed = time.time() - start
    passed = failed = None
    plain_fail = True
    with open(log_path, errors="replace") as log:
        for line in log:
            match = SUMMARY.match(line.strip())
            if match:
                passed, failed = int(match.group(1)), int(match.group(2))

            # Any make error other than a recipe's exit status 1 is a build or tool fault
            error = MAKE_ERROR.search(line.strip())
            if error and error.group(1).removesuffix(" (ignored)") != "Error 1":
                plain_fail = False
    return target, proc.returncode, passed, failed, plain_fail, elapsed, log_path


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--known", default="dv/known_failures.txt")
    parser.add_argument("--log-dir", default="build/logs")
    parser.add_argument("--fanout", default="", help="targets that run their cases in shared slots themselves")
    parser.add_argument("--after", action="append", default=[], metavar="TARGET:PREREQUISITE",
                        help="start TARGET once PREREQUISITE has finished")
    parser.add_argument("targets", nargs="*")
    args = parser.parse_args()

    if not args.targets:
        print("no test targets given")
        print("0 passed, 1 failed")
        return 1

    # Start each dependent target after its prerequisites, where both are in the run
    after = {}
    for pair in args.after:
        target, _, prerequisite = pair.partition(":")
        if target in args.targets and prerequisite in args.targets:
            after.setdefault(target, []).append(prerequisite)
    targets = [t for t in args.targets if t not in after] + [t for t in args.targets if t in after]
    finished = {t: threading.Event() for t in targets}
    fanout = set(args.fanout.split())

    # Run each target as its own make, in parallel; with shared slots every target
    # starts at once and waits for a slot
    os.makedirs(args.log_dir, exist_ok=True)
    known = load_known(args.known)
    workers = len(targets) if slots.enabled() else max(1, min(args.jobs, len(targets)))
    print(f"running {len(targets)} targets, " +
          (f"{os.environ.get('AL_SLOT_COUNT')} slots shared" if slots.enabled() else f"{workers} at a time"), flush=True)
    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=workers) as pool:
        futures = [pool.submit(run_target, t, args.log_dir, fanout, after, finished) for t in targets]
        for future in concurrent.futures.as_completed(futures):
            target, code, passed, failed, plain_fail, elapsed, log_path = future.result()
            ok = code == 0 and passed is not None and passed > 0 and failed == 0

            # A listed target is a known failure only when its cases ran to the summary and
            # some failed; a build fault, crash or missing summary fails, and so does a pass,
            # because the list is then out of date
            ran_to_failures = code != 0 and passed is not None and failed > 0 and plain_fail
            if target in known and ok:
                verdict = "KNOWN-PASSES"
            elif ok:
                verdict = "PASS"
            elif target in known and ran_to_failures:
                verdict = "KNOWN-FAIL"
            else:
                verdict = "FAIL"
            counts = "no summary line" if passed is None else f"{passed} passed, {failed} failed"
            print(f"{verdict:12s} {target:28s} {counts:28s} {elapsed:7.1f} s  {log_path}", flush=True)
            results.append((target, verdict))

    # Summarise; a known failure is reported but does not fail the run
    n_pass = sum(1 for _, v in results if v == "PASS")
    n_fail = sum(1 for _, v in results if v in ("FAIL", "KNOWN-PASSES"))
    n_known = sum(1 for _, v in results if v == "KNOWN-FAIL")
    for target, verdict in results:
        if verdict == "KNOWN-FAIL":
            print(f"known failure {target}: {known[target]}")
        if verdict == "KNOWN-PASSES":
            print(f"listed as a known failure but passes, remove it from {args.known}: {target}")
    print(f"known failures: {n_known}")
    print(f"{n_pass} passed, {n_fail} failed")
    return 1 if n_fail else 0


if __name__ == "__main__":
    sys.exit(main())
