Adjacent-channel interference canceller
---------------------------------------

A strong transmitter on one channel also emits into its neighbours' bands,
through the sidelobes of its pulse and what the channel filter's stopband
lets through, and no receive filter can separate that part from a weak
neighbour's own signal. Because the block receives both channels, it knows
the strong channel's interpolated symbols and can rebuild that emission and
subtract it. A channel set up as a *victim* names one other channel as its
*source*. ``lrx_canceller`` rebuilds the source's leakage from the source's
symbols through an adaptive filter per victim and antenna, and subtracts it
from the victim's channel-filter samples D sample periods later, ahead of the
victim's matched filter. The filter adapts by normalized LMS with a
power-of-two normalization, so no divider is needed.

Only emission that is linear in the source's symbols is removed, never phase
noise or amplifier regrowth, and only from a source that the block itself
receives. Nothing is cancelled while the source's burst is being acquired,
and a source burst that starts during a victim's frame is cancelled only at
the slow step. With cancellation disabled on every channel, the reset value,
the unit is a wire and the block behaves as release 1.2, cycle for cycle.

Numbers marked (study) were fixed by the float study (Verification document,
section Canceller float study), which also gives the figures behind them.

Constants
~~~~~~~~~

=====================  =======  ===============================================
Name                   Value    Meaning
=====================  =======  ===============================================
``CANCEL_TAPS`` N      48       Taps per victim and antenna (study)
``CANCEL_LEAD`` J0     40       Tap index of a symbol at zero distance (study)
``CANCEL_DELAY`` D     48       Delay of a victim's samples in periods (study),
                                a multiple of 16
``CANCEL_SLOTS``       16       Symbol ring slots per channel
``READY_LAG``          4        Periods from a symbol's base to its use
``REPLAY_WAIT`` K      8        Periods from the acquisition to the use of the
                                replay
``TAP_W``              32       Bits of each tap component
``TAP_FRAC``           36       Fraction bits of a tap (study)
``LEAK_GUARD``         8        Tap bits dropped before the leakage product
``NORM_UP``            6        Fixed left shift of the update (study)
``RISE_DELTA``         768      Power rise that turns the step slow, 3 octaves
                                (study)
``RISE_HOLD``          80       Periods the slow step is held after a rise
``RISE_WARMUP``        64       Samples after enable before a rise can count
``ACQUIRE_HOLD``       16       Computes the acquisition keeps the slow step
``RING_AGE``           64       Samples of a channel without a token after
                                which its ring slots are dropped
=====================  =======  ===============================================

In the arithmetic below all values are integers, ``>>>`` is an arithmetic
shift that rounds toward minus infinity, and ``rs(v, k)`` is
``(v + 2**(k-1)) >>> k`` for ``k >= 1`` and ``v`` for ``k = 0``.
``clamp(v, lo, hi)`` saturates. Complex values are pairs of real and
imaginary parts, and products of complex values are exact.

Settings and pairings
~~~~~~~~~~~~~~~~~~~~~

Each channel ``v`` has a cancellation enable and a source channel
(``CANCEL_CTRL[v]``, Interface specification). The unit latches both when
``v``'s channel enable rises, into ``victim[v]`` and ``source[v]``, and
clears ``victim[v]`` while the channel is disabled, so a victim's delay never
changes while it runs. A channel with ``victim[v]`` set is a *victim*. The
pairing of a victim is *active* in a compute when

* ``source[v] != v``,
* the source channel is enabled, and
* ``victim[source[v]]`` is clear, read at every compute.

A victim whose pairing is not active is a disabled case. Its samples are
still delayed by D periods, because its delay was fixed at its enable, but
they leave exactly as they entered, from the first block boundary after the
pairing went inactive (see Headroom mode per block). A victim named as its own source, a
victim whose source became a victim at its own later enable (both channels'
settings are taken at different enables) and a victim whose source is
disabled are such cases. The two step sizes are read at every compute.

Sample path
~~~~~~~~~~~

