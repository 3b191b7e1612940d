Erasure decoding
----------------

The RS decoder can use how sure the detector was of each symbol. Every
payload bit gets a 4-bit reliability, each byte takes the least reliable of
its bits, and the least reliable bytes of a codeword travel with its decoder
job as erasure candidates. The decoder then runs an errors-and-erasures
(errata) decode beside the errors-only decode of release 1.1, on the same six
syndromes, and the errors-only result keeps priority. With erasure decoding
disabled, the reset value, every job carries no candidates, the errata
decode is switched off and the block behaves as release 1.1, record for
record.

Symbol reliability
~~~~~~~~~~~~~~~~~~

The detector slices the frequency-corrected angle ``c`` (16 bits, 65,536 a
turn) into sectors of 8,192. The same quantities that pick the sector give
the distance to the nearer sector edge::

    a = (c + 4096) mod 65536
    sector = a >> 13
    o = a mod 8192                      (0 to 8191)
    up = o >= 4096
    e = up ? 8192 - o : o               (0 to 4096)
    margin = min(15, e >> 8)

``margin`` counts steps of 256 angle units, 1/16 of a half sector, and
saturates at 15. ``up`` says that the nearer edge is the one towards
``sector + 1``. For example, ``c = 5000`` gives ``a = 9096``, sector 1,
``o = 904``, ``up = 0``, ``e = 904`` and margin 3. The decision token carries
``margin`` and ``margin_up`` beside ``bits``. In two-antenna mode ``c`` is the
angle of the combined product, so the rule does not change.

Crossing the nearer edge changes exactly one Gray bit, the weak bit. The
other two bits change only across an edge at least half a sector farther
away, so they get reliability 15. The weak bit of a symbol in final sector
``s`` is the bit in which ``SECTOR_TO_GRAY[s]`` and
``SECTOR_TO_GRAY[(s + 1) mod 8]`` differ when ``up``, and in which
``SECTOR_TO_GRAY[s]`` and ``SECTOR_TO_GRAY[(s - 1) mod 8]`` differ otherwise.

Bit reliability in the frame sync
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The frame sync turns each symbol's margin and side into a reliability for
each of its bits. It never stores the weak bit's index, because its sector
correction permutes the Gray bits. It derives the weak bit from the final
sector and the side instead:

* A payload symbol after the lock decision has the final sector
  ``s' = (GRAY_TO_SECTOR[bits] - k_sym) mod 8`` (Frame sync, section Payload
  correction). Moving every sector by ``k_sym`` keeps the side of the nearer
  edge, so the decision's ``margin`` and ``margin_up`` apply to ``s'``.
* Symbol 13 of the header, the lock decision, carries the frame's first two
  payload bits. It was decided again against ``f_frame`` from its stored
  phase, so its margin and side come from that decision,
  ``margin = min(15, e[13] >> 8)`` and ``up[13]`` of the header decision,
  with ``sector[13]`` as its final sector. The weak bit is then the bit
  ``m[13]`` of its second choice.

The phase history of the frame sync already holds what the header decision
needs, and payload symbols leave with their own decision, so the symbol
history grows by nothing. Every ``FRAME_BITS`` token carries
``reliability[k]`` for ``bits[k]``: the margin for the weak bit and 15 for
the others. Fields of unused bits are zero. For example, a payload symbol
with final sector 2 (Gray ``011``), margin 5 and ``up`` set has its weak bit
where ``011`` and Gray ``010`` of sector 3 differ, ``b2``, so a three-bit
token carries ``reliability = {15, 15, 5}`` for ``bits[2:0] = 011``.

Byte reliability and the candidate list
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The payload unit gives each byte of a codeword, parity included, the minimum
reliability of its eight bits (descrambling does not change it). Per channel
it keeps a list of at most ``F`` erasure candidates of the codeword being
written, each a byte index ``i`` (0 to ``n - 1``, the first byte on the air is
0) and its reliability ``r``, sorted by ``r`` and then by ``i``, least
reliable first. A completed byte is inserted when erasure decoding is
enabled for the frame and ``r < T``. It goes behind every entry with a
reliability of ``r`` or less, so of two equal bytes the earlier one stays
ahead, and if the list then holds ``F + 1`` entries the last one is dropped.
A byte that is no less reliable than the last entry of a full list
therefore changes nothing. The list is emptied before the first byte of
every codeword is inserted, by ``FRAME_OPEN`` and by ``FRAME_ABORT``, so
nothing crosses codewords, frames or channels.

