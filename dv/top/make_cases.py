#!/usr/bin/env python3
"""Write the input cases of the top-level end-to-end tests.

A case is a description (committed as dv/tests/cases/e2e_<case>.txt) and the
ADC words it describes (written to the path given with --adc, a little-endian
int16 I/Q pair per word). The words are rebuilt from the fixed seed on every
run, and their SHA-256 is part of the description, so --check fails when the
stimulus is no longer the one that was committed. A two-antenna case also
writes antenna B's words, in the same form, to the path given with --adc-b and
records their SHA-256 as well. A one-antenna case leaves that file empty.

    dv/top/make_cases.py --case basic --out dv/tests/cases/e2e_basic.txt --adc build/e2e/e2e_basic.adc
    dv/top/make_cases.py --case basic --check dv/tests/cases/e2e_basic.txt --adc build/e2e/e2e_basic.adc
    dv/top/make_cases.py --case diversity --out dv/tests/cases/e2e_diversity.txt \
        --adc build/e2e_diversity/e2e_diversity.adc --adc-b build/e2e_diversity/e2e_diversity.adc_b
"""

import argparse
import functools
import hashlib
import os
import sys
from dataclasses import dataclass

import numpy as np
import reedsolo

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "pymodel"))
import framegen as fg  # noqa: E402

WORDS_PER_PERIOD = 600
# Periods from the end of a first-phase burst to the reset. The last symbol
# lies 32 periods before the end of the burst's samples, and the front-end
# delay of 43.5 periods, the timing unit's two samples, the record and a poll
# end about 19 periods after it.
RESET_CLEARANCE = 30
# Periods from the end of the last burst to the end of the drain, for the
# same delays without the poll before a reset
END_CLEARANCE = 20
# Periods from a channel's enable to its first burst. Its first ramp symbol
# then reaches the matched filter 15 to 20 samples after the burst detector's
# warm-up of 128 samples, so the floor seed in the warm-up's second half sees
# noise only.
LEAD = 68
# Periods by which a victim's samples are delayed before its matched filter
CANCEL_DELAY = 48
# Symbols from the last symbol of a frame to the first of the next one on its
# channel, where a case sends frames back to back
CLOSE_GAP = 6
ADC_RATE = 25.2e6
SPAN = fg.RRC_SPAN
LAST_SYNC_SYMBOL = fg.RAMP_SYMBOLS + len(fg.SYNC_WORD) - 1
LOCK_SYMBOL_INDEX = LAST_SYNC_SYMBOL + 1 + fg.LOCK_SYMBOL
# Symbols a slow tail runs on past the frame's own count, so that it still
# fills the support of the last symbol the timing unit finds in it
SLOW_TAIL_EXTRA = 8
# A lead-in is the frame's ramp and its first four sync symbols, and a rise
# takes four symbols
LEAD_IN_SYMBOLS = 8
RISE_SAMPLES = 16

# Erasure decoding cases. Wrong bytes sit 4.5 margin steps past a sector edge,
# so that the noise at 45 dB and the filters' residual distortion neither move
# them back nor below another byte. Right bytes of a conflict sit as far short
# of an edge.
EDGE_DISTANCE = 4 * 256 + 128
ERASURE_ON = 0x581  # enabled, threshold 8, at most 5 candidates
ERASURE_OFF = 0x580


@dataclass
class Channel:
    number: int
    raster: int
    ring_log2: int
    amplitude: float  # ADC LSBs for a unit symbol
    es_n0_db: float
    # Antennas enabled at the start, any of "A" and "B"
    antennas: str = "A"
    # Noise on antenna B against the noise of A in dB, None for none
    noise_b_db: float = None
    # A tone on antenna B in this channel: amplitude in ADC LSBs and offset from the centre in Hz
    tone_b: tuple = None
    # False leaves antenna A without noise on this raster
    noise_a: bool = True
    # Source channel of the canceller when this channel is a victim from its
    # first enable, in the phases listed or in all of them
    victim_of: int = None
    victim_phases: tuple = None


@dataclass
class Burst:
    channel: int
    phase: int  # 1 before the reset, 2 after it
    start_period: int  # from the first word of its phase
    length: int
    # delivered, lost, aborted (record closed early), dropped (ring full),
    # garbled (complete record with its codewords flagged as failed) or
    # restarted (a burst start on the frame's own rise drops its candidate)
    expect: str = "delivered"
    corrupt: bool = False
    error: str = "none"  # SLVERR on this record's "payload" or "header" write
    offset_hz: float = None  # random in +-500 Hz when not given
    raster: int = None  # the channel's own raster when not given
    cut_symbol: int = None  # the signal stops before this symbol
    # Signal level on each antenna in dB against the channel amplitude, None for no signal
    gain_a_db: float = 0.0
    gain_b_db: float = None
    # Antennas that must take part (bit 0 A, bit 1 B) by the rules of the
    # weights, 0 where the noise decides
    mask: int = 0
    # Symbols from the end of the previous burst of the channel to this one's
    # start, for bursts that follow each other closely
    gap_symbols: int = None
    # The record must be the one antenna A alone gives, but for B's power and
    # the weight bits that name B
    like_a: bool = False
    # The noisier antenna ("A" or "B") and the lowest and highest weight
    # shift the floors allow, None where the noise decides
    shifted: str = None
    shift: tuple = None
    # B's floor less A's before the firing sample, as the bit-true model
    # gives it, for a burst placed at an edge of the rule
    floor_difference: int = None
    # Erasure decoding: bytes of the final codeword sent wrong at full margin,
    # and sent wrong just past a sector edge (low reliability)
    hard_errors: int = 0
    wrong_bytes: int = 0
    # Three hard errors and four right bytes near an edge that together carry
    # a codeword of weight seven, so the errors-only and errata decodes conflict
    conflict: bool = False
    # The signal stops after the lock symbol, so noise fills the payload
    fade_payload: bool = False
    # After the lock symbol random symbols on a symbol clock slower by this
    # fraction take the payload's place at the same level, so the timing unit
    # follows them and the frame ends later than it was sent
    slow_tail: float = None
    # Whole samples by which the last symbol as received must come after the
    # sent one, checked on the model
    late_samples: int = 0
    # Frame symbols left out, as (first, count) counted from the first ramp
    # symbol, so that the burst fades for that long and comes back
    gap_in_frame: tuple = None
    # A short burst ahead of the frame: its first eight symbols at this level
    # in dB against the frame, then this many symbols of noise before the
    # frame's first symbol. The burst's start period is the lead-in's.
    lead_in: tuple = None
    # The frame's level rises by this many dB over four symbols from the
    # given sample, counted from the sample at the lock symbol's centre
    rise: tuple = None
    # Sent with the adjacent-channel source transmitter of the frame generator
    # (the cut RRC without a window), whose sidelobes reach the neighbours
    source_pulse: bool = False
    # On a victim: "cancelled" while its source burst is established, so the
    # record must carry status bit 6 and the frame must fail without
    # cancellation, or "uncancelled" while the channel is not yet a victim
    cancel: str = None
    needs_cancel: bool = False


@dataclass
class Event:
    period: int  # from the first word of its phase, applied mid-period
    action: str  # disable, enable, retune, hold, free, freeze, thaw, antennas, erasure, cancel
    channel: int = 0
    raster: int = None  # new raster of a retune
    antennas: str = None  # antennas enabled from here on
    value: int = None  # ERASURE_CTRL of an erasure event, CANCEL_CTRL of a cancel event
    phase: int = 1


def spread_channels(rng, count, numbers=None, taken=()):
    """Channels on distinct raster frequencies spread over the tuning span, no two adjacent and none
    next to a raster that is taken. The channel numbers follow the rasters upwards."""
    numbers = list(range(count)) if numbers is None else list(numbers)
    rasters = set()
    while len(rasters) < len(numbers):
        raster = int(rng.integers(-500, 500))
        if all(abs(raster - other) > 1 for other in rasters | set(taken)):
            rasters.add(raster)
    channels = []
    for number, raster in zip(numbers, sorted(rasters)):
        amplitude = float(np.round(rng.uniform(20.0, 30.0), 1))
        es_n0_db = float(np.round(rng.uniform(24.0, 28.0), 1))
        channels.append(Channel(number, raster, 1 + number % 2, amplitude, es_n0_db))
    return channels


def channel_bursts(rng, channels):
    """Two short bursts per channel, the first ones overlapping in time and the second a few symbols
    after the first."""
    bursts = []
    for channel in channels:
        first = Burst(channel.number, 1, LEAD + int(rng.integers(0, 31)), int(rng.integers(1, 7)))
        bursts.append(first)
    for channel in channels:
        bursts.append(Burst(channel.number, 1, 0, int(rng.integers(1, 5)), gap_symbols=int(rng.integers(5, 9))))
    return bursts


def burst_samples(length):
    """Samples a burst of this length takes at the back-end rate, tails included."""
    return int(np.ceil((fg.frame_symbol_count(length) - 1 + SPAN + 1) * fg.BACKEND_SPS)) + 1


