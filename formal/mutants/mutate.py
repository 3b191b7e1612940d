#!/usr/bin/env python3
"""Write the mutated copy of one fault table row's file for an equivalence proof."""
import argparse
import os
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.tsv")
COLUMNS = ["id", "unit", "file", "line", "kind", "old", "new", "test", "waiver"]


def find_row(mutant):
    with open(TABLE) as handle:
        for number, text in enumerate(handle):
            if number == 0 or not text.strip():
                continue
            row = dict(zip(COLUMNS, text.rstrip("\n").split("\t")))
            if row["id"] == mutant:
                return row
    return None


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--id", required=True)
    parser.add_argument("--out", required=True, help="folder for the mutated file")
    args = parser.parse_args()

    row = find_row(args.id)
    if row is None:
        print(f"{args.id}: not in the fault table", file=sys.stderr)
        return 1
    with open(os.path.join(ROOT, row["file"])) as handle:
        lines = handle.read().split("\n")

    # Same substitution as the fault runner, so the proof sees the tested fault
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        print(f"{args.id}: line {row['line']} of {row['file']} no longer matches the row",
              file=sys.stderr)
        return 1
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"]

    os.makedirs(args.out, exist_ok=True)
    target = os.path.join(args.out, os.path.basename(row["file"]))
    with open(target, "w") as handle:
        handle.write("\n".join(lines))
    print(f"{args.id}: {target}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
