"""Floating-point model of the adjacent-channel interference canceller.

It follows the Design specification, section Adjacent-channel interference
canceller, without quantization of the signal path: the taps, the leakage, the
rotation and the error are complex floats, the rotation is the exact
exp(+j*phi) of the phase difference, and the tap update is the normalized LMS
step with the power-of-two normalization 2**(2*emax) and the same scale as the
bit-true update, so a step register value means the same number in both:

    w[j]  += es * conj(Y_k) * 2**(NORM_UP - TAP_FRAC - 2*emax - step)

with Y_k = y_k * 2**e_k, where the bit-true tap is w * 2**TAP_FRAC. The clamps
of the specification (leakage, output, error and taps) are kept, because they
are part of the algorithm rather than of its word lengths. The control path
(symbol ring, usable set, ready, squelch, block decisions, clears, rise
detector) is the specification's own integer logic, so the float model takes
the same decisions as the bit-true model on the same input.

Two drivers use it: `run_stream` on a given stream of boundary samples, symbol
tokens and victim states (the cross-check against the bit-true model), and
`cancel_in_receiver`, which feeds it the float receiver's own source symbols
and closes the loop through the float receiver's view of the victim's squelch
and frame sync (the float study).
"""

import math
import pathlib
import re
from dataclasses import dataclass, field, fields, replace
from typing import NamedTuple

import numpy as np

ROOT = pathlib.Path(__file__).resolve().parents[2]
PACKAGE = ROOT / "rtl/pkg/lrx_pkg.sv"
REGISTERS = ROOT / "scripts/gen_regs.py"

PERIOD_MOD = 256
NCO_WORDS = 600
PHASE_MOD = 2 ** 32
EXP_MAX = 7
MANT_MIN, MANT_MAX = -2048, 2047
LEAK_LIMIT = 2 ** 20 - 1
LM_MIN, LM_MAX = -2 ** 15, 2 ** 15 - 1
ES_LIMIT = 2 ** 23
BLOCK = 16
ACQUIRE_HOLD = 16


@dataclass
class Settings:
    """The constants (lrx_pkg CANCEL_*) and the step registers (CANCEL_STEP) of the canceller.

    `rise` is a study switch: False leaves out the rise detector (never a rise).
    """

    taps: int = 48            # N
    lead: int = 40            # J0
    delay: int = 48           # D
    slots: int = 16
    ready_lag: int = 4
    replay_wait: int = 8      # K
    tap_w: int = 32
    tap_frac: int = 36
    leak_guard: int = 8
    norm_up: int = 6
    rise_delta: int = 768
    rise_hold: int = 80
    rise_warmup: int = 64
    fast: int = 5
    slow: int = 10
    rise: bool = True
    # Step rule. "acquire" reads the victim's acquisition (burst start to acquisition point), frame
    # sync and rise hold. "squelch", the first version of the specification, read the victim's
    # squelch in place of the acquisition, which leakage can hold open, and is kept for the study.
    rule: str = "acquire"

    @property
    def tap_limit(self):
        """Largest tap magnitude per part, in tap units."""
        return (2 ** (self.tap_w - 1) - 1) / 2 ** self.tap_frac

    def step_scale(self, step):
        """2**(NORM_UP - TAP_FRAC - step): the update is this times es * conj(Y) / 2**(2*emax)."""
        return 2.0 ** (self.norm_up - self.tap_frac - step)

    @classmethod
    def from_design(cls, **changes):
        """The values of rtl/pkg/lrx_pkg.sv and the reset values of CANCEL_STEP in scripts/gen_regs.py."""
        names = {"taps": "CANCEL_TAPS", "lead": "CANCEL_LEAD", "delay": "CANCEL_DELAY", "slots": "CANCEL_SLOTS",
                 "ready_lag": "CANCEL_READY_LAG", "replay_wait": "CANCEL_REPLAY_WAIT", "tap_w": "CANCEL_TAP_W",
                 "tap_frac": "CANCEL_TAP_FRAC", "leak_guard": "CANCEL_LEAK_GUARD", "norm_up": "CANCEL_NORM_UP",
                 "rise_delta": "CANCEL_RISE_DELTA", "rise_hold": "CANCEL_RISE_HOLD",
                 "rise_warmup": "CANCEL_RISE_WARMUP"}
        text = PACKAGE.read_text()
        values = {}
        for key, name in names.items():
            found = re.search(rf"localparam\s+int\s+{name}\s*=\s*(\d+)\s*;", text)
            if found is None:
                raise ValueError(f"{name} not found in {PACKAGE}")
            values[key] = int(found.group(1))
        regs = REGISTERS.read_text()
        for key, name in (("fast", "FAST"), ("slow", "SLOW")):
            found = re.search(rf'\("{name}",\s*\d+,\s*\d+,\s*(\d+),', regs)
            if found is None:
                raise ValueError(f"CANCEL_STEP.{name} not found in {REGISTERS}")
            values[key] = int(found.group(1))
        values.update(changes)
        return cls(**values)


