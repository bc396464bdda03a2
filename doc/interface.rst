Interface
=========

This page fixes everything seen at the ports of ``gw_top``: the signals, the
way the block uses AXI, the registers, the descriptor and completion formats,
what happens on every error and on reset, and the outcome wherever two
requests meet on one address or resource. The trace itself is fixed in Trace
layout and the cell encodings in Field encodings.

Parameter
---------

===============  ============  ======  =======================================
name             type          range   use
===============  ============  ======  =======================================
``INSTANCE_ID``  int unsigned  0 to 7  Reported in ``ID[2:0]`` and in every
                                       completion record. Nothing else depends
                                       on it.
``KECCAK``       bit           0 or 1  1 builds the Keccak-256 and SHA3-256
                                       path. Default 0. It is the same in
                                       every instance of a chip.
``RIPEMD``       bit           0 or 1  1 builds the RIPEMD-160 path. Default
                                       0. It is the same in every instance
                                       of a chip.
``LOGUP``        bit           0 or 1  1 builds the logUp helper-column path
                                       (see logUp batches). Default 0. It is
                                       the same in every instance of a chip.
===============  ============  ======  =======================================

Ports
-----

All ports are synchronous to ``clk``. Directions are seen from the block.

Clock, reset and interrupt:

==========  ===  =====  ==================================================
port        dir  width  description
==========  ===  =====  ==================================================
``clk``     in   1      The one clock for the core and all three ports.
``rst_n``   in   1      Synchronous reset, active low (see Reset).
``irq``     out  1      Level interrupt, high while any bit is set in both
                        ``IRQ_STATUS`` and ``IRQ_ENABLE``.
==========  ===  =====  ==================================================

AXI4-Lite register slave:

===================  ===  =====  =========================================
port                 dir  width  description
===================  ===  =====  =========================================
``s_axil_awvalid``   in   1      write address valid
``s_axil_awready``   out  1      write address ready
``s_axil_awaddr``    in   12     byte offset of the register
``s_axil_awprot``    in   3      ignored
``s_axil_wvalid``    in   1      write data valid
``s_axil_wready``    out  1      write data ready
``s_axil_wdata``     in   32     write data
``s_axil_wstrb``     in   4      byte enables
``s_axil_bvalid``    out  1      write response valid
``s_axil_bready``    in   1      write response ready
``s_axil_bresp``     out  2      always OKAY
``s_axil_arvalid``   in   1      read address valid
``s_axil_arready``   out  1      read address ready
``s_axil_araddr``    in   12     byte offset of the register
``s_axil_arprot``    in   3      ignored
``s_axil_rvalid``    out  1      read data valid
``s_axil_rready``    in   1      read data ready
``s_axil_rdata``     out  32     read data
``s_axil_rresp``     out  2      always OKAY
===================  ===  =====  =========================================

AXI4 read master:

