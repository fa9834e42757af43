#!/usr/bin/env python3
# System case builder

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
import gna_subgraph_model as sm  # noqa: E402
from build_case import AGG_OPS, COUNTERS, CaseError, choose_quant  # noqa: E402
from chung_lu import chung_lu  # noqa: E402
from features import make_features  # noqa: E402
from graphs import make_graph  # noqa: E402
from layout import (Allocator, Script, pack_descriptor, write_expect_image,  # noqa: E402
                    write_init_image)

SG_REG = {"CTRL": 0x004, "STATUS": 0x008, "IRQ_STATUS": 0x00C, "IRQ_ENABLE": 0x010,
          "RING_BASE_LO": 0x014, "RING_BASE_HI": 0x018, "RING_SIZE": 0x01C, "RING_HEAD": 0x020,
          "RING_TAIL": 0x024, "ERR_CODE": 0x028}
GNN_REG = SG_REG
CTRL_ENABLE = 1
CTRL_CLEAR_COUNTERS = 8

# Subgraph counters that the model makes exact, and the span counters for the log
SG_EXACT = list(sm.COUNTER_OFFSETS)
SG_REPORTED = [("CYCLES", 0x100), ("SPAN_CYCLES", 0x104), ("ID_USE", 0x108),
               ("SPAN_LOOKUPS", 0x10C), ("LIMIT_USE", 0x110)]

CASE_KEYS = {"suite", "name", "description", "tags", "seed", "axi", "graph", "features",
             "subgraph", "layers"}

LAYER_DEFAULTS = {"order": "aggregate_first", "agg": "sum", "self": False, "self_factor": 128,
                  "edge_weight": False, "skip": False, "relu": False,
                  "concentrated_only": True, "out_bitmap": False, "threshold": 32,
                  "out_pad": 0}


