#!/usr/bin/env python3
"""Random legal bundle programs for the Naha-DSP core.

Usage: randprog.py --seed N [--bundles M] [--faultvec MASK] [--votecfg VALUE]
                   [--external] [-o FILE]
       randprog.py --seed N --pick flip|stuck|genflip|genstuck IMAGE --ndrun NDRUN

The program is assembler source for ndasm.py. It mixes same-bundle and
split pairs of ALU, shifter and MAC operations, loads and stores of the
three load-store slots into a DTCM area, short hardware loops and forward branches, and ends by storing
every register and accumulator, then HALT. The same seed always gives the
same program. With --faultvec the body runs with that FAULTVEC, and no pair
is placed with both members marked, so errOpc steering is exercised without
a machine check. With --external, at most one load or store per bundle
goes to a ring buffer behind the AXI master. With --votecfg the program
writes VOTECFG first.

--pick chooses one fault for a program that is already assembled and
prints it as a +INJ0 setting. A flip takes an ALU or shifter result that
the reference model's trace shows written, in a bundle at least eight
commits after the last jump in the trace's PCs (a LOOP setup or a
mispredicted fall-through does not show as one), whose value the trace
has not shown before, and hits either member of a same-bundle pair or
the duplicate of a split pair. A stuck-at takes any operator net and
value.

genflip flips one address or updated-pointer bit of one generator (the
AGU or the checker of the access) in a load or store whose address, worked
out from the pointer writes of the trace, no access of its slot has had
before, under the same distance from a jump. genstuck holds one address or
pointer bit that DTCM accesses change, in the result of one of the six
generators, at 0 or 1 from the start.
"""

import argparse
import random
import re
import subprocess

ALU_BINARY = ['add', 'sub', 'adds', 'subs', 'and', 'or', 'xor', 'andn', 'cmpeq',
              'cmplt', 'cmpltu', 'min', 'max', 'minu', 'maxu', 'add2', 'sub2',
              'adds2', 'subs2']
ALU_UNARY = ['abs', 'abss']
SHF_BINARY = ['sll', 'srl', 'sra', 'ror', 'slls', 'sll2', 'srl2', 'sra2', 'slls2']
SHF_UNARY = ['cls', 'clz']
MAC_REG = ['mul', 'mul2q', 'cmulq', 'mul32']
MAC_ACC = ['mac', 'mac2s', 'cmacr', 'cmaci', 'mac32', 'accw']
MAC_READ = ['accr', 'accrh', 'extr']
LONG_MAC = {'cmulq', 'mac32', 'mul32'}

NUM_REGS = 48  # r1 to r47 are random, the rest stays free
DATA_BASE = 0x22000
DATA_BYTES = 0x2000
RING_BYTES = 256
OUT_BASE = 0x24000
EXT_BASE = 0x80000000


class Operation:
    def __init__(self, mnemonic, dst, sources, acc_read, text, mac):
        self.mnemonic = mnemonic
        self.dst = dst            # ('r', n) or ('a', n)
        self.sources = sources    # register numbers
        self.acc_read = acc_read  # accumulator number or None
        self.text = text          # operand text
        self.mac = mac


def op_class(mnemonic):
    if mnemonic in ALU_BINARY + ALU_UNARY + ['sel', 'lui']:
        return 0
    if mnemonic in SHF_BINARY + SHF_UNARY:
        return 1
    return 2


