#!/usr/bin/env python3
# Line and branch coverage report

import argparse
import fnmatch
import glob
import os
import re
import subprocess
import sys

TARGET = 90.0


class Point:
    def __init__(self, path, line, span, kind, comment, count):
        self.path = path
        self.line = line
        self.span = span
        self.kind = kind
        self.comment = comment
        self.count = count


class Exclusion:
    def __init__(self, number, pattern, where, reason):
        self.number = number
        self.pattern = pattern
        self.where = where
        self.reason = reason
        self.points = 0


# Spans read like 102-103,108
def parse_span(text, line):
    span = {line}
    for part in (text or "").split(","):
        if part:
            first, _, last = part.partition("-")
            span |= set(range(int(first), int(last or first) + 1))
    return span


# Read one coverage file written by Verilator or verilator_coverage
def read_points(path, errors):
    points = {}
    with open(path, errors="replace") as handle:
        for number, text in enumerate(handle, 1):
            text = text.rstrip("\n")
            if not text or text.startswith("#"):
                continue
            match = re.match(r"^C '(.*)' (\d+)$", text)
            if not match:
                errors.append(f"{path}:{number}: unparsed line")
                continue
            fields = {}
            for item in match.group(1).split("\x01"):
                if item:
                    key, _, value = item.partition("\x02")
                    fields[key] = value
            try:
                line = int(fields["l"])
                span = parse_span(fields.get("S"), line)
                kind = fields.get("t") or fields["page"].split("/")[0][2:]
            except (KeyError, ValueError):
                errors.append(f"{path}:{number}: cannot read the point")
                continue
            key = (fields.get("f", ""), line, fields.get("n", ""), kind, fields.get("o", ""))
            if key in points:
                points[key].count += int(match.group(2))
            else:
                points[key] = Point(key[0], line, span, kind, key[4], int(match.group(2)))
    return points


# Parse the exclusion list: file pattern, lines, reason
def read_exclusions(path, errors):
    exclusions = []
    if not os.path.exists(path):
        errors.append(f"{path}: missing")
        return exclusions
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            parts = text.split(None, 1)
            if len(parts) < 2:
                errors.append(f"{path}:{number}: no lines or reason")
                continue
            pattern, rest = parts
            if rest.startswith("/"):
                match = re.match(r"^(/(?:[^/\\]|\\.)*/(?:\.\./(?:[^/\\]|\\.)*/)?)\s+(.*)$", rest)
            else:
                match = re.match(r"^(\d+(?:-\d+)?)\s+(.*)$", rest)
            if not match or not match.group(2).strip():
                errors.append(f"{path}:{number}: cannot read '{text}'")
                continue
            exclusions.append(Exclusion(number, pattern, match.group(1), match.group(2).strip()))
    return exclusions


def excluded_lines(exclusion, source):
    where = exclusion.where
    if not where.startswith("/"):
        first, _, last = where.partition("-")
        return set(range(int(first), int(last or first) + 1))
    parts = re.findall(r"/((?:[^/\\]|\\.)*)/", where)
    start = re.compile(parts[0])
    if len(parts) == 1:
        return {n for n, text in enumerate(source, 1) if start.search(text)}
    end = re.compile(parts[1])
    lines = set()
    inside = False
    for n, text in enumerate(source, 1):
        if inside:
            lines.add(n)
            inside = not end.search(text)
        elif start.search(text):
            inside = True
            lines.add(n)
    return lines


# Branch arms: both arms of an if and of a ?:, and every case item
def is_arm(point):
    return point.kind == "branch" or (point.kind == "line" and point.comment == "case")


def line_counts(points):
    # A line takes the counts of the points that start on it, else of the innermost block around it
    counts = {}
    starts = {}
    for p in points:
        starts.setdefault(p.line, []).append(p.count)
    for p in sorted(points, key=lambda q: len(q.span), reverse=True):
        for n in p.span:
            if n not in starts:
                counts[n] = p.count
    for n, values in starts.items():
        counts[n] = max(values)
    return counts


# Points that the coverage builds declare, so a point no run wrote still counts as missed
INSERT = re.compile(r'vlCoverInsert\([^,]+,[^,]+,[^,]+, "([^"]*)", (\d+), (\d+), "[^"]*", "([^"]*)", "([^"]*)", "([^"]*)"')


def declared_points(folders):
    points = {}
    paths = [p for folder in folders for p in glob.glob(os.path.join(folder, "**", "*.cpp"), recursive=True)]
    for path in paths:
        with open(path, errors="replace") as handle:
            text = handle.read()
        for match in INSERT.finditer(text):
            source, line, column, page, comment, span = match.groups()
            kind = page.split("/")[0][2:]
            key = (source, int(line), column, kind, comment)
            if key not in points:
                points[key] = Point(source, int(line), parse_span(span, int(line)), kind, comment, 0)
    return points


