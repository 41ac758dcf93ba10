#!/usr/bin/env python3
"""Run the enabled rows of the mutant table, each on its own copy of rtl/ and in its own build."""

import argparse
import shutil
import subprocess
import sys
import threading
import time
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent.parent))
import run_tests  # noqa: E402

COLUMNS = ["id", "unit", "file", "line", "kind", "old", "new", "test", "build", "enabled"]
BUILDS = ["small", "large"]
ENABLED = {"yes", "y", "1", "true", "on"}
WAIVED = "waived"
WAIVER_LIMIT = 2
RUNNER = Path("dv/run_tests.py")
# The testbench ends a failing test, its cycle watchdog included, with exit code 1. Any other
# failure (a crash, a signal, a missing pass line) is no verdict and is never counted as a kill.
KILL_DETAIL = "exit code 1"


def read_table(path):
    lines = [line for line in path.read_text().splitlines() if not line.startswith("#")]
    if not lines or lines[0].split("\t") != COLUMNS:
        raise SystemExit(f"ERROR: {path} does not start with the header " + " ".join(COLUMNS))
    rows = []
    for number, line in enumerate(lines[1:], start=2):
        if not line.strip():
            continue
        fields = line.split("\t")
        if len(fields) != len(COLUMNS):
            raise SystemExit(f"ERROR: {path}: row {number} of the table: expected {len(COLUMNS)} columns")
        row = dict(zip(COLUMNS, fields))
        if row["build"] not in BUILDS:
            raise SystemExit(f"ERROR: {path}: row {row['id']}: build must be small or large, "
                             f"not {row['build']!r}")
        rows.append(row)
    return rows


def run_test(args, build, root, test, out_dir):
    """Status of one test of one build in one tree: pass, fail, error or timeout."""
    out_dir.mkdir(parents=True, exist_ok=True)
    results = out_dir / "results.tsv"
    command = [
        sys.executable, str(RUNNER.resolve()), "--build", build, "--seed", str(args.seed),
        "--test", test, "--jobs", "1", "--timeout", str(args.timeout), "--sim", args.sim,
        "--check", args.check, "--top-options", args.top_options, "--top-build", args.top_build,
        "--top-run", args.top_run, "--root", str(root),
        "--out", str(out_dir), "--results", str(results),
    ]
    with open(out_dir / "runner.log", "w") as log:
        subprocess.run(command, stdout=log, stderr=subprocess.STDOUT, stdin=subprocess.DEVNULL)
    if not results.exists():
        return "error", "the test runner wrote no result"
    for line in results.read_text().splitlines():
        fields = line.split("\t")
        if fields[0] == test:
            return fields[1], fields[2] if len(fields) > 2 else ""
    return "error", f"no test named {test}"


