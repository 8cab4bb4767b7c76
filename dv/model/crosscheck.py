#!/usr/bin/env python3
"""Random cross-check of the model's arithmetic against the rules of the
arithmetic note, written again here in Python.

Usage: crosscheck.py NDRUN [--seed N] [--vectors N] [--work DIR]
"""

import argparse
import os
import random
import subprocess
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), '..', 'scripts'))
import ndasm  # noqa: E402

M32 = (1 << 32) - 1
M40 = (1 << 40) - 1


# RULES
def sx(v, w):
    v &= (1 << w) - 1
    return v - (1 << w) if v >> (w - 1) else v


def sat(x, w):
    hi, lo = (1 << (w - 1)) - 1, -(1 << (w - 1))
    return (min(max(x, lo), hi), x > hi or x < lo)


def lanes(v):
    return [v & 0xffff, (v >> 16) & 0xffff]


def pack(lo, hi):
    return (lo & 0xffff) | ((hi & 0xffff) << 16)


def alu(op, s1, s2, s3):
    a, b = sx(s1, 32), sx(s2, 32)
    simple = {
        'add': (s1 + s2) & M32, 'sub': (s1 - s2) & M32, 'and': s1 & s2, 'or': s1 | s2,
        'xor': s1 ^ s2, 'andn': s1 & ~s2 & M32, 'cmpeq': int(s1 == s2), 'cmplt': int(a < b),
        'cmpltu': int(s1 < s2), 'min': min(a, b) & M32, 'max': max(a, b) & M32,
        'minu': min(s1, s2), 'maxu': max(s1, s2), 'abs': abs(a) & M32,
        'sel': s1 if s3 else s2, 'lui': (s2 & 0xffff) << 16,
    }
    if op in simple:
        return simple[op], False
    if op in ('adds', 'subs'):
        r, f = sat(a + b if op == 'adds' else a - b, 32)
        return r & M32, f
    if op == 'abss':
        r, f = sat(abs(a), 32)
        return r & M32, f
    flag = False
    out = []
    for u, v in zip(lanes(s1), lanes(s2)):
        if op == 'add2':
            out.append(u + v)
        elif op == 'sub2':
            out.append(u - v)
        else:
            r, f = sat(sx(u, 16) + sx(v, 16) if op == 'adds2' else sx(u, 16) - sx(v, 16), 16)
            out.append(r)
            flag |= f
    return pack(*out), flag


def shf(op, s1, s2):
    n, m = s2 & 31, s2 & 15
    a = sx(s1, 32)
    if op == 'sll':
        return (s1 << n) & M32, False
    if op == 'srl':
        return s1 >> n, False
    if op == 'sra':
        return (a >> n) & M32, False
    if op == 'ror':
        return ((s1 >> n) | (s1 << (32 - n))) & M32, False
    if op == 'slls':
        r, f = sat(a << n, 32)
        return r & M32, f
    if op == 'cls':
        bits = [(s1 >> i) & 1 for i in range(30, -1, -1)]
        count = 0
        for bit in bits:
            if bit != s1 >> 31:
                break
            count += 1
        return count, False
    if op == 'clz':
        return 32 - s1.bit_length(), False
    flag = False
    out = []
    for u in lanes(s1):
        if op == 'sll2':
            out.append(u << m)
        elif op == 'srl2':
            out.append(u >> m)
        elif op == 'sra2':
            out.append(sx(u, 16) >> m)
        else:
            r, f = sat(sx(u, 16) << m, 16)
            out.append(r)
            flag |= f
    return pack(*out), flag


