import random
from collections import deque

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge

from layouts import JOB_CTX
from test_abx_neighbor_reorder import INFO_FIELDS, META_FIELDS, pack, unpack

LANES = 64
LINE = 64
RETIRE_LANES = 8
RETIRE_BYTES = 128
FP32, BF16, INT8 = 0, 1, 2
ELEM = {FP32: 4, BF16: 2, INT8: 1}
ENT_DATA, ENT_MARKER = 0, 1
ITEM_NODE, ITEM_ZERO, ITEM_JOB_END = 0, 1, 2
GRP_LONG, GRP_SHORT, GRP_MARKER = 0, 1, 2
ERR_NONE, ERR_INDEX_RANGE, ERR_FEAT_READ, ERR_ABORT = 0, 7, 8, 10
OP_SUM, OP_WSUM, OP_MEAN, OP_MAX, OP_MIN = range(5)
CANON = 0x7FC00000

# fields that unpack never reads, left at 0 so that the draws of the others stay as they were
UNREAD_FIELDS = {"sampled", "replace", "fanout", "seed"}
CTX_W = sum(w for _, w in JOB_CTX)
META_W = sum(w for _, w in META_FIELDS)
INFO_W = sum(w for _, w in INFO_FIELDS)
RETIRE_W = META_W + INFO_W + 512 + 1
GROUP_FIELDS = [
    ("kind", 2), ("info", INFO_W), ("lanes", 64 * 32), ("lane_valid", 64), ("group", 32),
    ("chunk", 4), ("row_valid", 8), ("weight", 8 * 32), ("node_last", 1), ("err", 8),
    ("err_edge", 32), ("row_end", 8), ("row_info", 8 * INFO_W), ("row_err", 8 * 8),
    ("row_err_edge", 8 * 32), ("marker_tail", 1),
]


def lane_value(fmt, raw):
    """Expected 32-bit lane for one element, NaN made canonical (NumPy decides NaN)."""
    if fmt == FP32:
        return CANON if np.isnan(np.array([raw], dtype=np.uint32).view(np.float32)[0]) else raw
    if fmt == BF16:
        wide = raw << 16
        return CANON if np.isnan(np.array([wide], dtype=np.uint32).view(np.float32)[0]) else wide
    return int(np.array([raw], dtype=np.uint8).view(np.int8)[0]) & 0xFFFFFFFF


def block_of(rows):
    return max(2, 1 << (rows - 1).bit_length())


def random_element(rng, fmt):
    bits = 8 * ELEM[fmt]
    value = rng.getrandbits(bits)
    if fmt != INT8 and rng.random() < 0.1:
        exp_shift = 23 if fmt == FP32 else 7
        value |= 0xFF << exp_shift
    return value


