=====================
lappet-rx interface
=====================

lappet-rx is a sixteen-channel D8PSK burst receiver. It takes complex ADC words
at 25.2 MS/s, tunes and decimates sixteen 25 kHz channels, demodulates every
burst at 10.5 ksymbol/s and writes each received frame as a time-stamped record
into a per-channel ring in host memory. Software configures it over APB and
collects records from memory. This document specifies everything that is seen
at the ports, in the registers and in host memory, and it is the reference for
the transaction model and the tests.

Everything runs on one clock, ``i_clk``, at 360 MHz, with one synchronous
active-low reset, ``i_rst_n``. Every input is sampled and every output is
driven on the rising edge of ``i_clk``. There is no other clock domain and no
synchronizer.

Ports
=====

=====================  =====  =====  ==============================================
Port                   Dir    Width  Function
=====================  =====  =====  ==============================================
``i_clk``              in     1      Clock, 360 MHz
``i_rst_n``            in     1      Synchronous reset, active low
``i_adc_valid``        in     1      ADC word valid
``i_adc_i``            in     16     Antenna A in-phase word, two's complement
``i_adc_q``            in     16     Antenna A quadrature word, two's complement
``i_adc_b_i``          in     16     Antenna B in-phase word, two's complement
``i_adc_b_q``          in     16     Antenna B quadrature word, two's complement
``i_station_time``     in     64     Station time, free-running, any unit
``i_psel``             in     1      APB select
``i_penable``          in     1      APB enable
``i_pwrite``           in     1      APB write
``i_paddr``            in     12     APB byte address
``i_pwdata``           in     32     APB write data
``i_pstrb``            in     4      APB write strobes
``i_pprot``            in     3      APB protection, ignored
``o_prdata``           out    32     APB read data
``o_pready``           out    1      APB ready
``o_pslverr``          out    1      APB error
``o_awid``             out    4      AXI write ID, always zero
``o_awaddr``           out    32     AXI write address
``o_awlen``            out    8      AXI burst length minus one, at most 16
``o_awsize``           out    3      AXI beat size, always 4 (16 bytes)
``o_awburst``          out    2      AXI burst type, always INCR
``o_awlock``           out    1      Always zero
``o_awcache``          out    4      Always 0b0011 (bufferable, modifiable)
``o_awprot``           out    3      Always 0b000
``o_awqos``            out    4      Always zero
``o_awvalid``          out    1      AXI write address valid
``i_awready``          in     1      AXI write address ready
``o_wdata``            out    128    AXI write data
``o_wstrb``            out    16     AXI write strobes
``o_wlast``            out    1      AXI last beat
``o_wvalid``           out    1      AXI write data valid
``i_wready``           in     1      AXI write data ready
``i_bid``              in     4      AXI response ID, ignored
``i_bresp``            in     2      AXI response
``i_bvalid``           in     1      AXI response valid
``o_bready``           out    1      AXI response ready
``o_irq``              out    1      Interrupt, level, active high
=====================  =====  =====  ==============================================

ADC input
---------

The front end delivers one complex word per antenna in each ``i_adc_valid`` cycle, at 25.2 MS/s
on average, which is exactly 7 words in 100 cycles. Two valid cycles are never
closer than 14 cycles. The block never stalls the ADC and has no ready. A valid
cycle that comes fewer than 14 cycles after the previous accepted one is a
protocol violation: the word is dropped, ``IRQ_STATUS.INPUT_OVERRUN`` is set and
the following words are processed normally. The first valid after reset is
always accepted.

Antennas
--------

Both antennas' words arrive in the same cycle and share ``i_adc_valid``,
because both converters run on one sample clock, and a dropped valid drops
both words. ``ANT_ENABLE`` gives each channel an enable per antenna beside its
channel enable. Its reset value is antenna A alone on every channel, so
software written for release 1.0 sees release 1.0 behaviour, and the antenna B
words are then ignored whatever they carry. A disabled antenna is forced to
zero at its channel's mixer output from the next ADC word on, which has
exactly the effect of zero words on that antenna for that channel. Like a
phase increment, a write that lands inside the tuner slots of a word can take
effect on that word for the channels served later in the slots. A channel
with both antennas disabled behaves like zero input, and its squelch stays
closed.

