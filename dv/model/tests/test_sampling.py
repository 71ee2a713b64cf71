import struct

import numpy as np
import pytest
from randomgen import ThreeFry

from abx_model import (Allocator, Descriptor, Engine, Memory, Record, fp, node_picks, place_job,
                       predicted_counters, run_job, sampled_degree, threefry2x32, uniforms)
from abx_model.desc import (BAD_EXT_RESERVED, BAD_EXT_RING, BAD_FANOUT, BAD_OP, BAD_OUT_FMT,
                            BAD_RESERVED, BAD_SAMPLE_OP, ERR_DESC_CHECK, ERR_DESC_FETCH,
                            ERR_FEAT_READ, ERR_INDEX_RANGE, ERR_INDEX_READ, ERR_WEIGHT_READ,
                            EXT_MARK, IN_INT8, OP_MAX, OP_MEAN, OP_SAMPLE, OP_SUM, OP_WSUM,
                            OUT_INT32, STATUS_ERROR, STATUS_INVALID, STATUS_OK, check,
                            is_ext_mark)

MASK64 = (1 << 64) - 1
MEM = 1 << 22
rng = np.random.default_rng(11)


# independent sampler on randomgen's ThreeFry

def reference_words(seed, node, count):
    """u_0 .. u_{count-1} from randomgen, which adds one to the counter before each block."""
    if count == 0:
        return []
    generator = ThreeFry(key=seed, counter=((node << 32) - 1) & MASK64, number=2, width=32)
    return [int(v) for v in generator.random_raw(count)]


def reference_picks(seed, node, degree, fanout, replace):
    """(positions, Floyd replacements) written from the sampling rule, on randomgen words."""
    if degree == 0:
        return [], 0
    if not replace and degree <= fanout:
        return list(range(degree)), 0
    u = reference_words(seed, node, fanout)
    if replace:
        return [int(np.uint64(u[i]) * np.uint64(degree) >> np.uint64(32)) for i in range(fanout)], 0
    out, replaced = [], 0
    for i in range(fanout):
        top = degree - fanout + i
        candidate = (u[i] * (top + 1)) // (1 << 32)
        if candidate in out:
            candidate = top
            replaced += 1
        out.append(candidate)
    return out, replaced


# generator

def test_threefry_known_block():
    assert threefry2x32(0x2222222211111111, 6, 7) == (0x36E7F0AB, 0x20BA3A0B)


def test_threefry_against_randomgen_many_keys_and_counters():
    keys = [0, MASK64, 0x2222222211111111, 1 << 63, 0xFFFFFFFF, 0xFFFFFFFF00000000]
    keys += [int(a) << 32 | int(b) for a, b in rng.integers(0, 1 << 32, (60, 2))]
    counters = [(0, 0), (0xFFFFFFFF, 0xFFFFFFFF), (31, 0), (0, 0xFFFFFFFF), (1, 1)]
    checked = 0
    for key in keys:
        cases = counters + [(int(a), int(b)) for a, b in rng.integers(0, 1 << 32, (20, 2))]
        for c0, c1 in cases:
            counter = ((c1 << 32) | c0) - 1 & MASK64
            want = ThreeFry(key=key, counter=counter, number=2, width=32).random_raw(2)
            assert threefry2x32(key, c0, c1) == (int(want[0]), int(want[1])), (hex(key), c0, c1)
            checked += 1
    assert checked == len(keys) * 25


@pytest.mark.parametrize("count", [1, 2, 3, 10, 25, 63, 64])
def test_word_order_within_and_across_blocks(count):
    for _ in range(20):
        seed = int(rng.integers(0, 1 << 63)) * 2 + 1
        node = int(rng.integers(0, 1 << 32))
        assert uniforms(seed, node, count) == reference_words(seed, node, count)


def test_threefry_depends_on_every_input():
    base = threefry2x32(0x0123456789ABCDEF, 3, 9)
    assert threefry2x32(0x0123456789ABCDEE, 3, 9) != base
    assert threefry2x32(0x1123456789ABCDEF, 3, 9) != base
    assert threefry2x32(0x0123456789ABCDEF, 2, 9) != base
    assert threefry2x32(0x0123456789ABCDEF, 3, 8) != base


# picks

FANOUTS = (1, 2, 10, 25, 63, 64)


