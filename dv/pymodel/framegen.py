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
