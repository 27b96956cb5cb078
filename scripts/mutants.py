#!/usr/bin/env python3
import argparse
import concurrent.futures
import filecmp
import hashlib
import importlib.util
import os
import pathlib
import re
import shutil
import signal
import subprocess
import sys
import tempfile
import threading
import time

import run_tests

ROOT = pathlib.Path(__file__).resolve().parent.parent
TABLE = ROOT / "dv" / "mutants.tsv"
WORK = ROOT / "build" / "mutants"
UNITS = ["cmd", "xlt", "mshr", "gtd", "alloc", "blk", "sched", "csr", "gc", "ckpt", "fail", "rebuild"]
COLUMNS = ["id", "unit", "file", "line", "kind", "old", "new", "test", "note"]
# The csr bench compiles a C model that includes the register header
COPIED = ["rtl", "dv", "scripts", "syn", "include"]
MAX_WAIVED = 2
RUN_TIMEOUT = 3600
PROOF_TIMEOUT = 900
# A mutant run ends at the first $error, which already decides the verdict
MUTANT_ERROR_LIMIT = "+verilator+error+limit+1"
# Cycle limits of mutant runs, about eight times the passing length of the test. The bench
# default of fail/keep_format is 3,000,000 cycles, and the test passes in under 13,000.
MUTANT_WATCHDOGS = {"fail/keep_format": 100000}
# A test entry <tool>:<script> names a proof that the mutated copy equals the original
PROOF_TOOLS = ("yosys", "sby")

# FAULT OPERATORS
ONE = r"\s*(?:1(?![\w'.:]|\)')|\d*'[sS]?[bdhBDH]0*1(?!\w)|(\w+|\([^()]*\))'\(1\))"
OPERATORS = [
    ("==", r"(?<![=!<>])==(?!=)", "!="),
    ("!=", r"!=(?!=)", "=="),
    ("&&", r"&&", "||"),
    ("||", r"\|\|", "&&"),
    ("<", r"(?<!<)<(?![<=])", "<="),
    ("<=", r"(?<![<>=!])<=", "<"),
    (">", r"(?<![-=>])>(?![>=])", ">="),
    (">=", r"(?<!>)>=", ">"),
    ("+ 1", r"\+(?=" + ONE + ")", "-"),
    ("- 1", r"(?<!-)-(?=" + ONE + ")", "+"),
    ("1'b1", r"(?<![\w'])1'b1(?!\w)", "1'b0"),
    ("1'b0", r"(?<![\w'])1'b0(?!\w)", "1'b1"),
    ("if", r"\bif\s*\(", None),
    ("~", r"(?<!\^)~(?!\^)", ""),
    ("!", r"!(?!=)", ""),
]

# LINE CLASSES
DECLARATION = re.compile(
    r"^(input|output|inout|logic|wire|reg|bit|byte|int|integer|genvar|localparam|parameter|"
    r"automatic|typedef|import|module|endmodule|function|task|package|`\w+)\b|^(\w+::)?\w+_t\b")
CONTROL = re.compile(r"\b(if|case[zx]?|while|for)\s*\(|\?|&&|\|\||\w*(state|valid|ready|enable)\w*|"
                     r"\w*_en(_\w+)?\b")
LITERAL = re.compile(r"\d*'[sS]?[bdhoBDHO][\w?]+|\d*'[01xzXZ]|\$\w+")
KEYWORDS = {"if", "else", "begin", "end", "assign", "case", "unique", "default", "return"}
INSTANCE = re.compile(r"^(?!(if|for|assign|case|unique|always\w*|else|end)\b)\w+\s*(#|\w+\s*\()")
GROUP_END = re.compile(r"(;|,|\bbegin(\s*:\s*\w+)?|\bend(\s*:\s*\w+)?|\bend\w+|\bdefault\s*:|\))$")
LVALUE = re.compile(r"^\s*(end\s+)?(else\s+)?(if\s*\(.*\)\s*)?([\w\s,']+:\s*)?"
                    r"([A-Za-z_][\w.]*|\{[^;]*\})\s*$")


def is_assignment(code, position):
    prefix = code[:position]
    removed = 1
    while removed:
        prefix, removed = re.subn(r"\[[^\[\]]*\]", "", prefix)
    return code.find("<=") == position and LVALUE.match(prefix) is not None


def apply_operator(code, index):
    name, pattern, replacement = OPERATORS[index]
    for match in re.finditer(pattern, code):
        if name == "<=" and is_assignment(code, match.start()):
            continue
        if name != "if":
            return code[:match.start()] + replacement + code[match.end():]
        depth = 0
        for position in range(match.end() - 1, len(code)):
            depth += {"(": 1, ")": -1}.get(code[position], 0)
            if depth == 0:
                condition = code[match.end():position]
                return code[:match.end()] + "!(" + condition + ")" + code[position:]
    return None


