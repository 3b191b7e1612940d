==================
lappet-rx design
==================

This document describes how lappet-rx is built, unit by unit. The behaviour
at the ports, the registers, the record format and the frame format are
specified in the Interface specification. Each unit section below gives the
exact arithmetic, the per-channel state, the minimum input spacing and the
worst-case latency, so that the bit-true model can be written from it.

Structure
=========

The block has one clock and one reset. Two sub-tops split the chain where the
rate is fixed on one side and handshaked on the other. ``lrx_frontend``
holds the tuner, the CIC decimator and the channel filter. It runs at the ADC
rate, is never stalled and has no ready. ``lrx_backend`` holds everything
from the interference canceller, which passes every channel that is not a
victim unchanged, to the AXI master. ``lrx_top`` joins them with the
register block ``lrx_regs``.

============================  =================================================
Unit                          Job
============================  =================================================
``lrx_tuner``                 16 NCOs, two time-shared complex mixer lanes
``lrx_cic``                   5-stage CIC, R = 150, 52-bit state per channel
``lrx_chan_filter``           96-tap CIC compensation and decimate-by-4 FIR,
                              block normalization to 12 bits
``lrx_canceller``             adjacent-channel interference canceller, delay
                              line, symbol rings, adaptive leakage filters
``lrx_matched_filter``        33-tap root-raised-cosine, alpha 0.6
``lrx_burst_detect``          power, noise floor, ramp, squelch, arming rule
``lrx_timing``                Oerder-Meyr estimate, replay, Farrow interpolator
``lrx_detector``              differential product, CORDIC, frequency estimate,
                              sector decision and Gray demap
``lrx_frame_sync``            sync correlator, header check, sector correction,
                              station-time ring
``lrx_payload``               descrambler, syndromes, codeword buffers, drain
``lrx_rs_decoder``            Berlekamp-Massey, errata decode, Chien search,
                              selection, Forney
``lrx_dma``                   per-channel rings, AXI4 write master, interrupts
``lrx_regs``                  APB register block and event counters
============================  =================================================

The shared library holds the RAM wrappers (``lrx_ram_sp`` and
``lrx_ram_1r1w``, which map every array above 4,096 bits to an ASAP7 macro and
carry our own simulation models), a show-ahead FIFO and a pipelined vectoring
CORDIC.

Time sharing
============

Every time-shared unit keeps its per-channel state in register arrays or RAM
indexed by the channel number that travels with the data, and touches one
channel per cycle. No unit searches a RAM in a loop. Tokens of one channel
always arrive in order. During a replay the timing unit sends up to about 30
tokens of one channel back to back, so every unit whose per-channel state is
read and written more than one cycle apart forwards or stalls for a
same-channel token. Each unit section says which it does.

The rates at each point of the chain, and the spacing every unit relies on:

==========================  ===================  ============================
Point                       Rate per channel     Closest spacing, any channel
==========================  ===================  ============================
ADC input                   25.2 MS/s            14 cycles
CIC output                  168 kS/s             1 cycle (a burst per word)
Channel-filter boundary     42 kS/s              40 cycles
Matched filter output       42 kS/s              40 cycles
Symbols                     10.5 ksymbol/s       1 cycle (handshaked)
==========================  ===================  ============================

Shared CORDIC
=============

The timing unit and the detector take angles with the same pipelined
vectoring CORDIC, ``lrx_cordic``. Its arithmetic is exact and is
given here once, so that every unit's estimates can be modelled bit for bit.
Each unit section states the input width ``IN_W`` it uses. The angle width
``ANGLE_W`` is 16 everywhere, so 16 micro-rotations are done.

The inputs ``x`` and ``y`` are signed ``IN_W``-bit numbers. The vector is held
in ``W = IN_W + 8`` bits with 6 guard bits and the angle in ``Z = 21`` bits
(16 plus 5 guard bits), both wrapping modulo ``2**W`` and ``2**21``.

