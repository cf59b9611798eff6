#!/usr/bin/env python3
# =============================================================================
# draw.py
# Draws RTL lines and faults for the mutant table
# =============================================================================
"""Append mutants to dv/mutants/mutants.tsv.

Lines are drawn with shuf from a fixed random source, half from control logic
and half from datapath logic, and each gets the first operator of a fixed list
that applies to it. Rows already in the table are kept, and a later draw only
adds rows. A replacement for a row whose line is gone is drawn with --kind and
a seed of its own, from the files of the same unit.
"""

import argparse
import re
import subprocess
from pathlib import Path

UNIT_TESTS = {
    "mem": "test-mem",
    "sort": "test-sort SORT_GROUPS=12",
    "code": "test-code",
    "sched": "test-sched",
    "queue": "test-top-quick",
}

# Common modules are caught by the bench of the module itself
COMMON_BENCH = {
    "dbs_ram_1r1w": "dbs_ram",
    "dbs_ram_1rw": "dbs_ram",
    "dbs_crc32c_table": "dbs_crc32c_combine",
}


def test_of(unit, path):
    if unit == "common":
        return "test-common-" + COMMON_BENCH.get(path.stem, path.stem)
    return UNIT_TESTS[unit]

# Operators in the order they are tried: (name, pattern, replacement)
OPERATORS = [
    ("eq-to-ne", r"==", "!="),
    ("ne-to-eq", r"!=", "=="),
    ("and-to-or", r"&&", "||"),
    ("or-to-and", r"\|\|", "&&"),
    ("lt-to-le", r"(?<=\s)<(?=\s)", "<="),
    ("gt-to-ge", r"(?<=\s)>(?=\s)", ">="),
    ("ge-to-gt", r"(?<=\s)>=(?=\s)", ">"),
    ("plus-to-minus", r"(?<=\s)\+(?=\s)", "-"),
    ("minus-to-plus", r"(?<=\s)-(?=\s)", "+"),
    ("one-to-zero", r"1'b1", "1'b0"),
    ("zero-to-one", r"1'b0", "1'b1"),
    ("drop-not", r"!(?=[a-z(])", ""),
    ("drop-invert", r"~(?=[a-z(])", ""),
]

CONTROL_WORDS = re.compile(
    r"\b(if|case|state\w*|\w*valid\w*|\w*ready\w*|\w*busy\w*|\w*done\w*|"
    r"\w*stop\w*|\w*start\w*|\w*last\w*|\w*full\w*|\w*empty\w*|\w*grant\w*|"
    r"\w*req\w*|\w*phase\w*)\b"
)


def unit_of(path):
    name = path.name
    folder = path.parent.name
    if folder == "ctrl":
        return "queue" if ("csr" in name or "queue" in name) else "sched"
    return folder


def candidates(files):
    rows = []
    for path in files:
        in_checks = False
        for number, text in enumerate(path.read_text().splitlines(), start=1):
            stripped = text.strip()
            if stripped.startswith("`ifndef SYNTHESIS"):
                in_checks = True
            if in_checks:
                if stripped.startswith("`endif"):
                    in_checks = False
                continue
            if not stripped or stripped.startswith("//"):
                continue
            if re.match(r"^(input|output|logic|localparam|parameter|typedef|module|import)\b", stripped):
                continue
            code = stripped.split("//")[0]
            for name, pattern, replacement in OPERATORS:
                if re.search(pattern, code):
                    new = re.sub(pattern, replacement, code, count=1)
                    kind = "control" if CONTROL_WORDS.search(code) else "data"
                    rows.append((str(path), number, kind, name, code.rstrip(), new.rstrip()))
                    break
    return rows


def shuf(lines, count, seed):
    source = subprocess.run(
        ["openssl", "enc", "-aes-256-ctr", "-pass", f"pass:{seed}", "-nosalt"],
        input=b"\0" * 65536, capture_output=True, check=True).stdout
    Path("build/mutants").mkdir(parents=True, exist_ok=True)
    random_file = Path("build/mutants/random-source")
    random_file.write_bytes(source)
    result = subprocess.run(
        ["shuf", "-n", str(count), f"--random-source={random_file}"],
        input="\n".join(lines) + "\n", capture_output=True, text=True, check=True)
    return [line for line in result.stdout.splitlines() if line]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--seed", default="duddon-bsc-mutants")
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--kind", choices=["control", "data"],
                        help="draw every row from this class")
    parser.add_argument("files", nargs="+")
    args = parser.parse_args()

    table = Path(args.table)
    existing = table.read_text().splitlines() if table.exists() else []
    taken = {tuple(line.split("\t")[2:4]) for line in existing
             if line and not line.startswith(("#", "id\t"))}
    rows = [row for row in candidates([Path(name) for name in args.files])
            if (row[0], str(row[1])) not in taken]

    keyed = {f"{row[0]}:{row[1]}": row for row in rows}
    control = [key for key, row in keyed.items() if row[2] == "control"]
    data = [key for key, row in keyed.items() if row[2] == "data"]
    if args.kind == "control":
        picked = shuf(control, args.count, args.seed + "-control")
    elif args.kind == "data":
        picked = shuf(data, args.count, args.seed + "-data")
    else:
        picked = shuf(control, args.count // 2, args.seed + "-control")
        picked += shuf(data, args.count - args.count // 2, args.seed + "-data")

    if not existing:
        existing = ["# Deliberate test bugs. Each row is a one-line fault that dv/mutants/run.sh "
                    "applies to a copy of the tree, never to the product.",
                    "id\tunit\tfile\tline\tclass\toperator\told\tnew\ttest\tdisposition"]
    next_id = max([int(line.split("\t")[0][1:]) for line in existing
                   if re.match(r"M[0-9]+\t", line)] + [0]) + 1
    for key in picked:
        path, number, kind, name, old, new = keyed[key]
        unit = unit_of(Path(path))
        existing.append("\t".join([
            f"M{next_id:02d}", unit, path, str(number), kind, name, old, new,
            test_of(unit, Path(path)), "-"]))
        next_id += 1
    table.write_text("\n".join(existing) + "\n")


if __name__ == "__main__":
    main()
