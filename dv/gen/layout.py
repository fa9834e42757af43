# Memory layout, descriptors, images and scripts

import numpy as np

BEAT = 64
PAGE = 4096


class Allocator:
    """Places arrays in a Memory, each in its own beat-aligned region with a guard after it.

    With near_page set, an array starts shortly before a 4 KiB boundary so that its
    first bursts would cross the boundary if they were not split.
    """

    def __init__(self, memory, base, rng, near_page=False, guard=256):
        self.memory = memory
        self.cursor = base
        self.rng = rng
        self.near_page = near_page
        self.guard = guard
        self.arrays = {}

    def alloc(self, name, size, align=BEAT, near_page=None, offset=0):
        near_page = self.near_page if near_page is None else near_page
        size = max(size, 1)
        start = (self.cursor + BEAT - 1) // BEAT * BEAT
        if near_page:
            if align >= BEAT:
                before = BEAT * int(self.rng.integers(1, 4))
            else:
                before = align * int(self.rng.integers(1, 3 * BEAT // align + 1))
            page = (start + before + BEAT + PAGE - 1) // PAGE * PAGE
            addr = page - before
        else:
            addr = start + offset
        low = addr // BEAT * BEAT
        high = (addr + size + BEAT - 1) // BEAT * BEAT
        self.memory.add_region(low, high - low)
        self.arrays[name] = (addr, size)
        self.cursor = high + self.guard
        return addr


def pack_descriptor(fields, raw=None, filler=0xD5):
    """256-byte descriptor from named fields; raw maps byte offsets to (value, width) overrides."""
    data = np.full(256, filler, dtype=np.uint8)
    words = {
        0x00: fields["flags"],
        0x04: (fields["d_in"] & 0xFFFF) | (fields["d_out"] & 0xFFFF) << 16,
        0x08: fields["vertex_count"],
        0x0C: fields["dst_first"],
        0x10: fields["dst_count"],
        0x14: fields.get("src_first", 0),
        0x18: fields.get("src_count", 0),
        0x1C: (fields["sample_limit"] & 0x3F) | (fields["threshold"] & 0x3F) << 8
        | (fields["self_factor"] & 0xFF) << 16,
        0x20: fields["seed"],
        0x24: (fields["agg_scale"] & 0xFFFF) | (fields["agg_shift"] & 0x3F) << 16,
        0x28: fields["feat_stride"],
        0x2C: fields["out_stride"],
        0x30: fields.get("inter_stride", 0),
        0x34: 0,
    }
    for offset, value in words.items():
        data[offset:offset + 4] = np.array([value & 0xFFFFFFFF], dtype="<u4").view(np.uint8)
    addresses = {
        0x38: "row_ptr_addr", 0x40: "col_idx_addr", 0x48: "edge_weight_addr",
        0x50: "feat_addr", 0x58: "feat_bitmap_addr", 0x60: "weight_addr",
        0x68: "bias_addr", 0x70: "scale_addr", 0x78: "out_addr",
        0x80: "out_bitmap_addr", 0x88: "inter_addr", 0x90: "inter_bitmap_addr",
    }
    for offset, name in addresses.items():
        value = fields.get(name, 0)
        data[offset:offset + 8] = np.array([value], dtype="<u8").view(np.uint8)
    for offset, (value, width) in (raw or {}).items():
        dtype = "<u4" if width == 4 else "<u8"
        data[offset:offset + width] = np.array([value], dtype=dtype).view(np.uint8)
    return data


def beat_lines(data):
    """Hex text of each 64-byte beat, byte 0 in the last two digits."""
    beats = data.reshape(-1, BEAT)[:, ::-1]
    return [row.tobytes().hex() for row in beats]


def write_init_image(memory, path):
    """Every beat holding a nonzero byte."""
    count = 0
    with open(path, "w") as out:
        out.write("# initial memory\n")
        for region in memory.regions:
            beats = region.data.reshape(-1, BEAT)
            rows = np.flatnonzero(beats.any(axis=1))
            texts = beat_lines(beats[rows].reshape(-1)) if len(rows) else []
            for row, text in zip(rows, texts):
                out.write("%010x %s\n" % (region.base + BEAT * int(row), text))
            count += len(rows)
    return count


def write_expect_image(memory, path):
    """Every beat the block may have written, with the bytes to compare in the mask."""
    count = 0
    with open(path, "w") as out:
        out.write("# expected memory: beats the block may write, mask bit i compares byte i\n")
        for region in memory.regions:
            written = region.written.reshape(-1, BEAT).any(axis=1)
            rows = np.flatnonzero(written)
            if not len(rows):
                continue
            data = region.data.reshape(-1, BEAT)[rows]
            known = ~region.unknown.reshape(-1, BEAT)[rows]
            masks = np.packbits(known, axis=1, bitorder="little")
            texts = beat_lines(data.reshape(-1))
            for row, text, mask in zip(rows, texts, masks):
                value = int.from_bytes(mask.tobytes(), "little")
                out.write("%010x %s %016x\n" % (region.base + BEAT * int(row), text, value))
            count += len(rows)
    return count


class Script:
    def __init__(self):
        self.lines = []

    def comment(self, text):
        self.lines.append("# " + text)

    def add(self, *words):
        self.lines.append(" ".join(str(w) for w in words))

    # A back-to-back transfer has its setup phase right after the previous access phase
    def apb_write(self, offset, value, back_to_back=False):
        self.add("apb_write_next" if back_to_back else "apb_write", "%03x" % offset,
                 "%08x" % (value & 0xFFFFFFFF))

    def apb_read(self, offset, value, mask=0xFFFFFFFF, back_to_back=False):
        self.add("apb_read_next" if back_to_back else "apb_read", "%03x" % offset,
                 "%08x" % (value & 0xFFFFFFFF), "%08x" % (mask & 0xFFFFFFFF))

    def poll(self, offset, value, mask, timeout):
        self.add("poll", "%03x" % offset, "%08x" % value, "%08x" % mask, int(timeout))

    def save(self, path):
        with open(path, "w") as out:
            out.write("\n".join(self.lines + ["end"]) + "\n")
