#!/usr/bin/env python3
"""Merge the coverage data of the test runs, apply the exclusions and check the goals."""

import argparse
import collections
import glob
import os
import re
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
GOAL = 90.0
CODE_TYPES = ("line", "branch")


def read_points(path):
    points = []
    with open(path, encoding="utf-8", errors="replace") as data:
        for text in data:
            match = re.match(r"C '(.*)' (\d+)$", text.rstrip("\n"))
            if not match:
                continue
            fields = {}
            for item in match.group(1).split("\001")[1:]:
                key, _, value = item.partition("\002")
                fields[key] = value
            fields["count"] = int(match.group(2))
            fields["f"] = os.path.relpath(os.path.join(ROOT, fields.get("f", "")), ROOT)
            points.append(fields)
    return points


def read_exclusions(path):
    regions = []
    with open(path, encoding="utf-8") as table:
        for number, text in enumerate(table, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            match = re.match(r"(\S+?)(?::(\d+)(?:-(\d+))?)?\s+(\S.*)$", text)
            if not match:
                sys.exit(f"{path}:{number}: expected 'file[:first[-last]] reason'")
            first = int(match.group(2)) if match.group(2) else 1
            last = int(match.group(3) or match.group(2) or 10**9)
            regions.append({"file": match.group(1), "first": first, "last": last,
                            "reason": match.group(4), "where": f"{path}:{number}", "points": 0})
    return regions


def checker_covers():
    covers = []
    for path in sorted(glob.glob(os.path.join(ROOT, "dv", "checkers", "*.sv"))):
        lines = open(path, encoding="utf-8").read().split("\n")
        for index, text in enumerate(lines):
            if not re.search(r"\bcover\s+property\b", text):
                continue
            label = re.match(r"\s*(\w+)\s*:", text)
            if not label and index > 0:
                label = re.match(r"\s*(\w+)\s*:\s*$", lines[index - 1])
            name = label.group(1) if label else None
            covers.append((os.path.relpath(path, ROOT), index + 1, name))
    return covers


def unit_of(path):
    parts = path.split("/")
    return parts[1] if len(parts) > 2 else "rtl"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--data", required=True)
    parser.add_argument("--exclusions", required=True)
    args = parser.parse_args()

    # merge every run
    runs = sorted(path for path in glob.glob(os.path.join(args.data, "*.dat"))
                  if os.path.basename(path) != "merged.dat")
    if not runs:
        sys.exit(f"no coverage data in {args.data}; run make test COVERAGE=1 first")
    merged = os.path.join(args.data, "merged.dat")
    subprocess.run(["verilator_coverage", "--write", merged] + runs, cwd=ROOT, check=True,
                   stdout=subprocess.DEVNULL)
    subprocess.run(["verilator_coverage", "--annotate", os.path.join(args.data, "annotated"),
                    "--annotate-min", "1", "--annotate-points", merged], cwd=ROOT, check=True,
                   stdout=subprocess.DEVNULL)
    points = read_points(merged)

    # instances of one source point count as one point
    code = collections.defaultdict(int)
    user = collections.defaultdict(int)
    for point in points:
        if point.get("t") in CODE_TYPES and point["f"].startswith("rtl/"):
            key = (point["f"], int(point["l"]), int(point.get("n", 0)), point["t"], point.get("o", ""))
            code[key] += point["count"]
        elif point.get("t") == "user":
            user[(point["f"], point.get("o", ""))] += point["count"]

    failures = []
    regions = read_exclusions(args.exclusions)
    totals = collections.defaultdict(lambda: [0, 0])
    missed = []
    for key, count in sorted(code.items()):
        path, line, _, kind, _ = key
        region = next((r for r in regions if r["file"] == path and r["first"] <= line <= r["last"]), None)
        if region:
            region["points"] += 1
            if count:
                failures.append(f"{path}:{line} {kind} is excluded by {region['where']} but was hit")
            continue
        for unit in (unit_of(path), "all"):
            totals[(unit, kind)][1] += 1
            totals[(unit, kind)][0] += 1 if count else 0
        if not count:
            missed.append(key)
    for region in regions:
        if not region["points"]:
            failures.append(f"{region['where']}: exclusion matches no coverage point")

    report = []
    report.append(f"{'unit':<8} {'lines':>22} {'branches':>22}")
    units = sorted({unit for unit, _ in totals if unit != "all"}) + ["all"]
    for unit in units:
        cells = []
        for kind in CODE_TYPES:
            hit, total = totals[(unit, kind)]
            share = 100.0 * hit / total if total else 100.0
            cells.append(f"{hit:>7}/{total:<7} {share:6.2f}%")
        report.append(f"{unit:<8} {cells[0]:>22} {cells[1]:>22}")
    for kind in CODE_TYPES:
        hit, total = totals[("all", kind)]
        share = 100.0 * hit / total if total else 0.0
        if share < GOAL:
            failures.append(f"{kind} coverage of rtl/ is {share:.2f}%, below {GOAL:.0f}%")

    # cover points of the bound checkers
    report.append("")
    for path, line, name in checker_covers():
        if not name:
            failures.append(f"{path}:{line} cover property has no label")
            continue
        if (path, name) not in user:
            failures.append(f"{path}:{line} {name} was not in any instrumented run")
            count = "-"
        else:
            count = user[(path, name)]
            if not count:
                failures.append(f"{path}:{line} {name} was never hit")
        report.append(f"cover {name:<28} {count!s:>10}  {path}:{line}")

    report.append("")
    report.extend(f"missed {path}:{line}:{column} {kind} {comment}"
                  for path, line, column, kind, comment in missed)
    with open(os.path.join(args.data, "report.txt"), "w", encoding="utf-8") as out:
        out.write("\n".join(report + [""] + failures) + "\n")

    print("\n".join(line for line in report if not line.startswith("missed")).rstrip())
    print(f"{len(runs)} runs merged, {len(missed)} points missed, report in "
          f"{os.path.join(args.data, 'report.txt')}")
    for failure in failures:
        print(f"FAIL {failure}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
