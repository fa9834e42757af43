# Graph generators

import numpy as np

# Vertex and edge counts of the document shapes, with feature lengths padded to 16
DATASETS = {
    "imdb_bin": {"vertices": 2647, "edges": 28624, "features": 136, "padded": 144},
    "cora": {"vertices": 2708, "edges": 10556, "features": 1433, "padded": 1440},
    "citeseer": {"vertices": 3327, "edges": 9104, "features": 3703, "padded": 3712},
}


class Graph:
    """CSR graph: row_ptr has vertices + 1 entries, col holds source vertices."""

    def __init__(self, row_ptr, col):
        self.row_ptr = np.asarray(row_ptr, dtype=np.int64)
        self.col = np.asarray(col, dtype=np.int64)

    @property
    def vertices(self):
        return len(self.row_ptr) - 1

    @property
    def edges(self):
        return len(self.col)

    def degrees(self):
        return np.diff(self.row_ptr)

    def sources(self, v):
        return self.col[self.row_ptr[v]:self.row_ptr[v + 1]]


def draw_sources(rng, vertices, degrees, window=None, self_loops=False):
    """Sources for every vertex, uniform over the graph or within +-window of the vertex."""
    col = []
    for v, degree in enumerate(degrees):
        if window is None:
            low, high = 0, vertices - 1
        else:
            low, high = max(0, v - window), min(vertices - 1, v + window)
        picks = rng.integers(low, high + 1, size=int(degree))
        if not self_loops and high > low:
            clash = picks == v
            while clash.any():
                picks[clash] = rng.integers(low, high + 1, size=int(clash.sum()))
                clash = picks == v
        col.append(picks)
    col = np.concatenate(col) if col else np.zeros(0, dtype=np.int64)
    row_ptr = np.concatenate([[0], np.cumsum(degrees)])
    return Graph(row_ptr, col)


def uniform_degrees(rng, vertices, average, maximum=None):
    """Degrees spread evenly around the average, from 0 to twice the average."""
    degrees = rng.integers(0, 2 * average + 1, size=vertices)
    if maximum is not None:
        degrees = np.minimum(degrees, maximum)
    return degrees


def powerlaw_degrees(rng, vertices, edges, max_ratio):
    """Zipf-like degrees summing to edges, whose largest is max_ratio times the average."""
    average = edges / vertices
    top = max(1, int(round(max_ratio * average)))
    ranks = np.arange(1, vertices + 1, dtype=np.float64)
    low, high = 0.01, 8.0
    for _ in range(80):
        alpha = (low + high) / 2
        total = np.floor(top * ranks ** -alpha).sum()
        if total > edges:
            low = alpha
        else:
            high = alpha
    sequence = np.floor(top * ranks ** -high).astype(np.int64)
    sequence[0] = top

    # Adjust the tail until the sum is exact
    difference = edges - int(sequence.sum())
    while difference != 0:
        index = int(rng.integers(1, vertices))
        if difference > 0 and sequence[index] < top:
            sequence[index] += 1
            difference -= 1
        elif difference < 0 and sequence[index] > 0:
            sequence[index] -= 1
            difference += 1
    degrees = np.zeros(vertices, dtype=np.int64)
    degrees[rng.permutation(vertices)] = sequence
    return degrees


def make_graph(rng, spec):
    """Build a graph from its case description."""
    kind = spec["kind"]
    window = spec.get("window")
    self_loops = spec.get("self_loops", False)
    if kind == "uniform":
        degrees = uniform_degrees(rng, spec["vertices"], spec["avg_degree"], spec.get("max_degree"))
        graph = draw_sources(rng, spec["vertices"], degrees, window, self_loops)
    elif kind == "powerlaw":
        vertices = spec["vertices"]
        edges = spec.get("edges", int(vertices * spec.get("avg_degree", 8)))
        degrees = powerlaw_degrees(rng, vertices, edges, spec.get("max_ratio", 64))
        graph = draw_sources(rng, vertices, degrees, window, self_loops)
    elif kind == "dataset":
        shape = DATASETS[spec["name"]]
        degrees = powerlaw_degrees(rng, shape["vertices"], shape["edges"],
                                   spec.get("max_ratio", 32))
        graph = draw_sources(rng, shape["vertices"], degrees, window, self_loops)
    elif kind == "degrees":
        # Explicit degree pattern repeated over the vertices
        pattern = spec["pattern"]
        degrees = np.array([pattern[v % len(pattern)] for v in range(spec["vertices"])])
        graph = draw_sources(rng, spec["vertices"], degrees, window, self_loops)
    elif kind == "split_zero_chunk":
        graph = split_zero_chunk(rng, spec)
    elif kind == "offsets":
        graph = offset_graph(spec)
    else:
        raise ValueError("unknown graph kind %s" % kind)
    for v in spec.get("self_loop_vertices", []):
        position = graph.row_ptr[v]
        if graph.row_ptr[v + 1] > position:
            graph.col[position] = v
    return graph


def split_zero_chunk(rng, spec):
    """Destinations whose first quarter of edges point to zero rows and the rest to others.

    Vertices below zero_rows are the zero pool, the next negative_rows the other pool,
    and the remaining vertices are destinations of the given degree.
    """
    zero_rows = spec["zero_rows"]
    other_rows = spec["other_rows"]
    degree = spec["degree"]
    destinations = spec["vertices"] - zero_rows - other_rows
    degrees = np.zeros(spec["vertices"], dtype=np.int64)
    degrees[zero_rows + other_rows:] = degree
    col = []
    for _ in range(destinations):
        quarter = degree // 4
        col.append(rng.integers(0, zero_rows, size=quarter))
        col.append(rng.integers(zero_rows, zero_rows + other_rows, size=degree - quarter))
    row_ptr = np.concatenate([[0], np.cumsum(degrees)])
    return Graph(row_ptr, np.concatenate(col))


def offset_graph(spec):
    """Destination v takes the sources step v + o (mod vertices) for each o of offsets, in
    that order. Vertices from destinations on have no edges."""
    vertices = spec["vertices"]
    step = spec.get("step", 1)
    destinations = spec.get("destinations", vertices)
    offsets = np.asarray(spec["offsets"], dtype=np.int64)
    degrees = np.zeros(vertices, dtype=np.int64)
    degrees[:destinations] = len(offsets)
    col = [(step * v + offsets) % vertices for v in range(destinations)]
    col = np.concatenate(col) if col else np.zeros(0, dtype=np.int64)
    row_ptr = np.concatenate([[0], np.cumsum(degrees)])
    return Graph(row_ptr, col)
