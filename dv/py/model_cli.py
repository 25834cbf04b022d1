"""Reference model command line, driven from Python"""

import os
import subprocess
import sys

DEFAULT_CLI = os.path.join("build", "model", "al_model_cli")


def cli_path():
    path = os.environ.get("MODEL_CLI", DEFAULT_CLI)
    if not os.access(path, os.X_OK):
        sys.exit(f"error: model command line not found at {path} (run make model-lib)")
    return path


def run_batch(lines):
    """Run many commands in one process and return one output line each."""
    text = "".join(line + "\n" for line in lines)
    done = subprocess.run([cli_path(), "batch"], input=text, capture_output=True, text=True)
    if done.returncode != 0:
        sys.exit(f"error: model command line failed: {done.stderr.strip()}")
    out = done.stdout.splitlines()
    if len(out) != len(lines):
        sys.exit(f"error: model gave {len(out)} lines for {len(lines)} commands")
    return out


def run(*words):
    return run_batch([" ".join(str(w) for w in words)])[0]


def hex_of(values):
    return "".join(f"{v:02x}" for v in values)


def from_hex(text):
    return [int(text[i:i + 2], 16) for i in range(0, len(text), 2)]


def desc_words(fields):
    return " ".join(f"{key}={value}" for key, value in fields.items())


def frame_chips(fields):
    """Chips, RMARKER index and the sections in frame order as (name, first chip, chip count)."""
    words = dict(w.split("=", 1) for w in run("frame-chips", desc_words(fields)).split())
    lookup = {"+": 1, "-": -1, "0": 0}
    chips = [lookup[c] for c in words["chips"]]
    layout = []
    first = 0
    for item in words["layout"].split(","):
        name, count = item.split(":")
        layout.append((name, first, int(count)))
        first += int(count)
    return chips, int(words["rmarker"]), layout


def section_span(layout, name):
    """First and end chip of a named section, or None when the frame lacks it."""
    for section, first, count in layout:
        if section == name:
            return first, first + count
    return None
