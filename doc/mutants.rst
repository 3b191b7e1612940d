==============
Mutation table
==============

A test that passes says little until we know it would fail on a broken
design. We measure this by planting one-line faults in the RTL and checking
that the tests catch them. The faults are deliberate test faults: each one is
applied to a copy of the tree in ``build/mutants/<id>``, the copy is tested
and thrown away, and the RTL in the repository is never changed.

Method
======

``scripts/mutants.py draw`` picks lines of the unit RTL in a fixed random
order, half of them control lines, applies the first operator of a fixed list
that fits each line (``==`` to ``!=``, ``&&`` to ``||``, ``<`` to ``<=``,
``+`` to ``-``, ``1'b0`` to ``1'b1`` and so on), and appends the rows to
``dv/mutants/mutants.tsv``. The table was committed before any run. A row
leaves the table only if its fault does not build or its line is gone, and
later draws only add rows.

==========  ==============================================================
Column      Content
==========  ==============================================================
id          Row name, ``M01`` onwards
unit        Unit of the file
file, line  The line the fault replaces
kind        ``control`` or ``data``
old, new    The line before and after, without indentation
test        The test that must catch the fault (``make test-<test>``)
waiver      Empty, or the reason a surviving fault is accepted
==========  ==============================================================

``make mutants`` (or ``python3 scripts/mutants.py run``, with ``--id`` for
single rows) copies the tree for each row, replaces the line and runs the
row's test there. The fault is killed when the test fails, whether by a
``FAIL``, an assertion or the cycle watchdog. A build error or a wall-clock
time-out is not a kill. The runner stops a row's make at the first line that
already decides the kill. The ``regs`` bench prints its ``FAIL`` line only
once every section has run, so for the rows of ``regs`` the runner adds
``+stop_at_first_error`` to the run arguments, and the bench then ends in the
cycle after its first failed check. The checks and their expected values are
the same with and without the plusarg. A surviving fault fails the run unless its row is
waived, and at most two rows may carry a waiver.

A survivor is closed in one of two ways. Either a new test catches it, with
expected values taken from the specification and never from the RTL, and the
row's test column then names that test. Or the fault is proved equivalent to
the original, so no test can catch it.

Equivalence proofs
------------------