Every sample of every channel passes through the unit in the cycle it
arrives. A channel that is not a victim, sources included, leaves unchanged
in the same cycle, so the matched filter sees exactly the stream of release
1.2. A victim's sample leaves in the same cycle too, with its channel and
period, but it carries the victim's output for that period, which the unit
computed from the delay line when the victim's previous sample arrived.

When the victim's sample of period ``t`` arrives:

#. The output of period ``t`` leaves: the stored output, or a zero sample
   (both lanes 0, exponent 0) if none was computed since the victim's enable.
#. The input ``x(t)`` updates the rise detector and is written into the
   delay line.
#. The unit computes the output of period ``m = t + 1`` from the delayed
   sample ``x(n)``, ``n = m - D``, read from the delay line (a sample not
   written since the victim's enable reads as zero with exponent 0). We call
   ``t`` the *compute period*.

The delay line holds both antennas of every channel, one write and one read
a sample. A victim's records therefore reach the host D periods (1.14 ms)
later in air time than without cancellation, while the latency bound, which
starts at the matched filter, is unchanged.

The unit relies on two rules of the channel-filter boundary besides the
40-cycle spacing: every channel's samples of period ``p`` arrive before any
sample of period ``p + 1``, and while any channel is a victim a channel's
consecutive samples are at least 640 cycles apart. The front end meets both
(its samples of one channel are 8,571 cycles apart), and so does a
full-rate test with sixteen channels at the 40-cycle spacing.

Reference symbols
~~~~~~~~~~~~~~~~~

The unit observes every symbol token that the detector accepts from the
timing unit and writes it into its channel's symbol ring. A token carries,
besides the symbol of both antennas (mantissa ``y`` and exponent ``e`` per
lane), its ``period`` (the base index ``b``), ``slip`` (the net count of
stuffs less slips since the burst start, Timing unit), ``ready``, ``replay``
and ``squelch``. Its *nominal position* is ``q = (b - slip) mod 256``, which
steps by exactly 4 from one symbol of a burst to the next, whatever the
interpolator slipped or stuffed. The ring of a channel has 16 slots, and a
token is written into slot ``q[5:2]``, replacing what was there. Every slot is
cleared when its channel's enable rises. One token can be written every
cycle, and the symbol path never waits for the ring.

A ring entry ``k`` is *usable* for the delayed sample ``n`` in compute period
``c`` when

* its slot is written since the channel's enable,
* ``j_k = (n + J0 - q_k) mod 256`` is less than N, which makes ``j_k`` its
  tap index,
* ``(c - ready_k) mod 256 < 128``, so the symbol is due, and
* ``squelch_k`` is set.

A symbol taken with the source's squelch closed is *absent*. It adds no
leakage and no update, so a source that has gone silent, whose timing unit
keeps streaming noise symbols, leaves the victim's samples as with
cancellation off for as long as its squelch stays closed. A squelch that
opens on the noise makes those noise symbols present, and the victim then
gets their leakage through the taps of the last burst subtracted. The window of a sample holds N / 4 = 12 nominal positions
of one burst's grid, so at most 12 entries are usable.

``ready`` makes the use of a symbol independent of the cycles in which the
back end happened to deliver it. The timing unit sets ``ready = A + K`` and
``replay`` on every symbol of a burst up to the last one with ``b + 4 <
A + K``, where ``A = P0 + 96`` is the burst's acquisition period, and ``ready
= b + 4`` with ``replay`` clear on every later symbol (positions counted from
the burst start, not modulo 256). A symbol's last support sample is ``b + 2``, and
the victim's sample of period ``b + 4`` arrives at least 640 cycles after the
source's sample of ``b + 2`` (every channel's sample of ``b + 3`` lies between
them, and a channel's samples are at least 640 cycles apart), which the
symbol path, about 150 cycles, always meets. The replay of up to 29 symbols
per burst finishes well inside K periods, also when all
sixteen channels replay at once (about 2,300 cycles). So a replayed symbol
serves only the samples whose compute comes after ``A + K``, which is the
part of its window that is left, and the first 24 symbols or so of a source
burst are never cancelled. An assertion checks that no token is written
into the ring in or after the period it becomes due.

The tap index lives on the nominal grid because a slip or stuff moves the
base index by a whole sample while the symbol's true position moves only by
the drift of the fraction. Indexing by ``b`` would put every later symbol one
tap out of line. ``J0 = 40`` covers the matched filter's group delay (16
periods) and a lead of 24 periods, so the taps span 24 periods before and 24
after the symbol's centre at the channel-filter boundary. The newest symbol
a sample needs has ``q = n + J0``. With up to two net stuffs its base is
``n + 42``, due in period ``n + 46``, and the compute of that sample happens
in period ``n + D - 1 = n + 47``.

