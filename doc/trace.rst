Trace layout
============

A batch's trace is a table of ``height`` rows by 392 columns. In a SHA-256
batch every block of 64 message bytes fills 65 consecutive rows: 64 round rows
and one finalization row. Blocks fill the table from row 0 with no gaps, in
descriptor order, and the rows from ``65 * blocks`` up to ``height - 1`` are
padding rows. A Keccak-256 or SHA3-256 batch fills 170 rows per block instead
(see Keccak rows) and a RIPEMD-160 batch 41 (see RIPEMD-160 rows), and
everything else on this page applies to them unless those sections say
otherwise. A logUp pass writes helper rows of its own width in place of
these rows (see logUp helper rows). This page
fixes every column, every constraint a valid trace satisfies and every lookup
a row makes. It is written so that a reference model and a constraint checker
can be built from it alone.

Cells and groups
----------------

A row is ``G = 49`` groups of 8 cells, 392 cells in all. Cell ``c`` of a row is
lane ``c mod 8`` of group ``c / 8``. Every cell holds an integer below 2^16,
and cells are encoded into field elements only on the way out (see
Field encodings).

A 32-bit word is held in two forms. Its halves are two cells, low half
first, and its limbs are eight 4-bit cells in one group, lane ``j`` holding
bits ``4j + 3`` to ``4j``. For a word ``X`` with limbs ``x0 .. x7``::

  X.lo = x0 + 16 x1 + 256 x2 + 4096 x3
  X.hi = x4 + 16 x5 + 256 x6 + 4096 x7

A group is either a limb group (one 8-lane operation over one 32-bit source)
or a packed group (halves, carries and control cells). Only limb groups of
the operations below and the carry group make lookups, at most one per lane.

Notation
--------

Round ``t`` (0 to 63) of a block starts from the working state ``a .. h`` and
uses the schedule word ``W[t]`` and the round constant ``K[t]``. We write
``Σ0``, ``Σ1``, ``Ch``, ``Maj``, ``σ0`` and ``σ1`` for the usual SHA-256
functions, and::

  new_e = d + h + Σ1(e) + Ch(e, f, g) + K[t] + W[t]            (mod 2^32)
  new_a = h + Σ1(e) + Ch(e, f, g) + K[t] + W[t] + Σ0(a) + Maj(a, b, c)
  W[t]  = σ1(W[t-2]) + W[t-7] + σ0(W[t-15]) + W[t-16]          (t >= 16)

In a round row, ``w2``, ``w7``, ``w15`` and ``w16`` stand for ``W[t-2]``,
``W[t-7]``, ``W[t-15]`` and ``W[t-16]`` when ``t >= 16``. In rounds 0 to 15
these four words are zero, and so is everything computed from them.

Rotate splits
-------------

A rotation or shift by ``r = 4q + s`` (``s`` from 1 to 3) moves whole limbs by
``q`` and then splits each limb ``x`` at bit ``s``::

  lo = x mod 2^s        hi = x >> s        x = lo + 2^s hi

The split is held as two limb groups, ``lo`` and ``hi``, and every lane of the
``lo`` group looks up the rotate-split table with the key ``(s, x)``. For a
source word with limbs ``x_j`` and split ``(lo_j, hi_j)``, lane ``j`` of the
rotated word is::

  ROTR(X, r)_j = hi_{(j+q) mod 8} + 2^(4-s) lo_{(j+q+1) mod 8}
  SHR(X, r)_j  = hi_{j+q} + 2^(4-s) lo_{j+q+1}

where in ``SHR`` a limb index above 7 reads as zero. Rotated words are not
stored. They appear only as keys of the XOR lookups that combine them.

The splits used are:

========  ===========  ===================================
source    function     shifts (q, s)
========  ===========  ===================================
a         Σ0           ROTR 2 (0, 2), ROTR 13 (3, 1), ROTR 22 (5, 2)
e         Σ1           ROTR 6 (1, 2), ROTR 11 (2, 3), ROTR 25 (6, 1)
w15       σ0           ROTR 7 (1, 3), ROTR 18 (4, 2), SHR 3 (0, 3)
w2        σ1           ROTR 17 (4, 1), ROTR 19 (4, 3), SHR 10 (2, 2)
========  ===========  ===================================

A source with two shifts of the same ``s`` uses one split for both, so ``a``
has splits for s = 2 and 1, ``e`` for 2, 3 and 1, ``w15`` for 3 and 2, and
``w2`` for 1, 3 and 2.

Lookup tables
-------------

All lookups index one space of 824 entries. The multiplicity table is written
in this order, one cell per entry.

============  =====  ==============================  ============================
table         base   index of key                    a lookup is valid when
============  =====  ==============================  ============================
XOR           0      ``16 p + q``                    ``p, q < 16`` and ``z = p ^ q``
AND           256    ``256 + 16 p + q``              ``p, q < 16`` and ``z = p & q``
AND-NOT       512    ``512 + 16 p + q``              ``p, q < 16`` and ``z = ~p & q & 15``
rotate split  768    ``768 + 16 (s - 1) + x``        ``x < 16``, ``lo = x mod 2^s``, ``hi = x >> s``
carry range   816    ``816 + c``                     ``c < 8``
============  =====  ==============================  ============================

For a bitwise table the looked-up value ``z`` is the cell of the lane making
the lookup, and ``p`` and ``q`` are the operand limbs named in the group
table. For the rotate-split table the lane's own cell is ``lo`` and ``hi`` is
the same lane of the paired ``hi`` group. For the carry table the lane's own
cell is ``c``.

Round row
---------

Groups without lookups (N) and with lookups (L) alternate, so the lookups of a
row are spread evenly over the 49 cycles that emit it. Group ``p`` is N\
``p/2`` for even ``p`` and L\ ``(p-1)/2`` for odd ``p``.

=====  =====  ========================================  ================================
group  name   cells (lane 0 first)                      lookups per lane
=====  =====  ========================================  ================================
0      N0     a.lo a.hi b.lo b.hi c.lo c.hi d.lo d.hi   none
1      L0     a split s=2, lo                           split (2, a_j)
2      N1     a limbs                                   none
3      L1     e split s=2, lo                           split (2, e_j)
4      N2     e.lo e.hi f.lo f.hi g.lo g.hi h.lo h.hi   none
5      L2     ``e & f`` limbs                           AND (e_j, f_j)
6      N3     e limbs                                   none
7      L3     w15 split s=3, lo                         split (3, w15_j)
8      N4     w15 limbs                                 none
9      L4     ``a ^ b`` limbs                           XOR (a_j, b_j)
10     N5     b limbs                                   none
11     L5     w2 split s=1, lo                          split (1, w2_j)
12     N6     W.lo W.hi K.lo K.hi new_a.lo new_a.hi     none
              new_e.lo new_e.hi
13     L6     a split s=1, lo                           split (1, a_j)
14     N7     f limbs                                   none
15     L7     ``~e & g`` limbs                          AND-NOT (e_j, g_j)
16     N8     w2 limbs                                  none
17     L8     e split s=3, lo                           split (3, e_j)
18     N9     c limbs                                   none
19     L9     ``a & b`` limbs                           AND (a_j, b_j)
20     N10    w2.lo w2.hi w7.lo w7.hi w15.lo w15.hi     none
              w16.lo w16.hi
21     L10    w15 split s=2, lo                         split (2, w15_j)
22     N11    g limbs                                   none
23     L11    w2 split s=3, lo                          split (3, w2_j)
24     N12    Σ0.lo Σ0.hi Σ1.lo Σ1.hi Ch.lo Ch.hi       none
              Maj.lo Maj.hi
25     L12    carries: ce.lo ce.hi ca.lo ca.hi          carry range on lanes 0 to 5,
              cw.lo cw.hi 0 0                           none on lanes 6 and 7