def code_part(line, in_comment):
    """Blank out comments, keeping column positions."""
    text = list(line)
    position = 0
    while position < len(line):
        if in_comment:
            end = line.find("*/", position)
            stop = len(line) if end < 0 else end + 2
            text[position:stop] = " " * (stop - position)
            in_comment = end < 0
            position = stop
        elif line.startswith("//", position):
            text[position:] = " " * (len(line) - position)
            break
        elif line.startswith("/*", position):
            in_comment = True
        else:
            position += 1
    return "".join(text), in_comment


def statements(lines):
    """Groups of lines that end a statement or header, as lists of (line number, code, raw)."""
    group = []
    depth = 0
    in_comment = False
    for number, raw in enumerate(lines, 1):
        code, in_comment = code_part(raw, in_comment)
        if not code.strip():
            continue
        group.append((number, code, raw))
        depth += sum(code.count(c) for c in "([{") - sum(code.count(c) for c in ")]}")
        if depth > 0 or not GROUP_END.search(code.rstrip()):
            continue
        yield group
        group = []
        depth = 0


def scan(path):
    """Candidate lines of one RTL file as (line number, kind, code, raw)."""
    candidates = []
    for group in statements(path.read_text().splitlines()):
        first = group[0][1].strip()
        whole = CONTROL.search(" ".join(part[1] for part in group))
        for line_number, line_code, line_raw in group:
            if DECLARATION.match(first) or re.search(r"\bfor\s*\(|rst_n|\t", line_raw):
                continue
            names = set(re.findall(r"\b[A-Za-z_]\w*", LITERAL.sub(" ", line_code))) - KEYWORDS
            if all(name.isupper() for name in names):
                continue
            if not any(apply_operator(line_code, index) for index in range(len(OPERATORS))):
                continue
            control = CONTROL.search(line_code) or (whole and not INSTANCE.match(first))
            candidates.append((line_number, "control" if control else "data", line_code, line_raw))
    return candidates


# TABLE
def read_table():
    if not TABLE.exists():
        return []
    rows = []
    for line in TABLE.read_text().splitlines()[1:]:
        if line.strip():
            rows.append(dict(zip(COLUMNS, line.split("\t") + [""] * len(COLUMNS))))
    return rows


def unit_of(name):
    for unit in UNITS:
        if re.fullmatch(rf"mm_{unit}(_\w+)?\.sv", name):
            return unit
    return None


def default_test(unit):
    """First test of the bench that builds the fewest units besides this one."""
    benches = []
    for bench_file in sorted((ROOT / "dv").glob("*/bench.f")):
        lists = re.findall(r"^-f\s+rtl/mm_(\w+)\.f", bench_file.read_text(), re.M)
        if unit in lists:
            benches.append((len(set(lists) - {"common"}), bench_file.parent.name))
    for _, bench in sorted(benches):
        for line in (ROOT / "dv" / bench / "tests.txt").read_text().splitlines():
            if line.split() and not line.startswith("#"):
                return f"{bench}/{line.split()[0]}"
    return "none"


def seed_bytes(seed):
    source = tempfile.NamedTemporaryFile(prefix="mutant_seed_", delete=False)
    source.write(hashlib.shake_256(f"mutants seed {seed}".encode()).digest(1 << 22))
    source.close()
    return pathlib.Path(source.name)


