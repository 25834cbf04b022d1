#!/usr/bin/env python3
# Mutant runner
#
# Applies each enabled row of the table to its own copy of the tree and runs
# the row's test there. Each test that the rows name also runs once on an
# unchanged copy, beside the rows. A mutant is killed only when its test runs and
# fails, a cycle watchdog included, and the same test passed on the unchanged
# copy. A test that stops before its summary kills only when the bench had
# started, shown by a case heading or a line stamped with a cycle, and then
# reported a failure. A build error or a wall-clock time-out of the mutated copy
# is no kill.
# A row whose test does not pass on the unchanged copy is undecided.

import argparse
import concurrent.futures
import os
import re
import shlex
import shutil
import signal
import subprocess
import sys
import time

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))
import slots  # noqa: E402

SUMMARY = re.compile(r"^(?:[\w ]+:\s*)?(\d+) passed, (\d+) failed")

# Signs that the bench started, and that it then failed before it could print its summary
STARTED = re.compile(r"^test \S|\bcycle \d+|\d+ cycles|Assertion failed in |Verilog \$stop")
RUN_FAILURE = re.compile(r"Assertion failed|Verilog \$stop|\bFAIL\b|watchdog|mismatch")
BUILD_FAILURE = re.compile(r"%Error: Exiting due to|\berror: |Error 1 \(ignored\)|No rule to make target")


def load_table(path):
    rows = []
    with open(path) as handle:
        for line in handle:
            if not line.strip() or line.startswith("#"):
                continue
            fields = line.rstrip("\n").split("\t")
            fields += [""] * (11 - len(fields))
            keys = ["id", "unit", "file", "line", "class", "operator", "old", "new", "test", "in_ci", "waiver"]
            rows.append(dict(zip(keys, fields)))
    return rows


def make_copy(root, dest):
    # Copy the source files, new ones included, and leave the ignored build folders,
    # so no earlier build is reused
    files = subprocess.run(
        ["git", "ls-files", "--cached", "--others", "--exclude-standard"],
        cwd=root,
        capture_output=True,
        text=True,
        check=True,
    ).stdout.split("\n")
    if os.path.exists(dest):
        shutil.rmtree(dest)
    for name in filter(None, files):
        source = os.path.join(root, name)
        if not os.path.isfile(source):
            continue
        target = os.path.join(dest, name)
        os.makedirs(os.path.dirname(target), exist_ok=True)
        shutil.copy2(source, target)


def apply_fault(dest, row):
    path = os.path.join(dest, row["file"])
    with open(path) as handle:
        lines = handle.read().split("\n")
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        return False
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"]
    with open(path, "w") as handle:
        handle.write("\n".join(lines))
    return True


# Process ids of a process and all its descendants
def process_tree(root):
    children = {}
    for entry in os.listdir("/proc"):
        if not entry.isdigit():
            continue
        try:
            with open(f"/proc/{entry}/stat") as handle:
                parent = int(handle.read().rsplit(")", 1)[1].split()[1])
        except (OSError, IndexError, ValueError):
            continue
        children.setdefault(parent, []).append(int(entry))
    tree, todo = [], [root]
    while todo:
        pid = todo.pop()
        tree.append(pid)
        todo += children.get(pid, [])
    return tree


def signal_all(pids, number):
    for pid in pids:
        try:
            os.kill(pid, number)
        except ProcessLookupError:
            pass


# Run a command and end it with all its descendants at the time-out, so that no bench or
# solver goes on loading the machine after its run has been judged. The tree is stopped
# before it is killed, because a solver may run in a session of its own and a killed
# parent would leave it behind.
def run_limited(command, timeout, **kwargs):
    proc = subprocess.Popen(command, start_new_session=True, **kwargs)
    try:
        return proc.wait(timeout=timeout)
    except subprocess.TimeoutExpired:
        signal_all(process_tree(proc.pid), signal.SIGSTOP)
        signal_all(process_tree(proc.pid), signal.SIGKILL)
        proc.wait()
        raise


# Compile through ccache where it is installed, so the copies share the objects that
# no fault changes. Paths under the work folder are hashed as relative ones.
def cache_settings(work):
    env = dict(os.environ)
    if not shutil.which("ccache"):
        return [], env
    env.setdefault("CCACHE_DIR", os.path.join(work, "ccache"))
    env["CCACHE_BASEDIR"] = work
    return ["CXX=ccache g++"], env


