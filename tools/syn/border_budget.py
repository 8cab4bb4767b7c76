#!/usr/bin/env python3
"""Port budgets of a unit from the worst synthesized paths across its border."""
import re
import sys
from pathlib import Path

PERIOD = 3125.0
UNCERTAINTY = 60.0
STEP = re.compile(r"^\s+(-?[\d.]+)\s+(-?[\d.]+)\s+[v^]\s+\d+\s+[\d.]+\s+[\d.]+\s+(\S+)")
ARRIVAL = re.compile(r"^\s+(-?[\d.]+)\s+arrival at (\S+)")
REQUIRED = re.compile(r"^\s+(-?[\d.]+)\s+required")
START = re.compile(r"^Startpoint (\S+?),")


def inside(pin, instance):
    return pin.startswith(instance + "/") or pin.startswith(instance + ".")


def read_paths(path):
    paths = []
    current = None
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if line.startswith("Endpoint "):
            current = {"steps": []}
            paths.append(current)
        elif (match := START.match(line)) and current is not None:
            current["start"] = match.group(1)
        elif (match := STEP.match(line)) and current is not None:
            current["steps"].append((float(match.group(2)), match.group(3)))
        elif (match := ARRIVAL.match(line)) and current is not None:
            current["arrival"] = float(match.group(1))
            current["end"] = match.group(2)
        elif (match := REQUIRED.match(line)) and current is not None:
            current["required"] = float(match.group(1))
    for entry in paths:
        for key in ("start", "arrival", "end", "required"):
            if key not in entry or not entry["steps"]:
                sys.exit(f"border_budget: {path}: a path lacks its {key}")
    if not paths:
        sys.exit(f"border_budget: {path}: no path")
    return paths


def budgets(paths, instance):
    worst_in = None
    worst_out = None
    for entry in paths:
        steps = entry["steps"]
        flags = [inside(pin, instance) for _, pin in steps]
        # into the unit: time spent up to the last cell outside it
        if not flags[0] and any(flags):
            first = flags.index(True)
            share = steps[first - 1][0]
            worst_in = max(worst_in or share, share)
        # out of the unit: time from the last cell inside it to the capture, with setup
        if flags[0] and not inside(entry["end"], instance):
            last = len(flags) - 1 - flags[::-1].index(True)
            setup = PERIOD - UNCERTAINTY - entry["required"]
            share = entry["arrival"] - steps[last][0] + setup
            worst_out = max(worst_out or share, share)
    return worst_in, worst_out


def main():
    if len(sys.argv) < 3 or len(sys.argv) % 2 == 0:
        sys.exit("usage: border_budget.py DIR NAME=INSTANCE..")
    folder = Path(sys.argv[1])
    print(f"{'unit':10} {'input ps':>9} {'output ps':>9}  paths")
    for item in sys.argv[2:]:
        name, instance = item.split("=", 1)
        instance = re.sub(r"\?(\d)\?", r"[\1]", instance)
        paths = read_paths(folder / f"boundary_{name}.txt")
        worst_in, worst_out = budgets(paths, instance)
        show = lambda value: "-" if value is None else f"{value:.1f}"
        print(f"{name:10} {show(worst_in):>9} {show(worst_out):>9}  {len(paths)}")


if __name__ == "__main__":
    main()
