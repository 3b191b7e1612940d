Timing unit
===========

The timing unit finds the symbol timing of every burst and delivers one
interpolated sample per symbol on both antennas. Every matched filter sample,
both lanes in one word, is written into a per-channel circular buffer of 128
samples (32 symbols). A burst start from the burst detector restarts the
channel's Oerder-Meyr estimator, which accumulates the symbol-rate spectral
line of ``|x|^2`` of each antenna over the next 24 symbols, combines the two
antennas with the burst's weights and turns the angle into a timing estimate
with the CORDIC. The unit
then replays the buffered samples from four symbols before the detection point
through a cubic Lagrange interpolator at full speed, and after the replay it
interpolates each symbol as soon as the last sample it needs has been written.
After the acquisition the estimator keeps running on a sliding window of 32
symbols, and every later symbol follows its newest estimate, so a symbol clock
offset is tracked by slipping or stuffing one sample now and then.

Sixteen channels share one RAM port, one estimator datapath and one
interpolator. The two antennas are two lanes of these datapaths, which work on
the same cycle, channel and RAM address. Per-channel state is kept in register
arrays indexed by the channel that travels with each sample.

Ports
-----

=====================  =========  ===============  ===============================================
Port                   Direction  Type             Meaning
=====================  =========  ===============  ===============================================
i_clk                  in         1                360 MHz clock
i_rst_n                in         1                Synchronous reset, active low
i_enable               in         chan_mask_t      Channel enable, low clears the channel
i_valid                in         1                Matched filter sample present
i_sample               in         mf_sample_t      Matched filter sample
i_burst_start_valid    in         1                Burst start event present
i_burst_start          in         burst_start_t    Channel, period and weights of the burst start
i_squelch_open         in         chan_mask_t      Squelch state of every channel (burst detector)
o_valid                out        1                Symbol present
o_symbol               out        symbol_t         Interpolated symbol of both antennas
i_ready                in         1                The detector takes the symbol
=====================  =========  ===============  ===============================================

Input samples have no ready and are always written. They must be at least 40
cycles apart (any channels), and the samples of one channel must carry
consecutive periods (modulo 256). The burst start event of a sample must
arrive before the channel's next sample, which the burst detector's latency of
7 cycles guarantees.

Symbols wait at the output while ``i_ready`` is low, but the consumer must
release a stall before more than 10 samples of any one channel have arrived in
it (a stall being the cycles in a row with ``o_valid`` high and ``i_ready``
low). That is about 400 cycles at the closest spacing of one channel's samples
and 6,400 cycles with sixteen channels at the full input rate. A longer stall
can lose an estimate or a sample of a replay, as described under Latency and
stall tolerance.

Sample buffer
-------------

The buffer is one single-port RAM of 2,048 words of 71 bits (``lrx_ram_sp``,
two ``fakeram7_2048x39`` macros side by side). The word holds both lanes,
``{exponent, i, q}`` of antenna B above that of antenna A, and the squelch bit
above both. The address is ``{channel, period[6:0]}``, so a sample stays in
the buffer until the channel's sample 128 periods later overwrites it. Both
lanes are always read and written together.

The squelch bit is ``i_squelch_open`` of the sample's channel in the cycle the
word is written, two cycles after the sample arrives. The burst detector
changes a channel's squelch no earlier than six cycles after the sample, so
the bit is the squelch as the channel's previous sample left it.

A sample accepted in cycle ``t`` (``i_valid`` high and its channel enabled)
reads the word it is about to overwrite in cycle ``t+1`` and writes itself in
cycle ``t+2``. These two accesses always have the port. The interpolator reads
in every other cycle.

Estimator
---------

Each lane of a sample contributes the term::

    T = ((i*i + q*q) << (2*e)) >> 4           (42 bits unsigned, floor)

