#!/usr/bin/env python3
"""Run the unit and top-level tests of one build in parallel."""

import argparse
import concurrent.futures
import os
import shlex
import subprocess
import sys
import time
from pathlib import Path

UNITS_LIST = Path("dv/unit/units.list")
TESTS_LIST = Path("dv/tests/tests.list")
KNOWN_LIST = Path("dv/tests/known_failures.list")
TOP_FILE_LISTS = ["rtl/ptr_{build}.f", "rtl/ptr_macros.f", "rtl/ptr_chk.f", "dv/ptr_tb.f"]
TOP_MODULE = "ptr_tb"
CFG_PACKAGE = "rtl/cfg/{build}/ptr_cfg_pkg.sv"
PASS_LINE = "TEST PASSED"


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

    @property
    def label(self):
        return self.name if self.seed is None else f"{self.name} seed {self.seed}"

    @property
    def log_name(self):
        return self.name if self.seed is None else f"{self.name}.seed{self.seed}"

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


def run_command(command, cwd, log, timeout, append=False, running=None):
    """Returns the exit code, or None after a time-out. A caller that stops its
    processes on a signal passes running, a set of processes and its lock."""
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
        if running:
            with running[1]:
                running[0].add(process)
        try:
            return process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, 9)
            process.wait()
            out.write(f"\nwall-clock time-out after {timeout} s\n")
            return None
        finally:
            if running:
                with running[1]:
                    running[0].discard(process)


def run_test(test, args, root, out_dir):
    log = out_dir / f"{test.log_name}.log"
    start = time.monotonic()
    missing = [name for name in test.lists if not (root / name).exists()]
    if missing:
        log.write_text("missing file list: " + " ".join(missing) + "\n")
        test.status, test.detail = "error", "missing " + " ".join(missing)
        return test

    # A compile check first separates a build error from a failing test
    if args.check_build:
        code = run_command(command_for(test, args, args.check), root, log, args.timeout)
        if code != 0:
            test.status = "timeout" if code is None else "error"
            test.detail = "build time-out" if code is None else "does not build"
            test.seconds = time.monotonic() - start
            return test

    code = run_command(command_for(test, args, args.sim), root, log, args.timeout,
                       append=args.check_build)
    test.seconds = time.monotonic() - start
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

    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        jobs = [pool.submit(run_test, test, args, root, out_dir) for test in tests]
        for job in concurrent.futures.as_completed(jobs):
            test = job.result()
            label = "PASS" if test.status == "pass" else test.status.upper()
            if test.status != "pass" and test.known_reason(known, args.seed) is not None:
                label = "KNOWN " + label
            detail = f" ({test.detail})" if test.detail else ""
            print(f"{label:12} {test.label}{detail} [{test.seconds:.0f} s]", flush=True)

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
