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
                    matched filter RRC 33 taps ─┬─► burst detector, floor per antenna ──(burst start, weights)──┐
                                                └─► timing unit (Oerder-Meyr per antenna, Farrow) ◄─────────────┘
                                                        ▼ symbols of A and B, weights, powers
                    detector (weighted sum of differential products, CORDIC, 8th-power frequency) ─► frame sync (correlator, header CRC)
                                                        ▼
                    payload unit (descrambler, syndromes, codeword buffers) ◄─► RS(255,249) decoder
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
- Time-stamped 32-byte record headers, per-channel host rings, interrupt
  coalescing.

## Release

Release 1.0 built every unit and feature of the requirements. The present
RTL adds the first item of the later work, two-antenna diversity, which is
built in every unit, modelled and tested at the top level, and measured
against the statistical targets with both antennas in the table below. It is
not a release yet: of the release checks only synthesis has run on the
present RTL. The layout, equivalence and gate-level rows below were measured
on the RTL of release 1.0 and say so. For release 1.0 these were not run: a DRC check beyond the router's own, the
register test's counter phase at gate level, and any end-to-end case at gate
level. doc/known_issues.rst lists these and the weaknesses that remain. None of them is a known data
corruption or hang of the block. Two limits come from the frame format
itself: a Reed-Solomon decoder cannot flag a word that lies within three
bytes of another codeword, and a false header passes its CRC with a
probability of 2^-16.

## Measured results

Each figure names the make target that measured it. Targets are the
requirements' figures. Known issues and everything not yet run are listed in
doc/known_issues.rst.

| Figure | Target | Measured | Target met | Make target |
|---|---|---|---|---|
| Symbol error rate at the float model's 1e-2 point (16.74 dB, ±500 Hz, random timing), 68,609 symbols | at most 1.2 x the model's | 9.56e-3 against 1.02e-2 (0.94 x) | yes | `make test-backend_accuracy` |
| Two antennas: symbol error rate at the float model's 1e-2 point for two equal branches (13.82 dB per antenna), 70,598 symbols | at most 1.2 x the model's | 9.19e-3 against 9.55e-3 (0.96 x) | yes | `make test-backend_accuracy_diversity` (outside CI) |
| Bursts acquired at Es/N0 = 15 dB (record with the sent header) | at least 98 % | 98.6 % (505 of 512) | yes | `make test-backend_acquisition` |
| Bursts acquired at Es/N0 = 15 dB, 4,096 bursts in eight parts, one antenna | at least 98 % | 98.99 % (3,041 of 3,072) over the six parts whose checks passed; the other two parts acquired 507 and 506 of 512 but each failed on one codeword of a received frame decoded to other data without a flag | rate yes, but the run fails (doc/known_issues.rst) | `make test-backend_acquisition_4096` (outside CI) |
| Two antennas: bursts acquired at 15 dB per antenna | at least 98 % | 99.0 % (507 of 512) | yes | `make test-backend_acquisition_diversity` (outside CI) |
| Noise-only windows: records delivered as good with wrong data | none in 500 | none in 512, and none in 512 with noise on both antennas | yes | `make test-backend_acquisition`, `make test-backend_acquisition_diversity` |
| Latency, one channel alone, last symbol to header response, 16 timing phases | at most 720 cycles (2 us) | 582 cycles, and 582 with both antennas | yes | `make test-backend_latency`, `make test-backend_latency_diversity` |
| Latency, one channel with 15 channels in mid-frame | at most 720 cycles | 580 cycles, and 580 with both antennas | yes | `make test-backend_latency_loaded`, `make test-backend_latency_loaded_diversity` |
| Latency, all 16 channels ending on the same sample, last record | at most 3,600 cycles (10 us) | 2,001 cycles from the first channel's end, the same with both antennas | yes | `make test-backend_latency`, `make test-backend_latency_diversity` |
| Load: 16 channels of back-to-back 250-byte frames, AXI stalls up to 4 us | no overflow, no lost frame | 128 of 128 frames, no overrun, no drop, the same with both antennas | yes | `make test-backend_load`, `make test-backend_load_diversity` (outside CI) |
| Load: as above with 2,000-byte frames (outside CI) | no overflow, no lost frame | 32 of 32 frames on release 1.0's RTL; not run with both antennas | yes for one antenna | `make test-backend_load_full`, `make test-backend_load_full_diversity` |
| Adjacent-channel rejection at the matched filter output | at least the filter's 70.2 dB less 3 dB | 90.4 to 97.5 dB | yes | `make test-fe_adjacent` |
| Line and branch coverage of the RTL (macro models excluded) | at least 90 % each, every cover point hit | 98.8 % lines, 96.3 % branches, 16 of 16 cover points hit | yes | `make test COVERAGE=1` then `make coverage-check` |
| One-line faults (41 rows, ten of them on lines the second antenna added or changed) | every fault killed or proved equivalent, at most 2 waived | 30 killed, 10 proved equivalent, 1 waived | yes | `make mutants` |
| CI time | about half an hour | 33.5 minutes for `make ci` on 8 cores (about 36 for `.ci/run`) | no, 3.5 minutes over | `make ci` |
| Slow-corner timing at 2,778 ps, full design with two antennas, before layout | no negative slack | 11 ps to spare (476,609 cells, area 94,155 um2; release 1.0 had 60 ps with 346,980 cells) | yes, by estimate | `make synth` |
| Release 1.0 RTL: layout at 2,778 ps, full design: routing, slow (WC) and fast (BC) corners | every net routed, no router DRC violation, no negative setup or hold slack at WC or BC, minimum and maximum delays on all ports | 514,528 cells (514,518 standard cells with 14,792 taps, 10 macros; 578,576 fill cells besides), area 77,505 um2, utilization 47.9 %; WC setup +239.4 ps, hold +32.4 ps; BC setup +416.0 ps, hold +2.7 ps; 0 DRC violations, 0 unrouted nets; 161 inputs and 244 outputs with minimum and maximum delays | yes | `make pnr` |
| Release 1.0 RTL: routed netlist equal to the RTL, macros compared at their pins | proved; undecided or timed out fails | proved in about 300 s | yes | `make lec` |
| Release 1.0 RTL: synthesized netlist equal to the RTL, macros compared at their pins | proved; undecided or timed out fails | proved in 1,430 s | yes | `make lec-synth` |
| Release 1.0 RTL: register test on the synthesized and the routed netlist, counter phase left out | pass | 16,265 cycles, no error, on both netlists; the whole test (1,646,308 cycles) passed on the netlist of an earlier RTL revision and was not run again | yes | `make gatelevel-regs` |
| Release 1.0 RTL: synthesized and routed netlist from unknown state, four-state: PREADY, PSLVERR, AWVALID, WVALID, BREADY and IRQ | known in reset and after it | known from the first clock edge in reset and for 200 cycles after it, on both netlists | yes | `make gatelevel-reset` |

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
its own log in build/ (see doc/verification.rst, section CI time). `make help` lists
every target. `make synth` and the layout flow run outside CI. The
tool-specific commands live in tools/ (see tools/README.rst).
