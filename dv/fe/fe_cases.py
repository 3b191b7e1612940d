#!/usr/bin/env python3
"""Stimulus and floating-point checks of the front-end tests.

    fe_cases.py gen --test channels --out build/fe_channels
    fe_cases.py check --test channels --dir build/fe_channels

gen writes case.txt (read by fe_sim), adc.bin and adc_b.bin (antennas A and
B) and plan.json. check reads the simulation dump and compares it with the
floating-point model.
"""

import argparse
import json
import pathlib
import sys

import numpy as np
from scipy import signal as sps

HERE = pathlib.Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parent / "pymodel"))

import float_model as fm  # noqa: E402
import framegen as fg  # noqa: E402

ADC_RATE = 25.2e6
NUM_CHANNELS = 16
WORDS_PER_PERIOD = 600
ADC_LIMIT = 32767

# Design specification, front end: the matched-filter output with period index
# q is centred on accepted word 600*q - 26098.5, and the channel-filter sample
# of period q leaves the normalization 16 periods after its filter output.
MF_CENTRE_OFFSET = 26098.5
NORMALIZATION_DELAY = 16

# The polyphase interpolator of the frame generator has an even length, so
# its output lags the ideal instant by half a word.
UPSAMPLER_LAG = 0.5

# Rounding noise of one step squared, per complex sample (both components)
ROUND_VAR = 2.0 / 12.0

# Allowance of the accuracy bound over the noise model, in dB
SNR_MARGIN_DB = 3.0

# Channel filter attenuation from 16.6 kHz (Frame format, Constant tables,
# Filter figures) and the measurement margin of the adjacent-channel test
CF_STOPBAND_DB = 70.2
CF_CIC_STOPBAND_DB = 70.9
REJECTION_MARGIN_DB = 3.0

# Gains of the chain at DC, from the specification's arithmetic
TUNER_GAIN = 32767 / 2 ** 17
CIC_GAIN = 150.0 ** 5 / 2 ** 32
CF_GAIN = sum(fm.CF_COEF) / 2 ** 20
MF_GAIN = sum(fm.MF_COEF) / 2 ** 14
CHAIN_GAIN = TUNER_GAIN * CIC_GAIN * CF_GAIN * MF_GAIN


def increment(hertz):
    return int(round(hertz / ADC_RATE * 2 ** 32)) % 2 ** 32


def centre(raster):
    return fg.channel_centre(raster)


# Signals at the ADC rate, float, complex

def tone(words, hertz, amplitude, phase=0.0, envelope=None):
    n = np.arange(words)
    x = amplitude * np.exp(1j * (2 * np.pi * hertz * n / ADC_RATE + phase))
    return x if envelope is None else x * envelope


def steps(words, levels):
    """Piecewise-constant envelope: levels is a list of (first word, amplitude)."""
    env = np.zeros(words)
    for start, level in levels:
        env[start:] = level
    return env


def placed(words, start, samples):
    out = np.zeros(words, dtype=complex)
    end = min(words, start + samples.size)
    if end > start:
        out[start:end] = samples[:end - start]
    return out


def burst(words, start, raster, amplitude, length, seed, offset_hz=0.0, delay=0.0, carrier_phase=0.0,
          frame_type=3, sequence=17):
    frame = fg.Frame(length=length, frame_type=frame_type, sequence=sequence, payload_seed=seed)
    x = fg.adc_burst(frame, centre(raster), delay=delay, offset_hz=offset_hz, carrier_phase=carrier_phase)
    return placed(words, start, amplitude * x)


def pulse(words, start, raster, amplitude, delay):
    """One RRC symbol whose peak is at word start + 2400 * (8 + delay) + UPSAMPLER_LAG."""
    baseband = fg.shape(np.array([1.0 + 0j]), fg.BACKEND_SPS, delay)
    return placed(words, start, amplitude * fg.to_adc_rate(baseband, centre(raster)))


def quantize(x):
    peak = max(np.abs(x.real).max(), np.abs(x.imag).max())
    if peak > ADC_LIMIT - 1:
        raise SystemExit(f"stimulus peak {peak:.0f} would clip the ADC")
    words = np.stack([np.round(x.real), np.round(x.imag)], axis=1).astype(np.int64)
    return words, peak


# Cases

def case_channels():
    # Past 256 periods, so the period index wraps
    words = 272 * WORDS_PER_PERIOD
    scale = 1.45
    # raster, kind, amplitude, offset Hz, extra
    plan = [
        (-504, "burst", 900, 0.0, dict(seed=11, start=0, length=2, delay=0.31)),
        (-503, "tone", 1500, 2100.0, {}),
        (503, "burst", 700, -180.0, dict(seed=12, start=3000, length=1, delay=0.77)),
        (502, "tone", 400, -6300.0, {}),
        (0, "tone", 2000, 350.0, {}),
        (1, "burst", 1100, 250.0, dict(seed=13, start=9000, length=3, delay=0.5)),
        (-1, "tone", 120, -7900.0, {}),
        (-250, "burst", 300, -420.0, dict(seed=14, start=1500, length=1, delay=0.05)),
        (-249, "tone", 2400, 4400.0, {}),
        (137, "burst", 1300, 90.0, dict(seed=15, start=6000, length=2, delay=0.62)),
        (138, "tone", 800, 0.0, {}),
        (-402, "tone", 1000, 8000.0, {}),
        (311, "burst", 150, 0.0, dict(seed=16, start=12000, length=1, delay=0.9)),
        (64, "tone", 1700, -1234.0, {}),
        (-77, "burst", 1000, 400.0, dict(seed=17, start=4500, length=2, delay=0.2)),
        (420, "tone", 60, 5000.0, {}),
    ]
    rng = np.random.default_rng(4242)
    x = np.zeros(words, dtype=complex)
    channels = []
    for ch, (raster, kind, amplitude, offset, extra) in enumerate(plan):
        a = amplitude * scale
        phase = rng.uniform(0, 2 * np.pi)
        if kind == "tone":
            x += tone(words, centre(raster) + offset, a, phase)
        else:
            x += burst(words, extra["start"], raster, a, extra["length"], extra["seed"], offset_hz=offset,
                       delay=extra["delay"], carrier_phase=phase, sequence=ch)
        channels.append(dict(channel=ch, raster=raster, kind=kind, amplitude=a, offset_hz=offset))
    return dict(words=x, channels=channels, increments=[increment(centre(c["raster"])) for c in channels])


