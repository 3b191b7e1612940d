==========
RS decoder
==========

The decoder corrects up to three byte errors in one Reed-Solomon codeword of
the payload. It receives the six syndromes of the codeword from the payload
unit, never the codeword itself, and returns the error positions and values.
The payload unit applies them while it drains the codeword to the DMA. One
decoder serves all sixteen channels and returns results in job order. With
erasure decoding enabled, a job also carries erasure candidates, and the
decoder runs the errata decode of section Erasure decoding beside the
errors-only decode and selects one of the two results.

The decoder is a two-stage pipeline. The first stage runs Berlekamp-Massey on
the syndromes of a job while the second stage runs the Chien search and
Forney's formula on the previous job, so a stream of full-length jobs is
served at one job per 71 cycles, or 73 when the errata correction is taken.

Ports
=====

====================  =====  ============  ======================================
Port                  Dir    Type          Meaning
====================  =====  ============  ======================================
``i_clk``             in     1             Clock
``i_rst_n``           in     1             Synchronous reset, active low
``i_job_valid``       in     1             Job present
``i_job``             in     rs_job_t      Channel, half, final flag, length, syndromes
``o_job_ready``       out    1             Job taken when ``i_job_valid`` is also high
``o_result_valid``    out    1             Result present
``o_result``          out    rs_result_t   Channel, half, final flag, failed, corrections
``i_result_ready``    in     1             Result taken when ``o_result_valid`` is high
====================  =====  ============  ======================================

The channel, half and final flag of a job are returned unchanged in its
result. Both handshakes follow the usual rules: a transfer takes place in a
cycle where valid and ready are both high, and the payload stays stable while
valid is high and ready is low.

=========================  ==========================================================
Job field                  Meaning
=========================  ==========================================================
``channel``                Channel, returned in the result
``half``                   Codeword buffer half, returned in the result
``final_codeword``         Last codeword of the record, returned in the result
``length``                 Codeword length ``n``, 7 to 255
``syndrome[j]``            ``S_j`` for ``j = 0..5``
``erasure_enable``         Erasure decoding enabled for the frame
``erasure_count``          Number of erasure candidates, 0 to 5
``erasure_position[j]``    Byte index of candidate ``j`` in list order, unused ones zero
=========================  ==========================================================

The result fields are listed in section Result below.

Code and conventions
====================

The field is GF(2^8) with the primitive polynomial ``x^8 + x^4 + x^3 + x^2 + 1``
(0x11D) and ``alpha = 2``. A codeword of length ``n`` (7 to 255) is read as the
polynomial ``r(x) = r_0 x^(n-1) + r_1 x^(n-2) + ... + r_(n-1)``, where ``r_i``
is byte ``i`` on the air, so the first byte is the highest-degree coefficient.
The code has six parity bytes and first consecutive root ``alpha^0``, which is
the convention of the reedsolo Python package with ``fcr = 0`` and generator
2. The syndromes are ``S_j = r(alpha^j)`` for ``j = 0..5``.

An error in byte ``i`` has the locator ``X = alpha^p`` with ``p = n - 1 - i``.
Below, ``p`` is called the degree index of a position.

Operation
=========

Berlekamp-Massey
----------------

A job whose six syndromes are all zero skips both stages' arithmetic and is
returned as good with no corrections. Every other job runs the inversionless
Berlekamp-Massey algorithm for six iterations. The locator ``Lambda`` and the
helper ``B`` have four coefficients each (degrees 0 to 3), ``gamma`` is a
field element and ``L`` is the register length.

Start with ``Lambda = 1``, ``B = 1``, ``gamma = 1`` and ``L = 0``. For
``r = 0..5``:

1. ``delta = sum over j = 0..3 of Lambda_j * S_(r-j)``, with ``S_(r-j) = 0``
   when ``r - j < 0``.
2. ``Lambda_new_j = gamma * Lambda_j + delta * B_(j-1)`` for ``j = 0..3``,
   with ``B_(-1) = 0``.
3. If ``delta != 0`` and ``2L <= r``: ``B = Lambda`` (the old value),
   ``L = r + 1 - L`` and ``gamma = delta``. Otherwise ``B`` is shifted up by one
   degree (``B_j = B_(j-1)``, ``B_0 = 0``, the old ``B_3`` is dropped) and
   ``gamma`` is kept.
