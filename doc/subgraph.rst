Andalusite-GNN subgraph engine specification
============================================

The subgraph engine, gna_subgraph_top, prepares mini-batches for the GNN
engine. For a batch of seed vertices it samples their multi-hop neighbourhood
in a graph stored in the GNN engine's CSR format, gives every vertex it reaches
a dense local ID in the order in which the vertex is first reached, and writes
one CSR per hop in local IDs together with the list of global IDs. You then run
the model's layers on the GNN engine as ordinary jobs over these arrays. You
place batch descriptors in a ring in memory and drive the block through APB4
registers, and the block reaches memory through one AXI4 manager port. Its
ports, ring, status, interrupt and error registers follow the GNN engine
(gna_top) as described in the Andalusite-GNN interface specification, and the
command logic, memory interface and sampler are shared with it. This document
states everything that can be observed at the ports, in the registers and in
memory, and it is the reference for the transaction-level model and the tests.

Batches
-------

A batch has S seeds (global vertex IDs in a list in memory), H hops and, for
each hop h from 1 to H, a fanout F(h) and a sampler seed SAMPLE_SEED(h). Local
IDs are assigned by one table in one fixed order, so a batch always gives the
same output, whatever the order and timing of memory returns.

* Hop 0 takes the seed list in list order. A seed not seen before in the batch
  gets the next local ID, starting at 0, and a repeated seed gets the ID of its
  first occurrence. n(0) is the number of distinct seeds.
* Hop h takes the local IDs 0 to n(h - 1) - 1 in order as its frontier. For
  each frontier vertex it samples up to F(h) neighbours (see Sampling) and
  looks them up in stratum order. A neighbour not seen before in the batch gets
  the next local ID. n(h) is the number of local IDs after hop h.

The frontier of a hop is every vertex reached so far, not only the new ones,
because each GNN layer needs every vertex of the layer above as a destination.
The local IDs of hop h - 1 are therefore a prefix of those of hop h. The
block writes, for each batch:

* the seed map, whose entry i is the local ID of seed list entry i;
* the vertex list, whose entry j is the global ID of local ID j;
* for each hop h, a CSR of n(h - 1) rows whose row i lists the local IDs of
  the sampled neighbours of frontier vertex i in stratum order, with their edge
  weights when edge weights are enabled.

Limits
~~~~~~

.. list-table::
   :header-rows: 1

   * - Name
     - Value
     - Meaning
   * - MAX_VERTICES
     - 16,384
     - Local IDs in one batch, and the largest vertex capacity
   * - MAX_SEEDS
     - 4,096
     - Largest seed count
   * - MAX_HOPS
     - 3
     - Largest number of hops
   * - MAX_FANOUT
     - 32
     - Largest fanout of a hop
   * - MAX_VERTEX_COUNT
     - 2\ :sup:`24`
     - Largest VERTEX_COUNT, so a global ID fits in 24 bits
   * - MAX_EDGES
     - 524,288
     - Largest edge capacity of a hop (MAX_VERTICES times MAX_FANOUT)

Sampling
~~~~~~~~

For frontier vertex v (a global ID) in hop h, let deg = RP[v + 1] - RP[v]
and K = F(h), where RP is the input row-pointer array. When deg <= K every edge
is taken, in position order, and the sampled degree is deg. Otherwise the
edge list is divided into K strata, one edge is taken from each, and the
sampled degree is K:

.. code-block:: text

   for s in 0 .. K - 1:
       lo  = floor(s deg / K)
       len = floor((s + 1) deg / K) - lo
       x   = hash(v, s, SAMPLE_SEED(h))
       position[s] = RP[v] + lo + floor(x len / 2^32)

hash is the ARX hash of the section Sampling of the Andalusite-GNN interface
specification, with the same constants. Each stratum holds at least one edge
because deg > K. The quotients are exact for every K from 1 to 32. The GNN
engine samples by the same rule, with the same sampler, for every SAMPLE_LIMIT
from 1 to 32, so the positions are exactly those that the GNN engine samples
for vertex v with SAMPLE_LIMIT = K and SEED = SAMPLE_SEED(h).

Sampled edge position e gives the neighbour u = COL[e] and, with
EDGE_WEIGHT_EN, the weight byte at position e. A neighbour not below
VERTEX_COUNT stops the batch with error 5, and RP[v + 1] below RP[v] stops it
with error 6. A vertex of degree 0 gets an empty row.

Running the layers
~~~~~~~~~~~~~~~~~~

Layer l (1 to H) of an H-layer model runs on the GNN engine as one job over
the arrays of hop H - l + 1, with the fields below and all other fields as for
the full graph.

.. list-table::
   :header-rows: 1

   * - GNN engine field
     - Value
   * - VERTEX_COUNT
     - n(H - l + 1)
   * - DST_FIRST, DST_COUNT
     - 0, n(H - l)
   * - ROW_PTR_ADDR, COL_IDX_ADDR, EDGE_WEIGHT_ADDR
     - The row pointers, column indices and edge weights of hop H - l + 1
   * - SRC_FIRST, SRC_COUNT (combine first)
     - 0, n(H - l + 1)
   * - SAMPLE_LIMIT
     - 32, so that every sampled edge is kept
   * - FEAT_ADDR, FEAT_BITMAP_ADDR
     - Layer 1: rows and bitmaps in local ID order, row j holding the features
       of vertex list entry j. Later layers: the output of layer l - 1.

