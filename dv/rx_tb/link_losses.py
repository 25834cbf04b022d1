#!/usr/bin/env python3
# Lost beacons of a receiver link run

import argparse
import os
import re
import statistics
import sys

SYMBOL_UNITS = 32512
SAMPLE_UNITS = 32
SFD_SYMBOLS = 8

# Preamble symbol periods from the RMARKER to the last chip of a 20-byte beacon with 512-chip symbols,
# from the channel model's truth
DATA_SYMBOLS_512 = 296
TWO_SAMPLES = 2 * SAMPLE_UNITS
MODES = ["512 chips 62.4 MHz", "512 chips 124.8 MHz", "128 chips 62.4 MHz", "128 chips 124.8 MHz"]
EDGE_MODE = 1
BEACON_SETS = ["awgn", "edge", "long", "two_path"]

NOTE = re.compile(r"^  \[link-(\d+)\] cycle (\d+): (.*)$")
DETAIL = re.compile(
    r"^(\w+) (received|recorded), ts error (-?[\d.]+) units, acquisition (-?[\d.]+) symbols, "
    r"CFO (-?\d+) \((-?[\d.]+) turns off\), first path (\d+), peak (\d+), (\d+) corrections$")
LOSS = re.compile(r"^(\w+) beacon, (.*) at (-?[\d.]+) ppm: (\w+)(, PSDU wrong)?$")
NOISE_NOTE = re.compile(r"^noise window (\d+) ended (\w+)$")
BEACON = re.compile(
    r"^BEACON (\w+) (-?[\d.]+) (\d) (-?[\d.]+) (\w+) ([01]) (-|-?[\d.]+) (-|-?[\d.]+) (-|-?\d+) ([\d.]+) (\d+)((?: \d+)*)$")
NOISE = re.compile(r"^NOISE (\d+) (\d) (\w+) ([\d.]+)$")
OTHER = [
    re.compile(r"^link shard (\d+) of (\d+): W_ACQ 0x[0-9a-f]+, W_CIR 0x[0-9a-f]+$"),
    re.compile(r"^set (\w+)$"),
    re.compile(r"^set (\w+): \d+ in [\d.]+ s, \d+ cycles, \d+ cycles a second$"),
    re.compile(r"^SET (\w+) \d+ [\d.]+ \d+$"),
    re.compile(r"^  (\w+): \d+ done$"),
    re.compile(r"^LINK done shard \d+ seconds \d+ cycles \d+ failures \d+$"),
    re.compile(r"^link: \d+ of \d+ beacons received.*$"),
    re.compile(r"^(PASS|FAIL) link-\d+$"),
    re.compile(r"^  FAIL \[link-\d+\] cycle \d+: .*$"),
    re.compile(r"^SFD distance: \d+, \d+, \d+ and \d+ bytes of distance 1 to 4, .*$"),
    re.compile(r"^exit status \d+$"),
]


class Beacon:
    def __init__(self, shard, index, fields):
        self.shard = shard
        self.index = index
        self.set = fields[0]
        self.mode = int(fields[2])
        self.ppm = float(fields[3])
        self.status = fields[4]
        self.psdu_good = fields[5] == "1"
        self.acquisition = None if fields[6] == "-" else float(fields[6])
        self.timestamp = None if fields[7] == "-" else float(fields[7])
        self.detail = None

    @property
    def good(self):
        return self.status == "OK" and self.psdu_good

    def cause(self):
        # Place the SFD against the true one from the timestamp, a whole number of symbols off
        if self.status in ("TIMEOUT", "SFD_TIMEOUT"):
            return "lost before the SFD", None
        if self.detail is None:
            return "no record detail", None
        symbols = round(self.detail["ts"] / SYMBOL_UNITS)
        if symbols == 0:
            kind = {"PHR_ERROR": "PHR error", "CRC_ERROR": "CRC error"}.get(self.status, "PSDU wrong")
            return kind + " with the SFD right", 0
        if abs(symbols) <= SFD_SYMBOLS:
            return "SFD at a wrong symbol, " + ("early" if symbols < 0 else "late"), symbols
        if symbols < 0:
            return "false SFD in the preamble", symbols
        if self.mode > 1:
            return "false SFD after the SFD", symbols
        if symbols <= DATA_SYMBOLS_512:
            return "false SFD in the PHR or payload", symbols
        return "false SFD after the frame", symbols


