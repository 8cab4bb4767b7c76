#!/usr/bin/env python3
"""Lists the names that include/naha_dsp.h defines, one a line, and assembles the bundles
that the header testbench runs. A preprocessor line that is not a plain #define, the
include guard or #endif stops the run."""
import os
import re
import subprocess
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.join(HERE, '..', '..', '..')
HEADER = os.path.join(ROOT, 'include', 'naha_dsp.h')
GUARD = 'NAHA_DSP_H'


def main():
    out = sys.argv[1]
    names = []
    with open(HEADER) as header:
        for number, line in enumerate(header, 1):
            text = line.strip()
            if not text.startswith('#'):
                continue
            match = re.match(r'#\s*define\s+([A-Za-z_][A-Za-z0-9_]*)', text)
            if match:
                if match.group(1) != GUARD:
                    names.append(match.group(1))
            elif text not in ('#ifndef ' + GUARD, '#endif'):
                sys.exit(f'naha_dsp.h line {number}: cannot parse "{text}"')
    if len(set(names)) != len(names):
        sys.exit('naha_dsp.h defines a name twice')
    os.makedirs(out, exist_ok=True)
    with open(os.path.join(out, 'header_names.txt'), 'w') as listing:
        listing.write(''.join(name + '\n' for name in names))
    print(f'header: {len(names)} names defined')
    subprocess.run([sys.executable, os.path.join(ROOT, 'dv', 'scripts', 'ndasm.py'),
                    os.path.join(HERE, 'header_prog.s'), '-o', os.path.join(out, 'header_prog.img'),
                    '-m', os.path.join(out, 'header_prog.map')], check=True)


if __name__ == '__main__':
    main()
