import random

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly

import reduce_model as model

ITEM_NODE, ITEM_ZERO, ITEM_JOB_END = range(3)
OUT_ROW, OUT_JOB_END = range(2)
STATUS_OK = 0
STATUS_ABORTED = 3
LANES = 64
POOL_WORDS = 64
NODES_PER_BEAT = 4


class Stimulus:
    """Jobs whose node partials are written straight into the pool."""

    def __init__(self, seed):
        self.rng = random.Random(seed)
        self.next_node = 1000

    def value(self, integer, special_rate):
        rng = self.rng
        if integer:
            return rng.getrandbits(32)
        # pool words hold results of the lane operations, so a NaN is already canonical
        if rng.random() < special_rate:
            return rng.choice([0x00000000, 0x80000000, 0x7F800000, 0xFF800000, 0x7FC00000, 0x00000001,
                               0x807FFFFF, 0x00400000, 0x7F7FFFFF, 0xFF7FFFFF])
        return (rng.getrandbits(1) << 31) | (rng.randrange(100, 154) << 23) | rng.getrandbits(23)

    def word(self, job, special_rate):
        integer = job["in_fmt"] == model.IN_INT8
        return np.array([self.value(integer, special_rate) for _ in range(LANES)], dtype=np.uint32)

    def job(self, tag, op, row_len, in_fmt=model.IN_FP32, out_fmt=model.OUT_FP32, relu=0, int8_scale=0x3F800000,
            wfrac=0, out_stride=None, out_base=0):
        """A job; rows are laid back to back in memory unless out_stride says otherwise."""
        row_bytes = row_len * (2 if out_fmt == model.OUT_BF16 else 4)
        return {"tag": tag, "op": op, "in_fmt": in_fmt, "out_fmt": out_fmt, "relu": relu, "row_len": row_len,
                "int8_scale": int8_scale, "wfrac": wfrac, "items": [],
                "out_stride": row_bytes if out_stride is None else out_stride, "out_base": out_base}

    def add_set(self, job, used, slots=None, special_rate=0.02, degree=None, degrees=(1, 200)):
        """One set of pool words, shared by nodes in the given row slots (short rows) or one long row.
        Every node has the given degree, or one drawn from the degrees range (inclusive)."""
        chunks, slot, per_word, partials = model.row_shape(job["row_len"])
        assert 1 <= used <= partials
        if slot:
            chunks = 1
        words = [self.word(job, special_rate) for _ in range(used * chunks)]
        if slots is None:
            slots = sorted(self.rng.sample(range(per_word), self.rng.randrange(1, per_word + 1))) if slot else [0]
        nodes = []
        for index in slots:
            node_degree = degree if degree is not None else self.rng.randint(*degrees)
            nodes.append((self.next_node, index * slot, node_degree))
            self.next_node += 1
        job["items"].append(("set", used, chunks, words, nodes))

    def add_zeros(self, job, count):
        job["items"].append(("zeros", self.next_node, count))
        self.next_node += count


def node_row(job, used, chunks, words, lane_base):
    """The node's result lanes, combined in the specified pairing order, before the output stage."""
    op = job["op"]
    integer = job["in_fmt"] == model.IN_INT8
    step = lambda a, b: model.combine(op, integer, a, b)
    lanes = []
    for chunk in range(chunks):
        partial = [words[p * chunks + chunk] if p < used else None for p in range(8)]
        lanes.append(step(step(step(partial[0], partial[1]), step(partial[2], partial[3])),
                          step(step(partial[4], partial[5]), step(partial[6], partial[7]))))
    row = np.concatenate(lanes)
    return row[lane_base:lane_base + job["row_len"]]


def expected_rows(job):
    rows = {}
    row_bytes = job["row_len"] * model.output_elem_bytes(job)
    for item in job["items"]:
        if item[0] == "zeros":
            _, node, count = item
            for offset in range(count):
                rows[node + offset] = bytes(row_bytes)
            continue
        _, used, chunks, words, nodes = item
        for node, lane_base, degree in nodes:
            rows[node] = model.output_bytes(job, node_row(job, used, chunks, words, lane_base), degree)
    return rows


