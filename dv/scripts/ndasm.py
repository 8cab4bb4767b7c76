#!/usr/bin/env python3
"""Bundle assembler for Naha-DSP test programs.

Usage: ndasm.py SOURCE [-o IMAGE] [-m MAP]

A bundle is one line, with its syllables separated by '|', or a group in
braces with one syllable per line. Every syllable starts with its slot
(A0: to A3:, L0:, L1:, L2:, B:), and the assembler sets the stop bit on the last
syllable of the bundle. Comments start with ';' or '//'. Numbers are
decimal or 0x hex, and operands may be expressions of numbers, labels and
.equ names with + - * << >> & | and parentheses.

    start:
    { A0: add r5, r1, r2 o3>A1
      A1: add r5, r1, r2 d3>A0 }
    A0: mac a2, r4, r6 o0>A2 uns1 | L0: ld.d r8, p1+=8 | B: bnop

Arithmetic: "OP dst, src1, src2[, src3]". Registers are r0 to r63 and
accumulators a0 to a7. A number (optionally after '#') in place of src2
sets the imm bit. The pair fields are written either as o<RefReg>><slot>
(original) and d<RefReg>><slot> (duplicate), or as mod=M ref=R fu=F.
ctl is set with ctl=N or with the flags uns1 uns2 neg zero q31 (MAC) and
rnd=N sat=N (EXTR). EXTR takes its shift amount as a plain number:
"extr r5, a0, 15 rnd=1 sat=2". ACCR and ACCRH are "accr r5, a0".
FMA opcodes take their rounding mode as one of rne rtz rdn rup dyn, or as
rm=NAME or rm=N (N 4 to 6 for illegal encodings), RNE when left out:
"fmadd r5, r1, r2, r3 rdn o2>A1".

Load-store: ld.SIZE and st.SIZE with SIZE b, h, w, d, or bu, hu for
zero-extended loads. The address is "pN, OFF" (offset), "pN+=OFF"
(post-increment), "pN+=mK" (post-modify) or "pN+mK" (indexed), followed
by "circ" for circular update. Also "pset KIND, rS", "pseti KIND, IMM",
"pget rD, KIND" with KIND p0..p7, m0..m7, b0..b7, l0..l7, and "lnop".

Branch slot: "br LABEL", "br.COND rS, LABEL" (eqz nez ltz gez gtz lez),
"jr rS", "call rD, LABEL", "callr rD, rS", "loop0 END, COUNT" or
"loop1 END, rS" (END labels the last bundle of the body), "csrr rD, CSR",
"csrw CSR, rS", "rte", "sync", "halt", "trap CODE", "trfdrop DEPTH",
"bnop". CSRs go by their names or numbers.

Directives: .org ADDR, .equ NAME, VALUE, .align N, .byte, .half, .word,
.dword (values), .float (decimal numbers as binary32), .space N, and
.syl VALUE for a raw 48-bit syllable
(stop bit included by the writer), used for illegal encodings.
.include "FILE" reads FILE, relative to the file that names it, in place.

The image has one line per 64-bit word that the source touches:
"AAAAAAAA DDDDDDDDDDDDDDDD" in hex, address 8-byte aligned, bytes not
given in the source are zero. The map lists "NAME ADDRESS" per label.
"""

import argparse
import ast
import os
import re
import struct
import sys

