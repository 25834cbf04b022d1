#!/usr/bin/env python3
# Mutant line draw
#
# Draws RTL lines with shuf from a fixed random source and gives each one a
# fault from a fixed list of operators. New rows are appended to the table and
# never replace old ones, so run it only to extend the table.

import argparse
import hashlib
import os
import re
import subprocess
import sys

# Unit of each RTL file under rtl/ and the test that must catch its faults
UNITS = {
    "al_ram_sp.sv": ("ram", "test-ram"),
    "al_ahb_slave.sv": ("host", "test-host"),
    "al_regfile.sv": ("host", "test-host"),
    "al_desc_queue.sv": ("host", "test-host"),
    "al_txbuf.sv": ("host", "test-host"),
    "al_status_fifo.sv": ("host", "test-host"),
    "al_host_port.sv": ("host", "test-host"),
    "al_timebase.sv": ("sched", "test-sched"),
    "al_scheduler.sv": ("sched", "test-sched"),
    "al_afe_seq.sv": ("sched", "test-sched"),
    "al_frame_ctrl.sv": ("fctrl", "test-fctrl"),
    "al_preamble_gen.sv": ("preamble", "test-preamble"),
    "al_gearbox.sv": ("gearbox", "test-gearbox"),
    "al_pulse_shaper.sv": ("shaper", "test-shaper"),
    "al_rs_enc.sv": ("rs", "test-rs"),
    "al_frame_builder.sv": ("coding", "test-coding"),
    "al_conv_enc.sv": ("coding", "test-coding"),
    "al_bpm_mapper.sv": ("coding", "test-coding"),
    "al_aes128.sv": ("sts", "test-sts"),
    "al_sts_gen.sv": ("sts", "test-sts"),
    "al_slot_seq.sv": ("slot", "test-slot"),
    "al_slot_timer.sv": ("slot", "test-slot"),
    "al_test_modes.sv": ("tmodes", "test-top-modes"),
    "al_poll_latch.sv": ("response", "test-top-response"),
    "rx/al_rx_viterbi.sv": ("rx-viterbi", "test-rx-viterbi"),
    "rx/al_rx_viterbi_trellis.sv": ("rx-viterbi", "test-rx-viterbi"),
    "rx/al_rx_rs_dec.sv": ("rx-rs", "test-rx-rs"),
    "rx/al_rx_rs_bm.sv": ("rx-rs", "test-rx-rs"),
    "rx/al_rx_rs_chien.sv": ("rx-rs", "test-rx-rs"),
    "rx/al_rx_search.sv": ("rx-search", "test-rx-search"),
    "rx/al_rx_search_stage.sv": ("rx-search", "test-rx-search"),
    "rx/al_rx_search_wht.sv": ("rx-search", "test-rx-search"),
    "rx/al_rx_acq.sv": ("rx-search", "test-rx-search"),
    "rx/al_rx_corr_bank.sv": ("rx-bank", "test-rx-bank"),
    "rx/al_rx_corr_bank_burst.sv": ("rx-bank", "test-rx-bank"),
    "rx/al_rx_corr_bank_preamble.sv": ("rx-bank", "test-rx-bank"),
    "rx/al_rx_corr_bank_samples.sv": ("rx-bank", "test-rx-bank"),
    "rx/al_rx_corr_bank_taps.sv": ("rx-bank", "test-rx-bank"),
    "rx/al_rx_regfile.sv": ("rx-host", "test-rx-host"),
    "rx/al_rx_records.sv": ("rx-host", "test-rx-host"),
    "rx/al_rx_buf.sv": ("rx-host", "test-rx-host"),
    "rx/al_rx_ctrl.sv": ("rx-host", "test-rx-host"),
    "rx/al_rx_front.sv": ("rx-host", "test-rx-host"),
    "rx/al_rx_host.sv": ("rx-host", "test-rx-host"),
    "rx/al_rx_deframe.sv": ("rx-decode", "test-rx-decode"),
    "rx/al_rx_decode.sv": ("rx-decode", "test-rx-decode"),
    "rx/al_rx_demod.sv": ("rx-demod", "test-rx-demod"),
    "rx/al_rx_demod_bursts.sv": ("rx-demod", "test-rx-demod"),
    "rx/al_rx_demod_mac.sv": ("rx-demod", "test-rx-demod"),
    "rx/al_rx_demod_post.sv": ("rx-demod", "test-rx-demod"),
    "rx/al_rx_demod_rake.sv": ("rx-demod", "test-rx-demod"),
    "rx/al_rx_chest.sv": ("rx-sync", "test-rx-sync"),
    "rx/al_rx_chest_cfo.sv": ("rx-sync", "test-rx-sync"),
    "rx/al_rx_chest_cir.sv": ("rx-sync", "test-rx-sync"),
    "rx/al_rx_chest_cordic.sv": ("rx-sync", "test-rx-sync"),
    "rx/al_rx_chest_divider.sv": ("rx-sync", "test-rx-sync"),
    "rx/al_rx_chest_grid.sv": ("rx-sync", "test-rx-sync"),
    "rx/al_rx_chest_taps.sv": ("rx-sync", "test-rx-sync"),
    "rx/al_rx_sfd.sv": ("rx-sync", "test-rx-sync"),
    "rx/al_rx_sfd_rake.sv": ("rx-sync", "test-rx-sync"),
    "rx/al_rx_chest_store.sv": ("rx-sync", "test-rx-sync"),
    "rx/al_rx_sfd_loops.sv": ("rx-sync", "test-rx-sync"),
    "rx/al_rx_sfd_lost.sv": ("rx-sync", "test-rx-sync"),
    "rx/al_rx_sfd_rule.sv": ("rx-sync", "test-rx-sync"),
    "rx/al_rx_sfd_time.sv": ("rx-sync", "test-rx-sync"),
    "rx/al_rx_sfd_window.sv": ("rx-sync", "test-rx-sync"),
    "rx/al_rx_sfd_window_sum.sv": ("rx-sync", "test-rx-sync"),
}

