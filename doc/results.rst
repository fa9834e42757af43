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
16, maximum 64 times the average) and 256-byte rows, numbered so that each
vertex's sources lie within 512 vertices of it, as a graph partitioner would
place them, so that the 1,024-row window holds them. The job sums with the self
term at SAMPLE_LIMIT 32, THRESHOLD 8 and D_OUT 32, with a read latency uniform
in 100 to 250 cycles. The read-busy graph has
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
the performance runs. The limit is the reference model's MAC cycles plus 64 for
each 32x32 tile that the model counts, and MAC_CYCLES must equal the model's
count in every batch whose jobs ran in full. While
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
   gna_cmd | 12,534 | 3,230 | 1,756 | 0 | 0 | 0 | +6 | 0
   gna_mem | 26,216 | 6,805 | 3,674 | 28 | 2,601 | +3 | -66 | 1
   gna_edge | 60,703 | 15,728 | 9,020 | 68 | 9,460 | +78 | -106 | 30
   gna_sched | 18,626 | 4,556 | 2,609 | 16 | 2,090 | +28 | +127 | 0
   gna_gather | 88,344 | 20,756 | 12,735 | 112 | 100,822 | +15 | -1,429 | 51
   gna_simd | 617,342 | 99,907 | 87,548 | 440 | 40,963 | +16 | -1,844 | 9,636
   gna_abc | 20,704 | 4,785 | 3,160 | 32 | 88,060 | +68 | -143 | 240
   gna_comb | 680,742 | 138,214 | 99,885 | 155 | 62,316 | +29 | -84 | 84
   gna_top | 1,523,847 | 293,412 | 220,109 | 851 | 306,312 | +87 | -1,734 | 9,735

Every unit and the whole top meet the 2,222 ps clock in the estimate. A group
of failing endpoints misses on logic alone when its worst slack is below the
delay of its nets over the slew limit (``setup_groups.txt``), and no unit
synthesized alone has such a group. The whole top, synthesized again with the
shared sampler, the memory interface's reader list and the command unit's
shared modules, has one: the finalization's scale register into a lane's
requantization product (12.2 ps, no slow nets). Such groups change from run to
run of the whole top with small changes elsewhere (the release 1.1 run had
four, of up to 60.7 ps). The layout of gna_simd_final meets setup at the slow
corner by 79.4 ps. Each finalization lane keeps its own copy of the mean
reciprocal, so the mean multiply, which missed by 145 ps on logic alone in
release 1.0, now misses only within the delay of its nets over the slew limit.
The memory interface's one failing endpoint alone is its reset port into the
write-back buffer, behind 550 ps of slow nets, and its layout meets setup by
323.2 ps.

