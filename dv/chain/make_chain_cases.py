#!/usr/bin/env python3
"""Boundary stimulus and plans of the symbol-path chain tests."""

import argparse
import pathlib
import struct
import sys

import numpy as np

ROOT = pathlib.Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv" / "pymodel"))

import framegen as fg  # noqa: E402
import lrx_tables  # noqa: E402

NUM_CHANNELS = 16
SPS = fg.BACKEND_SPS
SAMPLE_RATE = fg.BACKEND_RATE
SHAPE_LEAD = fg.RRC_SPAN // 2
MF_DELAY = 16
BLOCK = 16
MANT_MAX = 2047
MAX_EXPONENT = 7
STIM_MAGIC = b"LRXC"
NUM_ANTENNAS = 2
SAMPLE_WORDS = 3 * NUM_ANTENNAS

# The noise sits at 2**20 in matched-filter output units, and the squelch
# levels are raised by 0x800 over their defaults to match (a default noise
# floor would be at 2**12).
NOISE_LOG2 = 20.0
MF_POWER_GAIN = float(np.sum((np.array(lrx_tables.MF_COEF, dtype=float) / 2 ** 14) ** 2))
NOISE_VARIANCE = 2 ** NOISE_LOG2 / MF_POWER_GAIN
LEVEL_OFFSET = 0x800

# The first frames start after the burst detector's warm-up and its noise floor seed
FIRST_SLOT = 48

DEFAULTS = {
    "ramp_delta": 0x4C0,
    "squelch_open": 0x1000 + LEVEL_OFFSET,
    "squelch_close": 0xE00 + LEVEL_OFFSET,
    "squelch_hang": 16,
    "bridge_time": 256,
    "noise_shift": 8,
    # a stall starts in a cycle with this probability in units of 1e-4, 1 to stall_max cycles long
    "stall_rate": 0,
    "stall_max": 0,
    "latency": 0,
    "antenna_enable_a": 0xFFFF,
    "antenna_enable_b": 0,
}


def amplitude(es_n0_db):
    return np.sqrt(NOISE_VARIANCE * 10 ** (es_n0_db / 10) / SPS)


def mask(channels):
    value = 0
    for channel in channels:
        value |= 1 << channel
    return value