For example, with ``F = 3`` and ``T = 8`` and bytes 4, 9, 17 and 30 of
reliability 6, 2, 6 and 2, the list is (9, 2), (30, 2), (4, 6) after byte 30.
Byte 17 was dropped when byte 30 came in, because (4, 6) is ahead of it.

The threshold ``T`` (0 to 15), the maximum ``F`` (1 to 5) and the enable are
the fields of ``ERASURE_CTRL``. A channel samples all three when the payload
unit takes its ``FRAME_OPEN`` token and keeps them to the end of the frame,
so every codeword of a record is decoded under one setting. The job of a
codeword carries the frame's enable, the number of entries (0 to ``F``) and
their byte indices in list order, unused positions zero.

Check syndromes
~~~~~~~~~~~~~~~

An errata decode that used all six syndromes would accept almost any
received word, mostly by correcting it to a wrong codeword, so ``M`` of them
are kept as a check, and the decoder uses at most ``6 - M`` candidates of a
job, the first ones of the list. The erasures always lie inside the
shortened length, so the range check that guards the errors-only decode of a
short codeword does nothing for them. ``M`` therefore depends on the length
``n``.

A uniformly random word of length ``n`` is accepted by the errors-only
decode when it lies within three bytes of a codeword, with probability
``P0(n) = V(n, 3) / 256**6``, where ``V(m, t) = sum over k = 0..t of
C(m, k) * 255**k`` counts the words within distance ``t`` among ``m``
positions. An errata decode with ``f`` erasures and ``M`` check syndromes
corrects ``e = floor((6 - M - f) / 2)`` further errors on the other ``n - f``
positions, so it accepts with probability
``P(n, f, M) = V(n - f, e) / 256**(6 - f)``. ``M(n)`` is the smallest
``M >= 1`` for which ``P(n, f, M) <= P0(n)`` for every ``f`` from 0 to
``6 - M``. Worked out exactly, in rational arithmetic, that gives:

==============  =====  =================  =============================
Length ``n``    M(n)   Erasures used      Worst ``P`` against ``P0``
==============  =====  =================  =============================
7 to 12         3      at most 3          5.96e-8 against 2.07e-6 (n = 7)
13 to 74        2      at most 4          1.53e-5 against 1.69e-5 (n = 13)
75 to 255       1      at most 5          3.91e-3 against 3.98e-3 (n = 75)
==============  =====  =================  =============================

The figures are at the first length of each band, where the margin is
smallest. At ``n = 12`` and ``M = 2``, and at ``n = 74`` and ``M = 1``, the
errata decode would accept more often than the errors-only decode, which is
why the bands change there. The float study (Verification document, section
Erasure decoding study) works the table out again at every length and
confirms the formula by counting acceptances of the decoders themselves.

Errata decode
~~~~~~~~~~~~~

The decoder takes ``f = min(count, 6 - M(n))`` candidates when the job's
enable is set, and runs no errata decode otherwise. Candidate ``j`` at byte
``i_j`` has the locator ``X_j = alpha^(n - 1 - i_j)``, read from a constant
antilog table. The erasure locator is::

    Gamma(x) = (1 + X_0 x)(1 + X_1 x) ... (1 + X_(f-1) x)

built one factor a cycle. The errata locator then comes from the remaining
inversionless Berlekamp-Massey iterations started from it. ``Lambda`` and
``B`` have six coefficients (degrees 0 to 5). Start with ``Lambda = B =
Gamma``, ``gamma = 1`` and ``L = f``. For ``r = f .. 5``:

1. ``delta = sum over j = 0..5 of Lambda_j * S_(r-j)``, with ``S_(r-j) = 0``
   when ``r - j < 0``.