Every unit but the memory interface takes the pass start, stop and pass
configuration through registered copies near its loads, two cycles after the
command unit. What still fails unrepaired is the fan-out of nets that layout
buffers. These are the accumulator RAMs' address and enable nets in gna_simd,
the window's address and reservation paths in gna_gather, and the write port
of the bank RAMs in gna_abc.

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
   gna_cmd | 12,534 | 22,021 | 0 | 4,003 | 63.2 | 361.9 | 6.1 | 27.1 | 72.0 | 63 | 0 | 0
   gna_mem | 26,216 | 60,764 | 28 | 23,878 | 323.2 | 488.3 | 8.3 | 34.8 | 98.8 | 96 | 0 | 0
   gna_abc | 20,704 | 76,089 | 32 | 157,384 | 235.6 | 442.7 | 6.7 | 61.9 | 199.4 | 196 | 0 | 0
   gna_sched | 18,626 | 36,015 | 16 | 11,874 | 596.9 | 1,047.4 | 21.0 | 38.8 | 89.9 | 71 | 0 | 0
   gna_edge | 60,703 | 126,183 | 68 | 45,107 | 213.3 | 948.4 | 15.6 | 59.0 | 139.5 | 120 | 0 | 0
   gna_gather | 88,344 | 194,445 | 112 | 168,991 | 83.4 | 386.4 | 6.6 | 78.5 | 262.1 | 226 | 0 | 0
   gna_simd_core | 70,006 | 125,899 | 90 | 44,189 | 487.8 | 903.7 | 7.0 | 42.5 | 153.1 | 141 | 0 | 0
   gna_simd_merge | 46,161 | 98,101 | 32 | 32,340 | 123.7 | 372.6 | 6.5 | 43.5 | 142.6 | 120 | 0 | 0
   gna_simd_final | 276,070 | 398,464 | 0 | 101,027 | 79.4 | 379.3 | 4.7 | 29.4 | 214.8 | 181 | 0 | 0
   gna_simd_requant | 4,508 | 5,797 | 0 | 1,870 | 64.3 | 353.5 | 9.1 | 13.9 | 45.0 | 45 | 0 | 0
   gna_simd_bias | 6,247 | 25,059 | 48 | 13,893 | 780.9 | 1,041.7 | 6.3 | 75.8 | 99.1 | 89 | 0 | 0
   gna_comb_array | 442,649 | 558,186 | 0 | 158,416 | 28.4 | 419.2 | 4.9 | 41.5 | 252.7 | 209 | 0 | 0
   gna_comb_skew | 83,953 | 137,456 | 24 | 40,179 | 540.9 | 942.6 | 7.6 | 40.2 | 139.7 | 137 | 0 | 0
   gna_comb_hold | 437 | 960 | 0 | 310 | 1,154.7 | 1,262.2 | 7.8 | 32.0 | 36.4 | 36 | 0 | 0
   gna_comb_deskew | 14,519 | 24,141 | 0 | 5,891 | 541.9 | 582.5 | 8.7 | 28.3 | 80.4 | 75 | 0 | 0
   gna_comb_param | 6,985 | 22,217 | 64 | 15,784 | 832.9 | 1,092.5 | 5.7 | 28.4 | 92.1 | 83 | 0 | 0
   gna_comb_out | 25,289 | 61,682 | 33 | 28,398 | 152.6 | 385.4 | 9.1 | 36.0 | 110.0 | 100 | 0 | 0
   gna_comb_wbuf | 5,196 | 35,313 | 34 | 103,615 | 228.6 | 427.1 | 7.0 | 74.4 | 165.6 | 122 | 0 | 0
   gna_comb_lane | 3,494 | 4,924 | 0 | 1,536 | 527.9 | 1,141.4 | 7.8 | 22.6 | 47.3 | 46 | 0 | 0
   gna_comb_bypass | 2,933 | 4,988 | 0 | 1,528 | 123.5 | 385.4 | 9.8 | 16.8 | 49.7 | 44 | 0 | 0
   gna_comb_sched | 2,767 | 4,325 | 0 | 1,566 | 127.0 | 379.4 | 10.2 | 19.0 | 45.2 | 44 | 0 | 0
   gna_comb_loader | 2,439 | 3,662 | 0 | 1,324 | 180.4 | 402.0 | 9.8 | 17.6 | 44.8 | 43 | 0 | 0
   gna_comb_fetch | 491 | 794 | 0 | 475 | 278.0 | 455.6 | 10.2 | 19.5 | 34.6 | 31 | 0 | 0
   gna_comb_pe | 425 | 738 | 0 | 443 | 306.8 | 518.8 | 9.1 | 26.8 | 33.2 | 32 | 0 | 0

These 24 layouts, every unit and module of ``PNR_UNITS``, pass. gna_cmd (its
ring, interrupt, status write, register access and error capture now in modules
shared with the subgraph engine), gna_mem (its readers now a parameter) and
gna_edge (with the shared sampler) were laid out again for this release, each
at the first attempt, gna_cmd at a latency of 63 ps from its clock-tree stage. gna_simd_final
holds the finalization's reciprocal table, arbiter and 64 requantization lanes,
and gna_comb_array the 1,024 processing elements. The array's latency comes
from its previous layout (209.9 ps), whose tree was shorter than that of this
one. Where a figure comes from the clock-tree stage, it is a share of that
stage's delay (0.85 for gna_sched, gna_gather and gna_comb_wbuf, and 0.9 of a
layout at 140 for gna_edge), because the routed tree came out shorter than the
stage showed in earlier runs. Each figure is at or below the insertion delay
that its own layout measures.

Register-file pins
~~~~~~~~~~~~~~~~~~

gna_sched, gna_edge, gna_gather and gna_comb_wbuf missed in earlier layouts
with router DRC violations at the pins of the 128x64 register-file macro. Two
settings of ``syn/pnr/config.mk`` cleared them:

* ``align_macros`` moves each macro by under half an M5 pitch after macro
  placement (``syn/pnr/macro_align.tcl``), so that its M4 pins lie between the
  M5 tracks. Where a track crossed a pin, the router climbed to M5 in the
  narrow strip at the macro's edge. Alignment alone took gna_sched from 380
  violations to 361 and gna_edge from 2,109 to 18, on the design before its
  record store moved.
* ``block_pin_strips`` places an M5 blockage over the strip between a
  regfile's M4 pins and its M4 obstruction before global routing
  (``syn/pnr/pin_strip_blockage.tcl``). About one pin in four lies in line with
  a supply bar that starts 24 nm past the pin, and a via dropped in that strip
  shorted the bar. This cleared the last 3 violations of gna_comb_wbuf and
  those of gna_gather and, after a last RTL change had moved its cells, of
  gna_edge.

The table gives the runs of this release on the current design. A run counts
as an attempt when it lays out the final RTL with a stated change of settings.

