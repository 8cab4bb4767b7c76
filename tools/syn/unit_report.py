#!/usr/bin/env python3
import re
import sys
from pathlib import Path

# Kept modules that start a unit, and instance prefixes of the same units.
UNIT_MODULES = {
    "nd_fetch": "fetch",
    "nd_core": "core",
    "nd_aslot": "aslot",
    "nd_commit": "commit",
    "nd_mem": "mem",
    "nd_axi_slv": "bus",
    "nd_axi_mst": "bus",
}
UNIT_PREFIXES = [
    (re.compile(r"^u_core/g_aslot\[\d+\]\.u_aslot/"), "aslot"),
    (re.compile(r"^u_core/u_commit/"), "commit"),
    (re.compile(r"^u_core/"), "core"),
    (re.compile(r"^u_fetch/"), "fetch"),
    (re.compile(r"^u_mem/"), "mem"),
    (re.compile(r"^u_axi_(slv|mst)/"), "bus"),
]
REGISTER_CELL = re.compile(r"^(DFF|ASYNC_DFF|SDF|DHL|DLL)")
MACRO_CELL = re.compile(r"^fakeram")


def base_name(module):
    return re.sub(r"(__[0-9a-f]+)?(\$\d+)?$", "", module)


def read_cells(path):
    modules = {}
    current = None
    design_total = None
    in_total = False
    for line in Path(path).read_text().splitlines():
        header = re.match(r"^=== (.+) ===$", line)
        if header:
            in_total = header.group(1) == "design hierarchy"
            current = None
            if not in_total:
                current = {"cells": {}, "children": []}
                modules[header.group(1)] = current
            continue
        if in_total and design_total is None:
            total = re.match(r"^\s+(\d+)\s+([0-9.]+)\s+cells$", line)
            if total:
                design_total = (int(total.group(1)), float(total.group(2)))
            continue
        if current is None:
            continue
        child = re.match(r"^\s+(\d+)\s+-\s+(\S+)$", line)
        if child:
            current["children"] += [child.group(2)] * int(child.group(1))
            continue
        cell = re.match(r"^\s+(\d+)\s+([0-9.]+)\s+(\S+)$", line)
        if cell and cell.group(3) != "cells":
            current["cells"][cell.group(3)] = (int(cell.group(1)), float(cell.group(2)))
    if not modules:
        sys.exit(f"unit_report: no module in {path}")
    if design_total is None:
        sys.exit(f"unit_report: no design total in {path}")
    for entry in modules.values():
        entry["children"] = [name for name in entry["children"] if name in modules]
    return modules, design_total


def roll_up(modules, top):
    units = {}

    def visit(module, unit):
        if module not in modules:
            sys.exit(f"unit_report: module {module} has no entry in the cell report")
        unit = UNIT_MODULES.get(base_name(module), unit)
        totals = units.setdefault(unit, {"cells": 0, "registers": 0, "macros": 0, "area": 0.0,
                                         "macro_area": 0.0})
        for name, (count, area) in modules[module]["cells"].items():
            if name in modules:
                continue
            totals["area"] += area
            if MACRO_CELL.match(name):
                totals["macros"] += count
                totals["macro_area"] += area
                continue
            totals["cells"] += count
            if REGISTER_CELL.match(name):
                totals["registers"] += count
        for child in modules[module]["children"]:
            visit(child, unit)

    visit(top, "top level")
    return units


def unit_of(point):
    for pattern, unit in UNIT_PREFIXES:
        if pattern.match(point):
            return unit
    return "port" if re.match(r"^[A-Za-z_]\w*(\[\d+\])?$", point) else "top level"


def read_endpoints(path, count):
    rows = []
    for line in Path(path).read_text().splitlines():
        match = re.match(r"^Endpoint (\S+), slack (\S+), from (\S+)", line)
        if match:
            end, slack, start = match.groups()
            rows.append((float(slack), start, unit_of(start), end, unit_of(end)))
    if not rows:
        sys.exit(f"unit_report: no endpoint in {path}")
    return rows if count is None else rows[:count]


def main():
    if len(sys.argv) != 3:
        sys.exit("usage: unit_report.py TOP REPORT_DIR")
    top, folder = sys.argv[1], Path(sys.argv[2])
    modules, design_total = read_cells(folder / "cells.txt")
    units = roll_up(modules, top)

    print(f"{'unit':<10} {'cells':>8} {'registers':>10} {'macros':>7} {'area um2':>11} "
          f"{'logic um2':>10}")
    total = {"cells": 0, "registers": 0, "macros": 0, "area": 0.0, "macro_area": 0.0}
    for unit in sorted(units):
        figures = units[unit]
        for key in total:
            total[key] += figures[key]
        print(f"{unit:<10} {figures['cells']:>8} {figures['registers']:>10} {figures['macros']:>7} "
              f"{figures['area']:>11.1f} {figures['area'] - figures['macro_area']:>10.1f}")
    print(f"{'total':<10} {total['cells']:>8} {total['registers']:>10} {total['macros']:>7} "
          f"{total['area']:>11.1f} {total['area'] - total['macro_area']:>10.1f}")
    # The units must add up to the report's own total for the whole design.
    if (total["cells"] + total["macros"] != design_total[0]
            or abs(total["area"] - design_total[1]) > 0.01 * design_total[1]):
        sys.exit(f"unit_report: units add up to {total['cells'] + total['macros']} cells and "
                 f"{total['area']:.1f} um2, the report says {design_total[0]} and {design_total[1]}")

    print()
    print(f"{'slack ps':>9}  {'from':<9} {'to':<9} start -> end")
    for slack, start, start_unit, end, end_unit in read_endpoints(folder / "endpoints.txt", 10):
        print(f"{slack:>9.1f}  {start_unit:<9} {end_unit:<9} {start} -> {end}")

    print()
    print(f"{'from':<9} {'to':<9} {'endpoints':>9} {'worst ps':>9}  worst start")
    groups = {}
    violators = folder / "violators.txt"
    # With no failing endpoint the report holds nothing or only the tool's own line for it.
    text = violators.read_text().strip()
    rows = read_endpoints(violators, None) if text not in ("", "no path is found") else []
    for slack, start, start_unit, end, end_unit in rows:
        group = groups.setdefault((start_unit, end_unit), [0, slack, start])
        group[0] += 1
    for (start_unit, end_unit), (count, slack, start) in sorted(groups.items(),
                                                                 key=lambda item: item[1][1]):
        print(f"{start_unit:<9} {end_unit:<9} {count:>9} {slack:>9.1f}  {start}")
    print(f"{len(rows)} endpoints with negative slack")


if __name__ == "__main__":
    main()
