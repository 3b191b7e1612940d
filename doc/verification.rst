============
Verification
============

Every test is registered with the top Makefile and runs with ``make test``
(or ``make test-<name>`` for one). A test builds in ``build/<name>``, starts
from random state (``+verilator+rand+reset+2``) with a fixed seed, runs with
assertions on, has a cycle watchdog, and ends with ``PASS`` or
``FAIL: <reason>``. Expected values come from the specification, from the
bit-true model in ``dv/model`` or from the frame generator in
``dv/pymodel``, never from the RTL's own output.

Test plan
=========

The tests are arranged from the units up. Only the hardest units (timing
unit, frame sync, RS decoder and DMA) have full testbenches of their own, and
every unit test compares against a reference written from its section of the
Design specification. The chain tests and the top-level tests compare against
the bit-true model in ``dv/model``, which was written from the specification
without reading the RTL and is itself checked against the NumPy and SciPy
float model by ``test-model``.

=========================  =================================================================
Test                       What it drives and checks
=========================  =================================================================
``ram``, ``fifo``,         The RAM wrappers at register and macro shapes (never-written
``cordic``                 entries, 1R1W collisions), the FIFO (full, empty, push and pop
                           together, reset mid-traffic) and the CORDIC against ``atan2``
                           over the whole circle
``fifo_props``,            The concurrent forms of the formal properties under random
``job_queue_props``,       traffic (see the Formal proofs document)
``dma_props``,
``dma_axi_props``
``framegen``               Frame generator: CRC, scrambler period, Gray round trip, RS
                           against reedsolo, the worked example, and the generated tables
``model``,                 Bit-true model against the float model unit by unit, clean frames
``model_life_cycle``       end to end, RS against reedsolo, burst life cycle on long bursts
``frontend``,              Each unit against its own reference: every sample, event or token
``matched_filter``,        exactly, random traffic on fixed seeds, reset mid-traffic, an
``burst_detect``,          input in the first cycle after reset, back-to-back same-channel
``timing``,                tokens and backpressure
``timing_replay``,
``detector``,
``frame_sync``,
``frame_sync_directed``,
``payload``,
``rs_decoder``, ``dma``,
``dma_issue``,
``chan_filter_ram``
``fe_*``                   Front end and matched filter against the bit-true model from ADC
                           words paced at 7 in 100 cycles: all 16 channels, adjacent channel,
                           power step, time-stamp steps, reset, spacing violations
``chain_*``                Matched filter to detector against the bit-true model at the full
                           boundary rate: offsets to 650 Hz, back-to-back bursts, reset
                           mid-burst, latency at every grid position, fades, all replays
``backend_*``              The back end at the full boundary rate: symbol error rate,
                           acquisition and noise-only windows, latency alone, loaded and with
                           all channels ending together, load with AXI stalls
``regs``, ``e2e``          ``lrx_top``: registers, and bursts from ADC words to records
                           compared with the model and with what was sent
=========================  =================================================================

Coverage, proofs and mutants
============================

``make test COVERAGE=1`` builds every test with line and branch coverage and
the cover properties, and ``make coverage-check`` requires 90 % of lines and
of branches over the RTL and every cover property hit. The macro models are
excluded because they are simulation stand-ins, not design RTL, and the RAM
wrappers' shape functions are excluded because they run only at elaboration.
The last full run measured 96.8 % of lines (3,399 of 3,511) and 95.1 % of
branches (7,227 of 7,598). Three of the eleven cover points were hit, and the
other eight are listed with their reasons in ``dv/known_cover_points.txt``. ``make formal`` runs the proofs of the
Formal proofs document. ``make mutants`` applies every row of
``dv/mutants/mutants.tsv`` to its own copy of the tree and runs the row's
test, as the Mutation table document describes.

Top-level testbench
===================

The top-level tests drive ``lrx_top`` from a C++ testbench in ``dv/top``
built with Verilator. It holds one agent per port group and a model of the
host software, and every top-level test uses the same pieces.

==================  ==========================================================
Part                What it does and checks
==================  ==========================================================
Clock and reset     Steps one cycle at a time, drives ``i_station_time`` as
                    the cycle count plus a fixed base, checks that
                    ``o_pready``, ``o_awvalid``, ``o_wvalid``, ``o_bready`` and
                    ``o_irq`` are low in every cycle with ``i_rst_n`` low,
                    and stops on a watchdog or an RTL assertion.
ADC source          Sends exactly 7 words in 100 cycles (spacing 14 or 15),
                    never stalls and keeps running through a reset. Words come
                    from a file or a generator. On request it adds a word 1
                    to 13 cycles after a paced one to break the spacing rule.
APB requester       APB4 setup and access phases, transfers back to back or
                    with idle cycles, junk on every signal that the protocol
                    leaves free, ``i_pprot`` random. Fails any transfer with a
                    wait state and returns ``o_pslverr``. It can hold a
                    transfer through a reset to check that none completes.
AXI memory          Write-only slave over a sparse memory whose unwritten
                    bytes read as a fixed pseudo-random pattern. Responses
                    come in order 180 cycles (500 ns) after the last data
                    beat, with random stalls of ``i_awready``, ``i_wready``
                    and ``i_bvalid`` of up to 1,440 cycles (4 us), and SLVERR
                    on chosen bursts, whose data it then drops. It is reset
                    with the block and never answers a burst from before a
                    reset.
AXI checks          Constant AW attributes, at most 17 beats, no burst across
                    a 2 KB slot, at most four bursts outstanding, no write
                    data before the cycle after its address, ``o_wlast`` on
                    the last beat only, no strobe below an unaligned start
                    address, AW and W payloads stable while valid and not
                    ready, ``o_bready`` high out of reset.
