#!/usr/bin/env python3
"""Writes the nd_fma unit vectors: binary32 from SoftFloat, the proof build's 1-4-3 format
from exact rational arithmetic. SoftFloat is set to detect tininess after rounding, and the
setting is read back before any vector is made."""
import argparse
import os
import random

import softfloatpy as sf

from fp_ref import (BINARY32, FUSED, MODES, OPS, Format, exact_reference, softfloat_reference,
                    softfloat_setup)

SMALL = Format(4, 3)
OP_WEIGHTS = [('FMADD', 25), ('FMSUB', 12), ('FNMSUB', 12), ('FNMADD', 12), ('FADD', 13),
              ('FSUB', 10), ('FMUL', 16)]

SPECIALS32 = [0x00000000, 0x80000000, 0x00000001, 0x80000001, 0x007fffff, 0x00400000,
              0x00800000, 0x80800000, 0x3f800000, 0xbf800000, 0x3f800001, 0x1f800000,
              0x5f800000, 0x7f7fffff, 0xff7fffff, 0x7f800000, 0xff800000, 0x7fc00000,
              0x7f800001, 0xffa00000]


def pack(fmt, bits_sign, exp, sig):
    return (bits_sign << (fmt.width - 1)) | (exp << fmt.frac_w) | sig


def power(fmt, exp, sign):
    """Encoding of plus or minus 2^exp, subnormal below the normal range."""
    if exp < fmt.emin:
        return pack(fmt, sign, 0, 1 << (exp - fmt.emin + fmt.frac_w))
    return pack(fmt, sign, exp + fmt.bias, 0)


def significand(rng, fmt):
    pick = rng.random()
    if pick < 0.55:
        return rng.getrandbits(fmt.frac_w)
    if pick < 0.7:
        return (1 << fmt.frac_w) - 1 - rng.getrandbits(2)
    if pick < 0.85:
        return rng.getrandbits(2)
    # few significant bits, so that products are often exact
    return rng.getrandbits(6) << (fmt.frac_w - 6)


def number(rng, fmt, exp):
    """A finite number with unbiased exponent exp, subnormal below the normal range."""
    sign = rng.getrandbits(1)
    biased = exp + fmt.bias
    if biased <= 0:
        return pack(fmt, sign, 0, rng.getrandbits(fmt.frac_w) | 1)
    biased = min(biased, fmt.exp_ones - 1)
    return pack(fmt, sign, biased, significand(rng, fmt))


def f32_mul_rne(a, b):
    sf.set_rounding_mode(sf.RoundingMode.NEAR_EVEN)
    r = sf.f32_mul(sf.Float32.from_bytes(a.to_bytes(4, 'big')),
                   sf.Float32.from_bytes(b.to_bytes(4, 'big')))
    return int.from_bytes(r.to_bytes(), 'big')


def random_triple(rng):
    """A binary32 triple, weighted toward cancellation and the range boundaries."""
    fmt = BINARY32
    pick = rng.random()
    if pick < 0.08:
        return rng.getrandbits(32), rng.getrandbits(32), rng.getrandbits(32)
    if pick < 0.13:
        choose = [rng.choice(SPECIALS32) if rng.random() < 0.5 else rng.getrandbits(32)
                  for _ in range(3)]
        return tuple(choose)
    if pick < 0.38:
        # product and addend of about the same size, often cancelling
        ea = rng.randint(-60, 60)
        eb = rng.randint(-60, 60)
        a, b = number(rng, fmt, ea), number(rng, fmt, eb)
        product = f32_mul_rne(a, b)
        if fmt.is_inf(product) or fmt.is_nan(product):
            return a, b, number(rng, fmt, ea + eb)
        c = product ^ fmt.sign_bit
        if rng.random() < 0.6:
            c = (c + rng.randint(-3, 3)) & 0xffffffff
        if rng.random() < 0.2:
            c = number(rng, fmt, ea + eb + rng.randint(-3, 3))
        return a, b, c
    if pick < 0.58:
        # results near the subnormal range
        ep = rng.randint(-180, -100)
        ea = rng.randint(-126, 0)
        a, b = number(rng, fmt, ea), number(rng, fmt, ep - ea)
        kind = rng.random()
        if kind < 0.3:
            c = rng.choice([0, fmt.sign_bit])
        elif kind < 0.7:
            c = number(rng, fmt, rng.randint(-149, -120))
        else:
            c = f32_mul_rne(a, b) ^ fmt.sign_bit
            c = (c + rng.randint(-2, 2)) & 0xffffffff
        return a, b, c
    if pick < 0.72:
        # results near the overflow threshold
        ep = rng.randint(120, 130)
        ea = rng.randint(0, 127)
        a, b = number(rng, fmt, ea), number(rng, fmt, ep - ea)
        c = number(rng, fmt, rng.randint(90, 127)) if rng.random() < 0.7 else rng.choice([0, fmt.sign_bit])
        return a, b, c
    if pick < 0.82:
        # subnormal operands
        ops = [number(rng, fmt, rng.randint(-160, 127)) for _ in range(3)]
        for k in range(3):
            if rng.random() < 0.5:
                ops[k] = pack(fmt, rng.getrandbits(1), 0, rng.getrandbits(23))
        return tuple(ops)
    # anywhere in the finite range
    return tuple(number(rng, fmt, rng.randint(-150, 127)) for _ in range(3))


