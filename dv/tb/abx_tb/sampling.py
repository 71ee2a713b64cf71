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
    return reference_floyd(seed, node, degree, fanout, replace)[0]


def reference_floyd(seed, node, degree, fanout, replace):
    """(positions in pick order, Floyd replacements) of node n."""
    if degree == 0:
        return [], 0
    if not replace and degree <= fanout:
        return list(range(degree)), 0
    u = reference_words(seed, node, fanout)
    if replace:
        return [u[i] * degree >> 32 for i in range(fanout)], 0
    picked, replaced = [], 0
    for i in range(fanout):
        top = degree - fanout + i
        candidate = u[i] * (top + 1) >> 32
        if candidate in picked:
            candidate = top
            replaced += 1
        picked.append(candidate)
    return picked, replaced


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


SAMPLE_PAD = 0xFFFFFFFF

# codes of the record, as the error table of the specification numbers them
ROWPTR_READ, ROWPTR_BAD, INDEX_READ, INDEX_RANGE = 3, 4, 5, 7


class SampleReference:
    """What a SAMPLE job that passes its check writes and counts, predicted from memory with
    the sampler above and the error rules for sampled jobs, apart from the model."""

    def __init__(self, memory, desc):
        self.desc = desc
        self.status, self.code, self.node, self.edge = 0, 0, 0, 0
        self.rows = {}
        self.row_order = []
        self.nodes = []          # (node, edge base, degree, positions), nodes handed out
        self.picks = self.replacements = 0
        self.pick_lines = set()
        self.rowptr_lines = set()
        if desc.node_count:
            self._run(memory)

    @property
    def lookups(self):
        return self.picks

    @property
    def rows_written(self):
        return len(self.row_order)

    def _fail(self, code, node, edge=0):
        self.status, self.code, self.node, self.edge = 2, code, node, edge

    def _run(self, memory):
        d = self.desc
        first, count = d.node_first, d.node_count
        addrs = [d.rowptr_base + 4 * (first + i) for i in range(count + 1)]
        self.rowptr_lines = {a // 64 * 64 for a in addrs}
        pointers = [None if memory.read_fails(a, 4) else memory.u32(a) for a in addrs]
        limit = count
        for i in range(count):
            start, end = pointers[i], pointers[i + 1]
            if start is None or end is None or pointers[-1] is None:
                self._fail(ROWPTR_READ, first + i)
                limit = i
                break
            if end < start or end > pointers[-1]:
                self._fail(ROWPTR_BAD, first + i)
                limit = i
                break

        for i in range(limit):
            base, degree = pointers[i], pointers[i + 1] - pointers[i]
            positions, replaced = reference_floyd(d.seed, first + i, degree, d.fanout, d.replace)
            self.nodes.append((first + i, base, degree, positions))
            self.picks += len(positions)
            self.replacements += replaced
            self.pick_lines.update((d.col_base + 4 * (base + p)) // 64 * 64 for p in positions)

        for node, base, _, positions in self.nodes:
            words = []
            for p in positions:
                addr = d.col_base + 4 * (base + p)
                if memory.read_fails(addr, 4):
                    self._fail(INDEX_READ, node, base + p)
                    return
                column = memory.u32(addr)
                if column >= d.feat_rows:
                    self._fail(INDEX_RANGE, node, base + p)
                    return
                words.append(column)
            words += [SAMPLE_PAD] * (d.fanout - len(words))
            self.rows[node] = np.array(words, "<u4").tobytes()
            self.row_order.append(node)

    def columns(self, node):
        """Column indices listed in the row of a node, in pick order."""
        words = np.frombuffer(self.rows[node], "<u4")
        return [int(w) for w in words if w != SAMPLE_PAD]


def listed_graph(raw_rows):
    """CSR over the neighbors that written SAMPLE rows list (words other than the pad), one
    array of K words per node: (indptr, indices)."""
    pointer, columns = [0], []
    for raw in raw_rows:
        words = np.frombuffer(raw, "<u4")
        columns += [int(w) for w in words if w != SAMPLE_PAD]
        pointer.append(len(columns))
    return np.array(pointer, np.int64), np.array(columns, np.int64)
