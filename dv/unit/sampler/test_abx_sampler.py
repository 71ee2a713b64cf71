import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge
from scipy import stats

import randomgen_sampler
import sample_ref
from sampler_bench import (ERR_ROWPTR_READ, MASK32, OP_MAX, OP_MEAN, OP_SUM, OP_WSUM, Bench,
                           Job, Memory, check_all, line_of, number_slots, read_signal)


def walk(n0, b0, degrees):
    """Walker entries of consecutive nodes, degree-0 nodes joined into runs."""
    entries = []
    n, b = n0, b0
    run = 0
    for d in degrees:
        if d == 0:
            run += 1
        else:
            if run:
                entries.append(("zero", n - run, run))
                run = 0
            entries.append(("node", n, b, d))
        n += 1
        b += d
    if run:
        entries.append(("zero", n - run, run))
    return entries


async def start(dut, seed):
    cocotb.start_soon(Clock(dut.clk_i, 2, unit="ns").start())
    dut.rst_ni.value = 0
    return random.Random(seed)


async def release_reset(dut, bench):
    bench.drive_idle()
    bench.preload()
    await ClockCycles(dut.clk_i, 3)
    dut.rst_ni.value = 1
    await ClockCycles(dut.clk_i, 2)


def check_lists(bench, jobs, sampler):
    """Every node's observed positions against a sampler, returning the picks compared."""
    compared = 0
    for job in jobs:
        for item in job.items:
            if item["kind"] != 0 or item["err"] or not item["picks"]:
                continue
            want, _ = sampler(job.seed, item["node"], item["graph_degree"], job.fanout,
                              job.replace)
            if item["observed"] != want:
                bench.error(f"job {job.uid} node {item['node']:#x} d {item['graph_degree']} "
                            f"K {job.fanout} replace {int(job.replace)}: observed "
                            f"{item['observed'][:8]}..., want {want[:8]}...")
            compared += len(item["observed"])
    return compared


def floyd_cases(jobs):
    """Floyd replacements whose candidate is the other pick of its block, and whose
    candidate is an earlier replacement."""
    partner = repeat = 0
    for job in jobs:
        if job.replace:
            continue
        for item in job.items:
            d = item["graph_degree"]
            if not item["picks"] or d <= job.fanout:
                continue
            u = sample_ref.words(job.seed, item["node"], job.fanout)
            picks = item["picks"]
            for i in range(1, len(picks)):
                j = d - job.fanout + i
                t = (u[i] * (j + 1)) >> 32
                if i % 2 and t == picks[i - 1]:
                    partner += 1
                if t in picks[:i] and t >= d - job.fanout:
                    repeat += 1
    return partner, repeat


