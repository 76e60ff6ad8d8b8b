#!/usr/bin/env python3
"""Line, branch and cover-point coverage of the RTL from the Verilator test rows."""

import argparse
import collections
import fnmatch
import os
import pathlib
import re
import resource
import subprocess
import sys
import time

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
from run_tests import (FAIL_PATTERNS, PASS_PATTERN, Runner, add_limit_arguments, finish_arguments,  # noqa: E402
                       read_known, read_list, read_times)

ROOT = pathlib.Path(__file__).resolve().parent.parent

# Counters added to the simulator hook's Verilator build
COVERAGE_OPTIONS = "--coverage-line --coverage-user"

COVER_PAGES = ("v_user", "v_covergroup")


def parse_points(path):
    """Yield the fields of every point in a Verilator coverage data file."""
    for line in path.read_text(errors="replace").splitlines():
        if not line.startswith("C '"):
            continue
        key, _, count = line[3:].rpartition("' ")
        fields = dict(part.split("\x02", 1) for part in key.split("\x01") if "\x02" in part)
        yield fields, int(count)


def cover_name(fields):
    """Name of a cover point: its label, or the covergroup bin, or its file and line."""
    if fields.get("page", "").startswith("v_covergroup"):
        return fields.get("h", "")
    label = fields.get("o", "")
    if label and label != "cover":
        return label
    return f"{fields.get('f', '')}:{fields.get('l', '')}"


def expand_lines(text):
    lines = set()
    for part in text.split(","):
        if "-" in part:
            first, last = part.split("-")
            lines.update(range(int(first), int(last) + 1))
        elif part:
            lines.add(int(part))
    return lines


def read_exclusions(path):
    """Rows of 'file pattern | text on the line or * | reason'."""
    exclusions = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip() or line.lstrip().startswith("#"):
            continue
        parts = [part.strip() for part in line.split("|")]
        if len(parts) != 3 or not all(parts):
            raise SystemExit(f"coverage: {path}:{number}: needs 'file | text | reason'")
        exclusions.append({"files": parts[0], "text": parts[1], "reason": parts[2], "used": 0,
                           "where": f"{path.name}:{number}"})
    return exclusions


def excluded(exclusions, file_name, source_line):
    for exclusion in exclusions:
        if not fnmatch.fnmatch(file_name, exclusion["files"]):
            continue
        if exclusion["text"] == "*" or exclusion["text"] in source_line:
            exclusion["used"] += 1
            return True
    return False


def measured_files(file_lists):
    files = []
    for file_list in file_lists:
        for line in (ROOT / file_list).read_text().splitlines():
            line = line.split("//", 1)[0].strip()
            if line.startswith("-f "):
                files += [name for name in measured_files([line[3:].strip()]) if name not in files]
            elif line.endswith(".sv") and line not in files:
                files.append(line)
    return files


def percent(hit, total):
    return f"{100.0 * hit / total:5.1f}" if total else "  n/a"


def summarize(data_file, files, exclusions):
    """Count lines and branches per file; a point that starts on an excluded line is left out."""
    sources = {}

    def source_line(file_name, number):
        if file_name not in sources:
            sources[file_name] = (ROOT / file_name).read_text(errors="replace").splitlines()
        text = sources[file_name]
        return text[number - 1] if 0 < number <= len(text) else ""

    lines = collections.defaultdict(dict)
    branches = collections.defaultdict(dict)
    for fields, count in parse_points(data_file):
        file_name = fields.get("f", "")
        if fields.get("page", "").startswith(COVER_PAGES) or file_name not in files:
            continue
        number = int(fields["l"])
        if excluded(exclusions, file_name, source_line(file_name, number)):
            continue
        if fields.get("t") == "branch":
            point = (number, fields.get("n", ""), fields.get("o", ""))
            branches[file_name][point] = branches[file_name].get(point, 0) + count
        for covered in expand_lines(fields.get("S", str(number))):
            lines[file_name][covered] = lines[file_name].get(covered, 0) + count
    return lines, branches, source_line


