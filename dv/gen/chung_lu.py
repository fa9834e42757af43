#!/usr/bin/env python3
# Chung-Lu graph generator

import argparse
import sys
import time

import numpy as np

TARGET_VERTICES = 65536
TARGET_EDGES = 1048576
TARGET_SCALE = 1024.0
TARGET_EXPONENT = 0.42475


class ChungLuGraph:
    """CSR of a Chung-Lu graph: row v lists the destinations of the edges with source v."""

    def __init__(self, row_ptr, col, weights, expected):
        self.row_ptr = row_ptr
        self.col = col
        self.weights = weights
        self.expected = expected

    @property
    def vertices(self):
        return len(self.row_ptr) - 1

    @property
    def edges(self):
        return len(self.col)

    def degrees(self):
        return np.diff(self.row_ptr)


def expected_degrees(vertices, scale, exponent):
    return scale * np.arange(1, vertices + 1, dtype=np.float64) ** -exponent


def chung_lu(seed, vertices=TARGET_VERTICES, edges=TARGET_EDGES, scale=TARGET_SCALE,
             exponent=TARGET_EXPONENT):
    """Draw every edge on its own, source and destination each with probability in
    proportion to w(i) = scale (i + 1)^-exponent, and keep self loops and repeats.

    The same seed gives the same graph, weights included.
    """
    rng = np.random.default_rng(seed)
    expected = expected_degrees(vertices, scale, exponent)
    cumulative = np.cumsum(expected)
    cumulative /= cumulative[-1]

    # Draw endpoints by the inverse of the cumulative weight
    sources = np.searchsorted(cumulative, rng.random(edges), side="right")
    destinations = np.searchsorted(cumulative, rng.random(edges), side="right")
    np.minimum(sources, vertices - 1, out=sources)
    np.minimum(destinations, vertices - 1, out=destinations)

    # Sort each row's destinations ascending
    order = np.lexsort((destinations, sources))
    col = destinations[order].astype(np.int64)
    counts = np.bincount(sources, minlength=vertices)
    row_ptr = np.concatenate([[0], np.cumsum(counts)]).astype(np.int64)

    weights = rng.integers(-128, 128, size=edges).astype(np.int8)
    return ChungLuGraph(row_ptr, col, weights, expected)


def describe(graph):
    degrees = graph.degrees()
    loops = int(sum(np.count_nonzero(graph.col[graph.row_ptr[v]:graph.row_ptr[v + 1]] == v)
                    for v in range(min(graph.vertices, 4096))))
    return ("%d vertices, %d edges, average degree %.2f, largest %d (vertex %d), "
            "%d isolated, %d self loops in the first 4,096 rows" % (
                graph.vertices, graph.edges, degrees.mean(), degrees.max(),
                int(degrees.argmax()), int(np.count_nonzero(degrees == 0)), loops))


def main():
    parser = argparse.ArgumentParser(description="Draw a Chung-Lu graph and print its shape")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--vertices", type=int, default=TARGET_VERTICES)
    parser.add_argument("--edges", type=int, default=TARGET_EDGES)
    args = parser.parse_args()
    started = time.time()
    graph = chung_lu(args.seed, args.vertices, args.edges)
    print("chung_lu seed %d: %s (%.1f s)" % (args.seed, describe(graph), time.time() - started))

    # Check the drawn graph against its definition
    problems = []
    if graph.row_ptr[-1] != args.edges or graph.edges != args.edges:
        problems.append("edge count")
    if np.any(np.diff(graph.row_ptr) < 0):
        problems.append("row pointers decrease")
    for v in range(graph.vertices):
        row = graph.col[graph.row_ptr[v]:graph.row_ptr[v + 1]]
        if len(row) > 1 and np.any(np.diff(row) < 0):
            problems.append("row %d not ascending" % v)
            break
    if graph.col.min() < 0 or graph.col.max() >= graph.vertices:
        problems.append("column index out of range")
    again = chung_lu(args.seed, args.vertices, args.edges)
    if not (np.array_equal(again.col, graph.col) and np.array_equal(again.weights, graph.weights)):
        problems.append("a second draw from the same seed differs")
    if problems:
        print("chung_lu: FAIL %s" % ", ".join(problems))
        return 1
    print("chung_lu: PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
