DMA
===

The DMA takes the record tokens of the payload unit and writes every accepted
frame as a record into its channel's ring in host memory over the AXI4 write
master. A record is one 2 KB slot: each codeword's data goes out as one burst as
soon as it has been buffered, and the 32-byte header follows once every data
burst of the record has been answered. Sixteen channels share one write-data
buffer, one address channel and four outstanding bursts, so a record that is
waiting for its responses is parked in a small per-channel record bank and
never holds up the other channels.

The unit is ``lrx_dma`` (token decisions and record banks) with four
submodules: ``lrx_dma_buffer`` (write-data buffer and free list),
``lrx_dma_issue`` (burst queues, header selection and the address channel),
``lrx_dma_write`` (the write-data channel and header assembly) and
``lrx_dma_response`` (write responses, ring completion, header errors, events
and interrupt coalescing). Their shared types are in ``lrx_dma_pkg``.

Ports
-----

=========================  =====  ======  =====================================================
Port                       Dir    Width   Meaning
=========================  =====  ======  =====================================================
i_clk                      in     1       360 MHz clock
i_rst_n                    in     1       Synchronous reset, active low
i_cfg                      in     struct  ``backend_cfg_t``, fields listed below
i_valid                    in     1       Record token present
i_token                    in     struct  ``record_token_t``
o_ready                    out    1       Token accepted when high with ``i_valid``
o_awid ... o_bready        \-     \-      AXI4 write master, as in ``lrx_top``
o_alloc_index              out    16x16   Allocation index per channel
o_done_index               out    16x16   Completion index per channel
o_dma_idle                 out    1       Nothing open, parked or outstanding
o_header_error             out    1       A header write error is latched
o_header_error_channel     out    4       Channel of the latched error
o_header_error_index       out    16      Ring index of the latched error
o_header_error_sequence    out    32      Record sequence number of the latched error
o_irq_records              out    1       Coalesced record completion, one-cycle pulse
o_ring_full_drop           out    event   A frame was dropped at its OPEN
o_bus_error                out    event   An error response was received
o_record_done              out    event   A header write was answered
=========================  =====  ======  =====================================================

The fields of ``i_cfg`` used are ``dma_enable``, ``ring_base``,
``ring_log2_slots``, ``free_index``, ``irq_count``, ``irq_timeout``,
``header_error_clear`` (pulse, clears the latched header error) and
``ring_reset`` (one bit per channel, pulsed when ``RING_BASE`` or ``RING_SIZE``
of that channel is written). The events are ``chan_event_t`` with the channel
of the record.

The AXI constants are ``o_awid`` = 0, ``o_awsize`` = 4, ``o_awburst`` = 1
(INCR), ``o_awlock`` = 0, ``o_awcache`` = 0b0011, ``o_awprot`` = 0 and
``o_awqos`` = 0. ``i_bid`` is ignored.

Rings and slots
---------------

Channel ``c`` has a ring of ``2**L`` slots of 2,048 bytes, where ``L`` is
``ring_log2_slots[c]`` (0 to 8, larger values are treated as 8). Bits 10 to 0
of ``ring_base[c]`` are ignored. Ring index ``k`` is the slot at
``ring_base + (k mod 2**L) * 2048``. The DMA keeps two free-running 16-bit
indices per channel, ``alloc_index`` and ``done_index``, which reset and
``ring_reset[c]`` set to zero. The host owns ``free_index``.

A frame gets a slot at its RECORD_OPEN when ``dma_enable`` is set and
``(alloc_index - free_index) mod 2**16 < 2**L``. The slot is ring index
``alloc_index``, which then increments. Otherwise the frame is dropped: a
``ring_full_drop`` event is raised, every further token of that channel up to
and including its RECORD_CLOSE is discarded, and nothing is written.

``done_index`` increments when the header write of the channel's oldest
allocated slot is answered, with OKAY, EXOKAY, SLVERR or DECERR alike. The DMA
writes only slots with an index in ``[done_index, alloc_index)``.

Records
-------

Every allocated record gets a 32-bit record sequence number when its header is
issued. The first record of a channel after reset gets 1, each following record
of that channel gets one more, and 0 is skipped on wrap (0xFFFFFFFF is followed
by 1). Records of one channel are numbered in allocation order. A ring reset
does not restart the numbering.