def parse_log(path, shard, shards, problems, failures):
    beacons = []
    noise = []
    counts = {}
    current = None
    pending = None
    done = False
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            # Skip the line a running shard is still writing
            if not line.endswith("\n"):
                continue
            line = line.rstrip("\n")
            where = "%s:%d" % (path, number)
            note = NOTE.match(line)
            if note:
                if int(note.group(1)) != shard:
                    problems.append("%s: note of another shard: %s" % (where, line))
                text = note.group(3)
                detail = DETAIL.match(text)
                if detail:
                    pending = {
                        "status": detail.group(1), "ts": float(detail.group(3)), "acq": float(detail.group(4)),
                        "cfo": int(detail.group(5)), "residual": float(detail.group(6)),
                        "fp": int(detail.group(7)), "peak": int(detail.group(8)), "corrections": int(detail.group(9)),
                    }
                elif not LOSS.match(text) and not NOISE_NOTE.match(text):
                    problems.append("%s: unparsed note: %s" % (where, line))
                continue
            beacon = BEACON.match(line)
            if beacon:
                fields = list(beacon.groups())
                name = fields[0]
                if name != current:
                    problems.append("%s: %s beacon outside its set" % (where, name))
                k = counts.get(name, 0)
                counts[name] = k + 1
                b = Beacon(shard, shard + k * shards, fields)
                if pending is not None:
                    if pending["status"] != b.status:
                        problems.append("%s: detail status %s against %s" % (where, pending["status"], b.status))
                    b.detail = pending
                pending = None
                beacons.append(b)
                continue
            match = NOISE.match(line)
            if match:
                noise.append((shard, int(match.group(1)), int(match.group(2)), match.group(3)))
                continue
            if line.startswith("  FAIL "):
                failures.append("%s: %s" % (where, line.strip()))
            known = False
            for pattern in OTHER:
                found = pattern.match(line)
                if found:
                    known = True
                    if pattern is OTHER[1]:
                        current = found.group(1)
                    if line.startswith("LINK done"):
                        done = True
                    break
            if not known:
                problems.append("%s: unparsed line: %s" % (where, line))
    return beacons, noise, done


def spread(values):
    if not values:
        return "-"
    values = sorted(values)
    return "%g / %g / %g" % (values[0], statistics.median(values), values[-1])


def show_losses(beacons):
    lost = [b for b in beacons if not b.good]
    print("\nLost beacons (%d)" % len(lost))
    print("%-5s %-8s %5s %-20s %7s %-11s %5s %6s %8s %5s %5s %12s %7s  %s" % (
        "shard", "set", "index", "mode", "ppm", "status", "psdu", "acq", "residual", "peak", "fp",
        "ts units", "symbols", "cause"))
    for b in sorted(lost, key=lambda b: (b.set, b.mode, b.shard, b.index)):
        cause, symbols = b.cause()
        d = b.detail
        print("%-5d %-8s %5d %-20s %7.2f %-11s %5s %6s %8s %5s %5s %12s %7s  %s" % (
            b.shard, b.set, b.index, MODES[b.mode], b.ppm, b.status, "ok" if b.psdu_good else "wrong",
            "-" if b.acquisition is None else "%.1f" % b.acquisition,
            "-" if d is None else "%.4f" % d["residual"], "-" if d is None else d["peak"],
            "-" if d is None else d["fp"], "-" if d is None else "%.0f" % d["ts"],
            "-" if symbols is None else "%+d" % symbols, cause))

    print("\nCauses")
    causes = {}
    for b in lost:
        causes.setdefault(b.cause()[0], []).append(b)
    for cause in sorted(causes):
        names = ", ".join("%s %d/%d" % (b.set, b.shard, b.index) for b in causes[cause])
        print("  %-32s %3d  (%s)" % (cause, len(causes[cause]), names))


def show_separation(beacons):
    # Received and lost beacons of the weakest mode, side by side
    print("\n%s, AWGN and edge sets: received against lost after the SFD (min / median / max)" % MODES[EDGE_MODE])
    mode = [b for b in beacons if b.mode == EDGE_MODE and b.set in ("awgn", "edge")]
    groups = [
        ("received", [b for b in mode if b.good and b.detail]),
        ("lost after the SFD", [b for b in mode if not b.good and b.detail]),
    ]
    print("  %-20s %5s %-26s %-26s %-22s %-16s %-16s" % (
        "group", "count", "|residual| turns", "peak", "acquisition symbols", "first path", "corrections"))
    for name, group in groups:
        print("  %-20s %5d %-26s %-26s %-22s %-16s %-16s" % (
            name, len(group), spread([round(abs(b.detail["residual"]), 4) for b in group]),
            spread([b.detail["peak"] for b in group]), spread([b.detail["acq"] for b in group]),
            spread([b.detail["fp"] for b in group]), spread([b.detail["corrections"] for b in group])))
    received = [b for b in mode if b.good and b.detail]
    for limit in (0.004, 0.01):
        weak = [b for b in received if abs(b.detail["residual"]) > limit]
        print("  received with a residual above %.3f turns: %d of %d" % (limit, len(weak), len(received)))
    for limit in (60, 80):
        weak = [b for b in received if b.detail["peak"] < limit]
        print("  received with a peak below %d: %d of %d" % (limit, len(weak), len(received)))


