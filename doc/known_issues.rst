============
Known issues
============

This list holds every missed target, failing test, unbuilt feature and known
weakness of the block as it stands, one line and a reason each. Tests named
here are listed in ``dv/known_issues.txt`` and run in every ``make test``, so
their state is visible on each run.

Missed targets and failing tests
================================

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Item
     - State and reason
   * - Acquisition at 15 dB (``backend_acquisition``)
     - 470 of 512 bursts (91.8 %) end in a record with the sent header against
       the 98 % target. Every burst starts and the sync correlator finds it,
       but the 14-symbol header carries no code beyond its CRC. Its symbols
       are corrected with the detector's eighth-power frequency estimate,
       which at 15 dB is about 114 Hz rms at the sync and wanders across the
       header. The retry over every subset of the four least reliable header
       symbols raised the figure from 84.4 %. The next step we see is to
       re-decide the header symbols against the angle of the sync correlation,
       which averages the frequency over all 16 sync symbols. It is not built.
   * - Offsets of 600 and 650 Hz at 15 dB (``backend_offset``)
     - At 15 dB one of the eight 120-byte frames (600 Hz) never locks and
       gives no record, and in ``backend_offset_full`` two of the four
       2,000-byte frames at 15 dB (-600 Hz and 650 Hz) do not. The bit-true
       model misses the same frames, so the cause is the header decision of
       the item above, not a difference between the RTL and the model. At
       30 dB every frame is delivered as sent.

Weaknesses found by tests, reviews and reasoning
================================================

One of the eleven cover points of ``lrx_backend``, ``cover_symbol_stall``,
is not reached by the back-end and top-level tests. It is listed with its
reason in ``dv/known_cover_points.txt``, and ``make coverage-check`` reports
it as known rather than failing. The frame sync never holds its input long
enough at this level, and the stall is driven by the chain tests.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Item
     - State and reason
   * - Undetected decoder errors
     - A codeword with more than three byte errors lies within three bytes of
       another codeword about 16 % of the time, and the decoder then corrects
       it to that codeword without a failure flag. At the 1e-2 symbol error
       point the accuracy test saw 25 of 128 full codewords decoded to other
       data. No decoder of RS(255,249) can detect these, and the frame format
       carries no payload check that would. ``backend_offset_full`` saw two such
       codewords in the 2,000-byte frames at 15 dB, exactly as the model
       decoded them.
   * - False locks on noise
     - During the search after a frame end a channel can lock on noise at the
       rate the Design specification states for the header check (about 1.2e-4
       per false candidate). The back-end latency run saw one such lock, which
       ended in an aborted record with no payload and was flagged, never
       delivered as good data.
   * - Latency near the sample grid
     - The latency tests place frame ends at least 0.2 sample off the sample
       grid, because the ports do not show which sample completed a symbol
       centred on a sample instant. Those positions are measured only by
       ``chain_latency``, which sees the timing unit's output.
   * - Record frequency field
     - The frequency at lock is taken from a window that starts with the
       pre-trigger samples of the replay, so it can be off by about 40 Hz even
       at 30 dB.
   * - Frequency drift after lock
     - The per-symbol sector correction undoes whole-branch moves of the
       estimate, but at 13 to 14.5 dB the estimate can drift by half a sector
       for dozens of symbols, which no whole-sector correction undoes. The
       float model loses 1 of 199 frames at 14.5 dB and 12 of 87 at 13 dB this
       way.
   * - Tuner spurs
     - The 12-bit phase table leaves spurs at about -88 dBc, so a channel 35 dB
       weaker than a full-scale neighbour sees about 51 dB signal to noise. No
       requirement states a figure.
   * - Default squelch levels
     - The register defaults suit noise below about 60 LSB rms at the
       channel-filter boundary. Above that the squelch stays open and the
       channel cannot arm until software raises the levels.
   * - Header branch move
     - A branch move of the frequency estimate inside the 14 header symbols
       still fails that header, because the header uses the candidate's single
       sector correction.
   * - Bit-true model timing
     - The transaction model delivers frame-open and release to the burst
       detector at once, not after the back-end latency, and does not model
       overruns, AXI errors or the DMA's cycle timing. Those are checked by the
       unit tests and the top-level tests against the specification instead.

Not run
=======

The release checks have no make target yet and have not been run: the
layout flow with its slow- and fast-corner timing, the equivalence check of
the routed netlist, and the top-level test of the synthesized netlist started
from X. ``syn/config.mk`` holds the flow settings but has never been run.
``make synth`` has been run on the full design and meets the clock by its
estimate (see the README).
