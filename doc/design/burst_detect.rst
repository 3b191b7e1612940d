Burst detector
==============

The burst detector watches the matched filter output of every channel and
tells the timing unit where a burst begins. For each sample it computes the
power on a log2 scale, averages it over one symbol, and compares that
short-term power with a slowly moving noise floor and with the absolute
squelch levels. It also owns the arming rule of the burst life cycle described
in the Interface specification, so it decides when a ramp may start a new
burst. All sixteen channels share one pipeline, and the per-channel state is
kept in register arrays indexed by the channel number of the sample.

Every sample carries both antennas, and the two lanes go through the pipeline
side by side in the same cycles. Each antenna has its own log history, noise
floor and sample count, while the squelch, the counters, the arming state, the
calm spell and the release state belong to the channel. The Design
specification, section Two-antenna diversity, gives the rules that combine the
antennas and the weights that a burst start carries. With antenna B disabled
they reduce to the single-antenna rules below.

Ports
-----

=======================  =========  ===============  ===========================================
Port                     Direction  Type             Meaning
=======================  =========  ===============  ===========================================
i_clk                    in         1                360 MHz clock
i_rst_n                  in         1                Synchronous reset, active low
i_enable                 in         chan_mask_t      Channel enable, low clears the channel
i_antenna_enable         in         2 x chan_mask_t  Effective antenna enables, index 0 is A, low clears that antenna
i_ramp_delta             in         power_t          Ramp threshold above the noise floor
i_squelch_open           in         power_t          Squelch open level
i_squelch_close          in         power_t          Squelch close level
i_squelch_hang           in         16               Squelch hang time, samples
i_bridge_time            in         16               Bridge time, samples
i_noise_shift            in         4                Noise floor time constant, ``2**shift`` samples
i_valid                  in         1                Matched filter sample present
i_sample                 in         mf_sample_t      Matched filter sample, both lanes
i_frame_open             in         chan_mask_t      A frame is open on the channel (frame sync)
i_header_due             in         chan_mask_t      A header check is due within two decisions (frame sync)
i_release                in         chan_event_t     The frame sync has released the channel's burst
o_burst_start_valid      out        1                Burst start event present (one cycle)
o_burst_start            out        burst_start_t    Channel, period and weights of the burst start
o_burst_event            out        chan_event_t     The same event for the counters
o_squelch_open           out        chan_mask_t      Squelch state per channel
=======================  =========  ===============  ===========================================

The configuration inputs are sampled when a sample uses them and may change at
any time. The defaults of the register block are ``RAMP_DELTA`` 0x4C0 (14.3 dB),
``SQUELCH_OPEN`` 0x1000, ``SQUELCH_CLOSE`` 0xE00, ``SQUELCH_HANG`` 16,
``BRIDGE_TIME`` 256 and ``NOISE_SHIFT`` 8, and the tests use these values
unless a test says otherwise. The back end connects ``i_antenna_enable`` to
``antenna_enable`` of its configuration, which the register block forms from
``CHAN_ENABLE`` and ``ANT_ENABLE``. The unit also ANDs it with ``i_enable``.

Sample power
------------

For a sample lane with mantissas ``i``, ``q`` and exponent ``e`` the detector forms
the exact power of the mantissas, ``P = i*i + q*q`` (at most ``2**31``, 32
bits unsigned). The power in power units is a piecewise-linear log2 that is
exact at every power of two::

    if P == 0:  p = 0
    else:       k = index of the highest set bit of P      (0..31)
                f = floor(P * 256 / 2**k) mod 256           (the 8 bits below the leading one)
                p = 256 * (k + 2*e) + f

For example ``i = 300``, ``q = -400``, ``e = 2`` gives ``P = 250000``,
``k = 17``, ``f = 232`` and ``p = 256 * 21 + 232 = 5608``, while the exact
value of ``256 * log2(250000 * 16)`` is 5609.4. The error of this
approximation is between 0 and -0.090 in log2 units (about -0.26 dB), and the
largest value is ``256 * 45 + 255 = 11775``. The unit calls ``leading_one()``
and ``log_power()`` of ``lrx_pkg`` in two pipeline stages, and the timing unit
uses the same functions for its symbol power.

Averages
--------