The header is two beats at slot offset 0, in the layout of the interface
specification, built as follows (fields from the RECORD_OPEN header are
``frame_header_t``):

======  =====  ============================================================
Offset  Bytes  Content
======  =====  ============================================================
0       8      ``time_stamp``
8       2      ``length`` (bits 15:12 zero)
10      1      ``frame_type`` (bits 3:0), ``weights.shift`` (bits 6:4),
                 ``weights.shifted`` (bit 7)
11      1      ``frame_sequence``
12      1      channel (bits 3:0), ``weights.mask`` (bits 5:4, bit 4 is
                 antenna A), zero in bits 7:6
13      1      status
14      2      ``power`` of antenna A
16      2      ``timing``
18      2      ``frequency``
20      2      ``corrected_bytes`` of the RECORD_CLOSE
22      2      ``failed_codewords`` of the RECORD_CLOSE
24      2      payload bytes written
26      2      ``power`` of antenna B
28      4      record sequence number
======  =====  ============================================================

The status byte holds the close status in bits 1:0, bit 2 set when any data
burst of the record got an error response, bit 3 set when ``failed_codewords``
is not zero, ``errata_corrected`` of the RECORD_CLOSE in bit 4, its
``conflict`` in bit 5, ``reference`` of the RECORD_OPEN header in bit 6, and
zero in bit 7. The payload bytes written count
is the sum, over every RECORD_DATA beat the DMA accepted for the record, of
the number of strobe bits set. A record closed by a DMA disable (see below)
has close status 1 (aborted), corrected bytes 0, failed codewords 0 and
status bits 4 and 5 clear. Bit 6 comes with the header, so it is kept. The payload unit's own aborted and overrun closes
carry the fields of the codewords it drained, and the DMA copies them like
those of a complete record.

Data bursts
-----------

The payload unit delimits each codeword with ``burst_first`` and
``burst_last``. The DMA writes those beats as one INCR burst with ``o_awaddr``
= slot address + ``offset`` of the first beat and ``o_awlen`` = beats - 1. The
beats of a burst must have consecutive offsets (16 bytes apart), at most 17
beats, ending inside the slot. Each beat goes out with its own data and
strobe. The beats from a ``burst_first`` to its ``burst_last`` must arrive
without a RECORD_DATA token of another channel between them (OPEN and CLOSE
tokens of other channels may come between). We rely on this to keep at most
one burst partly buffered, which is what makes a 64-beat buffer deadlock free.

Beats wait in a 64-entry write-data buffer (a 64 x 128 RAM and a 64 x 16 strobe
array). Entries are taken from a free list as beats arrive and are linked into
a chain per burst, so bursts can leave in a different order than they came. A
burst becomes a candidate for the address channel when its last beat has been
buffered, so the write-data channel never waits on the payload unit. The
entries go back to the free list as their beats are read out.

Buffered bursts wait in two queues: the final queue (bursts with
``final_codeword`` set, 32 entries, which cannot fill because a channel has at
most two live records) and the mid queue (all others, 8 entries).

Address issue
-------------

One write address is issued per cycle at most. At most four bursts are
outstanding, counted from the issue of the address until its response. The
candidates, in priority order, are:

1. a header whose record is ready (see Parking), round-robin over the
   channels starting after the channel of the previous header,
2. the head of the final queue, if no data burst of the same record is still
   in the mid queue and, when its record is not the channel's oldest live
   record, the older record has no burst left in the mid queue (a record
   closed early by the payload unit has no final burst),
3. the head of the mid queue, if fewer than three bursts are outstanding and,
   when its record is not the channel's oldest live record, the older record
   has no burst left in the final queue.

Headers and final bursts therefore have the fourth outstanding burst to
themselves and pass mid-frame bursts of other channels. One channel's writes
are issued in record order: codeword 0, 1 and so on, then the header. The data
of the channel's next record may be issued before the previous header, because
it goes to another slot.

The write data of a burst follows its address in address order. The data of a
burst is never presented before the cycle after its address handshake.

