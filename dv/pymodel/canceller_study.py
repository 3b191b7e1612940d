#!/usr/bin/env python3
"""Float study of the adjacent-channel interference canceller (Verification document, section
Canceller float study)."""

import argparse
import collections
import concurrent.futures
import functools
import json
import math
import os
import pathlib
import sys
import time
from dataclasses import asdict, replace

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

import canceller as cn  # noqa: E402
import find_ser_point as fsp  # noqa: E402
import float_model as fm  # noqa: E402
import framegen as fg  # noqa: E402
import lrx_tables  # noqa: E402

ROOT = pathlib.Path(__file__).resolve().parents[2]

# Levels as in the back-end cases, 2 octaves lower so that a source up to 50 dB above the victim
# stays inside the channel filter's range: the victim's noise sits at 2**18 in matched-filter
# output units, its short-term power at about 17.2 log2 units, and the squelch opens 3.5 above
# that and closes 2 below the open level.
NOISE_LOG2 = 18.0
MF_POWER_GAIN = float(np.sum((np.array(lrx_tables.MF_COEF, dtype=float) / 2 ** 14) ** 2))
NOISE_VARIANCE = 2 ** NOISE_LOG2 / MF_POWER_GAIN
SQUELCH_OPEN = NOISE_LOG2 - 0.8 + 3.5
SQUELCH_CLOSE = SQUELCH_OPEN - 2.0
RAMP_DELTA = fsp.RAMP_DELTA / 256

SOURCE_BYTES = 2000
SOURCE_LEAD = fsp.LEAD_SYMBOLS          # noise symbols before the source's ramp
SOURCE_OFFSET_HZ = 500.0                # the source's offset is uniform in +-500 Hz
ESTABLISHED = 26                        # symbols from the source's ramp to the canceller's start
SETTLE = 1000                           # symbols from the canceller's start to the victim's ramp
TAIL = 20


def read_point(name):
    values = {}
    for line in (ROOT / "dv/tests/cases" / name).read_text().splitlines():
        line = line.split("#", 1)[0].strip()
        if line:
            key, value = line.split(None, 1)
            values[key] = value
    return float(values["es_n0_db"]), float(values["ser"])


def amplitude(es_n0_db):
    """Boundary LSB per unit symbol amplitude of the victim for Es/N0 against the noise."""
    return math.sqrt(NOISE_VARIANCE * 10 ** (es_n0_db / 10) / fg.BACKEND_SPS)


def increments(side):
    return fg.nco_increment(side * fg.CHANNEL_RASTER), fg.nco_increment(0.0)


def dinc(side):
    source, victim = increments(side)
    difference = (source - victim) % 2 ** 32
    return difference - 2 ** 32 if difference >= 2 ** 31 else difference


class Scene:
    """One trial's bursts: the victim burst of find_ser_point's burst `index` and a 2,000-byte source
    burst that starts first and lasts through it."""

    def __init__(self, seed, index, antennas, settle=SETTLE, victim=True):
        rng = np.random.default_rng([seed, index])
        frame, delay, offset = fsp.random_burst(rng, index)
        phases = tuple(rng.uniform(0.0, 2 * np.pi, antennas))
        extra = np.random.default_rng([seed, index, 1])
        source_frame = fg.Frame(SOURCE_BYTES, int(extra.integers(0, 16)), index % 256,
                                payload_seed=int(extra.integers(0, 2 ** 31)), first_phase=int(extra.integers(0, 8)))
        self.source_start = SOURCE_LEAD + extra.uniform(0.0, 1.0)
        self.source = fg.Placed(source_frame, self.source_start, extra.uniform(-SOURCE_OFFSET_HZ, SOURCE_OFFSET_HZ),
                                tuple(extra.uniform(0.0, 2 * np.pi, antennas)))
        self.victim_start = SOURCE_LEAD + ESTABLISHED + settle + delay
        self.frame = frame
        self.victim = fg.Placed(frame, self.victim_start, offset, phases) if victim else None
        # the delay of find_ser_point's symbol map: peaks at (k + 8 + delay + LEAD) * 4 at the boundary
        self.delay = self.victim_start + fg.boundary_symbol_delay() - fsp.LEAD_SYMBOLS
        symbols = frame.phases.size if victim else 2000
        self.periods = int(4 * (self.victim_start + symbols + fg.RRC_SPAN + TAIL))
        self.noise_seed = [seed, index, 2]
        self.antennas = antennas

    def streams(self, level_db, side, es_n0_db, source=True):
        placed = replace(self.source, level_db=level_db) if source else None
        return fg.adjacent_streams(self.periods, self.victim, placed, side, es_n0_db, amplitude(es_n0_db),
                                   np.random.default_rng(self.noise_seed), self.antennas)

    def ramp_window(self):
        """Matched filter samples of the victim's ramp (the burst starts that belong to its frame)."""
        first = 4 * (self.delay + fsp.LEAD_SYMBOLS + fg.RRC_SPAN / 2) + 16
        return int(first) - 8, int(fsp.first_sync(self.delay))

    def frame_end(self):
        return int(4 * (self.delay + fsp.LEAD_SYMBOLS + fg.RRC_SPAN / 2 + self.frame.phases.size) + 16)


