# Andalusite-GNN

Andalusite-GNN is a graph neural network inference block. It runs one GCN,
GraphSAGE or GIN layer per job over graphs of up to 16 million vertices: a
four-core, 256-lane INT8 aggregation engine gathers and reduces each
destination vertex's sampled neighbours, and a 32x32 INT8 output-stationary
systolic array multiplies the aggregated rows by the layer's weights. Software
drives it through APB4 registers and a descriptor ring in memory, and all memory
traffic goes through one 512-bit AXI4 manager with 40-bit addresses. The block
runs on one clock, 450 MHz in ASAP7.

This is release 1.0 of the block; see Release state below for what its
layouts cover.

```
 APB ──► gna_cmd ──(pass configuration, start, stop)──► every unit
            │ descriptor fetch, bias, status write
            ▼
 AXI ◄──► gna_mem ◄── edge, gather, weight and write clients
            ▲   ▲
   gna_edge ┘   └ gna_gather (256 KiB source window) ◄── requests ── gna_sched
      │ vertex records                    │ beats                      ▲   │ work units,
      └──────────────────────────────────────────────────────────────┘   │ split slots
                                          ▼                              ▼
                      gna_simd (4 cores x 64 lanes, merge) ──► gna_abc (2 x 128 KiB)
                                                                         │ full tiles
                                                                         ▼
                                                         gna_comb (32x32 array) ──► write client
```

## Features

- Job descriptors in a ring; aggregate-first or combine-first jobs, chosen per
  job; status record and interrupt per job; first-error capture with the ring
  halted until the error is cleared.
- Sampling of up to 32 neighbours per vertex by a counter-based hash, so runs
  repeat; optional INT8 edge weights; sum, mean or max with an optional
  (1 + epsilon) self term.
- Requantization with round half to even and saturation, per job for
  aggregation and per output channel for combination, with INT32 bias and
  optional ReLU.
- Vertex-concentrated and vertex-disperse scheduling with a programmable degree
  threshold and a split slot table; a partial merge unit.
- A direct-mapped source window with per-block valid bits, hits delivering up
  to four beats a cycle.
- Zero-block skipping from per-vertex bitmaps: zero blocks are never fetched.
- Ping-pong aggregation buffer handed over only when full.
- Weights of a matrix larger than the 128 KiB weight buffer stream by the beat
  through a 256-beat landing buffer in 16-beat bursts, one row behind the array.
- While the array waits for a weight row, the whole array, its feed and its
  result buses hold and no processing element is enabled, and the array resumes
  without draining or refilling.
- 64 outstanding AXI reads with out-of-order returns, bursts split at 4 KiB,
  weighted arbitration with programmable shares and per-client ID quotas.
- Storage for low power: every array over 4,096 bits is in SRAM or
  register-file macros, including the SIMD accumulators (two copies per core,
  so the drain never stalls a beat), the gather staging and the FIFOs, and
  macros that hold only lanes past a row's end stay disabled.
- Performance counters for every target below.

The specification of ports, registers, descriptor, memory formats and
arithmetic is [doc/interface.rst](doc/interface.rst). The design review is
[doc/design_review.rst](doc/design_review.rst), and the software header is
[sw/gna_regs.h](sw/gna_regs.h).

## Repository

| Folder | Contents |
| --- | --- |
| `rtl/` | Design, one folder per unit, file lists `gna.f` (design) and `gna_checkers.f` (bound assertions) |
| `dv/` | Testbench (`tb/`), reference model (`model/`), generators (`gen/`), test cases (`tests/cases/`), unit testbenches of the memory interface, the FIFO and the SIMD core (`unit/`), mutant table (`mutants/`) |
| `formal/` | Proofs of the buffer coordinator, the split slot table, the read ID pool and the array feed |
| `syn/` | Timing constraints |
| `doc/` | Specification, design review and verification plan |
| `sw/` | Register header |
| `tools/` | Tool commands and versions, see [tools/README.rst](tools/README.rst) |

## Building and testing

The test command is `make ci`, which runs:

| Target | What it runs |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the design with its checkers; waivers in `rtl/lint/waivers.vlt`, each with its reason |
| `make elab-gates` | Synthesis read of `gna_top` (`make elab`), refusing latches, combinational loops and undriven or multiply driven nets, then a trace of each register that its clock-gate warning names to the gate enables it reaches, failing on one that reaches none (see `tools/README.rst`) |
| `make formal` | SymbiYosys proofs (buffer coordinator, split slot table, read ID pool at small sizes, and the array feed with the combination scheduler) |
| `make coverage` | Every top-level case in a Verilator build with line and branch coverage, each from a random initial state, failing below 90%; exclusions in `dv/coverage/exclusions.txt`, each with its reason |
| `make mutants` | The 30 deliberate test bugs of `dv/mutants/mutants.tsv`, each against its catching test |
| `make test` | The unit testbenches (`make unit`: memory interface, FIFO, SIMD core) and the top-level cases tagged `ci`, each from a random register state, against the reference model, including the performance-target cases |

Further targets: `make test-all` runs every top-level case but the whole
dataset graphs, `make datasets` runs those, `make gl` runs one case on the
synthesized netlist of the top (see `dv/gl/README.rst`), `make perf` runs the
cases that measure the performance targets, `make synth` synthesizes and
times the design (unit by unit, or the whole top with `SYNTH_TOPS=gna_top`),
`make pnr` lays out each unit and checks every layout against the sign-off
criteria, and `make eqcheck` proves each unit's synthesized and routed netlists
equal to the RTL. The last two run outside `make ci`.
You need Python 3 with NumPy and SciPy, Verilator, slang, SymbiYosys with eqy
and the tools listed in `tools/README.rst`. See
[doc/verification.rst](doc/verification.rst) for the test plan.

The top-level testbench drives the block through its APB port and answers its
AXI port from a memory model with random latency, out-of-order and interleaved
returns, back-pressure and injected SLVERR and DECERR. Each case generates a
graph and its jobs, runs them and compares the whole memory image with the
reference model's prediction, so a write outside the outputs also fails.

## Measured results

The performance targets are measured by `make test` (and by `make perf`
alone) from the block's own counters, cross-checked against the testbench's
count at the ports. A missed target fails the case.

| Figure | Target | Measured | Run |
| --- | --- | --- | --- |
| Lane utilization, disperse mode | at least 85% | 89.8% (window hit rate 88.8%) | `perf_lane_utilization` |
| Lane utilization, concentrated only | reported | 84.9% (window hit rate 89.7%) | `perf_lane_utilization` |
| Read channel busy on window misses | at least 85% | 92.5% | `perf_read_busy` |
| Feature bytes, half the blocks zero, against skipping off | at most 55% | 50.1% | `perf_feature_bytes` |
| Array enable, d_in = 16 (40 tiles) | at most 3,200 cycles | 1,874 cycles | `perf_array_enable` |
| Array enable, d_in = 3,712 (one isolated tile) | at most 3,776 cycles | 3,763 cycles | `perf_array_enable` |
| Array enable, d_in = 4,096 with the array waiting 8,512 cycles for weights (4 tiles) | at most 16,640 cycles | 16,510 cycles | `weights_stall` |
| Weight wait, Citeseer's layer (d_in = 3,712, d_out = 64, six tiles) | at most 10% of MAC cycles | 0.0% (0 of 44,544) | `perf_weight_stream_citeseer` |
| Weight wait, d_in = 4,096, d_out = 64 (six tiles) | at most 10% of MAC cycles | 0.0% (0 of 49,152) | `perf_weight_stream_4096` |

The lane-utilization graph has 4,096 vertices with power-law degrees (average
8, maximum 64 times the average) and 256-byte rows, numbered so that each
vertex's sources lie within 512 vertices of it, as a graph partitioner would
place them, so that the 1,024-row window holds them. The read-busy graph has
16,384 vertices with random sources, dense 256-byte rows and a read latency
uniform in 100 to 250 cycles, so nearly every request misses the window. The
feature-bytes run zeroes half of the 64-byte blocks at random and compares the
same job with and without skipping. The two weight-stream runs have a read
latency uniform in 100 to 250 cycles. While the weights stream, the testbench
counts 0.285 and 0.278 weight beats per cycle at the ports over the span of the
weight reads, and the combination engine is busy for 1.85 and 1.88 times its
MAC cycles, because it also counts the weight loads before the first tile is
full. A second batch of each run leaves the weight client one read ID, and there
WEIGHT_WAIT must count the array's waits, which it does (3.8 times the MAC
cycles in both).

The array-enable limit is checked after every batch of every case, not only in
the performance runs, against the reference model's count of 32x32 tiles. While
the array waits for a weight row in the middle of a vertex group, the whole
array holds and is not enabled, so the runs whose weight reads are throttled
(`weights_stall`, `weights_throttled`, the second batch of each weight-stream
run) and those that stop or abort during a wait (`weights_error_wait`,
`weights_abort_wait`) all keep within it.

