# lappet-rx

lappet-rx is a sixteen-channel D8PSK burst receiver for VHF air-ground data
link ground stations, written in SystemVerilog for ASAP7 at 360 MHz. It takes
25.2 MS/s complex ADC words from one or two antennas, tunes and decimates
sixteen 25 kHz channels, combines the antennas by maximal-ratio combining of
the differential products, recovers timing and symbols, finds CRC-gated
frames, corrects Reed-Solomon
codewords and writes time-stamped frame records into per-channel rings in
host memory over AXI4. Software configures it over APB.

```
 ADC A, B 25.2 MS/s                                  lrx_frontend, antennas A and B in lockstep lanes
 ─────────────► tuner (16 NCOs, 2 mixer lanes) ─► CIC 5 x R150 ─► channel filter 96 taps, /4, block normalization
                                                                     │ 42 kS/s per channel and antenna (channel-filter boundary)
                                                                     ▼                               lrx_backend
                    interference canceller (victims: delay line, source symbol rings, adaptive leakage filters) ◄── symbols
                                                                     ▼
                    matched filter RRC 33 taps ─┬─► burst detector, floor per antenna ──(burst start, weights)──┐
                                                └─► timing unit (Oerder-Meyr per antenna, Farrow) ◄─────────────┘
                                                        ▼ symbols of A and B, weights, powers
                    detector (weighted sum of differential products, CORDIC, 8th-power frequency) ─► frame sync (correlator, header CRC)
                                                        ▼
                    payload unit (descrambler, syndromes, erasure candidates, codeword buffers) ◄─► RS(255,249) decoder, errors-only and errata
                                                        ▼
                    DMA (per-channel rings, 128-bit AXI4 write master) ─────────► host memory
 APB ─► lrx_regs (settings, ring registers, interrupts, counters)
```

## Features

- Sixteen channels anywhere in ±12.6 MHz on the 25 kHz raster, 32-bit NCOs.
- Two antennas per channel, each enabled per channel, combined by
  maximal-ratio combining of the differential products. Each antenna keeps
  its own block exponent, noise floor and timing sums, the weights are fixed
  per burst from the noise floors in whole octaves, and a dead or far noisier
  antenna is left out. Each record carries both antennas' powers and the
  burst's weights. With antenna B disabled (the reset value) the block
  behaves as release 1.0.
- 10.5 ksymbol/s D8PSK, differential detection with no carrier loop.
- Feedforward Oerder-Meyr timing recovery with a cubic Farrow interpolator.
- Eighth-power frequency estimate, unambiguous to ±656 Hz, and a per-frame
  frequency from the 16 sync symbols that goes into the record.
- CRC-16 gated frame sync on a 16-symbol sync word. The header is decided
  again against the frame frequency and retried over the second choices of
  one, two or (among the four weakest) three symbols.
- RS(255,249) correction of up to three bytes per codeword. A failed codeword is
  delivered flagged, never as good data.
- Optional erasure decoding from symbol reliability. Each payload bit gets a
  reliability from its symbol's distance to the nearer sector edge, the least
  reliable bytes of a codeword become erasure candidates, and an
  errors-and-erasures decode adds corrections where errors-only decoding
  fails. The errors-only result keeps priority, a disagreement of the two is
  delivered failed and counted, and the number of erasures is limited by the
  codeword length so that short codewords are not accepted more often than
  without erasures. Off at reset, which gives release 1.1 behaviour.
- Optional adjacent-channel interference canceller. A channel set up as a
  victim names another channel as its source, and the block rebuilds the
  source's emission into the victim's band from the source's interpolated
  symbols with a normalized LMS filter per victim and antenna, and subtracts
  it ahead of the victim's matched filter. The victim's samples are delayed
  by 48 periods (1.14 ms), its time stamps are corrected for the delay, and
  its records say whether the canceller held reference symbols across the
  sync word. Off at reset, which gives release 1.2 behaviour.
- Time-stamped 32-byte record headers, per-channel host rings, interrupt
  coalescing.

## Release

