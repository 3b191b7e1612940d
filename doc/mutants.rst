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
already decides the kill. A surviving fault fails the run unless its row is
waived, and at most two rows may carry a waiver.

A survivor is closed in one of two ways. Either a new test catches it, with
expected values taken from the specification and never from the RTL, and the
row's test column then names that test. Or the fault is proved equivalent to
the original, so no test can catch it.

Equivalence proofs
------------------

The proofs are in ``formal/mutants``, one file per row. ``mutate.py`` applies
the row exactly as the fault runner does and writes the mutated file into
``build/mutants_equiv/src/<id>``, so no mutated RTL is ever committed. Every
proof reads the packages, the unit and its submodules twice with the built-in
SystemVerilog frontend, once from ``rtl/`` (gold) and once with the mutated
file (gate), and keeps the RAM macros as black boxes. A unit with parameters
is read with the values of its instance in the design, which the proof file
states (M26).

Five rows (M18, M26, M30, M43 and M48) are proved in one Yosys run
(``<id>.equiv``). The file holds only the two reads, and ``equiv.py`` adds the proof: both designs are optimized
with ``opt -keepdc``, so that no don't-care is resolved differently in the two,
``equiv_make`` pairs every signal of the same name, ``equiv_simple`` proves
each pair from its logic cone back to other pairs, and ``equiv_induct``
proves the rest, the registers among them, by induction over all pairs at
once. The row is proved only if ``equiv_status -assert`` then finds no
unproved pair. ``equiv_make`` merges the gold and gate instance of each macro
into one cell and compares its inputs, and the solvers leave the cell out, so
its outputs are free values that both designs share. The claim is the same
kind as eqy's: two designs started in the same state stay equal at every
matched signal.

The other rows keep an ``<id>.eqy`` job, which partitions the unit at its
matched signals and proves every partition with the SAT strategy. We chose
per row whichever of the two took less processor time (see Cost). ``make
mutant-equiv`` runs every proof into ``build/mutants_equiv`` and fails on
anything but a proof. A row whose line is gone is reported and skipped, as in
the fault runner. The make fragment is ``formal/mutants/equiv.mk``.

We checked that the one-run proof can fail. On scratch copies with a real
fault planted in the unit of a proved row, the proof left pairs unproved and
failed, for the DMA buffer (free-list reset value ``index ^ 1``), the Farrow
interpolator (``>>> (Q - 1)`` in place of ``>>> Q``) and the Chien stage
(``out_nxt.errata`` cleared). ``equiv_struct`` is not used. It would have
merged most of the pairs structurally and made the proofs several times
faster, but with it the Farrow fault above was reported as proved equivalent
while eqy found the two designs different.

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
M18    DMA free-list reset loop one index past the end       Proved equivalent (one run)
M23    Channel filter accumulator loop one part past the     Proved equivalent (eqy)
       end
M25    Timing replay round robin ``+`` to ``-``              Killed by ``timing_replay``
M26    Farrow ``>>>`` to ``>>`` ahead of a narrowing cast    Proved equivalent (one run)
M29    Frame sync ``stamp_fresh_r`` reset value 0 to 1       Proved equivalent (SymbiYosys miter)
M30    Chien root slot loop one index past the end           Proved equivalent (one run)
M31    DMA issue ``last_header_valid_r`` reset value 0 to 1  Waived (see below)
M32    Berlekamp-Massey locator loop one term past the end   Proved equivalent (eqy)
M43    Chien output strobe ``==`` to ``!=``                  Proved equivalent (one run)
M48    Chien lane term loop one term past the end            Proved equivalent (one run)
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
   an arithmetic shift differ. Each of them is proved equivalent over the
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
   ``rs_decoder`` passed with the fault, and the stage is proved equivalent.

M48
   The fault runs the lane term loop to ``term = 4``, one past the packed
   array ``term_value``. The language drops a write outside a packed array,
   so the design is unchanged, and the stage is proved equivalent. Note that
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

Register block rows
-------------------

M03, M10 and M17 were first killed by ``regs``, the register test of the
whole block, which runs ``lrx_top`` and so rebuilt the top-level model in
every row's copy. They now name ``regs_unit``, a bench of ``lrx_regs`` alone
(``dv/unit/regs``). Its addresses and field values are typed in from the
register map of the Interface specification, and its expected results follow
the rules of the sections APB completer and Requests that meet. It checks:

