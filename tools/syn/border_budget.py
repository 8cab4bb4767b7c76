#!/usr/bin/env python3
import math
import re
import sys
from pathlib import Path

PERIOD = 3125.0
UNCERTAINTY = 60.0
SKIPPED = {"clk_i", "rst_ni", "core_rst_ni"}


def up(value):
    return max(0, math.ceil(value / 5) * 5)


def read_times(path):
    """Port, way and time in nd_top of each port bit of one unit, as the router's timer gave them."""
    times = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        match = re.fullmatch(r"\{?([^ {}]+)\}? (in|out) (-?\d+(?:\.\d+)?|none)", line)
        if not match:
            sys.exit(f"border_budget: {path}:{number}: cannot parse '{line}'")
        port, way, time = match.groups()
        times.append((port, way, None if time == "none" else float(time)))
    if not times:
        sys.exit(f"border_budget: {path}: no port")
    return times


def shares(times):
    """Share of the period spent outside the unit: the arrival of an input, and for an
    output the time from its pin to the capture with setup."""
    table = {}
    for port, way, time in times:
        if port.split("[")[0] in SKIPPED:
            continue
        if time is None:
            share = None
        elif way == "in":
            share = time
        else:
            share = PERIOD - UNCERTAINTY - time
        table[(port, way)] = share
    return table


def ranges(indexes):
    """Bit indexes as ranges, such as 0-7 12."""
    parts = []
    for index in sorted(indexes):
        if parts and parts[-1][1] == index - 1:
            parts[-1][1] = index
        else:
            parts.append([index, index])
    return " ".join(str(low) if low == high else f"{low}-{high}" for low, high in parts)


def bus_lines(unit, table):
    """One line for each figure of a bus, with the bits that take it, or none if all do."""
    buses = {}
    for (port, way), share in table.items():
        match = re.fullmatch(r"(.*)\[(\d+)\]", port)
        bus, index = (match.group(1), int(match.group(2))) if match else (port, None)
        figure = 0 if share is None else up(share)
        buses.setdefault((bus, way), {}).setdefault(figure, []).append(index)
    lines = []
    for (bus, way), figures in sorted(buses.items()):
        if len(figures) == 1 or None in next(iter(figures.values())):
            figure, indexes = next(iter(figures.items()))
            lines.append(f"  {unit} {{{bus}}} {way} {figure} {{}}")
            continue
        for figure, indexes in sorted(figures.items()):
            lines.append(f"  {unit} {{{bus}}} {way} {figure} {{{ranges(indexes)}}}")
    return lines


def merge(tables):
    """One table for a unit laid out once for several instances: every port bit takes
    the latest share over the instances. An input that synthesis took off any instance
    is left out, so that the SDC's rule for such inputs covers that instance."""
    merged = {}
    for key in set().union(*tables):
        port, way = key
        present = [table[key] for table in tables if key in table]
        if way == "in" and len(present) < len(tables):
            continue
        timed = [share for share in present if share is not None]
        merged[key] = max(timed) if timed else None
    return merged


def reset_arrival(times):
    """Latest arrival of the resets at the unit's pins, or None if none is timed."""
    arrivals = [time for port, way, time in times if port in ("rst_ni", "core_rst_ni") and time is not None]
    return max(arrivals, default=None)


def worst_shares(table):
    return {
        way: max((share for (_, port_way), share in table.items() if port_way == way and share is not None), default=0.0)
        for way in ("in", "out")
    }


def report(name, table, reset):
    counts = {way: sum(1 for (_, port_way) in table if port_way == way) for way in ("in", "out")}
    untimed = sum(1 for share in table.values() if share is None)
    worst = worst_shares(table)
    reset_text = "-" if reset is None else f"{reset:.1f}"
    print(f"{name:12} {counts['in']:6} {counts['out']:7} {untimed:7} {worst['in']:8.1f} {worst['out']:9.1f} {reset_text:>7}")


def main():
    if len(sys.argv) < 4 or sys.argv[2] != "--tcl":
        sys.exit("usage: border_budget.py DIR --tcl FILE NAME[.INSTANCE]..")
    folder = Path(sys.argv[1])
    tcl = Path(sys.argv[3])

    # INSTANCES
    # A name with a suffix (lsu.1) is another instance of the unit before the period.
    instances = {}
    for name in sys.argv[4:]:
        instances.setdefault(name.split(".")[0], []).append(name)

    lines = []
    worst_lines = []
    print(f"{'instance':12} {'inputs':>6} {'outputs':>7} {'untimed':>7} {'worst in':>8} {'worst out':>9} {'reset':>7}")
    for unit, names in instances.items():
        tables = []
        for name in names:
            times = read_times(folder / f"times_{name}.txt")
            table = shares(times)
            tables.append(table)
            report(name, table, reset_arrival(times))
        if len(names) > 1:
            first = tables[0]
            table = merge(tables)
            later = {
                way: sum(
                    1
                    for (port, port_way), share in table.items()
                    if port_way == way and share is not None and (first.get((port, way)) or 0.0) < share
                )
                for way in ("in", "out")
            }
            report(f"{unit} (all)", table, None)
            print(f"{'':12} later than {names[0]}: {later['in']} inputs, {later['out']} outputs")
        else:
            table = tables[0]
        worst = worst_shares(table)
        worst_lines.append(f"  nd_{unit} {{{up(worst['in'])} {up(worst['out'])}}}")
        lines.extend(bus_lines(f"nd_{unit}", table))
    tcl.write_text(
        "# Generated by make pnr-budget (border_budget.py of the synthesis tools) from the\n"
        "# times at the ports of each layout unit in the synthesized nd_top. A unit with\n"
        "# several instances takes the latest share of each port bit over them.\n"
        "# Unit, worst input and output share of the period spent outside it, in ps.\n"
        "set unit_worst {\n" + "\n".join(worst_lines) + "\n}\n"
        "# Unit, port, way, share in ps and the bits that take it (all if none are given).\n"
        "# A port that no timed path of nd_top crosses (a constant, or an output that nothing\n"
        "# timed reads) has 0.\n"
        "set port_budgets {\n" + "\n".join(lines) + "\n}\n"
    )


if __name__ == "__main__":
    main()
