Glasswort-SWE specification
===========================

Glasswort-SWE turns batches of messages into SHA-256 witness traces for a
zk-EVM prover. The host posts descriptors in a ring and rings a doorbell. One
instance then reads the message bytes over a 256-bit AXI4 read master, hashes
every 64-byte block, expands each block into 65 trace rows of 4-bit limbs,
halves, carries and control cells, encodes every cell as a BabyBear, KoalaBear
or Goldilocks field element and writes the rows over a 256-bit AXI4 write
master. It counts every lookup the rows make, writes the counts as a
multiplicity table and posts a completion record. A build with the
``KECCAK`` parameter also takes Keccak-256 and SHA3-256 batches, whose
136-byte blocks become 170 rows each of the same shape (Trace layout,
Keccak rows), and a build with the ``RIPEMD`` parameter takes RIPEMD-160
batches, whose 64-byte blocks become 41 rows each (Trace layout, RIPEMD-160
rows). RIPEMD-160 runs as a second mode of the SHA-256 hash core rather
than on a core of its own. A build with the ``LOGUP`` parameter can also run
a BabyBear batch a second time as a logUp pass, which writes the helper
columns of a logUp lookup argument for a challenge the host supplies (Trace
layout, logUp helper rows).

A chip carries eight identical instances. Each has its own AXI4-Lite register
port, descriptor ring, completion ring, interrupt and AXI ports into the
fabric. The only difference between instances is the ``INSTANCE_ID``
parameter, which shows up in the ID register and in completion records.

.. toctree::
   :maxdepth: 2

   interface
   trace
   encoding
   performance
   test_plan
   design_review

Block diagram
-------------

::

  s_axil ---->+---------+  ring, doorbell, abort  +---------+
  irq <-------| gw_regs |<----------------------->| gw_desc |-----------------------------+
              +---------+  pointers, events, log  +---------+  completion                 |
                                                   ^  |    |   record                     |
                                 descriptor lines  |  |    | jobs                         |
                                                   |  v    v                              |
  m_axi_ar/r <------------------------------->+---------+ +--------+                      |
                                              | gw_rdma |>| gw_pad |                      |
                                              +---------+ +--------+                      |
                                                               | words                    |
                                                               v                          |
                                                          +-----------+                   |
                                                          | gw_sched  |                   |
                                                          +-----------+                   |
                                                               | W words                  |
                                                               v                          |
                                                          +-----------+   +-----------+   |
                                                          | gw_round  |-->| gw_result |-->|
                                                          +-----------+   +-----------+   |
                                                               | row              results |
                                                               v records                  |
                                +---------+  lookups      +-----------+                   |
                                | gw_mult |<--------------| gw_decomp |---------+         |
                                +---------+               +-----------+ lookups |         |
                                  |    ^                       | cells          |         |
                                  |    |                       v                v         |
                                  |    |                  +-----------+    +----------+   |
                                  |    |  count           |  gw_tile  |    | gw_logup |   |
                                  |    |  encoding        +-----------+    +----------+   |
                                  |    v                       | cells       ^     |      |
                                  |  +---------------------------------+     |     |      |
                                  |  |             gw_fenc             |-----+     |      |
                                  |  +---------------------------------+ counts    |      |
                                  | table                      | trace helper      |      |
                                  v                            v beats rows, side  v      v
                                +---------------------------------------------------------------+
  m_axi_aw/w/b <----------------|                            gw_wdma                            |
                                +---------------------------------------------------------------+

Units
-----

============  ================================================================
unit          what it owns
============  ================================================================
gw_regs       The AXI4-Lite slave, every register, the ring pointers as the
              host sees them, the doorbell, the interrupt and the error log.
gw_desc       Descriptor fetch and parsing, the check pass and the run pass of
              a batch, the batch configuration, batch stop, finding the next
              batch and the completion record.
gw_rdma       The AR and R channels. Descriptor lines, chaining states and
              message bytes, with byte realignment, 4 KiB splits and up to 8
              reads outstanding.
gw_pad        SHA-256 padding and the length field, the initial chaining state
              of each entry, and continuation blocks passed through unpadded.
              Keccak padding and the Keccak blocks in a Keccak batch.
gw_sched      The 16-word message schedule window with ``σ0`` and ``σ1``.
gw_round      The working and chaining state in flops. One shared 32-bit
              carry-save adder and one carry-propagate adder, the row records
              and each entry's digest.
gw_result     The one-entry result buffer, the slot count and the result
              slot writes.
gw_keccak     Built with ``KECCAK`` only. The Keccak-f[1600] state in a
              register file, the 24 rounds on a 32-bit datapath, and one
              group operation a cycle of the Keccak rows (Keccak core).
gw_decomp     The row record being emitted and the next one, or the group
              operations of a Keccak batch. It builds one group of 8 cells a
              cycle and the lookups that group makes.
gw_mult       The 824 lookup counters in eight banks, the end-of-batch count
              encoding pass, the table flush and the clearing pass. With
              ``KECCAK`` it gets lane buffers (Keccak core, Lookup rate).
gw_tile       The padding rows, the row order, and for column-major layout
              the double-buffered 16-row tile transposer.
gw_fenc       Eight closed-form encoding lanes for trace cells and one
              pipelined Montgomery multiply-reduce for the counts.
gw_wdma       The AW, W and B channels. Bursts of up to 16 beats that never
              cross 4 KiB, 32 bursts outstanding, B tracking and write error
              capture.
gw_logup      Built with ``LOGUP`` only. The inverse table and its build on a
              pipelined Montgomery multiplier, the helper builder, the
              padding rows of a logUp pass and the table side (logUp path).
============  ================================================================

Units talk through SystemVerilog interfaces with modports (``rtl/if``), and
every stream between units is a valid/ready handshake with no combinational
path from ready back to valid. The top level, ``gw_top``, has flat ports.

Ready paths
-----------

A ready may pass combinationally through one unit boundary, and it never
reaches a macro's address or enable pins from another unit. The units are
placed apart, so a ready that ran on through a second unit would leave
little of the period for either, and a macro needs its pins early in the
cycle. Where a ready would cross a second boundary, the unit in between
takes its own ready from a flop of a buffer it already has, or of one
entry we added where it had none.

On the trace path the cuts fall as follows.

=========================  ====================================================
ready                      where it comes from
=========================  ====================================================
trace ready into gw_fenc   gw_wdma. It stops at gw_fenc's group buffer.
cells ready into gw_tile   gw_fenc's group buffer has two entries, and the
                           ready is high while the second is free. The head
                           entry drives the encoding lanes, so a beat leaves
                           gw_fenc through the lanes and not from a flop.
cells ready into           gw_tile's hold register. A group that gw_fenc does
gw_decomp                  not take waits there, and in row-major layout rows
                           enter only while it is empty.
lookup ready into          gw_mult's group buffer. The offered group is
gw_decomp                  merged as it is taken, and the ready depends on the
                           buffered group and the bank queues only.
