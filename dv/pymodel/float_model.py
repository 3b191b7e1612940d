"""Floating-point model of the lappet-rx receive chain, without quantization."""

import itertools
from typing import NamedTuple

import numpy as np
from scipy import signal

try:
    from . import lrx_tables
except ImportError:
    import lrx_tables

# Rates and sizes
ADC_RATE = 25.2e6
SYMBOL_RATE = 10500.0
SPS = 4
CIC_DECIM = 150
CIC_STAGES = 5
CF_DECIM = 4
NUM_CHANNELS = 16
ACQUIRE_SAMPLES = 96
PRE_TRIGGER = 16
SEED_START = 64
WARM_UP = 128
CALM_SPELL = 16
RAMP_DELTA = 0x4C0 / 256
WINDOW = 32
SECTORS = 8
SYNC_LEN = 16
RAMP_LEN = 4
HEADER_BITS = 40
LENGTH_MAX = 2000
RS_K = 249
RS_PARITY = 6
HEADER_SYMBOLS = 14
SECTOR = np.pi / 4
FRAME_WEIGHT = 0.0
TRIPLE_PICKS = 4
STRONG_SYNC = 12.0

MF_COEF = np.array(lrx_tables.MF_COEF, dtype=float)
CF_COEF = np.array(lrx_tables.CF_COEF, dtype=float)
SYNC_WORD = np.array(lrx_tables.SYNC_WORD, dtype=np.int64)
SECTOR_TO_GRAY = np.array(lrx_tables.SECTOR_TO_GRAY, dtype=np.int64)
SYNC_PHASORS = np.exp(1j * np.pi * SYNC_WORD / 4)
HEADER_COLUMN = np.array(lrx_tables.HEADER_COLUMN, dtype=np.int64)

# Gains of the bit-true chain, so the two can be compared sample for sample
TUNER_GAIN = 32767.0 / 2 ** 17
CIC_GAIN = float(CIC_DECIM) ** CIC_STAGES / 2 ** 32
CF_SHIFT = 20



# Front end

def tuner(adc, increment):
    """Mix with exp(-j*phi), phi of word n = n * increment / 2**32 turns."""
    n = np.arange(len(adc), dtype=np.uint64)
    phase = (n * np.uint64(increment % 2 ** 32)) % np.uint64(2 ** 32)
    return np.asarray(adc, dtype=complex) * np.exp(-2j * np.pi * phase.astype(float) / 2 ** 32) * TUNER_GAIN


def cic(x):
    """Five-stage CIC by 150 as its equivalent FIR, outputs at words n = 149, 299, ..."""
    box = np.ones(CIC_DECIM)
    taps = box
    for _ in range(CIC_STAGES - 1):
        taps = np.convolve(taps, box)
    full = signal.fftconvolve(x, taps)[:len(x)]
    return full[CIC_DECIM - 1::CIC_DECIM] / 2 ** 32


def channel_filter(x):
    """96-tap FIR at 168 kS/s, outputs at CIC bursts b = 3, 7, ... (period p = b // 4)."""
    full = signal.lfilter(CF_COEF, [1.0], x)
    return full[CF_DECIM - 1::CF_DECIM] / 2 ** CF_SHIFT


def frontend(adc, increment):
    return channel_filter(cic(tuner(adc, increment)))


# Matched filter

def matched_filter(x, gain=1.0):
    """Output n is the filter over inputs n-32 .. n, so the group delay is 16 samples."""
    return signal.lfilter(MF_COEF * gain, [1.0], np.asarray(x, dtype=complex))


# Burst detector

def burst_detect(mf, ramp_delta=RAMP_DELTA, noise_shift=8, squelch_open=None, squelch_close=None,
                 squelch_hang=16, start_index=0, trace=None):
    """Exact log2 powers, the four-sample mean and the noise floor of the burst detector.

    Levels are in log2 units of the sample's power. Returns the indices where the
    ramp condition rises after a calm spell while the channel is armed (the channel
    re-arms when the squelch is closed, as with no frame open and no release). A dict passed as
    `trace` receives the short-term power, the floor before each sample and the
    squelch state.
    """
    power = np.abs(np.asarray(mf)) ** 2
    logp = np.where(power > 0, np.log2(np.maximum(power, 1e-300)), 0.0)
    fires = []
    history = [0.0, 0.0, 0.0]
    noise = 0.0
    squelch = False
    below = 0
    armed = False
    calm = 0
    short, floor, open_ = [], [], []
    for n in range(start_index, len(logp)):
        count = n - start_index
        warm = count >= WARM_UP
        p = logp[n]
        s = (p + sum(history)) / 4
        history = [p, history[0], history[1]]
        short.append(s)
        floor.append(noise)
        above = warm and s > noise + ramp_delta
        low = s <= noise + ramp_delta / 2
        if squelch_open is not None:
            if not squelch and s >= squelch_open:
                squelch, below = True, 0
            elif squelch and s < squelch_close:
                below += 1
                if below >= max(squelch_hang, 1):
                    squelch, below = False, 0
            elif squelch:
                below = 0
        open_.append(squelch)

        # mean of the log powers of samples 65 to 128, then tracking while the squelch is closed
        if SEED_START <= count < WARM_UP:
            noise += p / (WARM_UP - SEED_START)
        elif warm and not squelch:
            shift = noise_shift + (4 if above else 0)
            noise += (s - noise) / 2 ** shift
        fire = armed and above and calm == CALM_SPELL
        if not warm:
            calm = CALM_SPELL
        elif above:
            calm = 0
        elif low:
            calm = min(calm + 1, CALM_SPELL)
        elif calm < CALM_SPELL:
            calm = 0
        armed = False if fire else (armed or (warm and not squelch))
        if fire:
            fires.append(n)
    if trace is not None:
        trace.update(short=np.array(short), floor=np.array(floor), squelch=np.array(open_))
    return fires


