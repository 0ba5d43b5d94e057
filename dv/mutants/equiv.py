#!/usr/bin/env python3
"""Prove the mutants listed in equivalent.txt equal to the RTL."""

import pathlib
import shutil
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
# a mutated line that moved by at most this many lines is still the same line
MOVE_LIMIT = 40
HERE = pathlib.Path(__file__).resolve().parent
BUILD = ROOT / "build" / "mutants_equiv"

# Yosys's equivalence passes, which eqy also builds on; eqy's partitioned run did not finish
# within fifteen minutes on the datapath's normaliser or on the host's register arrays
SCRIPT = """read_slang --allow-toplevel-iface-ports --top {top} {common} {gold_files}
prep -top {top} -flatten
memory_map
opt_clean
rename {top} gold
design -stash gold
read_slang --allow-toplevel-iface-ports --top {top} {common} {gate_files}
prep -top {top} -flatten
memory_map
opt_clean
rename {top} gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make gold gate equiv
hierarchy -top equiv
equiv_struct
equiv_simple -seq 2
equiv_induct
equiv_status -assert
"""


def main():
    rows = {line.split("\t")[0]: line.split("\t")
            for line in (HERE / "mutants.tsv").read_text().splitlines()[1:] if line.strip()}
    failed = 0
    for line in (HERE / "equivalent.txt").read_text().splitlines():
        if not line.strip() or line.startswith("#"):
            continue
        ident, top, flist = line.split()[:3]
        _, _, _, name, number, old, new, _ = rows[ident]
        work = BUILD / ident
        shutil.rmtree(work, ignore_errors=True)
        (work / "gate").mkdir(parents=True)
        files = [entry.strip() for entry in (ROOT / flist).read_text().splitlines()
                 if entry.strip()]
        gate_files = []
        for entry in files:
            target = work / "gate" / pathlib.Path(entry).name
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
            target.write_text("".join(text))
            gate_files.append(str(target))
        config = work / "proof.ys"
        config.write_text(SCRIPT.format(
            top=top,
            common=" ".join(str(ROOT / entry.strip()) for entry in
                            (ROOT / "rtl/common/sid_common.f").read_text().splitlines()
                            if entry.strip()), gold_files=" ".join(str(ROOT / entry) for entry in files),
            gate_files=" ".join(gate_files)))
        result = subprocess.run(["yosys", "-q", "-l", str(work / "proof.log"), str(config)],
                                cwd=work, capture_output=True, text=True)
        log = (work / "proof.log").read_text() if (work / "proof.log").exists() else ""
        proved = result.returncode == 0 and "Equivalence successfully proven!" in log
        print(f"{ident} {'proved equivalent' if proved else 'NOT proved'}")
        failed += 0 if proved else 1
    print(f"{0 if failed else 1} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
