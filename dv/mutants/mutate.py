#!/usr/bin/env python3
# =============================================================================
# mutate.py : draw RTL mutants and run them against their tests
# =============================================================================
"""Deliberate test bugs. `draw` picks RTL lines with shuf and a fault for each
from a fixed operator list and appends them to table.tsv. `one` applies a row
to a copy of the tree, builds the row's unit test and runs its seeds, and
`report` judges the rows; the Makefile runs `one` for every row as its own job.
A row added by hand rather than by `draw` says "chosen" in its origin column,
and the report counts it apart from the drawn rows.
A mutant is killed when the test fails, including by its cycle watchdog. A
build error or a wall-clock time-out is no kill. A row with a config in
eqy/<id>.eqy is instead proved equivalent to the original by eqy, and an eqy
failure or time-out counts as a surviving mutant."""

import argparse
import csv
import os
import random
import re
import shutil
import subprocess
import sys
import tempfile
import time

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(HERE))
TABLE = os.path.join(HERE, "table.tsv")
EQY_DIR = os.path.join(HERE, "eqy")
EQY_TIMEOUT = 1800
FIELDS = ["id", "unit", "kind", "file", "line", "old", "new", "test", "waiver", "origin"]
ORIGINS = ("drawn", "chosen")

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
        "# tree by `make mutants`, never to the product. A row leaves only if it does\n"
        "# not build or its line is gone, and later draws only add rows. A row\n"
        "# whose origin is chosen was added by hand and is not part of a draw.\n")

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
    rows = list(csv.DictReader(lines, delimiter="\t"))
    for row in rows:
        if row.get("origin") not in ORIGINS:
            sys.exit(f"table.tsv: row {row.get('id')} has origin {row.get('origin')!r}, "
                     f"not one of {', '.join(ORIGINS)}")
    return rows


def draw(args):
    rows = read_table()
    taken = {(row["file"], row["line"]) for row in rows}
    picked = []
    control = args.count // 2 if args.control is None else args.control
    for kind, count in (("control", control), ("data", args.count - control)):
        pool = []
        for unit in args.units:
            for path, number, line_kind, text in candidate_lines(unit):
                if line_kind == kind and (path, str(number)) not in taken:
                    pool.append(f"{unit}\t{path}\t{number}")
        picked += [(kind, entry) for entry in shuf(pool, args.seed)[:count]]
    chooser = random.Random(args.seed)
    next_id = max((int(row["id"][1:]) for row in rows), default=0) + 1
    for kind, entry in picked:
        unit, path, number = entry.split("\t")
        with open(os.path.join(ROOT, path)) as handle:
            text = handle.read().splitlines()[int(number) - 1]
        usable = [op for op in OPERATORS if re.search(op[1], text)]
        name, pattern, replacement = usable[chooser.randrange(len(usable))]
        mutated = re.sub(pattern, replacement, text, count=1)
        rows.append({"id": f"M{next_id:02d}", "unit": unit, "kind": kind, "file": path,
                     "line": number, "old": text.strip(), "new": mutated.strip(),
                     "test": f"unit-{unit}", "waiver": "", "origin": "drawn"})
        next_id += 1
    with open(TABLE, "w", newline="") as handle:
        handle.write(NOTE)
        writer = csv.DictWriter(handle, fieldnames=FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)
    chosen = sum(1 for row in rows if row["origin"] == "chosen")
    print(f"table has {len(rows)} rows, {len(rows) - chosen} drawn and {chosen} chosen")


def seeds_of(work, unit):
    """Seeds of a unit testbench, as the Makefile reads them."""
    try:
        with open(os.path.join(work, "dv", "unit", unit, "seeds")) as handle:
            seeds = [line.strip() for line in handle if line.strip() and not line.startswith("#")]
    except OSError:
        seeds = []
    return seeds or ["1"]


def copy_skips(folder, names, build):
    """Names left out of the copy of the tree: .git, every folder named build,
    every build folder at the top (BUILD=build-<name> included) and the
    mutant build folder itself, wherever it lies."""
    skips = {name for name in names if name in ("build", ".git")}
    if os.path.abspath(folder) == os.path.abspath(ROOT):
        skips |= {name for name in names if name.startswith("build")}
    skips |= {name for name in names
              if os.path.abspath(os.path.join(folder, name)) == os.path.abspath(build)}
    return skips


