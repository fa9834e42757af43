Andalusite-GNN interface specification
======================================

Andalusite-GNN runs one graph neural network layer per job. You place job
descriptors in a ring in memory, point the block at the ring through its APB
registers and advance the ring tail. The block fetches each descriptor,
aggregates the sampled neighbours of every destination vertex, multiplies the
aggregated rows by the layer's weight matrix and writes INT8 output rows. All
memory traffic uses one AXI4 manager port. This document states everything that
can be observed at the ports, the registers and in memory, and it is the
reference for the transaction-level model and the tests.

A companion block, the subgraph engine gna_subgraph_top, samples the multi-hop
neighbourhood of a batch of seed vertices and writes it as one CSR per hop in
dense local IDs, which this block then runs as ordinary jobs. It has its own
ports, registers and descriptor ring, and it is specified in the Andalusite-GNN
subgraph engine specification.

Ports
-----

The block has one clock and one reset. The AXI and APB interfaces run on the
same clock as the engine.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``clk_i``
     - in
     - 1
     - Clock, 450 MHz target
   * - ``rst_ni``
     - in
     - 1
     - Reset, active low, synchronized inside the block
   * - ``test_mode_i``
     - in
     - 1
     - Forces every internal clock gate on
   * - ``irq_o``
     - out
     - 1
     - Interrupt, active high, level
   * - ``psel_i``, ``penable_i``, ``pwrite_i``
     - in
     - 1
     - APB4 completer control
   * - ``paddr_i``
     - in
     - 12
     - APB4 byte address
   * - ``pwdata_i``
     - in
     - 32
     - APB4 write data
   * - ``pstrb_i``
     - in
     - 4
     - APB4 write strobes (ignored, every write writes the whole register)
   * - ``pprot_i``
     - in
     - 3
     - APB4 protection (ignored)
   * - ``pready_o``, ``pslverr_o``
     - out
     - 1
     - APB4 completion and error
   * - ``prdata_o``
     - out
     - 32
     - APB4 read data
   * - ``m_axi_ar*``
     - out/in
     -
     - AXI4 read address: ``arid`` (6), ``araddr`` (40), ``arlen`` (8),
       ``arsize`` (3), ``arburst`` (2), ``arcache`` (4), ``arprot`` (3),
       ``arvalid``, ``arready``
   * - ``m_axi_r*``
     - in/out
     -
     - AXI4 read data: ``rid`` (6), ``rdata`` (512), ``rresp`` (2),
       ``rlast``, ``rvalid``, ``rready``
   * - ``m_axi_aw*``
     - out/in
     -
     - AXI4 write address: ``awid`` (6), ``awaddr`` (40), ``awlen`` (8),
       ``awsize`` (3), ``awburst`` (2), ``awcache`` (4), ``awprot`` (3),
       ``awvalid``, ``awready``
   * - ``m_axi_w*``
     - out/in
     -
     - AXI4 write data: ``wdata`` (512), ``wstrb`` (64), ``wlast``,
       ``wvalid``, ``wready``
   * - ``m_axi_b*``
     - in/out
     -
     - AXI4 write response: ``bid`` (6), ``bresp`` (2), ``bvalid``,
       ``bready``

AXI transactions
~~~~~~~~~~~~~~~~

Every read and write burst is INCR with 64-byte beats (``arsize`` = 6), at most
16 beats long, starts on a 64-byte boundary and never crosses a 4 KiB boundary.
``arcache``, ``awcache``, ``arprot`` and ``awprot`` are zero.

Reads use IDs 0 to 63. At most 64 reads are outstanding, an ID is never reused
before the last beat of its burst has returned, and read data may return in any
order and interleaved between IDs. ``rready`` is high whenever the block is out
of reset, so a read burst is never stalled by the block.

Writes use ID 0 only, so write responses return in issue order. A write address
is issued only once every beat of its burst is buffered, and ``wvalid`` is never
asserted for a burst before its ``awvalid``. ``bready`` is high whenever the
block is out of reset.

An ``rresp`` or ``bresp`` of SLVERR or DECERR is an error of the job that caused
it (see `Errors, abort and drain`_). EXOKAY is treated as OKAY.

Reset
~~~~~

``rst_ni`` is asserted asynchronously and released through a two-stage
synchronizer, so the block is in reset from the moment the pin falls, even
before the clock runs, and leaves reset on the second clock edge after the pin
rises. Every other register of the block is reset synchronously. While the block is in
reset, every register returns to its reset value, ``pready_o``, ``irq_o``, every
AXI ``valid`` output, ``rready`` and ``bready`` are low, and no port accepts a
transfer. The AXI and APB interfaces are reset together with the engine. A
transaction outstanding on AXI when reset is asserted is abandoned, so the
interconnect and the memory must be reset with the block. The first APB access
and the first AXI transfer can occur in the first cycle after reset ends.

