#!/usr/bin/env python3
import argparse
import heapq
import os
import pathlib
import re
import shutil
import signal
import statistics
import subprocess
import sys
import threading
import time
import zlib

ROOT = pathlib.Path(__file__).resolve().parent.parent
DV = ROOT / "dv"
KNOWN_FAILURES = DV / "known_failures.txt"
COSTS = DV / "costs.txt"
DEFAULT_TIMEOUT = 600
BUILD_TIMEOUT = 1800
# Verilator runs on one thread, because a second one cost about a tenth more CPU time and saved
# no wall time. The generated C++ is the same either way.
VERILATOR_FLAGS = [
    "--cc", "--exe", "--main", "--timing", "--assert", "-Wno-fatal",
    "--x-assign", "unique", "--x-initial", "unique", "-j", "1", "--output-groups", "8",
]
# Lines, branches and cover properties of every test go to its own data file. Toggle coverage is
# left out, and dv/coverage.vlt turns the line points of the bench sources off.
COVERAGE_FLAGS = ["--coverage-line", "--coverage-user", "dv/coverage.vlt"]
COVERAGE_RUNS = "coverage_runs.txt"
BUILD_JOBS = 2
# A fast file made mostly of coroutines this long holds a test program, which gcc takes minutes to
# optimise and which runs only between clock edges. It is compiled with the slow files instead.
TEST_PROGRAM_LINES = 20000
# Lets a bench go on after a failed check, so that it reaches its own TEST FAILED line.
RUN_FLAGS = ["+verilator+rand+reset+2", "+verilator+error+limit+1000"]
# The PCH sloppiness lets ccache serve the generated C++, which Verilator compiles with a
# precompiled header. Mutant copies share the cache of the tree they were copied from.
CCACHE_SETTINGS = {
    "OBJCACHE": "ccache",
    "CCACHE_DIR": str(ROOT / "build" / "ccache"),
    "CCACHE_SLOPPINESS": "pch_defines,time_macros,include_file_mtime,include_file_ctime",
}
# Share of the CI budget that the ci suite of make test may use, in CPU seconds
TEST_BUDGET = 5500
# Costs of benches and tests missing from dv/costs.txt, in CPU seconds
UNKNOWN_BUILD_COST = 300
UNKNOWN_TEST_COST = 60
# Verilator reports this when --skip-identical found the bench up to date
SKIPPED_BUILD = "Built from 0.000 MB sources in 0 modules"


def parse_tests(bench):
    tests = []
    for line in (DV / bench / "tests.txt").read_text().splitlines():
        fields = line.split()
        if not fields or fields[0].startswith("#"):
            continue
        timeout = DEFAULT_TIMEOUT
        suite = "ci"
        plusargs = []
        for field in fields[1:]:
            if field.startswith("timeout="):
                timeout = int(field.split("=", 1)[1])
            elif field.startswith("suite="):
                suite = field.split("=", 1)[1]
            else:
                plusargs.append(field)
        tests.append({"bench": bench, "name": fields[0], "plusargs": plusargs,
                      "timeout": timeout, "suite": suite})
    return tests


def parse_known_failures():
    known = {}
    if KNOWN_FAILURES.exists():
        for line in KNOWN_FAILURES.read_text().splitlines():
            fields = line.split(maxsplit=1)
            if fields and not fields[0].startswith("#"):
                known[fields[0]] = fields[1] if len(fields) > 1 else ""
    return known


# COST TABLE
def read_costs(path=COSTS):
    costs = {}
    if path.exists():
        for line in path.read_text().splitlines():
            fields = line.split()
            if len(fields) >= 2 and not fields[0].startswith("#"):
                costs[fields[0]] = float(fields[1])
    return costs