def ctx_ports(jobs):
    ports = {"ctx_op_i": 0, "ctx_in_fmt_i": 0, "ctx_out_fmt_i": 0, "ctx_relu_i": 0, "ctx_row_len_i": 0,
             "ctx_int8_scale_i": 0, "ctx_wfrac_i": 0, "ctx_out_stride_i": 0, "ctx_out_base_i": 0}
    for job in jobs:
        tag = job["tag"]
        ports["ctx_op_i"] |= job["op"] << (3 * tag)
        ports["ctx_in_fmt_i"] |= job["in_fmt"] << (2 * tag)
        ports["ctx_out_fmt_i"] |= job["out_fmt"] << (2 * tag)
        ports["ctx_relu_i"] |= job["relu"] << tag
        ports["ctx_row_len_i"] |= job["row_len"] << (11 * tag)
        ports["ctx_int8_scale_i"] |= job["int8_scale"] << (32 * tag)
        ports["ctx_wfrac_i"] |= job["wfrac"] << (4 * tag)
        ports["ctx_out_stride_i"] |= job["out_stride"] << (16 * tag)
        ports["ctx_out_base_i"] |= job["out_base"] << (6 * tag)
    return ports


def pack_lanes(values):
    word = 0
    for lane, value in enumerate(values):
        word |= (int(value) & 0xFFFFFFFF) << (32 * lane)
    return word


def schedule(jobs, interleave=False):
    """Word sets, and node results that name the set whose words they read. Interleaved jobs take
    turns item by item, and their ends follow the last item of every job."""
    sets = []
    results = []
    if interleave:
        longest = max(len(job["items"]) for job in jobs)
        order = [(job, [job["items"][step]]) for step in range(longest) for job in jobs if step < len(job["items"])]
        order += [(job, None) for job in jobs]
    else:
        order = [entry for job in jobs for entry in ((job, job["items"]), (job, None))]
    for job, items in order:
        if items is None:
            results.append((None, {"node_kind_i": ITEM_JOB_END, "node_tag_i": job["tag"]}))
            continue
        for item in items:
            if item[0] == "zeros":
                _, node, count = item
                results.append((None, {"node_kind_i": ITEM_ZERO, "node_tag_i": job["tag"], "node_node_i": node,
                                       "node_zero_run_i": count}))
                continue
            _, used, chunks, words, nodes = item
            sets.append(words)
            for position, (node, lane_base, degree) in enumerate(nodes):
                last = position == len(nodes) - 1
                results.append((len(sets) - 1, {"node_kind_i": ITEM_NODE, "node_tag_i": job["tag"],
                                                "node_node_i": node, "node_degree_i": degree,
                                                "node_lane_base_i": lane_base, "node_partials_used_i": used,
                                                "node_release_words_i": len(words) if last else 0}))
    return sets, results


RESULT_PORTS = {"node_kind_i": 2, "node_tag_i": 2, "node_node_i": 32, "node_degree_i": 32, "node_zero_run_i": 32,
                "node_pool_base_i": 6, "node_lane_base_i": 6, "node_partials_used_i": 4, "node_release_words_i": 7,
                "node_err_i": 8}


def shared_piece_allowed(job):
    """Whether the job's short rows may leave several to a piece."""
    chunks, slot, _, _ = model.row_shape(job["row_len"])
    row_bytes = job["row_len"] * model.output_elem_bytes(job)
    return (slot == job["row_len"] and row_bytes <= 32 and job["out_stride"] == row_bytes
            and job["out_base"] % row_bytes == 0)


