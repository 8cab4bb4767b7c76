#!/usr/bin/env python3
import argparse
import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
LINE_TARGET = 90.0
BRANCH_TARGET = 90.0
COVER_FILE = "dv/tb/tb_cover_"
COVER_PREFIX = "u_cover_"


def cover_bin(fields):
    """Name of a cover point of our own cover modules, None for any other.
    Cover properties are named from their cover instance down, covergroup
    bins by their type, so that the instances of one unit add up."""
    if fields.get("t") not in ("user", "covergroup") or COVER_FILE not in fields.get("f", ""):
        return None
    hier = fields.get("h", "")
    if fields["t"] == "covergroup":
        return hier
    return hier[hier.index(COVER_PREFIX):] if COVER_PREFIX in hier else hier


def is_product(path):
    """Shipped RTL only: the bound checkers and their binds are not counted."""
    name = Path(path).name
    return (path.startswith("rtl/") and name.endswith(".sv")
            and not name.endswith(("_checker.sv", "_bind.sv")))


def relative(path):
    try:
        return str(Path(path).resolve().relative_to(ROOT))
    except ValueError:
        return path


def read_points(path, only=None):
    points = []
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    with open(path, encoding="latin-1") as handle:
        for number, text in enumerate(handle, 1):
            text = text.rstrip("\n")
            if not text or text.startswith("#") or (only and only not in text):
                continue
            match = pattern.match(text)
            if not match:
                sys.exit(f"{path}:{number}: unparsed line")
            fields = {}
            for item in match.group(1).split("\x01")[1:]:
                key, _, value = item.partition("\x02")
                fields[key] = value
            points.append((fields, int(match.group(2))))
    return points


def source_lines(fields):
    lines = set()
    for part in fields.get("S", fields["l"]).split(","):
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def read_exclusions(path):
    """Lines FILE:LINE[-LINE] REASON exclude RTL lines and branches there,
    lines bin NAME REASON give the reason a cover bin is not reached."""
    ranges = []
    bins = {}
    for number, text in enumerate(path.read_text().splitlines(), 1):
        text = text.strip()
        if not text or text.startswith("#"):
            continue
        words = text.split(None, 2)
        if words[0] == "bin":
            if len(words) < 3:
                sys.exit(f"{path}:{number}: bin without a reason")
            bins[words[1]] = words[2]
            continue
        match = re.fullmatch(r"(\S+):(\d+)(?:-(\d+))?", words[0])
        if not match or len(words) < 2:
            sys.exit(f"{path}:{number}: expected FILE:LINE[-LINE] and a reason")
        first = int(match.group(2))
        last = int(match.group(3) or first)
        ranges.append([match.group(1), first, last, " ".join(words[1:]), number, 0])
    return ranges, bins


def read_known(path):
    """Test names of the known failures, the first word of each line."""
    names = set()
    for text in path.read_text().splitlines():
        words = text.split()
        if words and not words[0].startswith("#"):
            names.add(words[0])
    return names


def run_name(path):
    """A data file lies in its run's folder, which a kernel run names NAME.run."""
    name = path.parent.name
    return name[:-len(".run")] if name.endswith(".run") else name


