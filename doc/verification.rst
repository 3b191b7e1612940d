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
                              against reedsolo, the worked example, the generated tables, and
                              the adjacent-channel source (its cut pulse, its emission figure,
                              the boundary delay and the block normalization)
``canceller_smoke``           The canceller float study on two bursts at one level (section
                              Canceller float study)
``model``,                    Bit-true model against the float model unit by unit, the
``model_life_cycle``          canceller on one stream, clean frames end to end, RS against
                              reedsolo, burst life cycle on long bursts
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
``canceller``                 ``lrx_canceller`` against the bit-true model on every cycle: each
                              output sample, the victim flags, every saturation event and the
                              reference flags read back at random addresses. The symbol
                              streams are built as the timing unit sends them (the quick
                              replay after the acquisition, real-time tokens after their last
                              support sample, slips, stuffs and squelch bits), and the periods
                              keep the boundary rules that hold while a channel is a victim.
                              The bench also keeps the symbol ring, the block decisions and
                              the clears as the Design specification gives them, so every
                              lane that is not cancelled must equal the delayed input and the
                              first sample after a clear must be the halved input. The cases
                              are random traffic with exponent changes, slips and stuffs at
                              the wrap of the period index, a replayed burst, a source that
                              goes silent, freshly cleared taps on a strong leakage with
                              full-scale blocks, a forced saturation, two victims of one
                              source, a victim named as its own source, a source that becomes
                              a victim, a stopped source stream whose old positions come back
                              into the victim's windows 256 periods later, sources disabled
                              briefly and made a victim and a plain source again under a
                              running victim, retunes of the victim and of the source, both
                              antennas with a source that lacks antenna B, settings written
                              while enabled, a rise at the end of a victim's warm-up, a reset
                              in mid-traffic and every enable clear, where the unit must be a
                              wire. A case fails when a count it was written for stays at
                              zero (see Canceller unit test)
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
``backend_cancel``,           The back end with the interference canceller, victims beside
``backend_cancel_*``          their adjacent-channel sources, every record against the bit-true
                              model: sources at L1 and L1 + 10 dB with cancellation off and
                              on, back-to-back victim frames, silent sources, a source disabled
                              and phase increments written in mid-frame, a source that becomes
                              a victim, and eight pairs on all sixteen channels (section
                              Canceller tests). A victim's frame frequency is only reported
``regs_unit``                 ``lrx_regs`` alone: write-one-to-clear of ``IRQ_STATUS`` with an
                              event in the clearing access, refused ring register writes
                              (size above the limit, unaligned base, DMA enabled or not
                              idle), read-to-clear of a counter with events in the
                              setup and access cycles of the read, the canceller
                              registers (reset values, fields and strobes, sticky
                              ``CANCEL_STATUS`` bits with a saturation before, in and
                              after the clearing access), the retune pulse of each
                              channel's ``PHASE_INC`` write, accesses in the first
                              cycle after a reset of five cycles and of one cycle (the
                              latter with canceller pairings set), unaligned addresses next to registers of
                              every block, and ring register writes with partial strobes
                              (section Register test)
``regs``, ``e2e``,            ``lrx_top``: registers, and bursts from ADC words to records
``e2e_stall``                 compared with the model and with what was sent, on all
                              sixteen channels at once with a reset in mid-traffic and the
                              error paths of the frame accounting, and through a long stall
                              of the write responses. These cases leave antenna B at its
                              reset value (disabled) and drive unrelated words on it.
                              ``regs`` adds ``ANT_ENABLE`` (reset value, strobed writes,
                              a read in the first cycle after reset), ``CANCEL_CTRL`` and
                              ``CANCEL_STEP`` in the same way, and a full-scale tone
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
``e2e_cancel``,               ``lrx_top`` with the interference canceller: a source at L1
``e2e_cancel_long``           between a victim 25 kHz below it (antenna A) and one 25 kHz
                              above it (both antennas on the pair), every record against the
                              model fed the same words and the same ``CANCEL_CTRL``,
                              ``CANCEL_STEP`` and ``PHASE_INC`` writes, status bit 6, time
                              stamps, victim frames that the model without cancellation
                              loses, ``CANCEL_STATUS``, a reset while the source sends and a
                              read of ``CANCEL_CTRL`` in the first cycle after it.
                              ``e2e_cancel_long`` adds the reset value of ``CANCEL_STEP``, a
                              reset on noise alone and a ``CANCEL_CTRL`` write while the
                              channel is enabled, and is not part of ``make test``
``burst_detect``              The ``enable_at_start`` scenario disables B at one burst and
(``enable_at_start``)         enables it at the next on every channel, each at a cycle from
                              8 before to 23 after the ``i_valid`` cycle of the firing
                              sample, which the reference finds ahead of the run. The
                              enables a sample sees are those held from its ``i_valid``
                              cycle to its evaluation 6 cycles later, so a disable up to the
                              evaluation leaves A alone, a later one keeps both with the
                              floors' shift, and a new B, never warm, leaves A alone. The
                              next burst must use the new enables, with B warm again
``burst_detect``              The scenario and its counts are given in the Design
(``lock_race``)               specification, section Burst detector. It fails on the
                              detector that fired on ``armed`` from before the sample and
                              had no ``i_header_due``, which starts 32 bursts there instead
                              of 24. Eight fall on the ramps of frames that lock, and the
                              late fires come on the first waiting sample. We ran it on
                              that detector before the mend
``frame_sync``,               Beside the tokens, the events and the searching and open state
``frame_sync_directed``       against their own reference, ``o_header_due`` of every channel
(``o_header_due``)            is compared in every cycle with the bit-true frame sync, which
                              takes the same decisions and must raise the same events. The
                              bit of a decision is due from the cycle after its control
                              stage, 8 pipeline moves after the decision was taken, and a
                              disabled channel must read 0 from the cycle after its disable.
                              The ``header_due`` case makes every symbol a candidate, so on
                              each of its eight channels the bit stays up over failed checks
                              whose next candidate is due one decision later, and is cleared
                              by a failed check and by the lock, and on four of them by a
                              burst start taken while it is up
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

The requirements aim ``make ci`` at half an hour on the 8-core build machine,
and at 90 minutes on a machine restricted to two cores.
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
  test's time in the same table, except that the rows of one test take turns:
  the first row of every test starts before the second row of any, so that
  the later rows find the first row's objects in the compile cache described
  below. A row with a line of its own in the table starts by that line
  alone. These are the proofs and M53, which survives with its waiver and so
  runs its whole test. On two cores M53 had started as the third canceller
  row and ran alone for the last two minutes. Rows print in table order. Each row has
  ``TEST_TIMEOUT`` (one hour), as a test has.
* The back-end tests share one model per set of simulator flags
  (``build/backend_sim/<hash>``), as the chain tests already did, so the plain
  and the coverage model of one run are built side by side and neither is
  taken for the other. The six ``fe_*`` tests now share one model
  (``build/fe_sim/<hash>``) instead of building the same model six times.
* ``regs``, ``fe_timestamp_records`` and ``e2e_antenna_enable`` run
  ``lrx_top`` with the same flags as the e2e tests, so each links its own
  test bench against the e2e model (``build/e2e_sim/<hash>``, under its lock)
  with ``scripts/vl_link.mk`` instead of building ``lrx_top`` again. The test
  bench files are compiled with the flags of that folder, so the executable
  runs the same model. ``regs`` printed the same log, line for line, from
  both builds. ``frame_sync`` and ``frame_sync_directed`` share one model
  (``build/frame_sync_sim/<hash>``), built by whichever of them takes its
  lock first, and ``frame_sync_directed`` links its own bench against it in
  the same way. Both printed the same logs as from their own builds. With
  the model built, ``frame_sync_directed`` took 5 processor seconds for its
  link and run, where its own build had taken 16.
* ``timing`` and ``matched_filter`` compiled with ``-std=c++20``, which gave
  the run-time library two more sets of flags. They now use the compiler's
  default standard, take the library from the cache, and printed the same
  logs (``matched_filter`` hit the same coverage points).
* Every Verilator build compiles through ccache, with its cache in
  ``build/ccache``. The run-time library, which every build compiles, is then
  compiled once per set of flags, and the fault rows, each in its own copy of
  the tree, reuse the test benches, reference models and every model file
  that their fault leaves unchanged (Compile cache below). ``make OBJCACHE=``
  compiles everything afresh.
* A fault row stops its test at the first line that already makes it a kill
  (a ``FAIL`` line, a failed assertion or ``%Fatal``), because the tests that
  loop over their scenarios (``burst_detect``, ``timing``, ``dma_issue``)
  would otherwise run every scenario after the first failure. The log ends
  with ``mutants: stopped at the first failure``. A build error never stops a
  row early, so a fault that does not build is still reported as such.
* ``make ci`` runs ``FORMAL_CI_JOBS`` proofs at once: four, or half the
  processors on a machine with fewer than eight.
* The runner takes each test's processor time (user and system seconds of its
  make and of every process below it) from the operating system when the test
  ends, and writes it to ``build/test_durations.txt`` with the wall time as a
  comment. Processor seconds hardly depend on the load of the machine, so the
  start order taken from them stays the same from run to run.
* The plain back-end model compiles its per-cycle code at ``-O2``
  (``BACKEND_VL_FLAGS`` in ``dv/top/backend_common.mk``), and so do both
  builds of the end-to-end model (``E2E_VL_FLAGS`` in ``dv/top/e2e.mk``).
  Every other model compiles at ``-O1``. These models run the long back-end
  measurements and the end-to-end cases, each of a million cycles or more,
  and the measurement below shows that ``-O2`` pays for its longer build
  there. The ``regs`` test took 292 processor seconds with its ``-O2``
  build of the end-to-end model. No fault row uses these models.
* The plain back-end model keeps its loops over the sixteen channels rolled
  (``--unroll-count 8``, as in the coverage builds), and its build reads
  ``dv/sim_settings.vlt``, which makes the simulator sample only the one
  entry of the canceller's 32 KB input shadow that its delay-line assertion
  reads, instead of copying the whole shadow at every evaluation. With the
  canceller the unrolled model no longer fitted a core's 512 KB second-level
  cache. ``backend_acquisition_diversity`` took 716 processor seconds before
  and 343 after, with the same log, and the coverage data of
  ``backend_cancel`` and ``backend_erasure`` stayed the same. A fault
  planted in a copy of the delay line fired the assertion 32 times with and
  without the file.
* The plain end-to-end model keeps its loops rolled as well, and both
  end-to-end builds read ``dv/sim_settings.vlt`` (``E2E_VL_FLAGS`` in
  ``dv/top/e2e.mk``). We built the plain model three ways, with the loops
  unrolled as before, rolled, and rolled with the settings file, and ran
  the simulation of ``make test-e2e_cancel`` (10,637,303 cycles) in the
  three side by side on the shared machine. It took 464, 346 and 315
  processor seconds, and the three logs are the same line for line.
  ``e2e_diversity_weights`` and ``e2e_diversity_noisy`` printed the same
  logs in the rolled model with the settings file as in the last CI run.
  The builds took 250, 212 and 211 processor seconds with one build job. In
  the coverage build, which already kept its loops rolled, the settings
  file made no difference: ``e2e_stall`` took 381 s without it and 389 s
  with it, with the same log and byte for byte the same coverage file. It
  is read there too, so that both builds come from one rule.
* Both builds of the canceller unit test read ``dv/sim_settings.vlt`` too.
  Eight of its cases on both seeds (16 runs of the plain model, one after
  the other and each build in turn) took 122.9 processor seconds without
  the file and 108.8 with it, with the same logs. Rolling the loops as well
  gave 108.8 again, so the unit's plain build keeps the default. In the
  coverage build five cases gave the same logs and byte for byte the same
  coverage files with and without the file, in the same time.
* The plain back-end model is compiled with profile feedback
  (``dv/top/backend_common.mk``). Its rule builds the model with
  ``-fprofile-generate``, runs the first ``BACKEND_PROFILE_CYCLES``
  (1,000,000) cycles of the ``accuracy`` case and builds the model again
  with ``-fprofile-use`` from the profile of that run, which fails the build
  if the run does not reach its stop. The profile changes only how the
  compiler lays out and optimizes the code. We ran the first 3,000,000
  cycles of four measurement cases in the model built as before, in the
  model built by the new rule and in one trained on three other cases as
  well, the three side by side (user seconds):

  ====================  ==========  ==================  =====================
  Case                  Before      Profile of          Profile of
                                    ``accuracy``        four cases
  ====================  ==========  ==================  =====================
  ``latency_loaded``    58.9        54.4                56.9
  ``latency_realtime``  82.7        74.0                72.7
  ``load``              64.8        58.6                62.5
  ``acquisition``       58.7        52.4                54.9
  ====================  ==========  ==================  =====================

  The logs of each case are the same in all three models, and ``make
  test-backend_accuracy`` and ``make test-backend_accuracy_diversity``
  printed the same logs in the new model as in the last CI run. Shorter
  pairs of 1,000,000 cycles scattered from 5 % more to 18 % less, so we take
  the gain as about a tenth.
  The training on four cases gained no more and stays out. The rule takes
  171 processor seconds without the compile cache, both builds and the
  profile run included, against 71 for the single build before, on the
  quiet machine. The plain measurements simulate for about 4,000 processor
  seconds, so the rule saves about 300 net.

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
``backend_accuracy`` (one 996-byte frame per channel, whose failed codewords
gave 35,139 symbols against the 2 x 10^4 that ``check_accuracy.py``
requires), ``backend_acquisition``
(512 bursts and 512 noise windows), ``backend_latency``,
``backend_latency_loaded`` and ``backend_load``, each at the size the
specification states. ``backend_acquisition`` and ``backend_latency_loaded``
have a coverage instance, ``cover-<name>`` in their fragments: the same
scenario in the coverage build, ended after its first
``BACKEND_COVER_CYCLES`` (3,000,000) cycles with the harness's ``+stop``
knob, which still writes the coverage data. An instance passes when no check
of the harness and no assertion failed up to that cycle. The figures
themselves are checked only by the full-size run. The instances build their
cases in ``build/<test>_cover``.

The instances ran for 4,000,000 cycles until we compared their coverage
files point by point (every line, branch and cover point of every hierarchy,
as the coverage build writes them). We ran both instances in the coverage
build for 4,000,000, 3,000,000 and 2,000,000 cycles. At 3,000,000 the two
files together hit exactly the 1,741 of 1,925 points that they hit at
4,000,000, so the merged coverage of ``make test COVERAGE=1`` cannot change.
At 2,000,000 they missed 18 of them, mostly the pointer wraps of the DMA's
issue queues. At 2,500,000 they hit all 1,741 again, but we kept 3,000,000,
a million cycles above a count that loses points, so that a small change of
the scenarios or the RTL does not drop a branch unnoticed (``coverage-check``
fails on a lost cover point, but not on a lost branch while the total stays
above 90 %). The simulation took 124 and 115 processor seconds (acquisition
and loaded latency) at 3,000,000 against 184 and 176 at 4,000,000.

``backend_accuracy``, ``backend_load`` and ``backend_latency`` had instances
of their own too, which took 235, 230 and 495 processor seconds (user time of
``make cover-<name>``, its case generation included). We ran all
five instances and the thirteen instrumented back-end tests (15 runs) in the
coverage build and merged their data as ``coverage-check`` does. The
instrumented tests with the instances of acquisition and loaded latency hit
exactly the lines, branches and cover points that all of them hit (3,507 of
3,592 lines, 1,707 of 1,796 branches and 22 cover points of the back-end
testbench). Any other pair, or a single instance, loses one to four
branches: the pointer wraps of two FIFO instances and an ``else`` arm in
the RS decoder's BM stage. The three instances were dropped, so ``make
test COVERAGE=1`` writes the same back-end coverage for 960 processor
seconds less. A branch point belongs to its hierarchy, so no other
testbench could make up one that a back-end run stopped hitting.

``burst_detect`` is in ``UNINSTRUMENTED_TESTS`` too. It has 41 runs (14
scenarios at two seeds and 13 noise and burst runs). Before ``lock_race``
was added its 39 runs took 330 to 385 processor seconds in the plain build
(two measurements, see Cost of builds and simulations) and about 517 in the
coverage build, and ``lock_race`` adds about 10 seconds a seed.
``cover-burst_detect`` runs five of its 14 scenarios (``antenna_enable``,
``bridge``, ``diversity``, ``lock_race`` and ``weights_cap``) once (seed 1)
in the coverage build, and each run writes its own file
(``burst_detect_<scenario>_seed1.dat``). Merged as ``coverage-check`` merges
them, the five files hit the same 118 of the unit's 121 line and branch
points as all 14 scenarios at seed 1, and all eight cover points. The three
points that no scenario hits are the ones missed before ``lock_race`` was
added, and ``lock_race`` is the only scenario that hits
``cover_rise_at_open`` and ``cover_wait_for_header``. Earlier, with 13
scenarios, the four runs took 18.4 processor seconds in the coverage build
and the nine left out 31.2 (one set, model built), and the instance in a CI
run took 60 with its build. The full test writes one file per run whenever
it runs with coverage.

The two-antenna end-to-end cases (``e2e_diversity``,
``e2e_diversity_noisy``, ``e2e_diversity_off``, ``e2e_diversity_isolation``
and ``e2e_diversity_weights``) and ``e2e_antenna_enable`` run in the plain
build with no coverage instance, which runs them about twice as fast. The
two-antenna lanes they reach are also reached by the instrumented
``e2e_erasure`` run, which has both antennas on two of its channels, and by
the front-end, burst detector and back-end tests with both antennas. The
coverage of a whole ``make ci`` run with them in the plain build is given
under Measured times.

``e2e_cancel`` runs in the plain build with no coverage instance as well, so
that it stays near 300 processor seconds. No instrumented end-to-end run
reaches the canceller's lanes, so their coverage must come from the
canceller's own tests.

``canceller`` runs its 17 cases on two seeds in the plain build, and its
coverage instance ``cover-canceller`` ran every case once more on seed 1 in
the coverage build. The instance now runs four of them, ``shared``,
``source_return``, ``random`` and ``retune``. In the coverage files of a
``.ci/run`` at 52dfe40 these four hit all 485 points that the 17 hit
(``shared`` alone 477), and the whole run's data merged without the other
13 files hits the same 11,859 points with the same summary and every cover
point. The 13 runs took about 6 processor seconds each in the coverage
build.

Ten of the record-level and canceller back-end tests run in the plain
build as well: ``backend_cancel``, ``backend_cancel_back_to_back``,
``backend_cancel_silent``, ``backend_cancel_pairs``,
``backend_erasure_noisy``, ``backend_offset``, ``backend_drift``,
``backend_antenna_switch``, ``backend_back_to_back`` and
``backend_false_sync``. With their files and those of the changes above
left out (28 of the 94 files of the run at 52dfe40), the merged data still
hits the same 11,859 points with the same summary and every cover point.
Each of the other eight instrumented back-end tests hits points that no
other test hits (``backend_cancel_retune`` 15, ``backend_overrun`` 11,
``backend_ring_full`` 4, ``backend_abort`` and ``backend_erasure`` 2, and
``backend_rs_errors``, ``backend_diversity`` and ``backend_dead_antenna``
1), so they stay in the coverage build. The ten took 393 processor seconds
in the coverage build in that run and 287 in the plain build with the
model built, three at a time on the quieter machine, where each printed the
same log as in that run.

``fe_timestamp_records`` runs in the plain build with no coverage instance.
It links the plain end-to-end model, which the two-antenna cases build
anyway. We merged the coverage files of the last CI run without its file and
compared the summary of every file and the lines, branches and cover points
hit with those of the whole run (4,331 of 4,370 lines, 21,177 of 21,935
branches and all 27 cover points). They are the same. It took 131 processor
seconds in the plain build after ``make e2e-sim``, against 314 in the
coverage build in the last CI run.

``e2e_reset_pulse``, ``e2e_gap_in_frame`` and ``e2e_late_end`` run in the
plain build as well, with no coverage instance. We merged the coverage files
of a ``.ci/run`` at 52dfe40 (the tests and RTL of this change) without their
three files and compared the result with the whole run's. The same 11,859
points of every hierarchy are hit, the summary is the same (5,310 of 5,350
lines, 25,079 of 26,095 branches) and every cover point is hit, and only the
counts differ. The three took 314, 245 and 312 processor seconds in the
coverage build in that run. ``e2e_rise_at_lock`` stays in the coverage
build, because without it the ``lrx_top`` hierarchy loses the cover points
``cover_rise_at_open`` and ``cover_wait_for_header`` of the burst detector,
which the summary counts as three branches. Without ``e2e_stall``, ``e2e``, ``e2e_erasure`` or
``regs`` branches or lines are lost too.

The other fe tests and the chain tests stay in the coverage build, although
most of them add nothing to the merged coverage either. The same comparison
gives the whole run's summary without six of the seven fe tests and without
``chain_clean``, ``chain_offset``, ``chain_latency`` and ``chain_load``. It
holds with ``fe_antennas`` and the five short chain tests in the coverage
build. Without any fe test, or with ``chain_warmup`` as the only chain test,
branches are lost, because the summary counts the branches of each hierarchy
apart and the two benches have their own. Running the others in the plain build would need a plain model of
each bench as well, and that build costs about what the faster runs save.
The figures are processor seconds. ``chain_latency`` took 121 in the plain
build with the model's build and 71 without it, so the plain chain model
costs about 50, and ``fe_adjacent`` took 56 and 16, so the plain front-end
model costs about 40. With the model built, ``chain_latency`` ran in 71 in
the plain build and 119 in the coverage build, and ``chain_load`` in 23 and
45. ``chain_offset`` and ``chain_clean`` took 16 and 14 in the plain build,
most of it in the Python case generation, against 19 and 15 with coverage in
the last CI run. We did not measure the fe tests' runs in the coverage build
with the model built.

The harnesses of ``timing``, ``rs_decoder``, ``frame_sync`` and
``frame_sync_directed`` write no coverage data, so their coverage builds
gave nothing. They are in ``UNINSTRUMENTED_TESTS`` with no coverage instance,
as are ``model``, ``model_life_cycle``, ``framegen`` and ``canceller_smoke``,
which simulate no RTL.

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

Savings of the shared builds and the fault runner
-------------------------------------------------

The machine was shared with the other branches' work while we measured these
(load average 10 to 45 on 8 cores), so wall times are two to five times what
an idle machine gives. Each pair below ran side by side under the same load,
and we compare processor (user) seconds, which the load disturbs far less.

=========================================  ============  ============
Item (plain build unless noted)            Before        After
=========================================  ============  ============
``lrx_top`` with the ``regs`` test bench   162 s build   4.4 s link
                                                         against the
                                                         e2e model
``regs`` simulation, 1,647,038 cycles      59 s          62 to 66 s,
                                                         same log
``fifo`` build, compile cache empty, then  23.2 s        2.3 s
filled by the first build
Verilator's run-time library, three        15.3 s        from the
files compiled in every build                            cache
One 12 MB model file of the back-end       15.8 s        0.5 s
model                                                    (preprocessing)
Back-end model build, cache empty          119.5 s       127.8 s
Fault rows M09 and M37 (``burst_detect``)  591 s, 647 s  96 s, 92 s
                                           wall          wall
Fault rows M01, M06, M24, M27 and M28      250 s, 200 s  165 s, 105 s
(``frontend``, cache empty at the start)   wall          wall
=========================================  ============  ============

Both ``burst_detect`` rows are killed in their first scenarios, and before
this change the test still ran its 39 scenarios to the end. The two ``regs``
rows M03 and M10, run in turn with an empty cache, took 307 s together. The
second of them compiled one of its 32 files and took the other 31 from the
cache, so the rows of a test after its first mostly pay for preprocessing,
linking and their simulation. ``make ci`` has three ``lrx_top`` builds fewer
(``regs``, ``fe_timestamp_records`` and ``e2e_antenna_enable``, all in the
coverage build, where ``make test-regs`` took 613 processor seconds, most of
them for the build), and every build after the first of its flags takes the
run-time library from the cache.

We also measured the compiler's and Verilator's optimization levels on the
back-end model (``make backend-sim``, then the first 1,000,000 cycles of
``latency_loaded``). Each variant ran beside a run of the ``-CFLAGS -O1``
build, whose time in the same pair is given too. The builds
did not run side by side (the ``-O1`` build ran first, on a quieter machine),
so their times show only the size of the difference:

===================================  ========  =========  ===========
Flags                                Build     1,000,000  ``-O1`` in
                                                cycles     the pair