This is release 1.3. Release 1.0 built every unit and feature of the
requirements, release 1.1 added two-antenna diversity, release 1.2 erasure
decoding from symbol reliability, and release 1.3 adds the third item of the
later work, the adjacent-channel interference canceller, in the timing unit,
frame sync, register block and a new back-end unit, in both models and in
the tests, after a float study that fixed its settings and a review of its
specification. The ID register reads revision 4. With cancellation disabled
on every channel, the reset value, the block behaves as release 1.2, except
where a channel's ramp meets a frame that is about to lock or has just
locked: the ramp now waits for the header check and never closes such a
frame (Interface specification, section Burst life cycle). Every test of
release 1.2 passes, the back-end tests with a channel's boundary samples at
least 160 cycles apart, as the Interface specification now asks. The
ERASURE_CTRL reset values are now the recommended setting, THRESHOLD 2 and
MAX 4.

All release checks ran on the RTL of 44bc523, and later commits change tests,
test scripts and documents only: synthesis, layout at both corners, both
equivalence proofs, the whole register test on the synthesized netlist, its
short form on both netlists, and the reset from an unknown state on both
netlists, with the figures in the rows below. The layout is a new run of the
whole flow, and no ECO or metal change was made, so the tree holds no ECO
scripts. Not run: a DRC check beyond the router's own (the platform has no
other deck for ASAP7) and any end-to-end case at gate level.

Every statistical target is measured in five modes: one antenna and both
antennas, each with erasure decoding off (in `make test`, except the
2,000-byte loads) and with it enabled at the recommended setting, THRESHOLD 2
and MAX 4 (the rows marked "with erasure decoding", all outside CI), and with
cancellation on eight victim and source pairs with one antenna and with two
(section Interference canceller below, outside CI). The 4,096-burst
acquisition ran with one antenna in both erasure modes. The tables below give
each figure with the make target that measured it.

The Known issues document lists every miss and weakness. At this release
several runs outside CI fail, although the targets they measure are met. The
4,096-burst acquisition and the canceller's one-antenna acquisition each have
parts that deliver one codeword decoded to other data without a flag, with
every record equal to the bit-true model's. The canceller's loads report
frame frequencies up to 103 Hz off in frames that were found in the running
stream close behind another at about 57 dB. With two antennas a victim whose
frames follow its enable and its source's start closely can lose them, and
its noise floors, which still remember the zeros of its delay line, are the
likely cause (nine of twelve frames in the canceller's two-antenna latency
run). The CI time aim on 2 cores is missed (Known issues document). None of
these is a known data corruption or hang of the block. Two limits come from the frame format
itself: a Reed-Solomon decoder cannot flag a word that lies within three
bytes of another codeword, and a false header passes its CRC with a
probability of 2^-16.

## Measured results

Each figure names the make target that measured it. Targets are the
requirements' figures, and every target holds with antenna B disabled (one
antenna) and with both antennas enabled on every channel at equal levels (two
antennas). Es/N0 is given per antenna. Targets marked outside CI are plain
make targets that `make ci` does not run.

### Statistical targets