==================  ===  =====  ==========================================
port                dir  width  description
==================  ===  =====  ==========================================
``m_axi_arvalid``   out  1      read address valid
``m_axi_arready``   in   1      read address ready
``m_axi_araddr``    out  48     burst address, 32-byte aligned
``m_axi_arlen``     out  8      beats minus one, 0 to 7
``m_axi_arsize``    out  3      always ``3'b101`` (32 bytes)
``m_axi_arburst``   out  2      always INCR (``2'b01``)
``m_axi_arcache``   out  4      always ``4'b0011``
``m_axi_arprot``    out  3      always ``3'b000``
``m_axi_rvalid``    in   1      read data valid
``m_axi_rready``    out  1      read data ready
``m_axi_rdata``     in   256    read data, byte ``k`` in bits ``8k+7:8k``
``m_axi_rresp``     in   2      read response
``m_axi_rlast``     in   1      last beat of the burst
==================  ===  =====  ==========================================

AXI4 write master:

==================  ===  =====  ==========================================
port                dir  width  description
==================  ===  =====  ==========================================
``m_axi_awvalid``   out  1      write address valid
``m_axi_awready``   in   1      write address ready
``m_axi_awaddr``    out  48     burst address, 32-byte aligned
``m_axi_awlen``     out  8      beats minus one, 0 to 15
``m_axi_awsize``    out  3      always ``3'b101`` (32 bytes)
``m_axi_awburst``   out  2      always INCR (``2'b01``)
``m_axi_awcache``   out  4      always ``4'b0011``
``m_axi_awprot``    out  3      always ``3'b000``
``m_axi_wvalid``    out  1      write data valid
``m_axi_wready``    in   1      write data ready
``m_axi_wdata``     out  256    write data, byte ``k`` in bits ``8k+7:8k``
``m_axi_wstrb``     out  32     byte enables
``m_axi_wlast``     out  1      last beat of the burst
``m_axi_bvalid``    in   1      write response valid
``m_axi_bready``    out  1      write response ready
``m_axi_bresp``     in   2      write response
==================  ===  =====  ==========================================

The masters have no ID, lock, QoS, region or user signals. The fabric sees a
single ID for each, so read data and write responses return in order.

AXI usage
---------

Both masters follow these rules.

* Every burst is INCR with 32-byte beats, starts on a 32-byte boundary and
  never crosses a 4 KiB boundary.
* A read burst is at most 8 beats and a write burst at most 16.
* At most 8 read bursts are outstanding (AR accepted, last R beat not yet
  received) and at most 32 write bursts (AW accepted, B not yet received).
* W beats are sent only for bursts whose AW has been accepted, in AW order.
  Every AW gets exactly ``awlen + 1`` W beats, with ``wlast`` on the last one
  and only there.
* An RRESP or BRESP of SLVERR (``2'b10``) or DECERR (``2'b11``) is an error.
  OKAY and EXOKAY are both taken as success.

What the read master reads:

* Descriptors, in lines of up to 8 descriptors at ``DRING_BASE + 32 i``. A
  line never reads past the tail or past the end of the ring. The run pass
  reads the batch's descriptors a second time, and the search for the next
  batch may read some a third time.
* A chaining state, as one beat at its 32-byte aligned address.
* Message and continuation data, as exactly the 32-byte beats that hold at
  least one byte of the range ``[address, address + length)``. A message of
  length 0 is not read.

What the write master writes:

* Trace cells, result slots and the multiplicity table of the running
  batch, within the regions defined in Trace layout (Memory image). In a
  logUp pass these are the helper rows, the result slots and the table side
  (Trace layout, Memory image of a logUp pass).
* The completion record, one beat at ``CRING_BASE + 32 i``.

``wstrb`` is all ones except in two cases. In column-major layout, the
column bursts of a short last tile (height not a multiple of 16) enable only
the bytes of the rows that exist, which are a prefix of the last beat. In a
batch that is being stopped, beats of bursts already issued that have no data
left go out with ``wstrb`` zero (see Batch stop).

Port timing
-----------

Every output of ``gw_top`` is driven straight from a flop or tied to a
constant, and none depends combinationally on an input. ``make elab`` checks
this on the elaborated design and fails when an output has a driver other
than a flop or is wired to an input. Output bits tied to a constant have no
driver and pass, since no timing path ends at them. These are
``m_axi_arsize``, ``m_axi_arburst``, ``m_axi_arcache`` and ``m_axi_arprot``,
the same four AW outputs, the upper bits of ``m_axi_arlen`` and
``m_axi_awlen``, the low five address bits, ``s_axil_bresp`` and
``s_axil_rresp``.

Inputs are not registered at the pins (``m_axi_rdata`` goes to the read
buffer macro and ``m_axi_arready`` into the issue logic, for example). The
constraint file closes the block for the port timing below, on one 2,083 ps
clock with 80 ps of setup and 30 ps of hold uncertainty. Every delay counts
from the clock edge at the clock pin of gw_rdma's AR valid flop (the flop
that drives ``m_axi_arvalid``) rather than at ``clk``, so the chip's clock
tree must bring the fabric's flops on these paths to the same insertion
delay.

=======  =====================================  =====================================
ports    latest                                 earliest
=======  =====================================  =====================================
inputs   valid 625 ps (30%) after the edge,     change no earlier than 104 ps (5%)
         driven by a BUFx2                      after the edge
outputs  the fabric may take 625 ps (30%) from  the fabric's shortest path to its
         the pin to its capturing flop, setup   capturing flop exceeds that flop's
         included, with a 4 fF load             hold time by at least 104 ps
=======  =====================================  =====================================

A beat on the AR, AW or W outputs stays there, VALID and payload unchanged,
until its handshake. This holds during batch stop as well, where only beats
not yet on the pins become ``wstrb``-zero fillers. W is sent from a
two-entry buffer, so a beat goes out in every cycle in which ``m_axi_wready``
is high and the block has data.

The readies of the register slave are flops as well. The slave picks the
next access one cycle ahead, while it is idle or in the cycle the previous
response is taken, with the order rules of Same-cycle and overlapping
outcomes. A read offered to an idle slave in cycle n is therefore taken at
the end of cycle n + 1, and so is a read that waits behind a write response
taken at the end of cycle n. ``irq`` is registered too. A register write
takes effect at the edge after the one that accepts it, and a completion is
posted at the edge after its record's B handshake. ``irq`` rises in the
cycle after an enabled ``IRQ_STATUS`` bit is set and falls in the cycle
after the last one is cleared or disabled.

Register map
------------

Registers are 32 bits wide at 4-byte aligned offsets. Address bits 1 and 0
are ignored. A read of an unmapped offset returns 0, a write to one is
ignored, and both get OKAY. A write updates only the bytes whose ``wstrb``
bit is set, and a write-1 bit (``CTRL.ABORT``, ``CTRL.RESTART``, the bits of
``IRQ_STATUS``) acts only when its byte is enabled. A write with ``wstrb``
all zero has no effect at all. Any other write to ``DRING_SIZE`` or
``CRING_SIZE`` resets that ring's pointers, to ``DRING_TAIL`` rings the
doorbell, and to ``ERR_LOG`` clears the log, whichever bytes are enabled.
Reserved bits read as 0 and ignore writes. Every register resets to 0 except
``ID`` and ``STATUS.CLEARING``, which reads 1 from the first cycle after reset
until the counter clearing pass ends.

The slave takes one access at a time. The write address and write data may
arrive in either order or together, and a new access is accepted only after
the response of the previous one has been accepted.

======  ==================  ===========  ====================================
offset  name                access       content
======  ==================  ===========  ====================================
0x000   ``ID``              RO           magic, version, instance
0x004   ``CTRL``            RW, W1       enable, abort, restart
0x008   ``STATUS``          RO           busy, halted, clearing
0x010   ``DRING_BASE_LO``   RW           descriptor ring base, low
0x014   ``DRING_BASE_HI``   RW           descriptor ring base, high
0x018   ``DRING_SIZE``      RW           descriptor ring size
0x01C   ``DRING_HEAD``      RW           next descriptor the block reads
0x020   ``DRING_TAIL``      RW           doorbell
0x030   ``CRING_BASE_LO``   RW           completion ring base, low
0x034   ``CRING_BASE_HI``   RW           completion ring base, high
0x038   ``CRING_SIZE``      RW           completion ring size
0x03C   ``CRING_HEAD``      RW           host read position
0x040   ``CRING_TAIL``      RO           next record slot
0x050   ``IRQ_STATUS``      RW1C         interrupt causes
0x054   ``IRQ_ENABLE``      RW           interrupt enables
0x060   ``ERR_LOG``         RO, W clear  first error since cleared
0x064   ``ERR_ADDR_LO``     RO           address of that error, low
0x068   ``ERR_ADDR_HI``     RO           address of that error, high
0x070   ``CNT_BATCHES``     RO           completions posted
0x074   ``CNT_ERRORS``      RO           completions posted with an error
0x078   ``CNT_BLOCKS``      RO           blocks hashed
0x07C   ``CNT_BEATS``       RO           W beats sent
======  ==================  ===========  ====================================

ID (0x000)
~~~~~~~~~~

=======  ===========  ======  =============  ===========================
bits     field        access  reset          meaning
=======  ===========  ======  =============  ===========================
31:16    MAGIC        RO      0x6757         fixed
15:8     VERSION      RO      0x12           fixed
7        reserved     RO      0
6        LOGUP        RO      LOGUP          1 when the build has the logUp
                                             path
5        RIPEMD       RO      RIPEMD         1 when the build has RIPEMD-160
4        KECCAK       RO      KECCAK         1 when the build has Keccak-256
                                             and SHA3-256
3        SHA256       RO      1              the build has SHA-256
2:0      INSTANCE     RO      INSTANCE_ID    the instance's parameter
=======  ===========  ======  =============  ===========================

CTRL (0x004)
~~~~~~~~~~~~

=======  ==========  ======  =====  ===========================================
bits     field       access  reset  meaning
=======  ==========  ======  =====  ===========================================
31:3     reserved    RO      0
2        RESTART     W1      0      Writing 1 leaves the halted state, and the
                                    block fetches again from ``DRING_HEAD``.
                                    No effect when not halted. Reads 0.
1        ABORT       W1      0      Writing 1 ends the running batch with
                                    status ABORTED (see Abort). Reads 0.
0        ENABLE      RW      0      While 1 the block fetches descriptors and
                                    starts batches. Clearing it lets a running
                                    batch finish and starts no new one.
=======  ==========  ======  =====  ===========================================

Note that ``ENABLE`` is an ordinary read-write bit in the same byte, so a
host that aborts and wants to keep the block running writes ``0x3``, not
``0x2``.

STATUS (0x008)
~~~~~~~~~~~~~~

=======  ==========  ======  =====  ===========================================
bits     field       access  reset  meaning
=======  ==========  ======  =====  ===========================================
31:3     reserved    RO      0
2        CLEARING    RO      1      The counter clearing pass after reset is
                                    running.
1        HALTED      RO      0      The descriptor ring is halted until
                                    ``CTRL.RESTART``.
0        BUSY        RO      0      A batch, a descriptor fetch or the search
                                    for the next batch is in progress, or an
                                    AXI transfer is outstanding.
=======  ==========  ======  =====  ===========================================

Ring registers (0x010 to 0x040)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Both rings are arrays of 32-byte entries in memory. A ring of ``2^k``
entries has pointers of ``k + 1`` bits: bits ``k-1:0`` are the index of an
entry and bit ``k`` is a wrap bit that toggles each time the pointer passes
the end of the ring. A ring is empty when its head and tail are equal, and
full when their indices are equal and their wrap bits differ. Pointer bits
above bit ``k`` are ignored on write and read as 0.

=========  ==================  =======  ======  =====  ==========================================
offset     register            bits     access  reset  meaning
=========  ==================  =======  ======  =====  ==========================================
0x010      ``DRING_BASE_LO``   31:5     RW      0      Descriptor ring base, bits 31:5.
                               4:0      RO      0      The base is 32-byte aligned.
0x014      ``DRING_BASE_HI``   15:0     RW      0      Descriptor ring base, bits 47:32.
0x018      ``DRING_SIZE``      4:0      RW      0      ``k``, the log2 of the number of entries,
                                                       1 to 16. Any other value disables the ring.
                                                       Writing it sets ``DRING_HEAD`` and
                                                       ``DRING_TAIL`` to 0.
0x01C      ``DRING_HEAD``      16:0     RW      0      The next descriptor the block will read as
                                                       a batch-start. The block moves it past
                                                       each batch (see Finding the next batch).
0x020      ``DRING_TAIL``      16:0     RW      0      One past the last descriptor the host has
                                                       posted. Writing it is the doorbell.
0x030      ``CRING_BASE_LO``   31:5     RW      0      Completion ring base, bits 31:5.
                               4:0      RO      0      The base is 32-byte aligned.
0x034      ``CRING_BASE_HI``   15:0     RW      0      Completion ring base, bits 47:32.
0x038      ``CRING_SIZE``      4:0      RW      0      ``k`` for the completion ring, 1 to 16.
                                                       Any other value disables the ring. Writing
                                                       it sets ``CRING_HEAD`` and ``CRING_TAIL``
                                                       to 0.
0x03C      ``CRING_HEAD``      16:0     RW      0      One past the last record the host has
                                                       consumed.
0x040      ``CRING_TAIL``      16:0     RO      0      Where the next record goes. It moves when
                                                       the record's B returns OKAY.
=========  ==================  =======  ======  =====  ==========================================

The base and size registers of both rings and ``DRING_HEAD`` can be written
only while ``STATUS.BUSY`` is 0. A write to them while ``BUSY`` is 1 is
ignored. The pointers of a disabled ring hold 0 and ignore writes.
While either ring is disabled, no batch starts.

The host must never post more descriptors than the ring holds, that is
``DRING_TAIL - DRING_HEAD`` (taken over ``k + 1`` bits) never exceeds
``2^k``. It must not change a descriptor after ringing the doorbell for it,
until the batch's completion has been posted.

IRQ_STATUS and IRQ_ENABLE (0x050, 0x054)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

=======  ==========  ===================  =====  ======================================
bits     field       access               reset  set when
=======  ==========  ===================  =====  ======================================
31:3     reserved    RO                   0
2        HALT        RW1C / RW            0      The descriptor ring halts.
1        ERROR       RW1C / RW            0      A record with a non-zero status is
                                                 posted, or a completion write fails.
0        DONE        RW1C / RW            0      A record is posted for a batch whose
                                                 batch-end has IRQ set, or for any
                                                 batch with a non-zero status.
=======  ==========  ===================  =====  ======================================

``IRQ_STATUS`` bits are cleared by writing 1 to them. ``IRQ_ENABLE`` holds
one enable per bit, and ``irq`` is the OR of ``IRQ_STATUS & IRQ_ENABLE``.
If a set and a clear meet in one cycle, the bit stays set.

ERR_LOG and ERR_ADDR (0x060 to 0x068)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

=================  =======  ======  =====  ======================================
register           bits     access  reset  meaning
=================  =======  ======  =====  ======================================
``ERR_LOG``        31:17    RO      0
                   16       RO      0      VALID, 1 once an error is logged
                   15:8     RO      0      malformed reason for status 3, else 0
                   7:0      RO      0      status code of the error
``ERR_ADDR_LO``    31:0     RO      0      error address, bits 31:0
``ERR_ADDR_HI``    31:16    RO      0
                   15:0     RO      0      error address, bits 47:32
=================  =======  ======  =====  ======================================

The log holds the first error since it was last cleared. A batch's error
is logged when its record is posted, so a batch whose record write fails
logs status 6 instead. While ``VALID`` is
1 later errors leave it alone (they still reach their completion records).
Writing any value to ``ERR_LOG`` clears all three registers. The address is
the one the completion record carries (see Completion record), and for a
completion write error it is the address of the record.

Counters (0x070 to 0x07C)
~~~~~~~~~~~~~~~~~~~~~~~~~

================  ===========================================================
register          counts
================  ===========================================================
``CNT_BATCHES``   Completion records posted (their B returned OKAY).
``CNT_ERRORS``    Completion records posted with a non-zero status.
``CNT_BLOCKS``    Blocks whose hash finished (64-byte SHA-256 and RIPEMD-160
                  blocks and 136-byte Keccak blocks alike). In a batch that ends with an
                  error this can be any number up to the batch's blocks.
``CNT_BEATS``     W handshakes on the write master, of every kind, including
                  the completion record and beats sent with ``wstrb`` zero.
================  ===========================================================

The counters are 32 bits, read-only, reset to 0 and wrap.

Programming example
~~~~~~~~~~~~~~~~~~~

A host bringing up an instance with a 64-entry descriptor ring at
``0x1_0000_0000`` and a 16-entry completion ring at ``0x1_0000_1000`` writes:

============  ===============  ==========================================
offset        value            effect
============  ===============  ==========================================
0x010         ``0x00000000``   descriptor ring base, low
0x014         ``0x00000001``   descriptor ring base, high
0x018         ``0x00000006``   64 entries, head and tail 0
0x030         ``0x00001000``   completion ring base, low
0x034         ``0x00000001``   completion ring base, high
0x038         ``0x00000004``   16 entries, head and tail 0
0x054         ``0x00000007``   all interrupts enabled
0x004         ``0x00000001``   enable
============  ===============  ==========================================

It then writes three descriptors to entries 0 to 2 and writes 3 to
``DRING_TAIL``. When the completion arrives, ``CRING_TAIL`` reads 1 and
``DRING_HEAD`` reads 3, and the host writes 1 to ``CRING_HEAD`` once it has
read the record.

Descriptors
-----------

A descriptor is 32 bytes, 32-byte aligned, read as eight little-endian
32-bit words ``w0`` to ``w7``. The type is in ``w0[3:0]``.

====  ================
type  descriptor
====  ================
1     batch-start
2     message
3     continuation
4     batch-end
5     challenge
====  ================

A batch is a batch-start, ``count - 2`` entries (messages and continuations
in any mix) and a batch-end, in consecutive ring entries. Entries are
numbered from 0 in ring order. Entry ``m`` writes result slot ``m``. Every
reserved field must be zero.

A logUp batch (see logUp batches) has a challenge right behind its
batch-start, at offset 1. Its entries are the descriptors at offsets 2 to
``count - 2``, ``count - 3`` of them, numbered from 0, so entry ``m`` sits
at offset ``m + 2`` and still writes result slot ``m``. ``count`` counts
every descriptor from the batch-start to the batch-end, the challenge
included.

Batch-start
~~~~~~~~~~~

====  =======  =================  =============================================
word  bits     field              values
====  =======  =================  =============================================
w0    3:0      type               1
w0    4        layout             0 row-major, 1 column-major
w0    6:5      field              0 BabyBear, 1 KoalaBear, 2 Goldilocks,
                                  3 reserved
w0    7        encoding           0 canonical, 1 Montgomery
w0    9:8      hash               0 SHA-256, 1 Keccak-256, 2 SHA3-256,
                                  3 RIPEMD-160
w0    10       logUp              1 runs the batch as a logUp pass
w0    15:11    reserved           0
w0    31:16    count              descriptors from this batch-start up to and
                                  including its batch-end, 2 to 65,535 and at
                                  most the ring's size
w1    22:0     height             rows in the trace, 64 to 4,194,304
w1    31:23    reserved           0
w2    31:0     column stride      bytes between columns in column-major
                                  layout, a multiple of 64 and at least
                                  ``height * cell bytes``. Ignored in
                                  row-major layout (any value).
w3    15:0     trace base         bits 47:32
w3    31:16    result base        bits 47:32
w4    31:0     trace base         bits 31:0, 64-byte aligned
w5    31:0     result base        bits 31:0, 32-byte aligned
w6    31:0     multiplicity base  bits 31:0, 32-byte aligned
w7    15:0     multiplicity base  bits 47:32
w7    31:16    batch tag          any value, copied to the completion record
====  =======  =================  =============================================

Message
~~~~~~~

====  =======  ==========  ====================================================
word  bits     field       values
====  =======  ==========  ====================================================
w0    3:0      type        2
w0    31:4     reserved    0
w1    31:0     reserved    0
w2    31:0     length      bits 31:0 of the length in bytes
w3    0        length      bit 32 of the length. The length is 0 to 2^32.
w3    31:1     reserved    0
w4    31:0     address     bits 31:0, any alignment
w5    15:0     address     bits 47:32
w5    31:16    reserved    0
w6    31:0     reserved    0
w7    31:0     reserved    0
====  =======  ==========  ====================================================

In a SHA-256 batch a message of length ``L`` is padded as SHA-256 pads it
and makes ``floor((L + 72) / 64)`` blocks. In a RIPEMD-160 batch it is
padded as RIPEMD-160 pads it (the same bytes with a little-endian length)
and makes the same number of blocks. In a Keccak-256 or SHA3-256 batch
it is padded as Trace layout (Keccak rows) gives and makes ``floor(L / 136) +
1`` blocks. Its result slot receives the digest in its own hash's byte
order: for SHA-256 ``H0`` first with each word big-endian, for RIPEMD-160
``h0`` to ``h4`` with each word little-endian (20 bytes) followed by 12 zero
bytes, and for Keccak-256 and SHA3-256 the first 32 output bytes of FIPS 202
(lanes 0 to 3 of the state, each little-endian).

Continuation
~~~~~~~~~~~~

====  =======  ======================  ========================================
word  bits     field                   values
====  =======  ======================  ========================================
w0    3:0      type                    3
w0    31:4     reserved                0
w1    31:0     reserved                0
w2    31:0     block count             1 to 2^26
w3    31:0     reserved                0
w4    31:0     block address           bits 31:0, any alignment
w5    15:0     block address           bits 47:32
w5    31:16    reserved                0
w6    31:0     chaining-state address  bits 31:0, 32-byte aligned
w7    15:0     chaining-state address  bits 47:32
w7    31:16    reserved                0
====  =======  ======================  ========================================

A continuation hashes ``block count`` whole 64-byte blocks from the block
address, unpadded, starting from the chaining state at its address. In a
SHA-256 batch the chaining state is 32 bytes in SHA-256 output order
(``H0`` first, each word big-endian). In a RIPEMD-160 batch it is the first
20 bytes at its address, ``h0`` first and each word little-endian, and the
12 bytes after them are ignored. Either way it has the layout of a result
slot of its hash, and the result slot receives the new chaining state, also
unfinalized. In a Keccak-256 or SHA3-256 batch a continuation is malformed
(reason 12), because the 200-byte Keccak state does not fit a result slot.

Batch-end
~~~~~~~~~

====  =======  ==========  ====================================================
word  bits     field       values
====  =======  ==========  ====================================================
w0    3:0      type        4
w0    4        IRQ         1 sets ``IRQ_STATUS.DONE`` when the batch completes
                           with status OK
w0    31:5     reserved    0
w1    31:0     reserved    0 (and likewise ``w2`` to ``w7``)
====  =======  ==========  ====================================================

Challenge
~~~~~~~~~

====  =======  ==========  ====================================================
word  bits     field       values
====  =======  ==========  ====================================================
w0    3:0      type        5
w0    31:4     reserved    0
w1    31:0     ``α0``      coefficient of 1, below ``p``
w2    31:0     ``α1``      coefficient of ``x``, below ``p``
w3    31:0     ``α2``      coefficient of ``x^2``, below ``p``
w4    31:0     ``α3``      coefficient of ``x^3``, below ``p``
w5    31:0     reserved    0 (and likewise ``w6`` and ``w7``)
====  =======  ==========  ====================================================

The challenge is ``α = α0 + α1 x + α2 x^2 + α3 x^3`` in BabyBear's
degree-4 extension (Trace layout, Extension field). Each coefficient is a
plain integer below ``p = 2,013,265,921`` (``0x7800_0001``), in every
encoding, and ``α1``, ``α2`` and ``α3`` must not all be zero. A challenge
belongs at offset 1 of a logUp batch and nowhere else.

Example
~~~~~~~

A row-major BabyBear batch in canonical form, with one 55-byte message at
``0x9000_0013``, a height of 128 rows, tag ``0x0042``, trace at
``0x8000_0000``, results at ``0x8010_0000`` and the table at
``0x8010_1000``, is three descriptors:

==============  ==========  ==========  ==========  ==========  ==========  ==========  ==========  ==========
descriptor      w0          w1          w2          w3          w4          w5          w6          w7
==============  ==========  ==========  ==========  ==========  ==========  ==========  ==========  ==========
batch-start     0x00030001  0x00000080  0x00000000  0x00000000  0x80000000  0x80100000  0x80101000  0x00420000
message         0x00000002  0x00000000  0x00000037  0x00000000  0x90000013  0x00000000  0x00000000  0x00000000
batch-end       0x00000014  0x00000000  0x00000000  0x00000000  0x00000000  0x00000000  0x00000000  0x00000000
==============  ==========  ==========  ==========  ==========  ==========  ==========  ==========  ==========

The message makes one block, so 65 real rows and 63 padding rows. The batch
writes 200,704 trace bytes from ``0x8000_0000``, one 32-byte result slot and
3,296 table bytes, and sets ``IRQ_STATUS.DONE`` when its record is posted.

The logUp pass of the same batch, with tag ``0x0043``, helper rows at
``0x8800_0000``, the table side at ``0x8020_0000`` and the challenge ``α =
0x1234_5678 + 0x0BAD_F00D x + 0x00C0_FFEE x^3``, is four descriptors:

==============  ==========  ==========  ==========  ==========  ==========  ==========  ==========  ==========
descriptor      w0          w1          w2          w3          w4          w5          w6          w7
==============  ==========  ==========  ==========  ==========  ==========  ==========  ==========  ==========
batch-start     0x00040401  0x00000080  0x00000000  0x00000000  0x88000000  0x80100000  0x80200000  0x00430000
challenge       0x00000005  0x12345678  0x0BADF00D  0x00000000  0x00C0FFEE  0x00000000  0x00000000  0x00000000
message         0x00000002  0x00000000  0x00000037  0x00000000  0x90000013  0x00000000  0x00000000  0x00000000
batch-end       0x00000014  0x00000000  0x00000000  0x00000000  0x00000000  0x00000000  0x00000000  0x00000000
==============  ==========  ==========  ==========  ==========  ==========  ==========  ==========  ==========

It writes 128 helper rows of 1,568 bytes (200,704 bytes) from
``0x8800_0000``, result slot 0 again with the same 32 bytes, and 26,368
table-side bytes from ``0x8020_0000``, 7,098 W beats with the record. The
trace and table of the trace pass are left as they are.

Batch checks
------------

Before a batch writes anything, the check pass reads its descriptors in ring
order from the batch-start and checks each one. It stops at the first fault.
A batch that fails a check never starts, and its completion record is the
only write it makes.

Within one descriptor, the fault with the lowest reason number below is the
one reported. A fault in an earlier descriptor wins over one in a later
descriptor. The offset of the faulting descriptor from the batch-start goes
into the record.

======  ====================  ===================================================
reason  name                  the descriptor is malformed when
======  ====================  ===================================================
1       type                  Its type is not 1 to 5, or it is at the start of a
                              batch (the ring head) and is not a batch-start.
2       reserved field        A reserved field is not zero.
3       alignment             The trace base is not 64-byte aligned, the result or
                              multiplicity base is not 32-byte aligned, or a
                              chaining-state address is not 32-byte aligned.
4       length                A message is longer than 2^32 bytes, or a
                              continuation's block count is 0 or above 2^26.
5       height                The height is below 64 or above 2^22.
6       count                 The count is below 2 or above the ring's size (at
                              the batch-start), the descriptor at offset
                              ``count - 1`` is not a batch-end, or a batch-start
                              or batch-end sits at an offset from 1 to
                              ``count - 2``.
