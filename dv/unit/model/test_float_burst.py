#!/usr/bin/env python3
"""Ramp and calm spell rules of the float model's burst detector on directed level sequences."""

import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "pymodel"))

import float_model as fm  # noqa: E402

# log2 powers 6 (noise), 10 (between the calm level and the threshold) and 16 (above it), so against
# the floor 6 the threshold is 10.75 and the calm level 8.375
NOISE, MIDDLE, HIGH = 8.0, 32.0, 256.0
LEAD = fm.WARM_UP + 50

failures = 0
checks = 0


def check(condition, message):
    global failures, checks
    checks += 1
    if not condition:
        failures += 1
        print(f"  not met: {message}")


def fires(runs):
    mf = np.concatenate([np.full(count, level, dtype=complex) for count, level in runs])
    # squelch off and a floor that hardly moves, so the levels stay put
    return fm.burst_detect(mf, noise_shift=15)


def main():
    print("float burst detector calm spell")
    found = fires([(LEAD, NOISE), (60, HIGH), (40, NOISE), (60, HIGH)])
    check(found == [LEAD + 1, LEAD + 60 + 40 + 1], "two bursts with a long gap: one start each, on their second sample")

    # a gap of g noise samples holds g - 3 calm samples, so the rise after it fires only for g >= 19
    for gap in range(1, 31):
        found = fires([(LEAD, NOISE), (40, HIGH), (gap, NOISE), (40, HIGH)])
        expected = [LEAD + 1] + ([LEAD + 40 + gap + 1] if gap >= 19 else [])
        check(found == expected, f"noise gap of {gap} samples inside a burst: starts {found}, expected {expected}")

    refired = sum(len(fires([(LEAD, NOISE), (40, HIGH), (dip, MIDDLE), (40, HIGH)])) != 1 for dip in range(1, 41))
    check(refired == 0, "dips between the calm level and the threshold never start a burst again")

    found = fires([(LEAD, NOISE), (40, HIGH), (30, NOISE), (5, MIDDLE), (40, HIGH)])
    check(found == [LEAD + 1, LEAD + 40 + 30 + 5], "a completed spell survives the band below the threshold")
    found = fires([(LEAD, NOISE), (40, HIGH), (10, NOISE), (5, MIDDLE), (40, HIGH)])
    check(found == [LEAD + 1], "a spell cut by the band does not count")

    # a step right after the warm-up needs no spell
    found = fires([(fm.WARM_UP + 1, NOISE), (40, HIGH)])
    check(found == [fm.WARM_UP + 2], "a burst right after the warm-up starts on its second sample")

    print(f"{checks} checks, {failures} failed")
    print("PASS" if failures == 0 else f"FAIL: {failures} float burst detector checks failed")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