class Token(NamedTuple):
    """A symbol token as the canceller observes it.

    `arrival` is the compute period from which the token is in the ring (it was
    written before that compute), `period` the base index b, and `y` and `e` the
    complex mantissa and exponent of every antenna lane.
    """

    arrival: int
    period: int
    slip: int
    ready: int
    replay: bool
    squelch: bool
    burst_start: bool
    y: tuple
    e: tuple


def log_power(mantissa, exponent):
    """log_power() of lrx_pkg on a complex mantissa: 256 * (k + 2e) + f, 0 for a zero sample."""
    value = int(round(mantissa.real)) ** 2 + int(round(mantissa.imag)) ** 2
    if value == 0:
        return 0
    lead = value.bit_length() - 1
    fraction = ((value << 8) >> lead) & 0xFF
    return 256 * (lead + 2 * int(exponent)) + fraction


class RiseDetector:
    """The rise detector of one victim: s and f per antenna (4 fraction bits), count and hold."""

    def __init__(self, settings, antennas):
        self.settings = settings
        self.short = [0] * antennas
        self.slow = [0] * antennas
        self.count = [0] * antennas
        self.hold = 0

    def observe(self, mantissas, exponents, enabled=None):
        """Update with the input x(t) of every antenna (None for a disabled antenna) and return the hold."""
        cfg = self.settings
        rise = False
        for a, (x, e) in enumerate(zip(mantissas, exponents)):
            if enabled is not None and not enabled[a]:
                continue
            p = log_power(x, e)
            self.short[a] += ((p << 4) - self.short[a]) >> 2
            # during the warm-up the floor follows the short average
            if self.count[a] < cfg.rise_warmup:
                self.slow[a] = self.short[a]
            else:
                self.slow[a] += (self.short[a] - self.slow[a]) >> 6
            # count is the samples since the enable before this one
            if self.count[a] >= cfg.rise_warmup and (self.short[a] >> 4) > (self.slow[a] >> 4) + cfg.rise_delta:
                rise = True
            self.count[a] = min(self.count[a] + 1, cfg.rise_warmup)
        rise = rise and cfg.rise
        self.hold = cfg.rise_hold if rise else max(self.hold - 1, 0)
        return self.hold


@dataclass
class Output:
    """What one compute gave for one antenna: the output value (boundary units), its mantissa and
    exponent, the leakage estimate L (boundary units, 0 when not cancelled) and flags."""

    value: complex
    mantissa: complex
    exponent: int
    leakage: complex = 0j
    cancelled: bool = False
    referenced: bool = False
    saturated: bool = False