def mac(op, ctl, s1, s2, acc, amount):
    e1 = (lambda v: v & 0xffff) if ctl & 1 else (lambda v: sx(v, 16))
    e2 = (lambda v: v & 0xffff) if ctl & 2 else (lambda v: sx(v, 16))
    l1, h1 = e1(s1), e1(s1 >> 16)
    l2, h2 = e2(s2), e2(s2 >> 16)
    big1 = s1 if ctl & 1 else sx(s1, 32)
    big2 = s2 if ctl & 2 else sx(s2, 32)
    product = big1 * big2
    q31 = (product + (1 << 30)) >> 31

    def q15(x):
        return sat((x + (1 << 14)) >> 15, 16)

    def accumulate(term):
        base = 0 if ctl & 8 else sx(acc, 40)
        r, f = sat(base - term if ctl & 4 else base + term, 40)
        return r & M40, f

    if op == 'mul':
        return (l1 * l2) & M32, False
    if op == 'mul2q':
        (lo, f1), (hi, f2) = q15(l1 * l2), q15(h1 * h2)
        return pack(lo, hi), f1 or f2
    if op == 'cmulq':
        (lo, f1), (hi, f2) = q15(l1 * l2 - h1 * h2), q15(l1 * h2 + h1 * l2)
        return pack(lo, hi), f1 or f2
    if op == 'mul32':
        if ctl & 16:
            r, f = sat(q31, 32)
            return r & M32, f
        return product & M32, False
    terms = {'mac': l1 * l2, 'mac2s': l1 * l2 + h1 * h2, 'cmacr': l1 * l2 - h1 * h2,
             'cmaci': l1 * h2 + h1 * l2, 'mac32': q31 if ctl & 16 else product, 'accw': big1}
    if op in terms:
        return accumulate(terms[op])
    if op == 'accr':
        return acc & M32, False
    if op == 'accrh':
        return sx(acc >> 32, 8) & M32, False
    v = sx(acc, 40)
    rounding, mode = ctl & 3, (ctl >> 2) & 3
    if rounding == 1 and amount:
        r = (v + (1 << (amount - 1))) >> amount
    elif rounding == 2 and amount:
        q, rem = v >> amount, v - ((v >> amount) << amount)
        half = 1 << (amount - 1)
        r = q + 1 if rem > half or (rem == half and q & 1) else q
    else:
        r = v >> amount
    if mode == 1:
        r, f = sat(r, 32)
        return r & M32, f
    if mode == 2:
        r, f = sat(r, 16)
        return r & M32, f
    return r & M32, False


ALU = ['add', 'sub', 'adds', 'subs', 'and', 'or', 'xor', 'andn', 'cmpeq', 'cmplt', 'cmpltu',
       'min', 'max', 'minu', 'maxu', 'abs', 'abss', 'sel', 'add2', 'sub2', 'adds2', 'subs2']
SHF = ['sll', 'srl', 'sra', 'ror', 'slls', 'sll2', 'srl2', 'sra2', 'slls2', 'cls', 'clz']
MAC = ['mul', 'mul2q', 'cmulq', 'mac', 'mac2s', 'cmacr', 'cmaci', 'mac32', 'mul32', 'accw',
       'accr', 'accrh', 'extr']
ACC_DST = {'mac', 'mac2s', 'cmacr', 'cmaci', 'mac32', 'accw'}
CORNERS = [0, 1, M32, 0x7fffffff, 0x80000000, 0x8000, 0x7fff, 0xffff, 0x10000, 0x80008000,
           0x7fff7fff, 0x00018000]


def operand(rng):
    if rng.random() < 0.3:
        return rng.choice(CORNERS)
    return rng.getrandbits(32)


