#!/usr/bin/env python3
# =============================================================================
# cov_report.py : RTL block and branch coverage, bound cover points
# =============================================================================
import argparse
import collections
import os
import re
import sys

COVER_DIR = "dv/cover"
COVER_LABEL = re.compile(r"^\s*(cp_\w+)\s*:\s*$")


# -----------------------------------------------------------------------------
# Inputs
# -----------------------------------------------------------------------------
def read_points(path):
    """Sum the merged data over instances, keyed by source position."""
    points = {}
    with open(path) as data:
        header = data.readline()
        if not header.startswith("# SystemC::Coverage"):
            raise ValueError(f"{path}: not a coverage data file")
        for number, text in enumerate(data, 2):
            if not text.startswith("C '"):
                continue
            match = re.match(r"C '(.*)' (\d+)\s*$", text)
            if not match:
                raise ValueError(f"{path}:{number}: unparsed record")
            fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if item)
            if not fields.get("f", "").startswith("rtl/"):
                continue
            key = (fields["f"], int(fields["l"]), int(fields.get("n", 0)), fields["t"], fields["o"])
            point = points.setdefault(key, {"count": 0, "lines": set()})
            point["count"] += int(match.group(2))
            point["lines"] |= span_lines(fields.get("S", ""))
    return points


def span_lines(text):
    lines = set()
    for part in filter(None, text.split(",")):
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def indent(line):
    return len(line) - len(line.lstrip(" "))


def simulation_blocks(lines):
    """Line ranges of every `ifndef SYNTHESIS block, to its matching `endif."""
    ranges, depth, first = [], 0, None
    for number, line in enumerate(lines, 1):
        text = line.strip()
        if first is None and text.startswith("`ifndef SYNTHESIS"):
            first, depth = number, 1
        elif first is not None and text.startswith("`if"):
            depth += 1
        elif first is not None and text.startswith("`endif"):
            depth -= 1
            if depth == 0:
                ranges.append((first, number))
                first = None
    return ranges


def default_arm(lines, anchor):
    """Line range of the default arm of the case statement on the anchor line."""
    heads = [n for n, line in enumerate(lines, 1) if anchor in line]
    if len(heads) != 1 or " case " not in f" {lines[heads[0] - 1].strip()} ".replace("(", " ("):
        return None
    head = heads[0]
    arm = indent(lines[head - 1]) + 2
    for number in range(head + 1, len(lines) + 1):
        line = lines[number - 1]
        if line.strip() and indent(line) < arm:
            return None
        if indent(line) == arm and line.strip().startswith("default"):
            if not line.rstrip().endswith("begin"):
                return (number, number)
            for last in range(number + 1, len(lines) + 1):
                text = lines[last - 1]
                if indent(text) == arm and text.strip().startswith("end"):
                    return (number, last)
            return None
    return None


def function_body(lines, name):
    """Line range of the function with the given name, to its endfunction."""
    heads = [n for n, line in enumerate(lines, 1)
             if re.search(rf"\bfunction\b.*\b{re.escape(name)}\s*\(", line)]
    if len(heads) != 1:
        return None
    for last in range(heads[0] + 1, len(lines) + 1):
        if lines[last - 1].strip().startswith("endfunction"):
            return (heads[0], last)
    return None