Leakage and output
~~~~~~~~~~~~~~~~~~

Each victim keeps a phase difference ``phi`` (32 bits), cleared with its
taps and advanced after every compute::

    phi = (phi + 600 * (inc[source] - inc[v])) mod 2**32

where ``inc`` are the channels' phase increments (``PHASE_INC``) in the
compute. The mixer multiplies by ``exp(-j*phase)``, so the source's signal
appears in the victim's band turned by the difference of the two channels'
phases, which advances by 600 words of increment difference each period.
Its constant part is learned by the taps. The rotation ``(rc, rsn)`` is
taken with the tuner's sine table (Front end, Tuner), with ``m =
phi[31:20]``, ``rsn = S(m)`` and ``rc = S((m + 1024) mod 4096)``.

Each antenna ``a`` has its own N complex taps ``w[j]`` (``TAP_W`` bits per
part) per victim and uses only its own lane of the symbols. For the
delayed sample ``x = (xi, xq)`` with exponent ``ex``, and the usable set
``U``::

    acc  = sum over k in U of ((w[j_k] >>> LEAK_GUARD) * y_k) << e_k
    S    = clamp(rs(acc, TAP_FRAC - LEAK_GUARD), -(2**20 - 1), 2**20 - 1)   per part
    L    = (rs(S.re*rc - S.im*rsn, 15), rs(S.re*rsn + S.im*rc, 15))
    Lm   = clamp(rs(L, ex), -2**15, 2**15 - 1)                               per part
    d    = x - Lm
    h    = rs(d, 1)
    out  = clamp(h, -2048, 2047)                                             per part

``S`` is the leakage in the fixed scale of the channel-filter output before
normalization, which does not depend on either channel's exponent, so a
change of either block shift leaves the taps in place. The output has one
bit of headroom: it is ``out`` with exponent ``ex + 1``. ``h`` that does not
fit 12 bits is saturated and sets the victim's sticky saturation bit
(``CANCEL_STATUS``). The event is raised by the compute that finds it, so a
disable or reset before the output leaves cannot lose it. It needs an estimate larger than the victim's own block
peak, so it happens only while the taps are far off.

Headroom mode per block
~~~~~~~~~~~~~~~~~~~~~~~

The matched filter expects a channel's exponent to change only at block
boundaries (periods that are multiples of 16). The delay D is a multiple of
16, so the delayed sample's blocks line up with the output's. Each antenna
of a victim decides once per output block whether the block is cancelled, in
the compute of the block's first output (``m mod 16 == 0``) and in the first
compute after the victim's enable. The block is cancelled when the pairing
is active, ``ex < 7`` and ``U`` is not empty. The decision holds to the end of
the block. If the pairing goes inactive inside a cancelled block (the
source is disabled or becomes a victim), ``U`` is empty for the rest of that
block, whose samples still leave in headroom mode, and the exact bypass
starts at the next block boundary. A sample of a cancelled block
whose own exponent is below 7 leaves as ``out`` with exponent ``ex + 1``.
Every other sample leaves exactly as it was read from the delay line, with
no leakage, no update and no saturation.

The exponent cannot be raised past 7, so a block at exponent 7, whose
victim signal is within 6 dB of the channel filter's full scale and far
above any leakage, is passed. A victim without usable symbols at the start of
a block passes that block unchanged, so a source whose squelch stays closed
gives exactly the stream with cancellation off, and the 11-bit resolution of the headroom mode
is spent only where there is something to cancel. An exponent change inside
a cancelled block can only come from the zeros after an enable, whose
exponent does not matter.

