#!/usr/bin/env python3
"""Run the test list on the simulator and on Verilator and print the tally."""

import argparse
import concurrent.futures
import os
import pathlib
import shlex
import signal
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parent.parent


def read_list(path):
    tests = []
    for line in path.read_text().splitlines():
        line = line.split("#", 1)[0].strip()
        if not line:
            continue
        fields = line.split()
        if len(fields) < 3:
            sys.exit(f"{path}: bad line: {line}")
        name, flist, top = fields[:3]
        extra = fields[3:]
        c_files = [word for word in extra if word.endswith(".c")]
        random_init = [word.split("=", 1)[1] for word in extra if word.startswith("@random_init=")]
        plusargs = [word for word in extra if not word.endswith(".c") and not word.startswith("@")]
        tests.append(dict(name=name, flist=flist, top=top, c_files=c_files, plusargs=plusargs,
                          random_init=random_init[0] if random_init else ""))
    return tests


def read_known(path):
    known = {}
    if path.exists():
        for line in path.read_text().splitlines():
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            key, _, reason = line.partition(" ")
            known[key] = reason.strip()
    return known


def run_group(command, timeout):
    """Run a command in a process group of its own, so a time-out ends its compilers too."""
    with subprocess.Popen(command, cwd=ROOT, stdout=subprocess.PIPE, stderr=subprocess.PIPE,
                          text=True, start_new_session=True) as process:
        try:
            stdout, stderr = process.communicate(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.communicate()
            raise
    return subprocess.CompletedProcess(command, process.returncode, stdout, stderr)


def judge(result, log):
    text = result.stdout + result.stderr
    log.write_text(text)
    passed = (result.returncode == 0 and "TEST PASSED" in text and "TEST FAILED" not in text)
    return passed


def run_sim(test, build, template, seed, timeout):
    command = template.format(
        flist=test["flist"],
        top=test["top"],
        seed=seed,
        cfiles=" ".join(test["c_files"]),
        args=" ".join(test["plusargs"]),
    )
    if test["random_init"]:
        random_template = os.environ.get("SIM_RANDOM_INIT_TEMPLATE")
        if not random_template:
            log = build / f"sim_{test['name']}.log"
            log.write_text("SIM_RANDOM_INIT_TEMPLATE is not set\n")
            return False, log
        command += " " + random_template.format(seed=seed, module=test["random_init"])
    log = build / f"sim_{test['name']}.log"
    try:
        result = run_group(shlex.split(command), timeout)
    except subprocess.TimeoutExpired:
        log.write_text(f"timed out after {timeout} s\n")
        return False, log
    return judge(result, log), log


def build_verilator(key, test, build, timeout):
    mdir = build / f"vl_{key}"
    command = [
        "verilator", "--binary", "--timing", "--assert", "-Wno-fatal", "-Wno-lint", "-Wno-style",
        "-O1", "--x-assign", "unique", "--x-initial", "unique", "-j", "4",
        "-f", test["flist"], "--top-module", test["top"], "-Mdir", str(mdir),
        *test["c_files"],
    ]
    if os.environ.get("COVERAGE"):
        command += ["--coverage-line", "--coverage-user"]
    log = build / f"vl_build_{key}.log"
    try:
        result = run_group(command, timeout)
    except subprocess.TimeoutExpired:
        log.write_text(f"timed out after {timeout} s\n")
        return None
    log.write_text(result.stdout + result.stderr)
    if result.returncode != 0:
        return None
    return mdir / f"V{test['top']}"


def run_verilator(test, binary, build, seed, timeout):
    log = build / f"vl_{test['name']}.log"
    if binary is None:
        log.write_text("verilator build failed\n")
        return False, log
    command = [str(binary), f"+verilator+seed+{seed}", "+verilator+rand+reset+2", *test["plusargs"]]
    if os.environ.get("COVERAGE"):
        command.append(f"+verilator+coverage+file+{build}/cov_{test['name']}.dat")
    try:
        result = run_group(command, timeout)
    except subprocess.TimeoutExpired:
        log.write_text(f"timed out after {timeout} s\n")
        return False, log
    return judge(result, log), log


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--list", default="dv/tests.txt")
    parser.add_argument("--known", default="dv/known_failures.txt")
    parser.add_argument("--build", default="build/test")
    parser.add_argument("--seed", default="1")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--build-timeout", type=int, default=2400)
    parser.add_argument("--only", default="")
    parser.add_argument("--no-verilator", action="store_true")
    options = parser.parse_args()

    template = os.environ.get("SIM_TEMPLATE")
    if not template:
        sys.exit("SIM_TEMPLATE is not set (the Makefile sets it from tools/tools.mk)")

    build = ROOT / options.build
    build.mkdir(parents=True, exist_ok=True)
    tests = read_list(ROOT / options.list)
    if options.only:
        names = options.only.split(",")
        tests = [test for test in tests if test["name"] in names]
    known = read_known(ROOT / options.known)
    if not tests:
        sys.exit("no test selected")

    outcomes = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=options.jobs) as pool:
        # the Verilator builds are the longest steps, so they start first
        binaries = {}
        if not options.no_verilator:
            for test in tests:
                key = f"{test['top']}_{pathlib.Path(test['flist']).stem}"
                if key not in binaries:
                    binaries[key] = (pool.submit(build_verilator, key, test, build,
                                                 options.build_timeout), test)
        futures = {}
        for test in tests:
            futures[pool.submit(run_sim, test, build, template, options.seed,
                                options.timeout)] = ("sim", test)
        for future, (kind, test) in futures.items():
            outcomes[f"sim:{test['name']}"] = future.result()
        vl_futures = {}
        for test in tests if not options.no_verilator else []:
            key = f"{test['top']}_{pathlib.Path(test['flist']).stem}"
            binary = binaries[key][0].result()
            vl_futures[pool.submit(run_verilator, test, binary, build, options.seed,
                                   options.timeout)] = test
        for future, test in vl_futures.items():
            outcomes[f"verilator:{test['name']}"] = future.result()

    passed = failed = expected = 0
    for key in sorted(outcomes):
        ok, log = outcomes[key]
        if key in known:
            expected += 1
            state = "PASS (listed as known failure)" if ok else "KNOWN FAILURE"
            print(f"{state:32s} {key}  [{known[key]}]  {log}")
            if ok:
                passed += 1
            continue
        print(f"{'PASS' if ok else 'FAIL':32s} {key}  {log}")
        if ok:
            passed += 1
        else:
            failed += 1
    print(f"known failures run: {expected} (see README, known issues)")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