@pytest.mark.parametrize("replace", [0, 1])
@pytest.mark.parametrize("fanout", FANOUTS)
def test_picks_against_independent_sampler(fanout, replace):
    degrees = {0, 1, 2, fanout - 1, fanout, fanout + 1, 2 * fanout, 100_000, 0xFFFFFFFF}
    degrees |= {int(d) for d in rng.integers(1, 5000, 20)}
    for degree in sorted(d for d in degrees if d >= 0):
        for _ in range(6):
            seed = int(rng.integers(0, 1 << 62)) << 2 | int(rng.integers(0, 4))
            node = int(rng.integers(0, 1 << 32))
            got = node_picks(seed, node, degree, fanout, replace)
            want, replaced = reference_picks(seed, node, degree, fanout, replace)
            assert got.positions == want, (seed, node, degree)
            assert got.replacements == replaced
            assert got.degree == sampled_degree(degree, fanout, replace)


@pytest.mark.parametrize("fanout", FANOUTS)
def test_positions_distinct_and_in_range(fanout):
    for degree in (1, fanout, fanout + 1, 3 * fanout + 5, 100_000):
        for node in range(40):
            seed = int(rng.integers(0, 1 << 63))
            p = node_picks(seed, node, degree, fanout, 0).positions
            assert len(p) == min(degree, fanout)
            assert len(set(p)) == len(p)
            assert all(0 <= x < degree for x in p)
            q = node_picks(seed, node, degree, fanout, 1).positions
            assert len(q) == fanout and all(0 <= x < degree for x in q)


def test_small_nodes_take_every_edge_in_order():
    for fanout in FANOUTS:
        for degree in range(1, fanout + 1):
            picks = node_picks(12345, 7, degree, fanout, 0)
            assert picks.positions == list(range(degree)) and not picks.generated


def test_floyd_replacements_occur_and_are_counted():
    # with K close to d most candidates collide, so replacements must show
    total = 0
    for node in range(200):
        picks = node_picks(99, node, 66, 64, 0)
        _, replaced = reference_picks(99, node, 66, 64, 0)
        assert picks.replacements == replaced
        total += replaced
    assert total > 200


def test_with_replacement_repeats_positions():
    repeats = sum(len(set(node_picks(5, n, 8, 64, 1).positions)) < 64 for n in range(10))
    assert repeats == 10


def test_sample_is_a_function_of_seed_node_and_degree():
    a = node_picks(0xABCDEF, 1000, 500, 20, 0).positions
    assert node_picks(0xABCDEF, 1000, 500, 20, 0).positions == a
    assert node_picks(0xABCDEE, 1000, 500, 20, 0).positions != a
    assert node_picks(0xABCDEF, 1001, 500, 20, 0).positions != a
    assert node_picks(0xABCDEF, 1000, 501, 20, 0).positions != a


# descriptor and check

def ext_desc(**fields):
    values = dict(row_len=16, feat_stride=64, feat_rows=4, feat_lines=4, out_stride=64,
                  feat_base=0x1000, out_base=0x2000, rowptr_base=0x3000, col_base=0x4000, ext=1,
                  sample=1, replace=0, fanout=10, seed=0x1122334455667788)
    values.update(fields)
    return Descriptor(**values)


def test_pair_round_trip_and_layout():
    d = ext_desc(job_id=77, replace=1, fanout=64, seed=0xFEDCBA9876543210)
    raw = d.to_bytes()
    assert len(raw) == 128
    w = struct.unpack("<32I", raw)
    assert w[0] >> 31 == 1
    assert w[16] == EXT_MARK and is_ext_mark(w[16])
    assert w[17] == 1 | 2 | 64 << 8
    assert (w[18], w[19]) == (0x76543210, 0xFEDCBA98)
    assert not any(w[20:])
    assert Descriptor.from_bytes(raw) == d
    assert Descriptor.from_pair(raw[:64], raw[64:]) == d
    assert len(d.copy(ext=0).to_bytes()) == 64
    assert Descriptor.from_bytes(raw[:64]).ext == 1


def test_mark_is_bit_31_with_op_7():
    assert is_ext_mark(0x80070000) and is_ext_mark(0x800700FF)
    assert not is_ext_mark(0x00070000) and not is_ext_mark(0x80060000)


