#!/usr/bin/env python3
"""Build each test configuration once, run its rows from that build, longest first."""

import argparse
import hashlib
import os
import pathlib
import re
import signal
import subprocess
import sys
import threading
import time

ROOT = pathlib.Path(__file__).resolve().parent.parent

# A test passes only when it exits 0, prints its pass line and reports no error
LOG_LIMIT = 64 << 20
FAIL_PATTERNS = re.compile(r"TEST FAILED|%Error|^ERROR|Assertion failed|^FAIL\b|^[\w-]+: FAIL(ED)?\b|Error:", re.MULTILINE)
PASS_PATTERN = re.compile(r"^(TEST PASSED|PASS\b|[\w-]+: PASS(ED)?\b)", re.MULTILINE)

CLOCK_TICKS = os.sysconf("SC_CLK_TCK")

# Costs in seconds of work not yet measured
DEFAULT_RUN_COST = 60.0
DEFAULT_BUILD_COST = {"verilator": 600.0}

# A Verilator build whose rows took under this share of its own compile time is
# compiled without C++ optimization, which halves the compile and slows short runs
# by less than that
QUICK_BUILD_SHARE = 0.1

# Cores this process may use, which under a CPU set or taskset is fewer than the machine has
CORES = len(os.sched_getaffinity(0))


def read_list(path):
    rows = []
    for line in pathlib.Path(path).read_text().splitlines():
        line = line.split("#", 1)[0].strip()
        if line:
            rows.append(line.split())
    return rows


def read_known(path):
    known = {}
    if pathlib.Path(path).exists():
        for line in pathlib.Path(path).read_text().splitlines():
            line = line.strip()
            if line and not line.startswith("#"):
                name, _, reason = line.partition(" ")
                known[name] = reason.strip()
    return known


def read_times(path):
    """Seconds of CPU time per row name and per build label, from an earlier run."""
    times = {}
    if path and pathlib.Path(path).exists():
        for line in pathlib.Path(path).read_text().splitlines():
            fields = line.split("#", 1)[0].split()
            if len(fields) == 2:
                times[fields[0]] = float(fields[1])
    return times


def clean_tree():
    """Git tree id of this checkout when it has no changes, else None. An untracked file in
    the top folder, such as the log of a CI run, does not count, because no test reads from there."""
    try:
        top = subprocess.run(["git", "rev-parse", "--show-toplevel"], cwd=ROOT, capture_output=True,
                             text=True, check=True).stdout.strip()
        status = subprocess.run(["git", "status", "--porcelain"], cwd=ROOT, capture_output=True,
                                text=True, check=True).stdout
        tree = subprocess.run(["git", "rev-parse", "HEAD^{tree}"], cwd=ROOT, capture_output=True,
                              text=True, check=True).stdout.strip()
    except (OSError, subprocess.CalledProcessError):
        return None
    changes = [line for line in status.splitlines() if not (line.startswith("?? ") and "/" not in line[3:])]
    if pathlib.Path(top).resolve() != ROOT or changes:
        return None
    return tree


def build_words(words):
    """The words of a row that select its build: C files, parameters and defines."""
    return [word for word in words if not word.startswith("+") or word.startswith("+define+")]


class Config:
    """One build: simulator, top, file list, C files, parameters and defines."""

    def __init__(self, simulator, top, file_list, words):
        self.simulator = simulator
        self.top = top
        self.file_list = file_list
        self.words = words
        self.rows = []
        text = " ".join([simulator, top, file_list, *words])
        digest = hashlib.sha1(text.encode()).hexdigest()[:8]
        where = pathlib.PurePath(file_list).with_suffix("").as_posix().removeprefix("dv/").replace("/", "-")
        self.label = f"{simulator}-{top}-{where}-{digest}"
        self.state = None
        self.log = None


class Task:
    def __init__(self, kind, name, cost, config, row=None):
        self.kind = kind
        self.name = name
        self.cost = cost
        self.config = config
        self.row = row
        self.priority = cost


def session_cpu(session):
    """CPU seconds so far of every live process in a session, with the children each has reaped."""
    ticks = 0
    for stat in pathlib.Path("/proc").glob("[0-9]*/stat"):
        try:
            text = stat.read_text()
        except OSError:
            continue
        fields = text[text.rindex(")") + 2:].split()
        if int(fields[3]) == session:
            ticks += sum(int(field) for field in fields[11:15])
    return ticks / CLOCK_TICKS