Every case reports its aggregation and combination cycle split. The three
dataset shapes run over the whole graph in both job orders under `make
datasets`, with ReLU and the self term, bit for bit against the model:

| Graph | Order | Aggregation cycles | Combination cycles |
| --- | --- | --- | --- |
| IMDB-BIN (2,647 vertices, 28,624 edges, d = 144, d_out = 64, mean) | aggregate first | 52,126 | 24,517 |
| | combine first | 42,319 | 26,903 |
| Cora (2,708 vertices, 10,556 edges, d = 1,440, d_out = 128, sum) | aggregate first | 481,948 | 497,613 |
| | combine first | 489,832 | 500,495 |
| Citeseer (3,327 vertices, 9,104 edges, d = 3,712, d_out = 64, sum) | aggregate first | 1,053,727 | 1,061,248 |
| | combine first | 777,991 | 780,963 |

The two engines overlap, so the figures are not additive. Weights now stream
one row behind the array, so Citeseer's layer, which alternated weight loads
and compute before (1,773,947 combination cycles aggregate first), is bound by
aggregation. Cora's layer (d_in = 1,440, d_out = 128) is bound by combination,
and the aggregation engine waits for free buffer banks.

### Synthesis

`make synth` synthesizes each unit alone at the ASAP7 slow corner against
`syn/gna_top.sdc` (see `tools/README.rst`), and `make synth
SYNTH_TOPS=gna_top` synthesizes the whole top with each unit kept apart. The
constraints time every port against a port clock that stands for the
neighbouring units' registers. Synthesis gives it and the core clock the same
latency, so the ports see the registers' own clock edge. The estimate is the
synthesis tool's estimate of the layout, with buffer trees. The unrepaired
worst slack is of the netlist as it stands, without the buffers that layout
adds to nets of high fan-out.

| Top | Cells | Registers | Cell area (um2) | Macros | Macro area (um2) | Estimate slack (ps) | Worst slack, unrepaired (ps) | Failing endpoints, unrepaired |
| --- | --- | --- | --- | --- | --- | --- | --- | --- |
| gna_cmd | 12,555 | 3,231 | 1,758 | 0 | 0 | 0 | +34 | 0 |
| gna_mem | 26,810 | 6,789 | 3,710 | 28 | 2,601 | +14 | +33 | 0 |
| gna_edge | 56,646 | 15,052 | 8,416 | 68 | 9,460 | +144 | -60 | 3 |
| gna_sched | 41,756 | 9,942 | 5,982 | 4 | 1,101 | 0 | +44 | 0 |
| gna_gather | 88,344 | 20,756 | 12,735 | 112 | 100,822 | +15 | -1,429 | 51 |
| gna_simd | 620,181 | 98,887 | 87,837 | 440 | 40,963 | -22 | -1,148 | 9,179 |
| gna_abc | 20,704 | 4,785 | 3,160 | 32 | 88,060 | +68 | -143 | 240 |
| gna_comb | 680,500 | 138,212 | 99,774 | 155 | 62,316 | +72 | -53 | 16 |
| gna_top | 1,536,914 | 297,031 | 222,167 | 839 | 305,323 | +77 | -1,357 | 10,969 |

The whole top and every unit but gna_simd meet the 2,222 ps clock in the
estimate. gna_simd alone misses it by 22 ps (1.0%), in the mean multiply of
the finalization's requantization lanes. That module's own layout meets setup
at the slow corner by 42.8 ps (below), and the whole-top run meets the
estimate, so the miss is listed under known issues and the RTL is unchanged.
Every unit but the memory interface takes the pass start, stop and pass
configuration through registered copies near its loads, two cycles after the
command unit. What still fails unrepaired is the fan-out of nets that layout
buffers: the accumulator RAMs' address and enable nets in gna_simd, the
window's address and reservation paths in gna_gather, and the write port of
the bank RAMs in gna_abc. The groups that miss on logic alone are listed under
known issues.

### Layout

`make pnr` synthesizes each unit of `PNR_UNITS`, lays it out with the router
under the stock OpenROAD flow scripts from one `syn/pnr/config.mk` and the
same `syn/gna_top.sdc`, and checks the flow's reports (see `tools/README.rst`).
A layout passes with every net routed, no router DRC violation and no negative
setup or hold slack at the slow (WC) and fast (BC) corners at 450 MHz, with
minimum and maximum delays on every port. The block is far larger than one
layout, so it is laid out unit by unit at full size. gna_simd and gna_comb, of
over 600,000 cells each, are laid out by their modules at their shipped
parameters.