2. ``Lambda_new_j = gamma * Lambda_j + delta * B_(j-1)``, with ``B_(-1) = 0``.
3. If ``delta != 0`` and ``2L <= r + f``: ``B = Lambda`` (the old value),
   ``L = r + 1 + f - L`` and ``gamma = delta``. Otherwise ``B`` moves up one
   degree and ``gamma`` is kept.
4. ``Lambda = Lambda_new``.

With ``f = 0`` this is exactly the errors-only algorithm. As there,
coefficient ``j`` depends only on coefficients ``j`` and below, so dropping
degree 6 keeps coefficients 0 to 5 exact, and a result that needed degree 6
fails on ``L`` anyway. The evaluator is ``Omega_k = sum over j = 0..k of
S_(k-j) * Lambda_j`` for ``k = 0..4``.

The errata decode succeeds when all of these hold:

* ``2L - f <= 6 - M(n)``, which says that the errors part of degree
  ``e = L - f`` satisfies ``2e + f <= 6 - M(n)``,
* the degree of ``Lambda`` equals ``L``,
* the Chien sweep finds exactly ``L`` roots at degree indices 0 to ``n - 1``.

The erasures are roots of ``Lambda`` by construction. The error value at the
root ``x = alpha^-p`` is ``Omega(x) / (Lambda_1 x + Lambda_3 x^3 +
Lambda_5 x^5)``, Forney's formula for ``fcr = 0`` as in the errors-only
decode. A value can be zero, when an erased byte was right.

Selection
~~~~~~~~~

The errors-only decode runs as in release 1.1 and gives its success and up
to three roots. Both locators are evaluated at the same four degree indices
in each cycle of one Chien sweep, and the sweep notes whether some
errors-only root is not an errata root. The result is:

==============  ===========  ==================================  ==================================
Errors-only     Errata       Roots                               Result
==============  ===========  ==================================  ==================================
succeeds        fails        any                                 errors-only correction
succeeds        succeeds     every errors-only root is an        errors-only correction
                             errata root
succeeds        succeeds     some errors-only root is not        failed, ``conflict`` set
fails           succeeds     any                                 errata correction, ``errata`` set
fails           fails        any                                 failed
==============  ===========  ==================================  ==================================

Two successful decodes whose root sets nest describe the same correction,
because their difference would be a codeword of weight six or less. When
they do not nest, one of them is a miscorrection and we cannot tell which,
so the codeword is delivered failed and counted as a conflict. A job whose
syndromes are all zero is good with no corrections, as before. Forney runs
once, on the selected locator.

The result of an errata correction carries every root of the errata locator,
at most ``6 - M(n)``, so at most five corrections, in slots 0 to
``count - 1`` in increasing order of ``p`` like the errors-only result. Five
slots are enough because ``M(n) >= 1``. Values can be zero. ``errata`` is set
only on an errata correction and ``conflict`` only on a failed result.

Records and counters
~~~~~~~~~~~~~~~~~~~~

The drain applies up to five corrections a codeword. A correction on a parity
position changes nothing that is written. The record's corrected-byte count
adds the corrections with a nonzero value, parity positions included, so an
erased byte that was right is not counted. For an errors-only correction
every value is nonzero, so the count is the one of release 1.1. Status bit 4
of a record says that at least one of its codewords was corrected by the
errata decode, and status bit 5 that at least one failed by a conflict. A
conflicted codeword also has its failed-codeword flag and status bit 3.
``CNT_ERRATA_CW`` counts codewords corrected by the errata decode and
``CNT_CONFLICT`` codewords failed by a conflict, both when the drain accounts
the codeword to its record, like ``CNT_FAILED_CW``.

Cost
~~~~

Jobs arrive at a few hundred a second, so rates do not change. The decoder
section gives the new cycle counts, and the latency bounds of the Interface
specification hold with the errata path taken on every job. The Chien sweep
evaluates two locators, the job queue entry grows by the candidates (44
bits), and the result by two corrections and two flags.
