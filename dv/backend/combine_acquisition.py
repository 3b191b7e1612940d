#!/usr/bin/env python3
"""Acquisition figures of a back-end scenario run in parts, checked on their sum."""

import argparse
import pathlib
import re
import sys
from collections import defaultdict

TARGET_SHARE = 0.98
BURSTS_LEAST = 500
NOISE_WINDOWS_LEAST = 500
# The frequency tolerance may be missed by one record in a thousand
FREQUENCY_MISSES_PER_RECORD = 1 / 1000

ACQUISITION = re.compile(r"^part acquisition sent (\d+) acquired (\d+) noise (\d+) false_records (\d+) "
                         r"bad_codewords (\d+)$")
FREQUENCY = re.compile(r"^part frequency es_n0 (\S+) records (\d+) misses (\d+) tolerance (\S+)$")


def read_truth(folder):
    """Config, signal and noise bursts of a part. A canceller source's frame only carries the interference
    and is not counted, as the testbench does not count it."""
    config = {}
    kinds = {}
    sources = set()
    for line in (folder / "truth.txt").read_text().splitlines():
        fields = line.split()
        if len(fields) >= 3 and fields[0] == "config":
            config[fields[1]] = fields[2]
        elif len(fields) >= 4 and fields[0] == "burst":
            kinds[fields[1]] = fields[3]
        elif len(fields) >= 3 and fields[0] == "role" and fields[2] == "source":
            sources.add(fields[1])
    signal = sum(1 for burst, kind in kinds.items() if kind == "signal" and burst not in sources)
    noise = sum(1 for kind in kinds.values() if kind == "noise")
    return config, signal, noise


def read_part(folder, failures):
    """Counts of one part, or None when the part did not run to its end with every check passed."""
    log = folder / "sim.log"
    if not (folder / "truth.txt").exists() or not log.exists():
        failures.append(f"{folder}: no case or no simulation log")
        return None
    config, signal, noise = read_truth(folder)
    text = log.read_text().splitlines()
    if "harness checks passed" not in text or any(line.startswith(("FAIL", "ERROR")) for line in text):
        failures.append(f"{folder}: the harness reported a failure (see {log})")
        return None
    acquisition = [ACQUISITION.match(line) for line in text]
    acquisition = [match for match in acquisition if match]
    if len(acquisition) != 1:
        failures.append(f"{folder}: {len(acquisition)} acquisition lines in {log}, expected one")
        return None
    sent, acquired, noise_bursts, false_records, bad_codewords = map(int, acquisition[0].groups())
    if sent != signal or noise_bursts != noise:
        failures.append(f"{folder}: the log counts {sent} bursts and {noise_bursts} noise bursts, "
                        f"the case holds {signal} and {noise}")
    frequency = {}
    for line in text:
        match = FREQUENCY.match(line)
        if match:
            frequency[float(match[1])] = (int(match[2]), int(match[3]), float(match[4]))
    return {"folder": folder, "part": int(config.get("part", -1)), "parts": int(config.get("parts", 0)),
            "seed": config.get("seed"), "sent": sent, "acquired": acquired, "noise": noise_bursts,
            "false_records": false_records, "bad_codewords": bad_codewords, "frequency": frequency}


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("folders", nargs="+", type=pathlib.Path, help="case folder of every part")
    args = parser.parse_args()

    failures = []
    parts = [read_part(folder, failures) for folder in args.folders]
    parts = [part for part in parts if part is not None]

    # every part exactly once, each on its own seed
    if parts:
        expected = {part["parts"] for part in parts}
        indices = sorted(part["part"] for part in parts)
        if len(expected) != 1 or indices != list(range(len(args.folders))) or expected != {len(args.folders)}:
            failures.append(f"parts {indices} of {sorted(expected)} given, every part of the scenario is needed")
        seeds = [part["seed"] for part in parts]
        if len(set(seeds)) != len(seeds):
            failures.append(f"parts share a seed: {seeds}")

    print(f"{'part':>4}  {'seed':>6}  {'sent':>5}  {'acquired':>8}  {'share':>8}  {'noise':>5}  {'false':>5}")
    for part in sorted(parts, key=lambda p: p["part"]):
        share = part["acquired"] / part["sent"] if part["sent"] else 0.0
        print(f"{part['part']:>4}  {part['seed']:>6}  {part['sent']:>5}  {part['acquired']:>8}  "
              f"{100 * share:>7.2f}%  {part['noise']:>5}  {part['false_records']:>5}")

    sent = sum(part["sent"] for part in parts)
    acquired = sum(part["acquired"] for part in parts)
    noise = sum(part["noise"] for part in parts)
    false_records = sum(part["false_records"] for part in parts)
    bad_codewords = sum(part["bad_codewords"] for part in parts)
    share = acquired / sent if sent else 0.0
    print(f"all parts: {acquired} of {sent} bursts acquired = {100 * share:.2f} % (target {100 * TARGET_SHARE:.0f} %), "
          f"{noise} noise bursts, {false_records} records matching no frame, "
          f"{bad_codewords} codewords delivered as good with wrong data")
    if share < TARGET_SHARE:
        failures.append(f"acquired {acquired} of {sent} bursts ({100 * share:.2f} %), target {100 * TARGET_SHARE:.0f} %")
    if sent < BURSTS_LEAST:
        failures.append(f"{sent} bursts, the target is stated over {BURSTS_LEAST}")
    if noise < NOISE_WINDOWS_LEAST:
        failures.append(f"{noise} noise bursts, the target is stated over {NOISE_WINDOWS_LEAST}")
    if bad_codewords:
        failures.append(f"{bad_codewords} codewords delivered as good with data that was not sent")

    groups = defaultdict(lambda: [0, 0, 0.0])
    for part in parts:
        for es_n0, (records, misses, tolerance) in part["frequency"].items():
            groups[es_n0][0] += records
            groups[es_n0][1] += misses
            groups[es_n0][2] = tolerance
    if parts and not groups:
        failures.append("no frame frequency was checked")
    for es_n0, (records, misses, tolerance) in sorted(groups.items()):
        allowed = int(records * FREQUENCY_MISSES_PER_RECORD)
        print(f"frame frequency at {es_n0:.2f} dB: {records} records, {misses} beyond +-{tolerance:.0f} Hz "
              f"({allowed} allowed)")
        if misses > allowed:
            failures.append(f"{misses} of {records} records at {es_n0:.2f} dB beyond +-{tolerance:.0f} Hz, "
                            f"{allowed} allowed")

    if failures:
        for failure in failures[1:]:
            print(f"  also: {failure}")
        print(f"FAIL: {failures[0]}")
        return 1
    print("PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
