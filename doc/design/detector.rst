========
Detector
========

The detector turns each interpolated symbol into three hard bits. For each
antenna it forms the differential product of the symbol lane with the previous
symbol of the same antenna and channel, and it combines the products of the
antennas that take part in the burst into one product. It takes the angle of
that product with a CORDIC and subtracts a frequency estimate before slicing
the angle into one of eight sectors. The frequency estimate is
an eighth-power estimate: eight times every differential angle is turned into
a unit vector, the vectors of the last 32 symbols of the channel are summed,
and the angle of the sum divided by 8 is the rotation per symbol. The estimate
is unambiguous to 1/16 of the symbol rate (656 Hz), and successive estimates
are unwrapped so that noise near 600 Hz does not flip it by a whole sector.
The eightfold ambiguity that is left is resolved by the frame sync.

The unit is one in-order pipeline that takes one symbol per cycle. Every piece
of per-channel state is read and written in a single stage, so symbols of one
channel can follow each other back to back without forwarding or stalls.

Ports
=====

==============  =====  ============  ===========================================
Port            Dir    Type          Meaning
==============  =====  ============  ===========================================
``i_clk``       in     1             Clock
``i_rst_n``     in     1             Synchronous reset, active low
``i_enable``    in     chan_mask_t   Channel enables
``i_valid``     in     1             Symbol present
``i_symbol``    in     symbol_t      Symbol from the timing unit
``o_ready``     out    1             Symbol taken when ``i_valid`` is also high
``o_valid``     out    1             Decision present
``o_decision``  out    decision_t    Decision to the frame sync
``i_ready``     in     1             Decision taken when ``o_valid`` is high
==============  =====  ============  ===========================================

Arithmetic
==========

All angles are 16-bit two's complement with a full turn of 65,536, and all
angle sums and differences wrap modulo 65,536. The CORDIC is ``lrx_cordic``
with ``IN_W`` = 18 and ``ANGLE_W`` = 16, and ``cordic(x, y)`` below means its
exact output angle for those inputs. ``>>>`` is an arithmetic (flooring) right
shift.

Differential product
--------------------

Let ``s_a = (i_a, q_a)`` be the mantissas of lane ``a`` of the symbol and
``e_a`` its exponent. The reference ``r_a`` of that lane is the previous
symbol of antenna ``a`` on the channel, with its exponent ``eref_a``, or the
constant ``(16384, 0)`` with exponent 0 when the symbol carries
``burst_start`` or when no symbol of the channel has been stored since reset
or the last channel disable. Each antenna's product is an exact 33-bit value::

    zi_a = i_a * ri_a + q_a * rq_a
    zq_a = q_a * ri_a - i_a * rq_a

Every lane is stored as the next reference, whether or not its antenna is in
the mask, so an antenna that joins at the next burst start already has its
own previous symbol.

Combining
---------

The products are combined with the weights the symbol carries (mask, shifted
antenna and shift, fixed for the burst). The scale of antenna ``a`` is::

    t_a = e_a + eref_a - shift_a                 (-7 to 14)

where ``shift_a`` is the weight shift for the shifted antenna and 0 for the
other. Every product in the mask is aligned to the largest scale ``T`` in the
mask and the aligned products are summed into 34 bits::

    zi = sum over a in mask of (zi_a >>> (T - t_a))
    zq = sum over a in mask of (zq_a >>> (T - t_a))

An antenna outside the mask adds nothing. With antenna A alone and no shift,
``(zi, zq)`` is antenna A's product, which is the release 1.0 product, because
release 1.0 dropped the common exponent and so does a single-antenna sum.

For example, take lane A with ``e_A = 3`` against a reference with
``eref_A = 3``, lane B with ``e_B = 1`` and ``eref_B = 2``, and weights that
shift B by 2. Then ``t_A = 6``, ``t_B = 1`` and ``T = 6``, so antenna B's
product is shifted right by 5 before it is added to antenna A's.

Scaling to the CORDIC
---------------------

The combined pair is scaled by a common power of two so that the wider of the
two just fits 18 bits. Let ``w(v)`` be the smallest two's complement width that holds
``v`` (1 for 0 and -1), ``b = max(w(zi), w(zq))`` and ``n = b - 18``. Then::

    x = zi >>> n,  y = zq >>> n     (n >= 0)
    x = zi << -n,  y = zq << -n     (n < 0)

and the differential angle is ``theta = cordic(x, y)``. The same rule, applied
to the 17-bit window sums, feeds the second CORDIC. Note that the CORDIC of
``(0, 0)`` is not zero (it is the sum of its arctangent table), and the models
must reproduce that value.

