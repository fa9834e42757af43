# Andalusite-GNN

Andalusite-GNN is a graph neural network inference block. It runs one GCN,
GraphSAGE or GIN layer per job over graphs of up to 16 million vertices: a
four-core, 256-lane INT8 aggregation engine gathers and reduces each
destination vertex's sampled neighbours, and a 32x32 INT8 output-stationary
systolic array multiplies the aggregated rows by the layer's weights. Software
drives it through APB4 registers and a descriptor ring in memory, and all memory
traffic goes through one 512-bit AXI4 manager with 40-bit addresses. The block
runs on one clock, 450 MHz in ASAP7.

This is release 1.1 of the block. Every feature of the specification is in and
tested, no data corruption or hang is known, and every unit and module is laid
out at both corners. The measured figures, layouts and proofs are summarized
below and given in full in [doc/results.rst](doc/results.rst).

The repository also holds the first parts of a companion block for mini-batch
serving, the subgraph engine gna_subgraph_top, which samples the multi-hop
neighbourhood of a batch of seed vertices and writes it as one small graph per
hop. Its specification ([doc/subgraph.rst](doc/subgraph.rst)), register
header and reference model are in, with three of its units: the
global-to-local table (with its own testbench and a bounded proof), the write
unit and the command unit (each with its own testbench). Its other units and
its top are not built yet (see the known issues).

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

## Repository

| Folder | Contents |
| --- | --- |
| `rtl/` | Design, one folder per unit, file lists `gna.f` (design) and `gna_checkers.f` (bound assertions) |
| `dv/` | Testbench (`tb/`), reference model (`model/`), generators (`gen/`), test cases (`tests/cases/`), unit testbenches of the memory interface, the FIFO, the SIMD core and the subgraph table, write unit and command unit (`unit/`), mutant table (`mutants/`) |
| `rtl/subgraph/` | Subgraph engine units built so far, file lists `subgraph.f` and `subgraph_checkers.f` |
| `formal/` | Proofs of the buffer coordinator, the split slot table, the read ID pool, the array feed and the subgraph table |
| `syn/` | Timing constraints |
| `doc/` | Specification of ports, registers, descriptor, memory formats and arithmetic ([interface.rst](doc/interface.rst)), design review ([design_review.rst](doc/design_review.rst)), verification plan ([verification.rst](doc/verification.rst)), measured results ([results.rst](doc/results.rst)) and the subgraph engine's specification ([subgraph.rst](doc/subgraph.rst)) |
| `sw/` | Software register headers ([gna_regs.h](sw/gna_regs.h), [gna_subgraph_regs.h](sw/gna_subgraph_regs.h)) |
| `tools/` | Tool commands and versions, see [tools/README.rst](tools/README.rst) |

## Building and testing

The test command is `make ci`, which runs the first six targets below. You need
Python 3 with NumPy and SciPy, Verilator, slang, SymbiYosys with eqy and the
tools listed in [tools/README.rst](tools/README.rst), which also says which
tool runs each step. The test plan is
[doc/verification.rst](doc/verification.rst).

| Target | What it runs |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the design and on the subgraph engine's units with their checkers, and slang on the top-level, unit and gate-level testbenches; waivers in `rtl/lint/`, each with its reason |
| `make elab-gates` | Synthesis read of `gna_top` and of the subgraph engine's units (`make elab`), refusing latches, combinational loops and undriven or multiply driven nets, then a trace of each register that its clock-gate warning names to the gate enables it reaches, failing on one that reaches none (see `tools/README.rst`) |
| `make formal` | SymbiYosys proofs (buffer coordinator, split slot table, read ID pool at small sizes, the array feed with the combination scheduler, and the subgraph table at a small size to 20 steps) |
| `make coverage` | Every top-level case in a Verilator build with line and branch coverage, each from a random initial state, failing below 90%; exclusions in `dv/coverage/exclusions.txt`, each with its reason |
| `make mutants` | The 30 deliberate test bugs of `dv/mutants/mutants.tsv`, each against its catching test |
| `make test` | The unit testbenches (`make unit`: memory interface, FIFO, SIMD core, subgraph table, write unit and command unit) and the top-level cases tagged `ci`, each from a random register state, against the reference model, including the performance-target cases |
| `make test-all` | Every top-level case but the whole dataset graphs |
| `make datasets` | The whole dataset graphs in both job orders |
| `make perf` | The cases that measure the performance targets |
| `make gl` | One case on the synthesized netlist of the top (see `dv/gl/README.rst`) |
| `make synth` | Synthesis and timing, unit by unit, or of the whole top with `SYNTH_TOPS=gna_top` |
| `make pnr` | Layout of each unit and the check of every layout against the sign-off criteria |
| `make eqcheck` | Equivalence of each unit's synthesized and routed netlists with the RTL |
| `make eqcheck-glue` | Equivalence of the glue of `gna_simd`, `gna_comb` and `gna_top` with the RTL |

## Measured results

Every case of this table is also run by `make test`, and a missed target fails
the case. [doc/results.rst](doc/results.rst) describes each run.

