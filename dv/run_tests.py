#!/usr/bin/env python3
"""Run the unit and top-level tests of one build in parallel."""

import argparse
import heapq
import os
import re
import select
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
# Build tags of tests.list that name a further top-level build of a build: the tag, the build
# it belongs to, the variant's name and the defines of its testbench. The short-counter build
# has an age unit of 16 cycles and saturates at 63, so a test can reach saturation.
VARIANTS = {
    "small_short": ("small", "short",
                    ["+define+PTR_TB_MD_UNIT_LOG2=4", "+define+PTR_TB_MD_STAMP_LIMIT=63"]),
}


class Test:
    def __init__(self, name, lists, top, top_level, files=(), seed=None, variant=None,
                 defines=()):
        self.name = name
        self.lists = lists
        self.files = list(files)
        self.top = top
        self.top_level = top_level
        self.seed = seed
        self.variant = variant
        self.defines = list(defines)
        self.status = "not run"
        self.detail = ""
        self.seconds = 0.0
        self.cpu = 0.0

    @property
    def label(self):
        name = self.name if self.variant is None else f"{self.name} ({self.variant})"
        return name if self.seed is None else f"{name} seed {self.seed}"

    @property
    def log_name(self):
        name = self.name if self.variant is None else f"{self.name}.{self.variant}"
        return name if self.seed is None else f"{name}.seed{self.seed}"

    @property
    def key(self):
        """Name in the seconds list: name, or name@seed, with .variant after the name for a test
        of a variant build."""
        name = self.name if self.variant is None else f"{self.name}.{self.variant}"
        return name if self.seed is None else f"{name}@{self.seed}"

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


def load_tests(root, build, unit_problems, top_problems, selected=False, variants=False):
    """The tests of a build. With variants, the rows tagged for a further top-level build of
    this build (VARIANTS) come too, as tests of that variant."""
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
        tags = build_names(words[1:])
        plain = {tag for tag in tags if tag not in VARIANTS}
        kinds = []
        if (plain and build in plain) or not tags:
            kinds.append((None, []))
        for tag in sorted(tags - plain):
            variant_build, variant, defines = VARIANTS[tag]
            if variants and variant_build == build:
                kinds.append((variant, defines))
        try:
            seeds = listed_seeds(words[1:])
        except ValueError:
            top_problems.append(f"{TESTS_LIST}:{number}: seeds must be integers")
            continue
        # A row with its own seeds runs once per seed, unless the test is named alone
        for variant, defines in kinds:
            for seed in (seeds if seeds and not selected else [None]):
                tests.append(Test(words[0], lists, TOP_MODULE, top_level=True, seed=seed,
                                  variant=variant, defines=defines))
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


class JobServer:
    """Tokens of the GNU make job server that MAKEFLAGS names (the fifo form of make 4.4). The
    process that holds the server's implicit slot, a make recipe or CI's stage, runs one job
    on it and takes a token from the fifo for every further job, so that every runner under
    one server shares its limit."""

    def __init__(self, path):
        self.fd = os.open(path, os.O_RDWR | os.O_NONBLOCK)

    @staticmethod
    def from_environment():
        match = re.search(r"--jobserver-auth=fifo:(\S+)", os.environ.get("MAKEFLAGS", ""))
        if not match:
            return None
        try:
            return JobServer(match.group(1))
        except OSError:
            return None

    def take(self, wait):
        """One token, or None when none came within wait seconds."""
        ready, _, _ = select.select([self.fd], [], [], wait)
        if not ready:
            return None
        try:
            token = os.read(self.fd, 1)
        except BlockingIOError:
            return None
        return token or None

    def give(self, token):
        os.write(self.fd, token)


