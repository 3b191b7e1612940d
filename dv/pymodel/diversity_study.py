#!/usr/bin/env python3
"""Symbol error rate of the floating-point model with two antennas, and its SER point with equal branches."""

import argparse
import collections
import concurrent.futures
import functools
import math
import os
import pathlib
import sys
import time

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

import find_ser_point as fsp  # noqa: E402
import float_model as fm  # noqa: E402
import framegen as fg  # noqa: E402

ROOT = pathlib.Path(__file__).resolve().parents[2]
OUTPUT = ROOT / "dv/tests/cases/ser_point_diversity.txt"

# Boundary LSB per unit symbol amplitude, as in the bit-true SER agreement, so that the
# floors lie where the floor minimum of the weight rule expects them
AMPLITUDE = 100.0
MF_GAIN = 2.0 ** -14

Scenario = collections.namedtuple("Scenario", "title branches fading")

# (gain_db, noise_db) of every antenna, None for none
SCENARIOS = {
    "one": Scenario("One antenna", [(0.0, 0.0)], False),
    "equal": Scenario("Two equal branches", [(0.0, 0.0), (0.0, 0.0)], False),
    "noise_only": Scenario("B noise only", [(0.0, 0.0), (None, 0.0)], False),
    "b_20db": Scenario("B 20 dB noisier", [(0.0, 0.0), (0.0, 20.0)], False),
    "b_36db": Scenario("B 36 dB noisier", [(0.0, 0.0), (0.0, 36.0)], False),
    "b_zero": Scenario("B enabled, zero", [(0.0, 0.0), (None, None)], False),
    "rayleigh_one": Scenario("Rayleigh, one antenna", [(0.0, 0.0)], True),
    "rayleigh": Scenario("Rayleigh, two antennas", [(0.0, 0.0), (0.0, 0.0)], True),
}
# Below about 12 dB the burst detector misses most single-antenna bursts
AWGN_POINTS = [12.0, 13.0, 14.0, 15.0, 16.0, 17.0, 18.0]
FADING_POINTS = [12.0, 16.0, 20.0, 24.0, 28.0, 32.0]
SEARCH_LOW = 10.0
SEARCH_HIGH = 18.0


def burst_errors(name, es_n0_db, seed, index, ramp_delta=fsp.RAMP_DELTA):
    """`find_ser_point.burst_errors` on the antennas of a scenario, with the burst's weights appended.

    Burst `index` has the same frame, timing phase, offset, carrier phases and
    antenna A noise in every scenario without fading, and with one antenna it is
    the burst of the same index in find_ser_point.py. Antenna B is disabled when
    the scenario has one antenna.
    """
    scenario = SCENARIOS[name]
    rng = np.random.default_rng([seed, index])
    frame, delay, offset = fsp.random_burst(rng, index)
    # antenna B's carrier phase comes from a generator of its own, so that antenna A's draws are
    # those of the single-antenna burst
    phases = [rng.uniform(0.0, 2 * np.pi)] + list(np.random.default_rng([seed, index, fm.ANTENNA_B])
                                                  .uniform(0.0, 2 * np.pi, len(scenario.branches) - 1))
    branches = [fg.Branch(gain, noise, phase) for (gain, noise), phase in zip(scenario.branches, phases)]
    rows, _ = fg.diversity_burst(frame, branches, delay=delay, offset_hz=offset, es_n0_db=es_n0_db, rng=rng,
                                 fading=scenario.fading, lead_symbols=fsp.LEAD_SYMBOLS,
                                 tail_symbols=fsp.TAIL_SYMBOLS)
    lanes = [fm.matched_filter(row * AMPLITUDE, MF_GAIN) for row in rows]
    start = fm.MF_COEF.size
    enables = (start, start if len(lanes) > 1 else None)
    if len(lanes) == 1:
        lanes.append(np.zeros_like(lanes[0]))
    fires = fm.burst_detect_diversity(lanes, enables, ramp_delta=ramp_delta / 256)

    fires = [(n, weights) for n, weights in fires if n <= fsp.first_sync(delay)]
    if not fires:
        return None
    n, weights = fires[-1]
    counts = fsp.symbol_errors(frame, delay, fm.receive_diversity(lanes, n, weights))
    return None if counts is None else counts + (tuple(weights),)


def weight_summary(point):
    """The weights of the counted bursts, most frequent first, as 'mask/shift' with the mask as A, B or AB."""
    names = {1: "A", 2: "B", 3: "AB"}
    tally = collections.Counter()
    for result in point.results:
        if result is not None:
            mask, shifted, shift = result[3]
            label = names.get(mask, "none")
            if mask == 3:
                label += f" {'B' if shifted else 'A'}>>{shift}"
            tally[label] += 1
    return ", ".join(f"{label} {count}" for label, count in tally.most_common())


def ser_text(value):
    return "n/a" if math.isnan(value) else ("0" if value == 0 else f"{value:.2e}")


