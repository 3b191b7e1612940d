A burst is a run of D8PSK symbols at 10.5 ksymbol/s. The information is in
the phase step from one symbol to the next, so the receiver needs no carrier
phase and the absolute phase of the first symbol is arbitrary. Every burst has
the same four parts:

=================  ========  ==============================================
Part               Symbols   Content
=================  ========  ==============================================
Ramp               4         one repeated constellation point, rising power
Sync word          16        fixed differential phases ``SYNC_WORD``
Header             40 bits   length, type, sequence, CRC-16
Payload            varies    Reed-Solomon codewords, scrambled
=================  ========  ==============================================

The header and payload form one bit stream. It is cut into groups of three
bits, and each group is Gray-mapped to one differential phase, with no gap or
padding between header and payload.

Symbols and differential phases
-------------------------------

Symbol ``k`` of a burst has the absolute phase index ``p[k]`` (0 to 7) and is
sent as ``A[k] * exp(j * pi * p[k] / 4)`` times an arbitrary carrier phase. Its
differential phase is ``d[k] = (p[k] - p[k-1]) mod 8``, a multiple of 45
degrees, counted counterclockwise in the complex baseband ``I + jQ`` in which
the channel sits at its positive centre frequency. The tuner must keep that
sense of rotation, so it mixes with ``exp(-j * 2 * pi * fc * t)``. The receiver
measures ``d[k]`` as the angle of ``s[k] * conj(s[k-1])``. A frequency offset
adds the same angle to every ``d[k]``.

Three bits ``b0 b1 b2``, with ``b0`` first in the bit stream, form the Gray
value ``g = 4*b0 + 2*b1 + b2``. The differential phase is
``GRAY_TO_SECTOR[g]``, and the receiver maps a decided sector back through
``SECTOR_TO_GRAY``. Neighbouring sectors differ in one bit.

============  ==========  ===================
Bits b0b1b2   Gray value  Differential phase
============  ==========  ===================
000           0           0 (0 degrees)
001           1           1 (45 degrees)
011           3           2 (90 degrees)
010           2           3 (135 degrees)
110           6           4 (180 degrees)
111           7           5 (225 degrees)
101           5           6 (270 degrees)
100           4           7 (315 degrees)
============  ==========  ===================

Ramp
----

The four ramp symbols (``k`` = 0 to 3) all have the same absolute phase index
``p[0]``, which the transmitter may choose freely. The differential phases of
symbols 1 to 3 are therefore 0, and symbol 0 has no defined differential
phase. The transmitter raises the amplitude over the ramp and must send the
last ramp symbol at full amplitude, because it is the phase reference of the
first sync symbol. The shape is otherwise free. Our frame generator uses
``A[k] = sin^2(pi * (k + 1) / 8)`` (0.146, 0.5, 0.854, 1) and full amplitude
from symbol 4 on. Nothing follows the last payload symbol as part of the frame.

Sync word
---------

Symbols 4 to 19 carry the sync word as differential phases, ``d[4 + i] =
SYNC_WORD[i]``:

==========  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==
``i``       0   1   2   3   4   5   6   7   8   9   10  11  12  13  14  15
SYNC_WORD   2   6   3   6   5   1   0   7   3   4   0   2   2   2   0   1
==========  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==

The frame sync correlates the 16 most recent differential phases with the
word, using unit phasors ``c(d) = exp(j * pi * d / 4)``:

``C[n] = sum over i = 0..15 of c(d[n - 15 + i]) * conj(c(SYNC_WORD[i]))``

Without noise ``|C[n]|`` is 16 at the symbol that carries ``SYNC_WORD[15]``
(symbol 19), and the header starts with the next symbol. A frequency offset or
a whole number of wrong sectors rotates ``C`` but leaves ``|C|`` unchanged, and
the angle of ``C`` at the peak is 45 degrees times the sector error plus the
offset per symbol.

