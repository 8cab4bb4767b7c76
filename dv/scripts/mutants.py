#!/usr/bin/env python3
"""Draw one-line RTL mutants into dv/mutants/mutants.tsv and run them."""

import argparse
import os
import re
import shutil
import subprocess
import sys
import tempfile

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.tsv")
COLUMNS = ["id", "unit", "file", "line", "class", "old", "new", "test"]
NOTE = ("# Deliberate test bugs, drawn by dv/scripts/mutants.py. Each row is applied\n"
        "# to a copy of the tree and run against its test; the product is never changed.\n")

# unit name: (file list, test that must catch its mutants)
UNITS = {
    "fetch": ("rtl/fetch.f", "unit-fetch"),
    "issue": ("rtl/issue.f", "unit-core"),
    "aslot": ("rtl/aslot.f", "unit-aslot"),
    "commit": ("rtl/commit.f", "unit-commit"),
    "lsu": ("rtl/lsu.f", "unit-dtcm"),
    "bus": ("rtl/bus.f", "unit-axi"),
    "fma": ("rtl/aslot.f", "unit-fma"),
    "irq": ("rtl/irq.f", "unit-irq"),
    "mpu": ("rtl/mpu.f", "unit-mpu"),
    "vote": ("rtl/vote.f", "unit-vote"),
    "debug": ("rtl/debug.f", "unit-debug"),
    "pkg": ("rtl/pkg.f", "unit-core"),
}

# units that share a file list with another unit take only the files whose
# names start with their prefix, and the other unit leaves those files out
UNIT_PREFIX = {
    "fma": "nd_fma",
}

# files whose own testbench is not the unit's first one
FILE_TESTS = {
    "rtl/bus/nd_axi_mst.sv": "unit-axi_mst",
    "rtl/irq/nd_irq_pkg.sv": "unit-core",
    "rtl/vote/nd_vote_seq.sv": "unit-commit",
    "rtl/vote/nd_vote.sv": "unit-commit",
    "rtl/vote/nd_ophold.sv": "unit-core",
    "rtl/vote/nd_fault_read.sv": "unit-commit",
}

# survivors proved equivalent to the RTL, with the make target that reruns the proof
EQUIVALENT = {
}

# survivors waived, at most two in the table, each with its reason
WAIVED = {
    "66": "an episode starts only once the last one is idle, so thirds are asked and "
          "answered in access order and no higher access is ready to vote while the third "
          "of a lower one is on its way. eqy fails only on the waiting net, and the "
          "counterexample of a miter of the unit alone starts an episode while a third is "
          "on its way",
    "73": "the reset value of the rotating load priority only decides which load of "
          "the first bank conflict after reset reads first, both leave E1 in the same "
          "cycle either way, and the reset order is left open by the memory document",
}

# fixed operator list: (name, pattern, replacement)
OPERATORS = [
    ("eq-ne", r"==", "!="),
    ("ne-eq", r"!=", "=="),
    ("and-or", r"&&", "||"),
    ("or-and", r"\|\|", "&&"),
    ("plus-minus", r"(?<![+:])\+(?![+:=])", "-"),
    ("minus-plus", r"(?<![-:])-(?![-:=>])", "+"),
    ("lt-le", r"(?<![<])<(?![<=])", "<="),
    ("ge-gt", r">=", ">"),
    ("one-zero", r"1'b1", "1'b0"),
    ("zero-one", r"1'b0", "1'b1"),
    ("bitand-bitor", r"(?<![&])&(?![&=])", "|"),
    ("bitor-bitand", r"(?<![|])\|(?![|=])", "&"),
    ("not-drop", r"!(?!=)", ""),
    ("xor-xnor", r"\^(?!~)", "~^"),
]

CONTROL_WORDS = re.compile(
    r"\b(if|case|unique|priority)\b|"
    r"(valid|ready|stall|hold|flush|kill|req|gnt|grant|state|commit|trap|"
    r"redirect|busy|full|empty|sel|go|ack|en|live|pending|drain|retry)\w*\s*(<=|=)")