def write_costs(measured, path=COSTS):
    """Merge measured CPU seconds into the cost table, keeping its comment lines."""
    header = []
    if path.exists():
        header = [line for line in path.read_text().splitlines() if line.startswith("#")]
    costs = read_costs(path)
    costs.update(measured)
    lines = header + [f"{name} {costs[name]:.1f}" if costs[name] < 10 else
                      f"{name} {costs[name]:.0f}" for name in sorted(costs)]
    path.write_text("\n".join(lines) + "\n")


def estimate(costs, tests, benches):
    """Cost of each build and test, from the table or from its neighbours.

    A line bench/* gives the cost of a test of the bench that has no line of its own.
    """
    known_builds = [costs[bench] for bench in costs if "/" not in bench]
    build_default = statistics.median(known_builds) if known_builds else UNKNOWN_BUILD_COST
    build_cost = {bench: costs.get(bench, build_default) for bench in benches}
    test_cost = {}
    for bench in benches:
        names = [f"{bench}/{test['name']}" for test in tests if test["bench"] == bench]
        known = [costs[name] for name in names if name in costs]
        default = statistics.median(known) if known else UNKNOWN_TEST_COST
        default = costs.get(f"{bench}/*", default)
        test_cost.update({name: costs.get(name, default) for name in names})
    return build_cost, test_cost


# JOBS
# Process groups of the running jobs, stopped when the run is stopped
ACTIVE = set()


def stop_jobs(signal_number, frame):
    for group in list(ACTIVE):
        try:
            os.killpg(group, signal.SIGKILL)
        except ProcessLookupError:
            pass
    os._exit(128 + signal_number)


def execute(command, log, timeout, environment=None):
    """Run a command with its output in log, and return exit status, timed-out flag and CPU seconds.

    The command gets its own process group, so that a time-out also stops the compilers that a
    build has started, and wait4 counts the CPU time of every process below it.
    """
    with log.open("a") as log_file:
        process = subprocess.Popen(command, cwd=ROOT, stdout=log_file, stderr=subprocess.STDOUT,
                                   stdin=subprocess.DEVNULL, env=environment,
                                   start_new_session=True)
    ACTIVE.add(process.pid)
    expired = threading.Event()

    def stop():
        expired.set()
        try:
            os.killpg(process.pid, signal.SIGKILL)
        except ProcessLookupError:
            pass

    timer = threading.Timer(timeout, stop)
    timer.start()
    _, status, usage = os.wait4(process.pid, 0)
    timer.cancel()
    ACTIVE.discard(process.pid)
    process.returncode = os.waitstatus_to_exitcode(status)
    return process.returncode, expired.is_set(), usage.ru_utime + usage.ru_stime


# BUILD
def make_flags(bench):
    """Words given to -MAKEFLAGS in the bench file list, which Verilator does not build here."""
    words = (DV / bench / "bench.f").read_text().split()
    return [words[index + 1] for index, word in enumerate(words[:-1]) if word == "-MAKEFLAGS"]


def test_program_objects(object_dir, prefix):
    classes = (object_dir / f"{prefix}_classes.mk").read_text()
    fast = re.search(r"^VM_CLASSES_FAST \+= \\\n((?:  \S+ \\\n)*)", classes, re.M)
    objects = []
    for name in fast.group(1).split("\\") if fast else []:
        source = object_dir / f"{name.strip()}.cpp"
        if not name.strip() or not source.exists():
            continue
        lines = source.read_text(errors="replace").splitlines()
        inside = 0
        start = None
        for number, line in enumerate(lines):
            if start is None and line.startswith("VlCoroutine ") and line.endswith("{"):
                start = number
            elif start is not None and line == "}":
                inside += number - start + 1
                start = None
        if inside >= TEST_PROGRAM_LINES and inside * 10 >= len(lines) * 9:
            objects.append(f"{name.strip()}.o")
    return objects


