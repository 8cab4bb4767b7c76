#!/usr/bin/env python3
"""Writes sw/selftest.s, the boot self-test of the arithmetic operators and
the address generators.

Usage: gen_selftest.py NDRUN [-o sw/selftest.s] [--work DIR]

The program is written twice. The first pass compares every arithmetic
signature with zero. It is assembled with sw/boot.s and run on the
reference model (NDRUN, the model's stand-alone runner), and the signatures
that the model computes become the constants of the second pass. The
signatures of the address generators are computed here, from the address
arithmetic of the load-store syllables, and checked against the model's
wherever the model runs that far.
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
MODEL_BUNDLES = 100000  # the program runs about 15,000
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


# ADDRESS GENERATORS
# Generator 2l+g is kind g (0 AGU, 1 checker) sitting in load-store slot l. The
# checker of slot l generates access checked_slot(l) = l-1 mod 3.
LS_SLOTS = 3
GEN_KINDS = ('agu', 'chk')
GEN_FAULT_LSB = 16
TABLE = 0x3fd00  # 64 words, each holding its own address
TABLE_BYTES = 0x100
STORE_AREA = TABLE + TABLE_BYTES  # 64 bytes, cleared before every phase
STORE_BYTES = 0x40
CIRC_BASE = TABLE + 0x40  # circular buffer of the loads
CIRC_BYTES = 0x80
STORE_VALUES = (0x1357_9bdf, 0xeca8_6420)
# two DTCM words whose address bits 16:3 are complements, and two pointer values
# with every bit toggled, for the bits that the table leaves constant
SCATTER = (0x2aaa8, 0x35550)
POINTER_PATTERNS = (0xaaaa_aaaa, 0x5555_5555)
SAVED_M7, SAVED_B7, SAVED_L7 = 'r52', 'r53', 'r54'
LOAD, PTR_VALUE = 40, 42
STORE_LOW, STORE_HIGH, ZERO_LOW, ZERO_HIGH = 44, 45, 46, 47
SIZE_BYTES = {'b': 1, 'h': 2, 'w': 4, 'd': 8}
M32 = 0xffffffff


def ls_name(ls):
    return f'L{ls}'


def chk_slot(ls):
    return (ls + 1) % LS_SLOTS


def checked_slot(ls):
    return (ls - 1) % LS_SLOTS


def gen_phases():
    """(generator, name, access slot, marked generator) for every generator.

    The AGU of slot l is read through access l with the checker of that access
    marked. The checker of slot s is read through access checked_slot(s) with
    that access's AGU marked."""
    phases = []
    for ls in range(LS_SLOTS):
        for kind in range(len(GEN_KINDS)):
            if kind == 0:
                access, marked = ls, 2 * chk_slot(ls) + 1
            else:
                access, marked = checked_slot(ls), 2 * checked_slot(ls)
            phases.append((2 * ls + kind, f'{GEN_KINDS[kind]}_l{ls}', access, marked))
    return phases


def ror31(value):
    return ((value >> 31) | (value << 1)) & M32


def load_assembler():
    sys.path.insert(0, os.path.dirname(ASSEMBLER))
    import ndasm
    return ndasm


class AddressModel:
    """The pointer file, registers and bytes that the generator phases touch,
    with the address arithmetic of the load-store syllables."""

    def __init__(self):
        self.ptr = {kind: [None] * 8 for kind in 'pmbl'}
        self.regs = {0: 0}
        self.mem = {}
        self.sig = None

    def fill(self):
        for addr in range(TABLE, TABLE + TABLE_BYTES, 4):
            self.write(addr, addr, 4)
        for addr in range(STORE_AREA, STORE_AREA + STORE_BYTES):
            self.mem[addr] = 0

    def write(self, addr, value, size):
        for i in range(size):
            self.mem[addr + i] = (value >> (8 * i)) & 0xff

    def read(self, addr, size):
        if any(addr + i not in self.mem for i in range(size)):
            raise ValueError(f'the self-test reads {addr:#x}, which it did not write')
        return sum(self.mem[addr + i] << (8 * i) for i in range(size))

    def address(self, mode):
        """Effective address and updated pointer (None without update) of P7."""
        p, m = self.ptr['p'][7], self.ptr['m'][7]
        kind = mode[0]
        if kind == 'off':
            return (p + mode[1]) & M32, None
        if kind == 'idx':
            return (p + m) & M32, None
        step = mode[1] if kind == 'inc' else m
        updated = (p + step) & M32
        base, length = self.ptr['b'][7], self.ptr['l'][7]
        if mode[-1] == 'circ' and length != 0:
            if updated >= (base + length) & M32:
                updated = (updated - length) & M32
            elif updated < base:
                updated = (updated + length) & M32
        return p, updated