At every burst start the block decides which antennas take part and with
what weight, from each antenna's noise floor, and keeps that decision for the
whole burst. An antenna takes part only when it is enabled, its floor has
warmed up for 128 samples (32 symbols) after its enable, and its floor is at
least 256 power units. When both take part, the noisier one is weighted down
by the difference of the floors rounded to whole octaves of power, and left
out when that rounded difference exceeds 7 octaves (from 7.5 octaves, about
22.6 dB). The Design specification,
section Two-antenna diversity, gives the exact rule, and every record carries
the outcome (Record layout). Enabling an antenna in mid-frame therefore does
not add it to that frame, and disabling it in mid-frame lets its contribution
fall to zero like a fade.

Station time
------------

``i_station_time`` is a 64-bit count supplied by the station, in any unit. The
block samples it once per channel-filter output period (42 kS/s) into a ring of
256 entries, in the cycle in which the first matched-filter output of that
period leaves the matched filter. With channel 0 enabled that is 174 cycles
after the ADC word that completed the period (133 cycles through the front end
and 41 through the matched filter). In general it is the front-end output
cycle of the period's first enabled channel plus 41, as the Design
specification gives in sections Front end and Matched filter. A record's time stamp is the entry of the period in which the
centre sample of the last sync symbol left the matched filter. It is therefore
exact to one output period (23.8 us), whatever the processing delay inside the
block was. The fixed delay from the antenna to the matched filter output is
given in the Design specification, section Front end.

Port timing
===========

Every port is timed against ``i_clk`` at the slow (WC) and the fast (BC)
corner. Each port has a budget, the part of the cycle that belongs to the
parent's logic between the port and the parent's register, and the block is
constrained on the assumption that the parent keeps within it. The budgets
below are what the integrator must meet.

==============================================  ======================================
Item                                            Value
==============================================  ======================================
Clock ``i_clk``                                 2,778 ps (360 MHz), uncertainty 50 ps
Input, latest arrival (max)                     1,111 ps after the parent's clock
Input, earliest arrival (min)                   139 ps after the parent's clock
``i_rst_n``, latest arrival (max)               417 ps after the parent's clock
Output, parent's path and setup (max)           1,111 ps
Output, parent's shortest path less hold (min)  139 ps
Driver of every input                           ``BUFx2_ASAP7_75t_R`` (RVT), pin ``Y``
Load on every output                            3 fF
Parent clock insertion                          400 ps
==============================================  ======================================

The input times run from the clock edge at the parent's launching register to
the data at our port, and the output times from our port to the parent's
capturing register. ``i_rst_n`` has a tighter budget than the other inputs
because it gates outputs in the same cycle (see below). The driver and the
load stand in for a typical neighbour, a small buffer and a few register
inputs with a short wire.

The parent insertion is the delay from the clock at ``i_clk`` to the
parent's registers on the other side of our ports. The block's own tree
reaches its registers some 500 ps after ``i_clk``, and a parent that balances
its tree to them sees about the same, so we assume 400 ps. The constraints
therefore take every input as arriving 400 ps later than its budget alone
would say, and every output as captured 400 ps later. A parent clocked
earlier than that sees our inputs arrive earlier by the difference, so it
must add that much hold delay on its side of them, and it loses the
difference from its output budget. A parent clocked later loses the
difference from its input budget.

Some outputs depend on inputs of the same cycle through logic alone. Such a
path gets what the period leaves after the input budget, the output budget
and the clock uncertainty, whatever the parent insertion is.

======================================================  ======================================  ========
From                                                    To                                      Budget
======================================================  ======================================  ========
``i_psel``, ``i_penable``                               ``o_pready``                            506 ps
``i_psel``, ``i_penable``, ``i_pwrite``                 ``o_pslverr``, ``o_prdata``             506 ps
``i_rst_n``                                             ``o_pready``, ``o_pslverr``,            1,200 ps
                                                        ``o_prdata``, ``o_awvalid``,
                                                        ``o_wvalid``, ``o_bready``, ``o_irq``
======================================================  ======================================  ========

Reset
=====

The block has one reset for its one clock domain, so there is no case of one
part being reset alone. The APB completer and the AXI master are reset with
the rest of the block, as the AMBA protocols require.

While ``i_rst_n`` is low:

* no ADC word is accepted,
* ``o_pready`` is low and no APB transfer completes,
* ``o_awvalid``, ``o_wvalid`` and ``o_bready`` are low,
* ``o_irq`` is low.

Reset clears every register to the reset value of the register map, every
index, counter and sequence number, and all control state in every unit. RAM
contents are not reset. Each RAM-backed history keeps a per-channel fill count
that reset clears, and entries not written since then read as zero, so nothing
from before the reset reaches a sum, an estimate or a decision.

