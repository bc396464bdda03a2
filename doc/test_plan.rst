Test plan
=========

We verify the block against one transaction-level reference model, written
from this specification by someone who has not read the RTL. Where the model
and the RTL disagree, the specification decides which one is fixed. Expected
values come from the model or from an independent implementation (OpenSSL for
digests), never from the design.

Every test runs on fixed seeds and prints them, has a cycle watchdog, runs
with assertions on and starts from random initial state. A failing test
reports the seed, the stimulus, the expected value and the value seen.
``make test`` runs every registered test and ends with the line
``N passed, N failed``.

The plan names tests before they are written. The tests that exist are the
ones ``make test`` runs, and a test that fails stays in the suite and is
listed with its reason in ``dv/known_failures.txt``.

Testbench
---------

The top-level harness is a C++ Verilator testbench around ``gw_top``. It
links these parts.

======================  =====================================================
part                    job
======================  =====================================================
reference model         Parses the descriptor ring and applies every check
                        and the rules for finding the next batch, pads and
                        hashes with its own SHA-256 round code, builds the 65
                        rows of every block as Trace layout fixes them,
                        encodes cells and counts (computing ``x * R mod p``
                        directly, not by the closed form), and produces the
                        expected memory image and completion records.
constraint checker      Takes the emitted trace, decoded from memory for the
                        batch's field, encoding, layout and height, and checks
                        every cell range, every constraint within and between
                        rows and blocks, every lookup, the padding rows and
                        the slot structure. It recounts the multiplicities
                        from the trace and compares them with the written
                        table. It reports the first failing row, group, lane
                        and rule.
OpenSSL check           Every digest the model produces is compared with
                        OpenSSL's SHA-256 of the message.
AXI memory models       Read and write slaves over one shared sparse memory,
                        with random ready and response delays on fixed seeds
                        (R and B delays and the W ready chance set apart), or
                        a fixed-latency mode for performance (see
                        Performance). They check every handshake and burst
                        rule of Interface (AXI usage), including no VALID or
                        READY during reset, and inject SLVERR or DECERR on
                        chosen or random read beats and B responses. A read
                        fault can let the first reads of a beat pass, so the
                        run pass re-read of a descriptor fails and the check
                        pass read does not.

                        A beat left waiting at a clock edge must be on the
                        pins unchanged at the next one. The test fails when
                        VALID falls before its handshake, or when a field
                        changes while VALID is high and READY low: address,
                        length, size, burst, cache and protection on AR and
                        AW, and data, strobes and WLAST on W. Every edge is
                        sampled after the inputs of its cycle are applied,
                        so a registered and a combinational output are
                        judged alike. Tests that read the counters at the
                        end also require the W beats sent to equal the beats
                        that the accepted AWs announced.
write recorder          Checks that every write lands in the running batch's
                        trace, result or multiplicity region or its
                        completion slot, and that every trace byte of a good
                        batch is written exactly once.
register driver         AXI4-Lite reads and writes, optionally a read and a
                        write in the same cycle. It holds the slave to the
                        same rule on R (data and response) and B (response).
host model              Descriptor and completion rings in memory, doorbells,
                        interrupt handling and completion polling.
======================  =====================================================

Every top-level test checks the three invariants of the block: every emitted
row satisfies the constraints, every lookup is counted exactly once (the
recount equals the table), and every trace byte of a batch that completes
without error is written exactly once.

The model has its own self-test, ``model_selftest``. The model's trace passes
the checker for random batches, digests match OpenSSL, and a set of
deliberately corrupted traces (one bad cell in each kind of group, a carry
off by one, a swapped lookup operand, a non-zero padding cell, a table entry
off by one) are each rejected. RIPEMD-160 digests are compared with OpenSSL
for 308 messages of up to 4 KiB and with the typed-in digests of the empty
message and "abc". The RIPEMD-160 checker must also reject forged traces in
which every row stays consistent but one rule fails, and it reports the
rule. Two S limbs moved by 16 at a rotation of 8 or 12 are caught by the
XOR-with-zero lookups on S, a second value of a message word in one block by
the zero X cells outside the word's introducing step-line, and wrong carries
by their additions.

Unit tests
----------

Only the hardest units get a testbench of their own. Each compares with an
independent model in the testbench.

=========================  ==========================================================
test                       what it checks
=========================  ==========================================================
``fenc_cells``             Every 16-bit cell in BabyBear and KoalaBear, both
                           encodings, against ``x * 2^32 mod p``. Goldilocks beats,
                           masks, random backpressure.
``fenc_redc``              The multiply-reduce on random and edge counts (0, 1,
                           ``2^31 - 1``, ``72 * 2^22``).
``wdma_bursts``            Random commands from all four sources, 4 KiB splits,
                           the limit of 32 outstanding reached and never passed,
                           exact beats per AW, done only after the last B.
``wdma_errors``            Error B responses, the captured error and done with err.
``wdma_stop``              Stop with 32 bursts outstanding. Every issued burst
                           completes with zero strobes where it has no data, and a
                           completion command still goes through.
``wdma_stop_error``        An error B on a trace burst, then stop cutting that
                           command while WREADY is held low under a W beat. In the
                           clean batch after it every done comes with err clear,
                           and commands of zero beats write nothing.
``wdma_rate``              W occupancy, with B 64 cycles after AW, of a 64 KiB
                           trace command (at least 90%) and of runs of 2-beat
                           and 4-beat column bursts (at least 80%).
``rdma_sweep``             Every start offset 0 to 31 with lengths 1 to 200 and
                           long ones, and 4 KiB crossings at odd addresses.
``rdma_errors``,           Error beats, 8 reads outstanding with whole and short
``rdma_outstanding``,      bursts, both destinations with either consumer stalled,
``rdma_shared``,           stop in mid-traffic, and reset in mid-traffic with a
``rdma_stop``,             request in the first cycle after it. Every descriptor
``rdma_reset``             beat is reported with its response as it arrives,
                           before it is taken.
``rdma_rate``              The first message word at most 6 cycles after the
                           buffer port is free, then one word every two cycles at
                           least, on 64 KiB messages.
``rdma_stall``             The message consumer stops for long random stretches
                           while descriptor reads and R beats use the buffer port.
                           Every message byte and every descriptor beat is checked
                           against memory.
``pad_blocks``             Padding of lengths 0 to 300 and continuation jobs.
``pad_stop``               Batch stops with random stalls, including the longest
                           message and continuation, then clean messages.
``pad_keccak_blocks``      Keccak-256 and SHA3-256 padding at 0, 1, 55, 135, 136,
                           137, 271, 272, 407 and 408 bytes and at random lengths,
                           with stalls on both sides and a SHA-256 batch between
                           the two hashes, on the build with the Keccak path.
``pad_keccak_stop``        Batch stops in Keccak batches, then clean messages.
``pad_keccak_sha``         ``pad_blocks`` on the build with the Keccak path.
``core_rows``              Row records and result slot writes of gw_sched,
                           gw_round and gw_result for random and edge blocks and
                           the SHA-256 test vectors.
``core_stream``            A consumer that takes a row every 49 or 98 cycles
                           never waits for a record.
``core_stop``              Batch stop or reset at random points, each followed by
                           a clean batch.
``decomp_rows``            Every cell and lookup of rows built from records, in
                           BabyBear and Goldilocks rate, with backpressure.
``decomp_keccak``          ``decomp_rows`` on the build with the Keccak path, then
                           random Keccak rows with every operation kind and shift
                           and junk in the operands an operation does not use,
                           against the operations table: cells, lookups, lookup
                           last, both rates, backpressure, stop and reset.
``mult_counts``            Random and adversarial lookup streams (all lanes to
                           one bank, one index, the adder pipeline's forwarding
                           window), flush order, clearing, both encodings.
``mult_lanes``             ``mult_counts`` with the four-entry lane buffers of
                           the Keccak build. Random Keccak rows offered one
                           group a cycle must be taken at 0.99 groups a cycle or
                           more.
``tile_transpose``         Row order and column bursts for full and short tiles,
                           padding rows first, head and tail padding.
``ram_sp_flop``,           Random reads and writes of the RAM wrappers against
``ram_sp_macro``,          an array, in a flop and a macro shape each, and a
``ram_1r1w_flop``,         small 1R1W array kept in a macro.
``ram_1r1w_macro``,
``ram_1r1w_small_macro``
``desc_regs``              The register map field by field, same-cycle register
                           cases, first-cycle access after reset.
``desc_regs_split``        A read presented in the cycle the address (or the data)
                           of a write arrives, the other half two cycles later. The
                           write goes first and the read returns its value.
``desc_batches``           Every malformed reason, overflow, exact fill, the empty
                           batch, and the rules for finding the next batch: counts
                           one short and one long, a corrupt batch-end, a count
                           reaching the next batch's batch-end, the search
                           reaching the tail.
``desc_errors``            Aborts before, at and after the commit point, a
                           completion write error with the halt and the restart,
                           and a full completion ring with a slow host (no record
                           is overwritten, and full and empty are told apart). A
                           run-pass read error on the last entry's descriptor
                           while the first job is held raises batch stop in the
                           cycle after its arrival report, alone and with an
                           abort written after that report.
