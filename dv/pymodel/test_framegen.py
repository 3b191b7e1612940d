#!/usr/bin/env python3
"""Self-test of the frame generator."""

import math
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

import framegen as fg  # noqa: E402
import lrx_tables  # noqa: E402

SEED = 7321
failures = []


def check(condition, message):
    if not condition:
        failures.append(message)
        print(f"  not met: {message}")


# GF(2^8) with 0x11D, written here so the parity check does not lean on reedsolo
def gf_tables():
    exp = [0] * 512
    log = [0] * 256
    value = 1
    for i in range(255):
        exp[i] = value
        log[value] = i
        value <<= 1
        if value & 0x100:
            value ^= 0x11D
    for i in range(255, 512):
        exp[i] = exp[i - 255]
    return exp, log


GF_EXP, GF_LOG = gf_tables()


def gf_mul(a, b):
    if a == 0 or b == 0:
        return 0
    return GF_EXP[GF_LOG[a] + GF_LOG[b]]


def syndromes(codeword):
    """c(alpha^i) for i = 0..5, first byte the highest power."""
    result = []
    for i in range(fg.RS_PARITY):
        root = GF_EXP[i]
        acc = 0
        for byte in codeword:
            acc = gf_mul(acc, root) ^ byte
        result.append(acc)
    return result


def test_crc():
    print("CRC")
    check(fg.crc16(b"123456789") == 0x29B1, "CRC-16 of '123456789' is 0x29B1")
    check(fg.crc16(b"") == 0xFFFF, "CRC of nothing is the initial value")
    rng = np.random.default_rng(SEED)
    for _ in range(200):
        length = int(rng.integers(1, 2001))
        frame_type = int(rng.integers(0, 16))
        sequence = int(rng.integers(0, 256))
        bits = fg.header_bits(length, frame_type, sequence)
        parsed = fg.parse_header(bits)
        check(parsed == (length, frame_type, sequence, True), "header parses back with a good CRC")
        flip = bits.copy()
        flip[int(rng.integers(0, fg.HEADER_BITS))] ^= 1
        check(not fg.parse_header(flip)[3], "one flipped header bit fails the CRC")


def test_scrambler():
    print("scrambler")
    period = 2 ** 15 - 1
    sequence = fg.scrambler_sequence(fg.scrambler_seed(0, 0), 2 * period + 100)
    check(np.array_equal(sequence[:period + 100], sequence[period:]), "output repeats after 32767 bits")
    for divisor in (7, 31, 151):
        shorter = period // divisor
        check(not np.array_equal(sequence[:shorter], sequence[shorter:2 * shorter]),
              f"output does not repeat after {shorter} bits")
    check(int(sequence[:period].sum()) == 2 ** 14, "one period holds 16384 ones")
    seeds = {fg.scrambler_seed(t, s) for t in range(16) for s in range(256)}
    check(len(seeds) == 4096 and min(seeds) > 0 and max(seeds) < 2 ** 15,
          "seeds are distinct, 15 bits and never zero")
    bits = np.random.default_rng(SEED).integers(0, 2, 1000)
    check(np.array_equal(fg.scramble(fg.scramble(bits, 0x1234), 0x1234), bits),
          "scrambling twice restores the bits")


def expected_symbols(length):
    coded = length + 6 * math.ceil(length / 249)
    return 4 + 16 + math.ceil((40 + 8 * coded) / 3)


def test_round_trip():
    print("bits to symbols to bits")
    rng = np.random.default_rng(SEED)
    for length in (1, 2, 248, 249, 250, 498, 1000, 2000):
        frame = fg.Frame(length, int(rng.integers(0, 16)), int(rng.integers(0, 256)),
                         payload_seed=int(rng.integers(0, 2 ** 31)),
                         first_phase=int(rng.integers(0, 8)))
        check(frame.phases.size == expected_symbols(length), f"symbol count of a {length}-byte frame")
        rotation = np.exp(1j * rng.uniform(0, 2 * np.pi))
        received = fg.differential_decode(frame.symbols() * rotation)
        check(np.all(received[:fg.RAMP_SYMBOLS - 1] == 0), "ramp differentials are zero")
        sync_end = fg.RAMP_SYMBOLS - 1 + len(fg.SYNC_WORD)
        check(np.array_equal(received[fg.RAMP_SYMBOLS - 1:sync_end], fg.SYNC_WORD),
              "sync word follows the ramp")
        bits = fg.dphases_to_bits(received[sync_end:])
        check(np.array_equal(bits, frame.bits), f"bits of a {length}-byte frame come back")
        decoded = fg.decode_bits(bits)
        check(decoded[:4] == (length, frame.frame_type, frame.sequence, True), "header comes back")
        check(decoded[4] == frame.payload and not any(decoded[6]), "payload comes back")
    check(fg.frame_symbol_count(1) == 52 and fg.frame_symbol_count(2000) == 5511,
          "worked examples of the symbol count")


