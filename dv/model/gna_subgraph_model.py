# Andalusite-GNN subgraph engine reference model

import numpy as np

from gna_model import (BEAT, ERR_ABORT, ERR_DESCRIPTOR, ERR_INDEX,  # noqa: F401
                       ERR_NONE, ERR_RD_DECERR, ERR_RD_SLVERR, ERR_ROW_PTR,
                       ERR_WR_DECERR, ERR_WR_SLVERR, MASK32, RESP_SLVERR, Memory,
                       Region, Unpredictable, floor_beat, sample_positions)

DESC_BYTES = 128
STATUS_OFFSET = 0x60
STATUS_BYTES = 32
STATUS_BEAT = 0x40
STATUS_COUNT_BYTES = (0x68, 0x7C)
STATUS_CYCLE_BYTES = (0x7C, 0x80)
ADDR_SHIFT = 8
ADDR_MASK = (1 << 40) - 1
BURST = 4 * BEAT

MAX_VERTICES = 16384
MAX_SEEDS = 4096
MAX_HOPS = 3
MAX_FANOUT = 32
MAX_VERTEX_COUNT = 1 << 24
MAX_EDGES = 524288

BUCKETS = 1024
BUCKET_ENTRIES = 16
STASH_ENTRIES = 16
MULTIPLIERS = (0x9E3779, 0x6A09E7)

ERR_VERTEX_CAPACITY = 9
ERR_EDGE_CAPACITY = 10
ERR_TABLE_OVERFLOW = 11

CLIENT_DESC = 0
CLIENT_WALK = 1
CLIENT_FETCH = 2
CLIENT_TABLE = 3
CLIENT_WRITE = 4
CLIENT_STATUS = 5
CLIENT_HOST = 6
CLIENT_CMD = 7

# Abort written after an error response of the batch has been transferred
ABORT_AFTER_ERROR = "after_error"

HOP_FIELDS = ("sample_seed", "limits", "out_row_ptr_addr", "out_col_idx_addr",
              "out_edge_weight_addr")
ADDRESS_FIELDS = ("seed_list_addr", "row_ptr_addr", "col_idx_addr", "edge_weight_addr",
                  "seed_map_addr", "vertex_list_addr")
HOP_ADDRESS_FIELDS = ("out_row_ptr_addr", "out_col_idx_addr", "out_edge_weight_addr")

# Counters a completed batch makes exact, by register name
COUNTER_OFFSETS = {
    "LOOKUPS": 0x114, "RD_BYTES_DESC": 0x118, "RD_BYTES_WALK": 0x11C,
    "RD_BYTES_FETCH": 0x120, "WR_BYTES": 0x124, "BATCHES": 0x128,
    "LOCAL_IDS_0": 0x12C, "LOCAL_IDS_1": 0x130, "LOCAL_IDS_2": 0x134, "LOCAL_IDS_3": 0x138,
    "EDGES_1": 0x13C, "EDGES_2": 0x140, "EDGES_3": 0x144, "STASH_INSERTS": 0x14C,
}


def hop_offset(hop):
    return 0x24 + 0x14 * (hop - 1)


def bucket(key, table):
    return ((key * MULTIPLIERS[table]) & 0xFFFFFF) >> 14


def lines_of(addresses):
    return {floor_beat(a & ADDR_MASK) for a in addresses}


# Descriptor

def _put(raw, offset, value):
    raw[offset:offset + 4] = np.frombuffer(np.uint32(value & MASK32).tobytes(), np.uint8)


def _field(value, bits, name):
    if not 0 <= value < 1 << bits:
        raise ValueError("%s %d does not fit in %d bits" % (name, value, bits))
    return value


def _address(value, name):
    if value % (1 << ADDR_SHIFT) or not 0 <= value <= ADDR_MASK:
        raise ValueError("%s %#x is not a 256-byte aligned 40-bit address" % (name, value))
    return value >> ADDR_SHIFT