``desc_random``            Random rings with random faults and run-pass errors.
``desc_keccak``,           The hash field, reasons 11 and 12 ranked against the
``desc_keccak_random``     other reasons and overflow, Keccak rows at lengths 0,
                           1, 135, 136, 137, 271, 272, 4096, ``2^22``, ``2^32``
                           and random, exact fill at multiples of 170, on the
                           build with the Keccak path.
``desc_keccak_off``        A Keccak or SHA3 batch-start on the default build is
                           malformed with reason 11.
``desc_rows``              The divide-free Keccak row count for every value of
                           ``L[21:3]`` with random low bits, at the height, one
                           below it and at random, and the overflow of every
                           longer length class.
``keccak_single``,         gw_keccak against the model's group operations, one
``keccak_multi``           operation at a time (kind, shift, the operands each
                           kind reads, control cells, ``last``), single-block and
                           multi-block entries of both hashes, digest lanes
                           against the model and OpenSSL.
``keccak_batches``         Batches of several entries with random gaps on the
                           block input, stalls on the operation output and a
                           digest ready that rises late, including a digest
                           held longer than a block.
``keccak_stop_round``,     Batch stop in the rounds, in the absorb rows and while
``keccak_stop_absorb``     a digest waits, each followed by a good batch.
``keccak_reset``           Reset in mid-block and with a digest waiting, then a
                           good batch started in the first cycle after reset.
``keccak_rate``            With every input offered and every ready high, one
                           operation a cycle across a 10-block entry and across
                           1-block entries (at least 0.98 required).
=========================  ==========================================================

RIPEMD-160 unit tests
~~~~~~~~~~~~~~~~~~~~~

The RIPEMD-160 path runs through the same testbenches, built a second time
with ``RIPEMD`` set. Each testbench holds its own model of the records and
rows, written from the trace layout's RIPEMD-160 rows, and checks its digests
against OpenSSL and the published test vectors before it judges the design.
Every build with the path also runs the SHA-256 scenario of its testbench, so
a RIPEMD build that breaks SHA-256 fails.

The core tests pace the record consumer the way gw_decomp takes records at
one group a cycle: a step record occupies 10 groups, a tail record 9 and a
feed-forward record 49. The consumer reads the next record in place in the
cycle after the last group of the one before, so any cycle it finds no
record on offer is a wait. Waits inside a block fail the test. Waits next to
a feed-forward record are allowed up to 16 cycles per block, well under 1%
of a block's 2,009 cycles.

===========================  ==========================================================
test                         what it checks
===========================  ==========================================================
``core_rmd_rows``            Every step, tail and feed-forward record of gw_round
                             (S, T, F, the first-use X, B, C, D, carries, ``func``,
                             ``split``, row and flags) and every result slot, for the
                             test vectors, lengths 55, 56, 63, 64, 119 and 120,
                             continuations with five chaining words and back-to-back
                             entries. Random stalls on every port, and a SHA-256
                             batch between RIPEMD-160 batches.
``core_rmd_stream``          The paced consumer above, on 16 entries and a 4 KiB
                             message.
``core_rmd_stop``            Batch stop or reset at random points of RIPEMD-160
                             batches, each followed by a clean batch of either hash.
``core_rmd_sha``,            ``core_rows`` and ``core_stream`` on the build with the
``core_rmd_sha_stream``      RIPEMD-160 path.
``core_rmd_sched``           gw_sched alone. The testbench reads each block by index
                             in random order, with repeats and idle cycles, and
                             checks every word one cycle after its index and the
                             block flags while the block is held. It releases the
                             block in the cycle the last word returns or a few
                             cycles later, and the next block of the entry must be
                             readable within 24 cycles of the release. The five
                             chaining words pass in order, and no schedule record
                             appears.
``core_rmd_sched_stop``      Batch stop in the middle of a block, then a clean batch.
``pad_rmd_blocks``           RIPEMD-160 padding of lengths 0 to 300 and long
                             messages, with little-endian words and length, the
                             initial value as chaining words, and continuation
                             jobs with their five chaining words from memory and
                             unpadded blocks.
``pad_rmd_stop``             Batch stops in RIPEMD-160 batches, then clean messages.
``pad_rmd_sha``              ``pad_blocks`` on the build with the RIPEMD-160 path.
``desc_rmd``                 The ID bit, RIPEMD-160 messages of 0, 55, 56, 63, 64,
                             119, 120 and 4096 bytes at 41 rows a block, exact fills
                             of 82, 123 and 4,194,300 rows and one block over,
                             the overflow found at the entry that crosses the
                             height, continuations accepted, a chaining state in
                             the batch's own result region (reason 8), and reasons
                             5 and 7 ranked ahead of reason 11.
``desc_rmd_off``             The same batches on the default build, malformed with
                             reason 11 wherever no earlier reason applies. No test
                             expects reason 10.
``desc_rmd_random``          Random rings mixing RIPEMD-160 and SHA-256 batches
                             with random faults and run-pass errors.
``desc_rmd_batches``         ``desc_batches`` on the build with the RIPEMD-160 path.
``decomp_rmd_rows``          ``decomp_rows``, then every cell and lookup of
                             RIPEMD-160 rows built from step, tail and feed-forward
                             records: all five functions, split amounts 0 to 3,
                             the first-use X cells, the block groups of row 0, the
                             feed-forward row, the control group and lookup last.
                             Both rates with the one-group-a-cycle check, also with
                             each record offered only in the cycle its first group
                             is due, record gaps, backpressure, stop and reset, and
                             a SHA-256 batch between RIPEMD-160 batches.
===========================  ==========================================================

Acceptance tests
----------------

Each use case of the requirements has its acceptance tests at the top level.

==============================  ===========================  ===================================================
use case                        test                         what it checks
==============================  ===========================  ===================================================
one precompile table per batch  ``top_accept``,              Random batches of 1 to 200 messages, lengths 0 to
                                ``top_accept_mont``          4 KiB, row-major BabyBear canonical and Montgomery.
                                                             Trace, digests and table match the model byte for
                                                             byte, every digest matches OpenSSL, the checker
                                                             finds every row and lookup valid, and the recount
                                                             equals the written table.
                                ``top_accept_col`` and its   The same in column-major layout, in every field
                                field and encoding variants  and encoding.
                                ``top_accept_koalabear``,    The same in KoalaBear Montgomery and Goldilocks.
                                ``top_accept_goldilocks``
                                ``make test-top_long``       The full range outside ``make test``: three
                                                             batches of 1 to 200 messages of 0 to 4 KiB with
                                                             continuations, on four seeds in canonical and in
                                                             Montgomery BabyBear, and on one seed each in
                                                             column-major BabyBear and in Goldilocks.
keeping the prover fed          ``make synth``               Cells per instance and SRAM against the area
                                                             target.
                                ``top_occupancy_row``,       W occupancy on a 64 KiB message (see
                                ``top_occupancy_col``        Performance).
                                ``top_latency`` and its      55-byte message in a 128-row batch, in every
                                variants                     layout, field and encoding. Prints the cycles and
                                                             the bound and fails when over.
errors and abort under traffic  ``top_errors_random``        SLVERR and DECERR injected at random read beats
                                                             and B responses, and aborts at random times,
                                                             while batches run. The variants below add the
                                                             other kinds of error.
                                ``top_malformed``            Every kind of malformed batch and an overflow,
                                                             each followed by a good batch.
several instances               ``top_two_instances``        Two instances on one memory model with interleaved
                                                             batches. Neither writes into the other's regions,
                                                             and each completion carries its own instance
                                                             number. One instance is aborted and restarted
                                                             while the other runs.
==============================  ===========================  ===================================================

For every error test, the batch must end with the right status, write
nothing outside its trace, result and multiplicity regions, send W data for
every AW it issued, collect every B before its completion, and the next
batch must match the model byte for byte. Every completion record, of a good
or a failed batch, is compared with the model's in all eight words, so the
entry count, the offset of a malformed or overflowing descriptor and of a
descriptor read error, the response and the error address are all checked.

Keccak path at the top level
----------------------------

The ``top_kec_*`` tests run on the Keccak build (``KECCAK`` set) under the
same harness, with the model's Keccak rows, group operations and digests and
the constraint checker's Keccak rules. Every digest is also compared with
OpenSSL's SHA3-256, or with the Keccak-256 known answers. The rows below
give what each group adds to the SHA-256 tests it mirrors.

==================================  ===========================================================
test                                what it checks
==================================  ===========================================================
``top_kec_accept`` and its          Random batches of both Keccak hashes, 1 to 200 messages, in
layout and field variants           every layout, field and encoding, checked like
                                    ``top_accept``.
``top_kec_lengths``                 Lengths around the 136-byte rate (0, 1, 55, 135, 136, 137,
                                    271, 272 and 4,096 bytes), one batch per hash, so the two
                                    padding bytes share one byte (0x81 or 0x86) or stand apart.
``top_kec_page_cross``              Sources that cross a 4 KiB page at odd addresses.
``top_kec_known_answers``           Keccak-256 known answers and SHA3-256 digests of the same
                                    messages in both layouts. The empty message's slot must
                                    start c5 d2 46 01, which a digest written word by word in
                                    SHA-256 order gets wrong.
``top_kec_exact_fill``,             Batches whose real rows equal their height (multiples of
``top_kec_exact_fill_col``          170 rows) and batches one row over it (overflow).
``top_kec_switch``                  SHA-256, Keccak-256 and SHA3-256 batches back to back in
                                    every order, under one doorbell and one each, with field,
                                    encoding and layout changing too.