def slow_tail_centres(length, slow, delay):
    """Symbol centres in symbols of a burst whose symbols after the lock symbol are spaced 1 + slow apart"""
    count = fg.frame_symbol_count(length) + SLOW_TAIL_EXTRA
    index = np.arange(count, dtype=float)
    after = index > LOCK_SYMBOL_INDEX
    index[after] = LOCK_SYMBOL_INDEX + (index[after] - LOCK_SYMBOL_INDEX) * (1.0 + slow)
    return index + SPAN / 2 + delay


def burst_span(burst):
    """Samples the burst takes at the back-end rate, tails included."""
    if burst.lead_in is not None:
        return lead_in_samples(burst) + burst_samples(burst.length)
    if burst.slow_tail is None:
        return burst_samples(burst.length)
    return int(np.ceil((slow_tail_centres(burst.length, burst.slow_tail, 1.0)[-1] + SPAN / 2) * fg.BACKEND_SPS)) + 1


def shape_at(symbols, centres, sps=fg.BACKEND_SPS, span=SPAN, alpha=fg.RRC_ALPHA):
    """fg.shape with symbol k peaking at sample centres[k] * sps."""
    half = span / 2
    total = int(np.ceil((centres[-1] + half) * sps)) + 1
    out = np.zeros(total, dtype=complex)
    offsets = np.arange(-int(np.ceil(half * sps)) - 1, int(np.ceil(half * sps)) + 2)
    index = np.floor(centres * sps).astype(np.int64)[:, None] + offsets
    t = index / sps - centres[:, None]
    inside = (index >= 0) & (index < total) & (np.abs(t) <= half)
    t = t[inside]
    window = 0.5 + 0.5 * np.cos(np.pi * t / half)
    value = np.broadcast_to(symbols[:, None], inside.shape)[inside]
    np.add.at(out, index[inside], value * fg.rrc_pulse(t, alpha) * window)
    return out


def slow_tail_burst(frame, burst, rng, delay, offset_hz, carrier_phase):
    """The frame up to its lock symbol, then random 8-PSK symbols on the slower clock."""
    centres = slow_tail_centres(burst.length, burst.slow_tail, delay)
    head = frame.symbols()[:LOCK_SYMBOL_INDEX + 1]
    tail = np.exp(1j * np.pi * rng.integers(0, 8, size=centres.size - head.size) / 4)
    signal = shape_at(np.concatenate([head, tail]), centres)
    return fg.frequency_shift(signal, offset_hz, fg.SYMBOL_RATE * fg.BACKEND_SPS, carrier_phase)


def gap_in_frame_burst(frame, first, count, delay, offset_hz, carrier_phase):
    """The frame with `count` symbols from `first` not sent."""
    symbols = frame.symbols()
    symbols[first:first + count] = 0.0
    signal = fg.shape(symbols, fg.BACKEND_SPS, delay)
    return fg.frequency_shift(signal, offset_hz, fg.SYMBOL_RATE * fg.BACKEND_SPS, carrier_phase)


def lead_in_samples(burst):
    """Samples from the start of a lead-in to the start of its frame"""
    return (LEAD_IN_SYMBOLS - 1 + burst.lead_in[1]) * fg.BACKEND_SPS


def rise_burst(frame, burst, delay, offset_hz, carrier_phase):
    """The frame behind its lead-in, if any, with its level rise. Returns the signal and the sample
    of it on which the frame starts."""
    symbols = frame.symbols()
    first = 0
    if burst.lead_in is not None:
        level, gap = burst.lead_in
        first = LEAD_IN_SYMBOLS - 1 + gap
        lead = symbols[:LEAD_IN_SYMBOLS] * 10 ** (level / 20)
        symbols = np.concatenate([lead, np.zeros(gap - 1, dtype=complex), symbols])
    signal = fg.frequency_shift(fg.shape(symbols, fg.BACKEND_SPS, delay), offset_hz,
                                fg.SYMBOL_RATE * fg.BACKEND_SPS, carrier_phase)
    if burst.rise is not None:
        offset, rise_db = burst.rise
        lock = int(np.floor((first + LOCK_SYMBOL_INDEX + SPAN / 2 + delay) * fg.BACKEND_SPS))
        steps = (np.arange(signal.size) - (lock + offset)) / RISE_SAMPLES
        signal = signal * 10 ** (rise_db / 20 * np.clip(steps, 0.0, 1.0))
    return signal, first * fg.BACKEND_SPS


def gap_in_frame_codewords(length, first, count):
    """Mask of the codewords with a byte whose decision needs a symbol that was not sent. A
    differential decision also needs the symbol before, so the symbol after the gap is lost too."""
    header_symbols = fg.RAMP_SYMBOLS + len(fg.SYNC_WORD)
    first_bit = (first - header_symbols) * fg.BITS_PER_SYMBOL - fg.HEADER_BITS
    last_bit = (first + count + 1 - header_symbols) * fg.BITS_PER_SYMBOL - fg.HEADER_BITS - 1
    if first_bit < 0:
        raise SystemExit("a gap in a frame must lie in its payload")
    mask = 0
    start = 0
    for number, k in enumerate(fg.codeword_lengths(length)):
        end = start + 8 * (k + fg.RS_PARITY)
        if first_bit < end and last_bit >= start:
            mask |= 1 << number
        start = end
    return mask


def follow_start(start, length, gap_symbols):
    """Start of a burst whose first symbol comes gap_symbols after the last symbol of a burst of
    this length that starts at start"""
    return start + int(round((fg.frame_symbol_count(length) - 1 + gap_symbols) * fg.BACKEND_SPS))


def phase_starts(burst_list, phase):
    """Starts of the bursts of a phase from its origin, with the followers placed"""
    starts = []
    previous = {}
    for burst in burst_list:
        start = burst.start_period
        if burst.gap_symbols is not None:
            start = follow_start(*previous[(burst.phase, burst.channel)], burst.gap_symbols)
        previous[(burst.phase, burst.channel)] = (start, burst.length)
        if burst.phase == phase:
            starts.append((start, burst))
    return starts


# Four channels on different raster frequencies. The signals stay above the
# squelch open level, so the squelch is open for a whole frame, and the noise
# below the squelch close level, so a channel is armed between bursts. The
# second frame of channels 4 and 7 follows the first one closely, and the
# reset comes while channel 7's second frame is received.
BASIC_CHANNELS = [
    Channel(1, -412, 2, 24.0, 26.0),
    Channel(4, -37, 0, 26.0, 25.0),
    Channel(7, 150, 2, 22.0, 24.0),
    Channel(12, 389, 2, 30.0, 28.0),
]
BASIC_BURSTS = [
    Burst(1, 1, LEAD, 30, offset_hz=487.5),
    Burst(4, 1, LEAD + 8, 1),
    Burst(7, 1, LEAD + 16, 17, corrupt=True),
    Burst(12, 1, LEAD + 24, 23, offset_hz=-496.0),
    Burst(4, 1, 0, 6, gap_symbols=CLOSE_GAP),
    Burst(7, 1, 0, 3, expect="lost", gap_symbols=CLOSE_GAP),
    Burst(1, 2, LEAD, 9, error="payload"),
    Burst(12, 2, LEAD + 8, 9, offset_hz=499.0),
    Burst(7, 2, LEAD + 16, 4),
    Burst(4, 2, LEAD + 24, 2, error="header"),
]

# The error paths, one channel each and all at the same time. The bridge time
# is cut to 64 samples so that a second burst can start within a short frame.
FAULT_CHANNELS = [
    Channel(2, -301, 2, 24.0, 26.0),
    Channel(5, -88, 2, 26.0, 25.0),
    Channel(9, 120, 2, 22.0, 26.0),
    Channel(14, 377, 0, 28.0, 27.0),
]
FAULT_RETUNE_RASTER = -60
FAULT_BURSTS = [
    # Disabled in its payload, enabled again after its last symbol, then a
    # new burst after the warm-up
    Burst(2, 1, LEAD, 4, expect="aborted"),
    Burst(2, 1, 344 + LEAD, 1),
    # Retuned in its payload, then a burst on the new raster
    Burst(5, 1, LEAD + 4, 4, expect="garbled"),
    Burst(5, 1, 398, 1, raster=FAULT_RETUNE_RASTER),
    # Faded out after its header, and a new burst while it is open
    Burst(9, 1, LEAD + 8, 24, expect="aborted", cut_symbol=40),
    Burst(9, 1, 378, 1),
    # One slot that the host keeps, so the second frame finds no room
    Burst(14, 1, LEAD + 12, 1),
    Burst(14, 1, 356, 1, expect="dropped"),
]
FAULT_EVENTS = [
    Event(0, "hold", 14),
    Event(260, "retune", 5, raster=FAULT_RETUNE_RASTER),
    Event(318, "disable", 2),
    Event(344, "enable", 2),
    Event(608, "free", 14),
]