# Sources that any coverage build read, from Verilator's dependency files
def built_sources(folders):
    sources = set()
    paths = [p for folder in folders for p in glob.glob(os.path.join(folder, "**", "*__ver.d"), recursive=True)]
    for path in paths:
        with open(path, errors="replace") as handle:
            for token in handle.read().replace("\\\n", " ").split():
                if token.endswith((".sv", ".v")):
                    sources.add(os.path.relpath(os.path.abspath(token)))
    return sources


# Verdict of each target in the test runner's log
def test_verdicts(path):
    verdicts = {}
    if not path or not os.path.exists(path):
        return verdicts
    with open(path, errors="replace") as handle:
        for text in handle:
            match = re.match(r"^(PASS|KNOWN-FAIL|KNOWN-PASSES|FAIL)\s+(\S+)", text)
            if match:
                verdicts[match.group(2)] = match.group(1)
    return verdicts


def ranges(numbers):
    out = []
    for n in sorted(numbers):
        if out and n == out[-1][1] + 1:
            out[-1][1] = n
        else:
            out.append([n, n])
    return ", ".join(str(a) if a == b else f"{a}-{b}" for a, b in out)


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def figure(hit, total):
    return f"{hit}/{total} {percent(hit, total):5.1f}%" if total else "-"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--data", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--filelist", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--benches", default="")
    parser.add_argument("--tests-status", default=None, help="exit status of the make that ran the tests")
    parser.add_argument("--tests", default="")
    parser.add_argument("--tests-log", default="")
    parser.add_argument("--builds", default="")
    parser.add_argument("--prefix", default="rtl/")
    parser.add_argument("--title", default="")
    args = parser.parse_args()
    builds = args.builds.split() or [args.out]
    os.makedirs(args.out, exist_ok=True)

    checks = []
    errors = []

    def check(name, ok, detail=""):
        checks.append(ok)
        print(f"{'PASS' if ok else 'FAIL'} {name}{': ' + detail if detail else ''}", flush=True)

    if args.title:
        print(f"coverage of {args.title}", flush=True)

    # Judge the run by its exit status, and each test by its verdict in the runner's log
    if args.tests_status is None:
        check("coverage test run", False, "no exit status given")
    else:
        check("coverage test run", args.tests_status == "0", f"exit status {args.tests_status or 'missing'}")
    verdicts = test_verdicts(args.tests_log)
    for target in args.tests.split():
        verdict = verdicts.get(target, "no result")
        check(f"coverage test {target}", verdict in ("PASS", "KNOWN-FAIL"), verdict)

    # Find the data of every bench, and take no other bench's
    files = sorted(glob.glob(os.path.join(args.data, "*.dat")))
    if args.benches.split():
        mine = []
        for bench in args.benches.split():
            found = [f for f in files if os.path.basename(f).startswith(bench + "-")]
            check(f"data from bench {bench}", bool(found), f"{len(found)} files")
            mine += found
        files = sorted(set(mine))
    if not files:
        check("coverage data", False, f"nothing in {args.data}")
        print(f"{sum(checks)} passed, {len(checks) - sum(checks)} failed")
        return 1

    # Merge with verilator_coverage, and annotate the sources for reading
    merged = os.path.join(args.out, "merged.dat")
    print(f"merging {len(files)} coverage files into {merged}", flush=True)
    run = subprocess.run(["verilator_coverage", "--write", merged] + files, capture_output=True, text=True)
    if run.returncode != 0 or not os.path.exists(merged):
        print(run.stdout + run.stderr)
        check("verilator_coverage merge", False)
        print(f"{sum(checks)} passed, {len(checks) - sum(checks)} failed")
        return 1
    annotated = os.path.join(args.out, "annotated")
    run = subprocess.run(["verilator_coverage", "--annotate", annotated, "--annotate-all", merged],
                         capture_output=True, text=True)
    if run.returncode != 0:
        print(run.stdout + run.stderr)
    check("verilator_coverage annotate", run.returncode == 0, f"exit status {run.returncode}")

    points = read_points(merged, errors)
    declared = declared_points(builds)
    print(f"{len(points)} points in the data, {len(declared)} declared by the builds", flush=True)
    for key, point in declared.items():
        points.setdefault(key, point)
    exclusions = read_exclusions(args.exclusions, errors)
    with open(args.filelist) as handle:
        rtl_files = [line.strip() for line in handle if line.strip().startswith(args.prefix)]
    check(f"RTL files under {args.prefix} in {args.filelist}", bool(rtl_files), f"{len(rtl_files)} files")

    # Names of the files that hold points in any build, to tell a file without statements from one
    # whose points were recorded under another path
    named = {os.path.basename(p.path) for p in points.values() if p.kind in ("line", "branch")}

    # Drop the excluded points of every RTL file
    by_file = {path: [] for path in rtl_files}
    for p in points.values():
        if p.path in by_file and p.kind in ("line", "branch"):
            by_file[p.path].append(p)
    excluded = {path: 0 for path in rtl_files}
    for path in rtl_files:
        if not os.path.exists(path):
            errors.append(f"{path}: listed but missing")
            continue
        with open(path, errors="replace") as handle:
            source = handle.read().split("\n")
        drop = set()
        for exclusion in exclusions:
            if fnmatch.fnmatch(path, exclusion.pattern):
                lines = excluded_lines(exclusion, source)
                hits = [p for p in by_file[path] if p.line in lines]
                exclusion.points += len(hits)
                drop |= lines
        kept = [p for p in by_file[path] if p.line not in drop]
        excluded[path] = len(by_file[path]) - len(kept)
        by_file[path] = kept

    # Count lines and branch arms
    print()
    print(f"{'file':36s} {'lines':>16s} {'branches':>16s} {'excluded':>9s}")
    total = [0, 0, 0, 0]
    uncovered = {}
    missing = []
    astray = []
    built = built_sources(builds)
    for path in rtl_files:
        kept = by_file[path]
        if not kept:
            if excluded[path]:
                print(f"{path:36s} {'all excluded':>16s} {'':16s} {excluded[path]:9d}")
            elif os.path.basename(path) in named:
                astray.append(path)
                print(f"{path:36s} {'points elsewhere':>16s}")
            elif path in built:
                print(f"{path:36s} {'no statements':>16s}")
            else:
                missing.append(path)
                print(f"{path:36s} {'not built':>16s}")
            continue
        counts = line_counts(kept)
        line_hit = sum(1 for c in counts.values() if c > 0)
        arms = [p for p in kept if is_arm(p)]
        arm_hit = sum(1 for p in arms if p.count > 0)
        total = [total[0] + line_hit, total[1] + len(counts), total[2] + arm_hit, total[3] + len(arms)]
        print(f"{path:36s} {figure(line_hit, len(counts)):>16s} {figure(arm_hit, len(arms)):>16s} {excluded[path]:9d}")
        cold = {n for n, c in counts.items() if c == 0}
        cold_arms = [p for p in arms if p.count == 0]
        if cold or cold_arms:
            uncovered[path] = (cold, cold_arms)
    line_total = percent(total[0], total[1])
    branch_total = percent(total[2], total[3])
    print(f"{'total':36s} {figure(total[0], total[1]):>16s} {figure(total[2], total[3]):>16s} {sum(excluded.values()):9d}")

    # List the exclusions with the points each one takes
    print()
    print(f"exclusions from {args.exclusions}")
    for exclusion in exclusions:
        print(f"  line {exclusion.number}: {exclusion.pattern} {exclusion.where}, {exclusion.points} points")

    # List what no test reached
    report = os.path.join(args.out, "uncovered.txt")
    with open(report, "w") as handle:
        for path, (cold, cold_arms) in uncovered.items():
            handle.write(f"{path}\n")
            if cold:
                handle.write(f"  lines: {ranges(cold)}\n")
            for p in sorted(cold_arms, key=lambda q: q.line):
                handle.write(f"  branch {p.line}: {p.comment}\n")
    print()
    print(f"uncovered lines and branch arms, also in {report}")
    for path, (cold, cold_arms) in uncovered.items():
        arms_text = ", ".join(f"{p.line} {p.comment}" for p in sorted(cold_arms, key=lambda q: q.line))
        print(f"  {path}: lines {ranges(cold) or '-'}; arms {arms_text or '-'}")
    print()

    # Judge
    for message in errors:
        print(message)
    check("coverage files and exclusions read", not errors, f"{len(errors)} errors" if errors else "")
    for exclusion in exclusions:
        if exclusion.points == 0:
            check(f"exclusion on line {exclusion.number}", False, "matches no coverage point")
    check("every RTL file in a coverage build", not missing, " ".join(missing))
    check("every RTL file's points under its own path", not astray, " ".join(astray))
    check("line points counted", total[1] > 0, f"{total[1]} lines")
    check("branch arms counted", total[3] > 0, f"{total[3]} arms")
    check(f"line coverage at least {TARGET:.0f}%", line_total >= TARGET, f"{line_total:.1f}%")
    check(f"branch coverage at least {TARGET:.0f}%", branch_total >= TARGET, f"{branch_total:.1f}%")
    passed = sum(checks)
    print(f"{passed} passed, {len(checks) - passed} failed")
    return 0 if passed == len(checks) else 1


if __name__ == "__main__":
    sys.exit(main())
