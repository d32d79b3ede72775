#!/usr/bin/env python3
"""Draw one-line RTL faults into the mutant table, or run the table's rows."""

import argparse
import csv
import os
import re
import shutil
import subprocess
import sys
import threading
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
TABLE = os.path.join(ROOT, "dv", "mutants.tsv")
FIELDS = ["id", "unit", "kind", "file", "line", "old", "new", "test", "waiver"]
SEED = "dibbler-fhe mutant draw"

# fixed operator list, tried in this order from a per-line starting point
OPERATORS = [
    ("==", "!="),
    ("!=", "=="),
    ("&&", "||"),
    ("||", "&&"),
    (" + ", " - "),
    (" - ", " + "),
    (" < ", " <= "),
    (" >= ", " > "),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
    ("!", ""),
    ("~", ""),
]

CONTROL = re.compile(
    r"valid|ready|state|count|full|empty|grant|busy|done|halt|issue|pending|"
    r"last|owner|sleep|wake|enable|age|head|tail|ptr|cancel|poison|fence|"
    r"accept|deny|req|ack|iter|select|pop|push|hold|stall|advance")
# a sum inside a replication count only pads a constant, so it is never mutated
REPLICATION = re.compile(r"\s*[\w()]+\s*\{")
SKIP = re.compile(
    r"^\s*(//|input|output|inout|wire|reg|integer|genvar|localparam|parameter|"
    r"module|endmodule|`|function|endfunction|end|begin|else\s*$|\.|\)|\(|assert|"
    r"cover|property|endproperty|for\s*\(|\$)")


def candidate_lines(path):
    rows = []
    with open(os.path.join(ROOT, path)) as handle:
        for number, text in enumerate(handle, 1):
            body = text.split("//")[0]
            if not body.strip() or SKIP.match(body):
                continue
            if "<=" not in body and "=" not in body and "?" not in body:
                continue
            rows.append((number, text.rstrip("\n")))
    return rows


def pick_operator(number, text):
    body = text.split("//")[0]
    start = number % len(OPERATORS)
    for step in range(len(OPERATORS)):
        old, new = OPERATORS[(start + step) % len(OPERATORS)]
        if old == "!":
            # a lone negation, never the one inside !=
            index = body.replace("!=", "  ").find("!")
        else:
            index = body.find(old)
            while index >= 0 and REPLICATION.match(body[index + len(old):]):
                index = body.find(old, index + 1)
        if index >= 0:
            return body[:index] + new + body[index + len(old):]
    return None


def shuf(items, count, label):
    source = subprocess.run(
        ["bash", "-c", f"yes '{SEED} {label}' | head -c 1048576"],
        capture_output=True, check=True).stdout
    with open(os.path.join(ROOT, "build", "mutant-seed"), "wb") as handle:
        handle.write(source)
    result = subprocess.run(
        ["shuf", "-n", str(count), "--random-source",
         os.path.join(ROOT, "build", "mutant-seed")],
        input="\n".join(items) + "\n", capture_output=True, text=True, check=True)
    return [line for line in result.stdout.splitlines() if line]


def test_for(tests, path):
    """tests is one test name, or name=test pairs by file stem with * as default"""
    if "=" not in tests:
        return tests
    table = dict(pair.split("=") for pair in tests.split(","))
    stem = os.path.splitext(os.path.basename(path))[0]
    return table.get(stem, table.get("*"))


def read_table():
    if not os.path.exists(TABLE):
        return []
    with open(TABLE) as handle:
        lines = [line for line in handle if not line.startswith("#")]
    return list(csv.DictReader(lines, delimiter="\t"))