# The remaining eight channels on random rasters of their own, two short
# bursts each, so that all sixteen channels receive at once
SPREAD_NUMBERS = [0, 3, 6, 8, 10, 11, 13, 15]


def basic_channels(rng, count):
    fixed = BASIC_CHANNELS + FAULT_CHANNELS
    taken = [c.raster for c in fixed] + [FAULT_RETUNE_RASTER]
    return fixed + spread_channels(rng, count, SPREAD_NUMBERS, taken)


def basic_bursts(rng, channels):
    spread = [c for c in channels if c.number in SPREAD_NUMBERS]
    return BASIC_BURSTS + FAULT_BURSTS + channel_bursts(rng, spread)


CASES = {
    # The four channels of the reset, the error paths on four more and two
    # bursts on each of the other eight, all before the reset. After it only
    # the first four receive.
    "basic": dict(
        seed=20417,
        reset_period=730,
        reset_cycles=40,
        end_period=0,
        tail_periods=14,
        drain_cycles=60000,
        registers=[("BRIDGE_TIME", 64)],
        channels=basic_channels,
        bursts=basic_bursts,
        events=FAULT_EVENTS,
    ),
    # Write responses withheld for three frames of one channel, sent back to
    # back. The third frame's open finds the channel's first record bank still
    # waiting for its data response, so the DMA stops taking record tokens
    # until the thaw. The thaw comes after the third frame's data beat, which
    # is the token that finds the DMA not ready.
    "stall": dict(
        seed=8191,
        end_period=0,
        tail_periods=36,
        drain_cycles=60000,
        channels=[Channel(3, 211, 2, 25.0, 26.0)],
        bursts=[
            Burst(3, 1, LEAD, 1),
            Burst(3, 1, 0, 1, gap_symbols=CLOSE_GAP),
            Burst(3, 1, 0, 1, gap_symbols=CLOSE_GAP),
        ],
        events=[
            Event(150, "freeze"),
            Event(830, "thaw"),
        ],
    ),
    # Two antennas on every channel unless stated, with the same noise on
    # both. Channel 3 runs at a high Es/N0 with B 6 dB weaker, so the record
    # powers must differ by that much, and its second frame follows 4 symbols
    # after the first. That pair sets the reset, which comes while channel 8
    # receives on both antennas, and the same rings receive again afterwards.
    "diversity": dict(
        seed=1201,
        antennas=True,
        reset_period=625,
        reset_cycles=40,
        end_period=0,
        tail_periods=20,
        drain_cycles=60000,
        channels=[
            Channel(0, -470, 2, 25.0, 26.0, "AB", 0.0),
            Channel(1, -405, 2, 24.0, 27.0, "AB", 0.0),
            Channel(2, -338, 2, 26.0, 25.0, "AB", 0.0),
            Channel(3, -270, 2, 26.0, 40.0, "AB", 0.0),
            Channel(4, -201, 2, 24.0, 26.0, "A", 0.0),
            Channel(5, -133, 2, 25.0, 26.0, "B", 0.0),
            Channel(6, -64, 2, 25.0, 26.0, "", 0.0),
            Channel(7, 12, 2, 27.0, 26.0, "AB", 0.0),
            Channel(8, 77, 2, 25.0, 26.0, "AB", 0.0),
        ],
        bursts=[
            # Equal branches, independent noise and carrier phases
            Burst(0, 1, 100, 6, gain_b_db=0.0, mask=3),
            # B 20 dB weaker, and A 20 dB weaker
            Burst(1, 1, 104, 4, gain_b_db=-20.0, mask=3),
            Burst(7, 1, 108, 4, gain_a_db=-20.0, gain_b_db=0.0, mask=3),
            # Noise alone on B
            Burst(2, 1, 112, 3, gain_b_db=None, mask=3),
            # Two frames close together at a high Es/N0
            Burst(3, 1, 100, 1, gain_b_db=-6.0, mask=3),
            Burst(3, 1, 0, 1, gain_b_db=-6.0, mask=3, gap_symbols=4),
            # B disabled while its words carry another burst
            Burst(4, 1, 116, 2, mask=1),
            Burst(4, 1, 126, 3, gain_a_db=None, gain_b_db=0.0, expect="unseen"),
            # B alone, and neither antenna
            Burst(5, 1, 120, 2, gain_b_db=0.0, mask=2),
            Burst(6, 1, 124, 2, gain_b_db=0.0, expect="unseen"),
            # Locked on both antennas when the reset comes
            Burst(8, 1, 375, 1, gain_b_db=0.0, expect="lost"),
            Burst(0, 2, 100, 1, gain_b_db=0.0, mask=3),
            Burst(8, 2, 102, 1, gain_b_db=-3.0, mask=3),
            Burst(5, 2, 104, 1, gain_b_db=0.0, mask=2),
        ],
    ),
    # B much noisier than A, or carrying a full-scale tone. Both squelch levels
    # lie above every log power, so that B's noise keeps no squelch open and
    # every channel stays armed between bursts.
    "diversity_noisy": dict(
        seed=4409,
        antennas=True,
        end_period=0,
        tail_periods=20,
        drain_cycles=60000,
        registers=[("SQUELCH_OPEN", 0x3000), ("SQUELCH_CLOSE", 0x2F00)],
        channels=[
            Channel(0, -300, 2, 25.0, 26.0, "AB", 20.0),
            Channel(1, -152, 2, 25.0, 26.0, "AB", 36.0),
            Channel(2, 40, 2, 25.0, 15.0, "AB", 0.0, tone_b=(32000.0, 1500.0)),
            Channel(3, 181, 2, 25.0, 27.0, "AB", 10.0),
            Channel(4, 263, 2, 25.0, 27.0, "A", 10.0),
            Channel(5, 392, 2, 25.0, 27.0, "A", 10.0),
        ],
        bursts=[
            # The burst on both antennas, B 20 and 36 dB noisier
            Burst(0, 1, 100, 1, gain_b_db=0.0),
            Burst(1, 1, 106, 1, gain_b_db=0.0, mask=1, like_a=True),
            # A at 15 dB with a tone on B in the channel
            Burst(2, 1, 112, 1, mask=1, like_a=True),
            # B disabled and enabled within a frame
            Burst(3, 1, 104, 1, gain_b_db=0.0, mask=3),
            Burst(4, 1, 110, 1, gain_b_db=0.0, mask=1),
            # B enabled shortly before a burst, so its floor is not warm yet
            Burst(5, 1, 118, 1, gain_b_db=0.0, mask=1),
        ],
        events=[
            Event(150, "antennas", 5, antennas="AB"),
            Event(250, "antennas", 3, antennas="A"),
            Event(256, "antennas", 4, antennas="AB"),
        ],
    ),
    # Each antenna of a channel carries its own burst, and only one antenna is
    # enabled: A on channels 0 to 7 and B on channels 8 to 15
    "diversity_isolation": dict(
        seed=7717,
        antennas=True,
        end_period=0,
        tail_periods=20,
        drain_cycles=60000,
        channels=lambda rng, count: [
            Channel(c.number, c.raster, c.ring_log2, c.amplitude, c.es_n0_db, "A" if c.number < 8 else "B", 0.0)
            for c in spread_channels(rng, count)
        ],
        bursts=lambda rng, channels: isolation_bursts(rng, channels),
    ),
    # B left disabled at its reset value while its words are full-scale
    # noise, then enabled on zero words. The records must be those of
    # antenna A alone throughout. The noise covers every sample of the first
    # four bursts, and B is enabled just after it.
    "diversity_off": dict(
        seed=9001,
        antennas=True,
        reference=True,
        junk_b_period=376,
        end_period=0,
        tail_periods=20,
        drain_cycles=60000,
        channels=[
            Channel(2, -260, 2, 25.0, 26.0, "A"),
            Channel(6, -31, 2, 24.0, 25.0, "A"),
            Channel(10, 205, 2, 27.0, 27.0, "A"),
            Channel(13, 431, 2, 23.0, 26.0, "A"),
        ],
        bursts=[
            Burst(2, 1, 100, 1, mask=1),
            Burst(6, 1, 101, 1, mask=1),
            Burst(10, 1, 102, 1, mask=1),
            Burst(13, 1, 103, 1, mask=1),
            # After B's warm-up, so that its zero floor is warm and too low to count
            Burst(2, 1, 439, 1, mask=1),
            Burst(6, 1, 438, 1, mask=1),
            Burst(10, 1, 437, 1, mask=1),
            Burst(13, 1, 436, 1, mask=1),
        ],
        events=[Event(377, "antennas", channel, antennas="AB") for channel in (2, 6, 10, 13)],
    ),
    # The weight rule at the edge of the cap with either antenna the noisier,
    # and with one floor or none above the floor minimum. The squelch never
    # opens, as in diversity_noisy, so the noisy antennas keep no channel from
    # arming. Before the firing sample the noisier floor lies 1,919, 1,920 and
    # 1,921 above the quieter one, and the rounding reaches 8 octaves at 1,920.
    # B's noise levels were chosen with the bit-true model with the channels
    # enabled from word 40, as the harness enables them. The tuner's phase
    # starts on a channel's first enabled word, and its rounding moves a floor
    # with that word, by tens of units at amplitude 25. The edge channels run
    # at amplitude 400, so that a change of the other channels' levels moves
    # their floors by a few units at most. The harness checks the differences
    # in its model, so a change that moves the floors fails the case, and the
    # levels must then be chosen again. The noise is drawn for the 449 samples
    # of the case the levels were chosen on, so that the shorter end keeps
    # every word before it.
    "diversity_weights": dict(
        seed=6101,
        antennas=True,
        end_period=0,
        tail_periods=20,
        drain_cycles=60000,
        noise_samples=449,
        enable_word=40,
        registers=[("SQUELCH_OPEN", 0x3000), ("SQUELCH_CLOSE", 0x2F00)],
        channels=[
            Channel(0, -430, 2, 400.0, 10.0, "AB", -22.8744),
            Channel(1, -340, 2, 400.0, 10.0, "AB", -23.8538),
            Channel(2, -70, 2, 25.0, 26.0, "AB", 0.0, noise_a=False),
            Channel(3, 110, 2, 25.0, 26.0, "AB", None, noise_a=False),
            Channel(4, 290, 2, 400.0, 26.0, "AB", 22.3796),
            Channel(5, 470, 2, 400.0, 26.0, "AB", 24.598),
            Channel(6, -250, 2, 400.0, 26.0, "AB", 1.357),
            Channel(7, -160, 2, 400.0, 10.0, "AB", -23.0042),
            Channel(8, 200, 2, 400.0, 26.0, "AB", 23.5478),
        ],
        bursts=[
            # A noisier, one unit inside the cap's edge, at it and one beyond
            Burst(0, 1, 100, 1, gain_b_db=0.0, mask=3, shifted="A", shift=(7, 7), floor_difference=-1919),
            Burst(1, 1, 103, 1, gain_b_db=0.0, mask=2, shifted="A", shift=(0, 0), floor_difference=-1920),
            Burst(7, 1, 104, 1, gain_b_db=0.0, mask=2, shifted="A", shift=(0, 0), floor_difference=-1921),
            # A enabled without noise or signal, so only B's floor is valid
            Burst(2, 1, 106, 1, gain_a_db=None, gain_b_db=0.0, mask=2, shifted="A", shift=(0, 0)),
            # No noise on either antenna: no floor is valid, and the ramps decide
            Burst(3, 1, 109, 1, gain_b_db=0.0, shifted="A", shift=(0, 0)),
            # B noisier, the same three differences
            Burst(4, 1, 112, 1, gain_b_db=0.0, mask=3, shifted="B", shift=(7, 7), floor_difference=1919),
            Burst(5, 1, 115, 1, gain_b_db=0.0, mask=1, shifted="B", shift=(0, 0), floor_difference=1920),
            Burst(8, 1, 110, 1, gain_b_db=0.0, mask=1, shifted="B", shift=(0, 0), floor_difference=1921),
            # Equal floors, where the shifted bit names B
            Burst(6, 1, 101, 1, gain_b_db=0.0, mask=3, shifted="B", shift=(0, 0), floor_difference=0),
        ],
    ),
    # Erasure decoding at 45 dB, so that only the bytes sent near a sector edge
    # are unreliable. The case enables it with threshold 8 and at most five
    # candidates. The write in period 330 disables it while the first frame of
    # channel 1 is in its payload: that frame keeps the setting of its open and
    # is corrected, its successor is not. Channels 4 and 7 send three and four
    # full-margin byte errors in a shortened final codeword under each setting,
    # channel 12 a frame whose payload fades into noise. Channels 3, 6, 10 and
    # 14 carry four and five wrong bytes in final codewords of 75 bytes and
    # more and a conflict whose erasures are parity bytes, and channels 2 and 9
    # receive on both antennas. All of these open before the write in period
    # 330. Erasure decoding is on again when the reset comes in the middle of
    # a frame, and the first read after the reset finds ERASURE_CTRL at its
    # reset value.
    "erasure": dict(
        seed=3301,
        antennas=True,
        reset_period=1200,
        reset_cycles=40,
        end_period=0,
        tail_periods=20,
        drain_cycles=60000,
        registers=[("ERASURE_CTRL", ERASURE_ON)],
        channels=[
            Channel(1, -412, 2, 25.0, 45.0),
            Channel(4, -37, 2, 25.0, 45.0),
            Channel(7, 150, 2, 25.0, 45.0),
            Channel(12, 389, 2, 25.0, 45.0),
            Channel(3, -330, 2, 25.0, 45.0),
            Channel(6, 40, 2, 25.0, 45.0),
            Channel(10, 290, 2, 25.0, 45.0),
            Channel(14, 450, 2, 25.0, 45.0),
            # At 45 dB the noise lies below the ADC's resolution, so the floors
            # and with them the antennas that take part are left to the model
            Channel(2, -260, 2, 25.0, 45.0, "AB", 0.0),
            Channel(9, 205, 2, 25.0, 45.0, "AB", 0.0),
        ],
        bursts=[
            Burst(1, 1, 100, 7, wrong_bytes=4, mask=1),
            Burst(4, 1, 104, 12, hard_errors=3, mask=1),
            Burst(7, 1, 108, 12, hard_errors=4, mask=1),
            Burst(12, 1, 112, 6, fade_payload=True, expect="faded", mask=1),
            Burst(1, 1, 450, 7, wrong_bytes=4, mask=1),
            Burst(4, 1, 454, 12, hard_errors=3, mask=1),
            Burst(7, 1, 458, 12, hard_errors=4, mask=1),
            Burst(12, 1, 920, 7, wrong_bytes=4, expect="lost", mask=1),
            Burst(1, 2, 100, 7, wrong_bytes=4, mask=1),
            Burst(4, 2, 104, 12, hard_errors=3, mask=1),
            # Final codewords of 75 and 78 bytes, and the conflict at 80
            Burst(14, 1, 100, 74, conflict=True, mask=1),
            Burst(6, 1, 102, 72, wrong_bytes=4, mask=1),
            Burst(3, 1, 104, 69, wrong_bytes=5, mask=1),
            Burst(10, 1, 106, 69, wrong_bytes=5, mask=1),
            # Equal branches, and B 6 dB weaker
            Burst(2, 1, 100, 69, wrong_bytes=5, gain_b_db=0.0),
            Burst(9, 1, 106, 7, wrong_bytes=4, gain_b_db=-6.0),
        ],
        events=[
            Event(330, "erasure", value=ERASURE_OFF),
            Event(800, "erasure", value=ERASURE_ON),
        ],
    ),
}


