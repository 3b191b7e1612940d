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

============================  =================================================================
Test                          What it drives and checks
============================  =================================================================
``ram``, ``fifo``,            The RAM wrappers at register and macro shapes (never-written
``cordic``                    entries, 1R1W collisions), the FIFO (full, empty, push and pop
                              together, reset mid-traffic) and the CORDIC against ``atan2``
                              over the whole circle
``fifo_props``,               The concurrent forms of the formal properties under random
``job_queue_props``,          traffic (see the Formal proofs document)
``dma_props``,
``dma_axi_props``,
``detector_stall_props``
``framegen``                  Frame generator: CRC, scrambler period, Gray round trip, RS
                              against reedsolo, the worked example, and the generated tables
``model``,                    Bit-true model against the float model unit by unit, clean frames
``model_life_cycle``          end to end, RS against reedsolo, burst life cycle on long bursts
``frontend``,                 Each unit against its own reference: every sample, event or token
``matched_filter``,           exactly, random traffic on fixed seeds, reset mid-traffic, an
``burst_detect``,             input in the first cycle after reset, back-to-back same-channel
``timing``,                   tokens and backpressure
``timing_replay``,
``detector``,
``frame_sync``,
``frame_sync_directed``,
``payload``,
``rs_decoder``, ``dma``,
``dma_issue``,
``chan_filter_ram``
``fe_*``                      Front end and matched filter against the bit-true model from ADC
                              words paced at 7 in 100 cycles: all 16 channels, adjacent channel,
                              power step, time-stamp steps, reset, spacing violations
``chain_*``                   Matched filter to detector against the bit-true model at the full
                              boundary rate: offsets to 650 Hz, back-to-back bursts, reset
                              mid-burst, latency at every grid position, fades, all replays
``backend_*``                 The back end at the full boundary rate, every record against the
                              bit-true model and what was sent: symbol error rate, acquisition
                              and noise-only windows, latency alone, loaded and with all
                              channels ending together, load with AXI stalls, symbol clock
                              drift, a false sync word, back-to-back bursts, three and four byte
                              errors, offsets to 650 Hz, an aborted frame, an overrun and
                              ring-full drops. The frequency of every record of a sent frame
                              must lie within 15 Hz of the sent offset at 30 dB and above and
                              within 80 Hz at 15 dB, and is only reported at other levels.
``regs``, ``e2e``,            ``lrx_top``: registers, and bursts from ADC words to records
``e2e_channels``,             compared with the model and with what was sent, on four
``e2e_faults``,               channels with a reset, on all sixteen channels, through the
``e2e_stall``                 error paths of the frame accounting and through a long stall
                              of the write responses. These cases leave antenna B at its
                              reset value (disabled) and drive unrelated words on it.
                              ``regs`` adds ``ANT_ENABLE`` (reset value, strobed writes,
                              a read in the first cycle after reset) and a full-scale tone
                              on the disabled antenna B of a counted channel
``fe_antennas``               Front end with both antennas: B on some channels, enables
                              changed in mid-stream, a full-scale tone on B beside a weak A,
                              and antenna A's samples equal to those of the same words with
                              B disabled
``frontend``                  The ``late_drain`` scenario puts strong tones on antenna B of
(``late_drain``)              channels 3, 9 and 12 beside ordinary signals on A and disables
                              B of each in periods 19, 21 and 22 (block positions 3, 5 and
                              6). B's filter output then dies out late in the following block,
                              which gets exponent 2 to 6, and the drained lane leaves zero
                              mantissas with that exponent for one to four periods before the
                              next block starts. Every sample must equal the model's, A must
                              equal a run with B disabled, and each of the three lanes must
                              leave a zero sample with a nonzero exponent. In every scenario
                              a lane disabled from word ``n`` must carry exponent 0 from
                              period ``floor(n / 600) + 56`` on
``e2e_diversity``,            ``lrx_top`` with both antennas on paced ADC words, every record
``e2e_diversity_noisy``,      against the model fed the same words and register writes: equal
``e2e_diversity_off``,        branches with their own noise and carrier phases, one branch
``e2e_diversity_isolation``,  20 dB weaker, noise only on B, B alone, a channel with neither
``e2e_diversity_weights``
                              antenna, B 20 and 36 dB noisier, a full-scale tone on B, B
                              enabled and disabled in mid-frame and just before a burst, B
                              enabled on zero words, a reset while both receive, and a
                              different burst on each antenna of every channel with one of
                              them enabled. Records of the 36 dB, tone and zero-word cases
                              equal those of antenna A alone apart from B's fields, and
                              powers at 35 dB and above lie within 64 units of the gains.
                              ``e2e_diversity_weights`` puts the noisier floor 1,919, 1,920
                              and 1,921 units above the quieter one with either antenna the
                              noisier, so the rounded difference steps from 7 octaves (both
                              antennas, shift 7) to 8 (the quieter antenna alone), and adds
                              one floor or none valid and two equal floors, where the shift
                              names B. Each record's antennas, shifted antenna and shift
                              must follow the rule applied to the model's floors, and those
                              floors must equal the ones the case was built for. The case
                              enables its channels from ADC word 40, because the tuner's
                              phase starts on a channel's first enabled word and the
                              mixer's rounding moves a floor by tens of units with that word
