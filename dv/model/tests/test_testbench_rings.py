import struct
import sys
from collections import Counter
from pathlib import Path

import numpy as np
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "tb"))
sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "tests"))

from abx_model import Descriptor, node_picks, run_job  # noqa: E402
from abx_model.desc import (BAD_EXT_RING, ERR_DESC_CHECK, ERR_DESC_FETCH, OUT_INT32,  # noqa: E402
                            STATUS_ERROR, STATUS_INVALID, STATUS_OK, check)
from abx_tb import graphs  # noqa: E402
from abx_tb.env import Env  # noqa: E402
from abx_tb.jobs import make_job  # noqa: E402
from abx_tb.random_faults import Faults  # noqa: E402
from abx_tb.random_job import RandomJobs  # noqa: E402
from abx_tb.sampling import pick_reads, reference_picks, sampled_graph  # noqa: E402


def bench(rings):
    """An environment without a simulator whose engine stands in for the block."""
    env = Env(dut=None, seed=5)
    env.engine.cpl_size_log2 = 6
    for ring, (size, priority) in rings.items():
        base = env.ring_alloc.take(64 << size, 64)
        env.rings[ring] = {"base": base, "size": size, "tail": 0}
        r = env.engine.rings[ring]
        r.base, r.size_log2, r.priority, r.enable = base, size, priority, 1
    return env


def job(env, **fields):
    indptr, indices = graphs.uniform(8, 20, 64, env.rng)
    return make_job(env, indptr, 16, indices=indices, rows=64, **fields)


def doorbell(env, ring):
    env.engine.rings[ring].tail = env.rings[ring]["tail"]


def record_key(record):
    return (record.ring, record.ring_index, record.job_id, record.status, record.err, record.bad,
            record.rows_written)


def run(env, marks):
    results = env.engine.dispatch_all(marks=marks)
    env.memory.read_fault_lines.clear()
    return results


def test_posted_pairs_predict_the_engines_records():
    env = bench({0: (3, 0), 1: (1, 0), 2: (3, 1)})
    marks, got = [], []
    for _ in range(7):
        env.post(0, job(env))
    doorbell(env, 0)
    got += run(env, marks)
    wrap = env.post(0, job(env, ext=1, sample=1, fanout=5, seed=77))
    assert (wrap.index, wrap.result.slot_reads) == (7, [env.slot_addr(0, 7), env.slot_addr(0, 0)])
    assert env.memory.read(env.slot_addr(0, 0), 64) == wrap.desc.ext_bytes()
    env.post(0, job(env, ext=1, sample=1, fanout=5, seed=78, replace=1), fetch_error="first")
    doorbell(env, 0)
    got += run(env, marks)
    env.post(0, job(env), fetch_error=True)
    env.post(0, job(env, ext=1, sample=0, fanout=99), fetch_error="second")
    env.post(0, job(env, ext=1, sample=1, fanout=64, seed=1), fetch_error="both")
    env.post_extension(0, Descriptor(ext=1))
    doorbell(env, 0)
    got += run(env, marks)
    assert env.post(0, job(env, ext=1, op=7)) is None
    doorbell(env, 0)
    got += run(env, marks)
    lone = env.post(1, job(env, ext=1, sample=1, fanout=3))
    doorbell(env, 1)
    got += run(env, marks)
    env.post_extension(1, lone.desc)
    doorbell(env, 1)
    got += run(env, marks)
    half = env.post(2, job(env, ext=1, sample=1, fanout=9, seed=3), parts=1)
    env.post(0, job(env))
    doorbell(env, 0)
    doorbell(env, 2)
    got += run(env, marks)
    assert env.engine.rings[2].head == 0
    env.post_second(half)
    doorbell(env, 2)
    got += run(env, marks)

    assert sorted(record_key(j.result.record) for j in env.submitted) == \
        sorted(record_key(g.record) for g in got)
    assert sorted(tuple(j.result.slot_reads) for j in env.submitted) == \
        sorted(tuple(g.slot_reads) for g in got)
    assert sorted(marks) == sorted((s.ring, s.index) for s in env.silent)
    assert len(marks) == 5
    statuses = Counter((g.record.status, g.record.err) for g in got)
    assert statuses[(STATUS_ERROR, ERR_DESC_FETCH)] == 5
    assert statuses[(STATUS_INVALID, ERR_DESC_CHECK)] == 1
    assert lone.result.record.bad == 1 << BAD_EXT_RING
    assert wrap.result.record.status == STATUS_OK and wrap.result.sampled


