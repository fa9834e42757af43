Verification
============

The block is verified at its ports. A SystemVerilog testbench drives the APB
port, answers the AXI port from a memory model, and compares the whole memory
image after each batch of jobs with the prediction of a transaction-level NumPy
reference model. Both the model and the tests were written from the interface
specification without reference to the RTL. Where the two disagreed, the
specification decided which one was fixed.

Testbench
---------

``dv/tb/`` holds the testbench:

* an AXI4 memory model with random read and write latency, out-of-order and
  interleaved read returns, random back-pressure on every channel and SLVERR or
  DECERR injected by address range, which can also hold the next error read
  beat and error write response and release them in the same cycle;
* protocol checkers for AXI (stable payloads, no burst across 4 KiB, no read ID
  reused while outstanding, no write data before its address, nothing valid in
  reset) and APB;
* an interrupt monitor that predicts IRQ_STATUS from the ports and checks
  irq_o against the prediction and IRQ_ENABLE in every cycle (see below);
* a read-ID monitor for the weight client: each case names the arrays that the
  client reads (the weight matrix, the scales and, in an aggregate-first job,
  the biases), and a run fails when more reads of them are outstanding than
  the 16 IDs the client may use or the fewer that RD_QUOTA allows. The biases
  of a combine-first job are not counted, because the command unit reads them
  under its own client 0 before the aggregate pass, so they take none of the
  weight client's IDs;
* an APB host and a script interpreter, so that each case is a generated
  script of register accesses, waits, resets and memory checks. A transfer can
  be issued back to back, with its setup phase in the cycle after the previous
  access phase, and the bench fails the run when an idle cycle came between;
* knobs that write ABORT a set number of cycles after the first read of an
  address range is issued or after the first error response, and that hold the
  next read burst touching a chosen beat for a fixed latency;
* an exact ABORT knob, whose access phase (PSEL and PENABLE high) comes a set
  number of cycles, 2 or more, after the cycle in which a read error beat, a
  write error response or the first write beat of a chosen burst is
  transferred. The bench measures the offset at the ports and fails the run
  when it differs;
* a tile watch that follows every row and bitmap beat of one tile on the W
  channel and its write response, logs the cycles of both, and then checks the
  status record's tile count and TILES. The tile must count only if every beat
  of it was transferred and answered with OKAY. A case can demand that the stop
  came before the last beat crossed W, or that every beat crossed W, and it can
  name rows that must be answered with OKAY after the job's first error
  response;
* checks, switched on by a case, that no new address other than the status
  record follows a job's error or abort, that no read or write is open when a
  status record is issued, and that irq_o rose as often as the model predicts;
* plusargs that a case passes to the simulation (its ``plusargs`` list), with
  which a bound checker fails the run when the corner case the case was written
  for never happened (``+BYPASS_CARRY``);
* a check of RD_BUSY, the read-byte counters and WR_BYTES after a
  CLEAR_COUNTERS written while a job runs. Each must lie between the beats
  seen at the ports from the cycle after the write's access phase and those
  from two cycles before it, since events in that window may or may not be
  counted. A case can demand that no read beat fell in the window and one fell
  right after it, which makes the check exact;
* a check, on in every case, that fails a read of STATUS with ERROR set, or a
  nonzero read of an error register, while a read or write burst is open at
  the ports in its setup or access cycle, and a STATUS read with BUSY and
  ERROR both set;
* a cycle watchdog that ends a hung run as a failure.

The interrupt monitor takes the first read after a job has ended as the fetch
of the next descriptor, and the single-beat write at offset 0xC0 of that
descriptor as its status record. The record's write response sets ERROR when
the response is an error or the record carries a nonzero error code, and DONE
otherwise. The last beat of a fetch that had an error beat sets ERROR. A set
may appear at irq_o in any of the 8 cycles that the specification allows, and
either level is accepted there. Outside these windows irq_o must equal the
predicted IRQ_STATUS & IRQ_ENABLE exactly, writes to IRQ_ENABLE and IRQ_STATUS
count from the cycle after their access phase, and irq_o must be low while
``rst_ni`` is low. Every IRQ_STATUS read is compared with the prediction. A
write of one that falls within a set's window leaves that bit unknown until a
read or irq_o decides it.

The top-level checker compares every unit's copy of the pass start and stop
with the command unit's, two cycles later, so a unit clock gate that closes too
early fails a case. It also checks that a pass and a drain last until the units
have seen their start and stop.

The tile count checker follows the write-back beats from the combination
engine's write port to W on its own. It drops a beat taken in a stop or in the
cycle after one, and at a stop it drops every kept beat that has no write
address granted yet. Each tile that the engine counts must then have had its
last row, and with bitmaps its last bitmap, transferred on W in the same pass.
The memory interface's checker asserts that each W transfer is reported to
exactly one writer in the next cycle.

