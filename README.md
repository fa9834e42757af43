# Andalusite-GNN

Andalusite-GNN is a graph neural network inference block. It runs one GCN,
GraphSAGE or GIN layer per job over graphs of up to 16 million vertices: a
four-core, 256-lane INT8 aggregation engine gathers and reduces each
destination vertex's sampled neighbours, and a 32x32 INT8 output-stationary
systolic array multiplies the aggregated rows by the layer's weights. Software
drives it through APB4 registers and a descriptor ring in memory, and all memory
traffic goes through one 512-bit AXI4 manager with 40-bit addresses. The block
runs on one clock, 450 MHz in ASAP7.

This is release 1.0 of the block. Every feature of the specification is in and
tested, and no data corruption or hang is known. The measured figures, layouts
and proofs are summarized below and given in full in
[doc/results.rst](doc/results.rst).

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
| `dv/` | Testbench (`tb/`), reference model (`model/`), generators (`gen/`), test cases (`tests/cases/`), unit testbenches of the memory interface, the FIFO, the SIMD core and the subgraph table (`unit/`), mutant table (`mutants/`) |
| `formal/` | Proofs of the buffer coordinator, the split slot table, the read ID pool and the array feed |
| `syn/` | Timing constraints |
| `doc/` | Specification of ports, registers, descriptor, memory formats and arithmetic ([interface.rst](doc/interface.rst)), design review ([design_review.rst](doc/design_review.rst)), verification plan ([verification.rst](doc/verification.rst)) and measured results ([results.rst](doc/results.rst)) |
| `sw/` | Software register header ([gna_regs.h](sw/gna_regs.h)) |
| `tools/` | Tool commands and versions, see [tools/README.rst](tools/README.rst) |

## Building and testing

The test command is `make ci`, which runs the first six targets below. You need
Python 3 with NumPy and SciPy, Verilator, slang, SymbiYosys with eqy and the
tools listed in [tools/README.rst](tools/README.rst), which also says which
tool runs each step. The test plan is
[doc/verification.rst](doc/verification.rst).

| Target | What it runs |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the design with its checkers, and slang on the top-level, unit and gate-level testbenches; waivers in `rtl/lint/waivers.vlt`, each with its reason |
| `make elab-gates` | Synthesis read of `gna_top` (`make elab`), refusing latches, combinational loops and undriven or multiply driven nets, then a trace of each register that its clock-gate warning names to the gate enables it reaches, failing on one that reaches none (see `tools/README.rst`) |
| `make formal` | SymbiYosys proofs (buffer coordinator, split slot table, read ID pool at small sizes, and the array feed with the combination scheduler) |
| `make coverage` | Every top-level case in a Verilator build with line and branch coverage, each from a random initial state, failing below 90%; exclusions in `dv/coverage/exclusions.txt`, each with its reason |
| `make mutants` | The 30 deliberate test bugs of `dv/mutants/mutants.tsv`, each against its catching test |
| `make test` | The unit testbenches (`make unit`: memory interface, FIFO, SIMD core, subgraph table) and the top-level cases tagged `ci`, each from a random register state, against the reference model, including the performance-target cases |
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

`make synth` synthesizes each unit at the ASAP7 slow corner. The whole top and
every unit but gna_simd meet the 2,222 ps clock in the synthesis estimate, and
gna_simd misses it by 22 ps (see the known issues).

`make pnr` lays out the block unit by unit, and gna_simd and gna_comb by their
modules. At both corners, 20 layouts pass the release check and cover every
module of the block but four units, whose layouts miss after two attempts each
with router DRC violations at the pins of the 128x64 register-file macro. At
best, gna_sched ends with 380 violations, gna_edge with 2,109, gna_gather with
11 and the combination engine's weight buffer gna_comb_wbuf with 3. `make
eqcheck` proves both netlists of every passing layout and the synthesized
netlists of the four misses equal to the RTL. The glue of the large units and
of the top is proven as synthesized (`make eqcheck-glue`) and is not laid out.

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
