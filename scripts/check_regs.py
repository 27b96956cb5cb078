#!/usr/bin/env python3
import pathlib
import re
import sys

ROOT = pathlib.Path(__file__).resolve().parent.parent
DOC = ROOT / "doc" / "interface.rst"
HEADER = ROOT / "include" / "mm_regs.h"


def header_values():
    values = {}
    for match in re.finditer(r"^#define\s+MM_(\w+)\s+\(?(0x[0-9A-Fa-f]+|\d+)u?\s*(?:<<\s*(\d+))?\)?",
                             HEADER.read_text(), re.M):
        value = int(match.group(2), 0)
        if match.group(3):
            value <<= int(match.group(3))
        values[match.group(1)] = value
    return values


def number(text):
    text = text.strip().replace("_", "").replace(",", "")
    return int(text, 0) if re.fullmatch(r"0x[0-9A-Fa-f]+|\d+", text) else None


# Rows of every list-table, as lists of cell texts
def doc_tables():
    tables = []
    rows = None
    for line in DOC.read_text().splitlines():
        if line.startswith(".. list-table::"):
            rows = []
            tables.append(rows)
        elif rows is not None and re.match(r"\s*\* - ", line):
            rows.append([line.split("* - ", 1)[1]])
        elif rows is not None and re.match(r"\s+- ", line) and rows:
            rows[-1].append(line.split("- ", 1)[1])
        elif rows is not None and rows and line.startswith("       ") and line.strip():
            rows[-1][-1] += " " + line.strip()
        elif rows is not None and line and not line.startswith(" "):
            rows = None
    return tables


def main():
    header = header_values()
    errors = []
    seen = set()

    def expect(name, value, what):
        seen.add(name)
        if name not in header:
            errors.append(f"{what}: MM_{name} missing from the header")
        elif header[name] != value:
            errors.append(f"{what}: MM_{name} is {header[name]:#x}, the map says {value:#x}")

    for rows in doc_tables():
        if not rows:
            continue
        heading = [cell.strip() for cell in rows[0]]
        if heading[:2] == ["Offset", "Name"]:
            for row in rows[1:]:
                names = re.findall(r"``(\w+)``", row[1])
                offsets = [number(text) for text in row[0].split(",")]
                if None in offsets or " to " in row[0]:
                    continue
                if len(names) == 2 and names[1] == "_HI":
                    names = [names[0], names[0][:-3] + "_HI"]
                for name, offset in zip(names, offsets):
                    expect("REG_" + name, offset, name)
                if len(heading) > 3 and heading[2] == "Access" and row[2].strip() == "RW":
                    reset = number(row[3])
                    if reset:
                        expect(re.sub(r"_LO$", "", names[0]) + "_RESET", reset, names[0])
        elif heading[:2] == ["Bit", "Name"]:
            mask = 0
            for row in rows[1:]:
                bit = int(row[0])
                mask |= 1 << bit
                expect("IRQ_" + re.findall(r"``(\w+)``", row[1])[0], 1 << bit, "interrupt")
            expect("IRQ_ALL", mask, "interrupt")

    extra = sorted(name for name in header if name.startswith("REG_") and name not in seen
                   and not name.startswith("REG_SNAP"))
    for name in extra:
        errors.append(f"MM_{name} is in the header but not in the register map")
    for error in errors:
        print(error)
    if errors:
        print("register header and map differ")
        return 1
    print(f"register header matches the map ({len(seen)} values)")
    return 0


if __name__ == "__main__":
    sys.exit(main())
