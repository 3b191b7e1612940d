============
Known issues
============

This list holds every missed target, failing test, unbuilt feature and known
weakness of the block as it stands, one line and a reason each. Tests named
here are listed in ``dv/known_issues.txt`` and run in every ``make test``, so
their state is visible on each run.

Missed targets and failing tests
================================

No test of ``make test`` fails and ``dv/known_issues.txt`` is empty.

The CI time aim on 2 cores, 90 minutes, is not met with the interference
canceller. A ``.ci/run`` in a fresh clone held to two cores (``taskset -c
6,7``, with other work on the other six) took 120.5 minutes (``make ci``
7,227 s: proofs 2,341 s, tests 6,241 s for 11,196 processor seconds, fault
rows 1,844 processor seconds). That run had the CI settings and tests of
39960ab, before the ID register's revision 4 and the back-end test changes
outside CI were added. Keeping the end-to-end model's loops rolled, compiling
the back-end model with profile feedback and running thirteen more tests in
the plain build took about 850 processor seconds off the tests against the
run before, which is not enough. An earlier
``.ci/run`` of 5bbe297 on all 8 cores of a quiet machine took 33.1 minutes
(``make ci`` 1,974 s), which meets the 8-core aim.

The canceller added five back-end tests, two end-to-end cases
(``e2e_cancel`` 600 processor s in that run), the unit testbench with its
coverage instance, eight fault rows and five proofs, and
``e2e_reset_pulse`` and ``e2e_gap_in_frame`` joined ``make test`` since. It
also made the long back-end tests about three times slower
(``backend_acquisition_diversity`` 716 processor s against 278 at release
1.2). The cause was the size of the plain back-end model, not the C++
reference model, which takes under 1 % of the run. With the canceller the
model's unrolled per-cycle code and state (the state alone 224 KB against
114 KB) no longer fitted a core's 512 KB second-level cache, so every
Verilated module ran about twice as slow as before, and the canceller's
delay-line assertion made the model copy its 32 KB input shadow at every
evaluation. The plain back-end model now keeps its channel loops rolled and
samples only the shadow entry that the assertion reads
(``dv/sim_settings.vlt``), with the same logs and coverage data, and
``backend_acquisition_diversity`` took 372 processor s in the run above. The
model still runs about 1.4 times slower than at release 1.2, which is the
canceller's own logic and its assertions. The plain end-to-end model still
unrolls its loops, and whether it gains in the same way was not measured.

``make test-backend_acquisition_4096``, the single-antenna acquisition over
4,096 bursts outside CI, fails. Its eight parts acquired 4,054 of 4,096
bursts (98.97 %, from the part logs), above the 98 % target, and the
combining script, which sums only the parts whose checks passed, gives
98.99 % (3,041 of 3,072). Parts 0 and 1 (seeds 4141 and 4142) each delivered
one codeword of a received frame as good with data that was not sent. Every
record there equals the bit-true model's, so these are the decoder's
undetectable errors described below under Undetected decoder errors, which
the frame format cannot flag, and the testbench counts them as failures.
Over the 4,096 noise bursts one false header passed its CRC, and its record
was closed as aborted with no payload, so no noise burst gave good data.

Every statistical target is met with one antenna and with both antennas
enabled (README, Measured results). ``make test`` measures all of them but
the 2,000-byte loads, which run outside CI in both modes and passed. With
erasure decoding enabled every target was measured again outside CI, in both
antenna modes (the 4,096-burst run with one antenna), and is met (README,
Measured results).

Erasure decoding is built in every unit, both models and the tests, and
every target was measured with it enabled at the recommended setting, with
one antenna and with two (the 4,096-burst run with one). All are met, the
codeword failure rate at the errors-only 1e-1 point included (1.00 x and
0.83 x the float model's, below the RTL's own errors-only rate), but the
4,096-burst run fails as described above. The four simulations of the
codeword targets ran side by side by hand with the targets' commands and
seed, and their checks then ran on the record files, so the make targets
themselves did not run from start to end (Verification document, section
Codeword failure rate).

``make test-backend_erasure_acquisition_4096`` fails as its twin with erasure
decoding off does. Parts 0 and 1 each deliver one codeword decoded to other
data without a flag, which the errata decode does not change. The rate is
98.97 % in both modes.

