#!/usr/bin/env python3
"""Writes sw/selftest.s, the boot self-test of the arithmetic operators.

Usage: gen_selftest.py NDRUN [-o sw/selftest.s] [--work DIR]

The program is written twice. The first pass compares every signature
with zero. It is assembled with sw/boot.s and run on the reference model
(NDRUN, the model's stand-alone runner), and the signatures that the model
computes become the constants of the second pass.
"""

import argparse
import os
import re
import subprocess
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(HERE)
ASSEMBLER = os.path.join(ROOT, 'dv', 'scripts', 'ndasm.py')

CLASSES = ('alu', 'shf', 'mac', 'fma')
ALU, SHF, MAC, FMA = range(4)
RESULT_ADDR = 0x3fffc
DONE_BIT = 1 << 31

# REGISTERS
X, Y, WEYL, T = 'r32', 'r33', 'r34', 'r35'
FX, FY, FZ = 'r36', 'r37', 'r38'
LINK = 'r39'
RING = [f'r{n}' for n in range(40, 48)]
MANT_MASK, ONE, TWO, HALF = 'r48', 'r49', 'r50', 'r51'
SAVED_P7, COUNT, SCRATCH, SIG = 'r56', 'r57', 'r58', 'r59'
SAVED_FLAGS, SAVED_VEC, FAILS, RETURN = 'r60', 'r61', 'r62', 'r63'

CORNERS = [
    (0x7fffffff, 0x00000001),
    (0x80000000, 0xffffffff),
    (0x80008000, 0x80008000),
    (0x7fff7fff, 0x7fff8001),
]
FMA_CORNERS = [
    (0x7f800000, 0x00000000, 0x3f800000),  # infinity times zero
    (0x7f7fffff, 0x40000000, 0x00000000),  # overflow
    (0x00800001, 0x3effffff, 0x80000001),  # subnormal result
    (0x7fc00000, 0x3f800000, 0xff800000),  # quiet NaN
    (0x3f800001, 0x3f7ffffe, 0xbf800000),  # cancellation
]
ITERATIONS = {ALU: 6, SHF: 6, MAC: 14, FMA: 6}


def partners(cls):
    """(tested slot, marked partner, two helper slots) for every phase of a class."""
    slots = 3 if cls == FMA else 4
    phases = []
    for tested in range(slots):
        partner = (tested + 1) % slots
        helpers = [s for s in range(4) if s not in (tested, partner)]
        phases.append((tested, partner, helpers))
    return phases


