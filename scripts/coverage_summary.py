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
    parser.add_argument("--exclude", action="append", default=[],
                        help="a folder under --rtl whose files are not design RTL")
    parser.add_argument("--min-line", type=float, default=None)
    parser.add_argument("--min-branch", type=float, default=None)
    parser.add_argument("--cover-points", action="store_true",
                        help="require every cover property to be hit at least once")
    parser.add_argument("--known-cover", default=None,
                        help="file of cover points known not to be hit, one '<file>:<name> reason' a line")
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
        if any(path.startswith(os.path.realpath(folder) + os.sep) for folder in args.exclude):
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

    status = 0
    line_percent = 100.0 * totals[0] / totals[1] if totals[1] else 0.0
    branch_percent = 100.0 * totals[2] / totals[3] if totals[3] else 0.0
    if args.min_line is not None and line_percent < args.min_line:
        print(f"coverage: FAIL: lines {line_percent:.1f}% below {args.min_line}%")
        status = 1
    if args.min_branch is not None and branch_percent < args.min_branch:
        print(f"coverage: FAIL: branches {branch_percent:.1f}% below {args.min_branch}%")
        status = 1

    if args.cover_points:
        points = cover_points(merged)
        if not points:
            print("coverage: FAIL: the data holds no cover point")
            return 1
        known = {}
        if args.known_cover and os.path.exists(args.known_cover):
            with open(args.known_cover, encoding="utf-8") as handle:
                for line in handle:
                    if line.strip() and not line.startswith("#"):
                        name, _, reason = line.strip().partition(" ")
                        known[name] = reason
        print(f"{'cover point':<44} hits")
        for name in sorted(points):
            print(f"{name:<44} {points[name]}")
            if points[name] == 0 and name in known:
                print(f"coverage: KNOWN: cover point {name} never hit: {known[name]}")
            elif points[name] == 0:
                print(f"coverage: FAIL: cover point {name} never hit")
                status = 1
            elif name in known:
                print(f"coverage: note: cover point {name} is listed as known but was hit")
    if status == 0 and (args.min_line is not None or args.min_branch is not None):
        print(f"coverage: PASS: lines {line_percent:.1f}%, branches {branch_percent:.1f}%")
    return status


def cover_points(merged):
    """Sums the hits of every cover property over all instances, by its name."""
    points = {}
    with open(merged, encoding="utf-8", errors="replace") as handle:
        for line in handle:
            if not line.startswith("C '") or "\x01t\x02user" not in line:
                continue
            key, count = line.rsplit(" ", 1)
            fields = dict(item.split("\x02", 1) for item in key[3:-1].split("\x01") if "\x02" in item)
            name = f"{os.path.basename(fields.get('f', '?'))}:{fields.get('o', '?')}"
            points[name] = points.get(name, 0) + int(count)
    return points


if __name__ == "__main__":
    sys.exit(main())