ALU_SHF_MAC = {
    'add': 0x01, 'sub': 0x02, 'adds': 0x03, 'subs': 0x04, 'and': 0x05,
    'or': 0x06, 'xor': 0x07, 'andn': 0x08, 'cmpeq': 0x09, 'cmplt': 0x0a,
    'cmpltu': 0x0b, 'min': 0x0c, 'max': 0x0d, 'minu': 0x0e, 'maxu': 0x0f,
    'abs': 0x10, 'abss': 0x11, 'sel': 0x12, 'add2': 0x13, 'sub2': 0x14,
    'adds2': 0x15, 'subs2': 0x16, 'lui': 0x17, 'fmadd': 0x18,
    'fmsub': 0x19, 'fnmsub': 0x1a, 'fnmadd': 0x1b, 'fadd': 0x1c,
    'fsub': 0x1d, 'fmul': 0x1e, 'sll': 0x20, 'srl': 0x21,
    'sra': 0x22, 'ror': 0x23, 'slls': 0x24, 'sll2': 0x25, 'srl2': 0x26,
    'sra2': 0x27, 'slls2': 0x28, 'cls': 0x29, 'clz': 0x2a, 'mul': 0x30,
    'mul2q': 0x31, 'cmulq': 0x32, 'mac': 0x33, 'mac2s': 0x34,
    'cmacr': 0x35, 'cmaci': 0x36, 'mac32': 0x37, 'mul32': 0x38,
    'accw': 0x39, 'accr': 0x3a, 'accrh': 0x3b, 'extr': 0x3c,
}
ACC_DST = {'mac', 'mac2s', 'cmacr', 'cmaci', 'mac32', 'accw'}
ACC_SRC = {'accr', 'accrh', 'extr'}
UNARY = {'abs', 'abss', 'cls', 'clz'}
MAC_FLAGS = {'uns1': 1, 'uns2': 2, 'neg': 4, 'zero': 8, 'q31': 16}
ROUNDING = {'rne': 0, 'rtz': 1, 'rdn': 2, 'rup': 3, 'dyn': 7}

SIZES = {'b': 0, 'h': 1, 'w': 2, 'd': 3}
CONDS = {'al': 0, 'eqz': 1, 'nez': 2, 'ltz': 3, 'gez': 4, 'gtz': 5, 'lez': 6}
KINDS = {'p': 0, 'm': 1, 'b': 2, 'l': 3}
SLOTS = {'A0': 0, 'A1': 1, 'A2': 2, 'A3': 3, 'L0': 4, 'L1': 5, 'B': 6, 'L2': 7}
CSRS = {
    'status': 0x000, 'epc': 0x001, 'cause': 0x002, 'tvec': 0x003,
    'tval': 0x004, 'estatus': 0x005, 'mcause': 0x006, 'flags': 0x007,
    'scratch': 0x008, 'frm': 0x009, 'ls0': 0x010, 'le0': 0x011, 'lc0': 0x012,
    'ls1': 0x013, 'le1': 0x014, 'lc1': 0x015, 'faultvec': 0x020,
    'trfopen': 0x022, 'cycle': 0x030, 'cycleh': 0x031, 'retired': 0x032,
    'bankstall': 0x033, 'ecccount': 0x040, 'hartid': 0x0ff,
    'faultperm': 0x021, 'votecfg': 0x023, 'leakperiod': 0x024,
    'bucket0': 0x028, 'bucket1': 0x029, 'bucket2': 0x02a, 'bucket3': 0x02b,
    'flogstat': 0x02c, 'flogsel': 0x02d,
}
CSRS.update({f'flogword{w}': 0x060 + w for w in range(11)})
CSRS.update({f'lsbucket{l}': 0x025 + l for l in range(3)})
CSRS.update({f'gencount{k}': 0x0a0 + k for k in range(6)})
CSRS.update({f'faultcount{n}_{c}': 0x050 + 4 * n + c for n in range(4) for c in range(4)})


class AsmError(Exception):
    pass


def field(value, lsb, width, what):
    if value < 0 or value >= (1 << width):
        raise AsmError(f'{what} {value} does not fit in {width} bits')
    return value << lsb


def sfield(value, lsb, width, what):
    if value < -(1 << (width - 1)) or value >= (1 << (width - 1)):
        raise AsmError(f'{what} {value} does not fit in {width} signed bits')
    return (value & ((1 << width) - 1)) << lsb


