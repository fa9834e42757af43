Measured results
================

Each figure in this document names the make target that measured it, and you
can repeat it with that target.

The performance figures come from simulation. The top-level testbench drives
the block through its APB port and answers its AXI port from a memory model
with random latency, out-of-order and interleaved returns, back-pressure and
injected SLVERR and DECERR. Each case generates a graph and its jobs, runs them
and compares the whole memory image with the reference model's prediction, so
a write outside the outputs also fails. The performance targets are measured by
``make test`` (and by ``make perf`` alone) from the block's own counters,
cross-checked against the testbench's count at the ports. A missed target fails
the case. The README lists each target with its measured figure and its case.

The timing and area figures come from synthesis and layout of each unit at the
ASAP7 slow and fast corners, and equivalence checks prove the netlists equal
to the RTL. ``tools/README.rst`` names the tool that runs each step.

Performance runs
----------------

The lane-utilization graph has 4,096 vertices with power-law degrees (average
8, maximum 64 times the average) and 256-byte rows, numbered so that each
vertex's sources lie within 512 vertices of it, as a graph partitioner would
place them, so that the 1,024-row window holds them. The read-busy graph has
16,384 vertices with random sources, dense 256-byte rows and a read latency
uniform in 100 to 250 cycles, so nearly every request misses the window. The
feature-bytes run zeroes half of the 64-byte blocks at random and compares the
same job with and without skipping.

The two weight-stream runs have a read latency uniform in 100 to 250 cycles.
While the weights stream, the testbench counts 0.285 and 0.278 weight beats per
cycle at the ports over the span of the weight reads, and the combination
engine is busy for 1.85 and 1.88 times its MAC cycles, because it also counts
the weight loads before the first tile is full. A second batch of each run
leaves the weight client one read ID, and there WEIGHT_WAIT must count the
array's waits, which it does (3.8 times the MAC cycles in both).

The array-enable limit is checked after every batch of every case, not only in
the performance runs, against the reference model's count of 32x32 tiles. While
the array waits for a weight row in the middle of a vertex group, the whole
array holds and is not enabled, so the runs whose weight reads are throttled
(``weights_stall``, ``weights_throttled``, the second batch of each
weight-stream run) and those that stop or abort during a wait
(``weights_error_wait``, ``weights_abort_wait``) all keep within it.

Dataset runs
------------

Every case reports its aggregation and combination cycle split. The three
dataset shapes run over the whole graph in both job orders under ``make
datasets``, with ReLU and the self term, bit for bit against the model.

.. csv-table::
   :header-rows: 1
   :delim: |

   Graph | Order | Aggregation cycles | Combination cycles
   IMDB-BIN (2,647 vertices, 28,624 edges, d = 144, d_out = 64, mean) | aggregate first | 52,126 | 24,517
   | combine first | 42,319 | 26,903
   Cora (2,708 vertices, 10,556 edges, d = 1,440, d_out = 128, sum) | aggregate first | 481,948 | 497,613
   | combine first | 489,832 | 500,495
   Citeseer (3,327 vertices, 9,104 edges, d = 3,712, d_out = 64, sum) | aggregate first | 1,053,727 | 1,061,248
   | combine first | 777,991 | 780,963

The two engines overlap, so the figures are not additive. Weights now stream
one row behind the array, so Citeseer's layer, which alternated weight loads
and compute before (1,773,947 combination cycles aggregate first), is bound by
aggregation. Cora's layer (d_in = 1,440, d_out = 128) is bound by combination,
and the aggregation engine waits for free buffer banks.

Synthesis
---------

``make synth`` synthesizes each unit alone at the ASAP7 slow corner against
``syn/gna_top.sdc``, and ``make synth SYNTH_TOPS=gna_top`` synthesizes the
whole top with each unit kept apart. The constraints time every port against a
port clock that stands for the neighbouring units' registers. Synthesis gives
it and the core clock the same latency, so the ports see the registers' own
clock edge. The estimate is the synthesis tool's estimate of the layout, with
buffer trees. The unrepaired worst slack is of the netlist as it stands,
without the buffers that layout adds to nets of high fan-out.

