import numpy as np
import pytest

from abx_model import (Allocator, Descriptor, Engine, Memory, Record, bursts_of, fp, place_job,
                       predicted_counters, resolve_write_faults, rows_in_okay_bursts, run_job)
from abx_model.desc import (BAD_FEAT_ALIGN, BAD_FEAT_FIT, BAD_FEAT_STRIDE, BAD_IN_FMT, BAD_OP,
                            BAD_OUT_ALIGN, BAD_OUT_FMT, BAD_OUT_STRIDE, BAD_RESERVED, BAD_ROW_LEN,
                            BAD_STREAM_ALIGN, BAD_WFRAC, ERR_DESC_CHECK, ERR_DESC_FETCH,
                            ERR_FEAT_READ, ERR_INDEX_RANGE, ERR_INDEX_READ, ERR_ROWPTR_BAD,
                            ERR_ROWPTR_READ, ERR_WEIGHT_READ, IN_FP32, IN_INT8, OP_MEAN, OP_SUM,
                            OP_WSUM, OUT_BF16, OUT_INT32, STATUS_ERROR, STATUS_INVALID, STATUS_OK,
                            check)

rng = np.random.default_rng(5)
MEM = 1 << 22


def make_job(indptr, indices, rows=40, r=16, op=OP_SUM, weights=None, **kw):
    mem = Memory(MEM)
    alloc = Allocator(0x1000, MEM - 0x1000)
    codes = fp.bits32(rng.standard_normal((rows, r)).astype(np.float32))
    desc = place_job(mem, alloc, indptr, indices, codes, Descriptor(job_id=9, op=op, row_len=r, **kw),
                     weights=weights)
    return mem, desc


def simple_graph():
    indptr = np.array([0, 3, 3, 3, 7, 8, 12])
    indices = rng.integers(0, 40, 12)
    return indptr, indices


def test_descriptor_round_trip():
    d = Descriptor(job_id=0x1234, op=4, in_fmt=1, out_fmt=1, relu=1, bypass=1, irq_en=1, fence=1,
                   int8_scale=0x3E000000, node_first=7, node_count=99, rowptr_base=0x123456789AB0,
                   row_len=1024, wfrac=0, col_base=0xABCDEF0124, feat_stride=2048,
                   weight_base=0x40, out_stride=4096, feat_base=0x7FFF00000040, feat_rows=5,
                   feat_lines=160, out_base=0x200000002)
    assert Descriptor.from_bytes(d.to_bytes()) == d


def test_clean_job_writes_every_row():
    indptr, indices = simple_graph()
    mem, desc = make_job(indptr, indices)
    res = run_job(mem, desc, ring=2, ring_index=5)
    assert res.record == Record(9, 2, STATUS_OK, 0, 5, 0, 0, 6, 0)
    assert res.row_order == list(range(6))
    assert res.rows[1] == bytes(64)
    assert res.edges == 12


@pytest.mark.parametrize("field,value,bit", [
    ("row_len", 0, BAD_ROW_LEN), ("row_len", 1025, BAD_ROW_LEN), ("op", 5, BAD_OP),
    ("in_fmt", 3, BAD_IN_FMT), ("out_fmt", 3, BAD_OUT_FMT), ("out_fmt", OUT_INT32, BAD_OUT_FMT),
    ("feat_base", 0x1020, BAD_FEAT_ALIGN), ("feat_rows", 0, BAD_FEAT_FIT),
    ("feat_lines", 1, BAD_FEAT_FIT), ("feat_base", (1 << 48) - 64 * 448, BAD_FEAT_FIT), ("feat_stride", 62, BAD_FEAT_STRIDE),
    ("feat_stride", 66, BAD_FEAT_STRIDE), ("out_stride", 62, BAD_OUT_STRIDE),
    ("out_stride", 65, BAD_OUT_STRIDE), ("out_base", 0x1002, BAD_OUT_ALIGN),
    ("col_base", 0x1002, BAD_STREAM_ALIGN), ("rowptr_base", 0x1001, BAD_STREAM_ALIGN),
    ("wfrac", 3, BAD_WFRAC), ("reserved0", 1 << 19, BAD_RESERVED), ("reserved5", 1, BAD_RESERVED),
    ("reserved11", 1, BAD_RESERVED), ("reserved15", 0x8000, BAD_RESERVED)])
def test_descriptor_check_bits(field, value, bit):
    d = Descriptor(row_len=16, feat_stride=8192, feat_rows=4, feat_lines=449, out_stride=8192,
                   feat_base=0x1000, out_base=0x2000, rowptr_base=0x3000, col_base=0x4000)
    assert check(d) == 0
    bad = d.copy(**{field: value})
    raw = Descriptor.from_bytes(bad.to_bytes())
    assert check(raw) == 1 << bit
    mem = Memory(0x10000)
    res = run_job(mem, raw)
    assert (res.record.status, res.record.err, res.record.bad) == (STATUS_INVALID, ERR_DESC_CHECK, 1 << bit)
    assert not res.rows and not res.feature_lines