26     N13    a split s=2, hi                           none
27     L13    e split s=1, lo                           split (1, e_j)
28     N14    a split s=1, hi                           none
29     L14    ``c & (a ^ b)`` limbs                     AND (c_j, L4_j)
30     N15    e split s=2, hi                           none
31     L15    w2 split s=2, lo                          split (2, w2_j)
32     N16    e split s=3, hi                           none
33     L16    Σ0 partial, ``R2 ^ R13``                  XOR (ROTR(a,2)_j, ROTR(a,13)_j)
34     N17    e split s=1, hi                           none
35     L17    Σ1 partial, ``R6 ^ R11``                  XOR (ROTR(e,6)_j, ROTR(e,11)_j)
36     N18    w15 split s=3, hi                         none
37     L18    σ0 partial, ``R7 ^ R18``                  XOR (ROTR(w15,7)_j, ROTR(w15,18)_j)
38     N19    w15 split s=2, hi                         none
39     L19    σ1 partial, ``R17 ^ R19``                 XOR (ROTR(w2,17)_j, ROTR(w2,19)_j)
40     N20    w2 split s=1, hi                          none
41     L20    Σ0 limbs                                  XOR (L16_j, ROTR(a,22)_j)
42     N21    w2 split s=3, hi                          none
43     L21    Σ1 limbs                                  XOR (L17_j, ROTR(e,25)_j)
44     N22    w2 split s=2, hi                          none
45     L22    σ0 limbs                                  XOR (L18_j, SHR(w15,3)_j)
46     N23    σ0.lo σ0.hi σ1.lo σ1.hi 0 0 0 0           none
47     L23    σ1 limbs                                  XOR (L19_j, SHR(w2,10)_j)
48     N24    control (below)                           none
=====  =====  ========================================  ================================

The carries ``ce``, ``ca`` and ``cw`` belong to ``new_e``, ``new_a`` and ``W``
(see Constraints). ``K`` is ``K[t]``, and ``W`` is ``W[t]``.

Control group
~~~~~~~~~~~~~

=====  ========  ==========================================================
lane   name      value
=====  ========  ==========================================================
0      real      1 on every real row
1      round     ``t`` in a round row, 64 in a finalization row
2      final     1 in the finalization row
3      sched     1 in round rows with ``t >= 16``
4      first     1 in every row of the first block of a message or continuation entry
5      last      1 in every row of the last block of an entry
6      cont      1 in every row of a block of a continuation entry
7      slot      the entry's result slot ``m`` (its position among the
                 batch's message and continuation entries, from 0)
=====  ========  ==========================================================

A batch holds at most ``2^22 / 65`` blocks, so the slot fits a cell.

Finalization row
----------------

The finalization row of a block adds the working state after round 63 to the
chaining state the block started from. It uses the group positions below.
Every other group is zero and makes no lookups.

=====  ======================================================  ======================
group  cells (lane 0 first)                                    lookups per lane
=====  ======================================================  ======================
0      H_in[0..3] halves (H_in[0].lo, H_in[0].hi, ...)         none
4      H_in[4..7] halves                                       none
12     H_out[0..3] halves                                      none
20     H_out[4..7] halves                                      none
25     carries of H_out[0..3] (c0.lo, c0.hi, ..., c3.hi)       carry range, every lane
27     carries of H_out[4..7] (c4.lo, c4.hi, ..., c7.hi)       carry range, every lane
48     control (real 1, round 64, final 1, sched 0, first,     none
       last, cont, slot of the block)
=====  ======================================================  ======================

Padding rows
------------

Every cell of a padding row is zero, including ``real``, and a padding row
makes no lookups.

Constraints
-----------

A trace is valid when every cell is below 2^16, every lookup is valid, and
the constraints below hold. Arithmetic is on integers. In the additions,
``X.lo`` and ``X.hi`` are the two half cells of a word, and every carry is one
carry cell.

Within a round row:

1. Halves agree with limbs for ``a``, ``b``, ``c``, ``e``, ``f``, ``g``,
   ``w15`` and ``w2``.
2. Every split ``hi`` lane satisfies ``x = lo + 2^s hi`` with its ``lo`` lane
   and source limb (this follows from the valid split lookup).
3. ``Σ0``, ``Σ1``, ``σ0`` and ``σ1`` halves agree with the limbs of L20, L21,
   L22 and L23. ``Ch`` halves agree with the limb sums ``L2_j + L7_j`` and
   ``Maj`` halves with ``L9_j + L14_j`` (the two terms of each have no common
   bit, so the sum is the OR and the XOR).
4. ``K.lo`` and ``K.hi`` are the halves of ``K[round]``.
5. For ``new_e`` with terms ``d, h, Σ1, Ch, K, W``, and for ``new_a`` with
   terms ``h, Σ1, Ch, K, W, Σ0, Maj``::

     sum of terms.lo          = new.lo + 2^16 carry.lo
     sum of terms.hi + carry.lo = new.hi + 2^16 carry.hi

6. When ``sched`` is 1, the same two equations hold for ``W`` with terms
   ``σ1, w7, σ0, w16`` and carries ``cw.lo`` and ``cw.hi``. When ``sched`` is
   0, the halves and limbs of ``w2``, ``w7``, ``w15`` and ``w16`` are zero,
   and so are ``cw.lo`` and ``cw.hi``.
7. ``real`` is 1, ``final`` is 0, ``round`` is below 64, ``sched`` is 1 exactly
   when ``round >= 16``, ``first``, ``last`` and ``cont`` are 0 or 1, and the
   reserved lanes (N23 lanes 4 to 7, L12 lanes 6 and 7) are zero.

Within a finalization row, for ``i`` from 0 to 7, ``H_out[i] = H_in[i] +
S[i]`` by the two equations of rule 5, with carries ``ci.lo`` and ``ci.hi``,
where ``S`` is defined below. ``real`` and ``final`` are 1, ``round`` is 64,
``sched`` is 0.

