#!/usr/bin/env python3
"""Apply one row of mutants.csv to a copy of its source file."""

import argparse
import csv
import re
import sys
from pathlib import Path


def read_table(table):
    with open(table, newline="") as handle:
        return list(csv.DictReader(handle))


def find_line(lines, row):
    """Line number of the row's original text in lines, or None."""
    number = int(row["line"])
    if number <= len(lines) and lines[number - 1] == row["old"]:
        return number
    # An edit above the line moves it; the row follows its text if that is still unique
    matches = [index + 1 for index, text in enumerate(lines) if text == row["old"]]
    return matches[0] if len(matches) == 1 else None


def apply(lines, row, number):
    mutated = list(lines)
    mutated[number - 1] = row["new"]
    return mutated


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", required=True, help="mutant table")
    parser.add_argument("--row", required=True, help="row id")
    parser.add_argument("--source", required=True, help="copy of the row's RTL file")
    parser.add_argument("--out", required=True, help="mutated file to write")
    parser.add_argument("--rename", default="",
                        help="suffix for the file's module name, so that the original and "
                             "the mutant can be read side by side")
    args = parser.parse_args()

    rows = [row for row in read_table(args.table) if row["id"] == args.row]
    if len(rows) != 1:
        sys.exit(f"mutant.py: row {args.row} is not in {args.table} exactly once")
    row = rows[0]
    if Path(args.source).name != Path(row["file"]).name:
        sys.exit(f"mutant.py: row {args.row} changes {row['file']}, not {args.source}")

    lines = Path(args.source).read_text().split("\n")
    number = find_line(lines, row)
    if number is None:
        sys.exit(f"mutant.py: line gone, row {args.row} text is not in {args.source} once")
    mutated = apply(lines, row, number)

    if args.rename:
        declarations = [index for index, text in enumerate(mutated)
                        if re.match(r"^module\s+\w+", text)]
        if len(declarations) != 1:
            sys.exit(f"mutant.py: {args.source} must declare exactly one module")
        index = declarations[0]
        mutated[index] = re.sub(r"^module\s+(\w+)", rf"module \g<1>{args.rename}", mutated[index])

    Path(args.out).write_text("\n".join(mutated))
    print(f"mutant.py: row {args.row} applied at line {number} of {args.source}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
