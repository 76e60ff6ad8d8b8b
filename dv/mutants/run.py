#!/usr/bin/env python3
"""Apply each mutant of the table to a copy of the committed tree and run the test that should catch it."""

import argparse
import concurrent.futures
import os
import pathlib
import re
import shutil
import subprocess
import sys
import time

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "tools"))
sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1]))
from draw import mutate  # noqa: E402
from run_tests import FAIL_PATTERNS, PASS_PATTERN  # noqa: E402
from sim_log import first_report  # noqa: E402

MAX_WAIVERS = 2
LINT = ["verilator", "--lint-only", "--timing", "-Wno-fatal", "-Wno-lint", "-Wno-style"]

# The line that the test runner adds to a log when it stops a run at one of its limits
RUNNER_STOP = re.compile(r"^(?:wall-clock limit of \d+ s|CPU-time limit of \d+ s|log size limit of \d+ bytes) reached$",
                         re.MULTILINE)
BUILD_FAILED = re.compile(r"^build of \S+ failed", re.MULTILINE)

# The testbench's own failure line, which its cycle and simulated-time watchdogs print too
VERDICT = re.compile(r"^(?:TEST FAILED\b|FAIL\b|[\w-]+: FAIL(?:ED)?\b).*", re.MULTILINE)

# Expected CPU seconds of a test with no entry in the runner's times, for the order of runs
DEFAULT_COST = 60.0


def read_table(path):
    lines = pathlib.Path(path).read_text().splitlines()
    header = lines[0].split("\t")
    return [dict(zip(header, line.split("\t"))) for line in lines[1:] if line.strip()]


def read_waivers(path):
    waivers = {}
    if pathlib.Path(path).exists():
        for line in pathlib.Path(path).read_text().splitlines():
            if line.strip() and not line.startswith("#"):
                mutant, _, reason = line.partition(" ")
                waivers[mutant] = reason.strip()
    return waivers


def read_tests(path):
    rows = {}
    for line in pathlib.Path(path).read_text().splitlines():
        line = line.split("#", 1)[0].strip()
        if line:
            name, _simulator, top, _seed, file_list, *rest = line.split()
            rows[name] = (top, file_list, [word for word in rest if word.startswith("-G")])
    return rows


def read_costs(path):
    """CPU seconds per test from the runner's record of earlier runs."""
    costs = {}
    if path.exists():
        for line in path.read_text().splitlines():
            fields = line.split("#", 1)[0].split()
            if len(fields) == 2:
                costs[fields[0]] = float(fields[1])
    return costs


def export(rev, target):
    """Unpack the committed tree, so uncommitted edits in the work tree never reach a run."""
    target.mkdir(parents=True)
    archive = subprocess.run(["git", "archive", "--format=tar", rev], capture_output=True, check=True)
    subprocess.run(["tar", "-x", "-C", str(target)], input=archive.stdout, check=True)


def lint(work, test=None):
    """Build check of the catching testbench, or of the whole design, without running."""
    if test:
        top, file_list, params = test
        command = [*LINT, "--top-module", top, "-f", file_list, *params]
    else:
        command = [*LINT, "--top-module", "snk_top", "-f", "rtl/snk_rtl.f"]
    result = subprocess.run(command, cwd=work, capture_output=True, text=True)
    if result.returncode == 0:
        return None
    errors = [line for line in result.stderr.splitlines() if line.startswith("%Error")]
    return errors[0] if errors else f"lint exited {result.returncode}"


def first_failure(text):
    """The first failure of the test's own in a log, quoted briefly, or None: a runtime
    $error or $fatal, a failed assertion or the testbench's failure line."""
    report = first_report(text)
    found = [report] if report else []
    verdict = VERDICT.search(text)
    if verdict:
        found.append((verdict.start(), verdict.group(0).strip()))
    return min(found)[1] if found else None