def lanes_of(values, antennas):
    lanes = [fm.matched_filter(values[a], cn.MF_GAIN) for a in range(antennas)]
    enables = (fm.MF_COEF.size, fm.MF_COEF.size if antennas > 1 else None)
    if antennas == 1:
        lanes.append(np.zeros_like(lanes[0]))
    return lanes, enables


def source_tokens(settings, streams, antennas):
    """The source's tokens from the float receiver: its burst starts, timing and symbols."""
    values = [fg.denormalize(*streams["source_norm"][a]) for a in range(antennas)]
    lanes, enables = lanes_of(values, antennas)
    trace = {}
    fires = fm.burst_detect_diversity(lanes, enables, ramp_delta=RAMP_DELTA, squelch_open=SQUELCH_OPEN,
                                      squelch_close=SQUELCH_CLOSE, trace=trace)
    first = min(e for e in enables if e is not None)
    squelch = np.concatenate([np.zeros(first, dtype=bool), trace["squelch"]])
    exponents = [cn.lane_exponents(streams["source_norm"][a][2]) for a in range(antennas)]
    tokens = []
    end_all = lanes[0].size
    for i, (fire, weights) in enumerate(fires):
        end = fires[i + 1][0] + 1 if i + 1 < len(fires) else end_all
        if end - 1 <= fire + fm.ACQUIRE_SAMPLES:
            continue      # abandoned acquisition
        line = fm.combined_timing_line(lanes, weights, end)
        bases, mu, _ = fm.track_line(line, fire, end)
        sym_lanes = [cn.symbol_lanes(fm.interpolate(lanes[a], bases, mu), bases, exponents[a])
                     for a in range(antennas)]
        tokens += cn.burst_tokens(settings, fire, bases, sym_lanes, squelch)
    return tokens, [f for f, _ in fires]


def receive_errors(scene, values, antennas):
    """Errors, symbols and slip flag of the victim's frame from boundary values, or None if missed."""
    lanes, enables = lanes_of(values, antennas)
    fires = fm.burst_detect_diversity(lanes, enables, ramp_delta=RAMP_DELTA, squelch_open=SQUELCH_OPEN,
                                      squelch_close=SQUELCH_CLOSE)
    fires = [(n, w) for n, w in fires if n <= fsp.first_sync(scene.delay)]
    if not fires:
        return None
    n, weights = fires[-1]
    return fsp.symbol_errors(scene.frame, scene.delay, fm.receive_diversity(lanes, n, weights))


