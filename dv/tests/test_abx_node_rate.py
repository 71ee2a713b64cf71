import cocotb
import numpy as np
from cocotb.triggers import ReadOnly, RisingEdge

from abx_model.desc import IN_FP32, OP_MAX, OUT_FP32
from abx_tb import TestFailure, graphs
from abx_tb.feeder import JobFeeder
from abx_tb.jobs import make_job
from test_abx_short_row_rate import NODES, TABLE_ROWS, WINDOW, line_aligned
from test_abx_usecases import finish_checks, rate, sample, start

ROW_LEN = 8


class SlotMonitor:
    """Follows destination slots from hand-out to free on the top's internal nets, from
    before the first job, so that the count in use is exact."""

    def __init__(self, dut):
        top = dut.u_dut
        self.clk = dut.clk
        self.slots = int(top.DEST_SLOTS.value)
        self.handed = top.slot_info_valid
        self.freed = top.slot_free_valid
        self.item_valid = top.item_valid
        self.item_ready = top.item_ready
        self.used = 0
        self.window = None
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        while True:
            await RisingEdge(self.clk)
            await ReadOnly()
            handed = int(self.handed.value)
            freed = bin(int(self.freed.value)).count("1")
            if self.window is not None:
                w = self.window
                w["cycles"] += 1
                w["used"] += self.used
                w["full"] += self.used == self.slots
                offered = int(self.item_valid.value)
                if not offered and self.used < self.slots:
                    w["no_item"] += 1
                if offered and not int(self.item_ready.value):
                    w["item_held"] += 1
                w["handed"] += handed
            self.used += handed - freed
            if not 0 <= self.used <= self.slots:
                raise TestFailure(f"{self.used} destination slots in use, {self.slots} built")

    def open(self):
        self.window = dict(cycles=0, used=0, full=0, no_item=0, item_held=0, handed=0)

    def close(self):
        w, self.window = self.window, None
        return w


async def measure(dut, name, cached):
    env = await start(dut, budget=400_000)
    slots = SlotMonitor(dut)
    table = None
    if cached:
        codes = graphs.random_features(TABLE_ROWS, ROW_LEN, IN_FP32, env.rng)
        table = make_job(env, [0, 1], ROW_LEN, indices=[0], rows=TABLE_ROWS, codes=codes,
                         op=OP_MAX, in_fmt=IN_FP32, out_fmt=OUT_FP32, bypass=0)

    def make(_):
        indptr, indices = graphs.from_degrees(np.full(NODES, 1, np.int64), TABLE_ROWS, env.rng)
        if table is None:
            desc = make_job(env, indptr, ROW_LEN, indices=indices, rows=TABLE_ROWS, op=OP_MAX,
                            in_fmt=IN_FP32, out_fmt=OUT_FP32)
        else:
            desc = make_job(env, indptr, ROW_LEN, indices=indices, rows=TABLE_ROWS, op=OP_MAX,
                            in_fmt=IN_FP32, out_fmt=OUT_FP32, codes=codes, bypass=0)
            desc = desc.copy(feat_base=table.feat_base, feat_rows=table.feat_rows,
                             feat_lines=table.feat_lines)
        return line_aligned(env, desc)

    feeder = JobFeeder.from_descriptors(env, make, depth=3)
    while feeder.done < 1:
        await env.wait_cycles(50)
    first = await sample(env, "ROWS")
    slots.open()
    await env.wait_cycles(WINDOW)
    w = slots.close()
    last = await sample(env, "ROWS")
    value, window = rate(first, last)

    n = w["cycles"]
    handed = w["handed"] / n
    used = w["used"] / n
    lifetime = used / handed if handed else float("inf")
    dut._log.info("%s: %.3f rows per cycle, %.3f slots handed out per cycle, %.1f of %d slots in "
                  "use, slot lifetime %.1f cycles; all slots in use %.3f, no item with a slot free "
                  "%.3f, item held by the index streamer %.3f of cycles", name, value, handed, used,
                  slots.slots, lifetime, w["full"] / n, w["no_item"] / n, w["item_held"] / n)
    print(f"MEASURE {name} rows_per_cycle={value:.4f} window={window} slots_in_use={used:.1f} "
          f"slot_lifetime={lifetime:.1f} all_slots_used={w['full'] / n:.3f} "
          f"no_item_slot_free={w['no_item'] / n:.3f} item_held={w['item_held'] / n:.3f}")

    jobs = await feeder.finish()
    await finish_checks(env, jobs)
    if slots.used != 0:
        raise TestFailure(f"{slots.used} destination slots still in use after the drain")


@cocotb.test()
async def test_degree_one_bypass(dut):
    """Degree-1 max nodes on 8-element FP32 rows, a fresh table per job read around the
    cache, so that every slot waits one memory round trip."""
    await measure(dut, "degree_1_fp32_bypass", cached=False)


@cocotb.test()
async def test_degree_one_cached(dut):
    """The same nodes over one 64-row table shared by every job, so that after the first job
    every row hits in the cache."""
    await measure(dut, "degree_1_fp32_cached", cached=True)