class Model:
    """Turns a list of jobs into retire entries and the lane groups they must produce."""

    def __init__(self, rng, ctx):
        self.rng = rng
        self.ctx = ctx
        self.entries = []
        self.groups = []
        self.slot = 0
        self.node = 0
        self.edge = 0
        self.open = []
        self.free = 0
        self.solo_groups = 0

    def fills(self, tag):
        """Max and min jobs on short rows fill groups across nodes."""
        ctx = self.ctx[tag]
        return ctx["op"] in (OP_MAX, OP_MIN) and ctx["row_len"] <= 32

    def packs(self, tag):
        """Sums of 8 and 16-lane rows share groups in aligned blocks."""
        ctx = self.ctx[tag]
        return ctx["op"] in (OP_SUM, OP_WSUM, OP_MEAN) and ctx["row_len"] <= 16

    def close_pack(self, marker=None):
        """The open packed group: rows at their block positions, row 0 naming the group."""
        rows, self.open = self.open, []
        self.free = 0
        lead = rows[0]
        group = {"kind": GRP_SHORT, "fill": True, "packed": True, "group": lead["group"],
                 "slot": lead["slot"],
                 "length": lead["length"], "rows": {row["at"]: row["lanes"] for row in rows},
                 "weights": {row["at"]: row["weight"] for row in rows},
                 "ends": {row["at"]: row["end"] for row in rows},
                 "infos": {row["at"]: row["info"] for row in rows},
                 "row_errs": {row["at"]: row["err"] for row in rows},
                 "marker_tail": 0, "info": lead["info"],
                 "node_last": int(any(row["end"] for row in rows)), "err": (ERR_NONE, 0)}
        if marker is not None:
            group.update(marker_tail=1, info=marker["info"], node_last=1, err=marker["err"])
        self.groups.append(group)

    def close_fill(self, marker=None):
        """The open filled group, closed by its last row or flushed ahead of a marker."""
        rows, self.open = self.open, []
        last = rows[-1]
        group = {"kind": GRP_SHORT, "fill": True, "group": 0, "slot": last["slot"],
                 "length": last["length"], "rows": {r: row["lanes"] for r, row in enumerate(rows)},
                 "weights": {r: row["weight"] for r, row in enumerate(rows)},
                 "ends": {r: row["end"] for r, row in enumerate(rows)},
                 "infos": {r: row["info"] for r, row in enumerate(rows)},
                 "row_errs": {r: row["err"] for r, row in enumerate(rows)},
                 "marker_tail": 0, "info": last["info"], "node_last": last["end"],
                 "err": (ERR_NONE, 0)}
        if marker is not None:
            group.update(marker_tail=1, info=marker["info"], node_last=1, err=marker["err"])
        self.groups.append(group)

    def info(self, kind, tag, degree, seg_first=1, seg_last=1, err=0):
        return {"kind": kind, "tag": tag, "node": self.node, "degree": degree,
                "zero_run": self.rng.randrange(1, 5), "seg_first": seg_first,
                "seg_last": seg_last, "err": err}

    def marker(self, tag, info, err, first_err=None):
        meta = self.meta(ENT_MARKER, 0, 0, 0, 0, 0, 0, 1, err)
        self.entries.append((meta, info, self.rng.getrandbits(512), 0))
        use = first_err if first_err and first_err[0] != ERR_NONE else (err, meta["edge_num"])
        if self.fills(tag):
            # a filled group carries errors per row, so a marker carries only its own
            use = (err, meta["edge_num"])
            if self.open:
                self.close_fill({"info": info, "err": (err, meta["edge_num"] if err else 0)})
                self.slot = (self.slot + 1) % 64
                return
        if self.packs(tag):
            # ended nodes leave with the marker, the rows of a failed node alone are dropped
            if any(row["end"] for row in self.open):
                self.close_pack({"info": info, "err": (err, meta["edge_num"] if err else 0)})
                self.slot = (self.slot + 1) % 64
                return
            ordered = sorted(self.open, key=lambda row: row["at"])
            use = next((row["err"] for row in ordered if row["err"][0]), (err, meta["edge_num"]))
            self.open = []
            self.free = 0
        self.groups.append({"kind": GRP_MARKER, "info": info, "node_last": 1,
                            "err": use[0], "err_edge": use[1] if use[0] else 0})
        self.slot = (self.slot + 1) % 64

    def meta(self, kind, pos, low, length, row_off, first, last, slot_last, err, weight=0,
             edge=None):
        return {"kind": kind, "slot": self.slot, "pos": pos, "byte_lo": low,
                "byte_len": length, "row_off": row_off, "weight": weight,
                "edge_first": first, "edge_last": last, "slot_last": slot_last,
                "edge_num": self.rng.randrange(1 << 32) if edge is None else edge,
                "err": err}

    def node_items(self, tag, degree, drop_after=None):
        """Data entries of one node, split into 64-edge segments, and its groups."""
        ctx = self.ctx[tag]
        fmt, length = ctx["in_fmt"], ctx["row_len"]
        elem = ELEM[fmt]
        row_bytes = length * elem
        edges = degree if drop_after is None else drop_after
        infos = []
        for seg in range((degree + 63) // 64):
            infos.append(self.info(ITEM_NODE, tag, degree, int(seg == 0),
                                   int(seg == (degree - 1) // 64)))
        rows = []
        weights = []
        errors = []
        first_err = (ERR_NONE, 0)
        if self.packs(tag):
            per_group = 64 // (8 if length <= 8 else 16)
            start_block = per_group if degree > per_group // 2 else block_of(degree)
            end_block = per_group if degree > 8 * per_group else block_of((degree - 1) % per_group + 1)
            self.solo_groups += -(-edges // per_group)
            at = -(-self.free // start_block) * start_block
            # only a piece closes the group, so a node that fails before its first edge
            # leaves the open rows to its marker
            if at >= per_group and edges:
                self.close_pack()
                at = 0
        for j in range(edges):
            elements = [random_element(self.rng, fmt) for _ in range(length)]
            raw = b"".join(v.to_bytes(elem, "little") for v in elements)
            rows.append(elements)
            weight = self.rng.getrandbits(32)
            weights.append(weight)
            edge = self.edge
            self.edge += 1
            offset = self.rng.randrange(0, LINE, elem)
            done = 0
            pieces = []
            while done < row_bytes:
                low = offset if done == 0 else 0
                size = min(LINE - low, row_bytes - done)
                line = bytearray(self.rng.randbytes(LINE))
                line[low:low + size] = raw[done:done + size]
                pieces.append([low, size, done, int.from_bytes(line, "little")])
                done += size
            edge_errs = []
            for k, (low, size, row_off, line) in enumerate(pieces):
                bad = int(self.rng.random() < 0.01)
                last_piece = k == len(pieces) - 1
                slot_last = int(last_piece and drop_after is None
                                and (j == degree - 1 or j % 64 == 63))
                meta = self.meta(ENT_DATA, j, low, size, row_off, int(k == 0), int(last_piece),
                                 slot_last, ERR_NONE, weight, edge)
                self.entries.append((meta, infos[j // 64], line, bad))
                edge_errs.append((row_off, (ERR_FEAT_READ, edge) if bad else (ERR_NONE, 0)))
            errors.append(edge_errs)
            if slot_last:
                self.slot = (self.slot + 1) % 64
            if self.fills(tag):
                slot = 8 if length <= 8 else 16 if length <= 16 else 32
                first = next((e for _, e in edge_errs if e[0]), (ERR_NONE, 0))
                self.open.append({"lanes": [lane_value(fmt, v) for v in elements], "weight": weight,
                                  "end": int(drop_after is None and j == degree - 1),
                                  "info": infos[j // 64], "err": first, "slot": slot,
                                  "length": length})
                if len(self.open) == 64 // slot:
                    self.close_fill()
            if self.packs(tag):
                first = next((e for _, e in edge_errs if e[0]), (ERR_NONE, 0))
                end = int(drop_after is None and j == degree - 1)
                self.open.append({"lanes": [lane_value(fmt, v) for v in elements], "weight": weight,
                                  "end": end, "info": infos[j // 64], "err": first, "at": at,
                                  "group": j // per_group, "slot": 64 // per_group, "length": length})
                at = -(-(at + 1) // end_block) * end_block if end else at + 1
                self.free = at
                if at >= per_group:
                    self.close_pack()
                    at = 0
        if not self.fills(tag) and not self.packs(tag):
            self.expect_node(tag, degree, rows, weights, errors, infos, drop_after)
        if drop_after is not None:
            first = next((e for row in errors for _, e in row if e[0]), (ERR_NONE, 0))
            self.marker(tag, infos[edges // 64] if edges < degree else infos[-1],
                        ERR_INDEX_RANGE, first)
        self.node += 1

    def expect_node(self, tag, degree, rows, weights, errors, infos, drop_after):
        ctx = self.ctx[tag]
        fmt, length = ctx["in_fmt"], ctx["row_len"]
        edges = len(rows)
        seen = []

        def err_upto(flat_errors):
            return next((e for e in flat_errors if e[0]), (ERR_NONE, 0))

        if length > 32:
            chunks = (length + 63) // 64
            per_chunk = 64 * ELEM[fmt]
            row_bytes = length * ELEM[fmt]
            for j in range(edges):
                for c in range(chunks):
                    chunk_end = min((c + 1) * per_chunk, row_bytes)
                    half_end = min(c * per_chunk + per_chunk // 2, chunk_end)
                    # a half chunk may also carry errors of later pieces of its chunk
                    half_errs = {err_upto(seen + [e for off, e in errors[j] if off < upto])
                                 for upto in [half_end] + [off + 1 for off, _ in errors[j]
                                                           if half_end <= off < chunk_end]}
                    self.groups.append({
                        "kind": GRP_LONG, "info": infos[j // 64], "group": j, "chunk": c,
                        "lanes": [lane_value(fmt, v) for v in rows[j][64 * c:64 * c + 64]],
                        "weight0": weights[j],
                        "node_last": int(drop_after is None and j == degree - 1
                                         and c == chunks - 1),
                        "err": err_upto(seen + [e for off, e in errors[j] if off < chunk_end]),
                        "err_half": half_errs,
                    })
                seen += [e for _, e in errors[j]]
        else:
            slot = 8 if length <= 8 else 16 if length <= 16 else 32
            k = 64 // slot
            groups = (edges + k - 1) // k
            for g in range(groups):
                members = list(range(g * k, min(g * k + k, edges)))
                complete = len(members) == k or (drop_after is None and members[-1] == degree - 1)
                if not complete:
                    break
                for j in members:
                    seen += [e for _, e in errors[j]]
                self.groups.append({
                    "kind": GRP_SHORT, "info": infos[(g * k) // 64], "group": g,
                    "rows": {j - g * k: [lane_value(fmt, v) for v in rows[j]] for j in members},
                    "weights": {j - g * k: weights[j] for j in members},
                    "slot": slot, "length": length,
                    "node_last": int(drop_after is None and members[-1] == degree - 1),
                    "err": err_upto(seen),
                })

    def job(self, tag, nodes):
        for _ in range(nodes):
            roll = self.rng.random()
            if roll < 0.08:
                info = self.info(ITEM_ZERO, tag, 0)
                self.marker(tag, info, ERR_NONE)
                self.node += info["zero_run"]
                continue
            if roll < 0.12:
                degree = self.rng.randint(65, 140)
            else:
                degree = self.rng.randint(1, 12)
            drop = self.rng.randrange(degree) if self.rng.random() < 0.06 else None
            self.node_items(tag, degree, drop)
        err = ERR_ABORT if self.rng.random() < 0.2 else ERR_NONE
        self.marker(tag, self.info(ITEM_JOB_END, tag, 0, err=err), err)


def beats_from(rng, entries, max_lanes, greedy):
    """Retire beats as the reorder buffer may form them: lanes, then the byte budget."""
    beats = []
    index = 0
    while index < len(entries):
        lanes = []
        useful = 0
        want = max_lanes if greedy else rng.randint(1, max_lanes)
        while index < len(entries) and len(lanes) < want:
            meta = entries[index][0]
            size = meta["byte_len"] if meta["kind"] == ENT_DATA else 0
            if useful + size > RETIRE_BYTES:
                break
            useful += size
            lanes.append(entries[index])
            index += 1
        beats.append(lanes)
    return beats


def pack_beat(lanes):
    word = 0
    for slot, (meta, info, data, err) in enumerate(lanes):
        lane = (((pack(META_FIELDS, meta) << INFO_W) | pack(INFO_FIELDS, info)) << 513) \
            | (data << 1) | err
        word |= lane << (slot * RETIRE_W)
    return word


class Checker:
    def __init__(self, dut, expected):
        self.dut = dut
        self.expected = deque(expected)
        self.half = None
        self.groups = 0
        self.tails = 0

    def take(self, word):
        got = unpack(GROUP_FIELDS, word)
        assert self.expected, f"unexpected group {got['kind']}"
        want = self.expected[0]
        tag = f"group {self.groups} ({want['kind']}, info node {want['info']['node']})"
        self.groups += 1
        assert got["kind"] == want["kind"], f"{tag}: kind {got['kind']}"
        assert unpack(INFO_FIELDS, got["info"]) == want["info"], f"{tag}: info"
        lanes = [(got["lanes"] >> (32 * l)) & 0xFFFFFFFF for l in range(64)]
        valid = got["lane_valid"]
        weights = [(got["weight"] >> (32 * r)) & 0xFFFFFFFF for r in range(8)]
        if want["kind"] == GRP_MARKER:
            assert got["node_last"] == 1, f"{tag}: marker without node_last"
            assert (got["err"], got["err_edge"]) == (want["err"], want["err_edge"]), (
                f"{tag}: marker err {got['err']}/{got['err_edge']} expected "
                f"{want['err']}/{want['err_edge']}")
            self.expected.popleft()
            return
        assert got["group"] == want["group"], f"{tag}: group {got['group']}"
        if want["kind"] == GRP_LONG:
            count = len(want["lanes"])
            full = (1 << count) - 1
            assert got["chunk"] == want["chunk"], f"{tag}: chunk {got['chunk']}"
            assert weights[0] == want["weight0"], f"{tag}: weight"
            assert got["row_valid"] == 1, f"{tag}: row_valid"
            if self.half is None and valid == 0xFFFFFFFF and count > 32:
                assert got["node_last"] == 0, f"{tag}: first half marked node_last"
                assert (got["err"], got["err_edge"]) in want["err_half"], (
                    f"{tag}: half err {got['err']}")
                self.half = True
                lo = 0
            elif self.half:
                assert valid == full & ~0xFFFFFFFF, f"{tag}: second half lanes {valid:#x}"
                self.half = None
                lo = 32
            else:
                assert valid == full, f"{tag}: lane_valid {valid:#x} expected {full:#x}"
                lo = 0
            hi = 32 if self.half else count
            for l in range(lo, hi):
                assert lanes[l] == want["lanes"][l], (
                    f"{tag} chunk {want['chunk']}: lane {l} {lanes[l]:#x} "
                    f"expected {want['lanes'][l]:#x}")
            for l in range(64):
                if not valid >> l & 1:
                    assert lanes[l] == 0, f"{tag}: invalid lane {l} not zero"
            if self.half:
                return
        else:
            slot, length = want["slot"], want["length"]
            rows = 0
            mask = 0
            for r, row in want["rows"].items():
                rows |= 1 << r
                mask |= ((1 << length) - 1) << (r * slot)
                assert weights[r] == want["weights"][r], f"{tag}: weight {r}"
                for e in range(length):
                    got_lane = lanes[r * slot + e]
                    assert got_lane == row[e], (
                        f"{tag}: row {r} element {e} {got_lane:#x} expected {row[e]:#x}")
            assert got["row_valid"] == rows, f"{tag}: row_valid {got['row_valid']:#x}"
            assert valid == mask, f"{tag}: lane_valid {valid:#x} expected {mask:#x}"
            if want.get("fill"):
                infos = [(got["row_info"] >> (INFO_W * r)) & ((1 << INFO_W) - 1) for r in range(8)]
                errs = [(got["row_err"] >> (8 * r)) & 0xFF for r in range(8)]
                edges = [(got["row_err_edge"] >> (32 * r)) & 0xFFFFFFFF for r in range(8)]
                ends = sum(end << r for r, end in want["ends"].items())
                assert got["row_end"] == ends, f"{tag}: row_end {got['row_end']:#x} expected {ends:#x}"
                assert got["marker_tail"] == want["marker_tail"], f"{tag}: marker_tail"
                self.tails += got["marker_tail"]
                for r in want["rows"]:
                    assert unpack(INFO_FIELDS, infos[r]) == want["infos"][r], f"{tag}: row {r} info"
                    assert (errs[r], edges[r]) == want["row_errs"][r], (
                        f"{tag}: row {r} err {errs[r]}/{edges[r]} expected {want['row_errs'][r]}")
            else:
                assert got["row_end"] == 0 and got["marker_tail"] == 0, f"{tag}: fill fields set"
        assert got["node_last"] == want["node_last"], f"{tag}: node_last {got['node_last']}"
        assert (got["err"], got["err_edge"]) == want["err"], (
            f"{tag}: err {got['err']}/{got['err_edge']} expected {want['err']}")
        self.expected.popleft()


def make_ctx(rng, fmt, length, op=OP_SUM):
    ctx = {name: 0 if name in UNREAD_FIELDS else rng.getrandbits(width if name != "bad" else 12)
           for name, width in JOB_CTX}
    ctx["in_fmt"] = fmt
    ctx["row_len"] = length
    ctx["op"] = op
    return ctx


async def reset(dut):
    dut.retire_valid_i.value = 0
    dut.retire_i.value = 0
    dut.grp_ready_i.value = 0
    dut.job_ctx_i.value = 0
    dut.rst_ni.value = 0
    cocotb.start_soon(Clock(dut.clk_i, 2, unit="ns").start())
    await ClockCycles(dut.clk_i, 3)
    dut.rst_ni.value = 1
    await RisingEdge(dut.clk_i)


async def run(dut, rng, setups, jobs, valid_rate, ready_rate, greedy=False, nodes=None):
    ctx = [make_ctx(rng, *setup) for setup in setups]
    word = 0
    for tag in range(4):
        word |= pack(JOB_CTX, ctx[tag]) << (tag * CTX_W)
    dut.job_ctx_i.value = word
    model = Model(rng, ctx)
    for job in range(jobs):
        if nodes is None:
            model.job(job % 4, rng.randint(3, 25))
            continue
        # directed jobs: (degree, edges before the failing edge or None) per node
        for degree, drop in nodes[job]:
            model.node_items(job % 4, degree, drop)
        model.marker(job % 4, model.info(ITEM_JOB_END, job % 4, 0), ERR_NONE)
    beats = deque(beats_from(rng, model.entries, RETIRE_LANES, greedy))
    checker = Checker(dut, model.groups)
    current = None
    cycles = 0
    refused = 0
    while checker.expected:
        if current is None and beats and rng.random() < valid_rate:
            current = beats.popleft()
        dut.retire_valid_i.value = 0 if current is None else (1 << len(current)) - 1
        dut.retire_i.value = 0 if current is None else pack_beat(current)
        ready = int(rng.random() < ready_rate)
        dut.grp_ready_i.value = ready
        await ReadOnly()
        if current is not None:
            if int(dut.retire_ready_o.value):
                current = None
            else:
                refused += 1
        if ready and int(dut.grp_valid_o.value):
            checker.take(int(dut.grp_o.value))
        await RisingEdge(dut.clk_i)
        cycles += 1
        assert cycles < 40 * (len(model.entries) + 100), "unpack stopped making progress"
    dut.retire_valid_i.value = 0
    dut.grp_ready_i.value = 1
    for _ in range(10):
        await ReadOnly()
        assert not int(dut.grp_valid_o.value), "group beyond the expected stream"
        await RisingEdge(dut.clk_i)
    rows = sum(1 for meta, *_ in model.entries if meta["kind"] == ENT_DATA and meta["edge_last"])
    if model.solo_groups:
        packed = sum(1 for group in model.groups if group.get("packed"))
        dut._log.info(f"packed sums took {packed} groups, one node per group would take "
                      f"{model.solo_groups}")
    return len(model.entries), checker.groups, cycles, rows, refused, checker.tails


@cocotb.test()
async def fp32_rows(dut):
    """FP32 rows of every class, random alignment, markers, drops and read errors."""
    await reset(dut)
    rng = random.Random(5)
    for setups in [[(FP32, 300), (FP32, 8), (FP32, 33), (FP32, 1024)],
                   [(FP32, 1), (FP32, 16), (FP32, 32), (FP32, 64)],
                   [(FP32, 65), (FP32, 5), (FP32, 129), (FP32, 17)]]:
        entries, groups, cycles, *_ = await run(dut, rng, setups, 8, 0.8, 0.8)
        dut._log.info(f"{setups}: {entries} entries, {groups} groups, {cycles} cycles")


@cocotb.test()
async def bf16_int8_rows(dut):
    """BF16 and INT8 rows next to FP32 jobs."""
    await reset(dut)
    rng = random.Random(7)
    for setups in [[(BF16, 128), (INT8, 100), (BF16, 16), (INT8, 8)],
                   [(BF16, 33), (INT8, 1024), (BF16, 1024), (INT8, 32)],
                   [(INT8, 33), (BF16, 7), (FP32, 40), (INT8, 64)]]:
        entries, groups, cycles, *_ = await run(dut, rng, setups, 8, 0.9, 0.7)
        dut._log.info(f"{setups}: {entries} entries, {groups} groups, {cycles} cycles")


@cocotb.test()
async def full_rate(dut):
    """Full beats back to back: long rows must leave one group per cycle."""
    await reset(dut)
    rng = random.Random(9)
    for setups, floor in [([(FP32, 1024)] * 4, 0.9), ([(BF16, 128)] * 4, 0.9),
                          ([(INT8, 256)] * 4, 0.9), ([(BF16, 16)] * 4, 0.0)]:
        entries, groups, cycles, _, refused, _ = await run(dut, rng, setups, 4, 1.0, 1.0,
                                                           greedy=True)
        rate = groups / cycles
        dut._log.info(f"{setups[0]}: {entries} entries, {groups} groups in {cycles} cycles, "
                      f"retire ready low on {refused} cycles with a beat waiting")
        assert rate >= floor, f"{setups[0]}: {rate:.2f} groups per cycle"
        # FP32 and BF16 beats of two lines make about one group, so a beat waits only
        # behind one that closes two chunks, well under 2% of the cycles
        if setups[0][0] != INT8 and setups[0][1] > 16:
            assert refused * 50 <= cycles, f"{setups[0]}: retire ready low on {refused} cycles"


@cocotb.test()
async def max_min_fill_groups(dut):
    """Max and min rows fill groups across nodes; markers flush the open group first."""
    await reset(dut)
    rng = random.Random(11)
    for setups in [[(BF16, 16, OP_MAX), (FP32, 8, OP_MIN), (INT8, 32, OP_MAX), (FP32, 5, OP_MAX)],
                   [(FP32, 32, OP_MIN), (BF16, 3, OP_MAX), (BF16, 16, OP_SUM), (INT8, 16, OP_MIN)],
                   [(BF16, 16, OP_MAX), (FP32, 100, OP_MAX), (INT8, 8, OP_MAX), (BF16, 30, OP_MIN)]]:
        entries, groups, cycles, *_ = await run(dut, rng, setups, 8, 0.8, 0.8)
        dut._log.info(f"{setups}: {entries} entries, {groups} groups, {cycles} cycles")


@cocotb.test()
async def max_fill_full_rate(dut):
    """Full beats of 16-element BF16 max rows: groups stay full whatever the degrees."""
    await reset(dut)
    rng = random.Random(13)
    entries, groups, cycles, rows, *_ = await run(dut, rng, [(BF16, 16, OP_MAX)] * 4, 4, 1.0,
                                                  1.0, greedy=True)
    rate = rows / cycles
    dut._log.info(f"{entries} entries, {rows} rows, {groups} groups in {cycles} cycles, "
                  f"{rate:.2f} rows per cycle")
    assert rate >= 3.5, f"{rate:.2f} rows per cycle, below the 3.5 edges per cycle of use case 2"


@cocotb.test()
async def packed_sum_groups(dut):
    """Sums, weighted sums and means of 8 and 16-lane rows share groups in aligned blocks;
    markers flush ended nodes and drop a failed node's rows."""
    await reset(dut)
    rng = random.Random(15)
    for setups in [[(FP32, 8, OP_SUM), (BF16, 16, OP_WSUM), (INT8, 3, OP_MEAN), (FP32, 12, OP_SUM)],
                   [(INT8, 16, OP_WSUM), (BF16, 8, OP_MEAN), (FP32, 1, OP_SUM), (BF16, 9, OP_MAX)]]:
        entries, groups, cycles, *_ = await run(dut, rng, setups, 8, 0.8, 0.8)
        dut._log.info(f"{setups}: {entries} entries, {groups} groups, {cycles} cycles")


@cocotb.test()
async def packed_node_failing_at_first_edge(dut):
    """A packed node that does not fit the open group but fails at its first edge sends no
    piece, so its marker closes the rows of the ended nodes before it."""
    await reset(dut)
    rng = random.Random(19)
    setups = [(FP32, 8, OP_SUM), (BF16, 16, OP_WSUM), (INT8, 3, OP_MEAN), (FP32, 12, OP_SUM)]
    jobs = []
    for length in [8, 16, 3, 12]:
        k = 64 // (8 if length <= 8 else 16)
        jobs.append([
            (k + 2, None), (k // 2 + 1, 0), (1, None), (k, 0), (2, None), (k, None),
            (k + 1, 0), (3, None), (3 * k + 1, None), (9 * k, 0), (2, None), (2, 0),
            (k // 2 + 1, 1), (k, None),
        ])
    entries, groups, cycles, _, _, tails = await run(dut, rng, setups, len(jobs), 0.8, 0.8,
                                                    nodes=jobs)
    dut._log.info(f"{setups}: {entries} entries, {groups} groups, {cycles} cycles, "
                  f"{tails} closed by a marker")
    # per job, the three failing nodes that do not fit and the one that does
    assert tails == 4 * len(jobs), f"{tails} groups closed by a marker"


@cocotb.test()
async def packed_sum_full_rate(dut):
    """Full beats of 16-element BF16 sum rows at degrees 1 to 12."""
    await reset(dut)
    rng = random.Random(17)
    entries, groups, cycles, rows, *_ = await run(dut, rng, [(BF16, 16, OP_SUM)] * 4, 4, 1.0,
                                                  1.0, greedy=True)
    rate = rows / cycles
    dut._log.info(f"{entries} entries, {rows} rows, {groups} groups in {cycles} cycles, "
                  f"{rate:.2f} rows per cycle")
    assert rate >= 3.0, f"{rate:.2f} rows per cycle"