# macros of the shipped build; lines of other `ifdef branches are not drawn
SHIPPED_DEFINES = set()
DIRECTIVE = re.compile(r"^\s*`(ifdef|ifndef|elsif|else|endif)\b\s*(\w*)")
SKIP = re.compile(r"^\s*(//|import|module|endmodule|input|output|localparam|"
                  r"parameter|typedef|logic|`|assert|cover|assume|\)|\(|\.|for\s*\()")
INDEX = re.compile(r"\[[^\[\]]*\]")


def sources(unit):
    listing, _ = UNITS[unit]
    base = os.path.dirname(os.path.join(ROOT, listing))
    others = [UNIT_PREFIX[name] for name in UNIT_PREFIX
              if name != unit and UNITS[name][0] == listing]
    files = []
    with open(os.path.join(ROOT, listing)) as handle:
        for entry in handle:
            entry = entry.strip()
            if not entry or entry.startswith(("-", "+", "//")):
                continue
            name = os.path.basename(entry)
            if unit in UNIT_PREFIX and not name.startswith(UNIT_PREFIX[unit]):
                continue
            if any(name.startswith(prefix) for prefix in others):
                continue
            files.append(os.path.relpath(os.path.join(base, entry), ROOT))
    return files


def shipped_lines(lines):
    """Flags of the lines that the shipped build compiles."""
    stack = []
    flags = []
    for text in lines:
        match = DIRECTIVE.match(text)
        if match:
            kind, name = match.groups()
            if kind in ("ifdef", "ifndef"):
                taken = (name in SHIPPED_DEFINES) == (kind == "ifdef")
                stack.append([taken, taken])
            elif kind == "elsif" and stack:
                taken = not stack[-1][1] and name in SHIPPED_DEFINES
                stack[-1] = [taken, stack[-1][1] or taken]
            elif kind == "else" and stack:
                stack[-1] = [not stack[-1][1], True]
            elif kind == "endif" and stack:
                stack.pop()
            flags.append(False)
            continue
        flags.append(all(taken for taken, _ in stack))
    return flags