def build(bench, build_dir, coverage=True):
    top = (DV / bench / "top.txt").read_text().strip()
    object_dir = build_dir / bench
    object_dir.mkdir(parents=True, exist_ok=True)
    command = ["verilator", *VERILATOR_FLAGS, *(COVERAGE_FLAGS if coverage else []),
               "-f", f"dv/{bench}/bench.f", "--top-module", top, "-Mdir", str(object_dir)]
    log = build_dir / f"{bench}.build.log"
    log.write_text("")
    environment = dict(os.environ)
    if shutil.which("ccache"):
        environment = {**CCACHE_SETTINGS, **environment}
    status, expired, seconds = execute(command, log, BUILD_TIMEOUT, environment)
    skipped = SKIPPED_BUILD in log.read_text(errors="replace")

    # C++ COMPILE
    if status == 0 and not expired:
        command = ["make", "-C", str(object_dir), "-f", f"V{top}.mk", "-j", str(BUILD_JOBS),
                   *make_flags(bench)]
        if "OBJCACHE" in environment:
            command.append(f"OBJCACHE={environment['OBJCACHE']}")
        program = " ".join(test_program_objects(object_dir, f"V{top}"))
        if program:
            command += [f"--eval={program}: override OPT_FAST = $(OPT_SLOW)",
                        f"--eval={program}: override VK_PCH_I_FAST = $(VK_PCH_I_SLOW)",
                        f"--eval={program}: V{top}__pch.h.slow.gch"]
        # The rules above come first, so the goal of the generated makefile is named here.
        command.append("default")
        status, expired, compile_seconds = execute(command, log, BUILD_TIMEOUT, environment)
        seconds += compile_seconds
    ok = status == 0 and not expired and (object_dir / f"V{top}").exists()
    return ok, object_dir / f"V{top}", log, seconds, skipped


def coverage_file(build_dir, name):
    return build_dir / f"{name}.dat"


def run(test, binary, build_dir):
    name = f"{test['bench']}/{test['name']}"
    seed = zlib.crc32(name.encode()) % 1000000 + 1
    data = coverage_file(build_dir, name)
    data.unlink(missing_ok=True)
    command = [str(binary), *test["plusargs"], *RUN_FLAGS, f"+verilator+seed+{seed}",
               f"+verilator+coverage+file+{data}"]
    log = build_dir / test["bench"] / f"{test['name']}.log"
    log.write_text(" ".join(command) + "\n")
    status, expired, seconds = execute(command, log, test["timeout"])
    lines = log.read_text(errors="replace").splitlines()[1:]
    passed = (not expired and status == 0 and "TEST PASSED" in lines and
              not any("%Error" in line or line.startswith("TEST FAILED") for line in lines))
    if expired:
        reason = f"timeout after {test['timeout']} s"
    else:
        reason = "" if passed else f"exit {status}"
    return passed, reason, log, seconds


# SCHEDULER
def first_jobs(tests_of, build_cost, test_cost):
    """Builds ranked by the build plus the longest test of the bench."""
    return [(build_cost[bench] + max(test_cost[f"{bench}/{test['name']}"] for test in tests),
             "build", bench) for bench, tests in tests_of.items()]


def plan(slots, tests, build_cost, test_cost):
    """Wall time of the schedule that Pool follows when every job takes its cost."""
    tests_of = {}
    for test in tests:
        tests_of.setdefault(test["bench"], []).append(test)
    ready = first_jobs(tests_of, build_cost, test_cost)
    running = []
    clock = 0.0
    while ready or running:
        while ready and len(running) < slots:
            ready.sort(key=lambda job: job[0])
            _, kind, item = ready.pop()
            cost = build_cost[item] if kind == "build" else test_cost[item]
            heapq.heappush(running, (clock + cost, kind, item))
        clock, kind, item = heapq.heappop(running)
        if kind == "build":
            ready += [(test_cost[f"{item}/{test['name']}"], "test", f"{item}/{test['name']}")
                      for test in tests_of[item]]
    return clock