# Adjacent-channel pairs: wanted raster, interferer offset from the wanted
# centre in Hz, interferer kind and amplitude. Every second channel is tuned
# to the interferer's own raster point.
ADJACENT_PAIRS = [
    (-400, 16600.0, "tone", 3700),
    (-300, -16600.0, "tone", 3700),
    (-200, 20000.0, "tone", 3700),
    (-100, -22000.0, "tone", 3700),
    (50, 25000.0, "burst", 2300),
    (150, -25000.0, "burst", 2300),
    (250, 29000.0, "tone", 3700),
    (350, 33400.0, "tone", 3700),
]
WANTED_AMPLITUDE = 37.0  # 40 dB below the interferer tones
ADJACENT_START = 6000


def case_adjacent():
    words = 150 * WORDS_PER_PERIOD
    rng = np.random.default_rng(5151)
    x = np.zeros(words, dtype=complex)
    components = {}
    channels = []
    increments = []
    for k, (raster, offset, kind, amplitude) in enumerate(ADJACENT_PAIRS):
        side = 1 if offset > 0 else -1
        wanted_ch, other_ch = 2 * k, 2 * k + 1
        # Weak wanted signal, a tone on even pairs and a burst on odd ones
        if k % 2 == 0:
            w = tone(words, centre(raster) + 700.0 * (k - 3), WANTED_AMPLITUDE, rng.uniform(0, 2 * np.pi))
        else:
            w = burst(words, 0, raster, WANTED_AMPLITUDE, 1, seed=30 + k, delay=0.4, sequence=k)
        if kind == "tone":
            env = steps(words, [(ADJACENT_START, amplitude)])
            i = tone(words, centre(raster) + offset, 1.0, rng.uniform(0, 2 * np.pi), env)
        else:
            i = burst(words, ADJACENT_START, raster + side, amplitude, 2, seed=40 + k, delay=0.1,
                      carrier_phase=rng.uniform(0, 2 * np.pi), sequence=k)
        x += w + i
        components[f"wanted_{wanted_ch}"] = w
        components[f"interferer_{wanted_ch}"] = i
        channels.append(dict(channel=wanted_ch, raster=raster, kind="wanted", interferer_offset_hz=offset,
                             interferer=kind, amplitude=amplitude))
        channels.append(dict(channel=other_ch, raster=raster + side, kind="interferer_channel"))
        increments += [increment(centre(raster)), increment(centre(raster + side))]
    return dict(words=x, channels=channels, increments=increments, components=components)


def case_power_step():
    words = 185 * WORDS_PER_PERIOD
    rng = np.random.default_rng(6161)
    x = np.zeros(words, dtype=complex)
    plan = [
        # exponent 0 to 7 and back
        (-300, 1500.0, [(0, 160), (20011, 29800), (50207, 160)]),
        # one exponent step up and down
        (100, -3000.0, [(0, 300), (62003, 600), (90001, 300)]),
        # two to three exponents
        (101, 0.0, [(0, 150), (65333, 1200)]),
        # step down into exponent 0
        (-120, 4100.0, [(0, 1000), (62450, 20)]),
        # a step inside a block, near the middle of a period
        (222, -500.0, [(0, 40), (30317, 320), (40500, 700), (44900, 60)]),
    ]
    channels = []
    increments = []
    for ch, (raster, offset, levels) in enumerate(plan):
        x += tone(words, centre(raster) + offset, 1.0, rng.uniform(0, 2 * np.pi), steps(words, levels))
        channels.append(dict(channel=ch, raster=raster, kind="step", levels=levels))
        increments.append(increment(centre(raster)))
    # A burst with its ramp, and quiet channels around
    ch = len(plan)
    x += burst(words, 70000, 400, 500.0, 1, seed=61, delay=0.3)
    channels.append(dict(channel=ch, raster=400, kind="burst"))
    increments.append(increment(centre(400)))
    for ch in range(len(channels), NUM_CHANNELS):
        raster = -480 + 60 * ch
        x += tone(words, centre(raster) + 200.0 * ch, 8.0, rng.uniform(0, 2 * np.pi))
        channels.append(dict(channel=ch, raster=raster, kind="tone"))
        increments.append(increment(centre(raster)))
    return dict(words=x, channels=channels, increments=increments)


TIMESTAMP_Q0 = 80
TIMESTAMP_BURST_START = 52000
# The frame generator puts the first symbol's peak 8 symbols into the burst
FIRST_SYMBOL = fg.RRC_SPAN // 2 * fg.BACKEND_SPS * WORDS_PER_PERIOD


def case_timestamp():
    words = 240 * WORDS_PER_PERIOD
    rng = np.random.default_rng(7171)
    x = np.zeros(words, dtype=complex)
    channels = []
    increments = []
    first_centre = WORDS_PER_PERIOD * TIMESTAMP_Q0 - MF_CENTRE_OFFSET
    delay = (first_centre - UPSAMPLER_LAG) / (4 * WORDS_PER_PERIOD) - fg.RRC_SPAN / 2
    for ch in range(NUM_CHANNELS):
        raster = -470 + 61 * ch
        shift = WORDS_PER_PERIOD * ch
        x += pulse(words, shift, raster, 1800.0, delay)
        x += burst(words, TIMESTAMP_BURST_START + shift, raster, 1000.0, 1, seed=70 + ch, delay=0.0,
                   carrier_phase=rng.uniform(0, 2 * np.pi), sequence=ch)
        channels.append(dict(channel=ch, raster=raster, pulse_centre=first_centre + shift,
                             burst_start=TIMESTAMP_BURST_START + shift,
                             first_symbol=TIMESTAMP_BURST_START + shift + FIRST_SYMBOL + UPSAMPLER_LAG))
        increments.append(increment(centre(raster)))
    return dict(words=x, channels=channels, increments=increments)


