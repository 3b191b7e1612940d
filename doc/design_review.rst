=============
Design review
=============

The architecture was reviewed before any design work by reviewers who had no
part in it and had only the requirements and the plan. They worked concrete
cases through the plan and recomputed its budgets. A second review of the
plan added cases 9 to 13. The header decision of the frame sync was later
redesigned, and a review of that change, by a reviewer who had only the
requirements, the plan and the changed sections, added cases 14 to 18. The
two-antenna diversity change was reviewed the same way and added cases D1 to
D5, and a review of its RTL against the Design specification added D6. The
erasure decoding change was reviewed the same way and added E1 and E2, and
the adjacent-channel interference canceller added F1 to F5. Each
case below held for the plan or the change as first written.
The fix is now part of the specification, and the last column names the test
or run that covers it.

.. list-table::
   :header-rows: 1
   :widths: 4 30 10 30 26

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - After a reset the timing buffer still holds old or random samples, and
       the sliding window subtracts terms that were never added, so the timing
       sum is wrong for good (and X forever in a four-state start). CIC
       integrators have the same problem.
     - Data corruption
     - Per-channel fill counts suppress the subtraction until 128 samples have
       been written since reset or enable. Every RAM-backed history reads
       unwritten entries as zero. Integrators are cleared on reset and enable.
       RAM models power up random.
     - ``chain_reset``: a reset in the middle of strong frames, then weak
       frames at half a symbol other timing on the same channels, decided
       without error and matching the bit-true model.
   * - 2
     - A symbol emitted one symbol behind real time waits 2 to 4 more sample
       periods, about 17,000 cycles against a 720-cycle budget.
     - Missed target
     - Each symbol is interpolated as soon as the last sample of its cubic
       support is written, with the newest estimate.
     - ``chain_latency``: the last symbol at 16 positions on the sample grid,
       107 cycles worst from the last support sample to the decision, against
       a bound of 114.
   * - 3
     - Releasing a whole normalization block at once gives each sample a delay
       that depends on its place in the block, so time stamps of bursts one
       period apart could differ by 16 periods.
     - Corrupt record field
     - Normalization is a 16-sample delay line per channel, one sample in and
       one out each period, scaled by its own block's shift.
     - ``fe_timestamp`` (matched-filter output) and ``fe_timestamp_records``
       (record time stamps at the top level): bursts started in 16 consecutive
       periods give peaks and time stamps exactly one period apart.
   * - 4
     - An error response to a header write leaves the slot without its
       completion mark, and software freeing in order waits on it forever.
     - Hang of delivery
     - The failed header's channel, slot and sequence number are latched with
       an interrupt, and the slot is answered in ``RING_DONE``.
     - ``dma`` (scenario ``errors``) and ``e2e``: error responses on payload
       bursts and header writes, every slot answered in ``RING_DONE`` and
       delivery continuing on every channel.
   * - 5
     - Near 600 Hz the eighth-power frequency estimate lands on the wrong
       branch, every symbol is rotated by a sector and the header CRC fails.
     - Data loss
     - Successive estimates are unwrapped onto the nearest branch and the
       window restarts at the detection point. The frame sync takes an
       unambiguous frame frequency from the sync word's residuals, decides the
       header against it and corrects every payload symbol by the whole
       sectors between it and the detector's estimate.
     - ``chain_offset`` (decisions at 600 and 650 Hz with a constant sector
       offset per frame), ``frame_sync`` (sector correction with the
       estimate off by 1 and 3 sectors), and at the record level
       ``backend_offset`` (120-byte frames) and ``backend_offset_full``
       (2,000-byte frames) at 600, -600, 650 and -650 Hz at 30 dB and 15 dB,
       every record equal to the bit-true model's and its frequency field
       within the Design specification's tolerance of the sent offset. Every
       frame locks and ends in a record. At 30 dB every frame is delivered as
       sent, and at 15 dB the 2,000-byte frames carry failed codewords,
       flagged as the model flags them.
   * - 6
     - A fade long enough to close the squelch re-arms the channel, and the
       returning signal fires a ramp that aborts a frame that would decode.
     - Data loss, counted
     - A channel with an open frame is armed only after the squelch has stayed
       closed for the bridge time, and an arming from before the frame is not
       carried into it, not even on the frame's first sample. A ramp waits
       while a header check is due on the channel's next two decisions.
     - ``chain_fade``: a 200-sample fade in an open frame starts no burst, a
       400-sample silence followed by a new frame starts exactly one.
       ``e2e_gap_in_frame``: at the reset-value registers, frames whose ramp
       fires before the squelch opens carry a gap of 12 or 13 symbols and
       each ends in a complete record. ``e2e_rise_at_lock``: frames found in
       the running stream rise across the ramp threshold on the samples around
       their lock and end in complete records. ``burst_detect``, scenario
       ``lock_race``.
   * - 7
     - A final codeword queues behind mid-frame work of 15 other channels at
       the decoder, the drain, the AXI slots and the timing replay, breaking
       the 2 us bound.
     - Missed target
     - Final codewords and headers go first at every shared resource, one AXI
       slot is kept for them, and real-time symbols go ahead of replays.
     - ``backend_latency_loaded``: 581 cycles worst for one channel's record
       while the other 15 channels are in mid-frame, against 720.
       ``backend_latency``: 583 cycles alone, and the last of 16 records
       2,002 cycles after the first channel's end, against 3,600.
   * - 8
     - With one shared ring freed in order, one 2,000-byte frame holds its slot
       for 0.52 s and the ring fills behind it.
     - Data loss, counted
     - Every channel has its own ring.
     - ``dma`` (scenario ``long_short``): one maximum-length record while the
       other channels write back-to-back short records into small rings, with
       no drop.
   * - 9
     - A weak burst follows a strong one after a 4-symbol gap at another
       timing phase. From symbol 24 the sliding window still holds four
       symbols of the strong burst, which outweigh the weak burst, so part of
       its header is sampled half a symbol off and the CRC fails.
     - Data loss
     - A burst start clears the channel's window sum and fill count, so the
       window holds only the new burst.
     - ``chain_back_to_back`` and the timing unit's own test (``timing``,
       scenario ``single``): the weak burst's symbols use its own timing and
       are decided without error. ``backend_back_to_back``: a 20 dB burst 4
       symbols after a 40 dB one and half a symbol later gives its record with
       the sent header and payload, on two channels.
   * - 10
     - Two header write errors close together. One sticky register holds only
       one, and the other slot never gets its sequence number, so its ring
       stalls for good.
     - Hang of delivery
     - ``RING_DONE`` advances on every header response, good or bad, and the
       host treats a completed slot without its expected sequence number as
       failed and frees it.
     - ``dma`` (scenario ``errors``): two header errors close together on
       different channels, both slots answered and freed.
   * - 11
     - After a reset, records left in host memory carry sequence numbers that
       the restarted DMA will use again, so an old record looks complete.
     - Stale data delivered
     - Sequence numbers start at 1 and skip 0, and software clears the
       sequence word of every slot before it enables a ring after reset
       (Interface specification, section Reset).
     - ``dma`` (scenario ``reset``): a reset with records in flight, the host
       clearing the sequence words, and the first record after the reset
       written with sequence number 1.
   * - 12
     - At Es/N0 = 15 dB the differential symbol error rate is about 2.9 %, so
       a 14-symbol header is clean in only about two thirds of bursts. Locking
       only on a clean header cannot acquire 98 % of bursts.
     - Missed target
     - A burst counts as acquired when it ends in a record with the sent
       header. Each candidate gets a frame frequency from the mean of its 16
       sync residuals, the header symbols are decided again against it, and a
       failed header is retried by syndrome over every single and pair of
       second choices and the triples of the four weakest symbols, accepted
       only when exactly one pattern passes (Design specification, section
       Frame sync).
     - ``backend_acquisition``: 505 of 512 bursts (98.6 %) at 15 dB, no record
       from the 512 noise bursts. The float model gives 98.6 % over 24,576
       bursts (``dv/pymodel/acquisition_study.py``).
   * - 13
     - A four-error codeword whose values make S3 = S4 = S5 = 0 gives a
       Berlekamp-Massey register length of 3 with a locator of degree 0. The
       degree, root and range checks all pass, and four wrong bytes are
       delivered as good.
     - Data corruption
     - The decoder also fails a codeword when the register length exceeds 3
       or differs from the degree of the locator.
     - ``rs_decoder``: 201 four-error patterns with S3 = S4 = S5 = 0, all
       flagged failed.
   * - 14
     - A channel is disabled in the cycle in which its due decision locks. The
       text judged the abort on the mode before the lock and kept the pending
       abort at its reset value while disabled, so a ``FRAME_OPEN`` could go
       out with no end and the channel's ring would stall.
     - Hang of delivery
     - The specification now says that a decision reaches the control stage
       only while its channel is enabled, that pending aborts are pushed into
       the output queue one a cycle behind the channel's queued tokens, and
       that a pending abort is kept while the channel is disabled. The RTL
       already worked this way.
     - ``frame_sync_directed``: disables swept over the cycles around a lock,
       a disable with the output stalled, and two channels disabled in one
       cycle.
   * - 15
     - A ``burst_start`` decision whose cleared symbol counter equals the due
       count of an old queued candidate checks a header made of old phases,
       which can pass and lock on the replayed stream.
     - Hang or corrupt record
     - A ``burst_start`` decision never checks a candidate, because it clears
       the queue. The RTL already excluded it, and the text now says so.
     - ``frame_sync_directed``: a ``burst_start`` on the cycle where an old
       candidate with a passing header would be checked.
   * - 16
     - The first version of the change averaged the sync residuals with the
       eighth-power estimate and retried singles and pairs only. The float
       model acquired 97.6 %, and the text overstated the phase noise at
       15 dB (14 degrees against about 10) and how often three wrong symbols
       are among the four weakest (about half of them are).
     - Missed target
     - The frame frequency is the sync residual mean alone, the triples of the
       four weakest were added, and the figures in the text were corrected.
     - ``backend_acquisition`` (case 12) and the float study.
   * - 17
     - With 110 patterns, a noise window passes the header check about once in
       1,400 candidates, so about one noise burst in 230 locks. A false frame
       holds its channel for up to 2,000 bytes and swallows the bursts that
       follow. A false sync one to three symbols before the true one takes most
       of its length field from the sync word, so it passes the length check,
       locks 1.7e-3 of the time and loses the true frame without a count.
     - Data loss
     - Only a candidate whose correlation reaches ``|C|`` of 12 of 16 may pass
       through a second choice. A true sync at 15 dB reaches about 15.5, noise
       reaches 12 in about 1.2e-4 of windows, and a window overlapping the
       sync word by one to three symbols reaches at most about 4.
     - ``backend_acquisition`` (no record from 512 noise bursts, 98.6 %
       acquired, against 95.7 % without the gate), ``backend_false_sync`` and
       the ``strong_gate`` case of ``frame_sync_directed``.
   * - 18
     - The text said that a pair and a triple can pass together. Every
       codeword of this CRC has even weight, so they never can. Only two pairs,
       or a triple and a single, can.
     - Documentation error
     - Corrected.
     - ``model`` (the triple-and-single case of the bit-true model's
       self-check).
   * - D1
     - Antenna B's noise floor is 20 dB above A's and a 15 dB burst arrives on
       both. The summed power rises only about 2 dB, so no ramp fires, and the
       timing line from the summed squares has about 18 dB less signal to
       noise than A alone. With B disabled the burst would be received.
     - Lost bursts
     - A ramp fires on either antenna against its own floor, and the squelch
       opens on either antenna. The timing unit keeps an exact unweighted
       window sum per antenna and combines them with the burst's weights only
       when an estimate is read.
     - ``e2e_diversity_noisy`` (B 20 dB noisier, every frame received with
       the ramp on A), ``backend_diversity`` and the ``diversity`` scenario of
       ``burst_detect``. Acquisition at 15 dB against the same run with B
       disabled is not measured yet.
   * - D2
     - A tone about 70 dB above A's noise on B's channel sets a shared block
       exponent, and A leaves the channel filter with its noise below one
       LSB, which no weight can restore.
     - Data loss
     - Block normalization, exponents and alignment stay per antenna up to
       the combiner, and the detector folds the exponent difference into each
       product's shift.
     - ``fe_antennas`` and the ``strong_b`` scenario of ``frontend`` (antenna
       A's samples equal those of the run with B disabled under a full-scale
       tone on B) and ``e2e_diversity_noisy`` (a full-scale tone on B while A
       carries 15 dB bursts, every frame received).
   * - D3
     - With B 36 dB noisier the capped shift lets B's noise outweigh A's, and
       an enabled antenna with zero input has the lowest floor, so the first
       weight rule shifted the live antenna down.
     - Data loss
     - A branch whose floor difference exceeds the cap gets weight zero, and
       an antenna whose floor is below 256 power units does not take part.
     - ``e2e_diversity_noisy`` (B 36 dB noisier, records equal to the model
       fed with antenna A alone), ``e2e_diversity_off`` (B enabled on zero
       words, records byte for byte those of A alone) and
       ``backend_diversity`` (a dead B and B beyond the cap) and
       ``e2e_diversity_weights`` (either antenna noisier, at the edge of
       the cap and one unit either side, one floor or none valid, equal
       floors).
   * - D4
     - A newly enabled antenna's floor starts near zero and would take the
       weight at the next burst, and an antenna enabled in mid-frame would
       join that frame at weight 1 whatever its noise.
     - Data loss
     - A floor restarts on enable and is valid only after 128 samples. The
       mask and the shift are decided at the burst start and travel on every
       symbol token, so a frame keeps its burst's weights.
     - ``e2e_diversity_noisy`` (B enabled and disabled in mid-frame with B
       noisier, and B enabled 50 samples before a burst, every frame
       received), ``backend_antenna_switch``, ``chain_diversity`` and the
       ``antenna_enable`` scenario of ``burst_detect``.
   * - D5
     - The burst start falls inside the ramp-up, so powers taken there read
       low, and a frame found later in the running stream would carry the
       earlier burst's powers.
     - Corrupt record field
     - Every symbol token carries each antenna's running power, so a record
       gives the powers at its last sync symbol. Only the weights stay fixed
       per burst.
     - ``e2e_diversity`` (two back-to-back frames at high Es/N0 with B 6 dB
       weaker, both records' powers against the model and the gains) and
       ``backend_diversity`` (every record's powers against the model,
       including the second of two back-to-back frames).
   * - D6
     - A disconnected input still carries its converter's own noise, and
       2 LSB rms of it gives a floor of about 280, above the floor minimum.
       Against a live antenna 8 or more octaves noisier the dead input was
       the quieter one and took every burst alone, so every frame of the
       channel was lost.
     - Data loss
     - Beyond the cap the quieter antenna keeps the burst only if its own
       ramp fired, and otherwise the noisier antenna takes it alone. With
       equal signal gains the quieter ramp fires first, so D3 is unchanged.
     - ``backend_dead_antenna`` (a dead A with a valid floor and bursts on a
       live B 18 octaves noisier, every frame received on B alone, and a
       control channel with the bursts on both, received on A alone) and the
       ``weights_cap`` scenario of ``burst_detect``.
   * - E1
     - Two errors on reliable bytes and five correct low-margin bytes in a
       full candidate list at ``M = 1``: the code has a codeword of weight 7
       on those seven positions, so the erasure-only solution on the five
       candidates has the syndromes of the true two-error pattern, passes
       its one check syndrome about once in 256 and disagrees with the
       correct errors-only result. The plan promised that every codeword
       corrected without erasures is corrected identically.
     - Data loss
     - A disagreement stays a flagged failure, counted in ``CNT_CONFLICT``,
       because the block must never deliver wrong data as good and cannot
       tell which decode is right. The promise now excepts counted
       conflicts, and the float study reports the good codewords lost to
       conflicts against the miscorrections they catch.
     - ``rs_decoder`` (the pattern built from a weight-7 codeword at lengths
       75 to 255, flagged with ``conflict``, and reedsolo's vectors of the
       same kind), ``backend_erasure`` and ``e2e_erasure`` (weight-7
       conflicts at lengths 80 and 40 in records, against the model), and
       the off and on runs of ``backend_erasure`` and
       ``backend_erasure_noisy`` compared codeword by codeword.
   * - E2
     - The final codeword of a 2,000-byte frame has 14 bytes. Received as
       noise it passes the errors-only decode with a probability of about
       2e-5, but with five erasures and ``M = 1`` the errata decode accepts
       it once in 256, because erasures always lie inside the shortened
       length and the range check rejects nothing.
     - Data corruption
     - ``M`` depends on the length: it is the smallest ``M >= 1`` at which a
       random word is accepted by the errata decode no more often than by
       the errors-only decode, which gives 3 below 13 bytes, 2 up to 74 and
       1 above, and a job uses at most ``6 - M(n)`` candidates.
     - ``rs_decoder`` (random words and directed jobs at every band edge,
       12/13 and 74/75), the float study's acceptance rates of random words
       at every length (``make float-erasure-study``), and ``e2e_erasure`` (a
       payload that fades into noise over a short final codeword, flagged).
   * - F1
     - The source's fraction drifts past 1.0, its interpolator stuffs a
       sample and the base index moves by one, while the true position moves
       by 0.04 period. Taps indexed by the base index then meet every later
       symbol one period out of line, which across the victim's band is 137 to
       275 degrees of phase, so the residual is 1.35 to 2 times the leakage,
       and the slow step cannot recover within a victim frame.
     - Missed target, failed codewords
     - The tap index is taken on the source's nominal grid, the base index
       less the net slips and stuffs since the burst start, which every
       symbol token carries, with two taps of margin for drift.
     - ``canceller`` case ``slips`` (net slip alternating at the wrap, every
       output against the bit-true model, with the usable set checked against
       the bench's own ring), the ``slips`` check of the model's unit checks,
       and the timing unit's ``slip`` field checked on every symbol in
       ``timing``.
   * - F2
     - A second victim frame 4 symbols after the first is found without a
       burst start, so a step rule driven by burst start and release adapts it
       at the fast step, whose excess of about ``mu/2`` of the victim's own
       power fails every codeword. Every burst start also comes some 24
       periods after the ramp has left the canceller.
     - Data loss
     - The slow step applies while the victim's frame sync is searching or
       has a frame open, while its timing unit acquires, and from a power rise
       at the delay line's input, which runs D periods ahead. The victim's
       squelch was dropped from the rule, because leakage above L1 + 4 dB
       opens it and kept the step slow for good.
     - ``backend_cancel_back_to_back`` (two victim frames 4 symbols apart
       with the source present, both received, records against the model),
       ``canceller`` case ``warmup`` and the rise checks of the model's unit
       checks, and the float study's disturbance at a victim burst start
       (``make float-canceller-study``).
   * - F3
     - After its burst the source's timing unit keeps streaming noise
       symbols, normalized to full scale, so the taps wander at the fast step
       and the slow step then holds the excess through the victim's next
       frame (about 1.2 times the victim's error rate with cancellation off).
     - Missed target
     - Every symbol token carries the source's squelch bit, and a symbol
       taken with the squelch closed adds no leakage and no update. A block
       whose first sample has no usable symbol passes exactly, so a silent
       source leaves the victim's stream as with cancellation off.
     - ``canceller`` case ``silent`` (every output after the silence equal to
       the delayed input) and ``backend_cancel_silent`` (the source silent
       since enable and after a burst, victim records equal with cancellation
       on and off and equal to the model's).
   * - F4
     - The replay arrives about 96 periods after the source's burst start,
       when the victim's window has moved past most replayed symbols, so a
       late-symbol assertion fires on every source burst. A source that is
       itself a victim delivers symbols D periods behind air time.
     - Assertion failure in normal operation, added noise
     - The timing unit marks replayed symbols and gives every symbol the
       period from which it may be used, the acquisition period plus 8 for
       the replay. The assertion covers every symbol against that period. A
       victim whose source is a victim is not cancelled, checked against the
       source's latched flag at every compute.
     - ``canceller`` cases ``replay`` (no symbol used before its period, every
       output against the model) and ``source_victim`` (the first victim then
       passes exactly from the next block), the assertion in every test with
       a source, and ``backend_cancel_retune`` (a source that becomes a
       victim at its next enable).
   * - F5
     - Raising one sample's exponent where ``x - L`` needs a thirteenth bit
       puts an exponent change inside a block, which the matched filter's
       per-block alignment misreads by a factor of two over 33 outputs.
     - Corrupt output or lost samples
     - A cancelled block carries one bit of headroom on every sample, ``(x -
       L)/2`` with the exponent raised by one, decided per 16-period block,
       and a difference that still does not fit is saturated and sets a
       sticky status bit. A block at exponent 7 passes unchanged.
     - ``canceller`` cases ``headroom`` (a block peak that is mostly leakage
       with the taps just cleared, and full-scale blocks) and ``saturation``
       (the saturation event and sticky bit against the model), and
       ``regs_unit`` (``CANCEL_STATUS`` set by the event, cleared by a write
       of one, the event winning in the same cycle).
