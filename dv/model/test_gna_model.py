#!/usr/bin/env python3
# Self-checks of the reference model

import os
import random
import sys
import tempfile

import numpy as np
import scipy.sparse

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)
sys.path.insert(0, os.path.join(HERE, "..", "gen"))

import gna_model as gm  # noqa: E402
from build_case import CaseBuilder  # noqa: E402

# RECIP values as printed in the specification
SPEC_RECIP = [65536, 32768, 21845, 16384, 13107, 10923, 9362, 8192,
              7282, 6554, 5958, 5461, 5041, 4681, 4369, 4096,
              3855, 3641, 3449, 3277, 3121, 2979, 2849, 2731,
              2621, 2521, 2427, 2341, 2260, 2185, 2114, 2048]


# Scalar reference, written directly from the arithmetic rules

def ref_rshift(x, s):
    if s == 0:
        return x
    q = x // (1 << s)
    r = x - q * (1 << s)
    half = 1 << (s - 1)
    if r > half or (r == half and q % 2 == 1):
        return q + 1
    return q


def ref_sat8(x):
    return min(127, max(-128, x))


def ref_wrap32(x):
    x &= 0xFFFFFFFF
    return x - (1 << 32) if x >= 1 << 31 else x


def ref_hash(v, s, seed):
    def rotr(a, n):
        return ((a >> n) | (a << (32 - n))) & 0xFFFFFFFF

    def rotl(a, n):
        return ((a << n) | (a >> (32 - n))) & 0xFFFFFFFF

    constants = (0x9E3779B9, 0x7F4A7C15, 0xF39CC060, 0x5CEDC834)
    x = v & 0xFFFFFFFF
    y = (seed ^ (s << 27)) & 0xFFFFFFFF
    for r in range(4):
        x = (rotr(x, 8) + y) & 0xFFFFFFFF
        x ^= constants[r]
        y = rotl(y, 3) ^ x
    return y


