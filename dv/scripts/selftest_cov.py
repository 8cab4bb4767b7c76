#!/usr/bin/env python3
"""Stuck-at coverage of one MAC lane netlist under the operands of the boot self-test.

Usage: selftest_cov.py NETLIST LANE_TRACE LIBERTY... [--lane N] [--min PERCENT]

NETLIST is the flat ASAP7 netlist of nd_mac_lane. LANE_TRACE is written by
the testbench with +LANE_TRACE: the lane inputs in every cycle (L lines)
and every MAC-class syllable that the lane's slot committed, with its
operands as held at C and the slot's result at C (C lines). The LIBERTY files give the function of
every cell, from which the cells are built for kyupy.

The lane has no flop, so one time frame is exact. A fault counts as
detected only where the committed result of an unmarked syllable (the
value the self-test folds into its signature) changes: the faulty lane
output is put into the operation's own arithmetic, with its rounding,
saturation and accumulation, and compared with the fault-free result.
"""

import argparse
import gzip
import re
import sys

import numpy as np
from kyupy import log, techlib, verilog
from kyupy.logic_sim import LogicSim

HALF = 16
PROD = 34
ACC = 40
CTL_UNS1, CTL_UNS2, CTL_NEG, CTL_ZERO, CTL_Q31 = (1 << n for n in range(5))
MUL, MUL2Q, CMULQ, MAC, MAC2S, CMACR, CMACI, MAC32, MUL32 = range(0x30, 0x39)
LANE_OPS = {MUL, MUL2Q, CMULQ, MAC, MAC2S, CMACR, CMACI, MAC32, MUL32}


# CELLS FROM LIBERTY
def read_liberty(paths, wanted):
    cells = {}
    for path in paths:
        opener = gzip.open if path.endswith('.gz') else open
        with opener(path, 'rt') as f:
            text = f.read()
        starts = [m for m in re.finditer(r'\n\s*cell\s*\(\s*"?(\w+)"?\s*\)\s*\{', text)]
        for i, m in enumerate(starts):
            name = m.group(1)
            if name not in wanted:
                continue
            end = starts[i + 1].start() if i + 1 < len(starts) else len(text)
            body = text[m.end():end]
            pins = []
            heads = list(re.finditer(r'\n\s*pin\s*\(\s*"?(\w+)"?\s*\)\s*\{', body))
            for j, pin in enumerate(heads):
                block = body[pin.end():heads[j + 1].start() if j + 1 < len(heads) else len(body)]
                block = block.split('timing', 1)[0].split('internal_power', 1)[0]
                direction = re.search(r'direction\s*:\s*"?(\w+)"?', block).group(1)
                function = re.search(r'\n\s*function\s*:\s*"([^"]*)"', block)
                if direction == 'output' and not function:
                    sys.exit(f'selftest_cov: {name}.{pin.group(1)} has no function')
                pins.append((pin.group(1), direction, function.group(1) if function else None))
            cells[name] = pins
    missing = sorted(wanted - set(cells))
    if missing:
        sys.exit(f'selftest_cov: no Liberty cell for {", ".join(missing)}')
    return cells


def bench_lines(function, output, counter):
    """Liberty function (! * + ^ and parentheses) as bench gates driving output."""
    tokens = re.findall(r'[A-Za-z_]\w*|[!*+^()]', function)
    lines = []
    position = 0

    def peek():
        return tokens[position] if position < len(tokens) else None

    def take():
        nonlocal position
        position += 1
        return tokens[position - 1]

    def gate(kind, *inputs):
        counter[0] += 1
        name = f'g{counter[0]}'
        lines.append(f'{name}={kind}({",".join(inputs)})')
        return name

    def atom():
        token = take()
        if token == '!':
            return gate('INV1', atom())
        if token == '(':
            value = any_of()
            if take() != ')':
                sys.exit(f'selftest_cov: unbalanced function {function}')
            return value
        return token

    def all_of():
        value = atom()
        while peek() == '*':
            take()
            value = gate('AND2', value, atom())
        return value

    def either():
        value = all_of()
        while peek() == '^':
            take()
            value = gate('XOR2', value, all_of())
        return value

    def any_of():
        value = either()
        while peek() == '+':
            take()
            value = gate('OR2', value, either())
        return value

    value = any_of()
    if position != len(tokens):
        sys.exit(f'selftest_cov: cannot read function {function}')
    lines.append(f'{output}=BUF1({value})')
    return lines