In the first cycle after ``i_rst_n`` rises, an ADC word is accepted and an APB
transfer may start. A reset in the middle of an AXI burst abandons it. The
interconnect must be reset with the block, as AXI requires, so no response to
a burst issued before the reset arrives afterwards.

After reset, software must clear the record sequence word (bytes 28 to 31) of
every slot of a ring before it enables the DMA on that ring again, because
sequence numbers restart at 1 and a stale record from before the reset would
otherwise look complete. This is the host's part of the record ownership rule
below.

Warm-up
-------

A channel can report a burst only after its filters and averages hold samples
written since its enable. The warm-up after reset or after a channel enable is
given in the Design specification, section Burst detector. A burst whose
short-term power is already above the noise floor plus ``RAMP_DELTA`` on the
first sample after the warm-up is not detected, because its power does not
rise across the threshold after a calm spell. On a channel without noise the
floor is near zero, and the leading tails of a frame's pulses then cross the
threshold before its first ramp symbol, about 17 samples before it for a
burst whose short-term power lies near 7,700 power units and fewer for a
weaker one. On such a channel it is that crossing, not the first ramp symbol,
that must come after the warm-up. A retune (a new
``PHASE_INC``) takes effect at the next ADC word without resetting the phase
accumulator. The filters then still hold samples of the old frequency for
their own length, which is the same warm-up, but no state is cleared.

APB completer
=============

The completer follows APB4. Every transfer completes in its first access
cycle (``o_pready`` high, no wait state). The block decodes the address and
selects the read data in the setup cycle, so a read returns the value the
register held in the setup cycle. It also decides there, from the state of
that cycle, whether a write is refused, and the access cycle only applies the
result. ``i_pprot`` is ignored. ``i_pstrb`` applies
byte by byte to writable fields.

``o_pslverr`` is raised, and the write has no effect, in these cases:

* an address that is not in the register map (reads and writes), which
  includes every address whose bits 1 to 0 are not zero, also inside the
  per-channel register arrays,
* a write to ``RING_BASE`` or ``RING_SIZE`` while ``DMA_CTRL.ENABLE`` is set or
  ``DMA_STATUS.IDLE`` is clear. ``DMA_STATUS.IDLE`` reads as clear for the first
  four cycles after a write clears a set ``DMA_CTRL.ENABLE``, because a record
  opened in the last enabled cycles reaches the idle flag only then. A write
  of 0 to an enable that is already clear opens no such window, and setting
  the enable inside the window ends it. A ring write is refused when its
  setup cycle falls in the window, as it does for the next two transfers
  after the one that clears the enable when they follow it back to back,
* a write to ``RING_BASE`` whose bits 10 to 0 are not zero, or to ``RING_SIZE``
  with a value above 8,
* a write to ``RING_FREE`` that would free a slot whose header has not been
  answered, that is when ``(value - RING_DONE) mod 2**16`` is between 1 and
  32767, where ``value`` is what the register would hold after the write,
  with ``i_pstrb`` applied. The ``RING_BASE`` and ``RING_SIZE`` checks above
  apply to ``i_pwdata`` as driven, whatever ``i_pstrb``.

Writes to read-only registers are ignored without an error. ``o_prdata`` is
zero outside the access cycle of a read and in a read that gets
``o_pslverr``.

Register map
============

.. include:: registers.rst

Erasure decoding settings
-------------------------

``ERASURE_CTRL`` switches on erasure decoding and sets how the candidates of
each codeword are chosen (Design specification, section Erasure decoding).
Bytes whose reliability is below ``THRESHOLD`` become erasure candidates, and
at most ``MAX`` of them are kept per codeword. ``MAX`` reads back as stored,
so a write of 0 reads as 1 and a write of 6 or 7 reads as 5. With ``ENABLE``
clear, the reset value, every record, counter and interrupt is exactly that
of release 1.1. The reset values, ``THRESHOLD`` 2 and ``MAX`` 4, are the setting that the
float study recommends (Verification document, section Erasure decoding
study), so setting ``ENABLE`` alone gives that setting.

A channel samples all three fields when its frame opens, in the cycle in
which the payload unit takes the channel's ``FRAME_OPEN`` token, and keeps
them to the end of that frame, so every codeword of a record is decoded
under one setting. A write during a frame therefore applies to each channel
from its next frame on (see Requests that meet).

Interference canceller settings
-------------------------------