Between the rows of one block (row ``r`` of round ``t`` or the finalization
row, and the block's first row ``r0``):

1. The first row has ``round`` 0, and ``round`` rises by one each row.
2. For ``t >= 1``: ``a = new_a``, ``b = a``, ``c = b``, ``d = c``, ``e =
   new_e``, ``f = e``, ``g = f`` and ``h = g`` of row ``r - 1`` (as halves).
3. For ``t >= 16``: ``w2``, ``w7``, ``w15`` and ``w16`` equal ``W`` of rows
   ``r - 2``, ``r - 7``, ``r - 15`` and ``r - 16``.
4. ``first``, ``last``, ``cont`` and ``slot`` are the same in all 65 rows.
5. In the finalization row, ``H_in[0..7]`` equals ``a .. h`` of row ``r0``, and
   ``S = (new_a, a, b, c, new_e, e, f, g)`` of row ``r - 1``.

Between blocks (block ``k`` starting at row ``r0``):

1. When ``first`` is 1 and ``cont`` is 0, ``a .. h`` of row ``r0`` is the
   SHA-256 initial value.
2. When ``first`` is 0, ``a .. h`` of row ``r0`` equals ``H_out`` of row
   ``r0 - 1``, and that block has the same ``slot`` and ``cont`` and has
   ``last`` 0.
3. When ``first`` is 1 and ``cont`` is 1, ``a .. h`` of row ``r0`` is the
   chaining state read from the continuation's chaining-state address. The
   trace does not constrain it. The checker compares it with the model.
4. Slots start at 0 and rise by one at every block with ``first`` 1. The block
   before a ``first`` block, if any, has ``last`` 1, and the last real block
   of the batch has ``last`` 1.
5. Rows ``65 * blocks`` to ``height - 1`` are padding rows.

Results:

* Result slot ``m`` holds ``H_out`` of the finalization row of the last block
  whose ``slot`` is ``m``, as 32 bytes in SHA-256 output order (``H_out[0]``
  first, each word big-endian).
* ``W[t]`` for ``t < 16`` of a block is the ``t``-th big-endian word of the
  block's 64 bytes (after padding, for a message entry). The trace does not
  constrain it against memory. The checker compares it with the model.

Lookup counts
-------------

Entry ``i`` of the multiplicity table is the number of lookups with index
``i`` made by all real rows of the batch. A round row makes 190 lookups (23
limb groups of 8 and 6 carries) and a finalization row 16, so a block makes
12,176. Padding rows make none. Note that rounds 0 to 15 still make their
schedule lookups, with zero keys.

The most hits one entry can take in one row is 72: XOR (0, 0) in a round row
whose ``a``, ``b``, ``e`` and schedule inputs are all zero takes every lane of
L4 and L16 to L23. Every other table takes fewer (AND 24, AND-NOT 8, rotate
split 32 for one ``s``, carry range 16). A count is therefore at most
``72 * 2^22 = 301,989,888``, below both 31-bit moduli, and we keep the
specification's bound of 480 hits per row with room to spare. A count always
fits 31 bits, so the canonical encoding of a count is its own value.

Memory image
------------

With ``cb`` bytes per cell (4 for BabyBear and KoalaBear, 8 for Goldilocks),
cell ``c`` of row ``r`` is written at::

  row-major:     trace_base + (392 r + c) cb
  column-major:  trace_base + c column_stride + r cb

The trace region is every byte of those cells for rows 0 to ``height - 1``.
In row-major layout it is the contiguous range of ``392 cb height`` bytes.
Entry ``i`` of the multiplicity table is written at ``mult_base + i cb``, 824
cells in all. Result slot ``m`` is the 32 bytes at ``result_base + 32 m``.
Every byte of these regions is written exactly once per batch that completes
without error, and no other byte is written.

Keccak rows
-----------

A batch whose batch-start names Keccak-256 or SHA3-256 (see Interface,
Batch-start) hashes with Keccak-f[1600] and fills its trace with Keccak rows
instead. The row is the same 49 groups of 8 cells, so the memory image,
the encodings, the padding rows and the multiplicity table work as for
SHA-256, and the lookups use the XOR, AND-NOT and rotate-split tables of the
same 824-entry space. Keccak rows make no AND or carry-range lookups.

We follow FIPS 202 for the state and the step mappings. The state is 25
lanes of 64 bits, lane ``(x, y)`` for ``x, y`` from 0 to 4 with lane index
``i = x + 5 y``. Every lane is held as two 32-bit words, ``.lo`` (bits 31:0)
and ``.hi`` (bits 63:32), and each word as a limb group exactly like a
SHA-256 word. Limb ``j`` of a lane, for ``j`` from 0 to 15, is limb ``j`` of
``.lo`` for ``j < 8`` and limb ``j - 8`` of ``.hi`` otherwise.

Blocks and rows
~~~~~~~~~~~~~~~

The rate is 136 bytes. A message of ``L`` bytes is padded to
``floor(L / 136) + 1`` blocks: after the message comes the domain byte
(0x01 for Keccak-256, 0x06 for SHA3-256), then zeros, and bit 7 of the last
byte of the last block is set. When ``L mod 136`` is 135 the domain byte is
the last byte, which then reads 0x81 or 0x86. Message word ``M_i`` of a
block, for lane ``i`` from 0 to 16, is bytes ``8 i`` to ``8 i + 7`` of the
padded block read as a little-endian 64-bit number.

Every block makes 170 rows: two absorb rows and seven rows for each of the
24 rounds. Row ``j`` of a block (0 to 169) is absorb row ``j`` for ``j < 2``,
and otherwise step ``u = (j - 2) mod 7`` of round ``t = (j - 2) / 7``.
Blocks fill rows from row 0 with no gaps, as SHA-256 blocks do, so a batch
has ``170 * blocks`` real rows.

Every Keccak row has the same shape. Group 48 is the control group, groups
6, 13, 20, 27, 34 and 41 are zero and make no lookups, and the other 42
groups hold the row's operations in order: operation ``k`` of the row (0 to
41) is group ``k + floor(k / 6)``. Absorb row ``j`` holds operations ``42 j``
to ``42 j + 41`` of the absorb list, and step ``u`` of round ``t`` holds
operations ``42 u`` to ``42 u + 41`` of round ``t``'s list. The lists below
are exactly 84 and 294 operations long.

Operations
~~~~~~~~~~

Each operation makes one limb group from one or two 32-bit operands ``P``
and ``Q``. Lane ``j`` of the group, with operand limbs ``p_j`` and ``q_j``,
holds:

==============  ====================  =====================================
operation       cell of lane ``j``    lookup of lane ``j``
==============  ====================  =====================================
LIMBS(Q)        ``q_j``               none
XOR(P, Q)       ``p_j ^ q_j``         XOR ``(p_j, q_j)``
ANDN(P, Q)      ``~p_j & q_j & 15``   AND-NOT ``(p_j, q_j)``
SPLIT_LO(Q, s)  ``q_j mod 2^s``       rotate split ``(s, q_j)``
SPLIT_HI(Q, s)  ``q_j >> s``          none
==============  ====================  =====================================

A SPLIT_HI group is paired with the SPLIT_LO group of the same operand and
``s``, which is the pair the rotate-split lookup checks. Operands are the
words that earlier operations of the same entry produced, named below, so
every operand limb is a cell of the trace. The one exception is a rotated
lane, which is not stored. Like the SHA-256 rotations it is formed from split
cells: for a rotation of a lane to the left by ``r``, write
``(64 - r) mod 64 = 4 q + s``. When ``s`` is 0, limb ``j`` of the rotated
lane is limb ``(j + q) mod 16`` of the source. Otherwise, with the source's
split cells ``lo`` and ``hi``, it is::

  ROL(X, r)_j = hi_{(j+q) mod 16} + 2^(4-s) lo_{(j+q+1) mod 16}

The round constant of round ``t`` is the one constant operand. Its limbs
are not stored, and the checker takes them from ``round``.

Absorb list
~~~~~~~~~~~

``S`` is the state the block starts from: zero in the first block of an
entry, and otherwise the state after round 23 of the previous block. For
each lane ``i`` from 0 to 24 in order, the list holds:

* for ``i < 17``: LIMBS(M_i.lo), LIMBS(M_i.hi), XOR(S_i.lo, M_i.lo),
  XOR(S_i.hi, M_i.hi);
* for ``i >= 17``: LIMBS(S_i.lo), LIMBS(S_i.hi).

That is 84 operations. The XOR groups of the rate lanes and the LIMBS groups
of the capacity lanes are the state ``A`` that round 0 starts from.

Round list
~~~~~~~~~~

Round ``t`` starts from state ``A``: the absorb groups above for ``t = 0``,
and the output of round ``t - 1`` otherwise. Its list has five parts, in
this order. Indices of ``x`` are taken mod 5, and every operation on a lane
comes as a ``.lo`` operation followed by its ``.hi`` operation unless the
list says otherwise.

1. Theta parities, 40 operations. For ``x`` from 0 to 4 and ``k`` from 1 to
   4: ``P[x][k] = XOR(P[x][k-1], A[x][k])``, with ``P[x][0] = A[x][0]``. The
   column parity is ``C[x] = P[x][4]``.
2. Theta D, 30 operations. For ``x`` from 0 to 4, with ``c = C[x+1]``:
   SPLIT_LO(c.lo, 3), SPLIT_LO(c.hi, 3), SPLIT_HI(c.lo, 3), SPLIT_HI(c.hi, 3),
   then ``D[x] = XOR(C[x-1], ROL(c, 1))``. The splits are those of a
   rotation by 1, so ``s = 3`` and ``q = 15``.
3. Theta XOR, 50 operations. For ``x`` from 0 to 4 and then ``y`` from 0 to
   4: ``E[x][y] = XOR(A[x][y], D[x])``.
4. Rho, pi and chi, 172 operations, one plane at a time. For the output
   plane ``Y`` from 0 to 4, first the splits: for ``X`` from 0 to 4, take
   the source lane ``(x, y) = (3 (Y - 3 X) mod 5, X)`` and its rotation
   offset ``r[x][y]`` (FIPS 202, rho). When ``(64 - r) mod 4`` is not zero,
   the plane gets SPLIT_LO(E[x][y].lo, s), SPLIT_LO(E[x][y].hi, s),
   SPLIT_HI(E[x][y].lo, s) and SPLIT_HI(E[x][y].hi, s) with ``s = (64 - r)
   mod 4``. Then ``B[X] = ROL(E[x][y], r)`` for the five ``X``, and for
   ``X`` from 0 to 4 in order: ``T = ANDN(B[X+1], B[X+2])`` (lo, then hi) and
   ``O[X][Y] = XOR(B[X], T)`` (lo, then hi).
5. Iota, 2 operations: ``XOR(O[0][0], RC[t])``.

The round's output is ``O[x][y]`` for every lane except ``(0, 0)``, which is
the iota group. The splits per output plane are:

======  =====================================  ==========
plane   source lanes with a split (x, y, s)    operations
======  =====================================  ==========
0       (2, 2, 1), (3, 3, 3), (4, 4, 2)        32
1       (0, 2, 1), (1, 3, 3), (2, 4, 3)        32
2       (1, 0, 3), (2, 1, 2), (3, 2, 3),       36
        (0, 4, 2)