def test_half_posted_pair_keeps_its_second_slot_unposted():
    env = bench({0: (2, 0)})
    half = env.post(0, job(env, ext=1, sample=1, fanout=2, seed=5), parts=1)
    second = env.slot_addr(0, half.index + 1)
    assert env.memory.read(second, 64) != half.desc.ext_bytes()
    assert env.rings[0]["tail"] == 1
    with pytest.raises(ValueError):
        env.post_second(env.post(0, job(env)))
    env2 = bench({0: (2, 0)})
    half = env2.post(0, job(env2, ext=1, sample=1, fanout=2, seed=5), parts=1)
    env2.post_second(half)
    assert env2.memory.read(env2.slot_addr(0, 1), 64) == half.desc.ext_bytes()
    assert env2.rings[0]["tail"] == 2


def test_pick_reads_split():
    want = Counter({0x100: 1, 0x140: 2})
    picks = Counter({0x200: 1, 0x240: 2, 0x140: 1})
    good = Counter({0x100: 1, 0x140: 3, 0x200: 4, 0x240: 2})
    assert pick_reads(good, want, picks) == (7, [])
    count, problems = pick_reads(good - Counter({0x240: 1}), want, picks)
    assert problems and count == 6
    count, problems = pick_reads(good + Counter({0x100: 1}), want, picks)
    assert problems
    count, problems = pick_reads(good - Counter({0x140: 1}), want, picks)
    assert problems


def test_independent_sampler_agrees_with_the_model():
    rng = np.random.default_rng(3)
    for _ in range(300):
        degree = int(rng.choice([0, 1, 5, 63, 64, 65, 1000, 100_000]))
        fanout = int(rng.integers(1, 65))
        seed = int(rng.integers(0, 1 << 63))
        node = int(rng.integers(0, 1 << 32))
        for replace in (0, 1):
            assert node_picks(seed, node, degree, fanout, replace).positions == \
                reference_picks(seed, node, degree, fanout, replace)


def test_random_jobs_draw_every_kind_of_extension():
    env = Env(dut=None, seed=9)
    rng = np.random.default_rng([9, 0x61])
    gen = RandomJobs(env, rng)
    seen = Counter()
    for _ in range(60):
        desc, info = gen.draw()
        if not desc.ext:
            seen["plain"] += 1
            continue
        if not desc.sample:
            seen["off"] += 1
            continue
        seen["replace" if desc.replace else "floyd"] += 1
        seen[f"K={desc.fanout}"] += 1
        assert 1 <= desc.fanout <= 64
        pointer, columns, _, positions = sampled_graph(desc, info["graph_indptr"],
                                                       info["graph_indices"])
        assert np.array_equal(pointer, info["indptr"]) and np.array_equal(columns, info["indices"])
        assert info["picks"] == int(pointer[-1])
    assert min(seen["plain"], seen["off"], seen["replace"], seen["floyd"]) > 0
    plain = RandomJobs(Env(dut=None, seed=9), np.random.default_rng([9, 0x61]), ext_odds=0)
    assert not any(plain.draw()[0].ext for _ in range(20))


def test_random_extensions_draw_the_seed_ends():
    gen = RandomJobs(Env(dut=None, seed=9), np.random.default_rng([9, 0x61]), ext_odds=1)
    seeds = Counter(gen.extension(np.ones(8, np.int64), 64).get("seed") for _ in range(600))
    assert all(0 <= seed < 1 << 64 for seed in seeds)
    assert all(seeds[seed] for seed in (0, (1 << 64) - 1, 0xFFFFFFFF, 0xFFFFFFFF00000000))


def fields_of(desc):
    return (desc.op, desc.in_fmt, desc.out_fmt, desc.row_len, desc.node_first, desc.node_count,
            desc.feat_stride, desc.feat_rows, desc.out_stride, desc.relu, desc.fence, desc.ext,
            desc.sample, desc.replace, desc.fanout, desc.seed, desc.rowptr_base % 64,
            desc.col_base % 64)