def cover_points(data_files):
    """Hit count of every cover point of the checkers and the testbench, and the rows that hit it."""
    counts = collections.defaultdict(int)
    where = {}
    hit_by = collections.defaultdict(set)
    for row_name, data_file in data_files:
        for fields, count in parse_points(data_file):
            if not fields.get("page", "").startswith(COVER_PAGES):
                continue
            file_name = fields.get("f", "")
            if not file_name.startswith(("rtl/", "dv/")):
                continue
            name = cover_name(fields)
            counts[name] += count
            where.setdefault(name, f"{file_name}:{fields.get('l', '')}")
            if count:
                hit_by[name].add(row_name)
    return counts, where, hit_by


def write_uncovered(path, lines, branches, source_line):
    text = []
    for file_name in sorted(set(lines) | set(branches)):
        missed = [(number, "line") for number, count in lines[file_name].items() if not count]
        missed += [(number, f"branch {comment} col {column}")
                   for (number, column, comment), count in branches[file_name].items() if not count]
        for number, kind in sorted(missed, key=lambda item: (item[0], item[1])):
            text.append(f"{file_name}:{number}: {kind}: {source_line(file_name, number).strip()}")
    path.write_text("\n".join(text) + "\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--list", action="append", help="test list; repeat for more (default dv/tests.txt)")
    parser.add_argument("--only", default="", help="regular expression on test names")
    parser.add_argument("--known", default="dv/known_failures.txt")
    parser.add_argument("--exclusions", default="dv/coverage_exclusions.txt")
    parser.add_argument("--rtl", action="append", help="file list of the measured RTL (default rtl/snk_rtl.f)")
    parser.add_argument("--build", default="build/coverage")
    add_limit_arguments(parser)
    parser.add_argument("--times", default="dv/test_times.txt", help="CPU seconds of an earlier run, for the order")
    parser.add_argument("--target", type=float, default=90.0, help="percent of all lines and of all branches")
    parser.add_argument("--report-only", action="store_true",
                        help="summarize the data that the selected rows left, without running them")
    args = parser.parse_args()
    finish_arguments(args)

    start = time.time()
    lists = args.list or ["dv/tests.txt"]
    folder = pathlib.Path(args.build).resolve()
    folder.mkdir(parents=True, exist_ok=True)
    merged = folder / "merged.dat"
    problems = []

    exclusions = read_exclusions(ROOT / args.exclusions)
    files = measured_files(args.rtl or ["rtl/snk_rtl.f"])

    rows = []
    for test_list in lists:
        if not (ROOT / test_list).exists():
            raise SystemExit(f"coverage: test list {test_list} does not exist")
        rows += [row for row in read_list(ROOT / test_list)
                 if row[1] == "verilator" and re.search(args.only, row[0])]
    if not rows:
        raise SystemExit("coverage: no test rows selected")

    # A known failure is not run: its coverage would be left out anyway, and some run for hours
    known = read_known(ROOT / args.known)
    skipped = [f"not run, known failure: {row[0]} ({known[row[0]]})" for row in rows if row[0] in known]
    rows = [row for row in rows if row[0] not in known]
    print("\n".join(skipped))

    if not args.report_only:
        # Each row writes its counters beside its log; the extra plusarg leaves the builds shared
        for row in rows:
            (folder / row[0] / "coverage.dat").unlink(missing_ok=True)
            row.append(f"+verilator+coverage+file+{folder / row[0] / 'coverage.dat'}")
        os.environ["SIM_VERILATOR_OPTIONS"] = COVERAGE_OPTIONS
        Runner(args, rows, {}, read_times(args.times)).start()

    # The data of every row whose last run passed
    data_files = []
    for row in rows:
        log = folder / row[0] / "run.log"
        data = folder / row[0] / "coverage.dat"
        output = log.read_text(errors="replace") if log.exists() else ""
        if not PASS_PATTERN.search(output) or FAIL_PATTERNS.search(output):
            problems.append(f"{row[0]} has no passing run")
        elif not data.exists():
            problems.append(f"{row[0]} wrote no coverage data")
        else:
            data_files.append((row[0], data))
    if not data_files:
        raise SystemExit("coverage: no row has coverage data")
    merged.unlink(missing_ok=True)
    subprocess.run(["verilator_coverage", "--write", str(merged), *(str(data) for _, data in data_files)],
                   cwd=ROOT, check=True)
    subprocess.run(["verilator_coverage", "--annotate-min", "1", "--annotate", str(folder / "annotated"),
                    str(merged)], cwd=ROOT, check=True, stdout=subprocess.DEVNULL)

    passing = {name for name, _ in data_files}
    compiled = set(measured_files(sorted({row[4] for row in rows if row[0] in passing})))
    lines, branches, source_line = summarize(merged, files, exclusions)
    write_uncovered(folder / "uncovered.txt", lines, branches, source_line)

    # Per file in list order, then the total and the lowest files
    report = [f"{'file':36} {'lines':>15} {'%':>6} {'branches':>15} {'%':>6}"]
    figures = []
    line_hit = line_total = branch_hit = branch_total = 0
    for file_name in files:
        file_lines = lines.get(file_name, {})
        file_branches = branches.get(file_name, {})
        hit = sum(1 for count in file_lines.values() if count)
        taken = sum(1 for count in file_branches.values() if count)
        if not file_lines and not file_branches:
            # Packages and plain interfaces hold no statement that Verilator counts
            if file_name in compiled:
                report.append(f"{file_name:36} {'no statements':>15}")
            else:
                problems.append(f"{file_name} is compiled by no passing row")
                report.append(f"{file_name:36} {'not compiled':>15}")
            continue
        figures.append((file_name, 100.0 * hit / max(1, len(file_lines)),
                        100.0 * taken / max(1, len(file_branches)) if file_branches else 100.0))
        line_hit += hit
        line_total += len(file_lines)
        branch_hit += taken
        branch_total += len(file_branches)
        report.append(f"{file_name:36} {hit:>7}/{len(file_lines):<7} {percent(hit, len(file_lines))} "
                      f"{taken:>7}/{len(file_branches):<7} {percent(taken, len(file_branches))}")
    report.append(f"{'total':36} {line_hit:>7}/{line_total:<7} {percent(line_hit, line_total)} "
                  f"{branch_hit:>7}/{branch_total:<7} {percent(branch_hit, branch_total)}")
    report.append(f"The {args.target:g}% threshold applies to the total of lines and the total of "
                  "branches, not to each file.")
    lowest = sorted(figures, key=lambda figure: min(figure[1], figure[2]))[:5]
    report.append("lowest files: " + ", ".join(f"{name} ({lines_pc:.1f}% lines, {branches_pc:.1f}% branches)"
                                               for name, lines_pc, branches_pc in lowest))

    # Cover points, each with the rows that hit it
    counts, where, hit_by = cover_points(data_files)
    report.append("")
    report.append(f"cover points hit: {sum(1 for count in counts.values() if count)} of {len(counts)}")
    for name in sorted(counts, key=lambda name: (where[name], name)):
        rows_hit = sorted(hit_by[name])
        shown = ", ".join(rows_hit[:4]) + (f" and {len(rows_hit) - 4} more" if len(rows_hit) > 4 else "")
        report.append(f"  {name:40} {counts[name]:>10}  {shown or 'never hit'}")
        if not counts[name]:
            problems.append(f"cover point {name} ({where[name]}) never hit")
    if not counts:
        problems.append("no cover points in the data")

    for exclusion in exclusions:
        if not exclusion["used"]:
            report.append(f"exclusion {exclusion['where']} matches no coverage point")
    if line_total == 0 or 100.0 * line_hit / line_total < args.target:
        problems.append(f"line coverage {percent(line_hit, line_total).strip()}% is below {args.target:g}%")
    if branch_total == 0 or 100.0 * branch_hit / branch_total < args.target:
        problems.append(f"branch coverage {percent(branch_hit, branch_total).strip()}% is below {args.target:g}%")

    usage = resource.getrusage(resource.RUSAGE_CHILDREN)
    report.append("")
    report.append(f"time: {time.time() - start:.0f} s wall, {usage.ru_utime + usage.ru_stime:.0f} s CPU")
    report += skipped
    report += [f"FAIL: {problem}" for problem in problems]
    report.append("coverage: PASS" if not problems else f"coverage: FAIL ({len(problems)} problems)")
    text = "\n".join(report) + "\n"
    (folder / "coverage.txt").write_text(text)
    print(text, end="")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