``top_kec_read_error``,             Read errors on message beats of Keccak batches, write
``top_kec_write_error``,            errors, random errors with aborts, and the DR-21 abort
``top_kec_errors_random``,          while W waits, each followed by good batches.
``top_kec_errors_random_col``,
``top_kec_dr21_abort_wready``,
``top_kec_dr21_abort_wready_col``
``top_kec_abort``,                  Abort in an absorb row, in the middle of a round and in the
``top_kec_abort_outstanding``       last round of a block, and with bursts outstanding.
``top_kec_abort_sweep``             ``top_abort_sweep`` in Keccak-256 batches of a 55-byte and a
                                    300-byte message, so the sweep also meets the check pass
                                    counting the blocks of a long message.
``top_kec_malformed``               Reasons 10 (hash code 3) and 12 (continuation in a Keccak
                                    batch), ranked against lower reasons of the same
                                    descriptor.
``top_kec_rank``,                   Two faults in one descriptor, where the lower reason is
``top_kec_rank_default``            reported: a continuation, one with a reserved bit and one of
                                    no blocks in place of a Keccak batch-end (6, 2 and 4, not
                                    12), batch-starts naming another hash or hash code 3 inside
                                    a batch (6, or 2 with a reserved bit), and hash code 3 with
                                    a reserved bit, an unaligned base or a count above the ring's
                                    size. On the default build a Keccak batch-start with a count
                                    of 1 is reason 6, and one whose count is one short or long is
                                    reason 11 at offset 0, because the batch-start comes first.
                                    The head must land where the model puts it.
``top_kec_rows_large``              Row counts of messages of 136 k - 1 and 136 k bytes against
                                    heights of 170 k + r up to ``2^22``, found by the check pass
                                    alone: the first fits and an empty message behind it
                                    overflows at offset 2, the second overflows at offset 1.
``top_kec_read_ranges``             ``top_read_ranges`` in Keccak-256 and SHA3-256 batches. Every
                                    AR beat holds a byte of a posted message or a posted
                                    descriptor, and an empty message is not read.
``top_kec_reset_mid``               Reset in mid-batch, then good batches.
``top_kec_two_hashes``              Two Keccak-build instances on one memory running different
                                    hashes at once, one aborted while the other runs.
``top_kec_id``,                     ``ID.KECCAK`` is 1 on the Keccak build and 0 on the default
``top_kec_id_default``              one, with ``ID.SHA256`` set on both.
``top_kec_not_built``               The default build rejects Keccak-256 and SHA3-256
                                    batch-starts with reason 11 and runs the SHA-256 batch
                                    behind each.
``top_kec_digest_wait``,            Digests that wait in gw_result behind slow B responses or a
``top_kec_result_hold``,            held WREADY. Every slot still carries its own digest.
``top_kec_result_hold_col``
``top_kec_hold_channels``           AR, AW and W beats stay unchanged until their handshakes.
``top_kec_sha_*``                   The SHA-256 acceptance, continuation, malformed, random
                                    error and latency tests on the Keccak build, so adding the
                                    path changes nothing for SHA-256.
``top_kec_latency`` and its         Latency and W occupancy of Keccak-256 batches against the
variants, ``top_kec_occupancy_*``   Keccak targets of Performance.
``make test-top_long``              One Keccak-256 seed (row-major BabyBear) and one SHA3-256
                                    seed (column-major BabyBear Montgomery), three batches of 1
                                    to 200 messages of 0 to 4 KiB each.
``make test-top_kec_sweep``         A random sweep outside ``make test``: ``+test=accept`` on 44
                                    seeds of Keccak-256, SHA3-256 or both, two or three batches
                                    of 1 to 20 messages of 0 to 600 bytes, and on 6 SHA-256
                                    seeds with continuations, then ``+test=errors_random`` on 12
                                    seeds with every error kind of Keccak batches once. Each seed
                                    also draws the layout, field, encoding and one of four
                                    memory timings, and the line printed for a run repeats it.
==================================  ===========================================================

RIPEMD-160 path at the top level
--------------------------------

The ``top_rmd_*`` tests run on the build with every path (``KECCAK`` and
``RIPEMD`` set), so that SHA-256, Keccak and RIPEMD-160 batches meet in one
instance. They use the model's RIPEMD-160 rows and digests and the
checker's RIPEMD-160 rules, and every result slot is compared with OpenSSL
(``EVP_ripemd160`` for a message, the raw compression from the chaining state
for a continuation). Most of them are the SHA-256 tests run with
``+hash=ripemd``. The rows below give what each adds.

==================================  ===========================================================
test                                what it checks
==================================  ===========================================================
``top_rmd_accept`` and its          Random batches of 1 to 200 entries with continuations, in
layout and field variants           both layouts, every field and both encodings, checked like
                                    ``top_accept``.
``top_rmd_lengths``,                Messages of 0, 55, 56, 63 and 64 bytes, sources crossing a
``top_rmd_page_cross``,             4 KiB page at odd addresses, and continuations mixed with
``top_rmd_continuation``            messages.
``top_rmd_known_answers``           The empty message and "abc" in both layouts, once at an odd
                                    address just below a page end. Each slot must hold the
                                    digest typed into the test followed by 12 zero bytes.
``top_rmd_exact_fill``,             Batches of 82, 123, 656 and 1,681 rows filled exactly, and
``top_rmd_exact_fill_col``          batches one block over their height (overflow at the entry
                                    that crosses it).
``top_rmd_switch``                  SHA-256, RIPEMD-160, Keccak-256, RIPEMD-160, SHA3-256,
                                    RIPEMD-160 and SHA-256 back to back, under one doorbell and
                                    one each, with layout, field and encoding changing too.
``top_rmd_read_error``,             Read errors on message beats and chaining states, error B on
``top_rmd_read_error_beats``,       trace and table bursts, and the random error rounds of
``top_rmd_write_error``,            ``top_errors_random``, each followed by good batches.
``top_rmd_errors_random`` and its
variants
``top_rmd_malformed``               Faults of the batch-start, of continuations (alignment, no
                                    blocks, too many, reserved bits, a chaining state in the
                                    result region) and of messages, overflow against a later
                                    fault and the reverse. A chaining state right after the
                                    result region is valid.
``top_rmd_abort``,                  An abort with 32 write bursts outstanding, and with WREADY
``top_rmd_dr21_abort_wready``,      held low in both layouts.
``top_rmd_dr21_abort_wready_col``
``top_rmd_abort_rows``              An abort written when the first W beat of a chosen row
                                    lands: row 1 of the first block, the middle of a block, a
                                    feed-forward row and the last step row. Good batches of
                                    another hash and of RIPEMD-160 follow each.
``top_rmd_chain``                   A 1,000-byte message hashed over three batches of
                                    continuations. The first starts from the initial value,
                                    written with junk in the 12 bytes after it, each later one
                                    from the result slot of the batch before, and the last
                                    carries the padded tail. The last slot must hold OpenSSL's
                                    digest of the whole message.
``top_rmd_rows_large``              Messages of ``64 k - 9`` and ``64 k - 8`` bytes and
                                    continuations of ``k`` and ``k + 1`` blocks against heights
                                    of ``41 k + r`` up to ``2^22``, found by the check pass
                                    alone. The first fits and an empty message behind it
                                    overflows at offset 2, the second overflows at offset 1.
``top_rmd_result_hold``,            Short messages with WREADY held low from the AW of every
``top_rmd_result_hold_goldilocks``  result slot for 3,000 cycles (6,000 in Goldilocks). Every
                                    slot must carry its own digest.
``top_rmd_digest_wait``             ``top_dr16_digest_wait`` in RIPEMD-160, with back-to-back
                                    short messages and continuations and B 800 to 1,000 cycles
                                    after AW.
``top_rmd_hold_channels``           AWREADY or WREADY held low for 5,000 cycles, half of the
                                    holds with an abort inside them.
``top_rmd_constant``,               Continuation blocks, chaining states and messages of
``top_rmd_constant_col_mont``       all-zero and all-one bytes, so one table entry takes many
                                    hits in a row. Row-major BabyBear and column-major
                                    KoalaBear Montgomery.
``top_rmd_reset_mid``               Reset in mid-batch, an ID read in the first cycle after it,
                                    then good batches.
``top_rmd_two_hashes``              Two instances on one memory, RIPEMD-160 batches on one
                                    against SHA-256, Keccak-256 and SHA3-256 on the other, one
                                    aborted while the other runs. Every record carries its own
                                    instance number.
``top_rmd_latency`` and its         Latency of a 55-byte message in a 128-row batch (41 real
variants, ``top_rmd_occupancy_*``   rows) and W occupancy of a 64 KiB message, against the
                                    SHA-256 targets of Performance.
``top_rmd_id``,                     ``ID.RIPEMD`` is 1 on the builds with the path. The SHA-256
``top_rmd_only_id``                 and Keccak builds read it as 0 in ``top_kec_id_default``
                                    and ``top_kec_id``.