3       (4, 0, 1), (1, 2, 2), (2, 3, 1)        32
4       (2, 0, 2), (3, 1, 1), (4, 2, 1),       40
        (0, 3, 3), (1, 4, 2)
======  =====================================  ==========

Control group
~~~~~~~~~~~~~

=====  ========  ===========================================================
lane   name      value
=====  ========  ===========================================================
0      real      1 on every real row
1      row       ``j``, the row's index in its block, 0 to 169
2      round     ``t`` in a round row, 0 in an absorb row
3      absorb    1 in the two absorb rows
4      first     1 in every row of the first block of an entry
5      last      1 in every row of the last block of an entry
6      step      ``u`` in a round row, ``j`` in an absorb row
7      slot      the entry's result slot ``m``
=====  ========  ===========================================================

First, last and slot sit in the same lanes as in SHA-256 rows. A Keccak batch
holds at most ``2^22 / 170`` blocks, so the slot fits a cell.

Keccak constraints
~~~~~~~~~~~~~~~~~~

A Keccak trace is valid when every cell is below 2^16, every lookup is valid,
and:

1. Every zero group is zero, and every operation group holds the cells of its
   operation over the operands the lists name. A SPLIT_HI lane and its
   SPLIT_LO lane give back the source limb, ``q_j = lo + 2^s hi``.
2. The control group has ``real`` 1, ``row`` rising by one from 0 in the
   block's first row, ``absorb``, ``round`` and ``step`` as defined by
   ``row``, ``first`` and ``last`` 0 or 1, and ``first``, ``last`` and
   ``slot`` the same in all 170 rows of a block.
3. In the first block of an entry, every ``S_i`` limb is zero. In a later
   block, ``S`` is the output of round 23 of the previous block, which has
   the same ``slot`` and ``last`` 0.
4. Slots start at 0 and rise by one at every block with ``first`` 1. The
   block before a ``first`` block, if any, has ``last`` 1, and so does the
   last real block of the batch.
5. ``M_i`` is not constrained against memory. The checker compares it with
   the model.

Result slot ``m`` holds lanes 0 to 3 of the output of round 23 of the last
block whose ``slot`` is ``m``, as 32 bytes in memory order: lane 0 first,
each lane little-endian (FIPS 202 output order). For the empty message the
Keccak-256 slot starts ``c5 d2 46 01``.

Keccak lookup counts
~~~~~~~~~~~~~~~~~~~~

An absorb pair makes 272 lookups (34 XOR groups) and a round 1,984 (248
lookup groups: 40 parity, 10 D split, 10 D XOR, 50 theta XOR, 36 rho split,
100 chi and 2 iota groups), so a block makes 47,888. No row makes more than
42 lookup groups, so one entry takes at most 336 hits in a row, and a count
over 2^22 rows stays below ``336 * 2^22 = 1,409,286,144``, under both 31-bit
moduli.

RIPEMD-160 rows
---------------

A batch whose batch-start names RIPEMD-160 (see Interface, Batch-start)
fills its trace with RIPEMD-160 rows. The row is the same 49 groups of 8
cells, so the memory image, the encodings, the padding rows and the
multiplicity table work as for SHA-256. Words are held as halves and limbs
exactly as in SHA-256 rows, rotations go through the rotate-split table,
and additions carry their carries in carry cells.

We follow the published description of RIPEMD-160 (Dobbertin, Bosselaers
and Preneel, "RIPEMD-160: A Strengthened Version of RIPEMD") for the
functions ``f1`` to ``f5``, the message orders ``r`` and ``r'``, the
rotation amounts ``s`` and ``s'``, the constants ``K`` and ``K'`` and the
initial value. We write ``ROL(X, n)`` for a rotation to the left by ``n``.

Blocks and steps
~~~~~~~~~~~~~~~~

A message of ``L`` bytes is padded as for SHA-256 (0x80, zeros, and the bit
length in the last 8 bytes), except that the bit length and every message
word are little-endian. It makes ``floor((L + 72) / 64)`` blocks. Message
word ``X[i]`` of a block, for ``i`` from 0 to 15, is bytes ``4 i`` to
``4 i + 3`` of the padded block read as a little-endian number. A
continuation's blocks are not padded.

A block starts from the chaining state ``h0`` to ``h4`` and runs two lines
of 80 steps, left and right, each on its own words ``A`` to ``E``. Both
lines start step 0 with ``(A, B, C, D, E) = (h0, h1, h2, h3, h4)``. Step
``j`` of a line, in round ``i = floor(j / 16)``, computes::

  S_j = A_j + F_j + X[r_j] + K_i                    (mod 2^32)
  T_j = ROL(S_j, s_j) + E_j                         (mod 2^32)
  (A, B, C, D, E)_{j+1} = (E_j, T_j, B_j, ROL(C_j, 10), D_j)

with ``F_j = f(B_j, C_j, D_j)``. The left line uses ``f_{i+1}``, ``r``,
``s`` and ``K``, and the right line ``f_{5-i}``, ``r'``, ``s'`` and
``K'``. After step 79, with ``A_L`` to ``E_L`` and ``A_R`` to ``E_R`` the
words of the two lines, the feed-forward gives the next chaining state::

  h0' = h1 + C_L + D_R        h1' = h2 + D_L + E_R        h2' = h3 + E_L + A_R
  h3' = h4 + A_L + B_R        h4' = h0 + B_L + C_R

Every block makes 41 rows: 40 step rows and one feed-forward row. Step row
``k`` (0 to 39) holds steps ``2k`` and ``2k + 1`` of both lines, and row 40
is the feed-forward row. Blocks fill rows from row 0 with no gaps, so a batch
has ``41 * blocks`` real rows.

Words of a line
~~~~~~~~~~~~~~~

Every word a step reads is a word that an earlier step of the same line
made, or a word of the block's chaining state. For ``j >= 0`` let ``R_j =
ROL(C_j, 10)``, formed from the split of ``C_j`` in step ``j`` (below).
With ``T_{-1} = h1``, ``T_{-2} = h2``, ``R_{-1} = h3``, ``R_{-2} = h4`` and
``R_{-3} = h0``, every step has::

  A_j = R_{j-3}    B_j = T_{j-1}    C_j = T_{j-2}    D_j = R_{j-1}    E_j = R_{j-2}

and after step 79 the words of a line are ``A = R_77``, ``B = T_79``, ``C =
T_78``, ``D = R_79`` and ``E = R_78``. So only ``T_j`` is stored as limbs, and
the other words are formed from split cells, like the rotated words of
SHA-256 rows. The chaining state sits in the block groups of row 0 (below).

Rotations
~~~~~~~~~

A rotation to the left by ``n`` is a rotation to the right by ``32 - n``.
Write ``32 - n = 4q + σ``. When ``σ`` is 0 the rotated word's limb ``m`` is
limb ``(m + q) mod 8`` of the source. Otherwise the source is split at
``σ`` into a ``lo`` and a ``hi`` group, as in Rotate splits, and limb ``m``
of the rotated word is ``hi_{(m+q) mod 8} + 2^(4-σ) lo_{(m+q+1) mod 8}``.

=====  ===  ===  =====  ===  ===  =====  ===  ===
``n``  q    σ    ``n``  q    σ    ``n``  q    σ
=====  ===  ===  =====  ===  ===  =====  ===  ===
5      6    3    9      5    3    13     4    3
6      6    2    10     5    2    14     4    2
7      6    1    11     5    1    15     4    1
8      6    0    12     5    0
=====  ===  ===  =====  ===  ===  =====  ===  ===

``R_j`` uses ``n = 10``, so every step splits ``C_j`` at 2.

Step row
~~~~~~~~

A step row holds four step-lines, each of 10 groups, in the order left
``2k``, right ``2k``, left ``2k + 1``, right ``2k + 1``. Step-line ``i``
(0 to 3) starts at group ``b = 10 i``. Groups 40 to 47 are the block groups
and group 48 is the control group. Within a step-line, groups without
lookups (N) and with lookups (L) alternate.

