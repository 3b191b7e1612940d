#!/usr/bin/env python3
"""Search the 16-symbol D8PSK sync word in the differential-phase domain."""

import argparse
import sys

import numpy as np

LENGTH = 16
PHASES = 8
RAMP_SYMBOLS = 4
SIDELOBE_BOUND = 2.0
SEED = 20240611
RESTARTS = 4000
TOLERANCE = 1e-9

UNIT = np.exp(1j * np.pi * np.arange(PHASES) / 4)


def sidelobes(word):
    """Complex aperiodic autocorrelation of the word's phasors for shifts 1..15."""
    c = UNIT[np.asarray(word) % PHASES]
    return np.array([np.sum(c[m:] * np.conj(c[:LENGTH - m])) for m in range(1, LENGTH)])


def sidelobes_batch(words):
    c = UNIT[words % PHASES]
    return np.stack([np.sum(c[:, m:] * np.conj(c[:, :LENGTH - m]), axis=1)
                     for m in range(1, LENGTH)], axis=1)


def score(side):
    magnitude = np.abs(side)
    return magnitude.max(axis=-1), (magnitude ** 2).sum(axis=-1)


def local_search(rng):
    word = rng.integers(0, PHASES, LENGTH)
    peak, energy = score(sidelobes(word))
    while True:
        # all single-symbol changes at once
        neighbours = np.repeat(word[None, :], LENGTH * PHASES, axis=0)
        neighbours[np.arange(LENGTH * PHASES), np.repeat(np.arange(LENGTH), PHASES)] = \
            np.tile(np.arange(PHASES), LENGTH)
        peaks, energies = score(sidelobes_batch(neighbours))
        key = np.round(peaks, 9) * 1000 + energies
        best = int(np.argmin(key))
        if key[best] >= round(peak, 9) * 1000 + energy - TOLERANCE:
            return word, peak, energy
        word, peak, energy = neighbours[best], peaks[best], energies[best]


def canonical(word):
    """Representative with d[0] = d[1] = 0.

    Adding a constant (a frequency offset) or a linear ramp k*r to the phases
    leaves every sidelobe magnitude unchanged, so classes are searched once.
    """
    k = np.arange(LENGTH)
    base = (word - word[0]) % PHASES
    step = base[1]
    return tuple(int(x) for x in (base - step * k) % PHASES)


def stream_window(word, shift):
    """Received differential phases in the correlator window `shift` symbols off the peak.

    Negative shifts end before the peak and see the ramp (three zero
    differentials) and then noise, positive shifts see header data. The
    positions that are neither sync nor ramp are returned as zero and listed.
    """
    stream = {}
    for j in range(LENGTH):
        stream[j] = word[j]
    for j in range(1, RAMP_SYMBOLS):
        stream[-j] = 0
    window = []
    random_slots = []
    for k in range(LENGTH):
        j = k + shift
        if j in stream:
            window.append(stream[j])
        else:
            window.append(0)
            random_slots.append(k)
    window = np.array(window)
    return window, random_slots


def correlation(window, word, mask=None):
    terms = UNIT[window % PHASES] * np.conj(UNIT[np.asarray(word) % PHASES])
    if mask is not None:
        terms = terms * mask
    return np.sum(terms, axis=-1)


def ramp_profile(word):
    """Deterministic part of the correlation for every off-peak window (shifts -15..15)."""
    profile = {}
    for shift in range(-(LENGTH - 1), LENGTH):
        if shift == 0:
            continue
        window, random_slots = stream_window(word, shift)
        mask = np.ones(LENGTH)
        mask[random_slots] = 0
        profile[shift] = (abs(correlation(window, word, mask)), len(random_slots))
    return profile


def representative(word):
    """Pick the member of the word's class that sits best behind the ramp."""
    k = np.arange(LENGTH)
    candidates = []
    for offset in range(PHASES):
        for step in range(PHASES):
            member = tuple(int(x) for x in (np.asarray(word) + offset + step * k) % PHASES)
            profile = ramp_profile(member)
            # windows that hold only ramp and sync first, then the ones with noise
            behind_ramp = [profile[s][0] for s in range(-(RAMP_SYMBOLS - 1), 0)]
            early = [profile[s][0] for s in range(-(LENGTH - 1), 0)]
            candidates.append((round(max(behind_ramp), 9), round(max(early), 9),
                               round(sum(e * e for e in early), 9), member))
    candidates.sort()
    return candidates[0][-1]


def random_trials(word, rng, trials):
    """Largest correlation seen with random data in the non-sync positions."""
    rows = []
    for shift in range(-(LENGTH - 1), LENGTH):
        if shift == 0:
            continue
        window, random_slots = stream_window(word, shift)
        windows = np.repeat(window[None, :], trials, axis=0)
        if random_slots:
            windows[:, random_slots] = rng.integers(0, PHASES, (trials, len(random_slots)))
        magnitude = np.abs(correlation(windows, word))
        mask = np.ones(LENGTH)
        mask[random_slots] = 0
        fixed = abs(correlation(window, word, mask))
        rows.append((shift, fixed, len(random_slots), fixed + len(random_slots), magnitude.max()))
    data = rng.integers(0, PHASES, (trials * 10, LENGTH))
    noise = np.abs(correlation(data, word))
    return rows, noise


def search(restarts, seed):
    rng = np.random.default_rng(seed)
    classes = {}
    for _ in range(restarts):
        word, peak, energy = local_search(rng)
        if peak <= SIDELOBE_BOUND + TOLERANCE:
            classes[canonical(word)] = (round(float(peak), 9), round(float(energy), 9))
    return classes


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--restarts", type=int, default=RESTARTS)
    parser.add_argument("--seed", type=int, default=SEED)
    parser.add_argument("--trials", type=int, default=100000)
    args = parser.parse_args()

    classes = search(args.restarts, args.seed)
    if not classes:
        print("no word meets the sidelobe bound", file=sys.stderr)
        return 1
    ranked = sorted(classes.items(), key=lambda item: (item[1], item[0]))
    peak, energy = ranked[0][1]
    print(f"{len(classes)} word classes with peak sidelobe <= {SIDELOBE_BOUND} "
          f"from {args.restarts} restarts (seed {args.seed})")
    print(f"best peak sidelobe {peak:.4f}, sidelobe energy {energy:.4f}")

    word = representative(ranked[0][0])
    side = sidelobes(word)
    assert np.abs(side).max() <= SIDELOBE_BOUND + TOLERANCE

    print("\nSYNC_WORD = " + " ".join(str(d) for d in word))
    print("\nshift  |R(m)|   R(m)")
    for m, value in enumerate(side, start=1):
        print(f"{m:5d}  {abs(value):6.4f}  {value.real:+7.4f}{value.imag:+7.4f}j")

    rows, noise = random_trials(word, np.random.default_rng(args.seed + 1), args.trials)
    print("\nwindow   fixed  random  bound   worst seen "
          f"({args.trials} trials each, negative = before the peak)")
    for shift, fixed, count, bound, seen in rows:
        print(f"{shift:+5d}  {fixed:7.4f}  {count:5d}  {bound:7.4f}  {seen:7.4f}")
    print(f"\nrandom data windows: {noise.size} trials, worst {noise.max():.4f}, "
          f"99.99th percentile {np.quantile(noise, 0.9999):.4f}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