Eighth-power window
-------------------

Eight times the angle is quantized to 64 directions. The rotor index is::

    r = ((theta + 64) >>> 7) mod 64

and it selects a unit vector from a 64-entry table with 12-bit signed entries
``ROTOR_COS[r] = round(2047 * cos(2 * pi * r / 64))`` and
``ROTOR_SIN[r] = round(2047 * sin(2 * pi * r / 64))`` (round half away from
zero). The table is written out in the RTL and produced by the detector table
script.

Each channel keeps the rotor indices of its last 32 symbols in a history,
together with a write position ``pos`` (0 to 31), a fill count ``fill`` (0 to
32) and the window sums ``sx`` and ``sy`` (17-bit signed, ``|sx|, |sy| <= 32 *
2047``). A symbol that does not carry ``burst_start`` updates them in this
order:

1. If ``fill = 32``, subtract ``ROTOR_COS`` and ``ROTOR_SIN`` of the entry at
   ``pos`` (the oldest term) from ``sx`` and ``sy``.
2. Add ``ROTOR_COS[r]`` and ``ROTOR_SIN[r]``, write ``r`` at ``pos``.
3. ``pos = (pos + 1) mod 32``, ``fill = min(fill + 1, 32)``.

A symbol that carries ``burst_start`` clears ``sx``, ``sy``, ``pos`` and
``fill`` and adds no term, because its product is taken against the constant
reference. The window therefore restarts at the burst start, and the first 31
symbols after it use a partial window of 1 to 31 terms.

Frequency estimate and unwrapping
---------------------------------

After the update, ``psi = cordic(scaled sx, sy)`` and the raw estimate is
``raw = psi >>> 3`` (range -4,096 to 4,095). Each channel keeps the previous
estimate ``fprev``. The new estimate is placed on the branch nearest to
``fprev``::

    d = (raw - fprev) mod 8192, read as 13-bit signed (-4096 to 4095)
    fnew = fprev + d

The symbol that carries ``burst_start`` sets ``fprev = 0`` instead. The first
estimate after a burst start is therefore ``raw`` itself, and a tie (a
distance of exactly 4,096) goes to the branch below. For example, with
``fprev = 3900`` (555 Hz) a raw estimate of -4000 (-641 Hz) is unwrapped to
4192 (672 Hz).

Decision
--------

A symbol uses the estimate from before it, which keeps the estimate off the
decision path: ``frequency = fprev`` as it stood before the symbol's own
update (0 for the ``burst_start`` symbol and for the symbol after it). Then::

    c = theta - frequency
    sector = ((c + 4096) mod 65536) >>> 13        (0 to 7)
    bits = Gray demapping of sector (Frame format, Gray mapping)

so sector ``k`` covers ``k * 8192 - 4096`` up to but not including
``k * 8192 + 4096``.

The same ``c`` gives the symbol's reliability. ``margin`` is the distance
from ``c`` to the nearer sector edge in steps of 256, saturating at 15, and
``margin_up`` is set when that edge is the one towards ``sector + 1``
(Erasure decoding, section Symbol reliability, which gives the exact rule). In
two-antenna mode ``c`` comes from the combined product, so nothing changes.

The decision carries these fields:

===============  ======  ==================================================
Field            Bits    Contents
===============  ======  ==================================================
``bits``         3       Gray bits of ``sector``
``margin``       4       Distance to the nearer sector edge, 0 to 15
``margin_up``    1       The nearer edge is the one towards ``sector + 1``
``diff_phase``   16      ``theta``, not corrected
``frequency``    16      The estimate subtracted from ``theta``
===============  ======  ==================================================

The channel, ``burst_start``, ``period``, ``timing``, both antennas'
``power`` and the ``weights`` of the symbol pass through unchanged.

For example, ``c = -3840`` gives ``o = 256`` in sector 0 and margin 1, while
``c = 0`` lies at the centre of sector 0, with ``o = 4096``, ``margin_up`` set
and margin 15.

The first symbol of a burst
---------------------------

The ``burst_start`` symbol has no valid predecessor. Its ``diff_phase`` is the
absolute phase of the symbol (the angle against the constant reference), its
frequency is 0, and its bits are the slice of that phase. It leaves the
frequency window empty. The frame sync never uses it as part of a sync word.

Per-channel state
=================

================  ======  ========================================  ===========
State             Bits    Contents                                  Reset value
================  ======  ========================================  ===========
previous symbol   2 x 35  Mantissas and exponent of the last        none
                          symbol, per antenna