Registers
---------

Registers are 32 bits wide at 4-byte aligned offsets. Every access completes in
its first access cycle (``pready_o`` is high in the access phase). An access to
an offset not listed below reads zero, writes nothing and returns ``pslverr_o``
high. A write to a read-only register is ignored without an error. Bits
outside the listed fields read zero, except in RD_QUOTA, which returns every
bit as written.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ID
     - RO
     - 0x474E4101
     - Block identifier
   * - 0x004
     - CTRL
     - RW
     - 0
     - [0] ENABLE: the ring is processed while set. [1] ABORT: write 1 to
       stop the running job, reads 0. [2] CLEAR_ERROR: write 1 to clear
       STATUS.ERROR and the error registers, reads 0. [3] CLEAR_COUNTERS:
       write 1 to zero the performance counters, reads 0.
   * - 0x008
     - STATUS
     - RO
     - 0x4
     - [0] BUSY: a descriptor is being fetched, run or completed. [1] ERROR:
       the ring is halted by an error. [2] EMPTY: RING_HEAD equals RING_TAIL.
       [5:4] PASS: 0 none, 1 main, 2 transform, 3 aggregate.
   * - 0x00C
     - IRQ_STATUS
     - W1C
     - 0
     - [0] DONE: a job completed without error. [1] ERROR: a job or a ring
       access ended in error.
   * - 0x010
     - IRQ_ENABLE
     - RW
     - 0
     - [1:0] enables for IRQ_STATUS bits
   * - 0x014
     - RING_BASE_LO
     - RW
     - 0
     - [31:8] ring base address bits 31:8 (bits 7:0 read zero)
   * - 0x018
     - RING_BASE_HI
     - RW
     - 0
     - [7:0] ring base address bits 39:32
   * - 0x01C
     - RING_SIZE
     - RW
     - 0
     - [15:0] number of descriptors in the ring; 0 keeps the ring idle
   * - 0x020
     - RING_HEAD
     - RO
     - 0
     - [15:0] index of the next descriptor the block takes
   * - 0x024
     - RING_TAIL
     - RW
     - 0
     - [15:0] index one past the last descriptor submitted
   * - 0x028
     - ERR_CODE
     - RO
     - 0
     - [3:0] error code, [10:8] client (tables below)
   * - 0x02C
     - ERR_ADDR_LO
     - RO
     - 0
     - Error address bits 31:0
   * - 0x030
     - ERR_ADDR_HI
     - RO
     - 0
     - [7:0] error address bits 39:32
   * - 0x034
     - ERR_INDEX
     - RO
     - 0
     - [15:0] ring index of the descriptor that failed
   * - 0x040
     - ARB_SHARE
     - RW
     - 0x04020802
     - Arbitration shares in beats: [7:0] edge, [15:8] gather, [23:16]
       weight, [31:24] write. A share of 0 counts as 1.
   * - 0x044
     - RD_QUOTA
     - RW
     - 0x00104010
     - Outstanding read IDs allowed: [6:0] edge, [14:8] gather, [22:16]
       weight. Values of 0 count as 1 and values above 64 as 64.
   * - 0x100
     - AGG_CYCLES
     - RO
     - 0
     - Cycles in which the aggregation engine was busy
   * - 0x104
     - COMB_CYCLES
     - RO
     - 0
     - Cycles in which the combination engine was busy
   * - 0x108
     - LANE_BUSY
     - RO
     - 0
     - Lane-cycles in which a lane accumulated a valid feature of a fetched
       block. A block skipped as zero counts none.
   * - 0x10C
     - RD_BUSY
     - RO
     - 0
     - Cycles with ``rvalid`` and ``rready`` high
   * - 0x110
     - RD_BYTES_DESC
     - RO
     - 0
     - Bytes read for descriptors and biases by the command unit
   * - 0x114
     - RD_BYTES_EDGE
     - RO
     - 0
     - Bytes read by the edge unit
   * - 0x118
     - RD_BYTES_GATHER
     - RO
     - 0
     - Bytes of feature rows read
   * - 0x11C
     - RD_BYTES_WEIGHT
     - RO
     - 0
     - Bytes of weights, biases and scales read by the combination engine
   * - 0x120
     - WR_BYTES
     - RO
     - 0
     - Beats written, times 64
   * - 0x124
     - ARRAY_CYCLES
     - RO
     - 0
     - Cycles in which any processing element of the array was enabled. A held
       array is not enabled.
   * - 0x128
     - MAC_CYCLES
     - RO
     - 0
     - Cycles in which processing element (0, 0) received valid operands
   * - 0x12C
     - WINDOW_HITS
     - RO
     - 0
     - Gather requests served from the source window
   * - 0x130
     - WINDOW_MISSES
     - RO
     - 0
     - Gather requests sent to memory
   * - 0x134
     - JOBS
     - RO
     - 0
     - Descriptors completed, with or without error
   * - 0x138
     - TILES
     - RO
     - 0
     - Tiles whose every output row was written
   * - 0x13C
     - WEIGHT_WAIT
     - RO
     - 0
     - Cycles in which the combination array waited for a weight row

