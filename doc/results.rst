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

These figures are from ``make synth`` on this release's design, under the
port budgets below. Every unit synthesized meets the 2,222 ps clock in the
estimate. The layout units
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

Both blocks are well over 40,000 cells, so ``make pnr`` lays them out unit by
unit at full size: gna_top's gna_cmd, gna_mem, gna_edge, gna_sched,
gna_gather and gna_abc, gna_simd by its five modules and gna_comb by its
thirteen, the subgraph engine's five units, and gna_mem in the engine's shape
of three readers (gna_subgraph_mem), 30 layouts in all. Each unit is
synthesized alone and laid out by the router under the stock OpenROAD flow
scripts, from one ``syn/pnr/config.mk`` and the same ``syn/gna_top.sdc``.
``syn/pnr/check_reports.py`` then reads the flow's reports, and a layout passes
only with every net routed, no router DRC violation, no wiring fault, no
negative setup or hold slack at the slow (WC) and fast (BC) corners at the
constraints' 2,222 ps period, with minimum and maximum delays on every port and
no constraint message, and a clock latency figure at or below the insertion
delay that the layout measures. ``make pnr`` also fails when a unit's
synthesis or flow stops, and it clears each unit's earlier results first, so a
stale report can never pass.

Clock latency
~~~~~~~~~~~~~

The neighbouring units' registers hang on the same balanced clock tree, so the
constraints time each port against a port clock whose latency is the unit's
clock latency figure, and the core clock carries the same latency as ideal
latency until its tree is built. Each unit's figure is in
``syn/pnr/config.mk`` with the run that gave it: the least insertion delay at
the register clock pins over both corners (always at BC) of an earlier layout
or clock-tree stage of the unit, or a share of it.

The tree moves by up to 25 ps when the figure changes, so a figure can exceed
the delay of the next layout. After the clock tree and again after global
routing, the layout therefore lengthens the tree at its root
(``syn/pnr/clock_root.tcl``). It puts a BUFx4 between the clock port and the
tree's first cells until the least insertion delay exceeds the figure by
10 ps and a tenth of the figure, and then repairs setup and hold again. More
than 12 buffers stop the layout. The margin is meant for the fall of the
least delay from global routing to the final report, which was 0.5 to 46.9 ps
in the layouts below. In gna_comb_array, gna_gather, gna_abc,
gna_subgraph_table and gna_simd_final the fall (34.7 to 46.9 ps) is larger
than the margin, and these pass because their trees stood that far above the
figure without a root buffer.

A tree longer than its figure captures inputs and launches outputs later than
the port clock, by the gap between its insertion delay and the figure. The
unit's layout times every port with that gap, which eases its input setup and
output hold and costs its input hold and output setup. Summed across a
boundary, the two layouts' checks are off by the receiver's gap less the
sender's: a setup path can miss by that much where it is positive, and a hold
path where it is negative. No check compares the gaps of neighbouring units.
One figure serves both corners, while each tree is about 1.8 times longer at
WC than at BC, so the gap at WC is larger still.

Port budgets
~~~~~~~~~~~~

A unit's input delay and the output delay of the unit that drives it add up to
one period, so a path between two units that meets both layouts meets the
clock. By default every data port gets half the period on each side, as its
maximum delay. The minimum delay is 40 ps on every data input and 0 on every
output. The reset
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

Slacks, insertion delays and the clock latency figure are in ps, measured by
``make pnr`` on this release's design. The insertion delay is the least at the
register clock pins, always at BC, the gap is the insertion delay less the
figure, and the root buffers are those that the layout added after the clock
tree and after global routing. Every layout has 0 DRC violations, 0 unrouted
nets, 0 wiring faults and no constraint message, and passes the release
check.