def draw(count, seed, units):
    rows = read_table()
    taken = {(row["file"], row["line"]) for row in rows}
    taken |= {(row["file"], row["old"]) for row in rows}
    candidates = {}
    for path in sorted((ROOT / "rtl").glob("mm_*.sv")):
        if unit_of(path.name) and (not units or unit_of(path.name) in units):
            for number, kind, code, raw in scan(path):
                file = f"rtl/{path.name}"
                if (file, str(number)) not in taken and (file, raw.strip()) not in taken:
                    candidates[f"{file}:{number}"] = (file, number, kind, code, raw)

    # SHUF DRAW
    source = seed_bytes(seed)
    try:
        shuffled = subprocess.run(["shuf", f"--random-source={source}"],
                                  input="\n".join(candidates) + "\n", capture_output=True,
                                  text=True, check=True).stdout.split()
    finally:
        source.unlink()

    quota = {"control": (count + 1) // 2, "data": count // 2}
    chosen = []
    for key in shuffled:
        kind = candidates[key][2]
        if quota[kind] > 0:
            quota[kind] -= 1
            chosen.append(candidates[key])
    if any(quota.values()):
        print(f"error: too few candidate lines, short by {quota}", file=sys.stderr)
        return 1

    # NEW ROWS
    next_id = max([int(row["id"][1:]) for row in rows] + [0]) + 1
    new_rows = []
    for offset, (file, number, kind, code, raw) in enumerate(chosen):
        row_number = next_id + offset
        order = [(row_number - 1 + step) % len(OPERATORS) for step in range(len(OPERATORS))]
        mutated = next(filter(None, (apply_operator(code, index) for index in order)))
        new_line = mutated.rstrip() + raw[len(code.rstrip()):]
        unit = unit_of(pathlib.Path(file).name)
        new_rows.append([f"M{row_number:02d}", unit, file, str(number), kind, raw.strip(),
                         new_line.strip(), default_test(unit), f"seed {seed}"])
    with TABLE.open("a") as table:
        if not rows and TABLE.stat().st_size == 0:
            table.write("\t".join(COLUMNS) + "\n")
        for row in new_rows:
            table.write("\t".join(row) + "\n")
            print("  ".join(row[:5]) + f"  {row[7]}")
    print(f"{len(new_rows)} rows added from {len(candidates)} candidate lines")
    return 0


# RUN
def make_copy(folder):
    if folder.exists():
        shutil.rmtree(folder)
    for name in COPIED:
        if (ROOT / name).is_dir():
            shutil.copytree(ROOT / name, folder / name)


def verdict_in(output, test):
    bench = test.split("/", 1)[0]
    for line in output.splitlines():
        if line.startswith(f"BUILD FAIL  {bench} "):
            return "no build"
        name = line.split("  ", 1)[-1].split(":", 1)[0].split()[0] if "  " in line else ""
        if name != test:
            continue
        if line.startswith("PASS  "):
            return "survived"
        if line.startswith("KNOWN FAILURE  "):
            return "known failure"
        if line.startswith("FAIL  "):
            if "no such test" in line:
                return "no test"
            if "timeout" in line:
                return "time-out"
            return "no build" if "build failed" in line else "killed"
    return "no test"


def call_run_tests(folder, tests, build, jobs):
    command = [sys.executable, "scripts/run_tests.py", "--build", str(build), "-j", str(jobs)]
    for test in tests:
        command += ["--name", test]
    process = subprocess.Popen(command, cwd=folder, stdout=subprocess.PIPE,
                               stderr=subprocess.PIPE, text=True, stdin=subprocess.DEVNULL)
    try:
        return process.communicate(timeout=RUN_TIMEOUT)[0]
    except subprocess.TimeoutExpired:
        # SIGTERM lets run_tests.py stop the builds and tests it started
        process.terminate()
        process.communicate()
        return None


def proof_of(test):
    tool, separator, script = test.partition(":")
    return (tool, script) if separator and tool in PROOF_TOOLS else None


def run_proof(folder, tool, script):
    """Run a proof in folder/proof, where gold is the working tree and gate the mutated copy."""
    work = folder / "proof"
    work.mkdir()
    (work / "gold").symlink_to(ROOT)
    (work / "gate").symlink_to(folder)
    script = f"gold/{script}"
    deadline = time.monotonic() + PROOF_TIMEOUT
    try:
        if tool == "yosys":
            commands = [["yosys", "-q", "-l", "proof.log", "-c", script]]
        else:
            # Each task gets its own sby call, because SBY 0.68 hangs in the task after a
            # failed one when they share a call.
            tasks = subprocess.run(["sby", "--dumptasks", script], cwd=work, capture_output=True,
                                   text=True, check=True).stdout.split()
            commands = [["sby", "-f", "-j", "1", "-d", f"task_{task}", script, task]
                        for task in tasks] or [["sby", "-f", "-j", "1", "-d", "task", script]]
        with open(work / "tool.log", "w") as log:
            for command in commands:
                log.write(" ".join(command) + "\n")
                log.flush()
                process = subprocess.Popen(command, cwd=work, stdout=log,
                                           stderr=subprocess.STDOUT, stdin=subprocess.DEVNULL,
                                           start_new_session=True)
                try:
                    process.wait(timeout=max(1, deadline - time.monotonic()))
                except subprocess.TimeoutExpired:
                    # The solvers run in the session of the tool, so they stop with it
                    os.killpg(process.pid, signal.SIGTERM)
                    process.wait()
                    return "time-out"

                # Anything but a clean exit, an unknown or undecided result included, fails
                if process.returncode != 0:
                    return "not proved"
    except FileNotFoundError:
        return "no tool"
    except subprocess.CalledProcessError:
        return "not proved"
    return "proved"


# MUTANT SCHEMATA
# A bench named by at least this many rows gets one copy that holds all their faults, each behind
# a plusarg of its own. Its one build costs about as much as the front ends and changed objects
# of that many copies of their own.
SHARED_ROWS = 4


def assignment_before(code, position):
    """Whether the <= at position is a nonblocking assignment, which starts on its own line."""
    prefix = code[code.rfind("\n", 0, position) + 1:position]
    removed = 1
    while removed:
        prefix, removed = re.subn(r"\[[^\[\]]*\]", "", prefix)
    return LVALUE.match(prefix) is not None


def expression_span(code, start, end):
    """The smallest span around code[start:end] that holds a whole expression, or None.

    The span reaches out to the nearest open bracket, comma, semicolon, ternary or pattern
    colon, or assignment on either side. Every operator binds tighter than these.
    """
    left = None
    depth = 0
    position = start - 1
    while position >= 0 and left is None:
        char = code[position]
        before = code[position - 1] if position else ""
        after = code[position + 1] if position + 1 < len(code) else ""
        if char in ")]}":
            depth += 1
        elif char in "([{":
            if depth == 0:
                left = position + 1
            depth -= 1
        elif depth == 0 and (char in ",;?" or (char == ":" and ":" not in (before, after))):
            left = position + 1
        elif depth == 0 and char == "=" and after != "=" and before not in ("=", "!", ">"):
            if before != "<" or assignment_before(code, position - 1):
                left = position + 1
        position -= 1
    depth = 0
    for position in range(end, len(code)):
        char = code[position]
        before = code[position - 1]
        after = code[position + 1] if position + 1 < len(code) else ""
        if char in "([{":
            depth += 1
        elif char in ")]}":
            if depth == 0:
                return (left, position) if left is not None else None
            depth -= 1
        elif depth == 0 and (char in ",;?" or (char == ":" and ":" not in (before, after))):
            return (left, position) if left is not None else None
    return None


def depths(text):
    """Bracket depth after each character of text."""
    depth = 0
    running = [0]
    for char in text:
        depth += (char in "([{") - (char in ")]}")
        running.append(depth)
    return running


def balanced(text):
    running = depths(text)
    return min(running) == 0 and running[-1] == 0


def blanked(text):
    lines = []
    in_comment = False
    for line in text.split("\n"):
        code, in_comment = code_part(line, in_comment)
        lines.append(code)
    return "\n".join(lines)


def switch_of(row):
    return f"mutant_{row['id']}_on"


def plant_schema(text, rows):
    """Put the fault of every row into text behind its own switch.

    Returns the new text and the rows that could not be planted. A fault replaces the smallest
    expression around it by a select between the mutated and the original expression, and each
    switch is a bit of the module set from a plusarg of the same name.
    """
    lines = text.split("\n")
    code = blanked(text)
    spans = []
    left_out = []
    for row in rows:
        number = int(row["line"])
        line = lines[number - 1]
        new_lines = list(lines)
        new_lines[number - 1] = line[:len(line) - len(line.lstrip())] + row["new"]
        new_code = blanked("\n".join(new_lines))
        line_start = sum(len(part) + 1 for part in lines[:number - 1])
        old_end = line_start + len(code.split("\n")[number - 1])
        new_end = line_start + len(new_code.split("\n")[number - 1])
        old_line_end = old_end
        start = line_start
        while start < old_end and start < new_end and code[start] == new_code[start]:
            start += 1
        while old_end > start and new_end > start and code[old_end - 1] == new_code[new_end - 1]:
            old_end -= 1
            new_end -= 1

        # The common ends can split a bracket pair, as in if (!(X)), so they are given back
        while not (balanced(code[start:old_end]) and balanced(new_code[start:new_end])):
            if min(depths(code[start:old_end]) + depths(new_code[start:new_end])) < 0 and \
                    start > line_start:
                start -= 1
            elif old_end < old_line_end:
                old_end += 1
                new_end += 1
            else:
                break
        span = expression_span(code, start, old_end) if code != new_code else None
        if span is None:
            left_out.append(row)
            continue
        left, right = span
        shift = new_end - old_end
        before = code[left:right]
        after = new_code[left:right + shift]
        if not (balanced(before) and balanced(after)):
            left_out.append(row)
            continue
        leading = before[:len(before) - len(before.lstrip())]
        trailing = before[len(before.rstrip()):]
        spans.append((left, right, f"{leading}({switch_of(row)} ? ({after.strip()}) : "
                      f"({before.strip()})){trailing}", row))
    spans.sort(key=lambda span: span[0])
    for first, second in zip(spans, spans[1:]):
        if first[1] > second[0]:
            left_out.append(second[3])
    spans = [span for span in spans if span[3] not in left_out]

    # SWITCHES
    header = re.search(r"\bmodule\b", code)
    end = None
    depth = 0
    for position in range(header.end() if header else len(code), len(code)):
        if code[position] == "(":
            depth += 1
        elif code[position] == ")":
            depth -= 1
        elif code[position] == ";" and depth == 0 and "(" in code[header.end():position]:
            end = position + 1
            break
    if end is None or (spans and spans[0][0] < end):
        return text, rows
    for left, right, replacement, _ in reversed(spans):
        text = text[:left] + replacement + text[right:]
    switches = "".join(f"\n  bit {switch_of(row)} = $test$plusargs(\"{switch_of(row)}\");"
                       for row in sorted((span[3] for span in spans), key=lambda row: row["id"]))
    return text[:end] + switches + text[end:], left_out


# MUTANT BUILDS
# Benches with a copy built without DFG, and the lock that the first such build holds
NO_DFG_BUILT = set()
NO_DFG_LOCKS = {}
LOCK = threading.Lock()
# run_tests modules of the copies, whose jobs are stopped with the run
RUNNERS = []


def load_runner(folder):
    """The run_tests module of a copy, so that its paths lead into the copy."""
    spec = importlib.util.spec_from_file_location(f"run_tests_{folder.name}",
                                                  folder / "scripts" / "run_tests.py")
    runner = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(runner)
    with LOCK:
        RUNNERS.append(runner)
    return runner


def same_headers(object_dir, reference_dir):
    headers = sorted(object_dir.glob("*.h"))
    return bool(headers) and all((reference_dir / header.name).is_file() and
                                 filecmp.cmp(header, reference_dir / header.name, shallow=False)
                                 for header in headers)


def changed_objects(object_dir, reference_dir):
    """Fast objects whose source or included files differ from those of make test."""
    classes = next(object_dir.glob("*_classes.mk")).read_text()
    fast = re.search(r"^VM_CLASSES_FAST \+= \\\n((?:  \S+ \\\n)*)", classes, re.M)
    objects = []
    for name in (part.strip() for part in fast.group(1).split("\\")) if fast else []:
        source = object_dir / f"{name}.cpp"
        if not name or not source.is_file():
            continue
        parts = [source] + [object_dir / include for include in re.findall(
            r'^#include "(\S+\.cpp)"', source.read_text(errors="replace"), re.M)]
        if not all((reference_dir / part.name).is_file() and
                   filecmp.cmp(part, reference_dir / part.name, shallow=False) for part in parts):
            objects.append(f"{name}.o")
    return objects


def build_mutant(runner, bench, build_dir, reference_dir):
    """Build a copy through run_tests.build, and return whether it was built without DFG.

    Every object file of a bench depends on its precompiled header, which declares the DFG
    temporaries. A fault that changes their number would recompile the whole bench, so such a
    copy is verilated again with -fno-dfg and compiled without optimisation. The first copy of
    a bench built that way fills the cache for the others.
    """
    execute = runner.execute
    held = []
    rebuilt = []

    def steered(command, log, timeout, environment=None):
        if command[0] == "make" and rebuilt:
            # Such a copy compiles most of its bench, and its test runs only until the first error
            command = command[:-1] + ["OPT_FAST=-O0"] + command[-1:]
        elif command[0] == "make":
            # The changed objects miss the cache anyway, so they are compiled like the slow ones
            object_dir = pathlib.Path(command[command.index("-C") + 1])
            prefix = command[command.index("-f") + 1].removesuffix(".mk")
            objects = " ".join(changed_objects(object_dir, reference_dir))
            if objects:
                command = command[:-1] + [
                    f"--eval={objects}: override OPT_FAST = $(OPT_SLOW)",
                    f"--eval={objects}: override VK_PCH_I_FAST = $(VK_PCH_I_SLOW)",
                    f"--eval={objects}: {prefix}__pch.h.slow.gch"] + command[-1:]
        status, expired, seconds = execute(command, log, timeout, environment)
        if command[0] != "verilator" or status or expired:
            return status, expired, seconds
        if same_headers(pathlib.Path(command[command.index("-Mdir") + 1]), reference_dir):
            return status, expired, seconds
        with LOCK:
            lock = NO_DFG_LOCKS.setdefault(bench, threading.Lock())
        lock.acquire()
        if bench in NO_DFG_BUILT:
            lock.release()
        else:
            held.append(lock)
        # Coverage counters are dropped as well, since no mutant reads them
        command = [word for word in command if not word.startswith("--coverage")] + ["-fno-dfg"]
        rebuilt.append(command)
        status, expired, more = execute(command, log, timeout, environment)
        return status, expired, seconds + more

    runner.execute = steered
    ok = False
    try:
        ok, binary, _, seconds, _ = runner.build(bench, build_dir)
    finally:
        runner.execute = execute
        if held:
            if ok:
                NO_DFG_BUILT.add(bench)
            held[0].release()
    return ok, binary, seconds, bool(rebuilt)


def run_mutant(folder, test, build):
    """Build the bench of a copy and run its test, giving the verdict and the CPU seconds."""
    bench = test.split("/", 1)[0]
    runner = load_runner(folder)
    if test_entry(runner, test) is None:
        return "no test", 0.0, False
    build_dir = folder / "build"
    build_dir.mkdir(parents=True, exist_ok=True)
    try:
        ok, binary, seconds, no_dfg = build_mutant(runner, bench, build_dir, build / bench)
    except OSError:
        ok, seconds, no_dfg = False, 0.0, False
    if not ok:
        # gcc refused a precompiled header in some builds without DFG (M12), so a failed build is
        # made once more from a clean folder exactly as make test builds the bench.
        shutil.rmtree(build_dir / bench, ignore_errors=True)
        try:
            ok, binary, _, more, _ = runner.build(bench, build_dir)
        except OSError:
            ok, more = False, 0.0
        seconds += more
    if not ok:
        # The second verilation of a copy without DFG leaves the precompiled headers of the first
        # in place, and the parallel compile can take one of them while it is being rewritten.
        # A failed build is therefore tried once more before the row counts as not built.
        try:
            ok, binary, more, no_dfg = build_mutant(runner, bench, build_dir, build / bench)
        except OSError:
            ok, more = False, 0.0
        seconds += more
    if not ok:
        return "no build", seconds, no_dfg
    verdict, test_seconds = run_entry(runner, test, binary, build_dir)
    return verdict, seconds + test_seconds, no_dfg


def test_entry(runner, test):
    """The ci line of a test in the tests.txt of a copy, or None."""
    bench, name = test.split("/", 1)
    if not (runner.DV / bench / "tests.txt").is_file():
        return None
    entries = [entry for entry in runner.parse_tests(bench)
               if entry["name"] == name and entry["suite"] == "ci"]
    return dict(entries[0]) if entries else None


def run_entry(runner, test, binary, build_dir, switches=()):
    """Run the test of a mutant on a built copy, giving the verdict and the CPU seconds."""
    runner.RUN_FLAGS = [flag for flag in runner.RUN_FLAGS
                        if not flag.startswith("+verilator+error+limit+")] + [MUTANT_ERROR_LIMIT]
    entry = test_entry(runner, test)
    if test in MUTANT_WATCHDOGS:
        plusargs = [word for word in entry["plusargs"] if not word.startswith("+watchdog=")]
        entry["plusargs"] = plusargs + [f"+watchdog={MUTANT_WATCHDOGS[test]}"]
    entry["plusargs"] = entry["plusargs"] + [f"+{switch}" for switch in switches]
    passed, reason, _, seconds = runner.run(entry, binary, build_dir)
    if passed:
        return "survived", seconds
    if test in runner.parse_known_failures():
        return "known failure", seconds
    return ("time-out" if reason.startswith("timeout") else "killed"), seconds


def run_test(folder, test, build):
    proof = proof_of(test)
    if proof:
        return run_proof(folder, *proof), None, False
    if "/" not in test:
        return "no test", None, False
    return run_mutant(folder, test, build)


def prune(folder, test):
    """Drop the object files of a finished copy, keeping its logs."""
    object_dir = folder / "build" / test.split("/", 1)[0]
    for path in object_dir.glob("*") if object_dir.is_dir() else []:
        if path.is_dir():
            shutil.rmtree(path)
        elif path.suffix != ".log":
            path.unlink()


def holds_old(folder, row):
    path = folder / row["file"]
    lines = path.read_text().splitlines() if path.exists() else []
    number = int(row["line"])
    return number <= len(lines) and lines[number - 1].strip() == row["old"]


def run_row(row, build):
    folder = WORK / row["id"]
    make_copy(folder)
    if not holds_old(folder, row):
        return row, "line gone", None, ""
    path = folder / row["file"]
    lines = path.read_text().splitlines(keepends=True)
    number = int(row["line"])
    line = lines[number - 1]
    lines[number - 1] = line[:len(line) - len(line.lstrip())] + row["new"] + "\n"
    path.write_text("".join(lines))
    verdict, seconds, no_dfg = run_test(folder, row["test"], build)
    if not proof_of(row["test"]):
        prune(folder, row["test"])
    return row, verdict, seconds, "without DFG" if no_dfg else ""


def run_rows(rows, build):
    return {row["id"]: run_row(row, build) for row in rows}, 0.0


def run_shared(bench, rows, build):
    """Run the rows of one bench on a single copy that holds all their faults behind switches.

    Returns the result of every row and the CPU seconds of the shared build and of the runs of
    its tests with every switch off. A row whose fault cannot be planted, whose copy does not
    build or whose test fails with every switch off gets a copy of its own.
    """
    folder = WORK / bench
    make_copy(folder)
    results = {}
    by_file = {}
    for row in rows:
        if holds_old(folder, row):
            by_file.setdefault(row["file"], []).append(row)
        else:
            results[row["id"]] = (row, "line gone", None, "")
    alone = []
    planted = []
    for file, file_rows in by_file.items():
        path = folder / file
        text, left_out = plant_schema(path.read_text(), file_rows)
        path.write_text(text)
        alone += left_out
        planted += [row for row in file_rows if row not in left_out]
    runner = load_runner(folder)
    build_dir = folder / "build"
    seconds = 0.0
    if planted:
        try:
            ok, binary, _, seconds, _ = runner.build(bench, build_dir, coverage=False)
        except OSError:
            ok = False
        if not ok:
            alone += planted
            planted = []

    # SWITCHES OFF
    for test in sorted({row["test"] for row in planted}):
        if test_entry(runner, test) is None:
            verdict = "no test"
        else:
            verdict, more = run_entry(runner, test, binary, build_dir)
            seconds += more
        if verdict != "survived":
            alone += [row for row in planted if row["test"] == test]
            planted = [row for row in planted if row["test"] != test]

    # ONE SWITCH ON
    # Each row keeps its logs in its own folder, as a row with a copy of its own does.
    for row in planted:
        run_dir = WORK / row["id"] / "build"
        shutil.rmtree(WORK / row["id"], ignore_errors=True)
        (run_dir / bench).mkdir(parents=True)
        verdict, more = run_entry(runner, row["test"], binary, run_dir, [switch_of(row)])
        results[row["id"]] = (row, verdict, more, "shared build")
    prune(folder, bench)
    for row in alone:
        results[row["id"]] = run_row(row, build)
    return results, seconds


def check():
    stale = 0
    for row in read_table():
        path = ROOT / row["file"]
        lines = path.read_text().splitlines() if path.exists() else []
        number = int(row["line"])
        if number > len(lines) or lines[number - 1].strip() != row["old"]:
            print(f"{row['id']} {row['file']}:{number} no longer holds its old text")
            stale += 1
    print(f"mutant table: {stale} stale rows")
    return 1 if stale else 0


def run_baselines(tests, build, jobs):
    """Run the named tests on the working tree, in the build folder of make test.

    Verilator skips a bench that make test has already built from the same sources, so the
    baselines build nothing after make test and only run their tests.
    """
    named = [test for test in tests if "/" in test and not proof_of(test)]
    output = call_run_tests(ROOT, named, build, jobs) if named else ""
    if output is None:
        return {test: "time-out" for test in named}
    return {test: verdict_in(output, test) for test in named}


def cost_of(row, costs):
    bench = row["test"].split("/", 1)[0]
    return costs.get(bench, 0) + costs.get(row["test"], 0)


def stop_runs(signal_number, frame):
    """Stop the builds and tests of every copy, which run in process groups of their own."""
    with LOCK:
        groups = [group for runner in RUNNERS for group in list(runner.ACTIVE)]
    for group in groups:
        try:
            os.killpg(group, signal.SIGKILL)
        except ProcessLookupError:
            pass
    os._exit(128 + signal_number)


def run(units, mutant_id, jobs, build):
    rows = read_table()
    waived = [row for row in rows if row["note"].startswith("waived:")]
    unknown = [unit for unit in units if unit not in UNITS]
    selected = [row for row in rows if (not units or row["unit"] in units)
                and (mutant_id is None or row["id"] == mutant_id)]
    if unknown:
        print(f"error: unknown units {' '.join(unknown)}")
        return 1
    if not selected:
        print("error: no row of the table matches the selection")
        return 1
    WORK.mkdir(parents=True, exist_ok=True)
    os.environ.setdefault("CCACHE_DIR", str(ROOT / "build" / "ccache"))

    # UNMUTATED TREE
    # A proof has no baseline, since it compares the mutated copy with the working tree itself.
    baseline = run_baselines(sorted({row["test"] for row in selected}), build, jobs)
    for test, verdict in sorted(baseline.items()):
        print(f"baseline  {test}  {'passed' if verdict == 'survived' else verdict}", flush=True)

    # MUTATED COPIES
    # The rows of a bench with many rows share one copy. The longest jobs start first, and the
    # lines are still printed in table order.
    costs = run_tests.read_costs()
    shared = {}
    for row in selected:
        if "/" in row["test"] and not proof_of(row["test"]):
            shared.setdefault(row["test"].split("/", 1)[0], []).append(row)
    shared = {bench: rows for bench, rows in shared.items() if len(rows) >= SHARED_ROWS}
    # The other rows of a bench run one after another, so that with a cold cache only the first
    # of them compiles the whole bench.
    alone = {}
    for row in selected:
        key = row["id"] if proof_of(row["test"]) else row["test"].split("/", 1)[0]
        if key not in shared:
            alone.setdefault(key, []).append(row)
    jobs_by_cost = [(costs.get(bench, 0) + sum(costs.get(row["test"], 0) for row in rows), bench,
                     run_shared, (bench, rows, build)) for bench, rows in shared.items()]
    jobs_by_cost += [(sum(cost_of(row, costs) for row in rows), key, run_rows, (rows, build))
                     for key, rows in alone.items()]
    counts = dict.fromkeys(["killed", "proved", "waived", "survived", "other"], 0)
    signal.signal(signal.SIGTERM, stop_runs)
    signal.signal(signal.SIGINT, stop_runs)
    total = 0.0
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        futures = {key: pool.submit(job, *arguments)
                   for _, key, job, arguments in sorted(jobs_by_cost, key=lambda job: -job[0])}
        for row in selected:
            key = row["id"] if proof_of(row["test"]) else row["test"].split("/", 1)[0]
            _, verdict, seconds, label = futures[key].result()[0][row["id"]]
            if baseline.get(row["test"], "survived") != "survived" and \
                    verdict in ("killed", "survived"):
                verdict = "baseline fails"
            note = "  [" + row["note"] + "]" if row in waived else ""
            cost = "" if seconds is None else f"  {seconds:.0f} s"
            cost += f" {label}" if label else ""
            total += seconds or 0.0
            print(f"{row['id']}  {verdict:<14} {row['test']}  {row['file']}:{row['line']}"
                  f"{cost}{note}", flush=True)
            if verdict in ("killed", "proved"):
                counts[verdict] += 1
            elif row in waived:
                counts["waived"] += 1
            elif verdict == "survived":
                counts["survived"] += 1
            else:
                counts["other"] += 1
    for bench in sorted(shared):
        seconds = futures[bench].result()[1]
        total += seconds
        print(f"shared copy  {bench}  {len(shared[bench])} rows  {seconds:.0f} s in its build and "
              f"in the runs with every switch off", flush=True)
    too_many = len(waived) > MAX_WAIVED
    if too_many:
        print(f"error: {len(waived)} waived rows, at most {MAX_WAIVED} are allowed")
    print(", ".join(f"{count} {name}" for name, count in counts.items()) +
          f" of {len(selected)} rows")
    print(f"CPU {total:.0f} s in the builds and tests of the mutated copies")
    return 1 if counts["survived"] or counts["other"] or too_many else 0


def main():
    parser = argparse.ArgumentParser(description="Draw mutant rows and run them on copies.")
    commands = parser.add_subparsers(dest="command", required=True)
    draw_parser = commands.add_parser("draw", help="append newly drawn rows to the table")
    draw_parser.add_argument("--count", type=int, required=True)
    draw_parser.add_argument("--seed", type=int, required=True)
    draw_parser.add_argument("--units", default="", help="comma-separated units, all when empty")
    commands.add_parser("check", help="fail when a row's line no longer holds its old text")
    run_parser = commands.add_parser("run", help="run the rows of the table")
    run_parser.add_argument("--units", default="", help="comma-separated units")
    run_parser.add_argument("--id", dest="mutant_id")
    run_parser.add_argument("-j", type=int, default=2, dest="jobs")
    run_parser.add_argument("--build", default="build/test",
                            help="build folder of make test, where the baselines run")
    args = parser.parse_args()
    if args.command == "check":
        return check()
    units = [unit for unit in args.units.replace(",", " ").split() if unit]
    if args.command == "draw":
        return draw(args.count, args.seed, units)
    return run(units, args.mutant_id, max(1, args.jobs), (ROOT / args.build).resolve())


if __name__ == "__main__":
    sys.exit(main())
