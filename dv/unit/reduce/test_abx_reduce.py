import random

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly

import reduce_model as model

GRP_LONG, GRP_SHORT, GRP_MARKER = range(3)
ITEM_NODE, ITEM_ZERO, ITEM_JOB_END = range(3)
OUT_ROW, OUT_JOB_END = range(2)
STATUS_OK, STATUS_ERROR, STATUS_ABORTED = 0, 2, 3
ERR_NONE, ERR_FEAT_READ, ERR_ABORT = 0, 8, 10
LANES = 64
PIECE_PORTS = ["grp_kind_i", "grp_info_kind_i", "grp_tag_i", "grp_node_i", "grp_degree_i", "grp_zero_run_i",
               "grp_info_err_i", "grp_lanes_i", "grp_lane_valid_i", "grp_group_i", "grp_chunk_i",
               "grp_row_valid_i", "grp_weight_i", "grp_node_last_i", "grp_err_i", "grp_err_edge_i",
               "grp_row_end_i", "grp_row_node_i", "grp_row_degree_i", "grp_row_err_i", "grp_row_err_edge_i", "grp_marker_tail_i"]


class Stimulus:
    def __init__(self, seed):
        self.rng = random.Random(seed)
        self.next_node = 100

    def value(self, integer, special_rate, int8_only=False):
        rng = self.rng
        if integer:
            if rng.random() < 0.1 and not int8_only:
                return rng.getrandbits(32)
            return rng.randrange(-128, 128) & 0xFFFFFFFF
        if rng.random() < special_rate:
            return rng.choice([0x00000000, 0x80000000, 0x7F800000, 0xFF800000, 0x7FC00000, 0x00000001,
                               0x807FFFFF, 0x00400000, 0x7F7FFFFF, 0xFF7FFFFF])
        return (rng.getrandbits(1) << 31) | (rng.randrange(112, 142) << 23) | rng.getrandbits(23)

    def row(self, job, special_rate):
        integer = job["in_fmt"] == model.IN_INT8
        # unpack sign-extends INT8 elements, which the weight multiply relies on
        int8_only = integer and job["op"] == model.OP_WSUM
        return np.array([self.value(integer, special_rate, int8_only) for _ in range(job["row_len"])],
                        dtype=np.uint32)

    def weight(self, job):
        rng = self.rng
        if job["in_fmt"] != model.IN_INT8:
            return (rng.getrandbits(1) << 31) | (rng.randrange(118, 134) << 23) | rng.getrandbits(23)
        pick = rng.randrange(10)
        sign = rng.getrandbits(1) << 31
        wfrac = job["wfrac"]
        if pick == 0:
            # exact ties of w * 2^wfrac, rounding to even either way
            tie = rng.randrange(-40000, 40000) + 0.5
            return int(np.float32(tie * 2.0 ** -wfrac).view(np.uint32))
        if pick == 1:
            return sign | rng.choice([0x7F800000, 0x7FC00000, 0x7F800001, 0x00000000, 0x00000001, 0x007FFFFF,
                                      0x7F7FFFFF, 0x3F000000, 0x3EFFFFFF])
        if pick == 2:
            # near and past the saturation limits
            return sign | ((127 + 15 - wfrac) << 23) | rng.choice([0, 1, 0x7FFFFF, rng.getrandbits(23)])
        return sign | (rng.randrange(127 - wfrac - 3, 127 - wfrac + 15) << 23) | rng.getrandbits(23)

    def job(self, tag, op, row_len, degrees, in_fmt=model.IN_FP32, out_fmt=model.OUT_FP32, relu=0,
            special_rate=0.02, error_node=None, zero_runs=(), int8_scale=0x3F800000, wfrac=0):
        job = {"tag": tag, "op": op, "in_fmt": in_fmt, "out_fmt": out_fmt, "relu": relu, "row_len": row_len,
               "int8_scale": int8_scale, "wfrac": wfrac, "items": []}
        for position, degree in enumerate(degrees):
            if position in zero_runs:
                job["items"].append(("zeros", self.next_node, zero_runs[position]))
                self.next_node += zero_runs[position]
            rows = [self.row(job, special_rate) for _ in range(degree)]
            weights = [self.weight(job) for _ in range(degree)]
            job["items"].append(("node", self.next_node, rows, weights, position == error_node))
            self.next_node += 1
        return job


def ctx_ports(jobs_by_tag):
    ports = {"ctx_op_i": 0, "ctx_in_fmt_i": 0, "ctx_out_fmt_i": 0, "ctx_relu_i": 0, "ctx_row_len_i": 0,
             "ctx_int8_scale_i": 0, "ctx_wfrac_i": 0}
    for tag, job in jobs_by_tag.items():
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