def test_worked_example():
    print("worked example of the frame format")
    frame = fg.Frame(1, 2, 0x35, payload=b"\xa5")
    check(fg.crc16(bytes([0x00, 0x12, 0x35])) == 0xCF7B, "example header CRC")
    check(frame.seed == 0x4235, "example seed")
    check("".join(map(str, fg.scrambler_sequence(0x4235, 16))) == "1000110010111101",
          "example scrambling bits")
    check(frame.coded.hex() == "a586a5c219bde0", "example codeword")
    check(fg.bits_to_bytes(frame.bits[40:]).hex() == "293b8e4ce09bf6", "example scrambled bytes")
    expected = "0 0 0 1 1 0 4 6 4 2 4 5 6 7 6 1 1 4 5 0 5 1 1 7 5 0 1 1 6 5 4 4"
    check(" ".join(map(str, frame.dphases[16:])) == expected, "example differential phases")


def test_shaped_round_trip():
    print("shaped burst through the matched filter")
    rng = np.random.default_rng(SEED)
    matched = np.array(lrx_tables.MF_COEF, dtype=float)
    matched /= np.sqrt(np.sum(matched ** 2))
    for delay, offset in ((0.0, 0.0), (0.37, 300.0), (0.81, -500.0)):
        frame = fg.Frame(300, 5, 77, payload_seed=int(rng.integers(0, 2 ** 31)))
        signal = fg.burst(frame, delay=delay, offset_hz=offset)
        filtered = np.convolve(signal, matched)
        centre = (fg.RRC_SPAN / 2 + delay) * fg.BACKEND_SPS + (matched.size - 1) / 2
        positions = centre + fg.BACKEND_SPS * np.arange(frame.phases.size)
        # linear interpolation is enough between 4 samples a symbol at these offsets
        base = np.floor(positions).astype(int)
        fraction = positions - base
        samples = filtered[base] * (1 - fraction) + filtered[base + 1] * fraction
        received = fg.differential_decode(samples)
        sync_end = fg.RAMP_SYMBOLS - 1 + len(fg.SYNC_WORD)
        check(np.array_equal(received[sync_end:], frame.dphases[len(fg.SYNC_WORD):]),
              f"hard decisions at delay {delay} and offset {offset} Hz")
        decoded = fg.decode_bits(fg.dphases_to_bits(received[sync_end:]))
        check(decoded[4] == frame.payload, "payload after shaping")


def test_noise_level():
    print("noise level")
    rng = np.random.default_rng(SEED)
    silence = np.zeros(200000, dtype=complex)
    noise = fg.add_noise(silence, 10.0, fg.BACKEND_SPS, rng)
    measured = np.mean(np.abs(noise) ** 2)
    check(abs(measured / (fg.BACKEND_SPS / 10.0) - 1) < 0.02, "noise variance is sps / (Es/N0)")
    frame = fg.Frame(600, 1, 2, payload_seed=3)
    shaped = fg.shape(frame.symbols())
    body = shaped[int(12 * fg.BACKEND_SPS):-int(12 * fg.BACKEND_SPS)]
    check(abs(np.mean(np.abs(body) ** 2) - 1) < 0.03, "unit symbols give unit sample power")


def test_reed_solomon():
    print("Reed-Solomon")
    rng = np.random.default_rng(SEED)
    for length in (1, 6, 249, 250, 1000, 2000):
        payload = bytes(rng.integers(0, 256, length, dtype=np.uint8))
        coded = fg.rs_encode_payload(payload)
        check(len(coded) == fg.coded_length(length), f"coded size of {length} bytes")
        start = 0
        data = bytearray()
        for k in fg.codeword_lengths(length):
            word = coded[start:start + k + 6]
            data += word[:k]
            check(syndromes(word) == [0] * 6, "every codeword has roots alpha^0..alpha^5")
            start += k + 6
        check(bytes(data) == payload, "codewords are systematic, data first")

        for errors in range(0, 4):
            damaged = bytearray(coded)
            start = 0
            for k in fg.codeword_lengths(length):
                n = k + 6
                for position in rng.choice(n, size=min(errors, n), replace=False):
                    damaged[start + position] ^= int(rng.integers(1, 256))
                start += n
            decoded, corrected, failed = fg.rs_decode_payload(damaged, length)
            check(decoded == payload and not any(failed),
                  f"{errors} byte errors a codeword corrected, {length} bytes")
            check(all(c == min(errors, k + 6) for c, k in zip(corrected, fg.codeword_lengths(length))),
                  "corrected count matches the errors")