Counters count from reset or CLEAR_COUNTERS, wrap at 2\ :sup:`32`, and count
across jobs. Events in the access cycle of a CLEAR_COUNTERS write and in the two
cycles before it may or may not be counted. The read-byte counters count 64 bytes for every read beat accepted,
including beats that are discarded after an error. JOBS counts every descriptor
taken from the ring, including one whose fetch failed. TILES counts the tiles of
both passes of a combine-first job. The aggregation engine is busy in a cycle when the edge unit, the
scheduler, the gather unit or the SIMD cores hold work. The combination engine
is busy in a cycle when it loads weights, biases or scales, holds a tile or
writes output rows. WEIGHT_WAIT counts a cycle when the
array has started a vertex group, whose aggregated rows and output space it
already holds, and does not take the group's next step because the weight row of
that step is not yet in the weight buffer. This includes the wait for the first
weight rows of a pass, and in such a cycle the array takes no step.

For each such cycle the whole array is held for one cycle: every processing
element, the array's feed and its result buses keep their state, and no
processing element is enabled. A held cycle therefore counts in neither
ARRAY_CYCLES nor MAC_CYCLES. The array then resumes with the group's next step
and the operands already in flight, without draining and refilling, so a job
that waits for weights keeps within the array enable target below.
The hold reaches every processing element in the same cycle, two cycles
before the missing step would reach element (0, 0), so up to two earlier steps
of the group wait in the array's feed during the hold and are taken when it
ends. A job that stops discards every step still in the feed. When the stop
reaches the combination engine in the first cycle of a weight wait, MAC_CYCLES
ends four below the steps that the group had before the missing one, in the
second cycle three below, and later in the wait two below.

``irq_o`` is high while any bit of IRQ_STATUS & IRQ_ENABLE is set.
It follows the two registers in the same cycle, so a write to IRQ_ENABLE or
IRQ_STATUS is seen at ``irq_o`` from the first cycle after the write's access
phase. The block sets IRQ_STATUS.DONE or IRQ_STATUS.ERROR for a job at most 8
cycles after the write response of the job's status record is accepted on the
B channel, whether that response is OKAY or an error. A job whose descriptor
fetch fails writes no status record, and its IRQ_STATUS.ERROR is set at most 8
cycles after the last read beat of the descriptor is accepted. No bit is set at
any other time. If the block sets a bit in the same cycle as a write of one
clears it, the bit stays set. A read of IRQ_STATUS returns the value in its
access cycle.

Error codes and clients
~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Code
     - Error
     - Address reported
   * - 0
     - none
     -
   * - 1
     - read SLVERR
     - address of the failing beat
   * - 2
     - read DECERR
     - address of the failing beat
   * - 3
     - write SLVERR
     - address of the failing burst
   * - 4
     - write DECERR
     - address of the failing burst
   * - 5
     - column index not below VERTEX_COUNT
     - address of the index
   * - 6
     - row pointer smaller than its predecessor
     - address of the smaller pointer
   * - 7
     - invalid descriptor field
     - address of the descriptor
   * - 8
     - host abort
     - address of the descriptor

.. list-table::
   :header-rows: 1

   * - Client
     - Source
   * - 0
     - descriptor fetch and bias reads of the command unit
   * - 1
     - edge unit (row pointers, indices, edge weights, bitmaps)
   * - 2
     - gather unit (feature rows)
   * - 3
     - weight reads of the combination engine (weights, biases, scales)
   * - 4
     - output writes
   * - 5
     - status record write
   * - 6
     - host
   * - 7
     - command unit (invalid descriptor)

Descriptor ring
---------------

The ring is RING_SIZE descriptors of 256 bytes each, starting at the 256-byte
aligned address RING_BASE. Descriptor i is at RING_BASE + 256 i.