.. csv-table::
   :header-rows: 1
   :delim: |

   Layout | Cells | Setup WC | Setup BC | Hold BC | Hold WC | Insertion | Latency | Gap | Root buffers
   gna_cmd | 22,915 | 133.6 | 382.7 | 8.1 | 32.7 | 75.1 | 63 | 12.1 | 0+0
   gna_abc | 79,442 | 43.6 | 324.9 | 9.4 | 41.0 | 230.7 | 196 | 34.7 | 0+0
   gna_mem | 60,006 | 177.1 | 342.2 | 6.2 | 37.5 | 104.6 | 96 | 8.6 | 0+0
   gna_sched | 35,128 | 492.2 | 762.5 | 20.1 | 46.4 | 88.9 | 71 | 17.9 | 0+0
   gna_edge | 126,623 | 262.0 | 701.2 | 15.5 | 58.5 | 141.6 | 120 | 21.6 | 0+0
   gna_gather | 192,140 | 134.8 | 551.3 | 0.1 | 71.2 | 248.2 | 226 | 22.2 | 1+0
   gna_simd_core | 127,747 | 156.3 | 388.2 | 7.3 | 48.9 | 165.5 | 141 | 24.5 | 2+0
   gna_simd_merge | 109,387 | 89.4 | 336.0 | 8.1 | 37.4 | 133.3 | 120 | 13.3 | 0+0
   gna_simd_requant | 6,244 | 52.5 | 596.5 | 8.5 | 12.9 | 63.8 | 43 | 20.8 | 1+0
   gna_simd_bias | 24,637 | 421.4 | 699.2 | 8.5 | 65.7 | 111.8 | 89 | 22.8 | 1+0
   gna_simd_final | 407,439 | 53.5 | 290.0 | 7.7 | 38.2 | 228.2 | 181 | 47.2 | 0+0
   gna_comb_pe | 740 | 125.0 | 597.3 | 9.2 | 17.3 | 49.4 | 32 | 17.4 | 1+0
   gna_comb_lane | 5,091 | 288.8 | 419.4 | 9.3 | 25.2 | 64.5 | 46 | 18.5 | 1+0
   gna_comb_loader | 3,792 | 51.1 | 225.0 | 9.6 | 29.3 | 62.9 | 40 | 22.9 | 1+0
   gna_comb_sched | 4,767 | 219.6 | 384.2 | 9.7 | 23.7 | 63.6 | 44 | 19.6 | 1+0
   gna_comb_fetch | 824 | 196.5 | 242.7 | 10.1 | 16.2 | 49.7 | 31 | 18.7 | 1+0
   gna_comb_bypass | 9,771 | 384.5 | 749.0 | 9.8 | 30.8 | 68.6 | 44 | 24.6 | 1+0
   gna_comb_deskew | 24,296 | 431.2 | 471.5 | 9.3 | 28.4 | 97.6 | 75 | 22.6 | 1+0
   gna_comb_out | 63,371 | 158.5 | 658.3 | 8.1 | 27.2 | 125.0 | 100 | 25.0 | 1+0
   gna_comb_wbuf | 35,986 | 39.3 | 229.6 | 9.9 | 75.4 | 157.3 | 122 | 35.3 | 0+0
   gna_comb_param | 21,141 | 218.8 | 396.3 | 0.4 | 44.6 | 100.5 | 83 | 17.5 | 0+0
   gna_comb_array | 545,414 | 88.8 | 585.7 | 5.6 | 37.4 | 212.2 | 209 | 3.2 | 0+0
   gna_comb_skew | 139,801 | 179.8 | 394.1 | 7.8 | 22.3 | 163.1 | 136 | 27.1 | 2+0
   gna_comb_hold | 998 | 292.5 | 419.2 | 9.8 | 41.1 | 58.9 | 36 | 22.9 | 1+0
   gna_subgraph_cmd | 21,210 | 258.1 | 416.2 | 9.0 | 21.9 | 74.3 | 62 | 12.3 | 0+0
   gna_subgraph_walk | 37,700 | 236.1 | 508.7 | 9.1 | 25.2 | 90.0 | 71 | 19.0 | 0+0
   gna_subgraph_fetch | 121,264 | 92.0 | 434.4 | 9.3 | 90.3 | 139.2 | 123 | 16.2 | 0+0
   gna_subgraph_table | 104,053 | 18.8 | 222.7 | 4.8 | 74.2 | 253.3 | 184 | 69.3 | 0+0
   gna_subgraph_write | 59,950 | 267.0 | 421.6 | 19.9 | 51.5 | 95.4 | 82 | 13.4 | 0+0
   gna_subgraph_mem | 56,239 | 207.6 | 356.4 | 4.9 | 48.0 | 108.5 | 95 | 13.5 | 0+0

