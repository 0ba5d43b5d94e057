#!/usr/bin/env python3
"""Run the test list on the simulator and on Verilator and print the tally."""

import argparse
import concurrent.futures
import functools
import fcntl
import heapq
import itertools
import os
import pathlib
import re
import shlex
import shutil
import signal
import subprocess
import sys
import threading
import time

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
        shard_of = [word.split("=", 1)[1] for word in extra if word.startswith("@shard_of=")]
        plusargs = [word for word in extra if not word.endswith(".c") and not word.startswith("@")]
        tests.append(dict(name=name, flist=flist, top=top, c_files=c_files, plusargs=plusargs,
                          random_init=random_init[0] if random_init else "",
                          group=shard_of[0] if shard_of else ""))
    return tests


NUMBER_RE = re.compile(r"-?\d+(?:\.\d+)?")
LIMIT_RE = re.compile(r"\(limit (-?\d+(?:\.\d+)?)\)")


def combine_shards(group, logs):
    """The figures of a test run as shards: of each line that names the group, the largest value
    where the line gives a largest value and the sum otherwise. Returns the lines and the faults:
    a shard without a line that the others print, or a largest value above its limit."""
    forms = []
    seen = []
    for log in logs:
        text = log.read_text() if log.exists() else ""
        found = {}
        for line in text.splitlines():
            if line.startswith(f"{group}: "):
                form = NUMBER_RE.sub("#", line)
                if form not in found:
                    found[form] = NUMBER_RE.findall(line)
        seen.append(found)
        forms += [form for form in found if form not in forms]
    lines = []
    faults = []
    for form in forms:
        missing = [log.name for log, found in zip(logs, seen) if form not in found]
        if missing:
            faults.append(f"no line '{form}' in {', '.join(missing)}")
            continue
        columns = zip(*(found[form] for found in seen))
        largest = "largest" in form
        values = []
        for column in columns:
            numbers = [float(number) for number in column]
            total = max(numbers) if largest else sum(numbers)
            places = max(len(number.partition(".")[2]) for number in column)
            values.append(f"{total:.{places}f}")
        numbers = iter(values)
        line = NUMBER_RE.sub(lambda _: next(numbers), form.replace("#", "0"))
        lines.append(line)
        limit = LIMIT_RE.search(line)
        if largest and limit and float(values[0]) > float(limit[1]):
            faults.append(f"over the limit: {line}")
    if not forms:
        faults.append(f"no line of {group} in any shard")
    return lines, faults


def judge_groups(tests, outcomes, build):
    """One more outcome per simulator for each test run as shards, from the shards' logs."""
    groups = {}
    for test in tests:
        if test["group"]:
            groups.setdefault(test["group"], []).append(test["name"])
    for group, names in groups.items():
        for simulator in ("sim", "verilator"):
            keys = [f"{simulator}:{name}" for name in names]
            if not any(key in outcomes for key in keys):
                continue
            logs = [outcomes.get(key, (None, None))[1] or build / f"{key}.missing"
                    for key in keys]
            lines, faults = combine_shards(group, logs)
            summary = [f"{group} over {len(keys)} shards ({', '.join(names)}):"]
            summary += [f"  {line}" for line in lines] + [f"  fault: {fault}" for fault in faults]
            log = build / f"{'sim' if simulator == 'sim' else 'vl'}_{group}.log"
            log.write_text("\n".join(summary) + "\n")
            print("\n".join(f"{simulator}: {line}" for line in summary))
            passed = not faults and all(outcomes.get(key, (False,))[0] for key in keys)
            outcomes[f"{simulator}:{group}"] = (passed, log)


KNOWN_RE = re.compile(r'^(\S+)\s+"([^"]+)"\s+(\S.*)$')


def read_known(path):
    """Known failures by run, each a list of (pattern, reason), one for each waived check."""
    known = {}
    if path.exists():
        for line in path.read_text().splitlines():
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            match = KNOWN_RE.match(line)
            if not match:
                sys.exit(f"{path}: bad line, no quoted check pattern or no reason: {line}")
            key, pattern, reason = match.groups()
            try:
                compiled = re.compile(pattern)
            except re.error as error:
                sys.exit(f"{path}: bad pattern {pattern!r}: {error}")
            known.setdefault(key, []).append((compiled, reason))
    return known