``e2e_antenna_enable``        ``lrx_top`` with both antennas on twelve channels, B 6 dB
                              noisier than A and warm, and the burst on both. One
                              ``ANT_ENABLE`` write per channel disables B at its own word,
                              from 400 words before to 400 words after the first word whose
                              write the burst's firing sample no longer sees. The burst
                              start comes from a model run ahead of the test. Every frame
                              must arrive with the record of a model whose burst detector
                              takes each write at the cycle the Design specification gives,
                              with A alone or both antennas in it. Writes 20 words or more
                              ahead give A alone, those 20 words or more after give both,
                              and the mask changes once over the sweep
``burst_detect``              The ``enable_at_start`` scenario disables B at one burst and
(``enable_at_start``)         enables it at the next on every channel, each at a cycle from
                              8 before to 23 after the ``i_valid`` cycle of the firing
                              sample, which the reference finds ahead of the run. The
                              enables a sample sees are those held from its ``i_valid``
                              cycle to its evaluation 6 cycles later, so a disable up to the
                              evaluation leaves A alone, a later one keeps both with the
                              floors' shift, and a new B, never warm, leaves A alone. The
                              next burst must use the new enables, with B warm again
``backend_diversity``,        The back end at the full boundary rate with both antennas: equal
``backend_antenna_switch``,   branches, B 20 dB noisier, noise on B, a dead B, B beyond the
``backend_dead_antenna``,     weight cap, records' powers and weights at high Es/N0 including
``chain_diversity``           the second of two back-to-back frames, antenna enables changed
                              in mid-frame and just before a burst, and a dead A whose
                              converter noise gives a valid floor beside a live B far noisier
                              that carries the bursts alone
============================  =================================================================

Coverage, proofs and mutants
============================

``make test COVERAGE=1`` builds every test with line and branch coverage and
the cover properties, and ``make coverage-check`` requires 90 % of lines and
of branches over the RTL and every cover property hit. The macro models are
excluded because they are simulation stand-ins, not design RTL, and the RAM
wrappers' shape functions are excluded because they run only at elaboration.
Cover points that no test reaches would be listed with their reasons in
``dv/known_cover_points.txt``, which is empty. The measured figures are in the
section CI time. ``make formal`` runs the proofs of the
Formal proofs document. The payload proofs take the word read from the
codeword buffer as a free value in every cycle, so their record order
properties hold whatever bytes the buffer returns. ``make mutants`` applies
every row of ``dv/mutants/mutants.tsv`` to its own copy of the tree and runs
the row's test, as the Mutation table document describes.

The drain assertions of the CIC and the channel filter check that an antenna
fed zeros, as a disabled one is, settles to exact zeros on every channel. Each
unit counts the zero words at its own input ports per channel and antenna. The
CIC requires both halves of the last comb's result and the output to be zero
once 746 zero words (the length of its impulse response) have entered. The
channel filter counts the whole output periods whose CIC words were all zero.
From 24 such periods on it requires a zero FIR sum before rounding, from 40 on
a zero leaving delay-line word and mantissa, and from 40 plus the period's
place in its block on a zero exponent, because only then was the exponent
chosen from a block of zero outputs. For an antenna disabled from word ``n``
the mantissa bound is period ``floor(n / 600) + 41`` at the latest, as the
Design specification states, and the exponent bound period
``floor(n / 600) + 56``. The checks look at the values before the rounding and
the exponent shift, so a residue that the output would hide still fires them.
The cover points ``cover_antenna_drained`` of both units are hit by
``frontend`` and ``fe_antennas``. The channel filter's
``cover_antenna_drained_exponent`` marks a drained output whose exponent is
still the nonzero one of the last live block, which only the ``late_drain``
scenario of ``frontend`` reaches. A block peak of antenna B that is not
cleared on a zero output passes every other scenario and ``fe_antennas``, and
there it keeps exponent 2 on channel 3 into period 64, where the exponent
assertion and the sample comparison both fail.

CI time
=======

The requirements aim ``make ci`` at half an hour on the 8-core build machine.
``make ci`` runs its steps side by side, each into ``build/ci_<step>.log``,
and prints each step's wall time and the total (``ci: make ci took N s``):
``lint``, ``elab``, ``formal``, ``test`` (``make test COVERAGE=1``, then
``coverage-check`` on its data) and ``mutants``. The steps share nothing but
the processor.

Scheduling
----------

* ``scripts/run_tests.py`` keeps ``TEST_JOBS`` tests running (one per core,
  ``nproc`` by default; each build uses ``VL_BUILD_JOBS`` = 2 jobs). It starts
  them longest first from ``scripts/test_durations.txt`` (``<test> <seconds>``
  a line). A test the table does not list is started with the long ones (as
  600 s), so a new test needs no line. Every run writes its measured times to
  ``build/test_durations.txt`` in the same format; copy the lines of a CI run
  into the table when the order has drifted.
* The fault rows (``scripts/mutants.py``) take their slots from the same
  ``TEST_JOBS`` processor slots (``scripts/cpu_slots.py``, the folder
  ``build/ci_slots``). They wait until every test has started and then take
  the slots that the tests free, so they fill the cores that the long tests
  leave idle instead of running after them. Rows start longest first, by their
  test's time in the same table, and print in table order. Each row has
  ``TEST_TIMEOUT`` (one hour), as a test has.
