#!/usr/bin/env python3
# Subgraph engine case builder

import argparse
import json
import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
DV = os.path.dirname(HERE)
sys.path.insert(0, HERE)
sys.path.insert(0, os.path.join(DV, "model"))

import graphs  # noqa: E402
import gna_subgraph_model as sm  # noqa: E402
from gna_model import (RESP_DECERR, RESP_SLVERR, Memory, Unpredictable,  # noqa: E402
                       floor_beat)
from layout import Script, write_expect_image, write_init_image  # noqa: E402

CASES = os.path.join(DV, "tests", "cases")
CASE_LIST = os.path.join(CASES, "subgraph", "cases.json")
GENERATED = "Written by dv/gen/build_subgraph_case.py --write-cases from " \
    "dv/tests/cases/subgraph/cases.json. Edit the list and generate again."

BEAT = 64
ALIGN = 256
FILLER = 0xD5
ARENA_BASE = 0x10_0000
RING_BASE = 0x1000

# Registers
REG_ID = 0x000
REG_CTRL = 0x004
REG_STATUS = 0x008
REG_IRQ_STATUS = 0x00C
REG_IRQ_ENABLE = 0x010
REG_RING_BASE_LO = 0x014
REG_RING_BASE_HI = 0x018
REG_RING_SIZE = 0x01C
REG_RING_HEAD = 0x020
REG_RING_TAIL = 0x024
REG_ERR_CODE = 0x028
REG_ARB_SHARE = 0x040
REG_RD_QUOTA = 0x044
REG_SWEEP_CYCLES = 0x148
COUNTERS = {"CYCLES": 0x100, "SPAN_CYCLES": 0x104, "ID_USE": 0x108, "SPAN_LOOKUPS": 0x10C,
            "LIMIT_USE": 0x110, "SWEEP_CYCLES": REG_SWEEP_CYCLES}
COUNTERS.update(sm.COUNTER_OFFSETS)
ERROR_REGISTERS = {"STATUS": (REG_STATUS, 0x2), "ERR_CODE": (REG_ERR_CODE, 0xFFFFFFFF),
                   "ERR_ADDR_LO": (0x02C, 0xFFFFFFFF), "ERR_INDEX": (0x034, 0xFFFFFFFF)}
BLOCK_ID = 0x474E5301
CTRL_ENABLE = 0x1
CTRL_CLEAR_ERROR = 0x4
CTRL_CLEAR_COUNTERS = 0x8
STATUS_BUSY = 0x1
STATUS_ERROR = 0x2
STATUS_EMPTY = 0x4
STATUS_SWEEP = 0x8
STATUS_HOP = 0x30
STATUS_EPOCH = 0xF00
STATUS_RESET = 0xC
SWEEP_CYCLES = 1024
RESET_VALUES = ((REG_IRQ_STATUS, 0), (REG_IRQ_ENABLE, 0), (REG_RING_BASE_LO, 0),
                (REG_RING_BASE_HI, 0), (REG_RING_SIZE, 0), (REG_RING_HEAD, 0), (REG_RING_TAIL, 0),
                (REG_ERR_CODE, 0), (0x02C, 0), (0x030, 0), (0x034, 0),
                (REG_ARB_SHARE, 0x00040802), (REG_RD_QUOTA, 0x00003010))
UNLISTED = (0x038, 0x03C, 0x048, 0x0FC, 0x150, 0xFFC)
EPOCHS = 15

RESPONSES = {"slverr": RESP_SLVERR, "decerr": RESP_DECERR}
READ_CLASS = {"descriptor": 0, "walk": 1, "fetch": 2}
INPUT_ARRAYS = ("seed_list", "row_ptr", "col_idx", "edge_weight")
CASE_KEYS = {"name", "suite", "generated", "description", "tags", "seed", "max_cycles", "memory",
             "registers", "graphs", "seed_lists", "batches", "steps", "targets"}
BATCH_KEYS = {"graph", "seeds", "hops", "edge_weight", "vertex_capacity", "vertex_count",
              "fields", "faults", "expect"}


class CaseError(Exception):
    pass


def number(value):
    if isinstance(value, str):
        return int(value, 0)
    return int(value)


def refuse_unknown(what, spec, allowed):
    unknown = set(spec) - set(allowed)
    if unknown:
        raise CaseError("%s has unknown keys %s" % (what, ", ".join(sorted(unknown))))


def round_up(value, step):
    return (value + step - 1) // step * step


# Graphs

def build_graph(rng, spec, seed):
    kind = spec["kind"]
    if kind == "chung_lu":
        # The system testbench's generator, seeded by the case so that both benches draw the
        # same graph and weights
        import chung_lu
        graph = chung_lu.chung_lu(seed, vertices=number(spec["vertices"]),
                                  edges=number(spec["edges"]), scale=float(spec["max_weight"]),
                                  exponent=float(spec["exponent"]))
    elif kind == "explicit":
        graph = graphs.Graph(spec["row_ptr"], spec["col"])
    elif kind == "empty":
        graph = None
    else:
        graph = graphs.make_graph(rng, {k: v for k, v in spec.items()
                                        if k not in ("weights", "edits")})
    return graph


# Layout

class Arena:
    """Places arrays on 256-byte boundaries, each in its own region with a guard after it."""

    def __init__(self, memory, base):
        self.memory = memory
        self.cursor = base

    def reserve(self, size):
        address = round_up(self.cursor, ALIGN)
        self.cursor = address + round_up(max(size, 1), ALIGN) + ALIGN
        return address

    def place(self, size, data=None, fill=FILLER):
        address = self.reserve(size)
        length = round_up(max(size, 1), ALIGN) + ALIGN
        self.memory.add_region(address, length)
        self.memory.load(address, np.full(length, fill, dtype=np.uint8))
        if data is not None and len(data):
            self.memory.load(address, np.asarray(data, dtype=np.uint8))
        return address


class Placed:
    def __init__(self, name, spec):
        self.name = name
        self.spec = spec


