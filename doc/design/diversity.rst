Two-antenna diversity
---------------------

Every channel can receive on two antennas, A and B, and combines them after
differential detection by maximal-ratio combining of the differential
products. From the tuner to the detector's differential product antenna B is
a second lane of the same datapath. The two lanes run in lockstep on the same
cycle, channel and RAM address, and each keeps its own scale, exponent, power,
noise floor and timing sums up to the combiner, so a broken or noisy antenna
costs the other one no resolution and never hides a ramp on it. Lane 0 of every token is
antenna A and lane 1 is antenna B. Release 1.0 behaviour is the case of
antenna B disabled on every channel, and the rules below reduce to the
release 1.0 arithmetic bit for bit in that case.

Enables
~~~~~~~

``ANT_ENABLE`` holds one enable per channel and antenna. The effective enable
of antenna ``a`` on channel ``c`` is ``CHAN_ENABLE[c] and ANT_ENABLE.a[c]``,
formed in the register block and handed to every unit as
``antenna_enable[a][c]``. The reset value is antenna A alone on every channel.

The tuner samples the effective enable in the channel's slot, like the phase
increment. A word whose antenna enable is low leaves the mixer as zero on that
lane (both ``re`` and ``im``), which is exactly the effect of zero ADC words on
that antenna for that channel. Nothing else in the front end is cleared or
restarted by an antenna enable: the CIC, channel filter and matched filter
then carry the filter response to zero input, which settles to exact zeros
after their lengths. A channel with both antennas disabled still produces its
samples, all zero.

Front end and matched filter
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each lane computes exactly the release 1.0 arithmetic of the tuner, the CIC,
the channel filter and the matched filter on its own antenna's words, with the
oscillator, the coefficients, the decimation, the period and the restart flag
shared. The block normalization keeps its own peak, shift and delay line per
lane, so each lane's exponent is chosen by its own block peak alone. The
matched filter aligns each lane's span to that lane's own largest exponent.
Both lanes' words of one channel share one RAM address and one word, and both
complex MACs use the same coefficient read.

Burst detector
~~~~~~~~~~~~~~

Each antenna ``a`` of a channel has its own log history, noise floor
accumulator and sample count ``n_a``, with the release 1.0 arithmetic of the
log power ``p_a``, the short-term power ``s_a`` and the floor
``N_a = acc_a >> 16``. The squelch, its counters, the arming state, the calm
spell and the release state stay per channel. While antenna ``a`` is not
enabled its state is held cleared, so a rising antenna enable restarts its
floor exactly as a channel enable does, with the 64-sample skip and the
64-sample seed. For each sample, with ``en_a`` the effective enable::

    warm_a  = en_a and n_a >= 128
    above_a = warm_a and s_a > N_a + ramp_delta
    low_a   = s_a <= N_a + (ramp_delta >> 1)

    warm    = warm_A or warm_B
    above   = above_A or above_B
    low     = (low_A or not warm_A) and (low_B or not warm_B)

``N_a`` is the floor before this sample's update. ``warm``, ``above`` and
``low`` then drive the calm spell, the fire rule and the arming rule exactly as
in release 1.0. The squelch uses the enabled antennas, warm or not, as release
1.0 used its one antenna during the warm-up::

    open_level  = (en_A and s_A >= squelch_open) or (en_B and s_B >= squelch_open)
    close_level = (not en_A or s_A < squelch_close) and (not en_B or s_B < squelch_close)

A closed squelch opens on ``open_level``, and an open squelch counts
``below`` on ``close_level`` and clears it otherwise. With both antennas
disabled ``close_level`` is 1 and ``open_level`` is 0, so the squelch stays
closed, and no antenna is warm, so the channel never fires. The squelch
levels are absolute, as in release 1.0, so they must sit above the noise of
every enabled antenna. An antenna whose noise alone holds the squelch open
keeps the channel from arming, exactly as a noisy input does with one antenna.
For example, with antenna B 20 dB noisier than A, ``SQUELCH_OPEN`` and
``SQUELCH_CLOSE`` are set above B's noise floor, and A's bursts then fire on
A's ramp whether or not they open the squelch. Each antenna's
floor update follows release 1.0 with its own ``n_a``, ``s_a`` and
``above_a`` and the channel's squelch state after this sample's update.

