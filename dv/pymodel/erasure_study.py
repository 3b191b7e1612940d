#!/usr/bin/env python3
"""Float study of erasure decoding: codeword failure and wrong-data rates, and the acceptance of random words."""

import argparse
import concurrent.futures
import fractions
import math
import pathlib
import sys
import time

import numpy as np
from scipy import stats

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

import float_model as fm  # noqa: E402
import framegen as fg  # noqa: E402

ROOT = pathlib.Path(__file__).resolve().parents[2]
OUTPUT = ROOT / "build/float_erasure/results.rst"

# Bursts as in the diversity study, with four full codewords a frame
FRAME_BYTES = 4 * fg.RS_K
CODEWORD_N = fg.RS_N
OFFSET_HZ = 500.0
LEAD_SYMBOLS = 100
TAIL_SYMBOLS = 10
RAMP_DELTA = 0x4C0
AMPLITUDE = 100.0
MF_GAIN = 2.0 ** -14
BURST_SEED = 4409
ACCEPT_SEED = 6151

# The single antenna reaches a codeword failure rate of 1e-1 near 18 dB, so it gets 19 dB as well
POINTS = {1: [12.0, 13.0, 14.0, 15.0, 16.0, 17.0, 18.0, 19.0],
          2: [12.0, 13.0, 14.0, 15.0, 16.0, 17.0, 18.0]}
THRESHOLDS = [2, 4, 6, 8, 10, 12]
MAXIMA = [1, 2, 3, 4, 5]
SETTINGS = [(t, f) for t in THRESHOLDS for f in MAXIMA]
TARGET_FAILURE = 0.1

# Outcome of one decode against the sent codeword
GOOD, WRONG, FAILED, CONFLICT = range(4)

# Random words
ACCEPT_LENGTHS = [7, 12, 13, 20, 40, 74, 75, 100, 150, 200, 255]
NEIGHBOUR_BAND = {12: 2, 74: 1}
# (n, f) of lists shorter than the decoder takes, whose rates lie within reach of the counts
PARTIAL_LISTS = [(74, 2), (75, 3), (100, 4), (255, 1), (255, 2), (255, 3), (255, 4)]
ACCEPT_EVENTS = 400
ACCEPT_CHUNK = 1_000_000
WORD_SAMPLE = 200_000
CONFIDENCE = 0.99


# Bursts

def shape(symbols, delay):
    """`framegen.shape` at four samples a symbol, as one convolution with the pulse of this delay."""
    sps = fg.BACKEND_SPS
    half = fg.RRC_SPAN / 2
    total = int(np.ceil((symbols.size - 1 + fg.RRC_SPAN + delay) * sps)) + 1
    offsets = np.arange(-int(np.ceil(half * sps)) - 1, int(np.ceil(half * sps)) + 2)
    base = int(np.floor((half + delay) * sps))
    t = (base + offsets) / sps - (half + delay)
    keep = np.abs(t) <= half
    pulse = fg.rrc_pulse(t[keep]) * (0.5 + 0.5 * np.cos(np.pi * t[keep] / half))
    first = base + int(offsets[keep][0])
    impulses = np.zeros(symbols.size * sps, dtype=complex)
    impulses[::sps] = symbols
    trains = np.convolve(impulses, pulse)
    out = np.zeros(total, dtype=complex)
    size = min(trains.size, total - first)
    out[first:first + size] = trains[:size]
    return out


def first_sync(delay):
    """Matched filter sample at the centre of the first sync symbol."""
    return (fg.RAMP_SYMBOLS + fg.RRC_SPAN / 2 + delay + LEAD_SYMBOLS) * 4 + fm.MF_COEF.size // 2


def classify(result, sent):
    if result.conflict:
        return CONFLICT
    if not result.good:
        return FAILED
    return GOOD if result.data == sent else WRONG


