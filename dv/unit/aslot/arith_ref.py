OPS = {
    'ADD': 0x01, 'SUB': 0x02, 'ADDS': 0x03, 'SUBS': 0x04, 'AND': 0x05, 'OR': 0x06,
    'XOR': 0x07, 'ANDN': 0x08, 'CMPEQ': 0x09, 'CMPLT': 0x0a, 'CMPLTU': 0x0b,
    'MIN': 0x0c, 'MAX': 0x0d, 'MINU': 0x0e, 'MAXU': 0x0f, 'ABS': 0x10, 'ABSS': 0x11,
    'SEL': 0x12, 'ADD2': 0x13, 'SUB2': 0x14, 'ADDS2': 0x15, 'SUBS2': 0x16, 'LUI': 0x17,
    'SLL': 0x20, 'SRL': 0x21, 'SRA': 0x22, 'ROR': 0x23, 'SLLS': 0x24, 'SLL2': 0x25,
    'SRL2': 0x26, 'SRA2': 0x27, 'SLLS2': 0x28, 'CLS': 0x29, 'CLZ': 0x2a,
    'MUL': 0x30, 'MUL2Q': 0x31, 'CMULQ': 0x32, 'MAC': 0x33, 'MAC2S': 0x34,
    'CMACR': 0x35, 'CMACI': 0x36, 'MAC32': 0x37, 'MUL32': 0x38, 'ACCW': 0x39,
    'ACCR': 0x3a, 'ACCRH': 0x3b, 'EXTR': 0x3c,
}
UNS1, UNS2, NEG, ZERO, Q31 = 1, 2, 4, 8, 16
TWO_PASS = {'CMULQ', 'MAC32', 'MUL32'}
LONG = {'MAC32', 'MUL32'}
GUARD = 8


def mask(w):
    return (1 << w) - 1


def sx(v, w):
    v &= mask(w)
    return v - (1 << w) if v >> (w - 1) else v


