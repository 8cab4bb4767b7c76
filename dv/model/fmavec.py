#!/usr/bin/env python3
"""Writes FMA test vectors for the reference model, with the expected results
and flags taken from Berkeley SoftFloat (the softfloatpy binding).

Usage: fmavec.py OUTDIR [--seed N] [--random N]

Each line of OUTDIR/fma_vectors.txt is "OP RM S1 S2 S3 RESULT FLAGS" in hex,
with RM 0 to 3 and FLAGS in the bit positions of the FLAGS CSR. The file is
generated, and fmacheck compares the model against it.
"""

import argparse
import os
import random
import struct
import sys

import softfloatpy as sf

OPS = {'fmadd': 0x18, 'fmsub': 0x19, 'fnmsub': 0x1a, 'fnmadd': 0x1b,
       'fadd': 0x1c, 'fsub': 0x1d, 'fmul': 0x1e}
FUSED = ('fmadd', 'fmsub', 'fnmsub', 'fnmadd')
MODES = [sf.RoundingMode.NEAR_EVEN, sf.RoundingMode.MIN_MAG, sf.RoundingMode.MIN,
         sf.RoundingMode.MAX]
FLAG_BITS = [(sf.ExceptionFlag.INEXACT, 3), (sf.ExceptionFlag.UNDERFLOW, 4),
             (sf.ExceptionFlag.OVERFLOW, 5), (sf.ExceptionFlag.INFINITE, 6),
             (sf.ExceptionFlag.INVALID, 7)]
SIGN = 0x80000000
CANONICAL_NAN = 0x7fc00000

SPECIALS = [
    0x00000000, 0x00000001, 0x00000002, 0x007fffff, 0x00400000, 0x00800000,
    0x00800001, 0x00ffffff, 0x3f800000, 0x3f800001, 0x3f7fffff, 0x3fc00000,
    0x33800000, 0x5f800000, 0x1f800000, 0x7f7fffff, 0x7f000000, 0x7f800000,
    0x7fc00000, 0x7fd23456, 0x7f800001, 0x7fa00000,
]


# REFERENCE
def to_f32(bits):
    return sf.Float32.from_bytes(struct.pack('>I', bits))


def from_f32(value):
    return struct.unpack('>I', value.to_bytes())[0]


def is_nan(bits):
    return (bits & 0x7f800000) == 0x7f800000 and (bits & 0x7fffff) != 0


def reference(op, rm, s1, s2, s3):
    sf.set_rounding_mode(MODES[rm])
    sf.set_exception_flags(0)
    if op == 'fmadd':
        result = sf.f32_mul_add(to_f32(s1), to_f32(s2), to_f32(s3))
    elif op == 'fmsub':
        result = sf.f32_mul_add(to_f32(s1), to_f32(s2), to_f32(s3 ^ SIGN))
    elif op == 'fnmsub':
        result = sf.f32_mul_add(to_f32(s1 ^ SIGN), to_f32(s2), to_f32(s3))
    elif op == 'fnmadd':
        result = sf.f32_mul_add(to_f32(s1 ^ SIGN), to_f32(s2), to_f32(s3 ^ SIGN))
    elif op == 'fadd':
        result = sf.f32_add(to_f32(s1), to_f32(s2))
    elif op == 'fsub':
        result = sf.f32_sub(to_f32(s1), to_f32(s2))
    else:
        result = sf.f32_mul(to_f32(s1), to_f32(s2))
    raised = sf.get_exception_flags()
    flags = 0
    for flag, bit in FLAG_BITS:
        if raised & flag:
            flags |= 1 << bit
    bits = from_f32(result)
    return (CANONICAL_NAN if is_nan(bits) else bits), flags


# OPERANDS
def make(sign, biased, fraction):
    return (sign << 31) | ((biased & 0xff) << 23) | (fraction & 0x7fffff)


def biased_of(bits):
    return (bits >> 23) & 0xff


def fraction(rng):
    """Random fraction, often with a run of trailing zeros or all ones, so that
    exact and halfway results come up often."""
    pick = rng.random()
    if pick < 0.1:
        return 0x7fffff
    if pick < 0.15:
        return 0
    value = rng.getrandbits(23)
    if pick < 0.6:
        value &= ~((1 << rng.randrange(24)) - 1)
    return value