A channel whose ``CANCEL_CTRL.ENABLE`` is set when its ``CHAN_ENABLE`` bit
rises becomes a victim of the channel named in ``CANCEL_CTRL.SOURCE``, and the
canceller removes that source's emission from the victim's samples (Design
specification, section Adjacent-channel interference canceller). Both fields
are taken only at that rising enable and kept while the channel stays
enabled, so a write while the channel is enabled applies from its next
enable. With ``ENABLE`` clear on every channel, the reset value, every
record, counter, interrupt and cycle at the ports is exactly that of release
1.2.

A victim's samples are delayed by 48 periods (1.14 ms) before its matched
filter, so its records reach the host that much later in air time than with
cancellation off. The latency bounds, which start at the matched filter, do
not change, and neither do the time stamps: the block subtracts the delay, so
a frame whose sync is found on the same sample gets the same time stamp with
cancellation on and off. The first 48 periods after a victim's enable leave
as zeros and fall into the burst detector's seed window of its noise floor
(Design specification, section Burst detector), so a victim's floors start
lower than with cancellation off. The floor follows the noise only while the
squelch is closed, with a time constant of ``2**NOISE_SHIFT`` samples, so
while bursts follow each other the difference can last for many thousands of
samples, and burst starts, weights and the fields that depend on them can
differ from those with cancellation off. A victim named as its own source,
whose source is disabled, or whose source is itself a victim is not
cancelled, but its samples keep the delay, and its records are those with
cancellation off once its floors have forgotten those zeros. Only a source that the block
receives can be cancelled, and only on the antennas that the source
receives. Nothing is cancelled during the source's acquisition (about the
first 26 symbols of each source burst), and a source burst that starts in a
victim's frame is learned only at the slow step, so the victim's frames are
protected once the source burst is established.

``CANCEL_STEP`` holds the two step sizes, read at every sample, and
``CANCEL_STATUS.SATURATED`` is a sticky bit per channel that a victim's
output had to be saturated, which happens only while the canceller's taps
are far off. A write to a channel's ``PHASE_INC`` clears the taps of every
victim of which that channel is the victim or the source, at that victim's
next sample. Record status bit 6 tells that the canceller held reference
symbols across the frame's whole sync word.

Requests that meet
==================

Every place where two requests can meet on one register, index or resource
has one defined outcome.

=================================================  ==========================================================
Meeting                                            Outcome
=================================================  ==========================================================
APB write to a setting a unit is reading           The new value is seen by every unit from the cycle after
                                                   the APB access cycle. A phase increment applies from the
                                                   next ADC word. Thresholds apply from the next sample or
                                                   symbol of each channel. No unit sees a mix of old and
                                                   new bits of one field.
Host writes ``RING_FREE`` in the cycle the DMA     The allocation uses the old free index. The new value
allocates a slot on that channel                   applies from the next cycle. The DMA can therefore see a
                                                   ring as full one cycle longer, never as having more room.
Event and counter clear in the same cycle          A read of a counter returns its value in the setup cycle
                                                   and clears it in the access cycle. Events in either of
                                                   those two cycles are not in the value returned and are
                                                   kept, so the counter then holds 1 or 2. No event is
                                                   ever lost.
Two events on one counter in one cycle             Cannot happen. Each counter has one source, and every
                                                   source reports at most one event per cycle.
W1C write and a new event on ``IRQ_STATUS`` or     The new event wins and the bit stays set.
``HDR_ERR`` in the same cycle
Second header write error while ``HDR_ERR.VALID``  The register keeps the first error. The second failed slot
is set                                             is still answered in its channel's ``RING_DONE``, so the
                                                   host finds it by its sequence word (see Records).
Channel enable falls while a frame is open         The frame is closed as an aborted record.
``ERASURE_CTRL`` write while frames are open       Each open frame keeps the setting it sampled when it
                                                   opened. A frame that opens later uses the new value.
                                                   The register holds the new value from the cycle after
                                                   the APB access cycle. A ``FRAME_OPEN`` token taken by
                                                   the payload unit in the access cycle, or earlier, gets
                                                   the old value, and one taken in any later cycle gets
                                                   the new one. One write updates all three fields at
                                                   once, so a frame never sees a mix of old and new
                                                   fields.
Antenna enable changes while a frame is open       The frame keeps the weights of its burst start. A disabled
                                                   antenna's samples fall to zero from the next ADC word. A
                                                   newly enabled antenna's floor restarts and takes part from
                                                   the next burst start after its warm-up.