def build_descriptor(hops, seed_count, vertex_capacity, vertex_count, seed_list_addr,
                     row_ptr_addr, col_idx_addr, seed_map_addr, vertex_list_addr,
                     hop_fields, edge_weight_en=False, edge_weight_addr=0, hop_count=None):
    """Descriptor bytes from named fields, addresses given as byte addresses.

    hop_fields lists one dict per hop with sample_seed, fanout, edge_capacity,
    out_row_ptr_addr, out_col_idx_addr and optionally out_edge_weight_addr. hop_count
    overrides the HOPS field (for example 0 for an invalid descriptor) while hops
    gives the number of hop field groups to fill.
    """
    raw = np.zeros(DESC_BYTES, dtype=np.uint8)
    field_hops = hops if hop_count is None else hop_count
    _put(raw, 0x00, _field(field_hops, 2, "HOPS") | (0x10 if edge_weight_en else 0))
    _put(raw, 0x04, _field(seed_count, 13, "SEED_COUNT")
         | _field(vertex_capacity, 15, "VERTEX_CAPACITY") << 16)
    _put(raw, 0x08, _field(vertex_count, 32, "VERTEX_COUNT"))
    addresses = {"seed_list_addr": seed_list_addr, "row_ptr_addr": row_ptr_addr,
                 "col_idx_addr": col_idx_addr, "edge_weight_addr": edge_weight_addr,
                 "seed_map_addr": seed_map_addr, "vertex_list_addr": vertex_list_addr}
    for i, name in enumerate(ADDRESS_FIELDS):
        _put(raw, 0x0C + 4 * i, _address(addresses[name], name.upper()))
    if len(hop_fields) != hops or not 1 <= hops <= MAX_HOPS:
        raise ValueError("%d hop field groups for %d hops" % (len(hop_fields), hops))
    for h, fields in enumerate(hop_fields, start=1):
        base = hop_offset(h)
        _put(raw, base, fields["sample_seed"])
        _put(raw, base + 4, _field(fields["fanout"], 6, "FANOUT")
             | _field(fields["edge_capacity"], 20, "EDGE_CAPACITY") << 8)
        _put(raw, base + 8, _address(fields["out_row_ptr_addr"], "OUT_ROW_PTR_ADDR"))
        _put(raw, base + 12, _address(fields["out_col_idx_addr"], "OUT_COL_IDX_ADDR"))
        _put(raw, base + 16, _address(fields.get("out_edge_weight_addr", 0),
                                      "OUT_EDGE_WEIGHT_ADDR"))
    return raw


def write_ring_entry(memory, ring_base, index, raw):
    """Place descriptor bytes in ring slot index as initial memory contents."""
    if ring_base % DESC_BYTES:
        raise ValueError("ring base %#x is not 128-byte aligned" % ring_base)
    addr = (ring_base + DESC_BYTES * index) & ADDR_MASK
    memory.load(addr, np.asarray(raw, dtype=np.uint8)[:DESC_BYTES])
    return addr


class Hop:
    def __init__(self, words, index):
        base = (hop_offset(index)) // 4
        self.index = index
        self.sample_seed = int(words[base])
        limits = int(words[base + 1])
        self.fanout = limits & 0x3F
        self.edge_capacity = (limits >> 8) & 0xFFFFF
        self.out_row_ptr_addr = int(words[base + 2]) << ADDR_SHIFT
        self.out_col_idx_addr = int(words[base + 3]) << ADDR_SHIFT
        self.out_edge_weight_addr = int(words[base + 4]) << ADDR_SHIFT


class SubgraphDescriptor:
    def __init__(self, raw):
        words = np.asarray(raw, dtype=np.uint8)[:DESC_BYTES].view("<u4")
        self.hops = int(words[0]) & 3
        self.edge_weight_en = (int(words[0]) >> 4) & 1
        self.seed_count = int(words[1]) & 0x1FFF
        self.vertex_capacity = (int(words[1]) >> 16) & 0x7FFF
        self.vertex_count = int(words[2])
        for i, name in enumerate(ADDRESS_FIELDS):
            setattr(self, name, int(words[3 + i]) << ADDR_SHIFT)
        self.hop = [None] + [Hop(words, h) for h in range(1, self.hops + 1)]

    def is_invalid(self):
        checks = [
            self.hops == 0,
            not 1 <= self.seed_count <= MAX_SEEDS,
            not 1 <= self.vertex_capacity <= MAX_VERTICES,
            not 1 <= self.vertex_count <= MAX_VERTEX_COUNT,
        ]
        for hop in self.hop[1:]:
            checks += [not 1 <= hop.fanout <= MAX_FANOUT, hop.edge_capacity > MAX_EDGES]
        return any(checks)