To submit jobs you write descriptors at RING_TAIL, RING_TAIL + 1 and so on
(modulo RING_SIZE), and then write the new tail to RING_TAIL. The ring holds at
most RING_SIZE - 1 pending descriptors. While CTRL.ENABLE is set, STATUS.ERROR
is clear and RING_HEAD differs from RING_TAIL, the block fetches the descriptor
at RING_HEAD (as one burst of four beats), runs it, writes its status record, advances RING_HEAD by one
(wrapping to 0 after RING_SIZE - 1), sets IRQ_STATUS.DONE or IRQ_STATUS.ERROR,
and then considers the next descriptor.

The rules for requests that meet on the ring are:

* A write to RING_TAIL while a job runs takes effect at once and is seen when
  the running job ends.
* Writes to RING_BASE_LO, RING_BASE_HI and RING_SIZE are ignored while
  STATUS.BUSY is set. Changing them while the ring is not empty and idle is
  allowed, and the block uses the new values for its next fetch.
* Clearing CTRL.ENABLE while a job runs lets that job finish, and no further
  descriptor is fetched.
* ABORT written while STATUS.BUSY is clear has no effect. ABORT acts from the
  first cycle in which STATUS.BUSY is set for a job, which can be before its
  descriptor is read, until the job's last pass ends, and is ignored once the
  status record is being written.
* The block reads a descriptor at most once, at its fetch. The status record is
  the last write of a job and is issued after every output write of the job has
  its write response, so when you see the status record or the interrupt, the
  outputs are in memory.
* A job's outputs must not overlap its inputs or its descriptor. If they do, the
  order of the reads and writes involved is free and the result is undefined.
  Outputs of one job may be inputs of the next, because every pass starts with
  empty caches.

Every job, failed or not, advances RING_HEAD past its descriptor before the
interrupt. After an error the ring halts with STATUS.ERROR set until you write
CTRL.CLEAR_ERROR, and it then resumes at the advanced RING_HEAD. A failed
descriptor is therefore never rerun by the block, and you resubmit it yourself
if you want it rerun. The same rule holds for a job error, a host abort, a
failed descriptor fetch and a failed status write.

Descriptor layout
~~~~~~~~~~~~~~~~~

Fields are little-endian. Addresses are 64-bit fields of which bits 63:40 must
be zero. Bytes 0x98 to 0xDF are reserved and ignored.

.. list-table::
   :header-rows: 1

   * - Offset
     - Field
     - Description
   * - 0x00
     - FLAGS
     - [0] ORDER: 0 aggregate first, 1 combine first. [2:1] AGG_OP: 0 sum,
       1 mean, 2 max. [3] SELF_EN. [4] EDGE_WEIGHT_EN. [5] SKIP_EN.
       [6] RELU_EN. [7] CONCENTRATED_ONLY. [8] OUT_BITMAP_EN. Other bits are
       ignored.
   * - 0x04
     - DIMS
     - [15:0] D_IN, [31:16] D_OUT
   * - 0x08
     - VERTEX_COUNT
     - Number of vertices in the graph's vertex space
   * - 0x0C
     - DST_FIRST
     - First destination vertex
   * - 0x10
     - DST_COUNT
     - Number of destination vertices
   * - 0x14
     - SRC_FIRST
     - First vertex of the transform pass (combine first only)
   * - 0x18
     - SRC_COUNT
     - Number of vertices of the transform pass (combine first only)
   * - 0x1C
     - SAMPLE
     - [5:0] SAMPLE_LIMIT K, [13:8] THRESHOLD, [23:16] SELF_FACTOR
   * - 0x20
     - SEED
     - Sampler seed
   * - 0x24
     - AGG_QUANT
     - [15:0] AGG_SCALE, [21:16] AGG_SHIFT
   * - 0x28
     - FEAT_STRIDE
     - Byte distance between source feature rows
   * - 0x2C
     - OUT_STRIDE
     - Byte distance between output rows
   * - 0x30
     - INTER_STRIDE
     - Byte distance between intermediate rows (combine first only)
   * - 0x38
     - ROW_PTR_ADDR
     - CSR row pointers, 32-bit, indexed by vertex
   * - 0x40
     - COL_IDX_ADDR
     - Column indices, 32-bit, indexed by edge position
   * - 0x48
     - EDGE_WEIGHT_ADDR
     - Edge weights, INT8, indexed by edge position
   * - 0x50
     - FEAT_ADDR
     - Source feature rows, indexed by vertex
   * - 0x58
     - FEAT_BITMAP_ADDR
     - Source block bitmaps, 64-bit, indexed by vertex
   * - 0x60
     - WEIGHT_ADDR
     - Weight matrix
   * - 0x68
     - BIAS_ADDR
     - Biases, INT32, one per output channel
   * - 0x70
     - SCALE_ADDR
     - Output scales, 32-bit, one per output channel
   * - 0x78
     - OUT_ADDR
     - Output rows, indexed by vertex
   * - 0x80
     - OUT_BITMAP_ADDR
     - Output block bitmaps, indexed by vertex
   * - 0x88
     - INTER_ADDR
     - Intermediate rows, indexed by vertex (combine first only)
   * - 0x90
     - INTER_BITMAP_ADDR
     - Intermediate block bitmaps, indexed by vertex (combine first only)
   * - 0xE0
     - STATUS
     - Status record, 32 bytes, written by the block