def cancelled(settings, scene, streams, side, antennas, record=None):
    """The victim's boundary after the canceller, in the float receiver's loop."""
    tokens, source_fires = source_tokens(settings, streams, antennas)
    enables = (fm.MF_COEF.size,) + ((fm.MF_COEF.size,) if antennas > 1 else ())
    watch = cn.VictimWatch(antennas, enables, RAMP_DELTA, SQUELCH_OPEN, SQUELCH_CLOSE,
                           own_burst=scene.ramp_window(), frame_end=scene.frame_end())
    out, leak, slow = cn.cancel_in_receiver(settings, streams["victim_norm"], tokens, dinc(side), watch,
                                            antennas, record=record)
    if record is not None:
        record.update(tokens=tokens, source_fires=source_fires, watch_fires=watch.fires, slow=slow, leak=leak)
    return out


# One trial and its figures

def trial(job):
    """One scene under every condition of `job`, returning a dict of results.

    job: seed, index, antennas, level, side, es_n0, settle, conditions (a list of
    ("none" | "plain" | "cancel", settings dict or None)), victim (bool), profile (bool).
    """
    scene = Scene(job["seed"], job["index"], job["antennas"], job["settle"], job.get("victim", True))
    antennas = job["antennas"]
    result = {"index": job["index"]}
    streams = None
    for name, settings in job["conditions"]:
        if name == "none":
            quiet = scene.streams(job["level"], job["side"], job["es_n0"], source=False)
            values = [fg.denormalize(*quiet["victim_norm"][a]) for a in range(antennas)]
            result[name] = receive_errors(scene, values, antennas)
            continue
        if streams is None:
            streams = scene.streams(job["level"], job["side"], job["es_n0"])
        if name == "plain":
            values = [fg.denormalize(*streams["victim_norm"][a]) for a in range(antennas)]
            result[name] = receive_errors(scene, values, antennas) if scene.victim is not None else None
            continue
        cfg = cn.Settings(**settings)
        record = {}
        out = cancelled(cfg, scene, streams, job["side"], antennas, record)
        key = job.get("label", name)
        result[key] = receive_errors(scene, out, antennas) if scene.victim is not None else None
        noise = float(np.mean(np.abs(streams["noise"]) ** 2))
        residual = np.abs(streams["leakage"] - record["leak"]) ** 2 / noise
        start = min((t.ready for t in record["tokens"] if t.burst_start), default=0) + 1 - cfg.delay
        start = max(start, 0)
        info = {"start": int(start), "norm_log2": float(np.log2(np.mean(record["norm"]))) if len(record["norm"]) else None,
                "tap_peak": float(np.max(np.maximum(np.abs(record["taps"].real), np.abs(record["taps"].imag)))),
                "tap_limit": cfg.tap_limit, "source_fires": record["source_fires"],
                "victim_fires": record["watch_fires"]}
        leak_power = np.mean(np.abs(streams["leakage"]) ** 2, axis=0) / noise
        if job.get("profile"):
            info["profile"] = residual.mean(axis=0)[start:].tolist()
            info["leak_profile"] = leak_power[start:].tolist()
            info["slow_profile"] = record["slow"][start:].astype(int).tolist()
        if scene.victim is not None:
            ramp = int(4 * (scene.delay + fsp.LEAD_SYMBOLS + fg.RRC_SPAN / 2)) + 16 - 16
            first = slice(ramp, ramp + 4 * 64)
            info["ramp"] = ramp
            info["burst_first64"] = float(residual.mean(axis=0)[first].mean())
            info["burst_all"] = float(residual.mean(axis=0)[ramp:scene.frame_end() - 16].mean())
            info["before"] = float(residual.mean(axis=0)[max(ramp - 4 * 64, 0):ramp].mean())
            info["leak_burst"] = float(leak_power[ramp:scene.frame_end() - 16].mean())
            info["slow_at_ramp"] = bool(record["slow"][ramp:ramp + 32].all())
        result[key + "_info"] = info
    return result


# The study

SEED = 7919
# The two-antenna L1 and the float reference of the two-antenna accuracy run on their own bursts
DIVERSITY_SEED = 7927
SIDES = (1, -1)
RAW = []


