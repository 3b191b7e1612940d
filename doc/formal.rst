=============
Formal proofs
=============

Simulation rarely finds a job that leaves out of order, a burst that goes to a
slot the host already owns, or an index that slips by one after a wrap. We
prove these properties with SymbiYosys on Yosys, which reads the RTL with its
built-in SystemVerilog frontend. Each proof has a harness in ``formal/`` that
instantiates the unit, drives every input from free variables, keeps a small
reference (counters, a few watched items, the AXI transactions in flight) and
checks the unit against it with immediate assertions. The harness lets an input
through only when the surrounding units could legally produce it, so the proof
and the simulation see the same environment without a separate set of
assumptions.

The same properties are also written as concurrent assertions in the ``else``
branch of each harness. A random testbench per harness runs them in Verilator
as a unit test and in the four-state simulator under ``make formal-sva``, so a
property that holds in the proof can also be watched in a long simulation, and
an assertion that never triggers in simulation is at least known to be
reachable.

``make formal`` runs every ``formal/*.sby`` into ``build/formal/<name>``. A
proof is full (k-induction, valid for every reachable state) or bounded (every
trace of the stated number of cycles from reset). A bounded proof says nothing
about later cycles, and a proof that ends undecided counts as a failure.

Results
=======

Every job uses the ``smtbmc`` engine, with the solver given in the table,
except ``lrx_canceller_paths``, which uses ABC's PDR. A proof and its cover
job read one prepared model. The Yosys script of each
shared model (reading the sources, the cut points, ``prep``, flattening and
splitting) is ``formal/models/<model>.ys``. ``make`` runs it once into
``build/formal/models/<model>.il`` before the first job that needs it, and the
``.sby`` files of both jobs read that file. Their ``[files]`` section names it
as ``$LRX_FORMAL_MODELS/<model>.il``, which ``make formal-<job>`` sets, so a
job started by hand needs that variable as well. The proofs ``lrx_dma``,
``lrx_dma_rings`` and ``lrx_dma_ring_reset`` read the models of their cover
jobs, which are built with ``ALL_COVERS=0``. A bounded proof does not look at
cover statements, so this changes nothing that it checks.

The time is the processor time (user and system, Yosys and the solver
together) of ``make formal-<job>`` with its model already built. On the shared
eight-core machine it moves with the load: the settings before this change
took 1,685 s in all under a load average of about 20, at most three jobs at a
time, and 1,121 s in a run of their own, two at a time, under a load average
of 10 to 13. We therefore ran every job twice at the same time on two cores,
once as it was before the models were shared (Before) and once as it is now
(After), one job after another and under a load average of about 16. The two
ring reset jobs were measured again in the same way, under a lower load, after
their model had been mapped to gates (see below), and the table gives that
run. Together the jobs took 833 s before and 748 s after. The eight models
took 40 s more by the count in their Yosys logs, so ``make formal`` now costs
about 789 processor seconds. A whole ``make -j2 formal`` from an empty
``build/formal``, run afterwards beside another ``make ci`` under a load
average of 16 to 18, passed in 847 processor seconds (1,113 s of wall-clock
time). The longest job, ``lrx_payload``, took 117 s.
Note that ``lrx_payload``, ``lrx_timing_weights``, the detector, frame sync
and FIFO jobs run as before, so their two columns show how far two runs of the
same job differ. We had no idle machine, so the wall-clock time of a job on an
idle core was not measured. It should be close to the processor time, because
a bounded or cover job runs one solver at a time. The ``formal:<job>`` lines
of the durations table, which set the start order of ``make formal``, hold the
After figures.

==============================  ============================  =======  ========  =====  =======  ======  ======
Job                             Unit and size                 Kind     Solver    Depth  Result   Before  After
==============================  ============================  =======  ========  =====  =======  ======  ======
``lrx_fifo``                    ``lrx_fifo``, 4 bits x 3      full     Yices     12     pass     2 s     2 s
``lrx_job_queue``               ``lrx_job_queue``, full       full     Bitwuzla  2      pass     82 s    82 s
``lrx_job_queue_cover``         same                          cover    Bitwuzla  18     reached  4 s     4 s
``lrx_dma_axi``                 DMA issue, write, response    full     Bitwuzla  2      pass     3 s     2 s
``lrx_dma_axi_cover``           same                          cover    Bitwuzla  23     reached  7 s     7 s
``lrx_dma``                     ``lrx_dma``, channels 0, 1,   bounded  Bitwuzla  14     pass     46 s    39 s
                                one-beat records
``lrx_dma_pair_cover``          same                          cover    Bitwuzla  10     reached  9 s     3 s
``lrx_dma_reuse``               ``lrx_dma``, channel 0,       bounded  Bitwuzla  28     pass     81 s    78 s
                                one-beat records
``lrx_dma_cover``               same as ``lrx_dma_reuse``     cover    Bitwuzla  20     reached  16 s    11 s
``lrx_dma_rings``               ``lrx_dma``, channel 0,       bounded  Bitwuzla  20     pass     107 s   105 s
                                one-beat records
``lrx_dma_rings_cover``         same                          cover    Bitwuzla  10     reached  9 s     3 s
``lrx_dma_ring_reset``          ``lrx_dma``, channel 0,       bounded  Bitwuzla  18     pass     108 s   83 s
                                one-beat records
``lrx_dma_ring_reset_cover``    same                          cover    Bitwuzla  10     reached  9 s     6 s
``lrx_payload``                 ``lrx_payload``, channels     bounded  Bitwuzla  18     pass     109 s   117 s
                                0, 1, 1- or 2-byte frames
``lrx_payload_record``          same, fixed opening           bounded  Bitwuzla  36     pass     81 s    84 s
``lrx_payload_cover``           same as                       cover    Bitwuzla  36     reached  18 s    13 s
                                ``lrx_payload_record``
``lrx_detector_diversity``      ``lrx_detector``, three       full     Bitwuzla  2      pass     5 s     5 s
                                copies, 16 channels
``lrx_timing_weights``          ``lrx_timing``, 16            full     Bitwuzla  2      pass     24 s    24 s
                                channels, estimator and
                                sample buffer free
``lrx_detector_stall``          ``lrx_detector``, 16          full     Bitwuzla  2      pass     1 s     1 s
                                channels
``lrx_frame_sync_hold``         ``lrx_frame_sync``, header    full     Bitwuzla  3      pass     8 s     8 s
                                decision cut
``lrx_frame_sync_hold_paced``   same, paced payload side      full     Bitwuzla  3      pass     7 s     8 s
``lrx_rs_selection``            ``lrx_rs_decoder``, lane      full     Bitwuzla  2      pass     72 s    58 s
                                results and Berlekamp-Massey
                                updates free
``lrx_rs_selection_cover``      same                          cover    Yices     27     reached  24 s    6 s
``lrx_canceller_paths``         ``lrx_canceller``, one        full     ABC PDR   n/a    pass     n/a     5 s
                                watched word per RAM,
                                leakage cut
``lrx_canceller_output``        same                          bounded  Bitwuzla  48     pass     n/a     139 s
``lrx_canceller_tap_read``      same                          bounded  Bitwuzla  44     pass     n/a     246 s
``lrx_canceller_tap_write``     same                          bounded  Bitwuzla  48     pass     n/a     122 s
``lrx_canceller_cover``         same                          cover    Bitwuzla  50     reached  n/a     82 s
==============================  ============================  =======  ========  =====  =======  ======  ======

==========================  ======================================================  =========
Model                       Read by                                                 Processor
==========================  ======================================================  =========
``lrx_dma_ring_reset``      ``lrx_dma_ring_reset``, ``lrx_dma_ring_reset_cover``    10 s
``lrx_dma_pair``            ``lrx_dma``, ``lrx_dma_pair_cover``                     7 s
``lrx_dma_rings``           ``lrx_dma_rings``, ``lrx_dma_rings_cover``              6 s
``lrx_dma_reuse``           ``lrx_dma_reuse``, ``lrx_dma_cover``                    6 s
``lrx_payload_record``      ``lrx_payload_record``, ``lrx_payload_cover``           6 s
``lrx_rs_selection``        ``lrx_rs_selection``, ``lrx_rs_selection_cover``        4 s
``lrx_job_queue``           ``lrx_job_queue``, ``lrx_job_queue_cover``              1 s
``lrx_dma_axi``             ``lrx_dma_axi``, ``lrx_dma_axi_cover``                  1 s
``lrx_canceller``           the five ``lrx_canceller_*`` jobs                       5 s
==========================  ======================================================  =========

Preparing a DMA or payload model takes about 6 s of processor time, and before
the change every job prepared its own. A DMA cover job reaches its points
within a few seconds, so the four of them took 9 to 16 s each in the run above
and now take 3 to 11 s. Flattening the RS selection model and splitting its
registers made its induction shorter by a fifth and its cover job much shorter
(see below). The bounded jobs of ``lrx_dma`` and ``lrx_payload`` are now about
seven tenths of the total. They spend most of their time in their last few
steps: ``lrx_dma_reuse`` is about a third of its way when it starts step 20 of
28, and ``lrx_dma_ring_reset`` spends about half of its time on its last step.
Of the settings we tried, only mapping the logic of the model to gates
(``techmap`` and ``abc`` after the split) made one of them faster,
``lrx_dma_ring_reset``, by 15 to 21 % in three runs beside the job as it was.
Its cover job then takes 6 s instead of 3 s. The same mapping made
``lrx_dma_reuse`` and ``lrx_payload`` much slower, so only that model is
mapped. We ran the mapped model with the host of the first ring lock
(``HOST_SETTLE=1``), and the search still fails at the same cycle as in
section Ring writes after a disable.

Other solvers and settings
--------------------------

We tried other engines and options on the longest jobs, with the same
properties and depths. Each trial ran beside other jobs
under a similar load, and we stopped it once it was clearly behind.

========================  ==========================  ==============================================
Job                       Trial                       Result
========================  ==========================  ==============================================
``lrx_job_queue``         Boolector, Yices            Induction had used 182 s and 186 s of
                                                      processor time, unfinished, against 185 s for
                                                      the whole Bitwuzla job
``lrx_job_queue``         ABC PDR                     More than a hundred properties timed out in
                                                      frame 3 within the first 50 s, stopped there
``lrx_job_queue``         FIFO memories kept as       Induction had used 244 s, unfinished
                          arrays (no ``memory_map``)
``lrx_job_queue``         ``--nounroll``              Passed in 156 s, against 185 s and 173 s in
                                                      two runs of the job as it is
``lrx_dma``               Yices                       Step 12 after 4.4 minutes, against 1.2 for
                                                      Bitwuzla
``lrx_dma_ring_reset``    ABC BMC3                    Frame 13 after 170 s by its own clock, where
                                                      Bitwuzla needs about 20 s
``lrx_dma_ring_reset``    Boolector                   Step 11 after 1.5 minutes, against 0.65
``lrx_dma_ring_reset``    ``--nopresat``              Passed in 243 s, against 262 s and 227 s in
                                                      two runs of the job as it is
``lrx_dma_ring_reset``    ``wreduce`` and ``opt       Passed in 215 s and 223 s, the second beside
                          -full`` before              a 227 s run of the job as it is
                          ``splitcells``
``lrx_dma_reuse``         ABC BMC3                    Frame 19 after 272 s by its own clock
``lrx_payload``           Boolector, Yices            Step 10 after 2.6 minutes (Boolector) and step
                                                      12 after 4.2 (Yices), against 1.2 and 2.0 for
                                                      Bitwuzla
========================  ==========================  ==============================================

Two runs of the same job differed by up to 15 %, so none of the three
options that passed is a clear gain, and ``--nopresat`` would also drop the
check that the assumptions can be met at every step. We kept the settings
as they were.

The scripts flatten the DMA and payload designs and split their registers by
use, so the wide data that no property reads (the header RAM, the buffered
and W data, the syndromes and the payload bytes) drops out before the solver
sees it. The designs have one clock and a synchronous reset, so the
multiclock and asynchronous-reset options do not apply, and we did not time
them.

In the round that shared the models we tried the settings below, one job at
a time beside another of our jobs, under a load average of 10 to 17. The
Bitwuzla options were timed on ``lrx_dma_ring_reset`` cut to depth 16, which
took 51 s of processor time as it was. Each run to the end passed.

==========================  ==============================  ==========================================
Job                         Trial                           Result
==========================  ==============================  ==========================================
``lrx_dma_ring_reset``,     Bitwuzla without skeleton       52 s
depth 16                    preprocessing
same                        Bitwuzla without preprocessing  61 s
same                        Bitwuzla without abstraction    50 s
same                        Bitwuzla rewrite level 1        52 s
same                        CryptoMiniSat as Bitwuzla's     Not compiled into this Bitwuzla (nor is
                            SAT solver                      Kissat)
same                        ``--nounroll``                  60 s
same                        ``--stbv``                      71 s
``lrx_dma_ring_reset``      ``btor btormc``                 Bound 11 after about 60 s, where
                                                            ``smtbmc`` needs 11 s, because it checks
                                                            every property on its own at every bound;
                                                            stopped
``lrx_dma_reuse``           ABC PDR, as a full proof        Frame 25 after 92 s with 27 properties
                                                            timed out, stopped
``lrx_rs_selection``        ABC PDR                         Frame 20 after 19 s with 40 properties
                                                            timed out, stopped
``lrx_timing_weights``      ABC PDR                         Frame 34 after 20 s with 8 properties
                                                            timed out, stopped
``lrx_job_queue``           Flattened, ``opt -full``,       95 s and 89 s, against 114 s as it was,
                            registers split                 but 101 s against 100 s when run beside
                                                            the job as it was; not kept
``lrx_job_queue``           ``--nounroll``                  99 s
``lrx_rs_selection``        Flattened, ``opt -full``,       54 s and 51 s, against 73 s as it was;
                            registers split                 kept
``lrx_rs_selection_cover``  The same model                  11 s, against 28 s as it was; kept
``lrx_timing_weights``      Flattened, ``opt -full``,       22 s and 26 s, against 26 s as it was
                            registers split
``lrx_timing_weights``      ``memory -nomap``               38 s
``lrx_dma_ring_reset``      Logic mapped to gates           121 s, 124 s and 108 s as it was, against
                            (``techmap``, ``abc``)          100 s, 98 s and 92 s (model included)
                                                            beside them; kept
``lrx_dma_rings``           The same                        95 s, against 96 s as it was
``lrx_dma_reuse``           The same                        120 s, against 77 s as it was
``lrx_payload``             The same                        288 s, against 95 s as it was
``lrx_payload_record``      The same                        Stopped unfinished to make room for the
                                                            runs above
==========================  ==============================  ==========================================

The times of whole jobs in this table include Yosys. We did not take
``--nopresat`` again, for the reason given above, and did not lower a
depth.


Job queue
=========

The harness drives ``lrx_job_queue`` at its full size (16 channels, 16 jobs,
the full ``rs_job_t``). It lets a push through only when the queue is not full,
the channel has fewer than two jobs queued (a channel has two codeword halves)
and the channel has no final job queued (the next frame of a channel starts
only after its record has been closed, which is after the final codeword has
been decoded). These are the rules of the payload unit, see the payload unit
section Halves and jobs.

Any two pushed jobs can be watched. The queue looks only at the channel and the
final flag, so the harness marks a watched job in the two low bits of
``syndrome[0]`` (1 for the first, 2 for the second, 0 for every other job) and
follows it by that mark. Every other bit of every job is free. Because the
watched jobs are chosen freely, a property of the watched pair holds for every
pair of jobs.

============================  ========================================================
Property                      Check
============================  ========================================================
Capacity                      ``o_full`` exactly when 16 jobs are queued
Offer                         ``o_valid`` exactly when a job is queued
Held offer                    After ``o_valid`` without ``i_ready``, the same job is
                              offered again
Nothing lost or duplicated    A watched job leaves once, unchanged, and only as the
                              oldest queued job of its kind (final or mid-frame)
Head of its kind              When a watched job is the oldest of its kind, any job
                              of that kind on offer is that job
Channel order                 A watched job never leaves while an older job of its
                              channel is queued
Priority                      On a new offer, the oldest final job is taken if its
                              channel has no mid-frame job queued, and otherwise the
                              oldest mid-frame job is taken
============================  ========================================================

The induction holds with depth 2 once the harness states where everything sits
in the two internal FIFOs: the reference counts equal the FIFO counts, each
watched job is stored at its place in its FIFO, the per-channel mid-frame
counter of the queue equals the number of mid-frame entries of that channel,
and no unwatched entry carries a mark. The cover job shows a full queue, a held
offer taken, a final job passing an older mid-frame job of another channel and
a final job waiting behind a mid-frame job of its own channel.

The proof leaves out how long a mid-frame job can wait. Final jobs of other
channels pass it, and that is bounded only by the rate at which frames end,
which the queue does not see.

DMA address, data and response path
====================================

This proof takes ``lrx_dma_issue``, ``lrx_dma_write`` and ``lrx_dma_response``
together, without the token decisions and the record banks. Their inputs are
free: bursts of 1 to 17 beats that end inside the slot, pushed into either
queue when it is not full, header-ready flags, head banks, slot addresses and
indices, and the contents of the write-data buffer and the header fields. The
AXI slave is free too, except that it answers a burst only after its address and
its last beat have both been taken in an earlier cycle.

==========================  ==========================================================
Property                    Check
==========================  ==========================================================
Outstanding bursts          Bursts issued and not answered, the one on AW included,
                            never exceed 4
Burst shape                 ``o_awlen`` at most 16, ``o_awsize`` 4, INCR, 16-byte
                            aligned, and the burst ends inside its 2 KB slot
Data after address          ``o_wvalid`` only for a burst whose address was taken
                            in an earlier cycle
WLAST                       ``o_wlast`` exactly on beat ``o_awlen`` + 1 of each burst
Stable payloads             AW and W payloads hold while valid and not ready
BREADY                      High whenever the block is out of reset
==========================  ==========================================================

The induction needs the harness to tie its transaction list to the RTL: the
response list and the write queue hold the same jobs at the same places as the
list, the issue stage's outstanding count is the list length plus the pending
address, every queued burst has a legal shape, and each beat between the write
queue and W (in the read stage or the two-entry output queue) carries WLAST
exactly where its burst ends. The cover job reaches four bursts outstanding, a
17-beat burst and a stalled last beat.

The proof does not check the order of bursts between the queues or the
contents of the beats.

DMA ring ownership
==================

This proof runs the whole ``lrx_dma`` from reset. It is bounded, because the
unit holds about 1,700 bits of control state even with one channel in use, and
a bounded search grows quickly with depth.

The environment is legal but otherwise free:

* The token source follows the payload unit's record format: RECORD_OPEN only
  on a channel with no record, data beats only inside a record, bursts from
  ``burst_first`` to ``burst_last`` with consecutive offsets, at most 17 beats,
  inside the slot and with no data of another channel inside, at most nine
  bursts per record, nothing but RECORD_CLOSE after the final burst, and no
  RECORD_CLOSE inside a burst. The harness parameter ``RECORD_BEATS`` caps the
  data beats of a record, and every job below sets it to 1.
* The host toggles ``dma_enable`` freely, advances ``free_index`` by any amount
  up to ``done_index``, and writes a ring (``ring_reset`` with a new base and
  size) only after the enable has been low for the three cycles before and the
  DMA was idle in the cycle before.
* The AXI slave stalls AW and W freely and answers a burst in any cycle after
  its address and last beat, with any response code.
* Every channel's ring lies in its own 512 KB region (address bits 22:19 are
  the channel, bits 18:11 the slot position), starting at a multiple of its own
  size, so each write address names one channel and one ring position.

The write-data buffer is replaced by ``formal/lrx_dma_buffer_free.sv``. It
holds no beats and no free list. Its free entry, read word, strobes and link
are cut points, free in every cycle, and it offers a free entry in any cycle in
which fewer than 64 beats are held, which is all that the real buffer
guarantees. It also asserts that the DMA writes only into an offered entry and
reads only when it holds a beat. The properties below therefore hold for every
entry order and every buffer content. The scripts run ``cutpoint a:anyseq``
straight after reading the design, because the frontend would otherwise drive
the free wires with x and the optimizer would fold them to constants, as it did
with an earlier stand-in that left its outputs undriven. They then flatten the
design and split its registers, so the header RAM, the buffered data and the W
data, which no property reads, drop out. The jobs write their traces from the
solver, because replaying a witness in the Yosys simulator fails on the split
design.

=========================  ===========================================================
Property                   Check
=========================  ===========================================================
Room                       ``(alloc_index - free_index) mod 2**16`` never exceeds
                           the ring size, for every channel
Done behind alloc          ``done_index`` lies between ``free_index`` and
                           ``alloc_index``, for every channel
Owned at issue             Every address on AW lies in its channel's ring, at the
                           position of a slot with index in
                           ``[done_index, alloc_index)``
Owned until answered       The same holds for every burst from its address
                           handshake to its response
AXI rules                  The checks of the previous section, on the whole unit
                           (W payload stability is checked on WLAST only)
Buffer use                 A beat is written only into an offered entry and read
                           only while the buffer holds one
=========================  ===========================================================

``make formal`` runs four bounded configurations. The size is the smallest at
which two channels' records, their data beats and a header write can meet: two
channels, rings of one and two slots and records of one data beat. The depths
were chosen so that each job takes a few minutes of processor time (82 to 262
s when they were set, see Results for the latest figures). A depth of 15 for
``lrx_dma`` took about three times as long as 14.

We kept every depth when we last measured the jobs. Every cover point of the
reuse configuration is reached by cycle 18 (``lrx_dma_cover``, depth 20), so
``lrx_dma_reuse`` at depth 20 would still reach them all, and it took
69 s against 186 s at depth 28. We kept 28, which also checks every
trace that goes on for ten cycles past the last cover, because the whole of
``make formal`` fits its budget without the saving.

=======================  ==============================  ======  =========================================
Job                      Configuration                   Depth   What the depth covers
=======================  ==============================  ======  =========================================
``lrx_dma``              Tokens on channels 0 and 1,     14      A data beat buffered and written on W
                         rings of 1 and 2 slots, slave           (cycle 8), a record completed (cycle
                         free                                    12), and every interleaving of the two
                                                                 channels' tokens up to cycle 14
``lrx_dma_reuse``        Tokens on channel 0, one-slot   28      A record completed, its slot freed by
                         ring, slave always ready and            the host and written again by the next
                         answering at once                       record (cycle 17)
``lrx_dma_rings``        As ``lrx_dma_reuse``, with      20      The same for every ring base and size,
                         free ring bases and sizes               and ring writes with new settings
                                                                 between records
``lrx_dma_ring_reset``   Tokens on channel 0, free       18      See Ring writes after a disable
                         rings, slave free, host as
                         the register block
=======================  ==============================  ======  =========================================

Each configuration has a cover job. ``lrx_dma_pair_cover``,
``lrx_dma_rings_cover`` and ``lrx_dma_ring_reset_cover`` run three of them to
depth 10 and reach a beat written into the stand-in at cycle 3 and a data beat
on W at cycle 8, each in 3 to 6 s of processor time once its model is
built. ``lrx_dma_cover`` runs the reuse configuration and reaches these cover
points:

==============================================================  =====
Cover point                                                     Cycle
==============================================================  =====
Frame dropped for a full ring                                   3
Beat written into the buffer stand-in                           3
Data beat written on W                                          8
Record completed                                                12
Ring written again after it was used                            14
Slot written on the second pass around its ring                 17
Record completed after a data beat was written                  18
==============================================================  =====

The cover jobs write no VCD (``vcd off``), only the witness and a Verilog
testbench of each trace, because printing every signal of the deeper traces
cost the solver more than ten minutes. The other 14 or 15 channels stay at
their reset state in every job.

The reduced size leaves out records of more than one data beat, so multi-beat
bursts, bursts linked through the buffer and records of several codewords are
not in the proofs, and neither is a full buffer, which needs 64 held beats.
Free ring settings with two channels are left out as before. The simulation
twin covers all of these with the real buffer. It drives all 16 channels with
random bases and sizes and records of up to nine bursts of up to 17 beats.
Before the stand-in had free outputs, no job buffered a data beat. A cut-point
stand-in without the record cap was tried first, and it had not finished
``lrx_dma`` at depth 20 after 87 minutes, ``lrx_dma_reuse`` at depth 26 after
65 minutes or ``lrx_dma_rings`` at depth 22 after 13 minutes.

An unbounded proof was tried with the ABC PDR engine on the two-channel model
and had not finished after five minutes, so it is not part of ``make
formal``. A k-induction with hand-written invariants (bank order, unanswered
burst counts, the chain of header indices) was started and not finished.

Ring writes after a disable
---------------------------

A ring write resets the channel's indices, so it is safe only when no record
of the channel can still be written. The DMA decides a RECORD_OPEN on its
registered enable and reports idle one cycle after the decision, so a record
opened in the last enabled cycle is not yet visible in ``o_dma_idle`` in the
two cycles after the enable falls. The jobs above use a host that keeps the
enable low for the three cycles before a ring write.

``lrx_dma_ring_reset`` checks the DMA against the ring lock of the register
block. The first version of that lock took a ring write when, in the cycle
before, ``DMA_CTRL.ENABLE`` was low and ``DMA_STATUS.IDLE`` was high, which two
back-to-back APB writes (``DMA_CTRL``, then ``RING_BASE``) can produce. With that
host the job failed at cycle 6.

=========  ===============================================================================
Cycle      Event
=========  ===============================================================================
1          ``dma_enable`` high, a RECORD_OPEN for channel 0 is taken
2          The OPEN is decided with the registered enable high, so slot 0 is allocated
3          ``dma_enable`` low, ``o_dma_idle`` still high because it is registered from
           the bank states of cycle 2
4          Ring write of channel 0 taken (enable low and idle high in cycle 3), and the
           new record is closed
5          ``alloc_index`` and ``done_index`` of channel 0 are 0, the record's header is
           issued
6          The header address (slot 0 of channel 0) is on AW while channel 0 owns no slot
=========  ===============================================================================

Once answered, that header would have moved ``done_index`` to 1 with
``alloc_index`` at 0. The register block now keeps the rings locked and
``DMA_STATUS.IDLE`` clear until the enable has been low for four cycles, so a
ring write reaches the DMA at least five cycles after the enable falls
(see the interface specification, section APB completer). The
job models that lock with free ring bases and sizes, channel 0 and a free
slave, and passes to depth 18.

Payload record stream
=====================

These proofs run the payload unit (``lrx_payload`` with its drain, job queue
and open queue) and check the record stream the DMA sees. The package fixes the
unit at 16 channels, so the harness keeps the frame tokens to channels 0 and 1
and every frame to 1 or 2 payload bytes, which is one codeword of 7 or 8 bytes.
The codeword buffer is replaced by ``formal/lrx_payload_ram_free.sv``, whose
read word is driven from a wire marked ``anyseq``, and the script runs
``cutpoint a:anyseq`` straight after ``read_slang``, so the word is free in
every cycle. The frontend does not accept ``$anyseq`` and drives an undriven
output with x, which the optimizer can fold to a constant, as it did in the
first stand-in. The properties look only at record order and the header
length, and they hold for any bytes the buffer returns. The script flattens
the design and splits its registers by use, so the syndromes, the scrambler,
the data path and the header fields other than the length drop out. About
2,200 of the 8,300 register bits remain.

The environment is legal but otherwise free:

* The frame source sends FRAME_OPEN only outside a frame, FRAME_BITS of 1 to 3
  bits only inside one and FRAME_ABORT at any time. A FRAME_BITS token with
  ``last`` ends the frame wherever it falls, before or after the frame's last
  byte. A token that is not taken is offered again unchanged.
* The decoder holds up to two jobs. It takes a job in any cycle it has room
  and gives the oldest back in any later cycle, with any ``failed``,
  ``count``, positions and values. A result on offer stays until it is taken.
* The DMA takes record tokens in any cycle.

The harness follows each channel's record on the output (open or closed, the
number of codewords its RECORD_OPEN announces, the next codeword due) and
counts each channel's jobs from the push into the job queue to the result taken
by the drain.

====================  ===========================================================
Property              Check
====================  ===========================================================
Open order            RECORD_OPEN only on a channel with no open record
Inside a record       Data and RECORD_CLOSE only on a channel with an open record
Codeword order        A burst starts only outside a burst, at the first-beat
                      offset of the record's next codeword, and only for a
                      codeword the frame has
Burst beats           Every further beat continues the burst of the same channel
                      at the next 16-byte offset
Final flag            ``final_codeword`` exactly on the beats of the frame's last
                      codeword
Jobs returned         When a RECORD_CLOSE is first offered, no job of its channel
                      is in the job queue, the decoder or the drain, and no burst
                      of the channel is unfinished
Nothing lost          A RECORD_CLOSE with STATUS_OK comes after every codeword of
                      the frame
Jobs per channel      At most two jobs of a channel between push and result
Results               Every result taken answers a job that was pushed and not
                      yet answered
Open length           Every RECORD_OPEN carries a length the source can send
====================  ===========================================================

Together these say that each channel sees RECORD_OPEN, then its codewords in
order and each exactly once, then one RECORD_CLOSE, whatever the decoder and
the DMA stall. Note that jobs are counted when the RECORD_CLOSE is first
offered, not when the DMA takes it. The channel is free for its next frame as
soon as the close is in the output register, so under a long DMA stall the
next frame can push a job before the close is taken. The simulation twin hit
that case when the harness still counted at the handshake.

A record with data needs 19 FRAME_BITS tokens for the 56 bits of its codeword
and closes with STATUS_OK at cycle 31 at the earliest, which a search from
reset does not reach in minutes. Two of the jobs therefore start from a fixed
opening: the first 19 tokens are a FRAME_OPEN of a one-byte frame on channel 0
and 18 FRAME_BITS tokens of three bits (54 of the 56 bits). The decoder and
the DMA stay free during the opening, and every input is free after it.

=======================  ====================  =====  ==================================
Job                      Start                 Depth  What the depth covers
=======================  ====================  =====  ==================================
``lrx_payload``          reset, then channels  18     Opens, early closes and refused
                         0 and 1 free                 frames of both channels
                                                      interleaved
``lrx_payload_record``   fixed opening, then   36     The end of the channel 0 record
                         channels 0 and 1             under any stalls, with a last
                         free                         token or an abort anywhere,
                                                      channel 1 opening in between and
                                                      the next frame of channel 0
``lrx_payload_cover``    as the record job     36     The cover points below
=======================  ====================  =====  ==================================

==========================================================  =====
Cover point                                                 Cycle
==========================================================  =====
RECORD_CLOSE with STATUS_ABORTED                            24
FRAME_OPEN refused because the channel's record is open     24
Data beat while both channels have a record open            30
RECORD_CLOSE with STATUS_OK after the record's codeword     31
Data beat taken after the DMA held it                       31
==========================================================  =====

At this size every frame has one codeword, so the codeword order, final flag
and nothing-lost checks only ever see codeword 0. Overrun closes need a third
codeword and dropped results need a frame aborted after its first codeword, so
neither is reachable in these jobs. The simulation twin drives frames of up to
1,024 bytes and reaches all of them.

The proofs are bounded. A k-induction would need the harness to state, for
each of the 32 halves, where its codeword is (being written, in one of the job
FIFOs, in the decoder, in the drain or in the output register), in the manner of
the job queue proof, and it was not attempted. An unbounded proof of the
``lrx_payload`` configuration was tried with the ABC PDR engine and had not
finished after 25 minutes, so it is not part of ``make formal``. The jobs
hold reset high after the first cycle, and the unit's own concurrent
assertions are not part of them because the Yosys frontend does not read them.
The simulation twin covers both, with a reset in the middle of the run. That
every record is closed in the end is a liveness property, and only the twin
checks it, in a wind-down that aborts every frame, keeps the decoder and the
DMA ready and then requires every record to be closed and every job to be
answered.

Detector: an antenna outside the mask
=====================================

The Design specification, section Two-antenna diversity, says that an antenna
outside the burst's mask adds nothing to the combined differential product.
The harness ``formal/lrx_detector_diversity_formal.sv`` makes this a miter of
three copies of the whole ``lrx_detector`` (16 channels). All three see the
same symbols, enables and ``i_ready``, except that copy ``u_free[x]`` takes
antenna ``x``'s lane of every symbol from a free input instead of the real
one. The harness assumes that the copies start in the same state, apart from
antenna ``x``'s lane data; nothing else is assumed. The symbols
are free in every field: the weights may change inside a burst and the mask
may even be empty, which the timing unit never sends but which does not
weaken the result.

==========================  ===========================================================
Property                    Check
==========================  ===========================================================
Nothing added               When the aligned stage holds a product whose mask leaves
                            antenna ``x`` out, antenna ``x``'s aligned term is zero in
                            ``u_ref`` and in ``u_free[x]``
Nothing changed             When the combined stage holds a product whose mask leaves
                            antenna ``x`` out, ``combined_i_r`` and ``combined_q_r``
                            (the 34-bit sum that goes to the scaling and the CORDIC)
                            are equal in ``u_ref`` and ``u_free[x]``
==========================  ===========================================================

So the combined product of an excluded antenna depends neither on its symbol,
its exponent or the shift of its weight, nor on the earlier symbols of its lane
that serve as its reference. This also catches a mask that is ignored where
the largest scale ``T`` is taken, which the first property alone would miss:
the antenna's scale would then set the alignment of the other antenna.

The proof is a k-induction of depth 2 and is complete: it holds for every
reachable state, with every stall of ``i_ready`` and every enable. The
induction needs every register of the two copies to be equal except antenna
``x``'s lane data (the symbol, the stored previous symbols, the reference,
the products and their scale), and the other antenna's alignment and aligned
term to be equal wherever antenna ``x`` is left out. Each register pair is its
own assertion, with no guard, so that Bitwuzla replaces one register by the
other and the other antenna's multipliers become one. Written as one
conjunction the same invariant had not finished after ten minutes.

The proof fails when a copy of ``lrx_detector.sv`` takes ``T`` over all
antennas instead of those in the mask (``product_side_r.weights.mask[antenna]
&&`` left out of the ``top_scale`` loop): the base case fails at step 1 on the
alignment invariant, and a bounded search of the properties alone (the
harness compiled with ``-DLRX_PROPERTIES_ONLY``, which leaves out the
strengthening) finds unequal combined products at step 7. It also fails when
the copy keeps an excluded antenna's aligned term instead of clearing it
(``if (z_side_r.weights.mask[antenna])`` made ``if (1'b1)``): the induction
fails, and the bounded search of the properties finds a nonzero aligned term
at step 6. Cover statements in a copy of the harness reach, at steps 5 and 7,
a product whose mask leaves antenna ``x`` out while the other antenna takes
part and antenna ``x``'s free lane gives a different product and scale in the
two copies, so the properties are not vacuous.

The proof says nothing about what an excluded antenna's reference is after
the burst (the specification has it updated all the same), and nothing after
the combined product: the window of unit vectors and the estimate carry
earlier symbols, so the two copies' decisions differ after a burst in which
antenna ``x`` took part.

Detector: input hold against output stall
=========================================

The timing unit tolerates an output stall of about 13 samples of a channel
(Design specification, section Timing unit), and in the back end its output
is the detector's input. ``formal/lrx_detector_stall_formal.sv`` proves, for
the whole ``lrx_detector`` with free symbols, enables and ``i_ready``, that
the input is held (``i_valid`` high and ``o_ready`` low) only inside a run of
cycles in which the decision output waited, and never for more cycles in a row
than the output waited up to the cycle before. Both runs are counted exactly up
to 255. The induction also needs that the skid slot is full only behind a
full output register and that ``o_ready`` is low only while the output has
been waiting. It is a k-induction of depth 2. A copy of the detector that
holds its input one cycle after the skid slot drains fails the induction, and
a bounded search of depth 60 finds the counterexample at step 53.

The proof bounds the detector's hold by its consumer's. The frame sync's own
hold of at most 54 cycles in a row is reasoned in the Design specification
(section Detector) and proved by the jobs ``lrx_frame_sync_hold`` and
``lrx_frame_sync_hold_paced``, a k-induction of depth 3 with the header
decision cut out. Their simulation twin ``tb_lrx_frame_sync_hold_formal``
runs the whole unit without cut points under ``make formal-sva`` and fails
unless it reaches paced holds of 51 cycles and holds with all 18 steps.

Timing unit: the weights of a burst
===================================

The Design specification says that the weights of a burst go out on the burst
start event and that the timing unit puts them on every symbol of that burst,
so that they are fixed from the burst start to the next one on the channel.
The harness ``formal/lrx_timing_weights_formal.sv`` drives the whole
``lrx_timing`` at its only size, 16 channels (the package fixes the channel
count), and keeps a reference per channel:

* the weights of the latest burst start taken at the input (on an enabled
  channel, where the unit takes it),
* the weights of the channel's stream, which become the weights of the latest
  burst start at each acquisition, and
* whether the stream has started a symbol since its acquisition.

The acquisition, where the unit starts the channel's symbol stream, is the one
internal event the reference uses (``estimate_accept``). It cannot be seen at
the ports, and it is what ties a stream to its burst start: symbols of the
previous stream may still leave after a new burst start has arrived.

Any one symbol can be watched from the cycle it is started. The harness
follows it through the read engine, the six interpolator stages, the two
power stages and the 16-entry output FIFO, and counts the symbols ahead of it
in the FIFO.

==========================  ===========================================================
Property                    Check
==========================  ===========================================================
Started as its stream       A symbol is started with the weights of its channel's
                            stream and with ``burst_start`` exactly when it is the
                            first symbol since the acquisition
Leaves as started           The watched symbol reaches the FIFO head in start order
                            and leaves with its channel, its ``burst_start`` flag
                            and the weights of its stream as they were at its start
==========================  ===========================================================

Because the watched symbol is chosen freely, every symbol leaves in start order
with the weights of the burst start that began its stream, and only the first
symbol of each stream carries ``burst_start``. So every symbol between two
burst start symbols of a channel carries the same weights, those of the burst
start event of its stream, whatever burst starts arrive in the meantime.

The timing estimator is replaced by ``formal/lrx_timing_estimator_free.sv``,
whose outputs (estimate, acquisition, channel, period, timing) are free inputs
of the harness in every cycle, so the proof holds for every acquisition the
estimator could make, at any time and on any channel. The sample buffer is the
stand-in of the payload proofs, ``formal/lrx_payload_ram_free.sv``, because no
property looks at the samples. The only assumption is that samples come at
least three cycles apart, as the unit's RAM port requires. Enables, burst
starts (any channel, period and weights), sample fields, reset and the output
ready are free.

The proof is a k-induction of depth 2 and is complete for this configuration.
The induction needs the unit's weight registers tied to the reference
(``start_weights_r`` equal to the latest burst start, ``window_weights_r``
equal to it while an acquisition is armed, ``weights_r`` and ``first_r`` equal
to the stream), the watched symbol's fields at its place in the pipeline or
the FIFO, and the count of symbols in flight: ``in_flight_r`` equals the jobs
in the read engine, interpolator and power stages, it and the FIFO count
never exceed 16, the FIFO pointers agree with its count, and a captured read
belongs to the job in the read engine.

The proof fails on each of three one-line faults in a copy of
``lrx_timing.sv``. With the stream weights also loaded at the burst start
event (``weights_r[channel] <= i_burst_start.weights`` added beside
``start_weights_r``), a bounded search of the properties finds at step 6 a
burst start on channel 9, its acquisition, a second burst start on channel 9
with other weights and then a symbol of the running stream started with the
new weights. With a symbol started with the weights of the next burst's window
(``window_weights_r[pick]`` for ``weights_r[pick]``) the search finds a watched
symbol leaving with other weights at step 21, and with the weights of the
wrong channel (``weights_r[job_channel_r]``) at step 20; each of these searches
took about six minutes. Cover statements in a copy of the harness reach an
acquisition at step 3, a watched symbol leaving at step 20, one with both
antennas weighted and a shift at step 20, and one that leaves after a newer
burst start of its channel has opened its window with other weights at step
25.

A first version of the estimator stand-in left its outputs undriven. The
SystemVerilog frontend drives such an output with x, the optimizer folded the
acquisition to 0 and the proof passed without a single acquisition; the cover
run showed it, and the stand-in now reads free harness inputs. The read word
of ``lrx_payload_ram_free.sv`` was a constant x in the same way. It is now a
cut point in this proof as in the payload proofs, so the samples are free in
every cycle.

The proof does not cover the estimator's own use of the weights (it combines
the antennas' window sums with the weights of the window, which the unit's
simulation assertions check), when acquisitions happen, that every symbol
leaves in the end, or the weights after the timing unit: the detector and the
frame sync hand them on, and the record header carries them (Interface
specification, Record layout). Of the header, the payload proofs check only
the length and the DMA proofs no field, so that the weights and the two
antenna powers reach the record unchanged is left to the simulation tests.

RS decoder: the selection
=========================

The RS decoder runs the errata decode beside the errors-only decode and picks
one result by the table of the Design specification, section Erasure
decoding, Selection. ``formal/lrx_rs_selection_formal.sv`` drives the whole
``lrx_rs_decoder`` with free jobs, resets and ``i_result_ready``, and keeps a
list of the jobs in flight (at most three), each with its channel, half,
final flag, length, whether its syndromes are all zero, and the number of
erasures the specification lets it use, ``f = min(erasure_count, 6 - M(n))``
with the enable set and 0 otherwise. The harness works ``M(n)`` out from the
table of the specification, not from the decoder's package. A job is
disabled when ``f`` is 0, which is the case exactly when its enable is off or
it carries no candidates. The only assumptions on the inputs are a reset in
the first cycle and a length of 7 to 255 for every job taken.

When a result is loaded into the output register, the harness forms the
result the table asks for from the two decodes' stage-1 outcome and the root
sets of the sweep: a decode succeeds if it passed stage 1 and found as many
roots as its ``L``, the root sets nest if every errors-only root position is
also an errata root position, and the error values are Forney's formula on
the roots of the selected decode. It also forms the release 1.1 result of the
same job, which is the errors-only correction or a plain failure.

==========================  ===========================================================
Property                    Check
==========================  ===========================================================
Order                       Each result carries the channel, half and final flag of the
                            oldest job in flight
Selection                   Each result equals the result of the selection table,
                            positions and values included
Disabled job                A disabled job's result has neither ``errata`` nor
                            ``conflict`` set and equals its release 1.1 result
Conflict                    ``conflict`` only with ``failed`` set and ``count`` 0
Corrections                 ``count`` at most 5, at most 3 without ``errata``, and at
                            most ``6 - M(n)`` with it
Errata only on success      ``errata`` only if the errata decode succeeded, and never
                            with ``failed``
Erasures used               The search stage's job uses exactly ``f`` erasures (none
                            for a job of zero syndromes), at most ``6 - M(n)``
Errata locator checks       An errata locator that passes stage 1 has ``f >= 1``,
                            ``2L - f <= 6 - M(n)`` and a degree of ``L``
==========================  ===========================================================

The search lanes are cut: the root flags, odd parts and evaluator values
that the lanes register (``eval_*_r`` in ``lrx_rs_chien``) are free in every
cycle, with the one assumption that a root lies inside the shortened length,
as the lanes' range check makes sure. The discrepancy and locator update of
both Berlekamp-Massey datapaths (``lrx_rs_bm_step``) and the erasure factor
of the errata unit are cut as well, so register lengths and locator degrees
follow any sequence of discrepancies. The properties therefore hold for any
roots the sweep could find and any locators stage 1 could build. The control,
the root collection, the conflict note, the selection, the Forney schedule
with its inverse table and multiplier, and the output register are the real
RTL. The script cuts these wires after ``prep``, and the locators and
evaluators of both datapaths drop out because nothing else reads them.

The proof is a k-induction of depth 2 and is complete. The induction needs
the list tied to the stages (its length equals the busy stages plus the
output register, and the job of each stage, the errata unit's copy of the
enable, count and length included, matches its entry), the stage-1 outcome of
a job in stage 1's output and in the search stage (failed or searched unless
its syndromes are zero, ``L <= 3`` when searched, ``f >= 1`` and ``2L - f <=
6 - M(n)`` when the errata locator passed), the sweep's progress (the base
index is a multiple of 4 and below the length while searching, and every
root kept lies below the degree index swept so far), the conflict note equal
to the position check while every root found has its slot, and the Forney
schedule (each error value already computed, and the pending inverse, equal
to Forney's formula on the selected roots).

The two jobs were timed one at a time with ``make formal-<job>`` held to two
cores, with a load average of about 22 on the machine. The proof took 119 s
(93 s of processor time, of which about 6 s in Yosys), and 157 s (106 s) in a
second run, and the cover job 56 s (43 s). Together they are above the 120 processor seconds we aim at for a
proof in CI. Without the conflict note's position check the proof needed
58 s.

The model is now flattened and its registers split by use, as in the DMA and
payload jobs, which took a fifth off the induction and more than half off the
cover job (see Results). Both jobs write their traces from the solver, as
before. The fault runs below were made with the earlier script. Of them only
the first was run again on the split model, where the induction failed in
10 s of processor time, model included, on the Forney schedule's step bound
(``forney_step_r <= forney_last``) instead of the selection property.

The cover job reaches, from reset, an errata correction at step 26, and a
conflict, an errors-only correction of a job whose errata decode also
succeeded with nested roots, and a correction of a disabled job at step 24.
It uses Yices, which needed 43 s of processor time. On an earlier version of
the harness Bitwuzla took 148 s at depth 30 and Yices 40 s at depth 27, and
for the induction of that version Yices had not finished after 15 minutes
where Bitwuzla needed 58 s.

Each of six one-line faults, made in a copy of the RTL, fails the induction
in 8 to 12 s of processor time and fails the simulation twin:

=======================================================  ============================  ==================================
Fault                                                    Twin assertions that fail     Induction fails on
=======================================================  ============================  ==================================
Errata preferred (``select_errata = errata_ok``)         ``a_result_selected``         the selection property
Conflict without ``failed``                              ``a_conflict_failed``,        the selection and the conflict
                                                         ``a_result_selected``         property
``erasures_used`` ignores the enable                     ``a_erasures_used``,          the errata unit's erasures
                                                         ``a_disabled_no_errata``,     against the list
                                                         ``a_disabled_errors_only``
Errata check ``2L <= 6 - M(n) + f`` left out             ``a_errata_locator_checks``,  the errata locator checks
                                                         ``a_errata_succeeded``
Errors-only Forney schedule for the errata correction    ``a_result_selected``         the error values
Conflict note set for a root of both decodes             ``a_result_selected``         the conflict note against the
                                                                                       positions
=======================================================  ============================  ==================================

The twin with the last fault still reached more than 2,000 conflicts, so only
the position check catches it there.

The twin ``tb_lrx_rs_selection_formal`` runs the real decoder without cut
points under ``make formal-sva``. Its jobs carry the syndromes of error
patterns made for each row of the table: disabled jobs (enable off with any
list, or enable on with none), four or five erased errors that the
errors-only decode cannot correct, a codeword of weight 7 split into four
erased errors and three others (the errors-only decode then corrects the
three and the errata decode the four, so the root sets do not nest), up to
three errors among the candidates, and random syndromes. With seed 1 it
decodes 11,926 jobs and reaches 2,319 errata corrections, 2,438 conflicts,
2,157 errors-only corrections with nested roots, 1,770 corrections of
disabled jobs and 2,782 jobs with candidates of which none is used. The twin
also offers a job during its first reset, which the unit must latch without
running it. The twin is not a ``make test`` unit test.

The first four-state run of the twin found that the errata unit's own
assertion ``a_length_bounded`` read the unit's length register, which is data
and not reset, before any job had written it, and so failed on x out of
reset. The assertion now holds only outside the idle state.

The proof leaves out whether the roots and locators are the right ones. That
is left to the decoder's own testbench, which compares every result with the
bit-true model's decoder and with vectors written by reedsolo. It also leaves out the stage timing (the
errata decode finishing with the errors-only one, which the decoder's own
assertion ``a_errata_in_time`` checks in simulation), the cycle counts, and
that every job is answered in the end.

Interference canceller
======================

This proof covers the parts of ``lrx_canceller`` that must hold whatever the
arithmetic does: which samples leave unchanged, what a victim sends before it
has computed anything, and that a compute touches only its own victim's delay
line and taps and its own source's ring (Design specification, section
Adjacent-channel interference canceller). The leakage and the tap updates are
left to the unit testbench.

``formal/lrx_canceller_formal.sv`` drives the whole unit from free inputs:
enables, cancellation settings and sources, steps, phase increments, retunes,
symbol tokens, the acquisition and frame flags, reference reads, and resets
after the first cycle. Samples are at least 40 cycles apart, and a channel's
samples carry consecutive periods from its enable on. While any channel is a
victim the boundary keeps a channel's samples 640 cycles apart, and the
harness asks for only 45, the length of one compute, so that a bounded search
sees two computes of one victim. Every trace of the real environment is
therefore also a trace of the harness.

The delay line, the symbol ring and the tap RAM are replaced by
``formal/lrx_canceller_ram_watch.sv``. Each copy keeps the word of one
address, chosen freely in the first cycle and then held, and returns a free
word for every other read. The checker ``formal/lrx_canceller_check.sv``
follows the watched delay line word, so its output properties hold for every
channel and position. The model script also cuts the leakage that each
antenna's datapath subtracts (``lm_re_r`` and ``lm_im_r`` in
``lrx_canceller_lms``), so the removed part is free in every cycle.

==========================  ==========================================================
Property                    Check
==========================  ==========================================================
``settings_latched_a``      ``o_victim`` equals the cancellation enables latched at
                            each channel's rising enable, cleared while the channel
                            is disabled
``bypass_a``                ``o_valid`` equals ``i_valid``, every output keeps its
                            channel and period, and a channel that is not a victim
                            leaves with its lanes unchanged in the same cycle
``first_output_zero_a``     A victim's output before its first compute since the
                            enable is zero on both lanes
``passed_block_exact_a``    In a block decided while the pairing was inactive, the
                            output equals the input of D periods before, or zero if
                            that period was not written since the enable
``delay_owner_a``           The delay line is written and read only in the cycle
                            after a victim's sample arrives, at that victim's channel
``ring_owner_a``            The ring is read only in cycles 1 to 13 of a compute
                            whose pairing is active, in its source's ring
``tap_read_owner_a``        Taps are read only in cycles 3 to 41 of a compute whose
                            pairing is active, in that victim's taps
``tap_write_owner_a``       Taps are written only in cycles 32 to 44 of a compute
                            whose pairing is active and whose victim was not
                            disabled since, in that victim's taps
==========================  ==========================================================

The cycles count from the sample's arrival. The checker follows the last two
computes, because a compute starts 40 cycles after the previous one at the
earliest while the previous one still writes its taps.

All five jobs read one model. Each proof job removes the assertions that
another job proves (``chformal -remove`` in its script), so the solver sees
only the logic its own properties read. The times were taken with ``make
formal-<job>``, two jobs at a time, with the model (5 s) already built. The
load average was 4 to 7, except for ``lrx_canceller_tap_read``, which ran
under 15 to 18 and took 471 s of wall-clock time.

=============================  ====================================  =======  ========  =====  =======  =========
Job                            Properties                            Kind     Solver    Depth  Result   Processor
=============================  ====================================  =======  ========  =====  =======  =========
``lrx_canceller_paths``        settings, bypass, delay line and      full     ABC PDR   n/a    pass     5 s
                               ring owners
``lrx_canceller_output``       first output zero, passed block       bounded  Bitwuzla  48     pass     139 s
``lrx_canceller_tap_read``     tap reads                             bounded  Bitwuzla  44     pass     246 s
``lrx_canceller_tap_write``    tap writes                            bounded  Bitwuzla  48     pass     121 s
``lrx_canceller_cover``        the three cover points below          cover    Bitwuzla  50     reached  82 s
=============================  ====================================  =======  ========  =====  =======  =========

PDR converges on the four properties of ``lrx_canceller_paths`` by frame 15.
It did not close the other four in a few minutes (on the first output alone
it had reached frame 7 after 64 s), and a k-induction of depth 20 failed its
induction step on the tap write check. Closing them would
take the whole compute schedule, from the ring reads to the last tap write, as
invariants of the harness, so they are bounded. The first victim sample can
arrive in cycle 2 (the reset is in cycle 0 and the settings are latched in
cycle 1). Its compute can write its last tap in cycle 46, and the victim's next
sample, 45 cycles later, arrives in cycle 47, where its output is checked.
Depth 48 covers all of that, as well as the computes of other victims that
start 40 cycles after the first. The tap read job stops at depth 44, after
the first compute's last read in cycle 43. At depth 48 it took 254 s, too
close to the five minutes we allow a job. Yices took 206 s at depth 46 in one
run, but more than five minutes at depth 44 in another under a load average
of 16, while Bitwuzla adds about 10 s a step from step 40 on. The reads of
two computes never meet, because a compute's last read is in its cycle 41 and
the next compute reads first in its own cycle 3, so depth 44 still sees the
reads of a whole compute and a next sample arriving in cycle 42.

==========================================================  =====
Cover point                                                 Cycle
==========================================================  =====
Ring read of a compute                                      3
Tap write of a compute after the next compute has started   43
Output of a passed block checked against the delay line     47
==========================================================  =====

Four one-line faults, made in a copy of the RTL, were each found:

=================================================  ==============================================
Fault                                              Found by
=================================================  ==============================================
The stored output leaves before the first compute  ``lrx_canceller_output``, step 2, in 2 s
The ring read at the victim's own channel          ``lrx_canceller_paths``, frame 3, in 4 s
The delay line read without the fill check         ``lrx_canceller_output``, step 47, in 134 s
A tap write without the victim's keep flag         ``lrx_canceller_tap_write``, step 34, in 51 s
=================================================  ==============================================

Two failures of the first version of the harness were harness errors, not
faults of the RTL:

* The stand-in kept its watched address in a register that only loaded
  itself. The optimizer folded it to x, and the proof turns x into a value
  that is free in every cycle, so the checker watched one channel at a
  victim's first sample and another at its second and saw a stored output
  where it expected the first zero (step 42). The address is now taken from a
  free wire in the first cycle and held.
* With a victim's samples only 40 cycles apart, a compute started before the
  victim was disabled wrote its last tap after the victim had been enabled
  again and its next sample had arrived (step 43). The boundary's 640-cycle
  rule excludes this, and the harness now keeps 45 cycles.

The proof does not reach a filled delay line, because 47 samples of one
victim take more than 2,000 cycles even at the harness's spacing. The passed
block property is therefore only checked against periods not written since
the enable, where the unit must send zero whatever the RAM holds. Ring and
tap contents are free and the leakage is cut, so the leakage, the updates,
saturation and the reference flags are not checked, nor is the exact bypass
of a filled delay line. These are covered by the simulation twin and the
unit testbench. The concurrent twin of every property above is bound into
the unit testbench (``make test-canceller``) with a reference of every channel
and position, and runs there against the bit-true model with full delay
lines and real taps.

Simulation twins
================

============================  =================================  ==============================================
Test                          Harness                            Random stimulus and its coverage check
============================  =================================  ==============================================
``fifo_props``                ``lrx_fifo_formal``                Pushes, pops and resets
``job_queue_props``           ``lrx_job_queue_formal``           200,000 cycles, jobs mostly on three channels;
                                                                 fails below 1,000 watched jobs or 100 finals
                                                                 passing a mid-frame job
``dma_axi_props``             ``lrx_dma_axi_formal``             300,000 cycles with stall phases; fails below
                                                                 20,000 bursts or 1,000 cycles with four
                                                                 outstanding
``dma_props``                 ``lrx_dma_formal`` (strict         400,000 cycles, 16 channels, random ring bases
                              host, full buffer)                 and sizes, disables with ring writes; fails
                                                                 below 2,000 records, 10 ring writes or 50
                                                                 writes past the first pass of a ring
``payload_props``             ``lrx_payload_formal``             400,000 cycles, channels 0 to 3, frames of 1 to
                              (channels 0 to 3, frames of        1,024 bytes, DMA and decoder stalls of 8,000
                              1 to 1,024 bytes)                  cycles and a reset, then every frame aborted
                                                                 and the unit drained; fails if a record is
                                                                 still open or a job unanswered after that, or
                                                                 below 100 OK closes (20 of two or more
                                                                 codewords), 20 aborted, 8 overrun closes or 4
                                                                 dropped results
``detector_diversity_props``  ``lrx_detector_diversity_formal``  100,000 cycles, symbols mostly on four channels
                                                                 with weights fixed per burst, random free
                                                                 lanes, enable drops, stall phases and a
                                                                 reset; fails below 5,000 checked products
                                                                 with each antenna left out, or 500 where the
                                                                 left-out antenna's free lane has the larger
                                                                 scale
``timing_weights_props``      ``lrx_timing_weights_formal``      1,200,000 cycles, the real estimator and
                                                                 buffer, six channels with consecutive
                                                                 periods, burst starts after a sample, some
                                                                 during the replay of the last stream or in an
                                                                 output stall, disables, short stalls and a
                                                                 reset; fails below 5,000 watched symbols, 200
                                                                 burst start symbols, 1,500 with both antennas
                                                                 weighted and a shift, 200 leaving after a
                                                                 newer burst start of their channel, or 50
                                                                 started after the next burst's window opened
``detector_stall_props``      ``lrx_detector_stall_formal``      200,000 cycles, random symbols on 16 channels,
                                                                 decision stalls with short gaps and spells of
                                                                 up to 300 cycles, enable drops and resets;
                                                                 fails below 20,000 held input cycles or a
                                                                 longest hold under 200 cycles
(``make formal-sva`` only)     ``lrx_rs_selection_formal``        300,000 cycles, jobs with the syndromes of
                                                                 error patterns built for each row of the
                                                                 selection table, result stalls and a reset;
                                                                 fails below 1,000 errata corrections,
                                                                 conflicts, errors-only corrections with a
                                                                 successful errata decode, corrections without
                                                                 erasures, or jobs with candidates of which none
                                                                 is used
============================  =================================  ==============================================

The tests with a name are registered under ``dv/unit/<name>/test.mk`` and
run with ``make test``. ``make formal-sva`` runs these testbenches, the
selection twin and the frame sync hold twin (section Detector: input hold
against output stall) in the four-state simulator with seed 1. The last two run only there.

The timing twin disables a channel only while the read engine is not working
on one of its symbols. The unit's own assertion ``read_not_overwritten_a``
fails when a channel's enable falls while its symbol is being read, because
``written_r`` is cleared at once; the proof above has no such restriction.

Not covered
===========

The frame sync's single lock per channel has no proof yet. It needs a few
dozen input tokens before the property becomes interesting, which is beyond
what a bounded search of the unit reaches in minutes, and it has no inductive
harness. The payload record proofs are bounded, see only one-codeword frames
and leave overrun closes and dropped results to the simulation twin. The DMA
ring properties are bounded, use two channels at most, fixed ring settings with
two channels and records of one data beat, and the buffer contents, the header
fields and the order rules between final and mid-frame bursts are not proved.
The canceller's output and tap properties are bounded, never reach a filled
delay line and leave the arithmetic to the unit testbench (section
Interference canceller).