class Ref:
    def __init__(self, xlen):
        self.x, self.h, self.a = xlen, xlen // 2, xlen + GUARD
        self.flag = 0

    def sat(self, v, w):
        lo, hi = -(1 << (w - 1)), (1 << (w - 1)) - 1
        if v < lo or v > hi:
            self.flag = 1
            return lo if v < lo else hi
        return v

    def lanes(self, v):
        return [(v >> (k * self.h)) & mask(self.h) for k in range(2)]

    def pack(self, lo, hi):
        return (lo & mask(self.h)) | ((hi & mask(self.h)) << self.h)

    def latency_stage(self, name):
        """Stage whose register first holds the final result: 2 E2, 4 E4, 5 C."""
        if OPS[name] < 0x30:
            return 2
        return 5 if name in LONG else 4

    def run(self, name, s1, s2, s3, acc, ctl, amount):
        """Returns (result as an unsigned AccW-bit value, flags)."""
        self.flag = 0
        x, h = self.x, self.h
        r = self.alu(name, s1, s2, s3) if OPS[name] < 0x20 else (
            self.shf(name, s1, s2) if OPS[name] < 0x30 else
            self.mac(name, s1, s2, acc, ctl, amount))
        return r & mask(self.a), self.flag

    def alu(self, n, s1, s2, s3):
        x, h = self.x, self.h
        a, b = sx(s1, x), sx(s2, x)
        lanes = list(zip(self.lanes(s1), self.lanes(s2)))
        table = {
            'ADD': lambda: s1 + s2, 'SUB': lambda: s1 - s2,
            'ADDS': lambda: self.sat(a + b, x), 'SUBS': lambda: self.sat(a - b, x),
            'AND': lambda: s1 & s2, 'OR': lambda: s1 | s2, 'XOR': lambda: s1 ^ s2,
            'ANDN': lambda: s1 & ~s2, 'CMPEQ': lambda: int(s1 == s2),
            'CMPLT': lambda: int(a < b), 'CMPLTU': lambda: int(s1 < s2),
            'MIN': lambda: min(a, b), 'MAX': lambda: max(a, b),
            'MINU': lambda: min(s1, s2), 'MAXU': lambda: max(s1, s2),
            'ABS': lambda: abs(a), 'ABSS': lambda: self.sat(abs(a), x),
            'SEL': lambda: s1 if s3 else s2,
            'ADD2': lambda: self.pack(*[p + q for p, q in lanes]),
            'SUB2': lambda: self.pack(*[p - q for p, q in lanes]),
            'ADDS2': lambda: self.pack(*[self.sat(sx(p, h) + sx(q, h), h) for p, q in lanes]),
            'SUBS2': lambda: self.pack(*[self.sat(sx(p, h) - sx(q, h), h) for p, q in lanes]),
            'LUI': lambda: (s2 & mask(h)) << h,
        }
        return table[n]() & mask(x)

    def shf(self, n, s1, s2):
        x, h = self.x, self.h
        k, kl = s2 & (x - 1), s2 & (h - 1)
        a = sx(s1, x)
        ls = self.lanes(s1)
        if n == 'CLS':
            top, count = (s1 >> (x - 1)) & 1, 0
            for i in range(x - 2, -1, -1):
                if (s1 >> i) & 1 != top:
                    break
                count += 1
            return count
        if n == 'CLZ':
            return x - s1.bit_length()
        table = {
            'SLL': lambda: s1 << k, 'SRL': lambda: s1 >> k, 'SRA': lambda: a >> k,
            'ROR': lambda: (s1 >> k) | (s1 << (x - k)), 'SLLS': lambda: self.sat(a << k, x),
            'SLL2': lambda: self.pack(*[v << kl for v in ls]),
            'SRL2': lambda: self.pack(*[v >> kl for v in ls]),
            'SRA2': lambda: self.pack(*[sx(v, h) >> kl for v in ls]),
            'SLLS2': lambda: self.pack(*[self.sat(sx(v, h) << kl, h) for v in ls]),
        }
        return table[n]() & mask(x)

    def mac(self, n, s1, s2, acc, ctl, amount):
        x, h, aw = self.x, self.h, self.a
        e1 = (lambda v, w: v & mask(w)) if ctl & UNS1 else sx
        e2 = (lambda v, w: v & mask(w)) if ctl & UNS2 else sx
        lo1, hi1 = self.lanes(s1)
        lo2, hi2 = self.lanes(s2)

        def p(u, v):
            return e1(u, h) * e2(v, h)

        def q15(v):
            return self.sat((v + (1 << (h - 2))) >> (h - 1), h)

        def accumulate(t):
            base = 0 if ctl & ZERO else sx(acc, aw)
            return self.sat(base - t if ctl & NEG else base + t, aw)

        big = e1(s1, x) * e2(s2, x)
        bigq = (big + (1 << (x - 2))) >> (x - 1)
        if n == 'MUL':
            return p(lo1, lo2) & mask(x)
        if n == 'MUL2Q':
            return self.pack(q15(p(lo1, lo2)), q15(p(hi1, hi2)))
        if n == 'CMULQ':
            return self.pack(q15(p(lo1, lo2) - p(hi1, hi2)), q15(p(lo1, hi2) + p(hi1, lo2)))
        if n == 'MAC':
            return accumulate(p(lo1, lo2))
        if n == 'MAC2S':
            return accumulate(p(lo1, lo2) + p(hi1, hi2))
        if n == 'CMACR':
            return accumulate(p(lo1, lo2) - p(hi1, hi2))
        if n == 'CMACI':
            return accumulate(p(lo1, hi2) + p(hi1, lo2))
        if n == 'MAC32':
            return accumulate(bigq if ctl & Q31 else big)
        if n == 'MUL32':
            return (self.sat(bigq, x) if ctl & Q31 else big) & mask(x)
        if n == 'ACCW':
            return accumulate(e1(s1, x))
        if n == 'ACCR':
            return acc & mask(x)
        if n == 'ACCRH':
            return sx(acc >> x, GUARD) & mask(x)
        if n == 'EXTR':
            return self.extr(sx(acc, aw), amount, ctl) & mask(x)
        raise ValueError(n)

    def extr(self, v, amount, ctl):
        rnd, satm = ctl & 3, (ctl >> 2) & 3
        q, rem = v >> amount, v & mask(amount)
        half = 1 << amount  # compare 2 * rem against 2^n to avoid fractions
        if rnd == 1 and 2 * rem >= half and amount > 0:
            q += 1
        elif rnd == 2 and amount > 0 and (2 * rem > half or (2 * rem == half and q & 1)):
            q += 1
        if satm == 1:
            return self.sat(q, self.x)
        if satm == 2:
            return self.sat(q, self.h)
        return q