The neighbouring units' registers hang on the same balanced clock tree, so the
constraints time each port against a port clock whose latency is the unit's
own clock-tree insertion delay, and the core clock carries the same latency as
ideal latency until its tree is built. Each unit's figure is in
`syn/pnr/config.mk` with the run that gave it: the least insertion delay at the
register clock pins over both corners (always at BC) that a previous layout of
the unit measured. The tree shifts by a few ps when the figure changes, so the
release check fails a layout whose figure is above the insertion delay that it
measures itself, and a unit whose figure was too high is laid out again at the
measured one. Beyond that latency, port delays are 0.35 of the period at most
and 40 ps at least on inputs.

Slacks and insertion delays are in ps, measured by `make pnr` on the current
design. The insertion delay is the least at BC.

| Layout | Cells, synthesis | Cells, layout | Macros | Die (um2) | Setup WC | Setup BC | Hold BC | Hold WC | Insertion | Latency | DRC | Unrouted |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| gna_cmd | 12,555 | 22,276 | 0 | 4,007 | 132.7 | 385.1 | 8.4 | 32.7 | 75.0 | 74 | 0 | 0 |
| gna_mem | 26,810 | 62,010 | 28 | 24,004 | 247.7 | 433.3 | 7.0 | 49.8 | 108.0 | 96 | 0 | 0 |
| gna_abc | 20,704 | 76,089 | 32 | 157,384 | 235.6 | 442.7 | 6.7 | 61.9 | 199.4 | 196 | 0 | 0 |
| gna_simd_core | 70,006 | 125,899 | 90 | 44,189 | 487.8 | 903.7 | 7.0 | 42.5 | 153.1 | 141 | 0 | 0 |
| gna_simd_merge | 46,161 | 98,101 | 32 | 32,340 | 123.7 | 372.6 | 6.5 | 43.5 | 142.6 | 120 | 0 | 0 |
| gna_simd_final | 270,540 | 394,126 | 0 | 99,504 | 42.8 | 346.9 | 5.4 | 36.9 | 226.0 | 224 | 0 | 0 |
| gna_simd_requant | 4,540 | 5,791 | 0 | 1,879 | 66.8 | 353.6 | 8.8 | 24.6 | 45.7 | 45 | 0 | 0 |
| gna_simd_bias | 6,247 | 25,059 | 48 | 13,893 | 780.9 | 1,041.7 | 6.3 | 75.8 | 99.1 | 89 | 0 | 0 |
| gna_comb_array | 442,649 | 558,186 | 0 | 158,416 | 28.4 | 419.2 | 4.9 | 41.5 | 252.7 | 209 | 0 | 0 |
| gna_comb_skew | 83,953 | 137,456 | 24 | 40,179 | 540.9 | 942.6 | 7.6 | 40.2 | 139.7 | 137 | 0 | 0 |
| gna_comb_hold | 437 | 954 | 0 | 310 | 1,159.0 | 1,265.0 | 9.1 | 36.4 | 41.0 | 38 | 0 | 0 |
| gna_comb_deskew | 14,519 | 24,141 | 0 | 5,891 | 541.9 | 582.5 | 8.7 | 28.3 | 80.4 | 75 | 0 | 0 |
| gna_comb_param | 6,985 | 22,189 | 64 | 15,784 | 745.4 | 1,051.4 | 8.1 | 28.8 | 96.5 | 89 | 0 | 0 |
| gna_comb_out | 25,231 | 59,770 | 33 | 25,318 | 163.9 | 386.9 | 7.3 | 32.9 | 105.9 | 100 | 0 | 0 |
| gna_comb_lane | 3,455 | 4,868 | 0 | 1,528 | 409.8 | 1,136.8 | 9.2 | 23.5 | 46.7 | 46 | 0 | 0 |
| gna_comb_bypass | 2,919 | 4,955 | 0 | 1,520 | 118.6 | 385.8 | 9.8 | 19.3 | 47.4 | 44 | 0 | 0 |
| gna_comb_sched | 2,767 | 4,325 | 0 | 1,566 | 127.0 | 379.4 | 10.2 | 19.0 | 45.2 | 44 | 0 | 0 |
| gna_comb_loader | 2,439 | 3,662 | 0 | 1,324 | 180.4 | 402.0 | 9.8 | 17.6 | 44.8 | 43 | 0 | 0 |
| gna_comb_fetch | 491 | 794 | 0 | 475 | 278.0 | 455.6 | 10.2 | 19.5 | 34.6 | 31 | 0 | 0 |
| gna_comb_pe | 425 | 738 | 0 | 443 | 306.8 | 518.8 | 9.1 | 26.8 | 33.2 | 32 | 0 | 0 |