``top_rmd_only_accept``             A short acceptance run on the build with ``RIPEMD`` alone.
``top_rmd_not_built``,              The default and the Keccak builds reject a RIPEMD-160
``top_rmd_not_built_keccak``        batch-start with reason 11 at offset 0, also when its count
                                    is one short or long. Lower reasons of the batch-start win.
                                    The batch behind each case runs.
``make test-top_long``              Two RIPEMD-160 seeds of three batches of 1 to 200 entries of
                                    0 to 4 KiB: row-major BabyBear with continuations and
                                    column-major KoalaBear Montgomery.
==================================  ===========================================================

logUp path
----------

The logUp path is verified like the other paths, from the specification and
against the model. Every top-level test below runs a batch twice, first as
a trace pass and then as a logUp pass of the same batch, and checks both
byte for byte against the model: trace, results and multiplicity table of
the first, and helper rows, result slots and table side of the second. The
checker then finds every helper constraint valid and the two totals equal,
``S_823 = Z`` of the last row.

Model and checker
~~~~~~~~~~~~~~~~~

==================  ========================================================
part                addition
==================  ========================================================
reference model     Parses the challenge and applies reasons 13 to 18 and
                    the entry numbering of a logUp batch. Computes extension
                    arithmetic from its definition (products with ``x^4 =
                    11``, inverses by raising to ``p^4 - 2``, not by batch
                    inversion), the keys ``v_i``, every helper row and its
                    ``Z``, the padding rows and the table side, in both
                    encodings, and the expected memory image of a logUp
                    pass. It keeps the inverse table's state and tag as the
                    specification gives them, which only the timing
                    figures use.
constraint checker  Decodes the helper rows and the table side for the
                    batch's encoding. For every pair it computes the keys and
                    selectors as the linear forms of Trace layout (logUp
                    helper rows) from the trace pass's cells, not from lookup
                    indices, and checks the pair equation. It checks the
                    zero cells of the Z group, every ``Z`` step, ``t_i (α -
                    v_i) = m_i`` with ``m_i`` from its own recount, every
                    running sum and ``S_823 = Z`` of row ``height - 1``. It
                    reports the first failing row, slot, pair and rule.
write recorder      Uses the regions of a logUp pass (``4 W_h height`` trace
                    bytes, ``32 (count - 3)`` result bytes, 26,368 table-side
                    bytes) and requires every byte of them to be written
                    exactly once.
==================  ========================================================

``model_selftest`` grows by a logUp part. The model's helper rows pass the
checker for random batches of every hash in both encodings, and forged
helper traces are each rejected by the rule they break:

* one pair cell ``h`` changed in one coefficient, by the pair equation
* one ``Z`` off by one in one coefficient, by the ``Z`` step of that row
* two slots of one row swapped, by the pair equations of both slots
* one table-side ``t_i`` off by one, by ``t_i (α - v_i) = m_i`` and the
  running sums after it
* a padding row with a nonzero slot, and a Z group with a nonzero cell 4
  to 7, by the pair equation and the zero cells of the Z group

The self-test also evaluates the helper constraints of each hash as
polynomials in the cells of a row, the rows its keys read and the fixed
place selectors, and asserts their degree: 3 for SHA-256, 4 for RIPEMD-160
and 5 for Keccak. It checks that each linear form of Trace layout gives
``v_i`` for the valid lookups of random rows, and that the 824 keys are
distinct and below 2^17.

Unit tests
~~~~~~~~~~

gw_logup's multiplier, table, helper builder and table side have
testbenches of their own, and the units that the path changes have new
tests beside their old ones. Expected values come from independent
computations in each testbench, written from the specification.

=========================  ======================================================
test                       what it checks
=========================  ======================================================
``log_mul``                gw_logup_mul against ``a b R^-1 mod p`` from 128-bit
                           integers, about 310,000 products a seed: 0, 1,
                           ``p - 1`` and operands near ``p``, random operands at
                           one product a cycle and with random gaps, and a reset
                           with products in flight.
``log_table``              The build for eight challenges in both encodings
                           (components near ``p``, only ``α3`` nonzero, ``α0``
                           below the keys, one challenge in both encodings),
                           every entry read back through ``gw_inv_if`` against
                           ``1 / (α - v_i)`` by a Fermat power. It fails when a
                           build takes 50,000 cycles or more. Stops and resets in
                           every step of the build leave the table invalid and
                           the next build right, and ``match`` follows the tag.
``log_helper``             Random rows with skipped slots, all lanes in one bank,
                           all lanes on one key, SHA-256 blocks with their
                           finalization rows, padding rows, exact fill, a batch
                           with no rows, stop and reset in mid-row, all under
                           random backpressure, against pair cells and ``Z``
                           computed from a random inverse table. On SHA-256-like
                           rows with a group every second cycle it must give at
                           least 0.98 beats a cycle.
``log_side``               Random, zero and near-maximum counts in both
                           encodings on a table built by gw_logup_table, random
                           ``cmd_ready`` and ``ready``, a slow W, the
                           multiplicity base near a 4 KiB boundary, a write
                           error, and stop and reset in mid-stream, against
                           ``t_i`` and ``S_i`` in the extension.
``desc_logup``             On the build with ``LOGUP``: every new reason at its
                           offset, ranked against lower reasons of the same
                           descriptor, coefficients ``p - 1`` and ``p``, jobs and
                           result slots numbered from offset 2, overflow and
                           exact fill, the ID bit and a read error on the first
                           entry.
``desc_logup_off``         The same cases on the default build: reason 13 at
                           offset 0 and reason 16 for a stray challenge.
``desc_logup_random``      Random rings mixing trace and logUp batches with
                           faults and run-pass errors.
``desc_logup_batches``     The ``desc_batches`` sequence on the build with
                           ``LOGUP``.
``decomp_logup``           SHA-256 logUp passes at full rate and under random
                           backpressure on both lookup outputs, with stop and
                           reset mid-pass, trace passes between and empty
                           batches: every lookup group toward gw_mult also goes
                           to gw_logup with its slot, row end and batch end,
                           and no cell group goes to gw_tile.
``decomp_logup_keccak``    The same for Keccak rows.
``decomp_logup_rmd``       The same for RIPEMD-160 rows.
``mult_logup``             logUp passes in both encodings with random lookups
                           and count sinks that are always ready, ready one cycle
                           in four and random: every count once, in order, as
                           ``c R mod p``, no table beat, and table batches
                           between.
``mult_logup_stop``        Stop and reset before and during the count stream,
                           each followed by a table batch and a logUp pass with
                           exact counts.
``fenc_logup``             gw_fenc's multiply-reduce on the counts of logUp
                           passes in both encodings.
=========================  ======================================================

Top-level tests
~~~~~~~~~~~~~~~

The ``top_log_*`` tests run on the build with every path and ``LOGUP``, so
that trace and logUp batches of every hash meet in one instance, except
where a row names another build. Each checks the trace pass and the logUp
pass as above, and every error case is followed by good batches checked the
same way.

==================================  ===========================================================
test                                what it checks
==================================  ===========================================================
``top_log_accept``,                 Random batches of 1 to 200 SHA-256 messages of 0 to 4 KiB,
``top_log_accept_mont``             canonical and Montgomery, each as a trace pass and a logUp
                                    pass with a random challenge.
``top_log_keccak``,                 logUp passes of Keccak-256, SHA3-256 and RIPEMD-160 batches,
``top_log_rmd``                     with continuations in the RIPEMD-160 ones.
``top_log_lengths``                 Messages of 0, 55, 56, 63 and 64 bytes, alone and in one
                                    batch.
``top_log_page_cross``              A source range crossing a 4 KiB page at an odd address.
``top_log_continuation``            Continuations mixed with messages.
``top_log_exact_fill``              Batches that fill their height exactly, with no padding
                                    row and so no head, and with one and with 7 padding rows.
``top_log_empty``                   A logUp batch with no entries (count 3).
``top_log_keep``                    Three logUp batches with one challenge and encoding. Only
                                    the first builds, which the test reads from the batch
                                    times, and all three are checked in full.
``top_log_change``                  A logUp batch with a changed challenge, and one that
                                    changes only ``α0``, each building.
``top_log_encoding``                The same challenge in canonical and then Montgomery
                                    encoding, and back. Each change builds.
``top_log_abort_build``,            An abort during the build, and one in the helper rows of a
``top_log_abort_pass``              logUp pass while 32 write bursts are outstanding. Both
                                    end aborted, and the next logUp batch with the same
                                    challenge builds after the first and not after the second.
``top_log_errors_build``,           SLVERR and DECERR at random read beats and B responses
``top_log_errors_pass``             during the build and in the middle of a logUp pass, table
                                    bursts included.
``top_log_desc_err``                SLVERR on the run pass's read of the last entry's
                                    descriptor (offset 4) while the build runs, then an abort
                                    3,000 cycles later. Status 1 at offset 4 within 2,000
                                    cycles of the R beat, and the next logUp batch with the
                                    same challenge builds.
``top_log_reset_build``,            A reset during the build and one in the middle of a logUp
``top_log_reset_pass``              pass, each with the memory model's port reset alongside and
                                    a register access in the first cycle after it. The next
                                    logUp batch builds.
``top_log_trace_between``           A trace batch after an aborted build, then a logUp batch
                                    with the old challenge, which must build again.
``top_log_two_instances``           Two instances on one memory with different challenges,
                                    logUp and trace batches interleaved, one aborted during a
                                    build while the other runs. Neither writes into the
                                    other's regions.