.. csv-table::
   :header-rows: 1
   :delim: |

   Layout | Attempts | Result
   gna_sched | macros aligned, latency 71; then a hold margin of 25 ps | the first routed clean but missed hold at BC by 5.74 ps at a 32x46 regfile address pin; the second passes
   gna_edge | macros aligned, latency 140; then latency 120 and a hold margin of 25 ps; on the final RTL, also pin strips blocked | the first routed clean but missed hold at BC by 6.9 ps at 32x46 regfile data pins, and its latency was above its insertion delay of 134.2 ps; the second passed. After a last change of the tag read, the layout at these settings left 366 violations at one record-store regfile's pins against its supply bars, and with M5 blocked at the pin strips it passes
   gna_gather | pin strips blocked, latency 226; then also a hold margin of 20 ps | the first routed clean but missed hold at BC by 2.35 ps at a fakeram7 data pin; the second passes
   gna_comb_wbuf | pin strips blocked | passes at the first attempt
   gna_simd_final | latency 224; then 181 | the first missed hold at BC by 18.7 ps with its latency above its insertion delay of 181.8 ps; the second passes
   gna_comb_out | utilization 45; then 40 | the first missed hold at BC by 0.87 ps; the second passes
   gna_comb_hold, gna_comb_param | latency 38 and 89; then 36 and 83 | the first missed only on latency; the second passes

Buses between units
-------------------

The glue of the units, that is the top modules of gna_simd, gna_comb and
gna_top with their clock gates, reset synchronizer, pass-control copies and
wiring, is not laid out, and neither is the units' floorplan at the top. The
table counts the signals that the synthesized top (``make synth
SYNTH_TOPS=gna_top``) connects from one unit to another, so constant and
unused bits are left out. The counts were taken on the synthesized top of
release 1.0 and were not taken again. No unit's ports have changed since.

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
of each of the 24 layouts above are proven equivalent, 48 proofs. gna_cmd,
gna_mem and gna_edge were proven again on their new netlists (4 to 5, 20 and 31
to 39 s). The 11 layouts of release 1.1 were proven on their final netlists,
the longest in 107 s (the routed gna_gather), and the other 10 in release 1.0,
their RTL unchanged since, the longest in 189 s (the routed gna_comb_array).

``make eqcheck-glue`` proves the top modules of gna_simd, gna_comb and gna_top
equal to their RTL with their modules as black boxes compared at their pins,
so that the clock gates, the pass-control copies, the array's hold copies and
the wiring between modules are proven. Each module is proven on its own by
``make eqcheck``. The glue is proven as synthesized, since it is not laid out.
All three proofs are equivalent, in about two seconds each, and a clock-gate
enable swapped or a control copy inverted in a copy of each glue netlist was
found not equivalent. On the design of this release, with gna_top's new
wiring of the memory interface, the three proofs took 2, 2 and 1 s. The whole gna_simd in one proof, which ran out of time before, was
not run again.

``make gl`` runs ``dims_16`` on the synthesized netlist of the whole top
(``make synth SYNTH_TOPS=gna_top``) from X, with the platform's cell models
and behavioural models of the macros. It passes with the same memory image,
counters and cycle counts as the RTL, and every control output (each VALID and
READY, pready_o, pslverr_o and irq_o) is known in every cycle after reset,
2,725 cycles on the netlist of this release. It runs without timing and on one
case, and took 331 s.

Subgraph engine
---------------

The subgraph engine's figures come from its testbench (``make perf`` and
``make test``, which run the same cases). The limit-use batch has 128 distinct
seeds, fanouts 16 and 8, edge weights on and the reset shares and quotas, on
the Chung-Lu graph of 65,536 vertices and 1,048,576 edges that its
specification defines, with a read latency uniform in 100 to 250 cycles. The
bench counts the lookups, read bytes and write bytes at the ports and matches
them with the counters.

.. csv-table::
   :header-rows: 1
   :delim: |

   Case | Figure | Target | Measured
   ``sg_perf_limit_use`` | LIMIT_USE / (64 SPAN_CYCLES) | at least 85% | 89.6%
   ``sg_perf_limit_use`` | ID_USE / (64 SPAN_CYCLES) | reported | 73.4%
   ``sg_perf_limit_use`` | SPAN_LOOKUPS / SPAN_CYCLES | reported | 69.6% (14,532 lookups in 20,845 span cycles, 21,101 batch cycles, 11,612 local IDs, no error)
   ``sg_perf_table_bound`` | lookups per span cycle, degrees near the fanout | reported | 0.886 (31,173 in 34,883), limit use 93.0%
   ``sg_perf_latency`` | batch cycles, 64 seeds | reported | 11,761 (limit use 85.6%)