These 20 layouts pass. gna_simd_final holds the finalization's reciprocal
table, arbiter and 64 requantization lanes, and gna_comb_array the 1,024
processing elements. The array's latency comes from its previous layout
(209.9 ps), whose tree was shorter than that of this one.

Four layouts miss after two attempts each. Every miss is router DRC violations
at the pins of the 128x64 register-file macro, where an M5 track crosses an M4
pin and the router climbs to M5 in the narrow strip at the macro's edge. A
step after macro placement (`syn/pnr/macro_align.tcl`) moves each macro by
under half an M5 pitch so that its pins lie between the tracks. It cleared
gna_comb_out and most of gna_gather, and was not tried on gna_sched and
gna_edge. Best figures:

| Layout | Attempts | Best result |
| --- | --- | --- |
| gna_sched | utilization 45 and halo 5, then halo 10 | 380 DRC violations at one register file; a run at a latency above its insertion delay was clean, with setup +615.7 and hold +9.5 |
| gna_edge | halo 5, then halo 10 | 2,109 DRC violations; setup +204.8 and hold +10.0 after global routing |
| gna_gather | halo 5, then macros aligned | 11 DRC violations; setup +112.6 and hold +9.9 after global routing |
| gna_comb_wbuf | macros aligned, then also halo 10 | 3 DRC violations, one a short; setup +85.0 and hold +10.0 after global routing |

Under the constraints before this release, which timed the ports against the
ideal clock, gna_gather alone needed about 55,000 hold buffers and gna_abc
missed hold by 444 ps. gna_abc now passes, and the four misses are routing
faults at macro pins, not timing.

The glue of the units, that is the top modules of gna_simd, gna_comb and
gna_top with their clock gates, reset synchronizer, pass-control copies and
wiring, is not laid out, and neither is the units' floorplan at the top. The
buses between the units are as follows, in signals that the synthesized top
(`make synth SYNTH_TOPS=gna_top`) connects from one unit to another, so
constant and unused bits are left out:

| From | To | Signals |
| --- | --- | --- |
| gna_cmd | gna_mem, gna_edge, gna_sched, gna_gather, gna_simd, gna_abc, gna_comb | 277, 293, 104, 69, 556, 8, 291 |
| gna_mem | gna_cmd, gna_edge, gna_gather, gna_comb | 576, 526, 546, 537 |
| gna_edge | gna_cmd, gna_mem, gna_sched | 44, 46, 113 |
| gna_sched | gna_cmd, gna_edge, gna_gather, gna_simd, gna_abc | 1, 1, 53, 53, 45 |
| gna_gather | gna_cmd, gna_mem, gna_sched, gna_simd | 3, 67, 1, 2,136 |
| gna_simd | gna_cmd, gna_sched, gna_abc | 6, 23, 2,064 |
| gna_abc | gna_cmd, gna_sched, gna_comb | 1, 2, 557 |
| gna_comb | gna_cmd, gna_mem, gna_abc | 5, 612, 14 |

### Equivalence and gate level

`make eqcheck` proves each laid-out unit's synthesized and routed netlists
equal to its RTL, with the RAM macros compared at their pins and registers
matched freely (see `tools/README.rst` for what a proof claims). Both netlists
of each of the 20 passing layouts above are proven equivalent, 40 proofs, the
longest 189 s (the routed gna_comb_array). The synthesized netlists of the
four units whose layouts miss, gna_sched, gna_edge, gna_gather and
gna_comb_wbuf, are proven equivalent as well (`make eqcheck` with
`EQ_NETLISTS` naming the synthesized netlist alone).

`make eqcheck-glue` proves the top modules of gna_simd, gna_comb and gna_top
equal to their RTL with their modules as black boxes compared at their pins,
so that the clock gates, the pass-control copies, the array's hold copies and
the wiring between modules are proven. Each module is proven on its own by
`make eqcheck`. The glue is proven as synthesized, since it is not laid out.
All three proofs are equivalent, in about two seconds each, and a clock-gate
enable swapped or a control copy inverted in a copy of each glue netlist was
found not equivalent. The whole gna_simd in one proof, which ran out of time
before, was not run again.

