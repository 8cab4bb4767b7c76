#!/usr/bin/env python3
import argparse
import os
import re
import subprocess
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
CASES = os.path.join(HERE, '..', 'tests', 'cases', 'kernels')

# Parameter block shared by every kernel
PARAM = 0x20000
CYCLE_START = PARAM + 8
BANKSTALL_START = PARAM + 16
FAULTVEC = PARAM + 24
FFT_QUARTERS = PARAM + 32

# Useful MACs per cycle that the FIR must sustain
TARGET_MACS_PER_CYCLE = 3.5

# Program, size, data seed and the FAULTVEC value written before the timed part
TESTS = {
    'fir': ('fir.s', 4096, 1, 0),
    'fir_short': ('fir.s', 64, 2, 0),
    'fir_traffic': ('fir.s', 4096, 1, 0),
    'fir_dma_full': ('fir.s', 4096, 1, 0),
    'fir_short_mac1': ('fir.s', 64, 2, 0x0040),
    'arf': ('arf.s', 48, 3, 0),
    'arf_alu2': ('arf.s', 48, 3, 0x0100),
    'arf_alu3': ('arf.s', 48, 3, 0x1000),
    'arf_mac3': ('arf.s', 48, 3, 0x4000),
    'fft': ('fft.s', 64, 4, 0),
    'fft_mac0': ('fft.s', 64, 4, 0x0004),
    'fft256': ('fft.s', 256, 5, 0),
    'fft3': ('fft3.s', 64, 4, 0),  # the same stage with three accesses a bundle
    'biquad': ('biquad.s', 256, 6, 0),
    'biquad_fma0': ('biquad.s', 256, 6, 0x0008),
    'biquad_fma2': ('biquad.s', 256, 6, 0x0800),
    'fmalat': ('fmalat.s', 64, 7, 0),  # long run 64, short run 32 iterations
}

# Every operator that a kernel uses, marked alone before the timed part
MARKED_RUNS = {'fir_short': ('mac',), 'arf': ('alu', 'mac'), 'fft': ('alu', 'shf', 'mac')}
CLASS_BITS = {'alu': 0, 'shf': 1, 'mac': 2}
for base, classes in MARKED_RUNS.items():
    for name in classes:
        for slot in range(4):
            program, size, seed, _ = TESTS[base]
            TESTS.setdefault(f'{base}_{name}{slot}',
                             (program, size, seed, 1 << (4 * slot + CLASS_BITS[name])))

# Runs whose operator is retired by a ground command over APB instead of the
# parameter block, with the data of their base test
GROUND_RUNS = {'arf_ground_run': 'arf', 'arf_ground_break': 'arf',
               'fir_short_ground_run': 'fir_short', 'fft_ground_run': 'fft'}
for name, base in GROUND_RUNS.items():
    TESTS[name] = TESTS[base][:3] + (0,)

# Every address generator that a kernel uses, marked alone before the timed
# part (FAULTVEC bit 16 + 2l + g). fir_short uses L0 and L1 only.
GEN_FAULT_LSB = 16
MARKED_GENERATORS = {'fir_short': (0, 2, 3, 5), 'fft3': range(6)}
for base, generators in MARKED_GENERATORS.items():
    for generator in generators:
        program, size, seed, _ = TESTS[base]
        kind = 'chk' if generator % 2 else 'agu'
        TESTS[f'{base}_{kind}{generator // 2}'] = (program, size, seed,
                                                   1 << (GEN_FAULT_LSB + generator))

# FIR PLACEMENT
FIR_TAPS = 32
FIR_COEF = 0x20040
FIR_HISTORY = 0x20100
FIR_X = FIR_HISTORY + 4 * FIR_TAPS
FIR_PAD = 8
FIR_OUT = 0x24420
FIR_SCRATCH = FIR_OUT - 32

# ARF PLACEMENT
ARF_GAIN = 0x20040
ARF_STATE = 0x20060
ARF_IN = 0x20100
ARF_OUT = 0x21100

# BIQUAD PLACEMENT
BQ_SECTIONS = 4
BQ_COEF = 0x20040
BQ_IN = 0x20100
BQ_OUT = 0x20800

# FMA LATENCY PLACEMENT
FL_OPERANDS = PARAM + 32
FL_STAMPS = 0x20040
FL_LATENCY = 4

# FFT PLACEMENT
FFT_X = 0x20100
FFT_TWIDDLE = 0x20800
FFT_Y = 0x21400


# Q15 AND ACCUMULATOR ARITHMETIC
def sat(x, width):
    low, high = -(1 << (width - 1)), (1 << (width - 1)) - 1
    return np.clip(x, low, high)


def q15(x):
    return sat((x + (1 << 14)) >> 15, 16)