def run_logged(command, log, timeout, env=None, cpu_timeout=0):
    """Run a command into a log, held to timeout wall-clock seconds and, if given, to
    cpu_timeout CPU seconds; returns (exit code or None past a limit, CPU seconds)."""
    with open(log, "w") as output:
        # A process group of its own, so a time-out also ends the compilers or the simulator
        process = subprocess.Popen(command, cwd=ROOT, stdout=output, stderr=subprocess.STDOUT,
                                   start_new_session=True, env=env)
        stopped = []
        used = []
        done = threading.Event()

        # An assertion that fires on every cycle can write gigabytes, which the
        # log readers would then hold in memory, so a log past LOG_LIMIT ends the run
        def watch():
            start = time.time()
            while not done.wait(1.0):
                if time.time() - start > timeout:
                    stopped.append(f"wall-clock limit of {timeout} s reached")
                elif cpu_timeout and session_cpu(process.pid) > cpu_timeout:
                    stopped.append(f"CPU-time limit of {cpu_timeout} s reached")
                    used.append(cpu_timeout)
                elif os.path.getsize(log) > LOG_LIMIT:
                    stopped.append(f"log size limit of {LOG_LIMIT} bytes reached")
                else:
                    continue
                try:
                    os.killpg(process.pid, signal.SIGKILL)
                except ProcessLookupError:
                    pass
                return

        watcher = threading.Thread(target=watch, daemon=True)
        watcher.start()
        _, status, usage = os.wait4(process.pid, 0)
        done.set()
        watcher.join()
        process.returncode = os.waitstatus_to_exitcode(status)
    # A killed run's own children are never reaped, so their time is not in its usage
    cpu = max([usage.ru_utime + usage.ru_stime, *used])
    if stopped:
        with open(log, "a") as output:
            output.write(f"\n{stopped[0]}\n")
        return None, cpu
    return process.returncode, cpu


class Runner:
    def __init__(self, args, rows, known, times):
        self.args = args
        self.known = known
        self.build = pathlib.Path(args.build).resolve()
        self.lock = threading.Condition()
        self.free = args.jobs
        self.ready = []
        self.running = 0
        self.results = {}
        self.measured = {}
        self.passed = self.failed = self.expected = 0
        # A passing row of an unchanged checkout names its tree, so that the mutant runs
        # can take it in place of running the same test on the same tree again
        self.tree = clean_tree()

        configs = {}
        for row in rows:
            name, simulator, top, seed, file_list, *words = row
            config = Config(simulator, top, file_list, build_words(words))
            config = configs.setdefault(config.label, config)
            config.rows.append(row)
        self.configs = list(configs.values())

        # A build's priority is its own cost plus its longest row, so the builds
        # that gate long runs start first
        for config in self.configs:
            row_costs = [times.get(row[0], DEFAULT_RUN_COST) for row in config.rows]
            default = DEFAULT_BUILD_COST.get(config.simulator, 5.0)
            task = Task("build", config.label, times.get(config.label, default), config)
            task.priority = task.cost + max(row_costs)
            config.optimize = config.simulator != "verilator" or sum(row_costs) >= QUICK_BUILD_SHARE * task.cost
            config.runs = [Task("run", row[0], cost, config, row) for row, cost in zip(config.rows, row_costs)]
            self.ready.append(task)

    def pick(self):
        self.ready.sort(key=lambda task: task.priority, reverse=True)
        return self.ready.pop(0)

    def start(self):
        threads = []
        with self.lock:
            while self.ready or self.running:
                while self.ready and self.free > 0:
                    task = self.pick()
                    self.free -= 1
                    self.running += 1
                    thread = threading.Thread(target=self.work, args=(task,))
                    thread.start()
                    threads.append(thread)
                self.lock.wait()
        for thread in threads:
            thread.join()

    def work(self, task):
        try:
            if task.kind == "build":
                self.do_build(task)
            else:
                self.do_run(task)
        finally:
            with self.lock:
                self.free += 1
                self.running -= 1
                self.lock.notify_all()

    def do_build(self, task):
        config = task.config
        folder = self.build / "models" / config.label
        folder.mkdir(parents=True, exist_ok=True)
        log = folder / "build.log"
        command = ["tools/sim.sh", "build", config.simulator, str(folder), config.top, config.file_list,
                   *config.words]
        env = dict(os.environ, SIM_BUILD_JOBS=str(self.args.build_jobs), SIM_OPTIMIZE=str(int(config.optimize)))
        start = time.time()
        # Held to CPU time like a run, per compile job
        code, cpu = run_logged(command, log, 4 * self.args.build_timeout, env,
                               self.args.build_timeout * self.args.build_jobs)
        config.state = "built" if code == 0 else "failed"
        config.log = log
        config.folder = folder
        seconds = time.time() - start
        with self.lock:
            self.measured[config.label] = cpu
            state = "BUILT" if code == 0 else "NOBUILD"
            quick = "" if config.optimize else ", unoptimized"
            print(f"{state:7} {config.label} ({seconds:.0f} s, {cpu:.0f} s CPU{quick}, {log})", flush=True)
            if code != 0:
                tail = log.read_text(errors="replace").splitlines()[-15:]
                print("\n".join("        " + line for line in tail), flush=True)
            self.ready.extend(config.runs)

    def do_run(self, task):
        config = task.config
        name, simulator, top, seed, file_list, *words = task.row
        folder = self.build / name
        folder.mkdir(parents=True, exist_ok=True)
        log = folder / "run.log"
        stamp = folder / "tree"
        stamp.unlink(missing_ok=True)
        start = time.time()
        if config.state != "built":
            log.write_text(f"build of {config.label} failed, see {config.log}\n")
            ok, cpu = False, 0.0
        else:
            command = ["tools/sim.sh", "run", simulator, str(config.folder), top, seed, file_list, *words]
            # The limit is on CPU time, which a loaded machine does not stretch, with a
            # wall-clock limit behind it for a run that stops using the CPU
            threads = self.args.sim_threads
            env = dict(os.environ, SIM_THREADS=str(threads))
            cpu_limit = self.args.timeout * (threads if threads > 0 else CORES)
            code, cpu = run_logged(command, log, self.args.wall_timeout, env, cpu_limit)
            output = log.read_text(errors="replace")
            ok = code == 0 and bool(PASS_PATTERN.search(output)) and not FAIL_PATTERNS.search(output)
        if ok and self.tree:
            stamp.write_text(self.tree + "\n")
        self.report(name, ok, time.time() - start, cpu, log)

    def report(self, name, ok, seconds, cpu, log):
        with self.lock:
            self.measured[name] = cpu
            if name in self.known:
                state = "XPASS" if ok else "XFAIL"
                if ok:
                    self.failed += 1
                else:
                    self.expected += 1
            else:
                state = "PASS" if ok else "FAIL"
                if ok:
                    self.passed += 1
                else:
                    self.failed += 1
            print(f"{state:7} {name} ({seconds:.0f} s, {cpu:.0f} s CPU, {log})", flush=True)
            if state in ("FAIL", "XPASS"):
                tail = log.read_text(errors="replace").splitlines()[-15:]
                print("\n".join("        " + line for line in tail), flush=True)


