#!/usr/bin/env python3
"""Channel-filter boundary stimulus and frame lists for the back-end tests."""

import argparse
import pathlib
import struct
import sys

import numpy as np

ROOT = pathlib.Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv" / "pymodel"))

import framegen as fg  # noqa: E402
import lrx_tables  # noqa: E402

SCENARIOS = ROOT / "dv" / "tests" / "cases" / "backend_scenarios.txt"
REGISTERS = ROOT / "doc" / "registers.rst"
SER_POINT = ROOT / "dv" / "tests" / "cases" / "ser_point.txt"
SER_POINT_DIVERSITY = ROOT / "dv" / "tests" / "cases" / "ser_point_diversity.txt"

NUM_CHANNELS = 16
SPS = fg.BACKEND_SPS
SAMPLE_RATE = fg.BACKEND_RATE
SHAPE_LEAD = fg.RRC_SPAN // 2
MF_DELAY = 16
BOUNDARY_SPACING = 40
# Closest spacing of two samples of one channel, so a period of fewer than four
# channels is padded to it
CHANNEL_SPACING = 160
REAL_PERIOD_CYCLES = 8400
BLOCK = 16
CF_MIN = -262144
CF_MAX = 262079
MANT_MAX = 2047
MAX_EXPONENT = 7
STIM_MAGIC = b"LRXS"
STIM_VERSION = 2
NUM_ANTENNAS = 2

# Levels. The noise sits at 2**20 in matched-filter output units (mantissa
# squared times 4**exponent), which puts signals at the boundary into the
# block exponents 0 to 3. The short-term power of that noise averages about
# 19.2 in log2 units (the mean of a log lies below the log of the mean). We
# open the squelch 3.5 above it (10.5 dB) and close it 2 below the open level,
# the hysteresis of the register defaults. A burst at 15 dB then opens the
# squelch within its ramp, and noise opens it about once in 10,000 samples.
NOISE_LOG2 = 20.0
MF_POWER_GAIN = float(np.sum((np.array(lrx_tables.MF_COEF, dtype=float) / 2 ** 14) ** 2))
NOISE_VARIANCE = 2 ** NOISE_LOG2 / MF_POWER_GAIN
NOISE_SHORT_TERM_LOG2 = 19.2
SQUELCH_OPEN = int(round(256 * (NOISE_SHORT_TERM_LOG2 + 3.5)))
SQUELCH_CLOSE = SQUELCH_OPEN - 0x200

# Diversity. The noisiest antenna of every channel sits at the noise level
# above, so the squelch levels suit every channel of a run, and a quieter
# antenna's noise lies that many dB below it. The record power of an antenna
# is checked against the sent level only where its Es/N0 is 30 dB or more.
# POWER_TOLERANCE covers the log approximation (up to 0.09 log2 units low),
# the residual ISI and noise of the symbols and the matched filter's loss at
# 500 Hz offset.
DB_PER_OCTAVE = 10 * np.log10(2.0)
WEIGHT_CAP = 7
FLOOR_WARMUP = 128
POWER_CHECK_DB = 30.0
POWER_TOLERANCE = 64
# A floor difference this close to half an octave away from a whole one can
# round either way, so the expected shift is a range
SHIFT_MARGIN = 0.6
# Burst starts this close to the end of an antenna's warm-up are not predicted
WARMUP_MARGIN = 24

# Latency budgets at 360 MHz: 2 us for one channel, 10 us for all sixteen
BUDGET_ONE_CYCLES = 720
BUDGET_ALL_CYCLES = 3600
# Every accepted sync ends in a record or a drop within the frame's symbol
# count plus the back-end latency bound. We take the bound for all channels
# ending together from the Design specification (section DMA) and add the AXI
# stalls a scenario drives.
END_BOUND_CYCLES = 2200
STALL_MAX_CYCLES = 1440

# Register defaults, taken from the register description
REGISTER_DEFAULTS = ("RAMP_DELTA", "SQUELCH_HANG", "BRIDGE_TIME", "NOISE_SHIFT", "SYNC_THRESHOLD", "SEARCH_LENGTH")


def register_defaults(path=REGISTERS):
    values = {}
    for line in path.read_text().splitlines():
        fields = line.split()
        if len(fields) >= 6 and fields[1] in REGISTER_DEFAULTS:
            values[fields[1].lower()] = int(fields[-1], 16)
    missing = set(name.lower() for name in REGISTER_DEFAULTS) - set(values)
    if missing:
        raise SystemExit(f"FAIL: no reset value for {sorted(missing)} in {path.relative_to(ROOT)}")
    return values


DEFAULTS = dict(register_defaults())
DEFAULTS.update({
    "squelch_open": SQUELCH_OPEN,
    "squelch_close": SQUELCH_CLOSE,
    "response_latency": 180,
    "host_poll": 400,
    "host_free_delay": 2000,
    "stalls": 0,
    "latency": "none",
    "payload_check": "strict",
    "lock_bound": BUDGET_ALL_CYCLES,
    "end_bound": END_BOUND_CYCLES,
})



def amplitude(es_n0_db):
    """Boundary scale of a unit-power burst for Es/N0 against NOISE_VARIANCE."""
    return np.sqrt(NOISE_VARIANCE * 10 ** (es_n0_db / 10) / SPS)


def parse_range(text, kind=int):
    if ":" in text:
        low, high = text.split(":")
        return kind(low), kind(high)
    return kind(text), kind(text)


def parse_list(text, kind=int):
    return [kind(item) for item in text.split(",")]


def read_scenarios(path=SCENARIOS):
    scenarios = {}
    for line in path.read_text().splitlines():
        line = line.split("#", 1)[0].strip()
        if not line:
            continue
        name, *fields = line.split()
        scenarios[name] = dict(field.split("=", 1) for field in fields)
    return scenarios


def read_ser_point(path=SER_POINT):
    if not path.exists():
        return None
    values = {}
    for line in path.read_text().splitlines():
        line = line.split("#", 1)[0].strip()
        if line:
            key, value = line.split(None, 1)
            values[key] = value
    return values


# Frames

def codeword_spans(length):
    """(first coded byte, data bytes) of every codeword."""
    spans = []
    start = 0
    for k in fg.codeword_lengths(length):
        spans.append((start, k))
        start += k + fg.RS_PARITY
    return spans


def inject_errors(coded, length, rng, low, high):
    """Flip 'low' to 'high' bytes of every codeword, data or parity. Returns the count."""
    total = 0
    for start, k in codeword_spans(length):
        n = k + fg.RS_PARITY
        count = int(rng.integers(low, high + 1))
        for position in rng.choice(n, size=count, replace=False):
            coded[start + int(position)] ^= int(rng.integers(1, 256))
        total += count
    return total


def randomize_parity(coded, length, rng):
    """Replace the parity of every codeword by random bytes.

    The syndromes of the received word are then uniform and independent of the
    channel errors, so whether a codeword fails does not depend on them, and a
    failed codeword's data is delivered exactly as decided.
    """
    for start, k in codeword_spans(length):
        coded[start + k:start + k + fg.RS_PARITY] = bytes(rng.integers(0, 256, fg.RS_PARITY, dtype=np.uint8))


def frame_bits(frame, coded):
    """Bits after the sync word of a frame whose coded bytes were altered after encoding."""
    body = fg.scramble(fg.bytes_to_bits(bytes(coded)), frame.seed)
    bits = np.concatenate([frame.header, body])
    return np.concatenate([bits, np.zeros(fg.pad_bits(bits.size), dtype=np.int64)])


def frame_symbols(frame, coded, lead_dphases=(), rotations=None):
    """Unit symbols of a frame whose coded bytes were altered after encoding.

    lead_dphases go between the ramp and the sync word, and rotations (from
    fg.edge_rotations) move chosen symbols towards a sector edge.
    """
    bits = frame_bits(frame, coded)
    dphases = np.concatenate([np.asarray(lead_dphases, dtype=np.int64), fg.SYNC_WORD, fg.bits_to_dphases(bits)])
    phases = fg.differential_encode(dphases, frame.first_phase)
    amplitude_ramp = np.ones(phases.size)
    amplitude_ramp[:fg.RAMP_SYMBOLS] = fg.ramp_amplitudes()
    symbols = amplitude_ramp * np.exp(1j * np.pi * phases / 4)
    if rotations:
        symbols = fg.rotate_symbols(symbols, rotations, fg.payload_symbol_offset() + len(lead_dphases))
    return symbols


# Reed-Solomon error patterns

GF_PRIMITIVE = 0x11D


def gf_tables():
    exp = [0] * 512
    log = [0] * 256
    value = 1
    for power in range(255):
        exp[power] = value
        log[value] = power
        value <<= 1
        if value & 0x100:
            value ^= GF_PRIMITIVE
    for power in range(255, 512):
        exp[power] = exp[power - 255]
    return exp, log


GF_EXP, GF_LOG = gf_tables()


def gf_mul(a, b):
    return 0 if a == 0 or b == 0 else GF_EXP[GF_LOG[a] + GF_LOG[b]]


def gf_div(a, b):
    return 0 if a == 0 else GF_EXP[(GF_LOG[a] - GF_LOG[b]) % 255]


def gf_pow(power):
    return GF_EXP[power % 255]


def syndromes(word):
    """S0 to S5 of a (shortened) codeword, byte 0 being the highest power."""
    values = []
    for j in range(fg.RS_PARITY):
        total = 0
        for byte in word:
            total = gf_mul(total, gf_pow(j)) ^ byte
        values.append(total)
    return values


def quiet_high_syndromes(size, rng):
    """Four byte errors in a codeword of 'size' bytes whose S3, S4 and S5 are zero.

    With X = alpha**degree, the values w = v * X**3 must satisfy
    sum(w * X**m) = 0 for m = 0, 1, 2. We fix w = 1 at the fourth position and
    solve the 3 x 3 Vandermonde system for the other three.
    """
    positions = sorted(int(p) for p in rng.choice(size, 4, replace=False))
    locators = [gf_pow(size - 1 - p) for p in positions]
    rows = [[gf_pow(m * (size - 1 - p)) for p in positions[:3]] + [gf_pow(m * (size - 1 - positions[3]))]
            for m in range(3)]
    for column in range(3):
        pivot = next(r for r in range(column, 3) if rows[r][column])
        rows[column], rows[pivot] = rows[pivot], rows[column]
        scale = rows[column][column]
        rows[column] = [gf_div(v, scale) for v in rows[column]]
        for r in range(3):
            if r != column and rows[r][column]:
                factor = rows[r][column]
                rows[r] = [a ^ gf_mul(factor, b) for a, b in zip(rows[r], rows[column])]
    weights = [rows[m][3] for m in range(3)] + [1]
    values = [gf_div(w, gf_mul(x, gf_mul(x, x))) for w, x in zip(weights, locators)]
    assert all(values)
    pattern = [0] * size
    for p, v in zip(positions, values):
        pattern[p] = v
    s = syndromes(pattern)
    assert s[3] == s[4] == s[5] == 0 and any(s[:3])
    return list(zip(positions, values))


def noise_symbols(count, rng):
    symbols = (rng.normal(size=count) + 1j * rng.normal(size=count)) / np.sqrt(2)
    symbols[:fg.RAMP_SYMBOLS] *= fg.ramp_amplitudes()
    return symbols