def extr_convergent(acc, shift):
    floor = acc >> shift
    rest = acc - (floor << shift)
    half = 1 << (shift - 1)
    up = (rest > half) | ((rest == half) & ((floor & 1) == 1))
    return floor + up.astype(np.int64)


def lanes(words):
    words = np.asarray(words, dtype=np.int64) & 0xffffffff
    lo = words & 0xffff
    hi = (words >> 16) & 0xffff
    return lo - ((lo & 0x8000) << 1), hi - ((hi & 0x8000) << 1)


def pack(lo, hi):
    return (np.asarray(lo, dtype=np.int64) & 0xffff) | \
        ((np.asarray(hi, dtype=np.int64) & 0xffff) << 16)


def mul2q(a, b):
    alo, ahi = lanes(a)
    blo, bhi = lanes(b)
    return pack(q15(alo * blo), q15(ahi * bhi))


def adds2(a, b):
    alo, ahi = lanes(a)
    blo, bhi = lanes(b)
    return pack(sat(alo + blo, 16), sat(ahi + bhi, 16))


def subs2(a, b):
    alo, ahi = lanes(a)
    blo, bhi = lanes(b)
    return pack(sat(alo - blo, 16), sat(ahi - bhi, 16))


def sra2(a, n):
    lo, hi = lanes(a)
    return pack(lo >> n, hi >> n)


def cmulq(a, b):
    are, aim = lanes(a)
    bre, bim = lanes(b)
    return pack(q15(are * bre - aim * bim), q15(are * bim + aim * bre))


# IMAGES
class Image:
    def __init__(self):
        self.bytes = {}

    def put(self, addr, values, size):
        for i, value in enumerate(np.asarray(values, dtype=np.int64).ravel()):
            value = int(value) & ((1 << (8 * size)) - 1)
            for b in range(size):
                self.bytes[addr + size * i + b] = (value >> (8 * b)) & 0xff

    def lines(self):
        words = {}
        for addr, byte in self.bytes.items():
            base = addr & ~7
            words[base] = words.get(base, 0) | (byte << (8 * (addr - base)))
        return [f'{addr:08x} {data:016x}\n' for addr, data in sorted(words.items())]


class Dump:
    def __init__(self, path):
        self.words = {}
        with open(path) as f:
            for number, line in enumerate(f, 1):
                fields = line.split()
                if not fields:
                    continue
                if len(fields) != 2:
                    raise ValueError(f'{path}:{number}: unparsed line')
                self.words[int(fields[0], 16)] = int(fields[1], 16)

    def word32(self, addr, count=1):
        result = []
        for a in range(addr, addr + 4 * count, 4):
            base = a & ~7
            if base not in self.words:
                raise KeyError(f'address {a:08x} is not in the dump')
            result.append((self.words[base] >> (8 * (a - base))) & 0xffffffff)
        return np.array(result, dtype=np.int64)


def signed32(words):
    words = np.asarray(words, dtype=np.int64) & 0xffffffff
    return words - ((words & 0x80000000) << 1)


def random_q15(rng, shape, limit=32768):
    return rng.integers(-limit, limit, size=shape, dtype=np.int64)


# FIR
def fir_inputs(samples, seed):
    rng = np.random.default_rng(seed)
    h = pack(random_q15(rng, FIR_TAPS, 4096), random_q15(rng, FIR_TAPS, 4096))
    x = pack(random_q15(rng, samples), random_q15(rng, samples))
    # Full-scale corners in the first samples
    x[:4] = pack([-32768, 32767, -32768, 0], [-32768, -32768, 32767, 0])
    return h, x


def fir_expected(h, x):
    hre, him = lanes(h)
    xre, xim = lanes(x)
    samples = len(x)
    xre = np.concatenate([np.zeros(FIR_TAPS, np.int64), xre])
    xim = np.concatenate([np.zeros(FIR_TAPS, np.int64), xim])
    re = np.zeros(samples, np.int64)
    im = np.zeros(samples, np.int64)
    for k in range(FIR_TAPS):
        window_re = xre[FIR_TAPS - k:FIR_TAPS - k + samples]
        window_im = xim[FIR_TAPS - k:FIR_TAPS - k + samples]
        re += window_re * hre[k] - window_im * him[k]
        im += window_re * him[k] + window_im * hre[k]
    # The accumulator never reaches 40 bits with 32 Q15 taps
    assert np.abs(re).max() < (1 << 39) and np.abs(im).max() < (1 << 39)
    return sat(extr_convergent(re, 15), 16), sat(extr_convergent(im, 15), 16)


