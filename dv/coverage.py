#!/usr/bin/env python3
"""Line and branch coverage of the RTL from the Verilator runs of the test list."""

import argparse
import collections
import os
import pathlib
import re
import shutil
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parent.parent
sys.path.insert(0, str(ROOT / "dv"))
from run_tests import read_known, read_list  # noqa: E402

UNBUILT_RE = re.compile(r"^unbuilt\s+(\S+)\s+(\S.*)$")
LINES_RE = re.compile(r'^lines\s+(\S+):(\d+)(?:-(\d+))?\s+"([^"]+)"\s+(\S.*)$')
COVER_RE = re.compile(r"^[ \t]*(\w+)[ \t]*:\s*cover[ \t]+property\b", re.MULTILINE)
PLAN_ROW_RE = re.compile(r"^\s*\* - (\S.*)$")
PLAN_TOKEN_RE = re.compile(r"``([^`]+)``")
PROOF_RE = re.compile(r"^make formal-([\w-]+)$")


class CheckError(Exception):
    pass


def run(command, **kwargs):
    return subprocess.run(command, cwd=ROOT, capture_output=True, text=True, **kwargs)


def read_exclusions(path):
    unbuilt = []
    ranges = []
    for number, raw in enumerate(path.read_text().splitlines(), 1):
        line = raw.strip()
        if not line or line.startswith("#"):
            continue
        match = UNBUILT_RE.match(line)
        if match:
            unbuilt.append(dict(path=match[1], reason=match[2], line=number))
            continue
        match = LINES_RE.match(line)
        if match:
            first = int(match[2])
            last = int(match[3] or match[2])
            ranges.append(dict(path=match[1], first=first, last=last, anchor=match[4],
                               reason=match[5], line=number))
            continue
        raise CheckError(f"{path}:{number}: entry without kind, location or reason: {line}")
    return unbuilt, ranges


def source_lines(name, snapshot):
    # the copy taken when the run started matches the data better than a file edited since
    for source in (snapshot / name, ROOT / name):
        if source.exists():
            return source.read_text().splitlines()
    return None


def place_range(entry, snapshot):
    # follow a moved range by its anchor text, which must stay unique in the file
    text = source_lines(entry["path"], snapshot)
    if text is None:
        raise CheckError(f"exclusion line {entry['line']}: {entry['path']} does not exist")
    first = entry["first"]
    if first <= len(text) and entry["anchor"] in text[first - 1]:
        return first, entry["last"]
    hits = [index + 1 for index, body in enumerate(text) if entry["anchor"] in body]
    if len(hits) != 1:
        raise CheckError(f"exclusion line {entry['line']}: anchor \"{entry['anchor']}\" found "
                         f"{len(hits)} times in {entry['path']}, cannot place the range")
    return hits[0], hits[0] + entry["last"] - first


def checker_files():
    files = set()
    for listing in ROOT.glob("rtl/*/*_sva.f"):
        for word in listing.read_text().split():
            if word.endswith(".sv"):
                files.add(word)
    return files


def design_modules(checkers):
    # a module without procedural code or conditionals has no point to count
    files = []
    for source in sorted(ROOT.glob("rtl/**/*.sv")):
        name = str(source.relative_to(ROOT))
        if name in checkers:
            continue
        text = re.sub(r"//[^\n]*|/\*.*?\*/", "", source.read_text(), flags=re.DOTALL)
        if re.search(r"^\s*module\b", text, re.MULTILINE):
            files.append((name, bool(re.search(r"\balways|\bfunction\b|\?", text))))
    return files


def line_span(text):
    numbers = set()
    for part in text.split(","):
        first, _, last = part.partition("-")
        numbers.update(range(int(first), int(last or first) + 1))
    return numbers