| Figure | Target | Measured | Make target and case |
| --- | --- | --- | --- |
| Lane utilization, disperse mode | at least 85% | 89.8% (window hit rate 88.8%) | `make perf`, `perf_lane_utilization` |
| Lane utilization, concentrated only | reported | 84.9% (window hit rate 89.7%) | `make perf`, `perf_lane_utilization` |
| Read channel busy on window misses | at least 85% | 92.5% | `make perf`, `perf_read_busy` |
| Feature bytes, half the blocks zero, against skipping off | at most 55% | 50.1% | `make perf`, `perf_feature_bytes` |
| Array enable, d_in = 16 (40 tiles) | at most 3,200 cycles | 1,874 cycles | `make perf`, `perf_array_enable` |
| Array enable, d_in = 3,712 (one isolated tile) | at most 3,776 cycles | 3,763 cycles | `make perf`, `perf_array_enable` |
| Array enable, d_in = 4,096 with the array waiting 8,512 cycles for weights (4 tiles) | at most 16,640 cycles | 16,510 cycles | `make test`, `weights_stall` |
| Weight wait, Citeseer's layer (d_in = 3,712, d_out = 64, six tiles) | at most 10% of MAC cycles | 0.0% (0 of 44,544) | `make perf`, `perf_weight_stream_citeseer` |
| Weight wait, d_in = 4,096, d_out = 64 (six tiles) | at most 10% of MAC cycles | 0.0% (0 of 49,152) | `make perf`, `perf_weight_stream_4096` |

## Synthesis and layout

`make synth` synthesizes each unit at the ASAP7 slow corner. Every unit and
the whole top meet the 2,222 ps clock in the synthesis estimate. No unit
synthesized alone has a group of failing paths that misses on logic alone,
that is by more than the delay of its nets over the slew limit, which layout
buffers. The whole top has four such groups (see the known issues).

`make pnr` lays out the block unit by unit, and gna_simd and gna_comb by their
modules. At both corners all 24 layouts pass the release check: every net
routed, no router DRC violation and no negative setup or hold slack. The
register-file pins that stopped four layouts in release 1.0 are cleared by
aligning the macros to the M5 tracks and by blocking M5 over the strip between
each regfile's pins and its obstruction. `make eqcheck` proves the synthesized
and routed netlists of every layout equal to the RTL. The glue of the large
units and of the top is proven as synthesized (`make eqcheck-glue`) and is not
laid out.

## Known issues

- The glue of gna_simd, gna_comb and gna_top and the units' floorplan at the
  top are not laid out.
- The clock latency of each layout comes from a previous layout of the unit or
  a share of its clock-tree stage, because the tree shifts by a few ps when the
  latency changes. Every figure is at or below the insertion delay that its own
  layout measures, by up to 43.7 ps in gna_comb_array, 43.6 ps in
  gna_comb_wbuf and 36.1 ps in gna_gather.
- The whole-top synthesis meets the estimate but has four groups that miss on
  logic alone, which change from run to run with small changes elsewhere: the
  merge unit's RAM read into its add (60.7 ps) and into its RAM's write data
  (51.6 ps), the memory interface's ID pool into its arbiter (57.6 ps) and the
  bias RAM's read into the finalization's output (19.8 ps past its slow nets).
  No unit synthesized alone has one, and the layouts of those modules meet
  setup at the slow corner. The mean multiply of gna_simd, with a copy of the
  reciprocal in each lane, still misses by up to 187 ps unrepaired, within the
  delay of its nets over the slew limit. Synthesized alone for their layouts,
  gna_simd_final keeps the scale multiply (58.7 ps) and a port path (31.2 ps)
  on logic alone, and gna_comb_out two port paths (16.9 and 11.5 ps). Their
  layouts meet setup at the slow corner by 79.4 and 152.6 ps.
- The subgraph engine gna_subgraph_top is specified, and its model, table,
  write unit and command unit are built, but its walk, fetch, top, top-level and
  system testbenches are not built. The write unit has no clock gate of its own
  yet, and a beat waits a cycle for the buffer's write port, so a stream takes
  at most 16 entries in 17 cycles. The sampler shared with gna_edge, and
  sample limits other than powers of two in gna_top, are not in yet.
- Ten top-level cases of the subgraph engine fail and are listed in
  `dv/tests/known_issues.txt`. After a read or write error during a hop,
  error 5 or 6 in a hop, an ABORT during a hop or a table overflow, the block
  sets the error registers and STATUS.ERROR but stays busy with no transfer
  open and never writes the status record. A stop after the last hop's reads,
  such as errors 9 and 10 at the end of a hop, completes. The Verilator build
  of `make coverage-subgraph` stops at a combinational loop that Verilator
  reports in the fetch unit (UNOPTFLAT), so no coverage of the top is measured.
- The subgraph table's proof is bounded at 20 steps (small table, 4-bit keys).
  An unbounded proof did not finish. Its vertex list is one single-port RAM, so
  the walk's reads wait in every cycle that assigns a new local ID.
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
