#!/usr/bin/env python3
"""Find the Es/N0 at which the floating-point model's symbol error rate is 1e-2."""

import argparse
import concurrent.futures
import math
import os
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

import float_model as fm  # noqa: E402
import framegen as fg  # noqa: E402

ROOT = pathlib.Path(__file__).resolve().parents[2]
OUTPUT = ROOT / "dv/tests/cases/ser_point.txt"

TARGET_SER = 1e-2
OFFSET_HZ = 500.0
FRAME_BYTES = 1000
LEAD_SYMBOLS = 100
TAIL_SYMBOLS = 10
RAMP_DELTA = 0x4C0  # the register default
SEARCH_SEED = 20417
CHECK_SEED = 7919
CHECK_DECADES = 0.1
SLIP_RUN = 64


def burst_errors(es_n0_db, seed, index, ramp_delta=RAMP_DELTA):
    """Errors, counted symbols and the slip flag of one burst, or None when it was not found.

    The burst gets a random timing phase, carrier phase and ramp phase, and the
    offset alternates between +500 and -500 Hz with the burst index. The chain
    starts from the burst detector, and the stream is the one of the latest
    burst start before the sync word. A symbol is in error when its decided sector,
    after the frame sync's correction against the frame frequency, differs
    from the sent differential phase. The count runs from the first sync symbol to the end
    of the frame.
    """
    rng = np.random.default_rng([seed, index])
    frame, delay, offset = random_burst(rng, index)
    baseband = fg.burst(frame, delay=delay, offset_hz=offset, es_n0_db=es_n0_db, rng=rng,
                        carrier_phase=rng.uniform(0.0, 2 * np.pi),
                        lead_symbols=LEAD_SYMBOLS, tail_symbols=TAIL_SYMBOLS)
    mf = fm.matched_filter(baseband)
    fires = fm.burst_detect(mf, ramp_delta=ramp_delta / 256, start_index=fm.MF_COEF.size)

    # a false start in the lead noise is replaced by the ramp's own start, as in the timing unit
    fires = [n for n in fires if n <= first_sync(delay)]
    if not fires:
        return None
    return symbol_errors(frame, delay, fm.receive(mf, fires[-1]))


def random_burst(rng, index):
    """Frame, timing phase (symbols) and offset (Hz) of burst `index`."""
    frame = fg.Frame(FRAME_BYTES, int(rng.integers(0, 16)), index % 256,
                     payload_seed=int(rng.integers(0, 2 ** 31)), first_phase=int(rng.integers(0, 8)))
    delay = rng.uniform(0.0, 1.0)
    offset = OFFSET_HZ if index % 2 else -OFFSET_HZ
    return frame, delay, offset


def first_sync(delay):
    """Matched filter sample at the centre of the first sync symbol."""
    return (fg.RAMP_SYMBOLS + fg.RRC_SPAN / 2 + delay + LEAD_SYMBOLS) * 4 + fm.MF_COEF.size // 2


def symbol_errors(frame, delay, result):
    """Errors, counted symbols and the slip flag of a received stream, or None without its sync word."""
    # frame symbol index of every interpolated symbol
    centre = result["bases"] + result["mu"]
    sent = np.round((centre - 16) / 4 - fg.RRC_SPAN / 2 - delay - LEAD_SYMBOLS).astype(np.int64)
    sync_end = np.flatnonzero(sent == fg.RAMP_SYMBOLS + len(fg.SYNC_WORD) - 1)
    if sync_end.size == 0 or sync_end[0] < 16:
        return None
    end = sync_end[0]
    f_frame = fm.frame_frequency(result["theta"], end, result["frequency"][end])

    # the sync and header symbols are decided against the frame frequency, every later one
    # moved by its own whole sectors against it
    head = end + fm.HEADER_SYMBOLS + 1
    decided = np.concatenate([fm.header_decision(result["theta"][:head], f_frame)[0],
                              (result["sector"][head:]
                               - fm.symbol_shifts(f_frame, result["frequency"][head:])) % fm.SECTORS])
    dphases = (frame.phases[1:] - frame.phases[:-1]) % fm.SECTORS
    keep = (np.arange(sent.size) >= 1) & (sent >= fg.RAMP_SYMBOLS) & (sent < frame.phases.size)
    decided = decided[keep]
    wrong = decided != dphases[sent[keep] - 1]
    runs = np.convolve(wrong, np.ones(SLIP_RUN), mode="valid")
    slipped = bool(runs.size and runs.max() > SLIP_RUN / 2)
    return int(np.sum(wrong)), int(wrong.size), slipped