to its antenna's 4-point DFT of ``|x|^2`` at the symbol rate. The coefficient is
``(-j)**(period mod 4)``, so the term is added to the real part for phase 0,
subtracted from the imaginary part for phase 1, subtracted from the real part
for phase 2 and added to the imaginary part for phase 3.

Per channel and antenna ``a`` the unit keeps the window sums ``re_a`` and
``im_a`` (48 bits signed each), and per channel one fill count ``fill`` (0 to
128). For every accepted sample, on both lanes::

    if fill == 128:  D_a = T_a(new) - T_a(old)      (old = the word read before the write)
    else:            D_a = T_a(new)
    add  +D_a or -D_a to re_a or im_a as given by the phase
    fill = min(fill + 1, 128)

The old sample has the same phase because 128 is a multiple of 4. The sums are
exact integers and never drift, which is why they are kept apart and
unweighted: a term leaving the window must be the same number that entered
it. Reset, a channel enable and every burst start clear ``fill`` and the sums
of both antennas. A burst start takes effect at the channel's
next sample, which then sees ``fill = 0`` and zero sums, so the window holds
only samples that arrived after the event. For a burst that fired on period
``P0`` these are the periods ``P0+1`` onwards.

Acquisition and sliding estimates
---------------------------------

A counter runs from the first sample after the burst start. When the 96th
sample (period ``P0+96``) has been added, the sums (which then hold exactly
those 96 samples) give the acquisition estimate. From then on every sample
``r`` of the channel gives an estimate ``tau(r)`` in the same way, from the
window of the samples ``max(P0+1, r-127)`` to ``r``.

Each estimate combines the two antennas' sums as it reads them, with the
weights ``(mask, shifted, shift)`` of the burst start that cleared the window.
``shift_a`` is ``shift`` for the shifted antenna and 0 for the other, and the
sums are sign-extended to 49 bits::

    re = sum over a in mask of (re_a >>> shift_a)
    im = sum over a in mask of (im_a >>> shift_a)

An antenna outside the mask adds exactly zero, whatever its sums hold. The
combined sums are normalized and passed to the CORDIC::

    sh = min(rs(re), rs(im))           rs(v): redundant sign bits of the 49-bit v (0..48)
    x  = (re << sh) >>> 31             18 bits signed
    y  = (im << sh) >>> 31             18 bits signed
    angle  = CORDIC vectoring angle of (x, y), 65,536 per turn
    timing = (-angle) mod 65536

With one antenna in the mask and no shift, ``re`` is that antenna's 48-bit sum
sign-extended, ``sh`` is one more than the 48-bit count, and ``x`` and ``y``
are bit for bit those of release 1.0. For example ``mask = {A, B}``,
``shifted = B`` and ``shift = 3`` give ``re = re_A + (re_B >>> 3)``.

The CORDIC is ``lrx_cordic`` with 18-bit inputs and 16-bit angles. Its angle
is within 1 LSB of ``atan2(y, x)`` for these inputs, and the tests compare the
timing with ``-atan2(im, re)`` of the exact combined sums within 8 LSB.

The acquisition estimate is ``tau(P0+96)``. The estimates stop at the
channel's next burst start, and the estimates of the samples up to that
start's period are still used by the ending stream.

Sign convention: the squared envelope peaks at the symbol centres, so with the
centres at sample positions ``4*m + c`` (``c`` in samples, measured on the
period index) the DFT has the angle ``-2*pi*c/4``. The timing is therefore the
position of the symbol centre within the 4-sample grid in units of 1/65,536
symbol, ``c = timing / 16384`` samples. For example ``timing = 0x6000`` puts
the centres half a sample after every period that is 1 modulo 4.

Symbol positions
----------------

A symbol is interpolated at the position ``base + mu / 16384`` samples, where
``base`` is a period index and ``mu`` a 14-bit fraction, with the estimate
``timing``. The low 16 bits of the position in units of 1/16,384 sample are
always equal to ``timing``, so ``mu = timing[13:0]`` and ``base`` is congruent
to ``timing[15:14]`` modulo 4.

