#!/usr/bin/env python3
"""Self-test of the bit-true model against the floating-point model and the frame generator."""

import argparse
import itertools
import pathlib
import re
import subprocess
import sys
import time

import numpy as np
import reedsolo

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

import float_model as fm  # noqa: E402
import framegen as fg  # noqa: E402

SEED = 2718
MF_LATENCY = 41
SAMPLE_SPACING = 40
TIMING_TOLERANCE = 8          # LSB, the timing unit's own test tolerance against atan2 of the exact sums
DIFF_PHASE_TOLERANCE = 2      # LSB, CORDIC and the 18-bit scaling
FREQUENCY_TOLERANCE = 40      # LSB, rotor error +-64 per term, 6.5 rms over 32 dithered terms, six times that
TRUE_FREQUENCY_TOLERANCE = 40  # LSB (6 Hz), mean estimate inside the frame against the sent offset at 30 dB
LOCK_FREQUENCY_TOLERANCE = 400  # LSB (64 Hz), estimate at lock: its window starts at the pre-trigger noise
TRUE_TIMING_TOLERANCE = 0.06  # symbols from the sent timing phase at 30 dB
FRONTEND_NOISE_MARGIN = 1.1   # error power against the mantissa rounding the block exponent implies
MF_NOISE_MARGIN = 1.1         # error power against the output rounding
SPEED_LIMIT_S = 20.0
SER_RUNS = 4                  # 16 bursts of 1000 bytes each
SER_AGREEMENT = 0.25          # about 3% statistical per figure, the rest for the fixed-point loss
# log2 units times 256: 0.086 of the piecewise-linear log and up to 1/16 of truncation in the average
POWER_TOLERANCE = 0.15 * 256

# Levels at the boundary: the noise stays below SQUELCH_CLOSE and the burst opens the squelch.
# The lead of noise covers the burst detector's warm-up of 128 samples three times over.
LEAD_SYMBOLS = 100

failures = []


def check(condition, message):
    if not condition:
        failures.append(message)
        print(f"  not met: {message}")
    return condition


def wrap16(value):
    return ((np.asarray(value, dtype=np.int64) + 32768) % 65536) - 32768


class Model:
    """The command-line model, with text inputs and outputs in a work folder."""

    def __init__(self, binary, work):
        self.binary = str(binary)
        self.work = pathlib.Path(work)
        self.work.mkdir(parents=True, exist_ok=True)

    def run(self, command, name, options, outputs):
        paths = {key: self.work / f"{name}.{key}.txt" for key in outputs}
        args = [self.binary, command] + [str(o) for o in options]
        for key, path in paths.items():
            args += [f"--out-{key}", str(path)]
        start = time.monotonic()
        subprocess.run(args, check=True)
        elapsed = time.monotonic() - start
        return {key: path.read_text().splitlines() for key, path in paths.items()}, elapsed


def block_quantize(values, limit=2047, block=16):
    """Mantissas and exponents as the front end delivers them: one exponent per 16 periods."""
    values = np.asarray(values, dtype=complex)
    mant = np.zeros((values.size, 2), dtype=np.int64)
    exps = np.zeros(values.size, dtype=np.int64)
    if values.size == 0:
        return mant, exps
    # The smallest exponent whose block fits, else 7
    starts = np.arange(0, values.size, block)
    chosen = np.full(starts.size, 7)
    rounded = []
    for e in range(8):
        m = np.stack([np.round(values.real / 2 ** e), np.round(values.imag / 2 ** e)], axis=1)
        rounded.append(m)
        fits = np.maximum.reduceat(np.abs(m).max(axis=1), starts) <= limit
        chosen = np.where((chosen == 7) & fits, np.minimum(chosen, e), chosen)
    exps[:] = np.repeat(chosen, np.diff(np.append(starts, values.size)))
    for e in range(8):
        rows = exps == e
        mant[rows] = np.clip(rounded[e][rows], -limit - 1, limit)
    return mant, exps


def write_boundary(path, streams, commands=None):
    """Interleave per-channel sample streams into one boundary file, channels in order within a period.

    `commands` maps a period number to configuration lines written before that period.
    """
    channels = sorted(streams)
    length = max(streams[c][0].shape[0] for c in channels)
    period_cycles = SAMPLE_SPACING * len(channels)
    # Plain Python numbers format the same as NumPy's and far faster
    columns = {c: [array.tolist() for array in streams[c]] for c in channels}
    lines = []
    for n in range(length):
        lines += (commands or {}).get(n, [])
        for slot, c in enumerate(channels):
            mant, exps = columns[c][:2]
            if n >= len(mant):
                continue
            line = f"{n * period_cycles + slot * SAMPLE_SPACING} {c} {n % 256} {exps[n]} {mant[n][0]} {mant[n][1]}"
            # antenna B's exponent and mantissas follow when the stream has them
            if len(columns[c]) == 4:
                mant_b, exps_b = columns[c][2:]
                line += f" {exps_b[n]} {mant_b[n][0]} {mant_b[n][1]}"
            lines.append(line)
    pathlib.Path(path).write_text("\n".join(lines) + "\n")
    return period_cycles


def parse_rows(lines, columns):
    # Lines of single-space separated numbers, all of one length, are parsed in
    # one call. Anything else goes through the general path.
    if lines:
        text = "\n".join(lines)
        spaces = lines[0].count(" ")
        if spaces + 1 >= columns and "\t" not in text and "  " not in text and " \n" not in text \
                and "\n " not in text and "\n\n" not in text and text[0] != " " and text[-1] != " " \
                and all(line.count(" ") == spaces for line in lines):
            values = np.fromstring(text, dtype=np.int64, sep=" ")
            if values.size == len(lines) * (spaces + 1):
                return values.reshape(len(lines), spaces + 1)[:, :columns].copy()
    rows = [line.split() for line in lines]
    return np.array([[int(v) for v in row[:columns]] for row in rows], dtype=np.int64).reshape(-1, columns)


def parse_records(lines):
    records = []
    for line in lines:
        channel, index, size, data = line.split()
        raw = bytes.fromhex(data)
        assert len(raw) == int(size)
        header = {
            "time_stamp": int.from_bytes(raw[0:8], "little"),
            "length": int.from_bytes(raw[8:10], "little"),
            "frame_type": raw[10] & 15,
            "shift": (raw[10] >> 4) & 7,
            "shifted": raw[10] >> 7,
            "sequence": raw[11],
            "channel": raw[12] & 15,
            "mask": (raw[12] >> 4) & 3,
            "reserved": raw[12] >> 6,
            "status": raw[13],
            "power": int.from_bytes(raw[14:16], "little"),
            "timing": int.from_bytes(raw[16:18], "little"),
            "frequency": int.from_bytes(raw[18:20], "little", signed=True),
            "corrected": int.from_bytes(raw[20:22], "little"),
            "failed": int.from_bytes(raw[22:24], "little"),
            "payload_bytes": int.from_bytes(raw[24:26], "little"),
            "power_b": int.from_bytes(raw[26:28], "little"),
            "record_sequence": int.from_bytes(raw[28:32], "little"),
        }
        records.append((int(channel), int(index), header, raw[32:]))
    return records


# Front end