table ready into gw_mult   gw_wdma. It moves gw_mult's flush position but does
                           not reach the bank pins.
=========================  ====================================================

In the front end and the hash core the cuts fall as follows.

=========================  ====================================================
ready                      where it comes from
=========================  ====================================================
row ready into gw_round    gw_decomp's own flops. gw_round uses it for the
                           row handshake only.
schedule ready into        A flop in gw_round, set in the cycle after a round
gw_sched                   row has been taken. The schedule record stays on
                           offer for that one cycle, which does no harm
                           because the first step of a round reads no W.
chaining ready into        gw_round's state. gw_sched keeps a copy from the
gw_sched                   cycle before and passes a chaining word on only
                           while the copy is high.
block ready into gw_pad    gw_sched's state and its copy of the chaining
                           ready. It does not look at the word on offer.
message ready into         gw_pad's output skid. It has two entries, and the
gw_rdma                    ready is high while the second is free and gw_pad
                           is reading message bytes.
group operation ready      gw_decomp's spare entry for Keccak operations
into gw_keccak             (Keccak core, Stalls). It stops at gw_keccak's
                           step state.
=========================  ====================================================

The copy of the chaining ready works because gw_round, once it is ready for
an entry's chaining words, stays ready until it has taken all eight. Since
the block ready cannot look at the word kind, gw_sched tracks whether
chaining words are due. They are due from reset or batch stop and after the
last round of an entry's last block, and they stop being due when the copy
sees gw_round's ready fall after the eighth word. For example, at the start
of an entry gw_round's ready rises in cycle t, gw_sched passes the eight
words on in cycles t + 1 to t + 8, and the first message word can follow in
t + 9.

The copy delays the first chaining word of each entry by one cycle, which
shows only in batches of short entries (see Performance). gw_sched writes
each round's W into its window in the first cycle the record is on offer,
not when gw_round takes it, so the schedule ready never reaches the window
macro.

On the read and write side they fall as follows.

=========================  ====================================================
ready                      where it comes from
=========================  ====================================================
descriptor request ready   gw_rdma, from a flop set by the AR handshake of the
into gw_desc               line's last burst. The request is taken in the
                           cycle after that handshake, so neither
                           ``m_axi_arready`` nor the request's own range
                           reaches gw_desc.
descriptor beat ready      gw_desc. It moves gw_rdma's read pointer but not
into gw_rdma               the read buffer's address or enable.
message word ready into    gw_pad. It steps gw_rdma's realigner but not the
gw_rdma                    read buffer's address or enable.
``m_axi_arready``          The fabric. It stops at gw_rdma's AR register and
                           the request flop above.
``m_axi_awready``          The fabric. It stops at gw_wdma's AW register. The
                           W and B queues take each burst from that register
                           in the cycle after it loads, which is no later than
                           its AW handshake, so the ready never reaches their
                           write pins.
=========================  ====================================================

Three places have no buffer to take a ready from, and we read again instead
of adding one.

* In column-major layout a group leaves gw_tile straight from the tile
  bank outputs, which hold their data for one cycle only. The bank reads
  follow the drain sequencer's flops. A group read while the hold register
  is full, and while the held group is not taken, is dropped, and the
  sequencer steps back to the start of that group and reads it again. No
  read is started while the hold register is full and a group is on the
  bank outputs, so at most one group is ever dropped and the step back is
  one group deep. For example, if gw_fenc stalls for several cycles in
  BabyBear, the first group waits in the hold register and the next one is
  read again every other cycle. Once the held group is taken, the groups
  follow one a cycle with no gap.
* The table flush reads the line on offer again every cycle, taken or not,
  so the beat holds until it is taken and the table ready stays away from
  the bank pins. The flush moves on a line only after the line's last beat
  has gone, and zeroes that line in the next cycle. A BabyBear or
  KoalaBear line takes two cycles and a Goldilocks line, two beats, takes
  three.
* gw_rdma's read buffer has no output register, and its read data lasts
  one cycle. Each reader reads its head beat again for as long as it needs
  it. When the head is on the port and a handshake in this cycle would
  finish it, the reader reads the beat behind it instead. If the head was
  not taken after all, the port shows the wrong beat for a cycle and the
  head is read again. For example, a descriptor beat that gw_desc holds
  back shows every other cycle until it is taken, and the realigner reads
  ahead only on the last lane of a beat.

``make ready-paths`` checks the rule on the elaborated design with Yosys. For
every ready between units, and every ready port, it takes the
combinational input and output cones at single-bit level and names the
units whose logic, flops or macros they touch. The cells of the shared RAM
wrappers and skid buffers count for the unit that instantiates them. The
batch configuration and ``rst_n`` are cut first, because every unit reads
them and they hold still for a batch. A ready passes when its source units
and the units it reaches add up to two at most and it reaches no macro.

Clock and reset
---------------

There is one clock, ``clk``, for the core, the register port and both AXI4
masters. The target is 480 MHz on ASAP7 (2,083 ps), so no pipeline stage
chains more than one 32-bit carry-propagate add. There is one synchronous,
active-low reset, ``rst_n``. It is a system reset and is applied together
with the reset of the instance's own fabric port (see Interface, Reset).

Life of a batch
---------------

In normal operation a batch goes through these steps.

1. The host writes the batch's descriptors into the descriptor ring and
   then writes ``DRING_TAIL``. That write is the doorbell.
2. When the block is enabled, not halted and has a free completion slot,
   gw_desc reads the descriptors from ``DRING_HEAD`` in lines of up to eight
   through gw_rdma.
3. The check pass parses every descriptor of the batch, from the
   batch-start to the batch-end, and sums the rows (65 per SHA-256 block
   and 170 per Keccak block). A fault ends the batch here, before anything
   has been written.
4. The run pass starts the batch. Every unit gets the batch configuration,
   including the real-row total, and gw_desc dispatches the message and
   continuation jobs in descriptor order. It re-reads descriptor lines as it
   goes, because the block keeps no copy of them.
5. gw_tile starts on the padding rows at once, while the first message is
   still being read and hashed. In row-major layout most padding rows go
   first and up to 18 are held back for the end. In column-major layout the
   tiles that hold only padding rows go first.
6. gw_rdma reads each message and hands it to gw_pad as 32-bit words, one
   a cycle at most. gw_pad pads it and gw_sched and gw_round hash it one
   block at a time. Each round produces a row record, and each block ends
   with a finalization record.
7. gw_decomp turns each row record into 49 groups of 8 cells, one a cycle
   (one every two cycles in Goldilocks), and sends the lookups of each group
   to gw_mult, which counts them.
8. gw_tile passes rows through (row-major) or transposes them in 16-row tiles
   (column-major), and gw_fenc encodes each group into one 256-bit beat (two
   for Goldilocks).