======  ====  ============================================  ==============================
group   kind  cells (lane 0 first)                          lookups per lane
======  ====  ============================================  ==============================
b       N     S.lo S.hi T.lo T.hi F.lo F.hi X.lo X.hi       none
b + 1   L     first function group ``F1``                   as the function table gives
b + 2   N     S limbs                                       none
b + 3   L     second function group ``F2``                  as the function table gives
b + 4   N     T limbs                                       none
b + 5   L     S split at ``σ``, lo; when ``σ`` is 0, the    split ``(σ, S_m)``; when ``σ``
              limbs of S                                    is 0, XOR ``(S_m, 0)``
b + 6   N     S split at ``σ``, hi; zero when ``σ`` is 0    none
b + 7   L     C split at 2, lo                              split ``(2, C_m)``
b + 8   N     C split at 2, hi                              none
b + 9   L     carries: cs.lo cs.hi ct.lo ct.hi 0 0 0 0      carry range on lanes 0 to 3
======  ====  ============================================  ==============================

``S``, ``T``, ``F`` and ``C`` are ``S_j``, ``T_j``, ``F_j`` and ``C_j`` of
the step-line's own step, and ``σ`` belongs to its rotation amount ``s_j``
(or ``s'_j``). The carries ``cs`` and ``ct`` belong to ``S`` and ``T``.
``X.lo`` and ``X.hi`` are the halves of ``X[r_j]`` in the step-line that is
the first of the block, in row order, to read word ``r_j``, and zero in
every other step-line. These are left steps 0 to 4, 6, 8, 10 and 12 and
right steps 0, 1, 2, 4, 6, 8 and 10, and each word appears once per block.

The function groups keep every operand limb in a lookup, so each of ``B``,
``C`` and ``D`` is keyed whatever the function. The bitwise tables are
those of Lookup tables, with ``p`` and ``q`` the two operands in the order
given. ``15 - F1`` is the complement of the ``F1`` lane, which is linear and
makes no lookup of its own.

==========  =====================  ==========================  =================
function    ``F1``                 ``F2``                      limbs of ``F``
==========  =====================  ==========================  =================
``f1``      XOR ``(B, C)``         XOR ``(F1, D)``             ``F2``
``f2``      AND ``(B, C)``         AND-NOT ``(B, D)``          ``F1 + F2``
``f3``      AND-NOT ``(B, C)``     XOR ``(15 - F1, D)``        ``F2``
``f4``      AND ``(B, D)``         AND-NOT ``(D, C)``          ``F1 + F2``
``f5``      AND-NOT ``(C, D)``     XOR ``(15 - F1, B)``        ``F2``
==========  =====================  ==========================  =================

For ``f2`` and ``f4`` the two groups have no bit in common, so their sum is
the OR.

Block groups
~~~~~~~~~~~~

In row 0 of a block the block groups hold the chaining state the block
starts from. In every other step row they are zero.

=====  ================================================  ==========
group  cells (lane 0 first)                              lookups
=====  ================================================  ==========
40     h0.lo h0.hi h4.lo h4.hi 0 0 0 0                   none
41     h1 limbs                                          none
42     h2 limbs                                          none
43     h3 limbs                                          none
44-47  zero                                              none
=====  ================================================  ==========

The limbs of ``h1``, ``h2`` and ``h3`` are keyed by the function and split
lookups of steps 0 and 1.

Feed-forward row
~~~~~~~~~~~~~~~~

=====  ==========================================================  =====================
group  cells (lane 0 first)                                        lookups per lane
=====  ==========================================================  =====================
0      h0'.lo h0'.hi h1'.lo h1'.hi h2'.lo h2'.hi h3'.lo h3'.hi     none
1      carries c0.lo c0.hi c1.lo c1.hi c2.lo c2.hi c3.lo c3.hi     carry range, every lane
2      h4'.lo h4'.hi 0 0 0 0 0 0                                   none
3      carries c4.lo c4.hi 0 0 0 0 0 0                             carry range on lanes 0, 1
5      left ``T_79`` limbs                                         XOR ``(T_79,m, 0)``
7      right ``T_79`` limbs                                        XOR ``(T_79,m, 0)``
48     control                                                     none
=====  ==========================================================  =====================

Every other group is zero. The carries ``ci`` belong to ``hi'``. The two
``T_79`` groups range-check the one ``T`` of each line that no later step
keys, with ``p`` the limb of ``T_79`` in row 39.

Control group of RIPEMD-160 rows
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

=====  ========  ===========================================================
lane   name      value
=====  ========  ===========================================================
0      real      1 on every real row
1      row       ``k`` in step row ``k``, 40 in the feed-forward row
2      final     1 in the feed-forward row
3      (zero)    0
4      first     1 in every row of the first block of an entry
5      last      1 in every row of the last block of an entry
6      cont      1 in every row of a block of a continuation entry
7      slot      the entry's result slot ``m``
=====  ========  ===========================================================

The lanes sit where SHA-256 rows have them, with ``row`` in the place of
``round``. A batch holds at most 65,533 entries, so the slot fits a cell.

RIPEMD-160 constraints
~~~~~~~~~~~~~~~~~~~~~~

A RIPEMD-160 trace is valid when every cell is below 2^16, every lookup is
valid, and the constraints below hold. Halves of a word given as limbs
``x_0`` to ``x_7`` are ``x_0 + 16 x_1 + 256 x_2 + 4096 x_3`` and ``x_4 + 16 x_5
+ 256 x_6 + 4096 x_7``.

Within each step-line of step row ``k``, for step ``j`` of line λ:

1. ``S`` and ``T`` halves agree with their limbs, and ``F`` halves agree
   with the limbs of ``F`` from the function table.
2. Every split ``hi`` lane satisfies ``x = lo + 2^σ hi`` with its ``lo`` lane
   and source limb (this follows from the valid split lookup). When ``σ``
   is 0, the lo group equals the limbs of S and the hi group is zero.
3. With ``A_j`` and ``E_j`` as halves, ``K`` the constant of the step and
   ``X`` the halves of ``X[r_j]`` where they appear::

     A.lo + F.lo + X.lo + K.lo          = S.lo + 2^16 cs.lo
     A.hi + F.hi + X.hi + K.hi + cs.lo  = S.hi + 2^16 cs.hi
     P.lo + E.lo                        = T.lo + 2^16 ct.lo
     P.hi + E.hi + ct.lo                = T.hi + 2^16 ct.hi

   where ``P = ROL(S_j, s_j)`` is formed from the S limbs and split cells.
4. ``X.lo`` and ``X.hi`` are zero in a step-line that does not introduce its
   word, and carry lanes 4 to 7 are zero.

The cells a step reads from earlier step-lines are at fixed places. Step
``j`` of a line is in row ``floor(j / 2)`` at ``b = 10 (2 (j mod 2) + λ)``,
with λ 0 for the left line and 1 for the right. ``T_{j-1}`` is the group
``b + 4`` of step ``j - 1``, one row back when ``j`` is even and in the same
row otherwise. ``R_{j-1}``, ``R_{j-2}`` and ``R_{j-3}`` are formed from the
groups ``b + 7`` and ``b + 8`` of steps ``j - 1``, ``j - 2`` and ``j - 3``,
at most two rows back. ``X[r_j]`` is read from the step-line that
introduces it, in rows 0 to 6 of the block, and the words of steps 0 to 2
that come from the chaining state from the block groups of row 0, at most
one row back.
The table gives the step-line that introduces each word, so a step reads
``X[r_j]`` from the row and step-line listed for ``r_j``.

======  =====  =========  ==============
word    row    step-line  step
======  =====  =========  ==============
0       0      0          left 0
1       0      2          left 1
2       1      0          left 2
3       1      2          left 3
4       2      0          left 4
5       0      1          right 0
6       3      0          left 6
7       1      1          right 2
8       4      0          left 8
9       2      1          right 4
10      5      0          left 10
11      3      1          right 6
12      6      0          left 12
13      4      1          right 8
14      0      3          right 1
15      5      1          right 10
======  =====  =========  ==============

Within the feed-forward row, for ``i`` from 0 to 4, ``hi'`` is the sum of
the three terms of its formula by the two equations of rule 3 (three terms,
no constant), with carries ``ci.lo`` and ``ci.hi``. The chaining words come
from the block groups of row 0 and the words of the lines from rows 38 and
39. The ``T_79`` groups equal the ``T_79`` limbs of row 39.

The control group has ``real`` 1, ``row`` rising by one from 0 in the
block's first row to 40, ``final`` 1 exactly in row 40, lane 3 zero,
``first``, ``last`` and ``cont`` 0 or 1, and ``first``, ``last``, ``cont``
and ``slot`` the same in all 41 rows of a block. Block groups of rows 1 to
39, groups 44 to 47 of row 0 and lanes 4 to 7 of its group 40 are zero.

Between blocks (block starting at row ``r0``):

1. When ``first`` is 1 and ``cont`` is 0, ``h0`` to ``h4`` of row ``r0`` are
   the RIPEMD-160 initial value.
2. When ``first`` is 0, ``h0`` to ``h4`` of row ``r0`` equal ``h0'`` to
   ``h4'`` of row ``r0 - 1``, and that block has the same ``slot`` and
   ``cont`` and has ``last`` 0.
3. When ``first`` is 1 and ``cont`` is 1, ``h0`` to ``h4`` of row ``r0`` are
   the chaining state read from the continuation's chaining-state address.
   The trace does not constrain it. The checker compares it with the model.
4. Slots start at 0 and rise by one at every block with ``first`` 1. The
   block before a ``first`` block, if any, has ``last`` 1, and so does the
   last real block of the batch.
5. Rows ``41 * blocks`` to ``height - 1`` are padding rows.
6. ``X[i]`` is not constrained against memory. The checker compares it with
   the model.

Result slot ``m`` holds ``h0'`` to ``h4'`` of the feed-forward row of the
last block whose ``slot`` is ``m``, as 20 bytes with ``h0'`` first and each
word little-endian, followed by 12 zero bytes. For the empty message the
slot starts ``9c 11 85 a5``.

RIPEMD-160 lookup counts
~~~~~~~~~~~~~~~~~~~~~~~~

A step-line makes 36 lookups (four limb groups of 8 and 4 carries), so a
step row makes 144, the feed-forward row 26 (10 carries and two limb groups
of 8) and a block 5,786. One entry takes at most 96 hits in a row: XOR
``(0, 0)`` from both function groups and the zero check of S in each of the
four step-lines. A count over 2^22 rows therefore stays below ``96 * 2^22 =
402,653,184``.

logUp helper rows
-----------------

A build with ``LOGUP`` can run a batch a second time as a logUp pass (see
Interface, logUp batches). The pass hashes the messages again and rebuilds
every row exactly as the trace pass did, but it writes helper rows in place
of the trace and the table side in place of the multiplicity table. Together
they are the helper columns of a logUp lookup argument over the batch's
trace, for a challenge ``α`` that the host supplies after it has committed
the trace. A logUp pass is always BabyBear and row-major.

Extension field
~~~~~~~~~~~~~~~

Helper values are elements of ``F = F_p[x] / (x^4 - 11)`` with ``p =
2,013,265,921`` (``0x7800_0001``), the BabyBear modulus. Since ``p`` is 1 mod
4 and 11 is not a square mod ``p``, ``x^4 - 11`` is irreducible. The element
``a0 + a1 x + a2 x^2 + a3 x^3`` is held as an extension cell, four base cells
with ``a0`` first. Products reduce with ``x^4 = 11``::

  (a b)_k = sum of a_i b_j over i + j = k  +  11 * sum of a_i b_j over i + j = k + 4

for ``k`` from 0 to 3, mod ``p``. Every base cell is written in the batch's
encoding, canonical or Montgomery (see Field encodings). Both encodings are
linear, so the cell of a sum is the sum of the cells in either.

The challenge ``α = α0 + α1 x + α2 x^2 + α3 x^3`` comes from the batch's
challenge descriptor. Its coefficients of ``x``, ``x^2`` and ``x^3`` are not
all zero, so ``α`` is not in the base field and ``α - v`` has an inverse for
every base-field ``v``.

Keys
~~~~

Every lookup has a key ``v``, a base-field integer that packs the entry's
index with the cells the lane looks up, so that two lookups of one index
with different cells get different keys. Entry ``i`` of the 824 has exactly
one valid key ``v_i``:

============  ==================  ================================================
table         entries             ``v_i``
============  ==================  ================================================
bitwise       ``i < 768``         ``i + 1024 z``, where ``z`` is the table's result
                                  for ``p = (i mod 256) / 16`` and ``q = i mod 16``
rotate split  ``768 <= i < 816``  ``i + 1024 (x mod 2^s) + 16384 (x >> s)``, where
                                  ``s = (i - 768) / 16 + 1`` and
                                  ``x = (i - 768) mod 16``
carry range   ``816 <= i < 824``  ``816 + 1024 (i - 816)``
============  ==================  ================================================

The 824 keys are distinct and below 2^17 (the largest is 116,495). A lane
that makes a lookup has the key::

  bitwise:       index + 1024 own
  rotate split:  index + 1024 own + 16384 hi
  carry range:   816 + 1024 own

where ``index`` is the index expression of Lookup tables (``16 p + q`` plus
the table's base, or ``768 + 16 (s - 1) + x``), ``own`` is the lane's own
cell and ``hi`` is the same lane of the paired ``hi`` group. For a valid
lookup this is ``v_i`` of its entry. For example, an XOR lane with ``p =
5``, ``q = 3`` and ``z = 6`` has the key ``83 + 6,144 = 6,227``, and a
split ``(2, 13)`` with ``lo = 1`` and ``hi = 3`` has ``797 + 1,024 + 49,152
= 50,973``.

The index expression is linear in the operand limbs, and a rotated limb is
a linear form in split cells, so every key is a linear form in cells of the
trace plus a constant. The sections below give these forms for each hash.

The packing is one-to-one only for operand limbs below 16. An XOR lane with
``p = 16``, ``q = 0`` and ``z = 0`` has the key 256, which is the key of AND
``(0, 0)``. The trace's own rules reject such a lane, because every lookup
must be valid. The constraint checker therefore goes on checking every
lookup of the trace directly, and the helper rows add the logUp identity to
that check rather than replace it.

Each lane also has a selector ``s``, 1 when the lane makes a lookup in its
row and 0 when it does not. Every selector is zero when ``real`` is zero, so
a padding row has ``s = 0`` in every lane.

Helper row
~~~~~~~~~~

Each group position that makes lookups in any row of the hash owns a helper
slot of 16 cells, in position order, so a slot takes its keys from the same
cells in every row. Slot ``k`` is cells ``16 k`` to ``16 k + 15``. Pair
``j`` of the slot (lanes ``2 j`` and ``2 j + 1`` of the group) is the
extension cell at cells ``16 k + 4 j`` to ``16 k + 4 j + 3``::

  h = s0 / (α - v0) + s1 / (α - v1)

with ``v0`` and ``s0`` of lane ``2 j`` and ``v1`` and ``s1`` of lane
``2 j + 1``. A slot whose group makes no lookup in the row is zero. The
``n`` slots are followed by the Z group of 8 cells, which holds ``Z``, one
extension cell, and then four zero cells. A helper row is therefore ``W_h =
16 n + 8`` cells.

==================  ========================================  ====  =====  =====  ======  ==========
hash                slot positions                            n     W_h    beats  bytes   Z cells
==================  ========================================  ====  =====  =====  ======  ==========
SHA-256             odd groups 1 to 47, group ``2 k + 1`` in  24    392    49     1,568   384 to 387
                    slot ``k``
RIPEMD-160          odd groups 1 to 39, group ``2 k + 1`` in  20    328    41     1,312   320 to 323
                    slot ``k``
Keccak-256,         every group but 6, 13, 20, 27, 34, 41     42    680    85     2,720   672 to 675
SHA3-256            and 48, operation ``k`` (group
                    ``k + floor(k / 6)``) in slot ``k``
==================  ========================================  ====  =====  =====  ======  ==========

``Z`` of row ``r`` is the sum of every pair cell ``h`` of rows 0 to ``r``.
Each row therefore steps it by its own pairs::

  Z_r = Z_(r-1) + (sum of the 4 n pair cells of row r),    Z_(-1) = 0

A padding row has every selector zero, so its slots are zero and its ``Z``
equals the batch's total, ``Z`` of the last real row (0 in a batch with no
entries).

Since ``α - v`` is never zero, the definition of ``h`` is the same as the
pair equation::

  h (α - v0) (α - v1) = s0 (α - v1) + s1 (α - v0)

which is the form the constraint checker evaluates, with ``v`` and ``s``
taken from the trace of the same batch.

SHA-256 keys
~~~~~~~~~~~~

Every SHA-256 key is one linear form in the row's own cells, the same in
round rows and in the finalization row. We write ``gN[j]`` for lane ``j`` of
group ``N`` of the row, with lane numbers taken mod 8 except where noted.
The key of lane ``j`` of each slot is:

=====  ====  =======================================================  =====================
group  slot  key of lane ``j``                                        selector
=====  ====  =======================================================  =====================
1      0     ``784 + g2[j] + 1024 g1[j] + 16384 g26[j]``              real - final
3      1     ``784 + g6[j] + 1024 g3[j] + 16384 g30[j]``              real - final
5      2     ``256 + 16 g6[j] + g14[j] + 1024 g5[j]``                 real - final
7      3     ``800 + g8[j] + 1024 g7[j] + 16384 g36[j]``              real - final
9      4     ``16 g2[j] + g10[j] + 1024 g9[j]``                       real - final
11     5     ``768 + g16[j] + 1024 g11[j] + 16384 g40[j]``            real - final
13     6     ``768 + g2[j] + 1024 g13[j] + 16384 g28[j]``             real - final
15     7     ``512 + 16 g6[j] + g22[j] + 1024 g15[j]``                real - final
17     8     ``800 + g6[j] + 1024 g17[j] + 16384 g32[j]``             real - final
19     9     ``256 + 16 g2[j] + g10[j] + 1024 g19[j]``                real - final
21     10    ``784 + g8[j] + 1024 g21[j] + 16384 g38[j]``             real - final
23     11    ``800 + g16[j] + 1024 g23[j] + 16384 g42[j]``            real - final
25     12    ``816 + 1024 g25[j]``                                    real on lanes 0 to 5,
                                                                      final on 6 and 7
27     13    ``768 + 48 final + g6[j] + 1024 g27[j] + 16384 g34[j]``  real
29     14    ``256 + 16 g18[j] + g9[j] + 1024 g29[j]``                real - final
31     15    ``784 + g16[j] + 1024 g31[j] + 16384 g44[j]``            real - final
33     16    ``16 A2[j] + A13[j] + 1024 g33[j]``                      real - final
35     17    ``16 E6[j] + E11[j] + 1024 g35[j]``                      real - final
37     18    ``16 V7[j] + V18[j] + 1024 g37[j]``                      real - final
39     19    ``16 U17[j] + U19[j] + 1024 g39[j]``                     real - final
41     20    ``16 g33[j] + A22[j] + 1024 g41[j]``                     real - final
43     21    ``16 g35[j] + E25[j] + 1024 g43[j]``                     real - final
45     22    ``16 g37[j] + V3[j] + 1024 g45[j]``                      real - final
47     23    ``16 g39[j] + U10[j] + 1024 g47[j]``                     real - final
=====  ====  =======================================================  =====================

``final`` is lane 2 of group 48. The rotated limbs are the linear forms of
Rotate splits in the split cells:

==========  ===================  ==============================================
form        rotation             lane ``j``
==========  ===================  ==============================================
``A2``      ``ROTR(a, 2)``       ``g26[j] + 4 g1[j+1]``
``A13``     ``ROTR(a, 13)``      ``g28[j+3] + 8 g13[j+4]``
``A22``     ``ROTR(a, 22)``      ``g26[j+5] + 4 g1[j+6]``
``E6``      ``ROTR(e, 6)``       ``g30[j+1] + 4 g3[j+2]``
``E11``     ``ROTR(e, 11)``      ``g32[j+2] + 2 g17[j+3]``
``E25``     ``ROTR(e, 25)``      ``g34[j+6] + 8 g27[j+7]``
``V7``      ``ROTR(w15, 7)``     ``g36[j+1] + 2 g7[j+2]``
``V18``     ``ROTR(w15, 18)``    ``g38[j+4] + 4 g21[j+5]``
``V3``      ``SHR(w15, 3)``      ``g36[j] + 2 g7[j+1]``, with ``g7[8] = 0``
``U17``     ``ROTR(w2, 17)``     ``g40[j+4] + 8 g11[j+5]``
``U19``     ``ROTR(w2, 19)``     ``g42[j+4] + 2 g23[j+5]``
``U10``     ``SHR(w2, 10)``      ``g44[j+2] + 4 g31[j+3]``, lane numbers above 7
                                 reading 0
==========  ===================  ==============================================

Group 27 is the one position that serves two tables. In a round row it is
the split of ``e`` at 1, and ``final`` is 0. In the finalization row groups
6 and 34 are zero and ``final`` is 1, so the same form gives ``816 + 1024
c``, the carry key. Group 25 makes carry lookups in both kinds of row, on
lanes 0 to 5 in round rows and on every lane in the finalization row, which
its selectors follow. In the finalization row every other slot has selector
``real - final = 0`` and is zero.

RIPEMD-160 keys
~~~~~~~~~~~~~~~

In a step row the groups ``b + 1``, ``b + 3``, ``b + 5``, ``b + 7`` and
``b + 9`` of each step-line make lookups, and in the feed-forward row groups
1, 3, 5 and 7. The slot positions are the odd groups 1 to 39.

A step reads ``B``, ``C`` and ``D`` from earlier step-lines, some of them in
the row before (see RIPEMD-160 constraints). We write ``gN[m]`` for lane ``m``
of group ``N`` of the row and ``gN'[m]`` for the same cell of the row before,
where the row before row 0 is row ``height - 1``. Lane numbers are taken mod
8. The block groups 41 to 43 are zero outside row 0 of a block, and the
groups a step reads from the row before are zero in a feed-forward row and
in a padding row, which are the only rows that can come before row 0 of a
block. So one form serves every step row:

=========  ==  ====================  ====================  ====================================
step-line  b   ``B_m``               ``C_m``               ``D_m``
=========  ==  ====================  ====================  ====================================
0          0   ``g24'[m] + g41[m]``  ``g4'[m] + g42[m]``   ``g28'[m+5] + 4 g27'[m+6] + g43[m]``
1          10  ``g34'[m] + g41[m]``  ``g14'[m] + g42[m]``  ``g38'[m+5] + 4 g37'[m+6] + g43[m]``
2          20  ``g4[m]``             ``g24'[m] + g41[m]``  ``g8[m+5] + 4 g7[m+6]``
3          30  ``g14[m]``            ``g34'[m] + g41[m]``  ``g18[m+5] + 4 g17[m+6]``
=========  ==  ====================  ====================  ====================================

In row 0 this gives ``B = h1``, ``C = h2`` and ``D = h3`` for step 0 of
both lines, and ``C = h1`` for step 1, as the word relations of Words of a
line require.

The keys of a step row, for step-line ``b`` and lane ``m``, are below. The
function is that of the step-line's line in the row's round ``i =
floor(row / 8)``, ``f_(i+1)`` on the left line and ``f_(5-i)`` on the right.

=========  ===========================================================================
group      key of lane ``m``
=========  ===========================================================================
``b + 1``  ``1024 g(b+1)[m]`` plus, by function: ``f1`` ``16 B + C``, ``f2``
           ``256 + 16 B + C``, ``f3`` ``512 + 16 B + C``, ``f4`` ``256 + 16 B + D``,
           ``f5`` ``512 + 16 C + D``
``b + 3``  ``1024 g(b+3)[m]`` plus, with ``F1 = g(b+1)[m]``: ``f1`` ``16 F1 + D``, ``f2``
           ``512 + 16 B + D``, ``f3`` ``240 - 16 F1 + D``, ``f4`` ``512 + 16 D + C``,
           ``f5`` ``240 - 16 F1 + B``
``b + 5``  ``768 + 16 (σ - 1) + g(b+2)[m] + 1024 g(b+5)[m] + 16384 g(b+6)[m]`` for a split
           at ``σ`` of 1 to 3, and ``16 g(b+2)[m] + 1024 g(b+5)[m]`` when ``σ`` is 0
``b + 7``  ``784 + C_m + 1024 g(b+7)[m] + 16384 g(b+8)[m]``
``b + 9``  ``816 + 1024 g(b+9)[m]``, lanes 0 to 3
=========  ===========================================================================

In the feed-forward row the keys are ``816 + 1024 g1[m]`` (group 1), ``816 +
1024 g3[m]`` (group 3, lanes 0 and 1), ``16 g24'[m] + 1024 g5[m]`` (group 5)
and ``16 g34'[m] + 1024 g7[m]`` (group 7), where ``g24'`` and ``g34'`` are the
``T_79`` limbs of the left and right line in row 39.

The selectors are linear in ``real`` and ``final``:

==================================================  ====================================
groups                                              selector
==================================================  ====================================
1, 5, 7                                             real
3                                                   real on lanes 0 and 1, real - final
                                                    on lanes 2 to 7
11, 13, 15, 17, 21, 23, 25, 27, 31, 33, 35, 37      real - final
9, 19, 29, 39                                       real - final on lanes 0 to 3, 0 on
                                                    lanes 4 to 7
==================================================  ====================================

Seven slots have one key form for every row: groups 9, 19, 29 and 39
(carries) and 17, 27 and 37 (the split of ``C``, whose selector is zero in
the feed-forward row). Group 7 is the split of ``C`` in step rows and an XOR
with zero in the feed-forward row, with different operand cells, so its pair
equation is taken as ``(1 - final) E_step + final E_ff``, where ``E`` is the
pair equation with each row kind's keys. The other twelve slots (groups 1,
3, 5, 11, 13, 15, 21, 23, 25, 31, 33 and 35) change table or operands with
the round's function or with the step's split ``σ``, so their keys depend on
where the row sits in its block. No low-degree form of the control cells
tells the places apart (as a polynomial in ``row`` the selector of one place
has degree 40), so for these slots we take 41 fixed selector columns
``e_k``, where ``e_k`` is 1 in the rows whose index is ``k`` mod 41 (the
place ``k`` of every block, since blocks fill rows from 0), and the pair
equation is the sum of ``e_k`` times the pair equation with place ``k``'s
keys.

