Design review
=============

The plan of the block was reviewed before design work by reviewers who had no
part in it. They worked concrete cases through the plan and reported faults
they could show. A second review of the plan added the last four rows. Each row
gives the failing case, its severity, the fix now in the design, and the test
or run that covers it. Test names are case files in ``dv/tests/cases/`` and run
under ``make test-all``; those tagged ``ci`` also run under ``make test``.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - At d = 16 (one block per row) or 144 (three), a core finalizing vertex v
       wrote four blocks and overwrote the row of vertex v + 1, finished earlier
       on another core. Sub-banks by block index put every d = 16 row in one
       sub-bank.
     - high
     - Rows are packed in the buffer at their own block count, address (v -
       tile base) x blocks per row + b, sub-bank = address mod 4. Only blocks
       inside the row are written, and padding lanes are written as zero.
     - ``dims_16``, ``dims_144``, ``dims_4000``
   * - At d_in = 16 a new 32x32 tile every 16 cycles overwrote shadow
       registers before their 32-cycle drain ended. An isolated tile at d_in =
       3,712 stayed enabled for d_in + 93 cycles.
     - high
     - Results leave on a per-column bus in completion order with
       post-processing per column and a byte deskew, without shadow registers.
       Tiles start at least 32 cycles apart.
     - ``perf_array_enable`` (d_in 16 and 3,712 with the enable count)
   * - Threshold 8, sampled degree 32, four chunks. Chunk 0 expects no beats and
       retires while chunks 1 to 3 wait for accumulator slots, so issued equals
       retired and the segment was finalized early. With max, a chunk whose only
       input was a skipped zero block lost that zero.
     - high
     - The planned chunk count is recorded when the edges are dealt, and a
       segment is finalized only when the retired count equals it. Partials
       carry skipped-zero and contribution flags into the merge.
     - ``disperse_zero_chunk`` for sum, mean and max; the split slot table
       proof under ``make formal``
   * - Combine first with ReLU: neighbours with combined values +50 and -50
       gave 50 instead of ReLU(0) = 0, and with sum the bias was added once per
       neighbour.
     - high
     - The transform pass requantizes without bias or ReLU. The aggregate pass
       adds the per-channel bias and applies ReLU after aggregation.
     - ``combine_first_relu_bias``
   * - A DECERR on the descriptor fetch, or an error response to the status
       write, stopped the job, and the stop rule then blocked the status write
       or retried it, so no interrupt came or the first error was overwritten.
     - medium
     - The status write is exempt from the stop rule, the error registers keep
       the first error, and a failed fetch or status write skips the status
       record, reports through the registers and raises the interrupt.
     - ``err_desc_fetch``, ``err_status``
   * - An interval of 32n + 17 vertices: the short last tile was combined as a
       full group of 32, writing 15 rows of stale data past the interval.
     - high
     - Every tile handover carries its vertex count, partial groups are masked,
       and nothing past the interval is written.
     - ``interval_32n17`` (memory after the outputs checked unchanged)
   * - A run of 32 column indices starting at offset 0xFE0 of a 4 KiB page
       crossed the page boundary, which AXI forbids. Bursts were split only for
       feature reads.
     - high
     - The memory interface splits every client's read and write bursts at 4 KiB
       boundaries.
     - ``page_boundaries``; the testbench's AXI checker asserts that no burst
       crosses 4 KiB; the memory interface's unit testbench
   * - Cora shape, d_in = 1,440 and d_out = 128: looping over 64-channel output
       blocks kept two column blocks live, and the next block's prefetch
       overwrote one still in use.
     - high
     - The column block is the outer loop and vertex groups the inner loop. A
       weight slot holds one column block and is released after the tile's
       last group. The write-back writes 32-byte half blocks with strobes.
     - ``weights_stream``, ``dataset_cora``
   * - Lane utilization: fills had priority over hits at the window banks, and
       a 1,024-row window cannot hold the source rows of a 4,096-vertex graph.
     - medium
     - Hits win the banks and fills use idle cycles through small per-bank
       buffers. The tag store sustains one lookup per cycle. The test graph
       keeps each vertex's sources within the window's reach.
     - ``perf_lane_utilization`` under ``make perf``, which also reports the
       window hit rate. Meeting the target also took eight accumulator slots
       per core, sixteen split slots and per-core request issue.
   * - Read channel busy: with 3-beat rows, short zero-skipped bursts or a
       bitmap read per edge, 64 IDs held too few beats to cover the latency.
     - medium
     - The target is measured with dense rows of 256 bytes and latency of 100 to
       250 cycles, no bitmap is read with skipping off, and the edge client has
       an ID quota.
     - ``perf_read_busy`` under ``make perf``
   * - A self-loop edge with the self term on: a miss tag without the weight
       could not tell the two contributions apart.
     - low
     - The coefficient travels in the read tag with core, slot and block.
     - ``self_loop``
   * - Combine first, aggregate pass: each sum was saturated to INT8 before the
       bypass added the bias, so a value of 200 with a bias of -100 gave 27
       instead of 100.
     - high
     - The aggregate pass adds the bias in the SIMD finalization after the
       rounding shift and before the only saturation. The bypass writes rows
       unchanged.
     - ``review_combine_first_bias_saturation``
   * - A split max vertex whose last chunk reads only zero-skipped rows: the
       chunk retired at once without passing its zero flag, and the lane gave
       -5 instead of 0. If it also sent an empty partial, it was counted twice.
     - high
     - Every chunk, including one that expects no beats, passes through the
       merge unit with its flags, and only the merge unit reports retirement.
     - ``review_max_zero_chunk``, ``disperse_zero_chunk``
   * - Max aggregation was described as independent of the job order, but
       neighbours (10, 0) and (0, 10) give 20 aggregate first and 10 combine
       first.
     - medium
     - The specification states that the orders are interchangeable only for
       sum and mean, and that for max the order is part of the layer.
     - ``review_max_orders``, ``combine_first_max``
   * - After an error it was undefined whether the failed descriptor would be
       rerun or skipped when the host cleared the error.
     - medium
     - Every job, failed or not, advances the ring head before the interrupt,
       and clearing the error resumes at the advanced head. The same rule holds
       for a fetch error, a status-write error and an abort.
     - ``review_ring_error_feature``, ``review_ring_error_desc_fetch``,
       ``review_ring_error_status``, ``review_ring_error_abort``

