#!/usr/bin/env python3
"""Acquisition, false-lock and frame-frequency figures of the header decision in the float model."""

import argparse
import concurrent.futures
import itertools
import pathlib
import sys

import numpy as np
from scipy import stats

HERE = pathlib.Path(__file__).resolve().parent
ROOT = HERE.parents[1]
sys.path.insert(0, str(HERE))
sys.path.insert(0, str(ROOT / "dv" / "backend"))

import float_model as fm  # noqa: E402
import framegen as fg  # noqa: E402
import make_cases as mc  # noqa: E402

SCENARIO = "acquisition"
EXTRA_SEED = 52000
FALSE_SEED = 9973
QUEUE_DEPTH = 4
HZ_PER_RADIAN = fg.SYMBOL_RATE / (2 * np.pi)
UNITS_PER_RADIAN = 65536 / (2 * np.pi)
TAIL_SYMBOLS = 24


# Rules under study. Each maps a candidate to its 14 checked header sectors or None.

def present_rule(candidate):
    """Whole-sector shift from the correlation angle, retry over every subset of the four weakest."""
    sectors = (candidate["sector"] - candidate["shift"]) % fm.SECTORS
    if fm.parse_header(fm.sector_bits(sectors))[3]:
        return sectors
    offset = (candidate["corrected"] + np.pi / 8) % (np.pi / 4)
    up = offset >= np.pi / 8
    distance = np.where(up, np.pi / 4 - offset, offset)
    picks = sorted(range(14), key=lambda k: (distance[k], 13 - k))[:4]
    passing = []
    for v in range(1, 16):
        variant = sectors.copy()
        for j, k in enumerate(picks):
            if v >> j & 1:
                variant[k] = (variant[k] + (1 if up[k] else -1)) % fm.SECTORS
        if fm.parse_header(fm.sector_bits(variant))[3]:
            passing.append(variant)
    if passing and all(np.array_equal(fm.sector_bits(v)[:40], fm.sector_bits(passing[0])[:40]) for v in passing):
        return passing[0]
    return None


def pattern_check(sectors, up, distance, size=2, triples_among=0):
    """Empty pattern, singles, pairs and triples among the weakest few, accepted when exactly one passes."""
    syndrome = fm.header_syndrome(fm.sector_bits(sectors))
    if syndrome == 0:
        return sectors
    if size == 0:
        return None
    second, bit = fm.second_choices(sectors, up)
    eligible = np.flatnonzero(bit < fm.HEADER_BITS)
    column = fm.HEADER_COLUMN[bit[eligible]]
    passing = [[j] for j in eligible[column == syndrome]]
    if size >= 2:
        match = np.triu((column[:, None] ^ column[None, :]) == syndrome, 1)
        passing += [[eligible[a], eligible[b]] for a, b in zip(*np.nonzero(match))]
    if triples_among:
        weakest = sorted(eligible, key=lambda j: (distance[j], -j))[:triples_among]
        for triple in itertools.combinations(weakest, 3):
            if np.bitwise_xor.reduce(fm.HEADER_COLUMN[bit[list(triple)]]) == syndrome:
                passing.append(list(triple))
    if len(passing) != 1:
        return None
    fixed = np.array(sectors).copy()
    fixed[passing[0]] = second[passing[0]]
    return fixed


def frame_rule(weight, size=2, triples_among=0):
    def rule(candidate):
        f_frame = fm.frame_frequency(candidate["theta"], candidate["sync_end"], candidate["estimate"], weight)
        sectors, up, distance = fm.header_decision(candidate["header_theta"], f_frame)
        return pattern_check(sectors, up, distance, size, triples_among)
    return rule


def old_correction_rule(candidate):
    """The new retry on the header as the whole-sector shift corrects it."""
    sectors = (candidate["sector"] - candidate["shift"]) % fm.SECTORS
    offset = (candidate["corrected"] + np.pi / 8) % (np.pi / 4)
    up = offset >= np.pi / 8
    distance = np.where(up, np.pi / 4 - offset, offset)
    return pattern_check(sectors, up, distance)


def model_rule(candidate):
    f_frame = fm.frame_frequency(candidate["theta"], candidate["sync_end"], candidate["estimate"])
    return fm.header_check(*fm.header_decision(candidate["header_theta"], f_frame))