# A frame whose payload gives way after the lock symbol to random symbols on
# a symbol clock 2 % slow, at the frame's level so that no burst starts and
# the squelch stays open. The timing unit follows them, stuffing a sample
# about every twelve symbols, so the frame's last symbol as received comes
# several samples after the sent one. Four samples are 34,000 cycles, more
# than the 20,880 cycles the accounting bound adds to the frame's end.
CASES["late_end"] = dict(
    seed=5209,
    end_period=0,
    tail_periods=14,
    drain_cycles=60000,
    channels=[Channel(5, 120, 2, 25.0, 28.0)],
    bursts=[Burst(5, 1, LEAD, 30, expect="faded", slow_tail=0.02, late_samples=4)],
)

# Four channels whose noise puts the ramp threshold below SQUELCH_OPEN, so
# that the ramp fires a few samples before the squelch opens and the channel
# arms again on those samples. Each frame leaves out about twelve symbols in
# its payload. The gap closes the squelch and completes a calm spell while the
# frame is open, and the frame must still run to its length, with the
# codewords under the gap failed.
CASES["gap_in_frame"] = dict(
    seed=4813,
    end_period=0,
    tail_periods=14,
    drain_cycles=60000,
    channels=[
        Channel(2, -347, 2, 25.0, 28.0),
        Channel(6, -96, 2, 23.0, 27.0),
        Channel(11, 158, 2, 26.0, 28.0),
        Channel(15, 421, 2, 24.0, 26.0),
    ],
    bursts=[
        Burst(2, 1, LEAD, 20, expect="faded", gap_in_frame=(40, 12)),
        Burst(6, 1, LEAD + 5, 14, expect="faded", gap_in_frame=(36, 13)),
        Burst(11, 1, LEAD + 10, 16, expect="faded", gap_in_frame=(44, 13)),
        Burst(15, 1, LEAD + 15, 12, expect="faded", gap_in_frame=(38, 12)),
    ],
)

