#!/usr/bin/env python3
"""Codeword failure rates of a back-end run with erasure decoding off and on, against the float model.

The float model receives bursts of the same lengths, offsets and timing phases
at the same Es/N0 with noise of its own, and decodes every codeword with the
errors-only decode and with the scenario's erasure setting.

    dv/backend/check_codewords.py build/backend_erasure_codewords --jobs 2
"""

import argparse
import concurrent.futures
import math
import pathlib
import sys

import numpy as np

ROOT = pathlib.Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv" / "pymodel"))

import erasure_study as study  # noqa: E402
import float_model as fm  # noqa: E402
import framegen as fg  # noqa: E402

TARGET_RATIO = 1.2
CODEWORDS_LEAST = 2000
FLOAT_SEED = 4419


def read_truth(path):
    config, bursts = {}, {}
    for line in path.read_text().splitlines():
        fields = line.split()
        if not fields or fields[0].startswith("#"):
            continue
        if fields[0] == "config":
            config[fields[1]] = " ".join(fields[2:])
        elif fields[0] == "burst" and fields[3] == "signal":
            bursts[int(fields[1])] = dict(length=int(fields[4]), delay=float(fields[9]), offset_hz=float(fields[10]))
    return config, bursts


def read_records(path):
    records = {}
    for line in path.read_text().splitlines():
        fields = line.split()
        if fields and fields[0] == "record" and int(fields[3]) >= 0:
            records[int(fields[3])] = dict(status=int(fields[7]), failed=int(fields[8]))
    return records


def rtl_counts(bursts, records):
    """Received codewords, failed ones, errata corrections and conflicts of one run."""
    received = failed = errata = conflicts = 0
    for index in bursts:
        record = records.get(index)
        if record is None:
            continue
        received += 1
        failed += record["failed"] & 1
        errata += bool(record["status"] & 0x10)
        conflicts += bool(record["status"] & 0x20)
    return received, failed, errata, conflicts


def float_burst(antennas, es_n0_db, setting, index, length, delay, offset_hz):
    """(errors-only failed, erasure failed, erasure by errata) of one burst's codeword, None when it was lost."""
    rng = np.random.default_rng([FLOAT_SEED, antennas, index])
    frame = fg.Frame(length, int(rng.integers(0, 16)), index % 256, payload_seed=int(rng.integers(0, 2 ** 31)),
                     first_phase=int(rng.integers(0, 8)))
    shaped = np.concatenate([np.zeros(study.LEAD_SYMBOLS * fg.BACKEND_SPS, dtype=complex),
                             study.shape(frame.symbols(), delay),
                             np.zeros(study.TAIL_SYMBOLS * fg.BACKEND_SPS, dtype=complex)])
    lanes = []
    for phase in rng.uniform(0.0, 2 * np.pi, antennas):
        row = fg.frequency_shift(shaped, offset_hz, fg.BACKEND_RATE, phase)
        lanes.append(fm.matched_filter(fg.add_noise(row, es_n0_db, fg.BACKEND_SPS, rng) * study.AMPLITUDE,
                                       study.MF_GAIN))
    start = fm.MF_COEF.size
    enables = (start, start if antennas == 2 else None)
    if antennas == 1:
        lanes.append(np.zeros_like(lanes[0]))
    fires = [(n, w) for n, w in fm.burst_detect_diversity(lanes, enables, ramp_delta=study.RAMP_DELTA / 256)
             if n <= study.first_sync(delay)]
    if not fires:
        return None
    n, weights = fires[-1]
    got = fm.receive_diversity(lanes, n, weights)["frame"]
    if got is None or (got["length"], got["frame_type"], got["sequence"]) != (frame.length, frame.frame_type,
                                                                            frame.sequence):
        return None
    size = len(frame.coded)
    reliability = np.asarray(got["reliability"][fm.HEADER_BITS:fm.HEADER_BITS + 8 * size])
    byte_reliability = reliability.reshape(-1, 8).min(axis=1)
    word = got["codewords"][0]["word"]
    plain = fm.decode_codeword(word)
    candidates = fm.candidate_list(byte_reliability, fm.ErasureSettings(True, *setting))
    used = tuple(i for i, _ in candidates)[:fm.RS_PARITY - fm.check_syndromes(len(word))]
    erasure = fm.decode_codeword(word, used, True)
    return (not plain.good, erasure.conflict or not erasure.good, bool(erasure.errata))


