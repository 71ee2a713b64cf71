import numpy as np


def from_degrees(degree, rows, rng):
    degree = np.asarray(degree, np.int64)
    indptr = np.concatenate([[0], np.cumsum(degree)]).astype(np.int64)
    indices = rng.integers(0, rows, int(indptr[-1]))
    return indptr, indices


def uniform(nodes, average_degree, rows, rng):
    """Uniform random graph: Poisson degrees, neighbors drawn uniformly from the table."""
    return from_degrees(rng.poisson(average_degree, nodes), rows, rng)


def rmat(scale, edges, rng, a=0.57, b=0.19, c=0.19):
    """R-MAT power-law graph on 2^scale nodes as CSR, neighbors sorted within a node."""
    src = np.zeros(edges, np.int64)
    dst = np.zeros(edges, np.int64)
    for level in range(scale):
        r = rng.random(edges)
        down = r >= a + b
        right = ((r >= a) & (r < a + b)) | (r >= a + b + c)
        src |= down.astype(np.int64) << level
        dst |= right.astype(np.int64) << level
    nodes = 1 << scale
    order = np.lexsort((dst, src))
    src, dst = src[order], dst[order]
    indptr = np.searchsorted(src, np.arange(nodes + 1))
    return indptr.astype(np.int64), dst


def hubs(nodes, hub_nodes, hub_degree, other_degree, rows, rng):
    degree = rng.poisson(other_degree, nodes)
    degree[rng.choice(nodes, hub_nodes, replace=False)] = hub_degree
    return from_degrees(degree, rows, rng)


def random_features(rows, row_len, in_fmt, rng, special=0.0):
    """Element codes of a feature table: FP32 bits, BF16 bits or INT8 values."""
    if in_fmt == 2:
        return rng.integers(-128, 128, (rows, row_len))
    x = (rng.standard_normal((rows, row_len)) * np.exp2(rng.integers(-6, 7, (rows, row_len))))
    bits = x.astype(np.float32).view(np.uint32)
    if special:
        pool = np.array([0x00000000, 0x80000000, 0x7FC00000, 0xFFC00005, 0x7F800001, 0x7F800000,
                         0xFF800000, 0x00000001, 0x80000001], np.uint32)
        mask = rng.random((rows, row_len)) < special
        bits = np.where(mask, rng.choice(pool, (rows, row_len)), bits)
    if in_fmt == 1:
        return (bits >> 16).astype(np.uint32)
    return bits.astype(np.uint32)