class Plan:
    """Bursts, fades and test-driven events on the period time line of every channel."""

    def __init__(self, seed, channels):
        self.seed = seed
        self.rng = np.random.default_rng(seed)
        self.enable = mask(channels)
        self.config = dict(DEFAULTS)
        self.bursts = []
        self.fades = []
        self.events = []
        self.expects = []
        self.tail = 120
        # per-antenna noise of each channel in dB below the reference noise, None for none
        self.noise_db = [[0.0, None] for _ in range(NUM_CHANNELS)]
        self.antenna_rng = np.random.default_rng([seed, 0xB])

    def add_frame(self, channel, slot, length, es_n0_db, delay=None, offset_hz=0.0, check_from=6,
                  check_until=None):
        """A frame whose symbol 0 is centred on matched-filter period 4 * (slot + delay) + 16."""
        rng = self.rng
        if delay is None:
            delay = float(rng.uniform(0.0, 1.0))
        if slot < SHAPE_LEAD:
            raise ValueError("a burst needs eight symbol slots before it")
        frame = fg.Frame(length, int(rng.integers(0, 16)), int(rng.integers(0, 256)),
                         payload_seed=int(rng.integers(0, 2 ** 31)), first_phase=int(rng.integers(0, 8)))
        burst = {
            "id": len(self.bursts), "channel": channel, "slot": slot, "delay": delay,
            "symbols": frame.symbols(), "phases": frame.phases, "count": frame.phases.size,
            "offset_hz": float(offset_hz), "carrier": float(rng.uniform(0, 2 * np.pi)),
            "es_n0_db": es_n0_db, "scale": amplitude(es_n0_db),
            "centre0": SPS * (slot + delay) + MF_DELAY,
            "check_from": check_from,
            "check_until": frame.phases.size if check_until is None else check_until,
            "gain_b_db": None, "carrier_b": 0.0,
        }
        self.bursts.append(burst)
        return burst

    def add_antenna_b(self, burst, gain_db=0.0):
        """The burst also reaches antenna B, gain_db against A, with its own carrier phase."""
        burst["gain_b_db"] = gain_db
        burst["carrier_b"] = float(self.antenna_rng.uniform(0, 2 * np.pi))

    def antenna_changes(self, channel):
        """(period, A enable, B enable) of every antenna event of the channel, in order."""
        changes = []
        for period, event_channel, text in sorted(self.events, key=lambda e: e[0]):
            kind, *value = text.split()
            if kind == "antenna" and event_channel == channel:
                changes.append((period, int(value[0]) & 1, int(value[0]) >> 1 & 1))
        return changes

    def centre(self, burst, k):
        """Matched-filter period of symbol k's centre, rounded down."""
        return int(np.floor(burst["centre0"] + SPS * k))

    def end_period(self, burst):
        return self.centre(burst, burst["count"] - 1) + 1

    def add_fade(self, channel, start, length):
        """No signal on the channel's input periods [start, start + length), noise only."""
        self.fades.append((channel, start, length))

    def event(self, period, channel, text):
        if not self.enable >> channel & 1:
            raise ValueError("events go on samples of enabled channels")
        self.events.append((period, channel, text))

    def expect(self, channel, low, high, count, label):
        """The number of burst starts on the channel with a period in [low, high]."""
        self.expects.append((channel, low, high, count, label))

    def periods(self):
        end = max(self.end_period(b) for b in self.bursts) + SPS * self.tail
        end = max([end] + [p + 200 for p, _, _ in self.events])
        return end + (-end) % BLOCK

    def render(self):
        periods = self.periods()
        signal = np.zeros((NUM_ANTENNAS, NUM_CHANNELS, periods), dtype=complex)
        for burst in self.bursts:
            shaped = fg.shape(burst["symbols"], SPS, burst["delay"])
            start = SPS * (burst["slot"] - SHAPE_LEAD)
            stop = min(start + shaped.size, periods)
            baseband = fg.frequency_shift(shaped, burst["offset_hz"], SAMPLE_RATE, burst["carrier"])
            signal[0, burst["channel"], start:stop] += burst["scale"] * baseband[:stop - start]
            if burst["gain_b_db"] is not None:
                baseband = fg.frequency_shift(shaped, burst["offset_hz"], SAMPLE_RATE, burst["carrier_b"])
                scale = burst["scale"] * 10 ** (burst["gain_b_db"] / 20)
                signal[1, burst["channel"], start:stop] += scale * baseband[:stop - start]
        # the fade windows are in matched-filter periods, the input is 16 periods ahead
        for channel, start, length in self.fades:
            signal[:, channel, max(0, start - MF_DELAY):start - MF_DELAY + length] = 0
        # antenna A's noise comes from the plan's own generator, as it did with one antenna
        noise_rng = np.random.default_rng(self.rng.integers(0, 2 ** 63))
        sigma = np.sqrt(NOISE_VARIANCE / 2)
        shape = signal.shape[1:]
        noise = [noise_rng.normal(size=shape) + 1j * noise_rng.normal(size=shape),
                 self.antenna_rng.normal(size=shape) + 1j * self.antenna_rng.normal(size=shape)]
        streams = signal.copy()
        for channel in range(NUM_CHANNELS):
            for antenna in range(NUM_ANTENNAS):
                level = self.noise_db[channel][antenna]
                if level is not None:
                    streams[antenna, channel] += sigma * 10 ** (-level / 20) * noise[antenna][channel]
        # the front end forces a disabled antenna's lane to zero
        for channel in range(NUM_CHANNELS):
            for antenna in range(NUM_ANTENNAS):
                enabled = self.config[("antenna_enable_a", "antenna_enable_b")[antenna]] >> channel & 1
                edge = 0
                for period, *value in self.antenna_changes(channel) + [(periods, None, None)]:
                    if not enabled:
                        streams[antenna, channel, edge:period] = 0
                    edge, enabled = period, value[antenna]
        samples = np.zeros((periods, NUM_CHANNELS, SAMPLE_WORDS), dtype=np.int16)
        for channel in range(NUM_CHANNELS):
            if self.enable >> channel & 1:
                for antenna in range(NUM_ANTENNAS):
                    mant_i, mant_q, exponent = normalize(streams[antenna, channel])
                    samples[:, channel, 3 * antenna] = mant_i
                    samples[:, channel, 3 * antenna + 1] = mant_q
                    samples[:, channel, 3 * antenna + 2] = exponent
        return samples


