#!/usr/bin/env python3
import argparse
import collections
import pathlib
import re
import subprocess
import sys

import run_tests

ROOT = run_tests.ROOT
EXCLUSIONS = ROOT / "dv" / "coverage_exclusions.txt"
UNITS = ["cmd", "xlt", "mshr", "gtd", "alloc", "blk", "gc", "sched", "fail", "ckpt", "rebuild", "csr"]
# Arms of a decision among the line points. A block point is a run of straight-line statements.
LINE_ARMS = {"if", "elsif", "else", "case"}
LINE_KINDS = LINE_ARMS | {"block"}
BRANCH_KINDS = {"if", "else", "cond_then", "cond_else"}
COVER_LABEL = re.compile(r"^\s*(\w+)\s*:\s*cover\s*(?:property\b|\()", re.M)
MODULE = re.compile(r"^\s*module\s+(\w+)", re.M)
POINT = re.compile(r"C '\x01(.*)' (\d+)")


def fail(message):
    print(f"COVERAGE FAIL  {message}")
    return 1


# UNITS OF THE RTL FILES
def unit_of_files():
    units = {"rtl/mm_top.sv": "mm_top"}
    for path in [ROOT / "rtl" / "mm_common.f"] + [ROOT / "rtl" / f"mm_{unit}.f" for unit in UNITS]:
        name = "common blocks" if path.stem == "mm_common" else path.stem
        for line in path.read_text().split():
            if line.endswith(".sv"):
                units[line] = name
    return units


