============
Payload unit
============

The payload unit turns the payload bits of every open frame into record tokens
for the DMA. It descrambles the bits, packs them into bytes and writes each data
byte into a codeword buffer while it updates six running syndromes. A finished
codeword becomes a job for the shared RS decoder (see the RS decoder section),
and for each decoder result the drain reads the codeword's data bytes back,
applies the corrections and sends them to the DMA as 16-byte beats at their
place in the record. The unit also emits the RECORD_OPEN of each frame and its
RECORD_CLOSE.

Input tokens are taken at up to one per cycle and never wait for the DMA or
the decoder. A frame whose codeword cannot be placed because the buffer or the
job queue is still busy is closed as an overrun instead.

Ports
=====

=======================  =====  ===============  =========================================
Port                     Dir    Type             Meaning
=======================  =====  ===============  =========================================
``i_clk``                in     1                Clock
``i_rst_n``              in     1                Synchronous reset, active low
``i_frame_valid``        in     1                Frame token present
``i_frame``              in     frame_token_t    Token from the frame sync
``o_frame_ready``        out    1                Token taken when ``i_frame_valid`` is high
``o_job_valid``          out    1                Decoder job present
``o_job``                out    rs_job_t         Job to the RS decoder
``i_job_ready``          in     1                Job taken
``i_result_valid``       in     1                Decoder result present
``i_result``             in     rs_result_t      Result from the RS decoder
``o_result_ready``       out    1                Result taken
``o_record_valid``       out    1                Record token present
``o_record``             out    record_token_t   Token to the DMA
``i_record_ready``       in     1                Token taken
``o_overrun``            out    chan_event_t     A frame was closed or refused as an overrun
``o_failed_codeword``    out    chan_event_t     A codeword of a record failed to decode
``o_errata_codeword``    out    chan_event_t     A codeword was corrected by the errata decode
``o_conflict``           out    chan_event_t     A codeword failed by a conflict
``i_erasure_enable``     in     1                ``ERASURE_CTRL.ENABLE``
``i_erasure_threshold``  in     reliability_t    ``ERASURE_CTRL.THRESHOLD``, ``T``
``i_erasure_max``        in     erasure_count_t  ``ERASURE_CTRL.MAX``, ``F``
=======================  =====  ===============  =========================================

All handshakes transfer in a cycle where valid and ready are both high, and
payloads stay stable while valid is high and ready is low. Events are one-cycle
pulses.

The unit is built from ``lrx_payload`` (token stage, writer, buffer, record
output), ``lrx_payload_erasure`` (erasure candidates), ``lrx_job_queue``,
``lrx_payload_drain`` and the shared package ``lrx_payload_pkg``. The GF(2^8) multiplication is the one of the RS decoder
package.

Writing a frame
===============

Frame layout
------------

A frame of ``L`` payload bytes (1 to 2,000) has ``ceil(L / 249)`` codewords.
Codeword ``i`` holds the next ``k = min(249, remaining)`` payload bytes, then six
parity bytes, so ``n = k + 6``. Its bytes arrive data first and in payload
order, the parity last, and each byte MSB first. The payload bits reach us as
FRAME_BITS tokens of 1 to 3 bits, the first bit in ``bits[bit_count-1]`` and
the last in ``bits[0]``.

Descrambling and packing
------------------------

Each channel has a 15-bit scrambler ``s``. FRAME_OPEN loads it with
``0x4000 | type << 8 | sequence`` from the header. For every payload bit ``b``
in arrival order::

    f = s[14] ^ s[13]
    d = b ^ f
    s = {s[13:0], f}

and ``d`` is shifted into the channel's partial byte from the right. The
eighth bit completes a byte whose MSB is the first bit. Since a token holds at
most three bits, a token completes at most one byte, and leftover bits stay in
the partial byte. Bits after the frame's last byte are ignored.

Syndromes and the buffer
------------------------

Every byte ``r`` of the codeword, parity included, updates the six syndromes of
the channel::

    S_j = S_j * alpha^j + r        for j = 0..5

in GF(2^8) with polynomial 0x11D and ``alpha = 2``, starting from zero at the
codeword's first byte. After byte ``n - 1`` they equal ``r(alpha^j)`` with the
first byte as the highest-degree coefficient.

Data byte ``b`` (0 to ``k - 1``) of the codeword is written to buffer byte
``b`` of the channel's current half. The parity is only used for the
syndromes and is not stored. The buffer is one 256 x 256-bit single-port
RAM (``lrx_ram_sp``, 32 bytes a word). Word address and byte lane are:

==============  ===========================================================
Field           Value
==============  ===========================================================
Address [7:4]   Channel
Address [3]     Half
Address [2:0]   ``b[7:5]``
Byte lane       ``b[4:0]``, lane ``l`` is bits ``8l+7 : 8l`` of the word
==============  ===========================================================

The RAM has no write mask, so each byte is written by read-modify-write. The
word is read in the cycle the token is processed and written back with the
byte replaced in the next cycle. Bytes of the same word from the same channel
are at least three tokens apart, so the read always sees the previous write.

Each channel alternates between its two halves, codeword by codeword, and
continues the alternation across frames. The half bit is cleared by reset only.

Erasure candidates
------------------

Beside the syndromes, each channel keeps the erasure candidates of the
codeword being written (Design specification, section Erasure decoding, gives
the rule). Every bit of a FRAME_BITS token comes with its reliability,
``reliability[k]`` for ``bits[k]``. A byte's reliability is the least of its
eight bits, and because a byte usually spans two or three tokens, the channel
keeps the least reliability seen so far in its partial byte. A token that
completes a byte splits its bits, the ones up to the eighth go into the
completed byte and the rest start the next byte's minimum.

The list holds up to ``F`` entries of byte index and reliability, sorted by
reliability and then by index. A completed byte of reliability ``r`` (parity
included) is inserted when the frame's enable is set and ``r < T``. We compare
``r`` with every entry at once. Entries with a reliability of ``r`` or less
stay where they are, the new byte takes the first other slot and the entries
behind it move down one, and whatever falls beyond ``F`` is dropped. Because a
new byte always has the highest index so far, this keeps the list sorted with
the earlier byte ahead among equals. For example, with ``F = 2`` and the list
(9, 2), (4, 6), a byte 30 of reliability 2 gives (9, 2), (30, 2), and a byte 31
of reliability 6 would change nothing.

The list is read and written in the token stage together with the syndromes,
so back-to-back tokens of one channel see each other's updates with no
forwarding. The job of a codeword is built from the list after its last byte
was inserted, and the list is emptied in the same cycle. FRAME_OPEN and
FRAME_ABORT also empty it and restart the byte minimum at 15.

The three settings are taken from the inputs in the cycle the FRAME_OPEN token
is accepted by ``o_frame_ready``, stored with the token, and written into the
channel when the token is processed. They then stay fixed to the end of the
frame, whatever the register does. The register block already stores a MAX of
0 as 1 and above 5 as 5. We apply the same clamp to the input anyway, and an
assertion checks that it never has to act.

Halves and jobs
---------------

The first data byte of a codeword claims the channel's current half. The
half's record is set to the codeword index, ``k``, the final flag and ``keep``.
A half stays busy until its last beat has left the drain for the output
register, or until the drain drops it. If
the half is still busy when the first byte arrives, the frame is closed as an
overrun (see below) and the byte is not written.

After byte ``n - 1`` the job ``{channel, half, final, n, S_0..S_5}`` is pushed
into the job queue with the erasure fields: the frame's enable, the number of
list entries (0 to ``F``) as ``erasure_count`` and their byte indices in list
order as ``erasure_position``, unused positions zero. With erasure decoding
disabled all three are zero. Then the codeword index increments and the half
toggles. The final codeword (the one with no payload bytes left after it) ends
the frame in the writer. If the queue is full at that moment the frame is closed as an
overrun and the half is freed without being decoded.

Job queue
---------

