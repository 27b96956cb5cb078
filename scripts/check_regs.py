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


def field_mask(high, low):
    return ((1 << (int(high) - int(low) + 1)) - 1) << int(low)


# Field masks and single-bit fields of each register against the header. A register of single
# bits has one header constant per bit, and its one wider field a shift and a mask.
def check_fields(registers, header, expect, errors):
    names = sorted((names[0] for names, _, _ in registers), key=len, reverse=True)

    def owner(constant):
        for name in names:
            if constant.startswith(name + "_"):
                return name
        return None

    for row_names, access, content in registers:
        name = row_names[0]
        ranges = re.findall(r"\bbits (\d+):(\d+)", content)
        bits = {int(bit) for bit in re.findall(r"\b[Bb]it (\d+)\b", content)}
        if len(row_names) == 2:
            high = re.search(r"in bits (\d+):(\d+) of ``_HI``", content)
            if high:
                expect("BASE_HI_MASK", field_mask(*high.groups()), name)
            continue
        if name.startswith("IRQ_"):
            mask = 0
            for high, low in ranges:
                mask |= field_mask(high, low)
            expect("IRQ_ALL", mask, name)
            continue
        if access in ("Counts", "RC"):
            continue
        if not bits or access == "Level":
            if ranges:
                mask = 0
                for high, low in ranges:
                    mask |= field_mask(high, low)
                expect(name + "_MASK", mask, name)
            continue
        single = {}
        for constant, value in header.items():
            if owner(constant) != name or re.search(r"_(MASK|SHIFT|RESET)$", constant):
                continue
            if value and value & (value - 1) == 0:
                single[constant] = value.bit_length() - 1
        missing = bits - set(single.values())
        for bit in sorted(missing):
            expect(f"{name}_BIT{bit}", 1 << bit, f"{name} bit {bit}")
        for constant, bit in single.items():
            if bit not in bits:
                errors.append(f"{name}: MM_{constant} names bit {bit}, which the map does not give")
        for high, low in ranges:
            shifts = [constant for constant in header
                      if owner(constant) == name and constant.endswith("_SHIFT")
                      and header[constant] == int(low)]
            if not shifts:
                expect(f"{name}_FIELD{low}_SHIFT", int(low), f"{name} bits {high}:{low}")
                continue
            expect(shifts[0], int(low), name)
            expect(shifts[0][:-6] + "_MASK", field_mask(high, low) >> int(low), name)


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

    registers = []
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
                registers.append((names, row[2].strip() if heading[2] == "Access" else heading[-1],
                                  row[-1]))
        elif heading[:2] == ["Bit", "Name"]:
            mask = 0
            for row in rows[1:]:
                bit = int(row[0])
                mask |= 1 << bit
                expect("IRQ_" + re.findall(r"``(\w+)``", row[1])[0], 1 << bit, "interrupt")
            expect("IRQ_ALL", mask, "interrupt")

    check_fields(registers, header, expect, errors)

    extra = sorted(name for name in header if name.startswith("REG_") and name not in seen
                   and not name.startswith("REG_SNAP"))
    register_names = {names[0] for names, _, _ in registers}
    extra += sorted(name for name in header if name.endswith("_MASK") and name not in seen
                    and name[:-5] in register_names)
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