async def run_jobs(dut, jobs, seed, bubble_rate=0.2, stall_rate=0.3, interleave=False, abort=None, clock=True):
    """Drive the jobs, check every row against the model and return the cycle of each piece by node.
    abort is a (tag, cycle) pair: that job is aborted from that cycle on and may end ABORTED or OK
    with any of its rows missing or cut, while every other job must still be complete."""
    rng = random.Random(seed)
    if clock:
        cocotb.start_soon(Clock(dut.clk_i, 2.5, unit="ns").start())
    aborted_tag, abort_cycle = abort if abort is not None else (None, None)
    for name, value in ctx_ports(jobs).items():
        getattr(dut, name).value = value
    dut.abort_i.value = 0
    dut.rst_ni.value = 0
    dut.node_valid_i.value = 0
    for name in RESULT_PORTS:
        getattr(dut, name).value = 0
    dut.pool_wr_en_i.value = 0
    dut.out_ready_i.value = 0
    await ClockCycles(dut.clk_i, 3)
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 1

    sets, results = schedule(jobs, interleave)
    expected_release = sum(len(words) for words in sets)
    released = 0
    free = POOL_WORDS
    alloc = 0
    bases = {}
    next_set = 0
    writing = []
    write_at = 0
    index = 0
    offered = 0
    got_rows = {}
    pieces = []
    jobs_by_tag = {job["tag"]: job for job in jobs}
    partial_rows = {}
    node_tag = {}
    every_piece = {}
    ends = []
    cycle = 0
    idle = 0
    while len(ends) < len(jobs):
        await FallingEdge(dut.clk_i)
        cycle += 1
        if cycle == abort_cycle:
            dut.abort_i.value = 1 << aborted_tag

        # words are written ahead of the results that read them, one word per cycle
        dut.pool_wr_en_i.value = 0
        if not writing and next_set < len(sets) and free >= len(sets[next_set]):
            writing = list(sets[next_set])
            write_at = alloc
            bases[next_set] = (alloc, cycle + len(writing))
            alloc = (alloc + len(writing)) % POOL_WORDS
            free -= len(writing)
            next_set += 1
        if writing:
            dut.pool_wr_en_i.value = 1
            dut.pool_wr_addr_i.value = write_at
            dut.pool_wr_data_i.value = pack_lanes(writing.pop(0))
            write_at = (write_at + 1) % POOL_WORDS

        # up to four results a cycle; lanes not taken stay offered
        ready = [index + lane < len(results) and (results[index + lane][0] is None
                 or (results[index + lane][0] in bases and bases[results[index + lane][0]][1] <= cycle))
                 for lane in range(NODES_PER_BEAT)]
        written = 0
        while written < NODES_PER_BEAT and ready[written]:
            written += 1
        count = max(offered, written if bubble_rate == 0 else min(written, rng.randrange(1, NODES_PER_BEAT + 1)))
        if not offered and rng.random() < bubble_rate:
            count = 0
        lane_values = {name: 0 for name in RESULT_PORTS}
        for lane in range(count):
            set_id, ports = results[index + lane]
            ports = dict(ports)
            if set_id is not None:
                ports["node_pool_base_i"] = bases[set_id][0]
            for name, width in RESULT_PORTS.items():
                lane_values[name] |= (ports.get(name, 0) & ((1 << width) - 1)) << (width * lane)
        for name, value in lane_values.items():
            getattr(dut, name).value = value
        dut.node_valid_i.value = (1 << count) - 1
        dut.out_ready_i.value = int(rng.random() >= stall_rate)
        await ReadOnly()
        taken = 0
        node_ready = int(dut.node_ready_o.value)
        while taken < count and (node_ready >> taken) & 1:
            taken += 1
        index += taken
        offered = count - taken
        if int(dut.pool_release_valid_o.value):
            words = int(dut.pool_release_words_o.value)
            free += words
            released += words
            assert free <= POOL_WORDS, f"{free} pool words free after a release of {words}"
        if int(dut.out_valid_o.value) and int(dut.out_ready_i.value):
            idle = 0
            if int(dut.out_kind_o.value) == OUT_JOB_END:
                ends.append((int(dut.out_tag_o.value), int(dut.out_status_o.value)))
            else:
                first = int(dut.out_node_o.value)
                offset = int(dut.out_row_off_o.value)
                nbytes = int(dut.out_nbytes_o.value)
                data = int(dut.out_data_o.value).to_bytes(64, "little")[:nbytes]
                extra = int(dut.out_extra_rows_o.value)
                pieces.append((cycle, extra + 1))
                if extra:
                    job = jobs_by_tag[int(dut.out_tag_o.value)]
                    row_bytes = job["row_len"] * model.output_elem_bytes(job)
                    assert shared_piece_allowed(job), f"rows of node {first} share a piece in a job that forbids it"
                    assert offset == 0 and int(dut.out_row_last_o.value), f"shared piece at node {first} not whole"
                    assert nbytes == (extra + 1) * row_bytes, f"shared piece at node {first} holds {nbytes} bytes"
                    line_offset = (job["out_base"] + first * job["out_stride"]) % 64
                    assert line_offset + nbytes <= 64, f"shared piece at node {first} crosses a line"
                    split = [(first + row, 0, data[row * row_bytes:(row + 1) * row_bytes])
                             for row in range(extra + 1)]
                else:
                    split = [(first, offset, data)]
                for node, row_offset, row_data in split:
                    node_tag[node] = int(dut.out_tag_o.value)
                    every_piece.setdefault(node, {})[row_offset] = row_data
                    assert node not in got_rows, f"node {node} written twice"
                    row = partial_rows.setdefault(node, {})
                    assert row_offset not in row, f"node {node} offset {row_offset} written twice"
                    row[row_offset] = row_data
                    if int(dut.out_row_last_o.value):
                        got_rows[node] = b"".join(row[key] for key in sorted(row))
                        del partial_rows[node]
        else:
            idle += 1
            assert idle < 2000, f"no output for 2000 cycles, {index} of {len(results)} results sent"
    unfinished = sorted(node for node in partial_rows if node_tag[node] != aborted_tag)
    assert not unfinished, f"rows left unfinished: {unfinished}"
    await ClockCycles(dut.clk_i, 4)
    assert released == expected_release, f"{released} pool words released, {expected_release} written"

    checked = 0
    for job, (tag, status) in zip(jobs, ends):
        assert tag == job["tag"], f"job end of tag {tag}, expected {job['tag']}"
        if tag == aborted_tag:
            assert status in (STATUS_OK, STATUS_ABORTED), f"aborted job {tag} ended with status {status}"
            for node, data in expected_rows(job).items():
                for row_offset, row_data in every_piece.get(node, {}).items():
                    assert row_data == data[row_offset:row_offset + len(row_data)], \
                        f"node {node} of aborted tag {tag} differs at offset {row_offset}"
            continue
        assert status == STATUS_OK, f"job {tag} ended with status {status}"
        for node, data in expected_rows(job).items():
            assert node in got_rows, f"node {node} not written"
            if got_rows[node] != data:
                got = np.frombuffer(got_rows[node], dtype=np.uint8)
                want = np.frombuffer(data, dtype=np.uint8)
                first = int(np.nonzero(got != want)[0][0]) if len(got) == len(want) else -1
                raise AssertionError(f"node {node} of tag {tag} differs at byte {first}: "
                                     f"got {got_rows[node][first & ~3:(first & ~3) + 8].hex()} "
                                     f"want {data[first & ~3:(first & ~3) + 8].hex()}")
            checked += 1
    dut._log.info("%d rows checked over %d jobs, %d pieces", checked, len(jobs), len(pieces))
    return pieces