The word was found by ``scripts/find_sync_word.py``. It runs a seeded local
search (seed 20240611, 4000 restarts) over words whose aperiodic
autocorrelation sidelobes ``|R(m)| = |sum c(w[i + m]) * conj(c(w[i]))|`` are
at most 2 for every shift ``m`` from 1 to 15. It found 1,083 distinct classes
and keeps the one with the lowest peak sidelobe (1.4142) and then the lowest
sidelobe energy (10.804). Adding a constant or a linear ramp ``r * i`` to the
phases keeps every ``|R(m)|``, so among those 64 variants the script takes the
one whose correlation is smallest when the window holds ramp symbols.

=====  =======  =====  =======  =====  =======  =====  =======
Shift  ``|R|``  Shift  ``|R|``  Shift  ``|R|``  Shift  ``|R|``
=====  =======  =====  =======  =====  =======  =====  =======
1      0.7174   5      0.1716   9      0.7174   13     1.0000
2      0.3170   6      0.5858   10     1.4142   14     0.7654
3      0.9262   7      1.0000   11     0.4142   15     1.0000
4      0.8284   8      0.0000   12     1.4142
=====  =======  =====  =======  =====  =======  =====  =======

Off the peak the correlation window also holds ramp, noise or header symbols.
The table below gives, for a window ending ``m`` symbols before or after the
peak, the magnitude of the part that is fixed by the ramp and the sync word,
the number of positions filled with noise or data, and the largest magnitude
seen in 100,000 random fillings. Windows up to three symbols early hold only
ramp and sync symbols and reach 0.317.

======  ======  ======  ======  ======  ======  ======  ======
Window  Fixed   Random  Worst   Window  Fixed   Random  Worst
======  ======  ======  ======  ======  ======  ======  ======
-1      0.317   0       0.317   +1      0.717   1       1.711
-2      0.317   0       0.317   +2      0.317   2       2.296
-3      0.317   0       0.317   +3      0.926   3       3.890
-4      1.883   1       2.881   +4      0.828   4       4.828
-5      1.711   2       3.709   +5      0.172   5       5.172
-6      0.717   3       3.709   +6      0.586   6       6.332
-7      1.414   4       5.414   +7      1.000   7       7.739
-8      2.414   5       7.414   +8      0.000   8       7.548
======  ======  ======  ======  ======  ======  ======  ======

Over a million windows of random data the largest magnitude seen was 13.86
and the 99.99th percentile is 11.39. Data can match the word exactly, so the
threshold alone never rules out a false sync and the header CRC decides.

Header
------

The header is the first 40 bits of the bit stream, in this order:

==========  ===============  =========================================
Bits        Field            Meaning
==========  ===============  =========================================
0 to 11     length[11:0]     payload bytes, 1 to 2,000, MSB first
12 to 15    type[3:0]        frame type, MSB first
16 to 23    sequence[7:0]    sequence number, MSB first
24 to 39    crc[15:0]        CRC-16 of bits 0 to 23, MSB first
==========  ===============  =========================================

The CRC runs over bits 0 to 23 in stream order, which are the three bytes
``length[11:4]``, ``{length[3:0], type}`` and ``sequence``, each MSB first.
It uses the polynomial 0x1021 with the register preset to 0xFFFF, no
reflection and no final XOR (CRC-16/CCITT-FALSE, whose check value for the
ASCII string ``123456789`` is 0x29B1). A header is good when its CRC matches
and its length is in 1 to 2,000.

Header bits 0 to 38 fill the 13 symbols 20 to 32. Symbol 33 carries header
bit 39 (``crc[0]``) as its ``b0`` and the first two payload bits as ``b1`` and
``b2``.

Payload coding
--------------

A payload of ``L`` bytes is cut into ``ceil(L / 249)`` codewords. Every
codeword takes the next 249 payload bytes except the last, which takes the
remaining ``k`` bytes (1 to 249) and is a shortened codeword of ``k + 6``
bytes. A codeword is sent as its data bytes in payload order followed by its 6
parity bytes, and the codewords follow each other with nothing in between. The
coded payload therefore has ``C = L + 6 * ceil(L / 249)`` bytes.

