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
    expect: str = "delivered"  # or "lost"
    corrupt: bool = False
    error: str = "none"  # SLVERR on this record's "payload" or "header" write
    offset_hz: float = None  # random in +-500 Hz when not given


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
    reset_word = spec["reset_period"] * WORDS_PER_PERIOD
    # The harness holds reset for reset_cycles and releases it at the next
    # paced word, so phase 2 starts a few words later. Phase 2 bursts are
    # placed from this word; the harness reports the exact one.
    phase2_word = reset_word + (spec["reset_cycles"] * 7 + 99) // 100 + 1
    total_words = phase2_word + spec["end_period"] * WORDS_PER_PERIOD
    samples = total_words // WORDS_PER_PERIOD + 1
    channels = {c.number: c for c in spec["channels"]}

    lines = [f"# e2e case {name}, written by dv/top/make_cases.py --case {name}", f"case {name}",
             f"seed {spec['seed']}", f"adc_words {total_words}", f"reset_word {reset_word}",
             f"reset_cycles {spec['reset_cycles']}"]
    for channel in spec["channels"]:
        lines.append(f"channel {channel.number} raster {channel.raster} "
                     f"phase_inc 0x{phase_increment(channel.raster * fg.CHANNEL_RASTER):08X} "
                     f"ring_log2 {channel.ring_log2} amplitude {channel.amplitude} es_n0_db {channel.es_n0_db}")

    baseband = {}
    for channel in spec["channels"]:
        noise = fg.add_noise(np.zeros(samples, dtype=complex), channel.es_n0_db, fg.BACKEND_SPS, rng)
        baseband[channel.number] = noise

    for number, burst in enumerate(spec["bursts"]):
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
        offset_hz = float(np.round(rng.uniform(-500.0, 500.0), 1))
        if burst.offset_hz is not None:
            offset_hz = burst.offset_hz
        delay = float(np.round(rng.uniform(0.0, 1.0), 4))
        carrier_phase = float(np.round(rng.uniform(0.0, 2 * np.pi), 4))
        signal = fg.burst(frame, fg.BACKEND_SPS, delay=delay, offset_hz=offset_hz, carrier_phase=carrier_phase)

        origin = 0 if burst.phase == 1 else phase2_word // WORDS_PER_PERIOD + 1
        start = origin + burst.start_period
        end = start + signal.size
        if end > samples:
            raise SystemExit(f"burst {number} runs past the end of the case")
        baseband[burst.channel][start:end] += signal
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
    for channel in spec["channels"]:
        centre = fg.channel_centre(channel.raster)
        wide = fg.to_adc_rate(baseband[channel.number], centre)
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
