#!/usr/bin/env python3
import argparse
import concurrent.futures
import os
import random
import re
import shutil
import subprocess
import sys
import time

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.abspath(os.path.join(HERE, '..', '..'))
sys.path.insert(0, HERE)
import kernels  # noqa: E402
from randprog import bundle_at, read_image  # noqa: E402

CAMPAIGN_KERNELS = ('arf', 'fir_short', 'fft', 'biquad', 'fft3')
KINDS = ('sa0', 'sa1', 'flip')
WIDTH = {'alu': 32, 'shf': 32, 'lane0': 34, 'lane1': 34, 'mac': 40, 'fma': 32, 'agu': 64,
         'chk': 64}
CLASS = {'alu': 'alu', 'shf': 'shf', 'lane0': 'lane', 'lane1': 'lane', 'mac': 'mac',
         'fma': 'fma', 'agu': 'agu', 'chk': 'chk'}
GENERATOR_NETS = ('agu', 'chk')
LOAD_STORE_SLOTS = 3
SLOT_CODE = {4: 0, 5: 1, 7: 2}  # load-store slot of each syllable slot code
OPCODE_LD = 0x01
OPCODE_ST = 0x02
CAUSE_MCHECK = 6
TARGET_IDENTICAL = 0.999
CI_COUNT = 40

# The last bundle of each kernel's loop body, and the passes of that loop
LOOP_END = {'arf': 'record_end', 'fir_short': 'group_end', 'fft': 'butterfly_end',
            'biquad': 'sample_end', 'fft3': 'butterfly_end'}
ITERATIONS = {'arf': 48, 'fir_short': 16, 'fft': 16, 'biquad': 256, 'fft3': 16}

# Recovery sweep: the bit flipped on each net, one that reaches the
# committed result of every opcode the kernels use, and the limit
SWEEP_BIT = {'alu': 30, 'shf': 30, 'lane0': 24, 'lane1': 24, 'mac': 30, 'fma': 30}
RECOVERY_LIMIT = 24
MARK_BIT = {'alu': 0, 'shf': 1, 'lane0': 2, 'lane1': 2, 'mac': 2, 'fma': 3}
FAULTVEC_CLASS = ('alu', 'shf', 'mac', 'fma')

# Generator sweep: one bit of the address half and one of the pointer half.
# Bit 4 keeps every access of the kernels aligned and inside the DTCM.
GEN_SWEEP_BITS = (4, 36)
GEN_FAULT_LSB = kernels.GEN_FAULT_LSB
OPERATOR_SWEEP_KERNELS = ('arf', 'fir_short', 'fft', 'biquad')

# The CYCLE and BANKSTALL stamps of the parameter block hold times, which a
# vote delays, so the DTCM compare leaves them out.
TIMING_WORDS = range(kernels.CYCLE_START, kernels.BANKSTALL_START + 8, 8)


def operator_nets(opcode):
    if 0x01 <= opcode <= 0x17:
        return ['alu']
    if 0x18 <= opcode <= 0x1e:
        return ['fma']
    if 0x20 <= opcode <= 0x2a:
        return ['shf']
    if 0x30 <= opcode <= 0x3c:
        return ['lane0', 'lane1', 'mac']
    return []


# GOLDEN RUNS
class Golden:
    def __init__(self, kernel, directory):
        self.kernel = kernel
        self.image = os.path.join(directory, f'{kernel}.img')
        self.operators = {}
        self.words = {}
        self.run_cycles = 0
        self.end_cycles = 0
        self.external_writes = 0
        self.accesses = set()


# A generator computes access l when it is the AGU of slot l or the checker
# of slot l + 1 mod 3.
def generator_index(slot, net):
    return 2 * slot + (net == 'chk')


def access_of(slot, net):
    return slot if net == 'agu' else (slot + LOAD_STORE_SLOTS - 1) % LOAD_STORE_SLOTS


def generators_of(access):
    return [(access, 'agu'), ((access + 1) % LOAD_STORE_SLOTS, 'chk')]


def net_name(slot, net):
    if net in GENERATOR_NETS:
        return f'L{slot} {net} (generator {generator_index(slot, net)})'
    return f'A{slot} {net}'


