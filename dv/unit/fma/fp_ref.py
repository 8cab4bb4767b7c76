"""Reference results of the FMA opcodes: SoftFloat for binary32, exact rationals for any format."""
from fractions import Fraction

import softfloatpy as sf

OPS = {'FMADD': 0x18, 'FMSUB': 0x19, 'FNMSUB': 0x1a, 'FNMADD': 0x1b,
       'FADD': 0x1c, 'FSUB': 0x1d, 'FMUL': 0x1e}
FUSED = ['FMADD', 'FMSUB', 'FNMSUB', 'FNMADD']
RNE, RTZ, RDN, RUP = 0, 1, 2, 3
MODES = [RNE, RTZ, RDN, RUP]
NX, UF, OF, DZ, NV = 1 << 3, 1 << 4, 1 << 5, 1 << 6, 1 << 7


class Format:
    """A binary interchange format with exp_w exponent and frac_w fraction bits."""

    def __init__(self, exp_w, frac_w):
        self.exp_w, self.frac_w = exp_w, frac_w
        self.width = 1 + exp_w + frac_w
        self.bias = (1 << (exp_w - 1)) - 1
        self.emin = 1 - self.bias
        self.emax = self.bias
        self.p = frac_w + 1
        self.exp_ones = (1 << exp_w) - 1
        self.sign_bit = 1 << (self.width - 1)
        self.inf = self.exp_ones << frac_w
        self.max_finite = self.inf - 1
        self.canonical_nan = self.inf | (1 << (frac_w - 1))
        self.one = self.bias << frac_w
        self.max_value = Fraction((1 << self.p) - 1) * Fraction(2) ** (self.emax - self.p + 1)

    def fields(self, bits):
        return bits >> (self.width - 1), (bits >> self.frac_w) & self.exp_ones, bits & ((1 << self.frac_w) - 1)

    def is_nan(self, bits):
        _, e, f = self.fields(bits)
        return e == self.exp_ones and f != 0

    def is_snan(self, bits):
        return self.is_nan(bits) and not (bits >> (self.frac_w - 1)) & 1

    def is_inf(self, bits):
        _, e, f = self.fields(bits)
        return e == self.exp_ones and f == 0

    def is_zero(self, bits):
        return bits & ~self.sign_bit == 0

    def value(self, bits):
        """Exact value of a finite encoding, as a Fraction (zero loses its sign)."""
        s, e, f = self.fields(bits)
        if e == 0:
            mag = Fraction(f) * Fraction(2) ** (self.emin - self.frac_w)
        else:
            mag = Fraction(f | (1 << self.frac_w)) * Fraction(2) ** (e - self.bias - self.frac_w)
        return -mag if s else mag

    def encode(self, sign, mag):
        """Encoding of sign and an exactly representable magnitude."""
        if mag == 0:
            return sign << (self.width - 1)
        e = floor_log2(mag)
        if e < self.emin:
            f = mag / Fraction(2) ** (self.emin - self.frac_w)
            assert f.denominator == 1
            return (sign << (self.width - 1)) | int(f)
        m = mag / Fraction(2) ** (e - self.frac_w)
        assert m.denominator == 1 and (1 << self.frac_w) <= m < (1 << self.p)
        return (sign << (self.width - 1)) | ((e + self.bias) << self.frac_w) | (int(m) - (1 << self.frac_w))

    def round(self, x, mode):
        """Rounds the nonzero exact value x once: (encoding, flags), tininess after rounding."""
        sign = 1 if x < 0 else 0
        mag = -x if sign else x
        e = floor_log2(mag)
        rounded = round_to_quantum(mag, Fraction(2) ** (max(e, self.emin) - self.frac_w), sign, mode)
        unbounded = round_to_quantum(mag, Fraction(2) ** (e - self.frac_w), sign, mode)
        inexact = rounded != mag
        flags = NX if inexact else 0
        if unbounded > self.max_value:
            up = mode == RNE or (mode == RUP and not sign) or (mode == RDN and sign)
            return (sign << (self.width - 1)) | (self.inf if up else self.max_finite), OF | NX
        if inexact and unbounded < Fraction(2) ** self.emin:
            flags |= UF
        return self.encode(sign, rounded), flags


def floor_log2(mag):
    e = mag.numerator.bit_length() - mag.denominator.bit_length()
    if Fraction(2) ** e > mag:
        e -= 1
    elif Fraction(2) ** (e + 1) <= mag:
        e += 1
    return e


def round_to_quantum(mag, quantum, sign, mode):
    n = mag / quantum
    low = n.numerator // n.denominator
    rest = n - low
    if rest == 0:
        up = False
    elif mode == RNE:
        up = rest > Fraction(1, 2) or (rest == Fraction(1, 2) and low & 1)
    elif mode == RTZ:
        up = False
    elif mode == RDN:
        up = bool(sign)
    else:
        up = not sign
    return (low + (1 if up else 0)) * quantum