def test_tuner_quadrants():
    print("tuner quadrant rule")
    table = lrx_tables.TUNER_SINE
    phase = np.arange(4096)
    quadrant = phase >> 10
    index = phase & 1023
    direct = np.array([table[i] for i in index])
    mirror = np.array([table[1023 - i] for i in index])
    sine = np.select([quadrant == 0, quadrant == 1, quadrant == 2, quadrant == 3],
                     [direct, mirror, -direct, -mirror])
    cosine = np.select([quadrant == 0, quadrant == 1, quadrant == 2, quadrant == 3],
                       [mirror, -direct, -mirror, direct])
    angle = 2 * np.pi * (phase + 0.5) / 4096
    check(np.array_equal(sine, np.round(32767 * np.sin(angle))), "sine of every phase exact")
    check(np.array_equal(cosine, np.round(32767 * np.cos(angle))), "cosine of every phase exact")


def test_sync_word():
    print("sync word")
    word = np.array(lrx_tables.SYNC_WORD)
    check(word.size == 16 and np.all((0 <= word) & (word < 8)), "16 phases in 0..7")
    c = np.exp(1j * np.pi * word / 4)
    sidelobes = [abs(np.sum(c[m:] * np.conj(c[:16 - m]))) for m in range(1, 16)]
    print("  shift " + " ".join(f"{m:5d}" for m in range(1, 16)))
    print("  |R|   " + " ".join(f"{s:5.2f}" for s in sidelobes))
    check(max(sidelobes) <= 2 + 1e-9, "peak aperiodic sidelobe at most 2")
    gray = [s ^ (s >> 1) for s in range(8)]
    check(list(lrx_tables.SECTOR_TO_GRAY) == gray, "sector to Gray table")
    check(all(lrx_tables.GRAY_TO_SECTOR[gray[s]] == s for s in range(8)), "Gray to sector table")


def test_adc_rate():
    print("25.2 MS/s path")
    rng = np.random.default_rng(SEED)
    frame = fg.Frame(4, 0, 9, payload_seed=11)
    baseband = fg.burst(frame, delay=0.25)
    centre = fg.channel_centre(-37)
    phase = rng.uniform(0, 2 * np.pi)
    adc = fg.to_adc_rate(baseband, centre, phase=phase)
    factor = int(fg.ADC_RATE / fg.BACKEND_RATE)
    check(adc.size == baseband.size * factor, "600 ADC samples per baseband sample")

    back = fg.frequency_shift(adc, -centre, fg.ADC_RATE, -phase)[::factor]
    error = np.sum(np.abs(back - baseband) ** 2) / np.sum(np.abs(baseband) ** 2)
    check(10 * np.log10(error) < -50, "ADC-rate signal returns the baseband at the original instants")

    spectrum = np.abs(np.fft.fft(adc * np.hanning(adc.size))) ** 2
    freq = np.fft.fftfreq(adc.size, 1 / fg.ADC_RATE)
    distance = np.abs(freq - centre)
    inside = spectrum[distance <= 8400].sum()
    outside = spectrum[distance >= 16600].sum()
    check(10 * np.log10(outside / inside) < -60, "power outside the channel below -60 dB")
    noisy = fg.adc_burst(frame, centre, delay=0.25, es_n0_db=20.0, rng=rng, lead_symbols=8)
    check(noisy.size == (baseband.size + 8 * fg.BACKEND_SPS) * factor, "burst with lead-in at 25.2 MS/s")
    words = fg.quantize_adc(adc, np.max(np.abs(adc)) * 1.05)
    check(words.min() >= -32768 and words.max() <= 32767, "ADC words fit 16 bits")