Antenna enable write meets a burst start on the    The burst detector decides the weights with the enables
same channel                                       of the cycle in which the firing sample reaches it. A
                                                   write before that cycle is seen by the decision, a later
                                                   one applies from the next burst start. The filters hold
                                                   many ADC words, so a sample reaches the burst detector
                                                   long after the words it is made of, and the decision can
                                                   see a new enable with samples mixed before it. A newly
                                                   enabled antenna cannot take part then, because its floor
                                                   is not warm, and a disabled one is left out although its
                                                   last samples still carry signal. The record's mask tells
                                                   which enables applied.
``CANCEL_CTRL`` write while the channel is         The channel keeps the setting it took at its enable. The
enabled                                            new value applies from its next rising enable. A write in
                                                   the same APB access as the rising ``CHAN_ENABLE`` bit is
                                                   not possible, because they are different registers, and
                                                   a write in an earlier access is taken.
``PHASE_INC`` write meets a victim's sample        A write whose access cycle comes before the cycle in which
                                                   the victim's sample arrives clears the taps before that
                                                   sample's computation, a later one before the next.
``CANCEL_STEP`` write meets a victim's sample      The computation uses the value held in the cycle its
                                                   sample arrives.
A source becomes a victim while its victim runs    From the source's enable on, its victim is not cancelled.
                                                   From the next 16-period block boundary its samples leave
                                                   as they entered, with the delay it took at its own
                                                   enable.
Two victims share one source                       Each keeps its own taps. Both read the source's symbols.
W1C write and a saturation on ``CANCEL_STATUS``    The new event wins and the bit stays set.
in the same cycle
DMA disabled while records are open                Open records are closed as aborted. Their header is
                                                   written once their outstanding data responses are in.
                                                   New frames are dropped and counted as ring-full drops.
RAM port conflicts inside units                    Each unit arbitrates its own RAM port with a fixed
                                                   priority and a stated bound, given in the Design
                                                   specification. None of them is visible at the ports
                                                   beyond the latency bounds.
=================================================  ==========================================================

Host rings and records
======================

Every channel has its own ring in host memory, because a slot stays open for a
whole frame (up to 0.52 s) and a shared ring freed in order would fill behind
one long frame. A ring of channel ``n`` holds ``2**RING_SIZE(n)`` slots of
2,048 bytes starting at ``RING_BASE(n)``, which must be 2 KB aligned. A ring of
size 0 has one slot.

Indices
-------

Three free-running 16-bit indices describe a ring. Slot ``k`` of the ring is
at ``RING_BASE + (k mod 2**RING_SIZE) * 2048``.

============  ==========  ====================================================
Index         Written by  Meaning
============  ==========  ====================================================
RING_ALLOC    DMA         Slots allocated. Incremented when a frame locks and
                          the ring has room.
RING_DONE     DMA         Slots completed. Incremented when the header write of
                          the oldest allocated slot is answered, good or bad.
RING_FREE     Host        Slots the host has finished with.
============  ==========  ====================================================

The DMA allocates a slot only while ``(RING_ALLOC - RING_FREE) mod 2**16`` is
less than the number of slots. Slots from ``RING_DONE`` up to ``RING_ALLOC``
belong to the DMA, and it writes nowhere else. Slots from ``RING_FREE`` up to
``RING_DONE`` belong to the host, and the DMA never writes them. Writing
``RING_BASE`` or ``RING_SIZE`` resets the channel's three indices to zero,
whatever ``i_pstrb``, also when no strobe covers the field.

Records complete in ring order, because each record's header is written only
after the header of the record before it on that channel. A frame that finds
no free slot, or finds the DMA disabled, is dropped at lock, nothing is
written, and ``CNT_RING_FULL`` counts it.

Record layout
-------------

A record is a 32-byte header at slot offset 0 followed by the payload at
offset 32. The payload of codeword ``i`` starts at offset ``32 + 249 * i``.
All multi-byte fields are little-endian.

======  =====  ========================  =============================================
Offset  Bytes  Field                     Meaning
======  =====  ========================  =============================================
0       8      time stamp                Station time ring entry of the last sync symbol
8       2      length                    Header length field, 1 to 2,000 (bits 11:0)
10      1      frame type and weight     Header type field (bits 3:0), weight shift
                                         (bits 6:4), shifted antenna (bit 7, 1 is B)
11      1      frame sequence            Header sequence field
12      1      channel and antennas      Channel number (bits 3:0), antenna A takes
                                         part (bit 4), antenna B takes part (bit 5)