stored            1       A previous symbol is held                 0
history           32 x 6  Rotor indices of the window               none
pos               5       Next history position                     0
fill              6       Terms in the window                       0
sx, sy            2 x 17  Window sums                               0
fprev             16      Last estimate                             0
================  ======  ========================================  ===========

These are register arrays of 16 entries (the history is 3,072 bits). Both
antennas' previous symbols of a channel are one 70-bit word, written together
by every symbol of the channel. While a
channel is disabled its state is held at the reset values, and symbols of a
disabled channel are taken from the input and dropped. Symbols of that channel
already inside the pipeline complete with whatever state they find. The timing
unit starts every channel with a ``burst_start`` symbol, which restarts the
window anyway.

Timing
======

The pipeline takes one symbol per cycle with no restriction on channel order.
The latency from a symbol taken at the input to its decision at ``o_valid`` is
50 cycles when the output is not stalled:

=========================================  ======
Step                                       Cycles
=========================================  ======
Input register, reference selection        2
Products and their scales, product sums    2
Alignment, combined sum                    2
Scaling                                    2
Differential angle (CORDIC)                18
Rotor index and history, table, sums       3
Scaling                                    2
Estimate angle (CORDIC)                    18
Unwrapping and decision                    1
=========================================  ======

The margin is formed in the decision stage beside the sector. Below the sector
centre it is bits 8 to 11 of ``o``. Above it, ``8192 - o`` is not computed.
We take the complement of those bits, plus one when bits 0 to 7 are zero, and
saturate, so no carry chain is added behind the subtraction of the estimate.

The two antennas' products are computed side by side (eight 16 x 16
multipliers). The multipliers, the 33-bit sums, the alignment shifts and the
34-bit combined sum each have a stage of their own, so that no stage holds
more than one multiplier or one wide adder in the 2,778 ps period. ``T`` and the alignment distances are 5-bit
values, formed beside the multipliers and the sums.

The output is a register with one skid slot behind it. When a decision
cannot leave, the next one waits in the skid slot, and while the slot is
full the whole pipeline holds, both CORDICs included (``i_hold``). ``o_ready``
is low exactly while the skid slot is full, so it comes from a register and
has no combinational path from ``i_ready``.

The skid slot fills only in a cycle after a decision waited with ``i_ready``
low, and it drains in the cycle after the waiting decision is taken. ``o_ready``
is therefore never low for more cycles in a row than ``i_ready`` was low up to
the cycle before. In the back end the frame sync holds its input while three
of its four output entries are full or while it inserts a pending abort, and
the payload unit takes a token at least every third cycle. A hold that begins
with four entries and an abort pending on each of the 16 channels thus ends
after at most 3 x (4 - 2 + 16) = 54 cycles, and one without aborts after at
most 6 cycles. The symbol stream is held for no longer, well inside the
stall that the timing unit allows (400 cycles at the closest input spacing).

The frame sync checks this bound on itself. In one hold its queue must lose
4 - 2 tokens and one more for each abort, 18 in all, and every further cycle
of the hold is one in which its output waits. One assertion checks that the
hold never has more than 18 cycles in which the output does not wait, and
another that it never exceeds 54 cycles while the output is taken at least
every third cycle. The bound is not quite reached. A hold that starts with
four entries needs a cycle without a pop just before it, and then the
longest hold is 53 cycles. The directed frame sync test builds that case with
all 16 channels open and disabled together and measures 53 cycles, and both
limits are proved for the frame sync by k-induction (Frame sync, section
Timing).

Assertions
==========

* ``o_valid`` and ``o_ready`` are never unknown after reset.
* A decision held with ``o_valid`` and not taken stays stable.
* The skid slot is used only while the output register is full.
* ``o_ready`` is never low with ``i_valid`` high for more cycles in a row
  than ``o_valid`` was held with ``i_ready`` low up to the cycle before.
* ``fill`` never exceeds 32 and ``pos`` equals ``fill mod 32`` until the
  window is full.
* Decisions leave with known bits, frequency and channel, and with a known
  margin and side that stay stable while the decision waits.
* The margin equals ``min(15, e >> 8)`` for the edge distance ``e`` of the
  decided angle, recomputed from ``o`` by subtraction.
* An antenna outside the mask adds zero to the combined product, and every
  alignment distance is at most 21.
* The weights of a channel do not change between its burst starts, the mask
  is never empty, and a shift is only given when both antennas take part.
