Performance
===========

The write port bounds the block. A block of message costs two or three read
beats and 3,185 write beats in a 32-bit field (65 rows of 49 beats), so every
unit upstream of gw_wdma is built to keep the W channel busy and no faster.
The hash core spends most of its time waiting for gw_decomp, which emits one
group of 8 cells a cycle (one every two cycles in Goldilocks).

The figures in Targets are the binding ones. The tests and the synthesis run
named there measure them, and the measured figures are reported in the
README. Rates outside the targets gives measured figures for cases that the
targets do not cover.

Targets
-------

=====================  ====================================================  ============================
target                 requirement                                           measured by
=====================  ====================================================  ============================
area                   ``make synth`` reports under 50,000 standard cells    ``make synth``
                       per instance, plus at most 64 KiB of SRAM macros.
row-major W occupancy  On a 64 KiB message with a 64-cycle AW-to-B memory    ``make test``,
                       model and 32 write bursts outstanding, the W channel  ``top_occupancy_row``
                       carries a beat on at least 90% of cycles between the
                       first and last trace beat.
column-major W         Under the same conditions, in column-major BabyBear   ``make test``,
occupancy              with 16-row tiles (64-byte bursts), at least 80%.     ``top_occupancy_col``
latency                For a 55-byte message in a 128-row batch, doorbell    ``make test``,
                       to completion record takes at most the batch's        ``top_latency``
                       write-beat count plus 300 cycles.
=====================  ====================================================  ============================

Measurement conditions
----------------------

The memory model for every performance test answers with fixed latency and
no random stalls. ``arready``, ``awready`` and ``wready`` are always high.
The first R beat of a burst comes 64 cycles after its AR, and the others
follow one a cycle. The B of a burst comes 64 cycles after its AW, but never
before its last W beat. No response carries an error.

Latency is measured on the first batch after reset. The host programs the
rings in the first cycles after ``rst_n`` rises and then rings the doorbell.
The count starts at the clock edge that completes the register write to
``DRING_TAIL`` and ends at the W handshake of the completion record. The
write-beat count is every W handshake of the batch: trace, result slots,
table and the completion record. The requirement names one case, and since
the padding-first write order was made to hold in every layout, the test runs
it in row-major and column-major, in BabyBear with both encodings and in
Goldilocks, and in row-major KoalaBear canonical.

Occupancy is the number of cycles with a W handshake, of any kind, divided
by the number of cycles from the first trace beat's W handshake to the last
one's, both included. The batch holds one message of 65,536 bytes, which is
1,025 blocks and 66,625 rows, in a batch of that height. The row-major case
is BabyBear canonical.

Area is the standard-cell count of the flat synthesis of the default build.
Yosys and ABC run with no time limit and no step that depends on threads, so
a source tree gives the same netlist every time it is synthesized. From a
clone at another path the netlist differs only in the source paths of its
attributes. The count does depend on the order of the source text, though.
Moving one ``always_ff`` block of gw_desc to the end of its module, with the
logic unchanged, took it from 49,061 to 49,190 cells (``make synth``),
because the netlist that Yosys hands to ABC changes with it. Two trees whose
logic barely differs can therefore be a few hundred cells apart, and the
margin under the limit must allow for that.

Write beats in the latency case
-------------------------------

A 55-byte message is one block, so the 128-row batch holds 65 real rows and
63 padding rows. A row is 49 beats in BabyBear and KoalaBear and 98 in
Goldilocks, in either layout (in column-major each of the 392 columns takes
8 tiles of 2 beats, or of 4 in Goldilocks).

============================  ============  ==========  ======  ==========  ======  ======
field                         trace beats   table       result  completion  total   bound
============================  ============  ==========  ======  ==========  ======  ======
BabyBear, KoalaBear           128 x 49      103         1       1           6,377   6,677
                              = 6,272
Goldilocks                    128 x 98      206         1       1           12,752  13,052
                              = 12,544
============================  ============  ==========  ======  ==========  ======  ======

Latency budget
--------------

In row-major layout the real-row total is 65 and we write the padding rows in
three parts: the head padding rows ``[R + T, H)`` first, then the real rows
``[0, R)``, then the tail padding rows ``[R, R + T)``, with
``T = min(H - R, 18)``. For the latency case that is 45 head rows, 65 real
rows and 18 tail rows. The table shows where the cycles beyond the write-beat
count go, for BabyBear. Goldilocks doubles every beat count and keeps the
same overhead.

