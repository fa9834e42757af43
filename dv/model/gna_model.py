# Andalusite-GNN reference model

import bisect

import numpy as np

BEAT = 64
DESC_BYTES = 256
STATUS_OFFSET = 0xE0
STATUS_BYTES = 32
MAX_VERTEX_COUNT = 1 << 24

ERR_NONE = 0
ERR_RD_SLVERR = 1
ERR_RD_DECERR = 2
ERR_WR_SLVERR = 3
ERR_WR_DECERR = 4
ERR_INDEX = 5
ERR_ROW_PTR = 6
ERR_DESCRIPTOR = 7
ERR_ABORT = 8

CLIENT_DESC = 0
CLIENT_EDGE = 1
CLIENT_GATHER = 2
CLIENT_WEIGHT = 3
CLIENT_WRITE = 4
CLIENT_STATUS = 5
CLIENT_HOST = 6
CLIENT_CMD = 7

RESP_SLVERR = 2
RESP_DECERR = 3

AGG_SUM = 0
AGG_MEAN = 1
AGG_MAX = 2

PASS_NONE = 0
PASS_MAIN = 1
PASS_TRANSFORM = 2
PASS_AGGREGATE = 3

HASH_C = (0x9E3779B9, 0x7F4A7C15, 0xF39CC060, 0x5CEDC834)
MASK32 = 0xFFFFFFFF