class SubgraphCaseBuilder:
    def __init__(self, case, outdir):
        self.case = case
        self.outdir = outdir
        refuse_unknown("case", case, CASE_KEYS)
        if case.get("suite") != "subgraph":
            raise CaseError("not a subgraph case")
        self.rng = np.random.default_rng(number(case.get("seed", 1)))
        self.memory = Memory()
        self.arena = Arena(self.memory, ARENA_BASE)
        self.model = sm.SubgraphModel(self.memory)
        self.script = Script()
        self.graphs = {}
        self.seed_lists = {}
        self.batches = {}
        self.manifest = {"batches": [], "targets": case.get("targets", []), "tbcount_labels": []}
        self.cycle_budget = 20000
        self.lat_max = 80

    # Inputs

    def place_graphs(self):
        for name, spec in self.case.get("graphs", {}).items():
            refuse_unknown("graph %s" % name, spec, {
                "kind", "vertices", "edges", "avg_degree", "max_degree", "pattern", "window",
                "self_loops", "self_loop_vertices", "max_ratio", "exponent", "max_weight",
                "row_ptr", "col", "weights", "edits", "name"})
            graph = build_graph(self.rng, spec, number(self.case.get("seed", 1)))
            placed = Placed(name, spec)
            if graph is None:
                # Every vertex of degree 0: the row pointers read zero and hold no region
                placed.vertices = number(spec["vertices"])
                placed.row_ptr = self.arena.reserve(4 * (placed.vertices + 1))
                placed.col_idx = self.arena.reserve(4)
                placed.edge_weight = self.arena.reserve(1)
                placed.edges = 0
            else:
                row_ptr = graph.row_ptr.astype(np.int64)
                col = graph.col.astype(np.int64)
                edits = spec.get("edits", {})
                for key, value in edits.get("row_ptr", {}).items():
                    row_ptr[number(key)] = number(value)
                for key, value in edits.get("col", {}).items():
                    col[number(key)] = number(value)
                placed.vertices = graph.vertices
                placed.edges = graph.edges
                placed.row_ptr = self.arena.place(
                    4 * len(row_ptr), row_ptr.astype("<u4").view(np.uint8))
                placed.col_idx = self.arena.place(4 * len(col), col.astype("<u4").view(np.uint8))
                if not spec.get("weights", True):
                    weights = np.zeros(len(col), dtype=np.int8)
                elif hasattr(graph, "weights"):
                    weights = graph.weights
                else:
                    weights = self.rng.integers(-128, 128, size=len(col)).astype(np.int8)
                placed.edge_weight = self.arena.place(len(col), weights.view(np.uint8))
                placed.degrees = np.diff(graph.row_ptr)
            self.graphs[name] = placed

    def place_seed_lists(self):
        for name, spec in self.case.get("seed_lists", {}).items():
            refuse_unknown("seed list %s" % name, spec, {"values", "graph", "count", "distinct",
                                                         "output_of"})
            if "output_of" in spec:
                continue
            if "values" in spec:
                values = [number(v) for v in spec["values"]]
            else:
                graph = self.graphs[spec["graph"]]
                count = number(spec["count"])
                if spec.get("distinct", True):
                    values = [int(v) for v in self.rng.choice(graph.vertices, size=count,
                                                              replace=False)]
                else:
                    values = [int(v) for v in self.rng.integers(0, graph.vertices, size=count)]
            data = np.asarray(values, dtype=np.uint64).astype("<u4").view(np.uint8)
            self.seed_lists[name] = (self.arena.place(4 * len(values), data), values)

    # Batches

    def output_seeds(self, name):
        """A seed list that is the vertex list written by an earlier batch. The dry run reads
        it from a copy of memory that holds the earlier batch's list."""
        source = self.batches[self.case["seed_lists"][name]["output_of"]]
        dry = source["dry"]
        if dry is None or dry.error:
            raise CaseError("seed list %s comes from a batch that does not complete" % name)
        values = list(dry.vertex_list)
        address = source["arrays"]["vertex_list"]
        memory = self.memory.copy()
        memory.load(address, np.asarray(values, dtype="<u4").view(np.uint8))
        self.seed_lists[name] = (address, values)
        return memory

    def dry_run(self, graph, seeds, spec, memory=None):
        """Local IDs and edges of a batch with every capacity at its largest."""
        hops = [dict(h) for h in spec["hops"]]
        for h in hops:
            h["edge_capacity"] = sm.MAX_EDGES
        raw = self.descriptor_bytes(graph, seeds, spec, hops, sm.MAX_VERTICES, 0, 0, [])
        desc = sm.SubgraphDescriptor(raw)
        if desc.is_invalid():
            return None
        return sm.run_batch(self.memory if memory is None else memory, desc)

    def descriptor_bytes(self, graph, seeds, spec, hops, capacity, seed_map, vertex_list,
                         outputs):
        weight_en = bool(spec.get("edge_weight", False))
        hop_fields = []
        for h, fields in enumerate(hops):
            out = outputs[h] if outputs else {"row_ptr": 0, "col_idx": 0, "edge_weight": 0}
            hop_fields.append({"sample_seed": number(fields["sample_seed"]),
                               "fanout": number(fields["fanout"]) & 0x3F,
                               "edge_capacity": number(fields["edge_capacity"]) & 0xFFFFF,
                               "out_row_ptr_addr": out["row_ptr"],
                               "out_col_idx_addr": out["col_idx"],
                               "out_edge_weight_addr": out["edge_weight"]})
        vertex_count = spec.get("vertex_count")
        vertex_count = graph.vertices if vertex_count is None else number(vertex_count)
        raw = sm.build_descriptor(
            len(hops), len(seeds[1]) & 0x1FFF, capacity & 0x7FFF, vertex_count & 0xFFFFFFFF,
            seeds[0], graph.row_ptr, graph.col_idx, seed_map, vertex_list, hop_fields,
            edge_weight_en=weight_en, edge_weight_addr=graph.edge_weight)
        for key, value in spec.get("fields", {}).items():
            offset = number(key)
            sm._put(raw, offset, number(value))
        return raw

    def place_batches(self):
        for name, spec in self.case.get("batches", {}).items():
            refuse_unknown("batch %s" % name, spec, BATCH_KEYS)
            graph = self.graphs[spec["graph"]]
            memory = None
            if spec["seeds"] not in self.seed_lists:
                memory = self.output_seeds(spec["seeds"])
            seeds = self.seed_lists[spec["seeds"]]
            hops = [dict(h) for h in spec["hops"]]
            dry = self.dry_run(graph, seeds, spec, memory)
            # Room beyond the outputs of a batch that completes, and for one that stops,
            # twice its lookups up to the stop
            if dry is None:
                room = 64
            elif dry.error:
                room = 2 * dry.lookups + 64
            capacity = spec.get("vertex_capacity")
            if capacity is None:
                capacity = dry.counts[len(hops)] + 16 if dry is not None and not dry.error \
                    else room
            capacity = min(number(capacity), sm.MAX_VERTICES) if spec.get("vertex_capacity") \
                is None else number(capacity)
            for h, fields in enumerate(hops, start=1):
                if fields.get("edge_capacity") is None:
                    fields["edge_capacity"] = min(sm.MAX_EDGES, dry.edges[h] + 8) \
                        if dry is not None and not dry.error else min(sm.MAX_EDGES, room)
            count = len(seeds[1])
            stored = max(1, min(capacity, sm.MAX_VERTICES))
            seed_map = self.arena.place(4 * max(count, 1))
            vertex_list = self.arena.place(4 * stored)
            outputs = []
            for fields in hops:
                edge_room = max(1, min(number(fields["edge_capacity"]), sm.MAX_EDGES))
                outputs.append({"row_ptr": self.arena.place(4 * (stored + 1)),
                                "col_idx": self.arena.place(4 * edge_room),
                                "edge_weight": self.arena.place(edge_room)})
            raw = self.descriptor_bytes(graph, seeds, spec, hops, capacity, seed_map,
                                        vertex_list, outputs)
            arrays = {"seed_list": seeds[0], "row_ptr": graph.row_ptr, "col_idx": graph.col_idx,
                      "edge_weight": graph.edge_weight, "seed_map": seed_map,
                      "vertex_list": vertex_list}
            for h, out in enumerate(outputs, start=1):
                for key, address in out.items():
                    arrays["%s_%d" % (key, h)] = address
            self.batches[name] = {"spec": spec, "raw": raw, "arrays": arrays, "graph": graph,
                                  "seeds": seeds, "submitted": False,
                                  "desc": sm.SubgraphDescriptor(raw), "dry": dry}

    def array_address(self, batch, array, slot):
        if array == "descriptor":
            return slot
        if array == "status":
            return slot + sm.STATUS_BEAT
        if array not in batch["arrays"]:
            raise CaseError("unknown array %s" % array)
        return batch["arrays"][array]

    # Script pieces

    def setup_memory_model(self):
        settings = self.case.get("memory", {})
        refuse_unknown("memory", settings, {"read_latency", "write_latency", "reorder", "stall"})
        read = [number(v) for v in settings.get("read_latency", [20, 80])]
        write = [number(v) for v in settings.get("write_latency", [5, 20])]
        stall = [number(v) for v in settings.get("stall", [0, 0, 0, 0, 0])]
        self.lat_max = read[1]
        self.script.add("seed", number(self.case.get("seed", 1)))
        self.script.add("axi_rd_latency", *read)
        self.script.add("axi_wr_latency", *write)
        self.script.add("axi_reorder", int(bool(settings.get("reorder", True))))
        self.script.add("axi_stall", *stall)

    def setup_ranges(self):
        s = self.script
        for graph in self.graphs.values():
            s.add("read_range", "%x" % graph.row_ptr,
                  "%x" % (floor_beat(graph.row_ptr + 4 * (graph.vertices + 1) + BEAT - 1) + BEAT),
                  READ_CLASS["walk"])
            s.add("read_range", "%x" % graph.col_idx,
                  "%x" % (round_up(graph.col_idx + 4 * max(graph.edges, 1), BEAT)),
                  READ_CLASS["fetch"])
            s.add("read_range", "%x" % graph.edge_weight,
                  "%x" % (round_up(graph.edge_weight + max(graph.edges, 1), BEAT)),
                  READ_CLASS["fetch"])
        for address, values in self.seed_lists.values():
            s.add("read_range", "%x" % address, "%x" % round_up(address + 4 * len(values), BEAT),
                  READ_CLASS["walk"])
        for batch in self.batches.values():
            desc = batch["desc"]
            if desc.is_invalid():
                continue
            s.add("lookup_range", "%x" % desc.seed_map_addr,
                  "%x" % (desc.seed_map_addr + 4 * max(desc.seed_count, 1)))
            for hop in desc.hop[1:]:
                s.add("lookup_range", "%x" % hop.out_col_idx_addr,
                      "%x" % (hop.out_col_idx_addr + 4 * max(hop.edge_capacity, 1)))

    def open_ring(self, ring):
        self.ring = ring
        base, size = ring["base"], ring["size"]
        self.script.add("ring_range", "%x" % base, "%x" % (base + sm.DESC_BYTES * size))
        for index in range(size):
            slot = base + sm.DESC_BYTES * index
            self.script.add("write_range", "%x" % (slot + sm.STATUS_OFFSET),
                            "%x" % (slot + sm.DESC_BYTES))
        self.script.apb_write(REG_RING_BASE_LO, base & 0xFFFFFF80)
        self.script.apb_write(REG_RING_BASE_HI, base >> 32)
        self.script.apb_write(REG_RING_SIZE, size)

    def check_register_map(self):
        """Reset values, a write to a read-only register, the unused address bits and the
        offsets that the map leaves out, which the APB host expects to fail."""
        s = self.script
        for offset, value in RESET_VALUES:
            s.apb_read(offset, value)
        s.apb_write(REG_ID, 0)
        s.apb_read(REG_ID, BLOCK_ID)
        s.apb_write(REG_CTRL, 0x6)
        s.apb_read(REG_CTRL, 0)
        for offset, value in ((REG_RING_BASE_LO, 0xFFFFFF80), (REG_RING_BASE_HI, 0xFF),
                              (REG_RING_SIZE, 0xFFFF)):
            s.apb_write(offset, 0xFFFFFFFF)
            s.apb_read(offset, value)
        for offset in UNLISTED:
            s.apb_write(offset, 0xFFFFFFFF)
            s.apb_read(offset, 0)

    def program_registers(self):
        registers = self.case.get("registers", {})
        refuse_unknown("registers", registers, {"arb_share", "rd_quota", "irq_enable"})
        if registers.get("arb_share") is not None:
            self.script.apb_write(REG_ARB_SHARE, number(registers["arb_share"]))
        if registers.get("rd_quota") is not None:
            self.script.apb_write(REG_RD_QUOTA, number(registers["rd_quota"]))
        self.irq_enable = number(registers.get("irq_enable", 3))
        self.script.apb_write(REG_IRQ_ENABLE, self.irq_enable)
        self.script.apb_write(REG_CTRL, CTRL_ENABLE)

    # Steps

    def fresh_state(self):
        self.pending = []
        self.window = {"counters": {}, "exact": True, "sweeps": 1, "batches": 0,
                       "desc_bytes": 0, "label": None}
        self.irq_bits = 0
        self.disabled = False
        self.last_epoch = 0
        self.last_epoch_known = True
        self.halted = False
        self.fetches = getattr(self, "fetches", 0)

    def step_submit(self, step):
        names = step["batches"]
        for name in names:
            batch = self.batches[name]
            batch["submitted"] = True
            slot, index = batch["slot"], batch["index"]
            self.ring["tail"] = (index + 1) % self.ring["size"]
            faults = []
            batch["beat_fault"] = None
            for fault in batch["spec"].get("faults", []):
                if "beat" in fault:
                    batch["beat_fault"] = self.beat_fault(name, fault)
                    continue
                refuse_unknown("fault of %s" % name, fault,
                               {"kind", "array", "offset", "length", "resp"})
                base = self.array_address(batch, fault["array"], slot)
                low = floor_beat(base + number(fault.get("offset", 0)))
                high = round_up(base + number(fault.get("offset", 0))
                                + number(fault.get("length", BEAT)), BEAT) - 1
                faults.append(sm.Fault(fault["kind"], low, high, RESPONSES[fault["resp"]]))
            batch["faults"] = faults
            if batch["beat_fault"] and faults:
                raise CaseError("batch %s mixes a fault by beat number with others" % name)
            batch["armed"] = False
            self.pending.append(name)
        self.arm_pending()
        self.script.apb_write(REG_RING_TAIL, self.ring["tail"])

    def beat_fault(self, name, fault):
        """A read fault on the batch's Nth read beat after its descriptor, whichever line the
        block reads then."""
        refuse_unknown("fault of %s" % name, fault, {"kind", "beat", "resp"})
        if fault["kind"] != "rd":
            raise CaseError("batch %s: only a read fault can be placed by beat number" % name)
        dry = self.batches[name]["dry"]
        if dry is None or dry.error:
            raise CaseError("batch %s: a fault by beat number needs a batch that completes"
                            % name)
        beat = number(fault["beat"])
        if not 1 <= beat <= sum(len(readers) for readers in dry.reads.values()):
            raise CaseError("batch %s reads no beat %d" % (name, beat))
        return beat, RESPONSES[fault["resp"]]

    @staticmethod
    def has_faults(batch):
        return bool(batch["faults"] or batch.get("beat_fault"))

    def arm_pending(self):
        """Arm the injections of the pending batches up to the first one with faults, which
        stops the ring. The memory model drops every injection at once, so a later batch's
        injections are armed when the ring is resumed."""
        for name in self.pending:
            batch = self.batches[name]
            if not self.has_faults(batch):
                continue
            if not batch["armed"]:
                for fault in batch["faults"]:
                    self.script.add("inject_rd" if fault.kind == "rd" else "inject_wr",
                                    "%x" % fault.low, "%x" % fault.high, fault.resp)
                if batch["beat_fault"]:
                    self.script.add("inject_rd_beat", "%x" % batch["slot"],
                                    *batch["beat_fault"])
                self.script.add("quiet_arm", "%x" % (batch["slot"] + sm.STATUS_BEAT))
                batch["armed"] = True
            break

    def array_extent(self, batch, array):
        """First and last byte of an input array, or of the descriptor."""
        if array == "descriptor":
            return batch["slot"], batch["slot"]
        graph = batch["graph"]
        base = self.array_address(batch, array, batch["slot"])
        size = {"seed_list": 4 * len(batch["seeds"][1]), "row_ptr": 4 * (graph.vertices + 1),
                "col_idx": 4 * graph.edges, "edge_weight": graph.edges}[array]
        return base, base + max(size, 1) - 1

    def step_abort(self, step):
        batch = self.batches[step["batch"]]
        low, high = self.array_extent(batch, step.get("after", "descriptor"))
        self.script.add("quiet_arm", "%x" % (batch["slot"] + sm.STATUS_BEAT))
        self.script.add("abort_after_read", "%x" % low, "%x" % high, number(step.get("delay", 0)),
                        self.max_wait())
        batch["abort"] = True

    def step_abort_after_error(self, step):
        """ABORT with its access phase a set number of cycles after the batch's first error
        response at the ports, which stays the first error."""
        batch = self.batches[step["batch"]]
        if not batch.get("armed") or len(batch["faults"]) != 1:
            raise CaseError("abort_after_error needs batch %s submitted with one fault"
                            % step["batch"])
        fault = batch["faults"][0]
        offset = number(step["offset"])
        if offset < 2:
            raise CaseError("abort_after_error offset %d is below 2" % offset)
        self.script.add("abort_after_error", fault.kind, "%x" % fault.low, "%x" % fault.high,
                        offset, self.max_wait())
        batch["abort"] = sm.ABORT_AFTER_ERROR

    def step_drain_reads(self, step):
        """STATUS, ERR_CODE, RING_HEAD and IRQ_STATUS read back to back from the batch's
        first error response until the block is idle. Until the status record's response
        they must show the batch still running and the ring head on it."""
        name = step["batch"]
        batch = self.batches[name]
        if name not in self.pending or not batch.get("armed"):
            raise CaseError("drain_reads needs batch %s pending with its faults armed" % name)
        self.script.add("drain_reads", "%x" % batch["slot"], "%x" % batch["index"],
                        self.max_wait())

    def step_reset(self, step):
        length = number(step.get("length", 3))
        if "batch" in step:
            batch = self.batches[step["batch"]]
            low, high = self.array_extent(batch, step.get("after", "descriptor"))
            self.script.add("reset_after_read", "%x" % low, "%x" % high,
                            number(step.get("delay", 0)), length, self.max_wait())
            self.fetches += 1
        else:
            self.script.add("reset", length)

        # Lose the batches in the ring: the running one may have written any of its outputs
        for name in self.pending:
            batch = self.batches[name]
            self.forget_outputs(batch, status=False)
            self.allow_writes(batch, capacity=True)
        self.pending = []
        self.model.epoch = 0
        self.fresh_state()
        self.script.apb_read(REG_STATUS, STATUS_RESET)
        self.script.apb_read(REG_RING_SIZE, 0)
        self.script.apb_read(REG_ERR_CODE, 0)
        self.open_ring(self.rings.pop(0))
        self.program_registers()

    def step_control(self, step):
        """Register writes whose effect the ring rules fix."""
        s = self.script
        op = step["op"]
        if op == "disable":
            # Clear ENABLE while a batch runs: it finishes and nothing more is fetched
            s.poll(REG_STATUS, STATUS_BUSY, STATUS_BUSY, self.max_wait())
            s.apb_write(REG_CTRL, 0)
            self.disabled = True
        elif op == "enable":
            s.apb_write(REG_CTRL, CTRL_ENABLE)
            self.disabled = False
        elif op == "abort_idle":
            # ABORT while no batch runs has no effect
            s.poll(REG_STATUS, 0, STATUS_BUSY, self.max_wait())
            s.apb_write(REG_CTRL, CTRL_ENABLE | 0x2)
        elif op == "busy_ring_write":
            # Ring base and size writes are ignored while a batch runs
            s.poll(REG_STATUS, STATUS_BUSY, STATUS_BUSY, self.max_wait())
            ring = self.ring
            for offset, value in ((REG_RING_BASE_LO, ring["base"] & 0xFFFFFF80),
                                  (REG_RING_BASE_HI, ring["base"] >> 32),
                                  (REG_RING_SIZE, ring["size"])):
                if step.get("back_to_back"):
                    self.write_read(offset, value ^ 0x5A00, offset, value)
                else:
                    s.apb_write(offset, value ^ 0x5A00)
                    s.apb_read(offset, value)
        else:
            self.irq_enable = number(step["value"])
            s.apb_write(REG_IRQ_ENABLE, self.irq_enable)

    def step_clear_error(self, step):
        self.script.add("clear_inject")
        self.arm_pending()
        if "read" in step:
            self.clear_error_read(step["read"])
        else:
            self.script.apb_write(REG_CTRL, CTRL_ENABLE | CTRL_CLEAR_ERROR)
        self.script.apb_read(REG_ERR_CODE, 0)
        self.halted = False

    # Reads in the transfer right after a write

    def write_read(self, offset, value, read_offset, expected, mask=0xFFFFFFFF):
        self.script.add("apb_write_read", "%03x" % offset, "%08x" % (value & 0xFFFFFFFF),
                        "%03x" % read_offset, "%08x" % (expected & 0xFFFFFFFF),
                        "%08x" % (mask & 0xFFFFFFFF))

    def clear_read(self, name):
        """CLEAR_COUNTERS with the idle block, the counter nonzero before it and zero in the
        next transfer, then every counter zero."""
        if name not in COUNTERS:
            raise CaseError("clear_read names no counter: %s" % name)
        s = self.script
        s.add("apb_nonzero", "%03x" % COUNTERS[name], "ffffffff")
        self.write_read(REG_CTRL, CTRL_ENABLE | CTRL_CLEAR_COUNTERS, COUNTERS[name], 0)
        for offset in sorted(COUNTERS.values()):
            s.apb_read(offset, 0)

    def clear_error_read(self, name):
        """CLEAR_ERROR with the register nonzero before it and zero in the next transfer."""
        if name not in ERROR_REGISTERS:
            raise CaseError("clear_error cannot read %s nonzero before the clear" % name)
        if self.pending:
            raise CaseError("clear_error with a read needs the ring empty, so it stays idle")
        offset, mask = ERROR_REGISTERS[name]
        self.script.add("apb_nonzero", "%03x" % offset, "%08x" % mask)
        self.write_read(REG_CTRL, CTRL_ENABLE | CTRL_CLEAR_ERROR, offset, 0, mask)

    def irq_pairs(self):
        """Partial and full W1C writes of IRQ_STATUS, each read in the next transfer."""
        if self.irq_bits != 0x3:
            raise CaseError("irq_pairs needs both interrupt bits set")
        for value, left in ((0x0, 0x3), (0xFFFFFFFC, 0x3), (0x1, 0x2), (0x1, 0x2), (0x2, 0x0)):
            self.write_read(REG_IRQ_STATUS, value, REG_IRQ_STATUS, left)

    def register_pairs(self):
        """Every writable field and a write to each read-only register, each read in the next
        transfer with the ring empty and idle, then the values the case runs with again."""
        if self.pending or self.halted:
            raise CaseError("register_pairs needs the ring empty and running")
        ring = self.ring
        head = ring["head"]
        other = (head + 1) % ring["size"]
        base_low = ring["base"] & 0xFFFFFF80
        base_high = ring["base"] >> 32
        registers = self.case.get("registers", {})
        arb_share = number(registers.get("arb_share", dict(RESET_VALUES)[REG_ARB_SHARE]))
        rd_quota = number(registers.get("rd_quota", dict(RESET_VALUES)[REG_RD_QUOTA]))
        status = STATUS_EMPTY | self.last_epoch << 8
        status_mask = STATUS_BUSY | STATUS_ERROR | STATUS_EMPTY | STATUS_HOP | STATUS_EPOCH
        if not self.last_epoch_known:
            status_mask &= ~STATUS_EPOCH

        # Control bits: ENABLE reads back, the command bits read 0
        pairs = [(REG_CTRL, 0x0, REG_CTRL, 0x0), (REG_CTRL, 0x1, REG_CTRL, 0x1),
                 (REG_CTRL, 0xE, REG_CTRL, 0x0), (REG_CTRL, 0xFFFFFFFF, REG_CTRL, 0x1),
                 (REG_CTRL, 0x0, REG_CTRL, 0x0)]

        # Ring with ENABLE clear, so a tail past the head fetches nothing
        pairs += [(REG_RING_TAIL, other, REG_RING_TAIL, other),
                  (REG_RING_TAIL, other, REG_STATUS, status & ~STATUS_EMPTY),
                  (REG_RING_TAIL, head, REG_STATUS, status),
                  (REG_RING_TAIL, 0xFFFF0000 | head, REG_RING_TAIL, head),
                  (REG_RING_BASE_LO, 0xFFFFFFFF, REG_RING_BASE_LO, 0xFFFFFF80),
                  (REG_RING_BASE_LO, 0x5A5A5A5A, REG_RING_BASE_LO, 0x5A5A5A00),
                  (REG_RING_BASE_LO, base_low, REG_RING_BASE_LO, base_low),
                  (REG_RING_BASE_HI, 0xFFFFFFFF, REG_RING_BASE_HI, 0xFF),
                  (REG_RING_BASE_HI, 0x5A, REG_RING_BASE_HI, 0x5A),
                  (REG_RING_BASE_HI, base_high, REG_RING_BASE_HI, base_high),
                  (REG_RING_SIZE, 0xFFFFFFFF, REG_RING_SIZE, 0xFFFF),
                  (REG_RING_SIZE, 0x5A5A, REG_RING_SIZE, 0x5A5A),
                  (REG_RING_SIZE, ring["size"], REG_RING_SIZE, ring["size"])]

        # Interrupt enables, with no interrupt bit set
        pairs += [(REG_IRQ_ENABLE, 0xFFFFFFFF, REG_IRQ_ENABLE, 0x3),
                  (REG_IRQ_ENABLE, 0x1, REG_IRQ_ENABLE, 0x1),
                  (REG_IRQ_ENABLE, 0x2, REG_IRQ_ENABLE, 0x2),
                  (REG_IRQ_ENABLE, 0x0, REG_IRQ_ENABLE, 0x0),
                  (REG_IRQ_ENABLE, self.irq_enable, REG_IRQ_ENABLE, self.irq_enable)]

        # Shares and quotas, each field alone and then the case's values
        pairs += [(REG_ARB_SHARE, 0xFFFFFFFF, REG_ARB_SHARE, 0x00FFFFFF),
                  (REG_ARB_SHARE, 0x000000A5, REG_ARB_SHARE, 0x000000A5),
                  (REG_ARB_SHARE, 0x00005A00, REG_ARB_SHARE, 0x00005A00),
                  (REG_ARB_SHARE, 0x00C30000, REG_ARB_SHARE, 0x00C30000),
                  (REG_ARB_SHARE, 0x0, REG_ARB_SHARE, 0x0),
                  (REG_ARB_SHARE, arb_share, REG_ARB_SHARE, arb_share)]
        for pair in pairs:
            self.write_read(*pair)

        # Leave the quota bits outside the two fields unchecked. The GNN engine's register
        # returns them as written, while this block's map says that they read zero.
        for value in (0xFFFFFFFF, 0x00000041, 0x00004000, 0x00007F00, 0x0000007F, 0x0, rd_quota):
            self.write_read(REG_RD_QUOTA, value, REG_RD_QUOTA, value, 0x7F7F)

        # Writes to read-only registers change nothing
        counters = sorted(COUNTERS.values())
        read_only = [(REG_ID, BLOCK_ID, 0xFFFFFFFF), (REG_STATUS, status, status_mask),
                     (REG_RING_HEAD, head, 0xFFFFFFFF)]
        read_only += [(offset, 0, 0xFFFFFFFF) for offset in
                      (REG_ERR_CODE, 0x02C, 0x030, 0x034, counters[0], counters[-1])]
        for offset, value, mask in read_only:
            self.write_read(offset, 0xFFFFFFFF ^ value, offset, value, mask)

        # Enable the ring again
        self.write_read(REG_CTRL, CTRL_ENABLE, REG_CTRL, CTRL_ENABLE)
        self.disabled = False

    def forget_outputs(self, batch, status):
        desc = batch["desc"]
        for _, _, address, data in [] if desc.is_invalid() else sm.output_arrays(desc):
            if len(data):
                self.memory.forget(address, len(data))
        if status:
            self.memory.forget(batch["slot"] + sm.STATUS_OFFSET, sm.STATUS_BYTES)

    def allow_writes(self, batch, capacity):
        desc = batch["desc"]
        if desc.is_invalid():
            return
        if capacity:
            arrays = sm.output_arrays(desc)
        else:
            arrays = sm.output_arrays(desc, batch["outcome"].batch)
        for _, _, address, data in arrays:
            if len(data):
                self.write_ranges.append("write_range %x %x" % (address, address + len(data)))

    def max_wait(self):
        return self.cycle_budget + 200000

    def run_model(self, name):
        batch = self.batches[name]
        expect = batch["spec"].get("expect")
        abort = batch.get("abort", False)
        if self.has_faults(batch) and not batch["armed"]:
            raise CaseError("batch %s runs before its injections could be armed" % name)
        faults = batch["faults"]
        if batch["beat_fault"]:
            if expect or abort:
                raise CaseError("batch %s: a fault by beat number takes no expect or abort"
                                % name)
            faults = [self.stand_in_fault(batch)]
        try:
            outcome = self.model.run(batch["slot"], batch["index"], faults, abort)
            choices = None
        except Unpredictable as reason:
            if not expect:
                raise CaseError("batch %s has an outcome the specification leaves free (%s) "
                                "and no list of allowed outcomes" % (name, reason))
            outcome = None
        if expect:
            choices = []
            for item in expect:
                refuse_unknown("expected outcome of %s" % name, item,
                               {"code", "client", "hop", "array", "offset"})
                address = self.array_address(batch, item["array"], batch["slot"]) \
                    + number(item.get("offset", 0))
                word = number(item["code"]) | number(item["client"]) << 8 \
                    | number(item["hop"]) << 12
                choices.append((word, address & sm.ADDR_MASK))
            if outcome is None or not outcome.error:
                # A free outcome: outputs up to capacity and the record's words unknown
                outcome = sm.Outcome(batch["slot"], batch["index"])
                outcome.code = number(expect[0]["code"])
                outcome.client = number(expect[0]["client"])
                desc = batch["desc"]
                if not desc.is_invalid():
                    self.model.epoch = self.model.epoch % EPOCHS + 1
                    outcome.epoch = self.model.epoch
                self.forget_outputs(batch, status=True)
        if batch["beat_fault"]:
            # The line and so the record's first two words depend on the block's read order.
            # The testbench compares them with the error registers.
            self.memory.forget(batch["slot"] + sm.STATUS_OFFSET, 8)
        batch["outcome"] = outcome
        batch["choices"] = choices
        return outcome

    def stand_in_fault(self, batch):
        """A fault on a line that one client of one hop reads, for the model run of a batch
        with a fault by beat number. Every line stops the batch alike, and the outcomes of
        the other lines are listed for the testbench."""
        resp = batch["beat_fault"][1]
        for line, readers in sorted(batch["dry"].reads.items()):
            if len({(client, hop) for client, hop, _ in readers}) == 1:
                return sm.Fault("rd", line, line + BEAT - 1, resp)
        raise CaseError("every line of the batch is read by more than one hop or client")

    def beat_fault_lines(self, label, batch):
        """File of the ERR_CODE words that each line read by the batch allows, with a word
        for each client and hop that reads it."""
        resp = batch["beat_fault"][1]
        code = sm.Fault("rd", 0, 0, resp).code()
        path = "beat_fault_%s.txt" % label
        with open(os.path.join(self.outdir, path), "w") as out:
            for line, readers in sorted(batch["outcome"].batch.reads.items()):
                for client, hop in sorted({(client, hop) for client, hop, _ in readers}):
                    out.write("%x %x\n" % (line, code | client << 8 | hop << 12))
        return path

    def step_wait(self, step):
        s = self.script
        done = []
        error = None
        cleared = None
        while self.pending:
            name = self.pending.pop(0)
            outcome = self.run_model(name)
            done.append(name)
            self.fetches += 1
            if outcome.error and step.get("clear_on_error") and cleared is None:
                # The ring resumes at once, with no chance to arm later injections
                cleared = name
                if self.batches[name]["beat_fault"]:
                    raise CaseError("clear_on_error cannot check the record of batch %s, "
                                    "whose fault is placed by beat number" % name)
                if any(self.has_faults(self.batches[later]) for later in self.pending):
                    raise CaseError("clear_on_error needs the batches behind %s free of "
                                    "faults" % name)
                continue
            if outcome.error:
                error = name
                break
            if self.disabled:
                break
        if not done:
            raise CaseError("wait without a submitted batch")
        if step.get("clear_on_error") and cleared is None:
            raise CaseError("clear_on_error without a failing batch")
        for name in done:
            self.cycle_budget += self.batch_cycles(self.batches[name])

        # Clear the error as soon as STATUS shows it
        if cleared:
            s.add("clear_on_error", self.max_wait())

        # Wait for the ring to go idle or halt
        if error:
            s.poll(REG_STATUS, STATUS_ERROR, STATUS_BUSY | STATUS_ERROR, self.max_wait())
        elif self.pending:
            s.poll(REG_STATUS, 0, STATUS_BUSY | STATUS_ERROR, self.max_wait())
        else:
            s.poll(REG_STATUS, STATUS_EMPTY, STATUS_BUSY | STATUS_ERROR | STATUS_EMPTY,
                   self.max_wait())
        s.add("wait", 12)

        # Ring halt: nothing fetched while the error stands or the ring is disabled
        if self.pending:
            s.add("wait", 400)
        s.add("fetches", self.fetches)

        for name in done:
            batch = self.batches[name]
            outcome = batch["outcome"]
            desc = batch["desc"]
            label = name
            entry = {"label": label, "index": batch["index"], "slot": "%#x" % batch["slot"],
                     "code": outcome.code, "client": outcome.client, "hop": outcome.hop,
                     "address": "%#x" % outcome.address, "epoch": outcome.epoch,
                     "choices": batch["choices"] and
                     [["%#x" % w, "%#x" % a] for w, a in batch["choices"]]}
            if batch["beat_fault"]:
                entry.update({"client": -1, "hop": -1,
                              "address": "read beat %d" % batch["beat_fault"][0],
                              "choices": "by the line read"})
            self.manifest["batches"].append(entry)
            invalid = outcome.code == sm.ERR_DESCRIPTOR
            fetch_failed = outcome.error and outcome.client == sm.CLIENT_DESC
            self.window["batches"] += 1
            self.window["desc_bytes"] += sm.DESC_BYTES
            if outcome.epoch is not None:
                self.last_epoch = outcome.epoch
                self.last_epoch_known = True
                if outcome.epoch == EPOCHS:
                    self.window["sweeps"] += 1
            elif invalid or fetch_failed:
                self.last_epoch_known = False
            if outcome.error:
                self.irq_bits |= 2
            else:
                self.irq_bits |= 1
            if outcome.counters is not None:
                for key, value in outcome.counters.items():
                    self.window["counters"][key] = self.window["counters"].get(key, 0) + value
            elif invalid and outcome.status_written:
                self.window["counters"]["WR_BYTES"] = \
                    self.window["counters"].get("WR_BYTES", 0) + BEAT
            elif fetch_failed:
                pass
            else:
                self.window["exact"] = False
            self.allow_writes(batch, capacity=outcome.error or outcome.counters is None)

            # Error registers and the record. A cleared error leaves only the record.
            if outcome.error and name != cleared:
                if batch["beat_fault"]:
                    s.add("allow_beat_fault", self.beat_fault_lines(label, batch))
                else:
                    choices = batch["choices"] or [(outcome.code | outcome.client << 8
                                                    | outcome.hop << 12, outcome.address)]
                    for word, address in choices:
                        s.add("allow_error", "%x" % word, "%x" % address)
                s.add("check_error", "%x" % batch["index"], "%x" % batch["slot"],
                      int(outcome.status_written))
                if self.has_faults(batch) or batch.get("abort"):
                    s.add("quiet_check")
                if step.get("stop_counts") and outcome.status_written:
                    s.add("stop_counts", "%x" % batch["slot"])
            if outcome.status_written:
                s.add("batch_cycles", label, "%x" % batch["slot"])
            self.manifest["tbcount_labels"].append(label)

        # Error registers left clear by the clear
        if cleared and not error:
            for offset in (REG_ERR_CODE, 0x02C, 0x030, 0x034):
                s.apb_read(offset, 0)

        # Ring registers and status
        self.ring["head"] = (self.ring["head"] + len(done)) % self.ring["size"]
        s.apb_read(REG_RING_HEAD, self.ring["head"])
        empty = not self.pending
        value = (STATUS_ERROR if error else 0) | (STATUS_EMPTY if empty else 0)
        mask = STATUS_BUSY | STATUS_ERROR | STATUS_EMPTY | STATUS_HOP
        if self.last_epoch_known:
            value |= self.last_epoch << 8
            mask |= STATUS_EPOCH
        s.apb_read(REG_STATUS, value, mask)

        # Interrupt bits, then clear them
        s.apb_read(REG_IRQ_STATUS, self.irq_bits, 0x3)
        if step.get("irq_pairs"):
            self.irq_pairs()
        else:
            s.apb_write(REG_IRQ_STATUS, 0x3)
        s.add("irq_level", 0)
        self.irq_bits = 0

        # Memory image
        self.waits = getattr(self, "waits", 0) + 1
        image = "expect_%d.hex" % self.waits
        write_expect_image(self.memory, os.path.join(self.outdir, image))
        s.add("check", image)

        # Counters of the window, once the sweep has ended
        s.poll(REG_STATUS, 0, STATUS_SWEEP, 4 * SWEEP_CYCLES)
        window = self.window
        s.add("counters", int(window["exact"] and not error), "%s" % "_".join(done))
        s.apb_read(0x128, window["batches"])
        s.apb_read(0x118, window["desc_bytes"])
        s.apb_read(REG_SWEEP_CYCLES, SWEEP_CYCLES * window["sweeps"])
        if window["exact"]:
            counters = dict(window["counters"])
            for key, offset in sm.COUNTER_OFFSETS.items():
                if key in ("BATCHES", "RD_BYTES_DESC"):
                    continue
                s.apb_read(offset, counters.get(key, 0))
        if "clear_read" in step:
            self.clear_read(step["clear_read"])
        else:
            s.apb_write(REG_CTRL, CTRL_ENABLE | CTRL_CLEAR_COUNTERS)
        self.window = {"counters": {}, "exact": True, "sweeps": 0, "batches": 0,
                       "desc_bytes": 0, "label": None}
        self.halted = bool(error)

    def batch_cycles(self, batch):
        outcome = batch["outcome"]
        lines = 0
        lookups = 0
        if outcome.batch is not None:
            lines = len(outcome.batch.reads)
            lookups = outcome.batch.lookups
        # Enough for a block that issues one read at a time, so only a hang trips it
        return 4000 + 16 * lookups + (self.lat_max + 16) * (lines + 2)

    def plan_rings(self):
        """Give every submitted batch its ring slot, one ring from the start and one after
        each reset, and place the descriptors."""
        rings = [[]]
        for step in self.case["steps"]:
            if step["op"] == "submit":
                rings[-1] += step["batches"]
            elif step["op"] == "reset":
                rings.append([])
        self.rings = []
        for names in rings:
            size = max(2, len(names) + 1)
            base = self.arena.place(sm.DESC_BYTES * size, fill=0)
            self.rings.append({"base": base, "size": size, "tail": 0, "head": 0})
            for index, name in enumerate(names):
                batch = self.batches[name]
                if "slot" in batch:
                    raise CaseError("batch %s submitted twice" % name)
                batch["index"] = index
                batch["slot"] = sm.write_ring_entry(self.memory, base, index, batch["raw"])

    def build(self):
        os.makedirs(self.outdir, exist_ok=True)
        s = self.script
        s.comment("generated from the case by dv/gen/build_subgraph_case.py")
        self.place_graphs()
        self.place_seed_lists()
        self.place_batches()
        self.plan_rings()
        init_beats = write_init_image(self.memory, os.path.join(self.outdir, "init.hex"))
        s.add("load", "init.hex")
        self.setup_memory_model()
        self.setup_ranges()

        # The writable bytes of every batch follow from its outcome, so they are placed here
        # once the model has run every step
        self.write_ranges = []
        ranges_at = len(s.lines)

        # Registers out of reset, then the ring
        s.apb_read(REG_ID, BLOCK_ID)
        s.apb_read(REG_STATUS, STATUS_RESET)
        self.check_register_map()
        self.fresh_state()
        self.open_ring(self.rings.pop(0))
        self.program_registers()

        for step in self.case["steps"]:
            op = step["op"]
            s.comment("step %s" % json.dumps(step, sort_keys=True))
            if op == "submit":
                self.step_submit(step)
            elif op == "wait":
                self.step_wait(step)
            elif op == "abort":
                self.step_abort(step)
            elif op == "abort_after_error":
                self.step_abort_after_error(step)
            elif op == "drain_reads":
                self.step_drain_reads(step)
            elif op == "reset":
                self.step_reset(step)
            elif op == "clear_error":
                self.step_clear_error(step)
            elif op in ("disable", "enable", "abort_idle", "busy_ring_write", "irq_enable"):
                self.step_control(step)
            elif op == "register_pairs":
                self.register_pairs()
            else:
                raise CaseError("unknown step %s" % op)
        if self.pending:
            raise CaseError("batches %s submitted and never waited for" % ", ".join(self.pending))
        for name, batch in self.batches.items():
            if not batch["submitted"]:
                raise CaseError("batch %s is never submitted" % name)
        s.add("irq_level", 0)
        s.lines[ranges_at:ranges_at] = self.write_ranges
        s.save(os.path.join(self.outdir, "script.txt"))
        max_cycles = number(self.case.get("max_cycles", self.cycle_budget * 3 + 100000))
        self.manifest.update({"init_beats": init_beats, "max_cycles": max_cycles})
        with open(os.path.join(self.outdir, "manifest.json"), "w") as out:
            json.dump(self.manifest, out, indent=1)
        return self.manifest