``make test-backend_cancel_acquisition``, the victims' acquisition with their
sources at L1 outside CI, fails in the same way. Its four parts acquired 503
of 512 victim bursts (98.24 %), above the 98 % target, and the 512 noise
bursts gave no record. Part 2 (seed 4193) delivered codeword 0 of a 19-byte
victim frame as good with data that was not sent. Its record equals the
bit-true model's, which decided 6 of the frame's 67 payload symbols wrong, so
this too is an undetectable error of the decoder. The combining script sums
only the passing parts, so it also reports fewer than the 500 bursts it
needs. With the sources present 38 % of the victims' records carry failed
codewords, against 25 % on the same bursts without sources
(``make test-backend_cancel_acquisition_no_source``), because the residual
leakage raises the victims' symbol error rate at 15 dB by 1.34 and 1.42 times
in the bit-true model, and failed codewords raise the chance of such an
error.

``make test-backend_cancel_latency_diversity``, the latency on eight pairs
with both antennas outside CI, meets the latency bounds on every record but
fails because victim 0 of ``cancel_latency_alone_diversity`` gives no record
for the nine frames inside the first source frame, which starts 40 symbols
after the enable (the first victim frame 100 symbols after the source's
start, the last about 3,500). The bit-true model loses the same frames. A
traced run showed a burst start on the leakage alone about 32 symbols after
the source's start and then no burst start on the victim frames. With
``NOISE_SHIFT`` 4, or with cancellation off, every frame started a burst and
locked, and the one-antenna twin receives every frame. This points to the
victim floors that remember the zeros after the enable (below, Victim floors
after an enable), but the cause was not traced further. A victim whose
frames follow its enable and its source's start this closely is not
protected.

``make test-backend_cancel_load``, the load with 250-byte frames on eight
pairs outside CI, meets the load target (128 of 128 frames, no overrun, no
drop) but fails on the frame frequency of five source records, 31 to 100 Hz
off the sent offset at 56.6 dB, where the testbench holds every frame at 30
dB or more to ±15 Hz. All five are among the 16 of 64 source frames that
started no burst and were found in the running stream 4 symbols after the
source's previous frame, and the same five come out with cancellation off.
Every record equals the bit-true model's. The release ``load`` case, whose
frames all start a burst, stays within 3.3 Hz at the same level. The cause
was not traced, so the frame frequency of a frame found in the running
stream close behind another has no known bound (Design specification,
section Frame frequency).
The two-antenna twins fail in the same way, with 11 source records 19.8 to
102.6 Hz off in the 250-byte run and one 58.5 Hz off in the 2,000-byte run,
all among the frames found in the running stream, while the load target is
met in both (``make test-backend_cancel_load_diversity``, ``make
test-backend_cancel_load_full_diversity``).

