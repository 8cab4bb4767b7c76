#!/usr/bin/env python3
import argparse
import csv
import pathlib
import re
import shlex
import shutil
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "formal" / "testbugs.tsv"
COPIED = ["Makefile", "rtl", "dv", "include", "tools"]


def rows():
    with open(TABLE, newline="") as handle:
        reader = csv.reader(handle, delimiter="\t", quoting=csv.QUOTE_NONE)
        header = next(reader)
        if header != ["name", "file", "old", "new", "proof"]:
            sys.exit(f"{TABLE}: unexpected header {header}")
        for line, row in enumerate(reader, start=2):
            if not row:
                continue
            if len(row) != 5:
                sys.exit(f"{TABLE}:{line}: {len(row)} columns, expected 5")
            yield dict(zip(header, row))


def find(name):
    for row in rows():
        if row["name"] == name:
            return row
    sys.exit(f"no test bug named {name}")


def apply(row, tree):
    path = tree / row["file"]
    text = path.read_text()
    count = text.count(row["old"])
    if count != 1:
        sys.exit(f"{row['name']}: old text found {count} times in {row['file']}")
    path.write_text(text.replace(row["old"], row["new"]))


def run(name, build):
    row = find(name)
    work = build / "testbugs" / name
    tree = work / "tree"
    if work.exists():
        shutil.rmtree(work)
    tree.mkdir(parents=True)
    for item in COPIED:
        source = ROOT / item
        if source.is_dir():
            shutil.copytree(source, tree / item)
        elif source.exists():
            shutil.copy2(source, tree / item)
    apply(row, tree)

    log = work / "proof.log"
    command = ["make", "-C", str(tree), f"BUILD={work / 'build'}"] + shlex.split(row["proof"])
    with open(log, "w") as handle:
        result = subprocess.run(command, stdout=handle, stderr=subprocess.STDOUT)
    text = log.read_text()

    # Only a failed property counts: a build error or a time-out is no kill.
    failed = re.search(r"DONE \(FAIL, rc=\d+\)", text) is not None
    if result.returncode != 0 and failed:
        print(f"{name}: proof fails as required ({log})")
        return 0
    print(f"{name}: proof did not fail (exit {result.returncode}, see {log})")
    return 1


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    sub.add_parser("list")
    one = sub.add_parser("run")
    one.add_argument("name")
    one.add_argument("--build", default=str(ROOT / "build"))
    args = parser.parse_args()
    if args.command == "list":
        for row in rows():
            print(row["name"])
        return 0
    return run(args.name, pathlib.Path(args.build).resolve())


if __name__ == "__main__":
    sys.exit(main())