def evaluate(function, values):
    """Value of a Liberty function for a dict of pin values."""
    tokens = re.findall(r'[A-Za-z_]\w*|[!*+^()]', function)
    position = 0

    def take():
        nonlocal position
        position += 1
        return tokens[position - 1]

    def peek():
        return tokens[position] if position < len(tokens) else None

    def atom():
        token = take()
        if token == '!':
            return 1 - atom()
        if token == '(':
            value = any_of()
            take()
            return value
        return values[token]

    def all_of():
        value = atom()
        while peek() == '*':
            take()
            value &= atom()
        return value

    def either():
        value = all_of()
        while peek() == '^':
            take()
            value ^= all_of()
        return value

    def any_of():
        value = either()
        while peek() == '+':
            take()
            value |= either()
        return value

    return any_of()


def redundant_at_cell(pins, connection, faulty_pin, stuck):
    """True when the cell's outputs never change with faulty_pin stuck, for
    inputs that are tied together taking one value. connection maps each
    input pin to its net."""
    inputs = [pin for pin, direction, _ in pins if direction == 'input']
    nets = sorted(set(connection[pin] for pin in inputs))
    if len(nets) == len(inputs):
        return False
    for assignment in range(1 << len(nets)):
        net_value = {net: (assignment >> i) & 1 for i, net in enumerate(nets)}
        values = {pin: net_value[connection[pin]] for pin in inputs}
        forced = dict(values, **{faulty_pin: stuck})
        for _, direction, function in pins:
            if direction == 'output' and evaluate(function, values) != evaluate(function, forced):
                return False
    return True


def build_techlib(cells):
    parts = []
    for name, pins in sorted(cells.items()):
        inputs = [pin for pin, direction, _ in pins if direction == 'input']
        outputs = [(pin, function) for pin, direction, function in pins if direction == 'output']
        counter = [0]
        gates = []
        for pin, function in outputs:
            gates += bench_lines(function, pin, counter)
        parts.append(f'{name} input({",".join(inputs)}) output({",".join(p for p, _ in outputs)}) '
                     + ' '.join(gates) + ' ;')
    return techlib.TechLib('\n'.join(parts) + '\n')


# LANE ARITHMETIC
def signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def extend(value, unsigned_flag):
    return value & 0xffff if unsigned_flag else signed(value, HALF)


def saturate(value, width):
    low, high = -(1 << (width - 1)), (1 << (width - 1)) - 1
    return min(max(value, low), high)


def q15(value):
    return saturate((value + (1 << 14)) >> 15, 16)


def lane_calls(opcode, ctl, a, b):
    """Inputs of both lanes in each pass, as the slot steers them: (lane, pass) -> (a, b, ua, ub)."""
    uns1, uns2 = int(bool(ctl & CTL_UNS1)), int(bool(ctl & CTL_UNS2))
    a_lo, a_hi, b_lo, b_hi = a & 0xffff, a >> 16, b & 0xffff, b >> 16
    if opcode in (MAC32, MUL32):
        return {(0, 0): (a_lo, b_lo, 1, 1), (1, 0): (a_hi, b_lo, uns1, 1),
                (0, 1): (a_lo, b_hi, 1, uns2), (1, 1): (a_hi, b_hi, uns1, uns2)}
    if opcode == CMULQ:
        return {(0, 0): (a_lo, b_lo, uns1, uns2), (1, 0): (a_hi, b_hi, uns1, uns2),
                (0, 1): (a_lo, b_hi, uns1, uns2), (1, 1): (a_hi, b_lo, uns1, uns2)}
    if opcode == CMACI:
        return {(0, 0): (a_lo, b_hi, uns1, uns2), (1, 0): (a_hi, b_lo, uns1, uns2)}
    return {(0, 0): (a_lo, b_lo, uns1, uns2), (1, 0): (a_hi, b_hi, uns1, uns2)}