def run_test(work, name, timeout, logs):
    """Run one test in a copy and judge its log. A failed run is a kill only when its log
    shows a failure of the test's own, also when the runner stopped it at a limit."""
    start = time.time()
    # The runner ends the simulator's whole process group at its own limits
    environment = dict(os.environ, SIM_FIRST_FAILURE="1")
    returncode = subprocess.run([sys.executable, "dv/run_tests.py", "--only", f"^{re.escape(name)}$",
                                 "--known", "/dev/null", "--build", "build/tests", "--jobs", "1",
                                 "--timeout", str(timeout)],
                                cwd=work, stdout=subprocess.DEVNULL, stderr=subprocess.DEVNULL,
                                env=environment, check=False).returncode
    seconds = time.time() - start
    log = work / "build" / "tests" / name / "run.log"
    text = log.read_text(errors="replace") if log.exists() else ""
    if logs:
        logs.mkdir(parents=True, exist_ok=True)
        if log.exists():
            shutil.copy(log, logs / f"{work.name}-{name}.log")

    stop = RUNNER_STOP.search(text)
    failure = first_failure(text)
    if returncode == 0:
        return "passed", seconds, ""
    if BUILD_FAILED.search(text):
        return "nobuild", seconds, "the simulator did not build the testbench"
    if failure:
        return "failed", seconds, failure + (f", then {stop.group(0)}" if stop else "")
    if stop:
        return "stopped", seconds, f"{stop.group(0)} with no failure of the test's own"
    lines = [line.strip() for line in text.splitlines() if line.strip()]
    return "error", seconds, f"no failure of the test's own: {lines[-1] if lines else 'empty log'}"


def find_line(lines, row):
    """Index of the drawn line: the copy of its text nearest its drawn line number, so that
    edits above it do not move the fault onto another line."""
    number = int(row["location"].rsplit(":", 1)[1])
    matches = [index for index, text in enumerate(lines) if text.strip() == row["line"]]
    return min(matches, key=lambda index: abs(index + 1 - number)) if matches else None


def run_mutant(row, tree, build, tests, timeout):
    work = build / row["id"]
    shutil.rmtree(work, ignore_errors=True)
    shutil.copytree(tree, work)
    path, _number = row["location"].rsplit(":", 1)
    target = work / path
    lines = target.read_text().splitlines(keepends=True) if target.exists() else []
    index = find_line(lines, row)
    result = mutate(lines[index]) if index is not None else None
    if result is None or result[0] != row["old"] or result[1] != row["new"]:
        return row, "gone", "line no longer holds the old text", 0.0
    lines[index] = result[2]
    target.write_text("".join(lines))

    error = lint(work, tests[row["test"]])
    if error:
        return row, "nobuild", error, 0.0

    state, seconds, note = run_test(work, row["test"], timeout, build / "logs")
    state = {"failed": "killed", "passed": "survived"}.get(state, state)
    if state == "killed":
        shutil.rmtree(work, ignore_errors=True)
    return row, state, note, seconds


def passed_before(name, runs, tree):
    """Whether the test runner passed this test on an unchanged checkout of the same tree."""
    if not runs:
        return False
    stamp = runs / name / "tree"
    log = runs / name / "run.log"
    if not stamp.exists() or not log.exists() or stamp.read_text().strip() != tree:
        return False
    text = log.read_text(errors="replace")
    return bool(PASS_PATTERN.search(text)) and not FAIL_PATTERNS.search(text)