Parking
-------

Each channel has two record banks and uses them alternately. A bank is free,
open (receiving data), closed (waiting for responses) or in header (header
issued, its data not read yet). The bank holds the slot index and address,
the count of bursts not yet answered, the close status, the corrected bytes,
the failed codewords, the errata and conflict flags, the payload byte count
and the data error bit. The
header fields of the RECORD_OPEN go into a 32 x 159 RAM at address
``channel * 2 + bank``.

At RECORD_CLOSE the open bank becomes closed and the channel moves to its
other bank. A closed bank's header is ready when its unanswered count is zero
and it is the channel's oldest live bank. When the header is issued the bank
moves to in header, and it is free again when the header's first beat is read
for the data channel.

A RECORD_OPEN that wins a slot while its channel's next bank is not free waits
(the DMA stops accepting tokens) until it is free. This only happens when a
channel closes two records while the first is still waiting for responses.

Responses
---------

``o_bready`` follows ``i_rst_n``. Responses come back in issue order (one ID),
so an in-order list of the outstanding bursts (channel, data or header, bank,
ring index and sequence number) tells what each response answers.

=====================  ===================================================================
Response               Action (visible one cycle after the response handshake)
=====================  ===================================================================
Data, OKAY or EXOKAY   The bank's unanswered count decrements.
Data, SLVERR/DECERR    As above, the bank's data error bit is set and ``bus_error`` fires.
Header, OKAY/EXOKAY    ``done_index`` increments and ``record_done`` fires.
Header, SLVERR/DECERR  As above, ``bus_error`` fires and the header error is latched.
=====================  ===================================================================

The header error (channel, ring index, sequence) is latched only while no
error is latched. ``header_error_clear`` clears it. If a clear and a new
header error come in the same cycle, the new error is latched.

DMA disable
-----------

``dma_enable`` is registered once. In the first cycle in which the registered
enable is low after being high, the DMA decides no token and aborts. A partly
buffered burst is queued as a final burst with the beats received so far,
every open bank is closed with status aborted, and its channel discards tokens
up to its RECORD_CLOSE. The aborted records' headers are written after their
outstanding responses like any other. While the DMA is disabled every
RECORD_OPEN is dropped.

For example, if ``dma_enable`` is low in cycle ``t`` for the first time, the
registered enable is low in ``t+1`` and the abort happens in ``t+1``. Tokens
decided up to ``t`` count normally, so a record whose RECORD_CLOSE was
accepted in ``t-1`` or earlier completes normally.

``o_dma_idle`` is high when every bank is free, no burst is buffered, queued or
outstanding and the data channel is empty. With the AXI slave ready and 180
cycle write responses, ``o_dma_idle`` rises at most 4,200 cycles after the
registered enable falls. The bound counts the work that can be pending at the
disable: 64 buffered beats in at most 40 queued bursts, four outstanding bursts
and 32 parked headers, issued four at a time at one response latency plus 30
cycles for each group of four. The unit test measures 1,106 to 1,273 cycles
(17 seeds) with 16 channels of maximum-length records open at the disable.

Interrupt coalescing
--------------------

A completion is a header response (``record_done``). The unit keeps the count
``n`` of completions not yet signalled and the age ``a`` of the oldest one.
In every cycle, with ``d`` = 1 when a header response is received:

* ``s = n + d``,
* ``fire`` when ``s > 0`` and either ``irq_count != 0`` and ``s >= irq_count``,
  or ``irq_timeout != 0`` and ``n > 0`` and ``a >= irq_timeout``,
* on ``fire``: ``n = 0``, ``a = 0``, and ``o_irq_records`` is high in the next
  cycle,
* otherwise ``n = s`` and ``a = a + 1`` if ``s > 0`` (saturating at
  ``2**24 - 1``), else ``a = 0``.

With ``irq_count`` = 1 every completion fires. With only the timeout set, the
pulse comes ``irq_timeout`` cycles after the first unsignalled completion.

Timing
------

