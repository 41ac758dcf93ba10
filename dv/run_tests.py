#!/usr/bin/env python3
"""Run the unit and top-level tests of one build in parallel."""

import argparse
import heapq
import os
import shlex
import signal
import subprocess
import sys
import threading
import time
from pathlib import Path

UNITS_LIST = Path("dv/unit/units.list")
TESTS_LIST = Path("dv/tests/tests.list")
KNOWN_LIST = Path("dv/tests/known_failures.list")
TOP_FILE_LISTS = ["rtl/ptr_{build}.f", "rtl/ptr_macros.f", "rtl/ptr_chk.f", "dv/ptr_tb.f"]
TOP_MODULE = "ptr_tb"
CFG_PACKAGE = "rtl/cfg/{build}/ptr_cfg_pkg.sv"
PASS_LINE = "TEST PASSED"
SECONDS_LIST = Path("dv/test_seconds.list")
SECONDS_FILE = "seconds.list"
# A test or build missing from the seconds list is taken to be this long
DEFAULT_SECONDS = 30.0


class Test:
    def __init__(self, name, lists, top, top_level, files=(), seed=None):
        self.name = name
        self.lists = lists
        self.files = list(files)
        self.top = top
        self.top_level = top_level
        self.seed = seed
        self.status = "not run"
        self.detail = ""
        self.seconds = 0.0
        self.cpu = 0.0

    @property
    def label(self):
        return self.name if self.seed is None else f"{self.name} seed {self.seed}"

    @property
    def log_name(self):
        return self.name if self.seed is None else f"{self.name}.seed{self.seed}"

    @property
    def key(self):
        """Name in the seconds list and the known-failure lists: name, or name@seed."""
        return self.name if self.seed is None else f"{self.name}@{self.seed}"

    def known_reason(self, known, run_seed):
        """Reason of the known-failures row for this seed (name@seed) or for every seed (name)."""
        seed = run_seed if self.seed is None else self.seed
        if f"{self.name}@{seed}" in known:
            return known[f"{self.name}@{seed}"]
        return known.get(self.name)


def table_rows(path):
    """Lines of a list file split into words, without comments and blanks."""
    rows = []
    for number, line in enumerate(path.read_text().splitlines(), start=1):
        words = line.split("#", 1)[0].split()
        if words:
            rows.append((number, words))
    return rows


def build_names(words):
    names = set()
    for word in words:
        if "=" not in word:
            names.update(part for part in word.split(",") if part)
    return names


def listed_seeds(words):
    """Seeds of a row's seeds=a,b,c word, or None when it has none."""
    for word in words:
        if word.startswith("seeds="):
            return [int(part) for part in word[len("seeds="):].split(",") if part]
    return None


def load_tests(root, build, unit_problems, top_problems, selected=False):
    tests = []

    units = root / UNITS_LIST
    if units.exists():
        for number, words in table_rows(units):
            if len(words) < 3:
                unit_problems.append(
                    f"{UNITS_LIST}:{number}: expected name, file list and top module")
                continue
            builds = build_names(words[3:])
            if builds and build not in builds:
                continue
            file_list = words[1].replace("{build}", build)
            # A unit list that names no configuration package gets the build's
            files = []
            path = root / file_list
            if path.exists() and "ptr_cfg_pkg.sv" not in path.read_text():
                files.append(CFG_PACKAGE.format(build=build))
            tests.append(Test(words[0], [file_list], words[2], top_level=False, files=files))
    else:
        unit_problems.append(f"{UNITS_LIST} is missing, so no unit test can run")

    if not (root / "dv/ptr_tb.f").exists():
        top_problems.append("dv/ptr_tb.f is missing, so the top-level testbench cannot be built")
    tests_list = root / TESTS_LIST
    if not tests_list.exists():
        top_problems.append(f"{TESTS_LIST} is missing, so no top-level test can run")
        return tests
    lists = [name.format(build=build) for name in TOP_FILE_LISTS]
    for number, words in table_rows(tests_list):
        builds = build_names(words[1:])
        if builds and build not in builds:
            continue
        try:
            seeds = listed_seeds(words[1:])
        except ValueError:
            top_problems.append(f"{TESTS_LIST}:{number}: seeds must be integers")
            continue
        # A row with its own seeds runs once per seed, unless the test is named alone
        if seeds and not selected:
            for seed in seeds:
                tests.append(Test(words[0], lists, TOP_MODULE, top_level=True, seed=seed))
        else:
            tests.append(Test(words[0], lists, TOP_MODULE, top_level=True))
    return tests


def load_known(root, build, problems, listing=None):
    known = {}
    listing = listing or KNOWN_LIST
    path = root / listing
    if not path.exists():
        return known
    for number, words in table_rows(path):
        if len(words) < 3:
            problems.append(f"{listing}:{number}: expected name, build and a reason")
            continue
        if words[1] == build:
            known[words[0]] = " ".join(words[2:])
    return known