# Case list

def overflow_keys(count):
    """Keys that four buckets of each sub-table hold, ordered so that the first 128 fill all
    eight buckets, followed by count - 128 more keys of those buckets."""
    keys = np.arange(sm.MAX_VERTEX_COUNT, dtype=np.uint32)
    first = (keys * np.uint32(sm.MULTIPLIERS[0]) & np.uint32(0xFFFFFF)) >> np.uint32(14)
    second = (keys * np.uint32(sm.MULTIPLIERS[1]) & np.uint32(0xFFFFFF)) >> np.uint32(14)
    low = [3, 100, 517, 900]
    inside = np.isin(first, low)
    high = list(np.argsort(-np.bincount(second[inside], minlength=sm.BUCKETS),
                           kind="stable")[:4])
    pool = [int(g) for g in keys[inside & np.isin(second, high)]]

    # Fill with the least filled bucket first, checked against the model's table
    table = sm.Table(sm.MAX_VERTICES)
    ordered = []
    while len(ordered) < 128:
        best = None
        for g in pool:
            a, b = table.counts[0, sm.bucket(g, 0)], table.counts[1, sm.bucket(g, 1)]
            if (a < sm.BUCKET_ENTRIES or b < sm.BUCKET_ENTRIES) and \
                    (best is None or min(a, b) < best[0]):
                best = (min(a, b), g)
        if best is None:
            raise CaseError("bucket fill stuck after %d keys" % len(ordered))
        table.lookup(best[1])
        ordered.append(best[1])
        pool.remove(best[1])
    if sorted(int(c) for c in table.counts[table.counts > 0]) != [16] * 8:
        raise CaseError("the keys do not fill eight buckets")
    return ordered + pool[:count - 128]