def test_two_antennas():
    print("two-antenna channel")
    frame = fg.Frame(40, 3, 21, payload_seed=8)
    options = dict(delay=0.4, offset_hz=-500.0, es_n0_db=12.0, lead_symbols=10, tail_symbols=5)

    # one antenna with no gain is the single-antenna burst, noise included
    single = fg.burst(frame, carrier_phase=1.3, rng=np.random.default_rng(SEED), **options)
    rows, gains = fg.diversity_burst(frame, [fg.Branch(carrier_phase=1.3)], rng=np.random.default_rng(SEED),
                                     **options)
    check(rows.shape == (1, single.size) and np.array_equal(rows[0], single) and gains[0] == 1,
          "one branch at 0 dB is the single-antenna burst")
    rows, _ = fg.diversity_burst(frame, [fg.Branch(carrier_phase=1.3), fg.Branch(carrier_phase=0.2)],
                                 rng=np.random.default_rng(SEED), **options)
    check(np.array_equal(rows[0], single), "antenna A is the same whatever antenna B gets")

    # levels and phases without noise
    clean = dict(options, es_n0_db=None)
    branches = [fg.Branch(0.0, None, 0.5), fg.Branch(-6.0, None, 2.0), fg.Branch(None, None, 0.0)]
    rows, gains = fg.diversity_burst(frame, branches, **clean)
    expected = rows[0] * 10 ** (-6 / 20) * np.exp(1.5j)
    check(np.allclose(rows[1], expected, rtol=0, atol=1e-12), "antenna B 6 dB down with its own carrier phase")
    check(not rows[2].any() and gains[2] == 0, "no signal and no noise gives exact zeros")

    # noise levels and independence
    silence = fg.Frame(2000, 0, 0, payload_seed=1)
    rng = np.random.default_rng(SEED + 1)
    rows, _ = fg.diversity_burst(silence, [fg.Branch(None, 0.0), fg.Branch(None, 20.0)], es_n0_db=10.0, rng=rng)
    power = np.mean(np.abs(rows) ** 2, axis=1)
    check(abs(power[0] / (fg.BACKEND_SPS / 10.0) - 1) < 0.02, "noise-only antenna at the burst's Es/N0")
    check(abs(power[1] / power[0] / 100 - 1) < 0.03, "antenna B noise 20 dB above antenna A")
    correlation = abs(np.vdot(rows[0], rows[1])) / np.sqrt(np.prod(np.sum(np.abs(rows) ** 2, axis=1)))
    check(correlation < 0.01, f"independent noise on the antennas (correlation {correlation:.4f})")

    # one Rayleigh gain per antenna and burst
    short = fg.Frame(1, 0, 0, payload_seed=2)
    for index in range(20):
        rows, gains = fg.diversity_burst(short, [fg.Branch(), fg.Branch()], es_n0_db=None,
                                         rng=np.random.default_rng([SEED, index]), fading=True)
        check(np.allclose(rows, np.outer(gains, fg.burst(short)), rtol=0, atol=1e-12) and gains[0] != gains[1],
              "a fade is one complex gain per antenna for the whole burst")
    rng = np.random.default_rng(SEED + 2)
    power = np.abs(np.array([[fg.rayleigh_gain(rng) for _ in range(2)] for _ in range(20000)])) ** 2
    check(np.all(np.abs(power.mean(axis=0) - 1) < 0.03), f"fades of unit mean power ({power.mean(axis=0)})")
    deep = np.mean(power < 0.1, axis=0)
    check(np.all(np.abs(deep - (1 - np.exp(-0.1))) < 0.01), f"fade power exponential ({deep} below 0.1)")
    both = np.mean(np.all(power < 0.1, axis=1))
    check(both < 0.015, f"fades independent between the antennas ({both:.4f} of bursts deep on both)")

    rows, _ = fg.adc_diversity_burst(short, [fg.Branch(), fg.Branch(-3.0, None, 1.0)], fg.channel_centre(5),
                                     delay=0.2)
    check(rows.shape == (2, fg.burst(short, delay=0.2).size * int(fg.ADC_RATE / fg.BACKEND_RATE)),
          "both antennas at 25.2 MS/s")


# Figure of the canceller float study, to 0.01 dB
SOURCE_EMISSION_DBC = -52.38