7       field and encoding    The field is 3, or the field is Goldilocks with
                              Montgomery encoding.
8       chaining state        A continuation's chaining state lies in the
                              batch's result region, ``[result base, result base
                              + 32 e)`` for a batch of ``e`` entries.
9       column stride         In column-major layout, the stride is not a
                              multiple of 64 or is below ``height * cell bytes``
                              (4 for BabyBear and KoalaBear, 8 for Goldilocks).
10      hash code             Never reported. Every hash code names a hash
                              since RIPEMD-160 took code 3, and the number is
                              kept so that no other reason moves.
11      hash not built        The batch-start names Keccak-256 or SHA3-256 and
                              the build has ``KECCAK`` 0, or names RIPEMD-160
                              and the build has ``RIPEMD`` 0.
12      Keccak continuation   A continuation sits in a Keccak-256 or SHA3-256
                              batch.
13      logUp not built       The batch-start has the logUp bit and the build has
                              ``LOGUP`` 0.
14      logUp field           The batch-start has the logUp bit and a field other
                              than BabyBear.
15      logUp layout          The batch-start has the logUp bit and column-major
                              layout.
16      challenge place       In a batch with the logUp bit, the descriptor at
                              offset 1 is not a challenge (reported at offset 1).
                              Or a challenge sits at any other offset, or in a
                              batch without the logUp bit (reported at its own
                              offset).