``top_log_malformed``               Every reason 13 to 18 in a batch of its own, each
                                    followed by a good logUp batch. Then a logUp batch with
                                    another challenge that fails its check pass at a later
                                    descriptor, between two with the same challenge. The
                                    third must not build.
``top_log_not_built``               On the default build, a logUp batch-start is reason 13 at
                                    offset 0 and a challenge in a trace batch reason 16, and
                                    the batch behind each runs. ``ID.LOGUP`` reads 0 there
                                    and 1 on the builds with the path.
``top_log_latency``,                The targets of Performance (logUp passes).
``top_log_latency_mont``,
``top_log_build``,
``top_log_rate``,
``top_log_rate_kec``,
``top_log_rate_rmd``
==================================  ===========================================================

Cover points
~~~~~~~~~~~~

=============================  =====================================================
cover point                    covers
=============================  =====================================================
``cp_log_hash``                A logUp pass in each hash.
``cp_log_encoding``            A logUp pass in each encoding.
``cp_log_build``               A build that runs to its end.
``cp_log_reuse``               A logUp batch that skips the build.
``cp_log_build_encoding``      A build forced by an encoding change alone.
``cp_log_stop_build``          Batch stop during a build.
``cp_log_reset_build``         A reset during a build.
``cp_log_reason``              Each malformed reason 13 to 18.
``cp_log_empty``               A logUp batch with no entries.
``cp_log_exact_fill``          A logUp batch with no padding row.
``cp_log_short_head``          A logUp batch with 1 to 7 padding rows.
``cp_log_merge``               Lanes of one beat sharing a read.
``cp_log_bank_conflict``       All four lanes of a beat sent to one bank.
``cp_log_inflight_3``          Three beats in flight.
``cp_log_queue_full``          A beat held back by a full bank queue.
``cp_log_side_buffer``         The table-side buffer holding two bursts.
``cp_log_side_split``          A table burst cut at 4 KiB.
=============================  =====================================================

The coverage run adds the build with every path and ``LOGUP``, and these
cover points join those of Coverage. The lines that the logUp path adds get
their own draw of 12 mutants, as the Keccak and RIPEMD-160 paths did, with
the unit tests above as their tests.

Corner cases
------------

=====================================  ===============================================================
test                                   case
=====================================  ===============================================================
``top_lengths``                        Messages of 0, 55, 56, 63 and 64 bytes, alone and in one batch.
``top_page_cross``                     A message range that crosses a 4 KiB page at an odd address.
``top_exact_fill``,                    Batches that exactly fill their height (130 and 1,040 rows),
``top_exact_fill_col``                 in row-major and column-major.
``top_one_pad_row``                    A batch that leaves exactly one padding row.
``top_continuation``                   Continuation entries mixed with full messages.
``top_abort``                          An abort while 32 write bursts are outstanding, then batches
                                       in other fields (also ``top_abort_outstanding_field``).
``top_empty``                          A batch with no entries.
``top_back_to_back``                   Two batches posted with one doorbell.
``top_doorbell_in_fetch``              A second doorbell four cycles after the first, while the
                                       first batch's descriptor line is still being read.
``top_ring_wrap``                      Batches of 3 to 6 descriptors in an 8-entry ring, each on its
                                       own doorbell, so lines are cut at the ring's end and the head
                                       wraps.
``top_search_tail_halt``               A batch whose batch-end is an undefined type with nothing
                                       behind it. The search reaches ``DRING_TAIL`` and halts the
                                       ring, and the host restarts it for a good batch.
``top_irq_clear``                      ``IRQ_STATUS`` and ``ERR_LOG`` clears swept over the cycles
                                       around the posting of a malformed batch's record. A clear that
                                       meets the set leaves the bits set.
``top_first_cycle``                    A register access in the first cycle after reset.
``top_reset_mid``,                     A reset in mid-traffic, with the memory model's port reset
``top_reset_traffic``                  alongside, then a good batch. The second waits for read and
                                       write bursts outstanding together.
``top_reset_pins``                     A reset while an AR, an AW and a W beat each wait on the pins
                                       with their READY held low, with the memory model's port reset
                                       alongside, then good batches in BabyBear and Goldilocks. Every
                                       VALID and READY output must be low from the first cycle of the
                                       reset on.
``top_reset_regs``                     Reset values, partial strobes and unmapped offsets.
``top_dr16_digest_wait``,              Back-to-back short messages (two 55-byte messages alone, then
``top_dr16_digest_wait_goldilocks``    runs of 0 to 119 bytes) and continuations right after messages,
                                       in row-major BabyBear and Goldilocks, with the trace on a 4 KiB
                                       boundary so that most bursts at an entry boundary carry the end
                                       of one entry and row 0 of the next. B comes 800 to 1,000 cycles
                                       after AW, so 32 write bursts are outstanding. The test prints the
                                       joining bursts and fails when there are none or when 32 bursts
                                       were never outstanding.
``top_dr17_desc_interleave``           Three batches of 18 to 25 entries behind one doorbell, with
                                       messages of about 4 KiB and of 0 to 100 bytes interleaved at odd
                                       byte offsets. R comes 1 to 300 cycles after AR, W is ready half
                                       the time and B comes 50 to 600 cycles after AW, so the datapath
                                       backs up while the run pass reads descriptor lines. The test
                                       fails unless descriptor lines are read between the message reads
                                       of a batch.
``top_dr17_desc_outstanding``          Four batches of 18 to 25 entries: messages of about 4 KiB, of
                                       500 to 1,500 bytes and of 0 to 100 bytes interleaved at odd
                                       byte offsets, and runs of 8 to 18 continuations at odd offsets
                                       that cross descriptor lines. The later batches are posted
                                       while the first runs. Data bursts get 150 to
                                       400 cycles of R latency and descriptor lines 1 to 20. The
                                       harness counts every descriptor AR accepted while a message or
                                       continuation data burst is outstanding (AR accepted, last R
                                       beat not yet received), split by kind, and the test fails when
                                       there is none. ``+pattern`` and ``+msg_delay`` change the
                                       batches and the data latency.
``top_abort_sweep``,                   An abort swept one cycle at a time over the first 360 cycles
``top_abort_sweep_random``             after the doorbell: before the batch-start is read, through the
                                       check pass and into the first trace beats. A point must end
                                       with status 0 when its ``CTRL`` write completes before the AR
                                       handshake of the batch-start's read, and with status 5 when it
                                       completes in that cycle or later. With a fixed memory latency
                                       the status must change once, from 0 to 5. No point may halt the
                                       ring, and every batch is checked in full. The random variant
                                       sweeps 160 points with random delays.
``top_ring_full``,                     Batches whose count equals the descriptor ring's size, posted
``top_ring_full_two``                  into an empty ring so that it is full, in rings of 8 and 2
                                       entries, from index 0 and across the ring's end.
``top_ring_max``                       Batches across the end of a 65,536-entry ring with the wrap
                                       bit clear and set, and a count one short there.
``top_read_ranges``,                   Every AR beat is checked against the posted descriptor entries
``top_read_ranges_ring8``              and the beats that hold a byte of a message, of a
                                       continuation's blocks or of its chaining state, in rings of 32
                                       and 8 entries.
``top_read_outstanding``               Two messages of up to 1,800 bytes on the fixed-latency memory
                                       model. The test fails unless 8 reads were outstanding.
``top_write_outstanding``,             Two messages of up to 1,800 bytes in row-major BabyBear and
``top_write_outstanding_goldilocks``   Goldilocks, with B 100 to 120 cycles after AW. That is too soon
                                       for B latency alone to keep 32 bursts outstanding, so the test
                                       fails unless the trace AWs run ahead of their data up to the
                                       writer's limit. The test prints the most bursts outstanding.
``top_shapes_col``,                    One message of 0 to 12 blocks under each padding count that
``top_shapes_col_koalabear_mont``,     gives the last tile every row count mod 16, with and without
``top_shapes_col_goldilocks``,         padding-only tiles, in column-major BabyBear, KoalaBear
``top_shapes_row_goldilocks``          Montgomery and Goldilocks, and around the 18 held-back padding
                                       rows in row-major Goldilocks.
``top_hold_channels``,                 AWREADY or WREADY held low for 5,000 cycles at a random point
``top_hold_channels_col_goldilocks``,  of a batch, half of the holds with an abort inside them, each
``top_hold_channels_mont``             followed by a good batch.
``top_dr21_abort_wready``,             An abort written while 32 write bursts are outstanding and
``top_dr21_abort_wready_col``,         WREADY is held low. B is held from a chosen W beat on, WREADY
``top_dr21_abort_wready_wvalid``,      from the 32nd outstanding burst until 500 cycles after the
``top_dr21_abort_wready_berror``,      abort's write handshake, and B again 100 cycles longer, so the
``top_dr21_abort_wready_sweep``,       abort meets W beats that are owed. The batch must end aborted,
``top_dr21_abort_wready_sweep_col``    and a Goldilocks batch behind it under the same doorbell must
                                       match in full. The base run aborts near the start of a
                                       row-major BabyBear batch's writes, ``_col`` in the real tiles
                                       of a column-major one, ``_wvalid`` in the real rows with a W
                                       beat waiting on the pins (the test fails when there is none),
                                       and ``_berror`` right after a batch that ended with an error B.
                                       The ``_sweep`` runs repeat the case six times at random W
                                       beats, in BabyBear canonical and KoalaBear Montgomery, in
                                       row-major and column-major layout. Each run prints the W beats
                                       owed at every abort and how many went out with WSTRB zero.
