#!/usr/bin/env python3
import re
import sys
from pathlib import Path

MODULE = re.compile(r"^=== (.+) ===$")
CELL = re.compile(r"^\s+(\d+)\s+([\d.]+)\s+(\S+)$")
AREA = re.compile(r"^\s+Chip area for (?:top )?module '\\?(\S+)': ([\d.]+)$")

# register cells of the ASAP7 library, and the memory macros
REGISTER = re.compile(r"^(DFF|DHL|DLL|SDF|ASYNC_DFF)")
MACRO = re.compile(r"^fake")


def units(text):
    name = None
    table = {}
    for line in text.splitlines():
        match = MODULE.match(line)
        if match:
            name = match.group(1)
            if name != "design hierarchy":
                table[name] = {"cells": 0, "registers": 0, "macros": 0, "macro_area": 0.0,
                               "area": None}
            continue
        if name is None or name == "design hierarchy":
            continue
        match = CELL.match(line)
        if match:
            count, area, cell = int(match.group(1)), float(match.group(2)), match.group(3)
            if cell == "cells":
                table[name]["cells"] = count
            elif REGISTER.match(cell):
                table[name]["registers"] += count
            elif MACRO.match(cell):
                table[name]["macros"] += count
                table[name]["macro_area"] += area
            continue
        match = AREA.match(line)
        if match:
            table[name]["area"] = float(match.group(2))
    return table


def main():
    folder = Path(sys.argv[1])
    table = units((folder / "cells.rpt").read_text())
    if not table or any(row["area"] is None or row["cells"] == 0 for row in table.values()):
        sys.exit("cells.rpt: a module without cells or area")
    print(f"{'unit':<16} {'cells':>8} {'registers':>9} {'macros':>6} {'area um2':>10} {'macro um2':>10}")
    total = {"cells": 0, "registers": 0, "macros": 0, "area": 0.0, "macro_area": 0.0}
    for name, row in sorted(table.items(), key=lambda item: -item[1]["area"]):
        print(f"{name:<16} {row['cells']:>8} {row['registers']:>9} {row['macros']:>6} "
              f"{row['area']:>10.0f} {row['macro_area']:>10.0f}")
        for key in total:
            total[key] += row[key]
    print(f"{'total':<16} {total['cells']:>8} {total['registers']:>9} {total['macros']:>6} "
          f"{total['area']:>10.0f} {total['macro_area']:>10.0f}")


if __name__ == "__main__":
    main()