def operands_for(name, triple):
    """s1, s2, s3 of an opcode from a triple; a two-operand add takes the product and the addend."""
    a, b, c = triple
    if name in ('FADD', 'FSUB'):
        product = f32_mul_rne(a, b)
        return product, c, a
    return a, b, c


def directed32(rng, mode):
    fmt = BINARY32
    cases = []
    # every triple of the special values
    for a in SPECIALS32:
        for b in SPECIALS32:
            for c in SPECIALS32:
                cases.append((rng.choice(FUSED), a, b, c))
            for name in ('FADD', 'FSUB', 'FMUL'):
                cases.append((name, a, b, rng.choice(SPECIALS32)))
    # exact cancellation
    for _ in range(300):
        a = number(rng, fmt, rng.randint(-70, 60)) & ~0xfff
        b = number(rng, fmt, rng.randint(-70, 60)) & ~0xfff
        p = f32_mul_rne(a, b)
        cases.append((rng.choice(['FMADD', 'FNMADD']), a, b, p ^ fmt.sign_bit))
        cases.append((rng.choice(['FMSUB', 'FNMSUB']), a, b, p))
        cases.append(('FSUB', a, a, 0))
        cases.append(('FADD', a, a ^ fmt.sign_bit, 0))
    # ties and near ties: r plus or minus half an ulp, normal and subnormal r
    for _ in range(400):
        r = number(rng, fmt, rng.randint(-149, 120))
        half_exp = max((r >> 23) & 0xff, 1) - 127 - 24
        k = rng.randint(max(-20, half_exp - 127), min(20, half_exp + 149))
        nudge = 0 if rng.random() < 0.7 else rng.choice([1, 2, 0x7fffff])
        a = power(fmt, half_exp - k, rng.getrandbits(1)) + nudge
        b = power(fmt, k, rng.getrandbits(1))
        cases.append((rng.choice(FUSED), a, b, r))
        if half_exp >= -149:
            half = power(fmt, half_exp, rng.getrandbits(1)) + nudge
            cases.append((rng.choice(['FADD', 'FSUB']), r, half, 0))
    # the smallest normal, reached by rounding a tiny sum from below or above
    edges = [0x007fffff, 0x00800000, 0x00800001, 0x007ffffe, 0x00ffffff, 0x01000000]
    for _ in range(400):
        c = rng.choice(edges) | (fmt.sign_bit if rng.random() < 0.5 else 0)
        ep = rng.randint(-175, -148)
        ea = rng.randint(-100, -40)
        a, b = number(rng, fmt, ea), number(rng, fmt, ep - ea)
        cases.append((rng.choice(FUSED), a, b, c))
        cases.append((rng.choice(['FADD', 'FSUB']), c, number(rng, fmt, rng.randint(-152, -148)), 0))
    # products that round to the smallest normal or stay subnormal
    for _ in range(200):
        a = number(rng, fmt, rng.randint(-70, -56)) | 0x007ff000
        b = number(rng, fmt, -126 - ((a >> 23) & 0xff) + 127 + rng.randint(-1, 0)) | 0x007ff000
        cases.append(('FMUL', a, b, 0))
    # the overflow threshold: the largest finite plus about half an ulp
    tops = [0x7f7fffff, 0x7f7ffffe, 0x7f000000, 0x7effffff]
    for _ in range(300):
        c = rng.choice(tops) | (fmt.sign_bit if rng.random() < 0.5 else 0)
        ep = rng.randint(100, 106)
        ea = rng.randint(40, 60)
        a, b = number(rng, fmt, ea), number(rng, fmt, ep - ea)
        cases.append((rng.choice(FUSED), a, b, c))
        cases.append((rng.choice(['FADD', 'FSUB']), c, number(rng, fmt, rng.randint(100, 106)), 0))
        a = number(rng, fmt, rng.randint(60, 68))
        b = number(rng, fmt, 127 - ((a >> 23) & 0xff) + 127 + rng.randint(-1, 1))
        cases.append(('FMUL', a, b, 0))
    return cases