def show_two_path(beacons):
    two = [b for b in beacons if b.set == "two_path"]
    timed = [b for b in two if b.status == "OK" and b.timestamp is not None]
    print("\nTwo-path set: %d beacons, %d lost, %d timestamps" % (len(two), len([b for b in two if not b.good]),
                                                              len(timed)))
    if not timed:
        return
    within = [b for b in timed if abs(b.timestamp) <= TWO_SAMPLES]
    print("  within two samples: %d of %d" % (len(within), len(timed)))
    edges = [-1e9, -640, -64, 64, 160, 320, 480, 640, 800, 1e9]
    labels = ["below -20 samples", "-20 to -2", "-2 to 2", "2 to 5", "5 to 10", "10 to 15", "15 to 20",
              "20 to 25", "above 25"]
    for m in range(len(MODES)):
        errors = [b.timestamp for b in timed if b.mode == m]
        if not errors:
            continue
        bins = [0] * len(labels)
        for e in errors:
            for k in range(len(labels)):
                if edges[k] < e <= edges[k + 1]:
                    bins[k] += 1
                    break
        print("  %-20s %4d, within two samples %4d, median %+.1f samples; by error in samples: %s" % (
            MODES[m], len(errors), len([e for e in errors if abs(e) <= TWO_SAMPLES]),
            statistics.median(errors) / SAMPLE_UNITS,
            ", ".join("%s: %d" % (labels[k], bins[k]) for k in range(len(labels)) if bins[k])))


def main():
    parser = argparse.ArgumentParser(description="Tabulate the lost beacons of a link run from its shard logs")
    parser.add_argument("folder", help="folder of the link-<shard>.log files")
    parser.add_argument("--shards", type=int, default=28)
    parser.add_argument("--partial", action="store_true",
                        help="tabulate a run still going; missing or unfinished shards still fail")
    args = parser.parse_args()

    # Read every shard's log
    problems = []
    failures = []
    beacons = []
    noise = []
    unfinished = []
    missing = []
    for shard in range(args.shards):
        path = os.path.join(args.folder, "link-%d.log" % shard)
        if not os.path.exists(path):
            missing.append(shard)
            continue
        print("reading %s" % path)
        b, n, done = parse_log(path, shard, args.shards, problems, failures)
        beacons += b
        noise += n
        if not done:
            unfinished.append(shard)
    print("%d shards read, %d missing, %d unfinished; %d beacons, %d noise windows" % (
        args.shards - len(missing), len(missing), len(unfinished), len(beacons), len(noise)))
    for failure in failures:
        print("bench failure: " + failure)
    for problem in problems:
        print("error: " + problem)
    if problems:
        return 1
    if (missing or unfinished) and not args.partial:
        print("error: shards missing %s, unfinished %s" % (missing, unfinished))
        return 1

    # Tabulate by set and mode
    print("\n%-9s %-20s %7s %5s %12s %10s %6s %10s" % ("set", "mode", "beacons", "lost", "before SFD", "after SFD",
                                                      "other", "PHR_ERROR"))
    for name in BEACON_SETS:
        for m in range(len(MODES)):
            group = [b for b in beacons if b.set == name and b.mode == m]
            if not group:
                continue
            lost = [b for b in group if not b.good]
            before = [b for b in lost if b.status in ("TIMEOUT", "SFD_TIMEOUT")]
            after = [b for b in lost if b.detail is not None]
            phr = [b for b in lost if b.status == "PHR_ERROR"]
            print("%-9s %-20s %7d %5d %12d %10d %6d %10d" % (name, MODES[m], len(group), len(lost), len(before),
                                                             len(after), len(lost) - len(before) - len(after),
                                                             len(phr)))
    other = [w for w in noise if w[3] != "TIMEOUT"]
    print("noise windows: %d, %d ended other than TIMEOUT" % (len(noise), len(other)))

    show_losses(beacons)
    show_separation(beacons)
    show_two_path(beacons)

    if failures:
        print("\n%d bench failures" % len(failures))
    if missing or unfinished:
        print("\nincomplete: shards missing %s, unfinished %s" % (missing, unfinished))
    return 1 if failures or missing or unfinished else 0


if __name__ == "__main__":
    sys.exit(main())