def run_mutant(args, row, baseline, name):
    base_status = baseline.get((row["build"], row["test"]), ("error", ""))
    if base_status[0] != "pass":
        return "not run", f"test {row['test']} fails without the mutant"

    tree = Path(args.out).resolve() / name
    if tree.exists():
        shutil.rmtree(tree)
    tree.mkdir(parents=True)
    shutil.copytree("rtl", tree / "rtl", symlinks=True)
    (tree / "dv").symlink_to(Path("dv").resolve())

    target = tree / row["file"]
    if not target.exists():
        return "stale", f"{row['file']} does not exist"
    lines = target.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        return "stale", f"line {row['line']} no longer holds the old text"
    line = lines[index]
    indent = line[:len(line) - len(line.lstrip())]
    lines[index] = indent + row["new"] + "\n"
    target.write_text("".join(lines))

    status, detail = run_test(args, row["build"], tree, row["test"], tree / "tests")
    if status == "fail":
        return ("killed", detail) if detail == KILL_DETAIL else ("no verdict", detail)
    outcome = {
        "pass": "survived",
        "error": "build error",
        "timeout": "time-out",
    }.get(status, "build error")
    return outcome, detail


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", required=True)
    parser.add_argument("--build", choices=BUILDS,
                        help="run only the rows of this build (default: every row in its own)")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--jobs", type=int, default=1)
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--sim", required=True)
    parser.add_argument("--check", required=True)
    parser.add_argument("--top-options", default="")
    parser.add_argument("--top-build", default="")
    parser.add_argument("--top-run", default="")
    parser.add_argument("--out", required=True)
    parser.add_argument("--only", default="",
                        help="comma-separated row ids to run, enabled or not")
    parser.add_argument("--tests", default="",
                        help="comma-separated tests to try on each row instead of its own")
    args = parser.parse_args()

    table = Path(args.table)
    if not table.exists():
        print(f"ERROR: {table} is missing; draw rows with make mutants-draw")
        return 1
    table_rows = read_table(table)
    waived = [row["id"] for row in table_rows if row["enabled"].strip().lower() == WAIVED]
    if args.only:
        wanted = set(args.only.split(","))
        rows = [row for row in table_rows if row["id"] in wanted]
    else:
        rows = [row for row in table_rows if row["enabled"].strip().lower() in ENABLED]
    if args.build:
        rows = [row for row in rows if row["build"] == args.build]
    if not rows:
        scope = f" for the {args.build} build" if args.build else ""
        print(f"ERROR: {table} has no enabled rows{scope}; draw rows with make mutants-draw")
        return 1

    # A search tries each chosen row against other tests, one run per pair
    if args.tests:
        rows = [dict(row, test=test, run=f"{row['id']}-{test}")
                for row in rows for test in args.tests.split(",")]
    for row in rows:
        row.setdefault("run", row["id"])

    out = Path(args.out).resolve()
    out.mkdir(parents=True, exist_ok=True)

    # Every test must pass on the design as it is, in each build it has rows in, or its kills
    # mean nothing. The mutants of a test start as soon as its own run on the design has
    # passed, the longest tests first. A build's testbench is built only for its own rows.
    seconds = {build: run_tests.read_seconds(Path(".").resolve(), "sim", build)
               for build in BUILDS}
    print_lock = threading.Lock()
    baseline = {}
    outcomes = {}
    pool = run_tests.Pool(args.jobs)

    def expected(build, test):
        return seconds[build].get(test, run_tests.DEFAULT_SECONDS)

    def mutated(row, outcome, took):
        with print_lock:
            outcomes[row["run"]] = outcome
            text = f" ({outcome[1]})" if outcome[1] and outcome[0] != "killed" else ""
            print(f"{row['id']} {row['file']}:{row['line']} {row['test']} ({row['build']}): "
                  f"{outcome[0]}{text} [{took:.0f} s]", flush=True)

    def timed(function):
        begin = time.monotonic()
        result = function()
        return result, time.monotonic() - begin

    def passed_baseline(build, test, outcome):
        result, took = outcome
        with print_lock:
            baseline[(build, test)] = result
            print(f"baseline {test} ({build}): {result[0]} [{took:.0f} s]", flush=True)
        for row in rows:
            if (row["build"], row["test"]) != (build, test):
                continue
            pool.add(expected(build, test), 1,
                     lambda row=row: timed(lambda: run_mutant(args, row, baseline, row["run"])),
                     lambda outcome, row=row: mutated(row, *outcome))

    tests = sorted({(row["build"], row["test"]) for row in rows})
    for build, test in tests:
        count = sum(1 for row in rows if (row["build"], row["test"]) == (build, test))
        pool.add(expected(build, test) * (1 + count), 1,
                 lambda build=build, test=test: timed(
                     lambda: run_test(args, build, Path(".").resolve(), test,
                                      out / "baseline" / build / test)),
                 lambda outcome, build=build, test=test: passed_baseline(build, test, outcome))
    errors = pool.run()
    for row in rows:
        outcomes.setdefault(row["run"], ("not run", "the runner stopped before it"))

    with open(out / "results.tsv", "w") as results:
        results.write("id\tunit\tfile\tline\tkind\ttest\tbuild\toutcome\tdetail\n")
        for row in rows:
            outcome, detail = outcomes[row["run"]]
            results.write("\t".join([row["id"], row["unit"], row["file"], row["line"],
                                     row["kind"], row["test"], row["build"], outcome,
                                     detail]) + "\n")

    counts = {}
    for outcome, _ in outcomes.values():
        counts[outcome] = counts.get(outcome, 0) + 1
    order = ["killed", "survived", "no verdict", "build error", "time-out", "stale", "not run"]
    print(", ".join(f"{counts.get(name, 0)} {name}" for name in order))
    print(f"{len(waived)} waived: {' '.join(waived) if waived else 'none'}")
    print(f"results in {out / 'results.tsv'}")
    for error in errors:
        print(f"ERROR: the runner failed: {error}")
    if errors:
        return 1
    if len(waived) > WAIVER_LIMIT:
        print(f"ERROR: {len(waived)} rows are waived, and at most {WAIVER_LIMIT} may be")
        return 1
    return 0 if counts.get("killed", 0) == len(rows) else 1


if __name__ == "__main__":
    sys.exit(main())
