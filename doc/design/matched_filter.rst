Matched filter
==============

The matched filter is the first unit of the back end. It takes the
channel-filter samples of all sixteen channels and filters each channel with
the 33-tap root-raised-cosine ``MF_COEF`` (roll-off 0.6, 4 samples per
symbol). One complex MAC is shared by all channels and spends 33 cycles on a
sample, one tap per cycle, which fits in the 40-cycle minimum spacing of the
input. The history of every channel is kept in a single-port RAM.

Because the front end normalizes in blocks, the exponent can change inside
the 33-sample span of the filter. Before the MAC, every history sample is
therefore aligned to the largest exponent in the span, and the output carries
that exponent.

Ports
-----

==========  =========  ===========  ====================================================
Port        Direction  Type         Meaning
==========  =========  ===========  ====================================================
i_clk       in         1 bit        360 MHz clock
i_rst_n     in         1 bit        Synchronous reset, active low
i_enable    in         chan_mask_t  Channel enables, a rising bit empties that history
i_valid     in         1 bit        Input sample present
i_sample    in         cf_sample_t  Channel, period, exponent, i, q
o_valid     out        1 bit        Output sample present, no ready
o_sample    out        mf_sample_t  Channel, period, exponent, i, q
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
starts from an empty history. The history words are exponent, I mantissa and
Q mantissa (27 bits). For a sample with exponent ``e`` and mantissas ``m``:

::

   fill = clear ? 0 : fill;  clear = 0
   pos = wptr
   hist[pos] = (e, m.I, m.Q)
   wptr = (wptr + 1) mod 64
   fill = min(fill + 1, 33)

Tap ``k`` (``k = 0..32``) is the sample ``k`` steps back,
``h_k = hist[(pos - k) mod 64]``, and only taps with ``k < fill`` are present.
Absent taps count as zero and do not take part in the exponent. Then, for I
and Q alike:

::

   emax = max of e_k over the present taps
   s_k  = emax - e_k
   a_k  = (s_k == 0) ? m_k : (m_k + 2**(s_k - 1)) >>> s_k      (present taps)
   a_k  = 0                                                    (absent taps)
   acc  = sum over k = 0..32 of MF_COEF[k] * a_k
   out  = saturate((acc + 2**13) >>> 14, -32768, 32767)

where ``>>>`` is an arithmetic shift that rounds toward minus infinity. The
aligned mantissas stay within 12 bits. The output is ``(channel, period,
exponent emax, out.I, out.Q)``, so its value is ``out * 2**emax`` in units of
``2**-14`` of the input scale.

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
``t+2``                 Exponents present in the span
``t+3``                 Largest exponent ``emax``
``t+2`` to ``t+34``     History reads of taps 0 to 32
``t+4`` to ``t+36``     Alignment
``t+5`` to ``t+37``     Products
``t+6`` to ``t+38``     Accumulation
``t+39``, ``t+40``      Rounding, then saturation
``t+41``                ``o_valid``
======================  ============================================================

The RAM port is busy from ``t+1`` to ``t+34``, so the next sample (written in
``t+41`` at the earliest) never meets it. The exponents of the last 33 samples
of every channel are also kept in registers (16 x 33 x 3 bits), so that
``emax`` is known before the first tap leaves the RAM.

The history RAM holds 16 x 64 words of 27 bits (``lrx_ram_sp``, mapped to the
``fakeram7_2048x39`` macro), with channel ``c`` at addresses ``64*c`` to
``64*c + 63``.

Assertions
----------

The module checks that input valids are at least 40 cycles apart, that a new
sample never starts while the previous one is still reading or accumulating,
that the job channel and ``emax`` are held until the output leaves, that no
present tap reads an entry that was not written since the channel's history
was last emptied (a simulation-only written map), that every present tap has
an exponent not above ``emax``, that the aligned mantissas fit 12 bits and that
the output spacing is at least 40 cycles.