9. gw_wdma writes the trace. When the last block of an entry is done,
   gw_round hands the digest or the new chaining state to gw_result, which
   holds it until gw_wdma has taken the beat for the entry's result slot.
10. After the last real row, gw_mult encodes its counts if the batch is in
    Montgomery form and then streams the multiplicity table to gw_wdma,
    clearing each counter as it is read.
11. When every B of the batch has returned, gw_desc writes the completion
    record. When that record's own B returns OKAY, ``CRING_TAIL`` and
    ``DRING_HEAD`` move, the counters count and the interrupt is raised if
    asked for.

A logUp pass follows the same steps, except that gw_logup writes helper rows
in place of gw_tile's rows and the table side in place of the multiplicity
table (see logUp path).

Only one batch is in the datapath at a time. Within a batch the order of
writes is free, since only the final memory image and the completion record
are defined. The design uses that freedom to write padding rows first and to
hide start-up latency.

Hash core state and result slots
--------------------------------

gw_round keeps its whole state in flops, 18 words in all. During a round
the working registers hold the state that the row record shows, and the
shared adders form ``new_e`` and then ``new_a``. After round 63 the same
adders form ``H_out = H_in + state`` one word at a time while the working
and chaining registers rotate. The finalization record then finds ``H_in``
in the working registers and ``H_out`` in the chaining registers. It is on
offer 17 cycles after gw_decomp has taken round 63, which is well inside the
28 cycles that gw_decomp leaves for the next record in BabyBear. A
following block of the same entry rotates both sets once more (8 cycles),
which leaves ``H_out`` in both as that block's start state.

When the finalization record of an entry's last block has been taken,
gw_round offers ``H_out`` to gw_result over the digest interface
(``gw_digest_if``), already in the byte order of the result slot. gw_result
keeps it in a one-entry buffer of flops, raises a one-beat write command for
its slot and frees the buffer when gw_wdma takes the beat. Digests are
counted from 0 at batch start and digest ``m`` goes to slot ``m``, so for a
result base of ``0x4000_0000`` the third entry's digest goes to
``0x4000_0040``. The chaining registers keep
``H_out`` until gw_result has taken it, so the next entry's chaining words
wait for that, which happens only while gw_result still holds the digest of
the entry before. No row waits for its own entry's result beat. This matters
because a 16-beat burst can carry the last beat of one entry and row 0 of the
next, and its AW can go out before the result command of the first (DR-16).

=====================  ====  ===================================================
register               bits  holds
=====================  ====  ===================================================
working state a to h   256   the round's input state, ``H_in`` in the
                             finalization record
``new_a``, ``new_e``   64    the round's two new words
chaining state         256   ``H_in`` of the block, ``H_out`` from the
                             finalization until the digest has been taken
carries                48    the four round carries, or the 16 carries of the
                             finalization
carry-save sum         76    two 19-bit lanes of sum and carry
result buffer          256   the digest waiting for its W beat (gw_result)
slot address           43    bits 47:5 of the next result slot (gw_result)
=====================  ====  ===================================================

gw_keccak fills the same buffer through a second port, a 64-bit lane at a
time in the lane's own byte order, since one batch runs one hash.

Keccak core
-----------

In a build with ``KECCAK`` the core sits beside the SHA-256 core and shares
everything around it::

  gw_rdma --bytes--> gw_pad --words--> gw_sched / gw_round --row records--+
                       |                                                   v
                       +--words--> gw_keccak --group operations------> gw_decomp --> (as before)
                                       |
                                       +--digest lanes--> gw_result --> gw_wdma

gw_keccak absorbs each 136-byte block from gw_pad, runs the 24 rounds of
Keccak-f[1600] and hands gw_decomp the block's trace groups in order, one a
cycle, as Trace layout (Keccak rows) lists them. A block is 170 rows of 49
groups, so it takes 8,330 cycles while gw_decomp keeps taking. The state
sits in a 128 x 64 register file (``fakeregfile_128x64``), one lane an
entry, and the core reads and writes it a whole lane at a time. A lane that
is read lands in one of five 64-bit lane slots in the cycle after the read,
through a rotator that applies the rho offset on the way. The rotator turns
by the offset modulo 16, and the slot's input gates choose between its
output and the same turned by 16. For an offset of 32 or more the slot keeps
a flag and hands out its high half where the low half is asked for, and the
other way round. The operand select picks slot and half together. Every
operation takes its two 32-bit operands from slot halves, from the result of
the operation two before it, or from the round constant. The two results of
a lane go back to the register file as one entry when the high half is
formed.

=============  ==============================================================
entries        contents
=============  ==============================================================
0 to 24        state bank 0, lane ``i`` at entry ``i``
25 to 29       theta's column parities ``C[0]`` to ``C[4]``
32 to 56       state bank 1, lane ``i`` at entry ``32 + i``
57 to 61       theta's lanes ``D[0]`` to ``D[4]``
64 to 80       message lanes ``M_0`` to ``M_16`` of the block to come
96 to 99       lanes 0 to 3 of the entry's final state, for its digest
=============  ==============================================================

Round ``t`` reads its state from bank ``t mod 2``, writes theta's ``E`` over
it in place and writes chi's output to the other bank, so round 23 leaves
the state in bank 0, where the next block's absorb works in place. An
entry's first block loads its ``S`` operands as zeros instead of reading
them. In the last round of an entry's last block, chi writes lanes 0 to 3
to the digest entries instead of bank 0, and iota works there too, so the
next entry can start at once.

Schedule
~~~~~~~~

A round reads 113 lanes and writes 61 in its 343 cycles, so the one read
port is never the limit. What limits the order is the slots. A read
issued with operation ``k`` reloads its slot in the cycle after ``k`` goes,
whether or not the output then waits, so the slot's old value may be used up
to ``k`` and the new one from ``k + 2``. Zero and control groups only add
distance. Each part of the round list keeps its operands as follows.

==================  ========================================================
part                slots
==================  ========================================================
absorb              The ``M`` lane (or ``S`` for a capacity lane) in slot 1
                    or 2 by lane parity, the ``S`` lane of a rate lane in
                    slot 4.
theta parities      ``A[x][0]`` in slot 0, the lanes ``A[x][k]`` in slots 3
                    and 4 by turns. The running parity is the result two
                    operations back.
theta D             ``C[x+1]`` in slot 1 for its splits, ``C[x-1]`` in slot
                    2 and ``C[x+1]`` rotated by one in slot 0.
theta XOR           The ``A`` lanes in slots 4 and 2 by turns, ``D[x]`` in
                    slot 3 or 1 by the parity of ``x``.
rho, pi and chi     Slot ``X`` holds output lane ``X`` of the plane: first
                    the unrotated source lane while its splits go out, then
                    ``B[X]``. The chi XOR takes ``T`` from the result two
                    operations back.
iota                ``O[0][0]`` in slot 2.
==================  ========================================================