Host model          Programs the rings, clears the record sequence word of
                    every slot before it enables the DMA (also after a
                    reset), polls ``RING_DONE`` and ``RING_ALLOC``, takes a
                    slot as a record only when its sequence word is the next
                    number expected, clears the word and writes
                    ``RING_FREE``. It checks every stored beat against slot
                    ownership: inside a ring, never in a slot the host owns
                    and never in a slot whose record is already complete.
==================  ==========================================================

Register test
=============

``test-regs`` needs only ``lrx_top`` to elaborate. Register addresses and
field masks come from ``sw/lrx_regs.h``, reset values and access types from
the register description. The test keeps its own copy of every register and
compares every register after each group of writes, so a write that lands in
the wrong register is also found.

==============================  ==============================================
Check                           How
==============================  ==============================================
Reset values                    Every register and every channel copy, after
                                power-on from random state and after each
                                reset below.
Read and write fields           Every read-write register and copy, written
                                with all 16 byte-strobe patterns and random
                                data, then read back.
Read-only registers             Written with random data, no ``o_pslverr``,
                                value unchanged.
Unmapped addresses              Every word address outside the map, read and
                                written, ``o_pslverr`` each time, nothing
                                changed.
Refused writes                  Misaligned ``RING_BASE`` (each of bits 10 to
                                0), ``RING_SIZE`` 9 to 15, ``RING_BASE`` and
                                ``RING_SIZE`` while ``DMA_CTRL.ENABLE`` is set,
                                ``RING_FREE`` passing ``RING_DONE``: error and
                                no effect, also no index reset. The accepted
                                values around each limit are written too.
Ring index reset                A ``RING_BASE`` or ``RING_SIZE`` write clears
                                ``RING_FREE``.
No wait states                  Every transfer of the test.
Reset during a transfer         Reset in the setup cycle of a write, in the
                                access cycle of a write and of a read, with
                                the transfer held through the reset. No
                                transfer completes, ``o_pready`` stays low and
                                every register returns to its reset value.
First cycle after reset         An APB setup cycle and an ADC word in the
                                first cycle after every reset.
Read to clear                   A tone switched on in an enabled, warmed-up
                                channel gives ``CNT_BURSTS`` 1, the next read
                                0, and every counter of the other channels 0.
Interrupts and W1C              An early ADC word sets only
                                ``INPUT_OVERRUN``. ``o_irq`` follows the
                                enable mask. A write of one clears the bit,
                                but not with its byte strobe off nor with a
                                zero. A clear in the cycle in which a new
                                event is recorded leaves the bit set, one
                                cycle earlier or later behaves as usual.
==============================  ==============================================

End-to-end test
===============

``test-e2e`` sends bursts built by the frame generator through the whole
block and compares the records in host memory with what was sent and with
the records of the bit-true model, which is fed with every ADC word the
block accepts and configured at the same word boundaries. The input
is described in ``dv/tests/cases/e2e_basic.txt``, written by
``dv/top/make_cases.py``. The ADC words are rebuilt from the case's fixed
seed on every run and must match the SHA-256 recorded in the description.

The case has four channels on different raster frequencies (-10.3 MHz,
-925 kHz, 3.75 MHz and 9.725 MHz), with noise at Es/N0 of 24 to 28 dB, a
random timing phase, a random carrier phase and frequency offsets of up to
499 Hz. Every burst starts after the burst detector's warm-up. Ten bursts of 1 to 30
bytes overlap in time. One carries four byte errors in its codeword, which
the Reed-Solomon code cannot correct. In the middle of the traffic, with a
frame locked and still being received, the block is reset, and an APB read
and an ADC word come in the first cycle after the reset. The software then
clears the sequence words, programs the same rings again and receives four
more bursts, one of them with SLVERR on its payload write and one with SLVERR
on its header write.

==============================  ==============================================
Check                           Expected value from
==============================  ==============================================
Every header byte and the       The bit-true model's record (the data error
payload                         bit and the header error slot excepted, since
                                the model has no memory errors)
Counters, summed over every     The model's counters, and from the frames:
read                            locks, records, failed codewords and bus
                                errors, no ring full, overrun or abort, at
                                least one burst start per frame, all zero
                                after the reset
Header fields, channel,         The sent frame
payload bytes, reserved zero
Payload                         The sent payload, or for the failed codeword
                                the received bytes uncorrected, and never the
                                sent data
Status and failed codewords     Complete, bit 3 and bit 0 of the failed
                                codewords for the corrupted frame, bit 2 for
                                the payload write error
Frequency                       The sent offset, within 150 Hz (a gross check
                                against a wrong sign or branch)
Time stamp                      The period whose matched-filter output is
                                centred on the last sync symbol, from the
                                front-end delay, one period either side
Record sequence and order       Numbers from 1 per channel after each reset,
                                records in ring order
Header write error              The slot is answered in ``RING_DONE`` without
                                the sequence number, ``HDR_ERR`` and
                                ``HDR_ERR_SEQ`` hold its channel, index and
                                number, ``IRQ_STATUS.HEADER_ERROR`` is raised
End state                       ``DMA_STATUS.IDLE`` set and ``RING_ALLOC``
                                equal to ``RING_DONE`` on every ring
==============================  ==============================================

Design review cases
===================

The Design review document names, for every review case, the test that covers
it. At the top level ``test-e2e`` covers case 4 in part (one payload and one
header error response on different channels) and case 11 (a reset with
records in four rings, then new records into the same rings, numbered from 1).
