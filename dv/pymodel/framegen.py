"""D8PSK burst generator for lappet-rx tests, following the frame format of the specification."""

from dataclasses import dataclass, field
from fractions import Fraction
from math import comb

import numpy as np
import reedsolo

try:
    from . import lrx_tables
except ImportError:
    import lrx_tables

# Frame format
RAMP_SYMBOLS = 4
SYNC_WORD = np.array(lrx_tables.SYNC_WORD, dtype=np.int64)
GRAY_TO_SECTOR = np.array(lrx_tables.GRAY_TO_SECTOR, dtype=np.int64)
SECTOR_TO_GRAY = np.array(lrx_tables.SECTOR_TO_GRAY, dtype=np.int64)
SECTORS = 8
BITS_PER_SYMBOL = 3
HEADER_BITS = 40
LENGTH_MIN = 1
LENGTH_MAX = 2000
RS_N = 255
RS_K = 249
RS_PARITY = RS_N - RS_K
CRC_POLY = 0x1021
CRC_INIT = 0xFFFF
SCRAMBLER_BITS = 15
SCRAMBLER_SEED_MARK = 0x4000

# Rates
SYMBOL_RATE = 10500.0
BACKEND_SPS = 4
BACKEND_RATE = SYMBOL_RATE * BACKEND_SPS
ADC_RATE = 25.2e6
ADC_SPS = int(ADC_RATE / SYMBOL_RATE)
CHANNEL_RASTER = 25000.0
CENTRE_LIMIT = 12.6e6
RRC_ALPHA = 0.6
RRC_SPAN = 16


# Bits and bytes

def bytes_to_bits(data):
    """MSB of every byte first."""
    return np.unpackbits(np.frombuffer(bytes(data), dtype=np.uint8)).astype(np.int64)


def bits_to_bytes(bits):
    bits = np.asarray(bits, dtype=np.uint8)
    assert bits.size % 8 == 0
    return bytes(np.packbits(bits))


def int_to_bits(value, width):
    return np.array([(value >> (width - 1 - i)) & 1 for i in range(width)], dtype=np.int64)


def bits_to_int(bits):
    value = 0
    for bit in bits:
        value = (value << 1) | int(bit)
    return value


# Header

def crc16(data, init=CRC_INIT):
    """CRC-16 with polynomial 0x1021, MSB first, no reflection, no final XOR."""
    crc = init
    for byte in bytes(data):
        crc ^= byte << 8
        for _ in range(8):
            crc = ((crc << 1) ^ CRC_POLY) if crc & 0x8000 else (crc << 1)
            crc &= 0xFFFF
    return crc


def header_fields_bytes(length, frame_type, sequence):
    """The 24 protected header bits as three bytes, length[11:0] type[3:0] sequence[7:0]."""
    word = (length << 12) | (frame_type << 8) | sequence
    return bytes([(word >> 16) & 0xFF, (word >> 8) & 0xFF, word & 0xFF])


def header_bits(length, frame_type, sequence):
    check_fields(length, frame_type, sequence)
    fields = header_fields_bytes(length, frame_type, sequence)
    return np.concatenate([bytes_to_bits(fields), int_to_bits(crc16(fields), 16)])


def parse_header(bits):
    """Fields of a 40-bit header and whether its CRC and length are good."""
    bits = np.asarray(bits)[:HEADER_BITS]
    length = bits_to_int(bits[0:12])
    frame_type = bits_to_int(bits[12:16])
    sequence = bits_to_int(bits[16:24])
    crc = bits_to_int(bits[24:40])
    good = crc == crc16(header_fields_bytes(length, frame_type, sequence))
    good = good and LENGTH_MIN <= length <= LENGTH_MAX
    return length, frame_type, sequence, good


def check_fields(length, frame_type, sequence):
    if not LENGTH_MIN <= length <= LENGTH_MAX:
        raise ValueError(f"length {length} outside {LENGTH_MIN}..{LENGTH_MAX}")
    if not 0 <= frame_type < 16 or not 0 <= sequence < 256:
        raise ValueError("type is 4 bits and sequence 8 bits")


# Reed-Solomon

_CODEC = reedsolo.RSCodec(RS_PARITY, nsize=RS_N, fcr=0, prim=0x11D, generator=2, c_exp=8)


def codeword_lengths(length):
    """Data bytes of each codeword, 249 each and the last one shortened."""
    full, rest = divmod(length, RS_K)
    return [RS_K] * full + ([rest] if rest else [])


def coded_length(length):
    return length + RS_PARITY * len(codeword_lengths(length))


def rs_encode_payload(payload):
    """Codewords (data then 6 parity bytes) in air order, as one byte string."""
    payload = bytes(payload)
    coded = bytearray()
    start = 0
    for k in codeword_lengths(len(payload)):
        coded += _CODEC.encode(payload[start:start + k])
        start += k
    return bytes(coded)


def rs_decode_payload(coded, length):
    """Decode received codewords.

    Returns the payload (a failed codeword contributes its received data
    bytes), the number of corrected bytes per codeword and the failed flags.
    """
    payload = bytearray()
    corrected = []
    failed = []
    start = 0
    for k in codeword_lengths(length):
        word = bytes(coded[start:start + k + RS_PARITY])
        start += k + RS_PARITY
        try:
            message, _, errata = _CODEC.decode(word)
            payload += message
            corrected.append(len(errata))
            failed.append(False)
        except reedsolo.ReedSolomonError:
            payload += word[:k]
            corrected.append(0)
            failed.append(True)
    return bytes(payload), corrected, failed


