#!/usr/bin/env python3
import math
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
    return paths


SIDES = [
    ("u_core/u_commit/u_vote", "vote"),
    ("u_core/u_commit", "commit"),
    ("u_core/g_aslot", "aslot"),
    ("u_core", "core"),
    ("u_mem/u_dtcm", "dtcm"),
    ("u_mem", "mem"),
    ("u_fetch", "fetch"),
    ("u_debug", "debug"),
    ("u_axi_slv", "axi_slv"),
    ("u_axi_mst", "axi_mst"),
]


def side(pin):
    if "/" not in pin:
        return "port"
    for prefix, name in SIDES:
        if pin.startswith(prefix + "/") or pin.startswith(prefix + "."):
            return name
    return "top"


def budgets(paths, instance, incoming):
    """Worst share of the period spent outside the unit, by the unit on the other side."""
    worst = {}
    for entry in paths:
        steps = entry["steps"]
        flags = [inside(pin, instance) for _, pin in steps]
        if incoming:
            # time spent up to the last cell outside the unit
            if flags[0] or not any(flags):
                continue
            first = flags.index(True)
            share = steps[first - 1][0]
            other = side(entry["start"])
        else:
            # time from the last cell inside the unit to the capture, with setup
            if not any(flags) or inside(entry["end"], instance):
                continue
            last = len(flags) - 1 - flags[::-1].index(True)
            share = entry["arrival"] - steps[last][0] + PERIOD - UNCERTAINTY - entry["required"]
            other = side(entry["end"])
        worst[other] = max(worst.get(other, share), share)
    return worst


def read_buses(path):
    """The worst path through each bus of the unit's ports, as bus -> text."""
    sections = {}
    current = None
    for line in path.read_text().splitlines(keepends=True):
        match = re.match(r"^Bus (\S+)$", line.rstrip("\n"))
        if match:
            current = match.group(1)
            sections[current] = ""
        elif current is None:
            sys.exit(f"border_budget: {path}: text before the first bus")
        else:
            sections[current] += line
    if not sections:
        sys.exit(f"border_budget: {path}: no bus")
    return sections


def bus_budgets(folder, name, instance):
    """Worst share outside the unit of the paths through each bus of its ports, both ways."""
    table = {}
    for bus, text in read_buses(folder / f"boundary_bus_{name}.txt").items():
        scratch = folder / f".bus_{name}.txt"
        scratch.write_text(text)
        paths = read_paths(scratch)
        scratch.unlink()
        port = bus[len(instance) + 1 :]
        for way, incoming in (("in", True), ("out", False)):
            worst = budgets(paths, instance, incoming)
            table.setdefault(port, {})[way] = max(worst.values()) if worst else None
    return table


def in_bus_budgets(folder, name, instance):
    """Worst share outside the unit of the paths that end inside it, for each named input bus."""
    table = {}
    for bus, text in read_buses(folder / f"boundary_inbus_{name}.txt").items():
        scratch = folder / f".inbus_{name}.txt"
        scratch.write_text(text)
        paths = read_paths(scratch)
        scratch.unlink()
        worst = budgets(paths, instance, True)
        if not worst:
            sys.exit(f"border_budget: no path enters {name} through {bus}")
        table[bus[len(instance) + 1 :]] = {"in": max(worst.values())}
    return table


def main():
    if len(sys.argv) < 3:
        sys.exit("usage: border_budget.py DIR [--tcl FILE] [--buses NAME,..] [--in-buses NAME,..] NAME=INSTANCE..")
    folder = Path(sys.argv[1])
    items = sys.argv[2:]
    tcl = None
    bus_units = []
    if items[:1] == ["--tcl"]:
        tcl = Path(items[1])
        items = items[2:]
    if items[:1] == ["--buses"]:
        bus_units = items[1].split(",")
        items = items[2:]
    in_bus_units = []
    if items[:1] == ["--in-buses"]:
        in_bus_units = items[1].split(",")
        items = items[2:]
    lines = []
    print(f"{'unit':8} {'way':4} {'worst ps':>8}  by the other side")
    for item in items:
        name, instance = item.split("=", 1)
        instance = re.sub(r"\?(\d)\?", r"[\1]", instance)
        for way, incoming in (("in", True), ("out", False)):
            worst = budgets(read_paths(folder / f"boundary_{way}_{name}.txt"), instance, incoming)
            total = f"{max(worst.values()):.1f}" if worst else "-"
            sides = ", ".join(f"{other} {value:.1f}" for other, value in sorted(worst.items(), key=lambda kv: -kv[1]))
            print(f"{name:8} {way:4} {total:>8}  {sides}")
        if tcl and (name in bus_units or name in in_bus_units):
            table = bus_budgets(folder, name, instance) if name in bus_units else {}
            if name in in_bus_units:
                # inputs whose paths through the net all ran outside: the paths that end inside
                for port, ways in in_bus_budgets(folder, name, instance).items():
                    if table.get(port, {}).get("in") is None:
                        table.setdefault(port, {})["in"] = ways["in"]
            for port, ways in sorted(table.items()):
                for way in ("in", "out"):
                    if ways.get(way) is not None:
                        lines.append(f"  nd_{name} {{{port}}} {way} {math.ceil(ways[way] / 5) * 5}")
    if tcl:
        tcl.write_text(
            "# Generated by make pnr-budget (border_budget.py of the synthesis tools) from the\n"
            "# worst synthesized paths through each port bus of each unit in nd_top.\n"
            "# Unit, port bus, way and the share of the period spent outside the unit, in ps.\n"
            "set port_budgets {\n" + "\n".join(lines) + "\n}\n"
        )


if __name__ == "__main__":
    main()