def fir_image(image, samples, seed):
    h, x = fir_inputs(samples, seed)
    image.put(PARAM, [samples // 4], 4)
    image.put(FIR_COEF, h, 4)
    image.put(FIR_HISTORY, np.zeros(FIR_TAPS), 4)
    image.put(FIR_X, x, 4)
    image.put(FIR_X + 4 * samples, np.zeros(FIR_PAD), 4)
    image.put(FIR_SCRATCH, np.ones(8) * 0x5a5a5a5a, 4)


def fir_check(dump, samples, seed):
    h, x = fir_inputs(samples, seed)
    re, im = fir_expected(h, x)
    words = signed32(dump.word32(FIR_OUT, 2 * samples))
    results = [('output real', words[0::2], re), ('output imaginary', words[1::2], im),
               ('scratch before output', dump.word32(FIR_SCRATCH, 8), np.zeros(8))]
    saturated = int(np.sum((re == -32768) | (re == 32767)) + np.sum((im == -32768) | (im == 32767)))
    print(f'fir: {samples} outputs, {saturated} of {2 * samples} parts saturated')
    return results, 4 * FIR_TAPS * samples


# AUTO-REGRESSION FILTER
def arf_inputs(records, seed):
    rng = np.random.default_rng(seed)
    gain = pack(random_q15(rng, 4, 16384), random_q15(rng, 4, 16384))
    state = pack(random_q15(rng, 2, 8192), random_q15(rng, 2, 8192))
    inputs = pack(random_q15(rng, (records, 4)), random_q15(rng, (records, 4)))
    return gain, state, inputs


def arf_expected(gain, state, inputs):
    g1, g2, gg1, gg2 = gain
    i5, i6 = state
    outputs = []
    for i1, i2, i3, i4 in inputs:
        op1, op2 = mul2q(gg1, i1), mul2q(gg2, i2)
        op3, op4 = mul2q(g1, i2), mul2q(g2, i1)
        op5, op6 = mul2q(g1, i3), mul2q(g2, i4)
        op7, op8 = mul2q(g1, i4), mul2q(g2, i3)
        op9, op10 = adds2(op1, op2), adds2(op3, op4)
        op11, op12 = adds2(op5, op6), adds2(op7, op8)
        op13, op14 = adds2(op11, i5), adds2(i6, op12)
        op15, op16 = mul2q(g1, op14), mul2q(op13, g2)
        op17, op18 = mul2q(op13, g1), mul2q(op14, g2)
        op19, op20 = adds2(op15, op16), adds2(op17, op18)
        op21, op22 = mul2q(g1, op20), mul2q(op19, g2)
        op23, op24 = mul2q(op19, g1), mul2q(op20, g2)
        op25, op26 = adds2(op21, op22), adds2(op23, op24)
        op27, op28 = adds2(op9, op25), adds2(op10, op26)
        outputs.append([op13, op14, op27, op28])
        i5, i6 = op27, op28
    return np.array(outputs, dtype=np.int64)


def arf_image(image, records, seed):
    gain, state, inputs = arf_inputs(records, seed)
    image.put(PARAM, [records], 4)
    image.put(ARF_GAIN, gain, 4)
    image.put(ARF_STATE, state, 4)
    image.put(ARF_IN, inputs, 4)
    image.put(ARF_IN + 16 * records, np.zeros(4), 4)
    image.put(ARF_OUT - 8, np.zeros(2), 4)


def arf_check(dump, records, seed):
    gain, state, inputs = arf_inputs(records, seed)
    expected = arf_expected(gain, state, inputs)
    seen = dump.word32(ARF_OUT, 4 * records).reshape(records, 4)
    results = [(f'output o{n + 1}', seen[:, n], expected[:, n]) for n in range(4)]
    results.append(('initial state copy', dump.word32(ARF_OUT - 8, 2), state))
    return results, 0


# RADIX-4 FFT STAGE
def fft_twiddles(points):
    quarter = points // 4
    n = np.arange(quarter)

    def w(k):
        angle = -2 * np.pi * k / points
        return np.round(32767 * np.cos(angle)).astype(np.int64), \
            np.round(32767 * np.sin(angle)).astype(np.int64)

    w1, w2, w3 = w(n), w(2 * n), w(3 * n)
    table = np.zeros((quarter, 8), np.int64)
    table[:, 0] = pack(*w2)
    table[:, 2] = pack(*w1)
    table[:, 3] = pack(w1[1], -w1[0])       # -j W1
    table[:, 4] = pack(*w3)
    table[:, 5] = pack(-w3[1], w3[0])       # +j W3
    return table


def fft_inputs(points, seed):
    rng = np.random.default_rng(seed)
    x = pack(random_q15(rng, points), random_q15(rng, points))
    x[0] = pack(-32768, -32768)
    x[points // 4] = pack(32767, -32768)
    return x


def fft_expected(x, points):
    quarter = points // 4
    table = fft_twiddles(points)
    a, b, c, d = (sra2(x[m * quarter:(m + 1) * quarter], 2) for m in range(4))
    p, q = adds2(a, c), adds2(b, d)
    u, t = subs2(a, c), subs2(b, d)
    y0, v = adds2(p, q), subs2(p, q)
    y1 = adds2(cmulq(u, table[:, 2]), cmulq(t, table[:, 3]))
    y2 = cmulq(v, table[:, 0])
    y3 = adds2(cmulq(u, table[:, 4]), cmulq(t, table[:, 5]))
    return np.concatenate([y0, y1, y2, y3])


# Floating-point stage, to check the algorithm rather than the arithmetic
def fft_reference(x, points):
    quarter = points // 4
    re, im = lanes(x)
    z = (re + 1j * im) / 4
    n = np.arange(quarter)
    w = np.exp(-2j * np.pi / points)
    a, b, c, d = (z[m * quarter:(m + 1) * quarter] for m in range(4))
    return np.concatenate([a + b + c + d,
                           (a - 1j * b - c + 1j * d) * w ** n,
                           (a - b + c - d) * w ** (2 * n),
                           (a + 1j * b - c - 1j * d) * w ** (3 * n)])


def fft_image(image, points, seed):
    image.put(PARAM, [points // 4], 4)
    image.put(FFT_QUARTERS, [points, 2 * points, 3 * points], 4)
    # The last pass of the loop loads one butterfly past both tables
    image.put(FFT_X, np.concatenate([fft_inputs(points, seed), np.zeros(4)]), 4)
    image.put(FFT_TWIDDLE, np.concatenate([fft_twiddles(points).ravel(), np.zeros(8)]), 4)
    image.put(FFT_Y, np.zeros(points), 4)


def fft_check(dump, points, seed):
    x = fft_inputs(points, seed)
    expected = fft_expected(x, points)
    seen = dump.word32(FFT_Y, points)
    results = [('stage output', seen, expected)]
    re, im = lanes(expected)
    error = np.abs(re + 1j * im - fft_reference(x, points)).max()
    # Scaling by 1/4 truncates four inputs (up to 3 LSB per part), then two roundings
    results.append(('distance to the floating-point stage below 8 LSB',
                    np.array([int(error < 8.0)]), np.array([1])))
    print(f'fft: largest distance to the floating-point stage {error:.2f} LSB')
    return results, 0


# BINARY32 BIQUAD CASCADE
def biquad_coefficients():
    """b0, b1, b2, a1, a2 per section, from the usual bilinear designs with
    a0 = 1, rounded to binary32."""
    designs = [('lowpass', 0.05, 0.7, 0.0), ('peak', 0.1, 2.0, 6.0),
               ('highpass', 0.01, 0.7, 0.0), ('lowpass', 0.2, 1.2, 0.0)]
    rows = []
    for kind, f0, q, gain_db in designs:
        w0 = 2 * np.pi * f0
        alpha = np.sin(w0) / (2 * q)
        cw = np.cos(w0)
        if kind == 'lowpass':
            b = [(1 - cw) / 2, 1 - cw, (1 - cw) / 2]
            a = [1 + alpha, -2 * cw, 1 - alpha]
        elif kind == 'highpass':
            b = [(1 + cw) / 2, -(1 + cw), (1 + cw) / 2]
            a = [1 + alpha, -2 * cw, 1 - alpha]
        else:
            amp = 10 ** (gain_db / 40)
            b = [1 + alpha * amp, -2 * cw, 1 - alpha * amp]
            a = [1 + alpha / amp, -2 * cw, 1 - alpha / amp]
        rows.append([b[0] / a[0], b[1] / a[0], b[2] / a[0], a[1] / a[0], a[2] / a[0]])
    return np.array(rows, dtype=np.float32)


def biquad_inputs(samples, seed):
    """Noise in the subnormal range from a zero state, then full-scale noise,
    then silence."""
    rng = np.random.default_rng(seed)
    x = rng.uniform(-1.0, 1.0, samples)
    x[:samples // 4] *= 2.0 ** -140
    x[3 * samples // 4:] = 0.0
    return x.astype(np.float32)


def biquad_segments(samples):
    return [('subnormal noise', 0, samples // 4), ('noise', samples // 4, 3 * samples // 4),
            ('decay', 3 * samples // 4, samples)]


def biquad_run(coef, x, dtype):
    """The cascade in dtype, with a separate rounding for every operation."""
    coef = coef.astype(dtype)
    state = np.zeros((BQ_SECTIONS, 2), dtype=dtype)
    y = np.zeros(len(x), dtype=dtype)
    with np.errstate(under='ignore'):
        for n, sample in enumerate(x.astype(dtype)):
            v = sample
            for k, (b0, b1, b2, a1, a2) in enumerate(coef):
                out = b0 * v + state[k, 0]
                state[k, 0] = (b1 * v + state[k, 1]) - a1 * out
                state[k, 1] = b2 * v - a2 * out
                v = out
            y[n] = v
    return y, state


def as_float32(words):
    return np.asarray(words, dtype=np.int64).astype(np.uint32).view(np.float32)


def biquad_image(image, samples, seed):
    image.put(PARAM, [samples], 4)
    image.put(BQ_COEF, biquad_coefficients().view(np.uint32).astype(np.int64), 4)
    image.put(BQ_IN, biquad_inputs(samples, seed).view(np.uint32).astype(np.int64), 4)
    image.put(BQ_OUT, np.zeros(samples + 2 * BQ_SECTIONS), 4)


def biquad_check(dump, samples, seed):
    coef = biquad_coefficients()
    x = biquad_inputs(samples, seed)
    y32, _ = biquad_run(coef, x, np.float32)
    y64, _ = biquad_run(coef, x, np.float64)
    seen = as_float32(dump.word32(BQ_OUT, samples)).astype(np.float64)
    state = as_float32(dump.word32(BQ_OUT + 4 * samples, 2 * BQ_SECTIONS))
    results = [('finite outputs and state', np.array([int(np.all(np.isfinite(seen)) and
                                                          np.all(np.isfinite(state)))]),
                np.array([1]))]
    # The fused cascade may be no further from the binary64 run than four
    # times the separately rounded binary32 run, plus four subnormal steps.
    for name, start, end in biquad_segments(samples):
        error = np.abs(seen[start:end] - y64[start:end]).max()
        numpy_error = np.abs(y32[start:end].astype(np.float64) - y64[start:end]).max()
        bound = 4 * numpy_error + 4 * 2.0 ** -149
        scale = np.abs(y64[start:end]).max()
        print(f'biquad: {name}: largest output {scale:.3g}, distance to binary64 {error:.3g}, '
              f'NumPy binary32 {numpy_error:.3g}')
        results.append((f'{name} within {bound:.3g} of the binary64 cascade',
                        np.array([int(error <= bound)]), np.array([1])))
    subnormal = int(np.sum((np.abs(seen) < 2.0 ** -126) & (seen != 0)))
    print(f'biquad: {samples} outputs, {subnormal} subnormal, '
          f'{5 * BQ_SECTIONS * samples} FMA operations')
    return results, 0


# FMA CONSUMER DISTANCE
# Cycles per loop iteration for a consumer at distance 4, 2 and 1 from its
# FMA, against the same loop without the dependence: the interlock must add
# exactly the cycles that the latency of 4 requires. Each loop runs count / 2
# times to warm up, then count and count / 2 times, and the difference of the
# last two gives the cycles per iteration.
FL_DISTANCES = [('distance 4', 4), ('distance 2', 2), ('distance 1', 1)]


def fmalat_image(image, count, seed):
    image.put(PARAM, [count, count // 2], 4)
    image.put(FL_OPERANDS, np.array([1.5, -2.25, 0.75, 3.0], dtype=np.float32)
              .view(np.uint32).astype(np.int64), 4)
    image.put(FL_STAMPS, np.zeros(24), 4)


def fmalat_check(dump, count, seed):
    stamps = [int(v) for v in dump.word32(FL_STAMPS, 24)]
    runs = [(stamps[2 * n + 1] - stamps[2 * n]) & 0xffffffff for n in range(12)]
    # cycles that count - count / 2 iterations add, per loop
    added = [runs[3 * n + 1] - runs[3 * n + 2] for n in range(4)]
    iterations = count - count // 2
    print(f'fmalat: cycles per iteration {added[0] / iterations:g} without dependence, '
          + ', '.join(f'{added[n + 1] / iterations:g} at {name}'
                      for n, (name, _) in enumerate(FL_DISTANCES)))
    results = []
    for n, (name, distance) in enumerate(FL_DISTANCES):
        stall = max(0, FL_LATENCY - distance) * iterations
        results.append((f'interlock cycles at {name}', np.array([added[n + 1] - added[0]]),
                        np.array([stall])))
    return results, 0


KERNELS = {'fir': (fir_image, fir_check), 'arf': (arf_image, arf_check),
           'fft': (fft_image, fft_check), 'biquad': (biquad_image, biquad_check),
           'fmalat': (fmalat_image, fmalat_check)}


# Addresses the programs name with .equ, which must match the data placement
def placement(kernel):
    if kernel == 'fir':
        return {'PARAM': PARAM, 'COEF': FIR_COEF, 'X': FIR_X, 'OUT': FIR_OUT}
    if kernel == 'arf':
        return {'PARAM': PARAM, 'GAIN': ARF_GAIN, 'STATE': ARF_STATE, 'IN': ARF_IN,
                'OUT': ARF_OUT}
    if kernel == 'biquad':
        return {'PARAM': PARAM, 'COEF': BQ_COEF, 'IN': BQ_IN, 'OUT': BQ_OUT}
    if kernel == 'fmalat':
        return {'PARAM': PARAM, 'STAMPS': FL_STAMPS}
    return {'PARAM': PARAM, 'X': FFT_X, 'TWIDDLE': FFT_TWIDDLE, 'Y': FFT_Y}


def check_placement(test, source):
    program, _, _, _ = TESTS[test]
    names = {}
    for line in source.splitlines():
        fields = line.split(';')[0].replace(',', ' ').split()
        if len(fields) == 3 and fields[0] == '.equ':
            names[fields[1]] = int(fields[2], 0)
    for name, value in placement(kernel_of(test)).items():
        if names.get(name) != value:
            sys.exit(f'{program}: .equ {name} is {names.get(name)}, the data expects {value:#x}')


def kernel_of(test):
    program = TESTS[test][0].split('.')[0]
    return 'fft' if program == 'fft3' else program


# COMMANDS
def make_image(test, outdir, faultvec=None, name=None):
    program, size, seed, own_faultvec = TESTS[test]
    faultvec = own_faultvec if faultvec is None else faultvec
    name = name or test
    os.makedirs(outdir, exist_ok=True)
    source = os.path.join(CASES, program)
    with open(source) as f:
        check_placement(test, f.read())
    code = os.path.join(outdir, f'{name}.code.img')
    subprocess.run([sys.executable, os.path.join(HERE, 'ndasm.py'), source, '-o', code,
                    '-m', os.path.join(outdir, f'{name}.map')], check=True)
    data = Image()
    data.put(PARAM, np.zeros(8), 4)
    data.put(FAULTVEC, [faultvec], 4)
    KERNELS[kernel_of(test)][0](data, size, seed)
    with open(code) as f:
        lines = f.readlines()
    with open(os.path.join(outdir, f'{name}.img'), 'w') as f:
        f.writelines(lines + data.lines())
    print(f'{name}: {os.path.join(outdir, name + ".img")}')


def cycle_count(dump):
    start, end = (int(v) for v in dump.word32(CYCLE_START, 2))
    return (end - start) & 0xffffffff


# BANK COUNTS
# Lines that the bank monitor bound into the DTCM prints at the end of a run
BANK_LINES = {
    'conflicts': (r'banks: (\d+) cycles, conflicts L0/L1 (\d+), load/DMA (\d+), store/DMA (\d+), '
                  r'load/scrubber (\d+), store/scrubber (\d+), DMA/scrubber (\d+), debug (\d+), '
                  r'debug/scrubber (\d+)',
                  ('cycles', 'l0_l1', 'load_dma', 'store_dma', 'load_scrub', 'store_scrub',
                   'dma_scrub', 'debug', 'debug_scrub')),
    'dma': (r'banks: DMA (\d+) grants, wait (\d+) cycles, longest (\d+), (\d+) cycles on a '
            r'buffered store, (\d+) changed while waiting, (\d+) over the bound of (\d+)',
            ('dma_grants', 'dma_wait', 'dma_longest', 'dma_blocked', 'dma_changed', 'over_bound',
             'dma_bound')),
    'scrubber': (r'banks: scrubber (\d+) grants, wait (\d+) cycles, longest (\d+)',
                 ('scrub_grants', 'scrub_wait', 'scrub_longest')),
    'debug': (r'banks: debug (\d+) grants, wait (\d+) cycles, longest (\d+)',
              ('debug_grants', 'debug_wait', 'debug_longest')),
}


def bank_counts(log):
    counts = {}
    with open(log) as f:
        lines = f.read().splitlines()
    for kind, (pattern, names) in BANK_LINES.items():
        found = [m for m in (re.fullmatch(pattern, line) for line in lines) if m]
        if not found:
            raise ValueError(f'{log}: no bank monitor line for {kind}')
        counts.update(zip(names, (int(v) for v in found[-1].groups())))
    return counts


def report_banks(test, log):
    c = bank_counts(log)
    if c['cycles'] == 0:
        raise ValueError(f'{log}: the bank monitor counted no cycle')
    print(f'{test}: bank conflicts over {c["cycles"]} cycles: L0/L1 {c["l0_l1"]}, '
          f'core/DMA {c["load_dma"] + c["store_dma"]} (loads {c["load_dma"]}, '
          f'store buffer {c["store_dma"]}), '
          f'core/scrubber {c["load_scrub"] + c["store_scrub"]} (loads {c["load_scrub"]}, '
          f'store buffer {c["store_scrub"]}), DMA/scrubber {c["dma_scrub"]}, '
          f'debug {c["debug"] + c["debug_scrub"]}')
    print(f'{test}: DMA {c["dma_grants"]} beats, {c["dma_grants"] / c["cycles"]:.3f} a cycle, '
          f'wait {c["dma_wait"]} cycles, longest {c["dma_longest"]} (bound {c["dma_bound"]}), '
          f'{c["dma_blocked"]} cycles on a buffered store, '
          f'{c["dma_changed"]} requests changed before their grant')
    print(f'{test}: scrubber {c["scrub_grants"]} reads, wait {c["scrub_wait"]} cycles, '
          f'longest {c["scrub_longest"]}')
    if c['debug_grants']:
        print(f'{test}: debug {c["debug_grants"]} accesses, wait {c["debug_wait"]} cycles, '
              f'longest {c["debug_longest"]}')
    if c['over_bound']:
        print(f'FAIL {test}: {c["over_bound"]} DMA waits over the bound of {c["dma_bound"]} cycles')
        return False
    return True


def check(test, path, timed, reference, extra=None, against=None, banks=None):
    _, size, seed, _ = TESTS[test]
    dump = Dump(path)
    results, useful_macs = KERNELS[kernel_of(test)][1](dump, size, seed)
    passed = failed = 0
    for name, seen, expected in results:
        seen = np.asarray(seen, dtype=np.int64) & 0xffffffff
        expected = np.asarray(expected, dtype=np.int64) & 0xffffffff
        wrong = np.nonzero(seen != expected)[0]
        if len(wrong):
            failed += 1
            print(f'FAIL {name}: {len(wrong)} of {len(expected)} words differ')
            for i in wrong[:8]:
                print(f'  [{i}] expected {int(expected[i]):#x}, seen {int(seen[i]):#x}')
        else:
            passed += 1

    cycles = cycle_count(dump)
    if cycles == 0:
        print(f'{test}: no cycle count (CYCLE reads as zero, as in the reference model)')
        if timed:
            print(f'FAIL {test}: a timed run needs both CYCLE reads')
            failed += 1
    else:
        print(f'{test}: {cycles} cycles between the two CYCLE reads')
    if cycles and useful_macs:
        rate = useful_macs / cycles
        first, last = (int(v) for v in dump.word32(BANKSTALL_START, 2))
        print(f'{test}: {useful_macs} useful MACs, {rate:.3f} per cycle, '
              f'{(last - first) & 0xffffffff} cycles of bank-conflict stall')
        if timed and rate < TARGET_MACS_PER_CYCLE:
            print(f'FAIL {test}: {rate:.3f} useful MACs per cycle, target {TARGET_MACS_PER_CYCLE}')
            failed += 1
        elif timed:
            passed += 1
    if reference:
        expected_cycles = cycle_count(Dump(reference))
        if cycles == expected_cycles and cycles != 0:
            passed += 1
        else:
            print(f'FAIL {test}: {cycles} cycles, {expected_cycles} in {reference}')
            failed += 1
    if against:
        base = Dump(against)
        base_cycles = cycle_count(base)
        first, last = (int(v) for v in base.word32(BANKSTALL_START, 2))
        base_stall = (last - first) & 0xffffffff
        first, last = (int(v) for v in dump.word32(BANKSTALL_START, 2))
        stall = (last - first) & 0xffffffff
        print(f'{test}: {cycles - base_cycles} cycles more than {against}: '
              f'{stall - base_stall} of bank-conflict stall, '
              f'{cycles - base_cycles - stall + base_stall} of other stalls')
    if extra:
        base_cycles = cycle_count(Dump(extra[0]))
        print(f'{test}: {cycles - base_cycles} cycles more than {extra[0]}')
        if cycles and base_cycles and cycles - base_cycles <= int(extra[1]):
            passed += 1
        else:
            print(f'FAIL {test}: {cycles} cycles, {base_cycles} fault-free, limit {extra[1]} more')
            failed += 1
    if banks:
        if report_banks(test, banks):
            passed += 1
        else:
            failed += 1
    print(f'{test}: {passed} passed, {failed} failed')
    return failed == 0


# ONE FLIP
# Same-bundle pairs of the timed part, in the second run of the loop body,
# become flip placements. The value that the flip waits for is the written
# result for the ALU and the shifter and the lane 0 product p(lo, lo) for a
# one-pass MAC opcode, worked out from the register state of the model's
# trace. Two-pass opcodes (CMULQ, MAC32, MUL32) are left out, because their
# lanes carry two values, and so is a value that the net may have shown
# before (a written value, or a lane 0 product of the same slot).
def lane(value, unsigned):
    value &= 0xffff
    return value if unsigned or value < 0x8000 else value - 0x10000


def flip_placements(image, ndrun, count):
    sys.path.insert(0, HERE)
    from randprog import bundle_at, read_image
    memory = read_image(image)
    trace = subprocess.run([ndrun, image, '-t'], check=True, capture_output=True,
                           text=True).stdout.splitlines()
    regs = [0] * 64
    runs = {}
    timed = False
    found = []
    written = set()
    products = [set() for _ in range(4)]  # lane 0 products seen on each slot
    for line in trace:
        fields = line.split()
        if len(fields) == 0 or len(fields[0]) != 8 or 'trap' in fields:
            continue
        pc = int(fields[0], 16)
        runs[pc] = runs.get(pc, 0) + 1
        syllables = bundle_at(memory, pc)
        by_slot = {(syl >> 44) & 7: syl for syl in syllables}
        lane0 = {}
        for slot, syl in by_slot.items():
            if slot < 4 and (syl >> 38) & 0x3f >= 0x30:
                ctl = (syl >> 7) & 0x1f
                product = lane(regs[(syl >> 26) & 0x3f], ctl & 1) * \
                    lane(regs[(syl >> 19) & 0x3f], ctl & 2)
                lane0[slot] = product & ((1 << 34) - 1)
        cycle_read = any((syl >> 44) & 7 == 6 and (syl >> 38) & 0x3f == 0x06 and
                         syl & 0xfff == 0x030 for syl in syllables)
        if cycle_read:
            timed = not timed
        elif timed and runs[pc] == 2:
            for slot, syl in sorted(by_slot.items()):
                opcode = (syl >> 38) & 0x3f
                partner = by_slot.get(syl & 3)
                if slot > 3 or not (syl >> 6) & 1 or partner is None or (partner >> 6) & 1:
                    continue
                member = (syl & 3, slot)[len(found) % 2]
                if opcode < 0x30:
                    write = [w for w in fields[1:] if w.endswith(f'@{slot}') and w.startswith('r')]
                    if not write:
                        continue
                    unit = 'alu' if opcode < 0x20 else 'shf'
                    value = int(write[0].split('=')[1].split('@')[0], 16)
                    mask = 1 << (len(found) * 5 % 32)
                    if value in written:
                        continue
                elif opcode in (0x30, 0x31, 0x33, 0x34, 0x35):
                    # Q15 rounding drops product bits 14:0, so the flip goes above them.
                    unit, value = 'lane0', lane0[slot]
                    mask = 1 << (15 + len(found) * 5 % 13)
                    if value in products[member]:
                        continue
                else:
                    continue
                if value == 0:
                    continue
                found.append(f'+INJ0=flip,{unit},{member},{value:x},{mask:x},{pc:x},2')
                break
        for slot, product in lane0.items():
            products[slot].add(product)
        for write in fields[1:]:
            if write.startswith('r') and '=' in write:
                reg, value = write[1:].split('=')
                regs[int(reg)] = int(value.split('@')[0], 16)
                written.add(regs[int(reg)])
    return found[:count] if len(found) <= count else \
        [found[i * len(found) // count] for i in range(count)]


def main():
    parser = argparse.ArgumentParser(description='kernel data and checks')
    sub = parser.add_subparsers(dest='command', required=True)
    p = sub.add_parser('image')
    p.add_argument('test', choices=sorted(TESTS))
    p.add_argument('outdir')
    p.add_argument('--faultvec', type=lambda text: int(text, 0),
                   help='FAULTVEC value in place of the test\'s own')
    p.add_argument('--name', help='file name in place of the test name')
    p = sub.add_parser('check')
    p.add_argument('test', choices=sorted(TESTS))
    p.add_argument('dump')
    p.add_argument('--timed', action='store_true',
                   help='the dump comes from the RTL: require the cycle count and the FIR target')
    p.add_argument('--same-cycles', metavar='DUMP',
                   help='require the cycle count of this earlier run')
    p.add_argument('--extra-cycles', nargs=2, metavar=('DUMP', 'LIMIT'),
                   help='allow at most LIMIT cycles more than this earlier run')
    p.add_argument('--against', metavar='DUMP',
                   help='split the cycles above this earlier run into bank-conflict and other stalls')
    p.add_argument('--banks', metavar='LOG',
                   help='report the bank monitor counts of this run log and check the DMA bound')
    p = sub.add_parser('flips')
    p.add_argument('image')
    p.add_argument('ndrun')
    p.add_argument('--count', type=int, default=6)
    args = parser.parse_args()
    if args.command == 'image':
        make_image(args.test, args.outdir, args.faultvec, args.name)
        return 0
    if args.command == 'flips':
        for placement in flip_placements(args.image, args.ndrun, args.count):
            print(placement)
        return 0
    try:
        ok = check(args.test, args.dump, args.timed, args.same_cycles, args.extra_cycles,
                   args.against, args.banks)
    except (OSError, KeyError, ValueError) as err:
        print(f'{args.test}: {err}')
        print(f'{args.test}: 0 passed, 1 failed')
        return 1
    return 0 if ok else 1


if __name__ == '__main__':
    sys.exit(main())