4. ``Lambda = Lambda_new``.

Dropping the degree-4 terms of ``Lambda`` and ``B`` does not change
coefficients 0 to 3, and those are exact whenever the final ``L`` is at most 3.
A larger ``L`` fails the codeword anyway. ``Lambda_0`` is never zero. The
result is the locator times a nonzero constant, which changes neither its
roots nor the error values below.

After the last iteration the evaluator coefficients are formed::

    Omega_0 = S_0 * Lambda_0
    Omega_1 = S_1 * Lambda_0 + S_0 * Lambda_1
    Omega_2 = S_2 * Lambda_0 + S_1 * Lambda_1 + S_0 * Lambda_2

The degree of ``Lambda`` is the largest ``j`` with ``Lambda_j != 0``. The
errors-only decode fails at this point if ``L > 3`` or the degree differs from
``L``. The second check catches four-error patterns whose values make
``S_3 = S_4 = S_5 = 0``: their locator collapses to a constant of degree 0
while ``L = 3``.

Errata decode
-------------

The errata decode of section Erasure decoding runs in its own datapath
(``lrx_rs_errata_bm``) beside the errors-only one and uses the same syndrome
registers. It starts in the cycle after the job is taken, when it works out
``f = min(erasure_count, 6 - M(n))`` and reads the locator of candidate 0 from
the antilog table. It then multiplies in one factor ``(1 + X_j x)`` a cycle
while it reads the locator of the next candidate, so the erasure locator is
ready after ``f`` cycles. The remaining iterations ``r = f..5`` take two
cycles each, like the errors-only ones, with six coefficients. The errata
decode therefore ends after ``13 - f`` cycles at most, and the errors-only
iterations after 12, so both results are ready for the cycle that forms the
evaluators and the checks and hands them on together. Both datapaths take
the discrepancy and the locator update of one iteration from the same
module, ``lrx_rs_bm_step``, sized for four and six coefficients.

A job with ``f = 0`` skips the errata decode and counts as an errata failure.
With no erasures the errata decode is the errors-only decode with a stricter
length check (``2L <= 6 - M(n)``, so ``L <= 2``), and every locator it accepts
is also accepted by the errors-only decode and has the same roots. The
selection below would then always give the errors-only correction, so the
skip changes no result.

A job goes on to the search if either decode passed its checks here.
Otherwise it fails without a search. A job of all-zero syndromes runs neither
decode and is returned good.

Chien search and Forney
-----------------------

The search evaluates both locators at ``x = alpha^-p`` for ``p = 0 .. n-1``
only, four degree indices a cycle, in increasing order of ``p``. Each
coefficient register is multiplied by the constant ``alpha^(-4j)`` in every
cycle, and each lane by ``alpha^(-j * lane)``, so the sweep uses constant
multipliers only. A zero is a root at byte ``i = n - 1 - p``. The roots of a
decode that failed in stage 1 are ignored. The sweep keeps up to three
errors-only roots and up to five errata roots, each with its position, the
odd part of its locator and its evaluator value. In the same cycle that
collects the roots it notes an errors-only root that is not an errata root.

A decode succeeds if it passed stage 1 and its root count equals its ``L``.
That covers a root outside the shortened length and a repeated root. The
selection of section Erasure decoding then gives an errors-only correction,
an errata correction, or a failure, which is a conflict when both decodes
succeeded with root sets that do not nest.

Forney's formula runs on the roots of the selected decode only. At a root with
``x = alpha^-p`` the error value is::

    value = Omega(x) / (Lambda_1 x + Lambda_3 x^3 + Lambda_5 x^5)

which is Forney's formula for ``fcr = 0`` with the derivative folded into the
odd part of ``Lambda``. ``Lambda_5`` is zero for the errors-only locator. One
root a cycle reads the 256-entry inverse table, and the multiplication by
``Omega(x)`` follows in the next cycle. The errors-only schedule takes four
cycles for its three slots and the errata schedule six for its five. A failed
job runs the errors-only schedule, so its timing matches release 1.1.

