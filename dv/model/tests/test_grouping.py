from collections import Counter

import numpy as np
import pytest

from abx_model import Allocator, Descriptor, Memory, fp, lane_groups, place_job, run_job
from abx_model.desc import (IN_BF16, IN_FP32, OP_MAX, OP_MEAN, OP_MIN, OP_SUM, OP_WSUM, OUT_BF16,
                            OUT_FP32)
from abx_model.reduce import LANES, grouped_reduce, output_row, reduce_node, reduce_nodes, row_slot

rng = np.random.default_rng(23)

SHORT_ROWS = range(1, 33)
SUMS = (OP_SUM, OP_WSUM, OP_MEAN)
SPECIAL = np.array([0x00000000, 0x80000000, 0x7FC00000, 0xFFC00005, 0x7F800001, 0x7F800000,
                    0xFF800000, 0x00000001, 0x80000001], np.uint32)


def short_degrees(nodes):
    # mostly small nodes, so that many last groups are partial, with a few up to 40 edges
    small = rng.integers(0, 9, nodes)
    large = rng.integers(9, 41, nodes)
    return np.where(rng.random(nodes) < 0.2, large, small)


def cancelling_codes(rows, r, in_fmt):
    # mixed signs over a wide exponent range, so that a change of order changes the bits
    x = rng.standard_normal((rows, r)) * np.exp2(rng.integers(-10, 24, (rows, r)))
    bits = x.astype(np.float32).view(np.uint32)
    return (bits >> 16).astype(np.uint32) if in_fmt == IN_BF16 else bits


def special_codes(rows, r, in_fmt):
    bits = rng.choice(SPECIAL, (rows, r)).astype(np.uint32)
    bits = np.where(rng.random((rows, r)) < 0.5, cancelling_codes(rows, r, IN_FP32), bits)
    return (bits >> 16).astype(np.uint32) if in_fmt == IN_BF16 else bits


def node_inputs(degrees, codes, op):
    raw, weights = [], []
    for d in degrees:
        raw.append(codes[rng.integers(0, codes.shape[0], d)])
        w = fp.bits32((rng.standard_normal(d) * 3).astype(np.float32)) if op == OP_WSUM else None
        weights.append(w)
    return raw, weights


def outputs(accs, raw, desc):
    return [output_row(acc, desc, len(rows)).tobytes() for acc, rows in zip(accs, raw)]


@pytest.mark.parametrize("r", SHORT_ROWS)
@pytest.mark.parametrize("grouping", ["own", "shared", "packed"])
def test_every_edge_takes_one_position(r, grouping):
    degrees = short_degrees(60)
    k = LANES // row_slot(r)
    groups = lane_groups(degrees, r, grouping)
    cells = Counter(c for g in groups for c in g if c is not None)
    assert all(len(g) == k for g in groups)
    assert set(cells.values()) == {1}
    assert set(cells) == {(n, e) for n, d in enumerate(degrees) for e in range(d)}
    for g in groups:
        edges = [c for c in g if c is not None]
        assert edges == sorted(edges)
        if grouping == "own":
            assert len({n for n, _ in edges}) == 1


@pytest.mark.parametrize("r", SHORT_ROWS)
def test_shared_blocks_are_aligned(r):
    degrees = short_degrees(80)
    k = LANES // row_slot(r)
    for g in lane_groups(degrees, r, "shared"):
        nodes = {c[0] for c in g if c is not None}
        for node in nodes:
            where = [i for i, c in enumerate(g) if c is not None and c[0] == node]
            count = len(where)
            if count == k:
                continue
            block = 1 << (count - 1).bit_length()
            assert where == list(range(where[0], where[0] + count))
            assert where[0] % block == 0
            edges = [g[i][1] for i in where]
            # only a node's last group is partial
            assert edges[-1] == degrees[node] - 1


def test_shared_layout_by_hand():
    # R = 8: k = 8, blocks of 4, 2, 1 and 1 for degrees 3, 2, 1 and 1, then a full group
    groups = lane_groups([3, 2, 1, 1, 8, 5, 2], 8, "shared")
    assert groups[0] == [(0, 0), (0, 1), (0, 2), None, (1, 0), (1, 1), (2, 0), (3, 0)]
    assert groups[1] == [(4, e) for e in range(8)]
    assert groups[2] == [(5, 0), (5, 1), (5, 2), (5, 3), (5, 4), None, None, None]
    assert groups[3] == [(6, 0), (6, 1), None, None, None, None, None, None]
    assert len(groups) == 4
    assert len(lane_groups([3, 2, 1, 1, 8, 5, 2], 8, "own")) == 7