@pytest.mark.parametrize("fields,bits", [
    ({}, 0),
    ({"fanout": 0}, 1 << BAD_FANOUT),
    ({"fanout": 65}, 1 << BAD_FANOUT),
    ({"fanout": 127}, 1 << BAD_FANOUT),
    ({"fanout": 1}, 0),
    ({"fanout": 64}, 0),
    ({"sample": 0, "fanout": 0}, 0),
    ({"sample": 0, "fanout": 100, "replace": 1}, 0),
    ({"sample": 0, "ext_reserved1": 1 << 2}, 1 << BAD_EXT_RESERVED),
    ({"ext_reserved1": 1 << 15}, 1 << BAD_EXT_RESERVED),
    ({"ext_reserved1": 1 << 31}, 1 << BAD_EXT_RESERVED),
    ({"ext_reserved": (0,) * 11 + (1,)}, 1 << BAD_EXT_RESERVED),
    ({"ext_reserved": (1 << 31,) + (0,) * 11}, 1 << BAD_EXT_RESERVED),
    ({"ext_word0": 0}, 1 << BAD_EXT_RESERVED),
    ({"ext_word0": EXT_MARK | 1}, 1 << BAD_EXT_RESERVED),
    ({"ext_word0": EXT_MARK | 1 << 19}, 1 << BAD_EXT_RESERVED),
    ({"ext_word0": 0x80060000}, 1 << BAD_EXT_RESERVED),
    ({"fanout": 0, "ext_word0": 0}, 1 << BAD_FANOUT | 1 << BAD_EXT_RESERVED),
    ({"op": OP_SAMPLE}, 1 << BAD_SAMPLE_OP),
    ({"op": OP_SAMPLE, "in_fmt": IN_INT8, "out_fmt": OUT_INT32, "row_len": 10, "feat_stride": 10},
     0),
    ({"op": OP_SAMPLE, "sample": 0, "out_fmt": OUT_INT32, "row_len": 10},
     1 << BAD_OP | 1 << BAD_OUT_FMT),
    ({"reserved0": 1 << 22}, 1 << BAD_RESERVED),
])
def test_extension_check_bits(fields, bits):
    d = ext_desc(**fields)
    parsed = Descriptor.from_bytes(d.to_bytes())
    assert check(parsed) == bits
    res = run_job(Memory(0x10000), parsed)
    if bits:
        rec = res.record
        assert (rec.status, rec.err, rec.bad) == (STATUS_INVALID, ERR_DESC_CHECK, bits)
        assert res.record.to_bytes()[20:24] == struct.pack("<I", bits)
        assert not res.picks and not res.rows


def test_two_entry_ring_fails_with_ext_ring_only():
    d = ext_desc(fanout=0, ext_word0=0)
    assert check(d, ring_entries=2) == 1 << BAD_EXT_RING
    assert check(d.copy(row_len=0), ring_entries=2) == 1 << BAD_EXT_RING | 1
    assert check(d, ring_entries=4) == 1 << BAD_FANOUT | 1 << BAD_EXT_RESERVED
    assert check(d.copy(ext=0), ring_entries=2) == 0


def test_record_mask_holds_sixteen_bits():
    rec = Record(bad=0xF001)
    assert Record.from_bytes(rec.to_bytes())[0].bad == 0xF001


# sampled jobs

def make_sampled(indptr, indices, rows=40, r=16, op=OP_SUM, weights=None, **kw):
    mem = Memory(MEM)
    alloc = Allocator(0x1000, MEM - 0x1000)
    codes = fp.bits32(rng.standard_normal((rows, r)).astype(np.float32))
    base = Descriptor(job_id=3, op=op, row_len=r, **kw)
    desc = place_job(mem, alloc, indptr, indices, codes, base, weights=weights)
    return mem, alloc, codes, desc


def sampled_csr(desc, indptr, indices, weights=None):
    """CSR of the picked edges in pick order, from the independent sampler."""
    ptr, cols, wts = [0], [], []
    for i in range(len(indptr) - 1):
        node = desc.node_first + i
        b, d = int(indptr[i]), int(indptr[i + 1] - indptr[i])
        positions, _ = reference_picks(desc.seed, node, d, desc.fanout, desc.replace)
        cols += [int(indices[b + p]) for p in positions]
        if weights is not None:
            wts += [int(weights[b + p]) for p in positions]
        ptr.append(len(cols))
    picked = np.array(wts, np.uint32) if weights is not None else None
    return np.array(ptr), np.array(cols, np.int64), picked