def test_adjacent_source():
    print("adjacent-channel source")
    # the source pulse is the RRC cut at +-SOURCE_SPAN/2 symbols with no window
    t = np.linspace(-4.0, 4.0, 801)
    pulse = fg.source_pulse(t)
    inside = np.abs(t) <= fg.SOURCE_SPAN / 2
    check(np.array_equal(pulse[inside], fg.rrc_pulse(t[inside])) and not pulse[~inside].any(),
          "the source pulse is the RRC inside its span and zero outside")
    one = np.zeros(9, dtype=complex)
    one[4] = 1
    delay = 0.37
    shaped = fg.shape_fast(one, fg.WIDE_SPS, delay, fg.SOURCE_SPAN, window=False)
    times = np.arange(shaped.size) / fg.WIDE_SPS - (4 + fg.SOURCE_SPAN / 2 + delay)
    check(np.allclose(shaped, fg.source_pulse(times), rtol=0, atol=1e-12),
          "one symbol shaped without the window is the cut RRC at the exact sample instants")
    edge = np.abs(np.abs(times) - fg.SOURCE_SPAN / 2) < 1.5 / fg.WIDE_SPS
    check(np.max(np.abs(shaped[edge])) > 0.01, "the cut is a step, not a taper")

    # the polyphase shaping is the shaping of `shape`
    rng = np.random.default_rng(SEED + 3)
    symbols = np.exp(1j * np.pi / 4 * rng.integers(0, 8, 60))
    check(np.allclose(fg.shape_fast(symbols, 4, 0.3), fg.shape(symbols, 4, 0.3), rtol=0, atol=1e-12),
          "shape_fast with the window equals shape")

    # a pulse's peak moves by the stated delay through the CIC and the channel filter
    wide = np.zeros(40000, dtype=complex)
    wide[20000] = 1
    wide = np.convolve(wide, fg.pulse_taps(fg.WIDE_SPS, 0.0, 16)[0], mode="same")
    out = fg.to_boundary(wide)
    peak = np.argmax(np.abs(out))
    expected = (20000 + fg.BOUNDARY_DELAY_WIDE) / (fg.CF_DECIM * fg.CIC_BOX)
    check(abs(peak - expected) <= 0.5, f"boundary peak at period {peak}, expected {expected:.2f}")

    # the emission figure is reproducible and the same on both sides
    first = fg.adjacent_emission_dbc()
    check(first == fg.adjacent_emission_dbc(), "the emission figure is reproducible")
    check(abs(first - SOURCE_EMISSION_DBC) < 0.01, f"emission {first:.3f} dBc, the study's {SOURCE_EMISSION_DBC}")
    check(abs(fg.adjacent_emission_dbc(side=-1) - first) < 0.1, "the emission below equals the one above")
    check(fg.adjacent_emission_dbc(span=16) < first - 10, "a longer pulse emits far less")

    # the block normalization of the front end
    rng = np.random.default_rng(SEED + 4)
    values = (rng.normal(size=256) + 1j * rng.normal(size=256)) * np.repeat(10.0 ** rng.uniform(1, 5, 16), 16)
    mi, mq, e = fg.block_normalize(values)
    check(np.all((-2048 <= mi) & (mi <= 2047) & (-2048 <= mq) & (mq <= 2047)), "12-bit mantissas")
    check(np.all(e.reshape(-1, 16) == e.reshape(-1, 16)[:, :1]) and e.max() <= 7, "one exponent per block")
    error = np.abs(fg.denormalize(mi, mq, e) - np.round(values.real) - 1j * np.round(values.imag))
    check(np.all(error <= np.sqrt(2) * 2.0 ** (e - 1) + 1e-9), "mantissa times 2**exponent within half a step")
    smallest = e.reshape(-1, 16)[:, 0] == 0
    peak = np.maximum(np.abs(mi), np.abs(mq)).reshape(-1, 16).max(axis=1)
    check(np.all(smallest | (peak >= 512)), "the smallest exponent that fits")

    # the streams: the leakage is the source through the other channel's filter
    frame = fg.Frame(60, 0, 1, payload_seed=3)
    source = fg.Placed(frame, 20.5, 0.0, (0.3,), 40.0)
    streams = fg.adjacent_streams(1024, None, source, 1, 20.0, 100.0, np.random.default_rng(SEED), 1,
                                  source_noise=False)
    ratio = 10 * np.log10(np.mean(np.abs(streams["leakage"][0, 200:800]) ** 2)
                          / np.mean(np.abs(streams["source"][0, 200:800]) ** 2))
    check(abs(ratio - first) < 3, f"the leakage of a burst lies near the emission figure ({ratio:.1f} dBc)")
    check(np.array_equal(streams["victim"], streams["signal"] + streams["leakage"] + streams["noise"]),
          "the victim's boundary is its burst, the leakage and the noise")
    check(abs(streams["shift_hz"] - 25000) < 0.01, "the source 25 kHz above the victim")


def main():
    tests = (test_crc, test_scrambler, test_round_trip, test_worked_example,
             test_shaped_round_trip, test_noise_level, test_reed_solomon,
             test_tuner_quadrants, test_sync_word, test_adc_rate, test_two_antennas, test_adjacent_source)
    for test in tests:
        test()
    if failures:
        print(f"FAIL: {len(failures)} checks not met, first: {failures[0]}")
        return 1
    print("PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