| Target | Requirement | One antenna | Two antennas | Met | Make targets |
|---|---|---|---|---|---|
| Symbol error rate at the float model's 1e-2 point, ±500 Hz, random timing | at most 1.2 x the model's over at least 2 x 10^4 symbols | 8.94e-3 against 1.02e-2 (0.88 x) at 16.74 dB, 35,139 symbols | 9.08e-3 against 9.55e-3 (0.95 x) at 13.82 dB, 38,454 symbols | yes | `make test-backend_accuracy`, `make test-backend_accuracy_diversity` |
| Symbol error rate as above, with erasure decoding (outside CI) | at most 1.2 x the model's over at least 2 x 10^4 symbols | 8.94e-3 against 1.02e-2 (0.88 x) at 16.74 dB, 35,139 symbols | 9.08e-3 against 9.55e-3 (0.95 x) at 13.82 dB, 38,454 symbols | yes | `make test-backend_erasure_accuracy`, `make test-backend_erasure_accuracy_diversity` |
| Bursts acquired at Es/N0 = 15 dB (record with the sent header) | at least 98 % | 98.6 % (505 of 512) | 99.0 % (507 of 512) | yes | `make test-backend_acquisition`, `make test-backend_acquisition_diversity` |
| Bursts acquired at 15 dB and noise-only windows as above, with erasure decoding (outside CI) | at least 98 %, and no frame with a failed check delivered as good in at least 500 windows | 98.6 % (505 of 512), none in 512 windows | 99.0 % (507 of 512), none in 512 windows | yes | `make test-backend_erasure_acquisition`, `make test-backend_erasure_acquisition_diversity` |
| Bursts acquired at 15 dB over 4,096 bursts in eight parts (outside CI) | at least 98 % | 98.97 % (4,054 of 4,096); two parts fail another check, one codeword each of a received frame decoded to other data without a flag | measured with one antenna only | rate yes, run fails (Known issues) | `make test-backend_acquisition_4096` |
| Bursts acquired at 15 dB over 4,096 bursts in eight parts, with erasure decoding (outside CI) | at least 98 % | 98.97 % (4,054 of 4,096), as with erasure decoding off; parts 0 and 1 fail on one codeword each decoded to other data without a flag, as with it off | not run | rate yes, run fails (Known issues) | `make test-backend_erasure_acquisition_4096` |
| Noise-only windows: frames with a failed check delivered as good | none in at least 500 | none in 512 | none in 512, noise on both antennas | yes | `make test-backend_acquisition`, `make test-backend_acquisition_diversity` |
| Codeword failure rate with erasure decoding at the float model's errors-only 1e-1 point, single-codeword frames of random length (outside CI) | at most 1.2 x the float model's with erasure decoding and below the RTL's errors-only rate on the same streams, over at least 2,000 codewords | 2.90e-2 (58 of 2,000) against the float model's 2.90e-2 (1.00 x) at 17.95 dB, errors-only 3.25e-2 (65) on the same streams, 7 errata corrections, no conflict | 2.25e-2 (45 of 2,000) against the float model's 2.70e-2 (0.83 x) at 15.00 dB, errors-only 2.45e-2 (49), 4 errata corrections, no conflict | yes | `make test-backend_erasure_codewords`, `make test-backend_erasure_codewords_diversity` |
| Latency, one channel alone, last symbol to header response, 500 ns AXI response latency | at most 720 cycles (2 us) | 582 cycles | 582 cycles | yes | `make test-backend_latency`, `make test-backend_latency_diversity` |
| Latency, one channel alone, with erasure decoding and the errata correction on every job it can take (outside CI) | at most 720 cycles (2 us) | 584 cycles | 584 cycles | yes | `make test-backend_erasure_latency`, `make test-backend_erasure_latency_diversity` |
| Latency, one channel with 15 channels in mid-frame | at most 720 cycles | 580 cycles | 580 cycles | yes | `make test-backend_latency_loaded`, `make test-backend_latency_loaded_diversity` |
| Latency, one channel with 15 channels in mid-frame, with erasure decoding and the errata correction on every job it can take (outside CI) | at most 720 cycles | 582 cycles | 590 cycles | yes | `make test-backend_erasure_latency_loaded`, `make test-backend_erasure_latency_loaded_diversity` |
| Latency, all 16 channels ending on the same sample, last record | at most 3,600 cycles (10 us) | 2,001 cycles from the first channel's end | 2,001 cycles from the first channel's end | yes | `make test-backend_latency`, `make test-backend_latency_diversity` |
| Latency, all 16 channels ending on the same sample, with erasure decoding and the errata correction on every job it can take (outside CI) | at most 3,600 cycles (10 us) | 2,009 cycles from the first channel's end | 2,009 cycles from the first channel's end | yes | `make test-backend_erasure_latency`, `make test-backend_erasure_latency_diversity` |
| Load: 16 channels of back-to-back 250-byte frames, AXI stalls up to 4 us | no overflow, no lost frame | 128 of 128 frames, no overrun, no drop | 128 of 128 frames, no overrun, no drop | yes | `make test-backend_load`, `make test-backend_load_diversity` |
| Load: 250-byte frames as above, with erasure decoding (outside CI) | no overflow, no lost frame | 128 of 128 frames, no overrun, no drop | 128 of 128 frames, no overrun, no drop | yes | `make test-backend_erasure_load`, `make test-backend_erasure_load_diversity` |
| Load: as above with 2,000-byte frames (outside CI) | no overflow, no lost frame | 32 of 32 frames, no overrun, no drop | 32 of 32 frames, no overrun, no drop | yes | `make test-backend_load_full`, `make test-backend_load_full_diversity` |
| Load: 2,000-byte frames, with erasure decoding (outside CI) | no overflow, no lost frame | 32 of 32 frames, no overrun, no drop | 32 of 32 frames, no overrun, no drop | yes | `make test-backend_erasure_load_full`, `make test-backend_erasure_load_full_diversity` |