``top_kec_result_hold``,               Six short messages and one of two blocks, with WREADY held low
``top_kec_result_hold_col``            from the AW of every result slot for 3,000 cycles (6,000 in
                                       ``_col``), so each digest waits in gw_result while the next
                                       entry's rows queue behind its W beat. Keccak-256 in row-major
                                       BabyBear and SHA3-256 in column-major Goldilocks. Every slot
                                       must carry its own digest, and the test fails unless every
                                       slot's W beat came at least the hold after its AW.
``top_layout_switch``                  Sixteen good batches, each on its own doorbell, whose layout
                                       changes every batch, through every field and both encodings.
                                       Four of them are a column-major Goldilocks batch followed by a
                                       row-major one.
=====================================  ===============================================================

Rate measurements
-----------------

These tests measure rates that no target binds, on the fixed-latency memory
model, and check every batch like the acceptance tests. Each prints its
figures, and a line beginning ``figure:`` sums them up. The figures are in
Performance (Rates outside the targets).

=========================  ===============================================================
test                       what it measures
=========================  ===============================================================
``top_rate_col_pad``       Column-major BabyBear batches of one 55-byte message whose
                           padding-only tiles hold 1 to 8, 9, 12, 16, 17, 24, 40 and 100
                           rows, then a 64 KiB message with 8. It prints the W occupancy
                           over the padding-only rows, over their short last tile and over
                           the batch, and checks that the region has 392 beats for every 8
                           rows. It fails when the 64 KiB batch is under the column-major
                           target of 80%.
``top_rate_read``          128 blocks of random bytes in row-major BabyBear as one message,
                           as continuation entries of 16 and of one block whose chaining
                           states continue the hash, and as one-block messages of 55 bytes,
                           each batch exactly as high as its real rows. It prints the
                           cycles from doorbell to completion over the write beats, the W
                           occupancy, the R busy fraction and the reads by kind, and fails
                           on a message or chaining-state burst over 7 beats.
``top_rate_skew``          128 one-block continuation entries in row-major BabyBear with
                           random content, then with a chaining state and ``W[0..15]``
                           chosen so that the lookup groups whose keys come from the
                           working state send as many distinct indices as they can to
                           counter bank 0. It prints the W occupancy of both and how hard
                           bank 0 is hit, and fails when the chosen content does not hit
                           it harder than random content.
=========================  ===============================================================

Error injection
---------------

Besides the random tests, each error path has a directed test.

=======================================  ===============================================================
test                                     case
=======================================  ===============================================================
``top_read_error``                       SLVERR on a message beat in mid-block and on a chaining state,
                                         each followed by a good batch.
``top_write_error``                      Error B on a trace burst and on a table burst, each followed
                                         by a good batch.
``top_start_error``                      SLVERR on the batch-start beat, once (the re-read succeeds) and
                                         twice (the ring halts and is restarted).
``top_malformed``                        Goldilocks with Montgomery, a reserved bit, a count one short
                                         and one long, a height below 64, an overflow, a chaining state
                                         in the result region and a short column stride, each followed
                                         by a good batch.
``top_skip_cases``                       An undefined type where the batch-end should be, a count that
                                         reaches the next batch's batch-end, a count one short and one
                                         long. The next batch runs in every case.
``top_abort_commit``                     Aborts around the completion request and during the record's
                                         write, swept over the cycles around the last B.
``top_abort_check``                      Aborts swept over the check pass of a 12-descriptor batch whose
                                         descriptor lines come 200 cycles after their AR, from before
                                         the batch-start's AR into the run pass, one batch per point
                                         with a good batch after each aborted one. Then three check
                                         passes that wait for the doorbell are aborted (see below).
``top_abort_error``                      An abort against a read error on a message beat and against an
                                         error B on a trace burst, swept from 24 cycles before the
                                         error's handshake to 6 after (see below).
``top_two_faults``                       Two faults in one batch: read errors on two messages, a
                                         chaining state and a later message, a read error before an
                                         error B and the reverse, a descriptor read error or a message
                                         read error together with a reserved bit later or earlier in
                                         the ring. Then failed batches back to back under one doorbell
                                         (read error then write error, malformed then malformed, write
                                         error then chaining state read error, run pass descriptor read
                                         error then message read error, abort then overflow). A good
                                         batch follows each case.
``top_record_error``                     An error B on the completion record, then restart and a good
                                         batch.
``top_cring_full``                       A host that reads completions slowly. No record is overwritten.
``top_errors_random_desc_read``          Read errors on a random descriptor beat of a batch of up to 20
                                         entries in a 32-entry ring: once in the check pass, once in the
                                         run pass re-read of an entry's descriptor, and on every read, so
                                         that the search halts the ring with ``DRING_HEAD`` at the
                                         batch-start and the host restarts it there.
``top_errors_random_check``              Rows over the height at a random entry, and random malformed
                                         descriptors: no batch-start at the head, an undefined type, a
                                         count one short and one above the ring size, a height below 64,
                                         a batch-end inside the batch, an oversized entry, a short column
                                         stride and a message where the batch-end belongs.
``top_errors_random_chain``              Read errors on a continuation's chaining state and on message
                                         data beats.
``top_chain_region_edges``               Chaining states around a result region that crosses a 2 MiB
                                         boundary, where slot numbers wrap in their low 16 bits: inside
                                         the region (reason 8), one slot before and after it, and 2 MiB
                                         further.
``top_desc_page_split``                  A descriptor ring straddling a 4 KiB page, so a line is read as
                                         two bursts. Read errors on descriptors of the second burst in
                                         the check pass and in the run pass re-read, each followed by a
                                         good batch, with ``DRING_HEAD`` checked against the model.
``top_errors_random_col``,               The random error rounds (message read errors, error B,
``top_errors_random_col_goldilocks``     aborts and reserved bits) in column-major BabyBear and
                                         Goldilocks.
``top_errors_random_abort_mont``,        Aborts and error B only, with the abort placed anywhere up to
``top_errors_random_abort_col``,         40 beats before the end of the batch, so that it also meets
``top_errors_random_abort_goldilocks``   the held-back padding rows, the count encoding pass and the
                                         table flush. Row-major Montgomery, column-major KoalaBear
                                         Montgomery and row-major Goldilocks.
``top_read_error_beats``,                SLVERR and DECERR on one message beat at a time: the first
``top_kec_read_error_beats``             beat, the last of the first burst, the first of the second and
                                         the last two, at source offsets 0, 1, 29 and 70 bytes before a
                                         page end, so that the aligner holds bytes of the faulty beat.
                                         The record must name that beat and its response, and a good
                                         batch follows each case. The test fails unless some faulty
                                         beat opened a burst and some closed one inside the message.
                                         The Keccak build runs the cases in Keccak-256, SHA3-256 and
                                         SHA-256 by turns.
``top_desc_err_abort``                   SLVERR on the run pass's read of the last entry's descriptor
                                         (offset 5) of a batch of five SHA-256 messages, then an abort
                                         3,000 cycles later. The record and ``ERR_LOG`` must carry
                                         status 1 at offset 5, and the record must come within 2,000
                                         cycles of the R beat, which covers the drain of the transfers
                                         in flight at the stop.
``top_desc_err_werr``                    The same read error, with an error B on the batch's first trace
                                         burst held back until after the R beat. Status 1 at offset 5
                                         still, within the same 2,000 cycles.
``top_malformed_rank``                   Descriptors with a count fault from their place and a lower
                                         fault of their own (a batch-start or batch-end inside the batch,
                                         an entry where the batch-end belongs). The lower reason is
                                         reported, and the search resumes as the model predicts.
=======================================  ===============================================================

Each ``top_errors_random`` run checks ``DRING_HEAD`` and ``STATUS.HALTED``
against the model once the instance is idle after every error round. The
tests of error combinations check them after every case too, and
``CNT_BLOCKS`` at the end, between the blocks of the good batches and that
plus every block the failed batches could have hashed.

Which cycle counts
~~~~~~~~~~~~~~~~~~

The specification says that the first error of a batch decides its status
and that an abort meeting a read or write error in the same cycle is dropped.
It does not say at which point the cycles are compared, and it leaves the
time from the ``CTRL`` write to the stop open. We read it at the ports, as
follows. An abort happens in the cycle of its AXI4-Lite write handshake (the
later of AW and W), a read error in the cycle of the failing R beat's
handshake and a write error in the cycle of the failing B's handshake. A
batch is running from the AR handshake of the read that carries its
batch-start, as the Abort section of the specification gives it.

* ``top_abort_error`` holds the failing R beat or B and releases it, so that
  the abort's handshake A falls from 24 cycles before to 6 cycles after the
  error's handshake E. From A = E on, the record must carry the error with
  its own response and address. Before E both outcomes are allowed, because
  the stop may lag the write, but the abort must win at some point of the
  sweep and never again once the error has won at an earlier A.