.. csv-table::
   :header-rows: 1
   :delim: |

   Top | Cells | Registers | Cell area (um2) | Macros | Macro area (um2) | Estimate slack (ps) | Worst slack, unrepaired (ps) | Failing endpoints, unrepaired
   gna_cmd | 12,555 | 3,231 | 1,758 | 0 | 0 | 0 | +34 | 0
   gna_mem | 26,810 | 6,789 | 3,710 | 28 | 2,601 | +14 | +33 | 0
   gna_edge | 56,646 | 15,052 | 8,416 | 68 | 9,460 | +144 | -60 | 3
   gna_sched | 41,756 | 9,942 | 5,982 | 4 | 1,101 | 0 | +44 | 0
   gna_gather | 88,344 | 20,756 | 12,735 | 112 | 100,822 | +15 | -1,429 | 51
   gna_simd | 620,181 | 98,887 | 87,837 | 440 | 40,963 | -22 | -1,148 | 9,179
   gna_abc | 20,704 | 4,785 | 3,160 | 32 | 88,060 | +68 | -143 | 240
   gna_comb | 680,500 | 138,212 | 99,774 | 155 | 62,316 | +72 | -53 | 16
   gna_top | 1,536,914 | 297,031 | 222,167 | 839 | 305,323 | +77 | -1,357 | 10,969

The whole top and every unit but gna_simd meet the 2,222 ps clock in the
estimate. gna_simd alone misses it by 22 ps (1.0%), in the mean multiply of
the finalization's requantization lanes. That module's own layout meets setup
at the slow corner by 42.8 ps (see Layout), and the whole-top run meets the
estimate, so the miss is listed under the README's known issues and the RTL is
unchanged.

Every unit but the memory interface takes the pass start, stop and pass
configuration through registered copies near its loads, two cycles after the
command unit. What still fails unrepaired is the fan-out of nets that layout
buffers. These are the accumulator RAMs' address and enable nets in gna_simd,
the window's address and reservation paths in gna_gather, and the write port
of the bank RAMs in gna_abc. The groups that miss on logic alone are listed
under the known issues.

Layout
------

``make pnr`` synthesizes each unit of ``PNR_UNITS``, lays it out with the
router under the stock OpenROAD flow scripts from one ``syn/pnr/config.mk`` and
the same ``syn/gna_top.sdc``, and checks the flow's reports. A layout passes
with every net routed, no router DRC violation and no negative setup or hold
slack at the slow (WC) and fast (BC) corners at 450 MHz, with minimum and
maximum delays on every port. The block is far larger than one layout, so it
is laid out unit by unit at full size. gna_simd and gna_comb, of over 600,000
cells each, are laid out by their modules at their shipped parameters.

Clock latency
~~~~~~~~~~~~~

The neighbouring units' registers hang on the same balanced clock tree, so the
constraints time each port against a port clock whose latency is the unit's
own clock-tree insertion delay, and the core clock carries the same latency as
ideal latency until its tree is built. Each unit's figure is in
``syn/pnr/config.mk`` with the run that gave it. It is the least insertion
delay at the register clock pins over both corners (always at BC) that a
previous layout of the unit measured. The tree shifts by a few ps when the
figure changes, so the release check fails a layout whose figure is above the
insertion delay that it measures itself. If a unit's figure was too high, you
lay the unit out again at the measured one. Beyond that latency, port delays
are 0.35 of the period at most and 40 ps at least on inputs.

Layouts that pass
~~~~~~~~~~~~~~~~~

Slacks and insertion delays are in ps, measured by ``make pnr`` on the current
design. The insertion delay is the least at BC.

