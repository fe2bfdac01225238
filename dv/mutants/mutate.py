#!/usr/bin/env python3
# =============================================================================
# mutate.py : draw RTL mutants and run them against their tests
# =============================================================================
"""Deliberate test bugs. `draw` picks RTL lines with shuf and a fault for each
from a fixed operator list and appends them to table.tsv. `run` applies each
row to a copy of the tree, builds the row's unit test and runs it. A mutant is
killed when the test fails, including by its cycle watchdog. A row with a
config in eqy/<id>.eqy is instead proved equivalent to the original by eqy,
and an eqy failure or time-out counts as a surviving mutant."""

import argparse
import csv
import os
import random
import re
import shutil
import subprocess
import sys
import tempfile

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(HERE))
TABLE = os.path.join(HERE, "table.tsv")
EQY_DIR = os.path.join(HERE, "eqy")
EQY_TIMEOUT = 1800
FIELDS = ["id", "unit", "kind", "file", "line", "old", "new", "test", "waiver"]

# Fixed operator list, in order: (name, pattern, replacement)
OPERATORS = [
    ("eq-to-ne", r"==", "!="),
    ("ne-to-eq", r"!=", "=="),
    ("and-to-or", r"&&", "||"),
    ("or-to-and", r"\|\|", "&&"),
    ("drop-not", r"!(?=[A-Za-z_(])", ""),
    ("one-to-zero", r"1'b1", "1'b0"),
    ("zero-to-one", r"1'b0", "1'b1"),
    ("plus-to-minus", r"(?<=\s)\+(?=\s)", "-"),
    ("minus-to-plus", r"(?<=\s)-(?=\s)", "+"),
    ("lt-to-le", r"(?<=\s)<(?=\s)", "<="),
    ("gt-to-ge", r"(?<=\s)>(?=\s)", ">="),
    ("drop-invert", r"~(?=[A-Za-z_(])", ""),
    ("bitand-to-bitor", r"(?<=\s)&(?=\s)", "|"),
    ("bitor-to-bitand", r"(?<=\s)\|(?=\s)", "&"),
]

NOTE = ("# Deliberate test bugs. Each row is a one-line fault applied to a copy of the\n"
        "# tree by `make mutants`, never to the product. Rows are only added.\n")

CONTROL = re.compile(r"\bif\b|\bcase\b|valid|ready|state|_en\b|&&|\|\||done|full|empty")


def rtl_files(unit):
    folder = os.path.join(ROOT, "rtl", unit)
    return sorted(os.path.join("rtl", unit, name) for name in os.listdir(folder)
                  if name.endswith(".sv"))


def candidate_lines(unit):
    """Logic lines of a unit, outside assertions, with at least one operator."""
    rows = []
    for path in rtl_files(unit):
        in_check = False
        with open(os.path.join(ROOT, path)) as handle:
            for number, text in enumerate(handle, start=1):
                stripped = text.strip()
                if stripped.startswith("`ifndef SYNTHESIS"):
                    in_check = True
                if stripped.startswith("`endif"):
                    in_check = False
                if in_check or not stripped or stripped.startswith("//"):
                    continue
                if re.match(r"(input|output|logic|localparam|parameter|typedef|import)\b", stripped):
                    continue
                if any(re.search(pattern, text) for _, pattern, _ in OPERATORS):
                    kind = "control" if CONTROL.search(text) else "data"
                    rows.append((path, number, kind, text.rstrip("\n")))
    return rows


def shuf(lines, seed):
    source = os.path.join(tempfile.gettempdir(), "agt_mutant_seed")
    with open(source, "wb") as handle:
        handle.write((str(seed) * 4096).encode())
    result = subprocess.run(["shuf", "--random-source", source], input="\n".join(lines),
                            capture_output=True, text=True, check=True)
    return result.stdout.splitlines()


def read_table():
    if not os.path.exists(TABLE):
        return []
    with open(TABLE) as handle:
        lines = [line for line in handle if not line.startswith("#")]
    return list(csv.DictReader(lines, delimiter="\t"))