# The test field is a make command line: a target, perhaps with variable settings.
# The time returned is that of the make run alone, not of the wait for a slot.
def run_make(dest, work, name, test, timeout, poll=1.0):
    log_path = os.path.join(work, name + ".log")
    cache_args, env = cache_settings(work)
    command = ["make", "--no-print-directory", f"JOBS={1 if slots.enabled() else 2}"] + cache_args + shlex.split(test)
    slot = slots.acquire(poll)
    start = time.time()
    try:
        with open(log_path, "w") as log:
            returncode = run_limited(
                command,
                timeout,
                cwd=dest,
                env=slots.child_env(env) if slot else env,
                stdout=log,
                stderr=subprocess.STDOUT,
                stdin=subprocess.DEVNULL,
            )
    except subprocess.TimeoutExpired:
        return "TIMEOUT", "", log_path, time.time() - start
    finally:
        if slot:
            slot.close()
    outcome, detail = judge_log(log_path, returncode)
    return outcome, detail, log_path, time.time() - start


# Sort a finished run into PASSED, FAILED, BUILD-ERROR, NO-SUMMARY or NO-CASES
def judge_log(log_path, returncode):
    passed = failed = None
    started = False
    ran_and_failed = False
    build_failed = False
    with open(log_path, errors="replace") as log:
        for line in log:
            if BUILD_FAILURE.search(line) and not started:
                build_failed = True
            match = SUMMARY.match(line.strip())
            if match:
                passed, failed = int(match.group(1)), int(match.group(2))
            started = started or bool(STARTED.search(line))
            if started and RUN_FAILURE.search(line):
                ran_and_failed = True
    if failed is None:
        if returncode and ran_and_failed and not build_failed:
            return "FAILED", f"stopped before its summary with status {returncode}"
        if returncode and not started:
            return "BUILD-ERROR", f"exited with status {returncode} before running"
        if returncode:
            return "NO-SUMMARY", f"stopped before its summary with status {returncode} and reported no failure"
        return "NO-SUMMARY", "printed no summary"
    if failed > 0:
        return "FAILED", f"failed {failed} of {passed + failed} cases"
    if returncode != 0:
        return "FAILED", f"exited with status {returncode} after its summary"
    if passed == 0:
        return "NO-CASES", "ran no cases"
    return "PASSED", ""


# Run one test on an unchanged copy
def run_clean(root, work, test, timeout):
    name = "clean-" + re.sub(r"[^\w.-]+", "_", test)
    dest = os.path.join(work, name)
    make_copy(root, dest)
    outcome, detail, log_path, elapsed = run_make(dest, work, name, test, timeout, poll=0.5)
    reasons = {
        "PASSED": "",
        "FAILED": detail,
        "TIMEOUT": f"timed out after {timeout} s",
        "BUILD-ERROR": f"did not build ({detail})",
        "NO-SUMMARY": detail,
        "NO-CASES": detail,
    }
    return test, outcome, reasons[outcome], elapsed, log_path


def run_proof(root, build, work, row, timeout):
    # Rerun the equivalence proof that the table names for a survivor
    target = row["waiver"].split("proved by make ", 1)[1].split()[0]
    log_path = os.path.join(work, row["id"] + "-proof.log")
    slot = slots.acquire()
    try:
        with open(log_path, "w") as log:
            returncode = run_limited(
                ["make", "--no-print-directory", "EQUIV_JOBS=2", f"BUILD={build}", target],
                timeout,
                cwd=root,
                env=slots.child_env() if slot else None,
                stdout=log,
                stderr=subprocess.STDOUT,
                stdin=subprocess.DEVNULL,
            )
    except subprocess.TimeoutExpired:
        return "PROOF-TIMEOUT", log_path
    finally:
        if slot:
            slot.close()
    return ("EQUIVALENT" if returncode == 0 else "PROOF-FAILED"), log_path


def needs_proof(row):
    return row["waiver"].startswith("proved by make ")


def run_row(root, build, work, row, timeout, proof_timeout):
    row, verdict, log_path = run_test_row(root, work, row, timeout)
    if verdict == "SURVIVED" and needs_proof(row):
        verdict, log_path = run_proof(root, build, work, row, proof_timeout)
    return row, verdict, log_path


def run_test_row(root, work, row, timeout):
    dest = os.path.join(work, row["id"])
    make_copy(root, dest)
    if not apply_fault(dest, row):
        return row, "LINE-GONE", ""
    poll = 0.2 if needs_proof(row) else 1.0
    outcome, _, log_path, _ = run_make(dest, work, row["id"], row["test"], timeout, poll=poll)
    verdicts = {
        "PASSED": "SURVIVED",
        "FAILED": "KILLED",
        "TIMEOUT": "SURVIVED-TIMEOUT",
        "BUILD-ERROR": "BUILD-ERROR",
        "NO-SUMMARY": "NO-SUMMARY",
        "NO-CASES": "NO-CASES",
    }
    return row, verdicts[outcome], log_path