Tokens are accepted at up to one per cycle. A token is registered and decided
in the next cycle. A decision waits (``o_ready`` low) while the free list is
empty for a data beat, while the mid queue is full for the last beat of a mid
burst, while a winning RECORD_OPEN finds its next bank not free, and in the
abort cycle. The room check sees ``free_index`` and ``alloc_index`` as they
were in the cycle before the decision, so a host write of ``free_index``
counts from the second decision after it. Events, indices and
``o_irq_records`` are registered outputs.

The latency from the acceptance of a record's last data token to the response
of its header, with the AXI slave always ready and every response ``R``
cycles after the last write beat of its burst, is ``2 * R + n + 12`` cycles
for one channel alone, where ``n`` is the number of beats of the final burst.
With ``R`` = 180 (500 ns) and a 17-beat final burst this is 389 cycles, which
the unit test measures exactly. If the last token is accepted in cycle ``a``,
it is decided in ``a+1``, its burst's address is loaded in ``a+2`` and
accepted in ``a+3``, the first write beat goes out in ``a+6`` and the last in
``a+n+5``, and the response comes in ``a+n+5+R``. The header is then ready and
loaded in ``a+n+7``, accepted in ``a+n+8``, its beats go out in ``a+n+11`` and
``a+n+12``, and its response comes in ``a+n+12+R``.

When all 16 channels end a record with a 17-beat burst at the same time, the
four outstanding bursts limit the rate to four writes per response latency.
The 32 writes go out in eight groups of four at about ``R + 25`` cycles each,
so the 16 final bursts and 16 headers complete within 2,200 cycles of the
first final token. The unit test measures 1,616 to 1,799 cycles (17 seeds),
and at most 1,346 cycles from any record's own last token to its header
response.

Reset
-----

Reset clears every index, bank, queue, count, the free list (all entries
free), the header error, the sequence numbers (next number 1) and the
interrupt state, and drops every AXI valid low. RAM contents are not reset and
are always written before they are read. A token in the first cycle after
reset is accepted normally.

Assertions
----------

The RTL checks, in simulation:

* AW and W payloads stay stable while valid and not ready,
* ``o_wlast`` on the last beat of each burst only, and the beat count of every
  burst equals ``o_awlen`` + 1,
* no burst crosses its 2 KB slot and none exceeds 17 beats,
* at most four bursts outstanding, and no response without one,
* every address lies in a slot of ring index in ``[done_index, alloc_index)``
  of its channel, at that slot's ring address,
* every header response answers the ring index ``done_index`` of its channel
  (records complete in ring order),
* no pop from an empty free list (write-data buffer overflow), no push to a
  full queue, counters within range,
* the token protocol: OPEN only on an idle channel, DATA and CLOSE only inside a
  record, consecutive offsets within a burst, no other channel's data inside a
  burst.

Unit test
---------

The testbench in ``dv/unit/dma`` drives the unit from a C++ harness with a
token source in the payload unit's format, an AXI4 memory slave and a host that
reads every completed slot by ``done_index`` and its sequence word, compares
every header field and payload byte with a record built from the tokens sent,
clears the sequence word and writes ``free_index``. The slave answers 180
cycles after the last beat by default, can stall AWREADY, WREADY and each
response by up to 1,440 cycles and can answer chosen bursts with SLVERR. The
interrupt pulse, the events, ``done_index`` and the latched header error are
compared with a reference in every cycle.

=====================  =========================================================
Scenario               What it covers
=====================  =========================================================
basic                  Four channels, random lengths, slave always ready, some
                       records closed early without a final codeword
ring full              A two-slot ring without frees (three exact drops), a
                       ``free_index`` write in the cycle an OPEN is decided
                       (dropped) and the OPEN after it (allocated)
errors                 SLVERR on data and header bursts, two header errors close
                       together on different channels, both slots freed
long and short         One 2,000-byte record with 15 channels of short records
                       into four-slot rings, no drop
disable                Disable with 16 records open, abort and idle bound,
                       ring reset to a new base and size, re-enable
reset                  Reset in mid-traffic, a token in the first cycle after
                       reset, sequence numbers from 1
interrupts             Coalescing by count, by timeout and both
latency                The two latency figures above
stress                 16 channels back to back, ring sizes 1 to 16, slow host,
                       AXI stalls up to 1,440 cycles
=====================  =========================================================