=========================================================  =============  ==============
step                                                       beats          cycles exposed
=========================================================  =============  ==============
Descriptor line read (64 cycles to the first R beat) and   0              about 75
the check pass of three descriptors.
Head padding rows. They cover the run-pass re-read of the  2,205          0
descriptors, the message read, padding and the first row
record, about 180 cycles in all.
Real rows, one beat a cycle.                               3,185          0
Tail padding rows. In Montgomery form they cover the       882            0
count encoding pass of about 830 cycles, which starts
after the last real row's lookups.
Result slot and table. The table follows the encoding      104            about 100
pass or, in canonical form, the last lookup. gw_mult
reads each table line again until its beat is taken, so a
line takes two cycles (three for a Goldilocks line).
Last B, 64 cycles after the table's last AW.               0              64
Completion record AW and W.                                1              about 5
Total                                                      6,377          about 245
=========================================================  =============  ==============

In column-major layout the tiles that hold only padding rows (rows 80 to 127,
3 tiles, 2,352 beats) go first, one burst per column for every two tiles, so
most of those bursts are four beats long. The five real tiles then drain at
the two-beat burst ceiling of about 97%, which costs about 120 cycles, and the
drain of the last tile covers the count encoding pass. ``top_latency_col``
measures 286 cycles over the write-beat count (``make test``).

Occupancy budget
----------------

In row-major layout the producer makes one beat a cycle, gw_wdma cuts the
trace into 16-beat bursts, and 32 bursts in flight hold 512 beats against a
B that returns about 80 cycles after its AW. The W channel should therefore
be busy on nearly every cycle, and the 90% target leaves room for the
arbitration of results and the table.

In column-major BabyBear every column burst of a 16-row tile is 64 bytes,
two beats. With 32 bursts in flight, each holding its slot for about 66
cycles from AW to B, the channel can carry at most 64 beats in 66 cycles,
about 97%. gw_tile fills one tile (16 rows of 49 cycles) while the other
drains (784 beats), so the producer matches the writer.

Keccak batches
--------------

A Keccak-256 or SHA3-256 block is 170 rows of the same 49 groups, so the
writer sees the same stream as in a SHA-256 batch and gw_keccak must supply
one group operation a cycle. The targets follow the SHA-256 ones and are
measured on the build with ``KECCAK`` set, under the conditions above.

=====================  ====================================================  ================================
target                 requirement                                           measured by
=====================  ====================================================  ================================
row-major W occupancy  A 64 KiB Keccak-256 message (482 blocks, 81,940       ``make test``,
                       rows, in a batch of that height), at least 90%.       ``top_kec_occupancy_row``
column-major W         The same message in column-major BabyBear with        ``make test``,
occupancy              16-row tiles, at least 80%.                           ``top_kec_occupancy_col``
latency                A 55-byte Keccak-256 message in a 256-row batch,      ``make test``,
                       doorbell to completion record at most the batch's     ``top_kec_latency`` and its
                       write-beat count plus 300 cycles in row-major and     variants
                       plus 600 in column-major.
=====================  ====================================================  ================================

The latency case has 170 real rows and 86 padding rows. In BabyBear and
KoalaBear the batch writes 256 x 49 = 12,544 trace beats, 103 table beats,
one result and one completion, 12,649 in all, so the bounds are 12,949 in
row-major and 13,249 in column-major. In Goldilocks the total is 25,296 and
the bounds are 25,596 and 25,896. Column-major gets the looser bound because
the block's 11 real tiles drain at the two-beat burst ceiling of about 97%,
about 270 cycles more than the 5 real tiles of a SHA-256 block. In Montgomery
form the count encoding pass hides behind the 18 tail padding rows, as in a
SHA-256 batch.

RIPEMD-160 batches
------------------

A RIPEMD-160 block is 41 rows of the same 49 groups, 40 step rows and one
feed-forward row, and the writer again sees one group a cycle. gw_round
computes one step of one line in about seven cycles on the shared adders
while gw_decomp emits the 10 groups of the step-line before it, so the hash
core stays ahead of the writer. The targets follow the SHA-256 ones and are
measured on the full build (``KECCAK`` and ``RIPEMD`` set), under the
conditions above.

=====================  ====================================================  ================================
target                 requirement                                           measured by
=====================  ====================================================  ================================
row-major W occupancy  A 64 KiB RIPEMD-160 message (1,025 blocks, 42,025     ``make test``,
                       rows, in a batch of that height), at least 90%.       ``top_rmd_occupancy_row``
column-major W         The same message in column-major BabyBear with        ``make test``,
occupancy              16-row tiles, at least 80%.                           ``top_rmd_occupancy_col``
latency                A 55-byte RIPEMD-160 message in a 128-row batch,      ``make test``,
                       doorbell to completion record at most the batch's     ``top_rmd_latency`` and its
                       write-beat count plus 300 cycles, in both layouts     variants
                       and every field.