Keccak keys
~~~~~~~~~~~

A Keccak lane's key is the key of the operation its group holds:

==============  ====================================================
operation       key of lane ``j``
==============  ====================================================
XOR(P, Q)       ``16 p_j + q_j + 1024 own``
ANDN(P, Q)      ``512 + 16 p_j + q_j + 1024 own``
SPLIT_LO(Q, s)  ``768 + 16 (s - 1) + q_j + 1024 own + 16384 hi_j``
==============  ====================================================

``p_j`` and ``q_j`` are the operand limbs that Keccak rows (Operations) names,
cells of this row, of earlier rows of the block or of the block before, a rotated lane's
limb as its form in split cells, the round constant's limb as a constant of
the row, and a limb of ``S`` in the first block of an entry as 0. ``hi_j``
is lane ``j`` of the paired SPLIT_HI group, which comes two operations later
and can be in the next row. LIMBS and SPLIT_HI groups make no lookup. Every
lookup group makes a lookup on all 8 lanes, so the selector of a lane is
``real`` where the row's operation looks up and 0 elsewhere.

Every one of the 42 operation positions makes lookups in some row, and each
holds other operations or operands in other rows. The groups without a
lookup in each kind of row are:

============  ======  ===================================================================
row           lookup  groups without a lookup (besides 6, 13, 20, 27, 34, 41 and 48)
              groups