# Top level: one burst per channel at consecutive periods, with the noise and
# levels of the end-to-end case. The first ramp reaches the matched-filter
# output after the burst detector's warm-up of 128 samples.
RECORDS_FIRST_PERIOD = 80
RECORDS_AMPLITUDE = 26.0
RECORDS_ES_N0_DB = 46.0
RECORDS_DELAY = 0.3
LAST_SYNC_SYMBOL = fg.RAMP_SYMBOLS + len(fg.SYNC_WORD) - 1


def case_timestamp_records():
    rng = np.random.default_rng(7272)
    length = 1
    symbols = fg.frame_symbol_count(length)
    last_start = (RECORDS_FIRST_PERIOD + NUM_CHANNELS - 1) * WORDS_PER_PERIOD
    words = last_start + (symbols + fg.RRC_SPAN + 8) * fg.BACKEND_SPS * WORDS_PER_PERIOD
    samples = words // WORDS_PER_PERIOD + 1
    x = np.zeros(words, dtype=complex)
    channels = []
    increments = []
    for ch in range(NUM_CHANNELS):
        raster = -470 + 61 * ch
        frame = fg.Frame(length, frame_type=5, sequence=ch, payload_seed=90 + ch)
        baseband = fg.add_noise(np.zeros(samples, dtype=complex), RECORDS_ES_N0_DB, fg.BACKEND_SPS, rng)
        start = RECORDS_FIRST_PERIOD + ch
        signal = fg.burst(frame, fg.BACKEND_SPS, delay=RECORDS_DELAY, carrier_phase=rng.uniform(0, 2 * np.pi))
        baseband[start:start + signal.size] += signal[:samples - start]
        x += RECORDS_AMPLITUDE * fg.to_adc_rate(baseband, centre(raster))[:words]
        sync_word = (start + (LAST_SYNC_SYMBOL + fg.RRC_SPAN / 2 + RECORDS_DELAY) * fg.BACKEND_SPS) * \
            WORDS_PER_PERIOD + UPSAMPLER_LAG
        channels.append(dict(channel=ch, raster=raster, start_word=start * WORDS_PER_PERIOD, sync_word=sync_word,
                             length=length, frame_type=5, sequence=ch, payload=frame.payload.hex()))
        increments.append(increment(centre(raster)))
    return dict(words=x, channels=channels, increments=increments)


def case_reset():
    words = 190 * WORDS_PER_PERIOD
    rng = np.random.default_rng(8181)
    x = np.zeros(words, dtype=complex)
    increments = []
    channels = []
    for ch in range(NUM_CHANNELS):
        raster = int(rng.integers(-504, 504))
        x += tone(words, centre(raster) + rng.uniform(-8000, 8000), 300 + 120 * ch, rng.uniform(0, 2 * np.pi))
        increments.append(increment(centre(raster)))
        channels.append(dict(channel=ch, raster=raster))
    x += 900 * (rng.normal(size=words) + 1j * rng.normal(size=words))
    return dict(words=x, channels=channels, increments=increments)


def case_overrun():
    words = 120 * WORDS_PER_PERIOD
    rng = np.random.default_rng(9191)
    x = np.zeros(words, dtype=complex)
    increments = []
    channels = []
    for ch in range(NUM_CHANNELS):
        raster = -500 + 63 * ch
        x += tone(words, centre(raster) + rng.uniform(-6000, 6000), 250 + 90 * ch, rng.uniform(0, 2 * np.pi))
        increments.append(increment(centre(raster)))
        channels.append(dict(channel=ch, raster=raster))
    x += 500 * (rng.normal(size=words) + 1j * rng.normal(size=words))
    return dict(words=x, channels=channels, increments=increments)


def word_cycle(first, word):
    return first + (word * 100 + 6) // 7


def disabled_b(words, seed):
    """Antenna B words of a test that leaves antenna B disabled: strong tones and noise that must not show."""
    rng = np.random.default_rng(seed)
    x = 2000 * (rng.normal(size=words) + 1j * rng.normal(size=words))
    for raster in rng.integers(-504, 504, size=6):
        x += tone(words, centre(int(raster)) + rng.uniform(-5000, 5000), 3000.0, rng.uniform(0, 2 * np.pi))
    return x


# Both antennas: B on some channels only, enables changed in mid-stream, and a
# full-scale tone on B in channel 3 beside a weak A. Events are (paced word,
# cycles after it, lane, channel, on). They land between the tuner slots of
# one word and the next word, because the bit-true model takes one
# configuration per word (changes inside the slots are the unit test's part).
ANTENNAS_B_ENABLE = 0x5A5B
ANTENNAS_STRONG_CHANNEL = 3
ANTENNAS_EVENTS = [
    (20 * WORDS_PER_PERIOD + 31, 13, 1, 2, True),
    (40 * WORDS_PER_PERIOD + 77, 9, 1, 9, False),
    (50 * WORDS_PER_PERIOD + 5, 10, 0, 12, False),
    (60 * WORDS_PER_PERIOD + 149, 11, 0, 14, False),
    (60 * WORDS_PER_PERIOD + 149, 11, 1, 14, False),
    (100 * WORDS_PER_PERIOD + 2, 12, 1, 9, True),
]
# A lane off from word w is exact zeros at the channel-filter output from
# period w // 600 + 41 (Design specification, section Front end) and at the
# matched filter 32 periods later
SETTLE_PERIODS = 41
MF_SETTLE_PERIODS = SETTLE_PERIODS + 32


def case_antennas():
    words = 150 * WORDS_PER_PERIOD
    rng = np.random.default_rng(2323)
    a = np.zeros(words, dtype=complex)
    b = np.zeros(words, dtype=complex)
    channels, increments = [], []
    for ch in range(NUM_CHANNELS):
        raster = -490 + 61 * ch
        if ch == ANTENNAS_STRONG_CHANNEL:
            a += tone(words, centre(raster) + 900.0, 40.0, rng.uniform(0, 2 * np.pi))
            b += tone(words, centre(raster) - 1700.0, 30000.0, rng.uniform(0, 2 * np.pi))
        else:
            a += tone(words, centre(raster) + rng.uniform(-6000, 6000), 300.0 + 60 * ch, rng.uniform(0, 2 * np.pi))
            b += tone(words, centre(raster) + rng.uniform(-6000, 6000), 120.0, rng.uniform(0, 2 * np.pi))
        channels.append(dict(channel=ch, raster=raster))
        increments.append(increment(centre(raster)))
    a += 200 * (rng.normal(size=words) + 1j * rng.normal(size=words))
    b += 20 * (rng.normal(size=words) + 1j * rng.normal(size=words))
    return dict(words=a, words_b=b, channels=channels, increments=increments)