RULES = {
    "present": present_rule,
    "old_correction_new_retry": old_correction_rule,
    "sync_only": frame_rule(0.0),
    "half": frame_rule(0.5),
    "eighth_power": frame_rule(1.0),
    "quarter": frame_rule(0.25),
    "half_no_retry": frame_rule(0.5, size=0),
    "half_singles": frame_rule(0.5, size=1),
    "half_triples5": frame_rule(0.5, triples_among=5),
    "sync_singles": frame_rule(0.0, size=1),
    "sync_triples4": frame_rule(0.0, triples_among=4),
    "sync_triples5": frame_rule(0.0, triples_among=5),
    "half_triples4": frame_rule(0.5, triples_among=4),
    "sync_triples3": frame_rule(0.0, triples_among=3),
    "model": model_rule,
}


# Correlator of the specification, on quantized phases

SYNC_COS = np.array([int(np.sign(v) * np.floor(abs(v) + 0.5)) for v in 128 * np.cos(2 * np.pi * np.arange(64) / 64)])
SYNC_SIN = np.array([int(np.sign(v) * np.floor(abs(v) + 0.5)) for v in 128 * np.sin(2 * np.pi * np.arange(64) / 64)])


def quantized_phase(theta):
    diff_phase = np.round(np.asarray(theta) * UNITS_PER_RADIAN).astype(np.int64) % 65536
    return ((diff_phase + 32) >> 6) % 1024


def candidates(theta, threshold):
    """Decisions n (>= 16) whose quantized correlation reaches 16 * T * T."""
    u = ((quantized_phase(theta) + 8) >> 4) % 64
    found = []
    for n in range(16, theta.size):
        t = (u[n - 15:n + 1] - 8 * fm.SYNC_WORD) % 64
        if SYNC_COS[t].sum() ** 2 + SYNC_SIN[t].sum() ** 2 >= 16 * threshold * threshold:
            found.append(n)
    return found


def integer_frame_frequency(theta, sync_end):
    """f_frame of the specification in 16-bit units from the quantized sync phases."""
    p = quantized_phase(theta[sync_end - 15:sync_end + 1])
    r = ((p - 128 * fm.SYNC_WORD + 512) % 1024) - 512
    return (4 * int(r.sum())) % 65536


DIAGNOSED = (0.0, 0.5)