def exact_product(call):
    a, b, ua, ub = call
    return extend(a, ua) * extend(b, ub)


def result(opcode, ctl, acc, p):
    """Committed value of a lane-using syllable from its lane products p[(lane, pass)]."""
    def accumulate(term):
        base = 0 if ctl & CTL_ZERO else signed(acc, ACC)
        return saturate(base - term if ctl & CTL_NEG else base + term, ACC)

    if opcode == MUL:
        return p[0, 0] & 0xffffffff
    if opcode == MUL2Q:
        return (q15(p[0, 0]) & 0xffff) | (q15(p[1, 0]) & 0xffff) << 16
    if opcode == CMULQ:
        return (q15(p[0, 0] - p[1, 0]) & 0xffff) | (q15(p[0, 1] + p[1, 1]) & 0xffff) << 16
    if opcode == MAC:
        return accumulate(p[0, 0])
    if opcode in (MAC2S, CMACI):
        return accumulate(p[0, 0] + p[1, 0])
    if opcode == CMACR:
        return accumulate(p[0, 0] - p[1, 0])
    full = p[0, 0] + (p[1, 0] << 16) + (p[0, 1] << 16) + (p[1, 1] << 32)
    rounded = (full + (1 << 30)) >> 31
    if opcode == MAC32:
        return accumulate(rounded if ctl & CTL_Q31 else full)
    return saturate(rounded, 32) & 0xffffffff if ctl & CTL_Q31 else full & 0xffffffff


# TRACE
def read_trace(path, lane):
    applied = []
    executions = []
    with open(path) as f:
        for number, line in enumerate(f, 1):
            fields = line.split()
            if not fields:
                continue
            try:
                if fields[0] == 'L':
                    applied.append(tuple(int(x, 16) for x in fields[2:6]))
                elif fields[0] == 'C':
                    opcode, ctl, marked = int(fields[3], 16), int(fields[4], 16), int(fields[5])
                    a, b, acc, value = (int(x, 16) for x in fields[6:10])
                    executions.append((opcode, ctl, marked, a, b, acc, value))
                else:
                    raise ValueError(fields[0])
            except (ValueError, IndexError):
                sys.exit(f'selftest_cov: {path}:{number}: cannot read "{line.strip()}"')
    if not applied or not executions:
        sys.exit(f'selftest_cov: {path} holds no lane cycles or no commits')
    return applied, executions