CASES = {
    "channels": case_channels,
    "adjacent": case_adjacent,
    "power_step": case_power_step,
    "timestamp": case_timestamp,
    "timestamp_records": case_timestamp_records,
    "reset": case_reset,
    "overrun": case_overrun,
    "antennas": case_antennas,
}

INITIAL_RESET = 8
DRAIN_CYCLES = 2500


def reset_events(first, first_paced):
    """Resets of the reset test: (first cycle, length, paced word in the first cycle after it)."""
    events = []
    # A short reset inside the jobs of an output burst of the channel filter,
    # once the history and the delay lines are full: 50 words after an output
    # decimation word, whose jobs run for 1,723 cycles
    decimation = first_paced + 30599
    k1 = decimation + 50
    events.append((word_cycle(first, k1) - 3, 3, k1))
    # A long reset while the matched filter works on the fourth sample of an
    # output burst (channel-filter output 451 cycles after the decimation word)
    decimation = k1 + 599 + 600 * 48
    k2 = decimation + 38
    events.append((word_cycle(first, k2) - 60, 60, k2))
    # A one-cycle reset three cycles after a CIC decimation word, in its tuner slots
    k3 = k2 + 149 + 150 * 200
    events.append((word_cycle(first, k3) + 3, 1, None))
    return events


def overrun_events(first):
    """Extra ADC valids: (paced word, cycles after it)."""
    events = [(0, 5), (1, 13), (2, 1)]
    for word in (2000, 2301, 4499):
        events.append((word, 7))
    # A run of valids in every cycle after one word
    events += [(9000, s) for s in range(1, 14)]
    # Inside the tuner slots, on a decimation word and on an output decimation word
    events += [(12001, 3), (14849, 2), (17999, 4), (18599, 13)]
    # An extra word exactly 14 cycles after a word that has 15 to the next:
    # it is accepted and the paced word after it is dropped
    for word in range(25000, 25100):
        if word_cycle(first, word + 1) - word_cycle(first, word) == 15:
            events.append((word, 14))
            break
    events += [(40001 + 97 * k, 1 + k % 13) for k in range(40)]
    return events


def generate(test, out):
    out.mkdir(parents=True, exist_ok=True)
    stim = CASES[test]()
    words, peak = quantize(stim["words"])
    words.astype("<i2").tofile(out / "adc.bin")
    words_b, peak_b = quantize(stim["words_b"] if "words_b" in stim else disabled_b(len(words), 4747))
    words_b.astype("<i2").tofile(out / "adc_b.bin")
    # The reset test sends words during the first reset too, word 1 coming in
    # the first cycle after it
    first, initial = (0, word_cycle(0, 1)) if test == "reset" else (INITIAL_RESET, INITIAL_RESET)
    lines = [f"case fe_{test}", "enable 0xffff", f"adc {out / 'adc.bin'}", f"adc_b {out / 'adc_b.bin'}",
             f"dump {out / 'dump.txt'}", f"initial_reset {initial}", f"first_word_cycle {first}",
             f"drain_cycles {DRAIN_CYCLES}"]
    for ch, inc in enumerate(stim["increments"]):
        lines.append(f"increment {ch} {inc:#010x}")
    plan = dict(test=test, words=len(words), adc_peak=float(peak), adc_b_peak=float(peak_b),
                channels=stim["channels"], increments=stim["increments"], first_word_cycle=first)
    if test == "reset":
        lines += ["adc_during_reset 1", "check_restart 1"]
        events = reset_events(first, 1)
        for cycle, length, _ in events:
            lines.append(f"reset {cycle} {length}")
        plan["resets"] = events
    if test == "overrun":
        events = overrun_events(first)
        for word, spacing in events:
            lines.append(f"early {word} {spacing}")
        plan["early"] = events
    lines.append(f"max_cycles {word_cycle(first, len(words)) + DRAIN_CYCLES + 100}")
    if test == "antennas":
        # The same words again with antenna B disabled, for the A-only run
        enables = [0xFFFF, ANTENNAS_B_ENABLE]
        alone = [0xFFFF, 0]
        lines.append(f"antenna_enable {enables[0]:#06x} {enables[1]:#06x}")
        alone_lines = [line.replace("dump.txt", "dump_alone.txt") for line in lines]
        alone_lines.append(f"antenna_enable {alone[0]:#06x} {alone[1]:#06x}")
        for word, offset, lane, ch, on in ANTENNAS_EVENTS:
            cycle = word_cycle(first, word) + offset
            for masks, text in ((enables, lines), (alone, alone_lines)):
                if lane == 0 or masks is enables:
                    masks[lane] = masks[lane] | (1 << ch) if on else masks[lane] & ~(1 << ch)
                text.append(f"antenna_at {cycle} {masks[0]:#06x} {masks[1]:#06x}")
        (out / "case_alone.txt").write_text("\n".join(alone_lines) + "\n")
        plan["b_enable"] = ANTENNAS_B_ENABLE
        plan["events"] = ANTENNAS_EVENTS
    # The top-level test reads its own description
    if test == "timestamp_records":
        lines = [f"case fe_{test}", f"words {len(words)}"]
        for info, inc in zip(stim["channels"], stim["increments"]):
            lines.append(f"channel {info['channel']} increment {inc:#010x} start_word {info['start_word']} "
                         f"sync_word {info['sync_word']:.1f} length {info['length']} type {info['frame_type']} "
                         f"sequence {info['sequence']} payload {info['payload']}")
    (out / "case.txt").write_text("\n".join(lines) + "\n")
    if "components" in stim:
        np.savez(out / "components.npz", **stim["components"])
    (out / "plan.json").write_text(json.dumps(plan, indent=1))
    print(f"fe_{test}: {len(words)} words, ADC peak {peak:.0f} on A and {peak_b:.0f} on B")