# Reciprocals of the mean, index 0 unused
RECIP = [0] + [(131072 + m) // (2 * m) for m in range(1, 33)]

# Byte ranges of the status record that a test cannot predict
STATUS_CYCLE_BYTES = (0xF0, 0xF8)


class Unpredictable(Exception):
    """The outcome of a job depends on timing the specification leaves free."""


class UnknownRead(Exception):
    """A job reads bytes whose value is not known, for example after an error."""


# Integer helpers

def sat8(x):
    return np.clip(np.asarray(x, dtype=np.int64), -128, 127)


def rshift(x, s):
    x = np.atleast_1d(np.asarray(x, dtype=np.int64))
    s = np.broadcast_to(np.asarray(s, dtype=np.int64), x.shape)
    q = np.right_shift(x, s)
    r = x - np.left_shift(q, s)
    half = np.where(s > 0, np.left_shift(np.int64(1), np.maximum(s - 1, 0)), 0)
    up = (s > 0) & ((r > half) | ((r == half) & ((q & 1) == 1)))
    return q + up.astype(np.int64)


def requant(x, scale, shift):
    return rshift(np.asarray(x, dtype=np.int64) * np.asarray(scale, dtype=np.int64), shift)


def wrap32(x):
    x = np.asarray(x, dtype=np.int64)
    return ((x + (1 << 31)) & MASK32) - (1 << 31)


def padded(length):
    return (length + BEAT - 1) // BEAT * BEAT


def blocks_of(features):
    return (features + BEAT - 1) // BEAT


def tile_vertices(blocks):
    return max(32, 32 * (2048 // (32 * blocks)))


def tiles_of(count, blocks):
    per_tile = tile_vertices(blocks)
    return (count + per_tile - 1) // per_tile


def column_blocks(d_out):
    return (d_out + 31) // 32


def array_tiles(desc, cfg, tiles=None):
    """32x32 tiles of the array in a pass, or in its first tiles: every vertex group of up
    to 32 rows once for each column block, partial groups and blocks included. The
    aggregate pass of a combine-first job bypasses the array."""
    if cfg.combine == "bypass":
        return 0
    count = cfg.count if tiles is None else min(cfg.count, tiles * cfg.tile)
    return (count + 31) // 32 * column_blocks(desc.d_out)


def floor_beat(addr):
    return addr - addr % BEAT


# Sampler

def arx_hash(v, s, seed):
    v = np.asarray(v, dtype=np.uint64)
    s = np.asarray(s, dtype=np.uint64)
    mask = np.uint64(MASK32)
    x = v & mask
    y = (np.uint64(seed & MASK32) ^ (s << np.uint64(27))) & mask
    for r in range(4):
        x = (((x >> np.uint64(8)) | (x << np.uint64(24))) & mask)
        x = (x + y) & mask
        x = x ^ np.uint64(HASH_C[r])
        y = (((y << np.uint64(3)) | (y >> np.uint64(29))) & mask) ^ x
    return y


def sample_positions(v, start, degree, limit, seed):
    """Edge positions sampled for vertex v, in stratum order, for any limit from 1 to 32.

    The stratum bounds are exact integer quotients, which for a power of two equal the
    shifts of the GNN engine.
    """
    if degree <= limit:
        return list(range(start, start + degree))
    strata = np.arange(limit, dtype=np.uint64)
    hashes = arx_hash(np.full(limit, v, dtype=np.uint64), strata, seed)
    result = []
    for s in range(limit):
        lo = s * degree // limit
        hi = (s + 1) * degree // limit
        result.append(start + lo + ((int(hashes[s]) * (hi - lo)) >> 32))
    return result


# Memory

class Region:
    def __init__(self, base, size):
        self.base = base
        self.data = np.zeros(size, dtype=np.uint8)
        self.written = np.zeros(size, dtype=bool)
        self.unknown = np.zeros(size, dtype=bool)

    @property
    def end(self):
        return self.base + len(self.data)

    def copy(self):
        other = Region(self.base, 0)
        other.data = self.data.copy()
        other.written = self.written.copy()
        other.unknown = self.unknown.copy()
        return other


class Memory:
    """Sparse byte memory made of 64-byte aligned regions; bytes elsewhere read zero."""

    def __init__(self):
        self.regions = []
        self.bases = []

    def add_region(self, base, size):
        if base % BEAT or size % BEAT or size <= 0:
            raise ValueError("region %#x+%#x not beat aligned" % (base, size))
        index = bisect.bisect_right(self.bases, base)
        if index > 0 and self.regions[index - 1].end > base:
            raise ValueError("region %#x overlaps" % base)
        if index < len(self.regions) and self.regions[index].base < base + size:
            raise ValueError("region %#x overlaps" % base)
        region = Region(base, size)
        self.regions.insert(index, region)
        self.bases.insert(index, base)
        return region

    def copy(self):
        other = Memory()
        other.regions = [region.copy() for region in self.regions]
        other.bases = list(self.bases)
        return other

    def region_at(self, addr):
        index = bisect.bisect_right(self.bases, addr) - 1
        if index >= 0 and addr < self.regions[index].end:
            return self.regions[index]
        return None

    def _pieces(self, addr, length):
        """Yield (region or None, offset, piece_start, piece_length) covering a range."""
        pos = addr
        end = addr + length
        while pos < end:
            region = self.region_at(pos)
            if region is not None:
                take = min(end, region.end) - pos
                yield region, pos - region.base, pos - addr, take
            else:
                index = bisect.bisect_right(self.bases, pos)
                next_base = self.bases[index] if index < len(self.bases) else end
                take = min(end, next_base) - pos
                yield None, 0, pos - addr, take
            pos += take

    def read(self, addr, length, check=True):
        out = np.zeros(length, dtype=np.uint8)
        for region, offset, start, take in self._pieces(addr, length):
            if region is None:
                continue
            if check and region.unknown[offset:offset + take].any():
                raise UnknownRead("read of unknown bytes at %#x" % (region.base + offset))
            out[start:start + take] = region.data[offset:offset + take]
        return out

    def write(self, addr, data):
        data = np.asarray(data, dtype=np.uint8)
        for region, offset, start, take in self._pieces(addr, len(data)):
            if region is None:
                raise ValueError("write outside every region at %#x" % (addr + start))
            region.data[offset:offset + take] = data[start:start + take]
            region.written[offset:offset + take] = True
            region.unknown[offset:offset + take] = False

    def forget(self, addr, length):
        """Mark bytes the block may or may not have written."""
        for region, offset, start, take in self._pieces(addr, length):
            if region is None:
                raise ValueError("unknown bytes outside every region at %#x" % (addr + start))
            region.written[offset:offset + take] = True
            region.unknown[offset:offset + take] = True

    def load(self, addr, data):
        """Write initial contents without marking them as written by the block."""
        data = np.asarray(data, dtype=np.uint8)
        for region, offset, start, take in self._pieces(addr, len(data)):
            if region is None:
                raise ValueError("load outside every region at %#x" % (addr + start))
            region.data[offset:offset + take] = data[start:start + take]

    def read_u32(self, addr):
        return int(self.read(addr, 4).view("<u4")[0])

    def read_u64(self, addr):
        return int(self.read(addr, 8).view("<u8")[0])

    def read_words(self, addr, count, dtype):
        size = np.dtype(dtype).itemsize
        return self.read(addr, count * size).view(dtype)

    def rows(self, addr, stride, rows, length, check=True):
        """Read `length` bytes of each row at addr + row * stride, as int8."""
        rows = np.asarray(rows, dtype=np.int64)
        out = np.zeros((len(rows), length), dtype=np.int8)
        if len(rows) == 0:
            return out
        low = addr + int(rows.min()) * stride
        high = addr + int(rows.max()) * stride + length
        region = self.region_at(low)
        if region is not None and high <= region.end and stride > 0 and addr >= region.base:
            start = addr - region.base
            count = int(rows.max()) + 1
            view = np.lib.stride_tricks.as_strided(
                region.data[start:], shape=(count, length), strides=(stride, 1),
                writeable=False)
            if check:
                unknown = np.lib.stride_tricks.as_strided(
                    region.unknown[start:], shape=(count, length), strides=(stride, 1),
                    writeable=False)
                if unknown[rows].any():
                    raise UnknownRead("row read of unknown bytes at %#x" % addr)
            out[:] = view[rows].view(np.int8)
            return out
        for i, row in enumerate(rows):
            out[i] = self.read(addr + int(row) * stride, length, check).view(np.int8)
        return out

    def beats(self):
        """Yield (address, data, written, unknown) for every beat of every region."""
        for region in self.regions:
            for offset in range(0, len(region.data), BEAT):
                yield (region.base + offset, region.data[offset:offset + BEAT],
                       region.written[offset:offset + BEAT], region.unknown[offset:offset + BEAT])


# Descriptor

FIELD_OFFSETS = {
    "FLAGS": 0x00, "DIMS": 0x04, "VERTEX_COUNT": 0x08, "DST_FIRST": 0x0C,
    "DST_COUNT": 0x10, "SRC_FIRST": 0x14, "SRC_COUNT": 0x18, "SAMPLE": 0x1C,
    "SEED": 0x20, "AGG_QUANT": 0x24, "FEAT_STRIDE": 0x28, "OUT_STRIDE": 0x2C,
    "INTER_STRIDE": 0x30,
}
ADDRESS_OFFSETS = {
    "ROW_PTR_ADDR": 0x38, "COL_IDX_ADDR": 0x40, "EDGE_WEIGHT_ADDR": 0x48,
    "FEAT_ADDR": 0x50, "FEAT_BITMAP_ADDR": 0x58, "WEIGHT_ADDR": 0x60,
    "BIAS_ADDR": 0x68, "SCALE_ADDR": 0x70, "OUT_ADDR": 0x78,
    "OUT_BITMAP_ADDR": 0x80, "INTER_ADDR": 0x88, "INTER_BITMAP_ADDR": 0x90,
}


class Descriptor:
    def __init__(self, raw):
        raw = np.asarray(raw, dtype=np.uint8)
        words = raw[:0x38].view("<u4")
        for name, offset in FIELD_OFFSETS.items():
            setattr(self, name.lower(), int(words[offset // 4]))
        for name, offset in ADDRESS_OFFSETS.items():
            setattr(self, name.lower(), int(raw[offset:offset + 8].view("<u8")[0]))
        flags = self.flags
        self.order = flags & 1
        self.agg_op = (flags >> 1) & 3
        self.self_en = (flags >> 3) & 1
        self.edge_weight_en = (flags >> 4) & 1
        self.skip_en = (flags >> 5) & 1
        self.relu_en = (flags >> 6) & 1
        self.concentrated_only = (flags >> 7) & 1
        self.out_bitmap_en = (flags >> 8) & 1
        self.d_in = self.dims & 0xFFFF
        self.d_out = self.dims >> 16
        self.sample_limit = self.sample & 0x3F
        self.threshold = (self.sample >> 8) & 0x3F
        self.self_factor = (self.sample >> 16) & 0xFF
        self.agg_scale = self.agg_quant & 0xFFFF
        self.agg_shift = (self.agg_quant >> 16) & 0x3F

    def is_invalid(self):
        combine_first = self.order == 1
        checks = [
            self.agg_op == 3,
            self.d_in % 16 != 0 or not 16 <= self.d_in <= 4096,
            self.d_out % 16 != 0 or not 16 <= self.d_out <= 1024,
            not 1 <= self.sample_limit <= 32,
            self.threshold > 32,
            self.dst_count == 0,
            self.vertex_count > MAX_VERTEX_COUNT,
            self.dst_first + self.dst_count > self.vertex_count,
            self.feat_stride % BEAT != 0,
            self.out_stride % BEAT != 0,
            self.feat_stride < padded(self.d_in),
            self.out_stride < padded(self.d_out),
        ]
        if combine_first:
            checks += [
                self.src_count == 0,
                self.src_first + self.src_count > self.vertex_count,
                self.inter_stride % BEAT != 0,
                self.inter_stride < padded(self.d_out),
            ]
        aligned_64 = ["feat_addr", "weight_addr", "bias_addr", "scale_addr", "out_addr"]
        aligned_4 = ["row_ptr_addr", "col_idx_addr"]
        aligned_8 = []
        used = ["row_ptr_addr", "col_idx_addr", "feat_addr", "weight_addr", "bias_addr",
                "scale_addr", "out_addr"]
        if combine_first:
            aligned_64.append("inter_addr")
            aligned_8.append("inter_bitmap_addr")
            used += ["inter_addr", "inter_bitmap_addr"]
        if self.edge_weight_en:
            used.append("edge_weight_addr")
        if self.skip_en:
            aligned_8.append("feat_bitmap_addr")
            used.append("feat_bitmap_addr")
        if self.out_bitmap_en:
            aligned_8.append("out_bitmap_addr")
            used.append("out_bitmap_addr")
        checks += [getattr(self, name) % 64 != 0 for name in aligned_64]
        checks += [getattr(self, name) % 4 != 0 for name in aligned_4]
        checks += [getattr(self, name) % 8 != 0 for name in aligned_8]
        checks += [getattr(self, name) >> 40 != 0 for name in used]
        return any(checks)


# Passes

class PassConfig:
    """One pass of a job, with the fields the specification gives it."""

    def __init__(self, kind, index, first, count, features):
        self.kind = kind
        self.index = index
        self.first = first
        self.count = count
        self.features = features
        self.blocks = blocks_of(features)
        self.tile = tile_vertices(self.blocks)
        self.tiles = tiles_of(count, self.blocks)

    def tile_of(self, vertex):
        return (vertex - self.first) // self.tile

    def tile_range(self, tile):
        low = self.first + tile * self.tile
        return low, min(self.first + self.count, low + self.tile)


def build_passes(desc):
    passes = []
    if desc.order == 0:
        main = PassConfig(PASS_MAIN, 0, desc.dst_first, desc.dst_count, desc.d_in)
        main.sampling = True
        main.agg_op = desc.agg_op
        main.self_en = desc.self_en
        main.self_factor = desc.self_factor
        main.edge_weight_en = desc.edge_weight_en
        main.agg_scale = desc.agg_scale
        main.agg_shift = desc.agg_shift
        main.feat_addr = desc.feat_addr
        main.feat_stride = desc.feat_stride
        main.bitmap_addr = desc.feat_bitmap_addr
        main.bias_in_simd = False
        main.combine = "array"
        main.out_addr = desc.out_addr
        main.out_stride = desc.out_stride
        main.out_bitmap_addr = desc.out_bitmap_addr if desc.out_bitmap_en else None
        main.out_features = desc.d_out
        passes.append(main)
        return passes
    transform = PassConfig(PASS_TRANSFORM, 0, desc.src_first, desc.src_count, desc.d_in)
    transform.sampling = False
    transform.agg_op = AGG_SUM
    transform.self_en = 1
    transform.self_factor = 128
    transform.edge_weight_en = 0
    transform.agg_scale = 1
    transform.agg_shift = 7
    transform.feat_addr = desc.feat_addr
    transform.feat_stride = desc.feat_stride
    transform.bitmap_addr = desc.feat_bitmap_addr
    transform.bias_in_simd = False
    transform.combine = "plain"
    transform.out_addr = desc.inter_addr
    transform.out_stride = desc.inter_stride
    transform.out_bitmap_addr = desc.inter_bitmap_addr
    transform.out_features = desc.d_out
    passes.append(transform)
    aggregate = PassConfig(PASS_AGGREGATE, 1, desc.dst_first, desc.dst_count, desc.d_out)
    aggregate.sampling = True
    aggregate.agg_op = desc.agg_op
    aggregate.self_en = desc.self_en
    aggregate.self_factor = desc.self_factor
    aggregate.edge_weight_en = desc.edge_weight_en
    aggregate.agg_scale = desc.agg_scale
    aggregate.agg_shift = desc.agg_shift
    aggregate.feat_addr = desc.inter_addr
    aggregate.feat_stride = desc.inter_stride
    aggregate.bitmap_addr = desc.inter_bitmap_addr
    aggregate.bias_in_simd = True
    aggregate.combine = "bypass"
    aggregate.out_addr = desc.out_addr
    aggregate.out_stride = desc.out_stride
    aggregate.out_bitmap_addr = desc.out_bitmap_addr if desc.out_bitmap_en else None
    aggregate.out_features = desc.d_out
    passes.append(aggregate)
    return passes


class Sampled:
    """Sampled edges of a pass: per destination, positions, sources and coefficients."""

    def __init__(self):
        self.positions = []
        self.sources = []
        self.coefficients = []
        self.errors = []
        self.row_ptr = None


def sample_pass(memory, desc, cfg):
    result = Sampled()
    vertices = range(cfg.first, cfg.first + cfg.count)
    if not cfg.sampling:
        for _ in vertices:
            result.positions.append([])
            result.sources.append([])
            result.coefficients.append([])
        return result
    row_ptr = memory.read_words(desc.row_ptr_addr + 4 * cfg.first, cfg.count + 1, "<u4")
    row_ptr = [int(value) for value in row_ptr]
    result.row_ptr = row_ptr
    for i in range(1, cfg.count + 1):
        if row_ptr[i] < row_ptr[i - 1]:
            result.errors.append((ERR_ROW_PTR, CLIENT_EDGE, desc.row_ptr_addr + 4 * (cfg.first + i),
                                  cfg.tile_of(cfg.first + i - 1)))
    for i, v in enumerate(vertices):
        start = row_ptr[i]
        degree = row_ptr[i + 1] - start
        if degree < 0:
            result.positions.append([])
            result.sources.append([])
            result.coefficients.append([])
            continue
        positions = sample_positions(v, start, degree, desc.sample_limit, desc.seed)
        sources = []
        coefficients = []
        for e in positions:
            u = memory.read_u32(desc.col_idx_addr + 4 * e)
            if u >= desc.vertex_count:
                result.errors.append((ERR_INDEX, CLIENT_EDGE, desc.col_idx_addr + 4 * e,
                                      cfg.tile_of(v)))
            sources.append(u)
            weight = 1
            if cfg.edge_weight_en:
                weight = int(memory.read(desc.edge_weight_addr + e, 1).view(np.int8)[0])
            coefficients.append(128 * weight)
        result.positions.append(positions)
        result.sources.append(sources)
        result.coefficients.append(coefficients)
    return result


def read_bitmaps(memory, addr, rows, blocks):
    """Bitmaps of the given rows as a (rows, blocks) bool array, bits above B ignored."""
    rows = np.asarray(rows, dtype=np.int64)
    out = np.zeros((len(rows), blocks), dtype=bool)
    for i, row in enumerate(rows):
        word = memory.read_u64(addr + 8 * int(row))
        for b in range(blocks):
            out[i, b] = (word >> b) & 1
    return out


def aggregate_pass(memory, desc, cfg, sampled, bias=None):
    """Accumulated terms (before the mean's reciprocal) and aggregated rows G of a pass."""
    count = cfg.count
    d = cfg.features
    needed = set()
    for sources in sampled.sources:
        needed.update(sources)
    if cfg.self_en:
        needed.update(range(cfg.first, cfg.first + count))
    needed = np.array(sorted(needed), dtype=np.int64)
    index_of = {int(u): i for i, u in enumerate(needed)}
    rows = memory.rows(cfg.feat_addr, cfg.feat_stride, needed, d).astype(np.int64)
    if desc.skip_en:
        bitmaps = read_bitmaps(memory, cfg.bitmap_addr, needed, cfg.blocks)
        lane_mask = np.repeat(bitmaps, BEAT, axis=1)[:, :d]
        rows = np.where(lane_mask, rows, 0)
    accum = np.zeros((count, d), dtype=np.int64)
    degrees = np.zeros(count, dtype=np.int64)
    for i in range(count):
        v = cfg.first + i
        sources = sampled.sources[i]
        coefficients = list(sampled.coefficients[i])
        n = len(sources)
        degrees[i] = n
        terms_rows = [index_of[int(u)] for u in sources]
        if cfg.self_en:
            factor = cfg.self_factor * max(n, 1) if cfg.agg_op == AGG_MEAN else cfg.self_factor
            terms_rows.append(index_of[v])
            coefficients.append(factor)
        if not terms_rows:
            continue
        terms = rows[terms_rows] * np.array(coefficients, dtype=np.int64)[:, None]
        if cfg.agg_op == AGG_MAX:
            accum[i] = terms.max(axis=0)
        else:
            accum[i] = terms.sum(axis=0)
    value = accum
    if cfg.agg_op == AGG_MEAN:
        recip = np.array([RECIP[max(int(n), 1)] for n in degrees], dtype=np.int64)
        value = rshift(accum * recip[:, None], 16).reshape(count, d)
    extra = np.zeros(d, dtype=np.int64) if bias is None else np.asarray(bias, dtype=np.int64)
    aggregated = sat8(requant(value, cfg.agg_scale, cfg.agg_shift).reshape(count, d) + extra)
    return accum, aggregated


def read_weights(memory, desc):
    """Weight matrix W as (D_IN, D_OUT) int8, from its column-block layout."""
    d_in = desc.d_in
    weights = np.zeros((d_in, desc.d_out), dtype=np.int8)
    for j in range(column_blocks(desc.d_out)):
        block = memory.read(desc.weight_addr + 32 * d_in * j, 32 * d_in).view(np.int8)
        block = block.reshape(d_in, 32)
        used = min(32, desc.d_out - 32 * j)
        weights[:, 32 * j:32 * j + used] = block[:, :used]
    return weights


def read_scales(memory, desc):
    words = memory.read_words(desc.scale_addr, desc.d_out, "<u4").astype(np.int64)
    return words & 0xFFFF, (words >> 16) & 0x3F


def read_bias(memory, desc):
    return memory.read_words(desc.bias_addr, desc.d_out, "<i4").astype(np.int64)


def matmul_exact(aggregated, weights):
    # Float products are exact here: every partial sum stays below 2^53.
    return np.rint(aggregated.astype(np.float64) @ weights.astype(np.float64)).astype(np.int64)


def combine_products(memory, desc, aggregated):
    """P = G W per column block of the stored weight layout."""
    products = np.zeros((len(aggregated), desc.d_out), dtype=np.int64)
    weights = read_weights(memory, desc)
    for j in range(column_blocks(desc.d_out)):
        columns = slice(32 * j, min(32 * (j + 1), desc.d_out))
        products[:, columns] = matmul_exact(aggregated, weights[:, columns])
    return products


def combine_pass(memory, desc, cfg, aggregated):
    if cfg.combine == "bypass":
        out = aggregated.copy()
        if desc.relu_en:
            out = np.maximum(out, 0)
        return out
    products = combine_products(memory, desc, aggregated)
    scale, shift = read_scales(memory, desc)
    if cfg.combine == "plain":
        return sat8(requant(products, scale[None, :], shift[None, :]).reshape(products.shape))
    bias = read_bias(memory, desc)
    out = sat8(requant(wrap32(products + bias[None, :]), scale[None, :], shift[None, :])
               .reshape(products.shape))
    if desc.relu_en:
        out = np.maximum(out, 0)
    return out


def output_bitmaps(out, features):
    words = []
    for row in out:
        word = 0
        for b in range(blocks_of(features)):
            if np.any(row[BEAT * b:BEAT * (b + 1)] != 0):
                word |= 1 << b
        words.append(word)
    return words


def write_pass(memory, cfg, out, tiles, forget=False):
    """Write (or mark unknown) the output rows and bitmaps of the given tiles."""
    words = output_bitmaps(out, cfg.out_features) if out is not None else None
    for tile in tiles:
        low, high = cfg.tile_range(tile)
        for v in range(low, high):
            row_addr = cfg.out_addr + v * cfg.out_stride
            if forget:
                memory.forget(row_addr, cfg.out_features)
                if cfg.out_bitmap_addr is not None:
                    memory.forget(cfg.out_bitmap_addr + 8 * v, 8)
                continue
            i = v - cfg.first
            memory.write(row_addr, out[i].astype(np.int8).view(np.uint8))
            if cfg.out_bitmap_addr is not None:
                word = np.array([words[i]], dtype="<u8").view(np.uint8)
                memory.write(cfg.out_bitmap_addr + 8 * v, word)


# Accesses used to predict injected errors

class Access:
    """One beat a job reads or writes: client, pass, tile, stage, and whether it must be read."""

    def __init__(self, client, pass_index, tile, stage, needed, array):
        self.client = client
        self.pass_index = pass_index
        self.tile = tile
        self.stage = stage
        self.needed = needed
        self.array = array


def _add(table, beat, access):
    table.setdefault(beat, []).append(access)


def job_accesses(memory, desc, desc_addr, passes, sampled_by_pass):
    """Read and write beats of a job, keyed by beat address."""
    reads = {}
    writes = {}
    for beat in range(3):
        _add(reads, desc_addr + BEAT * beat, Access(CLIENT_DESC, -1, 0, "fetch", True, "desc"))
    _add(reads, desc_addr + BEAT * 3, Access(CLIENT_DESC, -1, 0, "fetch", False, "desc"))
    for cfg in passes:
        p = cfg.index
        sampled = sampled_by_pass[p]
        if cfg.sampling and sampled.row_ptr is not None:
            for w in range(cfg.count + 1):
                users = [v for v in (cfg.first + w - 1, cfg.first + w)
                         if cfg.first <= v < cfg.first + cfg.count]
                tile = cfg.tile_of(min(users))
                _add(reads, floor_beat(desc.row_ptr_addr + 4 * (cfg.first + w)),
                     Access(CLIENT_EDGE, p, tile, "agg", True, "row_ptr"))
            starts = [x for x in sampled.row_ptr]
            low, high = min(starts), max(starts)
            for e in range(low, high):
                _add(reads, floor_beat(desc.col_idx_addr + 4 * e),
                     Access(CLIENT_EDGE, p, 0, "agg", False, "col_idx"))
                if cfg.edge_weight_en:
                    _add(reads, floor_beat(desc.edge_weight_addr + e),
                         Access(CLIENT_EDGE, p, 0, "agg", False, "edge_weight"))
            for i, positions in enumerate(sampled.positions):
                tile = cfg.tile_of(cfg.first + i)
                for e in positions:
                    _add(reads, floor_beat(desc.col_idx_addr + 4 * e),
                         Access(CLIENT_EDGE, p, tile, "agg", True, "col_idx"))
                    if cfg.edge_weight_en:
                        _add(reads, floor_beat(desc.edge_weight_addr + e),
                             Access(CLIENT_EDGE, p, tile, "agg", True, "edge_weight"))
        users = {}
        for i, sources in enumerate(sampled.sources):
            tile = cfg.tile_of(cfg.first + i)
            for u in sources:
                users[u] = min(users.get(u, tile), tile)
        self_users = {}
        for v in range(cfg.first, cfg.first + cfg.count):
            self_users[v] = cfg.tile_of(v)
            if cfg.self_en:
                users[v] = min(users.get(v, self_users[v]), self_users[v])
        if desc.skip_en:
            for v, tile in self_users.items():
                _add(reads, floor_beat(cfg.bitmap_addr + 8 * v),
                     Access(CLIENT_EDGE, p, tile, "agg", False, "bitmap"))
            for u, tile in users.items():
                _add(reads, floor_beat(cfg.bitmap_addr + 8 * u),
                     Access(CLIENT_EDGE, p, tile, "agg", True, "bitmap"))
        for u, tile in users.items():
            word = memory.read_u64(cfg.bitmap_addr + 8 * u) if desc.skip_en else None
            for b in range(cfg.blocks):
                if word is not None and not (word >> b) & 1:
                    continue
                _add(reads, cfg.feat_addr + u * cfg.feat_stride + BEAT * b,
                     Access(CLIENT_GATHER, p, tile, "agg", True, "feature"))
        if cfg.combine != "bypass":
            size = 32 * desc.d_in * column_blocks(desc.d_out)
            for offset in range(0, size, BEAT):
                _add(reads, desc.weight_addr + offset,
                     Access(CLIENT_WEIGHT, p, 0, "comb", True, "weight"))
            for offset in range(0, 4 * desc.d_out, BEAT):
                _add(reads, desc.scale_addr + offset,
                     Access(CLIENT_WEIGHT, p, 0, "comb", True, "scale"))
        if cfg.combine == "array":
            for offset in range(0, 4 * desc.d_out, BEAT):
                _add(reads, desc.bias_addr + offset,
                     Access(CLIENT_WEIGHT, p, 0, "comb", True, "bias"))
        if cfg.bias_in_simd:
            # The command unit may fetch the biases at any time before the pass needs them.
            for offset in range(0, 4 * desc.d_out, BEAT):
                _add(reads, desc.bias_addr + offset,
                     Access(CLIENT_DESC, 0, 0, "agg", False, "bias"))
                _add(reads, desc.bias_addr + offset,
                     Access(CLIENT_DESC, p, 0, "agg", True, "bias"))
        row_bytes = cfg.out_features
        for v in range(cfg.first, cfg.first + cfg.count):
            tile = cfg.tile_of(v)
            start = cfg.out_addr + v * cfg.out_stride
            isolated = (v == cfg.first or cfg.out_stride > padded(row_bytes))
            for offset in range(0, row_bytes, BEAT):
                burst_start = offset == 0 and isolated
                _add(writes, start + offset,
                     Access(CLIENT_WRITE, p, tile, "write", burst_start, "out_row"))
            if cfg.out_bitmap_addr is not None:
                # A bitmap line is a burst start when a vertex of this pass opens it and
                # every vertex of the pass in it shares one tile, so one tile writes it.
                line = floor_beat(cfg.out_bitmap_addr + 8 * v)
                first = max(cfg.first, -(-(line - cfg.out_bitmap_addr) // 8))
                last = min(cfg.first + cfg.count, (line + BEAT - cfg.out_bitmap_addr) // 8) - 1
                opens = cfg.out_bitmap_addr + 8 * first == line
                _add(writes, line,
                     Access(CLIENT_WRITE, p, tile, "write",
                            opens and cfg.tile_of(first) == cfg.tile_of(last), "out_bitmap"))
    return reads, writes


# Jobs

class Fault:
    """An injected AXI error: kind 'rd' or 'wr', inclusive byte range, response 2 or 3.

    A paired read fault and write fault reach the block in one cycle.
    """

    def __init__(self, kind, low, high, resp, paired=False):
        self.kind = kind
        self.low = low
        self.high = high
        self.resp = resp
        self.paired = paired

    def beats(self):
        return range(floor_beat(self.low), self.high + 1, BEAT)


class Outcome:
    def __init__(self, desc_addr, ring_index):
        self.desc_addr = desc_addr
        self.ring_index = ring_index
        self.code = ERR_NONE
        self.client = 0
        self.address = 0
        self.tiles = 0
        self.status_written = True
        self.array_tiles = 0
        self.array_exact = True
        self.mac_cycles = 0
        self.passes = []

    @property
    def error(self):
        return self.code != ERR_NONE

    def status_word(self):
        return (1 << 31) | (self.client << 8) | self.code


def _fault_error(fault, beat, accesses, passes):
    """Error caused by a fault on one beat, or Unpredictable."""
    clients = {a.client for a in accesses}
    if len(clients) != 1:
        raise Unpredictable("beat %#x is read by several clients" % beat)
    needs = [a for a in accesses if a.needed]
    if not needs:
        raise Unpredictable("beat %#x may or may not be read" % beat)
    client = clients.pop()
    if fault.kind == "rd":
        code = ERR_RD_SLVERR if fault.resp == RESP_SLVERR else ERR_RD_DECERR
    else:
        code = ERR_WR_SLVERR if fault.resp == RESP_SLVERR else ERR_WR_DECERR
    first_need = min(needs, key=lambda a: (a.pass_index, a.tile))
    first_any = min(a.pass_index for a in accesses)
    return {"code": code, "client": client, "address": beat, "pass": first_need.pass_index,
            "tile": first_need.tile, "stage": first_need.stage, "first_pass": first_any}


def _drop_paired_write(errors):
    """Errors left once a paired write error yields to the read error of its cycle.

    The read error of the cycle is reported first and the write error is a later error of
    the job. The read must be one the aggregation needs, and the write must belong to an
    earlier tile of the same pass, which the block can issue while that read is outstanding.
    """
    paired = [e for e in errors if e.get("fault") is not None and e["fault"].paired]
    if len(paired) < 2:
        return errors
    kinds = sorted(e["fault"].kind for e in paired)
    if kinds != ["rd", "wr"]:
        raise Unpredictable("paired faults need one read and one write error")
    read = [e for e in paired if e["fault"].kind == "rd"][0]
    write = [e for e in paired if e["fault"].kind == "wr"][0]
    if read["stage"] != "agg":
        raise Unpredictable("paired read error is not on a read of the aggregation")
    if write["pass"] != read["pass"] or write["tile"] >= read["tile"]:
        raise Unpredictable("paired write error is not in a tile before the read error")
    return [e for e in errors if e is not write]


class GnaModel:
    """Runs descriptors against a Memory the way the block would."""

    def __init__(self, memory):
        self.memory = memory

    def fetch(self, desc_addr):
        raw = np.zeros(DESC_BYTES, dtype=np.uint8)
        raw[:0x98] = self.memory.read(desc_addr, 0x98)
        return Descriptor(raw)

    def compute(self, desc):
        """Results of every pass, ignoring injected faults.

        Returns the passes, a list of (cfg, sampled, accum, out) that stops at the first
        pass with a data error, and the memory the later passes read (a scratch copy
        holding the transform pass output in a combine-first job).
        """
        passes = build_passes(desc)
        scratch = self.memory.copy() if len(passes) > 1 else self.memory
        results = []
        for cfg in passes:
            sampled = sample_pass(scratch, desc, cfg)
            if sampled.errors:
                results.append((cfg, sampled, None, None))
                break
            bias = read_bias(scratch, desc) if cfg.bias_in_simd else None
            accum, aggregated = aggregate_pass(scratch, desc, cfg, sampled, bias)
            out = combine_pass(scratch, desc, cfg, aggregated)
            results.append((cfg, sampled, accum, out))
            if cfg is not passes[-1]:
                write_pass(scratch, cfg, out, range(cfg.tiles))
        return passes, results, scratch

    def _write_pass(self, cfg, out, tiles, forget=False):
        write_pass(self.memory, cfg, out, tiles, forget)

    def _write_status(self, outcome):
        record = np.zeros(STATUS_BYTES, dtype=np.uint8)
        words = record.view("<u4")
        words[0] = outcome.status_word()
        words[1] = outcome.tiles if outcome.tiles is not None else 0
        words[2] = outcome.address & MASK32
        words[3] = (outcome.address >> 32) & 0xFF
        base = outcome.desc_addr + STATUS_OFFSET
        self.memory.write(base, record)
        self.memory.forget(outcome.desc_addr + STATUS_CYCLE_BYTES[0],
                           STATUS_CYCLE_BYTES[1] - STATUS_CYCLE_BYTES[0])
        if outcome.tiles is None:
            self.memory.forget(base + 4, 4)

    def run(self, desc_addr, ring_index, faults=(), abort=None, reset=None):
        """Run one descriptor and update memory.

        abort or reset name the pass (PASS_MAIN, PASS_TRANSFORM, PASS_AGGREGATE) during
        which the host aborts the job or resets the block.
        """
        outcome = Outcome(desc_addr, ring_index)
        read_faults = [f for f in faults if f.kind == "rd"]
        write_faults = [f for f in faults if f.kind == "wr"]

        # Descriptor fetch
        desc_beats = {desc_addr + BEAT * b: b < 3 for b in range(4)}
        for fault in read_faults:
            hits = [beat for beat in fault.beats() if beat in desc_beats]
            if not hits:
                continue
            if len(hits) > 1 or not desc_beats[hits[0]]:
                raise Unpredictable("descriptor fault range is ambiguous")
            outcome.code = ERR_RD_SLVERR if fault.resp == RESP_SLVERR else ERR_RD_DECERR
            outcome.client = CLIENT_DESC
            outcome.address = hits[0]
            outcome.status_written = False
            outcome.tiles = None
            return outcome
        desc = self.fetch(desc_addr)
        outcome.desc = desc

        # Invalid descriptor
        if desc.is_invalid():
            outcome.code = ERR_DESCRIPTOR
            outcome.client = CLIENT_CMD
            outcome.address = desc_addr
            if self._status_fault(write_faults, desc_addr):
                raise Unpredictable("status write fault on a job that already failed")
            self._write_status(outcome)
            return outcome

        passes, results, scratch = self.compute(desc)
        outcome.passes = passes
        sampled_by_pass = [r[1] for r in results]
        errors = []
        for cfg, sampled, _, _ in results:
            for code, client, address, tile in sampled.errors:
                errors.append({"code": code, "client": client, "address": address,
                               "pass": cfg.index, "tile": tile, "stage": "agg",
                               "first_pass": cfg.index})
        if faults:
            ran = [r[0] for r in results]
            reads, writes = job_accesses(scratch, desc, desc_addr, ran, sampled_by_pass)
            for fault in faults:
                table = reads if fault.kind == "rd" else writes
                hits = [beat for beat in fault.beats() if beat in table]
                if not hits:
                    continue
                if fault.kind == "wr":
                    starts = [beat for beat in hits if any(a.needed for a in table[beat])]
                    if len(starts) != 1 or len(hits) != 1:
                        raise Unpredictable("write fault range is not one burst start")
                if len(hits) > 1:
                    raise Unpredictable("fault range covers several beats the job reads")
                if any(r[2] is None for r in results):
                    raise Unpredictable("injected fault on a job with a data error")
                error = _fault_error(fault, hits[0], table[hits[0]], passes)
                error["fault"] = fault
                errors.append(error)
        errors = _drop_paired_write(errors)
        if abort is not None or reset is not None:
            if errors:
                raise Unpredictable("abort or reset of a job that fails by itself")
            during = abort if abort is not None else reset
            index = [cfg.kind for cfg in passes].index(during)
            errors.append({"code": ERR_ABORT, "client": CLIENT_HOST, "address": desc_addr,
                           "pass": index, "tile": None, "stage": "host", "first_pass": index})
        distinct = {(e["code"], e["client"], e["address"]) for e in errors}
        if len(distinct) > 1:
            raise Unpredictable("several errors in one job: %s" % sorted(distinct))

        if not errors:
            outcome.array_tiles = sum(array_tiles(desc, cfg) for cfg in passes)
            outcome.mac_cycles = desc.d_in * outcome.array_tiles
            for cfg, _, _, out in results:
                self._write_pass(cfg, out, range(cfg.tiles))
            outcome.tiles = sum(cfg.tiles for cfg in passes)
            status_fault = self._status_fault(write_faults, desc_addr)
            if status_fault is not None:
                outcome.code = (ERR_WR_SLVERR if status_fault.resp == RESP_SLVERR
                                else ERR_WR_DECERR)
                outcome.client = CLIENT_STATUS
                outcome.address = desc_addr + 0xC0
                outcome.status_written = False
                return outcome
            self._write_status(outcome)
            return outcome

        # Error outcome
        # Tiles are written in order and a tile is never written before it is handed to the
        # combination engine. A tile that needs the failing data on the aggregation side is
        # therefore never written, nor is any later tile, while earlier tiles may be partly
        # written and are not compared. Data the combination engine needs (weights, scales,
        # biases) may leave its first tile partly written. After a write error, tiles before
        # the failing row are complete, and from its tile on nothing is compared. Passes
        # before the failing one are complete, later passes never run.
        # A tile counts once every row and bitmap beat of it has been transferred on W, and a
        # tile with a failing beat never counts. After a write error the count is therefore
        # the tiles before the failing one, when no later tile of the pass could have been
        # written before the error response.
        error = min(errors, key=lambda e: (e["pass"], e["tile"] if e["tile"] is not None else 0))
        outcome.code = error["code"]
        outcome.client = error["client"]
        outcome.address = error["address"]
        error_pass = error["pass"]
        first_pass = min(e["first_pass"] for e in errors)

        # How far the array got before the stop is left to timing, so count every tile it
        # may have started, with its MAC cycles. An aggregation error keeps its tile and the
        # later ones from the combination engine.
        stop_tiles = error["tile"] if error["stage"] == "agg" else None
        outcome.array_tiles = sum(array_tiles(desc, cfg, stop_tiles if cfg.index == error_pass
                                              else None)
                                  for cfg in passes if cfg.index <= error_pass)
        outcome.mac_cycles = desc.d_in * outcome.array_tiles
        outcome.array_exact = False
        tiles_known = True
        tiles_written = 0
        for cfg, _, _, out in results:
            p = cfg.index
            if p < first_pass:
                self._write_pass(cfg, out, range(cfg.tiles))
                continue
            if p > error_pass:
                continue
            if p < error_pass or error["stage"] == "host":
                self._write_pass(cfg, out, range(cfg.tiles), forget=True)
                tiles_known = False
                continue
            tile = error["tile"]
            stage = error["stage"]
            if stage == "agg":
                self._write_pass(cfg, out, range(tile), forget=True)
                tiles_known = tiles_known and tile == 0 and first_pass == error_pass
            elif stage == "comb":
                self._write_pass(cfg, out, range(min(tile + 1, cfg.tiles)), forget=True)
                tiles_known = tiles_known and tile == 0 and first_pass == error_pass
            elif stage == "write":
                self._write_pass(cfg, out, range(tile))
                self._write_pass(cfg, out, range(tile, cfg.tiles), forget=True)
                tiles_known = tiles_known and tile == cfg.tiles - 1 and first_pass == error_pass
                tiles_written = tile
        outcome.tiles = (sum(cfg.tiles for cfg in passes if cfg.index < error_pass)
                         + tiles_written if tiles_known else None)
        if reset is not None:
            outcome.status_written = False
            self.memory.forget(desc_addr + STATUS_OFFSET, STATUS_BYTES)
            return outcome
        if self._status_fault(write_faults, desc_addr):
            raise Unpredictable("status write fault on a job that already failed")
        self._write_status(outcome)
        return outcome

    @staticmethod
    def _status_fault(write_faults, desc_addr):
        for fault in write_faults:
            if fault.low <= desc_addr + 0xC0 <= fault.high:
                return fault
        return None
