#!/usr/bin/env python3
"""Compare the records of one canceller scenario run with cancellation off and on.

Both runs see the same boundary samples. A source's samples leave the canceller
unchanged, so every record of a source channel must be the same in both runs.
A victim's frame that gives a record in both runs must carry the same time
stamp, and status bit 6 only with cancellation on. Whether each record is right
is checked in its own run, against the bit-true model. The summary gives the
model's payload symbol errors and the records' failed codewords of every victim
frame, and the model must show fewer symbol errors with cancellation on.

    dv/backend/compare_cancel.py build/backend_cancel
"""

import pathlib
import sys

STATUS_REFERENCE = 0x40
KEYS = ("channel", "index", "burst", "length", "frame_type", "sequence", "status", "failed", "corrected",
        "payload_bytes", "timing", "frequency", "power", "time_stamp", "header_cycle")
# Everything but the cycle of the header write, which other channels' records can move
SAME = ("length", "frame_type", "sequence", "status", "failed", "corrected", "payload_bytes", "timing", "frequency",
        "power", "time_stamp", "payload")


def read_truth(path):
    bursts = {}
    for line in path.read_text().splitlines():
        fields = line.split()
        if not fields:
            continue
        if fields[0] == "burst":
            bursts[int(fields[1])] = dict(channel=int(fields[2]), es_n0=float(fields[13]), role="-", level="-",
                                          symbols=0)
        elif fields[0] == "role":
            bursts[int(fields[1])].update(role=fields[2], level=fields[3])
        elif fields[0] == "bits":
            # the first token carries two bits, every later one up to three
            bursts[int(fields[1])]["symbols"] = 1 + (len(fields[2]) - 2 + 2) // 3
    return bursts


def read_run(path):
    records, symbols = [], {}
    for line in path.read_text().splitlines():
        fields = line.split()
        if not fields:
            continue
        if fields[0] == "record":
            record = dict(zip(KEYS, (int(v) for v in fields[1:16])))
            record["payload"] = fields[16] if len(fields) > 16 else ""
            records.append(record)
        elif fields[0] == "symbols":
            symbols[int(fields[1])] = (int(fields[2]), int(fields[3]))
    return records, symbols


def outcome(record, decided, errors, total):
    if record is None:
        text = "no record"
    else:
        failed = bin(record["failed"]).count("1")
        text = f"{failed} failed cw" + (", bit 6" if record["status"] & STATUS_REFERENCE else "")
    if decided:
        text = f"{errors}/{decided} wrong, " + text
    elif total:
        text = f"not decided, {text}"
    return text


def main():
    if len(sys.argv) != 2:
        print(__doc__)
        return 2
    folder = pathlib.Path(sys.argv[1])
    try:
        bursts = read_truth(folder / "truth.txt")
        off, off_symbols = read_run(folder / "records_off.txt")
        on, on_symbols = read_run(folder / "records_on.txt")
    except OSError as error:
        print(f"FAIL: {error}")
        return 1
    problems = []
    if not off or not on:
        print("FAIL: a run has no records")
        return 1

    # Sources
    sources = sorted({b["channel"] for b in bursts.values() if b["role"] == "source"})
    compared = 0
    for channel in sources:
        first = [r for r in off if r["channel"] == channel]
        second = [r for r in on if r["channel"] == channel]
        if len(first) != len(second):
            problems.append(f"source channel {channel}: {len(first)} records off, {len(second)} on")
        for a, b in zip(first, second):
            differing = [key for key in SAME if a[key] != b[key]]
            if differing:
                problems.append(f"source channel {channel} record {a['index']}: {' '.join(differing)} differ")
            compared += 1

    # Victims
    by_burst = [{r["burst"]: r for r in run if r["burst"] >= 0} for run in (off, on)]
    rows, both, referenced = [], 0, 0
    totals = [0, 0]
    for burst_id, burst in sorted(bursts.items(), key=lambda item: (item[1]["channel"], item[0])):
        if burst["role"] != "victim":
            continue
        pair = [run.get(burst_id) for run in by_burst]
        counts = [symbols.get(burst_id, (0, 0)) for symbols in (off_symbols, on_symbols)]
        for k, (decided, errors) in enumerate(counts):
            # a frame the model never decided counts as all of its symbols wrong
            totals[k] += errors if decided else burst["symbols"]
        if pair[0] and pair[0]["status"] & STATUS_REFERENCE:
            problems.append(f"burst {burst_id}: status bit 6 with cancellation off")
        if pair[1] and pair[1]["status"] & STATUS_REFERENCE:
            referenced += 1
        if pair[0] and pair[1]:
            both += 1
            if pair[0]["time_stamp"] != pair[1]["time_stamp"]:
                problems.append(f"burst {burst_id} on channel {burst['channel']}: time stamp {pair[0]['time_stamp']} "
                                f"off and {pair[1]['time_stamp']} on")
        rows.append((burst["channel"], burst_id, burst["level"], burst["es_n0"],
                     outcome(pair[0], *counts[0], burst["symbols"]), outcome(pair[1], *counts[1], burst["symbols"])))

    print("victim frames with cancellation off and on (payload symbols wrong in the model, failed codewords and "
          "status bit 6 in the record):")
    print(f"  {'channel':>7}  {'burst':>5}  {'source dB':>9}  {'Es/N0':>6}  {'off':<34}  on")
    for channel, burst_id, level, es_n0, first, second in rows:
        print(f"  {channel:>7}  {burst_id:>5}  {level:>9}  {es_n0:>6.2f}  {first:<34}  {second}")
    print(f"payload symbols wrong over every victim frame, a frame without decisions counted whole: {totals[0]} off, "
          f"{totals[1]} on")
    print(f"source records equal in both runs: {compared}; victim frames with a record in both runs: {both}, with "
          f"status bit 6 on: {referenced}")
    if not compared:
        problems.append("no source record to compare")
    if not both:
        problems.append("no victim frame gave a record in both runs, so no time stamp was compared")
    if not referenced:
        problems.append("no victim record carries status bit 6 with cancellation on")
    if totals[1] >= totals[0]:
        problems.append(f"the model shows no fewer symbol errors with cancellation on ({totals[1]}) than off "
                        f"({totals[0]})")

    for problem in problems[:40]:
        print(f"ERROR: {problem}")
    if problems:
        print(f"FAIL: {len(problems)} problems, first: {problems[0]}")
        return 1
    print("PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