Weaknesses found by tests, reviews and reasoning
================================================

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Item
     - State and reason
   * - Undetected decoder errors
     - A codeword with more than three byte errors lies within three bytes of
       another codeword about 16 % of the time, and the decoder then corrects
       it to that codeword without a failure flag. At the 1e-2 symbol error
       point the accuracy test saw 11 of 64 full codewords decoded to other
       data. No decoder of RS(255,249) can detect these, and the frame format
       carries no payload check that would. ``backend_offset_full`` saw two such
       codewords in the 2,000-byte frames at 15 dB, exactly as the model
       decoded them.
   * - False locks on noise
     - A channel can still lock on noise at the rate the Design
       specification states for the header check, about 7.5e-6 per false
       candidate, or about one noise burst in 26,000 at the default threshold.
       Such a frame holds its channel for up to 2,000 bytes, and about 16 % of
       its full codewords decode without a failure flag. The acquisition run
       saw no record from its 512 noise bursts.
   * - False sync just ahead of the true one
     - A false candidate one to three symbols before the true sync whose
       header passes as decided (about 7.5e-6 of them, since its length field
       is then mostly valid, up to 1.5e-5) locks and the true frame is lost
       without a count. Only a strong candidate may use a second choice, which
       keeps this at the rate of the plain CRC.
   * - Ambiguous two-error headers
     - About 2 % of headers with two wrong symbols are refused because a
       second pair of symbols matches the same syndrome, and about half of the
       headers with three wrong symbols have one outside the four weakest.
       The acquisition test loses 7 of 512 bursts (1.4 %) at 15 dB, and the
       cause of each loss was not traced.
   * - Latency near the sample grid
     - The latency tests place frame ends at least 0.2 sample off the sample
       grid, because the ports do not show which sample completed a symbol
       centred on a sample instant. Those positions are measured only by
       ``chain_latency``, which sees the timing unit's output.
   * - Frequency margin of the acquisition test
     - ``backend_acquisition`` checks every record's frequency field at 15 dB
       against the Design specification's ±80 Hz, and its worst record is
       78.4 Hz off. That is the tail the specification states (79 Hz worst in
       30,615 float-model frames), but with 505 records one more outlier on
       another seed or after an RTL change would fail the test.
   * - Frequency drift after lock
     - The payload symbols are corrected in whole sectors against the frame
       frequency, but at 13 to 14.5 dB the detector's estimate can drift by
       half a sector for dozens of symbols, which no whole-sector correction
       undoes. The float model lost 1 of 199 frames at 14.5 dB and 12 of 87 at
       13 dB this way with the earlier header decision. It was not measured
       again.
   * - Tuner spurs
     - The 12-bit phase table leaves spurs at about -88 dBc, so a channel 35 dB
       weaker than a full-scale neighbour sees about 51 dB signal to noise. No
       requirement states a figure.
   * - Default squelch levels
     - The register defaults suit noise below about 60 LSB rms at the
       channel-filter boundary. Above that the squelch stays open and the
       channel cannot arm until software raises the levels.
   * - Squelch with a noisy antenna
     - The squelch levels are absolute and either enabled antenna opens the
       squelch, so an antenna whose noise alone lies above ``SQUELCH_OPEN``
       keeps its channel from arming, and no burst starts on the other
       antenna either. Software must set the levels above the noise of every
       enabled antenna, as it must for one noisy antenna. The tests of a much
       noisier antenna B raise both levels.
   * - Burst starts on a near-silent antenna
     - The ramp rule does not look at the floor minimum, so an antenna whose
       floor lies below 256 power units can still start a burst on a spike of
       its own. That burst is then received on the other antenna alone, or
       on that antenna alone when no floor is valid.
   * - Weighting against the floor only
     - The weights follow the noise floors in whole octaves, which is the
       maximal-ratio rule for equal signal powers on both antennas. With
       unequal fading the signal powers differ per burst and the rule is then
       short of maximal-ratio, although each product's own signal power still
       weights it. The float study gives the figures with independent fading.
   * - Dead input within the cap
     - A dead input whose converter noise gives a valid floor within 7
       octaves of the live antenna's takes part at weight 1, and the live
       antenna is weighted down by the difference. The dead input then adds
       its own noise product, which by the product noise costs about 0.1 dB
       at 14 dB and 0.2 dB at 10 dB per antenna. This is a figure from
       reasoning, not a measurement. Beyond the cap the ramp test keeps the
       dead input out (Design specification, section Two-antenna diversity).
   * - Ramp test beyond the cap
     - Beyond the cap the quieter antenna keeps a burst only if its own ramp
       fired. A burst that reaches the quieter antenna weaker by more than
       the floor difference, so that only the noisier ramp fires, is received
       on the noisier antenna alone. No test has such a gain imbalance.
   * - Antenna enable at a burst start
     - The burst detector's unit test places enable changes at every cycle
       around a burst start, but at the top level the writes land between ADC
       words, 14 or 15 cycles apart. The nearest ones there are seen 13 cycles
       before and 10 cycles after the evaluation cycle, so no top-level write
       falls between the firing sample's ``i_valid`` cycle and its
       evaluation. ``e2e_antenna_enable`` sweeps only disables, one channel
       per write, because each write on one channel would need its own frame
       and B's warm-up again, about 3 million cycles each.
   * - Record contents in the payload proofs
     - The payload proofs replace the codeword buffer by a stand-in that keeps
       no contents and returns a free word in every cycle, so they hold for
       any bytes the buffer gives back but say nothing about the bytes
       themselves. Their properties concern record order and the header
       length. The record data and the weights and powers in the record
       header are checked by simulation alone. The timing weights proof
       reads the same stand-in with the same free word.
   * - Data beats in the DMA proofs
     - The DMA proofs buffer and write data beats on a stand-in whose free
       list and read data are free, but only in records of one data beat, and
       they are bounded (depth 14 with two channels, 18 to 28 with one). Bursts
       of several beats, records of several codewords and a full buffer are
       checked by the simulation twin with the real buffer alone (Formal
       proofs document, section DMA ring ownership).
   * - Timing unit output stalls
     - A stall of the timing unit's output may now span at most 10 samples
       of a channel (400 cycles at the closest input spacing, against a loss
       at 533), and an assertion checks this wherever the unit is simulated.
       A proof shows that the detector never holds its input longer than its
       own output waited, and two k-induction proofs with their assertions
       bound the frame sync's hold of its input to 54 cycles (the longest
       reachable is 53, which a directed case drives). The rule also
       bounds each stall rather than their total, so a consumer that
       repeated stalls of nearly that length with single ready cycles between
       them could still starve a replay. The back end is far from either
       case. The twin of the weight proof feeds samples three to five times
       faster than the unit's input allows, and there a stall of 578 cycles
       (9 samples of a channel) soon after one of 348 cycles lost an
       estimate, so its stalls are capped at 400 cycles.
   * - First estimate on the tie of the frequency window
     - The detector unit test with its own transmitter check fails on some
       seeds other than the fixed one (7 of 40 seeds in release 1.0), when the
       first term of a burst's frequency window lands on the -4,096 tie and
       the estimate starts one branch away. The design matches the model in
       each of these runs, and the fixed seed of ``make test`` passes.
   * - Gain of erasure decoding
     - In the float study the erasure decode lowers the codeword failure
       rate at the errors-only 1e-1 point from about 1.00e-1 to 9.5e-2 with
       one antenna and 9.1e-2 with two, under 0.1 dB. With at most five
       erasures at ``n = 255`` it helps only when every wrong byte is among
       the five least reliable, and bytes of reliability 0 are only about
       38 % wrong at 18 dB. ``make test-backend_erasure_noisy_full`` at 16.5 dB recovered 1 of 31
       failed codewords over 192 frames.
   * - Errata correction of a full codeword
     - No back-end or top-level test delivers an errata correction of a
       255-byte codeword. Both frames built for it became conflicts, because
       the errors-only decode found another codeword within three bytes,
       which the selection rule fails as it should. The RS decoder's own
       testbench corrects such codewords against reedsolo.
   * - Errata decode below 13 bytes
     - With ``M = 3`` the errata decode uses at most three erasures and
       corrects no further error, so whatever it finds is within three bytes
       and the errors-only decode finds the same codeword. It is never
       selected and never conflicts there, and ``cover_errata_band_m3`` is
       hit only by decodes that agree.
   * - Candidate list clear on abort
     - The payload unit empties the list at ``FRAME_ABORT`` as specified, but
       every following frame begins with ``FRAME_OPEN``, which empties it too,
       so the abort clear cannot be seen at the ports and no test shows it.
   * - Reliability at the top level
     - The top-level erasure cases run at 45 dB with chosen symbols moved to
       a sector edge, so candidate lists driven by noise are tested only in
       the back-end tests and the float study.
   * - Unit testbenches without coverage data
     - The timing unit, RS decoder, frame sync, detector and DMA unit
       testbenches write no coverage data, so their directed cases, the RS
       decoder's errata and conflict cases among them, count for nothing in
       the coverage figures.
       The errata and conflict cover points are hit by the back-end and
       top-level erasure tests.
   * - Loaded channels in the errata latency run
     - In the two-antenna latency run with erasure decoding and the errata
       correction on every job, the records of the fifteen loaded channels
       took up to 736 cycles. The 720-cycle limit applies to the measured
       channel, which took 590, but the loaded channels' margin was not
       examined.
   * - Latency of failed frames at the top level
     - In the merged ``e2e`` run the two frames with a failed codeword (a
       corrupted frame and a retuned one) were written 10,635 and 9,898
       cycles after the sent frame's last symbol, against 449 to 3,691 for
       the others. That is about 8,600 cycles, one sample period, more than
       the 2,033 and 1,298 of the shortened case, as a last symbol received
       one sample late would give, but that run was not repeated with the
       received end. In the present ``e2e`` case, counted from the received
       last symbol, the two take 1,306 and 782 cycles and the other complete
       frames 463 to 1,920, so the difference does not show there.
   * - Counter event in the setup cycle of its read
     - The arm of ``lrx_regs`` that keeps a counter event arriving in the
       setup cycle of a read of the same counter was hit only by chance,
       once, in the ``e2e`` case before its last cut. The shortened case,
       ``e2e_erasure`` and ``regs`` do not reach it, so in ``make test`` its
       branch is hit only in the hierarchy of the register block bench
       (``regs_unit``), which drives exactly that case, and not in the
       ``lrx_top`` hierarchy. A directed read against a counter event in
       the register test would cover it there.
   * - Fault M48 in the simulator
     - M48 writes one term past the end of a packed array in the Chien
       stage. The language drops such a write and the equivalence proof
       shows the fault equivalent, but the simulator fails ``rs_decoder`` on
       it (``a_roots_bounded``), so the simulator does not drop it. The
       product RTL writes no such term.
   * - Header error in the cycle of its clear
     - An error response to a header write that arrives in the access cycle
       of the write clearing ``HDR_ERR.VALID`` is latched in ``HDR_ERR`` but
       sets no ``IRQ_STATUS.HEADER_ERROR``, because the interrupt follows the
       rise of ``HDR_ERR.VALID``, which then never falls. The Interface
       specification tells software to read ``HDR_ERR`` again after a clear.
       Found by reading the register block against the specification, and
       not tested.
   * - Frame sync behind a replay
     - After an acquisition the timing unit replays some 28 symbols of the
       channel back to back, and the frame sync takes 100 to 130 cycles to
       decide them. At the back-end tests' shortened periods the channel's
       next samples are evaluated before that, so their arming, release and
       wait decisions see an older frame sync state than the Design
       specification gives. This matters only for a channel that is armed
       again within a few samples of its acquisition, which needs its squelch
       closed in that time, and no test was seen to depend on it. The paced
       input leaves a whole period between two samples of a channel. Measured
       with a monitor of the decisions in flight on ``backend_latency`` at 40
       to 200 cycles a period, not kept in the tree.
   * - Resets of one cycle
     - ``e2e_reset_pulse`` resets all sixteen channels for one cycle twice,
       both times with no AXI burst outstanding and no canceller pairing
       set. The register block bench resets for one cycle with pairings
       set. A one-cycle reset with bursts outstanding or with victims at
       the top level is not tested. Resets of 40 cycles in mid-traffic are
       (``e2e``, and ``e2e_cancel`` with victims).
   * - Frames of the gap case
     - Each frame of ``e2e_gap_in_frame`` is a single codeword, which the
       gap fails, so its bytes are checked only against the model's record.
   * - Bit-true model timing
     - The transaction model delivers frame-open and release to the burst
       detector at once, not after the back-end latency, and does not model
       overruns, AXI errors or the DMA's cycle timing. Those are checked by the
       unit tests and the top-level tests against the specification instead.