class SystemCaseBuilder:
    """A subgraph batch, the gather, and its layers on the GNN engine, checked against
    the subgraph model, the GNN model on the mini-batch and the full-graph model."""

    def __init__(self, case, outdir):
        self.case = case
        self.outdir = outdir
        self.rng = np.random.default_rng(case.get("seed", 1))
        self.memory = gm.Memory()
        unknown = set(case) - CASE_KEYS
        if unknown:
            raise CaseError("unknown keys %s" % ", ".join(sorted(unknown)))
        self.alloc = Allocator(self.memory, 0x4000_0000, self.rng)
        self.full = gm.Memory()
        self.full_alloc = Allocator(self.full, 0x1_0000_0000, self.rng)
        self.script = Script()
        self.notes = []

    # Placement

    def place(self, name, data, align=256, garbage=False, size=None):
        """Place an array at an aligned address of the system memory."""
        self.alloc.cursor = (self.alloc.cursor + align - 1) // align * align
        data = np.asarray(data).view(np.uint8).reshape(-1) if data is not None else None
        size = size if size is not None else len(data)
        addr = self.alloc.alloc(name, max(size, 1))
        if garbage:
            self.memory.load(addr, self.rng.integers(0, 256, size=size).astype(np.uint8))
        if data is not None and len(data):
            self.memory.load(addr, data)
        return addr

    def place_full(self, name, data, size=None):
        data = np.asarray(data).view(np.uint8).reshape(-1) if data is not None else None
        size = size if size is not None else len(data)
        addr = self.full_alloc.alloc(name, max(size, 1))
        if data is not None and len(data):
            self.full.load(addr, data)
        return addr

    # Inputs

    def build_graph(self):
        spec = self.case["graph"]
        if spec["kind"] == "chung_lu":
            graph = chung_lu(self.case.get("seed", 1), spec["vertices"], spec["edges"],
                             spec.get("scale", 1024.0), spec.get("exponent", 0.42475))
            row_ptr, col, weights = graph.row_ptr, graph.col, graph.weights
        else:
            graph = make_graph(self.rng, spec)
            row_ptr, col = graph.row_ptr, graph.col
            weights = self.rng.integers(-128, 128, size=max(len(col), 1)).astype(np.int8)
        self.vertices = len(row_ptr) - 1
        self.row_ptr = np.asarray(row_ptr, dtype="<u4")
        self.col = np.asarray(col, dtype="<u4")
        self.edge_weights = np.asarray(weights, dtype=np.int8)
        self.notes.append("graph of %d vertices and %d edges, largest degree %d" % (
            self.vertices, len(col), int(np.diff(row_ptr).max())))

        # Input CSR of the subgraph engine and of the full graph
        self.row_ptr_addr = self.place("row_ptr", self.row_ptr)
        self.col_addr = self.place("col", self.col)
        self.weight_addr = self.place("edge_weight", self.edge_weights)
        self.full_row_ptr = self.place_full("row_ptr", self.row_ptr)
        self.full_col = self.place_full("col", self.col)
        self.full_weight = self.place_full("edge_weight", self.edge_weights)

    def build_features(self):
        spec = self.case["features"]
        d = spec["d"]
        rows, words = make_features(self.rng, self.vertices, d, spec)
        self.d = d
        self.stride = gm.padded(d) + spec.get("stride_pad", 0)
        block = np.zeros((self.vertices, self.stride), dtype=np.uint8)
        block[:, :d] = rows.view(np.uint8)
        block[:, d:] = self.rng.integers(0, 256, size=(self.vertices, self.stride - d))
        bitmaps = words.astype("<u8")
        self.feat_addr = self.place("features", block, align=64)
        self.bitmap_addr = self.place("bitmaps", bitmaps, align=64)
        self.full_feat = self.place_full("features", block)
        self.full_bitmap = self.place_full("bitmaps", bitmaps)
        self.feature_std = 74.0 * math.sqrt(1 - spec.get("zero_blocks", 0.0))

    # Subgraph batch

    def build_batch(self):
        spec = self.case["subgraph"]
        fanouts = spec["fanouts"]
        self.hops = len(fanouts)
        self.edge_weight_en = bool(spec.get("edge_weight", False))
        count = spec["seeds"]
        seeds = self.rng.choice(self.vertices, size=count, replace=False).astype(np.int64)
        for _ in range(spec.get("duplicates", 0)):
            position = int(self.rng.integers(1, len(seeds) + 1))
            seeds = np.insert(seeds, position, seeds[int(self.rng.integers(0, len(seeds)))])
        self.seeds = seeds
        self.sample_seeds = [int(s) for s in spec.get(
            "sample_seeds", self.rng.integers(0, 1 << 32, size=self.hops))]
        self.seed_list_addr = self.place("seed_list", seeds.astype("<u4"))

        # Counts first, so that every capacity can be set close above them
        trial = self.subgraph_descriptor(sm.MAX_VERTICES, [sm.MAX_EDGES] * self.hops,
                                         placeholder=True)
        batch = sm.run_batch(self.memory, sm.SubgraphDescriptor(trial))
        if batch.error is not None:
            raise CaseError("the subgraph batch fails in the model with error %d" %
                            batch.error.code)
        slack = spec.get("slack", 16)
        capacity = min(sm.MAX_VERTICES,
                       batch.counts[self.hops] + int(self.rng.integers(0, slack + 1)))
        edge_capacity = [min(sm.MAX_EDGES, batch.edges[h] + int(self.rng.integers(0, slack + 1)))
                         for h in range(1, self.hops + 1)]
        self.capacity = capacity

        # Outputs over garbage, so a stray byte shows
        self.seed_map_addr = self.place("seed_map", None, garbage=True, size=4 * len(seeds))
        self.vertex_list_addr = self.place("vertex_list", None, garbage=True, size=4 * capacity)
        self.hop_outputs = []
        for h in range(1, self.hops + 1):
            outputs = {
                "out_row_ptr_addr": self.place("hop%d.row_ptr" % h, None, garbage=True,
                                               size=4 * (capacity + 1)),
                "out_col_idx_addr": self.place("hop%d.col_idx" % h, None, garbage=True,
                                               size=4 * max(edge_capacity[h - 1], 1)),
            }
            if self.edge_weight_en:
                outputs["out_edge_weight_addr"] = self.place(
                    "hop%d.edge_weight" % h, None, garbage=True, size=max(edge_capacity[h - 1], 1))
            self.hop_outputs.append(outputs)
        self.edge_capacity = edge_capacity
        raw = self.subgraph_descriptor(capacity, edge_capacity)

        # Ring of the subgraph engine, descriptor in slot 0
        self.sg_ring_size = 4
        self.sg_ring = self.place("sg_ring", None, size=sm.DESC_BYTES * self.sg_ring_size)
        sm.write_ring_entry(self.memory, self.sg_ring, 0, raw)

    def subgraph_descriptor(self, capacity, edge_capacity, placeholder=False):
        hop_fields = []
        for h in range(1, self.hops + 1):
            fields = {"sample_seed": self.sample_seeds[h - 1],
                      "fanout": self.case["subgraph"]["fanouts"][h - 1],
                      "edge_capacity": edge_capacity[h - 1]}
            if placeholder:
                fields.update({"out_row_ptr_addr": 0, "out_col_idx_addr": 0,
                               "out_edge_weight_addr": 0})
            else:
                fields.update(self.hop_outputs[h - 1])
            hop_fields.append(fields)
        return sm.build_descriptor(
            self.hops, len(self.seeds), capacity, self.vertices, self.seed_list_addr,
            self.row_ptr_addr, self.col_addr, 0 if placeholder else self.seed_map_addr,
            0 if placeholder else self.vertex_list_addr, hop_fields,
            edge_weight_en=self.edge_weight_en, edge_weight_addr=self.weight_addr)

    # Layers

    def layer_specs(self):
        for spec in self.case["layers"]:
            unknown = set(spec) - set(LAYER_DEFAULTS) - {"d_out"}
            if unknown:
                raise CaseError("unknown layer keys %s" % ", ".join(sorted(unknown)))
        layers = [dict(LAYER_DEFAULTS, **spec) for spec in self.case["layers"]]
        if len(layers) != self.hops:
            raise CaseError("%d layers for %d hops" % (len(layers), self.hops))
        for l, layer in enumerate(layers):
            if layer["edge_weight"] and not self.edge_weight_en:
                raise CaseError("layer %d weighs edges that the batch does not copy" % (l + 1))

            # A layer that skips reads the bitmaps that the layer before writes
            if l + 1 < len(layers) and layers[l + 1]["skip"]:
                layer["out_bitmap"] = True
        return layers

    def build_parameters(self, layers):
        """Weights, biases and scales of each layer, the same in both memories."""
        d_in = self.d
        std = self.feature_std
        fanouts = self.case["subgraph"]["fanouts"]
        for l, layer in enumerate(layers, start=1):
            d_out = layer["d_out"]
            order = 1 if layer["order"] == "combine_first" else 0
            hop = self.hops - l + 1
            blocks = gm.column_blocks(d_out)
            weights = self.rng.integers(-128, 128, size=(d_in, 32 * blocks)).astype(np.int8)
            layout = np.concatenate([weights[:, 32 * j:32 * (j + 1)].reshape(-1)
                                     for j in range(blocks)])

            # Scales that keep the rows away from saturation. Combine first aggregates the
            # transformed rows, which the output scales bring to about 48.
            mean_n = max(1.0, 0.7 * fanouts[hop - 1])
            w_std = 74.0 if layer["edge_weight"] else 1.0
            terms = mean_n * w_std ** 2 + ((layer["self_factor"] / 128.0) ** 2
                                           if layer["self"] else 0.0)
            if order:
                agg_std = 128.0 * 48.0 * math.sqrt(terms)
                p_std = math.sqrt(d_in) * std * 74.0
            else:
                agg_std = 128.0 * std * math.sqrt(terms)
                p_std = math.sqrt(d_in) * 45.0 * 74.0
            if layer["agg"] == "mean":
                agg_std /= mean_n
            layer["agg_scale"], layer["agg_shift"] = choose_quant(48.0 / agg_std)
            scales = np.zeros(d_out, dtype=np.uint32)
            for c in range(d_out):
                scale, shift = choose_quant(48.0 / p_std * (0.6 + 0.8 * self.rng.random()))
                scales[c] = scale | shift << 16
            if order:
                bias = self.rng.integers(-40, 41, size=d_out).astype(np.int64)
            else:
                bias = self.rng.normal(0, p_std / 2, size=d_out).astype(np.int64)
            layer.update({"d_in": d_in, "order_bit": order, "hop": hop,
                          "seed": int(self.rng.integers(0, 1 << 32))})
            for name, data in (("weight", layout), ("bias", bias.astype("<i4")),
                               ("scale", scales.astype("<u4"))):
                label = "layer%d.%s" % (l, name)
                layer[name + "_addr"] = self.place(label, data, align=64)
                layer["full_%s_addr" % name] = self.place_full(label, data)
            d_in = d_out
            std = 40.0

    def layer_fields(self, layer, vertex_count, dst_count, src_count, limit, seed, arrays):
        flags = (layer["order_bit"] | AGG_OPS[layer["agg"]] << 1 | int(layer["self"]) << 3
                 | int(layer["edge_weight"]) << 4 | int(layer["skip"]) << 5
                 | int(layer["relu"]) << 6 | int(layer["concentrated_only"]) << 7
                 | int(layer["out_bitmap"]) << 8)
        fields = {
            "flags": flags, "d_in": layer["d_in"], "d_out": layer["d_out"],
            "vertex_count": vertex_count, "dst_first": 0, "dst_count": dst_count,
            "src_first": 0, "src_count": src_count, "sample_limit": limit,
            "threshold": layer["threshold"], "self_factor": layer["self_factor"], "seed": seed,
            "agg_scale": layer["agg_scale"], "agg_shift": layer["agg_shift"],
        }
        fields.update(arrays)
        return fields

    def build_full_graph(self, layers):
        """The full-graph layers in the model: layer l samples with the fanout and sampler
        seed of hop H - l + 1, which need not be a limit that the GNN engine accepts."""
        model = gm.GnaModel(self.full)
        feat, feat_stride, bitmap = self.full_feat, self.stride, self.full_bitmap
        for l, layer in enumerate(layers, start=1):
            hop = layer["hop"]
            out_stride = gm.padded(layer["d_out"]) + layer["out_pad"]
            arrays = {
                "feat_stride": feat_stride, "out_stride": out_stride, "inter_stride": out_stride,
                "row_ptr_addr": self.full_row_ptr, "col_idx_addr": self.full_col,
                "edge_weight_addr": self.full_weight, "feat_addr": feat,
                "feat_bitmap_addr": bitmap, "weight_addr": layer["full_weight_addr"],
                "bias_addr": layer["full_bias_addr"], "scale_addr": layer["full_scale_addr"],
                "out_addr": self.place_full("layer%d.out" % l, None,
                                            size=self.vertices * out_stride),
                "out_bitmap_addr": self.place_full("layer%d.out_bitmap" % l, None,
                                                   size=8 * self.vertices),
                "inter_addr": self.place_full("layer%d.inter" % l, None,
                                              size=self.vertices * out_stride),
                "inter_bitmap_addr": self.place_full("layer%d.inter_bitmap" % l, None,
                                                     size=8 * self.vertices),
            }
            fields = self.layer_fields(layer, self.vertices, self.vertices, self.vertices,
                                       self.case["subgraph"]["fanouts"][hop - 1],
                                       self.sample_seeds[hop - 1], arrays)
            desc = gm.Descriptor(pack_descriptor(fields))
            _, results, _ = model.compute(desc)
            for cfg, sampled, _, out in results:
                if sampled.errors:
                    raise CaseError("full-graph layer %d has a data error" % l)
                gm.write_pass(self.full, cfg, out, range(cfg.tiles))
            layer["full_out_addr"] = arrays["out_addr"]
            layer["full_out_bitmap_addr"] = arrays["out_bitmap_addr"]
            feat, feat_stride, bitmap = arrays["out_addr"], out_stride, arrays["out_bitmap_addr"]

    def build_layer_jobs(self, layers, counts):
        """Descriptors of the layers over the batch's arrays, as the subgraph engine's
        specification prescribes, in a ring of the GNN engine."""
        self.packed_feat = self.place("packed.features", None, garbage=True,
                                      size=self.capacity * self.stride, align=64)
        self.packed_bitmap = self.place("packed.bitmaps", None, garbage=True,
                                        size=8 * self.capacity, align=64)
        feat, feat_stride, bitmap = self.packed_feat, self.stride, self.packed_bitmap
        self.gnn_ring_size = 4
        while self.gnn_ring_size <= self.hops:
            self.gnn_ring_size *= 2
        self.gnn_ring = self.place("gnn_ring", None, size=gm.DESC_BYTES * self.gnn_ring_size)
        for l, layer in enumerate(layers, start=1):
            hop = layer["hop"]
            out_stride = gm.padded(layer["d_out"]) + layer["out_pad"]
            outputs = self.hop_outputs[hop - 1]
            arrays = {
                "feat_stride": feat_stride, "out_stride": out_stride, "inter_stride": out_stride,
                "row_ptr_addr": outputs["out_row_ptr_addr"],
                "col_idx_addr": outputs["out_col_idx_addr"],
                "edge_weight_addr": outputs.get("out_edge_weight_addr", 0),
                "feat_addr": feat, "feat_bitmap_addr": bitmap,
                "weight_addr": layer["weight_addr"], "bias_addr": layer["bias_addr"],
                "scale_addr": layer["scale_addr"],
                "out_addr": self.place("layer%d.out" % l, None, garbage=True,
                                       size=counts[hop - 1] * out_stride, align=64),
                "out_bitmap_addr": self.place("layer%d.out_bitmap" % l, None, garbage=True,
                                              size=8 * counts[hop - 1], align=64),
                "inter_addr": 0, "inter_bitmap_addr": 0, "inter_stride": 0,
            }
            if layer["order_bit"]:
                arrays["inter_stride"] = out_stride
                arrays["inter_addr"] = self.place("layer%d.inter" % l, None, garbage=True,
                                                  size=counts[hop] * out_stride, align=64)
                arrays["inter_bitmap_addr"] = self.place("layer%d.inter_bitmap" % l, None,
                                                         garbage=True, size=8 * counts[hop],
                                                         align=64)
            fields = self.layer_fields(layer, counts[hop], counts[hop - 1], counts[hop], 32,
                                       layer["seed"], arrays)
            layer["fields"] = fields
            self.memory.load(self.gnn_ring + gm.DESC_BYTES * (l - 1), pack_descriptor(fields))
            feat, feat_stride, bitmap = arrays["out_addr"], out_stride, arrays["out_bitmap_addr"]

    # Checks between the models

    def compare_models(self, layers, vertex_list, seed_map, counts):
        """Every row that a layer writes on the mini-batch must equal the full graph's row of
        its vertex, and the last layer's rows of the seeds are the result."""
        for l, layer in enumerate(layers, start=1):
            hop = layer["hop"]
            rows = counts[hop - 1]
            d_out = layer["d_out"]
            stride = layer["fields"]["out_stride"]
            mine = self.memory.rows(layer["fields"]["out_addr"], stride, range(rows), d_out)
            full = self.full.rows(layer["full_out_addr"], stride, vertex_list[:rows], d_out)
            wrong = np.flatnonzero((mine != full).any(axis=1))
            if len(wrong):
                j = int(wrong[0])
                raise CaseError("layer %d row %d (vertex %d) differs between the mini-batch "
                                "and the full graph in the models, %d rows in all" % (
                                    l, j, vertex_list[j], len(wrong)))
        last = layers[-1]
        stride = last["fields"]["out_stride"]
        mine = self.memory.rows(last["fields"]["out_addr"], stride, seed_map, last["d_out"])
        full = self.full.rows(last["full_out_addr"], stride, self.seeds, last["d_out"])
        if not np.array_equal(mine, full):
            raise CaseError("seed rows differ between the mini-batch and the full graph")

        # The compared image holds the full graph's values of the seeds' rows
        for i, row in enumerate(seed_map):
            self.memory.write(last["fields"]["out_addr"] + stride * int(row),
                              full[i].view(np.uint8))
        return sum(counts[layer["hop"] - 1] for layer in layers)

    # Script

    def setup_ring(self, block, registers, base, size, mask_low):
        s = self.script
        s.add("apb_write", block, "%03x" % registers["IRQ_ENABLE"], "%08x" % 3)
        s.add("apb_write", block, "%03x" % registers["RING_BASE_LO"], "%08x" % (base & mask_low))
        s.add("apb_write", block, "%03x" % registers["RING_BASE_HI"], "%08x" % (base >> 32))
        s.add("apb_write", block, "%03x" % registers["RING_SIZE"], "%08x" % size)
        s.add("apb_read", block, "%03x" % registers["RING_BASE_LO"], "%08x" % (base & mask_low),
              "ffffffff")
        s.add("apb_write", block, "%03x" % registers["CTRL"],
              "%08x" % (CTRL_ENABLE | CTRL_CLEAR_COUNTERS))

    def finish_batch(self, block, registers, head, timeout):
        s = self.script
        s.add("poll", block, "%03x" % registers["RING_HEAD"], "%08x" % head, "0000ffff", timeout)
        s.add("poll", block, "%03x" % registers["STATUS"], "00000004", "00000007", 20000)
        s.add("wait_irq", block, 1000)
        s.add("apb_read", block, "%03x" % registers["IRQ_STATUS"], "00000001", "00000003")
        s.add("apb_write", block, "%03x" % registers["IRQ_STATUS"], "00000003")
        s.add("apb_read", block, "%03x" % registers["ERR_CODE"], "00000000", "ffffffff")

    def build(self):
        case = self.case
        self.build_graph()
        self.build_features()
        self.build_batch()
        layers = self.layer_specs()
        self.build_parameters(layers)
        self.build_full_graph(layers)

        # Subgraph batch in the model
        sg_model = sm.SubgraphModel(self.memory)
        preview = self.memory.copy()
        outcome = sm.SubgraphModel(preview).run(self.sg_ring, 0)
        counts = outcome.batch.counts[:self.hops + 1]
        self.build_layer_jobs(layers, counts)
        os.makedirs(self.outdir, exist_ok=True)
        init_beats = write_init_image(self.memory, os.path.join(self.outdir, "mem_init.hex"))
        outcome = sg_model.run(self.sg_ring, 0)
        if outcome.code:
            raise CaseError("the subgraph batch ends with error %d in the model" % outcome.code)
        batch = outcome.batch
        vertex_list = np.asarray(batch.vertex_list, dtype=np.int64)
        seed_map = np.asarray(batch.seed_map, dtype=np.int64)
        self.notes.append("batch of %d seeds, n(h) %s, edges %s, fanouts %s" % (
            len(self.seeds), counts, batch.edges[1:self.hops + 1],
            case["subgraph"]["fanouts"]))
        write_expect_image(self.memory, os.path.join(self.outdir, "mem_expect_0.hex"))

        # Gather by the vertex list, as the bench will
        n_last = counts[self.hops]
        for j, global_id in enumerate(vertex_list[:n_last]):
            row = self.memory.read(self.feat_addr + self.stride * int(global_id), self.stride)
            self.memory.write(self.packed_feat + self.stride * j, row)
            word = self.memory.read(self.bitmap_addr + 8 * int(global_id), 8)
            self.memory.write(self.packed_bitmap + 8 * j, word)

        # Layers on the mini-batch in the model
        gnn_model = gm.GnaModel(self.memory)
        outcomes = []
        for l in range(1, self.hops + 1):
            result = gnn_model.run(self.gnn_ring + gm.DESC_BYTES * (l - 1), l - 1)
            if result.code:
                raise CaseError("layer %d ends with error %d in the model" % (l, result.code))
            outcomes.append(result)
        compared = self.compare_models(layers, vertex_list, seed_map, counts)
        last = layers[-1]
        result = self.memory.rows(last["fields"]["out_addr"], last["fields"]["out_stride"],
                                  seed_map, last["d_out"])
        self.notes.append("models agree on %d layer rows and %d seed rows, whose values are "
                          "%.0f%% zero and %.0f%% saturated" % (
                              compared, len(self.seeds), 100 * np.mean(result == 0),
                              100 * np.mean((result == 127) | (result == -128))))
        write_expect_image(self.memory, os.path.join(self.outdir, "mem_expect_1.hex"))

        # Script
        s = self.script
        axi = case.get("axi", {})
        s.add("seed", case.get("seed", 1))
        s.add("axi_rd_latency", *axi.get("rd_latency", [10, 40]))
        s.add("axi_wr_latency", *axi.get("wr_latency", [5, 20]))
        s.add("axi_reorder", axi.get("reorder", 0))
        s.add("axi_stall", *axi.get("stall", [0, 0, 0, 0, 0]))
        s.add("load", "mem_init.hex")

        s.comment("subgraph batch")
        sg_timeout = 200000 + 60 * (batch.lookups + (batch.rd_bytes_walk
                                                     + batch.rd_bytes_fetch) // 64)
        self.setup_ring("sg", SG_REG, self.sg_ring, self.sg_ring_size, 0xFFFFFF80)
        s.add("apb_write", "sg", "%03x" % SG_REG["RING_TAIL"], "00000001")
        self.finish_batch("sg", SG_REG, 1, sg_timeout)
        for name in SG_EXACT:
            s.add("apb_read", "sg", "%03x" % sm.COUNTER_OFFSETS[name],
                  "%08x" % outcome.counters[name], "ffffffff")
        for name, offset in SG_REPORTED:
            s.add("perf", "sg", "subgraph.%s" % name, "%03x" % offset)
        s.add("check", "mem_expect_0.hex")

        s.comment("gather of the layer-1 rows by the vertex list")
        s.add("gather", "%010x" % (self.sg_ring + sm.STATUS_OFFSET), self.hops,
              "%010x" % self.vertex_list_addr, "%010x" % self.feat_addr, self.stride,
              "%010x" % self.bitmap_addr, "%010x" % self.packed_feat,
              "%010x" % self.packed_bitmap, n_last, self.vertices)

        s.comment("layers on the GNN engine")
        gnn_timeout = 100000 + 20000 * self.hops + sum(
            40 * layer["fields"]["dst_count"] * (gm.blocks_of(layer["d_in"]) + 4)
            * (self.case["subgraph"]["fanouts"][layer["hop"] - 1] + 1)
            + 4 * layer["d_in"] * gm.column_blocks(layer["d_out"])
            * (layer["fields"]["src_count"] // 32 + 1) for layer in layers)
        self.setup_ring("gnn", GNN_REG, self.gnn_ring, self.gnn_ring_size, 0xFFFFFF00)
        s.add("tbcount", "gnn")
        s.add("apb_write", "gnn", "%03x" % GNN_REG["RING_TAIL"], "%08x" % self.hops)
        self.finish_batch("gnn", GNN_REG, self.hops, gnn_timeout)
        for name, offset in COUNTERS:
            s.add("perf", "gnn", "layers.%s" % name, "%03x" % offset)
        s.add("tbcount", "gnn")
        tiles = sum(o.tiles for o in outcomes)
        s.add("apb_read", "gnn", "134", "%08x" % self.hops, "ffffffff")
        s.add("apb_read", "gnn", "138", "%08x" % tiles, "ffffffff")
        s.add("check", "mem_expect_1.hex")
        s.save(os.path.join(self.outdir, "script.txt"))

        batches = [{
            "label": "layers", "jobs": ["layer%d" % l for l in range(1, self.hops + 1)],
            "outcomes": [{"job": "layer%d" % (i + 1), "code": o.code, "tiles": o.tiles}
                         for i, o in enumerate(outcomes)],
            "clean": True, "array_tiles": sum(o.array_tiles for o in outcomes),
            "array_exact": all(o.array_exact for o in outcomes),
            "mac_cycles": sum(o.mac_cycles for o in outcomes), "tiles": tiles,
        }]
        manifest = {
            "name": case.get("name"), "tags": case.get("tags", []),
            "max_cycles": sg_timeout + gnn_timeout + 200000, "batches": batches,
            "tbcount_labels": ["layers.start", "layers.end"], "targets": [],
            "expect_files": ["mem_expect_0.hex", "mem_expect_1.hex"],
            "init_beats": init_beats, "notes": self.notes,
        }
        with open(os.path.join(self.outdir, "manifest.json"), "w") as out:
            json.dump(manifest, out, indent=1)
        return manifest


def main():
    parser = argparse.ArgumentParser(description="Build one system case")
    parser.add_argument("case", help="case JSON file")
    parser.add_argument("outdir", help="output folder")
    args = parser.parse_args()
    with open(args.case) as handle:
        case = json.load(handle)
    case["name"] = os.path.splitext(os.path.basename(args.case))[0]
    manifest = SystemCaseBuilder(case, args.outdir).build()
    for note in manifest["notes"]:
        print("system_case: %s" % note)
    print("system_case: %d initial beats, watchdog at %d cycles" % (manifest["init_beats"],
                                                                     manifest["max_cycles"]))
    return 0


if __name__ == "__main__":
    sys.exit(main())
