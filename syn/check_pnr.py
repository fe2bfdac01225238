# =============================================================================
# check_pnr.py : sign-off checks on one layout run
# =============================================================================
"""Reads summary.txt of a layout run and the router metrics. Exits 1 when a
figure is missing, does not parse or fails its limit."""

import json
import re
import sys
from pathlib import Path

run = Path(sys.argv[1])
tag = run.name
errors = []

# Summary lines written by syn/report.tcl
summary = {}
text = (run / "summary.txt").read_text() if (run / "summary.txt").is_file() else ""
for line in text.splitlines():
    match = re.match(r"(\S.*?\S)\s{2,}(\S.*)$", line)
    if match:
        summary[match.group(1)] = match.group(2)

checks = [
    ("setup WNS WC", "slack"),
    ("setup WNS BC", "slack"),
    ("hold WNS WC", "slack"),
    ("hold WNS BC", "slack"),
    ("routed", "yes"),
    ("slew violations", "zero"),
    ("cap violations", "zero"),
    ("fanout violations", "zero or no limit"),
]
for key, kind in checks:
    value = summary.get(key)
    if value is None:
        errors.append(f"{key}: missing from summary.txt")
    elif kind == "slack":
        number = re.match(r"(-?\d+(\.\d+)?) ps", value)
        if not number:
            errors.append(f"{key}: cannot parse '{value}'")
        elif float(number.group(1)) < 0:
            errors.append(f"{key}: {number.group(1)} ps is negative")
    elif kind == "zero or no limit" and value == "no limit set":
        pass
    elif kind.startswith("zero"):
        if not re.fullmatch(r"\d+", value):
            errors.append(f"{key}: cannot parse '{value}'")
        elif int(value) != 0:
            errors.append(f"{key}: {value}")
    elif value != kind:
        errors.append(f"{key}: '{value}'")

if not summary.get("stage", "").startswith("final"):
    errors.append("stage: not a routed run")

# Router violations after the last iteration
metrics = run / "logs" / "asap7" / tag / "base" / "5_2_route.json"
try:
    drc = json.loads(metrics.read_text())["detailedroute__route__drc_errors"]
    if int(drc) != 0:
        errors.append(f"route DRC: {drc} violations")
except (OSError, KeyError, ValueError) as err:
    errors.append(f"route DRC: no count in {metrics} ({err})")

for err in errors:
    print(f"FAIL pnr {tag}: {err}")
if errors:
    sys.exit(1)
print(f"PASS pnr {tag}: routed, no router violation, setup and hold slack positive at WC and BC")