def codeword_outcomes(word, sent, byte_reliability):
    """Byte errors, the errors-only outcome and the outcome and errata flag of every setting."""
    n = len(word)
    plain = classify(fm.decode_codeword(word), sent)
    decoded = {}
    outcome = np.zeros(len(SETTINGS), dtype=np.int8)
    errata = np.zeros(len(SETTINGS), dtype=bool)
    for k, (threshold, maximum) in enumerate(SETTINGS):
        candidates = fm.candidate_list(byte_reliability, fm.ErasureSettings(True, threshold, maximum))
        used = tuple(i for i, _ in candidates)[:fm.RS_PARITY - fm.check_syndromes(n)]
        if used not in decoded:
            result = fm.decode_codeword(word, used, True)
            decoded[used] = (classify(result, sent), result.errata)
        outcome[k], errata[k] = decoded[used]
    wrong = np.frombuffer(word, dtype=np.uint8) != np.frombuffer(sent, dtype=np.uint8)
    histogram = np.stack([np.bincount(byte_reliability[wrong], minlength=16),
                          np.bincount(byte_reliability[~wrong], minlength=16)])
    return int(wrong.sum()), plain, outcome, errata, histogram


def burst_codewords(antennas, es_n0_db, seed, index):
    """Outcomes of the codewords of one burst, or the reason it gave none ('missed' or 'lost').

    The chain is the float model's from the burst detector on, with antenna B
    disabled for one antenna. A frame counts only when the header it decoded is
    the one sent.
    """
    rng = np.random.default_rng([seed, antennas, index])
    frame = fg.Frame(FRAME_BYTES, int(rng.integers(0, 16)), index % 256,
                     payload_seed=int(rng.integers(0, 2 ** 31)), first_phase=int(rng.integers(0, 8)))
    delay = rng.uniform(0.0, 1.0)
    offset = OFFSET_HZ if index % 2 else -OFFSET_HZ
    shaped = np.concatenate([np.zeros(LEAD_SYMBOLS * fg.BACKEND_SPS, dtype=complex), shape(frame.symbols(), delay),
                             np.zeros(TAIL_SYMBOLS * fg.BACKEND_SPS, dtype=complex)])
    lanes = []
    for phase in rng.uniform(0.0, 2 * np.pi, antennas):
        row = fg.frequency_shift(shaped, offset, fg.BACKEND_RATE, phase)
        lanes.append(fm.matched_filter(fg.add_noise(row, es_n0_db, fg.BACKEND_SPS, rng) * AMPLITUDE, MF_GAIN))
    start = fm.MF_COEF.size
    enables = (start, start if antennas == 2 else None)
    if antennas == 1:
        lanes.append(np.zeros_like(lanes[0]))
    fires = [(n, w) for n, w in fm.burst_detect_diversity(lanes, enables, ramp_delta=RAMP_DELTA / 256)
             if n <= first_sync(delay)]
    if not fires:
        return "missed"
    n, weights = fires[-1]
    got = fm.receive_diversity(lanes, n, weights)["frame"]
    if got is None or (got["length"], got["frame_type"], got["sequence"]) != (frame.length, frame.frame_type,
                                                                            frame.sequence):
        return "lost"
    reliability = np.asarray(got["reliability"][fm.HEADER_BITS:fm.HEADER_BITS + 8 * len(frame.coded)])
    byte_reliability = reliability.reshape(-1, 8).min(axis=1)
    out = []
    for k, codeword in enumerate(got["codewords"]):
        span = slice(k * CODEWORD_N, (k + 1) * CODEWORD_N)
        out.append(codeword_outcomes(codeword["word"], frame.coded[span], byte_reliability[span]))
    return out


class Point:
    """Codeword counts of one antenna count and Es/N0."""

    def __init__(self, antennas, es_n0_db, results):
        self.antennas = antennas
        self.es_n0_db = es_n0_db
        self.bursts = len(results)
        self.missed = sum(1 for r in results if r == "missed")
        self.lost = sum(1 for r in results if r == "lost")
        words = [w for r in results if not isinstance(r, str) for w in r]
        self.codewords = len(words)
        self.byte_errors = sum(w[0] for w in words)
        plain = np.array([w[1] for w in words], dtype=np.int8)
        outcome = np.array([w[2] for w in words], dtype=np.int8).reshape(-1, len(SETTINGS))
        errata = np.array([w[3] for w in words], dtype=bool).reshape(-1, len(SETTINGS))
        self.histogram = sum((w[4] for w in words), np.zeros((2, 16), dtype=np.int64))
        self.plain_failed = int(np.sum(plain >= FAILED))
        self.plain_wrong = int(np.sum(plain == WRONG))
        self.failed = np.sum(outcome >= FAILED, axis=0)
        self.wrong = np.sum(outcome == WRONG, axis=0)
        self.conflicts = np.sum(outcome == CONFLICT, axis=0)
        self.lost_good = np.sum((outcome == CONFLICT) & (plain[:, None] == GOOD), axis=0)
        self.caught = np.sum((outcome == CONFLICT) & (plain[:, None] == WRONG), axis=0)
        self.errata = np.sum(errata & (outcome == GOOD), axis=0)
        self.errata_wrong = np.sum(errata & (outcome == WRONG), axis=0)

    def rate(self, count):
        return count / self.codewords if self.codewords else math.nan

    def __str__(self):
        return (f"{self.antennas} antenna(s), {self.es_n0_db:.0f} dB: {self.codewords} codewords from "
                f"{self.bursts} bursts ({self.missed} missed, {self.lost} lost), "
                f"{self.byte_errors / max(self.codewords, 1):.2f} byte errors a codeword, errors-only failed "
                f"{self.plain_failed}, wrong {self.plain_wrong}")


