#!/usr/bin/env python3
"""Totals of a hierarchical Yosys statistics report, one row per unit of pk_top."""
import re
import sys
from collections import OrderedDict

MODULE = re.compile(r"^=== (.+) ===$")
CELLS = re.compile(r"^\s+(\d+)\s+(\S+)\s+cells$")
CELL = re.compile(r"^\s+(\d+)\s+(\S+)\s+(\S+)$")


def unit_of(module):
    if "$" not in module:
        return "top"
    path = module.split("$", 1)[1].split(".")
    if len(path) < 2 or path[0] != "pk_top":
        return "top"
    # generate blocks (g_notice, g_stat) hold one unit instance
    if path[1].startswith("g_") and len(path) > 2:
        return path[2]
    return path[1]


def area(text):
    return 0.0 if text == "-" else float(text)


def main():
    if len(sys.argv) != 2:
        print("FAIL synth_units: usage synth_units.py synth_stat.txt")
        return 1
    units = OrderedDict()
    module = None
    seen = 0
    with open(sys.argv[1]) as stat:
        for line in stat:
            line = line.rstrip("\n")
            match = MODULE.match(line)
            if match:
                module = match.group(1)
                if module == "design hierarchy":
                    module = None
                    continue
                unit = units.setdefault(unit_of(module), {"cells": 0, "flops": 0, "area": 0.0,
                                                          "macros": 0, "macro_area": 0.0})
                seen += 1
                continue
            if module is None:
                continue
            match = CELL.match(line)
            if not match or match.group(3) in ("cells", "wires", "ports"):
                continue
            count = int(match.group(1))
            name = match.group(3)
            if name.startswith("fake"):
                unit["macros"] += count
                unit["macro_area"] += area(match.group(2))
            elif name.endswith("_ASAP7_75t_R"):
                unit["cells"] += count
                unit["area"] += area(match.group(2))
                if name.startswith("DFF") or name.startswith("SDF") or name.startswith("DHL") \
                        or name.startswith("DLL"):
                    unit["flops"] += count
            elif name.startswith("$"):
                print(f"FAIL synth_units: unmapped cell {name} in {module}")
                return 1
    if seen == 0:
        print("FAIL synth_units: no module statistics found")
        return 1
    total = {"cells": 0, "flops": 0, "area": 0.0, "macros": 0, "macro_area": 0.0}
    print("| Unit | Standard cells | Flops | Cell area (um2) | Macros | Macro area (um2) |")
    print("|---|---|---|---|---|---|")
    for name in sorted(units, key=lambda key: -(units[key]["area"] + units[key]["macro_area"])):
        unit = units[name]
        for key in total:
            total[key] += unit[key]
        print(f"| {name} | {unit['cells']:,} | {unit['flops']:,} | {unit['area']:,.0f} | "
              f"{unit['macros']} | {unit['macro_area']:,.0f} |")
    print(f"| total | {total['cells']:,} | {total['flops']:,} | {total['area']:,.0f} | "
          f"{total['macros']} | {total['macro_area']:,.0f} |")
    return 0


if __name__ == "__main__":
    sys.exit(main())
