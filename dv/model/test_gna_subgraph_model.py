#!/usr/bin/env python3
# Self-checks of the subgraph engine model

import os
import random
import re
import sys
import time

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)

import gna_model as gm  # noqa: E402
import gna_subgraph_model as sm  # noqa: E402

PAD = 0xA5
RING_BASE = 0x1000
SEED_LIST = 0x10000
ROW_PTR = 0x100000
COL_IDX = 0x400000
EDGE_WEIGHT = 0x800000
SEED_MAP = 0x1000000
VERTEX_LIST = 0x1100000
FAR_ROW_PTR = 0x10_0000_0000
FANOUTS = [1, 3, 10, 25, 32, 2, 4, 8, 16, 5, 7, 17, 31]
VARIANTS = ["plain", "exact", "vertex_over", "edge_over", "bad_index", "bad_seed",
            "bad_row_ptr", "plain"]


def hop_addresses(h):
    base = 0x2000000 + 0x1000000 * h
    return base, base + 0x400000, base + 0x800000


# Naive reference, a dictionary walk with the sampling rule and no table

def naive_hash(v, s, seed):
    def rotr(a, n):
        return ((a >> n) | (a << (32 - n))) & 0xFFFFFFFF

    def rotl(a, n):
        return ((a << n) | (a >> (32 - n))) & 0xFFFFFFFF

    x = v & 0xFFFFFFFF
    y = (seed ^ (s << 27)) & 0xFFFFFFFF
    for c in (0x9E3779B9, 0x7F4A7C15, 0xF39CC060, 0x5CEDC834):
        x = (rotr(x, 8) + y) & 0xFFFFFFFF
        x ^= c
        y = rotl(y, 3) ^ x
    return y