Revision 1: storage in RAM and the weight stream
------------------------------------------------

The revision that moved every storage array over 4,096 bits into RAM and
streamed the weights by the beat was reviewed in the same way, by a reviewer who
had no part in it.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - The accumulator RAM is read in the product stage and written two stages
       later. Beats to blocks X, Y, X in consecutive cycles meet the first X
       write in the same cycle as the second X read, which returns undefined
       data, and forwarding only from sums still in the pipeline misses it.
     - high
     - Every sum whose write has not completed before a later read of the
       same word is forwarded, a write in the same cycle included. The RAM
       wrapper's model returns unknown data for a same-word read and write in
       every case.
     - ``gna_simd_core_tb`` tests ``xyx``, ``xyx_max``, ``xx``, ``gaps``,
       ``gaps_max``, ``back_to_back`` (``make unit``), and every top-level case
       under the wrapper's same-word assertion
   * - In a transform pass at d = 64 with one self beat per unit, a slot that
       counts as complete at its last accepted beat is drained before its sum
       is written, and the previous user's sum is sent.
     - high
     - A slot is complete only once its last sum has been written.
     - ``gna_simd_core_tb`` tests ``one_beat_drain``, ``reopen``,
       ``drain_while_accumulate``, and the combine-first cases
   * - The merge buffer, 8,192 bits per split segment, falls under the RAM rule
       without a stated port or hazard rule.
     - medium
     - None needed. The merge buffer was already a two-port RAM with
       forwarding, and its instance now declares the forward to the wrapper.
     - ``disperse_threshold``, ``disperse_zero_chunk``,
       ``review_max_zero_chunk``
   * - At d_in above 2,048 only one weight slot fits, so load and compute
       alternate, and a deeper landing buffer alone leaves Citeseer's layer at
       1.1 to 1.3 million combination cycles against 772,096 cycles of MACs.
     - medium
     - Weight beats are released once the tile's last vertex group has read
       them, so the next column block streams one row behind the array, and the
       landing buffer is a RAM of 256 beats filled by 16-beat bursts.
     - ``perf_weight_stream_citeseer``, ``perf_weight_stream_4096`` (weight
       wait at most 10% of MAC cycles), ``weights_stall``
   * - A per-slot generation count for the window's fill check exceeds 4,096
       bits at any safe width, and a RAM copy cannot serve four fill checks in a
       cycle.
     - medium
     - Control bits kept per entry that need a clear of every entry or several
       accesses per cycle may stay in flip-flops, each listed with its size and
       reason. Data storage never may.
     - The storage section of the specification, ``mut_window_local`` and
       ``mut_window_shared``, and the gather checker's comparison of every
       lookup with a shadow of the retagged tags
   * - Lanes past the row's end are still read from the RAM. At d = 16, 33 of
       the 45 macros of a 32 x 46 tiling hold only isolated lanes.
     - low
     - The two-port wrapper takes one enable per lane group and keeps the read
       and write enables low on every macro that holds only disabled lanes, in
       both copies.
     - The SIMD core checker's assertion that no disabled lane group is
       enabled, ``dims_16``, and ``gna_simd_core_tb`` test ``row_lengths_16``