@cocotb.test()
async def short_rows_sharing_words(dut):
    """Nodes at every row slot of shared pool words, with every partial count."""
    stimulus = Stimulus(301)
    rng = stimulus.rng
    jobs = [stimulus.job(0, model.OP_SUM, 8),
            stimulus.job(1, model.OP_MAX, 13, out_fmt=model.OUT_BF16),
            stimulus.job(2, model.OP_MEAN, 32, relu=1),
            stimulus.job(3, model.OP_MIN, 5, in_fmt=model.IN_INT8, out_fmt=model.OUT_INT32)]
    for job in jobs:
        for used in list(range(1, 9)) * 2:
            stimulus.add_set(job, used, special_rate=0.1)
        stimulus.add_zeros(job, rng.randrange(1, 4))
        for _ in range(6):
            stimulus.add_set(job, rng.randrange(1, 9), special_rate=0.1)
    await run_jobs(dut, jobs, seed=302)


@cocotb.test()
async def short_rows_scaled(dut):
    """Mean and INT8 scaling of rows that sit in the upper slots of a word."""
    stimulus = Stimulus(311)
    jobs = [stimulus.job(0, model.OP_MEAN, 16, out_fmt=model.OUT_BF16),
            stimulus.job(1, model.OP_SUM, 24, in_fmt=model.IN_INT8, out_fmt=model.OUT_FP32, int8_scale=0x3C4CCCCD),
            stimulus.job(2, model.OP_MEAN, 7, in_fmt=model.IN_INT8, out_fmt=model.OUT_BF16, int8_scale=0xBD23D70A,
                         relu=1),
            stimulus.job(3, model.OP_WSUM, 9, in_fmt=model.IN_INT8, out_fmt=model.OUT_FP32, int8_scale=0x3F800000,
                         wfrac=5)]
    for job in jobs:
        _, slot, per_word, _ = model.row_shape(job["row_len"])
        for used in range(1, 9):
            stimulus.add_set(job, used, slots=[per_word - 1])
            stimulus.add_set(job, used, slots=list(range(per_word)))
    await run_jobs(dut, jobs, seed=312)