A descriptor is invalid, and its job ends with error 7 before any pass starts,
when any of the following holds:

* AGG_OP is 3;
* D_IN is not a multiple of 16 in 16 to 4,096, or D_OUT is not a multiple of
  16 in 16 to 1,024;
* SAMPLE_LIMIT is 0 or above 32, or THRESHOLD is above 32;
* DST_COUNT is 0, VERTEX_COUNT is above 2\ :sup:`24`, or DST_FIRST +
  DST_COUNT is above VERTEX_COUNT;
* in a combine-first job, SRC_COUNT is 0 or SRC_FIRST + SRC_COUNT is above
  VERTEX_COUNT;
* a stride is not a multiple of 64, FEAT_STRIDE is below the padded row of
  D_IN bytes, OUT_STRIDE below that of D_OUT bytes, or, in a combine-first job,
  INTER_STRIDE below that of D_OUT bytes (a padded row is the length rounded up
  to a multiple of 64);
* FEAT_ADDR, WEIGHT_ADDR, BIAS_ADDR, SCALE_ADDR, OUT_ADDR or INTER_ADDR is not
  64-byte aligned, ROW_PTR_ADDR or COL_IDX_ADDR is not 4-byte aligned, or a
  bitmap address is not 8-byte aligned;
* an address field has a bit above bit 39 set.

Fields that a job does not use (the intermediate fields of an aggregate-first
job, EDGE_WEIGHT_ADDR without EDGE_WEIGHT_EN, bitmap addresses without SKIP_EN
or OUT_BITMAP_EN) are not checked.

Status record
~~~~~~~~~~~~~

The block writes the 32-byte status record at descriptor offset 0xE0 as one
beat with strobes on those 32 bytes only.

.. list-table::
   :header-rows: 1

   * - Offset
     - Field
   * - 0xE0
     - [3:0] error code, [10:8] client, [31] DONE (always 1)
   * - 0xE4
     - Tiles written in full, over all passes of the job
   * - 0xE8
     - Error address bits 31:0
   * - 0xEC
     - [7:0] error address bits 39:32
   * - 0xF0
     - Cycles of the job counted in AGG_CYCLES
   * - 0xF4
     - Cycles of the job counted in COMB_CYCLES
   * - 0xF8
     - Zero
   * - 0xFC
     - Zero

Memory formats
--------------

Feature rows are D bytes of INT8 (D a multiple of 16), at a stride that is a
multiple of 64 bytes. A row is divided into blocks of 64 bytes, block b holding
features 64 b to 64 b + 63, and the row has B = ceil(D / 64) blocks. Four
blocks form a segment. The bytes of the last block past D are padding, which
the block never uses. Row v of an array is at its base address + v times its
stride. Every array is indexed by the vertex number itself, not by its position
in an interval, so the output of one job can serve as the input of the next.

A bitmap is a 64-bit little-endian word per vertex at the bitmap base + 8 v.
On input, bit b is set when block b of the row may hold a nonzero feature. The
bitmaps the block writes are exact: bit b is set exactly when block b of the
written row holds a nonzero byte. Bits at and
above B are ignored on input and written as zero on output. With SKIP_EN set
the block treats every feature of a block whose bit is clear as zero, without
reading it. With SKIP_EN clear no bitmap is read.

Row pointers are unsigned 32-bit edge positions at ROW_PTR_ADDR + 4 v. The
edges of vertex v are the positions RP[v] to RP[v + 1] - 1. Column index e is
the unsigned 32-bit word at COL_IDX_ADDR + 4 e, and edge weight e is the INT8
byte at EDGE_WEIGHT_ADDR + e.

The weight matrix W has D_IN rows and D_OUT columns of INT8. It is stored in
column blocks of 32 output channels: for column block j, D_IN rows of 32 bytes
follow each other, byte i of row k holding W[k][32 j + i]. Column block j
starts at WEIGHT_ADDR + 32 D_IN j. When D_OUT is an odd multiple of 16 the last
column block holds 16 used channels, and its other bytes are read but unused.

