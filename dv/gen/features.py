# Feature rows and block bitmaps

import numpy as np

BLOCK = 64


def blocks_of(features):
    return (features + BLOCK - 1) // BLOCK


def make_features(rng, vertices, d, spec):
    """Random INT8 rows with zero blocks, and their bitmaps as uint64 words.

    spec keys: zero_blocks (fraction of blocks zeroed), half_zero (exactly half the
    blocks of every row zero), low and high (value range), zero_rows and negative_rows
    (ranges of vertices made all zero or all negative), loose (fraction of zero blocks
    whose bit is set anyway), lie (fraction of nonzero blocks whose bit is cleared, so
    the block counts as zero with skipping on), high_bits (set bits at and above B).
    """
    low = spec.get("low", -128)
    high = spec.get("high", 127)
    rows = rng.integers(low, high + 1, size=(vertices, d)).astype(np.int8)
    blocks = blocks_of(d)

    # Zero whole blocks
    zero = rng.random((vertices, blocks)) < spec.get("zero_blocks", 0.0)
    if spec.get("half_zero"):
        zero[:] = False
        for v in range(vertices):
            zero[v, rng.permutation(blocks)[:blocks // 2]] = True
    for first, last in spec.get("zero_rows", []):
        zero[first:last] = True
    for first, last in spec.get("negative_rows", []):
        rows[first:last] = rng.integers(-128, 0, size=(last - first, d)).astype(np.int8)
    for b in range(blocks):
        rows[zero[:, b], BLOCK * b:BLOCK * (b + 1)] = 0

    # Exact bitmaps, then the requested deviations
    nonzero = np.zeros((vertices, blocks), dtype=bool)
    for b in range(blocks):
        nonzero[:, b] = (rows[:, BLOCK * b:BLOCK * (b + 1)] != 0).any(axis=1)
    bits = nonzero.copy()
    loose = spec.get("loose", 0.0)
    if loose:
        bits |= (~nonzero) & (rng.random(bits.shape) < loose)
    lie = spec.get("lie", 0.0)
    if lie:
        bits &= ~(nonzero & (rng.random(bits.shape) < lie))
    words = np.zeros(vertices, dtype=np.uint64)
    for b in range(blocks):
        words |= bits[:, b].astype(np.uint64) << np.uint64(b)
    if spec.get("high_bits") and blocks < 64:
        noise = rng.integers(0, 1 << 62, size=vertices, dtype=np.uint64)
        words |= (noise << np.uint64(blocks)) & ~np.uint64((1 << blocks) - 1)
    return rows, words
