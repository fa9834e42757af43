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
- 64 outstanding AXI reads with out-of-order returns, bursts split at 4 KiB,
  weighted arbitration with programmable shares and per-client ID quotas.
- Performance counters for every target below.

The specification of ports, registers, descriptor, memory formats and
arithmetic is [doc/interface.rst](doc/interface.rst). The design review is
[doc/design_review.rst](doc/design_review.rst), and the software header is
[sw/gna_regs.h](sw/gna_regs.h).

## Repository

| Folder | Contents |
| --- | --- |
| `rtl/` | Design, one folder per unit, file lists `gna.f` (design) and `gna_checkers.f` (bound assertions) |
| `dv/` | Testbench (`tb/`), reference model (`model/`), generators (`gen/`), test cases (`tests/cases/`), unit testbench of the memory interface (`unit/mem/`), mutant table (`mutants/`) |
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
| `make elab` | Synthesis read of `gna_top`, refusing latches, combinational loops and undriven or multiply driven nets |
| `make formal` | SymbiYosys proofs at small sizes (buffer coordinator, split slot table, read ID pool) |
| `make coverage` | Every top-level case in a Verilator build with line and branch coverage, failing below 90%; exclusions in `dv/coverage/exclusions.txt`, each with its reason |
| `make mutants` | The 30 deliberate test bugs of `dv/mutants/mutants.tsv`, each against its catching test |
| `make test` | The memory interface's unit testbench and the top-level cases tagged `ci`, each from a random register state, against the reference model, including the four performance-target cases |

Further targets: `make test-all` runs every top-level case but the whole
dataset graphs, `make datasets` runs those, `make perf` runs the cases that
measure the performance targets, and `make synth` synthesizes and times the
design (unit by unit, or the whole top with `SYNTH_TOPS=gna_top`). You need
Python 3 with NumPy and SciPy, Verilator, slang, SymbiYosys with eqy and the
tools listed in `tools/README.rst`. See [doc/verification.rst](doc/verification.rst)
for the test plan.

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
| Lane utilization, disperse mode | at least 85% | 90.4% (window hit rate 88.7%) | `perf_lane_utilization` |
| Lane utilization, concentrated only | reported | 85.9% (window hit rate 89.6%) | `perf_lane_utilization` |
| Read channel busy on window misses | at least 85% | 92.5% | `perf_read_busy` |
| Feature bytes, half the blocks zero, against skipping off | at most 55% | 49.9% | `perf_feature_bytes` |
| Array enable, d_in = 16 (40 tiles) | at most 3,200 cycles | 1,817 cycles | `perf_array_enable` |
| Array enable, d_in = 3,712 (one isolated tile) | at most 3,776 cycles | 3,763 cycles | `perf_array_enable` |

The lane-utilization graph has 4,096 vertices with power-law degrees (average
8, maximum 64 times the average) and 256-byte rows, numbered so that each
vertex's sources lie within 512 vertices of it, as a graph partitioner would
place them, so that the 1,024-row window holds them. The read-busy graph has
16,384 vertices with random sources, dense 256-byte rows and a read latency
uniform in 100 to 250 cycles, so nearly every request misses the window. The
feature-bytes run zeroes half of the 64-byte blocks at random and compares the
same job with and without skipping.

Every case reports its aggregation and combination cycle split. The three
dataset shapes run over the whole graph in both job orders under `make
datasets`, with ReLU and the self term, bit for bit against the model:

| Graph | Order | Aggregation cycles | Combination cycles |
| --- | --- | --- | --- |
| IMDB-BIN (2,647 vertices, 28,624 edges, d = 144, d_out = 64, mean) | aggregate first | 52,109 | 24,629 |
| | combine first | 42,299 | 27,229 |
| Cora (2,708 vertices, 10,556 edges, d = 1,440, d_out = 128, sum) | aggregate first | 487,624 | 503,083 |
| | combine first | 488,863 | 499,447 |
| Citeseer (3,327 vertices, 9,104 edges, d = 3,712, d_out = 64, sum) | aggregate first | 1,751,916 | 1,773,947 |
| | combine first | 1,404,444 | 1,418,543 |

The two engines overlap, so the figures are not additive. At d = 1,440 and
above, the combination engine sets the pace and the aggregation engine waits
for free buffer banks.

`make coverage` measured 99.8% of the RTL's lines and 99.3% of its branches,
and all 30 rows of `make mutants` are killed, proven equivalent or waived with
a reason.

## Known issues

- Timing at 450 MHz is not shown to close. After two rounds of synthesis of
  the whole design and pipelining, `make synth SYNTH_TOPS=gna_top` gives
  2.93 million cells (431,740 um2 of cells and 372 macros of 262,631 um2), and
  the synthesis tool's layout estimate meets the 2,222 ps clock with 31 ps to
  spare. Timed as it stands, without the buffers that layout adds, the netlist
  has 81 failing endpoints, worst -755 ps. All but four of their groups lose
  more on nets of high fan-out than they miss by. The four that miss on logic
  alone, by 37 ps at most, are the command unit's configuration to the
  combination scheduler's row address, two stages of the edge sampler, and the
  combination tile queue to its bitmap base.
- Layout (`make pnr`), equivalence of routed netlists and the gate-level run
  from unknown state are not run; they belong to a release, not to this
  landing. Hold at the fast corner, checked before clock-tree synthesis, misses
  by 17 to 53 ps in every unit, on short paths that layout's hold repair is
  expected to fix; this is unverified.
- The gather staging and the write-back row FIFO (up to 18,752 bits) are
  flip-flop FIFOs, so synthesis runs with its register-array limit raised to
  32,768 bits.
- When the weight matrix does not fit in the weight buffer, the loader keeps
  at most 32 weight beats in flight, about 0.18 beat per cycle at a read
  latency of 100 to 250 cycles against the 0.5 the plan budgets. Layers such as
  Cora's (d_in 1,440, d_out 128) are then combination-bound.
- Under synthesis the 1R1W macros leave a read of the word being written in the
  same cycle undefined. The SIMD merge unit forwards such reads; the other
  units have not been checked for reliance on it.
- The memory interface holds a read error and a write error of the same cycle
  in a small queue. The specification does not say which one is reported first,
  so no case covers the collision.
- The scheduler's per-core backlog estimate is frozen while its clock is
  stopped. It only steers requests, so this can cost speed, never results.
- The window-reuse cases `mut_window_shared` and `mut_window_local` bound the
  feature reads per row at 8 and 1.2. These bounds were chosen from
  measurements with a wide margin; the specification gives no figure.
- Two mutants are waived as equivalent with a written reason (see
  `dv/mutants/mutants.tsv`).