``make synth`` took 12 minutes and ``make pnr``, with each unit's synthesis,
81 minutes on 8 cores, the longest layouts being gna_simd_final (515 s),
gna_abc (512 s) and gna_comb_array (501 s). The thinnest hold slacks at BC
are 0.1 ps in gna_gather and 0.4 ps in gna_comb_param, and the thinnest gap
is 3.2 ps in gna_comb_array, whose tree stood 7.0 ps above the figure and
margin after global routing and fell by 34.7 ps by the final report.

Register-file pins
~~~~~~~~~~~~~~~~~~

Earlier layouts of gna_sched, gna_edge, gna_gather and gna_comb_wbuf left
router DRC violations at the pins of the 128x64 register-file macro. Two
settings of ``syn/pnr/config.mk`` clear them, each for the units that it
names:

* ``align_macros`` moves each macro by under half an M5 pitch after macro
  placement (``syn/pnr/macro_align.tcl``), so that its M4 pins lie between the
  M5 tracks. Where a track crossed a pin, the router climbed to M5 in the
  narrow strip at the macro's edge.
* ``block_pin_strips`` places an M5 blockage over the strip between a
  regfile's M4 pins and its M4 obstruction before global routing
  (``syn/pnr/pin_strip_blockage.tcl``). About one pin in four lies in line with
  a supply bar that starts 24 nm past the pin, and a via dropped in that strip
  shorted the bar.

Hold repair aims 10 ps past zero slack, since detailed routing moves hold by a
few ps and no repair follows it. Where detailed routing took more at a macro's
pins, the unit's ``hold_margin_`` figure is larger (20 to 40 ps), with the
reason beside it.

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
matched freely (``tools/README.rst`` says what a proof claims). Both netlists
of all 30 layouts in the table above are proven equivalent. The longest proofs
took 218 and 236 s (gna_comb_array, synthesized and routed) and 178 and 183 s
(gna_simd_final), and every other proof took under a minute.

``make eqcheck-glue`` proves the top modules of gna_simd, gna_comb and gna_top
equal to their RTL with their modules as black boxes compared at their pins,
so that the clock gates, the pass-control copies, the array's hold copies and
the wiring between modules are proven. Each module is proven on its own by
``make eqcheck``. The glue is proven as synthesized, since it is not laid out.
All three proofs are equivalent, in about two seconds each, and a clock-gate
enable swapped or a control copy inverted in a copy of each glue netlist was
found not equivalent. On this release's design the three proofs are
equivalent in 4, 2 and 2 s. The whole gna_simd in one proof, which ran out of
time before, was not run again.

``make gl`` runs ``dims_16`` on the synthesized netlist of the whole top
(``make synth SYNTH_TOPS=gna_top``) from X, with the platform's cell models
and behavioural models of the macros, and checks that every control output is
known in every cycle after reset. On the netlist of this release's ``make
synth`` it passes, with every control output unknown before reset, 2,746
cycles checked after reset and none with an unknown output, in 464 s with an
empty simulation cache.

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
   gna_subgraph_write | +15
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
table above, and ``make eqcheck`` proves both netlists of each equal to the
RTL.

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
