Front end
=========

The front end turns the 25.2 MS/s complex ADC stream into sixteen channels of
42 kS/s baseband samples with a block exponent. Every channel has its own
numerically controlled oscillator, a five-stage CIC decimator by 150 and a
96-tap FIR that corrects the CIC droop and decimates by 4. The FIR output is
then normalized in blocks of 16 samples to a 12-bit mantissa and a 3-bit
exponent. All sixteen channels share one small datapath, so the state of every
unit is kept in register arrays or in one RAM indexed by the channel number
that travels with the data.

Each channel receives on two antennas, A and B. Antenna B is a second lane of
the same datapath, computed in the same cycle, for the same channel and at the
same RAM address as antenna A, with the oscillator, the coefficients and the
decimation shared. Each lane keeps its own filter state and block exponent.
To keep them apart from the two mixer lanes of the tuner, we call these the
antenna lanes. Antenna lane 0 is A and antenna lane 1 is B. With antenna B
disabled the lane A arithmetic is exactly that of release 1.0.

The sub-top ``lrx_frontend`` contains three units in a chain:
``lrx_tuner`` (input check, oscillators and mixers), ``lrx_cic`` and
``lrx_chan_filter`` (FIR, normalization and output).

Ports
-----

=================  =========  =====================  ===============================================
Port               Direction  Type                   Meaning
=================  =========  =====================  ===============================================
i_clk              in         1 bit                  360 MHz clock
i_rst_n            in         1 bit                  Synchronous reset, active low
i_adc_valid        in         1 bit                  ADC words present, both antennas
i_adc_i, i_adc_q   in         ``adc_word_t [2]``     ADC word of each antenna, index 0 is A
i_cfg              in         ``frontend_cfg_t``     Channel enables, effective antenna enables
                                                     and 16 phase increments
o_cf_valid         out        1 bit                  Output sample present
o_cf_sample        out        ``cf_sample_t``        Channel, period, and exponent, i and q
                                                     of each antenna lane
o_input_overrun    out        1 bit                  One-cycle pulse, the ADC words were dropped
=================  =========  =====================  ===============================================

In the arithmetic below ``>>>`` is an arithmetic right shift (rounding toward
minus infinity) on a two's complement value, and all sums are exact unless a
width is given.

Input check
-----------

An ADC word is accepted when ``i_adc_valid`` is high and no word was accepted
in the 13 cycles before. A valid cycle fewer than 14 cycles after the previous
accepted word is dropped and ``o_input_overrun`` is high for one cycle, in the
cycle after the dropped valid. The first valid after reset is always accepted,
also in the first cycle after reset ends. Both antennas' words share the valid,
so a dropped valid drops both. Accepted words are numbered ``n = 0, 1, 2, ...``
from reset.

Tuner
-----

After a word is accepted in cycle ``t`` the tuner works through eight slots in
cycles ``t+1`` to ``t+8``. It has two mixer lanes. In slot ``k`` lane 0 serves
channel ``k`` and lane 1 serves channel ``8+k``, so every channel is served
once per word and the eight slots end well before the next word can arrive.

In its slot, channel ``c`` samples ``i_cfg.enable[c]``,
``i_cfg.antenna_enable[a][c]`` of both antennas and
``i_cfg.phase_increment[c]``, and uses two state registers, which reset
clears:

================  =====  ===================================================
Register          Width  Meaning
================  =====  ===================================================
``phase_r[c]``    32     Phase accumulator
``enabled_r[c]``  1      Enable seen in the previous slot of this channel
================  =====  ===================================================

The word is mixed with the phase ``phi = phase_r[c]``. Then
``phase_r[c]`` becomes ``phase_r[c] + increment`` (modulo ``2**32``) if the
channel is enabled and 0 if it is not, and ``enabled_r[c]`` takes the enable.
A disabled channel therefore sits at phase 0, and the first word after an
enable is mixed with phase 0. A new increment is used from the next word on,
and the phase is never reset by a retune. Because the configuration is sampled
in the slot, a register write that lands inside the eight slots of a word can
take effect for some channels one word earlier than for others. The token of a
word whose enable is high and whose ``enabled_r[c]`` was low carries a
*restart* flag.