# Table

class Table:
    """Local IDs of one batch: two sub-tables of buckets and the stash."""

    def __init__(self, capacity):
        self.capacity = capacity
        self.local = {}
        self.vertex_list = []
        self.counts = np.zeros((2, BUCKETS), dtype=np.int64)
        self.stash = []
        self.stash_inserts = 0

    def lookup(self, key):
        """Local ID of key, and the error code of a miss that cannot insert it."""
        if key in self.local:
            return self.local[key], ERR_NONE
        if len(self.vertex_list) >= self.capacity:
            return None, ERR_VERTEX_CAPACITY
        first, second = bucket(key, 0), bucket(key, 1)
        low, high = self.counts[0, first], self.counts[1, second]
        if low < BUCKET_ENTRIES or high < BUCKET_ENTRIES:
            if low <= high:
                self.counts[0, first] += 1
            else:
                self.counts[1, second] += 1
        elif len(self.stash) < STASH_ENTRIES:
            self.stash.append(key)
            self.stash_inserts += 1
        else:
            return None, ERR_TABLE_OVERFLOW
        local = len(self.vertex_list)
        self.local[key] = local
        self.vertex_list.append(key)
        return local, ERR_NONE


# Batch

class DataError:
    def __init__(self, code, client, hop, address, step):
        self.code = code
        self.client = client
        self.hop = hop
        self.address = address & ADDR_MASK
        self.step = step

    def key(self):
        return (self.code, self.client, self.hop, self.address)


class Batch:
    """Results of one batch run one entry at a time in the table's order.

    step numbers every entry in that order (seeds, then per hop and frontier vertex the
    row-pointer check and the sampled entries). reads maps every line the batch reads to
    a list of (client, hop, step of the first entry that needs it).
    """

    def __init__(self):
        self.seed_map = []
        self.vertex_list = []
        self.local_ids = [0] * (MAX_HOPS + 1)
        self.counts = [0] * (MAX_HOPS + 1)
        self.row_ptr = {}
        self.col_idx = {}
        self.weights = {}
        self.edges = [0] * (MAX_HOPS + 1)
        self.lookups = 0
        self.stash_inserts = 0
        self.error = None
        self.reads = {}
        self.rd_bytes_walk = 0
        self.rd_bytes_fetch = 0

    def read(self, addresses, client, hop, step):
        lines = sorted(lines_of(addresses))
        for line in lines:
            self.reads.setdefault(line, []).append((client, hop, step))
        return len(lines)