#. Pre-rotation. ``X = 64 * x`` and ``Y = 64 * y``. If ``x`` is negative, both
   are negated and the angle register starts at ``2**20`` (half a turn),
   otherwise at 0.
#. Micro-rotation ``i`` for ``i = 0 .. 15``. The step angle is
   ``A[i] = floor((T[i] + 2**10) / 2**11)``, where ``T[i]`` is
   ``round(atan(2**-i) / (2 * pi) * 2**32)`` (the table written by
   ``scripts/gen_cordic_atan.py``, 536,870,912 for ``i = 0``). If ``Y >= 0``
   then ``X += Y >>> i``, ``Y -= X >>> i`` and the angle adds ``A[i]``.
   Otherwise ``X -= Y >>> i``, ``Y += X >>> i`` and the angle subtracts
   ``A[i]``. Both updates use the values from before the step, and ``>>>`` is
   an arithmetic shift that rounds toward minus infinity.
#. Output. The angle is bits 20 to 5 of ``angle + 16``, read as a signed
   16-bit number (65,536 per turn). The magnitude is bits ``IN_W + 6`` down to
   6 of ``X + 32``, an unsigned ``IN_W + 1``-bit number that carries the CORDIC
   gain of 1.6467602578654548.

A zero vector returns the sum of every step angle, because ``Y >= 0`` counts
as positive. The result appears 18 cycles after the input when ``i_hold`` is
low. ``i_hold`` freezes every stage, and an input offered while it is high is
not taken.

Tokens between units
====================

The token formats are the packed structures of ``lrx_pkg``. Their fields are
listed here because the statistical tests drive and observe them.

=====================  ==================================  ==============================
Interface              Structure                           Handshake
=====================  ==================================  ==============================
Front end to MF        ``cf_sample_t``                     valid only, 40 cycles apart
MF to burst detector   ``mf_sample_t``                     valid only, same cycle to both
and timing unit
Burst start            ``burst_start_t``                   valid only
Timing to detector     ``symbol_t``                        valid/ready
Detector to sync       ``decision_t``                      valid/ready
Sync to payload        ``frame_token_t``                   valid/ready
Payload to decoder     ``rs_job_t`` and ``rs_result_t``    valid/ready both ways
Payload to DMA         ``record_token_t``                  valid/ready
=====================  ==================================  ==============================

Latency budget
==============

The latency of a record runs from the cycle in which the matched filter emits
the last sample of the support of the frame's last symbol to the cycle in
which the record's header write is answered, with the AXI slave answering 180
cycles (500 ns) after the last beat of each burst. The figures below are each
unit's stated worst case for that record, from its own section, where the
decoder already holds one full-length job of another channel.

=========================================================  ==========  ========
Stage                                                      Budget      Bound
=========================================================  ==========  ========
Timing unit, last symbol interpolated                      20          25
Detector                                                   30          50
Frame sync, last payload bits out                          20          9
Payload unit and decoder, one searched job ahead           200         190
DMA, final burst and header with their responses           370         389
Total                                                      640         663
=========================================================  ==========  ========

The total stays inside the 720 cycles (2 us) of the one-channel target, also
with the errata correction taken on every job, which the payload bound
includes. When all sixteen channels end in the same symbol, the matched filter
spreads their last samples over about 530 cycles, the decoder takes about 71
cycles a job (73 with the errata correction taken), and the four outstanding
bursts limit the AXI side to four writes per response time. The DMA section bounds that case at 2,200 cycles from the first
final token, inside the 3,600 cycles (10 us) of the target. The back-end
latency tests measure both cases at the ports.

Units
=====

.. include:: design/diversity.rst
.. include:: design/frontend.rst
.. include:: design/matched_filter.rst
.. include:: design/burst_detect.rst
.. include:: design/timing.rst
.. include:: design/detector.rst
.. include:: design/frame_sync.rst
.. include:: design/payload.rst
.. include:: design/rs_decoder.rst
.. include:: design/erasure.rst
.. include:: design/canceller.rst
.. include:: design/dma.rst