# Checks

class Result:
    def __init__(self):
        self.failures = []

    def check(self, condition, message):
        if not condition:
            self.failures.append(message)
            print(f"  not met: {message}")
        return condition


def read_dump(path, lane=0):
    """Rows (cycle, period, exponent, i, q) of one antenna lane per channel, 0 is A and 1 is B."""
    cf = {c: [] for c in range(NUM_CHANNELS)}
    mf = {c: [] for c in range(NUM_CHANNELS)}
    for line in path.read_text().splitlines():
        f = line.split()
        if f[0] in ("cf", "mf"):
            cycle, ch, period = (int(v) for v in f[1:4])
            exp, i, q = (int(v) for v in f[4 + 3 * lane:7 + 3 * lane])
            (cf if f[0] == "cf" else mf)[ch].append((cycle, period, exp, i, q))
    for table in (cf, mf):
        for ch in table:
            table[ch] = np.array(table[ch], dtype=np.int64).reshape(-1, 5)
    return cf, mf


def values(rows):
    """Complex sample values mantissa * 2**exponent."""
    return (rows[:, 3] + 1j * rows[:, 4]) * 2.0 ** rows[:, 2]


def adc_complex(out, lane=0):
    words = np.fromfile(out / ("adc.bin", "adc_b.bin")[lane], dtype="<i2").astype(np.int64).reshape(-1, 2)
    return words[:, 0] + 1j * words[:, 1]


def float_mf(adc, inc):
    """Float matched-filter output, index k aligned with the bit-true period k + 16."""
    cf = fm.frontend(adc, inc)
    return fm.matched_filter(cf) / 2 ** 14


def frontend_after_tuner(mixed):
    return fm.channel_filter(fm.cic(mixed))


def upsample_taps(taps, factor):
    out = np.zeros((len(taps) - 1) * factor + 1)
    out[::factor] = taps
    return out


def noise_responses():
    """Responses from each rounding point to one matched-filter output value."""
    mf = np.asarray(fm.MF_COEF) / 2 ** 14
    cf = np.asarray(fm.CF_COEF) / 2 ** 20
    box = np.ones(150)
    cic = box
    for _ in range(4):
        cic = np.convolve(cic, box)
    cic = cic / 2 ** 32
    from_cic = sps.fftconvolve(cf, upsample_taps(mf, 4))
    from_tuner = sps.fftconvolve(cic, upsample_taps(from_cic, 150))
    return dict(mf=mf, cic=np.sum(from_cic ** 2), tuner=np.sum(from_tuner ** 2))


def predicted_noise(cf_rows, mf_rows, responses):
    """Mean squared rounding error of every matched-filter output.

    Every rounding of the chain is uniform over one step of its quantizer.
    Mixer, CIC and channel-filter rounding cut many bits, so they add zero-mean
    noise of a twelfth of a step squared. The block mantissa rounding and the
    alignment of taps to the span's largest exponent cut e bits of an integer,
    and rounding half up then leaves a mean error of half an input step on top
    of a variance of (4**e - 1) / 12, which the matched filter sums coherently.
    """
    h = responses["mf"]
    taps = len(h)
    e_cf = cf_rows[:, 2]
    count = min(len(mf_rows), len(cf_rows))
    noise = np.zeros(count)
    front = ROUND_VAR * (responses["tuner"] + responses["cic"])
    for q in range(count):
        emax = mf_rows[q, 2]
        variance = 0.0
        mean = 0.0
        for k in range(taps):
            p = q - k
            if p < 0:
                break
            # Every channel-filter output before the first 16 periods is a zero
            if p < NORMALIZATION_DELAY:
                continue
            e = e_cf[p]
            var = ROUND_VAR
            if e > 0:
                var += ROUND_VAR * (4.0 ** e - 1)
                mean += 0.5 * h[k]
            if emax > e:
                var += ROUND_VAR * (4.0 ** emax - 4.0 ** e)
                mean += 0.5 * 2.0 ** e * h[k]
            variance += h[k] ** 2 * var
        # Both components carry the same mean error
        noise[q] = variance + 2 * mean ** 2 + front * (q >= 2 * NORMALIZATION_DELAY) + ROUND_VAR * 4.0 ** emax
    return noise


def table_oscillator(adc, inc):
    """The mixer with the specified sine table TUNER_SINE instead of the exact exponential."""
    table = np.asarray(fm.lrx_tables.TUNER_SINE, dtype=np.int64)
    n = np.arange(len(adc), dtype=np.uint64)
    phase = (n * np.uint64(inc % 2 ** 32)) % np.uint64(2 ** 32)
    m = (phase >> np.uint64(20)).astype(np.int64)

    def full_wave(m):
        quadrant, index = (m >> 10) & 3, m & 1023
        return np.select([quadrant == 0, quadrant == 1, quadrant == 2],
                         [table[index], table[1023 - index], -table[index]], -table[1023 - index])

    return np.asarray(adc, dtype=complex) * (full_wave((m + 1024) & 4095) - 1j * full_wave(m)) / 2 ** 17


def align(reference, count):
    """Float output k is the bit-true matched-filter output of period k + 16."""
    out = np.zeros(count, dtype=complex)
    k = np.arange(count) - NORMALIZATION_DELAY
    ok = (k >= 0) & (k < len(reference))
    out[ok] = reference[k[ok]]
    return out


