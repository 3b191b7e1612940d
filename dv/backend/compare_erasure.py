#!/usr/bin/env python3
"""Compare the records of one back-end scenario run with erasure decoding off and on.

Both runs see the same boundary samples, so every record must come in both,
with the same header fields. Codeword by codeword, the data and the failed
flag must be the same, except where the errata decode corrected a codeword
that the errors-only decode failed, and where a conflict failed a codeword
that the errors-only decode corrected. Each such difference must show in the
record's status and in the channel's events. Whether the difference itself
is right is checked in the erasure-on run, against the bit-true model.

    dv/backend/compare_erasure.py build/backend_erasure
"""

import pathlib
import sys

CODEWORD_DATA = 249
STATUS_FAILED = 0x08
STATUS_ERRATA = 0x10
STATUS_CONFLICT = 0x20


def read_run(path):
    records, events = [], {}
    for line in path.read_text().splitlines():
        fields = line.split()
        if not fields:
            continue
        if fields[0] == "record":
            values = [int(v) for v in fields[1:16]]
            keys = ("channel", "index", "burst", "length", "frame_type", "sequence", "status", "failed",
                    "corrected", "payload_bytes", "timing", "frequency", "power", "time_stamp", "header_cycle")
            record = dict(zip(keys, values))
            record["payload"] = bytes.fromhex(fields[16]) if len(fields) > 16 else b""
            records.append(record)
        elif fields[0] == "events":
            channel, failed, errata, conflict = (int(v) for v in fields[1:5])
            events[channel] = dict(failed=failed, errata=errata, conflict=conflict)
    return records, events


def main():
    if len(sys.argv) != 2:
        print(__doc__)
        return 2
    folder = pathlib.Path(sys.argv[1])
    problems = []
    try:
        off, off_events = read_run(folder / "records_off.txt")
        on, on_events = read_run(folder / "records_on.txt")
    except OSError as error:
        print(f"FAIL: {error}")
        return 1
    if not off or sorted(off_events) != sorted(on_events):
        print("FAIL: the runs have no records or not the same channels")
        return 1

    same = ("length", "frame_type", "sequence", "timing", "frequency", "power", "time_stamp", "payload_bytes")
    codewords = 0
    errata = {channel: 0 for channel in on_events}
    conflicts = {channel: 0 for channel in on_events}
    for channel in sorted(on_events):
        first = [r for r in off if r["channel"] == channel]
        second = [r for r in on if r["channel"] == channel]
        if len(first) != len(second):
            problems.append(f"channel {channel}: {len(first)} records with erasure decoding off, {len(second)} on")
        for a, b in zip(first, second):
            where = f"channel {channel} record {a['index']} (length {a['length']} sequence {a['sequence']})"
            differing = [key for key in same if a[key] != b[key]]
            if (a["status"] & 3) != (b["status"] & 3):
                differing.append("close status")
            if differing:
                problems.append(f"{where}: {' '.join(differing)} differ between the runs")
                continue
            if a["status"] & (STATUS_ERRATA | STATUS_CONFLICT):
                problems.append(f"{where}: status 0x{a['status']:02x} with erasure decoding off")
            own_errata = own_conflicts = 0
            for codeword in range((a["payload_bytes"] + CODEWORD_DATA - 1) // CODEWORD_DATA):
                codewords += 1
                span = slice(codeword * CODEWORD_DATA, min(a["payload_bytes"], (codeword + 1) * CODEWORD_DATA))
                failed_off = bool(a["failed"] >> codeword & 1)
                failed_on = bool(b["failed"] >> codeword & 1)
                if failed_off and not failed_on:
                    own_errata += 1
                    print(f"{where}: codeword {codeword} corrected by the errata decode")
                elif failed_on and not failed_off:
                    own_conflicts += 1
                    print(f"{where}: codeword {codeword} failed by a conflict")
                elif a["payload"][span] != b["payload"][span]:
                    problems.append(f"{where}: codeword {codeword} differs between the runs, failed "
                                    f"{int(failed_off)} in both")
            if bool(b["status"] & STATUS_ERRATA) != bool(own_errata):
                problems.append(f"{where}: status 0x{b['status']:02x} with {own_errata} codewords that only the "
                                "errata decode corrected")
            if bool(b["status"] & STATUS_CONFLICT) != bool(own_conflicts):
                problems.append(f"{where}: status 0x{b['status']:02x} with {own_conflicts} codewords failed by a "
                                "conflict")
            if not own_errata and not own_conflicts and a["corrected"] != b["corrected"]:
                problems.append(f"{where}: {a['corrected']} corrected bytes off and {b['corrected']} on with the "
                                "same codewords")
            errata[channel] += own_errata
            conflicts[channel] += own_conflicts

    for channel in sorted(on_events):
        before, after = off_events[channel], on_events[channel]
        if before["errata"] or before["conflict"]:
            problems.append(f"channel {channel}: errata or conflict events with erasure decoding off")
        if after["errata"] != errata[channel] or after["conflict"] != conflicts[channel]:
            problems.append(f"channel {channel}: {after['errata']} errata and {after['conflict']} conflict events, "
                            f"the records differ by {errata[channel]} and {conflicts[channel]}")
        if after["failed"] != before["failed"] - errata[channel] + conflicts[channel]:
            problems.append(f"channel {channel}: {after['failed']} failed codewords on, {before['failed']} off, "
                            f"with {errata[channel]} errata corrections and {conflicts[channel]} conflicts")

    print(f"erasure decoding off and on: {len(off)} records, {codewords} codewords compared, "
          f"{sum(errata.values())} corrected only by the errata decode, {sum(conflicts.values())} conflicts")
    for problem in problems[:40]:
        print(f"ERROR: {problem}")
    if problems:
        print(f"FAIL: {len(problems)} differences between the runs, first: {problems[0]}")
        return 1
    print("PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
