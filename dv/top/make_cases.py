#!/usr/bin/env python3
"""Write the input cases of the top-level end-to-end tests.

A case is a description (committed as dv/tests/cases/e2e_<case>.txt) and the
ADC words it describes (written to the path given with --adc, a little-endian
int16 I/Q pair per word). The words are rebuilt from the fixed seed on every
run, and their SHA-256 is part of the description, so --check fails when the
stimulus is no longer the one that was committed.

    dv/top/make_cases.py --case basic --out dv/tests/cases/e2e_basic.txt --adc build/e2e/e2e_basic.adc
    dv/top/make_cases.py --case basic --check dv/tests/cases/e2e_basic.txt --adc build/e2e/e2e_basic.adc
"""

import argparse
import hashlib
import os
import sys
from dataclasses import dataclass

import numpy as np
import reedsolo

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "pymodel"))
import framegen as fg  # noqa: E402

WORDS_PER_PERIOD = 600
ADC_RATE = 25.2e6
SPAN = fg.RRC_SPAN
LAST_SYNC_SYMBOL = fg.RAMP_SYMBOLS + len(fg.SYNC_WORD) - 1


@dataclass
class Channel:
    number: int
    raster: int
    ring_log2: int
    amplitude: float  # ADC LSBs for a unit symbol
    es_n0_db: float


@dataclass
class Burst:
    channel: int
    phase: int  # 1 before the reset, 2 after it
    start_period: int  # from the first word of its phase
    length: int
    # delivered, lost, aborted (record closed early), dropped (ring full) or
    # garbled (complete record with its codewords flagged as failed)
    expect: str = "delivered"
    corrupt: bool = False
    error: str = "none"  # SLVERR on this record's "payload" or "header" write
    offset_hz: float = None  # random in +-500 Hz when not given
    raster: int = None  # the channel's own raster when not given
    cut_symbol: int = None  # the signal stops before this symbol


@dataclass
class Event:
    period: int  # from the first word of phase 1, applied mid-period
    action: str  # disable, enable, retune, hold, free, freeze or thaw
    channel: int = 0
    raster: int = None  # new raster of a retune


def spread_channels(rng, count):
    """Channels on distinct raster frequencies spread over the tuning span, no two adjacent."""
    rasters = set()
    while len(rasters) < count:
        raster = int(rng.integers(-500, 500))
        if all(abs(raster - other) > 1 for other in rasters):
            rasters.add(raster)
    channels = []
    for number, raster in enumerate(sorted(rasters)):
        amplitude = float(np.round(rng.uniform(20.0, 30.0), 1))
        es_n0_db = float(np.round(rng.uniform(24.0, 28.0), 1))
        channels.append(Channel(number, raster, 1 + number % 2, amplitude, es_n0_db))
    return channels


def channel_bursts(rng, channels):
    """Two short bursts per channel, the first ones overlapping in time."""
    bursts = []
    for channel in channels:
        first = Burst(channel.number, 1, int(rng.integers(100, 131)), int(rng.integers(1, 9)))
        bursts.append(first)
    for channel, first in zip(channels, list(bursts)):
        end = first.start_period + burst_samples(first.length)
        bursts.append(Burst(channel.number, 1, end + int(rng.integers(8, 41)), int(rng.integers(1, 7))))
    return bursts


def burst_samples(length):
    """Samples a burst of this length takes at the back-end rate, tails included."""
    return int(np.ceil((fg.frame_symbol_count(length) - 1 + SPAN + 1) * fg.BACKEND_SPS)) + 1