* ``IRQ_STATUS``: events set their bits, a write of one clears only the bits
  written, a write of zeros changes nothing, an event in the access cycle of
  the clear wins, and ``o_irq`` follows the enabled bits,
* ``RING_SIZE`` and ``RING_BASE`` of channel 3: a size above 8, a set bit
  above the field and an unaligned base are refused with ``PSLVERR`` and leave
  the register as it was, and every ring write is refused while
  ``DMA_CTRL.ENABLE`` is set, in the transfer right after the disable and
  while ``DMA_STATUS.IDLE`` is clear,
* ``CNT_BURSTS``: a read returns the count and clears it, other channels and
  counters keep theirs, and events in the setup and access cycles of a read
  are kept (the counter then holds 2).

On the unchanged RTL the bench passes its 120 checks in 182 cycles. Each
fault fails it at its first check of the rule it breaks: M03 counts every
counter read as an event and reads 4 in place of 3 bursts, M10 takes a
``RING_SIZE`` of 9 with the DMA idle and a size of 2 with the DMA enabled,
and M17 sets the other three bits of ``IRQ_STATUS`` (``0xF`` in place of
``0x1``) on the first clear.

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

The interference canceller moved the lines of the timing, frame sync,
detector, DMA and register rows, and each row follows its line. Rows M51 to
M58 were drawn with ``python3 scripts/mutants.py draw --count 8 --since
1dd5966 --seed canceller``, only over the lines that the canceller added or
changed in the unit RTL (seven in the canceller's own files and one in the
timing unit), four in control logic and four in data logic, and committed
before any of them ran. Each was run with ``python3 scripts/mutants.py run
--id <row> --jobs 2``. M51, M56 and M58 are killed by their unit tests. M52,
M54 and M55 set a pipeline stage's valid flag at reset, and they first
survived, because every victim's state is cleared at its enable anyway. We
added assertions that each stage of the rise detector and the phase advance
follows its predecessor, also in the first cycle after reset, and these kill
all three. M57 shifts a tap logically instead of arithmetically before a cast
that keeps only the low operand bits, and its proof shows that nothing
changes. M53 also loads the leakage accumulator between leakage passes. The
first product of a pass restarts the accumulator and its sum is taken in the
cycle after the pass's last product, and a pass is never interrupted, so no
output changes, but the equivalence check of the module alone, with free
inputs, cannot see that protocol and fails. It is waived with that reason,
the table's second waiver beside M31.

=====  ==============  ==================  ==================  ===========
Row    Unit            Test                Outcome             Processor s
=====  ==============  ==================  ==================  ===========
M01    chan_filter     frontend            Killed                       41
M02    payload         payload             Killed                       50
M03    regs            regs_unit           Killed                       21
M04    dma             dma                 Killed                       33
M05    timing          timing              Killed                       55
M06    chan_filter     frontend            Killed                       38
M07    fifo            fifo                Killed                       20
M08    chan_filter     chan_filter_ram     Killed                       48
M09    burst_detect    burst_detect        Killed                       42
M10    regs            regs_unit           Killed                       12
M11    cordic          cordic              Killed                       21
M12    rs_decoder      rs_decoder          Killed                       47
M13    dma             dma_issue           Killed                       43
M14    dma             dma_issue           Killed                       42
M15    timing          timing              Proved equivalent            84
M16    matched_filter  matched_filter      Killed                       42
M17    regs            regs_unit           Killed                       11
M18    dma             dma                 Proved equivalent            19
M19    detector        detector            Killed                       32
M20    detector        detector            Killed                       34
M22    frame_sync      frame_sync          Killed                       39
M23    chan_filter     frontend            Proved equivalent           n/m
M24    chan_filter     frontend            Killed                       36
M25    timing          timing_replay       Killed                       39
M26    timing          timing              Proved equivalent             4
M27    chan_filter     frontend            Killed                       36
M28    tuner           frontend            Killed                       34
M29    frame_sync      frame_sync          Proved equivalent           137
M30    rs_decoder      rs_decoder          Proved equivalent            32
M31    dma             dma                 Waived                       42
M33    detector        detector            Killed                       37
M34    burst_detect    burst_detect        Killed                       36
M35    timing          timing              Killed                       42
M36    burst_detect    burst_detect        Killed                       37
M37    burst_detect    burst_detect        Killed                       34
M38    timing          timing              Killed                       48
M39    matched_filter  matched_filter      Killed                       43
M40    cic             frontend            Proved equivalent           563
M41    matched_filter  matched_filter      Proved equivalent           161
M42    matched_filter  matched_filter      Proved equivalent           139
M43    rs_decoder      rs_decoder          Proved equivalent            29
M44    payload         payload             Killed                       44
M45    rs_decoder      rs_decoder          Killed                       47
M46    payload         payload             Killed                       48
M47    rs_decoder      rs_decoder          Killed                       48
M48    rs_decoder      rs_decoder          Proved equivalent            26
M49    frame_sync      frame_sync          Killed                       37
M50    rs_decoder      rs_decoder          Killed                       42
M51    canceller       canceller           Killed                       30
M52    canceller       canceller           Killed                        8
M53    canceller       canceller           Waived                      251
M54    canceller       canceller           Killed                        6
M55    canceller       canceller           Killed                        7
M56    timing          timing              Killed                       21
M57    canceller       proof               Proved equivalent             7
M58    canceller       canceller           Killed                       28
=====  ==============  ==================  ==================  ===========