def read_coverage(points):
    # one figure per source point, summed over instances and tests
    lines = collections.defaultdict(dict)
    branches = collections.defaultdict(collections.Counter)
    for point in points:
        name = point.get("f")
        kind = point.get("t")
        # a branch point stands for the lines of its body
        if kind in ("line", "branch") and (kind == "line" or point.get("S")):
            for number in line_span(point.get("S") or point["l"]):
                lines[name][number] = lines[name].get(number, 0) + point["count"]
        if kind == "branch":
            branches[name][(int(point["l"]), int(point.get("n", 0)), point.get("o", ""))] += \
                point["count"]
    return lines, {name: [(key[0], key[2], count) for key, count in sorted(found.items())]
                   for name, found in branches.items()}


def read_points(path):
    points = []
    for row in path.read_text().splitlines():
        if not row.startswith("C '"):
            continue
        key, _, count = row[3:].rpartition("' ")
        fields = {}
        for item in key.split("\x01"):
            if "\x02" in item:
                name, value = item.split("\x02", 1)
                fields[name] = value
        fields["count"] = int(count)
        points.append(fields)
    return points


def user_counts(points):
    counts = collections.Counter()
    for point in points:
        if point.get("page", "").startswith("v_user"):
            counts[(point.get("f"), point.get("o"))] += point["count"]
    return counts


def cover_points(merged, per_test):
    # labelled cover properties in the sources, and any other user point the data holds
    declared = {}
    for source in sorted(list(ROOT.glob("rtl/**/*.sv")) + list(ROOT.glob("dv/**/*.sv*"))):
        text = source.read_text()
        for match in COVER_RE.finditer(text):
            number = text.count("\n", 0, match.start()) + 1
            declared[(str(source.relative_to(ROOT)), match[1])] = number
    totals = user_counts(merged)
    for key in totals:
        declared.setdefault(key, 0)
    result = []
    for (name, label), number in sorted(declared.items()):
        count = totals.get((name, label))
        tests = [test for test, counts in per_test.items() if counts.get((name, label))]
        result.append((name, label, number, count, tests))
    return result


def read_plan(path, tests, declared):
    # rows of the plan's tables: the cover labels and proofs each names, and its tests
    rows = []
    if not path.exists():
        raise CheckError(f"{shown(path)} does not exist")
    for raw in path.read_text().splitlines():
        match = PLAN_ROW_RE.match(raw)
        if match:
            rows.append(dict(row=match[1].strip(), tokens=[]))
        elif rows and raw.startswith("  "):
            rows[-1]["tokens"].extend(PLAN_TOKEN_RE.findall(raw))
    names = {test["name"] for test in tests}
    labels = {}
    proofs = set()
    for row in rows:
        named_tests = [token for token in row["tokens"] if token in names]
        for token in row["tokens"]:
            proof = PROOF_RE.match(token)
            if proof:
                proofs.add(proof[1])
            elif token.startswith("cover_") or token in declared:
                labels.setdefault(token, dict(row=row["row"], tests=[]))["tests"] += named_tests
    return labels, proofs


def formal_runs():
    text = (ROOT / "Makefile").read_text()
    match = re.search(r"^FORMAL_RUNS\s*:=\s*(.*)$", text, re.MULTILINE)
    return set(match[1].split()) if match else set()


def ranges_of(numbers, known):
    # join uncovered lines separated only by lines without a coverage point
    result = []
    ordered = sorted(known)
    position = {number: index for index, number in enumerate(ordered)}
    for number in sorted(numbers):
        if result and position[number] == position[result[-1][1]] + 1:
            result[-1][1] = number
        else:
            result.append([number, number])
    return result


def shown(path):
    try:
        return str(path.relative_to(ROOT))
    except ValueError:
        return str(path)