17      challenge range       A challenge coefficient (``w1`` to ``w4``) is not
                              below ``p``.
18      challenge in base     The challenge's ``α1``, ``α2`` and ``α3`` are all
        field                 zero.
======  ====================  ===================================================

Reasons 13 to 18 apply in every build, so the default build rejects a
logUp batch-start with reason 13 and a challenge in an ordinary batch with
reason 16. A logUp batch-start in KoalaBear on that build is reason 13, and
one in Goldilocks with Montgomery encoding is reason 7 on any build. A
challenge with a reserved bit set and a coefficient of ``p`` is reason 2. A
batch-end at offset 1 of a logUp batch is reason 6 when the count is 3 or
more, and reason 16 when the count is 2, because offset 1 is then where the
batch-end belongs.

The check pass also sums the rows. In a SHA-256 batch a message of length
``L`` makes ``floor((L + 72) / 64)`` blocks, a continuation makes its block
count, and every block makes 65 rows. A RIPEMD-160 batch counts blocks the
same way, and every block makes 41 rows. In a Keccak-256 or SHA3-256 batch a
message makes ``floor(L / 136) + 1`` blocks of 170 rows. When the running total first exceeds the height,
the batch ends with status OVERFLOW, reported at that entry's offset. A
malformed fault in the same descriptor wins over the overflow.