Code review of the RTL
----------------------

A code review of the RTL and synthesis of each unit alone found the following.
Each row gives the finding, its severity, the fix and the test or run that
covers it.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Finding
     - Severity
     - Fix
     - Covering test or run
   * - Two paths missed 450 MHz on logic alone: the pass configuration and the
       tile queue fed the combination scheduler's row and bitmap addresses
       directly.
     - medium
     - Both are registered ahead of the address adds.
     - ``make synth SYNTH_TOPS=gna_comb`` (layout estimate +4 ps), and every
       combination case
   * - Two stages of the edge sampler missed 450 MHz on logic alone, its 32-bit
       adds built as one ripple chain, and the bitmap cache's lookup missed by
       53 ps.
     - medium
     - The sampler's adds take their halves apart with a carry select, its
       multiply uses smaller partial products, and the bitmap cache retags a
       set one cycle after its miss with a forward to the next lookup.
     - ``make synth SYNTH_TOPS=gna_edge`` (no failing endpoint, worst +147 ps),
       ``sampling_limits``, ``skip_bitmap_retag`` and the edge checker's
       comparison of the delayed retag with an immediate one
   * - The specification did not say which of a read error and a write error
       of the same cycle is reported first, and the write error path was one
       stage shorter, so the write error won.
     - medium
     - The read error is reported first and kept. The memory interface delays
       write errors, and the status write's response with them, by one cycle,
       so that errors taken at the ports in one cycle reach the command unit
       together.
     - ``err_collision`` (the memory model releases a held read error and a
       held write error in one cycle), ``err_status``
   * - The interrupt monitor did not check that irq_o stays low while every
       pending cause is masked.
     - low
     - The monitor follows IRQ_STATUS and IRQ_ENABLE through the APB accesses
       and checks irq_o against them.
     - ``irq_mask``, which masks and unmasks pending causes
   * - The coverage build ran from zero state while the simulator runs from a
       random state.
     - low
     - The coverage build runs every case from a random initial state.
     - ``make coverage``
   * - The two RAM wrappers repeated their macro-shape picker, and the edge
       unit's row-pointer walk and its index and weight streams each carried the
       same reserved-slot tracker.
     - low
     - The shape table and picker live in one package, and one slot tracker
       with its own bound checker serves the row-pointer walk, both beat
       streams and the bitmap cache's fill slots.
     - ``make lint``, ``make synth`` and every top-level case

   * - Eight groups of the whole-top synthesis missed 450 MHz on logic alone:
       the combination scheduler's 40-bit bitmap-base and row-address adds,
       the bypass bitmap address after the buffer coordinator's bank select,
       the weight loader's ring count, the finalization's control into its
       mean multiply, and the pass configuration into the write-back's row
       FIFO and row address.
     - medium
     - The 40-bit adds are split into halves across registers, the bypass
       registers its operands, the loader picks between two counts added in
       parallel, the finalization copies its reciprocal per lane group, and the
       write-back reads its own registered copy of the configuration.
     - ``make synth SYNTH_TOPS=gna_top``, ``address_carries`` (outputs and
       bitmaps across 1 MiB boundaries), and the bound checkers of the
       scheduler and the bypass, which assert each halved sum against the
       whole add
   * - Control nets of high fan-out (stop, pass start, pass configuration and
       the array's flush) left the command unit on one net each and reached
       tens of thousands of registers.
     - medium
     - Every unit but the memory interface takes its pass control from
       registered copies near its loads, two cycles after the command unit
       (per core, per gather bank, per group of four array rows and per
       write-back). The command unit widens its pass and drain guards by that
       latency and holds the unit clock gates open while the copies follow.
       The memory interface keeps the stop undelayed.
     - ``make synth`` and ``make synth SYNTH_TOPS=gna_top``, the top checker's
       comparison of all copies with the delayed control, and the ``ctrl_*``
       cases (aborts in the first cycles of a job and each pass, back-to-back
       and tiny jobs, idle gaps)
   * - ``make elab`` warned SV-258 on 99 registers, of which it printed 20,
       and none was traced to its cause.
     - low
     - Every warned register is listed and traced to the clock-gate enable it
       reaches, and the run fails on one that reaches none. The class is
       harmless because the integrated clock gate latches its enable.
     - ``make elab-gates`` (in ``make ci``) and ``make gl``
   * - The block issued up to four new addresses after an AXI error response
       and one after an ABORT write, against the specification's rule that no
       new address follows the stop.
     - high
     - The memory interface halts new addresses for 12 cycles from the cycle
       an error response arrives, within which the command unit's stop takes
       over. The specification now states that an address can still follow an
       ABORT write by one cycle.
     - ``ctrl_stop_reads``, ``ctrl_stop_write_error``, ``ctrl_stop_writes``,
       the memory unit bench's error phase, and the top checker's assertion
       that a stop follows every read error within the halt
   * - The weight client could hold more than its 16 read IDs, because a
       request that crossed a 4 KiB page was split into two bursts and the
       scale and bias reads ran outside the count.
     - low
     - Bursts stop at the page end, and one count covers weight, scale and
       bias bursts.
     - ``review_weight_pages_quota`` and a testbench monitor, on in every
       case, that fails when over 16 reads of the weight client's arrays are
       outstanding
   * - The array feed's underrun flag checked readiness only at the take, so a
       fill written in the cycle of its RAM read would go unflagged.
     - low
     - The flag also checks readiness at each block read.
     - ``dims_80``, ``review_skew_weight_waits`` and the feed checker's
       ``prefetch_in_time`` assertion

Array hold on weight waits
--------------------------

The array's drain and refill on every weight wait kept its enable on for
several thousand cycles past its MAC cycles plus 64 per tile (19,171 against
16,640 in ``weights_stall``). The whole array now holds while it waits, with
the scheduler's output delayed three cycles so that the hold reaches every
processing element through registered copies in the same cycle. A reviewer who
had no part in the change worked stops, holds and tile edges through it. Each
row gives the finding, its severity, the fix and the test or run that covers it.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Finding
     - Severity
     - Fix
     - Covering test or run
   * - The array drained and refilled on every weight wait in the middle of a
       vertex group, so ARRAY_CYCLES exceeded the limit whenever the weight
       stream fell behind, also after throttled reads and around errors and
       aborts.
     - medium
     - The whole array, its feed, its result buses and the parameter reads
       hold for each wait cycle and resume without a refill. The test runner
       checks the limit after every batch of every case.
     - ``weights_stall``, ``weights_throttled``, ``weights_error_wait``,
       ``weights_abort_wait``, ``perf_array_enable``, and the hold checkers of
       the processing elements, the feed and the deskew
   * - A stop in the first two cycles of a weight wait, before the hold has
       reached the array, also discards the steps between the feed and element
       (0, 0), so MAC_CYCLES ended below the figure that the specification gave
       for a stop during a wait.
     - low
     - The specification gives MAC_CYCLES for a stop in the first, the second
       and a later cycle of a wait. The data and the drain were right.
     - ``review_hold_stop_wait_start``, ``review_hold_abort_window``
   * - Holds of one cycle, holds back to back, holds at a group's first step,
       at a column-block switch and during the feed's early bank reads, holds
       closer together than the lanes' eight stages, and a reset while held
       were worked through and showed no fault.
     - none
     - None needed.
     - ``review_hold_short_waits``, ``review_hold_group_edges``,
       ``review_hold_d16``, ``review_hold_reset_wait``, ``review_hold_random``
   * - After a stop during a weight wait, copies of the array hold could stay
       set when the unit's clock stopped, and a parameter mark in flight made
       one more read of the parameter RAM after the stop.
     - low
     - The flush clears the hold tree and the marks, and no parameter is read
       in a flush cycle. The copies at the loads clear in the second cycle of
       the stop, while the clock gate is still held open.
     - ``weights_stop_mark``, ``weights_abort_wait``, ``weights_error_wait``,
       and the hold checker's flush assertions

Record stores in RAM
--------------------

The scheduler's record slots and the edge unit's bitmap cache line state were
moved out of flip-flops: the scheduler's records into two-port RAMs with a
forward of the write in flight, and the bitmap cache's fill marks onto its fill
slots, so that each set keeps only a valid bit, a pending bit and its tag. A
reviewer who had no part in the change read both pipelines against the storage
list and worked the cases below through them. Each row gives the finding, its
severity, the fix and the test or run that covers it.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Finding
     - Severity
     - Fix
     - Covering test or run
   * - With skipping off, every resolved entry reads the bitmap cache's tag
       store although no lookup uses it (1,043 reads in ``agg_sum_plain``).
     - low
     - The tag read is enabled only for entries that are looked up.
     - The bitmap cache checker's ``tag_read_for_lookup``, which fired 1,043
       times in ``agg_sum_plain`` with the old read enable
   * - The intake reads the count copy of the record store for the first edge
       of chunks 1 to 3 of a split record and discards the data, enabling five
       macros each time (708 reads in ``review_store_sched_abort_reuse``).
     - low
     - The intake skips the read for a chunk's first edge.
     - The scheduler checker's ``count_read_used``, which fired 708 times in
       ``review_store_sched_abort_reuse`` with the old read enable
   * - In both stores: the same word written and read in one cycle, writes in
       consecutive cycles, a read in the cycle after a write, slots released
       and taken again at once, pass starts and aborts with writes in flight,
       fills returning for retagged sets, one stage held while the other
       moves, and the first cycles after reset showed no fault.
     - none
     - None needed.
     - ``review_store_bitmap_retag_wait``, ``review_store_sched_abort_reuse``,
       ``store_bitmap_*``, ``store_sched_*``

Revision 2: the subgraph engine
-------------------------------

The plan of the subgraph engine was reviewed before design work by a reviewer
who had no part in it, who worked the target batch, the table's emptying and
the bit-exact claim through the plan. Each row gives the finding, its severity,
the fix now in the design and the test or run that covers it. Cases named
``sg_*`` run on the subgraph testbench and ``sys_*`` on the system testbench,
both under ``make test-all``.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Finding
     - Severity
     - Fix
     - Covering test or run
   * - S1. A target batch of 256 seeds with fanouts 16 and 8 on a power-law
       graph of 65,536 vertices and average degree 16 reaches about 22,000
       local IDs, more than the 16,384 a batch can hold, so it would stop
       with a capacity error and the limit-use figure could not be taken.
     - high
     - The target batch has 128 seeds on a Chung-Lu graph fixed in the
       specification (about 12,000 local IDs), and the latency batch 64.
     - ``sg_perf_limit_use``, which requires the batch to complete without
       error and reports its local IDs
   * - S2. With one epoch per bucket and one RAM per way, a batch that writes
       a new key into way 0 of a stale bucket marks the whole bucket current,
       so an old key left in way 1 hits with the old batch's local ID. After
       reset the RAMs can hold contents that look current. A sweep before
       every batch costs 1,024 cycles, which the descriptor and seed reads do
       not hide.
     - high
     - Every entry carries its own epoch, and a bucket is written whole. A
       sweep runs after every reset and after the batch that takes epoch 15,
       lookups wait for it, and no stop or abort cuts it short.
     - The table's unit tests (a stale way beside a current one, epoch wrap,
       random start state), ``sg_back_to_back_shared``, ``sg_epochs``,
       ``sg_reset_traffic`` and the table proof in ``make formal``
   * - S3. The bit-exact claim fails when the host picks each layer's job
       order by bytes moved, because the full graph and the mini-batch can
       then round in different orders. Fanouts that are not powers of two had
       no stratum rule shared with the GNN engine.
     - high
     - Both sides run each layer in the same order. One sampler module with
       stratum bounds floor(s deg / K) for every K from 1 to 32, by a
       reciprocal multiply, serves gna_edge and the subgraph fetch, and
       SAMPLE_LIMIT takes every value from 1 to 32.
     - ``sys_*`` in both job orders with fanouts 25 and 10,
       ``sampling_limit_3``, ``sampling_limit_10``, ``sampling_limit_25`` and
       the sampler's unit testbench
   * - M1. Row pointers need C + 1 entries when the batch reaches its vertex
       capacity C, and a full last beat writes past an array's end (a
       capacity of 17 entries would write bytes 68 to 127).
     - low
     - The row-pointer capacity is C + 1, and the last beat of every array
       carries strobes on its own bytes only.
     - ``sg_capacity_vertex`` (C reached exactly, and exceeded by one), with
       the memory image compared past every array's end in every case
   * - M2. The fetch's return buffer had no size, and extracting the weights
       through the index path halved the rate of graphs bound by the table.
     - low
     - The buffer holds 192 beats, 48 reads of 4 beats at the fetch's reset
       quota, reserved before each read. Indices and weights are extracted by
       two streams, one entry each per cycle.
     - ``sg_perf_limit_use`` and ``sg_perf_table_bound``, which reports
       lookups per cycle
   * - M3. The write traffic was put at under 0.1 beat per cycle, where
       weights make it about 0.13.
     - low
     - The figure is corrected in the specification's budget.
     - None needed.