def body_ops(cls):
    """Operations of one pass, as (text with {v} for the result, result or None)."""
    ops = []

    def reg(text):
        ops.append((text, True))

    def acc(text):
        ops.append((text, False))

    if cls == ALU:
        for name in ('add', 'sub', 'adds', 'subs', 'and', 'or', 'xor', 'andn', 'cmpeq', 'cmplt',
                     'cmpltu', 'min', 'max', 'minu', 'maxu', 'add2', 'sub2', 'adds2', 'subs2'):
            reg(f'{name} {{v}}, {X}, {Y}')
        reg(f'cmpeq {{v}}, {X}, {X}')
        reg(f'cmplt {{v}}, {Y}, {X}')
        reg(f'abs {{v}}, {X}')
        reg(f'abss {{v}}, {Y}')
        reg(f'sel {{v}}, {X}, {Y}, {T}')
        reg(f'sel {{v}}, {X}, {Y}, r0')
        reg(f'add {{v}}, {X}, -77777')
        reg(f'adds {{v}}, {Y}, 131071')
        reg('lui {v}, 0x5a5a')
        reg('lui {v}, 0xa5a5')
    elif cls == SHF:
        for name in ('sll', 'srl', 'sra', 'ror', 'slls', 'sll2', 'srl2', 'sra2', 'slls2'):
            reg(f'{name} {{v}}, {X}, {Y}')
        reg(f'cls {{v}}, {X}')
        reg(f'clz {{v}}, {Y}')
        reg(f'sra {{v}}, {Y}, {T}')
        reg('cls {v}, {prev}')
        reg(f'srl {{v}}, {X}, {T}')
        reg('clz {v}, {prev}')
        reg(f'slls {{v}}, {X}, 9')
        reg(f'slls2 {{v}}, {Y}, 3')
        reg(f'sra2 {{v}}, {X}, 15')
    elif cls == MAC:
        reg(f'mul {{v}}, {X}, {Y}')
        reg(f'mul {{v}}, {X}, {Y} uns1')
        reg(f'mul {{v}}, {X}, {Y} uns2')
        reg(f'mul {{v}}, {Y}, {X} uns1 uns2')
        reg(f'mul2q {{v}}, {X}, {Y}')
        reg(f'mul2q {{v}}, {Y}, {T} uns2')
        reg(f'cmulq {{v}}, {X}, {Y}')
        reg(f'cmulq {{v}}, {T}, {X} uns1')
        reg(f'mul32 {{v}}, {X}, {Y}')
        reg(f'mul32 {{v}}, {X}, {Y} q31')
        reg(f'mul32 {{v}}, {Y}, {T} uns1 uns2')
        readout = [('a4', f'mac a4, {X}, {Y} zero'),
                   ('a4', f'mac a4, {Y}, {X} uns1 neg'),
                   ('a5', f'mac2s a5, {X}, {Y}'),
                   ('a6', f'cmacr a6, {X}, {Y} zero'),
                   ('a7', f'cmaci a7, {T}, {Y} zero neg uns2'),
                   ('a4', f'mac32 a4, {X}, {Y} zero q31'),
                   ('a7', f'mac32 a7, {T}, {X} zero uns1 uns2'),
                   ('a6', f'accw a6, {X} zero uns1'),
                   ('a6', f'accw a6, {Y} neg')]
        for name, text in readout:
            acc(text)
            reg(f'accr {{v}}, {name}')
            reg(f'accrh {{v}}, {name}')
        reg('extr {v}, a5, 15 rnd=1 sat=2')
        reg('extr {v}, a5, 7 rnd=2 sat=1')
        reg('extr {v}, a5, 3 rnd=0 sat=0')
    else:
        for mode in ('rne', 'rtz', 'rdn', 'rup'):
            for name in ('fmadd', 'fmsub', 'fnmsub', 'fnmadd'):
                reg(f'{name} {{v}}, {FX}, {FY}, {FZ} {mode}')
            reg(f'fadd {{v}}, {FX}, {FZ} {mode}')
            reg(f'fsub {{v}}, {FZ}, {FY} {mode}')
            reg(f'fmul {{v}}, {FX}, {FY} {mode}')
    return ops