class Pool:
    """Runs tasks on a number of slots, the task with the highest priority first. A task can
    take several slots (a parallel build), and its done function can add further tasks."""

    def __init__(self, slots):
        self.slots = max(1, slots)
        self.free = self.slots
        self.queue = []
        self.count = 0
        self.running = 0
        self.errors = []
        self.condition = threading.Condition()

    def add(self, priority, weight, function, done=None):
        with self.condition:
            self.count += 1
            weight = min(max(1, weight), self.slots)
            heapq.heappush(self.queue, (-priority, self.count, weight, function, done))
            self.condition.notify_all()

    def _work(self, weight, function, done):
        try:
            result = function()
            if done:
                done(result)
        except Exception as error:  # noqa: BLE001, reported by run()
            with self.condition:
                self.errors.append(f"{type(error).__name__}: {error}")
        finally:
            with self.condition:
                self.free += weight
                self.running -= 1
                self.condition.notify_all()

    def run(self):
        """Returns once every task has ended, with the text of any exception a task raised."""
        with self.condition:
            while self.queue or self.running:
                if self.queue and self.queue[0][2] <= self.free:
                    _, _, weight, function, done = heapq.heappop(self.queue)
                    self.free -= weight
                    self.running += 1
                    threading.Thread(target=self._work, args=(weight, function, done),
                                     daemon=True).start()
                else:
                    self.condition.wait()
        return self.errors


def read_seconds(root, simulator, build, out_dir=None):
    """Processor seconds each test (or build:name) took when last measured, from the committed list and
    then from the last run in out_dir, which wins."""
    seconds = {}
    path = root / SECONDS_LIST
    if path.exists():
        for _, words in table_rows(path):
            if len(words) == 4 and words[0] == simulator and words[1] == build:
                try:
                    seconds[words[2]] = float(words[3])
                except ValueError:
                    pass
    last = out_dir / SECONDS_FILE if out_dir else None
    if last and last.exists():
        for _, words in table_rows(last):
            if len(words) == 4 and words[0] == simulator and words[1] == build:
                try:
                    seconds[words[2]] = float(words[3])
                except ValueError:
                    pass
    return seconds


def write_seconds(path, simulator, build, measured):
    """The seconds of this run, in the form of the committed list, for the next run."""
    with open(path, "w") as out:
        for name in sorted(measured):
            out.write(f"{simulator} {build} {name} {measured[name]:.0f}\n")


def command_for(test, args, template):
    seed = args.seed if test.seed is None else test.seed
    plusargs = f"+TEST={test.name}"
    if test.top_level and args.soak:
        plusargs += f" +SOAK={shlex.quote(args.soak)}"
    fields = {
        "lists": " ".join([shlex.quote(name) for name in test.files] +
                          [f"-f {shlex.quote(name)}" for name in test.lists]),
        "top": test.top,
        "seed": str(seed),
        "options": args.top_options.format(seed=seed) if test.top_level else "",
        "plusargs": plusargs,
    }
    return shlex.split(template.format(**fields))


# Every running simulation, so that a signal takes them down too
RUNNING = (set(), threading.Lock())


def stop_all(signum, _frame):
    with RUNNING[1]:
        for process in RUNNING[0]:
            try:
                os.killpg(process.pid, 9)
            except OSError:
                pass
    sys.exit(128 + signum)


def run_command(command, cwd, log, timeout, append=False, running=RUNNING, usage=None):
    """Returns the exit code, or None after a time-out. The process is kept in running, a set
    of processes and its lock, which stop_all ends on a signal. When usage is a dict, its key
    cpu receives the processor seconds of the command and of the children it waited for, and
    its key memory the peak resident megabytes of the largest of them."""
    with open(log, "a" if append else "w") as out:
        out.write("$ " + " ".join(shlex.quote(word) for word in command) + "\n")
        out.flush()
        try:
            process = subprocess.Popen(
                command, cwd=cwd, stdout=out, stderr=subprocess.STDOUT,
                stdin=subprocess.DEVNULL, start_new_session=True)
        except OSError as error:
            out.write(f"cannot start: {error}\n")
            return 127
        with running[1]:
            running[0].add(process)
        expired = threading.Event()

        def expire():
            expired.set()
            try:
                os.killpg(process.pid, 9)
            except OSError:
                pass

        timer = threading.Timer(timeout, expire)
        timer.start()
        try:
            _, status, resources = os.wait4(process.pid, 0)
            process.returncode = os.waitstatus_to_exitcode(status)
        finally:
            timer.cancel()
            with running[1]:
                running[0].discard(process)
        if usage is not None:
            usage["cpu"] = resources.ru_utime + resources.ru_stime
            usage["memory"] = resources.ru_maxrss / 1024
        if expired.is_set():
            out.write(f"\nwall-clock time-out after {timeout} s\n")
            return None
        return process.returncode