def run_one(row, build):
    work = os.path.join(build, row["id"])
    shutil.rmtree(work, ignore_errors=True)
    shutil.copytree(ROOT, work, ignore=lambda folder, names: copy_skips(folder, names, build))
    path = os.path.join(work, row["file"])
    if not os.path.exists(path):
        return "line-gone"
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
    unit = unit_of_test(row)
    if not unit:
        return "bad-test"

    # Seeds run one at a time, and the first failure ends the run. The make
    # calls join the caller's job server.
    log_path = os.path.join(build, row["id"] + ".log")
    results = os.path.join(work, "build", "results", row["test"])
    with open(log_path, "w") as log:
        for seed in seeds_of(work, unit):
            subprocess.run(["make", "-C", work, "--no-print-directory", "BUILD=build",
                            f"{row['test']}-seed{seed}"], stdout=log, stderr=subprocess.STDOUT)
            if not os.path.exists(os.path.join(work, "build", "unit", unit, "sim")):
                return "no-build"
            if os.path.exists(f"{results}.seed{seed}.ok"):
                log.write(f"PASS {row['test']} seed {seed}\n")
                continue
            try:
                with open(f"{results}.seed{seed}.log", errors="replace") as run_log:
                    text = run_log.read()
            except OSError:
                return "no-run"
            log.write(f"FAIL {row['test']} seed {seed}\n{text[-4000:]}\n")
            # A wall-clock time-out is no kill; only the testbench's own failure is
            return "timeout" if re.search(r"^TIMEOUT ", text, re.MULTILINE) else "killed"
    return "survived"


def unit_of_test(row):
    match = re.fullmatch(r"unit-(\w+)", row["test"])
    if match and os.path.isdir(os.path.join(ROOT, "dv", "unit", match.group(1))):
        return match.group(1)
    return ""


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


def enabled_rows(units):
    enabled = set(units)
    return [row for row in read_table() if row["unit"] in enabled]


def rows(args):
    """Rows of the enabled units for the Makefile: id:unit, or id: for eqy."""
    for row in enabled_rows(args.units):
        eqy = os.path.exists(os.path.join(EQY_DIR, row["id"] + ".eqy"))
        print(f"{row['id']}:{'' if eqy else unit_of_test(row)}")
    return 0


def one(args):
    row = next((row for row in read_table() if row["id"] == args.id), None)
    if row is None:
        print(f"{args.id}: no such row")
        return 1
    os.makedirs(args.build, exist_ok=True)
    start = time.monotonic()
    outcome = run_one(row, args.build)
    # The copy of a killed or proved row is deleted to bound the disk a whole
    # run takes, and its log keeps the failing output. Every other copy is
    # kept for its build, run and proof logs.
    if outcome in ("killed", "proved"):
        shutil.rmtree(os.path.join(args.build, row["id"]), ignore_errors=True)
    with open(os.path.join(args.build, row["id"] + ".outcome"), "w") as handle:
        handle.write(outcome + "\n")
    print(f"mutant {row['id']} {row['unit']} {outcome} after {time.monotonic() - start:.0f} s")
    return 0


def report(args):
    rows_run = enabled_rows(args.units)
    if not rows_run:
        print("no mutant rows for the enabled units")
        return 1
    killed = survived = broken = 0
    tally = {origin: [0, 0] for origin in ORIGINS}
    for row in rows_run:
        try:
            with open(os.path.join(args.build, row["id"] + ".outcome")) as handle:
                outcome = handle.read().strip()
        except OSError:
            outcome = "no-result"
        waived = bool(row["waiver"].strip())
        print(f"{row['id']} {row['unit']:8} {outcome:11} {'(waived) ' if waived else ''}"
              f"{row['file']}:{row['line']}")
        row_killed = outcome in ("killed", "proved")
        row_broken = outcome not in ("killed", "proved", "survived", "eqy-fail", "eqy-timeout")
        row_survived = outcome in ("survived", "eqy-fail", "eqy-timeout") and not waived
        killed += row_killed
        broken += row_broken
        survived += row_survived
        tally[row["origin"]][0] += row_killed
        tally[row["origin"]][1] += row_broken or row_survived
    waivers = sum(1 for row in read_table() if row["waiver"].strip())
    for origin in ORIGINS:
        print(f"{origin} rows: {tally[origin][0]} passed, {tally[origin][1]} failed")
    print(f"{killed} passed, {survived + broken} failed")
    return 0 if survived == 0 and broken == 0 and waivers <= 2 else 1


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    draw_cmd = sub.add_parser("draw")
    draw_cmd.add_argument("--count", type=int, default=30)
    draw_cmd.add_argument("--seed", type=int, default=1)
    draw_cmd.add_argument("--control", type=int, help="control rows, half the count by default")
    draw_cmd.add_argument("units", nargs="+")
    rows_cmd = sub.add_parser("rows")
    rows_cmd.add_argument("units", nargs="+")
    one_cmd = sub.add_parser("one")
    one_cmd.add_argument("--build", default=os.path.join(ROOT, "build", "mutants"))
    one_cmd.add_argument("id")
    report_cmd = sub.add_parser("report")
    report_cmd.add_argument("--build", default=os.path.join(ROOT, "build", "mutants"))
    report_cmd.add_argument("units", nargs="+")
    args = parser.parse_args()
    return {"draw": draw, "rows": rows, "one": one, "report": report}[args.command](args)


if __name__ == "__main__":
    sys.exit(main())