def measure(pool, antennas, es_n0_db, bursts):
    results = list(pool.map(burst_codewords, [antennas] * bursts, [es_n0_db] * bursts, [BURST_SEED] * bursts,
                            range(bursts), chunksize=4))
    return Point(antennas, es_n0_db, results)


# Acceptance of random words, exact

def volume(m, t):
    return sum(math.comb(m, k) * 255 ** k for k in range(t + 1))


def exact_plain(n):
    return fractions.Fraction(volume(n, fm.RS_PARITY // 2), 256 ** fm.RS_PARITY)


def exact_errata(n, f, check):
    e = (fm.RS_PARITY - check - f) // 2
    return fractions.Fraction(volume(n - f, e), 256 ** (fm.RS_PARITY - f))


def worst_errata(n, check):
    return max(exact_errata(n, f, check) for f in range(fm.RS_PARITY - check + 1))


def check_count(n):
    """The smallest M for which no erasure count accepts more often than the errors-only decode."""
    for check in range(1, fm.RS_PARITY + 1):
        if worst_errata(n, check) <= exact_plain(n):
            return check
    return None


# Acceptance of random words, counted

MUL = np.zeros((256, 256), dtype=np.uint8)
_nonzero = np.arange(1, 256)
MUL[1:, 1:] = fm.GF_EXP[(fm.GF_LOG[_nonzero][:, None] + fm.GF_LOG[_nonzero][None, :]) % 255]


def batch_syndromes(words):
    n = words.shape[1]
    degree = n - 1 - np.arange(n)
    out = np.zeros((words.shape[0], fm.RS_PARITY), dtype=np.uint8)
    for j in range(fm.RS_PARITY):
        powers = fm.GF_EXP[(j * degree) % 255].astype(np.uint8)
        out[:, j] = np.bitwise_xor.reduce(MUL[words, powers[None, :]], axis=1)
    return out


def batch_berlekamp_massey(s, locator, f):
    """`float_model.berlekamp_massey` on a batch, one row a word."""
    size = fm.RS_PARITY
    lam = locator.copy()
    b = locator.copy()
    gamma = np.ones(s.shape[0], dtype=np.uint8)
    length = np.full(s.shape[0], f, dtype=np.int64)
    for r in range(f, fm.RS_PARITY):
        delta = np.zeros(s.shape[0], dtype=np.uint8)
        for j in range(min(r, size - 1) + 1):
            delta ^= MUL[lam[:, j], s[:, r - j]]
        new = MUL[gamma[:, None], lam]
        new[:, 1:] ^= MUL[delta[:, None], b[:, :-1]]
        update = (delta != 0) & (2 * length <= r + f)
        shifted = np.zeros_like(b)
        shifted[:, 1:] = b[:, :-1]
        b = np.where(update[:, None], lam, shifted)
        length = np.where(update, r + 1 + f - length, length)
        gamma = np.where(update, delta, gamma)
        lam = new
    return lam, length


def batch_accept(s, n, positions, check):
    """Whether each row's decode succeeds: errors-only for `positions` None, else errata with M = `check`."""
    rows = s.shape[0]
    locator = np.zeros((rows, fm.RS_PARITY), dtype=np.uint8)
    locator[:, 0] = 1
    f = 0
    if positions is not None:
        f = positions.shape[1]
        for j in range(f):
            x = fm.GF_EXP[(n - 1 - positions[:, j]) % 255].astype(np.uint8)
            locator[:, 1:] ^= MUL[x[:, None], locator[:, :-1]]
    lam, length = batch_berlekamp_massey(s, locator, f)
    degree = np.max(np.where(lam != 0, np.arange(fm.RS_PARITY)[None, :], -1), axis=1)
    limit = fm.RS_PARITY - (check if positions is not None else 0)
    passed = np.flatnonzero((2 * length - f <= limit) & (degree == length))
    accept = np.zeros(rows, dtype=bool)
    p = np.arange(n)
    for low in range(0, passed.size, 200_000):
        part = passed[low:low + 200_000]
        total = np.zeros((part.size, n), dtype=np.uint8)
        for j in range(fm.RS_PARITY):
            powers = fm.GF_EXP[(-j * p) % 255].astype(np.uint8)
            total ^= MUL[lam[part, j][:, None], powers[None, :]]
        accept[part] = np.sum(total == 0, axis=1) == length[part]
    return accept


def random_positions(rng, rows, n, f):
    """f distinct byte indices per row, uniform."""
    positions = rng.integers(0, n, (rows, f))
    while True:
        ordered = np.sort(positions, axis=1)
        repeat = np.flatnonzero(np.any(ordered[:, 1:] == ordered[:, :-1], axis=1))
        if repeat.size == 0:
            return positions
        positions[repeat] = rng.integers(0, n, (repeat.size, f))


def accept_chunk(n, check, errata, rows, index, words=False, erasures=None):
    """Accepted rows among `rows` uniformly random syndromes (or words) of length n.

    The syndromes of a uniformly random word are uniformly random, because the
    syndrome map is linear and onto for n >= 6, so drawing them directly counts
    the same events. `words` draws the words and computes their syndromes. The
    errata decode gets 6 - check erasures unless `erasures` gives fewer.
    """
    rng = np.random.default_rng([ACCEPT_SEED, n, check, int(errata), index, int(words)]
                                + ([] if erasures is None else [erasures]))
    if words:
        s = batch_syndromes(rng.integers(0, 256, (rows, n), dtype=np.uint8))
    else:
        s = rng.integers(0, 256, (rows, fm.RS_PARITY), dtype=np.uint8)
    f = fm.RS_PARITY - check if erasures is None else erasures
    positions = random_positions(rng, rows, n, f) if errata else None
    return int(np.sum(batch_accept(s, n, positions, check)))


def interval(count, trials):
    alpha = 1 - CONFIDENCE
    low = 0.0 if count == 0 else stats.beta.ppf(alpha / 2, count, trials - count + 1)
    high = 1.0 if count == trials else stats.beta.ppf(1 - alpha / 2, count + 1, trials - count)
    return low, high


def self_check():
    """The fast shaping against the frame generator's, and the batch decoders against the float model's."""
    rng = np.random.default_rng(ACCEPT_SEED)
    frame = fg.Frame(40, 3, 9, payload_seed=5, first_phase=2)
    for delay in (0.0, 0.37, 0.999):
        reference = fg.shape(frame.symbols(), fg.BACKEND_SPS, delay)
        assert np.max(np.abs(shape(frame.symbols(), delay) - reference)) < 1e-9, "fast shaping differs"
    compared = accepted = 0
    for n in (7, 12, 13, 40, 74, 75, 255):
        for check in sorted({fm.check_syndromes(n), NEIGHBOUR_BAND.get(n, fm.check_syndromes(n))}):
            f = fm.RS_PARITY - check
            rows = 600
            words = rng.integers(0, 256, (rows, n), dtype=np.uint8)
            # half the rows are codewords with a pattern each decode can take
            for r in range(rows // 2):
                word = bytearray(fg.rs_encode_payload(bytes(words[r, :n - fm.RS_PARITY])))
                for i in rng.choice(n, size=int(rng.integers(0, 4)), replace=False):
                    word[i] ^= int(rng.integers(1, 256))
                words[r] = np.frombuffer(bytes(word), dtype=np.uint8)
            s = batch_syndromes(words)
            positions = random_positions(rng, rows, n, f)
            plain = batch_accept(s, n, None, check)
            errata = batch_accept(s, n, positions, check)
            for r in range(rows):
                single = fm.syndromes(bytes(words[r]))
                assert single == s[r].tolist(), "batch syndromes differ"
                want_plain = not any(single) or fm.errors_only(single, n).good
                want_errata = not any(single) or fm.errata_locator(single, n, positions[r].tolist(), check).good
                assert plain[r] == want_plain or not any(single), f"batch errors-only differs at n = {n}"
                assert errata[r] == want_errata or not any(single), f"batch errata differs at n = {n}"
                compared += 1
                accepted += int(errata[r])
    print(f"self-check: fast shaping matches, batch decoders agree with the float model on {compared} words "
          f"({accepted} errata accepts)")


# Tables

def rate_text(count, total):
    if not total:
        return "n/a"
    return "0" if count == 0 else f"{count / total:.2e}"


def rst_table(header, rows):
    widths = [max(len(str(x)) for x in column) for column in zip(header, *rows)]
    rule = "  ".join("=" * w for w in widths)
    lines = [rule, "  ".join(f"{h:<{w}}" for h, w in zip(header, widths)).rstrip(), rule]
    lines += ["  ".join(f"{str(x):<{w}}" for x, w in zip(row, widths)).rstrip() for row in rows]
    lines.append(rule)
    return "\n".join(lines)


def failure_point(points):
    """Es/N0 at which the errors-only failure rate crosses 1e-1, log-linear between grid points."""
    ordered = sorted(points, key=lambda p: p.es_n0_db)
    for low, high in zip(ordered, ordered[1:]):
        a, b = low.rate(low.plain_failed), high.rate(high.plain_failed)
        if a >= TARGET_FAILURE >= b and b > 0:
            return low.es_n0_db + (math.log(a) - math.log(TARGET_FAILURE)) / (math.log(a) - math.log(b))
    return None


def rate_at(points, es_n0_db, counts):
    """A setting's failure rate at es_n0_db, log-linear between the neighbouring grid points."""
    ordered = sorted(points, key=lambda p: p.es_n0_db)
    for low, high in zip(ordered, ordered[1:]):
        if low.es_n0_db <= es_n0_db <= high.es_n0_db:
            a, b = counts(low) / low.codewords, counts(high) / high.codewords
            w = (es_n0_db - low.es_n0_db) / (high.es_n0_db - low.es_n0_db)
            if a > 0 and b > 0:
                return math.exp((1 - w) * math.log(a) + w * math.log(b))
            return (1 - w) * a + w * b
    return math.nan


def recommend(curves):
    """The setting with the lowest mean failure rate at the two errors-only 1e-1 points.

    A setting is eligible only when, with both antenna counts and at every Es/N0,
    it delivered no more wrong codewords than the errors-only decode of the
    same codewords.
    """
    lines = []
    where = {}
    for antennas, points in curves.items():
        where[antennas] = failure_point(points)
        text = "none on the grid" if where[antennas] is None else f"{where[antennas]:.2f} dB"
        lines.append(f"errors-only 1e-1 failure point, {antennas} antenna(s): {text}")
    scored = []
    for k, setting in enumerate(SETTINGS):
        eligible = all(p.wrong[k] <= p.plain_wrong for points in curves.values() for p in points)
        rates = [rate_at(points, where[a], lambda p: p.failed[k]) for a, points in curves.items()
                 if where[a] is not None]
        plain = [rate_at(points, where[a], lambda p: p.plain_failed) for a, points in curves.items()
                 if where[a] is not None]
        scored.append((setting, eligible, rates, plain))
    ranked = sorted((s for s in scored if s[1] and s[2]), key=lambda s: (np.mean(s[2]), s[0][1], s[0][0]))
    rows = []
    for setting, eligible, rates, plain in sorted(scored, key=lambda s: (np.mean(s[2]) if s[2] else 1.0)):
        rows.append([f"T = {setting[0]}, F = {setting[1]}", "yes" if eligible else "no"]
                    + [f"{r:.2e}" for r in rates])
    header = ["Setting", "Wrong data no higher"] + [f"Failure at the 1e-1 point, {a} antenna(s)" for a in curves
                                                    if where[a] is not None]
    best = ranked[0][0] if ranked else None
    return best, where, lines, rst_table(header, rows)


def curve_tables(curves):
    out = []
    for antennas, points in curves.items():
        header = ["Es/N0 (dB)", "Codewords", "Byte errors", "Errors-only failed", "Errors-only wrong"]
        rows = [[f"{p.es_n0_db:.0f}", p.codewords, f"{p.byte_errors / max(p.codewords, 1):.2f}",
                 rate_text(p.plain_failed, p.codewords), rate_text(p.plain_wrong, p.codewords)] for p in points]
        out.append(f"{antennas} antenna(s), errors-only decode\n\n" + rst_table(header, rows))
        for label, field in (("failed", "failed"), ("wrong data", "wrong"), ("conflicts", "conflicts"),
                             ("good codewords lost to conflicts", "lost_good"),
                             ("errors-only miscorrections caught by conflicts", "caught"),
                             ("errata corrections", "errata")):
            header = ["T, F"] + [f"{p.es_n0_db:.0f} dB" for p in points]
            rows = [[f"{t}, {f}"] + [rate_text(int(getattr(p, field)[k]), p.codewords) for p in points]
                    for k, (t, f) in enumerate(SETTINGS)]
            out.append(f"{antennas} antenna(s), erasure decoding, rate of {label}\n\n" + rst_table(header, rows))
        header = ["Reliability"] + [str(r) for r in range(16)]
        rows = []
        for p in points:
            wrong, right = p.histogram
            rows.append([f"{p.es_n0_db:.0f} dB"] + [f"{w / max(w + c, 1):.3f}" for w, c in zip(wrong, right)])
        out.append(f"{antennas} antenna(s), share of wrong bytes at each byte reliability\n\n"
                   + rst_table(header, rows))
    return out


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--bursts", type=int, default=500, help="bursts per point, four codewords each")
    parser.add_argument("--accept-cap", type=int, default=10_000_000, help="most random syndromes per count")
    parser.add_argument("--quick", action="store_true", help="a smoke run of a few minutes")
    parser.add_argument("--exact-only", action="store_true", help="only the exact rates at every length")
    parser.add_argument("--accept-only", action="store_true", help="only the exact rates and the random-word counts")
    parser.add_argument("--output", type=pathlib.Path, default=OUTPUT)
    args = parser.parse_args()
    if args.quick:
        args.bursts, args.accept_cap = 12, 200_000
    started = time.monotonic()
    if not args.exact_only:
        self_check()
    sections = []
    status = 0

    # M(n) from the formula at every length
    header = ["n", "M(n) by formula", "M(n) of the table", "Worst errata P", "P0", "With M(n) - 1"]
    mismatches = [n for n in range(7, 256) if check_count(n) != fm.check_syndromes(n)]
    rows = []
    for n in [7, 12, 13, 74, 75, 255]:
        check = check_count(n)
        below = f"{float(worst_errata(n, check - 1)):.3e}" if check > 1 else "n/a"
        rows.append([n, check, fm.check_syndromes(n), f"{float(worst_errata(n, check)):.3e}",
                     f"{float(exact_plain(n)):.3e}", below])
    print(f"M(n) by the formula differs from the table at {len(mismatches)} of 249 lengths {mismatches}")
    if mismatches:
        status = 1
    bands = []
    for check in (3, 2, 1):
        lengths = [n for n in range(7, 256) if check_count(n) == check]
        margin = min(exact_plain(n) / worst_errata(n, check) for n in lengths)
        bands.append([f"{lengths[0]} to {lengths[-1]}", check, f"{float(margin):.4f}"])
    sections.append("Check syndromes from the formula, exact\n\n"
                    + rst_table(["Lengths", "M", "Least P0 / worst P"], bands) + "\n\n" + rst_table(header, rows))
    every = []
    for n in range(7, 256):
        check = check_count(n)
        rates = [f"{float(exact_errata(n, f, check)):.3e}" for f in range(fm.RS_PARITY - check + 1)]
        every.append([n, n - fm.RS_PARITY, check, f"{float(exact_plain(n)):.3e}", " ".join(rates),
                      f"{float(exact_plain(n) / worst_errata(n, check)):.4f}"])
    sections.append("Exact acceptance of a uniformly random word at every length\n\n"
                    + rst_table(["n", "Data bytes", "M(n)", "P0", "P(n, f, M(n)) for f = 0 ..", "P0 / worst P"],
                                every))
    if args.exact_only:
        text = "\n\n".join(sections) + "\n"
        args.output.parent.mkdir(parents=True, exist_ok=True)
        args.output.write_text(text)
        print(text)
        print("PASS" if status == 0 else "FAIL")
        return status

    with concurrent.futures.ProcessPoolExecutor(max_workers=args.jobs) as pool:
        # acceptance counted
        counts = []
        for n in ACCEPT_LENGTHS:
            counts += [(n, "errors-only", fm.check_syndromes(n), False, None),
                       (n, "errata", fm.check_syndromes(n), True, None)]
            if n in NEIGHBOUR_BAND:
                counts.append((n, "errata, neighbour band", NEIGHBOUR_BAND[n], True, None))
        counts += [(n, f"errata, {f} erasures", fm.check_syndromes(n), True, f) for n, f in PARTIAL_LISTS]
        tasks = []
        for n, label, check, errata, erasures in counts:
            f = fm.RS_PARITY - check if erasures is None else erasures
            exact = exact_errata(n, f, check) if errata else exact_plain(n)
            trials = int(min(args.accept_cap, max(WORD_SAMPLE, ACCEPT_EVENTS / float(exact))))
            trials = -(-trials // ACCEPT_CHUNK) * ACCEPT_CHUNK if trials > ACCEPT_CHUNK else trials
            chunks = [min(ACCEPT_CHUNK, trials - low) for low in range(0, trials, ACCEPT_CHUNK)]
            tasks.append((n, label, check, errata, exact, trials,
                          [pool.submit(accept_chunk, n, check, errata, rows_, k, False, erasures)
                           for k, rows_ in enumerate(chunks)],
                          pool.submit(accept_chunk, n, check, errata, min(WORD_SAMPLE, trials), 0, True, erasures)))
        header = ["n", "Decode", "M", "Exact", "Syndromes", "Accepted", "Rate", f"{CONFIDENCE:.0%} interval",
                  "Words", "Accepted ", "Agrees"]
        rows = []
        disagreements = 0
        for n, label, check, errata, exact, trials, futures, word_future in tasks:
            count = sum(f.result() for f in futures)
            low, high = interval(count, trials)
            word_trials = min(WORD_SAMPLE, trials)
            word_count = word_future.result()
            word_low, word_high = interval(word_count, word_trials)
            agrees = low <= float(exact) <= high and word_low <= float(exact) <= word_high
            disagreements += not agrees
            rows.append([n, label, check if errata else "", f"{float(exact):.3e}", f"{trials:.1e}", count,
                         f"{count / trials:.3e}", f"{low:.2e} to {high:.2e}", f"{word_trials:.1e}", word_count,
                         "yes" if agrees else "NO"])
            print(f"n {n} {label}: exact {float(exact):.3e}, {count} of {trials} syndromes "
                  f"({low:.2e} to {high:.2e}), {word_count} of {word_trials} words", flush=True)
        sections.append("Acceptance of uniformly random words, counted with the decoders\n\n"
                        + rst_table(header, rows))
        print(f"acceptance counts outside their interval: {disagreements}")
        if disagreements:
            status = 1
        if args.accept_only:
            text = "\n\n".join(sections) + "\n"
            args.output.parent.mkdir(parents=True, exist_ok=True)
            args.output.write_text(text)
            print(text)
            print(f"study took {time.monotonic() - started:.0f} s")
            print("PASS" if status == 0 else "FAIL")
            return status

        # codewords of bursts
        curves = {}
        for antennas, grid in POINTS.items():
            curves[antennas] = []
            for es_n0_db in grid:
                point_started = time.monotonic()
                point = measure(pool, antennas, es_n0_db, args.bursts)
                curves[antennas].append(point)
                print(f"{point} ({time.monotonic() - point_started:.0f} s)", flush=True)
    sections += curve_tables(curves)
    best, where, lines, table = recommend(curves)
    for line in lines:
        print(line)
    sections.append("Settings ranked at the errors-only 1e-1 failure points\n\n" + table)
    if best is None:
        print("no setting is eligible")
        status = 1
    else:
        print(f"recommended: T = {best[0]}, F = {best[1]}")
        sections.append(f"Recommended setting: T = {best[0]}, F = {best[1]}")

    text = "\n\n".join(sections) + "\n"
    print(text)
    args.output.parent.mkdir(parents=True, exist_ok=True)
    args.output.write_text(text)
    print(f"wrote {args.output}")
    print(f"study took {time.monotonic() - started:.0f} s")
    print("PASS" if status == 0 else "FAIL")
    return status


if __name__ == "__main__":
    sys.exit(main())