class Plan:
    """Bursts of every channel on a common symbol-slot time line."""

    def __init__(self, seed):
        self.seed = seed
        self.rng = np.random.default_rng(seed)
        self.bursts = []
        self.sequence = [int(self.rng.integers(0, 256)) for _ in range(NUM_CHANNELS)]
        self.config = dict(DEFAULTS)
        self.enable = (1 << NUM_CHANNELS) - 1
        self.ring_log2 = [3] * NUM_CHANNELS
        self.tail = 200
        self.stretches = []
        self.holds = []
        # Noise of each channel's antennas in dB below the reference noise (None: no noise)
        self.noise_db = [[0.0, None] for _ in range(NUM_CHANNELS)]
        self.antenna_enable = [(1 << NUM_CHANNELS) - 1, 0]
        self.antenna_events = []  # (boundary period, channel, A enable, B enable)
        self.antenna_rng = np.random.default_rng([seed, 0xB])
        # ERASURE_CTRL of the erasure-on runs, the reset values unless a scenario sets them
        self.erasure_threshold = 4
        self.erasure_max = 5
        # Canceller scenarios: every channel keeps its own boundary slot, victim and source pairs are
        # made at the wide rate, and settings change at events (boundary period, channel, kind, values)
        self.slots = None
        self.pairs = []
        self.centre_hz = [fg.channel_centre(channel - NUM_CHANNELS // 2) for channel in range(NUM_CHANNELS)]
        self.cancel = None
        self.events = []
        self.wide_noise_log2 = None

    def next_sequence(self, channel):
        value = self.sequence[channel]
        self.sequence[channel] = (value + 1) % 256
        return value

    def add_frame(self, channel, slot, length, es_n0_db, delay=None, offset_hz=None, errors=None,
                  parity=None, group="-", frame_type=None, coded_errors=None, lead_dphases=(), keep=None,
                  drift_ppm=0.0, status=0, check="strict", edges=()):
        """One frame. coded_errors are (coded byte, XOR value) pairs, keep cuts the burst after that many
        symbols, and lead_dphases go between the ramp and the sync word. edges are (coded bytes, wrong,
        distance) groups of symbols moved to a sector edge (fg.edge_rotations)."""
        rng = self.rng
        frame = fg.Frame(length, int(rng.integers(0, 16)) if frame_type is None else frame_type,
                         self.next_sequence(channel), payload_seed=int(rng.integers(0, 2 ** 31)),
                         first_phase=int(rng.integers(0, 8)))
        coded = bytearray(frame.coded)
        injected = 0
        failed_mask = 0
        delivered = None
        if errors is not None:
            injected = inject_errors(coded, length, rng, *errors)
        if coded_errors is not None:
            for index, value in coded_errors:
                coded[index] ^= value
            # What every codeword must decode to, from an independent decoder
            data, corrected, failed = fg.rs_decode_payload(bytes(coded), length)
            injected = sum(c for c, f in zip(corrected, failed) if not f)
            failed_mask = sum(1 << n for n, f in enumerate(failed) if f)
            if data != frame.payload:
                delivered = data
        if parity == "random":
            randomize_parity(coded, length, rng)
            injected = -1
        rotations = {}
        erasure = None
        if edges:
            bits = frame_bits(frame, coded)
            for coded_bytes, wrong, distance in edges:
                fg.edge_rotations(bits, coded_bytes, wrong, distance, rotations)
            received = fg.received_coded(bits, rotations, frame.seed, len(coded))
            reliability = fg.edge_reliability(bits, rotations, len(coded))
            erasure = {}
            for mode, threshold in (("off", 0), ("on", self.erasure_threshold)):
                data, corrected, failed, errata, conflict = fg.rs_decode_erasures(
                    received, length, reliability, threshold, self.erasure_max)
                erasure[mode] = dict(
                    data=data, corrected=sum(c for c, f in zip(corrected, failed) if not f),
                    failed=sum(1 << n for n, f in enumerate(failed) if f),
                    status=(8 if any(failed) else 0) | (16 if any(errata) else 0) | (32 if any(conflict) else 0))
            injected = erasure["off"]["corrected"]
            failed_mask = erasure["off"]["failed"]
            delivered = None if erasure["off"]["data"] == frame.payload else erasure["off"]["data"]
        symbols = frame_symbols(frame, coded, lead_dphases, rotations)
        count = fg.frame_symbol_count(length)
        assert symbols.size == count + len(lead_dphases)
        if keep is not None:
            symbols = symbols[:keep]
        burst = self._burst(channel, slot, symbols, es_n0_db, delay, offset_hz, drift_ppm, len(lead_dphases))
        burst.update(kind="signal", length=length, frame_type=frame.frame_type, sequence=frame.sequence,
                     payload=frame.payload, injected=injected, group=group, count=count, failed=failed_mask,
                     delivered=delivered, status=status, check=check, erasure=erasure)
        self.bursts.append(burst)
        return burst

    def add_noise_burst(self, channel, slot, count, es_n0_db, group="-"):
        burst = self._burst(channel, slot, noise_symbols(count, self.rng), es_n0_db, None, 0.0)
        burst.update(kind="noise", length=0, frame_type=0, sequence=0, payload=b"", injected=0, group=group)
        self.bursts.append(burst)
        return burst

    def _burst(self, channel, slot, symbols, es_n0_db, delay, offset_hz, drift_ppm=0.0, lead=0):
        rng = self.rng
        if delay is None:
            delay = float(rng.uniform(0.0, 1.0))
        if offset_hz is None:
            offset_hz = float(rng.uniform(-500.0, 500.0))
        if slot < SHAPE_LEAD:
            raise ValueError("a burst needs eight symbol slots before it")
        stretch = 1.0 + drift_ppm * 1e-6
        return {"channel": channel, "slot": slot, "symbols": symbols, "count": symbols.size,
                "delay": delay, "offset_hz": offset_hz, "phase": float(rng.uniform(0, 2 * np.pi)),
                "scale": amplitude(es_n0_db), "es_n0_db": es_n0_db, "drift": drift_ppm,
                "failed": 0, "delivered": None, "status": 0, "check": "strict", "erasure": None,
                # gain of antenna B against A in dB (None: no signal on B) and B's own carrier phase
                "gain_b_db": None, "phase_b": 0.0, "on_a": True,
                # matched-filter period label of the frame's symbol 0 (after any lead symbols)
                "centre0": SPS * (slot + delay + (lead * stretch)) + MF_DELAY}

    def add_antenna_b(self, burst, gain_db=0.0):
        """The burst also reaches antenna B, gain_db against A, with a carrier phase of its own."""
        burst["gain_b_db"] = gain_db
        burst["phase_b"] = float(self.antenna_rng.uniform(0, 2 * np.pi))

    def drop_antenna_a(self, burst):
        """The burst reaches antenna B alone, and A carries only its noise."""
        burst["on_a"] = False

    def set_antennas(self, period, channel, enable_a, enable_b):
        """The channel's antenna enables from boundary period 'period' on."""
        self.antenna_events.append((period, channel, int(enable_a), int(enable_b)))

    def antenna_enabled(self, channel, antenna, period):
        enabled = bool(self.antenna_enable[antenna] >> channel & 1)
        for when, event_channel, enable_a, enable_b in sorted(self.antenna_events):
            if event_channel == channel and when <= period:
                enabled = bool((enable_a, enable_b)[antenna])
        return enabled

    def enabled_since(self, channel, antenna, period):
        """First boundary period of the antenna's current enable, or None when it is off at 'period'."""
        since = 0 if self.antenna_enable[antenna] >> channel & 1 else None
        for when, event_channel, enable_a, enable_b in sorted(self.antenna_events):
            if event_channel != channel or when > period:
                continue
            now = bool((enable_a, enable_b)[antenna])
            if now and since is None:
                since = when
            elif not now:
                since = None
        return since

    def end_slot(self):
        return max(b["slot"] + int(np.ceil(b["symbols"].size * (1 + abs(b["drift"]) * 1e-6))) + 1
                   for b in self.bursts) + self.tail

    def render(self):
        """Boundary samples (periods, channels, 6) of int16 mantissa I, Q and exponent of antennas A and B."""
        periods = SPS * self.end_slot()
        periods += (-periods) % BLOCK
        streams = np.zeros((NUM_ANTENNAS, NUM_CHANNELS, periods), dtype=complex)
        for burst in self.bursts:
            if "wide" in burst:
                continue
            if burst["drift"]:
                shaped = shape_drift(burst["symbols"], burst["delay"], burst["drift"])
            else:
                shaped = fg.shape(burst["symbols"], SPS, burst["delay"])
            start = SPS * (burst["slot"] - SHAPE_LEAD)
            stop = min(start + shaped.size, periods)
            baseband = fg.frequency_shift(shaped, burst["offset_hz"], SAMPLE_RATE, burst["phase"])
            if burst["on_a"]:
                streams[0, burst["channel"], start:stop] += burst["scale"] * baseband[:stop - start]
            if burst["gain_b_db"] is not None:
                baseband = fg.frequency_shift(shaped, burst["offset_hz"], SAMPLE_RATE, burst["phase_b"])
                scale = burst["scale"] * 10 ** (burst["gain_b_db"] / 20)
                streams[1, burst["channel"], start:stop] += scale * baseband[:stop - start]
        # antenna A's noise comes from the plan's own generator, as it did with one antenna
        noise_rng = np.random.default_rng(self.rng.integers(0, 2 ** 63))
        sigma = np.sqrt(NOISE_VARIANCE / 2)
        noise = noise_rng.normal(size=streams.shape[1:]) + 1j * noise_rng.normal(size=streams.shape[1:])
        noise_b = self.antenna_rng.normal(size=streams.shape[1:]) + 1j * self.antenna_rng.normal(size=streams.shape[1:])
        wide = self.render_pairs(streams)
        for channel in range(NUM_CHANNELS):
            if channel in wide:
                continue
            for antenna, values in enumerate((noise, noise_b)):
                level = self.noise_db[channel][antenna]
                if level is not None:
                    streams[antenna, channel] += sigma * 10 ** (-level / 20) * values[channel]
        # the front end forces a disabled antenna's lane to zero
        for channel in range(NUM_CHANNELS):
            for antenna in range(NUM_ANTENNAS):
                enabled = self.antenna_enable[antenna] >> channel & 1
                changes = sorted((p, (a, b)[antenna]) for p, c, a, b in self.antenna_events if c == channel)
                edge = 0
                for period, value in changes + [(periods, None)]:
                    if not enabled:
                        streams[antenna, channel, edge:period] = 0
                    edge, enabled = period, value
        samples = np.zeros((periods, NUM_CHANNELS, 3 * NUM_ANTENNAS), dtype=np.int16)
        for channel in range(NUM_CHANNELS):
            if not self.enable >> channel & 1:
                continue
            for antenna in range(NUM_ANTENNAS):
                mant_i, mant_q, exponent = normalize(streams[antenna, channel])
                samples[:, channel, 3 * antenna] = mant_i
                samples[:, channel, 3 * antenna + 1] = mant_q
                samples[:, channel, 3 * antenna + 2] = exponent
        return samples

    def add_pair(self, victim, source):
        """A victim channel and the adjacent source whose emission reaches it."""
        if abs(victim - source) != 1:
            raise ValueError("a source sits on the raster next to its victim")
        self.pairs.append((victim, source))
        self.cancel["enable"] |= 1 << victim
        self.cancel["source"][victim] = source

    def add_wide_frame(self, channel, slot, length, es_n0_db, source=False, role="-", level="-", **options):
        """A frame made at the wide rate, with the cut pulse of the source transmitter if `source`. The
        role (victim or source) and the source level go into the frame list for the summary."""
        burst = self.add_frame(channel, slot, length, es_n0_db, **options)
        burst["wide"] = (fg.SOURCE_SPAN, False) if source else (fg.RRC_SPAN, True)
        burst["role"] = role
        burst["level"] = level
        return burst

    def render_pairs(self, streams):
        """Every paired channel: its bursts, the source's leakage into the victim and the noise, all at
        840 kS/s through the CIC and the channel filter. Antenna B carries the bursts of a channel whose B
        is enabled, with its own carrier phases and noise. Returns the paired channels."""
        channels = {channel for pair in self.pairs for channel in pair}
        if not channels:
            return channels
        periods = streams.shape[2]
        total = (periods + 8) * fg.CF_DECIM * fg.CIC_BOX
        reference = self.cancel["es_n0"]
        scale = np.sqrt(2 ** self.wide_noise_log2 / MF_POWER_GAIN * 10 ** (reference / 10) / SPS)
        leaks = {source: victim for victim, source in self.pairs}
        for burst in self.bursts:
            if "wide" not in burst:
                continue
            channel = burst["channel"]
            if channel not in channels:
                raise ValueError(f"wide burst on channel {channel}, which is in no pair")
            placed = wide_wave(burst, total) * scale * 10 ** ((burst["es_n0_db"] - reference) / 20)
            lanes = [(burst["phase"], 1.0)]
            if burst["gain_b_db"] is not None:
                lanes.append((burst["phase_b"], 10 ** (burst["gain_b_db"] / 20)))
            for antenna, (phase, gain) in enumerate(lanes):
                wave = fg.frequency_shift(placed * gain, burst["offset_hz"], fg.WIDE_RATE, phase)
                streams[antenna, channel] += fg.to_boundary(wave)[:periods]
                if channel in leaks:
                    victim = leaks[channel]
                    shift = fg.nco_difference_hz(self.centre_hz[channel], self.centre_hz[victim])
                    streams[antenna, victim] += fg.to_boundary(wave, shift)[:periods]
        noise_rng = np.random.default_rng(self.rng.integers(0, 2 ** 63))
        for antenna in range(NUM_ANTENNAS):
            for channel in sorted(channels):
                if antenna == 0 or self.antenna_enable[1] >> channel & 1:
                    noise = fg.to_boundary(fg.wide_noise(total, reference, noise_rng))[:periods]
                    streams[antenna, channel] += scale * noise
        return channels


def wide_wave(burst, total):
    """A burst at 840 kS/s, before its carrier offset and phase, whose symbol 0 peaks at boundary period
    SPS * (slot + delay), as the bursts shaped at the boundary do."""
    span, window = burst["wide"]
    start = burst["slot"] + burst["delay"] - span / 2 - fg.BOUNDARY_DELAY_WIDE / fg.WIDE_SPS
    whole = int(np.floor(start))
    if whole < 0:
        raise ValueError("a wide burst needs more symbol slots before it")
    shaped = fg.shape_fast(burst["symbols"], fg.WIDE_SPS, start - whole, span, fg.RRC_ALPHA, window)
    out = np.zeros(total, dtype=complex)
    first = whole * fg.WIDE_SPS
    size = min(shaped.size, total - first)
    out[first:first + size] = shaped[:size]
    return out


def shape_drift(symbols, delay, drift_ppm, span=fg.RRC_SPAN):
    """fg.shape with the symbol clock off by drift_ppm: symbol k peaks at sample
    (k * (1 + drift) + span / 2 + delay) * SPS."""
    stretch = 1.0 + drift_ppm * 1e-6
    half = span / 2
    total = int(np.ceil(((symbols.size - 1) * stretch + span + delay) * SPS)) + 1
    out = np.zeros(total, dtype=complex)
    offsets = np.arange(-int(np.ceil(half * SPS)) - 1, int(np.ceil(half * SPS)) + 2)
    for k, value in enumerate(symbols):
        peak = (k * stretch + half + delay) * SPS
        index = int(np.floor(peak)) + offsets
        index = index[(index >= 0) & (index < total)]
        t = index / SPS - (k * stretch + half + delay)
        inside = np.abs(t) <= half
        window = 0.5 + 0.5 * np.cos(np.pi * t[inside] / half)
        out[index[inside]] += value * fg.rrc_pulse(t[inside], fg.RRC_ALPHA) * window
    return out


def block_limits():
    high = [MANT_MAX] + [2 ** (e + 11) - 2 ** (e - 1) - 1 for e in range(1, MAX_EXPONENT + 1)]
    low = [-MANT_MAX - 1] + [-2 ** (e + 11) - 2 ** (e - 1) for e in range(1, MAX_EXPONENT + 1)]
    return np.array(high), np.array(low)


def normalize(values):
    """Channel-filter output rounding, clamp and block normalization.

    Blocks are the 16 periods with the same floor(p / 16), and every sample of
    a block leaves with that block's exponent, the smallest one for which the
    block's extremes fit 12 bits after the rounding shift.
    """
    values_i = np.clip(np.round(values.real), CF_MIN, CF_MAX).astype(np.int64).reshape(-1, BLOCK)
    values_q = np.clip(np.round(values.imag), CF_MIN, CF_MAX).astype(np.int64).reshape(-1, BLOCK)
    block_max = np.maximum(0, np.maximum(values_i.max(axis=1), values_q.max(axis=1)))
    block_min = np.minimum(0, np.minimum(values_i.min(axis=1), values_q.min(axis=1)))
    high, low = block_limits()
    fits = (block_max[:, None] <= high[None, :]) & (block_min[:, None] >= low[None, :])
    exponent = np.argmax(fits, axis=1)
    assert fits[np.arange(fits.shape[0]), exponent].all()
    shift = exponent[:, None]
    half = np.where(shift > 0, 1 << np.maximum(shift - 1, 0), 0)
    mant_i = (values_i + half) >> shift
    mant_q = (values_q + half) >> shift
    for mant in (mant_i, mant_q):
        assert mant.max() <= MANT_MAX and mant.min() >= -MANT_MAX - 1
    return mant_i.reshape(-1), mant_q.reshape(-1), np.repeat(exponent, BLOCK)


# Scenarios

def scenario_accuracy(fields, plan):
    """Frames at the float model's SER point, on antenna A or on two equal branches (antennas=2)."""
    antennas = int(fields.get("antennas", 1))
    path = SER_POINT if antennas == 1 else SER_POINT_DIVERSITY
    point = read_ser_point(path)
    if point is None:
        raise SystemExit(f"FAIL: {path.relative_to(ROOT)} does not exist, so the accuracy "
                         "test has no Es/N0 and no model symbol error rate to compare with")
    es_n0 = float(point["es_n0_db"])
    offset = float(point.get("offset_hz", 500))
    plan.config["ramp_delta"] = int(point.get("ramp_delta", hex(DEFAULTS["ramp_delta"])), 0)
    plan.config["payload_check"] = "accuracy"
    plan.config["model_ser"] = float(point["ser"])
    plan.config["es_n0"] = es_n0
    lead = parse_range(fields["lead"])
    gap = parse_range(fields["gap"])
    length = int(fields["length"])
    rng = plan.rng
    sign = 1.0
    for channel in range(NUM_CHANNELS):
        slot = int(rng.integers(lead[0], lead[1] + 1))
        for _ in range(int(fields["frames"])):
            burst = plan.add_frame(channel, slot, length, es_n0, offset_hz=sign * offset, parity=fields["parity"])
            sign = -sign
            slot += burst["count"] + int(rng.integers(gap[0], gap[1] + 1))
    plan.tail = int(fields["tail"])


def scenario_acquisition(fields, plan):
    es_n0 = float(fields["es_n0"])
    plan.config["payload_check"] = "acquisition"
    plan.config["es_n0"] = es_n0
    lead = parse_range(fields["lead"])
    gap = parse_range(fields["gap"])
    length = parse_range(fields["length"])
    noise = parse_range(fields["noise_burst"])
    rng = plan.rng
    for channel in range(NUM_CHANNELS):
        slot = int(rng.integers(lead[0], lead[1] + 1))
        for _ in range(int(fields["pairs"])):
            burst = plan.add_frame(channel, slot, int(rng.integers(length[0], length[1] + 1)), es_n0)
            slot += burst["count"] + int(rng.integers(gap[0], gap[1] + 1))
            burst = plan.add_noise_burst(channel, slot, int(rng.integers(noise[0], noise[1] + 1)), es_n0)
            slot += burst["count"] + int(rng.integers(gap[0], gap[1] + 1))
    plan.tail = int(fields["tail"])


def scenario_load(fields, plan):
    es_n0 = float(fields["es_n0"])
    plan.config["stalls"] = int(fields["stalls"])
    if plan.config["stalls"]:
        # a record can wait out one stall on each of AW, W and B for each of the four bursts ahead of it
        plan.config["lock_bound"] = BUDGET_ALL_CYCLES + 4 * 3 * STALL_MAX_CYCLES
        plan.config["stall_bound"] = 4 * 3 * STALL_MAX_CYCLES
    plan.config["es_n0"] = es_n0
    # ring sizes of 1, 2, 4 and 8 slots
    plan.ring_log2 = [channel % 4 for channel in range(NUM_CHANNELS)]
    lead = parse_range(fields["lead"])
    errors = parse_range(fields["errors"])
    gap = int(fields["gap"])
    length = int(fields["length"])
    rng = plan.rng
    for channel in range(NUM_CHANNELS):
        slot = int(rng.integers(lead[0], lead[1] + 1))
        for _ in range(int(fields["frames"])):
            burst = plan.add_frame(channel, slot, length, es_n0, errors=errors)
            slot += burst["count"] + gap
    plan.tail = int(fields["tail"])


# The timing unit tracks its estimate from symbol to symbol, so a symbol
# centred near a sample can move to either neighbouring base. The latency
# measurement needs to know which sample completes the last symbol's support,
# so measured frames keep their symbol centres 0.2 sample or more off the grid.
GRID_MARGIN = 0.2


def swept_delay(index, count):
    """Timing phase 'index' of 'count' (a multiple of 4), spread over the four samples of a symbol."""
    per_sample = max(count // SPS, 1)
    sample, step = divmod(index, per_sample)
    return (sample + GRID_MARGIN + (1 - 2 * GRID_MARGIN) * (step + 0.5) / per_sample) / SPS


def scenario_latency_alone(fields, plan):
    es_n0 = float(fields["es_n0"])
    plan.enable = 1
    plan.config["latency"] = "alone"
    plan.config["es_n0"] = es_n0
    errors = parse_range(fields["errors"])
    gap = int(fields["gap"])
    slot = int(fields["lead"])
    for length, phases in zip(parse_list(fields["lengths"]), parse_list(fields["phases"])):
        for phase in range(phases):
            burst = plan.add_frame(0, slot, length, es_n0, delay=swept_delay(phase, phases), errors=errors,
                                   group="one")
            slot += burst["count"] + gap
    plan.tail = int(fields["tail"])


def stretch_frame_ends(fields, plan):
    """Give the periods around every measured frame end their real length.

    stretch periods before the last symbol's centre and stretch_after periods
    after it are stretched. The measurement starts at period last + 2 and ends
    within that period's real length, which the testbench checks, so two
    periods after the end are enough. A victim's end reaches its matched filter
    "lag" periods later, and its periods are stretched there.
    """
    if "stretch" not in fields:
        return
    before = int(fields["stretch"])
    after = int(fields.get("stretch_after", before))
    for burst in plan.bursts:
        if burst["group"] == "one" or burst["group"].startswith("round"):
            last = int(np.floor(burst["centre0"] + SPS * (burst["count"] - 1))) + burst.get("lag", 0)
            plan.stretches.append((last - before, last + after, REAL_PERIOD_CYCLES))


def scenario_latency_loaded(fields, plan):
    """Channel 0 ends a 249-byte frame in the symbol where the 15 others end a mid-frame codeword.

    The others send 2,000-byte frames every 6,120 slots, so their codeword ends
    fall on a 680-slot grid (nine points a frame, the ninth one missing). A
    249-byte frame on channel 0 ends 713 slots after it starts, like codeword 0,
    so channel 0 starting on every second grid point ends with a mid-frame
    codeword of every other channel, except where that point is missing.
    """
    es_n0 = float(fields["es_n0"])
    plan.config["latency"] = "loaded"
    plan.config["es_n0"] = es_n0
    errors = parse_range(fields["errors"])
    phases = int(fields["phases"])
    base = int(fields["lead"])
    spacing = 680
    other_period = 9 * spacing
    measured = []
    step = 0
    while len(measured) < phases:
        if (2 * step) % 9 != 8:
            measured.append(base + 2 * spacing * step)
        step += 1
    other_frames = (measured[-1] - base) // other_period + 1
    for channel in range(1, NUM_CHANNELS):
        for index in range(other_frames):
            plan.add_frame(channel, base + other_period * index, fg.LENGTH_MAX, es_n0, errors=errors, group="other")
    for index, slot in enumerate(measured):
        burst = plan.add_frame(0, slot, fg.RS_K, es_n0, delay=swept_delay(index, phases), errors=errors, group="one")
        assert burst["count"] == 714
    plan.tail = int(fields["tail"])


def scenario_latency_all16(fields, plan):
    es_n0 = float(fields["es_n0"])
    plan.config["latency"] = "all16"
    plan.config["es_n0"] = es_n0
    errors = parse_range(fields["errors"])
    lengths = parse_list(fields["lengths"])
    gap = int(fields["gap"])
    slot = int(fields["lead"])
    for round_index in range(int(fields["rounds"])):
        # every channel's last symbol completes its support with the same sample
        length = lengths[round_index % len(lengths)]
        sample = int(plan.rng.integers(0, SPS))
        for channel in range(NUM_CHANNELS):
            delay = (sample + float(plan.rng.uniform(GRID_MARGIN, 1 - GRID_MARGIN))) / SPS
            burst = plan.add_frame(channel, slot, length, es_n0, delay=delay, errors=errors,
                                   group=f"round{round_index}")
        slot += burst["count"] + gap
    plan.tail = int(fields["tail"])


# Latency with the decoder's longest path. Every codeword of a measured frame
# carries a full candidate list, and where the length allows it (13 bytes and
# up) exactly the used candidates are wrong, four or more bytes, so that only
# the errata decode corrects it. Below 13 bytes the errata decode can never be
# selected, so those codewords get three wrong bytes ahead of the right
# candidates, which both decodes correct. Every candidate sits one margin step
# from its edge, wrong ones beyond it and right ones short of it.
ERRATA_DISTANCE = fg.MARGIN_STEP


def errata_edges(length, maximum, rng):
    edges = []
    for start, k in codeword_spans(length):
        n = k + fg.RS_PARITY
        used = min(maximum, fg.RS_PARITY - fg.check_syndromes(n))
        wrong = used if used > fg.RS_PARITY // 2 else fg.RS_PARITY // 2
        positions = sorted(int(p) for p in rng.choice(n, max(maximum, wrong), replace=False))
        edges.append(([start + p for p in positions[:wrong]], True, ERRATA_DISTANCE))
        if positions[wrong:]:
            edges.append(([start + p for p in positions[wrong:]], False, ERRATA_DISTANCE))
    return edges


def errata_selected(length, burst):
    """Whether the reference decoder corrects every codeword of 13 bytes or more by the errata decode alone."""
    long_words = sum(1 << n for n, (_, k) in enumerate(codeword_spans(length)) if k + fg.RS_PARITY >= 13)
    on = burst["erasure"]["on"]
    return on["failed"] == 0 and burst["erasure"]["off"]["failed"] == long_words and \
        bool(on["status"] & 16) == bool(long_words)


def with_errata(builder):
    """A latency builder whose frames carry errata_edges instead of random byte errors."""
    def build(fields, plan):
        plain = plan.add_frame

        def add_frame(channel, slot, length, es_n0_db, errors=None, **options):
            for _ in range(20):
                sequence = plan.sequence[channel]
                try:
                    burst = plain(channel, slot, length, es_n0_db,
                                  edges=errata_edges(length, plan.erasure_max, plan.rng), **options)
                except ValueError:
                    # two candidates whose only movable symbol is the same one
                    plan.sequence[channel] = sequence
                    continue
                if errata_selected(length, burst):
                    # Noise and the residual ISI move a margin by about a step, so a wrong byte can be
                    # decided right or leave the list. The record is held against the bit-true model alone.
                    burst.update(check="decoded", erasure=None)
                    return burst
                plan.bursts.pop()
                plan.sequence[channel] = sequence
            raise SystemExit(f"FAIL: no errata pattern found for a {length}-byte frame")

        if not plan.config.get("erasure_enable"):
            raise SystemExit("FAIL: an errata scenario needs erasure decoding enabled (--erasure)")
        plan.add_frame = add_frame
        builder(fields, plan)
        del plan.add_frame
    return build


# Record-level scenarios. They enable only the channels they use, so a period
# takes 40 cycles a channel, at least 160, and the runs stay short.

def enable_channels(plan, count):
    plan.enable = (1 << count) - 1


def scenario_drift(fields, plan):
    es_n0 = float(fields["es_n0"])
    plan.config["es_n0"] = es_n0
    ppm = float(fields["ppm"])
    length = int(fields["length"])
    enable_channels(plan, 2)
    for channel, sign in enumerate((1, -1)):
        plan.add_frame(channel, int(fields["lead"]), length, es_n0, offset_hz=0.0, drift_ppm=sign * ppm)
    plan.tail = int(fields["tail"])


def false_sync_lead(rng):
    """The sync word and three symbols that give a false header failing its CRC."""
    while True:
        filler = rng.integers(0, 8, 3)
        header = fg.dphases_to_bits(np.concatenate([filler, fg.SYNC_WORD[:11]]))[:fg.HEADER_BITS]
        if not fg.parse_header(header)[3]:
            return np.concatenate([fg.SYNC_WORD, filler])


def scenario_false_sync(fields, plan):
    es_n0 = float(fields["es_n0"])
    plan.config["es_n0"] = es_n0
    plan.config["expect_crc_failure"] = fields["crc_failures"]
    # the false header's last symbol, counted from the true frame's first ramp symbol
    plan.config["false_header_symbol"] = fg.RAMP_SYMBOLS + len(fg.SYNC_WORD) + 14 - 1 - (len(fg.SYNC_WORD) + 3)
    length = parse_range(fields["length"])
    channels = int(fields["channels"])
    enable_channels(plan, channels)
    rng = plan.rng
    for channel in range(channels):
        slot = int(fields["lead"])
        for _ in range(int(fields["frames"])):
            burst = plan.add_frame(channel, slot, int(rng.integers(length[0], length[1] + 1)), es_n0,
                                   lead_dphases=false_sync_lead(rng))
            slot += burst["symbols"].size + int(fields["gap"])
    plan.tail = int(fields["tail"])


def scenario_back_to_back(fields, plan):
    strong = float(fields["es_n0"])
    weak = strong - float(fields["step_db"])
    plan.config["es_n0"] = strong
    gap = int(fields["gap"])
    enable_channels(plan, 2)
    rng = plan.rng
    for channel in range(2):
        delay = float(rng.uniform(0.0, 0.5))
        first = plan.add_frame(channel, int(fields["lead"]), int(fields["length"]), strong, delay=delay)
        # half a symbol later, and 4 symbols after the first burst's last symbol
        plan.add_frame(channel, first["slot"] + first["count"] + gap, int(fields["length"]), weak, delay=delay + 0.5)
    plan.tail = int(fields["tail"])


def scenario_rs_errors(fields, plan):
    """Three and four byte errors in the shortened final codeword of every frame."""
    es_n0 = float(fields["es_n0"])
    plan.config["es_n0"] = es_n0
    length = int(fields["length"])
    spans = codeword_spans(length)
    start, k = spans[-1]
    size = k + fg.RS_PARITY
    assert k < fg.RS_K
    enable_channels(plan, 3)
    rng = plan.rng
    for channel, kind in enumerate(("three", "four", "quiet")):
        slot = int(fields["lead"])
        for _ in range(int(fields["frames"])):
            if kind == "quiet":
                pattern = quiet_high_syndromes(size, rng)
            else:
                count = 3 if kind == "three" else 4
                pattern = [(int(p), int(rng.integers(1, 256))) for p in rng.choice(size, count, replace=False)]
            burst = plan.add_frame(channel, slot, length, es_n0,
                                   coded_errors=[(start + p, v) for p, v in pattern])
            expect = 0 if kind == "three" else 1 << (len(spans) - 1)
            if burst["failed"] != expect:
                raise SystemExit(f"FAIL: the reference decoder gives failed mask {burst['failed']} for {kind}")
            slot += burst["count"] + int(fields["gap"])
    plan.tail = int(fields["tail"])


def weight_seven_split(length, rng):
    """Three byte errors and four erasure positions in the final codeword that together carry a codeword of
    weight seven.

    The codeword with one nonzero data byte has that byte and the six parity bytes as its support. Three of
    them are sent wrong at full margin, which the errors-only decode corrects. The other four, sent right
    near a sector edge, become the erasure candidates, and the errata decode then corrects them to the
    other codeword, so the two decodes conflict.
    """
    start, k = codeword_spans(length)[-1]
    data = bytearray(k)
    position = int(rng.integers(0, k))
    data[position] = int(rng.integers(1, 256))
    other = fg.rs_encode_payload(bytes(data))
    support = [i for i, value in enumerate(other) if value]
    if len(support) != 7:
        raise SystemExit("FAIL: the single-byte codeword does not have weight seven")
    errors = [position, k, k + 1]
    erasures = [i for i in support if i not in errors]
    return [(start + i, other[i]) for i in errors], [start + i for i in erasures]


def final_codeword_bytes(length, count, rng, low=0, high=None):
    """`count` distinct coded byte indices of the final codeword, from data byte `low` up to `high`."""
    start, k = codeword_spans(length)[-1]
    high = k + fg.RS_PARITY if high is None else high
    return [start + int(i) for i in rng.choice(np.arange(low, high), count, replace=False)]


def scenario_erasure(fields, plan):
    """Symbols sent near a sector edge at a high Es/N0, so that chosen bytes have a low reliability.

    Wrong bytes sit 2.5 margin steps past an edge and the right but doubtful ones 2.5 or 6.5 steps short of
    one, every other symbol keeps margin 15. Expected outcomes come from the reference decoder of the
    frame generator under each setting.
    """
    es_n0 = float(fields["es_n0"])
    plan.config["es_n0"] = es_n0
    plan.erasure_threshold = int(fields["threshold"])
    plan.erasure_max = int(fields["max"])
    plan.config["erasure_threshold"] = plan.erasure_threshold
    plan.config["erasure_max"] = plan.erasure_max
    rng = plan.rng
    low = 2 * 256 + 128
    high = 6 * 256 + 128
    enable_channels(plan, 4)

    def wrong(coded_bytes, distance=low):
        return (coded_bytes, True, distance)

    def right(coded_bytes, distance=low):
        return (coded_bytes, False, distance)

    def conflict(length):
        errors, erasures = weight_seven_split(length, rng)
        return dict(coded_errors=errors, edges=[right(erasures)])

    # The two longest frames go on channels 1 and 3, so that no channel runs on alone for long
    frames = [
        # Lengths from 75 up: five wrong bytes, in the final codeword and in a full one
        (0, 100, lambda: dict(edges=[wrong(final_codeword_bytes(100, 5, rng))])),
        (1, 318, lambda: dict(edges=[wrong([int(i) for i in rng.choice(255, 4, replace=False)]),
                                     wrong(final_codeword_bytes(318, 5, rng))])),
        (3, 249, lambda: dict(edges=[wrong(final_codeword_bytes(249, 4, rng))])),
        # Two wrong and three right candidates: both decodes agree, so errors-only
        (0, 150, lambda: dict(edges=[wrong(final_codeword_bytes(150, 2, rng, 0, 70)),
                                     right(final_codeword_bytes(150, 3, rng, 70))])),
        # 13 to 74: four wrong bytes at both ends of the band, then four of five below a stronger fifth
        (1, 7, lambda: dict(edges=[wrong(final_codeword_bytes(7, 4, rng))])),
        (1, 68, lambda: dict(edges=[wrong(final_codeword_bytes(68, 4, rng, 0, 40)),
                                    right(final_codeword_bytes(68, 1, rng, 40), high)])),
        # Five wrong bytes where four are used: failed either way
        (1, 30, lambda: dict(edges=[wrong(final_codeword_bytes(30, 5, rng))])),
        # 7 to 12: three wrong bytes, corrected by the errors-only decode, and four, failed
        (2, 6, lambda: dict(edges=[wrong(final_codeword_bytes(6, 3, rng))])),
        (2, 1, lambda: dict(edges=[wrong(final_codeword_bytes(1, 3, rng))])),
        (2, 255, lambda: dict(edges=[wrong(final_codeword_bytes(255, 4, rng))])),
        # Conflicts in the two longer bands, and a full list with a parity candidate
        (3, 74, lambda: conflict(74)),
        (3, 34, lambda: conflict(34)),
        (3, 94, lambda: dict(edges=[wrong(final_codeword_bytes(94, 4, rng, 0, 94)),
                                    wrong(final_codeword_bytes(94, 1, rng, 94)),
                                    right(final_codeword_bytes(94, 2, rng, 0, 94), high)])),
    ]
    slots = {}
    for channel, length, options in frames:
        slot = slots.get(channel, int(fields["lead"]))
        burst = plan.add_frame(channel, slot, length, es_n0, **options())
        slots[channel] = slot + burst["count"] + int(fields["gap"])
    plan.tail = int(fields["tail"])


def scenario_erasure_noisy(fields, plan):
    """Frames whose final codewords fall in every band at an Es/N0 where codewords fail."""
    es_n0 = float(fields["es_n0"])
    plan.config["es_n0"] = es_n0
    if "threshold" in fields:
        plan.erasure_threshold = int(fields["threshold"])
        plan.config["erasure_threshold"] = plan.erasure_threshold
    lengths = parse_list(fields["lengths"])
    channels = int(fields["channels"])
    enable_channels(plan, channels)
    rng = plan.rng
    for channel in range(channels):
        slot = int(fields["lead"])
        for _ in range(int(fields["frames"])):
            length = lengths[int(rng.integers(0, len(lengths)))]
            burst = plan.add_frame(channel, slot, length, es_n0, check="decoded")
            slot += burst["count"] + int(fields["gap"])
    plan.tail = int(fields["tail"])


def scenario_erasure_codewords(fields, plan):
    """Single-codeword frames of random length at the Es/N0 of the float model's errors-only 1e-1 point."""
    es_n0 = float(fields["es_n0"])
    plan.config["es_n0"] = es_n0
    lead = parse_range(fields["lead"])
    gap = parse_range(fields["gap"])
    length = parse_range(fields["length"])
    rng = plan.rng
    for channel in range(NUM_CHANNELS):
        slot = int(rng.integers(lead[0], lead[1] + 1))
        for _ in range(int(fields["frames"])):
            burst = plan.add_frame(channel, slot, int(rng.integers(length[0], length[1] + 1)), es_n0,
                                   check="decoded")
            slot += burst["count"] + int(rng.integers(gap[0], gap[1] + 1))
    plan.tail = int(fields["tail"])


def scenario_offset(fields, plan):
    """Frames at each offset, at a high Es/N0 and at a low one."""
    offsets = parse_list(fields["offsets"], float)
    levels = parse_list(fields["es_n0"], float)
    plan.config["es_n0"] = fields["es_n0"]
    enable_channels(plan, len(offsets) * len(levels))
    length = int(fields["length"])
    channel = 0
    for level in levels:
        for offset in offsets:
            lead = parse_range(fields["lead"])
            slot = int(plan.rng.integers(lead[0], lead[1] + 1))
            for _ in range(int(fields["frames"])):
                # below 20 dB a codeword may fail, and then it must match the model
                burst = plan.add_frame(channel, slot, length, level, offset_hz=offset,
                                       check="strict" if level >= 20 else "decoded")
                slot += burst["count"] + int(fields["gap"])
            channel += 1
    plan.tail = int(fields["tail"])


def scenario_abort(fields, plan):
    """A frame cut off in its payload, and the next burst while it is still open."""
    es_n0 = float(fields["es_n0"])
    plan.config["es_n0"] = es_n0
    plan.config["expect_aborted_frame"] = 2
    enable_channels(plan, 2)
    keep = int(fields["keep"])
    for channel in range(2):
        slot = int(fields["lead"])
        first = plan.add_frame(channel, slot, int(fields["length"]), es_n0, keep=keep, status=1)
        assert first["count"] > keep + int(fields["gap"]) + 40
        plan.add_frame(channel, slot + keep + int(fields["gap"]), int(fields["next_length"]), es_n0)
    plan.tail = int(fields["tail"])


def scenario_overrun(fields, plan):
    """AXI held while one long frame fills the write buffer and both codeword halves."""
    es_n0 = float(fields["es_n0"])
    plan.config["es_n0"] = es_n0
    plan.config["expect_overrun"] = fields["overruns"]
    enable_channels(plan, 1)
    slot = int(fields["lead"])
    first = plan.add_frame(0, slot, int(fields["length"]), es_n0, status=2)
    hold = parse_range(fields["hold"])
    plan.holds.append((SPS * (slot + hold[0]), SPS * (slot + hold[1])))
    plan.config["stall_bound"] = SPS * (hold[1] - hold[0] + 1) * period_cycles(1)
    plan.config["lock_bound"] = BUDGET_ALL_CYCLES + plan.config["stall_bound"]
    plan.add_frame(0, slot + first["count"] + int(fields["gap"]), int(fields["next_length"]), es_n0)
    plan.tail = int(fields["tail"])


def scenario_ring_full(fields, plan):
    """Rings of one and two slots that the host frees late."""
    es_n0 = float(fields["es_n0"])
    plan.config["es_n0"] = es_n0
    plan.config["expect_ring_full_drop"] = fields["drops"]
    plan.config["host_free_least"] = int(fields["free_after"])
    enable_channels(plan, 2)
    plan.ring_log2 = [0, 1] + [3] * (NUM_CHANNELS - 2)
    length = parse_range(fields["length"])
    for channel in range(2):
        slot = int(fields["lead"])
        for _ in range(int(fields["frames"])):
            burst = plan.add_frame(channel, slot, int(plan.rng.integers(length[0], length[1] + 1)), es_n0)
            slot += burst["count"] + int(fields["gap"])
    plan.tail = int(fields["tail"])


def equal_branches(plan):
    """Both antennas of every channel at the same noise level, and every burst on B as well.

    B receives each burst, noise bursts included, at A's level with a carrier
    phase of its own, and its noise is independent of A's.
    """
    plan.noise_db = [[0.0, 0.0] for _ in range(NUM_CHANNELS)]
    plan.antenna_enable[1] = (1 << NUM_CHANNELS) - 1
    for burst in plan.bursts:
        plan.add_antenna_b(burst)


def enable_erasure(plan, threshold, maximum):
    """Erasure decoding enabled at one setting, in the bench and in its bit-true model.

    The streams are those of the scenario without the option, because the plan's
    generator draws nothing here.
    """
    plan.erasure_threshold = threshold
    plan.erasure_max = maximum
    plan.config.update(erasure_enable=1, erasure_threshold=threshold, erasure_max=maximum)


# Canceller scenarios. Every channel keeps its own slot of sixteen at the 40-cycle
# spacing, so a period lasts 640 cycles, the shortest allowed while a channel is
# a victim. Victims and sources are made as in the canceller float study: the
# noise sits two octaves lower than in the scenarios above, so that a source 50
# dB above a victim fits the channel filter's range, and the source's pulse is
# the root-raised-cosine cut without a window.
CANCEL_NOISE_LOG2 = 18.0


def cancel_setup(fields, plan):
    """Slots, levels and step sizes of a canceller scenario. Levels are in dB against a victim at its own
    1e-2 point, whose Es/N0 comes from the float model, that of two antennas with antennas=2."""
    path = SER_POINT if int(fields.get("antennas", 1)) == 1 else SER_POINT_DIVERSITY
    point = read_ser_point(path)
    if point is None:
        raise SystemExit(f"FAIL: {path.relative_to(ROOT)} does not exist, so the canceller scenarios have "
                         "no victim Es/N0")
    plan.cancel = dict(enable=0, source=[0] * NUM_CHANNELS, fast=int(fields["fast"]), slow=int(fields["slow"]),
                       es_n0=float(point["es_n0_db"]))
    plan.slots = NUM_CHANNELS
    plan.wide_noise_log2 = CANCEL_NOISE_LOG2
    squelch_open = int(round(256 * (CANCEL_NOISE_LOG2 - (NOISE_LOG2 - NOISE_SHORT_TERM_LOG2) + 3.5)))
    plan.config.update(slots=NUM_CHANNELS, squelch_open=squelch_open, squelch_close=squelch_open - 0x200,
                       ramp_delta=int(point.get("ramp_delta", hex(DEFAULTS["ramp_delta"])), 0),
                       es_n0=plan.cancel["es_n0"])
    # A victim's first D periods leave the canceller as zeros, which the burst detector's noise floor
    # remembers for a few thousand samples at the reset value of NOISE_SHIFT. Scenarios whose victims must
    # give the records of cancellation off set a shorter floor time constant, so that their floors agree
    # before the first frame.
    if "noise_shift" in fields:
        plan.config["noise_shift"] = int(fields["noise_shift"])
    plan.tail = int(fields["tail"])
    return plan.cancel["es_n0"]


def source_levels(fields):
    """L1 of a source 25 kHz above its victim and of one below, from the float study."""
    return dict(zip((1, -1), parse_list(fields["l1"], float)))


def symbols_to_length(symbols):
    """The shortest frame of at least `symbols` symbols."""
    length = fg.LENGTH_MIN
    while fg.frame_symbol_count(length) < symbols:
        length += 1
    if length > fg.LENGTH_MAX:
        raise ValueError("no frame is that long")
    return length


def source_frame(plan, victim, source, slot, symbols, level, **options):
    """The source's frame from `slot`, `symbols` long or a little longer, `level` dB above the victim's
    1e-2 point."""
    plan.add_pair(victim, source)
    return plan.add_wide_frame(source, slot, symbols_to_length(symbols), plan.cancel["es_n0"] + level,
                               source=True, role="source", level=level, **options)


def scenario_cancel(fields, plan):
    """Four pairs side by side: sources at L1 and L1 + above dB, 25 kHz above and below their victims.
    Once the source is established each victim sends a frame at its own 1e-2 point and one at `strong` dB,
    `gap` symbols apart."""
    reference = cancel_setup(fields, plan)
    l1 = source_levels(fields)
    above = float(fields["above"])
    length = int(fields["length"])
    strong = float(fields["strong"])
    gap = int(fields["gap"])
    settle = int(fields["settle"])
    frame = fg.frame_symbol_count(length)
    plan.enable = 0xFF
    for index, (victim, source) in enumerate(((0, 1), (3, 2), (4, 5), (7, 6))):
        level = l1[source - victim] + (above if index >= 2 else 0.0)
        slot = int(fields["lead"]) + index
        source_frame(plan, victim, source, slot, settle + 2 * frame + gap + 20, level)
        first = plan.add_wide_frame(victim, slot + settle, length, reference, role="victim", level=level,
                                    check="optional")
        plan.add_wide_frame(victim, first["slot"] + first["count"] + gap, length, strong, role="victim",
                            level=level, check="optional")


def scenario_cancel_back_to_back(fields, plan):
    """Two back-to-back victim frames, the second `gap` symbols after the first and half a symbol later,
    with the source at L1 present through both."""
    cancel_setup(fields, plan)
    l1 = source_levels(fields)
    length = int(fields["length"])
    strong = float(fields["es_n0"])
    weak = strong - float(fields["step_db"])
    gap = int(fields["gap"])
    settle = int(fields["settle"])
    frame = fg.frame_symbol_count(length)
    plan.enable = 0xF
    for index, (victim, source) in enumerate(((0, 1), (3, 2))):
        level = l1[source - victim]
        slot = int(fields["lead"]) + index
        source_frame(plan, victim, source, slot, settle + 2 * frame + gap + 20, level)
        delay = float(plan.rng.uniform(0.0, 0.5))
        first = plan.add_wide_frame(victim, slot + settle, length, strong, role="victim", level=level,
                                    delay=delay, check="interfered")
        plan.add_wide_frame(victim, first["slot"] + first["count"] + gap, length, weak, role="victim",
                            level=level, delay=delay + 0.5, check="interfered")
    plan.config["expect_reference_records"] = 4


def scenario_cancel_silent(fields, plan):
    """A source silent since its enable (pair 0 and 1) and one whose burst has ended (pair 3 and 2). The
    victims' frames come `after` symbols after the source's last symbol."""
    cancel_setup(fields, plan)
    l1 = source_levels(fields)
    length = int(fields["length"])
    es_n0 = parse_list(fields["es_n0"], float)
    gap = int(fields["gap"])
    plan.enable = 0xF
    plan.add_pair(0, 1)
    burst = source_frame(plan, 3, 2, int(fields["lead"]), int(fields["source_symbols"]), l1[-1])
    first = burst["slot"] + burst["count"] + int(fields["after"])
    for victim in (0, 3):
        slot = first + victim
        for level in es_n0:
            frame = plan.add_wide_frame(victim, slot, length, level, role="victim",
                                        level=l1[-1] if victim == 3 else "-", check="interfered")
            slot += frame["count"] + gap
    plan.config.update(equal_off=hex(0b1001), expect_reference_records=0, expect_cancelled=hex(0b1000),
                       expect_uncancelled=hex(0b0001))


def scenario_cancel_retune(fields, plan):
    """Changes in the middle of a victim frame while its source sends, at L1: the source disabled (pair 0
    and 1), its phase increment written (3 and 2) and the victim's written (4 and 5). Pair 7 and 6 has its
    source silent until it becomes a victim of its own victim, and then sends.

    Pair 3 and 2 receives on both antennas, and the victim's frame reaches its antenna B `strong_b` dB
    above the noise, which puts B's blocks at exponent 7, so that B's taps are neither used nor written
    after the retune while A's are. A second frame follows on both antennas at es_n0, in which B's taps
    must start again from zero.
    """
    reference = cancel_setup(fields, plan)
    l1 = source_levels(fields)
    length = int(fields["length"])
    es_n0 = float(fields["es_n0"])
    settle = int(fields["settle"])
    middle = int(fields["middle"])
    gap = int(fields["gap"])
    frame = fg.frame_symbol_count(length)
    plan.enable = 0xFF
    lead = int(fields["lead"])
    events = []
    for index, (victim, source) in enumerate(((0, 1), (3, 2), (4, 5))):
        level = l1[source - victim]
        slot = lead + index
        symbols = settle + (2 * frame + gap if index == 1 else frame) + 40
        burst = source_frame(plan, victim, source, slot, symbols, level, status=1 if index == 0 else 0)
        first = plan.add_wide_frame(victim, slot + settle, length, es_n0, role="victim", level=level,
                                    check="interfered")
        if index == 1:
            for channel in (victim, source):
                plan.antenna_enable[1] |= 1 << channel
                plan.noise_db[channel] = [0.0, 0.0]
            plan.add_antenna_b(burst)
            plan.add_antenna_b(first, float(fields["strong_b"]) - es_n0)
            second = plan.add_wide_frame(victim, first["slot"] + first["count"] + gap, length, es_n0,
                                         role="victim", level=level, check="interfered")
            plan.add_antenna_b(second)
        change = SPS * (first["slot"] + middle)
        if index == 0:
            # inside the source's first codeword, so that its aborted record holds no codeword
            assert middle + settle < fg.payload_symbol_offset() + 8 * fg.RS_N // 3
            events.append((change, source, "enable", 0))
        else:
            channel = source if index == 1 else victim
            events.append((change, channel, "phase_inc", fg.nco_increment(plan.centre_hz[channel])))
    victim, source = 7, 6
    plan.add_pair(victim, source)
    switch = SPS * (lead + int(fields["switch"]))
    events += [(switch, source, "enable", 0), (switch + 1, source, "cancel_ctrl", 1, victim),
               (switch + 2, source, "enable", 1)]
    slot = lead + int(fields["switch"]) + int(fields["rise"])
    plan.add_wide_frame(source, slot, symbols_to_length(settle + frame + 40), reference + l1[-1], source=True,
                        role="source", level=l1[-1])
    plan.add_wide_frame(victim, slot + settle, length, es_n0, role="victim", level=l1[-1], check="interfered")
    plan.events = events
    plan.config.update(equal_off=hex(1 << victim), expect_retune_clears=hex(1 << 3 | 1 << 4),
                       expect_one_sided=hex(1 << 3), expect_cancelled=hex(0b11001),
                       expect_uncancelled=hex(1 << victim | 1 << source), expect_aborted_frame=1)


def scenario_cancel_pairs(fields, plan):
    """Eight pairs at once on all sixteen channels, sources at L1 on either side and short victim frames."""
    cancel_setup(fields, plan)
    l1 = source_levels(fields)
    length = parse_range(fields["length"])
    es_n0 = float(fields["es_n0"])
    lead = parse_range(fields["lead"])
    settle = int(fields["settle"])
    gap = int(fields["gap"])
    frames = int(fields["frames"])
    both = int(fields["both"])
    rng = plan.rng
    plan.enable = (1 << NUM_CHANNELS) - 1
    for pair in range(NUM_CHANNELS // 2):
        victim, source = (2 * pair, 2 * pair + 1) if pair % 2 == 0 else (2 * pair + 1, 2 * pair)
        slot = int(rng.integers(lead[0], lead[1] + 1)) + settle
        bursts = []
        for _ in range(frames):
            burst = plan.add_wide_frame(victim, slot, int(rng.integers(length[0], length[1] + 1)), es_n0,
                                        role="victim", level=l1[source - victim], check="interfered")
            bursts.append(burst)
            slot += burst["count"] + gap
        start = bursts[0]["slot"] - settle
        bursts.append(source_frame(plan, victim, source, start, slot - start + 20, l1[source - victim]))
        # the last pairs receive on both antennas, each with its own carrier phases and noise
        if pair >= NUM_CHANNELS // 2 - both:
            for channel in (victim, source):
                plan.antenna_enable[1] |= 1 << channel
                plan.noise_db[channel] = [0.0, 0.0]
            for burst in bursts:
                plan.add_antenna_b(burst)
    plan.config["expect_reference_records"] = f"{frames * NUM_CHANNELS // 2}"


def scenario_cancel_accuracy(fields, plan):
    """Eight pairs on all sixteen channels, sources at L1 on either side. In every round each source sends
    a frame, and `settle` symbols after its start the victim sends a frame at its own 1e-2 point, offset
    +-500 Hz in turn on each side. The next round starts `gap` symbols after the last source frame."""
    reference = cancel_setup(fields, plan)
    l1 = source_levels(fields)
    point = read_ser_point()
    offset = float(point.get("offset_hz", 500))
    length = int(fields["length"])
    lead = parse_range(fields["lead"])
    settle = int(fields["settle"])
    gap = int(fields["gap"])
    frame = fg.frame_symbol_count(length)
    plan.config["payload_check"] = "accuracy"
    plan.config["float_ser"] = fields["float_ser"]
    plan.enable = (1 << NUM_CHANNELS) - 1
    rng = plan.rng
    sign = {1: 1.0, -1: 1.0}
    slots = [int(rng.integers(lead[0], lead[1] + 1)) for _ in range(NUM_CHANNELS // 2)]
    for _ in range(int(fields["rounds"])):
        for pair in range(NUM_CHANNELS // 2):
            victim, source = (2 * pair, 2 * pair + 1) if pair % 2 == 0 else (2 * pair + 1, 2 * pair)
            side = source - victim
            slot = slots[pair]
            if (victim, source) in plan.pairs:
                plan.add_wide_frame(source, slot, symbols_to_length(settle + frame + 20), reference + l1[side],
                                    source=True, role="source", level=l1[side])
            else:
                source_frame(plan, victim, source, slot, settle + frame + 20, l1[side])
            plan.add_wide_frame(victim, slot + settle, length, reference, role="victim", level=l1[side],
                                offset_hz=sign[side] * offset, parity=fields["parity"], check="optional")
            sign[side] = -sign[side]
            slots[pair] = slot + settle + frame + 20 + gap


def scenario_cancel_silent_rate(fields, plan):
    """Eight pairs on all sixteen channels, victims at their own 1e-2 point with random parity. The sources
    of pairs 0, 1, 4 and 5 never send. Each other source sends a frame of `source_symbols` at L1 that ends
    `after` symbols before each frame of its victim. Every victim sends `frames` frames, offset +-500 Hz in
    turn on each side, so half of the victim frames meet a source silent since the enable."""
    reference = cancel_setup(fields, plan)
    l1 = source_levels(fields)
    offset = float(read_ser_point().get("offset_hz", 500))
    length = int(fields["length"])
    lead = parse_range(fields["lead"])
    after = parse_range(fields["after"])
    source_symbols = int(fields["source_symbols"])
    gap = int(fields["gap"])
    plan.config["payload_check"] = "accuracy"
    plan.enable = (1 << NUM_CHANNELS) - 1
    rng = plan.rng
    sign = {1: 1.0, -1: 1.0}
    silent_victims = ended_victims = 0
    for pair in range(NUM_CHANNELS // 2):
        victim, source = (2 * pair, 2 * pair + 1) if pair % 2 == 0 else (2 * pair + 1, 2 * pair)
        side = source - victim
        silent = pair % 4 < 2
        plan.add_pair(victim, source)
        slot = int(rng.integers(lead[0], lead[1] + 1))
        for _ in range(int(fields["frames"])):
            if not silent:
                burst = plan.add_wide_frame(source, slot, symbols_to_length(source_symbols), reference + l1[side],
                                            source=True, role="source", level=l1[side])
                slot += burst["count"] + int(rng.integers(after[0], after[1] + 1))
            frame = plan.add_wide_frame(victim, slot, length, reference, role="victim",
                                        level="-" if silent else l1[side], offset_hz=sign[side] * offset,
                                        parity=fields["parity"], check="optional")
            sign[side] = -sign[side]
            slot += frame["count"] + gap
        if silent:
            silent_victims |= 1 << victim
        else:
            ended_victims |= 1 << victim
    plan.config.update(expect_reference_records=0, expect_cancelled=hex(ended_victims),
                       expect_uncancelled=hex(silent_victims))
# The acquisition, latency and load measurements on eight pairs. A victim's samples
# reach its matched filter CANCEL_DELAY periods (12 symbols) after they enter, so
# the scenarios that follow a release measurement (on_eight_pairs) send every
# victim frame that much earlier, and the victims' frame ends meet the sources'
# at the matched filters as all channels' ends met there before.
CANCEL_DELAY = 48
CANCEL_LAG_SYMBOLS = CANCEL_DELAY // SPS


def eight_pairs():
    """(victim, source) of the eight pairs on all sixteen channels, the sources above and below in turn."""
    return [(2 * pair, 2 * pair + 1) if pair % 2 == 0 else (2 * pair + 1, 2 * pair)
            for pair in range(NUM_CHANNELS // 2)]


def victim_mask():
    return sum(1 << victim for victim, _ in eight_pairs())


def scenario_cancel_acquisition(fields, plan):
    """Victim bursts at es_n0, each followed by a noise burst, inside one source frame at L1 per pair, from
    `settle` symbols after the source's start to `gap` symbols before its end."""
    reference = cancel_setup(fields, plan)
    l1 = source_levels(fields)
    es_n0 = float(fields["es_n0"])
    plan.config["payload_check"] = "acquisition"
    plan.config["es_n0"] = es_n0
    plan.config["expect_cancelled"] = hex(victim_mask())
    lead = parse_range(fields["lead"])
    gap = parse_range(fields["gap"])
    length = parse_range(fields["length"])
    noise = parse_range(fields["noise_burst"])
    settle = int(fields["settle"])
    rng = plan.rng
    plan.enable = (1 << NUM_CHANNELS) - 1
    for victim, source in eight_pairs():
        level = l1[source - victim]
        start = int(rng.integers(lead[0], lead[1] + 1))
        slot = start + settle
        for _ in range(int(fields["pairs"])):
            burst = plan.add_wide_frame(victim, slot, int(rng.integers(length[0], length[1] + 1)), es_n0,
                                        role="victim", level=level)
            slot += burst["count"] + int(rng.integers(gap[0], gap[1] + 1))
            burst = plan.add_noise_burst(victim, slot, int(rng.integers(noise[0], noise[1] + 1)), es_n0)
            burst.update(wide=(fg.RRC_SPAN, True), role="victim", level=level)
            slot += burst["count"] + int(rng.integers(gap[0], gap[1] + 1))
        plan.add_pair(victim, source)
        plan.add_wide_frame(source, start, symbols_to_length(slot - start), reference + level, source=True,
                            role="source", level=level)


def scenario_cancel_latency_alone(fields, plan):
    """The frames of latency_alone on the first pair's victim, each inside a source frame at L1 from
    `settle` symbols before it. The other pairs are set up but idle, so only that victim is cancelled.
    A source frame holds as many victim frames as fit, and the next one starts `gap` symbols after it."""
    reference = cancel_setup(fields, plan)
    l1 = source_levels(fields)
    es_n0 = float(fields["es_n0"])
    plan.config["latency"] = "alone"
    plan.config["es_n0"] = es_n0
    errors = parse_range(fields["errors"])
    gap = int(fields["gap"])
    settle = int(fields["settle"])
    for pair in eight_pairs():
        plan.add_pair(*pair)
    victim, source = eight_pairs()[0]
    level = l1[source - victim]
    plan.config["expect_cancelled"] = hex(1 << victim)
    waiting = [(length, phase, phases) for length, phases in zip(parse_list(fields["lengths"]),
                                                                  parse_list(fields["phases"]))
               for phase in range(phases)]
    longest = fg.frame_symbol_count(fg.LENGTH_MAX)
    slot = int(fields["lead"])
    while waiting:
        start = slot
        slot += settle
        while waiting and slot + fg.frame_symbol_count(waiting[0][0]) + gap - start <= longest:
            length, phase, phases = waiting.pop(0)
            burst = plan.add_wide_frame(victim, slot, length, es_n0, delay=swept_delay(phase, phases), errors=errors,
                                        group="one", role="victim", level=level)
            burst["lag"] = CANCEL_DELAY
            slot += burst["count"] + gap
        plan.add_wide_frame(source, start, symbols_to_length(slot - start), reference + level, source=True,
                            role="source", level=level)
        slot += gap


def drop_sources(plan):
    """The scenario without its sources' frames. The stream keeps its length, so that every noise sample
    and every other burst stays as it was. The victims' frames are then plain frames, whose frequency the
    testbench checks."""
    end = plan.end_slot()
    plan.bursts = [burst for burst in plan.bursts if burst.get("role") != "source"]
    plan.tail += end - plan.end_slot()
    for burst in plan.bursts:
        if "role" in burst:
            burst.update(role="-", level="-")


def on_eight_pairs(builder):
    """A measurement's scenario on the pairs of eight_pairs, every frame of a victim channel sent
    CANCEL_LAG_SYMBOLS earlier and every frame of a source channel made a source's frame at L1."""
    def build(fields, plan):
        reference = cancel_setup(fields, plan)
        l1 = source_levels(fields)
        builder(fields, plan)
        parts = {}
        for victim, source in eight_pairs():
            plan.add_pair(victim, source)
            parts[victim] = ("victim", l1[source - victim])
            parts[source] = ("source", l1[source - victim])
        for burst in plan.bursts:
            role, level = parts[burst["channel"]]
            burst.update(role=role, level=level)
            if role == "source":
                burst.update(wide=(fg.SOURCE_SPAN, False), es_n0_db=reference + level)
            else:
                burst.update(wide=(fg.RRC_SPAN, True), slot=burst["slot"] - CANCEL_LAG_SYMBOLS,
                             centre0=burst["centre0"] - SPS * CANCEL_LAG_SYMBOLS, lag=CANCEL_DELAY)
        plan.enable = (1 << NUM_CHANNELS) - 1
        plan.config["expect_cancelled"] = hex(victim_mask())
    return build


def scenario_seed(name, fields, part):
    """The seed of a scenario, or of one part of a scenario split over seeds=low:high."""
    if "seeds" not in fields:
        if part is not None:
            raise SystemExit(f"FAIL: scenario {name} has one seed and no parts")
        return int(fields["seed"]), None
    low, high = parse_range(fields["seeds"])
    parts = high - low + 1
    if part is None or not 0 <= part < parts:
        raise SystemExit(f"FAIL: scenario {name} runs in {parts} parts, give --part 0 to {parts - 1}")
    return low + part, parts


# Diversity expectations from the Design specification, section Two-antenna
# diversity, and the levels we sent

def matched_filter_peak():
    """Matched filter output at the centre of a unit symbol."""
    pulse = fg.shape(np.array([1.0 + 0j]), SPS, 0.0)
    response = np.convolve(pulse, np.array(lrx_tables.MF_COEF, dtype=float) / 2 ** 14)
    return float(np.abs(response).max())


MF_PEAK = matched_filter_peak()


def round_half_up(value):
    return int(np.floor(value + 0.5))


def fire_period(burst):
    """Boundary period of the sample that fires on the burst's ramp, about."""
    return int(round(burst["centre0"])) + 6


def antenna_es_n0(plan, burst, antenna):
    """Es/N0 of the burst on one antenna against that antenna's own noise, None without signal or noise."""
    noise = plan.noise_db[burst["channel"]]
    if antenna == 0:
        return burst["es_n0_db"] if noise[0] is not None and burst["on_a"] else None
    if burst["gain_b_db"] is None or noise[1] is None:
        return None
    return burst["es_n0_db"] + burst["gain_b_db"] + noise[1] - noise[0]


def expected_weights(plan, burst):
    """(mask, shifted, lowest shift, highest shift) the burst start must carry, None where the rule's
    outcome depends on the noise of the run."""
    channel = burst["channel"]
    fire = fire_period(burst)
    valid = []
    for antenna in range(NUM_ANTENNAS):
        since = plan.enabled_since(channel, antenna, fire)
        if since is None or plan.enabled_since(channel, antenna, fire - WARMUP_MARGIN) != since:
            valid.append(False)
            continue
        if abs(fire - since - FLOOR_WARMUP) < WARMUP_MARGIN:
            return None
        # an antenna without noise has a floor of zero, below the floor minimum
        valid.append(fire - since >= FLOOR_WARMUP and plan.noise_db[channel][antenna] is not None)
    if valid == [True, True]:
        noise_a, noise_b = plan.noise_db[channel]
        octaves = abs(noise_a - noise_b) / DB_PER_OCTAVE
        low = max(0, round_half_up(octaves - SHIFT_MARGIN))
        high = round_half_up(octaves + SHIFT_MARGIN)
        noisier = "B" if noise_b < noise_a else "A"
        if high <= WEIGHT_CAP:
            return 3, noisier if low > 0 else "-", low, high
        if low > WEIGHT_CAP:
            # the quieter antenna's ramp fires first where it carries the burst, and never where it does not
            quieter, other = (1, 2) if noisier == "B" else (2, 1)
            carried = burst["on_a"] if noisier == "B" else burst["gain_b_db"] is not None
            return quieter if carried else other, noisier, 0, 0
        return None
    if valid == [True, False]:
        return 1, "A", 0, 0
    if valid == [False, True]:
        return 2, "A", 0, 0
    return None


def expected_power(plan, burst, antenna):
    """Record power of one antenna at the last sync symbol, None where it is not checked."""
    channel = burst["channel"]
    first = fire_period(burst) - 64
    last = int(round(burst["centre0"])) + SPS * 20
    states = {plan.antenna_enabled(channel, antenna, period) for period in (first, last)}
    states |= {plan.antenna_enabled(channel, antenna, p) for p, c, _, _ in plan.antenna_events
               if c == channel and first <= p <= last}
    if len(states) != 1:
        return None
    enabled = states.pop()
    signal = burst["on_a"] if antenna == 0 else burst["gain_b_db"] is not None
    if not enabled or (plan.noise_db[channel][antenna] is None and not signal):
        return 0
    es_n0 = antenna_es_n0(plan, burst, antenna)
    if es_n0 is None or es_n0 < POWER_CHECK_DB:
        return None
    scale = burst["scale"] * (10 ** (burst["gain_b_db"] / 20) if antenna else 1.0)
    return int(round(256 * np.log2((MF_PEAK * scale) ** 2)))


def diversity_frame(plan, channel, slot, length, es_n0_db, gain_b_db=0.0, **options):
    """A frame at es_n0_db on antenna A against A's own noise, and on B gain_b_db stronger (None: not on B)."""
    burst = plan.add_frame(channel, slot, length, es_n0_db, **options)
    burst["scale"] = amplitude(es_n0_db - plan.noise_db[channel][0])
    if gain_b_db is not None:
        plan.add_antenna_b(burst, gain_b_db)
    return burst


def scenario_diversity(fields, plan):
    """Two antennas per channel at the noise levels and gains of the Weights rules.

    Channel 0 has equal branches, 1 a B 20 dB noisier than A, 2 noise alone on
    B, 3 a dead B (enabled, zero lane), 4 a B 36 dB noisier than A (beyond the
    cap), 5 a disabled B, and 6 two back-to-back frames at high Es/N0 whose
    antennas swap their levels from the first frame to the second.
    """
    es_n0 = float(fields["es_n0"])
    noisier = float(fields["noisier_db"])
    cap = float(fields["cap_db"])
    plan.config["es_n0"] = es_n0
    enable_channels(plan, 7)
    plan.noise_db[:7] = [[0.0, 0.0], [noisier, 0.0], [0.0, 0.0], [0.0, None], [cap, 0.0], [0.0, None],
                         [0.0, 0.0]]
    plan.antenna_enable[1] = 0b1011111
    length = int(fields["length"])
    gap = int(fields["gap"])
    lead = parse_range(fields["lead"])
    gains = [0.0, 0.0, None, None, 0.0, None]
    for channel, gain in enumerate(gains):
        slot = int(plan.rng.integers(lead[0], lead[1] + 1))
        for _ in range(int(fields["frames"])):
            burst = diversity_frame(plan, channel, slot, length, es_n0, gain)
            slot += burst["count"] + gap
    # back to back, the second frame 4 symbols after the first and half a symbol later
    high = float(fields["high_es_n0"])
    step = float(fields["step_db"])
    slot = int(plan.rng.integers(lead[0], lead[1] + 1))
    delay = float(plan.rng.uniform(0.0, 0.5))
    first = diversity_frame(plan, 6, slot, length, high, -step, delay=delay, offset_hz=0.0)
    diversity_frame(plan, 6, slot + first["count"] + int(fields["back_gap"]), length, high - step, step,
                    delay=delay + 0.5, offset_hz=0.0)
    plan.tail = int(fields["tail"])


def scenario_antenna_switch(fields, plan):
    """Antenna enables that change in mid-frame and just before a burst.

    Channel 0 loses B in its first frame, channel 1 gains B in its first frame,
    channel 2 gains B a few symbols before its first burst, and channel 3 loses
    A in its first frame. Every frame has equal branches where both antennas
    are on. The second frame of every channel comes long after the change, when
    a floor seeded under the first frame has decayed.
    """
    es_n0 = float(fields["es_n0"])
    plan.config["es_n0"] = es_n0
    enable_channels(plan, 4)
    plan.noise_db[:4] = [[0.0, 0.0] for _ in range(4)]
    plan.antenna_enable[1] = 0b1001
    length = int(fields["length"])
    gap = int(fields["gap"])
    switch = int(fields["switch"])
    early = int(fields["early"])
    lead = int(fields["lead"])
    for channel in range(4):
        slot = lead + 7 * channel
        first = diversity_frame(plan, channel, slot, length, es_n0, 0.0)
        change = SPS * (slot + switch)
        if channel == 0:
            plan.set_antennas(change, 0, 1, 0)
        elif channel == 1:
            plan.set_antennas(change, 1, 1, 1)
        elif channel == 2:
            plan.set_antennas(int(round(first["centre0"])) - SPS * early, 2, 1, 1)
        else:
            plan.set_antennas(change, 3, 0, 1)
        diversity_frame(plan, channel, slot + first["count"] + gap, length, es_n0, 0.0)
    plan.tail = int(fields["tail"])


def scenario_dead_antenna(fields, plan):
    """A dead antenna A whose converter noise alone gives a valid floor, against a live B far noisier.

    Channels 0 to 2 carry every burst on B alone, A holding only its own noise
    at the levels of dead_db, so B must take every burst alone. Channel 3 is
    the control with A at the first of those levels and the burst on both
    antennas at equal gains, so A must take it alone.
    """
    es_n0 = float(fields["es_n0"])
    dead = parse_list(fields["dead_db"], float)
    plan.config["es_n0"] = es_n0
    enable_channels(plan, len(dead) + 1)
    plan.noise_db[:len(dead) + 1] = [[level, 0.0] for level in dead + dead[:1]]
    plan.antenna_enable[1] = (1 << len(dead) + 1) - 1
    length = int(fields["length"])
    gap = int(fields["gap"])
    lead = parse_range(fields["lead"])
    for channel in range(len(dead) + 1):
        slot = int(plan.rng.integers(lead[0], lead[1] + 1))
        level = plan.noise_db[channel][0]
        for _ in range(int(fields["frames"])):
            if channel < len(dead):
                # B at es_n0 against its own noise, nothing on A
                burst = diversity_frame(plan, channel, slot, length, es_n0, level)
                plan.drop_antenna_a(burst)
            else:
                burst = diversity_frame(plan, channel, slot, length, es_n0 + level, 0.0)
            slot += burst["count"] + gap
    plan.tail = int(fields["tail"])


SCENARIO_BUILDERS = {
    "drift": scenario_drift,
    "false_sync": scenario_false_sync,
    "back_to_back": scenario_back_to_back,
    "rs_errors": scenario_rs_errors,
    "erasure": scenario_erasure,
    "erasure_noisy": scenario_erasure_noisy,
    "erasure_noisy_full": scenario_erasure_noisy,
    "erasure_codewords": scenario_erasure_codewords,
    "erasure_codewords_diversity": scenario_erasure_codewords,
    "offset": scenario_offset,
    "offset_full": scenario_offset,
    "abort": scenario_abort,
    "overrun": scenario_overrun,
    "ring_full": scenario_ring_full,
    "accuracy": scenario_accuracy,
    "accuracy_full": scenario_accuracy,
    "accuracy_diversity": scenario_accuracy,
    "acquisition": scenario_acquisition,
    "acquisition_diversity": scenario_acquisition,
    "acquisition_4096": scenario_acquisition,
    "load": scenario_load,
    "load_full": scenario_load,
    "load_diversity": scenario_load,
    "load_full_diversity": scenario_load,
    "latency_alone": scenario_latency_alone,
    "latency_realtime": scenario_latency_alone,
    "latency_realtime_diversity": scenario_latency_alone,
    "latency_loaded": scenario_latency_loaded,
    "latency_loaded_full": scenario_latency_loaded,
    "latency_loaded_diversity": scenario_latency_loaded,
    "latency_all16": scenario_latency_all16,
    "latency_all16_full": scenario_latency_all16,
    "latency_all16_diversity": scenario_latency_all16,
    "latency_realtime_errata": with_errata(scenario_latency_alone),
    "latency_realtime_errata_diversity": with_errata(scenario_latency_alone),
    "latency_loaded_errata": with_errata(scenario_latency_loaded),
    "latency_loaded_errata_diversity": with_errata(scenario_latency_loaded),
    "latency_all16_errata": with_errata(scenario_latency_all16),
    "latency_all16_errata_diversity": with_errata(scenario_latency_all16),
    "diversity": scenario_diversity,
    "antenna_switch": scenario_antenna_switch,
    "dead_antenna": scenario_dead_antenna,
    "cancel": scenario_cancel,
    "cancel_back_to_back": scenario_cancel_back_to_back,
    "cancel_silent": scenario_cancel_silent,
    "cancel_retune": scenario_cancel_retune,
    "cancel_pairs": scenario_cancel_pairs,
    "cancel_accuracy": scenario_cancel_accuracy,
    "cancel_accuracy_diversity": scenario_cancel_accuracy,
    "cancel_silent_rate": scenario_cancel_silent_rate,
    "cancel_silent_rate_diversity": scenario_cancel_silent_rate,
    "cancel_acquisition": scenario_cancel_acquisition,
    "cancel_latency_alone": scenario_cancel_latency_alone,
    "cancel_latency_loaded": on_eight_pairs(scenario_latency_loaded),
    "cancel_latency_all16": on_eight_pairs(scenario_latency_all16),
    "cancel_load": on_eight_pairs(scenario_load),
    "cancel_load_full": on_eight_pairs(scenario_load),
    "cancel_acquisition_diversity": scenario_cancel_acquisition,
    "cancel_latency_alone_diversity": scenario_cancel_latency_alone,
    "cancel_latency_loaded_diversity": on_eight_pairs(scenario_latency_loaded),
    "cancel_latency_all16_diversity": on_eight_pairs(scenario_latency_all16),
    "cancel_load_diversity": on_eight_pairs(scenario_load),
    "cancel_load_full_diversity": on_eight_pairs(scenario_load),
}


# Output

def write_stimulus(path, samples, plan):
    periods = samples.shape[0]
    enabled = [channel for channel in range(NUM_CHANNELS) if plan.enable >> channel & 1]
    with open(path, "wb") as handle:
        handle.write(STIM_MAGIC)
        handle.write(struct.pack("<IIII", STIM_VERSION, periods, len(enabled), plan.enable))
        handle.write(np.ascontiguousarray(samples[:, enabled, :]).astype("<i2").tobytes())


def period_cycles(enabled):
    return max(enabled * BOUNDARY_SPACING, CHANNEL_SPACING)


def write_truth(path, name, plan, periods):
    enabled = plan.slots or bin(plan.enable).count("1")
    lines = [f"# back-end scenario {name}, written by dv/backend/make_cases.py"]
    config = dict(plan.config)
    config.update(scenario=name, seed=plan.seed, enable=hex(plan.enable), spacing=BOUNDARY_SPACING, periods=periods,
                  period_cycles=period_cycles(enabled), budget_one=BUDGET_ONE_CYCLES, budget_all=BUDGET_ALL_CYCLES,
                  noise_log2=plan.wide_noise_log2 or NOISE_LOG2, antenna_enable_a=hex(plan.antenna_enable[0]),
                  antenna_enable_b=hex(plan.antenna_enable[1]), power_tolerance=POWER_TOLERANCE)
    for key, value in config.items():
        lines.append(f"config {key} {value}")
    lines.append("config ring_log2 " + " ".join(str(v) for v in plan.ring_log2))
    if plan.cancel is not None:
        cancel = plan.cancel
        lines.append(f"config cancel_enable {cancel['enable']:#06x}")
        lines.append("config cancel_source " + " ".join(str(v) for v in cancel["source"]))
        lines.append(f"config cancel_fast {cancel['fast']}")
        lines.append(f"config cancel_slow {cancel['slow']}")
        lines.append("config phase_increment " + " ".join(f"{fg.nco_increment(f):#010x}" for f in plan.centre_hz))
    for first, last, cycles in plan.stretches:
        lines.append(f"stretch {first} {last} {cycles}")
    bursts = sorted(plan.bursts, key=lambda b: (b["channel"], b["slot"]))
    for index, burst in enumerate(bursts):
        lines.append(
            f"burst {index} {burst['channel']} {burst['kind']} {burst['length']} {burst['frame_type']} "
            f"{burst['sequence']} {burst['centre0']:.6f} {burst['count']} {burst['delay']:.6f} "
            f"{burst['offset_hz']:.3f} {burst['injected']} {burst['group']} {burst['es_n0_db']:.2f} "
            f"{burst['drift']:.1f} {burst['failed']} {burst['status']} {burst['check']}")
        if burst["kind"] == "signal":
            lines.append(f"payload {index} {bytes(burst['payload']).hex()}")
        if burst["delivered"] is not None:
            lines.append(f"delivered {index} {bytes(burst['delivered']).hex()}")
        if burst.get("erasure"):
            on = burst["erasure"]["on"]
            lines.append(f"erasure {index} {on['failed']} {on['corrected']} {on['status']}")
            if on["data"] != bytes(burst["payload"]):
                lines.append(f"erasure_delivered {index} {bytes(on['data']).hex()}")
        if burst["kind"] == "signal" and "wide" in burst:
            lines.append(f"bits {index} {sent_payload_bits(burst)}")
            lines.append(f"role {index} {burst['role']} {burst['level']}")
        enables = [event for event in plan.events if event[1] == burst["channel"] and event[2] == "enable"]
        if burst["kind"] == "signal" and not enables:
            weights = expected_weights(plan, burst)
            if weights is not None:
                lines.append("weights {} {} {} {} {}".format(index, *weights))
        if burst["kind"] == "signal":
            powers = ["-" if p is None or "wide" in burst else str(p)
                      for p in (expected_power(plan, burst, a) for a in range(2))]
            lines.append(f"power {index} {powers[0]} {powers[1]}")
    for first, last in plan.holds:
        lines.append(f"hold {first} {last}")
    for period, channel, enable_a, enable_b in sorted(plan.antenna_events):
        lines.append(f"antenna {period} {channel} {enable_a} {enable_b}")
    for period, channel, kind, *values in sorted(plan.events):
        lines.append(f"event {period} {channel} {kind} " + " ".join(str(v) for v in values))
    path.write_text("\n".join(lines) + "\n")


def sent_payload_bits(burst):
    """The frame's bits after its header as sent, read back from its symbols, for the symbol count of
    the frame sync's payload tokens."""
    phases = np.round(np.angle(burst["symbols"]) / (np.pi / 4)).astype(np.int64) % fg.SECTORS
    dphases = (phases[fg.RAMP_SYMBOLS:] - phases[fg.RAMP_SYMBOLS - 1:-1]) % fg.SECTORS
    bits = fg.dphases_to_bits(dphases[len(fg.SYNC_WORD):])
    payload = bits[fg.HEADER_BITS:fg.HEADER_BITS + 8 * fg.coded_length(burst["length"])]
    return "".join(str(int(b)) for b in payload)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("scenario", choices=sorted(SCENARIO_BUILDERS))
    parser.add_argument("--out", type=pathlib.Path, required=True, help="output folder")
    parser.add_argument("--part", type=int, help="part of a scenario that runs on several seeds")
    parser.add_argument("--without-sources", action="store_true",
                        help="leave out the canceller sources' frames, keeping every other sample")
    parser.add_argument("--erasure", metavar="THRESHOLD,MAX",
                        help="run the scenario with erasure decoding enabled at this ERASURE_CTRL setting")
    args = parser.parse_args()

    fields = read_scenarios()[args.scenario]
    seed, parts = scenario_seed(args.scenario, fields, args.part)
    plan = Plan(seed)
    if args.erasure:
        enable_erasure(plan, *parse_list(args.erasure))
    SCENARIO_BUILDERS[args.scenario](fields, plan)
    if args.without_sources:
        drop_sources(plan)
    if int(fields.get("antennas", 1)) == 2:
        equal_branches(plan)
    if parts is not None:
        plan.config.update(part=args.part, parts=parts)
    stretch_frame_ends(fields, plan)
    samples = plan.render()
    args.out.mkdir(parents=True, exist_ok=True)
    write_stimulus(args.out / "stim.bin", samples, plan)
    write_truth(args.out / "truth.txt", args.scenario, plan, samples.shape[0])
    signal = sum(1 for b in plan.bursts if b["kind"] == "signal")
    noise = len(plan.bursts) - signal
    enabled = [channel for channel in range(NUM_CHANNELS) if plan.enable >> channel & 1]
    exponents = [np.bincount(samples[:, enabled, 3 * a + 2].reshape(-1), minlength=8).tolist()
                 for a in range(NUM_ANTENNAS)]
    print(f"{args.scenario}: {samples.shape[0]} periods, {signal} frames, {noise} noise bursts, "
          f"exponent use A {exponents[0]}, B {exponents[1]}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