For example, in the parity of column ``x`` the lane ``A[x][2]`` is read with
the first operation of the column into slot 4, and used by the third and
fourth. A plane reads its lanes without splits with its first two operations,
the next split lane two operations before its splits, and ``B[X]`` of a split
lane with that lane's last split. The next plane's first split lane is read
with the second-last chi operation of the plane before.

The one value needed sooner than the register file can return it is
``A[0][0]`` at the start of a round, which iota writes in the round's last
operation and the first parity pair uses two operations later. We take it
from the result history, the same path that carries the running parity.
Otherwise the schedule never reads an entry in the cycle it is written, so
there is no read bypass, and the checker asserts that the case never occurs.

Stalls
~~~~~~

The current step is offered to gw_decomp as it stands, with no output
register. The step state and the history change only when the step goes,
and a slot that is loaded while the step waits is one that the step does not
read, so every operand that the group's kind reads holds until the
handshake. gw_decomp works on the offered group in place and copies it into
its one spare entry only when it takes the group in a cycle in which it
cannot load it. ``gop.ready`` is high while that spare is free, so it comes
from a flop. The register file's address, enable and data follow the
current step alone. While a step waits it repeats its read and rewrites the
same result, and the read is loaded into its slot only after the step goes.
``gop.ready`` therefore reaches our flops and no macro pin.

A control group carries the row's control fields in its operands, packed as
``gw_gop_if`` defines them, so the operation is 70 bits wide whatever its
kind.

Message words are taken one a cycle. The low word of a lane waits in a
register, and the high word is taken only in a cycle whose step writes
nothing, so the lane goes straight into the register file. The next block's
words are taken as soon as the current block's absorb has read ``M_16`` in
its second row, and when that block is complete by the last iota operation
its ``M_0`` is read there and its rows follow with no gap. A block that
completes later costs two idle cycles to read ``M_0`` before its row 0.

After an entry's last block the four digest lanes are read one at a time, in
cycles whose step reads nothing, and each is offered to gw_result in the
cycle it lands, straight from the register file's read port, in lane order.
A lane is read only when gw_result's ready was high in the cycle before.
gw_result lowers that ready only after a digest's last lane, so the lane is
always taken as it lands and needs no register. Before the first digest
write of the next last block, the core waits until every lane of the
previous digest has left the digest entries. Digests are at least 170 rows
apart and gw_result frees its buffer within a few rows, so this wait does
not happen in practice. It never needs a row that the core is holding back,
because the digest that gw_result still holds waits only on rows written
long before.

Batch stop clears the control state, takes and drops every word offered and
withholds ``gop.valid`` and ``digest.valid``. ``empty`` is high when no block
runs, no message word is held and no digest lane is being read.

Lookup rate
~~~~~~~~~~~

A Keccak row makes lookups in up to 42 of its 49 groups, and in about 35 on
average, where a SHA-256 row makes them in 24. Without help gw_mult takes
such rows at about 0.78 groups a cycle (``make test``, ``mult_counts``),
because the next group waits until every lane of the buffered one has found
room in its one-entry queue at its bank. In the Keccak build gw_mult
therefore gives each lane a buffer of four entries (its ``LANE_DEPTH``
parameter, which gw_top sets from ``KECCAK``). A lane leaves the group
buffer as soon as its own buffer has room, and from the buffer whichever
entry's bank queue is free goes next, oldest first. That lets one lane's
busy bank stop only that lane, and the same rows are taken at 0.994 groups a
cycle (``make test``, ``mult_lanes``). In the default build the lanes go
straight to the bank queues.

RIPEMD-160 mode of the hash core
--------------------------------

In a build with ``RIPEMD`` a RIPEMD-160 batch runs on the SHA-256 core.
gw_round keeps its flops, its carry-save accumulator and its two-lane
carry-propagate adder, and gw_round_rmd adds the step sequencer, the
rotator, the five functions and the tables of ``r``, ``r'``, ``s`` and
``s'``. With ``RIPEMD`` 0 all of this sits in generate blocks that are not
built, and the SHA-256 logic is unchanged.

State
~~~~~

The ten line words, the five chaining words, ``S`` and ``F`` fit in the
eighteen words of the SHA-256 state. The line being stepped is always in
``work_q[0..4]``, and the lines swap at the end of every step, so both use
the same operand wiring.

====================================  ========================================
register                              holds in a RIPEMD-160 block
====================================  ========================================
``work_q[0..4]``                      ``A`` to ``E`` of the line whose step
                                      runs next
``work_q[5..7]``, ``chain_q[0..1]``   ``A`` to ``E`` of the other line
``chain_q[3..7]``                     ``h0`` to ``h4``, then ``h0'`` to
                                      ``h4'`` after the feed-forward
``new_e_q``                           ``S`` of the last step
``new_a_q``                           ``F`` of the last step
``carry_q``                           ``cs`` and ``ct`` in slots 0 to 3, or
                                      the ten feed-forward carries
====================================  ========================================

The five chaining words shift in through ``chain_q`` and ``work_q`` as the
SHA-256 words do. At the start of each block one cycle copies
``chain_q[3..7]`` into both lines.

Steps
~~~~~

A step starts in the cycle after gw_decomp takes the record before it. Its
word index goes to gw_sched as soon as the step counters move, so ``X[r]``
is on ``sched.word`` by the second cycle.

=====  ===========================================================
cycle  work
=====  ===========================================================
0      load the accumulator with ``A`` and ``F``, keep ``F``
1      add ``X[r]``
2      add ``K``
3      first carry-propagate pass
4      second pass gives ``S``, ``cs.lo`` and ``cs.hi``
5      first pass of ``ROL(S, s) + E``, straight on the adder
6      second pass gives ``T`` and ``ct``, and the lines swap
=====  ===========================================================

The stepped line lands in the other line's place as ``(E, T, B, ROL(C, 10),
D)``, so the record reads ``T``, ``B`` and ``D`` from there and ``C`` by
turning ``ROL(C, 10)`` back by 10 bits. The record is on offer from cycle 7,
which is 8 cycles after the previous take against the 9 that gw_decomp
leaves at one group a cycle. The record stays put until it is taken, and
``X`` shows only in the step-lines that introduce their word.

After the right line's odd step, which ends a row, the tail record goes on
offer at once while the left line's next step computes behind it. Its words
are ``h0`` to ``h4`` from ``chain_q`` in row 0 and zero otherwise, so it
needs no adder.

Feed-forward
~~~~~~~~~~~~

After the right line's step 79 the five sums are formed in the order
``h4'``, ``h0'``, ``h1'``, ``h2'``, ``h3'``, which uses ``h0`` to ``h4`` in
turn. Each takes four cycles (load the chaining word and one line word, add
the other, two passes), and the result shifts into ``chain_q[7]`` while
``chain_q[3..7]`` shifts down, with the carries shifting through
``carry_q`` as in the SHA-256 finalization. One more turn of
``chain_q[3..7]`` leaves ``h0'`` in ``chain_q[3]``. The feed-forward record
holds the five words, both lines' ``T_79`` (``B`` of each line) and the ten
carries. It is ready 22 cycles after step 79 is taken, about 4 cycles after
gw_decomp could take it in BabyBear, which is 0.2% of a block.