# Timing

def om_timing(mf, start):
    """Oerder-Meyr acquisition over samples start+1 .. start+96: timing in symbols, 0 <= t < 1."""
    return sliding_timing(timing_line(mf[:start + ACQUIRE_SAMPLES + 1]), start, start + ACQUIRE_SAMPLES)


def lagrange_weights(mu):
    """Cubic Lagrange weights for x[-1], x[0], x[1], x[2] at 0 <= mu < 1."""
    return np.array([-mu * (mu - 1) * (mu - 2) / 6,
                     (mu + 1) * (mu - 1) * (mu - 2) / 2,
                     -(mu + 1) * mu * (mu - 2) / 2,
                     (mu + 1) * mu * (mu - 1) / 6])


def timing_line(mf):
    """Running sum of the Oerder-Meyr terms, so any window is one difference."""
    index = np.arange(len(mf))
    terms = np.abs(np.asarray(mf)) ** 2 * (-1j) ** (index % 4)
    return np.concatenate([[0], np.cumsum(terms)])


def sliding_timing(line, start, r):
    """Estimate of the window of samples max(start+1, r-127) .. r, in symbols."""
    low = max(start + 1, r - 127)
    return (-np.angle(line[r + 1] - line[low]) / (2 * np.pi)) % 1.0


def track(mf, start, end=None):
    """Symbol positions of a burst that fired on `start`, with samples 0 .. end-1 available.

    Symbol 0 uses the acquisition estimate. Every later symbol starts from its
    nominal base four samples on and, past the acquisition point, moves by the
    change of the sliding estimate of that nominal sample. Returns the bases,
    the fractions (samples) and the timing of every symbol (symbols).
    """
    end = len(mf) if end is None else end
    return track_line(timing_line(mf[:end]), start, end)


def track_line(line, start, end):
    """Tracking of `track` on a running sum of Oerder-Meyr terms over samples 0 .. end-1."""
    acquired = start + ACQUIRE_SAMPLES
    timing = sliding_timing(line, start, acquired)
    centre = 4 * timing
    base = start - PRE_TRIGGER + ((int(np.floor(centre)) - start) % 4)
    mu = centre - np.floor(centre)
    bases, mus, timings = [], [], []
    while base + 2 <= end - 1:
        bases.append(base)
        mus.append(mu)
        timings.append(timing)
        nominal = base + 4
        if nominal <= acquired:
            base = nominal
        elif nominal <= end - 1:
            estimate = sliding_timing(line, start, nominal)
            step = (estimate - timing + 0.5) % 1.0 - 0.5
            position = nominal + mu + 4 * step
            base = int(np.floor(position))
            mu = position - base
            timing = estimate
        else:
            break
    return np.array(bases, dtype=np.int64), np.array(mus), np.array(timings)


def interpolate(mf, bases, mu):
    h = lagrange_weights(mu)
    return sum(h[k] * mf[bases - 1 + k] for k in range(4))


# Detector

def detect(symbols):
    """Differential angle, eighth-power window, unwrapping and sector decision.

    symbols[0] is the burst_start symbol. Returns theta, the frequency used by
    every symbol (radians per symbol), the corrected angle and the sector.
    """
    symbols = np.asarray(symbols, dtype=complex)
    reference = np.concatenate([[1.0 + 0j], symbols[:-1]])
    return detect_products(symbols * np.conj(reference))


def detect_products(products):
    """The rest of `detect` on the differential products, products[0] that of the burst_start symbol."""
    theta = np.angle(products)
    rotor = np.exp(8j * theta)
    rotor[0] = 0
    sums = np.cumsum(rotor)
    sums[WINDOW + 1:] -= sums[1:-WINDOW]
    raw = np.angle(sums) / 8
    step = 2 * np.pi / 8
    frequency = np.zeros(len(theta))
    fprev = 0.0
    for k in range(1, len(theta)):
        frequency[k] = fprev
        d = (raw[k] - fprev + step / 2) % step - step / 2
        fprev = fprev + d
    corrected = np.angle(np.exp(1j * (theta - frequency)))
    sector = np.floor((corrected + np.pi / 8) / (np.pi / 4)).astype(np.int64) % SECTORS
    return theta, frequency, corrected, sector


