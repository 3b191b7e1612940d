#!/usr/bin/env python3
"""Ramp, calm spell and weight rules of the float model's burst detector on directed level sequences."""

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


def lane(runs):
    return np.concatenate([np.full(count, level, dtype=complex) for count, level in runs])


def diversity_fires(runs_a, runs_b, enables=(0, 0), **options):
    return fm.burst_detect_diversity([lane(runs_a), lane(runs_b)], enables, noise_shift=15, **options)


def floors(a, b):
    """Floors in log2 units from floors in the detector's units of 1/256."""
    return [a / 256, b / 256]


def check_weights():
    print("float weight rule")
    both, warm_only_a = [True, True], [True, False]
    cases = [
        # floors (detector units), warm, above, expected (mask, shifted, shift)
        (floors(1000, 1000), both, [True, False], (3, fm.ANTENNA_B, 0)),
        (floors(1200, 2900), both, [True, False], (3, fm.ANTENNA_B, 7)),
        (floors(2900, 1200), both, [True, False], (3, fm.ANTENNA_A, 7)),
        # (1900 + 128) >> 8 = 7, so 3100 is still inside the cap and 3200 is beyond it
        (floors(1200, 3100), both, [True, False], (3, fm.ANTENNA_B, 7)),
        (floors(1200, 3200), both, [True, False], (1, fm.ANTENNA_B, 0)),
        (floors(3200, 1200), both, [False, True], (2, fm.ANTENNA_A, 0)),
        # beyond the cap a fire on the noisier antenna alone keeps the noisier one
        (floors(283, 2222), both, [False, True], (2, fm.ANTENNA_B, 0)),
        (floors(283, 2222), both, [True, True], (1, fm.ANTENNA_B, 0)),
        (floors(3200, 1200), both, [True, False], (1, fm.ANTENNA_A, 0)),
        (floors(1200, 3100), both, [False, True], (3, fm.ANTENNA_B, 7)),
        # rounding half up at 6.5 octaves
        (floors(1000, 1000 + 1664), both, [True, False], (3, fm.ANTENNA_B, 7)),
        (floors(1000, 1000 + 1663), both, [True, False], (3, fm.ANTENNA_B, 6)),
        (floors(1000, 1127), both, [True, False], (3, fm.ANTENNA_B, 0)),
        (floors(1000, 1128), both, [True, False], (3, fm.ANTENNA_B, 1)),
        # the floor minimum and the warm-up
        (floors(1000, 255), both, [True, False], (1, fm.ANTENNA_A, 0)),
        (floors(1000, 256), both, [True, False], (3, fm.ANTENNA_A, 3)),
        (floors(255, 4000), both, [False, True], (2, fm.ANTENNA_A, 0)),
        (floors(1000, 1000), warm_only_a, [True, False], (1, fm.ANTENNA_A, 0)),
        (floors(1000, 1000), [False, True], [False, True], (2, fm.ANTENNA_A, 0)),
        # no valid floor: the antennas whose ramp fired
        (floors(100, 200), both, [True, False], (1, fm.ANTENNA_A, 0)),
        (floors(100, 200), both, [False, True], (2, fm.ANTENNA_A, 0)),
        (floors(100, 200), both, [True, True], (3, fm.ANTENNA_A, 0)),
        (floors(0, 0), [True, True], [True, True], (3, fm.ANTENNA_A, 0)),
    ]
    for floor, warm, above, expected in cases:
        got = tuple(fm.decide_weights(floor, warm, above))
        check(got == expected, f"floors {[f * 256 for f in floor]}, warm {warm}, above {above}: weights {got}, "
                               f"expected {expected}")
    check(np.array_equal(fm.Weights(3, fm.ANTENNA_B, 7).values(), [1, 2.0 ** -7]), "weights 1 and 1/128")
    check(np.array_equal(fm.Weights(1, fm.ANTENNA_B, 0).values(), [1, 0]), "an antenna outside the mask weighs 0")
    check(np.array_equal(fm.Weights(3, fm.ANTENNA_A, 2).values(), [0.25, 1]), "antenna A shifted by 2")