def percent(hit, total):
    return f"{100.0 * hit / total:6.1f}%" if total else "     -"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--list", default="dv/tests.txt")
    parser.add_argument("--known", default="dv/known_failures.txt")
    parser.add_argument("--exclusions", default="dv/coverage_exclusions.txt")
    parser.add_argument("--plan", default="doc/test_plan.rst")
    parser.add_argument("--only", default="",
                        help="comma-separated tests of the list to report on, as make test ONLY")
    parser.add_argument("--build", default="build/coverage")
    parser.add_argument("--seed", default="1")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--target", type=float, default=90.0)
    parser.add_argument("--no-run", action="store_true",
                        help="report on the data of a previous run")
    options = parser.parse_args()

    build = ROOT / options.build
    build.mkdir(parents=True, exist_ok=True)
    tests = read_list(ROOT / options.list)
    subset = ""
    if options.only:
        names = options.only.split(",")
        unknown = [name for name in names if name not in {test["name"] for test in tests}]
        if unknown:
            print("coverage: not in the list: " + ", ".join(unknown))
            return 1
        all_tests = tests
        tests = [test for test in tests if test["name"] in names]
        subset = f", subset of {len(tests)} of {len(all_tests)}"
    report = []
    failures = []

    # runs
    runner_status = "not run (--no-run)"
    snapshot = build / "src"
    if not options.no_run:
        for stale in build.glob("cov_*.dat"):
            stale.unlink()
        shutil.rmtree(snapshot, ignore_errors=True)
        for source in ROOT.glob("rtl/**/*.sv"):
            copy = snapshot / source.relative_to(ROOT)
            copy.parent.mkdir(parents=True, exist_ok=True)
            shutil.copyfile(source, copy)
        command = [sys.executable, "dv/run_tests.py", "--list", options.list,
                   "--seed", options.seed, "--jobs", str(options.jobs), "--build", options.build]
        if options.only:
            command += ["--only", options.only]
        result = subprocess.run(command, cwd=ROOT, env=dict(os.environ, COVERAGE="1"),
                                capture_output=True, text=True)
        (build / "tests.log").write_text(result.stdout + result.stderr)
        failed = [row for row in result.stdout.splitlines() if row.startswith("FAIL")]
        runner_status = "all passed" if result.returncode == 0 else \
            f"exit {result.returncode}, {len(failed)} failed (see tests.log)"

    # merge
    # a test listed as a known Verilator failure may stop before it writes its data
    known = read_known(ROOT / options.known)
    expected = [build / f"cov_{test['name']}.dat" for test in tests]
    excused = [test["name"] for test, path in zip(tests, expected)
               if not path.exists() and f"verilator:{test['name']}" in known]
    missing = [shown(path) for test, path in zip(tests, expected)
               if not path.exists() and test["name"] not in excused]
    if missing:
        failures.append("missing coverage data: " + ", ".join(missing))
    present = [str(path) for path in expected if path.exists()]
    merged = build / "merged.dat"
    info = build / "merged.info"
    for stale in (merged, info):
        if stale.exists():
            stale.unlink()
    if present:
        result = run(["verilator_coverage", "--write", str(merged), *present])
        if result.returncode != 0 or not merged.exists():
            failures.append("merge failed: " + (result.stderr.strip() or "no merged file"))
        else:
            result = run(["verilator_coverage", "--write-info", str(info), str(merged)])
            if result.returncode != 0 or not info.exists():
                failures.append("info file failed: " + (result.stderr.strip() or "not written"))
            shutil.rmtree(build / "annotated", ignore_errors=True)
            run(["verilator_coverage", "--annotate", str(build / "annotated"), str(merged)])
    if not info.exists():
        failures.append("no merged coverage, nothing measured")
        print("\n".join(f"coverage: {text}" for text in failures))
        return 1

    # sources under measure
    checkers = checker_files()
    merged_points = read_points(merged)
    line_counts, branch_counts = read_coverage(merged_points)
    design = {name for name in line_counts if name.startswith("rtl/") and name not in checkers}
    try:
        unbuilt, ranges = read_exclusions(ROOT / options.exclusions)
        placed = [(entry, *place_range(entry, snapshot)) for entry in ranges]
    except (CheckError, FileNotFoundError) as error:
        print(f"coverage: {error}")
        return 1

    unbuilt_notes = []
    structural_notes = []
    stale_notes = []
    for name, has_code in design_modules(checkers):
        if name in design:
            continue
        entry = next((item for item in unbuilt if name.startswith(item["path"])), None)
        if not has_code:
            structural_notes.append(name)
        elif entry is not None:
            unbuilt_notes.append(f"{name}  ({entry['reason']})")
        else:
            failures.append(f"{name} has no coverage point and no exclusion says why")
    for entry in unbuilt:
        if any(name.startswith(entry["path"]) for name in design):
            stale_notes.append(f"line {entry['line']}: {entry['path']} is built now and counted")

    excluded = collections.defaultdict(set)
    for entry, first, last in placed:
        numbers = set(range(first, last + 1))
        if entry["path"] in line_counts and not numbers & set(line_counts[entry["path"]]):
            stale_notes.append(f"line {entry['line']}: {entry['path']}:{first}-{last} "
                               "holds no point")
        excluded[entry["path"]] |= numbers

    # figures
    units = collections.OrderedDict()
    files = {}
    for name in sorted(design):
        skip = excluded.get(name, set())
        lines = {number: count for number, count in line_counts[name].items() if number not in skip}
        branches = [item for item in branch_counts.get(name, []) if item[0] not in skip]
        files[name] = (lines, branches, len(line_counts[name]) - len(lines)
                       + len(branch_counts.get(name, [])) - len(branches))
        unit = name.split("/")[1]
        figures = units.setdefault(unit, [0, 0, 0, 0, 0])
        figures[0] += sum(1 for count in lines.values() if count)
        figures[1] += len(lines)
        figures[2] += sum(1 for item in branches if item[2])
        figures[3] += len(branches)
        figures[4] += files[name][2]
    total = [sum(figures[index] for figures in units.values()) for index in range(5)]

    report.append(f"tests: {len(tests)} of {options.list}{subset}, seed {options.seed}, "
                  f"runner {runner_status}")
    report.append(f"data: {len(present)} of {len(expected)} coverage files merged into "
                  f"{shown(merged)}")
    if excused:
        report.append("no data from known failures: " + ", ".join(excused))
    report.append("")
    report.append(f"{'unit':10s} {'lines':>13s} {'':>7s} {'branches':>13s} {'':>7s} "
                  f"{'excluded':>8s}")
    for unit, figures in list(units.items()) + [("total", total)]:
        report.append(f"{unit:10s} {figures[0]:6d}/{figures[1]:<6d} "
                      f"{percent(figures[0], figures[1])} "
                      f"{figures[2]:6d}/{figures[3]:<6d} "
                      f"{percent(figures[2], figures[3])} {figures[4]:8d}")
    report.append("")

    if unbuilt_notes:
        report.append("not built by any test (excluded):")
        report.extend(f"  {note}" for note in unbuilt_notes)
        report.append("")
    changed = [str(copy.relative_to(snapshot)) for copy in sorted(snapshot.glob("rtl/**/*.sv"))
               if not (ROOT / copy.relative_to(snapshot)).exists()
               or (ROOT / copy.relative_to(snapshot)).read_bytes() != copy.read_bytes()]
    if changed:
        report.append("changed during the run, figures are for the copy in "
                      f"{shown(snapshot)}: " + ", ".join(changed))
        report.append("")
    if structural_notes:
        report.append("structural only, no point to count: " + ", ".join(structural_notes))
        report.append("")
    if placed:
        report.append("excluded lines:")
        for entry, first, last in placed:
            where = f"{entry['path']}:{first}" + (f"-{last}" if last != first else "")
            report.append(f"  {where}  ({entry['reason']})")
        report.append("")
    if stale_notes:
        report.append("exclusions that no longer apply:")
        report.extend(f"  {note}" for note in stale_notes)
        report.append("")
        failures.append(f"{len(stale_notes)} exclusions no longer apply and must go")

    report.append("uncovered lines and branches:")
    for name, (lines, branches, _) in files.items():
        text = source_lines(name, snapshot) or []
        missed = [number for number, count in lines.items() if not count]
        spans = ranges_of(missed, lines)
        missed_lines = set(missed)
        partial = sorted({(number, kind) for number, kind, count in branches
                          if not count and number not in missed_lines})
        if not spans and not partial:
            continue
        report.append(f"  {name}")
        for first, last in spans:
            body = text[first - 1].strip() if first <= len(text) else ""
            where = f"{first}-{last}" if last != first else f"{first}"
            report.append(f"    line   {where:11s} {body[:70]}")
        for number, kind in partial:
            body = text[number - 1].strip() if number <= len(text) else ""
            report.append(f"    branch {number:<5d} {kind:5s} {body[:64]}")
    report.append("")

    # every declared point must be hit, and the plan and the sources must name the same points
    report.append("cover points:")
    per_test = {pathlib.Path(path).stem[4:]: user_counts(read_points(pathlib.Path(path)))
                for path in present}
    covers = cover_points(merged_points, per_test)
    declared = {label for _, label, _, _, _ in covers}
    try:
        planned, proofs = read_plan(ROOT / options.plan, tests if not options.only else all_tests,
                                    declared)
    except CheckError as error:
        planned, proofs = {}, set()
        failures.append(f"test plan: {error}")
    unhit = []
    for name, label, number, count, hitting in covers:
        state = "not built" if count is None else ("hit" if count else "NOT HIT")
        figure = "" if count is None else f" {count} times in {len(hitting)} tests"
        row = planned.get(label, {}).get("row", "not in the plan")
        report.append(f"  {state:9s} {label}{figure}  {name}:{number}  [{row}]")
        if hitting:
            # a known failure still ran the case; the report says so beside its name
            marked = [f"{test} (known failure)" if f"verilator:{test}" in known else test
                      for test in hitting]
            shown_tests = ", ".join(marked[:8]) + (f" and {len(marked) - 8} more"
                                                   if len(marked) > 8 else "")
            report.append(f"            by {shown_tests}")
        elif label in planned:
            silent = [test for test in planned[label]["tests"] if test in excused]
            if silent:
                report.append("            no data from its plan tests " + ", ".join(silent)
                              + " (known failures on Verilator)")
        if not count:
            unhit.append(label)
    if not covers:
        report.append("  none declared")
    if unhit:
        failures.append(f"{len(unhit)} cover points not hit or not built: " + ", ".join(unhit))
    unplanned = sorted(declared - set(planned))
    if unplanned:
        failures.append("cover points missing from the test plan: " + ", ".join(unplanned))
    undeclared = sorted(label for label in planned
                        if label.startswith("cover_") and label not in declared)
    if undeclared:
        failures.append("test plan names undeclared cover points: " + ", ".join(undeclared))
    unknown_proofs = sorted(proofs - formal_runs())
    if unknown_proofs:
        failures.append("test plan names proofs that make does not run: "
                        + ", ".join(f"formal-{run}" for run in unknown_proofs))
    report.append(f"  {len(covers)} declared, {len(covers) - len(unhit)} hit, "
                  f"{len(planned)} named by the plan with {len(proofs)} proofs")
    report.append("")

    for index, kind in ((0, "lines"), (2, "branches")):
        if not total[index + 1]:
            failures.append(f"no {kind} measured")
        elif 100.0 * total[index] / total[index + 1] < options.target:
            failures.append(f"{kind} {100.0 * total[index] / total[index + 1]:.1f}% "
                            f"below the {options.target:g}% target")
    report.append("result: " + ("PASS" if not failures else "FAIL"))
    report.extend(f"  {text}" for text in failures)

    summary = build / "summary.txt"
    summary.write_text("\n".join(report) + "\n")
    print("\n".join(report))
    print(f"summary in {shown(summary)}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