.. csv-table::
   :header-rows: 1
   :delim: |

   Layout | Cells, synthesis | Cells, layout | Macros | Die (um2) | Setup WC | Setup BC | Hold BC | Hold WC | Insertion | Latency | DRC | Unrouted
   gna_cmd | 12,555 | 22,276 | 0 | 4,007 | 132.7 | 385.1 | 8.4 | 32.7 | 75.0 | 74 | 0 | 0
   gna_mem | 26,810 | 62,010 | 28 | 24,004 | 247.7 | 433.3 | 7.0 | 49.8 | 108.0 | 96 | 0 | 0
   gna_abc | 20,704 | 76,089 | 32 | 157,384 | 235.6 | 442.7 | 6.7 | 61.9 | 199.4 | 196 | 0 | 0
   gna_simd_core | 70,006 | 125,899 | 90 | 44,189 | 487.8 | 903.7 | 7.0 | 42.5 | 153.1 | 141 | 0 | 0
   gna_simd_merge | 46,161 | 98,101 | 32 | 32,340 | 123.7 | 372.6 | 6.5 | 43.5 | 142.6 | 120 | 0 | 0
   gna_simd_final | 270,540 | 394,126 | 0 | 99,504 | 42.8 | 346.9 | 5.4 | 36.9 | 226.0 | 224 | 0 | 0
   gna_simd_requant | 4,540 | 5,791 | 0 | 1,879 | 66.8 | 353.6 | 8.8 | 24.6 | 45.7 | 45 | 0 | 0
   gna_simd_bias | 6,247 | 25,059 | 48 | 13,893 | 780.9 | 1,041.7 | 6.3 | 75.8 | 99.1 | 89 | 0 | 0
   gna_comb_array | 442,649 | 558,186 | 0 | 158,416 | 28.4 | 419.2 | 4.9 | 41.5 | 252.7 | 209 | 0 | 0
   gna_comb_skew | 83,953 | 137,456 | 24 | 40,179 | 540.9 | 942.6 | 7.6 | 40.2 | 139.7 | 137 | 0 | 0
   gna_comb_hold | 437 | 954 | 0 | 310 | 1,159.0 | 1,265.0 | 9.1 | 36.4 | 41.0 | 38 | 0 | 0
   gna_comb_deskew | 14,519 | 24,141 | 0 | 5,891 | 541.9 | 582.5 | 8.7 | 28.3 | 80.4 | 75 | 0 | 0
   gna_comb_param | 6,985 | 22,189 | 64 | 15,784 | 745.4 | 1,051.4 | 8.1 | 28.8 | 96.5 | 89 | 0 | 0
   gna_comb_out | 25,231 | 59,770 | 33 | 25,318 | 163.9 | 386.9 | 7.3 | 32.9 | 105.9 | 100 | 0 | 0
   gna_comb_lane | 3,455 | 4,868 | 0 | 1,528 | 409.8 | 1,136.8 | 9.2 | 23.5 | 46.7 | 46 | 0 | 0
   gna_comb_bypass | 2,919 | 4,955 | 0 | 1,520 | 118.6 | 385.8 | 9.8 | 19.3 | 47.4 | 44 | 0 | 0
   gna_comb_sched | 2,767 | 4,325 | 0 | 1,566 | 127.0 | 379.4 | 10.2 | 19.0 | 45.2 | 44 | 0 | 0
   gna_comb_loader | 2,439 | 3,662 | 0 | 1,324 | 180.4 | 402.0 | 9.8 | 17.6 | 44.8 | 43 | 0 | 0
   gna_comb_fetch | 491 | 794 | 0 | 475 | 278.0 | 455.6 | 10.2 | 19.5 | 34.6 | 31 | 0 | 0
   gna_comb_pe | 425 | 738 | 0 | 443 | 306.8 | 518.8 | 9.1 | 26.8 | 33.2 | 32 | 0 | 0

These 20 layouts pass. gna_simd_final holds the finalization's reciprocal
table, arbiter and 64 requantization lanes, and gna_comb_array the 1,024
processing elements. The array's latency comes from its previous layout
(209.9 ps), whose tree was shorter than that of this one.

Layouts that miss
~~~~~~~~~~~~~~~~~

Four layouts miss after two attempts each. Every miss is router DRC violations
at the pins of the 128x64 register-file macro, where an M5 track crosses an M4
pin and the router climbs to M5 in the narrow strip at the macro's edge. A
step after macro placement (``syn/pnr/macro_align.tcl``) moves each macro by
under half an M5 pitch so that its pins lie between the tracks. It cleared
gna_comb_out and most of gna_gather, and was not tried on gna_sched and
gna_edge. The best figures are as follows.

.. csv-table::
   :header-rows: 1
   :delim: |

   Layout | Attempts | Best result
   gna_sched | utilization 45 and halo 5, then halo 10 | 380 DRC violations at one register file; a run at a latency above its insertion delay was clean, with setup +615.7 and hold +9.5
   gna_edge | halo 5, then halo 10 | 2,109 DRC violations; setup +204.8 and hold +10.0 after global routing
   gna_gather | halo 5, then macros aligned | 11 DRC violations; setup +112.6 and hold +9.9 after global routing
   gna_comb_wbuf | macros aligned, then also halo 10 | 3 DRC violations, one a short; setup +85.0 and hold +10.0 after global routing