def normalize(values):
    """Block floating point of 16 periods, the smallest exponent that fits 12-bit mantissas."""
    limit = MANT_MAX * 2 ** MAX_EXPONENT
    values_i = np.clip(np.round(values.real), -limit, limit).astype(np.int64).reshape(-1, BLOCK)
    values_q = np.clip(np.round(values.imag), -limit, limit).astype(np.int64).reshape(-1, BLOCK)
    exponent = np.zeros(values_i.shape[0], dtype=np.int64)
    for index in range(values_i.shape[0]):
        for e in range(MAX_EXPONENT + 1):
            half = (1 << e) >> 1
            mant = np.concatenate([(values_i[index] + half) >> e, (values_q[index] + half) >> e])
            if mant.max() <= MANT_MAX and mant.min() >= -MANT_MAX - 1:
                exponent[index] = e
                break
        else:
            raise ValueError("block does not fit")
    shift = exponent[:, None]
    half = (1 << shift) >> 1
    mant_i = (values_i + half) >> shift
    mant_q = (values_q + half) >> shift
    return mant_i.reshape(-1), mant_q.reshape(-1), np.repeat(exponent, BLOCK)


# Cases

def case_clean(plan):
    """Three frames on each of eight channels, offsets 0 and +-500 Hz, staggered starts."""
    plan.config.update(stall_rate=60, stall_max=24, min_replaying=1)
    rng = plan.rng
    offsets = [0.0, 500.0, -500.0]
    first = FIRST_SLOT
    for index, channel in enumerate(channels_of(plan)):
        slot = first + 23 * index + int(rng.integers(0, 12))
        for frame in range(3):
            length = int(rng.integers(10, 41))
            burst = plan.add_frame(channel, slot, length, 30.0, offset_hz=offsets[(index + frame) % 3])
            slot += burst["count"] + int(rng.integers(60, 121))


def case_offset(plan):
    """Frames at +-600 and +-650 Hz."""
    plan.config.update(stall_rate=30, stall_max=16)
    rng = plan.rng
    offsets = [600.0, -600.0, 650.0, -650.0]
    first = FIRST_SLOT
    for index, channel in enumerate(channels_of(plan)):
        slot = first + 19 * index + int(rng.integers(0, 12))
        for frame in range(3):
            length = int(rng.integers(20, 61))
            burst = plan.add_frame(channel, slot, length, 30.0, offset_hz=offsets[(index + frame) % 4])
            slot += burst["count"] + int(rng.integers(60, 121))


def frame_life(plan, burst, open_at=40, release=True):
    """Frame open from symbol open_at to the frame's end, then a release, as the frame sync would."""
    channel = burst["channel"]
    plan.event(plan.centre(burst, open_at), channel, "frame_open 1")
    end = plan.end_period(burst) + SPS
    plan.event(end, channel, "frame_open 0")
    if release:
        plan.event(end, channel, "release")


