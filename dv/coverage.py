#!/usr/bin/env python3
"""Line, branch and cover-point coverage of one build, with the testbench built by Verilator."""

import argparse
import fnmatch
import os
import re
import signal
import sys
import threading
import time
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
import run_tests  # noqa: E402

EXCLUSIONS = Path("dv/coverage_exclusions.list")
# Tests that pass under the simulator of make test but fail under Verilator
VERILATOR_KNOWN = Path("dv/tests/known_failures_verilator.list")
COVER_FILES = ["dv/env/ptr_cover.sv"]
MEASURED = "rtl/"
PASS_LINE = run_tests.PASS_LINE
TOP_KEY = "ptr_tb"

# -O1 on the hot code built faster and ran faster than Verilator's default -Os here
VERILATOR_OPTIONS = [
    "--binary", "--timing", "--assert", "--coverage-line", "--coverage-user",
    "--timescale", "1ns/1ps", "-Wno-fatal", "-Wno-lint", "-Wno-style",
    "-MAKEFLAGS", "OPT_FAST=-O1",
]


def log_run(command, cwd, log, timeout, usage=None):
    """Exit code of a command, or None after a time-out."""
    return run_tests.run_command(command, cwd, log, timeout, usage=usage)


def build(args, top, files, lists, extra, folder, build_jobs):
    """Whether the simulator was built, the seconds and processor seconds it took, and the
    peak megabytes of its largest process."""
    folder.mkdir(parents=True, exist_ok=True)
    start = time.monotonic()
    if args.reuse_builds and (folder / "obj" / "sim").exists():
        return True, 0.0, 0.0, 0.0
    command = [args.verilator] + VERILATOR_OPTIONS + [
        "--top-module", top, "-Mdir", str(folder / "obj"), "-o", "sim",
        "-j", str(build_jobs)]
    command += files + [word for name in lists for word in ("-f", name)] + extra
    usage = {}
    code = log_run(command, Path.cwd(), folder / "build.log", args.build_timeout, usage)
    return (code == 0 and (folder / "obj" / "sim").exists(), time.monotonic() - start,
            usage.get("cpu", 0.0), usage.get("memory", 0.0))


def run_one(args, test, binary, folder):
    """Status of one test under Verilator (pass, fail or timeout), its seconds and its
    processor seconds."""
    start = time.monotonic()
    folder.mkdir(parents=True, exist_ok=True)
    data = folder / "coverage.dat"
    if data.exists():
        data.unlink()
    seed = args.seed if test.seed is None else test.seed
    command = [str(binary), f"+TEST={test.name}", f"+verilator+seed+{seed}",
               f"+verilator+coverage+file+{data}"]
    usage = {}
    code = log_run(command, Path.cwd(), folder / "run.log", args.timeout, usage)
    lines = [line.strip() for line in (folder / "run.log").read_text(errors="replace").splitlines()]
    seconds = time.monotonic() - start
    cpu = usage.get("cpu", 0.0)
    if code is None:
        return "timeout", seconds, cpu
    if code != 0 or PASS_LINE not in lines or not data.exists():
        return "fail", seconds, cpu
    return "pass", seconds, cpu


def read_exclusions(path, build, problems):
    """Source exclusions (file pattern, first line, last line) and cover bins of this build."""
    sources = []
    bins = []
    if not path.exists():
        problems.append(f"{path} is missing")
        return sources, bins
    for number, line in enumerate(path.read_text().splitlines(), start=1):
        words = line.split("#", 1)[0].split()
        if not words:
            continue
        if len(words) < 3:
            problems.append(f"{path}:{number}: an exclusion needs a build, a place and a reason")
            continue
        if words[0] not in ("both", build):
            if words[0] not in ("both", "small", "large"):
                problems.append(f"{path}:{number}: unknown build {words[0]}")
            continue
        place = words[1]
        if place.startswith("cover:"):
            bins.append([place[len("cover:"):], 0])
            continue
        match = re.fullmatch(r"([^:]+)(?::(\d+)(?:-(\d+))?)?", place)
        if not match:
            problems.append(f"{path}:{number}: cannot read the place {place}")
            continue
        first = int(match.group(2)) if match.group(2) else 1
        last = int(match.group(3)) if match.group(3) else (first if match.group(2) else 1 << 30)
        sources.append([match.group(1), first, last, 0])
    return sources, bins


def excluded(sources, file_name, line):
    for item in sources:
        if fnmatch.fnmatch(file_name, item[0]) and item[1] <= line <= item[2]:
            item[3] += 1
            return True
    return False