# NETLIST SIMULATION
class Lane:
    def __init__(self, netlist, cells, vectors):
        tlib = build_techlib(cells)
        self.tlib = tlib
        self.circuit = verilog.load(netlist, tlib=tlib, branchforks=True)
        names = [node.name for node in self.circuit.io_nodes]
        self.inputs = [f'a[{i}]' for i in range(HALF)] + [f'b[{i}]' for i in range(HALF)] + \
            ['a_unsigned', 'b_unsigned']
        self.outputs = [f'result[{i}]' for i in range(PROD)]
        missing = [n for n in self.inputs + self.outputs if n not in names]
        if missing:
            sys.exit(f'selftest_cov: netlist ports missing: {", ".join(missing)}')
        self.position = {name: i for i, name in enumerate(names)}
        self.cell_count = len([n for n in self.circuit.nodes if n is not None and n.kind in cells])
        self.sites = self.fault_sites()
        self.redundant = set()
        for line, (reader, pin) in self.site_pins.items():
            connection = {}
            for in_line in reader.ins:
                if in_line is None:
                    continue
                branch = in_line.driver
                stem = branch.ins[0].driver if branch.ins and branch.ins[0] is not None else branch
                connection[self.tlib.pin_name(reader.kind, in_line.reader_pin)] = stem.name
            for stuck in (0, 1):
                if redundant_at_cell(cells[reader.kind], connection, pin, stuck):
                    self.redundant.add((line, stuck))
        self.circuit.resolve_tlib_cells(tlib)
        self.sim = LogicSim(self.circuit, sims=len(vectors), m=2)
        driven = set(int(line) for line in self.sim.ops[:, 1])
        lost = [site for site in self.sites if site[0] not in driven]
        if lost:
            sys.exit(f'selftest_cov: {len(lost)} fault sites have no driver in the simulator')
        self.count = len(vectors)
        bits = np.zeros((len(self.inputs), self.count), dtype=bool)
        for column, (a, b, ua, ub) in enumerate(vectors):
            for i in range(HALF):
                bits[i, column] = (a >> i) & 1
                bits[HALF + i, column] = (b >> i) & 1
            bits[2 * HALF, column] = ua
            bits[2 * HALF + 1, column] = ub
        packed = np.packbits(bits, axis=1, bitorder='little')
        for row, name in enumerate(self.inputs):
            self.sim.s[0, self.position[name], 0, :] = packed[row]

    def fault_sites(self):
        """Cell pins and ports, collapsed: (line, description) for each site kept.

        A pin fault on a net with a single reader equals the fault at its
        driver, and the input fault of an inverter or buffer equals an
        output fault, so only the driver and the branches of nets with
        fanout are kept. Returns the collapsed sites and sets self.pins to
        the uncollapsed pin count."""
        sites = []
        pins = 0
        self.site_pins = {}
        for line in self.circuit.lines:
            if line is None:
                continue
            driver, reader = line.driver, line.reader
            if not driver.kind.startswith('__') and driver.kind != 'input':
                pins += 1
                pin = self.tlib.pin_name(driver.kind, line.driver_pin, output=True)
                sites.append((line.index, f'{driver.name} output {pin}'))
            elif driver.kind == 'input':
                pins += 1
                sites.append((line.index, f'input {driver.name}'))
            elif reader.kind == 'output':
                pins += 1
                if len([out for out in driver.outs if out is not None]) > 1:
                    sites.append((line.index, f'output {reader.name}'))
            elif not reader.kind.startswith('__'):
                pins += 1
                stem = driver.ins[0].driver if driver.ins and driver.ins[0] is not None else None
                net = stem.outs if stem is not None and stem.kind == '__fork__' else None
                readers = len([out for out in net if out is not None]) if net else 1
                single_in = re.match(r'(INV|BUF)x', reader.kind)
                if readers > 1 and not single_in:
                    pin = self.tlib.pin_name(reader.kind, line.reader_pin)
                    sites.append((line.index, f'{reader.name} input {pin}'))
                    self.site_pins[line.index] = (reader, pin)
        self.pins = pins
        return sites

    def run(self, line=-1, model=2):
        self.sim.s_to_c()
        if line < 0:
            self.sim.c_prop()
        else:
            mask = np.full(self.sim.c.shape[-1], 255, dtype=np.uint8)
            self.sim.c_prop(fault_line=line, fault_mask=mask, fault_model=model)
        self.sim.c_to_s()
        rows = np.array([self.sim.s[1, self.position[name], 0, :] for name in self.outputs])
        bits = np.unpackbits(rows, axis=1, bitorder='little')[:, :self.count]
        values = np.zeros(self.count, dtype=object)
        for i in range(PROD):
            values += bits[i].astype(object) << i
        return [signed(int(v), PROD) for v in values]