Row seed map[i] of the last layer's output is the result for seed list entry
i. When each hop h is given the fanout and seed of full-graph layer H - h + 1
(F(h) its SAMPLE_LIMIT, SAMPLE_SEED(h) its SEED), and each layer runs in the
same job order (ORDER) on the mini-batch as on the full graph, that row equals
the full graph's H-layer output row of the seed bit for bit. The two job orders
round differently, so the equality holds only when the orders match. You must
therefore fix the order of each layer for both runs and not choose it by bytes
moved separately for each.

Ports
-----

The block has one clock and one reset. The AXI and APB interfaces run on the
same clock as the engine. Port names, widths and conventions are those of the
GNN engine.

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

Every burst is INCR with 64-byte beats (``arsize`` and ``awsize`` = 6), starts
on a 64-byte boundary and never crosses a 4 KiB boundary. Reads and writes
are at most 4 beats long (``arlen`` and ``awlen`` 0 to 3). ``arcache``,
``awcache``, ``arprot`` and ``awprot`` are zero. Addresses are computed modulo
2\ :sup:`40`.

Reads use IDs 0 to 63. An ID is never reused before the last beat of its burst
has returned, and read data may return in any order and interleaved between
IDs. ``rready`` is high whenever the block is out of reset, so a read burst is
never stalled by the block.

Writes use ID 0 only, so write responses return in issue order. ``wvalid`` is
never asserted for a write before its ``awvalid``, and ``bready`` is high
whenever the block is out of reset.

An ``rresp`` or ``bresp`` of SLVERR or DECERR is an error of the batch that
caused it (see `Errors, abort and drain`_). EXOKAY is treated as OKAY.

Registers
---------

Registers are 32 bits wide at 4-byte aligned offsets. Every access completes in
its first access cycle (``pready_o`` is high in the access phase). An access to
an offset not listed below reads zero, writes nothing and returns ``pslverr_o``
high. A write to a read-only register is ignored without an error. Bits
outside the listed fields read zero. Offsets 0x000
to 0x044 have the layout and behaviour of the GNN engine's registers of the
same names, except where the table says otherwise.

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
     - 0x474E5301
     - Block identifier
   * - 0x004
     - CTRL
     - RW
     - 0
     - [0] ENABLE: the ring is processed while set. [1] ABORT: write 1 to
       stop the running batch, reads 0. [2] CLEAR_ERROR: write 1 to clear
       STATUS.ERROR and the error registers, reads 0. [3] CLEAR_COUNTERS:
       write 1 to zero the performance counters, reads 0.
   * - 0x008
     - STATUS
     - RO
     - 0xC
     - [0] BUSY: a descriptor is being fetched, run or completed. [1] ERROR:
       the ring is halted by an error. [2] EMPTY: RING_HEAD equals RING_TAIL.
       [3] SWEEP: the table sweep is running. [5:4] HOP: while BUSY is set, the
       hop whose entries the table is processing, or the last hop once the
       table has finished it, otherwise 0. [11:8] EPOCH:
       the epoch of the running or last batch, 0 until the first batch after
       reset.
   * - 0x00C
     - IRQ_STATUS
     - W1C
     - 0
     - [0] DONE: a batch completed without error. [1] ERROR: a batch or a ring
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
     - [31:7] ring base address bits 31:7 (bits 6:0 read zero)
   * - 0x018
     - RING_BASE_HI
     - RW
     - 0
     - [7:0] ring base address bits 39:32
   * - 0x01C
     - RING_SIZE
     - RW
     - 0
     - [15:0] number of descriptors in the ring, 0 keeps the ring idle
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
     - [3:0] error code, [10:8] client, [13:12] hop (tables below)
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
     - 0x00040802
     - Arbitration shares in beats: [7:0] walk, [15:8] fetch, [23:16] write.
       A share of 0 counts as 1.
   * - 0x044
     - RD_QUOTA
     - RW
     - 0x00003010
     - Outstanding read IDs allowed: [6:0] walk (reset 16), [14:8] fetch
       (reset 48). Values of 0 count as 1 and values above 64 as 64.

STATUS.SWEEP is set from the first cycle after reset, because a sweep starts
there (see `Epochs and sweeps`_).

Performance counters
~~~~~~~~~~~~~~~~~~~~