def accuracy(out, plan, channels, result, label, lane=0):
    """Bit-true against float matched-filter output, per channel, with the error budget.

    The budget is the rounding noise of every quantizer plus the error of the
    oscillator table, which is a fixed table of the specification and so is
    taken through the float chain exactly. The bound is the SNR of that budget
    less SNR_MARGIN_DB.
    """
    cf, mf = read_dump(out / "dump.txt", lane)
    adc = adc_complex(out, lane)
    responses = noise_responses()
    print(f"{label}: SNR of the matched-filter output against the float model (dB)")
    print("  ch  raster  measured  table only  budget  bound")
    for ch in channels:
        inc = plan["increments"][ch]
        bt = values(mf[ch])
        count = len(bt)
        ref = align(float_mf(adc, inc), count)
        with_table = align(fm.matched_filter(frontend_after_tuner(table_oscillator(adc, inc))) / 2 ** 14, count)
        noise = predicted_noise(cf[ch], mf[ch], responses)
        n = len(noise)
        signal_power = np.sum(np.abs(ref[:n]) ** 2)
        error_power = np.sum(np.abs(bt[:n] - ref[:n]) ** 2)
        table_power = np.sum(np.abs(with_table[:n] - ref[:n]) ** 2)
        measured = 10 * np.log10(signal_power / error_power)
        table_only = 10 * np.log10(signal_power / table_power)
        budget = 10 * np.log10(signal_power / (np.sum(noise) + table_power))
        bound = budget - SNR_MARGIN_DB
        print(f"  {ch:2d}  {plan['channels'][ch]['raster']:6d}  {measured:8.2f}  {table_only:10.2f}  {budget:6.2f}"
              f"  {bound:5.1f}")
        result.check(measured >= bound, f"channel {ch}: SNR {measured:.2f} dB below the bound {bound:.2f} dB")


def check_channels(out, plan, result):
    accuracy(out, plan, range(NUM_CHANNELS), result, "fe_channels")


def check_power_step(out, plan, result):
    cf, mf = read_dump(out / "dump.txt")
    spreads = {}
    for ch in range(NUM_CHANNELS):
        e = cf[ch][:, 2]
        spread = [int(e[max(0, q - 32):q + 1].max() - e[max(0, q - 32):q + 1].min()) for q in range(len(e))]
        spreads[ch] = np.array(spread)
    mixed = {ch: int(np.count_nonzero(s)) for ch, s in spreads.items() if np.count_nonzero(s)}
    print(f"fe_power_step: matched-filter outputs whose span holds more than one exponent, per channel: {mixed}")
    print("  largest exponent spread in a span per channel: "
          + ", ".join(f"{ch}:{int(s.max())}" for ch, s in spreads.items()))
    result.check(spreads[0].max() == 7, "no span held exponents 0 and 7")
    result.check(sum(mixed.values()) >= 100, "fewer than 100 outputs with a mixed span")
    result.check(len([ch for ch in mixed if spreads[ch].max() >= 1]) >= 5, "fewer than five channels with a step")
    # The exponent of every output is the largest in its span (Design specification, Matched filter)
    for ch in range(NUM_CHANNELS):
        e = cf[ch][:, 2]
        emax = np.array([e[max(0, q - 32):q + 1].max() for q in range(len(mf[ch]))])
        result.check(np.array_equal(emax, mf[ch][:, 2]), f"channel {ch}: output exponent not the span's largest")
    accuracy(out, plan, range(NUM_CHANNELS), result, "fe_power_step")


def check_adjacent(out, plan, result):
    cf, mf = read_dump(out / "dump.txt")
    adc = adc_complex(out)
    components = np.load(out / "components.npz")
    responses = noise_responses()
    bound = CF_STOPBAND_DB - REJECTION_MARGIN_DB
    print("fe_adjacent: rejection of the adjacent-channel signal at the matched-filter output")
    print("  ch  offset kHz  kind   measured  float model  noise floor  (dB)")
    for info in plan["channels"]:
        if info["kind"] != "wanted":
            continue
        ch = info["channel"]
        inc = plan["increments"][ch]
        bt = values(mf[ch])
        count = len(bt)
        wanted = align(float_mf(components[f"wanted_{ch}"], inc), count)
        leak_model = align(float_mf(components[f"interferer_{ch}"], inc), count)
        # From the first output whose span holds the interferer to the end
        first = int(np.ceil((ADJACENT_START + MF_CENTRE_OFFSET) / WORDS_PER_PERIOD)) + 16 + 20
        window = slice(first, count)
        measured_leak = np.mean(np.abs(bt[window] - wanted[window]) ** 2)
        model_leak = np.mean(np.abs(leak_model[window]) ** 2)
        noise = predicted_noise(cf[ch], mf[ch], responses)
        floor = np.mean(noise[window])
        # Power of the pair's own interferer at the ADC over the window, referred through the DC gain
        interferer = components[f"interferer_{ch}"]
        start_word = int(first * WORDS_PER_PERIOD - MF_CENTRE_OFFSET)
        reference = np.mean(np.abs(interferer[start_word:]) ** 2) * CHAIN_GAIN ** 2
        rejection = 10 * np.log10(reference / measured_leak)
        model = 10 * np.log10(reference / model_leak) if model_leak > 0 else float("inf")
        floor_db = 10 * np.log10(reference / floor)
        print(f"  {ch:2d}  {info['interferer_offset_hz'] / 1e3:+10.1f}  {info['interferer']:5s}  {rejection:8.1f}"
              f"  {model:11.1f}  {floor_db:11.1f}")
        result.check(rejection >= bound, f"channel {ch}: rejection {rejection:.1f} dB below {bound:.1f} dB")
    # The stated figures hold for the table in use
    for stated, with_cic in ((CF_STOPBAND_DB, False), (CF_CIC_STOPBAND_DB, True)):
        computed = stopband(16600.0, with_cic)
        print(f"  attenuation from 16.6 kHz of CF_COEF{' with the CIC' if with_cic else ''}: {computed:.2f} dB,"
              f" stated {stated} dB")
        result.check(abs(computed - stated) <= 0.1, f"CF_COEF gives {computed:.2f} dB, the specification {stated} dB")
    print(f"  bound: {CF_STOPBAND_DB} dB stated for the channel filter from 16.6 kHz "
          f"({CF_CIC_STOPBAND_DB} dB with the CIC) minus a {REJECTION_MARGIN_DB} dB margin = {bound:.1f} dB")
    accuracy(out, plan, [c["channel"] for c in plan["channels"] if c["kind"] != "wanted"], result,
             "fe_adjacent interferer channels")