`make gl` runs `dims_16` on the synthesized netlist of the whole top (`make
synth SYNTH_TOPS=gna_top`) from X, with the platform's cell models and
behavioural models of the macros. It passes with the same memory image,
counters and cycle counts as the RTL, and every control output (each VALID and
READY, pready_o, pslverr_o and irq_o) is known in all 2,731 cycles after reset.
It runs without timing and on one case.

### Verification

`make coverage` measured 99.8% of the RTL's lines (3,661 of 3,668) and 99.4% of
its branches (1,243 of 1,250), every case from a random initial state, with 44
of the 50 testbench cover bins hit. `make formal` proves the buffer coordinator,
the split slot table and the read ID pool at small sizes, and the array feed's
group spacing, early reads and prefetch through the array hold with the
combination scheduler, its fetch and the hold module at the shipped array size
and at 8 rows (k-induction, complete), in about 70 s. All 30 rows of `make
mutants` are killed, proven equivalent or waived with a reason. `make test-all`
passes all 110 cases.

The testbench checks the array-enable limit after every batch of every case,
and the interrupt monitor predicts IRQ_STATUS from the status writes, fetch
errors and register writes that it sees at the ports and checks irq_o in every
cycle under every mask. The array hold was reviewed by a reviewer who had no
part in it (see `doc/design_review.rst`).

### Release state

This is release 1.0. Every feature of the specification is in and tested, and
no data corruption or hang is known. At both corners, 20 layouts cover every
module of the block but four units, whose layouts miss with router DRC
violations at macro pins after two attempts each (see Layout and the known
issues): gna_sched, gna_edge, gna_gather and the combination engine's weight
buffer gna_comb_wbuf. Their synthesized netlists are proven equal to the RTL
by `make eqcheck`. The glue of the large units and of the top is proven as
synthesized and is not laid out.

## Known issues

- Layout misses after two attempts each (see Layout): gna_sched, gna_edge,
  gna_gather and gna_comb_wbuf end with router DRC violations at the pins of
  the 128x64 register-file macro (380, 2,109, 11 and 3 at best). The macro
  alignment that cleared gna_comb_out was not tried on gna_sched and gna_edge.
  gna_sched passed under the earlier constraints, whose hold buffers placed
  its cells differently. The glue of gna_simd, gna_comb and gna_top and the
  units' floorplan at the top are not laid out.
- The clock latency of each layout comes from a previous layout of the unit,
  because the tree shifts by a few ps when the latency changes. Every figure is
  at or below the insertion delay that its own layout measures, by up to
  43.7 ps in gna_comb_array, whose tree came out longer than in the layout
  before, and 0.85 of the clock-tree stage in gna_comb_wbuf.
- gna_simd synthesized alone misses the clock in the synthesis estimate by
  22 ps, in the mean multiply of the finalization's requantization lanes, and
  that group misses by 145 ps unrepaired on logic alone. gna_comb alone has two
  small unrepaired groups on logic alone, the bypass's row address step
  (7.6 ps) and a lane's add (2.3 ps). The layouts of gna_simd_final,
  gna_comb_bypass and gna_comb_lane meet setup at the slow corner by 42.8,
  118.6 and 409.8 ps, and the whole-top synthesis meets the estimate with no
  group missing on logic alone.
- Two record stores over 4,096 bits stay in flip-flops against the storage
  rule: the scheduler's record slots (6,096 bits) and the edge unit's bitmap
  cache line state (4,352 bits). Each is read at two entries in one cycle
  without a register stage, so one RAM would need two read ports, and moving
  either changes its unit's pipeline. See the storage list in
  `doc/verification.rst`.
- The weight loader keeps at most 16 requests of up to 16 beats in flight,
  scale and bias reads included, so a weight read quota above 16 gains nothing,
  and a quota below 16 slows the stream below the budget.
- The interrupt monitor allows the 8 cycles that the specification gives for
  a set of IRQ_STATUS. A failed descriptor fetch sets ERROR 7 cycles after its
  last beat, one cycle inside that bound.
- The pass guard of the command unit was widened by the two cycles of the
  pass-control copies by reasoning. No test fails with the old guard, because
  it already covered the shortest pass.
- The scheduler's per-core backlog estimate is frozen while its clock is
  stopped. It only steers requests, so this can cost speed, never results.
- The window-reuse cases `mut_window_shared` and `mut_window_local` bound the
  feature reads per row at 8 and 1.2. These bounds were chosen from
  measurements with a wide margin; the specification gives no figure.
- Two mutants are waived as equivalent with a written reason (see
  `dv/mutants/mutants.tsv`).