The next block of the entry starts from ``chain_q[3..7]`` as it stands. After
the entry's last block the digest goes to gw_result as ``h0'`` to ``h4'``,
each little-endian, with bits 255 to 160 zero, and the next entry's
chaining words wait until gw_result has taken it, as for SHA-256.

Block reads
~~~~~~~~~~~

gw_sched computes no schedule in a RIPEMD-160 batch. It writes the block's
16 words into window addresses 0 to 15 as gw_pad delivers them, counting
them in ``round_q``, and raises ``block_valid`` with the block's flags after
the 16th. While ``block_valid`` is high ``sched.word`` is the window entry
that ``sched.index`` named in the cycle before, one read a cycle. Writes
happen only before ``block_valid`` rises, so a read never meets a write.

gw_round pulses ``release_block`` from a flop in the cycle after gw_decomp
takes the record of the right line's step 79, since no step reads a word
after that, and the flop keeps gw_decomp's ready from reaching gw_sched. gw_sched then
takes the next block's words at once, and the tail, the feed-forward and
row 40 leave far more than the 16 cycles this needs. After the release of an
entry's last block the chaining words are due again, five this time.

Padding
~~~~~~~

gw_pad cuts a RIPEMD-160 message into blocks as for SHA-256 and adds the
same ``0x80`` and zeros, but keeps the stream's byte order in every word,
so ``X[i]`` is bytes ``4 i`` to ``4 i + 3`` read little-endian. The bit
length goes low word first, in words 14 and 15 of the last block. A message
job opens with the five IV words and a continuation with the first five
words of its chaining-state read. Any further words of that read are
dropped up to its last word, so the chaining state works whether gw_desc
fetches 20 bytes or 32. Continuation blocks pass through unpadded.

logUp path
----------

In a build with ``LOGUP`` a batch can run a second time as a logUp pass
(Interface, logUp batches), which writes the helper rows and the table side
of Trace layout (logUp helper rows) in place of the trace and the
multiplicity table. The path reuses gw_decomp's lookup events, gw_mult's
counts and gw_wdma. Everything it adds sits in gw_logup and in generate
blocks of the units below, so a build with ``LOGUP`` 0 is unchanged.

=========  ===================================================================
unit       in a logUp pass
=========  ===================================================================
gw_desc    Checks the logUp bit and the challenge (reasons 13 to 18), numbers
           the entries from offset 2, sizes the regions of a logUp pass and
           holds the challenge from the check pass for gw_logup.
gw_decomp  Builds every group as usual and sends its lookups to gw_mult. It
           also sends each group that has a helper slot to gw_logup with
           its slot, lane mask, indices and row and batch ends, and sends
           no cell groups to gw_tile.
gw_tile    Idle. Its padding generator does not run.
gw_mult    Counts as in any batch. At batch end it runs no encoding pass and
           streams its counts in index order through gw_fenc to gw_logup,
           clearing each as it is read.
gw_fenc    Its multiply-reduce turns each count ``c`` into ``c R mod p`` on
           the way, in both encodings.
gw_logup   The inverse table and its build, the helper builder, the padding
           rows of the pass and the table side.
gw_wdma    Takes helper beats as the trace source and table-side bursts as
           the multiplicity source.
gw_regs    ``ID.LOGUP``.
=========  ===================================================================

A logUp pass goes through these steps.

1. The check pass reads the batch-start, the challenge and the entries. A
   fault ends the batch as in any batch, and the inverse table keeps its
   state.
2. When the run pass starts, gw_logup compares the challenge that gw_desc
   kept from the check pass, and the encoding, with the table's tag, word by
   word. If they differ, or the table is invalid, it writes the new tag and
   builds the table. The run pass starts only for a batch that passed its
   checks, so the tag never changes for a batch that fails them. The run
   pass does not read the challenge again, since its entries start at
   offset 2.
3. The run pass goes on as usual. gw_logup writes the zero beats of the
   head padding rows at once, during a build too.
4. Once the table is valid, the helper builder takes gw_decomp's groups and
   sends one helper row for every row to gw_wdma. Until then gw_decomp
   waits.
5. After the last real row gw_logup writes the tail padding rows and the
   Z beats of the head rows (see Write order of a logUp pass). The table
   side runs beside them as soon as gw_mult's counts arrive.
6. When every B has returned, gw_desc writes the completion record.

Inverse table
~~~~~~~~~~~~~

