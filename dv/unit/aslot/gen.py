#!/usr/bin/env python3
import argparse
import os
import random
import sys

from arith_ref import OPS, TWO_PASS, UNS1, UNS2, NEG, ZERO, Q31, Ref, mask

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), '..', 'fma'))
from fp_ref import OPS as FP_OPS, BINARY32, Format, exact_reference, softfloat_reference, softfloat_setup  # noqa: E402

ILLEGAL = [0x00, 0x1f, 0x2b, 0x2f, 0x3d, 0x3f]
FP_STAGE = 5


def operand(rng, x):
    h = x // 2
    both = (1 << (h - 1)) | (1 << (x - 1))
    edges = [0, 1, mask(x), 1 << (x - 1), mask(x - 1), 1 << h, mask(h), 1 << (h - 1),
             both, both ^ mask(x), mask(h - 1) | (1 << (x - 1))]
    pick = rng.random()
    if pick < 0.5:
        return rng.getrandbits(x)
    if pick < 0.7:
        return rng.randint(-16, 16) & mask(x)
    if pick < 0.85:
        return rng.choice(edges)
    return (rng.choice(edges) + rng.randint(-2, 2)) & mask(x)


def accumulator(rng, aw):
    pick = rng.random()
    if pick < 0.5:
        return rng.getrandbits(aw)
    if pick < 0.75:
        top = 1 << (aw - 1)
        return (rng.choice([top, top - 1, -top, 1 - top]) + rng.randint(-(1 << (aw // 2)), 1 << (aw // 2))) & mask(aw)
    return rng.randint(-(1 << (aw - 7)), 1 << (aw - 7)) & mask(aw)


def corners(x):
    """(name, s1, s2, acc, ctl, amount) cases named in the test plan."""
    h, aw = x // 2, x + 8
    hmin, wmin = 1 << (h - 1), 1 << (x - 1)
    both = hmin | (hmin << h)
    out = []
    for name in ['MUL2Q', 'CMULQ', 'MUL', 'MAC', 'MAC2S', 'CMACR', 'CMACI']:
        out += [(name, both, both, 0, 0, 0), (name, both, both, 1 << (aw - 2), 0, 0)]
    for ctl in [0, Q31, Q31 | ZERO, Q31 | NEG]:
        out += [('MUL32', wmin, wmin, 0, ctl, 0), ('MAC32', wmin, wmin, 1 << (aw - 2), ctl, 0)]
    for lo in [hmin, mask(h)]:
        for s1, s2 in [(lo, 1), (1, lo), (lo, lo), (lo | (5 << h), lo | (mask(h) << h)),
                       (lo | (mask(h) << h), lo)]:
            for ctl in range(4):
                for name in ['MUL32', 'MAC32']:
                    out.append((name, s1, s2, 0, ctl | ZERO, 0))
                    out.append((name, s1, s2, 0, ctl | Q31 | ZERO, 0))
    # Q15 rounding ties, positive and negative
    for name in ['MUL2Q', 'CMULQ']:
        for s1 in [1, mask(h), 3, mask(h) - 2]:
            out.append((name, s1 | (s1 << h), 1 << (h - 2) | (1 << (x - 2)), 0, 0, 0))
    # EXTR ties for both rounding modes and every saturation mode
    for n in [1, 2, h - 1, h, x - 1, x, aw - 1, aw, aw + 1, 63]:
        for base in [0, 1, 2, 3, -1, -2, -3, 5 << h]:
            acc = ((base << n) + (1 << (n - 1))) & mask(aw) if n < aw else (1 << (aw - 1))
            for ctl in [1, 2, 1 | 4, 2 | 4, 1 | 8, 2 | 8, 3]:
                out.append(('EXTR', 0, 0, acc, ctl, n))
    for acc in [1 << (aw - 1), mask(aw - 1), mask(aw)]:
        for n in [0, h - 1, x - 1]:
            for ctl in range(12):
                out.append(('EXTR', 0, 0, acc, ctl, n))
    # saturation edges of the accumulator
    top = 1 << (aw - 1)
    for acc in [top - 1, top, top - 2, (top + 1)]:
        out += [('MAC', 1, 1, acc, 0, 0), ('MAC', 1, 1, acc, NEG, 0), ('ACCW', 1, 0, acc, 0, 0),
                ('ACCW', mask(x), 0, acc, 0, 0), ('ACCW', mask(x), 0, acc, UNS1, 0)]
    # shift amounts
    for k in [0, h - 1, h, x - 1]:
        for name in ['SLL', 'SRL', 'SRA', 'ROR', 'SLLS', 'SLL2', 'SRL2', 'SRA2', 'SLLS2']:
            for s1 in [1, wmin, mask(x), 3 << (h - 2), both]:
                out.append((name, s1, k, 0, 0, 0))
    for name in ['ADDS', 'SUBS', 'ADDS2', 'SUBS2']:
        for s1, s2 in [(mask(x - 1), 1), (wmin, 1), (wmin, mask(x)), (both, both), (both ^ mask(x), 1)]:
            out.append((name, s1, s2, 0, 0, 0))
    return out


def write_vectors(path, xlen, seed, count):
    rng = random.Random(seed)
    ref = Ref(xlen)
    x, aw = ref.x, ref.a
    cases = [(n, s1, s2, rng.getrandbits(x) if rng.random() < 0.5 else 0, acc, ctl, k)
             for n, s1, s2, acc, ctl, k in corners(x)]
    for name in OPS:
        for _ in range(count):
            cases.append((name, operand(rng, x), operand(rng, x),
                          operand(rng, x) if rng.random() < 0.5 else 0,
                          accumulator(rng, aw), rng.getrandbits(6), rng.randint(0, 63)))
    rng.shuffle(cases)

    # the interlock never issues a MAC-class syllable right behind a two-pass one
    lines = []
    previous_two_pass = False
    for name, s1, s2, s3, acc, ctl, k in cases:
        if previous_two_pass and OPS[name] >= 0x30:
            lines.append(emit(ref, 'XOR', rng.getrandbits(x), rng.getrandbits(x), 0, 0, 0, 0))
        lines.append(emit(ref, name, s1, s2, s3, acc, ctl, k))
        previous_two_pass = name in TWO_PASS
    lines += fma_lines(rng, xlen, count)
    for opcode in ILLEGAL:
        lines.append(f'{opcode:x} 0 0 0 1 2 3 4 0 0')
    with open(path, 'w') as handle:
        handle.write('\n'.join(lines) + '\n')
    print(f'{len(lines)} vectors written to {path}')


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('outdir')
    parser.add_argument('--seed', type=int, default=1)
    parser.add_argument('--count', type=int, default=200, help='random vectors per opcode')
    args = parser.parse_args()
    os.makedirs(args.outdir, exist_ok=True)
    softfloat_setup()
    for xlen in (32, 8):
        write_vectors(os.path.join(args.outdir, f'vec{xlen}.txt'), xlen, args.seed + xlen, args.count)


def fma_lines(rng, xlen, count):
    """FMA syllables with random operands and rounding modes; the FMA unit test covers the
    arithmetic, these check the slot's C register, flags and ready bits."""
    fmt = BINARY32 if xlen == 32 else Format(4, 3)
    lines = []
    for name, opcode in FP_OPS.items():
        for _ in range(count):
            a, b, c = (rng.getrandbits(xlen) for _ in range(3))
            mode = rng.randint(0, 3)
            ctl = mode | (rng.getrandbits(3) << 3)
            if xlen == 32:
                result, flags = softfloat_reference(name, a, b, c, mode)
            else:
                result, flags = exact_reference(fmt, name, a, b, c, mode)
            acc = rng.getrandbits(xlen + 8)
            lines.append(f'{opcode:x} {ctl:x} 0 {FP_STAGE:x} {a:x} {b:x} {c:x} {acc:x} {result:x} {flags:x}')
    return lines


def emit(ref, name, s1, s2, s3, acc, ctl, k):
    result, flags = ref.run(name, s1, s2, s3, acc, ctl, k)
    stage = ref.latency_stage(name)
    return f'{OPS[name]:x} {ctl:x} {k:x} {stage:x} {s1:x} {s2:x} {s3:x} {acc:x} {result:x} {flags:x}'


if __name__ == '__main__':
    main()