Result
------

============  ===================================================================
Field         Value
============  ===================================================================
failed        1 if the codeword failed, else 0
errata        1 if the errata correction was selected, else 0
conflict      1 if both decodes succeeded with root sets that do not nest. Set
              only with ``failed``
count         Number of corrections, 0 to 3 for an errors-only correction and 0
              to 5 for an errata correction. Zero for a failed codeword
position[s]   Byte index ``i`` of correction ``s``, from the first byte on the air
value[s]      Byte to XOR into that position. Can be zero for an errata
              correction, when an erased byte was right
============  ===================================================================

Corrections are listed in slots 0 to ``count - 1`` in increasing order of
``p``, so decreasing byte index. Unused slots are zero. A position can point
at a parity byte (``i >= n - 6``). With ``erasure_enable`` clear the errata
decode never runs, and every result is the one of release 1.1, with
``errata`` and ``conflict`` zero and slots 3 and 4 unused.

A codeword with four or more errors can be within distance three of another
codeword. The decoder then returns a valid correction to the wrong codeword,
which no decoder for this code can detect. The errata decode can miscorrect in
the same way, no more often than the errors-only decode (section Erasure
decoding, Check syndromes).

Timing
======

Stage 1 takes a job when it is empty. A nonzero job is ready for stage 2
14 cycles after it was taken (one load cycle, six iterations of two cycles,
one cycle for the evaluators and the checks), with or without the errata
decode. A job of all-zero syndromes is ready one cycle after it was taken.
The job then waits in stage 1 until stage 2 is free, and ``o_job_ready`` is
low meanwhile.

Stage 2 takes a job in one cycle and searches for ``ceil(n / 4)`` cycles. One
more cycle collects the last roots, four cycles (six for an errata
correction) compute the error values, and one cycle moves the result to the
output register. A job that needs no search goes from the take cycle to the
output cycle directly. The output register holds one result until the
payload unit takes it, and stage 2 waits while it is full. At most three jobs
are inside the decoder.

==========================================================  ====================
Figure (decoder idle, result taken at once)                 Cycles
==========================================================  ====================
Job taken to result valid, all-zero syndromes               3
Job taken to result valid, failed in Berlekamp-Massey       16
Job taken to result valid, searched, length ``n``           ``ceil(n/4) + 21``
Same for ``n = 255``                                        85
Spacing of back-to-back searched jobs of length ``n``       ``ceil(n/4) + 7``
Same for ``n = 255``                                        71
==========================================================  ====================

The figures above also hold with erasure decoding enabled, for a job that
ends in an errors-only correction, a conflict or a failure. A job that ends in
an errata correction spends two more cycles in Forney's formula:

==========================================================  ====================
Figure with the errata correction taken                     Cycles
==========================================================  ====================
Errata correction, job taken to result valid, length ``n``  ``ceil(n/4) + 23``
Same for ``n = 255``                                        87
Spacing of back-to-back errata corrections of length ``n``  ``ceil(n/4) + 9``
Same for ``n = 255``                                        73
==========================================================  ====================

With the errata correction taken on every job, the payload unit's bound with
one searched full-length job ahead grows by 4 cycles, 2 for our own job and 2
for the one ahead, from 186 to 190. That is inside its budget of 200, and the
one-channel latency of section Latency budget stays inside 720 cycles.

Assertions
==========

* Both handshakes keep valid and payload stable until ready.
* Job length is between 7 and 255.
* A result with ``failed`` set has ``count = 0``. ``count <= 5``, and
  ``count <= 3`` unless ``errata`` is set.
* A conflict is always failed with ``count = 0``, and ``errata`` and
  ``conflict`` are never both set.
* The errata decode uses at most ``6 - M(n)`` erasures and none when the
  job's ``erasure_enable`` is clear, and the errata correction or a conflict
  is never selected for such a job.
* Every candidate used lies inside the codeword, and the errata decode is
  done when the errors-only decode finishes.
* At most three errors-only roots and five errata roots are found.
* Stage 2 never takes a job while it is busy.
* The number of jobs inside the decoder stays between 0 and 3, and no result
  is offered while it is 0.

The decoder's own testbench measures the figures of both tables.