============  ======  ===================================================================
absorb 0      20      0, 1, 4, 5, 9, 10, 14, 15, 18, 19, 23, 24, 28, 29, 32, 33, 37, 38,
                      42, 43, 46, 47
absorb 1      14      2, 3, 7, 8, 11, 12, 16, 17, 21, 22, 25, 26, 30 to 33, 35 to 40,
                      42 to 47
step 0        42      none
step 1        32      0, 1, 7, 8, 14, 15, 21, 22, 28, 29
step 2        40      44, 45
step 3        32      0, 1, 4, 5, 32, 33, 37, 38, 42, 43
step 4        34      21, 22, 25, 26, 30, 31, 35, 36
step 5        36      14, 15, 18, 19, 23, 24
step 6        32      2, 3, 7, 8, 11, 12, 16, 17, 21, 22
============  ======  ===================================================================

So every Keccak slot takes its keys from where the row sits in its block,
as the RIPEMD-160 slots of the function groups do: 170 fixed selector
columns ``e_k``, 1 in the rows whose index is ``k`` mod 170, each times the
pair equation with place ``k``'s keys, which also fixes the round constant
of the iota groups. The XOR groups of the absorb rows need ``first`` as
well, because their operand ``S`` is a cell of the block before in a later
block of an entry and zero in its first block. Their pair equation is taken
as ``first E_first + (1 - first) E_later``.

