#!/usr/bin/env python3
import re
import sys
from pathlib import Path

SLOTS = 3
KINDS = ("u_agu", "u_chk")
OPERANDS = ("u_agu_ops", "u_chk_ops")
INSTANCE = re.compile(r"^\s{2}(\S+)\s+(\\\S+\s|[A-Za-z_]\S*)\s*\((.*?)\);", re.S | re.M)
CONNECTION = re.compile(r"\.(\w+)\((.*?)\)\s*(?:,|$)", re.S)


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
        found.append((cell, name.strip().lstrip("\\"), ports))
    return found


def main():
    if len(sys.argv) != 2:
        sys.exit("usage: check_generators.py NETLIST")
    modules = split_modules(Path(sys.argv[1]).read_text())
    if not modules:
        sys.exit("check_generators: no module in the netlist")

    # the module that holds the load-store slots
    holder = None
    for name, body in modules.items():
        if re.search(r"g_lslot\[0\]\.u_lsu\.u_chk\s", body):
            holder = name
    if holder is None:
        print("FAIL no generator instance in any module")
        return 1
    cells = instances(modules[holder])
    by_name = {name: (cell, ports) for cell, name, ports in cells}

    readers = {}
    for cell, name, ports in cells:
        for port, bits in ports.items():
            for bit in bits:
                readers.setdefault(bit, set()).add(name)

    failures = 0
    for slot in range(SLOTS):
        problems = []
        results = {}
        for kind in KINDS + OPERANDS:
            name = f"g_lslot[{slot}].u_lsu.{kind}"
            if name not in by_name:
                problems.append(f"{kind} is missing")
                continue
            module = by_name[name][0]
            if len(instances(modules.get(module, ""))) == 0:
                problems.append(f"{kind} ({module}) holds no cells")
            if kind in KINDS:
                results[kind] = by_name[name][1].get("result_o", [])
        if len(results) == 2:
            agu, chk = results["u_agu"], results["u_chk"]
            if len(agu) == 0 or len(agu) != len(chk):
                problems.append("the results have no or unequal widths")
            elif set(agu) & set(chk):
                problems.append(f"{len(set(agu) & set(chk))} result bits are shared")
            for kind, bits in results.items():
                unread = [bit for bit in bits if len(readers.get(bit, set())) < 2]
                if unread:
                    problems.append(f"{len(unread)} result bits of {kind} are read by nothing")
        if problems:
            failures += 1
            print(f"FAIL L{slot}: " + "; ".join(problems))
        else:
            sizes = {kind: len(instances(modules[by_name[f'g_lslot[{slot}].u_lsu.{kind}'][0]]))
                     for kind in KINDS}
            print(f"PASS L{slot}: AGU ({sizes['u_agu']} cells) and CHK ({sizes['u_chk']} cells) "
                  f"with separate results, each read outside its generator")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
