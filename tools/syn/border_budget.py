#!/usr/bin/env python3
import fnmatch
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


class Netlist:
    """The written nd_top of the budget build, read only as far as the port names need."""

    def __init__(self, path):
        self.text = path.read_text()
        self.spans = {}
        for match in re.finditer(r"^module (\S+)\(", self.text, re.M):
            end = self.text.index("\nendmodule", match.end())
            self.spans[match.group(1)] = (match.start(), end)
        self.modules = {}

    def module(self, name):
        """Port bits and buses, bus ranges and instances of one module."""
        if name not in self.modules:
            start, end = self.spans[name]
            body = self.text[start:end]
            ranges = {}
            for way, msb, lsb, port in re.findall(r"^  (input|output) (?:\[(\d+):(\d+)\] )?(\S+|\\\S+ );", body, re.M):
                ranges[port.strip().lstrip("\\")] = (int(msb), int(lsb)) if msb else None
            instances = {}
            for match in re.finditer(r"^  (\S+) (\\\S+ |\S+) \(\n(.*?)\n  \);", body, re.M | re.S):
                pins = {}
                for pin, net in re.findall(r"^    \.(\\\S+ |\w+)\((.*)\),?$", match.group(3), re.M):
                    pins[pin.strip().lstrip("\\")] = net.strip()
                instances[match.group(2).strip().lstrip("\\")] = (match.group(1), pins)
            self.modules[name] = (ranges, instances)
        return self.modules[name]

    def find(self, path):
        """Module of the instance at a path of glob patterns (u_mem/g_lslot?1?.u_lsu)."""
        module = "nd_top"
        for pattern in path.split("/"):
            names = [name for name in self.module(module)[1] if fnmatch.fnmatchcase(name, pattern)]
            if len(names) != 1:
                sys.exit(f"border_budget: {path}: {len(names)} instances match {pattern}")
            module = self.module(module)[1][names[0]][0]
        return module

    def net_of(self, module, instance, bit):
        """Net in module that the pin bit (name[index] or name) of instance connects to."""
        kind, pins = self.module(module)[1][instance]
        if bit in pins:
            return pins[bit].strip().lstrip("\\").strip()
        match = re.fullmatch(r"(.*)\[(\d+)\]", bit)
        if not match or match.group(1) not in pins:
            return None
        bus, index = match.group(1), int(match.group(2))
        msb, lsb = self.module(kind)[0].get(bus) or (None, None)
        if msb is None or not lsb <= index <= msb:
            return None
        net = pins[bus]
        if net.startswith("{"):
            parts = [part.strip() for part in net.strip("{} ").split(",")]
            if len(parts) != msb - lsb + 1:
                return None
            return parts[msb - index].lstrip("\\").strip()
        return f"{net}[{index}]" if re.fullmatch(r"\w+", net) else None

    def port_of(self, module, local):
        """Port of module whose net gatesyn named after kept modules inside it
        (u_agu_ops/upd_e2_all_i[0]), or None if the connections do not show one."""
        *path, bit = local.split("/")
        modules = [module]
        for instance in path[:-1]:
            modules.append(self.module(modules[-1])[1][instance][0])
        for depth in range(len(path) - 1, -1, -1):
            bit = self.net_of(modules[depth], path[depth], bit)
            if bit is None:
                return None
        ranges = self.module(module)[0]
        base = re.sub(r"\[\d+\]$", "", bit)
        return bit if bit in ranges or (base in ranges and ranges[base] is not None) else None


def name_ports(times, netlist, module, name):
    """Times with every net named inside the unit renamed to its port. A port met twice
    keeps its latest input or earliest output time."""
    named = {}
    unknown = 0
    for port, way, time in times:
        if "/" in port:
            port = netlist.port_of(module, port)
            if port is None:
                unknown += 1
                continue
        if (port, way) in named and time is not None:
            earlier = named[(port, way)]
            if earlier is not None:
                time = max(time, earlier) if way == "in" else min(time, earlier)
        if (port, way) not in named or time is not None:
            named[(port, way)] = time
    if unknown:
        print(f"border_budget: {name}: {unknown} nets named inside the unit match no port and are left out")
    return [(port, way, time) for (port, way), time in named.items()]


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
        sys.exit("usage: border_budget.py DIR --tcl FILE NAME[.INSTANCE]=PATH..")
    folder = Path(sys.argv[1])
    tcl = Path(sys.argv[3])
    netlist = Netlist(folder / "nd_top.v")

    # INSTANCES
    # A name with a suffix (lsu.1) is another instance of the unit before the period.
    instances = {}
    paths = {}
    for argument in sys.argv[4:]:
        name, paths[name] = argument.split("=")
        instances.setdefault(name.split(".")[0], []).append(name)

    lines = []
    worst_lines = []
    print(f"{'instance':12} {'inputs':>6} {'outputs':>7} {'untimed':>7} {'worst in':>8} {'worst out':>9} {'reset':>7}")
    for unit, names in instances.items():
        tables = []
        resets = []
        for name in names:
            times = name_ports(read_times(folder / f"times_{name}.txt"), netlist, netlist.find(paths[name]), name)
            table = shares(times)
            tables.append(table)
            resets.append(reset_arrival(times))
            report(name, table, resets[-1])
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
            timed_resets = [reset for reset in resets if reset is not None]
            report(f"{unit} (all)", table, max(timed_resets, default=None))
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