class Canceller:
    """One victim channel's canceller with its antennas, driven one compute at a time.

    The driver writes tokens of the source channel with `write_token` in the order they
    arrive, calls `observe` with every input sample x(t) of the victim and then `compute`
    for the compute period t, which returns the outputs of period t + 1 from the delayed
    sample of period t + 1 - D.
    """

    def __init__(self, settings, antennas=1):
        self.cfg = settings
        self.antennas = antennas
        self.rise = RiseDetector(settings, antennas)
        self.clear_taps()
        self.ring = [None] * settings.slots
        self.first = True
        self.cancelled = [False] * antennas
        # burst-start tracking: the source's newest burst-start token and the victim's applied toggle
        self.start_toggle = 0
        self.start_ready = 0
        self.applied = 0
        self.retune = False
        self.acquire_hold = 0
        self.updates = 0
        self.norm_log = []

    def clear_taps(self):
        self.w = np.zeros((self.antennas, self.cfg.taps), dtype=complex)
        self.phi = 0

    def write_token(self, token):
        slot = ((token.period - token.slip) % PERIOD_MOD >> 2) % self.cfg.slots
        self.ring[slot] = token
        if token.burst_start:
            self.start_toggle ^= 1
            self.start_ready = token.ready % PERIOD_MOD

    def request_retune(self):
        """A write to the phase increment of the victim or its source: clear at the next compute."""
        self.retune = True

    def observe(self, mantissas, exponents, enabled=None):
        return self.rise.observe(mantissas, exponents, enabled)

    def usable(self, n, c):
        """Ring entries usable for the delayed sample n in compute c, with their tap indices."""
        cfg = self.cfg
        entries = []
        for token in self.ring:
            if token is None or not token.squelch:
                continue
            q = (token.period - token.slip) % PERIOD_MOD
            j = (n + cfg.lead - q) % PERIOD_MOD
            if j < cfg.taps and (c - token.ready) % PERIOD_MOD < 128:
                entries.append((j, token))
        return entries

    def compute(self, c, x, ex, slow_state, dinc, active=True, acquiring=False):
        """The compute of period c on the delayed sample x (complex mantissas) with exponents ex.

        `slow_state` is the victim's squelch or frame sync activity as the step rule reads it,
        `dinc` is inc[source] - inc[victim] and `active` whether the pairing is active.
        `acquiring` is the victim's acquisition flag, which holds the slow step for 16 more
        computes; a driver may also fold it into `slow_state`, without the hold.
        Returns one Output per antenna.
        """
        cfg = self.cfg
        m = c + 1
        n = m - cfg.delay
        if self.retune:
            self.clear_taps()
            self.retune = False
        if not active:
            # an inactive pairing keeps its taps clear and follows the source's toggle
            self.clear_taps()
            self.applied = self.start_toggle
        elif self.start_toggle != self.applied and (c - self.start_ready) % PERIOD_MOD < 128:
            self.clear_taps()
            self.applied = self.start_toggle
        entries = self.usable(n, c) if active else []
        if m % BLOCK == 0 or self.first:
            self.cancelled = [active and ex[a] < EXP_MAX and bool(entries) for a in range(self.antennas)]
            self.first = False
        acquisition = acquiring or self.acquire_hold > 0
        self.acquire_hold = ACQUIRE_HOLD if acquiring else max(self.acquire_hold - 1, 0)
        step = cfg.slow if (slow_state or acquisition or self.rise.hold > 0) else cfg.fast
        turn = self.phi / PHASE_MOD
        r = complex(math.cos(2 * math.pi * turn), math.sin(2 * math.pi * turn))
        outputs = []
        for a in range(self.antennas):
            xa, ea = complex(x[a]), int(ex[a])
            if not (self.cancelled[a] and ea < EXP_MAX):
                outputs.append(Output(xa * 2.0 ** ea, xa, ea))
                continue
            out = Output(0j, 0j, ea + 1, cancelled=True, referenced=bool(entries))
            js = np.array([j for j, _ in entries], dtype=np.int64)
            ys = np.array([t.y[a] for _, t in entries], dtype=complex)
            es_ = np.array([t.e[a] for _, t in entries], dtype=np.int64)
            big = ys * np.exp2(es_)
            leak = complex(np.dot(self.w[a, js], big)) if entries else 0j
            leak = complex(min(max(leak.real, -LEAK_LIMIT), LEAK_LIMIT), min(max(leak.imag, -LEAK_LIMIT), LEAK_LIMIT))
            rotated = leak * r
            lm = rotated / 2.0 ** ea
            lm = complex(min(max(lm.real, LM_MIN), LM_MAX), min(max(lm.imag, LM_MIN), LM_MAX))
            d = xa - lm
            h = d / 2
            clamped = complex(min(max(h.real, MANT_MIN), MANT_MAX), min(max(h.imag, MANT_MIN), MANT_MAX))
            out.saturated = clamped != h
            out.mantissa = clamped
            out.value = clamped * 2.0 ** (ea + 1)
            out.leakage = lm * 2.0 ** ea
            outputs.append(out)
            if entries:
                big_e = d * 2.0 ** ea
                es = big_e * r.conjugate()
                es = complex(min(max(es.real, -ES_LIMIT), ES_LIMIT - 1), min(max(es.imag, -ES_LIMIT), ES_LIMIT - 1))
                emax = int(es_.max())
                scale = cfg.step_scale(step) / 4.0 ** emax
                w = self.w[a, js] + es * np.conj(big) * scale
                limit = cfg.tap_limit
                self.w[a, js] = np.clip(w.real, -limit - 2 ** -cfg.tap_frac, limit) + 1j * np.clip(
                    w.imag, -limit - 2 ** -cfg.tap_frac, limit)
                self.updates += 1
                self.norm_log.append(float(np.sum(np.abs(ys) ** 2 * 4.0 ** (es_ - emax))))
        self.phi = (self.phi + NCO_WORDS * dinc) % PHASE_MOD
        return outputs