def used_operators(image, ndrun):
    memory = read_image(image)
    trace = subprocess.run([ndrun, image, '-t'], check=True, capture_output=True,
                           text=True).stdout.splitlines()
    used = {}
    for pc in sorted({line.split()[0] for line in trace if line.split() and
                      len(line.split()[0]) == 8}):
        for syllable in bundle_at(memory, int(pc, 16)):
            slot = (syllable >> 44) & 7
            if slot < 4:
                for net in operator_nets((syllable >> 38) & 0x3f):
                    used.setdefault(slot, set()).add(net)
    return {slot: sorted(nets) for slot, nets in sorted(used.items())}


# ACCESSES
# Every LD and ST of the model's trace with its effective address, worked
# out from the pointer file that the trace writes. Each execution is
# (pc, its execution count, [(load-store slot, address)]).
def offset16(syllable):
    value = syllable & 0xffff
    return value - 0x10000 if value & 0x8000 else value


def wrap(pointer, value, syllable, bases, lengths):
    index = (syllable >> 29) & 7
    if not (syllable >> 23) & 1 or lengths[index] == 0:
        return value & 0xffffffff
    if value >= bases[index] + lengths[index]:
        value -= lengths[index]
    elif value < bases[index]:
        value += lengths[index]
    return value & 0xffffffff


def trace_accesses(image, ndrun):
    memory = read_image(image)
    trace = subprocess.run([ndrun, image, '-t'], check=True, capture_output=True,
                           text=True).stdout.splitlines()
    registers = {kind: [0] * 8 for kind in 'PMBL'}
    runs = {}
    executions = []
    for line in trace:
        fields = line.split()
        if not fields or len(fields[0]) != 8 or 'trap' in fields:
            continue
        pc = int(fields[0], 16)
        runs[pc] = runs.get(pc, 0) + 1
        accesses = []
        for syllable in bundle_at(memory, pc):
            code = (syllable >> 44) & 7
            opcode = (syllable >> 38) & 0x3f
            if code not in SLOT_CODE or opcode not in (OPCODE_LD, OPCODE_ST):
                continue
            pointer = registers['P'][(syllable >> 29) & 7]
            modifier = registers['M'][(syllable >> 20) & 7]
            amode = (syllable >> 24) & 3
            address = (pointer + (offset16(syllable), 0, 0, modifier)[amode]) & 0xffffffff
            accesses.append((SLOT_CODE[code], address, opcode == OPCODE_ST))
        for word in fields[1:]:
            match = re.fullmatch(r'([PMBL])(\d)=([0-9a-f]{8})@L\d', word)
            if match:
                registers[match.group(1)][int(match.group(2))] = int(match.group(3), 16)
            match = re.fullmatch(r'\[([0-9a-f]{8})\]=[0-9a-f]+/[0-9a-f]+@L(\d)', word)
            if match:
                stored = [a for slot, a, store in accesses
                          if store and slot == int(match.group(2))]
                if not stored or stored[0] & ~7 != int(match.group(1), 16):
                    sys.exit(f'faults: {image}: the store of L{match.group(2)} at {pc:08x} '
                             f'does not match the worked-out address')
        executions.append((pc, runs[pc], [(slot, address) for slot, address, _ in accesses]))
    return executions


def read_dump(path):
    words = {}
    with open(path) as f:
        for line in f:
            fields = line.split()
            if len(fields) != 2:
                raise ValueError(f'{path}: unparsed line {line!r}')
            words[int(fields[0], 16)] = fields[1]
    return words


def run_sim(args, kernel, image, directory, plusargs):
    command = ['bash', os.path.join(HERE, 'run_test.sh')] + (['-v'] if args.sim == 'verilator' else [])
    command += ['-n', '1', '-i', image, '-o', directory, kernel,
                f'+DUMP={directory}/dtcm.dump', '+READBACK=backdoor'] + plusargs + [
                    '+verilator+error+limit+100000000']
    subprocess.run(command, stdout=subprocess.DEVNULL, stderr=subprocess.DEVNULL)
    with open(os.path.join(directory, 'sim.log'), errors='replace') as f:
        return f.read()