def test_sample_jobs_leave_the_other_draws_alone():
    plain = RandomJobs(Env(dut=None, seed=9), np.random.default_rng([9, 0x61]))
    mixed = RandomJobs(Env(dut=None, seed=9), np.random.default_rng([9, 0x61]))
    extra = []
    for _ in range(80):
        assert fields_of(plain.draw()[0]) == fields_of(mixed.draw()[0])
        drawn = mixed.sample_job()
        if drawn is not None:
            extra.append(drawn)
    assert 1 <= len(extra) <= 20
    assert RandomJobs(Env(dut=None, seed=9), np.random.default_rng(1), ext_odds=0).sample_job() \
        is None


def test_sample_odds_leave_the_other_draws_alone():
    plain = RandomJobs(Env(dut=None, seed=9), np.random.default_rng([9, 0x61]))
    mixed = RandomJobs(Env(dut=None, seed=9), np.random.default_rng([9, 0x61]), sample_odds=0.5)
    extra = 0
    for _ in range(80):
        assert fields_of(plain.draw()[0]) == fields_of(mixed.draw()[0])
        extra += mixed.sample_job() is not None
    assert 25 <= extra <= 55


def test_sample_shortfall_names_what_a_run_lacks():
    import test_abx_random_mix as mix
    assert mix.sample_shortfall([(0, 1), (1, 64), (0, 64)], 3) == []
    assert mix.sample_shortfall([], 0) == []
    assert mix.sample_shortfall([(1, 5)], 1) == []
    assert len(mix.sample_shortfall([(0, 1), (0, 64)], 3)) == 2
    assert len(mix.sample_shortfall([(0, 7), (1, 7), (1, 7)], 3)) == 1
    assert len(mix.sample_shortfall([], 2)) == 3


def test_sample_jobs_against_the_random_mix_checks():
    mix = pytest.importorskip("test_abx_random_mix")
    env = Env(dut=None, seed=4)
    gen = RandomJobs(env, np.random.default_rng([4, 0x61]), ext_odds=0.9)
    seen = Counter()
    while sum(seen.values()) < 40:
        drawn = gen.sample_job()
        if drawn is None:
            continue
        desc, info = drawn
        result = run_job(env.memory, desc)
        if info["invalid"]:
            seen["invalid"] += 1
            assert check(desc) and result.record.status == STATUS_INVALID
            continue
        seen["replace" if desc.replace else "floyd"] += 1
        seen[f"K={desc.fanout}"] += 1
        assert check(desc) == 0 and desc.sample_job
        assert desc.row_len == desc.fanout and desc.out_fmt == OUT_INT32
        assert result.record.status == STATUS_OK and not result.feature_lines
        assert result.pick_count == info["picks"]
        for node, row in result.rows.items():
            env.memory.write(result.row_address(node), row)
        assert mix.check_sample(env, desc, info)[0] == []
        if result.row_order:
            node = result.row_order[-1]
            word = env.memory.u32(result.row_address(node))
            env.memory.write(result.row_address(node), struct.pack("<I", word ^ 1))
            assert mix.check_sample(env, desc, info)[0]
    assert min(seen["invalid"], seen["replace"], seen["floyd"], seen["K=1"] + seen["K=64"]) > 0


def test_faults_on_sample_jobs_hit_their_picks():
    env = Env(dut=None, seed=6)
    gen = RandomJobs(env, np.random.default_rng([6, 0x61]), ext_odds=0.9)
    faults = Faults(env, gen, np.random.default_rng([6, 0x66]), job_odds=1.0)
    kinds = Counter()
    while sum(kinds.values()) < 40:
        drawn = gen.sample_job(invalid_odds=0)
        if drawn is None or not drawn[1]["picks"]:
            continue
        desc, info = drawn
        kind, changed, fetch_error, _ = faults.draw(desc, info)
        assert kind not in ("feature_read", "weight_read")
        kinds[kind] += 1
        if kind in ("index_range", "index_read"):
            record = run_job(env.memory, changed).record
            assert record.status == STATUS_ERROR
            assert record.edge - info["edge_first"] in info["pick_edges"]
        if kind == "desc_check":
            assert check(changed)
        faults.clear()
    assert kinds["index_range"] and kinds["index_read"]