@cocotb.test()
async def long_rows_every_partial_count(dut):
    """Chunks of one and two halves with odd and even partial counts."""
    stimulus = Stimulus(321)
    jobs = [stimulus.job(0, model.OP_SUM, 33, out_fmt=model.OUT_BF16),
            stimulus.job(1, model.OP_MAX, 100, relu=1),
            stimulus.job(2, model.OP_MEAN, 200, out_fmt=model.OUT_BF16),
            stimulus.job(3, model.OP_SUM, 520, in_fmt=model.IN_INT8, out_fmt=model.OUT_INT32)]
    for job in jobs:
        partials = model.row_shape(job["row_len"])[3]
        for used in list(range(1, partials + 1)) * 2:
            stimulus.add_set(job, used, special_rate=0.05)
    await run_jobs(dut, jobs, seed=322)


@cocotb.test()
async def zero_rows_whole_beside_abort(dut):
    """Zero rows longer than a piece stay whole while a job of long rows on another tag is aborted, at
    abort times spread over that job."""
    cocotb.start_soon(Clock(dut.clk_i, 2.5, unit="ns").start())
    for abort_cycle in range(40, 400, 24):
        stimulus = Stimulus(401 + abort_cycle)
        rng = stimulus.rng
        jobs = [stimulus.job(1, model.OP_SUM, 200),
                stimulus.job(0, model.OP_WSUM, 29, in_fmt=model.IN_INT8, out_fmt=model.OUT_INT32, wfrac=5,
                             out_stride=116, out_base=40)]
        partials = model.row_shape(200)[3]
        for _ in range(10):
            stimulus.add_set(jobs[0], rng.randint(1, partials))
            stimulus.add_zeros(jobs[1], rng.randrange(1, 3))
        stimulus.add_set(jobs[1], rng.randrange(1, 9))
        await run_jobs(dut, jobs, seed=402 + abort_cycle, interleave=True, abort=(1, abort_cycle), clock=False)



@cocotb.test()
async def mean_after_int8_mean_abort(dut):
    """A mean job of long rows is exact after an abort cuts an INT8 mean job of two-chunk rows, at abort
    times spread over that job."""
    cocotb.start_soon(Clock(dut.clk_i, 2.5, unit="ns").start())
    for abort_cycle in range(24, 160, 9):
        stimulus = Stimulus(501 + abort_cycle)
        rng = stimulus.rng
        jobs = [stimulus.job(3, model.OP_MEAN, 127, in_fmt=model.IN_INT8, int8_scale=0x3C4CCCCD),
                stimulus.job(2, model.OP_MEAN, 127, out_fmt=model.OUT_BF16)]
        partials = model.row_shape(127)[3]
        for _ in range(12):
            stimulus.add_set(jobs[0], partials, degrees=(9, 200))
        for _ in range(12):
            stimulus.add_set(jobs[1], rng.randint(1, partials), degrees=(9, 200))
        await run_jobs(dut, jobs, seed=502 + abort_cycle, abort=(3, abort_cycle), clock=False)

