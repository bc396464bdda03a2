Design review
=============

The architecture plan was reviewed before design work by working concrete
cases through it, recomputing its budgets, and keeping only faults that could
be shown with a failing case. Each fault below changed the plan, and no
requirement was eased. DR-12 to DR-15 came from later cases, DR-16 and DR-17
from the rework of the units for area, DR-18 to DR-22 from the review of
the port rules and of the Keccak-256 and SHA3-256 path, DR-23 and DR-24
from the review of the RIPEMD-160 path, and DR-30 and DR-31 from a review
of the built design's error paths and layout constraints. They were reviewed
the same way. DR-25 to DR-29 came from the review of the logUp path and are
listed under logUp path below. The last column names the tests of ``make test`` and the make
targets that cover each fault.

.. list-table::
   :header-rows: 1
   :widths: 7 8 35 35 15

   * - id
     - severity
     - failing case
     - fix
     - covered by
   * - DR-01
     - high
     - An abort with 32 bursts outstanding while gw_fenc and the W skid still
       hold beats. gw_wdma finishes the issued bursts and the leftover beats
       become the first beats of the next batch, shifting its whole trace. A
       read error in mid-block leaves gw_pad's partial block to be completed
       by the next batch's bytes, and a B error during the table flush leaves
       a table beat that is never taken, so the clearing pass never ends.
     - Batch stop, a level held from the first error until the completion is
       posted. Every stage that holds batch data discards it and reports
       empty, and the completion waits for all of them.
     - ``top_abort`` (32 bursts outstanding, then KoalaBear Montgomery and
       Goldilocks batches), ``top_read_error`` (a message beat in mid-block
       and a chaining state, each followed by a good batch),
       ``top_write_error`` (a trace burst and a table burst),
       ``top_errors_random``, ``wdma_stop``
   * - DR-02
     - medium
     - A readable but malformed batch-start (Goldilocks with Montgomery)
       halts the ring, so the next batch never runs. A count one short makes
       the batch-end parse as a batch-start and posts a second completion. A
       count too long skips good batches.
     - Skip by count only when the descriptor at ``start + count - 1`` is a
       batch-end, otherwise search forward. An unreadable batch-start is read
       once more, and the ring halts only when that read or a search read
       fails.
     - ``top_malformed`` (Goldilocks with Montgomery, count one short and
       one long, each followed by a good batch), ``top_start_error`` (read
       error on the batch-start once and twice), ``desc_batches``
   * - DR-03
     - medium
     - An error B on a completion record. The pointer moves and the host
       reads the stale record of the ring's previous lap as a success. A
       retry rule would loop forever on DECERR.
     - The record's B is tracked on its own and the next batch waits for it.
       On an error the pointer stays, status 6 is logged, ERROR and HALT are
       set and the ring halts until restarted.
     - ``top_record_error``, ``desc_errors``
   * - DR-04
     - medium
     - One instance is reset in mid-burst on a shared fabric. Its owed W
       beats never come, and with no write ID the other instance's bursts
       wait forever. A register access accepted just before the reset never
       gets its response.
     - ``rst_n`` is a system reset, applied together with the instance's
       fabric port. Recovery without a reset is an abort and a ring restart,
       which drain every transfer.
     - ``top_reset_mid``, ``top_first_cycle``, ``top_two_instances``,
       ``top_reset_pins`` (reset with an AR, AW and W beat waiting on the
       pins)
   * - DR-05
     - high
     - gw_fenc built as eight 16 x 31 Montgomery multiply-reduce lanes costs
       22k to 31k cells, taking the instance to 62k to 72k.
     - Trace cells are below 2^16, so each lane uses the closed form. One
       pipelined multiply-reduce encodes the counts at the end of the batch.
     - ``fenc_cells``, ``fenc_redc``, ``make synth``
   * - DR-06
     - high
     - gw_mult accumulating encoded counts (modular adders, encoded
       increments, 64 queues) comes to about 11k cells, not 5.5k.
     - Counts are plain integers with plain adders, in one-entry queues per
       lane and bank. Encoding is the end-of-batch pass of DR-05. The budget
       is 7.5k.
     - ``mult_counts``, ``make formal`` (no lost or duplicated increment),
       ``make synth``
   * - DR-07
     - medium
     - A register loaded under an enable costs 2 cells, since the library has
       no enable flop. gw_desc's 8-descriptor line buffer alone is about 5.7k
       cells, and decomp, round, pad and sched are 5k over their plan.
     - gw_desc parses one descriptor beat at a time, gw_pad streams into
       gw_sched's window with no block copy, and the budget counts loaded
       flops at 2 cells.
     - ``make synth``. The flat total of the default build is under 50,000,
       and several units stay over their guides (see the README, Known
       issues).
   * - DR-08
     - medium
     - The counter clear after reset (about 130 cycles) holds the doorbell.
       A first batch rung 30 cycles after reset misses write beats + 300 by
       25 to 40 cycles.
     - The doorbell and every fetch run at once after reset. Only the
       counting of lookups waits for the 103-cycle clear.
     - ``top_latency``, run as the first batch after reset
   * - DR-09
     - medium
     - In column-major layout no column burst can start before tile 0 holds
       16 rows (about 830 cycles), so the latency case misses write beats +
       300 by about 950 cycles.
     - The target binds every layout. The whole batch is checked first, so
       the real-row total is known, and padding rows are written first (in
       column-major, the tiles that hold only padding).
     - ``top_latency``, ``top_latency_mont``, ``top_latency_col``,
       ``top_latency_col_mont``, ``top_latency_koalabear``,
       ``top_latency_goldilocks``, ``top_latency_col_goldilocks``
   * - DR-10
     - medium
     - With the height given as a log2, a batch that exactly fills its height
       cannot be built, because ``65 * blocks`` is never a power of two.
     - The height is a row count from 64 to 2^22. A short last tile in
       column-major is written with shorter bursts and partial strobes.
     - ``top_exact_fill``, ``top_exact_fill_col`` (heights 130 and 1,040),
       ``top_one_pad_row``, ``top_malformed`` (overflow by one block)
   * - DR-11
     - medium
     - Continuation C0 writes result slot 0 and continuation C1 of the same
       batch takes its chaining state from slot 0. C1's read goes out long
       before C0's result is written, so C1 hashes a stale state depending
       on timing.
     - A chaining state inside the batch's result region is a malformed
       descriptor (reason 8). Other overlaps of a batch's sources with its
       own regions are stated as order-free.
     - ``top_malformed`` (chaining state in the result region),
       ``desc_batches``
   * - DR-12
     - medium
     - Batch A's batch-end is corrupt and batch B follows. The forward search
       stops only at a batch-end, so it runs on to B's batch-end and B never
       runs. The same happens when A's count reaches exactly B's batch-end.
     - The search also stops at a batch-start and resumes there. Skipping by
       count is done only when no batch-start was read within the count.
     - ``top_skip_cases``, ``desc_batches``
   * - DR-13
     - medium
     - In row-major Montgomery batches all padding went first and the real
       rows last, so the 830-cycle count encoding pass started after the
       last trace beat and was exposed in the latency case.
     - Up to 18 padding rows (882 beats in a 32-bit field) are held back and
       written after the last real row, covering the pass.
     - ``top_latency_mont``
   * - DR-14
     - high
     - An abort arrives while the completion record is being written. Batch
       stop can send the record beat with no strobes while the pointer still
       moves, or the record can be written a second time with status
       ABORTED.
     - Requesting the record write is a commit point. After it an abort has
       no effect and batch stop is not newly raised until the record's B
       returns.
     - ``top_abort_commit``, ``desc_errors``
   * - DR-15
     - high
     - The completion ring had no read pointer. A host slower than the block
       loses records, which are overwritten on the next lap.
     - ``CRING_HEAD`` is written by the host, a batch starts only when a slot
       is free, and the wrap bits tell a full ring from an empty one.
     - ``top_cring_full``, ``desc_errors``
   * - DR-16
     - high
     - Two 55-byte messages back to back, row-major BabyBear. A block is
       3,185 beats and 3,185 mod 16 = 1, so one 16-beat burst carries the
       last beat of message 0 and 15 beats of message 1's row 0, and its AW
       goes out before message 0's digest is ready. If the digest waits in
       the chaining registers, message 1's row 0 can never be built (its IV
       or chaining state needs those registers) and the digest's W beat
       waits behind it, so the block hangs. Goldilocks is the same (6,370
       mod 16 = 2).
     - The digest waits in its own one-entry buffer of flops in gw_result,
       never in the chaining registers.
     - ``top_dr16_digest_wait``, ``top_dr16_digest_wait_goldilocks`` (two
       55-byte messages alone, then runs of short messages and
       continuations right after messages, B delayed 800 to 1,000 cycles
       with 32 bursts outstanding, each checked byte for byte and against
       OpenSSL)
   * - DR-17
     - high
     - A 4 KiB message at an odd offset is followed by a 55-byte message.
       gw_rdma offers the first word of the next block straight from the
       read buffer's output, and gw_pad takes it much later. Meanwhile a
       descriptor read or an R write uses the one-port buffer, the output
       changes, and gw_pad takes descriptor bytes as message data. A message
       read in the middle of a descriptor parse corrupts the descriptor the
       same way.
     - gw_rdma registers the message word it offers and tracks which beat
       the buffer output holds. Any other access takes it away, so the
       realigner and the descriptor output read their beat again before
       using it, and gw_desc uses a descriptor beat only in the cycle of its
       handshake.
     - ``rdma_stall`` (the message consumer held off across about 2,000
       descriptor beats and 3,200 R writes), ``top_dr17_desc_interleave``
       (messages of about 4 KiB and short ones at odd offsets in batches of
       18 to 25 entries behind one doorbell, random R delays, W ready half
       the time and slow B, with descriptor lines read between message
       reads), ``top_dr17_desc_outstanding`` (descriptor lines read while
       continuation data bursts are still outstanding, counted and required)
   * - DR-18
     - missed target
     - The SHA-256 block with its hash core state back in flops comes to about
       47,000 cells. Register slices at every unit boundary would add about
       3,800 more, and the Keccak path about 8,000, which puts a build with
       the path on by default at 57,000 to 59,000 against under 50,000.
     - The Keccak path is off by default, and ``make synth`` judges the
       default build. The ready chain is cut only where a ready would cross
       a second unit boundary, with credits from buffers that exist before
       any added register. gw_desc pays for the flops.
     - ``make synth`` (flat total of the default build under 50,000, and the
       total and Keccak share of the build with the path reported)
   * - DR-19
     - missed target
     - A 55-byte message in a 128-row batch, BabyBear Montgomery. With every
       padding row written first, gw_mult's count encoding pass of about 830
       cycles would run with the W channel idle, about write beats + 975.
     - Up to 18 padding rows are held back behind the last real row so the
       pass hides behind them, in SHA-256 and Keccak batches alike.
     - ``top_latency_mont``, ``top_latency_col_mont``,
       ``top_kec_latency_mont``, ``top_kec_latency_col_mont``
   * - DR-20
     - missed target
     - A 55-byte Keccak-256 message in a 256-row batch, column-major BabyBear.
       A round is 294 group operations, exactly six rows with no room for a
       control group, so a round takes seven rows and a block 170. Its 11
       real tiles drain at the two-beat burst ceiling of about 97%, about 270
       cycles more than a SHA-256 block, so write beats + 300 cannot hold.
     - A round is seven rows of 42 operations, a zero group every seventh
       group and a control group. The Keccak latency bound is write beats +
       300 in row-major and + 600 in column-major.
     - ``top_kec_latency``, ``top_kec_latency_col``,
       ``top_kec_latency_goldilocks``, ``top_kec_latency_col_goldilocks``
   * - DR-21
     - protocol violation, hang
     - An abort with 32 bursts outstanding while WVALID is high and WREADY
       is held low. Discarding the W skid at batch stop would withdraw or
       change the beat on the pins before its handshake, which AXI4 forbids,
       and a fabric that locks its W route on WVALID would hang.
     - Every output of gw_top is a flop. W leaves through a two-entry skid
       that batch stop never clears, so a presented beat stays until it is
       taken, and only beats not yet presented become fillers with
       ``wstrb`` zero. The checkers assert VALID and payload stability on
       AR, AW and W, and so does the harness on every top-level test.
     - ``top_dr21_abort_wready`` and its variants ``_col``, ``_wvalid``,
       ``_berror``, ``_sweep`` and ``_sweep_col`` (abort with 32 bursts
       outstanding and WREADY held low, next batch in another field checked
       byte for byte), ``top_reset_pins``, ``wdma_stop_error``, ``make elab``
       (every output driven by a flop), ``top_kec_dr21_abort_wready`` and
       ``top_kec_dr21_abort_wready_col`` (the same in Keccak-256 and SHA3-256
       batches)
   * - DR-22
     - data corruption
     - Keccak-256 of the empty message written through the SHA-256 result
       path. Its per-word byte swap gives ``0146d2c5 3c23f786 ...`` instead
       of ``c5d24601 86f7233c ...``.
     - A result slot holds the digest in its own hash's byte order. gw_keccak
       hands its four lanes to gw_result's buffer in memory byte order, and
       gw_wdma writes the buffer as it stands.
     - ``top_kec_known_answers`` (Keccak-256 of the empty message and of
       "abc" against typed-in digests), every Keccak top-level test (SHA3-256
       slots against OpenSSL), ``model_selftest``
   * - DR-23
     - unsound trace
     - Left step 5 of RIPEMD-160 rotates S by 8, so no split of S is made
       and no lookup touches its limbs. A prover writes limb 5 plus 16 and
       limb 6 minus 1. S's halves and carries still hold, ``ROL(S, 8)`` gains
       65,536 in its high half and loses 1 in its low half, and ``T = R + E``
       holds with T one less and the high carry one more (within 0 to 7).
       Every constraint and lookup passes with a wrong T.
     - Every limb cell is range-checked by a lookup keyed on it. When s is 8
       or 12, the limbs of S are checked by nibble-XOR lookups against zero
       in the groups the split would have used, and the one T of each line
       that no later step keys is checked the same way in the feed-forward
       row.
     - ``model_selftest`` (the constraint checker rejects that forged trace
       and its twin at s = 12), every ``top_rmd_*`` test (checker on every
       row and the lookup recount, which counts the extra lookups)
   * - DR-24
     - missed budget
     - A separate RIPEMD-160 core priced at the plan's own unit costs: 15
       state words and about 6 held words in flops (about 2,000 cells),
       adders, and about 1,600 cells of 2:1 selects before the rotator,
       functions, tables and sequencer. It comes to 5,000 to 5,500 cells, a
       share near 7,000 against 5,500.
     - RIPEMD-160 runs as a mode of the SHA-256 core: gw_round's state flops
       and shared adders, gw_sched's window for the message words, and
       gw_decomp's row-record path with a second group table fed one record
       per step-line. Share budget 3,500.
     - ``make synth`` (the RIPEMD build's share, and the default build's
       figure unchanged)
   * - DR-30
     - late error status
     - A seven-descriptor SHA-256 batch whose run pass gets SLVERR on the
       beat of the last entry's descriptor (offset 5), 37 cycles after the
       doorbell. The beat waits in gw_rdma's queue behind the four entries
       ahead of it, so the error counts only when its entry is dispatched,
       119,178 cycles later. An abort in the meantime makes the record status
       5, and in a logUp pass the table build finishes and stays valid.
     - gw_rdma reports every descriptor beat from flops as it arrives, with
       its error, and gw_desc counts the arrivals to place it. An error at or
       before the batch-end raises batch stop in the next cycle, and one past
       it is dropped.
     - ``top_desc_err_abort``, ``top_desc_err_werr``, ``top_log_desc_err``,
       ``desc_errors``, ``rdma_errors``
   * - DR-31
     - unmet timing
     - Unit layouts with 30% of the period outside every port. A path that
       leaves one unit through logic and enters another through logic passes
       both layouts with 70% + 70% of the period, and no constraint allowed
       for clock jitter, skew against the chip's tree, input slew or output
       load.
     - The constraint file sets setup and hold uncertainty, a driving cell
       and an output load. Each unit port bit takes its share of the period
       from the build's netlist with units kept, so that the shares along
       every path between units add up to the period less the setup
       uncertainty, which the budget script checks.
     - ``make pnr`` (budget check and every unit's layout)

Two notes from the review are not faults. Heights below 65 hold only an
empty batch, and the column-major write ceiling with two-beat bursts is about
97%.

logUp path
----------

The logUp path was reviewed before its specification was written, chiefly
on a 55-byte SHA-256 message in a 128-row logUp batch (65 real rows, 63
padding rows, 7,098 write beats). The build's budget, the lookup rate of
the helper builder, the SRAM and the adds per stage were recomputed and
held. Each fault below changed the plan.

.. list-table::
   :header-rows: 1
   :widths: 7 8 35 35 15

   * - id
     - severity
     - failing case
     - fix
     - covered by
   * - DR-25
     - data corruption
     - A canonical logUp batch. The Montgomery multiplier returns ``a b
       R^-1``, while the counts arrive plain and the table holds plain
       inverses, so an entry with ``m = 1`` gets its inverse times 2^-32 and
       the last running sum is ``Z`` times 2^-32. The logUp identity fails in
       every canonical batch with a lookup.
     - The counts pass gw_fenc's multiply-reduce (``c`` to ``c R``) on their
       way to gw_logup in both encodings, so the product is ``E(c x
       inverse)``.
     - ``top_log_accept``, ``top_log_accept_mont`` (table side byte for byte
       against the model and the totals equal), ``log_side``
   * - DR-26
     - missed target
     - The table side makes a beat every four cycles and was cut into
       16-beat bursts. Once a burst's AW is out, W waits about 64 cycles for
       its beats and no padding beat can pass. The tail takes about 6,380
       cycles for 3,911 beats and the latency case about 9,800 against
       7,398.
     - A table burst raises its AW only once all its beats are in a 2 KiB
       buffer, and in a logUp pass gw_wdma keeps at most four trace bursts
       ahead of their W beats.
     - ``top_log_latency``, ``top_log_latency_mont`` (with the W occupancy
       over the tail), ``log_side``
   * - DR-27
     - missed target
     - A Montgomery logUp batch with gw_mult's in-place encoding pass of
       about 830 cycles before the table side, and padding rows that can no
       longer go first. About 7,560 cycles against 7,398.
     - The counts are converted in stream (DR-25), so no encoding pass runs.
       The slot beats of up to 8 padding rows go first, since without them
       the run-pass start is exposed too.
     - ``top_log_latency_mont``, ``top_log_latency``
   * - DR-28
     - missed budget
     - The helper builder priced per part: in-flight lanes for three whole
       groups (2,976 bits, about 8,900 cells), eight 124-bit 8-to-1 selects
       from the banks (about 5,000), pair sums at one beat a cycle (about
       4,500) and the ``Z`` adders (about 3,000). About 20,000 against 6,000,
       and a share near 28,000 against 14,000.
     - The share is budgeted at 25,000, beats of four lanes are in flight
       rather than whole groups, and the specification gives its own
       breakdown before any RTL (about 25,700, so the budget has no margin).
     - ``make synth`` (the LOGUP build's share against 25,000)
   * - DR-29
     - unsound or wrong degree
     - Putting a row's k-th lookup group in slot k puts the SHA-256
       finalization row's carry groups 25 and 27 in slots 0 and 1, which
       round rows use for the splits of ``a`` and ``e``. No single linear
       form gives both keys, so a selector makes the key degree 2 and the
       pair constraint degree 5, and a checker that computes keys row by row
       would not notice.
     - Each group position that makes lookups owns a fixed slot, zero where
       a row makes none, and the key stays linear through ``final`` where a
       position serves two tables. The degree is stated per hash: 3 for
       SHA-256, 4 for RIPEMD-160 and 5 for Keccak.
     - ``model_selftest`` (helper constraints as polynomials with their
       degree per hash asserted, forged helper rows rejected), every
       ``top_log_*`` test