@pytest.mark.parametrize("op", [OP_SUM, OP_MEAN, OP_MAX, OP_WSUM])
@pytest.mark.parametrize("replace", [0, 1])
def test_sampled_job_equals_unsampled_job_on_the_picks(op, replace):
    degree = [0, 1, 9, 10, 11, 40, 0, 0, 300, 3, 10]
    indptr = np.concatenate([[0], np.cumsum(degree)])
    indices = rng.integers(0, 40, indptr[-1])
    weights = None
    if op == OP_WSUM:
        weights = fp.bits32(rng.standard_normal(indptr[-1]).astype(np.float32))
    mem, alloc, codes, desc = make_sampled(indptr, indices, op=op, weights=weights)
    desc = desc.copy(ext=1, sample=1, replace=replace, fanout=10, seed=0x5EED0000CAFE)
    res = run_job(mem, desc)
    assert res.record.status == STATUS_OK and res.sampled
    ptr, cols, wts = sampled_csr(desc, indptr, indices, weights)
    plain = place_job(mem, alloc, ptr, cols, codes, desc.copy(ext=0, sample=0), weights=wts)
    want = run_job(mem, plain)
    assert [res.rows[n] for n in res.row_order] == [want.rows[n] for n in want.row_order]
    assert res.edges == want.edges == int(ptr[-1])
    assert res.pick_count == int(ptr[-1])
    assert res.pick_lookups == res.pick_count * (2 if op == OP_WSUM else 1)
    assert res.index_lines == res.weight_lines == 0
    # a sampled mean divides by d', so it differs from the unsampled mean over the graph
    full = run_job(mem, desc.copy(ext=0))
    if op == OP_MEAN:
        assert res.rows[8] != full.rows[8]
    assert res.rows[0] == full.rows[0] == bytes(64)


def test_sample_off_is_the_unsampled_job():
    indptr = np.array([0, 30, 45])
    indices = rng.integers(0, 40, 45)
    mem, _, _, desc = make_sampled(indptr, indices)
    plain = run_job(mem, desc)
    off = run_job(mem, desc.copy(ext=1, sample=0, fanout=3, replace=1, seed=7))
    assert off.rows == plain.rows and not off.sampled and off.pick_count == 0
    assert off.index_lines == plain.index_lines > 0