A batch with no entries (count 2, or 3 for a logUp batch) is valid. It
writes ``height`` padding rows and an all-zero multiplicity table (in a
logUp pass, helper rows with ``Z`` zero and an all-zero table side) and
posts a completion. A SHA-256 batch fills its
height exactly only when the height is a multiple of 65 (so never a power of
two), and heights below 65 hold only an empty batch. A Keccak batch fills it
only at a multiple of 170, and heights below 170 hold only an empty batch.
A RIPEMD-160 batch fills it at a multiple of 41.

The check pass reads only descriptors the host has posted. When it needs a
descriptor at or past ``DRING_TAIL``, it waits for the doorbell. An abort
ends that wait.

Regions and overlaps
--------------------

A batch writes its trace region, its result region (``32 (count - 2)``
bytes from the result base) and its multiplicity region (824 cells from the
multiplicity base), as defined in Trace layout (Memory image), and then one
completion record. A logUp pass writes the regions of Trace layout (Memory
image of a logUp pass) instead: ``4 W_h height`` bytes of helper rows from
the trace base, ``32 (count - 3)`` bytes of result slots and the 26,368
bytes of the table side from the multiplicity base.

Reads and writes of one batch are not ordered against each other. A message
or chaining state that overlaps the batch's own trace, result or
multiplicity region reads either the old or the new contents of the bytes
concerned. The one overlap a host would build on purpose, a continuation
whose chaining state is an earlier result slot of the same batch, is
rejected (reason 8), because its read would race the write of that slot.