Weights
~~~~~~~

When a sample fires, the detector decides which antennas take part in the
burst and with what weight, from the floors ``N_A`` and ``N_B`` before the
sample's update. A floor is valid when its antenna is warm and the floor has
reached the floor minimum::

    valid_a = warm_a and N_a >= FLOOR_MIN          (FLOOR_MIN = 256, one octave above 1 LSB squared)

The floor minimum keeps a dead or unconnected input, whose floor sits near
zero, from taking the weight away from the live antenna. The warm-up of a
floor is the 128 samples of ``warm_a`` (``FLOOR_WARMUP``), counted from the
antenna's own enable. The decision is carried as ``weights = (mask, shifted,
shift)``:

==========================  ==================================================
Floors                      Weights
==========================  ==================================================
Both valid                  ``d = (|N_A - N_B| + 128) >> 8`` octaves, rounded
                            half up. ``shifted`` is B if ``N_B >= N_A``,
                            otherwise A. If ``d <= WEIGHT_CAP`` (7), ``mask``
                            is both and ``shift = d``. Otherwise ``mask`` is
                            the quieter antenna alone if its ramp fired
                            (``above`` of the quieter antenna), and the
                            noisier antenna alone if not, with ``shift = 0``.
One valid                   ``mask`` is that antenna, ``shifted`` is A,
                            ``shift = 0``.
None valid                  ``mask = {above_B, above_A}``, the antennas whose
                            ramp fired, ``shifted`` is A, ``shift = 0``.
==========================  ==================================================

The weight of antenna ``a`` is ``2**-shift`` if ``a`` is ``shifted`` and in
``mask``, 1 if it is in ``mask`` otherwise, and 0 if it is not in ``mask``. A
fire needs ``above``, so ``mask`` is never empty. The noisier antenna gets
``2**-d``, the ratio of the two noise powers to the nearest octave, which is
the maximal-ratio weight for equal signal powers. Beyond the cap (from 7.5
octaves after the rounding, about 22.6 dB) its
share of the combined signal to noise is below 1 %, and a saturated shift
would let its noise dominate, so it is left out. For example ``N_A = 1200``
and ``N_B = 2900`` give ``d = 7`` (``(1700 + 128) >> 8``) and weights 1 and
1/128, while ``N_B = 3200`` gives ``d = 8`` (``2128 >> 8``) and B is left
out. ``shifted`` names the noisier antenna also when it is left out, and
when both floors are equal it names B.

The floors measure noise alone, so they cannot tell a dead input from a
quiet live one. A disconnected input still carries its converter's own
noise, and with 2 LSB rms of it the floor is about 280, above the floor
minimum. Against a live antenna with 32 LSB rms of noise (floor about 2,200)
that gives ``d = 8``, and without the ramp test the dead input would take
the burst alone. The ramp test settles it: with equal signal gains a burst
lifts the quieter antenna ``d`` octaves further above its own floor than the
noisier one, so the quieter ramp fires first or in the same sample. A fire
beyond the cap on the noisier antenna alone therefore means that the quieter
one carries no signal (a dead input or a deep fade), and the noisier one
takes the burst alone. Below the cap both antennas stay in, because there
the two ramps fire at nearly the same time and either can come first. For
example ``N_A = 283``, ``N_B = 2222`` and a burst on B alone give ``d = 8``
with only ``above_B`` set, so ``mask`` is B alone and ``shifted`` is B.

The weights go out on the burst start event and the timing unit puts them on
every symbol token of that burst, so they are fixed from the burst start to
the next one on the channel and are never read from shared state. An antenna
enabled in mid-frame therefore does not join that frame, and one disabled in
mid-frame drains to zero like a fade. A second frame found in the running
stream keeps the weights of the burst it was found in.