# a failed check of the top-level testbench ("<time> ERROR <test>: <message>") or of a unit
# testbench ("ERROR: cycle <n>: <message>")
CHECK_RE = re.compile(r"^\s*\S+\s+ERROR \S+: (.*)$|^ERROR: cycle \d+: (.*)$")
# $error, $fatal and failed assertions of either simulator
SIMULATOR_ERROR_RE = re.compile(r"%Error|%Fatal|^(?:ERROR|FATAL): ")
SIMULATOR_FATAL_RE = re.compile(r"%Fatal|^FATAL: ")
ERROR_COUNT_RE = re.compile(r"\b(\d+) errors\b")


def judge_known(text, entries):
    """Whether a failed run failed only the listed checks: it ran to its verdict, every failed
    check matches a pattern, and the verdict counts exactly those. Returns the verdict, the
    matches of each pattern and what else went wrong."""
    matches = [0] * len(entries)
    problems = []
    lines = text.splitlines()
    verdicts = [index for index, line in enumerate(lines) if line.startswith("TEST FAILED")]
    for mark in ("timed out after", "ended by signal", "build failed", "watchdog"):
        if mark in text:
            problems.append(f"'{mark}' in the log")
    if len(verdicts) != 1:
        problems.append(f"{len(verdicts)} TEST FAILED lines")
        return False, matches, problems
    verdict = verdicts[0]
    matched = 0
    for line in lines[:verdict]:
        check = CHECK_RE.match(line)
        if check:
            message = check[1] if check[1] is not None else check[2]
            hits = [index for index, (pattern, _) in enumerate(entries) if pattern.search(message)]
            if hits:
                matches[hits[0]] += 1
                matched += 1
            else:
                problems.append(f"unlisted check: {message}")
        elif SIMULATOR_ERROR_RE.search(line):
            problems.append(f"error before the verdict: {line.strip()}")

    # the error count, then at most a $fatal and the simulator's stop after it
    count = None
    for line in lines[verdict + 1:]:
        if CHECK_RE.match(line):
            problems.append(f"check after the verdict: {line.strip()}")
        elif not SIMULATOR_ERROR_RE.search(line):
            continue
        elif count is None and ERROR_COUNT_RE.search(line):
            count = int(ERROR_COUNT_RE.search(line)[1])
        elif count is not None and (SIMULATOR_FATAL_RE.search(line) or "Verilog $stop" in line):
            continue
        else:
            problems.append(f"error after the verdict: {line.strip()}")
    if count is None:
        problems.append("no error count after TEST FAILED")
    elif count != matched:
        problems.append(f"the verdict counts {count} errors against {matched} listed checks")
    return not problems, matches, problems


def read_times(path):
    """Seconds per build and run from an earlier run, to start the longest first."""
    times = {}
    if path.exists():
        for line in path.read_text().splitlines():
            line = line.split("#", 1)[0].strip()
            if line:
                key, seconds = line.split()
                times[key] = float(seconds)
    return times


def write_times(path, times, note):
    lines = [f"# {note}"]
    lines += [f"{key} {seconds:.1f}" for key, seconds in sorted(times.items())]
    path.write_text("\n".join(lines) + "\n")


class LongestFirstPool:
    """Worker threads that always take the waiting task with the largest weight."""

    def __init__(self, workers):
        self.condition = threading.Condition()
        self.waiting = []
        self.order = itertools.count()
        self.closed = False
        self.threads = [threading.Thread(target=self.work, daemon=True) for _ in range(workers)]
        for thread in self.threads:
            thread.start()

    def submit(self, weight, function, *args):
        future = concurrent.futures.Future()
        with self.condition:
            heapq.heappush(self.waiting, (-weight, next(self.order), future, function, args))
            self.condition.notify()
        return future

    def work(self):
        while True:
            with self.condition:
                while not self.waiting and not self.closed:
                    self.condition.wait()
                if not self.waiting:
                    return
                _, _, future, function, args = heapq.heappop(self.waiting)
            if not future.set_running_or_notify_cancel():
                continue
            try:
                future.set_result(function(*args))
            except BaseException as error:  # pylint: disable=broad-except
                future.set_exception(error)

    def close(self):
        with self.condition:
            self.closed = True
            self.condition.notify_all()
        for thread in self.threads:
            thread.join()