Counters are read-only, count from reset or CLEAR_COUNTERS, wrap at
2\ :sup:`32` and count across batches. A read ID is in use in every cycle from
the one after its read address is accepted to the one in which its last beat
is accepted, both included. The span of a batch runs from the cycle in which its
first read address after the descriptor fetch is accepted to the cycle in which
its last read beat is accepted, both included. A lookup is counted in the cycle
in which the table accepts its key.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Counts
   * - 0x100
     - CYCLES
     - Cycles in which STATUS.BUSY is set
   * - 0x104
     - SPAN_CYCLES
     - Cycles in the span of a batch
   * - 0x108
     - ID_USE
     - Sum over span cycles of the read IDs in use
   * - 0x10C
     - SPAN_LOOKUPS
     - Span cycles in which the table accepts a lookup
   * - 0x110
     - LIMIT_USE
     - Sum over span cycles of the larger of the read IDs in use and 64 times
       the lookups accepted (0 or 1)
   * - 0x114
     - LOOKUPS
     - Table lookups, one per seed and one per sampled edge
   * - 0x118
     - RD_BYTES_DESC
     - Bytes read for descriptors
   * - 0x11C
     - RD_BYTES_WALK
     - Bytes of seed lists and row pointers read
   * - 0x120
     - RD_BYTES_FETCH
     - Bytes of column indices and edge weights read
   * - 0x124
     - WR_BYTES
     - Beats written, status records included, times 64
   * - 0x128
     - BATCHES
     - Descriptors completed, with or without error
   * - 0x12C
     - LOCAL_IDS_0
     - Local IDs assigned in hop 0
   * - 0x130
     - LOCAL_IDS_1
     - Local IDs assigned in hop 1
   * - 0x134
     - LOCAL_IDS_2
     - Local IDs assigned in hop 2
   * - 0x138
     - LOCAL_IDS_3
     - Local IDs assigned in hop 3
   * - 0x13C
     - EDGES_1
     - Sampled edges of hop 1
   * - 0x140
     - EDGES_2
     - Sampled edges of hop 2
   * - 0x144
     - EDGES_3
     - Sampled edges of hop 3
   * - 0x148
     - SWEEP_CYCLES
     - Cycles in which the table sweep runs
   * - 0x14C
     - STASH_INSERTS
     - Keys inserted into the stash

The read-byte counters count 64 bytes for every read beat accepted, including
beats that are discarded after an error. BATCHES counts every descriptor taken
from the ring, including one whose fetch failed. For a batch that completes,
LOOKUPS, the read-byte counters, WR_BYTES, LOCAL_IDS, EDGES and STASH_INSERTS
follow exactly from the batch and the rules of this document, so the model
predicts them. Events in the access cycle of a CLEAR_COUNTERS write and in the
two cycles before it may or may not be counted.

Interrupt
~~~~~~~~~

``irq_o`` is high while any bit of IRQ_STATUS & IRQ_ENABLE is set. It follows
the two registers in the same cycle, so a write to IRQ_ENABLE or IRQ_STATUS is
seen at ``irq_o`` from the first cycle after the write's access phase. The
block sets IRQ_STATUS.DONE or IRQ_STATUS.ERROR for a batch at most 8 cycles
after the write response of the batch's status record is accepted on the B
channel, whether that response is OKAY or an error. A batch whose descriptor
fetch fails writes no status record, and its IRQ_STATUS.ERROR is set at most 8
cycles after the last read beat of the descriptor is accepted. No bit is set at
any other time. If the block sets a bit in the same cycle as a write of one
clears it, the bit stays set. A read of IRQ_STATUS returns the value in its
access cycle.

Error codes, clients and hops
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Codes 1 to 8 are those of the GNN engine, with code 5 extended to seeds.

.. list-table::
   :header-rows: 1

   * - Code
     - Error
     - Client
     - Address reported
   * - 0
     - none
     -
     -
   * - 1
     - read SLVERR
     - 0, 1 or 2
     - address of the failing beat
   * - 2
     - read DECERR
     - 0, 1 or 2
     - address of the failing beat
   * - 3
     - write SLVERR
     - 4 or 5
     - address of the first beat of the failing burst
   * - 4
     - write DECERR
     - 4 or 5
     - address of the first beat of the failing burst
   * - 5
     - seed or column index not below VERTEX_COUNT
     - 1 for a seed, 2 for a column index
     - address of the seed list entry or column index
   * - 6
     - RP[v + 1] below RP[v] for a frontier vertex v
     - 1
     - address of RP[v + 1]
   * - 7
     - invalid descriptor field
     - 7
     - address of the descriptor
   * - 8
     - host abort
     - 6
     - address of the descriptor
   * - 9
     - vertex capacity exceeded
     - 3
     - VERTEX_LIST_ADDR + 4 C, the first address past the vertex list's
       capacity
   * - 10
     - edge capacity exceeded
     - 3
     - OUT_COL_IDX_ADDR of the hop + 4 E(h), the first address past the
       column indices' capacity
   * - 11
     - table overflow
     - 3
     - address of the seed list entry or column index that carried the key

.. list-table::
   :header-rows: 1

   * - Client
     - Source
   * - 0
     - descriptor fetch of the command unit
   * - 1
     - walk (seed list, row pointers)
   * - 2
     - fetch (column indices, edge weights)
   * - 3
     - table (capacities, overflow)
   * - 4
     - output writes
   * - 5
     - status record write
   * - 6
     - host
   * - 7
     - command unit (invalid descriptor)

The hop reported is the hop that the failing read, write or entry belongs to.
Seed list reads and the seed map belong to hop 0, the reads and output arrays
of hop h to hop h, and a vertex list burst to the hop in which the entry of its
first beat was assigned. A line of row pointers or column indices can be read
again in a later hop, and the walk runs ahead of the table, so when both reads
of such a line fail, either hop can be reported. Codes 7 and 8 and a failed
descriptor fetch or status write report hop 0. Only the row pointers of
frontier vertices are read, so error 6 is checked for those pairs alone.

