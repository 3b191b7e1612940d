#!/usr/bin/env python3
"""Symbol error rate of the back end from the records of the accuracy scenario."""

import argparse
import math
import pathlib
import sys

HEADER_BITS = 40
SYNC_SYMBOLS = 20
RS_K = 249
RS_PARITY = 6
TARGET_RATIO = 1.2
MIN_SYMBOLS = 20000


def read_truth(path):
    config, bursts = {}, {}
    for line in path.read_text().splitlines():
        fields = line.split()
        if not fields or fields[0].startswith("#"):
            continue
        if fields[0] == "config":
            config[fields[1]] = " ".join(fields[2:])
        elif fields[0] == "burst":
            bursts[int(fields[1])] = {"channel": int(fields[2]), "signal": fields[3] == "signal",
                                      "length": int(fields[4]), "symbols": int(fields[8])}
        elif fields[0] == "payload":
            bursts[int(fields[1])]["payload"] = bytes.fromhex(fields[2])
    return config, bursts


def read_records(path):
    records = []
    for line in path.read_text().splitlines():
        fields = line.split()
        if not fields or fields[0] != "record":
            continue
        records.append({"channel": int(fields[1]), "burst": int(fields[3]), "length": int(fields[4]),
                        "status": int(fields[7]), "failed": int(fields[8]), "corrected": int(fields[9]),
                        "payload_bytes": int(fields[10]),
                        "payload": bytes.fromhex(fields[16]) if len(fields) > 16 else b""})
    return records


def codewords(length):
    """(index, first coded byte, first payload byte, data bytes) of every codeword."""
    spans = []
    coded = payload = 0
    index = 0
    while payload < length:
        k = min(RS_K, length - payload)
        spans.append((index, coded, payload, k))
        coded += k + RS_PARITY
        payload += k
        index += 1
    return spans


def count_codeword(sent, received, coded_start):
    """Symbols wholly inside the data bytes, and those with a wrong bit.

    Every codeword was sent with random parity bytes, so its syndromes are
    uniform whatever the channel did, and whether the decoder fails it does not
    depend on the symbol errors. A failed codeword is written as decided, so
    its data bytes are the decided bits, and a symbol is wrong when any of its
    three bits differs from what was sent.
    """
    first_bit = HEADER_BITS + 8 * coded_start
    end_bit = first_bit + 8 * len(sent)
    wrong = int.from_bytes(bytes(a ^ b for a, b in zip(sent, received)), "big")
    width = 8 * len(sent)
    symbols = errors = 0
    symbol = -(-first_bit // 3)
    while 3 * symbol + 3 <= end_bit:
        offset = 3 * symbol - first_bit
        if (wrong >> (width - offset - 3)) & 0b111:
            errors += 1
        symbols += 1
        symbol += 1
    return symbols, errors


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("folder", type=pathlib.Path)
    args = parser.parse_args()

    config, bursts = read_truth(args.folder / "truth.txt")
    records = read_records(args.folder / "records.txt")
    model_ser = float(config["model_ser"])

    symbols = errors = 0
    full_total = full_failed = short_total = short_failed = miscorrected = 0
    delivered = set()
    unmatched = 0
    for record in records:
        if record["burst"] < 0:
            unmatched += 1
            continue
        burst = bursts[record["burst"]]
        delivered.add(record["burst"])
        for index, coded_start, start, k in codewords(record["length"]):
            if start + k > record["payload_bytes"]:
                break
            sent = burst["payload"][start:start + k]
            received = record["payload"][start:start + k]
            failed = record["failed"] >> index & 1
            if k == RS_K:
                full_total += 1
                full_failed += failed
            else:
                short_total += 1
                short_failed += failed
            if not failed:
                if received != sent:
                    miscorrected += 1
                continue
            counted, wrong = count_codeword(sent, received, coded_start)
            symbols += counted
            errors += wrong

    frames = [b for b in bursts.values() if b["signal"]]
    sent_symbols = sum(b["symbols"] for b in frames)
    print(f"accuracy at Es/N0 {config['es_n0']} dB: {len(frames)} frames sent ({sent_symbols} symbols), "
          f"{len(delivered)} delivered, {unmatched} records matching no frame")
    if full_total:
        print(f"full-length codewords {full_total}, failed {full_failed} ({100.0 * full_failed / full_total:.1f} %, "
              f"a random word is within 3 bytes of a codeword about 16 % of the time), "
              f"decoded to other data {miscorrected}")
    print(f"shortened codewords {short_total}, failed {short_failed}")
    if symbols < MIN_SYMBOLS:
        print(f"FAIL: only {symbols} symbols could be counted, at least {MIN_SYMBOLS} are needed")
        return 1
    ser = errors / symbols
    sigma = math.sqrt(errors) / symbols
    limit = TARGET_RATIO * model_ser
    print(f"RTL symbol error rate {ser:.4e} +- {sigma:.1e} ({errors} of {symbols} payload symbols in failed codewords)")
    print(f"model symbol error rate {model_ser:.4e} at the same Es/N0, limit {TARGET_RATIO} x = {limit:.4e}, "
          f"ratio {ser / model_ser:.3f}")
    if ser > limit:
        print(f"FAIL: RTL symbol error rate {ser:.4e} above {limit:.4e}")
        return 1
    print("PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