def run_stream(settings, victim, tokens, slow_states, dinc, antennas=1, active=True, retunes=(),
               enabled=None, slow_log=None):
    """The canceller on a given stream, for the cross-check against the bit-true model.

    `victim[a]` is (mant_i, mant_q, exponent) of antenna a at periods 0 .. T-1 (the
    victim's enable is at period 0), `tokens` the source's Tokens in arrival order,
    `slow_states[c]` the victim's squelch or frame-sync activity read by the compute of
    period c, `dinc` the increment difference and `retunes` the compute periods before
    which a retune clear is pending. Returns the outputs of periods 0 .. T-1 as (mant_i,
    mant_q, exponent) per antenna, in floats, and the leakage estimate in boundary units.
    """
    periods = len(victim[0][0])
    unit = Canceller(settings, antennas)
    x = np.array([np.asarray(v[0], float) + 1j * np.asarray(v[1], float) for v in victim])
    e = np.array([np.asarray(v[2], np.int64) for v in victim])
    out_m = np.zeros((antennas, periods), dtype=complex)
    out_e = np.zeros((antennas, periods), dtype=np.int64)
    leak = np.zeros((antennas, periods), dtype=complex)
    pending = sorted(tokens, key=lambda t: t.arrival)
    retunes = set(retunes)
    k = 0
    stored = None
    for t in range(periods):
        # the output of period t leaves, then x(t) enters and the output of t + 1 is computed
        if stored is not None:
            for a in range(antennas):
                out_m[a, t], out_e[a, t], leak[a, t] = stored[a].mantissa, stored[a].exponent, stored[a].leakage
        while k < len(pending) and pending[k].arrival <= t:
            unit.write_token(pending[k])
            k += 1
        if t in retunes:
            unit.request_retune()
        unit.observe(x[:, t], e[:, t], enabled)
        n = t + 1 - settings.delay
        xn = x[:, n] if n >= 0 else np.zeros(antennas, complex)
        en = e[:, n] if n >= 0 else np.zeros(antennas, np.int64)
        stored = unit.compute(t, xn, en, bool(slow_states[t]), dinc, active)
        if slow_log is not None:
            slow_log.append(bool(slow_states[t]) or unit.rise.hold > 0)
    return out_m, out_e, leak


# Source symbols of the float receiver as tokens

def lane_exponents(cf_exponent):
    """The matched filter's lane exponent of every output: the largest boundary exponent of its 33 taps."""
    cf_exponent = np.asarray(cf_exponent, dtype=np.int64)
    padded = np.concatenate([np.zeros(32, dtype=np.int64), cf_exponent])
    windows = np.lib.stride_tricks.sliding_window_view(padded, 33)
    return windows.max(axis=1)


def symbol_lanes(values, bases, mf_exponent):
    """Mantissa and exponent of interpolated symbols as the timing unit forms them.

    `values` are the float symbols in matched-filter units (out * 2**emax of the bit-true
    filter), `bases` their base periods and `mf_exponent` the lane exponents. The exponent
    is the largest of the four support samples, one more when the mantissa would not fit
    16 bits.
    """
    bases = np.asarray(bases, dtype=np.int64)
    support = np.stack([mf_exponent[np.clip(bases + k, 0, mf_exponent.size - 1)] for k in (-1, 0, 1, 2)])
    exponent = support.max(axis=0)
    y = np.asarray(values, dtype=complex) / 2.0 ** exponent
    over = (np.maximum(np.abs(np.round(y.real)), np.abs(np.round(y.imag))) > 32767) & (exponent < EXP_MAX)
    exponent = exponent + over
    return np.asarray(values, dtype=complex) / 2.0 ** exponent, exponent