def exact_reference(fmt, name, a, b, c, mode):
    """Result and flags of one opcode, computed on exact rationals."""
    sign_flip = fmt.sign_bit
    if name in ('FADD', 'FSUB'):
        y = b ^ sign_flip if name == 'FSUB' else b
        return add(fmt, a, y, mode)
    if name == 'FMUL':
        return mul(fmt, a, b, mode)
    x = a ^ sign_flip if name in ('FNMSUB', 'FNMADD') else a
    z = c ^ sign_flip if name in ('FMSUB', 'FNMADD') else c
    return fused(fmt, x, b, z, mode)


def add(fmt, x, y, mode):
    if fmt.is_nan(x) or fmt.is_nan(y):
        return fmt.canonical_nan, NV if (fmt.is_snan(x) or fmt.is_snan(y)) else 0
    if fmt.is_inf(x) and fmt.is_inf(y) and (x ^ y) & fmt.sign_bit:
        return fmt.canonical_nan, NV
    if fmt.is_inf(x):
        return x, 0
    if fmt.is_inf(y):
        return y, 0
    total = fmt.value(x) + fmt.value(y)
    if total == 0:
        if fmt.is_zero(x) and fmt.is_zero(y) and x == y:
            return x, 0
        return (fmt.sign_bit if mode == RDN else 0), 0
    return fmt.round(total, mode)


def mul(fmt, x, y, mode):
    if fmt.is_nan(x) or fmt.is_nan(y):
        return fmt.canonical_nan, NV if (fmt.is_snan(x) or fmt.is_snan(y)) else 0
    sign = (x ^ y) & fmt.sign_bit
    if (fmt.is_inf(x) and fmt.is_zero(y)) or (fmt.is_zero(x) and fmt.is_inf(y)):
        return fmt.canonical_nan, NV
    if fmt.is_inf(x) or fmt.is_inf(y):
        return sign | fmt.inf, 0
    product = fmt.value(x) * fmt.value(y)
    if product == 0:
        return sign, 0
    return fmt.round(product, mode)


def fused(fmt, x, y, z, mode):
    # zero times infinity is invalid also with a quiet NaN addend
    zero_inf = (fmt.is_inf(x) and fmt.is_zero(y)) or (fmt.is_zero(x) and fmt.is_inf(y))
    if any(fmt.is_nan(v) for v in (x, y, z)) or zero_inf:
        invalid = zero_inf or any(fmt.is_snan(v) for v in (x, y, z))
        return fmt.canonical_nan, NV if invalid else 0
    product_sign = (x ^ y) & fmt.sign_bit
    if fmt.is_inf(x) or fmt.is_inf(y):
        if fmt.is_inf(z) and (z & fmt.sign_bit) != product_sign:
            return fmt.canonical_nan, NV
        return product_sign | fmt.inf, 0
    if fmt.is_inf(z):
        return z, 0
    product = fmt.value(x) * fmt.value(y)
    total = product + fmt.value(z)
    if total == 0:
        if product == 0 and fmt.is_zero(z) and product_sign == (z & fmt.sign_bit):
            return z, 0
        return (fmt.sign_bit if mode == RDN else 0), 0
    return fmt.round(total, mode)


# SOFTFLOAT FOR BINARY32
BINARY32 = Format(8, 23)
SF_MODES = {RNE: sf.RoundingMode.NEAR_EVEN, RTZ: sf.RoundingMode.MIN_MAG,
            RDN: sf.RoundingMode.MIN, RUP: sf.RoundingMode.MAX}
SF_FLAGS = [(sf.ExceptionFlag.INEXACT, NX), (sf.ExceptionFlag.UNDERFLOW, UF),
            (sf.ExceptionFlag.OVERFLOW, OF), (sf.ExceptionFlag.INFINITE, DZ),
            (sf.ExceptionFlag.INVALID, NV)]


def softfloat_setup():
    """SoftFloat must detect tininess after rounding, as the FMA does."""
    sf.set_tininess_mode(sf.TininessMode.AFTER_ROUNDING)
    assert sf.get_tininess_mode() == sf.TininessMode.AFTER_ROUNDING


def _f32(bits):
    return sf.Float32.from_bytes(bits.to_bytes(4, 'big'))


def softfloat_reference(name, a, b, c, mode):
    """Result and flags of one binary32 opcode from SoftFloat; NaN results become canonical."""
    sf.set_rounding_mode(SF_MODES[mode])
    sf.set_exception_flags(0)
    flip = BINARY32.sign_bit
    if name == 'FADD':
        r = sf.f32_add(_f32(a), _f32(b))
    elif name == 'FSUB':
        r = sf.f32_sub(_f32(a), _f32(b))
    elif name == 'FMUL':
        r = sf.f32_mul(_f32(a), _f32(b))
    else:
        # negating an operand is exact, so these give -(a * b) and -c exactly
        x = a ^ flip if name in ('FNMSUB', 'FNMADD') else a
        z = c ^ flip if name in ('FMSUB', 'FNMADD') else c
        r = sf.f32_mul_add(_f32(x), _f32(b), _f32(z))
    raised = sf.get_exception_flags()
    flags = 0
    for flag, bit in SF_FLAGS:
        if raised & flag:
            flags |= bit
    bits = int.from_bytes(r.to_bytes(), 'big')
    if BINARY32.is_nan(bits):
        bits = BINARY32.canonical_nan
    return bits, flags