def exponent(rng):
    pick = rng.random()
    if pick < 0.1:
        return rng.randrange(0, 4)
    if pick < 0.2:
        return rng.randrange(251, 255)
    if pick < 0.5:
        return rng.randrange(110, 145)
    return rng.randrange(0, 255)


def operand(rng):
    pick = rng.random()
    if pick < 0.25:
        return rng.getrandbits(32)
    if pick < 0.33:
        return rng.choice(SPECIALS) ^ (rng.getrandbits(1) << 31)
    return make(rng.getrandbits(1), exponent(rng), fraction(rng))


def product_bits(s1, s2):
    """The product rounded to binary32 (nearest), finite operands only."""
    sf.set_rounding_mode(sf.RoundingMode.NEAR_EVEN)
    return from_f32(sf.f32_mul(to_f32(s1), to_f32(s2)))


def shaped_triple(rng):
    """Operands aimed at the boundaries: a product near the underflow or the
    overflow threshold, and an addend close to the product or cancelling it."""
    s1 = make(rng.getrandbits(1), exponent(rng), fraction(rng))
    pick = rng.random()
    target = rng.choice([rng.randrange(-30, 2), rng.randrange(252, 258), rng.randrange(1, 255)])
    if pick < 0.5:
        # biased exponent of the product is about e1 + e2 - 127
        e2 = max(0, min(254, target + 127 - biased_of(s1)))
        s2 = make(rng.getrandbits(1), e2, fraction(rng))
    else:
        s2 = make(rng.getrandbits(1), exponent(rng), fraction(rng))
    for value in (s1, s2):
        if biased_of(value) == 0xff:
            return s1, s2, operand(rng)
    product = product_bits(s1, s2)
    if is_nan(product) or (product & 0x7fffffff) == 0x7f800000:
        return s1, s2, operand(rng)
    pick = rng.random()
    if pick < 0.4:
        # cancel the product to within a few units in the last place
        s3 = (product ^ SIGN) + rng.randrange(-3, 4)
        if (s3 & 0x7fffffff) > 0x7f7fffff or s3 < 0:
            s3 = product ^ SIGN
        return s1, s2, s3 & 0xffffffff
    if pick < 0.8:
        shift = rng.randrange(-30, 31)
        e3 = max(0, min(254, biased_of(product) + shift))
        return s1, s2, make(rng.getrandbits(1), e3, fraction(rng))
    return s1, s2, operand(rng)


def random_triple(rng):
    if rng.random() < 0.6:
        return shaped_triple(rng)
    return operand(rng), operand(rng), operand(rng)


def random_pair(rng, op):
    if op == 'fmul':
        s1, s2, _ = shaped_triple(rng) if rng.random() < 0.6 else random_triple(rng)
        return s1, s2
    s1 = operand(rng)
    pick = rng.random()
    if pick < 0.3 and biased_of(s1) != 0xff:
        s2 = (s1 ^ (SIGN if op == 'fadd' else 0)) + rng.randrange(-3, 4)
        return s1, s2 & 0xffffffff
    if pick < 0.7:
        e2 = max(0, min(254, biased_of(s1) + rng.randrange(-26, 27)))
        return s1, make(rng.getrandbits(1), e2, fraction(rng))
    return s1, operand(rng)