def burst_tokens(settings, fire, bases, lanes, squelch):
    """Tokens of one source burst from the float receiver.

    `fire` is the burst start period P0, `bases` the symbols' base periods, `lanes` a list per
    antenna of (mantissas, exponents) and `squelch[p]` the source's squelch state as its burst
    detector left it after sample p. A replayed token arrives after the acquisition, a real-time
    one after its last support sample b + 2.
    """
    bases = np.asarray(bases, dtype=np.int64)
    acquired = fire + 96
    due = acquired + settings.replay_wait
    tokens = []
    slip = 0
    for k, b in enumerate(bases.tolist()):
        if k:
            slip += b - bases[k - 1] - 4
        replay = b + settings.ready_lag < due
        ready = due if replay else b + settings.ready_lag
        arrival = acquired + 1 if replay else b + 3
        sq = bool(squelch[b + 1]) if 0 <= b + 1 < len(squelch) else False
        tokens.append(Token(arrival, b, slip, ready, replay, sq, k == 0,
                            tuple(complex(lane[0][k]) for lane in lanes), tuple(int(lane[1][k]) for lane in lanes)))
    return tokens


# The float receiver's view of the victim, one output sample at a time

MF_TAPS = 33
MF_GAIN = 2.0 ** -14
SEARCH_LENGTH = 64
ACQUIRE = 96
# a search's last decision (symbol 63, base P0 - 16 + 252) is taken about three periods after its base
SEARCH_END = -16 + 4 * (SEARCH_LENGTH - 1) + 4


class VictimWatch:
    """The matched filter and burst detector of the float model (burst_detect_diversity), run
    sample by sample on the canceller's output so that the step rule can read the squelch and
    the frame sync's activity as they were after the previous output sample.

    The frame sync is not run here. Every burst start is taken to search for SEARCH_LENGTH
    symbols from its acquisition, and the burst start that falls on the victim's own ramp
    (`own_burst`, a range of sample indices) to hold a frame open until `frame_end` and then
    search SEARCH_LENGTH symbols more, as the float receiver finds that frame.
    """

    def __init__(self, lanes, enables, ramp_delta, squelch_open, squelch_close, squelch_hang=16,
                 noise_shift=8, own_burst=None, frame_end=None):
        import float_model as fm

        self.fm = fm
        self.coef = np.array(fm.MF_COEF, dtype=float)[::-1] * MF_GAIN
        self.lanes = lanes
        self.enables = enables
        self.history = np.zeros((lanes, MF_TAPS), dtype=complex)
        self.ramp_delta = ramp_delta
        self.squelch_open, self.squelch_close, self.squelch_hang = squelch_open, squelch_close, squelch_hang
        self.noise_shift = noise_shift
        self.h = [[0.0] * 3 for _ in range(lanes)]
        self.noise = [0.0] * lanes
        self.squelch = False
        self.armed = False
        self.below = 0
        self.calm = 0
        self.fires = []
        self.busy_until = -1
        self.busy_from = []
        self.acquiring = []
        self.own_burst = own_burst
        self.frame_end = frame_end
        self.n = -1
        self.mf = []

    def push(self, values):
        """One output sample (boundary units) of every lane."""
        fm = self.fm
        self.n += 1
        n = self.n
        self.history = np.roll(self.history, -1, axis=1)
        self.history[:, -1] = values
        mf = self.history @ self.coef
        self.mf.append(mf)
        first = min(e for e in self.enables if e is not None)
        if n < first:
            return
        enabled = [e is not None and n >= e for e in self.enables]
        count = [n - e if enabled[a] else 0 for a, e in enumerate(self.enables)]
        s = [0.0] * self.lanes
        logp = [0.0] * self.lanes
        for a in range(self.lanes):
            if not enabled[a]:
                self.h[a], self.noise[a] = [0.0] * 3, 0.0
                continue
            power = abs(mf[a]) ** 2
            logp[a] = math.log2(power) if power > 0 else 0.0
            s[a] = (logp[a] + sum(self.h[a])) / 4
            self.h[a] = [logp[a], self.h[a][0], self.h[a][1]]
        floors = list(self.noise)
        warm_a = [enabled[a] and count[a] >= fm.WARM_UP for a in range(self.lanes)]
        above_a = [warm_a[a] and s[a] > floors[a] + self.ramp_delta for a in range(self.lanes)]
        low_a = [s[a] <= floors[a] + self.ramp_delta / 2 for a in range(self.lanes)]
        warm, above = any(warm_a), any(above_a)
        low = all(low_a[a] or not warm_a[a] for a in range(self.lanes))
        open_level = any(enabled[a] and s[a] >= self.squelch_open for a in range(self.lanes))
        close_level = all(not enabled[a] or s[a] < self.squelch_close for a in range(self.lanes))
        if not self.squelch and open_level:
            self.squelch, self.below = True, 0
        elif self.squelch and close_level:
            self.below += 1
            if self.below >= max(self.squelch_hang, 1):
                self.squelch, self.below = False, 0
        elif self.squelch:
            self.below = 0
        for a in range(self.lanes):
            if not enabled[a]:
                continue
            if fm.SEED_START <= count[a] < fm.WARM_UP:
                self.noise[a] += logp[a] / (fm.WARM_UP - fm.SEED_START)
            elif warm_a[a] and not self.squelch:
                shift = self.noise_shift + (4 if above_a[a] else 0)
                self.noise[a] += (s[a] - self.noise[a]) / 2 ** shift
        fire = self.armed and above and self.calm == fm.CALM_SPELL
        if not warm:
            self.calm = fm.CALM_SPELL
        elif above:
            self.calm = 0
        elif low:
            self.calm = min(self.calm + 1, fm.CALM_SPELL)
        elif self.calm < fm.CALM_SPELL:
            self.calm = 0
        self.armed = False if fire else (self.armed or (warm and not self.squelch))
        if fire:
            self.fires.append(n)
            end = n + SEARCH_END
            if self.own_burst is not None and self.own_burst[0] <= n <= self.own_burst[1]:
                end = self.frame_end + 4 * SEARCH_LENGTH
            self.busy_from.append((n + ACQUIRE + 1, end))
            self.acquiring.append((n, n + ACQUIRE))

    def frame_active(self, n):
        """The frame sync searches or holds a frame open at the decisions of samples up to n."""
        return any(begin <= n <= end for begin, end in self.busy_from)

    def acquire_active(self, n):
        """The timing unit acquires a burst whose start fired at or before sample n."""
        return any(begin <= n <= end for begin, end in self.acquiring)

    def slow_state(self, n, rule):
        """The victim's part of the step rule after its output sample n."""
        if rule == "squelch":
            return self.squelch or self.frame_active(n)
        return self.acquire_active(n) or self.frame_active(n)