@cocotb.test()
async def test_generator_against_randomgen(dut):
    """Picks of nodes of huge degree reveal u_i, compared with randomgen's ThreeFry."""
    rng = await start(dut, 101)

    # the reference's blocks against randomgen, on the fixed vector and at random
    assert randomgen_sampler.generator(0x2222222211111111, 7, 6).random_raw(2).tolist() == \
        [0x36E7F0AB, 0x20BA3A0B], "randomgen misses the fixed Threefry vector"
    assert sample_ref.threefry2x32_20(0x11111111, 0x22222222, 6, 7) == (0x36E7F0AB, 0x20BA3A0B)
    for _ in range(2000):
        seed = rng.choice([0, MASK32, 1 << 63, (1 << 64) - 1, rng.getrandbits(64)])
        node = rng.choice([0, 1, MASK32, rng.getrandbits(32)])
        block = rng.randrange(32)
        want = tuple(randomgen_sampler.generator(seed, node, block).random_raw(2).tolist())
        got = sample_ref.threefry2x32_20(seed & MASK32, seed >> 32, block, node)
        assert got == want, f"seed {seed:#x} node {node:#x} block {block}: {got} vs {want}"

    def huge(count, nodes=None):
        out = []
        for k in range(count):
            n = nodes[k] if nodes and k < len(nodes) else rng.getrandbits(32)
            b = rng.randrange(0, 1 << 12)
            out.append(("node", n, b, MASK32 - b))
        return out

    sampler = randomgen_sampler.sample
    jobs = [
        Job(0, 0, huge(12, [0, 1, MASK32, 0x80000000]), replace=True, fanout=64,
            seed=rng.getrandbits(64), sampler=sampler, phase=(3, 0)),
        Job(1, 1, huge(8), replace=True, fanout=63, seed=0, sampler=sampler),
        Job(2, 2, huge(8), replace=True, fanout=64, seed=(1 << 64) - 1, op=OP_WSUM,
            sampler=sampler, phase=(5, 9)),
        Job(3, 3, huge(8, [0, MASK32]), replace=False, fanout=64, seed=rng.getrandbits(64),
            sampler=sampler),
        Job(4, 0, huge(6), replace=True, fanout=1, seed=rng.getrandbits(64), sampler=sampler),
    ]
    number_slots(jobs)
    mem = Memory(rng, latency=(20, 120), interleave=True, pause=0.05, port_ready=0.9)
    bench = Bench(dut, rng, jobs, mem, edge_ready=0.8, item_rate=0.8)
    await release_reset(dut, bench)
    await bench.run(100_000)
    bench.check_counters()

    # each pick of a replace node holds u_i to within one step
    revealed = 0
    for job in jobs:
        if not job.replace:
            continue
        for item in job.items:
            if not item["picks"]:
                continue
            d = item["graph_degree"]
            u = randomgen_sampler.raw_words(job.seed, item["node"], job.fanout).tolist()
            for i, p in enumerate(item["observed"]):
                low = -(-(p << 32) // d)
                high = -(-((p + 1) << 32) // d) - 1
                if not low <= u[i] <= high:
                    bench.error(f"job {job.uid} node {item['node']:#x} pick {i}: position {p:#x} "
                                f"means u in [{low:#x}, {high:#x}], randomgen gives {u[i]:#x}")
                revealed += 1
    compared = check_lists(bench, jobs, sampler)
    dut._log.info("%d picks compared with randomgen, %d of them revealing u_i", compared, revealed)
    if compared != sum(j.picks for j in jobs):
        bench.error(f"{compared} picks compared of {sum(j.picks for j in jobs)}")
    bench.finish()


@cocotb.test()
async def test_floyd_against_independent(dut):
    """Degrees 0, 1, K-1, K, K+1 and 100,000 at fanouts 1, 2, 10, 63 and 64 in both modes."""
    rng = await start(dut, 102)
    sampler = randomgen_sampler.sample
    jobs = []
    uid = 0
    node = rng.getrandbits(31)
    edge = rng.randrange(1 << 20)
    ops = [OP_SUM, OP_WSUM, OP_MEAN, OP_WSUM, OP_MAX]
    for fanout in (1, 2, 10, 63, 64):
        for replace in (False, True):
            degrees = [0, 1, fanout - 1, fanout, fanout + 1, 100_000] * 2
            rng.shuffle(degrees)
            entries = walk(node, edge, degrees)
            if uid == 5:
                entries.append(("err", node + len(degrees), ERR_ROWPTR_READ))
            job = Job(uid, uid % 4, entries, replace=replace, fanout=fanout,
                      seed=rng.getrandbits(64), op=ops[uid % len(ops)], sampler=sampler,
                      phase=(rng.randrange(16), rng.randrange(16)))
            jobs.append(job)
            uid += 1
            node += len(degrees) + 1
            edge += sum(degrees)
            if uid == 3:
                # a job without sampling sends only its end
                jobs.append(Job(uid, uid % 4, sampled=False))
                uid += 1
    number_slots(jobs)

    # the reference agrees with the independent sampler on every node
    for job in jobs:
        for item in job.items:
            if item["picks"]:
                mine = sample_ref.picks(job.seed, item["node"], item["graph_degree"],
                                        job.fanout, job.replace)
                other = sampler(job.seed, item["node"], item["graph_degree"], job.fanout,
                                job.replace)
                assert mine == other, f"reference and randomgen sampler differ at {item}"

    mem = Memory(rng, latency=(20, 200), interleave=True, pause=0.1, port_ready=0.8)
    bench = Bench(dut, rng, jobs, mem, edge_ready=0.7, item_rate=0.8)
    await release_reset(dut, bench)
    await bench.run(200_000)
    bench.check_counters()
    compared = check_lists(bench, jobs, sampler)
    replaced = sum(j.replacements for j in jobs)
    dut._log.info("%d picks compared, %d Floyd replacements", compared, replaced)
    partner, repeat = floyd_cases(jobs)
    dut._log.info("Floyd candidates equal to the other pick of their block %d, equal to an "
                  "earlier replacement %d", partner, repeat)
    if not replaced or not partner or not repeat:
        bench.error("the run lacks a kind of Floyd replacement")
    bench.finish()


@cocotb.test()
async def test_positions_distinct(dut):
    """Without replacement every list holds distinct positions within the node."""
    rng = await start(dut, 103)
    jobs = []
    node = 1000
    edge = 0
    for uid in range(8):
        fanout = rng.randrange(1, 65)
        degrees = [rng.randrange(fanout + 1, 3 * fanout + 2) for _ in range(24)]
        degrees += [rng.randrange(1, fanout + 1), rng.randrange(1000, 200_000)]
        jobs.append(Job(uid, uid % 4, walk(node, edge, degrees), replace=False, fanout=fanout,
                        seed=rng.getrandbits(64), op=rng.choice([OP_SUM, OP_WSUM]),
                        phase=(rng.randrange(16), rng.randrange(16))))
        node += len(degrees)
        edge += sum(degrees)
    number_slots(jobs)
    mem = Memory(rng, latency=(10, 150), interleave=True, pause=0.05, port_ready=0.8)
    bench = Bench(dut, rng, jobs, mem, edge_ready=0.75, item_rate=0.9)
    await release_reset(dut, bench)
    await bench.run(200_000)
    bench.check_counters()
    lists = 0
    for job in jobs:
        for item in job.items:
            if not item["picks"]:
                continue
            seen = item["observed"]
            d = item["graph_degree"]
            if len(seen) != min(d, job.fanout):
                bench.error(f"job {job.uid} node {item['node']}: {len(seen)} picks, want "
                            f"{min(d, job.fanout)}")
            if len(set(seen)) != len(seen):
                bench.error(f"job {job.uid} node {item['node']} d {d}: repeated position in "
                            f"{seen}")
            if any(p < 0 or p >= d for p in seen):
                bench.error(f"job {job.uid} node {item['node']} d {d}: position outside "
                            f"[0, d) in {seen}")
            lists += 1
    dut._log.info("%d lists checked", lists)
    bench.finish()


@cocotb.test()
async def test_zero_run_lengths(dut):
    """Degree-0 runs of several lengths at the start, middle and end of jobs: each run's
    beat carries the length of the walker's run, and every other beat a run of 0."""
    rng = await start(dut, 107)
    layouts = [
        [("zero", 100, 1), ("node", 101, 0, 5), ("zero", 102, 2), ("node", 104, 5, 40),
         ("zero", 105, 3)],
        [("zero", 200, 1000), ("node", 1200, 0, 3), ("node", 1201, 3, 70), ("zero", 1202, 17),
         ("node", 1219, 73, 1), ("zero", 1220, 123_456)],
        [("node", 300, 0, 9), ("zero", 301, 64), ("zero", 365, 5), ("node", 370, 9, 2)],
    ]
    jobs = [Job(uid, uid % 4, nodes, replace=uid == 1, fanout=4, seed=rng.getrandbits(64),
                op=OP_WSUM if uid == 2 else OP_SUM) for uid, nodes in enumerate(layouts)]
    number_slots(jobs)
    mem = Memory(rng, latency=(10, 80), interleave=True, pause=0.05, port_ready=0.8)
    bench = Bench(dut, rng, jobs, mem, edge_ready=0.7, item_rate=0.8)
    await release_reset(dut, bench)
    await bench.run(50_000)
    bench.check_counters()
    want = [(uid, entry[1], entry[2]) for uid, nodes in enumerate(layouts)
            for entry in nodes if entry[0] == "zero"]
    if bench.zero_runs != want:
        bench.error(f"degree-0 beats {bench.zero_runs}, want {want}")
    bench.finish()


@cocotb.test()
async def test_chi_square_uniform(dut):
    """20,000 picks of each mode over nodes of degree 97: uniform at p = 0.001."""
    rng = await start(dut, 104)
    degree, fanout = 97, 20
    nodes = 1000
    jobs = [Job(0, 0, walk(5000, 0, [degree] * nodes), replace=True, fanout=fanout,
                seed=rng.getrandbits(64)),
            Job(1, 1, walk(5000 + nodes, degree * nodes, [degree] * nodes), replace=False,
                fanout=fanout, seed=rng.getrandbits(64))]
    number_slots(jobs)
    mem = Memory(rng, latency=(10, 40), interleave=True, pause=0.0, port_ready=1.0)
    bench = Bench(dut, rng, jobs, mem, edge_ready=0.95, item_rate=1.0)
    await release_reset(dut, bench)
    await bench.run(400_000)
    bench.check_counters()
    for job in jobs:
        counts = [0] * degree
        total = 0
        for item in job.items:
            for p in item["observed"]:
                if 0 <= p < degree:
                    counts[p] += 1
                total += 1
        result = stats.chisquare(counts)
        dut._log.info("replace %d: %d picks, chi-square %.1f over %d bins, p = %.4f",
                      job.replace, total, result.statistic, degree, result.pvalue)
        if total != nodes * fanout:
            bench.error(f"replace {int(job.replace)}: {total} picks, want {nodes * fanout}")
        if result.pvalue < 0.001:
            bench.error(f"replace {int(job.replace)}: positions not uniform, p = "
                        f"{result.pvalue:.2e}")
    bench.finish()


@cocotb.test()
async def test_pick_line_errors(dut):
    """SLVERR on pick lines fails the picks that use them, and no other job's."""
    rng = await start(dut, 105)
    failed = []
    degrees = [rng.choice([rng.randrange(17, 300), rng.randrange(2000, 9000)])
               for _ in range(40)]
    seed = rng.getrandbits(64)
    poisoned = Job(0, 0, walk(300, 4000, degrees), replace=False, fanout=16, seed=seed,
                   op=OP_WSUM, phase=(2, 11))
    beside = Job(1, 1, walk(900, 0, [rng.randrange(1, 500) for _ in range(30)]), replace=True,
                 fanout=12, seed=rng.getrandbits(64), op=OP_WSUM)
    # the same lines again, after the poisoned job has ended, on its tag and on another
    again = Job(2, 0, walk(300, 4000, degrees), replace=False, fanout=16, seed=seed,
                op=OP_WSUM, col_base=poisoned.col_base, weight_base=poisoned.weight_base,
                after=poisoned)
    third = Job(3, 2, walk(300, 4000, degrees), replace=True, fanout=9, seed=seed ^ 1,
                op=OP_WSUM, col_base=poisoned.col_base, weight_base=poisoned.weight_base,
                after=again)
    jobs = [poisoned, beside, again, third]
    number_slots(jobs)
    lines = sorted(poisoned.lines)
    for addr in rng.sample(lines, len(lines) // 6):
        poisoned.err_lines[addr] = rng.choice([3, 3, 3, 1, 2])
    mem = Memory(rng, latency=(20, 160), interleave=True, pause=0.1, port_ready=0.8)
    mem.err_lines = dict(poisoned.err_lines)
    bench = Bench(dut, rng, jobs, mem, edge_ready=0.8, item_rate=0.9)
    await release_reset(dut, bench)
    await bench.run(200_000)
    bench.check_counters()
    failing = 0
    for item in poisoned.items:
        b = item["edge_base"]
        failing += sum(1 for p in item["picks"] if any(poisoned.pick_fails(b + p)))
    dut._log.info("%d of %d picks of the poisoned job on failed lines, %d error reads",
                  failing, poisoned.picks, mem.error_reads)
    if not failing or not mem.error_reads:
        bench.error("no pick used a failed line")
    check_lists(bench, jobs, sample_ref.picks)
    bench.finish(failed)

    # two jobs at once on the same lines, the second while the first one's reads are in
    # flight: the first read of some lines fails, and only the job that read it sees it
    degrees = [rng.randrange(300, 3000) for _ in range(4)]
    seed = rng.getrandbits(64)
    first = Job(10, 1, walk(50, 0, degrees), replace=False, fanout=16, seed=seed, op=OP_WSUM)
    second = Job(11, 2, walk(50, 0, degrees), replace=False, fanout=16, seed=seed, op=OP_WSUM,
                 col_base=first.col_base, weight_base=first.weight_base)
    jobs = [first, second]
    number_slots(jobs)
    uses = {}
    for item in first.items:
        for p in item["picks"]:
            e = item["edge_base"] + p
            for addr in (line_of(first.col_addr(e)), line_of(first.weight_addr(e))):
                uses[addr] = uses.get(addr, 0) + 1
    once = sorted(a for a, c in uses.items() if c == 1)
    chosen = rng.sample(once, len(once) // 4)
    mem = Memory(rng, latency=(100, 160), interleave=True, pause=0.0, port_ready=1.0)
    for addr in chosen:
        first.err_lines[addr] = 3
        mem.err_first[addr] = 3
    bench = Bench(dut, rng, jobs, mem, edge_ready=1.0, item_rate=1.0)
    bench.drive_idle()
    bench.preload()
    await bench.run(50_000)
    bench.check_counters()
    if mem.err_first:
        bench.error(f"{len(mem.err_first)} poisoned lines never read")
    shared = sorted(first.lines)
    once_each = [a for a in shared if mem.read_counts.get(a, 0) < 2]
    dut._log.info("%d lines needed by both jobs, %d first reads failed, %d lines read fewer "
                  "than twice", len(shared), len(chosen), len(once_each))
    if once_each:
        bench.error(f"{len(once_each)} lines that both jobs need were read once, so one job "
                    f"used the other's line (first {once_each[0]:#x})")
    check_lists(bench, jobs, sample_ref.picks)
    bench.finish(failed)
    check_all(failed)


async def abort_hub(dut, rng, uid, latency, edge_ready, abort_at, op, failed):
    """A job of 100,000-edge hubs aborted in flight, then a job that waits for its end."""
    hub = Job(uid, uid % 4, walk(70, 0, [100_000] * 40), replace=False, fanout=64,
              seed=rng.getrandbits(64), op=op, abort_at=abort_at)
    later = Job(uid + 1, (uid + 1) % 4, walk(200, 5_000_000,
                                             [rng.randrange(0, 200) for _ in range(20)]),
                replace=True, fanout=20, seed=rng.getrandbits(64), op=OP_SUM, after=hub)
    jobs = [hub, later]
    number_slots(jobs)
    mem = Memory(rng, latency=latency, interleave=True, pause=0.05, port_ready=0.9)
    bench = Bench(dut, rng, jobs, mem, edge_ready=edge_ready, item_rate=1.0)
    bench.drive_idle()
    bench.preload()
    await bench.run(100_000)
    bench.check_counters(exact=False)
    raised = hub.abort_raised
    end = hub.ended
    if raised is None or end is None:
        bench.error("the hub job was not aborted in flight")
    else:
        formed = [(c, n) for c, n in bench.pick_events if c <= end]
        late = [(c, n) for c, n in formed if c > raised + bench.abort_slack]
        dut._log.info("abort raised at cycle %d, %d picks formed before it and %d after, last at "
                      "cycle %s; job end at %d; %d of %d picks left in beats, %d markers",
                      raised, sum(n for c, n in formed if c <= raised),
                      sum(n for c, n in formed if c > raised),
                      formed[-1][0] if formed else None, end, hub.picks_out, hub.picks,
                      hub.markers)
        if late:
            bench.error(f"{sum(n for _, n in late)} picks formed more than "
                        f"{bench.abort_slack} cycles after the abort (first at cycle "
                        f"{late[0][0]}, abort at {raised})")
        if hub.picks_out >= hub.picks:
            bench.error("the aborted hub job delivered every pick")
        if hub.markers == 0:
            bench.error("no marker beat for the aborted job's remaining nodes")
    check_lists(bench, [later], sample_ref.picks)
    bench.finish(failed)


@cocotb.test()
async def test_abort_and_reset(dut):
    """Abort in the middle of a hub job, then a reset in mid traffic."""
    rng = await start(dut, 106)
    failed = []
    bench = Bench(dut, rng, [], Memory(rng))
    await release_reset(dut, bench)

    # abort with the pick queue full behind slow reads, and with the generator running
    await abort_hub(dut, rng, 0, (60, 140), 0.5, 600, OP_WSUM, failed)
    await abort_hub(dut, rng, 2, (10, 30), 1.0, 90, OP_SUM, failed)
    await abort_hub(dut, rng, 4, (10, 30), 1.0, 37, OP_WSUM, failed)

    # reset with reads outstanding, beats queued and items offered
    traffic = [Job(10 + k, k, walk(1000 * k, 100_000 * k, [rng.randrange(0, 3000)
                                                          for _ in range(30)]),
                   replace=bool(k % 2), fanout=rng.randrange(8, 65), seed=rng.getrandbits(64),
                   op=rng.choice([OP_SUM, OP_WSUM])) for k in range(4)]
    number_slots(traffic)
    for job in traffic:
        lines = sorted(job.lines)
        for addr in rng.sample(lines, len(lines) // 10):
            job.err_lines[addr] = 3
    mem = Memory(rng, latency=(60, 140), interleave=True, pause=0.05, port_ready=0.9)
    for job in traffic:
        mem.err_lines.update(job.err_lines)
    bench = Bench(dut, rng, traffic, mem, edge_ready=0.6, item_rate=1.0)
    bench.preload()
    await bench.run(100_000, stop_at=400)
    if not bench.mem.pending or not bench.expected:
        bench.error("no traffic in flight at the reset")
    dut._log.info("reset with %d reads outstanding and %d items in flight",
                  len(bench.mem.pending), len(bench.expected) - len(bench.items))
    # the same tags, lines and slots again with other seeds and memory contents
    after = [Job(10 + k, k, walk(1000 * k, 100_000 * k, [rng.randrange(0, 3000)
                                                        for _ in range(30)]),
                 replace=bool(k % 2), fanout=rng.randrange(8, 65), seed=rng.getrandbits(64),
                 op=rng.choice([OP_SUM, OP_WSUM])) for k in range(4)]
    number_slots(after)
    mem = Memory(rng, latency=(60, 140), interleave=True, pause=0.05, port_ready=0.9)
    fresh = Bench(dut, rng, after, mem, edge_ready=0.6, item_rate=1.0, epoch=1)

    # an item offered in the last reset cycles and held into the first edge after it,
    # which the sampler must not take before the reset ends
    await RisingEdge(dut.clk_i)
    dut.rst_ni.value = 0
    fresh.drive_idle()
    fresh.preload()
    dut.edge_ready_i.value = 1
    dut.pk_req_ready_i.value = 1
    first_item = after[0].items[0]
    for cycle in range(5):
        if cycle == 3:
            dut.item_valid_i.value = 1
            for field in ["kind", "tag", "slot", "node", "degree", "graph_degree", "edge_base",
                          "seg_edges", "seg_pos", "zero_run", "seg_first", "seg_last", "err"]:
                getattr(dut, f"item_{field}_i").value = first_item[field]
        await ReadOnly()
        for name in ("item_ready_o", "edge_valid_o", "pk_req_valid_o"):
            if read_signal(getattr(dut, name)) != 0:
                bench.error(f"reset cycle {cycle}: {name} is {getattr(dut, name).value}")
        await RisingEdge(dut.clk_i)
    dut.rst_ni.value = 1
    await fresh.run(200_000, start_now=True)
    first = after[0].first_item
    dut._log.info("first item after the reset taken at edge %s", first)
    fresh.check_counters()
    check_lists(fresh, after, sample_ref.picks)
    failed.extend(bench.errors)
    fresh.finish(failed)
    check_all(failed)


@cocotb.test()
async def test_backpressure_rate(dut):
    """Fanout 20 with replacement on lines that hit: at least 1.8 picks per cycle."""
    rng = await start(dut, 107)
    failed = []
    bench = Bench(dut, rng, [], Memory(rng))
    await release_reset(dut, bench)
    uid = 0
    node = 0
    edge = 0
    # short reads, reads at the descriptor port's round trip, random backpressure, and a
    # weighted sum, whose rate has no target and is only reported
    for latency, edge_ready, op, target in (((8, 12), 1.0, OP_MAX, 1.8),
                                            ((140, 170), 1.0, OP_MAX, 1.8),
                                            ((8, 12), 0.5, OP_MAX, None),
                                            ((8, 12), 1.0, OP_WSUM, None)):
        degrees = [rng.randrange(4, 17) for _ in range(400)]
        jobs = []
        for half in (degrees[:200], degrees[200:]):
            jobs.append(Job(uid, uid % 4, walk(node, edge, half), replace=True, fanout=20,
                            seed=rng.getrandbits(64), op=op))
            uid += 1
            node += len(half)
            edge += sum(half)
        number_slots(jobs)
        mem = Memory(rng, latency=latency, interleave=False, pause=0.0, port_ready=1.0)
        bench = Bench(dut, rng, jobs, mem, edge_ready=edge_ready, item_rate=1.0)
        bench.drive_idle()
        bench.preload()
        await bench.run(100_000)
        bench.check_counters()
        rate = bench.rate()
        dut._log.info("latency %s, edge ready %.1f, op %d: %d picks from cycle %s to %s, %.3f "
                      "picks per cycle, %d pick-line reads", latency, edge_ready, op,
                      bench.picks_out, bench.first_item_cycle, bench.last_pick_cycle, rate,
                      mem.reads)
        if target is not None and rate < target:
            bench.error(f"latency {latency}: {rate:.3f} picks per cycle, below {target}")
        bench.finish(failed)

    # hubs whose picks each need a line of their own: the reads in flight bound the rate
    outstanding = 64
    degrees = [100_000] * 60
    jobs = [Job(uid, uid % 4, walk(node, edge, degrees), replace=True, fanout=25,
                seed=rng.getrandbits(64))]
    number_slots(jobs)
    mem = Memory(rng, latency=(150, 150), interleave=False, pause=0.0, port_ready=1.0,
                 max_outstanding=outstanding)
    bench = Bench(dut, rng, jobs, mem, edge_ready=1.0, item_rate=1.0)
    bench.drive_idle()
    bench.preload()
    await bench.run(100_000)
    bench.check_counters()
    rate = bench.rate()
    trip = sum(mem.round_trips) / max(1, len(mem.round_trips))
    bound = outstanding / trip * bench.picks_out / max(1, mem.reads)
    dut._log.info("hubs: %.3f picks per cycle, %d reads for %d picks, round trip %.1f cycles, "
                  "bound of %d reads in flight %.3f picks per cycle (%.1f%%)", rate, mem.reads,
                  bench.picks_out, trip, outstanding, bound, 100 * rate / bound)
    if rate < 0.85 * bound:
        bench.error(f"hubs: {rate:.3f} picks per cycle, below 85% of the bound {bound:.3f}")
    bench.finish(failed)
    check_all(failed)


def random_degrees(rng, fanout, count):
    out = []
    for _ in range(count):
        kind = rng.random()
        if kind < 0.15:
            out.extend([0] * rng.randrange(1, 4))
        elif kind < 0.45:
            out.append(rng.randrange(1, 2 * fanout + 2))
        elif kind < 0.6:
            out.append(rng.choice([max(1, fanout - 1), fanout, fanout + 1]))
        elif kind < 0.9:
            out.append(rng.randrange(1, 400))
        else:
            out.append(rng.randrange(1000, 200_000))
    return out


async def random_rounds(dut, seed, rounds):
    rng = await start(dut, seed)
    failed = []
    bench = Bench(dut, rng, [], Memory(rng))
    await release_reset(dut, bench)
    uid = 0
    node = 0
    edge = 0
    for run in range(rounds):
        aborts = run >= rounds // 2
        jobs = []
        for k in range(14):
            fanout = rng.choice([1, 2, rng.randrange(3, 64), 64])
            if rng.random() < 0.1:
                jobs.append(Job(uid, uid % 4, sampled=False))
            else:
                degrees = random_degrees(rng, fanout, rng.randrange(1, 25))
                entries = walk(node, edge, degrees)
                if rng.random() < 0.2:
                    entries.append(("err", node + len(degrees), ERR_ROWPTR_READ))
                # weights may share the index array or lie a few lines from it
                col_base = ((4 * uid + 1) << 34) + 4 * rng.randrange(16)
                near = col_base + 64 * rng.randrange(4) + 4 * rng.randrange(16)
                weight_base = rng.choice([None, None, col_base, near])
                job = Job(uid, uid % 4, entries, replace=rng.random() < 0.5, fanout=fanout,
                          seed=rng.getrandbits(64),
                          op=rng.choice([OP_SUM, OP_WSUM, OP_WSUM, OP_MAX]),
                          col_base=col_base, weight_base=weight_base,
                          abort_at=rng.randrange(-1, 600) if aborts and rng.random() < 0.3
                          else None)
                lines = sorted(job.lines)
                for addr in rng.sample(lines, int(len(lines) * rng.choice([0, 0, 0.05, 0.2]))):
                    job.err_lines[addr] = rng.choice([3, 3, 1, 2])
                node += len(degrees) + 1
                edge += sum(degrees)
                jobs.append(job)
            uid += 1
        number_slots(jobs, rng.randrange(64))
        mem = Memory(rng, latency=(rng.randrange(1, 40), rng.randrange(40, 300)),
                     interleave=rng.random() < 0.7, pause=rng.choice([0.0, 0.1, 0.3]),
                     port_ready=rng.choice([0.3, 0.7, 1.0]),
                     max_outstanding=rng.choice([4, 16, 64]))
        for job in jobs:
            mem.err_lines.update(job.err_lines)
        # gather issue at random, or stalled for long stretches
        edge_ready = rng.choice([0.2, 0.6, 1.0, lambda cycle: cycle // 700 % 3 == 2])
        bench = Bench(dut, rng, jobs, mem, edge_ready=edge_ready,
                      item_rate=rng.choice([0.3, 0.8, 1.0]))
        bench.drive_idle()
        bench.preload()
        await bench.run(300_000)
        bench.check_counters(exact=not aborts)
        dut._log.info("run %d: %d jobs, %d picks out, %d reads, %d cycles", run, len(jobs),
                      bench.picks_out, mem.reads, bench.cycles)
        check_lists(bench, [j for j in jobs if j.abort_at is None], sample_ref.picks)
        bench.finish(failed)
    check_all(failed)


@cocotb.test()
async def test_random_jobs(dut):
    """Random jobs, line errors, walker errors, aborts and pressure on every port."""
    await random_rounds(dut, 108, 6)
