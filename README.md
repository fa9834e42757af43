# Andalusite-GNN

Andalusite-GNN is a graph neural network inference block. It runs one GCN,
GraphSAGE or GIN layer per job over graphs of up to 16 million vertices: a
four-core, 256-lane INT8 aggregation engine gathers and reduces each
destination vertex's sampled neighbours, and a 32x32 INT8 output-stationary
systolic array multiplies the aggregated rows by the layer's weights. Software
drives it through APB4 registers and a descriptor ring in memory, and all memory
traffic goes through one 512-bit AXI4 manager with 40-bit addresses. The block
runs on one clock, 450 MHz in ASAP7.

This is release 1.6 of the block. Every feature of the specification is in and
tested, and no data corruption or hang is known. At their default settings,
`make synth` and then `make pnr` pass on both blocks: all 30 layout units meet
the release check, and `make eqcheck` proves every routed netlist equal to the RTL
(see [Synthesis and layout](#synthesis-and-layout)). The measured figures,
layouts and proofs are summarized below and given in full in
[doc/results.rst](doc/results.rst).

The repository also holds the first companion block for mini-batch serving,
the subgraph engine gna_subgraph_top (see [Subgraph engine](#subgraph-engine)
below).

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
- Sampling of up to 32 neighbours per vertex, any limit from 1 to 32, by a
  counter-based hash, so runs repeat; optional INT8 edge weights; sum, mean or
  max with an optional (1 + epsilon) self term.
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

## Subgraph engine

gna_subgraph_top samples the multi-hop neighbourhood of a batch of seed
vertices in a graph stored in the GNN engine's format. It numbers every vertex
it reaches densely in the order of first arrival and writes one CSR per hop in
these local IDs, with the seed map and the list of global IDs, so that you run
the model's layers on gna_top as ordinary jobs over the small graph. It has
gna_top's conventions: APB4 registers, a descriptor ring, one 512-bit AXI4
manager and one clock at 450 MHz. Its specification is
[doc/subgraph.rst](doc/subgraph.rst) and its register header
[sw/gna_subgraph_regs.h](sw/gna_subgraph_regs.h).

```
 APB ──► gna_subgraph_cmd ──(batch configuration, start, stop, hops done)──► every unit
            │ descriptor fetch, status write          ▲ results (hop sequencing, counts, errors)
            ▼                                         │
 AXI ◄──► gna_mem ◄── walk, fetch and write clients   │
            ▲   ▲                                     │
  walk ─────┘   └── fetch ──(keys in table order)──► table ──(local IDs)──► write ──► gna_mem
   │ seed list, row pointers  ▲ frontier items         │ vertex list reads
   └──────────────────────────┘◄───────────────────────┘
```

- Batches of 1 to 4,096 seeds, 1 to 3 hops, a fanout of 1 to 32 per hop, up to
  16,384 local IDs, with vertex and edge capacities that are never written
  past.
- The walk reads the seed list, then the row pointers of each hop's frontier
  from the on-chip vertex list, running ahead of the table across hops, with
  64 row-pointer reads in flight and returns put back in order.
- The fetch samples with the sampler shared with gna_edge, reads every
  distinct index and weight line of a vertex once, in bursts, into a 192-beat
  return buffer reserved before each read, and keeps 32 records in flight,
  retired in table order.
- A two-choice hash table of two 1,024-bucket sub-tables and a 16-entry stash
  looks up one key every cycle with every insert in flight forwarded. Each
  entry carries its batch's epoch, so the table starts empty at every batch
  with a sweep only after reset and every 15 batches.
- The write unit packs the seed map, the vertex list and each hop's arrays
  into full beats and bursts, with strobes on each array's last beat.
- Errors stop a batch as they stop a gna_top job, with the first error kept
  with its code, client, hop and address. Counters give the limit-use figure,
  lookups, bytes per client and local IDs and edges per hop.
- gna_mem serves both blocks with a parameter list of readers, and
  gna_subgraph_cmd shares gna_cmd's ring, interrupt, status write, register
  access and error capture.

| Figure | Target | Measured | Make target and case |
| --- | --- | --- | --- |
| Limit use, 128 seeds, fanouts 16 and 8, Chung-Lu graph of 65,536 vertices | at least 85% | 89.6% (read IDs in use 73.4%, lookups 69.6% of span cycles), 11,612 local IDs, no error | `make perf`, `sg_perf_limit_use` |
| Table rate | one lookup per cycle | one per cycle in every cycle outside a sweep, hold or stop | `make unit`, `gna_subgraph_table_tb` |
| Lookups per cycle, degrees near the fanout | reported | 0.886 | `make perf`, `sg_perf_table_bound` |
| Batch latency, 64 seeds on the same graph | reported | 11,761 cycles | `make perf`, `sg_perf_latency` |
| Mini-batch layers against the full graph | bit-exact | equal in all 7 system cases (1 to 3 hops, sum, mean and max, both job orders, fanouts 25 and 10) | `make test-all`, `sys_*` |

Each unit synthesizes alone at 450 MHz in the estimate under the port budgets
(walk +25, fetch +3, command unit +27, table +164, write unit +15 ps), and the
whole engine by 0.3 ps. The five units and gna_mem in the engine's shape of
three readers (`gna_subgraph_mem`) pass the layout's release check at both
corners, and both netlists of each are proven equal to the RTL (`make pnr`
and `make eqcheck`, which cover both blocks). `make coverage-subgraph`
measures 99.0% of the block's lines and 98.7% of its branches over its cases.

## Repository

| Folder | Contents |
| --- | --- |
| `rtl/` | Design, one folder per unit, file lists `gna.f` (design) and `gna_checkers.f` (bound assertions) |
| `dv/` | Testbenches of gna_top (`tb/`), of the subgraph engine (`tb_subgraph/`) and of both blocks together (`tb_system/`), reference models (`model/`), generators (`gen/`), test cases (`tests/cases/`), unit testbenches of the memory interface, the FIFO, the SIMD core, the sampler and the subgraph units (`unit/`), mutant table (`mutants/`) |
| `rtl/subgraph/` | Subgraph engine, file lists `subgraph.f` and `subgraph_checkers.f` |
| `formal/` | Proofs of the buffer coordinator, the split slot table, the read ID pool, the array feed and the subgraph table |
| `syn/` | Timing constraints and layout settings |
| `doc/` | Specification of ports, registers, descriptor, memory formats and arithmetic ([interface.rst](doc/interface.rst)), design review ([design_review.rst](doc/design_review.rst)), verification plan ([verification.rst](doc/verification.rst)), measured results ([results.rst](doc/results.rst)) and the subgraph engine's specification ([subgraph.rst](doc/subgraph.rst)) |
| `sw/` | Software register headers ([gna_regs.h](sw/gna_regs.h), [gna_subgraph_regs.h](sw/gna_subgraph_regs.h)) |
| `tools/` | Tool commands and versions, see [tools/README.rst](tools/README.rst) |

## Building and testing

The test command is `make ci`, which runs the first seven targets below. You need
Python 3 with NumPy and SciPy, Verilator, slang, SymbiYosys with eqy and the
tools listed in [tools/README.rst](tools/README.rst), which also says which
tool runs each step. The test plan is
[doc/verification.rst](doc/verification.rst).

| Target | What it runs |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the design, on each subgraph unit and on gna_subgraph_top with their checkers, and slang on every testbench; waivers in `rtl/lint/`, each with its reason |
| `make elab-gates` | Synthesis read of `gna_top`, of each subgraph unit and of `gna_subgraph_top` (`make elab`), refusing latches, combinational loops and undriven or multiply driven nets, then a trace of each register that its clock-gate warning names to the gate enables it reaches, failing on one that reaches none (see `tools/README.rst`) |
| `make formal` | SymbiYosys proofs (buffer coordinator, split slot table, read ID pool at small sizes, the array feed with the combination scheduler, and the subgraph table at a small size, k-induction, complete) |
| `make coverage` | Every gna_top case in a Verilator build with line and branch coverage, each from a random initial state, failing on a failing case or below 90%; exclusions in `dv/coverage/exclusions.txt`, each with its reason |
| `make coverage-subgraph` | The same for the subgraph engine's cases but the performance cases, also failing on a failing case |
| `make mutants` | The 41 deliberate test bugs of `dv/mutants/mutants.tsv`, each against its catching test or unit testbench |
| `make test` | The unit testbenches (`make unit`: memory interface, FIFO, SIMD core, sampler and the five subgraph units) and the cases tagged `ci` of gna_top, the subgraph engine and the system, each from a random register state, against the reference models, including the performance-target cases |
| `make test-all` | Every top-level case but the whole dataset graphs |
| `make datasets` | The whole dataset graphs in both job orders |
| `make perf` | The cases that measure the performance targets |
| `make gl` | One case on the synthesized netlist of the top (see `dv/gl/README.rst`) |
| `make synth` | Synthesis and timing of both blocks, each unit alone, gna_mem also in the subgraph engine's shape, then gna_subgraph_top and gna_top whole; `SYNTH_TOPS` picks other tops |
| `make pnr` | Layout of each unit of both blocks and the check of every layout against the sign-off criteria |
| `make eqcheck` | Equivalence of each laid-out unit's synthesized and routed netlists with the RTL |
| `make eqcheck-glue` | Equivalence of the glue of `gna_simd`, `gna_comb` and `gna_top` with the RTL |

## Measured results

Every case of this table is also run by `make test`, and a missed target fails
the case. [doc/results.rst](doc/results.rst) describes each run.

| Figure | Target | Measured | Make target and case |
| --- | --- | --- | --- |
| Lane utilization, disperse mode, sources within 512 vertices | at least 85% | 89.9% (window hit rate 88.9%) | `make perf`, `perf_lane_utilization` |
| Lane utilization, concentrated only, sources within 512 vertices | reported | 85.1% (window hit rate 89.7%) | `make perf`, `perf_lane_utilization` |
| Read channel busy on window misses, latency 100 to 250 | at least 85% | 99.0% | `make perf`, `perf_read_busy` |
| Read channel busy on window misses, latency fixed at 100 | at least 85% | 99.1% | `make perf`, `perf_read_busy_100` |
| Read channel busy on window misses, latency fixed at 250 | at least 85% | 86.7% | `make perf`, `perf_read_busy_250` |
| Feature bytes, half the blocks zero, against skipping off | at most 55% | 50.0% | `make perf`, `perf_feature_bytes` |
| Array enable, d_in = 16 (40 tiles) | at most 3,200 cycles | 1,912 cycles | `make perf`, `perf_array_enable` |
| Array enable, d_in = 3,712 (one isolated tile) | at most 3,776 cycles | 3,763 cycles | `make perf`, `perf_array_enable` |
| Array enable, d_in = 4,096 with the array waiting 8,512 cycles for weights (4 tiles) | at most 16,640 cycles | 16,510 cycles | `make test`, `weights_stall` |
| Weight wait, Citeseer's layer (d_in = 3,712, d_out = 64, six tiles) | at most 10% of MAC cycles | 0.0% (0 of 44,544) | `make perf`, `perf_weight_stream_citeseer` |
| Weight wait, d_in = 4,096, d_out = 64 (six tiles) | at most 10% of MAC cycles | 0.0% (0 of 49,152) | `make perf`, `perf_weight_stream_4096` |

## Synthesis and layout

The constraints split each period between the two sides of every port: the
output delay of the sending unit and the input delay of the receiving unit add
up to one period, so a path between units that meets both layouts meets the
clock. By default each side gets half. The reset port's input delay is a
quarter of the period, because the reset comes straight from the reset
synchronizer's last register. Where one side of a boundary inside an engine is
a register, `split_boundary` in `syn/gna_top.sdc` moves the split between the
two layout units, with its reason, and both are laid out with it.
[doc/results.rst](doc/results.rst) lists the splits.

`make synth` synthesizes each unit of both blocks alone at the ASAP7 slow
corner, gna_mem also in the subgraph engine's shape of three readers
(`gna_subgraph_mem`), and then gna_subgraph_top and gna_top whole. Every
layout unit meets the 2,222 ps clock in the synthesis estimate under these
budgets. The whole top meets it by 87 ps and the whole subgraph engine by
0.3 ps, and `make gl` passes on the top's netlist.

Both blocks are well over 40,000 cells, so `make pnr` lays them out unit by unit at full size, 30 layouts in all: six of gna_top's
units whole, gna_simd by its five modules and gna_comb by its thirteen, the subgraph
engine's five units, and gna_mem in the engine's shape. Each unit is
synthesized alone and laid out by the router under the stock OpenROAD flow
scripts from one `syn/pnr/config.mk` and the same constraints. A layout passes
with every net routed, no router DRC violation or wiring fault, no negative
setup or hold slack at the slow and fast corners, every port constrained, and
a clock latency figure at or below its own clock tree's insertion delay. Where
a tree falls short of its figure, the layout lengthens it at its root. On this
release's design all 30 layouts pass, and `make eqcheck` proves the
synthesized and routed netlist of each equal to the RTL. The glue of
gna_simd, gna_comb and gna_top is proven as synthesized (`make
eqcheck-glue`), and no glue and neither top's floorplan of units is laid out
(see the known issues).
[tools/README.rst](tools/README.rst) says which tool runs each step.

## Known issues

- The glue of gna_simd, gna_comb, gna_top and gna_subgraph_top and the units'
  floorplan at each top are not laid out. `make eqcheck-glue` proves the glue
  of the first three as synthesized, and nothing proves that of
  gna_subgraph_top (its clock gates and the wiring between its units).
  gna_subgraph_mem, the subgraph engine's gna_mem, has the `ctrl` ports of
  four readers, because a top's interface port takes the interface's default
  parameters. The fourth entry of `ctrl.rd_share` and `ctrl.rd_quota` is an
  input that nothing reads, and the engine's own instance has no such ports.
- Each layout's clock latency figure comes from an earlier layout or
  clock-tree stage of the unit, and the layout lengthens its tree at the root
  where it falls short. Every figure is at or below the insertion delay that
  its own layout measures, by a gap of 3.2 to 69.3 ps (gna_subgraph_table),
  and larger at WC, since one figure serves both corners. Each layout times
  its ports with its own gap, but across a boundary the two sides' checks are
  off by the receiver's gap less the sender's, and no check compares the gaps
  of neighbouring units (see doc/results.rst). The root margin is smaller
  than the fall of the tree from global routing to the final report in five
  units, which pass because their trees were longer than the margin asks, so
  a later layout of gna_comb_array (3.2 ps above its figure) can fail the
  check.
- Hold slack at BC after detailed routing is positive in every layout but
  under the margin that repair aims for in 29 of the 30, because no repair
  follows detailed routing. The thinnest are 0.1 ps in gna_gather (margin
  20 ps), 0.4 ps in gna_comb_param and 4.8 ps in gna_subgraph_table (margin
  25 ps).
- The fast corner's standard-cell library gives XOR2x1, XOR2x2 and XNOR2x2
  one more timing arc from A to Y (non-unate) than the slow corner's, and the
  layout's timer passes it by, so at BC these cells are timed by their two
  unate arcs alone. The fakeram7 and fakeregfile macros have one Liberty
  model, which both corners use.
- The AND and OR gates of gna_simd's glue on the drain valid and acknowledge
  sit outside every layout unit, so no port budget covers them.
- The subgraph engine's status record counts the edges and local IDs reached
  when a batch stops, including entries never written, as the specification
  allows for a failed batch.
- The whole top meets the synthesis estimate, but four of its groups miss
  unrepaired on logic alone, all in gna_simd_final, from the requantization
  lanes' rounding, quotient and bias registers into the ABC data and skid
  registers, by up to 72.8 ps. Such groups change from run to run with small
  changes elsewhere (release 1.2 had one of 12.2 ps). The mean multiply of
  gna_simd, with a copy of the reciprocal in each lane, still misses unrepaired within the delay of its nets over the slew
  limit. Synthesized alone, gna_simd_final meets the estimate by 1 ps, and its
  unrepaired timing misses by up to 150 ps from the feature input to the ABC
  data and the skid register and by up to 217 ps in the reciprocal multiply.
  gna_mem's unrepaired timing misses by 258 ps from m_axi_wready_i into the
  write buffer's pointers, behind 478 ps of slow nets, where a skid buffer on W
  would cut the path. The same port misses by 140.5 ps in the whole subgraph
  engine's synthesis, behind 283.3 ps of slow nets, and the fetch there by
  87.5 ps from its plan stage into its pending flags, behind 805.6 ps.
- The command unit holds the subgraph engine's stop from a batch's first error
  until the next batch starts, and the gates of the memory interface, the
  walk, the fetch, the table and the write unit take the stop as an enable, so
  after a failed batch their clocks stay on while the ring waits for
  CLEAR_ERROR. Taking only the stop's first cycle needs each unit to clear its
  registered returns without a clock, which was not done.
- The subgraph top keeps the memory interface's clock on through its halt of
  12 cycles after an error response, because a halt frozen by a stopped clock
  delayed the next batch's first address there. gna_top's gate has no such
  term, so after a failed descriptor fetch, which raises no stop, its next
  job's first address may wait up to 12 cycles. This follows from reading the
  gate and was not measured.
- In the subgraph engine, the walk keeps at most 8 seed-list lines (128 seeds)
  in flight or buffered, so a long seed list is read at about 128 seeds per
  memory round trip. The vertex list is one single-port RAM, so the walk's reads
  wait in every cycle that assigns a new local ID. The write unit takes at most
  16 entries of a stream in 17 cycles.
- Six source files are past the house limit of about 600 lines, mostly in
  declarations and port maps: gna_subgraph_write.sv (741), gna_cmd.sv (691),
  gna_subgraph_fetch.sv (684), gna_gather.sv (633), gna_subgraph_cmd.sv (633)
  and gna_subgraph_walk.sv (628).
- The subgraph table's proof is complete at two sub-tables of 4 buckets of 2
  entries, a stash of 2 and 4-bit keys, not at the shipped size, and it assumes
  keys only while a batch is open.
- The subgraph engine's arrays start on 256-byte boundaries (32-bit address
  fields), stricter than gna_top's input format. With such arrays the write
  unit's 4 KiB burst limit can never act, so no test reaches it.
- The system testbench runs no error, abort or reset case and has no coverage
  build, and `make coverage-subgraph` leaves out the three performance cases.
- The weight loader keeps at most 16 requests of up to 16 beats in flight,
  scale and bias reads included, so a weight read quota above 16 gains nothing,
  and a quota below 16 slows the stream below the budget.
- The testbenches' check on reads of STATUS and the error registers counts a
  burst as open until its last handshake, and the block takes read data in the
  setup cycle. An error register that showed the error in the cycle of the
  drain's last handshake would therefore pass the check, while STATUS would
  still fail it with BUSY and ERROR both set. This was found by reasoning.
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
