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
  reset) and APB, and an interrupt monitor that follows the APB accesses to
  IRQ_STATUS and IRQ_ENABLE and checks irq_o against IRQ_STATUS & IRQ_ENABLE;
* a read-ID monitor for the weight client: each case names the arrays that the
  client reads (the weight matrix, the scales and, in an aggregate-first job,
  the biases), and a run fails when more than 16 reads of them are outstanding;
* an APB host and a script interpreter, so that each case is a generated
  script of register accesses, waits, resets and memory checks;
* knobs that write ABORT a set number of cycles after the first read of an
  address range is issued or after the first error response, and that hold the
  next read burst touching a chosen beat for a fixed latency;
* checks, switched on by a case, that no new address other than the status
  record follows a job's error or abort, that no read or write is open when a
  status record is issued, and that irq_o rose as often as the model predicts;
* a cycle watchdog that ends a hung run as a failure.

The top-level checker compares every unit's copy of the pass start and stop
with the command unit's, two cycles later, so a unit clock gate that closes too
early fails a case. It also checks that a pass and a drain last until the units
have seen their start and stop.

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

Unit testbenches
----------------

``make unit`` runs three unit testbenches. ``dv/unit/mem/`` drives the memory
interface at its client and AXI ports. ``dv/unit/fifo/`` drives random pushes,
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

Test plan
---------

Cases are the JSON files in ``dv/tests/cases/``. ``make test`` runs those
tagged ``ci``, and ``make test-all`` runs all of them.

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
       combination scheduler's and the bypass's halved address adds carry)
   * - Weight streaming and combination back-pressure
     - ``weights_stream``, ``weights_stall``, ``cov_comb_bound``,
       ``cov_comb_backlog``, ``review_weight_pages_quota``,
       ``review_weight_land_full``, ``review_skew_weight_waits``
   * - Disperse mode and the split slot table
     - ``disperse_threshold``, ``disperse_zero_chunk``,
       ``review_max_zero_chunk``
   * - Zero skipping and bitmaps
     - ``skip_bitmaps``, ``skip_chain``, ``combine_first_skip``,
       ``skip_bitmap_retag`` (bitmap lookups that return to a cache set
       one cycle after its miss)
   * - Combine-first order
     - ``combine_first_relu_bias``, ``combine_first_max``,
       ``review_combine_first_bias_saturation``, ``review_max_orders``
   * - Ring, registers and arbitration
     - ``chain_ring``, ``cov_ring_control``, ``cov_quota_share_min``,
       ``cov_quota_share_max``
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
       ``review_abort_writeback_full``
   * - Pass start, stop and abort timing
     - ``ctrl_abort_fetch``, ``ctrl_abort_pass``, ``ctrl_abort_combine_first``,
       ``ctrl_abort_after_error``, ``ctrl_enable_abort``
   * - Errors at the edges of a pass, and no address after the stop
     - ``ctrl_error_edges``, ``ctrl_stop_writes``, ``ctrl_stop_write_error``,
       ``ctrl_stop_reads``
   * - Jobs back to back, tiny jobs and idle gaps
     - ``ctrl_ring_back_to_back``, ``ctrl_tiny_jobs``, ``ctrl_idle_gaps``
   * - Interrupt mask and clear
     - ``irq_mask``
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
     - ``perf_lane_utilization``, ``perf_read_busy``, ``perf_feature_bytes``,
       ``perf_array_enable`` (``make test`` and ``make perf``)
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
(3,604 of 3,611) and 99.4% of branches (1,223 of 1,230), with 11 points
excluded by 8 rules. Of the testbench's 45 cover points and bins, 39 were hit. The six
missed ones are the multi-beat write bursts and EXOKAY responses described
above.

Formal proofs
-------------

``make formal`` runs SymbiYosys on four parts, each property also written as a
concurrent assertion in the unit's bound checker:

* the buffer coordinator with 16-block banks: a bank is written only while
  filling and read only while draining, never both in one cycle, and never two
  banks draining (k-induction, complete);
* the split slot table: the retired count never exceeds the planned count, a
  segment is finalized only when they are equal and exactly once, and a slot is
  reused only after its final (k-induction at depth 12, complete, with four and
  with eight slots), with a cover task;
* the read ID pool with four IDs: an ID is never handed out while it is in
  flight, the pool's outstanding count equals the IDs in flight, and an ID is
  offered exactly when one is free (PDR, complete). The harness assumes what
  the memory interface's checker asserts, that only IDs in flight return.
* the array feed, that is the combination scheduler, its fetch and the skew
  buffers together: vertex groups reach the feed at least Dim cycles apart, a
  row read early from its RAM bank is not refilled before it takes its block,
  no row is read or takes a block before its fill, and each bank serves one row
  in a cycle, the early read in a cycle when its bank is free (k-induction,
  complete, at the shipped Dim of 32 and at 8), with two cover tasks.

The feed proof runs at the shipped Dim of 32 because an early read needs two
rows of one bank to take a block in the same cycle. With rows on the
16-feature grid this happens only in arrays of 18 rows or more, so the run at
Dim 8 holds no early read. Invariants on the registers of the three units make
the properties inductive, so a change to those registers needs a change to the
harness. The harness assumes only what the command unit, the loader and the ABC
guarantee, and the engine's checker asserts each of these in simulation: rows
of 16 to 4,096 features in steps of 16 with the blocks per row derived from
them, 1 to 32 column blocks, tiles of at least one vertex, and a configuration
that changes only while the engine is idle or flushed. The cover tasks reach
groups exactly Dim cycles apart and an early read, each in a pass of two
groups.

Storage list
------------

The storage rule of the interface specification puts every array over 4,096
bits into RAM. The table lists each array over 4,096 bits that the RTL held in
flip-flops before the rule was applied, with its size in bits at ``gna_top``'s
default parameters and where it is held now. A FIFO's size is its depth times
its width. The list was made by elaborating ``gna_top`` and counting the
flip-flop bits of each named array and of each memory inferred outside the RAM
wrappers.

.. list-table::
   :header-rows: 1
   :widths: 16 24 22 16 22

   * - Unit
     - File
     - Array
     - Bits before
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
   * - Memory interface, scheduler, command unit, buffer coordinator
     - ``rtl/mem/``, ``rtl/sched/``, ``rtl/cmd/``, ``rtl/abc/``
     - None
     - 0
     - No change needed
   * - Combination weight buffer
     - ``rtl/comb/gna_comb_wbuf.sv``
     - ``u_stage``, 32 x 524
     - 16,768
     - Replaced by the landing buffer, a RAM of 256 x 527
   * - Combination array
     - ``rtl/comb/gna_comb_skew.sv``
     - ``next_q``, 32 x 512
     - 16,384
     - RAM, two 16 x 512 two-port RAMs by row parity. Row 0's next block and
       two 512-bit stage registers stay in flip-flops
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

Two groups sit at or near the limit and stay in flip-flops. The gather tag
store's valid and written bits, ``valid_q`` and ``written_q`` in
``rtl/gather/gna_gather_tags.sv``, are 4,096 bits each, one bit per window
block. The scheduler's record slot fields in
``rtl/sched/gna_sched_intake.sv`` total 6,096 bits over eight slots, in eight
separate arrays of at most 3,072 bits.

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

Mutants
-------

``dv/mutants/`` holds 30 deliberate test bugs, one-line faults applied to
copies of the RTL and run against the case that catches each one (``make
mutants``). 27 are killed by a case, one is proven equivalent by eqy, and two
are waived as equivalent with a written reason. See its README.