Descriptor ring
---------------

The ring is RING_SIZE descriptors of 128 bytes each, starting at the 128-byte
aligned address RING_BASE. Descriptor i is at RING_BASE + 128 i.

To submit batches you write descriptors at RING_TAIL, RING_TAIL + 1 and so on
(modulo RING_SIZE), and then write the new tail to RING_TAIL. The ring holds at
most RING_SIZE - 1 pending descriptors. While CTRL.ENABLE is set, STATUS.ERROR
is clear and RING_HEAD differs from RING_TAIL, the block fetches the descriptor
at RING_HEAD as one burst of two beats, runs the batch, writes its status
record, advances RING_HEAD by one (wrapping to 0 after RING_SIZE - 1), sets
IRQ_STATUS.DONE or IRQ_STATUS.ERROR, and then considers the next descriptor.
Batches run one at a time.

The rules for requests that meet on the ring are those of the GNN engine:

* A write to RING_TAIL while a batch runs takes effect at once and is seen when
  the running batch ends.
* Writes to RING_BASE_LO, RING_BASE_HI and RING_SIZE are ignored while
  STATUS.BUSY is set. Changing them while the ring is not empty and idle is
  allowed, and the block uses the new values for its next fetch.
* Clearing CTRL.ENABLE while a batch runs lets that batch finish, and no
  further descriptor is fetched.
* ABORT written while STATUS.BUSY is clear has no effect. ABORT acts from the
  first cycle in which STATUS.BUSY is set for a batch, which can be before its
  descriptor is read, and is ignored once the status record is being written.
* The block reads a descriptor at most once, at its fetch. The status record
  is the last write of a batch and is issued after every output write of the
  batch has its write response, so when you see the status record or the
  interrupt, the outputs are in memory.

Every batch, failed or not, advances RING_HEAD past its descriptor before the
interrupt. After an error the ring halts with STATUS.ERROR set until you write
CTRL.CLEAR_ERROR, and it then resumes at the advanced RING_HEAD. A failed
descriptor is never rerun by the block.

Descriptor layout
~~~~~~~~~~~~~~~~~

Fields are little-endian 32-bit words. Every address field holds bits 39:8 of
a byte address, so every array that a descriptor names starts on a 256-byte
boundary. Bits not named below are ignored. The fields of hop h (1 to 3) lie
at 0x24 + 0x14 (h - 1), and those of hops above H are ignored.

.. list-table::
   :header-rows: 1

   * - Offset
     - Field
     - Description
   * - 0x00
     - CONTROL
     - [1:0] HOPS, the number of hops H (1 to 3). [4] EDGE_WEIGHT_EN: read
       the input edge weights and write the weight arrays.
   * - 0x04
     - SIZES
     - [12:0] SEED_COUNT S (1 to 4,096). [30:16] VERTEX_CAPACITY C (1 to
       16,384).
   * - 0x08
     - VERTEX_COUNT
     - Number of vertices of the input graph (1 to 2\ :sup:`24`)
   * - 0x0C
     - SEED_LIST_ADDR
     - Seed list, S global IDs of 32 bits
   * - 0x10
     - ROW_PTR_ADDR
     - Input row pointers, 32-bit, indexed by global ID
   * - 0x14
     - COL_IDX_ADDR
     - Input column indices, 32-bit, indexed by edge position
   * - 0x18
     - EDGE_WEIGHT_ADDR
     - Input edge weights, INT8, indexed by edge position
   * - 0x1C
     - SEED_MAP_ADDR
     - Output seed map
   * - 0x20
     - VERTEX_LIST_ADDR
     - Output vertex list
   * - 0x24 + 0x14 (h - 1)
     - SAMPLE_SEED(h)
     - Sampler seed of hop h
   * - 0x28 + 0x14 (h - 1)
     - HOP_LIMITS(h)
     - [5:0] FANOUT F(h) (1 to 32). [27:8] EDGE_CAPACITY E(h) (0 to
       524,288).
   * - 0x2C + 0x14 (h - 1)
     - OUT_ROW_PTR_ADDR(h)
     - Output row pointers of hop h
   * - 0x30 + 0x14 (h - 1)
     - OUT_COL_IDX_ADDR(h)
     - Output column indices of hop h
   * - 0x34 + 0x14 (h - 1)
     - OUT_EDGE_WEIGHT_ADDR(h)
     - Output edge weights of hop h
   * - 0x60
     - STATUS
     - Status record, 32 bytes, written by the block

A descriptor is invalid, and its batch ends with error 7 before any read of
the batch, when any of the following holds:

* HOPS is 0;
* SEED_COUNT is 0 or above MAX_SEEDS;
* VERTEX_CAPACITY is 0 or above MAX_VERTICES;
* VERTEX_COUNT is 0 or above MAX_VERTEX_COUNT;
* for a hop h up to H, FANOUT is 0 or above MAX_FANOUT, or EDGE_CAPACITY is
  above MAX_EDGES.

The edge-weight addresses are not used without EDGE_WEIGHT_EN. An invalid
descriptor takes no epoch (see `Epochs and sweeps`_).

