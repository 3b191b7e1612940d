==========
Frame sync
==========

The frame sync finds frames in the decided symbol stream of every channel and
passes each frame's header and payload bits on to the payload unit. A
correlator compares the last 16 uncorrected differential phases of the channel
with the sync word on every symbol. A symbol where the correlation is strong
enough becomes a candidate and waits in a small per-channel queue until its
header is complete. The 16 sync symbols give the candidate a frame
frequency, and the 14 header symbols are decided again against it from their
stored phases and checked, with a retry over the second choices of one or two
symbols. The first candidate that passes locks the channel, and the frame's
payload bits follow until the frame's bit count is reached. Each payload
symbol is corrected against the frame frequency, so the correction follows
the detector's estimate if it moves to another branch during the frame.

Like the detector, the unit is one in-order pipeline that takes one decision
per cycle, and every piece of per-channel state is read and written in one
stage. Decisions of one channel can therefore come back to back.

Ports
=====

========================  =====  ===============  ====================================
Port                      Dir    Type             Meaning
========================  =====  ===============  ====================================
``i_clk``                 in     1                Clock
``i_rst_n``               in     1                Synchronous reset, active low
``i_enable``              in     chan_mask_t      Channel enables
``i_sync_threshold``      in     9                Correlation threshold, see below
``i_search_length``       in     8                Search length in symbols
``i_valid``               in     1                Decision present
``i_decision``            in     decision_t       Decision from the detector
``o_ready``               out    1                Decision taken
``i_mf_valid``            in     1                Matched filter output sample
``i_mf_period``           in     period_t         Period index of that sample
``i_station_time``        in     64               Station time
``i_victim``              in     chan_mask_t      Victims of the interference canceller
``o_reference_channel``   out    chan_t           Channel of the reference flag read
``o_reference_period``    out    period_t         Period of the reference flag read
``i_reference``           in     1                Flag read in the previous cycle
``o_valid``               out    1                Token present
``o_token``               out    frame_token_t    Token to the payload unit
``i_ready``               in     1                Token taken
``o_frame_open``          out    chan_mask_t      A frame is open on the channel
``o_frame_active``        out    chan_mask_t      The channel searches or has a frame open
``o_header_due``          out    chan_mask_t      A header check is due within two decisions
``o_release``             out    chan_event_t     The burst has ended for the back end
``o_sync_lock``           out    chan_event_t     A candidate passed and locked
``o_crc_failure``         out    chan_event_t     A candidate failed its header check
``o_candidate_overflow``  out    chan_event_t     A candidate was dropped, queue full
``o_aborted_frame``       out    chan_event_t     An open frame was closed early
========================  =====  ===============  ====================================

Events are one-cycle pulses. Several different events can be raised in the
same cycle, and each port carries at most one event per cycle.

Correlator
==========

Every decision's ``diff_phase`` (16-bit angle, full turn 65,536) is quantized
to 64 directions ``u`` (see Frame frequency for the exact rule, which goes
through a 10-bit phase). Each channel keeps the last 15 phases and a fill
count. The fill count is set to
0 by a decision with ``burst_start`` and by reset and channel disable, and
every other decision increments it up to 16. For the newest decision ``n`` and
the 15 before it, the terms are

``t[i] = (u[n - 15 + i] - 8 * SYNC_WORD[i]) mod 64``, for ``i`` = 0 to 15,

and the correlation is the sum of unit vectors from a 64-entry table,
``SYNC_COS[t] = round(128 * cos(2 * pi * t / 64))`` and
``SYNC_SIN[t] = round(128 * sin(2 * pi * t / 64))`` (9-bit signed, round half
away from zero)::

    cx = sum SYNC_COS[t[i]],  cy = sum SYNC_SIN[t[i]]      (13-bit signed)
    m = cx * cx + cy * cy

The decision is a candidate when ``m >= 16 * T * T``, with ``T`` the value of
``i_sync_threshold``, and the fill count is 16. In other words ``T`` is the
threshold on ``|C|`` in units of 1/32 of one term, so a noise-free sync word
gives 512 and a useful setting is about 320 (``|C|`` = 10 of 16). A value of
0 makes every eligible symbol a candidate. Because the fill count starts over
at the ``burst_start`` decision, a sync word never includes that decision's
phase.