def case_back_to_back(plan):
    """Two frames four symbol slots apart on one channel.

    Channels 1 and 9 release the channel between the frames and the second
    frame is 20 dB weaker at half a symbol of other timing. Channel 4 releases
    too with both frames alike. Channel 12 does not release, so the second
    frame is found from its own ramp only if the squelch closed in the gap.
    """
    plan.config.update(stall_rate=40, stall_max=20)
    rng = plan.rng
    gap = 4
    start = FIRST_SLOT
    for index, channel in enumerate(channels_of(plan)):
        slot = start + 29 * index
        for _ in range(2):
            delay = float(rng.uniform(0.0, 1.0))
            weak = channel in (1, 9)
            first = plan.add_frame(channel, slot, int(rng.integers(12, 31)), 40.0 if weak else 30.0, delay=delay)
            slot += first["count"] + gap
            second = plan.add_frame(channel, slot, int(rng.integers(12, 31)), 20.0 if weak else 30.0,
                                    delay=(delay + 0.5) % 1.0 if weak else delay)
            release = channel != 12
            frame_life(plan, first, release=release)
            frame_life(plan, second, release=release)
            if release:
                plan.expect(channel, plan.centre(first, 0) - 24, plan.centre(first, 0) + 24, 1, "first frame")
                plan.expect(channel, plan.centre(second, 0) - 24, plan.centre(second, 0) + 24, 1,
                            "second frame after the gap")
            slot += second["count"] + 150


def case_reset(plan):
    """A reset in the middle of strong frames, then weak frames at half a symbol of other timing."""
    plan.config.update(stall_rate=20, stall_max=16)
    rng = plan.rng
    strong = []
    first = FIRST_SLOT
    for index, channel in enumerate(channels_of(plan)):
        delay = float(rng.uniform(0.0, 1.0))
        burst = plan.add_frame(channel, first + 9 * index, 120, 45.0, delay=delay, check_until=0)
        strong.append(burst)
    # one reset for the block, with every strong frame at least 150 symbols in and 120 to go
    reset_period = max(plan.centre(b, 150) for b in strong)
    assert all(plan.centre(b, b["count"] - 120) >= reset_period for b in strong)
    plan.event(reset_period, channels_of(plan)[0], "reset 37")
    for burst in strong:
        slot = burst["slot"] + burst["count"] + 260
        weak = plan.add_frame(burst["channel"], slot, 40, 25.0, delay=(burst["delay"] + 0.5) % 1.0)
        plan.expect(burst["channel"], reset_period, plan.centre(weak, 0) - 24, 0, "strong frame after the reset")
        plan.expect(burst["channel"], plan.centre(weak, 0) - 24, plan.centre(weak, 0) + 32, 1, "weak frame")


def case_latency(plan):
    """Sixteen short frames on channel 7, their last symbols at every sixteenth of a symbol."""
    plan.config.update(latency=1)
    slot = FIRST_SLOT
    for position in range(16):
        burst = plan.add_frame(7, slot, 8, 30.0, delay=position / 16.0)
        slot += burst["count"] + 60


def case_fade(plan):
    """Fades shorter and longer than the bridge time while a frame is open.

    Every channel but 13 sees frame A with a 200-sample fade inside its open
    frame, then frame B, whose signal stops for 400 samples before frame C
    starts. Channel 13 gets frame A with the same fade and no frame open, so its
    channel re-arms in the fade and the returning signal starts a burst.
    """
    bridge = plan.config["bridge_time"]
    short_fade = bridge - 56
    long_fade = bridge + 144
    first = FIRST_SLOT
    for index, channel in enumerate(channels_of(plan)):
        slot = first + 17 * index
        frame_a = plan.add_frame(channel, slot, 60, 30.0, delay=float(plan.rng.uniform(0, 1)))
        fade_start = plan.centre(frame_a, 60)
        frame_a["check_until"] = 58
        plan.add_fade(channel, fade_start, short_fade)
        fade_end = fade_start + short_fade
        plan.expect(channel, plan.centre(frame_a, 0) - 24, plan.centre(frame_a, 0) + 24, 1, "frame A")
        if channel == 13:
            plan.expect(channel, fade_end - 8, fade_end + 40, 1, "short fade without a frame open")
            continue
        frame_life(plan, frame_a)
        plan.expect(channel, fade_start, fade_end + 40, 0, "short fade in an open frame")

        slot = frame_a["slot"] + frame_a["count"] + 80
        frame_b = plan.add_frame(channel, slot, 24, 30.0, delay=float(plan.rng.uniform(0, 1)))
        plan.event(plan.centre(frame_b, 40), channel, "frame_open 1")
        slot += frame_b["count"] + long_fade // SPS
        frame_c = plan.add_frame(channel, slot, 24, 30.0, delay=float(plan.rng.uniform(0, 1)))
        plan.expect(channel, plan.centre(frame_b, 0) - 24, plan.centre(frame_b, 0) + 24, 1, "frame B")
        plan.expect(channel, plan.end_period(frame_b) + 8, plan.centre(frame_c, 0) - 24, 0, "long fade")
        plan.expect(channel, plan.centre(frame_c, 0) - 24, plan.centre(frame_c, 0) + 24, 1,
                    "frame C after the long fade")
        # the frame sync aborts the open frame on C's first decision
        plan.event(plan.centre(frame_c, 0) + 120, channel, "frame_open 0")