def stopband(edge_hz, with_cic):
    """Channel-filter attenuation from edge_hz to half its input rate, relative to DC, in dB."""
    f = np.arange(edge_hz, 84000.0 + 1, 5.0)
    n = np.arange(len(fm.CF_COEF))
    response = np.abs(np.exp(-2j * np.pi * np.outer(f, n) / 168e3) @ fm.CF_COEF) / np.sum(fm.CF_COEF)
    if with_cic:
        x = np.pi * f / ADC_RATE
        response *= np.abs(np.sin(150 * x) / (150 * np.sin(x))) ** 5
    return -20 * np.log10(response.max())


def check_timestamp(out, plan, result):
    cf, mf = read_dump(out / "dump.txt")
    adc = adc_complex(out)
    print("fe_timestamp: delay through the front end and the matched filter")
    print("  ch  pulse centre word  peak period  centroid  expected  | burst start word  crossing  float+16")
    peaks, crossings = [], []
    for info in plan["channels"]:
        ch = info["channel"]
        rows = mf[ch]
        count = len(rows)
        periods = rows[:, 1]
        result.check(np.array_equal(periods, np.arange(count) % 256),
                     f"channel {ch}: period indices do not count up from 0 by one")
        power = np.abs(values(rows)) ** 2
        expected = (info["pulse_centre"] + MF_CENTRE_OFFSET) / WORDS_PER_PERIOD
        # Pulse: peak and power centroid within 2 periods of it
        search = slice(int(expected) - 30, int(expected) + 31)
        peak = int(np.argmax(power[search])) + search.start
        window = np.arange(peak - 2, peak + 3)
        centroid = np.sum(window * power[window]) / np.sum(power[window])
        peaks.append(peak)
        # Burst: the first output above a quarter of the float model's peak
        # power over the ramp and the first 8 sync symbols, searched from 10
        # symbols before the first ramp symbol
        ref = np.zeros(count, dtype=complex)
        f = float_mf(adc, plan["increments"][ch])
        k = np.arange(count) - NORMALIZATION_DELAY
        ok = (k >= 0) & (k < len(f))
        ref[ok] = f[k[ok]]
        first_symbol = (info["first_symbol"] + MF_CENTRE_OFFSET) / WORDS_PER_PERIOD
        begin = int(first_symbol) - 40
        ref_power = np.abs(ref) ** 2
        result.check(count > first_symbol + 12 * 4, f"channel {ch}: the run ends before the burst's 12th symbol")
        threshold = 0.25 * ref_power[begin:int(first_symbol) + 12 * 4].max()
        above = np.flatnonzero(power[begin:] > threshold)
        float_above = np.flatnonzero(ref_power[begin:] > threshold)
        crossing = begin + int(above[0]) if above.size else -1
        float_crossing = begin + int(float_above[0]) if float_above.size else -2
        crossings.append(crossing)
        margin = 10 * np.log10(power[crossing] / threshold) if crossing >= 0 else 0.0
        below = 10 * np.log10(threshold / max(power[crossing - 1], 1e-30)) if crossing > 0 else 0.0
        print(f"  {ch:2d}  {info['pulse_centre']:17.1f}  {peak:11d}  {centroid:8.3f}  {expected:8.1f}  | "
              f"{info['burst_start']:16d}  {crossing:8d}  {float_crossing:8d}   (+{margin:.1f}/-{below:.1f} dB)")
        result.check(peak == round(expected), f"channel {ch}: pulse peak in period {peak}, specified {expected}")
        result.check(abs(centroid - expected) < 0.02,
                     f"channel {ch}: pulse centroid {centroid:.3f} is not period {expected} (tolerance 0.02)")
        result.check(crossing == float_crossing, f"channel {ch}: burst crosses in period {crossing}, "
                     f"the float model with the specified delay in {float_crossing}")
    steps_peak = np.diff(peaks)
    steps_cross = np.diff(crossings)
    print(f"  pulse peak steps {steps_peak.tolist()}")
    print(f"  burst crossing steps {steps_cross.tolist()}")
    result.check(np.all(steps_peak == 1), "pulse peaks do not step by exactly one period per offset")
    result.check(np.all(steps_cross == 1), "burst crossings do not step by exactly one period per offset")


def read_events(path):
    resets, summary = [], None
    for line in path.read_text().splitlines():
        f = line.split()
        if f[0] == "reset":
            resets.append(int(f[1]))
        elif f[0] == "summary":
            summary = dict(zip(("accepted", "dropped", "overruns", "errors", "cycles"), (int(v) for v in f[1:])))
    return resets, summary


def check_reset(out, plan, result):
    cf, mf = read_dump(out / "dump.txt")
    resets, summary = read_events(out / "dump.txt")
    result.check(summary is not None, "no summary in the dump")
    planned = [0] + [cycle for cycle, _, _ in plan["resets"]]
    result.check(resets == planned, f"resets in cycles {resets}, planned {planned}")
    # Every stretch between resets compares real traffic after the 16 periods of zeros
    edges = planned[1:] + [summary["cycles"] if summary else 0]
    for start, end in zip(planned, edges):
        nonzero = sum(int(np.count_nonzero((rows[:, 0] > start) & (rows[:, 0] < end)
                                           & ((rows[:, 3] != 0) | (rows[:, 4] != 0)))) for rows in mf.values())
        zero = sum(int(np.count_nonzero((rows[:, 0] > start) & (rows[:, 0] < end)
                                        & (rows[:, 3] == 0) & (rows[:, 4] == 0))) for rows in mf.values())
        print(f"fe_reset: cycles {start} to {end}: {zero} zero and {nonzero} other matched-filter outputs")
        result.check(nonzero >= 16 * 10, f"cycles {start} to {end}: only {nonzero} non-zero outputs compared")
    for cycle, length, word in plan["resets"]:
        if word is not None:
            result.check(word_cycle(plan["first_word_cycle"], word) == cycle + length,
                         f"reset at {cycle}: no word in the first cycle after it")


