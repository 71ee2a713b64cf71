import random

import cocotb
from cocotb.triggers import ClockCycles

from abx_model.desc import LINE

from .env import FILL, TestFailure
from .memory import pauses


def place_output(env, spec, offset, stride):
    """Move a job's output rows to a fresh area whose row 0 sits offset bytes into a line,
    rows stride bytes apart, and fill the area with the known pattern."""
    nodes = spec.node_first + spec.node_count
    size = nodes * stride
    area = env.alloc.take(size + 2 * LINE, 4096 if size >= 4096 else LINE)
    base = area + offset
    start = base + spec.node_first * stride
    env.memory.write(area, bytes([FILL]) * (size + 2 * LINE))
    env.output_regions.append((start, base + size))
    return spec.copy(out_base=base, out_stride=stride)


def row_spans(job):
    """Byte ranges [start, end) of every row of a job, in node order."""
    d = job.desc
    size = d.row_len * d.out_elem
    return [(d.out_base + n * d.out_stride, d.out_base + n * d.out_stride + size)
            for n in range(d.node_first, d.node_first + d.node_count)]


def job_entries(env, job):
    """Write bursts whose first line lies in the job's output area."""
    spans = row_spans(job)
    low = spans[0][0] // LINE * LINE
    high = spans[-1][1]
    return [e for e in env.out_mem.log if low <= e["addr"] < high]


def strobe_faults(env, job):
    """Strobed bytes of the job's bursts that lie outside its rows, and row bytes strobed in
    more than one beat, from address arithmetic alone."""
    spans = row_spans(job)
    d = job.desc
    size = d.row_len * d.out_elem
    seen = {}
    outside = []
    for entry in job_entries(env, job):
        for addr, _, strobe in entry["lines"]:
            for i in range(LINE):
                if not strobe >> i & 1:
                    continue
                a = addr + i
                offset = a - d.out_base
                node = offset // d.out_stride
                inside = (offset >= 0 and offset % d.out_stride < size
                          and d.node_first <= node < d.node_first + d.node_count)
                if not inside:
                    outside.append(a)
                seen[a] = seen.get(a, 0) + 1
    twice = [a for a, n in seen.items() if n > 1]
    if spans and not outside and not twice:
        return None
    parts = []
    if outside:
        parts.append(f"{len(outside)} strobed bytes outside the rows, first {min(outside):#x}")
    if twice:
        parts.append(f"{len(twice)} row bytes strobed twice, first {min(twice):#x}")
    return f"job {d.job_id}: " + ", ".join(parts)


def check_row_lines(env, job):
    """Every row byte of a job that completed OK was strobed exactly once, in the beat of its
    own line, and carried the model's value."""
    problem = strobe_faults(env, job)
    if problem:
        raise TestFailure(problem)
    d, res = job.desc, job.result
    beats = {}
    for entry in job_entries(env, job):
        for addr, data, strobe in entry["lines"]:
            beats[addr] = (data, strobe)
    for node in res.row_order:
        start = res.row_address(node)
        payload = res.rows[node]
        for i, value in enumerate(payload):
            a = start + i
            line = a // LINE * LINE
            if line not in beats:
                raise TestFailure(f"job {d.job_id}: row {node} byte {i} at {a:#x} never written")
            data, strobe = beats[line]
            if not strobe >> (a - line) & 1 or data[a - line] != value:
                raise TestFailure(f"job {d.job_id}: row {node} byte {i} at {a:#x} not strobed "
                                  f"or not the model's value")


def check_prefix(env, job, rows):
    """Counted rows equal the model's, and rows past the one that a burst can cut hold the fill."""
    d, res = job.desc, job.result
    for i, node in enumerate(res.row_order):
        got = env.memory.read(d.out_base + node * d.out_stride, len(res.rows[node]))
        if i < rows and got != res.rows[node]:
            raise TestFailure(f"aborted job: counted row {node} differs from the model")
        if i > rows and got != bytes([FILL]) * len(got):
            raise TestFailure(f"aborted job: row {node} past the written prefix was touched")


def check_partial_prefix(env, job, rows):
    """An aborted or failed job: rows before rows are the model's, the next row holds the
    model's bytes or the fill, and every later row and gap holds the fill."""
    d, res = job.desc, job.result
    for i, node in enumerate(res.row_order):
        addr = res.row_address(node)
        want = res.rows[node]
        got = env.memory.read(addr, d.out_stride)
        row, gap = got[:len(want)], got[len(want):]
        if gap != bytes([FILL]) * len(gap):
            raise TestFailure(f"job {d.job_id}: gap after row {node} was written")
        if i < rows and row != want:
            raise TestFailure(f"job {d.job_id}: counted row {node} differs from the model")
        if i == rows and any(g not in (w, FILL) for g, w in zip(row, want)):
            raise TestFailure(f"job {d.job_id}: partly written row {node} holds bytes that are "
                              "neither the model's nor the fill")
        if i > rows and row != bytes([FILL]) * len(row):
            raise TestFailure(f"job {d.job_id}: row {node} past the written prefix was touched")


class WriteHolds:
    """Holds AWREADY and WREADY of the output port low for long stretches, with short open
    stretches between them, until stopped. Each stretch is logged as (first, last cycle)."""

    def __init__(self, env, held=(1_500, 3_000), released=(100, 400), seed=7):
        self.env = env
        self.held = held
        self.released = released
        self.rng = random.Random(seed)
        self.stretches = []
        self.stopped = False
        self.task = cocotb.start_soon(self._run())

    def _set(self, held):
        mem = self.env.out_mem
        for channel, salt in ((mem.aw, 3), (mem.w, 4)):
            if held:
                channel.clear_pause_generator()
                channel.pause = True
            else:
                channel.pause = False
                seed = self.rng.randrange(1 << 30) + salt
                channel.set_pause_generator(pauses(self.env.pause, seed))

    async def _run(self):
        while not self.stopped:
            first = self.env.cycles.now
            self._set(True)
            await ClockCycles(self.env.dut.clk, self.rng.randint(*self.held))
            self._set(False)
            self.stretches.append((first, self.env.cycles.now))
            await ClockCycles(self.env.dut.clk, self.rng.randint(*self.released))

    async def stop(self):
        self.stopped = True
        await self.task
        self._set(False)

    def held_at(self, cycle):
        return any(first <= cycle < last for first, last in self.stretches)