def test_frontend(model):
    print("front end against the float chain")
    rng = np.random.default_rng(SEED)
    frame = fg.Frame(60, 1, 2, payload_seed=1)
    centre = 3 * fg.CHANNEL_RASTER
    baseband = fg.burst(frame, delay=0.3, offset_hz=300, es_n0_db=30, rng=rng, lead_symbols=20, tail_symbols=10)
    adc = fg.quantize_adc(fg.to_adc_rate(baseband, centre) * 0.2, 1.0)
    tone = fg.quantize_adc(0.05 * np.exp(2j * np.pi * -250e3 * np.arange(adc.shape[0]) / fg.ADC_RATE), 1.0)
    adc = np.clip(adc + tone, -32768, 32767)
    path = model.work / "frontend.adc.bin"
    adc.astype("<i2").tofile(path)
    increments = {0: 0, 3: round(centre / fg.ADC_RATE * 2 ** 32) % 2 ** 32,
                  6: round(-250e3 / fg.ADC_RATE * 2 ** 32) % 2 ** 32}
    options = ["--adc-bin", path, "--enable", hex(sum(1 << c for c in increments))]
    for c, inc in increments.items():
        options += ["--phase-inc", f"{c}={inc}"]
    out, _ = model.run("frontend", "frontend", options, ["cf"])
    cf = parse_rows(out["cf"], 6)
    x = adc[:, 0] + 1j * adc[:, 1]
    for channel, increment in increments.items():
        rows = cf[cf[:, 1] == channel]
        check(np.array_equal(rows[:, 2], np.arange(rows.shape[0]) % 256),
              f"channel {channel}: one sample per period from period 0")
        value = (rows[:, 4] + 1j * rows[:, 5]) * 2.0 ** rows[:, 3]
        reference = np.concatenate([np.zeros(16), fm.frontend(x, increment)])[:value.size]
        check(np.all(value[:16] == 0) and np.all(rows[:16, 3] == 0), f"channel {channel}: 16 zero periods after enable")
        keep = np.arange(value.size) >= 16 + fm.CF_COEF.size // fm.CF_DECIM
        error = np.sum(np.abs(value[keep] - reference[keep]) ** 2)
        # mantissa rounding, the filter's own output rounding, tuner and CIC rounding (about half an LSB
        # squared after the filter) and the 12-bit phase of the oscillator, all of it taken as in band
        signal = np.sum(np.abs(reference[keep]) ** 2)
        exps = rows[keep, 3]
        predicted = np.sum(2 / 12 * (np.where(exps > 0, 4.0 ** exps, 0) + 1.5)) + signal * (2 * np.pi / 4096) ** 2 / 12
        snr = 10 * np.log10(signal / error)
        print(f"  channel {channel}: SNR {snr:.1f} dB, error power {error / predicted:.3f} of the predicted rounding")
        check(error <= FRONTEND_NOISE_MARGIN * predicted,
              f"channel {channel}: front-end error within the rounding the arithmetic implies")
        if channel:
            check(snr > 60, f"channel {channel}: front-end SNR above 60 dB")
    adc_words = adc.shape[0]
    periods = (adc_words // fm.CIC_DECIM) // fm.CF_DECIM
    check(cf.shape[0] == periods * len(increments), "every enabled channel has every period")


# Back end: one burst per channel at the listed offsets

def make_bursts(rng, offsets, es_n0_db, lengths, amplitude=400.0, lead=LEAD_SYMBOLS, tail=20):
    streams, truth = {}, {}
    for channel, (offset, length) in enumerate(zip(offsets, lengths)):
        frame = fg.Frame(length, int(rng.integers(0, 16)), int(rng.integers(0, 256)),
                         payload_seed=int(rng.integers(0, 2 ** 31)), first_phase=int(rng.integers(0, 8)),
                         channel=channel)
        delay = float(rng.uniform(0, 1))
        baseband = fg.burst(frame, delay=delay, offset_hz=offset, es_n0_db=es_n0_db, rng=rng,
                            carrier_phase=rng.uniform(0, 2 * np.pi), lead_symbols=lead, tail_symbols=tail)
        streams[channel] = block_quantize(baseband * amplitude)
        truth[channel] = {"frame": frame, "delay": delay, "offset": offset, "lead": lead}
    return streams, truth


def run_backend(model, name, streams, extra=(), commands=None):
    path = model.work / f"{name}.cf.txt"
    write_boundary(path, streams, commands)
    mask = sum(1 << c for c in streams)
    options = ["--cf", path, "--enable", hex(mask), "--station-offset", MF_LATENCY] + list(extra)
    return model.run("backend", name, options,
                     ["mf", "detector", "bursts", "symbols", "decisions", "frame-tokens", "records", "counters"])


def frame_frequency(diff_phases):
    """f_frame of a candidate, the sum of the residuals of the 16 differential angles of its sync word."""
    residual = (np.asarray(diff_phases, dtype=np.int64) + 32 - 8192 * np.asarray(fg.SYNC_WORD)) % 65536
    return int(wrap16(4 * int(np.sum(residual // 64 - 1024 * (residual >= 32768)))))


def test_backend_units(model):
    print("back-end units against the float model at 0, +-500 and +-600 Hz")
    rng = np.random.default_rng(SEED + 1)
    offsets = [0.0, 500.0, -500.0, 600.0, -600.0] * 3
    streams, truth = make_bursts(rng, offsets, 30.0, [120] * len(offsets))
    out, _ = run_backend(model, "units", streams)
    mf = parse_rows(out["mf"], 5)
    bursts = parse_rows(out["bursts"], 4)
    symbols = parse_rows(out["symbols"], 8)
    decisions = parse_rows(out["decisions"], 8)
    records = parse_records(out["records"])

    for channel, info in truth.items():
        label = f"channel {channel} ({info['offset']:+.0f} Hz)"
        mant, exps = streams[channel]
        value_in = (mant[:, 0] + 1j * mant[:, 1]) * 2.0 ** exps

        # matched filter
        rows = mf[mf[:, 0] == channel]
        value = (rows[:, 3] + 1j * rows[:, 4]) * 2.0 ** rows[:, 2]
        reference = fm.matched_filter(value_in, 2.0 ** -14)
        emax = rows[:, 2]
        misaligned = np.zeros(value.size)
        for k, c in enumerate(fm.MF_COEF):
            shifted = np.concatenate([np.full(k, -1), exps[:value.size - k]])
            misaligned += np.where((shifted >= 0) & (shifted < emax), abs(c) / 2 ** 14, 0.0)
        error = value - reference
        bound = 2.0 ** emax * (0.5 + 0.5 * misaligned) + 1e-9
        check(np.all(np.abs(error.real) <= bound) and np.all(np.abs(error.imag) <= bound),
              f"{label}: matched filter within its output and alignment rounding")
        aligned = misaligned == 0
        ratio = np.sum(np.abs(error[aligned]) ** 2) / np.sum(2 * 4.0 ** emax[aligned] / 12)
        print(f"  {label}: matched filter error {ratio:.3f} of the output rounding where the span is aligned")
        check(ratio <= MF_NOISE_MARGIN, f"{label}: matched filter error power within its output rounding")

        # burst start and timing
        starts = bursts[bursts[:, 0] == channel]
        if not check(starts.shape[0] >= 1, f"{label}: a burst start"):
            continue
        start = int(starts[-1, 3])
        sym = symbols[symbols[:, 0] == channel]
        first = np.flatnonzero(sym[:, 1] == 1)
        sym = sym[first[-1]:]
        timing = int(sym[0, 6])
        float_timing = fm.om_timing(value, start)
        difference = int(wrap16(timing - round(float_timing * 65536)))
        check(abs(difference) <= TIMING_TOLERANCE, f"{label}: timing {timing} within {TIMING_TOLERANCE} LSB of the "
              f"float estimate ({difference})")
        sent = (4 * info["delay"] + 16) % 4 / 4
        check(abs((float_timing - sent + 0.5) % 1 - 0.5) < TRUE_TIMING_TOLERANCE,
              f"{label}: timing {float_timing:.3f} near the sent phase {sent:.3f}")

        # positions: acquisition, then the sliding estimate of each nominal sample
        base0 = start - (starts[-1, 1] - sym[0, 2]) % 256
        bases = base0 + np.concatenate([[0], np.cumsum((np.diff(sym[:, 2]) % 256))])
        mu = (sym[:, 6] & 0x3FFF) / 16384
        float_bases, float_mu, float_timing_track = fm.track(value, start, bases[-1] + 3)
        line = fm.timing_line(value)
        acquired = start + fm.ACQUIRE_SAMPLES
        nominal = bases[:-1] + 4
        later = nominal > acquired
        sliding = np.array([fm.sliding_timing(line, start, r) for r in nominal[later]])
        gaps = np.abs(wrap16(sym[1:, 6][later] - np.round(sliding * 65536)))
        check(gaps.size == 0 or gaps.max() <= TIMING_TOLERANCE,
              f"{label}: sliding estimates within {TIMING_TOLERANCE} LSB of the float window")
        check(np.all(sym[1:, 6][~later] == timing), f"{label}: symbols before the acquisition point keep its estimate")
        # positions as base plus fraction, so a fraction next to its wrap may land on either base
        same = float_bases.size == bases.size
        check(same, f"{label}: as many symbols as the float tracking")
        if same:
            gap = np.abs((float_bases + float_mu) - (bases + mu)) * 16384
            check(np.all(gap <= 2 * TIMING_TOLERANCE), f"{label}: symbol positions follow the float tracking "
                  f"({gap.max():.0f} > {2 * TIMING_TOLERANCE} LSB)")
        steps = np.diff(bases)
        print(f"  {label}: timing {timing}, float {round(float_timing * 65536)}, sliding within "
              f"{gaps.max() if gaps.size else 0} LSB, base steps {sorted(set(steps.tolist()))}")
        exact = fm.interpolate(value, bases, mu)
        got = (sym[:, 4] + 1j * sym[:, 5]) * 2.0 ** sym[:, 3]
        scale = 2.0 ** sym[:, 3]
        weights = np.abs(fm.lagrange_weights(mu)).sum()
        support = sum(np.abs(value[bases - 1 + k]) for k in range(4))
        bound = scale * (0.5 + weights) * np.sqrt(2) + support * 8 / 65536
        check(np.all(np.abs(got - exact) <= bound), f"{label}: symbols within the interpolator rounding")

        # detector
        dec = decisions[decisions[:, 0] == channel]
        dec = dec[np.flatnonzero(dec[:, 1] == 1)[-1]:]
        theta, frequency, corrected, sector = fm.detect(got)
        diff_phase = wrap16(np.round(theta / (2 * np.pi) * 65536))
        check(np.all(np.abs(wrap16(dec[:, 4] - diff_phase)) <= DIFF_PHASE_TOLERANCE),
              f"{label}: differential angles within {DIFF_PHASE_TOLERANCE} LSB of the float angle")
        # the estimate of symbol k comes from the window after symbol k-1; each 64-direction rotor
        # term is off its exact unit vector by at most 2 sin(pi/64) plus table rounding, so the sum's
        # angle is off by at most asin(n * 0.1 / |sum|), divided by 8
        rotor = np.exp(8j * theta)
        rotor[0] = 0
        sums = np.cumsum(rotor)
        sums[fm.WINDOW + 1:] -= sums[1:-fm.WINDOW]
        terms = np.minimum(np.arange(theta.size), fm.WINDOW)
        spread = np.arcsin(np.minimum(1.0, terms * 0.1 / np.maximum(np.abs(sums), 1e-9)))
        bound = spread / (2 * np.pi) * 65536 / 8 + 3
        float_frequency = wrap16(np.round(frequency / (2 * np.pi) * 65536))
        gap = np.abs(((dec[2:, 5] - float_frequency[2:] + 4096) % 8192) - 4096)
        usable = bound[1:-1] < 2048
        check(np.all(gap[usable] <= bound[1:-1][usable]),
              f"{label}: frequency estimate within the rotor quantization of the float estimate")
        # the two estimates may settle on branches a whole sector apart when an early estimate lies near a
        # half sector; the frame sync corrects whole sectors, so compare within a sector and shift the
        # float decisions by the branch difference
        branch = np.round((float_frequency - dec[:, 5]) / 8192).astype(np.int64)
        # inside the frame, once the window holds 32 full-amplitude symbols
        index = np.round((bases + mu - 16) / 4 - fg.RRC_SPAN / 2 - info["delay"] - info["lead"]).astype(np.int64)
        inside = (np.arange(index.size) >= 40) & (index < info["frame"].phases.size)
        settled = np.abs(((dec[inside, 5] - float_frequency[inside] + 4096) % 8192) - 4096)
        moved = np.unique(branch[inside] % 8)
        print(f"  {label}: frequency estimate within {settled.max()} LSB of the float estimate inside the frame"
              + ("" if moved.tolist() == [0] else f", branches apart by {moved.tolist()} sectors"))
        check(settled.max() <= FREQUENCY_TOLERANCE, f"{label}: settled estimate within {FREQUENCY_TOLERANCE} LSB")
        margin = np.abs(((corrected / (np.pi / 4)) % 1) - 0.5) * 8192
        clear = margin > 2 * FREQUENCY_TOLERANCE
        bits = fm.SECTOR_TO_GRAY[(sector + branch) % 8]
        check(np.array_equal(dec[clear, 3], bits[clear]),
              f"{label}: decisions agree with the float detector away from sector edges")

        # against what was sent, through the record
        mine = [r for r in records if r[0] == channel]
        if not check(len(mine) == 1, f"{label}: one record"):
            continue
        _, _, header, payload = mine[0]
        frame = info["frame"]
        check(payload == frame.payload, f"{label}: payload as encoded")
        # the record carries f_frame of the last sync symbol, from its sync residuals
        sent_frequency = info["offset"] / fg.SYMBOL_RATE * 65536
        last_sync = np.flatnonzero(index == fg.RAMP_SYMBOLS + len(fg.SYNC_WORD) - 1)
        if check(last_sync.size == 1, f"{label}: the last sync symbol is in the stream"):
            j = int(last_sync[0])
            want = frame_frequency(dec[j - 15:j + 1, 4])
            check(header["frequency"] == want, f"{label}: record frequency {header['frequency']} is f_frame {want} "
                  "of the last sync symbol")
        check(abs(header["frequency"] - sent_frequency) <= LOCK_FREQUENCY_TOLERANCE,
              f"{label}: record frequency {header['frequency']} near the sent {sent_frequency:.0f}")
        # the detector's own branch may be a sector off, which the frame sync corrects
        mean = np.mean((dec[inside, 5] - np.round(sent_frequency) + 4096) % 8192 - 4096)
        check(abs(mean) <= TRUE_FREQUENCY_TOLERANCE, f"{label}: estimate inside the frame {mean:+.1f} LSB off the sent")
        check(header["timing"] in sym[:, 6], f"{label}: record timing is one of the stream's estimates")
        check((header["mask"], header["shifted"], header["shift"], header["power_b"]) == (1, 0, 0, 0),
              f"{label}: antenna A alone in the record")
        if last_sync.size == 1:
            j = int(last_sync[0])
            check(header["power"] == sym[j, 7], f"{label}: record power {header['power']} is the running power "
                                                f"{sym[j, 7]} of the last sync symbol")
            float_power = fm.running_power(got)[j] * 256
            check(abs(header["power"] - float_power) < POWER_TOLERANCE,
                  f"{label}: record power {header['power']} near the float running power {float_power:.0f}")

        # sector-corrected decisions against the sent differential phases, 0 errors
        # each symbol's whole-sector shift against the record frequency, as the frame sync takes it
        k = ((header["frequency"] - dec[:, 5] + 4096) % 65536) >> 13
        sent_dphases = (frame.phases[1:] - frame.phases[:-1]) % 8
        keep = (np.arange(index.size) >= 1) & (index >= fg.RAMP_SYMBOLS) & (index < frame.phases.size)
        decided = (fm.SECTOR_TO_GRAY.argsort()[dec[keep, 3]] - k[keep]) % 8
        errors = int(np.sum(decided != sent_dphases[index[keep] - 1]))
        check(errors == 0, f"{label}: {errors} symbol errors on a clean burst")


# Back end with two antennas

# label, antenna A and B as (gain_db, noise_db) against a burst at 30 dB, whether B is enabled, and the
# weights (mask, shifted, shifts) the floors must give. With equal noise the floors may lie an octave
# apart by chance, and either antenna may be the shifted one (None). 20 dB is 6.64 octaves, close
# enough to the rounding edge at 6.5 that the floors' own noise gives 6 or 7.
DIVERSITY_CHANNELS = [
    ("equal branches", (0.0, 0.0), (0.0, 0.0), True, (3, None, (0, 1))),
    ("B 20 dB noisier", (0.0, 0.0), (0.0, 20.0), True, (3, 1, (6, 7))),
    ("B 36 dB noisier", (0.0, 0.0), (0.0, 36.0), True, (1, 1, (0,))),
    ("B noise only", (0.0, 0.0), (None, 0.0), True, (3, None, (0, 1))),
    ("B zero", (0.0, 0.0), (None, None), True, (1, 0, (0,))),
    ("A zero", (None, None), (0.0, 0.0), True, (2, 0, (0,))),
    ("A 20 dB noisier", (0.0, 20.0), (0.0, 0.0), True, (3, 0, (6, 7))),
    ("B disabled", (0.0, 0.0), (0.0, 0.0), False, (1, 0, (0,))),
    ("B 6 dB weaker", (0.0, 0.0), (-6.0, 0.0), True, (3, None, (0, 1))),
    ("equal branches", (0.0, 0.0), (0.0, 0.0), True, (3, None, (0, 1))),
    # converter-level noise alone on A: floors 317 and 3049 at the start, so d = 11 and only B's ramp fires
    ("A dead, its floor valid", (None, -35.0), (0.0, 0.0), True, (2, 1, (0,))),
]
DIVERSITY_OFFSETS = [500.0, -500.0, 600.0, -600.0, 0.0]
# The noise of B 36 dB up lies near 25 in log2 units, so both squelch levels are raised above it. The
# squelch then never opens, and the stream of the latest start before the sync word is checked.
DIVERSITY_SQUELCH_OPEN = 0x1C00
DIVERSITY_SQUELCH_CLOSE = 0x1B00


def make_diversity_bursts(rng, channels, es_n0_db, amplitude=400.0, lead=LEAD_SYMBOLS, tail=20):
    """One burst per channel on both antennas, each antenna block-quantized on its own."""
    streams, truth = {}, {}
    for channel, ((gain_a, noise_a), (gain_b, noise_b), offset, length) in enumerate(channels):
        frame = fg.Frame(length, int(rng.integers(0, 16)), int(rng.integers(0, 256)),
                         payload_seed=int(rng.integers(0, 2 ** 31)), first_phase=int(rng.integers(0, 8)),
                         channel=channel)
        delay = float(rng.uniform(0, 1))
        branches = [fg.Branch(gain_a, noise_a, rng.uniform(0, 2 * np.pi)),
                    fg.Branch(gain_b, noise_b, rng.uniform(0, 2 * np.pi))]
        rows, _ = fg.diversity_burst(frame, branches, delay=delay, offset_hz=offset, es_n0_db=es_n0_db, rng=rng,
                                     lead_symbols=lead, tail_symbols=tail)
        streams[channel] = block_quantize(rows[0] * amplitude) + block_quantize(rows[1] * amplitude)
        truth[channel] = {"frame": frame, "delay": delay, "offset": offset, "lead": lead}
    return streams, truth


def integer_weights(floor_a, floor_b, valid_a, valid_b, above_a, above_b):
    """The weight rule of the Design specification, section Two-antenna diversity, in the detector's units."""
    if valid_a and valid_b:
        octaves = (abs(floor_a - floor_b) + 128) >> 8
        shifted = 1 if floor_b >= floor_a else 0
        if octaves <= fm.WEIGHT_CAP:
            return (3, shifted, octaves)
        # masks of the quieter and the noisier antenna alone
        quieter, noisier = (1, 2) if shifted else (2, 1)
        quieter_fired = above_a if shifted else above_b
        return (quieter if quieter_fired else noisier, shifted, 0)
    if valid_a or valid_b:
        return (1 if valid_a else 2, 0, 0)
    return (int(above_a) + 2 * int(above_b), 0, 0)


def matched_filter_within_rounding(value_in, exps, emax, value):
    """Whether a matched filter lane lies within its output and alignment rounding of the float filter."""
    reference = fm.matched_filter(value_in, 2.0 ** -14)
    misaligned = np.zeros(value.size)
    for k, c in enumerate(fm.MF_COEF):
        shifted = np.concatenate([np.full(k, -1), exps[:value.size - k]])
        misaligned += np.where((shifted >= 0) & (shifted < emax), abs(c) / 2 ** 14, 0.0)
    error = value - reference[:value.size]
    bound = 2.0 ** emax * (0.5 + 0.5 * misaligned) + 1e-9
    return bool(np.all(np.abs(error.real) <= bound) and np.all(np.abs(error.imag) <= bound))


def interpolator_bound(value, bases, mu, exponent):
    weights = np.abs(fm.lagrange_weights(mu)).sum()
    support = sum(np.abs(value[bases - 1 + k]) for k in range(4))
    return 2.0 ** exponent * (0.5 + weights) * np.sqrt(2) + support * 8 / 65536


def test_backend_diversity(model):
    print("back-end units with two antennas against the float model")
    config = register_defaults()
    rng = np.random.default_rng(SEED + 11)
    channels = [(a, b, DIVERSITY_OFFSETS[k % len(DIVERSITY_OFFSETS)], 120)
                for k, (_, a, b, _, _) in enumerate(DIVERSITY_CHANNELS)]
    streams, truth = make_diversity_bursts(rng, channels, 30.0)
    enable_b = sum(1 << c for c, row in enumerate(DIVERSITY_CHANNELS) if row[3])
    out, _ = run_backend(model, "diversity", streams,
                         ["--ant-enable", hex(0xFFFF | (enable_b << 16)), "--squelch-open", DIVERSITY_SQUELCH_OPEN,
                          "--squelch-close", DIVERSITY_SQUELCH_CLOSE])
    mf = parse_rows(out["mf"], 8)
    trace = parse_rows(out["detector"], 17)
    bursts = parse_rows(out["bursts"], 7)
    symbols = parse_rows(out["symbols"], 15)
    decisions = parse_rows(out["decisions"], 12)
    records = parse_records(out["records"])

    for channel, info in truth.items():
        name, _, _, b_enabled, expected = DIVERSITY_CHANNELS[channel]
        label = f"channel {channel} ({name}, {info['offset']:+.0f} Hz)"
        rows = mf[:, 0] == channel
        value_in, value = [], []
        for a in range(fm.NUM_ANTENNAS):
            mant, exps = streams[channel][2 * a:2 * a + 2]
            value_in.append((mant[:, 0] + 1j * mant[:, 1]) * 2.0 ** exps)
            value.append((mf[rows, 3 + 3 * a] + 1j * mf[rows, 4 + 3 * a]) * 2.0 ** mf[rows, 2 + 3 * a])
        if b_enabled:
            for a, antenna in enumerate("AB"):
                check(matched_filter_within_rounding(value_in[a], streams[channel][2 * a + 1], mf[rows, 2 + 3 * a],
                                                     value[a]),
                      f"{label}: antenna {antenna} matched filter within its output and alignment rounding")

        # burst detector against the float version on the same matched filter output
        mine = trace[trace[:, 0] == channel]
        floats = {}
        float_fires = fm.burst_detect_diversity(value, (0, 0 if b_enabled else None),
                                                ramp_delta=config["ramp_delta"] / 256,
                                                noise_shift=config["noise_shift"],
                                                squelch_open=DIVERSITY_SQUELCH_OPEN / 256,
                                                squelch_close=DIVERSITY_SQUELCH_CLOSE / 256,
                                                squelch_hang=config["squelch_hang"], trace=floats)
        check(not mine[:, 6].any() and not floats["squelch"].any(), f"{label}: the squelch stays closed")
        for a, column in enumerate((3, 11)):
            if a == 1 and not b_enabled:
                check(not mine[:, 11:13].any() and not mine[:, 14].any() and not mine[:, 16].any(),
                      f"{label}: antenna B disabled holds its floor cleared and is never above or valid")
                continue
            gap = floats["floor"][a][128:] - mine[128:, column] / 256
            check(gap.max() <= FLOAT_FLOOR_BELOW and -gap.min() <= FLOAT_FLOOR_ABOVE,
                  f"{label}: antenna {'AB'[a]} floor within the log approximation of the float floor "
                  f"({gap.min():+.4f} to {gap.max():+.4f})")

        starts = bursts[bursts[:, 0] == channel]
        first_sync = (fg.RAMP_SYMBOLS + fg.RRC_SPAN / 2 + info["delay"] + info["lead"]) * 4 + 16
        before = np.flatnonzero(starts[:, 3] <= first_sync)
        float_before = [(n, w) for n, w in float_fires if n <= first_sync]
        if not check(before.size > 0 and float_before, f"{label}: a burst start before the sync word"):
            continue
        start_row = starts[before[-1]]
        start = int(start_row[3])
        weights = tuple(int(v) for v in start_row[4:7])
        check(start == float_before[-1][0], f"{label}: burst start {start}, float {float_before[-1][0]}")
        at = mine[start]
        rule = integer_weights(at[3], at[11], at[15], at[16], at[13], at[14])
        check(weights == rule, f"{label}: weights {weights} follow the rule on the floors {at[3]} and {at[11]} "
                               f"({rule})")
        check(weights[0] == expected[0] and weights[2] in expected[2]
              and (expected[1] is None or weights[1] == expected[1]),
              f"{label}: weights {weights}, expected {expected}")
        check(tuple(float_before[-1][1]) == weights, f"{label}: float weights {tuple(float_before[-1][1])}")
        valid = [bool(at[15]), bool(at[16])]
        warm = [True, b_enabled]
        check(valid == [warm[a] and at[3 + 8 * a] >= 256 for a in range(2)], f"{label}: valid flags {valid}")
        combined = fm.Weights(*weights)

        # the symbol stream of that start: timing, both lanes and their powers
        sym = symbols[symbols[:, 0] == channel]
        dec = decisions[decisions[:, 0] == channel]
        heads = np.flatnonzero(sym[:, 1] == 1)
        match = [n for n in range(heads.size) if 13 <= (start_row[1] - sym[heads[n], 2]) % 256 <= 16]
        if not check(len(match) > 0 and sym.shape[0] == dec.shape[0], f"{label}: the stream of the burst start"):
            continue
        low = heads[match[-1]]
        high = heads[match[-1] + 1] if match[-1] + 1 < heads.size else sym.shape[0]
        sym, dec = sym[low:high], dec[low:high]
        check(np.all(sym[:, 12:15] == weights) and np.all(dec[:, 9:12] == weights),
              f"{label}: every symbol and decision carries the burst's weights")
        timing = int(sym[0, 6])
        float_timing = fm.om_timing_diversity(value, start, combined)
        difference = int(wrap16(timing - round(float_timing * 65536)))
        check(abs(difference) <= TIMING_TOLERANCE, f"{label}: timing {timing} within {TIMING_TOLERANCE} LSB of the "
                                                   f"float estimate on the weighted sums ({difference})")
        sent = (4 * info["delay"] + 16) % 4 / 4
        check(abs((float_timing - sent + 0.5) % 1 - 0.5) < TRUE_TIMING_TOLERANCE,
              f"{label}: timing {float_timing:.3f} near the sent phase {sent:.3f}")
        bases = start - (start_row[1] - sym[0, 2]) % 256 + np.concatenate([[0], np.cumsum(np.diff(sym[:, 2]) % 256)])
        mu = (sym[:, 6] & 0x3FFF) / 16384
        inside = bases + 2 < value[0].size
        got = np.zeros((fm.NUM_ANTENNAS, sym.shape[0]), dtype=complex)
        for a, (exponent, i, q, power) in enumerate(((3, 4, 5, 7), (8, 9, 10, 11))):
            got[a] = (sym[:, i] + 1j * sym[:, q]) * 2.0 ** sym[:, exponent]
            exact = fm.interpolate(value[a], bases[inside], mu[inside])
            bound = interpolator_bound(value[a], bases[inside], mu[inside], sym[inside, exponent])
            check(np.all(np.abs(got[a, inside] - exact) <= bound),
                  f"{label}: antenna {'AB'[a]} symbols within the interpolator rounding")
            float_power = fm.running_power(got[a]) * 256
            gap = np.abs(sym[:, power] - float_power)
            check(gap.max() <= POWER_TOLERANCE, f"{label}: antenna {'AB'[a]} running power within "
                                                f"{POWER_TOLERANCE:.0f} of the float power ({gap.max():.0f})")
            check(np.array_equal(dec[:, 7 + a], sym[:, power]), f"{label}: decisions carry the symbols' powers")

        # detector on the weighted sum of the differential products of the bit-true symbols, inside the
        # frame, because after it the truncation of a shifted product is no longer small against the sum
        frame = info["frame"]
        index = np.round((bases + mu - 16) / 4 - fg.RRC_SPAN / 2 - info["delay"] - info["lead"]).astype(np.int64)
        theta = np.angle(fm.combine_products(got, combined))
        diff_phase = wrap16(np.round(theta / (2 * np.pi) * 65536))
        framed = (index >= fg.RAMP_SYMBOLS) & (index < frame.phases.size)
        gap = np.abs(wrap16(dec[framed, 4] - diff_phase[framed]))
        check(gap.max() <= DIFF_PHASE_TOLERANCE, f"{label}: differential angles within {DIFF_PHASE_TOLERANCE} LSB of "
                                                 f"the float angle of the combined products ({gap.max()})")

        # the record and the decisions against what was sent
        last_sync = np.flatnonzero(index == fg.RAMP_SYMBOLS + len(fg.SYNC_WORD) - 1)
        mine_records = [r for r in records if r[0] == channel]
        if not check(len(mine_records) == 1 and last_sync.size == 1, f"{label}: one record and its last sync symbol"):
            continue
        _, _, header, payload = mine_records[0]
        j = int(last_sync[0])
        check(payload == frame.payload and header["status"] == 0, f"{label}: payload as encoded")
        check((header["mask"], header["shifted"], header["shift"]) == weights,
              f"{label}: record weights {(header['mask'], header['shifted'], header['shift'])}")
        check((header["power"], header["power_b"]) == (sym[j, 7], sym[j, 11]),
              f"{label}: record powers {(header['power'], header['power_b'])} are those of the last sync symbol")
        check(header["channel"] == channel and header["reserved"] == 0, f"{label}: channel and reserved bits")
        f_frame = frame_frequency(dec[j - 15:j + 1, 4])
        check(header["frequency"] == f_frame, f"{label}: record frequency is f_frame of the last sync symbol")
        shifts = ((f_frame - dec[:, 5] + 4096) % 65536) >> 13
        sent_dphases = (frame.phases[1:] - frame.phases[:-1]) % 8
        keep = (np.arange(index.size) >= 1) & (index >= fg.RAMP_SYMBOLS) & (index < frame.phases.size)
        decided = (np.argsort(fm.SECTOR_TO_GRAY)[dec[keep, 3]] - shifts[keep]) % 8
        errors = int(np.sum(decided != sent_dphases[index[keep] - 1]))
        check(errors == 0, f"{label}: {errors} symbol errors on a clean burst")
        print(f"  {label}: weights {weights}, timing {timing} ({difference:+d} LSB), powers A {sym[j, 7]} "
              f"B {sym[j, 11]}, angles within {gap.max()} LSB")


def test_clean_frames(model):
    print("clean frames of 1 to 2000 bytes through the whole back end")
    rng = np.random.default_rng(SEED + 2)
    lengths = [1, 2, 248, 249, 250, 498, 1000, 2000]
    offsets = list(rng.uniform(-600, 600, len(lengths)))
    streams, truth = make_bursts(rng, offsets, 35.0, lengths, amplitude=600.0)
    # a second frame on channel 0 after a gap, to see the record sequence go on
    extra = fg.Frame(77, 9, 200, payload_seed=5, first_phase=3)
    second = fg.burst(extra, delay=0.6, offset_hz=-300.0, es_n0_db=35.0, rng=rng, lead_symbols=100,
                      tail_symbols=20)
    mant, exps = streams[0]
    mant2, exps2 = block_quantize(second * 600.0)
    pad = (-mant.shape[0]) % 16
    noise = block_quantize(fg.add_noise(np.zeros(pad, dtype=complex), 35.0, 4, rng) * 600.0)
    streams[0] = (np.concatenate([mant, noise[0], mant2]), np.concatenate([exps, noise[1], exps2]))
    out, elapsed = run_backend(model, "frames", streams)
    records = parse_records(out["records"])
    cf_path = model.work / "frames.cf.txt"
    cycles = parse_rows(cf_path.read_text().splitlines(), 3)
    period_cycles = SAMPLE_SPACING * len(streams)
    periods = cycles[:, 0] // period_cycles
    count = cycles[-1, 0] // period_cycles + 1
    if np.all(np.bincount(periods[periods < count], minlength=count) > 0):
        first_cycles = np.full(count, np.iinfo(np.int64).max)
        np.minimum.at(first_cycles, periods[periods < count], cycles[periods < count, 0])
    else:
        first_cycles = np.array([cycles[periods == n, 0].min() for n in range(count)])
    print(f"  {len(records)} records in {elapsed:.2f} s")

    for channel, info in truth.items():
        frame = info["frame"]
        label = f"channel {channel} ({frame.length} bytes)"
        mine = [r for r in records if r[0] == channel]
        expected = [frame] + ([extra] if channel == 0 else [])
        if not check(len(mine) == len(expected), f"{label}: {len(expected)} records, got {len(mine)}"):
            continue
        for number, ((_, index, header, payload), sent) in enumerate(zip(mine, expected)):
            check(index == number, f"{label}: ring index {number}")
            check(header["record_sequence"] == number + 1, f"{label}: record sequence {number + 1}")
            check(header["length"] == sent.length and header["frame_type"] == sent.frame_type
                  and header["sequence"] == sent.sequence, f"{label}: header fields")
            check(header["channel"] == channel and header["status"] == 0 and header["reserved"] == 0,
                  f"{label}: channel, status and reserved")
            check(header["mask"] == 1 and header["shift"] == 0 and header["power_b"] == 0,
                  f"{label}: antenna A alone")
            check(header["corrected"] == 0 and header["failed"] == 0, f"{label}: nothing corrected or failed")
            check(header["payload_bytes"] == sent.length and payload == sent.payload, f"{label}: payload")
        # time stamp: the station time of the period holding the last sync symbol's support
        # the ring holds the station time of each period's first matched filter output, any channel
        _, _, header, _ = mine[0]
        centre = (fg.RAMP_SYMBOLS + len(fg.SYNC_WORD) - 1 + fg.RRC_SPAN / 2 + info["delay"] + info["lead"]) * 4 + 16
        near = first_cycles[int(np.floor(centre)) - 1:int(np.floor(centre)) + 2] + MF_LATENCY
        check(header["time_stamp"] in near, f"{label}: time stamp within a period of the last sync symbol")
    counters = {}
    for line in out["counters"]:
        name, channel, count = line.split()
        counters[(name, channel)] = int(count)
    for c in range(len(lengths)):
        wanted = 2 if c == 0 else 1
        check(counters[("locks", str(c))] == wanted and counters[("records", str(c))] == wanted,
              f"channel {c}: {wanted} locks and records")
        check(counters[("aborted", str(c))] == 0 and counters[("overrun", str(c))] == 0
              and counters[("ring_full", str(c))] == 0, f"channel {c}: no abort, overrun or drop")


def test_chain(model):
    print("ADC words to records through the whole chain")
    rng = np.random.default_rng(SEED + 6)
    frame = fg.Frame(40, 6, 99, payload_seed=11, first_phase=1, channel=5)
    baseband = fg.burst(frame, delay=0.45, offset_hz=400.0, es_n0_db=35.0, rng=rng, carrier_phase=2.0,
                        lead_symbols=LEAD_SYMBOLS, tail_symbols=20)
    centre = 5 * fg.CHANNEL_RASTER
    # about 600 LSB at the channel-filter output (front-end gain about 4.47)
    adc = fg.quantize_adc(fg.to_adc_rate(baseband, centre), 32767 / 134)
    path = model.work / "chain.adc.bin"
    adc.astype("<i2").tofile(path)
    increment = round(centre / fg.ADC_RATE * 2 ** 32) % 2 ** 32
    other = round(-3 * fg.CHANNEL_RASTER / fg.ADC_RATE * 2 ** 32) % 2 ** 32
    out, elapsed = model.run("chain", "chain", ["--adc-bin", path, "--enable", "0x24", "--phase-inc", f"5={increment}",
                                                "--phase-inc", f"2={other}"], ["records", "counters"])
    print(f"  {adc.shape[0]} ADC words in {elapsed:.2f} s")
    records = parse_records(out["records"])
    if check(len(records) == 1 and records[0][0] == 5, "one record, on channel 5"):
        _, _, header, payload = records[0]
        check(payload == frame.payload, "payload as encoded")
        check(header["length"] == 40 and header["frame_type"] == 6 and header["sequence"] == 99
              and header["status"] == 0 and header["record_sequence"] == 1, "header fields")
        sent = 400.0 / fg.SYMBOL_RATE * 65536
        check(abs(header["frequency"] - sent) <= LOCK_FREQUENCY_TOLERANCE,
              f"frequency {header['frequency']} near the sent {sent:.0f}")


def test_ring_and_abort(model):
    print("ring full, DMA disabled and aborted frames")
    rng = np.random.default_rng(SEED + 7)
    frames = [fg.Frame(30 + 10 * k, 1, k, payload_seed=int(rng.integers(0, 2 ** 31))) for k in range(3)]
    parts = []
    for k, frame in enumerate(frames):
        parts.append(fg.burst(frame, delay=float(rng.uniform(0, 1)), offset_hz=-200.0, es_n0_db=35.0, rng=rng,
                              lead_symbols=LEAD_SYMBOLS if k == 0 else 150, tail_symbols=20))
    stream = block_quantize(np.concatenate(parts) * 600.0)

    out, _ = run_backend(model, "ring", {0: stream}, ["--ring-log2", "0=1", "--no-auto-free"])
    records = parse_records(out["records"])
    counters = {tuple(line.split()[:2]): int(line.split()[2]) for line in out["counters"]}
    check([r[1] for r in records] == [0, 1], "a two-slot ring without frees takes two records")
    check([r[3] for r in records] == [f.payload for f in frames[:2]], "and they are the first two frames")
    check(counters[("locks", "0")] == 3 and counters[("ring_full", "0")] == 1, "the third frame is a ring-full drop")

    out, _ = run_backend(model, "disabled", {0: stream}, ["--dma-disable"])
    counters = {tuple(line.split()[:2]): int(line.split()[2]) for line in out["counters"]}
    check(not out["records"] and counters[("ring_full", "0")] == 3, "with the DMA disabled every frame is dropped")

    # a frame cut off in its second codeword, a gap longer than the bridge time, then a new burst
    long_frame = fg.Frame(600, 2, 7, payload_seed=3)
    cut = fg.RAMP_SYMBOLS + len(fg.SYNC_WORD) + 1100
    head = fg.burst(long_frame, delay=0.2, offset_hz=100.0, es_n0_db=35.0, rng=rng, lead_symbols=LEAD_SYMBOLS)
    head = head[:(LEAD_SYMBOLS + fg.RRC_SPAN // 2 + cut) * 4]
    gap = fg.add_noise(np.zeros(100 * 4, dtype=complex), 35.0, 4, rng)
    short = fg.Frame(20, 3, 8, payload_seed=4)
    tail = fg.burst(short, delay=0.7, offset_hz=100.0, es_n0_db=35.0, rng=rng, tail_symbols=20)
    stream = block_quantize(np.concatenate([head, gap, tail]) * 600.0)
    out, _ = run_backend(model, "abort", {0: stream})
    records = parse_records(out["records"])
    counters = {tuple(line.split()[:2]): int(line.split()[2]) for line in out["counters"]}
    if check(len(records) == 2, f"an aborted record and a complete one, got {len(records)}"):
        _, _, first, data = records[0]
        check(first["status"] == 1 and first["length"] == 600, "the cut frame closes as aborted")
        check(first["payload_bytes"] == 249 and data == long_frame.payload[:249],
              "with the codeword completed before the abort")
        _, _, second, data = records[1]
        check(second["status"] == 0 and data == short.payload and second["record_sequence"] == 2,
              "the next burst is a complete record")
    check(counters[("aborted", "0")] == 1, "one aborted frame counted")

    # channel disable and DMA disable in the third codeword of a long frame
    sync_end = (LEAD_SYMBOLS + fg.RRC_SPAN // 2 + 0.2 + fg.RAMP_SYMBOLS + len(fg.SYNC_WORD)) * 4 + 16
    middle = int(sync_end + (14 + 2 * 255 * 8 / 3 + 40) * 4)
    whole = block_quantize(fg.burst(long_frame, delay=0.2, offset_hz=100.0, es_n0_db=35.0, rng=rng,
                                    lead_symbols=LEAD_SYMBOLS, tail_symbols=20) * 600.0)
    for command, name, counter in (("enable 0x0", "channel", "aborted"), ("dma 0", "DMA", "ring_full")):
        out, _ = run_backend(model, f"{name.lower()}_off", {0: whole}, commands={middle: [command]})
        records = parse_records(out["records"])
        counters = {tuple(line.split()[:2]): int(line.split()[2]) for line in out["counters"]}
        if check(len(records) == 1, f"{name} disable: one record"):
            _, _, header, data = records[0]
            check(header["status"] == 1 and header["payload_bytes"] == 2 * 249 and data == long_frame.payload[:498],
                  f"{name} disable: aborted with the two codewords completed before it")
            check(header["corrected"] == 0 and header["failed"] == 0, f"{name} disable: no corrections reported")
        check(counters[(counter, "0")] == (1 if counter == "aborted" else 0), f"{name} disable: {counter} count")


# Burst detector on noise

BURST_REGISTERS = {"ramp_delta": "RAMP_DELTA_VALUE", "squelch_open": "SQUELCH_OPEN_VALUE",
                   "squelch_close": "SQUELCH_CLOSE_VALUE", "squelch_hang": "SQUELCH_HANG_SAMPLES",
                   "bridge_time": "BRIDGE_TIME_SAMPLES", "noise_shift": "NOISE_SHIFT_SHIFT"}
NOISE_SAMPLES = 20000         # per channel and level
FIRING_SAMPLES = 8000         # per channel
FIRING_CHANNELS = 8
NOISE_LEVELS = [(3.0, 0), (15.0, 0), (100.0, 0), (100.0, 0x800)]  # complex LSB rms, squelch levels raised by
# the 8-bit floor of the log fraction adds up to 1/256 to the -0.086 of the linear interpolation, the floor's
# own truncations one more LSB each way
FLOAT_FLOOR_BELOW = 0.0900 + 2 / 256
FLOAT_FLOOR_ABOVE = 2 / 256


def register_defaults():
    """Reset values of the burst detector's registers, from the generated register package."""
    text = (pathlib.Path(__file__).resolve().parents[2] / "rtl/pkg/lrx_regs_pkg.sv").read_text()
    values = {}
    for key, name in BURST_REGISTERS.items():
        match = re.search(rf"\b{name}_RESET\s*=\s*\d+'h([0-9A-Fa-f]+)", text)
        if not match:
            raise RuntimeError(f"no reset value of {name} in the register package")
        values[key] = int(match.group(1), 16)
    return values


def log_power_reference(i, q, exponent):
    """The burst detector's piecewise-linear log2 in power units, from the formula of its section."""
    power = np.asarray(i, dtype=np.int64) ** 2 + np.asarray(q, dtype=np.int64) ** 2
    k = np.zeros(power.shape, dtype=np.int64)
    for bit in range(32):
        k = np.where(power >> bit > 0, bit, k)
    fraction = ((power << 8) >> k) & 255
    return np.where(power > 0, 256 * (k + 2 * np.asarray(exponent)) + fraction, 0)


CALM_SPELL = 16


def burst_detect_reference(p, frame_open, config, releases=None, header_due=False):
    """Integer burst detector of one channel, written from its section.

    `frame_open` and `header_due` are the channel's frame sync levels, one value
    or one a sample, and `releases` maps a sample index to the release_frame of a
    release pending at that sample. Returns s, the floor before each sample, the
    accumulator after it, above, the squelch, armed and calm after each sample,
    the wait and rise-at-open flags of each sample, and the fire indices.
    """
    size = p.size
    open_level = np.broadcast_to(np.asarray(frame_open, dtype=bool), (size,))
    due_level = np.broadcast_to(np.asarray(header_due, dtype=bool), (size,))
    out = {key: np.zeros(size, dtype=np.int64)
           for key in ("s", "floor", "noise", "above", "squelch", "armed", "calm", "wait", "rise_at_open")}
    history = [0, 0, 0]
    acc = 0
    squelch = armed = bridged = after_frame = release_pending = release_frame = False
    below = quiet = calm = 0
    fires = []
    for n in range(size):
        if releases and n in releases:
            release_pending = True
            release_frame = release_frame or releases[n]
        count = min(n, 128)
        warm = count >= 128
        s = (int(p[n]) + sum(history)) >> 2
        history = [int(p[n])] + history[:2]
        floor = acc >> 16
        above = warm and s > floor + config["ramp_delta"]
        low = s <= floor + (config["ramp_delta"] >> 1)
        if not squelch:
            if s >= config["squelch_open"]:
                squelch, below = True, 0
        elif s < config["squelch_close"]:
            below += 1
            if below >= max(config["squelch_hang"], 1):
                squelch, below = False, 0
        else:
            below = 0
        quiet = 0 if squelch else min(quiet + 1, 65535)
        if 64 <= count < 128:
            acc += int(p[n]) << 10
        elif warm and not squelch:
            shift = config["noise_shift"] + (4 if above else 0)
            acc += ((s << 16) - acc) >> shift

        ended = after_frame or (release_pending and release_frame)
        held = armed and (not open_level[n] or bridged)
        fire = held and above and calm == CALM_SPELL and not due_level[n]
        wait = held and above and calm == CALM_SPELL and due_level[n]
        rise_at_open = armed and open_level[n] and not bridged and above and calm == CALM_SPELL
        if not warm:
            calm = CALM_SPELL
        elif above and not wait:
            calm = 0
        elif ended:
            calm = CALM_SPELL
        elif low:
            calm = min(calm + 1, CALM_SPELL)
        elif calm < CALM_SPELL:
            calm = 0
        if not open_level[n]:
            rule = (not squelch) or release_pending
        else:
            rule = quiet >= max(config["bridge_time"], 1)
        armed = False if fire else (held or (warm and rule))
        bridged = open_level[n] and armed
        after_frame = ended and above and not fire
        release_pending = release_frame = False
        if fire:
            fires.append(n)
        for key, value in (("s", s), ("floor", floor), ("noise", acc), ("above", above), ("squelch", squelch),
                           ("armed", armed), ("calm", calm), ("wait", wait), ("rise_at_open", rise_at_open)):
            out[key][n] = value
    return out, fires


def test_noise_floor(model):
    print("burst detector on noise against an integer and a float version")
    # the model runs on its own defaults, which must be the register reset values the integer version uses
    config = register_defaults()
    for level, raise_squelch in NOISE_LEVELS:
        rng = np.random.default_rng(SEED + 8 + int(level) + raise_squelch)
        streams = {}
        for channel in range(16):
            noise = rng.normal(0, level / np.sqrt(2), (NOISE_SAMPLES, 2))
            # odd channels start with the front end's 16 zero periods after an enable
            if channel % 2:
                noise[:16] = 0
            streams[channel] = (np.clip(np.round(noise), -2048, 2047).astype(np.int64),
                                np.zeros(NOISE_SAMPLES, dtype=np.int64))
        name = f"noise{int(level)}" + ("_squelch" if raise_squelch else "")
        squelch = {"squelch_open": config["squelch_open"] + raise_squelch,
                   "squelch_close": config["squelch_close"] + raise_squelch}
        out, _ = run_backend(model, name, streams, ["--squelch-open", squelch["squelch_open"],
                                                    "--squelch-close", squelch["squelch_close"]])
        mf = parse_rows(out["mf"], 5)
        trace = parse_rows(out["detector"], 9)
        bursts = parse_rows(out["bursts"], 4)
        reference = dict(config, **squelch)
        label = f"{level:.0f} LSB rms" + (f", squelch levels +0x{raise_squelch:X}" if raise_squelch else "")
        same = True
        crossings = float_crossings = float_fires = open_samples = 0
        below = above = 0.0
        for channel in range(16):
            rows = mf[:, 0] == channel
            mine = trace[rows]
            p = log_power_reference(mf[rows, 3], mf[rows, 4], mf[rows, 2])
            expected, fires = burst_detect_reference(p, False, reference)
            same = same and np.array_equal(mine[:, 1], p) and np.array_equal(mine[:, 2], expected["s"]) \
                and np.array_equal(mine[:, 3], expected["floor"]) and np.array_equal(mine[:, 4], expected["noise"]) \
                and np.array_equal(mine[:, 5], expected["above"]) and np.array_equal(mine[:, 6], expected["squelch"]) \
                and np.array_equal(mine[:, 7], expected["armed"]) and np.array_equal(mine[:, 8], expected["calm"])
            check(np.all(mine[:64, 4] == 0), f"{label}, channel {channel}: floor 0 until the seed starts")
            check(mine[128, 3] == int(np.sum(p[64:128])) // 64,
                  f"{label}, channel {channel}: seeded floor is the mean log power of samples 65 to 128")
            check(not np.any(mine[:128, 5]), f"{label}, channel {channel}: no ramp condition in the warm-up")
            crossings += int(np.sum(mine[129:, 5] & ~mine[128:-1, 5]))
            open_samples += int(np.sum(mine[128:, 6]))

            # float version on the same matched filter output, levels in log2 units
            value = (mf[rows, 3] + 1j * mf[rows, 4]) * 2.0 ** mf[rows, 2]
            floats = {}
            float_fires += len(fm.burst_detect(value, ramp_delta=config["ramp_delta"] / 256,
                                               noise_shift=config["noise_shift"],
                                               squelch_open=squelch["squelch_open"] / 256,
                                               squelch_close=squelch["squelch_close"] / 256,
                                               squelch_hang=config["squelch_hang"], trace=floats))
            float_above = floats["short"] > floats["floor"] + config["ramp_delta"] / 256
            float_crossings += int(np.sum(float_above[129:] & ~float_above[128:-1]))
            agree = (floats["squelch"] == mine[:, 6].astype(bool))[128:]
            if np.all(agree):
                gap = floats["floor"][128:] - mine[128:, 3] / 256
                below = max(below, gap.max())
                above = max(above, -gap.min())
        samples = 16 * NOISE_SAMPLES
        print(f"  {label}: {bursts.shape[0]} false starts and {crossings} ramp crossings in {samples} samples, "
              f"squelch open in {open_samples / (16 * (NOISE_SAMPLES - 128)):.0%} after the warm-up, float version "
              f"{float_fires} and {float_crossings}, bit-true floor from {below:.4f} below to {above:.4f} above it")
        check(same, f"{label}: detector figures equal the integer version sample for sample")
        check(bursts.shape[0] == 0, f"{label}: no false burst start after the warm-up")
        check(float_fires == 0, f"{label}: none in the float version either")
        # with the squelch open the floor is frozen at its seed and a crossing cannot fire, so crossings
        # count only where the squelch stayed closed
        if open_samples == 0:
            check(crossings == 0 and float_crossings == 0, f"{label}: no ramp crossing after the warm-up")
        check(below <= FLOAT_FLOOR_BELOW and above <= FLOAT_FLOOR_ABOVE,
              f"{label}: bit-true floor within the log approximation of the float floor")


def test_burst_firing(model):
    print("burst detector firing rule on noise steps against the integer version")
    # The squelch never opens and no candidate can pass the largest sync threshold, so every sample arms the
    # channel and no release reaches the detector: the calm spell alone decides which rise fires.
    config = register_defaults()
    squelch = {"squelch_open": 0xFFFF, "squelch_close": 0xFFFF}
    rng = np.random.default_rng(SEED + 10)
    base = 2.0
    # a step of 54 dB, so that a rise can follow a part spell without a sample in the band
    levels = {"burst": base * 10 ** (20 / 20), "step": base * 10 ** (54 / 20), "band": base * 10 ** (10 / 20),
              "gap": base}
    streams = {}
    for channel in range(FIRING_CHANNELS):
        parts = [rng.normal(0, base / np.sqrt(2), (400, 2))]
        cycle = 0
        while sum(part.shape[0] for part in parts) < FIRING_SAMPLES:
            # a rise after gaps of 20 to 80 samples, every third gap split by the band
            segments = [("burst" if cycle % 4 == 0 else "step", int(rng.integers(60, 200)))]
            gap = 20 + (7 * cycle + 11 * channel) % 61
            if cycle % 3 == 2:
                segments += [("gap", gap), ("band", int(rng.integers(5, 40))), ("gap", int(rng.integers(5, 40)))]
            else:
                segments.append(("gap", gap))
            parts += [rng.normal(0, levels[kind] / np.sqrt(2), (length, 2)) for kind, length in segments]
            cycle += 1
        noise = np.concatenate(parts)[:FIRING_SAMPLES]
        streams[channel] = (np.clip(np.round(noise), -2048, 2047).astype(np.int64),
                            np.zeros(FIRING_SAMPLES, dtype=np.int64))
    out, _ = run_backend(model, "firing", streams, ["--squelch-open", squelch["squelch_open"],
                                                   "--squelch-close", squelch["squelch_close"],
                                                   "--sync-threshold", 511])
    mf = parse_rows(out["mf"], 5)
    trace = parse_rows(out["detector"], 9)
    bursts = parse_rows(out["bursts"], 4)
    counters = {tuple(line.split()[:2]): int(line.split()[2]) for line in out["counters"]}
    reference = dict(config, **squelch)
    same = True
    fired = held = partial = 0
    for channel in range(FIRING_CHANNELS):
        rows = mf[:, 0] == channel
        mine = trace[rows]
        p = log_power_reference(mf[rows, 3], mf[rows, 4], mf[rows, 2])
        expected, fires = burst_detect_reference(p, False, reference)
        columns = ("s", "floor", "noise", "above", "squelch", "armed", "calm")
        same = same and all(np.array_equal(mine[:, 2 + k], expected[key]) for k, key in enumerate(columns))
        starts = bursts[bursts[:, 0] == channel, 3]
        check(np.array_equal(starts, fires), f"channel {channel}: burst starts at the samples the rule fires "
                                             f"({starts.size} against {len(fires)})")
        check(counters[("locks", str(channel))] == 0, f"channel {channel}: no lock, so no release")
        fired += len(fires)
        # rises of an armed channel that the calm spell holds back
        above = expected["above"].astype(bool)
        rise = above[1:] & ~above[:-1]
        armed_before = expected["armed"][:-1].astype(bool)
        calm_before = expected["calm"][:-1]
        held += int(np.sum(rise & armed_before & (calm_before < CALM_SPELL)))
        partial += int(np.sum(rise & armed_before & (calm_before > 0) & (calm_before < CALM_SPELL)))
    print(f"  {fired} burst starts, {held} rises of an armed channel held back by the calm spell, {partial} of "
          f"them after a spell of 1 to 15 samples")
    check(same, "detector figures, calm included, equal the integer version sample for sample")
    check(fired >= 20, "the noise steps fire the detector at least 20 times")
    check(held >= 20, "the calm spell holds back at least 20 rises")


# p is 1536 for the noise (i = 8) and 6656 for the burst (i = 1024, exponent 3), so the floor stays at 1536 and
# s first exceeds the threshold of 2752 on the burst's first sample, with 2816
HEADER_DUE_SAMPLES = 360
HEADER_DUE_RAMP = 200


def test_header_due(model):
    print("burst detector ramps at a frame's first sample and at a due header check")
    config = register_defaults()
    ramp = HEADER_DUE_RAMP
    size = HEADER_DUE_SAMPLES
    # Every channel is armed from sample 128 on by its closed squelch, with a complete calm spell. The quiet count
    # stays under the bridge time up to the ramp, so an arming from outside a frame is dropped when the frame
    # opens. Each case gives its ramp sample, the samples with the frame open and with a header due, and then
    # what the rules give: the fires, the waits and the rises on an arming from outside the open frame.
    cases = [
        ("ramp outside a frame", ramp, [], [], [ramp], [], []),
        ("ramp on the first sample with the frame open", ramp, range(ramp, size), [], [], [], [ramp]),
        # the wait keeps the arming and the spell for the lock, which then drops the arming
        ("ramp with a header due, then a lock", ramp, range(ramp + 1, size), [ramp - 1, ramp], [], [ramp],
         [ramp + 1]),
        # the ramp is taken on the first sample after the failed check, still above the threshold
        ("ramp with a header due, then a failed check", ramp, [], range(ramp - 1, ramp + 2), [ramp + 2],
         [ramp, ramp + 1], []),
        # the frame opens on sample 150 and drops the arming, and the bridge rule arms the channel again on
        # sample 255, its 256th with the squelch closed
        ("bridged ramp in a frame", 300, range(150, size), [], [300], [], []),
    ]
    check(config["bridge_time"] == 256, "the traces are laid out for a bridge time of 256 samples")
    frame = np.zeros((size, len(cases)), dtype=bool)
    due = np.zeros((size, len(cases)), dtype=bool)
    lines = []
    for channel, (_, _, open_samples, due_samples, *_) in enumerate(cases):
        frame[list(open_samples), channel] = True
        due[list(due_samples), channel] = True
    frame_mask = frame.astype(np.int64) @ (1 << np.arange(len(cases)))
    due_mask = due.astype(np.int64) @ (1 << np.arange(len(cases)))
    for n in range(size):
        if n == 0 or frame_mask[n] != frame_mask[n - 1]:
            lines.append(f"frame 0x{frame_mask[n]:04x}")
        if n == 0 or due_mask[n] != due_mask[n - 1]:
            lines.append(f"header-due 0x{due_mask[n]:04x}")
        for channel, case in enumerate(cases):
            lines.append(f"{channel} {n % 256} 3 1024 0" if n >= case[1] else f"{channel} {n % 256} 0 8 0")
    path = model.work / "header_due.mf.txt"
    path.write_text("\n".join(lines) + "\n")
    out, _ = model.run("burst-detect", "header_due", ["--mf", path, "--enable", hex((1 << len(cases)) - 1)],
                       ["detector"])
    trace = parse_rows(out["detector"], 20)
    check(trace.shape[0] == size * len(cases), "a detector line for every sample")
    for channel, (name, start, _, _, fires, waits, rises) in enumerate(cases):
        mine = trace[trace[:, 0] == channel]
        p = np.where(np.arange(size) >= start, 6656, 1536)
        expected, reference_fires = burst_detect_reference(p, frame[:, channel], config,
                                                           header_due=due[:, channel])
        above = np.flatnonzero(expected["above"])
        check(above.size == size - start and above[0] == start,
              f"{name}: s is above the threshold from the ramp sample {start} on")
        columns = ("s", "floor", "noise", "above", "squelch", "armed", "calm")
        same = mine.shape[0] == size and np.array_equal(mine[:, 1], p) and \
            all(np.array_equal(mine[:, 2 + k], expected[key]) for k, key in enumerate(columns)) and \
            np.array_equal(np.flatnonzero(mine[:, 17]), reference_fires) and \
            np.array_equal(mine[:, 18], expected["wait"]) and np.array_equal(mine[:, 19], expected["rise_at_open"])
        check(same, f"{name}: detector figures and flags equal the integer version sample for sample")
        check(reference_fires == fires, f"{name}: the integer version fires on {fires} ({reference_fires})")
        check(list(np.flatnonzero(mine[:, 17])) == fires, f"{name}: the model fires on {fires}")
        check(list(np.flatnonzero(expected["wait"])) == waits, f"{name}: the ramp waits on {waits}")
        check(list(np.flatnonzero(expected["rise_at_open"])) == rises,
              f"{name}: a rise on an arming from outside the frame on {rises}")
        check(all(expected["calm"][n] == CALM_SPELL and expected["armed"][n] for n in waits),
              f"{name}: armed with calm at 16 after every wait")
        check(not any(expected["armed"][n] for n in rises), f"{name}: the arming is dropped at the frame's open")


def test_life_cycle(model):
    print("burst life cycle: one burst start per burst at the default registers")
    # 60 LSB keeps the noise under SQUELCH_CLOSE, and the bursts open the squelch
    for es_n0_db in (17.0, 20.0, 25.0):
        rng = np.random.default_rng(SEED + 9 + int(es_n0_db))
        offsets = list(rng.uniform(-600, 600, 16))
        streams, truth = make_bursts(rng, offsets, es_n0_db, [300] * 16, amplitude=60.0)
        out, _ = run_backend(model, f"life{int(es_n0_db)}", streams)
        bursts = parse_rows(out["bursts"], 4)
        counters = {tuple(line.split()[:2]): int(line.split()[2]) for line in out["counters"]}
        again = aborted = 0
        for channel, info in truth.items():
            first_sync = (fg.RAMP_SYMBOLS + fg.RRC_SPAN / 2 + info["delay"] + info["lead"]) * 4 + 16
            end = first_sync + 4 * info["frame"].phases.size
            starts = bursts[bursts[:, 0] == channel, 3]
            again += int(np.any((starts > first_sync) & (starts < end)))
            aborted += counters[("aborted", str(channel))]
        print(f"  Es/N0 {es_n0_db:.0f} dB: {again} of 16 bursts started again inside the frame, {aborted} frames aborted, "
              f"{bursts.shape[0]} burst starts in all")
        check(again == 0, f"Es/N0 {es_n0_db:.0f} dB: a running burst never fires again")
        check(aborted == 0, f"Es/N0 {es_n0_db:.0f} dB: no frame aborted without a gap of the bridge time")


def test_float_receiver():
    print("float receiver on clean bursts")
    rng = np.random.default_rng(SEED + 5)
    for length, offset in [(1, 0.0), (300, 600.0), (1000, -600.0), (2000, 500.0)]:
        frame = fg.Frame(length, 4, 77, payload_seed=int(rng.integers(0, 2 ** 31)), first_phase=5)
        delay = float(rng.uniform(0, 1))
        baseband = fg.burst(frame, delay=delay, offset_hz=offset, es_n0_db=30.0, rng=rng,
                            carrier_phase=1.0, lead_symbols=100, tail_symbols=10)
        mf = fm.matched_filter(baseband)
        # the float detector has no frame sync to disarm it, so take the ramp's own start
        first_sync = (fg.RAMP_SYMBOLS + fg.RRC_SPAN / 2 + delay + 100) * 4 + fm.MF_COEF.size // 2
        fires = [n for n in fm.burst_detect(mf, start_index=fm.MF_COEF.size) if n <= first_sync]
        label = f"{length} bytes at {offset:+.0f} Hz"
        if not check(len(fires) > 0, f"float: {label} detected"):
            continue
        result = fm.receive(mf, fires[-1], threshold=10.0)
        got = result["frame"]
        if not check(got is not None, f"float: {label} locks"):
            continue
        check(got["length"] == length and got["frame_type"] == 4 and got["sequence"] == 77, f"float: {label} header")
        check(got["payload"] == frame.payload and not any(got["failed"]), f"float: {label} payload")
        hz = got["frequency"] * fg.SYMBOL_RATE / (2 * np.pi)
        check(abs(hz - offset) < 20, f"float: {label} frequency {hz:.1f} Hz")


def test_float_diversity():
    print("float receiver with two antennas")
    rng = np.random.default_rng(SEED + 12)
    cases = [("equal branches", (0.0, 0.0), (0.0, 0.0), (3, None, (0, 1))),
             ("B 20 dB noisier", (0.0, 0.0), (0.0, 20.0), (3, 1, (6, 7))),
             ("B zero", (0.0, 0.0), (None, None), (1, 0, (0,))),
             ("A zero", (None, None), (0.0, 0.0), (2, 0, (0,))),
             ("B noise only", (0.0, 0.0), (None, 0.0), (3, None, (0, 1)))]
    for k, (name, branch_a, branch_b, expected) in enumerate(cases):
        offset = [600.0, -600.0, 500.0, -500.0, 0.0][k]
        frame = fg.Frame(300, 2, k, payload_seed=int(rng.integers(0, 2 ** 31)), first_phase=k)
        delay = float(rng.uniform(0, 1))
        branches = [fg.Branch(*branch_a, rng.uniform(0, 2 * np.pi)), fg.Branch(*branch_b, rng.uniform(0, 2 * np.pi))]
        rows, _ = fg.diversity_burst(frame, branches, delay=delay, offset_hz=offset, es_n0_db=30.0, rng=rng,
                                     lead_symbols=100, tail_symbols=10)
        lanes = [fm.matched_filter(row * 100, 2.0 ** -14) for row in rows]
        first_sync = (fg.RAMP_SYMBOLS + fg.RRC_SPAN / 2 + delay + 100) * 4 + fm.MF_COEF.size // 2
        fires = [(n, w) for n, w in fm.burst_detect_diversity(lanes, (fm.MF_COEF.size, fm.MF_COEF.size))
                 if n <= first_sync]
        label = f"float, {name} at {offset:+.0f} Hz"
        if not check(len(fires) > 0, f"{label}: detected"):
            continue
        start, weights = fires[-1]
        check(weights.mask == expected[0] and weights.shift in expected[2]
              and (expected[1] is None or weights.shifted == expected[1]), f"{label}: weights {tuple(weights)}")
        result = fm.receive_diversity(lanes, start, weights, threshold=10.0)
        got = result["frame"]
        if not check(got is not None, f"{label}: locks"):
            continue
        check(got["payload"] == frame.payload and not any(got["failed"]), f"{label}: payload")
        check(got["weights"] == weights, f"{label}: the frame keeps the burst's weights")
        for a, branch in enumerate((branch_a, branch_b)):
            if branch == (None, None):
                check(got["power"][a] == 0, f"{label}: antenna {'AB'[a]} at zero has power 0")
        hz = got["frequency"] * fg.SYMBOL_RATE / (2 * np.pi)
        check(abs(hz - offset) < 20, f"{label}: frequency {hz:.1f} Hz")

    # with antenna B disabled the chain is the single-antenna one, whatever B carries
    for k in range(3):
        frame = fg.Frame(100, 1, k, payload_seed=k, first_phase=k)
        delay = float(rng.uniform(0, 1))
        rows, _ = fg.diversity_burst(frame, [fg.Branch(0.0, 0.0, 1.0), fg.Branch(0.0, 0.0, 2.0)], delay=delay,
                                     offset_hz=300.0, es_n0_db=14.0, rng=rng, lead_symbols=100, tail_symbols=10)
        lanes = [fm.matched_filter(row, 1.0) for row in rows]
        single = fm.burst_detect(lanes[0], start_index=fm.MF_COEF.size)
        fires = fm.burst_detect_diversity(lanes, (fm.MF_COEF.size, None))
        same = single == [n for n, _ in fires] and all(w == fm.Weights() for _, w in fires)
        if same and single:
            expected = fm.receive(lanes[0], single[-1])
            got = fm.receive_diversity(lanes, single[-1], fires[-1][1])
            same = all(np.array_equal(expected[key], got[key])
                       for key in ("bases", "mu", "timing", "theta", "frequency", "corrected", "sector"))
            same = same and np.array_equal(expected["symbols"], got["symbols"][0])
            frames = [r["frame"] for r in (expected, got)]
            if frames[1] is not None:
                frames[1] = {key: value for key, value in frames[1].items() if key not in ("power", "weights")}
            same = same and (frames[0] is None) == (frames[1] is None)
            if same and frames[0] is not None:
                same = frames[0].keys() == frames[1].keys() and all(
                    np.array_equal(frames[0][key], frames[1][key]) if isinstance(frames[0][key], np.ndarray)
                    else frames[0][key] == frames[1][key] for key in frames[0])
        check(same and single, f"float: antenna B disabled gives the single-antenna chain exactly (burst {k})")


def header_sectors(length, frame_type, sequence, payload_bits=(1, 0)):
    return fg.bits_to_dphases(np.concatenate([fg.header_bits(length, frame_type, sequence), payload_bits]))


def header_angles(truth, f_frame, wrong, toward, rng, weak=()):
    """Differential angles of 14 header symbols, the symbols in `wrong` just across the edge
    towards `toward[j]` (+1 or -1), so that they are decided one sector off and their second
    choice is the sent sector. The symbols in `weak` lie inside their sectors but nearer an
    edge than any wrong one, the others well inside."""
    inside = rng.uniform(-0.25, 0.25, truth.size) * np.pi / 8
    theta = f_frame + truth * np.pi / 4 + inside
    for j in wrong:
        theta[j] = f_frame + truth[j] * np.pi / 4 + toward[j] * np.pi / 8 * rng.uniform(1.1, 1.4)
    for j in weak:
        theta[j] = f_frame + truth[j] * np.pi / 4 + rng.choice([-1, 1]) * np.pi / 8 * rng.uniform(0.92, 0.99)
    return theta


def oracle_check(decided, theta, f_frame):
    """The header check written out pattern by pattern with the frame generator's CRC.

    Returns the passing header bits (40) or None.
    """
    offset = (theta - f_frame) / (np.pi / 4) - decided
    offset = (offset + 4) % 8 - 4
    second = (decided + np.where(offset >= 0, 1, -1)) % 8
    edge = 0.5 - np.abs(offset)
    bits = fg.dphases_to_bits(decided)
    eligible = []
    for j in range(14):
        changed = np.flatnonzero(fg.dphases_to_bits(second[j:j + 1]) != bits[3 * j:3 * j + 3]) + 3 * j
        if changed.size == 1 and changed[0] < 40:
            eligible.append(j)
    weakest = sorted(eligible, key=lambda j: (edge[j], -j))[:4]

    def crc_good(candidate):
        header = fg.dphases_to_bits(candidate)[:40]
        return fg.crc16(fg.bits_to_bytes(header[:24])) == fg.bits_to_int(header[24:40])

    if crc_good(decided):
        return bits[:40]
    patterns = [[j] for j in eligible] + [[a, b] for k, a in enumerate(eligible) for b in eligible[k + 1:]]
    patterns += [list(triple) for triple in itertools.combinations(weakest, 3)]
    passing = []
    for pattern in patterns:
        candidate = decided.copy()
        candidate[pattern] = second[pattern]
        if crc_good(candidate):
            passing.append(fg.dphases_to_bits(candidate)[:40])
    return passing[0] if len(passing) == 1 else None


def same_header(got, expected):
    if got is None or expected is None:
        return got is None and expected is None
    return np.array_equal(fm.sector_bits(got)[:40], expected)


def test_float_retry():
    print("float header decision against the frame frequency and retry over second choices")
    rng = np.random.default_rng(SEED + 6)
    truth = header_sectors(1, 2, 0x35)
    sent = fm.sector_bits(truth)

    # frame frequency from the sync residuals alone, whatever the estimate
    unit = 2 * np.pi / 65536
    offsets = rng.uniform(-0.4, 0.4, 16)
    theta = np.concatenate([np.zeros(4), fm.SYNC_WORD * np.pi / 4 + 3745 * unit + offsets])
    for estimate in (3745, 3745 - 8192, -2000):
        got = fm.frame_frequency(theta, theta.size - 1, estimate * unit) / unit
        expected = 3745 + offsets.mean() / unit
        check(abs(got - expected) <= 0.01, f"float: frame frequency {got:.1f} units with the estimate at {estimate}, "
                                           f"expected the mean residual {expected:.1f}")

    # a clean header passes as decided
    f_frame = 0.3
    theta = header_angles(truth, f_frame, [], {}, rng)
    decided, up, distance = fm.header_decision(theta, f_frame)
    check(np.array_equal(decided, truth), "float: a clean header is decided as sent")
    got = fm.header_check(decided, up, distance)
    check(got is not None and np.array_equal(got, truth), "float: a clean header passes as decided")

    # one wrong symbol at every position and edge, its second choice the sent sector
    for j in range(14):
        for toward in (1, -1):
            theta = header_angles(truth, f_frame, [j], {j: toward}, rng)
            decided, up, distance = fm.header_decision(theta, f_frame)
            bits = fm.sector_bits(decided)
            got = fm.header_check(decided, up, distance)
            label = f"float: symbol {j} one sector off towards {toward:+d}"
            if not check(got is not None, f"{label} passes"):
                continue
            got_bits = fm.sector_bits(got)
            check(np.array_equal(got_bits[:40], sent[:40]), f"{label}: header repaired")
            check(np.array_equal(got_bits[40:], bits[40:]), f"{label}: payload bits as decided")

    # second choices only for a strong candidate
    check(fm.sync_strong(12.0) and not fm.sync_strong(np.nextafter(12.0, 0.0)),
          "float: |C| of exactly 12 is strong and the next value below is not")
    direction = 2 * np.pi / 64
    for turn, strong in ((0, True), (14, True), (18, False)):
        sync = fm.SYNC_WORD * np.pi / 4 + 0.3
        sync[[1, 9]] += turn * direction
        sync[[6, 14]] -= turn * direction
        magnitude = abs(fm.sync_correlation(sync)[0])
        check(abs(magnitude - (12 + 4 * np.cos(turn * direction))) < 1e-9 and fm.sync_strong(magnitude) == strong,
              f"float: four sync symbols turned by {turn} directions give |C| {magnitude:.3f}, strong {strong}")
    gate_rng = np.random.default_rng(SEED + 8)
    theta = header_angles(truth, f_frame, [5], {5: 1}, gate_rng)
    decided, up, distance = fm.header_decision(theta, f_frame)
    check(fm.header_check(decided, up, distance, strong=False) is None,
          "float: a weak candidate with one wrong symbol is refused")
    got = fm.header_check(decided, up, distance, strong=True)
    check(got is not None and np.array_equal(got, truth), "float: a strong candidate with the same header is repaired")
    theta = header_angles(truth, f_frame, [], {}, gate_rng)
    got = fm.header_check(*fm.header_decision(theta, f_frame), strong=False)
    check(got is not None and np.array_equal(got, truth), "float: a weak candidate with a clean header passes")

    # two wrong symbols at every pair of positions
    refused = 0
    for a, b in itertools.combinations(range(14), 2):
        toward = {a: int(rng.choice([-1, 1])), b: int(rng.choice([-1, 1]))}
        theta = header_angles(truth, f_frame, [a, b], toward, rng)
        decided, up, distance = fm.header_decision(theta, f_frame)
        got = fm.header_check(decided, up, distance)
        expected = oracle_check(decided, theta, f_frame)
        label = f"float: symbols {a} and {b} one sector off"
        check(same_header(got, expected), f"{label}, as the written-out check decides")
        if expected is None or not np.array_equal(expected, sent[:40]):
            refused += 1
    print(f"  {91 - refused} of 91 double errors repaired")
    check(refused <= 2, "float: nearly every double error is repaired")

    # three wrong symbols, repaired when they are among the four weakest (symbol 13 is left out,
    # because its error can lie in the payload bits alone)
    counts = {"weakest": [0, 0], "not weakest": [0, 0]}
    for triple in itertools.combinations(range(13), 3):
        for kind in counts:
            toward = {j: int(rng.choice([-1, 1])) for j in triple}
            weak = []
            if kind == "not weakest":
                weak = [int(j) for j in rng.choice([j for j in range(13) if j not in triple], size=2, replace=False)]
            theta = header_angles(truth, f_frame, list(triple), toward, rng, weak)
            if kind == "not weakest":
                # one wrong symbol lies deeper across its edge than the two weak ones are near theirs
                for k, j in enumerate(triple):
                    theta[j] = f_frame + truth[j] * np.pi / 4 + toward[j] * np.pi / 8 * (1.5 if k == 0 else 1.01)
            decided, up, distance = fm.header_decision(theta, f_frame)
            got = fm.header_check(decided, up, distance)
            expected = oracle_check(decided, theta, f_frame)
            check(same_header(got, expected), f"float: symbols {triple} one sector off, {kind}, "
                                              "as the written-out check decides")
            counts[kind][0] += 1
            counts[kind][1] += expected is not None and np.array_equal(expected, sent[:40])
    print(f"  triple errors repaired: among the four weakest {counts['weakest'][1]} of {counts['weakest'][0]}, "
          f"with one outside them {counts['not weakest'][1]} of {counts['not weakest'][0]}")
    check(counts["weakest"][1] >= 0.9 * counts["weakest"][0], "float: most triples among the weakest are repaired")
    check(counts["not weakest"][1] == 0, "float: no triple with a symbol outside the four weakest is repaired")

    # a tie in the distance goes to the newer symbol
    distance = np.full(14, 0.3)
    distance[[2, 5, 7, 9, 11]] = [0.01, 0.02, 0.05, 0.05, 0.05]
    check(fm.weakest(distance, np.arange(14)) == [2, 5, 11, 9], "float: a tie for the weakest goes to the newer symbol")

    # random headers with up to four wrong symbols against the written-out check
    outcomes = {"repaired": 0, "refused": 0, "wrong": 0}
    for case in range(400):
        fields = (int(rng.integers(1, 2001)), int(rng.integers(0, 16)), int(rng.integers(0, 256)))
        truth_case = header_sectors(*fields, payload_bits=rng.integers(0, 2, 2))
        wrong = [int(j) for j in rng.choice(14, size=int(rng.integers(0, 5)), replace=False)]
        weak = [int(j) for j in rng.choice([j for j in range(14) if j not in wrong], size=int(rng.integers(0, 3)),
                                           replace=False)]
        f_case = float(rng.uniform(-np.pi / 8, np.pi / 8))
        theta = header_angles(truth_case, f_case, wrong, {j: int(rng.choice([-1, 1])) for j in wrong}, rng, weak)
        decided, up, distance = fm.header_decision(theta, f_case)
        got = fm.header_check(decided, up, distance)
        expected = oracle_check(decided, theta, f_case)
        check(same_header(got, expected), f"float: random header {case} with {len(wrong)} wrong symbols "
                                          "as the written-out check decides")
        if got is None:
            outcomes["refused"] += 1
        elif np.array_equal(fm.sector_bits(got)[:40], fm.sector_bits(truth_case)[:40]):
            outcomes["repaired"] += 1
        else:
            outcomes["wrong"] += 1
    print(f"  random headers: {outcomes['repaired']} repaired, {outcomes['refused']} refused, "
          f"{outcomes['wrong']} taken with other header bits")

    # two passing pairs with different header bits are refused
    found = False
    for sequence in range(256):
        one = header_sectors(1, 2, sequence)
        full = fg.dphases_to_bits(one)
        header = full[:40]
        flipped = {}
        for j in range(14):
            for step in (1, -1):
                moved = fg.dphases_to_bits([(one[j] + step) % 8])
                flipped[j, step] = 3 * j + int(np.flatnonzero(moved != full[3 * j:3 * j + 3])[0])
        for symbols in itertools.combinations(range(14), 4):
            for steps in itertools.product((1, -1), repeat=4):
                bits = [flipped[j, step] for j, step in zip(symbols, steps)]
                if max(bits) >= 40:
                    continue
                other = header.copy()
                other[bits] ^= 1
                if fg.crc16(fg.bits_to_bytes(other[:24])) != fg.bits_to_int(other[24:]):
                    continue
                # the first two symbols decided one step off, the last two with the step as second choice
                decided = one.copy()
                up = rng.integers(0, 2, 14).astype(bool)
                for k, (j, step) in enumerate(zip(symbols, steps)):
                    if k < 2:
                        decided[j] = (one[j] + step) % 8
                        up[j] = step == -1
                    else:
                        up[j] = step == 1
                theta = f_frame + (decided + np.where(up, 0.3, -0.3)) * np.pi / 4
                again, again_up, distance = fm.header_decision(theta, f_frame)
                check(np.array_equal(again, decided) and np.array_equal(again_up, up),
                      "float: two passing pairs, header decided as constructed")
                check(oracle_check(decided, theta, f_frame) is None, "float: the written-out check refuses two pairs")
                check(fm.header_check(decided, up, distance) is None, "float: two passing pairs are refused")
                found = True
                break
            if found:
                break
        if found:
            break
    check(found, "float: a header with two passing pairs exists")


def test_payload_corrections(model):
    print("payload unit and RS decoder against reedsolo")
    rng = np.random.default_rng(SEED + 3)
    lines = []
    expected = []
    for channel, length in enumerate([1, 249, 700, 2000]):
        frame = fg.Frame(length, channel, 10 + channel, payload_seed=int(rng.integers(0, 2 ** 31)))
        coded = bytearray(frame.coded)
        start = 0
        for size in fg.codeword_lengths(length):
            n = size + fg.RS_PARITY
            errors = int(rng.integers(0, 6))
            for position in rng.choice(n, size=errors, replace=False):
                coded[start + position] ^= int(rng.integers(1, 256))
            start += n
        payload, corrected, failed = fg.rs_decode_payload(bytes(coded), length)
        bits = fg.scramble(fg.bytes_to_bits(bytes(coded)), frame.seed)
        lines.append(f"OPEN {channel} {1000 + channel} {length} {frame.frame_type} {frame.sequence} 100 -200 3000")
        for k in range(0, bits.size, 3):
            group = bits[k:k + 3]
            value = int("".join(str(b) for b in group), 2)
            lines.append(f"BITS {channel} {group.size} {value} {int(k + 3 >= bits.size)}")
        expected.append((channel, length, payload, corrected, failed))
    path = model.work / "payload.tokens.txt"
    path.write_text("\n".join(lines) + "\n")
    out, _ = model.run("payload", "payload", ["--frame-tokens", path], ["records", "counters"])
    records = parse_records(out["records"])
    check(len(records) == len(expected), "one record per frame")
    for (channel, length, payload, corrected, failed), record in zip(expected, records):
        _, _, header, data = record
        label = f"channel {channel} ({length} bytes)"
        mask = sum(1 << i for i, f in enumerate(failed) if f)
        # reedsolo counts every corrected position, parity included, as the decoder's count does
        check(data == payload, f"{label}: payload as reedsolo decodes it")
        check(header["failed"] == mask, f"{label}: failed codewords {header['failed']:#x}, reedsolo {mask:#x}")
        check(header["corrected"] == sum(c for c, f in zip(corrected, failed) if not f),
              f"{label}: corrected bytes {header['corrected']}, reedsolo {sum(corrected)}")
        check(header["status"] == (8 if mask else 0), f"{label}: status bit 3 exactly when a codeword failed")
        check(header["time_stamp"] == 1000 + channel and header["frequency"] == -200 and header["timing"] == 100
              and header["power"] == 3000, f"{label}: header estimates from the frame open")


def test_frame_sync_agreement(model):
    print("bit-true frame sync against the float frame frequency and header check")
    rng = np.random.default_rng(SEED + 7)
    lead, sync_end = 5, 1 + 5 + fg.RAMP_SYMBOLS + len(fg.SYNC_WORD) - 1
    unit = 2 * np.pi / 65536
    lines, bursts = [], []
    for n in range(2400):
        channel = n % 16
        length, frame_type, sequence = int(rng.integers(1, 2001)), int(rng.integers(0, 16)), int(rng.integers(0, 256))
        bits = np.concatenate([fg.header_bits(length, frame_type, sequence), rng.integers(0, 2, 62)])
        sent = np.concatenate([rng.integers(0, 8, lead), np.zeros(fg.RAMP_SYMBOLS, dtype=np.int64), fg.SYNC_WORD,
                               fg.bits_to_dphases(bits)])
        offset = rng.uniform(-4050, 4050)
        # phase noise of about 15 dB, so that many headers need their second choices
        angle = sent * 8192 + offset + rng.normal(0, 2500, sent.size)
        # every fourth sync word has four symbols turned by 101 degrees, |C| of about 10.9, a candidate at
        # threshold 320 that is not strong
        if n % 4 == 3:
            turned = lead + fg.RAMP_SYMBOLS + np.array([1, 6, 9, 14])
            angle[turned] += np.array([1, -1, 1, -1]) * 18 * 1024
        estimate = offset + 8192 * rng.integers(-1, 2) + rng.normal(0, 150, sent.size)
        diff_phase = np.concatenate([[0], wrap16(np.round(angle))])
        frequency = np.concatenate([[0], wrap16(np.round(estimate))])
        decided = ((diff_phase - frequency + 4096) % 65536) // 8192
        for k in range(diff_phase.size):
            lines.append(f"{channel} {int(k == 0)} 0 {fm.SECTOR_TO_GRAY[decided[k]]} {diff_phase[k]} {frequency[k]} "
                         f"{k} {n}")
        bursts.append((channel, diff_phase, frequency))
    path = model.work / "frame_sync.decisions.txt"
    path.write_text("\n".join(lines) + "\n")
    out, _ = model.run("frame-sync", "frame_sync", ["--decisions", path, "--sync-threshold", 320], ["frame-tokens"])

    # the OPEN token of each burst, found by the burst number in its power field, and its first payload bits
    opens = {}
    tokens = out["frame-tokens"]
    for k, line in enumerate(tokens):
        fields = line.split()
        if fields[0] == "OPEN":
            opens[int(fields[8])] = (int(fields[6]), int(fields[3]), int(fields[4]), int(fields[5]), int(fields[7]),
                                     int(tokens[k + 1].split()[3]))
    compared = skipped = retried = triples = refused = gated = 0
    for n, (channel, diff_phase, frequency) in enumerate(bursts):
        theta, f = diff_phase * unit, frequency * unit
        mine = opens.get(n)
        f_frame = fm.frame_frequency(theta, sync_end, f[sync_end])
        sectors, up, distance = fm.header_decision(theta[sync_end + 1:sync_end + 15], f_frame)
        magnitude = abs(fm.sync_correlation(theta[sync_end - 15:sync_end + 1])[0])
        header = fm.header_check(sectors, up, distance, strong=fm.sync_strong(magnitude))
        float_bits = None if header is None else fm.sector_bits(header)
        float_lock = float_bits is not None and fm.parse_header(float_bits)[3]
        ungated = fm.header_check(sectors, up, distance, strong=True)
        ungated_lock = ungated is not None and fm.parse_header(fm.sector_bits(ungated))[3]
        # The bit-true model rounds phases to 64 units. Bursts are left out when a header symbol lies within
        # 128 units of an edge or 64 of its sector's centre (where its second choice turns), when the fourth
        # and fifth weakest symbols are within 128 units of each other, when |C| lies within 0.5 of the
        # strong limit or 0.3 of the candidate threshold (the bit-true directions are 64 a turn), or when
        # another candidate locked.
        ordered = np.sort(distance[fm.second_choices(sectors, up)[1] < 40])
        unclear = (distance.min() < 128 * unit or (fm.SECTOR / 2 - distance).min() < 64 * unit
                   or ordered[4] - ordered[3] < 128 * unit or abs(magnitude - fm.STRONG_SYNC) < 0.5
                   or magnitude < 10.3 or (mine is not None and mine[0] != sync_end))
        if unclear:
            skipped += 1
            continue
        compared += 1
        retried += float_lock and not np.array_equal(header, sectors)
        triples += float_lock and np.count_nonzero(header != sectors) == 3
        refused += not float_lock
        gated += ungated_lock and not float_lock
        if not check((mine is not None) == float_lock,
                     f"frame sync: burst {n} locks {mine is not None}, float {float_lock}"):
            continue
        if mine is None:
            continue
        fields = fm.parse_header(float_bits)[:3]
        check(mine[1:4] == fields, f"frame sync: burst {n} header {mine[1:4]}, float {fields}")
        gap = abs(int(wrap16(mine[4] - round(f_frame / unit))))
        check(gap <= 48, f"frame sync: burst {n} f_frame {mine[4]} within 48 of the float {f_frame / unit:.0f}")
        check(mine[5] == 2 * float_bits[40] + float_bits[41], f"frame sync: burst {n} first payload bits as the float")
    print(f"  {compared} bursts compared, {skipped} near an edge left out, {retried} locked through second choices "
          f"({triples} of them a triple), {refused} refused, {gated} of them only because the candidate was not strong")
    check(compared >= 600 and retried >= 200 and triples >= 5 and refused >= 20 and gated >= 50,
          "frame sync: enough bursts of each kind compared")


def read_ser_point(name="ser_point.txt"):
    values = {}
    for line in (pathlib.Path(__file__).resolve().parents[2] / "dv/tests/cases" / name).read_text().splitlines():
        line = line.split("#", 1)[0].strip()
        if line:
            key, value = line.split(None, 1)
            values[key] = value
    return values


def test_ser_agreement(model, antennas=1):
    point = read_ser_point("ser_point.txt" if antennas == 1 else "ser_point_diversity.txt")
    print(f"bit-true symbol error rate at the float model's SER point with {antennas} antenna(s)")
    es_n0_db = float(point["es_n0_db"])
    float_ser = float(point["ser"])
    errors = counted = missing = slipped = 0
    for run in range(SER_RUNS):
        rng = np.random.default_rng(SEED + 100 + run + 50 * (antennas - 1))
        offsets = [500.0 if c % 2 else -500.0 for c in range(16)]
        # At 100 LSB the noise stays under SQUELCH_CLOSE, and the floor plus RAMP_DELTA lies above
        # SQUELCH_OPEN, so the squelch opens before the ramp fires and the channel cannot re-arm inside
        # the burst (see the life cycle check).
        length = int(point["frame_bytes"])
        options = ["--ramp-delta", point["ramp_delta"]]
        if antennas == 1:
            streams, truth = make_bursts(rng, offsets, es_n0_db, [length] * 16, amplitude=100.0)
        else:
            # The noise stays at its level of the single-antenna point. At 100 LSB it would lie 3 dB
            # higher, close enough to SQUELCH_CLOSE that the squelch, which closes only when both
            # antennas are below that level, stays open on most channels and they never arm.
            single = float(read_ser_point()["es_n0_db"])
            channels = [((0.0, 0.0), (0.0, 0.0), offset, length) for offset in offsets]
            streams, truth = make_diversity_bursts(rng, channels, es_n0_db,
                                                   amplitude=100.0 * 10 ** ((es_n0_db - single) / 20))
            options += ["--ant-enable", "0xFFFFFFFF"]
        out, _ = run_backend(model, f"ser{run}_{antennas}", streams, options)
        bursts = parse_rows(out["bursts"], 4)
        symbols = parse_rows(out["symbols"], 8)
        decisions = parse_rows(out["decisions"], 8)
        for channel, info in truth.items():
            frame = info["frame"]
            starts = bursts[bursts[:, 0] == channel]
            first_sync = (fg.RAMP_SYMBOLS + fg.RRC_SPAN / 2 + info["delay"] + info["lead"]) * 4 + 16
            before = np.flatnonzero(starts[:, 3] <= first_sync)
            sym = symbols[symbols[:, 0] == channel]
            dec = decisions[decisions[:, 0] == channel]
            heads = np.flatnonzero(sym[:, 1] == 1)
            # the stream of the latest start before the sync; its symbol 0 lies 13 to 16 periods before the start
            match = [] if before.size == 0 else \
                [n for n in range(heads.size) if 13 <= (starts[before[-1], 1] - sym[heads[n], 2]) % 256 <= 16]
            if not match:
                missing += 1
                continue
            start = starts[before[-1]]
            low = heads[match[-1]]
            high = heads[match[-1] + 1] if match[-1] + 1 < heads.size else sym.shape[0]
            sym, dec = sym[low:high], dec[low:high]
            bases = start[3] - (start[1] - sym[0, 2]) % 256 + np.concatenate([[0], np.cumsum(np.diff(sym[:, 2]) % 256)])
            index = np.round((bases + (sym[:, 6] & 0x3FFF) / 16384 - 16) / 4 - fg.RRC_SPAN / 2 - info["delay"]
                             - info["lead"]).astype(np.int64)
            last_sync = np.flatnonzero(index == fg.RAMP_SYMBOLS + len(fg.SYNC_WORD) - 1)
            if last_sync.size == 0 or last_sync[0] < 16:
                missing += 1
                continue
            j = last_sync[0]
            # every symbol's whole-sector shift against the frame frequency, as the payload gets it
            f_frame = frame_frequency(dec[j - 15:j + 1, 4])
            shifts = ((f_frame - dec[:, 5] + 4096) % 65536) >> 13
            sent = (frame.phases[1:] - frame.phases[:-1]) % 8
            keep = (np.arange(index.size) >= 1) & (index >= fg.RAMP_SYMBOLS) & (index < frame.phases.size)
            decided = (np.argsort(fm.SECTOR_TO_GRAY)[dec[keep, 3]] - shifts[keep]) % 8
            wrong = decided != sent[index[keep] - 1]
            if np.convolve(wrong, np.ones(64), mode="valid").max() > 32:
                slipped += 1
                continue
            errors += int(wrong.sum())
            counted += int(wrong.size)
    ser = errors / max(counted, 1)
    print(f"  Es/N0 {es_n0_db} dB: bit-true SER {ser:.4e} ({errors}/{counted}), float {float_ser:.4e}, "
          f"{missing} bursts not found, {slipped} slipped")
    check(missing == 0, "every burst found")
    check(counted >= 100000, "at least 10^5 symbols counted")
    check(abs(ser / float_ser - 1) <= SER_AGREEMENT, f"bit-true SER within {SER_AGREEMENT:.0%} of the float figure")


def test_speed(model):
    print("statistical run of 2x10^4 symbols")
    rng = np.random.default_rng(SEED + 4)
    symbols = 0
    streams = {}
    for channel in range(4):
        parts_m, parts_e = [], []
        while sum(p.shape[0] for p in parts_m) < 4 * 5500:
            frame = fg.Frame(600, 1, 1, payload_seed=int(rng.integers(0, 2 ** 31)))
            baseband = fg.burst(frame, delay=float(rng.uniform(0, 1)), offset_hz=500.0, es_n0_db=17.0, rng=rng,
                                lead_symbols=LEAD_SYMBOLS, tail_symbols=10)
            pad = (-baseband.size) % 16
            baseband = np.concatenate([baseband, fg.add_noise(np.zeros(pad, dtype=complex), 17.0, 4, rng)])
            m, e = block_quantize(baseband * 150.0)
            parts_m.append(m)
            parts_e.append(e)
            symbols += frame.phases.size
        streams[channel] = (np.concatenate(parts_m), np.concatenate(parts_e))
    path = model.work / "speed.cf.txt"
    write_boundary(path, streams)
    _, elapsed = model.run("backend", "speed", ["--cf", path, "--enable", "0xf"], ["records"])
    print(f"  {symbols} burst symbols in {elapsed:.2f} s")
    check(symbols >= 20000, "the run holds at least 2x10^4 symbols")
    check(elapsed < SPEED_LIMIT_S, f"the run takes {elapsed:.1f} s, less than {SPEED_LIMIT_S} s")


# Erasure decoding

ERASURE_SETTINGS = [0x540, 0x541, 0x381, 0x1F1, 0x501, 0x2A1, 0x0A1, 0x7C1]
RS_CODEC = reedsolo.RSCodec(fg.RS_PARITY, nsize=fg.RS_N, fcr=0, prim=0x11D, generator=2, c_exp=8)


def erasure_settings(value):
    """ERASURE_CTRL as the register stores it: MAX of 0 kept as 1 and above 5 as 5."""
    return fm.ErasureSettings(bool(value & 1), (value >> 4) & 15, min(max((value >> 8) & 7, 1), 5))


def spec_margin(c):
    """Sector, margin and side of a 16-bit corrected angle, as the Design specification states them."""
    a = (int(c) + 4096) % 65536
    o = a % 8192
    up = o >= 4096
    e = 8192 - o if up else o
    return a >> 13, min(15, e >> 8), up, e


def parse_counters(lines):
    """Per-channel counters by (name, channel); the block-wide ones have '-' for the channel."""
    rows = (line.split() for line in lines)
    return {(name, int(channel)): int(count) for name, channel, count in rows if channel != "-"}


def plain_miscorrects(word, sent):
    """Whether reedsolo's errors-only decode takes the word to a codeword other than the sent one."""
    try:
        _, full, _ = RS_CODEC.decode(bytes(word))
    except reedsolo.ReedSolomonError:
        return False
    return bytes(full) != bytes(sent)


def check_records_against_float(records, expected, label):
    """Records of the bit-true payload unit against the float decode of the same bits, by channel and time stamp."""
    by_stamp = {(header["channel"], header["time_stamp"]): (header, data) for _, _, header, data in records}
    agreed = 0
    for stamp, (decoded, length) in expected.items():
        if stamp not in by_stamp:
            check(False, f"{label}: frame {stamp} has a record")
            continue
        header, data = by_stamp[stamp]
        failed = sum(1 << i for i, f in enumerate(decoded.failed) if f)
        corrected = sum(c for c, f in zip(decoded.corrected, decoded.failed) if not f)
        got = (data, header["failed"], header["corrected"], header["status"], header["length"])
        want = (decoded.payload, failed, corrected, decoded.status, length)
        agreed += check(got == want, f"{label}: frame {stamp} record (failed {header['failed']:#x}, corrected "
                        f"{header['corrected']}, status {header['status']:#x}), float (failed {failed:#x}, "
                        f"corrected {corrected}, status {decoded.status:#x})")
    return agreed


def bits_tokens(channel, bits, reliability):
    """BITS lines of three bits each, the first bit on air in the top bit with its reliability in the top field."""
    lines = []
    for k in range(0, len(bits), 3):
        group = [int(b) for b in bits[k:k + 3]]
        value = int("".join(str(b) for b in group), 2)
        fields = [int(r) for r in reversed(reliability[k:k + 3])] + [0] * (3 - len(group))
        lines.append(f"BITS {channel} {len(group)} {value} {int(k + 3 >= len(bits))} "
                     + " ".join(str(r) for r in fields))
    return lines


def weight_seven_codeword(n, rng):
    """A codeword of length n and weight 7: one data byte and its six parity bytes."""
    while True:
        data = bytearray(n - fg.RS_PARITY)
        data[int(rng.integers(0, n - fg.RS_PARITY))] = int(rng.integers(1, 256))
        word = RS_CODEC.encode(bytes(data))
        if sum(1 for b in word if b) == 7:
            return bytes(word)


def corrupt_codeword(word, rng, kind):
    """Received bytes and byte reliabilities of one codeword for a scenario of the erasure tests.

    Low reliabilities lie between 0 and 13 so that every threshold tried takes some of them,
    and some of the low bytes are right.
    """
    n = len(word)
    cap = fg.RS_PARITY - fm.check_syndromes(n)
    received = bytearray(word)
    reliability = np.full(n, 15, dtype=np.int64)
    order = rng.permutation(n)
    if kind == "conflict" and cap >= 4:
        # four bytes of a weight-7 codeword added: three away from it, four from the sent word
        other = weight_seven_codeword(n, rng)
        support = [i for i in range(n) if other[i]]
        chosen = list(rng.choice(support, size=4, replace=False))
        for i in chosen:
            received[i] ^= other[i]
            reliability[i] = int(rng.integers(0, 3))
        return bytes(received), reliability
    if kind == "erased":
        wrong = int(rng.integers(max(1, cap - 2), cap + 1))
        extra = int(rng.integers(0, (cap - wrong) // 2 + 1))
    elif kind == "errors":
        wrong, extra = 0, int(rng.integers(1, 4))
    elif kind == "heavy":
        wrong, extra = int(rng.integers(2, 6)), int(rng.integers(1, 4))
    else:
        wrong, extra = 0, 0
    decoys = int(rng.integers(0, 3))
    for i in order[:wrong]:
        received[i] ^= int(rng.integers(1, 256))
        reliability[i] = int(rng.integers(0, 4 if kind == "erased" else 14))
    for i in order[wrong:wrong + extra]:
        received[i] ^= int(rng.integers(1, 256))
        reliability[i] = int(rng.integers(13, 16))
    for i in order[wrong + extra:wrong + extra + decoys]:
        reliability[i] = int(rng.integers(2, 14))
    return bytes(received), reliability


def test_float_erasure():
    print("float erasure decoding: reliability rule, candidate lists, decodes and selection")
    # the examples of the Design specification, section Erasure decoding
    margin, up = fm.symbol_margin([5000 / 65536 * 2 * np.pi])
    check((int(margin[0]), bool(up[0])) == (3, False), "float: c = 5000 gives margin 3 with up clear")
    check(fm.bit_reliabilities([2], [5], [True]).tolist() == [15, 15, 5],
          "float: final sector 2, margin 5, up set gives reliability {15, 15, 5}")
    byte_reliability = np.full(40, 15)
    byte_reliability[[4, 9, 17, 30]] = [6, 2, 6, 2]
    check(fm.candidate_list(byte_reliability, fm.ErasureSettings(True, 8, 3)) == [(9, 2), (30, 2), (4, 6)],
          "float: the example list (9, 2), (30, 2), (4, 6)")

    # every 16-bit angle against the integer rule; the float angle of an exact step edge may fall just below it
    angles = np.arange(65536)
    margin, up = fm.symbol_margin(np.angle(np.exp(2j * np.pi * angles / 65536)))
    sector = np.floor((np.angle(np.exp(2j * np.pi * angles / 65536)) + np.pi / 8) / (np.pi / 4)).astype(int) % 8
    rule = np.array([spec_margin(c) for c in angles])[:, :3]
    edge = np.array([((c + 4096) % 8192) % 256 == 0 for c in angles])
    same = (margin == rule[:, 1]) & (up == rule[:, 2].astype(bool)) & (sector == rule[:, 0])
    check(np.all(same | edge), f"float: margin, side and sector of every angle off an exact step edge follow the "
          f"integer rule ({np.count_nonzero(~same & ~edge)} differ)")
    check(np.all(np.abs(margin - rule[:, 1]) <= 1), "float: margins within one step on the step edges")
    # the weak bit: its Gray bit is the one that differs from the neighbour across the nearer edge
    for s in range(8):
        for side in (False, True):
            neighbour = (s + (1 if side else -1)) % 8
            flip = fm.SECTOR_TO_GRAY[s] ^ fm.SECTOR_TO_GRAY[neighbour]
            weak = int(fm.weak_bits([s], [side])[0])
            check(flip == 1 << (2 - weak), f"float: weak bit of sector {s}, up {side}")

    # candidate lists against sorting, which the insertion rule must give
    rng = np.random.default_rng(SEED + 20)
    for _ in range(300):
        n = int(rng.integers(7, 256))
        values = rng.integers(0, 16, n)
        settings = fm.ErasureSettings(True, int(rng.integers(0, 16)), int(rng.integers(1, 6)))
        want = sorted(((int(r), i) for i, r in enumerate(values) if r < settings.threshold))[:settings.maximum]
        got = fm.candidate_list(values, settings)
        if not check(got == [(i, r) for r, i in want], "float: candidate list is the F least reliable below T"):
            break
    check(fm.candidate_list(values, fm.ErasureSettings(False, 15, 5)) == [], "float: no candidates when disabled")

    # errors-only decode against reedsolo, as release 1.1 decodes
    differ = 0
    for trial in range(1500):
        k = int(rng.integers(1, 250))
        word = bytearray(RS_CODEC.encode(bytes(rng.integers(0, 256, k, dtype=np.uint8))))
        for i in rng.choice(len(word), size=min(int(rng.integers(0, 8)), len(word)), replace=False):
            word[i] ^= int(rng.integers(1, 256))
        got = fm.decode_codeword(bytes(word), [0, 1, 2, 3, 4], False)
        try:
            _, full, errata = RS_CODEC.decode(bytes(word))
            want = (True, bytes(full), len(errata))
        except reedsolo.ReedSolomonError:
            want = (False, bytes(word), 0)
        differ += (got.good, got.data, got.corrected) != want or got.errata or got.conflict
    check(differ == 0, f"float: errors-only decode as reedsolo on 1500 words ({differ} differ)")

    # every errata pattern within 2e + f <= 6 - M(n) is corrected, as reedsolo's errata decode corrects it,
    # unless the errors-only decode miscorrects it, which makes a conflict
    differ = 0
    rows = {"errors-only": 0, "errata": 0, "conflict": 0}
    for trial in range(1500):
        k = int(rng.integers(1, 250))
        sent = bytes(RS_CODEC.encode(bytes(rng.integers(0, 256, k, dtype=np.uint8))))
        n = len(sent)
        cap = fg.RS_PARITY - fm.check_syndromes(n)
        f = int(rng.integers(0, cap + 1))
        e = int(rng.integers(0, (cap - f) // 2 + 1))
        where = [int(i) for i in rng.choice(n, size=f + e, replace=False)]
        word = bytearray(sent)
        for i in where[:f]:
            word[i] ^= int(rng.integers(0, 256))
        for i in where[f:]:
            word[i] ^= int(rng.integers(1, 256))
        got = fm.decode_codeword(bytes(word), where[:f], True)
        _, full, _ = RS_CODEC.decode(bytes(word), erase_pos=where[:f], only_erasures=False)
        wrong = sum(1 for a, b in zip(word, sent) if a != b)
        if plain_miscorrects(word, sent):
            differ += not (got.conflict and not got.good and got.data == bytes(word))
            rows["conflict"] += 1
            continue
        differ += not (got.good and got.data == sent == bytes(full) and got.corrected == wrong)
        rows["errata" if got.errata else "errors-only"] += 1
    check(differ == 0, f"float: 1500 errata patterns within the capacity decoded as expected ({differ} not)")
    print(f"  within the capacity: {rows['errors-only']} taken by the errors-only decode, {rows['errata']} by the "
          f"errata decode, {rows['conflict']} conflicts with an errors-only miscorrection")

    # the selection, one case per row
    sent = bytes(RS_CODEC.encode(bytes(rng.integers(0, 256, 249, dtype=np.uint8))))
    word = bytearray(sent)
    for i in (10, 20, 30):
        word[i] ^= 0x5A
    got = fm.decode_codeword(bytes(word), [1, 2, 3, 4, 5], True)
    check(got.good and not got.errata and got.data == sent, "float: errors-only succeeds, errata fails")
    got = fm.decode_codeword(bytes(word), [10, 20, 30, 40, 50], True)
    check(got.good and not got.errata and got.data == sent and got.corrected == 3,
          "float: both succeed with nesting roots, the errors-only correction")
    # two more errors, with values for which the errors-only decode fails rather than miscorrects
    while True:
        five = bytearray(word)
        for i in (40, 50):
            five[i] ^= int(rng.integers(1, 256))
        if not plain_miscorrects(five, sent):
            break
    word = five
    got = fm.decode_codeword(bytes(word), [10, 20, 30, 40, 50], True)
    check(got.good and got.errata and got.data == sent and got.corrected == 5, "float: errata correction of five")
    got = fm.decode_codeword(bytes(word), [10, 20], True)
    check(not got.good and not got.conflict and got.data == bytes(word), "float: both fail")
    other = weight_seven_codeword(255, rng)
    support = [i for i in range(255) if other[i]]
    word = bytearray(sent)
    for i in support[:4]:
        word[i] ^= other[i]
    got = fm.decode_codeword(bytes(word), support[:4], True)
    check(not got.good and got.conflict and not got.errata and got.data == bytes(word),
          "float: an errors-only miscorrection against an errata correction is a conflict")
    got = fm.decode_codeword(sent, [3, 4], True)
    check(got.good and got.corrected == 0 and not got.errata, "float: zero syndromes are good with no corrections")
    word = bytearray(sent)
    word[7] ^= 1
    got = fm.decode_codeword(bytes(word), [7, 100, 200, 250, 3], True)
    check(got.good and got.corrected == 1 and got.data == sent, "float: right erased bytes are not counted")

    # disabled, the frame decode is release 1.1's; enabled, low reliabilities mark the wrong bits
    weak_wrong = weak_total = strong_wrong = strong_total = 0
    for k in range(3):
        frame = fg.Frame(996, 3, k, payload_seed=int(rng.integers(0, 2 ** 31)), first_phase=k)
        delay = float(rng.uniform(0, 1))
        baseband = fg.burst(frame, delay=delay, offset_hz=500.0 if k % 2 else -500.0, es_n0_db=17.0, rng=rng,
                            carrier_phase=rng.uniform(0, 2 * np.pi), lead_symbols=100, tail_symbols=10)
        mf = fm.matched_filter(baseband)
        first_sync = (fg.RAMP_SYMBOLS + fg.RRC_SPAN / 2 + delay + 100) * 4 + fm.MF_COEF.size // 2
        fires = [n for n in fm.burst_detect(mf, start_index=fm.MF_COEF.size) if n <= first_sync]
        if not check(len(fires) > 0, f"float: noisy burst {k} detected"):
            continue
        result = fm.receive(mf, fires[-1])
        got = result["frame"]
        if not check(got is not None and got["length"] == 996, f"float: noisy burst {k} locks"):
            continue
        coded = bytes(np.packbits(fg.scramble(got["bits"][fm.HEADER_BITS:fm.HEADER_BITS + 8 * 1020],
                                              frame.seed).astype(np.uint8)))
        payload, corrected, failed = fg.rs_decode_payload(coded, 996)
        check((got["payload"], got["corrected"], got["failed"]) == (payload, corrected, failed)
              and not any(got["errata"]) and not any(got["conflict"]) and got["status"] == 8 * any(failed),
              f"float: noisy burst {k} decodes with erasures disabled as release 1.1")
        bits = np.asarray(got["bits"][fm.HEADER_BITS:fm.HEADER_BITS + 8 * 1020])
        reliability = np.asarray(got["reliability"][fm.HEADER_BITS:fm.HEADER_BITS + 8 * 1020])
        wrong = bits != frame.bits[fm.HEADER_BITS:fm.HEADER_BITS + 8 * 1020]
        weak_wrong += int(np.sum(wrong & (reliability <= 1)))
        weak_total += int(np.sum(reliability <= 1))
        strong_wrong += int(np.sum(wrong & (reliability == 15)))
        strong_total += int(np.sum(reliability == 15))
    weak, strong = weak_wrong / max(weak_total, 1), strong_wrong / max(strong_total, 1)
    print(f"  at 17 dB: bit error rate {weak:.3f} at reliability 0 or 1, {strong:.2e} at 15")
    check(weak > 20 * strong and weak_wrong >= 20, "float: bits of reliability 0 or 1 are wrong far more often")


def frame_jobs(rng, frames):
    """Frame tokens of noisy codewords, every frame on its own channel in turn and the channels interleaved.

    Returns the token lines and, by time stamp, the frame's length, type, sequence, bits and reliabilities.
    """
    streams, frames_by_stamp = {}, {}
    kinds = ["clean", "errors", "erased", "erased", "heavy", "conflict", "conflict"]
    for stamp, (length, channel) in enumerate(frames):
        frame = fg.Frame(length, int(rng.integers(0, 16)), int(rng.integers(0, 256)),
                         payload_seed=int(rng.integers(0, 2 ** 31)))
        received, reliability = bytearray(), []
        start = 0
        for k in fg.codeword_lengths(length):
            n = k + fg.RS_PARITY
            word, values = corrupt_codeword(frame.coded[start:start + n], rng, kinds[int(rng.integers(0, len(kinds)))])
            received += word
            reliability.append(values)
            start += n
        bits = fg.scramble(fg.bytes_to_bits(bytes(received)), frame.seed)
        # each byte's reliability on one of its bits, the others at that value or above
        byte_values = np.concatenate(reliability)
        bit_values = np.minimum(15, np.repeat(byte_values, 8) + rng.integers(0, 3, 8 * byte_values.size))
        bit_values[8 * np.arange(byte_values.size) + rng.integers(0, 8, byte_values.size)] = byte_values
        frames_by_stamp[channel, stamp] = (length, frame.frame_type, frame.sequence, bits, bit_values)
        lines = [f"OPEN {channel} {stamp} {length} {frame.frame_type} {frame.sequence} 100 -200 3000"]
        streams.setdefault(channel, []).append(lines + bits_tokens(channel, bits, bit_values))
    return streams, frames_by_stamp


def interleave(streams):
    """Token lines of every channel's frames, one token of each channel in turn."""
    queues = {c: [line for frame in frames for line in frame] for c, frames in streams.items()}
    lines = []
    while any(queues.values()):
        for c in sorted(queues):
            if queues[c]:
                lines.append(queues[c].pop(0))
    return lines


def test_erasure_jobs(model):
    print("payload unit and RS decoder with erasure decoding against the float decodes")
    rng = np.random.default_rng(SEED + 21)
    lengths = [1, 5, 6, 7, 8, 60, 68, 69, 70, 120, 249, 249, 249, 300, 700, 1000]
    frames = [(lengths[k % len(lengths)] if k < 64 else int(rng.integers(1, 250)), k % 16) for k in range(192)]
    streams, truth = frame_jobs(rng, frames)

    # noisy frames of the float chain, with their own bits and reliabilities
    for k in range(4):
        frame = fg.Frame(996, 5, k, payload_seed=int(rng.integers(0, 2 ** 31)), first_phase=k)
        delay = float(rng.uniform(0, 1))
        baseband = fg.burst(frame, delay=delay, offset_hz=-500.0, es_n0_db=17.0, rng=rng, lead_symbols=100,
                            tail_symbols=10, carrier_phase=rng.uniform(0, 2 * np.pi))
        mf = fm.matched_filter(baseband)
        first_sync = (fg.RAMP_SYMBOLS + fg.RRC_SPAN / 2 + delay + 100) * 4 + fm.MF_COEF.size // 2
        fires = [n for n in fm.burst_detect(mf, start_index=fm.MF_COEF.size) if n <= first_sync]
        got = fm.receive(mf, fires[-1])["frame"] if fires else None
        if not check(got is not None and got["length"] == 996, f"noisy float frame {k} locks"):
            continue
        count = 8 * 1020
        bits = got["bits"][fm.HEADER_BITS:fm.HEADER_BITS + count]
        values = got["reliability"][fm.HEADER_BITS:fm.HEADER_BITS + count]
        stamp = 1000 + k
        channel = 12 + k
        truth[channel, stamp] = (996, 5, k, bits, values)
        lines = [f"OPEN {channel} {stamp} 996 5 {k} 100 -200 3000"] + bits_tokens(channel, bits, values)
        streams[channel].append(lines)

    # a frame aborted inside its second codeword leaves nothing behind for the next frame of its channel
    aborted = fg.Frame(400, 1, 1, payload_seed=9)
    word, values = corrupt_codeword(aborted.coded[255:], rng, "erased")
    received = aborted.coded[:255] + word[:100]
    bits = fg.scramble(fg.bytes_to_bits(received), aborted.seed)
    low = np.repeat(np.where(np.arange(355) >= 255, 0, 15), 8)
    streams[0].insert(1, [f"OPEN 0 5000 400 1 1 100 -200 3000"] + bits_tokens(0, bits, low)[:-1] + ["ABORT 0"])
    lines = interleave(streams)
    path = model.work / "erasure_jobs.tokens.txt"
    path.write_text("\n".join(lines) + "\n")

    totals = {"errata": 0, "conflict": 0, "failed": 0, "zero": 0}
    for value in ERASURE_SETTINGS:
        settings = erasure_settings(value)
        label = f"ERASURE_CTRL {value:#05x}"
        out, _ = model.run("payload", f"erasure_jobs_{value:x}", ["--frame-tokens", path, "--erasure-ctrl", hex(value)],
                           ["records", "counters"])
        records = parse_records(out["records"])
        counters = parse_counters(out["counters"])
        expected = {}
        errata = conflict = failed = 0
        for stamp, (length, frame_type, sequence, bits, values) in truth.items():
            decoded = fm.decode_payload(bits, length, frame_type, sequence, values, settings)
            expected[stamp] = (decoded, length)
            errata += sum(decoded.errata)
            conflict += sum(decoded.conflict)
            failed += sum(decoded.failed)
            totals["zero"] += sum(1 for cw in decoded.codewords if cw["result"].good
                                  and 0 in cw["result"].values)
            if not settings.enable:
                payload, corrected, failed_rs = fg.rs_decode_payload(np.packbits(fg.scramble(
                    bits, fg.scrambler_seed(frame_type, sequence)).astype(np.uint8)).tobytes(), length)
                check((decoded.payload, decoded.corrected, decoded.failed) == (payload, corrected, failed_rs),
                      f"{label}: frame {stamp} decodes in the float model as reedsolo")
        agreed = check_records_against_float(records, expected, label)
        count = {name: sum(counters.get((name, c), 0) for c in range(16)) for name in ("errata_cw", "conflict")}
        check(count["errata_cw"] == errata and count["conflict"] == conflict,
              f"{label}: counters errata {count['errata_cw']} and conflicts {count['conflict']}, float {errata} "
              f"and {conflict}")
        cut = [header for _, _, header, _ in records if (header["channel"], header["time_stamp"]) == (0, 5000)]
        if check(len(cut) == 1, f"{label}: the aborted frame has its record"):
            check(cut[0]["status"] & 1 and cut[0]["payload_bytes"] == 249, f"{label}: closed as aborted after one "
                  "codeword")
        print(f"  {label}: {agreed} of {len(expected)} records agree, {errata} errata corrections, {conflict} "
              f"conflicts, {failed} failed codewords")
        totals["errata"] += errata
        totals["conflict"] += conflict
        totals["failed"] += failed
    check(totals["errata"] >= 40 and totals["conflict"] >= 20 and totals["failed"] >= 100 and totals["zero"] >= 5,
          f"erasure jobs: enough errata corrections, conflicts, failures and zero values ({totals})")


def decision_rows(lines):
    """Decisions with the margin and side, -1 where a line has none."""
    rows = [line.split() for line in lines]
    return np.array([[int(v) for v in row[:8]] + ([int(row[12]), int(row[13])] if len(row) >= 14 else [-1, -1])
                     for row in rows], dtype=np.int64).reshape(-1, 10)


def parse_frame_tokens(lines):
    """Frames of the frame sync by channel: the OPEN fields and the payload bits and reliabilities, in air order."""
    frames = {}
    for line in lines:
        fields = line.split()
        channel = int(fields[1])
        if fields[0] == "OPEN":
            frames.setdefault(channel, []).append({"open": [int(v) for v in fields[2:]], "bits": [], "reliability": []})
        elif fields[0] == "BITS" and channel in frames:
            count, value = int(fields[2]), int(fields[3])
            values = [int(v) for v in fields[5:8]] if len(fields) >= 8 else [15, 15, 15]
            for k in reversed(range(count)):
                frames[channel][-1]["bits"].append((value >> k) & 1)
                frames[channel][-1]["reliability"].append(values[k])
            frames[channel][-1]["unused"] = values[count:]
    return frames


def test_erasure_chain(model):
    print("bit-true chain with erasure decoding: margins, bit reliabilities and records against the float model")
    rng = np.random.default_rng(SEED + 22)
    offsets = [500.0 if c % 2 else -500.0 for c in range(16)]
    streams, truth = make_bursts(rng, offsets, 18.0, [1992] * 16, amplitude=100.0)
    setting = 0x5A1
    out, _ = run_backend(model, "erasure_chain", streams, ["--erasure-ctrl", hex(setting)])
    symbols = parse_rows(out["symbols"], 8)
    decisions = decision_rows(out["decisions"])
    records = parse_records(out["records"])
    counters = parse_counters(out["counters"])
    tokens = parse_frame_tokens(out["frame-tokens"])
    unit = 2 * np.pi / 65536

    # every decision's margin from its own corrected angle, by the rule
    corrected = (decisions[:, 4] - decisions[:, 5]) % 65536
    rule = np.array([spec_margin(c) for c in corrected]).reshape(-1, 4)
    check(np.all(decisions[:, 8] >= 0), "every decision carries a margin")
    check(np.array_equal(decisions[:, 3], fm.SECTOR_TO_GRAY[rule[:, 0]]), "decision bits are the sector of "
          "diff_phase - frequency")
    exact = np.array_equal(decisions[:, 8], rule[:, 1]) and np.array_equal(decisions[:, 9], rule[:, 2])
    check(exact, f"every margin and side follows the rule on diff_phase - frequency "
          f"({np.count_nonzero((decisions[:, 8] != rule[:, 1]) | (decisions[:, 9] != rule[:, 2]))} of "
          f"{decisions.shape[0]} differ)")
    print(f"  {decisions.shape[0]} decisions, margins {np.bincount(decisions[:, 8], minlength=16).tolist()}")

    # against the float detector on the bit-true symbols, where the frequency estimates agree within their
    # tolerance and the angle is clear of a step edge by the gap between the two corrected angles
    compared = within = 0
    for channel in truth:
        sym = symbols[symbols[:, 0] == channel]
        dec = decisions[decisions[:, 0] == channel]
        if not sym.size or not dec.size:
            continue
        sym = sym[np.flatnonzero(sym[:, 1] == 1)[-1]:]
        dec = dec[np.flatnonzero(dec[:, 1] == 1)[-1]:]
        got = (sym[:, 4] + 1j * sym[:, 5]) * 2.0 ** sym[:, 3]
        size = min(got.size, dec.shape[0])
        got, dec = got[:size], dec[:size]
        _, float_frequency, float_corrected, _ = fm.detect(got)
        margin, up = fm.symbol_margin(float_corrected)
        distance = np.abs(((float_corrected / unit + 4096) % 8192) - 4096)
        gap = np.abs((dec[:, 5] - np.round(float_frequency / unit) + 4096) % 8192 - 4096)
        guard = gap + DIFF_PHASE_TOLERANCE + 1
        step = np.abs(((distance + 128) % 256) - 128)
        clear = ((np.arange(size) >= 40) & (gap <= FREQUENCY_TOLERANCE) & (step > guard)
                 & (distance < 4096 - guard))
        compared += int(clear.sum())
        within += int(np.sum(clear & (margin == dec[:, 8]) & (up == dec[:, 9].astype(bool))))
    check(compared >= 10000 and within == compared, f"margins and sides agree with the float detector clear of the "
          f"step edges ({within} of {compared})")

    # bit reliabilities of the frame sync against the float frame sync on the bit-true decisions
    agreed = differed = 0
    for channel, info in truth.items():
        dec = decisions[decisions[:, 0] == channel]
        mine = tokens.get(channel, [])
        if not dec.size or not check(len(mine) == 1, f"channel {channel}: one frame"):
            continue
        first = np.flatnonzero(dec[:, 1] == 1)[-1]
        dec = dec[first:]
        distance = rule[decisions[:, 0] == channel][first:, 3]
        theta, frequency = wrap16(dec[:, 4]) * unit, wrap16(dec[:, 5]) * unit
        result = {"theta": theta, "frequency": frequency, "corrected": wrap16(dec[:, 4] - dec[:, 5]) * unit,
                  "sector": np.argsort(fm.SECTOR_TO_GRAY)[dec[:, 3]]}
        fm.frame_search(result, threshold=12.0)
        got = result["frame"]
        if not check(got is not None, f"channel {channel}: the float frame sync locks on the bit-true decisions"):
            continue
        bits = np.asarray(got["bits"][fm.HEADER_BITS:])
        values = np.asarray(got["reliability"][fm.HEADER_BITS:])
        theirs = mine[0]
        size = len(theirs["bits"])
        check(size >= 8 * 2040 and size <= bits.size and np.array_equal(theirs["bits"], bits[:size]),
              f"channel {channel}: payload bits as the float frame sync")
        size = min(size, bits.size)
        gap = np.asarray(theirs["reliability"][:size]) - values[:size]
        # Symbol 13's margin comes from the float f_frame, within 48 units of the bit-true one, and the float
        # angle of an exact step edge can fall just below it, so both may be a step apart.
        symbol = got["sync_symbol"] + 1 + (fm.HEADER_BITS + np.arange(size)) // 3
        edge = (np.arange(size) < 2) | (distance[np.minimum(symbol, distance.size - 1)] % 256 == 0)
        bad = np.flatnonzero((gap != 0) & ~(edge & (np.abs(gap) <= 1)))
        differed += bad.size
        agreed += size - bad.size
        check(bad.size == 0, f"channel {channel}: bit reliabilities as the float frame sync "
              f"({bad.size} differ, first at {bad[:3].tolist()})")
        check(theirs.get("unused", []) == [0] * len(theirs.get("unused", [])),
              f"channel {channel}: unused reliability fields of the last token 0")
    print(f"  bit reliabilities: {agreed} agree, {differed} differ")

    # records against the float decode of the frame sync's own bits and reliabilities
    settings = erasure_settings(setting)
    errata = conflict = 0
    expected = {}
    for channel, frames in tokens.items():
        for theirs in frames:
            length, frame_type, sequence = theirs["open"][1:4]
            decoded = fm.decode_payload(np.asarray(theirs["bits"]), length, frame_type, sequence,
                                        np.asarray(theirs["reliability"]), settings)
            expected[channel, theirs["open"][0]] = (decoded, length)
            errata += sum(decoded.errata)
            conflict += sum(decoded.conflict)
    agreed = check_records_against_float(records, expected, "chain")
    count = {name: sum(counters.get((name, c), 0) for c in range(16)) for name in ("errata_cw", "conflict")}
    check(count["errata_cw"] == errata and count["conflict"] == conflict,
          f"chain: counters errata {count['errata_cw']} and conflicts {count['conflict']}, float {errata} and "
          f"{conflict}")
    delivered = sum(1 for _, _, header, data in records if data == truth[header["channel"]]["frame"].payload)
    print(f"  {agreed} of {len(expected)} records agree, {errata} errata corrections, {conflict} conflicts, "
          f"{delivered} frames delivered right")
    check(errata >= 1, "chain: a codeword corrected by the errata decode")


# Canceller: the float model against the bit-true model on one stream

CANCEL_SOURCE = 2
CANCEL_VICTIM = 3
CANCEL_PERIOD_CYCLES = 1000
# The float canceller's output may differ from the bit-true one by the rounding of the leakage,
# the 12-bit sine table of the rotation and the rounding of every tap update, which the LMS
# carries on. We ask the difference to stay 30 dB under the leakage it removes.
CANCEL_TOLERANCE_DB = -30.0


def test_canceller_float(model, level_db=46.0, side=1, antennas=2):
    """The float canceller and the bit-true `canceller` command on the same boundary stream and tokens.

    A 200-byte source burst at level_db 25 kHz above (side +1) or below the victim, noise on
    both, no victim burst, both antennas. The tokens come from the float receiver with their
    mantissas rounded. The victim's frame sync is marked active over a stretch in the middle
    so that both steps and the rise detector are exercised. Every output sample, exponent,
    cancelled flag and step decision is compared, and the output values within the tolerance
    against the leakage.
    """
    import canceller as cn
    import canceller_study as cs

    print(f"canceller, float against bit-true, {level_db} dB, side {side:+d}, {antennas} antennas")
    rng = np.random.default_rng([SEED, 77, side % 3])
    source_frame = fg.Frame(200, 1, 7, payload_seed=int(rng.integers(0, 2 ** 31)))
    source = fg.Placed(source_frame, 100.3, 180.0, tuple(rng.uniform(0, 2 * np.pi, antennas)), level_db)
    es_n0 = 16.74
    periods = 4 * (100 + source_frame.phases.size + 60)
    streams = fg.adjacent_streams(periods, None, source, side, es_n0, cs.amplitude(es_n0), rng, antennas)
    settings = cn.Settings.from_design()
    tokens, _ = cs.source_tokens(settings, streams, antennas)
    # integer mantissas, and the arrival as the bit-true merge gives it: a token made by the source
    # sample of period p is seen by the victim's compute of period p (the source comes first)
    tokens = [t._replace(arrival=t.arrival - 1, y=tuple(complex(round(v.real), round(v.imag)) for v in t.y))
              for t in tokens]
    frame_from, frame_to = periods // 2, periods // 2 + 200
    slow_states = np.zeros(streams["victim"].shape[1], dtype=bool)
    slow_states[frame_from:frame_to] = True
    inc_s, inc_v = cs.increments(side)

    work = model.work
    cf_path, sym_path = work / "cancel_cf.txt", work / "cancel_symbols.txt"
    lines = []
    for p in range(periods):
        if p == frame_from:
            lines.append(f"frame 0x{1 << CANCEL_VICTIM:x}")
        if p == frame_to:
            lines.append("frame 0x0")
        for channel, key in ((CANCEL_SOURCE, "source_norm"), (CANCEL_VICTIM, "victim_norm")):
            fields = []
            for a in range(2):
                if a < antennas:
                    mi, mq, ex = (int(v[p]) for v in streams[key][a])
                else:
                    mi, mq, ex = 0, 0, 0
                fields += [ex, mi, mq]
            cycle = p * CANCEL_PERIOD_CYCLES + (0 if channel == CANCEL_SOURCE else 500)
            lines.append(f"{cycle} {channel} {p % 256} " + " ".join(str(v) for v in fields))
    cf_path.write_text("\n".join(lines) + "\n")
    sym_lines = []
    for t in tokens:
        lanes = []
        for a in range(2):
            y, e = (t.y[a], t.e[a]) if a < antennas else (0j, 0)
            lanes.append((e, int(y.real), int(y.imag)))
        produced = t.arrival
        sym_lines.append(f"{CANCEL_SOURCE} {int(t.burst_start)} {t.period % 256} {lanes[0][0]} {lanes[0][1]} {lanes[0][2]} "
                         f"0 0 {lanes[1][0]} {lanes[1][1]} {lanes[1][2]} 0 {(1 << antennas) - 1} 0 0 "
                         f"{t.slip} {t.ready % 256} {int(t.replay)} {int(t.squelch)} "
                         f"{produced * CANCEL_PERIOD_CYCLES}")
    sym_path.write_text("\n".join(sym_lines) + "\n")
    outputs, _ = model.run("canceller", "cancel_float", [
        "--cf", cf_path, "--symbols", sym_path, "--enable", f"0x{(1 << CANCEL_SOURCE) | (1 << CANCEL_VICTIM):x}",
        "--cancel-ctrl", f"{CANCEL_VICTIM}:{CANCEL_SOURCE}", "--cancel-step", f"{settings.fast},{settings.slow}",
        "--phase-inc", f"{CANCEL_SOURCE}={inc_s}", "--phase-inc", f"{CANCEL_VICTIM}={inc_v}"], ["cancel"])
    rows = [line.split() for line in outputs["cancel"] if line.strip() and not line.startswith("#")]
    rows = [[int(v, 0) for v in row] for row in rows if int(row[1]) == CANCEL_VICTIM]

    victim = [streams["victim_norm"][a] for a in range(antennas)]
    out_m, out_e, leak = cn.run_stream(settings, victim, tokens, slow_states, cs.dinc(side), antennas,
                                       slow_log=(slow_log := []))
    # the bit-true line of compute t is the output of period t + 1
    diff = 0.0
    power = 0.0
    exponent_mismatch = flag_mismatch = 0
    compared = 0
    for t, row in enumerate(rows[:periods - 1]):
        m = t + 1
        n = m - settings.delay
        for a in range(antennas):
            e_bt, i_bt, q_bt = row[3 + 3 * a:6 + 3 * a]
            value_bt = complex(i_bt, q_bt) * 2.0 ** e_bt
            value_fl = out_m[a, m] * 2.0 ** out_e[a, m]
            exponent_mismatch += e_bt != out_e[a, m]
            if n >= 0:
                diff += abs(value_bt - value_fl) ** 2
                power += abs(streams["leakage"][a, n]) ** 2
                compared += 1
        flag_mismatch += row[13] != slow_log[t]
    ratio_db = 10 * np.log10(diff / power) if power else float("nan")
    print(f"  {compared} output samples, difference {ratio_db:.1f} dB against the leakage, "
          f"{exponent_mismatch} exponents and {flag_mismatch} step decisions differ, "
          f"slow step on {sum(slow_log)} of {len(slow_log)} computes")
    check(len(rows) >= periods - 1, "the bit-true model gave a line for every victim compute")
    check(exponent_mismatch == 0, "the float and bit-true canceller outputs carry the same exponents")
    check(flag_mismatch == 0, "the float and bit-true cancellers take the same step decisions")
    check(ratio_db <= CANCEL_TOLERANCE_DB,
          f"the float canceller's output is within {CANCEL_TOLERANCE_DB} dB of the leakage of the bit-true one")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--model", type=pathlib.Path)
    parser.add_argument("--work", type=pathlib.Path)
    parser.add_argument("--life-cycle", action="store_true", help="run only the burst life cycle check")
    parser.add_argument("--float", action="store_true", help="run only the checks of the float model")
    parser.add_argument("--diversity", action="store_true", help="run only the checks with two antennas")
    parser.add_argument("--erasure", action="store_true", help="run only the checks of erasure decoding")
    parser.add_argument("--canceller", action="store_true", help="run only the checks of the canceller")
    args = parser.parse_args()
    if args.float:
        test_float_receiver()
        test_float_diversity()
        test_float_retry()
        test_float_erasure()
        return report()
    if args.model is None or args.work is None:
        parser.error("--model and --work are needed unless --float is given")
    model = Model(args.model, args.work)
    if args.life_cycle:
        test_life_cycle(model)
        return report()
    if args.diversity:
        test_backend_diversity(model)
        test_ser_agreement(model, antennas=2)
        return report()
    if args.canceller:
        test_canceller_float(model)
        test_canceller_float(model, level_db=40.0, side=-1, antennas=1)
        return report()
    if args.erasure:
        test_float_erasure()
        test_erasure_jobs(model)
        test_erasure_chain(model)
        return report()
    test_frontend(model)
    test_backend_units(model)
    test_backend_diversity(model)
    test_clean_frames(model)
    test_chain(model)
    test_ring_and_abort(model)
    test_noise_floor(model)
    test_burst_firing(model)
    test_header_due(model)
    test_float_receiver()
    test_float_diversity()
    test_float_retry()
    test_float_erasure()
    test_payload_corrections(model)
    test_erasure_jobs(model)
    test_erasure_chain(model)
    test_frame_sync_agreement(model)
    test_ser_agreement(model)
    test_ser_agreement(model, antennas=2)
    test_canceller_float(model)
    test_canceller_float(model, level_db=40.0, side=-1, antennas=1)
    test_speed(model)
    return report()


def report():
    if failures:
        print(f"FAIL: {len(failures)} checks of the models failed")
        return 1
    print("PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