def test_shared_group_value_is_the_tree_over_the_node_rows():
    x = [np.float32(v) for v in (1e8, 3.0, -1e8, 0.5, 2.0**-20)]
    rows = [np.array([v], np.float32) for v in x]
    got = grouped_reduce([rows[:3], rows[3:5]], 8, fp.add, "shared")
    assert fp.bits32(got[0]) == fp.bits32(np.float32(np.float32(x[0] + x[1]) + x[2]))
    assert fp.bits32(got[1]) == fp.bits32(np.float32(x[3] + x[4]))


@pytest.mark.parametrize("r", SHORT_ROWS)
@pytest.mark.parametrize("in_fmt,out_fmt", [(IN_FP32, OUT_FP32), (IN_BF16, OUT_BF16),
                                            (IN_FP32, OUT_BF16)])
@pytest.mark.parametrize("op", SUMS + (OP_MAX, OP_MIN))
def test_shared_groups_give_the_same_bits(r, in_fmt, out_fmt, op):
    degrees = short_degrees(48)
    codes = special_codes(64, r, in_fmt) if op in (OP_MAX, OP_MIN) else cancelling_codes(64, r, in_fmt)
    raw, weights = node_inputs(degrees, codes, op)
    desc = Descriptor(op=op, in_fmt=in_fmt, out_fmt=out_fmt, row_len=r)
    reference = [reduce_node(rows, desc, w) if len(rows) else None for rows, w in zip(raw, weights)]
    own = reduce_nodes(raw, desc, weights, "own")
    shared = reduce_nodes(raw, desc, weights, "shared")
    want = outputs(reference, raw, desc)
    assert outputs(own, raw, desc) == want
    assert outputs(shared, raw, desc) == want
    # the accumulators themselves, before normalization, carry the same bits
    for a, b in zip(reference, shared):
        if a is not None:
            assert np.array_equal(fp.bits32(a), fp.bits32(b))


@pytest.mark.parametrize("r", SHORT_ROWS)
@pytest.mark.parametrize("in_fmt", [IN_FP32, IN_BF16])
@pytest.mark.parametrize("op", [OP_MAX, OP_MIN])
def test_packed_groups_give_the_same_bits_for_max_and_min(r, in_fmt, op):
    degrees = short_degrees(48)
    raw, _ = node_inputs(degrees, special_codes(64, r, in_fmt), op)
    desc = Descriptor(op=op, in_fmt=in_fmt, out_fmt=OUT_FP32, row_len=r)
    own = reduce_nodes(raw, desc, None, "own")
    packed = reduce_nodes(raw, desc, None, "packed")
    assert outputs(packed, raw, desc) == outputs(own, raw, desc)


@pytest.mark.parametrize("r", [1, 8, 9, 16, 17, 32])
def test_packed_groups_change_sums(r):
    # rows that straddle an unaligned block are added in another order, which the
    # comparisons above would catch; packing is refused for sums for that reason
    degrees = short_degrees(64)
    raw, _ = node_inputs(degrees, cancelling_codes(64, r, IN_FP32), OP_SUM)
    rows = [fp.from_bits32(x) for x in raw]
    own = grouped_reduce(rows, r, fp.add, "own")
    packed = grouped_reduce(rows, r, fp.add, "packed")
    differ = sum(1 for a, b in zip(own, packed)
                 if a is not None and not np.array_equal(fp.bits32(a), fp.bits32(b)))
    assert differ > 0
    desc = Descriptor(op=OP_SUM, row_len=r)
    with pytest.raises(ValueError):
        reduce_nodes(raw, desc, None, "packed")


@pytest.mark.parametrize("op", SUMS + (OP_MAX, OP_MIN))
def test_jobs_give_the_same_rows_under_each_grouping(op):
    mem = Memory(1 << 22)
    alloc = Allocator(0x1000, (1 << 22) - 0x1000)
    for r in (3, 8, 12, 16, 24, 32):
        degrees = short_degrees(70)
        indptr = np.concatenate([[0], np.cumsum(degrees)])
        indices = rng.integers(0, 50, int(indptr[-1]))
        codes = cancelling_codes(50, r, IN_FP32)
        weights = fp.bits32(rng.standard_normal(len(indices)).astype(np.float32)) if op == OP_WSUM else None
        desc = place_job(mem, alloc, indptr, indices, codes, Descriptor(op=op, row_len=r),
                         weights=weights)
        own = run_job(mem, desc)
        groupings = ["shared", "packed"] if op in (OP_MAX, OP_MIN) else ["shared"]
        for grouping in groupings:
            other = run_job(mem, desc, grouping=grouping)
            assert other.rows == own.rows and other.record == own.record