The oscillator uses the quarter-wave table ``TUNER_SINE`` with 1,024 unsigned
entries, ``T[k] = round(32767 * sin(2*pi*(k + 0.5) / 4096))``. From the top 12
bits of the phase, ``m = phi[31:20]``, with quadrant ``q = m[11:10]`` and index
``j = m[9:0]``, the full-wave value is

======  ===============
``q``   ``S(m)``
======  ===============
0       ``T[j]``
1       ``T[1023 - j]``
2       ``-T[j]``
3       ``-T[1023 - j]``
======  ===============

and ``sin = S(m)``, ``cos = S((m + 1024) mod 4096)``. The mixer multiplies by
``exp(-j*phi)``, so a tone at ``+f`` ends at 0 Hz when the increment is
``round(f / 25.2e6 * 2**32)`` taken modulo ``2**32``. With the 16-bit input
words ``I`` and ``Q`` of an antenna whose enable is high in the slot, the
output of that lane is

::

   re = (I*cos + Q*sin + 2**16) >>> 17
   im = (Q*cos - I*sin + 2**16) >>> 17

and a lane whose antenna enable is low in the slot is 0. Each mixer lane has
eight multipliers, four per antenna, fed by the same sine and cosine. We zero
a disabled antenna's words in the register before the multipliers, which gives
exactly the zero output because ``(0 + 2**16) >>> 17`` is 0, and keeps the
mux off the adder path. Nothing else in the front end is cleared by an antenna
enable. The CIC and the channel filter just see zero input on that lane, so a
lane disabled from word ``n`` on is exactly zero at the output from period
``floor(n / 600) + 41`` on. The CIC output is zero from decimation word
``n + 745`` on, the FIR output 24 periods after that and the normalization
adds its 16 periods.

Because ``T[j] + T[1023 - j]`` never exceeds 46,340, ``|re|`` and ``|im|``
never exceed 11,585. The results are 15 bits wide (``TUNER_OUT_W``) and are
never saturated.

CIC decimator
-------------

Every channel runs five integrators at the word rate and five combs at the
decimated rate, ``R = 150`` and ``M = 1``. All state is 52 bits wide and wraps
modulo ``2**52``. This is safe because the gain ``150**5`` times the largest
tuner output stays below ``2**51``. The decimation is common to all channels:
word ``n`` is a decimation word when ``n mod 150 = 149``.

=====================  =====  =================================================
Register               Width  Meaning
=====================  =====  =================================================
``integ_r[s][a][c]``   52     Integrator ``s = 1..5`` of antenna ``a``, I and Q
``comb_r[s][a][c]``    52     Comb delay ``s = 1..5`` of antenna ``a``, I and Q
``fresh_r[c]``         1      Restart seen since the last output, reset to 1
=====================  =====  =================================================

Both antennas' state sits side by side in the same register arrays and is
read and written with the same index, so the token's restart and decimation
flags apply to both antennas.

Reset does not clear the adder arrays. It clears ``enabled_r`` in the tuner,
so the first enabled word of every channel after reset is a restart and the
old contents are never used. For a token with the enable low nothing changes.
For an enabled token with input ``x`` (I and Q of both antennas alike):

::

   v0 = x
   for s in 1..5:
       integ[s] = (restart ? 0 : integ[s]) + v(s-1)
       v(s) = integ[s]

If the word is not a decimation word, ``fresh = fresh | restart``. If it is,
the combs run on ``u0 = v5`` with ``f = fresh | restart``:

::

   for s in 1..5:
       u(s) = u(s-1) - (f ? 0 : comb[s])
       comb[s] = u(s-1)
   y = (u5 + 2**31) >>> 32

and ``fresh`` becomes 0. The output ``y`` is 19 bits wide (``CIC_OUT_W``) and
its magnitude never exceeds 204,830. The output token carries the channel, I
and Q and the flag ``f`` as its restart flag. A channel that is disabled on a
decimation word has no output for it. A channel enabled on a decimation word
is output with only that word integrated.