Symbol 0 uses the acquisition estimate and is the earliest such position with
``base >= P0 - 16`` (a pre-trigger of four symbols)::

    base0 = P0 - 16 + ((timing[15:14] - P0[1:0]) mod 4)        (mod 256)

Symbol ``k`` (``k >= 1``) starts from its nominal base ``nominal = base[k-1] +
4``. If ``nominal <= P0 + 96`` it keeps the acquisition estimate and
``base = nominal``. Otherwise it uses the estimate of the window that ends at
its nominal base sample::

    timing[k] = tau(nominal)
    step      = timing[k] - timing[k-1]              (16-bit two's complement)
    position  = nominal * 16384 + mu[k-1] + step     (22 bits, modulo)
    base[k]   = position >> 14
    mu[k]     = position & 16383

The step is read as a signed 16-bit number, so an estimate that moves across
the symbol boundary (from 65,500 to 40, say) is a small step of +76. When the
fraction wraps, ``base`` moves by 3 or 5 instead of 4, which slips or stuffs a
sample, and a written sample then completes no symbol or two. The estimate of
the nominal base sample arrives 28 cycles after that sample and so before the
next sample of the channel, which means a symbol that moves back by one sample
is still found in time.

The step lies between -2 and +2 samples, so ``base`` moves by 2 to 6 samples
from one symbol to the next. On the frame's own signal the estimate moves by a
small fraction of a sample per symbol. Once that signal has faded into noise
or given way to another signal, the estimate follows what is left and can move
by up to two samples at every symbol, and the stream runs on all the same. A
frame whose payload ends in noise then ends where the stream has carried its
last symbol, which can be several samples from the end of the frame as it was
sent (Interface specification, section Frame accounting).

Every symbol's cubic support is the samples ``base-1`` to ``base+2``. The
symbol reports ``period = base``, its ``timing``, both lanes, both antennas'
running ``power``, the ``weights`` of its burst start event, and
``burst_start`` set on symbol 0 only. The weights are latched with the
acquisition, so they stay the same on every symbol of a burst even after the
next burst start has arrived.

The burst's stream runs until the channel's next burst start. If that start
fired on period ``P1``, the old stream ends with the last symbol whose support
ends on or before ``P1`` (``base + 2 <= P1``), and the new burst's stream
begins after its own acquisition. Symbols already computed are never dropped.
If the next burst start fires on or before period ``P0 + 96``, the acquisition
is abandoned and the earlier burst produces no symbols. The replay reads the
buffer as it is, so a burst start less than 17 samples after the channel's
enable would replay words from before the enable. The burst detector's
warm-up rules this out.

Canceller fields
----------------

Every symbol also carries four fields for the interference canceller
(Adjacent-channel interference canceller, section Reference symbols). They
change nothing else on the token.

=========  =====  ==========================================================
Field      Bits   Value
=========  =====  ==========================================================
slip       8      Sum of ``b[k] - b[k-1] - 4`` over the burst's symbols so far,
                  two's complement and wrapping, 0 on symbol 0
ready      8      ``A + K`` while ``replay`` is set, otherwise ``b + 4``
                  (modulo 256)
replay     1      Set on every symbol of the burst up to the last one with
                  ``b + 4 < A + K``
squelch    1      Squelch bit stored with the last support sample ``b + 2``
=========  =====  ==========================================================

``b`` is the symbol's base, ``A = P0 + 96`` the acquired period of its burst
and ``K = CANCEL_REPLAY_WAIT = 8``. A stuff (base moved by 5) adds one to
``slip`` and a slip (base moved by 3) subtracts one, so ``b - slip`` steps by
exactly 4. The replay bound is counted from the burst start, not modulo 256.
The unit keeps a replay flag per channel, which the acquisition sets and the
first symbol at or past the bound clears for the rest of the burst. For
example, with ``P0 = 40`` and symbol 0 at base 25, ``A + K = 144`` and the
symbols with bases 25 to 137 are replay symbols due in period 144, while the
symbol at 141 is due in period 145.

The fields of a symbol are worked out per channel from the base, the base of
the channel's previous symbol and the acquired period, and they are taken
into the job when the symbol starts. The squelch bit comes with the fourth
read of the support and travels through the interpolator with the symbol.

Interpolator
------------

Both lanes are interpolated from the same base and fraction in the same
cycles, with one set of weights. In each lane the four support samples
``x[-1]``, ``x[0]``, ``x[1]``, ``x[2]`` (periods ``base-1`` to ``base+2``)
are aligned to that lane's own largest exponent ``E`` of the four,
``x_k = mantissa_k >>> (E - e_k)``. The Lagrange coefficients are formed
in Q16 from ``m = mu << 2`` (``>>>`` rounds toward minus infinity)::

    A   = (m * (m - 65536)) >>> 16
    A6  = (A * 21845) >>> 17
    B2  = (A >>> 1) - 65536
    h[-1] = -((A6 * (m - 131072)) >>> 16)
    h[2]  =    (A6 * (m + 65536)) >>> 16
    h[0]  =    (B2 * (m - 65536)) >>> 16
    h[1]  = -((B2 * m) >>> 16)

``A`` is ``mu*(mu-1)``, ``A6`` is ``A/6`` and ``B2`` is ``(mu+1)(mu-2)/2``,
so the four values are the cubic Lagrange weights in Q16 (18 bits signed).
For ``mu = 0`` they are exactly 0, 65536, 0 and 0. The interpolated value of
each of I and Q is::

    S  = sum of h[k] * x_k                     (exact)
    y1 = (S + 2**15) >>> 16
    y2 = (S + 2**16) >>> 17

If ``y1`` of both I and Q fits in 16 bits, the lane is ``y1`` with exponent
``E``. Otherwise, if ``E < 7``, it is ``y2`` with exponent ``E + 1``, and if
``E == 7`` it is ``y1`` saturated to 16 bits with exponent 7. ``y2`` always
fits, because the weights sum to at most 1.3 in magnitude. Each lane makes
this choice on its own, so the two lanes of a symbol can have different
exponents. A lane whose support is all zero, as on a disabled antenna, gives
a zero symbol.

Running power
-------------

After the interpolator, each antenna's running power is updated on every
symbol, per channel and in symbol order. With ``P = i*i + q*q`` of the symbol
lane and its exponent ``e``, ``p`` is the log power of the burst detector
(``log_power()`` of the package, 256 per octave), and the channel keeps per
antenna an 18-bit average ``v`` with 4 fraction bits::

    burst_start symbol:   v = p << 4
    other symbols:        v = v + (((p << 4) - v) >>> 2)
    power                 = v >> 4

``v`` never exceeds ``11775 << 4``. The symbol carries both powers after its
own update. For example a lane of ``(3000, 4000)`` with exponent 2 has
``P = 25,000,000``, whose leading one is bit 24, so ``p = 24*256 + 2*512 +
125 = 7293``. The powers of a disabled antenna are 0, because its symbols are
zero. Nothing in the average is cleared at a channel disable, because the
next burst's first symbol sets it anew.

Scheduling
----------

The interpolator takes one symbol every five cycles: four RAM reads and one
cycle to start the next symbol. A channel has a symbol ready when its stream
runs, the position of its next symbol is known, the sample ``base + 2`` has
been written and the end rule above allows it. A ready symbol whose last
support sample is one of the channel's four newest samples is real time, and
the others belong to a replay. Real-time symbols are served first, and each
class is served round robin over the channels. The reads of one symbol are
suspended while an input sample holds the port.

The position of the next symbol is worked out in the cycle after its
predecessor starts, from the estimate history (the last 16 estimates of each
channel), or when the estimate of its nominal base sample arrives from the
CORDIC. Before the acquisition point no estimate is needed.

A symbol is started only if the output FIFO has room for it when it comes
out, counting the symbols already in the interpolator. The FIFO holds 16
symbols and therefore never overflows. While ``i_ready`` is low the symbols
wait in the channels' stream positions, and nothing is lost as long as the
oldest sample of a pending symbol is read before it is overwritten and its
estimate is still in the history.

Latency and stall tolerance
---------------------------

A real-time symbol appears at ``o_valid`` at most 25 cycles after the
``i_valid`` cycle of its last support sample, when ``i_ready`` is high, the
FIFO is empty and its estimate moved by less than a quarter symbol from its
predecessor's. A larger step can move the symbol back by two samples, and it
then waits for its estimate, which gives a bound of 53 cycles. Both bounds
hold with two antennas, because the lanes share every cycle of the path.

While ``i_ready`` is low and the FIFO and the interpolator hold 16 symbols,
no symbol starts, and the next symbol of every channel waits. A wait that
goes on too long loses something in one of two places. The estimate that
resolves a position, the one of its nominal base period ``n``, sits in history
entry ``n mod 16`` and is overwritten by the estimate of period ``n + 16``, 28
cycles after the ``i_valid`` cycle of that sample. A support sample is
overwritten in the buffer by the channel's sample 128 periods later.

The replay after an acquisition is the tightest case. Let ``t`` be the
``i_valid`` cycle of the 96th sample and ``S`` the spacing of the channel's
samples in cycles. The replay begins at ``t + 30``, and up to 28 symbols must
start before the first position that needs a sliding estimate (nominal base
``P0 + 97`` when symbol 0 is at ``P0 - 15``). That estimate leaves the history
when the estimate of ``P0 + 113`` is written at ``t + 17*S + 28``, so the 28th
symbol must start by ``t + 17*S + 27``. The oldest sample, ``P0 - 17`` at
most, is overwritten by ``P0 + 111``, which takes the port from ``t + 15*S +
1``, and the first symbol reads it in the cycle after its start. Take the FIFO
full at ``t + 30`` and ``i_ready`` low for ``D`` cycles from then. The first
symbol starts at ``t + 31 + D`` and the 28th 135 cycles later, plus 2 cycles
for each of the four input samples at most that take the port in between::

    history:  31 + D + 135 + 8  <=  17*S + 27      so  D <= 17*S - 147
    buffer:   32 + D            <=  15*S           so  D <= 15*S - 32

For one channel at the closest input spacing (``S = 40``) the history sets the
limit at 533 cycles, or 13.3 samples, against 568 for the buffer. When ``K``
channels are enabled at equal rates, their replays share the interpolator, and
each further replay adds 140 cycles and its share of the port. ``S`` is then
at least ``40*K``, so the limit never falls below 13.3 samples of a channel.
In the back end a channel's samples are 8,571 cycles apart (42 kS/s), and the
buffer sets the limit at about 126,000 cycles with all other channels
replaying at the same time.

The limit grows with the spacing of a channel's samples, so the output rule
above is counted in samples. A stall that spans at most 10 samples of each
channel ends within ``11*S`` cycles, which leaves more than two samples of
margin (94 cycles at ``S = 40``). In the back end the detector holds the
symbol stream for at most 54 cycles in a row (Detector section). Assertions
check every interpolator read against the overwrite, every stream against a
lag of a buffer length, every history read against the history depth and
every output stall against the rule.

Per-channel state
-----------------

====================  ======  ====================================================
Register              Width   Meaning
====================  ======  ====================================================
newest                8       Period of the channel's newest written sample
written               1       At least one sample written since enable
fill                  8       Estimator window fill, 0 to 128, both antennas
re_a, im_a            4x48    Estimator window sums of antennas A and B
acquire, count        1, 7    Acquisition running, samples added since the start
pending               1       Burst start seen, not yet applied to a sample
start period/weights  8, 6    Period and weights of the latest burst start
window weights        6       Weights of the burst start that cleared the window
run                   1       The channel's symbol stream is running
base, mu              8, 14   Position of the next symbol (nominal until resolved)
resolved              1       The next symbol's position is final
timing, weights       16, 6   Estimate and weights of the running burst
acquired period       8       ``P0 + 96`` of the running burst
tracking              1       The stream has passed the acquisition point
estimated             8       Period of the newest sliding estimate
history               16x16   Sliding estimates by period modulo 16
first                 1       The next symbol is the burst's first
stop, stop period     1, 8    End rule of the running stream after a new start
power average         2x18    Running power ``v`` of antennas A and B
slip, last base       8, 8    Net slip of the burst and base of its last symbol
replay                1       The running burst is still in its replay
====================  ======  ====================================================

The window weights are needed beside the start weights because a burst start
can arrive while the old stream still takes estimates of samples up to its
period. Those estimates keep the old burst's weights, and the new weights
apply from the sample that the new start clears.

Reset clears the control state. A channel whose ``i_enable`` bit is low holds
its state cleared and its samples are ignored. Symbols of a disabled channel
already in the interpolator or the FIFO are still delivered.

Pipeline
--------

An accepted sample passes through the RAM access (cycles ``t+1`` and ``t+2``),
the registered old word, the squares, the sums of squares, the exponent
shift, the difference with the old term (with the fill count update) and the
window sum update, which is written at the end of cycle ``t+7``. Both lanes go
through these stages side by side. The combine with the weights and the
redundant sign count take one cycle, the normalizing shift one more and the
CORDIC 18, so every estimate is known 28 cycles after the ``i_valid`` cycle
of its sample, 12 cycles before the channel's next sample can arrive. The
combine stage was added for diversity and is the unit's longest path at
synthesis.

The interpolator takes 6 cycles after its fourth read. Its fifth stage adds
the four products and the rounding constant in one adder tree at each scale,
and its sixth selects the result and squares it for the running power. The
power takes 2 more cycles (the sum of squares and its leading one, then the
log power and the average), so a symbol reaches the FIFO 8 cycles after its
fourth read, as in release 1.0. The channel state is read and written in one
cycle per stage, and the next sample of any channel is at least 40 cycles
behind, so no forwarding is needed. The power average is read and written in
one cycle as well, and the symbols of one channel come at least five cycles
apart. The scheduler's ready flags are one cycle old, which is safe because
a channel's position moves only when it starts a symbol and no symbol starts
within five cycles of the previous one.

Assertions
----------

* An input sample never arrives while the previous one still needs the RAM
  port, and the samples of a channel carry consecutive periods.
* Every interpolator read finds its sample not yet overwritten, no running
  stream falls 125 samples behind its channel, and every position resolved
  from the history finds its estimate there. One position is never resolved
  twice in a cycle.
* The FIFO is never pushed when full, and the number of symbols in flight
  plus the FIFO level never exceeds its depth.
* ``o_symbol`` is stable while ``o_valid`` is high and ``i_ready`` low, and
  no channel has more than 10 samples written during one such stall.
* The old word is read and the new one written at one address, so both lanes
  stay on one channel and address.
* The weights of a window change only at the sample a burst start clears, the
  weights of a stream only at its acquisition, and every symbol of a burst
  carries the weights of its first symbol.
* An antenna outside the mask adds zero to the combined sums, and one antenna
  alone without a shift gives exactly its own sums.
* An all-zero support gives a zero lane, and the running power never exceeds
  the largest log power.
* A burst's first symbol has slip 0 and is a replay symbol, and every later
  symbol's slip is its predecessor's plus the base step less 4.
* ``ready`` is never before ``b + 4``. A replay symbol is due at its burst's
  replay bound and lies before it, a later symbol is due at ``b + 4``, the
  replay ends at or past the bound and never resumes within a burst.
* The squelch bit read with the last tap is the one stored with that sample,
  and a symbol's squelch is that bit.