Everything in this section is done for each antenna on its own, with that
antenna's log powers, history, count and floor. The short-term power ``s`` is
the mean of the log powers of the antenna's last four samples, the current one
included::

    s = (p + h0 + h1 + h2) >> 2        (floor)
    h2 = h1, h1 = h0, h0 = p           (after the sample)

The noise floor ``N`` is kept as a 32-bit unsigned accumulator ``acc`` with 16
fraction bits, ``N = acc >> 16``. Let ``n`` be the number of samples of the
channel processed before the current one since the antenna's last effective
enable or reset (saturating at 128). Then, with ``squelch`` the channel's
squelch state after this sample's update and ``above`` the antenna's own
``above_a`` as defined below::

    if n < 64:                           acc unchanged (0 after enable)
    elif n < 128:                        acc = acc + (p << 10)    (seed)
    elif squelch open:                   acc unchanged            (frozen)
    else:
        sh = noise_shift
        if above:   sh = sh + 4          (slow rise under a signal)
        acc = acc + (((s << 16) - acc) >>> sh)

The difference is a signed 33-bit value and ``>>>`` rounds toward minus
infinity. The seed uses the log power ``p`` of the sample itself, not ``s``,
so after the channel's 128th sample ``acc`` holds exactly 65,536 times the
mean log power of its samples 65 to 128 (counting from 1), and ``N`` is that
mean rounded down. The seed ignores the squelch. From then on the floor
follows the noise with the time constant ``2**noise_shift`` samples while the
squelch is closed, rises only 16 times more slowly while the short-term power
is above the ramp threshold, and does not move at all while the squelch is
open.

We skip the first 64 samples because they do not hold the real input level.
The matched filter starts with an empty history and needs 33 samples to fill
it. After a channel enable the front end also emits 16 periods of zeros from
its normalization delay line, and its FIR needs about 24 periods to fill, so
the matched filter output reaches the noise level of the antenna input after
about 50 samples. A floor seeded earlier lies far below the noise and rises
only at the slow rate, because the noise is then above the threshold, and
every noise peak during that climb can start a burst.

On Gaussian noise the seed lies within about 0.36 log2 units (1.1 dB rms) of
the floor that the tracking settles to later, close enough to start the normal
tracking right away. We tried a shorter seed followed by fast tracking
instead, but a fast floor chases the ramp of a burst that arrives just after
the warm-up and misses about one in ten of them. A burst present during the
seed window seeds the floor high, and the floor then decays with the normal
time constant once the squelch has closed.

While the seed is summed, ``N`` is only a partial mean, which does no harm
because ``above`` is 0 then. The sum stays below ``64 * 11775 * 1024``, well
inside 32 bits.

Squelch
-------

The squelch has a state (closed after enable) and a counter ``below`` of
consecutive samples under the close level. It looks at the enabled antennas
through ``open_level`` and ``close_level`` of the Two-antenna diversity
section, which are ``s >= squelch_open`` and ``s < squelch_close`` when only
antenna A is enabled::

    closed and open_level:               open, below = 0
    open and close_level:                below = below + 1,
                                         and if below >= max(squelch_hang, 1): closed, below = 0
    open and not close_level:            below = 0

With ``squelch_hang`` samples of hang the squelch closes on the
``squelch_hang``-th consecutive sample below the close level. A second counter
``quiet`` (16 bits, saturating) counts the consecutive samples after which the
squelch was closed, the current one included, and is 0 when the squelch is
open after the sample. ``o_squelch_open`` shows the squelch state of every
enabled channel.

Ramp detection and arming
-------------------------