def run_batch(memory, desc):
    """Outputs and first data error of a valid descriptor."""
    batch = Batch()
    table = Table(desc.vertex_capacity)
    step = 0

    def fail(code, client, hop, address):
        batch.error = DataError(code, client, hop, address, step)

    # Seed list lines
    seed_addresses = [desc.seed_list_addr + 4 * i for i in range(desc.seed_count)]
    batch.rd_bytes_walk += BEAT * len(lines_of(seed_addresses))

    # Hop 0
    for i, address in enumerate(seed_addresses):
        batch.read([address], CLIENT_WALK, 0, step)
        key = memory.read_u32(address & ADDR_MASK)
        batch.lookups += 1
        if key >= desc.vertex_count:
            fail(ERR_INDEX, CLIENT_WALK, 0, address)
            return batch
        local, code = table.lookup(key)
        if code:
            fail(code, CLIENT_TABLE, 0, desc.vertex_list_addr + 4 * desc.vertex_capacity
                 if code == ERR_VERTEX_CAPACITY else address)
            return batch
        batch.seed_map.append(local)
        step += 1
    batch.counts[0] = len(table.vertex_list)
    batch.local_ids[0] = batch.counts[0]
    batch.vertex_list = table.vertex_list

    for h in range(1, desc.hops + 1):
        hop = desc.hop[h]
        frontier = batch.counts[h - 1]
        row_ptr = [0]
        columns = []
        weights = []
        for i in range(frontier):
            v = table.vertex_list[i]

            # Row pointers
            low_addr = desc.row_ptr_addr + 4 * v
            high_addr = low_addr + 4
            batch.rd_bytes_walk += BEAT * batch.read([low_addr, high_addr], CLIENT_WALK, h,
                                                     step)
            start = memory.read_u32(low_addr & ADDR_MASK)
            end = memory.read_u32(high_addr & ADDR_MASK)
            if end < start:
                fail(ERR_ROW_PTR, CLIENT_WALK, h, high_addr)
                return batch
            step += 1

            # Sampled entries
            positions = sample_positions(v, start, end - start, hop.fanout, hop.sample_seed)
            col_addresses = [desc.col_idx_addr + 4 * e for e in positions]
            weight_addresses = [desc.edge_weight_addr + e for e in positions]
            # A record retires only when every read of it has returned, so each of its
            # lines is needed by the vertex's first sampled entry.
            if positions:
                batch.rd_bytes_fetch += BEAT * batch.read(col_addresses, CLIENT_FETCH, h, step)
                if desc.edge_weight_en:
                    batch.rd_bytes_fetch += BEAT * batch.read(weight_addresses, CLIENT_FETCH,
                                                              h, step)
            for e, col_addr, weight_addr in zip(positions, col_addresses, weight_addresses):
                key = memory.read_u32(col_addr & ADDR_MASK)
                batch.lookups += 1

                # The lowest code of the entry is reported
                codes = []
                if key >= desc.vertex_count:
                    codes.append((ERR_INDEX, CLIENT_FETCH, col_addr))
                else:
                    local, code = table.lookup(key)
                    if code == ERR_VERTEX_CAPACITY:
                        codes.append((code, CLIENT_TABLE,
                                      desc.vertex_list_addr + 4 * desc.vertex_capacity))
                    elif code == ERR_TABLE_OVERFLOW:
                        codes.append((code, CLIENT_TABLE, col_addr))
                if len(columns) >= hop.edge_capacity:
                    codes.append((ERR_EDGE_CAPACITY, CLIENT_TABLE,
                                  hop.out_col_idx_addr + 4 * hop.edge_capacity))
                if codes:
                    code, client, address = min(codes)
                    fail(code, client, h, address)
                    return batch
                columns.append(local)
                if desc.edge_weight_en:
                    weights.append(int(memory.read(weight_addr & ADDR_MASK, 1)[0]))
                step += 1
            row_ptr.append(len(columns))
        batch.row_ptr[h] = row_ptr
        batch.col_idx[h] = columns
        batch.weights[h] = weights
        batch.edges[h] = len(columns)
        batch.counts[h] = len(table.vertex_list)
        batch.local_ids[h] = batch.counts[h] - batch.counts[h - 1]
    batch.stash_inserts = table.stash_inserts
    return batch


# Output arrays

def output_arrays(desc, batch=None):
    """(name, hop, address, bytes) of every array, with its contents when batch is given
    and with its capacity otherwise."""
    arrays = []

    def add(name, hop, address, values, dtype, capacity):
        if batch is None:
            data = np.zeros(capacity * np.dtype(dtype).itemsize, dtype=np.uint8)
        else:
            data = np.asarray(values, dtype=dtype).view(np.uint8)
        arrays.append((name, hop, address & ADDR_MASK, data))

    add("seed_map", 0, desc.seed_map_addr,
        batch.seed_map if batch else None, "<u4", desc.seed_count)
    add("vertex_list", None, desc.vertex_list_addr,
        batch.vertex_list if batch else None, "<u4", desc.vertex_capacity)
    for h in range(1, desc.hops + 1):
        hop = desc.hop[h]
        add("row_ptr", h, hop.out_row_ptr_addr, batch.row_ptr[h] if batch else None, "<u4",
            desc.vertex_capacity + 1)
        add("col_idx", h, hop.out_col_idx_addr, batch.col_idx[h] if batch else None, "<u4",
            hop.edge_capacity)
        if desc.edge_weight_en:
            add("edge_weight", h, hop.out_edge_weight_addr,
                batch.weights[h] if batch else None, "<u1", hop.edge_capacity)
    return arrays