def write(path, lines):
    with open(path, 'w') as handle:
        handle.write('\n'.join(lines) + '\n')
    with open(path + '.count', 'w') as handle:
        handle.write(f'{len(lines)}\n')


def line(fmt, name, mode, a, b, c, result, flags):
    digits = fmt.width // 4
    return f'{OPS[name]:02x}{mode:02x}{a:0{digits}x}{b:0{digits}x}{c:0{digits}x}{result:0{digits}x}{flags:02x}'


def weighted_op(rng):
    names, weights = zip(*OP_WEIGHTS)
    return rng.choices(names, weights)[0]


def vectors32(rng, count, check_every):
    """Directed and random binary32 vectors; every check_every-th is also checked against the
    exact reference, which the small format relies on."""
    lines = []
    per_mode = {}
    checked = 0
    for mode in MODES:
        cases = directed32(rng, mode)
        for _ in range(count):
            name = weighted_op(rng)
            cases.append((name, *operands_for(name, random_triple(rng))))
        per_mode[mode] = (len(cases) - count, count)
        for index, (name, a, b, c) in enumerate(cases):
            result, flags = softfloat_reference(name, a, b, c, mode)
            if check_every and index % check_every == 0:
                exact = exact_reference(BINARY32, name, a, b, c, mode)
                if exact != (result, flags):
                    raise SystemExit(f'references disagree on {name} mode {mode} '
                                     f'{a:08x} {b:08x} {c:08x}: {exact} {(result, flags)}')
                checked += 1
            lines.append(line(BINARY32, name, mode, a, b, c, result, flags))
    return lines, per_mode, checked


def vectors8(rng, count):
    """The 1-4-3 format: all special-value triples and random triples, a third of them
    cancelling."""
    fmt = SMALL
    specials = [0x00, 0x80, 0x01, 0x81, 0x07, 0x08, 0x88, 0x38, 0xb8, 0x39, 0x77, 0xf7, 0x78, 0xf8,
                0x7c, 0x79, 0xfa]
    lines = []
    per_mode = {}
    for mode in MODES:
        cases = []
        for a in specials:
            for b in specials:
                for c in specials:
                    cases.append((rng.choice(FUSED), a, b, c))
                for name in ('FADD', 'FSUB', 'FMUL'):
                    cases.append((name, a, b, 0))
        directed = len(cases)
        for _ in range(count):
            name = weighted_op(rng)
            a, b, c = rng.getrandbits(8), rng.getrandbits(8), rng.getrandbits(8)
            if name in FUSED and rng.random() < 0.35:
                product, _ = exact_reference(fmt, 'FMUL', a, b, 0, 0)
                if not (fmt.is_nan(product) or fmt.is_inf(product)):
                    c = ((product ^ fmt.sign_bit) + rng.randint(-1, 1)) & 0xff
            cases.append((name, a, b, c))
        per_mode[mode] = (directed, count)
        for name, a, b, c in cases:
            result, flags = exact_reference(fmt, name, a, b, c, mode)
            lines.append(line(fmt, name, mode, a, b, c, result, flags))
    return lines, per_mode


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('outdir')
    parser.add_argument('--seed', type=int, default=1)
    parser.add_argument('--count', type=int, default=100000, help='random binary32 vectors per mode')
    parser.add_argument('--count8', type=int, default=30000, help='random 1-4-3 vectors per mode')
    parser.add_argument('--check-every', type=int, default=50,
                        help='check every n-th binary32 vector against the exact reference, 0 never')
    args = parser.parse_args()
    os.makedirs(args.outdir, exist_ok=True)
    softfloat_setup()
    rng = random.Random(args.seed)

    lines, per_mode, checked = vectors32(rng, args.count, args.check_every)
    write(os.path.join(args.outdir, 'vec32'), lines)
    for mode, (directed, count) in per_mode.items():
        print(f'binary32 mode {mode}: {directed} directed, {count} random')
    print(f'{checked} binary32 vectors agree between SoftFloat and the exact reference')

    lines, per_mode = vectors8(rng, args.count8)
    write(os.path.join(args.outdir, 'vec8'), lines)
    for mode, (directed, count) in per_mode.items():
        print(f'1-4-3 mode {mode}: {directed} directed, {count} random')


if __name__ == '__main__':
    main()