def case_load(plan):
    """Every channel starts a frame in the same symbol slot, three rounds, with stalls.

    The acquisitions of all sixteen channels fall within a few periods. The
    testbench holds the decision output for replay_stall cycles from the sample
    before the first acquisition of a round, so every replay of the round
    waits at once. With sixteen channels the Design specification, section
    Timing unit, allows 400 * 16 cycles of stall in the 600 * 16 cycles after
    an acquisition.
    """
    plan.config.update(stall_rate=80, stall_max=32, min_replaying=16, replay_stall=4200)
    rng = plan.rng
    slot = FIRST_SLOT
    for _ in range(3):
        longest = 0
        for channel in channels_of(plan):
            burst = plan.add_frame(channel, slot, int(rng.integers(20, 41)), 30.0,
                                   offset_hz=float(rng.choice([0.0, 500.0, -500.0])))
            longest = max(longest, burst["count"])
        slot += longest + 50


def case_warmup(plan):
    """Frames soon after reset under the default settings.

    The first ramp reaches the burst detector after sample 180 of its channel,
    past the warm-up of the Design specification, section Burst detector, so
    every frame must start exactly one burst and the noise between them none.
    """
    rng = plan.rng
    for index, channel in enumerate(channels_of(plan)):
        slot = FIRST_SLOT + 5 * index
        previous = None
        for _ in range(4):
            burst = plan.add_frame(channel, slot, 10, 30.0)
            low = plan.centre(burst, 0) - 24
            plan.expect(channel, low, plan.centre(burst, 0) + 24, 1, "frame")
            plan.expect(channel, 0 if previous is None else plan.end_period(previous) + 8, low - 1, 0, "noise")
            previous = burst
            slot += burst["count"] + int(rng.integers(40, 80))


def case_diversity(plan):
    """Two antennas on five channels, with stalls.

    Channel 0 has equal branches, 3 a B 20 dB noisier than A, 5 a dead B
    (enabled, zero lane), 10 a B 36 dB noisier than A and 14 a B that is
    enabled in the noise before the first frame, disabled inside the second
    frame while it is open, and enabled again just before the third, inside
    its warm-up. The noisiest antenna of a channel sits at the reference
    noise, so the squelch levels suit every channel.
    """
    plan.config.update(stall_rate=40, stall_max=20, antenna_enable_b=mask([0, 3, 5, 10]))
    rng = plan.rng
    levels = {0: ([0.0, 0.0], 0.0), 3: ([20.0, 0.0], 0.0), 5: ([0.0, None], None), 10: ([36.0, 0.0], 0.0),
              14: ([0.0, 0.0], 0.0)}
    for index, channel in enumerate(channels_of(plan)):
        noise, gain = levels[channel]
        plan.noise_db[channel] = noise
        slot = FIRST_SLOT + 40 + 13 * index
        if channel == 14:
            plan.event(SPS * 20, channel, "antenna 3")
        for frame in range(3):
            burst = plan.add_frame(channel, slot, int(rng.integers(20, 41)), 30.0,
                                   offset_hz=float(rng.choice([0.0, 500.0, -500.0])))
            # the burst is 30 dB above antenna A's own noise
            burst["scale"] = amplitude(30.0 - noise[0])
            if gain is not None:
                plan.add_antenna_b(burst, gain)
            frame_life(plan, burst)
            if channel == 14 and frame == 1:
                plan.event(plan.centre(burst, 60), channel, "antenna 1")
            slot += burst["count"] + int(rng.integers(100, 141))
            if channel == 14 and frame == 1:
                plan.event(SPS * (slot - 8) - MF_DELAY, channel, "antenna 3")