# Sixteen channels, each with a frame that the frame sync finds in a running
# search at a level between SQUELCH_OPEN and the ramp threshold. A lead-in
# 15 dB up starts the search, and the 48 symbols of noise after it close the
# squelch, arm the channel and complete a calm spell. Near the end of its
# header the frame rises by 10 dB across the threshold, first above it from
# 12 samples before the sample that completes the header to 5 samples after
# it. A ramp there must wait for the header check or meet the open frame, so
# the frame ends in a complete record. The rises of frames 0, 2 and 7 come 8
# and 12 samples before that sample, before the check is due, so their burst
# starts drop the candidate as every burst start does and the frames never
# lock. The long tail lets a burst started at a lock finish its acquisition,
# so that the abort it causes falls inside the case.
RISE_LEAD_IN = (15.0, 48)
RISE_DB = 10.0
# Start of each channel's rise in samples from its lock symbol's centre, chosen
# with the bit-true model for the channels enabled from word 200. In channel
# order, they put the first sample above the threshold at -8, -3, -12, -2, +2,
# -2, 0, -8, -7, +1, 0, +5, -5, -1, -1 and +1 samples from the lock sample.
RISE_STARTS = [-23, -13, -22, -11, -8, -10, -12, -21, -21, -9, -14, -10, -21, -10, -10, -15]
RISE_RESTARTED = (0, 2, 7)
CASES["rise_at_lock"] = dict(
    seed=3917,
    end_period=0,
    tail_periods=40,
    drain_cycles=60000,
    enable_word=200,
    registers=[("RAMP_DELTA", 3000), ("SEARCH_LENGTH", 255)],
    channels=lambda rng, count: [Channel(c.number, c.raster, 2, 37.5, 27.0) for c in spread_channels(rng, count)],
    bursts=lambda rng, channels: [
        Burst(c.number, 1, LEAD + c.number, 1, lead_in=RISE_LEAD_IN, rise=(RISE_STARTS[c.number], RISE_DB),
              expect="restarted" if c.number in RISE_RESTARTED else "delivered")
        for c in channels
    ],
)

# Resets of one cycle, each released so that the first cycle after it
# carries an ADC word and an APB read. Every channel receives on both
# antennas. The first reset comes once the samples of the first periods have
# left the matched filter, the second while channels 3 and 12 are in their
# frames and the records of two earlier frames have just been written. The
# block is programmed again after each reset and must then receive as after
# any other. The frames cut by the second reset go on in the words after it,
# so the frames after it are sent on other channels.
PULSE_FIRST_RESET = 8
PULSE_SECOND_RESET = 380
CASES["reset_pulse"] = dict(
    seed=7140,
    antennas=True,
    reset_period=[PULSE_FIRST_RESET, PULSE_FIRST_RESET + 1 + PULSE_SECOND_RESET],
    reset_cycles=1,
    end_period=0,
    tail_periods=14,
    drain_cycles=60000,
    channels=lambda rng, count: [
        Channel(c.number, c.raster, c.ring_log2, c.amplitude, c.es_n0_db, "AB", 0.0)
        for c in spread_channels(rng, count)
    ],
    bursts=[
        Burst(5, 2, LEAD, 1, gain_b_db=0.0, mask=3),
        Burst(9, 2, LEAD + 6, 1, gain_b_db=-3.0, mask=3),
        Burst(3, 2, 150, 6, gain_b_db=0.0, expect="lost"),
        Burst(12, 2, 156, 6, gain_b_db=-6.0, expect="lost"),
        Burst(7, 3, LEAD, 1, gain_b_db=0.0, mask=3),
        Burst(14, 3, LEAD + 4, 1, gain_b_db=0.0, mask=3),
    ],
)

# Interference canceller cases. Channel 5 is the source and sends with the
# frame generator's source transmitter at L1 above its victims, the level at
# which the float model's victim loses one symbol in ten without cancellation
# at its own 1e-2 point (Verification document, section Canceller float study).
# Channel 4 lies 25 kHz below it with antenna A alone and channel 6 25 kHz
# above it with both antennas on both channels. The source's noise has the
# density of channel 4's.
CANCEL_L1_DB = 39.9
CANCEL_SOURCE = 5
CANCEL_ON = 0x01 | CANCEL_SOURCE << 4
CANCEL_ES_N0_DB = 17.0
# The two-antenna victim runs 3 dB lower, so that it too fails without
# cancellation
CANCEL_ES_N0_B_DB = 14.0
VICTIM_AMPLITUDE = 25.0
# The source pulse is 10 symbols shorter than a burst's, so a source burst
# starts 20 periods later to reach the burst detector after the same warm-up
SOURCE_START = LEAD + 20
# Symbols from the source's first symbol to its acquisition, and from there
# until the float study's residual at FAST 3 lies 6 dB below the noise
ACQUISITION_SYMBOLS = 26
SETTLE_SYMBOLS = 128
SETTLED = SOURCE_START + 4 * (ACQUISITION_SYMBOLS + SETTLE_SYMBOLS)
ESTABLISHED = SOURCE_START + 4 * ACQUISITION_SYMBOLS + 8
# A victim's burst detector can fire when the source's leakage arrives, while
# its floor is still rising after the enable, and its frame sync then
# searches for 64 symbols at the slow step. At the reset value of CANCEL_STEP
# the float study's residual settles within 1 dB of its floor after 1,312
# symbols.
SEARCH_SYMBOLS = 64
RESET_STEP_SETTLE_SYMBOLS = 1312


def source_length(end):
    """Payload bytes of the longest source frame from SOURCE_START whose pulses end by period `end`"""
    length = 1
    while SOURCE_START + (fg.frame_symbol_count(length + 1) + fg.SOURCE_SPAN) * fg.BACKEND_SPS <= end:
        length += 1
    return length


def cancel_channels(victims_in=None):
    source_level = 10 ** (CANCEL_L1_DB / 20)
    return [
        Channel(4, 210, 2, VICTIM_AMPLITUDE, CANCEL_ES_N0_DB, "A", victim_of=CANCEL_SOURCE, victim_phases=victims_in),
        Channel(CANCEL_SOURCE, 211, 2, VICTIM_AMPLITUDE * source_level, CANCEL_ES_N0_DB + CANCEL_L1_DB, "AB", 0.0),
        Channel(6, 212, 2, VICTIM_AMPLITUDE, CANCEL_ES_N0_B_DB, "AB", 0.0, victim_of=CANCEL_SOURCE),
    ]


# The erasure case shortened: first bursts after LEAD periods, every final
# codeword of the long frames at 75 bytes, the reset in period 1110 and a
# 7-byte frame on channel 4 after it. The timing unit ends its faded frame on
# channel 12 three samples after the sent one. It stays out of make test,
# which runs the longer case.
CASES["erasure_short"] = dict(
    CASES["erasure"],
    reset_period=1110,
    tail_periods=14,
    bursts=[
        Burst(1, 1, LEAD, 7, wrong_bytes=4, mask=1),
        Burst(4, 1, LEAD + 4, 12, hard_errors=3, mask=1),
        Burst(7, 1, LEAD + 8, 12, hard_errors=4, mask=1),
        Burst(12, 1, LEAD + 12, 6, fade_payload=True, expect="faded", mask=1),
        Burst(1, 1, 418, 7, wrong_bytes=4, mask=1),
        Burst(4, 1, 422, 12, hard_errors=3, mask=1),
        Burst(7, 1, 426, 12, hard_errors=4, mask=1),
        Burst(12, 1, 830, 7, wrong_bytes=4, expect="lost", mask=1),
        Burst(1, 2, LEAD, 7, wrong_bytes=4, mask=1),
        Burst(4, 2, LEAD + 4, 7, hard_errors=3, mask=1),
        Burst(14, 1, LEAD, 69, conflict=True, mask=1),
        Burst(6, 1, LEAD + 2, 69, wrong_bytes=4, mask=1),
        Burst(3, 1, LEAD + 4, 69, wrong_bytes=5, mask=1),
        Burst(10, 1, LEAD + 6, 69, wrong_bytes=5, mask=1),
        Burst(2, 1, LEAD, 69, wrong_bytes=5, gain_b_db=0.0),
        Burst(9, 1, LEAD + 6, 7, wrong_bytes=4, gain_b_db=-6.0),
    ],
    events=[
        Event(310, "erasure", value=ERASURE_OFF),
        Event(710, "erasure", value=ERASURE_ON),
    ],
)


# Both victims send a frame once the source is established, which the model
# loses without cancellation, with FAST 3 (Verification document, section
# Canceller float study). A search after a false burst start at the source's
# onset leaves a victim about 100 symbols at the fast step before its frame. The reset comes while the source still sends, and after it the
# victims are enabled again under the rest of the source's burst.
CANCEL_BYTES = 12
CANCEL_RESET = SETTLED + 8 + burst_samples(CANCEL_BYTES) + CANCEL_DELAY + RESET_CLEARANCE + 1
CASES["cancel"] = dict(
    seed=2512,
    antennas=True,
    reset_period=CANCEL_RESET,
    reset_cycles=40,
    enable_word=300,
    end_period=50,
    drain_cycles=60000,
    registers=[("CANCEL_STEP", 0x0A03), ("SQUELCH_OPEN", 0x1100), ("SQUELCH_CLOSE", 0x1000)],
    channels=cancel_channels(),
    bursts=lambda rng, channels: [
        Burst(CANCEL_SOURCE, 1, SOURCE_START, source_length(CANCEL_RESET + 30), source_pulse=True, gain_b_db=0.0,
              expect="lost"),
        Burst(4, 1, SETTLED, CANCEL_BYTES, cancel="cancelled", needs_cancel=True),
        Burst(6, 1, SETTLED + 8, CANCEL_BYTES, gain_b_db=0.0, cancel="cancelled", needs_cancel=True),
    ],
)