def label_address(map_path, label):
    with open(map_path) as f:
        for line in f:
            fields = line.split()
            if len(fields) == 2 and fields[0] == label:
                return fields[1]
    sys.exit(f'faults: no label {label} in {map_path}')


def make_golden(args, kernel, test=None, faultvec=None):
    test = test or kernel
    directory = os.path.join(args.build, 'golden')
    os.makedirs(directory, exist_ok=True)
    image = [sys.executable, os.path.join(HERE, 'kernels.py'), 'image', kernel, directory,
             '--name', test]
    if faultvec is not None:
        image += ['--faultvec', hex(faultvec)]
    subprocess.run(image, check=True, stdout=subprocess.DEVNULL)
    golden = Golden(kernel, directory)
    golden.image = os.path.join(directory, f'{test}.img')
    loop_end = label_address(os.path.join(directory, f'{test}.map'), LOOP_END[kernel])
    run = os.path.join(directory, f'{test}.run')
    log = run_sim(args, kernel, golden.image, run,
                  ['+TIMEOUT=400000', '+INJ_AT=0', f'+MARK_PC={loop_end}'])
    summary = re.search(rf'^{kernel}: (\d+) passed, (\d+) failed$', log, re.M)
    if not summary or summary.group(2) != '0':
        sys.exit(f'faults: the fault-free run of {kernel} failed, see {run}/sim.log')
    golden.run_cycles = int(re.search(r'last in cycle (\d+)', log).group(1))
    golden.end_cycles = int(re.search(r'machine_check_o 0, (\d+) cycles', log).group(1))
    golden.external_writes = int(re.search(r'(\d+) external writes', log).group(1))
    golden.words = read_dump(os.path.join(run, 'dtcm.dump'))
    golden.cycles = kernels.cycle_count(kernels.Dump(os.path.join(run, 'dtcm.dump')))
    golden.loop_end_cycle = int(re.search(r'mark: bundle [0-9a-f]+ committed in cycle (\d+)',
                                          log).group(1))
    golden.iteration = -(-golden.cycles // ITERATIONS[kernel])
    golden.operators = used_operators(golden.image, args.ndrun)
    golden.loop_end_pc = int(loop_end, 16)
    golden.executions = trace_accesses(golden.image, args.ndrun)
    golden.accesses = {slot for _, _, accesses in golden.executions for slot, _ in accesses}
    live = sorted(generator_index(slot, net) for access in golden.accesses
                  for slot, net in generators_of(access))
    print(f'faults: {test} fault-free: {golden.run_cycles} cycles from fetch enable to the '
          f'last commit, {golden.cycles} timed, operators ' +
          ', '.join(f'A{slot} {"/".join(nets)}' for slot, nets in golden.operators.items()) +
          ', generators ' + ' '.join(str(g) for g in live))
    return golden


# INJECTIONS
def draw(seed, goldens):
    rng = random.Random(seed)
    kernel = rng.choice(CAMPAIGN_KERNELS)
    golden = goldens[kernel]
    units = [('A', slot) for slot in sorted(golden.operators)] + \
        [('L', slot) for slot in range(LOAD_STORE_SLOTS)]
    side, slot = rng.choice(units)
    net = rng.choice(golden.operators[slot] if side == 'A' else GENERATOR_NETS)
    bit = rng.randrange(WIDTH[net])
    kind = rng.choice(KINDS)
    start = rng.randrange(golden.run_cycles)
    inject = {'seed': seed, 'kernel': kernel, 'slot': slot, 'net': net, 'bit': bit,
              'kind': kind, 'start': start}
    if net in GENERATOR_NETS:
        inject['live'] = access_of(slot, net) in golden.accesses
    return inject


def describe(inject):
    half = ''
    if inject['net'] in GENERATOR_NETS:
        half = ' (pointer)' if inject['bit'] >= 32 else ' (address)'
    return (f'seed {inject["seed"]}: {inject["kernel"]}, {net_name(inject["slot"], inject["net"])} '
            f'bit {inject["bit"]}{half}, {inject["kind"]} from cycle {inject["start"]}')


def plusargs(inject):
    if 'spec' in inject:
        return [inject['spec']]
    mask = 1 << inject['bit']
    mode, value = ('flip', 0) if inject['kind'] == 'flip' else \
        ('hold', mask if inject['kind'] == 'sa1' else 0)
    return [f'+INJ0={mode},{inject["net"]},{inject["slot"]},{value:x},{mask:x},-',
            f'+INJ_AT={inject["start"]}']


def classify(log, directory, golden):
    if re.search(r'watchdog: no end after', log):
        return 'escape', 'watchdog'
    trap = re.search(r'end: trap \d+ \(cause ([0-9a-f]+)\)', log)
    if trap:
        cause = int(trap.group(1), 16)
        if cause == CAUSE_MCHECK:
            return 'mcheck', 'machine check'
        return 'escape', f'trap cause {cause:#x}'
    if not re.search(r'inject: \+INJ0 fired', log):
        return 'error', 'the injection did not fire or the run did not end'
    try:
        words = read_dump(os.path.join(directory, 'dtcm.dump'))
    except (OSError, ValueError) as err:
        return 'error', str(err)
    differ = [addr for addr, data in golden.words.items()
              if addr not in TIMING_WORDS and words.get(addr) != data]
    if len(words) != len(golden.words) or differ:
        return 'escape', f'{len(differ)} DTCM words differ, first at {min(differ or [0]):08x}'
    writes = re.search(r'(\d+) external writes', log)
    if not writes or int(writes.group(1)) != golden.external_writes or \
            re.search(r'^external [0-9a-f]+:', log, re.M):
        return 'escape', 'external writes differ'
    return 'identical', ''


def run_one(args, inject, goldens):
    golden = goldens[inject.get('golden', inject['kernel'])]
    directory = os.path.join(args.build, 'runs', str(inject['seed']))
    shutil.rmtree(directory, ignore_errors=True)
    limit = golden.end_cycles + golden.run_cycles + 50000
    log = run_sim(args, inject['kernel'], golden.image, directory,
                  plusargs(inject) + [f'+TIMEOUT={limit}'])
    result, detail = classify(log, directory, golden)
    if result == 'identical' and inject.get('told'):
        # The model was told of the flip, so every check of the run must pass.
        summary = re.search(rf'^{inject["kernel"]}: (\d+) passed, (\d+) failed$', log, re.M)
        first = re.search(r'^(\[\d+\] )?(ERROR|FATAL|%Error|%Fatal).*$', log, re.M)
        if not summary or summary.group(2) != '0' or first:
            result, detail = 'error', 'testbench checks failed' + \
                (f': {first.group(0).strip()}' if first else '')
    if result == 'identical':
        inject['extra'] = kernels.cycle_count(
            kernels.Dump(os.path.join(directory, 'dtcm.dump'))) - golden.cycles
        votes = re.search(r'vote: (\d+) fault_event_o pulses', log)
        inject['votes'] = int(votes.group(1)) if votes else 0
    if result in ('identical', 'mcheck') and not args.keep:
        shutil.rmtree(directory, ignore_errors=True)
    return inject, result, detail


# RECOVERY SWEEP
# A window of one loop pass in the steady state of each kernel, starting
# right after the first commit of the last bundle of the body. Every cycle of
# it and every operator net in use gets its own one-cycle flip, so every
# syllable of the pass, original or duplicate, is hit once on each net it
# drives.
def sweep_nets(golden):
    return [(slot, net) for slot, nets in golden.operators.items() for net in nets]


# Every LD and ST of the second loop pass of each kernel, from the bundle
# after the first commit of the last bundle of the body to its second
# commit, gets a one-cycle flip on each of its two generators, once in the
# address half and once in the pointer half. The flip waits for the bundle
# at PC in E1 with its address on the net, and the model is told of it.
# SKIP passes over earlier executions of the bundle with the same address.
def generator_injects(golden, reference):
    injects = []
    passes = [n for n, (pc, _, _) in enumerate(golden.executions) if pc == golden.loop_end_pc]
    seen = {}
    for n, (pc, occurrence, accesses) in enumerate(golden.executions):
        for access, address in accesses:
            key = (pc, access, address)
            skip = seen.get(key, 0)
            seen[key] = skip + 1
            if not passes[0] < n <= passes[1]:
                continue
            for slot, net in generators_of(access):
                for bit in GEN_SWEEP_BITS:
                    spec = (f'+INJ0=flip,{net},{slot},{address:x},{1 << bit:x},{pc:x},{occurrence}' +
                            (f',{skip}' if skip else ''))
                    injects.append({'seed': f'{reference}-{pc:x}-g{generator_index(slot, net)}'
                                    f'-b{bit}', 'golden': reference, 'kernel': golden.kernel,
                                    'slot': slot, 'net': net, 'bit': bit, 'kind': 'flip',
                                    'pc': pc, 'occurrence': occurrence, 'address': address,
                                    'spec': spec, 'told': True})
    return injects


def sweep_injects(args, goldens, marked):
    injects = []
    references = {}
    for kernel in args.kernels:
        golden = goldens[kernel]
        if args.part == 'operators':
            break
        for generator in sorted({generator_index(slot, net) for access in golden.accesses
                                 for slot, net in generators_of(access)}):
            reference = kernel
            if marked:
                reference = f'{kernel}_g{generator}'
                references[reference] = (kernel, 1 << (GEN_FAULT_LSB + generator))
            injects += [inject for inject in generator_injects(golden, reference)
                        if generator_index(inject['slot'], inject['net']) == generator]
    for kernel in args.kernels:
        golden = goldens[kernel]
        if args.part == 'generators' or kernel not in OPERATOR_SWEEP_KERNELS:
            continue
        for slot, net in sweep_nets(golden):
            reference = kernel
            if marked:
                # the lanes and the MAC result share the FAULTVEC bit of the MAC
                reference = f'{kernel}_m{slot}{FAULTVEC_CLASS[MARK_BIT[net]]}'
                references[reference] = (kernel, 1 << (4 * slot + MARK_BIT[net]))
            for offset in range(golden.iteration):
                injects.append({'seed': f'{reference}-{slot}{net}-{offset}', 'golden': reference,
                                'kernel': kernel, 'slot': slot, 'net': net,
                                'bit': SWEEP_BIT[net], 'kind': 'flip', 'offset': offset,
                                'start': golden.loop_end_cycle + 1 + offset})
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        made = pool.map(lambda item: (item[0], make_golden(args, item[1][0], item[0], item[1][1])),
                        sorted(references.items()))
        goldens.update(made)
    return injects


def sweep(args, goldens):
    marked = args.sweep == 'marked'
    injects = sweep_injects(args, goldens, marked)
    failed = 0
    if marked:
        for name, golden in goldens.items():
            if name != golden.kernel and golden.cycles != goldens[golden.kernel].cycles:
                print(f'faults: FAIL {name} with its operator marked takes {golden.cycles} '
                      f'cycles, {goldens[golden.kernel].cycles} unmarked')
                failed += 1
    worst = {}
    done = 0
    with open(os.path.join(args.build, f'sweep-{args.sweep}.txt'), 'w') as results, \
            concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for inject, result, detail in pool.map(lambda i: run_one(args, i, goldens), injects):
            done += 1
            if 'spec' in inject:
                half = 'pointer' if inject['bit'] >= 32 else 'address'
                place = (f'{inject["golden"]}: bundle {inject["pc"]:08x} (execution '
                         f'{inject["occurrence"]}, address {inject["address"]:08x}), '
                         f'{net_name(inject["slot"], inject["net"])} bit {inject["bit"]} ({half})')
            else:
                place = (f'{inject["golden"]}: A{inject["slot"]} {inject["net"]} bit '
                         f'{inject["bit"]}, pass cycle {inject["offset"]} (cycle {inject["start"]})')
            if result != 'identical':
                print(f'faults: FAIL {place}: {result} {detail}', flush=True)
                results.write(f'{place}: {result} {detail}\n')
                results.flush()
                failed += 1
                continue
            results.write(f'{place}: {inject["extra"]} extra cycles, {inject["votes"]} votes\n')
            results.flush()
            limit = 0 if marked else RECOVERY_LIMIT
            # A flip on an unmarked generator always meets a live access, so it must vote.
            unvoted = not marked and 'spec' in inject and not inject['votes']
            if inject['extra'] > limit or inject['extra'] < 0 or (marked and inject['votes']) or \
                    unvoted:
                print(f'faults: FAIL {place}: {inject["extra"]} extra cycles, '
                      f'{inject["votes"]} votes, limit {limit}', flush=True)
                failed += 1
            if done % 100 == 0:
                print(f'faults: {done} of {len(injects)} sweep runs, {failed} failed, '
                      f'{time.time() - args.begin:.0f} s', flush=True)
            kind = f'generator {generator_index(inject["slot"], inject["net"])}' \
                if 'spec' in inject else inject['net']
            for key in (inject['kernel'], f'{inject["kernel"]} {kind}'):
                entry = worst.setdefault(key, {'runs': 0, 'voted': 0, 'extra': -1, 'place': '',
                                               'costs': {}})
                entry['runs'] += 1
                entry['voted'] += inject['votes'] > 0
                if inject['votes']:
                    entry['costs'][inject['extra']] = entry['costs'].get(inject['extra'], 0) + 1
                if inject['extra'] > entry['extra']:
                    entry['extra'], entry['place'] = inject['extra'], place
    for key, entry in sorted(worst.items()):
        costs = ', '.join(f'{count} x {extra}' for extra, count in sorted(entry['costs'].items()))
        print(f'faults: {key}: {entry["runs"]} flips, {entry["voted"]} voted '
              f'(extra cycles {costs or "none"}), largest {entry["extra"]} extra cycles at '
              f'{entry["place"]}')
    print(f'faults: {len(injects)} sweep runs ({args.sweep}), {failed} failed, '
          f'{time.time() - args.begin:.0f} s with {args.jobs} jobs ({args.sim})')
    return 0 if failed == 0 and injects else 1


# The CI subset must hold every kernel and operator class pair, every class
# and kind pair and every kernel and kind pair. A generator class of a
# kernel counts only with a generator that computes a live access. The
# seed that adds the most missing pairs is taken first, the lowest on a tie,
# and the lowest seeds fill the rest.
def ci_keys(inject):
    cls = CLASS[inject['net']]
    keys = {('kernel kind', inject['kernel'], inject['kind']), ('class kind', cls, inject['kind'])}
    if inject.get('live', True):
        keys.add(('kernel class', inject['kernel'], cls))
    return keys


def ci_seeds(goldens, count):
    keys = {seed: ci_keys(draw(seed, goldens)) for seed in range(1, 2001)}
    missing = set().union(*keys.values())
    chosen = []
    while missing:
        seed = max(keys, key=lambda s: (len(keys[s] & missing), -s))
        chosen.append(seed)
        missing -= keys[seed]
    if len(chosen) > count:
        sys.exit(f'faults: the CI subset needs {len(chosen)} seeds, more than {count}')
    for seed in range(1, 10000):
        if len(chosen) >= count:
            break
        if seed not in chosen:
            chosen.append(seed)
    return sorted(chosen)


def main():
    parser = argparse.ArgumentParser(description='seeded single-fault campaign on the kernels')
    parser.add_argument('--count', type=int, default=2000, help='seeds 1 to COUNT')
    parser.add_argument('--seed', type=int, action='append', help='only this seed (repeatable)')
    parser.add_argument('--ci', action='store_true', help=f'the fixed subset of {CI_COUNT} seeds')
    parser.add_argument('--jobs', type=int, default=os.cpu_count())
    parser.add_argument('--sim', choices=('verilator', 'project'), default='verilator')
    parser.add_argument('--build', default=os.path.join(ROOT, 'build', 'faults'))
    parser.add_argument('--ndrun', default=os.path.join(ROOT, 'build', 'model', 'ndrun'))
    parser.add_argument('--keep', action='store_true', help='keep the run folders')
    parser.add_argument('--sweep', choices=('flip', 'marked'),
                        help='the recovery sweep, unmarked or with the flipped operator marked')
    parser.add_argument('--kernels', nargs='+', choices=CAMPAIGN_KERNELS,
                        default=list(CAMPAIGN_KERNELS), help='kernels of the sweep')
    parser.add_argument('--part', choices=('all', 'generators', 'operators'), default='all',
                        help='sweep only the generator or only the operator placements')
    args = parser.parse_args()
    args.build = os.path.abspath(args.build)
    os.makedirs(args.build, exist_ok=True)
    args.begin = begin = time.time()

    kernels_needed = args.kernels if args.sweep else CAMPAIGN_KERNELS
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        goldens = dict(zip(kernels_needed,
                           pool.map(lambda kernel: make_golden(args, kernel), kernels_needed)))
    if args.sweep:
        return sweep(args, goldens)
    if args.seed:
        seeds = args.seed
    elif args.ci:
        seeds = ci_seeds(goldens, CI_COUNT)
        print('faults: CI seeds ' + ' '.join(str(seed) for seed in seeds))
    else:
        seeds = range(1, args.count + 1)
    injects = [draw(seed, goldens) for seed in seeds]

    counts = {'identical': 0, 'mcheck': 0, 'escape': 0, 'error': 0}
    voted = 0
    generators = {'live': 0, 'live voted': 0, 'dead': 0, 'dead voted': 0}
    table = {}
    bad = []
    done = 0
    with open(os.path.join(args.build, 'results.txt'), 'w') as results, \
            concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for inject, result, detail in pool.map(lambda i: run_one(args, i, goldens), injects):
            done += 1
            counts[result] += 1
            voted += inject.get('votes', 0) > 0
            if inject['net'] in GENERATOR_NETS:
                side = 'live' if inject['live'] else 'dead'
                generators[side] += 1
                generators[f'{side} voted'] += inject.get('votes', 0) > 0
            key = (inject['kernel'], CLASS[inject['net']], inject['kind'])
            table.setdefault(key, {'identical': 0, 'mcheck': 0, 'escape': 0, 'error': 0})
            table[key][result] += 1
            results.write(f'{describe(inject)}: {result} {detail}'
                          f'{", %d votes" % inject["votes"] if "votes" in inject else ""}\n')
            results.flush()
            if result in ('escape', 'error'):
                bad.append((inject, result, detail))
                print(f'faults: {result.upper()} {describe(inject)}: {detail}', flush=True)
            if done % 100 == 0:
                print(f'faults: {done} of {len(injects)} runs, {counts["escape"]} escapes, '
                      f'{counts["error"]} not ended properly, {time.time() - begin:.0f} s',
                      flush=True)

    print('faults: kernel     class kind  identical  mcheck  escape  error')
    for (kernel, cls, kind), row in sorted(table.items()):
        print(f'faults: {kernel:10} {cls:5} {kind:5} {row["identical"]:9} {row["mcheck"]:7} '
              f'{row["escape"]:7} {row["error"]:6}')
    for inject, result, detail in bad:
        print(f'faults: {result.upper()} {describe(inject)}: {detail}')
        print(f'  rerun: python3 dv/scripts/faults.py --seed {inject["seed"]} --keep'
              f' --sim {args.sim} --jobs 1')
    total = len(injects)
    share = counts['identical'] / total if total else 0.0
    elapsed = time.time() - begin
    print(f'faults: {total} injections, {counts["identical"]} bit-identical ({100 * share:.2f} %), '
          f'{counts["mcheck"]} machine checks, {counts["escape"]} escapes, {counts["error"]} runs '
          f'that did not end properly, {elapsed:.0f} s with {args.jobs} jobs ({args.sim})')
    print(f'faults: {voted} of the bit-identical runs were voted, the others left every '
          f'compared result unchanged')
    print(f'faults: {generators["live"] + generators["dead"]} injections on address '
          f'generators, {generators["live"]} on a generator that computes a live access of its '
          f'kernel ({generators["live voted"]} of them voted), {generators["dead"]} on one that '
          f'computes none and is masked ({generators["dead voted"]} of them voted)')
    ok = total > 0 and counts['escape'] == 0 and counts['error'] == 0 and \
        (args.seed or args.ci or share >= TARGET_IDENTICAL)
    if not ok:
        print('faults: FAIL')
    return 0 if ok else 1


if __name__ == '__main__':
    sys.exit(main())