* ``top_abort_check`` requires status 0 for an abort written before the
  batch-start's AR and status 5 for one written in that AR's cycle or later.
  Where the burst that carries the batch-start ends at a 4 KiB boundary, the
  read may have a second AR that the test does not single out, so there
  either outcome is allowed up to the batch-start's R beat. A later abort may
  never be the one without effect.
* An abort while the check pass waits for the doorbell ends the batch with
  status 5 and nothing written but the record. The count was never
  confirmed, so the search starts at the batch-start plus one, reaches
  ``DRING_TAIL`` and halts the ring with ``DRING_HEAD`` at the tail. The host
  then posts the rest of the batch, writes ``DRING_HEAD`` back to the
  batch-start and restarts, and the batch must run in full.
* Two faults in one batch follow the check pass first. Within the check pass
  the first fault in ring order is reported, whether it is a read error or a
  malformed descriptor, and a fault the check pass finds wins over any read
  error of the run pass. In the run pass the first error response on the
  ports is reported. ``ERR_LOG`` keeps the first failed batch's error when a
  second batch fails before it is cleared.

Formal proofs
-------------

``make formal`` runs the SymbiYosys proofs in ``formal/``. Every task of every
``.sby`` file is a job of its own (a file without tasks is one job), the tasks
are found with ``sby --dumptasks``, and at most ``JOBS`` jobs run at once,
which is the number of cores unless set. Each job works in
``build/formal/<run>_<task>`` and prints one line with its result, its run
time and the status sby gave it. A job passes only when sby reports PASS, and
a fail, an error, a time-out or an undecided proof fails it. A passing bounded
run (a ``bmc`` task) is printed as ``BOUNDED`` with its depth and a passing
cover run as ``COVERED``, and neither counts as a proof. The target ends with
``proofs: N of M passed`` and fails when any job did not pass or none ran.

Each ``.sby`` file sets a time-out, 40 minutes for gw_mult and 20 for
gw_wdma, and a task that reaches it fails. The limits sit far above the run
times on an idle machine, because the solvers slow down much more than the
load alone would suggest when the machine is shared. With about two jobs a
core, the ``lanes`` task took 23 and 27 minutes. With over three jobs a
core it ran past 40 minutes, and the gw_wdma ``prove`` task took about six.

Each property is also written as a concurrent assertion in the unit's checker
module and runs in every simulation of both builds. Both proofs close by
k-induction, and the gw_mult proof runs one task per build.

=================  =========  =================================================
run                unit       property
=================  =========  =================================================
``formal_mult``    gw_mult    No increment is lost or duplicated. After the
                              flush, each entry equals the number of events
                              offered for its index, whatever the order, bank
                              conflicts and merges.
``formal_wdma``    gw_wdma    ``done`` never comes before the last B of its
                              command, and every AW gets exactly ``awlen + 1``
                              W beats.
=================  =========  =================================================

The gw_mult proof
~~~~~~~~~~~~~~~~~

The proof follows one entry of the table, which the solver picks freely
among all 824, so one task covers every entry of every bank. The harness
counts the entry's events as they are taken, and at the flush the entry's
cell must equal that count, plus one in Montgomery mode because a stand-in
for the multiply-reduce adds one. Events, field, encoding, batch stop and
every ready are free inputs. The register file model stores only the
tracked line of each bank and returns free data for any other line, which
is safe because the counters never act on the data they hold.

============  ===========  ====================================================
task          lane depth   build
============  ===========  ====================================================
``default``   0            Default build, in which lanes go straight to the
                           bank queues.
``lanes``     4            Keccak build, as gw_top sets ``LANE_DEPTH``.
============  ===========  ====================================================

Both tasks run at full size. gw_mult is written for eight lanes, eight banks
and 32-bit counts from the package, and shrinking any of them would change
the logic under proof, so we keep the sizes and close the proof with
invariants instead. The lanes task proves the shipped depth of four, which
includes every age relation between entries and the full lane buffer that
holds the group buffer back.

The invariants are 1-inductive. Most tie the batch state to the flush and
encoding positions. The count is kept as a chain of running totals, two
links per lane, from the increments granted to the tracked bank's read stage
up to those that left the group buffer. For each lane one link exceeds the
one below it by what the lane holds in its queue at the tracked bank, and
the next by what it holds in its lane buffer, so each induction step adds up
the terms of one stage only. A single sum over all lanes changes in several
lanes in the same cycle, and the solver takes many minutes to step it.

The base case runs four cycles. Besides reset, the harness may start warm in
two states that a run from reset reaches: idle after the clearing pass, and
at the end of a drain with the tracked count in its bank. The warm starts do
not weaken the proof, because a run from reset is still one of the starts.
They let a short base case reach the counting and the flush, which lie more
than 103 cycles after reset, so a fault there fails the task with a trace
rather than only breaking the induction.

The gw_wdma proof
~~~~~~~~~~~~~~~~~

gw_wdma has no size parameters, so we prove it at full size: 32 bursts
outstanding, bursts of up to 16 beats, 4 KiB pages, four sources and 32-bit
command lengths. The sources and the AXI slave are free inputs. The solver
picks one AW freely and the harness checks that AW's W beats and the
``done`` after its B, so the result holds for every AW. The ``prove`` task
closes by 1-induction, the ``cover`` task shows that every check is reached,
and the ``bmc`` task is described under deliberate test bugs below.

====================  ===============================  ===========================================
proof property        checker assertion                meaning
====================  ===============================  ===========================================
a_w_after_aw          a_w_after_aw                     W beats only for accepted AWs
a_wlast_exact         a_wlast_exact                    WLAST exactly on beat ``awlen + 1``
a_outstanding         a_outstanding_limit              at most 32 bursts outstanding
a_done_after_last_b   a_done_after_last_b              ``done`` only in the cycle after a B
a_done_exact          a_done_after_last_b,             after each B, exactly the ``done`` its
                      a_done_on_time                   command calls for
a_aw_in_cmd           a_aw_in_cmd                      every AW lies inside an open command of its
                                                       source
a_open_bound          a_open_bound                     at most two commands per source with bursts
                                                       not yet accepted
a_aw_fields           a_aw_fields                      legal AW fields, no burst across a page
====================  ===============================  ===========================================

The harness holds the sources to what the specification requires of them (a
result slot and the completion record are one beat, the table at most 206
beats) and adds one restriction that the checker does not have. Each source
writes in its own quarter of the 48-bit address space, so the harness can
tell the sources apart by address alone. gw_wdma sees an address only as a
page offset and a page number that it steps by one, so the restriction leaves
out just a command that runs over a quarter boundary, and that is an
ordinary page step whose carry reaches the top two bits.

The induction needs invariants on the queues, the W skid, the cutters and the
AW register, written on internal signals. They serve the proof and are not
properties of the unit, so the checker does not repeat them.

Deliberate test bugs
~~~~~~~~~~~~~~~~~~~~

To show that each proof can fail, ``make formal-bugs`` applies deliberate
test bugs to copies of the tree and runs one proof task on each copy
(``build/formal_bugs/<name>``). These bugs are test inputs only. They exist
as patches in ``formal/bugs/``, listed in ``formal/bugs/bugs.tsv``, and are
never part of the product. A bug counts as caught only when sby fails the
task with a counterexample trace. A patch that does not apply, an error, a
time-out or a pass is a miss, and the target fails unless every bug is
caught.

A 1-induction proof of a faulty design fails in its induction step, from a
state that need not be reachable, and sby reports that as undecided. The
gw_wdma bugs therefore run the ``bmc`` task, which checks the same targets
from reset without the invariants, so the trace ends at the property that
breaks. Its depth of eight cycles reaches both gw_wdma bugs, which fail at
cycles 5 and 7. The gw_mult tasks need no such companion, because
their warm starts bring the base case to the counting and the flush, where
both gw_mult bugs fail a proof property with a trace.

==========================================  =============================  =====================================
bug                                         patch                          proof task that caught it
==========================================  =============================  =====================================
``done`` raised one B early                 ``wdma_done_early.patch``      ``formal_wdma`` ``bmc``
                                                                           (a_done_exact)
W burst one beat short of its AW's length   ``wdma_w_short.patch``         ``formal_wdma`` ``bmc``
                                                                           (a_wlast_exact)
increment dropped in the coalescing buffer  ``mult_drop_increment.patch``  ``formal_mult`` ``lanes``
                                                                           (i_merge)
flushed line not zeroed, counted again      ``mult_double_flush.patch``    ``formal_mult`` ``default``
                                                                           (i_flush_before)
==========================================  =============================  =====================================

The early ``done`` comes from reading the B queue one entry ahead, so the B
before a command's last burst reports that burst's last flag. The short burst
comes from ending the beat count one beat before the queued length.

Coverage
--------

``make coverage`` builds the seven harness builds with line and user
coverage (``top1`` and ``top2`` of the default build, ``topk1`` and
``topk2`` with the Keccak path, ``topr1`` with the RIPEMD-160 path, and
``topf1`` and ``topf2`` with both) and runs every top-level test on its own
build and seed, the SHA-256, Keccak and RIPEMD-160 tests alike. We merge the
data of all runs before taking the figures, so a line of a shared unit
counts when any build reaches it. The occupancy tests are left out because they add millions
of cycles and no new logic. The known failures are left out too, since a run
that did not pass should not count, and the target prints their names.