The code is RS(255,249) over GF(2^8) with the field polynomial
``x^8 + x^4 + x^3 + x^2 + 1`` (0x11D) and the generator polynomial
``g(x) = (x - a^0)(x - a^1) ... (x - a^5)`` with ``a`` = 0x02. Read as a
polynomial, the first byte on the air is the coefficient of ``x^(n-1)``, and
the parity is the remainder of ``m(x) * x^6`` divided by ``g(x)``. A shortened
codeword is the full codeword with ``249 - k`` leading zero bytes that are not
sent. This is what reedsolo 1.7.0 produces with ``RSCodec(6)`` and its default
``prim``, ``generator`` and ``fcr``.

Scrambler
---------

The coded bytes are sent MSB first, and every one of their ``8 * C`` bits is
scrambled. Header and pad bits are not. The scrambler is a 15-bit Fibonacci
LFSR for ``x^15 + x^14 + 1`` with state ``s[14:0]``. It is loaded with the seed
before the first coded bit. For every coded bit it forms the feedback
``f = s[14] xor s[13]``, sends ``coded bit xor f`` and then shifts
``s = {s[13:0], f}``. The first scrambling bit is therefore the feedback of the seed itself. The LFSR
runs on across codeword boundaries and has a period of 32,767 bits. Each frame
gets its seed from its own header:

``seed[14:0] = {1, 0, 0, type[3:0], sequence[7:0]}`` (``0x4000 | type << 8 | sequence``)

The leading one keeps the seed from ever being zero. The receiver descrambles
with the same sequence once the header has passed its CRC.

Padding and frame length
------------------------

The bit stream is the 40 header bits followed by the ``8 * C`` scrambled
bits. When its length is not a multiple of 3, one or two zero bits are
appended to fill the last symbol. They are not scrambled and the receiver
ignores them. Since 40 leaves a remainder of 1 and ``8 * C`` one of
``2 * C mod 3``, the pad is ``(-(1 + 2 * C)) mod 3`` bits.

A frame with length field ``L`` has

``S(L) = 4 + 16 + ceil((40 + 8 * C) / 3)`` symbols, ``C = L + 6 * ceil(L / 249)``

and lasts ``S(L) / 10,500`` seconds.

==============  ==========  ========  ==========  ====  =============  ==========
Length ``L``    Codewords   ``C``     Bits        Pad   Symbols S(L)   Duration
==============  ==========  ========  ==========  ====  =============  ==========
1               1 (k = 1)   7         96          0     52             4.95 ms
249             1           255       2,080       2     714            68.0 ms
2,000           9 (k = 8)   2,054     16,472      1     5,511          524.9 ms
==============  ==========  ========  ==========  ====  =============  ==========

Worked example
--------------

A frame with length 1, type 2, sequence 0x35, payload byte 0xA5 and ramp phase
``p[0]`` = 0 is built as follows.

#. The protected header bytes are 0x00 0x12 0x35 and their CRC is 0xCF7B,
   so the 40 header bits are
   ``000000000001 0010 00110101 1100111101111011``.
#. The single shortened codeword is ``a5 86 a5 c2 19 bd e0``.
#. The seed is 0x4235. The first 56 scrambling bits are
   ``10001100 10111101 00101011 10001110 11111001 00100110 00010110``, and the
   scrambled bytes are ``29 3b 8e 4c e0 9b f6``.
#. The 96 bits need no pad and give the 32 differential phases
   ``0 0 0 1 1 0 4 6 4 2 4 5 6 7 6 1 1 4 5 0 5 1 1 7 5 0 1 1 6 5 4 4``.
#. With the ramp and the sync word the 52 absolute phase indices are
   ``0 0 0 0 2 0 3 1 6 7 7 6 1 5 5 7 1 3 3 4 4 4 4 5 6 6 2 0 4 6 2 7 5 4 2 3
   4 0 5 5 2 3 4 3 0 0 1 2 0 5 1 5``.

Constant tables
---------------

