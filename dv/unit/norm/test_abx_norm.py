import random

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly

import reduce_model as model

ITEM_NODE, ITEM_ZERO, ITEM_JOB_END = range(3)
OUT_ROW, OUT_JOB_END = range(2)
STATUS_OK = 0
LANES = 64
POOL_WORDS = 64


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
            wfrac=0):
        return {"tag": tag, "op": op, "in_fmt": in_fmt, "out_fmt": out_fmt, "relu": relu, "row_len": row_len,
                "int8_scale": int8_scale, "wfrac": wfrac, "items": []}

    def add_set(self, job, used, slots=None, special_rate=0.02, degree=None):
        """One set of pool words, shared by nodes in the given row slots (short rows) or one long row."""
        chunks, slot, per_word, partials = model.row_shape(job["row_len"])
        assert 1 <= used <= partials
        if slot:
            chunks = 1
        words = [self.word(job, special_rate) for _ in range(used * chunks)]
        if slots is None:
            slots = sorted(self.rng.sample(range(per_word), self.rng.randrange(1, per_word + 1))) if slot else [0]
        nodes = []
        for index in slots:
            node_degree = degree if degree is not None else self.rng.randrange(1, 200)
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
             "ctx_int8_scale_i": 0, "ctx_wfrac_i": 0}
    for job in jobs:
        tag = job["tag"]
        ports["ctx_op_i"] |= job["op"] << (3 * tag)
        ports["ctx_in_fmt_i"] |= job["in_fmt"] << (2 * tag)
        ports["ctx_out_fmt_i"] |= job["out_fmt"] << (2 * tag)
        ports["ctx_relu_i"] |= job["relu"] << tag
        ports["ctx_row_len_i"] |= job["row_len"] << (11 * tag)
        ports["ctx_int8_scale_i"] |= job["int8_scale"] << (32 * tag)
        ports["ctx_wfrac_i"] |= job["wfrac"] << (4 * tag)
    return ports


def pack_lanes(values):
    word = 0
    for lane, value in enumerate(values):
        word |= (int(value) & 0xFFFFFFFF) << (32 * lane)
    return word


def schedule(jobs):
    """Word sets, and node results that name the set whose words they read."""
    sets = []
    results = []
    for job in jobs:
        for item in job["items"]:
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
        results.append((None, {"node_kind_i": ITEM_JOB_END, "node_tag_i": job["tag"]}))
    return sets, results


RESULT_PORTS = ["node_kind_i", "node_tag_i", "node_node_i", "node_degree_i", "node_zero_run_i", "node_pool_base_i",
                "node_lane_base_i", "node_partials_used_i", "node_release_words_i", "node_err_i"]


async def run_jobs(dut, jobs, seed, bubble_rate=0.2, stall_rate=0.3):
    """Drive the jobs, check every row against the model and return the cycle of each piece by node."""
    rng = random.Random(seed)
    cocotb.start_soon(Clock(dut.clk_i, 2.5, unit="ns").start())
    for name, value in ctx_ports(jobs).items():
        getattr(dut, name).value = value
    dut.abort_i.value = 0
    dut.rst_ni.value = 0
    dut.node_valid_i.value = 0
    dut.pool_wr_en_i.value = 0
    dut.out_ready_i.value = 0
    await ClockCycles(dut.clk_i, 3)
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 1

    sets, results = schedule(jobs)
    expected_release = sum(len(words) for words in sets)
    released = 0
    free = POOL_WORDS
    alloc = 0
    bases = {}
    next_set = 0
    writing = []
    write_at = 0
    index = 0
    offered = False
    got_rows = {}
    partial_rows = {}
    piece_cycles = {}
    ends = []
    cycle = 0
    idle = 0
    while len(ends) < len(jobs):
        await FallingEdge(dut.clk_i)
        cycle += 1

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

        driving = False
        if index < len(results):
            set_id, ports = results[index]
            written = set_id is None or (set_id in bases and bases[set_id][1] <= cycle)
            driving = written and (offered or rng.random() >= bubble_rate)
            if driving:
                ports = dict(ports)
                if set_id is not None:
                    ports["node_pool_base_i"] = bases[set_id][0]
                for name in RESULT_PORTS:
                    getattr(dut, name).value = ports.get(name, 0)
        offered = driving
        dut.node_valid_i.value = int(driving)
        dut.out_ready_i.value = int(rng.random() >= stall_rate)
        await ReadOnly()
        if driving and int(dut.node_ready_o.value):
            index += 1
            offered = False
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
                node = int(dut.out_node_o.value)
                offset = int(dut.out_row_off_o.value)
                count = int(dut.out_nbytes_o.value)
                data = int(dut.out_data_o.value).to_bytes(64, "little")[:count]
                assert node not in got_rows, f"node {node} written twice"
                row = partial_rows.setdefault(node, {})
                assert offset not in row, f"node {node} offset {offset} written twice"
                row[offset] = data
                piece_cycles.setdefault(node, []).append(cycle)
                if int(dut.out_row_last_o.value):
                    got_rows[node] = b"".join(row[key] for key in sorted(row))
                    del partial_rows[node]
        else:
            idle += 1
            assert idle < 2000, f"no output for 2000 cycles, {index} of {len(results)} results sent"
    assert not partial_rows, f"rows left unfinished: {sorted(partial_rows)}"
    await ClockCycles(dut.clk_i, 4)
    assert released == expected_release, f"{released} pool words released, {expected_release} written"

    checked = 0
    for job, (tag, status) in zip(jobs, ends):
        assert tag == job["tag"], f"job end of tag {tag}, expected {job['tag']}"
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
    dut._log.info("%d rows checked over %d jobs", checked, len(jobs))
    return piece_cycles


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


async def piece_rate(dut, job, seed):
    piece_cycles = await run_jobs(dut, [job], seed=seed, bubble_rate=0.0, stall_rate=0.0)
    cycles = sorted(c for node_cycles in piece_cycles.values() for c in node_cycles)
    span = cycles[-1] - cycles[0] + 1
    dut._log.info("%d pieces over %d cycles", len(cycles), span)
    return len(cycles) / span


@cocotb.test()
async def one_piece_per_cycle_short(dut):
    """Single-partial 8-element rows, eight to a word, leave at one row per cycle."""
    stimulus = Stimulus(331)
    job = stimulus.job(0, model.OP_SUM, 8, out_fmt=model.OUT_BF16)
    for _ in range(24):
        stimulus.add_set(job, 1, slots=list(range(8)))
    rate = await piece_rate(dut, job, 332)
    assert rate >= 0.95, f"{rate:.3f} pieces per cycle"


@cocotb.test()
async def one_piece_per_cycle_long(dut):
    """64-element rows of one or three partials keep the output port busy."""
    stimulus = Stimulus(341)
    job = stimulus.job(0, model.OP_SUM, 64, out_fmt=model.OUT_BF16)
    for _ in range(48):
        stimulus.add_set(job, 1)
    rate = await piece_rate(dut, job, 342)
    assert rate >= 0.95, f"{rate:.3f} pieces per cycle with one partial"


@cocotb.test()
async def one_piece_per_cycle_three_partials(dut):
    stimulus = Stimulus(351)
    job = stimulus.job(0, model.OP_SUM, 64)
    for _ in range(32):
        stimulus.add_set(job, 3)
    rate = await piece_rate(dut, job, 352)
    assert rate >= 0.95, f"{rate:.3f} pieces per cycle with three partials"
