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
uniform in 100 to 250 cycles, so nearly every request misses the window. Two
more read-busy runs hold the read latency at 100 and at 250 cycles, over 1,024
destination vertices with 4 to 12 sources each among 16,384, at SAMPLE_LIMIT
32 and THRESHOLD 8. All three run with the reset register values, under which
the gather client may use all 64 read IDs, which at a latency of 250 cycles
keeps 256 beats in flight. The feature-bytes run zeroes half of the 64-byte blocks at random and compares the
same job with and without skipping.

The two weight-stream runs have a read latency uniform in 100 to 250 cycles.
While the weights stream, the testbench counts 0.284 and 0.281 weight beats per
cycle at the ports over the span of the weight reads, and the combination
engine is busy for 1.85 and 1.86 times its MAC cycles, because it also counts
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

``make synth`` synthesizes each unit of both blocks alone at the ASAP7 slow
corner against ``syn/gna_top.sdc``, then each top whole with its units kept
apart. ``make synth SYNTH_TOPS=gna_top`` synthesizes the whole top alone. The
constraints time every port against a port clock that stands for the
neighbouring units' registers. Synthesis gives it and the core clock the same
latency, so the ports see the registers' own clock edge. The estimate is the synthesis tool's estimate of the layout, with
buffer trees. The unrepaired worst slack is of the netlist as it stands,
without the buffers that layout adds to nets of high fan-out.

.. csv-table::
   :header-rows: 1
   :delim: |

   Top | Cells | Registers | Estimate slack (ps) | Worst slack, unrepaired (ps)
   gna_cmd | 12,731 | 3,306 | +5 | -86
   gna_mem | 26,680 | 6,821 | +1 | -258
   gna_edge | 60,693 | 15,728 | +104 | -76
   gna_sched | 18,105 | 4,556 | +7 | +70
   gna_gather | 90,935 | 21,411 | +19 | -1,239
   gna_simd | 630,734 | 104,615 | +38 | -1,649
   gna_abc | 20,730 | 4,785 | +32 | not recorded
   gna_comb | 683,179 | 139,280 | +13 | -110

These figures are under the port budgets below. gna_cmd was synthesized again
for this release's change and gna_comb for release 1.4's, and the other units'
RTL is that of the figures of release 1.3. Every
unit synthesized meets the 2,222 ps clock in the estimate. The layout units
inside gna_simd and gna_comb also meet it when each is synthesized alone, as
``make pnr`` does. What still fails unrepaired is mostly the fan-out of nets
that layout buffers: the window's address paths in gna_gather, the accumulator
RAMs' address and enable nets and the requantization multiplies in gna_simd,
and m_axi_wready_i into the write buffer's pointers in gna_mem (258 ps behind
478 ps of slow nets).

Synthesized whole (``make synth SYNTH_TOPS=gna_top``), the top has 1,542,237
cells and 299,926 registers and meets the clock in the estimate by 87 ps. Four
of its groups fail unrepaired on logic alone, all in gna_simd_final, from the
requantization lanes' rounding, quotient and bias registers into the ABC data
and skid registers, by up to 72.8 ps. The same paths fail unrepaired when the
unit is synthesized alone, by up to 150 ps, and its layout under the earlier
budgets met them.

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
lay the unit out again at the measured one. Beyond that latency, the port
delays are given below, and 40 ps at least on inputs.

Port budgets
~~~~~~~~~~~~

A unit's input delay and the output delay of the unit that drives it add up to
one period, so a path between two units that meets both layouts meets the
clock. By default every data port gets half the period on each side. The reset
port gets an input delay of a quarter of the period, because it comes straight
from the reset synchronizer's last register, whose buffer tree has the rest.
Where one side of a boundary between two layout units is a register and the
other feeds a deeper cone, ``split_boundary`` in ``syn/gna_top.sdc`` moves the
split, with the reason beside each call, and both sides are laid out with it.
Such splits join gna_simd's modules (0.25 for the sender at the drains from the
cores and the merge), gna_comb's modules (twelve boundaries, from 0.25 to 0.75
for the sender) and the subgraph units (write to table 0.25, fetch to table
0.3, walk to fetch 0.35). Every boundary with a unit of another engine or
another family of modules stays at half and half.

