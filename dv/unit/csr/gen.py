#!/usr/bin/env python3
import os
import subprocess
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.join(HERE, '..', '..', '..')


def main():
    out = sys.argv[1]
    os.makedirs(out, exist_ok=True)
    subprocess.run([sys.executable, os.path.join(ROOT, 'dv', 'scripts', 'ndasm.py'),
                    os.path.join(HERE, 'csr_proof.s'), '-o', os.path.join(out, 'csr_proof.img'),
                    '-m', os.path.join(out, 'csr_proof.map')], check=True)


if __name__ == '__main__':
    main()