Status record
~~~~~~~~~~~~~

The block writes the 32-byte status record at descriptor offset 0x60 as one
beat with strobes on those 32 bytes only.

.. list-table::
   :header-rows: 1

   * - Offset
     - Field
   * - 0x60
     - [3:0] error code, [10:8] client, [13:12] hop, [23:16] error address
       bits 39:32, [31] DONE (always 1)
   * - 0x64
     - Error address bits 31:0
   * - 0x68
     - [15:0] n(0), [31:16] n(1)
   * - 0x6C
     - [15:0] n(2), [31:16] n(3)
   * - 0x70
     - Sampled edges of hop 1
   * - 0x74
     - Sampled edges of hop 2
   * - 0x78
     - Sampled edges of hop 3
   * - 0x7C
     - Cycles of the batch

Fields of hops above H are zero. The cycles of a batch are counted from the
first cycle in which its descriptor's read address is presented up to, and not
including, the first cycle in which its status record's write address is
presented. After an error the counts hold the values reached when the batch
stopped. They depend on timing and serve diagnosis only, and every output
array is undefined up to its capacity, which a nonzero error code tells you.
An invalid descriptor (error 7) reads nothing, so its vertex and edge counts
are zero, and its cycles count the descriptor's fetch and check.

Memory formats
--------------

Input graph
~~~~~~~~~~~

The input is the GNN engine's graph format. Row pointers are unsigned 32-bit
edge positions at ROW_PTR_ADDR + 4 v, and the edges of vertex v are the
positions RP[v] to RP[v + 1] - 1. Column index e is the unsigned 32-bit word at
COL_IDX_ADDR + 4 e, and edge weight e the INT8 byte at EDGE_WEIGHT_ADDR + e.
Seed i is the unsigned 32-bit word at SEED_LIST_ADDR + 4 i. The block does not
check that positions lie inside the arrays. Self loops and repeated edges are
allowed.

Output arrays
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Array
     - Address of entry i
     - Entries
     - Capacity
     - Content
   * - Seed map
     - SEED_MAP_ADDR + 4 i
     - S
     - S
     - Local ID of seed list entry i, 32-bit
   * - Vertex list
     - VERTEX_LIST_ADDR + 4 i
     - n(H)
     - C
     - Global ID of local ID i, 32-bit, bits 31:24 zero
   * - Row pointers of hop h
     - OUT_ROW_PTR_ADDR(h) + 4 i
     - n(h - 1) + 1
     - C + 1
     - Unsigned 32-bit edge offsets within hop h. Entry 0 is 0, and entry
       i + 1 is entry i plus the sampled degree of frontier vertex i.
   * - Column indices of hop h
     - OUT_COL_IDX_ADDR(h) + 4 i
     - edges of hop h
     - E(h)
     - Local ID of the neighbour, 32-bit
   * - Edge weights of hop h
     - OUT_EDGE_WEIGHT_ADDR(h) + i
     - edges of hop h
     - E(h)
     - INT8 weight copied from the sampled input position, only with
       EDGE_WEIGHT_EN

The number of edges of hop h is the last row pointer of the hop, and row i
holds the column indices and weights from row pointer i up to, and not
including, row pointer i + 1.

The block writes each array as a stream of beats in ascending address order,
every beat once. Every beat is full except the last of each array, whose
strobes cover exactly the array's remaining bytes, so no byte past an array's
end is written. An array of no entries is not written. No byte past any
capacity is written, in a completed batch or in one that stops. The arrays of
one batch must not overlap each other, the batch's inputs or its descriptor.

The table
---------

The table maps a key, the global ID g of a vertex, to its local ID. It has two
sub-tables of 1,024 buckets of 16 entries, and key g belongs to bucket b0(g)
of sub-table 0 and bucket b1(g) of sub-table 1:

.. code-block:: text

   b0(g) = floor(((g * 0x9E3779) mod 2^24) / 2^14)
   b1(g) = floor(((g * 0x6A09E7) mod 2^24) / 2^14)

A lookup searches both buckets and the stash. On a hit it returns the stored
local ID. On a miss the checks below are made in order:

#. When the batch already has C local IDs, the batch stops with error 9 and
   nothing is inserted.
#. Otherwise the key gets the next local ID, which is appended to the vertex
   list, and it is inserted into the bucket that holds fewer entries, or into
   the bucket of sub-table 0 when both hold equally many and fewer than 16.
#. When both buckets hold 16 entries, the key is inserted into the stash
   instead, which holds up to 16 keys with their local IDs.
#. When the stash holds 16 keys as well, the batch stops with error 11
   (table overflow). The key gets no local ID and no vertex list entry.

Entries are never removed during a batch, so the entries in use in a bucket
are always entries 0 to k - 1, and an insert into a bucket of k entries writes
entry k. The multipliers are odd, so each hash is a one-to-one map of 24-bit
keys, and you can list every key of a pair of buckets by evaluating both hashes
over the vertex range. A testbench builds an overflow this way. For example,
128 keys of four buckets of each sub-table, ordered with the model so that
every insert lands in the bucket being filled, fill all eight buckets, and 17
more keys of these buckets then fill the stash and overflow it.