# The same at the reset value of CANCEL_STEP and after the float study's
# convergence time for it, with longer frames, between a reset on noise alone
# and a reset in mid-traffic. In phase 3 channel 4 starts without
# cancellation. Its CANCEL_CTRL is written while it is enabled, so its first
# frame under the established source is not cancelled, and after a disable and
# an enable its second frame is. Both frames and channel 6's last one come 8 dB
# stronger, so that they are received with cancellation off and before the
# taps have converged. The seed also puts a rise of channel 4's rise detector
# on the 64th sample after that enable.
QUIET_RESET = 90
LONG_SETTLED = SOURCE_START + 4 * (ACQUISITION_SYMBOLS + SEARCH_SYMBOLS + RESET_STEP_SETTLE_SYMBOLS)
LONG_RESET = LONG_SETTLED + 600
CASES["cancel_long"] = dict(
    seed=2534,
    antennas=True,
    # Phase 2 starts in the period after the first reset
    reset_period=[QUIET_RESET, QUIET_RESET + 1 + LONG_RESET],
    reset_cycles=40,
    enable_word=300,
    end_period=0,
    tail_periods=80,
    drain_cycles=60000,
    registers=[("SQUELCH_OPEN", 0x1100), ("SQUELCH_CLOSE", 0x1000)],
    channels=cancel_channels(victims_in=(1, 2)),
    bursts=lambda rng, channels: [
        Burst(CANCEL_SOURCE, 2, SOURCE_START, source_length(LONG_RESET + 80), source_pulse=True, gain_b_db=0.0,
              expect="lost"),
        Burst(4, 2, LONG_SETTLED, 20, cancel="cancelled", needs_cancel=True),
        Burst(6, 2, LONG_SETTLED + 8, 20, gain_b_db=0.0, cancel="cancelled", needs_cancel=True),
        Burst(CANCEL_SOURCE, 3, SOURCE_START, 60, source_pulse=True, gain_b_db=0.0),
        Burst(4, 3, ESTABLISHED, 1, gain_a_db=8.0, cancel="uncancelled"),
        Burst(4, 3, ESTABLISHED + 400, 1, gain_a_db=8.0, cancel="cancelled"),
        Burst(6, 3, ESTABLISHED + 408, 1, gain_a_db=8.0, gain_b_db=8.0, cancel="cancelled"),
    ],
    events=[
        Event(150, "cancel", 4, value=CANCEL_ON, phase=3),
        Event(ESTABLISHED + 320, "disable", 4, phase=3),
        Event(ESTABLISHED + 324, "enable", 4, phase=3),
    ],
)


def isolation_bursts(rng, channels):
    """A burst on each antenna of every channel, the second a little later."""
    bursts = []
    for channel in channels:
        own = 1 if channel.antennas == "A" else 2
        first = int(rng.integers(100, 105))
        second = first + int(rng.integers(4, 13))
        lengths = [1, 1]
        on_a = Burst(channel.number, 1, first, lengths[0], gain_a_db=0.0, gain_b_db=None)
        on_b = Burst(channel.number, 1, second, lengths[1], gain_a_db=None, gain_b_db=0.0)
        if own == 2:
            on_a, on_b = Burst(channel.number, 1, first, lengths[0], gain_a_db=None, gain_b_db=0.0), \
                Burst(channel.number, 1, second, lengths[1], gain_a_db=0.0, gain_b_db=None)
        on_a.mask = own
        on_b.expect = "unseen"
        bursts += [on_a, on_b]
    return bursts


def wide_per_sample():
    """Samples of the source transmitter's stream per sample at the back-end rate"""
    return fg.WIDE_SPS // fg.BACKEND_SPS


def source_burst(frame, delay, offset_hz, carrier_phase):
    """A frame sent by the source transmitter, at 840 kS/s"""
    shaped = fg.shape_fast(frame.symbols(), fg.WIDE_SPS, delay, fg.SOURCE_SPAN, window=False)
    return fg.frequency_shift(shaped, offset_hz, fg.WIDE_RATE, carrier_phase)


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


def erasure_setting(value):
    """Enable, threshold and stored maximum of an ERASURE_CTRL value."""
    maximum = min(5, max(1, value >> 8 & 7))
    return bool(value & 1), value >> 4 & 15, maximum


def erasure_in_force(spec, events, burst_phase, word, reset_word):
    """ERASURE_CTRL when a frame with its sync at `word` opens: the case's value, then the writes before it."""
    value = dict(spec.get("registers", [])).get("ERASURE_CTRL", 0x420)
    if burst_phase > 1:
        return value
    for event in events:
        at = event.period * WORDS_PER_PERIOD + WORDS_PER_PERIOD // 2
        if event.action == "erasure" and at <= word and not (reset_word and at >= reset_word):
            value = event.value
    return value


def weight_seven_split(length, rng):
    """Coded positions and values of three errors, and four erasure positions, in the final codeword
    whose union is the support of a codeword of weight seven (one data byte and the six parity bytes)."""
    spans = fg.codeword_lengths(length)
    start = sum(k + fg.RS_PARITY for k in spans[:-1])
    k = spans[-1]
    data = bytearray(k)
    position = int(rng.integers(0, k))
    data[position] = int(rng.integers(1, 256))
    other = fg.rs_encode_payload(bytes(data))
    if sum(1 for value in other if value) != 7:
        raise SystemExit("the single-byte codeword does not have weight seven")
    errors = [position, k, k + 1]
    erasures = [k + 2, k + 3, k + 4, k + 5]
    return [(start + i, other[i]) for i in errors], [start + i for i in erasures]


def erasure_frame(frame, burst, rng, setting):
    """Put the burst's errors into the frame. Returns the rotations, the received data and the outcome."""
    spans = fg.codeword_lengths(burst.length)
    start = sum(k + fg.RS_PARITY for k in spans[:-1])
    size = spans[-1] + fg.RS_PARITY
    coded = bytearray(frame.coded)
    edges = []
    if burst.conflict:
        errors, erasures = weight_seven_split(burst.length, rng)
        for index, value in errors:
            coded[index] ^= value
        edges.append((erasures, False))
    positions = [start + int(p) for p in rng.choice(size, burst.hard_errors + burst.wrong_bytes, replace=False)]
    for index in positions[:burst.hard_errors]:
        coded[index] ^= int(rng.integers(1, 256))
    if burst.wrong_bytes:
        edges.append((positions[burst.hard_errors:], True))
    rebuild(frame, bytes(coded))
    rotations = {}
    for indices, wrong in edges:
        fg.edge_rotations(frame.bits, indices, wrong, EDGE_DISTANCE, rotations)
    received = fg.received_coded(frame.bits, rotations, frame.seed, len(coded))
    reliability = fg.edge_reliability(frame.bits, rotations, len(coded))
    enable, threshold, maximum = setting
    data, corrected, failed, errata, conflict = fg.rs_decode_erasures(
        received, burst.length, reliability, threshold if enable else 0, maximum)
    masks = [sum(1 << n for n, flag in enumerate(flags) if flag) for flags in (failed, errata, conflict)]
    return rotations, data, masks, sum(c for c, f in zip(corrected, failed) if not f)


def rebuild(frame, coded):
    """Frame symbols from a replaced coded byte string."""
    frame.coded = coded
    body = fg.scramble(fg.bytes_to_bits(coded), frame.seed)
    bits = np.concatenate([frame.header, body])
    frame.bits = np.concatenate([bits, np.zeros(fg.pad_bits(bits.size), dtype=np.int64)])
    frame.dphases = np.concatenate([fg.SYNC_WORD, fg.bits_to_dphases(frame.bits)])
    frame.phases = fg.differential_encode(frame.dphases, frame.first_phase)


def ant_enable_value(state):
    """ANT_ENABLE from the antennas enabled on each channel, others at their reset value."""
    value = 0x0000FFFF
    for number, antennas in state.items():
        value &= ~(0x10001 << number)
        value |= ("A" in antennas) << number
        value |= ("B" in antennas) << (16 + number)
    return value