def added_lines(since):
    """Line numbers, per file, that the commits after since added to rtl/."""
    diff = subprocess.run(["git", "-C", ROOT, "diff", "-U0", "--no-color", since, "HEAD", "--", "rtl/"],
                          capture_output=True, text=True, check=True).stdout
    added = {}
    path = None
    for line in diff.splitlines():
        if line.startswith("+++ "):
            path = line[6:] if line.startswith("+++ b/") else None
            continue
        hunk = re.match(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", line)
        if hunk and path:
            first = int(hunk.group(1))
            count = int(hunk.group(2)) if hunk.group(2) is not None else 1
            added.setdefault(path, set()).update(range(first, first + count))
    return added


def candidates(units, since=None):
    control, data = [], []
    added = added_lines(since) if since else None
    for unit in units or UNITS:
        for path in sources(unit):
            if added is not None and path not in added:
                continue
            with open(os.path.join(ROOT, path)) as handle:
                lines = handle.read().splitlines()
            shipped = shipped_lines(lines)
            for number, text in enumerate(lines, 1):
                if added is not None and number not in added[path]:
                    continue
                if not shipped[number - 1]:
                    continue
                code = text.split("//")[0]
                if SKIP.match(code) or not code.strip():
                    continue
                if not any(re.search(pattern, outside_index(code))
                           for _, pattern, _ in OPERATORS):
                    continue
                row = f"{unit}\t{path}\t{number}"
                (control if CONTROL_WORDS.search(code) else data).append(row)
    return control, data


def shuf(rows, count, seed):
    with tempfile.NamedTemporaryFile("w", delete=False) as source:
        source.write((seed * 4096)[:65536])
    try:
        drawn = subprocess.run(
            ["shuf", "-n", str(count), f"--random-source={source.name}"],
            input="\n".join(rows) + "\n", capture_output=True, text=True, check=True)
    finally:
        os.unlink(source.name)
    return [line for line in drawn.stdout.splitlines() if line]


def read_table():
    if not os.path.exists(TABLE):
        return []
    with open(TABLE) as handle:
        lines = [line for line in handle.read().splitlines()
                 if line and not line.startswith("#")]
    return [dict(zip(COLUMNS, line.split("\t"))) for line in lines[1:]]


def read_draws():
    """The comment lines that record later draws, below the note."""
    if not os.path.exists(TABLE):
        return []
    with open(TABLE) as handle:
        comments = [line for line in handle.read().splitlines() if line.startswith("#")]
    return comments[NOTE.count("\n"):]


def write_table(rows, draws=None):
    draws = read_draws() if draws is None else draws
    os.makedirs(os.path.dirname(TABLE), exist_ok=True)
    with open(TABLE, "w") as handle:
        handle.write(NOTE)
        for line in draws:
            handle.write(line + "\n")
        handle.write("\t".join(COLUMNS) + "\n")
        for row in rows:
            handle.write("\t".join(str(row[column]) for column in COLUMNS) + "\n")


def outside_index(code):
    """The line with every bit select and index blanked out."""
    previous = None
    while previous != code:
        previous = code
        code = INDEX.sub(lambda match: " " * len(match.group(0)), code)
    return code


def mutate(text, index):
    order = OPERATORS[index % len(OPERATORS):] + OPERATORS[:index % len(OPERATORS)]
    code = text.split("//")[0].rstrip()
    visible = outside_index(code)
    for _, pattern, replacement in order:
        match = re.search(pattern, visible)
        if match:
            return code[:match.start()] + replacement + code[match.end():]
    return None


def draw(count, seed, units, since):
    rows = read_table()
    draws = read_draws()
    taken = {(row["file"], row["line"]) for row in rows}
    control, data = candidates(units, since)
    control = [row for row in control if tuple(row.split("\t")[1:]) not in taken]
    data = [row for row in data if tuple(row.split("\t")[1:]) not in taken]
    half = count // 2
    picked = [(row, "control") for row in shuf(control, half, seed)]
    picked += [(row, "data") for row in shuf(data, count - half, seed)]
    next_id = max([int(row["id"]) for row in rows] + [0]) + 1
    for entry, kind in picked:
        unit, path, number = entry.split("\t")
        with open(os.path.join(ROOT, path)) as handle:
            old = handle.read().splitlines()[int(number) - 1]
        new = mutate(old, next_id)
        if new is None:
            continue
        rows.append({"id": next_id, "unit": unit, "file": path, "line": number,
                     "class": kind, "old": old.strip(), "new": new.strip(),
                     "test": FILE_TESTS.get(path, UNITS[unit][1])})
        next_id += 1
    if since:
        first = next_id - len(picked)
        draws.append(f"# rows {first} to {next_id - 1}: draw --count {count} --seed {seed} "
                     f"--since {since}, over the lines added to rtl/ after {since}")
    write_table(rows, draws)
    print(f"{len(picked)} rows drawn from {len(control)} control and {len(data)} data lines, "
          f"{len(rows)} in the table")


def find_line(lines, row):
    """Index of the row's line, followed when edits above it moved it."""
    number = int(row["line"]) - 1
    if number < len(lines) and lines[number].strip() == row["old"]:
        return number
    matches = [index for index, text in enumerate(lines) if text.strip() == row["old"]]
    return matches[0] if len(matches) == 1 else None


def run_one(row, workdir):
    copy = os.path.join(workdir, f"m{row['id']}")
    if os.path.exists(copy):
        shutil.rmtree(copy)
    shutil.copytree(ROOT, copy, ignore=shutil.ignore_patterns("build", ".git"))
    path = os.path.join(copy, row["file"])
    with open(path) as handle:
        lines = handle.read().splitlines(keepends=True)
    number = find_line(lines, row)
    if number is None:
        return "line gone"
    indent = lines[number][:len(lines[number]) - len(lines[number].lstrip())]
    lines[number] = indent + row["new"] + "\n"
    with open(path, "w") as handle:
        handle.writelines(lines)
    result = subprocess.run(["make", "-s", "-C", copy, row["test"]],
                            capture_output=True, text=True)
    log = result.stdout + result.stderr
    with open(os.path.join(workdir, f"m{row['id']}.log"), "w") as handle:
        handle.write(log)
    shutil.rmtree(copy)
    if result.returncode == 0:
        return "survived"
    # A kill is a failed check, a failed assertion or the cycle watchdog of a
    # testbench that ran; a build error or a crash is no kill.
    ran_and_failed = re.search(r"\b\d+ passed, [1-9]\d* failed|watchdog|"
                               r"^(ERROR|FATAL): .*\n\s+Time: \d+", log, re.MULTILINE)
    if ran_and_failed:
        return "killed"
    return "no verdict (build error or crash, see make " + row["test"] + ")"


def apply(mutant_id, out):
    row = next(row for row in read_table() if row["id"] == mutant_id)
    with open(os.path.join(ROOT, row["file"])) as handle:
        lines = handle.read().splitlines(keepends=True)
    number = find_line(lines, row)
    if number is None:
        print(f"mutant {mutant_id}: line gone")
        return 1
    indent = lines[number][:len(lines[number]) - len(lines[number].lstrip())]
    lines[number] = indent + row["new"] + "\n"
    with open(out, "w") as handle:
        handle.writelines(lines)
    return 0


def prove_equivalent(mutant_id, workdir):
    """Rerun the survivor's equivalence proof; only a passing proof counts."""
    target = EQUIVALENT[mutant_id]
    result = subprocess.run(["make", "-s", "-C", ROOT, target], capture_output=True, text=True)
    log = result.stdout + result.stderr
    with open(os.path.join(workdir, f"m{mutant_id}-equiv.log"), "w") as handle:
        handle.write(log)
    if result.returncode == 0 and re.search(r"^.*\bPASS\b", log, re.MULTILINE):
        return f"survived, proved equivalent by make {target}"
    return f"survived, equivalence proof failed (make {target})"


def run(ids, units):
    rows = read_table()
    if ids:
        rows = [row for row in rows if row["id"] in ids]
    if units:
        rows = [row for row in rows if row["unit"] in units]
    if not rows:
        print("no mutant selected")
        return 1
    workdir = os.path.join(ROOT, "build", "mutants")
    os.makedirs(workdir, exist_ok=True)
    killed = 0
    failed = 0
    for row in rows:
        verdict = run_one(row, workdir)
        if verdict == "survived" and row["id"] in EQUIVALENT:
            verdict = prove_equivalent(row["id"], workdir)
        elif verdict == "survived" and row["id"] in WAIVED:
            verdict = "survived, waived: " + WAIVED[row["id"]]
        print(f"mutant {row['id']} {row['unit']} {row['file']}:{row['line']} {verdict}")
        if verdict == "killed" or verdict.startswith(("survived, proved", "survived, waived")):
            killed += 1
        else:
            failed += 1
    print(f"{killed} passed, {failed} failed")
    return 1 if failed else 0


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    draw_args = sub.add_parser("draw")
    draw_args.add_argument("--count", type=int, default=30)
    draw_args.add_argument("--seed", default="naha-dsp")
    draw_args.add_argument("--units", default="")
    draw_args.add_argument("--since", default="",
                           help="draw only from lines added to rtl/ after this commit")
    run_args = sub.add_parser("run")
    run_args.add_argument("--units", default="")
    run_args.add_argument("ids", nargs="*")
    list_args = sub.add_parser("list")
    list_args.add_argument("--units", default="")
    apply_args = sub.add_parser("apply")
    apply_args.add_argument("id")
    apply_args.add_argument("out")
    args = parser.parse_args()
    if args.command == "apply":
        return apply(args.id, args.out)
    if args.command == "draw":
        draw(args.count, args.seed, [unit for unit in args.units.split(",") if unit],
             args.since)
        return 0
    units = [unit for unit in args.units.split(",") if unit]
    if args.command == "list":
        print(" ".join(row["id"] for row in read_table() if not units or row["unit"] in units))
        return 0
    return run(args.ids, units)


if __name__ == "__main__":
    sys.exit(main())