The table holds ``1 / (α - v_i)`` for the 824 entries, four 31-bit
coefficients with ``x^0`` in bits 30:0, in the encoding of the batch it was
built for. It uses gw_mult's bank function: entry ``i`` sits at line
``i[9:3]`` of bank ``i[2:0] ^ fold(i[9:3])``, with ``fold(l) = l[2:0] ^
l[5:3] ^ {2'b00, l[6]}``, so each bank holds one entry of each of the 103
lines. A bank is 128 x 124 bits in two 128 x 64 1R1W register files
(``gw_ram_1r1w`` with ``FORCE_MACRO``), 16 KiB for the eight banks. The build
uses lines 103 and 104 as scratch space. The helper builder and the table
side read through ``gw_inv_if``, one read per bank per cycle, with the data
in the next cycle for one cycle only.

A tag of flops holds the challenge, the encoding and a valid bit. A build
writes the challenge and encoding into the tag and clears the valid bit when
it starts, and sets the bit when it ends. Reset clears the bit, and batch
stop during a build leaves it clear.

Build
~~~~~

We build the table by Montgomery's batch inversion on gw_logup_mul, a
pipelined 31-bit Montgomery multiplier that takes one product a cycle and
returns ``REDC(a b) = a b R^-1 mod p`` about 8 cycles later. An extension
product is 16 base products, one a cycle, each added into its coefficient,
times 11 for the terms past ``x^3``. The denominators ``d_i = α - v_i`` are
never stored. ``v_i`` is wiring and a 4-bit table operation on ``i``, and
``d_i`` differs from ``α`` only in its ``x^0`` coefficient, ``α0 - v_i mod
p``.

1. Prefix chains. Each bank is one chain over its 103 entries in line
   order. Line ``l`` of bank ``b`` receives ``P_l = P_(l-1) d_l``, the
   product of the chain's denominators up to that line, where ``d_l`` is the
   denominator of the entry at line ``l``. A chain's next product needs
   the one before, which takes longer than its 16 cycles, so the eight
   chains issue in turn and the pipeline stays full.
2. Join. The eight chain products ``T_b`` are multiplied into prefixes
   ``U_b = U_(b-1) T_b``, kept in line 103 of each bank.
3. One extension inverse of ``U_7``, through the norm. For ``a = a0 + a1 x
   + a2 x^2 + a3 x^3`` let ``a' = a0 - a1 x + a2 x^2 - a3 x^3``. Then ``a a'
   = c0 + c2 x^2`` has no odd terms, ``N = c0^2 - 11 c2^2`` is in the base
   field, ``N^-1 = N^(p-2)`` by square and multiply (``p - 2 =
   0x77FF_FFFF``, 30 squares and 29 products), and ``a^-1 = a' (c0 - c2 x^2)
   N^-1``.
4. Split. From ``1 / U_b`` the step back gives ``1 / T_b = (1 / U_b)
   U_(b-1)`` and ``1 / U_(b-1) = (1 / U_b) T_b``, for ``b`` from 7 down to
   1, and ``1 / T_0 = 1 / U_0``. Each ``1 / T_b`` goes to line 104 of its
   bank.
5. Backward chains. Each chain starts from ``I = 1 / T_b`` and, for ``l``
   from 102 down to 1, writes ``I P_(l-1)`` over line ``l`` and steps ``I``
   to ``I d_l``. Line 0 receives the last ``I``. The chains again take turns.

Every product loses one factor ``R``, which we simply track. A prefix of
``l + 1`` denominators carries ``R^-l``, and the backward step cancels that
scale exactly, so every inverse comes out as ``R^e / d_i`` where ``R^e`` is
the scale of the one extension inverse. Step 3 sets ``e`` to 0 for a
canonical batch and to 1 for a Montgomery batch with one constant product,
so the same build serves both encodings.

================================  ==========  ================================
step                              products    cycles
================================  ==========  ================================
prefix chains (8 x 102)           816         13,056
join                              7           about 200, each waits for the
                                              one before
extension inverse                 about 80    about 700, the power is a
                                  base        chain of 59 products
split                             14          about 300
backward chains (8 x 102 x 2)     1,632       26,112
pipeline fill, drain and tag                  about 100
total                             2,469       about 40,500
================================  ==========  ================================

The build starts with the run pass, right after the check pass, so it ends
about 40,500 cycles after the check pass, within the 50,000 of Performance. Batch stop ends it at once and
leaves the table invalid.

Helper builder
~~~~~~~~~~~~~~

gw_decomp maps each group position to its helper slot (Trace layout,
Helper row) and sends gw_logup every group that has a slot, one a cycle at
most, over ``gw_hlkp_if``: the slot, the lane mask, the eight 10-bit
indices, a row-end flag on the row's last slot group and a batch-end flag
on the last group of the batch's last real row. A slot group with no
lookup comes with every lane idle. gw_decomp holds a row's last slot group
until the row's control group has loaded, because a Keccak row learns that
it is the batch's last only from that group, and it sends each group to
gw_mult and gw_logup together from two output registers, so the helper
ready reaches only its own flops. A batch with no real rows gets a lone
batch end at its start. The builder makes two beats of four lanes from
each slot group and zero beats for every slot that a row skips.

A beat enters a window of five beats in flight once it is loaded. Lanes of
one beat with the same index share one read. Every bank reads, each cycle,
for the oldest beat in the window that still waits on it, so the per-bank
queues are age-ordered request bits of the window rather than separate
FIFOs. The data comes back over eight buses, one per lane of a group, each
with one 8-to-1 select from the banks, and lands in every lane of the beat
that asked for that index. Beats leave in order once all their lanes have
landed, as their two pair cells ``h = s0 inv0 + s1 inv1``, where a lane
without a lookup gives zero. The pair sums and ``Z`` are carry-select mod
``p`` adders, one carry-propagate add a stage, and ``Z`` takes a beat's sum
in the cycle the beat leaves. ``log_helper`` measures 0.994 beats a cycle
on SHA-256-like rows with random keys and a group every second cycle.

A SHA-256 round row needs 48 lookup beats in its 49 cycles, about four reads
a cycle. Bank conflicts hold one beat in flight to about 0.6 beats a cycle
with uniformly random keys. By our estimate with a cycle model of the
queues, two beats in flight give about 0.90 and three about 0.98, and the
keys of SHA-256 rows, which repeat in rounds 0 to 15, give 0.95 and 0.99.
Three beats cost about 1% of the writer's rate in round rows, so
gw_decomp waits for a cycle now and then. A Keccak row is 85 beats against
49 groups, so there the writer holds gw_decomp back, and a RIPEMD-160 row is
41 beats in the 49 cycles gw_decomp takes for it.

The builder sends the row's Z beat after its last slot beat. gw_logup
holds it in one register and writes it after the slot beats of the next
row (see Write order of a logUp pass), so the Z beat never waits in the
middle of a row's slot bursts.

Table side
~~~~~~~~~~

The table side starts when gw_mult's counts arrive after the last lookup.
gw_logup passes it the first count only once the helper builder has sent
the Z beat of the last real row, by which time every read of the builder
has landed, so the two never read the banks in the same cycle and the bank
read ports simply pass from one to the other.
Each count has already passed gw_fenc's multiply-reduce, which gives ``c
R mod p`` in either encoding (DR-25). For entry ``i`` the side reads the
inverse, in the batch's encoding ``E``, and takes four products on the
multiplier::

  REDC(c R * E(1 / (α - v_i))_k) = E(c / (α - v_i))_k     for k = 0 to 3

so ``t_i`` is right in both encodings. The side holds one count at a
time and adds ``S_i`` on a modular adder of its own, one coefficient a
cycle. One entry takes four cycles, and ``log_side`` takes the 824 in 3,294
cycles with counts and W always ready.

Table-side beats go into a 64-beat buffer of four 64 x 64 1R1W register
files (2 KiB). Each command ends at a 512-byte boundary or at entry 823, so
it is at most 16 beats and never crosses 4 KiB, and it is raised only once
all its beats are in the buffer, so W never
waits for a table beat (DR-26). In a logUp pass gw_wdma keeps at most four
trace bursts whose AW is out and whose W beats are not all sent, so a ready
table burst reaches W within about 64 cycles and the buffer never fills.

Write order of a logUp pass
~~~~~~~~~~~~~~~~~~~~~~~~~~~

gw_logup raises a real or head row as two commands to gw_wdma, its ``2 n``
slot beats and its Z beat, and a tail row as one command of the whole row,
and sends the beats in the order of its commands. A padding row has zero slots, and its ``Z`` is the batch's total,
known only after the last real row. With ``R`` real rows, height ``H`` and
``T = min(H - R, 8)``, the order is:

1. At the start of the run pass, the slot beats of the head rows ``H - T``
   to ``H - 1``.
2. For each real row ``r``, its slot beats and then the Z beat of row
   ``r - 1`` (none after row 0).
3. The Z beat of row ``R - 1``.
4. The tail rows ``R`` to ``H - T - 1`` in full, in row order.
5. The Z beats of the head rows.

The head covers the run-pass reread of the descriptors, the message read
and the first row, about 180 cycles, which a logUp pass could otherwise not
hide (the SHA-256 head is 384 beats). The tail gives the table side 3,296
cycles of other beats to run beside. In the 128-row latency case that is
55 tail rows, the 8 head Z beats and the result slot beside the 824 table
beats. Each Z beat is a burst of one beat, one more AW a row, which the 32
bursts outstanding carry easily.

The helper builder makes rows 0 to ``H - T - 1`` in row order, each with its
Z beat last, and gw_logup puts them in this order on the way out. It sends
the head rows' zero slot beats itself while the builder waits. It keeps a
real row's Z beat in one register and swaps it for the next row's Z beat
once that row's slot beats are through, so the swap costs no cycle. After
the last real row the register holds the batch's total (zero without real
rows), and the head rows' Z beats are sent from it, so the builder never
makes the head rows' slot beats a second time.