The block does not check that a region or a source stays below 2^48, and the
host must keep every one inside the address space.

logUp batches
-------------

A build with ``LOGUP`` (``ID.LOGUP`` reads 1) runs a batch whose batch-start
has the logUp bit as a logUp pass. The pass computes the helper columns of
a logUp lookup argument over the trace that the same batch makes, for the
challenge in its challenge descriptor (see Trace layout, logUp helper rows).
A prover draws the challenge only after it has committed the trace and its
multiplicities, so the host runs each batch twice: first as an ordinary
trace pass, and then, with the challenge, as a logUp pass.

The logUp pass reads and hashes the messages again and rebuilds every row.
In place of the trace it writes helper rows, ``W_h`` cells each (392 for
SHA-256, 328 for RIPEMD-160 and 680 for Keccak-256 and SHA3-256),
row-major from the trace base. It writes every result slot again with the
same 32 bytes as the trace pass. In place of the multiplicity table it
writes the table side, 824 beats of 32 bytes from the multiplicity base.
Then it posts its completion record as any batch does.

The block keeps nothing from the trace pass. For the helper rows to belong
to a committed trace, the host must post the same batch: the same entries
in the same order, over the same message bytes and chaining states, with a
batch-start of the same height and hash. The trace base and multiplicity
base of the logUp pass say where the helper rows and the table side go, and
the host would normally choose them so that the committed trace and table
stay intact. A logUp batch is BabyBear and row-major, whatever layout and
encoding the trace pass used.

The inverse table
~~~~~~~~~~~~~~~~~

The block keeps the inverses ``1 / (α - v_i)`` of the 824 keys in a table
of its own, in the encoding of the batch it was built for, and tags the
table with that challenge and encoding. After the check pass of a logUp
batch it builds the table again if the table is invalid or its tag differs
from the batch's challenge or encoding. The build takes at most 50,000
cycles (see Performance), and the batch's helper rows wait for it. A logUp
batch whose challenge and encoding match the tag uses the table as it
stands. Every table of one proof uses one challenge, so normally only the
first logUp batch of a proof builds.

* Reset leaves the table invalid.
* An error or abort while a build runs leaves the table invalid, so the
  next logUp batch builds it whatever its challenge.
* An error or abort after the build has ended leaves the table valid.
* A malformed or overflowing logUp batch ends in its check pass and does not
  build, so the table keeps its state and tag.
* Trace passes neither use nor change the table.

Software never needs to know the table's state. A logUp batch writes the
same bytes and posts the same record whether or not it built the table,
and only the time it takes differs.

Completion record
-----------------

Each batch posts one 32-byte record, written as one beat at
``CRING_BASE + 32 * index``, where ``index`` is the index part of
``CRING_TAIL``. The record is written only after every B of the batch has
returned.

====  =======  ================  ===============================================
word  bits     field             content
====  =======  ================  ===============================================
w0    7:0      status            status code (table below)
w0    10:8     instance          ``INSTANCE_ID``
w0    15:11    reserved          0
w0    31:16    tag               batch tag, or 0 when the descriptor at the
                                 start index was not a readable batch-start
w1    15:0     start index       ring index of the batch-start
w1    31:16    reserved          0
w2    22:0     real rows         ``65 * blocks`` (SHA-256), ``41 * blocks``
                                 (RIPEMD-160) or ``170 * blocks`` (Keccak-256,
                                 SHA3-256) for status OK, else 0