class Pool:
    """One pool of job slots for builds and tests.

    A bench's tests become ready when its build is done. The ready job with the longest chain
    of work behind it starts first, so that a long build or test does not end up alone at
    the tail of the run.
    """

    def __init__(self, slots, build_dir, tests, build_cost, test_cost, coverage=True):
        self.slots = slots
        self.coverage = coverage
        self.cost_log = build_dir / "costs.txt"
        self.logged = read_costs(self.cost_log)
        self.build_dir = build_dir
        self.build_cost = build_cost
        self.test_cost = test_cost
        self.tests_of = {}
        for test in tests:
            self.tests_of.setdefault(test["bench"], []).append(test)
        self.ready = first_jobs(self.tests_of, build_cost, test_cost)
        self.condition = threading.Condition()
        self.running = 0
        self.binaries = {}
        self.results = []
        self.measured = {}
        self.cpu = {"build": 0.0, "test": 0.0}

    def record(self, name, seconds):
        """Keep the latest CPU seconds of every job run in this build folder."""
        self.measured[name] = seconds
        self.logged[name] = seconds
        self.cost_log.write_text("".join(f"{job} {cost:.1f}\n"
                                         for job, cost in sorted(self.logged.items())))

    def cost(self, test):
        return self.test_cost[f"{test['bench']}/{test['name']}"]

    def work(self, kind, item):
        try:
            self.finish(kind, item)
        except Exception as error:
            with self.condition:
                if kind == "build":
                    print(f"BUILD FAIL  {item} ({error})", flush=True)
                    self.results += [(f"{item}/{test['name']}", False, "build failed", None)
                                     for test in self.tests_of[item]]
                else:
                    self.results.append((f"{item['bench']}/{item['name']}", False,
                                         f"error {error}", None))
        finally:
            with self.condition:
                self.running -= 1
                self.condition.notify_all()

    def finish(self, kind, item):
        if kind == "build":
            ok, binary, log, seconds, skipped = build(item, self.build_dir, self.coverage)
            with self.condition:
                self.cpu["build"] += seconds
                if not skipped:
                    self.record(item, seconds)
                if ok:
                    self.binaries[item] = binary
                    self.ready += [(self.cost(test), "test", test) for test in self.tests_of[item]]
                else:
                    print(f"BUILD FAIL  {item} (log {log.relative_to(ROOT)})", flush=True)
                    self.results += [(f"{item}/{test['name']}", False, "build failed", None)
                                     for test in self.tests_of[item]]
        else:
            name = f"{item['bench']}/{item['name']}"
            passed, reason, log, seconds = run(item, self.binaries[item["bench"]],
                                               self.build_dir)
            with self.condition:
                self.cpu["test"] += seconds
                self.record(name, seconds)
                self.results.append((name, passed, reason, log))

    def run(self):
        workers = []
        with self.condition:
            while self.ready or self.running:
                if self.ready and self.running < self.slots:
                    self.ready.sort(key=lambda job: job[0])
                    _, kind, item = self.ready.pop()
                    self.running += 1
                    worker = threading.Thread(target=self.work, args=(kind, item))
                    worker.start()
                    workers.append(worker)
                else:
                    self.condition.wait()
        for worker in workers:
            worker.join()


