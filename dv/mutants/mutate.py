#!/usr/bin/env python3
# =============================================================================
# mutate.py
# Finds mutant lines by text and applies them
# =============================================================================
"""Line lookup for the mutant table.

A row's line is found by its exact old text, so that a line that only moved
still applies. The text at the recorded line is used when it matches.
Otherwise the one line of the file with that text is used, or the nearest to
the recorded number when there are several. A row with no such line is gone.
"""

import argparse
import sys
from pathlib import Path

COLUMNS = ["id", "unit", "file", "line", "class", "operator", "old", "new", "test", "disposition"]


def code_of(text):
    return text.strip().split("//")[0].rstrip()


def find_line(lines, recorded, old):
    if 1 <= recorded <= len(lines) and code_of(lines[recorded - 1]) == old:
        return recorded
    matches = [number for number, text in enumerate(lines, start=1) if code_of(text) == old]
    if not matches:
        return 0
    nearest = min(matches, key=lambda number: (abs(number - recorded), number))
    if len(matches) > 1:
        print(f"mutate: line {recorded} moved and its text is on lines "
              f"{', '.join(map(str, matches))}, so {nearest} is taken; check the row", file=sys.stderr)
    return nearest


def read_table(path):
    rows = []
    for text in Path(path).read_text().splitlines():
        if not text or text.startswith("#") or text.startswith("id\t"):
            continue
        fields = text.split("\t")
        if len(fields) != len(COLUMNS):
            sys.exit(f"mutate: {path}: row with {len(fields)} fields, {len(COLUMNS)} expected: {text}")
        rows.append(dict(zip(COLUMNS, fields)))
    return rows


# -----------------------------------------------------------------------------
# Commands
# -----------------------------------------------------------------------------
def apply(args):
    path = Path(args.copy) / args.file
    if not path.exists():
        print(0)
        return 0
    lines = path.read_text().split("\n")
    number = find_line(lines, int(args.line), args.old)
    if number == 0:
        print(0)
        return 0
    lines[number - 1] = lines[number - 1].replace(args.old, args.new, 1)
    path.write_text("\n".join(lines))
    print(number)
    return 0


def relocate(args):
    table = Path(args.table)
    out = []
    moved = 0
    gone = []
    for text in table.read_text().splitlines():
        fields = text.split("\t")
        if text.startswith(("#", "id\t")) or len(fields) != len(COLUMNS):
            out.append(text)
            continue
        row = dict(zip(COLUMNS, fields))
        path = Path(row["file"])
        number = 0
        if path.exists():
            number = find_line(path.read_text().split("\n"), int(row["line"]), row["old"])
        if number == 0:
            gone.append(row["id"])
        elif number != int(row["line"]):
            print(f"{row['id']}: {row['file']} line {row['line']} moved to {number}")
            fields[COLUMNS.index("line")] = str(number)
            moved += 1
        out.append("\t".join(fields))
    table.write_text("\n".join(out) + "\n")
    print(f"relocate: {moved} rows moved, {len(gone)} gone{': ' + ' '.join(gone) if gone else ''}")
    return 1 if gone else 0


def rows(args):
    for row in read_table(args.table):
        print("\t".join(row[name] for name in COLUMNS))
    return 0


def main():
    parser = argparse.ArgumentParser()
    commands = parser.add_subparsers(dest="command", required=True)

    command = commands.add_parser("apply", help="apply one row to a copy, print the line used")
    command.add_argument("copy")
    command.add_argument("file")
    command.add_argument("line")
    command.add_argument("old")
    command.add_argument("new")
    command.set_defaults(run=apply)

    command = commands.add_parser("relocate", help="update moved line numbers in the table")
    command.add_argument("--table", default="dv/mutants/mutants.tsv")
    command.set_defaults(run=relocate)

    command = commands.add_parser("rows", help="print the checked rows of the table")
    command.add_argument("--table", default="dv/mutants/mutants.tsv")
    command.set_defaults(run=rows)

    args = parser.parse_args()
    sys.exit(args.run(args))


if __name__ == "__main__":
    main()
