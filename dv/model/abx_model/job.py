import struct
from dataclasses import dataclass, field

import numpy as np

from .desc import (ERR_DESC_CHECK, ERR_DESC_FETCH, ERR_FEAT_READ, ERR_INDEX_RANGE,
                   ERR_INDEX_READ, ERR_NONE, ERR_ROWPTR_BAD, ERR_ROWPTR_READ,
                   ERR_WEIGHT_READ, IN_BF16, IN_FP32, LINE, OP_WSUM, STATUS_ERROR,
                   STATUS_INVALID, STATUS_OK, Descriptor, check)
from .reduce import output_row, reduce_nodes, row_bytes_of
from .sample import node_picks


class Memory:
    """Flat little-endian memory with read and write fault lines (64-byte line addresses)."""

    def __init__(self, size, base=0):
        self.base = base
        self.data = bytearray(size)
        self.read_fault_lines = set()
        self.write_fault_lines = set()

    def write(self, addr, payload):
        offset = addr - self.base
        self.data[offset:offset + len(payload)] = payload

    def read(self, addr, length):
        offset = addr - self.base
        return bytes(self.data[offset:offset + length])

    def read_fails(self, addr, length=1):
        first = addr // LINE
        last = (addr + length - 1) // LINE
        return any(line * LINE in self.read_fault_lines for line in range(first, last + 1))

    def u32(self, addr):
        return struct.unpack("<I", self.read(addr, 4))[0]


@dataclass
class Record:
    job_id: int = 0
    ring: int = 0
    status: int = STATUS_OK
    err: int = ERR_NONE
    ring_index: int = 0
    node: int = 0
    edge: int = 0
    rows_written: int = 0
    bad: int = 0

    def to_bytes(self):
        w = [0] * 16
        w[0] = (self.job_id & 0xFFFF) | (self.ring & 3) << 16 | (self.status & 0xF) << 20 | (self.err & 0xFF) << 24
        w[1] = self.ring_index & 0xFFFF
        w[2] = self.node & 0xFFFFFFFF
        w[3] = self.edge & 0xFFFFFFFF
        w[4] = self.rows_written & 0xFFFFFFFF
        w[5] = self.bad & 0xFFFF
        return struct.pack("<16I", *w)

    @classmethod
    def from_bytes(cls, data):
        w = struct.unpack("<16I", bytes(data[:64]))
        return cls(job_id=w[0] & 0xFFFF, ring=(w[0] >> 16) & 3, status=(w[0] >> 20) & 0xF,
                   err=(w[0] >> 24) & 0xFF, ring_index=w[1] & 0xFFFF, node=w[2], edge=w[3],
                   rows_written=w[4], bad=w[5] & 0xFFFF), w


@dataclass
class JobResult:
    desc: Descriptor
    record: Record
    rows: dict = field(default_factory=dict)
    row_order: list = field(default_factory=list)
    feature_lines: list = field(default_factory=list)
    edges: int = 0
    index_lines: int = 0
    weight_lines: int = 0
    failed_node: int = None
    desc_lines: list = field(default_factory=list)
    sampled: bool = False
    picks: dict = field(default_factory=dict)        # node -> NodePicks, nodes handed out
    pick_count: int = 0
    pick_replacements: int = 0
    pick_lookups: int = 0
    pick_lines: list = field(default_factory=list)   # lines the picks need, each read at least once
    slot_reads: list = field(default_factory=list)   # ring slots read on the descriptor port

    def row_address(self, node):
        return self.desc.out_base + node * self.desc.out_stride


def _element_codes(raw_bytes, in_fmt):
    if in_fmt == IN_FP32:
        return np.frombuffer(raw_bytes, "<u4").astype(np.uint32)
    if in_fmt == IN_BF16:
        return np.frombuffer(raw_bytes, "<u2").astype(np.uint32)
    return np.frombuffer(raw_bytes, np.int8).astype(np.int64)