* The back-end tests share one model per set of simulator flags
  (``build/backend_sim/<hash>``), as the chain tests already did, so the plain
  and the coverage model of one run are built side by side and neither is
  taken for the other. The six ``fe_*`` tests now share one model
  (``build/fe_sim/<hash>``) instead of building the same model six times.

Tests measured without coverage instrumentation
-----------------------------------------------

A fragment may append its test to ``UNINSTRUMENTED_TESTS``. ``make test
COVERAGE=1`` then runs ``test-<name>`` in the plain build, and that run gives
the test's verdict at its full size. If the fragment also defines a target
``cover-<name>``, a shorter instance of the same test (for example fewer seeds
of the same scenario), and appends the test to ``COVER_INSTANCES``, the runner
runs ``cover-<name>`` in the coverage build at the same time; it writes the
test's coverage data and must pass as well. ``cover-<name>`` must not share a
build folder with ``test-<name>``, since both run at once. A test that uses
neither variable is built with coverage and runs once, as before, so new
fragments need nothing.

The back-end measurements are in ``UNINSTRUMENTED_TESTS``:
``backend_accuracy`` (one 2,000-byte frame per channel, well over the
2 x 10^4 symbols that ``check_accuracy.py`` requires), ``backend_acquisition``
(512 bursts and 512 noise windows), ``backend_latency``,
``backend_latency_loaded`` and ``backend_load``, each at the size the
specification states. Each has a coverage instance, ``cover-<name>`` in its
fragment: the same scenarios in the coverage build, ended after their first
``BACKEND_COVER_CYCLES`` (4,000,000) cycles with the harness's ``+stop`` knob,
which still writes the coverage data. An instance passes when no check of the
harness and no assertion failed up to that cycle; the figures themselves are
checked only by the full-size run. The instances build their cases in
``build/<test>_cover``.

The runner lists, after its table, every coverage run that wrote no coverage
data (a test without a Verilator model, or a harness that does not write it).

Measured times
--------------

All figures are wall times on the 8-core machine that the developers share.
Other work (place and route, equivalence checks, proofs and test runs of
other branches) kept the load average between 10 and 37, mostly near 30,
during every measurement here, so each simulation got about half a core and
every wall time is about twice what an idle machine gives: the simulations'
processor time was about half of their wall time.

The last ``make ci`` before this scheme (coverage build for every test, four
tests at a time, the steps one after another) spent 42 minutes in its test
step alone, led by ``backend_latency_loaded`` (29 minutes with coverage),
``backend_latency`` (22), ``e2e`` (18), ``backend_acquisition`` (18),
``backend_load`` (15), ``backend_accuracy`` (14) and ``fe_timestamp_records``
(9.5), and the fault table ran after it.

Processor time of single tests (``time make test-<name>``, user and system
seconds, at the commit before the back-end testbench ran the bit-true model):

============================  ==========  ============================
Test                          Plain       With coverage instrumentation
============================  ==========  ============================
``backend_latency_loaded``    686         1,331 (its simulation alone)
``backend_latency``           490
``backend_acquisition``       402
``backend_load``              325
``backend_accuracy``          323
``e2e``                       475
``fe_timestamp_records``      252
============================  ==========  ============================

Coverage instrumentation makes the back-end simulation 2.1 times slower. The
coverage instances (``make cover-<name>`` in the coverage build, current
testbench) took 167 to 234 s of processor time each (``backend_latency``, two
cases, 315 s), a quarter to a third of the full plain run.

The full run of ``make ci`` (target ``make ci``, through ``.ci/run`` in a fresh
clone, at the commit that introduced the scheme, with the back-end tests
measured plain and not yet with coverage instances):

============================  =======  ==========================================
Step                          Wall     Note
============================  =======  ==========================================
``lint``                      138 s
``elab``                      8 s
``formal``                    2,894 s  13 proofs, three at a time in name order
``test``                      2,272 s  54 runs on 8 slots; ``e2e`` (coverage
                                       build, 2,270 s) was the last to end
``coverage-check``            1 s      on the run's data: 97.8 % of lines,
                                       95.0 % of branches, passed
``mutants``                   3,396 s  rows waited 36 minutes for the last test
                                       to start; the test rows then took 9
                                       minutes and the proof of M29 17
``make ci``                   3,397 s  56.6 minutes; ``.ci/run`` 3,424 s
============================  =======  ==========================================

In that run the back-end measurements took 1,003 s (``backend_accuracy``),
1,004 s (``backend_load``), 1,220 s (``backend_acquisition``), 1,362 s
(``backend_latency``) and 1,702 s (``backend_latency_loaded``), each
including up to four minutes spent waiting for the shared model build. The
run failed in its test step on ``backend_offset``, a test that was added while
it ran and was listed as a known issue in a later commit; ``coverage-check``
was run by hand on the run's data. On an idle machine the same run would take
about half as long, about 28 minutes; that is an estimate from the load, not a
measurement. The proofs set the length of that run. Since then ``make ci``
runs four proofs at a time, longest first (``formal:<job>`` lines of the
durations table), and the fault rows start their equivalence proofs first
(``mutant:<id>`` lines), which shortens the longest step; the coverage
instances add about 1,100 s of processor time spread over the free cores.

The full run at the release (``.ci/run`` in a fresh clone with an empty
``HOME``) passed with no other work on the machine:

============================  =======  ==========================================
Step                          Wall     Note
============================  =======  ==========================================
``lint``                      12 s
``elab``                      1 s
``formal``                    239 s    15 proofs
``test``                      1,596 s  74 tests in 79 runs, none failed and none
                                       known to fail