### Other checks

| Figure | Target | Measured | Met | Make target |
|---|---|---|---|---|
| Adjacent-channel rejection at the matched filter output | at least the filter's 70.2 dB less 3 dB | 90.4 to 97.5 dB | yes | `make test-fe_adjacent` |
| Line and branch coverage of the RTL (macro models excluded) | at least 90 % each, every cover point hit | 99.3 % lines (5,310 of 5,350), 96.1 % branches (25,079 of 26,095), every cover point hit (from the two-core `.ci/run` with the CI settings and tests of 39960ab; the detector and DMA unit testbenches write no coverage data, Known issues) | yes | `make test COVERAGE=1` then `make coverage-check` |
| One-line faults (56 rows: ten on lines the second antenna added or changed, eight on lines erasure decoding added or changed and eight on lines the canceller added or changed, half of each group in control logic) | every fault killed or proved equivalent, at most 2 waived | 42 killed, 12 proved equivalent, 2 waived (M31, M53); M21 and M32 left the table when their lines went | yes | `make mutants` |
| CI time | about half an hour on 8 cores, 90 minutes on 2 | held to 2 cores (`taskset -c 6,7`) with the CI settings and tests of 39960ab, before the ID register's revision 4 and back-end test changes outside CI were added: 120.5 minutes through `.ci/run` in a fresh clone (`make ci` 7,227 s; proofs 2,341 s, tests 6,241 s and 11,196 processor s, fault rows 1,844 processor s), with other work on the remaining cores. At 39960ab held to the other 6 cores while that run and other work shared the machine: 48.0 minutes (`make ci` 2,882 s). With the canceller, at 5bbe297: 33.1 minutes on all 8 cores of a quiet machine (`make ci` 1,974 s). Release 1.2: 25.8 minutes held to 6 of the 8 cores and 71.3 minutes held to 2 | 8 cores yes at 5bbe297, 2 cores no (Known issues) | `make ci` |
| Slow-corner timing at 2,778 ps, full design, before layout (outside CI) | no negative slack | 15 ps to spare by the synthesis estimate (571,592 cells, area 114,796 um2) on the release 1.3 RTL (44bc523); 19 ps (569,953 cells) on the RTL of 2b1bc4d; 0 ps (571,297 cells) at 58a56f2, both with the port drivers and loads of the constraints; 16 ps (574,001 cells) on the RTL of 0641ff9 with the same constraints; 47 ps (501,591 cells) on the release 1.2 RTL and 15 ps (471,516 cells) at release 1.1 | yes | `make synth` |
| Layout at 2,778 ps, full design: routing, slow (WC) and fast (BC) corners (outside CI) | every net routed, no router DRC violation, no negative setup or hold slack at WC or BC, minimum and maximum delays on all ports | on the release 1.3 RTL (44bc523), with the interference canceller's 24 more macros and the port drivers and loads of the constraints: 792,607 standard cells (34,740 of them taps and row ends) and 38 macros, 1,017,407 fill cells besides, area 132,331 um2, utilization 46.0 %; WC setup +179.7 ps, hold +39.5 ps; BC setup +393.9 ps, hold +4.9 ps; 0 DRC violations, 0 unrouted nets; 193 inputs and 244 outputs with minimum and maximum delays; 16 minutes on 4 cores. At 2b1bc4d: 784,978 standard cells; WC setup +239.9 ps, hold +62.3 ps; BC setup +374.2 ps, hold +2.1 ps. At 58a56f2: 791,238 standard cells; WC setup +234.3 ps, hold +52.1 ps; BC setup +394.7 ps, hold +3.1 ps. Release 1.2: 679,832 standard cells and 14 macros, area 112,671 um2; WC setup +127.6 ps, hold +37.0 ps; BC setup +318.7 ps, hold +2.7 ps | yes | `make pnr` |
| Routed netlist equal to the RTL, macros compared at their pins (outside CI) | proved; undecided or timed out fails | proved in 288 s with 3 threads on the release 1.3 RTL (44bc523); 552 s with 4 threads on the RTL of 2b1bc4d, on a machine busy with tests; 318 s at 58a56f2; 865 s on the release 1.2 RTL, on a machine loaded by other work (262 s at release 1.1) | yes | `make lec` |
| Synthesized netlist equal to the RTL, macros compared at their pins (outside CI) | proved; undecided or timed out fails | proved in 514 s with 2 threads on the release 1.3 RTL (44bc523); 322 s with 4 threads on the RTL of 2b1bc4d, on a machine busy with tests; 259 s at 58a56f2; 656 s on the release 1.2 RTL and 264 s at release 1.1 | yes | `make lec-synth` |
| Register test, whole (dv/top/test_regs.cpp), on the synthesized netlist (outside CI) | pass | 1,655,340 cycles, no error, on the release 1.3 RTL (44bc523), in 24 minutes with its build; the same on the RTL of 2b1bc4d and at 58a56f2; 1,649,433 cycles, no error, on the release 1.2 RTL, in 52 minutes with its build | yes | `make gatelevel-regs GL_REGS_TEST=dv/top/test_regs.cpp` |
| Register test without its counter phase on the routed and the synthesized netlist (outside CI) | pass | 22,797 cycles, no error, on each netlist of the release 1.3 RTL (44bc523), of 2b1bc4d and of 58a56f2 (the unaligned address and strobed `RING_FREE` phases included); 19,247 cycles, no error, on both netlists of the release 1.2 RTL | yes | `make gatelevel-regs GL_NETLIST=<routed netlist>`, `make gatelevel-regs` |
| Synthesized and routed netlist from unknown state, four-state: PREADY, PSLVERR, AWVALID, WVALID, BREADY and IRQ (outside CI) | known in reset and after it | known from the first clock edge in reset and for 200 cycles after it, on both netlists of the release 1.3 RTL (44bc523), of 2b1bc4d, of 58a56f2 and of the release 1.2 RTL | yes | `make gatelevel-reset` |

