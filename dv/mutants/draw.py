#!/usr/bin/env python3
"""Draw mutant lines across the units and pick each one's fault from a fixed operator list.

Lines are drawn with shuf from a fixed random source, half from control logic and half from
datapath logic. New draws only append rows to the table; existing rows are never redrawn, and
a row that left the table (removed.tsv) is never drawn again. With --units, a draw adds rows
for the named units alone, whatever the table holds.
"""

import argparse
import hashlib
import pathlib
import re
import subprocess
import tempfile

# Fault operators, tried in this order on a drawn line
OPERATORS = [
    ("==", "!="),
    ("!=", "=="),
    ("<=", "<"),
    (">=", ">"),
    ("&&", "||"),
    ("||", "&&"),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
    (" + ", " - "),
    (" - ", " + "),
    (" & ", " | "),
    (" | ", " & "),
    (" < ", " <= "),
    (" > ", " >= "),
    ("!", ""),
    ("~", ""),
]

# Each unit's own test, which must catch its mutants
UNIT_TESTS = [
    ("snk_seq_expand", "unit-expand"),
    ("snk_seq_overlap", "unit-expand-stream"),
    ("snk_seq_plan", "unit-plan"),
    ("snk_seq_layer", "unit-expand"),
    ("snk_ks_stream", "unit-expand-stream"),
    ("snk_ks", "unit-expand"),
    ("snk_rescale", "unit-expand"),
    ("snk_seq_mul", "top-red-mul_capacity"),
    ("snk_seq", "unit-seq"),
    ("snk_modmul", "unit-modmul"),
    ("snk_ntt", "unit-ntt-l8"),
    ("snk_lanes", "unit-lanes"),
    ("snk_auto", "unit-lanes"),
    ("snk_bconv", "unit-bconv"),
    ("snk_spad", "unit-spad"),
    ("snk_dma", "unit-dma"),
    ("snk_cmd", "unit-cmd"),
    ("snk_pwr", "unit-pwr"),
]

CONTROL_UNITS = ("snk_cmd", "snk_seq", "snk_ks", "snk_rescale", "snk_pwr")
CONTROL_WORDS = re.compile(r"state|valid|ready|count|busy|done|retire|grant|full|empty")
SKIP = re.compile(r"^\s*(//|import|module|endmodule|localparam|parameter|input|output|logic|"
                  r"typedef|function|endfunction|assert|assume|cover|\)|\.\w+\s*\()")


def test_of(path):
    stem = pathlib.Path(path).stem
    return next(test for prefix, test in UNIT_TESTS if stem.startswith(prefix))


def candidates(rtl):
    rows = []
    for path in sorted(rtl.glob("snk_*.sv")):
        if path.stem in ("snk_pkg", "snk_top", "snk_clk_gate", "snk_sync", "snk_ram_1rw"):
            continue
        for number, text in enumerate(path.read_text().splitlines(), start=1):
            code = text.split("//", 1)[0]
            if not code.strip() or SKIP.match(code):
                continue
            if mutate(text) is None or hits_assignment(code):
                continue
            control = path.stem.startswith(CONTROL_UNITS) or bool(CONTROL_WORDS.search(code))
            rows.append((f"{path.as_posix()}:{number}", control))
    return rows


def shuffle(lines, seed):
    # shuf reads its randomness from a file; a hash chain of the seed makes it repeatable
    with tempfile.NamedTemporaryFile() as source:
        for block in range(4096):
            source.write(hashlib.sha256(f"{seed}:{block}".encode()).digest())
        source.flush()
        result = subprocess.run(["shuf", f"--random-source={source.name}"],
                                input="\n".join(lines) + "\n", capture_output=True, text=True,
                                check=True)
    return [line for line in result.stdout.splitlines() if line]


NONBLOCKING = re.compile(r"^\s*[\w\[\]\.:'+\- ]+?<=")


def mutable_part(code):
    """Start of the text that may be mutated: past the assignment of a nonblocking statement."""
    match = NONBLOCKING.match(code)
    return match.end() if match else 0


def hits_assignment(code):
    """True where the fault would land on the nonblocking operator itself, as after a select
    with a function call, which the pattern above does not pass. Such a line does not build."""
    start = mutable_part(code)
    old = mutate(code)[0]
    if old != "<=":
        return False
    target = code[:code.find(old, start)]
    while re.search(r"\[[^\[\]]*\]", target):
        target = re.sub(r"\[[^\[\]]*\]", "", target)
    return re.fullmatch(r"\s*[\w.]+\s*", target) is not None


def mutate(text):
    code = text.split("//", 1)[0]
    start = mutable_part(code)
    for old, new in OPERATORS:
        index = code.find(old, start)
        if index >= 0:
            return old, new, text[:index] + new + text[index + len(old):]
    return None