# EXCLUSIONS
def read_exclusions():
    """Lines of file | place | reason. The place is N, N-M, * for the whole file, or a text that
    exactly one line of the file contains."""
    rules = []
    for number, line in enumerate(EXCLUSIONS.read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        fields = [field.strip() for field in line.split("|")]
        if len(fields) != 3 or not all(fields):
            raise ValueError(f"{EXCLUSIONS.name} line {number} needs a file, a place and a reason")
        file, place, reason = fields
        match = re.fullmatch(r"(\d+)(?:-(\d+))?|\*", place)
        if match:
            first = int(match.group(1)) if match.group(1) else 0
            last = int(match.group(2) or match.group(1) or 10 ** 9)
        else:
            source = (ROOT / file).read_text().splitlines() if (ROOT / file).exists() else []
            found = [index for index, text in enumerate(source, 1) if place in text]
            if len(found) != 1:
                raise ValueError(f"{EXCLUSIONS.name} line {number}: the text is on {len(found)} "
                                 f"lines of {file}, where it must be on one")
            first = last = found[0]
        rules.append({"file": file, "first": first, "last": last, "reason": reason,
                      "used": False, "line": number})
    return rules


def excluded(rules, file, line):
    for rule in rules:
        if rule["file"] == file and rule["first"] <= line <= rule["last"]:
            rule["used"] = True
            return True
    return False


# DATA
def parse_lines(text):
    """Line numbers of a point's S field, such as 4,7-9."""
    lines = set()
    for part in filter(None, text.split(",")):
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def read_points(merged):
    points = []
    for number, line in enumerate(merged.read_text(errors="replace").splitlines(), 1):
        if line.startswith("#") or not line.strip():
            continue
        match = POINT.fullmatch(line)
        if not match:
            raise ValueError(f"line {number} of the merged data cannot be parsed: {line[:80]}")
        fields = dict(field.split("\x02", 1) for field in match.group(1).split("\x01"))
        fields["count"] = int(match.group(2))
        points.append(fields)
    return points


def percent(hit, total):
    return f"{100.0 * hit / total:5.1f}%" if total else "    -"


def main():
    parser = argparse.ArgumentParser(description="Merge the coverage data of the last test run.")
    parser.add_argument("--build", default="build/test", help="build folder of the test run")
    parser.add_argument("--min-lines", type=float, default=90.0, help="least line coverage in %%")
    parser.add_argument("--min-branches", type=float, default=90.0,
                        help="least branch coverage in %%")
    args = parser.parse_args()
    build_dir = (ROOT / args.build).resolve()

    # TESTS OF THE LAST RUN
    run_list = build_dir / run_tests.COVERAGE_RUNS
    if not run_list.exists():
        return fail(f"no {run_list.name} in {args.build}, so no test run to merge")
    lines = run_list.read_text().splitlines()
    if not lines or lines[0] != "coverage on":
        return fail("the last test run was built without coverage")
    runs = [line.split() for line in lines[1:] if line.strip()]
    if not runs:
        return fail("the last test run ran no test")
    missing = [name for name, data in runs if not (build_dir / data).exists()]
    for name in missing:
        print(f"COVERAGE FAIL  no data file for {name}, which ran")
    if missing:
        return 1
    # verilator_coverage passes over lines it cannot read, so the inputs are checked here.
    for name, data in runs:
        for number, line in enumerate((build_dir / data).read_text(errors="replace").splitlines(), 1):
            if not (line.startswith("#") or POINT.fullmatch(line)):
                return fail(f"line {number} of the data file of {name} cannot be parsed")
    benches = sorted({name.split("/", 1)[0] for name, _ in runs})
    ci_tests = {f"{bench}/{test['name']}" for bench in sorted(p.parent.name for p in
                run_tests.DV.glob("*/tests.txt")) for test in run_tests.parse_tests(bench)
                if test["suite"] == "ci"}
    full = ci_tests <= {name for name, _ in runs}
    print(f"{len(runs)} tests of {len(benches)} benches: {', '.join(benches)}"
          f"{'' if full else ' (part of the CI tests)'}")

    # MERGE
    merged = build_dir / "coverage.dat"
    command = ["verilator_coverage", "--write", str(merged)] + [str(build_dir / data)
                                                                for _, data in runs]
    result = subprocess.run(command, cwd=ROOT, capture_output=True, text=True)
    if result.returncode != 0 or not merged.exists():
        return fail(f"verilator_coverage failed: {(result.stderr or result.stdout).strip()[:400]}")
    try:
        points = read_points(merged)
        rules = read_exclusions()
    except ValueError as error:
        return fail(str(error))
    if not points:
        return fail("the data files hold no coverage point")

    # LINES AND BRANCHES OF THE RTL
    # A point is counted once for its place in the source, whatever instance or bench hit it.
    units = unit_of_files()
    line_hits = collections.defaultdict(int)
    branch_hits = collections.defaultdict(int)
    covers = collections.defaultdict(int)
    built = set()
    for point in points:
        kind, file, arm = point.get("t"), point.get("f", ""), point.get("o", "")
        if kind in ("user", "covergroup"):
            if file.startswith("dv/"):
                # Verilator names a parameterised copy of a module <module>__<parameters>
                module = point.get("page", "").split("/", 1)[-1].split("__", 1)[0]
                name = f"{module}.{arm or point.get('bin', '')}"
                covers[name] += point["count"]
            continue
        if not file.startswith("rtl/"):
            continue
        if (kind, arm) not in {("line", arm) for arm in LINE_KINDS} | {("branch", arm) for arm in
                                                                       BRANCH_KINDS}:
            return fail(f"point of unknown type {kind}/{arm} at {file}:{point.get('l')}")
        if file not in units:
            return fail(f"{file} belongs to no file list of rtl/")
        place = (file, int(point["l"]), point["n"], kind, arm)
        built.add(file)
        if excluded(rules, file, int(point["l"])):
            continue
        if kind == "branch" or arm in LINE_ARMS:
            branch_hits[place] += point["count"]
        for line in parse_lines(point.get("S", "")):
            if not excluded(rules, file, line):
                line_hits[(file, line)] += point["count"]

    # FIGURES
    # A row holds lines hit, lines, branches hit and branches.
    rows = collections.defaultdict(lambda: [0, 0, 0, 0])
    for (file, _), count in line_hits.items():
        rows[units[file]][0] += count > 0
        rows[units[file]][1] += 1
    for (file, *_), count in branch_hits.items():
        rows[units[file]][2] += count > 0
        rows[units[file]][3] += 1
    order = [f"mm_{unit}" for unit in UNITS] + ["common blocks", "mm_top"]
    print(f"{'unit':16} {'lines':>16} {'branches':>16}")
    for unit in order:
        if unit not in rows:
            print(f"{unit:16} {'not built':>16}")
            continue
        hit, total, branch_hit, branch_total = rows[unit]
        print(f"{unit:16} {hit:5}/{total:<5} {percent(hit, total)} "
              f"{branch_hit:5}/{branch_total:<5} {percent(branch_hit, branch_total)}")
    totals = [sum(row[index] for row in rows.values()) for index in range(4)]
    print(f"{'overall':16} {totals[0]:5}/{totals[1]:<5} {percent(*totals[:2])} "
          f"{totals[2]:5}/{totals[3]:<5} {percent(*totals[2:])}")

    # RTL FILES WITHOUT POINTS
    # A rule for a whole file also stands for a file without points, so only a range can be stale.
    whole = {rule["file"] for rule in rules if rule["first"] == 0}
    stale = [rule for rule in rules if not rule["used"] and rule["first"] and rule["file"] in built]
    unbuilt = sorted(file for file in units if file not in built and file not in whole)
    if full:
        for file in unbuilt:
            print(f"no points in {file}")
    elif unbuilt:
        print(f"{len(unbuilt)} RTL files have no points in these benches")
    for rule in stale:
        print(f"COVERAGE FAIL  exclusion on line {rule['line']} of {EXCLUSIONS.name} "
              f"matches no point")

    # COVER POINTS
    declared = set()
    for path in sorted((ROOT / "dv" / "checkers").glob("*.sv")):
        text = path.read_text()
        for module, body in zip(MODULE.findall(text), re.split(r"^\s*module\s+\w+", text,
                                                               flags=re.M)[1:]):
            declared.update(f"{module}.{label}" for label in COVER_LABEL.findall(body))
    print(f"{'cover point':52} {'hits':>10}")
    for name in sorted(declared | set(covers)):
        count = covers.get(name)
        print(f"{name:52} {'not built' if count is None else count:>10}")
    never = sorted(name for name, count in covers.items() if count == 0)
    absent = sorted(declared - set(covers))
    print(f"{len(never)} of {len(covers)} cover points built here were never hit: "
          f"{', '.join(never) if never else 'none'}")
    if absent:
        print(f"{len(absent)} cover points are in no bench of this run, so they were never hit")

    # VERDICT
    failed = bool(stale)
    if full and unbuilt:
        failed = True
        print("COVERAGE FAIL  RTL files that no bench builds must be excluded with a reason")
    if 100.0 * totals[0] < args.min_lines * totals[1]:
        failed = True
        print(f"COVERAGE FAIL  lines {percent(*totals[:2]).strip()} below {args.min_lines:g}%")
    if 100.0 * totals[2] < args.min_branches * totals[3]:
        failed = True
        print(f"COVERAGE FAIL  branches {percent(*totals[2:]).strip()} below "
              f"{args.min_branches:g}%")
    print(f"merged data in {merged.relative_to(ROOT)}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