def run_test(test, args, root, out_dir):
    log = out_dir / f"{test.log_name}.log"
    start = time.monotonic()
    missing = [name for name in test.lists if not (root / name).exists()]
    if missing:
        log.write_text("missing file list: " + " ".join(missing) + "\n")
        test.status, test.detail = "error", "missing " + " ".join(missing)
        return test

    # A compile check first separates a build error from a failing test
    usage = {}
    if args.check_build:
        code = run_command(command_for(test, args, args.check), root, log, args.timeout,
                           usage=usage)
        test.cpu = usage.get("cpu", 0.0)
        if code != 0:
            test.status = "timeout" if code is None else "error"
            test.detail = "build time-out" if code is None else "does not build"
            test.seconds = time.monotonic() - start
            return test

    code = run_command(command_for(test, args, args.sim), root, log, args.timeout,
                       append=args.check_build, usage=usage)
    test.seconds = time.monotonic() - start
    test.cpu += usage.get("cpu", 0.0)
    lines = [line.strip() for line in log.read_text(errors="replace").splitlines()]
    if code is None:
        test.status, test.detail = "timeout", f"no end within {args.timeout} s"
    elif code != 0:
        test.status, test.detail = "fail", f"exit code {code}"
    elif PASS_LINE not in lines:
        test.status, test.detail = "fail", f"no line {PASS_LINE!r}"
    else:
        test.status = "pass"
    return test


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", required=True, choices=["small", "large"])
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--test", default="")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--timeout", type=int, default=900, help="seconds per test")
    parser.add_argument("--sim", required=True,
                        help="simulator command with {lists} {top} {seed} {options} {plusargs}")
    parser.add_argument("--top-options", default="",
                        help="extra simulator options for top-level tests, with {seed}")
    parser.add_argument("--check", default="", help="compile-only command, same fields")
    parser.add_argument("--root", default=".", help="tree the tests run in")
    parser.add_argument("--out", required=True, help="folder for the logs")
    parser.add_argument("--results", default="", help="write name and status per test here")
    parser.add_argument("--soak", default=os.environ.get("SOAK", ""),
                        help="length of the soak test, long or a number of epochs "
                             "(default from the SOAK variable)")
    args = parser.parse_args()
    args.check_build = bool(args.check)
    signal.signal(signal.SIGTERM, stop_all)
    signal.signal(signal.SIGINT, stop_all)

    root = Path(args.root).resolve()
    out_dir = Path(args.out).resolve()
    out_dir.mkdir(parents=True, exist_ok=True)

    problems = []
    unit_problems = []
    top_problems = []
    tests = load_tests(root, args.build, unit_problems, top_problems, selected=bool(args.test))
    known = load_known(root, args.build, problems)

    # A single named unit test does not need the top-level testbench
    if args.test:
        tests = [test for test in tests if test.name == args.test]
        if not tests:
            problems += unit_problems + top_problems
            problems.append(f"no test named {args.test} for the {args.build} build")
        elif tests[0].top_level:
            problems += top_problems
    else:
        problems += unit_problems + top_problems

    names = [test.label for test in tests]
    for name in sorted({name for name in names if names.count(name) > 1}):
        problems.append(f"test name {name} is listed twice")

    # The longest tests start first, by the seconds they took when last measured
    seconds = read_seconds(root, "sim", args.build, out_dir)
    print_lock = threading.Lock()

    def report(test):
        label = "PASS" if test.status == "pass" else test.status.upper()
        if test.status != "pass" and test.known_reason(known, args.seed) is not None:
            label = "KNOWN " + label
        detail = f" ({test.detail})" if test.detail else ""
        with print_lock:
            print(f"{label:12} {test.label}{detail} [{test.seconds:.0f} s, {test.cpu:.0f} s CPU]",
                  flush=True)

    pool = Pool(args.jobs)
    for test in tests:
        pool.add(seconds.get(test.key, DEFAULT_SECONDS), 1,
                 lambda test=test: run_test(test, args, root, out_dir), report)
    problems += pool.run()
    if not args.test:
        write_seconds(out_dir / SECONDS_FILE, "sim", args.build,
                      {test.key: test.cpu for test in tests if test.status != "not run"})

    passed = [test for test in tests if test.status == "pass"]
    failed = [test for test in tests
              if test.status != "pass" and test.known_reason(known, args.seed) is None]
    known_failed = [test for test in tests
                    if test.status != "pass" and test.known_reason(known, args.seed) is not None]
    for test in tests:
        if test.status == "pass" and test.known_reason(known, args.seed) is not None:
            print(f"note: {test.label} is listed as a known failure but passed")

    if args.results:
        with open(args.results, "w") as results:
            for test in tests:
                results.write(f"{test.label}\t{test.status}\t{test.detail}\n")

    for text in problems:
        print(f"ERROR: {text}")
    print(f"logs in {out_dir}")
    print(f"{len(known_failed)} known failures")
    print(f"{len(passed)} passed, {len(failed)} failed")
    return 1 if failed or problems else 0


if __name__ == "__main__":
    sys.exit(main())