Under these budgets, a port-to-port path inside a unit cannot meet, so every
such path was removed in the RTL: the APB read data and PSLVERR of both command
units are taken into a register in the setup phase, the gather request's ready
and the merge unit's readies come from registers, the requantization lanes
register their parameters, the array registers its MAC flag, and the subgraph
walk, fetch and table take no output from the stop in its first cycle.

Layouts
~~~~~~~

Slacks and insertion delays are in ps, measured by ``make pnr`` on the current
design under these budgets. The insertion delay is the least at BC. The
attempt is the number of layouts of the final RTL with a stated change of
settings.

.. csv-table::
   :header-rows: 1
   :delim: |

   Layout | Attempt | Setup WC | Setup BC | Hold BC | Hold WC | Insertion | Latency | DRC | Unrouted | Result
   gna_cmd | 1 | 133.6 | 382.7 | 8.1 | 32.7 | 75.1 | 63 | 0 | 0 | pass
   gna_mem | 1 | 177.1 | 342.2 | 6.2 | 37.5 | 104.6 | 96 | 0 | 0 | pass
   gna_abc | 1 | 43.6 | 324.9 | 9.4 | 41.0 | 230.7 | 196 | 0 | 0 | pass
   gna_sched | 1 | 492.2 | 762.5 | 20.1 | 46.4 | 88.9 | 71 | 0 | 0 | pass
   gna_edge | 1 | 262.1 | 701.2 | 15.5 | 58.5 | 141.6 | 120 | 0 | 0 | pass
   gna_gather | | | | | | | | | | not laid out under these budgets
   gna_simd_core | | | | | | | | | | not laid out under these budgets
   gna_simd_merge | 1 | 89.4 | 336.0 | 8.1 | 37.4 | 133.3 | 120 | 0 | 0 | pass
   gna_simd_final | | | | | | | | | | not laid out under these budgets
   gna_simd_requant | 2 | 102.0 | 620.5 | 8.6 | 21.8 | 42.3 | 43 | 0 | 0 | miss, latency 0.66 ps above the insertion delay
   gna_simd_bias | 1 | 416.0 | 685.9 | 9.6 | 78.4 | 97.6 | 89 | 0 | 0 | pass
   gna_comb_array | 1 | 88.8 | 585.7 | 5.6 | 37.4 | 212.2 | 209 | 0 | 0 | pass
   gna_comb_skew | 1 | 236.0 | 423.9 | 8.9 | 49.0 | 136.1 | 137 | 0 | 0 | miss, latency 0.94 ps above the insertion delay
   gna_comb_hold | 1 | 324.8 | 435.8 | 9.8 | 39.0 | 42.6 | 36 | 0 | 0 | pass
   gna_comb_deskew | 1 | 430.8 | 471.4 | 9.2 | 29.0 | 80.6 | 75 | 0 | 0 | pass
   gna_comb_param | 1 | 218.8 | 396.3 | 0.4 | 44.6 | 100.5 | 83 | 0 | 0 | pass
   gna_comb_out | 1 | 176.3 | 659.4 | 9.1 | 30.6 | 108.0 | 100 | 0 | 0 | pass
   gna_comb_wbuf | 1 | 39.4 | 229.6 | 9.9 | 75.4 | 157.3 | 122 | 0 | 0 | timing and routing met, release check not finished
   gna_comb_lane | 1 | 325.1 | 437.7 | 8.1 | 26.1 | 47.4 | 46 | 0 | 0 | pass
   gna_comb_bypass | 1 | 420.7 | 766.4 | 9.5 | 21.8 | 47.5 | 44 | 0 | 0 | pass
   gna_comb_sched | 1 | 246.3 | 402.3 | 9.9 | 19.9 | 46.1 | 44 | 0 | 0 | pass
   gna_comb_loader | 2 | 52.8 | 225.8 | 9.5 | 21.3 | 40.95 | 41 | 0 | 0 | miss, latency 0.05 ps above the insertion delay
   gna_comb_fetch | 1 | 194.5 | 242.0 | 9.6 | 17.2 | 33.4 | 31 | 0 | 0 | pass
   gna_comb_pe | 1 | 92.1 | 578.1 | 9.2 | 29.4 | 32.9 | 32 | 0 | 0 | pass
   gna_subgraph_cmd | 1 | 258.1 | 416.2 | 9.0 | 21.9 | 74.3 | 62 | 0 | 0 | pass
   gna_subgraph_walk | 1 | 236.1 | 508.7 | 9.1 | 25.2 | 90.0 | 71 | 0 | 0 | pass
   gna_subgraph_fetch | 2 | 92.0 | 434.4 | 9.3 | 90.3 | 139.2 | 123 | 0 | 0 | pass
   gna_subgraph_table | 2 | 18.8 | 222.7 | 4.8 | 74.2 | 253.3 | 184 | 0 | 0 | pass
   gna_subgraph_write | 2 | 274.1 | 420.3 | 6.7 | 43.5 | 93.9 | 82 | 0 | 0 | pass
   gna_subgraph_mem | 1 | 207.6 | 356.4 | 4.9 | 48.0 | 108.5 | 95 | 0 | 0 | pass