class Writer:
    def __init__(self, signatures):
        self.lines = []
        self.signatures = signatures
        self.phase_index = 0

    def out(self, text=''):
        self.lines.append(text)

    def bundle(self, *syllables):
        self.out('{ ' + ' | '.join(s for s in syllables if s) + ' }')

    @staticmethod
    def pair(slot_a, slot_b, text, ref):
        return f'A{slot_a}: {text} o{ref}>A{slot_b} | A{slot_b}: {text} d{ref}>A{slot_a}'

    def helper(self, helpers, text, *others):
        self.bundle(self.pair(helpers[0], helpers[1], text, 1), *others)

    def constant(self, helpers, reg, value):
        value &= 0xffffffff
        self.helper(helpers, f'lui {reg}, {value >> 16:#x}')
        if value & 0xffff:
            self.helper(helpers, f'add {reg}, {reg}, {value & 0xffff:#x}')

    # PHASES
    def body(self, cls, tested, partner, helpers, label):
        self.out(f'{label}:')
        previous = None
        ring = 0
        for text, has_result in body_ops(cls):
            fold = f'xor {SIG}, {SIG}, {previous}' if previous else ''
            value = RING[ring % len(RING)] if has_result else None
            syllable = text.format(v=value, prev=previous)
            test = self.pair(tested, partner, syllable, 0)
            if fold:
                self.bundle(test, self.pair(helpers[0], helpers[1], fold, 1))
                self.helper(helpers, f'ror {SIG}, {SIG}, 31')
            else:
                self.bundle(test)
            if has_result:
                previous = value
                ring += 1
            else:
                previous = None
        if previous:
            self.helper(helpers, f'xor {SIG}, {SIG}, {previous}')
            self.helper(helpers, f'ror {SIG}, {SIG}, 31', f'B: jr {LINK}')
        else:
            self.bundle('B: jr ' + LINK)

    def update(self, cls, helpers):
        self.helper(helpers, f'add {X}, {X}, {WEYL}')
        self.helper(helpers, f'ror {T}, {Y}, 7')
        self.helper(helpers, f'xor {Y}, {T}, {X}')
        if cls == FMA:
            self.helper(helpers, f'and {FX}, {X}, {MANT_MASK}')
            self.helper(helpers, f'or {FX}, {FX}, {ONE}')
            self.helper(helpers, f'and {FY}, {Y}, {MANT_MASK}')
            self.helper(helpers, f'or {FY}, {FY}, {TWO}')
            self.helper(helpers, f'xor {FZ}, {X}, {Y}')
            self.helper(helpers, f'and {FZ}, {FZ}, {MANT_MASK}')
            self.helper(helpers, f'or {FZ}, {FZ}, {HALF}')

    def phase(self, cls, tested, partner, helpers):
        name = f'{CLASSES[cls]}_a{tested}'
        bit = 1 << (4 * tested + cls)
        mark = 1 << (4 * partner + cls)
        self.out()
        self.out(f'; {CLASSES[cls].upper()} OF A{tested}, A{partner} MARKED')
        self.helper(helpers, f'add {COUNT}, r0, {mark:#x}')
        self.bundle(f'B: csrw faultvec, {COUNT}')
        self.bundle('B: csrw flags, r0')
        self.helper(helpers, f'add {SIG}, r0, {0x1234 + 4 * tested + cls:#x}')
        if cls == MAC:
            # a5 accumulates over the whole phase, so it must not carry a wrong value from the last
            self.bundle(self.pair(tested, partner, 'accw a5, r0 zero', 0))
        if cls == FMA:
            for a, b, c in FMA_CORNERS:
                self.constant(helpers, FX, a)
                self.constant(helpers, FY, b)
                self.constant(helpers, FZ, c)
                self.bundle(f'B: call {LINK}, body_{name}')
        else:
            for x, y in CORNERS:
                self.constant(helpers, X, x)
                self.constant(helpers, Y, y)
                self.helper(helpers, f'ror {T}, {Y}, 7')
                self.bundle(f'B: call {LINK}, body_{name}')
        self.constant(helpers, X, 0x2545f491 + 0x1000 * (4 * tested + cls))
        self.constant(helpers, Y, 0x6c078965)
        self.helper(helpers, f'add {COUNT}, r0, {ITERATIONS[cls]}')
        self.out(f'loop_{name}:')
        self.update(cls, helpers)
        self.bundle(f'B: call {LINK}, body_{name}')
        self.helper(helpers, f'sub {COUNT}, {COUNT}, 1')
        self.bundle(f'B: br.nez {COUNT}, loop_{name}')

        # sticky flags of the tested operator
        self.bundle(f'B: csrr {SCRATCH}, flags')
        self.helper(helpers, f'xor {SIG}, {SIG}, {SCRATCH}')
        self.helper(helpers, f'ror {SIG}, {SIG}, 31')

        # compare with the fault-free signature
        self.constant(helpers, SCRATCH, self.signatures.get(name, 0))
        self.out(f'check_{name}:')
        self.helper(helpers, f'cmpeq {SCRATCH}, {SIG}, {SCRATCH}')
        self.helper(helpers, f'sub {SCRATCH}, {SCRATCH}, 1')
        self.helper(helpers, f'and {SCRATCH}, {SCRATCH}, {bit:#x}')
        self.helper(helpers, f'or {FAILS}, {FAILS}, {SCRATCH}')
        self.bundle('B: csrw faultvec, r0')
        self.bundle(f'B: br done_{name}')
        self.body(cls, tested, partner, helpers, f'body_{name}')
        self.out(f'done_{name}:')

    def program(self):
        self.out('; Boot self-test of the arithmetic operators, described in the Boot self-test note.')
        self.out('; Generated by sw/gen_selftest.py, which also computes the signatures.')
        self.out(f'.equ SELFTEST_RESULT, {RESULT_ADDR:#x}')
        self.out()
        self.out('selftest:')
        self.bundle(f'B: csrr {SAVED_VEC}, faultvec', f'L0: pget {SAVED_P7}, p7')
        self.bundle(f'B: csrr {SAVED_FLAGS}, flags')
        self.bundle('B: csrw faultvec, r0')
        self.bundle(self.pair(0, 1, f'add {FAILS}, r0, 0', 0),
                    self.pair(2, 3, f'lui {WEYL}, 0x9e37', 1))
        self.bundle(self.pair(0, 1, f'lui {MANT_MASK}, 0x807f', 0),
                    self.pair(2, 3, f'add {WEYL}, {WEYL}, 0x79b9', 1))
        self.bundle(self.pair(0, 1, f'add {MANT_MASK}, {MANT_MASK}, 0xffff', 0),
                    self.pair(2, 3, f'lui {ONE}, 0x3f80', 1))
        self.bundle(self.pair(0, 1, f'lui {TWO}, 0x4000', 0),
                    self.pair(2, 3, f'lui {HALF}, 0x3f00', 1))
        for cls in (ALU, SHF, MAC, FMA):
            for tested, partner, helpers in partners(cls):
                self.phase(cls, tested, partner, helpers)
        self.out()
        self.out('; REPORT AND MARK')
        self.bundle(self.pair(0, 1, f'or {COUNT}, {SAVED_VEC}, {FAILS}', 0),
                    self.pair(2, 3, f'lui {SCRATCH}, {DONE_BIT >> 16:#x}', 1),
                    'L0: pseti p7, SELFTEST_RESULT')
        self.bundle(self.pair(2, 3, f'or {SCRATCH}, {SCRATCH}, {FAILS}', 1))
        self.bundle(f'L0: st.w {SCRATCH}, p7, 0')
        self.bundle(f'B: csrw faultvec, {COUNT}')
        self.bundle(f'B: csrw flags, {SAVED_FLAGS}', f'L0: pset p7, {SAVED_P7}')
        self.bundle(f'B: jr {RETURN}')
        return '\n'.join(self.lines) + '\n'


