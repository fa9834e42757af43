#!/usr/bin/env python3
# Test case builder

import argparse
import json
import math
import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)
sys.path.insert(0, os.path.join(HERE, "..", "model"))

import gna_model as gm  # noqa: E402
from features import make_features  # noqa: E402
from graphs import Graph, make_graph  # noqa: E402
from layout import (Allocator, Script, pack_descriptor, write_expect_image,  # noqa: E402
                    write_init_image)

REG = {
    "ID": 0x000, "CTRL": 0x004, "STATUS": 0x008, "IRQ_STATUS": 0x00C, "IRQ_ENABLE": 0x010,
    "RING_BASE_LO": 0x014, "RING_BASE_HI": 0x018, "RING_SIZE": 0x01C, "RING_HEAD": 0x020,
    "RING_TAIL": 0x024, "ERR_CODE": 0x028, "ERR_ADDR_LO": 0x02C, "ERR_ADDR_HI": 0x030,
    "ERR_INDEX": 0x034, "ARB_SHARE": 0x040, "RD_QUOTA": 0x044,
}
COUNTERS = [
    ("AGG_CYCLES", 0x100), ("COMB_CYCLES", 0x104), ("LANE_BUSY", 0x108), ("RD_BUSY", 0x10C),
    ("RD_BYTES_DESC", 0x110), ("RD_BYTES_EDGE", 0x114), ("RD_BYTES_GATHER", 0x118),
    ("RD_BYTES_WEIGHT", 0x11C), ("WR_BYTES", 0x120), ("ARRAY_CYCLES", 0x124),
    ("MAC_CYCLES", 0x128), ("WINDOW_HITS", 0x12C), ("WINDOW_MISSES", 0x130), ("JOBS", 0x134),
    ("TILES", 0x138), ("WEIGHT_WAIT", 0x13C),
]
RESET_VALUES = {
    "ID": 0x474E4101, "CTRL": 0, "IRQ_STATUS": 0, "IRQ_ENABLE": 0, "RING_BASE_LO": 0,
    "RING_BASE_HI": 0, "RING_SIZE": 0, "RING_HEAD": 0, "RING_TAIL": 0, "ERR_CODE": 0,
    "ERR_ADDR_LO": 0, "ERR_ADDR_HI": 0, "ERR_INDEX": 0, "ARB_SHARE": 0x04020802,
    "RD_QUOTA": 0x00104010,
}
CTRL_ENABLE = 1
CTRL_ABORT = 2
CTRL_CLEAR_ERROR = 4
CTRL_CLEAR_COUNTERS = 8
AGG_OPS = {"sum": gm.AGG_SUM, "mean": gm.AGG_MEAN, "max": gm.AGG_MAX}
PASS_CODES = {"main": gm.PASS_MAIN, "transform": gm.PASS_TRANSFORM,
              "aggregate": gm.PASS_AGGREGATE}

JOB_DEFAULTS = {
    "order": "aggregate_first", "agg": "sum", "self": False, "self_factor": 128,
    "edge_weight": False, "skip": False, "relu": False, "concentrated_only": True,
    "out_bitmap": False, "d_out": 64, "sample_limit": 32, "threshold": 32, "out_pad": 64,
    "inter_pad": 64, "flags_noise": False, "unused_garbage": False,
}


class CaseError(Exception):
    pass


def number(value):
    return int(value, 0) if isinstance(value, str) else int(value)


def choose_quant(ratio):
    """Scale and shift with scale / 2^shift close to ratio."""
    if ratio <= 0:
        return 1, 0
    shift = int(math.floor(math.log2(65535 / ratio)))
    shift = max(0, min(63, shift))
    scale = int(round(ratio * (1 << shift)))
    return max(1, min(65535, scale)), shift


class Ring:
    def __init__(self, base, size):
        self.base = base
        self.size = size
        self.head = 0
        self.tail = 0
        self.slots = {}