def check_diversity_detector():
    print("float burst detector with two antennas")
    quiet = 1.0e-3
    sequences = [[(LEAD, NOISE), (60, HIGH), (40, NOISE), (60, HIGH)],
                 [(LEAD, NOISE), (40, HIGH), (12, NOISE), (40, HIGH)],
                 [(LEAD, NOISE), (40, HIGH), (30, NOISE), (5, MIDDLE), (40, HIGH)],
                 [(fm.WARM_UP + 1, NOISE), (40, HIGH)]]
    for runs in sequences:
        length = sum(count for count, _ in runs)
        single, trace = {}, {}
        expected = fm.burst_detect(lane(runs), noise_shift=15, squelch_open=13.0, squelch_close=12.0, trace=single)
        found = diversity_fires(runs, [(length, 1000.0)], enables=(0, None), squelch_open=13.0, squelch_close=12.0,
                                trace=trace)
        check([n for n, _ in found] == expected and all(w == fm.Weights() for _, w in found),
              f"antenna B disabled: fires {found} of the single-antenna detector {expected}")
        same = all(np.array_equal(trace[key][0], single[key]) for key in ("short", "floor"))
        check(same and np.array_equal(trace["squelch"], single["squelch"]),
              "antenna B disabled: the same levels and squelch")

        found = diversity_fires(runs, runs)
        check([n for n, _ in found] == expected and all(tuple(w) == (3, fm.ANTENNA_B, 0) for _, w in found),
              f"the same levels on both antennas: fires {found}, equal weights")

    # a burst on one antenna fires the channel, the other antenna still takes part with its weight
    runs = [(LEAD, NOISE), (60, HIGH), (60, NOISE)]
    flat = [(LEAD + 120, NOISE)]
    found = diversity_fires(flat, runs)
    check(found == [(LEAD + 1, fm.Weights(3, fm.ANTENNA_B, 0))], f"a burst on antenna B alone fires ({found})")
    noisy = [(LEAD + 120, NOISE * 10)]  # 20 dB, 6.64 octaves
    found = diversity_fires(runs, noisy)
    check(found == [(LEAD + 1, fm.Weights(3, fm.ANTENNA_B, 7))], f"antenna B 20 dB noisier gets 1/128 ({found})")
    very_noisy = [(LEAD + 120, NOISE * 10 ** (36 / 20))]
    found = diversity_fires(runs, very_noisy)
    check(found == [(LEAD + 1, fm.Weights(1, fm.ANTENNA_B, 0))], f"antenna B 36 dB noisier is left out ({found})")
    found = diversity_fires(runs, [(LEAD + 120, 0.0)])
    check(found == [(LEAD + 1, fm.Weights(1, fm.ANTENNA_A, 0))], f"antenna B at zero is left out ({found})")
    found = diversity_fires(runs, [(LEAD + 120, quiet)])
    check(found == [(LEAD + 1, fm.Weights(1, fm.ANTENNA_A, 0))], f"antenna B below the floor minimum ({found})")
    found = diversity_fires([(LEAD + 120, 0.0)], [(LEAD + 120, 0.0)])
    check(found == [], "two zero antennas never fire")

    # a dead A with a valid floor (log2 2) and a live B 8.6 octaves noisier
    dead = [(LEAD + 120, 2.0)]
    live = [(LEAD, 40.0), (60, HIGH), (60, 40.0)]
    found = diversity_fires(dead, live)
    check([w for _, w in found] == [fm.Weights(2, fm.ANTENNA_B, 0)] and LEAD < found[0][0] < LEAD + 8,
          f"a burst on B alone beyond the cap ({found})")
    found = diversity_fires([(LEAD, 2.0), (60, HIGH), (60, 2.0)], live)
    check(found == [(LEAD + 1, fm.Weights(1, fm.ANTENNA_B, 0))], f"the same burst on both takes A alone ({found})")
    trace = {}
    found = diversity_fires(runs, runs, enables=(None, None), squelch_open=0.0, squelch_close=0.0, trace=trace)
    check(found == [] and not trace["squelch"].any(), "both antennas disabled: no fire and the squelch stays closed")

    # antenna B enabled late restarts its own warm-up, antenna A keeps the channel going
    late = LEAD + 200
    runs_b = [(late + 10, NOISE), (40, HIGH), (150, NOISE), (40, HIGH), (40, NOISE)]
    runs_a = [(sum(count for count, _ in runs_b), NOISE)]
    found = diversity_fires(runs_a, runs_b, enables=(0, late))
    check(found == [(late + 201, fm.Weights(3, fm.ANTENNA_B, 0))],
          f"a burst on antenna B inside its own warm-up does not fire, the next one does ({found})")
    # the ramp's first sample lifts the floor of its antenna a little, which then gets the zero shift
    found = diversity_fires(runs_b, runs_a, enables=(late, 0))
    check(found == [(late + 201, fm.Weights(3, fm.ANTENNA_A, 0))], f"the same with the antennas swapped ({found})")
    found = diversity_fires(runs_a, runs_b, enables=(None, late))
    check(found == [(late + 201, fm.Weights(2, fm.ANTENNA_A, 0))], f"the same with antenna A disabled ({found})")

    # the squelch opens on either antenna and closes only when both are below
    single, trace = {}, {}
    squelch = dict(squelch_open=13.0, squelch_close=12.0, squelch_hang=4)
    fm.burst_detect(lane(runs), noise_shift=15, trace=single, **squelch)
    diversity_fires(flat, runs, trace=trace, **squelch)
    opened = np.flatnonzero(trace["squelch"])
    check(np.array_equal(trace["squelch"], single["squelch"]) and opened.size == 62,
          f"the squelch opens on antenna B alone ({opened.size} samples open)")
    diversity_fires(runs, [(60, NOISE), (LEAD + 60, HIGH)], trace=trace, **squelch)
    check(trace["squelch"][LEAD:].all(), "and stays open while either antenna is above the close level")


def main():
    check_weights()
    check_diversity_detector()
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