Degree
~~~~~~

We count the degree of a helper constraint in the trace cells, the helper
cells and the fixed selector columns, each of degree 1. With linear keys
and selectors the pair equation has degree 3, a selector that multiplies a
whole pair equation adds 1, and the Z step and table-side rules are linear.

==========  ======  ==============================================================
hash        degree  because
==========  ======  ==============================================================
SHA-256     3       Every key and selector is one linear form for every row.
RIPEMD-160  4       Seven slots have degree 3. Group 7 goes through ``final`` and
                    twelve slots through the place selectors, which gives 4.
Keccak      5       Every slot goes through the place selectors (4), and the absorb
                    XOR groups also through ``first`` (5).
==========  ======  ==============================================================

Table side
~~~~~~~~~~

The table side replaces the multiplicity table. Entry ``i`` is one 32-byte
beat, cells 0 to 3 holding ``t_i`` and cells 4 to 7 holding ``S_i``::

  t_i = m_i / (α - v_i)        S_i = t_0 + t_1 + ... + t_i

where ``m_i`` is the count of entry ``i`` over the batch, the value the
trace pass writes into its multiplicity table (see Lookup counts). The 824
beats are 26,368 bytes. The logUp identity is that the two totals agree::

  S_823 = Z of row height - 1

The checker confirms ``t_i (α - v_i) = m_i``, ``S_i = S_(i-1) + t_i`` with
``S_(-1) = 0``, and the identity, with ``m_i`` from its own recount of the
trace.

Memory image of a logUp pass
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Cells are 4 bytes and the layout is row-major. Helper cell ``c`` of row
``r`` is written at::

  trace_base + 4 (W_h r + c)

and cell ``c`` (0 to 7) of table-side entry ``i`` at ``mult_base + 32 i +
4 c``. The trace region of a logUp pass is the ``4 W_h height`` bytes from
the trace base, the same size as the trace pass's region for SHA-256,
smaller for RIPEMD-160 and larger for Keccak. The multiplicity region is the
26,368 bytes of the table side. Result slots are as in Memory image and hold
the same 32 bytes as in the trace pass. Every byte of these regions is
written exactly once by a logUp pass that completes without error.

Example
~~~~~~~

Take a SHA-256 round row whose carries of ``new_e`` are ``ce.lo = 3`` and
``ce.hi = 1``, so lanes 0 and 1 of group 25 look up carry entries 819 and
817 with keys ``816 + 3,072 = 3,888`` and ``816 + 1,024 = 1,840``, both with
``s = real = 1``. With the challenge ``α = x`` (valid, since ``α1 = 1``) the
inverses have a short closed form, because ``(x - v)(x^3 + v x^2 + v^2 x +
v^3) = 11 - v^4``::

  1 / (x - v) = (v^3 + v^2 x + v x^2 + x^3) / (11 - v^4)

The pair is slot 12, pair 0, so ``h`` is cells 192 to 195 of the helper row:

=====================  ===============  ===============  ===============  ===============
value                  ``x^0``          ``x^1``          ``x^2``          ``x^3``
=====================  ===============  ===============  ===============  ===============
``1 / (α - 3,888)``    ``0x03DE_E6BB``  ``0x3D63_CF78``  ``0x754C_BBC7``  ``0x45F0_050E``
``1 / (α - 1,840)``    ``0x4485_1CF3``  ``0x061A_3A97``  ``0x34C3_A1B4``  ``0x6928_BB80``
``h``, canonical       ``0x4864_03AE``  ``0x437E_0A0F``  ``0x3210_5D7A``  ``0x3718_C08D``
``h``, Montgomery      ``0x1D91_0939``  ``0x6804_2ED1``  ``0x4532_6BCA``  ``0x7275_DCB3``
=====================  ===============  ===============  ===============  ===============

In a canonical batch cell 192 is the bytes ``ae 03 64 48``. ``Z``
of this row is ``Z`` of the row before plus this ``h`` and the other 95 pair
cells of the row, taken coefficient by coefficient mod ``p``.