class AntennaTimeline:
    """The antennas enabled on each channel from word to word, as the events and the reset leave them."""

    def __init__(self, channel_list, events, reset_word):
        self.initial = {c.number: c.antennas for c in channel_list}
        self.reset_word = reset_word
        self.changes = [(e.period * WORDS_PER_PERIOD + WORDS_PER_PERIOD // 2, e.channel, e.antennas)
                        for e in events if e.action == "antennas"]

    def at(self, channel, word):
        antennas = self.initial[channel]
        for change, number, value in self.changes:
            if change > word:
                break
            if number == channel and not (self.reset_word and change < self.reset_word <= word):
                antennas = value
        return antennas

    def off_between(self, channel, antenna, first, last):
        """True when the antenna stays disabled from word first to word last."""
        words = [first] + [change for change, number, _ in self.changes if first < change <= last] + [last]
        return all(antenna not in self.at(channel, word) for word in words)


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
    two_antennas = spec.get("antennas", False)

    # A case may reset more than once. Each reset starts the next phase.
    resets = spec.get("reset_period", 0)
    resets = [resets] if isinstance(resets, int) else list(resets)
    reset_words = [period * WORDS_PER_PERIOD for period in resets if period]
    reset_word = reset_words[0] if reset_words else 0
    reset_cycles = spec.get("reset_cycles", 0)
    # The harness holds reset for reset_cycles and releases it at the next
    # paced word, so the next phase starts a few words later. Its bursts are
    # placed from this word; the harness reports the exact one.
    phase_words = [0] + [word + (reset_cycles * 7 + 99) // 100 + 1 for word in reset_words]
    end_period = spec["end_period"]
    if not end_period:
        # Room after the last burst of the last phase for the front-end delay
        # and the drain
        final = len(phase_words)
        last = max(start + burst_span(b) for start, b in phase_starts(burst_list, final))
        end_period = last + spec.get("tail_periods", 60)
    total_words = phase_words[-1] + end_period * WORDS_PER_PERIOD
    samples = max(total_words // WORDS_PER_PERIOD + 1, spec.get("noise_samples", 0))

    lines = [f"# e2e case {name}, written by dv/top/make_cases.py --case {name}", f"case {name}",
             f"seed {spec['seed']}", f"adc_words {total_words}", f"reset_word {reset_word}",
             f"reset_cycles {reset_cycles}"]
    for word in reset_words[1:]:
        lines.insert(lines.index(f"reset_cycles {reset_cycles}"), f"reset_word {word}")
    if spec.get("enable_word"):
        lines.append(f"enable_word {spec['enable_word']}")
    if spec.get("drain_cycles"):
        lines.append(f"drain_cycles {spec['drain_cycles']}")
    if spec.get("reference"):
        lines.append("reference antenna_a")
    elif any(burst.like_a for burst in burst_list):
        lines.append("reference antenna_a_frames")
    for channel in channel_list:
        lines.append(f"channel {channel.number} raster {channel.raster} "
                     f"phase_inc 0x{phase_increment(channel.raster * fg.CHANNEL_RASTER):08X} "
                     f"ring_log2 {channel.ring_log2} amplitude {channel.amplitude} es_n0_db {channel.es_n0_db}")
    for channel in channel_list:
        if channel.victim_of is not None:
            text = f"victim {channel.number} source {channel.victim_of}"
            if channel.victim_phases is not None:
                text += " phases " + ",".join(str(phase) for phase in channel.victim_phases)
            lines.append(text)
    registers = list(spec.get("registers", []))
    timeline = AntennaTimeline(channel_list, events, reset_word)
    if two_antennas and ant_enable_value(timeline.initial) != 0x0000FFFF:
        registers.append(("ANT_ENABLE", ant_enable_value(timeline.initial)))
    for register, value in registers:
        lines.append(f"register {register} 0x{value:X}")
    if any(event.phase > 1 and event.action in ("antennas", "erasure") for event in events):
        raise SystemExit("antenna and erasure events are placed in the first phase only")
    # The reset restores ANT_ENABLE, and the harness writes the case's value again
    state = dict(timeline.initial)
    before_reset = True
    for event in events:
        origin = 0 if event.phase == 1 else (phase_words[event.phase - 1] // WORDS_PER_PERIOD + 1) * WORDS_PER_PERIOD
        word = origin + event.period * WORDS_PER_PERIOD + WORDS_PER_PERIOD // 2
        text = f"event {word} {event.action} {event.channel}"
        if event.action == "retune":
            text += f" phase_inc 0x{phase_increment(event.raster * fg.CHANNEL_RASTER):08X}"
        if reset_word and before_reset and word >= reset_word:
            state = dict(timeline.initial)
            before_reset = False
        if event.action == "antennas":
            state[event.channel] = event.antennas
            text += f" value 0x{ant_enable_value(state):08X}"
        if event.action in ("erasure", "cancel"):
            text += f" value 0x{event.value:08X}"
        lines.append(text)

    # Noise on every raster a channel listens to, at that channel's level
    baseband = {}
    for channel in channel_list:
        noise = fg.add_noise(np.zeros(samples, dtype=complex), channel.es_n0_db, fg.BACKEND_SPS, rng)
        if not channel.noise_a:
            noise = np.zeros_like(noise)
        baseband[channel.raster] = (channel, noise)
    for event in events:
        if event.action == "retune" and event.raster not in baseband:
            channel = channels[event.channel]
            noise = fg.add_noise(np.zeros(samples, dtype=complex), channel.es_n0_db, fg.BACKEND_SPS, rng)
            baseband[event.raster] = (channel, noise)
    baseband_b = {}
    if two_antennas:
        for channel in channel_list:
            signal = np.zeros(samples, dtype=complex)
            if channel.noise_b_db is not None:
                signal = fg.add_noise(signal, channel.es_n0_db - channel.noise_b_db, fg.BACKEND_SPS, rng)
            baseband_b[channel.raster] = signal
    # Bursts of the source transmitter at 840 kS/s, where the sidelobes of its
    # pulse that fall into the neighbouring channels are still represented
    wide = {}
    wide_b = {}

    previous = {}
    for number, burst in enumerate(burst_list):
        channel = channels[burst.channel]
        frame_type = int(rng.integers(0, 16))
        sequence = int(rng.integers(0, 256))
        frame = fg.Frame(burst.length, frame_type, sequence, payload_seed=int(rng.integers(0, 2 ** 31)),
                         channel=burst.channel, first_phase=int(rng.integers(0, 8)))
        received = frame.payload
        failed_mask = 0
        errata_mask = conflict_mask = 0
        corrected = None
        rotations = None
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
        if burst.hard_errors or burst.wrong_bytes or burst.conflict:
            # The frame opens at its lock, a few periods after the sync word
            sync = burst.start_period * WORDS_PER_PERIOD + (LAST_SYNC_SYMBOL + SPAN) * fg.BACKEND_SPS * \
                WORDS_PER_PERIOD
            setting = erasure_setting(erasure_in_force(spec, events, burst.phase, sync, reset_word))
            rotations, received, masks, corrected = erasure_frame(frame, burst, rng, setting)
            failed_mask, errata_mask, conflict_mask = masks
        if burst.fade_payload or burst.slow_tail is not None:
            failed_mask = (1 << len(fg.codeword_lengths(burst.length))) - 1
        if burst.gap_in_frame is not None:
            failed_mask = gap_in_frame_codewords(burst.length, *burst.gap_in_frame)
        offset_hz = float(np.round(rng.uniform(-500.0, 500.0), 1))
        if burst.offset_hz is not None:
            offset_hz = burst.offset_hz
        delay = float(np.round(rng.uniform(0.0, 1.0), 4))
        carrier_phase = float(np.round(rng.uniform(0.0, 2 * np.pi), 4))
        carrier_phase_b = float(np.round(rng.uniform(0.0, 2 * np.pi), 4)) if two_antennas else None
        if burst.source_pulse:
            if burst.cut_symbol is not None or burst.fade_payload or rotations or burst.slow_tail is not None:
                raise SystemExit(f"burst {number}: the source transmitter sends whole frames only")
            transmit = functools.partial(source_burst, frame, delay, offset_hz)
            span = fg.SOURCE_SPAN
        else:
            transmit = functools.partial(fg.burst, frame, fg.BACKEND_SPS, delay=delay, offset_hz=offset_hz,
                                         rotations=rotations)
            span = SPAN
        signal = transmit(carrier_phase=carrier_phase)
        if burst.slow_tail is not None:
            signal = slow_tail_burst(frame, burst, rng, delay, offset_hz, carrier_phase)
        if burst.gap_in_frame is not None:
            if burst.source_pulse or rotations or (two_antennas and burst.gain_b_db is not None):
                raise SystemExit(f"burst {number}: a gap in a frame is sent on antenna A alone")
            signal = gap_in_frame_burst(frame, *burst.gap_in_frame, delay, offset_hz, carrier_phase)
        lead = 0
        if burst.lead_in is not None or burst.rise is not None:
            if burst.source_pulse or rotations or burst.gap_in_frame is not None or burst.slow_tail is not None or \
                    (two_antennas and burst.gain_b_db is not None):
                raise SystemExit(f"burst {number}: a lead-in or a rise goes with a plain frame on antenna A alone")
            signal, lead = rise_burst(frame, burst, delay, offset_hz, carrier_phase)
        signal_b = None
        if two_antennas and burst.gain_b_db is not None:
            signal_b = transmit(carrier_phase=carrier_phase_b) * 10 ** (burst.gain_b_db / 20)
        if burst.gain_a_db is None:
            signal = np.zeros_like(signal)
        else:
            signal = signal * 10 ** (burst.gain_a_db / 20)
        if burst.fade_payload:
            # Silent from the symbol after the lock symbol, over one symbol
            cut = int((fg.RAMP_SYMBOLS + len(fg.SYNC_WORD) + fg.LOCK_SYMBOL + 1 + SPAN / 2 + delay) * fg.BACKEND_SPS)
            fade = fg.BACKEND_SPS
            for row in [signal] + ([signal_b] if signal_b is not None else []):
                row[cut - fade:cut] *= np.linspace(1.0, 0.0, fade, endpoint=False)
                row[cut:] = 0.0
        if burst.cut_symbol is not None:
            # Fade out over one symbol ahead of the cut
            cut = int((burst.cut_symbol + SPAN / 2 + delay) * fg.BACKEND_SPS)
            fade = fg.BACKEND_SPS
            signal[cut - fade:cut] *= np.linspace(1.0, 0.0, fade, endpoint=False)
            signal[cut:] = 0.0

        origin = 0 if burst.phase == 1 else phase_words[burst.phase - 1] // WORDS_PER_PERIOD + 1
        start = origin + burst.start_period
        if burst.gap_symbols is not None:
            start = follow_start(*previous[(burst.phase, burst.channel)], burst.gap_symbols)
        previous[(burst.phase, burst.channel)] = (start, burst.length)
        size = -(-signal.size // wide_per_sample()) if burst.source_pulse else signal.size
        end = start + size
        if end > samples:
            raise SystemExit(f"burst {number} runs past the end of the case")
        # A frame must be answered and counted before the reset that ends its
        # phase, which needs the front-end delay and a poll after its end, and
        # a victim's frame comes the canceller's delay later
        delayed = end + (CANCEL_DELAY if burst.cancel == "cancelled" else 0)
        if burst.phase <= len(reset_words) and burst.expect != "lost" and \
                delayed + RESET_CLEARANCE > reset_words[burst.phase - 1] // WORDS_PER_PERIOD:
            raise SystemExit(f"burst {number} ends too close to the reset")
        # The harness runs on zero words for the drain after the case's words
        drained = total_words + spec.get("drain_cycles", 200000) * 7 // 100
        if (delayed + END_CLEARANCE) * WORDS_PER_PERIOD > drained:
            raise SystemExit(f"burst {number} ends too close to the end of the drain")
        raster = channel.raster if burst.raster is None else burst.raster
        if burst.source_pulse:
            first = start * wide_per_sample()
            for rows, row in ((wide, signal), (wide_b, signal_b)):
                if row is None:
                    continue
                rows.setdefault(raster, np.zeros(samples * wide_per_sample(), dtype=complex))
                rows[raster][first:first + row.size] += row
        else:
            baseband[raster][1][start:end] += signal
            if signal_b is not None:
                baseband_b[raster][start:end] += signal_b
        sync_sample = start + lead + (LAST_SYNC_SYMBOL + span / 2 + delay) * fg.BACKEND_SPS
        line = (f"frame {number} phase {burst.phase} channel {burst.channel} "
                f"start_word {(start + lead) * WORDS_PER_PERIOD} "
                f"end_word {end * WORDS_PER_PERIOD} sync_word {sync_sample * WORDS_PER_PERIOD:.1f} "
                f"length {burst.length} type {frame_type} sequence {sequence} offset_hz {offset_hz} "
                f"delay {delay} carrier_phase {carrier_phase} expect {burst.expect} error {burst.error} "
                f"failed_mask {failed_mask}")
        # Only a record accounts its codewords, so a frame without one expects no errata or conflict
        if burst.expect == "delivered" and (errata_mask or conflict_mask):
            line += f" errata_mask {errata_mask} conflict_mask {conflict_mask}"
        if burst.expect == "delivered" and corrected is not None:
            line += f" corrected {corrected}"
        if burst.late_samples:
            line += f" late_samples {burst.late_samples}"
        if burst.gap_in_frame is not None:
            line += f" gap_in_frame {burst.gap_in_frame[0]}:{burst.gap_in_frame[1]}"
        if burst.lead_in is not None:
            line += f" lead_in {burst.lead_in[0]}:{burst.lead_in[1]}"
        if burst.rise is not None:
            line += f" rise {burst.rise[0]}:{burst.rise[1]}"
        if burst.source_pulse:
            line += " transmitter source"
        if burst.cancel is not None:
            line += f" cancel {burst.cancel}"
        if burst.needs_cancel:
            line += " needs_cancel 1"
        if two_antennas:
            # An antenna disabled from before the burst to its last sync
            # symbol reports power 0. The powers of two antennas that both
            # carry the burst at a high Es/N0 differ by their gains.
            settled = max(start - 10, origin) * WORDS_PER_PERIOD
            last_sync = int(np.ceil(sync_sample * WORDS_PER_PERIOD))
            zero = [int(timeline.off_between(burst.channel, antenna, settled, last_sync)) for antenna in "AB"]
            difference = "none"
            if channel.es_n0_db >= 35 and burst.gain_a_db is not None and burst.gain_b_db is not None \
                    and not any(zero):
                difference = str(int(round((burst.gain_a_db - burst.gain_b_db) / 10 * np.log2(10) * 256)))
            line += (f" carrier_phase_b {carrier_phase_b} gain_a_db {burst.gain_a_db} gain_b_db {burst.gain_b_db}"
                     f" mask {burst.mask} power_a_zero {zero[0]} power_b_zero {zero[1]}"
                     f" power_difference {difference} like_antenna_a {int(burst.like_a)}")
            if burst.shifted is not None:
                line += f" shifted {burst.shifted} shift {burst.shift[0]}:{burst.shift[1]}"
            if burst.floor_difference is not None:
                line += f" floor_difference {burst.floor_difference}"
        lines.append(line)
        if positions:
            lines.append(f"corrupted {number} " + " ".join(str(p) for p in positions))
        lines.append(f"payload {number} {frame.payload.hex()}")
        lines.append(f"received {number} {received.hex()}")

    adc = np.zeros(total_words, dtype=complex)
    for raster, (channel, signal) in baseband.items():
        centre = fg.channel_centre(raster)
        upsampled = fg.to_adc_rate(signal, centre)
        adc += channel.amplitude * upsampled[:total_words]
    for raster, signal in wide.items():
        adc += baseband[raster][0].amplitude * fg.to_adc_rate(signal, fg.channel_centre(raster), fg.WIDE_RATE)[
            :total_words]
    words = fg.quantize_adc(adc, full_scale=32767.0)
    raw = words.astype("<i2").tobytes()
    lines.insert(4, f"adc_sha256 {hashlib.sha256(raw).hexdigest()}")
    lines.insert(5, f"adc_peak {int(np.abs(words).max())}")

    raw_b = b""
    if two_antennas:
        adc_b = np.zeros(total_words, dtype=complex)
        for raster, signal in baseband_b.items():
            channel = baseband[raster][0]
            centre = fg.channel_centre(raster)
            adc_b += channel.amplitude * fg.to_adc_rate(signal, centre)[:total_words]
            if raster in wide_b:
                adc_b += channel.amplitude * fg.to_adc_rate(wide_b[raster], centre, fg.WIDE_RATE)[:total_words]
            if channel.tone_b is not None:
                amplitude, offset = channel.tone_b
                adc_b += fg.frequency_shift(np.full(total_words, amplitude, dtype=complex), centre + offset,
                                            fg.ADC_RATE)
        words_b = fg.quantize_adc(adc_b, full_scale=32767.0)
        if np.abs(words_b).max() >= 32767:
            raise SystemExit("antenna B words clip")
        if spec.get("junk_b_period"):
            # Full-scale noise on every code
            junk = spec["junk_b_period"] * WORDS_PER_PERIOD
            words_b[:junk] = rng.integers(-32768, 32768, size=(junk, 2))
        raw_b = words_b.astype("<i2").tobytes()
        lines.insert(6, f"adc_b_sha256 {hashlib.sha256(raw_b).hexdigest()}")
        lines.insert(7, f"adc_b_peak {int(np.abs(words_b).max())}")
    return "\n".join(lines) + "\n", raw, raw_b


def main():
    parser = argparse.ArgumentParser(description=__doc__, formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument("--case", required=True, choices=sorted(CASES))
    parser.add_argument("--out", help="write the description here")
    parser.add_argument("--check", help="compare the description with this committed one")
    parser.add_argument("--adc", required=True, help="write the ADC words here")
    parser.add_argument("--adc-b", help="write antenna B's words here, none for a case without them")
    args = parser.parse_args()

    text, raw, raw_b = build(args.case)
    if raw_b and not args.adc_b:
        parser.error(f"case {args.case} has antenna B words, give --adc-b")
    os.makedirs(os.path.dirname(os.path.abspath(args.adc)), exist_ok=True)
    with open(args.adc, "wb") as handle:
        handle.write(raw)
    if args.adc_b:
        with open(args.adc_b, "wb") as handle:
            handle.write(raw_b)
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