def check_overrun(out, plan, result):
    resets, summary = read_events(out / "dump.txt")
    first = plan["first_word_cycle"]
    valids = [word_cycle(first, k) for k in range(plan["words"])]
    valids += [word_cycle(first, word) + spacing for word, spacing in plan["early"]]
    valids.sort()
    # Acceptance rule of the specification (Interface, ADC input)
    dropped, last = 0, None
    for cycle in valids:
        if last is not None and cycle - last < 14:
            dropped += 1
        else:
            last = cycle
    print(f"fe_overrun: {len(plan['early'])} extra valids, {dropped} words to drop by the 14-cycle rule, "
          f"bench saw {summary['dropped']} dropped and {summary['overruns']} o_input_overrun pulses")
    result.check(summary["dropped"] == dropped, "the bench dropped a different number of words")
    result.check(summary["overruns"] == dropped, "o_input_overrun pulse count differs from the dropped words")
    result.check(summary["accepted"] + dropped == len(valids), "accepted and dropped words do not add up")


def check_b_disabled(out, result):
    """Antenna B is disabled in every test but fe_antennas, so its lanes are zero whatever its words carry."""
    cf, mf = read_dump(out / "dump.txt", 1)
    nonzero = sum(int(np.count_nonzero(rows[:, 2:])) for table in (cf, mf) for rows in table.values())
    outputs = sum(len(rows) for table in (cf, mf) for rows in table.values())
    print(f"  antenna B disabled: {outputs} outputs, {nonzero} nonzero lane B fields")
    result.check(outputs > 0 and nonzero == 0, "a disabled antenna B reached the output")


def lane_windows(plan):
    """Per (lane, channel): the enable changes as (first word, on), starting with the enable at word 0."""
    windows = {}
    for lane in range(2):
        initial = 0xFFFF if lane == 0 else plan["b_enable"]
        for ch in range(NUM_CHANNELS):
            windows[(lane, ch)] = [(0, bool((initial >> ch) & 1))]
    for word, _, lane, ch, on in plan["events"]:
        windows[(lane, ch)].append((word, on))
    return windows


def check_antennas(out, plan, result):
    windows = lane_windows(plan)
    steady = {lane: [ch for ch in range(NUM_CHANNELS) if len(windows[(lane, ch)]) == 1 and windows[(lane, ch)][0][1]]
              for lane in range(2)}

    # Antenna A equals the run with antenna B disabled, output for output
    for unit in ("cf", "mf"):
        rows = [line.split()[:7] for line in (out / "dump.txt").read_text().splitlines() if line.startswith(unit)]
        alone = [line.split()[:7] for line in (out / "dump_alone.txt").read_text().splitlines()
                 if line.startswith(unit)]
        differ = sum(1 for x, y in zip(rows, alone) if x != y)
        print(f"fe_antennas: {len(rows)} {unit} outputs, {differ} whose lane A differs from the antenna A run")
        result.check(len(rows) == len(alone) and len(rows) > 0 and differ == 0,
                     f"{unit}: lane A differs from the antenna A run")

    # Lanes switched off settle to exact zeros, and lanes never enabled carry none
    settled = 0
    for lane in range(2):
        cf, mf = read_dump(out / "dump.txt", lane)
        for ch in range(NUM_CHANNELS):
            changes = windows[(lane, ch)]
            for k, (word, on) in enumerate(changes):
                if on:
                    continue
                end = changes[k + 1][0] // WORDS_PER_PERIOD if k + 1 < len(changes) else 1 << 30
                for table, settle in ((cf, SETTLE_PERIODS), (mf, MF_SETTLE_PERIODS)):
                    first = word // WORDS_PER_PERIOD + settle if word > 0 else 0
                    if first >= end:
                        continue
                    rows = table[ch][(table[ch][:, 1] >= first) & (table[ch][:, 1] < end)]
                    settled += len(rows)
                    result.check(len(rows) > 0 and not np.any(rows[:, 3:]),
                                 f"lane {'AB'[lane]} of channel {ch} off from word {word}: "
                                 f"{len(rows)} outputs from period {first}, {int(np.count_nonzero(rows[:, 3:]))} "
                                 "nonzero fields")
        live = [ch for ch in range(NUM_CHANNELS) if np.any(mf[ch][:, 3:])]
        print(f"  lane {'AB'[lane]}: signal on channels {live}")
    print(f"  {settled} outputs of disabled or settled lanes checked zero")
    result.check(settled >= 1000, f"only {settled} outputs of disabled lanes checked")

    # The full-scale tone on B leaves A's exponent at the weak signal's own
    cf_a, _ = read_dump(out / "dump.txt", 0)
    cf_b, _ = read_dump(out / "dump.txt", 1)
    ch = ANTENNAS_STRONG_CHANNEL
    top_a, top_b = int(cf_a[ch][:, 2].max()), int(cf_b[ch][:, 2].max())
    print(f"  channel {ch}: largest exponent {top_a} on A (weak tone) and {top_b} on B (full-scale tone)")
    result.check(top_b == 7 and top_a == 0, f"channel {ch}: exponents {top_a} on A and {top_b} on B, "
                 "specified 0 and 7")

    accuracy(out, plan, steady[0], result, "fe_antennas lane A", 0)
    accuracy(out, plan, steady[1], result, "fe_antennas lane B", 1)


CHECKS = {
    "channels": check_channels,
    "adjacent": check_adjacent,
    "power_step": check_power_step,
    "timestamp": check_timestamp,
    "reset": check_reset,
    "overrun": check_overrun,
    "antennas": check_antennas,
}


def main():
    parser = argparse.ArgumentParser(description=__doc__, formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument("command", choices=["gen", "check"])
    parser.add_argument("--test", required=True, choices=sorted(CASES))
    parser.add_argument("--out", type=pathlib.Path)
    parser.add_argument("--dir", type=pathlib.Path)
    args = parser.parse_args()
    if args.command == "gen":
        generate(args.test, args.out)
        return 0
    if args.test not in CHECKS:
        print(f"FAIL: fe_{args.test} is checked by its own testbench")
        return 1
    out = args.dir
    plan = json.loads((out / "plan.json").read_text())
    result = Result()
    CHECKS[args.test](out, plan, result)
    if args.test != "antennas":
        check_b_disabled(out, result)
    if result.failures:
        print(f"FAIL: fe_{args.test}: {len(result.failures)} checks not met, first: {result.failures[0]}")
        return 1
    print("PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