Frame frequency
===============

The correlator also keeps each phase at a finer step. Every decision's
``diff_phase`` is rounded to 10 bits, ``p = ((diff_phase + 32) >> 6) mod
1024`` (64 units a step), and the correlator direction is derived from it,
``u = ((p + 8) >> 4) mod 64``. Each channel keeps the last 15 values of ``p``
in place of ``u``.

The sync word is known, so at a candidate each sync phase minus its sent
phase is the frequency offset per symbol plus noise. Offsets up to 656 Hz are
22.5 degrees and the noise at 15 dB is about 10 degrees rms, so these
residuals never come near half a turn and need no unwrapping. For the
candidate on decision ``n`` we form the residuals and their sum::

    r[i] = ((p[n - 15 + i] - 128 * SYNC_WORD[i] + 512) mod 1024) - 512    (i = 0 to 15)
    f_sync = 4 * sum r[i]                                                  (16-bit signed)

``f_sync`` is the mean residual in frequency units (65,536 a turn), and it is
the frame frequency, ``f_frame = f_sync mod 65536``. For example, at 600 Hz
(3,745 units a symbol) and without noise every ``diff_phase`` is ``8192 *
SYNC_WORD[i] + 3745``, so every residual is 59 steps, their sum is 944 and
``f_frame`` is 3,776, which is 5 Hz high because of the 64-unit step.

The mean of differential residuals is far better than its 16 terms suggest.
The noise of each received phase enters one residual with a plus sign and the
next with a minus sign, so the sum keeps only the noise of the first and the
last phase. At 15 dB ``f_sync`` is off by about 19 Hz rms, while the
detector's eighth-power estimate over 32 symbols is off by about 137 Hz rms,
in the float model's acquisition runs. The eighth-power estimate ``f`` is
therefore not used for the header at all, and it has no branch ambiguity to
resolve here, because ``f_sync`` is unambiguous.

With the quantization above, ``f_frame`` of the true candidate lies within
±15 Hz of the sent offset at 30 dB and within ±80 Hz at 15 dB in at least
99.9 % of frames, for offsets up to ±650 Hz (rms 3.6 Hz and 19 Hz, largest
errors 12 Hz in 4,077 frames and 79 Hz in 30,615 frames of the float model).
Those frames each started a burst. A frame found in the running stream close
behind another frame can be far worse, by up to 100 Hz at 56.6 dB in
``make test-backend_cancel_load``, and no bound is known for it (Known issues
document).

``f_frame`` is stored with the candidate, re-decides the candidate's header symbols, corrects
the payload after a lock and goes into the record as its frequency.

Candidates and the header check
===============================

Each channel has a symbol counter that is cleared by the ``burst_start``
decision and advances by one on every other decision. A candidate found on
the decision with counter value ``n`` (the last sync symbol) is checked on the
decision with counter value ``n + 14``, which carries the last header bit.
Candidates are found in increasing ``n`` and every check happens 14 symbols
after its candidate, so the check order is the queue order and at most one
check falls on any decision. A ``burst_start`` decision never checks a
candidate, even when the cleared counter happens to match an old entry,
because it clears the queue. The header is then exactly the 14 newest
symbols of the channel, the checking decision and the 13 before it, whose
``p`` are the newest 13 entries of the phase history.