def main():
    parser = argparse.ArgumentParser(description='stuck-at coverage of the MAC lane under the self-test')
    parser.add_argument('netlist')
    parser.add_argument('trace')
    parser.add_argument('liberty', nargs='+')
    parser.add_argument('--lane', type=int, default=0, help='lane index the trace was taken on')
    parser.add_argument('--min', type=float, default=95.0, help='required coverage in percent')
    args = parser.parse_args()
    log.level = 1

    applied, executions = read_trace(args.trace, args.lane)
    applied_set = set(applied)

    # Observed syllables: committed, unmarked, and using the lane.
    # Every committed result must follow from the lane arithmetic here, or
    # the detection below would grade the wrong function.
    observed = []
    unmatched = 0
    misread = 0
    for opcode, ctl, marked, a, b, acc, value in executions:
        if opcode not in LANE_OPS:
            continue
        calls = lane_calls(opcode, ctl, a, b)
        for (lane, _), call in calls.items():
            if lane == args.lane and call not in applied_set:
                unmatched += 1
        width = ACC if opcode in (MAC, MAC2S, CMACR, CMACI, MAC32) else 32
        mask = (1 << width) - 1
        exact = result(opcode, ctl, acc, {key: exact_product(call) for key, call in calls.items()})
        if (exact & mask) != (value & mask):
            misread += 1
        if not marked:
            observed.append((opcode, ctl, acc, calls))
    if unmatched:
        sys.exit(f'selftest_cov: {unmatched} committed lane operands never seen at the lane inputs')
    if misread:
        sys.exit(f'selftest_cov: {misread} committed results differ from the lane arithmetic')
    vectors = sorted({call for *_, calls in observed for (lane, _), call in calls.items()
                      if lane == args.lane})
    index = {call: i for i, call in enumerate(vectors)}

    with open(args.netlist) as f:
        used = set(re.findall(r'^\s*(\w+)\s+\\?[\w$]+\s*\(', f.read(), re.M)) - {'module'}
    cells = read_liberty(args.liberty, used)
    lane = Lane(args.netlist, cells, vectors)

    good = lane.run()
    wrong = [i for i, call in enumerate(vectors) if good[i] != exact_product(call)]
    if wrong:
        sys.exit(f'selftest_cov: the netlist differs from the exact product on {len(wrong)} vectors')
    expected = [result(opcode, ctl, acc, {key: exact_product(call) for key, call in calls.items()})
                for opcode, ctl, acc, calls in observed]

    uses = {}
    for n, (_, _, _, calls) in enumerate(observed):
        for (lane_index, _), call in calls.items():
            if lane_index == args.lane:
                uses.setdefault(index[call], set()).add(n)

    detected = 0
    redundant = 0
    at_port = 0
    undetected = []
    for line, description in lane.sites:
        for model in (0, 1):
            faulty = lane.run(line, model)
            changed = [i for i in range(len(vectors)) if faulty[i] != good[i]]
            if changed:
                at_port += 1
            hit = False
            for n in sorted(set().union(*(uses.get(i, set()) for i in changed))) if changed else []:
                opcode, ctl, acc, calls = observed[n]
                products = {key: (faulty[index[call]] if key[0] == args.lane
                                  else exact_product(call)) for key, call in calls.items()}
                if result(opcode, ctl, acc, products) != expected[n]:
                    hit = True
                    break
            if hit:
                detected += 1
            elif (line, model) in lane.redundant:
                redundant += 1
            else:
                undetected.append(f'{description} stuck-at-{model}')

    total = 2 * len(lane.sites)
    coverage = 100.0 * detected / total
    testable = 100.0 * detected / (total - redundant)
    print(f'lane cycles recorded:           {len(applied)}')
    print(f'committed lane syllables:       {len(observed)} unmarked, '
          f'{sum(1 for e in executions if e[0] in LANE_OPS) - len(observed)} marked')
    print(f'distinct observed lane vectors: {len(vectors)}')
    print(f'cells:                          {lane.cell_count}')
    print(f'stuck-at faults on pins:        {2 * lane.pins}')
    print(f'collapsed faults:               {total}')
    print(f'redundant, proved at the cell:  {len(lane.redundant)} ({redundant} of them undetected)')
    print(f'changing the lane output:       {at_port}')
    print(f'detected in a folded result:    {detected}')
    for name in undetected[:40]:
        print(f'undetected: {name}')
    if len(undetected) > 40:
        print(f'undetected: {len(undetected) - 40} more')
    print(f'fault coverage: {coverage:.2f}% ({detected} of {total})')
    print(f'stuck-at coverage of the testable faults: {testable:.2f}% '
          f'({detected} of {total - redundant}), required {args.min:.1f}%')
    return 0 if testable >= args.min else 1


if __name__ == '__main__':
    sys.exit(main())