# Erasure decoding, written from the Design specification (section Erasure decoding)

def _words_within(positions, distance):
    return sum(comb(positions, k) * 255 ** k for k in range(distance + 1))


def check_syndromes(n):
    """M(n): the fewest syndromes kept as a check so that no errata decode accepts a random word more
    often than the errors-only decode does."""
    errors_only = Fraction(_words_within(n, RS_PARITY // 2), 256 ** RS_PARITY)
    for kept in range(1, RS_PARITY + 1):
        worst = max(Fraction(_words_within(n - f, (RS_PARITY - kept - f) // 2), 256 ** (RS_PARITY - f))
                    for f in range(RS_PARITY - kept + 1))
        if worst <= errors_only:
            return kept
    raise ValueError(f"no check syndrome count for length {n}")


def candidate_list(reliability, threshold, maximum):
    """Erasure candidates of one codeword: bytes below the threshold, least reliable first, then earliest."""
    below = [(r, i) for i, r in enumerate(reliability) if r < threshold]
    return [i for r, i in sorted(below)[:maximum]]


def decode_codeword(word, candidates=()):
    """One received codeword through the errors-only and errata decodes and the selection rule.

    Returns (data, corrected, failed, errata, conflict). corrected counts the bytes the result changes.
    """
    word = bytes(word)
    n = len(word)
    k = n - RS_PARITY

    def attempt(erasures):
        try:
            _, fixed, errata = _CODEC.decode(word, erase_pos=list(erasures) or None)
        except (reedsolo.ReedSolomonError, ZeroDivisionError, ValueError):
            return None
        return bytes(fixed), set(int(p) for p in errata)

    plain = attempt(())
    used = list(candidates)[:RS_PARITY - check_syndromes(n)]
    erased = None
    if used:
        erased = attempt(used)
        if erased is not None:
            errors = len(erased[1] - set(used))
            if 2 * errors + len(used) > RS_PARITY - check_syndromes(n):
                erased = None

    def result(fixed, errata=False):
        changed = sum(a != b for a, b in zip(fixed, word))
        return fixed[:k], changed, False, errata, False

    if plain is not None and (erased is None or plain[1] <= erased[1]):
        return result(plain[0])
    if plain is not None:
        return word[:k], 0, True, False, True
    if erased is not None:
        return result(erased[0], errata=True)
    return word[:k], 0, True, False, False


def rs_decode_erasures(coded, length, reliability=None, threshold=0, maximum=5):
    """Decode received codewords with erasure candidates from per-byte reliabilities (15 where None).

    Returns the payload and, per codeword, the corrected bytes and the failed, errata and conflict flags.
    With a threshold of 0 nothing is a candidate and the result is that of the errors-only decode.
    """
    payload = bytearray()
    corrected, failed, errata, conflict = [], [], [], []
    start = 0
    for k in codeword_lengths(length):
        n = k + RS_PARITY
        word = coded[start:start + n]
        levels = [15] * n if reliability is None else list(reliability[start:start + n])
        data, count, bad, by_errata, clash = decode_codeword(word, candidate_list(levels, threshold, maximum))
        payload += data
        corrected.append(count)
        failed.append(bad)
        errata.append(by_errata)
        conflict.append(clash)
        start += n
    return bytes(payload), corrected, failed, errata, conflict


# Scrambler

def scrambler_seed(frame_type, sequence):
    """15-bit seed {1, 00, type[3:0], sequence[7:0]}, never zero."""
    return SCRAMBLER_SEED_MARK | (frame_type << 8) | sequence


def scrambler_sequence(seed, count):
    """Fibonacci LFSR x^15 + x^14 + 1.

    Every step computes feedback = s[14] ^ s[13], shifts it in at s[0] and
    outputs it. The first output bit is the feedback of the seed itself.
    """
    if not 0 < seed < (1 << SCRAMBLER_BITS):
        raise ValueError("the seed is 15 bits and not zero")
    state = seed
    out = np.empty(count, dtype=np.int64)
    for i in range(count):
        feedback = ((state >> 14) ^ (state >> 13)) & 1
        state = ((state << 1) | feedback) & 0x7FFF
        out[i] = feedback
    return out


def scramble(bits, seed):
    """Additive scrambler, the same operation descrambles."""
    bits = np.asarray(bits, dtype=np.int64)
    return bits ^ scrambler_sequence(seed, bits.size)


# Symbols

def pad_bits(count):
    return (-count) % BITS_PER_SYMBOL


def frame_symbol_count(length):
    """All symbols of a frame, ramp and sync included."""
    bits = HEADER_BITS + 8 * coded_length(length)
    return RAMP_SYMBOLS + len(SYNC_WORD) + (bits + pad_bits(bits)) // BITS_PER_SYMBOL


def bits_to_dphases(bits):
    """Three bits a symbol, the first one is the Gray code's MSB."""
    bits = np.asarray(bits, dtype=np.int64)
    assert bits.size % BITS_PER_SYMBOL == 0
    groups = bits.reshape(-1, BITS_PER_SYMBOL)
    gray = groups[:, 0] * 4 + groups[:, 1] * 2 + groups[:, 2]
    return GRAY_TO_SECTOR[gray]


def dphases_to_bits(dphases):
    gray = SECTOR_TO_GRAY[np.asarray(dphases, dtype=np.int64) % SECTORS]
    return np.stack([(gray >> 2) & 1, (gray >> 1) & 1, gray & 1], axis=1).reshape(-1)


def differential_encode(dphases, first_phase=0):
    """Absolute phase indices: four ramp symbols at first_phase, then the running sum."""
    ramp = np.full(RAMP_SYMBOLS, first_phase % SECTORS, dtype=np.int64)
    return np.concatenate([ramp, (first_phase + np.cumsum(dphases)) % SECTORS])


def differential_decode(symbols):
    """Hard differential decisions from complex symbols, one fewer than given."""
    symbols = np.asarray(symbols)
    product = symbols[1:] * np.conj(symbols[:-1])
    return np.round(np.angle(product) / (np.pi / 4)).astype(np.int64) % SECTORS


def ramp_amplitudes():
    """sin^2 rise, the last ramp symbol at full amplitude because it is the first phase reference."""
    i = np.arange(1, RAMP_SYMBOLS + 1)
    return np.sin(np.pi * i / (2 * RAMP_SYMBOLS)) ** 2


# Frame

@dataclass
class Frame:
    """One burst's content, built on construction from the header fields and payload."""

    length: int
    frame_type: int
    sequence: int
    payload: bytes = None
    channel: int = 0
    payload_seed: int = None
    first_phase: int = 0
    header: np.ndarray = field(init=False)
    coded: bytes = field(init=False)
    seed: int = field(init=False)
    bits: np.ndarray = field(init=False)
    dphases: np.ndarray = field(init=False)
    phases: np.ndarray = field(init=False)

    def __post_init__(self):
        check_fields(self.length, self.frame_type, self.sequence)
        if self.payload is None:
            rng = np.random.default_rng(self.payload_seed)
            self.payload = bytes(rng.integers(0, 256, self.length, dtype=np.uint8))
        self.payload = bytes(self.payload)
        if len(self.payload) != self.length:
            raise ValueError("payload size differs from the length field")

        self.header = header_bits(self.length, self.frame_type, self.sequence)
        self.coded = rs_encode_payload(self.payload)
        self.seed = scrambler_seed(self.frame_type, self.sequence)
        body = scramble(bytes_to_bits(self.coded), self.seed)
        bits = np.concatenate([self.header, body])
        self.bits = np.concatenate([bits, np.zeros(pad_bits(bits.size), dtype=np.int64)])
        self.dphases = np.concatenate([SYNC_WORD, bits_to_dphases(self.bits)])
        self.phases = differential_encode(self.dphases, self.first_phase)
        assert self.phases.size == frame_symbol_count(self.length)

    def symbols(self):
        """Unit-circle symbols with the amplitude ramp applied."""
        amplitude = np.ones(self.phases.size)
        amplitude[:RAMP_SYMBOLS] = ramp_amplitudes()
        return amplitude * np.exp(1j * np.pi * self.phases / 4)


# Symbols near a sector edge

ANGLE_TURN = 65536
HALF_SECTOR = ANGLE_TURN // (2 * SECTORS)
MARGIN_STEP = 256
# Symbol 13 carries the last header bit and is decided again at the lock
LOCK_SYMBOL = HEADER_BITS // BITS_PER_SYMBOL


def weak_bit(sector, up):
    """Bit (0 to 2, first on the air is 0) that flips when a symbol of `sector` crosses its edge towards
    `sector + 1` (up) or `sector - 1`."""
    neighbour = SECTOR_TO_GRAY[(sector + (1 if up else -1)) % SECTORS]
    return {4: 0, 2: 1, 1: 2}[int(SECTOR_TO_GRAY[sector % SECTORS] ^ neighbour)]


def edge_rotations(bits, coded_bytes, wrong=True, distance=3 * MARGIN_STEP, rotations=None):
    """Extra differential rotations that move one symbol of each given coded byte to a sector edge.

    `bits` are the frame's bits after the sync word as sent (Frame.bits). The symbol is pushed towards
    the edge whose crossing flips one of the byte's own bits. With `wrong` it ends `distance` angle units
    beyond that edge, so exactly that bit is decided wrong, and otherwise `distance` units short of it,
    so it is decided right. Either way its margin is about distance / 256 and the byte's reliability
    follows. Returns {symbol index after the sync word: rotation in angle units}, added to `rotations`
    when given.
    """
    rotations = {} if rotations is None else rotations
    dphases = bits_to_dphases(bits)
    for byte in coded_bytes:
        first = HEADER_BITS + 8 * byte
        found = None
        for symbol in range(first // BITS_PER_SYMBOL, (first + 7) // BITS_PER_SYMBOL + 1):
            if symbol <= LOCK_SYMBOL or symbol in rotations:
                continue
            for up in (True, False):
                if first <= BITS_PER_SYMBOL * symbol + weak_bit(int(dphases[symbol]), up) < first + 8:
                    found = (symbol, up)
                    break
            if found:
                break
        if found is None:
            raise ValueError(f"no symbol of coded byte {byte} can be moved to an edge on its own")
        symbol, up = found
        size = HALF_SECTOR + distance if wrong else HALF_SECTOR - distance
        rotations[symbol] = size if up else -size
    return rotations


def rotate_symbols(symbols, rotations, first):
    """Apply edge_rotations to unit symbols whose first payload symbol sits at index `first`.

    A rotation of differential symbol k turns every absolute phase from k on, so only decision k moves.
    """
    symbols = np.array(symbols, dtype=complex)
    for symbol, angle in rotations.items():
        symbols[first + symbol:] *= np.exp(2j * np.pi * angle / ANGLE_TURN)
    return symbols


def payload_symbol_offset():
    """Index in Frame.symbols() of the first symbol after the sync word."""
    return RAMP_SYMBOLS + len(SYNC_WORD)


def decided_bits(bits, rotations):
    """The bits after the sync word as a noiseless detector decides them with the rotations applied."""
    bits = np.array(bits, dtype=np.int64)
    dphases = bits_to_dphases(bits)
    for symbol, angle in rotations.items():
        if abs(angle) > HALF_SECTOR:
            bits[BITS_PER_SYMBOL * symbol + weak_bit(int(dphases[symbol]), angle > 0)] ^= 1
    return bits


def edge_reliability(bits, rotations, coded_size):
    """Nominal reliability of every coded byte with the rotations applied: the margin of its weakest bit."""
    levels = [15] * coded_size
    dphases = bits_to_dphases(bits)
    for symbol, angle in rotations.items():
        up = angle > 0
        if abs(angle) > HALF_SECTOR:
            # decided in the neighbouring sector, whose nearer edge is the one it crossed
            up = not up
        edge = abs(abs(angle) - HALF_SECTOR)
        sector = int(dphases[symbol]) if abs(angle) < HALF_SECTOR else \
            (int(dphases[symbol]) + (1 if angle > 0 else -1)) % SECTORS
        bit = BITS_PER_SYMBOL * symbol + weak_bit(sector, up) - HEADER_BITS
        if 0 <= bit < 8 * coded_size:
            levels[bit // 8] = min(levels[bit // 8], min(15, edge // MARGIN_STEP))
    return levels


def received_coded(bits, rotations, seed, coded_size):
    """Coded bytes as decided, descrambled."""
    body = decided_bits(bits, rotations)[HEADER_BITS:HEADER_BITS + 8 * coded_size]
    return bits_to_bytes(scramble(body, seed))


def decode_bits(bits):
    """Header fields, CRC flag, payload and RS results from a frame's bits after the sync word."""
    length, frame_type, sequence, good = parse_header(bits)
    if not good:
        return length, frame_type, sequence, False, None, None, None
    count = 8 * coded_length(length)
    body = np.asarray(bits[HEADER_BITS:HEADER_BITS + count])
    coded = bits_to_bytes(scramble(body, scrambler_seed(frame_type, sequence)))
    payload, corrected, failed = rs_decode_payload(coded, length)
    return length, frame_type, sequence, True, payload, corrected, failed


# Pulse shaping

def rrc_pulse(t, alpha=RRC_ALPHA):
    """Root-raised-cosine at t in symbol periods, unit energy over one symbol period."""
    t = np.asarray(t, dtype=float)
    h = np.empty_like(t)
    centre = np.abs(t) < 1e-9
    edge = np.abs(np.abs(t) - 1 / (4 * alpha)) < 1e-9
    rest = ~(centre | edge)
    h[centre] = 1 - alpha + 4 * alpha / np.pi
    h[edge] = alpha / np.sqrt(2) * ((1 + 2 / np.pi) * np.sin(np.pi / (4 * alpha))
                                    + (1 - 2 / np.pi) * np.cos(np.pi / (4 * alpha)))
    x = t[rest]
    h[rest] = ((np.sin(np.pi * x * (1 - alpha)) + 4 * alpha * x * np.cos(np.pi * x * (1 + alpha)))
               / (np.pi * x * (1 - (4 * alpha * x) ** 2)))
    return h


def shape(symbols, sps=BACKEND_SPS, delay=0.0, span=RRC_SPAN, alpha=RRC_ALPHA):
    """Pulse-shaped baseband at sps samples per symbol.

    The RRC is evaluated at the exact sample instants, so any fractional
    delay (in symbols) is exact. The pulse is truncated to `span` symbols
    under a Hann window to keep its spectrum clean far from the channel.
    Symbol k peaks at sample (k + span/2 + delay) * sps, and the output runs
    until the last pulse has ended. A unit symbol stream gives unit mean
    sample power.
    """
    symbols = np.asarray(symbols, dtype=complex)
    half = span / 2
    total = int(np.ceil((symbols.size - 1 + span + delay) * sps)) + 1
    out = np.zeros(total, dtype=complex)
    offsets = np.arange(-int(np.ceil(half * sps)) - 1, int(np.ceil(half * sps)) + 2)

    # All pulses at once, one row per symbol. np.add.at adds in row order, so
    # every sample sums its symbols in the same order as a loop over them and
    # the result is the same to the last bit.
    centre = np.arange(symbols.size) + half + delay
    index = np.floor(centre * sps).astype(np.int64)[:, None] + offsets
    t = index / sps - centre[:, None]
    inside = (index >= 0) & (index < total) & (np.abs(t) <= half)
    t = t[inside]
    window = 0.5 + 0.5 * np.cos(np.pi * t / half)
    value = np.broadcast_to(symbols[:, None], inside.shape)[inside]
    np.add.at(out, index[inside], value * rrc_pulse(t, alpha) * window)
    return out


def frequency_shift(signal, offset_hz, rate, phase=0.0):
    n = np.arange(len(signal))
    return signal * np.exp(1j * (2 * np.pi * offset_hz * n / rate + phase))


def add_noise(signal, es_n0_db, sps, rng):
    """Complex AWGN for the given Es/N0, referred to unit-amplitude symbols."""
    variance = sps / 10 ** (es_n0_db / 10)
    noise = rng.normal(size=(len(signal), 2)) @ np.array([1, 1j]) * np.sqrt(variance / 2)
    return signal + noise


def burst(frame, sps=BACKEND_SPS, delay=0.0, offset_hz=0.0, es_n0_db=None, rng=None,
          carrier_phase=0.0, lead_symbols=0, tail_symbols=0, rotations=None):
    """A frame's baseband at sps samples per symbol with timing, frequency and noise.

    `lead_symbols` and `tail_symbols` add silence (noise only) around the burst, and `rotations`
    (from edge_rotations) move chosen symbols towards a sector edge.
    """
    symbols = frame.symbols()
    if rotations:
        symbols = rotate_symbols(symbols, rotations, payload_symbol_offset())
    signal = shape(symbols, sps, delay)
    signal = np.concatenate([np.zeros(lead_symbols * sps, dtype=complex), signal,
                             np.zeros(tail_symbols * sps, dtype=complex)])
    signal = frequency_shift(signal, offset_hz, SYMBOL_RATE * sps, carrier_phase)
    if es_n0_db is not None:
        signal = add_noise(signal, es_n0_db, sps, rng if rng is not None else np.random.default_rng())
    return signal


# Two antennas

@dataclass
class Branch:
    """What one antenna receives of a burst.

    `gain_db` is the signal level against the transmitted symbols and `noise_db`
    the noise level against the noise of the burst's Es/N0. None leaves out the
    signal or the noise, so a branch with both None carries exact zeros.
    """

    gain_db: float = 0.0
    noise_db: float = 0.0
    carrier_phase: float = 0.0


def rayleigh_gain(rng):
    """Complex gain of unit mean power, Gaussian in I and Q."""
    return complex(rng.normal(0.0, np.sqrt(0.5)), rng.normal(0.0, np.sqrt(0.5)))


def diversity_burst(frame, branches, sps=BACKEND_SPS, delay=0.0, offset_hz=0.0, es_n0_db=None, rng=None,
                    fading=False, lead_symbols=0, tail_symbols=0):
    """A frame's baseband on several antennas, one row per antenna (A first).

    Every antenna gets the same burst, timing and frequency offset with its own
    carrier phase, gain and independent noise. With `fading` each antenna's
    signal is also multiplied by its own Rayleigh gain, fixed for the burst.
    Returns the rows and the complex gains actually applied to the unit symbols.
    """
    rng = rng if rng is not None else np.random.default_rng()
    shaped = shape(frame.symbols(), sps, delay)
    shaped = np.concatenate([np.zeros(lead_symbols * sps, dtype=complex), shaped,
                             np.zeros(tail_symbols * sps, dtype=complex)])
    rows = np.zeros((len(branches), shaped.size), dtype=complex)
    gains = np.zeros(len(branches), dtype=complex)

    # Each antenna draws its fade and then its noise before the next antenna draws anything, so
    # antenna A gets the same noise whatever follows it.
    for a, branch in enumerate(branches):
        fade = rayleigh_gain(rng) if fading else 1.0
        if branch.gain_db is not None:
            gains[a] = 10 ** (branch.gain_db / 20) * fade
            rows[a] = frequency_shift(shaped, offset_hz, SYMBOL_RATE * sps, branch.carrier_phase) * gains[a]
        if es_n0_db is not None and branch.noise_db is not None:
            rows[a] = add_noise(rows[a], es_n0_db - branch.noise_db, sps, rng)
    return rows, gains


def adc_diversity_burst(frame, branches, centre_hz, delay=0.0, offset_hz=0.0, es_n0_db=None, rng=None,
                        fading=False, lead_symbols=0, tail_symbols=0):
    """The antennas of diversity_burst at 25.2 MS/s on the raster, float, one row per antenna."""
    rows, gains = diversity_burst(frame, branches, BACKEND_SPS, delay, offset_hz, es_n0_db, rng, fading,
                                  lead_symbols, tail_symbols)
    return np.stack([to_adc_rate(row, centre_hz) for row in rows]), gains


# ADC rate

def interpolator_taps(factor, taps_per_phase=16, beta=8.0):
    """Kaiser-windowed sinc for upsampling by `factor`, cut-off at half the input rate."""
    length = factor * taps_per_phase
    n = np.arange(length) - (length - 1) / 2
    return np.sinc(n / factor) * np.kaiser(length, beta)


def upsample(signal, factor, taps_per_phase=16):
    """Polyphase interpolation by an integer factor, unit gain, delay compensated."""
    taps = interpolator_taps(factor, taps_per_phase)
    signal = np.asarray(signal, dtype=complex)
    out = np.zeros((signal.size + taps_per_phase, factor), dtype=complex)
    for phase in range(factor):
        branch = taps[phase::factor]
        out[:signal.size + branch.size - 1, phase] = np.convolve(signal, branch)
    out = out.reshape(-1)
    skip = (taps.size - 1) // 2
    return out[skip:skip + signal.size * factor]


def channel_centre(index):
    """Centre frequency of raster index `index` (0 is DC, negative below)."""
    centre = index * CHANNEL_RASTER
    if not -CENTRE_LIMIT <= centre < CENTRE_LIMIT:
        raise ValueError("centre outside the tuning span")
    return centre


def to_adc_rate(baseband, centre_hz, rate_in=BACKEND_RATE, phase=0.0):
    """Upsample a channel baseband to 25.2 MS/s and move it to centre_hz.

    The result is float. A test scales and rounds it to 16-bit ADC words.
    """
    if centre_hz % CHANNEL_RASTER:
        raise ValueError("centre not on the 25 kHz raster")
    factor = int(round(ADC_RATE / rate_in))
    if factor * rate_in != ADC_RATE:
        raise ValueError("input rate must divide 25.2 MS/s")
    return frequency_shift(upsample(baseband, factor), centre_hz, ADC_RATE, phase)


def quantize_adc(signal, full_scale, bits=16):
    """Round to signed ADC words, saturating, as an (n, 2) int array of I and Q."""
    limit = 2 ** (bits - 1)
    scaled = np.asarray(signal) / full_scale * (limit - 1)
    words = np.stack([np.round(scaled.real), np.round(scaled.imag)], axis=1)
    return np.clip(words, -limit, limit - 1).astype(np.int64)


def adc_burst(frame, centre_hz, delay=0.0, offset_hz=0.0, es_n0_db=None, rng=None,
              carrier_phase=0.0, lead_symbols=0, tail_symbols=0):
    """A frame at 25.2 MS/s on the raster, float.

    Noise is added at 42 kS/s before upsampling, so it fills the channel's
    ±21 kHz and Es/N0 keeps its meaning in the channel.
    """
    baseband = burst(frame, BACKEND_SPS, delay, offset_hz, es_n0_db, rng, carrier_phase,
                     lead_symbols, tail_symbols)
    return to_adc_rate(baseband, centre_hz)


# Adjacent-channel source and the channel-filter boundary of two channels (canceller float study)

# The source transmitter's pulse: the RRC of the burst truncated to SOURCE_SPAN symbols with no
# window, so its spectrum has the sidelobes of the truncation that the canceller is there to remove
SOURCE_SPAN = 6
# The streams are made at 840 kS/s, 80 samples a symbol, where 150 ADC words are 5 samples, so the
# CIC by 150 is the FIR of five boxes of 5 samples followed by a decimation by 5 to 168 kS/s, as
# in the front end, and +-25 kHz with the burst's band lies far from any alias
WIDE_SPS = 80
WIDE_RATE = SYMBOL_RATE * WIDE_SPS
CIC_BOX = 5
CIC_STAGES = 5
CF_DECIM = 4
# Channel-filter output limits and the block normalization (Design specification, Front end)
NORM_BLOCK = 16
CF_MIN = -262144
CF_MAX = 262079
MANT_MAX = 2047
MAX_EXPONENT = 7
NCO_WORDS = 600          # ADC words per period of 42 kS/s
NCO_MODULUS = 2 ** 32
EMISSION_SEED = 25000
EMISSION_SYMBOLS = 20000


def shape_fast(symbols, sps=WIDE_SPS, delay=0.0, span=RRC_SPAN, alpha=RRC_ALPHA, window=True):
    """`shape` by a polyphase filter, for long streams at a high rate.

    Symbol k peaks at sample (k + span/2 + delay) * sps, as in `shape`. The RRC is
    truncated to |t| <= span/2 and, with `window`, weighted by the Hann window of
    `shape`, whose result this equals to rounding. Without it the truncation is
    a plain cut, the source transmitter's pulse.
    """
    from scipy import signal as scipy_signal

    symbols = np.asarray(symbols, dtype=complex)
    half = span / 2
    taps, start = pulse_taps(sps, delay, span, alpha, window)
    total = int(np.ceil((symbols.size - 1 + span + delay) * sps)) + 1
    full = scipy_signal.upfirdn(taps, symbols, up=sps)
    out = np.zeros(total, dtype=complex)
    low, high = max(start, 0), min(start + full.size, total)
    out[low:high] = full[low - start:high - start]
    assert half > 0
    return out


def pulse_taps(sps, delay, span, alpha=RRC_ALPHA, window=True):
    """The pulse as an FIR on the sample grid of a symbol that peaks at (span/2 + delay) * sps,
    and the sample index of its first tap."""
    half = span / 2
    centre = (half + delay) * sps
    whole = int(np.floor(centre))
    m = np.arange(-int(np.ceil(half * sps)) - 1, int(np.ceil(half * sps)) + 2)
    t = (m - (centre - whole)) / sps
    inside = np.abs(t) <= half
    taps = np.where(inside, rrc_pulse(t, alpha), 0.0)
    if window:
        taps *= np.where(inside, 0.5 + 0.5 * np.cos(np.pi * t / half), 0.0)
    return taps, whole + int(m[0])


def source_pulse(t, span=SOURCE_SPAN, alpha=RRC_ALPHA):
    """The source transmitter's pulse at t symbols: the RRC cut to |t| <= span/2, no window."""
    t = np.asarray(t, dtype=float)
    return np.where(np.abs(t) <= span / 2, rrc_pulse(t, alpha), 0.0)


def cic_taps():
    """The five-stage CIC by 150 as an FIR at 840 kS/s (five boxes of 5 samples), unit DC gain."""
    taps = np.ones(CIC_BOX)
    for _ in range(CIC_STAGES - 1):
        taps = np.convolve(taps, np.ones(CIC_BOX))
    return taps / taps.sum()


def channel_filter_taps():
    """CF_COEF with the 2**-20 scale of the front end (DC gain 1,060,820 / 2**20)."""
    return np.array(lrx_tables.CF_COEF, dtype=float) / 2 ** 20


# Group delay from a wide sample to the boundary, in wide samples: the CIC (10) and the FIR (47.5
# samples of 168 kS/s), less the phase of the decimations (sample 4 of 5 and output 3 of 4)
BOUNDARY_DELAY_WIDE = (CIC_BOX * CIC_STAGES - CIC_STAGES) / 2 + (len(lrx_tables.CF_COEF) - 1) / 2 * CIC_BOX \
    - (CIC_BOX - 1) - (CF_DECIM - 1) * CIC_BOX


def to_boundary(wide, shift_hz=0.0):
    """A 840 kS/s stream moved by shift_hz, through the CIC and the channel filter, at 42 kS/s.

    Output p is the filter output of CIC sample 4p + 3, itself wide sample 5(4p + 3) + 4, so
    a pulse that peaks at wide sample w peaks at period (w + BOUNDARY_DELAY_WIDE) / 20.
    """
    from scipy import signal as scipy_signal

    wide = np.asarray(wide, dtype=complex)
    if shift_hz:
        wide = frequency_shift(wide, shift_hz, WIDE_RATE)
    cic = scipy_signal.fftconvolve(wide, cic_taps())[:wide.size][CIC_BOX - 1::CIC_BOX]
    return scipy_signal.fftconvolve(cic, channel_filter_taps())[:cic.size][CF_DECIM - 1::CF_DECIM]


def boundary_symbol_delay():
    """Symbols from a pulse's peak at the wide rate to its peak at the boundary."""
    return BOUNDARY_DELAY_WIDE / WIDE_SPS


def nco_increment(centre_hz):
    """PHASE_INC of a channel centred at centre_hz."""
    return int(round(centre_hz / ADC_RATE * NCO_MODULUS)) % NCO_MODULUS


def nco_difference_hz(source_centre_hz, victim_centre_hz):
    """Frequency at which a source appears in the victim's band: the difference of the two tuners,
    600 * (inc_s - inc_v) words of phase a period, which is the rotation of the canceller."""
    difference = (nco_increment(source_centre_hz) - nco_increment(victim_centre_hz)) % NCO_MODULUS
    if difference >= NCO_MODULUS // 2:
        difference -= NCO_MODULUS
    return difference * ADC_RATE / NCO_MODULUS


def adjacent_emission_dbc(span=SOURCE_SPAN, side=1, symbols=EMISSION_SYMBOLS, seed=EMISSION_SEED):
    """The source pulse's emission into the adjacent channel, in dBc.

    Random unit D8PSK symbols shaped with the source pulse go through the CIC and
    the channel filter of their own channel and, moved by side * 25 kHz, of the
    adjacent channel. The figure is the power of the adjacent channel's filter
    output over that of the own channel's, both taken away from the ends.
    """
    rng = np.random.default_rng(seed)
    wide = shape_fast(np.exp(1j * np.pi / 4 * rng.integers(0, SECTORS, symbols)), span=span, window=False)
    own = to_boundary(wide)
    adjacent = to_boundary(wide, side * CHANNEL_RASTER)
    edge = 4 * (span + 8)
    inner = slice(edge, -edge)
    return 10 * np.log10(np.mean(np.abs(adjacent[inner]) ** 2) / np.mean(np.abs(own[inner]) ** 2))


def block_normalize(values):
    """The channel-filter output rounding, clamp and block normalization of the front end.

    `values` are the filter outputs of one lane at periods 0, 1, ... (a multiple of 16
    of them). Blocks are the 16 periods with the same p // 16, and every sample leaves with
    its block's exponent, the smallest for which the block's extremes fit 12 bits after the
    rounding shift. The normalization's own delay of 16 periods is left out. Returns the I
    and Q mantissas and the exponent of every sample.
    """
    values = np.asarray(values, dtype=complex)
    if values.size % NORM_BLOCK:
        raise ValueError("a whole number of blocks")
    lanes = [np.clip(np.round(part), CF_MIN, CF_MAX).astype(np.int64).reshape(-1, NORM_BLOCK)
             for part in (values.real, values.imag)]
    high = np.array([MANT_MAX] + [2 ** (e + 11) - 2 ** (e - 1) - 1 for e in range(1, MAX_EXPONENT + 1)])
    low = np.array([-MANT_MAX - 1] + [-2 ** (e + 11) - 2 ** (e - 1) for e in range(1, MAX_EXPONENT + 1)])
    top = np.maximum(0, np.maximum(lanes[0].max(axis=1), lanes[1].max(axis=1)))
    bottom = np.minimum(0, np.minimum(lanes[0].min(axis=1), lanes[1].min(axis=1)))
    fits = (top[:, None] <= high[None, :]) & (bottom[:, None] >= low[None, :])
    exponent = np.argmax(fits, axis=1)
    shift = exponent[:, None]
    half = np.where(shift > 0, 1 << np.maximum(shift - 1, 0), 0)
    mant_i, mant_q = ((lane + half) >> shift for lane in lanes)
    return mant_i.reshape(-1), mant_q.reshape(-1), np.repeat(exponent, NORM_BLOCK)


def denormalize(mant_i, mant_q, exponent):
    """The boundary value mantissa * 2**exponent of normalized samples."""
    scale = 2.0 ** np.asarray(exponent)
    return (np.asarray(mant_i) + 1j * np.asarray(mant_q)) * scale


@dataclass
class Placed:
    """A burst on the boundary: its frame, where its first ramp symbol starts (in symbols from
    period 0, before the pulse's half span), timing phase, offset, carrier phase per antenna
    and level in dB against the stream's unit amplitude."""

    frame: Frame
    start: float
    offset_hz: float = 0.0
    phases: tuple = (0.0,)
    level_db: float = 0.0


def wide_burst(placed, total, span, window, antenna):
    """One antenna's 840 kS/s waveform of a placed burst in a stream of `total` wide samples."""
    whole = int(np.floor(placed.start))
    shaped = shape_fast(placed.frame.symbols(), WIDE_SPS, placed.start - whole, span, RRC_ALPHA, window)
    out = np.zeros(total, dtype=complex)
    first = whole * WIDE_SPS
    size = min(shaped.size, total - first)
    out[first:first + size] = shaped[:size]
    n = np.arange(total)
    rotation = np.exp(1j * (2 * np.pi * placed.offset_hz * n / WIDE_RATE + placed.phases[antenna]))
    return out * rotation * 10 ** (placed.level_db / 20)


def wide_noise(total, es_n0_db, rng):
    """White noise at 840 kS/s for Es/N0 against unit symbols, so its density in the channel is that of
    `add_noise` at 4 samples a symbol."""
    variance = WIDE_SPS / 10 ** (es_n0_db / 10)
    return (rng.normal(size=total) + 1j * rng.normal(size=total)) * np.sqrt(variance / 2)


def adjacent_streams(periods, victim, source, side, es_n0_db, amplitude, rng, antennas=1,
                     source_span=SOURCE_SPAN, source_noise=True):
    """The channel-filter boundary of a victim channel and its adjacent source channel.

    `victim` and `source` are Placed bursts (None for none), `side` +1 puts the source
    25 kHz above the victim and -1 below. The victim's boundary is its own burst (the
    RRC of `shape`, span 16 with the Hann window), the source's leakage and white noise of
    Es/N0 `es_n0_db` against the victim's unit symbols, all through the CIC and the
    victim's channel filter. The source's boundary is its own burst (the cut RRC of
    `source_span` symbols) and, with `source_noise`, noise of the same density, through its
    own filter. The source's burst appears in the victim's band at the difference of the two
    tuners (nco_difference_hz), which the canceller's rotation follows. Every value is scaled
    by `amplitude` (boundary LSB per unit symbol amplitude of the victim). Each antenna has
    the bursts with its own carrier phase (Placed.phases) and its own noise.

    Returns a dict of (antennas, periods) arrays: "victim" (the sum), its parts "signal",
    "leakage" and "noise", "source", and the normalized "victim_norm" and "source_norm" as
    (mant_i, mant_q, exponent) per antenna, with "shift_hz" the frequency of the source in
    the victim's band.
    """
    periods = -(-periods // NORM_BLOCK) * NORM_BLOCK
    # enough wide samples for every output period and the filters' delay
    total = (periods + 8) * CF_DECIM * CIC_BOX
    shift_hz = nco_difference_hz(side * CHANNEL_RASTER, 0.0)
    names = ("signal", "leakage", "noise", "source")
    out = {name: np.zeros((antennas, periods), dtype=complex) for name in names}
    for a in range(antennas):
        if victim is not None:
            out["signal"][a] = to_boundary(wide_burst(victim, total, RRC_SPAN, True, a))[:periods]
        out["noise"][a] = to_boundary(wide_noise(total, es_n0_db, rng))[:periods]
        if source is not None:
            wide = wide_burst(source, total, source_span, False, a)
            out["leakage"][a] = to_boundary(wide, shift_hz)[:periods]
            out["source"][a] = to_boundary(wide)[:periods]
        if source_noise:
            out["source"][a] += to_boundary(wide_noise(total, es_n0_db, rng))[:periods]
    for name in names:
        out[name] *= amplitude
    out["victim"] = out["signal"] + out["leakage"] + out["noise"]
    out["victim_norm"] = [block_normalize(row) for row in out["victim"]]
    out["source_norm"] = [block_normalize(row) for row in out["source"]]
    out["shift_hz"] = shift_hz
    return out