# Fault operators, tried in this order of preference per line
OPERATORS = [
    ("eq-to-ne", r"(?<![=!<>])==(?!=)", "!="),
    ("ne-to-eq", r"!=(?!=)", "=="),
    ("and-to-or", r"&&", "||"),
    ("or-to-and", r"\|\|", "&&"),
    ("lt-to-le", r"(?<![<\s])\s<\s(?![<=])", " <= "),
    ("gt-to-ge", r"(?<![>-])>(?![>=])", ">="),
    ("ge-to-gt", r">=", ">"),
    ("plus-to-minus", r"(?<![+'])\+(?![+:])", "-"),
    ("minus-to-plus", r"(?<![-:])-(?![-:>]|\s*1\s*[:\]])", "+"),
    ("one-to-zero", r"1'b1", "1'b0"),
    ("zero-to-one", r"1'b0", "1'b1"),
    ("not-dropped", r"!(?!=)", ""),
    ("bitand-to-bitor", r"(?<![&])&(?![&])", "|"),
    ("xor-to-xnor", r"\^(?!~)", "~^"),
]

CONTROL_WORDS = re.compile(
    r"valid|ready|state|busy|start|last|first|go\b|late|abort|count|empty|full|pop|push|"
    r"flush|done|arm|decide|hold|enable|_en\b|irq|error|wait|owned|release|rst|write|read|_we\b"
)
SKIP_LINE = re.compile(
    r"^\s*(//|`|input|output|inout|logic|wire|reg|localparam|parameter|typedef|import|module|"
    r"endmodule|function|endfunction|task|endtask|genvar|assert|assume|cover|property|endproperty|for\s*\(|\$)"
)


def candidate_lines(path):
    lines = []
    with open(path) as handle:
        text = handle.read().splitlines()
    in_checks = False
    for number, line in enumerate(text, start=1):
        stripped = line.strip()
        if stripped.startswith("`ifndef SYNTHESIS"):
            in_checks = True
        if in_checks:
            if stripped.startswith("`endif"):
                in_checks = False
            continue
        if not stripped or SKIP_LINE.match(stripped):
            continue
        code = stripped.split("//")[0]
        if any(re.search(pattern, code) for _, pattern, _ in OPERATORS):
            lines.append((number, line))
    return lines


