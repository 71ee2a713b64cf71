from collections import Counter

import numpy as np
from randomgen import ThreeFry

MASK64 = (1 << 64) - 1


def reference_words(seed, node, count):
    """u_0 .. u_{count-1} of node n from randomgen's ThreeFry, whose counter is raised by one
    before each block, so that block i // 2 of node n needs the start value (n << 32) - 1."""
    if count <= 0:
        return []
    generator = ThreeFry(key=seed & MASK64, counter=((node << 32) - 1) & MASK64, number=2, width=32)
    return [int(v) for v in generator.random_raw(count)]


def reference_picks(seed, node, degree, fanout, replace):
    """Positions picked in node n, in pick order, written from the sampling rule on randomgen
    and apart from the model."""
    if degree == 0:
        return []
    if not replace and degree <= fanout:
        return list(range(degree))
    u = reference_words(seed, node, fanout)
    if replace:
        return [u[i] * degree >> 32 for i in range(fanout)]
    picked = []
    for i in range(fanout):
        top = degree - fanout + i
        candidate = u[i] * (top + 1) >> 32
        picked.append(top if candidate in picked else candidate)
    return picked


def sampled_graph(desc, indptr, indices, weights=None):
    """The sampled adjacency of a job as CSR, edges of a node in pick order: (indptr,
    indices, weights or None, positions per node). indptr counts from the job's first node."""
    pointer, columns, picked_weights, positions = [0], [], [], []
    for i in range(len(indptr) - 1):
        base, degree = int(indptr[i]), int(indptr[i + 1] - indptr[i])
        picks = reference_picks(desc.seed, desc.node_first + i, degree, desc.fanout, desc.replace)
        positions.append(picks)
        columns += [int(indices[base + p]) for p in picks]
        if weights is not None:
            picked_weights += [int(weights[base + p]) for p in picks]
        pointer.append(len(columns))
    return (np.array(pointer, np.int64), np.array(columns, np.int64),
            None if weights is None else np.array(picked_weights, np.uint32), positions)


def pick_reads(got, want, picks):
    """Split descriptor-port reads into pick-line reads and the rest. got and want are
    Counters of line addresses, want holding the reads of every other client, and picks
    counts for each pick line the jobs that need it, since each job reads its own lines.
    Returns (pick reads, problems): each pick line is read at least once for each such job
    beyond want, and every other line exactly as often as want says."""
    picks = Counter(picks)
    problems = []
    unread = sorted(a for a, jobs in picks.items() if got[a] < want[a] + jobs)
    if unread:
        problems.append(f"pick lines read fewer times than their jobs need: "
                        f"{[hex(a) for a in unread][:4]}")
    count = sum(max(0, got[a] - want[a]) for a in picks)
    rest = Counter({a: n for a, n in got.items() if a not in picks})
    other = Counter({a: n for a, n in want.items() if a not in picks})
    if rest != other:
        extra, missing = rest - other, other - rest
        problems.append(f"descriptor-port reads differ from the model: extra "
                        f"{[hex(a) for a in sorted(extra)][:4]}, missing "
                        f"{[hex(a) for a in sorted(missing)][:4]}")
    return count, problems