The combination engine's checkers follow the hold of its array. Every
processing element keeps its registers and reports no enable while held, every
copy of the hold agrees with the others and with the scheduler's weight wait
three cycles before, unless a flush came between, and the deskew holds exactly
when the lanes pass on the array's gap. In the cycles that are not held, row r
of the array feed holds the step fed r + 1 such cycles before, and column c
presents the weight row of the step fed c + 2 such cycles before, as in a run
without holds.

The flush of a pass start or stop clears the hold tree and the parameter
buffer's marks in flight, and no parameter is read in a cycle of the flush. The
checkers require the tree and the marks to be clear one cycle after a flush,
and the copies of the hold at the processing elements, the result buses, the
skew buffers, the parameter buffer and the deskew two cycles after it. A stop
lasts at least two cycles at the engine, which the engine's checker asserts,
and the clock gate is held open for all of them, so no copy of the hold and no
mark is left set when the engine's clock stops.

Every top-level run starts the design from a random register state. A memory
check fails on any masked byte that differs and on any beat written outside
the expected image, so a stray write fails a case.

Reference model
---------------

``dv/model/gna_model.py`` is bit-exact. Before quantization its aggregation is
checked against SciPy's sparse CSR product and its combination against NumPy's
matrix multiply, and its arithmetic against a scalar rendering of the
specification's formulas (``dv/model/test_gna_model.py``, run first by every
test command). ``dv/gen/`` builds graphs (uniform, power law, the dataset
shapes, explicit), features with zero blocks and their bitmaps, memory layouts,
descriptors, scripts and expected images.

Array enable
------------

The test runner checks the array-enable limit after every batch of jobs, because
the counters are cleared when a batch starts and read when it ends. A case fails
when ARRAY_CYCLES exceeds the reference model's MAC cycles (D_IN for each tile)
plus 64 for each 32x32 tile that the model counts, a tile being one vertex group of up to 32 rows in one
column block of a main or transform pass, partial ones included (the aggregate
pass of a combine-first job bypasses the array, and the TILES counter counts
whole output rows instead). For a job stopped by an error or abort the count
includes every tile that the array may have started, which after an aggregation
error leaves out the failing tile and those after it, and the MAC cycles are
the largest that the model allows for these tiles. A batch ended by a block
reset is not checked because the reset clears the counters.

The runner also compares MAC_CYCLES with the model's count. It fails a case when
they differ in a batch whose jobs all ran in full, and when MAC_CYCLES is above
the model's largest count in a batch with a stopped job. A fault that lengthens
the MAC counter together with the array's enable therefore fails.

The model counts a tile in the status record and in TILES once every output row
and bitmap beat of it has been transferred on the W channel and its burst
answered with OKAY, so it never counts a tile with a failing write. After a
write error in the last tile of a pass it therefore predicts the tiles before
the failing one, and TILES is checked after every batch whose tile counts the
model knows, stopped or not.

Unit testbenches
----------------