def main():
    parser = argparse.ArgumentParser(description="Build the testbenches and run their tests.")
    parser.add_argument("--bench", action="append", help="bench to run (repeatable)")
    parser.add_argument("--test", help="run only the test with this name")
    parser.add_argument("--name", action="append",
                        help="run only this bench/test (repeatable, selects its bench)")
    parser.add_argument("--build", default="build/test", help="build and log folder")
    parser.add_argument("-j", type=int, default=2, dest="jobs", help="parallel jobs")
    parser.add_argument("--suite", default="ci",
                        help="suite to run: ci (default), long (release proofs) or all")
    parser.add_argument("--update-costs", action="store_true",
                        help="write the measured CPU seconds into dv/costs.txt")
    parser.add_argument("--no-coverage", action="store_true",
                        help="build without coverage instrumentation, to measure its cost")
    parser.add_argument("--plan", action="store_true",
                        help="print the CPU seconds and wall time that dv/costs.txt predicts, "
                        "and run nothing")
    args = parser.parse_args()
    started = time.monotonic()

    all_benches = sorted(path.parent.name for path in DV.glob("*/tests.txt"))
    benches = args.bench or all_benches
    if args.name:
        benches = sorted({name.split("/", 1)[0] for name in args.name})
    failed_setup = [bench for bench in benches if bench not in all_benches]
    for bench in failed_setup:
        print(f"FAIL  {bench}: no dv/{bench}/tests.txt")
    benches = [bench for bench in benches if bench in all_benches]

    build_dir = (ROOT / args.build).resolve()
    build_dir.mkdir(parents=True, exist_ok=True)
    known = parse_known_failures()
    existing = {f"{bench}/{test['name']}" for bench in all_benches
                for test in parse_tests(bench)}
    stale = [name for name in known if name not in existing]
    for name in stale:
        print(f"FAIL  {name}: listed in known_failures.txt but no such test")
    missing = [name for name in args.name or [] if name not in existing]
    for name in missing:
        print(f"FAIL  {name}: no such test")

    tests = [test for bench in benches for test in parse_tests(bench)
             if (args.test is None or test["name"] == args.test) and
             (args.name is None or f"{bench}/{test['name']}" in args.name) and
             args.suite in ("all", test["suite"])]
    needed = sorted({test["bench"] for test in tests})

    # BUILD AND RUN
    build_cost, test_cost = estimate(read_costs(), tests, needed)
    if args.plan:
        total = sum(build_cost.values()) + sum(test_cost.values())
        print(f"{len(needed)} builds and {len(tests)} tests, {total:.0f} CPU s, about "
              f"{plan(max(1, args.jobs), tests, build_cost, test_cost):.0f} s on "
              f"{max(1, args.jobs)} jobs")
        return 0
    # A run that is stopped leaves no list, so that make coverage does not merge older data.
    (build_dir / COVERAGE_RUNS).unlink(missing_ok=True)
    pool = Pool(max(1, args.jobs), build_dir, tests, build_cost, test_cost,
                not args.no_coverage)
    signal.signal(signal.SIGTERM, stop_jobs)
    signal.signal(signal.SIGINT, stop_jobs)
    pool.run()
    results = pool.results
    if args.update_costs:
        write_costs(pool.measured)

    # COVERAGE RUN LIST
    # make coverage merges the data files of the tests listed here, which ran in this call.
    ran = sorted(name for name, _, _, log in results if log is not None)
    (build_dir / COVERAGE_RUNS).write_text(
        f"coverage {'off' if args.no_coverage else 'on'}\n" +
        "".join(f"{name} {coverage_file(build_dir, name).relative_to(build_dir)}\n"
                for name in ran))

    # SUMMARY
    passed = failed = known_failed = 0
    for name, ok, reason, log in sorted(results, key=lambda result: result[0]):
        where = f" (log {log.relative_to(ROOT)})" if log else ""
        if ok:
            passed += 1
            note = "  [listed as known failure]" if name in known else ""
            print(f"PASS  {name}{note}")
        elif name in known:
            known_failed += 1
            print(f"KNOWN FAILURE  {name}: {reason}{where}  [{known[name]}]")
        else:
            failed += 1
            print(f"FAIL  {name}: {reason}{where}")

    if not tests:
        print("no tests selected")
    print(f"{known_failed} known failures")
    print(f"{passed} passed, {failed} failed")
    print(f"CPU {pool.cpu['build']:.0f} s in builds, {pool.cpu['test']:.0f} s in tests, "
          f"wall {time.monotonic() - started:.0f} s")
    print(f"CPU {pool.cpu['build'] + pool.cpu['test']:.0f} s in all, against a share of "
          f"{TEST_BUDGET} s for the whole ci suite")
    build_failed = len(pool.binaries) < len(needed)
    if failed or build_failed or stale or failed_setup or missing or not tests:
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