def sector_bits(sectors):
    gray = SECTOR_TO_GRAY[np.asarray(sectors, dtype=np.int64) % SECTORS]
    return np.stack([(gray >> 2) & 1, (gray >> 1) & 1, gray & 1], axis=1).reshape(-1)


# Frame sync and frame decoding

def sync_correlation(theta):
    """C[n] over the 16 most recent uncorrected differential angles, n = 15 .. len-1."""
    phasors = np.exp(1j * np.asarray(theta))
    return np.correlate(phasors, SYNC_PHASORS, mode="valid")


def sync_strong(correlation):
    """A candidate may pass through a second choice only when |C| reached 12 of 16 terms."""
    return abs(correlation) >= STRONG_SYNC


def wrap(angle):
    return (np.asarray(angle) + np.pi) % (2 * np.pi) - np.pi


def frame_frequency(theta, sync_end, estimate, weight=FRAME_WEIGHT):
    """Frequency of a candidate whose last sync symbol is sync_end, in radians per symbol.

    This is the mean of the sync residuals. A nonzero `weight` moves it by that part
    of the distance towards the eighth-power estimate on the branch nearest the mean,
    which the acquisition study uses to compare the two.
    """
    residual = wrap(np.asarray(theta[sync_end - SYNC_LEN + 1:sync_end + 1]) - SYNC_WORD * SECTOR)
    f_sync = residual.mean()
    e = (f_sync - estimate + SECTOR / 2) % SECTOR - SECTOR / 2
    return f_sync - weight * e


def header_decision(theta, f_frame):
    """Sectors of the header symbols against f_frame, whether each lies in the upper half of its
    sector, and its distance to the nearer sector edge."""
    position = ((np.asarray(theta) - f_frame + SECTOR / 2) % (2 * np.pi)) / SECTOR
    sectors = np.floor(position).astype(np.int64) % SECTORS
    fraction = position - np.floor(position)
    up = fraction >= 0.5
    distance = np.minimum(fraction, 1 - fraction) * SECTOR
    return sectors, up, distance


def symbol_shifts(lock_frequency, frequency):
    """Whole sectors between the frame frequency and each later symbol's estimate."""
    return np.floor((lock_frequency - np.asarray(frequency)) / SECTOR + 0.5).astype(np.int64) % SECTORS


def frame_sectors(sector, frequency, sync_end, f_frame, header):
    """Sectors from the first header symbol on: the checked header, then every later symbol
    moved by its own whole sectors against f_frame, so a branch move of the estimate after
    the lock is undone."""
    later = slice(sync_end + HEADER_SYMBOLS + 1, None)
    payload = (np.asarray(sector[later]) - symbol_shifts(f_frame, frequency[later])) % SECTORS
    return np.concatenate([header, payload])


def crc16(data):
    crc = 0xFFFF
    for byte in bytes(data):
        crc ^= byte << 8
        for _ in range(8):
            crc = ((crc << 1) ^ 0x1021) if crc & 0x8000 else (crc << 1)
            crc &= 0xFFFF
    return crc


def bits_value(bits):
    value = 0
    for bit in bits:
        value = (value << 1) | int(bit)
    return value


def parse_header(bits):
    length = bits_value(bits[0:12])
    frame_type = bits_value(bits[12:16])
    sequence = bits_value(bits[16:24])
    word = (length << 12) | (frame_type << 8) | sequence
    good = bits_value(bits[24:40]) == crc16(word.to_bytes(3, "big")) and 1 <= length <= LENGTH_MAX
    return length, frame_type, sequence, good


def descramble(bits, frame_type, sequence):
    state = 0x4000 | (frame_type << 8) | sequence
    out = np.empty(len(bits), dtype=np.int64)
    for k, bit in enumerate(bits):
        feedback = ((state >> 14) ^ (state >> 13)) & 1
        state = ((state << 1) | feedback) & 0x7FFF
        out[k] = int(bit) ^ feedback
    return out


def codeword_lengths(length):
    full, rest = divmod(length, RS_K)
    return [RS_K] * full + ([rest] if rest else [])


class Payload(NamedTuple):
    """A frame's decoded payload and what each codeword's decode gave."""

    payload: bytes
    corrected: list
    failed: list
    errata: list
    conflict: list
    codewords: list

    @property
    def status(self):
        """Record status bits 3 (a codeword failed), 4 (an errata correction) and 5 (a conflict)."""
        return 8 * any(self.failed) + 16 * any(self.errata) + 32 * any(self.conflict)


