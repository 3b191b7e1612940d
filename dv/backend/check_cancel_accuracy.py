#!/usr/bin/env python3
"""Victim symbol error rate with cancellation, by source side, from the records of cancel_accuracy."""

import argparse
import math
import pathlib
import sys

from check_accuracy import MIN_SYMBOLS, RS_K, TARGET_RATIO, codewords, count_codeword, read_records, read_truth

SIDES = (1, -1)
SIDE_NAMES = {1: "+25 kHz", -1: "-25 kHz"}


def read_victims(path):
    """Bursts with the victim role, and each victim channel's source."""
    victims, sources = set(), []
    for line in path.read_text().splitlines():
        fields = line.split()
        if len(fields) >= 3 and fields[0] == "role" and fields[2] == "victim":
            victims.add(int(fields[1]))
        elif len(fields) >= 2 and fields[:2] == ["config", "cancel_source"]:
            sources = [int(value) for value in fields[2:]]
    return victims, sources


def read_model_symbols(path):
    """Payload symbols the bit-true model decided and got wrong, by burst."""
    counts = {}
    for line in path.read_text().splitlines():
        fields = line.split()
        if fields and fields[0] == "symbols":
            counts[int(fields[1])] = (int(fields[2]), int(fields[3]))
    return counts


def count_victims(records, bursts, group_of, groups):
    """Symbols and symbol errors in the failed codewords of the victims' records, by group, with the
    full-length codewords and their failures, the frames with a record, and the codewords that decoded to
    other data without a flag."""
    symbols = {group: 0 for group in groups}
    errors = {group: 0 for group in groups}
    full = {group: [0, 0] for group in groups}
    delivered = {group: set() for group in groups}
    miscorrected = 0
    for record in records:
        if record["burst"] not in group_of:
            continue
        group = group_of[record["burst"]]
        burst = bursts[record["burst"]]
        delivered[group].add(record["burst"])
        for index, coded_start, start, k in codewords(record["length"]):
            if start + k > record["payload_bytes"]:
                break
            sent = burst["payload"][start:start + k]
            received = record["payload"][start:start + k]
            failed = record["failed"] >> index & 1
            if k == RS_K:
                full[group][0] += 1
                full[group][1] += failed
            if not failed:
                if received != sent:
                    miscorrected += 1
                continue
            counted, wrong = count_codeword(sent, received, coded_start)
            symbols[group] += counted
            errors[group] += wrong
    return symbols, errors, full, delivered, miscorrected


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("folder", type=pathlib.Path)
    args = parser.parse_args()

    config, bursts = read_truth(args.folder / "truth.txt")
    victims, sources = read_victims(args.folder / "truth.txt")
    records = read_records(args.folder / "records.txt")
    model_symbols = read_model_symbols(args.folder / "records.txt")
    float_ser = dict(zip(SIDES, (float(value) for value in config["float_ser"].split(","))))
    side_of = {burst: sources[bursts[burst]["channel"]] - bursts[burst]["channel"] for burst in victims}

    symbols, errors, full, delivered, miscorrected = count_victims(records, bursts, side_of, SIDES)

    status = 0
    antennas = "two antennas" if int(config.get("antenna_enable_b", "0"), 0) else "one antenna"
    print(f"victims at Es/N0 {config['es_n0']} dB on {antennas} with cancellation, sources at L1, CANCEL_STEP FAST "
          f"{config['cancel_fast']} SLOW {config['cancel_slow']}")
    for side in SIDES:
        frames = [burst for burst in victims if side_of[burst] == side]
        decided = sum(model_symbols.get(burst, (0, 0))[0] for burst in frames)
        wrong = sum(model_symbols.get(burst, (0, 0))[1] for burst in frames)
        name = SIDE_NAMES[side]
        print(f"source {name}: {len(frames)} victim frames sent, {len(delivered[side])} with a record, "
              f"full-length codewords {full[side][0]}, failed {full[side][1]}")
        if decided:
            print(f"  bit-true model, every payload symbol of the same frames: {wrong} of {decided} wrong "
                  f"({wrong / decided:.4e})")
        if symbols[side] < MIN_SYMBOLS:
            print(f"FAIL: source {name}: only {symbols[side]} symbols could be counted, at least {MIN_SYMBOLS} "
                  "are needed")
            status = 1
            continue
        ser = errors[side] / symbols[side]
        sigma = math.sqrt(errors[side]) / symbols[side]
        limit = TARGET_RATIO * float_ser[side]
        print(f"  RTL symbol error rate {ser:.4e} +- {sigma:.1e} ({errors[side]} of {symbols[side]} payload "
              "symbols in failed codewords)")
        print(f"  float model with cancellation {float_ser[side]:.3e}, limit {TARGET_RATIO} x = {limit:.4e}, "
              f"ratio {ser / float_ser[side]:.3f}")
        if ser > limit:
            print(f"FAIL: source {name}: RTL symbol error rate {ser:.4e} above {limit:.4e}")
            status = 1
    if miscorrected:
        print(f"victim codewords decoded to other data without a failure flag: {miscorrected}")
    if status == 0:
        print("PASS")
    return status


if __name__ == "__main__":
    sys.exit(main())