The proofs are in ``formal/mutants``, one file per row. ``mutate.py`` applies
the row exactly as the fault runner does and writes the mutated file into
``build/mutants_equiv/src/<id>``, so no mutated RTL is ever committed. An
``<id>.eqy`` job reads the packages, the unit and its submodules twice with
the built-in SystemVerilog frontend, once from ``rtl/`` (gold) and once with
the mutated file (gate), keeps the RAM macros as black boxes, and proves every
matched signal equal with the SAT strategy. The Chien stage is the exception.
One of its partitions, the Forney products (``error_value_nxt``), took the SAT
strategy about eight minutes of processor time, nearly all of the job. The
jobs of the Chien stage therefore pin that partition to a strategy of its own
that hands it to SymbiYosys with the SMT solver bitwuzla at depth 1, which
proves it by one-step induction in about twelve seconds of processor time.
It is the same partition and the same complete proof, and a partition that
this strategy cannot prove fails the job. As a check of the strategy we
applied, in a scratch copy, a fault to the Forney product (``inverse_r ^
8'h01`` in place of ``inverse_r``), and the strategy found the partition not
equivalent and the job failed. ``make mutant-equiv`` runs every
proof into ``build/mutants_equiv`` and fails on anything but a proof. A row
whose line is gone is reported and skipped, as in the fault runner. The make
fragment is ``formal/mutants/equiv.mk``.

A fault in a reset value cannot be matched signal by signal, because the two
designs really do differ in the cycle after reset. For such a row we use a
SymbiYosys miter instead (``<id>.sby``). Both copies are read, every flip-flop
is turned into a current-state input and a next-state output, and the two
copies share the current state of every register except the few the fault can
disturb. The miter assumes an invariant on the current state and asserts it,
the equality of every shared register's next state and the equality of the
outputs, on the next state. Since two equal states meet the invariant, this
one induction step proves that the copies, started from the same power-up
state, can never be told apart at their ports. It is a full proof, not a
bounded one.

Results
=======

The first run of all 30 rows left 11 survivors, and each of them was closed
by a new test or a proof. The redesign of the frame sync's header decision
removed the line of M21 (the queue's next-slot pointer of the old check
stage), so that row left the table, and a second draw (``python3
scripts/mutants.py draw --count 2 --seed 2``) added M31 and M32, one in
control logic and one in data logic, so the table holds 31 rows. Both
survived their tests. M32 is proved equivalent and M31 carries the table's
only waiver.

=====  ====================================================  ====================================================
Row    Fault                                                 Resolution
=====  ====================================================  ====================================================
M08    Channel filter RAM enabled in the idle and drain      Killed by ``chan_filter_ram``
       cycles of a job
M09    Burst detector bridge time ``>=`` to ``>``            Killed by ``burst_detect`` (scenario
                                                             ``bridge_edge``, fades one sample apart across
                                                             the bridge time)
M13    DMA header round robin ``+`` to ``-``                 Killed by ``dma_issue``
M14    DMA AW register free only when empty and ready        Killed by ``dma_issue``
M15    Timing estimator minimum ``<`` to ``<=``              Proved equivalent (eqy)
M18    DMA free-list reset loop one index past the end       Proved equivalent (eqy)
M23    Channel filter accumulator loop one part past the     Proved equivalent (eqy)
       end
M25    Timing replay round robin ``+`` to ``-``              Killed by ``timing_replay``
M26    Farrow ``>>>`` to ``>>`` ahead of a narrowing cast    Proved equivalent (eqy)
M29    Frame sync ``stamp_fresh_r`` reset value 0 to 1       Proved equivalent (SymbiYosys miter)
M30    Chien root slot loop one index past the end           Proved equivalent (eqy)
M31    DMA issue ``last_header_valid_r`` reset value 0 to 1  Waived (see below)
M32    Berlekamp-Massey locator loop one term past the end   Proved equivalent (eqy)
M43    Chien output strobe ``==`` to ``!=``                  Proved equivalent (eqy)
M48    Chien lane term loop one term past the end            Proved equivalent (eqy)
=====  ====================================================  ====================================================

Survivors
---------

M08
   The RAM port table of the channel filter (Front end section of the Design
   specification) gives the port as idle in the cycle that picks the next
   channel and in the six drain cycles, and the fault reads the RAM there.
   The outputs stay the same, because every word read is used only in the
   cycle after its own read, so only the port schedule shows the fault.
   ``chan_filter_ram`` drives the front end with ADC words and checks the
   RAM port in every cycle (idle, read or write, and the address) against the
   job schedule of that table, built from the accepted word times, together
   with the output sample times, for all 16 channels and for five channels.

M13
   The Interface specification lets the writes of different channels
   interleave freely, but the DMA section fixes the header choice: round robin
   over the channels, starting after the channel of the previous header. The
   fault searches downwards and serves the same channel again.
   ``dma_issue`` holds AWREADY low with the header of channel 5 waiting while
   the records of channels 3, 12 and 9 are answered (in that order), then
   checks that the headers go to channels 9, 12 and 3, the order worked out
   from the rule, and checks every slot's header and payload against the
   record layout.

M14
   The fault issues a write address only when the register is empty and
   AWREADY is high. The DMA section does not promise an address rate beyond
   one per cycle at most, and its exactly measured latency is for one channel
   alone, where the register is empty when the final burst is loaded, so
   neither figure changes. The fault does break the AXI4 handshake rule that
   a master must not wait for AWREADY before it asserts AWVALID (AMBA AXI
   Protocol Specification, Dependencies between channel handshake signals).
   ``dma_issue`` runs 32 records against a slave that raises AWREADY only in
   the cycle after it has seen AWVALID, which the rule allows, and the faulty
   design never raises AWVALID.

M25
   The Timing unit section serves the replays round robin over the channels,
   and the fault serves the channel it has just served again.
   ``timing_replay`` starts bursts on channels 2, 6 and 11 in the same period,
   so their replays run together, and checks that while all three still have
   replay symbols each symbol goes to the next channel after the previous one
   (43 turns). A symbol counts as replay when its last support sample is older
   than the four newest samples at the start of the replay.

M15, M18, M23, M26, M30, M32, M40, M41 and M42
   Equal operands give the same minimum (M15). The loops of M18, M23, M30, M32,
   M40, M41 and M42 run one index past their arrays, and a write to an index out of range does
   nothing. In M26 the cast keeps only bits below the ones where a logical and
   an arithmetic shift differ. eqy proves each of them equivalent over the
   whole unit, except that the M15 job leaves out the CORDIC (see Cost).

M29
   The fault sets ``stamp_fresh_r`` in the first cycle after reset. Its only
   effects are a time-stamp write into an output queue entry that is not live
   and a bypass onto ``o_token`` while ``o_valid`` is low. The miter shares
   every register except ``stamp_fresh_r`` and the four output queue entries,
   and uses the invariant: the write pointer is the read pointer plus the
   count, ``stamp_fresh_r`` is equal or the queue is empty, and every live
   entry is equal. It compares ``o_token`` while ``o_valid`` is high, as the
   valid/ready protocol reads it, and everything else always. The station-time
   RAM is cut out, and its read data is a free input shared by both copies,
   while its port inputs are compared. The proof passed on the frame sync as
   drawn, in about six minutes with the preparation. A variant that sets ``stamp_fresh_r`` in every
   cycle fails it, which shows that the invariant does not assume the answer.
   Later changes to the frame sync moved the line, and the row follows it
   with its text unchanged.

M43
   ``select_now`` marks the cycle in which the Chien stage picks its decode,
   and only the checks at the end of the module read it. The fault moves
   that strobe to every other state, so the checks run at the wrong times,
   but synthesis leaves the checks out and nothing else reads the strobe.
   ``rs_decoder`` passed with the fault, and eqy proves the stage equivalent.

M48
   The fault runs the lane term loop to ``term = 4``, one past the packed
   array ``term_value``. The language drops a write outside a packed array,
   so the design is unchanged, and eqy proves the stage equivalent. Note that
   ``rs_decoder`` does fail on this copy (``a_roots_bounded`` fires), so
   the simulator does not drop the write as the language requires. We did
   not look further into what it writes instead. We count the row as proved
   equivalent and not as killed, because that failure comes from the
   simulator and not from the fault.

M09
   A sweep of fades one sample apart across the bridge time puts one channel
   exactly on the edge, where the model arms and the fault does not.

M31
   The fault leaves ``last_header_valid_r`` set with channel 0 in the first
   cycle after reset, which keeps channel 0 out of the header choice for that
   cycle. The DMA resets every record, so no header is ready in that cycle,
   and from the next cycle on the register follows the header issue as in the
   design. No stimulus can tell the two apart. A proof would need the DMA's
   reset state around the issue stage, as the M29 miter needs the frame
   sync's, and it was not written, so the row is waived with that reason.

Final run
---------

The second antenna moved or rewrote the lines of many rows, and each row
follows its line: M15, M19 and M20 follow lines that now index the antenna
(``s7_shift_r`` in place of ``s6_shift_r``, and ``z_i_r[antenna]`` and
``z_q_r[antenna]`` with their products), with the same operator changed. Rows
M33 to M42 were drawn with ``scripts/mutants.py draw --count 10 --seed
diversity --since dc5652c``, only over lines that the second antenna added or
changed since release 1.0, and committed before they ran. They were run with
``--id`` on the two-antenna tree: seven are killed by their unit tests, and
M40, M41 and M42 survived and are proved equivalent by their eqy jobs. The
copy of M40 indexes out of range in a generate loop, which the simulator
accepts and the gate read of its proof takes as a warning. ``make mutants`` in
CI runs every row again.

Erasure decoding moved the lines of the detector, frame sync, payload and RS
decoder rows, and each row follows its line. It also folded the
Berlekamp-Massey step of the errors-only decode into ``lrx_rs_bm_step``,
which the errata decode shares, so the line of M32 is gone from
``lrx_rs_bm.sv`` and M32 left the table with its proof. Rows M43 to M50 were
drawn with ``python3 scripts/mutants.py draw --count 8 --since e9caa33 --seed
erasure``, only over the lines that erasure decoding added or changed in the
unit RTL, four in control logic and four in data logic. They were committed
before any of them ran. Each was then run with ``python3 scripts/mutants.py
run --id <row> --jobs 1``. Six are killed by their unit tests, most of them
by the assertions of the RS decoder, the payload unit and the frame sync, and
M43 and M48 are proved equivalent as described above.

=====  ==============  ==================  ==================  ===========
Row    Unit            Test                Outcome             Processor s
=====  ==============  ==================  ==================  ===========
M01    chan_filter     frontend            Killed                       41
M02    payload         payload             Killed                       50
M03    regs            regs                Killed                      134
M04    dma             dma                 Killed                       33
M05    timing          timing              Killed                       55
M06    chan_filter     frontend            Killed                       38
M07    fifo            fifo                Killed                       20
M08    chan_filter     chan_filter_ram     Killed                       48
M09    burst_detect    burst_detect        Killed                       42
M10    regs            regs                Killed                      134
M11    cordic          cordic              Killed                       21
M12    rs_decoder      rs_decoder          Killed                       47
M13    dma             dma_issue           Killed                       43
M14    dma             dma_issue           Killed                       42
M15    timing          timing              Proved equivalent            84
M16    matched_filter  matched_filter      Killed                       42
M17    regs            regs                Killed                      145
M18    dma             dma                 Proved equivalent            81
M19    detector        detector            Killed                       32
M20    detector        detector            Killed                       34
M22    frame_sync      frame_sync          Killed                       39
M23    chan_filter     frontend            Proved equivalent           n/m
M24    chan_filter     frontend            Killed                       36
M25    timing          timing_replay       Killed                       39
M26    timing          timing              Proved equivalent            32
M27    chan_filter     frontend            Killed                       36
M28    tuner           frontend            Killed                       34
M29    frame_sync      frame_sync          Proved equivalent           137
M30    rs_decoder      rs_decoder          Proved equivalent            72
M31    dma             dma                 Waived                       42
M33    detector        detector            Killed                       37
M34    burst_detect    burst_detect        Killed                       36
M35    timing          timing              Killed                       42
M36    burst_detect    burst_detect        Killed                       37
M37    burst_detect    burst_detect        Killed                       34
M38    timing          timing              Killed                       48
M39    matched_filter  matched_filter      Killed                       43
M40    cic             frontend            Proved equivalent           678
M41    matched_filter  matched_filter      Proved equivalent           161
M42    matched_filter  matched_filter      Proved equivalent           139
M43    rs_decoder      rs_decoder          Proved equivalent            72
M44    payload         payload             Killed                       44
M45    rs_decoder      rs_decoder          Killed                       47
M46    payload         payload             Killed                       48
M47    rs_decoder      rs_decoder          Killed                       48
M48    rs_decoder      rs_decoder          Proved equivalent            72
M49    frame_sync      frame_sync          Killed                       37
M50    rs_decoder      rs_decoder          Killed                       42
=====  ==============  ==================  ==================  ===========

In total 36 rows are killed, 11 are proved equivalent and one is waived.

Cost
====

The processor seconds above are user plus system time of each row run alone
with one job on the shared machine, at a load average near 20. For a test row
they are what ``python3 scripts/mutants.py run --id <row> --jobs 1`` prints
beside the row, and for a proof they are ``/usr/bin/time`` of
``formal/mutants/equiv.py --jobs 1 <row>``. The runner now prints each row's
processor seconds and the total of the step. For a row stopped at its first
failure it counts the processes of the row's session at the stop.

The requirements give the whole fault step about 1,500 processor seconds.
The table adds up to about 3,590 s, so the step is still more than twice
that figure.
The 37 test rows take 1,770 s. Every one of them already names the unit test
of its own unit, and most cost 35 to 50 s, which is mostly the build of the
unit in the row's copy of the tree. The three ``regs`` rows cost about 135 s
each, because the only tests that read the register file run ``lrx_top`` and
link against the top-level model, which the row rebuilds. We did not try
other tests for the test rows. Of the proofs, the Forney strategy brought
M30 from 581 s to 72 s, and M43 and M48 use it from the start. M40 (678 s,
1,676 eqy partitions of the CIC) is left as it was, because its time is
spread over many small partitions.
M29 took 137 s with yices and 127 s with bitwuzla, too small a difference
under this load to change its engine.

With ``+stop_at_first_error`` the three ``regs`` rows end their runs at
cycles 4,361 (M03), 10,591 (M10) and 14,135 (M17), each at its first failed
check, in place of running every section of the test. Run together with ``python3
scripts/mutants.py run --id M17 --id M10 --id M03 --jobs 2`` on two cores of
the loaded machine, they took 309 s (M17), 271 s (M10) and 82 s (M03). Nearly
all of that is the row's build of the top-level model, because the fault
changes the model's largest files, which the object cache cannot reuse. The
two rows that started first built them side by side, and M03, which started
later, probably found some of their objects in the cache (we did not check
which). The build of the top-level model, and not the run, therefore sets the
cost of these rows now, and the step stays well above its 1,500 processor
seconds.

The M15 job keeps the CORDIC of the timing estimator as a black box in both
reads, because the fault lies outside it. Its inputs are then proved equal as
partitions of their own, and its outputs are shared by the two copies. The job
has 200 partitions in place of 425 and took 84 processor seconds, against 180
in the last CI run. On the unchanged tree, ``make test-regs`` with
``+stop_at_first_error`` passed (65 processor seconds with the link).

We also tried to shrink the M40 job by optimizing both reads after
``memory_map`` (``opt -keepdc``). The netlists shrank from 132 MB to 10 MB of
RTLIL, but eqy's partitioning then took more than 6 processor minutes in
place of 1.5, so the job was stopped and left as it was. M41 with the SAT
strategy at depth 1 in place of 5 proved all 655 partitions but took 164
processor seconds, no less than before, because reading and partitioning the
unit, and not the solver, take most of its time. It stays at depth 5.