# PROGRAM
def build(rng, count):
    lines = ['.equ TABLE, 0x30000', '.equ OUT, 0x21000',
             '  L0: pseti p0, TABLE | L1: pseti p7, OUT',
             '{ A0: lui r6, 1 o0>A1 | A1: lui r6, 1 d0>A0 }']
    table, vectors = [], []
    for _ in range(count):
        op = rng.choice(ALU + SHF + MAC + MAC)
        s1, s2, s3 = operand(rng), operand(rng), rng.choice([0, 0, 1, operand(rng)])
        acc = rng.choice([0, M40, 1 << 39, (1 << 39) - 1, rng.getrandbits(40)])
        ctl, imm, amount = 0, None, 0
        if op in ALU + SHF and op not in ('sel',) and rng.random() < 0.2:
            imm = rng.randrange(-(1 << 17), 1 << 17)
            s2 = imm & M32
            s3 = 0
        if op in MAC:
            ctl = rng.getrandbits(5)
        if op == 'extr':
            amount = rng.choice([0, 1, 14, 15, 16, 30, 31, 39, 40, 41, 63, rng.randrange(64)])
            ctl = rng.getrandbits(4)
        guard = sx(acc >> 32, 8)
        table.append((s1, s2, acc & M32, (guard << 16) & M32, s3, 0))
        vectors.append((op, s1, s2, s3, acc, ctl, imm, amount))

    for op, s1, s2, s3, acc, ctl, imm, amount in vectors:
        lines.append('  L0: ld.d r2, p0+=24 | L1: ld.d r4, p0, 8')
        lines.append('  L0: ld.d r8, p0, -8')
        lines.append('{ A0: accw a0, r4 zero uns1 o1>A1 | A1: accw a0, r4 zero uns1 d1>A0 }')
        lines.append('{ A2: mac32 a0, r5, r6 o2>A3 | A3: mac32 a0, r5, r6 d2>A2 | B: csrw flags, r0 }')
        if op in ACC_DST:
            operands = 'a0, r2' if op == 'accw' else 'a0, r2, r3'
        elif op in ('accr', 'accrh'):
            operands = 'r10, a0'
        elif op == 'extr':
            operands = f'r10, a0, {amount}'
        elif op in ('abs', 'abss', 'cls', 'clz'):
            operands = 'r10, r2'
        elif op == 'sel':
            operands = 'r10, r2, r3, r8'
        elif imm is not None:
            operands = f'r10, r2, {imm}'
        else:
            operands = 'r10, r2, r3'
        suffix = f' ctl={ctl}' if op in MAC else ''
        lines.append(f'{{ A1: {op} {operands}{suffix} o3>A2 | A2: {op} {operands}{suffix} d3>A1 }}')
        if op in ACC_DST:
            lines.append('{ A0: accr r10, a0 o4>A3 | A3: accr r10, a0 d4>A0 '
                         '| A1: accrh r11, a0 o5>A2 | A2: accrh r11, a0 d5>A1 }')
        lines.append('  B: csrr r12, flags')
        lines.append('  L0: st.d r10, p7+=16 | L1: st.d r12, p7, 8')
    lines.append('  B: halt')
    lines.append('.org TABLE')
    for row in table:
        lines.append('.word ' + ', '.join(f'0x{v:08x}' for v in row))
    return '\n'.join(lines) + '\n', vectors


def expected(vector):
    op, s1, s2, s3, acc, ctl, imm, amount = vector
    if op in ALU:
        value, flag = alu(op, s1, s2, s3)
    elif op in SHF:
        value, flag = shf(op, s1, s2)
    else:
        value, flag = mac(op, ctl, s1, s2, acc, amount)
    if op in ACC_DST:
        return value & M32, sx(value >> 32, 8) & M32, int(flag)
    return value, None, int(flag)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('ndrun')
    parser.add_argument('--seed', type=int, default=1)
    parser.add_argument('--vectors', type=int, default=500)
    parser.add_argument('--work', default='.')
    args = parser.parse_args()

    rng = random.Random(args.seed)
    source, vectors = build(rng, args.vectors)
    asm = ndasm.Assembler()
    asm.run(source)
    image = os.path.join(args.work, 'crosscheck.hex')
    dump = os.path.join(args.work, 'crosscheck.dump')
    with open(image, 'w') as f:
        f.writelines(f'{a:08x} {d:016x}\n' for a, d in asm.words())
    run = subprocess.run([args.ndrun, image, '-o', dump, '-r', '0x21000',
                          str(16 * len(vectors))], capture_output=True, text=True)
    if run.returncode != 0:
        sys.exit(f'model run failed: {run.stdout.strip()} {run.stderr.strip()}')

    words = [int(line.split()[1], 16) for line in open(dump)]
    failed = 0
    for i, vector in enumerate(vectors):
        lo, hi = words[2 * i], words[2 * i + 1]
        seen = (lo & M32, lo >> 32, hi & 1)
        want = expected(vector)
        if seen[0] != want[0] or seen[2] != want[2] or (want[1] is not None and seen[1] != want[1]):
            failed += 1
            if failed <= 10:
                print(f'FAIL {vector}: expected {want}, model {seen}')
    print(f'{len(vectors) - failed} passed, {failed} failed')
    sys.exit(1 if failed else 0)


if __name__ == '__main__':
    main()
