#!/usr/bin/env python3
"""Check the layout's sign-off figures and the router's DRC report."""

import argparse
import pathlib
import re
import sys

NUMBER = r"(-?[0-9]+(?:\.[0-9]+)?(?:e[+-]?[0-9]+)?)"
SIGNOFF_LINES = {
    "slack": re.compile(rf"slack (\w+) (setup|hold) worst {NUMBER} total {NUMBER}$"),
    "violations": re.compile(r"violations (\w+) ([0-9]+)$"),
    "cells": re.compile(r"cells ([0-9]+)$"),
    "macros": re.compile(r"macros ([0-9]+)$"),
    "physical_cells": re.compile(r"physical_cells ([0-9]+)$"),
    "area": re.compile(rf"area cells {NUMBER} macros {NUMBER} core {NUMBER} die {NUMBER} x {NUMBER}$"),
    "utilization": re.compile(rf"utilization {NUMBER}$"),
    "nets": re.compile(r"nets ([0-9]+) unrouted ([0-9]+)$"),
}
VIOLATION_KINDS = ("setup", "hold", "max_slew", "max_capacitance", "max_fanout")

# the router writes one block per violation: a type line, then its sources and box
DRC_START = re.compile(r"\s*violation type: (.+)$")
DRC_DETAIL = re.compile(r"\s*(srcs:.*|bbox = .*|congestion information:.*|.+: .+)$")


def read(path, problems):
    if not path.is_file():
        problems.append(f"missing report {path}")
        return None
    return path.read_text().splitlines()


def check_signoff(lines, corners, macros, problems):
    found = len(problems)
    seen = {}
    for line in lines:
        for name, pattern in SIGNOFF_LINES.items():
            match = pattern.match(line.strip())
            if match:
                seen.setdefault(name, []).append(match.groups())
                break
        else:
            problems.append(f"signoff.rpt: unparsed line: {line}")
    for name in SIGNOFF_LINES:
        if name not in seen:
            problems.append(f"signoff.rpt: no {name} line")
    if len(problems) > found:
        return

    slacks = {(corner, check): (float(worst), float(total))
              for corner, check, worst, total in seen["slack"]}
    for corner in corners:
        for check in ("setup", "hold"):
            if (corner, check) not in slacks:
                problems.append(f"no {check} slack at corner {corner}")
                continue
            worst, total = slacks[(corner, check)]
            print(f"{corner} {check}: worst slack {worst:.1f} ps, total negative slack {total:.1f} ps")
            if worst >= 1e29:
                problems.append(f"no {check} path is timed at {corner}")
            elif worst < 0:
                problems.append(f"negative {check} slack {worst:.1f} ps at {corner}")
    counts = {kind: int(count) for kind, count in seen["violations"]}
    for kind in VIOLATION_KINDS:
        if kind not in counts:
            problems.append(f"no count of {kind} violations")
        elif counts[kind] > 0:
            problems.append(f"{counts[kind]} {kind} violations")

    cells = int(seen["cells"][0][0])
    macro_count = int(seen["macros"][0][0])
    cell_area, macro_area, core_area, width, height = map(float, seen["area"][0])
    utilization = float(seen["utilization"][0][0])
    nets, unrouted = map(int, seen["nets"][0])
    print(f"cells {cells}, macros {macro_count}, fill and tap cells {seen['physical_cells'][0][0]}")
    print(f"area: cells {cell_area:.0f} um2, macros {macro_area:.0f} um2, core {core_area:.0f} um2, "
          f"die {width:.1f} x {height:.1f} um, utilization {utilization:.1f} %")
    print(f"nets {nets}, unrouted {unrouted}")
    if cells == 0:
        problems.append("no cells")
    if macro_count != macros:
        problems.append(f"{macro_count} macros, {macros} expected")
    if unrouted > 0:
        problems.append(f"{unrouted} nets unrouted")


def check_drc(lines, problems):
    count = 0
    for line in lines:
        if not line.strip():
            continue
        if DRC_START.match(line):
            count += 1
        elif not (count and DRC_DETAIL.match(line)):
            problems.append(f"5_route_drc.rpt: unparsed line: {line}")
    print(f"router DRC violations {count}")
    if count:
        problems.append(f"{count} router DRC violations")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--reports", required=True, type=pathlib.Path)
    parser.add_argument("--corners", nargs="+", default=["WC", "BC"])
    parser.add_argument("--macros", type=int, required=True)
    args = parser.parse_args()

    problems = []
    signoff = read(args.reports / "signoff.rpt", problems)
    if signoff is not None:
        check_signoff(signoff, args.corners, args.macros, problems)
    drc = read(args.reports / "5_route_drc.rpt", problems)
    if drc is not None:
        check_drc(drc, problems)

    for problem in problems:
        print(f"FAIL: {problem}")
    print("layout reports: " + ("FAILED" if problems else "met"))
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