Each 52-bit add is split into two 26-bit halves with a registered carry, so a
stage takes two cycles, and the low half of stage ``s+1`` runs in the same
cycle as the high half of stage ``s``. The lanes of the tuner continue through
the CIC, so a decimation word produces a burst of up to 16 outputs, two per
cycle, followed by a burst-end mark, also when no channel is enabled.

Channel filter
--------------

The channel filter numbers the CIC bursts ``b = 0, 1, 2, ...`` from reset. The
FIR produces an output in the bursts where ``b mod 4 = 3``, and those bursts
form output period ``p = floor(b / 4) mod 256``. The period index is the same
for every channel of the period. One burst is fully processed before the next
burst ends, so the channels of a burst are processed one after the other in
increasing channel order.

The sample history and the normalization delay line live in one single-port
RAM of 2,048 words of 76 bits. Antenna ``a`` takes bits ``38a+37`` to ``38a``,
19-bit I in the upper half and 19-bit Q below it, so the low 38 bits hold the
release 1.0 word. ``lrx_ram_sp`` places two ``fakeram7_2048x39`` macros side by
side for it, and both antennas' words are read and written at the same
address in the same cycle. Channel ``c`` owns addresses
``128*c`` to ``128*c + 127``. The 96 history entries are at offsets 0 to 95,
the 16 delay-line entries at offsets 96 to 111, and offsets 112 to 127 are
unused.

==================  =====  ====================================================
Register            Width  Meaning
==================  =====  ====================================================
``wptr_r[c]``       7      Next history offset, 0 to 95
``fill_r[c]``       7      History entries written, 0 to 96
``dfill_r[c]``      5      Delay-line entries written, 0 to 16
``exp_r[a][c]``     3      Exponent of antenna ``a`` in the last completed block
``bmax_r[a][c]``    19     Largest I or Q of antenna ``a`` in the current block
``bmin_r[a][c]``    19     Smallest I or Q of antenna ``a`` in the current block
==================  =====  ====================================================

Reset clears all of these. A CIC token with its restart flag set clears them
too, before the token is used. For every CIC token ``x`` of channel ``c``:

::

   pos = wptr
   hist[pos] = x
   wptr = (wptr + 1) mod 96
   fill = min(fill + 1, 96)

In a burst with ``b mod 4 = 3`` the FIR then runs on I and Q of both antennas
alike, with the 18-bit coefficients ``CF_COEF``. Two complex MACs take the
same coefficient and the same RAM word in each tap cycle:

::

   acc = sum over k = 0..95 of CF_COEF[k] * (k < fill ? hist[(pos - k) mod 96] : 0)
   y = clamp((acc + 2**(CF_SHIFT-1)) >>> CF_SHIFT, -262144, 262079)

with ``CF_SHIFT = 20``, because the coefficients sum to 1,060,820 and the DC
gain is therefore close to 1. The clamp limit 262,079 is the largest value
that still fits 12 bits after a shift by 7, so the normalization never clips.
Signals within the passband stay well below it (the CIC output never exceeds
204,830), and only a contrived input that follows the signs of the
coefficients can reach the clamp.

Normalization
-------------

Each antenna lane is normalized on its own, with its own delay line, block
peak and exponent, so a strong signal on one antenna never costs the other
one resolution. The rules below apply to each lane. Every output period one
filter output enters the channel's delay line and the one from 16 periods
earlier leaves it. The delay-line entry is ``p mod 16``,
so the leaving value is read and the new one written at the same address.

::

   old = (dfill == 16) ? dline[p mod 16] : 0
   dline[p mod 16] = y
   dfill = min(dfill + 1, 16)
   e = exp
   mant = (e == 0) ? old : (old + 2**(e-1)) >>> e

The output sample carries the channel ``c`` and the period ``p`` once, and
``(exponent e, mant I, mant Q)`` for each lane.
After it, the block state is updated. Blocks are aligned to the period
counter, a block being the 16 periods with the same ``floor(p / 16)``:

::

   if p mod 16 == 0: bmax = 0, bmin = 0
   bmax = max(bmax, y.I, y.Q)
   bmin = min(bmin, y.I, y.Q)
   if p mod 16 == 15: exp = smallest e in 0..7 with bmin >= L(e) and bmax <= H(e)