The table accepts one lookup in every cycle outside a sweep, with no stall,
for any sequence of keys. The results are those of lookups made one at a time
in order. A key inserted by one lookup is found by the next, even in the
following cycle, and counts toward its bucket's entries for the next insert,
so every insert still in the pipeline is forwarded to later lookups both as a
hit on its key and as an occupied entry of its bucket.

Each sub-table is a two-port RAM of 1,024 words of 512 bits, one word per
bucket, with entry w in bits 32 w + 31 to 32 w. An entry holds the tag
(g times the sub-table's multiplier, modulo 2\ :sup:`14`) in bits 13:0, the
local ID in bits 27:14 and the epoch in bits 31:28. The tag and the bucket
together identify the key. The RAM macros have no write mask, so an insert
rewrites the whole bucket word: the bucket as the lookup saw it, forwarded
inserts included, with the new entry added. Entries of earlier batches are
written back unchanged and stay out of use because of their epoch. The RAM
never returns data for a word that it writes in the same cycle, and the
forwarding path supplies that word.

Epochs and sweeps
~~~~~~~~~~~~~~~~~

Every entry carries a 4-bit epoch, and it is in use only when its epoch equals
the epoch of the running batch. Every batch whose descriptor is valid takes
the next epoch, from 1 to 15 in turn, when it starts, after its descriptor has
been checked, so the table is empty at the start of every batch without a
write to each entry. A batch that stops before then takes none, and
STATUS.EPOCH shows the epoch of the last batch that took one. Epoch 0 is never a batch's epoch.
The stash is emptied at the start of every batch.

A sweep writes every entry with epoch 0, one bucket of each sub-table per
cycle, and so lasts 1,024 cycles. A sweep starts:

* in the first cycle after reset, because the RAMs are not reset and may hold
  any contents, including a valid-looking epoch;
* in the fifth cycle after the one in which the write response of the
  status record of the batch that took epoch 15 is transferred, with or
  without an error, and the next batch takes epoch 1.

While a sweep runs, a batch can be fetched and can read its seed list and row
pointers, but the table accepts no lookup until the sweep has ended. A stop,
an abort or an error never ends a sweep early, and a batch that stops during a
sweep writes its status record without waiting for it. A reset during a sweep
starts it again from the first bucket.

Memory traffic
--------------

Reads
~~~~~

The block has three read clients, which share the 64 read IDs by the quotas of
RD_QUOTA. The descriptor fetch and the status write take precedence over the
clients, and the walk, the fetch and the write client share the address
channels by the beat shares of ARB_SHARE.

.. list-table::
   :header-rows: 1

   * - Read
     - Client
     - What is read
   * - Descriptor
     - 0, command unit
     - Two beats, once per descriptor
   * - Seed list
     - 1, walk
     - The ceil(4 S / 64) lines of the list, in bursts of up to 4 beats
   * - Row pointers
     - 1, walk
     - For each frontier vertex v of each hop, one burst of the lines holding
       RP[v] and RP[v + 1]. That is one line, or two when v mod 16 is 15,
       split into two reads at a 4 KiB boundary.
   * - Column indices
     - 2, fetch
     - For each frontier vertex of each hop with a nonzero sampled degree,
       every distinct line that holds the index of a sampled position, once.
       Consecutive lines may be merged into a burst of up to 4 beats.
   * - Edge weights
     - 2, fetch
     - With EDGE_WEIGHT_EN, the same for the lines that hold the weights of
       the sampled positions

A line is never read twice for one vertex of one hop, and nothing else is read.
The vertex list is kept on chip and never read back. The order in which reads
are issued and the number in flight are free within the quotas.

The walk runs ahead of the table. It reads the row pointers of frontier
vertices whose global IDs are already in the vertex list, so the reads of hop
h start while the table still finishes hop h - 1, and the frontier of hop h
ends at n(h - 1) once the table has finished hop h - 1. It keeps up to 64
row-pointer reads outstanding or waiting for the fetch.

The fetch turns each pair of row pointers into a degree and up to F(h)
positions, issues the reads above and assembles one record per frontier vertex
from returns in any order. It holds one of 32 record slots per vertex from its
first read until the record retires, and records retire to the table strictly
in hop and frontier order, with their entries in stratum order. Before it
issues a read, the fetch reserves a block of four beats for it in a return
buffer of 192 beats, sized for the reset fetch quota of 48 reads of up to 4
beats, so a return never waits. Every read takes a whole block, whatever its
length, so at most 48 fetch reads are outstanding. A read that crosses a 4 KiB
boundary is issued as two bursts, both counted by the fetch quota, so a quota
above 48 helps only such reads. A line of column indices can carry up to 16 sampled indices,
and the fetch extracts one index and one weight per cycle, which matches the
table.

Writes
~~~~~~

The write client gathers the entries of each array into full beats, with a
buffer of four beats for each array in use. It writes a burst of four beats of
one array when four full beats are buffered, or a shorter burst when the array
ends or the next beat would cross a 4 KiB boundary, so a burst holds beats of
one array only. The table's results reach the write client in the table's
order, so every array is a sequential stream. The seed map is written during
hop 0, the vertex list as local IDs are assigned, and the arrays of hop h
during hop h. The last beat of
each array is written when the array ends: the seed map at the end of hop 0,
the arrays of hop h at the end of hop h and the vertex list at the end of the
batch. The order of writes between arrays is free.

Requests that meet
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - The same new key in consecutive lookups
     - The first gets a new local ID and one vertex list entry, the second hits
       it.
   * - Different new keys of one bucket in consecutive lookups
     - Each is inserted as if the earlier one had completed, into the next
       entry or, when the counts say so, into its other bucket.
   * - A seed repeated in the seed list
     - Every occurrence is a lookup, and the repeated ones get the ID of the
       first. Their seed map entries repeat that ID, and n(0) counts it once.
   * - A self loop sampled for vertex i
     - The column index is i, the vertex's own local ID.
   * - The same neighbour at two sampled positions of one vertex (repeated
       edges)
     - Two column entries with the same local ID, each with the weight of its
       own position.
   * - A neighbour reached before, in this hop or an earlier one
     - Its existing local ID. Only a vertex's first arrival assigns an ID.
   * - Two sampled positions in one line of column indices or weights
     - One read of the line serves both.
   * - Writes of two arrays
     - The order between them is free. Arrays that overlap each other, the
       inputs or the descriptor give undefined results.
   * - Outputs of one batch used as inputs of the next
     - Allowed. The block keeps no copy of memory between batches.
   * - An abort or a stop during a sweep
     - The sweep runs to its end. The batch stops, drains and writes its status
       record, and the next batch's lookups wait for the sweep.
   * - An error response on a write
     - The error names the address of the burst's first beat. Writes already
       issued complete.
   * - An error response on one beat of a read burst
     - The rest of the burst returns and is discarded with the other
       outstanding reads.
   * - Two errors detected in the same cycle
     - The one with the lower code is the first error.
   * - A data error (codes 5, 6, 9, 10, 11) and an AXI error response or an
       abort in one batch
     - Either can be the first error, because the cycle in which the table
       reaches a data error is not visible at the ports. An AXI error on a read
       that carries data of the failing entry, or of an entry before it in the
       table's order, is always first. Every line read for a frontier vertex
       (its row pointers, index lines and weight lines) counts as data of the
       vertex's row-pointer check, which comes first among its entries.
   * - An ABORT write while the descriptor of an invalid batch is fetched or
       checked
     - Either error 7 or error 8 can be reported.
   * - Several errors on one entry
     - The lowest code is reported.
   * - Reset while traffic is outstanding
     - See `Reset`_.

Errors, abort and drain
-----------------------

An AXI error response, a seed or sampled neighbour not below VERTEX_COUNT, a
decreasing row pointer, a capacity exceeded, a table overflow or a host abort
stops the running batch.

After an error response, no new read or write address of the batch is
presented in any cycle after the one in which the response is transferred.
After an ABORT write, a new address can still be presented in the cycle that
follows the write's access phase, and none after that.

Data errors (codes 5, 6, 9, 10 and 11) are detected in the table's order, so
the first data error of a batch is always the same one. That order is hop by
hop, and within hop h by frontier vertex. For each vertex the row-pointer check
comes first, then its sampled entries in stratum order, and hop 0 takes its
seeds in list order. An entry is checked when the table reaches it, and the
batch stops a few cycles later. Reads issued in that time complete and are
discarded. An entry whose position among the edges of its hop, counting from
0, is E(h) or more raises error 10, so the column indices and weights are never
written past their capacity.

Once the batch has stopped:

* no new read or write address is issued for the batch, but the status record;
* read bursts already issued complete, and their data is discarded;
* write bursts already issued complete, and no write lands past a capacity;
* once every outstanding read and write has completed, the block writes the
  status record with the error code, client, hop and address, sets the error
  registers, advances RING_HEAD, sets IRQ_STATUS.ERROR and halts the ring.

The error registers keep the first error until CLEAR_ERROR, and later errors
of the same batch, including an abort and a failure of its own status write,
are ignored by them. If the descriptor fetch or the status write fails, no
status record is written (or rewritten), the error registers report it with
client 0 or 5, RING_HEAD advances and IRQ_STATUS.ERROR is set. An invalid
descriptor writes its status record with error 7 and client 7 without reading
anything of the batch.

Reset
-----

``rst_ni`` is asserted asynchronously and released through a two-stage
synchronizer, so the block is in reset from the moment the pin falls, even
before the clock runs, and leaves reset on the second clock edge after the pin
rises. Every other register of the block is reset synchronously. One reset
covers the whole block, and while it is asserted every register returns to its
reset value, every clock gate is on, ``pready_o``, ``irq_o``, every AXI
``valid`` output, ``rready`` and ``bready`` are low, and no port accepts a
transfer.

A transaction outstanding on AXI when reset is asserted is abandoned, so the
interconnect and the memory must be reset with the block. A batch in progress
is lost without a status record, and memory holds whatever its writes had
reached. The ring registers return to their reset values, so you must program
the ring again. The epoch returns to 0 and the stash is emptied. The RAMs (the
table, the vertex list and the buffers) are not reset, and the block never
depends on their contents: a sweep starts in the first cycle after reset, and
the other RAMs are read only where written in the same batch.

The first APB access and the first AXI transfer can occur in the first cycle
after reset ends. A batch submitted then is fetched and reads its seed list
during the sweep, and its first lookup waits for the sweep to end.

Performance
-----------

Budgets
~~~~~~~

.. list-table::
   :header-rows: 1

   * - Item
     - Figure
     - Consequence
   * - Reads
     - Random 64-byte lines at a latency of 100 to 250 cycles (mean 175). 64
       IDs give about 0.37 reads per cycle.
     - The engine is bound by memory latency, so its measure is the read IDs
       kept in use.
   * - Reads per vertex
     - One row-pointer read, up to F(h) index lines and up to F(h) weight
       lines, 2 to 4 for a vertex of low degree. About one walk read for every
       three fetch reads.
     - About 20 to 25 records in flight keep 64 IDs busy on a power-law
       graph, hence 32 record slots, 64 row-pointer reads in the walk and the
       reset quotas of 16 and 48.
   * - Table
     - One lookup per cycle
     - A line carries up to 16 sampled indices, so a graph of many degrees
       near the fanout offers up to about 2 edges per cycle and is bound by the
       table, while a graph of large degrees is bound by reads. Hop order costs
       nothing, because the walk runs ahead.
   * - Writes
     - Per lookup 4 bytes of index, 1 of weight, 4 per new vertex and about
       0.5 of row pointer
     - About 0.13 beat per cycle at one lookup per cycle, far below the write
       channel's one beat per cycle

Targets
~~~~~~~

The testbench measures the following figures from the counters above and
cross-checks them with its own count at the ports.

.. list-table::
   :header-rows: 1

   * - Figure
     - Definition
     - Target
   * - Limit use
     - LIMIT_USE / (64 SPAN_CYCLES), the average over the batch's span of the
       larger of the share of the 64 read IDs in use and the table's lookup
       (1 or 0). Both parts are reported: ID_USE / (64 SPAN_CYCLES) and
       SPAN_LOOKUPS / SPAN_CYCLES.
     - at least 85% on the limit-use batch below
   * - Table rate
     - Lookups accepted per cycle outside a sweep in the table's unit
       testbench, for the same new key in consecutive cycles, different keys of
       one bucket in consecutive cycles, keys that fill a bucket pair and the
       stash, and random keys
     - one per cycle
   * - Batch latency
     - Cycles of the batch in its status record, for the latency batch below
     - reported

The limit-use batch has 128 distinct seeds drawn uniformly at random, H = 2,
fanouts 16 (hop 1) and 8 (hop 2), random sampler seeds, EDGE_WEIGHT_EN set
and the reset values of ARB_SHARE and RD_QUOTA, with a read latency uniform in
100 to 250 cycles. Its graph is a Chung-Lu graph of 65,536 vertices in which
vertex i has the expected degree w(i) = 1,024 (i + 1)\ :sup:`-0.42475`. This
gives an average of 16 and a maximum of 1,024, 64 times the average, at vertex
0. The graph's 1,048,576 edges are drawn independently, each with its source
and its destination chosen with probability proportional to w. Row v of the
CSR lists the destinations of the edges drawn with source v in ascending
order, self loops and repeated edges included, and the edge weights are random
INT8 values. The batch reaches about 12,000 local IDs, within MAX_VERTICES, and
must complete without error. The latency batch is the same with 64 seeds.

Storage
-------

Every storage array larger than 4,096 bits is built from the RAM wrappers, as
in the GNN engine, and no array over 4,096 bits stays in flip-flops.

.. list-table::
   :header-rows: 1

   * - Unit
     - Array
     - Bits
     - Kind
   * - Table
     - Two sub-tables of 1,024 buckets of 512 bits
     - 1,048,576
     - Two-port RAM, forwarding
   * - Table
     - Vertex list, 16,384 global IDs of 24 bits
     - 393,216
     - RAM
   * - Table
     - Stash, 16 keys of 24 bits with a local ID of 14 bits and a valid bit
     - 624
     - Flip-flops, cleared at every batch start and searched in every lookup
   * - Fetch
     - Record slots, 32 records of 32 indices and 32 weights
     - 40,960
     - RAM
   * - Fetch
     - Edge positions of the record slots' entries, 32 bits each
     - 32,768
     - RAM
   * - Fetch
     - Beat and offset of each entry in its returned block, for the index and
       the weight streams
     - 14,336
     - RAM
   * - Fetch
     - Return buffer, 192 beats
     - 98,304
     - RAM
   * - Walk
     - Row-pointer buffer, 64 entries of the global ID and the two row
       pointers, each row pointer in a 64-bit half written on its own because
       a two-beat read returns the two in different beats
     - 8,192
     - RAM
   * - Walk
     - Seed list lines, 8 beats
     - 4,096
     - Flip-flops, through the RAM wrapper
   * - Write
     - Beat buffers of the five arrays in use at once (seed map, vertex list,
       row pointers, column indices, edge weights), four beats each
     - 10,240
     - RAM

Each unit (the walk, the fetch, the table and the write client) has its own
clock gate, enabled while the unit has work, has inputs arriving or has
transactions outstanding, and during reset. The table's gate is on during a
sweep.