def filled_pieces(job, rng):
    """Lane groups of a max or min job on short rows, filled across nodes as unpack sends
    them: a group closes when its rows are full, and a marker flushes the open rows."""
    pieces = []
    tag = job["tag"]
    row_len = job["row_len"]
    _, slot, per_group, _ = model.row_shape(row_len)
    rows_open = []

    def close(marker=None):
        lanes = [rng.getrandbits(32) for _ in range(LANES)]
        piece = {"grp_kind_i": GRP_SHORT, "grp_info_kind_i": ITEM_NODE, "grp_tag_i": tag,
                 "grp_lane_valid_i": (1 << LANES) - 1}
        fields = {"grp_row_valid_i": 0, "grp_row_end_i": 0, "grp_row_node_i": 0, "grp_row_err_i": 0,
                  "grp_row_err_edge_i": 0}
        for index, (node, row, end, err) in enumerate(rows_open):
            lanes[index * slot:index * slot + row_len] = [int(v) for v in row]
            fields["grp_row_valid_i"] |= 1 << index
            fields["grp_row_end_i"] |= end << index
            fields["grp_row_node_i"] |= node << (32 * index)
            if err:
                fields["grp_row_err_i"] |= ERR_FEAT_READ << (8 * index)
                fields["grp_row_err_edge_i"] |= (5000 + node) << (32 * index)
        piece.update(fields, grp_lanes_i=pack_lanes(lanes), grp_node_i=rows_open[-1][0] if rows_open else 0)
        if marker is not None:
            piece.update(marker, grp_marker_tail_i=1, grp_node_last_i=1)
            if not rows_open:
                piece["grp_kind_i"] = GRP_MARKER
                del piece["grp_marker_tail_i"]
        pieces.append(piece)
        rows_open.clear()

    for item in job["items"]:
        if item[0] == "zeros":
            _, node, count = item
            close({"grp_info_kind_i": ITEM_ZERO, "grp_node_i": node, "grp_zero_run_i": count})
            continue
        _, node, rows, _, failing = item
        for index, row in enumerate(rows):
            last = index == len(rows) - 1
            rows_open.append((node, row, int(last), int(failing and last)))
            if len(rows_open) == per_group:
                close()
    close({"grp_info_kind_i": ITEM_JOB_END, "grp_node_i": 0})
    return pieces


def block_of(rows):
    return max(2, 1 << (rows - 1).bit_length())


