# Andalusite-GNN

Andalusite-GNN is a graph neural network inference block. It runs one GCN,
GraphSAGE or GIN layer per job over graphs of up to 16 million vertices: a
four-core, 256-lane INT8 aggregation engine gathers and reduces each
destination vertex's sampled neighbours, and a 32x32 INT8 output-stationary
systolic array multiplies the aggregated rows by the layer's weights. Software
drives it through APB4 registers and a descriptor ring in memory, and all memory
traffic goes through one 512-bit AXI4 manager with 40-bit addresses. The block
runs on one clock, 450 MHz in ASAP7.

This is version 0.9 of the block; see Release state below for why it is not
release 1.0.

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
| `formal/` | Proofs of the buffer coordinator, the split slot table and the read ID pool |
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
| `make formal` | SymbiYosys proofs at small sizes (buffer coordinator, split slot table, read ID pool) |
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
| Lane utilization, disperse mode | at least 85% | 90.2% (window hit rate 88.7%) | `perf_lane_utilization` |
| Lane utilization, concentrated only | reported | 84.9% (window hit rate 89.8%) | `perf_lane_utilization` |
| Read channel busy on window misses | at least 85% | 92.7% | `perf_read_busy` |
| Feature bytes, half the blocks zero, against skipping off | at most 55% | 50.0% | `perf_feature_bytes` |
| Array enable, d_in = 16 (40 tiles) | at most 3,200 cycles | 1,817 cycles | `perf_array_enable` |
| Array enable, d_in = 3,712 (one isolated tile) | at most 3,776 cycles | 3,763 cycles | `perf_array_enable` |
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
counts 0.286 and 0.280 weight beats per cycle at the ports over the span of the
weight reads, and the combination engine is busy for 1.84 and 1.87 times its
MAC cycles, because it also counts the weight loads before the first tile is
full. A second batch of each run leaves the weight client one read ID, and there
WEIGHT_WAIT must count the array's waits, which it does (3.8 and 4.0 times the
MAC cycles).

Every case reports its aggregation and combination cycle split. The three
dataset shapes run over the whole graph in both job orders under `make
datasets`, with ReLU and the self term, bit for bit against the model:

| Graph | Order | Aggregation cycles | Combination cycles |
| --- | --- | --- | --- |
| IMDB-BIN (2,647 vertices, 28,624 edges, d = 144, d_out = 64, mean) | aggregate first | 52,126 | 24,506 |
| | combine first | 42,316 | 26,900 |
| Cora (2,708 vertices, 10,556 edges, d = 1,440, d_out = 128, sum) | aggregate first | 481,945 | 497,610 |
| | combine first | 489,829 | 500,492 |
| Citeseer (3,327 vertices, 9,104 edges, d = 3,712, d_out = 64, sum) | aggregate first | 1,053,733 | 1,061,251 |
| | combine first | 777,928 | 780,968 |

The two engines overlap, so the figures are not additive. Weights now stream
one row behind the array, so Citeseer's layer, which alternated weight loads
and compute before (1,773,947 combination cycles aggregate first), is bound by
aggregation. Cora's layer (d_in = 1,440, d_out = 128) is bound by combination,
and the aggregation engine waits for free buffer banks.

### Synthesis

`make synth` synthesizes each unit alone at the ASAP7 slow corner against
`syn/gna_top.sdc` (see `tools/README.rst`), and `make synth
SYNTH_TOPS=gna_top` synthesizes the whole top with each unit kept apart. The
estimate is the synthesis tool's estimate of the layout, with buffer trees. The
unrepaired worst slack is of the netlist as it stands, without the buffers that
layout adds to nets of high fan-out. Every unit and the whole top meet the
2,222 ps clock in the estimate.

| Top | Cells | Registers | Cell area (um2) | Macros | Macro area (um2) | Estimate slack (ps) | Worst slack, unrepaired (ps) | Failing endpoints, unrepaired |
| --- | --- | --- | --- | --- | --- | --- | --- | --- |
| gna_cmd | 12,608 | 3,231 | 1,760 | 0 | 0 | +1 | +62 | 0 |
| gna_mem | 26,526 | 6,789 | 3,695 | 28 | 2,601 | +20 | -24 | 1 |
| gna_edge | 56,839 | 15,052 | 8,423 | 68 | 9,460 | +221 | -88 | 24 |
| gna_sched | 41,666 | 9,942 | 5,973 | 4 | 1,101 | +16 | +42 | 0 |
| gna_gather | 88,547 | 20,756 | 12,733 | 112 | 100,822 | +1 | -1,435 | 124 |
| gna_simd | 615,111 | 98,887 | 87,392 | 440 | 40,963 | +4 | -1,902 | 9,301 |
| gna_abc | 20,697 | 4,785 | 3,158 | 32 | 88,060 | +139 | +226 | 0 |
| gna_comb | 656,127 | 133,996 | 97,030 | 155 | 62,316 | +51 | -174 | 5 |
| gna_top | 1,511,847 | 292,697 | 219,319 | 839 | 305,323 | +77 | -1,489 | 9,491 |