def draw(args):
    rows = read_table()
    taken = {(row["file"], row["line"]) for row in rows}
    picked = []
    for kind, count in (("control", args.count // 2), ("data", args.count - args.count // 2)):
        pool = []
        for unit in args.units:
            for path, number, line_kind, text in candidate_lines(unit):
                if line_kind == kind and (path, str(number)) not in taken:
                    pool.append(f"{unit}\t{path}\t{number}")
        picked += [(kind, entry) for entry in shuf(pool, args.seed)[:count]]
    chooser = random.Random(args.seed)
    next_id = len(rows) + 1
    for kind, entry in picked:
        unit, path, number = entry.split("\t")
        with open(os.path.join(ROOT, path)) as handle:
            text = handle.read().splitlines()[int(number) - 1]
        usable = [op for op in OPERATORS if re.search(op[1], text)]
        name, pattern, replacement = usable[chooser.randrange(len(usable))]
        mutated = re.sub(pattern, replacement, text, count=1)
        rows.append({"id": f"M{next_id:02d}", "unit": unit, "kind": kind, "file": path,
                     "line": number, "old": text.strip(), "new": mutated.strip(),
                     "test": f"unit-{unit}", "waiver": ""})
        next_id += 1
    with open(TABLE, "w", newline="") as handle:
        handle.write(NOTE)
        writer = csv.DictWriter(handle, fieldnames=FIELDS, delimiter="\t")
        writer.writeheader()
        writer.writerows(rows)
    print(f"table has {len(rows)} rows")


def run_one(row, build):
    work = os.path.join(build, row["id"])
    shutil.rmtree(work, ignore_errors=True)
    shutil.copytree(ROOT, work, ignore=shutil.ignore_patterns("build", ".git"))
    path = os.path.join(work, row["file"])
    with open(path) as handle:
        lines = handle.read().split("\n")
    # A line that moved with an edit is found by its text; a line whose text
    # is gone, or is no longer unique, takes the row out of the run.
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        matches = [number for number, text in enumerate(lines) if text.strip() == row["old"]]
        if len(matches) != 1:
            return "line-gone"
        index = matches[0]
    lines[index] = lines[index].replace(row["old"], row["new"])
    with open(path, "w") as handle:
        handle.write("\n".join(lines))
    config = os.path.join(EQY_DIR, row["id"] + ".eqy")
    if os.path.exists(config):
        return prove_one(row, build, work, config)
    result = subprocess.run(["make", "-C", work, "--no-print-directory", row["test"],
                             f"BUILD={work}/build", "JOBS=2"],
                            capture_output=True, text=True)
    log = result.stdout + result.stderr
    with open(os.path.join(build, row["id"] + ".log"), "w") as handle:
        handle.write(log)
    if "%Error" in log and not os.path.exists(os.path.join(work, "build", "unit", row["unit"], "sim")):
        return "no-build"
    # A wall-clock time-out is no kill; only the testbench's own failure is
    if re.search(r"^TIMEOUT ", log, re.MULTILINE):
        return "timeout"
    return "killed" if result.returncode != 0 else "survived"


def prove_one(row, build, work, config):
    """The gate is the mutated copy; gold/ points at the unmodified tree."""
    os.symlink(ROOT, os.path.join(work, "gold"))
    log_path = os.path.join(build, row["id"] + ".log")
    with open(log_path, "w") as log:
        try:
            result = subprocess.run(["eqy", "-j", "2", "-f", config, "-d", "eqy"], cwd=work,
                                    stdout=log, stderr=subprocess.STDOUT, timeout=EQY_TIMEOUT)
        except subprocess.TimeoutExpired:
            log.write(f"\neqy timed out after {EQY_TIMEOUT} s\n")
            return "eqy-timeout"
    return "proved" if result.returncode == 0 else "eqy-fail"


def run(args):
    enabled = set(args.units)
    rows = [row for row in read_table() if row["unit"] in enabled]
    if args.rows:
        wanted = set(args.rows.split(","))
        rows = [row for row in rows if row["id"] in wanted]
    if not rows:
        print("no mutant rows for the enabled units")
        return 1
    os.makedirs(args.build, exist_ok=True)
    from concurrent.futures import ThreadPoolExecutor
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        outcomes = list(pool.map(lambda row: run_one(row, args.build), rows))
    killed = survived = broken = 0
    for row, outcome in zip(rows, outcomes):
        waived = bool(row["waiver"].strip())
        print(f"{row['id']} {row['unit']:8} {outcome:11} {'(waived) ' if waived else ''}"
              f"{row['file']}:{row['line']}")
        killed += outcome in ("killed", "proved")
        broken += outcome in ("no-build", "line-gone", "timeout")
        survived += outcome in ("survived", "eqy-fail", "eqy-timeout") and not waived
    waivers = sum(1 for row in read_table() if row["waiver"].strip())
    print(f"{killed} passed, {survived + broken} failed")
    return 0 if survived == 0 and broken == 0 and waivers <= 2 else 1


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    draw_cmd = sub.add_parser("draw")
    draw_cmd.add_argument("--count", type=int, default=30)
    draw_cmd.add_argument("--seed", type=int, default=1)
    draw_cmd.add_argument("units", nargs="+")
    run_cmd = sub.add_parser("run")
    run_cmd.add_argument("--build", default=os.path.join(ROOT, "build", "mutants"))
    run_cmd.add_argument("--jobs", type=int, default=4)
    run_cmd.add_argument("--rows", default="", help="comma-separated row ids, e.g. M07,M19")
    run_cmd.add_argument("units", nargs="+")
    args = parser.parse_args()
    return draw(args) if args.command == "draw" else run(args)


if __name__ == "__main__":
    sys.exit(main())