w2    31:23    reserved          0
w3    31:0     entries           ``count - 2`` (``count - 3`` with the logUp
                                 bit) when the descriptor at the start index
                                 was a readable batch-start with a count of at
                                 least 2 (3 with the logUp bit), else 0
w4    15:0     offset            status 3 and 4, and status 1 on a descriptor
                                 beat: offset of the descriptor from the
                                 batch-start. Else 0.
w4    23:16    reason            malformed reason for status 3, else 0
w4    25:24    response          RRESP or BRESP of the failing beat for status
                                 1 and 2, else 0
w4    31:26    reserved          0
w5    31:0     error address     bits 31:0 (below)
w6    15:0     error address     bits 47:32
w6    31:16    reserved          0
w7    0        phase             1 on the first lap of the ring after
                                 ``CRING_SIZE`` is written, toggling on each
                                 lap. It equals the inverse of the wrap bit of
                                 ``CRING_TAIL`` when the record is written.
w7    31:1     reserved          0
====  =======  ================  ===============================================

The phase bit lets the host find new records without reading ``CRING_TAIL``.

======  ========================  =============================================
status  name                      error address
======  ========================  =============================================
0       OK                        0
1       read error                address of the failing 32-byte beat
                                  (descriptor, chaining state or message data)
2       write error               ``awaddr`` of the burst whose B failed
3       malformed                 address of the faulting descriptor
4       overflow                  address of the descriptor of the entry that
                                  took the rows over the height
5       aborted                   0
6       completion write error    address of the record. This code appears
                                  only in ``ERR_LOG``, never in a record.
======  ========================  =============================================

Errors and abort
----------------

The block recovers from every error below on its own. The first error of a
batch decides its status, and later errors of the same batch are dropped.

==============================================  ======  ======================
cause                                           status  found
==============================================  ======  ======================
SLVERR or DECERR on a descriptor, chaining      1       by gw_rdma, as the
state or message beat of the running batch              beat arrives
SLVERR or DECERR on a B of the batch's trace,   2       by gw_wdma
result or table writes
a malformed descriptor                          3       in the check pass
rows over the height                            4       in the check pass
``CTRL.ABORT`` written while a batch runs       5       by gw_desc
==============================================  ======  ======================

A batch runs from the AR that reads its batch-start until its completion
record has been requested (see Abort for the exact cycle). Malformed and
overflow batches end in the check pass and write nothing but their record. A
read error on a descriptor past the batch-end is dropped, since the
descriptor belongs to another batch.

A read error counts in the cycle its R beat arrives. A descriptor that the
run pass reads again thus ends the batch at once, even while the entries
ahead of it still wait to be hashed. In the check pass, a read error that
arrives no later than an abort wins over it, and the check pass goes on to
its first fault in ring order, which gives the record (see Batch checks).

Batch stop
~~~~~~~~~~

On the first error gw_desc raises batch stop, a level held until the
record's B has returned. While it is high:

* Every unit that holds batch data discards it and its input, and reports
  empty once it holds nothing.
* gw_rdma issues no new AR and drops R data until all its reads have
  returned.
* gw_wdma issues no new AW for the trace, results or table. It sends every
  beat of every burst it has already issued (with ``wstrb`` zero where it has
  no data left) and collects every B.
* gw_mult runs its clearing pass instead of writing the table.
* gw_logup stops a build that is running and marks the inverse table
  invalid, and drops its helper and table-side beats.

When every unit is empty and every B has returned, the record is written
with the error status. Nothing of the failed batch can reach the next one.

In a batch that ends with an error, no byte outside its trace, result and
multiplicity regions is written, except its record. Bytes inside those
regions are written at most once and their values are not defined.

Abort
~~~~~

Writing 1 to ``CTRL.ABORT`` ends the running batch with status 5. A batch
runs from the AR handshake of the read that carries its batch-start to its
commit point. Where a 4 KiB boundary splits that read in two bursts, the
second AR counts. An abort whose ``CTRL`` write completes (the later of the
AW and W handshakes) in that AR's cycle or later ends the batch, and one that
completes earlier finds no batch. An abort has no effect when no batch is
running, when batch stop is already high, or after the commit point. In
particular, an abort written while a committed record's B is outstanding is
dropped and does not carry over to the next batch, which is fetched only
after that B. How many cycles pass between the ``CTRL`` write and the stop
is not specified.

Commit point
~~~~~~~~~~~~

Once gw_desc has requested the completion record write, the batch is
committed. From then on an abort has no effect on it, and batch stop is not
newly raised until the record's B has returned. This keeps a late abort from
destroying or duplicating the record.

Posting and completion write errors
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

When the record's B returns OKAY the completion is posted. In the same cycle
``CRING_TAIL`` moves by one, ``CNT_BATCHES`` (and ``CNT_ERRORS`` for a
non-zero status) count, and ``IRQ_STATUS`` bits are set as listed above.
``DRING_HEAD`` moves in the same cycle when the count decides where the next
batch starts, and otherwise when the search for it has ended (see Finding
the next batch).

When the record's B carries SLVERR or DECERR, the completion is not posted.
``CRING_TAIL`` and ``DRING_HEAD`` stay where they are, status 6 is logged
with the record's address, ``IRQ_STATUS.ERROR`` and ``HALT`` are set, and the
ring halts. After ``CTRL.RESTART`` the same batch runs again. Note that
status 6 reaches ``ERR_LOG`` only when the log is empty, as with any error.

The block starts a batch only when the completion ring has a free slot,
that is ``CRING_TAIL - CRING_HEAD`` (over ``k + 1`` bits) is below ``2^k``.
A host that reads records slowly therefore holds the block back and never
loses a record.

Finding the next batch
~~~~~~~~~~~~~~~~~~~~~~

Take a batch whose batch-start is at index ``s`` with count ``n``. After a
batch with status OK, and after any batch whose check pass reached offset
``n - 1`` and found a batch-end there, the next batch starts at ``s + n``.
That covers a batch ended by a read error, write error or abort in its run
pass.

Otherwise, and always when the descriptor at ``s`` was not a readable
batch-start, the count cannot be trusted. Once the record is posted, the
block searches forward from
``s + 1``, reading in lines, for the first descriptor that is a batch-start
or a batch-end. It resumes at a batch-start it finds, or just after a
batch-end. For example, with a count one too short the search finds the
batch's own batch-end and resumes after it. When the count runs into the next
batch, the search stops at that batch's batch-start, so the next good batch
still runs.

