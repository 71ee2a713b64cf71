import struct

import numpy as np

from abx_model.desc import LINE, OP_SAMPLE, OP_WSUM, check

KINDS = ("index_range", "rowptr_bad", "rowptr_read", "index_read", "weight_read", "feature_read",
         "desc_fetch", "desc_check")

# descriptor changes that the check rejects, each with the fields it sets
BAD_FIELDS = (
    {"row_len": 0},
    {"row_len": 1025},
    {"op": 5},
    {"op": 7},
    {"in_fmt": 3},
    {"reserved0": 1 << 23},
    {"reserved11": 1},
    {"reserved15": 0x8000},
    {"reserved5": 1},
)

# the same for the extension, making any job a pair
BAD_EXT_FIELDS = (
    {"ext": 1, "sample": 1, "fanout": 0},
    {"ext": 1, "sample": 1, "fanout": 65},
    {"ext": 1, "ext_reserved1": 1 << 15},
    {"ext": 1, "ext_word0": 0},
    {"ext": 1, "ext_reserved": (0,) * 11 + (1,)},
    {"ext": 1, "sample": 1, "fanout": 8, "op": 5},
)


class Faults:
    """Draws at most one failing condition per job of a fault batch and applies it to memory or
    the descriptor before the job is posted, so that the model predicts its record. The draws
    come from a generator of their own, so the jobs match those of a clean run up to the first
    feature-line fault, which takes its table out of reuse. SAMPLE jobs draw their faults
    from a generator spawned from rng, so they leave the faults of the other jobs as they
    are."""

    def __init__(self, env, gen, rng, job_odds=0.35):
        self.env = env
        self.gen = gen
        self.rng = rng
        self.sample_rng = np.random.default_rng(rng.bit_generator.seed_seq.spawn(1)[0])
        self.job_odds = job_odds
        self.fault_lines = set()

    def between(self, low, high):
        return int(self.rng.integers(low, high + 1))

    def fail_line(self, addr):
        line = addr // LINE * LINE
        self.env.memory.read_fault_lines.add(line)
        self.fault_lines.add(line)

    def clear(self):
        self.env.memory.read_fault_lines -= self.fault_lines
        self.fault_lines.clear()

    def possible(self, desc, info):
        nodes, edges = info["nodes"], info["edges"]
        kinds = ["desc_fetch", "desc_check"]
        if nodes:
            kinds.append("rowptr_read")
        if nodes >= 2:
            kinds.append("rowptr_bad")
        if desc.op == OP_SAMPLE:
            # a SAMPLE job reads no weight or feature line
            if info["picks"]:
                kinds += ["index_range", "index_read"]
            return kinds
        if edges:
            kinds += ["index_range", "index_read"]
            if desc.op == OP_WSUM:
                kinds.append("weight_read")
            if not info["reused"]:
                kinds.append("feature_read")
        return kinds

    def draw(self, desc, info):
        """(kind or None, descriptor to post, whether its fetch fails, note for the log). The
        fetch of a pair fails on its first or its second line ("first" or "second")."""
        if desc.op != OP_SAMPLE:
            return self._draw(desc, info)
        main, self.rng = self.rng, self.sample_rng
        try:
            return self._draw(desc, info)
        finally:
            self.rng = main

    def _draw(self, desc, info):
        if self.rng.random() >= self.job_odds:
            return None, desc, False, ""
        kinds = self.possible(desc, info)
        kind = kinds[int(self.rng.integers(0, len(kinds)))]
        memory = self.env.memory
        edge_first = info["edge_first"]
        nodes, edges = info["nodes"], info["edges"]
        edge = self.between(0, edges - 1) if edges else 0
        if desc.op == OP_SAMPLE and info["picks"]:
            # an edge that a pick takes, so that the fault shows
            edge = info["pick_edges"][self.between(0, len(info["pick_edges"]) - 1)]
        indptr = info.get("graph_indptr", info["indptr"])
        indices = info.get("graph_indices", info["indices"])

        if kind == "desc_fetch":
            if desc.ext:
                line = "first" if self.rng.random() < 0.5 else "second"
                return kind, desc, line, f"descriptor fetch fails on the {line} line of the pair"
            return kind, desc, True, "descriptor fetch fails"

        if kind == "desc_check":
            # a generator without extended jobs draws no extended fault either
            fields = BAD_FIELDS + (BAD_EXT_FIELDS if self.gen.ext_odds else ())
            change = fields[int(self.rng.integers(0, len(fields)))]
            if desc.ext and change.get("op") == 7:
                # ext with op 7 is the extension mark, which passes without a record
                change = {"op": 6}
            if not check(desc.copy(**change)):
                # op 5 on a sampled job with R = K and INT32 output is a valid SAMPLE job
                change = dict(change, op=6)
            return kind, desc.copy(**change), False, f"descriptor changed to {change}"

        if kind == "index_range":
            index = desc.feat_rows + int(self.rng.choice([0, 1, self.between(2, 1 << 20),
                                                          0xFFFFFFFF - desc.feat_rows]))
            memory.write(desc.col_base + 4 * (edge_first + edge), struct.pack("<I", index))
            return kind, desc, False, f"edge {edge_first + edge} names row {index}"

        if kind == "rowptr_bad":
            slot = self.between(1, nodes - 1)
            addr = desc.rowptr_base + 4 * (desc.node_first + slot)
            final = int(indptr[-1]) + edge_first
            before = int(indptr[slot - 1]) + edge_first
            if before > 0 and self.rng.random() < 0.5:
                value = self.between(max(0, before - 40), before - 1)
            else:
                value = min(0xFFFFFFFF, final + self.between(1, 40))
            memory.write(addr, struct.pack("<I", value))
            return kind, desc, False, f"row pointer {desc.node_first + slot} set to {value}"

        if kind == "rowptr_read":
            slot = self.between(0, nodes)
            self.fail_line(desc.rowptr_base + 4 * (desc.node_first + slot))
            return kind, desc, False, f"row-pointer line of node {desc.node_first + slot} fails"

        if kind == "index_read":
            self.fail_line(desc.col_base + 4 * (edge_first + edge))
            return kind, desc, False, f"index line of edge {edge_first + edge} fails"

        if kind == "weight_read":
            self.fail_line(desc.weight_base + 4 * (edge_first + edge))
            return kind, desc, False, f"weight line of edge {edge_first + edge} fails"

        # a failed fill reaches every request that joined it, whatever its job, so the table
        # is taken out of the generator's list and no later job shares it
        row = int(indices[edge])
        start = desc.feat_base + row * desc.feat_stride
        lines = list(range(start // LINE * LINE, start + desc.row_bytes, LINE))
        line = lines[int(self.rng.integers(0, len(lines)))]
        self.fail_line(line)
        self.gen.tables = [t for t in self.gen.tables if t[1] != desc.feat_base]
        return kind, desc, False, f"feature line {line:#x} of row {row} fails"


def abort_delay(rng, estimate):
    """Cycles from the last doorbell to the abort, mostly inside the batch's run."""
    return int(rng.uniform(0.0, 1.0) * max(200, estimate))


def rows_fully_written(env, job):
    """Leading rows of a job, in node order, every byte of which the write port took."""
    d, res = job.desc, job.result
    count = 0
    for node in res.row_order:
        addr = d.out_base + node * d.out_stride
        if all(env.out_mem.written[a] for a in range(addr, addr + d.out_row_bytes)):
            count += 1
        else:
            break
    return count


def prefix_problems(env, job, rows, fill):
    """An aborted job's rows: the first rows as the model's, the next one partly written at
    most, and every other byte of the region untouched."""
    d, res = job.desc, job.result
    written = set(res.row_order)
    position = {node: i for i, node in enumerate(res.row_order)}
    for node in range(d.node_first, d.node_first + d.node_count):
        addr = d.out_base + node * d.out_stride
        got = env.memory.read(addr, d.out_stride)
        size = d.out_row_bytes
        gap = got[size:]
        if gap != bytes([fill]) * len(gap):
            return [f"node {node}: bytes between rows written"]
        i = position.get(node)
        if node in written and i < rows:
            if got[:size] != res.rows[node]:
                return [f"node {node}: row {i} of the written prefix differs from the model"]
        elif node in written and i == rows:
            want = res.rows[node]
            if any(g != w and g != fill for g, w in zip(got[:size], want)):
                return [f"node {node}: partly written row differs from the model"]
        elif got[:size] != bytes([fill]) * size:
            return [f"node {node}: row past the written prefix was touched"]
    return []


def truncated(desc, info, nodes):
    """The first nodes of a job, for the independent check of a job that stopped early."""
    indptr = info["indptr"][:nodes + 1]
    edges = int(indptr[-1]) if len(indptr) else 0
    part = dict(info, indptr=indptr, indices=info["indices"][:edges],
                weights=None if info["weights"] is None else info["weights"][:edges])
    return desc.copy(node_count=nodes), part


def empty_region(env, desc, info, fill):
    """Output region of a job that must write nothing."""
    start = desc.out_base + desc.node_first * desc.out_stride
    size = info["nodes"] * desc.out_stride
    if size and env.memory.read(start, size) != bytes([fill]) * size:
        return ["output region written by a job that must write nothing"]
    return []


def tally(kinds):
    return {kind: kinds.count(kind) for kind in KINDS if kind in kinds}