def write_bursts(desc, batch):
    """Every written beat of a completed batch: address -> (hop, first beat of its burst)."""
    beats = {}
    for name, hop, address, data in output_arrays(desc, batch):
        for offset in range(0, len(data), BEAT):
            beat = address + offset
            if name == "vertex_list":
                first = offset // 4
                beat_hop = next(h for h in range(MAX_HOPS + 1) if first < batch.counts[h])
            else:
                beat_hop = hop
            beats.setdefault(beat, []).append((beat_hop, address + offset // BURST * BURST))
    return beats


# Outcome

class Fault:
    """An injected AXI error: kind 'rd' or 'wr', inclusive byte range, response 2 or 3."""

    def __init__(self, kind, low, high, resp):
        self.kind = kind
        self.low = low
        self.high = high
        self.resp = resp

    def beats(self):
        return range(floor_beat(self.low), self.high + 1, BEAT)

    def code(self):
        if self.kind == "rd":
            return ERR_RD_SLVERR if self.resp == RESP_SLVERR else ERR_RD_DECERR
        return ERR_WR_SLVERR if self.resp == RESP_SLVERR else ERR_WR_DECERR


class Outcome:
    def __init__(self, desc_addr, ring_index):
        self.desc_addr = desc_addr
        self.ring_index = ring_index
        self.code = ERR_NONE
        self.client = 0
        self.hop = 0
        self.address = 0
        self.epoch = None
        self.status_written = True
        self.batch = None
        self.counters = None

    @property
    def error(self):
        return self.code != ERR_NONE

    def status_word(self):
        return ((1 << 31) | ((self.address >> 32) & 0xFF) << 16 | self.hop << 12
                | self.client << 8 | self.code)

    def set_error(self, code, client, hop, address):
        self.code = code
        self.client = client
        self.hop = hop
        self.address = address & ADDR_MASK


class SubgraphModel:
    """Runs descriptors against a Memory the way the block would."""

    def __init__(self, memory):
        self.memory = memory
        self.epoch = 0

    def fetch(self, desc_addr):
        raw = np.zeros(DESC_BYTES, dtype=np.uint8)
        raw[:STATUS_OFFSET] = self.memory.read(desc_addr, STATUS_OFFSET)
        return SubgraphDescriptor(raw)

    def _write_status(self, outcome, counts_known):
        record = np.zeros(STATUS_BYTES, dtype=np.uint8)
        words = record.view("<u4")
        words[0] = outcome.status_word()
        words[1] = outcome.address & MASK32
        batch = outcome.batch
        if batch is not None and counts_known:
            words[2] = batch.counts[0] | batch.counts[1] << 16
            words[3] = batch.counts[2] | batch.counts[3] << 16
            words[4:7] = batch.edges[1:4]
        base = outcome.desc_addr + STATUS_OFFSET
        self.memory.write(base, record)
        if not counts_known:
            self.memory.forget(outcome.desc_addr + STATUS_COUNT_BYTES[0],
                               STATUS_COUNT_BYTES[1] - STATUS_COUNT_BYTES[0])
        self.memory.forget(outcome.desc_addr + STATUS_CYCLE_BYTES[0],
                           STATUS_CYCLE_BYTES[1] - STATUS_CYCLE_BYTES[0])

    def _forget_outputs(self, desc):
        for _, _, address, data in output_arrays(desc):
            if len(data):
                self.memory.forget(address, len(data))

    def _write_outputs(self, desc, batch):
        for _, _, address, data in output_arrays(desc, batch):
            if len(data):
                self.memory.write(address, data)

    @staticmethod
    def counters(desc, batch):
        """Counters of a completed batch."""
        written = 1
        for _, _, address, data in output_arrays(desc, batch):
            written += len(lines_of(range(address, address + len(data), BEAT)))
        result = {
            "LOOKUPS": batch.lookups,
            "RD_BYTES_DESC": DESC_BYTES,
            "RD_BYTES_WALK": batch.rd_bytes_walk,
            "RD_BYTES_FETCH": batch.rd_bytes_fetch,
            "WR_BYTES": BEAT * written,
            "BATCHES": 1,
            "STASH_INSERTS": batch.stash_inserts,
        }
        for h in range(MAX_HOPS + 1):
            result["LOCAL_IDS_%d" % h] = batch.local_ids[h]
        for h in range(1, MAX_HOPS + 1):
            result["EDGES_%d" % h] = batch.edges[h]
        return result

    def run(self, desc_addr, ring_index=0, faults=(), abort=False):
        """Run one descriptor and update memory.

        abort asks for a host abort at some time while the batch runs, or with
        ABORT_AFTER_ERROR for one written after an error response of the batch has been
        transferred, which the first error rule then ignores. Outcomes that depend on
        timing the specification leaves free raise Unpredictable.
        """
        outcome = Outcome(desc_addr, ring_index)
        read_faults = [f for f in faults if f.kind == "rd"]
        write_faults = [f for f in faults if f.kind == "wr"]
        status_beat = desc_addr + STATUS_BEAT
        status_faults = [f for f in write_faults if status_beat in f.beats()]
        write_faults = [f for f in write_faults if f not in status_faults]

        # Descriptor fetch
        desc_beats = [desc_addr, desc_addr + BEAT]
        hits = [(beat, f) for f in read_faults for beat in f.beats() if beat in desc_beats]
        if hits:
            if len(hits) > 1:
                raise Unpredictable("several descriptor beats fail")
            beat, fault = hits[0]
            outcome.set_error(fault.code(), CLIENT_DESC, 0, beat)
            outcome.status_written = False
            return outcome
        desc = self.fetch(desc_addr)
        outcome.desc = desc

        # Invalid descriptor
        if desc.is_invalid():
            if abort:
                raise Unpredictable("abort of a batch with an invalid descriptor")
            outcome.set_error(ERR_DESCRIPTOR, CLIENT_CMD, 0, desc_addr)
            if status_faults:
                outcome.status_written = False
                return outcome
            self._write_status(outcome, True)
            return outcome
        self.epoch = self.epoch % 15 + 1
        outcome.epoch = self.epoch

        batch = run_batch(self.memory, desc)
        outcome.batch = batch
        errors = []
        data_error = batch.error
        if data_error is not None:
            errors.append(data_error.key())

        # Read errors
        for fault in read_faults:
            hits = [beat for beat in fault.beats() if beat in batch.reads]
            if not hits:
                continue
            if len(hits) > 1:
                raise Unpredictable("read fault range covers several lines the batch reads")
            readers = batch.reads[hits[0]]
            owners = {(client, hop) for client, hop, _ in readers}
            if len(owners) > 1:
                raise Unpredictable("line %#x is read by several hops or clients" % hits[0])
            client, hop = owners.pop()
            if data_error is not None:
                # The data error entry itself never gets its data, so a read of it counts
                if min(step for _, _, step in readers) > data_error.step:
                    raise Unpredictable("read fault on a line needed only after the data "
                                        "error")
                errors = []
            errors.append((fault.code(), client, hop, hits[0]))

        # Write errors
        if write_faults:
            if data_error is not None:
                raise Unpredictable("write fault in a batch with a data error")
            beats = write_bursts(desc, batch)
            for fault in write_faults:
                hits = [beat for beat in fault.beats() if beat in beats]
                if not hits:
                    continue
                if len(hits) != 1 or len(beats[hits[0]]) != 1:
                    raise Unpredictable("write fault range is not one beat of one array")
                hop, first = beats[hits[0]][0]
                if first != hits[0]:
                    raise Unpredictable("write fault on a beat after its burst's first")
                errors.append((fault.code(), CLIENT_WRITE, hop, first))

        if abort == ABORT_AFTER_ERROR:
            if not errors:
                raise Unpredictable("abort after an error response of a batch that has none")
        elif abort:
            if errors:
                raise Unpredictable("abort of a batch that fails by itself")
            errors.append((ERR_ABORT, CLIENT_HOST, 0, desc_addr))
        if len(set(errors)) > 1:
            raise Unpredictable("several errors in one batch: %s" % sorted(set(errors)))

        if errors:
            outcome.set_error(*errors[0])
            self._forget_outputs(desc)
            if status_faults:
                outcome.status_written = False
                return outcome
            self._write_status(outcome, False)
            return outcome

        self._write_outputs(desc, batch)
        outcome.counters = self.counters(desc, batch)
        if status_faults:
            outcome.set_error(status_faults[0].code(), CLIENT_STATUS, 0, status_beat)
            outcome.status_written = False
            return outcome
        self._write_status(outcome, True)
        return outcome