Interference canceller
======================

The adjacent-channel interference canceller is built in every unit it
touches, both models and the tests, and release 1.3 carries it. Every
statistical target was measured with cancellation enabled on eight pairs,
outside CI, with one antenna and with two, and each is met (README,
Measured results), apart from the nine victim frames that the two-antenna
latency run loses. None of the canceller's runs had erasure decoding
enabled. Several of these runs fail on other checks, as the first section
says. Its eight fault-table rows are run
(six killed, M57 proved equivalent, M53 waived). These limits come
from its design (Design specification, section Adjacent-channel
interference canceller):

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Item
     - State and reason
   * - Linear emission only
     - The canceller rebuilds what is linear in the source's symbols (the
       pulse's sidelobes and the channel filter's stopband). Phase noise and
       amplifier regrowth of the source transmitter are not removed.
   * - Only sources the block receives
     - A victim can name only one of the block's own channels as its
       source, on the antennas that the source receives. An antenna the
       source does not receive is not cancelled.
   * - Source acquisition
     - Nothing is cancelled while the source's burst is acquired, the first
       26 symbols or so of every source burst, and the taps restart at every
       source burst start, so a victim is protected only once the source
       burst is established (720 to 800 symbols to converge at L1 with
       ``FAST`` 4 in the float study).
   * - Source starting in a victim frame
     - A source burst that starts while a victim frame is open is learned
       only at the slow step, so that frame sees most of its leakage.
   * - Source frame without a burst start
     - A source frame found in the running stream, without a burst start of
       its own, keeps the taps of the earlier burst. If another transmitter
       sent it, the taps re-adapt at the step in force, and the residual can
       exceed the leakage until they have.
   * - Weak sources
     - The update's normalization is taken from the symbols' block
       exponents. A source whose channel-filter peak stays below 2,048 LSB
       (exponent 0) gets a smaller effective step in proportion to its
       power, so it converges more slowly (by reasoning, not measured).
   * - Headroom at exponent 0
     - A cancelled block carries one bit of headroom, which doubles the
       quantization step. At block exponent 0 and a victim noise of about 1
       LSB rms this costs about 0.9 dB (by reasoning, not measured). The
       tests' victims sit well above that.
   * - Rotation after a retune
     - After a retune the taps clear, and for the 47 periods that the delay
       line still holds samples mixed with the old increment, the rotation
       already uses the new one, so those samples are not cancelled well.
   * - Rise detector on strong leakage
     - The rise detector watches the uncancelled input. At L1 it caught 8 of
       8 victim ramps in the float study, at L1 + 8 dB none, where the
       leakage sits 9.5 dB above the noise. It cost nothing there (SER 1.33e-2
       with and without it).
   * - Victim floors after an enable
     - The first 48 periods after a victim's enable leave the canceller as
       zeros and fall into the burst detector's seed window (samples 65 to
       128), so the victim's noise floors start low, by 280 to 670 units in
       ``make test-backend_cancel_silent_rate_diversity``. A floor follows
       the noise only while the squelch is closed, and in that run the floors
       of victims whose source never sent equalled those with cancellation
       off only some 38,000 samples after the enable. Until then noise peaks
       can start bursts (one more than with cancellation off in 37 with one
       antenna, five more in 42 with two) and the diversity weights can
       differ. With a source that starts soon after the enable this loses
       frames (first section, ``make
       test-backend_cancel_latency_diversity``). Starting a victim's seed
       window 48 samples later, so that it sees what a channel without the
       delay sees, would mend it, and was not done.
   * - Noise symbols of a silent source
     - After a source frame ends, the source's squelch can open on noise, which
       makes its noise symbols present, so the victim gets their leakage
       through the old taps subtracted. In ``make
       test-backend_cancel_silent_rate`` 4 to 31 such symbols per source
       changed 6 to 606 matched-filter samples per victim outside the source
       frames, and no decision changed.
   * - Float study receiver
     - The float study runs the victim's frame sync outside the canceller's
       loop: its search and open-frame windows come from the burst starts
       and the known end of the victim frame. It used one source pulse (the
       root-raised-cosine cut to six symbols, -52.4 dBc).