=====================  ====================================================  ================================

The latency case has 41 real rows and 87 padding rows, so it writes the same
beats as the SHA-256 case: 6,377 in BabyBear and KoalaBear (bound 6,677) and
12,752 in Goldilocks (bound 13,052). The real rows fill three tiles in
column-major layout, fewer than the five of a SHA-256 block. In Montgomery
form the count encoding pass hides behind the 18 tail padding rows, as in a
SHA-256 batch.

logUp passes
------------

A logUp pass writes helper rows in place of trace rows and the table side in
place of the multiplicity table (Trace layout, logUp helper rows). Its
targets are measured under the conditions above, the SHA-256 ones on the
build with ``LOGUP`` alone and the Keccak and RIPEMD-160 ones on the build
with every path and ``LOGUP``.

=====================  ====================================================  ============================
target                 requirement                                           measured by
=====================  ====================================================  ============================
latency                A 55-byte SHA-256 message in a 128-row logUp batch,   ``make test``,
                       BabyBear canonical and Montgomery, with the inverse   ``top_log_latency``,
                       table already built: doorbell to completion record    ``top_log_latency_mont``
                       takes at most the batch's write-beat count plus 300
                       cycles.
table build            The build ends at most 50,000 cycles after the check  ``make test``,
                       pass of the batch that needs it.                      ``top_log_build``
W occupancy, SHA-256   A logUp pass of a 64 KiB message (1,025 blocks,       ``make test``,
                       66,625 rows, in a batch of that height), at least     ``top_log_rate``
                       90% between the first and last helper beat.
W occupancy, Keccak    A logUp pass of a 64 KiB Keccak-256 message (482      ``make test``,
                       blocks, 81,940 rows, in a batch of that height), at   ``top_log_rate_kec``
                       least 90%.
RIPEMD-160 row rate    A logUp pass of a 64 KiB RIPEMD-160 message (1,025    ``make test``,
                       blocks, 42,025 rows, in a batch of that height)       ``top_log_rate_rmd``
                       writes one row every 49 cycles or better on average
                       between the first and last helper beat.
area                   ``make synth`` reports the LOGUP build's share        ``make synth``
                       against 25,000 cells, and every build stays within
                       64 KiB of SRAM macros.
=====================  ====================================================  ============================

The latency case is measured on a logUp batch that follows a logUp batch
with the same challenge and encoding, so its table is built. The batch
writes 128 helper rows of 49 beats (6,272), 824 table-side beats, one result
slot and the completion record, 7,098 beats, so the bound is 7,398 cycles.
``top_log_latency`` also counts the W handshakes from the last real row's
last slot beat to the last table-side beat and fails when they are fewer
than 95% of those cycles, because padding and table beats are both ready
there and the writer should never wait.

The build has no port event of its own. ``top_log_build`` runs the same
logUp batch with the table invalid and with it built, requires the first to
take at most 50,000 cycles more, doorbell to completion record, and prints
the cycles from the doorbell to the first real helper beat of each, whose
difference is the build seen at the ports.

``make test`` runs the three rate tests on a 16 KiB message, whose rows
give the same per-row figures, and ``make test-top_long`` runs them on the
64 KiB message of the table.

A SHA-256 helper row is 49 beats, as many as the cycles gw_decomp takes for
the row, and a Keccak row is 85 beats against its 49 groups, so both passes
are bound by the writer. A RIPEMD-160 helper row is 41 beats, so that pass
is bound by gw_decomp at 49 cycles a row and the W channel is busy on about
84% of its cycles, which is why its target is a row rate.

The latency case runs as below, by our estimate (see Glasswort-SWE
specification, Write order of a logUp pass).

=========================================================  =============  ==============
step                                                       beats          cycles exposed
=========================================================  =============  ==============
Descriptor line read (64 cycles to the first R beat) and   0              about 75
the check pass of four descriptors.
Slot beats of the 8 head padding rows. They cover the      384            0
run-pass reread, the message read and the first row,
about 180 cycles.
Real rows, 65 rows of 48 slot beats and 64 Z beats. Bank   3,184          about 30
conflicts in the helper builder cost about 1%.
Z beat of the last real row, 55 tail padding rows, the 8   3,529          0
head Z beats, the result slot and the table side. The
table side's 3,296 cycles start about 40 cycles after the
last lookup and end before the tail does.
Last B, 64 cycles after the last AW.                       0              64
Completion record AW and W.                                1              about 5
Total                                                      7,098          about 175
=========================================================  =============  ==============

