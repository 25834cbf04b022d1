#!/usr/bin/env python3
# Mutant equivalence proof
#
# Copies rtl/ twice, applies one row of the mutant table to the second copy
# with the mutant runner's own function, and runs eqy with the row's config.
# Only a completed eqy PASS counts; a failure, error or time-out does not.

import argparse
import importlib.util
import os
import shutil
import signal
import subprocess
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.abspath(os.path.join(HERE, "..", "..", ".."))


def load_runner():
    # Table reader and fault writer of the mutant runner
    spec = importlib.util.spec_from_file_location("run_mutants", os.path.join(ROOT, "dv", "mutants", "run_mutants.py"))
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("id", help="mutant row whose config is proved")
    parser.add_argument("--fault", default="", help="apply this row instead, as a control run")
    parser.add_argument("--table", default=os.path.join(ROOT, "dv", "mutants", "mutants.tsv"))
    parser.add_argument("--build", default=os.path.join(ROOT, "build", "eqy"))
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--timeout", type=int, default=2400)
    args = parser.parse_args()

    runner = load_runner()
    rows = {row["id"]: row for row in runner.load_table(args.table)}
    fault_id = args.fault or args.id
    if fault_id not in rows:
        print(f"equiv: no row {fault_id} in the table")
        return 1
    row = rows[fault_id]
    config = os.path.join(HERE, args.id, args.id + ".eqy")

    # Fresh gold and gate copies
    work = os.path.join(args.build, args.id if not args.fault else f"{args.id}-{fault_id}")
    if os.path.exists(work):
        shutil.rmtree(work)
    gold = os.path.join(work, "gold")
    gate = os.path.join(work, "gate")
    shutil.copytree(os.path.join(ROOT, "rtl"), os.path.join(gold, "rtl"))
    shutil.copytree(os.path.join(ROOT, "rtl"), os.path.join(gate, "rtl"))
    if not runner.apply_fault(gate, row):
        print(f"equiv: {fault_id} old text not found at {row['file']}:{row['line']}")
        return 1
    print(f"equiv: {fault_id} applied to {row['file']}:{row['line']}: {row['new'].strip()}")

    # Config with the copies' paths filled in
    with open(config) as handle:
        text = handle.read()
    text = text.replace("@GOLD@", gold).replace("@GATE@", gate).replace("@HERE@", os.path.join(HERE, args.id))
    local = os.path.join(work, args.id + ".eqy")
    with open(local, "w") as handle:
        handle.write(text)

    # Run eqy in its own process group and keep its log
    log_path = os.path.join(work, "eqy.log")
    with open(log_path, "w") as log:
        proc = subprocess.Popen(
            ["eqy", "-f", "-j", str(args.jobs), "-d", os.path.join(work, "run"), local],
            cwd=work, stdout=log, stderr=subprocess.STDOUT, stdin=subprocess.DEVNULL, start_new_session=True,
        )
        try:
            returncode = proc.wait(timeout=args.timeout)
        except subprocess.TimeoutExpired:
            os.killpg(proc.pid, signal.SIGTERM)
            proc.wait()
            print(f"equiv: {args.id} UNDECIDED, eqy timed out after {args.timeout} s")
            return 1

    # Report the partitions not proved and the final line
    done = ""
    with open(log_path, errors="replace") as log:
        for line in log:
            text = line.rstrip()
            if "Failed to prove" in text or "Warning" in text or "ERROR" in text:
                print(text)
            if "DONE (" in text:
                done = text
    print(done or f"equiv: no final eqy line, see {log_path}")
    passed = returncode == 0 and "DONE (PASS" in done
    print(f"equiv: {args.id}{' with ' + fault_id if args.fault else ''} {'PROVED' if passed else 'NOT PROVED'}")
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
