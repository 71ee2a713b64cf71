import struct

import numpy as np
import pytest

from abx_model import (Allocator, Descriptor, Engine, Memory, bursts_of, fp, place_job,
                       predicted_counters, resolve_write_faults, run_job)
from abx_model.desc import (BAD_EXT_RING, BAD_FANOUT, BAD_FEAT_FIT, BAD_OP, BAD_OUT_FMT,
                            BAD_ROW_LEN, BAD_SAMPLE_OP, BAD_WFRAC, ERR_DESC_CHECK,
                            ERR_INDEX_RANGE, ERR_INDEX_READ, ERR_ROWPTR_BAD, IN_BF16, IN_FP32,
                            IN_INT8, OP_MEAN, OP_SAMPLE, OP_SUM, OUT_BF16, OUT_FP32, OUT_INT32,
                            STATUS_ERROR, STATUS_INVALID, STATUS_OK, check)
from test_sampling import reference_picks

MEM = 1 << 23
PAD = 0xFFFFFFFF
rng = np.random.default_rng(23)


def sample_desc(indptr, indices, fanout, replace, seed, node_first=0, feat_rows=None,
                out_gap=0, out_offset=0, mem=None, alloc=None, **fields):
    """Place the graph of a SAMPLE job. The feature table is never read, so it only gets an
    address and a size. indptr covers nodes 0 to node_first + count."""
    mem = mem or Memory(MEM)
    alloc = alloc or Allocator(0x1000, MEM - 0x1000)
    indptr = np.asarray(indptr, np.int64)
    indices = np.asarray(indices, np.int64)
    feat_rows = feat_rows or int(indices.max(initial=0)) + 1
    rowptr = alloc.take(4 * len(indptr), 64)
    mem.write(rowptr, indptr.astype("<u4").tobytes())
    col = alloc.take(4 * max(1, len(indices)), 64)
    mem.write(col, indices.astype("<u4").tobytes())
    count = len(indptr) - 1 - node_first
    out_stride = 4 * fanout + out_gap
    out = alloc.take(out_stride * (node_first + count) + 2 * 64, 64) + out_offset
    values = dict(job_id=5, op=OP_SAMPLE, in_fmt=IN_INT8, out_fmt=OUT_INT32, row_len=fanout,
                  node_first=node_first, node_count=count, rowptr_base=rowptr, col_base=col,
                  feat_base=1 << 40, feat_stride=fanout, feat_rows=feat_rows,
                  feat_lines=-(-feat_rows * fanout // 64), out_base=out, out_stride=out_stride,
                  ext=1, sample=1, replace=replace, fanout=fanout, seed=seed)
    values.update(fields)
    return mem, Descriptor(**values)


def expected_rows(desc, indptr, indices):
    """Rows of every node from the independent sampler, as uint32 words."""
    rows = np.full((desc.node_count, desc.fanout), PAD, np.uint32)
    for i in range(desc.node_count):
        node = desc.node_first + i
        b, d = int(indptr[node]), int(indptr[node + 1] - indptr[node])
        positions, _ = reference_picks(desc.seed, node, d, desc.fanout, desc.replace)
        rows[i, :len(positions)] = [indices[b + p] for p in positions]
    return rows


def model_rows(res):
    return np.array([np.frombuffer(res.rows[n], "<u4") for n in res.row_order], np.uint32)


def graph(degrees, node_first=0, identity=False, columns=5000):
    degrees = [0] * node_first + list(degrees)
    indptr = np.concatenate([[0], np.cumsum(degrees)]).astype(np.int64)
    edges = int(indptr[-1])
    indices = np.arange(edges) if identity else rng.integers(0, columns, edges)
    return indptr, indices


# rows

@pytest.mark.parametrize("replace", [0, 1])
@pytest.mark.parametrize("fanout", [1, 10, 64])
def test_rows_against_independent_sampler(fanout, replace):
    degrees = [0, 1, fanout - 1, fanout, fanout + 1, 100_000, 0, fanout + 1, 3]
    indptr, indices = graph(degrees, node_first=37)
    seed = int(rng.integers(0, 1 << 63)) << 1 | 1
    mem, desc = sample_desc(indptr, indices, fanout, replace, seed, node_first=37)
    assert check(desc) == 0
    res = run_job(mem, desc)
    assert res.record.status == STATUS_OK and res.record.rows_written == len(degrees)
    assert res.row_order == list(range(37, 37 + len(degrees)))
    want = expected_rows(desc, indptr, indices)
    assert np.array_equal(model_rows(res), want)
    assert all(len(res.rows[n]) == 4 * fanout for n in res.row_order)
    assert not res.feature_lines and res.index_lines == 0 and res.weight_lines == 0

    # degree-0 nodes write the pad word alone, other nodes d' indices and then the pad
    live = (want != PAD).sum(axis=1)
    assert list(live) == [0 if d == 0 else fanout if replace else min(d, fanout)
                          for d in degrees]
    assert res.record.to_bytes()[16:20] == struct.pack("<I", len(degrees))


@pytest.mark.parametrize("replace", [0, 1])
@pytest.mark.parametrize("fanout", [1, 10, 64])
def test_rows_name_edges_of_their_node(fanout, replace):
    """With col[e] = e every word names its own edge: without replacement the first d'
    words are distinct positions of the node, with replacement any positions of it."""
    degrees = [1, fanout - 1, fanout, fanout + 1, 2 * fanout + 7, 100_000]
    degrees = [d for d in degrees if d]
    indptr, indices = graph(degrees, node_first=3, identity=True)
    mem, desc = sample_desc(indptr, indices, fanout, replace, 0xD1CE << 20 | fanout,
                            node_first=3, feat_rows=int(indptr[-1]))
    res = run_job(mem, desc)
    for node, row in zip(res.row_order, model_rows(res)):
        b, d = int(indptr[node]), int(indptr[node + 1] - indptr[node])
        count = fanout if replace else min(d, fanout)
        words = [int(w) for w in row[:count]]
        assert all(b <= w < b + d for w in words)
        assert all(w == PAD for w in row[count:])
        if not replace:
            assert len(set(words)) == count
            if d <= fanout:
                assert words == list(range(b, b + d))


def test_rows_follow_the_output_port_rules():
    """Rows of 40 bytes, 4 bytes apart, starting inside a line: bursts strobe exactly the row
    bytes, each once, with the model's words."""
    indptr, indices = graph([0, 3, 11, 50, 10, 1] * 20)
    mem, desc = sample_desc(indptr, indices, 10, 0, 77, out_gap=4, out_offset=24)
    res = run_job(mem, desc)
    written = {}
    for burst in bursts_of(res):
        assert len(burst.beats) <= 16 and burst.addr % 64 == 0
        assert burst.addr // 4096 == (burst.addr + 64 * len(burst.beats) - 1) // 4096
        for line, (data, strobe) in zip(burst.lines, burst.beats):
            for i in range(64):
                if strobe >> i & 1:
                    assert line + i not in written
                    written[line + i] = data[i]
    want = {}
    rows = expected_rows(desc, indptr, indices)
    for i, row in enumerate(rows):
        start = desc.out_base + i * desc.out_stride
        for k, byte in enumerate(row.astype("<u4").tobytes()):
            want[start + k] = byte
    assert written == want

    # a failing burst names the first node with a byte in it
    bursts = bursts_of(res)
    second = bursts[1]
    assert resolve_write_faults(res, {second.lines[-1]}) == min(second.nodes)


# a SAMPLE job and an aggregation job with the same seed

def aggregate_over(rows, features, op):
    """NumPy sum or mean over the neighbors listed in SAMPLE rows, in float64 then FP32."""
    out = np.zeros((len(rows), features.shape[1]), np.float32)
    for i, row in enumerate(rows):
        neighbors = [int(w) for w in row if w != PAD]
        if neighbors:
            total = features[neighbors].astype(np.float64).sum(axis=0)
            out[i] = total / len(neighbors) if op == OP_MEAN else total
    return out


@pytest.mark.parametrize("op", [OP_SUM, OP_MEAN])
@pytest.mark.parametrize("replace", [0, 1])
def test_aggregation_over_sample_rows(op, replace):
    fanout, r, table = 16, 24, 300
    degrees = [0, 1, 2, 8, 15, 16, 17, 40, 100_000, 0, 5, 16]
    indptr, indices = graph(degrees, node_first=9, columns=table)
    seed = 0x0BADC0FFEE0DDF00D
    mem = Memory(MEM)
    alloc = Allocator(0x1000, MEM - 0x1000)
    # small integers, so sums are exact in FP32 and any summation order gives the same bits
    features = rng.integers(-1000, 1001, (table, r)).astype(np.float32)
    mem, sample = sample_desc(indptr, indices, fanout, replace, seed, node_first=9,
                              feat_rows=table, mem=mem, alloc=alloc)
    listed = model_rows(run_job(mem, sample))
    assert np.array_equal(listed, expected_rows(sample, indptr, indices))

    aggregate = place_job(mem, alloc, indptr, indices, fp.bits32(features),
                          Descriptor(job_id=6, op=op, row_len=r, node_first=9, ext=1, sample=1,
                                     replace=replace, fanout=fanout, seed=seed))
    res = run_job(mem, aggregate)
    assert res.record.status == STATUS_OK
    got = np.array([np.frombuffer(res.rows[n], "<f4") for n in res.row_order])
    want = aggregate_over(listed, features, op)
    count = (listed != PAD).sum(axis=1)
    if op == OP_SUM:
        assert np.array_equal(got.view(np.uint32), want.view(np.uint32))
    else:
        exact = count > 0
        power = exact & (count & (count - 1) == 0)
        assert np.array_equal(got[power].view(np.uint32), want[power].view(np.uint32))
        ulp = np.spacing(np.abs(want[exact]))
        assert np.all(np.abs(got[exact] - want[exact]) <= ulp)
    assert np.all(got[count == 0].view(np.uint32) == 0)
    assert res.pick_count == int(count.sum())


# descriptor check

def check_base(**fields):
    values = dict(op=OP_SAMPLE, in_fmt=IN_INT8, out_fmt=OUT_INT32, row_len=10, feat_stride=10,
                  feat_rows=4, feat_lines=4, out_stride=40, feat_base=0x1000, out_base=0x2000,
                  rowptr_base=0x3000, col_base=0x4000, ext=1, sample=1, fanout=10, seed=3)
    values.update(fields)
    return Descriptor(**values)


@pytest.mark.parametrize("fields,bits", [
    ({}, 0),
    ({"in_fmt": IN_FP32, "feat_stride": 40}, 0),
    ({"in_fmt": IN_BF16, "feat_stride": 20, "replace": 1}, 0),
    ({"relu": 1, "bypass": 0, "int8_scale": 0x7FC00000, "weight_base": 0x1003}, 0),
    ({"row_len": 64, "fanout": 64, "feat_stride": 64, "out_stride": 256}, 0),
    ({"ext": 0}, 1 << BAD_OP | 1 << BAD_OUT_FMT),
    ({"ext": 0, "out_fmt": OUT_FP32}, 1 << BAD_OP),
    ({"sample": 0}, 1 << BAD_OP | 1 << BAD_OUT_FMT),
    ({"sample": 0, "fanout": 0}, 1 << BAD_OP | 1 << BAD_OUT_FMT),
    ({"row_len": 11, "feat_stride": 11, "out_stride": 44}, 1 << BAD_SAMPLE_OP),
    ({"fanout": 9}, 1 << BAD_SAMPLE_OP),
    ({"out_fmt": OUT_FP32}, 1 << BAD_SAMPLE_OP),
    ({"out_fmt": OUT_BF16}, 1 << BAD_SAMPLE_OP),
    ({"out_fmt": 3}, 1 << BAD_OUT_FMT | 1 << BAD_SAMPLE_OP),
    ({"op": 6}, 1 << BAD_OP | 1 << BAD_OUT_FMT),
    ({"op": 7}, 1 << BAD_OP | 1 << BAD_OUT_FMT),
    ({"op": 6, "out_fmt": OUT_FP32}, 1 << BAD_OP),
    ({"fanout": 0, "row_len": 0}, 1 << BAD_FANOUT | 1 << BAD_ROW_LEN),
    ({"fanout": 65, "row_len": 65, "feat_stride": 65, "feat_lines": 5, "out_stride": 260},
     1 << BAD_FANOUT),
    ({"wfrac": 2}, 1 << BAD_WFRAC),
    ({"feat_rows": 0}, 1 << BAD_FEAT_FIT),
    ({"feat_rows": 7, "feat_lines": 1}, 1 << BAD_FEAT_FIT),
])
def test_check_of_op_5(fields, bits):
    d = Descriptor.from_bytes(check_base(**fields).to_bytes())
    assert check(d) == bits
    res = run_job(Memory(0x10000), d.copy(node_count=4))
    if bits:
        assert (res.record.status, res.record.err, res.record.bad) == (STATUS_INVALID,
                                                                       ERR_DESC_CHECK, bits)
        assert not res.rows and not res.picks and res.pick_count == 0
    else:
        assert res.record.status == STATUS_OK and len(res.rows) == 4


def test_check_of_op_5_in_a_two_entry_ring():
    d = check_base()
    assert check(d, ring_entries=2) == 1 << BAD_EXT_RING | 1 << BAD_OP | 1 << BAD_OUT_FMT
    assert check(d.copy(out_fmt=OUT_FP32, row_len=3), ring_entries=2) == (1 << BAD_EXT_RING
                                                                          | 1 << BAD_OP)

    # through the command side, where only the descriptor's slot is read
    mem = Memory(1 << 20)
    eng = Engine(memory=mem)
    eng.cpl_base, eng.cpl_size_log2 = 0x100, 4
    ring = eng.rings[0]
    ring.base, ring.size_log2, ring.enable = 0x10000, 1, 1
    mem.write(ring.base, d.to_bytes()[:64])
    ring.tail = 1
    (res,) = eng.dispatch_all()
    assert (res.record.status, res.record.bad) == (STATUS_INVALID, 1 << BAD_EXT_RING | 1 << BAD_OP
                                                   | 1 << BAD_OUT_FMT)
    assert ring.head == 1


def test_sample_job_posted_as_a_pair():
    indptr, indices = graph([3, 0, 70])
    mem, desc = sample_desc(indptr, indices, 8, 0, 99)
    eng = Engine(memory=mem)
    eng.cpl_base, eng.cpl_size_log2 = 0x100, 4
    ring = eng.rings[2]
    ring.base, ring.size_log2, ring.enable = 0x7C0000, 3, 1
    mem.write(ring.slot_addr(0), desc.to_bytes())
    mem.write(ring.slot_addr(2), desc.copy(job_id=8, op=OP_SUM, out_fmt=OUT_FP32,
                                           out_stride=64).to_bytes())
    ring.tail = 4
    first, second = eng.dispatch_all()
    assert (first.record.job_id, first.record.ring_index, first.record.status) == (5, 0, STATUS_OK)
    assert (second.record.job_id, second.record.ring_index) == (8, 2)
    assert np.array_equal(model_rows(first), expected_rows(desc, indptr, indices))
    assert ring.head == 4


# errors

def out_of_order(indptr, node, fanout, seed_from):
    """A seed whose pick i of node has a higher position than pick i + 1, on index lines
    apart from each other and from every earlier pick, and that pick's index."""
    d = int(indptr[node + 1] - indptr[node])
    b = int(indptr[node])
    line = lambda p: (b + p) // 16
    for seed in range(seed_from, seed_from + 2000):
        p, _ = reference_picks(seed, node, d, fanout, 0)
        for i in range(len(p) - 1):
            if p[i] > p[i + 1]:
                earlier = {line(q) for q in p[:i]}
                if line(p[i]) != line(p[i + 1]) and not {line(p[i]), line(p[i + 1])} & earlier:
                    return seed, p, i
                break
    raise AssertionError("no seed orders two picks against their positions")


@pytest.mark.parametrize("kind", ["range", "line"])
def test_error_at_first_failing_pick(kind):
    degrees = [5, 0, 12, 3000, 40, 0, 9]
    node_first = 2
    indptr, indices = graph(degrees, node_first=node_first, columns=400)
    failing = node_first + 3
    seed, p, i = out_of_order(indptr, failing, 12, 1)
    mem, desc = sample_desc(indptr, indices, 12, 0, seed, node_first=node_first, feat_rows=400)
    b = int(indptr[failing])
    early, late = b + p[i], b + p[i + 1]
    assert early > late
    for e in (early, late):
        if kind == "range":
            mem.write(desc.col_base + 4 * e, struct.pack("<I", 400 + e % 3))
        else:
            mem.read_fault_lines.add((desc.col_base + 4 * e) // 64 * 64)
    # an edge that no pick takes fails neither way
    unpicked = next(e for e in range(b, b + 3000) if e - b not in p)
    mem.write(desc.col_base + 4 * unpicked, struct.pack("<I", 0xFFFFFFFF))

    res = run_job(mem, desc)
    rec = res.record
    code = ERR_INDEX_RANGE if kind == "range" else ERR_INDEX_READ
    assert (rec.status, rec.err, rec.node, rec.edge) == (STATUS_ERROR, code, failing, early)
    assert rec.rows_written == 3 and res.row_order == [2, 3, 4]
    assert failing not in res.rows and failing + 1 not in res.rows
    clean = expected_rows(desc, indptr, indices)[:3]
    assert np.array_equal(model_rows(res), clean)

    # every node before a row-pointer error counts its picks, the failing pick included
    c = predicted_counters([res])
    picks = sum(min(d, 12) for d in degrees)
    assert (c["PICKS"], c["PICK_LOOKUP"], c["ROWS"]) == (picks, picks, 3)
    assert not res.feature_lines


def test_rowptr_error_stops_the_picks():
    indptr, indices = graph([4, 20, 7, 9])
    mem, desc = sample_desc(indptr, indices, 6, 1, 5)
    mem.write(desc.rowptr_base + 4 * 3, struct.pack("<I", int(indptr[-1]) + 1))
    res = run_job(mem, desc)
    assert (res.record.err, res.record.node, res.record.edge) == (ERR_ROWPTR_BAD, 2, 0)
    assert res.row_order == [0, 1] and res.pick_count == 12


def test_unread_arrays_never_fail_a_sample_job():
    indptr, indices = graph([30, 2, 64, 0])
    mem, desc = sample_desc(indptr, indices, 16, 0, 8, weight_base=0x600000)
    for e in range(int(indptr[-1])):
        mem.read_fault_lines.add((desc.weight_base + 4 * e) // 64 * 64)
    mem.read_fault_lines.add(desc.feat_base)
    res = run_job(mem, desc)
    assert res.record.status == STATUS_OK and not res.feature_lines
    c = predicted_counters([res])
    picks = 16 + 2 + 16
    assert (c["PICKS"], c["PICK_LOOKUP"], c["EDGES"], c["ROWS"]) == (picks, picks, picks, 4)
    assert (c["FEAT_BEATS"], c["PF_N"], c["PICK_REPLACE"]) == (0, 0, res.pick_replacements)
    replaced = sum(reference_picks(8, n, d, 16, 0)[1] for n, d in enumerate([30, 2, 64, 0]))
    assert res.pick_replacements == replaced
    lines = {(desc.col_base + 4 * (int(indptr[n]) + p)) // 64 * 64
             for n in range(4) for p in reference_picks(8, n, int(indptr[n + 1] - indptr[n]),
                                                        16, 0)[0]}
    assert set(res.pick_lines) == lines