def cancel_in_receiver(settings, victim, tokens, dinc, watch, antennas=1, truth=None, record=None):
    """The canceller inside the float receiver, in the victim's sample index.

    `victim[a]` is (mant_i, mant_q, exponent) of antenna a, `tokens` the source Tokens
    from `burst_tokens`, `watch` a VictimWatch on the output. The output of the delayed
    sample n (which leaves D periods after x(n) entered) is returned at index n, so the
    receiver sees the stream without the delay. The step of the compute of sample n reads
    the watch after the output of sample n - 1 and the rise detector after x(n + D - 1).
    Returns the outputs (boundary units), the leakage estimates and, per sample, whether
    the slow step applied.
    """
    periods = len(victim[0][0])
    unit = Canceller(settings, antennas)
    x = np.array([np.asarray(v[0], float) + 1j * np.asarray(v[1], float) for v in victim])
    e = np.array([np.asarray(v[2], np.int64) for v in victim])
    out = np.zeros((antennas, periods), dtype=complex)
    leak = np.zeros((antennas, periods), dtype=complex)
    slow = np.zeros(periods, dtype=bool)
    pending = sorted(tokens, key=lambda t: t.arrival)
    k = 0
    delay = settings.delay
    zeros_m, zeros_e = np.zeros(antennas, complex), np.zeros(antennas, np.int64)
    for c in range(periods + delay - 1):
        while k < len(pending) and pending[k].arrival <= c:
            unit.write_token(pending[k])
            k += 1
        if c < periods:
            unit.observe(x[:, c], e[:, c])
        else:
            unit.observe(zeros_m, zeros_e)
        n = c + 1 - delay
        if n < 0:
            unit.compute(c, zeros_m, zeros_e, False, dinc)
            continue
        state = watch.slow_state(n - 1, settings.rule)
        slow[n] = state or unit.rise.hold > 0
        result = unit.compute(c, x[:, n], e[:, n], state, dinc)
        for a in range(antennas):
            out[a, n] = result[a].value
            leak[a, n] = result[a].leakage
        watch.push(out[:, n])
    if record is not None:
        record["norm"] = np.array(unit.norm_log)
        record["taps"] = unit.w.copy()
        record["updates"] = unit.updates
    return out, leak, slow
