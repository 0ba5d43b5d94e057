#!/usr/bin/env python3
"""Draw one-line RTL faults for a unit and add them to the mutant table."""

import argparse
import pathlib
import re
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = pathlib.Path(__file__).resolve().parent / "mutants.tsv"

# fixed operator list: (kind, pattern, replacement)
OPERATORS = [
    ("control", r"==", "!="),
    ("control", r"!=", "=="),
    ("control", r"&&", "||"),
    ("control", r"\|\|", "&&"),
    ("control", r"1'b1", "1'b0"),
    ("control", r"1'b0", "1'b1"),
    ("control", r"(?<![<>=!])>=(?!=)", ">"),
    ("control", r"(?<![<>=!])>(?![>=])", ">="),
    ("control", r"!(?!=)", ""),
    ("data", r"(?<![+])\+(?![+:])", "-"),
    ("data", r"(?<![-])-(?![-:>])", "+"),
    ("data", r"(?<![&])&(?![&])", "|"),
    ("data", r"(?<![|])\|(?![|])", "&"),
    ("data", r"\^", "&"),
    ("data", r">>>", ">>"),
    ("data", r"<<", ">>"),
]

SKIP = re.compile(r"^\s*(//|`|import|module|endmodule|input|output|parameter|localparam|logic|"
                  r"typedef|assert|cover|assume|end|begin|case|default)")


def candidate(text, kind):
    code = text.split("//", 1)[0]
    if not code.strip() or SKIP.match(code):
        return None
    # only the right-hand side of an assignment or a condition
    match = re.search(r"(<=|=(?!=)|\bif\s*\(|\?)", code)
    if not match:
        return None
    start = match.end() if match.group(0) in ("<=", "=") else match.start()
    for op_kind, pattern, replacement in OPERATORS:
        if op_kind != kind:
            continue
        found = re.search(pattern, code[start:])
        if found:
            position = start + found.start()
            new = code[:position] + replacement + code[position + len(found.group(0)):]
            rest = text[len(code):]
            return new + rest
    return None


def added_lines(commit, name):
    diff = subprocess.run(["git", "diff", "-U0", commit, "--", name], cwd=ROOT,
                          capture_output=True, text=True, check=True).stdout
    numbers = set()
    for match in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", diff, re.MULTILINE):
        start, count = int(match.group(1)), int(match.group(2) or 1)
        numbers.update(range(start, start + count))
    return numbers


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("unit")
    parser.add_argument("test")
    parser.add_argument("--control", type=int, required=True)
    parser.add_argument("--data", type=int, required=True)
    parser.add_argument("--since", default="",
                        help="draw only from lines added or changed after this commit")
    parser.add_argument("files", nargs="+")
    options = parser.parse_args()

    rows = TABLE.read_text().splitlines() if TABLE.exists() else [
        "id\tunit\tkind\tfile\tline\told\tnew\ttest"]
    used = [int(row.split("\t")[0][1:]) for row in rows[1:]]
    removed = (TABLE.parent / "removed.txt")
    if removed.exists():
        used += [int(line.split()[0][1:]) for line in removed.read_text().splitlines()
                 if line.strip() and not line.startswith("#")]
    next_id = max(used, default=0) + 1
    seen = {(row.split("\t")[3], row.split("\t")[4]) for row in rows[1:]}

    lines = []
    for name in options.files:
        text = (ROOT / name).read_text().splitlines()
        wanted_lines = added_lines(options.since, name) if options.since else None
        for number, line in enumerate(text, start=1):
            if wanted_lines is None or number in wanted_lines:
                lines.append(f"{name}\t{number}\t{line}")
    shuffled = subprocess.run(["shuf"], input="\n".join(lines), capture_output=True, text=True,
                              check=True).stdout.splitlines()

    wanted = {"control": options.control, "data": options.data}
    added = []
    for entry in shuffled:
        name, number, text = entry.split("\t", 2)
        if (name, number) in seen:
            continue
        for kind in ("control", "data"):
            if wanted[kind] == 0:
                continue
            new = candidate(text, kind)
            if new is not None and new != text:
                added.append(f"M{next_id:02d}\t{options.unit}\t{kind}\t{name}\t{number}\t"
                             f"{text.strip()}\t{new.strip()}\t{options.test}")
                next_id += 1
                wanted[kind] -= 1
                seen.add((name, number))
                break
        if not any(wanted.values()):
            break
    if any(wanted.values()):
        sys.exit(f"not enough candidate lines: {wanted}")
    TABLE.write_text("\n".join(rows + added) + "\n")
    print("\n".join(added))


if __name__ == "__main__":
    main()