# Four channels on different raster frequencies. The signals stay above the
# squelch open level, so the squelch is open for a whole frame, and the noise
# below the squelch close level, so a channel is armed between bursts. Every
# burst starts after the burst detector's warm-up of 128 samples, whose second
# half seeds the noise floor and must hold noise only.
CASES = {
    "basic": dict(
        seed=20417,
        reset_period=860,
        reset_cycles=40,
        end_period=580,
        channels=[
            Channel(1, -412, 2, 24.0, 26.0),
            Channel(4, -37, 0, 26.0, 25.0),
            Channel(7, 150, 2, 22.0, 24.0),
            Channel(12, 389, 2, 30.0, 28.0),
        ],
        bursts=[
            Burst(1, 1, 100, 30, offset_hz=487.5),
            Burst(4, 1, 108, 1),
            Burst(7, 1, 116, 17, corrupt=True),
            Burst(12, 1, 124, 23, offset_hz=-496.0),
            Burst(4, 1, 420, 6),
            Burst(7, 1, 600, 3, expect="lost"),
            Burst(1, 2, 100, 9, error="payload"),
            Burst(12, 2, 108, 14, offset_hz=499.0),
            Burst(7, 2, 116, 4),
            Burst(4, 2, 124, 2, error="header"),
        ],
    ),
    # Every channel, each on its own raster, two bursts each
    "channels": dict(
        seed=31337,
        end_period=0,
        channels=spread_channels,
        bursts=channel_bursts,
    ),
    # The error paths, one channel each and all at the same time. The bridge
    # time is cut to 64 samples so that a second burst can start within a
    # short frame.
    "faults": dict(
        seed=5273,
        end_period=0,
        registers=[("BRIDGE_TIME", 64)],
        channels=[
            Channel(2, -301, 2, 24.0, 26.0),
            Channel(5, -88, 2, 26.0, 25.0),
            Channel(9, 120, 2, 22.0, 26.0),
            Channel(14, 377, 0, 28.0, 27.0),
        ],
        bursts=[
            # Disabled in its payload, enabled again, then a new burst
            Burst(2, 1, 100, 4, expect="aborted"),
            Burst(2, 1, 480, 1),
            # Retuned in its payload, then a burst on the new raster
            Burst(5, 1, 104, 4, expect="garbled"),
            Burst(5, 1, 430, 1, raster=-60),
            # Faded out after its header, and a new burst while it is open
            Burst(9, 1, 108, 24, expect="aborted", cut_symbol=40),
            Burst(9, 1, 410, 1),
            # One slot that the host keeps, so the second frame finds no room
            Burst(14, 1, 112, 1),
            Burst(14, 1, 388, 1, expect="dropped"),
        ],
        events=[
            Event(0, "hold", 14),
            Event(292, "retune", 5, raster=-60),
            Event(350, "disable", 2),
            Event(400, "enable", 2),
            Event(640, "free", 14),
        ],
    ),
    # Write responses withheld for three frames of one channel. The third
    # frame's open finds the channel's first record bank still waiting for its
    # data response, so the DMA stops taking record tokens until the thaw. The
    # thaw comes after the third frame's data beat, which is the token that
    # finds the DMA not ready.
    "stall": dict(
        seed=8191,
        end_period=0,
        channels=[Channel(3, 211, 2, 25.0, 26.0)],
        bursts=[
            Burst(3, 1, 100, 1),
            Burst(3, 1, 377, 1),
            Burst(3, 1, 654, 1),
        ],
        events=[
            Event(150, "freeze"),
            Event(960, "thaw"),
        ],
    ),
}


def phase_increment(hertz):
    return int(round(hertz / ADC_RATE * 2 ** 32)) % 2 ** 32


def corrupt_codeword(codeword, rng, count=4):
    """Add `count` byte errors that reedsolo cannot decode."""
    codec = reedsolo.RSCodec(fg.RS_PARITY, nsize=fg.RS_N, fcr=0, prim=0x11D, generator=2, c_exp=8)
    while True:
        word = bytearray(codeword)
        positions = rng.choice(len(word), size=count, replace=False)
        for position in positions:
            word[position] ^= int(rng.integers(1, 256))
        try:
            codec.decode(bytes(word))
        except reedsolo.ReedSolomonError:
            return bytes(word), sorted(int(p) for p in positions)