def address_text(mode):
    circ = ' circ' if mode[-1] == 'circ' else ''
    if mode[0] == 'off':
        return f'p7, {mode[1]}'
    if mode[0] == 'inc':
        return f'p7+={mode[1]}{circ}'
    if mode[0] == 'mod':
        return f'p7+=m7{circ}'
    return 'p7+m7'


class Writer:
    def __init__(self, signatures):
        self.lines = []
        self.signatures = signatures
        self.phase_index = 0
        self.model = AddressModel()
        self.ndasm = load_assembler()
        self.gen_signatures = {}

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

    # GENERATOR PHASES
    def ls_bundle(self, *syllables):
        """A bundle that may hold an L2 syllable. While the assembler lacks slot L2,
        every syllable of such a bundle is encoded here and written with .syl."""
        syllables = [s for s in syllables if s]
        if not any(s.startswith('L2:') for s in syllables) or 'L2' in self.ndasm.SLOTS:
            self.bundle(*syllables)
            return
        asm = self.ndasm.Assembler()
        self.out('; { ' + ' | '.join(syllables) + ' }')
        for i, text in enumerate(syllables):
            if text.startswith('L2:'):
                syl = asm.syllable(0, 'L0:' + text[3:])
                syl = (syl & ~(0x7 << 44)) | (0x7 << 44)
            else:
                syl = asm.syllable(0, text)
            if i == len(syllables) - 1:
                syl |= 1 << 47
            self.out(f'.syl {syl:#014x}')

    def fold(self, *regs):
        for reg in regs:
            self.bundle(self.pair(0, 1, f'xor {SIG}, {SIG}, r{reg}', 0))
            self.bundle(self.pair(0, 1, f'ror {SIG}, {SIG}, 31', 0))
            self.model.sig = ror31(self.model.sig ^ self.model.regs[reg])

    def pseti(self, slot, kind, value):
        self.ls_bundle(f'{ls_name(slot)}: pseti {kind}7, {value & M32:#x}')
        self.model.ptr[kind][7] = value & M32

    def pget(self, slot):
        self.ls_bundle(f'{ls_name(slot)}: pget r{PTR_VALUE}, p7')
        self.model.regs[PTR_VALUE] = self.model.ptr['p'][7]
        self.fold(PTR_VALUE)

    def access(self, slot, store, size, reg, mode):
        """One load or store through P7, then the loaded value and the updated pointer
        into the signature."""
        model = self.model
        addr, updated = model.address(mode)
        width = SIZE_BYTES[size[0]]
        if addr % width:
            raise ValueError(f'misaligned self-test access at {addr:#x}')
        name = ('st.' if store else 'ld.') + size
        self.ls_bundle(f'{ls_name(slot)}: {name} r{reg}, {address_text(mode)}')
        if store:
            value = model.regs[reg] | (model.regs[reg + 1] << 32 if width == 8 else 0)
            model.write(addr, value, width)
        else:
            value = model.read(addr, width)
            if width == 8:
                model.regs[reg], model.regs[reg + 1] = value & M32, value >> 32
            elif size in ('b', 'h') and value >> (8 * width - 1):
                model.regs[reg] = (value - (1 << (8 * width))) & M32
            else:
                model.regs[reg] = value
        if updated is not None:
            model.ptr['p'][7] = updated
        if not store:
            self.fold(reg, reg + 1) if width == 8 else self.fold(reg)
        if updated is not None:
            self.pget(slot)

    def gen_init(self):
        """Subroutine: the address table and a cleared store area, through L0 and L1."""
        self.out()
        self.out('; TABLE OF ITS OWN ADDRESSES AND A CLEARED STORE AREA')
        self.out('gen_init:')
        self.constant((0, 1), f'r{STORE_LOW}', TABLE)
        self.bundle(self.pair(0, 1, f'add r{STORE_HIGH}, r{STORE_LOW}, 4', 0),
                    self.pair(2, 3, f'add {COUNT}, r0, {TABLE_BYTES // 8}', 1),
                    f'L0: pseti p7, {TABLE:#x}')
        self.out('loop_gen_init:')
        self.bundle(f'L0: st.w r{STORE_LOW}, p7+=8', f'L1: st.w r{STORE_HIGH}, p7, 4',
                    self.pair(0, 1, f'add r{STORE_LOW}, r{STORE_LOW}, 8', 0),
                    self.pair(2, 3, f'add r{STORE_HIGH}, r{STORE_HIGH}, 8', 1))
        self.helper((0, 1), f'sub {COUNT}, {COUNT}, 1')
        self.bundle(f'B: br.nez {COUNT}, loop_gen_init')
        self.bundle(self.pair(0, 1, f'add r{ZERO_LOW}, r0, 0', 0),
                    self.pair(2, 3, f'add r{ZERO_HIGH}, r0, 0', 1))
        for offset in range(0, STORE_BYTES, 16):
            self.bundle(f'L0: st.d r{ZERO_LOW}, p7, {offset}',
                        f'L1: st.d r{ZERO_LOW}, p7, {offset + 8}')
        self.bundle(f'B: jr {LINK}')

    def gen_phase(self, gen, name, access, marked):
        model = self.model
        other = 0 if access != 0 else 1  # sets P7 and reads the stores back
        gen_kind = GEN_KINDS[gen % 2].upper()
        marked_kind = GEN_KINDS[marked % 2].upper()
        self.out()
        self.out(f'; {gen_kind} OF L{gen // 2} THROUGH ACCESS L{access}, '
                 f'{marked_kind} OF L{marked // 2} MARKED')
        self.bundle(f'B: call {LINK}, gen_init')
        model.fill()
        self.helper((0, 1), f'lui {COUNT}, {1 << (marked + GEN_FAULT_LSB - 16):#x}')
        self.bundle(f'B: csrw faultvec, {COUNT}')
        self.helper((0, 1), f'add {SIG}, r0, {0x5a00 + gen:#x}')
        model.sig = 0x5a00 + gen

        # offset
        self.pseti(other, 'p', TABLE + 0x80)
        self.pseti(other, 'm', 0x28)
        self.pseti(other, 'b', CIRC_BASE)
        self.pseti(other, 'l', CIRC_BYTES)
        for size, offset in (('w', 0), ('w', -0x44), ('d', 0x38), ('h', 0x16), ('bu', -0x7d),
                             ('b', 0x7f), ('hu', -0x72)):
            self.access(access, False, size, LOAD, ('off', offset))

        # post-increment and post-modify, linear
        for size, step in (('w', 8), ('d', -0x28), ('h', 0x32), ('b', -0x11)):
            self.access(access, False, size, LOAD, ('inc', step, 'linear'))
        self.access(access, False, 'bu', LOAD, ('mod', 'linear'))
        self.pseti(other, 'p', TABLE + 0xa8)
        self.access(access, False, 'w', LOAD, ('mod', 'linear'))
        self.pseti(other, 'm', -0x48)
        self.access(access, False, 'd', LOAD, ('mod', 'linear'))

        # indexed
        self.access(access, False, 'w', LOAD, ('idx',))
        self.pseti(other, 'm', 0x74)
        self.access(access, False, 'w', LOAD, ('idx',))
        self.access(access, False, 'hu', LOAD, ('idx',))

        # circular, wrapping up and down
        self.pseti(other, 'p', CIRC_BASE + CIRC_BYTES - 8)
        self.access(access, False, 'w', LOAD, ('inc', 0x10, 'circ'))
        self.access(access, False, 'd', LOAD, ('inc', -0x10, 'circ'))
        self.access(access, False, 'w', LOAD, ('inc', 4, 'circ'))
        self.pseti(other, 'm', 0x44)
        self.access(access, False, 'w', LOAD, ('mod', 'circ'))
        self.pseti(other, 'm', -0x7c)
        self.access(access, False, 'w', LOAD, ('mod', 'circ'))

        # updated pointers with every bit toggled
        for offset, pattern in zip((0x10, 0x14), POINTER_PATTERNS):
            self.pseti(other, 'p', TABLE + offset)
            self.pseti(other, 'm', pattern - TABLE - offset)
            self.access(access, False, 'w', LOAD, ('mod', 'linear'))

        # stores, every mode
        for reg, value in zip((STORE_LOW, STORE_HIGH), STORE_VALUES):
            self.constant((0, 1), f'r{reg}', value + gen)
            model.regs[reg] = value + gen
        self.pseti(other, 'p', STORE_AREA)
        self.pseti(other, 'm', 4)
        self.access(access, True, 'w', STORE_LOW, ('off', 0x0c))
        self.access(access, True, 'h', STORE_HIGH, ('off', 0x12))
        self.access(access, True, 'b', STORE_LOW, ('off', 0x1d))
        self.access(access, True, 'd', STORE_LOW, ('inc', 0x18, 'linear'))
        self.access(access, True, 'w', STORE_HIGH, ('mod', 'linear'))
        self.access(access, True, 'b', STORE_HIGH, ('idx',))
        self.pseti(other, 'b', STORE_AREA)
        self.pseti(other, 'l', STORE_BYTES)
        self.access(access, True, 'w', STORE_LOW, ('inc', 0x28, 'circ'))
        self.access(access, True, 'h', STORE_HIGH, ('inc', -0x0a, 'circ'))
        self.access(access, True, 'h', STORE_LOW, ('off', 0))
        self.pseti(other, 'm', -0x3e)
        self.access(access, True, 'b', STORE_HIGH, ('mod', 'circ'))
        self.pseti(other, 'l', 0)
        for reg, addr in zip((STORE_LOW, STORE_HIGH), SCATTER):
            self.pseti(other, 'p', addr // 2)
            self.pseti(other, 'm', addr - addr // 2)
            self.access(access, True, 'w', reg, ('idx',))
        self.bundle('B: csrw faultvec, r0')

        # the stores through the other slot, with nothing marked
        self.pseti(other, 'p', STORE_AREA)
        for offset in range(0, STORE_BYTES, 8):
            self.access(other, False, 'd', LOAD, ('off', offset))
        for addr in SCATTER:
            self.pseti(other, 'p', addr)
            self.access(other, False, 'w', LOAD, ('off', 0))

        # compare with the signature of this computation
        self.constant((0, 1), SCRATCH, model.sig)
        self.out(f'gencheck_{name}:')
        self.helper((0, 1), f'cmpeq {SCRATCH}, {SIG}, {SCRATCH}')
        self.helper((0, 1), f'sub {SCRATCH}, {SCRATCH}, 1')
        self.helper((0, 1), f'and {SCRATCH}, {SCRATCH}, {1 << gen:#x}')
        self.helper((0, 1), f'sll {SCRATCH}, {SCRATCH}, {GEN_FAULT_LSB}')
        self.helper((0, 1), f'or {FAILS}, {FAILS}, {SCRATCH}')
        self.gen_signatures[name] = model.sig

    def program(self):
        self.out('; Boot self-test of the arithmetic operators and the address generators, described')
        self.out('; in the Boot self-test note.')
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
        self.out('; ADDRESS GENERATORS')
        self.bundle(f'L0: pget {SAVED_M7}, m7', f'L1: pget {SAVED_B7}, b7')
        self.bundle(f'L0: pget {SAVED_L7}, l7')
        for phase in gen_phases():
            self.gen_phase(*phase)
        self.bundle(f'L0: pset m7, {SAVED_M7}', f'L1: pset b7, {SAVED_B7}')
        self.bundle(f'L0: pset l7, {SAVED_L7}')
        self.bundle('B: br gen_done')
        self.gen_init()
        self.out('gen_done:')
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
            if name.startswith('check_') or name.startswith('gencheck_'):
                checks[int(addr, 16)] = name
    # A model that does not know every syllable of the program traps and starts
    # again from the reset entry, so the run is bounded and a check counts once.
    run = subprocess.run([ndrun, image, '-t', '-n', str(MODEL_BUNDLES)], capture_output=True,
                         text=True)
    if run.returncode not in (0, 1):
        sys.exit(f'gen_selftest: the model failed: {run.stderr.strip()}')
    if run.returncode == 1:
        print('gen_selftest: the program did not halt on the model')
    signature = None
    found = {}
    for line in run.stdout.splitlines():
        fields = line.split()
        if not re.fullmatch(r'[0-9a-f]{8}', fields[0]):
            continue
        pc = int(fields[0], 16)
        if pc in checks and checks[pc] not in found:
            found[checks[pc]] = signature
        for field in fields[1:]:
            m = re.fullmatch(rf'{SIG}=([0-9a-f]{{8}})@\d', field)
            if m:
                signature = int(m.group(1), 16)
    missing = [name for name in checks.values()
               if name.startswith('check_') and found.get(name) is None]
    if missing:
        sys.exit(f'gen_selftest: no signature at {", ".join(missing)}')
    arith = {name[len('check_'):]: value for name, value in found.items()
             if name.startswith('check_')}
    gen = {name[len('gencheck_'):]: value for name, value in found.items()
           if name.startswith('gencheck_')}
    return arith, gen


def main():
    parser = argparse.ArgumentParser(description='write the boot self-test program')
    parser.add_argument('ndrun', help="the reference model's stand-alone runner")
    parser.add_argument('-o', '--output', default=os.path.join(HERE, 'selftest.s'))
    parser.add_argument('--work', default=os.path.join(ROOT, 'build', 'sw', 'gen'))
    args = parser.parse_args()

    first = Writer({}).program()
    signatures, _ = model_signatures(first, args.ndrun, args.work)
    writer = Writer(signatures)
    final = writer.program()
    again, model_gen = model_signatures(final, args.ndrun, args.work)
    if again != signatures:
        sys.exit('gen_selftest: the signatures moved between the two passes')
    for name, value in writer.gen_signatures.items():
        if name not in model_gen or model_gen[name] is None:
            print(f'gen_selftest: the model did not reach the check of {name}')
        elif model_gen[name] != value:
            sys.exit(f'gen_selftest: signature of {name} is {value:08x} here and '
                     f'{model_gen[name]:08x} on the model')
    with open(args.output, 'w') as f:
        f.write(final)
    for name in sorted(signatures):
        print(f'{name} {signatures[name]:08x}')
    for name in sorted(writer.gen_signatures):
        print(f'{name} {writer.gen_signatures[name]:08x}')


if __name__ == '__main__':
    main()