``coverage-check``            within   98.9 % of lines, 96.5 % of branches, all
                              test     19 cover points hit
``mutants``                   2,106 s  41 rows: 30 killed, 10 proved equivalent,
                                       1 waived
``make ci``                   2,106 s  35.1 minutes; ``.ci/run`` 2,117 s
============================  =======  ==========================================

This is over the half hour that CI aims at. Against the run at the merge of
two-antenna diversity (2,011 s) the two-antenna measurements now in ``make
test`` add about 1,800 processor seconds (accuracy 238 s, acquisition 327 s,
latency 395 s, loaded latency 533 s and load 324 s in this run), and the
fault rows, which wait for free slots, end about 100 s later.

The latest full run (``.ci/run`` in a fresh clone with an empty ``HOME``)
came after the drain, stall and antenna-enable checks were added. For its
first two minutes the machine also ran seven simulations left over from an
earlier run, and nothing else after that:

============================  =======  ==========================================
Step                          Wall     Note
============================  =======  ==========================================
``lint``                      89 s
``elab``                      6 s
``formal``                    290 s    16 proofs
``test``                      2,062 s  76 tests in 81 runs, none failed and none
                                       known to fail
``coverage-check``            within   98.9 % of lines, 96.5 % of branches, all
                              test     20 cover points hit
``mutants``                   2,540 s  41 rows: 30 killed, 10 proved equivalent,
                                       1 waived
``make ci``                   2,540 s  42.3 minutes; ``.ci/run`` 2,551 s
============================  =======  ==========================================

The new top-level test ``e2e_antenna_enable`` builds its own simulation model
and runs about 4 minutes of processor time, and the burst detector and
front-end unit tests, which eleven fault rows run, each gained a scenario. The
fault rows' copies are now deleted once each row has run, after a run on a
nearly full disk failed in the fault step.

Back-end tests
==============

The back-end tests drive ``lrx_backend`` at the channel-filter boundary from
a C++ testbench in ``dv/backend``. ``dv/backend/make_cases.py`` builds each
scenario of ``dv/tests/cases/backend_scenarios.txt`` with the frame generator
and writes the boundary samples and a list of the frames it sent. The
testbench hands every sample to the RTL and, in the same cycle, to the
bit-true model. It answers the AXI writes from a host memory that can stall
each AXI channel at random or hold all three for a stretch, and it plays the host software, which reads each
completed record, clears its sequence word and frees the slot some time
later. Most record-level scenarios enable only the channels they use. A
period then takes 40 cycles per enabled channel, so the runs stay short while
the samples still come at the full boundary rate.

Every back-end test makes these checks:

==============================  ==============================================
Check                           Expected value from
==============================  ==============================================
Every header byte and the       The model's record with the same time stamp,
payload                         length, type and sequence (the ring sequence
                                word excepted, which the host clears). An
                                overrun record must match in everything but
                                its status, counts and size, and its payload
                                must be the start of the model's.
Records the RTL does not have   The model frees every slot at once and has no
                                AXI stalls, so the model's records without an
                                RTL record must be exactly the frames dropped
                                for a full ring or refused at their open
Events per channel              The model's counters for burst starts, locks,
                                CRC failures, candidate overflows, aborted
                                frames and failed codewords (failed codewords
                                not on a channel that overran), and the totals
                                a scenario states
Header fields, status and       The sent frame, with the failed codeword map,
payload                         the corrected-byte count and the delivered
                                data of injected errors taken from the
                                reedsolo decoder. In an early close every
                                codeword not flagged failed must be the sent
                                data. Below 20 dB a codeword decoded to other
                                data without a flag is counted instead,
                                because no decoder of the code can detect it.
Time stamp                      The period whose matched-filter output is
                                centred on the last sync symbol
Order                           Each channel's records in air order and none
                                twice: every record pairs with a later model
                                record and a later sent frame than the one
                                before it
Accounting bound                Every sync lock ends in a record or a counted
                                drop, and the record's header is answered by
                                the cycle given below
Slot ownership                  No beat in a slot the host owns (freed index
                                up to the done index), and every beat inside
                                the slots the DMA has allocated
Ring-full drop                  A drop resolves the channel's newest lock and
                                comes while every slot is in use, as the DMA
                                saw the free index
==============================  ==============================================

The Interface specification bounds the time from an accepted sync to its
record or drop by the frame's symbol count plus the back-end latency bound.
The Design specification gives that bound only for an AXI slave that never
stalls: 660 cycles for one channel, and 2,200 cycles from the first final
token when all channels end together. No bound is stated with AXI stalls. The
testbench counts from the cycle in which the matched filter emits the last
support sample of the frame's last symbol and allows 2,200 cycles, plus
17,280 cycles in ``backend_load`` (a 1,440-cycle stall on each AXI channel
for each of the four bursts ahead of a record) and the length of the
hold in ``backend_overrun``. The record-level runs measured at most 849
cycles without a hold (``backend_offset``, eight channels). A refused open
pulses the overrun event right after its lock, so an overrun within 64 cycles
of the channel's newest lock is taken as a refusal and ends that frame.

The record-level tests:

=========================  =================================================================
Test                       Scenario
=========================  =================================================================
``backend_drift``          Two 400-byte frames at 30 dB whose symbol clocks run 1,500 ppm
                           slow and fast, about 6.6 samples over the payload. The model's
                           symbols after the header must step by 5 samples (a stuffed
                           sample) and by 3 (a slipped one) and the timing estimate must
                           wrap, and the stuffed less the slipped samples must come within
                           1.5 of the drift (+6 and -7 measured)
``backend_false_sync``     A burst with the sync word, three symbols and then the true
                           frame, two frames on each of two channels. The false header
                           (the three symbols and the first 11 of the true sync word) fails
                           its CRC, which the generator checks. A CRC failure must come
                           within a symbol of the false header's last symbol, and the true
                           frame must give its record
``backend_back_to_back``   On two channels a 60-byte frame at 40 dB and, 4 symbols after
                           its last symbol, a 60-byte frame at 20 dB half a symbol later
``backend_rs_errors``      300-byte frames (a full codeword and a 51-byte one) with byte
                           errors in the final codeword: 3, 4 at random, and 4 whose values
                           make S3 = S4 = S5 = 0, solved from the code's equations in the
                           generator. The first is corrected with a count of 3, the others
                           are flagged
``backend_offset``         600, -600, 650 and -650 Hz at 30 dB and at 15 dB, one channel
                           each, two 120-byte frames per channel. ``backend_offset_full``
                           sends one 2,000-byte frame per channel (7.7 million cycles) and
                           is not part of ``make test``
``backend_abort``          A 600-byte frame cut off after 900 symbols and, 120 symbols
                           later, a new burst on the same channel while the first frame is
                           still open. The first record is aborted and holds its first
                           codeword as sent, and one aborted frame is counted per channel
``backend_overrun``        One 2,000-byte frame with the AXI slave holding its ready and
                           valid signals from 40 to 4,500 symbols after the frame's start.
                           The 64-beat write buffer fills, a codeword half stays busy, and
                           the frame is closed as an overrun record. The next frame must
                           give a complete record
``backend_ring_full``      Rings of one and two slots, freed 150,000 cycles or more after
                           the host reads a record, with six short frames 30 symbols apart
                           on each channel. At least one frame must be dropped
=========================  =================================================================

A coverage build of the record-level tests hits these cover points of
``lrx_backend``: ``cover_burst_start_in_frame`` and ``cover_frame_abort``
(``backend_abort``), ``cover_decoder_corrects_three`` (``backend_rs_errors``),
``cover_overrun_close`` and ``cover_record_stall`` (``backend_overrun``),
``cover_ring_full_drop`` (``backend_ring_full``) and
``cover_same_channel_symbols``. The last one counts exactly the pairs of
same-channel symbols that the detector takes five cycles apart, the closest
the timing unit can emit them, which happens in every replay and where a
slipped sample completes two symbols. The symbol stream never stalls inside
the back end. The frame sync holds its input only while three of its four
output entries are full, but it pushes two tokens only at a lock, a decision
comes at most every five cycles, and the payload unit takes a token at least
every third cycle. The cover point of a stalled symbol,
``cover_symbol_stall``, therefore sits at the detector's input, where the
chain tests stall the decisions themselves (``chain_load`` alone hits it
about 10,000 times). The chain tests write one coverage file per case. The testbench reports the closest symbols and the stalled cycles of
the symbol and record streams, read from the back end's internal handshakes.

The output of the timing unit may stall for at most 10 samples of any one
channel (Design specification, section Timing unit). Its assertion
``output_stall_bound_a`` checks this rule in every test that simulates the
unit, so a longer stall is reported as the cause before the history or the
buffer loses anything. The detector's ``input_hold_bound_a`` checks that its
input is never held for more cycles in a row than its output waited up to the
cycle before. The proof ``lrx_detector_stall`` shows the same property of the
detector by k-induction at depth 2 in about 10 s, and its twin
``detector_stall_props`` stalls the decisions in spells of up to 300 cycles.
The frame sync's bound of 54 cycles, and so the back end's, is reasoned in
the Design specification (section Detector) and not checked by a property of
its own. The twin of the timing weights proof feeds samples three to five
times faster than the unit's input allows, so the rule alone does not protect
it. It caps each stall at 400 cycles instead, and it passed on 16 seeds with
stalls of up to 399 cycles and 7 samples of a channel.

Measurements with two antennas
------------------------------

The statistical targets are measured with both antennas enabled by the
targets below. ``make test`` runs all of them but the 2,000-byte load, which
runs outside CI like its single-antenna twin. Like those, they run without
coverage instrumentation, and their coverage comes from the single-antenna
cover instances and the two-antenna unit and end-to-end tests. Their scenarios are those of the single-antenna measurements with
``antennas=2``, which enables antenna B on every channel at A's noise level.
Every burst, noise bursts included, reaches B at A's level with a carrier
phase of its own, and B's noise is independent of A's. Es/N0 is given per
antenna. The checks and limits are those of the single-antenna runs.

==========================================  ======================================  ==========================================
Target                                      Scenarios                               Size
==========================================  ======================================  ==========================================
``test-backend_accuracy_diversity``         ``accuracy_diversity``                  one 2,000-byte frame per channel at the
                                                                                    two-branch SER point (13.82 dB)
``test-backend_acquisition_diversity``      ``acquisition_diversity``               512 bursts and 512 noise bursts at 15 dB
``test-backend_latency_diversity``          ``latency_realtime_diversity``,         as ``backend_latency``
                                            ``latency_all16_diversity``