async def piece_rate(dut, job, seed):
    """Pieces and rows per cycle from the first piece to the last, with no bubbles or stalls."""
    pieces = await run_jobs(dut, [job], seed=seed, bubble_rate=0.0, stall_rate=0.0)
    span = pieces[-1][0] - pieces[0][0] + 1
    rows = sum(count for _, count in pieces)
    dut._log.info("%d pieces and %d rows over %d cycles", len(pieces), rows, span)
    print(f"MEASURE {job['row_len']}-element rows: {len(pieces) / span:.3f} pieces and {rows / span:.3f} rows "
          f"per cycle")
    return len(pieces) / span, rows / span


@cocotb.test()
async def one_piece_per_cycle_short(dut):
    """Single-partial 8-element rows, eight to a word, leave at one line per cycle."""
    stimulus = Stimulus(331)
    job = stimulus.job(0, model.OP_SUM, 8, out_fmt=model.OUT_BF16)
    for _ in range(24):
        stimulus.add_set(job, 1, slots=list(range(8)))
    pieces, rows = await piece_rate(dut, job, 332)
    assert pieces >= 0.95 and rows >= 3.8, f"{pieces:.3f} pieces and {rows:.3f} rows per cycle"


@cocotb.test()
async def short_fp32_rows_two_per_cycle(dut):
    """Degree-1 max nodes on 8-element FP32 rows, eight to a word, leave two to a line per cycle."""
    stimulus = Stimulus(361)
    job = stimulus.job(0, model.OP_MAX, 8)
    for _ in range(24):
        stimulus.add_set(job, 1, slots=list(range(8)), degree=1)
    pieces, rows = await piece_rate(dut, job, 362)
    assert pieces >= 0.95 and rows >= 1.9, f"{pieces:.3f} pieces and {rows:.3f} rows per cycle"


@cocotb.test()
async def short_rows_unpacked_stride(dut):
    """Rows with a gap between them, or whose line offset is not a multiple of their size, leave one to a piece."""
    stimulus = Stimulus(371)
    jobs = [stimulus.job(0, model.OP_MAX, 8, out_stride=48),
            stimulus.job(1, model.OP_SUM, 8, out_fmt=model.OUT_BF16, out_base=8),
            stimulus.job(2, model.OP_MEAN, 8, out_stride=64),
            stimulus.job(3, model.OP_MIN, 7)]
    for job in jobs:
        for _ in range(6):
            stimulus.add_set(job, 1, slots=list(range(8)), degrees=(1, 8))
    pieces = await run_jobs(dut, jobs, seed=372)
    assert all(count == 1 for _, count in pieces), "rows shared a piece"


@cocotb.test()
async def short_rows_shared_pieces(dut):
    """Rows of 16 and 32 bytes at every line offset share pieces, cut at line ends and at partial counts."""
    stimulus = Stimulus(381)
    rng = stimulus.rng
    jobs = [stimulus.job(0, model.OP_MAX, 8, out_base=32),
            stimulus.job(1, model.OP_SUM, 8, out_fmt=model.OUT_BF16, out_base=48),
            stimulus.job(2, model.OP_MIN, 16, out_fmt=model.OUT_BF16, relu=1),
            stimulus.job(3, model.OP_WSUM, 8, in_fmt=model.IN_INT8, out_fmt=model.OUT_INT32)]
    for job in jobs:
        per_word = model.row_shape(job["row_len"])[2]
        for _ in range(20):
            slots = sorted(rng.sample(range(per_word), rng.randrange(1, per_word + 1)))
            stimulus.add_set(job, 1 if rng.random() < 0.8 else rng.randrange(2, 9), slots=slots,
                             special_rate=0.05)
            if rng.random() < 0.1:
                stimulus.add_zeros(job, rng.randrange(1, 3))
    pieces = await run_jobs(dut, jobs, seed=382)
    assert any(count > 2 for _, count in pieces), "no piece held more than two rows"