# DIRECTED CLASSES
def directed():
    """(name, op, s1, s2, s3) over every rounding mode."""
    cases = []
    for op in FUSED:
        for s1 in SPECIALS:
            for s2 in SPECIALS:
                for s3 in SPECIALS:
                    cases.append(('specials', op, s1, s2, s3))
    for op in ('fadd', 'fsub', 'fmul'):
        for s1 in SPECIALS:
            for s2 in SPECIALS:
                for sign in (0, SIGN):
                    cases.append(('specials', op, s1 ^ sign, s2, 0))

    # tininess after rounding: (2^24 - k) * 2^-150 near the smallest normal
    for k in range(0, 5):
        for low in range(0, 4):
            s1 = make(0, 127, (0x7fffff - k) & 0x7fffff)
            s2 = 0x00400000 | low
            for op in ('fmul', 'fmadd'):
                for sign in (0, SIGN):
                    cases.append(('tininess', op, s1 ^ sign, s2, 0))
                    cases.append(('tininess', op, s1 ^ sign, s2, 0x00000001))
                    cases.append(('tininess', op, s1 ^ sign, s2, 0x80000001))
    for s3 in (0x00800000, 0x00800001, 0x007fffff):
        for s2 in (0x33800000, 0x33000000, 0x33000001, 0x32ffffff, 0x34000000):
            for sign in (0, SIGN):
                cases.append(('tininess', 'fmsub', 0x3f800000, s2 ^ sign, s3))
                cases.append(('tininess', 'fmadd', 0x3f800000, s2 ^ sign, s3 ^ SIGN))

    # overflow threshold: products around the largest finite value
    for f1 in (0x7fffff, 0x7ffffe, 0x000000, 0x400000):
        for e2 in (126, 127, 128):
            for f2 in (0, 1, 0x7fffff):
                for s3 in (0, 0x73800000, 0xf3800000, 0x7f7fffff, 0xff7fffff):
                    cases.append(('overflow', 'fmadd', make(0, 254, f1), make(0, e2, f2), s3))
                    cases.append(('overflow', 'fnmadd', make(0, 254, f1), make(0, e2, f2), s3))

    # exact zeros: the sign of a cancelled sum and of zero products
    for value in (0x3f800000, 0x00000001, 0x7f7fffff, 0x00800000):
        for sign in (0, SIGN):
            cases.append(('zero', 'fmadd', value ^ sign, 0x3f800000, value ^ sign ^ SIGN))
            cases.append(('zero', 'fmsub', value ^ sign, 0x3f800000, value ^ sign))
            cases.append(('zero', 'fadd', value ^ sign, value ^ sign ^ SIGN, 0))
            cases.append(('zero', 'fsub', value ^ sign, value ^ sign, 0))
    for s1 in (0, SIGN):
        for s2 in (0, SIGN, 0x3f800000, 0xbf800000):
            for s3 in (0, SIGN):
                for op in FUSED:
                    cases.append(('zero', op, s1, s2, s3))
                cases.append(('zero', 'fmul', s1, s2, 0))

    # halfway cases at 1.0 and at the subnormal step
    for op in ('fadd', 'fsub'):
        for s2 in (0x33800000, 0x33800001, 0x337fffff, 0x34400000, 0x00000001):
            for s1 in (0x3f800000, 0x3f800001, 0x00800000, 0x00000003):
                for sign in (0, SIGN):
                    cases.append(('halfway', op, s1, s2 ^ sign, 0))
    return cases


def main():
    parser = argparse.ArgumentParser(description='FMA vectors from SoftFloat')
    parser.add_argument('outdir')
    parser.add_argument('--seed', type=int, default=1)
    parser.add_argument('--random', type=int, default=100000,
                        help='random fused triples per rounding mode')
    args = parser.parse_args()

    sf.set_tininess_mode(sf.TininessMode.AFTER_ROUNDING)
    rng = random.Random(args.seed)
    os.makedirs(args.outdir, exist_ok=True)
    path = os.path.join(args.outdir, 'fma_vectors.txt')
    counts = {}
    cases = directed()
    with open(path, 'w') as out:
        for rm in range(4):
            for name, op, s1, s2, s3 in cases:
                result, flags = reference(op, rm, s1, s2, s3)
                out.write(f'{OPS[op]:02x} {rm} {s1:08x} {s2:08x} {s3:08x} {result:08x} {flags:02x}\n')
                counts[name] = counts.get(name, 0) + 1
            for i in range(args.random):
                op = FUSED[i % len(FUSED)]
                s1, s2, s3 = random_triple(rng)
                result, flags = reference(op, rm, s1, s2, s3)
                out.write(f'{OPS[op]:02x} {rm} {s1:08x} {s2:08x} {s3:08x} {result:08x} {flags:02x}\n')
            counts['random fused'] = counts.get('random fused', 0) + args.random
            for op in ('fadd', 'fsub', 'fmul'):
                for _ in range(args.random // 10):
                    s1, s2 = random_pair(rng, op)
                    result, flags = reference(op, rm, s1, s2, 0)
                    out.write(f'{OPS[op]:02x} {rm} {s1:08x} {s2:08x} {0:08x} {result:08x} {flags:02x}\n')
                counts['random ' + op] = counts.get('random ' + op, 0) + args.random // 10
    total = sum(counts.values())
    summary = ', '.join(f'{name} {count}' for name, count in counts.items())
    print(f'fmavec: {total} vectors over 4 rounding modes ({summary})')
    return 0


if __name__ == '__main__':
    sys.exit(main())