The queue holds up to 4 candidates per channel. An entry contains the check
counter value (mod 16), ``f_frame``, the strong flag (see Header decision),
the reference flag (see Reference flag), and the ``period``, ``timing``, both
antennas' ``power`` and the ``weights`` of the candidate's decision. A candidate that arrives when the
queue holds 4 entries (after this decision's own check) is dropped and raises
``o_candidate_overflow``.

Header decision
===============

At the check the 14 header symbols are decided again against ``f_frame``,
from their stored phases. Header symbol ``j`` runs from 0 (the oldest, first
on the air) to 13 (the checking decision)::

    c[j] = (64 * p[j] - f_frame) mod 65536
    sector[j] = ((c[j] + 4096) mod 65536) >> 13
    o[j] = (c[j] + 4096) mod 8192                      (0 to 8191)
    up[j] = o[j] >= 4096

Symbol ``j`` gives the bits ``b0 b1 b2`` of ``SECTOR_TO_GRAY[sector[j]]``,
which are header bits ``3j``, ``3j + 1`` and ``3j + 2``. Header bit 0 is the
first on the air, and bits 40 and 41 (``b1`` and ``b2`` of symbol 13) are the
frame's first two payload bits. These 40 bits form the decided header ``H``.

The decided header fails its CRC in about a third of the bursts at 15 dB, and
nearly always because of one or two symbols that lay close to a sector edge.
The second choice of symbol ``j`` is its neighbour behind the nearer edge,
``sector[j] + 1`` when ``up[j]`` and ``sector[j] - 1`` otherwise (mod 8).
Neighbouring sectors differ in one Gray bit, so the second choice flips
exactly one bit, the bit ``m[j]`` (0 to 2) in which
``SECTOR_TO_GRAY[sector[j]]`` and the Gray value of the second choice differ,
which is header bit ``x[j] = 3j + m[j]``. A symbol is eligible when ``x[j]``
is below 40. Only symbol 13 can be ineligible, when its second choice changes
a payload bit.

The check works on syndromes. For a 40-bit word ``W`` let ``S(W)`` be the
CRC-16 of its bits 0 to 23 (polynomial 0x1021, preset 0xFFFF, no reflection,
no final XOR) XOR its bits 24 to 39 read as a 16-bit number with bit 24 the
most significant. ``S(W) = 0`` is exactly the CRC check of the frame format.
``S`` is affine, so flipping header bit ``b`` changes the syndrome by a
constant ``COLUMN[b]``, the syndrome of the single bit ``b`` with a zero
preset. The 40 constants are a generated table.

About one header in sixty has three wrong symbols at 15 dB. In about half of
those all three are among the four least reliable symbols, and the triples of
those four recover them. The reliability of symbol ``j`` is its
distance to the nearer edge, ``e[j] = 8192 - o[j]`` when ``up[j]`` and ``e[j]
= o[j]`` otherwise (0 to 4,096). The four weakest symbols are the four
eligible symbols with the smallest key ``(e[j], 13 - j)``, so a tie in
distance goes to the newer symbol. For example, with distances 320 at
symbols 2, 7 and 12, 384 at symbol 5 and every other distance above 384, the
weakest are symbols 12, 7, 2 and 5.

The patterns are the empty pattern, every eligible single symbol ``{j}``,
every pair of eligible symbols ``{i, j}`` and every triple of the four weakest
symbols, at most 1 + 14 + 91 + 4 = 110. A pattern passes when ``S(H)`` XOR the ``COLUMN[x]`` of its symbols is zero, and
its header is ``H`` with the bits ``x`` of its symbols flipped. The check
result is:

* ``H`` when the empty pattern passes (``S(H) = 0``),
* otherwise, for a strong candidate, the header of the passing pattern when
  exactly one pattern passes,
* otherwise a failure.

A candidate is strong when its correlation reached ``m >= 16 * 384 * 384``,
that is ``|C|`` of at least 12 of 16 terms, and the flag is stored with it.
Only a strong candidate may pass through a second choice. A true sync word at
15 dB gives ``|C|`` of about 15.5, because the noise on 16 differential
phases of about 10 degrees rms costs little of their sum, so the gate costs
true frames nothing. On noise ``|C|`` is close to Rayleigh distributed with a
mean square of 16, so only ``exp(-144 / 16)``, about 1.2e-4, of the noise
windows are strong, against ``exp(-36 / 16)``, about 0.1, that pass the
default threshold of 192. A window that overlaps the sync word by one to
three symbols reaches at most about 4 (the sync word's sidelobes are at most
1.41), so a false sync just ahead of the true one is never strong either, and
its header must pass as decided. Without the gate the retry would lock on
about one noise burst in 230 (see below), and a false frame that locks on
noise holds the channel for up to 2,000 bytes, during which the bursts that
follow on that channel are taken as its payload.

The header then passes when its length field is 1 to 2,000. A failing
candidate raises ``o_crc_failure`` and is dropped. Later candidates stay
queued and are checked in their turn, so a false sync three symbols ahead of
the true one costs nothing.

CRC-16 with polynomial 0x1021 has a minimum distance of 4 at this length, so
when the empty pattern passes no other pattern can, and a single and a pair
never pass together. Every codeword of this CRC has even weight, so a pair
and a triple never pass together either, and two triples of the four weakest
share two symbols. Two pairs, or a triple together with a single, can pass
together, and then the header is refused because we cannot tell
which is right. A flip of an eligible symbol
never touches bits 40 and 41, so the lock takes the two payload bits of symbol
13 as decided against ``f_frame``.

For example, with ``S(H)`` = 0x3A5C, suppose symbols 4 and 9 are eligible
with ``x[4]`` = 13 and ``x[9]`` = 29, and ``COLUMN[13]`` XOR ``COLUMN[29]`` =
0x3A5C while no other single or pair matches. The header is ``H`` with bits
13 and 29 flipped, and the lock uses it if its length is valid.

Without the strong gate, widening the retry would cost false locks. A false candidate's header is random,
any one pattern passes it with a probability of ``2**-16``, and its length is
valid with a probability of 2,000 of 4,096. With 110 patterns a false
candidate therefore passes with a probability of at most ``110 * 2**-16 *
2000 / 4096``, about 8.2e-4. The real figure is a little lower, because
symbol 13 is often ineligible and a header with two passing patterns is
refused. Of 10 million random sets of 14 header phases put through the check
of the float model, 7,118 passed, which is 7.1e-4 per false candidate (95 %
interval 7.0e-4 to 7.3e-4).

The number of false candidates depends on the threshold. On noise ``|C|`` is
close to Rayleigh distributed with a mean square of 16, so at the default
``i_sync_threshold`` of 192 (``|C|`` of 6) about one window in ten is a
candidate. In the noise bursts of the back-end acquisition test a search of
64 symbols finds 5.1 false candidates on average (24,510 searches in the
float model, at most 12). The float model locked on 105 of their 125,234
false candidates (8.4e-4, 95 % interval 6.9e-4 to 1.0e-3), which agrees with
the random figure and comes to about one false lock in 230 noise bursts. With
the gate, a candidate that is not strong passes with the decided header's
probability, ``2**-16 * 2000 / 4096`` or about 7.5e-6, and the retry adds
about ``1.2e-4 / 0.1 * 7.1e-4``, under 1e-6, per candidate, so a noise burst
locks falsely about once in 26,000.
Both figures are measured by ``dv/pymodel/acquisition_study.py``, the first
with ``--seeds 0 --random-sets 10000000`` and the second with ``--seeds 24``
on two sets of seeds (the default and ``--no-test-seed --extra-seed 52023``).

A frame that locks falsely is bounded by its length field like
any other. Its payload is random, and a random 255-byte word lies within
three bytes of some codeword about 16 % of the time (the volume of a radius-3
ball, ``C(255, 3) * 255**3``, over ``256**6``), so such a codeword decodes
without a failure flag. A shorter word of ``n`` bytes does so with a
probability of about ``C(n, 3) * 255**3 / 256**6``. False locks therefore do
deliver records whose payload passed the decoder, and software must not read
a record as proof of a frame.

Payload correction
==================

The detector unwraps its estimate against its own previous value, and noise
can carry it to a neighbouring branch, 8,192 away, after the lock. The true
offset moves by far less than a sector within a frame, so the channel keeps
the ``f_frame`` of the locking candidate, and every payload symbol after the
lock decision gets its own correction from the ``frequency`` ``g`` of its
decision::

    k_sym = ((f_frame - g + 4096) mod 65536) >> 13        (0 to 7)
    bits' = SECTOR_TO_GRAY[(GRAY_TO_SECTOR[bits] - k_sym) mod 8]

This is ``round((f_frame - g) / 8192) mod 8`` with a difference of exactly
4,096 rounded up. As long as the estimate stays on the branch of ``f_frame``,
``k_sym`` is 0. If the estimate moves to another branch in the middle of the
frame, ``k_sym`` moves the decided sectors back by that many sectors. The lock
decision itself is the last header symbol, and its two payload bits come from
the header decision.

Lock and payload
================

A passing candidate locks the channel. The queue is cleared, ``o_sync_lock``
pulses, ``o_frame_open`` rises and the unit emits a ``FRAME_OPEN`` token with
the header fields, the time stamp, ``f_frame`` as the frequency and the candidate's
timing, powers, weights and reference flag. The payload bit count is ``8 * C`` with ``C = L + 6 * w``
coded bytes, where ``w`` is the number of codewords, ``w = ceil(L / 249)``,
computed as the count of ``i`` in 0 to 8 with ``L > 249 * i``.

The payload follows as ``FRAME_BITS`` tokens, one per decision, each corrected
with its own ``k_sym`` (see Payload correction). The decision that completes
the header carries two payload bits (``b1`` and ``b2``), so the lock emits two
tokens. Every later decision carries 3 bits until fewer remain. The last token carries the 1 to 3 remaining bits
and ``last``. The pad bits after it are dropped.

A ``FRAME_BITS`` token with ``bit_count`` = ``n`` holds its bits right-aligned
in ``bits[n-1:0]``, with ``bits[n-1]`` first on the air. Unused bits are zero.

Bit reliability
===============

Every ``FRAME_BITS`` token carries ``reliability[k]`` for ``bits[k]``. The
weak bit of the symbol gets the symbol's margin and its other bits get 15, as
given in Erasure decoding, section Bit reliability in the frame sync. Fields
of unused bits are zero, so the last token keeps the reliabilities of exactly
the bits it carries, shifted with them.

A payload symbol uses the decision's ``margin`` and ``margin_up``. Its weak
bit is the bit in which the Gray value of its final sector, after the
``k_sym`` correction, differs from the neighbour on the ``margin_up`` side.
The remap that applies ``k_sym`` gives that bit beside the corrected bits, so
no bit index is stored. For example, a decision with bits ``110`` (sector 4),
``margin_up`` clear and margin 2, corrected by ``k_sym`` = 1, ends in sector
3 (``010``). Its neighbour below is sector 2 (``011``), so the token carries
``reliability = {15, 15, 2}``.

The lock decision's two payload bits take the margin of symbol 13 as the
header decision saw it, ``min(15, e[13] >> 8)``. The weak bit is the bit
``m[13]`` of its second choice. When that is ``b0``, a header bit, both payload
bits get 15. A corrected header can flip ``b0`` of symbol 13 but never ``b1``
or ``b2``, so the rule holds for corrected headers too.

After the last token the frame is closed, ``o_frame_open`` falls, ``o_release``
pulses and the channel searches the following decisions again for up to
``i_search_length`` symbols.

Search and release
==================

Each channel is idle, searching or open. It searches from a ``burst_start``
decision (which closes an open frame, see below) and from the end of a frame.
A ``burst_start`` decision clears the channel's candidate queue, its fill count
and its symbol counter in every mode, because queued candidates belong to the
old stream. The dropped candidates raise no event, and a candidate is
possible again only once 16 decisions of the new stream have filled the
correlation window.
A search counter is cleared on these decisions and incremented on every other
decision of the search, saturating at 255. A candidate is accepted only while
the counter, after the increment of the decision that finds it, is at most
``i_search_length``. When, after a decision, the
counter is at least ``i_search_length`` and the queue is empty, the search
expires and the channel becomes idle. If the search began with a
``burst_start`` decision, ``o_release`` pulses then. After a frame end the
channel was already released, so the expiry is silent. A ``burst_start`` that
arrives while an earlier search is still waiting for its release takes the
release over, so the two bursts end with one ``o_release`` pulse.

Decisions of an idle channel only update the correlator and the history.
``o_frame_active`` shows the channels that search or have a frame open. The
canceller adapts a victim at its slow step while it is high.

``o_header_due`` tells the burst detector that the channel may lock on one
of its next two decisions. After each decision of the channel that reaches
the control stage, the bit is set when the channel is searching after it and
a queued candidate (after this decision's check and push) has a check count
of ``n + 1`` or ``n + 2`` mod 16, where ``n`` is the symbol counter of that
decision. Entries are queued in order of their check counts, so only the
queue head needs to be compared. The bit is cleared by every other decision
of the channel (a lock, a ``burst_start``, an expiry, an empty queue or a
head due later), by reset and while the channel is disabled. For example, a
candidate queued on the decision with counter 3 is checked on counter 1 (3 +
14 mod 16), so the bit rises after the decision with counter 15 and stays up
through counter 0, and the check on counter 1 clears it unless the next
candidate is due on counter 2 or 3.

Aborts
======

A ``burst_start`` decision on a channel with an open frame emits a
``FRAME_ABORT`` token and raises ``o_aborted_frame``, and the new search
starts with that decision. When a channel is disabled while its frame is open,
the frame is closed in the same way: the channel becomes idle at once and an
abort is left pending. Pending aborts are pushed into the output queue one a
cycle, behind every token the channel already queued, in cycles in which the
queue holds at most two tokens (the cycles in which the pipeline could move),
and each push holds the pipeline for that cycle. ``o_aborted_frame`` pulses
in the cycle after each push. For example, with the queue full and
``i_ready`` low at the disable, two tokens must leave before the abort is
pushed. Several channels disabled together are therefore closed
one after the other, and each is counted. A decision reaches the control
stage only if its channel is enabled in that cycle, so a decision that would
lock in the cycle of the disable is dropped and no ``FRAME_OPEN`` escapes.
While disabled, the channel's state is held at its reset values, except the
pending abort, which is cleared only when its token is pushed.

Reference flag
==============

The interference canceller notes for every output sample of a victim whether
it was cancelled with reference symbols of its source, and the frame sync
tells whether a frame's whole sync word was (Adjacent-channel interference
canceller, section Reference flag and time stamps). Every decision of period
``p`` in the input register presents its channel and ``(p - 16) mod 256`` on
``o_reference_channel`` and ``o_reference_period``, the output sample at the
centre of the symbol's matched-filter support. The canceller answers on
``i_reference`` in the next cycle. A decision that stays in the first
correlator stage while the pipeline holds keeps the flag it got, and the flag
travels with the decision to the control stage.

The control stage keeps per channel the run of consecutive referenced
decisions, saturating at 16. An unreferenced decision sets it to 0, and so do
reset and the channel's disable, while a burst start does not. A candidate is
referenced when the run is 16 after its own decision, that is, when its 16
sync symbols were all referenced. The flag is stored in the candidate's queue
entry, and the ``FRAME_OPEN`` token of the candidate that locks carries it as
``header.sync_referenced``, which becomes record status bit 6. A candidate that
fails its check takes its flag with it, so a frame found after a failed
candidate or a new search has only its own. For example, with the run at 9
when a sync word starts and every sync symbol referenced, the run is 16 at
the last sync symbol and the frame is referenced. With the fifth sync symbol
unreferenced, the run reaches only 11 and the frame is not.

On a channel that is not a victim the canceller's flags are 0, so its frames
never carry the flag.

Per-channel state
=================

=====================  ==============  ==========================================  ===========
State                  Bits            Contents                                    Reset value
=====================  ==============  ==========================================  ===========
phase history          15 x 10         ``p`` of the last 15 decisions              none
fill                   5               Decisions since the burst start, up to 16   0
symbol counter         4               Decisions since the burst start, mod 16     0
mode                   2               Idle, searching or open                     idle
search counter         8               Symbols of the current search               0
release pending        1               The search began with a burst start         0
queue                  4 x 84          Candidates waiting for their check          none
queue head, count      2, 3            Queue pointers                              0
frame reference        16              ``f_frame + 4096`` of the open frame        none
remaining bits         15              Payload bits still to send                  none
abort pending          1               Disabled with a frame open, abort not sent  0
header due             1               ``o_header_due``                            0
reference run          5               Consecutive referenced decisions, up to 16  0
=====================  ==============  ==========================================  ===========

All are register arrays of 16 entries. The phase history, the fill count and
the symbol counter belong to the input stage, where every decision reads and
writes them, and the rest belongs to the control stage. A queue entry holds the
check count (4 bits), ``f_frame`` (16), ``period`` (8), ``timing`` (16),
``power`` of each antenna (2 x 16), the ``weights`` (6) and the reference flag
(1). The frame reference is kept half a sector up, so that
``k_sym`` is the top three bits of the reference minus ``g``.

The phase history and the queue entries are not reset. A header is checked
only when its candidate is due, and by then the fill count is 16, so the 13
history entries of the header were written after the burst start. Queue
entries are used only where the count covers them. Disabling a channel clears
its fill count and symbol counter and resets the control state (mode,
counters, queue pointers), as described under Aborts.

Station-time ring
=================

A 256 x 64-bit single-port RAM holds one station time per output period.
When ``i_mf_valid`` is high and ``i_mf_period`` differs from the last period
written (or nothing was written since reset), ``i_station_time`` is written to
entry ``i_mf_period``. The write waits in a holding register while the port
is used for a read, which is possible because matched filter periods change
at most once every 40 cycles.

The time stamp of a record is the entry of the candidate's ``period``, read in
the cycle of the lock. It is exact as long as fewer than 256 periods have
passed since the matched filter emitted that period, that is, as long as the
header check comes less than about 50 symbols after the sync in real time. The
replay of the timing unit keeps the stream well inside that, and an assertion
checks the distance at every read.

A victim's samples leave the canceller 48 periods (``CANCEL_DELAY``) after
they arrived, under the period of their output. Its time stamp is therefore
read at ``(period - 48) mod 256``, so a record has the same time stamp with
cancellation on and off. ``i_victim`` is taken in the cycle of the lock. The
lock comes 14 symbols, 56 periods and a few slips, after the candidate's
period, and the lock decision leaves the timing unit within a period of its
last support sample, so the entry read is about 60 periods old on other
channels and about 110 on a victim. Either is well below the 200 periods
that the assertion allows.

Timing
======

The unit takes one decision per cycle. The latency from a decision taken at
the input to its token at ``o_valid`` is 9 cycles when the output is not
stalled. The decision passes the input register, the term stage, the unit
vectors, two adder stages, the squares, the threshold and the control stage,
whose tokens are written to the output queue. This holds for every decision,
the one that completes a frame's last payload symbol included.

The residuals run through their own adder tree beside the unit vectors, and
their sum reaches the control stage with the candidate as its ``f_frame``. It
is written into the candidate's queue entry when the candidate is queued.
The strong flag is compared beside the threshold from the same squared
magnitude and is queued with it. The header decision reports whether its
header needed a second choice, and the control stage accepts such a header
only when the due entry is strong.

The header decision runs beside the correlator, in six stages that hold with
the pipeline, and its result reaches the control stage together with its
decision. It starts in the input stage, where the decision looks up the queue
entry whose check count equals its own symbol count and takes that entry's
``f_frame``, while the correlator hands over the 13 newest phases of the
history and the decision's own.

========  ==============================================================
Stage     Header decision
========  ==============================================================
1         phases and ``f_frame - 4096``
2         sectors, Gray bits, the bit of each second choice, ``e[j]``,
          the margin of symbol 13
3         syndrome ``S(H)``, ``e[i] < e[j]`` for the 91 pairs ``i < j``
4         the empty pattern, 14 singles and 91 pairs compared, ranks of
          the eligible symbols and the four weakest
5         the 4 triples compared, singles and pairs counted in groups of 7,
          symbols to flip
6         checked header, the reliabilities of ``b1`` and ``b2`` of
          symbol 13, length compared as it leaves the stage
========  ==============================================================

The four weakest symbols are found by rank. The older symbol of a pair comes
first when its distance is strictly smaller, and a symbol is among the four
weakest when fewer than four eligible symbols come first. A triple is named by
the weak symbol that it leaves out, so it passes when ``S(H)`` XOR the columns
of all four weakest equals the column of that symbol. For example, with
weakest symbols 2, 5, 7 and 12, the triple {2, 7, 12} passes when ``S(H)`` XOR
``COLUMN[x[2]]`` XOR ``COLUMN[x[5]]`` XOR ``COLUMN[x[7]]`` XOR
``COLUMN[x[12]]`` equals ``COLUMN[x[5]]``.

The lookup needs no forwarding. The decision that checks a candidate comes 14
decisions of the channel after the one that queued it, and at most 7 decisions
can be ahead of it in the pipeline without having left the control stage. The
entry has therefore been written at least 6 cycles before the lookup. The
other live entries of the channel were queued within the last 14 decisions and
are due on other counts modulo 16, so at most one entry matches. Decisions
that are still ahead of the checking one can pop other entries, clear the
queue with a burst start or lock the channel. The control stage uses the
result only if the decision is due there, with ``count`` nonzero and the head
entry due on the decision's count, and then the entry found in the lookup is
the head (an assertion checks this). For example, with candidates queued on
counts 2, 3 and 4, the decision with count 1 (3 + 14, modulo 16) finds the
second entry while the decision with count 0 is still on its way to the
control stage, where it will pop the first.

Header checks never hold the pipeline. Tokens leave through a 4-entry output
queue. A decision pushes up to two tokens, so the pipeline holds while three
or more entries are occupied. It also holds for one cycle for every
``FRAME_ABORT`` of a disabled channel, which takes the push slots of that
cycle. ``o_ready`` is low exactly when the pipeline holds. It is derived from
registers only and has no combinational path from ``i_ready``.

A hold is bounded by the output side. The queue must lose 4 - 2 tokens and
one more for each abort pushed during the hold, at most one for each of the
16 channels, because a channel that aborts is idle and cannot open a frame
again while the pipeline holds. A hold therefore has at most 18 cycles in
which the output does not wait. With the payload unit taking a token at least
every third cycle that makes at most 54 cycles, the bound that the Detector
section relies on. The longest hold that can actually happen is 53 cycles,
because a hold that starts with four entries follows a cycle without a pop.
Two assertions check both limits in every test that simulates the unit, and
the directed test drives the 53-cycle case, in which 18 tokens leave.

Both limits are also proved by k-induction at depth 3, the second with the
payload side assumed to take a token at least every third cycle. The proofs
leave the next mode and the tokens of a decision free, so a decision may open
or close its channel and push up to two tokens as it likes, which keeps the
header decision out of them. They need two more facts, which are checked in
simulation as well. A channel never has an abort pending and a frame open at
once. In a hold, the cycles so far without an output wait, plus the tokens
still to leave (the queue, the pending aborts and an abort for each open
frame), plus the free slots of the queue below two, never exceed 20.

Assertions
==========

* The output token is stable while it is not taken, and the handshake is
  never unknown.
* The output queue never holds more than 4 tokens.
* The queue count never exceeds 4, and the entry at the head is due no
  earlier than the current decision.
* A ring write never waits while a second period arrives.
* A time stamp read is within 200 periods of the newest period written, and
  its address is the candidate's period, less 48 on a victim.
* ``FRAME_BITS`` tokens carry 1 to 3 bits.
* The reliability of a bit that a token does not carry is zero, and at most
  one bit of a token has a reliability below 15.
* The weak bit of a payload symbol is the one bit that changes towards the
  neighbour of its final sector on the ``margin_up`` side.
* The lock decision never has both payload bits weak.
* A hold never has more than 18 cycles in which the output does not wait,
  and never lasts more than 54 cycles while the output is taken at least
  every third cycle.
* No channel has an abort pending while its frame is open, and the backlog
  of a hold never exceeds 20.
* ``o_header_due`` is high only on a searching channel with a queued
  candidate, and a decision that checks a candidate comes only after the
  channel's bit was high.
* The fill count never exceeds 16, and the correlation sums stay within
  2,048 in magnitude.
* At most one live queue entry matches the symbol count of a decision in the
  lookup.
* A header that is used was decided against the entry at the head of the
  queue in the control stage, on phases written after the burst start.
* Every second choice flips exactly one bit.
* Exactly four symbols are picked as the weakest.
* When the syndrome is zero no single or pair passes, and a single and a pair
  never pass together.
* A header corrected by a pattern flips one to three symbols.
* The weights of a channel's decisions do not change between its burst
  starts, and a ``FRAME_OPEN`` token never has an empty mask.
* The reference run never exceeds 16. A candidate is referenced exactly when
  the flags of its channel's last 16 decisions since the enable are all set,
  and a ``FRAME_OPEN`` token carries the flag of the candidate that locked.
* ``o_frame_active`` rises only after a burst start decision of its channel,
  and is high whenever ``o_frame_open`` is.