def curves(pool, names, args):
    """One point per scenario and Es/N0, printed as they finish and returned by scenario."""
    table = {}
    for name in names:
        scenario = SCENARIOS[name]
        points = FADING_POINTS if scenario.fading else AWGN_POINTS
        symbols = args.fading_symbols if scenario.fading else args.symbols
        table[name] = {}
        # missed bursts count nothing, so a point stops at twice the bursts its symbols need
        limit = 2 * -(-symbols // (fg.frame_symbol_count(fsp.FRAME_BYTES) - fg.RAMP_SYMBOLS))
        for es_n0_db in points:
            started = time.monotonic()
            point = fsp.Point(es_n0_db, symbols, fsp.CHECK_SEED, pool, functools.partial(burst_errors, name),
                              burst_limit=limit)
            table[name][es_n0_db] = point
            print(f"{scenario.title}: {point}, weights {weight_summary(point)} "
                  f"({time.monotonic() - started:.0f} s)", flush=True)
    return table


def print_tables(table):
    """The figures as reStructuredText tables, AWGN and fading apart.

    Every cell is the SER over the bursts that were found and did not slip, and
    the bursts missed and slipped follow it in parentheses when there are any.
    """
    for fading in (False, True):
        names = [name for name in table if SCENARIOS[name].fading == fading]
        if not names:
            continue
        points = FADING_POINTS if fading else AWGN_POINTS
        cells = {}
        for name in names:
            for es_n0_db in points:
                point = table[name][es_n0_db]
                lost = f" ({point.missed} m, {point.slipped} s)" if point.missed or point.slipped else ""
                cells[name, es_n0_db] = f"{ser_text(point.ser)}{lost}"
        width = {name: max(len(SCENARIOS[name].title), *(len(cells[name, e]) for e in points)) for name in names}
        rule = "=" * 6 + "  " + "  ".join("=" * width[name] for name in names)
        print(rule)
        print("Es/N0  " + "  ".join(f"{SCENARIOS[name].title:<{width[name]}}" for name in names).rstrip())
        print(rule)
        for es_n0_db in points:
            print(f"{es_n0_db:<6.0f}  " + "  ".join(f"{cells[name, es_n0_db]:<{width[name]}}"
                                                     for name in names).rstrip())
        print(rule)
        bursts = {name: sum(table[name][e].bursts for e in points) for name in names}
        print("bursts per scenario: " + ", ".join(f"{SCENARIOS[name].title} {bursts[name]}" for name in names))


def write_point(path, check):
    path.parent.mkdir(parents=True, exist_ok=True)
    path.write_text(
        "# Es/N0 per antenna at which the floating-point model's symbol error rate is 1e-2 with\n"
        "# two equal branches, found by dv/pymodel/diversity_study.py with the method and the\n"
        "# conditions of ser_point.txt. Both antennas carry the same burst at the same level with\n"
        "# their own carrier phase and independent noise, and both are enabled from the matched\n"
        f"# filter sample at which the single antenna starts. {AMPLITUDE:g} LSB per unit symbol\n"
        "# amplitude at the channel-filter boundary.\n"
        "# The chain takes the weights of the burst start that it receives. A burst that the\n"
        "# burst detector missed is left out of ser and counted in missed_bursts.\n"
        f"es_n0_db {check.es_n0_db:.2f}\n"
        f"ser {check.ser:.4e}\n"
        f"errors {check.errors}\n"
        f"symbols {check.counted}\n"
        f"bursts {check.bursts}\n"
        f"missed_bursts {check.missed}\n"
        f"slipped_bursts {check.slipped}\n"
        f"ser_with_slips {check.all_ser:.4e}\n"
        f"ramp_delta 0x{fsp.RAMP_DELTA:X}\n"
        f"offset_hz {fsp.OFFSET_HZ:g}\n"
        f"frame_bytes {fsp.FRAME_BYTES}\n"
        "antennas 2\n"
        f"amplitude {AMPLITUDE:g}\n")
    print(f"wrote {path.relative_to(ROOT) if path.is_relative_to(ROOT) else path}")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--symbols", type=int, default=200000, help="symbols per point without fading")
    parser.add_argument("--fading-symbols", type=int, default=400000, help="symbols per point with fading")
    parser.add_argument("--scenarios", nargs="+", choices=sorted(SCENARIOS), default=list(SCENARIOS))
    parser.add_argument("--no-curves", action="store_true", help="only search the SER point")
    parser.add_argument("--no-search", action="store_true", help="only measure the curves")
    parser.add_argument("--search-symbols", type=int, default=100000, help="symbols per bisection point")
    parser.add_argument("--check-symbols", type=int, default=400000, help="symbols of the final measurement")
    parser.add_argument("--steps", type=int, default=10)
    parser.add_argument("--output", type=pathlib.Path, default=OUTPUT)
    args = parser.parse_args()

    started = time.monotonic()
    status = 0
    with concurrent.futures.ProcessPoolExecutor(max_workers=args.jobs) as pool:
        if not args.no_curves:
            table = curves(pool, args.scenarios, args)
            print_tables(table)
        if not args.no_search:
            print("SER point, two equal branches")
            check = fsp.search(pool, functools.partial(burst_errors, "equal"), SEARCH_LOW, SEARCH_HIGH, args.steps,
                               args.search_symbols, args.check_symbols)
            print(f"weights {weight_summary(check)}")
            # The burst detector does not combine the antennas, so at this point it can miss a burst
            # that the combined chain would still decode. The point is kept with the count.
            if check.missed:
                print(f"note: the burst detector missed {check.missed} of {check.bursts} bursts at the SER point")
            if abs(math.log10(check.ser / fsp.TARGET_SER)) <= fsp.CHECK_DECADES:
                write_point(args.output, check)
            else:
                print(f"FAIL: the check run is more than {fsp.CHECK_DECADES} decades from the target")
                status = 1
    print(f"study took {time.monotonic() - started:.0f} s")
    if status == 0:
        print("PASS")
    return status


if __name__ == "__main__":
    sys.exit(main())
