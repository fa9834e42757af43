# Andalusite-GNN

Andalusite-GNN is a graph neural network inference block. It runs one GCN,
GraphSAGE or GIN layer per job over graphs of up to 16 million vertices: a
four-core, 256-lane INT8 aggregation engine gathers and reduces each
destination vertex's sampled neighbours, and a 32x32 INT8 output-stationary
systolic array multiplies the aggregated rows by the layer's weights. Software
drives it through APB4 registers and a descriptor ring in memory, and all memory
traffic goes through one 512-bit AXI4 manager with 40-bit addresses. The block
runs on one clock, 450 MHz in ASAP7.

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
| Lane utilization, disperse mode | at least 85% | 90.1% (window hit rate 88.8%) | `perf_lane_utilization` |
| Lane utilization, concentrated only | reported | 84.7% (window hit rate 89.9%) | `perf_lane_utilization` |
| Read channel busy on window misses | at least 85% | 92.7% | `perf_read_busy` |
| Feature bytes, half the blocks zero, against skipping off | at most 55% | 49.8% | `perf_feature_bytes` |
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
counts 0.288 and 0.282 weight beats per cycle at the ports over the span of the
weight reads, and the combination engine is busy for 1.83 and 1.86 times its
MAC cycles, because it also counts the weight loads before the first tile is
full. A second batch of each run leaves the weight client one read ID, and there
WEIGHT_WAIT must count the array's waits, which it does (5.0 and 5.1 times the
MAC cycles).

Every case reports its aggregation and combination cycle split. The three
dataset shapes run over the whole graph in both job orders under `make
datasets`, with ReLU and the self term, bit for bit against the model:

| Graph | Order | Aggregation cycles | Combination cycles |
| --- | --- | --- | --- |
| IMDB-BIN (2,647 vertices, 28,624 edges, d = 144, d_out = 64, mean) | aggregate first | 52,129 | 24,506 |
| | combine first | 42,301 | 26,903 |
| Cora (2,708 vertices, 10,556 edges, d = 1,440, d_out = 128, sum) | aggregate first | 481,928 | 497,608 |
| | combine first | 489,868 | 500,494 |
| Citeseer (3,327 vertices, 9,104 edges, d = 3,712, d_out = 64, sum) | aggregate first | 1,053,665 | 1,061,183 |
| | combine first | 777,981 | 780,930 |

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
| gna_mem | 26,531 | 6,787 | 3,693 | 28 | 2,601 | +43 | -55 | 419 |
| gna_edge | 56,839 | 15,052 | 8,423 | 68 | 9,460 | +221 | -88 | 24 |
| gna_sched | 41,666 | 9,942 | 5,973 | 4 | 1,101 | +16 | +42 | 0 |
| gna_gather | 88,547 | 20,756 | 12,733 | 112 | 100,822 | +1 | -1,435 | 124 |
| gna_simd | 615,111 | 98,887 | 87,392 | 440 | 40,963 | +4 | -1,902 | 9,301 |
| gna_abc | 20,697 | 4,785 | 3,158 | 32 | 88,060 | +139 | +226 | 0 |
| gna_comb | 656,127 | 133,996 | 97,030 | 155 | 62,316 | +51 | -174 | 5 |
| gna_top | 1,512,315 | 292,695 | 219,330 | 839 | 305,323 | +50 | -1,629 | 9,572 |

Every unit but the memory interface takes the pass start, stop and pass
configuration through registered copies near its loads, two cycles after the
command unit. What still fails unrepaired is, with two exceptions, the fan-out
of other nets: the accumulator RAMs' address and enable nets in gna_simd, the
reset in gna_mem, and the window's reservation counters in gna_gather. The two
groups that miss on logic alone are listed under known issues.

`make coverage` measured 99.8% of the RTL's lines and 99.4% of its branches,
from a random initial state, and all 30 rows of `make mutants` are killed,
proven equivalent or waived with a reason.

## Known issues

- Timing at 450 MHz is shown only by the synthesis tool's layout estimate.
  Every unit synthesized alone meets it (table above), but with only 2 to
  11 ps to spare in six of the eight units. Timed as they stand, without the buffers
  that layout adds, gna_simd (-1,782 ps, 9,292 failing endpoints, mostly the
  fan-out of the accumulator RAMs' address and enable nets), gna_gather
  (-1,067 ps), gna_comb (-226 ps) and gna_mem (-168 ps) fail. The control nets
  of high fan-out (stop, flush, pass start and pass configuration) are not yet
  distributed through registered copies near their loads.
  `make synth SYNTH_TOPS=gna_top` gives 1,507,250 cells (218,619 um2 of cells
  and 839 macros of 305,323 um2, against 2.93 million cells before the storage
  change), and the estimate meets the 2,222 ps clock with 13 ps to spare.
  Unrepaired, the whole top has 9,447 failing endpoints in 64 groups, worst
  -1,388 ps. All but eight groups lose more on nets of high fan-out than they
  miss by. The eight that miss on logic alone, by 48 ps at most, are the
  combination scheduler's 40-bit bitmap-base and row-address adds (three
  groups, up to 48 ps), and by 12 ps or less the finalization's control into its
  mean multiply, the pass configuration into the write-back's row FIFO stage and
  row address, the buffer coordinator's oldest bank into the bypass map address,
  and the weight loader's state into its ring count. The four groups of the
  previous landing that missed on logic alone no longer fail. Runs differ by
  tens of ps: the same top before the last change to the array feed met the
  estimate by 75 ps, with four different groups missing on logic alone by up
  to 41 ps.
- Layout (`make pnr`) and the equivalence of routed netlists are not run; they
  belong to a release. Hold at the fast corner is unchecked.
  `make gl` runs `dims_16` on the synthesized netlist of `gna_top` from X,
  with the platform's cell models and behavioural models of the macros, and it
  passes with the same memory image, counters and cycle counts as the RTL, and
  every control output known in every cycle after reset. It runs without
  timing, and only one case on one seed.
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
- The weight loader keeps at most 16 requests of 16 beats in flight, so a
  weight read quota above 16 gains nothing, and a quota below 16 slows the
  stream below the budget.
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