def naive_positions(v, start, degree, fanout, seed):
    if degree <= fanout:
        return [start + i for i in range(degree)]
    positions = []
    for s in range(fanout):
        low = (s * degree) // fanout
        width = ((s + 1) * degree) // fanout - low
        positions.append(start + low + (naive_hash(v, s, seed) * width) // (1 << 32))
    return positions


def shift_positions(v, start, degree, limit, seed):
    """The GNN engine's rule, for a limit that is a power of two."""
    if degree <= limit:
        return list(range(start, start + degree))
    k = {1: 0, 2: 1, 4: 2, 8: 3, 16: 4, 32: 5}[limit]
    out = []
    for s in range(limit):
        low = (s * degree) >> k
        high = ((s + 1) * degree) >> k
        out.append(start + low + ((naive_hash(v, s, seed) * (high - low)) >> 32))
    return out


def naive_batch(graph, spec):
    """Outputs, error and counters of a batch, from the rules read one by one."""
    rp, col, weight = graph["rp"], graph["col"], graph["weight"]
    seeds, capacity, count = spec["seeds"], spec["capacity"], spec["vertex_count"]
    local = {}
    order = []
    result = {"seed_map": [], "order": order, "hops": [], "error": None, "lookups": 0,
              "walk_lines": (len(seeds) + 15) // 16, "fetch_lines": 0, "counts": [],
              "entries": []}

    def stop(code, client, hop, address):
        result["error"] = (code, client, hop, address)
        return result

    for i, g in enumerate(seeds):
        result["lookups"] += 1
        if g >= count:
            return stop(5, 1, 0, SEED_LIST + 4 * i)
        if g not in local:
            if len(order) == capacity:
                return stop(9, 3, 0, VERTEX_LIST + 4 * capacity)
            local[g] = len(order)
            order.append(g)
        result["seed_map"].append(local[g])
    result["counts"].append(len(order))

    for h, hop in enumerate(spec["hops"], start=1):
        out_col = hop_addresses(h)[1]
        rows, columns, weights = [0], [], []
        for v in list(order):
            result["walk_lines"] += 2 if v % 16 == 15 else 1
            start, end = rp.get(v, 0), rp.get(v + 1, 0)
            if end < start:
                return stop(6, 1, h, ROW_PTR + 4 * (v + 1))
            positions = naive_positions(v, start, end - start, hop["fanout"], hop["seed"])
            result["fetch_lines"] += len({e // 16 for e in positions})
            if spec["weights"]:
                result["fetch_lines"] += len({e // 64 for e in positions})
            for e in positions:
                result["lookups"] += 1
                u = col.get(e, 0)
                reasons = []
                if u >= count:
                    reasons.append((5, 2, COL_IDX + 4 * e))
                elif u not in local and len(order) == capacity:
                    reasons.append((9, 3, VERTEX_LIST + 4 * capacity))
                if len(columns) >= hop["capacity"]:
                    reasons.append((10, 3, out_col + 4 * hop["capacity"]))
                if reasons:
                    code, client, address = min(reasons)
                    return stop(code, client, h, address)
                result["entries"].append((h, len(columns), e, u not in local))
                if u not in local:
                    local[u] = len(order)
                    order.append(u)
                columns.append(local[u])
                weights.append(weight.get(e, 0))
            rows.append(len(columns))
        result["hops"].append({"rows": rows, "columns": columns, "weights": weights})
        result["counts"].append(len(order))
    return result


def expected_arrays(spec, naive):
    """(address, bytes) of every array written by a completed batch."""
    arrays = [(SEED_MAP, np.array(naive["seed_map"], "<u4").view(np.uint8)),
              (VERTEX_LIST, np.array(naive["order"], "<u4").view(np.uint8))]
    for h, hop in enumerate(naive["hops"], start=1):
        rows, cols, weights = hop_addresses(h)
        arrays.append((rows, np.array(hop["rows"], "<u4").view(np.uint8)))
        arrays.append((cols, np.array(hop["columns"], "<u4").view(np.uint8)))
        if spec["weights"]:
            arrays.append((weights, np.array(hop["weights"], np.uint8)))
    return [(a, d) for a, d in arrays if len(d)]


def capacity_ranges(spec):
    ranges = [(SEED_MAP, 4 * len(spec["seeds"])), (VERTEX_LIST, 4 * spec["capacity"])]
    for h, hop in enumerate(spec["hops"], start=1):
        rows, cols, weights = hop_addresses(h)
        ranges += [(rows, 4 * (spec["capacity"] + 1)), (cols, 4 * hop["capacity"])]
        if spec["weights"]:
            ranges.append((weights, hop["capacity"]))
    return ranges


# Memory image of one batch

def padded(length):
    return (length + 256 + 63) // 64 * 64


def build_memory(graph, spec, far_row_ptr=False):
    memory = gm.Memory()
    memory.add_region(RING_BASE, 4 * sm.DESC_BYTES)

    # Inputs
    seeds = np.array(spec["seeds"], "<u4").view(np.uint8)
    memory.add_region(SEED_LIST, padded(len(seeds)))
    memory.load(SEED_LIST, seeds)
    if not far_row_ptr:
        vertices = graph["vertices"]
        rp = np.array([graph["rp"].get(v, 0) for v in range(vertices + 1)], "<u4")
        memory.add_region(ROW_PTR, padded(4 * len(rp)))
        memory.load(ROW_PTR, rp.view(np.uint8))
    edges = max(graph["col"]) + 1 if graph["col"] else 1
    col = np.array([graph["col"].get(e, 0) for e in range(edges)], "<u4")
    memory.add_region(COL_IDX, padded(4 * edges))
    memory.load(COL_IDX, col.view(np.uint8))
    weight = np.array([graph["weight"].get(e, 0) for e in range(edges)], np.uint8)
    memory.add_region(EDGE_WEIGHT, padded(edges))
    memory.load(EDGE_WEIGHT, weight)

    # Outputs, filled with a pattern to show bytes left untouched
    for address, length in capacity_ranges(spec):
        memory.add_region(address, padded(length))
        memory.load(address, np.full(padded(length), PAD, np.uint8))
    return memory


def descriptor_of(spec):
    hops = []
    for h, hop in enumerate(spec["hops"], start=1):
        rows, cols, weights = hop_addresses(h)
        hops.append({"sample_seed": hop["seed"], "fanout": hop["fanout"],
                     "edge_capacity": hop["capacity"], "out_row_ptr_addr": rows,
                     "out_col_idx_addr": cols, "out_edge_weight_addr": weights})
    return sm.build_descriptor(
        len(hops), len(spec["seeds"]), spec["capacity"], spec["vertex_count"], SEED_LIST,
        spec.get("row_ptr_addr", ROW_PTR), COL_IDX, SEED_MAP, VERTEX_LIST, hops,
        edge_weight_en=spec["weights"], edge_weight_addr=EDGE_WEIGHT)


# Comparison

def written_bytes(memory):
    out = set()
    for region in memory.regions:
        for offset in np.flatnonzero(region.written):
            out.add(region.base + int(offset))
    return out


def compare(name, memory, outcome, spec, naive, stash=None):
    def fail(message):
        raise AssertionError("%s: %s" % (name, message))

    status = RING_BASE + sm.STATUS_OFFSET
    record = set(range(status, status + sm.STATUS_BYTES))
    got_error = (outcome.code, outcome.client, outcome.hop, outcome.address)
    if naive["error"] is not None:
        if got_error != naive["error"]:
            fail("error %s, naive %s" % (got_error, naive["error"]))
        word = memory.read_u32(status)
        expected = (1 << 31) | naive["error"][2] << 12 | naive["error"][1] << 8 | naive["error"][0]
        if word != expected | ((naive["error"][3] >> 32) & 0xFF) << 16:
            fail("status word %#x" % word)
        if memory.read_u32(status + 4) != naive["error"][3] & 0xFFFFFFFF:
            fail("status address")
        ranges = capacity_ranges(spec) + [(status, sm.STATUS_BYTES)]
        for region in memory.regions:
            allowed = np.zeros(len(region.data), dtype=bool)
            for address, length in ranges:
                low = max(address, region.base) - region.base
                high = min(address + length, region.end) - region.base
                if high > low:
                    allowed[low:high] = True
            stray = np.flatnonzero(region.written & ~allowed)
            if len(stray):
                fail("write past a capacity at %#x" % (region.base + int(stray[0])))
        return

    if got_error != (0, 0, 0, 0):
        fail("error %s, naive completes" % (got_error,))

    # Every array byte for byte, nothing else written
    expected = set(record)
    for address, data in expected_arrays(spec, naive):
        got = memory.read(address, len(data))
        if not np.array_equal(got, data):
            bad = int(np.flatnonzero(got != data)[0])
            fail("byte %#x is %#x, naive %#x" % (address + bad, got[bad], data[bad]))
        expected.update(range(address, address + len(data)))
        tail = memory.read(address + len(data), 64 - len(data) % 64)
        if len(data) % 64 and not (tail == PAD).all():
            fail("bytes past the array at %#x changed" % address)
    written = written_bytes(memory)
    if written != expected:
        extra = sorted(written - expected)
        missing = sorted(expected - written)
        fail("written bytes differ, extra %s missing %s" % (
            [hex(a) for a in extra[:3]], [hex(a) for a in missing[:3]]))

    # Status record, cycles excluded
    words = memory.read(status, 28).view("<u4")
    counts = naive["counts"] + [0] * (4 - len(naive["counts"]))
    edges = [len(hop["columns"]) for hop in naive["hops"]]
    edges += [0] * (3 - len(edges))
    want = [1 << 31, 0, counts[0] | counts[1] << 16, counts[2] | counts[3] << 16] + edges
    if list(words) != want:
        fail("status record %s" % [hex(int(w)) for w in words])
    region = memory.region_at(status)
    offset = status + 0x1C - region.base
    if not region.unknown[offset:offset + 4].all():
        fail("cycle count of the status record is predicted")

    # Counters
    beats = 1 + sum((len(d) + 63) // 64 for _, d in expected_arrays(spec, naive))
    want = {"LOOKUPS": naive["lookups"], "RD_BYTES_DESC": 128,
            "RD_BYTES_WALK": 64 * naive["walk_lines"],
            "RD_BYTES_FETCH": 64 * naive["fetch_lines"], "WR_BYTES": 64 * beats,
            "BATCHES": 1}
    for h in range(4):
        want["LOCAL_IDS_%d" % h] = counts[h] - (counts[h - 1] if 0 < h < len(naive["counts"])
                                                else 0)
    for h in range(1, 4):
        want["EDGES_%d" % h] = edges[h - 1]
    if stash is not None:
        want["STASH_INSERTS"] = stash
    for key, value in want.items():
        if outcome.counters[key] != value:
            fail("%s %d, naive %d" % (key, outcome.counters[key], value))


def run_model(memory, spec):
    raw = descriptor_of(spec)
    address = sm.write_ring_entry(memory, RING_BASE, 0, raw)
    return sm.SubgraphModel(memory).run(address, 0)


# Random graphs

def random_graph(rng, vertices, fanouts):
    rp = {0: 0}
    col = {}
    weight = {}
    top = max(fanouts)
    edge = 0
    for v in range(vertices):
        k = rng.choice(fanouts)
        degree = rng.choice([0, 0, 1, k - 1, k, k + 1, 3 * k + 7, top + 1, rng.randrange(60),
                             rng.randrange(200)])
        degree = max(degree, 0)
        for i in range(degree):
            roll = rng.random()
            if roll < 0.1:
                u = v
            elif roll < 0.2 and i:
                u = col[edge - 1 - rng.randrange(i)]
            else:
                u = rng.randrange(vertices)
            col[edge] = u
            weight[edge] = rng.randrange(256)
            edge += 1
        rp[v + 1] = edge
    return {"vertices": vertices, "rp": rp, "col": col, "weight": weight}


def random_spec(rng, graph, trial):
    vertices = graph["vertices"]
    pool = [rng.randrange(vertices) for _ in range(rng.randint(1, 8))]
    seeds = [rng.choice(pool) for _ in range(rng.randint(1, 12))]
    hops = []
    for h in range(1 + trial % 3):
        hops.append({"fanout": FANOUTS[(trial + h) % len(FANOUTS)],
                     "seed": rng.randrange(1 << 32), "capacity": sm.MAX_EDGES})
    return {"seeds": seeds, "capacity": sm.MAX_VERTICES, "vertex_count": vertices,
            "hops": hops, "weights": rng.random() < 0.5}


def apply_variant(rng, graph, spec, variant, naive):
    """Capacities or faults of a variant, from the generous run of the naive reference."""
    slack = rng.randrange(40)
    counts = naive["counts"]
    edges = [len(hop["columns"]) for hop in naive["hops"]]
    spec["capacity"] = counts[-1] + slack
    for hop, count in zip(spec["hops"], edges):
        hop["capacity"] = count + rng.randrange(40)
    if variant == "exact":
        spec["capacity"] = counts[-1]
        for hop, count in zip(spec["hops"], edges):
            hop["capacity"] = count
    elif variant == "vertex_over" and counts[-1] > 1:
        spec["capacity"] = counts[-1] - 1
    elif variant == "edge_over" and any(edges):
        h = rng.choice([i for i, count in enumerate(edges) if count])
        spec["hops"][h]["capacity"] = edges[h] - 1
    elif variant == "bad_index" and graph["col"]:
        e = rng.choice(list(graph["col"]))
        graph["col"][e] = graph["vertices"] + rng.randrange(1, 1 << 24)
    elif variant == "bad_seed":
        spec["seeds"][rng.randrange(len(spec["seeds"]))] = graph["vertices"] + rng.randrange(3)
    elif variant == "bad_row_ptr":
        v = rng.randrange(graph["vertices"])
        if graph["rp"][v] > 0:
            graph["rp"][v + 1] = graph["rp"][v] - 1 - rng.randrange(graph["rp"][v])


def check_random_batches(trials, seed):
    rng = random.Random(seed)
    tally = {}
    errors = {}
    started = time.time()
    for trial in range(trials):
        variant = VARIANTS[trial % len(VARIANTS)]
        fanouts = [FANOUTS[(trial + h) % len(FANOUTS)] for h in range(3)]
        graph = random_graph(rng, rng.randint(4, 90), fanouts)
        spec = random_spec(rng, graph, trial)
        apply_variant(rng, graph, spec, variant, naive_batch(graph, spec))
        naive = naive_batch(graph, spec)
        memory = build_memory(graph, spec)
        outcome = run_model(memory, spec)
        compare("trial %d (%s)" % (trial, variant), memory, outcome, spec, naive)
        if naive["error"] is None:
            check_full_graph(memory, spec, naive)
        tally[variant] = tally.get(variant, 0) + 1
        code = naive["error"][0] if naive["error"] else 0
        errors[code] = errors.get(code, 0) + 1
        if (trial + 1) % 100 == 0:
            print("  %d random batches match (%.1f s)" % (trial + 1, time.time() - started),
                  flush=True)
    print("random: %d batches match the naive reference, outcomes by code %s" % (
        trials, dict(sorted(errors.items()))))
    for code in (0, 5, 6, 9, 10):
        assert errors.get(code), "no random batch ended with code %d" % code


# Sampling against the GNN engine

def gnn_descriptor(spec, hop, vertices):
    raw = np.zeros(gm.DESC_BYTES, dtype=np.uint8)
    words = raw[:0x38].view("<u4")
    words[gm.FIELD_OFFSETS["FLAGS"] // 4] = 0x10 if spec["weights"] else 0
    words[gm.FIELD_OFFSETS["DIMS"] // 4] = 16 | 16 << 16
    words[gm.FIELD_OFFSETS["VERTEX_COUNT"] // 4] = vertices
    words[gm.FIELD_OFFSETS["DST_COUNT"] // 4] = vertices
    words[gm.FIELD_OFFSETS["SAMPLE"] // 4] = hop["fanout"]
    words[gm.FIELD_OFFSETS["SEED"] // 4] = hop["seed"]
    for name, value in (("ROW_PTR_ADDR", ROW_PTR), ("COL_IDX_ADDR", COL_IDX),
                        ("EDGE_WEIGHT_ADDR", EDGE_WEIGHT)):
        offset = gm.ADDRESS_OFFSETS[name]
        raw[offset:offset + 8] = np.frombuffer(np.uint64(value).tobytes(), np.uint8)
    return gm.Descriptor(raw)


def check_full_graph(memory, spec, naive):
    """Each hop's neighbourhoods in global IDs equal the full-graph layer that uses it."""
    order = naive["order"]
    for h, hop in enumerate(spec["hops"], start=1):
        if hop["fanout"] not in (1, 2, 4, 8, 16, 32):
            continue
        desc = gnn_descriptor(spec, hop, spec["vertex_count"])
        cfg = gm.build_passes(desc)[0]
        sampled = gm.sample_pass(memory, desc, cfg)
        rows_addr, cols_addr, weights_addr = hop_addresses(h)
        count = naive["counts"][h - 1]
        rows = memory.read_words(rows_addr, count + 1, "<u4")
        cols = memory.read_words(cols_addr, int(rows[-1]), "<u4") if rows[-1] else []
        for i in range(count):
            v = order[i]
            mine = [order[int(c)] for c in cols[int(rows[i]):int(rows[i + 1])]]
            if mine != sampled.sources[v]:
                raise AssertionError("hop %d vertex %d: %s, full graph %s" % (
                    h, v, mine, sampled.sources[v]))
            if spec["weights"] and rows[i + 1] > rows[i]:
                mine = list(memory.read(weights_addr + int(rows[i]),
                                        int(rows[i + 1] - rows[i])).view(np.int8))
                full = [c // 128 for c in sampled.coefficients[v]]
                assert mine == full, ("weights", h, v)


def check_sampler():
    rng = random.Random(11)
    checked = 0
    for limit in range(1, 33):
        for _ in range(60):
            degree = rng.choice([0, limit, limit + 1, 2 * limit - 1, 33 * limit + 5,
                                 rng.randrange(5000), rng.randrange(1 << 32)])
            start = rng.randrange(1 << 31)
            v, seed = rng.randrange(1 << 24), rng.randrange(1 << 32)
            want = naive_positions(v, start, degree, limit, seed)
            assert gm.sample_positions(v, start, degree, limit, seed) == want, (limit, degree)
            if limit & (limit - 1) == 0:
                assert shift_positions(v, start, degree, limit, seed) == want, (limit, degree)
            if degree > limit:
                bounds = [s * degree // limit for s in range(limit + 1)]
                for s, e in enumerate(want):
                    assert bounds[s] <= e - start < bounds[s + 1], (limit, degree, s)
            checked += 1
    print("sampler: %d cases of limits 1 to 32 match the naive rule, powers of two also "
          "the shift rule" % checked)


# Table overflow

def b0(g):
    return (g * 0x9E3779 % (1 << 24)) >> 14


def b1(g):
    return (g * 0x6A09E7 % (1 << 24)) >> 14


def overflow_keys(avoid):
    """128 keys that fill four buckets of each sub-table, then 17 more of those buckets.

    The keys are ordered with a count of each bucket so that no key meets two full
    buckets before all eight are full.
    """
    keys = np.arange(1 << 24, dtype=np.uint32)
    first = (keys * np.uint32(0x9E3779) & np.uint32(0xFFFFFF)) >> np.uint32(14)
    second = (keys * np.uint32(0x6A09E7) & np.uint32(0xFFFFFF)) >> np.uint32(14)
    low = [b for b in range(1024) if b not in {b0(g) for g in avoid}][:4]
    inside = np.isin(first, low)
    high = np.bincount(second[inside], minlength=1024)
    for g in avoid:
        high[b1(g)] = 0
    high = list(np.argsort(-high, kind="stable")[:4])
    pool = [int(g) for g in keys[inside & np.isin(second, high)] if int(g) not in avoid]
    assert len(pool) >= 145, "only %d keys of the chosen buckets" % len(pool)
    rng = random.Random(3)
    rng.shuffle(pool)

    counts = {}
    filled = []
    while len(filled) < 128:
        best = None
        for g in pool:
            a, b = counts.get((0, b0(g)), 0), counts.get((1, b1(g)), 0)
            if a < 16 or b < 16:
                target = (0, b0(g)) if a <= b else (1, b1(g))
                level = min(a, b)
                if best is None or level < best[0]:
                    best = (level, g, target)
        assert best is not None, "key search stuck after %d keys" % len(filled)
        _, g, target = best
        counts[target] = counts.get(target, 0) + 1
        filled.append(g)
        pool.remove(g)
    assert sorted(counts.values()) == [16] * 8
    return filled, pool


def naive_stash(keys):
    """Stash inserts of keys looked up in order, and the index of the first overflow."""
    counts = {}
    stash = 0
    for i, g in enumerate(keys):
        a, b = counts.get((0, b0(g)), 0), counts.get((1, b1(g)), 0)
        if a < 16 or b < 16:
            target = (0, b0(g)) if a <= b else (1, b1(g))
            counts[target] = a + 1 if target[0] == 0 else b + 1
        elif stash < 16:
            stash += 1
        else:
            return stash, i
    return stash, None


def overflow_spec(seeds, hop_capacity, fanout=32):
    return {"seeds": seeds, "capacity": sm.MAX_VERTICES, "vertex_count": 1 << 24,
            "hops": [{"fanout": fanout, "seed": 0x1234567, "capacity": hop_capacity}],
            "weights": False, "row_ptr_addr": FAR_ROW_PTR}


def far_graph(row_ptr):
    return {"vertices": 1 << 24, "rp": row_ptr, "col": {}, "weight": {}}


def check_table_overflow():
    filled, pool = overflow_keys(avoid=[])
    extra = pool[:17]

    # Seeds only: the stash fills exactly, or overflows with the 145th seed
    for count in (144, 145):
        seeds = filled + extra[:count - 128]
        spec = overflow_spec(seeds, 0)
        graph = far_graph({})
        memory = build_memory(graph, spec, far_row_ptr=True)
        outcome = run_model(memory, spec)
        naive = naive_batch(graph, spec)
        if count == 144:
            compare("stash full from seeds", memory, outcome, spec, naive, stash=16)
        else:
            naive["error"] = (11, 3, 0, SEED_LIST + 4 * 144)
            compare("stash overflow from seeds", memory, outcome, spec, naive)

    # Column indices of one seed whose row pointers are the only ones in memory
    center = next(g for g in filled
                  if not any(0 < abs(g - other) < 40 for other in filled))
    for count in (16, 17):
        row_ptr = {center: 0, center + 1: count}
        col = {e: g for e, g in enumerate(extra[:count])}
        graph = {"vertices": 1 << 24, "rp": row_ptr, "col": col, "weight": {}}
        spec = overflow_spec(filled, 64)
        memory = build_memory(graph, spec, far_row_ptr=True)
        line = gm.floor_beat(FAR_ROW_PTR + 4 * center)
        memory.add_region(line, 128)
        memory.load(FAR_ROW_PTR + 4 * center, np.array([0, count], "<u4").view(np.uint8))
        outcome = run_model(memory, spec)
        naive = naive_batch(graph, spec)
        if count == 16:
            compare("stash full from column indices", memory, outcome, spec, naive, stash=16)
        else:
            naive["error"] = (11, 3, 1, COL_IDX + 4 * 16)
            compare("stash overflow from column indices", memory, outcome, spec, naive)

    # The same keys in random orders, where ties and early stash inserts matter
    rng = random.Random(5)
    outcomes = {}
    keys = filled + pool
    for trial in range(40):
        rng.shuffle(keys)
        seeds = keys[:rng.randint(90, 150)]
        stash, overflow = naive_stash(seeds)
        spec = overflow_spec(seeds, 0)
        graph = far_graph({})
        memory = build_memory(graph, spec, far_row_ptr=True)
        outcome = run_model(memory, spec)
        naive = naive_batch(graph, spec)
        if overflow is None:
            compare("random order %d" % trial, memory, outcome, spec, naive, stash=stash)
        else:
            naive["error"] = (11, 3, 0, SEED_LIST + 4 * overflow)
            compare("random order %d" % trial, memory, outcome, spec, naive)
        outcomes[overflow is None] = outcomes.get(overflow is None, 0) + 1
    assert len(outcomes) == 2, "random orders gave one kind of outcome only"
    print("table: 128 searched keys fill eight buckets, 16 more fill the stash and the "
          "17th overflows, from seeds and from column indices, and %d random orders of "
          "these keys match a count of each bucket (%d overflow)" % (
              sum(outcomes.values()), outcomes[False]))


def check_entry_errors():
    """An entry with several errors reports the lowest code."""
    rng = random.Random(8)
    done = set()
    for trial in range(200):
        graph = random_graph(rng, 60, [3, 10])
        spec = random_spec(rng, graph, trial)
        naive = naive_batch(graph, spec)
        new = [entry for entry in naive["entries"] if entry[3]]
        if naive["error"] is not None or not new:
            continue
        h, index, e, _ = new[-1]
        spec["capacity"] = naive["counts"][-1] - 1
        for hop, hop_naive in zip(spec["hops"], naive["hops"]):
            hop["capacity"] = len(hop_naive["columns"])
        spec["hops"][h - 1]["capacity"] = index
        for kind in ("vertex", "index"):
            if kind == "index":
                graph["col"][e] = spec["vertex_count"] + 7
            want = naive_batch(graph, spec)["error"]
            code = 9 if kind == "vertex" else 5
            assert want[0] == code, (kind, want)
            memory = build_memory(graph, spec)
            compare("entry errors %d (%s)" % (trial, kind), memory, run_model(memory, spec),
                    spec, naive_batch(graph, spec))
            done.add(kind)
        if len(done) == 2 and trial > 40:
            break
    assert done == {"vertex", "index"}
    print("entry errors: capacity and index errors on an entry past the edge capacity "
          "report codes 9 and 5")


# Descriptors, epochs and faults

def small_case(seed=21, hops=2, weights=True):
    rng = random.Random(seed)
    graph = random_graph(rng, 200, [4, 8])
    spec = {"seeds": [5, 9, 5, 77, 140], "capacity": sm.MAX_VERTICES, "vertex_count": 200,
            "hops": [{"fanout": 4 + 4 * (h % 2), "seed": rng.randrange(1 << 32),
                      "capacity": 4096} for h in range(hops)], "weights": weights}
    return graph, spec


def check_descriptors():
    graph, spec = small_case()
    raw = descriptor_of(spec)
    desc = sm.SubgraphDescriptor(raw)
    assert (desc.hops, desc.edge_weight_en, desc.seed_count) == (2, 1, 5)
    assert (desc.vertex_capacity, desc.vertex_count) == (sm.MAX_VERTICES, 200)
    assert (desc.seed_list_addr, desc.row_ptr_addr, desc.col_idx_addr) == (
        SEED_LIST, ROW_PTR, COL_IDX)
    assert (desc.seed_map_addr, desc.vertex_list_addr) == (SEED_MAP, VERTEX_LIST)
    assert [desc.hop[h].out_col_idx_addr for h in (1, 2)] == [hop_addresses(h)[1]
                                                              for h in (1, 2)]
    assert raw.view("<u4")[0x28 // 4] == 4 | 4096 << 8
    assert not raw[0x60:].any()

    # Counter offsets and limits as in the register header
    header = open(os.path.join(HERE, "..", "..", "sw", "gna_subgraph_regs.h")).read()
    defines = dict(re.findall(r"#define GNA_SUBGRAPH_(\w+)\s+(0x[0-9A-F]+|\d+)u", header))
    for name, offset in sm.COUNTER_OFFSETS.items():
        if name.startswith("LOCAL_IDS_"):
            want = 0x12C + 4 * int(name[-1])
        elif name.startswith("EDGES_"):
            want = 0x13C + 4 * (int(name[-1]) - 1)
        else:
            want = int(defines[name], 0)
        assert offset == want, name
    for name in ("MAX_VERTICES", "MAX_SEEDS", "MAX_HOPS", "MAX_FANOUT", "MAX_EDGES"):
        assert getattr(sm, name) == int(defines[name], 0), name
    assert int(defines["DESC_STATUS"], 0) == sm.STATUS_OFFSET

    # Invalid fields end with error 7 before any read, and take no epoch
    cases = [("hops", 0), ("seed_count", 0), ("seed_count", 4097), ("capacity", 0),
             ("capacity", 16385), ("vertex_count", 0), ("vertex_count", (1 << 24) + 1),
             ("fanout", 0), ("fanout", 33), ("edge_capacity", 524289)]
    for field, value in cases:
        raw = descriptor_of(spec).copy()
        words = raw.view("<u4")
        if field == "hops":
            words[0] = int(words[0]) & 0xFFFFFFFC
        elif field == "seed_count":
            words[1] = (int(words[1]) & 0xFFFFE000) | value
        elif field == "capacity":
            words[1] = (int(words[1]) & 0xFFFF) | value << 16
        elif field == "vertex_count":
            words[2] = value
        elif field == "fanout":
            words[0x3C // 4] = (int(words[0x3C // 4]) & 0xFFFFFFC0) | value
        else:
            words[0x3C // 4] = (int(words[0x3C // 4]) & 0xFF) | value << 8
        memory = build_memory(graph, spec)
        address = sm.write_ring_entry(memory, RING_BASE, 1, raw)
        model = sm.SubgraphModel(memory)
        outcome = model.run(address, 1)
        assert (outcome.code, outcome.client, outcome.hop, outcome.address) == (
            7, 7, 0, address), field
        assert model.epoch == 0 and outcome.status_written
        assert written_bytes(memory) == set(range(address + 0x60, address + 0x80)), field

    # Fields of hops above HOPS are ignored
    raw = descriptor_of(spec).copy()
    raw[0x4C:0x60] = 0xFF
    raw.view("<u4")[0] = (int(raw.view("<u4")[0]) & 0xFFFFFFFC) | 1
    memory = build_memory(graph, spec)
    outcome = sm.SubgraphModel(memory).run(sm.write_ring_entry(memory, RING_BASE, 0, raw))
    assert outcome.code == 0

    # Epochs run from 1 to 15 and wrap to 1
    memory = build_memory(graph, spec)
    model = sm.SubgraphModel(memory)
    address = sm.write_ring_entry(memory, RING_BASE, 0, descriptor_of(spec))
    epochs = [model.run(address).epoch for _ in range(16)]
    assert epochs == list(range(1, 16)) + [1], epochs
    print("descriptors: fields round trip, %d invalid fields give error 7, unused hops are "
          "ignored, epochs wrap after 15" % len(cases))


def expect(outcome, code, client, hop, address, written=True):
    got = (outcome.code, outcome.client, outcome.hop, outcome.address, outcome.status_written)
    assert got == (code, client, hop, address, written), (got, (code, client, hop, address))


def expect_refused(memory, address, **arguments):
    try:
        sm.SubgraphModel(memory).run(address, **arguments)
    except gm.Unpredictable:
        return
    raise AssertionError("outcome of %s was not refused" % arguments)


def check_faults():
    graph, spec = small_case(hops=1)
    naive = naive_batch(graph, spec)
    assert naive["error"] is None
    memory = build_memory(graph, spec)
    address = sm.write_ring_entry(memory, RING_BASE, 0, descriptor_of(spec))
    clean = memory.copy()

    def fresh():
        return clean.copy()

    # Descriptor fetch: no status record
    memory = fresh()
    outcome = sm.SubgraphModel(memory).run(address, faults=[sm.Fault("rd", address + 64,
                                                                      address + 64, 3)])
    expect(outcome, 2, 0, 0, address + 64, written=False)
    assert not written_bytes(memory)

    # Seed list line
    memory = fresh()
    outcome = sm.SubgraphModel(memory).run(address, faults=[sm.Fault("rd", SEED_LIST,
                                                                      SEED_LIST, 2)])
    expect(outcome, 1, 1, 0, SEED_LIST)

    # Column index line read by one hop only
    v = naive["order"][0]
    e = naive_positions(v, graph["rp"][v], graph["rp"][v + 1] - graph["rp"][v],
                        spec["hops"][0]["fanout"], spec["hops"][0]["seed"])[0]
    line = gm.floor_beat(COL_IDX + 4 * e)
    memory = fresh()
    outcome = sm.SubgraphModel(memory).run(address, faults=[sm.Fault("rd", line, line, 3)])
    expect(outcome, 2, 2, 1, line)

    # A line never read changes nothing
    memory = fresh()
    unread = COL_IDX + 64 * 1000
    outcome = sm.SubgraphModel(memory).run(address, faults=[sm.Fault("rd", unread, unread, 2)])
    expect(outcome, 0, 0, 0, 0)

    # Write error on the first burst of the column indices
    memory = fresh()
    out_col = hop_addresses(1)[1]
    outcome = sm.SubgraphModel(memory).run(address, faults=[sm.Fault("wr", out_col, out_col, 2)])
    expect(outcome, 3, 4, 1, out_col)
    if len(naive["order"]) > 16:
        expect_refused(fresh(), address, faults=[sm.Fault("wr", VERTEX_LIST + 64,
                                                          VERTEX_LIST + 64, 2)])

    # Status write: outputs complete, no record
    memory = fresh()
    beat = address + 0x40
    outcome = sm.SubgraphModel(memory).run(address, faults=[sm.Fault("wr", beat, beat, 3)])
    expect(outcome, 4, 5, 0, beat, written=False)
    for array, data in expected_arrays(spec, naive):
        assert np.array_equal(memory.read(array, len(data)), data)

    # Abort alone, and with a data error left to timing
    memory = fresh()
    expect(sm.SubgraphModel(memory).run(address, abort=True), 8, 6, 0, address)

    # Abort after a read or write error response: the response stays the first error
    memory = fresh()
    outcome = sm.SubgraphModel(memory).run(address, faults=[sm.Fault("rd", SEED_LIST,
                                                                      SEED_LIST, 3)],
                                           abort=sm.ABORT_AFTER_ERROR)
    expect(outcome, 2, 1, 0, SEED_LIST)
    memory = fresh()
    outcome = sm.SubgraphModel(memory).run(address, faults=[sm.Fault("wr", out_col, out_col, 2)],
                                           abort=sm.ABORT_AFTER_ERROR)
    expect(outcome, 3, 4, 1, out_col)
    expect_refused(fresh(), address, abort=sm.ABORT_AFTER_ERROR)

    # A data error late in the batch and a read fault on an earlier line
    bad = dict(graph)
    bad["col"] = dict(graph["col"])
    v = naive["order"][naive["counts"][0] - 1]
    start, degree = graph["rp"][v], graph["rp"][v + 1] - graph["rp"][v]
    positions = naive_positions(v, start, degree, spec["hops"][0]["fanout"],
                                spec["hops"][0]["seed"])
    assert positions, "last frontier vertex has no edges"
    bad["col"][positions[-1]] = 5000
    memory = build_memory(bad, spec)
    sm.write_ring_entry(memory, RING_BASE, 0, descriptor_of(spec))
    data_error = naive_batch(bad, spec)["error"]
    assert data_error == (5, 2, 1, COL_IDX + 4 * positions[-1])
    outcome = sm.SubgraphModel(memory.copy()).run(address)
    expect(outcome, *data_error)
    outcome = sm.SubgraphModel(memory.copy()).run(address, faults=[
        sm.Fault("rd", SEED_LIST, SEED_LIST, 2)])
    expect(outcome, 1, 1, 0, SEED_LIST)
    expect_refused(memory.copy(), address, abort=True)
    expect_refused(memory.copy(), address, faults=[sm.Fault("wr", out_col, out_col, 2)])
    print("faults: descriptor, seed list, column index, write burst and status errors, "
          "abort alone and after a read or write error response, and a read error ahead of "
          "a data error")


def main():
    started = time.time()
    check_sampler()
    check_descriptors()
    check_faults()
    check_table_overflow()
    check_entry_errors()
    check_random_batches(int(os.environ.get("SUBGRAPH_TRIALS", "1500")), 17)
    print("subgraph model self-checks passed (%.1f s)" % (time.time() - started))


if __name__ == "__main__":
    try:
        main()
    except AssertionError as error:
        print("FAIL: %s" % error)
        sys.exit(1)