When the batch-start itself returned a read error, it is read once more after
the record is posted. If that read fails too, the ring halts with
``DRING_HEAD`` at ``s``. Otherwise the forward search applies.

The ring also halts when a read fails during the search (``DRING_HEAD``
stays at ``s``), or when the search reaches ``DRING_TAIL`` without finding
either kind (``DRING_HEAD`` moves to the tail). ``STATUS.BUSY`` stays 1
until the search has ended.

Ring halt and restart
~~~~~~~~~~~~~~~~~~~~~

A halted ring reads no descriptors and starts no batch. ``STATUS.HALTED`` is
1 and ``IRQ_STATUS.HALT`` is set. The host can inspect the rings, write
``DRING_HEAD`` (since ``BUSY`` is 0) and then write ``CTRL.RESTART``, after
which the block fetches from ``DRING_HEAD`` again. ``RESTART`` has no effect
when the ring is not halted. Doorbells written while halted update
``DRING_TAIL`` as usual.

Reset
-----

``rst_n`` is the one reset of the one clock domain, synchronous and active
low. A single cycle low is enough. It is a system reset. It must be applied
together with the reset of the instance's own fabric port, that is the
memory side of both masters and the master of the register port, because
AXI4 cannot cancel a burst that is half sent and, with no write ID, a fabric
left waiting for owed W beats would block every other master. An instance
that has to be recovered without a reset is aborted (and restarted if
halted), which drains every outstanding transfer.

While ``rst_n`` is low:

* Every output is a flop (see Port timing), and the reset clears the flops
  at the first clock edge at which ``rst_n`` is low. From that edge until
  ``rst_n`` rises, every VALID and READY output and ``irq`` is low. Before
  that edge the outputs still show what they showed before the reset.
* The block ignores every handshake at an edge at which ``rst_n`` is low,
  the first one included, and the fabric port must too, since it is reset
  with the block. No clock edge at which ``rst_n`` is low completes a
  transfer on any port.
* A register access that was accepted but not yet answered gets no response.
* Address, length, data, strobe and ``wlast`` outputs and ``s_axil_rdata``
  are not reset, and mean nothing while their VALID is low.

After ``rst_n`` rises, the first cycle is the one that ends at the first
edge at which ``rst_n`` is high. Every VALID and READY output and ``irq`` is
low in that cycle, and each can be high from the cycle below.

=================================================  ==========================================
output                                             first cycle it can be high
=================================================  ==========================================
``m_axi_rready``, ``m_axi_bready``                 the second, and from then on always
``s_axil_awready``, ``s_axil_wready``,             the second, for an access offered in the
``s_axil_arready``                                 first
``s_axil_bvalid``, ``s_axil_rvalid``               the third, after an access taken in the
                                                   second
``m_axi_arvalid``, ``m_axi_awvalid``,              once there is a read or write to make,
``m_axi_wvalid``                                   which takes a doorbell first
``irq``                                            the cycle after an enabled
                                                   ``IRQ_STATUS`` bit is set
=================================================  ==========================================

* Every register holds its reset value, so the rings must be programmed
  again. Memory outside the block is untouched.
* The register port takes an access offered in the first cycle at the end
  of the second, and a doorbell written then starts a fetch at once.
* gw_mult clears its counter banks in a pass of 103 cycles, while
  ``STATUS.CLEARING`` reads 1. Only the counting of lookups waits for it, and
  the first lookup of a batch comes long after the pass has ended.
* The inverse table of a ``LOGUP`` build is marked invalid. Its contents
  are not cleared, and nothing reads them before the next build.
* No other SRAM content is cleared, and nothing depends on it.

Same-cycle and overlapping outcomes
-----------------------------------

============================================  ===================================================
case                                          outcome
============================================  ===================================================
Register read and write in the same cycle     The write is performed first. The read is accepted
                                              once the write's response has been accepted, and
                                              it returns the written value. A write is offered
                                              once both its address and its data are valid.
Register read while only the address or only  The read is accepted first and returns the old
the data of a write has arrived               value. A host may hold write data back until a
                                              read returns.
``IRQ_STATUS`` clear in the cycle an event    The bit stays set.
sets the same bit
``ERR_LOG`` clear in the cycle a new error    The new error is kept.
is logged
Doorbell during a descriptor fetch            The fetch in flight uses the old tail. The new tail
                                              is used from the next line fetch. Nothing is lost.
``DRING_TAIL`` written with its current       No effect.
value
``CRING_HEAD`` written in the cycle a         Both take effect.
record is posted
Abort in the cycle of the completion request  The request wins (commit point) and the batch ends
                                              with its own status.
Abort and a read or write error in the same   The error wins and the abort is dropped.
cycle
A read error and a write error in the same    The order is free. The record carries one of the
cycle                                         two, and ``ERR_LOG``, if empty, the same one.
Abort with no batch running, during batch     No effect.
stop, or after the commit point
``ABORT`` and ``RESTART`` written together    Each acts as if written alone. At most one of them
                                              can have an effect, since a halted ring runs no
                                              batch.
``RESTART`` while not halted                  No effect.
``ENABLE`` cleared while a batch runs         The batch and the search for the next batch
                                              finish. No new batch starts.
Ring base, size or ``DRING_HEAD`` written     The write is ignored.
while ``BUSY`` is 1
Counter read in the cycle it increments       The old value is returned.
A batch's source overlaps its own trace,      The order is free. The read returns the old or the
result or table region                        new contents.
A chaining state inside the batch's own       Malformed, reason 8.
result region
Regions of two batches of one instance        Batches run one at a time, so every write of the
overlap                                       later batch lands after every write of the earlier.
Regions of two instances overlap              The order is free. Instances are not ordered
                                              against each other.
A read error on a descriptor past the         Dropped with that descriptor.
running batch's end
A logUp pass writes the result slots that     Both write the same bytes, and the logUp pass's
its trace pass wrote                          writes land after the trace pass's.
An abort or an error in the cycle the         The order is free. The table is left valid or
inverse table's build ends                    invalid, the batch ends with the abort's or the
                                              error's status either way, and every later batch
                                              writes the same bytes either way.
A logUp batch whose challenge and encoding    No build. The batch writes the same bytes and
match the inverse table's tag                 record as it would after a build.
============================================  ===================================================