class Assembler:
    def __init__(self):
        self.symbols = {}
        self.labels = {}
        self.image = {}
        self.final = False

    # EXPRESSIONS
    def value(self, text):
        text = text.strip().lstrip('#')
        try:
            tree = ast.parse(text, mode='eval')
        except SyntaxError:
            raise AsmError(f'bad expression "{text}"')
        return self._eval(tree.body, text)

    def _eval(self, node, text):
        if isinstance(node, ast.Constant) and isinstance(node.value, int):
            return node.value
        if isinstance(node, ast.Name):
            if node.id in self.symbols:
                return self.symbols[node.id]
            if self.final:
                raise AsmError(f'undefined symbol "{node.id}"')
            return 0
        if isinstance(node, ast.UnaryOp) and isinstance(node.op, ast.USub):
            return -self._eval(node.operand, text)
        if isinstance(node, ast.UnaryOp) and isinstance(node.op, ast.Invert):
            return ~self._eval(node.operand, text)
        if isinstance(node, ast.BinOp):
            a = self._eval(node.left, text)
            b = self._eval(node.right, text)
            ops = {ast.Add: lambda: a + b, ast.Sub: lambda: a - b,
                   ast.Mult: lambda: a * b, ast.LShift: lambda: a << b,
                   ast.RShift: lambda: a >> b, ast.BitAnd: lambda: a & b,
                   ast.BitOr: lambda: a | b, ast.FloorDiv: lambda: a // b}
            for kind, fn in ops.items():
                if isinstance(node.op, kind):
                    return fn()
        raise AsmError(f'bad expression "{text}"')

    # OPERANDS
    @staticmethod
    def reg(text):
        m = re.fullmatch(r'r(\d+)', text.strip())
        if not m or int(m.group(1)) > 63:
            raise AsmError(f'expected a register, got "{text}"')
        return int(m.group(1))

    @staticmethod
    def acc(text):
        m = re.fullmatch(r'a([0-7])', text.strip())
        if not m:
            raise AsmError(f'expected an accumulator, got "{text}"')
        return int(m.group(1))

    @staticmethod
    def kind(text):
        m = re.fullmatch(r'([pmbl])([0-7])', text.strip())
        if not m:
            raise AsmError(f'expected a pointer-file register, got "{text}"')
        return KINDS[m.group(1)], int(m.group(2))

    def csr(self, text):
        text = text.strip()
        if text.lower() in CSRS:
            return CSRS[text.lower()]
        return self.value(text)

    # SYLLABLES
    def arith(self, slot, mnemonic, text):
        opcode = ALU_SHF_MAC[mnemonic]
        mod = ref = fu = None
        ctl = 0
        rnd = sat = 0
        rest = []
        for word in text.split():
            m = re.fullmatch(r'([od])(\d+)>A([0-3])', word)
            if m:
                mod = 0 if m.group(1) == 'o' else 1
                ref = int(m.group(2))
                fu = int(m.group(3))
            elif re.fullmatch(r'rm=\S+', word):
                val = word.split('=', 1)[1]
                ctl |= ROUNDING[val] if val in ROUNDING else self.value(val)
            elif re.fullmatch(r'(mod|ref|fu|ctl|rnd|sat)=\S+', word):
                key, val = word.split('=', 1)
                val = self.value(val)
                if key == 'mod':
                    mod = val
                elif key == 'ref':
                    ref = val
                elif key == 'fu':
                    fu = val
                elif key == 'ctl':
                    ctl |= val
                elif key == 'rnd':
                    rnd = val
                else:
                    sat = val
            elif word in MAC_FLAGS:
                ctl |= MAC_FLAGS[word]
            elif word in ROUNDING:
                ctl |= ROUNDING[word]
            else:
                rest.append(word)
        if mod is None or ref is None or fu is None:
            raise AsmError('arithmetic syllable without pair fields')
        ctl |= rnd | (sat << 2)
        operands = [o.strip() for o in ' '.join(rest).split(',') if o.strip()]
        dst = src1 = src2 = src3 = 0
        imm = None
        if mnemonic in ACC_DST:
            dst = self.acc(operands[0])
            src1 = self.reg(operands[1])
            if mnemonic != 'accw':
                src2 = self.reg(operands[2])
        elif mnemonic in ACC_SRC:
            dst = self.reg(operands[0])
            src1 = self.acc(operands[1])
            if mnemonic == 'extr':
                src2 = self.value(operands[2])
        elif mnemonic == 'lui':
            dst = self.reg(operands[0])
            imm = self.value(operands[1])
        else:
            dst = self.reg(operands[0])
            src1 = self.reg(operands[1])
            if mnemonic not in UNARY:
                if re.fullmatch(r'r\d+', operands[2]):
                    src2 = self.reg(operands[2])
                else:
                    imm = self.value(operands[2])
            if len(operands) > 3:
                src3 = self.reg(operands[3])

        syl = field(slot, 44, 3, 'slot') | field(opcode, 38, 6, 'opcode')
        syl |= field(dst, 32, 6, 'dst') | field(src1, 26, 6, 'src1')
        if imm is not None:
            syl |= 1 << 25
            syl |= sfield(imm if imm < (1 << 17) else imm - (1 << 18), 7, 18, 'immediate')
        else:
            syl |= field(src2, 19, 6, 'src2') | field(src3, 13, 6, 'src3')
            syl |= field(ctl, 7, 6, 'ctl')
        syl |= field(mod, 6, 1, 'mod') | field(ref, 2, 4, 'RefReg')
        syl |= field(fu, 0, 2, 'RefFU')
        return syl

    def lsu(self, slot, mnemonic, text):
        syl = field(slot, 44, 3, 'slot')
        operands = [o.strip() for o in text.split(',')] if text.strip() else []
        m = re.fullmatch(r'(ld|st)\.(b|h|w|d)(u?)', mnemonic)
        if m:
            opcode = 1 if m.group(1) == 'ld' else 2
            size = SIZES[m.group(2)]
            if m.group(3) and (opcode == 2 or size >= 2):
                raise AsmError('only byte and halfword loads can be unsigned')
            circ = 0
            tail = ','.join(operands[1:]).strip()
            if tail.endswith(' circ'):
                circ = 1
                tail = tail[:-5].strip()
            offset = mod = 0
            am = re.fullmatch(r'p([0-7])\s*\+=\s*m([0-7])', tail)
            if am:
                amode, ptr, mod = 2, int(am.group(1)), int(am.group(2))
            elif re.fullmatch(r'p([0-7])\s*\+\s*m([0-7])', tail):
                am = re.fullmatch(r'p([0-7])\s*\+\s*m([0-7])', tail)
                amode, ptr, mod = 3, int(am.group(1)), int(am.group(2))
            elif re.fullmatch(r'p([0-7])\s*\+=\s*(.+)', tail):
                am = re.fullmatch(r'p([0-7])\s*\+=\s*(.+)', tail)
                amode, ptr, offset = 1, int(am.group(1)), self.value(am.group(2))
            else:
                am = re.fullmatch(r'p([0-7])\s*(?:,\s*(.+))?', tail)
                if not am:
                    raise AsmError(f'bad address "{tail}"')
                amode, ptr = 0, int(am.group(1))
                offset = self.value(am.group(2)) if am.group(2) else 0
            syl |= field(opcode, 38, 6, 'opcode') | field(self.reg(operands[0]), 32, 6, 'reg')
            syl |= field(ptr, 29, 3, 'ptr') | field(size, 27, 2, 'size')
            syl |= field(1 if m.group(3) else 0, 26, 1, 'uns')
            syl |= field(amode, 24, 2, 'amode') | field(circ, 23, 1, 'circ')
            syl |= field(mod, 20, 3, 'mod') | sfield(offset, 0, 16, 'offset')
            return syl
        if mnemonic == 'pset':
            kind, index = self.kind(operands[0])
            return syl | (3 << 38) | field(self.reg(operands[1]), 32, 6, 'reg') | \
                (kind << 30) | (index << 27)
        if mnemonic == 'pget':
            kind, index = self.kind(operands[1])
            return syl | (5 << 38) | field(self.reg(operands[0]), 32, 6, 'reg') | \
                (kind << 30) | (index << 27)
        if mnemonic == 'pseti':
            kind, index = self.kind(operands[0])
            return syl | (4 << 38) | (kind << 36) | (index << 33) | \
                field(self.value(operands[1]) & 0xffffffff, 0, 32, 'imm32')
        if mnemonic == 'lnop':
            return syl | (6 << 38)
        raise AsmError(f'unknown load-store operation "{mnemonic}"')

    def branch(self, pc, mnemonic, text):
        syl = field(6, 44, 3, 'slot')
        operands = [o.strip() for o in text.split(',')] if text.strip() else []

        def offset(target):
            delta = self.value(target) - pc
            if delta % 2:
                raise AsmError('branch target is not parcel aligned')
            return sfield(delta // 2, 0, 24, 'branch offset')

        m = re.fullmatch(r'br(?:\.(\w+))?', mnemonic)
        if m:
            cond = CONDS[m.group(1) or 'al']
            if cond == 0:
                return syl | (1 << 38) | offset(operands[0])
            return syl | (1 << 38) | (cond << 35) | field(self.reg(operands[0]), 29, 6, 'rs') | \
                offset(operands[1])
        if mnemonic == 'jr':
            return syl | (2 << 38) | field(self.reg(operands[0]), 29, 6, 'rs')
        if mnemonic == 'call':
            return syl | (3 << 38) | field(self.reg(operands[0]), 29, 6, 'rd') | offset(operands[1])
        if mnemonic == 'callr':
            return syl | (4 << 38) | field(self.reg(operands[0]), 29, 6, 'rd') | \
                field(self.reg(operands[1]), 23, 6, 'rs')
        m = re.fullmatch(r'loop([01])', mnemonic)
        if m:
            syl |= (5 << 38) | (int(m.group(1)) << 37)
            delta = self.value(operands[0]) - pc
            if self.final and (delta <= 0 or delta % 2):
                raise AsmError('loop end must follow the LOOP bundle')
            syl |= field(max(delta, 0) // 2, 16, 12, 'loop end')
            if re.fullmatch(r'r\d+', operands[1]):
                return syl | (1 << 36) | field(self.reg(operands[1]), 29, 6, 'rs')
            return syl | field(self.value(operands[1]), 0, 16, 'loop count')
        if mnemonic == 'csrr':
            return syl | (6 << 38) | field(self.reg(operands[0]), 29, 6, 'rd') | \
                field(self.csr(operands[1]), 0, 12, 'csr')
        if mnemonic == 'csrw':
            return syl | (7 << 38) | field(self.reg(operands[1]), 29, 6, 'rs') | \
                field(self.csr(operands[0]), 0, 12, 'csr')
        simple = {'rte': 8, 'sync': 9, 'halt': 10, 'bnop': 13}
        if mnemonic in simple:
            return syl | (simple[mnemonic] << 38)
        if mnemonic == 'trap':
            return syl | (11 << 38) | field(self.value(operands[0]), 0, 16, 'trap code')
        if mnemonic == 'trfdrop':
            return syl | (12 << 38) | field(self.value(operands[0]), 0, 3, 'depth')
        raise AsmError(f'unknown branch-slot operation "{mnemonic}"')

    def syllable(self, pc, text):
        m = re.fullmatch(r'\s*(A[0-3]|L[0-2]|B)\s*:\s*([\w.]+)\s*(.*?)\s*', text)
        if not m:
            raise AsmError(f'syllable without a slot: "{text.strip()}"')
        slot = SLOTS[m.group(1)]
        mnemonic = m.group(2).lower()
        try:
            if slot < 4:
                if mnemonic not in ALU_SHF_MAC:
                    raise AsmError(f'unknown arithmetic operation "{mnemonic}"')
                return self.arith(slot, mnemonic, m.group(3))
            if slot == SLOTS['B']:
                return self.branch(pc, mnemonic, m.group(3))
            return self.lsu(slot, mnemonic, m.group(3))
        except (IndexError, KeyError, ValueError):
            raise AsmError(f'missing or bad operand in "{text.strip()}"')

    # OUTPUT
    def put(self, addr, data, size):
        for i in range(size):
            self.image[addr + i] = (data >> (8 * i)) & 0xff

    def words(self):
        result = {}
        for addr, byte in self.image.items():
            base = addr & ~7
            result[base] = result.get(base, 0) | (byte << (8 * (addr - base)))
        return sorted(result.items())

    # PASSES
    def statements(self, source):
        """Yield (line number, kind, payload) with braced groups joined."""
        group = None
        for number, raw in enumerate(source.splitlines(), 1):
            line = re.split(r';|//', raw, maxsplit=1)[0].strip()
            while True:
                m = re.match(r'([A-Za-z_]\w*)\s*:', line) if group is None else None
                if m and m.group(1) not in SLOTS:
                    yield number, 'label', m.group(1)
                    line = line[m.end():].strip()
                    continue
                break
            if not line:
                continue
            if group is not None:
                closing = line.endswith('}')
                body = line[:-1].strip() if closing else line
                if body:
                    group.extend(s for s in body.split('|') if s.strip())
                if closing:
                    yield group_line, 'bundle', group
                    group = None
                continue
            if line.startswith('{'):
                body = line[1:].strip()
                if body.endswith('}'):
                    yield number, 'bundle', [s for s in body[:-1].split('|') if s.strip()]
                else:
                    group = [s for s in body.split('|') if s.strip()]
                    group_line = number
                continue
            if line.startswith('.'):
                yield number, 'directive', line
                continue
            yield number, 'bundle', [s for s in line.split('|') if s.strip()]
        if group is not None:
            raise AsmError('unterminated bundle group')

    def run(self, source):
        for final in (False, True):
            self.final = final
            self.image = {}
            pc = 0
            for number, kind, payload in self.statements(source):
                try:
                    pc = self.statement(pc, kind, payload)
                except AsmError as err:
                    raise AsmError(f'line {number}: {err}')

    def statement(self, pc, kind, payload):
        if kind == 'label':
            if not self.final and payload in self.labels:
                raise AsmError(f'label "{payload}" defined twice')
            self.labels[payload] = pc
            self.symbols[payload] = pc
            return pc
        if kind == 'bundle':
            if len(payload) > 7:
                raise AsmError('more than seven syllables')
            for i, text in enumerate(payload):
                syl = self.syllable(pc, text)
                if i == len(payload) - 1:
                    syl |= 1 << 47
                self.put(pc + 6 * i, syl, 6)
            return pc + 6 * len(payload)
        name, _, rest = payload.partition(' ')
        args = [a.strip() for a in rest.split(',')] if rest.strip() else []
        sizes = {'.byte': 1, '.half': 2, '.word': 4, '.dword': 8}
        if name == '.org':
            return self.value(args[0])
        if name == '.equ':
            self.symbols[args[0]] = self.value(args[1])
            return pc
        if name == '.align':
            n = self.value(args[0])
            return (pc + n - 1) // n * n
        if name == '.space':
            n = self.value(args[0])
            self.put(pc, 0, n)
            return pc + n
        if name in sizes:
            size = sizes[name]
            for arg in args:
                self.put(pc, self.value(arg) & ((1 << (8 * size)) - 1), size)
                pc += size
            return pc
        if name == '.float':
            for arg in args:
                self.put(pc, struct.unpack('<I', struct.pack('<f', float(arg)))[0], 4)
                pc += 4
            return pc
        if name == '.syl':
            for arg in args:
                self.put(pc, self.value(arg) & ((1 << 48) - 1), 6)
                pc += 6
            return pc
        raise AsmError(f'unknown directive "{name}"')


def read_source(path, depth=0):
    """Return the text of path with every .include line replaced by its file."""
    if depth > 8:
        raise AsmError(f'{path}: includes nested too deep')
    with open(path) as f:
        lines = f.read().splitlines()
    text = []
    for line in lines:
        m = re.match(r'\s*\.include\s+"([^"]+)"\s*(;.*|//.*)?$', line)
        if m:
            name = os.path.join(os.path.dirname(path), m.group(1))
            text.append(read_source(name, depth + 1))
        else:
            text.append(line)
    return '\n'.join(text)


def main():
    parser = argparse.ArgumentParser(description='Naha-DSP bundle assembler')
    parser.add_argument('source')
    parser.add_argument('-o', '--output', help='image file (default: stdout)')
    parser.add_argument('-m', '--map', help='label map file')
    args = parser.parse_args()

    asm = Assembler()
    try:
        asm.run(read_source(args.source))
    except (AsmError, OSError) as err:
        sys.exit(f'{args.source}: {err}')

    lines = [f'{addr:08x} {data:016x}\n' for addr, data in asm.words()]
    if args.output:
        with open(args.output, 'w') as f:
            f.writelines(lines)
    else:
        sys.stdout.writelines(lines)
    if args.map:
        with open(args.map, 'w') as f:
            for name, addr in sorted(asm.labels.items(), key=lambda item: item[1]):
                f.write(f'{name} {addr:08x}\n')


if __name__ == '__main__':
    main()