def rate(count, total):
    return count / total if total else math.nan


def interval(count, total):
    low, high = study.interval(count, total)
    return f"{low:.2e} to {high:.2e}"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("folder", type=pathlib.Path)
    parser.add_argument("--jobs", type=int, default=2)
    args = parser.parse_args()

    try:
        config, bursts = read_truth(args.folder / "truth.txt")
        off = read_records(args.folder / "records_off.txt")
        on = read_records(args.folder / "records_on.txt")
    except OSError as error:
        print(f"FAIL: {error}")
        return 1
    if any(b["length"] > fg.RS_K for b in bursts.values()):
        print("FAIL: the scenario has frames of more than one codeword")
        return 1
    antennas = 2 if int(config["antenna_enable_b"], 16) else 1
    es_n0 = float(config["es_n0"])
    setting = (int(config["erasure_threshold"]), int(config["erasure_max"]))
    failures = []

    received_off, failed_off, errata_off, conflicts_off = rtl_counts(bursts, off)
    received, failed, errata, conflicts = rtl_counts(bursts, on)
    if received_off != received:
        failures.append(f"{received_off} codewords received with erasure decoding off and {received} on")
    if errata_off or conflicts_off:
        failures.append("errata corrections or conflicts with erasure decoding off")
    print(f"RTL, {antennas} antenna(s) at {es_n0:.2f} dB, T = {setting[0]}, F = {setting[1]}: "
          f"{received} codewords of {len(bursts)} frames received")
    print(f"  errors-only: {failed_off} failed, rate {rate(failed_off, received_off):.3e} "
          f"({interval(failed_off, received_off)})")
    print(f"  erasure decoding: {failed} failed, rate {rate(failed, received):.3e} ({interval(failed, received)}), "
          f"{errata} errata corrections, {conflicts} conflicts")

    # The float model on bursts of the same lengths, offsets and timing phases
    order = sorted(bursts)
    with concurrent.futures.ProcessPoolExecutor(max_workers=args.jobs) as pool:
        results = list(pool.map(float_burst, [antennas] * len(order), [es_n0] * len(order),
                                [setting] * len(order), order, [bursts[i]["length"] for i in order],
                                [bursts[i]["delay"] for i in order], [bursts[i]["offset_hz"] for i in order],
                                chunksize=8))
    kept = [r for r in results if r is not None]
    float_plain = sum(r[0] for r in kept)
    float_failed = sum(r[1] for r in kept)
    float_errata = sum(r[2] and not r[1] for r in kept)
    print(f"float model: {len(kept)} codewords of {len(order)} bursts received")
    print(f"  errors-only: {float_plain} failed, rate {rate(float_plain, len(kept)):.3e} "
          f"({interval(float_plain, len(kept))})")
    print(f"  erasure decoding: {float_failed} failed, rate {rate(float_failed, len(kept)):.3e} "
          f"({interval(float_failed, len(kept))}), {float_errata} errata corrections")

    if received < CODEWORDS_LEAST:
        failures.append(f"{received} codewords received, the target is stated over at least {CODEWORDS_LEAST}")
    if not kept or not float_failed:
        failures.append("the float model gave no failed codeword to compare with")
    else:
        ratio = rate(failed, received) / rate(float_failed, len(kept))
        print(f"RTL against float model with erasure decoding: {ratio:.2f} x (target at most {TARGET_RATIO})")
        if ratio > TARGET_RATIO:
            failures.append(f"the RTL's failure rate is {ratio:.2f} times the float model's, at most "
                            f"{TARGET_RATIO} allowed")
    if not rate(failed, received) < rate(failed_off, received_off):
        failures.append(f"erasure decoding fails {failed} codewords, the errors-only decode {failed_off}")

    if failures:
        for failure in failures[1:]:
            print(f"  also: {failure}")
        print(f"FAIL: {failures[0]}")
        return 1
    print("PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