# A row is decided only once its test has passed on the unchanged design
def report_row(row, verdict, clean_reason):
    if clean_reason:
        print(f"{row['id']}  {row['file']}:{row['line']:5s} {row['test']:14s} UNDECIDED, "
              f"on the unchanged design the test {clean_reason} (mutated copy {verdict})", flush=True)
        return row, "UNDECIDED", False
    waived = verdict == "SURVIVED" and row["waiver"] and not needs_proof(row)
    shown = verdict + (" (waived)" if waived else "")
    print(f"{row['id']}  {row['file']}:{row['line']:5s} {row['test']:14s} {shown}", flush=True)
    return row, verdict, bool(waived)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--timeout", type=int, default=3600, help="wall-clock limit of a test run, in seconds")

    # Each proof stops itself at its own limit and reports the time-out, so this one only
    # ends a proof whose own limit failed
    parser.add_argument("--proof-timeout", type=int, default=5400, help="wall-clock limit of a proof, in seconds")
    parser.add_argument("--all", action="store_true", help="run every row, not only those enabled for CI")
    parser.add_argument("--only", default="", help="comma-separated row ids")
    parser.add_argument("--build", default="build", help="build folder of the tree, for the proofs and the copies")
    args = parser.parse_args()

    root = os.getcwd()
    build = os.path.abspath(args.build)
    work = os.path.join(build, "mutants")
    os.makedirs(work, exist_ok=True)
    rows = load_table(args.table)
    if args.only:
        chosen = set(filter(None, args.only.split(",")))
        unknown = sorted(chosen - {r["id"] for r in rows})
        if unknown:
            print("no such mutant rows: " + ", ".join(unknown))
            print("0 passed, 1 failed")
            return 1
        rows = [r for r in rows if r["id"] in chosen]
    elif not args.all:
        rows = [r for r in rows if r["in_ci"] == "yes"]
    if not rows:
        print("no mutant rows to run")
        print("0 passed, 1 failed")
        return 1

    # Run the rows and the clean runs side by side, two make jobs each; with shared
    # slots every run waits for a slot of its own and builds with one job. Start the
    # rows that end in a proof first, because their proofs are the longest runs, then
    # the clean runs, then the other rows.
    tests = sorted({row["test"] for row in rows})
    workers = len(rows) + len(tests) if slots.enabled() else max(1, args.jobs // 2)
    print(f"running {len(rows)} mutants and {len(tests)} tests on the unchanged design, " +
          (f"{os.environ.get('AL_SLOT_COUNT')} slots shared" if slots.enabled() else f"{workers} at a time"), flush=True)
    clean = {}
    clean_time = 0.0
    waiting = {test: [] for test in tests}
    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=workers) as pool:
        proof_rows = [row for row in rows if needs_proof(row)]
        other_rows = [row for row in rows if not needs_proof(row)]
        futures = [pool.submit(run_row, root, build, work, row, args.timeout, args.proof_timeout)
                   for row in proof_rows]
        futures += [pool.submit(run_clean, root, work, test, args.timeout) for test in tests]
        futures += [pool.submit(run_row, root, build, work, row, args.timeout, args.proof_timeout)
                    for row in other_rows]
        for future in concurrent.futures.as_completed(futures):
            result = future.result()
            if isinstance(result[0], str):
                test, outcome, reason, elapsed, log_path = result
                clean[test] = reason if outcome != "PASSED" else ""
                clean_time += elapsed
                shown = "passed" if outcome == "PASSED" else "FAILED, " + reason
                print(f"unchanged design  {test:14s} {shown} in {elapsed:.0f} s", flush=True)
                finished = waiting.pop(test)
            else:
                finished = [result]
                if result[0]["test"] in waiting:
                    waiting[result[0]["test"]].append(result)
                    finished = []
            for row, verdict, log_path in finished:
                results.append(report_row(row, verdict, clean[row["test"]]))

    # Count kills; a waived survivor passes, anything else fails
    killed = sum(1 for _, v, _ in results if v == "KILLED")
    proved = sum(1 for _, v, _ in results if v == "EQUIVALENT")
    waived = sum(1 for _, v, w in results if w)
    undecided = sum(1 for _, v, _ in results if v == "UNDECIDED")
    failed = len(results) - killed - proved - waived - undecided
    broken = sorted(test for test, reason in clean.items() if reason)
    print(f"killed {killed}, proved equivalent {proved}, waived {waived}, undecided {undecided}, other {failed}")
    print(f"{len(tests)} tests on the unchanged design ran for {clean_time:.0f} s in all")
    if broken:
        print("tests that do not pass on the unchanged design: " + ", ".join(broken))
    print(f"{killed + proved + waived} passed, {failed + undecided} failed")
    return 1 if failed or undecided or broken else 0


if __name__ == "__main__":
    sys.exit(main())