``test-backend_latency_loaded_diversity``   ``latency_loaded_diversity``            as ``backend_latency_loaded``
``test-backend_load_diversity``             ``load_diversity``                      8 frames of 250 bytes per channel
``test-backend_load_full_diversity``        ``load_full_diversity``                 2 frames of 2,000 bytes per channel,
                                                                                    outside CI
==========================================  ======================================  ==========================================

``test-backend_acquisition_4096`` measures the acquisition of one antenna
over 4,096 bursts and 4,096 noise bursts, outside CI. It runs the scenario
``acquisition_4096`` in eight parts, each the size of ``backend_acquisition``
and each on its own seed of ``seeds=4141:4148``, with
``ACQUISITION_PARTS_JOBS`` (8) parts at a time. A part can also be run alone
as ``test-backend_acquisition_4096_part<n>``. A part makes every check of the
testbench except the two limits that apply to the whole measurement, the 98 %
of bursts acquired and the one frequency miss allowed per thousand records,
and prints its counts instead. ``dv/backend/combine_acquisition.py``
then sums the counts of the eight parts and checks the sums against these
limits and against at least 500 noise bursts. It fails when a part is
missing, has failed or shares its seed with another part.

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

End-to-end tests
================

The end-to-end tests send bursts built by the frame generator through the
whole block and compare the records in host memory with what was sent and
with the records of the bit-true model. The model is fed with every ADC word
the block accepts and configured at the same word boundaries, including the
writes a case makes in mid-traffic. Each test runs one case, described in
``dv/tests/cases/e2e_<case>.txt`` and written by ``dv/top/make_cases.py``. The
ADC words are rebuilt from the case's fixed seed on every run and must match
the SHA-256 recorded in the description. All cases share one simulation model.

===================  ==============================================================
Test                 Case
===================  ==============================================================
``e2e``              Four channels, ten bursts before and four after a reset in
                     mid-traffic, a codeword with four byte errors, SLVERR on a
                     payload write and on a header write
``e2e_channels``     All sixteen channels, each on its own raster centre, two
                     bursts of 1 to 8 bytes each, the first ones overlapping in time
``e2e_faults``       Four channels at once: a channel disabled in its payload and
                     enabled again, a channel retuned in its payload, a frame
                     that fades after its header and is aborted by the next burst
                     start, and a one-slot ring that the host keeps, so that the
                     next frame is dropped
``e2e_stall``        One channel, three bursts of 1 byte while the memory holds
                     back every write response, so that the third frame's open
                     finds the channel's two record banks taken and the DMA stops
                     taking record tokens until the responses come
===================  ==============================================================

The signals lie 24 to 28 dB Es/N0 above noise with a random timing phase,
a random carrier phase and frequency offsets of up to 500 Hz. The first burst
of a channel starts 100 to 130 periods after the enable, which puts its ramp at the
matched filter just after the burst detector's warm-up of 128 samples, and the
frames are short (1 to 30 bytes), so a case runs for 7 to 13 million cycles.

In ``e2e`` the block is reset with a frame locked and still being received,
and an APB read and an ADC word come in the first cycle after the reset. The
software then clears the sequence words, programs the same rings again and
receives four more bursts. In ``e2e_faults`` the bridge time is cut to 64
samples so that a burst can start inside a short frame. The disable, the
retune and the enable are written between two ADC words, as the model applies
them there. The channel that was disabled is enabled again after its burst
and receives a new burst after its warm-up, and the retuned channel receives a
burst on its new raster centre. The retune comes early in the payload on the
air, because only the symbols sent after it are lost. A first placement near
the end of the payload garbled only two parity bytes, which the decoder
corrected, so the record was complete and good.

Records are paired with the sent frames of their channel by the header fields
(length, type and sequence), and among frames with the same fields by the
payload. A sent frame with no record is reported as lost, a record that
matches an already paired frame as a duplicate, and one that matches no frame
as unexpected, so one missing record does not show up as differences in the
records after it. The records of the model are paired with the block's records
by the time stamp and the header fields in the same way.

==============================  ==============================================
Check                           Expected value from
==============================  ==============================================
Every header byte and the       The bit-true model's record (the data error
payload                         bit and the header error slot excepted, since
                                the model has no memory errors)
Counters, summed over every     The model's counters, and from the frames as
read                            the frame accounting table gives them: locks,
                                records, ring-full drops, aborts, failed
                                codewords and bus errors, no overrun, at least
                                one burst start per frame, all zero after the
                                reset
Header fields, channel,         The sent frame
reserved zero
Payload                         The sent payload, or for the failed codeword
                                the received bytes uncorrected, and never the
                                sent data. An aborted record holds only whole
                                sent codewords (none for these frames).
Status and failed codewords     Complete with bit 3 and the failed codeword
                                map for the corrupted and the retuned frame,
                                aborted for the disabled and the faded frame,
                                bit 2 for the payload write error
Frequency                       The sent offset, within 150 Hz (a gross check
                                against a wrong sign or branch)
Time stamp                      The period whose matched-filter output is
                                centred on the last sync symbol, from the
                                front-end delay, one period either side
Record sequence and order       Numbers from 1 per channel after each reset,
                                records in ring order and in the order the
                                frames were sent, none twice
Accounting bound                Every frame ends in a record (header answered)
                                or a counted drop (seen in a ``CNT_RING_FULL``
                                read, one poll later at most) within the bound
                                given below