def lines_of(addr, length):
    return list(range(addr // LINE * LINE, addr + length, LINE)) if length else []


def stream_lines(base, first, end):
    """64-byte lines covered by elements [first, end) of a 4-byte array."""
    if end <= first:
        return 0
    return (base + 4 * end - 1) // LINE - (base + 4 * first) // LINE + 1


SAMPLE_PAD = 0xFFFFFFFF


def sample_row(columns, fanout):
    """Row of a SAMPLE job: the picked column indices in pick order, then the pad word."""
    words = list(columns) + [SAMPLE_PAD] * (fanout - len(columns))
    return struct.pack(f"<{fanout}I", *words)


def run_job(mem, desc, ring=0, ring_index=0, fetch_error=False, grouping="own", ring_entries=None):
    """Predict one job: its output rows, its completion record and its job-determined counts.
    grouping picks the lane groups of short rows (see reduce.lane_groups); every grouping
    that the specification allows gives the same rows. ring_entries is the size of the
    descriptor's ring (a pair in a ring of two entries fails the check).

    Rows are predicted as written when every write is answered OKAY; write faults are
    resolved by the writeback model from the bursts. A sampled job aggregates its picks
    in pick order in place of the node's edges, and a SAMPLE job writes their column
    indices instead (see sample_row)."""
    if fetch_error:
        # the record of a failed fetch never carries a job ID, on either line of a pair
        return JobResult(desc, Record(0, ring, STATUS_ERROR, ERR_DESC_FETCH, ring_index))
    bad = check(desc, ring_entries)
    record = Record(desc.job_id, ring, STATUS_OK, ERR_NONE, ring_index)
    result = JobResult(desc, record)
    if bad:
        record.status, record.err, record.bad = STATUS_INVALID, ERR_DESC_CHECK, bad
        return result
    if desc.node_count == 0:
        return result

    first, count = desc.node_first, desc.node_count
    pointer_addrs = [desc.rowptr_base + 4 * (first + i) for i in range(count + 1)]

    def fail(code, node, edge=0):
        record.status, record.err, record.node, record.edge = STATUS_ERROR, code, node, edge
        result.failed_node = node

    # pointer reads and checks in CSR order
    pointers = []
    for i, addr in enumerate(pointer_addrs):
        pointers.append(mem.u32(addr) if not mem.read_fails(addr, 4) else None)
    final = pointers[-1]
    limit = count
    for i in range(count):
        node = first + i
        start, end = pointers[i], pointers[i + 1]
        if start is None or end is None or final is None:
            fail(ERR_ROWPTR_READ, node)
            limit = i
            break
        if end < start or end > final:
            fail(ERR_ROWPTR_BAD, node)
            limit = i
            break

    # without the first pointer no edge is handed on, so no index line is read; a sampled
    # job gives the index streamer an empty range
    sampled = result.sampled = desc.sampled
    edge_first = pointers[0] if pointers[0] is not None else 0
    edge_last = final if final is not None and pointers[0] is not None else edge_first
    if sampled:
        edge_last = edge_first
    result.index_lines = stream_lines(desc.col_base, edge_first, edge_last)
    if desc.op == OP_WSUM:
        result.weight_lines = stream_lines(desc.weight_base, edge_first, edge_last)
    result.desc_lines = sorted({a // LINE * LINE for a in pointer_addrs})
    for base, used in ((desc.col_base, True), (desc.weight_base, desc.op == OP_WSUM)):
        if used and edge_last > edge_first:
            result.desc_lines += list(range((base + 4 * edge_first) // LINE * LINE,
                                            base + 4 * edge_last, LINE))

    # picks of every node handed out, whether or not the job fails later
    pick_lines = set()
    weighted = desc.op == OP_WSUM
    if sampled:
        for i in range(limit):
            node = first + i
            start = pointers[i]
            picks = node_picks(desc.seed, node, pointers[i + 1] - start, desc.fanout, desc.replace)
            result.picks[node] = picks
            result.pick_count += picks.degree
            result.pick_replacements += picks.replacements
            result.pick_lookups += picks.degree * (2 if weighted else 1)
            for p in picks.positions:
                pick_lines.add((desc.col_base + 4 * (start + p)) // LINE * LINE)
                if weighted:
                    pick_lines.add((desc.weight_base + 4 * (start + p)) // LINE * LINE)
    result.pick_lines = sorted(pick_lines)

    rb = desc.row_bytes
    sample_job = desc.sample_job
    gathered = []
    for i in range(limit):
        node = first + i
        start, end = pointers[i], pointers[i + 1]
        if sampled:
            node_edges = [start + p for p in result.picks[node].positions]
        else:
            node_edges = range(start, end)
        rows, weights, columns, error = [], [], [], None
        for e in node_edges:
            col_addr = desc.col_base + 4 * e
            if mem.read_fails(col_addr, 4):
                error = (ERR_INDEX_READ, e)
                break
            weight = 0
            if desc.op == OP_WSUM:
                weight_addr = desc.weight_base + 4 * e
                if mem.read_fails(weight_addr, 4):
                    error = (ERR_WEIGHT_READ, e)
                    break
                weight = mem.u32(weight_addr)
            index = mem.u32(col_addr)
            if index >= desc.feat_rows:
                error = (ERR_INDEX_RANGE, e)
                break
            if sample_job:
                columns.append(index)
                continue
            row_addr = desc.feat_base + index * desc.feat_stride
            result.feature_lines.extend(lines_of(row_addr, rb))
            if mem.read_fails(row_addr, rb):
                error = (ERR_FEAT_READ, e)
                break
            rows.append(_element_codes(mem.read(row_addr, rb), desc.in_fmt))
            weights.append(weight)
        if error:
            fail(error[0], node, error[1])
            break
        result.edges += len(node_edges)
        if sample_job:
            result.rows[node] = sample_row(columns, desc.fanout)
            result.row_order.append(node)
            continue
        gathered.append((node, np.stack(rows) if rows else np.zeros((0, desc.row_len)), weights))

    accs = reduce_nodes([g[1] for g in gathered], desc, [g[2] for g in gathered], grouping)
    for (node, rows, _), acc in zip(gathered, accs):
        result.rows[node] = row_bytes_of(output_row(acc, desc, len(rows)), desc.out_fmt)
        result.row_order.append(node)
    record.rows_written = len(result.row_order)
    return result
