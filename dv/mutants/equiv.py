#!/usr/bin/env python3
"""Prove the mutants listed in equivalent.txt equal to the RTL with eqy."""

import argparse
import os
import pathlib
import shutil
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parents[2]
# a mutated line that moved by at most this many lines is still the same line
MOVE_LIMIT = 40
HERE = pathlib.Path(__file__).resolve().parent

READ = """[{side}]
read_slang --allow-toplevel-iface-ports --top {top}{overrides} {files}
prep -top {top}
memory_map
opt_clean

"""
# one partition per signal rather than per bit, to cut the per-partition start-up time
COLLECT = """[collect *]
join *

"""
# Each partition is proved by k-induction (a base case of depth steps, then the induction step).
# Registers start unknown, and a gold value still unknown before its reset matches any gate value.
STRATEGY = """[strategy sby]
use sby
depth {depth}
engine smtbmc yices
timeout {timeout}
"""


def mutate(ident, name, number, old, new, files, gate_dir):
    gate_files = []
    found = False
    for entry in files:
        target = gate_dir / pathlib.Path(entry).name
        text = (ROOT / entry).read_text().splitlines(keepends=True)
        if entry == name:
            index = int(number) - 1
            matches = [i for i, line in enumerate(text) if line.strip() == old]
            matches = [i for i in matches if abs(i - index) <= MOVE_LIMIT]
            if not matches:
                sys.exit(f"{ident}: the line of {name} is gone")
            index = min(matches, key=lambda i: abs(i - index))
            indent = text[index][: len(text[index]) - len(text[index].lstrip())]
            text[index] = indent + new + "\n"
            found = True
        target.write_text("".join(text))
        gate_files.append(str(target))
    if not found:
        sys.exit(f"{ident}: {name} is not in the file list")
    return gate_files


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default=str(ROOT / "build" / "mutants_equiv"))
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--depth", type=int, default=4)
    # seconds per partition; a partition that runs out of time is undecided and fails the proof
    parser.add_argument("--timeout", type=int, default=600)
    parser.add_argument("--only", default="")
    args = parser.parse_args()
    only = set(args.only.split(",")) - {""}

    rows = {line.split("\t")[0]: line.split("\t")
            for line in (HERE / "mutants.tsv").read_text().splitlines()[1:] if line.strip()}
    common = [entry.strip() for entry in (ROOT / "rtl/common/sid_common.f").read_text().splitlines()
              if entry.strip()]
    build = pathlib.Path(args.build).resolve()
    failed = 0
    passed = 0
    for line in (HERE / "equivalent.txt").read_text().splitlines():
        if not line.strip() or line.startswith("#"):
            continue
        ident, top, flist = line.split()[:3]
        # a top written as module:NAME=VALUE,... is proved with those parameters
        top, _, settings = top.partition(":")
        overrides = "".join(f" -G {setting}" for setting in settings.split(",") if setting)
        if only and ident not in only:
            continue
        _, _, _, name, number, old, new, _ = rows[ident]
        work = build / ident
        shutil.rmtree(work, ignore_errors=True)
        (work / "gate").mkdir(parents=True)
        files = [entry.strip() for entry in (ROOT / flist).read_text().splitlines() if entry.strip()]
        gate_files = mutate(ident, name, number, old, new, files, work / "gate")

        # per-mutant match and partition rules
        rules = HERE / f"{ident}.eqy"
        config = work / f"{ident}.eqy"
        config.write_text(
            READ.format(side="gold", top=top, overrides=overrides,
                        files=" ".join(str(ROOT / entry) for entry in common + files)) +
            READ.format(side="gate", top=top, overrides=overrides,
                        files=" ".join([str(ROOT / entry) for entry in common] + gate_files)) +
            COLLECT + (rules.read_text() + "\n" if rules.exists() else "") +
            STRATEGY.format(depth=args.depth, timeout=args.timeout))

        start = time.monotonic()
        result = subprocess.run(["eqy", "-f", "-j", str(args.jobs), "-d", str(work / "run"),
                                 str(config)],
                                cwd=work, capture_output=True, text=True,
                                env=dict(os.environ, TMPDIR=os.environ.get("TMPDIR", "/tmp")))
        seconds = time.monotonic() - start
        (work / "eqy.log").write_text(result.stdout + result.stderr)
        status = next((mark for mark in ("PASS", "FAIL", "UNKNOWN", "ERROR")
                       if (work / "run" / mark).exists()), "ERROR")
        partitions = sum(1 for text in result.stdout.splitlines() if "Proved equivalence" in text)
        proved = result.returncode == 0 and status == "PASS"
        verdict = "proved equivalent" if proved else f"NOT proved ({status})"
        print(f"{ident} {top} {verdict}, {partitions} partitions proved, {seconds:.0f} s")
        if proved:
            passed += 1
        else:
            failed += 1
    print(f"{passed} passed, {failed} failed")
    return 1 if failed or not passed else 0


if __name__ == "__main__":
    sys.exit(main())