Cells
~~~~~

The LOGUP build's share is budgeted at 25,000 cells. Our breakdown, at the
unit costs of Budgets (a 32-bit carry-propagate adder about 250 cells, a
register bit loaded under an enable 3), is:

==================================  ======  ====================================================
part                                cells   basis
==================================  ======  ====================================================
multiplier (gw_logup_mul)           5,900   31 x 31 with radix-4 recoding (17 partial products
                                            of 33 bits, about 500 full adders), the two-step
                                            BabyBear reduction by shifts and adds of gw_fenc,
                                            eight pipeline stages
lane places                         4,500   3 beats x 4 lanes x 124 bits loaded under an
                                            enable, and their index and landing bits
steering from the banks             3,800   each lane place picks one of the eight 124-bit bank
                                            outputs, about 2.5 cells a bit beside its load
                                            select
bank queues                         900     8 queues of 4 entries (line, lane tag, valid)
pair sums                           3,900   8 modular adds a cycle and their pipeline
                                            registers. A modular add is one carry-propagate
                                            add, and its reduction by ``p = 15 * 2^27 + 1`` a
                                            decrement and a 5-bit subtract.
``Z`` accumulator and Z beat        2,200   four 39-bit carry-save accumulators loaded per
                                            beat, and the reduced ``Z`` held for its beat
accumulator adder                   1,100   one modular adder with the x11 path and four
                                            coefficient registers, shared by the extension
                                            products, ``S`` and the reduction of ``Z``
build sequencer, keys and tag       1,100   chain, line and exponent counters, ``v_i`` from
                                            ``i``, the 126-bit tag and its word compare
padding rows, side and pass         1,200   row addresses and counters, head and tail parts,
control                                     table bursts and buffer pointers
other units                         1,100   gw_desc challenge checks and reasons (400),
                                            gw_wdma source select and the limit on trace bursts
                                            ahead (200), gw_decomp group offer (200), gw_mult
                                            and gw_fenc count stream (300)
total                               25,700
==================================  ======  ====================================================

In the plan's terms that is 5,900 for the multiplier, 9,200 for the lanes
and their steering, 7,200 for the adders and 3,400 for the rest. The total
is about 3% over the budget, inside the error of an estimate at these unit
costs, so the budget is at risk and has no margin. The steering and the
pair-sum pipeline are where we would look first. The SRAM of the path is the
16 KiB inverse table and the 2 KiB table-side buffer.

Memories
--------

All memories are built through the project's RAM wrappers (``gw_ram_sp``,
``gw_ram_1r1w``), which place one of the ASAP7 platform macros for any array
above 4,096 bits. A smaller array of 16 entries or more can ask for a macro
too, to save the flops and the enable multiplexers that the library would
otherwise need. gw_wdma does so for its two burst queues and gw_sched for
its schedule window. A register does not go into a macro, however wide. A
one-entry macro, or a register file that holds a few named words, costs
more silicon than the flops it replaces and is hard to place, so the hash
core's state and the waiting digest are flops. No memory is reset.

==============  ========================================  =========  ===============
memory          shape                                     unit       size
==============  ========================================  =========  ===============
read buffer     64 x 256 bit, one port                    gw_rdma    2 KiB
counter banks   8 banks of 128 x 64 bit, 1R1W             gw_mult    8 KiB
tile buffers    2 buffers of 8 banks, each 2 one-port     gw_tile    32 KiB
                macros of 128 x 64 bit
burst queues    2 queues of 32 x 46 bit, 1R1W             gw_wdma    368 bytes
schedule        32 x 46 bit, 1R1W                         gw_sched   184 bytes
window
Keccak state    128 x 64 bit, 1R1W (``KECCAK`` only)      gw_keccak  1 KiB
inverse table   8 banks of 128 x 124 bit, each two        gw_logup   16 KiB
                128 x 64 bit 1R1W macros (``LOGUP``
                only)
table-side      64 x 256 bit in four 64 x 64 bit 1R1W     gw_logup   2 KiB
buffer          macros (``LOGUP`` only)
==============  ========================================  =========  ===============

The default and RIPEMD-160 builds have 43,560 bytes of macros, and the
builds with ``KECCAK`` 44,584. ``LOGUP`` adds 18,432, which gives 61,992 and
63,016 bytes, so every build stays within the 65,536 bytes of 64 KiB.

A tile buffer holds 16 rows of 392 cells, so the two need 24.5 KiB of cells.
A bank word is one row group of 8 cells across its two macros, and row r
goes to bank r mod 8, so a group is one write and 8 rows of a column are one
read of every bank. The one-port macros have no write mask, so every write
covers a whole word.
A 1R1W read of the address being written in the same cycle returns undefined
data. gw_mult and the W order queue of gw_wdma bypass that case. The B order
queue needs no bypass, because the B of a burst comes at least two cycles
after its entry is written.

Budgets
-------

These are design intent. The binding targets and how they are measured are
given in Performance.

========================  ================================================
budget                    plan
========================  ================================================
standard cells            Under 50,000 per instance in the flat
                          synthesis. Unit targets: regs 2k, desc 4k,
                          rdma 3k, pad 1.3k, sched 1.8k, round 4k
                          (with gw_result),
                          decomp 4.3k, mult 8.5k, fenc 9.9k, tile 4.5k,
                          wdma 4k. About 47k in all. We count a full adder
                          as 3 cells, a 32-bit carry-propagate adder as
                          about 250 and a register bit loaded under an
                          enable as 3, since the library has no enable
                          flop.
SRAM macros               At most 64 KiB: tile buffers 32 KiB, counters
                          8 KiB, read buffer 2 KiB, burst queues 368
                          bytes, schedule window 184 bytes. ``KECCAK``
                          adds 1 KiB and ``LOGUP`` 18 KiB.
logUp share               25,000 cells for the LOGUP build's share (see
                          logUp path, Cells).
row-major W occupancy     One beat a cycle from the producer, 16-beat
                          bursts, 32 bursts in flight against a 64-cycle B.
