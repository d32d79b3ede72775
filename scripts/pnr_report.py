#!/usr/bin/env python3
"""Print the layout results of each block and fail on any missing or unparsed report."""

import json
import os
import re
import sys

CORNER_LINE = re.compile(r"^corner (WC|BC) (setup|hold) (-?[0-9.]+)$")
METRICS = [
    ("cells", "6_report.json", "finish__design__instance__count"),
    ("area um2", "6_report.json", "finish__design__instance__area"),
    ("utilization", "6_report.json", "finish__design__instance__utilization"),
    ("routed nets", "5_2_route.json", "detailedroute__route__net"),
    ("drc", "5_2_route.json", "detailedroute__route__drc_errors"),
]
SLACKS = [("WC", "setup"), ("WC", "hold"), ("BC", "setup"), ("BC", "hold")]


def block_results(build, name, top):
    logs = os.path.join(build, name, "logs", "asap7", top, "base")
    values = {}
    for label, report, key in METRICS:
        with open(os.path.join(logs, report)) as handle:
            values[label] = json.load(handle)[key]
    corners = {}
    with open(os.path.join(build, name, "corners.rpt")) as handle:
        for line in handle:
            match = CORNER_LINE.match(line.strip())
            if match:
                corners[(match.group(1), match.group(2))] = float(match.group(3))
            elif line.startswith("corner "):
                raise ValueError(f"unparsed line: {line.strip()}")
    for corner in SLACKS:
        values[f"{corner[0]} {corner[1]} ps"] = corners[corner]
    return values


def main():
    build = sys.argv[1]
    failed = 0
    columns = [label for label, _, _ in METRICS] + [f"{c} {k} ps" for c, k in SLACKS]
    print("block " + " | ".join(columns))
    for entry in sys.argv[2:]:
        name, top = entry.split(":")
        try:
            values = block_results(build, name, top)
        except (OSError, KeyError, ValueError, json.JSONDecodeError) as error:
            print(f"{name} FAIL: no complete reports ({error})")
            failed += 1
            continue
        clean = (values["drc"] == 0 and all(values[f"{c} {k} ps"] >= 0 for c, k in SLACKS))
        print(f"{name} " + " | ".join(str(values[label]) for label in columns)
              + ("" if clean else " FAIL"))
        failed += 0 if clean else 1
    print(f"{len(sys.argv) - 2 - failed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