Every unit but the memory interface takes the pass start, stop and pass
configuration through registered copies near its loads, two cycles after the
command unit. What still fails unrepaired is, but for three small groups, the fan-out
of other nets: the accumulator RAMs' address and enable nets in gna_simd, the
back buffer's read pointer in gna_mem, and the window's reservation counters in
gna_gather. The groups that miss on logic alone are listed under known
issues.

### Layout

`make pnr` synthesizes each unit of `PNR_UNITS`, lays it out with the router
under the stock OpenROAD flow scripts from one `syn/pnr/config.mk` and the
same `syn/gna_top.sdc`, and checks the flow's reports (see `tools/README.rst`).
A layout passes with every net routed, no router DRC violation and no negative
setup or hold slack at the slow (WC) and fast (BC) corners at 450 MHz, with
minimum and maximum delays on every port. The block is far larger than one
layout, so it is laid out unit by unit at full size. gna_simd and gna_comb, of
over 600,000 cells each, are laid out by their modules at their shipped
parameters. Slacks are in ps, measured by `make pnr` on the current design:

| Layout | Cells, synthesis | Cells, layout | Macros | Die (um2) | Setup WC | Setup BC | Hold BC | Hold WC | DRC | Unrouted |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| gna_cmd | 12,608 | 25,712 | 0 | 4,012 | 101.7 | 370.7 | 8.6 | 29.4 | 0 | 0 |
| gna_mem | 26,526 | 74,977 | 28 | 23,953 | 76.1 | 375.4 | 1.0 | 73.5 | 0 | 0 |
| gna_sched | 41,666 | 62,281 | 4 | 16,792 | 560.1 | 1,012.7 | 8.6 | 73.0 | 0 | 0 |
| gna_simd_core | 70,059 | 131,109 | 90 | 44,200 | 260.9 | 876.0 | 5.4 | 66.0 | 0 | 0 |
| gna_simd_merge | 46,064 | 109,080 | 32 | 32,337 | 126.5 | 390.3 | 7.8 | 74.4 | 0 | 0 |
| gna_simd_bias | 6,247 | 26,689 | 48 | 13,893 | 581.3 | 951.7 | 7.8 | 75.5 | 0 | 0 |
| gna_simd_requant | 4,496 | 6,194 | 0 | 1,850 | 49.3 | 347.6 | 9.6 | 68.6 | 0 | 0 |
| gna_comb_param | 6,977 | 24,589 | 64 | 15,782 | 669.0 | 983.5 | 4.5 | 77.2 | 0 | 0 |
| gna_comb_deskew | 12,521 | 23,998 | 0 | 5,595 | 542.1 | 582.5 | 9.2 | 28.1 | 0 | 0 |
| gna_comb_lane | 3,453 | 5,251 | 0 | 1,528 | 402.5 | 1,112.1 | 9.3 | 71.7 | 0 | 0 |
| gna_comb_bypass | 2,919 | 5,559 | 0 | 1,519 | 78.1 | 376.8 | 9.4 | 46.6 | 0 | 0 |
| gna_comb_sched | 2,722 | 4,916 | 0 | 1,552 | 108.6 | 370.1 | 9.6 | 62.8 | 0 | 0 |
| gna_comb_loader | 2,438 | 3,933 | 0 | 1,325 | 157.1 | 391.4 | 10.4 | 50.8 | 0 | 0 |
| gna_comb_fetch | 493 | 854 | 0 | 476 | 280.9 | 457.3 | 10.3 | 44.8 | 0 | 0 |
| gna_comb_pe | 412 | 747 | 0 | 436 | 261.3 | 513.6 | 10.9 | 52.6 | 0 | 0 |

These 15 layouts pass. Five more do not, after two attempts or more each on
the design before its pass-control copies (best figures, from the flow's
reports after global routing where the layout stopped earlier):

| Layout | Result |
| --- | --- |
| gna_abc | hold -443.8 ps at BC after the clock tree, setup -0.5 ps (60% utilization); at 50% the same hold miss, and at 70% the macro placer found no arrangement |
| gna_gather | 3,276 router DRC violations and unrouted nets, setup +74.5 ps and hold +10.1 ps after global routing, with about 55,000 hold buffers |
| gna_edge | 1,623 router DRC violations (3,017 at the first attempt), setup +144.3 ps and hold +10.0 ps after global routing |
| gna_comb_out | 446 router DRC violations, setup +72.7 ps and hold +10.1 ps after global routing |
| gna_comb_wbuf | 1,388 router DRC violations, routing stopped |

Not laid out at all: the finalization of gna_simd (270,742 cells, of which only
its requantization lane is laid out), the array of gna_comb (about 385,000
cells, only its processing element), the array feed gna_comb_skew (79,000
cells), the reciprocal table, the top module of each of the two large units,
and gna_top, whose glue holds the clock gates and reset synchronizer.

### Equivalence and gate level

`make eqcheck` proves each laid-out unit's synthesized and routed netlists
equal to its RTL, with the RAM macros compared at their pins and registers
matched freely (see `tools/README.rst` for what a proof claims). Both netlists
of each of the 15 passing layouts above are proven equivalent. The whole
gna_simd, the only unit with clock gates inside, ended without an answer when
its budget of 3,600 s ran out, so its clock gates are proven nowhere.