def decode_payload(bits, length, frame_type, sequence, reliability=None, erasure=None):
    """Descramble and RS-decode a frame's payload bits.

    `reliability` holds one value per bit (15 for every bit when None), and
    `erasure` the frame's ErasureSettings. Every codeword's word, candidates and
    result are kept in `codewords`.
    """
    erasure = ErasureSettings() if erasure is None else erasure
    coded_bytes = length + RS_PARITY * len(codeword_lengths(length))
    coded = bytes(np.packbits(descramble(bits[:8 * coded_bytes], frame_type, sequence).astype(np.uint8)))
    if reliability is None:
        reliability = np.full(8 * coded_bytes, RELIABILITY_MAX, dtype=np.int64)
    byte_reliability = np.asarray(reliability[:8 * coded_bytes], dtype=np.int64).reshape(-1, 8).min(axis=1)
    out = Payload(b"", [], [], [], [], [])
    payload = bytearray()
    start = 0
    for k in codeword_lengths(length):
        n = k + RS_PARITY
        word = coded[start:start + n]
        candidates = candidate_list(byte_reliability[start:start + n], erasure)
        start += n
        result = decode_codeword(word, [i for i, _ in candidates], erasure.enable)
        payload += result.data[:k]
        out.corrected.append(result.corrected)
        out.failed.append(not result.good)
        out.errata.append(result.errata)
        out.conflict.append(result.conflict)
        out.codewords.append({"word": word, "candidates": candidates, "result": result})
    return out._replace(payload=bytes(payload))


def header_syndrome(bits):
    """CRC of header bits 0 to 23 XOR bits 24 to 39, zero for a header whose CRC matches."""
    return crc16(bits_value(bits[:24]).to_bytes(3, "big")) ^ bits_value(bits[24:HEADER_BITS])


def second_choices(sectors, up):
    """Second-choice sector of every header symbol and the header bit it flips (40 or 41 for a
    payload bit of the last symbol)."""
    sectors = np.asarray(sectors, dtype=np.int64)
    second = (sectors + np.where(up, 1, -1)) % SECTORS
    flip = SECTOR_TO_GRAY[sectors] ^ SECTOR_TO_GRAY[second]
    bit = 3 * np.arange(sectors.size) + 2 - np.log2(flip).astype(np.int64)
    return second, bit


def weakest(distance, eligible, count=TRIPLE_PICKS):
    """The `count` eligible symbols nearest a sector edge, a tie going to the newer symbol."""
    return sorted(eligible, key=lambda j: (distance[j], -j))[:count]


def header_check(sectors, up, distance, strong=True):
    """The 14 header sectors as decided, or with the one passing pattern of second choices.

    The patterns are every eligible single, every pair and every triple of the four
    weakest eligible symbols, and they are tried only for a strong candidate. Returns
    None when the decided header fails and no pattern or more than one passes.
    """
    sectors = np.asarray(sectors, dtype=np.int64)
    syndrome = header_syndrome(sector_bits(sectors))
    if syndrome == 0:
        return sectors
    if not strong:
        return None
    second, bit = second_choices(sectors, up)
    eligible = np.flatnonzero(bit < HEADER_BITS)
    column = HEADER_COLUMN[bit[eligible]]

    passing = [[j] for j in eligible[column == syndrome]]
    pair = (column[:, None] ^ column[None, :]) == syndrome
    for a, b in zip(*np.nonzero(np.triu(pair, 1))):
        passing.append([eligible[a], eligible[b]])
    for triple in itertools.combinations(weakest(distance, eligible), 3):
        triple = list(triple)
        if np.bitwise_xor.reduce(HEADER_COLUMN[bit[triple]]) == syndrome:
            passing.append(triple)
    if len(passing) != 1:
        return None
    fixed = sectors.copy()
    fixed[passing[0]] = second[passing[0]]
    return fixed