Under the constraints before this release, which timed the ports against the
ideal clock, gna_gather alone needed about 55,000 hold buffers and gna_abc
missed hold by 444 ps. gna_abc now passes, and the four misses are routing
faults at macro pins, not timing.

Buses between units
-------------------

The glue of the units, that is the top modules of gna_simd, gna_comb and
gna_top with their clock gates, reset synchronizer, pass-control copies and
wiring, is not laid out, and neither is the units' floorplan at the top. The
table counts the signals that the synthesized top (``make synth
SYNTH_TOPS=gna_top``) connects from one unit to another, so constant and
unused bits are left out.

.. csv-table::
   :header-rows: 1
   :delim: |

   From | To | Signals
   gna_cmd | gna_mem, gna_edge, gna_sched, gna_gather, gna_simd, gna_abc, gna_comb | 277, 293, 104, 69, 556, 8, 291
   gna_mem | gna_cmd, gna_edge, gna_gather, gna_comb | 576, 526, 546, 537
   gna_edge | gna_cmd, gna_mem, gna_sched | 44, 46, 113
   gna_sched | gna_cmd, gna_edge, gna_gather, gna_simd, gna_abc | 1, 1, 53, 53, 45
   gna_gather | gna_cmd, gna_mem, gna_sched, gna_simd | 3, 67, 1, 2,136
   gna_simd | gna_cmd, gna_sched, gna_abc | 6, 23, 2,064
   gna_abc | gna_cmd, gna_sched, gna_comb | 1, 2, 557
   gna_comb | gna_cmd, gna_mem, gna_abc | 5, 612, 14

Equivalence and gate level
--------------------------

``make eqcheck`` proves each laid-out unit's synthesized and routed netlists
equal to its RTL, with the RAM macros compared at their pins and registers
matched freely (``tools/README.rst`` says what a proof claims). Both netlists
of each of the 20 passing layouts above are proven equivalent, 40 proofs, the
longest 189 s (the routed gna_comb_array). The synthesized netlists of the
four units whose layouts miss, gna_sched, gna_edge, gna_gather and
gna_comb_wbuf, are proven equivalent as well (``make eqcheck`` with
``EQ_NETLISTS`` naming the synthesized netlist alone).

``make eqcheck-glue`` proves the top modules of gna_simd, gna_comb and gna_top
equal to their RTL with their modules as black boxes compared at their pins,
so that the clock gates, the pass-control copies, the array's hold copies and
the wiring between modules are proven. Each module is proven on its own by
``make eqcheck``. The glue is proven as synthesized, since it is not laid out.
All three proofs are equivalent, in about two seconds each, and a clock-gate
enable swapped or a control copy inverted in a copy of each glue netlist was
found not equivalent. The whole gna_simd in one proof, which ran out of time
before, was not run again.

``make gl`` runs ``dims_16`` on the synthesized netlist of the whole top
(``make synth SYNTH_TOPS=gna_top``) from X, with the platform's cell models
and behavioural models of the macros. It passes with the same memory image,
counters and cycle counts as the RTL, and every control output (each VALID and
READY, pready_o, pslverr_o and irq_o) is known in all 2,731 cycles after
reset. It runs without timing and on one case.

Verification
------------

``make coverage`` measured 99.8% of the RTL's lines (3,661 of 3,668) and 99.4%
of its branches (1,243 of 1,250), every case from a random initial state, with
44 of the 50 testbench cover bins hit. ``make formal`` proves the buffer
coordinator, the split slot table and the read ID pool at small sizes, and the
array feed's group spacing, early reads and prefetch through the array hold
with the combination scheduler, its fetch and the hold module at the shipped
array size and at 8 rows (k-induction, complete), in about 70 s. All 30 rows
of ``make mutants`` are killed, proven equivalent or waived with a reason.
``make test-all`` passes all 110 cases.

The testbench checks the array-enable limit after every batch of every case,
and the interrupt monitor predicts IRQ_STATUS from the status writes, fetch
errors and register writes that it sees at the ports and checks irq_o in every
cycle under every mask. The array hold was reviewed by a reviewer who had no
part in it (see ``doc/design_review.rst``). The test plan is in
``doc/verification.rst``.