### Erasure decoding

These are figures, not targets. The targets measured with erasure decoding
enabled, at THRESHOLD 2 and MAX 4, stand beside the release figures in the
tables above (the Verification document, section Targets with erasure
decoding).

| Figure | Measured | Make target |
|---|---|---|
| Codeword failure rate at the errors-only 1e-1 point, float model, 996-byte frames, ±500 Hz, random timing | 1.00e-1 errors-only against 9.5e-2 (one antenna, 17.95 dB) and 9.1e-2 (two antennas, 15.00 dB per antenna) with erasures, at best | `make float-erasure-study` (outside CI) |
| Recommended setting by the study's rule | THRESHOLD 2, MAX 4 | `make float-erasure-study` (outside CI) |
| Check syndromes M(n) | the specification's bands (3 below 13 bytes, 2 up to 74, 1 above) confirmed exactly at every length and by counting with the decoders | `make float-erasure-accept` (outside CI) |
| Same received streams with erasure decoding off and on, every codeword compared | identical except errata corrections and counted conflicts, each equal to the bit-true model (6 errata corrections and 3 conflicts in `backend_erasure`) | `make test-backend_erasure`, `make test-backend_erasure_noisy` |
| RS decoder against the bit-true model and reedsolo | every result field equal on 8,940 jobs, 626 errata corrections and 173 conflicts among them | `make test-rs_decoder` |

### Interference canceller