13      1      status                    See below
14      2      power A                   Antenna A running power at the last sync symbol
16      2      timing                    Timing estimate at the last sync symbol
18      2      frequency                 Corrected frequency estimate, signed
20      2      corrected bytes           Corrections with a nonzero value (see below)
22      2      failed codewords          Bit ``i`` set: codeword ``i`` failed
24      2      payload bytes             Payload bytes written (the length unless closed early)
26      2      power B                   Antenna B running power at the last sync symbol
28      4      record sequence           Per-channel record number, never zero
======  =====  ========================  =============================================

Status byte:

====  ==========================================================================
Bits  Meaning
====  ==========================================================================
1:0   0 complete, 1 aborted (burst start, channel disable or DMA disable while
      open), 2 overrun (a codeword half or the job queue was still busy)
2     An error response was received for a payload write of this record
3     At least one codeword failed to decode. Its bytes are written uncorrected.
4     At least one codeword was corrected by the errata decode
5     At least one codeword failed because the errors-only and the errata
      decodes disagreed (a conflict). Bit 3 is then set as well.
6     The interference canceller held reference symbols of the channel's
      source across all 16 sync symbols of the frame. Always zero on a
      channel that is not a victim.
7     Zero
====  ==========================================================================

Units of the estimates: power is ``256 * log2(P)`` where ``P`` is the squared
magnitude of the interpolated symbols of that antenna in least significant
bits of the matched filter output, including the exponent, averaged in the
log domain over about the last four symbols (Design specification, section
Two-antenna diversity). A disabled antenna's power is 0. Bits 7:6 of byte 12
are zero. The antennas that take part have weight 1, except the shifted
antenna, whose weight is ``2**-shift``, and an antenna that does not take
part has weight 0. The shift is 0 when only one antenna takes part. Bit 7
of byte 10 names the noisier antenna whenever both floors were valid, also
when the cap left that antenna out, so software reads it only when both
antennas take part.
Compared with release 1.0, a record made with antenna B disabled differs in
byte 12 bit 4, which is set, and in the power field at offset 14, which now
holds antenna A's running power at the last sync symbol instead of the power
at the burst start. Timing is a fraction of a symbol, 65,536 per symbol.
Frequency is a phase step per symbol, 65,536 per turn, so the offset in hertz
is ``frequency * 10500 / 65536``. Frames are received, and the field lies
within the tolerance given in the Design specification, section Frame sync,
for carrier offsets up to ±650 Hz, the largest that the back-end tests send
(Verification document, section Back-end tests). This lies inside the
±656 Hz range of the eighth-power estimate. Reception at larger offsets is
not specified.

A failed codeword is written uncorrected with its bit set in the failed
codewords field and status bit 3. Software must treat its bytes as bad data.
A record that was closed early (aborted or overrun) holds the codewords
drained before it closed. The payload bytes field gives how many, and the
corrected bytes, the failed codewords and status bits 3 to 5 describe those
codewords. A record closed by a DMA disable is the exception. The DMA closes
it before the payload unit's close arrives, so its corrected bytes and failed
codewords are 0 and status bits 3 to 5 are clear.

The corrected bytes field adds up, over the codewords of the record, the
corrections whose value is not zero, parity positions included. An errata
correction can have a zero value, when an erased byte was right, and such a
correction is not counted. Every errors-only correction has a nonzero value,
so with erasure decoding disabled the field is exactly that of release 1.1.

Ownership and completion
------------------------

The header is written as one two-beat burst after every payload write of its
record has been answered. The beat holding the record sequence number (bytes
16 to 31) is the last beat written. Record sequence numbers count each
channel's allocations from 1 after reset, skip 0 when they wrap, and are never
0. The host expects the sequence numbers of a channel in order: a slot is
complete when its record sequence word equals the next number expected.

The normal software loop for one channel is:

1. Read ``RING_DONE``. Every slot before it has been answered.
2. For each such slot, read the record sequence word. If it is the expected
   number, the record is complete and valid. If it is anything else, the header
   write failed (see ``HDR_ERR``) and the slot holds no usable record.
3. Consume the records, clear their sequence words, and write the new
   ``RING_FREE``.

Two records' header errors close together are both answered in ``RING_DONE``,
so neither ring stalls, although ``HDR_ERR`` holds only the first.

AXI4 write master
=================

The master writes only. It uses one ID (zero), INCR bursts of 16-byte beats
(``o_awsize`` = 4) and at most 17 beats (``o_awlen`` at most 16), and a burst
never crosses a 2 KB slot. At most four bursts are outstanding, and one of the
four is kept for final codewords and headers so that a record's completion
never waits behind mid-frame writes. The write data of a burst follows its
address in order, and ``o_wvalid`` is never raised for a burst whose address
has not been issued or is issued in the same cycle. Payloads stay stable while
a valid is high and its ready is low. ``o_bready`` is high whenever the block
is out of reset.