Header write error              The slot is answered in ``RING_DONE`` without
                                the sequence number, ``HDR_ERR`` and
                                ``HDR_ERR_SEQ`` hold its channel, index and
                                number, ``IRQ_STATUS.HEADER_ERROR`` is raised
Slot ownership                  No beat in a slot the host holds. The host
                                frees consumed slots 30,000 cycles late, and
                                keeps the one-slot ring of ``e2e_faults`` for
                                the whole frame that is dropped.
End state                       ``DMA_STATUS.IDLE`` set and ``RING_ALLOC``
                                equal to ``RING_DONE`` on every ring
==============================  ==============================================

The Interface specification bounds the time to a record or a drop by 3,600
cycles after the matched filter emits the last sample of the frame's last
symbol, plus 12 times the longest stall of the AXI slave. The tests take that
sample as the matched-filter output two samples after the centre of the last
symbol, rounded up to the sample grid, which is the sample that lets the
timing unit interpolate the symbol. With the memory's stalls of up to 1,440
cycles the bound is 20,880 cycles after it, and the records of ``e2e`` and
``e2e_channels`` were answered 552 to 3,205 cycles after that sample. Aborted
and dropped frames end before their symbol count, so the bound is loose for
them. In ``e2e_stall`` the time the responses are held back is added to the
bound of every frame whose bound falls after the hold begins.

A coverage build of ``e2e_faults`` hits the cover points
``cover_burst_start_in_frame``, ``cover_frame_abort`` and
``cover_ring_full_drop`` of ``lrx_backend``, and one of ``e2e_stall`` hits
``cover_record_stall`` (the DMA holds its ready low for 175,457 cycles).

A payload overrun close is not driven at the top level. With frames of one
codeword a channel's next frame is refused until its last record has been
closed, so neither a busy half nor a full job queue can occur. The job queue
fills only with frames of two codewords (250 bytes or more, 25 million
cycles) on at least nine channels, and a busy half needs three codewords in
one frame. Both run far beyond a few minutes at the top level and are left to
the payload unit test.

Design review cases
===================

The Design review document names, for every review case, the test that covers
it. At the top level ``test-e2e`` covers case 4 in part (one payload and one
header error response on different channels) and case 11 (a reset with
records in four rings, then new records into the same rings, numbered from 1).

Layout
======

``make pnr`` takes the netlist of ``make synth`` through the OpenROAD flow on
ASAP7 at 2,778 ps with the slow (WC) and fast (BC) corners. On the release
RTL it placed 650,108 standard cells and 14 macros against 471,516 cells from
synthesis, 38 % more. The table sorts the added cells by kind. The counts
come from the flow's step logs (``build/pnr/logs``) and, where the logs give
no total, from the instance names of the routed netlist and the cell masters
of the final DEF, which tell each repair's buffers apart (``hold``,
``rebuffer``, ``clkbuf``, ``input``, ``output``, ``load_slew``).

====================================  ========  ============================================
Kind                                  Cells     Where they come from
====================================  ========  ============================================
Hold buffers                          126,838   104,656 after clock tree synthesis for
                                                90,238 endpoints, 21,537 after global
                                                routing for 15,376, and 645 after detailed
                                                routing for 3
Setup repair buffers and inverters     25,234   timing-driven global placement and the
                                                setup repair after clock tree synthesis
Gates remapped by setup repair            603
Tap and end cells                      23,243   14,089 taps and the row-end cells
Clock tree buffers                      4,037   clock tree synthesis
Port buffers                              402   183 on inputs and 219 on outputs
Slew repair buffers                       174
====================================  ========  ============================================

The sum of the rows exceeds the placed total by 1,939 cells, because the
repairs also removed buffers of the synthesized netlist (4,098 by their logs)
and replaced the gates they remapped. Hold repair is nearly three quarters of
the growth, and almost all of it sits between registers. The clock
uncertainty of 50 ps applies to hold at the fast corner as well, and the
short paths between neighbouring registers do not cover it, so most register
inputs fed straight from another register get a buffer or two. The port
budgets allow for the parent's clock insertion (the constraints say why), so
the input paths carry only 276 hold buffers in chains behind the input
buffers, where release 1.0 gave each input path some 400 ps of them.

Float study of two-antenna diversity
====================================

Before the RTL of the second antenna runs, we measure with the float model
what the second antenna buys and what a poor one costs. ``make
float-diversity-study`` runs ``dv/pymodel/diversity_study.py`` on every core
and writes its log to ``build/float_diversity/study.log``. It is a plain
target and not a test, so ``make test`` does not run it, and its figures are
not limits. The run took 20 minutes on the shared 8-core machine at a load
average of about 20 (42 minutes of processor time), which suggests about 6
minutes on an idle machine.

Every burst is set up as in the search for the single-antenna SER point: a
1,000-byte frame, an offset of +500 or -500 Hz, a uniform random timing phase,
carrier phase and ramp phase, 100 noise symbols ahead of the ramp,
``RAMP_DELTA`` 0x4C0, no squelch, and the stream of the latest burst start
before the sync word. Antenna B receives the same burst with its own carrier
phase and independent noise. Es/N0 is given per antenna, and the signal is 100
LSB per unit symbol amplitude at the channel-filter boundary, so that the
floors lie where the floor minimum of the weight rule expects them. Without
fading, burst ``n`` has the same frame, phases and antenna A noise in every
column, so two columns differ only by what antenna B adds. With one antenna
the bursts are those of the single-antenna search.