column-major W occupancy  Two-beat bursts, 32 in flight against about 66
                          cycles per burst slot. The ceiling is near 97%.
latency                   Under 300 cycles over the write-beat count in
                          every layout (see Performance, Latency budget).
========================  ================================================

Departures from the architecture plan
-------------------------------------

The specification follows the architecture plan (Glasswort-SWE architecture)
except where a later case showed the plan wrong or a detail was fixed.

=================================  ==========================================
departure                          reason
=================================  ==========================================
The completion ring has a read     Without it a slow host loses records that
pointer ``CRING_HEAD`` written by  the block overwrites on its next lap. A
the host, and a batch starts only  batch now waits for a free slot (DR-15).
when a slot is free.
The forward search after a failed  Stopping only at a batch-end skipped the
batch also stops at a batch-start  next good batch when the failed batch's
and resumes there.                 own batch-end was corrupt or its count
                                   ran into the next batch (DR-12).
Requesting the completion record   An abort that arrived while the record
write is a commit point.           was being written could destroy or
                                   duplicate it (DR-14).
Row-major padding is split into    With all padding first, the Montgomery
head and tail parts.               count encoding after the last real row
                                   was exposed in the latency (DR-13).
A row is 49 groups.                The plan left the width open (up to 64
                                   groups, with 52 as an example). The trace
                                   layout needs 25 groups without lookups
                                   and 24 with, interleaved.
One table entry takes at most 72   The plan bounded it at 480. The trace
hits in a SHA-256 row, 336 in a    layout gives these figures, so every
Keccak row and 96 in a RIPEMD-160  count fits in 31 bits and the plan's
row.                               bound still holds.
The tile banks are not skewed.     A bank word holds a whole row group (two
Row r of a tile goes to bank       128 x 64 macros), so a row group is one
r mod 8.                           write and 8 rows of one column are one
                                   read of every bank. Neither side rotates
                                   lanes, which saves the plan's rotators.
The run pass reads every           gw_rdma keeps its 8 descriptor beats as
descriptor of the batch again,     a queue that frees a beat once gw_desc
small batches included.            has taken it, so no line stays for the
                                   second pass. The re-read hides behind
                                   the head padding rows (see Performance,
                                   Latency budget).
Message read bursts are at most    Every R beat is written into the read
7 beats. Descriptor bursts stay    buffer, and the 56 message slots must hold
at 8.                              8 reserved bursts so that 8 reads can be
                                   outstanding.
The Keccak register file has no    The schedule never reads an entry in the
read bypass.                       cycle it is written. The one lane needed
                                   sooner comes from the result history
                                   (Keccak core, Schedule).
In the Keccak build gw_mult has    With one-entry bank queues alone it takes
a four-entry buffer per lane.      Keccak rows at well under one group a
                                   cycle (Keccak core, Lookup rate).
Row-major trace commands cover     Row commands are counted in rows and run
one row each, raised up to 15      ahead of the data, so no beat product is
rows ahead of the data.            formed. A 49-beat row is cut into bursts
                                   of mostly 16, 16, 16 and 1 beats.
The slot beats of up to 8          The plan wrote every padding row after
padding rows of a logUp pass go    the last real row. Nothing then hides the
first, and their Z beats last.     run-pass reread, the message read and the
                                   first row, about 180 cycles, and the
                                   latency case comes to about 7,420 cycles
                                   against its bound of 7,398.
The Z beat of a real row goes      ``Z`` is known a few cycles after the
after the slot beats of the next   row's last pair, and a SHA-256 row has no
row.                               cycle to spare for it. Written in place it
                                   would cost a few cycles a row.
Table-side beats gather in a       One-beat bursts raised as each beat is
2 KiB buffer and leave as bursts   ready would wait behind whole trace
of up to 16 beats, each raised     bursts, and at one beat every four cycles
once all its beats are in.         the side would stall on them. The buffer
                                   leaves the largest build at 63,016 bytes
                                   of SRAM (DR-26).
The build runs eight prefix        A single chain waits about 28 cycles for
chains, one per bank, in turn.     each 16-cycle product. Taking turns keeps
                                   the multiplier full, and the build takes
                                   about 40,500 cycles against 50,000.
gw_logup takes the challenge that  The check pass already holds the
gw_desc kept from the check pass,  challenge, and the tag is written only
when the run pass starts. The run  when a run pass starts, so it still
pass does not read it again.       never changes for a batch that fails
                                   its checks.
RIPEMD-160 helper constraints      The plan expected linear keys from the
have degree 4 and Keccak ones      same rule as SHA-256. The function groups
degree 5, with fixed selector      and the splits of S in RIPEMD-160 rows,
columns for a row's place in its   and every Keccak position, hold other
block.                             tables or operands in other rows, and no
                                   low-degree form of the control cells
                                   tells those rows apart (DR-29).
=================================  ==========================================

The DR numbers refer to Design review.

RIPEMD-160 rows in gw_decomp
----------------------------

In a RIPEMD-160 batch gw_round hands gw_decomp one record per step-line, so
a step row is five records and the feed-forward row is one. Each record is
read in place on the row interface for its first group, which holds four
record words as halves, exactly like group 0 of a SHA-256 row. The words
that its later groups need go into the keep flops that SHA-256 rows already
use, and we take the record when its second group loads. At one group a
cycle, gw_round then has nine cycles after a step record, or eight after a
block-groups record, to offer the next record before gw_decomp reaches its
first group.

=============  ========================  ===========================  ==========
record         first group, in place     kept for later groups        taken at
=============  ========================  ===========================  ==========
step-line i    10 i (S, T, F, X)         S, T, B, C, D, cs, ct,       10 i + 1
                                         function, split of S
block groups   40 (h0, h4)               h1, h2, h3                   41
feed-forward   0 (h0' to h3')            h4', left and right T_79,    1
                                         c0 to c4
=============  ========================  ===========================  ==========

A second group table, keyed by the group, the row kind, the step's function
and its split of S, picks each group's operation and operands. The second
function group of f1, f3 and f5 is keyed on the limbs of the first one or
their complement, which we form again from the kept B, C and D rather than
keep. A split of 0 turns the two split groups of S into an XOR of S against
zero and a zero group. The control group carries the row number in lane 1
and zero in lane 3. Operands and packed words that only RIPEMD-160 rows use
sit in generate blocks behind the default arms of the shared selects, so a
build without the path keeps its own selects unchanged.

gw_desc takes hash code 3 in a build with ``RIPEMD`` 1 and rejects it with
reason 11 otherwise. Reason 10 is no longer given. The row total adds 41 rows
per block as three shifted copies of the block count (32 + 8 + 1) in the
same carry-propagate add. A RIPEMD-160 entry of up to 2^17 blocks, or a message of
up to 2^23 bytes, can still fit the height, so that build keeps one more bit
of entry size in the check pass and the run pass. A continuation's
chaining-state read stays 32 bytes, and gw_pad uses the first 20.