def test_counts_of_a_directed_job():
    degree = [66, 66, 5, 0, 200]
    indptr = np.concatenate([[0], np.cumsum(degree)])
    indices = rng.integers(0, 40, indptr[-1])
    weights = fp.bits32(np.ones(indptr[-1], np.float32))
    mem, _, _, desc = make_sampled(indptr, indices, op=OP_WSUM, weights=weights)
    desc = desc.copy(ext=1, sample=1, fanout=64, seed=42)
    res = run_job(mem, desc)
    replaced = sum(reference_picks(42, n, d, 64, 0)[1] for n, d in enumerate(degree))
    assert res.pick_count == 64 + 64 + 5 + 0 + 64
    assert res.pick_replacements == replaced > 0
    assert res.pick_lookups == 2 * res.pick_count
    lines = set()
    for n, d in enumerate(degree):
        for p in reference_picks(42, n, d, 64, 0)[0]:
            lines.add((desc.col_base + 4 * (indptr[n] + p)) // 64 * 64)
            lines.add((desc.weight_base + 4 * (indptr[n] + p)) // 64 * 64)
    assert set(res.pick_lines) == lines
    c = predicted_counters([res])
    assert (c["PICKS"], c["PICK_REPLACE"], c["PICK_LOOKUP"]) == (res.pick_count, replaced,
                                                                 2 * res.pick_count)
    assert c["PICK_HIT"] is None and c["PICK_MISS"] is None and c["PICK_MERGE"] is None
    assert c["PF_N"] == 0


def out_of_order_case(desc, degree, fanout):
    """Seed, picks and index i of a node whose pick i has a higher position than pick i + 1,
    with the index and weight lines of those two picks apart from each other and from every
    earlier pick."""
    line = lambda base, q: (base + 4 * q) // 64 * 64
    for seed in range(1, 1000):
        p = node_picks(seed, 0, degree, fanout, 0).positions
        for i in range(len(p) - 1):
            if p[i] > p[i + 1]:
                ok = all(line(base, p[i]) != line(base, p[i + 1])
                         and not {line(base, p[i]), line(base, p[i + 1])}
                         & {line(base, q) for q in p[:i]}
                         for base in (desc.col_base, desc.weight_base))
                if ok:
                    return seed, p, i
                break
    raise AssertionError("no seed gives two picks out of position order")


@pytest.mark.parametrize("kind", ["range", "col", "weight", "feature"])
def test_error_names_first_failing_pick_in_pick_order(kind):
    degree = 4000
    indptr = np.array([0, degree])
    indices = rng.integers(0, 38, degree)
    weights = fp.bits32(np.ones(degree, np.float32))
    mem, _, codes, desc = make_sampled(indptr, indices, op=OP_WSUM, weights=weights)
    seed, p, i = out_of_order_case(desc, degree, 20)
    desc = desc.copy(ext=1, sample=1, fanout=20, seed=seed)
    early, late = p[i], p[i + 1]          # early is picked first but has the higher position
    assert early > late
    if kind == "range":
        for q in (early, late):
            mem.write(desc.col_base + 4 * q, struct.pack("<I", 40 + q))
        code = ERR_INDEX_RANGE
    elif kind in ("col", "weight"):
        base = desc.col_base if kind == "col" else desc.weight_base
        for q in (early, late):
            mem.read_fault_lines.add((base + 4 * q) // 64 * 64)
        code = ERR_INDEX_READ if kind == "col" else ERR_WEIGHT_READ
    else:
        for q, row in ((early, 38), (late, 39)):
            mem.write(desc.col_base + 4 * q, struct.pack("<I", row))
            mem.read_fault_lines.add(desc.feat_base + desc.feat_stride * row)
        code = ERR_FEAT_READ
    res = run_job(mem, desc)
    assert (res.record.status, res.record.err, res.record.node) == (STATUS_ERROR, code, 0)
    assert res.record.edge == early
    assert res.record.rows_written == 0
    assert res.pick_count == 20
    assert predicted_counters([res])["PICKS"] == 20 and predicted_counters([res])["EDGES"] is None


def test_error_stays_in_csr_order_of_nodes():
    indptr = np.array([0, 100, 200])
    indices = rng.integers(0, 40, 200)
    mem, _, _, desc = make_sampled(indptr, indices)
    desc = desc.copy(ext=1, sample=1, fanout=8, seed=3)
    p1 = node_picks(3, 1, 100, 8, 0).positions
    mem.write(desc.col_base + 4 * (100 + p1[0]), struct.pack("<I", 1000))
    res = run_job(mem, desc)
    assert (res.record.err, res.record.node, res.record.edge) == (ERR_INDEX_RANGE, 1, 100 + p1[0])
    assert res.row_order == [0]
    unpicked = next(e for e in range(100) if e not in node_picks(3, 0, 100, 8, 0).positions)
    mem.write(desc.col_base + 4 * unpicked, struct.pack("<I", 1000))
    assert run_job(mem, desc).record.node == 1


# rings

def engine_with(mem, sizes, priorities=None):
    eng = Engine(memory=mem)
    eng.cpl_base, eng.cpl_size_log2 = 0x100, 5
    for r, size in enumerate(sizes):
        ring = eng.rings[r]
        ring.base, ring.size_log2, ring.enable = 0x10000 * (r + 1), size, 1
        ring.priority = (priorities or [0] * 4)[r]
    return eng


def post(mem, eng, ring, desc, parts=None):
    """Write desc into the ring's next slots; parts limits the slots written (1 for a half pair)."""
    r = eng.rings[ring]
    raw = desc.to_bytes()
    slots = [raw[i:i + 64] for i in range(0, len(raw), 64)]
    for k, slot in enumerate(slots[:parts]):
        mem.write(r.slot_addr(r.tail + k), slot)
    r.tail = (r.tail + len(slots[:parts])) % r.entries
    return (r.tail - len(slots[:parts])) % r.entries


def plain_job(mem, alloc, job_id, **kw):
    indptr = np.array([0, 30, 31, 100])
    indices = rng.integers(0, 40, 100)
    codes = fp.bits32(rng.standard_normal((40, 16)).astype(np.float32))
    desc = Descriptor(job_id=job_id, row_len=16, **kw)
    return place_job(mem, alloc, indptr, indices, codes, desc)


def ring_setup():
    mem = Memory(1 << 21)
    alloc = Allocator(0x80000, (1 << 21) - 0x80000)
    return mem, alloc


def test_pair_advances_head_by_two_and_wraps():
    mem, alloc = ring_setup()
    eng = engine_with(mem, [2, 0, 0, 0])
    d = plain_job(mem, alloc, 1).copy(ext=1, sample=1, fanout=3, seed=9)
    post(mem, eng, 0, plain_job(mem, alloc, 2))
    post(mem, eng, 0, plain_job(mem, alloc, 3))
    post(mem, eng, 0, plain_job(mem, alloc, 4))
    results = eng.dispatch_all()
    assert [r.record.job_id for r in results] == [2, 3, 4]
    assert eng.rings[0].head == 3
    # descriptor in slot 3, extension in slot 0
    assert post(mem, eng, 0, d) == 3 and eng.rings[0].tail == 1
    marks = []
    (res,) = eng.dispatch_all(marks=marks)
    assert eng.rings[0].head == 1 and not marks
    assert res.record == Record(1, 0, STATUS_OK, 0, 3, 0, 0, 3, 0) and res.sampled
    assert res.slot_reads == [0x10000 + 3 * 64, 0x10000]
    assert res.desc == d


def test_half_posted_pair_does_not_block_lower_rings():
    mem, alloc = ring_setup()
    eng = engine_with(mem, [3, 3, 0, 0], priorities=[3, 1, 0, 0])
    pair = plain_job(mem, alloc, 10).copy(ext=1, sample=1, fanout=5, seed=1)
    post(mem, eng, 0, pair, parts=1)
    post(mem, eng, 1, plain_job(mem, alloc, 20))
    post(mem, eng, 1, plain_job(mem, alloc, 21))
    assert not eng.eligible(0) and eng.rings[0].has_work()
    assert [r.record.job_id for r in eng.dispatch_all()] == [20, 21]
    assert eng.rings[0].head == 0
    r = eng.rings[0]
    mem.write(r.slot_addr(1), pair.ext_bytes())
    r.tail = 2
    post(mem, eng, 1, plain_job(mem, alloc, 22))
    order = eng.dispatch_all()
    assert [(x.record.ring, x.record.job_id) for x in order] == [(0, 10), (1, 22)]
    assert eng.rings[0].head == 2


def test_pair_in_two_entry_ring_fails_with_one_slot():
    mem, alloc = ring_setup()
    eng = engine_with(mem, [1, 0, 0, 0])
    pair = plain_job(mem, alloc, 30).copy(ext=1, sample=1, fanout=5, seed=1)
    post(mem, eng, 0, pair, parts=1)
    assert eng.eligible(0)
    (res,) = eng.dispatch_all()
    assert (res.record.status, res.record.err, res.record.bad) == (STATUS_INVALID, ERR_DESC_CHECK,
                                                                   1 << BAD_EXT_RING)
    assert eng.rings[0].head == 1 and len(res.slot_reads) == 1
    # the extension posted next is consumed without a record
    r = eng.rings[0]
    mem.write(r.slot_addr(1), pair.ext_bytes())
    r.tail = 0
    marks = []
    assert eng.dispatch_all(marks=marks) == [] and marks == [(0, 1)]
    assert r.head == 0 and eng.cpl_prod == 1 and eng.reserved == 0


def test_extension_slot_alone_is_consumed_silently():
    mem, alloc = ring_setup()
    eng = engine_with(mem, [3, 0, 0, 0])
    r = eng.rings[0]
    mem.write(r.slot_addr(0), Descriptor(ext=1).ext_bytes())
    r.tail = 1
    post(mem, eng, 0, plain_job(mem, alloc, 40))
    marks = []
    results = eng.dispatch_all(marks=marks)
    assert marks == [(0, 0)] and [x.record.ring_index for x in results] == [1]


@pytest.mark.parametrize("line", ["first", "second", "both"])
def test_fetch_errors_on_a_pair(line):
    mem, alloc = ring_setup()
    eng = engine_with(mem, [3, 0, 0, 0])
    pair = plain_job(mem, alloc, 50, irq_en=1).copy(ext=1, sample=1, fanout=5, seed=1)
    post(mem, eng, 0, plain_job(mem, alloc, 49))
    index = post(mem, eng, 0, pair)
    post(mem, eng, 0, plain_job(mem, alloc, 51))
    r = eng.rings[0]
    if line in ("first", "both"):
        mem.read_fault_lines.add(r.slot_addr(index))
    if line in ("second", "both"):
        mem.read_fault_lines.add(r.slot_addr(index + 1))
    marks = []
    results = eng.dispatch_all(marks=marks)
    records = [(x.record.job_id, x.record.ring_index, x.record.status, x.record.err)
               for x in results]
    fetch = (0, index, STATUS_ERROR, ERR_DESC_FETCH)
    if line == "first":
        assert records == [(49, 0, 0, 0), fetch, (51, 3, 0, 0)]
        assert marks == [(0, index + 1)]
    elif line == "second":
        assert records == [(49, 0, 0, 0), fetch, (51, 3, 0, 0)]
        assert marks == []
    else:
        assert records == [(49, 0, 0, 0), fetch, (0, index + 1, STATUS_ERROR, ERR_DESC_FETCH),
                           (51, 3, 0, 0)]
    assert r.head == 4
    assert eng.irq_status == 0b1010


def test_mark_takes_no_turn_and_no_completion_slot():
    mem, alloc = ring_setup()
    eng = engine_with(mem, [3, 3, 0, 0])
    r0 = eng.rings[0]
    mem.write(r0.slot_addr(0), Descriptor(ext=1).ext_bytes())
    r0.tail = 1
    post(mem, eng, 0, plain_job(mem, alloc, 60))
    post(mem, eng, 1, plain_job(mem, alloc, 61))
    post(mem, eng, 1, plain_job(mem, alloc, 62))
    order = eng.dispatch_all()
    assert [x.record.job_id for x in order] == [60, 61, 62]
    # with the completion ring full a marked slot is still consumed
    eng.cpl_cons = (eng.cpl_prod + 1) % 32
    assert not eng.cpl_slot_free()
    mem.write(r0.slot_addr(2), Descriptor(ext=1).ext_bytes())
    r0.tail = 3
    post(mem, eng, 1, plain_job(mem, alloc, 63))
    marks = []
    assert eng.dispatch_all(marks=marks) == [] and marks == [(0, 2)]
    assert r0.head == 3 and eng.rings[1].head == 2


def test_descriptor_with_ext_and_op_7_passes_as_marks():
    mem, alloc = ring_setup()
    eng = engine_with(mem, [3, 0, 0, 0])
    post(mem, eng, 0, plain_job(mem, alloc, 70).copy(op=7, ext=1, sample=1, fanout=4))
    post(mem, eng, 0, plain_job(mem, alloc, 71))
    marks = []
    results = eng.dispatch_all(marks=marks)
    assert marks == [(0, 0), (0, 1)] and [x.record.job_id for x in results] == [71]


# examples of the specification's sampling section

def test_specification_blocks():
    for seed, node, block, words in ((0, 0, 0, (0x6B200159, 0x99BA4EFE)),
                                     (0x2222222211111111, 7, 6, (0x36E7F0AB, 0x20BA3A0B))):
        assert threefry2x32(seed, block, node) == words
        counter = ((node << 32) | block) - 1 & MASK64
        assert tuple(int(v) for v in ThreeFry(key=seed, counter=counter, number=2,
                                              width=32).random_raw(2)) == words


@pytest.mark.parametrize("node,degree,fanout,replace,words,picks,replaced", [
    (7, 100, 5, 0, [0x0FA93B1D, 0x2FB72A85, 0x91CDEC88, 0xF80876B1, 0x1089B681],
     [5, 18, 55, 95, 6], 0),
    (7, 100, 5, 1, [0x0FA93B1D, 0x2FB72A85, 0x91CDEC88, 0xF80876B1, 0x1089B681],
     [6, 18, 56, 96, 6], 0),
    (7, 3, 5, 0, None, [0, 1, 2], 0),
    (7, 3, 5, 1, None, [0, 0, 1, 2, 0], 0),
    (0, 8, 6, 0, [0xF242819B, 0x0E6E85FA, 0x9E8BC6E4, 0x81DA2CD3, 0x18844DAE, 0xD8DED571],
     [2, 0, 3, 5, 6, 7], 3),
])
def test_specification_picks(node, degree, fanout, replace, words, picks, replaced):
    seed = 0x2222222211111111
    if words is not None:
        assert uniforms(seed, node, fanout) == words
    got = node_picks(seed, node, degree, fanout, replace)
    assert got.positions == picks and got.replacements == replaced
    assert reference_picks(seed, node, degree, fanout, replace) == (picks, replaced)
