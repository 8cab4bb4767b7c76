#!/usr/bin/env python3
import re
import sys
from pathlib import Path

SLOTS = 2
AGU_NAME = re.compile(r"g_lslot\[(\d)\]\.u_lsu\.g_agu\[(\d)\]\.u_agu\s*$")
CHECK_NAME = re.compile(r"g_lslot\[(\d)\]\.u_lsu\.u_agu_check\s*$")
INSTANCE = re.compile(r"^\s{2}(\S+)\s+(\\\S+\s|[A-Za-z_]\S*)\s*\((.*?)\);", re.S | re.M)
CONNECTION = re.compile(r"\.(\w+)\((.*?)\)\s*(?:,|$)", re.S)
BUFFER_CELL = re.compile(r"^BUFx\d+\w*_ASAP7")
INVERTER_CELL = re.compile(r"^INVx\d+\w*_ASAP7")


def split_modules(text):
    modules = {}
    for match in re.finditer(r"^module\s+(\S+?)\s*\((.*?)^endmodule", text, re.S | re.M):
        modules[match.group(1)] = match.group(2)
    return modules


def net_bits(value):
    value = value.strip()
    if value.startswith("{"):
        items = [item.strip() for item in value.strip("{} \n").split(",")]
    else:
        items = [value]
    return [item for item in items if item]


def instances(body):
    found = []
    for cell, name, connections in INSTANCE.findall(body):
        ports = {port: net_bits(value) for port, value in CONNECTION.findall(connections + ",")}
        found.append((cell, name.strip(), ports))
    return found


def main():
    if len(sys.argv) != 2:
        sys.exit("usage: check_agu.py NETLIST")
    modules = split_modules(Path(sys.argv[1]).read_text())
    if not modules:
        sys.exit("check_agu: no module in the netlist")

    # the module that holds the load-store slots
    holder = None
    for name, body in modules.items():
        if re.search(r"u_lsu\.u_agu_check", body):
            holder = name
    if holder is None:
        print("FAIL no address-check instance in any module")
        return 1
    cells = instances(modules[holder])

    drivers = {}
    readers = {}
    for cell, name, ports in cells:
        if "Y" in ports and "A" in ports:
            if BUFFER_CELL.match(cell):
                drivers[ports["Y"][0]] = (ports["A"][0], False)
            elif INVERTER_CELL.match(cell):
                drivers[ports["Y"][0]] = (ports["A"][0], True)
        for port, bits in ports.items():
            for bit in bits:
                readers.setdefault(bit, set()).add((name, port))

    # A comparator input may sit behind buffers or pairs of inverters.
    def source(bit):
        inverted = False
        seen = 0
        while bit in drivers and seen < 64:
            bit, flip = drivers[bit]
            inverted ^= flip
            seen += 1
        return ("~" if inverted else "") + bit

    copies = {}
    checks = {}
    for cell, name, ports in cells:
        match = AGU_NAME.search(name)
        if match:
            copies[(int(match.group(1)), int(match.group(2)))] = (cell, ports)
        match = CHECK_NAME.search(name)
        if match:
            checks[int(match.group(1))] = (cell, ports)

    failures = 0
    for slot in range(SLOTS):
        problems = []
        for copy in range(2):
            if (slot, copy) not in copies:
                problems.append(f"copy {copy} is missing")
                continue
            module = copies[(slot, copy)][0]
            size = len(instances(modules.get(module, "")))
            if size == 0:
                problems.append(f"copy {copy} ({module}) holds no cells")
        if slot not in checks:
            problems.append("the comparator is missing")
        retry_flag = f"g_lslot[{slot}].u_lsu.retried_q"
        if not any(retry_flag in name for _, name, _ in cells):
            problems.append("the retry flag has no flip-flop")
        if not problems:
            result = [copies[(slot, copy)][1].get("result_o", []) for copy in range(2)]
            compare = checks[slot][1]
            if len(result[0]) == 0 or len(result[0]) != len(result[1]):
                problems.append("the copies' results have no or unequal widths")
            elif set(result[0]) & set(result[1]):
                problems.append(f"{len(set(result[0]) & set(result[1]))} result bits are shared")
            for port, copy in (("copy_a_i", 0), ("copy_b_i", 1)):
                wires = [source(bit) for bit in compare.get(port, [])]
                if wires != result[copy]:
                    problems.append(f"{port} is not driven by copy {copy}")
            mismatch = compare.get("mismatch_o", [])
            if len(mismatch) != 1 or len(readers.get(mismatch[0], set())) < 2:
                problems.append("the mismatch output is not read")
        if problems:
            failures += 1
            print(f"FAIL L{slot}: " + "; ".join(problems))
        else:
            sizes = [len(instances(modules[copies[(slot, copy)][0]])) for copy in range(2)]
            check_size = len(instances(modules[checks[slot][0]]))
            print(f"PASS L{slot}: copies {copies[(slot, 0)][0]} ({sizes[0]} cells) and "
                  f"{copies[(slot, 1)][0]} ({sizes[1]} cells) with separate results, "
                  f"comparator {checks[slot][0]} ({check_size} cells) reads both")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
