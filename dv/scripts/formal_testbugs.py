#!/usr/bin/env python3
"""Apply each deliberate test bug of dv/formal/testbugs.tsv to a copy of the
tree and require that the named proof then fails, on the assertions that the
row expects when it names any."""

import argparse
import csv
import re
import shlex
import shutil
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "formal" / "testbugs.tsv"
COLUMNS = ["name", "file", "old", "new", "proof", "expect"]


def unescape(text):
    return text.replace("\\t", "\t").replace("\\n", "\n")


def read_table():
    rows = []
    with open(TABLE, newline="") as handle:
        reader = csv.reader(handle, delimiter="\t", quoting=csv.QUOTE_NONE)
        header = next(reader)
        if header != COLUMNS:
            sys.exit(f"{TABLE.name}: header {header}, expected {COLUMNS}")
        for number, fields in enumerate(reader, start=2):
            if not fields or fields[0].startswith("#"):
                continue
            if len(fields) != len(COLUMNS):
                sys.exit(f"{TABLE.name}:{number}: {len(fields)} columns, expected {len(COLUMNS)}")
            row = dict(zip(COLUMNS, fields))
            row["old"] = unescape(row["old"])
            row["new"] = unescape(row["new"])
            rows.append(row)
    return rows


def copy_tree(target):
    if target.exists():
        shutil.rmtree(target)
    files = subprocess.run(["git", "ls-files", "-z"], cwd=ROOT, check=True,
                           capture_output=True).stdout.decode().split("\0")
    for name in filter(None, files):
        source = ROOT / name
        if source.is_file():
            (target / name).parent.mkdir(parents=True, exist_ok=True)
            shutil.copy2(source, target / name)


def apply(row, tree):
    path = tree / row["file"]
    text = path.read_text()
    count = text.count(row["old"])
    if count != 1:
        raise RuntimeError(f"old text found {count} times in {row['file']}")
    path.write_text(text.replace(row["old"], row["new"]))


def run(row, base):
    tree = base / row["name"]
    copy_tree(tree)
    apply(row, tree)
    log = base / f"{row['name']}.log"
    start = time.monotonic()
    with open(log, "w") as handle:
        result = subprocess.run(["make", "-C", str(tree), *shlex.split(row["proof"]), f"BUILD={tree}/build"],
                                stdout=handle, stderr=subprocess.STDOUT)
    seconds = time.monotonic() - start
    output = log.read_text()
    # Only an assertion that fails counts. A build error or time-out is no kill.
    if result.returncode != 0 and "DONE (FAIL" in output:
        failed = sorted(set(re.findall(r"failed assertion (\S+) .* step (\d+)", output)))
        where = ", ".join(f"{name} at step {step}" for name, step in failed)
        names = {name.rsplit(".", 1)[-1] for name, _ in failed}
        missing = [name for name in row["expect"].split() if name not in names]
        if missing:
            return f"missed {' '.join(missing)} ({where or 'no assertion named'})", seconds
        return f"killed ({where})" if where else "killed", seconds
    if result.returncode == 0:
        return "survived", seconds
    return "error", seconds


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", type=Path, default=ROOT / "build" / "formal" / "testbugs")
    parser.add_argument("--list", action="store_true", help="print the rows and stop")
    parser.add_argument("names", nargs="*", help="rows to run, all when none is given")
    args = parser.parse_args()

    rows = read_table()
    if args.names:
        unknown = set(args.names) - {row["name"] for row in rows}
        if unknown:
            sys.exit(f"no such test bug: {', '.join(sorted(unknown))}")
        rows = [row for row in rows if row["name"] in args.names]
    if args.list:
        for row in rows:
            print(f"{row['name']}\t{row['file']}\t{row['proof']}\t{row['expect']}")
        return 0

    args.build.mkdir(parents=True, exist_ok=True)
    status = 0
    for row in rows:
        try:
            verdict, seconds = run(row, args.build)
        except RuntimeError as error:
            verdict, seconds = f"error ({error})", 0.0
        print(f"{row['name']}: {row['proof']} {verdict} in {seconds:.0f} s", flush=True)
        if not verdict.startswith("killed"):
            status = 1
    return status


if __name__ == "__main__":
    sys.exit(main())