def header_errors(theta, n, estimate, weight, sent):
    """Wrong header symbols at the true sync, and how many of them the second choice repairs."""
    f_frame = fm.frame_frequency(theta, n, estimate, weight)
    sectors, up, _ = fm.header_decision(theta[n + 1:n + 15], f_frame)
    wrong = fm.sector_bits(sectors)[:40] != sent
    symbols = sorted(set(np.flatnonzero(wrong) // 3))
    _, bit = fm.second_choices(sectors, up)
    repaired = sum(1 for j in symbols if bit[j] < 40 and np.array_equal(np.flatnonzero(wrong[3 * j:3 * j + 3]) + 3 * j,
                                                                          [bit[j]]))
    return len(symbols), repaired


def queue_order(found, search_length):
    """Candidates in the order they are checked, after the search limit and queue overflow."""
    accepted = [n for n in found if n <= search_length]
    queue, order = [], []
    for n in range(16, (accepted[-1] if accepted else 0) + 15):
        if queue and queue[0] + 14 == n:
            order.append(queue.pop(0))
        if n in accepted:
            if len(queue) < QUEUE_DEPTH:
                queue.append(n)
    return order + queue


def candidate_data(theta, frequency, corrected, sector, n):
    peak = np.sum(np.exp(1j * theta[n - 15:n + 1]) * np.conj(fm.SYNC_PHASORS))
    shift = int(np.round((np.angle(peak) - frequency[n]) / (np.pi / 4))) % fm.SECTORS
    header = slice(n + 1, n + 15)
    return {"theta": theta, "sync_end": n, "estimate": frequency[n], "header_theta": theta[header],
            "sector": sector[header], "corrected": corrected[header], "shift": shift}


def first_lock(order, theta, frequency, corrected, sector, rule):
    """Header fields of the first candidate in check order that passes, or None."""
    for n in order:
        if n + 14 >= theta.size:
            continue
        header = rule(candidate_data(theta, frequency, corrected, sector, n))
        if header is None:
            continue
        length, frame_type, sequence, good = fm.parse_header(fm.sector_bits(header))
        if good:
            return n, (length, frame_type, sequence)
    return None


# Scenario

def build_plan(seed, es_n0=None, offsets=None):
    """The acquisition scenario of the back-end test, with its own seed and optional fixed offsets."""
    fields = dict(mc.read_scenarios()[SCENARIO])
    if offsets is None:
        plan = mc.Plan(seed)
        if es_n0 is not None:
            fields["es_n0"] = str(es_n0)
        mc.scenario_acquisition(fields, plan)
        return plan, float(fields["es_n0"])
    es_n0 = float(fields["es_n0"]) if es_n0 is None else es_n0
    plan = mc.Plan(seed)
    lead, gap = mc.parse_range(fields["lead"]), mc.parse_range(fields["gap"])
    length, noise = mc.parse_range(fields["length"]), mc.parse_range(fields["noise_burst"])
    rng = plan.rng
    index = 0
    for channel in range(mc.NUM_CHANNELS):
        slot = int(rng.integers(lead[0], lead[1] + 1))
        for _ in range(int(fields["pairs"])):
            burst = plan.add_frame(channel, slot, int(rng.integers(length[0], length[1] + 1)), es_n0,
                                   offset_hz=offsets[index % len(offsets)])
            index += 1
            slot += burst["count"] + int(rng.integers(gap[0], gap[1] + 1))
            burst = plan.add_noise_burst(channel, slot, int(rng.integers(noise[0], noise[1] + 1)), es_n0)
            slot += burst["count"] + int(rng.integers(gap[0], gap[1] + 1))
    plan.tail = int(fields["tail"])
    return plan, es_n0


def run_seed(job):
    seed, es_n0, offsets, rules = job
    plan, es_n0 = build_plan(seed, es_n0, offsets)
    config = plan.config
    threshold = config["sync_threshold"]
    search_length = config["search_length"]
    samples = plan.render()
    rows = []
    for channel in range(mc.NUM_CHANNELS):
        value = (samples[:, channel, 0] + 1j * samples[:, channel, 1]) * 2.0 ** samples[:, channel, 2]
        mf = fm.matched_filter(value, 2.0 ** -14)
        fires = np.array(fm.burst_detect(mf, ramp_delta=config["ramp_delta"] / 256, noise_shift=config["noise_shift"],
                                         squelch_open=config["squelch_open"] / 256,
                                         squelch_close=config["squelch_close"] / 256,
                                         squelch_hang=config["squelch_hang"], start_index=fm.MF_COEF.size))
        bursts = sorted((b for b in plan.bursts if b["channel"] == channel), key=lambda b: b["slot"])
        previous_end = 0.0
        for burst in bursts:
            row = {"seed": seed, "channel": channel, "kind": burst["kind"], "offset": burst["offset_hz"],
                   "count": burst["count"]}
            rows.append(row)
            centre0 = burst["centre0"]
            # the latest start up to the first sync symbol, or inside a noise burst
            last = centre0 + fm.SPS * (fg.RAMP_SYMBOLS if burst["kind"] == "signal" else burst["count"])
            started = fires[(fires > previous_end) & (fires <= last)]
            previous_end = centre0 + fm.SPS * burst["count"]
            row["started"] = started.size > 0
            if not row["started"]:
                continue
            start = int(started[-1])
            end = min(mf.size, int(previous_end) + fm.SPS * TAIL_SYMBOLS)
            bases, mu, _ = fm.track(mf, start, end)
            symbols = fm.interpolate(mf, bases, mu)
            theta, frequency, corrected, sector = fm.detect(symbols)
            found = candidates(theta, threshold)
            order = queue_order(found, search_length)
            sent_index = np.round((bases + mu - centre0) / fm.SPS).astype(np.int64)
            row["candidates"] = sum(1 for n in found if n <= search_length)
            row["locks"] = {name: first_lock(order, theta, frequency, corrected, sector, RULES[name])
                            for name in rules}
            if burst["kind"] != "signal":
                continue
            row["header"] = (burst["length"], burst["frame_type"], burst["sequence"])
            true_end = np.flatnonzero(sent_index == fg.RAMP_SYMBOLS + len(fg.SYNC_WORD) - 1)
            row["true_end"] = int(true_end[0]) if true_end.size else None
            row["true_found"] = row["true_end"] in found
            if row["true_end"] is not None and row["true_end"] >= 16:
                n = row["true_end"]
                row["f_frame"] = {w: fm.frame_frequency(theta, n, frequency[n], w) * HZ_PER_RADIAN
                                  for w in (0.0, 0.25, 0.5, 1.0)}
                units = integer_frame_frequency(theta, n)
                row["f_frame_int"] = (((units + 32768) % 65536) - 32768) * fg.SYMBOL_RATE / 65536
                row["estimate"] = frequency[n] * HZ_PER_RADIAN
                sent = fg.header_bits(*row["header"])
                row["errors"] = {w: header_errors(theta, n, frequency[n], w, sent) for w in DIAGNOSED}
    return rows


# False locks of random candidates

def random_check(count, seed, chunk=250_000, verify=0):
    """Passes of the header check (CRC, then length) on random header phases.

    The phases are uniform, as the header of a false candidate on noise or data is,
    and the check is the float model's: singles, pairs and the triples of the four
    weakest eligible symbols, taken when exactly one pattern passes.
    """
    rng = np.random.default_rng(seed)
    power = 1 << np.arange(11, -1, -1)
    column = fm.HEADER_COLUMN
    zero_syndrome = fm.header_syndrome(np.zeros(40, dtype=np.int64))
    totals = dict.fromkeys(("sets", "empty", "single", "pair", "triple", "several", "crc", "passed", "verified",
                            "disagree"), 0)
    done = 0
    while done < count:
        size = min(chunk, count - done)
        done += size
        theta = rng.uniform(-np.pi, np.pi, (size, 14))
        sectors, up, distance = fm.header_decision(theta, 0.0)
        gray = fm.SECTOR_TO_GRAY[sectors]
        bits = np.stack([(gray >> 2) & 1, (gray >> 1) & 1, gray & 1], axis=2).reshape(size, 42)
        syndrome = np.full(size, zero_syndrome, dtype=np.int64)
        for b in range(40):
            syndrome ^= bits[:, b] * column[b]
        second = (sectors + np.where(up, 1, -1)) % 8
        flip = fm.SECTOR_TO_GRAY[sectors] ^ fm.SECTOR_TO_GRAY[second]
        x = 3 * np.arange(14) + 2 - np.log2(flip).astype(np.int64)
        eligible = x < 40
        col = np.where(eligible, column[np.minimum(x, 39)], -1)

        # count the passing patterns and keep the symbols of the last one
        hits = np.zeros(size, dtype=np.int64)
        chosen = np.zeros(size, dtype=np.int64)
        kind = np.zeros(size, dtype=np.int64)

        def tally(hit, mask, size_of):
            nonlocal hits
            hits += hit
            chosen[hit] = mask[hit] if np.ndim(mask) else mask
            kind[hit] = size_of

        for i in range(14):
            tally(eligible[:, i] & (col[:, i] == syndrome), 1 << i, 1)
        for i, j in itertools.combinations(range(14), 2):
            tally(eligible[:, i] & eligible[:, j] & ((col[:, i] ^ col[:, j]) == syndrome), (1 << i) | (1 << j), 2)
        weak_key = np.where(eligible, distance, np.inf) - 1e-12 * np.arange(14)
        weakest4 = np.argsort(weak_key, axis=1)[:, :4]
        rows = np.arange(size)
        for a, b, c in itertools.combinations(range(4), 3):
            i, j, k = weakest4[:, a], weakest4[:, b], weakest4[:, c]
            ok = eligible[rows, i] & eligible[rows, j] & eligible[rows, k]
            hit = ok & ((col[rows, i] ^ col[rows, j] ^ col[rows, k]) == syndrome)
            tally(hit, (1 << i) | (1 << j) | (1 << k), 3)

        empty = syndrome == 0
        unique = ~empty & (hits == 1)
        fixed = bits[:, :40].copy()
        for j in range(14):
            move = unique & ((chosen >> j) & 1 == 1)
            fixed[move, np.minimum(x[move, j], 39)] ^= 1
        length = fixed[:, :12] @ power
        accepted = empty | unique
        valid = accepted & (length >= 1) & (length <= fm.LENGTH_MAX)
        # the first sets and every accepted one again through the float model's own check, one at a time
        first = np.arange(min(max(verify - totals["sets"], 0), size))
        for row in np.union1d(first, np.flatnonzero(accepted)):
            header = fm.header_check(sectors[row], up[row], distance[row])
            model = header is not None and fm.parse_header(fm.sector_bits(header))[3]
            same = model == valid[row] and (not model or np.array_equal(fm.sector_bits(header)[:40], fixed[row]))
            totals["verified"] += 1
            totals["disagree"] += not same
        totals["sets"] += size
        totals["empty"] += int(empty.sum())
        for name, value in (("single", 1), ("pair", 2), ("triple", 3)):
            totals[name] += int((unique & (kind == value)).sum())
        totals["several"] += int((~empty & (hits > 1)).sum())
        totals["crc"] += int(accepted.sum())
        totals["passed"] += int(valid.sum())
    return totals


# Figures

def interval(successes, trials, confidence=0.95):
    """Clopper-Pearson interval."""
    alpha = 1 - confidence
    low = stats.beta.ppf(alpha / 2, successes, trials - successes + 1) if successes else 0.0
    high = stats.beta.ppf(1 - alpha / 2, successes + 1, trials - successes) if successes < trials else 1.0
    return low, high


def acquisition_table(rows, rules):
    signal = [r for r in rows if r["kind"] == "signal"]
    lines = [f"{'rule':28s} {'acquired':>10s} {'rate':>8s}  95 % interval     false header"]
    for name in rules:
        got = sum(1 for r in signal if r["started"] and r["locks"][name] and r["locks"][name][1] == r["header"])
        wrong = sum(1 for r in signal if r["started"] and r["locks"][name] and r["locks"][name][1] != r["header"])
        low, high = interval(got, len(signal))
        lines.append(f"{name:28s} {got:5d}/{len(signal):<5d} {100 * got / len(signal):7.2f} %  "
                     f"{100 * low:6.2f} to {100 * high:6.2f} %  {wrong}")
    return lines


def frequency_table(rows, label):
    signal = [r for r in rows if r["kind"] == "signal" and "f_frame" in r]
    lines = [f"{label}: {len(signal)} frames, error of the frequency at the true sync against the sent offset (Hz)"]
    lines.append(f"{'estimate':22s} {'mean':>7s} {'rms':>7s} {'99 %':>7s} {'99.9 %':>7s} {'worst':>7s}")

    def add(name, errors):
        errors = np.asarray(errors)
        magnitude = np.abs(errors)
        lines.append(f"{name:22s} {errors.mean():7.1f} {np.sqrt(np.mean(errors ** 2)):7.1f} "
                     f"{np.quantile(magnitude, 0.99):7.1f} {np.quantile(magnitude, 0.999):7.1f} {magnitude.max():7.1f}")

    for w in (0.0, 0.25, 0.5, 1.0):
        add(f"f_frame weight {w:g}", [r["f_frame"][w] - r["offset"] for r in signal])
    add("f_frame integer", [r["f_frame_int"] - r["offset"] for r in signal])
    add("estimate f, wrapped", [(r["estimate"] - r["offset"] + 656.25) % 1312.5 - 656.25 for r in signal])
    for offset in sorted(set(r["offset"] for r in signal)) if len(set(r["offset"] for r in signal)) <= 8 else []:
        errors = np.array([r["f_frame_int"] - r["offset"] for r in signal if r["offset"] == offset])
        lines.append(f"  integer f_frame at {offset:+5.0f} Hz: {errors.size} frames, mean {errors.mean():6.1f}, "
                     f"rms {np.sqrt(np.mean(errors ** 2)):5.1f}, 99.9 % {np.quantile(np.abs(errors), 0.999):6.1f}, "
                     f"worst {np.abs(errors).max():6.1f}")
    errors = np.abs([r["f_frame_int"] - r["offset"] for r in signal])
    lines.append("  integer f_frame within: " + ", ".join(f"{limit} Hz {np.mean(errors <= limit):.4%}"
                                                       for limit in (10, 15, 20, 30, 50, 75, 100)))
    return lines


def error_table(rows):
    signal = [r for r in rows if r["kind"] == "signal" and "errors" in r]
    lines = ["wrong header symbols at the true sync (count: frames, of which every wrong symbol has the right second choice)"]
    for w in DIAGNOSED:
        histogram = {}
        for r in signal:
            wrong, repaired = r["errors"][w]
            total, fixable = histogram.get(min(wrong, 4), (0, 0))
            histogram[min(wrong, 4)] = (total + 1, fixable + (repaired == wrong))
        lines.append(f"  weight {w:g}: " + ", ".join(f"{k if k < 4 else '4+'}: {t} ({f})"
                                                    for k, (t, f) in sorted(histogram.items())))
    return lines


def noise_table(rows, rules):
    noise = [r for r in rows if r["kind"] == "noise"]
    started = [r for r in noise if r["started"]]
    counts = np.array([r["candidates"] for r in started])
    lines = [f"noise bursts {len(noise)}, started {len(started)}, candidates per started search: mean "
             f"{counts.mean():.3f}, sd {counts.std():.3f}, max {counts.max()}"]
    for name in rules:
        locks = sum(1 for r in started if r["locks"][name])
        low, high = interval(locks, max(len(started), 1))
        lines.append(f"  {name:28s} false locks {locks} ({locks / max(counts.sum(), 1):.2e} per candidate, "
                     f"per search 95 % interval {low:.2e} to {high:.2e})")
    return lines


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seeds", type=int, default=8, help="scenarios of 512 frames, the test's own seed first")
    parser.add_argument("--extra-seed", type=int, default=EXTRA_SEED,
                        help="seeds after the test's own are this plus 1, 2, ...")
    parser.add_argument("--no-test-seed", action="store_true", help="leave out the test's own seed")
    parser.add_argument("--jobs", type=int, default=3)
    parser.add_argument("--es-n0", type=float, help="instead of the scenario's 15 dB")
    parser.add_argument("--offsets", help="fixed offsets in Hz, comma separated, in turn")
    parser.add_argument("--rules", default=",".join(RULES))
    parser.add_argument("--random-sets", type=int, default=0, help="random header phase sets for the false-lock rate")
    parser.add_argument("--verify", type=int, default=20000,
                        help="random sets put through the float model's check one at a time, besides every accepted one")
    parser.add_argument("--output", type=pathlib.Path)
    args = parser.parse_args()

    rules = args.rules.split(",")
    offsets = [float(v) for v in args.offsets.split(",")] if args.offsets else None
    base = int(mc.read_scenarios()[SCENARIO]["seed"])
    seeds = [base] + [args.extra_seed + k for k in range(1, args.seeds)]
    if args.no_test_seed:
        seeds = [args.extra_seed + k for k in range(1, args.seeds + 1)]
    lines = []
    rows = []
    if args.seeds:
        lines.append(f"acquisition scenario, seeds {', '.join(map(str, seeds[:2]))} to {seeds[-1]}"
                     f"{', Es/N0 %g dB' % args.es_n0 if args.es_n0 is not None else ''}"
                     f"{', offsets ' + args.offsets + ' Hz' if offsets else ''}")
        with concurrent.futures.ProcessPoolExecutor(max_workers=args.jobs) as pool:
            for part in pool.map(run_seed, [(seed, args.es_n0, offsets, rules) for seed in seeds]):
                rows += part
        signal = [r for r in rows if r["kind"] == "signal"]
        lines.append(f"frames {len(signal)}, started {sum(r['started'] for r in signal)}, true sync a candidate "
                     f"{sum(1 for r in signal if r['started'] and r['true_found'])}")
        lines += acquisition_table(rows, rules)
        lines += error_table(rows)
        lines += noise_table(rows, rules)
        lines += frequency_table(rows, "frame frequency")
    if args.random_sets:
        totals = random_check(args.random_sets, FALSE_SEED, verify=args.verify)
        low, high = interval(totals["passed"], totals["sets"])
        lines.append(f"random candidates {totals['sets']}: CRC passes {totals['crc']} (empty {totals['empty']}, "
                     f"single {totals['single']}, pair {totals['pair']}, triple {totals['triple']}), "
                     f"refused as ambiguous {totals['several']}, "
                     f"passed with a valid length {totals['passed']} = {totals['passed'] / totals['sets']:.3e} "
                     f"(95 % interval {low:.3e} to {high:.3e}); of {totals['verified']} sets also checked one at a "
                     f"time by the float model (every accepted one among them), {totals['disagree']} disagree")
    text = "\n".join(lines)
    print(text)
    if args.output:
        args.output.parent.mkdir(parents=True, exist_ok=True)
        args.output.write_text(text + "\n")
    return 0


if __name__ == "__main__":
    sys.exit(main())
