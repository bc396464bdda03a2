Field encodings
===============

Cells leave the block as field elements. A batch-start picks the field and
the encoding, and every trace cell and every multiplicity count of the batch
is written in them. Inside the block a trace cell is a 16-bit integer (see
Trace layout) and a count is a plain integer, and gw_fenc encodes both on
the way out.

===========  =======================  ==========  ==============  ===========================
field        p                        cell bytes  cells per beat  encodings
===========  =======================  ==========  ==============  ===========================
BabyBear     2^31 - 2^27 + 1          4           8               canonical, Montgomery
             (0x7800_0001)
KoalaBear    2^31 - 2^24 + 1          4           8               canonical, Montgomery
             (0x7F00_0001)
Goldilocks   2^64 - 2^32 + 1          8           4               canonical
===========  =======================  ==========  ==============  ===========================

A canonical element is the integer in ``[0, p)``. The Montgomery form of
``x`` uses ``R = 2^32`` and is the canonical representative of
``x * R mod p``. Goldilocks with Montgomery encoding is a malformed
batch-start.

Byte order
----------

Every element is stored little-endian in its 4 or 8 bytes. A 256-bit beat
carries 8 cells of a 32-bit field (cell ``i`` in bytes ``4i`` to ``4i + 3``)
or 4 Goldilocks cells (cell ``i`` in bytes ``8i`` to ``8i + 7``). In
row-major layout a group of 8 cells is one beat, or two for Goldilocks with
lanes 0 to 3 first. Where each cell lands in memory is given in Trace layout
(Memory image).

For example, the BabyBear canonical group with cells
``(1, 7, 15, 1000, 0x8000, 0x1234, 0, 0xFFFF)`` is the beat with bytes, from
byte 0::

  01 00 00 00 07 00 00 00 0f 00 00 00 e8 03 00 00
  00 80 00 00 34 12 00 00 00 00 00 00 ff ff 00 00

and the Goldilocks cell ``0x1234`` is the 8 bytes ``34 12 00 00 00 00 00 00``.

Trace cells
-----------

Every trace cell ``x`` is below 2^16, so its canonical form is ``x``
zero-extended to the cell width, in all three fields.

Its Montgomery form has a short closed form, so the eight encoding lanes of
gw_fenc need no multiplier. For BabyBear, write ``2x = 15q + s`` with
``0 <= s < 15``. Then::

  x * R mod p = s * 2^27 - s - 16q      when s > 0
  x * R mod p = (p - 16q) mod p         when s = 0

For KoalaBear, write ``2x = 127q + s`` with ``0 <= s < 127``. Then::

  x * R mod p = s * 2^24 - s - 128q     when s > 0
  x * R mod p = (p - 128q) mod p        when s = 0

No divider is needed, and gw_fenc never forms ``q`` at all. Because 16 is 1
mod 15 and 128 is 1 mod 127, ``s`` comes from an end-around-carry sum of the
4-bit or 7-bit chunks of ``x``. The part ``16q + s`` equals
``(32x - s) / 15`` (``128q + s = (256x - s) / 127`` for KoalaBear), an exact
division, so its low bits are a product with the inverse of 15 (or 127)
modulo 2^18, which is a sum of a few shifted copies of ``x`` and ``s``.

Why this works, for BabyBear: ``p = 15 * 2^27 + 1``, so ``15 * 2^27`` is
``-1`` mod ``p`` and ``2^31 = 16 * 2^27`` is ``2^27 - 1`` mod ``p``. Then::

  x * 2^32 = 2x * 2^31 = (15q + s) * 16 * 2^27
           = 16q * (15 * 2^27) + s * 2^31
           = -16q + s * (2^27 - 1)            (mod p)

For ``x < 2^16`` we have ``q <= 8,738``, so with ``s >= 1`` the value lies
between ``2^27 - 1 - 16 * 8,738 > 0`` and ``14 * 2^27 - 14 < p`` and is
already canonical. With ``s = 0`` the value is ``-16q``, which is ``p - 16q``,
or 0 when ``q`` is 0. KoalaBear is the same with ``p = 127 * 2^24 + 1``,
``2^31 = 2^24 - 1`` mod ``p`` and ``q <= 1,032``, so that ``128q < 2^24 - 1``
and ``126 * 2^24 - 126 < p``.

