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

The layout, equivalence and gate-level targets run outside CI. They have been
run once, on the RTL of commit d5f393c, and pass there (figures in the README).
Commits d71927d and a62dc05 have changed the RTL since, and none of these
targets has been run on it: ``make synth``, ``make pnr``, ``make lec``,
``make lec-synth`` and ``make gatelevel`` are to be run again.

- ``make pnr`` has not been run from synthesis to the end in one call with its
  final settings. The passing layout is the first full run up to the clock tree
  and a second run from global routing on, with the repair after detailed
  routing that is now part of the flow. The steps up to global routing repeat
  exactly (the same 58,858 hold buffers there). The first full run missed
  fast-corner hold by 7.8 ps at 99 endpoints (all else passed); a try with a
  15 ps hold margin before routing reached the repair's buffer limit during
  global routing (-3.1 ps there) and was stopped. The GDS merge at the end of
  the flow was not run to its end, and the layout has no DRC check beyond the
  router's.
- Hold needs many buffers: about 145,000 of the 537,254 standard cells are
  hold buffers. The 50 ps clock uncertainty applies to hold as well, and the
  port minimum delays (139 ps) are measured from the clock at the port, while
  the clock tree reaches the registers some 500 ps later at the slow corner,
  so each input path carries about 400 ps of hold buffers. The fast-corner
  hold slack is +2.3 ps, the margin that the repair after routing aims at.
- The equivalence proofs hold under these terms: the netlist may power up in
  any state (mode replace, registers matched freely), and an x in the RTL may
  take any value. The x came from the reads past the end of arrays in the
  payload unit and the RS decoder, which a62dc05 removed. The first proof of
  the synthesized netlist, with a 3,600 s budget on a heavily loaded machine,
  ended undecided; the one in the README is the second run.
- At gate level, the register test runs without its counter phase, which
  needs some 1.6 million cycles. Only the reset from an unknown state runs in
  four states. No end-to-end case runs at gate level.