def read_info(path, root):
    """Line and branch hits per measured file: {file: ({line: hits}, {(line, name): hits})}."""
    files = {}
    current = None
    for line in path.read_text().splitlines():
        if line.startswith("SF:"):
            name = os.path.relpath(os.path.realpath(line[3:]), root)
            current = files.setdefault(name, ({}, {})) if name.startswith(MEASURED) else None
        elif current is None:
            continue
        elif line.startswith("DA:"):
            number, hits = line[3:].split(",")[:2]
            current[0][int(number)] = current[0].get(int(number), 0) + int(hits)
        elif line.startswith("BRDA:"):
            number, block, name, hits = line[5:].split(",", 3)
            # A block point is a line point, not a branch
            if name == "block":
                continue
            key = (int(number), f"{block}.{name}")
            current[1][key] = current[1].get(key, 0) + (0 if hits == "-" else int(hits))
    return files


def read_bins(path):
    """Cover bins and their hits, by covergroup.coverpoint.bin."""
    bins = {}
    for raw in path.read_bytes().splitlines():
        if b"\x01t\x02covergroup" not in raw:
            continue
        text = raw.decode(errors="replace")
        key, _, count = text.rpartition("' ")
        fields = dict(part.split("\x02", 1) for part in key.split("\x01")[1:] if "\x02" in part)
        name = fields.get("h", "")
        bins[name] = bins.get(name, 0) + int(count)
    return bins


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", required=True, choices=["small", "large"])
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--timeout", type=int, default=1800, help="seconds per test")
    parser.add_argument("--build-timeout", type=int, default=5400, help="seconds per build")
    parser.add_argument("--reuse-builds", action="store_true",
                        help="keep every simulator already built in the output folder")
    parser.add_argument("--threshold", type=float, default=90.0)
    parser.add_argument("--verilator", default="verilator")
    parser.add_argument("--verilator-coverage", default="verilator_coverage")
    parser.add_argument("--out", required=True)
    parser.add_argument("--report-only", action="store_true",
                        help="measure the merged data of the last run again, with the exclusions")
    args = parser.parse_args()

    signal.signal(signal.SIGTERM, run_tests.stop_all)
    signal.signal(signal.SIGINT, run_tests.stop_all)
    start = time.monotonic()
    root = Path.cwd()
    out = Path(args.out).resolve()
    out.mkdir(parents=True, exist_ok=True)
    problems = []

    if args.report_only:
        return report(args, root, out, [], 0, start)

    # The tests of the build, as make test runs them
    unit_problems = []
    top_problems = []
    tests = run_tests.load_tests(root, args.build, unit_problems, top_problems)
    problems += unit_problems + top_problems
    known = run_tests.load_known(root, args.build, problems)
    known.update(run_tests.load_known(root, args.build, problems, VERILATOR_KNOWN))
    if not tests:
        problems.append("no test to run")

    # One simulator per top module, each test started as soon as its simulator is built.
    # The top-level testbench builds on up to half the jobs, fewer when a job server has no
    # more tokens free. Among the tasks that are ready, the one with the longest chain behind
    # it (its build and its longest test, by the seconds of the last measured run) starts
    # first.
    tops = {}
    for test in tests:
        key = TOP_KEY if test.top_level else test.name
        if key not in tops:
            extra = COVER_FILES if test.top_level else []
            tops[key] = (test.top, test.files, test.lists, extra, [])
        tops[key][4].append(test)
    seconds = run_tests.read_seconds(root, "verilator", args.build, out)
    measured = {}

    def expected(name):
        return seconds.get(name, run_tests.DEFAULT_SECONDS)

    built = {}
    results = {}
    print_lock = threading.Lock()
    pool = run_tests.Pool(args.jobs)

    def tested(test, outcome):
        status, took, cpu = outcome
        with print_lock:
            results[test.key] = status
            measured[test.key] = cpu
            print(f"{status.upper():12} {test.label} [{took:.0f} s, {cpu:.0f} s CPU]", flush=True)

    def finished(key, outcome):
        ok, took, cpu, memory = outcome
        with print_lock:
            built[key] = ok
            measured[f"build:{key}"] = cpu
            print(f"{'built' if ok else 'NOT BUILT':12} {key} [{took:.0f} s, {cpu:.0f} s CPU, "
                  f"{memory:.0f} MB]", flush=True)
            if not ok:
                problems.append(f"Verilator cannot build {key}, see "
                                f"{out / 'build' / key / 'build.log'}")
        binary = out / "build" / key / "obj" / "sim"
        for test in tops[key][4]:
            if not ok:
                with print_lock:
                    results[test.key] = "not built"
                continue
            pool.add(expected(test.key), 1,
                     lambda test=test: run_one(args, test, binary, out / "tests" / test.log_name),
                     lambda outcome, test=test: tested(test, outcome))

    build_jobs = max(1, args.jobs // 2)
    for key, (top, files, lists, extra, members) in tops.items():
        jobs = build_jobs if key == TOP_KEY else 1
        chain = expected(f"build:{key}") / jobs + max(expected(test.key) for test in members)
        pool.add(chain, jobs,
                 lambda granted, key=key, top=top, files=files, lists=lists, extra=extra:
                 build(args, top, files, lists, extra, out / "build" / key, granted),
                 lambda outcome, key=key: finished(key, outcome), scalable=True)
    problems += pool.run()
    print(f"built {sum(built.values())} of {len(tops)} simulators and ran {len(results)} "
          f"tests in {time.monotonic() - start:.0f} s", flush=True)
    run_tests.write_seconds(out / run_tests.SECONDS_FILE, "verilator", args.build, measured)

    data_files = []
    for test in tests:
        status = results.get(test.key, "not run")
        if status == "pass":
            data_files.append(str(out / "tests" / test.log_name / "coverage.dat"))
            continue
        if test.known_reason(known, args.seed) is not None:
            print(f"KNOWN {status.upper():9} {test.label}: its coverage is left out")
        else:
            problems.append(f"test {test.label} does not pass under Verilator ({status}), "
                            f"see {out / 'tests' / test.log_name / 'run.log'}")

    # Merged coverage
    merged = out / "merged.dat"
    info = out / "merged.info"
    for stale in (merged, info):
        if stale.exists():
            stale.unlink()
    if data_files:
        code = log_run([args.verilator_coverage, "--write", str(merged), "--write-info",
                        str(info)] + data_files, root, out / "merge.log", args.timeout)
        if code != 0 or not merged.exists() or not info.exists():
            problems.append(f"verilator_coverage cannot merge, see {out / 'merge.log'}")
    return report(args, root, out, problems, len(tests), start)


def report(args, root, out, problems, test_count, start):
    """Figures of the merged data against the threshold and the exclusions."""
    merged = out / "merged.dat"
    info = out / "merged.info"
    if not info.exists() or not merged.exists():
        problems.append("no coverage was measured")
        for text in problems:
            print(f"ERROR: {text}")
        return 1

    sources, bin_exclusions = read_exclusions(root / EXCLUSIONS, args.build, problems)
    files = read_info(info, root)
    if not files:
        problems.append(f"the coverage data holds no line of {MEASURED}")

    # Lines and branches of rtl/, less the exclusions
    totals = {"line": [0, 0], "branch": [0, 0]}
    holes = []
    for name in sorted(files):
        lines, branches = files[name]
        for number in sorted(lines):
            if excluded(sources, name, number):
                continue
            totals["line"][0] += 1
            if lines[number] > 0:
                totals["line"][1] += 1
            else:
                holes.append(f"line    {name}:{number}")
        for number, branch in sorted(branches):
            if excluded(sources, name, number):
                continue
            totals["branch"][0] += 1
            if branches[(number, branch)] > 0:
                totals["branch"][1] += 1
            else:
                holes.append(f"branch  {name}:{number} {branch}")
    for item in sources:
        if item[3] == 0:
            print(f"note: exclusion {item[0]}:{item[1]} matches no measured line")

    # Cover points
    bins = read_bins(merged)
    if not bins:
        problems.append("the coverage data holds no cover point")
    missed_bins = []
    for name in sorted(bins):
        if bins[name] > 0:
            continue
        waived = [item for item in bin_exclusions if fnmatch.fnmatch(name, item[0])]
        for item in waived:
            item[1] += 1
        if not waived:
            missed_bins.append(name)
            holes.append(f"cover   {name}")

    (out / "holes.txt").write_text("\n".join(holes) + ("\n" if holes else ""))
    figures = {}
    for kind, (total, hit) in totals.items():
        figures[kind] = 100.0 * hit / total if total else 0.0
        print(f"{kind:7} {figures[kind]:6.2f} % ({hit} of {total}) of {MEASURED} in the "
              f"{args.build} build")
    hit_bins = sum(1 for count in bins.values() if count > 0)
    print(f"cover   {hit_bins} of {len(bins)} bins hit, {len(missed_bins)} missed without "
          f"an exclusion")
    for kind, value in figures.items():
        if value < args.threshold:
            problems.append(f"{kind} coverage {value:.2f} % is below {args.threshold} %")
    for name in missed_bins:
        problems.append(f"cover point {name} was never hit")

    for text in problems:
        print(f"ERROR: {text}")
    print(f"holes in {out / 'holes.txt'}, {test_count} tests, {time.monotonic() - start:.0f} s")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
