#!/usr/bin/env python3
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
FIGURES = ["cells", "area", "utilization", "unrouted"] + [
    f"{check} {corner}" for corner in CORNERS for check in ("setup", "hold")
]
NUMBER = r"(-?\d+(?:\.\d+)?)"


def read_figures(path):
    figures = {}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        match = re.fullmatch(r"(cells|area|utilization|unrouted) " + NUMBER, line) or re.fullmatch(
            r"((?:setup|hold) (?:WC|BC)) " + NUMBER, line
        )
        if not match:
            sys.exit(f"check_layout: {path}:{number}: cannot parse '{line}'")
        if match.group(1) in figures:
            sys.exit(f"check_layout: {path}:{number}: {match.group(1)} given twice")
        figures[match.group(1)] = float(match.group(2))
    missing = [name for name in FIGURES if name not in figures]
    if missing:
        sys.exit(f"check_layout: {path}: no {', '.join(missing)}")
    return figures


def count_violations(path):
    # The router lists one violation per 'violation type' line and leaves the file empty
    # when it is clean.
    count = 0
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if line.startswith("violation type:"):
            count += 1
        elif line and not line.startswith(("\t", " ", "srcs:", "bbox", "comment:")):
            sys.exit(f"check_layout: {path}:{number}: cannot parse '{line}'")
    return count


def main():
    if len(sys.argv) != 2:
        sys.exit("usage: check_layout.py REPORTS_DIR")
    reports = Path(sys.argv[1])
    for name in ("6_layout.rpt", "5_route_drc.rpt"):
        if not (reports / name).is_file():
            sys.exit(f"check_layout: {reports / name} is missing")
    figures = read_figures(reports / "6_layout.rpt")
    violations = count_violations(reports / "5_route_drc.rpt")

    misses = []
    if figures["unrouted"] > 0:
        misses.append(f"{figures['unrouted']:.0f} unrouted nets")
    if violations > 0:
        misses.append(f"{violations} DRC violations")
    for corner in CORNERS:
        for check in ("setup", "hold"):
            if figures[f"{check} {corner}"] < 0:
                misses.append(f"{check} slack {figures[f'{check} {corner}']:.1f} ps at {corner}")

    print(
        f"cells {figures['cells']:.0f}, area {figures['area']:.1f} um2, "
        f"utilization {figures['utilization']:.1f}%, unrouted {figures['unrouted']:.0f}, DRC {violations}, "
        + ", ".join(
            f"{check} {corner} {figures[f'{check} {corner}']:.1f} ps" for corner in CORNERS for check in ("setup", "hold")
        )
    )
    if misses:
        sys.exit("check_layout: FAIL: " + ", ".join(misses))
    print("check_layout: PASS")


if __name__ == "__main__":
    main()