def middle(items):
    items = sorted(items)
    if not items:
        raise CaseError("nothing to choose from")
    return items[(len(items) - 1) // 2]


class Resolver(SubgraphCaseBuilder):
    """Turns the list's generator keys into concrete case keys with dry runs of the model."""

    def entries_of_hop(self, dry, hop):
        steps = sorted(step for readers in dry.reads.values() for _, h, step in readers
                       if h == hop)
        return steps

    def read_line(self, batch, array, hop):
        dry = batch["dry"]
        client = sm.CLIENT_FETCH if array in ("col_idx", "edge_weight") else sm.CLIENT_WALK
        base = batch["arrays"][array]
        graph = batch["graph"]
        size = {"seed_list": 4 * len(batch["seeds"][1]), "row_ptr": 4 * (graph.vertices + 1),
                "col_idx": 4 * graph.edges, "edge_weight": graph.edges}[array]
        candidates = []
        for line, readers in dry.reads.items():
            if not base <= line < base + size:
                continue
            if {(c, h) for c, h, _ in readers} != {(client, hop)}:
                continue
            candidates.append((min(step for _, _, step in readers), line))
        if not candidates:
            raise CaseError("no line of %s is read in hop %d alone" % (array, hop))
        return middle(candidates)[1] - floor_beat(base)

    def write_burst(self, batch, array, which="middle"):
        desc = batch["desc"]
        dry = batch["dry"]
        for name, hop, address, data in sm.output_arrays(desc, dry):
            label = name if hop in (0, None) else "%s_%d" % (name, hop)
            if label == array:
                bursts = (len(data) + sm.BURST - 1) // sm.BURST
                if bursts == 0:
                    raise CaseError("array %s is empty" % array)
                index = {"first": 0, "middle": (bursts - 1) // 2, "last": bursts - 1}[which]
                return index * sm.BURST
        raise CaseError("no output array %s" % array)

    def frontier_vertex(self, batch, hop):
        """A vertex of the middle of hop's frontier that no earlier hop walks."""
        dry = batch["dry"]
        first = dry.counts[hop - 2] if hop >= 2 else 0
        vertices = dry.vertex_list[first:dry.counts[hop - 1]]
        if not vertices:
            raise CaseError("hop %d has no new frontier vertex" % hop)
        return vertices[(len(vertices) - 1) // 2]


def resolve_case(name, entry):
    """A case of the list with its generator keys replaced by concrete ones."""
    case = json.loads(json.dumps(entry))
    case.pop("name", None)
    case["suite"] = "subgraph"
    plans = {}
    for batch_name, spec in case.get("batches", {}).items():
        if "resolve" in spec:
            plans[batch_name] = spec.pop("resolve")
    for list_name, spec in case.get("seed_lists", {}).items():
        if "overflow" in spec:
            spec["values"] = overflow_keys(number(spec.pop("overflow")))

    # Graph edits first, since they change every later dry run
    for batch_name, plan in plans.items():
        spec = case["batches"][batch_name]
        if not any(key in plan for key in ("bad_row_ptr", "bad_index", "bad_seed")):
            continue
        resolver = Resolver(case, os.devnull)
        resolver.place_graphs()
        resolver.place_seed_lists()
        resolver.place_batches()
        batch = resolver.batches[batch_name]
        graph_spec = case["graphs"][spec["graph"]]
        edits = graph_spec.setdefault("edits", {})
        if "bad_row_ptr" in plan:
            v = resolver.frontier_vertex(batch, number(plan["bad_row_ptr"]))
            start = resolver.memory.read_u32(batch["graph"].row_ptr + 4 * v)
            if start == 0:
                raise CaseError("vertex %d starts at position 0" % v)
            edits.setdefault("row_ptr", {})[str(v + 1)] = start - 1
        if "bad_index" in plan:
            hop = number(plan["bad_index"])
            v = resolver.frontier_vertex(batch, hop)
            start = resolver.memory.read_u32(batch["graph"].row_ptr + 4 * v)
            end = resolver.memory.read_u32(batch["graph"].row_ptr + 4 * (v + 1))
            fanout = number(spec["hops"][hop - 1]["fanout"])
            positions = sm.sample_positions(v, start, end - start, fanout,
                                            number(spec["hops"][hop - 1]["sample_seed"]))
            if not positions:
                raise CaseError("vertex %d samples no edge" % v)
            vertex_count = spec.get("vertex_count")
            vertex_count = batch["graph"].vertices if vertex_count is None else \
                number(vertex_count)
            edits.setdefault("col", {})[str(middle(positions))] = vertex_count + 7
        if "bad_seed" in plan:
            values = case["seed_lists"][spec["seeds"]]["values"]
            values[(len(values) - 1) // 2] = batch["graph"].vertices

    # Capacities and faults from a dry run of the edited case
    if plans:
        resolver = Resolver(case, os.devnull)
        resolver.place_graphs()
        resolver.place_seed_lists()
        resolver.place_batches()
    for batch_name, plan in plans.items():
        spec = case["batches"][batch_name]
        batch = resolver.batches[batch_name]
        dry = batch["dry"]
        hops = len(spec["hops"])
        if "vertex_capacity" in plan:
            spec["vertex_capacity"] = dry.counts[hops] + number(plan["vertex_capacity"])
        if "edge_capacity" in plan:
            hop = number(plan["edge_capacity"]["hop"])
            spec["hops"][hop - 1]["edge_capacity"] = dry.edges[hop] + \
                number(plan["edge_capacity"]["change"])
        for fault in plan.get("faults", []):
            fault = dict(fault)
            array = fault["array"]
            if fault["kind"] == "rd" and array in INPUT_ARRAYS:
                fault["offset"] = resolver.read_line(batch, array, number(fault.pop("hop")))
            elif fault["kind"] == "wr" and array not in ("status",):
                fault["offset"] = resolver.write_burst(batch, array,
                                                       fault.pop("burst", "middle"))
            fault.setdefault("length", BEAT)
            spec.setdefault("faults", []).append(fault)
        unknown = set(plan) - {"vertex_capacity", "edge_capacity", "faults", "bad_row_ptr",
                               "bad_index", "bad_seed"}
        if unknown:
            raise CaseError("case %s batch %s: unknown generator keys %s" % (
                name, batch_name, ", ".join(sorted(unknown))))
    ordered = {"suite": "subgraph", "generated": GENERATED}
    ordered.update(case)
    return ordered


def write_cases(list_path, folder):
    with open(list_path) as handle:
        entries = json.load(handle)
    names = []
    for entry in entries:
        name = entry["name"]
        print("resolving %s" % name, flush=True)
        case = resolve_case(name, entry)
        path = os.path.join(folder, "%s.json" % name)
        with open(path, "w") as out:
            json.dump(case, out, indent=1)
            out.write("\n")
        names.append(name)
    return names


def load_case(path):
    with open(path) as handle:
        return json.load(handle)


def main():
    parser = argparse.ArgumentParser(description="Build or write subgraph engine cases")
    parser.add_argument("cases", nargs="*", help="case files to build")
    parser.add_argument("--out", default=os.path.join("build", "subgraph-cases"),
                        help="folder for the built cases")
    parser.add_argument("--write-cases", action="store_true",
                        help="write dv/tests/cases/sg_*.json from the case list")
    args = parser.parse_args()
    if args.write_cases:
        names = write_cases(CASE_LIST, CASES)
        print("wrote %d cases" % len(names))
        return 0
    for path in args.cases:
        name = os.path.splitext(os.path.basename(path))[0]
        manifest = SubgraphCaseBuilder(load_case(path), os.path.join(args.out, name)).build()
        print("%s: %d batches, %d initial beats, watchdog %d cycles" % (
            name, len(manifest["batches"]), manifest["init_beats"], manifest["max_cycles"]))
    return 0


if __name__ == "__main__":
    sys.exit(main())
