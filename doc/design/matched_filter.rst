Matched filter
==============

The matched filter is the first unit of the back end. It takes the
channel-filter samples of all sixteen channels and filters each channel with
the 33-tap root-raised-cosine ``MF_COEF`` (roll-off 0.6, 4 samples per
symbol). Every sample carries two lanes, antenna A in lane 0 and antenna B in
lane 1, and each lane has its own complex MAC. The two MACs are shared by all
channels, run in lockstep on the same coefficient read and spend 33 cycles on
a sample, one tap per cycle, which fits in the 40-cycle minimum spacing of the
input. The history of every channel is kept in a single-port RAM whose word
holds both lanes.

Because the front end normalizes each lane in blocks, an exponent can change
inside the 33-sample span of the filter, and the two lanes have unrelated
exponents. Before the MAC, every history sample of a lane is therefore
aligned to the largest exponent of that lane in the span, and each output lane
carries its own exponent. A noisy or strong antenna thus never costs the other
one resolution.

Ports
-----

==========  =========  ===========  ====================================================
Port        Direction  Type         Meaning
==========  =========  ===========  ====================================================
i_clk       in         1 bit        360 MHz clock
i_rst_n     in         1 bit        Synchronous reset, active low
i_enable    in         chan_mask_t  Channel enables, a rising bit empties that history
i_valid     in         1 bit        Input sample present
i_sample    in         cf_sample_t  Channel, period, and exponent, i, q of each lane
o_valid     out        1 bit        Output sample present, no ready
o_sample    out        mf_sample_t  Channel, period, and exponent, i, q of each lane
==========  =========  ===========  ====================================================

Two input valid cycles must be at least 40 cycles apart
(``BOUNDARY_MIN_SPACING``), whatever their channels. Samples of the same
channel may come back to back at that spacing. The output follows every input
sample after exactly 41 cycles, so the outputs have the spacing of the inputs.
The output carries the channel and the period index of its input sample.

Arithmetic
----------

Each channel ``c`` has a write pointer, a fill count and a pending-clear flag:

================  =====  ==========================================================
Register          Width  Meaning
================  =====  ==========================================================
``wptr_r[c]``     6      Next history entry, modulo 64
``fill_r[c]``     6      History entries written, 0 to 33
``clear_r[c]``    1      A rising enable was seen and the history is still to be emptied
================  =====  ==========================================================

Reset clears all three. ``clear_r[c]`` is set by a rising ``i_enable[c]``. The
rule is that when ``i_enable[c]`` is high in cycle ``x`` and was low in cycle
``x-1``, every sample of channel ``c`` that arrives in cycle ``x`` or later
starts from an empty history. A history word holds both lanes, each as
exponent, I mantissa and Q mantissa (27 bits), lane 0 in the low half. The
pointer, the fill count and the clear are common to both lanes. For a sample
with exponent ``e`` and mantissas ``m`` in each lane:

::

   fill = clear ? 0 : fill;  clear = 0
   pos = wptr
   hist[pos] = ((e, m.I, m.Q) of lane 0, (e, m.I, m.Q) of lane 1)
   wptr = (wptr + 1) mod 64
   fill = min(fill + 1, 33)

Tap ``k`` (``k = 0..32``) is the sample ``k`` steps back,
``h_k = hist[(pos - k) mod 64]``, and only taps with ``k < fill`` are present.
Absent taps count as zero and do not take part in the exponent. Then, for
each lane on its own, and for I and Q alike:

::

   emax = max of e_k over the present taps
   s_k  = emax - e_k
   a_k  = (s_k == 0) ? m_k : (m_k + 2**(s_k - 1)) >>> s_k      (present taps)
   a_k  = 0                                                    (absent taps)
   acc  = sum over k = 0..32 of MF_COEF[k] * a_k
   out  = saturate((acc + 2**13) >>> 14, -32768, 32767)

where ``>>>`` is an arithmetic shift that rounds toward minus infinity. The
aligned mantissas stay within 12 bits. Each output lane is ``(emax, out.I,
out.Q)`` of that lane, so its value is ``out * 2**emax`` in units of ``2**-14``
of the input scale, and the output carries the channel and period of the
input.

A lane whose 33 present taps are all zero gives exactly zero. A disabled
antenna reaches the matched filter as zero words, so its lane is zero from the
33rd sample after its last non-zero word on.

The sum of the magnitudes of ``MF_COEF`` is 148,957, so even a full-scale input
with the worst sign pattern gives at most 18,620 and never saturates. A
full-scale tone at 0 Hz gives about ``2047 * 112245 / 16384 = 14024``. The
group delay of the filter is 16 samples, so the output that carries period
``p`` is centred on the input of period ``p - 16`` of its channel.

Pipeline
--------

The unit handles one sample at a time. With the input valid in cycle ``t``:

======================  ============================================================
Cycle                   Step
======================  ============================================================
``t+1``                 History write, pointer, fill count and exponent history update
``t+2``                 Exponents present in the span, per lane
``t+3``                 Largest exponent ``emax`` of each lane
``t+2`` to ``t+34``     History reads of taps 0 to 32
``t+4`` to ``t+36``     Alignment of both lanes
``t+5`` to ``t+37``     Products, four multipliers on one coefficient
``t+6`` to ``t+38``     Accumulation
``t+39``, ``t+40``      Rounding, then saturation
``t+41``                ``o_valid``
======================  ============================================================

The RAM port is busy from ``t+1`` to ``t+34``, so the next sample (written in
``t+41`` at the earliest) never meets it. The exponents of the last 33 samples
of every channel and lane are also kept in registers (2 x 16 x 33 x 3 bits),
so that both values of ``emax`` are known before the first tap leaves the RAM.
The latency is 41 cycles, as in release 1.0.

The history RAM holds 16 x 64 words of 54 bits (``lrx_ram_sp``), with channel
``c`` at addresses ``64*c`` to ``64*c + 63``. No macro is 54 bits wide, so the
wrapper places two ``fakeram7_2048x39`` macros side by side, where the
single-antenna filter needed one.

Assertions
----------

The module checks that input valids are at least 40 cycles apart, that a new
sample never starts while the previous one is still reading or accumulating,
that the job channel and both values of ``emax`` are held until the output
leaves, that no present tap reads an entry that was not written since the
channel's history was last emptied (a simulation-only written map), that every
present tap has an exponent not above its lane's ``emax``, that the aligned
mantissas fit 12 bits and that the output spacing is at least 40 cycles. For
each lane it also checks that the exponent read from the RAM equals the one in
the exponent registers for the same tap, so both lanes come from one channel
and one address, and that a lane whose span is all zero gives exactly zero.

Tests
-----

The unit test compares every output with the bit-true model and with a
reference written from this section. Antenna B is first silent, as in
release 1.0, then carries its own random words and block exponents, silence
or a strong tone, per channel. The power step and the full-scale run are done
on each lane, and antenna B falls silent in mid-stream to check that its lane
drains to exact zeros.