``make unit`` runs nine unit testbenches. ``dv/unit/mem/`` drives the memory
interface at its client and AXI ports, with four readers (the GNN engine's
shape) and three (the subgraph engine's) side by side. Beside data, order,
splits, quotas, shares, stop and reset, it checks that every read error report
carries the tag of the failing read, that the read IDs reported in use match
the AXI ports in every cycle, that the read address and beat events match
the transfers of each reader, and that each W transfer is reported to its own
writer in the next cycle with the mark that writer gave the beat.
``dv/unit/fifo/`` drives random pushes,
pops and flushes into four sizes of ``gna_fifo``, both arrangements included,
and compares its outputs with a reference queue every cycle. A last phase sweeps
each FIFO's fill level from empty to full and back, pushing, popping and doing
both at every level, and the bench fails unless every level saw all three.
``dv/unit/simd/`` drives one SIMD aggregation core at its ports and checks it
against its own model of the accumulator slots, with directed hazard patterns
(beats to one block back to back, X, Y, X and X, X streams, beats two to four
cycles apart), full-count extreme operands, empty and reopened slots, a
one-beat slot drained right after its beat, drains beside accumulation, every
row shape and operator, drain back-pressure, flushes and long random runs. It
checks the drained data and fields, block order, free reports, the lane count
and idle, and it fails if one of its listed corner cases is never reached. Each
of three seeds runs from reset and from a random start state of the core.

``dv/unit/sampler/`` drives the sampler shared by gna_edge and the subgraph
fetch with every limit from 1 to 32, degrees around each limit (0, 1, K - 1, K,
K + 1, 2K - 1, 2K, 2K + 1, 3K + 1) and up to 2\ :sup:`32` - 1, random vertices
and clears under random back-pressure, and compares every count and position
with a reference that uses plain quotients.

``dv/unit/subgraph_walk/`` drives the walk with a model of the table's vertex
list port, whose local ID count grows over time, hop completions as the command
unit gives them, and a memory model with random latency and out-of-order,
interleaved returns. It checks every frontier item against the expected list,
the exact set of reads and vertex-list reads, the bound of 64 row-pointer reads
outstanding or waiting, stops, read errors, a stopped clock and idle against
the beats outstanding, in 37 tests. The walk may still request and present in
the first cycle of a stop, and the bench drops what it takes then, as the
memory interface and the fetch do. It fails on a request or item after that
cycle and reports how many it dropped.

``dv/unit/subgraph_fetch/`` drives the fetch with frontier items of every hop
(degrees 0, 1, F, F + 1 and far above F, decreasing row pointers, fanouts 1, 3,
10, 25, 32 and powers of two) against a memory model of column indices and
weights with random latency and out-of-order returns, and checks every key
item against a reference of the sampling rule, the lines read per hop against
one read per distinct line of each vertex, the edge-capacity and range marks,
stops and read errors, in 29 tests. It reports the reads in flight at a latency
of 100 to 250 cycles and fails below 20 records in flight. A key or read taken
in the first cycle of a stop is dropped, as the table and the memory interface
drop it, and the bench fails on one presented after that cycle.

``dv/unit/subgraph_table/`` drives the subgraph engine's table at its ports and
checks it against its own model, which makes the lookups one at a time in
order with associative arrays for the key map and the bucket counts. Every
result is compared in order at the table's fixed latency, which the bench
measures on the first result and then holds. The vertex list is read back
through the walk's read port, during and at the end of each batch. The bench
fails on any cycle of a batch in which ``key.ready`` is low outside a sweep,
``hold_i``, a stop or an error, and it checks that every sweep lasts exactly
1,024 cycles, after reset and after the batch of epoch 15, and that the epoch
steps from 1 to 15. Its tests, each selectable with ``+test=NAME``, are listed
below, and a full run fails if one of its listed corner cases is never reached.
Each of three seeds runs from reset and from a random start state of the table,
so the first sweep starts from random RAM contents.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Test
     - Stimulus
   * - ``same_key``
     - One new key in consecutive cycles, two new keys alternating, and a new
       key repeated after 0 to 16 cycles of other traffic
   * - ``one_bucket``
     - Keys of one bucket pair back to back, and keys of one bucket of each
       sub-table, found with the package's hash functions
   * - ``spill``
     - Four buckets of each sub-table filled to 16 entries, then keys spilled
       to the stash and looked up again
   * - ``overflow``
     - The stash filled from keys whose two buckets are full, one more key
       for error 11, and a new batch that works normally
   * - ``capacity``
     - The vertex capacity reached exactly and exceeded by one (error 9), also
       with the stash full at the same time
   * - ``stale``
     - A batch that fills part of some buckets, and a later batch that inserts
       other keys there and looks up the first batch's keys, which must miss
   * - ``epoch_wrap``
     - Two rounds of fifteen batches, the first with error 9 at epoch 14 and a
       stop at epoch 15, each followed by the sweep and a batch started during
       it that must miss the first batch's keys
   * - ``stop``
     - A stop with items in flight and a stop during a sweep, each followed by
       a batch
   * - ``hold``
     - ``hold_i`` in random runs, every other cycle and for 40 cycles with
       items in flight
   * - ``random``
     - Random keys, repeats, stale keys, keys of full buckets, idle cycles and
       items without a key over six batches and at least 20,000 lookups, with
       one batch reaching the largest capacity
   * - ``reset``
     - A reset in mid-batch, a reset during the following sweep, and a batch
       whose lookups start in the first cycle after the sweep

``dv/unit/subgraph_write/`` drives the subgraph engine's write unit with the
results of random batches (duplicate seeds, one to three hops, rows of 0 to 32
edges, weights on and off) and answers its write port from a memory model with
random back-pressure, response latency and injected error responses. Its own
model computes every output array from the results, and the bench compares
the whole memory image byte for byte, including the bytes past each array's end
and past each capacity, which must stay untouched. It checks that every burst
holds one to four beats of one array and crosses no 4 KiB boundary, that no
result is lost while the bench follows ``hold_o``, the edge-capacity error and
the address of a failed burst, and the edges counted per hop. Its twelve tests
cover one, two and three hops, the seed map with duplicates, empty rows at the
start, middle and end of a hop, capacities reached and exceeded by one, arrays
ending inside and on a beat, a 4 KiB crossing, heavy back-pressure, a stop in
mid-batch, an error response and random batches. Each of three seeds runs from
reset and from a random start state of the unit.

``dv/unit/subgraph_cmd/`` drives the subgraph engine's command unit through
its APB port, with a memory model for the descriptor fetch and the status
write and the table's results played by the bench. Its ten tests read every
register's reset value, check that every offset not listed reads zero and
returns ``pslverr_o``, write every register field and read it back, and check
that RING_SIZE 0 keeps the ring idle. They run every rule of an invalid
descriptor and the largest valid value of each field, a batch of two hops to
its status record, counters and interrupt, a data error, a failed descriptor
fetch, a failed status write and an abort. One test plays a client read with
lookups before, inside and after its span and checks SPAN_CYCLES, ID_USE,
SPAN_LOOKUPS and LIMIT_USE. The unit's checker is bound throughout. Each of
three seeds runs from reset and from a random start state of the unit. The
walk, the fetch and the table are not in this bench, so it does not exercise
the unit against their real timing.

Test plan
---------

Cases are the JSON files in ``dv/tests/cases/``. ``make test`` runs those
tagged ``ci``, and ``make test-all`` runs all of them. A case listed in
``dv/tests/known_issues.txt`` still runs, and its failure is reported without
failing the run. An entry marked ``[limit]`` covers the array-enable limit
alone, so the case fails on any other problem.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Feature
     - Cases
   * - Aggregation operators, edge weights, self term
     - ``agg_sum_plain``, ``agg_sum_weights_self``, ``agg_mean_self``,
       ``agg_max``, ``self_loop``, ``cov_agg_quant_extremes``
   * - Isolated vertices and sampling
     - ``degree_zero``, ``sampling_limits``, ``cov_mean_high_degree``
   * - Row and output widths, tiles
     - ``dims_16``, ``dims_80``, ``dims_144``, ``dims_4000``, ``dims_4096``,
       ``dout_1024``, ``dout_odd16``, ``multi_tile``, ``interval_32n17``,
       ``cov_tile_sizes``, ``review_simd_widest_rows``, ``address_carries``
       (outputs, intermediates and bitmaps across 1 MiB boundaries, so that the
       combination scheduler's and the bypass's halved address adds carry),
       ``bypass_multiply_carry`` (tiles whose bypass row multiply carries
       between its halves into the next partial product, the high half alone
       and the finished product)
   * - Weight streaming and combination back-pressure
     - ``weights_stream``, ``weights_stall``, ``weights_throttled`` (weight
       reads held to one read ID in both job orders), ``cov_comb_bound``,
       ``cov_comb_backlog``, ``review_weight_pages_quota``,
       ``review_weight_land_full``, ``review_skew_weight_waits``
   * - Disperse mode and the split slot table
     - ``disperse_threshold``, ``disperse_zero_chunk``,
       ``review_max_zero_chunk``
   * - Zero skipping and bitmaps
     - ``skip_bitmaps``, ``skip_chain``, ``combine_first_skip``,
       ``skip_bitmap_retag`` (bitmap lookups that return to a cache set
       one cycle after its miss)
   * - Scheduler record slots and bitmap cache line state
     - ``store_sched_degrees``, ``store_sched_wide_chunks`` and
       ``store_sched_backpressure`` (records released and taken again within
       a few cycles, sampled degrees at and above the threshold, the largest
       chunk counts, all 16 segments of a row, and read data and write
       back-pressure), ``store_bitmap_lines``, ``store_bitmap_fill_order`` and
       ``store_bitmap_pass_clear`` (runs of lookups in one line, lines of one
       set under different tags, fills held back and overtaken, and stale
       lines after an abort and a pass start)
   * - Combine-first order
     - ``combine_first_relu_bias``, ``combine_first_max``,
       ``review_combine_first_bias_saturation``, ``review_max_orders``
   * - Ring, registers and arbitration
     - ``chain_ring``, ``cov_ring_control``, ``cov_quota_share_min``,
       ``cov_quota_share_max``
   * - Register writes seen by the next transfer, with no idle cycle between
     - ``regs_read_after_write`` (every writable field, RING_TAIL and
       STATUS.EMPTY, IRQ_ENABLE and the W1C bits of IRQ_STATUS, writes to
       read-only registers and to the ring registers while a job runs, and
       CLEAR_ERROR on STATUS.ERROR and each error register),
       ``regs_clear_counters_read`` (each counter made nonzero by a job and
       read right after CLEAR_COUNTERS), ``regs_clear_counters_busy``
       (CLEAR_COUNTERS while a job runs, the read and write counters checked
       against the ports within the clear's window, and exactly when the
       clear falls just before the first beat of a held descriptor fetch)
   * - Memory behaviour
     - ``page_boundaries``, ``cov_backpressure_heavy``, ``cov_latency_zero``,
       ``random_concentrated``, ``random_concentrated_long``, ``random_full``
   * - Errors and abort
     - ``err_desc_fetch``, ``err_edge``, ``err_gather``, ``err_weight``,
       ``err_write``, ``err_status``, ``err_index``, ``err_row_ptr``,
       ``err_invalid_fields``, ``err_split_vertex``, ``err_combine_first``,
       ``err_abort``, ``err_collision`` (a read and a write error in one
       cycle), ``cov_abort_sweep``, ``review_ring_error_*``,
       ``review_weight_abort_full``, ``review_weight_abort_landed``,
       ``review_abort_writeback_full``, ``weights_error_wait`` and
       ``weights_abort_wait`` (an error response and an abort while the array
       waits for weights in the middle of a vertex group),
       ``weights_stop_mark`` (an abort while the array waits for the first row
       of a column block, with the previous block's mark in flight)
   * - Error registers during the drain of a failed job
     - ``ctrl_error_shown_after_drain`` (STATUS, ERR_CODE, RING_HEAD and
       IRQ_STATUS read back to back from a row-pointer SLVERR at read latency
       150 to 200 until the block is idle, none showing the error or an
       advanced head while a burst is open), ``ctrl_clear_error_when_shown``
       (CLEAR_ERROR in the transfer right after STATUS first shows the error,
       and the next job run in full)
   * - Pass start, stop and abort timing
     - ``ctrl_abort_fetch``, ``ctrl_abort_pass``, ``ctrl_abort_combine_first``,
       ``ctrl_abort_after_error``, ``ctrl_enable_abort``
   * - Errors at the edges of a pass, and no address after the stop
     - ``ctrl_error_edges``, ``ctrl_stop_writes``, ``ctrl_stop_write_error``,
       ``ctrl_stop_reads``
   * - ABORT 2 to 8 cycles after an error response, the offset measured at the
       ports
     - ``ctrl_abort_read_error_t2``, ``ctrl_abort_read_error_sweep`` (the first
       row-pointer line, read latency 150 to 200), ``ctrl_abort_write_error_sweep``
       (the first output row)
   * - Tile count of a job stopped inside its last tile
     - ``stop_tile_write_error``, ``stop_tile_write_error_bitmap``,
       ``stop_tile_write_error_combine_first`` (a write error on one of rows 20
       to 27 of a one-tile job, in either pass), ``stop_tile_abort``,
       ``stop_tile_abort_combine_first`` (an ABORT a few cycles after the first
       write beat of row 20 or 21, under the tile watch)
   * - Tile count when the last rows of a tile cross W after a write error
       response
     - ``tiles_write_error_response_*`` (SLVERR or DECERR on row 25, 26 or 27
       or on the bitmap line of vertices 24 to 29 of a one-tile job, and on a
       row of each pass of a combine-first job, every write response one cycle
       after its W beat, with the later rows answered with OKAY after the error
       response under the tile watch; controls without an error and with the
       error on row 20)
   * - Jobs back to back, tiny jobs and idle gaps
     - ``ctrl_ring_back_to_back``, ``ctrl_tiny_jobs``, ``ctrl_idle_gaps``
   * - Interrupt mask and clear
     - ``irq_mask``, ``irq_mask_running`` (each way a job ends, under partial
       masks, with IRQ_ENABLE written and bits cleared while a job runs)
   * - Reset
     - ``reset_mid_traffic``, ``review_reset_first_cycle`` (reset during an
       APB access, accesses in the first cycle after reset),
       ``review_weight_reset_full`` (reset with the landing buffer nearly full)
   * - Source window
     - ``mut_window_shared``, ``mut_window_local`` (bounds on feature reads per
       row), ``skip_chain`` and ``chain_ring`` (invalidation between jobs)
   * - Lane isolation in the merge unit
     - ``mut_merge_row_end``
   * - Dataset shapes
     - ``dataset_imdb_bin``, ``dataset_cora``, ``dataset_citeseer`` on
       intervals; ``dataset_*_full`` over the whole graphs in both orders
       (``make datasets``)
   * - Performance targets
     - ``perf_lane_utilization``, ``perf_read_busy``, ``perf_read_busy_100``
       and ``perf_read_busy_250`` (read latency fixed at 100 and at 250),
       ``perf_feature_bytes``, ``perf_array_enable`` (``make test`` and
       ``make perf``)
   * - Weight wait at Citeseer's layer shape (d_in 3,712, d_out 64, read
       latency 100 to 250)
     - ``perf_weight_stream_citeseer`` (``make test`` and ``make perf``)
   * - Weight wait at d_in 4,096 and d_out 64 (read latency 100 to 250)
     - ``perf_weight_stream_4096`` (``make test`` and ``make perf``)

Cover points
------------

The testbench's AXI checker samples two covergroups, burst length and reads in
flight on each channel, and response code on each channel, and four cover
properties: interleaved read returns, a full 16-beat read, and an error
response on each channel. ``make coverage`` lists which bins were hit. Write
bursts are single beats by specification, so the longer write-burst bins
cannot be hit, and EXOKAY is never injected.

Coverage
--------

``make coverage`` builds the testbench in Verilator with line and user
coverage, runs every case from a random initial state (the build takes
``--x-initial unique``, and each case runs with ``+verilator+rand+reset+2`` and
a seed derived from its name and printed with it) and reports line and branch
coverage per unit, without the testbench and checker files.
``dv/coverage/exclusions.txt`` lists each excluded point with its reason. The
target is 90% of lines and branches, and the last run measured 99.8% of lines
(4,021 of 4,028) and 99.3% of branches (1,375 of 1,384), with 12 points
excluded by 9 rules. Of the testbench's 55 cover points and bins, 49 were hit. The six
missed ones are the multi-beat write bursts and EXOKAY responses described
above.

Formal proofs
-------------

``make formal`` runs SymbiYosys on five parts, each property also written as a
concurrent assertion in the unit's bound checker:

* the buffer coordinator with 16-block banks: a bank is written only while
  filling and read only while draining, never both in one cycle, and never two
  banks draining (k-induction, complete);
* the split slot table: the retired count never exceeds the planned count, a
  segment is finalized only when they are equal and exactly once, and a slot is
  reused only after its final (k-induction at depth 12, complete, with four and
  with sixteen slots), with a cover task;
* the read ID pool with four IDs: an ID is never handed out while it is in
  flight, the pool's outstanding count equals the IDs in flight, and an ID is
  offered exactly when one is free (PDR, complete). The harness assumes what
  the memory interface's checker asserts, that only IDs in flight return.
* the array feed, that is the combination scheduler, its fetch, the array hold
  and the skew buffers together: vertex groups reach the feed at least Dim
  cycles apart that are not held, a row read early from its RAM bank is not
  refilled before it takes its block, no row is read or takes a block before
  its fill, and each bank serves one row in a cycle, the early read in a cycle
  when its bank is free (k-induction at depth 8, complete, at the shipped Dim
  of 32 and at 8), with three cover tasks;
* the subgraph engine's table with two sub-tables of 4 buckets of 2 entries, a
  stash of 2 and 4-bit keys: no key holds two local IDs in a batch, a key's
  first result takes a new ID, and the IDs are dense, with inserts still in
  the pipeline and the stash included (k-induction at depth 8, complete), with
  a cover task. The harness assumes keys only while a batch is open.

The feed proof runs at the shipped Dim of 32 because an early read needs two
rows of one bank to take a block in the same cycle. With rows on the
16-feature grid this happens only in arrays of 18 rows or more, so the run at
Dim 8 holds no early read. The hold sits between the scheduler and the skew
buffers as in the engine, and the scheduler's weight wait is left free. The
scheduler's gap stops in a weight wait, and the skew buffers stop in exactly
those cycles three cycles later, so group spacing is counted in cycles that are
not held, as the skew checker counts it in simulation. The harness, the hold
and its checker take this depth from one constant of the package
(``ArrayHoldLevels``), so the proof always states the depth that the engine is
built with. The harness also asserts that a flush clears the hold tree in one
cycle. Invariants on the registers of the four units make the properties
inductive, so a change to those registers needs a change to the harness. They state the skew buffers and the
fetch against the scheduler's state of three cycles before, which the harness
keeps in a delay line, so the induction looks four cycles deep. The harness
assumes only what the command unit, the loader and the ABC guarantee, and the
engine's checker asserts each of these in simulation: rows of 16 to 4,096
features in steps of 16 with the blocks per row derived from them, 1 to 32
column blocks, tiles of at least one vertex, and a configuration that changes
only while the engine is idle or flushed. The cover tasks reach groups exactly
Dim cycles apart and an early read, each in a pass of two groups without weight
waits, and an early read whose take waits in a hold.

Storage list
------------

The storage rule of the interface specification puts every array over 4,096
bits into RAM. The table lists each array over 4,096 bits that the RTL held in
flip-flops before the rule was applied or still holds there, with its size in
bits at ``gna_top``'s default parameters and where it is held now. A FIFO's
size is its depth times its width. A record store counts as one array, with
all fields of an entry together, even where each field is declared as an array
of its own. The list was made by elaborating ``gna_top``, counting the
flip-flop bits of each register and of each memory inferred outside the RAM
wrappers, and adding up the fields that one module indexes by the same entry.

.. list-table::
   :header-rows: 1
   :widths: 16 24 22 16 22

   * - Unit
     - File
     - Array
     - Bits
     - After
   * - Combination write-back
     - ``rtl/comb/gna_comb_out.sv``
     - ``u_row_fifo``, 64 x 293
     - 18,752
     - RAM, with a 879-bit show-ahead stage
   * - Combination write-back
     - ``rtl/comb/gna_comb_out.sv``
     - ``u_bypass_fifo``, 8 x 550
     - 4,400
     - RAM, with a 1,650-bit show-ahead stage
   * - Memory interface, command unit, buffer coordinator
     - ``rtl/mem/``, ``rtl/cmd/``, ``rtl/abc/``
     - None
     - 0
     - No change needed
   * - Scheduler
     - ``rtl/sched/gna_sched_intake.sv``
     - record slots, 8 x 762
     - 6,096
     - RAM, a 32 x 314 two-port RAM read by the dispatch and a 32 x 192 copy
       of the counts read by the intake, written together. Two control bits per
       slot stay in flip-flops (below)
   * - Edge unit
     - ``rtl/edge/gna_edge_bitmap.sv``
     - bitmap cache line state, 128 x 34
     - 4,352
     - Tags in ``u_tags``, a 128 x 27 two-port RAM that the wrapper keeps in
       registers. Valid and pending bits in flip-flops, a control array of two
       bits per set. The fill slot field is replaced by a mark on each of the
       32 fill slots (below)
   * - Combination weight buffer
     - ``rtl/comb/gna_comb_wbuf.sv``
     - ``u_stage``, 32 x 524
     - 16,768
     - Replaced by the landing buffer, a RAM of 256 x 527
   * - Combination array
     - ``rtl/comb/gna_comb_skew.sv``
     - ``next_q``, 32 x 512
     - 16,384
     - RAM, two 16 x 512 two-port RAMs by row parity. Row 0's next block, two
       512-bit stage registers and the two RAMs' 512-bit read words, kept
       through a hold of the array, stay in flip-flops
   * - Combination array
     - ``rtl/comb/gna_comb_skew.sv``
     - ``block_q``, 32 x 512
     - 16,384
     - Flip-flops, the array's operand pipeline read by all 32 rows every cycle
   * - Gather unit
     - ``rtl/gather/gna_gather_stage.sv``
     - ``u_fifo`` of each of 4 banks in each of 4 cores, 8 x 533 each
     - 16 x 4,264
     - RAM, one 32 x 533 two-port RAM per window bank shared by the four cores
   * - SIMD unit
     - ``rtl/simd/gna_simd_core.sv``
     - ``acc_q`` of each of 4 cores, 8 slots x 4 blocks x 64 lanes x 32
     - 4 x 65,536
     - RAM, two 32 x 2,048 copies per core written together

The current blocks of the combination array, ``block_q``, are the array's
operand pipeline and meet the rule. No record store over 4,096 bits stays in
flip-flops. The two record stores that did were moved as follows.

* The scheduler keeps each record as one word per chunk. Every word holds the
  record's vertex, degree, self bitmap, self coefficient, split flag and chunk
  count, and the beat count and zero marks of all 16 segments for its chunk. A
  record that is not split adds every edge into chunk 0, so the dispatch reads
  the sums of a segment from one word. The dispatch reads the word of a unit
  when it generates the unit and uses it in the next stage. The intake reads
  the counts of the chunk that an edge adds to when it takes the edge, from a
  copy of the counts written together with the store. Where it reads the word
  written in the same cycle, it takes the counts from a forwarding register.
  The intake skips the read for the first edge of chunks 1 to 3 of a split
  record, whose counts start from zero.
  Two bits per slot stay in flip-flops because the dispatch needs them before
  its read: whether chunk 0 is the record's last chunk and whether the record
  has no edges. The header of the record being filled is held in a register,
  since every chunk word carries it. The bound checker keeps the last word
  written to each entry and asserts that the dispatch's read, the word that a
  later chunk walks on and the counts that the intake adds to all equal it,
  and that every read of the count copy is followed by an edge that adds to
  the counts read.
* The edge unit's bitmap cache kept a valid bit, a pending bit, a 27-bit tag
  and a 5-bit fill slot for each of 128 sets. The fill slot is now held by the
  fill. Each of the 32 fill slots carries a mark while its set waits for it, so
  the lookup finds a pending set's fill among the slots that record its set,
  and a returning fill checks its own mark. The tags are in a two-port RAM that
  the lookup reads as it enters its stage, only for an entry that is looked up. The word is held while the lookup
  waits, and a retag of the same set in the cycle of the read or later is kept
  in a register that the lookup takes instead, because a read of the word being
  written is undefined. The valid and pending bits stay in flip-flops, a
  control array of two bits per set that a pass start clears at once. The tags
  take 3,456 bits, under the limit, so the RAM wrapper keeps them in registers
  and the layout has no macro for them.

The gather unit's block valid bits (``valid_q``) and retagged-slot marks
(``written_q``) in ``rtl/gather/gna_gather_tags.sv`` are one bit per window
block and per tag slot, 4,096 bits each, and sit at the limit. The tags of the
slots are in RAM.

``gna_fifo`` itself moves an instance over 4,096 bits into RAM, behind the same
ports. Its bound checker asserts that no entry is lost or doubled, that the head
entry is always in the show-ahead stage and that the stage holds or awaits two
entries whenever the RAM holds any.

Every two-port RAM instance runs under the wrapper's bound assertion that no
read addresses the word written in the same cycle, unless the instance declares
that it forwards or discards that read (the window tag store and the merge
buffer). The wrapper's simulation model returns unknown data for such a read in
every case, so a missing forward shows up as wrong data.

Gate-level run
--------------

``make gl`` runs ``dims_16`` on the netlist of ``make synth SYNTH_TOPS=gna_top``
instead of the RTL, through the same testbench and model, in four states and
without timing, so every register of the netlist starts at X. The platform's
macros have no simulation models, so ``dv/gl/`` holds behavioural models of the
ones the netlist places, whose read data is unknown after an edge without a
read and for a word written in the same cycle. A bound check fails the run if
any control output of the top (every AXI valid and ready, ``pready_o``,
``pslverr_o`` and ``irq_o``) is unknown in a cycle after reset. See
``dv/gl/README.rst``. The run is outside ``make ci``.

Subgraph engine
---------------

The subgraph engine is verified the same way, from its own specification.
``dv/tb_subgraph/`` holds its testbench, which reuses the AXI memory model,
the APB host, both protocol checkers and the interrupt monitor of ``dv/tb/``,
set for its register map, bursts and descriptors. ``dv/model/
gna_subgraph_model.py`` predicts the memory image, the status records, the
error registers and every counter that follows from a batch, reusing the GNN
model's sampler, and checks itself against a plain rendering of the rules in
every test run. ``dv/gen/build_subgraph_case.py`` writes the cases from the
list in ``dv/tests/cases/subgraph/``. The bench compares the whole memory
image, bytes past each array's end and capacity included, checks that no byte
outside the output arrays is written and no beat twice, counts LOOKUPS, read
bytes and WR_BYTES at the ports against the counters, and reports the
limit-use figure and both of its parts. It has the same check as the GNN engine's
bench on reads of STATUS and the error registers while a burst is open. Every case starts from a random state
of the block, so the table's sweep starts from random RAM contents. See
``dv/tb_subgraph/README.rst``.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Feature
     - Cases
   * - Hops, seeds and sampling
     - ``sg_hops_one``, ``sg_hops_two``, ``sg_hops_three``,
       ``sg_duplicate_seeds``, ``sg_fanouts`` (fanouts 1, 3, 10, 25 and 32,
       degrees 0, at, one above and far above the fanout),
       ``sg_self_loops_repeats``, ``sg_outputs_as_inputs``, ``sg_random_1``
       to ``sg_random_4``
   * - Read errors in mid-hop (SLVERR and DECERR)
     - ``sg_err_seed_list``, ``sg_err_row_ptr``, ``sg_err_col_idx``,
       ``sg_err_weight``, ``sg_err_descriptor_fetch``
   * - Write errors
     - ``sg_err_write_col_idx``, ``sg_err_write_vertex_list``,
       ``sg_err_write_status``
   * - Data errors and capacities
     - ``sg_err_bad_seed``, ``sg_err_bad_index``, ``sg_err_row_ptr_order``,
       ``sg_invalid_fields`` (every rule), ``sg_capacity_vertex`` (reached
       exactly and exceeded by one), ``sg_capacity_edge``, ``sg_stash`` (a full
       stash from keys that the hashes send to full buckets)
   * - Error registers during the drain of a failed batch
     - ``sg_err_drain_reads`` (DECERR on the 40th read beat of a 2-hop batch
       of 30 seeds at read latency 150 to 200, then STATUS, ERR_CODE,
       RING_HEAD and IRQ_STATUS read back to back until the block is idle),
       ``sg_err_clear_on_error`` (CLEAR_ERROR in the transfer right after
       STATUS first shows the error, and the next batch run in full)
   * - Abort, reset, epochs
     - ``sg_abort``, ``sg_reset_traffic``, ``sg_back_to_back_shared``,
       ``sg_epochs`` (an epoch wrap after a reset, from random RAM contents)
   * - Registers read in the transfer right after a write
     - ``sg_regs_read_after_write`` (every writable field, writes to the
       read-only registers, IRQ_STATUS W1C, CLEAR_ERROR and ring writes while
       busy), ``sg_clear_counters_read`` (each counter nonzero, then
       CLEAR_COUNTERS and a read of it)
   * - Performance targets
     - ``sg_perf_limit_use``, ``sg_perf_table_bound``, ``sg_perf_latency``

``dv/tb_system/`` instantiates gna_subgraph_top and gna_top on one memory. A
case runs a subgraph batch, gathers the layer-1 rows and bitmaps by the vertex
list in the testbench, runs the layers on gna_top as the subgraph
specification prescribes, and compares the seeds' output rows bit for bit with
the GNN model's full-graph result, with the same job order on both sides. Its
seven cases ``sys_*`` cover one to three hops, sum, mean and max, both job
orders, edge weights on and off, and fanouts 25 and 10 among others.
``dv/gen/chung_lu.py`` draws the Chung-Lu graph of the performance targets from
a seed.

``make coverage-subgraph`` runs the subgraph cases but the performance cases
in a Verilator build with line and branch coverage and fails below 90%. The
system testbench has no coverage build.

Mutants
-------

``dv/mutants/`` holds 41 deliberate test bugs, one-line faults applied to
copies of the RTL and run against the case or unit testbench that catches each
one (``make mutants``). 38 are killed, one is proven equivalent by eqy, and two
are waived as equivalent with a written reason. Eleven are on the subgraph
engine's units: insert forwarding, the epoch compare, the stash's full mark and
the vertex capacity of the table, the last beat's strobes, the edge capacity,
the hop of a failed write and the drop of a data error in the write unit, a
line end in the walk, the edge-capacity compare in the fetch and the client of
a range error in the command unit. See its README.