class Generator:
    def __init__(self, seed, faultvec=0, external=False, votecfg=None):
        self.rng = random.Random(seed)
        self.faultvec = faultvec
        self.votecfg = votecfg
        self.external = external
        # a class is usable when some slot pair does not have both members marked
        self.class_usable = {}
        for name, cls in (('alu', 0), ('shf', 1), ('mac', 2)):
            clean = [s for s in range(4) if not (faultvec >> (4 * s + cls)) & 1]
            self.class_usable[name] = len(clean) >= 1
        self.lines = []
        self.open = {}           # RefReg -> (operation, slot, bundles left)
        self.unchecked = set()   # ('r', n) or ('a', n)
        self.frozen = set()      # register sources of open pairs
        self.frozen_accs = set()  # accumulator sources of open pairs
        self.long_mac_slots = set()
        self.label_count = 0

    # OPERATIONS
    def reg(self, avoid=()):
        choices = [r for r in range(1, NUM_REGS)
                   if ('r', r) not in self.unchecked and r not in avoid]
        return self.rng.choice(choices)

    def dst_reg(self, avoid=()):
        choices = [r for r in range(1, NUM_REGS)
                   if ('r', r) not in self.unchecked and r not in self.frozen and r not in avoid]
        return self.rng.choice(choices) if choices else None

    def acc(self, avoid=(), write=False):
        choices = [a for a in range(8) if ('a', a) not in self.unchecked and a not in avoid
                   and not (write and a in self.frozen_accs)]
        return self.rng.choice(choices) if choices else None

    def operation(self, busy_regs, busy_accs, allow_mac):
        rng = self.rng
        kinds = ['alu', 'alu', 'alu', 'shf', 'shf'] + (['mac'] * 3 if allow_mac else [])
        kinds = [k for k in kinds if self.class_usable[k]]
        if not kinds:
            return None
        kind = rng.choice(kinds)
        if kind != 'mac':
            dst = self.dst_reg(busy_regs)
            if dst is None:
                return None
            s1 = self.reg()
            if kind == 'alu':
                mnemonic = rng.choice(ALU_BINARY * 3 + ALU_UNARY + ['sel', 'lui'])
            else:
                mnemonic = rng.choice(SHF_BINARY * 2 + SHF_UNARY)
            if mnemonic in ALU_UNARY + SHF_UNARY:
                return Operation(mnemonic, ('r', dst), [s1], None, f'r{dst}, r{s1}', False)
            if mnemonic == 'lui':
                imm = rng.randrange(0, 0x10000)
                return Operation(mnemonic, ('r', dst), [], None, f'r{dst}, 0x{imm:x}', False)
            if rng.random() < 0.25 and mnemonic != 'sel':
                imm = rng.randrange(-0x20000, 0x20000)
                return Operation(mnemonic, ('r', dst), [s1], None, f'r{dst}, r{s1}, {imm}', False)
            s2 = self.reg()
            if mnemonic == 'sel':
                s3 = self.reg()
                return Operation(mnemonic, ('r', dst), [s1, s2, s3], None,
                                 f'r{dst}, r{s1}, r{s2}, r{s3}', False)
            return Operation(mnemonic, ('r', dst), [s1, s2], None, f'r{dst}, r{s1}, r{s2}', False)

        flags = [f for f in ['uns1', 'uns2'] if rng.random() < 0.2]
        group = rng.choice(['reg', 'acc', 'acc', 'read'])
        if group == 'reg':
            dst = self.dst_reg(busy_regs)
            if dst is None:
                return None
            mnemonic = rng.choice(MAC_REG)
            if mnemonic == 'mul32' and rng.random() < 0.5:
                flags.append('q31')
            s1, s2 = self.reg(), self.reg()
            return Operation(mnemonic, ('r', dst), [s1, s2], None,
                             f'r{dst}, r{s1}, r{s2} ' + ' '.join(flags), True)
        if group == 'acc':
            a = self.acc(busy_accs, write=True)
            if a is None:
                return None
            mnemonic = rng.choice(MAC_ACC)
            flags += [f for f in ['neg', 'zero'] if rng.random() < 0.2]
            if mnemonic == 'mac32' and rng.random() < 0.5:
                flags.append('q31')
            s1 = self.reg()
            read = None if 'zero' in flags else a
            if mnemonic == 'accw':
                return Operation(mnemonic, ('a', a), [s1], read, f'a{a}, r{s1} ' + ' '.join(flags), True)
            s2 = self.reg()
            return Operation(mnemonic, ('a', a), [s1, s2], read,
                             f'a{a}, r{s1}, r{s2} ' + ' '.join(flags), True)
        a = self.acc()
        dst = self.dst_reg(busy_regs)
        if a is None or dst is None:
            return None
        mnemonic = rng.choice(MAC_READ)
        if mnemonic == 'extr':
            shift = rng.choice([0, 1, 15, 16, 20, 31, 39, 40])
            text = f'r{dst}, a{a}, {shift} rnd={rng.randrange(4)} sat={rng.randrange(4)}'
        else:
            text = f'r{dst}, a{a}'
        return Operation(mnemonic, ('r', dst), [], a, text, True)

    # BUNDLES
    def both_marked(self, slot, partner, mnemonic):
        cls = op_class(mnemonic)
        return all((self.faultvec >> (4 * s + cls)) & 1 for s in (slot, partner))

    def mac_pair(self):
        """A slot pair for a MAC-class pair that is not marked twice, or None."""
        for slot, partner in [(0, 1), (2, 3), (1, 2), (3, 0), (0, 2), (1, 3), (1, 0), (3, 2)]:
            if not self.both_marked(slot, partner, 'mac'):
                return slot, partner
        return None

    def free_refreg(self, used):
        choices = [e for e in range(16) if e not in self.open and e not in used]
        return self.rng.choice(choices) if choices else None

    def bundle(self, allow_split=True, max_arith=4):
        """Emit one bundle; returns its syllables."""
        rng = self.rng
        syllables = []
        free_slots = [0, 1, 2, 3]
        used_refs = set()
        writes = set()
        busy_regs, busy_accs = set(), set()
        long_mac_next = set()

        # duplicates that are due or chosen now
        for ref, (op, slot, left) in list(self.open.items()):
            if left > 1 and rng.random() < 0.5:
                continue
            candidates = [s for s in free_slots if s != slot and
                          not (op.mac and s in self.long_mac_slots) and
                          not self.both_marked(slot, s, op.mnemonic)]
            if not candidates:
                continue
            dup_slot = rng.choice(candidates)
            free_slots.remove(dup_slot)
            syllables.append(f'A{dup_slot}: {op.mnemonic} {op.text} d{ref}>A{slot}')
            used_refs.add(ref)
            writes.add(op.dst)
            if op.dst[0] == 'r':
                busy_regs.add(op.dst[1])
            else:
                busy_accs.add(op.dst[1])
            if op.mnemonic in LONG_MAC:
                long_mac_next.add(dup_slot)
            del self.open[ref]
            self.closing.append(op)

        # new pairs
        while len(free_slots) >= 1 and len(syllables) < max_arith and rng.random() < 0.8:
            ref = self.free_refreg(used_refs)
            if ref is None:
                break
            split = allow_split and (len(free_slots) == 1 or rng.random() < 0.35)
            if not split and len(free_slots) < 2:
                break
            mac_ok = [s for s in free_slots if s not in self.long_mac_slots]
            op = self.operation(busy_regs, busy_accs, allow_mac=len(mac_ok) >= (1 if split else 2))
            if op is None:
                break
            pool = mac_ok if op.mac else free_slots
            if split and (set(op.sources) & busy_regs or op.acc_read in busy_accs):
                break
            if split:
                # the duplicate must read the same sources, so nothing else in
                # this bundle may write them
                busy_regs.update(op.sources)
                if op.acc_read is not None:
                    busy_accs.add(op.acc_read)
                slot = rng.choice(pool)
                partner = rng.choice([s for s in range(4) if s != slot])
                free_slots.remove(slot)
                syllables.append(f'A{slot}: {op.mnemonic} {op.text} o{ref}>A{partner}')
                self.opening.append((ref, op, slot))
                if op.mnemonic in LONG_MAC:
                    long_mac_next.add(slot)
            else:
                choices = [(a, b) for a in pool for b in pool
                           if a != b and not self.both_marked(a, b, op.mnemonic)]
                if not choices:
                    break
                slot, partner = rng.choice(choices)
                free_slots.remove(slot)
                free_slots.remove(partner)
                syllables.append(f'A{slot}: {op.mnemonic} {op.text} o{ref}>A{partner}')
                syllables.append(f'A{partner}: {op.mnemonic} {op.text} d{ref}>A{slot}')
                if op.mnemonic in LONG_MAC:
                    long_mac_next.update([slot, partner])
            used_refs.add(ref)
            if op.dst[0] == 'r':
                busy_regs.add(op.dst[1])
            else:
                busy_accs.add(op.dst[1])
        self.long_mac_slots = long_mac_next
        self.busy_regs = busy_regs
        return syllables

    def memory(self, busy_regs, in_loop):
        """Zero to three load-store syllables."""
        rng = self.rng
        syllables = []
        # at most one access per bundle goes to the AXI master (ring P4)
        external_slot = (rng.choice(['L0', 'L1', 'L2']) if self.external and rng.random() < 0.3
                         else None)
        for slot in ('L0', 'L1', 'L2'):
            if rng.random() < 0.45 and slot != external_slot:
                continue
            if slot != external_slot and rng.random() < 0.05:
                reg = self.dst_reg(busy_regs)
                if reg is not None:
                    busy_regs.add(reg)
                    kind = rng.choice('pmbl')
                    syllables.append(f'{slot}: pget r{reg}, {kind}{rng.randrange(8)}')
                continue
            size = rng.choice('bhwd')
            store = rng.random() < 0.4
            if size == 'd':
                pairs = [r for r in range(2, NUM_REGS - 1, 2)
                         if all(('r', x) not in self.unchecked for x in (r, r + 1))]
                if not store:
                    pairs = [r for r in pairs if r not in busy_regs and r + 1 not in busy_regs
                             and r not in self.frozen and r + 1 not in self.frozen]
                if not pairs:
                    continue
                reg = rng.choice(pairs)
                regs = {reg, reg + 1}
            else:
                reg = self.reg() if store else self.dst_reg(busy_regs)
                if reg is None:
                    continue
                regs = {reg}
            if not store:
                busy_regs |= regs
            bytes_ = {'b': 1, 'h': 2, 'w': 4, 'd': 8}[size]
            mnemonic = ('st.' if store else 'ld.') + size
            if not store and size in 'bh' and rng.random() < 0.5:
                mnemonic += 'u'
            # rings P2 (L0), P3 (L1) and P7 (L2) advance; P1 is a fixed base
            ring = {'L0': 2, 'L1': 3, 'L2': 7}[slot]
            mode = rng.choice(['offset', 'ring', 'ring', 'modify', 'indexed'] if not in_loop
                              else ['ring', 'modify', 'indexed'])
            if slot == external_slot:
                address = f'p4+={rng.choice([8, 16, -8])} circ'
            elif mode == 'offset':
                offset = rng.randrange(0, DATA_BYTES // bytes_) * bytes_ - DATA_BYTES // 2
                address = f'p1, {offset}'
            elif mode == 'ring':
                step = rng.choice([8, 16, 24, -8, -16])
                address = f'p{ring}+={step} circ'
            elif mode == 'modify':
                address = f'p{ring}+=m{ring} circ'
            else:
                address = f'p1+m{rng.choice([4, 5])}'
            syllables.append(f'{slot}: {mnemonic} r{reg}, {address}')
        return syllables

    # PROGRAM
    def step(self, in_loop=False, allow_split=True):
        self.closing = []
        self.opening = []
        syllables = self.bundle(allow_split=allow_split and not in_loop)
        syllables += self.memory(self.busy_regs, in_loop)
        if self.rng.random() < 0.04 and len(syllables) < 7:
            reg = self.dst_reg(self.busy_regs)
            if reg is not None:
                syllables.append(f'B: csrr r{reg}, {self.rng.choice(["flags", "retired", "trfopen"])}')
        if not syllables:
            syllables = ['L0: lnop']

        # state after the bundle
        for op in self.closing:
            self.unchecked.discard(op.dst)
        self.frozen = set()
        self.frozen_accs = set()
        for ref in list(self.open):
            op, slot, left = self.open[ref]
            self.open[ref] = (op, slot, left - 1)
        for ref, op, slot in self.opening:
            self.open[ref] = (op, slot, self.rng.randint(1, 3))
            self.unchecked.add(op.dst)
        for op, _, _ in self.open.values():
            self.frozen.update(op.sources)
            if op.acc_read is not None:
                self.frozen_accs.add(op.acc_read)
        return syllables

    def emit(self, syllables, label=None):
        if label:
            self.lines.append(f'{label}:')
        self.lines.append('{ ' + '\n  '.join(syllables) + ' }')

    def drain(self):
        while self.open:
            for ref in self.open:
                op, slot, _ = self.open[ref]
                self.open[ref] = (op, slot, 1)
            self.emit(self.step(allow_split=False))

    def label(self):
        self.label_count += 1
        return f'mark{self.label_count}'

    def program(self, bundles):
        rng = self.rng
        out = self.lines
        out += ['.equ DATA, 0x%x' % DATA_BASE, '.equ OUT, 0x%x' % OUT_BASE, '',
                '; REGISTERS AND POINTERS',
                '  L0: pseti p0, INIT | L1: pseti p1, DATA + 0x%x' % (DATA_BYTES // 2),
                '  L0: pseti p2, DATA | L1: pseti b2, DATA | L2: pseti p7, DATA + 0x%x'
                % (2 * RING_BYTES),
                '  L0: pseti p3, DATA + 0x%x | L1: pseti b3, DATA + 0x%x | L2: pseti b7, DATA + 0x%x'
                % (RING_BYTES, RING_BYTES, 2 * RING_BYTES),
                '  L0: pseti l2, %d | L1: pseti l3, %d | L2: pseti l7, %d'
                % (RING_BYTES, RING_BYTES, RING_BYTES),
                '  L0: pseti m2, 8 | L1: pseti m3, -16 | L2: pseti m7, 24',
                '  L0: pseti m4, %d | L1: pseti m5, %d' % (-0x100, 0x248),
                '  L0: pseti p4, 0x%x | L1: pseti b4, 0x%x' % (EXT_BASE, EXT_BASE),
                '  L0: pseti l4, %d' % RING_BYTES]
        # The mask is loaded, not computed, so that no arithmetic runs before
        # FAULTVEC is set and a fault may be present from the first bundle.
        if self.votecfg is not None:
            out += ['  L0: ld.w r62, p0, %d' % (4 * NUM_REGS + 8), '  B: csrw votecfg, r62']
        if self.faultvec:
            out += ['  L0: ld.w r63, p0, %d' % (4 * NUM_REGS), 'faultvec_on:', '  B: csrw faultvec, r63']
        for r in range(0, NUM_REGS, 4):
            out.append(f'  L0: ld.d r{r}, p0+=16 | L1: ld.d r{r + 2}, p0, 8')
        if not self.faultvec:
            for a in range(0, 8, 2):
                out.append(f'{{ A0: accw a{a}, r{a + 1} zero o0>A1 | A1: accw a{a}, r{a + 1} zero d0>A0 '
                           f'| A2: accw a{a + 1}, r{a + 9} zero o1>A3 | A3: accw a{a + 1}, r{a + 9} zero d1>A2 }}')
        elif self.mac_pair():
            slot, partner = self.mac_pair()
            for a in range(8):
                out.append(f'{{ A{slot}: accw a{a}, r{a + 1} zero o0>A{partner} '
                           f'| A{partner}: accw a{a}, r{a + 1} zero d0>A{slot} }}')
        out += ['', '; BODY']

        emitted = 0
        while emitted < bundles:
            choice = rng.random()
            if choice < 0.08:
                self.drain()
                count = rng.randint(2, 5)
                body = rng.randint(1, 4)
                end = self.label()
                out.append(f'  B: loop0 {end}, {count}')
                for i in range(body):
                    syllables = self.step(in_loop=True)
                    self.emit(syllables, end if i == body - 1 else None)
                emitted += body + 1
            elif choice < 0.16:
                self.drain()
                target = self.label()
                cond = rng.choice(['eqz', 'nez', 'ltz', 'gez', 'gtz', 'lez'])
                cond_reg = self.reg()
                out.append(f'  B: br.{cond} r{cond_reg}, {target}')
                for _ in range(rng.randint(1, 3)):
                    self.emit(self.step(allow_split=False))
                    emitted += 1
                out.append(f'{target}:')
                emitted += 1
            else:
                self.emit(self.step())
                emitted += 1
        self.drain()

        out += ['', '; RESULTS']
        if not self.faultvec:
            out += ['faultvec_off:', '  L0: pseti p6, OUT | B: csrw faultvec, r0']
            for a in range(8):
                dst = 48 + a
                out.append(f'{{ A0: accr r{dst}, a{a} o0>A1 | A1: accr r{dst}, a{a} d0>A0 '
                           f'| A2: accrh r{dst + 8}, a{a} o1>A3 | A3: accrh r{dst + 8}, a{a} d1>A2 }}')
        else:
            out.append('  L0: pseti p6, OUT')
            pair = self.mac_pair()
            for a in range(8 if pair else 0):
                slot, partner = pair
                for op, dst in (('accr', 48 + a), ('accrh', 56 + a)):
                    out.append(f'{{ A{slot}: {op} r{dst}, a{a} o0>A{partner} '
                               f'| A{partner}: {op} r{dst}, a{a} d0>A{slot} }}')
        for r in range(0, 64, 4):
            out.append(f'  L0: st.d r{r}, p6+=16 | L1: st.d r{r + 2}, p6, 8')
        if self.faultvec:
            out += ['faultvec_off:', '  B: csrw faultvec, r0']
        out += ['  B: halt', '', '.org INIT_ADDR', 'INIT:']
        for _ in range(NUM_REGS // 2):
            out.append(f'.word 0x{rng.getrandbits(32):08x}, 0x{rng.getrandbits(32):08x}')
        if self.faultvec or self.votecfg is not None:
            out.append(f'.word 0x{self.faultvec:08x}, 0')
        if self.votecfg is not None:
            out.append(f'.word 0x{self.votecfg:08x}, 0')
        out += ['', '.org DATA']
        for _ in range(DATA_BYTES // 16):
            out.append(f'.dword 0x{rng.getrandbits(64):016x}, 0x{rng.getrandbits(64):016x}')
        if self.external:
            out += ['', '.org 0x%x' % EXT_BASE]
            for _ in range(RING_BYTES // 16):
                out.append(f'.dword 0x{rng.getrandbits(64):016x}, 0x{rng.getrandbits(64):016x}')
        return '\n'.join(out).replace('INIT_ADDR', '0x%x' % (OUT_BASE + 0x400)) + '\n'


# FAULT PICKING
def read_image(path):
    memory = {}
    with open(path) as f:
        for line in f:
            addr, data = line.split()
            value = int(data, 16)
            for i in range(8):
                memory[int(addr, 16) + i] = (value >> (8 * i)) & 0xff
    return memory


def bundle_at(memory, pc):
    syllables = []
    while len(syllables) < 7:
        addr = pc + 6 * len(syllables)
        syl = sum(memory.get(addr + i, 0) << (8 * i) for i in range(6))
        syllables.append(syl)
        if (syl >> 47) & 1:
            break
    return syllables


def pick_flip(rng, image, ndrun):
    memory = read_image(image)
    trace = subprocess.run([ndrun, image, '-t'], check=True, capture_output=True,
                           text=True).stdout.splitlines()
    seen = set()
    runs = {}
    candidates = []
    since_redirect = 0
    expected_pc = None
    for line in trace:
        fields = line.split()
        if not fields or not re.fullmatch(r'[0-9a-f]{8}', fields[0]):
            continue
        pc = int(fields[0], 16)
        if 'trap' in fields:
            break
        runs[pc] = runs.get(pc, 0) + 1
        since_redirect = since_redirect + 1 if pc == expected_pc else 0
        syllables = bundle_at(memory, pc)
        expected_pc = pc + 6 * len(syllables)
        by_slot = {(syl >> 44) & 7: syl for syl in syllables}
        for write in fields[1:]:
            match = re.fullmatch(r'r(\d+)=([0-9a-f]{8})@(\d)', write)
            if not match:
                continue
            value, port = int(match.group(2), 16), int(match.group(3))
            syl = by_slot.get(port)
            if (syl is not None and port < 4 and since_redirect >= 8 and value not in seen
                    and (syl >> 38) & 0x3f < 0x30 and (syl >> 38) & 0x3f not in range(0x18, 0x20)):
                unit = 'alu' if (syl >> 38) & 0x3f < 0x20 else 'shf'
                members = [port]
                partner = by_slot.get(syl & 3)
                if (syl >> 6) & 1 and partner is not None and not (partner >> 6) & 1 \
                        and (partner >> 38) & 0x3f == (syl >> 38) & 0x3f:
                    members.append(syl & 3)
                candidates.append((unit, members, value, pc, runs[pc]))
            seen.add(value)
    if not candidates:
        raise SystemExit('no bundle to flip')
    unit, members, value, pc, run = rng.choice(candidates)
    slot = rng.choice(members)
    mask = 1 << rng.randrange(32)
    return f'+INJ0=flip,{unit},{slot},{value:08x},{mask:x},{pc:x},{run}'


# GENERATOR FAULTS
LS_SLOTS = {4: 0, 5: 1, 7: 2}  # slot code to load-store slot


def chk_slot(slot):
    return (slot + 1) % 3


def signed16(value):
    return value - 0x10000 if value & 0x8000 else value


def pick_genflip(rng, image, ndrun):
    memory = read_image(image)
    trace = subprocess.run([ndrun, image, '-t'], check=True, capture_output=True,
                           text=True).stdout.splitlines()
    pointers = {}
    seen = {0: set(), 1: set(), 2: set()}
    runs = {}
    candidates = []
    since_redirect = 0
    expected_pc = None
    for line in trace:
        fields = line.split()
        if not fields or not re.fullmatch(r'[0-9a-f]{8}', fields[0]):
            continue
        pc = int(fields[0], 16)
        if 'trap' in fields:
            break
        runs[pc] = runs.get(pc, 0) + 1
        since_redirect = since_redirect + 1 if pc == expected_pc else 0
        syllables = bundle_at(memory, pc)
        expected_pc = pc + 6 * len(syllables)
        for syl in syllables:
            slot = LS_SLOTS.get((syl >> 44) & 7)
            opcode = (syl >> 38) & 0x3f
            if slot is None or opcode not in (1, 2):
                continue
            ptr = (syl >> 29) & 7
            amode = (syl >> 24) & 3
            base = pointers.get(('P', ptr), 0)
            modifier = pointers.get(('M', (syl >> 20) & 7), 0)
            offset = signed16(syl & 0xffff)
            address = {0: base + offset, 3: base + modifier}.get(amode, base) & 0xffffffff
            if since_redirect >= 8 and address not in seen[slot] and runs[pc] == 1:
                candidates.append((slot, address, amode, pc))
            seen[slot].add(address)
        for write in fields[1:]:
            match = re.fullmatch(r'([PMBL])(\d)=([0-9a-f]{8})(?:@L\d)?', write)
            if match:
                pointers[(match.group(1), int(match.group(2)))] = int(match.group(3), 16)
    if not candidates:
        raise SystemExit('no access to flip')
    slot, address, amode, pc = rng.choice(candidates)
    if rng.random() < 0.5:
        net, net_slot = 'agu', slot
    else:
        net, net_slot = 'chk', chk_slot(slot)
    bit = rng.randrange(32) if amode in (0, 3) or rng.random() < 0.5 else 32 + rng.randrange(32)
    return f'+INJ0=flip,{net},{net_slot},{address:08x},{1 << bit:x},{pc:x}'


def pick_genstuck(rng):
    # bits that DTCM addresses and pointers change, in either half
    bit = rng.choice(list(range(2, 17)) + list(range(34, 49)))
    value = rng.getrandbits(1) << bit
    return f'+INJ0=hold,{rng.choice(["agu", "chk"])},{rng.randrange(3)},{value:x},{1 << bit:x},all'


def pick_stuck(rng):
    unit = rng.choice(['alu', 'shf', 'lane0', 'lane1'])
    bits = 34 if unit.startswith('lane') else 32
    return f'+INJ0=stuck,{unit},{rng.randrange(4)},{rng.getrandbits(bits):x},0,all'


def main():
    parser = argparse.ArgumentParser(description='random Naha-DSP bundle program')
    parser.add_argument('--seed', type=int, required=True)
    parser.add_argument('--bundles', type=int, default=200)
    parser.add_argument('--faultvec', type=lambda v: int(v, 0), default=0,
                        help='FAULTVEC for the body; no pair gets both members marked')
    parser.add_argument('--external', action='store_true',
                        help='also access a ring buffer behind the AXI master')
    parser.add_argument('--votecfg', type=lambda v: int(v, 0),
                        help='VOTECFG written before the body')
    parser.add_argument('--pick', nargs=2, metavar=('KIND', 'IMAGE'),
                        help='print one flip, stuck-at, generator flip (genflip) or generator '
                        'stuck-at (genstuck) for an assembled program')
    parser.add_argument('--ndrun', help='the reference model runner, for --pick flip and genflip')
    parser.add_argument('-o', '--output')
    args = parser.parse_args()
    if args.pick:
        rng = random.Random(args.seed * 7919 + 1)
        kind, image = args.pick
        picks = {'flip': lambda: pick_flip(rng, image, args.ndrun), 'stuck': lambda: pick_stuck(rng),
                 'genflip': lambda: pick_genflip(rng, image, args.ndrun),
                 'genstuck': lambda: pick_genstuck(rng)}
        if kind not in picks:
            raise SystemExit(f'unknown fault kind {kind}')
        print(picks[kind]())
        return
    text = Generator(args.seed, args.faultvec, args.external,
                     args.votecfg).program(args.bundles)
    if args.output:
        with open(args.output, 'w') as f:
            f.write(text)
    else:
        print(text, end='')


if __name__ == '__main__':
    main()