The merged data must reach 90% of the RTL's lines and branches and must hit
every cover point below. Each exclusion in ``dv/coverage/exclusions.txt``
carries a written reason, and an entry that excludes nothing fails the run.
A file of the RTL list without any coverage point also fails the run, unless
it is listed there as one that has none. That holds for the package,
``gw_top`` and ``gw_tile_bank``, which contain no procedural code, and for
``gw_ram_sp``, which builds only macros inside ``gw_top``.

=========================  =====================================================
cover point                covers
=========================  =====================================================
``cp_len_edge``            Each of the message lengths 0, 55, 56, 63 and 64.
``cp_page_cross_odd``      A message range crossing 4 KiB at an odd address.
``cp_exact_fill``          A batch whose real rows equal its height.
``cp_one_pad_row``         A batch with exactly one padding row.
``cp_short_tail``          A row-major batch with fewer than 18 padding rows.
``cp_short_tile``          A column-major batch with a short last tile.
``cp_empty_batch``         A batch with no entries.
``cp_cont_after_msg``      A continuation entry right after a message entry.
``cp_hash_batch``          A batch run in each hash (SHA-256, Keccak-256,
                           SHA3-256 and RIPEMD-160).
``cp_hash_switch``         A batch of the Keccak path started right after a
                           SHA-256 batch, and the other way round, and a
                           RIPEMD-160 batch right after a SHA-256 batch and
                           a Keccak batch, and each of them right after a
                           RIPEMD-160 batch.
``cp_rmd_len_edge``        Each of the message lengths 0, 55, 56, 63 and 64 in
                           a RIPEMD-160 batch.
``cp_rmd_cont``            A continuation entry in a RIPEMD-160 batch.
``cp_rmd_exact_fill``      A RIPEMD-160 batch whose real rows equal its
                           height.
``cp_rmd_abort``           An abort while a RIPEMD-160 batch is writing rows.
``cp_kec_pad_shared``      A last Keccak block whose byte 135 holds both the
                           domain byte and the final bit (0x81 and 0x86).
``cp_kec_pad_alone``       A Keccak message of a non-zero multiple of 136
                           bytes, so its last block holds padding alone.
``cp_kec_empty``           An empty message in Keccak-256 and in SHA3-256.
``cp_kec_exact_fill``      A Keccak batch whose real rows equal its height.
``cp_kec_abort_rounds``    An abort while ``gw_keccak`` is in the rounds of a
                           permutation.
``cp_field_enc_layout``    Every valid field, encoding and layout combination.
``cp_rd_outstanding_8``    Eight read bursts outstanding.
``cp_wr_outstanding_32``   Thirty-two write bursts outstanding.
``cp_abort_at_32``         An abort while 32 write bursts are outstanding.
``cp_stop_zero_strobe``    A W beat sent with zero strobes during batch stop.
``cp_abort_commit``        An abort in the cycle of the completion request.
``cp_status``              A completion record with each status 0 to 5.
``cp_malformed_reason``    Each malformed reason 1 to 9, 11 and 12. Reason 10
                           is never reported, and ``gw_cover`` asserts so in
                           every top-level simulation.
``cp_skip_by_count``       The next batch found by the count after an error.
``cp_search_start``        The forward search stopping at a batch-start.
``cp_search_end``          The forward search stopping at a batch-end.
``cp_search_tail_halt``    The forward search reaching the tail and halting.
``cp_start_reread``        An unreadable batch-start read again, both outcomes.
``cp_cpl_write_error``     An error B on a completion record.
``cp_cring_full``          A batch held back for a free completion slot.
``cp_ring_wrap``           Both rings wrapping, with the phase bit toggling.
``cp_line_cut``            A descriptor line cut at the tail and at the ring end.
``cp_doorbell_in_fetch``   A doorbell during a descriptor fetch.
``cp_axil_same_cycle``     A register read and write in the same cycle.
``cp_irq_set_clear``       An ``IRQ_STATUS`` clear meeting a set of the same bit.
``cp_errlog_set_clear``    An ``ERR_LOG`` clear meeting a new error.
``cp_first_cycle``         A register access in the first cycle after reset.
``cp_reset_traffic``       A reset with bursts outstanding on both masters.
``cp_bank_conflict``       All eight lanes of a group sent to one counter bank.
``cp_merge``               Same-index events merged within a group.
``cp_forward``             An increment to an address already in a bank's adder
                           pipeline. No cover property exists for it, because
                           gw_cover does not see the bank internals, and it is
                           not counted by the report. ``mult_counts`` drives
                           the forwarding window on purpose.
``cp_fenc_s_zero``         The ``s = 0`` case of both closed forms.
``cp_two_instances``       Batches of two instances interleaved on one memory.
                           No cover property exists for it, because gw_cover
                           is bound inside one instance, and it is not counted
                           by the report. ``top_two_instances`` and
                           ``top_kec_two_hashes`` run it.
=========================  =====================================================

The bound checkers have cover properties of their own, which the report does
not count. Two of them are hit only by their unit testbenches, because gw_top
cannot reach either case, and gw_cover asserts in every top-level simulation
of every build that the case never happens.

``c_msg_err`` of gw_rdma wants a message word with its error flag taken by
gw_pad. A faulty message beat raises ``rd_err`` one cycle after its R
handshake, and gw_desc raises batch stop one cycle later. The beat is written
into the read buffer in its handshake cycle, so it sits on the read port two
cycles after the handshake at the earliest. Stop clears the read port and the
aligner's output in that cycle, so no word holding a byte of the beat is ever
offered. ``a_no_msg_err`` checks the stronger form on gw_top's ``msg``
interface: ``msg.valid`` is never high with ``msg.err``. ``rdma_errors`` hits
the cover, since its testbench does not stop on a read error.
``top_read_error_beats`` and ``top_kec_read_error_beats`` come closest in
gw_top.

``c_digest_wait`` of gw_keccak wants a digest lane held back by gw_result.
gw_keccak starts the handover of a digest with the final control group of the
entry's last block, and from then on it waits whenever gw_result's ready was
low in the cycle before. gw_result drops that ready only while it holds the
digest before, until gw_wdma has taken its one W beat. The result command gets
the first free AW, so only the trace bursts already announced, at most 32 of
them, go out on W ahead of that beat. The next digest needs a whole block of
the next entry (170 rows, or 266,560 bytes of trace in BabyBear), and far less
than that fits between gw_keccak and the W pins. ``a_no_digest_wait`` checks
this on gw_top's ``gop`` and ``kec_digest`` interfaces: from the final control
group of an entry's last block (``row`` 169 with ``last`` set) until the last
lane is taken, ``kec_digest.ready`` is high. The default build never sends a
group, so the assertion holds there trivially. ``keccak_batches`` and
``keccak_stop_round`` hit the cover, because their testbench drops the digest
ready at random. In gw_top, ``top_kec_result_hold`` holds each slot's W beat
for 3,000 cycles and still leaves gw_result empty long before the next digest.

Mutation run
------------

One-line RTL faults, drawn across the units with half in control logic (30
in the first draw, 12 more on the Keccak path and 12 on the lines that the
RIPEMD-160 path added or changed), are kept in one table with
the original line, the mutated line and the test that catches each. ``make
mutants`` applies each to a copy and runs that test. A mutant that survives gets a new test or is shown equivalent, and at
most two are waived, each with its reason.

A waived mutant is shown equivalent by eqy. ``bash dv/mutants/equiv.sh m09``
applies the row to a copy of its file and runs ``dv/mutants/m09.eqy``
against the unchanged unit. m09 changes only the reset value of gw_desc's
``drain_settled``, so the proof leaves that register unmatched and puts it in
the partition of the state register, where its reset value meets StIdle and
is never used.

m64 changes a tie-off in the branch of gw_round that a build without
``RIPEMD`` elaborates. There the carry-save load takes the tied signal only
in a RIPEMD-160 batch, which such a build never runs, and a build with
``RIPEMD`` does not elaborate the line, so no test can see it.
``dv/mutants/m64.eqy`` proves the default build's gw_round unchanged, with
the tie-off itself left unmatched. The RIPEMD-160 draw names the RIPEMD-160
unit tests (``core_rmd_rows``, ``core_rmd_sha``, ``pad_rmd_blocks``,
``decomp_rmd_rows`` and so on) in place of the units' usual tests, because
most of its lines work only in a RIPEMD-160 batch. m62's line now sits in
the branch that only a build without ``RIPEMD`` elaborates, where it picks
the SHA-256 record, so its row names ``core_rows``.

gw_mult's drain condition has no term for the lane buffers, and the
``lanes`` task proves that none is needed. An increment can wait in a lane
buffer while every bank is idle only in the cycle after it was loaded, and
the drain looks two cycles after the last group at the earliest, so no
simulation could tell such a term apart and we removed it instead of
keeping an untested one. ``a_drain_held`` asserts that the lane buffers are
empty whenever gw_mult drains with the group buffer empty and every bank
idle, and ``a_clean_held`` does the same for the clean counting state that
``empty`` reports. The induction rests on ``i_held_blocked``, by which a
lane that still holds an increment in the drain has another queued at some
bank. It also needs ``i_held_order``, because the age bits have no reset
and the step could otherwise start from a cycle of ages in which no entry
is oldest and the lane never moves. The checker runs the drain property as
``a_held_drain`` in every simulation.