@cocotb.test()
async def mean_rows_shared_pieces(dut):
    """Mean rows of degree 1 to 8 share entries and pieces, each row with its own reciprocal, among
    rows of larger degree or more partials that take the reciprocal unit and leave alone."""
    stimulus = Stimulus(391)
    rng = stimulus.rng
    jobs = [stimulus.job(0, model.OP_MEAN, 8, out_fmt=model.OUT_BF16, out_base=16),
            stimulus.job(1, model.OP_MEAN, 8, in_fmt=model.IN_INT8, out_fmt=model.OUT_FP32, int8_scale=0xBD23D70A,
                         relu=1),
            stimulus.job(2, model.OP_MEAN, 16, out_fmt=model.OUT_BF16),
            stimulus.job(3, model.OP_MEAN, 8, in_fmt=model.IN_INT8, out_fmt=model.OUT_BF16, int8_scale=0x3C4CCCCD,
                         out_base=32)]
    for job in jobs:
        per_word = model.row_shape(job["row_len"])[2]

        # every degree of the table in every row slot, then mixed degrees
        for degree in range(1, 9):
            stimulus.add_set(job, 1, slots=list(range(per_word)), degree=degree)
        for _ in range(24):
            slots = sorted(rng.sample(range(per_word), rng.randrange(1, per_word + 1)))
            pick = rng.random()
            if pick < 0.7:
                stimulus.add_set(job, 1, slots=slots, degrees=(1, 8), special_rate=0.05)
            elif pick < 0.85:
                stimulus.add_set(job, 1, slots=slots, degrees=(1, 12), special_rate=0.05)
            else:
                stimulus.add_set(job, rng.randrange(2, 9), slots=slots, degrees=(1, 8))
            if rng.random() < 0.1:
                stimulus.add_zeros(job, rng.randrange(1, 3))
    pieces = await run_jobs(dut, jobs, seed=392)
    assert any(count > 2 for _, count in pieces), "no piece held more than two rows"


@cocotb.test()
async def mean_bf16_rows_four_per_cycle(dut):
    """Mean rows of degree 1 to 8 on 8-element BF16 rows leave four to a line per cycle, as sums do."""
    stimulus = Stimulus(395)
    job = stimulus.job(0, model.OP_MEAN, 8, out_fmt=model.OUT_BF16)
    for _ in range(24):
        stimulus.add_set(job, 1, slots=list(range(8)), degrees=(1, 8))
    pieces, rows = await piece_rate(dut, job, 396)
    assert pieces >= 0.95 and rows >= 3.8, f"{pieces:.3f} pieces and {rows:.3f} rows per cycle"


@cocotb.test()
async def mean_fp32_rows_two_per_cycle(dut):
    """Degree-1 mean nodes on 8-element FP32 rows leave two to a line per cycle, as max does."""
    stimulus = Stimulus(397)
    job = stimulus.job(0, model.OP_MEAN, 8)
    for _ in range(24):
        stimulus.add_set(job, 1, slots=list(range(8)), degree=1)
    pieces, rows = await piece_rate(dut, job, 398)
    assert pieces >= 0.95 and rows >= 1.9, f"{pieces:.3f} pieces and {rows:.3f} rows per cycle"


@cocotb.test()
async def one_piece_per_cycle_long(dut):
    """64-element rows of one or three partials keep the output port busy."""
    stimulus = Stimulus(341)
    job = stimulus.job(0, model.OP_SUM, 64, out_fmt=model.OUT_BF16)
    for _ in range(48):
        stimulus.add_set(job, 1)
    pieces, _ = await piece_rate(dut, job, 342)
    assert pieces >= 0.95, f"{pieces:.3f} pieces per cycle with one partial"


@cocotb.test()
async def one_piece_per_cycle_three_partials(dut):
    stimulus = Stimulus(351)
    job = stimulus.job(0, model.OP_SUM, 64)
    for _ in range(32):
        stimulus.add_set(job, 3)
    pieces, _ = await piece_rate(dut, job, 352)
    assert pieces >= 0.95, f"{pieces:.3f} pieces per cycle with three partials"
