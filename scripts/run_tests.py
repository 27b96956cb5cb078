#!/usr/bin/env python3
import argparse
import concurrent.futures
import os
import pathlib
import shutil
import subprocess
import sys
import zlib

ROOT = pathlib.Path(__file__).resolve().parent.parent
DV = ROOT / "dv"
KNOWN_FAILURES = DV / "known_failures.txt"
DEFAULT_TIMEOUT = 600
BUILD_TIMEOUT = 1800
VERILATOR_FLAGS = [
    "--binary", "--timing", "--assert", "-Wno-fatal",
    "--x-assign", "unique", "--x-initial", "unique", "-j", "2",
]
# Lets a bench go on after a failed check, so that it reaches its own TEST FAILED line.
RUN_FLAGS = ["+verilator+rand+reset+2", "+verilator+error+limit+1000"]
# The PCH sloppiness lets ccache serve the generated C++, which Verilator compiles with a
# precompiled header. Mutant copies share the cache of the tree they were copied from.
CCACHE_SETTINGS = {
    "OBJCACHE": "ccache",
    "CCACHE_DIR": str(ROOT / "build" / "ccache"),
    "CCACHE_SLOPPINESS": "pch_defines,time_macros,include_file_mtime,include_file_ctime",
}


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


def build(bench, build_dir):
    bench_dir = DV / bench
    top = (bench_dir / "top.txt").read_text().strip()
    object_dir = build_dir / bench
    object_dir.mkdir(parents=True, exist_ok=True)
    command = ["verilator", *VERILATOR_FLAGS, "-f", f"dv/{bench}/bench.f",
               "--top-module", top, "-Mdir", str(object_dir)]
    log = build_dir / f"{bench}.build.log"
    environment = dict(os.environ)
    if shutil.which("ccache"):
        environment = {**CCACHE_SETTINGS, **environment}
    try:
        with log.open("w") as log_file:
            result = subprocess.run(command, cwd=ROOT, stdout=log_file,
                                    stderr=subprocess.STDOUT, timeout=BUILD_TIMEOUT,
                                    stdin=subprocess.DEVNULL, env=environment)
        ok = result.returncode == 0 and (object_dir / f"V{top}").exists()
    except subprocess.TimeoutExpired:
        ok = False
    return bench, ok, object_dir / f"V{top}", log


def run(test, binary, build_dir):
    name = f"{test['bench']}/{test['name']}"
    seed = zlib.crc32(name.encode()) % 1000000 + 1
    command = [str(binary), *test["plusargs"], *RUN_FLAGS, f"+verilator+seed+{seed}"]
    log = build_dir / test["bench"] / f"{test['name']}.log"
    try:
        result = subprocess.run(command, cwd=ROOT, capture_output=True, text=True,
                                errors="replace", timeout=test["timeout"],
                                stdin=subprocess.DEVNULL)
        output = result.stdout + result.stderr
        lines = output.splitlines()
        passed = (result.returncode == 0 and "TEST PASSED" in lines and
                  not any("%Error" in line or line.startswith("TEST FAILED") for line in lines))
        reason = "" if passed else f"exit {result.returncode}"
    except subprocess.TimeoutExpired as error:
        output = (error.stdout or b"").decode(errors="replace") if isinstance(
            error.stdout, bytes) else (error.stdout or "")
        passed = False
        reason = f"timeout after {test['timeout']} s"
    log.write_text(" ".join(command) + "\n" + output)
    return name, passed, reason, log


def main():
    parser = argparse.ArgumentParser(description="Build the testbenches and run their tests.")
    parser.add_argument("--bench", action="append", help="bench to run (repeatable)")
    parser.add_argument("--test", help="run only the test with this name")
    parser.add_argument("--build", default="build/test", help="build and log folder")
    parser.add_argument("-j", type=int, default=2, dest="jobs", help="parallel jobs")
    parser.add_argument("--suite", default="ci",
                        help="suite to run: ci (default), long (release proofs) or all")
    args = parser.parse_args()

    all_benches = sorted(path.parent.name for path in DV.glob("*/tests.txt"))
    benches = args.bench or all_benches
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

    tests = [test for bench in benches for test in parse_tests(bench)
             if (args.test is None or test["name"] == args.test) and
             args.suite in ("all", test["suite"])]
    needed = sorted({test["bench"] for test in tests})

    # BUILD
    binaries = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        for bench, ok, binary, log in pool.map(lambda bench: build(bench, build_dir), needed):
            if ok:
                binaries[bench] = binary
            else:
                print(f"BUILD FAIL  {bench} (log {log.relative_to(ROOT)})")

    # RUN
    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = []
        for test in tests:
            name = f"{test['bench']}/{test['name']}"
            if test["bench"] in binaries:
                futures.append(pool.submit(run, test, binaries[test["bench"]], build_dir))
            else:
                results.append((name, False, "build failed", None))
        for future in futures:
            results.append(future.result())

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
    build_failed = len(binaries) < len(needed)
    if failed or build_failed or stale or failed_setup or not tests:
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