def test_weight_alignment_only_for_weighted_sum():
    d = Descriptor(row_len=16, feat_stride=64, feat_rows=4, feat_lines=4, out_stride=64,
                   weight_base=0x1002)
    assert check(d) == 0
    assert check(d.copy(op=OP_WSUM)) == 1 << BAD_STREAM_ALIGN
    assert check(d.copy(op=OP_WSUM, in_fmt=IN_INT8, wfrac=5, weight_base=0)) == 0


def test_index_out_of_range_names_node_and_edge():
    indptr, indices = simple_graph()
    indices[5] = 40
    mem, desc = make_job(indptr, indices)
    res = run_job(mem, desc)
    r = res.record
    assert (r.status, r.err, r.node, r.edge, r.rows_written) == (STATUS_ERROR, ERR_INDEX_RANGE, 3, 5, 3)
    assert res.row_order == [0, 1, 2]


def test_feature_read_error_first_failing_node_in_csr_order():
    indptr, indices = simple_graph()
    mem, desc = make_job(indptr, indices)
    bad_row = int(indices[9])
    mem.read_fault_lines.add(desc.feat_base + bad_row * desc.feat_stride // 64 * 64)
    res = run_job(mem, desc)
    first_edge = next(e for e in range(12) if indices[e] == bad_row)
    node = int(np.searchsorted(indptr, first_edge, side="right") - 1)
    assert (res.record.err, res.record.node, res.record.edge) == (ERR_FEAT_READ, node, first_edge)
    assert res.row_order == list(range(node))


@pytest.mark.parametrize("which,code", [("col", ERR_INDEX_READ), ("weight", ERR_WEIGHT_READ)])
def test_stream_read_errors(which, code):
    indptr = np.arange(0, 200, 4)
    indices = rng.integers(0, 40, 196)
    weights = fp.bits32(np.ones(196, np.float32))
    mem, desc = make_job(indptr, indices, op=OP_WSUM, weights=weights)
    base = desc.col_base if which == "col" else desc.weight_base
    line = (base + 4 * 100) // 64 * 64
    mem.read_fault_lines.add(line)
    res = run_job(mem, desc)
    edge = max(0, (line - base + 3) // 4)
    assert (res.record.err, res.record.edge, res.record.node) == (code, edge, edge // 4)
    assert res.record.rows_written == edge // 4


def test_rowptr_checks():
    indptr = np.array([0, 40, 24, 48])
    indices = rng.integers(0, 40, 48)
    mem, desc = make_job(indptr, indices)
    res = run_job(mem, desc)
    assert (res.record.err, res.record.node, res.record.rows_written) == (ERR_ROWPTR_BAD, 1, 1)
    indptr = np.arange(0, 400, 2)
    mem, desc = make_job(indptr, rng.integers(0, 40, 398))
    mem.read_fault_lines.add((desc.rowptr_base + 4 * 50) // 64 * 64)
    res = run_job(mem, desc)
    first = ((desc.rowptr_base + 4 * 50) // 64 * 64 - desc.rowptr_base) // 4
    assert (res.record.err, res.record.node) == (ERR_ROWPTR_READ, first - 1)


def test_descriptor_fetch_error_record():
    res = run_job(Memory(64), Descriptor(job_id=5), ring=3, ring_index=17, fetch_error=True)
    assert res.record == Record(0, 3, STATUS_ERROR, ERR_DESC_FETCH, 17)


def test_split_threshold_does_not_enter_the_bits():
    # the model numbers edges across segments, so a hub gives the same row whatever the threshold
    indptr = np.array([0, 5000])
    indices = rng.integers(0, 40, 5000)
    mem, desc = make_job(indptr, indices, r=64)
    a = run_job(mem, desc).rows[0]
    x = fp.from_bits32(np.frombuffer(mem.read(desc.feat_base, 40 * 256), "<u4").reshape(40, 64))
    s = [None] * 8
    for j, i in enumerate(indices):
        s[j % 8] = x[i] if s[j % 8] is None else fp.add(s[j % 8], x[i])
    t = lambda p, q: fp.add(p, q)
    want = t(t(t(s[0], s[1]), t(s[2], s[3])), t(t(s[4], s[5]), t(s[6], s[7])))
    assert a == fp.bits32(want).astype("<u4").tobytes()


def test_bursts_stop_at_4k_and_gaps():
    indptr = np.zeros(101, int)
    mem, desc = make_job(indptr, np.zeros(0, int), r=16)
    desc = desc.copy(out_base=0x10000 - 64 * 10, out_stride=64)
    res = run_job(mem, desc)
    bursts = bursts_of(res)
    assert [len(b.beats) for b in bursts] == [10, 16, 16, 16, 16, 16, 10]
    assert all(s == (1 << 64) - 1 for b in bursts for _, s in b.beats)
    desc = desc.copy(out_base=0x20000, out_stride=128, out_fmt=OUT_BF16)
    bursts = bursts_of(run_job(mem, desc))
    assert len(bursts) == 100 and all(b.beats[0][1] == (1 << 32) - 1 for b in bursts)
    desc = desc.copy(out_base=0x30010, out_stride=32, out_fmt=OUT_BF16, node_count=5)
    bursts = bursts_of(run_job(mem, desc))
    assert [len(b.beats) for b in bursts] == [3]
    assert [s for _, s in bursts[0].beats] == [((1 << 48) - 1) << 16, (1 << 64) - 1, (1 << 48) - 1]


def test_write_fault_resolution():
    indptr = np.zeros(101, int)
    mem, desc = make_job(indptr, np.zeros(0, int), r=16)
    desc = desc.copy(out_base=0x10000 - 64 * 10, out_stride=64)
    res = run_job(mem, desc)
    assert resolve_write_faults(res, {0x10000 + 64 * 5}) == 10
    assert resolve_write_faults(res, set()) is None
    okay = set(bursts_of(res)[0].lines)
    assert rows_in_okay_bursts(res, okay) == 10


def test_arbitration_priority_then_round_robin():
    eng = Engine()
    eng.cpl_size_log2 = 4
    for r, pri in enumerate([1, 3, 1, 3]):
        ring = eng.rings[r]
        ring.size_log2, ring.enable, ring.priority, ring.tail = 3, 1, pri, 2
    order = [eng.dispatch() for _ in range(8)]
    assert order == [(1, 0), (3, 0), (1, 1), (3, 1), (0, 0), (2, 0), (0, 1), (2, 1)]
    assert eng.dispatch() is None


def test_full_completion_ring_holds_dispatch():
    eng = Engine()
    eng.cpl_size_log2 = 2
    ring = eng.rings[0]
    ring.size_log2, ring.enable, ring.tail = 4, 1, 10
    assert [eng.dispatch() for _ in range(4)] == [(0, 0), (0, 1), (0, 2), None]
    eng.cpl_prod, eng.reserved = 3, 0
    assert eng.dispatch() is None
    eng.cpl_cons = 1
    assert eng.dispatch() == (0, 3)


def test_counters_of_clean_jobs():
    indptr, indices = simple_graph()
    mem, desc = make_job(indptr, indices, r=16)
    res = run_job(mem, desc)
    c = predicted_counters([res])
    assert c["EDGES"] == 12 and c["ROWS"] == 6
    assert c["FEAT_BEATS"] == 12
    assert c["PF_N"] == res.index_lines >= 1
    col_lines = set(range(desc.col_base // 64 * 64, desc.col_base + 48, 64))
    ptr_lines = set(range(desc.rowptr_base // 64 * 64, desc.rowptr_base + 28, 64))
    assert sorted(res.desc_lines) == sorted(list(col_lines) + list(ptr_lines))


def test_mean_output_bf16_row():
    indptr = np.array([0, 3])
    mem, desc = make_job(indptr, np.array([1, 2, 3]), r=8, op=OP_MEAN, out_fmt=OUT_BF16)
    res = run_job(mem, desc)
    assert len(res.rows[0]) == 16
    assert res.desc.in_fmt == IN_FP32


def test_engine_records_irq_and_first_error():
    mem = Memory(MEM)
    alloc = Allocator(0x10000, MEM - 0x10000)
    eng = Engine()
    eng.cpl_base, eng.cpl_size_log2 = 0x1000, 4
    ring = eng.rings[2]
    ring.base, ring.size_log2, ring.enable = 0x8000, 3, 1
    indptr, indices = simple_graph()
    codes = fp.bits32(rng.standard_normal((40, 16)).astype(np.float32))
    good = place_job(mem, alloc, indptr, indices, codes, Descriptor(job_id=1, row_len=16, irq_en=1))
    bad = good.copy(job_id=2, op=7)
    for i, d in enumerate((good, bad, good.copy(job_id=3, row_len=0))):
        mem.write(0x8000 + 64 * i, d.to_bytes())
    ring.tail = 3
    results = eng.dispatch_all(mem)
    assert [r.record.job_id for r in results] == [1, 2, 3]
    assert [r.record.ring_index for r in results] == [0, 1, 2]
    assert eng.irq_status == 0b011 and eng.cpl_prod == 3
    assert (eng.error.valid, eng.error.job_id, eng.error.status) == (1, 2, STATUS_INVALID)
    eng.irq_enable = 2
    assert eng.irq == 1