class Pool:
    """Runs tasks on a number of slots, the task with the highest priority first. A task can
    take several slots (a parallel build), and its done function can add further tasks. Under
    a job server every slot past the implicit one is a token of the server, and a task of
    several slots gets what is free once it has its first, so that two pools never wait on
    each other. A scalable task's function is given the number of slots it got."""

    def __init__(self, slots, server=None):
        self.slots = max(1, slots)
        self.free = self.slots
        self.queue = []
        self.count = 0
        self.running = 0
        self.errors = []
        self.condition = threading.Condition()
        self.server = server if server is not None else JobServer.from_environment()
        self.implicit_free = True

    def add(self, priority, weight, function, done=None, scalable=False):
        with self.condition:
            self.count += 1
            weight = min(max(1, weight), self.slots)
            heapq.heappush(self.queue, (-priority, self.count, weight, function, done, scalable))
            self.condition.notify_all()

    def _take_implicit(self):
        with self.condition:
            if self.implicit_free:
                self.implicit_free = False
                return True
            return False

    def _acquire(self, weight):
        """The implicit slot (True or False) and the tokens taken for a task of weight slots."""
        if self.server is None:
            return False, []
        implicit = self._take_implicit()
        tokens = []
        while not implicit and not tokens:
            token = self.server.take(0.2)
            if token is not None:
                tokens.append(token)
            else:
                implicit = self._take_implicit()
        while len(tokens) + implicit < weight:
            token = self.server.take(0)
            if token is None:
                break
            tokens.append(token)
        return implicit, tokens

    def _work(self, weight, function, done, scalable, implicit, tokens):
        try:
            granted = len(tokens) + implicit if self.server is not None else weight
            result = function(granted) if scalable else function()
            if done:
                done(result)
        except Exception as error:  # noqa: BLE001, reported by run()
            with self.condition:
                self.errors.append(f"{type(error).__name__}: {error}")
        finally:
            for token in tokens:
                self.server.give(token)
            with self.condition:
                if implicit:
                    self.implicit_free = True
                self.free += weight
                self.running -= 1
                self.condition.notify_all()

    def run(self):
        """Returns once every task has ended, with the text of any exception a task raised."""
        while True:
            with self.condition:
                while ((self.queue and self.queue[0][2] > self.free)
                       or (not self.queue and self.running)):
                    self.condition.wait()
                if not self.queue:
                    return self.errors
                _, _, weight, function, done, scalable = heapq.heappop(self.queue)
                self.free -= weight
                self.running += 1
            implicit, tokens = self._acquire(weight)
            threading.Thread(target=self._work,
                             args=(weight, function, done, scalable, implicit, tokens),
                             daemon=True).start()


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


def command_for(test, args, template, folder=None):
    seed = args.seed if test.seed is None else test.seed
    plusargs = f"+TEST={test.name}"
    if test.top_level and args.soak:
        plusargs += f" +SOAK={shlex.quote(args.soak)}"
    fields = {
        "lists": " ".join([shlex.quote(name) for name in test.defines] +
                          [shlex.quote(name) for name in test.files] +
                          [f"-f {shlex.quote(name)}" for name in test.lists]),
        "top": test.top,
        "seed": str(seed),
        "options": args.top_options.format(seed=seed) if test.top_level else "",
        "plusargs": plusargs,
        "folder": shlex.quote(str(folder)) if folder else "",
    }
    return shlex.split(template.format(**fields))


def build_top(test, args, root, folder):
    """Builds the top-level testbench once for every top-level test: whether it was built, its
    seconds and its processor seconds."""
    start = time.monotonic()
    missing = [name for name in test.lists if not (root / name).exists()]
    folder.mkdir(parents=True, exist_ok=True)
    log = folder / "build.log"
    if missing:
        log.write_text("missing file list: " + " ".join(missing) + "\n")
        return False, 0.0, 0.0
    usage = {}
    code = run_command(command_for(test, args, args.top_build, folder), root, log, args.timeout,
                       usage=usage)
    return code == 0, time.monotonic() - start, usage.get("cpu", 0.0)


# A command runs on the slots the pool gave it. Without the job server in its environment,
# the make that Verilator starts keeps to its own -j and does not take further tokens.
CHILD_ENVIRONMENT = {name: value for name, value in os.environ.items()
                     if name not in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL")}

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
                stdin=subprocess.DEVNULL, start_new_session=True, env=CHILD_ENVIRONMENT)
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