def read_rows(path):
    lines = path.read_text().splitlines() if path.exists() else []
    return [line.split("\t") for line in lines[1:] if line.strip()]


def changed_lines(since):
    """Lines of the RTL added or changed since the given commit, as path:number."""
    diff = subprocess.run(["git", "diff", "-U0", since, "--", "rtl"], capture_output=True, text=True,
                          check=True).stdout
    lines = set()
    path = None
    for text in diff.splitlines():
        if text.startswith("+++ "):
            path = text[6:] if text.startswith("+++ b/") else None
        hunk = re.match(r"@@ -\S+ \+(\d+)(?:,(\d+))? @@", text)
        if hunk and path:
            first = int(hunk.group(1))
            lines.update(f"{path}:{number}" for number in range(first, first + int(hunk.group(2) or 1)))
    return lines


def draw_units(pool, units, count, seed):
    """count rows for each named unit, half of them in control logic where it has enough.
    A unit is a module prefix, and a longer prefix named beside it keeps its modules to itself."""
    picks = []
    for unit in units:
        def owner(stem):
            return max((name for name in units if stem.startswith(name)), key=len, default=None)
        lines = [(where, is_control) for where, is_control in pool
                 if owner(pathlib.Path(where.rsplit(":", 1)[0]).stem) == unit]
        control = shuffle([where for where, is_control in lines if is_control], seed) if lines else []
        datapath = shuffle([where for where, is_control in lines if not is_control], seed) if lines else []
        control_wanted = min(len(control), max((count + 1) // 2, count - len(datapath)))
        datapath_wanted = min(len(datapath), count - control_wanted)
        if control_wanted + datapath_wanted < count:
            print(f"{unit}: only {control_wanted + datapath_wanted} lines left to draw")
        picks += control[:control_wanted] + datapath[:datapath_wanted]
    return picks


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--count", type=int, default=30, help="rows the table is filled up to")
    parser.add_argument("--units", default="", help="module prefixes, comma-separated, to add rows for "
                        "(snk_spad,snk_dma,snk_cmd,snk_seq), instead of filling the table up")
    parser.add_argument("--add", type=int, default=2, help="rows to add for each named unit")
    parser.add_argument("--table", default="dv/mutants/table.tsv")
    parser.add_argument("--removed", default="dv/mutants/removed.tsv")
    parser.add_argument("--seed", default="snooker-mutants")
    parser.add_argument("--since", default="", help="with --units, draw only lines added or changed "
                        "since this commit")
    parser.add_argument("--test", default="", help="catching test of every row drawn, in place of "
                        "each unit's own")
    args = parser.parse_args()

    # Rows that left the table keep their line and id out of later draws, and a line
    # of the table stays out under a new number after an edit above it
    table = pathlib.Path(args.table)
    existing = read_rows(table)
    removed = read_rows(pathlib.Path(args.removed))
    taken = {row[1] for row in existing + removed}
    taken_text = {(row[1].rsplit(":", 1)[0], row[6]) for row in existing if len(row) > 6}
    pool = []
    for where, is_control in candidates(pathlib.Path("rtl")):
        path, number = where.rsplit(":", 1)
        text = pathlib.Path(path).read_text().splitlines()[int(number) - 1].strip()
        if where not in taken and (path, text) not in taken_text:
            pool.append((where, is_control))
    control_pool = {where for where, is_control in pool if is_control}

    if args.since:
        changed = changed_lines(args.since)
        pool = [(where, is_control) for where, is_control in pool if where in changed]

    if args.units:
        picks = draw_units(pool, [unit for unit in args.units.split(",") if unit], args.add, args.seed)
    else:
        control = shuffle([where for where, is_control in pool if is_control], args.seed)
        datapath = shuffle([where for where, is_control in pool if not is_control], args.seed)
        control_wanted = max(0, (args.count + 1) // 2 - sum(row[2] == "control" for row in existing))
        datapath_wanted = max(0, args.count // 2 - sum(row[2] == "datapath" for row in existing))
        picks = control[:control_wanted] + datapath[:datapath_wanted]

    lines = table.read_text().splitlines() if table.exists() else ["id\tlocation\tkind\told\tnew\ttest\tline"]
    next_id = max((int(row[0][1:]) for row in existing + removed), default=0) + 1
    for where in picks:
        path, number = where.rsplit(":", 1)
        text = pathlib.Path(path).read_text().splitlines()[int(number) - 1]
        old, new, _ = mutate(text)
        kind = "control" if where in control_pool else "datapath"
        test = args.test or test_of(path)
        lines.append(f"M{next_id:02d}\t{where}\t{kind}\t{old}\t{new}\t{test}\t{text.strip()}")
        next_id += 1
    table.write_text("\n".join(lines) + "\n")
    print(f"{len(picks)} rows added to {table}")


if __name__ == "__main__":
    main()