Adaptation
~~~~~~~~~~

After a cancelled sample with ``U`` not empty, each antenna updates the taps
of its usable symbols from the error ``d``, turned back into the source's
frame::

    E    = d << ex
    es   = clamp((rs(E.re*rc + E.im*rsn, 15), rs(E.im*rc - E.re*rsn, 15)), -2**23, 2**23 - 1)
    emax = largest e_k over U (this antenna's lane)
    inc  = (es * conj(y_k)) << e_k                         for every k in U
    w[j_k] = clamp(w[j_k] + rs(inc << NORM_UP, 2*emax + step), -2**(TAP_W-1), 2**(TAP_W-1) - 1)

The shift ``2*emax + step`` is the normalization. The block normalization
keeps every symbol's mantissa within a few bits of full scale, so
``2**(2*emax)`` follows the power of the symbols in the window to within a
constant, which ``NORM_UP`` and the step absorb. A step of ``s`` then
corresponds to a normalized LMS step of about ``2**-s`` (the float study
gives the exact relation). Each tap index appears at most once in ``U``, so
every update adds to exactly the tap value that the leakage used.

The step is ``CANCEL_STEP.SLOW`` when any of these holds in the compute, and
``CANCEL_STEP.FAST`` otherwise:

* the victim's timing unit is acquiring, from a burst start to its
  acquisition point, or was so in one of the victim's last 16 computes,
* the victim's frame sync is searching or has a frame open, or
* the victim's rise hold, below, is running.

The compute of output ``t + 1`` starts when output ``t`` leaves, which has not
reached the matched filter yet, so both flags are taken as the victim's output
of period ``t - 1`` and the symbols completed by it left them. The
16 computes after the acquisition cover the replay, which can take a few
periods when many channels replay at once, until the frame sync searches
the replayed burst's symbols.

The plan also took the victim's squelch, but the float study showed that
leakage from about 4 dB above the level L1 opens the victim's squelch, and
from about 8 dB above it starts false bursts, so the step stayed slow and the
canceller never converged (a residual 3 to 11 dB above the noise after 2,000
symbols at L1 + 5 and L1 + 10 dB). A victim burst is covered without it: the
rise hold starts D periods ahead of the ramp and lasts until after the burst
start, the acquisition runs from the burst start for 96 periods, and the frame
sync searches from the burst's first symbol on. With the acquisition in place
of the squelch the canceller converged at L1 + 10 dB in about 900 symbols.

During the victim's own burst its signal is noise to the LMS, and a fast step
would leave a residual of about ``mu/2`` of the victim's power. The burst
start comes only after the ramp has passed the matched filter, so the unit
watches the power at the delay line's input, which runs D periods ahead of
the subtraction. Per victim and antenna it keeps a short average ``s`` and a
slow average ``f`` (4 fraction bits each) of the log power of ``x(t)``, with
``p = log_power`` of the package (256 per octave, exponent included)::

    s = s + (((p << 4) - s) >>> 2)
    f = count < RISE_WARMUP ? s : f + ((s - f) >>> 6)      (with the new s)
    rise = some antenna has count >= RISE_WARMUP and (s >> 4) > (f >> 4) + RISE_DELTA
    hold = rise ? RISE_HOLD : max(hold - 1, 0)

``count`` counts the victim's samples before the current one since its
enable, saturating at ``RISE_WARMUP``, so the 65th sample after the enable is
the first whose rise counts. During the warm-up ``f`` follows ``s``, so the
noise level does not read as a rise when the warm-up ends. The enable
clears ``s``, ``f``, ``hold`` and ``count``.

The slow step therefore starts some D periods before a victim burst's ramp
reaches the canceller, and covers the 24 or so periods until the burst start.
A second frame found in the running stream is adapted at the slow step too,
because the frame sync is then searching or has its frame open, and a rise
on leakage alone costs one search period at the slow step.

Clearing the taps
~~~~~~~~~~~~~~~~~

A victim's taps and ``phi`` are cleared

* at its channel enable,
* at its first compute after a write to the phase increment of the victim or
  of its source (a retune event of the register block, taken in the cycle
  it arrives), and
* at its first compute in or after the ``ready`` period of its source's
  burst-start symbol, because a new burst brings a new timing phase, carrier
  offset and transmitter, and
* in every compute whose pairing is not active, so taps learned before the
  source was disabled, re-enabled or made a victim are never used again.

The burst-start clear waits for ``ready`` so that it falls on the same
sample whatever cycle the token arrived in. The unit keeps, per channel, a
toggle and the ``ready`` of its newest burst-start token, and per victim the
toggle it last applied, which follows the source's toggle in every compute
whose pairing is not active and at the victim's enable. A victim's taps are read as zero after a clear until
each is written again, on each antenna, so no RAM sweep is needed.

A ring entry carries only the low 8 bits of its position, so an entry left
from a stream that ended could match a window again 256 periods later. Each
channel therefore counts its samples since its last token, and when the
count reaches 64 every slot of that channel is marked unwritten. No window
reaches back 64 periods, so no usable entry is lost, and a running stream
writes a token every four periods or so. The canceller therefore
protects a victim burst that starts after the source burst is established,
which is its acquisition (about 26 symbols) plus the convergence time that
the float study gives.

Reference flag and time stamps
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

For every output sample the unit notes whether it was *referenced*: some
antenna's sample was cancelled with ``U`` not empty. The flags of the last
256 periods of every channel are kept in a 256 x 16-bit register array,
written for every output (zero for a channel that is not a victim). The
frame sync reads the flag of period ``p - 16`` for every decision of period
``p``, the output sample at the centre of that symbol's matched-filter
support, and keeps a per-channel count of consecutive referenced symbols. A
frame whose 16 sync symbols were all referenced gets record status bit 6
(Interface specification, Record layout).

A victim's time stamps subtract D from the period at which the frame sync
reads the station-time ring, so a record gives the same station time with
cancellation on and off. The entry read is then about 110 periods old, well inside the 256 entries of the ring.

Timing unit additions
~~~~~~~~~~~~~~~~~~~~~

The timing unit keeps per channel the net count ``slip`` (8 bits, two's
complement, wrapping) of the sample slips and stuffs since the burst start,
the sum of ``b[k] - b[k-1] - 4`` over the burst's symbols, zero on symbol 0.
A stuff (base moved by 5) adds one and a slip (base moved by 3) subtracts
one. Every sample
written into its buffer also stores the channel's squelch state as the burst
detector left it after the channel's previous sample, and a symbol's
``squelch`` is that bit of its last support sample ``b + 2``. ``ready`` and
``replay`` are as given above, with ``A`` the acquired period of the running
burst. The four fields go on every token and do not change any other field.

Unit structure
~~~~~~~~~~~~~~

One compute engine serves every victim. Per sample it reads the source's
ring entries in the tap window, multiplies the usable ones with the taps on
one complex multiplier per antenna (the two antennas in lockstep), rotates
the leakage with one rotator per antenna, forms the output and the error,
rotates the error back and runs the updates on the same multipliers. Every
step has a fixed cycle after the sample's arrival, so nothing is queued and
nothing stalls. A compute takes 45 cycles, but each shared resource is busy
for less than 40 of them, so a compute that starts 40 cycles after the
previous one never meets it. Computes of one victim are at least 640 cycles
apart, so no per-victim state needs forwarding.

The unit is split into ``lrx_canceller`` (settings, sample path, delay line,
ring reads and usable rule, block mode and step, acquisition hold, stored
outputs, reference flags), ``lrx_canceller_ring`` (symbol rings, ring age and
burst-start toggles), ``lrx_canceller_rise`` (rise detector),
``lrx_canceller_phase`` (phase difference and rotation lookup),
``lrx_canceller_taps`` (tap RAM, written flags, candidate buffer and
update-pass addresses) and two instances of
``lrx_canceller_lms`` (multipliers, accumulator, rotator and arithmetic of one
antenna).

Ring window
^^^^^^^^^^^

The window of sample ``n`` covers the nominal positions ``n + J0 - N + 1`` to
``n + J0``. These 48 positions touch at most 13 slots, so a compute reads the
13 slots from the one of ``q = n + J0 - N + 1`` upwards (modulo 16) and
applies the usable rule to each entry it finds. One burst's grid gives at
most 12 usable entries, and the 13th slot covers an entry of another burst at
the far end of the window. In general the count is
``min((N - 1) / 4 + 2, 16)`` and follows ``CANCEL_TAPS``.

The ring is read in cycles ``t+1`` to ``t+13`` while tokens keep arriving. A
token written into a slot in those cycles may or may not be seen by the
compute. In the timing unit's token order this never changes a result. A
token is never due in the period it is written in, and the entry it replaces
is outside every window of that time: a streaming token replaces the entry
64 positions back, and a replay, which starts 96 periods after the old stream
ended, replaces entries older than the oldest position of any window then.

The ring age of a channel counts up with each of its samples and restarts at
every token that the ring takes. A token taken in the cycle of a sample of
its own channel counts as arriving before that sample, as the model takes
them. The sample with which the count reaches 64 marks the channel's slots
unwritten in its own cycle. That never falls inside another victim's read of
those slots, because samples are at least 40 cycles apart.

The burst-start toggle and its ``ready`` show a token already in the cycle it
is written, one cycle after the ring takes it. The clear decided in ``t+1``
therefore sees every token taken up to cycle ``t``, and a victim enabled in
cycle ``t`` takes as applied every burst start up to ``t-1``, which is the
model's order of symbols before samples.

Schedule
^^^^^^^^

With the victim's sample arriving in cycle ``t``:

======================  =================================================================
Cycle                   Step
======================  =================================================================
``t``                   Output of period ``t`` leaves, settings, steps, increments and
                        flags sampled, retune taken
``t+1``                 Delay line written and read, rise detector starts, clear decided,
                        acquisition hold written back
``t+1`` to ``t+13``     Ring reads of the 13 window slots
``t+2``                 Taps cleared (written flags), phase difference taken, delayed
                        sample registered
``t+3``                 Phase difference advanced, sine lookup
``t+3`` to ``t+15``     Usable rule, tap reads of usable entries, candidate buffer written
``t+4``, ``t+5``        Cosine lookup, quadrant signs
``t+5`` to ``t+17``     Leakage operands on the multipliers
``t+8``                 Rise hold known
``t+16``                Usable set known: block mode, step, shift ``2*emax + step``
``t+20``                Accumulator complete
``t+21`` to ``t+24``    ``S``, forward rotation products, ``L``, ``Lm``
``t+25``                ``out`` and ``E`` formed, output stored
``t+26``                Saturation event, back rotation products
``t+27``                ``es`` formed, update pass starts
``t+28`` to ``t+40``    Update operands on the multipliers
``t+29`` to ``t+41``    Taps of usable entries read again
``t+32`` to ``t+44``    New taps written, written flags set
======================  =================================================================

The ring's read port is busy from ``t+1`` to ``t+13``, the tap RAM's read port
from ``t+3`` to ``t+41``, the multipliers from ``t+5`` to ``t+40`` and the tap
RAM's write port from ``t+32`` to ``t+44``, which is its only user. Values the
update pass needs after ``t+40`` (victim, tap base, shifts, update enables)
are copied in ``t+16``, because the next compute may take the launch
registers in ``t+40``.

The update pass reads every usable tap a second time instead of keeping the
13 taps of the leakage pass, which saves 1,664 flip-flops. No other compute
writes the victim's taps in between, so the read returns the value the
leakage used.

The update arithmetic folds ``<< e_k``, ``<< NORM_UP`` and the rounding shift
into one shift by ``sh = 2*emax + step - e_k - NORM_UP``. For ``sh >= 1`` it
adds ``2**(sh-1)`` to the complex sum ``v`` and shifts right by ``sh`` (the
result is 0 from ``sh = 41`` on), and for ``sh <= 0`` it shifts ``v`` left by
``-sh``. Both are exactly ``rs((v << e_k) << NORM_UP, 2*emax + step)``. The
shifted value is saturated to 34 bits before the tap is added, which cannot
change the clamped tap.

Per-victim state
^^^^^^^^^^^^^^^^

Every write-back of a compute (fill count, acquisition hold, phase
difference, block mode, rise state, stored output, applied toggle, taps) is
dropped when the victim's channel was disabled at any time since the sample
arrived, so a short disable inside a compute still leaves the victim as
cleared. The per-channel state that a compute reads (ring slots, written
flags, phase difference, block mode, fill count, acquisition hold) is cleared
when the enable rises rather than while it is low, so a disable of the victim
or its source never changes a compute that has started, nor its saturation
event. The ring age is not cleared at the enable, which makes no difference
because the enable empties the ring anyway. Settings taken at a rising
enable apply from the cycle after it. The phase difference advances
at every compute of a victim, also in a disabled case, with the increments
of that compute. At a victim's enable the unit takes its source's current
burst-start toggle as applied, so only a burst start whose token arrives
after the enable clears the victim's taps.

The acquisition hold is read with the acquiring bit in cycle ``t``, which
decides the step, and its new value is written back in ``t+1``. The pairing
is sampled in ``t`` as well. A compute whose pairing is not active clears the
written flags and the phase difference in ``t+2`` like the other clears,
after which the phase difference advances as usual, and it takes the
source's toggle as applied in ``t+1``.

A cleared tap has its written flag clear and reads as zero on both antennas.
The update pass writes both antennas of a tap index together, the unchanged
(or zero) word for an antenna whose sample was not cancelled, so a tap
written for one antenna never shows the other antenna's value from before
the clear. The saturation event is raised in ``t+26`` of the compute that
saturates, with the victim's channel, and is raised also when a disable
drops the stored output.

The reference flag of an output is written in ``t+1`` of the sample with
which it leaves, together with the zero flags of channels that are not
victims. ``o_reference`` is registered, so the frame sync's address in cycle
``c`` gives the flag in ``c+1``. The unit assumes that a victim's samples
carry consecutive periods, which the front end's period counter gives, and
checks it.

Storage
^^^^^^^

=======================  ============================  =================================
Storage                  Size                          Kind
=======================  ============================  =================================
Delay line               1,024 x 54 bits (16 channels  ``lrx_ram_1r1w``, 8 banks of
                         x 64 periods x 2 antennas)    ``fakeregfile_128x64``
Taps                     768 x 128 bits (16 victims    ``lrx_ram_1r1w``, 6 banks of two
                         x 48 taps, both antennas)     ``fakeregfile_128x64``
Symbol ring              256 x 87 bits (position,      ``lrx_ram_1r1w``, 2 banks of two
                         ready, squelch, both lanes)   ``fakeregfile_128x64``
Ring written flags       16 x 16 bits                  registers
Ring age                 16 x 7 bits                   registers
Tap written flags        16 x 48 bits                  registers
Candidate buffer         13 x 77 bits                  registers
Reference flags          256 x 16 bits                 registers
Per-victim state         settings, phase difference,   registers
                         block mode, rise state,
                         acquisition hold, stored
                         output, fill count
=======================  ============================  =================================

No register-file macro is deeper than 128 words, so ``lrx_ram_1r1w`` splits
these arrays into banks by the upper address bits. The tap address is
``48 * victim + j``, which fills six banks exactly. The delay line's address
is ``{channel, period mod 64}``, with 64 the power of two at or above ``D``.

Assertions
~~~~~~~~~~

* No token is written into the ring in or after its ``ready`` period, and no
  unmarked token arrives after a compute that needed it.
* ``victim`` and ``source`` stay the same while their channel is enabled.
* A sample of a block decided as passed, or of a channel that is not a
  victim, leaves exactly as it entered the delay line or the unit.
* A victim's output exponent changes only at block boundaries or where the
  delayed sample's own exponent changes.
* No output of a channel depends on another channel's data except through
  its active pairing: the taps of a victim are written only in its computes,
  and the ring entries read by a compute are its source's.
* The delay line's read never returns a sample written before the victim's
  enable.