def changed_lines(path, since):
    # Line numbers that the work tree added or changed against a revision
    diff = subprocess.run(
        ["git", "diff", "--no-color", "-U0", since, "--", path], capture_output=True, text=True, check=True
    ).stdout
    numbers = set()
    for match in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", diff, re.M):
        first = int(match.group(1))
        count = int(match.group(2)) if match.group(2) is not None else 1
        numbers.update(range(first, first + count))
    return numbers


def pick_operator(line, key):
    code = line.split("//")[0]
    usable = [op for op in OPERATORS if re.search(op[1], code)]
    digest = int(hashlib.sha256(key.encode()).hexdigest(), 16)
    name, pattern, replacement = usable[digest % len(usable)]
    prefix = line[: len(code)]
    new_code = re.sub(pattern, replacement, prefix, count=1)
    return name, new_code + line[len(code):]


def random_source(seed, path):
    # Expand the seed into a byte stream for shuf
    with open(path, "wb") as handle:
        block = seed.encode()
        for _ in range(4096):
            block = hashlib.sha256(block).digest()
            handle.write(block)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--seed", default="alloa-uwb-mutants-1")
    parser.add_argument("--control", type=int, default=15)
    parser.add_argument("--data", type=int, default=15)
    parser.add_argument("--units", default="", help="comma-separated units to draw from")
    parser.add_argument("--work", default="build/mutants", help="folder for the random source")
    parser.add_argument("--since", default="", help="draw only from lines added or changed since this revision")
    args = parser.parse_args()

    # List the candidate lines of every unit
    wanted = set(filter(None, args.units.split(",")))
    candidates = []
    for name, (unit, test) in sorted(UNITS.items()):
        path = os.path.join("rtl", name)
        if wanted and unit not in wanted:
            continue
        if not os.path.exists(path):
            print(f"missing {path}")
            return 1
        fresh = changed_lines(path, args.since) if args.since else None
        for number, line in candidate_lines(path):
            if fresh is None or number in fresh:
                candidates.append(f"{path}:{number}")
    print(f"{len(candidates)} candidate lines", flush=True)

    # Keep rows already drawn
    existing = []
    if os.path.exists(args.table):
        with open(args.table) as handle:
            existing = [l.rstrip("\n").split("\t") for l in handle if l.strip() and not l.startswith("#")]
    taken = {f"{row[2]}:{row[3]}" for row in existing}

    # Shuffle once with shuf and walk the order
    os.makedirs(args.work, exist_ok=True)
    source = os.path.join(args.work, "random_source.bin")
    random_source(args.seed, source)
    order = subprocess.run(
        ["shuf", f"--random-source={source}"],
        input="\n".join(candidates) + "\n",
        capture_output=True,
        text=True,
        check=True,
    ).stdout.split()

    rows = []
    need = {"control": args.control, "data": args.data}
    next_id = max((int(row[0][1:]) for row in existing), default=0) + 1
    for key in order:
        if key in taken or not any(need.values()):
            continue
        path, number = key.rsplit(":", 1)
        line = open(path).read().splitlines()[int(number) - 1]
        kind = "control" if CONTROL_WORDS.search(line.split("//")[0]) else "data"
        if need[kind] == 0:
            continue
        operator, new_line = pick_operator(line, key)
        if new_line == line:
            continue
        need[kind] -= 1
        unit, test = UNITS[os.path.relpath(path, "rtl")]
        rows.append([f"M{next_id:02d}", unit, path, number, kind, operator, line.strip(), new_line.strip(), test, "no", ""])
        next_id += 1

    # Append the new rows
    header = "# id\tunit\tfile\tline\tclass\toperator\told\tnew\ttest\tin_ci\twaiver\n"
    write_header = not os.path.exists(args.table)
    with open(args.table, "a") as handle:
        if write_header:
            handle.write("# Deliberate test bugs, one planted fault a row, each applied to a copy of the tree. The rows are "
                         "drawn by dv/mutants/draw_mutants.py and kept in this table afterwards.\n")
            handle.write(header)
        for row in rows:
            handle.write("\t".join(row) + "\n")
    print(f"drew {len(rows)} rows into {args.table}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