def read_exclusions(path):
    """Each line holds a file, a kind and a reason. The kind is `sim`, for
    every `ifndef SYNTHESIS block of the file, `default:<anchor>`, for the
    default arm of the case statement whose header contains the anchor text
    (spaces in the anchor written as `~`), or `function:<name>`, for the body
    of a function that is only called on constants at elaboration."""
    regions, errors = [], []
    with open(path) as table:
        for number, text in enumerate(table, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            parts = text.split(None, 2)
            if len(parts) < 3:
                errors.append(f"{path}:{number}: needs a file, a kind and a reason")
                continue
            if not os.path.isfile(parts[0]):
                errors.append(f"{path}:{number}: no file {parts[0]}")
                continue
            with open(parts[0]) as source:
                lines = source.read().splitlines()
            if parts[1] == "sim":
                found = simulation_blocks(lines)
            elif parts[1].startswith("function:"):
                body = function_body(lines, parts[1][len("function:"):])
                found = [body] if body else []
            elif parts[1].startswith("default:"):
                arm = default_arm(lines, parts[1][len("default:"):].replace("~", " "))
                found = [arm] if arm else []
            else:
                found = []
            if not found:
                errors.append(f"{path}:{number}: {parts[0]} has no {parts[1]} region, moved?")
                continue
            regions += [(parts[0], first, last, parts[2]) for first, last in found]
    return regions, errors


def read_runs(directory, names):
    """Passed and failed runs of each testbench, or None when it left no count."""
    runs = {}
    for name in names:
        count = os.path.join(directory, f"{name}.count")
        try:
            with open(count) as handle:
                passed, failed = (int(field) for field in handle.read().split()[:2])
            runs[name] = (passed, failed)
        except (OSError, ValueError):
            runs[name] = None
    return runs


def cover_labels(directory):
    """Cover property labels of every bind file, by file name."""
    labels = set()
    for name in sorted(os.listdir(directory)):
        if name.endswith(".sv"):
            with open(os.path.join(directory, name)) as source:
                for line in source:
                    match = COVER_LABEL.match(line)
                    if match:
                        labels.add((name, match.group(1)))
    return labels


def read_covers(path):
    """Counts of the bound cover properties in one data file, summed over
    testbenches and instances, by bind file and label."""
    covers = {}
    with open(path) as data:
        header = data.readline()
        if not header.startswith("# SystemC::Coverage"):
            raise ValueError(f"{path}: not a coverage data file")
        for number, text in enumerate(data, 2):
            if not text.startswith("C '") or f"{COVER_DIR}/" not in text:
                continue
            match = re.match(r"C '(.*)' (\d+)\s*$", text)
            if not match:
                raise ValueError(f"{path}:{number}: unparsed record")
            fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if item)
            if not fields.get("f", "").startswith(f"{COVER_DIR}/") or fields.get("t") != "user":
                continue
            if ".u_cover." not in fields.get("h", ""):
                raise ValueError(f"{path}:{number}: cover point outside a bound u_cover instance")
            key = (os.path.basename(fields["f"]), fields.get("o", ""))
            covers[key] = covers.get(key, 0) + int(match.group(2))
    return covers


def cover_name(key):
    return f"{key[0][:-3]}:{key[1]}"


def procedural(unit):
    """Packages and structural tops hold no block that Verilator can count."""
    directory = os.path.join("rtl", unit)
    for name in os.listdir(directory):
        with open(os.path.join(directory, name)) as source:
            if re.search(r"^\s*(always\w*|initial|final)\b", source.read(), re.M):
                return True
    return False


# -----------------------------------------------------------------------------
# Uncovered regions
# -----------------------------------------------------------------------------
def uncovered_regions(points):
    lines = collections.defaultdict(dict)
    for (file, line, _, kind, arm), point in points.items():
        if point["count"]:
            continue
        label = "block" if kind == "line" else f"{arm} arm"
        for number in point["lines"] or {line}:
            lines[file].setdefault(number, set()).add(label)
    regions = []
    for file, marked in lines.items():
        numbers = sorted(marked)
        first = previous = numbers[0]
        for number in numbers[1:] + [None]:
            if number is not None and number == previous + 1:
                previous = number
                continue
            labels = sorted(set().union(*(marked[n] for n in range(first, previous + 1) if n in marked)))
            regions.append((previous - first + 1, file, first, previous, ", ".join(labels)))
            if number is not None:
                first = previous = number
    return sorted(regions, key=lambda region: (-region[0], region[1], region[2]))


# -----------------------------------------------------------------------------
# Report
# -----------------------------------------------------------------------------
def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def tally(points):
    blocks = [p for k, p in points.items() if k[3] == "line"]
    branches = [p for k, p in points.items() if k[3] == "branch"]
    line_state = {}
    for key, point in points.items():
        if key[3] == "line":
            for number in point["lines"]:
                covered = line_state.get((key[0], number), True)
                line_state[(key[0], number)] = covered and point["count"] > 0
    return {
        "lines": (sum(line_state.values()), len(line_state)),
        "blocks": (sum(1 for p in blocks if p["count"]), len(blocks)),
        "branches": (sum(1 for p in branches if p["count"]), len(branches)),
    }