def run_unmodified(name, build, tests, timeout):
    """The whole design must build, and each catching test must pass, on the unmodified copy."""
    work = build / "unmodified"
    error = lint(work, tests.get(name))
    if error:
        return name, "nobuild", error, 0.0
    if name not in tests:
        return name, "passed", "", 0.0
    state, seconds, note = run_test(work, name, timeout, build / "logs")
    return name, state, note, seconds


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default="dv/mutants/table.tsv")
    parser.add_argument("--waivers", default="dv/mutants/waivers.txt")
    parser.add_argument("--equivalent", default="dv/mutants/equivalent.txt")
    parser.add_argument("--tests", default="", help="regular expression on the catching test")
    parser.add_argument("--ids", default="", help="regular expression on the mutant id")
    parser.add_argument("--rev", default="HEAD", help="commit whose tree is mutated")
    parser.add_argument("--build", default="build/mutants")
    parser.add_argument("--jobs", type=int, default=3)
    parser.add_argument("--timeout", type=int, default=900, help="CPU-time limit of one run in seconds")
    parser.add_argument("--results", default="", help="write a tab-separated result per mutant here")
    parser.add_argument("--passed", default="",
                        help="test runner's build folder whose passes on the same tree stand for unmodified runs")
    args = parser.parse_args()

    waivers = read_waivers(args.waivers)
    equivalent = read_waivers(args.equivalent)
    rows = [row for row in read_table(args.table)
            if re.search(args.tests, row["test"]) and re.search(args.ids, row["id"])]
    if not rows:
        print("no mutants selected")
        return 1
    if len(waivers) > MAX_WAIVERS:
        print(f"{len(waivers)} waivers, at most {MAX_WAIVERS} are allowed")
        return 1

    build = pathlib.Path(args.build).resolve()
    shutil.rmtree(build, ignore_errors=True)
    tree = build / "tree"
    export(args.rev, tree)
    tests = read_tests(tree / "dv" / "tests.txt")
    names = sorted({row["test"] for row in rows})
    unknown = [name for name in names if name not in tests]
    if unknown:
        print(f"tests named in the table but missing from the test list: {' '.join(unknown)}")
        return 1
    shutil.copytree(tree, build / "unmodified")

    # The unmodified copy runs every catching test alongside the mutants, and a kill
    # only counts when that test passed on it. A pass of the test runner on an unchanged
    # checkout of the same tree, as make test leaves in CI, stands for that run.
    # Runs start longest test first, and the unmodified run of a test ahead of its mutants.
    tree_id = subprocess.run(["git", "rev-parse", f"{args.rev}^{{tree}}"], capture_output=True, text=True,
                             check=True).stdout.strip()
    runs = pathlib.Path(args.passed).resolve() if args.passed else None
    unmodified = {}
    for name in names:
        if passed_before(name, runs, tree_id):
            unmodified[name] = "passed"
            print(f"passed   unmodified ({name}, run by the test runner on tree {tree_id[:12]})", flush=True)
    costs = read_costs(tree / "dv" / "test_times.txt")
    tasks = [(costs.get(name, DEFAULT_COST), 1, run_unmodified, (name, build, tests, args.timeout))
             for name in names if name not in unmodified]
    tasks.append((0.0, 1, run_unmodified, ("design", build, tests, args.timeout)))
    tasks += [(costs.get(row["test"], DEFAULT_COST), 0, run_mutant, (row, tree, build, tests, args.timeout))
              for row in rows]
    tasks.sort(key=lambda task: task[:2], reverse=True)

    start = time.time()
    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(function, *arguments) for _, _, function, arguments in tasks]
        for future in concurrent.futures.as_completed(futures):
            outcome = future.result()
            if isinstance(outcome[0], str):
                name, state, note, seconds = outcome
                unmodified[name] = state
                print(f"{state:8} unmodified ({name}, {seconds:.0f} s) {note if state != 'passed' else ''}",
                      flush=True)
                continue
            row, state, note, seconds = outcome
            if state == "survived" and row["id"] in equivalent:
                state = "equivalent"
                note = equivalent[row["id"]]
            elif state == "survived" and row["id"] in waivers:
                state = "waived"
                note = waivers[row["id"]]
            results.append((row, state, seconds, note))
            print(f"{state:8} {row['id']} {row['location']} '{row['old']}' -> '{row['new']}' "
                  f"({row['test']}, {seconds:.0f} s) {note}", flush=True)

    broken = [name for name in unmodified if unmodified[name] != "passed"]
    if broken:
        print(f"the unmodified tree does not build or pass {' '.join(broken)}, so its kills do not count")
        results = [(row, "unchecked" if row["test"] in broken and state == "killed" else state, seconds, note)
                   for row, state, seconds, note in results]
    for listing, kind in ((waivers, "waived"), (equivalent, "equivalent")):
        for mutant in sorted(listing):
            if any(row["id"] == mutant and state != kind for row, state, _, _ in results):
                print(f"note: {mutant} is listed as {kind} but did not survive")

    results.sort(key=lambda result: result[0]["id"])
    if args.results:
        with open(args.results, "w") as out:
            out.write("id\tresult\tseconds\tnote\n")
            for row, state, seconds, note in results:
                out.write(f"{row['id']}\t{state}\t{seconds:.0f}\t{note}\n")

    # A survivor passes only when it is proved equivalent (make mutants-proofs) or waived.
    # Any other survivor, a run stopped by the runner with no failure of the test's own,
    # a failed run with none, a row that does not build or lost its line, and a broken
    # unmodified tree fail the run
    counts = {}
    for _, state, _, _ in results:
        counts[state] = counts.get(state, 0) + 1
    passed = counts.get("killed", 0) + counts.get("waived", 0) + counts.get("equivalent", 0)
    failed = len(results) - passed + len(broken)
    print(", ".join(f"{count} {state}" for state, count in sorted(counts.items()))
          + f" in {time.time() - start:.0f} s")
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
