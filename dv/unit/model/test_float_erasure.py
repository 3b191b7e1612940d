#!/usr/bin/env python3
"""Records of the bit-true payload unit with erasure decoding against the float model's decode of the same bits."""

import argparse
import pathlib
import random
import subprocess
import sys

import numpy as np
import reedsolo

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "pymodel"))

import float_model as fm  # noqa: E402

PARITY = 6
CHANNELS = 16

failures = 0
checks = 0


def check(condition, message):
    global failures, checks
    checks += 1
    if not condition:
        failures += 1
        if failures <= 30:
            print(f"  not met: {message}")


def stored_maximum(written):
    """MAX as ERASURE_CTRL stores a written value."""
    return min(max(written, 1), 5)


def make_frame(rng, codec, length):
    """Coded bytes of a random payload with weak and damaged bytes, and one reliability per bit."""
    payload = bytes(rng.randrange(256) for _ in range(length))
    coded = bytearray()
    offset = 0
    for k in fm.codeword_lengths(length):
        coded += codec.encode(payload[offset:offset + k])
        offset += k
    reliability = np.full(8 * len(coded), 15, dtype=np.int64)
    start = 0
    for k in fm.codeword_lengths(length):
        n = k + PARITY
        # weak bytes, most of them wrong, and errors on reliable bytes
        wrong, right, hidden = rng.choice([0, 1, 3, 4, 4, 5, 5]), rng.randint(0, 1), rng.choice([0, 0, 0, 1, 2])
        chosen = rng.sample(range(n), min(n, wrong + right + hidden))
        for order, i in enumerate(chosen):
            if order < wrong + right:
                reliability[8 * (start + i) + rng.randrange(8)] = rng.randrange(3)
            if order < wrong or order >= wrong + right:
                coded[start + i] ^= rng.randint(1, 255)
        start += n
    return payload, bytes(coded), reliability


def frame_lines(channel, length, frame_type, sequence, bits, reliability):
    lines = [f"OPEN {channel} 0 {length} {frame_type} {sequence} 0 0 0"]
    total = len(bits)
    for k in range(0, total, 3):
        count = min(3, total - k)
        value = 0
        fields = [0, 0, 0]
        for b in range(count):
            value = value << 1 | int(bits[k + b])
            fields[count - 1 - b] = int(reliability[k + b])
        lines.append(f"BITS {channel} {count} {value} {int(k + 3 >= total)} {fields[0]} {fields[1]} {fields[2]}")
    return lines


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--model", required=True)
    parser.add_argument("--work", required=True)
    parser.add_argument("--frames", type=int, default=400)
    args = parser.parse_args()
    work = pathlib.Path(args.work)
    work.mkdir(parents=True, exist_ok=True)
    rng = random.Random(2027)
    codec = reedsolo.RSCodec(PARITY, nsize=255, fcr=0, prim=0x11D, generator=2)

    settings = [0x540, 0x541, 0x8F1, 0x0F1, 0x7A1, 0x321, 0x001, 0x5F0]
    totals = {"errata": 0, "conflict": 0, "failed": 0, "records": 0, "codewords": 0}
    for setting in settings:
        erasure = fm.ErasureSettings(bool(setting & 1), (setting >> 4) & 15, stored_maximum((setting >> 8) & 7))
        lines, expected = [], []
        for index in range(args.frames // len(settings)):
            length = rng.choice([1, 7, 8, 60, 68, 69, 200, 249, 250, 255, 318, 600, 2000, rng.randint(1, 2000)])
            frame_type, sequence = rng.randrange(16), rng.randrange(256)
            payload, coded, reliability = make_frame(rng, codec, length)
            coded_bits = np.unpackbits(np.frombuffer(coded, dtype=np.uint8)).astype(np.int64)
            bits = fm.descramble(coded_bits, frame_type, sequence)
            channel = index % CHANNELS
            lines += frame_lines(channel, length, frame_type, sequence, bits, reliability)
            expected.append((channel, fm.decode_payload(bits, length, frame_type, sequence, reliability, erasure)))
        tokens = work / f"erasure_{setting:03x}.tokens"
        tokens.write_text("\n".join(lines) + "\n")
        records, counters = work / f"erasure_{setting:03x}.records", work / f"erasure_{setting:03x}.counters"
        subprocess.run([args.model, "payload", "--frame-tokens", str(tokens), "--erasure-ctrl", str(setting),
                        "--out-records", str(records), "--out-counters", str(counters)], check=True)
        got = [line.split() for line in records.read_text().splitlines()]
        check(len(got) == len(expected), f"ERASURE_CTRL 0x{setting:03x}: one record a frame")
        counted = {}
        for line in counters.read_text().splitlines():
            name, channel, value = line.split()
            counted[(name, channel)] = int(value)
        per_channel = {}
        for (channel, decoded), record in zip(expected, got):
            data = bytes.fromhex(record[3])
            status, corrected = data[13], int.from_bytes(data[20:22], "little")
            failed_mask = int.from_bytes(data[22:24], "little")
            want_mask = sum(1 << k for k, failed in enumerate(decoded.failed) if failed)
            label = f"ERASURE_CTRL 0x{setting:03x}, channel {channel}, {len(decoded.failed)} codewords"
            check(int(record[0]) == channel, f"{label}: record channel")
            check(status & 0x38 == decoded.status, f"{label}: status 0x{status:02x} against 0x{decoded.status:02x}")
            check(corrected == sum(decoded.corrected), f"{label}: corrected bytes {corrected} against {sum(decoded.corrected)}")
            check(failed_mask == want_mask, f"{label}: failed codewords 0x{failed_mask:x} against 0x{want_mask:x}")
            check(data[32:] == decoded.payload, f"{label}: payload bytes")
            tally = per_channel.setdefault(channel, [0, 0, 0])
            tally[0] += sum(decoded.errata)
            tally[1] += sum(decoded.conflict)
            tally[2] += sum(decoded.failed)
            totals["errata"] += sum(decoded.errata)
            totals["conflict"] += sum(decoded.conflict)
            totals["failed"] += sum(decoded.failed)
            totals["records"] += 1
            totals["codewords"] += len(decoded.failed)
        for channel, (errata, conflict, failed) in per_channel.items():
            check(counted[("errata_cw", str(channel))] == errata and counted[("conflict", str(channel))] == conflict
                  and counted[("failed_cw", str(channel))] == failed,
                  f"ERASURE_CTRL 0x{setting:03x}, channel {channel}: CNT_ERRATA_CW, CNT_CONFLICT and CNT_FAILED_CW")
        if not erasure.enable:
            check(not any(s & 0x30 for s in (bytes.fromhex(r[3])[13] for r in got)),
                  f"ERASURE_CTRL 0x{setting:03x}: no errata or conflict status with erasure decoding off")
    print(f"  {totals['records']} records, {totals['codewords']} codewords: {totals['errata']} errata codewords, {totals['conflict']} conflicts, "
          f"{totals['failed']} failed codewords")
    check(totals["errata"] >= 20 and totals["conflict"] >= 1, "errata corrections and conflicts compared")
    print(f"{checks} checks, {failures} failed")
    if failures:
        print(f"FAIL: {failures} float erasure checks failed")
        return 1
    print("PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
