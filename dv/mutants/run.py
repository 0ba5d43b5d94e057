#!/usr/bin/env python3
"""Apply each mutant of the table to a copy of the tree and run its test."""

import argparse
import concurrent.futures
import os
import pathlib
import shutil
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv"))
from run_tests import read_times  # noqa: E402
# a mutated line that moved by at most this many lines is still the same line
MOVE_LIMIT = 40
TABLE = pathlib.Path(__file__).resolve().parent / "mutants.tsv"
WAIVED = pathlib.Path(__file__).resolve().parent / "waived.txt"
EQUIVALENT = pathlib.Path(__file__).resolve().parent / "equivalent.txt"


def run_one(row, build, timeout):
    ident, unit, kind, name, number, old, new, test = row
    copy = build / ident
    if copy.exists():
        shutil.rmtree(copy)
    copy.mkdir(parents=True)
    for part in ("rtl", "dv", "sw", "tools", "Makefile"):
        source = ROOT / part
        if source.is_dir():
            shutil.copytree(source, copy / part)
        else:
            shutil.copy(source, copy / part)
    target = copy / name
    lines = target.read_text().splitlines(keepends=True)
    index = int(number) - 1
    if index >= len(lines) or lines[index].strip() != old:
        # the file has moved on: take the line by its text when it is unique
        matches = [i for i, line in enumerate(lines) if line.strip() == old]
        matches = [i for i in matches if abs(i - index) <= MOVE_LIMIT]
        if not matches:
            return ident, "line gone", ""
        index = min(matches, key=lambda i: abs(i - index))
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + new + "\n"
    target.write_text("".join(lines))
    command = [sys.executable, "dv/run_tests.py", "--only", test, "--no-verilator",
               "--build", "build/mut", "--jobs", "1", "--timeout", str(timeout),
               "--stop-after-failure"]
    result = subprocess.run(command, cwd=copy, capture_output=True, text=True)
    logs = list((copy / "build/mut").glob("sim_*.log"))
    text = "".join(log.read_text() for log in logs)
    # the runner passes a listed test that failed only its listed checks, which is no kill
    if result.returncode == 0 and any(mark in text for mark in ("TEST PASSED", "TEST FAILED")):
        return ident, "survived", ""
    # a kill needs a simulation that ran: a build error or a time-out is no kill
    ran = any(mark in text for mark in ("TEST PASSED", "TEST FAILED", "ssert", "watchdog"))
    if ran and "timed out after" not in text:
        return ident, "killed", ""
    return ident, "no result", text[-400:]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build/mutants")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--units", default="")
    parser.add_argument("--only", default="", help="mutant ids, separated by commas")
    options = parser.parse_args()

    rows = [line.split("\t") for line in TABLE.read_text().splitlines()[1:] if line.strip()]
    if options.units:
        units = options.units.split(",")
        rows = [row for row in rows if row[1] in units]
    if options.only:
        wanted = options.only.split(",")
        rows = [row for row in rows if row[0] in wanted]
    waived = set()
    if WAIVED.exists():
        waived = {line.split()[0] for line in WAIVED.read_text().splitlines()
                  if line.strip() and not line.startswith("#")}
    for listed in (EQUIVALENT,):
        if listed.exists():
            waived |= {line.split()[0] for line in listed.read_text().splitlines()
                       if line.strip() and not line.startswith("#")}
    build = ROOT / options.build
    build.mkdir(parents=True, exist_ok=True)
    # the mutants with the longest runs start first, so that none of them is left running alone
    # at the end; the results are printed in the order of the table
    times = read_times(ROOT / "dv/test_times.txt")
    order = sorted(rows, key=lambda row: -sum(times.get(f"sim:{test}", 30.0)
                                               for test in row[7].split(",")))
    killed = failed = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=options.jobs) as pool:
        results = dict(zip((row[0] for row in order),
                           pool.map(lambda row: run_one(row, build, options.timeout), order)))
        for ident, state, detail in (results[row[0]] for row in rows):
            note = ""
            if state == "killed":
                killed += 1
            elif ident in waived and state == "survived":
                killed += 1
                note = " (waived or proved equivalent, see waived.txt and equivalent.txt)"
            else:
                failed += 1
            print(f"{ident} {state}{note} {detail}")
    print(f"{killed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