def ref_sample(v, row_ptr, limit, seed):
    start, degree = int(row_ptr[v]), int(row_ptr[v + 1] - row_ptr[v])
    if degree <= limit:
        return list(range(start, start + degree))
    positions = []
    for s in range(limit):
        lo = (s * degree) // limit
        hi = ((s + 1) * degree) // limit
        h = ref_hash(v, s, seed)
        positions.append(start + lo + (h * (hi - lo)) // (1 << 32))
    return positions


def ref_aggregate(v, sources, coefficients, rows, bitmaps, skip, op, self_en, self_factor,
                  features, scale, shift, extra):
    """Aggregated row of vertex v from the scalar rules."""
    def value(u, j):
        if skip and not (bitmaps[u] >> (j // 64)) & 1:
            return 0
        return int(rows[u][j])

    n = len(sources)
    out = []
    for j in range(features):
        terms = [c * value(u, j) for u, c in zip(sources, coefficients)]
        if self_en:
            factor = self_factor * max(n, 1) if op == gm.AGG_MEAN else self_factor
            terms.append(factor * value(v, j))
        if not terms:
            a = 0
        elif op == gm.AGG_MAX:
            a = max(terms)
        else:
            a = sum(terms)
        if op == gm.AGG_MEAN:
            a = ref_rshift(a * ((131072 + max(n, 1)) // (2 * max(n, 1))), 16)
        out.append(ref_sat8(ref_rshift(a * scale, shift) + extra[j]))
    return out


def ref_bitmap(row):
    word = 0
    for b in range((len(row) + 63) // 64):
        if any(x != 0 for x in row[64 * b:64 * b + 64]):
            word |= 1 << b
    return word


def ref_job(builder, name):
    """Output rows, output bitmaps and intermediate rows of a job, from the builder's data."""
    job = builder.jobs[name]
    spec = job["spec"]
    fields = job["fields"]
    graph = builder.graphs[spec["graph"]]
    feat = builder.features[spec["features"]]
    rows = feat["rows"].astype(np.int64).tolist()
    bitmaps = [int(w) for w in feat["words"]]
    row_ptr = job["row_ptr"]
    col = job["col"]
    edge_weights = graph["edge_weights"]
    w = job["weights"].astype(np.int64).tolist()
    bias = [int(b) for b in job["bias"]]
    scales = [int(s) & 0xFFFF for s in job["scales"]]
    shifts = [(int(s) >> 16) & 0x3F for s in job["scales"]]
    d_in, d_out = fields["d_in"], fields["d_out"]
    op = {"sum": gm.AGG_SUM, "mean": gm.AGG_MEAN, "max": gm.AGG_MAX}[spec["agg"]]
    skip = spec["skip"]
    first, count = fields["dst_first"], fields["dst_count"]
    limit, seed = fields["sample_limit"], fields["seed"]

    def sampled(v):
        positions = ref_sample(v, row_ptr, limit, seed)
        sources = [int(col[e]) for e in positions]
        coefficients = [128 * (int(edge_weights[e]) if spec["edge_weight"] else 1)
                        for e in positions]
        return sources, coefficients

    outputs = {}
    inter = {}
    if spec["order"] == "aggregate_first":
        for v in range(first, first + count):
            sources, coefficients = sampled(v)
            g = ref_aggregate(v, sources, coefficients, rows, bitmaps, skip, op, spec["self"],
                              spec["self_factor"], d_in, fields["agg_scale"],
                              fields["agg_shift"], [0] * d_in)
            out = []
            for c in range(d_out):
                p = sum(g[k] * w[k][c] for k in range(d_in))
                y = ref_sat8(ref_rshift(ref_wrap32(p + bias[c]) * scales[c], shifts[c]))
                out.append(max(y, 0) if spec["relu"] else y)
            outputs[v] = out
    else:
        src_first, src_count = fields["src_first"], fields["src_count"]
        for u in range(src_first, src_first + src_count):
            g = [0 if skip and not (bitmaps[u] >> (j // 64)) & 1 else rows[u][j]
                 for j in range(d_in)]
            inter[u] = [ref_sat8(ref_rshift(sum(g[k] * w[k][c] for k in range(d_in))
                                            * scales[c], shifts[c])) for c in range(d_out)]
        inter_bitmaps = {u: ref_bitmap(r) for u, r in inter.items()}
        for v in range(first, first + count):
            sources, coefficients = sampled(v)
            g = ref_aggregate(v, sources, coefficients, inter, inter_bitmaps, skip, op,
                              spec["self"], spec["self_factor"], d_out, fields["agg_scale"],
                              fields["agg_shift"], bias)
            outputs[v] = [max(x, 0) for x in g] if spec["relu"] else g
    return outputs, {v: ref_bitmap(r) for v, r in outputs.items()}, inter


# Checks

def check_helpers():
    assert gm.RECIP[1:] == SPEC_RECIP, "RECIP table differs from the specification"
    rng = random.Random(5)
    values = [0, 1, -1, 2, -2, 3, -3, 5, -5, 6, -6, 7, -7, (1 << 46) - 1, -(1 << 46)]
    values += [rng.randint(-(1 << 46), 1 << 46) for _ in range(3000)]
    shifts = [rng.randint(0, 63) for _ in values]
    got = gm.rshift(np.array(values), np.array(shifts))
    for x, s, g in zip(values, shifts, got):
        assert int(g) == ref_rshift(x, s), (x, s, int(g))
    for x in values[:200]:
        for s in (0, 1, 2, 15, 16, 47, 63):
            assert int(gm.rshift(x, s)[0]) == ref_rshift(x, s), (x, s)
    # Ties go to even
    assert [ref_rshift(x, 1) for x in (1, 3, 5, -1, -3, -5)] == [0, 2, 2, 0, -2, -2]
    big = [rng.randint(-(1 << 33), 1 << 33) for _ in range(2000)]
    for x, g in zip(big, gm.wrap32(np.array(big))):
        assert int(g) == ref_wrap32(x)
    assert list(gm.sat8(np.array([-1000, -129, -128, 0, 127, 128, 999]))) == \
        [-128, -128, -128, 0, 127, 127, 127]
    assert gm.tile_vertices(1) == 2048 and gm.tile_vertices(3) == 672
    assert gm.tile_vertices(64) == 32 and gm.tile_vertices(63) == 32
    assert gm.tile_vertices(23) == 64 and gm.tile_vertices(16) == 128
    print("helpers: RECIP, rshift, wrap32, sat8 and tile sizes match the scalar rules")


def check_sampler():
    rng = random.Random(7)
    for _ in range(3000):
        v, s, seed = rng.randrange(1 << 32), rng.randrange(32), rng.randrange(1 << 32)
        assert int(gm.arx_hash(v, s, seed)) == ref_hash(v, s, seed)
    for _ in range(1200):
        limit = rng.randrange(1, 33)
        degree = rng.choice([0, 1, limit - 1, limit, limit + 1, 2 * limit - 1, 2 * limit,
                             3 * limit, rng.randrange(2000), (1 << 32) - 1 - rng.randrange(64)])
        degree = max(degree, 0)
        start = rng.randrange(1 << 20)
        v, seed = rng.randrange(1 << 24), rng.randrange(1 << 32)
        row_ptr = {v: start, v + 1: start + degree}
        positions = gm.sample_positions(v, start, degree, limit, seed)
        assert positions == ref_sample(v, row_ptr, limit, seed)
        assert len(positions) == min(degree, limit)
        if degree > limit:
            for s, e in enumerate(positions):
                assert s * degree // limit <= e - start < (s + 1) * degree // limit
            # Check the shift of a power of two against the quotient
            if limit & (limit - 1) == 0:
                k = limit.bit_length() - 1
                for s, e in enumerate(positions):
                    assert (s * degree >> k) <= e - start < ((s + 1) * degree >> k)
    print("sampler: hash and strata match the scalar rules for limits 1 to 32")


def small_case(order, agg, self_en, weights, skip, relu, bitmap, seed, d=80, d_out=48,
               limit=4):
    return {
        "name": "selfcheck", "seed": seed,
        "graphs": {"g": {"kind": "uniform", "vertices": 40, "avg_degree": 4,
                         "self_loop_vertices": [3]}},
        "features": {"x": {"graph": "g", "d": d, "zero_blocks": 0.3, "lie": 0.2,
                           "loose": 0.3, "high_bits": True}},
        "jobs": {"a": {"graph": "g", "features": "x", "d_out": d_out, "order": order,
                       "agg": agg, "self": self_en, "self_factor": 200,
                       "edge_weight": weights, "skip": skip, "relu": relu,
                       "out_bitmap": bitmap, "sample_limit": limit, "dst": [3, 30]}},
        "steps": [{"op": "submit", "jobs": ["a"]}, {"op": "wait"}],
    }


def check_jobs_against_reference():
    count = 0
    combos = []
    for order in ("aggregate_first", "combine_first"):
        for agg in ("sum", "mean", "max"):
            for self_en, weights, skip, relu in ((True, True, True, True),
                                                 (False, False, False, False),
                                                 (True, False, True, False),
                                                 (False, True, False, True)):
                combos.append((order, agg, self_en, weights, skip, relu))
    with tempfile.TemporaryDirectory() as folder:
        for i, (order, agg, self_en, weights, skip, relu) in enumerate(combos):
            case = small_case(order, agg, self_en, weights, skip, relu, True, 300 + i,
                              limit=(3, 4, 10, 25)[i % 4])
            builder = CaseBuilder(case, folder)
            builder.build()
            outputs, bitmaps, inter = ref_job(builder, "a")
            fields = builder.jobs["a"]["fields"]
            memory = builder.memory
            for v, row in outputs.items():
                got = memory.read(fields["out_addr"] + v * fields["out_stride"],
                                  fields["d_out"]).view(np.int8)
                assert list(got) == row, (order, agg, v)
                assert memory.read_u64(fields["out_bitmap_addr"] + 8 * v) == bitmaps[v]
            for u, row in inter.items():
                got = memory.read(fields["inter_addr"] + u * fields["inter_stride"],
                                  fields["d_out"]).view(np.int8)
                assert list(got) == row, (order, agg, "inter", u)
                assert memory.read_u64(fields["inter_bitmap_addr"] + 8 * u) == ref_bitmap(row)
            # Nothing outside the outputs and the status record was written
            allowed = set()
            for v in outputs:
                base = fields["out_addr"] + v * fields["out_stride"]
                allowed.update(range(base, base + fields["d_out"]))
                allowed.update(range(fields["out_bitmap_addr"] + 8 * v,
                                     fields["out_bitmap_addr"] + 8 * v + 8))
            for u in inter:
                base = fields["inter_addr"] + u * fields["inter_stride"]
                allowed.update(range(base, base + fields["d_out"]))
                allowed.update(range(fields["inter_bitmap_addr"] + 8 * u,
                                     fields["inter_bitmap_addr"] + 8 * u + 8))
            for region in memory.regions:
                for offset in np.flatnonzero(region.written):
                    addr = region.base + int(offset)
                    if addr in allowed:
                        continue
                    assert (addr - gm.STATUS_OFFSET) % 256 < 32, "stray write at %#x" % addr
            count += 1
    print("jobs: %d small jobs match the scalar reference in every output byte" % count)


def check_against_scipy():
    """Accumulators against SciPy's CSR product and products against NumPy matmul."""
    with tempfile.TemporaryDirectory() as folder:
        for agg, self_en, skip in (("sum", True, True), ("mean", True, False),
                                   ("max", True, True), ("sum", False, False)):
            case = {
                "name": "scipy", "seed": 77,
                "graphs": {"g": {"kind": "powerlaw", "vertices": 600, "avg_degree": 9,
                                 "max_ratio": 20}},
                "features": {"x": {"graph": "g", "d": 144, "zero_blocks": 0.25}},
                "jobs": {"a": {"graph": "g", "features": "x", "d_out": 80, "agg": agg,
                               "self": self_en, "self_factor": 77, "edge_weight": True,
                               "skip": skip, "sample_limit": 16, "dst": [50, 500]}},
                "steps": [{"op": "submit", "jobs": ["a"]}, {"op": "wait"}],
            }
            builder = CaseBuilder(case, folder)
            builder.build()
            job = builder.jobs["a"]
            fields = job["fields"]
            memory = builder.memory
            desc = gm.Descriptor(job["descriptor"])
            cfg = gm.build_passes(desc)[0]
            sampled = gm.sample_pass(memory, desc, cfg)
            graph = builder.graphs["g"]
            for i in range(cfg.count):
                assert sampled.positions[i] == ref_sample(cfg.first + i, job["row_ptr"],
                                                          desc.sample_limit, desc.seed)
            accum, aggregated = gm.aggregate_pass(memory, desc, cfg, sampled)
            rows = builder.features["x"]["rows"].astype(np.int64)
            words = builder.features["x"]["words"]
            if skip:
                for b in range(gm.blocks_of(desc.d_in)):
                    clear = ((words >> np.uint64(b)) & np.uint64(1)) == 0
                    rows[clear, 64 * b:64 * b + 64] = 0
            data, indices, pointers = [], [], [0]
            for i in range(cfg.count):
                v = cfg.first + i
                for e in sampled.positions[i]:
                    indices.append(int(job["col"][e]))
                    data.append(128 * int(graph["edge_weights"][e]))
                if self_en:
                    n = len(sampled.positions[i])
                    factor = desc.self_factor * (max(n, 1) if agg == "mean" else 1)
                    indices.append(v)
                    data.append(factor)
                pointers.append(len(indices))
            matrix = scipy.sparse.csr_matrix((np.array(data, dtype=np.float64), indices, pointers),
                                             shape=(cfg.count, graph["vertices"]))
            if agg == "max":
                expected = np.zeros_like(accum)
                for i in range(cfg.count):
                    start, end = pointers[i], pointers[i + 1]
                    if end > start:
                        terms = (np.array(data[start:end])[:, None]
                                 * rows[np.array(indices[start:end])])
                        expected[i] = terms.max(axis=0)
            else:
                expected = matrix @ rows.astype(np.float64)
            assert np.array_equal(np.asarray(expected, dtype=np.int64), accum), agg
            products = gm.combine_products(memory, desc, aggregated)
            reference = np.matmul(aggregated.astype(np.int64), job["weights"].astype(np.int64))
            assert np.array_equal(products, reference)
    print("scipy: accumulators equal SciPy's CSR product (sum, mean) and a NumPy max; "
          "products equal NumPy matmul")


def check_errors():
    with tempfile.TemporaryDirectory() as folder:
        base = small_case("aggregate_first", "sum", True, False, False, False, False, 9)
        # Invalid fields end with error 7 from the command unit
        for fields in ({"d_in": 8}, {"d_out": 1040}, {"sample_limit": 0},
                       {"sample_limit": 33}, {"sample_limit": 63}, {"threshold": 33},
                       {"dst_count": 0}, {"vertex_count": (1 << 24) + 1}, {"feat_stride": 32},
                       {"out_stride": 64 + 32}, {"weight_addr": 0x40000020},
                       {"row_ptr_addr": 0x40000002}, {"out_addr": 1 << 40},
                       {"dst_first": 0xFFFFFFF0, "dst_count": 0x20}, {"flags": 6}):
            case = dict(base)
            case["jobs"] = {"a": dict(base["jobs"]["a"], fields=fields)}
            builder = CaseBuilder(case, folder)
            builder.build()
            outcome = builder.batches[0]["outcomes"][0]
            assert outcome["code"] == gm.ERR_DESCRIPTOR and outcome["client"] == 7, fields
            assert outcome["tiles"] == 0
        # Unused fields are not checked
        case = dict(base)
        case["jobs"] = {"a": dict(base["jobs"]["a"], unused_garbage=True)}
        builder = CaseBuilder(case, folder)
        builder.build()
        assert builder.batches[0]["outcomes"][0]["code"] == 0
        # Out-of-range sampled index, and one that is not sampled
        case = dict(base)
        case["graphs"] = {"g": {"kind": "degrees", "vertices": 40, "pattern": [12, 3]}}
        case["jobs"] = {"a": dict(base["jobs"]["a"], bad_index={"vertex": 10})}
        builder = CaseBuilder(case, folder)
        builder.build()
        outcome = builder.batches[0]["outcomes"][0]
        assert outcome["code"] == gm.ERR_INDEX and outcome["client"] == gm.CLIENT_EDGE
        case["jobs"] = {"a": dict(base["jobs"]["a"], bad_index={"vertex": 10, "sampled": False})}
        builder = CaseBuilder(case, folder)
        builder.build()
        assert builder.batches[0]["outcomes"][0]["code"] == 0
        # Decreasing row pointer
        case["jobs"] = {"a": dict(base["jobs"]["a"], bad_row_ptr={"vertex": 12})}
        builder = CaseBuilder(case, folder)
        builder.build()
        outcome = builder.batches[0]["outcomes"][0]
        fields = builder.jobs["a"]["fields"]
        assert outcome["code"] == gm.ERR_ROW_PTR
        assert int(outcome["address"], 16) == fields["row_ptr_addr"] + 4 * 12
    print("errors: invalid fields, unused fields, bad index and decreasing row pointer")


def check_fault_rules():
    """Outputs of failing jobs: unchanged, complete or unknown by tile as the rules say."""
    case = {
        "name": "faults", "seed": 31,
        "graphs": {"g": {"kind": "uniform", "vertices": 320, "avg_degree": 3, "window": 16}},
        "features": {"x": {"graph": "g", "d": 1024}},
        "jobs": {"a": {"graph": "g", "features": "x", "d_out": 32, "sample_limit": 4,
                       "dst": [10, 300]}},
        "steps": [{"op": "submit", "jobs": ["a"]}, {"op": "wait"}],
    }
    builder = CaseBuilder(case, None)
    for name, spec in case["graphs"].items():
        builder.build_graph(name, spec)
    builder.build_features("x", case["features"]["x"])
    builder.build_job("a", case["jobs"]["a"])
    plan, _ = builder.plan()
    _, slot, addr = plan[0][0]
    fields = builder.jobs["a"]["fields"]
    clean = builder.memory.copy()
    good = gm.GnaModel(clean).run(addr, slot)
    assert good.code == 0 and good.tiles == 3
    assert (good.array_tiles, good.array_exact, good.mac_cycles) == (10, True, 10 * 1024)
    desc = gm.GnaModel(builder.memory).fetch(addr)
    passes, results, scratch = gm.GnaModel(builder.memory).compute(desc)
    reads, writes = gm.job_accesses(scratch, desc, addr, passes, [r[1] for r in results])
    cfg = passes[0]

    def rows_state(memory, tile):
        low, high = cfg.tile_range(tile)
        states = set()
        for v in range(low, high):
            row = fields["out_addr"] + v * fields["out_stride"]
            region = memory.region_at(row)
            written = region.written[row - region.base:row - region.base + 32]
            unknown = region.unknown[row - region.base:row - region.base + 32]
            if unknown.all():
                states.add("unknown")
            elif written.all():
                same = np.array_equal(memory.read(row, 32), clean.read(row, 32))
                states.add("complete" if same else "wrong")
            elif not written.any():
                states.add("unchanged")
            else:
                states.add("mixed")
        return states

    def first(array, tile=None, kind="reads"):
        table = reads if kind == "reads" else writes
        for beat, accesses in sorted(table.items()):
            needs = [a for a in accesses if a.needed]
            if all(a.array == array for a in accesses) and needs and (
                    tile is None or min(a.tile for a in needs) == tile):
                return beat
        raise AssertionError("no beat of %s in tile %s" % (array, tile))

    # Feature read error first needed in tile 1
    memory = builder.memory.copy()
    beat = first("feature", 1)
    outcome = gm.GnaModel(memory).run(addr, slot, [gm.Fault("rd", beat, beat, 2)])
    assert (outcome.code, outcome.client, outcome.address) == (1, 2, beat)
    assert outcome.tiles is None
    assert [rows_state(memory, t) for t in range(3)] == [{"unknown"}, {"unchanged"}, {"unchanged"}]
    assert (outcome.array_tiles, outcome.array_exact) == (4, False)

    # Weight read error: the first tile may be partly written, later ones never
    memory = builder.memory.copy()
    beat = first("weight")
    outcome = gm.GnaModel(memory).run(addr, slot, [gm.Fault("rd", beat, beat, 3)])
    assert (outcome.code, outcome.client, outcome.tiles) == (2, 3, 0)
    assert [rows_state(memory, t) for t in range(3)] == [{"unknown"}, {"unchanged"}, {"unchanged"}]
    assert (outcome.array_tiles, outcome.array_exact) == (10, False)

    # Write error on a row of tile 1: earlier tiles complete, the rest unknown
    memory = builder.memory.copy()
    beat = first("out_row", 1, "writes")
    outcome = gm.GnaModel(memory).run(addr, slot, [gm.Fault("wr", beat, beat, 2)])
    assert (outcome.code, outcome.client, outcome.address) == (3, 4, beat)
    assert [rows_state(memory, t) for t in range(3)] == [{"complete"}, {"unknown"}, {"unknown"}]
    assert (outcome.array_tiles, outcome.array_exact) == (10, False)
    assert outcome.tiles is None

    # Write error on a row of the last tile: the tiles before it count, the failing one not
    memory = builder.memory.copy()
    beat = first("out_row", 2, "writes")
    outcome = gm.GnaModel(memory).run(addr, slot, [gm.Fault("wr", beat, beat, 2)])
    assert (outcome.code, outcome.client, outcome.address, outcome.tiles) == (3, 4, beat, 2)
    assert [rows_state(memory, t) for t in range(3)] == [{"complete"}, {"complete"},
                                                         {"unknown"}]
    assert memory.read_u32(addr + 0xE4) == 2

    # Status write error: outputs complete, no record
    memory = builder.memory.copy()
    outcome = gm.GnaModel(memory).run(addr, slot, [gm.Fault("wr", addr + 0xC0, addr + 0xC0, 3)])
    assert (outcome.code, outcome.client, outcome.address) == (4, 5, addr + 0xC0)
    assert not outcome.status_written
    assert [rows_state(memory, t) for t in range(3)] == [{"complete"}] * 3
    assert not memory.region_at(addr).written.any()
    assert (outcome.array_tiles, outcome.array_exact) == (10, True)

    # Host abort: every tile of the pass may have been started
    outcome = gm.GnaModel(builder.memory.copy()).run(addr, slot, abort=gm.PASS_MAIN)
    assert (outcome.code, outcome.array_tiles, outcome.array_exact) == (8, 10, False)

    # Read and write errors in one cycle: the read error is kept, the write error ignored
    memory = builder.memory.copy()
    read_beat = first("feature", 2)
    write_beat = first("out_row", 1, "writes")
    pair = [gm.Fault("rd", read_beat, read_beat, 3, paired=True),
            gm.Fault("wr", write_beat, write_beat, 2, paired=True)]
    outcome = gm.GnaModel(memory).run(addr, slot, pair)
    assert (outcome.code, outcome.client, outcome.address) == (2, 2, read_beat)
    assert outcome.status_written and outcome.tiles is None
    assert [rows_state(memory, t) for t in range(3)] == [{"unknown"}, {"unknown"},
                                                         {"unchanged"}]
    assert (outcome.array_tiles, outcome.array_exact) == (8, False)

    # Two errors left to timing, or a pair the block cannot issue, are refused
    later_write = first("out_row", 2, "writes")
    for faults in ([gm.Fault("rd", read_beat, read_beat, 3),
                    gm.Fault("wr", write_beat, write_beat, 2)],
                   [gm.Fault("rd", first("feature", 1), first("feature", 1), 3, paired=True),
                    gm.Fault("wr", later_write, later_write, 2, paired=True)]):
        try:
            gm.GnaModel(builder.memory.copy()).run(addr, slot, faults)
        except gm.Unpredictable:
            continue
        raise AssertionError("faults %s were not refused" % [hex(f.low) for f in faults])

    # Ranges that leave the outcome to timing are refused
    for fault in (gm.Fault("rd", addr + 0xC0, addr + 0xC0, 2),
                  gm.Fault("rd", first("feature", 1), first("feature", 1) + 64, 2)):
        try:
            gm.GnaModel(builder.memory.copy()).run(addr, slot, [fault])
        except gm.Unpredictable:
            continue
        raise AssertionError("fault %#x..%#x was not refused" % (fault.low, fault.high))
    check_bitmap_line_faults()
    print("faults: unchanged, complete and unknown tiles follow the error rules, a tile "
          "with a failing write is not counted, a read error wins over a write error of the "
          "same cycle, a bitmap line takes a write error only when one tile writes it")


def check_bitmap_line_faults():
    """Write errors on output bitmap lines: a line that a vertex of the pass opens and that
    one tile writes fails that tile, a line shared by two tiles or opened outside the pass is
    refused."""
    case = {
        "name": "bitmap_faults", "seed": 32,
        "graphs": {"g": {"kind": "uniform", "vertices": 320, "avg_degree": 3, "window": 16}},
        "features": {"x": {"graph": "g", "d": 1024}},
        "jobs": {"b": {"graph": "g", "features": "x", "d_out": 32, "sample_limit": 4,
                       "dst": [10, 300], "out_bitmap": True}},
        "steps": [{"op": "submit", "jobs": ["b"]}, {"op": "wait"}],
    }
    builder = CaseBuilder(case, None)
    builder.build_graph("g", case["graphs"]["g"])
    builder.build_features("x", case["features"]["x"])
    builder.build_job("b", case["jobs"]["b"])
    plan, _ = builder.plan()
    _, slot, addr = plan[0][0]
    cfg = gm.build_passes(gm.GnaModel(builder.memory).fetch(addr))[0]
    assert cfg.tiles == 3 and cfg.out_bitmap_addr % 64 == 0

    # Last line, vertices 296 to 299, in the last tile
    line = gm.floor_beat(cfg.out_bitmap_addr + 8 * 296)
    memory = builder.memory.copy()
    outcome = gm.GnaModel(memory).run(addr, slot, [gm.Fault("wr", line, line, 2)])
    assert (outcome.code, outcome.client, outcome.address, outcome.tiles) == (3, 4, line, 2)
    assert memory.read_u32(addr + 0xE4) == 2

    # Lines across tiles 0 and 1, and the line that vertex 8 opens before the pass
    for vertex in (136, 8):
        line = gm.floor_beat(cfg.out_bitmap_addr + 8 * vertex)
        try:
            gm.GnaModel(builder.memory.copy()).run(addr, slot, [gm.Fault("wr", line, line, 2)])
        except gm.Unpredictable:
            continue
        raise AssertionError("bitmap line of vertex %d was not refused" % vertex)


def check_array_tiles():
    """32x32 tiles of the array-enable limit: partial groups and column blocks count whole,
    and only the transform pass of a combine-first job passes through the array."""
    with tempfile.TemporaryDirectory() as folder:
        for order, d_out, d_in, tiles in (("aggregate_first", 48, 80, 2),
                                          ("aggregate_first", 16, 4096, 1),
                                          ("combine_first", 48, 80, 4),
                                          ("combine_first", 96, 1024, 6)):
            case = small_case(order, "sum", True, False, False, False, False, 40,
                              d=d_in, d_out=d_out)
            builder = CaseBuilder(case, folder)
            builder.build()
            batch = builder.batches[0]
            assert (batch["array_tiles"], batch["array_exact"]) == (tiles, True), (order, d_out)
            assert batch["mac_cycles"] == d_in * tiles

            # Stopped in either pass, the whole transform pass counts
            if order != "combine_first":
                continue
            builder = CaseBuilder(case, folder)
            builder.build_graph("g", case["graphs"]["g"])
            builder.build_features("x", case["features"]["x"])
            builder.build_job("a", case["jobs"]["a"])
            plan, _ = builder.plan()
            _, slot, addr = plan[0][0]
            for during in (gm.PASS_TRANSFORM, gm.PASS_AGGREGATE):
                outcome = gm.GnaModel(builder.memory.copy()).run(addr, slot, abort=during)
                assert (outcome.array_tiles, outcome.array_exact) == (tiles, False)
                assert outcome.mac_cycles == d_in * tiles
    print("array tiles: vertex groups times column blocks, partial ones whole, the "
          "transform pass only")


def main():
    check_helpers()
    check_sampler()
    check_against_scipy()
    check_jobs_against_reference()
    check_errors()
    check_fault_rules()
    check_array_tiles()
    print("model self-checks passed")


if __name__ == "__main__":
    main()