def frame_symbols(length):
    coded_bytes = length + RS_PARITY * len(codeword_lengths(length))
    return -(-(HEADER_BITS + 8 * coded_bytes) // 3)


def receive(mf, start, threshold=12.0, search_length=None, erasure=None):
    """Receive one burst from the matched filter output given its burst start index.

    Returns a dict with the timing, the symbols, the detector outputs and, when a
    sync passes the threshold and its header the check, the decoded frame.
    Candidates are taken up to `search_length` symbols after the start when it is given.
    """
    bases, mu, timing = track(mf, start)
    symbols = interpolate(mf, bases, mu)
    theta, frequency, corrected, sector = detect(symbols)
    result = {"timing": timing, "bases": bases, "mu": mu, "symbols": symbols, "theta": theta,
              "frequency": frequency, "corrected": corrected, "sector": sector, "frame": None}
    return frame_search(result, threshold, search_length, erasure)


def frame_search(result, threshold=12.0, search_length=None, erasure=None):
    """Frame sync and decoding of a detector stream in `result`, which gets the frame.

    The frame also gets the reliability of every bit from the first header
    symbol on, and its codewords are decoded under the erasure settings given
    (disabled when None).
    """
    theta, frequency, sector = result["theta"], result["frequency"], result["sector"]
    margin, up_edge = symbol_margin(result["corrected"])
    corr = sync_correlation(theta[1:])
    peaks = np.flatnonzero(np.abs(corr) >= threshold)
    for peak in peaks:
        sync_end = peak + SYNC_LEN
        if search_length is not None and sync_end > search_length:
            break
        if sync_end + HEADER_SYMBOLS >= theta.size:
            continue
        f_frame = frame_frequency(theta, sync_end, frequency[sync_end])
        decided, up, distance = header_decision(theta[sync_end + 1:sync_end + HEADER_SYMBOLS + 1], f_frame)
        header = header_check(decided, up, distance, strong=sync_strong(corr[peak]))
        if header is None:
            continue
        fixed = frame_sectors(sector, frequency, sync_end, f_frame, header)
        bits = sector_bits(fixed)
        length, frame_type, sequence, good = parse_header(bits)
        if not good or frame_symbols(length) > len(fixed):
            continue
        reliability = frame_reliabilities(decided, up, distance, fixed, margin[sync_end + 1:], up_edge[sync_end + 1:])
        decoded = decode_payload(bits[HEADER_BITS:], length, frame_type, sequence, reliability[HEADER_BITS:], erasure)
        result["frame"] = {"sync_symbol": sync_end, "length": length, "frame_type": frame_type,
                           "sequence": sequence, "payload": decoded.payload, "corrected": decoded.corrected,
                           "failed": decoded.failed, "errata": decoded.errata, "conflict": decoded.conflict,
                           "status": decoded.status, "bits": bits, "reliability": reliability,
                           "codewords": decoded.codewords, "frequency": float(wrap(f_frame))}
        break
    return result


# Erasure decoding

RELIABILITY_MAX = 15
ANGLE_TURN = 65536
HALF_SECTOR = 4096
MARGIN_STEP = 256


class ErasureSettings(NamedTuple):
    """ERASURE_CTRL as a channel samples it at the frame's open."""

    enable: bool = False
    threshold: int = 4
    maximum: int = 5


def edge_margin(units):
    """Margin 0 to 15 of a distance to the nearer sector edge given in angle units."""
    return np.minimum(RELIABILITY_MAX, np.floor(np.asarray(units) / MARGIN_STEP)).astype(np.int64)


def symbol_margin(corrected):
    """Margin and side of the nearer sector edge of every corrected angle (radians)."""
    a = (np.asarray(corrected, dtype=float) / (2 * np.pi) * ANGLE_TURN + HALF_SECTOR) % ANGLE_TURN
    o = a % (2 * HALF_SECTOR)
    up = o >= HALF_SECTOR
    return edge_margin(np.where(up, 2 * HALF_SECTOR - o, o)), up


def weak_bits(sectors, up):
    """Index on air (0 to 2) of the bit that crossing each symbol's nearer edge changes."""
    sectors = np.asarray(sectors, dtype=np.int64) % SECTORS
    neighbour = (sectors + np.where(up, 1, -1)) % SECTORS
    flip = SECTOR_TO_GRAY[sectors] ^ SECTOR_TO_GRAY[neighbour]
    return 2 - np.log2(flip).astype(np.int64)


def bit_reliabilities(sectors, margin, up):
    """Three reliabilities per symbol in the order of `sector_bits`: the margin on the weak bit, 15 elsewhere."""
    sectors = np.asarray(sectors)
    out = np.full((sectors.size, 3), RELIABILITY_MAX, dtype=np.int64)
    out[np.arange(sectors.size), weak_bits(sectors, up)] = np.asarray(margin, dtype=np.int64)
    return out.reshape(-1)


def frame_reliabilities(decided, header_up, header_distance, fixed, margin, up):
    """Reliability of every bit of a frame from its first header symbol on.

    Header symbol 13 takes its margin and side from the header decision against
    f_frame, with its decided sector, and every later symbol its detector
    margin and side with its final sector. The header's own bits get 15.
    """
    last = HEADER_SYMBOLS - 1
    sectors = np.asarray(fixed, dtype=np.int64).copy()
    margins = np.full(sectors.size, RELIABILITY_MAX, dtype=np.int64)
    sides = np.zeros(sectors.size, dtype=bool)
    margins[HEADER_SYMBOLS:] = np.asarray(margin[HEADER_SYMBOLS:sectors.size])
    sides[HEADER_SYMBOLS:] = np.asarray(up[HEADER_SYMBOLS:sectors.size])
    sectors[last] = decided[last]
    margins[last] = edge_margin(header_distance[last] / (2 * np.pi) * ANGLE_TURN)
    sides[last] = header_up[last]
    reliability = bit_reliabilities(sectors, margins, sides)
    reliability[:HEADER_BITS] = RELIABILITY_MAX
    return reliability


def candidate_list(byte_reliability, erasure):
    """Erasure candidates (byte index, reliability) of one codeword, least reliable first.

    Bytes come in order on the air, and each goes behind every entry of no
    greater reliability, the last entry of an overfull list being dropped.
    """
    entries = []
    if not erasure.enable:
        return entries
    for i, r in enumerate(np.asarray(byte_reliability).tolist()):
        if r >= erasure.threshold:
            continue
        place = len(entries)
        while place and entries[place - 1][1] > r:
            place -= 1
        entries.insert(place, (i, r))
        del entries[erasure.maximum:]
    return entries


# GF(2^8) over x^8 + x^4 + x^3 + x^2 + 1, alpha = 2
GF_POLY = 0x11D
GF_EXP = np.zeros(512, dtype=np.int64)
GF_LOG = np.zeros(256, dtype=np.int64)
_value = 1
for _power in range(255):
    GF_EXP[_power] = _value
    GF_LOG[_value] = _power
    _value <<= 1
    if _value & 0x100:
        _value ^= GF_POLY
GF_EXP[255:510] = GF_EXP[:255]
_EXP = GF_EXP.tolist()
_LOG = GF_LOG.tolist()


def gf_mul(a, b):
    return 0 if a == 0 or b == 0 else _EXP[_LOG[a] + _LOG[b]]


def gf_div(a, b):
    return 0 if a == 0 else _EXP[(_LOG[a] - _LOG[b]) % 255]


def gf_pow_alpha(power):
    return _EXP[power % 255]


def syndromes(word):
    """S_0 .. S_5 of a codeword whose first byte on air is the highest power, fcr 0."""
    data = np.frombuffer(bytes(word), dtype=np.uint8).astype(np.int64)
    n = data.size
    nonzero = data != 0
    degree = (n - 1 - np.arange(n))[nonzero]
    logs = GF_LOG[data[nonzero]]
    return [int(np.bitwise_xor.reduce(GF_EXP[(logs + j * degree) % 255], initial=0)) for j in range(RS_PARITY)]


def check_syndromes(n):
    """M(n) of the Design specification, section Erasure decoding."""
    return 3 if n <= 12 else (2 if n <= 74 else 1)


def berlekamp_massey(s, locator, f):
    """Inversionless Berlekamp-Massey from r = f with Lambda = B = locator, six coefficients kept."""
    size = RS_PARITY
    lam = list(locator) + [0] * (size - len(locator))
    b = list(lam)
    gamma, length = 1, f
    for r in range(f, RS_PARITY):
        delta = 0
        for j in range(size):
            if r - j >= 0:
                delta ^= gf_mul(lam[j], s[r - j])
        new = [gf_mul(gamma, lam[j]) ^ (gf_mul(delta, b[j - 1]) if j else 0) for j in range(size)]
        if delta and 2 * length <= r + f:
            b = lam
            length = r + 1 + f - length
            gamma = delta
        else:
            b = [0] + b[:size - 1]
        lam = new
    return lam, length


def chien_roots(lam, n):
    """Degree indices p in 0 .. n-1 with Lambda(alpha^-p) = 0."""
    p = np.arange(n)
    total = np.zeros(n, dtype=np.int64)
    for j, coefficient in enumerate(lam):
        if coefficient:
            total ^= GF_EXP[(_LOG[coefficient] - j * p) % 255]
    return np.flatnonzero(total == 0).tolist()


def forney(s, lam, roots):
    """Error values at the roots x = alpha^-p, fcr 0."""
    omega = [0] * (RS_PARITY - 1)
    for k in range(RS_PARITY - 1):
        for j in range(k + 1):
            omega[k] ^= gf_mul(s[k - j], lam[j])
    values = []
    for p in roots:
        x = gf_pow_alpha(-p)
        top = 0
        for k, coefficient in enumerate(omega):
            top ^= gf_mul(coefficient, gf_pow_alpha(-p * k))
        bottom = gf_mul(lam[1], x) ^ gf_mul(lam[3], gf_pow_alpha(-3 * p)) ^ gf_mul(lam[5], gf_pow_alpha(-5 * p))
        values.append(gf_div(top, bottom) if bottom else None)
    return values


def degree(poly):
    nonzero = [j for j, c in enumerate(poly) if c]
    return nonzero[-1] if nonzero else -1


class Locator(NamedTuple):
    good: bool
    lam: list
    roots: list


def errors_only(s, n):
    """The decode of release 1.1: at most three errors, exactly L roots inside the codeword."""
    lam, length = berlekamp_massey(s, [1], 0)
    if 2 * length > RS_PARITY or degree(lam) != length:
        return Locator(False, lam, [])
    roots = chien_roots(lam, n)
    return Locator(len(roots) == length, lam, roots)


def errata_locator(s, n, positions, check=None):
    """Errors-and-erasures decode with the erasures at byte indices `positions` and M(n) check syndromes.

    `check` replaces M(n), which the float study uses to try the neighbouring band.
    """
    check = check_syndromes(n) if check is None else check
    f = len(positions)
    gamma = [1]
    for i in positions:
        x = gf_pow_alpha(n - 1 - i)
        gamma = [c ^ (gf_mul(x, gamma[j - 1]) if j else 0) for j, c in enumerate(gamma + [0])]
    lam, length = berlekamp_massey(s, gamma, f)
    if 2 * length - f > RS_PARITY - check or degree(lam) != length:
        return Locator(False, lam, [])
    roots = chien_roots(lam, n)
    return Locator(len(roots) == length, lam, roots)


class Decoded(NamedTuple):
    """One codeword's decoder result and the bytes the drain writes."""

    good: bool
    errata: bool
    conflict: bool
    positions: list          # byte indices, first byte on air 0
    values: list
    data: bytes

    @property
    def corrected(self):
        return sum(1 for v in self.values if v) if self.good else 0


def decode_codeword(word, candidates=(), enable=False):
    """Errors-only decode, errata decode with the first 6 - M(n) candidates when enabled, and the selection."""
    word = bytes(word)
    n = len(word)
    s = syndromes(word)
    if not any(s):
        return Decoded(True, False, False, [], [], word)
    plain = errors_only(s, n)
    errata = Locator(False, [], [])
    if enable:
        errata = errata_locator(s, n, list(candidates)[:RS_PARITY - check_syndromes(n)])
    if plain.good and errata.good and not set(plain.roots) <= set(errata.roots):
        return Decoded(False, False, True, [], [], word)
    chosen = plain if plain.good else errata
    if not chosen.good:
        return Decoded(False, False, False, [], [], word)
    values = forney(s, chosen.lam, chosen.roots)
    fixed = bytearray(word)
    positions = []
    for p, value in sorted(zip(chosen.roots, values)):
        positions.append(n - 1 - p)
        fixed[n - 1 - p] ^= value
    return Decoded(True, not plain.good, False, positions, [v for _, v in sorted(zip(chosen.roots, values))],
                   bytes(fixed))


# Two antennas

NUM_ANTENNAS = 2
ANTENNA_A = 0
ANTENNA_B = 1
FLOOR_MIN = 1.0      # log2 units, 256 in the detector's eight fraction bits
WEIGHT_CAP = 7       # octaves


class Weights(NamedTuple):
    """Antennas of a burst and their weights, as the burst start carries them."""

    mask: int = 1 << ANTENNA_A
    shifted: int = ANTENNA_A
    shift: int = 0

    def values(self):
        weight = np.array([float((self.mask >> a) & 1) for a in range(NUM_ANTENNAS)])
        weight[self.shifted] *= 2.0 ** -self.shift
        return weight


def decide_weights(floors, warm, above):
    """Weights of a fire from the floors before the firing sample, in log2 units."""
    valid = [warm[a] and floors[a] >= FLOOR_MIN for a in range(NUM_ANTENNAS)]
    if all(valid):
        # whole octaves rounded half up, as (|N_A - N_B| + 128) >> 8 in the detector's units
        octaves = int(np.floor(abs(floors[ANTENNA_A] - floors[ANTENNA_B]) + 0.5))
        shifted = ANTENNA_B if floors[ANTENNA_B] >= floors[ANTENNA_A] else ANTENNA_A
        if octaves <= WEIGHT_CAP:
            return Weights(3, shifted, octaves)
        quieter = 1 - shifted
        return Weights(1 << (quieter if above[quieter] else shifted), shifted, 0)
    if any(valid):
        return Weights(1 << valid.index(True), ANTENNA_A, 0)
    return Weights(sum(1 << a for a in range(NUM_ANTENNAS) if above[a]), ANTENNA_A, 0)


def log_powers(mf):
    power = np.abs(np.asarray(mf)) ** 2
    return np.where(power > 0, np.log2(np.maximum(power, 1e-300)), 0.0)


def burst_detect_diversity(lanes, enables=(0, None), ramp_delta=RAMP_DELTA, noise_shift=8, squelch_open=None,
                           squelch_close=None, squelch_hang=16, trace=None):
    """The burst detector of `burst_detect` with a floor per antenna and the weights of every fire.

    lanes[a] is antenna a's matched filter output and enables[a] the sample from
    which the antenna is enabled, None for never. Before it the antenna's state
    is held cleared. Returns (index, Weights) for every fire. A dict passed as
    `trace` receives the short-term powers and floors (one row per antenna) and
    the squelch state.
    """
    logp = [log_powers(lane) for lane in lanes]
    size = min(len(lane) for lane in lanes)
    begun = [e for e in enables if e is not None]
    first = min(begun) if begun else size
    history = [[0.0] * 3 for _ in range(NUM_ANTENNAS)]
    noise = [0.0] * NUM_ANTENNAS
    squelch = armed = False
    below = calm = 0
    fires = []
    short = np.zeros((NUM_ANTENNAS, max(size - first, 0)))
    floor = np.zeros_like(short)
    open_ = []
    for n in range(first, size):
        enabled = [enables[a] is not None and n >= enables[a] for a in range(NUM_ANTENNAS)]
        count = [n - enables[a] if enabled[a] else 0 for a in range(NUM_ANTENNAS)]
        s = [0.0] * NUM_ANTENNAS
        for a in range(NUM_ANTENNAS):
            if not enabled[a]:
                history[a], noise[a] = [0.0] * 3, 0.0
                continue
            s[a] = (logp[a][n] + sum(history[a])) / 4
            history[a] = [logp[a][n], history[a][0], history[a][1]]
        floors = list(noise)
        short[:, n - first] = s
        floor[:, n - first] = floors

        # per antenna, then the channel's view of both
        warm_a = [enabled[a] and count[a] >= WARM_UP for a in range(NUM_ANTENNAS)]
        above_a = [warm_a[a] and s[a] > floors[a] + ramp_delta for a in range(NUM_ANTENNAS)]
        low_a = [s[a] <= floors[a] + ramp_delta / 2 for a in range(NUM_ANTENNAS)]
        warm = any(warm_a)
        above = any(above_a)
        low = all(low_a[a] or not warm_a[a] for a in range(NUM_ANTENNAS))

        if squelch_open is not None:
            open_level = any(enabled[a] and s[a] >= squelch_open for a in range(NUM_ANTENNAS))
            close_level = all(not enabled[a] or s[a] < squelch_close for a in range(NUM_ANTENNAS))
            if not squelch and open_level:
                squelch, below = True, 0
            elif squelch and close_level:
                below += 1
                if below >= max(squelch_hang, 1):
                    squelch, below = False, 0
            elif squelch:
                below = 0
        open_.append(squelch)

        for a in range(NUM_ANTENNAS):
            if not enabled[a]:
                continue
            if SEED_START <= count[a] < WARM_UP:
                noise[a] += logp[a][n] / (WARM_UP - SEED_START)
            elif warm_a[a] and not squelch:
                shift = noise_shift + (4 if above_a[a] else 0)
                noise[a] += (s[a] - noise[a]) / 2 ** shift

        fire = armed and above and calm == CALM_SPELL
        if not warm:
            calm = CALM_SPELL
        elif above:
            calm = 0
        elif low:
            calm = min(calm + 1, CALM_SPELL)
        elif calm < CALM_SPELL:
            calm = 0
        armed = False if fire else (armed or (warm and not squelch))
        if fire:
            fires.append((n, decide_weights(floors, warm_a, above_a)))
    if trace is not None:
        trace.update(short=short, floor=floor, squelch=np.array(open_))
    return fires


def combined_timing_line(lanes, weights, end):
    """Weighted sum of each antenna's running Oerder-Meyr sums over samples 0 .. end-1."""
    weight = weights.values()
    return sum(weight[a] * timing_line(lanes[a][:end]) for a in range(NUM_ANTENNAS) if weight[a])


def om_timing_diversity(lanes, start, weights):
    """Acquisition estimate of `om_timing` on the weighted sums of both antennas."""
    line = combined_timing_line(lanes, weights, start + ACQUIRE_SAMPLES + 1)
    return sliding_timing(line, start, start + ACQUIRE_SAMPLES)


def running_power(symbols):
    """Log2 power of every symbol averaged over about four symbols, the first symbol starting it."""
    p = log_powers(symbols)
    v = np.empty(p.size)
    for k in range(p.size):
        v[k] = p[k] if k == 0 else v[k - 1] + (p[k] - v[k - 1]) / 4
    return v


def combine_products(symbols, weights):
    """Weighted sum over the mask of each antenna's differential product with its own previous symbol."""
    weight = weights.values()
    products = np.zeros(symbols.shape[1], dtype=complex)
    for a in range(NUM_ANTENNAS):
        if weight[a]:
            reference = np.concatenate([[1.0 + 0j], symbols[a, :-1]])
            products += weight[a] * symbols[a] * np.conj(reference)
    return products


def receive_diversity(lanes, start, weights, threshold=12.0, search_length=None, erasure=None):
    """`receive` on both antennas with the weights of the burst start.

    Both antennas are interpolated at the positions that the combined timing
    sums give, and the detector and frame sync work on the weighted sum of the
    differential products. The result also holds each antenna's symbols and
    running power (one row per antenna), and a frame found gets the powers at
    its last sync symbol and the weights.
    """
    lanes = [np.asarray(lane, dtype=complex) for lane in lanes]
    end = min(lane.size for lane in lanes)
    bases, mu, timing = track_line(combined_timing_line(lanes, weights, end), start, end)
    symbols = np.stack([interpolate(lane, bases, mu) for lane in lanes])
    theta, frequency, corrected, sector = detect_products(combine_products(symbols, weights))
    power = np.stack([running_power(row) for row in symbols])
    result = {"timing": timing, "bases": bases, "mu": mu, "symbols": symbols, "power": power,
              "weights": weights, "theta": theta, "frequency": frequency, "corrected": corrected,
              "sector": sector, "frame": None}
    frame_search(result, threshold, search_length, erasure)
    if result["frame"] is not None:
        sync_end = result["frame"]["sync_symbol"]
        result["frame"].update(power=power[:, sync_end].tolist(), weights=weights)
    return result