The float study's figures fix the canceller's settings, and the float
model's own target at L1 is met with one antenna and with two. Every RTL
target is measured with cancellation enabled on eight pairs at the full
boundary rate, all outside CI, with one antenna and with two, and each is
met (Verification document, section Canceller float study and the sections
from Canceller accuracy to Canceller load). Several of those runs fail on
other checks, as the Known issues document describes.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Source pulse's emission into the adjacent channel (root-raised-cosine cut to 6 symbols, no window) | figure | -52.4 dBc on both sides | `make float-canceller-study` (outside CI) |
| L1, source level for a victim SER of 1e-1 at its 1e-2 point, without cancellation | figure | 39.9 dB (+25 kHz), 39.8 dB (-25 kHz) above the victim | `make float-canceller-study` (outside CI) |
| Float model's victim SER at L1 with cancellation, against no source, 27,760 symbols a side | at most 1.5 x | 1.14 x (+25 kHz), 1.12 x (-25 kHz) | `make float-canceller-study` (outside CI) |
| Convergence with FAST 4 to within 1 dB of the floor | figure | 720 to 800 symbols at L1, about 1,350 at L1 + 8 dB | `make float-canceller-study` (outside CI) |
| RTL victim SER at L1 with cancellation, one antenna, against the float model's, at least 2 x 10^4 symbols a side (outside CI) | at most 1.2 x | 1.13e-2 against 1.11e-2 (1.02 x, 29,835 symbols, +25 kHz), 1.05e-2 against 1.10e-2 (0.95 x, 25,194 symbols, -25 kHz) | `make test-backend_cancel_accuracy` |
| L1 and float model's victim SER at L1 with cancellation, two antennas at 13.82 dB, against no source, 66,624 symbols a side | at most 1.5 x | L1 43.7 dB (+25 kHz) and 43.6 dB (-25 kHz); 1.19 x and 1.10 x | `make float-canceller-diversity` (outside CI) |
| RTL victim SER at L1 with cancellation, two antennas, against the float model's, at least 2 x 10^4 symbols a side (outside CI) | at most 1.2 x | 1.15e-2 against 1.12e-2 (1.03 x, 25,857 symbols, +25 kHz), 1.09e-2 against 1.03e-2 (1.06 x, 23,868 symbols, -25 kHz) | `make test-backend_cancel_accuracy_diversity` |
| Victim SER with its source silent since the enable and after a source frame has ended, cancellation on against off on the same samples, at least 2 x 10^4 symbols in each group (outside CI) | at most 1.1 x | one antenna 1.00 x in both groups; two antennas 1.05 x silent since the enable, 1.00 x after a source frame, 1.03 x in all | `make test-backend_cancel_silent_rate`, `make test-backend_cancel_silent_rate_diversity` |
| Victim bursts acquired at 15 dB with the source at L1 and established (outside CI) | at least 98 % of at least 500, and no frame with a failed check delivered as good in at least 500 noise-only windows | one antenna 98.24 % (503 of 512), two antennas 99.22 % (508 of 512), 512 noise bursts each and no record from them; with one antenna part 2 delivers one codeword decoded to other data without a flag, so that run fails (Known issues) | `make test-backend_cancel_acquisition`, `make test-backend_cancel_acquisition_diversity` |
| Latency with eight pairs, 500 ns AXI response latency (outside CI) | at most 720 cycles for one channel, 3,600 for all 16 ending together | with one antenna and with two: one victim alone 582 cycles, with fifteen channels in mid-frame 580, all 16 ending on the same sample 2,001 from the first channel's end; with two antennas the lone victim loses 9 of its 12 frames, so that run fails (Known issues) | `make test-backend_cancel_latency`, `make test-backend_cancel_latency_diversity` |
| Load with eight pairs, back-to-back frames on all 16 channels, AXI stalls up to 4 us (outside CI) | no overflow, no lost frame | with one antenna and with two: 250-byte frames 128 of 128, 2,000-byte frames 32 of 32, no overrun, no drop; three of the four runs fail on frame frequencies of frames found in the running stream (Known issues) | `make test-backend_cancel_load`, `make test-backend_cancel_load_full`, `make test-backend_cancel_load_diversity`, `make test-backend_cancel_load_full_diversity` |
| Float canceller against the bit-true one on one stream | within 30 dB of the leakage | 46 dB (two antennas) and 41 dB (one antenna) below the leakage, every exponent and step decision equal | `make test-model` |
| Canceller unit against the bit-true model, every output | equal | 17 cases on two seeds, every output equal | `make test-canceller` |
| Same victim streams with cancellation off and on, every record against the model | figure | payload symbols wrong 289 off, 8 on; the L1 + 10 dB victims lost off and received on | `make test-backend_cancel` |

## Documents

| Document | Content |
|---|---|
| doc/interface.rst | Ports, reset, registers, host rings and records, frame format, burst life cycle |
| doc/design/ | One section per unit: arithmetic, state, latency and spacing |
| doc/design_review.rst | Review cases and the tests that cover them |
| doc/verification.rst | Test plan and results |
| doc/known_issues.rst | Known issues |
| tools/README.rst | Which tool runs each step, with versions |

## Running

The CI command is

    make ci

It runs `make lint`, `make elab`, `make formal`, `make test COVERAGE=1`
followed by `make coverage-check`, and `make mutants` side by side, each into
its own log in build/ (see the Verification document, section CI time). `make help` lists
every target. `make synth` and the layout flow run outside CI. The
tool-specific commands live in tools/ (see tools/README.rst).
