==========
RS decoder
==========

The decoder corrects up to three byte errors in one Reed-Solomon codeword of
the payload. It receives the six syndromes of the codeword from the payload
unit, never the codeword itself, and returns the error positions and values.
The payload unit applies them while it drains the codeword to the DMA. One
decoder serves all sixteen channels and returns results in job order.

The decoder is a two-stage pipeline. The first stage runs Berlekamp-Massey on
the syndromes of a job while the second stage runs the Chien search and
Forney's formula on the previous job, so a stream of full-length jobs is
served at one job per 71 cycles.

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
codeword fails at this point if ``L > 3`` or the degree differs from ``L``.
The second check catches four-error patterns whose values make
``S_3 = S_4 = S_5 = 0``: their locator collapses to a constant of degree 0
while ``L = 3``. A failed job skips the search.

Chien search and Forney
-----------------------

The search evaluates ``Lambda(alpha^-p)`` for ``p = 0 .. n-1`` only, four
degree indices a cycle, in increasing order of ``p``. A zero is a root at
byte ``i = n - 1 - p``. At a root with ``x = alpha^-p`` the error value is::

    value = Omega(x) / (Lambda_1 x + Lambda_3 x^3)

which is Forney's formula for ``fcr = 0`` with the derivative folded into the
odd part of ``Lambda``. The division uses a 256-entry inverse table, followed
by one multiplication. The codeword fails if the number of roots found
differs from ``L``. That covers a root outside the shortened length and a
repeated root. Otherwise the result carries ``count = L`` corrections.

Result
------

============  ===================================================================
Field         Value
============  ===================================================================
failed        1 if the codeword failed, else 0
count         Number of corrections, 0 to 3. Zero for a failed codeword
position[s]   Byte index ``i`` of correction ``s``, from the first byte on the air
value[s]      Byte to XOR into that position
============  ===================================================================

Corrections are listed in slots 0 to ``count - 1`` in increasing order of
``p``, so decreasing byte index. Unused slots are zero. A position can point
at a parity byte (``i >= n - 6``).

A codeword with four or more errors can be within distance three of another
codeword. The decoder then returns a valid correction to the wrong codeword,
which no decoder for this code can detect.

Timing
======

Stage 1 takes a job when it is empty. A nonzero job is ready for stage 2
14 cycles after it was taken (one load cycle, six iterations of two cycles,
one cycle for ``Omega`` and the checks). A job of all-zero syndromes is ready
one cycle after it was taken. The job then waits in stage 1 until stage 2 is
free, and ``o_job_ready`` is low meanwhile.

Stage 2 takes a job in one cycle and searches for ``ceil(n / 4)`` cycles. One
more cycle collects the last roots, four cycles compute the error values and
one cycle moves the result to the output register. A job that needs no search
goes from the take cycle to the output cycle directly. The output register
holds one result until the payload unit takes it, and stage 2 waits while it
is full. At most three jobs are inside the decoder.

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

Assertions
==========

* Both handshakes keep valid and payload stable until ready.
* Job length is between 7 and 255.
* A result with ``failed`` set has ``count = 0``, and ``count <= 3``.
* Stage 2 never takes a job while it is busy.
* The number of jobs inside the decoder stays between 0 and 3, and no result
  is offered while it is 0.