def add_limit_arguments(parser):
    parser.add_argument("--jobs", type=int, default=CORES, help="builds and runs at once")
    parser.add_argument("--build-jobs", type=int, default=0, help="compiler jobs of one build (default jobs/2)")
    parser.add_argument("--sim-threads", type=int, default=1,
                        help="simulator threads of one run (0: the simulator's own choice, one per core)")
    parser.add_argument("--timeout", type=int, default=1500, help="CPU seconds for one run per simulator thread")
    parser.add_argument("--wall-timeout", type=int, default=0, help="wall-clock seconds for one run (default 4 x timeout)")
    parser.add_argument("--build-timeout", type=int, default=3600,
                        help="CPU seconds for one build per compile job; four times as many wall-clock seconds")


def finish_arguments(args):
    if args.build_jobs <= 0:
        args.build_jobs = max(1, args.jobs // 2)
    if args.wall_timeout <= 0:
        args.wall_timeout = 4 * args.timeout


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--list", default="dv/tests.txt")
    parser.add_argument("--known", default="dv/known_failures.txt")
    parser.add_argument("--build", default="build/tests")
    add_limit_arguments(parser)
    parser.add_argument("--times", default="dv/test_times.txt", help="CPU seconds of an earlier run, for the order")
    parser.add_argument("--save-times", default="", help="write this run's CPU seconds here")
    parser.add_argument("--only", default="", help="regular expression on test names")
    parser.add_argument("--simulators", default="sim verilator", help="simulator column values to run")
    args = parser.parse_args()
    finish_arguments(args)

    simulators = args.simulators.split()
    rows = [row for row in read_list(args.list) if re.search(args.only, row[0]) and row[1] in simulators]
    if not rows:
        print("no tests selected")
        return 1

    start = time.time()
    runner = Runner(args, rows, read_known(args.known), read_times(args.times))
    runner.start()
    wall = time.time() - start
    for row in rows:
        if row[0] not in runner.measured:
            print(f"FAIL    {row[0]} (never ran)")
            runner.failed += 1

    build_cpu = sum(runner.measured.get(config.label, 0.0) for config in runner.configs)
    run_cpu = sum(runner.measured.get(row[0], 0.0) for row in rows)
    print(f"known failures, not counted: {runner.expected}")
    print(f"{len(runner.configs)} builds, {len(rows)} rows: {wall:.0f} s wall, "
          f"{build_cpu:.0f} s CPU in builds, {run_cpu:.0f} s CPU in runs")
    print(f"{runner.passed} passed, {runner.failed} failed")

    if args.save_times:
        times = read_times(args.times)
        times.update(runner.measured)
        lines = ["# CPU seconds per row and per build, written by dv/run_tests.py --save-times;",
                 "# the runner reads them to start the longest work first"]
        lines += [f"{name} {seconds:.0f}" for name, seconds in sorted(times.items())]
        pathlib.Path(args.save_times).write_text("\n".join(lines) + "\n")
    return 0 if runner.failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