The queue holds up to 16 jobs in total in two FIFOs, one for final codewords
and one for the rest. Each FIFO is a 16-entry register array of 106-bit jobs
(1,696 bits, inside the FIFO's 4,096-bit register array limit). The erasure
fields added 44 bits to an entry. The decoder is offered the head of the final FIFO unless
its channel still has a mid-frame job in the other FIFO, and otherwise the head
of the mid-frame FIFO. Once offered, the same job stays on offer until the
decoder takes it. A channel's jobs therefore reach the decoder in codeword
order, and results come back in the same order.

Draining a codeword
===================

The drain takes one decoder result at a time and looks up the record of the
result's half. A half whose ``keep`` bit was cleared by an abort is freed with
no output. Otherwise the drain accounts the codeword to its record:

* A successful result adds its corrections with a nonzero value to the
  channel's corrected byte count, parity positions included. An errata
  correction can carry a zero value when an erased byte was right, and that
  byte is not counted.
* A failed result sets bit ``i`` of the failed codeword map and pulses
  ``o_failed_codeword``.
* A result with ``errata`` set and ``failed`` clear sets the record's errata
  bit and pulses ``o_errata_codeword``.
* A result with ``conflict`` set (always a failed one) sets the record's
  conflict bit and pulses ``o_conflict``, besides the failed-codeword handling
  above.

The three events come in the same cycle, one cycle after the accounting. The
drain then waits until the record's RECORD_OPEN has gone out.

Codeword ``i`` starts at slot offset ``base = 32 + 249 * i``, and we use
``s = base mod 16``. The codeword's bytes go out in ``B = ceil((s + k) / 16)``
beats, beat ``j`` at offset ``(base - s) + 16 * j``, with lane ``l`` holding
codeword byte ``16 * j + l - s``. The strobe bit of a lane is set when that byte
is in ``0 .. k-1``, and the data of lanes without strobe is zero. The first beat
carries ``burst_first`` and the last ``burst_last``, and every beat of the final
codeword carries ``final_codeword``. Every beat in between has all strobes set.
At most 17 beats are needed (``k = 249``, ``s > 7``).

Example: codeword 1 of a frame has ``base = 281`` and ``s = 9``. Its first beat
has offset 272 and carries codeword bytes 0 to 6 in lanes 9 to 15.

Words are read in order and corrected as they arrive. Byte ``b`` of the word
read for codeword bytes ``32w .. 32w+31`` is XORed with ``value[c]`` when
``position[c] == b`` for a correction slot ``c < count``, with up to five
slots. A failed codeword is
sent as received. Corrections at parity positions change nothing that is sent.

After the last beat of the final codeword the drain sends RECORD_CLOSE with
status STATUS_OK, the corrected byte count, the failed codeword map and the
record's errata and conflict bits (``errata_corrected`` and ``conflict``).
Early closes carry the same four fields as accounted so far.

Records
=======

Order per channel
-----------------

Each channel sees RECORD_OPEN, the data beats of codeword 0, 1 and so on, then
exactly one RECORD_CLOSE. The beats of one codeword are never interleaved with
data of another channel. Opens and closes of other channels can come between
them.

Three sources feed one output register, in this priority:

#. the queue of RECORD_OPEN tokens (one per channel at most),
#. early closes (abort and overrun), lowest channel first,
#. the drain (data beats and normal closes).

A FRAME_OPEN is accepted only when the channel's previous record has been
closed on the output. Its RECORD_OPEN is queued with the header, and the
channel's corrected byte count, failed codeword map, errata bit and conflict
bit are cleared. The header
(159 bits, with both antennas' powers, the burst's weights and the frame
sync's ``reference`` flag for record status bit 6) is passed on unchanged, so
each entry of the open queue is 163 bits wide with the channel. The drain
sends no data of a record before its open, and an early close waits until the
open has gone out and both halves of the channel are free.

Abort
-----

FRAME_ABORT on a channel whose frame is being written closes the frame with
STATUS_ABORTED. A FRAME_BITS token with ``last`` set before the frame's last
byte is treated the same way. The half being filled is freed, and the ``keep``
bit of both halves is cleared, so queued codewords of the frame are dropped
when their results arrive. A codeword whose beats have started is finished.
The close then reports what was drained. FRAME_ABORT on a channel with no frame
being written is ignored.

Overrun
-------

An overrun (busy half at the first byte of a codeword, or a full job queue at
the end of one) closes the frame with STATUS_OVERRUN and pulses ``o_overrun``.
Codewords already queued are still drained and are reported in the close. The
rest of the frame's bits are ignored up to its ``last`` token or FRAME_ABORT.

A FRAME_OPEN on a channel whose previous record has not been closed yet is
refused. Nothing at all is sent for that frame, ``o_overrun`` pulses and its bits
are ignored. This needs the previous frame's drain to be held up for the whole
gap between two frames, so it only happens when the DMA stalls for long.

Per-channel state
=================

=====================  =====  ========================================================
State                  Bits   Meaning
=====================  =====  ========================================================
writer state           2      idle, active or discarding
scrambler              15     descrambler register
partial, partial bits  7, 3   bits of the byte being packed
byte index             8      position in the codeword, 0 to ``n - 1``
codeword               4      index of the codeword being written
data bytes             8      ``k`` of the codeword being written
remaining              12     payload bytes after the codeword being written
half                   1      current half
syndromes              48     running ``S_0 .. S_5``
record open            1      an OPEN was queued and its CLOSE has not gone out
open sent              1      the OPEN has gone out
close pending          1+2    early close waiting, with its status
corrected, failed      16+16  accumulated for the record
errata, conflict       1+1    accumulated for the record
erasure settings       1+4+3  enable, ``T`` and ``F`` of the frame
byte minimum           4      least reliability in the partial byte
candidate count        3      entries in the list, 0 to ``F``
candidates             5x12   byte index and reliability of each entry
=====================  =====  ========================================================

Erasure decoding adds 77 bits a channel, 1,232 in all, plus 8 bits of settings
in the token stage and 1,408 bits in the job queue. Reset clears the settings
and the candidate count, and a FRAME_OPEN loads everything else before it is
used.

Reset clears the writer states, half bits, half busy flags, record flags, the
queues, the drain and the output. The buffer RAM is not cleared because no byte
is read before it is written.

Buffer port and conflicts
=========================

The RAM port serves one access a cycle, in this order: the writer's write-back,
the writer's read, the drain's read. The cycle after a token that wrote a data
byte belongs to the write-back, so a FRAME_BITS token in the token stage waits
in that cycle, whether or not it completes a byte. A FRAME_BITS token also
waits in the cycle after the drain was refused the port, and the drain gets
the port in that cycle unless it is a write-back cycle. The drain therefore
reads at least once in every three cycles however dense the tokens are, and
``o_frame_ready`` is low for at most two cycles in a row. ``o_frame_ready``
depends on registers only. Two tokens of the same channel can follow each
other in consecutive cycles, because the channel's state is read and written
in the single processing cycle.

Latency
=======

The latency runs from the cycle the last FRAME_BITS token is taken to the first
cycle the last beat of the final codeword is offered to the DMA, with the DMA
always ready and the buffer port free. The token is processed in the next
cycle and its job reaches the decoder one cycle later. The decoder takes ``D``
cycles from job to result (``ceil(n/4) + 21`` for a searched job,
``ceil(n/4) + 23`` when the errata correction is selected, 16 for a job that
fails in Berlekamp-Massey and 3 for a clean one, see the RS decoder section). The drain offers its first beat six cycles after the result and
reads a word every third cycle, so with ``B`` beats and ``C = ceil(k/16)``
chunks of 16 bytes::

    latency = 2 + D + 6 + (B - 1) + floor((C - 1) / 2)

A searched full-length job of another channel that reached the decoder one
cycle earlier adds 70 cycles, because our job waits for the search stage.
Each further job ahead in the queue adds at most 71 cycles.

=================================================================  ========
Case (final codeword ``k = 249``, 17 beats)                        Cycles
=================================================================  ========
Decoder idle, errors in the codeword                               116
Decoder idle, errata correction selected                           118
Decoder idle, no errors                                            34
One searched full-length job ahead in the decoder                  186
The same, both jobs taking the errata correction                   190
=================================================================  ========

Assertions
==========

* Input, job, result and record handshakes keep payloads stable.
* ``o_frame_ready`` is never low for three cycles in a row, and a drain that
  was refused the port gets it in the next cycle unless that is a write-back.
* The job queue and the open queue never overflow, and a final job never
  leaves ahead of a mid-frame job of its own channel.
* A half is claimed only when free, bytes are written only into a half that is
  being filled, and the drain never takes the result of a half being filled.
* Each record drains its codewords in order, 0, 1 and so on.
* The writer's read and write-back never meet.
* Per channel on the output: OPEN only when closed, DATA and CLOSE only when
  open, and no burst of one codeword interleaved with another.
* The strobe of a beat covers only bytes of its codeword, the data outside the
  strobe is zero, and a middle beat has every strobe set.
* The frame length is 1 to 2,000 and ``bit_count`` is not zero.
* The candidate list is sorted by reliability and then by index, holds at most
  the frame's ``F`` entries with unused ones zero, and is empty while erasure
  decoding is disabled for the frame.
* ``F`` is 1 to 5, both on the input and in every channel.
* A channel's settings change only when its FRAME_OPEN is processed.
* A job's erasure positions lie below its ``n``, at most five of them, and
  none without the enable.
* A completed byte is seen by the candidate logic in the same token as by the
  writer.
* A result carries at most five corrections, a conflict result is failed and
  an errata result is not.

The unit test covers a full candidate list (``cover_erasure_list_full``) and a
candidate on a parity byte (``cover_erasure_parity_candidate``).
