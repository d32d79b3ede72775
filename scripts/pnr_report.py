#!/usr/bin/env python3
"""Print the layout results of each block and fail on any missing or unparsed report."""

import json
import os
import re
import sys

NETS_LINE = re.compile(r"^nets routed ([0-9]+) unrouted ([0-9]+)$")
CORNER_LINE = re.compile(r"^corner (WC|BC) (setup|hold) (-?[0-9]+\.[0-9])$")
METRICS = [
    ("cells", "6_report.json", "finish__design__instance__count"),
    ("area um2", "6_report.json", "finish__design__instance__area"),
    ("utilization", "6_report.json", "finish__design__instance__utilization"),
    ("routed nets", "5_2_route.json", "detailedroute__route__net"),
    ("drc", "5_2_route.json", "detailedroute__route__drc_errors"),
]
SLACKS = [("WC", "setup"), ("WC", "hold"), ("BC", "setup"), ("BC", "hold")]
COLUMNS = ([label for label, _, _ in METRICS] + ["unrouted"]
           + [f"{corner} {kind} ps" for corner, kind in SLACKS])


def read_corners(path):
    found = {}
    with open(path) as handle:
        for line in handle:
            line = line.strip()
            if not line.startswith(("nets ", "corner ")):
                continue
            nets = NETS_LINE.match(line)
            corner = CORNER_LINE.match(line)
            if nets:
                key, value = "unrouted", int(nets.group(2))
            elif corner:
                key = f"{corner.group(1)} {corner.group(2)} ps"
                value = float(corner.group(3))
            else:
                raise ValueError(f"unparsed line: {line}")
            if key in found:
                raise ValueError(f"repeated line: {line}")
            found[key] = value
    return found


def block_results(build, name, top):
    logs = os.path.join(build, name, "logs", "asap7", top, "base")
    values = {}
    for label, report, key in METRICS:
        with open(os.path.join(logs, report)) as handle:
            values[label] = json.load(handle)[key]
    corners = read_corners(os.path.join(build, name, "corners.rpt"))
    for label in COLUMNS[len(METRICS):]:
        values[label] = corners[label]
    return values


def clean(values):
    slacks = [values[f"{corner} {kind} ps"] for corner, kind in SLACKS]
    return values["drc"] == 0 and values["unrouted"] == 0 and min(slacks) >= 0


def cell(label, value):
    if label == "utilization":
        return f"{100 * value:.1f}%"
    if label == "area um2":
        return f"{value:.1f}"
    return str(value)


def main():
    build = sys.argv[1]
    failed = 0
    print("block | " + " | ".join(COLUMNS))
    for entry in sys.argv[2:]:
        name, top = entry.split(":")
        try:
            values = block_results(build, name, top)
        except (OSError, KeyError, ValueError, json.JSONDecodeError) as error:
            print(f"{name} FAIL: no complete reports ({error!r})")
            failed += 1
            continue
        passed = clean(values)
        print(f"{name} | " + " | ".join(cell(label, values[label]) for label in COLUMNS)
              + ("" if passed else " FAIL"))
        failed += 0 if passed else 1
    print(f"{len(sys.argv) - 2 - failed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