The constant tables of the receiver and the sync word come from one script,
``scripts/gen_tables.py``, which writes the SystemVerilog package
``lrx_tables_pkg``, the C++ header of the bit-true model and the Python module
of the floating-point model and frame generator. Running
``python3 scripts/gen_tables.py`` rewrites the three files in place and prints
the filter figures below. The ``framegen`` test regenerates them into the
build folder and fails on any difference.

==================  =======  =====================  ==================================
Table               Entries  Entry                  Content
==================  =======  =====================  ==================================
``TUNER_SINE``      1,024    16 bits unsigned       ``round(32767 * sin(2*pi*(k+0.5)/4096))``
``CF_COEF``         96       18 bits signed         channel filter taps at 168 kS/s
``MF_COEF``         33       16 bits signed         root-raised-cosine taps at 42 kS/s
``SYNC_WORD``       16       3 bits                 sync word, index 0 sent first
``GRAY_TO_SECTOR``  8        3 bits                 Gray value to differential phase
``SECTOR_TO_GRAY``  8        3 bits                 differential phase to Gray value
``HEADER_COLUMN``   40       16 bits                syndrome of header bit ``b`` alone, zero preset
==================  =======  =====================  ==================================

Tuner sine
~~~~~~~~~~

The tuner uses the top 12 bits ``q`` of its phase accumulator, the quadrant
``q[11:10]`` and the index ``i = q[9:0]``. With ``T`` the table and ``~i`` the
bitwise inverse of ``i`` (equal to ``1023 - i``), sine and cosine are

=========  ===========  ===========
Quadrant   sin          cos
=========  ===========  ===========
0          ``T[i]``     ``T[~i]``
1          ``T[~i]``    ``-T[i]``
2          ``-T[i]``    ``-T[~i]``
3          ``-T[~i]``   ``T[i]``
=========  ===========  ===========

These are exactly ``round(32767 * sin(2*pi*(q+0.5)/4096))`` and the same for
the cosine, for every ``q``, because the half-step offset makes the table
symmetric about every quadrant boundary. Every entry is at most 32,767, so the
negated values fit 16 bits signed.

Channel filter
~~~~~~~~~~~~~~

``CF_COEF`` is a symmetric 96-tap lowpass at 168 kS/s that decimates by 4. It
was designed by weighted least squares on a 20 Hz grid with 20 passes of
Lawson reweighting. The passband target is ``1 / |H_cic(f)|`` up to 8.4 kHz,
where ``H_cic`` is the response of the five-stage, R = 150 CIC normalized to 1
at DC. The stopband has weight 1 from 12.5 kHz and weight 1,000 from 16.6 kHz,
the lower edge of the adjacent channel. The taps are scaled so that the largest
is 131,071 and then rounded, and the DC gain of the quantized filter, the sum
of its taps, is exactly 1,060,820.

Matched filter
~~~~~~~~~~~~~~

``MF_COEF`` is the 33-tap root-raised-cosine with alpha 0.6 at 4 samples per
symbol, spanning 8 symbols without a window. It is scaled so that the centre
tap is 32,767 and then rounded, and its DC gain is exactly 112,245. Both
filters are symmetric, so the order of the taps does not matter.

Filter figures
~~~~~~~~~~~~~~

The script prints these figures of the quantized tables:

=================================================================  ===========
Figure                                                             Value
=================================================================  ===========
Passband ripple of CIC and channel filter together, 0 to 8.4 kHz   0.164 dB
Channel filter attenuation from 12.5 kHz                           40.4 dB
Channel filter attenuation from 16.6 kHz                           70.2 dB
The same with the CIC included                                     70.9 dB
Worst intersymbol interference of ``MF_COEF`` with itself          -45.8 dB
=================================================================  ===========

Ripple is peak to peak and attenuation is relative to the DC gain. The
adjacent channel occupies 16.6 to 33.4 kHz from the centre, and after
decimation to 42 kS/s only content from 33.6 kHz up can fold into the 8.4 kHz
passband. The adjacent channel and everything that folds onto the wanted
signal are therefore attenuated by at least 70 dB.