Every layout that was run meets setup and hold at both corners with no router
DRC violation and no unrouted net. gna_comb_skew missed the release check on
its clock latency figure alone at the first attempt, and its second attempt,
at 136 ps, had not finished when these figures were taken, nor had the GDS
merge of gna_comb_wbuf, whose release check therefore did not run. Neither of
the two has an equivalence proof of this release. Two more miss the release
check only on their
clock latency figure, which must not exceed the insertion delay that the
layout measures: gna_simd_requant after two attempts (at 45 and 43 ps) and
gna_comb_loader after two (at 43 and 41 ps), each tree shrinking with its
figure. In ``syn/pnr/config.mk`` the loader's figure now stands at 40 ps,
below its last measured delay, and the requantization's stays at 43 ps, and
neither is laid out at them. gna_comb_out is laid out with M5 blocked over
the strips of its regfile pins, which an earlier layout of the unit needed (3
violations at one pin without), and passes at the first attempt on the
current RTL. The second attempts of the other units were these: the subgraph table, write unit
and fetch with a hold margin of 25 ps (the first two missed hold at BC by 1.5
and 3.1 ps) and 40 ps (the fetch missed by 3.6 ps at 25 ps). gna_gather,
gna_simd_core and gna_simd_final, of 126,000 to 400,000 cells in layout, were
not laid out again in the time of this release: their last layouts, under the
earlier budgets of 0.35 of the period on each side, passed, and their RTL has
changed since (gna_gather's request queue and staging register, gna_simd_final's
registered requantization parameters and skid register).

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
release 1.0 and were not taken again. The write port between gna_mem and
gna_comb has carried more signals since, its beat marks and reports and the
write responses that the tile count now reads.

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
matched freely (``tools/README.rst`` says what a proof claims). Under this
release's budgets, both netlists of every layout in the table above are proven
equivalent, with these exceptions: gna_comb_skew and gna_comb_wbuf were not
proven, the routed netlist of gna_comb_array was not proven (its synthesized netlist is, in 1,856 s), gna_simd_final's synthesized
netlist is proven (2,218 s) but it has no new layout, and gna_gather and
gna_simd_core have neither a new layout nor a new proof. The longest other
proofs took 209 and 215 s (the subgraph fetch). The units changed in this
release are proven in 3 and 3 s (gna_cmd, synthesized and routed) and 3 and
3 s (gna_subgraph_cmd), and gna_comb_out of release 1.4 in 16 and 18 s.