A cell gives the symbol error rate over the bursts that were found and did
not slip, counted from the first sync symbol to the end of the frame. The
bursts that the burst detector missed (m) and those that slipped (s) follow in
parentheses. Each point holds at least 2 x 10^5 counted symbols without fading
and 4 x 10^5 with fading. A point also ends at twice the bursts that its
symbols need, which cut the single antenna with fading at 12 dB to 2.9 x 10^5.

==========  ============  ============  ============  ============  ============  ============
Es/N0 (dB)  One antenna   Two equal     B noise       B 20 dB       B 36 dB       B enabled,
                          branches      only          noisier       noisier       zero input
==========  ============  ============  ============  ============  ============  ============
12          1.87e-1       4.01e-2       1.96e-1       1.93e-1       1.87e-1       1.87e-1
            (45 m, 7 s)   (10 m)        (46 m, 11 s)  (46 m, 11 s)  (45 m, 7 s)   (45 m, 7 s)
13          1.25e-1       1.90e-2       1.32e-1       1.30e-1       1.25e-1       1.25e-1
            (8 m, 2 s)    (1 m)         (8 m, 5 s)    (8 m, 3 s)    (8 m, 2 s)    (8 m, 2 s)
14          7.28e-2       7.95e-3       7.76e-2       7.64e-2       7.28e-2       7.28e-2
            (1 m)                       (1 m)         (1 m)         (1 m)         (1 m)
15          3.83e-2       2.80e-3       4.02e-2       3.97e-2       3.83e-2       3.83e-2
16          1.84e-2       7.55e-4       1.93e-2       1.89e-2       1.84e-2       1.84e-2
17          7.80e-3       1.88e-4       8.18e-3       7.84e-3       7.80e-3       7.80e-3
18          2.64e-3       2.96e-5       2.78e-3       2.65e-3       2.64e-3       2.64e-3
==========  ============  ============  ============  ============  ============  ============

With independent flat Rayleigh fading, each antenna's signal is multiplied by
its own complex Gaussian gain of unit mean power, drawn once per burst:

==========  ================  ================
Es/N0 (dB)  One antenna       Two antennas
==========  ================  ================
12          9.13e-2           5.66e-2
            (176 m, 8 s)      (86 m, 3 s)
16          4.07e-2           1.76e-2
            (75 m, 8 s)       (15 m, 2 s)
20          2.15e-2           3.00e-3
            (27 m)            (3 m)
24          1.02e-2           1.79e-4
            (10 m)            (1 m)
28          3.60e-3           8.45e-5
            (4 m)
32          5.89e-4           0
            (2 m)
==========  ================  ================

Two equal branches reach an SER of 1e-2 at 13.82 dB per antenna, 2.9 dB
below the single antenna's 16.74 dB. That is close to the 3 dB of the doubled
signal energy, and the differential products lose a little of it to the
noise-times-noise term of each branch. With fading the second antenna moves
the 1e-2 point from about 24 dB to about 17 dB, and at 24 dB it lowers the SER
from 1.0e-2 to 1.8e-4.

A poor antenna B costs little. At 36 dB more noise the floors lie 12 octaves
apart, beyond the cap of 7, and an input at zero has a floor below the floor
minimum. In both cases B is left out of every burst, and the figures equal the
single antenna's exactly because antenna A's noise is the same. At 20 dB more
noise (6.64 octaves) B gets the weight 1/128, or 1/64 in about a third of the
bursts because the rounding edge at 6.5 octaves is near. It gains nothing and
loses about 0.05 dB, since at a low SNR of its own the weak branch's best
weight lies below the noise ratio because of its noise-times-noise term. A
noise-only antenna B has the same floor as A, so it takes full weight and
costs 0.05 to 0.1 dB (1.93e-2 against 1.84e-2 at 16 dB).

Below about 13 dB the burst detector limits reception. The ramp must rise
4.75 octaves above the floor of one antenna, because the detector does not
combine the antennas. With two branches at 12 dB the chain still decodes at
an SER of 4e-2, but 10 of 83 bursts are missed. At the SER point of two
branches the detector missed 1 of 146 bursts.

The SER point of two equal branches is searched as the single-antenna one: a
bisection between 10 and 18 dB over 10 steps of 10^5 symbols, then a check
run of 4 x 10^5 symbols with other noise at the result rounded to 0.01 dB,
which must lie within 0.1 decades of 1e-2. The result is committed in
``dv/tests/cases/ser_point_diversity.txt``:

==================  ==============================================
Field               Value
==================  ==============================================
``es_n0_db``        13.82
``ser``             9.5523e-3 (3,845 errors in 402,520 symbols)
``bursts``          146, of which 1 missed and none slipped
==================  ==============================================

``test-model`` runs the bit-true model at that point on 16 channels with two
equal branches, four times, and requires its SER within 25 % of the float
figure and every burst found. The noise is kept at its level of the
single-antenna point (71 LSB of signal instead of 100). With 3 dB more noise
the squelch, which closes only when both antennas are below
``SQUELCH_CLOSE``, stayed open on 24 of the 64 channels, and they never
armed. The bit-true model gave 9.70e-3 (1,724 errors in 177,664 symbols) with
all 64 bursts found.