That leaves about 125 cycles of margin. Without the head, the first helper
beat would come about 255 cycles after the doorbell and the batch would need
about 7,420 cycles. A batch that builds its table adds the build, about
40,600 cycles.

Rates outside the targets
-------------------------

The tests below run on the fixed-latency memory model and check every batch
in full (trace, digests, table, records) like any other top-level test. They
print each figure and assert only what a target binds. Occupancy is counted
as in Measurement conditions, over the window named in the table.

``top_rate_col_pad`` runs column-major BabyBear batches of one 55-byte
message (65 real rows, so the padding-only tiles start at row 80) with 1 to
8, 9, 12, 16, 17, 24, 40 and 100 padding-only rows, and then one 64 KiB
message with 8. ``top_rate_read`` writes 128 blocks of random bytes in
row-major BabyBear in four forms: one message (129 blocks with its padding),
continuation entries of 16 blocks and of one block whose chaining states
continue the hash, and one-block messages made of the first 55 bytes of each
block. ``top_rate_skew`` runs 128 one-block continuation entries in
row-major BabyBear, first with random content and then with content that
crowds counter bank 0.

==============================  ================================================  ======================
case                            measured                                          make target
==============================  ================================================  ======================
1 to 8 padding-only rows        48.57% over the region (392 beats in 807          ``make test``,
                                cycles), the same for every height from 81 to     ``top_rate_col_pad``
                                88. Every column burst is one beat.
9 to 16 padding-only rows       97.03% over the region (784 beats in 808          ``top_rate_col_pad``
                                cycles).
17 and 24 padding-only rows     100% over the region. The short tile goes out     ``top_rate_col_pad``
                                with the full one.
40 and 100 padding-only rows    52.55% over the short tile of 8 and 4 rows (392   ``top_rate_col_pad``
                                beats in 746 cycles), 84.67% and 93.45% over the
                                region.
64 KiB, 8 padding-only rows     96.95% over the batch against the target of at    ``top_rate_col_pad``
                                least 80%. The region alone 48.57%.
one message                     W 99.91%, 781 cycles over the write beats, R      ``make test``,
                                busy 0.06%.                                       ``top_rate_read``
16-block continuations          W 99.90%, 119.4 cycles over the write beats per   ``top_rate_read``
                                entry.
one-block continuations         W 99.63%, 25.3 cycles per entry, R busy 0.19%.    ``top_rate_read``
one-block messages              W 99.85%, 17.8 cycles per entry, R busy 0.14%.    ``top_rate_read``
bank 0 crowded                  W 98.65% against 99.65% for random content in     ``make test``,
                                the same form.                                    ``top_rate_skew``
==============================  ================================================  ======================

In column-major layout a short padding-only tile of 8 rows or fewer runs at
about half the W rate, because every column burst of it is a single beat.
When it is the only padding-only tile it goes out while the first block is
read and hashed, so the batch latency is the same for 1 to 16 padding-only
rows (5,288 to 5,292 cycles). Behind full padding-only tiles it takes 746
cycles for its 392 beats, so it costs about 350 cycles once per batch.

Every batch of ``top_rate_read`` is exactly as high as its real rows, so no
padding rows hide the read side. Message bursts are at most 7 beats and a
chaining state is one beat. A one-block continuation costs about 8 cycles
more than a one-block message. That is what shows of the chaining-state read
that its block read waits for, since most of it hides behind the rows of the
entry before. The read channel is busy on at most 0.19% of cycles.

For ``top_rate_skew`` the bank of entry ``i`` is the low three index bits
XORed with bits 3 to 5, bits 6 to 8 and bit 9 of ``i``, which is how gw_mult
spreads the entries over its banks. Message content can steer only part of a block. Each one-block
continuation's chaining state sets row 0, and each ``W[t]`` of rounds 0 to 15
sets ``new_a``, so ``a`` of rows 1 to 16 is free and ``e`` follows. The test
chooses these so that L2, L4, L7, L9, L14, L16, L17, L20 and L21 send as many
distinct indices as they can to bank 0, which also holds XOR (0, 0), the key
of every schedule group in rounds 0 to 15. The steered groups of rows 0 to 16
send bank 0 3.06 distinct indices each (0.98 for random content), and bank 0
takes 19.05% of all lookups (16.11%). Rows 17 to 63 cannot be steered. Every
count is exact in both runs.

Known limitation
----------------

The occupancy targets assume random message bytes. Message content that sends
every lookup of many consecutive groups to one counter bank fills that bank's
queues, so gw_decomp stalls and the producer slows down. No count is ever
lost or duplicated, only the rate drops. The worst content we have built
from message bytes takes row-major W occupancy from 99.65% to 98.65% (see
Rates outside the targets).