class CaseBuilder:
    def __init__(self, case, outdir):
        self.case = case
        self.outdir = outdir
        self.rng = np.random.default_rng(case.get("seed", 1))
        self.memory = gm.Memory()
        layout = case.get("memory", {})
        self.alloc = Allocator(self.memory, number(layout.get("base", "0x40000000")), self.rng,
                               near_page=layout.get("near_page", False))
        self.graphs = {}
        self.features = {}
        self.jobs = {}
        self.script = Script()
        self.batches = []
        self.tbcount_labels = []
        self.weight_ranges = {}
        self.expect_files = []
        self.total_timeout = 0
        if "random" in case:
            self.expand_random(case["random"])

    # Random jobs

    def expand_random(self, spec):
        rng = np.random.default_rng(spec.get("seed", 1))
        case = self.case
        case.setdefault("graphs", {})
        case.setdefault("features", {})
        case.setdefault("jobs", {})
        steps = case.setdefault("steps", [])
        names = []
        for k in range(spec["jobs"]):
            vertices = int(rng.integers(spec["vertices"][0], spec["vertices"][1] + 1))
            degree = int(rng.integers(0, spec.get("max_avg_degree", 10) + 1))
            graph = "g%d" % k
            case["graphs"][graph] = {"kind": str(rng.choice(["uniform", "powerlaw"])),
                                     "vertices": vertices, "avg_degree": max(degree, 1),
                                     "max_ratio": 16}
            d_in = int(rng.choice(spec["d_in"]))
            zero = float(rng.choice(spec.get("zero_blocks", [0.0])))
            case["features"]["x%d" % k] = {"graph": graph, "d": d_in, "zero_blocks": zero,
                                           "stride_pad": 64 * int(rng.integers(0, 2))}
            first = int(rng.integers(0, vertices // 3 + 1))
            count = int(rng.integers(1, vertices - first + 1))
            job = {
                "graph": graph, "features": "x%d" % k,
                "d_out": int(rng.choice(spec["d_out"])),
                "order": str(rng.choice(spec.get("orders", ["aggregate_first"]))),
                "agg": str(rng.choice(spec.get("aggs", ["sum", "mean", "max"]))),
                "self": bool(rng.integers(0, 2)) and spec.get("self", True),
                "self_factor": int(rng.integers(0, 256)),
                "edge_weight": bool(rng.integers(0, 2)) and spec.get("edge_weight", True),
                "relu": bool(rng.integers(0, 2)) and spec.get("relu", True),
                "skip": bool(rng.integers(0, 2)) and spec.get("skip", False),
                "out_bitmap": bool(rng.integers(0, 2)) and spec.get("out_bitmap", False),
                "concentrated_only": (not spec.get("disperse", False))
                or bool(rng.integers(0, 2)),
                "sample_limit": int(rng.choice(spec.get("sample_limits", [1, 2, 4, 8, 16, 32]))),
                "threshold": int(rng.integers(0, 33)),
                "dst": [first, count],
                "seed": int(rng.integers(0, 1 << 32)),
                "flags_noise": bool(rng.integers(0, 2)),
                "out_pad": 64 * int(rng.integers(0, 2)),
                "inter_pad": 64 * int(rng.integers(0, 2)),
            }
            case["jobs"]["r%d" % k] = job
            names.append("r%d" % k)
        batch_low, batch_high = spec.get("batch", [1, 1])
        while names:
            size = int(rng.integers(batch_low, batch_high + 1))
            steps.append({"op": "submit", "jobs": names[:size]})
            steps.append({"op": "wait"})
            names = names[size:]

    # Arrays

    def build_graph(self, name, spec):
        if spec["kind"] == "explicit":
            graph = explicit_graph(spec)
        else:
            graph = make_graph(self.rng, spec)
        vertices = graph.vertices
        low, high = spec.get("edge_weight_range", [-128, 127])
        weights = self.rng.integers(low, high + 1, size=max(graph.edges, 1)).astype(np.int8)
        entry = {"graph": graph, "vertices": vertices, "edge_weights": weights}
        entry.update(self.place_graph(name, graph.row_ptr, graph.col, weights))
        self.graphs[name] = entry

    def place_graph(self, name, row_ptr, col, weights):
        row_ptr_addr = self.alloc.alloc(name + ".row_ptr", 4 * len(row_ptr), align=4)
        self.memory.load(row_ptr_addr, np.asarray(row_ptr, dtype="<u4").view(np.uint8))
        col_addr = self.alloc.alloc(name + ".col", 4 * max(len(col), 1), align=4)
        if len(col):
            self.memory.load(col_addr, np.asarray(col, dtype="<u4").view(np.uint8))
        weight_addr = self.alloc.alloc(name + ".edge_weight", max(len(weights), 1), align=1)
        self.memory.load(weight_addr, np.asarray(weights, dtype=np.int8).view(np.uint8))
        return {"row_ptr_addr": row_ptr_addr, "col_addr": col_addr,
                "edge_weight_addr": weight_addr}

    def build_features(self, name, spec):
        graph = self.graphs[spec["graph"]]
        vertices = graph["vertices"]
        d = spec["d"]
        rows, words = make_features(self.rng, vertices, d, spec)
        if "set_rows" in spec or "bitmap_rows" in spec:
            rows, words = edit_features(rows, words, spec)
        stride = gm.padded(d) + spec.get("stride_pad", 0)
        addr = self.alloc.alloc(name + ".rows", vertices * stride)
        block = np.zeros((vertices, stride), dtype=np.uint8)
        block[:, :d] = rows.view(np.uint8)
        if spec.get("padding_noise", True):
            block[:, d:] = self.rng.integers(0, 256, size=(vertices, stride - d))
        self.memory.load(addr, block.reshape(-1))
        bitmap_addr = self.alloc.alloc(name + ".bitmap", 8 * vertices, align=8,
                                       offset=spec.get("bitmap_offset", 0))
        self.memory.load(bitmap_addr, words.astype("<u8").view(np.uint8))
        self.features[name] = {"addr": addr, "stride": stride, "bitmap_addr": bitmap_addr,
                               "d": d, "vertices": vertices, "zero": spec.get("zero_blocks", 0.0),
                               "std": 74.0 * math.sqrt(1 - spec.get("zero_blocks", 0.0)),
                               "rows": rows, "words": words}

    def garbage_array(self, name, size, align=64):
        addr = self.alloc.alloc(name, size, align=align)
        self.memory.load(addr, self.rng.integers(0, 256, size=size).astype(np.uint8))
        return addr

    def build_job(self, name, spec):
        job = dict(JOB_DEFAULTS)
        job.update(spec)
        graph = self.graphs[job["graph"]]
        vertices = graph["vertices"]
        if "input_job" in job:
            source = self.jobs[job["input_job"]]
            feat = {"addr": source["fields"]["out_addr"],
                    "stride": source["fields"]["out_stride"],
                    "bitmap_addr": source["fields"]["out_bitmap_addr"],
                    "d": source["fields"]["d_out"], "std": 40.0}
        else:
            feat = self.features[job["features"]]
        d_in = feat["d"]
        d_out = job["d_out"]
        order = 1 if job["order"] == "combine_first" else 0
        agg = AGG_OPS[job["agg"]]
        first, count = job.get("dst", [0, vertices])
        src_first, src_count = job.get("src", [0, vertices])
        limit = job["sample_limit"]
        seed = job.get("seed", int(self.rng.integers(0, 1 << 32)))
        row_ptr_addr = graph["row_ptr_addr"]
        col_addr = graph["col_addr"]
        row_ptr = graph["graph"].row_ptr.copy()
        col = graph["graph"].col.copy()

        # Data errors on private copies of the graph
        if "bad_index" in job:
            bad = job["bad_index"]
            v = bad["vertex"]
            start, degree = int(row_ptr[v]), int(row_ptr[v + 1] - row_ptr[v])
            positions = gm.sample_positions(v, start, degree, limit, seed)
            if bad.get("sampled", True):
                e = positions[len(positions) // 2]
            else:
                others = [e for e in range(start, start + degree) if e not in positions]
                if not others:
                    raise CaseError("vertex %d has no unsampled edge" % v)
                e = others[len(others) // 2]
            col[e] = bad.get("value", graph["vertices"] + 5)
            places = self.place_graph(name + ".bad", row_ptr, col, graph["edge_weights"])
            col_addr = places["col_addr"]
            row_ptr_addr = places["row_ptr_addr"]
        if "bad_row_ptr" in job:
            i = job["bad_row_ptr"]["vertex"]
            if row_ptr[i - 1] < 1:
                raise CaseError("row pointer %d cannot decrease" % i)
            row_ptr[i] = row_ptr[i - 1] - 1
            places = self.place_graph(name + ".bad", row_ptr, col, graph["edge_weights"])
            col_addr = places["col_addr"]
            row_ptr_addr = places["row_ptr_addr"]

        # Weights, biases and scales
        blocks = gm.column_blocks(d_out)
        weights = self.rng.integers(-128, 128, size=(d_in, 32 * blocks)).astype(np.int8)
        if "weight_matrix" in job:
            weights = fixed_weights(job["weight_matrix"], d_in, 32 * blocks)
        layout = np.concatenate([weights[:, 32 * j:32 * (j + 1)].reshape(-1)
                                 for j in range(blocks)])
        weight_addr = self.alloc.alloc(name + ".weight", len(layout))
        self.memory.load(weight_addr, layout.view(np.uint8))
        degrees = np.diff(row_ptr)[first:first + count]
        sampled = np.minimum(np.maximum(degrees, 0), limit)
        mean_n = max(float(sampled.mean()) if count else 1.0, 1.0)
        w_std = 1.0
        if job["edge_weight"]:
            low, high = self.case["graphs"][job["graph"]].get("edge_weight_range", [-128, 127])
            w_std = math.sqrt((low * low + low * high + high * high) / 3.0)
        terms = mean_n * w_std ** 2 + ((job["self_factor"] / 128.0) ** 2 if job["self"] else 0)
        a_std = 128.0 * feat["std"] * math.sqrt(max(terms, 1e-3))
        if agg == gm.AGG_MEAN:
            a_std /= mean_n
        agg_scale, agg_shift = choose_quant(48.0 / a_std)
        agg_scale = job.get("agg_scale", agg_scale)
        agg_shift = job.get("agg_shift", agg_shift)
        p_std = math.sqrt(d_in) * 45.0 * 74.0
        scales = np.zeros(d_out, dtype=np.uint32)
        for c in range(d_out):
            scale, shift = choose_quant(48.0 / p_std * (0.6 + 0.8 * self.rng.random()))
            if c % 16 == 5:
                scale, shift = 1, 0
            elif c % 16 == 9:
                scale, shift = 0, int(self.rng.integers(0, 64))
            scales[c] = scale | shift << 16
        if "scale_values" in job:
            scales = fixed_scales(job["scale_values"], d_out)
        if order == 0:
            bias = self.rng.normal(0, p_std / 2, size=d_out).astype(np.int64)
            bias[3::16] = (1 << 31) - 1 - self.rng.integers(0, 1 << 16, size=len(bias[3::16]))
            bias[7::16] = -(1 << 31) + self.rng.integers(0, 1 << 16, size=len(bias[7::16]))
        else:
            bias = self.rng.integers(-40, 41, size=d_out).astype(np.int64)
            bias[3::16] = (1 << 31) - 1
            bias[7::16] = -(1 << 31)
            bias[11::16] = 1000
        if "bias_values" in job:
            bias = np.broadcast_to(np.asarray(job["bias_values"], dtype=np.int64), (d_out,)).copy()
        bias_addr = self.alloc.alloc(name + ".bias", 4 * d_out)
        self.memory.load(bias_addr, np.asarray(bias, dtype="<i4").view(np.uint8))
        scale_addr = self.alloc.alloc(name + ".scale", 4 * d_out)
        self.memory.load(scale_addr, scales.astype("<u4").view(np.uint8))

        # Outputs
        out_stride = gm.padded(d_out) + job["out_pad"]
        out_addr = self.garbage_array(name + ".out", vertices * out_stride)
        out_bitmap_addr = self.garbage_array(name + ".out_bitmap", 8 * vertices, align=8)
        inter_stride = gm.padded(d_out) + job["inter_pad"]
        inter_addr = inter_bitmap_addr = 0
        if order == 1:
            inter_addr = self.garbage_array(name + ".inter", vertices * inter_stride)
            inter_bitmap_addr = self.garbage_array(name + ".inter_bitmap", 8 * vertices, align=8)
        elif job["unused_garbage"]:
            inter_addr = 0xFF_0000_0000_0123
            inter_bitmap_addr = 0x1_0000_0000_0005
            inter_stride = 3

        flags = (order | agg << 1 | int(job["self"]) << 3 | int(job["edge_weight"]) << 4
                 | int(job["skip"]) << 5 | int(job["relu"]) << 6
                 | int(job["concentrated_only"]) << 7 | int(job["out_bitmap"]) << 8)
        if job["flags_noise"]:
            flags |= int(self.rng.integers(0, 1 << 23)) << 9
        fields = {
            "flags": flags, "d_in": d_in, "d_out": d_out,
            "vertex_count": job.get("vertex_count", vertices),
            "dst_first": first, "dst_count": count, "src_first": src_first,
            "src_count": src_count, "sample_limit": limit, "threshold": job["threshold"],
            "self_factor": job["self_factor"], "seed": seed, "agg_scale": agg_scale,
            "agg_shift": agg_shift, "feat_stride": feat["stride"], "out_stride": out_stride,
            "inter_stride": inter_stride, "row_ptr_addr": row_ptr_addr,
            "col_idx_addr": col_addr, "edge_weight_addr": graph["edge_weight_addr"],
            "feat_addr": feat["addr"], "feat_bitmap_addr": feat["bitmap_addr"],
            "weight_addr": weight_addr, "bias_addr": bias_addr, "scale_addr": scale_addr,
            "out_addr": out_addr, "out_bitmap_addr": out_bitmap_addr, "inter_addr": inter_addr,
            "inter_bitmap_addr": inter_bitmap_addr,
        }
        if job["unused_garbage"]:
            if not job["edge_weight"]:
                fields["edge_weight_addr"] = 0xABCD_0000_0000_0001
            if not job["skip"]:
                fields["feat_bitmap_addr"] = 0x8000_0000_0000_0003
            if not job["out_bitmap"]:
                fields["out_bitmap_addr"] = 0x4000_0000_0000_0007
        for key, value in job.get("fields", {}).items():
            fields[key] = number(value)
        raw = {number(k): (number(v[0]), v[1]) for k, v in job.get("raw", {}).items()}
        descriptor = pack_descriptor(fields, raw)

        # Rough cycle estimate for time-outs
        b_agg = gm.blocks_of(d_in if order == 0 else d_out)
        feature_beats = (int(sampled.sum()) + (count if job["self"] else 0)) * b_agg
        mac = 0
        weight_beats = 32 * d_in * blocks // 64
        if order == 1:
            feature_beats += src_count * gm.blocks_of(d_in)
            mac = (src_count + 31) // 32 * blocks * d_in
        else:
            mac = (count + 31) // 32 * blocks * d_in
        writes = count * (gm.blocks_of(d_out) + 1) * (2 if order else 1)
        estimate = (4000 + 4 * (feature_beats + weight_beats + writes + count) + 2 * mac
                    + 2000 * (gm.tiles_of(count, b_agg) + 1))
        self.jobs[name] = {"spec": job, "fields": fields, "descriptor": descriptor,
                           "estimate": estimate, "weights": weights[:, :d_out],
                           "bias": np.asarray(bias, dtype=np.int64), "scales": scales,
                           "row_ptr": row_ptr, "col": col}

    # Ring planning

    def plan(self):
        rings = []
        ring = self.new_ring(self.case.get("ring", {}).get("size", 16))
        rings.append(ring)
        plan = []
        tails = {id(ring): 0}
        for step in self.case["steps"]:
            op = step["op"]
            if op == "submit":
                slots = []
                for name in step["jobs"]:
                    slot = tails[id(ring)]
                    if ring.slots.get(slot, name) != name:
                        raise CaseError("ring slot %d reused by another job" % slot)
                    ring.slots[slot] = name
                    addr = ring.base + 256 * slot
                    self.memory.load(addr, self.jobs[name]["descriptor"])
                    slots.append((name, slot, addr))
                    tails[id(ring)] = (slot + 1) % ring.size
                plan.append(slots)
            elif op == "reset":
                ring = self.new_ring(step.get("ring_size", ring.size))
                tails[id(ring)] = 0
                rings.append(ring)
                plan.append(ring)
            else:
                plan.append(None)
        return plan, rings

    def new_ring(self, size):
        cursor = (self.alloc.cursor + 255) // 256 * 256
        self.alloc.cursor = cursor
        self.ring_count = getattr(self, "ring_count", 0) + 1
        base = self.alloc.alloc("ring%d" % self.ring_count, 256 * size, near_page=False)
        assert base % 256 == 0
        return Ring(base, size)

    # Script pieces

    def setup_registers(self, ring):
        s = self.script
        s.comment("reset values")
        for name, value in RESET_VALUES.items():
            s.apb_read(REG[name], value)
        s.apb_read(REG["STATUS"], 0, 0x33)
        for name, offset in COUNTERS:
            s.apb_read(offset, 0)
        s.comment("read-only and unlisted offsets")
        for offset in (REG["ID"], REG["STATUS"], REG["RING_HEAD"], REG["ERR_CODE"], 0x134):
            s.apb_write(offset, 0x5A5A5A5A)
        s.apb_read(REG["ID"], RESET_VALUES["ID"])
        s.apb_read(REG["RING_HEAD"], 0)
        s.apb_read(REG["ERR_CODE"], 0)
        s.apb_read(0x134, 0)
        for offset in (0x038, 0x03C, 0x048, 0x0FC, 0x140, 0xFFC):
            s.apb_write(offset, 0xFFFFFFFF)
            s.apb_read(offset, 0)
        s.apb_write(REG["ARB_SHARE"], 0x01FF0310)
        s.apb_read(REG["ARB_SHARE"], 0x01FF0310)
        s.apb_write(REG["ARB_SHARE"], RESET_VALUES["ARB_SHARE"])
        s.apb_read(REG["RING_TAIL"], 0, 0xFFFF)
        s.comment("ring setup")
        s.apb_write(REG["IRQ_ENABLE"], 3)
        s.apb_write(REG["RING_BASE_LO"], (ring.base & 0xFFFFFF00) | 0xA5)
        s.apb_write(REG["RING_BASE_HI"], ring.base >> 32)
        s.apb_write(REG["RING_SIZE"], ring.size)
        s.apb_read(REG["RING_BASE_LO"], ring.base & 0xFFFFFF00)
        s.apb_read(REG["RING_BASE_HI"], ring.base >> 32, 0xFF)
        s.apb_read(REG["RING_SIZE"], ring.size, 0xFFFF)
        self.held = {"ARB_SHARE": RESET_VALUES["ARB_SHARE"],
                     "RD_QUOTA": RESET_VALUES["RD_QUOTA"]}
        for name, value in self.case.get("registers", {}).items():
            s.apb_write(REG[name], number(value))
            s.apb_read(REG[name], number(value))
            self.held[name] = number(value)
        s.apb_write(REG["CTRL"], CTRL_ENABLE)
        s.apb_read(REG["CTRL"], CTRL_ENABLE, 0xF)

    def build(self):
        case = self.case
        for name, spec in case.get("graphs", {}).items():
            self.build_graph(name, spec)
        for name, spec in case.get("features", {}).items():
            self.build_features(name, spec)
        for name, spec in case.get("jobs", {}).items():
            self.build_job(name, spec)
        plan, rings = self.plan()
        os.makedirs(self.outdir, exist_ok=True)
        init_beats = write_init_image(self.memory, os.path.join(self.outdir, "mem_init.hex"))

        s = self.script
        axi = case.get("axi", {})
        s.add("seed", case.get("seed", 1))
        s.add("axi_rd_latency", *axi.get("rd_latency", [10, 40]))
        s.add("axi_wr_latency", *axi.get("wr_latency", [5, 20]))
        s.add("axi_reorder", axi.get("reorder", 0))
        s.add("axi_stall", *axi.get("stall", [0, 0, 0, 0, 0]))
        s.add("load", "mem_init.hex")
        self.add_weight_client_ranges()
        ring = rings[0]
        if case.get("drain_check"):
            # Every status record must find no read or write open
            s.add("drain_arm", "%010x" % ring.base, "%010x" % (ring.base + 256 * ring.size - 1))
        self.setup_registers(ring)

        model = gm.GnaModel(self.memory)
        self.model = model
        state = {"halted": False, "irq": 0, "err": (0, 0, 0, 0), "faults": [], "pending": [],
                 "batch": None, "ring": ring, "pairs": 0,
                 "irq_enable": self.initial_irq_enable(), "irq_level": False, "irq_rises": 0}
        for step, planned in zip(case["steps"], plan):
            op = step["op"]
            if op == "submit":
                self.step_submit(step, planned, state)
            elif op == "wait":
                self.step_wait(step, state)
            elif op == "abort":
                self.step_abort(step, state)
            elif op == "reset":
                self.step_reset(step, planned, state)
            elif op == "clear_error":
                self.step_clear_error(step, state)
            elif op == "hold":
                self.step_hold(step, state)
            elif op == "idle":
                s.add("wait", step.get("cycles", 100))
            elif op == "disable":
                self.step_disable(step, state)
            elif op == "enable":
                s.apb_write(REG["CTRL"], CTRL_ENABLE)
                self.read_after_enable(step, state)
            elif op == "write":
                if state["batch"] is not None:
                    raise CaseError("register writes go between batches")
                s.comment("write %s" % step["register"])
                s.apb_write(REG[step["register"]], number(step["value"]))
                s.apb_read(REG[step["register"]], number(step["value"]))
                self.held[step["register"]] = number(step["value"])
            elif op == "ring_write_busy":
                self.step_ring_write_busy(step, state)
            elif op == "register_read_back":
                self.step_register_read_back(step, state)
            elif op == "readonly_read_back":
                self.step_readonly_read_back(step, state)
            elif op == "clear_counters_read":
                self.step_clear_counters_read(step, state)
            elif op == "clear_error_read":
                self.step_clear_error_read(step, state)
            elif op == "clear_counters_busy":
                self.step_clear_counters_busy(step, state)
            elif op == "irq_enable":
                self.step_irq_enable(step, state)
            elif op == "irq_clear":
                self.step_irq_clear(step, state)
            elif op == "abort_after_read":
                self.step_abort_after_read(step, state)
            elif op == "abort_after_error":
                job = self.jobs[state["pending"][0][0]]
                s.comment("ABORT %d cycles after the first error response, a later error" %
                          step.get("delay", 0))
                s.add("abort_after_error", step.get("delay", 0), 10 * job["estimate"])
            elif op == "abort_at":
                self.step_abort_at(step, state)
            elif op == "slow_read":
                self.step_slow_read(step)
            elif op == "drain_watch":
                self.step_drain_watch(step, state)
            elif op == "clear_on_error":
                self.step_clear_on_error(step, state)
            elif op == "ctrl":
                if state["batch"] is not None and number(step["value"]) & CTRL_CLEAR_COUNTERS:
                    # The counters of the batch would no longer cover its jobs
                    raise CaseError("CLEAR_COUNTERS inside batch %s" % state["batch"]["label"])
                s.comment("write CTRL %#x" % number(step["value"]))
                s.apb_write(REG["CTRL"], number(step["value"]))
            elif op == "expect":
                self.step_expect(step)
            elif op == "irq_rises":
                s.comment("interrupt rises so far")
                s.add("irq_rises", state["irq_rises"])
            elif op == "axi":
                s.comment("memory timing from here on")
                if "rd_latency" in step:
                    s.add("axi_rd_latency", *step["rd_latency"])
                if "wr_latency" in step:
                    s.add("axi_wr_latency", *step["wr_latency"])
            else:
                raise CaseError("unknown step %s" % op)
        if state["pending"] or state["batch"] is not None:
            raise CaseError("case ends with jobs not waited for")
        if case.get("drain_check"):
            # A status write that fails was still issued
            s.add("status_records", sum(o["status_written"] or o["client"] == gm.CLIENT_STATUS
                                        for b in self.batches for o in b["outcomes"]))
        s.save(os.path.join(self.outdir, "script.txt"))
        manifest = {
            "name": case.get("name"), "tags": case.get("tags", []),
            "max_cycles": self.total_timeout + 200000, "batches": self.batches,
            "tbcount_labels": self.tbcount_labels, "targets": case.get("targets", []),
            "weight_ranges": self.weight_ranges,
            "expect_files": self.expect_files, "init_beats": init_beats,
        }
        with open(os.path.join(self.outdir, "manifest.json"), "w") as out:
            json.dump(manifest, out, indent=1)
        return manifest

    def add_weight_client_ranges(self):
        """Name the arrays the weight client reads, so that the testbench can count the read
        IDs it holds. Biases count only in an aggregate-first job, as the command unit reads
        the biases of a combine-first job. A descriptor with D_IN or D_OUT out of range reads
        no array."""
        s = self.script
        s.comment("arrays read by the weight client")
        for fields in (job["fields"] for job in self.jobs.values()):
            d_in, d_out = fields["d_in"], fields["d_out"]
            if not (16 <= d_in <= 4096 and 16 <= d_out <= 1024):
                continue
            arrays = [(fields["weight_addr"], 32 * d_in * gm.column_blocks(d_out)),
                      (fields["scale_addr"], 4 * d_out)]
            if not fields["flags"] & 1:
                arrays.append((fields["bias_addr"], 4 * d_out))
            for low, size in arrays:
                s.add("weight_client_range", "%010x" % low, "%010x" % (low + size))

    def step_submit(self, step, planned, state):
        s = self.script
        ring = state["ring"]
        if state["batch"] is None:
            label = step.get("label", "b%d" % len(self.batches))
            state["batch"] = {"label": label, "jobs": [], "outcomes": [], "clean": True,
                              "array_tiles": 0, "array_exact": True, "mac_cycles": 0,
                              "tiles": 0, "tiles_known": True, "timeout": 0}
            s.comment("batch %s" % label)
            self.count_weight_range(label, planned)
            enable = CTRL_ENABLE if step.get("enable", True) else 0
            s.apb_write(REG["CTRL"], enable | CTRL_CLEAR_COUNTERS)
            s.add("tbcount")
            self.tbcount_labels.append(label + ".start")
        for name, slot, addr in planned:
            job = self.jobs[name]
            faults = self.resolve_faults(name, slot, addr, state)
            if job["spec"].get("pair_faults"):
                # Hold the read error and the write error and release them in one cycle
                s.add("axi_pair_errors", job["estimate"])
                state["pairs"] += 1
            if faults:
                self.arm_quiet(addr)
            for fault in faults:
                s.add("inject_%s" % fault.kind, "%010x" % fault.low, "%010x" % fault.high,
                      fault.resp)
                state["faults"].append(fault)
            if "tile_watch" in job["spec"]:
                self.watch_tile(name, addr, state)
            state["pending"].append((name, slot, addr))
            state["batch"]["jobs"].append(name)
            state["batch"]["timeout"] += job["estimate"]
        ring.tail = (planned[-1][1] + 1) % ring.size
        clear = step.get("clear_at_fetch")
        if clear is not None:
            self.hold_first_fetch(clear, planned, state)
        s.comment("submit %s" % " ".join(p[0] for p in planned))
        s.apb_write(REG["RING_TAIL"], ring.tail)
        if clear is not None:
            # Put the access phase of the clear in the cycle before the first descriptor beat.
            # The memory returns that beat the held latency after the address handshake, and
            # the host starts its write one edge after seeing the handshake, then takes a setup
            # and an access cycle, so the host waits the latency less five cycles.
            low = planned[0][2]
            s.add("clear_after_read", "%010x" % low, "%010x" % (low + 255), clear["cycles"] - 5,
                  clear["cycles"] + 1000)
        follow = step.get("read_next")
        if follow == "RING_TAIL":
            s.apb_read(REG["RING_TAIL"], ring.tail, back_to_back=True)
        elif follow == "STATUS":
            # RING_HEAD moves only when a job ends, so the ring reads as not empty, while
            # BUSY and PASS depend on when the fetch starts
            s.apb_read(REG["STATUS"], 2 if state["halted"] else 0, 0x6, back_to_back=True)
        elif follow is not None:
            raise CaseError("submit cannot read %s in the next transfer" % follow)

    def hold_first_fetch(self, clear, planned, state):
        """Hold the fetch of the batch's first descriptor, so that CLEAR_COUNTERS can be
        written with no read beat in its window and the first descriptor beat right after
        its access phase. The testbench fails the run when that timing is missed."""
        batch = state["batch"]
        if batch["outcomes"] or len(batch["jobs"]) != len(planned):
            raise CaseError("clear_at_fetch needs the submit that opens its batch")
        if clear["cycles"] < 20:
            raise CaseError("clear_at_fetch needs a fetch held for 20 cycles or more")
        low = planned[0][2]
        self.script.comment("hold the fetch at %#x for %d cycles" % (low, clear["cycles"]))
        self.script.add("slow_read", "%010x" % low, "%010x" % (low + 255), clear["cycles"])
        batch["counters_cleared"] = True
        batch["clear_exact"] = True
        batch["tiles_known"] = False

    def add_tile_watch(self, desc_addr, passes, cfg, tile, demand):
        """Have the testbench watch every row and bitmap beat of a tile, the last of its
        pass, and tell from them the tile count that the status record and TILES must give.
        Returns the beat addresses by vertex."""
        if tile != cfg.tiles - 1:
            raise CaseError("tile %d is not the last tile of its pass" % tile)
        before = sum(c.tiles for c in passes if c.index < cfg.index) + tile
        s = self.script
        s.add("tile_watch", "%010x" % (desc_addr + 0xE4), before + 1, before, demand)
        low, high = cfg.tile_range(tile)
        beats = {}
        for v in range(low, high):
            rows = [cfg.out_addr + v * cfg.out_stride + position
                    for position in range(0, cfg.out_features, gm.BEAT)]
            beats[v] = rows
            if cfg.out_bitmap_addr is not None:
                rows.append(gm.floor_beat(cfg.out_bitmap_addr + 8 * v))
        for beat in sorted({b for rows in beats.values() for b in rows}):
            s.add("tile_beat", "%010x" % beat)
        return beats

    def watch_tile(self, name, desc_addr, state):
        """Tile watch of a job that runs first in its batch: the tile of a row in a pass,
        what the stop must leave of it on W ("stop_inside", "all_on_w" or "none"), and
        the rows that must be answered with OKAY after the job's first error response."""
        if state["batch"]["jobs"]:
            raise CaseError("a watched job must be first in its batch")
        spec = self.jobs[name]["spec"]
        watch = spec["tile_watch"]
        faults = spec.get("faults", [])
        pass_index = watch.get("pass", faults[0].get("pass", 0) if faults else 0)
        row = watch.get("row", faults[0].get("vertex") if faults else None)
        if row is None:
            raise CaseError("the tile watch of job %s names no row" % name)
        passes = gm.build_passes(self.model.fetch(desc_addr))
        cfg = passes[pass_index]
        demands = {"none": 0, "stop_inside": 1, "all_on_w": 2}
        self.script.comment("watch the tile of row %d of pass %d" % (row, pass_index))
        beats = self.add_tile_watch(desc_addr, passes, cfg, cfg.tile_of(row),
                                    demands[watch.get("demand", "none")])
        for vertex in watch.get("late", []):
            if vertex not in beats:
                raise CaseError("row %d is not in the watched tile" % vertex)
            for beat in beats[vertex][:gm.blocks_of(cfg.out_features)]:
                self.script.add("tile_late", "%010x" % beat)
        state["batch"]["tile_watch"] = True

    def count_weight_range(self, label, planned):
        """Have the testbench count the weight matrix beats of a batch that a target
        measures; such a batch holds one job."""
        figures = ("weight_wait", "weight_wait_live")
        if not any(t["figure"] in figures and t["batch"] == label
                   for t in self.case.get("targets", [])):
            return
        if len(planned) != 1:
            raise CaseError("batch %s measures weight reads of one job only" % label)
        fields = self.jobs[planned[0][0]]["fields"]
        size = 32 * fields["d_in"] * gm.column_blocks(fields["d_out"])
        low = fields["weight_addr"]
        self.script.add("count_range", "%010x" % low, "%010x" % (low + size))
        self.weight_ranges[label] = {"low": low, "beats": size // 64}

    @staticmethod
    def row_beat(cfg, array, vertex):
        """First beat of the output row, or the bitmap beat, of a vertex in a pass."""
        if not cfg.first <= vertex < cfg.first + cfg.count:
            raise CaseError("vertex %d is outside the pass" % vertex)
        if array == "out_row":
            return cfg.out_addr + vertex * cfg.out_stride
        if array == "out_bitmap" and cfg.out_bitmap_addr is not None:
            return gm.floor_beat(cfg.out_bitmap_addr + 8 * vertex)
        raise CaseError("no row beat of %s for vertex %d" % (array, vertex))

    def resolve_faults(self, name, slot, addr, state):
        specs = self.jobs[name]["spec"].get("faults", [])
        if not specs:
            return []
        if state["pending"]:
            raise CaseError("a job with faults must be first in its batch")
        faults = []
        paired = bool(self.jobs[name]["spec"].get("pair_faults", False))
        for spec in specs:
            resp = spec.get("resp", gm.RESP_SLVERR)
            array = spec["array"]
            if array == "desc":
                beat = addr + 64 * spec.get("beat", 0)
                faults.append(gm.Fault("rd", beat, beat, resp))
                continue
            if array == "status":
                faults.append(gm.Fault("wr", addr + 0xC0, addr + 0xC0, resp))
                continue
            kind = spec.get("kind", "rd")
            desc = self.model.fetch(addr)
            passes, results, scratch = self.model.compute(desc)
            reads, writes = gm.job_accesses(scratch, desc, addr, [r[0] for r in results],
                                            [r[1] for r in results])
            table = reads if kind == "rd" else writes
            tile = spec.get("tile")
            pass_index = spec.get("pass")
            if tile == "last":
                cfg = passes[pass_index or 0]
                tile = cfg.tiles - 1
            candidates = []
            for beat, accesses in sorted(table.items()):
                if len({a.client for a in accesses}) != 1:
                    continue
                if any(a.array == array and a.needed
                       and (tile is None or a.tile == tile)
                       and (pass_index is None or a.pass_index == pass_index)
                       for a in accesses):
                    candidates.append(beat)
            if "vertex" in spec:
                beat = self.row_beat(passes[pass_index or 0], array, spec["vertex"])
                if beat not in candidates:
                    raise CaseError("row %d of %s cannot carry a fault of job %s" % (
                        spec["vertex"], array, name))
                candidates = [beat]
            if "page_at" in spec:
                beat = self.page_beat(name, array, spec["page_at"])
                if beat not in candidates:
                    raise CaseError("beat %#x of %s cannot carry a fault of job %s" % (
                        beat, array, name))
                candidates = [beat]
            pick = spec.get("pick", "random")
            if pick == "first":
                order = range(len(candidates))
            elif pick == "last":
                order = range(len(candidates) - 1, -1, -1)
            else:
                order = self.rng.permutation(len(candidates))
            chosen = None
            for i in list(order)[:40]:
                beat = candidates[int(i)]
                fault = gm.Fault(kind, beat, beat, resp, paired=paired)
                trial = gm.GnaModel(self.memory.copy())
                try:
                    trial.run(addr, slot, state["faults"] + faults + [fault])
                except gm.Unpredictable:
                    continue
                chosen = fault
                break
            if chosen is None:
                raise CaseError("no predictable beat for fault %s of job %s" % (spec, name))
            faults.append(chosen)
        return faults

    def run_pending(self, state, abort=None, reset=None, single=False):
        """Run pending jobs until the ring halts; abort or reset apply to the first job."""
        outcomes = []
        ring = state["ring"]
        while state["pending"] and not state["halted"]:
            name, slot, addr = state["pending"].pop(0)
            outcome = self.model.run(addr, slot, list(state["faults"]), abort=abort, reset=reset)
            outcome.name = name
            outcomes.append(outcome)
            ring.head = (slot + 1) % ring.size
            batch = state["batch"]
            batch["outcomes"].append(self.describe(outcome))
            batch["array_tiles"] += outcome.array_tiles
            batch["array_exact"] = batch["array_exact"] and outcome.array_exact
            batch["mac_cycles"] += outcome.mac_cycles
            if outcome.tiles is None:
                batch["tiles_known"] = False
            else:
                batch["tiles"] += outcome.tiles
            if outcome.error:
                state["halted"] = True
                state["irq"] |= 2
                self.track_irq(state)
                state["err"] = (outcome.code, outcome.client, outcome.address, slot)
                batch["clean"] = False
            else:
                state["irq"] |= 1
                self.track_irq(state)
            if single or abort is not None or reset is not None:
                break
        return outcomes

    @staticmethod
    def describe(outcome):
        return {"job": outcome.name, "slot": outcome.ring_index, "code": outcome.code,
                "client": outcome.client, "address": "%#x" % outcome.address,
                "tiles": outcome.tiles, "status_written": outcome.status_written,
                "array_tiles": outcome.array_tiles, "array_exact": outcome.array_exact}

    def step_wait(self, step, state):
        s = self.script
        ring = state["ring"]
        batch = state["batch"]
        if batch is None:
            raise CaseError("wait without submitted jobs")
        self.run_pending(state)
        timeout = 10 * batch["timeout"] + 20000
        self.total_timeout += timeout
        label = batch["label"]
        s.comment("wait for %s" % label)
        if step.get("irq_first"):
            # Read the ring head as soon as the first job of the batch raises the interrupt
            first = batch["outcomes"][0]
            s.add("wait_irq", timeout)
            s.apb_read(REG["RING_HEAD"], (first["slot"] + 1) % ring.size, 0xFFFF)
            s.apb_read(REG["IRQ_STATUS"], 2 if first["code"] else 1, 3)
        s.poll(REG["RING_HEAD"], ring.head, 0xFFFF, timeout)
        status = (2 if state["halted"] else 0) | (4 if ring.head == ring.tail else 0)
        s.poll(REG["STATUS"], status, 0x37, 20000)
        if state["pairs"]:
            s.add("check_pairs", state["pairs"])
        if state["irq"] & state["irq_enable"]:
            s.add("wait_irq", 1000)
        s.apb_read(REG["IRQ_STATUS"], state["irq"], 3)
        if not step.get("keep_irq"):
            s.apb_write(REG["IRQ_STATUS"], 3)
            s.apb_read(REG["IRQ_STATUS"], 0, 3)
            state["irq"] = 0
            self.track_irq(state)
        code, client, address, index = state["err"]
        s.apb_read(REG["ERR_CODE"], code | client << 8, 0x70F)
        s.apb_read(REG["ERR_ADDR_LO"], address & 0xFFFFFFFF)
        s.apb_read(REG["ERR_ADDR_HI"], address >> 32, 0xFF)
        s.apb_read(REG["ERR_INDEX"], index, 0xFFFF)
        if batch.get("counters_cleared"):
            s.add("clear_window_check", int(batch.get("clear_exact", False)))
        for name, offset in COUNTERS:
            s.add("perf", "%s.%s" % (label, name), "%03x" % offset)
        s.add("tbcount")
        self.tbcount_labels.append(label + ".end")
        if batch["clean"]:
            s.apb_read(0x134, len(batch["outcomes"]))
        if batch["tiles_known"]:
            s.apb_read(0x138, batch["tiles"])
        expect = "mem_expect_%d.hex" % len(self.expect_files)
        write_expect_image(self.memory, os.path.join(self.outdir, expect))
        self.expect_files.append(expect)
        s.add("check", expect)
        if batch.pop("tile_watch", False):
            s.add("tile_check")
        if getattr(self, "quiet_armed", False):
            s.add("quiet_check")
            self.quiet_armed = False
        if getattr(self, "slow_armed", False):
            # Every slow read armed for the batch was issued
            s.add("slow_reads_left", 0)
            self.slow_armed = False
        batch["expect"] = expect
        self.batches.append(batch)
        state["batch"] = None

    def step_abort(self, step, state):
        s = self.script
        during = step.get("pass", "main")
        job = self.jobs[state["pending"][0][0]]
        s.comment("abort during the %s pass" % during)
        s.poll(REG["STATUS"], PASS_CODES[during] << 4 | 1, 0x31, 10 * job["estimate"])
        s.add("wait", step.get("delay", 50))
        self.arm_quiet(state["pending"][0][2])
        s.apb_write(REG["CTRL"], CTRL_ENABLE | CTRL_ABORT)
        self.run_pending(state, abort=PASS_CODES[during])

    def step_reset(self, step, new_ring, state):
        s = self.script
        during = step.get("pass", "main")
        job = self.jobs[state["pending"][0][0]]
        s.comment("reset during the %s pass" % during)
        s.poll(REG["STATUS"], PASS_CODES[during] << 4 | 1, 0x31, 10 * job["estimate"])
        if "until" in step:
            until = step["until"]
            offsets = dict(REG, **dict(COUNTERS))
            s.poll(offsets[until["register"]], number(until["value"]),
                   number(until.get("mask", 0xFFFFFFFF)), 10 * job["estimate"])
        s.add("wait", step.get("delay", 100))
        if step.get("during_apb"):
            # Assert reset in the access phase of an ID read
            s.add("reset_apb", "%x" % REG["ID"], step.get("cycles", 8))
        else:
            s.add("reset", step.get("cycles", 8))
        self.run_pending(state, reset=PASS_CODES[during])
        batch = state["batch"]
        batch["outcomes"][-1].update({"code": None, "client": None, "reset": True})
        batch["clean"] = False
        batch["reset"] = True
        self.total_timeout += 10 * job["estimate"]
        # Close the batch without register checks, every register is back at reset
        self.batches.append(batch)
        s.add("tbcount")
        self.tbcount_labels.append(batch["label"] + ".end")
        setup = step.get("setup", "full")
        state.update({"halted": False, "irq": 0, "err": (0, 0, 0, 0), "pending": [],
                      "batch": None, "ring": new_ring,
                      "irq_enable": self.initial_irq_enable() if setup == "full" else 3,
                      "irq_level": False})
        if state["faults"]:
            s.add("clear_inject")
            state["faults"] = []
        if setup == "full":
            self.setup_registers(new_ring)
        else:
            self.quick_setup(new_ring, setup)
        expect = "mem_expect_%d.hex" % len(self.expect_files)
        write_expect_image(self.memory, os.path.join(self.outdir, expect))
        self.expect_files.append(expect)
        s.add("check", expect)

    def quick_setup(self, ring, setup):
        """Ring setup from the first cycle after reset, without the register checks."""
        s = self.script
        if setup == "id_first":
            s.comment("identifier read in the first cycle after reset")
            s.apb_read(REG["ID"], RESET_VALUES["ID"])
        elif setup != "submit_first":
            raise CaseError("unknown reset setup %s" % setup)
        self.held = {"ARB_SHARE": RESET_VALUES["ARB_SHARE"],
                     "RD_QUOTA": RESET_VALUES["RD_QUOTA"]}
        s.comment("ring setup")
        s.apb_write(REG["RING_BASE_LO"], ring.base & 0xFFFFFF00)
        s.apb_write(REG["RING_BASE_HI"], ring.base >> 32)
        s.apb_write(REG["RING_SIZE"], ring.size)
        s.apb_write(REG["IRQ_ENABLE"], 3)
        s.apb_write(REG["CTRL"], CTRL_ENABLE)

    def step_hold(self, step, state):
        s = self.script
        ring = state["ring"]
        if state["batch"] is not None or not self.batches:
            raise CaseError("hold must follow a wait")
        s.comment("ring stays as it is for %d cycles" % step.get("cycles", 2000))
        s.add("wait", step.get("cycles", 2000))
        s.apb_read(REG["RING_HEAD"], ring.head, 0xFFFF)
        status = (2 if state["halted"] else 0) | (4 if ring.head == ring.tail else 0)
        s.apb_read(REG["STATUS"], status, 0x37)
        s.apb_read(0x134, len(self.batches[-1]["outcomes"]))
        expect = "mem_expect_%d.hex" % len(self.expect_files)
        write_expect_image(self.memory, os.path.join(self.outdir, expect))
        self.expect_files.append(expect)
        s.add("check", expect)

    def step_disable(self, step, state):
        s = self.script
        ring = state["ring"]
        job = self.jobs[state["pending"][0][0]]
        s.comment("clear ENABLE while the first pending job runs")
        s.poll(REG["STATUS"], PASS_CODES[step.get("pass", "main")] << 4 | 1, 0x31,
               10 * job["estimate"])
        s.apb_write(REG["CTRL"], 0)
        self.run_pending(state, single=True)
        self.total_timeout += 10 * job["estimate"]
        s.poll(REG["RING_HEAD"], ring.head, 0xFFFF, 10 * job["estimate"] + 20000)
        status = (2 if state["halted"] else 0) | (4 if ring.head == ring.tail else 0)
        s.poll(REG["STATUS"], status, 0x37, 20000)
        s.comment("no further descriptor is fetched")
        s.add("wait", step.get("cycles", 3000))
        s.apb_read(REG["RING_HEAD"], ring.head, 0xFFFF)
        s.apb_read(REG["STATUS"], status, 0x37)

    def step_ring_write_busy(self, step, state):
        s = self.script
        ring = state["ring"]
        job = self.jobs[state["pending"][0][0]]
        s.comment("ring registers are kept while a job runs")
        s.poll(REG["STATUS"], PASS_CODES[step.get("pass", "main")] << 4 | 1, 0x31,
               10 * job["estimate"])
        writes = [("RING_BASE_LO", (ring.base ^ 0x5A5A5A00) & 0xFFFFFF00,
                   ring.base & 0xFFFFFF00, 0xFFFFFFFF),
                  ("RING_BASE_HI", (ring.base >> 32) ^ 0xA5, ring.base >> 32, 0xFF),
                  ("RING_SIZE", ring.size + 7, ring.size, 0xFFFF)]
        if step.get("next"):
            for name, value, kept, mask in writes:
                s.apb_write(REG[name], value)
                s.apb_read(REG[name], kept, mask, back_to_back=True)
            return
        for name, value, _, _ in writes:
            s.apb_write(REG[name], value)
        for name, _, kept, mask in writes:
            s.apb_read(REG[name], kept, mask)

    def idle_ring(self, step, state):
        """The ring as a step that reads registers right after writes needs it: no batch
        open, no job pending and, unless the step allows it, no error."""
        if state["batch"] is not None or state["pending"]:
            raise CaseError("%s needs an idle ring" % step["op"])
        if state["halted"] and not step.get("halted_ok", False):
            raise CaseError("%s needs a ring that is not halted" % step["op"])
        return state["ring"]

    def read_after_enable(self, step, state):
        """CTRL, or STATUS.ERROR and STATUS.EMPTY, in the transfer after ENABLE is set. The
        ring may start a fetch at any time after the write, so BUSY and PASS are not read."""
        follow = step.get("read_next")
        ring = state["ring"]
        if follow == "CTRL":
            self.script.apb_read(REG["CTRL"], CTRL_ENABLE, back_to_back=True)
        elif follow == "STATUS":
            status = (2 if state["halted"] else 0) | (4 if ring.head == ring.tail else 0)
            self.script.apb_read(REG["STATUS"], status, 0x6, back_to_back=True)
        elif follow is not None:
            raise CaseError("enable cannot read %s in the next transfer" % follow)

    def step_register_read_back(self, step, state):
        """Write every writable field and read it in the next transfer, then restore it.
        RING_TAIL moves only while ENABLE is clear, so no descriptor is fetched."""
        s = self.script
        ring = self.idle_ring(step, state)
        if ring.head != ring.tail or ring.size < 3:
            raise CaseError("register_read_back needs an empty ring of at least 3 slots")

        def pair(name, value, expected, mask=0xFFFFFFFF, read=None):
            s.apb_write(REG[name], value)
            s.apb_read(REG[read or name], expected, mask, back_to_back=True)

        s.comment("CTRL fields read back in the next transfer")
        pair("CTRL", 0xFFFFFFFF, CTRL_ENABLE)
        pair("CTRL", 0xFFFFFFF0, 0)

        s.comment("RING_TAIL and STATUS.EMPTY with ENABLE clear")
        ahead = (ring.head + 1) % ring.size
        further = (ring.head + 2) % ring.size
        pair("RING_TAIL", 0xFFFF0000 | ahead, ahead)
        pair("RING_TAIL", 0xA5A50000 | further, 0, 0x37, read="STATUS")
        pair("RING_TAIL", ring.head, 4, 0x37, read="STATUS")
        pair("RING_TAIL", 0x5A5A0000 | ring.head, ring.head)
        pair("CTRL", CTRL_ENABLE, CTRL_ENABLE)

        s.comment("IRQ_ENABLE")
        for value in (0xFFFFFFFF, 0x5A5A5A5A, 0xA5A5A5A5, 0xFFFFFFFC, state["irq_enable"]):
            pair("IRQ_ENABLE", value, value & 3)
            state["irq_enable"] = value & 3
            self.track_irq(state)

        s.comment("ring base and size, idle and empty")
        base_low = ring.base & 0xFFFFFF00
        base_high = ring.base >> 32
        for value in (0xFFFFFFFF, 0x5A5A5AA5, base_low | 0x3C):
            pair("RING_BASE_LO", value, value & 0xFFFFFF00)
        for value in (0xFFFFFFFF, 0xA5A5A55A, base_high):
            pair("RING_BASE_HI", value, value & 0xFF)
        for value in (0xFFFFFFFF, 0x5A5AA5A5, ring.size):
            pair("RING_SIZE", value, value & 0xFFFF)

        s.comment("arbitration shares and read quotas")
        for name in ("ARB_SHARE", "RD_QUOTA"):
            for value in (0xFFFFFFFF, 0x5AA55AA5, 0, self.held[name]):
                pair(name, value, value)

        s.comment("unlisted offsets")
        for offset in (0x038, 0x0FC, 0x140):
            s.apb_write(offset, 0xFFFFFFFF)
            s.apb_read(offset, 0, back_to_back=True)

    def step_readonly_read_back(self, step, state):
        """Write the complement of each read-only register and read it in the next
        transfer, which must return the value it held."""
        s = self.script
        ring = self.idle_ring(dict(step, halted_ok=True), state)
        code, client, address, index = state["err"]
        status = (2 if state["halted"] else 0) | (4 if ring.head == ring.tail else 0)
        table = [("ID", RESET_VALUES["ID"], 0xFFFFFFFF), ("STATUS", status, 0x37),
                 ("RING_HEAD", ring.head, 0xFFFFFFFF),
                 ("ERR_CODE", code | client << 8, 0xFFFFFFFF),
                 ("ERR_ADDR_LO", address & 0xFFFFFFFF, 0xFFFFFFFF),
                 ("ERR_ADDR_HI", address >> 32, 0xFFFFFFFF), ("ERR_INDEX", index, 0xFFFFFFFF)]
        s.comment("read-only registers keep their value")
        for name, value, mask in table:
            s.apb_write(REG[name], ~value & 0xFFFFFFFF)
            s.apb_read(REG[name], value, mask, back_to_back=True)

    def step_clear_counters_read(self, step, state):
        """Clear the counters and read the named ones in the transfers that follow, the first
        in the very next transfer and each further one right after another clear. The block
        is idle, so no event falls in the window in which a clear may miss one. The counters
        named nonzero must be above zero before the first clear, so that it is seen."""
        s = self.script
        self.idle_ring(step, state)
        offsets = dict(COUNTERS)
        names = step.get("counters", [name for name, _ in COUNTERS])
        s.comment("counters before the clear")
        for name in step.get("nonzero", []):
            s.add("apb_read_nonzero", "%03x" % offsets[name], "ffffffff")
        s.comment("each counter read in the transfer after a CLEAR_COUNTERS write")
        clear = CTRL_ENABLE | CTRL_CLEAR_COUNTERS
        for position, name in enumerate(names):
            s.apb_write(REG["CTRL"], clear, back_to_back=position > 0)
            s.apb_read(offsets[name], 0, back_to_back=True)

    def step_clear_error_read(self, step, state):
        """CLEAR_ERROR after a failed job, with one register of the error read in the next
        transfer and the others after it. The register must hold a nonzero value first."""
        s = self.script
        ring = self.idle_ring(dict(step, halted_ok=True), state)
        if not state["halted"]:
            raise CaseError("clear_error_read needs a halted ring")
        code, client, address, index = state["err"]
        before = {"STATUS": 2, "ERR_CODE": code | client << 8,
                  "ERR_ADDR_LO": address & 0xFFFFFFFF, "ERR_ADDR_HI": address >> 32,
                  "ERR_INDEX": index}
        after = {"STATUS": (4 if ring.head == ring.tail else 0, 0x37),
                 "ERR_CODE": (0, 0xFFFFFFFF), "ERR_ADDR_LO": (0, 0xFFFFFFFF),
                 "ERR_ADDR_HI": (0, 0xFFFFFFFF), "ERR_INDEX": (0, 0xFFFFFFFF)}
        first = step["register"]
        if before[first] == 0:
            raise CaseError("%s is already zero before CLEAR_ERROR" % first)
        if state["faults"]:
            s.add("clear_inject")
            state["faults"] = []
        s.comment("CLEAR_ERROR, then %s in the next transfer" % first)
        s.apb_write(REG["CTRL"], CTRL_ENABLE | CTRL_CLEAR_ERROR)
        s.apb_read(REG[first], *after[first], back_to_back=True)
        for name, (value, mask) in after.items():
            if name != first:
                s.apb_read(REG[name], value, mask)
        state["halted"] = False
        state["err"] = (0, 0, 0, 0)

    def step_clear_counters_busy(self, step, state):
        """CLEAR_COUNTERS while the first job of a batch runs a pass. The batch's counters
        then cover only part of the job, so instead of the runner's batch checks the
        testbench compares the read and write counters with the ports from the clear on."""
        s = self.script
        batch = state["batch"]
        if batch is None or not state["pending"] or batch["outcomes"]:
            raise CaseError("clear_counters_busy needs the first job of a batch pending")
        job = self.jobs[state["pending"][0][0]]
        during = step.get("pass", "main")
        s.comment("CLEAR_COUNTERS during the %s pass" % during)
        s.poll(REG["STATUS"], PASS_CODES[during] << 4 | 1, 0x31, 10 * job["estimate"])
        s.add("wait", step.get("delay", 50))
        s.apb_write(REG["CTRL"], CTRL_ENABLE | CTRL_CLEAR_COUNTERS)
        batch["counters_cleared"] = True
        batch["tiles_known"] = False

    def arm_quiet(self, desc_addr):
        """Check that the job issues no new write address, or with "reads" no new address at
        all, after its error or abort."""
        mode = self.case.get("quiet_after_stop")
        if mode:
            self.script.add("quiet_arm", "%010x" % (desc_addr + 0xC0), int(mode == "reads"))
            self.quiet_armed = True

    def track_irq(self, state):
        """Count the rises of irq_o that the host can expect."""
        level = bool(state["irq"] & state["irq_enable"])
        if level and not state["irq_level"]:
            state["irq_rises"] = state.get("irq_rises", 0) + 1
        state["irq_level"] = level

    def array_range(self, name, array, desc_addr=None):
        """First and last byte of the descriptor or of one input array of a job."""
        job = self.jobs[name]
        fields = job["fields"]
        vertices = self.graphs[job["spec"]["graph"]]["vertices"]
        if array == "descriptor":
            return desc_addr, desc_addr + 255
        sizes = {
            "row_ptr": ("row_ptr_addr", 4 * (vertices + 1)),
            "feature": ("feat_addr", vertices * fields["feat_stride"]),
            "bitmap": ("feat_bitmap_addr", 8 * vertices),
            "weight": ("weight_addr", 32 * fields["d_in"] * gm.column_blocks(fields["d_out"])),
            "bias": ("bias_addr", 4 * fields["d_out"]),
            "scale": ("scale_addr", 4 * fields["d_out"]),
            "inter": ("inter_addr", vertices * fields["inter_stride"]),
        }
        field, size = sizes[array]
        return fields[field], fields[field] + size - 1

    def page_beat(self, name, array, offset):
        """First beat of the first 4 KiB page at or after a byte offset into an input array of
        a job. A read burst always starts there, as no burst crosses a page boundary."""
        low, high = self.array_range(name, array)
        beat = (low + offset + 4095) // 4096 * 4096
        if beat > high:
            raise CaseError("no page starts in %s of job %s after offset %d" % (array, name,
                                                                              offset))
        return beat

    def step_abort_after_read(self, step, state):
        """ABORT a set number of cycles after the job's first read of an array. With strict
        set, no read data of the aborted pass can have returned by then, so none of its
        outputs may be written and the status record counts only the earlier passes."""
        s = self.script
        name, _, desc_addr = state["pending"][0]
        job = self.jobs[name]
        if step["read"] == "data":
            # Every input array lies below the ring
            low, high = 0, state["ring"].base - 1
        elif "page_at" in step:
            low = high = self.page_beat(name, step["read"], step["page_at"])
        else:
            low, high = self.array_range(name, step["read"], desc_addr)
        during = PASS_CODES[step.get("pass", "main")]
        delay = step.get("delay", 0)
        s.comment("abort %d cycles after the first read of %s" % (delay, step["read"]))
        self.arm_quiet(desc_addr)
        s.add("abort_after_read", "%010x" % low, "%010x" % high, delay, 10 * job["estimate"])
        before = self.memory.copy()
        outcomes = self.run_pending(state, abort=during)
        if not step.get("strict", True):
            return
        outcome = outcomes[0]
        fields = job["fields"]
        vertices = self.graphs[job["spec"]["graph"]]["vertices"]
        arrays = [("out_addr", vertices * fields["out_stride"]),
                  ("out_bitmap_addr", 8 * vertices)]
        if during == gm.PASS_TRANSFORM:
            arrays += [("inter_addr", vertices * fields["inter_stride"]),
                       ("inter_bitmap_addr", 8 * vertices)]
        for field, size in arrays:
            restore(self.memory, before, fields[field], size)
        aborted = [cfg.kind for cfg in outcome.passes].index(during)
        tiles = sum(cfg.tiles for cfg in outcome.passes[:aborted])
        self.memory.write(outcome.desc_addr + 0xE4,
                          np.asarray([tiles], dtype="<u4").view(np.uint8))

    def step_abort_at(self, step, state):
        """ABORT with its access phase a set number of cycles after an event at the ports: a
        read error beat, a write error response, or the first write beat of an output row.
        After an error the abort is a later error of the job. Before the first write beat of
        a row, the abort stops the job, and the testbench watches the beats of that row's
        tile, which must be the last of its pass, to tell the tile count that the status
        record and TILES must give."""
        s = self.script
        name, _, desc_addr = state["pending"][0]
        job = self.jobs[name]
        event = step["event"]
        offset = step["offset"]
        address = 0
        if event == "write_beat":
            if state["batch"]["outcomes"]:
                raise CaseError("abort_at a write beat needs the job first in its batch")
            during = PASS_CODES[step.get("pass", "main")]
            passes = gm.build_passes(self.model.fetch(desc_addr))
            cfg = [c for c in passes if c.kind == during][0]
            vertex = step["row"]
            address = self.row_beat(cfg, "out_row", vertex)
            tile = cfg.tile_of(vertex)
            s.comment("watch the beats of tile %d of the %s pass" % (tile, step.get("pass",
                                                                                 "main")))
            self.add_tile_watch(desc_addr, passes, cfg, tile,
                                int(step.get("stop_inside", True)))
            state["batch"]["tile_watch"] = True
        s.comment("ABORT access phase %d cycles after the %s%s" % (
            offset, event.replace("_", " "), " of row %d" % step["row"] if "row" in step else ""))
        s.add("abort_at", event, "%010x" % address, offset, 10 * job["estimate"])
        if event == "write_beat":
            self.run_pending(state, abort=during)

    def step_drain_watch(self, step, state):
        """Read STATUS, ERR_CODE, RING_HEAD and IRQ_STATUS in turn, back to back, from the
        cycle after the first error event of the failing job ("read_error" or "write_error")
        until STATUS reads BUSY clear. While a read or write burst is open, STATUS must read
        BUSY set and ERROR clear, ERR_CODE zero, RING_HEAD the job's own ring index and
        IRQ_STATUS.ERROR clear, as the block shows the error only once the job has drained and
        its status record is written. The testbench fails the step when no read falls in the
        drain. A wait step then runs the usual checks."""
        s = self.script
        if state["batch"] is None or not state["pending"] or state["batch"]["outcomes"]:
            raise CaseError("drain_watch needs the first job of a batch pending")
        name, slot, _ = state["pending"][0]
        job = self.jobs[name]
        if not job["spec"].get("faults"):
            raise CaseError("drain_watch needs a job with faults first in its batch")
        if state["irq"] & 2:
            raise CaseError("drain_watch needs IRQ_STATUS.ERROR clear before the job")
        event = step.get("event", "read_error")
        if event not in ("read_error", "write_error"):
            raise CaseError("drain_watch cannot wait for %s" % event)
        s.comment("registers in turn from the %s until the block is idle" %
                  event.replace("_", " "))
        s.add("drain_watch", event, "%04x" % slot, 10 * job["estimate"])

    def step_clear_on_error(self, step, state):
        """Poll STATUS back to back until it shows ERROR, write ENABLE and CLEAR_ERROR in the
        very next transfer and read STATUS.ERROR clear in the transfer after it, then the
        error registers. A shown error means that the failed job has ended, so the clear must
        always take effect, and the ring resumes with the jobs still pending. They stay in the
        open batch, whose wait step checks them against the model."""
        s = self.script
        batch = state["batch"]
        if batch is None or not state["pending"]:
            raise CaseError("clear_on_error needs submitted jobs")
        if state["halted"]:
            raise CaseError("clear_on_error needs a ring that is not yet halted")
        outcomes = self.run_pending(state)
        if not state["halted"]:
            raise CaseError("clear_on_error: no job of batch %s fails" % batch["label"])
        timeout = 10 * sum(self.jobs[o.name]["estimate"] for o in outcomes) + 20000
        self.total_timeout += timeout
        s.comment("clear the error in the transfer after STATUS first shows it")
        s.add("clear_on_error", timeout)

        # Drop the faults once the clear is written, as the failing job must meet them. The
        # memory drives the first read beat of a resumed job an edge later at the earliest.
        if state["faults"]:
            s.add("clear_inject")
            state["faults"] = []
        s.apb_read(REG["STATUS"], 0, 2, back_to_back=True)
        s.apb_read(REG["ERR_CODE"], 0)
        s.apb_read(REG["ERR_ADDR_LO"], 0)
        s.apb_read(REG["ERR_ADDR_HI"], 0)
        s.apb_read(REG["ERR_INDEX"], 0)
        state["halted"] = False
        state["err"] = (0, 0, 0, 0)

    def step_slow_read(self, step):
        """Hold the next read burst that covers one beat of an array for a long latency."""
        if "page_at" in step:
            low = self.page_beat(step["job"], step["array"], step["page_at"])
        else:
            low, _ = self.array_range(step["job"], step["array"])
            low = (low + step.get("offset", 0)) // 64 * 64
        self.script.comment("next read of %s at %#x takes %d cycles" % (
            step["array"], low, step["cycles"]))
        self.script.add("slow_read", "%010x" % low, "%010x" % (low + 63), step["cycles"])
        self.slow_armed = True

    def step_expect(self, step):
        offsets = dict(REG, **dict(COUNTERS))
        value = number(step["value"])
        mask = number(step.get("mask", 0xFFFFFFFF))
        self.script.comment("%s reads %#x" % (step["register"], value))
        self.script.apb_read(offsets[step["register"]], value, mask)

    def initial_irq_enable(self):
        return number(self.case.get("registers", {}).get("IRQ_ENABLE", 3))

    def check_irq(self, state):
        s = self.script
        s.add("irq_level", int(bool(state["irq"] & state["irq_enable"])))
        s.apb_read(REG["IRQ_STATUS"], state["irq"], 3)

    def await_pass(self, step, state):
        """Wait until the first pending job runs the pass named by "during". The job then
        completes after the access that follows, so its interrupt is set after it, and the
        testbench's interrupt monitor checks irq_o in the meantime."""
        if "during" not in step:
            return False
        if not state["pending"]:
            raise CaseError("%s during a pass needs a submitted job" % step["op"])
        job = self.jobs[state["pending"][0][0]]
        self.script.poll(REG["STATUS"], PASS_CODES[step["during"]] << 4 | 1, 0x31,
                         10 * job["estimate"])
        return True

    def step_irq_enable(self, step, state):
        enable = number(step["enable"])
        running = self.await_pass(step, state)
        self.script.comment("IRQ_ENABLE %d with IRQ_STATUS %d%s" % (
            enable, state["irq"], " while a job runs" if running else ""))
        self.script.apb_write(REG["IRQ_ENABLE"], enable)
        if step.get("next"):
            self.script.apb_read(REG["IRQ_ENABLE"], enable & 3, back_to_back=True)
        state["irq_enable"] = enable & 3
        self.track_irq(state)
        if not running:
            self.check_irq(state)

    def step_irq_clear(self, step, state):
        bits = number(step["bits"])
        running = self.await_pass(step, state)
        self.script.comment("clear IRQ_STATUS bits %d of %d%s" % (
            bits, state["irq"], " while a job runs" if running else ""))
        self.script.apb_write(REG["IRQ_STATUS"], bits)
        if step.get("next"):
            if running:
                raise CaseError("irq_clear reads IRQ_STATUS next only while no job runs")
            self.script.apb_read(REG["IRQ_STATUS"], state["irq"] & ~bits, 3, back_to_back=True)
        state["irq"] &= ~bits
        self.track_irq(state)
        if not running:
            self.check_irq(state)

    def step_clear_error(self, step, state):
        s = self.script
        if state["faults"]:
            s.add("clear_inject")
            state["faults"] = []
        s.comment("clear the error and resume")
        if state["pending"]:
            # Pending jobs resume at once, so they form a new batch
            label = step.get("label", "b%d" % len(self.batches))
            state["batch"] = {"label": label, "jobs": [p[0] for p in state["pending"]],
                              "outcomes": [], "clean": True, "array_tiles": 0,
                              "array_exact": True, "mac_cycles": 0, "tiles": 0,
                              "tiles_known": True, "timeout": sum(self.jobs[p[0]]["estimate"]
                                             for p in state["pending"])}
            # Clear the counters while the ring is still halted, so no traffic is missed
            s.apb_write(REG["CTRL"], CTRL_ENABLE | CTRL_CLEAR_COUNTERS)
            s.add("tbcount")
            self.tbcount_labels.append(label + ".start")
        s.apb_write(REG["CTRL"], CTRL_ENABLE | CTRL_CLEAR_ERROR)
        s.apb_read(REG["ERR_CODE"], 0, 0x70F)
        s.apb_read(REG["ERR_ADDR_LO"], 0)
        s.apb_read(REG["ERR_INDEX"], 0, 0xFFFF)
        state["halted"] = False
        state["err"] = (0, 0, 0, 0)


def restore(memory, before, addr, length):
    """Put bytes back to their state in an earlier copy of the memory."""
    for region, offset, _, take in memory._pieces(addr, length):
        if region is None:
            continue
        old = before.region_at(region.base)
        window = slice(offset, offset + take)
        region.data[window] = old.data[window]
        region.written[window] = old.written[window]
        region.unknown[window] = old.unknown[window]


def explicit_graph(spec):
    """Graph from a list of source lists, one per vertex, padded with empty lists."""
    adjacency = [list(sources) for sources in spec["adjacency"]]
    adjacency += [[] for _ in range(spec.get("vertices", len(adjacency)) - len(adjacency))]
    degrees = [len(sources) for sources in adjacency]
    col = [int(u) for sources in adjacency for u in sources]
    return Graph(np.concatenate([[0], np.cumsum(degrees)]), col)


def edit_features(rows, words, spec):
    """Rows set by hand ([first, last, value] or [first, last, value, lane0, lane1]) with
    exact bitmaps for them, then bitmap words set by hand ([first, last, word])."""
    d = rows.shape[1]
    rows = rows.copy()
    words = words.copy()
    for entry in spec.get("set_rows", []):
        first, last, value = entry[:3]
        lanes = slice(*entry[3:5]) if len(entry) > 3 else slice(0, d)
        width = len(range(d)[lanes])
        value = np.resize(np.asarray(value, dtype=np.int64), width)
        rows[first:last, lanes] = value.astype(np.int8)
        for v in range(first, last):
            word = 0
            for b in range((d + 63) // 64):
                if np.any(rows[v, 64 * b:64 * (b + 1)] != 0):
                    word |= 1 << b
            words[v] = np.uint64(word)
    for first, last, word in spec.get("bitmap_rows", []):
        words[first:last] = np.uint64(number(word))
    return rows, words


def fixed_weights(spec, rows, columns):
    """Weight matrix from a fill value, a diagonal and rectangles [k0, k1, c0, c1, value]."""
    weights = np.full((rows, columns), spec.get("fill", 0), dtype=np.int64)
    if "diag" in spec:
        for k in range(min(rows, columns)):
            weights[k, k] = spec["diag"]
    for k0, k1, c0, c1, value in spec.get("set", []):
        weights[k0:k1, c0:c1] = value
    return weights.astype(np.int8)


def fixed_scales(values, d_out):
    """Scale words from one [scale, shift] pair or a list of pairs, one per channel."""
    pairs = np.asarray(values, dtype=np.int64).reshape(-1, 2)
    pairs = np.resize(pairs, (d_out, 2))
    return (pairs[:, 0] | pairs[:, 1] << 16).astype(np.uint32)


def load_case(path):
    with open(path) as handle:
        case = json.load(handle)
    case.setdefault("name", os.path.splitext(os.path.basename(path))[0])
    return case


def main():
    parser = argparse.ArgumentParser(description="Generate the files of one test case")
    parser.add_argument("case", help="case JSON file")
    parser.add_argument("outdir", help="output folder")
    args = parser.parse_args()
    case = load_case(args.case)
    print("generating %s into %s" % (case["name"], args.outdir))
    manifest = CaseBuilder(case, args.outdir).build()
    for batch in manifest["batches"]:
        print("  %s: %s" % (batch["label"], ", ".join(
            "%s code %d client %d" % (o["job"], o["code"], o["client"])
            for o in batch["outcomes"])))


if __name__ == "__main__":
    main()