def model_signatures(text, ndrun, work):
    """Run the program on the model and read every signature at its check label."""
    os.makedirs(work, exist_ok=True)
    source = os.path.join(work, 'selftest.s')
    with open(source, 'w') as f:
        f.write(text)
    boot = os.path.join(work, 'boot.s')
    with open(boot, 'w') as f:
        f.write(open(os.path.join(HERE, 'boot.s')).read())
    image = os.path.join(work, 'boot.img')
    table = os.path.join(work, 'boot.map')
    subprocess.run([sys.executable, ASSEMBLER, boot, '-o', image, '-m', table], check=True)
    checks = {}
    with open(table) as f:
        for line in f:
            name, addr = line.split()
            if name.startswith('check_'):
                checks[int(addr, 16)] = name[len('check_'):]
    run = subprocess.run([ndrun, image, '-t'], check=True, capture_output=True, text=True)
    signature = None
    found = {}
    for line in run.stdout.splitlines():
        fields = line.split()
        if not re.fullmatch(r'[0-9a-f]{8}', fields[0]):
            continue
        pc = int(fields[0], 16)
        if pc in checks:
            found[checks[pc]] = signature
        for field in fields[1:]:
            m = re.fullmatch(rf'{SIG}=([0-9a-f]{{8}})@\d', field)
            if m:
                signature = int(m.group(1), 16)
    missing = [name for name in checks.values() if found.get(name) is None]
    if missing:
        sys.exit(f'gen_selftest: no signature at {", ".join(missing)}')
    return found


def main():
    parser = argparse.ArgumentParser(description='write the boot self-test program')
    parser.add_argument('ndrun', help="the reference model's stand-alone runner")
    parser.add_argument('-o', '--output', default=os.path.join(HERE, 'selftest.s'))
    parser.add_argument('--work', default=os.path.join(ROOT, 'build', 'sw', 'gen'))
    args = parser.parse_args()

    first = Writer({}).program()
    signatures = model_signatures(first, args.ndrun, args.work)
    final = Writer(signatures).program()
    if model_signatures(final, args.ndrun, args.work) != signatures:
        sys.exit('gen_selftest: the signatures moved between the two passes')
    with open(args.output, 'w') as f:
        f.write(final)
    for name in sorted(signatures):
        print(f'{name} {signatures[name]:08x}')


if __name__ == '__main__':
    main()