``make eqcheck-glue`` proves the top modules of gna_simd, gna_comb and gna_top
equal to their RTL with their modules as black boxes compared at their pins,
so that the clock gates, the pass-control copies, the array's hold copies and
the wiring between modules are proven. Each module is proven on its own by
``make eqcheck``. The glue is proven as synthesized, since it is not laid out.
All three proofs are equivalent, in about two seconds each, and a clock-gate
enable swapped or a control copy inverted in a copy of each glue netlist was
found not equivalent. On the design of this release the three proofs are
equivalent in about 1 s each. The whole gna_simd in one proof, which ran
out of time before, was not run again.

``make gl`` runs ``dims_16`` on the synthesized netlist of the whole top
(``make synth SYNTH_TOPS=gna_top``) from X, with the platform's cell models
and behavioural models of the macros, and checks that every control output is
known in every cycle after reset. On the netlist of this release it passes,
with 2,746 cycles checked after reset and none with an unknown output, in
263 s.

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

``make synth`` synthesizes each unit alone from ``rtl/subgraph/subgraph.f``,
gna_mem among them at the engine's three readers (``gna_subgraph_mem``), and
the whole top with its units kept apart.

.. csv-table::
   :header-rows: 1
   :delim: |

   Unit | Estimate slack (ps)
   gna_subgraph_cmd | +27
   gna_subgraph_walk | +25
   gna_subgraph_fetch | +3
   gna_subgraph_table | +164
   gna_subgraph_write | +21
   gna_subgraph_mem | +23

These estimates are under the port budgets of this release, from the
synthesis of each unit for its layout. The walk keeps one group that fails
unrepaired, from its read port's ready into its request queue (9.8 ps behind
503 ps of slow nets). Synthesized whole (``make synth
SYNTH_TOPS=gna_subgraph_top``), the engine has 155,035 cells and 39,745
registers and meets the clock in the estimate by 0.3 ps. Three groups fail
unrepaired, each by less than the delay of its slow nets: in the memory
interface from m_axi_wready_i into the write buffer's room count and issue
pointer (140.5 and 91.6 ps behind 283.3 ps), and in the fetch from its plan
stage's position into its pending flags (87.5 ps behind 805.6 ps).
The layouts of the five units and of gna_subgraph_mem are in the layout
table above. ``make eqcheck`` proves the synthesized and routed netlists of
all five equal to the RTL, the longest in 215 s (the routed gna_subgraph_fetch
of its first layout) and 73 s for the fetch's final layout, and those of
gna_subgraph_mem in 11 and 12 s.

Verification
------------

On this release's design, ``make coverage`` measures 99.8% of gna_top's lines
(4,021 of 4,028) and 99.3% of its branches (1,375 of 1,384) over its 148 cases,
every case from a random initial state, with 49 of the 55 testbench cover bins
hit, and ``make coverage-subgraph`` measures 99.0% of the subgraph engine's
lines (2,110 of 2,131) and 98.7% of its branches (736 of 746) over its 44 cases
but the three performance cases. Both targets also fail on a failing case.
``make formal`` proves the buffer
coordinator, the split slot table and the read ID pool at small sizes, the
array feed's group spacing, early reads and prefetch through the array hold
with the combination scheduler, its fetch and the hold module at the shipped
array size and at 8 rows, and the subgraph table at 4 buckets of 2 entries,
a stash of 2 and 4-bit keys, where no key holds two local IDs and the IDs are
dense (k-induction, complete). All 41 rows of ``make mutants`` are killed,
proven equivalent or waived with a reason. ``make test-all`` passed all 162
cases of the three testbenches and the models' self-checks in release 1.3 and
was not run again. The 14 cases added since run in ``make test``, and ``make
unit`` passes the nine unit testbenches.

The testbench checks the array-enable limit after every batch of every case,
and the interrupt monitor predicts IRQ_STATUS from the status writes, fetch
errors and register writes that it sees at the ports and checks irq_o in every
cycle under every mask. The array hold and the record stores in RAM were each
reviewed by a reviewer who had no part in them (see ``doc/design_review.rst``). The test plan is in
``doc/verification.rst``.