BIAS[c] is the INT32 at BIAS_ADDR + 4 c. The scale word of channel c at
SCALE_ADDR + 4 c holds SCALE[c] in bits 15:0 (unsigned) and SHIFT[c] in bits
21:16.

The block writes only bytes 0 to D_OUT - 1 of each output row, and of each
intermediate row, and the 8 bitmap bytes of each vertex it writes. Bytes of a
row past D_OUT are left unchanged.

Arithmetic
----------

All arithmetic is on exact integers. The functions below are used throughout.

* sat8(x) = min(127, max(-128, x)).
* rshift(x, s), the right shift by s with rounding half to even: for s = 0 it
  is x. Otherwise let q = floor(x / 2\ :sup:`s`) and r = x - q 2\ :sup:`s`.
  The result is q + 1 when r > 2\ :sup:`s-1`, or when r = 2\ :sup:`s-1` and q
  is odd, and q otherwise.
* requant(x, scale, shift) = rshift(x scale, shift), with no saturation.
* wrap32(x) is x reduced to a signed 32-bit value modulo 2\ :sup:`32`.

Sampling
~~~~~~~~

For destination vertex v the degree is deg = RP[v + 1] - RP[v], and K =
SAMPLE_LIMIT, any value from 1 to 32. When deg <= K every edge is sampled, and
the sampled degree is n = deg. Otherwise the edge list is divided into K
strata, one edge is taken from each, and n = K. Stratum s (0 to K - 1) covers
positions lo(s) to lo(s + 1) - 1 of the vertex's list, with lo(s) = floor(s
deg / K) exactly, so every stratum holds at least one edge. The edge taken is
at position RP[v] + lo(s) + floor(h len / 2\ :sup:`32`), where len =
lo(s + 1) - lo(s) and h = hash(v, s, SEED).

The hash works on two 32-bit words, all additions modulo 2\ :sup:`32`:

.. code-block:: text

   x = v
   y = SEED xor (s << 27)
   for r in 0 .. 3:
       x = rotr(x, 8) + y
       x = x xor C[r]
       y = rotl(y, 3) xor x
   h = y

with C = (0x9E3779B9, 0x7F4A7C15, 0xF39CC060, 0x5CEDC834).

A sampled edge e gives the source vertex u = COL[e]. If u is not below
VERTEX_COUNT the job ends with error 5. A row pointer below its predecessor
ends the job with error 6. The same edge position can be sampled for several
vertices, and a source can appear more than once among one vertex's sampled
edges, in which case it contributes once for each time it appears.

Aggregation
~~~~~~~~~~~

Let X[u][j] be feature j of row u of the pass's feature array, with features of
a block whose bitmap bit is clear taken as zero when SKIP_EN is set. For
destination vertex v with sampled edges e_1 to e_n, the terms of lane j are:

* for each sampled edge e_i with source u_i, c_i X[u_i][j] with c_i = 128
  w(e_i), where w(e) is the edge weight when EDGE_WEIGHT_EN is set and 1
  otherwise;
* when SELF_EN is set, c_self X[v][j], with c_self = SELF_FACTOR for sum and
  max and c_self = SELF_FACTOR max(n, 1) for mean. SELF_FACTOR is unsigned with
  7 fraction bits, so 128 stands for 1.0.

The accumulated value A[v][j] is the sum of the terms for sum and mean and the
largest term for max. With no terms it is 0. A block that was skipped as zero
contributes terms of exactly 0, so it counts in a max. The accumulation never
overflows 32 bits.

For mean, A is then replaced by rshift(A RECIP[max(n, 1)], 16), where
RECIP[m] = floor((131072 + m) / (2 m)) for m = 1 to 32. Rows skipped as zero
count in n.

.. list-table::
   :header-rows: 1

   * - m
     - RECIP[m]
   * - 1 to 8
     - 65536, 32768, 21845, 16384, 13107, 10923, 9362, 8192
   * - 9 to 16
     - 7282, 6554, 5958, 5461, 5041, 4681, 4369, 4096
   * - 17 to 24
     - 3855, 3641, 3449, 3277, 3121, 2979, 2849, 2731
   * - 25 to 32
     - 2621, 2521, 2427, 2341, 2260, 2185, 2114, 2048

The aggregated feature is G[v][j] = sat8(requant(A[v][j], AGG_SCALE, AGG_SHIFT)
+ E[j]), where E[j] is the bias of the pass (below). A vertex with n = 0 and
SELF_EN clear gives G = sat8(E[j]).

Combination
~~~~~~~~~~~

For an aggregated row G[v] of D_IN features and output channel c:

.. code-block:: text

   P = sum over k < D_IN of G[v][k] * W[k][c]
   Y = sat8(requant(wrap32(P + BIAS[c]), SCALE[c], SHIFT[c]))
   O[v][c] = max(Y, 0) if RELU_EN else Y

P cannot overflow 32 bits. The bias addition wraps.

When the weight matrix (32 D_IN bytes per column block) fits in the 128 KiB
weight buffer, it is read once per job. Otherwise the block reads the column
blocks again for every tile. It keeps up to 256 weight beats in flight or
landed, in bursts of up to 16 beats that end at 4 KiB page boundaries, and uses
at most 16 of the weight client's read IDs, its scale and bias reads included.
A weight beat is freed once the last vertex group of the tile has read it,
so the next column block streams in just behind the array. The array reads a
weight row only once it is in the buffer and otherwise waits, which WEIGHT_WAIT
counts. With the reset value of RD_QUOTA and a read latency of 100 to 250
cycles, the stream keeps up with the array's half a beat per cycle at
D_IN above 2,048, and the array waits for weights in at most 10% of its MAC
cycles.

Job orders and passes
~~~~~~~~~~~~~~~~~~~~~

An aggregate-first job (ORDER = 0) runs one main pass over the destination
interval DST_FIRST to DST_FIRST + DST_COUNT - 1. The pass aggregates rows of
D_IN features from FEAT_ADDR with the descriptor's sampling and aggregation
fields and E = 0, combines them as above, and writes O to OUT_ADDR, with
bitmaps to OUT_BITMAP_ADDR when OUT_BITMAP_EN is set.

A combine-first job (ORDER = 1) runs two passes:

* The transform pass covers the interval SRC_FIRST to SRC_FIRST + SRC_COUNT -
  1. It reads no row pointers and gives every vertex n = 0. It aggregates with
  sum, SELF_EN, SELF_FACTOR = 128, AGG_SCALE = 1, AGG_SHIFT = 7 and E = 0, so
  G[u] = X[u] (with skipped blocks as zero when SKIP_EN is set). It then
  computes T[u][c] = sat8(requant(P, SCALE[c], SHIFT[c])), without bias and
  without ReLU, and writes T to INTER_ADDR and its bitmaps to
  INTER_BITMAP_ADDR. The intermediate bitmaps are written whether or not SKIP_EN
  is set.
* The aggregate pass starts only after every write of the transform pass has its
  response. Before it starts, the command unit reads the D_OUT biases (client
  0). It covers the destination interval, aggregates rows of D_OUT
  features from INTER_ADDR (with INTER_BITMAP_ADDR when SKIP_EN is set) with the
  descriptor's sampling and aggregation fields and E[c] = BIAS[c], applies
  O = max(G, 0) when RELU_EN is set, and writes O to OUT_ADDR, with bitmaps to
  OUT_BITMAP_ADDR when OUT_BITMAP_EN is set.

The bias of the aggregate pass is in the output's scale, and it is added after
the requantization shift and before the only saturation, so no value is
clipped before the bias is added. For sum and mean the two orders compute the
same layer up to rounding, and you can choose the order that moves fewer bytes.
For max they do not: max over neighbours of W x is not W times the max over
neighbours of x (two neighbours (10, 0) and (0, 10) with unit weights give 20
aggregate first and 10 combine first). For max the order is part of the
layer's definition and must not be chosen by byte count.

Tiles
~~~~~

A pass walks its interval in tiles of consecutive vertices. With B blocks per
aggregated row (D_IN blocks for the main and transform passes, D_OUT blocks for
the aggregate pass), a tile holds T = max(32, 32 floor(2048 / (32 B)))
vertices, and the last tile of an interval holds the remainder. The tiles of an
interval are written to memory in order, and the TILES counter and the status
record count a tile once every output row and bitmap beat of it and of every
earlier tile of its pass has been transferred on the W channel and its burst
answered with OKAY.

Errors, abort and drain
-----------------------

An AXI error response, a column index out of range, a decreasing row pointer or
a host abort stops the running job. After an error response, no new read or
write address of the job is presented in any cycle after the one in which the
response is transferred. After an ABORT write, a new address can still be
presented in the cycle that follows the write's access phase, and none after
that. A column index out of range or a decreasing row pointer stops the job
when the edge unit reaches it, which can be long after the beat that carries it
because row pointers and indices are read ahead, and reads issued in that time
complete and are discarded. When a job holds more than one such error, which of
them is reported is free. Once the job has stopped:

* no new read or write address is issued for the job, but the status record;
* read bursts already issued complete, and their data is discarded;
* write bursts already issued complete;
* a tile not yet handed to the combination engine is never written, which
  covers an error partway through a split vertex; rows of a tile already in the
  combination engine may be partly written;
