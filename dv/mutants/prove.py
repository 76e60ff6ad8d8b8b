#!/usr/bin/env python3
"""Prove each mutant of equivalent.txt equal to the unmodified RTL with eqy."""

import argparse
import pathlib
import re
import shutil
import subprocess
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
from draw import mutate  # noqa: E402
from run import export, find_line, read_table, read_waivers  # noqa: E402

HERE = pathlib.Path(__file__).resolve().parent


def prove(row, tree, build, timeout):
    """eqy reads gold/ and gate/ below its working folder, so the job files name them so."""
    jobs = sorted(HERE.glob(f"{row['id']}.eqy")) + sorted(HERE.glob(f"{row['id']}_*.eqy"))
    if not jobs:
        return "no proof script", f"no {row['id']}.eqy job"
    work = build / row["id"]
    shutil.copytree(tree, work / "gold")
    shutil.copytree(tree, work / "gate")

    path, _number = row["location"].rsplit(":", 1)
    target = work / "gate" / path
    lines = target.read_text().splitlines(keepends=True) if target.exists() else []
    index = find_line(lines, row)
    result = mutate(lines[index]) if index is not None else None
    if result is None or result[0] != row["old"] or result[1] != row["new"]:
        return "gone", "line no longer holds the old text"
    lines[index] = result[2]
    target.write_text("".join(lines))

    for job in jobs:
        shutil.copy(job, work / job.name)
        try:
            run = subprocess.run(["eqy", "-f", job.name, "-d", job.stem], cwd=work,
                                 capture_output=True, text=True, timeout=timeout)
        except subprocess.TimeoutExpired:
            return "timeout", f"{job.name}: no answer in {timeout} s"
        (work / f"{job.stem}.log").write_text(run.stdout + run.stderr)
        if run.returncode != 0 or not re.search(r"DONE \(PASS", run.stdout):
            lines = [line for line in run.stdout.splitlines() if re.search(r"ERROR|FAIL|DONE", line)]
            return "not proved", f"{job.name}: {lines[-1] if lines else f'eqy exited {run.returncode}'}"
    return "proved", " ".join(job.name for job in jobs)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default="dv/mutants/table.tsv")
    parser.add_argument("--equivalent", default="dv/mutants/equivalent.txt")
    parser.add_argument("--ids", default="", help="regular expression on the mutant id")
    parser.add_argument("--rev", default="HEAD", help="commit whose tree is mutated")
    parser.add_argument("--build", default="build/mutant-proofs")
    parser.add_argument("--timeout", type=int, default=3600)
    args = parser.parse_args()

    listed = read_waivers(args.equivalent)
    rows = [row for row in read_table(args.table) if row["id"] in listed and re.search(args.ids, row["id"])]
    if not rows:
        print("no equivalent mutants listed")
        return 1

    build = pathlib.Path(args.build).resolve()
    shutil.rmtree(build, ignore_errors=True)
    tree = build / "tree"
    export(args.rev, tree)

    failed = 0
    for row in rows:
        state, note = prove(row, tree, build, args.timeout)
        failed += state != "proved"
        print(f"{state:10} {row['id']} {row['location']} '{row['old']}' -> '{row['new']}' {note}",
              flush=True)
    print(f"{len(rows) - failed} passed, {failed} failed")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