with ``H(0) = 2047``, ``L(0) = -2048`` and, for ``e >= 1``,
``H(e) = 2**(e+11) - 2**(e-1) - 1`` and ``L(e) = -2**(e+11) - 2**(e-1)``.
These are the limits within which ``(v + 2**(e-1)) >>> e`` fits in 12 bits,
so every sample of a block leaves with its own block's exponent and no sample
is clipped. Every sample has the same delay of 16 periods. For example, the
filter output of period 37 (block 2) leaves in period 53, shifted by the
exponent that was chosen in period 47 from periods 32 to 47.

After a restart the channel emits zeros with exponent 0 on both antennas for 16
periods, then its first filter outputs with the exponent of the (possibly
partial) block in which they entered. For example, with a full-scale tone on
antenna B and a weak signal on antenna A of the same channel, lane B leaves
with exponent 7 while lane A keeps exponent 0 and exactly the values it would
have with antenna B disabled.

Timing
------

With the word accepted in cycle ``t``, slot ``k`` runs in cycle ``t+1+k``,
the tuner output of slot ``k`` leaves in cycle ``t+6+k`` and, on a decimation
word, the CIC output of slot ``k`` leaves in cycle ``t+18+k``. The burst-end
mark follows in cycle ``t+26``.

The channel filter starts on a burst one cycle after its burst-end mark and
works through the channels one job at a time. A job takes 2 cycles in a burst
without output and 106 cycles in an output burst:

=====================  =========================================================
Cycles of a job        RAM port
=====================  =========================================================
1                      Idle, the next channel is picked
1                      Write of the CIC word to the history
1                      Read of the leaving delay-line word
96                     Reads of taps 0 to 95
6                      None, the MAC drains and the result is rounded and clamped
1                      Write of the filter output to the delay line
=====================  =========================================================

The output sample leaves in the cycle after the last write, so in an output
burst the ``j``-th enabled channel (counting from 0) leaves ``133 + 106*j``
cycles after the decimation word was accepted, and the sixteenth after 1,723
cycles. Two outputs are therefore never closer than 106 cycles, which is well
above ``BOUNDARY_MIN_SPACING``, and a burst always ends before the next one
starts (at least 2,100 cycles later). The RAM port never has two requests in
one cycle, because only the job sequencer uses it.

The front end has a fixed delay. Counting accepted words from reset, the
sample that the front end emits with period index ``q`` is centred on word
``600*q - 16498.5``. This is made of the CIC group delay (372.5 words), the
FIR group delay (47.5 CIC samples, 7,125 words), the normalization delay (16
periods) and the 599 words from the start of a period to its decimation word.
The matched filter adds 16 periods, so its output with period index ``q`` is
centred on word ``600*q - 26098.5``.

Assertions
----------

=================  ===============================================================
Module             Checks
=================  ===============================================================
lrx_tuner          Accepted words at least 14 cycles apart, the eight slots of a
                   word done before the next word, token channels belong to their
                   lane, both antennas leave on the token of their slot, mixer
                   output without overflow, a disabled antenna zero at the mixer
                   output, overrun after a drop
lrx_cic            Both lanes in step, tokens belong to their lane at every
                   adder position, no two tokens of one channel in flight, output
                   of both antennas within 19 bits, slot-0 tokens at least 14
                   cycles apart
lrx_chan_filter    Burst done before the next burst ends, no capture onto a waiting
                   channel, job channel held during its job, no present tap or
                   delay-line word read before it was written (a simulation-only
                   written map cleared on restart), mantissa never clipped, output
                   spacing at least 40 cycles. An antenna fed only zeros since a
                   restart leaves zeros at once. Otherwise the filter counts, per
                   channel and antenna, the whole output periods whose CIC words
                   were all zero. From 24 such periods the FIR sum and output
                   must be zero, from 40 the leaving delay-line word and the
                   mantissa, and from 40 plus the period's place in its block
                   the exponent. For an antenna disabled from word ``n`` these
                   bounds fall on periods ``floor(n / 600) + 25``, ``+ 41`` and
                   ``+ 56`` at the latest
lrx_frontend       Output spacing at least 40 cycles
=================  ===============================================================
