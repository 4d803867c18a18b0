#!/usr/bin/env python3
import argparse
import csv
import sys
from pathlib import Path


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default="dv/mutants/table.tsv")
    parser.add_argument("--id", required=True)
    parser.add_argument("--out", required=True)
    arguments = parser.parse_args()

    lines = [line for line in Path(arguments.table).read_text().splitlines(True) if not line.startswith("#")]
    rows = [row for row in csv.DictReader(lines, delimiter="\t") if row["id"] == arguments.id]
    if len(rows) != 1:
        print(f"mutant {arguments.id}: not in {arguments.table}")
        return 1
    row = rows[0]

    # the row names its line, and a unique match of the old text stands in when lines have moved
    source = Path(row["file"]).read_text().splitlines(True)
    index = int(row["line"]) - 1
    if index >= len(source) or source[index].strip() != row["old"]:
        matches = [number for number, text in enumerate(source) if text.strip() == row["old"]]
        if len(matches) != 1:
            print(f"mutant {arguments.id}: line gone from {row['file']}")
            return 1
        index = matches[0]
    indent = source[index][:len(source[index]) - len(source[index].lstrip())]
    source[index] = indent + row["new"] + "\n"

    target = Path(arguments.out) / Path(row["file"]).name
    target.parent.mkdir(parents=True, exist_ok=True)
    target.write_text("".join(source))
    print(f"mutant {arguments.id}: {row['file']}:{index + 1} applied to {target}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