The ramp condition of an antenna is ``above_a = warm_a and s > N + ramp_delta``
(17-bit compare, ``N`` before this sample's update), so ``above_a`` is 0 during
the antenna's warm-up. The channel terms ``warm``, ``above`` and ``low`` used
below combine the antennas as the Two-antenna diversity section gives them.
With antenna B disabled they are antenna A's terms. A rise across the threshold counts as a ramp only after a calm
spell, which is 16 consecutive samples (four symbols) whose short-term power
lies at or below the floor plus half the ramp delta. The counter ``calm``
(0 to 16) tracks the spell::

    low_a   = s <= N + (ramp_delta >> 1)     (17-bit compare, N before the update)
    ended   = after_frame or (release_pending and release_frame)

    not warm:                    calm = 16
    above and not wait:          calm = 0
    ended:                       calm = 16
    low:                         calm = min(calm + 1, 16)
    otherwise, calm < 16:        calm = 0
    otherwise, calm = 16:        calm = 16 (held)

    fire        = held and above and calm == 16 and not header_due
    wait        = held and above and calm == 16 and header_due
    after_frame = ended and above and not fire

``calm`` in ``fire`` and ``wait`` is the count before this sample, ``held``
is given below, and ``header_due`` is ``i_header_due[ch]`` in the cycle the
sample is evaluated.

So a sample between the two levels breaks a spell that has not yet reached 16
samples, but it does not undo a completed one, because the ramp of a burst
passes through that band on its way up. Every sample above the threshold
clears ``calm``, so a burst that stays above the threshold can start only
once. Reset and enable clear ``calm``, and every sample of the warm-up sets
it to 16, so a burst that arrives right after the warm-up needs no spell.

The release of a complete frame is the one exception. The frame ran to the
symbol count of its length field, so its burst is over, and the first sample
after the release that is not above the threshold completes the spell at
once. ``after_frame`` carries this over the samples of the fading frame that
are still above the threshold. A release ends a frame when ``i_frame_open`` of
its channel was high in some cycle from the evaluation of the channel's last
sample evaluated before the pulse cycle, up to and including the pulse cycle.
The frame sync drops ``i_frame_open`` in the cycle in which it sends the release
of a frame, while the release after an expired search comes with
``i_frame_open`` low. ``release_frame`` holds this for the pending release,
and it is cleared with ``release_pending`` by the sample that uses it.

A channel is armed by the first of its samples that meets the rule below, and
``armed`` is then held until the channel fires. An arming taken while no frame
was open is not carried into a frame, so on its first sample with the frame
open the channel neither fires on that arming nor stays armed unless the
bridge rule holds there::

    warm_a    = en_a and n >= 128
    arm_rule  = not frame_open ? (squelch closed after this sample) or release_pending
                               : quiet >= max(bridge_time, 1)
    held      = armed and (not frame_open or bridged)
    armed     = fire ? 0 : held or (warm and arm_rule)
    bridged   = frame_open and armed          (both after this sample)

``frame_open`` is ``i_frame_open[ch]`` in the cycle the sample is evaluated.
``bridged`` marks an arming taken or kept while the frame was open, so inside
a frame only the bridge rule arms the channel, and once it has, the channel
stays armed until it fires, as it does outside a frame. Without the mark the
re-arm on the ramp samples before the squelch opens (see below) would be
carried into the frame that the burst opens, and a fade of a few symbols,
which completes a calm spell, would then abort the frame.
An ``i_release`` pulse sets ``release_pending`` for its channel, and every
sample of that channel clears it after use. A pulse in the same cycle in which
a sample of that channel is evaluated is kept for the next sample.

A ramp can also meet a frame that is about to lock. The frame sync decides a
header only after the decisions of the sample that completes it, which come
out of the timing unit after the burst detector has evaluated that sample. A
burst start taken there would stop the running stream after the header and
close the new frame as an aborted record once its replay arrives, although
the squelch was never closed for the bridge time. ``i_header_due`` is high
while the channel's frame sync holds a candidate whose header completes on
one of the channel's next two decisions, two because a sample completes at
most two symbols. On such a sample the channel waits: it does not fire, it
stays armed and ``calm`` stays at 16, so the ramp is taken on the first later
sample that is still above the threshold and meets the rule. If the header
passes, that sample sees the frame open and the arming from outside the frame
is dropped, as above. If it fails, the burst starts a few samples late, well
inside the ramp symbols that the replay repeats. For example, a frame found in
the running stream at a level under the threshold, whose power rises across
it on the sample that completes its header, locks and ends in a complete
record, while the same rise two symbols before the header's last decision
starts a burst, which drops the candidate as every burst start does.

This holds when the frame sync has taken the decisions of the channel's
earlier samples by the time a sample is evaluated. A decision of a channel
running alone reaches the frame sync's control stage 80 to 120 cycles after
the matched filter sample that completes it, so the Interface specification
asks for at least 160 cycles between two samples of a channel. The paced
input gives a whole period (8,571 cycles), and the back-end testbench pads
shorter periods to 160 cycles. A replay is the exception, because its 28 or
so decisions come back to back, and the Known issues document lists it.

The calm spell is our addition to the arming rule of the life cycle, and it
keeps a running burst from firing again. The arming rule alone does arm a
channel inside a running burst in three cases. When ``N + ramp_delta``
lies below ``squelch_open`` the ramp fires a few samples before the squelch
opens, and the channel re-arms on those samples because its squelch is still
closed. A burst weaker than ``SQUELCH_OPEN`` never opens the squelch at all.
A release after a search that expired without a lock arms the channel while
the burst goes on. In each case the short-term power dips under the threshold
inside the burst, because a sample near an envelope null of D8PSK pulls the
four-sample log mean down (one sample at ``p`` = 1876 among samples at 4400
pulls it down by 631, about 2.5 log2 units), and a plain edge rule would fire
on the recovery. The dips last a few samples, while a real gap between bursts
brings the power back to the floor for longer. As an example, at the default
registers with bursts of 60 LSB rms per sample in noise of 17 dB Es/N0, the
power rose across the threshold 1,763 times on an armed channel inside 64
bursts, and the longest run of samples at or below the calm level inside them
was 4.

A burst that follows a complete frame after a gap of a few symbols still
fires on its own ramp, because the release of the frame ends the spell. After
a search that expired, a burst that follows within four symbols of noise
cannot complete a spell, and the frame sync finds its frame in the continuing
stream, as the Interface specification describes for back-to-back bursts.

The warm-up is 128 samples (32 symbols, about 3 ms) after reset or the
antenna's effective enable. The first sample that can arm the channel is the
129th of its first enabled antenna, so the earliest burst start is on the
130th. An antenna enabled later warms up on its own while the other one keeps
the channel running, and it can take part in a burst only after its warm-up. A retune clears
nothing here, and the floor follows the new noise level with its normal time
constant.

Threshold and false starts
--------------------------

The floor is the mean log power of the noise, which for complex Gaussian noise
lies 2.5 dB below its mean power, and ``s`` scatters around it with a long
upper tail. ``RAMP_DELTA`` therefore trades noise crossings against missed
ramps. A burst at Es/N0 = 15 dB (the signal power 15 dB above the noise power
in the symbol bandwidth) lifts ``s`` only about 17.5 dB (5.8 log2 units) above
the floor, so with ``RAMP_DELTA`` 0x600 (18 dB) about half of such bursts
start later than their sixth symbol or not at all.

The unit's directed tests drive white noise through the matched filter
coefficients from an empty history, and bursts with the frame's ramp, over 16
channels. The noise runs count the burst starts in 321,500 channel samples,
and the burst runs record the symbol on which each of 400 bursts at
Es/N0 = 15 dB on 15 LSB rms noise starts.

===========================  =======  =======  =======  =======
Input                        0x400    0x4C0    0x500    0x600
===========================  =======  =======  =======  =======
Noise, 3 LSB rms             5        0        0        0
Noise, 15 LSB rms            5        0        0        0
Noise, 100 LSB rms           0        0        0        0
Noise, 100 LSB rms, +0x800   6        0        0        0
Bursts started by symbol 5            400      400      211
===========================  =======  =======  =======  =======

The levels are rms values of the complex noise at the channel-filter
boundary with exponent 0. At 100 LSB rms the noise holds the default squelch
open most of the time, which keeps the channel disarmed, so that level is also
run with both squelch levels raised by 0x800. At 0x4C0 every burst started
within its four ramp symbols, nearly all on symbol 1 or 2, where symbol ``k``
counts from the matched filter output at the centre of ramp symbol ``k``. The
default of ``RAMP_DELTA`` is 0x4C0 for these
reasons.

Burst start
-----------

When a sample fires, the detector sends one event with the channel, the
sample's period and the weights of the burst, decided from both floors before
the sample's update by the table of the Two-antenna diversity section
(subsection Weights). With antenna B disabled the mask is always antenna A
alone and the shift is 0. ``o_burst_start_valid`` and
``o_burst_event.valid`` are high for one cycle, 7 cycles after the ``i_valid``
cycle of the firing sample. This is less than the minimum sample spacing, so
the event always reaches the timing unit before the channel's next sample.

Per-antenna and per-channel state
---------------------------------

Each channel ``c`` holds these registers for each antenna ``a``:

====================  =====  ======================================================
Register              Width  Meaning
====================  =====  ======================================================
``history_r[a][c]``   3x16   Log powers of the antenna's last three samples
``noise_r[a][c]``     32     Noise floor accumulator, 16.16
``count_r[a][c]``     8      Samples since the antenna's enable, saturating at 128
====================  =====  ======================================================

and these for the channel:

==================  =====  ======================================================
Register            Width  Meaning
==================  =====  ======================================================
squelch             1      Squelch open
below               16     Consecutive samples below the close level
quiet               16     Consecutive samples with the squelch closed
armed               1      Channel armed
bridged             1      Armed while the channel's frame was open
calm                5      Length of the calm spell, saturating at 16
after_frame         1      Frame released, power not yet under the threshold
frame_seen          1      ``i_frame_open`` high since the channel's last sample
release_frame       1      The pending release ends a frame
release_pending     1      Release pulse not yet used
==================  =====  ======================================================

Reset clears every register. A channel whose ``i_enable`` bit is low holds its
state cleared, and samples of a disabled channel are ignored, so a channel
starts from the cleared state when it is enabled. A sample already in the
pipeline when its channel is disabled is not written back and fires no event.
In the same way an antenna whose effective enable is low holds its three
registers cleared, and its lane of a sample is not written back, so a rising
antenna enable restarts that floor with the 64-sample skip and the 64-sample
seed. A floor step computed while the antenna was disabled is dropped even if
the enable rises again before the step is written. A disabled antenna adds
nothing to ``warm``, ``above``, ``low``, the squelch levels or the weights.

Pipeline and timing
-------------------

The pipeline has eight register stages: input, squares, sum, leading-one
position, log power, short-term average, the noise floor difference and the
shifted noise floor step. Both lanes take the same stages. The log history is
read while the short-term average is formed. In the same cycle we copy both
floors of the channel and the absolute difference of the two, so the
evaluation cycle needs only a 16-bit add and compare for the octaves of the
weights. The copy is exact, because a channel's floors change only in its own
floor step, 40 cycles or more before, or while the antenna is disabled, in
which case the antenna is not warm in the evaluation cycle.

The rest of the channel state is read and written in the following cycle,
6 cycles after ``i_valid``, when the event register is loaded, so the event
still leaves 7 cycles after ``i_valid`` as in release 1.0. The floor step is
shifted in the next cycle and added to the accumulator in the one after, which
writes it 9 cycles after ``i_valid`` (8 in release 1.0). The extra stage keeps
the barrel shift out of the accumulator write-back. Samples arrive at least 40
cycles apart, so a sample of the same channel at the minimum spacing always
finds the state of the previous one written back, and no forwarding is needed.
An assertion checks that no sample arrives while another is in the pipeline.

Assertions and cover points
---------------------------

* No ``i_valid`` while a sample is still in the pipeline.
* A channel fires only when it was armed, and it is disarmed after firing.
* A channel never fires on a sample that sees its frame open unless it is
  ``bridged``, nor while ``i_header_due`` of the channel is high. A waiting
  channel stays armed with ``calm`` at 16.
* On a sample with the frame open and ``bridged`` clear, the channel is armed
  afterwards only if it is warm and ``quiet`` meets the bridge time. A
  ``bridged`` channel stays armed until it fires.
* ``bridged`` is set only on an armed channel whose frame was open at its last
  sample.
* The calm count never exceeds 16, and a channel fires only after a complete
  calm spell, which the firing sample clears.
* A release is marked as the end of a frame only while it is pending.
* The log power and the noise floor of each antenna never exceed the largest
  log power (11775), and each floor is 0 until its seed starts.
* The floor copied a cycle early equals the live floor of every warm antenna.
* A disabled antenna keeps its history, floor and count cleared, is never warm
  and has no ``above``, squelch or floor step term.
* The count of an enabled antenna changes only in the write-back of a sample
  of its own channel.
* While both antennas of a channel are enabled and neither is warm, their
  counts step in the same cycle, and a sample that found both counts equal
  steps both floors or neither.
* The mask of a fire is never empty and holds only enabled, warm antennas.
* The weights of a fire follow the table of the Weights subsection for each
  floor case, recomputed in the assertions from copies of the floors and the
  ramp flags. With both floors valid, ``shifted`` names the noisier antenna,
  the shift equals the octaves of the floor difference within the cap, and
  beyond it the shift is 0 and the mask is the quieter antenna if its ramp
  fired and the noisier one if not.

The cover points are ``cover_both_antennas`` (a burst start with both antennas
in the mask), ``cover_weight_cap_zero`` (a burst start with both floors valid
and their difference beyond the cap), ``cover_weight_cap_noisier`` (the same
with the quieter antenna's ramp silent, so the noisier antenna takes the burst
alone), ``cover_floor_invalid`` (a warm, enabled antenna whose floor is below
``FLOOR_MIN`` at a burst start), ``cover_arming_dropped`` (an arming taken
outside a frame is dropped on the first sample with the frame open),
``cover_rise_at_open`` (the same on a sample above the threshold after a
complete calm spell), ``cover_wait_for_header`` (a ramp waits for a header
check) and
``cover_antenna_enable_mid_frame`` (an antenna enable changes while
``i_frame_open`` of that channel is high).

Tests
-----

The unit test drives the scenarios above with antenna B disabled, as in
release 1.0, and those in the table with both antennas or with a frame sync
that is about to lock. Every event, its weights and the squelch state are
compared with the bit-true model, which is also compared sample by sample
with a reference written from this section (squelch, floors, ``armed``,
``calm`` and the wait).

====================  ==============================================================
Scenario              Stimulus
====================  ==============================================================
``diversity``         Bursts on both antennas over independent noise, per channel:
                      equal noise, B 20 dB noisier, B enabled with zero input, B
                      36 dB noisier, B enabled inside an open frame, B alone, a
                      strong tone on B, and B disabled with signal on its input
``antenna_enable``    Random ``ANT_ENABLE`` fields every 250 samples, differing per
                      channel, with open frames and random releases
``noise_both``        Independent noise on both antennas of every channel, at the
                      default thresholds, with no burst start allowed
``silent_warmup``     Exact zeros on both lanes through the warm-up, then an abrupt
                      strong tone on A, on B or on both, so that no floor is valid
                      and the mask comes from the antennas whose ramp fired
``weights_cap``       Noise of 2 LSB rms on one antenna and 32 to 96 LSB rms on the
                      other, with bursts on the noisier antenna alone or on both, so
                      that either antenna takes a burst beyond the cap
``weights_no_floor``  One antenna on zeros and the other on a pattern whose floor is
                      128 or 192, then a tone on both, so that no floor is valid and
                      both ramps fire
``lock_race``         A ramp per channel that meets a lock: the frame opens on the
                      ramp's firing sample, ``i_header_due`` is high there and the
                      frame opens after it, or ``i_header_due`` falls again without a
                      lock (on a quarter of the channels with B 24 times noisier and
                      its burst six samples ahead). A fade longer than the bridge
                      time and a second burst inside the frame follow
====================  ==============================================================

In ``diversity`` the squelch levels are raised by 0x200 and antenna A carries
3 LSB rms of noise, so that antenna B 36 dB noisier stays under the squelch.
The test also checks from the table of the Weights subsection that B is left
out when dead, disabled or 36 dB noisier, takes part with a shift of at least 5
when 20 dB noisier, joins only after its own warm-up, and that the tone on B
stops every burst start while it lasts, because it keeps ``above`` high.

In ``lock_race`` the reference finds each ramp's firing sample before the run,
and the frame and ``i_header_due`` are placed around it. During the run we
count, from the reference's view of each sample, the rises on a frame's first
sample after an arming from outside the frame, the waits that end in a lock,
the waits that end in a late fire, and the bridged fires inside a frame. The
test fails if any count is zero. A late fire must come on the sample on which
``i_header_due`` has fallen, and at least one must carry other weights than
its first waiting sample would have had, because A's ramp rose during the
wait.