Not run
=======

The layout, equivalence and gate-level targets run outside CI. They ran on
the release 1.3 RTL (44bc523) and passed: synthesis, layout at both corners,
both equivalence proofs, the reset from an unknown state on both netlists, the short register test on both netlists and the whole register
test on the synthesized netlist, with the figures in the README. The
canceller's 24 register-file macros (fakeregfile_128x64) carry a signal pin
on every M4 track of one edge, and the router reaches them only when each
pin edge sits in one phase of the M3 and M5 track grids, so
``syn/macro_placement.tcl`` fixes the place of every macro and
``syn/config.mk`` takes a 10 um halo. The fixed placement must be made again
whenever the macros or the floorplan change. What these runs leave out:

- The layout has no DRC check beyond the router's own, because the platform
  has no other deck for ASAP7.
- Hold needs many buffers. The 50 ps clock uncertainty applies to hold as
  well, so the present layout has 144,759 hold buffers (Verification
  document, section Layout). Its fast-corner hold slack is +4.9 ps, not far
  above the 2 ps margin that the repair after routing aims at.
- The port constraints assume a parent clock insertion of 400 ps for inputs
  and outputs alike (Interface specification, section Port timing), and
  nothing checks that against a real parent. The same 400 ps is taken at the
  fast corner, where the parent's tree is faster too, so there it flatters the
  hold of our inputs by as much as that insertion falls short of 400 ps.
- In the layout of 58a56f2 the power grid had 326 vias between M4 and M5
  missing along two M5 stripes that run within 0.1 um of the edges of two
  RAM macros (the channel filter's and the payload unit's), where the grid
  generator placed none, and a grid check found every shape of VDD and VSS
  connected. The present layout has the same grid settings and macro
  placement, and neither the vias nor the connection were checked on it.
  No IR-drop analysis was run.
- The equivalence proofs hold under these terms: the netlist may power up in
  any state (registers matched freely, not one to one), and an x in the RTL
  may take any value.
- The whole register test ran on the synthesized netlist only. The routed
  netlist ran it without its counter phase, which needs
  some 1.6 million cycles. Only the reset from an unknown state runs in four states. No
  end-to-end case runs at gate level.