def channels_of(plan):
    return [c for c in range(NUM_CHANNELS) if plan.enable >> c & 1]


CASES = {
    "clean": (case_clean, 11, [0, 2, 3, 5, 8, 11, 12, 15]),
    "offset": (case_offset, 12, [1, 3, 4, 6, 9, 10, 13, 14]),
    "back_to_back": (case_back_to_back, 13, [1, 4, 9, 12]),
    "reset": (case_reset, 14, [1, 6, 9, 14]),
    "latency_one": (case_latency, 15, [7]),
    "latency_all": (case_latency, 16, list(range(NUM_CHANNELS))),
    "fade": (case_fade, 17, [2, 5, 10, 13]),
    "load": (case_load, 18, list(range(NUM_CHANNELS))),
    "warmup": (case_warmup, 19, [0, 6, 11]),
    "diversity": (case_diversity, 20, [0, 3, 5, 10, 14]),
}


# Output

def write_stimulus(path, samples, plan):
    enabled = channels_of(plan)
    with open(path, "wb") as handle:
        handle.write(STIM_MAGIC)
        handle.write(struct.pack("<IIII", samples.shape[0], len(enabled), plan.enable, SAMPLE_WORDS))
        handle.write(np.ascontiguousarray(samples[:, enabled, :]).astype("<i2").tobytes())


def write_plan(path, name, plan, periods):
    lines = [f"# chain case {name}, written by dv/chain/make_chain_cases.py"]
    config = dict(plan.config)
    config.update(seed=plan.seed, enable=plan.enable, periods=periods)
    for key, value in config.items():
        lines.append(f"config {key} {value}")
    for burst in plan.bursts:
        lines.append(f"burst {burst['id']} {burst['channel']} {burst['centre0']:.6f} {burst['count']} "
                     f"{burst['es_n0_db']:.1f} {burst['offset_hz']:.1f} {burst['delay']:.6f} "
                     f"{burst['check_from']} {burst['check_until']}")
        lines.append(f"phases {burst['id']} " + "".join(str(int(p)) for p in burst["phases"]))
    for channel, start, length in plan.fades:
        lines.append(f"fade {channel} {start} {length}")
    for period, channel, text in sorted(plan.events, key=lambda e: (e[0], e[1])):
        lines.append(f"event {period} {channel} {text}")
    for channel, low, high, count, label in plan.expects:
        lines.append(f"expect {channel} {low} {high} {count} {label}")
    path.write_text("\n".join(lines) + "\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("case", choices=sorted(CASES))
    parser.add_argument("--out", type=pathlib.Path, required=True, help="output folder")
    args = parser.parse_args()

    builder, seed, channels = CASES[args.case]
    plan = Plan(seed, channels)
    builder(plan)
    samples = plan.render()
    args.out.mkdir(parents=True, exist_ok=True)
    write_stimulus(args.out / "stim.bin", samples, plan)
    write_plan(args.out / "plan.txt", args.case, plan, samples.shape[0])
    exponents = [np.bincount(samples[:, channels, 3 * a + 2].reshape(-1), minlength=8).tolist()
                 for a in range(NUM_ANTENNAS)]
    print(f"{args.case}: {samples.shape[0]} periods, {len(channels)} channels, {len(plan.bursts)} frames, "
          f"exponent use A {exponents[0]}, B {exponents[1]}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