The gw_fenc unit test checks both closed forms against ``x * 2^32 mod p``,
computed with 64-bit arithmetic, for every ``x`` below 2^16.

Examples:

===========  ========  ========  ======  ==========================  ===============
field        x         q         s       x * R mod p                 bytes
===========  ========  ========  ======  ==========================  ===============
BabyBear     1         0         2       0x0FFF_FFFE                 fe ff ff 0f
BabyBear     15        2         0       p - 32 = 0x77FF_FFE1        e1 ff ff 77
BabyBear     1000      133       5       0x27FF_F7AB                 ab f7 ff 27
BabyBear     0xFFFF    8738      0       p - 139,808 = 0x77FD_DDE1   e1 dd fd 77
KoalaBear    1         0         2       0x01FF_FFFE                 fe ff ff 01
KoalaBear    1000      15        95      0x5EFF_F821                 21 f8 ff 5e
KoalaBear    0xFFFF    1032      6       0x05FD_FBFA                 fa fb fd 05
===========  ========  ========  ======  ==========================  ===============

Take BabyBear ``x = 1000``: ``2x = 2000 = 15 * 133 + 5``, so the result is
``5 * 2^27 - 5 - 16 * 133 = 671,088,640 - 2,133 = 671,086,507``, which is
``0x27FFF7AB``.

Multiplicity counts
-------------------

A count is at most ``72 * 2^22`` in a SHA-256 batch and ``336 * 2^22 =
1,409,286,144`` in a Keccak batch (see Trace layout, Lookup counts and
Keccak lookup counts), so it fits in 31 bits and is below both 31-bit
moduli.

============  ===========  ===========================================
field         encoding     cell written for count ``c``
============  ===========  ===========================================
BabyBear      canonical    ``c``
KoalaBear     canonical    ``c``
BabyBear      Montgomery   ``REDC(c * (R^2 mod p))``, equal to
                           ``c * R mod p``
KoalaBear     Montgomery   ``REDC(c * (R^2 mod p))``, equal to
                           ``c * R mod p``
Goldilocks    canonical    ``c`` zero-extended to 64 bits
============  ===========  ===========================================

Counts are too wide for the closed form, so gw_fenc has one pipelined
Montgomery multiply-reduce that takes one count a cycle. With
``p' = -p^-1 mod 2^32``::

  REDC(T) = t - p if t >= p, else t,
            where m = (T mod 2^32) * p' mod 2^32 and t = (T + m * p) / 2^32

For both 31-bit fields ``p'`` equals ``p - 2``, which is ``2^31 - 2^k - 1``.
Both moduli are also 1 mod 2^24, so gw_fenc runs the reduction as two steps
of 24 and 8 bits. The ``m`` of a step of ``j`` bits is ``-T mod 2^j``, with no
multiply, the two steps together use the same ``m`` as above, and ``t`` is
the same. Every stage has one carry-propagate add.

=========  ===============  ===============  ===============
field      R mod p          R^2 mod p        p'
=========  ===============  ===============  ===============
BabyBear   0x0FFF_FFFE      0x45DD_DDE3      0x77FF_FFFF
KoalaBear  0x01FF_FFFE      0x17F7_EFE4      0x7EFF_FFFF
=========  ===============  ===============  ===============

In a Montgomery batch gw_mult runs its 824 counts through the multiply-reduce
once at the end of the batch and writes each result back in place, so the
flush then streams encoded counts at 8 a cycle. The pass takes about 830
cycles. Canonical batches skip it.

As an example, the BabyBear count ``c = 12,176`` gives
``T = 12,176 * 0x45DDDDE3 = 0xCFB_0889_7CB0``, ``m = 0x7776_8350`` and
``t = 0x37FF_9A89``, which is below ``p`` and equals ``12,176 * 2^32 mod p``.
The table cell is the bytes ``89 9a ff 37``.

The multiplicity table is 824 cells in index order from the multiplicity
base, 3,296 bytes (103 beats) in BabyBear and KoalaBear and 6,592 bytes
(206 beats) in Goldilocks.