def excluded(ranges, path, lines):
    for entry in ranges:
        if entry[0] == path and any(entry[1] <= line <= entry[2] for line in lines):
            entry[5] += 1
            return True
    return False


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--exclusions", type=Path, required=True)
    parser.add_argument("--out", type=Path, required=True)
    parser.add_argument("--known-failures", type=Path, required=True)
    parser.add_argument("data", nargs="+", type=Path, help="coverage.dat of every run")
    args = parser.parse_args()

    # MISSING DATA
    # A known failure may stop before its data are written, so only its file may be missing.
    known = read_known(args.known_failures)
    missing = [path for path in args.data if not path.is_file()]
    for path in missing:
        if run_name(path) in known:
            print(f"coverage: not counted, known failure without data: {run_name(path)} ({path})")
    unexpected = [str(path) for path in missing if run_name(path) not in known]
    if unexpected:
        print("coverage: missing data file\n  " + "\n  ".join(unexpected))
        return 1
    args.data = [path for path in args.data if path.is_file()]

    # MERGE
    args.out.mkdir(parents=True, exist_ok=True)
    merged = args.out / "merged.dat"
    listing = args.out / "inputs.txt"
    listing.write_text("".join(f"{path}\n" for path in args.data))
    subprocess.run(["verilator_coverage", "--write", str(merged)] + [str(p) for p in args.data],
                   check=True)
    points = read_points(merged)

    # LINES AND BRANCHES
    ranges, bin_reasons = read_exclusions(args.exclusions)
    line_hits = defaultdict(int)
    branch_hits = defaultdict(int)
    cover_hits = defaultdict(int)
    for fields, count in points:
        kind = fields.get("t")
        name = cover_bin(fields)
        if name:
            cover_hits[name] += count
            continue
        if kind not in ("line", "branch"):
            continue
        path = relative(fields["f"])
        if not is_product(path):
            continue
        if kind == "line":
            for line in source_lines(fields):
                if not excluded(ranges, path, {line}):
                    line_hits[(path, line)] += count
        else:
            key = (path, int(fields["l"]), fields.get("n", ""), fields.get("o", ""))
            if not excluded(ranges, path, {key[1]}):
                branch_hits[key] += count

    stale = [entry for entry in ranges if entry[5] == 0]
    for entry in stale:
        print(f"{args.exclusions}:{entry[4]}: exclusion {entry[0]}:{entry[1]} matches no point")
    if not line_hits or not branch_hits:
        print("coverage: no line or branch point of the RTL in the data")
        return 1

    def figure(hits):
        reached = sum(1 for count in hits.values() if count)
        return reached, len(hits), 100.0 * reached / len(hits)

    lines = figure(line_hits)
    branches = figure(branch_hits)

    # PER FILE AND MISSED POINTS
    per_file = defaultdict(lambda: [0, 0, 0, 0])
    for (path, _), count in line_hits.items():
        per_file[path][1] += 1
        per_file[path][0] += count > 0
    for (path, *_), count in branch_hits.items():
        per_file[path][3] += 1
        per_file[path][2] += count > 0
    with open(args.out / "files.txt", "w") as report:
        report.write("lines       branches    file\n")
        for path in sorted(per_file, key=lambda p: per_file[p][0] / max(per_file[p][1], 1)):
            hit, total, bhit, btotal = per_file[path]
            report.write(f"{hit:4}/{total:<6} {bhit:4}/{btotal:<6} {path}\n")
    with open(args.out / "missed.txt", "w") as report:
        for path, line in sorted(key for key, count in line_hits.items() if not count):
            report.write(f"{path}:{line} line\n")
        for path, line, column, kind in sorted(key for key, count in branch_hits.items()
                                               if not count):
            report.write(f"{path}:{line} branch {kind} (column {column})\n")

    # COVER BINS
    if not cover_hits:
        print("coverage: no cover bin in the data")
        return 1
    unreached = sorted(name for name, count in cover_hits.items() if not count)
    unexplained = [name for name in unreached if name not in bin_reasons]
    reached_listed = sorted(name for name in bin_reasons if cover_hits.get(name))
    unknown = sorted(name for name in bin_reasons if name not in cover_hits)
    reached_by = defaultdict(list)
    for path in args.data:
        run = path.parent.name
        for fields, count in read_points(path, COVER_FILE):
            name = cover_bin(fields)
            if name and count and run not in reached_by[name]:
                reached_by[name].append(run)
    with open(args.out / "bins.txt", "w") as report:
        for name in sorted(cover_hits):
            runs = reached_by[name]
            report.write(f"{cover_hits[name]:10} {len(runs):4} {name} {' '.join(runs[:4])}\n")

    summary = [
        f"lines {lines[0]} of {lines[1]} ({lines[2]:.1f}%), target {LINE_TARGET:.0f}%",
        f"branches {branches[0]} of {branches[1]} ({branches[2]:.1f}%), "
        f"target {BRANCH_TARGET:.0f}%",
        f"cover bins {len(cover_hits) - len(unreached)} of {len(cover_hits)} reached, "
        f"{len(unreached) - len(unexplained)} unreached with a listed reason",
        f"runs {len(args.data)}, {len(missing)} known failures not counted, "
        f"exclusions {len(ranges)}",
    ]
    (args.out / "summary.txt").write_text("".join(line + "\n" for line in summary))
    print("\n".join("coverage: " + line for line in summary))
    for name in unreached:
        print(f"coverage: not reached: {name}"
              + (f" ({bin_reasons[name]})" if name in bin_reasons else " (no reason listed)"))
    for name in reached_listed:
        print(f"coverage: listed as unreached but reached: {name}")
    for name in unknown:
        print(f"coverage: listed bin does not exist: {name}")

    failed = (lines[2] < LINE_TARGET or branches[2] < BRANCH_TARGET or unexplained
              or reached_listed or unknown or stale)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