class Point:
    """Counts of one Es/N0 over at least a given number of symbols in bursts that did not slip."""

    def __init__(self, es_n0_db, symbols, seed, pool, errors=burst_errors, burst_limit=None):
        self.es_n0_db = es_n0_db
        per_burst = fg.frame_symbol_count(FRAME_BYTES) - fg.RAMP_SYMBOLS
        count = -(-symbols // per_burst)
        results = []
        while True:
            results += pool.map(errors, [es_n0_db] * count, [seed] * count,
                                range(len(results), len(results) + count))
            found = [r for r in results if r is not None]
            clean = [r for r in found if not r[2]]
            self.errors = sum(r[0] for r in clean)
            self.counted = sum(r[1] for r in clean)
            if self.counted >= symbols or (burst_limit is not None and len(results) >= burst_limit):
                break
            count = -(-(symbols - self.counted) // per_burst)
            if burst_limit is not None:
                count = min(count, burst_limit - len(results))
        self.results = results
        self.bursts = len(results)
        self.missed = len(results) - len(found)
        self.slipped = len(found) - len(clean)
        self.all_errors = sum(r[0] for r in found)
        self.all_counted = sum(r[1] for r in found)
        self.ser = self.errors / self.counted if self.counted else math.nan
        self.all_ser = self.all_errors / self.all_counted if self.all_counted else math.nan

    def __str__(self):
        return (f"Es/N0 {self.es_n0_db:.3f} dB, SER {self.ser:.4e} ({self.errors}/{self.counted}), "
                f"bursts {self.bursts}, missed {self.missed}, slipped {self.slipped}, "
                f"SER with slips {self.all_ser:.4e}")


def search(pool, errors, low, high, steps, symbols, check_symbols):
    """Bisection on log SER with the same noise at every point, then a run with other noise at the result."""
    for step in range(steps):
        middle = (low + high) / 2
        point = Point(middle, symbols, SEARCH_SEED, pool, errors)
        print(f"step {step}: {point}")
        if point.ser > TARGET_SER:
            low = middle
        else:
            high = middle
    check = Point(round((low + high) / 2, 2), check_symbols, CHECK_SEED, pool, errors)
    print(f"check: {check}")
    return check


def check_point(check):
    if check.missed:
        print(f"FAIL: the burst detector missed {check.missed} bursts at the SER point")
        return False
    if abs(math.log10(check.ser / TARGET_SER)) > CHECK_DECADES:
        print(f"FAIL: the check run is more than {CHECK_DECADES} decades from the target")
        return False
    return True


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--symbols", type=int, default=100000, help="symbols per bisection point")
    parser.add_argument("--check-symbols", type=int, default=400000, help="symbols of the final measurement")
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--low", type=float, default=12.0)
    parser.add_argument("--high", type=float, default=22.0)
    parser.add_argument("--steps", type=int, default=10)
    parser.add_argument("--output", type=pathlib.Path, default=OUTPUT)
    parser.add_argument("--check-only", action="store_true",
                        help="measure at the stored Es/N0 with the check seed and compare, writing nothing")
    parser.add_argument("--at", type=float, help="Es/N0 of --check-only in place of the stored one")
    args = parser.parse_args()

    if args.check_only:
        stored = {}
        for line in args.output.read_text().splitlines():
            line = line.split("#", 1)[0].strip()
            if line:
                key, value = line.split(None, 1)
                stored[key] = value
        with concurrent.futures.ProcessPoolExecutor(max_workers=args.jobs) as pool:
            check = Point(float(stored["es_n0_db"]) if args.at is None else args.at, args.check_symbols, CHECK_SEED,
                          pool)
        print(f"check: {check}")
        print(f"stored: SER {float(stored['ser']):.4e} at {stored['es_n0_db']} dB, "
              f"ratio {check.ser / float(stored['ser']):.4f}")
        return 0

    with concurrent.futures.ProcessPoolExecutor(max_workers=args.jobs) as pool:
        check = search(pool, burst_errors, args.low, args.high, args.steps, args.symbols, args.check_symbols)
    if not check_point(check):
        return 1

    args.output.parent.mkdir(parents=True, exist_ok=True)
    args.output.write_text(
        "# Es/N0 at which the floating-point model's symbol error rate is 1e-2, found by\n"
        "# dv/pymodel/find_ser_point.py. Conditions: bursts at the channel-filter boundary,\n"
        f"# 4 samples per symbol, {FRAME_BYTES}-byte frames, offset alternating +-{OFFSET_HZ:g} Hz,\n"
        "# uniform random timing phase, carrier phase and ramp phase, Es/N0 as in the frame\n"
        f"# generator, {LEAD_SYMBOLS} noise symbols before each burst, RAMP_DELTA 0x{RAMP_DELTA:X}, the\n"
        "# stream of the latest burst start before the sync word.\n"
        "# Errors are counted from the first sync symbol to the end of the frame after the\n"
        "# frame sync's correction: the sync and header symbols are decided again against the\n"
        "# frame frequency, and every later symbol is moved by its own whole sectors against it.\n"
        "# A burst in which 64 consecutive symbols hold more than 32 errors has slipped: it\n"
        "# is left out of ser and counted in slipped_bursts, and ser_with_slips includes it.\n"
        f"es_n0_db {check.es_n0_db:.2f}\n"
        f"ser {check.ser:.4e}\n"
        f"errors {check.errors}\n"
        f"symbols {check.counted}\n"
        f"bursts {check.bursts}\n"
        f"slipped_bursts {check.slipped}\n"
        f"ser_with_slips {check.all_ser:.4e}\n"
        f"ramp_delta 0x{RAMP_DELTA:X}\n"
        f"offset_hz {OFFSET_HZ:g}\n"
        f"frame_bytes {FRAME_BYTES}\n")
    print(f"wrote {args.output.relative_to(ROOT) if args.output.is_relative_to(ROOT) else args.output}")
    print("PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