def rebuild(frame, coded):
    """Frame symbols from a replaced coded byte string."""
    frame.coded = coded
    body = fg.scramble(fg.bytes_to_bits(coded), frame.seed)
    bits = np.concatenate([frame.header, body])
    frame.bits = np.concatenate([bits, np.zeros(fg.pad_bits(bits.size), dtype=np.int64)])
    frame.dphases = np.concatenate([fg.SYNC_WORD, fg.bits_to_dphases(frame.bits)])
    frame.phases = fg.differential_encode(frame.dphases, frame.first_phase)


def build(name):
    spec = CASES[name]
    rng = np.random.default_rng(spec["seed"])
    channel_list = spec["channels"]
    if callable(channel_list):
        channel_list = channel_list(rng, 16)
    burst_list = spec["bursts"]
    if callable(burst_list):
        burst_list = burst_list(rng, channel_list)
    events = spec.get("events", [])
    channels = {c.number: c for c in channel_list}

    reset_word = spec.get("reset_period", 0) * WORDS_PER_PERIOD
    reset_cycles = spec.get("reset_cycles", 0)
    # The harness holds reset for reset_cycles and releases it at the next
    # paced word, so phase 2 starts a few words later. Phase 2 bursts are
    # placed from this word; the harness reports the exact one.
    phase2_word = reset_word + (reset_cycles * 7 + 99) // 100 + 1 if reset_word else 0
    end_period = spec["end_period"]
    if not end_period:
        # Room after the last burst for the front-end delay and the drain
        last = max(b.start_period + burst_samples(b.length) for b in burst_list)
        end_period = last + 60
    total_words = phase2_word + end_period * WORDS_PER_PERIOD
    samples = total_words // WORDS_PER_PERIOD + 1

    lines = [f"# e2e case {name}, written by dv/top/make_cases.py --case {name}", f"case {name}",
             f"seed {spec['seed']}", f"adc_words {total_words}", f"reset_word {reset_word}",
             f"reset_cycles {reset_cycles}"]
    for channel in channel_list:
        lines.append(f"channel {channel.number} raster {channel.raster} "
                     f"phase_inc 0x{phase_increment(channel.raster * fg.CHANNEL_RASTER):08X} "
                     f"ring_log2 {channel.ring_log2} amplitude {channel.amplitude} es_n0_db {channel.es_n0_db}")
    for register, value in spec.get("registers", []):
        lines.append(f"register {register} 0x{value:X}")
    for event in events:
        word = event.period * WORDS_PER_PERIOD + WORDS_PER_PERIOD // 2
        text = f"event {word} {event.action} {event.channel}"
        if event.action == "retune":
            text += f" phase_inc 0x{phase_increment(event.raster * fg.CHANNEL_RASTER):08X}"
        lines.append(text)

    # Noise on every raster a channel listens to, at that channel's level
    baseband = {}
    for channel in channel_list:
        noise = fg.add_noise(np.zeros(samples, dtype=complex), channel.es_n0_db, fg.BACKEND_SPS, rng)
        baseband[channel.raster] = (channel, noise)
    for event in events:
        if event.action == "retune" and event.raster not in baseband:
            channel = channels[event.channel]
            noise = fg.add_noise(np.zeros(samples, dtype=complex), channel.es_n0_db, fg.BACKEND_SPS, rng)
            baseband[event.raster] = (channel, noise)

    for number, burst in enumerate(burst_list):
        channel = channels[burst.channel]
        frame_type = int(rng.integers(0, 16))
        sequence = int(rng.integers(0, 256))
        frame = fg.Frame(burst.length, frame_type, sequence, payload_seed=int(rng.integers(0, 2 ** 31)),
                         channel=burst.channel, first_phase=int(rng.integers(0, 8)))
        received = frame.payload
        failed_mask = 0
        positions = []
        if burst.corrupt:
            coded = bytearray(frame.coded)
            codeword = fg.codeword_lengths(burst.length)[0] + fg.RS_PARITY
            bad, positions = corrupt_codeword(coded[:codeword], rng)
            coded[:codeword] = bad
            rebuild(frame, bytes(coded))
            received = bytes(bad[:codeword - fg.RS_PARITY]) + frame.payload[codeword - fg.RS_PARITY:]
            failed_mask = 1
        if burst.expect == "garbled":
            failed_mask = (1 << len(fg.codeword_lengths(burst.length))) - 1
        offset_hz = float(np.round(rng.uniform(-500.0, 500.0), 1))
        if burst.offset_hz is not None:
            offset_hz = burst.offset_hz
        delay = float(np.round(rng.uniform(0.0, 1.0), 4))
        carrier_phase = float(np.round(rng.uniform(0.0, 2 * np.pi), 4))
        signal = fg.burst(frame, fg.BACKEND_SPS, delay=delay, offset_hz=offset_hz, carrier_phase=carrier_phase)
        if burst.cut_symbol is not None:
            # Fade out over one symbol ahead of the cut
            cut = int((burst.cut_symbol + SPAN / 2 + delay) * fg.BACKEND_SPS)
            fade = fg.BACKEND_SPS
            signal[cut - fade:cut] *= np.linspace(1.0, 0.0, fade, endpoint=False)
            signal[cut:] = 0.0

        origin = 0 if burst.phase == 1 else phase2_word // WORDS_PER_PERIOD + 1
        start = origin + burst.start_period
        end = start + signal.size
        if end > samples:
            raise SystemExit(f"burst {number} runs past the end of the case")
        raster = channel.raster if burst.raster is None else burst.raster
        baseband[raster][1][start:end] += signal
        sync_sample = start + (LAST_SYNC_SYMBOL + SPAN / 2 + delay) * fg.BACKEND_SPS
        lines.append(
            f"frame {number} phase {burst.phase} channel {burst.channel} start_word {start * WORDS_PER_PERIOD} "
            f"end_word {end * WORDS_PER_PERIOD} sync_word {sync_sample * WORDS_PER_PERIOD:.1f} "
            f"length {burst.length} type {frame_type} sequence {sequence} offset_hz {offset_hz} "
            f"delay {delay} carrier_phase {carrier_phase} expect {burst.expect} error {burst.error} "
            f"failed_mask {failed_mask}")
        if positions:
            lines.append(f"corrupted {number} " + " ".join(str(p) for p in positions))
        lines.append(f"payload {number} {frame.payload.hex()}")
        lines.append(f"received {number} {received.hex()}")

    adc = np.zeros(total_words, dtype=complex)
    for raster, (channel, signal) in baseband.items():
        centre = fg.channel_centre(raster)
        wide = fg.to_adc_rate(signal, centre)
        adc += channel.amplitude * wide[:total_words]
    words = fg.quantize_adc(adc, full_scale=32767.0)
    raw = words.astype("<i2").tobytes()
    lines.insert(4, f"adc_sha256 {hashlib.sha256(raw).hexdigest()}")
    lines.insert(5, f"adc_peak {int(np.abs(words).max())}")
    return "\n".join(lines) + "\n", raw


def main():
    parser = argparse.ArgumentParser(description=__doc__, formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument("--case", required=True, choices=sorted(CASES))
    parser.add_argument("--out", help="write the description here")
    parser.add_argument("--check", help="compare the description with this committed one")
    parser.add_argument("--adc", required=True, help="write the ADC words here")
    args = parser.parse_args()

    text, raw = build(args.case)
    os.makedirs(os.path.dirname(os.path.abspath(args.adc)), exist_ok=True)
    with open(args.adc, "wb") as handle:
        handle.write(raw)
    if args.out:
        with open(args.out, "w", encoding="utf-8") as handle:
            handle.write(text)
    if args.check:
        with open(args.check, encoding="utf-8") as handle:
            committed = handle.read()
        if committed != text:
            print(f"FAIL: case {args.case} rebuilt differently from {args.check}", file=sys.stderr)
            for old, new in zip(committed.splitlines(), text.splitlines()):
                if old != new:
                    print(f"  committed: {old[:120]}\n  rebuilt:   {new[:120]}", file=sys.stderr)
                    break
            return 1
    print(f"case {args.case}: {len(raw) // 4} ADC words in {args.adc}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
