#!/usr/bin/env python3
"""Merge Verilator coverage data and summarize line and branch coverage per RTL file."""

import argparse
import glob
import os
import subprocess
import sys


def parse_info(path):
    files = {}
    current = None
    with open(path, encoding="utf-8") as handle:
        for line in handle:
            line = line.strip()
            if line.startswith("SF:"):
                current = files.setdefault(line[3:], {"lines": {}, "branches": {}})
            elif current is None:
                continue
            elif line.startswith("DA:"):
                number, count = line[3:].split(",")[:2]
                lines = current["lines"]
                lines[number] = max(lines.get(number, 0), int(count))
            elif line.startswith("BRDA:"):
                # Points on one line may share a name, so key them by their order
                taken = line[5:].rsplit(",", 1)[1]
                branches = current["branches"]
                branches[len(branches)] = 0 if taken == "-" else int(taken)
            elif line == "end_of_record":
                current = None
    return files


def percent(hit, total):
    return f"{100.0 * hit / total:6.1f}%" if total else "     -"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("data_dir")
    parser.add_argument("--out", required=True)
    parser.add_argument("--rtl", default="rtl")
    parser.add_argument("--verilator-coverage", default="verilator_coverage")
    args = parser.parse_args()

    data = sorted(glob.glob(os.path.join(args.data_dir, "*.dat")))
    if not data:
        print(f"coverage: ERROR: no coverage data in {args.data_dir}", file=sys.stderr)
        return 1
    merged = os.path.join(args.out, "merged.dat")
    info = os.path.join(args.out, "merged.info")
    subprocess.run([args.verilator_coverage, "--write", merged] + data, check=True)
    subprocess.run([args.verilator_coverage, "--write-info", info, merged], check=True)
    subprocess.run([args.verilator_coverage, "--annotate", os.path.join(args.out, "annotated"),
                    "--annotate-min", "1", merged], check=True, stdout=subprocess.DEVNULL)

    rtl_root = os.path.realpath(args.rtl)
    rows = []
    for name, record in parse_info(info).items():
        path = os.path.realpath(name)
        if not path.startswith(rtl_root + os.sep):
            continue
        lines = record["lines"].values()
        branches = record["branches"].values()
        rows.append((os.path.relpath(path), sum(1 for c in lines if c), len(lines),
                     sum(1 for c in branches if c), len(branches)))
    if not rows:
        print(f"coverage: ERROR: the data covers no file under {args.rtl}/", file=sys.stderr)
        return 1
    rows.sort()

    width = max(len(row[0]) for row in rows + [("total",)])
    text = [f"{'file':<{width}}  {'lines':^13} {'line %':>7}  {'branches':^13} {'branch %':>8}"]
    for name, line_hit, line_total, branch_hit, branch_total in rows:
        text.append(f"{name:<{width}}  {line_hit:>6}/{line_total:<6} {percent(line_hit, line_total)}"
                    f"  {branch_hit:>6}/{branch_total:<6} {percent(branch_hit, branch_total):>8}")
    totals = [sum(row[column] for row in rows) for column in range(1, 5)]
    text.append(f"{'total':<{width}}  {totals[0]:>6}/{totals[1]:<6} {percent(totals[0], totals[1])}"
                f"  {totals[2]:>6}/{totals[3]:<6} {percent(totals[2], totals[3]):>8}")
    summary = os.path.join(args.out, "summary.txt")
    with open(summary, "w", encoding="utf-8") as handle:
        handle.write("\n".join(text) + "\n")
    print("\n".join(text))
    print(f"coverage: summary in {summary}, merged data in {merged}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