def design_settings(name):
    """The settings of a named design: the specification's and the study's."""
    spec = cn.Settings.from_design()
    if name == "spec":
        return replace(spec, fast=5, slow=10, rule="squelch")
    if name == "fast4":
        return replace(spec, fast=4, slow=10, rule="squelch")
    if name in ("acquire", "study"):
        return replace(spec, fast=4, slow=10, rule="acquire")
    raise ValueError(name)


class Pool:
    def __init__(self, jobs):
        self.pool = concurrent.futures.ProcessPoolExecutor(max_workers=jobs)

    def run(self, jobs):
        return list(self.pool.map(trial, jobs))


def jobs_for(bursts, antennas, level, side, es_n0, conditions, settle=None, seed=SEED, **extra):
    settle = SETTLE if settle is None else settle
    return [dict(seed=seed, index=i, antennas=antennas, level=level, side=side, es_n0=es_n0, settle=settle,
                 conditions=conditions, **extra) for i in range(bursts)]


def total(results, key):
    """Errors and symbols of the bursts of one condition that were found and did not slip."""
    mine = [r for r in results if key in r]
    found = [r[key] for r in mine if r[key] is not None]
    clean = [f for f in found if not f[2]]
    errors = sum(f[0] for f in clean)
    symbols = sum(f[1] for f in clean)
    RAW.append({"key": key, "trials": [{k: v for k, v in r.items() if not k.endswith("_info")} for r in mine]})
    return {"errors": errors, "symbols": symbols, "ser": errors / symbols if symbols else math.nan,
            "missed": len(mine) - len(found), "slipped": len(found) - len(clean), "bursts": len(mine)}


def ser_text(point):
    lost = ""
    if point["missed"] or point["slipped"]:
        lost = f" ({point['missed']} m, {point['slipped']} s)"
    return f"{point['ser']:.2e}{lost}"


def find_l1(pool, antennas, side, es_n0, bursts, low=34.0, high=46.0, steps=6, seed=SEED):
    """Source level at which the victim's SER without cancellation is 1e-1, by bisection on log SER."""
    history = []
    for _ in range(steps):
        middle = (low + high) / 2
        point = total(pool.run(jobs_for(bursts, antennas, middle, side, es_n0, [("plain", None)], seed=seed)),
                      "plain")
        history.append((middle, point["ser"]))
        print(f"  L1 search, {antennas} antenna(s), side {side:+d}: {middle:.2f} dB, SER {point['ser']:.3e}"
              f" over {point['symbols']} symbols ({point['missed']} missed, {point['slipped']} slipped)", flush=True)
        if point["ser"] > 0.1:
            high = middle
        else:
            low = middle
    # interpolate log SER between the two nearest points around 1e-1
    below = max((h for h in history if h[1] <= 0.1), default=None, key=lambda h: h[0])
    above = min((h for h in history if h[1] > 0.1), default=None, key=lambda h: h[0])
    if below and above and above[0] != below[0]:
        f = (math.log10(0.1) - math.log10(below[1])) / (math.log10(above[1]) - math.log10(below[1]))
        return round(below[0] + f * (above[0] - below[0]), 1), history
    return round((low + high) / 2, 1), history