def run_test(test, args, root, out_dir, folder=None):
    """Runs one test, a top-level test from the build in folder when one is given."""
    log = out_dir / f"{test.log_name}.log"
    start = time.monotonic()
    if folder is not None:
        usage = {}
        code = run_command(command_for(test, args, args.top_run, folder), root, log,
                           args.timeout, usage=usage)
        test.cpu = usage.get("cpu", 0.0)
        return judge(test, code, log, start, args.timeout)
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
    test.cpu += usage.get("cpu", 0.0)
    return judge(test, code, log, start, args.timeout)


def judge(test, code, log, start, timeout):
    """The test's status from the exit code and the pass line of its log."""
    test.seconds = time.monotonic() - start
    lines = [line.strip() for line in log.read_text(errors="replace").splitlines()]
    if code is None:
        test.status, test.detail = "timeout", f"no end within {timeout} s"
    elif code != 0:
        test.status, test.detail = "fail", f"exit code {code}"
    elif PASS_LINE not in lines:
        test.status, test.detail = "fail", f"no line {PASS_LINE!r}"
    else:
        test.status = "pass"
    return test


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", required=True, choices=["small", "large", "large_layout"])
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--test", default="")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--timeout", type=int, default=900, help="seconds per test")
    parser.add_argument("--sim", required=True,
                        help="simulator command with {lists} {top} {seed} {options} {plusargs}")
    parser.add_argument("--top-options", default="",
                        help="extra simulator options for top-level tests, with {seed}")
    parser.add_argument("--check", default="", help="compile-only command, same fields")
    parser.add_argument("--top-build", default="",
                        help="command that builds the top-level testbench once into {folder}, "
                             "with {lists} {top}")
    parser.add_argument("--top-run", default="",
                        help="command that runs one top-level test from the build in {folder}, "
                             "with {seed} {plusargs}")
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
    tests = load_tests(root, args.build, unit_problems, top_problems, selected=bool(args.test),
                       variants=True)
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

    # With a separate build and run, the top-level testbench is built once, and once more for
    # each variant that has tests, and every top-level test and seed runs from its build as soon
    # as that is ready
    pool = Pool(args.jobs)
    separate = bool(args.top_build and args.top_run)
    top_tests = [test for test in tests if test.top_level] if separate else []
    for test in tests:
        if test not in top_tests:
            pool.add(seconds.get(test.key, DEFAULT_SECONDS), 1,
                     lambda test=test: run_test(test, args, root, out_dir), report)

    def built(outcome, members, folder, name):
        ok, took, cpu = outcome
        seconds_measured[f"build:{name}"] = cpu
        with print_lock:
            print(f"{'built' if ok else 'NOT BUILT':12} {name} "
                  f"[{took:.0f} s, {cpu:.0f} s CPU]", flush=True)
        for test in members:
            if not ok:
                test.status, test.detail = "error", f"no build, see {folder / 'build.log'}"
                report(test)
                continue
            pool.add(seconds.get(test.key, DEFAULT_SECONDS), 1,
                     lambda test=test: run_test(test, args, root, out_dir, folder), report)

    seconds_measured = {}
    groups = {}
    for test in top_tests:
        groups.setdefault(test.variant, []).append(test)
    for variant, members in groups.items():
        suffix = "" if variant is None else f"_{variant}"
        name = TOP_MODULE + suffix
        folder = out_dir / f"top_build{suffix}"
        chain = max(seconds.get(test.key, DEFAULT_SECONDS) for test in members)
        pool.add(seconds.get(f"build:{name}", DEFAULT_SECONDS) + chain, 1,
                 lambda members=members, folder=folder: build_top(members[0], args, root, folder),
                 lambda outcome, members=members, folder=folder, name=name:
                 built(outcome, members, folder, name))
    problems += pool.run()
    if not args.test:
        seconds_measured.update({test.key: test.cpu for test in tests
                                 if test.status != "not run"})
        write_seconds(out_dir / SECONDS_FILE, "sim", args.build, seconds_measured)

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