Timing unit
~~~~~~~~~~~

The sample buffer word holds both lanes, and the unit keeps release 1.0's
window sums ``re_a`` and ``im_a`` per antenna, each
unweighted and exact, because every sum subtracts a term recomputed from the
overwritten sample and must compute it the same way on entry and exit. The
fill count and the clearing at reset, enable and burst start are common to
both antennas. The weights of a burst start take effect with its clearing of
the sums, at the channel's next sample, so the estimate of the firing sample
itself still uses the previous burst's weights. An estimate combines the sums when it is read, with the
weights of the burst start that began the window, as 49-bit signed values::

    re = sum over a in mask of (re_a >>> shift_a)
    im = sum over a in mask of (im_a >>> shift_a)
    sh = min(rs(re), rs(im))            rs(v): redundant sign bits of the 49-bit v (0..48)
    x  = (re << sh) >>> 31              18 bits signed
    y  = (im << sh) >>> 31

with ``shift_a = shift`` for the ``shifted`` antenna and 0 for the other.
The angle and the timing follow as in release 1.0. With one antenna in the
mask and no shift this is exactly the release 1.0 normalization of that
antenna's 48-bit sums.

The interpolator computes each symbol on both lanes from the same base and
fraction, each lane aligned to its own largest exponent in the support and
rounded and renormalized by the release 1.0 rule on its own. It then forms
each antenna's running power. With ``P = i*i + q*q`` of the symbol lane and
its exponent ``e``, ``p`` is the log power of the Burst detector section, and
the channel keeps, per antenna, an 18-bit average ``v`` with 4 fraction bits::

    burst_start symbol:   v = p << 4
    other symbols:        v = v + (((p << 4) - v) >>> 2)
    power                 = v >> 4

``>>>`` rounds toward minus infinity and ``v`` never exceeds ``11775 << 4``.
Every symbol token carries ``power`` of both antennas after its own update,
with the weights of its burst. The back end looks at the antenna enables
only in the burst detector, so a disabled antenna's symbols are zero once the
front end's filters have drained, and its power then falls to 0 within a few
symbols.

Combining in the detector
~~~~~~~~~~~~~~~~~~~~~~~~~

The detector keeps the previous symbol of each antenna with its exponent. For
each antenna ``a`` in the symbol's mask it forms the release 1.0 product
``z_a = (zi_a, zq_a)`` of the symbol lane with the lane's reference (the
previous symbol of that antenna, or ``(16384, 0)`` with exponent 0 on the
burst start symbol and when nothing has been stored since reset or the last
channel disable), and the product's scale::

    t_a = e_a + eref_a - shift_a                 (-7 to 14)

The combined product is aligned to the largest scale in the mask::

    T  = max over a in mask of t_a
    zi = sum over a in mask of (zi_a >>> (T - t_a))        (34 bits signed)
    zq = sum over a in mask of (zq_a >>> (T - t_a))

An antenna outside the mask adds nothing, and its reference is still updated.
The angle, the eighth-power estimate, the decision and everything after work
on ``(zi, zq)`` with the release 1.0 scaling to the CORDIC, which takes the
width of the wider of the two. With one antenna in the mask and no shift,
``(zi, zq)`` is that antenna's product, as in release 1.0. For D8PSK the sum
of differential products weights each branch by its own signal power, so with
the noise weights above the sum is the maximal-ratio combination. Rounding the
weights to powers of two costs at most about 0.1 dB against exact weights.

Records
~~~~~~~

The frame sync takes both antennas' powers and the weights from the decision
of the candidate that locks, like the timing and frequency, so a record gives
each antenna's running power at the last sync symbol together with the
burst's mask and shift. The Interface specification, section Record layout,
gives their place in the header. Diversity adds no way to lose a frame and no
counter.