def packed_pieces(job, rng):
    """Lane groups of a sum, weighted sum or mean on 8 or 16-lane rows as unpack sends them:
    a node starts at the next multiple of its first block (a new group if it does not fit,
    and always for more than k/2 edges) and leaves the free row at the end of its last block,
    which is the whole group for a node of more than eight groups."""
    pieces = []
    tag = job["tag"]
    row_len = job["row_len"]
    _, slot, per_group, partials = model.row_shape(row_len)
    state = {"rows": [], "free": 0, "lead_group": 0}

    def close(marker=None):
        rows_open = state["rows"]
        lanes = [rng.getrandbits(32) for _ in range(LANES)]
        piece = {"grp_kind_i": GRP_SHORT, "grp_info_kind_i": ITEM_NODE, "grp_tag_i": tag,
                 "grp_lane_valid_i": (1 << LANES) - 1, "grp_group_i": state["lead_group"]}
        fields = {"grp_row_valid_i": 0, "grp_row_end_i": 0, "grp_row_node_i": 0, "grp_row_degree_i": 0,
                  "grp_row_err_i": 0, "grp_row_err_edge_i": 0, "grp_weight_i": 0}
        for position, node, degree, row, weight, end, err in rows_open:
            lanes[position * slot:position * slot + row_len] = [int(v) for v in row]
            fields["grp_row_valid_i"] |= 1 << position
            fields["grp_row_end_i"] |= end << position
            fields["grp_row_node_i"] |= node << (32 * position)
            fields["grp_row_degree_i"] |= degree << (32 * position)
            fields["grp_weight_i"] |= weight << (32 * position)
            if err:
                fields["grp_row_err_i"] |= ERR_FEAT_READ << (8 * position)
                fields["grp_row_err_edge_i"] |= (5000 + node) << (32 * position)
        piece.update(fields, grp_lanes_i=pack_lanes(lanes))
        if rows_open:
            piece.update(grp_node_i=rows_open[0][1], grp_degree_i=rows_open[0][2],
                         grp_node_last_i=int(fields["grp_row_end_i"] != 0))
        if marker is not None:
            piece.update(marker, grp_marker_tail_i=1, grp_node_last_i=1)
            if not rows_open:
                piece = dict(marker, grp_kind_i=GRP_MARKER, grp_tag_i=tag, grp_node_last_i=1)
        if rows_open or marker is not None:
            pieces.append(piece)
        rows_open.clear()
        state["free"] = 0

    for item in job["items"]:
        if item[0] == "zeros":
            _, node, count = item
            close({"grp_info_kind_i": ITEM_ZERO, "grp_node_i": node, "grp_zero_run_i": count})
            continue
        _, node, rows, weights, failing = item
        degree = len(rows)
        start_block = per_group if degree > per_group // 2 else block_of(degree)
        last_rows = (degree - 1) % per_group + 1
        end_block = per_group if degree > partials * per_group else block_of(last_rows)
        at = -(-state["free"] // start_block) * start_block
        if at >= per_group:
            close()
            at = 0
        for index, row in enumerate(rows):
            last = index == degree - 1
            if at == 0:
                state["lead_group"] = index // per_group
            state["rows"].append((at, node, degree, row, weights[index], int(last), int(failing and last)))
            at = -(-(at + 1) // end_block) * end_block if last else at + 1
            state["free"] = at
            if at >= per_group:
                close()
                at = 0
    close({"grp_info_kind_i": ITEM_JOB_END, "grp_node_i": 0})
    return pieces


def pieces_of(job, rng):
    """Lane groups for one job, as unpack would send them, with half chunks in either order."""
    pieces = []
    tag = job["tag"]
    row_len = job["row_len"]
    chunks, slot, per_group, _ = model.row_shape(row_len)

    def garbage():
        return rng.getrandbits(32)

    if slot and job["op"] in (model.OP_MAX, model.OP_MIN):
        return filled_pieces(job, rng)
    if slot in (8, 16):
        return packed_pieces(job, rng)

    for item in job["items"]:
        if item[0] == "zeros":
            _, node, count = item
            pieces.append({"grp_kind_i": GRP_MARKER, "grp_info_kind_i": ITEM_ZERO, "grp_tag_i": tag,
                           "grp_node_i": node, "grp_zero_run_i": count, "grp_node_last_i": 1})
            continue
        _, node, rows, weights, failing = item
        degree = len(rows)
        base = {"grp_info_kind_i": ITEM_NODE, "grp_tag_i": tag, "grp_node_i": node, "grp_degree_i": degree}
        node_pieces = []
        if slot:
            for group, start in enumerate(range(0, degree, per_group)):
                lanes = [garbage() for _ in range(LANES)]
                row_valid = 0
                weight_word = 0
                for index, row in enumerate(rows[start:start + per_group]):
                    lanes[index * slot:index * slot + row_len] = [int(v) for v in row]
                    row_valid |= 1 << index
                    weight_word |= weights[start + index] << (32 * index)
                node_pieces.append(dict(base, grp_kind_i=GRP_SHORT, grp_lanes_i=pack_lanes(lanes),
                                        grp_row_valid_i=row_valid, grp_weight_i=weight_word, grp_group_i=group,
                                        grp_lane_valid_i=(1 << LANES) - 1))
        else:
            for edge, row in enumerate(rows):
                for chunk in range(chunks):
                    count = min(LANES, row_len - LANES * chunk)
                    lanes = [int(v) for v in row[LANES * chunk:LANES * chunk + count]]
                    lanes += [garbage() for _ in range(LANES - count)]
                    mask = (1 << count) - 1
                    common = dict(base, grp_kind_i=GRP_LONG, grp_lanes_i=pack_lanes(lanes), grp_group_i=edge,
                                  grp_chunk_i=chunk, grp_weight_i=weights[edge])
                    if count > 1 and rng.random() < 0.4:
                        split = rng.randrange(1, count)
                        low = mask & ((1 << split) - 1)
                        halves = [low, mask & ~low]
                        if rng.random() < 0.3:
                            halves.reverse()
                        for half in halves:
                            masked = [lanes[i] if (half >> i) & 1 else garbage() for i in range(LANES)]
                            node_pieces.append(dict(common, grp_lane_valid_i=half, grp_lanes_i=pack_lanes(masked)))
                    else:
                        node_pieces.append(dict(common, grp_lane_valid_i=mask))
        node_pieces[-1]["grp_node_last_i"] = 1
        if failing:
            node_pieces[-1]["grp_err_i"] = ERR_FEAT_READ
            node_pieces[-1]["grp_err_edge_i"] = 5000 + node
        pieces.extend(node_pieces)
    pieces.append({"grp_kind_i": GRP_MARKER, "grp_info_kind_i": ITEM_JOB_END, "grp_tag_i": tag,
                   "grp_node_last_i": 1})
    return pieces


def expectations(job, aborted=False):
    """Rows by node and the job-end fields, from the model."""
    rows = {}
    end = (STATUS_OK, ERR_NONE, 0, 0)
    row_bytes = job["row_len"] * model.output_elem_bytes(job)
    if aborted:
        return rows, (STATUS_ABORTED, ERR_ABORT, 0, 0)
    for item in job["items"]:
        if item[0] == "zeros":
            _, node, count = item
            for offset in range(count):
                rows[node + offset] = bytes(row_bytes)
            continue
        _, node, node_rows, weights, failing = item
        if failing:
            end = (STATUS_ERROR, ERR_FEAT_READ, node, 5000 + node)
            break
        rows[node] = model.output_bytes(job, model.reduce_node(job, node_rows, weights), len(node_rows))
    return rows, end


async def run_jobs(dut, jobs, seed, aborted_tags=(), bubble_rate=0.2, stall_rate=0.3, hold_cycles=0):
    rng = random.Random(seed)
    cocotb.start_soon(Clock(dut.clk_i, 2.5, unit="ns").start())
    by_tag = {}
    for job in jobs:
        assert job["tag"] not in by_tag, "one job per tag in a run"
        by_tag[job["tag"]] = job
    for name, value in ctx_ports(by_tag).items():
        getattr(dut, name).value = value
    dut.abort_i.value = sum(1 << tag for tag in aborted_tags)
    dut.rst_ni.value = 0
    dut.grp_valid_i.value = 0
    dut.out_ready_i.value = 0
    await ClockCycles(dut.clk_i, 3)
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 1

    pieces = [piece for job in jobs for piece in pieces_of(job, rng)]
    got_rows = {}
    partial_rows = {}
    ends = []
    index = 0
    idle = 0
    offered = False
    cycle = 0
    while len(ends) < len(jobs):
        await FallingEdge(dut.clk_i)
        # a group once offered stays offered until it is taken
        driving = index < len(pieces) and (offered or rng.random() >= bubble_rate)
        offered = driving
        if driving:
            for name in PIECE_PORTS:
                getattr(dut, name).value = pieces[index].get(name, 0)
        dut.grp_valid_i.value = int(driving)
        dut.out_ready_i.value = int(cycle >= hold_cycles and rng.random() >= stall_rate)
        cycle += 1
        await ReadOnly()
        if driving and int(dut.grp_ready_o.value):
            index += 1
            offered = False
        if int(dut.out_valid_o.value) and int(dut.out_ready_i.value):
            idle = 0
            if int(dut.out_kind_o.value) == OUT_JOB_END:
                ends.append((int(dut.out_tag_o.value), (int(dut.out_status_o.value), int(dut.out_err_o.value),
                                                        int(dut.out_err_node_o.value),
                                                        int(dut.out_err_edge_o.value))))
            else:
                node = int(dut.out_node_o.value)
                offset = int(dut.out_row_off_o.value)
                count = int(dut.out_nbytes_o.value)
                data = int(dut.out_data_o.value).to_bytes(64, "little")[:count]
                assert node not in got_rows, f"node {node} written twice"
                row = partial_rows.setdefault(node, {})
                assert offset not in row, f"node {node} offset {offset} written twice"
                row[offset] = data
                if int(dut.out_row_last_o.value):
                    got_rows[node] = b"".join(row[key] for key in sorted(row))
                    del partial_rows[node]
        else:
            idle += 1
            assert idle < 5000, f"no output for 5000 cycles, {index} of {len(pieces)} groups sent"
    assert not partial_rows, f"rows left unfinished: {sorted(partial_rows)}"

    checked = 0
    for job, (tag, end) in zip(jobs, ends):
        assert tag == job["tag"], f"job end of tag {tag}, expected {job['tag']}"
        rows, expected_end = expectations(job, job["tag"] in aborted_tags)
        assert end == expected_end, f"job end {end}, expected {expected_end}"
        for node, data in rows.items():
            assert node in got_rows, f"node {node} not written"
            if got_rows[node] != data:
                got = np.frombuffer(got_rows[node], dtype=np.uint8)
                want = np.frombuffer(data, dtype=np.uint8)
                first = int(np.nonzero(got != want)[0][0]) if len(got) == len(want) else -1
                raise AssertionError(f"node {node} of tag {tag} differs at byte {first}: "
                                     f"got {got_rows[node][first & ~3:(first & ~3) + 8].hex()} "
                                     f"want {data[first & ~3:(first & ~3) + 8].hex()}")
            checked += 1
        job_nodes = {item[1] for item in job["items"]}
        extra = [node for node in got_rows if node in job_nodes and node not in rows]
        assert not extra, f"rows written for nodes {extra} of a failed or aborted job"
    dut._log.info("%d rows checked over %d jobs", checked, len(jobs))
    return checked


def degrees(rng, count, high):
    return [rng.randrange(1, high + 1) for _ in range(count)]


@cocotb.test()
async def sum_long_rows(dut):
    stimulus = Stimulus(101)
    rng = stimulus.rng
    jobs = [stimulus.job(0, model.OP_SUM, 64, degrees(rng, 12, 20), zero_runs={3: 2}),
            stimulus.job(1, model.OP_SUM, 100, degrees(rng, 10, 12)),
            stimulus.job(2, model.OP_SUM, 300, degrees(rng, 6, 9)),
            stimulus.job(3, model.OP_SUM, 520, degrees(rng, 4, 4) + [1, 1, 1])]
    await run_jobs(dut, jobs, seed=102)


@cocotb.test()
async def sum_short_rows(dut):
    stimulus = Stimulus(111)
    rng = stimulus.rng
    jobs = [stimulus.job(0, model.OP_SUM, 5, degrees(rng, 20, 70), zero_runs={0: 1, 7: 3}),
            stimulus.job(1, model.OP_SUM, 12, degrees(rng, 20, 40)),
            stimulus.job(2, model.OP_SUM, 32, degrees(rng, 20, 20)),
            stimulus.job(3, model.OP_SUM, 8, [1] * 16 + [2, 3, 9, 64, 65])]
    await run_jobs(dut, jobs, seed=112)


@cocotb.test()
async def max_min_signed_zero_nan(dut):
    stimulus = Stimulus(121)
    rng = stimulus.rng
    jobs = [stimulus.job(0, model.OP_MAX, 70, degrees(rng, 10, 10), special_rate=0.3),
            stimulus.job(1, model.OP_MIN, 70, degrees(rng, 10, 10), special_rate=0.3),
            stimulus.job(2, model.OP_MAX, 16, degrees(rng, 12, 20), special_rate=0.3),
            stimulus.job(3, model.OP_MIN, 3, degrees(rng, 12, 20), special_rate=0.3)]
    await run_jobs(dut, jobs, seed=122)


@cocotb.test()
async def weighted_sum(dut):
    stimulus = Stimulus(131)
    rng = stimulus.rng
    jobs = [stimulus.job(0, model.OP_WSUM, 130, degrees(rng, 8, 10)),
            stimulus.job(1, model.OP_WSUM, 20, degrees(rng, 12, 20)),
            stimulus.job(2, model.OP_SUM, 20, degrees(rng, 6, 20)),
            stimulus.job(3, model.OP_WSUM, 7, degrees(rng, 12, 30))]
    await run_jobs(dut, jobs, seed=132)


@cocotb.test()
async def bf16_output_and_relu(dut):
    stimulus = Stimulus(141)
    rng = stimulus.rng
    jobs = [stimulus.job(0, model.OP_SUM, 96, degrees(rng, 8, 8), out_fmt=model.OUT_BF16, relu=1,
                         zero_runs={2: 2}),
            stimulus.job(1, model.OP_MAX, 10, degrees(rng, 10, 12), out_fmt=model.OUT_BF16, special_rate=0.2),
            stimulus.job(2, model.OP_SUM, 33, degrees(rng, 6, 6), relu=1, special_rate=0.1),
            stimulus.job(3, model.OP_SUM, 1024, [2, 1])]
    await run_jobs(dut, jobs, seed=142)


@cocotb.test()
async def int32_lanes(dut):
    stimulus = Stimulus(151)
    rng = stimulus.rng
    jobs = [stimulus.job(0, model.OP_SUM, 80, degrees(rng, 8, 12), in_fmt=model.IN_INT8, out_fmt=model.OUT_INT32),
            stimulus.job(1, model.OP_MAX, 16, degrees(rng, 10, 20), in_fmt=model.IN_INT8, out_fmt=model.OUT_INT32),
            stimulus.job(2, model.OP_MIN, 64, degrees(rng, 8, 9), in_fmt=model.IN_INT8, out_fmt=model.OUT_INT32,
                         relu=1),
            stimulus.job(3, model.OP_SUM, 4, degrees(rng, 10, 40), in_fmt=model.IN_INT8, out_fmt=model.OUT_INT32)]
    await run_jobs(dut, jobs, seed=152)


@cocotb.test()
async def failed_node_and_abort(dut):
    stimulus = Stimulus(161)
    rng = stimulus.rng
    jobs = [stimulus.job(0, model.OP_SUM, 70, degrees(rng, 8, 6), error_node=4),
            stimulus.job(1, model.OP_SUM, 12, degrees(rng, 8, 20), error_node=0),
            stimulus.job(2, model.OP_SUM, 100, degrees(rng, 5, 5), zero_runs={1: 2}),
            stimulus.job(3, model.OP_MAX, 40, degrees(rng, 6, 6))]
    await run_jobs(dut, jobs, seed=162, aborted_tags=(2,))


@cocotb.test()
async def mean_by_degree_reciprocal(dut):
    stimulus = Stimulus(171)
    rng = stimulus.rng
    jobs = [stimulus.job(0, model.OP_MEAN, 100, degrees(rng, 8, 13) + [1, 3, 7]),
            stimulus.job(1, model.OP_MEAN, 9, degrees(rng, 14, 40), out_fmt=model.OUT_BF16, zero_runs={2: 1}),
            stimulus.job(2, model.OP_MEAN, 64, [1] * 6 + degrees(rng, 6, 24), relu=1, special_rate=0.1),
            stimulus.job(3, model.OP_MEAN, 600, degrees(rng, 3, 6), out_fmt=model.OUT_BF16)]
    await run_jobs(dut, jobs, seed=172)


@cocotb.test()
async def one_group_per_cycle(dut):
    """With no bubbles and no output stalls the tree takes a lane group nearly every cycle."""
    stimulus = Stimulus(181)
    jobs = [stimulus.job(0, model.OP_SUM, 64, [16] * 12),
            stimulus.job(1, model.OP_SUM, 16, [16] * 24)]
    taken = []

    async def count():
        cycle = 0
        while True:
            await FallingEdge(dut.clk_i)
            await ReadOnly()
            cycle += 1
            if int(dut.rst_ni.value) and int(dut.grp_valid_i.value) and int(dut.grp_ready_o.value):
                taken.append(cycle)

    counter = cocotb.start_soon(count())
    await run_jobs(dut, jobs, seed=182, bubble_rate=0.0, stall_rate=0.0)
    counter.cancel()
    span = taken[-1] - taken[0] + 1
    dut._log.info("%d groups taken over %d cycles", len(taken), span)
    assert len(taken) >= 0.9 * span, f"{len(taken)} groups in {span} cycles"


@cocotb.test()
async def int8_weighted_sum(dut):
    """Fixed-point weights with ties, saturation and NaN, exact INT32 sums, then INT32 or scaled output."""
    stimulus = Stimulus(191)
    rng = stimulus.rng
    int8 = model.IN_INT8
    jobs = [stimulus.job(0, model.OP_WSUM, 80, degrees(rng, 8, 12), in_fmt=int8, out_fmt=model.OUT_INT32,
                         wfrac=7, zero_runs={2: 1}),
            stimulus.job(1, model.OP_WSUM, 12, degrees(rng, 12, 30), in_fmt=int8, out_fmt=model.OUT_FP32,
                         wfrac=12, int8_scale=0xBB800000),
            stimulus.job(2, model.OP_WSUM, 3, degrees(rng, 16, 40), in_fmt=int8, out_fmt=model.OUT_BF16,
                         wfrac=0, int8_scale=0x3C23D70A, relu=1),
            stimulus.job(3, model.OP_WSUM, 130, degrees(rng, 5, 6), in_fmt=int8, out_fmt=model.OUT_INT32,
                         wfrac=15, relu=1)]
    await run_jobs(dut, jobs, seed=192)


@cocotb.test()
async def int8_weighted_sum_wide(dut):
    stimulus = Stimulus(193)
    rng = stimulus.rng
    int8 = model.IN_INT8
    jobs = [stimulus.job(0, model.OP_WSUM, 64, degrees(rng, 10, 20), in_fmt=int8, out_fmt=model.OUT_FP32,
                         wfrac=3, int8_scale=0x3A83126F, relu=1),
            stimulus.job(1, model.OP_WSUM, 32, degrees(rng, 10, 20), in_fmt=int8, out_fmt=model.OUT_INT32,
                         wfrac=9),
            stimulus.job(2, model.OP_WSUM, 8, [1] * 6 + degrees(rng, 10, 70), in_fmt=int8,
                         out_fmt=model.OUT_BF16, wfrac=14, int8_scale=0xC1200000),
            stimulus.job(3, model.OP_WSUM, 200, degrees(rng, 3, 3), in_fmt=int8, out_fmt=model.OUT_FP32,
                         wfrac=1, int8_scale=0x3F800000)]
    await run_jobs(dut, jobs, seed=194)


@cocotb.test()
async def int8_scaled_output(dut):
    """acc * int8_scale rounded once to FP32 or BF16, ReLU on the sign of the product."""
    stimulus = Stimulus(201)
    rng = stimulus.rng
    int8 = model.IN_INT8
    jobs = [stimulus.job(0, model.OP_SUM, 70, degrees(rng, 8, 12), in_fmt=int8, out_fmt=model.OUT_FP32,
                         int8_scale=0x3C4CCCCD, zero_runs={1: 2}),
            stimulus.job(1, model.OP_MAX, 16, degrees(rng, 10, 20), in_fmt=int8, out_fmt=model.OUT_BF16,
                         int8_scale=0xBD23D70A),
            stimulus.job(2, model.OP_MIN, 40, degrees(rng, 8, 9), in_fmt=int8, out_fmt=model.OUT_FP32,
                         int8_scale=0xBF9D70A4, relu=1),
            stimulus.job(3, model.OP_SUM, 5, degrees(rng, 10, 40), in_fmt=int8, out_fmt=model.OUT_BF16,
                         int8_scale=0x00012345, relu=1)]
    await run_jobs(dut, jobs, seed=202)


@cocotb.test()
async def int8_mean(dut):
    """acc * int8_scale * M * 2^-(31+L), the scale folded into the degree factor once per node."""
    stimulus = Stimulus(211)
    rng = stimulus.rng
    int8 = model.IN_INT8
    jobs = [stimulus.job(0, model.OP_MEAN, 64, [1] * 6 + degrees(rng, 8, 13), in_fmt=int8,
                         out_fmt=model.OUT_FP32, int8_scale=0x3DCCCCCD),
            stimulus.job(1, model.OP_MEAN, 9, degrees(rng, 14, 40), in_fmt=int8, out_fmt=model.OUT_BF16,
                         int8_scale=0xC2F70000, relu=1, zero_runs={3: 1}),
            stimulus.job(2, model.OP_MEAN, 150, degrees(rng, 5, 7) + [1, 2, 4], in_fmt=int8,
                         out_fmt=model.OUT_FP32, int8_scale=0x0000_0007),
            stimulus.job(3, model.OP_MEAN, 20, [1, 3, 5, 7, 9, 11, 33, 100] + degrees(rng, 6, 70), in_fmt=int8,
                         out_fmt=model.OUT_FP32, int8_scale=0x7F7FFFFF, relu=1)]
    await run_jobs(dut, jobs, seed=212)


@cocotb.test()
async def int8_special_scales(dut):
    """NaN, infinite and zero scales, and products that overflow to infinity."""
    stimulus = Stimulus(221)
    rng = stimulus.rng
    int8 = model.IN_INT8
    jobs = [stimulus.job(0, model.OP_SUM, 24, degrees(rng, 6, 12), in_fmt=int8, out_fmt=model.OUT_FP32,
                         int8_scale=0xFFC12345),
            stimulus.job(1, model.OP_MAX, 70, degrees(rng, 6, 8), in_fmt=int8, out_fmt=model.OUT_BF16,
                         int8_scale=0xFF800000),
            stimulus.job(2, model.OP_SUM, 10, degrees(rng, 8, 20), in_fmt=int8, out_fmt=model.OUT_FP32,
                         int8_scale=0x80000000),
            stimulus.job(3, model.OP_MEAN, 33, degrees(rng, 6, 9), in_fmt=int8, out_fmt=model.OUT_FP32,
                         int8_scale=0x7F000000, relu=1)]
    await run_jobs(dut, jobs, seed=222)


@cocotb.test()
async def max_min_filled_groups(dut):
    """Groups holding rows of up to eight nodes, nodes crossing groups, markers between them."""
    stimulus = Stimulus(231)
    rng = stimulus.rng
    jobs = [stimulus.job(0, model.OP_MAX, 8, [1] * 20 + degrees(rng, 30, 5) + [17, 1, 9],
                         special_rate=0.3, zero_runs={3: 1, 20: 2, 21: 1}),
            stimulus.job(1, model.OP_MIN, 16, degrees(rng, 30, 7) + [40, 2], special_rate=0.3,
                         zero_runs={0: 1, 9: 3}),
            stimulus.job(2, model.OP_MAX, 24, degrees(rng, 20, 4), in_fmt=model.IN_INT8,
                         out_fmt=model.OUT_INT32, zero_runs={5: 1}),
            stimulus.job(3, model.OP_MIN, 6, [1, 2, 3] + degrees(rng, 30, 12), in_fmt=model.IN_BF16,
                         out_fmt=model.OUT_BF16, special_rate=0.3, error_node=25)]
    await run_jobs(dut, jobs, seed=232)


@cocotb.test()
async def max_filled_groups_at_full_rate(dut):
    """Filled groups back to back with no output stalls, the node queue taking bursts."""
    stimulus = Stimulus(241)
    rng = stimulus.rng
    jobs = [stimulus.job(0, model.OP_MAX, 8, [1] * 60, special_rate=0.1),
            stimulus.job(1, model.OP_MAX, 16, degrees(rng, 60, 6), special_rate=0.1),
            stimulus.job(2, model.OP_MIN, 32, degrees(rng, 40, 3), special_rate=0.1)]
    await run_jobs(dut, jobs, seed=242, bubble_rate=0.0, stall_rate=0.0)


@cocotb.test()
async def packed_sums_low_degrees(dut):
    """Sums, means and weighted sums whose small nodes share groups in aligned blocks, with
    tails of longer nodes leading a group, nodes of more than eight groups, zero runs that
    flush a shared group and a failing node among the followers."""
    stimulus = Stimulus(251)
    rng = stimulus.rng
    jobs = [stimulus.job(0, model.OP_SUM, 8, [1, 2, 3, 1, 1, 4, 2, 9, 1, 13, 3, 2, 70, 1, 2]
                         + degrees(rng, 40, 5), zero_runs={3: 1, 8: 2, 30: 1}),
            stimulus.job(1, model.OP_MEAN, 16, [1, 1, 5, 2, 3, 1, 34, 2, 1] + degrees(rng, 40, 6),
                         in_fmt=model.IN_BF16, out_fmt=model.OUT_BF16, zero_runs={0: 1, 4: 2}),
            stimulus.job(2, model.OP_WSUM, 6, degrees(rng, 40, 6), in_fmt=model.IN_INT8,
                         out_fmt=model.OUT_FP32, wfrac=6, zero_runs={7: 1}),
            stimulus.job(3, model.OP_SUM, 12, degrees(rng, 40, 4), in_fmt=model.IN_INT8,
                         out_fmt=model.OUT_INT32, error_node=23)]
    await run_jobs(dut, jobs, seed=252)


@cocotb.test()
async def packed_sums_at_full_rate(dut):
    """Shared groups back to back with no output stalls, up to four results per group."""
    stimulus = Stimulus(261)
    rng = stimulus.rng
    jobs = [stimulus.job(0, model.OP_SUM, 8, [1] * 40 + [2, 1] * 10, special_rate=0.1),
            stimulus.job(1, model.OP_WSUM, 16, degrees(rng, 60, 3), special_rate=0.1),
            stimulus.job(2, model.OP_MEAN, 4, degrees(rng, 60, 6), special_rate=0.1)]
    await run_jobs(dut, jobs, seed=262, bubble_rate=0.0, stall_rate=0.0)


@cocotb.test()
async def node_queue_burst_output_held(dut):
    """Degree-1 max and min nodes on 8 and 16-lane rows, up to eight results a group, sent back
    to back while the output is held. The node-result queue must fill and hold the groups back,
    and every result must arrive once the output is let go."""
    stimulus = Stimulus(271)
    jobs = [stimulus.job(0, model.OP_MAX, 8, [1] * 96, special_rate=0.1, zero_runs={37: 1, 64: 2}),
            stimulus.job(1, model.OP_MIN, 16, [1] * 60, special_rate=0.1, zero_runs={5: 1}),
            stimulus.job(2, model.OP_MIN, 8, [1] * 30 + [2, 1, 3] + [1] * 30, special_rate=0.1,
                         error_node=50),
            stimulus.job(3, model.OP_MAX, 16, [1] * 40, in_fmt=model.IN_BF16, out_fmt=model.OUT_BF16,
                         special_rate=0.1)]
    hold = 600
    seen = {"least_free": 32, "refused": 0}

    async def watch():
        cycle = 0
        while True:
            await FallingEdge(dut.clk_i)
            await ReadOnly()
            if not int(dut.rst_ni.value):
                continue
            cycle += 1
            if cycle < hold:
                seen["least_free"] = min(seen["least_free"], int(dut.node_queue_free.value))
                if int(dut.grp_valid_i.value) and not int(dut.grp_ready_o.value):
                    seen["refused"] += 1

    watcher = cocotb.start_soon(watch())
    await run_jobs(dut, jobs, seed=272, bubble_rate=0.0, stall_rate=0.3, hold_cycles=hold)
    watcher.cancel()
    dut._log.info("least free queue entries %d, groups refused on %d held cycles", seen["least_free"],
                  seen["refused"])
    assert seen["least_free"] < 8, f"the queue kept {seen['least_free']} free entries while held"
    assert seen["refused"] > hold // 2, f"groups refused on only {seen['refused']} of {hold} cycles"