def cell(figures):
    hit, total = figures
    return f"{percent(hit, total):7.1f} {f'{hit}/{total}':>11}" if total else f"{'-':>7} {'-':>11}"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--data", required=True)
    parser.add_argument("--runs", required=True)
    parser.add_argument("--exclude", required=True)
    parser.add_argument("--target", type=float, required=True)
    parser.add_argument("--uncovered", required=True)
    parser.add_argument("names", nargs="*")
    args = parser.parse_args()
    errors = []

    # Data, exclusions and run results
    try:
        points = read_points(args.data)
    except (OSError, ValueError) as problem:
        errors.append(f"coverage data: {problem}")
        points = {}
    regions, exclusion_errors = read_exclusions(args.exclude)
    errors += exclusion_errors
    runs = read_runs(args.runs, args.names)

    excluded = collections.Counter()
    for key in list(points):
        for region in regions:
            if key[0] == region[0] and region[1] <= key[1] <= region[2]:
                excluded[region[:3]] += 1
                del points[key]
                break

    # Per-unit table
    units = sorted(name for name in os.listdir("rtl") if os.path.isdir(os.path.join("rtl", name)))
    owner = {name: name.split("-", 1)[-1] for name in args.names}
    print(f"{'Unit':<8} {'Line %':>7} {'Lines':>11} {'Block %':>7} {'Blocks':>11} "
          f"{'Branch %':>8} {'Branches':>11}  Verdict")
    passed = failed = 0
    for unit in units + ["overall"]:
        scope = {k: p for k, p in points.items() if unit == "overall" or k[0].startswith(f"rtl/{unit}/")}
        figures = tally(scope)
        reasons, note = [], None
        for name, result in runs.items():
            if owner[name] == unit and (result is None or result[1]):
                reasons.append(f"{name} runs failed" if result else f"{name} not run")
        if not figures["blocks"][1] and unit != "overall" and not procedural(unit):
            note = "no procedural code"
        elif not figures["blocks"][1]:
            reasons.append("no coverage data")
        for metric in ("lines", "branches"):
            if figures[metric][1] and percent(*figures[metric]) < args.target:
                reasons.append(f"{metric} below {args.target:g}%")
        verdict = "FAIL (" + ", ".join(reasons) + ")" if reasons else note or "pass"
        print(f"{unit:<8} {cell(figures['lines'])} {cell(figures['blocks'])} "
              f" {cell(figures['branches'])}  {verdict}")
        if unit != "overall" and (reasons or not note):
            passed, failed = (passed + 1, failed) if not reasons else (passed, failed + 1)

    # Runs
    print()
    for name, result in runs.items():
        state = f"{result[0]} passed, {result[1]} failed" if result else "no result"
        print(f"runs {name:<18} {state}")

    # Exclusions
    print()
    for file, first, last, _ in regions:
        print(f"excluded {file}:{first}-{last} ({excluded[(file, first, last)]} points)")

    # Largest uncovered regions
    found = uncovered_regions(points)
    with open(args.uncovered, "w") as listing:
        for size, file, first, last, labels in found:
            listing.write(f"{file}:{first}-{last}\t{size}\t{labels}\n")
    print(f"\nlargest uncovered regions, in lines (all {len(found)} in {args.uncovered})")
    for size, file, first, last, labels in found[:15]:
        print(f"  {f'{file}:{first}-{last}':<38} {size:3d}  {labels}")

    # Bound cover properties, with the runs that reach each
    print()
    reached = missed = 0
    covers = {}
    hits = collections.defaultdict(list)
    try:
        covers = read_covers(args.data)
        for name in sorted(os.listdir(args.runs)):
            if name.endswith(".dat"):
                for key, count in read_covers(os.path.join(args.runs, name)).items():
                    if count:
                        hits[key].append(name[:-4])
    except (OSError, ValueError) as problem:
        errors.append(f"cover points: {problem}")
    labels = cover_labels(COVER_DIR)
    for file, label in sorted(labels - set(covers)):
        missed += 1
        print(f"cover ABSENT  {file[:-3]}:{label} (in no testbench build of the run)")
    for key in sorted(covers):
        if key not in labels:
            errors.append(f"cover point {cover_name(key)} has no label in {COVER_DIR}")
        if covers[key]:
            reached += 1
            runs = hits.get(key, [])
            shown = ", ".join(runs[:3]) + (f" and {len(runs) - 3} more" if len(runs) > 3 else "")
            print(f"cover reached {cover_name(key):<60} {covers[key]:>9}  {shown}")
        else:
            missed += 1
            print(f"cover MISSED  {cover_name(key)}")
    print(f"cover points: {reached} reached, {missed} not reached")

    for error in errors:
        print(f"ERROR {error}")
    print(f"{passed} passed, {failed} failed")
    return 0 if not failed and not missed and not errors else 1


if __name__ == "__main__":
    sys.exit(main())