* once every outstanding read and write has completed, the block writes the
  status record with the error, the client and the address, sets the error
  registers, advances RING_HEAD, sets IRQ_STATUS.ERROR and halts the ring.

The error registers keep the first error until CLEAR_ERROR. Later errors of the
same job, including an abort and a failure of its own status write, are ignored
by the error registers. If a read error and a write error reach the block in the
same cycle, the read error is the first error. The error registers and the
status record report it, and the write error is ignored as a later error of the
job. A read error reports the address of the failing beat. Output rows and
bitmaps are written as single-beat bursts, so a write error reports the address
of the failing beat. If the descriptor fetch or the status write fails, no
status record is written (or rewritten), the error registers report it with
client 0 or 5, RING_HEAD advances and IRQ_STATUS.ERROR is set. An invalid
descriptor writes its status record with error 7 and client 7 (the command
unit) without running a pass.

Performance targets
-------------------

The testbench measures the following figures from the counters above and
cross-checks them with its own count at the ports.

.. list-table::
   :header-rows: 1

   * - Figure
     - Definition
     - Target
   * - Lane utilization
     - LANE_BUSY / (256 AGG_CYCLES)
     - at least 85% in disperse mode
   * - Read channel busy
     - RD_BUSY / AGG_CYCLES, on window misses
     - at least 85%
   * - Feature bytes
     - RD_BYTES_GATHER with SKIP_EN over the same job without
     - at most 55% with half the blocks zero
   * - Array enable
     - ARRAY_CYCLES against MAC cycles plus 64 per 32x32 tile
     - at most MAC cycles plus 64 per tile
   * - Weight wait
     - WEIGHT_WAIT / MAC_CYCLES at D_IN 3,712 and 4,096, D_OUT 64, matrix not
       resident, read latency 100 to 250
     - at most 10%

Storage
-------

The block is built for low power, and this decides where it keeps its state.
Every storage array larger than 4,096 bits is built from the RAM wrappers and
maps onto the platform's SRAM and register-file macros, whether or not
synthesis would infer it as a memory. Synthesis stops on any register array
larger than 4,096 bits.

Flip-flops hold the pipeline and skid registers. They also hold control arrays
of one or two bits per entry, such as valid bits, where the array needs a clear
of every entry at once or more than one access per cycle. Data storage always
goes into RAM. A record store counts as one array, with all fields of an entry
together. The table below lists every array over 4,096 bits that stays in
flip-flops, with its size and reason.

A FIFO larger than 4,096 bits keeps its entries in a two-port RAM and up to
three entries ahead of the RAM in flip-flops. It shows its head entry in the
cycle after the push, as a flip-flop FIFO does, and it passes one entry per
cycle. A two-port RAM never reads the word that it writes in the same cycle,
unless its instance forwards or discards that read.

.. list-table::
   :header-rows: 1
   :widths: 25 35 12 28

   * - Unit
     - Array
     - Bits
     - Reason
   * - Memory interface, command unit, buffer coordinator, combination
       write-back
     - None
     - 0
     - Every array over 4,096 bits is in RAM.
   * - Scheduler
     - None
     - 0
     - The record slots are in RAM, one copy read by the dispatch and a copy of
       the counts read by the intake, written together. Two control bits per
       slot, read by the dispatch before the store, stay in flip-flops.
   * - Edge unit
     - None
     - 0
     - Every array over 4,096 bits is in RAM. The bitmap cache keeps its tags
       in a two-port RAM of 128 x 27 bits, which the RAM wrapper holds in
       registers because it is under the limit, and its valid and pending bits
       in flip-flops as a control array that a pass start clears at once. The
       fill that a pending set waits for is marked on its fill slot. The beat
       rings, the fetch and record reorder buffers and the bitmap cache's lines
       and fill buffer are in RAM.
   * - Gather unit
     - Block valid bits and retagged-slot marks of the source window
     - 4,096 each
     - One bit per window block and one per tag slot, at the limit. A pass
       start clears every valid bit at once, and a cycle takes four fill sets,
       a retag clear and a line read. The tags are in RAM.
   * - SIMD unit
     - None
     - 0
     - Each core keeps its accumulator slots in two RAM copies written together,
       one read by the accumulation and one by the drain, so a drain never
       takes a read from the beats, which cannot be stalled.
   * - Combination array feed
     - Row skew buffers, current block of each of the 32 array rows
     - 16,384
     - The current blocks are the array's operand pipeline, read by all 32 rows
       in every cycle. The next blocks are in RAM.