===================================  ========  =========  ===========
``-CFLAGS -O1`` (before)             122 s
``-CFLAGS -O2``                      274 s     22.3 s     25.0 s
``-CFLAGS -O3``                      298 s     23.3 s     25.0 s
Verilator ``-O3``                    143 s     30.1 s     32.9 s
Test bench at ``-O2`` instead of     141 s     29.6 s     30.3 s
``-Os``
===================================  ========  =========  ===========

``-CFLAGS -O2`` makes the simulation about 10 % faster and the build more
than twice as long. Five plain back-end cases (``accuracy``, ``acquisition``,
``load``, ``latency_realtime`` and ``latency_all16``, 12.7 to 20.3 million
cycles) took 312 to 578 processor seconds each here, so the plain back-end
tests simulate for roughly 6,000 s and would save about 600 s. The plain and
coverage builds of the back-end model would cost about 300 s more, and the
unit tests and the e2e model would pay for their own longer builds, so
``-O1`` stays for the model's code that runs every cycle. ``-O2`` for the
plain back-end model alone was measured later and is now used (see Cost of
builds and simulations below). Verilator's ``-O3`` gave about 8 % for a 17 % longer build. Its optimizations
remove and merge variables, and we did not check that the random initial
values of ``--x-initial unique`` stay the same, so we left it out rather than
risk the states the tests passed with. The test benches were compiled at
``-Os`` (Verilator's ``OPT_FAST`` came after ``-CFLAGS`` in their rule), and
``-O2`` gains nothing there, because the model's own code dominates.

The model's run-once code (Verilator's ``__Slow`` files: construction,
initial values and the coverage points) is now compiled at ``-O0`` and
everything else at ``-O1`` (``VL_MAKE_OPT`` in the Makefile, passed to
Verilator's make as ``OPT_SLOW``, ``OPT_FAST`` and ``OPT_GLOBAL``), where
``-CFLAGS -O1`` compiled all of it at ``-O1`` before. The test benches are
therefore compiled at ``-O1`` instead of ``-Os``. The coverage build of the
back-end model took 136 processor seconds instead of 214, built side by
side. Two runs of the first 1,000,000 cycles of ``latency_loaded`` in each
build gave 50.7 s and 46.4 s against 49.6 s and 50.2 s, the same log and
byte for byte the same coverage data.

The three ``timing`` rows M05, M35 and M38 with the two ``dma_issue`` rows
M13 and M14 took 221 processor seconds against 352. The twelve rows that we
ran both ways took 482 s after the change against 1,193 s before.

We could not run ``make ci`` on a quiet machine after these changes, on 8
cores or on 2, so the figures below are an estimate and not a measurement.
The estimate takes each test's processor time as 0.42 of its line in
``scripts/test_durations.txt`` (the ratio of the plain processor times of
single tests, given under Measured times, to their lines there), schedules the tests and rows longest first on the slots as
``make ci`` does, and scales the result so that the run before the change
comes out at the 2,540 s measured. The proofs count as 1,160 processor
seconds (four at a time for the 290 s of the latest run). The longest of
them, ``make formal-lrx_job_queue``, took 224 processor seconds here, which
fits that figure. The fault table's proofs are heavier than the ratio makes
them (M29 and M40 took 1,016 processor seconds together, two jobs each,
against 706 s by the ratio), which the scaling to the measured run absorbs,
since it leaves the savings unchanged:

=======================  ============  ==============  ==============
Run                      Processor     8 cores         2 cores
=======================  ============  ==============  ==============
Before                   20,300 s      42 minutes      169 minutes
                         (estimate)    (measured)      (estimate)
After                    16,500 s      34 minutes      138 minutes
                         (estimate)    (estimate)      (estimate)
=======================  ============  ==============  ==============

Neither aim is met by this estimate: half an hour on 8 cores needs about
14,400 processor seconds, and 90 minutes on 2 cores about 10,800. The tests
take about 11,600 s of the 16,500, and almost all of it is simulation of the
RTL model (a profile of ``e2e`` puts nearly nine tenths of its time in the
model's sequential blocks), at the sizes the tests must keep.

Cost of builds and simulations
------------------------------

We split the cost of the main simulation models into build and run, in the
plain build and with coverage instrumentation (``VL_COVERAGE_FLAGS``). The
figures are processor seconds (user and system) with ``VL_BUILD_JOBS=1``, on
the shared machine at a load average of about 20 on 8 cores. Runs marked as a
set ran side by side, so they compare well. The other figures came from
different moments of the load and show only the size of a difference.

=====================================  ==========  ==========  ===============
Item                                   Plain       Coverage    Note
=====================================  ==========  ==========  ===============
Back-end model build, cache empty      90 s        133 s       ``-O2``: 187 s
Back-end model, first 1,000,000        28.9 s      56.8 s      one set, line
cycles of ``latency_loaded``                                   coverage alone
                                                               53.6 s
The same at ``-O1`` and ``-O2``        27.7 s,                 one set, the
                                       23.8 s                  same log
``lrx_top`` model for the e2e tests,   97 s        135 s       run-time library
build                                                          and bit-true
                                                               model from the
                                                               cache
``regs`` linked to it, then run        2 s, 50 s   3 s, 131 s
(1,647,038 cycles)
``burst_detect`` build, no cache       35 s        39 s
``burst_detect``, 39 runs              385 s       about 517   statistical runs
                                                               318 s plain
``burst_detect`` ``false_start``       20.0 s      29.2 s      one set, line
(``+level=15``)                                                coverage alone
                                                               21.2 s
``fifo`` build and run                 19 s,       2.8 s,      plain build
                                       0.1 s       0.1 s       compiled the
                                                               run-time library
``cordic`` build and run               5.7 s,      2.5 s,      coverage build
                                       1.2 s       1.2 s       wholly from the
                                                               cache
=====================================  ==========  ==========  ===============

Line coverage is what makes the back-end and ``lrx_top`` models slow, about
1.9 to 2.6 times the plain simulation. ``--coverage-user`` adds 6 % in the
back-end model. In ``burst_detect`` it adds 38 %, far more than line coverage
does there, but that model runs only the short coverage instance in ``make
test COVERAGE=1``. Every build that contains cover points keeps
``--coverage-user``, because ``make coverage-check`` requires every cover
point to be hit in the merged data. In the small unit tests the build is
nearly all of the cost, and the compile cache already holds most of it. The
``-O2`` build of the back-end model costs about 100 s more once per run, and
the plain back-end measurements simulate for about 3,700 processor seconds
(0.42 of their lines in ``scripts/test_durations.txt``), so it saves about
400 s net.

``--x-assign unique`` and ``--x-initial unique`` stay. The RTL assigns no X
itself, but Verilator gives each out-of-range select its own random value
(227 such variables in the back-end model), and with ``--x-initial unique``
every register starts from its own random value, which is how the tests check
that the design needs no initial state. Verilator's ``-O3`` stays out, for
the reason given above.

The unit tests alone (``make test COVERAGE=1 TESTS=<the 27 unit tests>
TEST_JOBS=3 VL_BUILD_JOBS=1``, each time from an empty build folder) took
1,515 processor seconds (661 s wall) before these changes and 1,275 (520 s
wall) after them. ``burst_detect`` went from 555 s to 369 s plus 77 s for its
coverage instance, ``model`` from 203 s to 146 s and ``timing`` from 85 s to
63 s. The coverage data of these runs alone gave 96.8 % of lines, 96.9 % of
branches and 17 of the 27 cover points before, and 97.6 %, 96.9 % and 22
after. The five points left (the errata and conflict points of the Chien
search) were not hit by the unit tests before either. Nothing else in ``make
test COVERAGE=1`` changed its instrumentation. The runs moved to the plain
build wrote no data, except the last run of ``burst_detect``, whose lines,
branches and cover points its coverage instance hits too, so the merged
coverage of a whole run can only have grown. We did not run the whole of it
to measure that.

The model test (``make test-model``, no RTL) took 203 processor seconds, of
which 35 s went to compiling its two programs, each with its own copy of the
ten model files, and about 160 s to the
Python checks of ``dv/pymodel/test_models.py``. Their text parsing, block
quantizing and stimulus writing now use NumPy, and the model objects are
compiled once for both programs. It now takes 151 s and prints the same
results line for line (only the printed run times differ). Most of what is
left is the frame generator's pulse shaping and the Python reference of the
burst detector.

The frame generator now shapes the pulses of all symbols of a burst in one
array operation instead of a loop over the symbols, and adds them in the
same order, so every sample is the same to the last bit. We generated every
scenario of ``dv/tests/cases/backend_scenarios.txt`` with the old and the new
generator and compared the files, and they are equal byte for byte, as are
the cases of ``chain_clean``, ``chain_offset``, ``fe_channels`` and the
ADC words of ``e2e``. The back-end cases of ``make test`` (the coverage
instances' cases included) took 15 processor seconds to generate instead of
64, and ``make test-model`` took 50 instead of 72 with the same output (both
run one after the other on one core, programs built).

Builds in a fresh clone
-----------------------

We measured every simulation build of ``make test COVERAGE=1`` in a fresh
clone with an empty ``build/`` folder, before the changes to the frame
generator and the back-end scenarios described in this document. The builds ran one after another on two cores with
``VL_BUILD_JOBS=2``, with the commands and flags of the tests and one object
cache for all of them, as in ``make ci``. The shared models came first, then
the links, the unit models and the two programs of ``model``. A wrapper
around ``VERILATOR`` took the processor time (user and system) of each call,
Verilation and C++ build together. Other work kept the load average at 10 to
16 on 8 cores.

=====================================  =========  ==========  =================
Build                                  Processor  Of it,      Runs
                                       seconds    Verilator
=====================================  =========  ==========  =================
Back-end model, plain (``-O2``)        147.7      14.0        10 measurements
Back-end model, coverage               90.2       10.4        13 tests, 2
                                                              instances
``lrx_top`` model, plain (``-O2``)     212.1      14.0        5 tests, 2 links
``lrx_top`` model, coverage            265.2      14.9        3 tests, 1 link
Chain model, coverage                  38.4       2.2         9 tests
Front-end model, coverage              32.8       1.3         the fe tests
Three links to the ``lrx_top`` models  7.1                    ``regs`` and two
                                                              plain tests
27 unit models and ``model``           450.6      0.1 to 6.2  one test each
All builds                             1,244.2
=====================================  =========  ==========  =================

A unit model took 3.1 (``fifo_props``) to 33.2 (``dma_props``) processor
seconds, ``timing`` 33.0, ``frontend`` 29.2 for its two models and
``payload`` 28.9. These builds are about 8 % of the 16,000 processor seconds
of ``make ci``. The fault rows build their tests' models again in their own
copies of the tree, and we did not measure those builds here. The four large
models took 715 s, nearly all of it in the C++ compiler.

We then ran the simulations of the unit tests on those models, the commands
of each test without its build (for ``burst_detect`` its 39 runs), one test
at a time on one core. The table gives processor seconds, the build from
above. Apart from ``burst_detect`` and ``frontend`` the build is nearly all
of a unit test's cost: the 25 unit models took 422 s to build and their runs
281 s, 223 of them in ``burst_detect``. We did not measure the runs of the chain, front-end,
back-end and end-to-end tests here, except where the sections on the
back-end tests give them.

==============================  =========  =======  =======
Test                            Flags      Build    Runs
==============================  =========  =======  =======
``burst_detect``                plain      15.9     222.9
``frontend``                    coverage   29.2     17.6
``timing``                      plain      33.0     9.2
``dma_props``                   coverage   33.2     1.1
``payload``                     coverage   28.9     4.9
``matched_filter``              coverage   27.3     1.5
``cover-burst_detect``          coverage   17.9     10.8
``rs_decoder``                  plain      24.8     1.7
``detector_diversity_props``    coverage   21.8     0.8
``dma_issue``                   coverage   20.3     0.0
``timing_weights_props``        coverage   15.8     4.3
``dma``                         coverage   19.3     0.7
``chan_filter_ram``             coverage   18.5     1.3
``frame_sync``                  plain      17.2     0.1
``detector``                    coverage   15.2     1.0
``frame_sync_directed``         plain      15.7     0.1
``timing_replay``               coverage   15.5     0.1
``payload_props``               coverage   14.6     0.9
``detector_stall_props``        coverage   15.0     0.5
``ram``                         coverage   4.4      0.0
``dma_axi_props``               coverage   3.9      0.4
``fifo``                        coverage   4.2      0.0
``cordic``                      coverage   3.6      0.6
``job_queue_props``             coverage   3.4      0.1
``fifo_props``                  coverage   3.1      0.0
All 25                                     421.7    280.8
==============================  =========  =======  =======

The compile cache served 138 of the 478 compiles of the run, in 22 s. The
run-time library was compiled 17 times (54 s), once for each of its five
sets of flags: plain, coverage, the coverage builds with ``--binary``, and
the plain ``timing`` and the coverage ``matched_filter`` builds, which added
``-std=c++20`` then (no longer, see Scheduling). It came from the cache 111
times. A model of more than one
file also builds two precompiled headers of about 80 MB, about 3 s each on
``detector``. The cache of that time kept no headers. ccache keeps them,
compressed (Compile cache below). ``-g`` is
not among Verilator's compiler flags, so ``-g0`` would gain nothing, and we
did not try ``-pipe``.

With ``-j 2`` Verilator joins the model's files into two large ones, one per
build job. The larger of the two took 125 s of the 265 of the coverage
``lrx_top`` model. We built the models with ``--output-groups 0``, which
compiles every file on its own. The plain back-end model then took 87
processor seconds against 137 (the 148 above less its run-time library, which
came from the cache here), the coverage back-end model 89 against 90, the
plain ``lrx_top`` model 139 against 173 (built one after the other)
and the coverage ``lrx_top`` model 218 against 265. A fault row
of ``regs`` recompiled one file of ``lrx_top`` (29 s) where it recompiles one
of the two large files now (46 s). But the first 1,000,000 cycles of
``latency_loaded`` took 15.6 and 14.8 processor seconds in the plain back-end
model built that way against 12.8 and 13.0 in the one built as now, in turns
on one core, presumably because the compiler can no longer inline across the
former files. The plain back-end measurements simulate for about 3,700 s, so
the builds stay as they are. ``regs`` ran as fast in both ``lrx_top`` models (28 to
32 s).

Simulator and compiler settings
-------------------------------

We measured simulator and compiler settings on the three models that simulate
the most cycles in ``make ci``: the coverage build of ``lrx_top`` (about 36
million cycles a run), its plain build (about 40 million) and the plain
back-end model (about 190 million). Each setting was built in its own model
folder and timed on a fixed stretch. For ``lrx_top`` this is the start of the
``e2e_stall`` case, run as ``make test-e2e_stall`` runs it, with a copy of the
test bench that stops at a given cycle (kept outside the repository). For the
back end it is the start of the ``backend_accuracy`` case with the harness's
``+stop`` knob. The figures are user seconds of single runs on the shared
machine, with the number of runs in parentheses where there were more than
two. Runs of one model differed by up to 15 % from each other, so a smaller
difference is not resolved here. Some variants were built with three or four
build jobs instead of two, which changes only how Verilator groups the C++
files.

================================  ===============  ===============  ===============
Setting                           ``lrx_top``      ``lrx_top``      Back end,
                                  coverage,        plain,           plain,
                                  500,000 cycles   2,000,000        2,000,000
                                                   cycles           cycles
================================  ===============  ===============  ===============
Before (``-O2``)                  30.1 to 34.2     33.5 to 39.6     25.7 to 31.6
                                  (6)              (3)              (6)
``OPT_FAST=-O3``                  30.3 to 34.5
                                  (4)
``OPT_FAST=-Os``                                   53.5, 56.9       40.4
``-O2`` without code alignment    31.4, 31.6
Verilator ``-O3``                 34.9
Linked statically                 30.0 to 31.5     35.8, 36.0       29.7, 30.3
                                  (3)
``OPT_GLOBAL=-O2``                32.9, 34.3                        25.8 to 30.1
                                                                    (4)
``OPT_GLOBAL=-O3``                                                  29.7
``--coverage-line`` alone         29.3, 30.0
``--unroll-count 8``              21.2, 23.4
================================  ===============  ===============  ===============

Only ``--unroll-count 8`` made a difference larger than the noise. Verilator
unrolls every loop of up to 64 iterations by default, so a loop over the
sixteen channels becomes sixteen copies of its body, each with its own
counter increments and branches in the coverage build. The per-cycle code of
the coverage model is about 0.9 MB (0.6 MB in the plain model), and the
model's sequential blocks run in every cycle. That is far more than the
512 kB second-level cache of a core on the build machine. A profile of the
coverage model spreads the time evenly over jumps and counter increments in
these blocks, with no hot loop, which is how a simulation looks when
instruction fetch limits it. The counters alone do not explain the slowdown,
because the model increments only about 7,000 of them per cycle. With
``--unroll-count 8`` a loop of more than eight iterations stays a loop, and the
coverage executable's code shrinks from 4.6 MB to 3.3 MB. With
``--unroll-count 2`` it shrinks to 3.0 MB, but the stretch took 18.9 s against
18.5 s for ``--unroll-count 8`` run right after it, so eight stays. The plain models
are the other way round: rolled loops made them slower (table below), so they
kept Verilator's default. With the canceller this no longer holds, and the
plain back-end and end-to-end models now keep their loops rolled too
(Scheduling above).

The other settings:

* ``-fno-stack-protector`` and ``-fomit-frame-pointer`` are already the
  compiler's behaviour at ``-O2`` here. ``-fno-plt`` and
  ``-fno-semantic-interposition`` change only calls into shared libraries,
  which take a negligible share of the profile, and the static link above
  gained nothing either.
* Verilator's ``-O3`` wrote the same model code for ``lrx_top`` as ``-O2``, so
  only the grouping of the files differed. The design is already inlined into
  one module, which leaves nothing for ``--inline-mult`` to change.
* ``OPT_GLOBAL`` compiles Verilator's run-time library, which holds the
  assertion enable checks (``assertCtlGet`` and ``assertOnMask``, 4 % of the
  coverage profile). ``-O2`` inlines one into the other, but the gain is below
  the noise.
* ``--coverage-line`` alone ran at the low end of the runs before, so
  ``--coverage-user`` costs a few percent at most (6 % in the back-end model,
  as measured above). It stays, because ``make coverage-check`` requires the
  cover points.
* ``OPT_FAST=-Os`` makes the models smaller but much slower, and ``-O3`` was
  no faster than ``-O2``. ``--output-split`` and ``--output-split-cfuncs``
  were not measured. Profile feedback (``-fprofile-use``) was measured
  later on the plain back-end model and is used there (Scheduling).

``--unroll-count 8`` is now in ``VL_COVERAGE_FLAGS``, so every coverage
build has it. Of the plain builds only the back-end and end-to-end models
have it. It was measured on the coverage builds
of ``lrx_top`` and of the back-end model, and the other coverage builds (the
chain, front-end and unit models) took it on the strength of those results;
their coverage is compared in the whole runs under Runs on eight and two
cores. The
whole cases, with and without it, and the coverage instance of
``backend_acquisition`` as ``make cover-backend_acquisition`` runs it:

==========================================  ==========  ====================
Run (processor seconds)                     Default     ``--unroll-count 8``
==========================================  ==========  ====================
``lrx_top`` coverage build                  205         135
``e2e_stall`` in it, 8,660,037 cycles       582         367
``e2e`` in it, 12,069,146 cycles            879         480
``regs`` in it, linked to that model        101         62
``lrx_top`` plain build                     208         75
``e2e_stall`` in it                         159         227
Back-end plain build                        121         58
``backend_accuracy`` in it                  114         125, 130
Back-end coverage build                     74          60
``backend_acquisition``, first              181         97
4,000,000 cycles in it
==========================================  ==========  ====================

The plain ``lrx_top`` build with the default also compiled the run-time
library, which the other builds took from the compile cache, and the runs of
one row did not all run at the same time.

Both coverage models printed the same log for ``e2e``, ``e2e_stall`` and
``regs``, line for line. The coverage data of ``e2e_stall`` has the same 2,365 points in
both and the same 2,074 of them hit, so the summary of
``scripts/coverage_summary.py`` (lines and branches hit per file and the hits
of every cover point) is the same. The counts of 87 points differ. All of them
lie in combinational logic (``always_comb`` blocks, continuous assignments and
functions), where a count is the number of times the model evaluated the
statement, which depends on how Verilator schedules the logic. ``make
coverage-check`` uses only whether a point was hit. In ``e2e`` the same 2,162
points were hit in both and 89 counts differed, and in ``regs`` the same 1,746
points were hit and 77 counts differed. The two back-end
coverage models gave the same log and the same summary for the coverage
instance, with the same 1,724 of 1,925 points hit and 48 counts that differ,
again all in combinational logic. Six instrumented back-end tests
(``backend_abort``, ``backend_back_to_back``, ``backend_drift``,
``backend_false_sync``, ``backend_overrun`` and ``backend_ring_full``, each
run by ``make test-<name>`` in the coverage build) printed the same logs in
both models and hit the same points, and took 78 processor seconds together
instead of 123, with their case generation.

``e2e`` and ``e2e_stall`` alone save about 610 processor seconds. At about
25 microseconds a cycle less, as in those two, the 36 million cycles of the
coverage model save about 1,000 processor seconds per ``make ci``, and its
build about 70. ``e2e_erasure`` was not rerun. The back-end coverage model runs the two coverage instances and the
instrumented back-end tests, whose lines in ``scripts/test_durations.txt`` add
up to about 1,650 s. It simulated the coverage instance in 46 % less time, but
we did not measure which share of those tests is simulation, so we give no
total for it.

Runs on eight and two cores
---------------------------

The changes above (the shorter end-to-end and back-end cases, the register
block bench for the fault rows, the one-run equivalence proofs, the shared
proof models and the rolled loops of the coverage builds) were measured in
three fresh clones, each running ``.ci/run`` with an empty ``HOME``. The
first ran at an earlier commit on all eight cores under ``nice`` while other
work loaded the machine. The other two ran at the same commit (239b675) at
the same time, one held to cores 0 and 1 with ``taskset -c 0,1`` and one to
the other six cores, so that neither took processor time from the other.

=========================  ==============  ==============  ==============
Step (wall seconds)        8 cores,        6 cores,        2 cores,
                           6c92f1c         239b675         239b675
=========================  ==============  ==============  ==============
``lint``                   50              25              40
``elab``                   2               2               2
``formal``                 1,364           1,279           2,276
``test``                   1,629           1,247           3,566
``mutants``                1,774           1,550           4,276
``make ci``                1,774 (29.6     1,550 (25.8     4,276 (71.3
                           minutes)        minutes)        minutes)
Tests, processor s         8,000           6,521           6,272
Fault rows, processor s    1,415           1,383           1,414
=========================  ==============  ==============  ==============

Every run passed, with the same 81 test runs, 23 proofs and 48 fault rows
(36 killed, 11 proved equivalent, 1 waived). Both aims are met: 25.8 minutes
on six cores, so no more on eight, and 71.3 minutes on two. On two cores the
proofs ran one at a time beside the tests, and the fault rows took the slots
that the tests freed and ended 12 minutes after the last test. The coverage of the two runs at
239b675 is the same: 4,331 of 4,370 lines (99.1 %) and 21,596 of 22,445
branches (96.2 %), with all 27 cover points hit. The register block bench
adds its own hierarchy of ``lrx_regs``, 510 branch points of which it hits
420. Without its data the same run gives 4,329 lines and 21,176 of 21,935
branches, against 4,331 lines and 21,177 of 21,935 branches in the run of
release 1.2. The branch point that went is the arm of ``lrx_regs`` in the
``lrx_top`` hierarchy that keeps a counter event which lands in the setup
cycle of a read of the same counter, which the longer ``e2e`` case hit by
chance (Known issues), and the two lines are those of the same arm, which
the register block bench still hits. The run at 6c92f1c, before the
shorter ``e2e`` case, hit 21,599 branches.

Compile cache
-------------

Every Verilator build compiles through Debian's ccache, which ``.ci/run``
installs when it is missing. Verilator's makefiles put ``$(OBJCACHE)`` in
front of each compile, and the Makefile exports these settings, which the
fault rows' copies of the tree inherit:

==================  =====================  ===================================
Variable            Value                  Purpose
==================  =====================  ===================================
``OBJCACHE``        ``ccache``             compile through the cache
``CCACHE_DIR``      ``build/ccache``       keep the cache in the build folder
``CCACHE_BASEDIR``  the top of the tree    make the paths below it relative
==================  =====================  ===================================

A fault row builds in ``build/mutants/<row>``, below the base folder, so ccache
sees the same relative paths there as in the tree itself. This covers the
``-I`` folders that some fragments pass as absolute paths (``-CFLAGS
-I$(CURDIR)/dv/unit/detector``, for example). ccache adds the working folder
to its key only when the compiler writes debug information, and no build uses
``-g``, so ``hash_dir`` stays at its default. So does ``compiler_check``,
which recognises the compiler by its size and time stamp. The key holds every
option, the ``-O`` levels and ``-D`` defines included. We checked that a
different ``-O`` level or ``-D`` value misses, both for a precompiled header
and for a file that reads it, and that the same build in another folder under
the base folder hits. Verilator's makefile sets ``CCACHE_SLOPPINESS`` to
``pch_defines,time_macros``, which ccache needs to cache builds with
precompiled headers. The headers are kept as well, compressed, and the cache
is limited to ccache's default of 5 GB. ``make OBJCACHE=`` compiles
everything afresh, and so does a machine without ccache on its ``PATH``.

ccache replaced a compile cache of our own, a script that kept each object
under the hash of its preprocessed source. We compared the two in fresh
clones under ``/tmp``, each with an empty ``HOME``, one at the commit before
the change and one at the change, with ``VL_BUILD_JOBS=2`` and
``TEST_JOBS=2``. Each clone ran two targets: ``make test-regs_unit test-fifo
test-cordic backend-sim`` (three unit tests and the plain back-end model),
then ``make mutants MUTANT_UNITS="regs fifo detector"`` (seven fault rows in
their own copies of the tree, two at a time). That is the cold run, from an
empty cache as in CI. The warm run then deleted everything in ``build/`` but
the cache and ran both targets again. The figures are user and system seconds
of each make from ``/usr/bin/time``, for three runs of each cache, taken in
turns while other work kept the load average at 3 to 9 on 8 cores.

======================  ======================  ======================  ==========
Run (processor s)       Own cache               ccache                  No cache,
                                                                        one run
======================  ======================  ======================  ==========
Tests, cold             139.6, 158.1, 154.0     149.3, 174.1, 153.8     142.8
Fault rows, cold        66.4, 78.2, 75.8        43.7, 52.7, 41.6        130.9
Tests, warm             32.0, 41.1, 34.9        18.1, 19.1, 19.3
Fault rows, warm        56.6, 61.1, 54.8        18.9, 23.6, 19.4
Cache size              10 MB                   66 MB
======================  ======================  ======================  ==========

The cold tests cost about the same with either cache and without one, since
they share little but the run-time library. Each miss runs the preprocessor on
top of the compile, and ccache also compresses what it keeps. Every hit is
cheaper with ccache. It checks the source and the headers it read against
its record without preprocessing anything (128 or 129 of the 129 compiles of
a warm run hit that way), and it keeps the two precompiled headers of each
model that Verilator splits into several files. Our own cache
preprocessed every file in every call and compiled those headers afresh. A
``regs_unit`` row of a cold run took 4 to 6 processor seconds instead of 9
to 12. One run each with ccache's depend mode (``CCACHE_DEPEND=1``) and
without compression (``CCACHE_NOCOMPRESS=1``) gave 136.6 and 144.5 s for the
cold tests and 55.2 and 47.6 s for the cold rows, no better than the
defaults, and without compression the cache grew to 384 MB.

Cuts for two cores
------------------

With the canceller ``make ci`` needed more processor time than two cores
give in 90 minutes. A ``.ci/run`` at 52dfe40 on all eight cores, while other
work kept the load average near 20, took 2,598 s (43.3 minutes). Its runners
counted 12,053 processor seconds for the tests and 1,666 for the fault rows,
and the proofs and lint come on top. We made the changes below one at a
time, each in a commit of its own. The sections named give how each was
measured and how its results were shown to be the same.

===========================================  ==============================  ============================
Change                                       Processor seconds, before and   Section
                                             after
===========================================  ==============================  ============================
Plain end-to-end model with rolled loops     ``e2e_cancel`` simulation 464,  Scheduling
and the settings file                        315
``e2e_reset_pulse``, ``e2e_gap_in_frame``    314, 245 and 312 in the         Tests measured without
and ``e2e_late_end`` in the plain build      coverage build                  coverage instrumentation
Settings file in the canceller unit test     16 plain runs 122.9, 108.8      Scheduling
``cover-canceller`` with four cases          13 coverage runs of about 6 s   Tests measured without
                                             each left out                   coverage instrumentation
Plain back-end model with profile feedback   3,000,000 cycles of four        Scheduling
                                             cases 265.1, 239.4; rule 71,
                                             171
Ten back-end tests in the plain build        393 in the coverage build, 287  Tests measured without
                                                                             coverage instrumentation
Fault row M53 started by its own line        ran alone for about two         Scheduling
                                             minutes at the end on two
                                             cores
===========================================  ==============================  ============================

A fresh clone with all but the last of these changes, the CI settings and
tests of 39960ab, then ran ``.ci/run`` with an empty ``HOME`` held to two of the eight cores
(``taskset -c 6,7``), while other work kept the load average of the
machine near 5:

============================  ==========  =================  =====================================
Step                          Wall        Processor seconds  Note
============================  ==========  =================  =====================================
``lint``                      46 s
``elab``                      3 s
``formal``                    2,341 s                        28 proofs, one at a time beside the
                                                             tests
``test``                      6,241 s     11,196             90 tests in 94 runs on 2 slots, none
                                                             failed and none known to fail
``coverage-check``            within                         99.3 % of lines (5,310 of 5,350),
                              ``test``                       96.1 % of branches (25,079 of
                                                             26,095), every cover point hit
``mutants``                   7,227 s     1,844              56 rows: 42 killed, 12 proved
                                                             equivalent, 2 waived
``make ci``                   7,227 s                        120.5 minutes; ``.ci/run`` 7,237 s
============================  ==========  =================  =====================================

The aim of 90 minutes on two cores is not met. The merged coverage hits
the same 11,859 points as the run at 52dfe40, with the same summary. Every
test log of the two runs is the same once the command lines are left out,
except two. ``backend_latency`` also prints the line of the profile case,
because it built the plain back-end model, and ``cover-canceller`` prints the
four cases it now runs, each line as before. The fault rows ran almost wholly
after the last test had started, about 990 s of the run, and both slots
were busy but for the last two minutes, in which M53 ran alone.

No run of the tree before these changes was held to two cores, so the
saving there is an estimate. The 60 tests that no change touched took
3,169 processor seconds in the two-core run against 2,867 in the run at
52dfe40, 10.5 % more. The tests that the changes touched took 8,027 against
9,186, or 10,150 with the same 10.5 % added, so the changes saved about
2,100 processor seconds of tests on these two cores, about 18 minutes of
the run. At 120.5 minutes ``make ci`` uses about 14,400 processor seconds
on two cores, and 90 minutes would need about 10,800, so about 3,600 more
would have to go. Nearly all of what is left is simulation of the RTL at the
sizes that the measurements and their checks fix: the plain back-end
measurements (4,400 s in this run), the end-to-end cases (4,300 s, 2,300 of
them in the coverage build), the proofs and the fault rows.

We also looked at these and left them:

* The fault rows M29, M15, M40 and M23 cost far more in the durations table
  (1,031, 769, 650 and 529 s) than their tests take. They run no test: their
  faults are proved equivalent, so no test can kill them, and the table's
  figures were older ones that served only for the start order. The proofs
  took 84, 47, 440 and 81 processor seconds in the run at 52dfe40 and 104,
  54, 525 and 93 in the two-core run. The table now holds the figures of the
  two-core run. The proof of M40 is discussed in the Mutation table
  document, section Cost.
* ``latency_realtime`` simulates 147,776 periods (25.6 million cycles). Its
  48 frames and a matched-filter span on either side take all but 8,144 of
  them, and those 8,144 periods (lead, tail and the gaps between the
  frames) are 1.3 million cycles. The real-length periods around the frame
  ends add 2.0 million. In ``latency_all16`` the lead, tail and gaps are
  0.76 and the real-length periods 2.5 of 14.1 million cycles. Frames run
  at the 160-cycle minimum period of a channel, so cutting the lead, tail
  and gaps would save at most about 5 % of ``backend_latency`` and its twin,
  about 85 processor seconds, and would draw new noise, so that every
  latency would have to be compared again. They were not cut.
* The other end-to-end and back-end tests of the coverage build cannot move
  to the plain build. Each of ``e2e``, ``e2e_erasure``, ``e2e_stall``,
  ``e2e_rise_at_lock``, ``regs`` and eight back-end tests hits points that no
  other test hits (Tests measured without coverage instrumentation).
* The short unit models at ``OPT_FAST=-O0``: the build and run of
  ``dma_props``, ``matched_filter`` and ``detector_diversity_props`` in the
  coverage build took 31.7, 17.4 and 30.6 processor seconds as now and 37.0,
  28.5 and 35.1 at ``-O0``, without the compile cache.
* Three simulations sharing two cores took the same processor time each as
  two with a core each (24.3 to 26.2 s for 1,500,000 cycles of
  ``latency_loaded``), so the proofs that run beside the tests on two cores
  cost no processor time through the sharing.
* Profile feedback for the end-to-end models: at about a tenth of their
  runs it would save about 200 processor seconds in each build, against a
  second build and a profile run of about the same cost. Not measured.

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
period then takes 40 cycles per enabled channel, but at least the 160 cycles
that the Interface specification asks for between two samples of a channel,
so the runs stay short while the samples still come at the full boundary
rate. An assertion in ``lrx_backend`` checks that rule in every test.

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

The latency scenarios drive most periods at the shortened length and give the
periods around every measured frame end their real length of 8,400 cycles.
In ``latency_realtime``, ``latency_all16`` and ``latency_loaded`` and their
two-antenna twins these are the two periods up to the last symbol's centre,
the period of that centre and the two after it. The scenarios with erasure
decoding, ``latency_loaded_full`` and ``latency_all16_full`` stretch eight
periods on each side, and ``latency_alone`` none. A measurement starts in period ``floor(centre) + 2`` and must end within it.
The testbench fails a measured record whose header response comes after the
last real-length period, because a shortened period would bring the next
samples early.

``latency_realtime`` gave the same 48 latencies, cycle for cycle, with eight
real-length periods after each frame end as with two, and then again with
eight periods before the centre as with two. It runs on the same samples as
before and now simulates 7.9 million cycles instead of 10.3 million, and its
two-antenna twin gave the same 48 latencies as before as well.
``latency_all16``, ``latency_loaded`` and their twins also start 200 symbols
earlier and end 160 symbols sooner, so they draw new noise. ``latency_loaded``
and its twin gave the same eight latencies as before (580 cycles each) and
the same worst of the fifteen other channels' records (548 cycles, 575 with
two antennas). ``latency_all16`` and its
twin gave the same worst latency in every round, the same channel for the
round's last record and the same 1,993 and 2,001 cycles from the first channel's end. The testbench
prints these per round, so the other records' latencies of that run were not
compared.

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

These eight scenarios and the two-antenna scenarios ``diversity``,
``antenna_switch`` and ``dead_antenna`` start their first frame 100 symbols
after reset (100 to 110 where the lead is drawn) and end 40 symbols after
their last, as the sixteen-channel measurements do, where they used a lead of
300 symbols and a tail of 200 before. We ran all eleven in the coverage build
both ways, one way per core side by side. All passed, their coverage files
together hit exactly the same 1,788 of the 1,925 points of the back-end
testbench, and the runs took 267 processor seconds against 345. The noise
is new, so counts that no check bounds moved (``backend_ring_full`` counted
22 CRC failures on noise instead of 27), while ``backend_drift`` still
measured +6 and -7 samples and ``backend_ring_full`` dropped 7 frames.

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
coverage instrumentation, and their coverage comes from the instrumented
back-end tests, the coverage instances of the single-antenna acquisition and
loaded latency, and the two-antenna unit and end-to-end tests. Their scenarios are those of the single-antenna measurements with
``antennas=2``, which enables antenna B on every channel at A's noise level.
Every burst, noise bursts included, reaches B at A's level with a carrier
phase of its own, and B's noise is independent of A's. Es/N0 is given per
antenna. The checks and limits are those of the single-antenna runs.

==========================================  ======================================  ==========================================
Target                                      Scenarios                               Size
==========================================  ======================================  ==========================================
``test-backend_accuracy_diversity``         ``accuracy_diversity``                  one 996-byte frame per channel at the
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

Canceller tests
---------------

The canceller tests put each victim next to its source on the 25 kHz raster.
Every channel keeps its own slot of the sixteen in a period, enabled or not,
so a period lasts 640 cycles, the shortest the Interface specification allows
while a channel is a victim. The frame generator makes each pair at 840 kS/s
as the canceller float study does: the victim's frames with the usual pulse,
the source's with the root-raised cosine cut to six symbols without a window,
the source's emission moved into the victim's band by the difference of the
two channels' tuner frequencies, and noise on both, all through the CIC and
the channel filter. The noise lies two octaves below that of the other
back-end scenarios, so that a source 50 dB above a victim fits the channel
filter's range, and the squelch levels move with it. Channel ``c`` sits at
``(c - 8) x 25 kHz`` and the testbench writes the matching ``PHASE_INC``, so
the canceller's rotation follows the leakage.

Levels are given against a victim at its own 1e-2 point (16.74 dB). L1, the
source level at which that victim's symbol error rate without cancellation is
1e-1, is 39.9 dB for a source 25 kHz above its victim and 39.8 dB for one
below (section Canceller float study).

The testbench drives ``CANCEL_CTRL``, ``CANCEL_STEP`` and the phase increments
at the back end's settings and gives the model the same values. A scenario can
also write ``CHAN_ENABLE``, ``PHASE_INC`` (with its retune pulse) or
``CANCEL_CTRL`` half a slot before the first sample of a period, in the RTL and
in the model at once. A disabled channel's slot stays empty. Besides the checks
of every back-end test, the canceller tests check:

===========================  =================================================
Check                        Expected value from
===========================  =================================================
Status bit 6                 The model's record. Never on a channel that was
                             not a victim, and never with every
                             ``CANCEL_CTRL.ENABLE`` clear
Record deadline              The frame's end, D periods later on a victim
Saturation events            Present on a channel exactly when the model
                             saturated one of its outputs, as the sticky
                             ``CANCEL_STATUS`` bit shows
Canceller activity           The model's computes per victim: samples
                             cancelled, outputs referenced, computes that
                             cancel one antenna of two, and taps cleared at
                             the enable, at a retune and at a source burst
                             start. A scenario names the victims that must be
                             cancelled, those that must not be, those whose
                             taps a retune must clear, and the number of
                             records with bit 6
Records with cancellation    A second model with every ``CANCEL_CTRL.ENABLE``
off                          clear, fed the same samples and writes, for the
                             victims a scenario names: every record equal,
                             time stamp included
Payload symbols              The model's payload bits of every victim frame
                             against the bits sent, reported
===========================  =================================================

A victim's frame frequency is reported but not held to a tolerance, because
none is stated beside an adjacent-channel source. A victim whose pairing is
not active leaves its samples as they entered, but its first D periods leave
as zeros, and the burst detector's noise floor remembers them. At the reset
value of ``NOISE_SHIFT`` the floors with cancellation off and on still differed
by one unit 2,500 samples after the enable in the model, and a record 800
samples after the enable differed in its power and timing fields. The two
scenarios that compare records with cancellation off therefore set
``NOISE_SHIFT`` to 4, with which the floors agreed within 400 samples of the
enable and about 270 samples after the end of a source burst.

================================  ============================================================
Test                              Scenario
================================  ============================================================
``backend_cancel``                Channel 0 with its source 1 and 3 with 2 at L1, 4 with 5 and
                                  7 with 6 at L1 + 10 dB, the sources of 0 and 4 25 kHz above
                                  their victims and those of 3 and 7 below. Each source sends
                                  a frame from symbol 40, and 430 symbols later its victim
                                  sends a 20-byte frame at 16.74 dB and one at 30 dB. With
                                  ``CANCEL_STEP.FAST`` 3 the float canceller settled within
                                  1 dB of its floor, 11 dB below the noise, about 400 symbols
                                  after its start, against about 800 at FAST 4 and 2,300 at
                                  FAST 5 (two bursts at L1, our run of the float study's
                                  trial). The samples run twice, with every ``ENABLE`` clear
                                  and with the four victims. ``dv/backend/compare_cancel.py``
                                  then requires every source record to be the same in both
                                  runs, the same time stamp on every victim frame with a
                                  record in both, bit 6 only with cancellation on and on at
                                  least one victim record, and fewer payload symbol errors in
                                  the model with cancellation on, a frame without decisions
                                  counted whole. It prints the symbol and codeword errors of
                                  every victim frame off and on
``backend_cancel_back_to_back``   Design review case F2. Channel 0 with source 1 and 3 with 2
                                  at L1. From 60 symbols after its source's start each victim
                                  sends a 20-byte frame at 40 dB and, 4 symbols after its
                                  last symbol and half a symbol later, one at 20 dB. All four
                                  frames give records, each with bit 6
``backend_cancel_silent``         Case F3. Source 1 never sends, and source 2 sends a
                                  100-symbol frame at L1 that ends 120 symbols before its
                                  victim's frames. Victims 0 and 3 each send 20-byte frames at
                                  20 and 30 dB and must give the records of cancellation off,
                                  none with bit 6. The model must cancel victim 3 during the
                                  source's frame and never victim 0
``backend_cancel_retune``         Case F4 and changes in mid-frame, sources at L1. Victims 0,
                                  3 and 4 send a 20-byte frame at 25 dB 60 symbols after their
                                  sources start. 40 symbols into those frames source 1 is
                                  disabled (its own frame closes as an aborted record) and the
                                  ``PHASE_INC`` of source 2 and of victim 4 are written with
                                  their own values, whose retunes must clear the taps of
                                  victims 3 and 4. Victim 3 and source 2 receive on both
                                  antennas. The victim's frame reaches B at 66 dB, at exponent
                                  7, so that only antenna A writes taps after the clear, and a
                                  second frame 10 symbols later on both antennas at 25 dB finds
                                  B's taps cleared. Source 6 is disabled, made a victim of
                                  channel 7 and enabled again while silent, then sends, and
                                  victim 7's frame during it must give the record of
                                  cancellation off and neither channel may be cancelled
``backend_cancel_pairs``          Eight pairs on all sixteen channels at L1, the sources above
                                  and below their victims in turn, channels 8 to 15 on both
                                  antennas. Each victim sends two frames of 10 to 30 bytes at
                                  25 dB from 60 symbols after its source's start. Every frame
                                  gives a record, nothing overruns, and all 16 victim records
                                  carry bit 6
================================  ============================================================

With the victim's acquisition in the step rule, ``backend_cancel`` gave these
victim frames (payload symbols wrong of 70 in the model, then the record):

=======  =============  =======  ============================  ============================
Victim   Source         Es/N0    Cancellation off              Cancellation on
=======  =============  =======  ============================  ============================
0        L1, +25 kHz    16.74    8 wrong, one failed codeword  2 wrong, bit 6
0        L1, +25 kHz    30       0 wrong                       0 wrong, bit 6
3        L1, -25 kHz    16.74    1 wrong                       1 wrong, bit 6
3        L1, -25 kHz    30       0 wrong                       0 wrong, bit 6
4        L1 + 10 dB,    16.74    no record                     2 wrong, bit 6
         +25 kHz
4        L1 + 10 dB,    30       no record                     0 wrong, bit 6
         +25 kHz
7        L1 + 10 dB,    16.74    no record                     3 wrong, bit 6
         -25 kHz
7        L1 + 10 dB,    30       no record                     0 wrong, bit 6
         -25 kHz
=======  =============  =======  ============================  ============================

The records of the sources were the same in both runs. With the first step
rule, which took the victim's squelch, victims 4 and 7 gave no frame in either
run, because their step stayed slow from their sources' start on.

All five tests pass. An earlier RTL of the canceller failed the run of
``backend_cancel`` with cancellation on, where the two records of victim 3
differed from the model's in their power, timing and frequency fields. The
difference started in the victim's first cancelled sample after its source's
burst-start clear, and the model with the slow step in that one compute gave
the RTL's records.

No scenario saturates a victim's output, and the model saturates none in any
of them, so the saturation check only holds the events absent. A coverage
build of the five tests alone hit 291 of 294 lines and every branch of
``lrx_canceller``, 190 of 191 lines and 57 of 70 branches of
``lrx_canceller_lms``, every line and 33 of 34 branches of the ring, and
every line and branch of the phase, rise and tap units. Of the canceller's
cover points it missed the two of headroom saturation and
``cover_slow_step_acquire_hold``, because in these scenarios the frame sync is
already searching whenever the acquisition hold runs.

In the coverage build ``backend_cancel`` (both runs),
``backend_cancel_back_to_back``, ``backend_cancel_silent``,
``backend_cancel_retune`` and ``backend_cancel_pairs`` took 126, 31, 50, 34
and 35 processor seconds, 276 s in all, two at a time on the shared machine
under a load of five to eight. In the plain build they took 82, 20, 30, 23 and
26 s on the RTL before its last change. No coverage instance is used, because
``backend_cancel`` in the plain build and an instance of its run with
cancellation on in the coverage build would cost more than its two runs in
the coverage build.

Canceller accuracy
------------------

``make test-backend_cancel_accuracy`` measures a victim's symbol error rate
with cancellation, on one antenna and outside CI. Its scenario
``cancel_accuracy`` runs eight pairs on all sixteen channels at the full
boundary rate (640 cycles a period), the sources at L1 above and below their
victims in turn. Each pair runs three rounds. In a round the source sends a
frame, and 1,000 symbols after its start the victim sends a 996-byte frame at
16.74 dB with random parity, offset +500 or -500 Hz in turn on each side and
at a random timing phase, as in ``backend_accuracy``. ``CANCEL_STEP`` is
``FAST`` 4 and ``SLOW`` 10, as in the float study, where the canceller came
within 1 dB of its floor 720 to 800 symbols after the source's start. Every
record is compared with the bit-true model as in the other tests.
``dv/backend/check_cancel_accuracy.py`` then counts the errors of the failed
codewords as ``backend_accuracy`` does, separately for the sources above and
below, and holds each rate to at most 1.2 times the float model's rate with
cancellation. That rate is the float study's (section Canceller float study),
because the float model was not run on these streams. The check also prints
the bit-true model's errors over every payload symbol of the same frames.

=========================  ==========================  ==========================
Figure                     Source +25 kHz              Source -25 kHz
=========================  ==========================  ==========================
Victim frames, records     12, 12                      12, 12
RTL symbol error rate      1.13e-2 (338 of 29,835)     1.05e-2 (264 of 25,194)
Float model, float study   1.11e-2                     1.10e-2
Ratio (at most 1.2)        1.02, met                   0.95, met
Bit-true model, every      1.15e-2 (375 of 32,652)     1.08e-2 (351 of 32,652)
payload symbol
=========================  ==========================  ==========================

The run took 1,203 processor seconds (24 minutes on the wall clock under a
load of about 17) for 29.4 million cycles. The 13 victim codewords that did
not fail decoded to other data, as random parity makes them do.

Canceller accuracy with two antennas
------------------------------------

``make test-backend_cancel_accuracy_diversity`` measures the same rate with
both antennas enabled on every channel, outside CI. Its scenario
``cancel_accuracy_diversity`` is ``cancel_accuracy`` with ``antennas=2`` and a
seed of its own. Every burst, the sources' included, reaches antenna B at A's
level with a carrier phase of its own, B's noise is independent of A's, and
the source leaks into the victim's B lane as into its A lane, so the
canceller works on both antennas of every victim. The victims send at the
two-antenna 1e-2 point (13.82 dB per antenna) and the sources sit at the
two-antenna L1 below. ``check_cancel_accuracy.py`` counts and checks the
errors as in the one-antenna run.

The float study checked its canceller at L1 with one antenna only, and its
two-antenna sweep stayed below a SER of 1e-1 without cancellation up to about
44 dB, so we measured both the level and the reference rate again with the
float model. ``make float-canceller-diversity`` (outside CI) runs
``dv/pymodel/canceller_study.py`` with the streams, receiver and settings of
the study, on bursts of their own (seed 7927) with both antennas at 13.82 dB.
It finds L1 as the study did, by bisection on the SER without cancellation,
here on 32 bursts a step between 38 and 50 dB. At that level it then runs 24
bursts a side with no source, without cancellation and with the adopted
design (``FAST`` 4, ``SLOW`` 10, the acquisition rule), all on the same bursts
and noise. Unlike the study's figures, these come from the float model with
the three changes of the design review. The run took 25 minutes on one core
of the loaded machine (472 processor seconds), and the scenario takes L1 and
the rates with cancellation from it.

======================================  ===========================  ===========================
Float model, two antennas               Source +25 kHz               Source -25 kHz
======================================  ===========================  ===========================
L1, SER 1e-1 without cancellation       43.7 dB                      43.6 dB
SER with no source                      9.38e-3 (625 of 66,624)      9.38e-3 (625 of 66,624)
SER at L1 without cancellation          9.19e-2, 2 bursts missed     9.48e-2, 1 missed and 3
                                        and 3 slipped                slipped
SER at L1 with cancellation             1.12e-2 (745 of 66,624)      1.03e-2 (686 of 66,624)
Against no source (at most 1.5)         1.19, met                    1.10, met
Residual over the victim's bursts       14.3 dB under the noise      14.2 dB under the noise
======================================  ===========================  ===========================

L1 with two antennas lies 3.8 dB above that of one antenna. Without
cancellation the float receiver missed or slipped up to 10 of the 32 bursts
of a search step, which the SER leaves out as in the study. Near 1e-1 the SER
rose unevenly with the level (+25 kHz: 9.73e-2 at 43.63 dB, 9.71e-2 at 43.72
dB and 1.07e-1 at 43.81 dB), which is the scatter of 32 bursts. With
cancellation no burst was missed or slipped.

=========================  ==========================  ==========================
Figure                     Source +25 kHz              Source -25 kHz
=========================  ==========================  ==========================
Victim frames, records     12, 12                      12, 12
RTL symbol error rate      1.15e-2 (297 of 25,857)     1.09e-2 (260 of 23,868)
Float model, two antennas  1.12e-2                     1.03e-2
Ratio (at most 1.2)        1.03, met                   1.06, met
Bit-true model, every      1.19e-2 (388 of 32,652)     1.04e-2 (341 of 32,652)
payload symbol
=========================  ==========================  ==========================

The simulation took 542 processor seconds (12 minutes on the wall clock under
a load of about 19) for 29.4 million cycles, and making the case 24 s. All 48
records combined both antennas with the weights of the sent levels, and all 24
victim records carried status bit 6. The 21 victim codewords that did not fail
decoded to other data, as random parity makes them do.

Canceller with a silent source
------------------------------

``make test-backend_cancel_silent_rate`` measures a victim's symbol error rate
with cancellation enabled while its source is silent, against the rate with
cancellation disabled on the same samples, on one antenna and outside CI. Its
scenario ``cancel_silent_rate`` runs eight pairs on all sixteen channels at
the full boundary rate, the sources above and below their victims in turn.
The sources of victims 0, 3, 8 and 11 never send. Each of the other four
sources sends a frame of about 1,000 symbols at L1 three times, long enough
for the taps to converge, and each of these frames ends 40 to 200 symbols
before the next frame of its victim. Every victim sends three 996-byte frames
at 16.74 dB with random parity, offset +500 or -500 Hz in turn on each side
and at a random timing phase, as in ``cancel_accuracy``. Half of the 24
victim frames therefore meet a source silent since the enable and half a
source whose frame has ended. The first frames of the silent pairs start
about 100 symbols after the enable, and ``NOISE_SHIFT`` keeps its reset
value, so they still meet the burst detector's memory of the zeros with which a
victim's first 48 periods leave the canceller.

As in ``backend_cancel`` the samples run twice, with every
``CANCEL_CTRL.ENABLE`` clear and with the eight victims, and every record of
each run is compared with the bit-true model. The run with cancellation also
requires that no victim record carries status bit 6, that the model cancels
samples of every victim whose source sent and of no other.
``dv/backend/check_cancel_silent_rate.py`` then counts the errors of the
failed codewords as ``backend_accuracy`` does, in each run and separately for
the frames after a silent source and after an ended one. It holds the rate
with cancellation to at most 1.1 times the rate without it in each group and
over all victim frames, and needs at least 2 x 10^4 symbols in each group of
each run. It also counts the victim records that are the same in both runs.
``make test-backend_cancel_silent_rate_diversity`` runs the same check on both
antennas of every channel, with the victims at 13.82 dB and the sources at
the two-antenna L1 (section Canceller accuracy with two antennas).

=================================  ==========================  ==========================  ==========================
One antenna (16.74 dB)             Source silent since         After a source frame        Every victim frame
                                   the enable                  that ended
=================================  ==========================  ==========================  ==========================
Victim frames, records off, on     12, 12, 12                  12, 12, 12                  24, 24, 24
RTL SER, cancellation off          9.26e-3 (264 of 28,509)     1.03e-2 (294 of 28,509)     9.79e-3 (558 of 57,018)
RTL SER, cancellation on           9.26e-3 (264 of 28,509)     1.03e-2 (294 of 28,509)     9.79e-3 (558 of 57,018)
Ratio (at most 1.1)                1.00, met                   1.00, met                   1.00, met
Bit-true model, every payload      9.68e-3 (316 of 32,652),    9.98e-3 (326 of 32,652),    9.83e-3 (642 of 65,304),
symbol, off and on                 the same on                 the same on                 the same on
=================================  ==========================  ==========================  ==========================

=================================  ==========================  ==========================  ==========================
Two antennas (13.82 dB)            Source silent since         After a source frame        Every victim frame
                                   the enable                  that ended
=================================  ==========================  ==========================  ==========================
Victim frames, records off, on     12, 12, 12                  12, 12, 12                  24, 24, 24
RTL SER, cancellation off          8.83e-3 (246 of 27,846)     1.02e-2 (257 of 25,194)     9.48e-3 (503 of 53,040)
RTL SER, cancellation on           9.30e-3 (259 of 27,846)     1.02e-2 (257 of 25,194)     9.73e-3 (516 of 53,040)
Ratio (at most 1.1)                1.05, met                   1.00, met                   1.03, met
Bit-true model, every payload      8.45e-3 (276 of 32,652)     9.98e-3 (326 of 32,652),    9.22e-3 (602 of 65,304)
symbol, off                                                    the same on
Bit-true model, on                 8.97e-3 (293 of 32,652)                                 9.48e-3 (619 of 65,304)
=================================  ==========================  ==========================  ==========================

Both targets pass, and every record of every run was equal to the bit-true
model's. No victim record carried status bit 6, and the model cancelled
samples only of the four victims whose sources sent. With one antenna every
victim record had the same status, codewords and payload in both runs, but 7
of the 24 differed in their timing, frequency or power fields, and one of
them also in its time stamp, by one period. With two antennas 2 of the 12
frames after a silent source (both on victim 8) were decided differently,
which gives the ratio of 1.05, and 10 of the 24 differed in some field.

We fed the bit-true model the same samples to see why. The matched filter of
a victim whose source never sent saw exactly the samples of cancellation
off, 48 periods later, in the one- and the two-antenna run, but its burst
detector's floor was not the same. The first 48 periods after the enable
leave the canceller as zeros, and with the matched filter's 33 taps its
output reaches the noise level only at about the 81st sample, inside the
floor's seed window of samples 65 to 128. In the two-antenna run every
victim's floors were seeded 280 to 670 units (1.1 to 2.6 log2 units) lower
with cancellation on. A floor rises with its time constant of 256 samples
only while the squelch is closed, so the first frames, which open the
squelch 400 to 460 samples after the enable, met floors 70 to 140 units low,
which then held through each frame. The 160-sample gaps between the frames
closed the rest slowly, and the floors of the silent victims were equal
again only 37,600 to 38,800 samples after the enable, after 4,400 to 5,400
samples of closed squelch. This is far longer than the time constant of
``2**NOISE_SHIFT`` samples that the Interface specification gives for the
records of a victim whose pairing is not active.

The low floors moved some burst starts by a sample, and they started one
more burst on the victims with cancellation on with one antenna (37 against
36 in all) and five more with two (42 against 37), as in the model. With two
antennas they also moved the weights. At its first frame victim 8's two
floors lay 148 units apart with cancellation on, more than the half octave
(128 units) at which the shift rounds to one, and 100 units apart without,
so its first two frames took a shift of one octave on antenna A with
cancellation on and none without.

The floors of the victims whose sources sent differed to the end of the
runs, because with cancellation on they did not see the leakage during the
source frames. Such a source's timing unit keeps streaming noise symbols
after its frame, and its squelch opened on the noise now and then, which
made 4 to 31 of those symbols present per source in the one-antenna run.
The canceller used them with the taps of the ended frame, so 6 to 606
matched-filter samples per victim differed from cancellation off outside
the source frames in the two runs. The frames of these victims were still
decided the same with cancellation off and on.

The runs with cancellation off and on took 605 and 591 processor seconds
with one antenna (558 and 590 in an earlier run with the same results) and
546 and 608 s with two, for 30.5 and 30.7 million cycles a run on the shared
machine, and making the cases 11 and 19 s.

Canceller acquisition
---------------------

``make test-backend_cancel_acquisition`` measures the victims' burst
acquisition with their sources present, on one antenna and outside CI. Its
scenario ``cancel_acquisition`` sets up the eight pairs of
``cancel_accuracy`` at the full boundary rate (640 cycles a period), the
sources at L1 above and below their victims in turn, with ``CANCEL_STEP``
``FAST`` 4 and ``SLOW`` 10. Each source sends one frame. From 1,000 symbols
after the source's start its victim sends 16 bursts at 15 dB, each followed by
a noise burst, with the lengths and gaps of ``acquisition`` (frames of 1 to 40
bytes, noise bursts of 40 to 80 symbols, 20 to 40 symbols between any two).
The source's frame lasts until 20 to 40 symbols after its victim's last noise
burst (4,199 to 4,860 symbols), so every victim burst and noise burst starts
after the source burst is established, which took 720 to 800 symbols in the
float study, and ends before the source does. The victims' bursts and noise
bursts are made at 840 kS/s like the victims of the other canceller tests.

The scenario runs in four parts on the seeds 4191 to 4194, each a simulation
of about 12.6 million cycles with 128 victim bursts and 128 noise bursts,
``ACQUISITION_PARTS_JOBS`` parts at a time. Each part makes the checks of
every back-end test, every record against the bit-true model included, and
the model must cancel on all eight victims. The testbench counts a victim
burst as acquired when a record carries its sent header, as in
``backend_acquisition``, and leaves the source frames out of the count.
``dv/backend/combine_acquisition.py`` then sums the parts as for
``test-backend_acquisition_4096``. The sum must hold at least 500 bursts, 98 %
of them acquired, at least 500 noise bursts, and no codeword delivered as good
with data that was not sent.

``make test-backend_cancel_acquisition_diversity`` runs the same measurement
with both antennas enabled on every channel, also outside CI. Its scenario
``cancel_acquisition_diversity`` is ``cancel_acquisition`` with ``antennas=2``
on the seeds 4201 to 4204. Every burst reaches antenna B as in
``cancel_accuracy_diversity``, noise bursts and source frames included. The
sources sit at the two-antenna L1 (43.7 and 43.6 dB above the two-antenna 1e-2
point, section Canceller accuracy with two antennas), and the victims' bursts
and noise bursts are sent at 15 dB per antenna, as in
``backend_acquisition_diversity``. The parts are checked and summed as with
one antenna.

=========================================  ==========================  ==========================
Figure                                     Source +25 kHz              Source -25 kHz
=========================================  ==========================  ==========================
**One antenna**
-------------------------------------------------------------------------------------------------
Victim bursts acquired                     255 of 256                  248 of 256
Victim records with status bit 6           255                         248
Noise bursts, records from them            256, none                   256, none
Bit-true model, victim payload symbols     4.97e-2 (897 of 18,065)     5.12e-2 (913 of 17,836)
**Two antennas**
-------------------------------------------------------------------------------------------------
Victim bursts acquired                     253 of 256                  255 of 256
Victim records with status bit 6           253                         255
Noise bursts, records from them            256, none                   256, none
Bit-true model, victim payload symbols     3.78e-3 (68 of 17,999)      4.31e-3 (79 of 18,310)
=========================================  ==========================  ==========================

=====  ======  ========  ==============  ==============  ======
Part   Seed    Acquired  Records with    Good with       Result
                         failed          wrong data
                         codewords
=====  ======  ========  ==============  ==============  ======
**One antenna**
---------------------------------------------------------------
0      4191    127       51              0               passed
1      4192    125       49              0               passed
2      4193    125       49              1               failed
3      4194    126       43              0               passed
**Two antennas**
---------------------------------------------------------------
0      4201    127       0               0               passed
1      4202    128       0               0               passed
2      4203    126       0               0               passed
3      4204    127       0               0               passed
=====  ======  ========  ==============  ==============  ======

The parts acquired 503 of 512 bursts (98.24 %), which meets the 98 % target,
but the run fails. Part 2 delivered codeword 0 of a 19-byte victim frame
(channel 4, sequence 153) as good with data that was not sent. The record
equals the bit-true model's, which decided 6 of the frame's 67 payload
symbols wrong, so this is a codeword decoded to other data without a flag,
as in the failing parts of ``test-backend_acquisition_4096`` (Known issues
document, Undetected decoder errors). The combining script sums only the parts
whose checks passed, which gives 98.44 % (378 of 384), and it fails on part 2
and on the 384 bursts and noise bursts, fewer than 500. No noise burst gave a
record, and all 32 source frames gave one. The victims' frame frequencies are
reported and not checked, and the worst was 64.6 Hz off. Eight of the nine
lost bursts were on the victims whose sources lie 25 kHz below (channels 3, 7,
11 and 15). The reference run without sources, below, also lost eight of its
nine bursts there, four of them the same bursts, so the side of the source
does not explain it. We did not trace the lost bursts.

The two-antenna run passed. Its parts acquired 508 of 512 bursts (99.22 %),
and the four lost bursts (channels 0, 3, 8 and 12) started no burst in the RTL
or in the bit-true model. No codeword failed, none was delivered as good with
other data, and no noise burst gave a record. All 32 source frames gave a
record within 2.8 Hz of their sent offset, and the victims' frame frequencies
were at most 39.3 Hz off (not checked). Every record equalled the bit-true
model's. The two branches give the victims about 3 dB more than one antenna
at the same Es/N0, so their error rates do not compare with the one-antenna
run, and we cannot tell from 512 bursts whether the undetected decoder error
of its part 2 would occur here too.

``make test-backend_cancel_acquisition_no_source`` is the reference. It runs
the same four parts with the sources' frames left out (``make_cases.py
--without-sources``, which keeps every other sample as it was) and every
``CANCEL_CTRL.ENABLE`` clear, so the victims' bursts and noise bursts meet no
interference, and it checks their frame frequencies as those of plain frames
(±80 Hz at 15 dB). It passed:

==================================  ======================  ======================  ======================
Figure                              Sources at L1,          No source               Two antennas, sources
                                    cancellation on                                 at the two-antenna L1,
                                                                                    cancellation on
==================================  ======================  ======================  ======================
Victim bursts acquired              503 of 512 (98.24 %)    503 of 512 (98.24 %)    508 of 512 (99.22 %)
Records with failed codewords       192 (38 %)              127 (25 %)              0
Codewords good with wrong data      1                       0                       0
Noise bursts, records from them     512, none               512, none               512, none
Worst frame frequency error         64.6 Hz, not checked    59.9 Hz                 39.3 Hz, not checked
Bit-true model, victim payload      5.04e-2 (1,810 of       3.66e-2 (1,306 of       4.05e-3 (147 of
symbols                             35,901)                 35,715)                 36,309)
Processor seconds, wall clock       1,058 s, 31 minutes     1,008 s, 8 minutes      1,115 s, 9 minutes
==================================  ======================  ======================  ======================

With its source at L1 and cancellation on, a victim thus loses no more bursts
than without a source, while 1.5 times as many of its codewords fail. The
bit-true model's symbol error rate is 1.34 times that without a source for
the sources above and 1.42 times for those below, where the float study gave
1.14 and 1.12 at 16.74 dB over 996-byte frames (section Canceller float
study, which aims at no more than 1.5). The model's counts of the reference
come from its four parts run again by hand with ``+records``, because the
part rule writes no record file. Part 0 run again with every
``CANCEL_CTRL.ENABLE`` clear and the sources present (``+cancel=0`` on the
same case, 251 processor seconds) started a burst on 121 of the 128 bursts,
acquired 81 (63.3 %), and 72 of those carried failed codewords.

The four parts simulate 50.5 million cycles, and the four two-antenna parts
49.5 million. The processor seconds are the user and system time of the make
target, case generation included. The run with sources had two parts at a
time under a load of about 20, the reference three at a time under a load of
about 8, and the two-antenna run two at a time under a load of about 5.

Canceller latency
-----------------

``make test-backend_cancel_latency`` measures the back end's latency with
cancellation on, outside CI, in three cases. Each latency runs from the
matched filter's last support sample of a frame's last symbol to its header
write response, as in ``backend_latency``, with the AXI slave answering 180
cycles (500 ns) after a burst's last beat and the periods around each
measured end at their real length (section Back-end tests). A victim's
samples reach its matched filter D = 48 periods after they enter, so its
measure starts in period ``floor(centre) + 2 + D``, where ``centre`` is the
last symbol's centre in air time, and its real-length periods lie there. D
lies ahead of the matched filter and outside the bound's span.

``cancel_latency_alone`` sends frames of 1, 249 and 498 bytes at 30 dB with 1
to 3 byte errors on victim 0, each length at four timing phases, one on each
sample, 40 symbols apart. Its source (channel 1) sends a frame at L1 from 100
symbols before the first of them that holds as many as fit, and a second
source frame holds the rest. The other seven pairs are set up and idle.
``cancel_latency_loaded`` and ``cancel_latency_all16`` are ``latency_loaded``
and ``latency_all16`` on the eight pairs. Every frame of a source channel is
sent at L1 with the source's pulse, and every frame of a victim channel 12
symbols (D) earlier than in the release scenario. The frames therefore end at
the matched filters as in the release runs: in ``cancel_latency_loaded``
victim 0 ends a 249-byte frame in the symbol in which the fifteen other
channels complete a codeword in mid-frame, and in ``cancel_latency_all16`` all
sixteen channels end in the same symbol, four rounds of 249 and 498 bytes.
Sent this way, a victim frame that lines up with a source frame starts 12
symbols before it. The victims' frames of ``cancel_latency_all16`` and the
2,000-byte frames of the seven other victims of ``cancel_latency_loaded`` are
therefore received while the canceller learns at the slow step, and only 7 of
the 38 records of ``cancel_latency_loaded`` (victim 0's frames that start
inside a source frame) and none of ``cancel_latency_all16`` carry bit 6. That
does not change the measure, whose span begins behind the canceller.

===============================================  ====================  ==========================================  ====
Target (case)                                    Requirement           Measured                                    Met
===============================================  ====================  ==========================================  ====
**One antenna**
-----------------------------------------------------------------------------------------------------------------------
Latency, one victim alone with its source        at most 720 cycles    582 cycles (481, 580 and 582 for 1, 249     yes
(``cancel_latency_alone``)                                             and 498 bytes at every timing phase)
Latency, one victim with fifteen channels in     at most 720 cycles    580 cycles at all 8 timing phases           yes
mid-frame (``cancel_latency_loaded``)
Latency, all 16 channels ending in the same      at most 3,600 cycles  1,401 cycles (2,001 from the first          yes
symbol (``cancel_latency_all16``)                                      channel's end)
**Two antennas**
-----------------------------------------------------------------------------------------------------------------------
Latency, one victim alone with its source        at most 720 cycles    582 cycles for the three 498-byte frames    no
(``cancel_latency_alone_diversity``)                                   with a record, 9 of the 12 frames lost
Latency, one victim with fifteen channels in     at most 720 cycles    580 cycles at all 8 timing phases           yes
mid-frame (``cancel_latency_loaded_diversity``)
Latency, all 16 channels ending in the same      at most 3,600 cycles  1,401 cycles (2,001 from the first          yes
symbol (``cancel_latency_all16_diversity``)                            channel's end)
===============================================  ====================  ==========================================  ====

These are the figures of the release runs of ``latency_realtime`` (582),
``latency_loaded`` (580) and ``latency_all16`` (2,001). The fifteen loaded
channels' own records came within 483 cycles, and every record equalled the
bit-true model's. The three cases simulate 24.6, 30.4 and 11.8 million cycles
and took 1,373 processor seconds together (user and system time of the make
target, case generation included) and 23 minutes on the wall clock under a
load of about 8. An earlier run of the target, before it ran
``cancel_latency_alone``, gave the same latencies for the other two cases.

``make test-backend_cancel_latency_diversity`` runs the three cases with both
antennas enabled on every channel, outside CI. Its scenarios are those above
with ``antennas=2`` and seeds of their own (4205 to 4207), the sources at the
two-antenna L1 and the victims at 30 dB per antenna, as in
``backend_latency_diversity`` and ``backend_latency_loaded_diversity``. The
loaded and all16 cases passed with the latencies of one antenna. The fifteen
loaded channels' own records came within 641 cycles, and every record of the
three cases equalled the bit-true model's. The three cases simulate the same
cycles as with one antenna and took 1,375 processor seconds together and 23
minutes on the wall clock under a load of about 5.

``cancel_latency_alone_diversity`` fails. Victim 0 gave no record for any of
the nine frames (1, 249 and 498 bytes) inside the first source frame, and a
record for each of the three inside the second. Every record and every
channel's count of burst starts equalled the bit-true model's, so the model
loses the same frames. A traced run of the first 3 million cycles showed a
burst start on victim 0 about 32 symbols after its source's first symbol, on
the leakage alone before any victim frame, three CRC failures, and then no
burst start on victim 0 for the five victim frames of the trace.
The first source frame starts 40 symbols after the enable, so it meets
floors that still remember the zeros of the victim's first 48 periods (Known
issues document, Victim floors after an enable). The one-antenna case, traced
the same way, showed no burst start on the leakage and one on each victim
frame. The same two-antenna case with ``NOISE_SHIFT`` 4 written into its
settings by hand, so that the floors forget the zeros sooner, started a burst
on each of the five victim frames and locked on each, and so did the case
with every ``CANCEL_CTRL.ENABLE`` clear (``+cancel=0``). The four traced runs
(``+trace=1 +stop=3000000``) took 64, 60, 52 and 66 processor seconds. We did
not trace the cause further.

Canceller load
--------------

``make test-backend_cancel_load`` runs ``load`` on the eight pairs in the same
way as the latency cases: eight frames of 250 bytes per channel, 4 symbols
apart, with 0 to 3 byte errors, at 30 dB on the victims and at L1 on the
sources, rings of 1, 2, 4 and 8 slots, and each AXI channel stalled at random
for up to 1,440 cycles (4 us). ``make test-backend_cancel_load_full`` sends
two frames of 2,000 bytes per channel in the same way. Every frame must give
a complete record, equal to the bit-true model's and to the data sent, with
no overrun and no ring-full drop. ``make test-backend_cancel_load_diversity``
and ``make test-backend_cancel_load_full_diversity`` run the same loads with
both antennas enabled on every channel, also outside CI. Their scenarios are
those above with ``antennas=2`` and seeds of their own (4208 and 4209), the
sources at the two-antenna L1 and the victims at 30 dB per antenna, as in
``backend_load_diversity``.

====================================  ====================  ==============  ==============  ==============  ==============
Figure                                Required              250-byte        2,000-byte      250-byte        2,000-byte
                                                            frames          frames          frames, two     frames, two
                                                                                            antennas        antennas
====================================  ====================  ==============  ==============  ==============  ==============
Frames delivered complete             every frame           128 of 128      32 of 32        128 of 128      32 of 32
Overruns, ring-full drops             none                  0, 0            0, 0            0, 0            0, 0
Longest frame end to header           at most 19,480        3,243 cycles    1,813 cycles    3,227 cycles    2,899 cycles
response                              (the bench's bound)
Source records beyond ±15 Hz          none                  5 of 64         0 of 16         11 of 64        1 of 16
Run                                                         fails           passes          fails           fails
Processor seconds                                           317             581             326             565
====================================  ====================  ==============  ==============  ==============  ==============

The load target is met with both frame sizes, but the 250-byte run fails on
the frame frequency of five source records, 31 to 100 Hz off the sent offset
at 56.6 dB, where the testbench holds every record at 30 dB or more to ±15 Hz
(Design specification, section Frame frequency). A run with the burst starts
traced showed that 16 of the 64 source frames started no burst and were found
in the running stream, 4 symbols after the source's previous frame, and the
five records are among those 16. Every record equals the bit-true model's.
The source channels are not changed by the canceller, and a run of the same
case with every ``CANCEL_CTRL.ENABLE`` clear (``+cancel=0``, 314 processor
seconds) gave the same five records. A run of ``load`` made by hand with its
frames at 50.6 dB, the sources' level against that scenario's noise, started
a burst on all 128 frames and stayed within 3.3 Hz. The cause was not traced
further. The victims' frames of both sizes stayed within 12.5 Hz, and so did
the sources' frames of the 2,000-byte run, of which one started no burst.

With two antennas both runs meet the load target and both fail in the same
way, on the frame frequency of source records at 57.4 and 57.5 dB. The
250-byte run has 11 such records, 19.8 to 102.6 Hz off. The same case run
again with the burst starts traced (330 processor seconds) showed that 28 of
its 64 source frames started no burst, and the 11 records are among them. The
2,000-byte run has one, 58.5 Hz off, from the second frame of source channel
2. A trace of its first 15 million cycles (316 processor seconds) showed that
5 of the 8 second source frames started no burst, that one among them. Every
record of both runs equalled the bit-true model's, and the victims' frames
stayed within 8.6 Hz. The failure is thus that of the one-antenna run: some
of the source frames found in the running stream fall outside ±15 Hz, and
with two antennas more of them do (11 of 28 against 5 of 16 in the 250-byte
runs).

The 250-byte and 2,000-byte runs simulate 15.4 and 28.6 million cycles with
one antenna or two. With one antenna they took 317 and 581 processor seconds
(user and system time of their make targets, case generation included), side
by side on the shared machine under a load of about 3. With two antennas they
took 326 and 565, side by side under a load of about 5. None of the three
canceller measurements was run with erasure decoding enabled.

Cost of the back-end tests
--------------------------

Almost all of a back-end test's processor time goes into the RTL model, and
an idle cycle costs nearly as much as a busy one. A profile (``perf record``)
of the first 1.5 million cycles of ``accuracy`` in the plain build put 87.9 %
of the samples in the model's sequential blocks, 6.6 % in assertion sampling
and control and 3.2 % in the rest of the model's evaluation. The testbench
took 1.3 % and the bit-true model 0.3 %. The first million cycles took 27.9
processor seconds in ``accuracy`` (16 channels, its first bursts starting)
and 22.3 s in ``latency_realtime`` (one channel, mostly idle), on the shared
machine. So only fewer cycles make these tests cheaper, and the sizes of the
measurements fix most of them. The full runs in the plain build simulate
these cycles (``cycles`` in the log, or the periods of the stimulus):

=======================================  ============  ======================================
Scenario (and its two-antenna twin)      Cycles        Outside the bursts
=======================================  ============  ======================================
``accuracy``                             8.2 million   9 % lead and tail
                                         16.1 before
``acquisition``                          20.3 million  6 % lead and tail, besides the gaps
                                                       between bursts that the measurement
                                                       needs
``load``                                 15.4 million  2 % lead and tail
                                         16.4 before
``latency_realtime``                     7.9 million   25 % in real-length periods
                                         10.3 before
``latency_all16``                        11.8 million  3 % lead and tail, 2 % in real-length
                                         12.9 before   periods
``latency_loaded``                       30.4 million  1 % lead and tail, 1 % in real-length
                                         32.1 before   periods
=======================================  ============  ======================================

The sixteen-channel measurements other than ``acquisition`` start their first
burst 100 symbols or more after reset and end 40 symbols after their last
burst. The first 100 symbols hold three times the burst detector's warm-up
of 32 symbols and about one time constant of its floor (256 samples at the
reset value of ``NOISE_SHIFT``) after the floor's seed. The last record comes
within the back end's bound of 2,200 cycles after its frame's end, less than
a symbol with 16 channels, and the testbench keeps running after the
stimulus until every record is written. The shorter stream draws new noise
for every burst, so the accuracy and load figures come from new draws, while
the latencies stayed the same (section Back-end tests). ``acquisition`` keeps its lead of 300 to 400
symbols and its tail of 200, because new noise would move its counts, and
its figure lies within 1 % of its target. In ``latency_realtime`` (one
channel) the lead and tail take 1 % of the cycles.

``accuracy`` sent one 2,000-byte frame per channel before and now sends one
of 996 bytes, four full codewords. Its failed codewords give 35,139 symbols
with one antenna and 38,454 with two, where ``check_accuracy.py`` requires
2 x 10^4, and the frames are at the same Es/N0, offsets and random timing
as before.

The measurements in the plain build now simulate about 188 million cycles
(216 million before), so at about 20 us a cycle they take 3,500 to 4,500
processor seconds whatever the coverage instances cost. We ran each
shortened scenario with the harness alone (``/usr/bin/time``, user and system
seconds, without the case generation), one run per core on two cores of the
shared machine while it carried other work. The load changes the processor
seconds by a quarter or more, so only the runs made side by side compare
well:

==================================  ===========  ===========  ============================
Scenario                            Before       After        Run
==================================  ===========  ===========  ============================
``latency_realtime``                162 s        127 s        side by side
``latency_realtime_diversity``      153 s        124 s        side by side
``latency_all16``                   264 s        236 s        side by side
``latency_all16_diversity``         249 s        237 s        side by side
``latency_loaded``                  801 s        735 s        one after the other
``latency_loaded_diversity``        794 s        664 s        one after the other
``load``                            438 s        319 s        one after the other
``load_diversity``                  not run      379 s
``accuracy``                        not run      196 s
``accuracy_diversity``              not run      157 s
==================================  ===========  ===========  ============================

In the CI run before the scenarios were shortened (The run after the cuts)
the thirteen instrumented back-end tests took 815 processor seconds in the
coverage build, and the two remaining instances 238 s (acquisition) and 239 s
(loaded latency).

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
Unaligned addresses             Reads and writes one, two and three bytes past
                                every single register and past channels 0, 1,
                                2 and 15 of every array. Each must return
                                ``o_pslverr`` and leave every register as it
                                was. The written data is a value that the
                                aligned register would take and that changes
                                it, so a write that lands there is seen. The
                                read data of a refused read is not specified,
                                so it is not checked. Three unaligned reads
                                next to a counter that holds 1 leave it at 1.
Strobed ring writes             ``RING_FREE`` is written from a known value
                                with partial strobes, and each write is refused
                                exactly when the merged value would pass
                                ``RING_DONE`` (for example 0x8005, then 0x0000
                                with byte 1 alone, gives 0x0005 and is
                                refused). ``RING_BASE`` and ``RING_SIZE`` are
                                refused on the driven data even with the bad
                                bytes not strobed or no strobe at all, and
                                accepted with legal driven data and one byte.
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

The register unit bench (``regs_unit``) runs the unaligned and strobed ring
checks on ``lrx_regs`` alone, where we can drive what the top level cannot
reach without records. There every tested counter holds a known count of 0
to 3, ``IRQ_STATUS`` and ``CANCEL_STATUS`` each hold a set bit, and
``RING_FREE`` is also written against a ``RING_DONE`` of 0x1234. The
gate-level short form of the register test runs both checks but leaves out
the counter read, which needs the tone.

Canceller unit test
===================

``test-canceller`` drives ``lrx_canceller`` alone at its ports and runs the
bit-true model's canceller beside it, cycle by cycle. In each cycle the model
takes the register events first, then a symbol token, then a sample. The
stimulus keeps the unit's input rules. Samples are at least 40 cycles apart,
every period's samples come in channel order, and while any channel is a
victim a channel's consecutive samples are at least 640 cycles apart.

The symbol streams are built as the timing unit sends them. The symbols of a
burst up to ``A + K`` are written in a quick run shortly after the source's
sample of the acquisition period, and later ones shortly after the source's
sample of ``b + 2``, so every token is in the ring before its ``ready``
period. Slips and stuffs keep the net slip within two. A stream runs on with
clear squelch bits after its source stops transmitting and ends at the next
burst start. A victim's samples carry its own noise and its source's leakage
through a 48-tap filter on the canceller's tap grid, quantized with a block
exponent, and the random cases use random mantissas with a random exponent
per 16-period block instead. Cycles without a sample or a token carry random
data on those ports.

==============================  ==============================================
Check                           How
==============================  ==============================================
Output samples                  Every ``o_sample`` equals the model's output
                                in channel, period, both exponents and
                                mantissas, in the cycle of its ``i_valid``.
                                ``o_valid`` equals ``i_valid`` in every cycle.
Victim flags                    ``o_victim`` equals the model's victims, one
                                cycle after an enable change at the latest.
Saturation                      Every ``o_saturation`` event matches the
                                model's next saturated compute, between the
                                compute and 40 cycles after that output left.
                                The channels with events equal the model's
                                sticky bits.
Reference flags                 In about one cycle in four, a channel and a
                                period whose output left 2 cycles to 200
                                periods before. ``o_reference`` in the next
                                cycle equals the model's flag.
Model against the Design        The bench keeps the ring, the pairings, the
specification                   block decisions and the clears as the Design
                                specification gives them. The model's usable
                                and replayed counts, cancelled lanes,
                                reference flag and clear causes, including
                                the ring age and the clear of an inactive
                                pairing, must agree. A
                                lane that is not cancelled must leave as the
                                delayed input and a cancelled one with its
                                exponent raised by one. The first output after
                                a clear, and a cancelled lane whose source
                                lane is zero, must be ``rs(x, 1)``. No rise
                                may count inside the 64-sample warm-up.
Counts                          Each case prints what it exercised and fails
                                when a count it was written for is zero.
==============================  ==============================================

Two cases cover rules that a short run does not show. In ``ring_age`` the
source's stream stops at a burst start whose acquisition is abandoned, and
further burst starts follow every 80 periods, so no token comes for the rest
of the run. About 200 periods after the stop the victim's windows reach the
old positions again modulo 256. The bench's ring keeps the entries that the
ring age dropped and counts the computes that they would have served (108 on
either seed), and from the first block without a usable symbol every output
of the victim must equal its delayed input.

The bench also binds the checker of the canceller proof (Formal proofs
document, section Interference canceller) into the unit, so its concurrent
assertions watch the same bypass and isolation properties on every channel
and delay line position in every case.

In ``source_return`` two pairings go inactive and active again after their
victims learned their taps. Channel 0, the source of channel 1, is disabled
between its own sample and that of channel 1 and enabled again before the
next channel's sample. The symbol in flight reaches the ring after the enable,
as the timing unit delivers the symbols already in its FIFO. Channel 2, the
source of channel 3, is made a victim, receives a burst start and is enabled
again as a plain source one period after that burst's acquisition, while the
tail of the quick run is still in flight (the case spaces the run's tokens 60
to 80 cycles apart). Channel 3 took the burst start as applied in its
inactive computes, so no burst-start clear comes when the tail is due. The
channels' phase increments differ, so a clear in the wrong compute also shows
through the phase difference.

Each of the two cases was seen to fail on both seeds with its rule removed
from a copy of the RTL built without assertions:

=====================================  =================  ===============================
Rule removed                           Case               Outputs that differ, seeds 1, 2
=====================================  =================  ===============================
Ring age                               ``ring_age``       112 and 112 (channel 1)
Inactive-pairing clear and toggle      ``source_return``  47 and 48 (channel 1), 8 and 9
follow                                                    (channel 3)
Inactive-pairing clear only            ``source_return``  47 and 48 (channel 1), 39 and
                                                          38 (channel 3)
Toggle follow only                     ``source_return``  8 and 9 (channel 3)
=====================================  =================  ===============================

A copy of the model without either rule fails the same case through the
bench's own checks, with usable counts that disagree with the bench's ring
and clear causes without bit 3.

With the canceller RTL of commit 991fac2 and the model of commit 87c488f,
all 17 cases pass on seeds 1 and 2. The two new cases add about 8 % to the
run time of the other 30 runs, which took 27 s on one core without the
build. ``cover-canceller`` was last run with the RTL of commit 54a2985. Every
case once in the coverage build then covered every line and branch of the
four canceller files of that commit (613 lines and 306 branches) and hit
their three cover points. It was run by hand with the coverage flags, not
through ``make test COVERAGE=1``.

The RTL raises ``o_saturation`` when the saturated output leaves with the
victim's next sample, while the model marks the compute. The specification
does not fix the cycle, so both are accepted. A victim disabled or reset
between the two would lose the event in the RTL only, and no case does that.
In cycles without ``i_valid`` the RTL's ``o_sample`` does not follow
``i_sample``, which the valid-qualified boundary allows, so it is not checked.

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

====================  ==============================================================
Test                  Case
====================  ==============================================================
``e2e``               All sixteen channels at once, a reset in mid-traffic and the
                      error paths of the frame accounting. Channels 1, 4, 7 and 12
                      receive six bursts before the reset and four after it, among
                      them a codeword with four byte errors, SLVERR on a payload
                      write and on a header write. Channels 2, 5, 9 and 14 receive a
                      frame disabled in its payload and enabled again, a frame
                      retuned in its payload, a frame that fades after its header
                      and is aborted by the next burst start, and a one-slot ring
                      that the host keeps, so that the next frame is dropped. The
                      other eight channels, each on its own raster centre, receive
                      a burst of 1 to 6 bytes and then one of 1 to 4 bytes 4 to 9
                      symbols after it, and the first bursts of all sixteen
                      channels overlap in time
``e2e_stall``         One channel, three bursts of 1 byte back to back while the
                      memory holds back every write response, so that the third
                      frame's open finds the channel's two record banks taken and
                      the DMA stops taking record tokens until the responses come
``e2e_late_end``      One channel at 28 dB, a 30-byte frame whose payload gives
                      way after the lock symbol to random symbols at the same
                      level on a symbol clock 2 % slow. The timing unit follows
                      them, so the frame's last symbol as received must come at
                      least 4 samples after the sent one (the model puts it 7
                      samples, about 60,000 cycles, later), and the record with
                      its failed codeword must still come within the bound
                      counted from the received end. 424,800 ADC words (6.13
                      million cycles)
``e2e_gap_in_frame``  Four channels at 26 to 28 dB with floors of about 2,300,
                      so that the ramp threshold lies below ``SQUELCH_OPEN`` and
                      the ramp fires two samples before the squelch opens. Each
                      frame (12 to 20 bytes) leaves out 12 or 13 symbols in its
                      payload, which closes the squelch and completes a calm
                      spell while the frame is open. Every frame must end in a
                      complete record equal to the model's, with its one
                      codeword failed and ``CNT_ABORTED`` zero. The model must
                      show a single burst start with the squelch closed, the
                      channel armed when the frame opens and the calm spell in
                      the frame, otherwise the case no longer tests the arming
                      rule. 335,400 ADC words
``e2e_rise_at_lock``  All sixteen channels with ``RAMP_DELTA`` 3000 and
                      ``SEARCH_LENGTH`` 255, floors of 2,580 to 2,740 and 1-byte
                      frames at 27 dB, which lie between ``SQUELCH_OPEN`` and
                      the ramp threshold. A lead-in of eight symbols 15 dB up
                      starts a burst on sample 150 to 166, and the 48 symbols
                      of noise after it close the squelch, arm the channel and
                      complete a calm spell. The frame sync then finds the frame
                      in the running search, and near the end of its header the
                      frame rises by 10 dB over four symbols. Its first sample
                      above the threshold lies 12 or 8 samples before the sample
                      whose symbols complete the header (frames 0, 2 and 7), 7
                      to 1 samples before it, on it, on the first sample that
                      sees the frame open, or 2 and 5 samples after it. Frames
                      0, 2 and 7 start a burst on the rise before their header
                      check is due, which drops the candidate, so they must
                      give no lock and no record. Every other frame must end
                      in a complete record equal to the model's, with
                      ``CNT_ABORTED`` zero on every channel. Among those
                      frames, the model must show a ramp that waited for the
                      header check on two channels or more and a ramp that met
                      the open frame on an arming from outside it on two or
                      more (nine and six in the committed case). The RTL and
                      model before the wait closed four frames as aborted
                      records and lost seven. 369,600 ADC words
``e2e_reset_pulse``   All sixteen channels with both antennas (``ANT_ENABLE``
                      0xFFFFFFFF) and two resets of exactly one cycle, each
                      released so that an ADC word and an APB read come in the
                      first cycle after it. The first comes in period 8, once
                      the first periods have left the matched filter. The second
                      comes 35 periods after two frames end, once their records
                      are written, and while channels 3 and 12 receive frames
                      that have locked. After each reset the block is programmed
                      again and new frames must give the model's records. The
                      harness checks that each reset lasted exactly one cycle.
                      448,802 ADC words
====================  ==============================================================

The signals lie 24 to 28 dB Es/N0 above noise with a random timing phase,
a random carrier phase and frequency offsets of up to 500 Hz. The first burst
of a channel starts 68 to 98 periods after the enable. The matched filter
output of period ``q`` is centred on word ``600 q - 26098.5``, and a burst's
first symbol lies 32 to 36 samples after its start, so the first ramp symbol
reaches the matched filter as sample 144 to 178. That is 16 to 50 samples
after the burst detector's warm-up of 128 samples, and the samples 65 to 128
that seed the noise floor hold noise only. The frames are short (1 to 30
bytes). Where a channel receives two frames in a row, the second follows the
first after 4 to 9 symbols, and it still fires on its own ramp because the
release of the first frame arms the channel.

``e2e`` used to be three runs: the reset case alone on four channels, all
sixteen channels with two bursts each (``e2e_channels``) and the error paths
(``e2e_faults``). The front end processes all sixteen channels on every ADC
word whether they carry bursts or not, so the three now share one run, which
keeps every channel, burst, event and check of the three. The frames of the
other two end at least 46 periods before the reset. ``make
test-e2e_channels`` and ``make test-e2e_faults`` run ``e2e``.

In ``e2e`` the block is reset with a frame locked and still being received,
and an APB read and an ADC word come in the first cycle after the reset. The
software then clears the sequence words, programs the same rings again and
receives four more bursts on the first four channels. The bridge time is cut
to 64 samples for the whole run, so that a burst can start inside a short
frame. The squelch stays open through every frame that does not fade, so the
shorter bridge time does not reach the others. The disable, the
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
                                keeps the one-slot ring of channel 14 in
                                ``e2e`` for the whole frame that is dropped.
End state                       ``DMA_STATUS.IDLE`` set and ``RING_ALLOC``
                                equal to ``RING_DONE`` on every ring
==============================  ==============================================

The Interface specification bounds the time to a record or a drop by 3,600
cycles after the matched filter emits the last support sample of the frame's
last symbol as received, plus 12 times the longest stall of the AXI slave.
The tests take that sample from the bit-true model. The model has no
latency, so it closes a frame in the step that takes the sample completing
its last symbol, and the bound starts in the cycle in which the matched
filter emits that sample (the model's front-end output cycle plus 41). An
aborted frame's bound starts where the model aborts it, at the first symbol
of the next burst or at the disable write, and a dropped frame's at the end
of the model's frame that the DMA dropped. With the memory's stalls of up to
1,440 cycles the bound is 20,880 cycles after that cycle. The testbench
reports for each record how many samples the received last symbol lies after
the sent one, which it places two samples after the sent symbol's centre,
rounded up to the sample grid. For frames that end on their own signal the
two agree to a sample. The faded frames of ``e2e_erasure`` and
``e2e_erasure_short`` end 2 and 3 samples late and the aborted frames of
``e2e`` 52 and 66 samples early. In a run of ``e2e`` the records of
complete frames were answered 463 to 1,920 cycles after the received end,
those of the corrupted and the retuned frame, each with a failed codeword,
among them at 1,306 and 782 cycles, and the two aborted records 193 and 543
cycles after their aborts. In ``e2e_stall`` the time the responses are held
back is added to the bound of every frame whose bound falls after the hold
begins.

A coverage build of ``e2e`` hits the cover points
``cover_burst_start_in_frame``, ``cover_frame_abort`` and
``cover_ring_full_drop`` of ``lrx_backend``, and one of ``e2e_stall`` hits
``cover_record_stall`` (the DMA holds its ready low for 175,467 cycles).

Interference canceller cases
----------------------------

``e2e_cancel`` and ``e2e_cancel_long`` put a strong source between two weak
neighbours. Channel 5 (raster 211) is the source, channel 4 (raster 210) lies
25 kHz below it with antenna A alone, and channel 6 (raster 212) 25 kHz above
it with both antennas, as is the source. Both neighbours are victims of
channel 5. The source sends with the frame generator's source transmitter,
the RRC cut to 6 symbols without a window, at 840 kS/s, and its bursts are
brought to the ADC rate like every other signal. The leakage into the
victims' bands therefore comes from the source's own pulse through the front
end, as on the air. With the noise off, the victims' channel-filter output
in the bit-true model lay 52.3 dB (channel 4) and 52.6 dB (channel 6) below
the source's, against the 52.4 dB of the float study.

The source lies at L1 (39.9 dB) above the victims' symbols, the level of the
float study (section Canceller float study). The victims receive at 17 dB
Es/N0 (channel 4) and 14 dB on each antenna (channel 6, which gains about 3 dB
from its second antenna), and the source's noise has the density of channel
4's. We raised ``SQUELCH_OPEN`` and ``SQUELCH_CLOSE`` to 17 and 16 octaves. At
the default close level of 14 octaves the leakage and the noise of these
victims kept their squelch open from the source's acquisition on, and with
the squelch term of the step rule their step stayed slow and the taps never
converged, the effect the float study reports above L1 + 4 dB. The victims'
own bursts lie near 19 octaves. The source's first burst starts 88 periods
after the enable, 20 periods later than a burst of the other cases, because
its pulse is 10 symbols shorter and its ramp would otherwise reach the burst
detector before the warm-up ends.
A victim's burst detector can fire on the leakage when the source starts,
because its floor is still rising then, and its frame sync then searches
for 64 symbols at the slow step. In the model runs we traced, channel 4 did.

The victims' frames come once the source is established. In ``e2e_cancel``
they start 26 + 128 symbols after the source's first symbol (its acquisition
and the 128 symbols after which the float study's residual at ``FAST`` 3 lies
6 dB below the noise), which after such a search leaves about 100 symbols at
the fast step, with ``CANCEL_STEP`` at ``FAST`` 3 and ``SLOW`` 10. In
``e2e_cancel_long`` ``CANCEL_STEP`` keeps its reset value, and the frames
start 26 + 64 + 1,312 symbols after the source's first symbol (acquisition,
search and the float study's convergence time of the reset value, within
1 dB of the residual's floor). The seeds were chosen on the model so that the
model without cancellation fails every frame marked as needing the canceller
while the model with it receives them, and the test checks both every run.

====================  ============================================================
Test                  Case
====================  ============================================================
``e2e_cancel``        Phase 1: the source from period 88 and a 12-byte frame on
                      each victim, which needs the canceller, then a reset while
                      the source still sends. Phase 2: both victims enabled again
                      under the rest of the source's burst. 740,404 ADC words.
``e2e_cancel_long``   Phase 1: both victims enabled on noise alone for 90 periods,
                      then a reset. Phase 2: as phase 1 of ``e2e_cancel`` at the
                      reset value of ``CANCEL_STEP`` with 20-byte frames, the
                      reset while the source sends. Phase 3: channel 4 enabled
                      without cancellation, its ``CANCEL_CTRL`` written in period
                      150 while it is enabled, a frame under the established
                      source, a disable and an enable, and a second frame, and a
                      frame on channel 6. These three frames come 8 dB stronger,
                      so that they are received before the taps converge and
                      without cancellation. 4,476,004 ADC words.
====================  ============================================================

The harness writes each victim's ``CANCEL_CTRL`` (``victim`` lines of the
case, with the phases in which they hold) before the channel enable of the
phase, and passes every ``CANCEL_CTRL``, ``CANCEL_STEP`` and ``PHASE_INC``
write to the model in the same interval between two ADC words. A
``PHASE_INC`` write also retunes the model's canceller. A second model runs
the same words with ``CANCEL_CTRL`` held at its reset value, so that each
victim frame can also be compared with the block without cancellation. Its
cost is small beside the simulation.

==============================  ==============================================
Check                           Expected value from
==============================  ==============================================
Every header byte, the          The model with the case's register writes,
payload and the counters        as in the other cases
Status bit 6                    Set on every victim frame sent while its
                                source is established, clear on every other
                                frame, and equal to the model's
Time stamp                      The period of the sent frame's last sync
                                symbol, as for every frame, the model's, and
                                within one period of the stamp of the model
                                without cancellation where that model has a
                                record of the frame
Frames that need the canceller  Lost or with a failed codeword in the model
                                without cancellation
Frame before a victim's enable  Byte for byte the record of the model without
                                cancellation, with bit 6 clear
Accounting bound                The bound of the other cases, 48 periods
                                later for a victim frame, whose samples are
                                delayed by as much
``CANCEL_STATUS``               The model's saturation bits at the end of
                                each phase
First cycle after each reset    An ADC word and a read of channel 4's
                                ``CANCEL_CTRL``, which must be 0
==============================  ==============================================

Each phase prints how many victim frames were received with cancellation on,
how many of them carry bit 6, how many fail without cancellation and how many
must, so a case that stops testing the canceller shows in the log as well as
in a failed check. The generator keeps a victim frame 48 periods further from
the reset and from the end of the drain than other frames. A case may now
reset more than once, and every reset starts a new phase whose events and
bursts are placed from its own first word.

We ran both cases once on the integrated tree (the register block of
``main`` with the canceller, its place in the back end, the bit-true model
and the frame generator's source transmitter merged in), with the model
already built. The processor seconds are user time of ``make test-<name>``,
the case generation included, at a load average of 7 to 17. The second run
of ``e2e_cancel`` shared the machine with another CI run.

===================  =============  ==========  ===========================
Test                 Cycles         Processor   Result
===================  =============  ==========  ===========================
``e2e_cancel``       10.64 million  310, 356 s  Pass (two runs)
``e2e_cancel_long``  64.00 million  1,894 s     Fails on one record, below
===================  =============  ==========  ===========================

In both runs every victim frame was received with cancellation and carried
bit 6, every frame marked as needing the canceller failed in the model
without it (two in ``e2e_cancel``, two in phase 2 of ``e2e_cancel_long``),
and ``CANCEL_STATUS`` equalled the model's. In ``e2e_cancel_long`` the frame
before channel 4's enable equalled the record of the model without
cancellation. The time stamps equalled those without cancellation, except
that of channel 6's frame in phase 2 of ``e2e_cancel_long``, which the model
without cancellation stamps one period earlier while it fails the frame.

In phase 3 of ``e2e_cancel_long`` the record of channel 4's frame after its
enable differs from the model's in the timing field (20,165 against 20,168),
and every other record of the run equals the model's. A first version of
``e2e_cancel`` with the same phase 3 on other words failed in the same place
(timing 32,031 against 32,027 and frequency 1,308 against 1,312). A copy of
the model whose rise detector lets a rise count on the 64th sample after the
enable, instead of from the 65th, gives the block's record in both runs and
changes no other record. The
Design specification gives ``RISE_WARMUP`` as the samples after the enable
before a rise can count, 64, which the model follows, so the block takes a
rise one sample early. The seed of ``e2e_cancel_long`` was chosen among those
whose frames need the canceller so that such a rise falls on channel 4's
enable, and ``e2e_cancel`` does not reach it.

The rise detector was mended since. On the RTL of d0a24fe (at e828f77)
``make test-e2e_cancel_long`` passes in 64.00 million cycles with no error,
and every record of its three phases equals the model's.

Run lengths
-----------

Nearly all of an end-to-end run is burst air time. A channel needs 68
periods after its enable, and again after a reset, before its first burst
may start (the two-antenna cases, ``e2e_antenna_enable`` and ``e2e_erasure``
still wait 100), a frame of 1 byte takes about 270 periods (8,571 cycles
each) from its first to its last sample, and after the last burst the run
needs the front-end delay of 43.5 periods and the record. Between its first
and its last burst no case has more than 45 periods without a burst on some
channel, except ``e2e_diversity_off``, which waits 60 periods for B's
warm-up.
The generator fails a case whose first-phase frame ends less than 30 periods
before the reset or whose last frame ends less than 20 periods before the end
of the drain. The table gives the cycles of each run (ADC words at 100 / 7
cycles each, the drain and the reset) and, where we measured it, the
processor time in the coverage build (user and system seconds of ``make
test-<name>`` on the shared machine at a load average of 20 to 25, and for
``e2e`` and ``e2e_stall`` of the simulation alone, measured as described
below):

===========================  =====================  ==============  ===========
Test                         Cycles before          Cycles now      Processor
===========================  =====================  ==============  ===========
``e2e``                      27.43 million in       10.18 million   774 s
                             three runs, then
                             12.07 million
``e2e_erasure``              36.03 million in       14.78 million   1,312 s
                             three runs
``e2e_stall``                8.66 million           7.20 million    497 s
``e2e_diversity``            9.46 million           8.82 million
``e2e_diversity_noisy``      4.27 million           3.58 million
``e2e_diversity_isolation``  4.44 million           3.57 million
``e2e_diversity_off``        7.08 million           6.33 million
``e2e_diversity_weights``    4.04 million           3.56 million
``e2e_antenna_enable``       3.96 million           3.62 million
All                          105.4 million          61.6 million
===========================  =====================  ==============  ===========

The three runs before ``e2e`` were ``e2e`` itself (12.54 million cycles),
``e2e_channels`` (7.72) and ``e2e_faults`` (7.17), and those before
``e2e_erasure`` were ``e2e_erasure`` (12.89), ``e2e_erasure_long`` (13.00)
and ``e2e_erasure_diversity`` (10.15). The three measured runs simulated 10,500
to 11,300 cycles per processor second. At 11,000 the family comes to about
6,300 processor seconds in the coverage build, against about 9,600 before.
These two totals are estimates from the cycles, not measurements. Both
merged runs also passed in the plain build (``make test-e2e`` and ``make
test-e2e_erasure``), at a load average of about 8, in 489 and 552 processor
seconds.

``e2e`` and ``e2e_stall`` were then shortened within their runs. Their first
bursts start 68 periods after the enable instead of 100 (see End-to-end
tests). In ``e2e`` the second frames of channels 4 and 7 and of the eight
other channels follow their first ones after a few symbols, the disable,
enable, retune and free keep their places relative to their frames, the
reset moved from period 860 to 730 with the frame it cuts, and the 14-byte
frame of channel 12 after the reset became a 9-byte one. ``e2e_stall``
sends its three frames back to back, and the thaw still comes about 22
periods after the third frame's data beat. The runs end 14 and 36 periods
after their last burst with a drain of 60,000 cycles, where ``e2e_stall``
had 60 periods and 200,000 cycles. The ADC words went from 840,604 to
708,604 and from 592,200 to 499,800, and every frame, event, reset, error
injection and check stayed. We ran both cases before and after the change
in the coverage build, timing only the simulation that ``make test-e2e`` and
``make test-e2e_stall`` run with ``COVERAGE=1``, two runs at a time on two
cores that other work shared:

===============  ==============  ==============  ==========  ==========
Test             Cycles before   Cycles after    Processor   Processor
                                                 before      after
===============  ==============  ==============  ==========  ==========
``e2e``          12.07 million   10.18 million   897 s       774 s
``e2e_stall``    8.66 million    7.20 million    586 s       497 s
===============  ==============  ==============  ==========  ==========

Both passed before and after. We compared their coverage files point by
point (2,365 points of the ``lrx_top`` hierarchy in each). ``e2e`` hit
2,162 points before and 2,161 after, and ``scripts/coverage_summary.py``
counts 4,129 and 4,127 lines and 2,025 and 2,024 branches. The point it lost,
with both lines, is the arm of
``lrx_regs`` that keeps a counter event which lands in the setup cycle of a
read of the same counter, which the old case hit once by chance. The
shortened erasure case below hits it, but ``e2e_erasure`` and ``regs`` (run
in the coverage build for this) do not, so no test of ``make test`` reaches
it now (Known issues). ``e2e_stall`` hit
2,074 before and 2,075 after. It lost seven points that depend on the carrier
phases and data of its three frames (six entries of the detector's rotation
table and one arm of the lock symbol's margin in the header unit) and gained
eight others, and the new ``e2e`` run hits all seven. ``cover_record_stall``
is hit in both runs (the DMA holds its ready low for 175,458 and 175,467
cycles).

``e2e_erasure`` was shortened in the same way as the case ``erasure_short``
(``make test-e2e_erasure_short``): first bursts after 68 periods, every long
frame of 69 bytes, so that all four wrong-byte and conflict codewords are 75
bytes long, the reset in period 1110 and a 7-byte frame for the three byte
errors after it. That gives 919,804 ADC words (13.20 million cycles) against
1,030,204, and 943 processor seconds against 1,015 for the present case in
the same conditions. Its faded frame on channel 12 was at first answered
6,391 cycles after a bound counted from the sent frame's last symbol. The
timing unit had followed the noise after the fade, stuffing a sample at five
symbols and stepping two samples back at one, so the frame's last symbol as
received came three samples late and the record 723 cycles after it. The
bound now counts from the received last symbol and the case passes, 20,157
cycles inside it. ``make test`` still runs the longer case. The coverage of
the short case differs from the long one's by one point, the ``lrx_regs``
arm above, which only the short case hits.

``e2e_stall`` still runs on its own, because its withheld write responses
would hold up the records of every other channel. The other runs were not
merged. The two-antenna cases each depend on a setting or stimulus of
the whole block: antenna B's full-scale noise in
``e2e_diversity_off``, one antenna on every channel in
``e2e_diversity_isolation``, the default squelch levels with a reset in
``e2e_diversity``, and the squelch levels that never open in
``e2e_diversity_noisy``, ``e2e_diversity_weights`` and
``e2e_antenna_enable``. Of these three the last has a test bench of its own,
and the floors of ``e2e_diversity_weights`` were tuned on the model with its
own channels, so other channels' words would move them. The B words of
``e2e_diversity_noisy`` and ``e2e_diversity_weights`` added together also
peak at 35,747, so the full-scale tone would clip in a merged case.

The two-antenna runs and ``e2e_antenna_enable`` were shortened instead. Their
leads stay at 100 periods. The seed window of the burst detector's warm-up,
samples 64 to 127 after the enable, takes in ADC words up to about period
100 through the front-end delay of 43.5 periods and the matched filter's
half span of 16, and it must hold noise only. Every other part was cut to
what its check needs:

* Each case ends 20 periods after its last burst and drains for 60,000
  cycles, as ``e2e`` does, instead of 60 periods and 200,000 cycles.
* Bursts that set a run's length carry 1 byte. No check of these cases
  depends on the payload length, and the mid-frame writes of
  ``e2e_diversity_noisy`` keep their periods, so they still fall inside
  the frames they were placed in.
* In ``e2e_diversity`` the back-to-back pair of channel 3 sets the reset.
  It now starts at period 100, and the reset comes at 625 instead of 640.
  The frames after the reset start at periods 100 to 104.
* In ``e2e_diversity_off`` the first four bursts start at periods 100 to 103,
  and B's full-scale noise ends after period 375, when the last of them has
  ended. B is enabled in period 377 and the second four bursts start 59
  periods after that, as before, so B is warm when they fire.
* In ``e2e_diversity_isolation`` the first burst of a channel starts at
  periods 100 to 104, and the other antenna's 4 to 12 periods later.
* ``e2e_diversity_weights`` draws its noise for the 449 samples of the case
  its levels were chosen on, so the first 244,800 words of both antennas are
  those of the longer case and the floors at every burst start are unchanged.

Every shortened run passed and printed the same lines as before (each
frame's outcome, the counters and the record comparisons), with the values of
the new frames. In ``e2e_diversity_weights`` every record's antennas, shift
and powers are also unchanged. The processor seconds are user and system
time of the case generation and the simulation in the plain build, as ``make
test COVERAGE=1`` runs these tests. Each pair ran side by side, one core
each, on the shared machine at a load average of 13 to 17:

===========================  ============  ===========
Test                         Before        Now
===========================  ============  ===========
``e2e_diversity``            206 s         182 s
``e2e_diversity_noisy``      96 s          77 s
``e2e_diversity_isolation``  111 s         90 s
``e2e_diversity_off``        157 s         128 s
``e2e_diversity_weights``    93 s          83 s
``e2e_antenna_enable``       104 s         84 s
All                          766 s         645 s
===========================  ============  ===========

The processor time per simulated cycle moved between 19 and 27 us from run to
run with the load, so the cut in cycles (11 %) is the firmer figure. An
earlier set of the same runs, not side by side, gave 815 s before and 625 s
now.

``regs`` (1.65 million cycles) and ``fe_timestamp_records`` (3.42 million)
were not changed. Their lengths are set by their own test benches.

A payload overrun close is not driven at the top level. With frames of one
codeword a channel's next frame is refused until its last record has been
closed, so neither a busy half nor a full job queue can occur. The job queue
fills only with frames of two codewords (250 bytes or more, 25 million
cycles) on at least nine channels, and a busy half needs three codewords in
one frame. Both run far beyond a few minutes at the top level and are left to
the payload unit test.

Erasure decoding tests
======================

The erasure decoding tests check the block against the Design specification,
section Erasure decoding. Their expected outcomes come from two sources that
never look at the RTL: the bit-true model, which every record and event count
is compared with, and a reference decoder in the frame generator. The
reference decoder runs reedsolo without and with erasure positions, keeps a
candidate list by the rule of the specification and applies the selection
table. It derives ``M(n)`` itself from the acceptance probabilities in exact
rational arithmetic, which gives the three bands of the specification
(7 to 12, 13 to 74 and 75 to 255). On 6,000 random codewords of lengths at
the band edges, with up to six errors and up to five candidates, it agreed
with the model's decoder on every result, 156 errata corrections and 881
conflicts among them.

To control reliabilities, the frame generator can send chosen symbols rotated
just past a sector edge, so that one bit is decided wrong with a small margin,
or just short of one, so that the symbol is decided right with a small
margin. It rotates the differential phase of that one symbol, so every later
absolute phase turns with it and only that decision moves. For each chosen
coded byte it picks a symbol whose weak bit lies in that byte and never the
lock symbol. At 40 dB and above every other symbol keeps a margin well above
the threshold of 8 that the cases use, so the candidate list of a codeword is
known in advance.

The release 1.1 tests run unchanged with erasure decoding disabled (its reset
value). The back-end testbench then also requires status bits 4 and 5 to be
zero and the two new events to stay silent.

===========================  ================================================================
Test                         What it drives and checks
===========================  ================================================================
``regs``                     ``ERASURE_CTRL`` at reset (``0x420``) and after every reset,
                             all 16 strobe patterns with random data, MAX written 0 to 7
                             (0 stores 1, above 5 stores 5), every threshold, a write
                             without byte 1 that keeps MAX, a reset with the register
                             changed and a read of it in the first cycle after the
                             reset. ``CNT_ERRATA_CW`` and ``CNT_CONFLICT`` are read to
                             clear with the other counters and stay zero without events.
                             This map's entries for the new registers are typed in from
                             the Interface specification, and the C header must agree.
``backend_erasure``          Four channels at 40 dB, 13 frames, threshold 8, at most five
                             candidates, 1.1 million cycles a run. Five wrong bytes in
                             final codewords of 106 and 75 bytes, two wrong and three
                             right candidates (errors-only, nested roots), four wrong
                             bytes at lengths 13 and 74 (the second beside a stronger
                             fifth candidate that is not used), five wrong bytes at
                             length 36 (failed either way), three and four wrong bytes
                             at lengths 7 and 12 (errors-only corrects three, four fail),
                             conflicts built on a codeword of weight seven at lengths 80
                             and 40, and a list of seven candidates with one parity byte
                             among the five kept. Four wrong bytes in a full codeword
                             are meant to be corrected. The 249-byte frame is, but in
                             the first codeword of the 318-byte frame the errors-only
                             decode finds another codeword within three bytes, so it is
                             a conflict. That is right by the selection rule and makes
                             three conflicts and six errata corrections in all.
``backend_erasure_noisy``    Four channels at 16.5 dB, near the symbol error rate of 1e-2,
                             16 frames with lengths drawn from 6, 7, 40, 68, 69 and 100
                             bytes, so that final codewords fall in all three bands, 0.9
                             million cycles a run. Of its two failed codewords the errata
                             decode corrects one. ``backend_erasure_noisy_full`` sends 192
                             frames on eight channels (8.6 million cycles a run) and is
                             not part of ``make test``. It failed 31 codewords with
                             erasure decoding off and 30 with it on, one errata
                             correction and no conflict, and one codeword was decoded to
                             other data in both runs.
``e2e_erasure``              ``lrx_top`` at 45 dB with erasure decoding enabled by the
                             case, on ten channels. Four wrong bytes in a 13-byte
                             codeword, disabled by a write in that frame's payload: the
                             frame is corrected, the next one on the channel fails. Three
                             and four full-margin byte errors in an 18-byte final
                             codeword under both settings, a payload that fades into
                             noise after the lock symbol (failed codeword flagged), and a
                             reset while a frame is received with erasure decoding on,
                             after which an APB read in the first cycle finds
                             ``ERASURE_CTRL`` at its reset value and two more frames are
                             corrected. Four and five wrong bytes in codewords of 78 and
                             75 bytes, and a weight-seven conflict at 80 bytes whose
                             erasures are parity bytes. Both antennas on two channels,
                             equal and with B 6 dB weaker, five and four wrong bytes in
                             the decisions. At 45 dB the noise lies below the ADC's
                             resolution, so the antennas that take part follow floors
                             that only the model knows. 1,030,204 ADC words
                             (14.8 million cycles).
===========================  ================================================================

``backend_erasure`` used to send all four frames of 100 to 318 bytes on
channel 0, which then ran alone for most of the run, after a lead of 300
symbols and before a tail of 200. The 318-byte and 249-byte frames now go on
channels 1 and 3, and the lead and tail are 100 and 40 symbols, as in the load
scenarios. That shortened the run from 12,304 to 6,896 periods, and its two
simulations in the coverage build from 153 to 83 processor seconds. The
coverage files of the two runs hit exactly the same points before and after
(1,773 of the 1,925 of the back-end testbench). The 249-byte frame's
codeword now comes out as an errata correction, where on channel 0 the
errors-only decode had found another codeword within three bytes and made it
a conflict (four conflicts and five errata corrections then). Its sequence
number, and with it the scrambling that decides the values of its wrong
bytes, changed with its channel. Both outcomes are checked against the model.

``e2e_erasure`` used to be three runs, with the long codewords
(``e2e_erasure_long``) and the two antennas (``e2e_erasure_diversity``) in runs
of their own. They now share one run on channels of their own, so the case has
two antennas, with B disabled on the eight channels of one antenna. Their
frames open before the write that disables erasure decoding, which moved from
period 320 to 330 to leave them 20 periods, and they end at least 50 periods
before the reset, which moved from period 980 to 1200 with the frame it cuts.
The four wrong bytes that were sent in a codeword of 106 bytes now lie in one
of 78 bytes, in the same band of ``M(n)``, because the longer frame alone
would have added 280 periods to the run. ``make test-e2e_erasure_long`` and
``make test-e2e_erasure_diversity`` run ``e2e_erasure``.

Every frame of ``backend_erasure`` and of the top-level cases carries its
expected failed-codeword map, corrected-byte count and status bits 3 to 5
from the reference decoder, under the setting in force when the frame opens.
The back-end scenarios run twice on the same samples, once with erasure
decoding off and once on, each run against the model, and
``dv/backend/compare_erasure.py`` then compares the two runs codeword by
codeword. The header fields, the close status and every codeword's data and
failed flag must be the same, except a codeword that only the errata decode
corrected and one that a conflict failed. Each such codeword must show in the
record's status bit 4 or 5, and per channel they must add up to the
``errata_codeword`` and ``conflict`` events, while the failed-codeword events
change by exactly their difference. Whether each of them is right is decided
by the erasure-on run's comparison with the model.

A coverage build of ``backend_erasure`` hits every cover point of erasure
decoding in its erasure-on run: ``cover_errata_selected`` (6 times),
``cover_conflict`` (3), ``cover_errata_band_m1`` (7), ``cover_errata_band_m2``
(4) and ``cover_errata_band_m3`` (3) of the decoder, and
``cover_erasure_list_full`` (6) and ``cover_erasure_parity_candidate`` (6) of
the payload unit. The erasure-off run hits none of them. The two runs write
separate coverage files, whose names end in ``_off`` and ``_on``. The
coverage run of ``e2e_erasure`` hits all seven as well.

In the band from 7 to 12 bytes the errata decode uses at most three erasures
and corrects no further error, so any codeword it finds lies within three
bytes of the received word, where the errors-only decode finds the same one.
There it can neither be selected nor conflict, and
``cover_errata_band_m3`` is hit by errata decodes that agree with the
errors-only result.

The top-level cases add ``ERASURE_CTRL`` writes as events, written between two
ADC words as the model applies them, and read ``CNT_ERRATA_CW`` and
``CNT_CONFLICT`` with the other counters. A faded frame must keep the sent
data in the codewords the fade spares, and its faded codeword is compared
with the model only.

Targets with erasure decoding
=============================

The latency, load, acquisition, accuracy and codeword targets are measured
again with erasure decoding enabled at the setting that the float study
recommends (``ERASURE_CTRL`` ENABLE 1, THRESHOLD 2, MAX 4), by the targets of
``dv/top/backend_erasure_checks.mk``. They run outside CI. Each takes the
scenario of its release twin and ``make_cases.py --erasure 2,4``, which
writes the setting into the case, so the testbench and its bit-true model
both run with it. The option draws nothing from the scenario's generator, so
the samples are those of the release run. The limits are the requirements'
figures, as in the release runs.

.. list-table::
   :header-rows: 1
   :widths: 30 20 20 20 10

   * - Target (make target)
     - Requirement
     - One antenna
     - Two antennas
     - Met
   * - Latency, one channel alone (``test-backend_erasure_latency``, ``test-backend_erasure_latency_diversity``)
     - at most 720 cycles
     - 584 cycles
     - 584 cycles
     - yes
   * - Latency, one channel with 15 channels in mid-frame (``test-backend_erasure_latency_loaded``, ``test-backend_erasure_latency_loaded_diversity``)
     - at most 720 cycles
     - 582 cycles
     - 590 cycles
     - yes
   * - Latency, all 16 channels ending on the same sample (``test-backend_erasure_latency``, ``test-backend_erasure_latency_diversity``)
     - at most 3,600 cycles
     - 1,409 cycles (2,009 from the first channel's end)
     - 1,409 cycles (2,009 from the first channel's end)
     - yes
   * - Load, 250-byte frames, AXI stalls up to 4 us (``test-backend_erasure_load``, ``test-backend_erasure_load_diversity``)
     - no overflow, no lost frame
     - 128 of 128 frames, no overrun, no drop, no job took the errata correction
     - 128 of 128 frames, no overrun, no drop, no errata correction
     - yes
   * - Load, 2,000-byte frames (``test-backend_erasure_load_full``, ``test-backend_erasure_load_full_diversity``)
     - no overflow, no lost frame
     - 32 of 32 frames, no overrun, no drop, no errata correction
     - 32 of 32 frames, no overrun, no drop, no errata correction
     - yes
   * - Acquisition at 15 dB, 512 bursts, and 512 noise windows (``test-backend_erasure_acquisition``, ``test-backend_erasure_acquisition_diversity``)
     - at least 98 % acquired, no frame with a failed check delivered as good
     - 98.63 % (505 of 512), none in 512 noise windows, 115 failed codewords and 2 errata corrections
     - 99.02 % (507 of 512), none in 512 noise windows, no failed codeword
     - yes
   * - Symbol error rate at the float model's SER point (``test-backend_erasure_accuracy``, ``test-backend_erasure_accuracy_diversity``)
     - at most 1.2 x the model's over at least 2 x 10^4 symbols
     - 8.94e-3 against 1.02e-2 (0.88 x) at 16.74 dB, 35,139 symbols, as in the release run
     - 9.08e-3 against 9.55e-3 (0.95 x) at 13.82 dB, 38,454 symbols, as in the release run
     - yes
   * - Codeword failure rate at the errors-only 1e-1 point (``test-backend_erasure_codewords``, ``test-backend_erasure_codewords_diversity``)
     - at most 1.2 x the float model's with erasure decoding, below the RTL's errors-only rate, over at least 2,000 codewords
     - 2.90e-2 against 2.90e-2 (1.00 x), errors-only 3.25e-2, 2,000 codewords
     - 2.25e-2 against 2.70e-2 (0.83 x), errors-only 2.45e-2, 2,000 codewords
     - yes
   * - Acquisition at 15 dB over 4,096 bursts in eight parts (``test-backend_erasure_acquisition_4096``)
     - at least 98 %
     - 98.97 % (4,054 of 4,096), the release figure; parts 0 and 1 fail on one codeword each delivered as good with wrong data, as with erasure decoding off
     - not run
     - rate yes, run fails

Latency
-------

The latency scenarios ``latency_realtime_errata``, ``latency_all16_errata``
and ``latency_loaded_errata`` (and their ``_diversity`` forms) replace the
random byte errors of their twins by a pattern that sends the decoder down
its longest path, the errata correction, which spends two more cycles in
Forney's formula than an errors-only one. In every codeword of 13 bytes or
more the case generator moves one symbol of each of four bytes one margin
step past a sector edge, so the candidate list is full and all four
candidates are wrong. Only the errata decode corrects such a codeword, and
the generator draws the positions again until its reference decoder says so.
A 1-byte frame (7 bytes on the air) can never take the errata correction, so
it gets three wrong bytes ahead of a right fourth candidate, which both
decodes correct. The frames are sent at 45 dB, and the loaded channels' own
2,000-byte frames carry the same pattern in all nine codewords.

The margins of the moved symbols still spread by about a step (noise and the
residual ISI), so now and then a wrong byte is decided right or leaves the
list. Every record is therefore held against the bit-true model alone, and
the testbench's ``errata_codeword`` events count the codewords that did take
the errata correction:

===================================  ================  ================
Scenario                             One antenna       Two antennas
===================================  ================  ================
``latency_realtime_errata``          45 of 48          47 of 48
``latency_all16_errata``             91 of 96          92 of 96
``latency_loaded_errata``            255 of 278        269 of 278
===================================  ================  ================

The codewords that missed it were failed or corrected by the errors-only
decode, as the bit-true model decided too, and every record equalled the
model's. The worst single-channel latency grew from 582 to 584 cycles alone
with either antenna count, the two cycles of Forney's formula. With the other
channels loaded it grew from 580 to 582 cycles with one antenna and to 590
with two. The last of sixteen records came 2,009 cycles after the first
channel's end with either antenna count, against 2,001 in the release run.
The loaded channels' own records are not a target, and their worst latency
was 524 cycles with one antenna and 736 with two.

Accuracy and acquisition
------------------------

No codeword of the accuracy runs took the errata correction (their random
parity bytes leave the syndromes uniform), and both gave the symbol counts
and error rates of the release runs. They were run again, with the 250-byte
loads, after the accuracy frames were shortened to 996 bytes and the load
runs' lead and tail were cut (Cost of the back-end tests). The acquisition runs acquired the same
505 and 507 of 512 bursts as the release runs, because the header is decided
before any codeword is decoded. Two codewords of the one-antenna run were
corrected by the errata decode, and the two-antenna run failed none.

Load
----

``test-backend_erasure_load`` and ``test-backend_erasure_load_diversity`` run
the 250-byte loads of their release twins with erasure decoding on. Their
frames carry 0 to 3 byte errors at 30 dB, which the errors-only decode
corrects, and no job took the errata correction. The runs therefore show the
load with erasure decoding enabled, not with the errata path on every job. A
load with the errata pattern of the latency scenarios was not built.

``test-backend_erasure_load_full`` and ``test-backend_erasure_load_full_diversity``
run the 2,000-byte loads in the same way (29.5 million cycles each, about 15
minutes on a loaded machine). Each delivered its 32 frames complete and equal
to the bit-true model, with no overrun, no ring-full drop and no errata
correction. The longest time from a frame's end to its header response was
3,615 cycles with one antenna and 2,209 with two, against the bench's bound of
19,480.

Codeword failure rate
---------------------

``test-backend_erasure_codewords`` (and ``_diversity``) sends 2,000
single-codeword frames of random length (1 to 249 bytes), 125 on each
channel, at the Es/N0 where the float model's errors-only codeword failure
rate is 1e-1 (17.95 dB with one antenna, 15.00 dB per antenna with two, from
``make float-erasure-study``). It runs the same samples with erasure decoding
off and on, each against the bit-true model, and
``dv/backend/compare_erasure.py`` compares the two runs codeword by codeword.
``dv/backend/check_codewords.py`` then counts the failed codewords of the
received frames in both runs and runs the float model on bursts of the same
lengths, offsets and timing phases at the same Es/N0 with noise of its own,
through the errors-only decode and the errata decode at the same setting.
It requires at least 2,000 received codewords, an erasure-mode failure rate
of at most 1.2 times the float model's, and a rate below the RTL's own
errors-only rate on the same streams.

Both runs passed. Each simulation of 146 million cycles took about an hour
of processor time on the loaded machine. The four simulations of the two
targets ran side by side by hand, each with the command and seed of its make
target, because the targets run their two simulations one after the other,
and ``compare_erasure.py`` and ``check_codewords.py`` then ran on their
record files as the targets run them. Every record of all four runs equalled
the bit-true model's.

=====================================  ====================  ====================
Figure                                 One antenna           Two antennas
=====================================  ====================  ====================
Es/N0 (per antenna)                    17.95 dB              15.00 dB
Codewords received                     2,000                 2,000
RTL, errors-only (erasure off)         65 failed, 3.25e-2    49 failed, 2.45e-2
RTL, erasure decoding on               58 failed, 2.90e-2    45 failed, 2.25e-2
Errata corrections, conflicts (RTL)    7, 0                  4, 0
Float model, errors-only               66 failed, 3.30e-2    54 failed, 2.70e-2
Float model, erasure decoding          58 failed, 2.90e-2    54 failed, 2.70e-2
RTL against float, erasure decoding    1.00 x                0.83 x
=====================================  ====================  ====================

The rates are lower than 1e-1 because these frames are single codewords of
random length, and a short codeword sees fewer wrong bytes than the full
codewords of the study's 996-byte frames at the same Es/N0. The off and on
runs agreed on every codeword but the errata corrections, and every errata
correction equalled the model's. Both runs of each antenna count delivered
the same codewords decoded to other data without a flag (one with one
antenna, two with two), which the errata decode neither caused nor removed.
The float model's two-antenna run took no errata correction, so its two
rates are equal there.

Acquisition over 4,096 bursts
-----------------------------

``test-backend_erasure_acquisition_4096`` runs the eight parts of
``acquisition_4096`` with erasure decoding on and sums them with
``dv/backend/combine_acquisition.py``, as ``test-backend_acquisition_4096``
does. All eight parts ran, two or three at a time, 420 to 550 processor
seconds each. Parts 0 to 3 ran under ``make
test-backend_erasure_acquisition_4096``, whose make was stopped after them,
and parts 4 to 7 as ``test-backend_erasure_acquisition_4096_part<n>``, so
``dv/backend/combine_acquisition.py`` was run by hand on the eight part
folders.

=====  ======  ========  =================  ============  ==============
Part   Seed    Acquired  Failed codewords   Errata        Good with
                                            corrections   wrong data
=====  ======  ========  =================  ============  ==============
0      4141    507       105                2             1
1      4142    506       110                0             1
2      4143    505       121                0             0
3      4144    510       122                2             0
4      4145    504       132                1             0
5      4146    509       102                2             0
6      4147    508       123                0             0
7      4148    505       120                0             0
=====  ======  ========  =================  ============  ==============

The parts acquired 4,054 of 4,096 bursts (98.97 %), and the script, which
sums only the parts whose checks passed, gives 98.99 % (3,041 of 3,072),
the figures of the release run with erasure decoding off. The target fails as
it did there: parts 0 and 1 each deliver one codeword as good with data that
was not sent (Known issues), and every record of all eight parts equals the
bit-true model's. Of the 4,096 noise bursts one gave a record (part 4), closed
as aborted with no payload, as in the release run. The errata decode
corrected 7 of the 942 codewords that the errors-only decode failed. The run
with erasure decoding off was not repeated on this RTL, so the comparison is
with the release 1.1 run, which gave the same sums.

Processor time of these runs (user and system seconds of ``make
test-<name>``, shared machine, simulation model already built). The accuracy
and 250-byte load rows are the runs on the shortened scenarios and give user
seconds only, with the case generation, on a heavily loaded machine:

==================================================  =========  ========
Target                                              Processor  Wall
==================================================  =========  ========
``test-backend_erasure_latency``                    574 s      1,830 s
``test-backend_erasure_latency_diversity``          557 s      1,077 s
``test-backend_erasure_latency_loaded``             804 s      1,688 s
``test-backend_erasure_latency_loaded_diversity``   741 s      745 s
``test-backend_erasure_accuracy``                   227 s      362 s
``test-backend_erasure_accuracy_diversity``         222 s      350 s
``test-backend_erasure_acquisition``                452 s      452 s
``test-backend_erasure_acquisition_diversity``      455 s      454 s
``test-backend_erasure_load``                       439 s      607 s
``test-backend_erasure_load_diversity``             424 s      590 s
==================================================  =========  ========

Design review cases
===================

The Design review document names, for every review case, the test that covers
it. At the top level ``test-e2e`` covers case 4 in part (one payload and one
header error response on different channels) and case 11 (a reset with
records in four rings, then new records into the same rings, numbered from 1).

Layout
======

``make pnr`` takes the netlist of ``make synth`` through the OpenROAD flow on
ASAP7 at 2,778 ps with the slow (WC) and fast (BC) corners. On the RTL of
release 1.3 (44bc523) it placed 792,607 standard cells and 38 macros against
571,592 cells from synthesis, 39 % more. Its step logs give 144,759 hold
buffers (129,534 after clock tree synthesis for 99,382 endpoints, where the
repair stopped at its buffer limit and left the rest to the repairs after
routing, 13,427 after global routing for 8,128 endpoints and 1,798 after
detailed routing for 63), 8,210 clock buffers created by clock tree
synthesis and 404 port buffers (185 on inputs, 219 on outputs). At 2b1bc4d it
placed 784,978 standard cells against 569,953 cells from synthesis, with
141,539 hold buffers and 3,656 clock buffers. At 58a56f2 it placed
791,238 standard cells against 571,297 cells from synthesis, with 144,068
hold buffers, 7,485 clock tree buffers and 404 port buffers (185 on inputs,
219 on outputs). On the RTL of release 1.2 it placed 679,832 standard cells and 14
macros against 501,591 cells from synthesis, 36 % more. On the RTL of
release 1.1 it placed 650,108 against 471,516, 38 % more, and the table
sorts those added cells by kind. The counts come from the flow's step logs (``build/pnr/logs``) and, where the logs give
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

The run with erasure decoding
-----------------------------

The first full run after erasure decoding was merged (``.ci/run`` in a fresh
clone with an empty ``HOME``, on the 8-core machine, with other work on it for
about a third of the run) passed, and took far longer than the aim:

============================  =======  ==========================================
Step                          Wall     Note
============================  =======  ==========================================
``lint``                      24 s
``elab``                      3 s
``formal``                    2,142 s  21 proofs, four at a time; the four DMA
                                       proofs with data beats took 515 to
                                       1,352 s each
``test``                      3,374 s  82 tests in 87 runs, none failed and none
                                       known to fail; the three top-level
                                       erasure cases took 1,114 to 1,380 s
``coverage-check``            within   99.1 % of lines, 96.4 % of branches, all
                              test     cover points hit
``mutants``                   4,230 s  41 rows: 30 killed, 10 proved equivalent,
                                       1 waived
``make ci``                   4,230 s  70.5 minutes
============================  =======  ==========================================

That run was made on the tree just before the two Berlekamp-Massey datapaths
were folded into one module, which removed fault row M32, and before the
expected times were refreshed from it. Its step times are wall times under
other work, four to six times the processor times measured later (the four
DMA proofs with data beats, for example, take 728 processor seconds
together, Formal proofs document, section Results).

The run after the cuts
----------------------

We then cut the processor time of every step: the unit tests that write no
coverage data run in the plain build, ``burst_detect`` runs in the plain
build with a coverage instance, the end-to-end model builds at ``-O2``, the
end-to-end cases run as two merged runs in place of six (``e2e`` and
``e2e_erasure``, see Top-level testbench), the two-antenna end-to-end cases
run in the plain build, three back-end coverage instances were dropped, the
latency runs spend two real-length periods after each measured frame end
instead of eight, and the slowest equivalence partition of fault row M30 is
proved by induction. Two fresh clones of the
same tree (8fa45db for the six-core run, e8be3db for the two-core run, which
differ only in targets outside CI and documents) then ran ``.ci/run`` with an
empty ``HOME`` side by side, one under ``taskset -c 2-7`` (six cores) and the
other under ``taskset -c 0,1`` (two cores), every other process moved to
cores 2 to 7. A gate-level simulation shared the six cores for the first half
hour of their run.

============================  ==========  =================  =====================================
Step                          Six cores   Processor seconds  Note
============================  ==========  =================  =====================================
``lint``                      47 s
``elab``                      3 s
``formal``                    2,425 s     about 1,700        23 proofs, three at a time
``test``                      2,388 s     11,921             77 tests in 80 runs on 6 slots, none
                                                             failed and none known to fail
``coverage-check``            within                         99.1 % of lines, 96.5 % of
                              ``test``                       branches, 27 of 27 cover points hit
``mutants``                   2,906 s     2,614              48 rows: 36 killed, 11 proved
                                                             equivalent, 1 waived
``make ci``                   2,906 s     about 16,300       48.4 minutes
============================  ==========  =================  =====================================

The formal figure is the sum of the solo measurements of the Formal proofs
document, the others are the runners' own sums. The two-core run had not
finished when this was written (see doc/known_issues.rst for its state). By
its processor time ``make ci`` needs at least 34 minutes on eight cores and
136 on two, so neither aim is met. The longest test, ``e2e_erasure``, alone
takes 1,606 processor seconds, and the back-end measurements simulate about
216 million cycles at about 20 us a cycle (Cost of the back-end tests).

The run of release 1.2
----------------------

After the run above the back-end measurements were shortened (Cost of the
back-end tests), ``fe_timestamp_records`` moved to the plain build,
``cover-burst_detect`` runs the four scenarios that give its coverage, the
register test's fault rows stopped at their first failed check (they now run
the register block bench instead), and fault row
M15 is proved with the CORDIC as a black box. A fresh clone of the release
tree (cdf6c6a, later commits change documents and the gate-level register
test only) then ran ``.ci/run`` with an empty ``HOME`` on all eight cores.
Four back-end simulations of the codeword target and two gate-level runs
shared the machine for the whole run, so its times are long and its
processor seconds are inflated:

============================  ==========  =================  =====================================
Step                          Wall        Processor seconds  Note
============================  ==========  =================  =====================================
``lint``                      61 s
``elab``                      3 s
``formal``                    2,432 s                        23 proofs
``test``                      1,920 s     12,963             77 tests in 80 runs on 8 slots, none
                                                             failed and none known to fail
``coverage-check``            within                         99.1 % of lines, 96.5 % of
                              ``test``                       branches, 27 of 27 cover points hit
``mutants``                   2,435 s     2,805              48 rows: 36 killed, 11 proved
                                                             equivalent, 1 waived
``make ci``                   2,435 s                        40.6 minutes
============================  ==========  =================  =====================================

Measured one by one on the loaded machine, the cuts saved about 560
processor seconds in the back-end measurements, 210 in the front-end tests
and 96 in the fault rows, so ``make ci`` still needs about 16,000 processor
seconds, at least 33 minutes on eight cores and 133 on two. Neither aim is
met, and no run held to two cores was made. We also looked at three other
cuts and left them. A coverage instance of ``e2e_erasure`` or ``e2e_stall``
does not pay, because the points that only they hit come late in their runs
(the last of ``e2e_erasure`` after about two thirds of it, none of
``e2e_stall``'s five in its first half). Compiling the models with profile
feedback would add a second compile of the two largest files of each model,
several processor minutes each. Cheaper forms of the M40 proof (optimizing
both designs after memory mapping, a bit-by-bit proof) took longer than the
present one.

Erasure decoding study
======================

We measured with the float model what erasure decoding buys on real bursts,
which setting of ``ERASURE_CTRL`` to recommend, and whether the check
syndromes ``M(n)`` of the Design specification, section Erasure decoding,
keep the errata decode from accepting random words more often than the
errors-only decode. ``make float-erasure-study`` runs
``dv/pymodel/erasure_study.py`` on two worker processes, writes its log to
``build/float_erasure/study.log`` and its tables to
``build/float_erasure/results.rst``. Its seeds are fixed. It is a plain
target and not a test, and its figures are not limits. The run behind the
figures below took 63 minutes on the shared 8-core machine at a load average
of about 10. ``make float-erasure-study-quick`` is a smoke run of about two
minutes with 12 bursts a point and at most 2 x 10^5 random words a count.

The float model follows the specification section by section: the margin and
side of every symbol from the float corrected angle, with the rule applied
to the angle in units of 65,536 a turn, the bit reliabilities of the frame
sync (symbol 13 from the header decision against ``f_frame``), the byte
reliability and candidate list of the payload unit, both decodes and the
selection. Its GF(2^8) arithmetic and decoders are its own. ``test-model``
checks them against reedsolo, which must give the same errors-only result on
random words and the same correction of every errata pattern within
``2e + f <= 6 - M(n)`` unless the errors-only decode miscorrects it first.
It then compares the float model with the bit-true model:

* Margins and sides of the bit-true detector must follow the rule exactly on
  ``diff_phase - frequency``, and those of the float detector on the same
  symbols must equal them wherever the two frequency estimates lie within 40
  LSB and the angle is clear of a step edge by their gap plus 3 LSB.
* Bit reliabilities of the bit-true frame sync must equal those of the float
  frame sync run on the same decisions. Only the two bits of symbol 13, whose
  margin comes from the float ``f_frame``, and symbols exactly on a step
  edge may differ, by one step.
* Records and the counters ``CNT_ERRATA_CW`` and ``CNT_CONFLICT`` of the
  bit-true payload unit and decoder must equal the float decodes of the same
  bits and reliabilities. This covers 196 frames and an aborted one, their
  tokens interleaved over 16 channels, under eight values of
  ``ERASURE_CTRL``, and 16 noisy frames of 1,992 bytes at 18 dB through the
  bit-true chain.

No disagreement remained in the run of ``test-model`` on the merged models.
Eight of the 261,120 bit reliabilities of the chain run differed by one step,
all of them inside the allowance.

Bursts and codewords
--------------------

Every burst is set up as in the diversity study: an offset of +500 or -500 Hz,
a uniform random timing phase, carrier phase and ramp phase, 100 noise
symbols ahead of the ramp, ``RAMP_DELTA`` 0x4C0 and the stream of the latest
burst start before the sync word. The frame holds 996 bytes, so that all four
of its codewords have ``n = 255``. With two antennas both receive the same
burst with their own carrier phase and independent noise, and Es/N0 is given
per antenna. The chain runs from the matched filter through the burst
detector, timing, detector and frame sync of the float model. The front end
is not modelled, nor fading, adjacent channels or the fixed-point arithmetic.

A frame counts only when its header decodes to the one sent. Each of its
codewords is then decoded once errors-only and once for every threshold
``T`` of 2, 4, 6, 8, 10 and 12 and every ``F`` from 1 to 5, all on the same
received bytes and reliabilities, and the result is compared with the sent
codeword. A codeword is failed when it is delivered failed (a conflict
included) and wrong when it is delivered good with data other than the sent
data. Each point holds 500 bursts, and the single antenna gets 19 dB as well
because its errors-only failure rate crosses 1e-1 near 18 dB.

The table gives failed and wrong codewords as counts, errors-only first and
then for ``T = 2`` with ``F`` of 3, 4 and 5 and for the reset value ``T = 4,
F = 5``. The bursts that the burst detector missed and the frames whose
header was not the one sent follow the codeword count in parentheses when
there are any.

==========  ==============  ===========  ===========  ==========  ==========  ==========  ==========
Es/N0 (dB)  Codewords       Byte errors  Errors-only  T 2, F 3    T 2, F 4    T 2, F 5    T 4, F 5
            (missed, lost)  a codeword
==========  ==============  ===========  ===========  ==========  ==========  ==========  ==========
**One antenna**
----------------------------------------------------------------------------------------------------
12          884 (202, 77)   104.1        733 / 151    731 / 153   733 / 151   729 / 155   729 / 155
13          1,456 (78, 58)  71.5         1227 / 229   1222 / 234  1227 / 229  1227 / 229  1227 / 229
14          1,824 (18, 26)  43.4         1518 / 306   1510 / 314  1518 / 306  1508 / 316  1508 / 316
15          1,960 (1, 9)    23.7         1637 / 323   1629 / 331  1637 / 323  1631 / 329  1631 / 329
16          1,988 (0, 3)    11.5         1654 / 322   1642 / 336  1654 / 322  1650 / 326  1650 / 326
17          1,996 (0, 1)    4.97         1198 / 236   1180 / 238  1198 / 234  1190 / 240  1190 / 240
18          1,996 (0, 1)    1.76         183 / 36     173 / 31    177 / 35    173 / 36    177 / 36
19          2,000           0.50         5 / 0        4 / 0       5 / 0       4 / 0       4 / 0
**Two antennas**
----------------------------------------------------------------------------------------------------
12          1,684 (73, 6)   25.1         1396 / 288   1394 / 290  1396 / 288  1396 / 288  1396 / 288
13          1,952 (9, 3)    12.3         1624 / 318   1618 / 324  1624 / 318  1616 / 326  1616 / 326
14          2,000           5.19         1268 / 220   1260 / 222  1266 / 220  1256 / 224  1256 / 224
15          2,000           1.82         204 / 37     187 / 34    200 / 37    186 / 38    185 / 38
16          2,000           0.49         3 / 1        3 / 0       3 / 0       3 / 0       3 / 0
17          2,000           0.10         0 / 0        0 / 0       0 / 0       0 / 0       0 / 0
18          2,000           0.02         0 / 0        0 / 0       0 / 0       0 / 0       0 / 0
==========  ==============  ===========  ===========  ==========  ==========  ==========  ==========

Each cell holds failed / wrong codewords. Every setting runs on the same
codewords, so a difference between two columns is a count of codewords that
the decodes treated differently, not noise between samples.

Erasure decoding gains little on these bursts. At the errors-only 1e-1
failure point, 17.95 dB with one antenna and 15.00 dB with two, the best
settings lower the failure rate from 1.00e-1 to about 9.5e-2 and 9.1e-2,
which is worth less than 0.1 dB. The reason is the list. With ``M = 1`` and
``f = 5`` the errata decode corrects no error outside the list, so it repairs
a codeword only when all of its four or five wrong bytes are among its five
least reliable bytes. Even at 18 dB with one antenna the byte reliability 0
holds about three right bytes for every two wrong ones:

==========  ======  ======  ======  ======  ======
Es/N0 (dB)  r = 0   r = 1   r = 2   r = 3   r = 4
==========  ======  ======  ======  ======  ======
14, one     0.541   0.426   0.334   0.240   0.172
18, one     0.379   0.160   0.059   0.018   0.007
15, two     0.376   0.170   0.058   0.019   0.005
==========  ======  ======  ======  ======  ======

The table gives the share of wrong bytes among the bytes of each
reliability. Because a 255-byte codeword has several bytes of reliability 0
or 1 at every Es/N0 of the study, the list is full at ``T = 2`` already, and
thresholds of 4 to 12 change nothing but a few codewords at the highest
Es/N0.

``F`` of 1 and 2 never differ from the errors-only decode, and that holds at
every length. With ``f <= 2`` erasures and ``2e + f <= 5`` the errata decode
covers at most three wrong bytes, which the errors-only decode covers too,
and two corrections within three bytes of the same word are the same
codeword. For ``n <= 12`` (``M = 3``) the same argument holds for every
``F``, so erasure decoding does nothing for codewords of 1 to 6 data bytes,
and for ``n`` from 13 to 74 (``M = 2``) only ``F`` of 4 or 5 can repair more
than the errors-only decode.

Most wrong codewords come from the errors-only decode itself. At
``n = 255`` a word far from every codeword lies within three bytes of one
with probability 0.161, so about a sixth of the codewords that the
errors-only decode cannot repair are delivered good with wrong data, with
erasures enabled or not. The conflicts catch a few of them and lose a few
good codewords, summed over all points of the study:

==================  ===========  ===========  ===========  ===========
Antennas            T 2, F 3     T 2, F 4     T 2, F 5     T 4, F 5
==================  ===========  ===========  ===========  ===========
One (14,104 cw)     9 caught,    2 caught,    6 caught,    6 caught,
                    0 lost       0 lost       3 lost       4 lost
Two (13,636 cw)     9 caught,    1 caught,    7 caught,    7 caught,
                    1 lost       0 lost       0 lost       0 lost
==================  ===========  ===========  ===========  ===========

The errata corrections themselves can be wrong, and with ``F = 3`` or ``5``
they add more wrong codewords than the conflicts remove (1,637 and 1,631
wrong against 1,603 errors-only with one antenna). ``F = 4`` does not,
because at ``n >= 75`` four erasures leave two check syndromes, so a random
word is accepted with probability 1.5e-5 instead of the 3.9e-3 of five.

Recommended setting
-------------------

The rule was fixed before the run. A setting is eligible when, with one
antenna and with two and at every Es/N0, it delivers no more wrong codewords
than the errors-only decode of the same codewords. Among the eligible
settings we take the one with the lowest mean of its two failure rates at the
errors-only 1e-1 failure points, each interpolated log-linearly between the
neighbouring Es/N0. Ties go to the smaller ``F`` and then the smaller ``T``.

=============  ============  ===================  ===================
Setting        Eligible      Failure, one         Failure, two
                             antenna at 17.95 dB  antennas at 15.00 dB
=============  ============  ===================  ===================
Errors-only                  1.00e-1              1.00e-1
T 2, F 5       no            9.47e-2              9.12e-2
T 2 to 12,     no            9.47e-2              9.17e-2
F 3
T 4 to 12,     no            9.68e-2              9.07e-2
F 5
T 2, F 4       yes           9.69e-2              9.80e-2
T 4 to 12,     yes           9.84e-2              9.80e-2
F 4
F 1 or 2       yes           1.00e-1              1.00e-1
=============  ============  ===================  ===================

The rule recommends ``T = 2, F = 4``. The reset value ``T = 4, F = 5`` fails
the wrong-data condition at 12 dB and 14 to 17 dB with one antenna and at 13
to 15 dB with two, by 1 to 10 codewords a point. The differences between the settings
are a few tens of codewords in 14,000, so the ranking between ``F = 3``,
``4`` and ``5`` would not survive a change of the rule, whereas the two
structural facts above (``F <= 2`` does nothing, and ``F = 5`` at
``n >= 75`` is the only errata decode as permissive as the errors-only
decode) hold at any sample size.

Check syndromes
---------------

The study works out ``P0(n)`` and ``P(n, f, M)`` of the specification in
rational arithmetic at every length from 7 to 255, which covers every
single-codeword frame (``n`` is the length plus 6) and the last codeword of
every longer frame. ``dv/pymodel/erasure_study.py --exact-only`` writes just
these rates, one row a length with ``P0``, ``P`` for every ``f`` and their
ratio, in a few seconds. The smallest ``M`` for which no ``f`` from 0 to ``6 - M``
accepts more often than the errors-only decode equals the specification's
``M(n)`` at all 249 lengths:

===========  ===  ========================  ==================================
Lengths      M    Least ``P0 / P`` worst f  With ``M - 1`` at the last length 
===========  ===  ========================  ==================================
7 to 12      3    34.7 (n = 7)              1.53e-5 against 1.30e-5 (n = 12)
13 to 74     2    1.105 (n = 13)            3.91e-3 against 3.82e-3 (n = 74)
75 to 255    1    1.019 (n = 75)            no smaller M
===========  ===  ========================  ==================================

The last column gives the errata rate with one check syndrome fewer against
``P0`` at the last length of the band, which is why the band ends there.

To confirm the formula the study counts acceptances with the decoders
themselves. A batch implementation of the float model's Berlekamp-Massey
iterations and Chien sweep first has to agree with the float model's own
decoders on 5,400 words, half of them correctable. Each count then draws
uniformly random syndromes. The syndromes of a uniformly random word are
uniformly random, because the syndrome map is linear and onto for
``n >= 6``, and a second count of 2 x 10^5 random words of each length, run
through the syndrome computation, checks that. The errata decode gets a full
list at ``F = 5`` with random distinct positions, of which it uses
``6 - M(n)``. An interval is two-sided at 99 % (Clopper-Pearson):

=====  ==============  ===  =========  =================  ==================  ============
n      Decode          M    Exact      Counted            99 % interval       Words
=====  ==============  ===  =========  =================  ==================  ============
7      errors-only          2.07e-6    17 in 10^7         8.3e-7 to 3.1e-6    0 in 2e5
7      errata          3    5.96e-8    0 in 10^7          0 to 5.3e-7         0 in 2e5
12     errors-only          1.30e-5    116 in 10^7        9.0e-6 to 1.5e-5    4 in 2e5
12     errata          3    5.96e-8    1 in 10^7          5.0e-10 to 7.4e-7   0 in 2e5
12     errata          2    1.53e-5    145 in 10^7        1.2e-5 to 1.8e-5    2 in 2e5
13     errors-only          1.69e-5    166 in 10^7        1.4e-5 to 2.0e-5    3 in 2e5
13     errata          2    1.53e-5    133 in 10^7        1.1e-5 to 1.7e-5    3 in 2e5
20     errors-only          6.72e-5    424 in 6 x 10^6    6.2e-5 to 8.0e-5    17 in 2e5
20     errata          2    1.53e-5    146 in 10^7        1.2e-5 to 1.8e-5    4 in 2e5
40     errors-only          5.82e-4    392 in 687,049     5.0e-4 to 6.5e-4    110 in 2e5
40     errata          2    1.53e-5    142 in 10^7        1.1e-5 to 1.8e-5    1 in 2e5
74     errors-only          3.82e-3    750 in 2 x 10^5    3.4e-3 to 4.1e-3    783 in 2e5
74     errata          2    1.53e-5    138 in 10^7        1.1e-5 to 1.7e-5    1 in 2e5
74     errata          1    3.91e-3    832 in 2 x 10^5    3.8e-3 to 4.6e-3    796 in 2e5
75     errors-only          3.98e-3    807 in 2 x 10^5    3.7e-3 to 4.4e-3    816 in 2e5
75     errata          1    3.91e-3    781 in 2 x 10^5    3.6e-3 to 4.3e-3    787 in 2e5
100    errors-only          9.53e-3    1909 in 2 x 10^5   9.0e-3 to 1.0e-2    1884 in 2e5
100    errata          1    3.91e-3    806 in 2 x 10^5    3.7e-3 to 4.4e-3    818 in 2e5
150    errors-only          3.25e-2    6429 in 2 x 10^5   3.1e-2 to 3.3e-2    6443 in 2e5
150    errata          1    3.91e-3    811 in 2 x 10^5    3.7e-3 to 4.4e-3    767 in 2e5
200    errors-only          7.74e-2    15405 in 2 x 10^5  7.6e-2 to 7.9e-2    15169 in 2e5
200    errata          1    3.91e-3    833 in 2 x 10^5    3.8e-3 to 4.6e-3    767 in 2e5
255    errors-only          1.61e-1    32387 in 2 x 10^5  1.60e-1 to 1.64e-1  32399 in 2e5
255    errata          1    3.91e-3    752 in 2 x 10^5    3.4e-3 to 4.1e-3    794 in 2e5
=====  ==============  ===  =========  =================  ==================  ============

The rows with ``M = 2`` at ``n = 12`` and ``M = 1`` at ``n = 74`` try the
neighbouring band. Every exact value lies inside both 99 % intervals, so the
counts do not contradict the formula anywhere. They cannot resolve the band
edges themselves, where the two rates differ by 2 to 18 %, and at ``n <= 12``
the errata rate of 6e-8 is far below what 10^7 draws can see. The edges rest
on the exact arithmetic, which the counts confirm at the rates they can
reach.

``make float-erasure-accept`` runs the exact rates and the counts alone in
about five minutes. It also counts lists shorter than the decoder takes,
where the errata decode must find errors beside the erasures. The rows above
come out the same, and these are added:

=====  ===========  ===  =========  ==================  ==================
n      Erasures f   M    Exact      Counted             99 % interval
=====  ===========  ===  =========  ==================  ==================
74     2            2    4.28e-6    42 in 10^7          2.7e-6 to 6.2e-6
75     3            1    1.09e-3    396 in 365,496      9.5e-4 to 1.2e-3
100    4            1    1.53e-5    144 in 10^7         1.2e-5 to 1.8e-5
255    1            1    1.90e-3    397 in 210,494      1.7e-3 to 2.1e-3
255    2            1    1.50e-5    179 in 10^7         1.5e-5 to 2.2e-5
255    3            1    3.83e-3    799 in 2 x 10^5     3.6e-3 to 4.4e-3
255    4            1    1.53e-5    157 in 10^7         1.3e-5 to 1.9e-5
=====  ===========  ===  =========  ==================  ==================

Each exact value again lies inside its interval, and inside that of the
2 x 10^5 random words run through the syndromes. The 1.50e-5 at ``n = 255``
and ``f = 2`` lies close to the lower end (1.46e-5).

Canceller float study
=====================

Before the RTL of the interference canceller runs, we measured with the float
model how much of a neighbour's emission it removes, and fixed the values
marked (study) in the Design specification, section Adjacent-channel
interference canceller. ``make float-canceller-study`` runs
``dv/pymodel/canceller_study.py`` on two worker processes and writes its log to
``build/float_canceller/study.log`` and every figure to
``build/float_canceller/results.json``. Its seeds are fixed. It is a plain
target and not a test, and its figures are not limits. The run behind the
figures below took 18 minutes on two cores of the shared 8-core machine, and
an earlier run without the first rule at ``FAST`` 4 gave the same figures.
The figures come from a run of the float model before three changes that the
design review of the specification brought: the acquisition holds the slow
step for 16 computes after it ends, the rise detector's floor follows the
short average during the warm-up, and a pairing that is not active keeps its
taps clear. The float model has them now and agrees with the bit-true model
in ``test-model``, but the study was not run again with them. They act only
right after an acquisition, an enable and a pairing change, which the study's
streams pass once each.
``make test-canceller_smoke`` is a test of 7 seconds on one core: two victim
bursts at 42 dB with the source 25 kHz above, which must stay within 1.5 times
the SER with no source, below a third of the SER without cancellation, and
with the residual at least 10 dB under the noise.

==============================================  ===================================  ================================
Figure                                          Value                                Make target
==============================================  ===================================  ================================
Emission of the source pulse into the           -52.4 dBc, above and below           ``make float-canceller-study``,
adjacent channel                                                                     ``make test-framegen``
L1, source level for a victim SER of 1e-1       39.9 dB (+25 kHz), 39.8 dB           ``make float-canceller-study``
without cancellation, one antenna               (-25 kHz) above the victim
Victim SER at L1 with cancellation against      1.11e-2 against 9.76e-3, 1.14 x      ``make float-canceller-study``
no source, 27,760 symbols each                  (+25 kHz); 1.10e-2, 1.12 x
(target at most 1.5 x)                          (-25 kHz); met
Convergence at L1, ``FAST`` 4                   720 to 800 symbols to within 1 dB    ``make float-canceller-study``
                                                of the floor, 14.5 dB under the
                                                victim's noise
Convergence at L1 + 8 dB, ``FAST`` 4            1,344 to 1,376 symbols               ``make float-canceller-study``
Residual over a victim burst at L1, with and    15.5 dB and 12.9 dB under the        ``make float-canceller-study``
without the rise detector (one antenna)         noise, SER 1.11e-2 and 1.44e-2
Float canceller against the bit-true one,       within -46 dB (two antennas, 46 dB)  ``make test-model``
same stream and tokens                          and -41 dB (one antenna, 40 dB) of
                                                the leakage, same exponents and
                                                steps
Values fixed                                    N 48, J0 40, D 48, ``TAP_FRAC`` 36,  ``make float-canceller-study``
                                                ``NORM_UP`` 6, ``RISE_DELTA`` 768,
                                                ``FAST`` 4 (was 5), ``SLOW`` 10
==============================================  ===================================  ================================

Streams and levels
------------------

The source transmitter shapes its symbols with the root-raised-cosine of roll-off
0.6 cut to six symbols with no window, so its spectrum keeps the sidelobes of the
cut. Through the CIC and the channel filter of the channel 25 kHz away it puts
-52.4 dBc into that channel, measured over 20,000 random symbols as the power at
the neighbour's filter output over the power at its own filter output. The
frame generator makes both channels' boundary streams at 840 kS/s, where 150 ADC
words are five samples, so the CIC is the FIR of five boxes of five samples and
its decimation by 5 gives the 168 kS/s of the channel filter. ``CF_COEF`` and the
decimation by 4 follow, then the block normalization of the Design
specification, section Front end, to 12-bit mantissas and exponents. The source
appears in the victim's band at the difference of the two tuners' increments,
which the canceller's rotation follows. The victim's boundary is its own burst
(the pulse of the other tests, 16 symbols under a Hann window), the source's
leakage and white noise of the victim's Es/N0, and the source's boundary is its
own burst and noise of the same density. The normalization's own delay of 16
periods is left out. The source's leakage pulse at the victim's boundary lies
wholly within 24 periods either side of the symbol's centre.

The victim's bursts are those of the search for the SER point (1,000-byte
frames, +500 or -500 Hz, uniform timing, carrier and ramp phase) at the float
model's 1e-2 point, 16.74 dB with one antenna and 13.82 dB per antenna with
two. The noise sits at 2**18 in matched-filter output units, two octaves under
the back-end tests, so that a source 50 dB above the victim stays inside the
channel filter's range. The squelch opens 3.5 log2 units above the noise's
short-term power and closes 2 below that, as in the back-end tests. The source
sends a 2,000-byte burst (5,500 symbols) 100 symbols into the stream, with an
offset uniform in +-500 Hz and its own timing and carrier phase on each
antenna. The canceller starts at the ``ready`` period of the source's first
symbol, 26 symbols after the source's ramp, and the victim's ramp comes 1,000
symbols later, inside the source's burst. The source level is in dB above the
victim, both as power per unit symbol.

What the float receiver models
------------------------------

The canceller's float model (``dv/pymodel/canceller.py``) follows the
specification without quantization of the signal path. Taps, leakage, rotation
and error are complex floats, the rotation is the exact ``exp(+j*phi)``, and the
update is ``w += es * conj(Y) * 2**(NORM_UP - TAP_FRAC - 2*emax - step)``, the
same number as the bit-true update, with the specification's clamps. The control
path (ring, usable set, ``ready``, block decisions, clears, rise detector) is the
specification's integer logic. The source's symbols are the float model's own:
its burst detector, timing and interpolated symbols of both antennas, with the
exponent that the timing unit would give them and the squelch bit of the
source's burst detector. The victim's receiver is the float model too, and runs
on the canceller's output sample by sample, so that the step reads the victim's
squelch (or acquisition) as the previous output left it. The frame sync is not
run in that loop. Every burst start is taken to search for 64 symbols from its
acquisition, and the start on the victim's own ramp to hold the frame open to
its last symbol and search 64 symbols more. Errors are counted as in the search
for the SER point, over the bursts that were found and did not slip.

The bit-true model's ``canceller`` command and the float model run on the same
stream in ``test-model``: a 200-byte source burst at 46 dB on two antennas and
at 40 dB on one, its tokens from the float receiver with the mantissas rounded,
and the victim's frame sync marked active over 200 periods. The outputs of
5,848 and 2,924 samples differ by 46 dB and 41 dB less than the leakage, and
every exponent and step decision is the same. The test asks for 30 dB.

Symbol error rate against the source level
------------------------------------------

Each cell is the victim's SER over 8 bursts (22,208 symbols when none was lost).
"First rule" is the specification's first step rule (the victim's squelch in the
slow-step condition) with the reset value ``FAST`` 5, and "acquisition" the
rule adopted after this study with ``FAST`` 4 (below). A burst that slipped or
was missed is left out and counted in parentheses. With no source the victim's
SER is 1.03e-2 on one antenna and 1.03e-2 on two, over 22,208 symbols each.

=====  ==========  ==========  ===========  ==========  ==========  ===========
Level  Without,    First rule  Acquisition  Without,    First rule  Acquisition
(dB)   +25 kHz     +25 kHz     +25 kHz      -25 kHz     -25 kHz     -25 kHz
=====  ==========  ==========  ===========  ==========  ==========  ===========
**One antenna**
-------------------------------------------------------------------------------
32     1.88e-2     1.09e-2     1.11e-2      1.81e-2     1.08e-2     1.14e-2
36     3.53e-2     1.18e-2     1.11e-2      3.54e-2     1.15e-2     1.08e-2
40     1.00e-1     1.32e-2     1.16e-2      9.77e-2     1.25e-2     1.17e-2
44     2.31e-1     1.31e-1     1.16e-2      2.00e-1     1.53e-1     1.18e-2
       (3 s)       (1 s)                    (6 s)       (2 s)
48     all 8 s     all 8 s     1.31e-2      all 8 s     all 8 s     1.34e-2
**Two antennas**
-------------------------------------------------------------------------------
32     1.45e-2                 1.05e-2      1.39e-2                 1.05e-2
                                            (1 m)
36     2.15e-2                 1.00e-2      2.12e-2                 1.12e-2
                               (1 m)        (1 m)
40     6.08e-2                 1.03e-2      5.43e-2                 1.06e-2
       (2 m)                                (2 m)
44     9.08e-2                 1.18e-2      1.07e-1                 1.11e-2
       (2 s)                                (3 m, 2 s)
48     1.30e-1                 2.98e-2      9.36e-2                 1.41e-2
       (5 s)                                (6 s)
=====  ==========  ==========  ===========  ==========  ==========  ===========

Without cancellation the victim reaches 1e-1 at 39.9 and 39.8 dB on one antenna
(L1, found by bisection on 16 bursts a step) and two antennas stay below it up
to about 44 dB. From 44 dB on, the first rule fails: the uncancelled leakage
holds the victim's squelch open, and above about 45 dB it also starts a burst
on the victim, whose search holds the slow step too, so the canceller never
leaves the slow step. Its residual over the victim's burst was 2.9 and 3.4 dB
above the noise at 44 dB and 8.7 dB above at 48 dB. The first rule with
``FAST`` 4 fails in the same way (SER 5.47e-2 and 9.33e-2 at 44 dB, residual
0.9 dB under and 0.4 dB above the noise, every burst lost at 48 dB, and on two
antennas 8.35e-2 and 1.01e-1 at 44 dB), so the step size does not cure it. This
was our first
redesign: the victim's squelch leaves the rule, and the timing unit's
acquisition (from the burst start to the acquisition point) takes its place,
so that the slow step still covers the victim's burst from its start until the
frame sync searches. With it the victim stays within 1.14 x of its SER with no
source up to 44 dB and within 1.30 x at 48 dB on one antenna. At 48 dB the
canceller has not reached its floor when the victim's burst comes 1,000 symbols
after the start (below), which costs 2.9 x on two antennas at +25 kHz, whose
residual was 10.2 dB under the noise against 13.4 dB at -25 kHz.

The check at L1 used 10 bursts a side (27,760 symbols). With the acquisition
rule and ``FAST`` 4 the victim's SER was 1.11e-2 and 1.10e-2 against 9.76e-3
with no source on the same bursts and noise, 1.14 x and 1.12 x. The first rule
gave 1.28e-2 and 1.12e-2 with ``FAST`` 5 (1.31 x and 1.14 x) and 1.12e-2 and
1.08e-2 with ``FAST`` 4 (1.15 x and 1.11 x), which meets the target at L1 too,
because there the leakage does not yet open the squelch. The
residual over the victim's bursts was 15.3 dB under the noise. Without
cancellation the SER was 9.93e-2 and 9.44e-2.

Steps
-----

A step register value ``s`` is a normalized LMS step of about ``2**-(s + 0.9)``:
the sum of ``|y_k|**2 * 4**(e_k - emax)`` over the usable set averaged
``2**29.1`` over the updates, and ``NORM_UP - TAP_FRAC`` is -30. The steps at L1
(+25 kHz, 22,208 symbols each, the victim's ramp 1,000 symbols after the
start), with the residual against the noise before and during the victim's
burst:

====  ====  ========  ==============  ==============
FAST  SLOW  SER       Residual        Residual
                      before (dB)     during (dB)
====  ====  ========  ==============  ==============
3     8     1.43e-2   -11.9           -12.5
3     10    1.20e-2   -11.9           -12.9
3     12    1.22e-2   -11.9           -12.4
4     8     1.39e-2   -14.5           -13.6
4     10    1.13e-2   -14.5           -15.2
4     12    1.16e-2   -14.5           -14.9
5     8     1.41e-2   -13.2           -12.9
5     10    1.19e-2   -13.2           -13.9
5     12    1.24e-2   -13.2           -13.6
====  ====  ========  ==============  ==============

``FAST`` 5 has not converged 1,000 symbols after the start, and ``FAST`` 3
converges faster to a floor 3 dB higher. ``SLOW`` 8 lets the victim's own signal
move the taps during its burst. We set ``FAST`` 4 and keep ``SLOW`` 10.

Convergence is counted from the canceller's start (the ``ready`` period of the
source's first symbol) on 8 runs a point with no victim burst. The residual is
the leakage less the canceller's estimate, against the victim's noise, averaged
over the runs and over 64 symbols, and the time is the first at which it lies
within 1 dB of its mean over symbols 1,200 to 1,800:

===============================  ============  ============  ============
Design                           Floor (dB)    L1            L1 + 8 dB
===============================  ============  ============  ============
Acquisition rule, ``FAST`` 4     -14.5, -16.2  720, 800      1,344, 1,376
Acquisition rule, ``FAST`` 3     -11.5, -14.6  320, 368      736, 800
Acquisition rule, ``FAST`` 5     -16.0         1,248         not within
                                                             1,800
First rule, ``FAST`` 5           -15.5         1,328, 1,280  never, the
                                                             residual
                                                             stays 8.8 dB
                                                             above the
                                                             noise
===============================  ============  ============  ============

The two times are +25 and -25 kHz, the floors those at L1 and L1 + 8 dB. The
leakage was 1.5 dB above the noise at L1 and 9.5 dB above it at L1 + 8 dB. A
victim burst is therefore protected from about 26 + 800 symbols (79 ms) after
the source's ramp at L1, and from about 1,400 symbols (133 ms) at L1 + 8 dB.

Burst start and the rise detector
---------------------------------

Without the rise detector the fast step runs for the 20 or so samples between
the victim's ramp reaching the canceller and its burst start, and the victim's
signal moves the taps, which then stay at the slow step for the whole burst. On
8 bursts at L1 (4 a side), one antenna:

==============  ================  ===============  ========  ==============
Rise detector   First 64 symbols  Whole burst      SER       Ramps covered
==============  ================  ===============  ========  ==============
With            -15.2 dB          -15.5 dB         1.11e-2   8 of 8
Without         -12.7 dB          -12.9 dB         1.44e-2   0 of 8
==============  ================  ===============  ========  ==============

The residual before the burst was 14.7 dB under the noise. On two antennas at
L1 the residual was 17.1 and 15.8 dB under the noise over the first 64 symbols
with and without the detector (SER 9.91e-3 and 1.11e-2), and the detector held
the step at every ramp with ``RISE_DELTA`` 768. At L1 + 8 dB it held none: the
detector looks at the delay line's input, where the leakage lies 9.5 dB above
the noise, and the victim's ramp raises that power by less than the 3 octaves
of ``RISE_DELTA``. The cost was small there (SER 1.33e-2 on one antenna and
1.28e-2 on two, the same with and without the detector, residual 11.8 and 13.9
dB under the noise) because the canceller was still converging. A lower
``RISE_DELTA`` would start slow spells on the noise, so we keep 768 and record
this as a limit.

Values
------

N = 48 and J0 = 40 cover the source's leakage pulse, which lies within 24
periods either side of the symbol's centre at the boundary, and leave a tap
window centred on it. D = 48 is the only delay that the specification allows
with this lead: it must be a multiple of 16 and at least ``J0 + 8``, and at 64 a
token 64 positions newer could take the ring slot of a symbol that is still in
the window, because the ring has 16 slots. ``TAP_FRAC`` 36 keeps the largest tap
seen (1.1 % of the range) 6.5 bits under the limit. ``NORM_UP`` 6 makes a step
register value a normalized step of about ``2**-(s + 0.9)``. ``RISE_DELTA``
stays 768 (see above), ``FAST`` becomes 4 and ``SLOW`` stays 10.

Only the linear emission of a source the block receives is removed, the float
receiver's source symbols are the float model's own at 50 to 60 dB Es/N0, and
the study used one source pulse. A source with a longer pulse or a stronger
emission may need more taps, and the convergence time grows with the level, as
the table shows.