def timed(times, key, function, *args):
    start = time.monotonic()
    result = function(*args)
    times[key] = time.monotonic() - start
    return result


def run_group(command, timeout, niceness=0):
    """Run a command in a process group of its own, so a time-out ends its compilers too."""
    # The group stays in this session. A session of its own would be a scheduler autogroup of its
    # own, and the kernel shares the processors evenly between autogroups whatever their job
    # counts and nice values, so a build with eight compilers got about the share of one run.
    if niceness:
        command = ["nice", "-n", str(niceness), *command]
    group = dict(process_group=0) if sys.version_info >= (3, 11) else dict(preexec_fn=os.setpgrp)
    with subprocess.Popen(command, cwd=ROOT, stdout=subprocess.PIPE, stderr=subprocess.PIPE,
                          text=True, **group) as process:
        try:
            stdout, stderr = process.communicate(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.communicate()
            raise
    return subprocess.CompletedProcess(command, process.returncode, stdout, stderr)


def judge(result, log):
    text = result.stdout + result.stderr
    if result.returncode < 0:
        text += f"ended by signal {-result.returncode}\n"
    log.write_text(text)
    passed = (result.returncode == 0 and "TEST PASSED" in text and "TEST FAILED" not in text
              and "%Error" not in text)
    return passed


def run_sim(test, build, template, seed, timeout, niceness):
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
        result = run_group(shlex.split(command), timeout, niceness)
    except subprocess.TimeoutExpired:
        log.write_text(f"timed out after {timeout} s\n")
        return False, log
    return judge(result, log), log


def take_build_slot(path):
    """Hold one of three build slots, the lock of the named file or of its siblings ending in .2
    and .3."""
    handles = [open(name, "a", encoding="utf-8")  # pylint: disable=consider-using-with
               for name in (path, path + ".2", path + ".3")]
    while True:
        for handle in handles:
            try:
                fcntl.flock(handle, fcntl.LOCK_EX | fcntl.LOCK_NB)
            except OSError:
                continue
            for other in handles:
                if other is not handle:
                    other.close()
            return handle
        time.sleep(5)


def coverage_config(build):
    """Keep line coverage to the design. The report counts no testbench or checker line, and
    their points made the builds longer. Cover properties are still counted in every file."""
    path = build / "coverage.vlt"
    path.write_text("`verilator_config\n"
                    + "".join(f'coverage_off -file "{pattern}"\n'
                              for pattern in ("dv/*", "*_checker.sv", "*_bind.sv")))
    return path


DEFINITION_RE = re.compile(r"^[A-Za-z].*?\b(\w+)\([^;]*\) \{$", re.MULTILINE)
RUNTIME_RE = re.compile(r"^VM_GLOBAL_(?:FAST|SLOW) \+= \\\n((?:  \S+ \\\n)*)", re.MULTILINE)
LIST_RE = re.compile(r"^(VM_CLASSES_(?:FAST|SLOW)) \+= \\\n((?:  \S+ \\\n)*)", re.MULTILINE)


def test_process(path):
    """Whether a generated file holds nothing but the coroutines of initial blocks, the test
    programs of a testbench."""
    names = DEFINITION_RE.findall(path.read_text())
    return bool(names) and all("___eval_initial__TOP__Vtiming" in name for name in names)


def pack(files, bins):
    """Files into at most the given number of groups of about equal size, largest first."""
    groups = [[0, []] for _ in range(max(1, min(bins, len(files))))]
    for size, name in sorted(files, reverse=True):
        smallest = min(groups, key=lambda group: group[0])
        smallest[0] += size
        smallest[1].append(name)
    return [names for _, names in groups if names]


def group_sources(mdir, model, groups):
    """Join the generated files into groups that the compile takes as one file each, as
    --output-groups does, but keep the test programs apart and compile them on the slow path.
    The design's evaluation takes nearly all of a run's time. The test programs are most of the
    code of the larger testbenches and compile in a third of the time without optimization: the
    top-level model took 743 s of processor time instead of 2,010, and its runs took as long."""
    classes = mdir / f"{model}_classes.mk"
    text = classes.read_text()
    lists = {name: body.split() for name, body in LIST_RE.findall(text)}
    lists = {name: [word for word in words if word != "\\"] for name, words in lists.items()}
    fast = []
    slow = []
    alone = {"fast": [], "slow": []}
    for name in lists.get("VM_CLASSES_FAST", []):
        path = mdir / f"{name}.cpp"
        if name.endswith("__main") or not path.exists():
            alone["fast"].append(name)
            continue
        entry = (path.stat().st_size, name)
        (slow if test_process(path) else fast).append(entry)
    for name in lists.get("VM_CLASSES_SLOW", []):
        path = mdir / f"{name}.cpp"
        if not path.exists():
            alone["slow"].append(name)
            continue
        slow.append((path.stat().st_size, name))
    # a byte on the slow path costs about half as much as one on the fast path
    fast_cost = sum(size for size, _ in fast)
    slow_cost = sum(size for size, _ in slow) / 2
    fast_bins = max(1, round(groups * fast_cost / max(1, fast_cost + slow_cost)))
    written = {}
    for kind, files, bins in (("fast", fast, fast_bins), ("slow", slow, groups - fast_bins)):
        written[kind] = list(alone[kind])
        for index, names in enumerate(pack(files, bins)):
            group = f"{model}__group_{kind}_{index}"
            (mdir / f"{group}.cpp").write_text("".join(f'#include "{name}.cpp"\n'
                                                       for name in names))
            written[kind].append(group)

    def replace(match):
        kind = "fast" if match[1].endswith("FAST") else "slow"
        return f"{match[1]} += \\\n" + "".join(f"  {name} \\\n" for name in written[kind])

    classes.write_text(LIST_RE.sub(replace, text))


def take_runtime(mdir, model, shared, make_options, timeout, niceness):
    """Copy the simulator's run-time objects from the first build with the same options, or
    compile them here and keep them for the builds that follow. Every model links the same
    objects, which took about 30 s of processor time in each build."""
    text = (mdir / f"{model}_classes.mk").read_text()
    objects = [f"{name}.o" for match in RUNTIME_RE.finditer(text) for name in match[1].split()
               if name != "\\"]
    shared.mkdir(parents=True, exist_ok=True)
    with open(shared / "lock", "a", encoding="utf-8") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        if all((shared / name).exists() for name in objects):
            for name in objects:
                shutil.copy(shared / name, mdir / name)
            return subprocess.CompletedProcess([], 0, "", "")
        result = run_group(["make", "-C", str(mdir), "-f", f"{model}.mk", *make_options,
                            *objects], timeout, niceness)
        if result.returncode == 0:
            for name in objects:
                shutil.copy(mdir / name, shared / name)
        return result


def build_verilator(key, test, build, timeout, jobs, niceness, coverage, optimize):
    mdir = build / f"vl_{key}"
    model = f"V{test['top']}"
    # Verilation and the C++ compile run apart, so that the memory of the first is free before
    # the second starts. The compile gets twice as many files as jobs, because one file per job
    # left a single large file compiling long after the others had ended.
    verilate = [
        "verilator", "--cc", "--exe", "--main", "--timing", "--assert", "-Wno-fatal", "-Wno-lint",
        "-Wno-style", "-O1", "--x-assign", "unique", "--x-initial", "unique",
        "--verilate-jobs", str(min(jobs, 4)),
        "-f", test["flist"], "--top-module", test["top"], "-Mdir", str(mdir),
        *test["c_files"],
    ]
    if coverage:
        verilate += ["--coverage-line", "--coverage-user", str(coverage)]
    # The fast path at -O1 compiled in 12 to 31% less time than at the default -Os and ran as
    # fast or faster. A model whose runs are short compiles without optimization, in less than
    # half the time, and runs several times slower. The slow path keeps the default of no
    # optimization.
    levels = ["OPT_FAST=-O1"] if optimize else ["OPT_FAST=-O0", "OPT_GLOBAL=-O0"]
    compile_model = ["make", "-C", str(mdir), "-f", f"{model}.mk", "-j", str(jobs), *levels,
                     model]
    shared = build / "vl_runtime" / ("optimized" if optimize else "plain")
    log = build / f"vl_build_{key}.log"
    # runs that share a machine can take turns at the build, which needs several gigabytes
    lock_path = os.environ.get("VERILATOR_BUILD_LOCK")
    lock = take_build_slot(lock_path) if lock_path else None
    text = ""
    try:
        start = time.monotonic()
        for step in (verilate, "runtime", compile_model):
            left = max(1.0, timeout - (time.monotonic() - start))
            if step == "runtime":
                group_sources(mdir, model, 2 * jobs)
                result = take_runtime(mdir, model, shared, ["-j", str(jobs), *levels], left,
                                      niceness)
            else:
                result = run_group(step, left, niceness)
            text += result.stdout + result.stderr
            if result.returncode != 0:
                break
    except subprocess.TimeoutExpired:
        log.write_text(text + f"timed out after {timeout} s\n")
        return None
    finally:
        if lock:
            lock.close()
    log.write_text(text)
    if result.returncode != 0:
        return None
    return mdir / model


def run_verilator(test, binary, build, seed, timeout, niceness):
    log = build / f"vl_{test['name']}.log"
    if binary is None:
        log.write_text("verilator build failed\n")
        return False, log
    # An error does not stop the run, so that a failing test still writes its coverage data; the
    # error lines fail it in judge.
    command = [str(binary), f"+verilator+seed+{seed}", "+verilator+rand+reset+2",
               "+verilator+error+limit+1000000", *test["plusargs"]]
    if os.environ.get("COVERAGE"):
        command.append(f"+verilator+coverage+file+{build}/cov_{test['name']}.dat")
    try:
        result = run_group(command, timeout, niceness)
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
    parser.add_argument("--timeout", type=int, default=1800)
    parser.add_argument("--build-timeout", type=int, default=3600)
    parser.add_argument("--only", default="")
    parser.add_argument("--no-verilator", action="store_true")
    parser.add_argument("--nice", type=int, default=5)
    parser.add_argument("--times", default="dv/test_times.txt")
    parser.add_argument("--write-times", default="")
    parser.add_argument("--stop-after-failure", action="store_true",
                        help="shortest runs first, and none started after a run that failed")
    options = parser.parse_args()

    template = os.environ.get("SIM_TEMPLATE")
    if not template:
        sys.exit("SIM_TEMPLATE is not set (the Makefile sets it from tools/tools.mk)")

    build = ROOT / options.build
    build.mkdir(parents=True, exist_ok=True)
    # run-time objects of an earlier run may come from another simulator version
    shutil.rmtree(build / "vl_runtime", ignore_errors=True)
    tests = read_list(ROOT / options.list)
    if options.only:
        names = options.only.split(",")
        tests = [test for test in tests if test["name"] in names or test["group"] in names]
    known = read_known(ROOT / options.known)
    if not tests:
        sys.exit("no test selected")

    # a run missing from the table counts as a short one, and a build missing from it as long
    # as its runs together
    expected_times = read_times(ROOT / options.times)
    measured = {}
    coverage = coverage_config(build) if os.environ.get("COVERAGE") else None

    # a shard missing from the table counts as its share of the whole test's time
    shards = {}
    for test in tests:
        if test["group"]:
            shards.setdefault(test["group"], []).append(test["name"])
    for group, names in shards.items():
        for simulator in ("sim", "verilator"):
            whole = expected_times.get(f"{simulator}:{group}")
            for name in names:
                if whole is not None and f"{simulator}:{name}" not in expected_times:
                    expected_times[f"{simulator}:{name}"] = whole / len(names)

    def weight(key, default=30.0):
        return expected_times.get(key, default)

    # A mutant is caught by any failing run, so its runs go shortest first and stop at the
    # first failure that ran to a verdict; a run that timed out or failed only its listed checks
    # does not stop the others.
    stop = threading.Event()

    def run_unless_stopped(key, function, *args):
        if stop.is_set():
            return None, None
        ok, log = function(*args)
        text = log.read_text() if log.exists() else ""
        if (not ok and not (key in known and judge_known(text, known[key])[0])
                and "timed out after" not in text
                and any(mark in text for mark in ("TEST FAILED", "ssert", "watchdog"))):
            stop.set()
        return ok, log

    def run_weight(key):
        return -weight(key) if options.stop_after_failure else weight(key)

    def runner(function, key):
        if not options.stop_after_failure:
            return (function,)
        return (functools.partial(run_unless_stopped, key), function)

    def binary_key(test):
        return f"{test['top']}_{pathlib.Path(test['flist']).stem}"

    # every run waits only for its own build, and the longest waiting task starts first; a
    # build counts with its longest run, which cannot start before it
    outcomes = {}
    pool = LongestFirstPool(options.jobs)
    try:
        builds = {}
        if not options.no_verilator:
            for test in tests:
                key = binary_key(test)
                run = weight(f"verilator:{test['name']}")
                if key not in builds:
                    builds[key] = [test, 0.0, 0.0]
                builds[key][1] = max(builds[key][1], run)
                builds[key][2] += run

        # The build with the most work behind it, its own and its runs', decides when the whole
        # run ends. It takes every job and keeps the normal priority, as do its runs, and every
        # other task runs at a lower one. The table holds wall times, in which the builds that
        # this one starved looked nearly as long as this one although they took about a tenth of
        # its processor time, so the build and its longest run alone could pick the wrong one.
        chains = {key: weight(f"build:{key}", total) + longest
                  for key, (test, longest, total) in builds.items()}
        work = {key: weight(f"build:{key}", total) + total
                for key, (test, longest, total) in builds.items()}
        critical = max(work, key=work.get) if work else None

        def niceness(key=None):
            return 0 if critical is None or key == critical else options.nice

        build_futures = {}
        for key, (test, longest, total) in builds.items():
            jobs = max(4, options.jobs) if key == critical else max(2, min(4, options.jobs // 2))
            # runs that take less than a twentieth of the build's time do not repay optimization
            optimize = total * 20 >= weight(f"build:{key}", total)
            future = pool.submit(chains[key], timed, measured, f"build:{key}", build_verilator,
                                 key, test, build, options.build_timeout, jobs, niceness(key),
                                 coverage, optimize)
            build_futures[future] = key
        futures = {}
        for test in tests:
            name = f"sim:{test['name']}"
            futures[pool.submit(run_weight(name), timed, measured, name, *runner(run_sim, name), test,
                                build, template, options.seed, options.timeout,
                                niceness())] = name
        for done in concurrent.futures.as_completed(build_futures):
            key = build_futures[done]
            binary = done.result()
            for test in tests:
                if binary_key(test) != key:
                    continue
                name = f"verilator:{test['name']}"
                futures[pool.submit(run_weight(name), timed, measured, name,
                                    *runner(run_verilator, name), test, binary, build, options.seed,
                                    options.timeout, niceness(key))] = name
        for future, name in futures.items():
            outcomes[name] = future.result()
    finally:
        pool.close()

    judge_groups(tests, outcomes, build)
    write_times(build / "times.txt", measured, "seconds per build and run of the last run")
    if options.write_times:
        write_times(ROOT / options.write_times, measured,
                    "seconds per build and run, written by dv/run_tests.py --write-times")

    passed = failed = expected = skipped = 0
    for key in sorted(outcomes):
        ok, log = outcomes[key]
        if log is None:
            print(f"{'NOT RUN (an earlier run failed)':32s} {key}")
            skipped += 1
            continue
        if key in known and ok:
            print(f"{'PASS (known failure is stale)':32s} {key}  {log}")
            passed += 1
            continue
        if key in known:
            text = log.read_text() if log.exists() else ""
            waived, matches, problems = judge_known(text, known[key])
            checks = "; ".join(f'{matches[index]} x "{pattern.pattern}"'
                               for index, (pattern, _) in enumerate(known[key]))
            if waived:
                expected += 1
                print(f"{'KNOWN FAILURE':32s} {key}  [{checks}]  {log}")
            else:
                failed += 1
                print(f"{'FAIL (listed, other failure)':32s} {key}  {log}")
                print("\n".join(f"{'':32s}   {problem}" for problem in problems))
            continue
        print(f"{'PASS' if ok else 'FAIL':32s} {key}  {log}")
        if ok:
            passed += 1
        else:
            failed += 1
    print(f"known failures run: {expected} (see README, known issues)")
    if skipped:
        print(f"not run after a failure: {skipped}")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed or skipped else 0


if __name__ == "__main__":
    sys.exit(main())