def convergence(profiles, leak, window=16, smooth=64, floor_from=1200, floor_to=1800):
    """Mean residual profile in windows of `window` symbols and the symbols until its running mean
    over `smooth` symbols first comes within 1 dB of the floor (the mean over symbols floor_from
    .. floor_to). The running mean keeps the scatter of a short window from deciding."""
    size = min(len(p) for p in profiles)
    mean = np.mean([p[:size] for p in profiles], axis=0)
    per = window * 4
    blocks = mean[:size // per * per].reshape(-1, per).mean(axis=1)
    floor = mean[floor_from * 4:floor_to * 4].mean()
    span = smooth // window
    running = np.convolve(blocks, np.ones(span) / span, mode="valid")
    within = np.flatnonzero(running[:floor_to // window] <= floor * 10 ** 0.1)
    settled = int((within[0] + span) * window) if within.size else -1
    return {"floor_db": float(10 * np.log10(floor)), "symbols": settled,
            "profile_db": [float(10 * np.log10(b)) for b in blocks[:floor_to // window]],
            "leak_db": float(10 * np.log10(np.mean([np.mean(l[:size]) for l in leak])))}


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--bursts", type=int, default=8, help="victim bursts per sweep point (2,776 symbols each)")
    parser.add_argument("--check-bursts", type=int, default=10, help="victim bursts of the check at L1")
    parser.add_argument("--levels", type=float, nargs="+", default=[32.0, 36.0, 40.0, 44.0, 48.0])
    parser.add_argument("--diversity-bursts", type=int, default=32,
                        help="victim bursts per step of the two-antenna L1 search")
    parser.add_argument("--diversity-check-bursts", type=int, default=24,
                        help="victim bursts a side of the two-antenna check at L1")
    parser.add_argument("--smoke", action="store_true", help="a short run for CI: two bursts at one level")
    parser.add_argument("--output", type=pathlib.Path, default=ROOT / "build/float_canceller/results.json")
    parser.add_argument("--designs", nargs="+", default=["spec", "fast4", "acquire"],
                        choices=["spec", "fast4", "acquire"])
    parser.add_argument("--parts", nargs="+", default=["emission", "l1", "check", "sweep", "steps", "convergence",
                                                       "rise", "diversity"])
    args = parser.parse_args()
    started = time.monotonic()
    es_one, ser_one = read_point("ser_point.txt")
    es_two, ser_two = read_point("ser_point_diversity.txt")
    # the specification's step rule with its reset values and with the study's FAST, and redesign 1
    designs = {name: asdict(design_settings(name)) for name in args.designs}
    study = designs.get("acquire", asdict(design_settings("acquire")))
    spec = designs.get("spec", asdict(design_settings("spec")))
    results = {"settings": designs, "seed": SEED, "settle": SETTLE,
               "es_n0": {"one": es_one, "two": es_two}}
    pool = Pool(args.jobs)
    status = 0

    if args.smoke:
        level = 42.0
        smoke = asdict(design_settings("acquire"))
        res = pool.run(jobs_for(2, 1, level, 1, es_one, [("none", None), ("plain", None), ("cancel", smoke)]))
        none, plain, canc = (total(res, k) for k in ("none", "plain", "cancel"))
        burst = 10 * np.log10(np.mean([r["cancel_info"]["burst_all"] for r in res]))
        print(f"smoke at {level} dB: no source {ser_text(none)}, without cancellation {ser_text(plain)}, "
              f"with {ser_text(canc)} over {canc['symbols']} symbols, residual {burst:.1f} dB against the noise")
        ok = canc["ser"] <= 1.5 * none["ser"] + 2e-3 and plain["ser"] > 3 * canc["ser"] and burst < -10
        print(f"took {time.monotonic() - started:.0f} s")
        print("PASS" if ok else "FAIL")
        return 0 if ok else 1

    if "emission" in args.parts:
        results["emission_dbc"] = {side: fg.adjacent_emission_dbc(side=side) for side in SIDES}
        print(f"emission of the source pulse (RRC cut to {fg.SOURCE_SPAN} symbols): "
              + ", ".join(f"{s:+d}: {v:.2f} dBc" for s, v in results["emission_dbc"].items()), flush=True)

    l1 = {}
    if "l1" in args.parts:
        for side in SIDES:
            l1[side], history = find_l1(pool, 1, side, es_one, 2 * args.bursts)
            results.setdefault("l1_search", {})[side] = history
            print(f"L1 side {side:+d}: {l1[side]:.1f} dB", flush=True)
        results["l1"] = l1

    def check(antennas, es_n0, levels, bursts, designs, last, seed=SEED):
        """The victim's SER at L1 with no source, without cancellation and with each design, on the same
        bursts and noise. The last design must stay within 1.5 x of no source over 2 x 10^4 symbols."""
        table, met_all = {}, True
        for side in SIDES:
            level = levels.get(side, 40.5)
            jobs = jobs_for(bursts, antennas, level, side, es_n0, [("none", None), ("plain", None)], seed=seed)
            for name, design in designs.items():
                jobs += jobs_for(bursts, antennas, level, side, es_n0, [("cancel", design)], seed=seed, label=name)
            res = pool.run(jobs)
            points = {k: total(res, k) for k in ["none", "plain"] + list(designs)}
            text = []
            for name in designs:
                points[name + "_ratio"] = points[name]["ser"] / points["none"]["ser"]
                points[name + "_residual_db"] = float(10 * np.log10(np.mean(
                    [r[name + "_info"]["burst_all"] for r in res if name + "_info" in r])))
                met = points[name + "_ratio"] <= 1.5 and points[name]["symbols"] >= 20000
                points[name + "_met"] = met
                if name == last:
                    met_all &= met
                text.append(f"{name} {ser_text(points[name])} ({points[name + '_ratio']:.2f} x, "
                            f"{points[name]['symbols']} symbols, {'met' if met else 'NOT met'})")
            table[side] = points
            print(f"check at L1 = {level:.1f} dB, {antennas} antenna(s), side {side:+d}: no source "
                  f"{ser_text(points['none'])}, without {ser_text(points['plain'])}, " + ", ".join(text), flush=True)
        return table, met_all

    if "check" in args.parts:
        results["check"], met = check(1, es_one, l1, args.check_bursts, designs, args.designs[-1])
        status |= 0 if met else 1

    # Two antennas, on bursts of their own: L1 found as for one antenna, and the adopted design at it
    l1_two = {}
    if "l1_two" in args.parts:
        for side in SIDES:
            l1_two[side], history = find_l1(pool, 2, side, es_two, args.diversity_bursts, low=38.0, high=50.0,
                                            steps=7, seed=DIVERSITY_SEED)
            results.setdefault("l1_two_search", {})[side] = history
            print(f"L1 with two antennas, side {side:+d}: {l1_two[side]:.1f} dB", flush=True)
        results["l1_two"] = l1_two

    if "check_two" in args.parts:
        if not l1_two:
            print("FAIL: check_two needs the part l1_two in the same run")
            return 1
        adopted = {"acquire": study}
        results["check_two"], met = check(2, es_two, l1_two, args.diversity_check_bursts, adopted, "acquire",
                                          seed=DIVERSITY_SEED)
        status |= 0 if met else 1

    def sweep(antennas, es_n0, designs):
        table = {}
        for side in SIDES:
            for level in args.levels:
                conditions = [("plain", None)] + [("cancel", design) for design in designs.values()]
                jobs = []
                for name, design in designs.items():
                    jobs += jobs_for(args.bursts, antennas, level, side, es_n0, [("cancel", design)], label=name)
                jobs += jobs_for(args.bursts, antennas, level, side, es_n0, [("plain", None)])
                res = pool.run(jobs)
                row = {"plain": total(res, "plain")}
                for name in designs:
                    row[name] = total(res, name)
                    row[name + "_residual_db"] = float(10 * np.log10(np.mean(
                        [r[name + "_info"]["burst_all"] for r in res if name + "_info" in r])))
                table[f"{side:+d} {level:g}"] = row
                print(f"  {antennas} antenna(s), side {side:+d}, {level:g} dB: without {ser_text(row['plain'])}, "
                      + ", ".join(f"{name} {ser_text(row[name])} (residual {row[name + '_residual_db']:.1f} dB)"
                                  for name in designs) + f", {row['plain']['symbols']} symbols", flush=True)
        none = total(pool.run(jobs_for(args.bursts, antennas, args.levels[0], 1, es_n0, [("none", None)])), "none")
        table["none"] = none
        print(f"  {antennas} antenna(s), no source: {ser_text(none)}, {none['symbols']} symbols", flush=True)
        return table

    if "sweep" in args.parts:
        print("sweep, one antenna", flush=True)
        results["sweep"] = sweep(1, es_one, designs)

    if "diversity" in args.parts:
        print("sweep, two antennas", flush=True)
        results["sweep_diversity"] = sweep(2, es_two, {name: designs[name] for name in designs if name != "spec"})

    if "steps" in args.parts:
        results["steps"] = {}
        level = l1.get(1, 40.5)
        for fast in (3, 4, 5):
            for slow in (8, 10, 12):
                design = dict(study, fast=fast, slow=slow)
                res = pool.run(jobs_for(args.bursts, 1, level, 1, es_one, [("cancel", design)]))
                point = total(res, "cancel")
                point["residual_db"] = float(10 * np.log10(np.mean([r["cancel_info"]["burst_all"] for r in res])))
                point["before_db"] = float(10 * np.log10(np.mean([r["cancel_info"]["before"] for r in res])))
                results["steps"][f"{fast} {slow}"] = point
                print(f"  steps FAST {fast}, SLOW {slow} at {level:.1f} dB: {ser_text(point)}, residual before the "
                      f"burst {point['before_db']:.1f} dB, in it {point['residual_db']:.1f} dB", flush=True)

    if "convergence" in args.parts:
        results["convergence"] = {}
        base = l1.get(1, 40.5)
        for level in (base, base + 8):
            for name, design in (("study", study), ("study FAST 3", dict(study, fast=3)),
                                 ("study FAST 5", dict(study, fast=5)), ("spec", spec)):
                for side in SIDES:
                    res = pool.run(jobs_for(args.bursts, 1, level, side, es_one, [("cancel", design)], settle=1800,
                                            victim=False, profile=True))
                    conv = convergence([r["cancel_info"]["profile"] for r in res],
                                       [r["cancel_info"]["leak_profile"] for r in res])
                    results["convergence"][f"{name} {level:.1f} {side:+d}"] = conv
                    print(f"  convergence, {name}, {level:.1f} dB, side {side:+d}: {conv['symbols']} symbols to "
                          f"within 1 dB of the floor {conv['floor_db']:.1f} dB (leakage {conv['leak_db']:.1f} dB, "
                          f"against the noise, {len(res)} runs)", flush=True)

    if "rise" in args.parts:
        results["rise"] = {}
        base = l1.get(1, 40.5)
        for antennas, es_n0 in ((1, es_one), (2, es_two)):
            for level in (base, base + 8):
                for name, design in (("with", study), ("without", dict(study, rise=False))):
                    res = []
                    for side in SIDES:
                        res += pool.run(jobs_for(args.bursts // 2, antennas, level, side, es_n0, [("cancel", design)]))
                    point = total(res, "cancel")
                    info = [r["cancel_info"] for r in res]
                    point["first64_db"] = float(10 * np.log10(np.mean([i["burst_first64"] for i in info])))
                    point["burst_db"] = float(10 * np.log10(np.mean([i["burst_all"] for i in info])))
                    point["before_db"] = float(10 * np.log10(np.mean([i["before"] for i in info])))
                    point["covered"] = sum(i["slow_at_ramp"] for i in info)
                    point["bursts"] = len(info)
                    results["rise"][f"{antennas} {level:.1f} {name}"] = point
                    print(f"  rise detector {name}, {antennas} antenna(s), {level:.1f} dB: first 64 symbols "
                          f"{point['first64_db']:.1f} dB, whole burst {point['burst_db']:.1f} dB (before "
                          f"{point['before_db']:.1f} dB), SER {ser_text(point)} over {point['symbols']} symbols, "
                          f"slow step at the ramp in {point['covered']} of {point['bursts']} bursts", flush=True)

    results["raw"] = RAW
    results["seconds"] = time.monotonic() - started
    args.output.parent.mkdir(parents=True, exist_ok=True)
    args.output.write_text(json.dumps(results, indent=1, default=str))
    print(f"wrote {args.output}, study took {results['seconds']:.0f} s")
    print("PASS" if status == 0 else "FAIL")
    return status


if __name__ == "__main__":
    sys.exit(main())