In total 42 rows are killed, 12 are proved equivalent and two are waived.

Cost
====

The processor seconds in the table are user plus system time of each row run
alone on the shared machine, at a load average near 20. For a test row they
are what ``python3 scripts/mutants.py run --id <row> --jobs 1`` prints beside
the row. For the proofs of M15, M23, M29, M40, M41 and M42 they are
``/usr/bin/time`` of ``formal/mutants/equiv.py --jobs 1 <row>``, and for the
other proofs and the ``regs_unit`` rows what the runner printed, as for the
test rows. The runner prints each row's processor seconds and the total of
the step. For a row stopped at its first failure it counts the processes of
the row's session at the stop.

The requirements give the whole fault step about 1,500 processor seconds.
The last CI run took 2,805. The changes below bring that to about 2,180 by
the row figures of that run and of the table, so the step is still well
above that figure.
What is left is mostly M40 (662 s in that run), the other four eqy jobs (M23,
M41, M42 and M15, about 500 s together), M29 (111 s) and the 33 other test
rows (about 790 s), whose cost is the build of their unit in the row's copy.

Register rows
   The ``regs`` rows cost 69, 182 and 166 s in the last CI run, nearly all of
   it the rebuild of the top-level model. With ``regs_unit`` they took 21
   (M03), 12 (M10) and 11 (M17) processor seconds, run with ``--jobs 1``. The
   bench is built at ``-O0``, because it runs only 182 cycles. Its build
   without the compile cache took 17 processor seconds at ``-O0`` against 70
   at the default ``-O1``.

One-run proofs
   M18, M26, M30, M43 and M48 took 19, 4, 32, 29 and 26 processor seconds in
   one Yosys run each (110 together, 360 in the last CI run with eqy). Most of
   eqy's time on these units went into starting one process per partition,
   not into the solver. We also ran the one-run proof on the other eqy rows
   and kept eqy where it was not faster: M15 took 157 s (67 with eqy and the
   CORDIC as a black box), M23 145 s (119), M41 144 s (156, too close to
   change), and M40 was stopped unproved after about 600 s in the induction
   over its 49,819 pairs.

M40
   eqy's time on the CIC goes to three parts. On one core, reading both
   designs and combining them took about 70 s, partitioning about 100 s,
   and the 1,676 partitions about 400 s, each a Yosys run of a fraction of a
   second. The job took 563 processor seconds in all (726 s wall). We tried
   fewer partitions with eqy's ``merge``. Merging the adder halves and the
   input words into a few large partitions made one of them (the low adder
   inputs) run for more than seven minutes, and merging only the input words
   and the token tags made a partition of the adder state run for more than
   four. Both were stopped, and the job is left as it was.

Earlier changes
   The Forney strategy brought M30 from 581 s to 72 s before M30 moved to the
   one-run proof. The M15 job keeps the CORDIC of the timing estimator as a
   black box in both reads, because the fault lies outside it. Its inputs are
   then proved equal as partitions of their own, and its outputs are shared
   by the two copies, which gives 200 partitions in place of 425. M29 took
   137 s with yices and 127 s with bitwuzla, too small a difference under
   this load to change its engine. M41 with the SAT strategy at depth 1 in
   place of 5 proved all 655 partitions but took 164 processor seconds, no
   less than before. An M40 job that optimized both reads after
   ``memory_map`` shrank the netlists from 132 MB to 10 MB of RTLIL, but its
   partitioning took more than 6 processor minutes in place of 1.5.