def write_table(rows):
    with open(TABLE, "w", newline="") as handle:
        handle.write("# deliberate test bugs: each row is one fault applied to a copy of the RTL,\n")
        handle.write("# never to the product, and run against the test named in its row\n")
        writer = csv.DictWriter(handle, fieldnames=FIELDS, delimiter="\t",
                                lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def draw(args):
    os.makedirs(os.path.join(ROOT, "build"), exist_ok=True)
    rows = read_table()
    drawn_units = {row["unit"] for row in rows}
    next_id = max([int(row["id"]) for row in rows], default=0) + 1
    for spec in args.units:
        unit, share, tests = spec.split(":")[:3]
        pattern = re.compile(spec.split(":")[3] if spec.count(":") >= 3 else r".*")
        if unit in drawn_units:
            print(f"{unit}: already drawn, rows are only added for new units")
            continue
        files = sorted(
            os.path.join("rtl", unit, name)
            for name in os.listdir(os.path.join(ROOT, "rtl", unit))
            if name.endswith(".v") and pattern.search(name))
        pools = {"control": [], "data": []}
        for path in files:
            for number, text in candidate_lines(path):
                if pick_operator(number, text) is None:
                    continue
                kind = "control" if CONTROL.search(text.split("//")[0]) else "data"
                pools[kind].append(f"{path}:{number}")
        share = int(share)
        control_share = (share + 1) // 2
        picks = [("control", key) for key in shuf(pools["control"], control_share, unit + " control")]
        picks += [("data", key) for key in shuf(pools["data"], share - len(picks), unit + " data")]
        for kind, key in picks:
            path, number = key.rsplit(":", 1)
            with open(os.path.join(ROOT, path)) as handle:
                text = handle.read().splitlines()[int(number) - 1]
            mutated = pick_operator(int(number), text)
            test = test_for(tests, path)
            rows.append({
                "id": str(next_id), "unit": unit, "kind": kind, "file": path,
                "line": number, "old": text.strip(), "new": mutated.strip(),
                "test": test, "waiver": ""})
            next_id += 1
    write_table(rows)
    print(f"{len(rows)} rows in {os.path.relpath(TABLE, ROOT)}")


# The mutated module alone is elaborated, at the reduced size where it takes
# the size parameters, because a whole-cluster lint of every row costs more
# than most of their tests.
REDUCED = {"LANES": 16, "BANK_DEPTH": 256, "ARRAY_ROWS": 4, "ARRAY_COLS": 16, "ROWREG_DEPTH": 512}


def lint_top(lines):
    text = "\n".join(lines)
    module = re.search(r"^\s*module\s+(\w+)", text, re.MULTILINE).group(1)
    sizes = [f"-G{name}={value}" for name, value in REDUCED.items()
             if re.search(rf"\bparameter\b[^;,)]*\b{name}\b", text)]
    return ["--top-module", module] + sizes


# lines of a row's output that say why its test or proof failed, the death of
# a process ahead of a failed check
DEATH = re.compile(r"No space left|Disk quota|Killed|Cannot allocate|out of memory|Segmentation")
FAILURE = re.compile(r"^(%Fatal|%Error|\[\d+\] |ERROR|Error|FAIL)|\b(failed|Failed|not found)\b|"
                     r"\bDONE \((FAIL|ERROR|UNKNOWN|TIMEOUT)|\w+Error: ")


def failure_reason(output):
    lines = [line.strip() for line in "".join(output).splitlines() if line.strip()]
    found = ([line for line in lines if DEATH.search(line)]
             + [line for line in lines if FAILURE.search(line)])
    text = found[0] if found else (lines[-1] if lines else "no output")
    return text if len(text) <= 160 else text[:157] + "..."


# The output is kept in memory and written to the row's log at the end, so
# that a full disk still leaves the reason on the row's line.
def command(args, cwd, output):
    result = subprocess.run(args, cwd=cwd, stdout=subprocess.PIPE, stderr=subprocess.STDOUT)
    output.append(result.stdout.decode(errors="replace"))
    return result.returncode


def run_one(row, build):
    output = []
    log = os.path.join(build, "mutants", f"{row['id']}.log")
    try:
        result = run_row(row, build, output)
    finally:
        try:
            os.makedirs(os.path.dirname(log), exist_ok=True)
            with open(log, "w") as handle:
                handle.write("".join(output))
            saved = True
        except OSError:
            saved = False
    if not saved:
        result = result[:2] + ((result[2] + ", " if result[2] else "") + "log not written",)
    return result


def run_row(row, build, output):
    if row["waiver"].startswith("equivalent: make "):
        target = row["waiver"].split("make ", 1)[1].split()[0]
        if command(["make", "-s", f"BUILD={build}", target], ROOT, output) == 0:
            return row, "equivalent", f"make {target} passed"
        return row, "survived", (f"make {target} failed ({failure_reason(output)}), "
                                 "so the row is not proved")

    # The copy and its build are removed after the row, whatever its verdict,
    # because a build of every row left in place fills the disk of a CI run.
    work = os.path.join(build, "mutants", row["id"])
    try:
        return run_copy(row, work, output)
    finally:
        shutil.rmtree(work, ignore_errors=True)


def run_copy(row, work, output):
    shutil.rmtree(work, ignore_errors=True)
    shutil.copytree(ROOT, work, ignore=shutil.ignore_patterns("build", ".git"))
    path = os.path.join(work, row["file"])
    with open(path) as handle:
        lines = handle.read().split("\n")
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        return row, "gone", "line no longer holds the recorded text"
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"]
    with open(path, "w") as handle:
        handle.write("\n".join(lines))
    os.makedirs(os.path.join(work, "build", "results"), exist_ok=True)
    lint = command(["verilator", "--lint-only", "-Wno-fatal", "-Wno-lint", "-Wno-style",
                    "-Irtl/include", "-f", "rtl/dbf_cluster.f"] + lint_top(lines), work, output)
    if lint != 0:
        return row, "no-build", "mutated RTL does not build"

    # The simulator is built on its own first, so that a build that fails,
    # for example on a full disk, is never taken for a kill.
    make = ["make", "-s", f"BUILD={os.path.join(work, 'build')}", "COVERAGE=0"]
    plan = subprocess.run(make + ["-n", f"test-{row['test']}"], cwd=work,
                          stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    simulators = [f"{folder}/{name}" for folder, name in
                  re.findall(r"--Mdir\s+(\S+)\s+-o\s+(\S+)", plan.stdout)]
    if plan.returncode != 0 or not simulators:
        output.append(plan.stdout)
        return row, "error", f"no simulator build found for test-{row['test']}"

    # the time-outs are left to coreutils, because a subprocess time-out
    # polls the child twenty times a second for the whole run
    built = command(["timeout", "1800"] + make + simulators, work, output)
    if built != 0:
        reason = "build past 1,800 s" if built == 124 else failure_reason(output)
        free = shutil.disk_usage(work).free >> 20
        return row, "no-build", f"simulator build failed with {free} MB free: {reason}"
    test = command(["timeout", "1800"] + make + [f"test-{row['test']}"], work, output)
    if test == 124:
        return row, "timeout", "wall-clock time-out, not a kill"
    if test != 0:
        return row, "killed", failure_reason(output)
    return row, "survived", f"test-{row['test']} passed on the mutated copy"


# Under a calling make, this process holds one job slot and every further row
# takes a token from its jobserver, so the rows and the builds inside them keep
# to its budget.
class JobSlots:

    def __init__(self, count):
        self.fifo = None
        for word in os.environ.get("MAKEFLAGS", "").split():
            if word.startswith("--jobserver-auth=fifo:"):
                self.fifo = os.open(word.split(":", 1)[1], os.O_RDWR)
        self.local = threading.Semaphore(1 if self.fifo is not None else count)

    def acquire(self):
        if self.local.acquire(blocking=self.fifo is None):
            return None
        return os.read(self.fifo, 1)

    def release(self, token):
        if token is None:
            self.local.release()
        else:
            os.write(self.fifo, token)


# verdicts in the order of the count line
VERDICTS = [
    ("killed", "killed"),
    ("equivalent", "proved equivalent"),
    ("waived", "waived"),
    ("known", "known survivors"),
    ("survived", "survived"),
    ("gone", "line gone"),
    ("no-build", "no build"),
    ("timeout", "time-out"),
    ("error", "could not run"),
]
MAX_WAIVED = 2
KNOWN = os.path.join(ROOT, "dv", "known_failures.txt")


# Each line names a test or mutant row and, after white space, the message it
# is known to fail or survive with. A line without a message cannot be
# checked, so it excuses nothing and fails the run.
def read_known():
    known = {}
    broken = []
    if not os.path.exists(KNOWN):
        return known, broken
    with open(KNOWN) as handle:
        for number, text in enumerate(handle, 1):
            fields = text.strip().split(None, 1)
            if not fields:
                continue
            if len(fields) < 2:
                broken.append(f"{os.path.relpath(KNOWN, ROOT)}:{number}: {fields[0]} has no failure message")
                continue
            known.setdefault(fields[0], []).append(fields[1])
    return known, broken



def run(args):
    table = read_table()
    if args.all:
        rows = table
    else:
        rows = [row for row in table if row["unit"] in args.units or row["id"] in args.ids]
    if not rows:
        print("mutants: no rows for the units or ids named")
        return 1
    build = os.path.abspath(os.environ.get("BUILD", os.path.join(ROOT, "build")))

    # rows against full-size tests take longest, so they start first
    order = sorted(range(len(rows)), key=lambda index: not rows[index]["test"].endswith("_full"))
    slots = JobSlots(args.jobs)
    results = [None] * len(rows)

    # a row that raises, for example on a full disk, is reported and counted
    def work(index, token):
        begin = time.monotonic()
        try:
            results[index] = run_one(rows[index], build) + (time.monotonic() - begin,)
        except Exception as error:
            results[index] = (rows[index], "error", f"{type(error).__name__}: {error}",
                              time.monotonic() - begin)
        finally:
            slots.release(token)

    threads = []
    for index in order:
        token = slots.acquire()
        thread = threading.Thread(target=work, args=(index, token))
        thread.start()
        threads.append(thread)
    for thread in threads:
        thread.join()

    known, broken = read_known()
    counts = {verdict: 0 for verdict, _ in VERDICTS}
    names = dict(VERDICTS)
    for row, verdict, note, wall in results:
        # A surviving row is excused as known only when its reason holds
        # every message listed for it, so a proof that failed in another way
        # is still a survivor.
        listed = known.get(f"mutant-{row['id']}", [])
        if verdict == "survived" and row["waiver"].startswith("waived:"):
            verdict = "waived"
        elif verdict == "survived" and listed and all(message in note for message in listed):
            verdict = "known"
        elif listed:
            note = (note + ", listed in dv/known_failures.txt with another message"
                    if verdict == "survived" else
                    note + ", still listed in dv/known_failures.txt").lstrip(", ")
        counts[verdict] += 1
        print(f"mutant {row['id']:>3} {row['unit']:<6} {row['file']}:{row['line']} "
              f"{names[verdict]} {wall:.0f} s {note}".rstrip())

    scope = "the whole table" if len(rows) == len(table) else f"{len(rows)} of {len(table)} rows"
    print(f"mutants, {scope}: " + ", ".join(f"{counts[verdict]} {name}" for verdict, name in VERDICTS))

    # the waiver limit holds over the whole table, whichever rows were run
    waivers = [row["id"] for row in table if row["waiver"].startswith("waived:")]
    status = 0
    if len(waivers) > MAX_WAIVED:
        print(f"mutants: {len(waivers)} rows waived (rows {', '.join(waivers)}), "
              f"more than {MAX_WAIVED}")
        status = 1
    for line in broken:
        print(f"mutants: {line}")
        status = 1
    failing = sum(counts[verdict] for verdict in ("survived", "gone", "no-build", "timeout", "error"))
    if failing:
        print(f"mutants: {failing} rows neither killed, proved, waived nor listed")
        status = 1
    return status


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    draw_parser = sub.add_parser("draw")
    draw_parser.add_argument("units", nargs="+", help="unit:share:tests[:file-regex]")
    run_parser = sub.add_parser("run")
    run_parser.add_argument("--jobs", type=int, default=4)
    run_parser.add_argument("--all", action="store_true", help="every row of the table")
    run_parser.add_argument("--ids", nargs="+", default=[], help="rows by id, beside any units")
    run_parser.add_argument("units", nargs="*")
    args = parser.parse_args()
    return draw(args) if args.command == "draw" else run(args)


if __name__ == "__main__":
    sys.exit(main())