The table's unit testbench (``make unit``) fails on any cycle outside a sweep,
hold, stop or error in which the table does not take a key, so it takes one
lookup per cycle in every stream it runs: the same new key, keys of one bucket,
buckets filled into the stash, and random keys with idle cycles. The seven
system cases (``make test-all``) give the seeds' rows of the full graph bit for
bit.

Each unit is synthesized alone from ``rtl/subgraph/subgraph.f`` (``make synth
SYNTH_TOPS=<unit>``), and the whole top with its units kept apart.

.. csv-table::
   :header-rows: 1
   :delim: |

   Top | Cells | Registers | Cell area (um2) | Macros | Macro area (um2) | Estimate slack (ps) | Worst slack, unrepaired (ps) | Failing endpoints, unrepaired
   gna_subgraph_cmd | 12,425 | 2,975 | 1,701 | 0 | 0 | +5 | +76 | 0
   gna_subgraph_walk | 21,053 | 5,854 | 3,129 | 2 | 459 | +52 | -63 | 65
   gna_subgraph_fetch | 48,602 | 11,533 | 7,076 | 56 | 15,411 | +31 | +27 | 0
   gna_subgraph_table | 19,700 | 4,491 | 2,908 | 136 | 62,055 | +374 | +429 | 0
   gna_subgraph_write | 30,643 | 8,726 | 4,594 | 12 | 989 | +41 | +52 | 0
   gna_subgraph_top | 153,680 | 39,673 | 22,588 | 234 | 81,514 | +15 | -19 | 13

No group fails on logic alone. The walk's failing endpoints start at its read
port's ready, behind 265.5 ps of slow nets, and its layout meets setup. The
command unit's latest path is its APB read from port to port.

.. csv-table::
   :header-rows: 1
   :delim: |

   Layout | Cells, synthesis | Cells, layout | Macros | Die (um2) | Setup WC | Setup BC | Hold BC | Hold WC | Insertion | Latency | DRC | Unrouted
   gna_subgraph_cmd | 12,425 | 20,556 | 0 | 3,885 | 150.6 | 392.5 | 9.3 | 22.0 | 73.4 | 62 | 0 | 0
   gna_subgraph_walk | 21,053 | 35,515 | 2 | 8,724 | 333.4 | 509.6 | 9.7 | 31.8 | 74.0 | 71 | 0 | 0
   gna_subgraph_fetch | 48,602 | 97,964 | 56 | 67,219 | 103.8 | 521.3 | 1.0 | 43.0 | 129.1 | 123 | 0 | 0
   gna_subgraph_table | 19,700 | 102,746 | 136 | 334,402 | 93.5 | 372.6 | 1.5 | 67.1 | 254.2 | 184 | 0 | 0
   gna_subgraph_write | 30,643 | 53,921 | 12 | 15,525 | 597.6 | 1,047.6 | 8.1 | 27.8 | 92.3 | 82 | 0 | 0

Each layout passes at the first attempt but the table's. At the default
utilization of 40 the table's 136 macros were packed edge to edge, and
detailed routing stopped with unrouted nets and 17,303 violations, 13,284 of
them on M4. At a utilization of 20 and a halo of 10, with the macros aligned
and their pin strips blocked, it passes. The fetch and the write unit use the
same alignment and blockage. Each latency figure is 0.85 of the least
insertion delay of a clock-tree stage at a latency of 0. The write unit was laid
out again after its last change, at the same settings. ``make eqcheck`` proves
the synthesized and routed netlists of all five equal to the RTL, the longest
in 28 s (the routed gna_subgraph_fetch).

Verification
------------

``make coverage`` measured 99.8% of gna_top's lines (3,781 of 3,787) and 99.4%
of its branches (1,290 of 1,298), every case from a random initial state, with
49 of the 55 testbench cover bins hit. ``make coverage-subgraph`` measured
99.0% of the subgraph engine's lines and 98.9% of its branches over its cases
but the three performance cases. ``make formal`` proves the buffer
coordinator, the split slot table and the read ID pool at small sizes, the
array feed's group spacing, early reads and prefetch through the array hold
with the combination scheduler, its fetch and the hold module at the shipped
array size and at 8 rows, and the subgraph table at 4 buckets of 2 entries,
a stash of 2 and 4-bit keys, where no key holds two local IDs and the IDs are
dense (k-induction, complete). All 41 rows of ``make mutants`` are killed,
proven equivalent or waived with a reason. ``make test-all`` passes all 162
cases of the three testbenches and the models' self-checks, and ``make unit``
passes the nine unit testbenches.

The testbench checks the array-enable limit after every batch of every case,
and the interrupt monitor predicts IRQ_STATUS from the status writes, fetch
errors and register writes that it sees at the ports and checks irq_o in every
cycle under every mask. The array hold and the record stores in RAM were each
reviewed by a reviewer who had no part in them (see ``doc/design_review.rst``). The test plan is in
``doc/verification.rst``.