One channel's writes are issued in the order of its record: the payload
bursts of codeword 0, 1 and so on, then the header. Writes of different
channels interleave freely, and the final codeword and header of any record go
ahead of mid-frame codewords of other channels.

Every error response (SLVERR or DECERR) sets ``IRQ_STATUS.BUS_ERROR`` and
counts in ``CNT_BUS_ERROR``. One to a payload burst also sets bit 2 of the
record's status. One to a header write latches ``HDR_ERR`` and
``HDR_ERR_SEQ`` if ``HDR_ERR.VALID`` is clear, and only then sets
``IRQ_STATUS.HEADER_ERROR``. An error response in the access cycle of the
write that clears ``HDR_ERR.VALID`` is latched too, but it does not set
``IRQ_STATUS.HEADER_ERROR``, so software reads ``HDR_ERR`` again after a
clear. ``RING_DONE`` advances whatever the response.

Interrupts
==========

``o_irq`` is registered. It is high in the cycle after any cycle in which a
bit of ``IRQ_STATUS`` is set whose bit in ``IRQ_ENABLE`` is set, so it follows
both registers one cycle late, and a read can find an enabled bit set while
``o_irq`` is still low. Each bit of ``IRQ_STATUS`` reads as set from the
second cycle after its event (cycle ``t + 2`` for an event in cycle ``t``),
and with the bit enabled ``o_irq`` is high from cycle ``t + 3``.

=================  ==============================================================
Bit                Event in cycle ``t``
=================  ==============================================================
``RECORDS``        Coalescing fires, as below
``HEADER_ERROR``   Handshake of a header error response while ``HDR_ERR.VALID``
                   is clear
``BUS_ERROR``      Handshake of any error response
``INPUT_OVERRUN``  ``i_adc_valid`` of the dropped word
=================  ==============================================================

``IRQ_STATUS.RECORDS`` is set by coalescing: when ``IRQ_COUNT`` records (if
not zero) have completed since it was last set, or when ``IRQ_TIMEOUT`` cycles
(if not zero) have passed since the first completion that has not been
signalled yet, whichever comes first. A record completes in the cycle of its
header response's handshake. Coalescing fires in the cycle of the handshake
that reaches the count, or ``IRQ_TIMEOUT`` cycles after the handshake of the
first unsignalled completion.

Frame format
============

.. include:: frame_format.rst

Burst life cycle
================

Each channel runs the same life cycle. A channel with no frame open is armed
when its squelch is closed, or when the frame sync has released its last
burst. A channel with a frame open is armed only after its squelch has stayed
closed for ``BRIDGE_TIME`` samples, so a short fade does not abort a frame
that would still decode. The ramp detector fires when the short-term power
rises across the noise floor plus ``RAMP_DELTA`` after a calm spell near the
noise floor or after the release of a complete frame, not while it stays
above the threshold and not when it recovers from a dip shorter than the calm
spell. The calm spell is given in the Design specification, section Burst
detector. An armed channel whose ramp detector fires starts a burst and is
disarmed. While the frame sync holds a candidate whose header completes on one
of the channel's next two symbols, the ramp waits for that check and is taken
on the first later sample still above the threshold, so a frame that locks
there is not closed by a burst start that its squelch never bridged. After
the release of a complete frame the first sample under the threshold
completes the calm spell at once, so if the frame's own fading tail
dips under the threshold and rises again, the channel, armed by the release,
starts one more burst. That burst counts in ``CNT_BURSTS`` and gets its own search of
``SEARCH_LENGTH`` symbols.

After a burst start the timing unit acquires over 24 symbols, replays the
buffered samples from before the detection point and then streams that
channel's symbols without a break until the next burst start on it. The frame
sync searches the stream from the burst start for ``SEARCH_LENGTH`` symbols. A
candidate whose header passes the CRC and the length check locks the channel,
and the frame then runs to the symbol count of its length field even if the
squelch closes, so a faded frame ends in a record with failed codewords
flagged. After the frame ends the channel is released and armed, and the frame
sync searches the continuing stream again for ``SEARCH_LENGTH`` symbols, so a
second burst after a short gap is found from its own ramp or from the running
stream. A burst start while a frame is still open, which is possible only
after the bridge time, closes that frame as an aborted record.