`make gl` runs `dims_16` on the synthesized netlist of the whole top (`make
synth SYNTH_TOPS=gna_top`) from X, with the platform's cell models and
behavioural models of the macros. It passes with the same memory image,
counters and cycle counts as the RTL, and every control output (each VALID and
READY, pready_o, pslverr_o and irq_o) is known in all 2,728 cycles after reset.
It runs without timing and on one case.

### Verification

`make coverage` measured 99.8% of the RTL's lines and 99.4% of its branches,
every case from a random initial state, `make formal` proves the buffer
coordinator, the split slot table and the read ID pool at small sizes, and all
30 rows of `make mutants` are killed, proven equivalent or waived with a
reason. `make test-all` passes all 99 cases.

### Release state

This is version 0.9, not release 1.0. It has every feature of the
specification, and no data corruption or hang is known, but a release also
passes `make pnr` for the whole block, and five layouts fail and several
modules are not laid out (above).

## Known issues

- Layout misses (see Layout): gna_abc misses hold by 444 ps at the fast
  corner, gna_gather, gna_edge, gna_comb_out and gna_comb_wbuf end with router
  DRC violations, and the finalization, the array, the array feed and the glue
  of the two large units and of the top are not laid out. These five layouts
  were last tried on the design before its pass-control copies, so their
  figures are of that design. The 15 passing layouts are of the current
  design.
- Hold on input ports: the constraints time every input at a minimum delay of
  40 ps from the ideal clock edge, while the registers behind it see the
  propagated clock tree, 150 to 480 ps later. Each input-to-register path
  therefore takes about the tree latency as hold padding, which adds tens of
  thousands of hold buffers on the larger dies (a third of gna_mem's cell
  count) and is behind the hold miss of gna_abc and the congestion of
  gna_gather. The constraints are unchanged, because a minimum input delay that
  includes the neighbouring unit's clock tree would ease them.
- Timing rests on the layouts above and, for the rest of the design, on the
  synthesis estimate, which every unit and the whole top meet. Unrepaired,
  three groups miss on logic alone: in the whole top, the merge unit's RAM read
  into its add by 30.4 ps and the write-back's row address step by 15.7 ps, and
  in gna_comb alone, the configuration copy into the bypass's block address by
  1.1 ps. Runs differ by tens of ps: the whole-top run before the last change
  to the memory interface had the merge group at 36.8 ps and, in place of the
  row address, the SIMD cores' point slot at about 9 ps. The merge unit's
  layout meets setup at the slow corner by 126.5 ps, and the write-back's
  (gna_comb_out) had +72.7 ps after global routing before its DRC miss.
- `make eqcheck` proves the laid-out units only. The whole gna_simd, with the
  clock gates of its cores, ended without an answer in 3,600 s, and the glue
  between the modules of gna_simd and gna_comb is in no routed proof.
- The array feed keeps the next block of each array row in two RAM banks by
  row parity, reading a row's block one cycle early when two rows of one bank
  switch together. This relies on two properties of the combination scheduler
  and its fetch: vertex groups start at least 32 cycles apart, and a row read
  early is not refilled before it takes its block. The feed's checker asserts
  both in simulation; they are not proven.
- When the array waits for weights in the middle of a vertex group, its enable
  stays on while the operands already in the array drain, so ARRAY_CYCLES can
  exceed MAC cycles plus 64 per tile (21,483 against 16,512 in
  `weights_stall`, whose weight reads are throttled). The target holds in every
  run where WEIGHT_WAIT stays 0, including both weight-stream runs.
- The weight loader keeps at most 16 requests of up to 16 beats in flight,
  scale and bias reads included, so a weight read quota above 16 gains nothing,
  and a quota below 16 slows the stream below the budget. The testbench finds
  the weight client's reads by address, so a bias read of a combine-first job,
  which the command unit makes, is not counted.
- The pass guard of the command unit was widened by the two cycles of the
  pass-control copies by reasoning. No test fails with the old guard, because
  it already covered the shortest pass.
- No case makes the bypass's halved tile multiply carry between its halves;
  its bound checker asserts the split product against the whole one in every
  case.
- The scheduler's record slots hold 6,096 bits in eight field arrays of at most
  3,072 bits each, so they stay in flip-flops under the storage rule as it is
  applied, one array at a time.
- The interrupt monitor cannot see when the block sets an IRQ_STATUS bit, so
  under a partial mask it compares irq_o with IRQ_STATUS & IRQ_ENABLE only in
  the cycles in which IRQ_STATUS is read.
- The scheduler's per-core backlog estimate is frozen while its clock is
  stopped. It only steers requests, so this can cost speed, never results.
- The window-reuse cases `mut_window_shared` and `mut_window_local` bound the
  feature reads per row at 8 and 1.2. These bounds were chosen from
  measurements with a wide margin; the specification gives no figure.
- Two mutants are waived as equivalent with a written reason (see
  `dv/mutants/mutants.tsv`).