Frame accounting
----------------

Every accepted sync ends in a record or a counted drop within a fixed bound.
The record's header response (or the drop) comes at most 3,600 cycles after
the matched filter emits the last sample of the interpolator support of the
frame's last symbol, plus 12
times the longest time the AXI slave holds a ready or a write response. The
3,600 cycles are the bound for all 16 channels ending together (Design
specification, section Latency budget), and the 12 stall times allow each of
the four bursts that can be ahead of the header to wait out one stall on each
of AW, W and B. For example, with stalls of up to 4 us (1,440 cycles) the
bound is 20,880 cycles after the frame's last symbol. An aborted frame ends
within the same bound after its abort.

The frame's last symbol is the one that completes the symbol count of its
length field in the timing unit's stream. Every symbol is placed by the
newest timing estimate (Design specification, section Timing unit), which
follows whatever the channel carries, so once a frame's signal fades into
noise or gives way to another signal, each further symbol can come from two
to six samples after the one before it instead of four. The last symbol of
such a frame, and with it the bound, can therefore lie earlier or later than
the end of the frame as it was sent, by up to two samples for every symbol
after the signal was lost. Software that waits for a record from the length
field must allow half as long again for those symbols. For example, in a
6-byte frame whose payload faded into noise after the header, five symbols
came five samples after their predecessor and one came two samples after it,
so the frame ended three samples (about 25,700 cycles) after the frame that
was sent.

The decoder counters count codewords when the payload unit accounts them to
their record, so a conflict is a failed codeword too and counts in both
``CNT_FAILED_CW`` and ``CNT_CONFLICT``. ``CNT_ERRATA_CW`` and ``CNT_CONFLICT``
stay at zero while erasure decoding is disabled.

=======================================================  ===========================================  ===========================
Event                                                    Action                                       Counter
=======================================================  ===========================================  ===========================
Header CRC or length check fails                         Candidate dropped, next candidate checked    CNT_CRC_FAIL
Candidate queue full                                     Newest candidate dropped                     CNT_CAND_OVERFLOW
Ring full or DMA disabled at lock                        Frame dropped, nothing written               CNT_RING_FULL
Codeword half still draining, or job queue full          Frame closed as an overrun record            CNT_OVERRUN
Frame opens while the channel's previous record is open  Frame refused, nothing written               CNT_OVERRUN
Burst start or channel disable while a frame is open     Frame closed as an aborted record            CNT_ABORTED
DMA disable while a record is open                       Record closed as aborted                     None
Decoder failure                                          Codeword written uncorrected and flagged     CNT_FAILED_CW
Codeword corrected by the errata decode                  Codeword corrected, record status bit 4      CNT_ERRATA_CW
Errors-only and errata decodes disagree                  Decoder failure, record status bits 3, 5     CNT_FAILED_CW, CNT_CONFLICT
Error response to a payload write                        Record status bit 2, interrupt               CNT_BUS_ERROR
Error response to a header write                         ``HDR_ERR`` latched, interrupt               CNT_BUS_ERROR
ADC valid closer than 14 cycles                          Word dropped                                 INPUT_OVERRUN bit
=======================================================  ===========================================  ===========================

Channel-filter boundary
=======================

The front end and the back end meet at a valid-qualified sample interface
with no ready. The statistical tests drive the back end there directly at the
full rate, so the interface is part of this specification.

===================  =====  ================================================
Field                Width  Meaning
===================  =====  ================================================
valid                1      Sample present
channel              4      Channel number
period               8      Output period index, one step per 42 kS/s period
exponent A, B        3      Block exponent of each antenna, 0 to 7
i, q A and B         12     Mantissas of each antenna, two's complement
===================  =====  ================================================

Each antenna's sample value is its mantissa times ``2**exponent``, and the two
exponents are chosen independently. Two valid cycles are
never closer than 40 cycles. All samples of one period carry the same period
index and come in increasing channel order, one per enabled channel. The
period index increments by one from one period to the next and wraps at 256.
In normal operation a period is 600 ADC words, which is 8,571.4 cycles at the
paced rate of 7 words in 100 cycles. The statistical tests may shorten it to
as little as the spacing of its samples allows, but each channel's
consecutive samples must be at least 160 cycles apart, so that the frame sync
has decided the symbols of one sample of a channel before the burst detector
takes the next (Design specification, section Burst detector). While any
channel is a victim of the interference canceller they must be at least 640
cycles apart, the length of a period of sixteen channels at the closest
spacing.
