import os
import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

ITEM_NODE, ITEM_ZERO, ITEM_JOB_END = 0, 1, 2
ENT_DATA, ENT_MARKER = 0, 1
ERR_NONE, ERR_INDEX_READ, ERR_INDEX_RANGE, ERR_ABORT = 0, 5, 7, 10
FIELDS = ["kind", "slot", "pos", "byte_lo", "byte_len", "row_off", "weight", "edge_first",
          "edge_last", "slot_last", "edge_num", "err"]


def marker_beat(kind, slot):
    return dict(kind=kind, slot=slot, pos=0, next_slot=0, next_pos=0, split=0, edge_num=0,
                count=0, index=[0] * 4, weight=[0] * 4, first=1, last=1, err=ERR_NONE)


class Job:
    """Beats of one job; with join set, a beat may carry the end of one node and
    the start of the next."""

    def __init__(self, rng, tag, aborted=False, bad_rate=0.0, err_rate=0.0, join=0.0,
                 max_degree=13):
        self.tag = tag
        self.aborted = aborted
        elem = rng.choice([1, 2, 4])
        length = rng.choice([1, 3, 8, 16, 17, 32, 33, 100, 128, 500, 1024])
        self.row_bytes = elem * length
        self.stride = self.row_bytes + elem * rng.randrange(0, 40)
        self.rows = rng.randrange(1, 5000)
        self.base = 64 * rng.randrange(1 << 20, 1 << 30)
        self.beats = []
        edge = rng.randrange(0, 1 << 20)
        slot = rng.randrange(64)
        # runs of nodes between degree-0 runs, as (slot, degree) lists
        runs = [[]]
        for _ in range(rng.randrange(40, 120)):
            if rng.random() < 0.15:
                runs.append(("zero", slot))
                runs.append([])
            else:
                runs[-1].append((slot, rng.randrange(1, max_degree + 1)))
            slot = (slot + 1) % 128
        for run in runs:
            if run and run[0] == "zero":
                self.beats.append(marker_beat(ITEM_ZERO, run[1]))
                continue
            edges = [(s, p, d) for s, d in run for p in range(d)]
            done = 0
            while done < len(edges):
                want = rng.choice([1, 2, 3, 4, 4, 4])
                lanes = [edges[done]]
                while len(lanes) < want and done + len(lanes) < len(edges):
                    nxt = edges[done + len(lanes)]
                    if nxt[0] != lanes[-1][0]:
                        if lanes[-1][0] != lanes[0][0] or rng.random() >= join:
                            break
                    lanes.append(nxt)
                count = len(lanes)
                split = next((i for i in range(count) if lanes[i][0] != lanes[0][0]), count)
                index = []
                for _ in range(count):
                    if rng.random() < bad_rate:
                        index.append(rng.randrange(self.rows, 1 << 32))
                    else:
                        index.append(rng.randrange(self.rows))
                err = ERR_INDEX_READ if rng.random() < err_rate else ERR_NONE
                final = lanes[-1]
                self.beats.append(dict(
                    kind=ITEM_NODE, slot=lanes[0][0], pos=lanes[0][1],
                    next_slot=lanes[split][0] if split < count else 0,
                    next_pos=lanes[split][1] if split < count else 0, split=split,
                    edge_num=edge + done, count=count, index=index + [0] * (4 - count),
                    weight=[rng.getrandbits(32) for _ in range(count)] + [0] * (4 - count),
                    first=int(lanes[0][1] == 0), last=int(final[1] == final[2] - 1), err=err))
                done += count
            edge += len(edges)
        self.beats.append(marker_beat(ITEM_JOB_END, slot))


def expected_entries(jobs_in_order):
    """Reorder entries in allocation order, with the line address of data entries.

    Lanes are taken in CSR order: an edge after a failed edge of its own slot
    is dropped, and the first edge of a later slot of the job becomes a marker.
    """
    out = []
    failed = {}
    dropping = False

    def marker(slot, pos, err, edge):
        return dict(kind=ENT_MARKER, slot=slot, pos=pos, byte_lo=0, byte_len=0, row_off=0,
                    weight=0, edge_first=0, edge_last=0, slot_last=1, edge_num=edge, err=err,
                    addr=None)

    for job, beat in jobs_in_order:
        tag = job.tag
        if beat["kind"] == ITEM_ZERO:
            if job.aborted:
                out.append(marker(beat["slot"], 0, ERR_ABORT, 0))
            elif tag in failed:
                out.append(marker(beat["slot"], 0, *failed[tag]))
            else:
                out.append(marker(beat["slot"], 0, ERR_NONE, 0))
            continue
        if beat["kind"] == ITEM_JOB_END:
            out.append(marker(beat["slot"], 0, beat["err"], 0))
            failed.pop(tag, None)
            continue
        count, split = beat["count"], beat["split"]
        for i in range(count):
            if i < split:
                slot, pos = beat["slot"], beat["pos"] + i
            else:
                slot, pos = beat["next_slot"], beat["next_pos"] + i - split
            ends = (i == split - 1 and split < count) or (i == count - 1 and beat["last"])
            edge = beat["edge_num"] + i
            if dropping:
                dropping = not ends
                continue
            if job.aborted or tag in failed:
                err, err_edge = (ERR_ABORT, edge) if job.aborted else failed[tag]
                out.append(marker(slot, pos, err, err_edge))
                dropping = not ends
                continue
            if i == 0 and beat["err"] != ERR_NONE:
                out.append(marker(slot, pos, beat["err"], edge))
                failed[tag] = (beat["err"], edge)
                dropping = not ends
                continue
            index = beat["index"][i]
            if index >= job.rows:
                out.append(marker(slot, pos, ERR_INDEX_RANGE, edge))
                failed[tag] = (ERR_INDEX_RANGE, edge)
                dropping = not ends
                continue
            row = job.base + index * job.stride
            a0 = row % 64
            lines = (a0 + job.row_bytes + 63) // 64
            for line in range(lines):
                byte_lo = a0 if line == 0 else 0
                row_off = 0 if line == 0 else 64 * line - a0
                out.append(dict(
                    kind=ENT_DATA, slot=slot, pos=pos, byte_lo=byte_lo,
                    byte_len=min(64 - byte_lo, job.row_bytes - row_off), row_off=row_off,
                    weight=beat["weight"][i], edge_first=int(line == 0),
                    edge_last=int(line == lines - 1), slot_last=int(ends and line == lines - 1),
                    edge_num=edge, err=ERR_NONE, addr=(row // 64 + line) * 64))
    return out


def pack(values, width):
    return sum(v << (width * i) for i, v in enumerate(values))


def lane(value, width, i):
    return (value >> (width * i)) & ((1 << width) - 1)


def known_lane(handle, width, i):
    """Lane i of a packed output, read alone: the lanes of an idle port may be unknown."""
    bits = str(handle.value)
    text = bits[len(bits) - width * (i + 1):len(bits) - width * i]
    assert set(text) <= {"0", "1"}, f"{handle._name} lane {i} is not known: {text}"
    return int(text, 2)


def drive_beat(dut, pending):
    dut.edge_valid_i.value = int(pending is not None)
    if pending is not None:
        job, beat = pending
        dut.edge_kind_i.value = beat["kind"]
        dut.edge_tag_i.value = job.tag
        dut.edge_slot_i.value = beat["slot"]
        dut.edge_pos_i.value = beat["pos"]
        dut.edge_next_slot_i.value = beat["next_slot"]
        dut.edge_next_pos_i.value = beat["next_pos"]
        dut.edge_split_i.value = beat["split"]
        dut.edge_num_i.value = beat["edge_num"]
        dut.edge_count_i.value = beat["count"]
        dut.edge_index_i.value = pack(beat["index"], 32)
        dut.edge_weight_i.value = pack(beat["weight"], 32)
        dut.edge_first_i.value = beat["first"]
        dut.edge_last_i.value = beat["last"]
        dut.edge_err_i.value = beat["err"]


async def run(dut, seed, jobs, rob_entries, two_ports=None, toggle_every=0, ready=0.8,
              latency=(5, 200), max_cycles=100_000, clock=True, stop_after=None,
              first_cycle=False, busy_rate=0.0):
    """Reset, then feed the jobs and check every entry and read against the model.

    With stop_after the run ends after that many cycles with traffic still in
    flight. With first_cycle the first beat is presented in the cycle of the
    reset release. With busy_rate the cache reports a read presented to each
    port at that rate, and the setting must not change while the giving port
    has one.
    """
    if two_ports is None:
        two_ports = int(dut.FeatPorts.value) == 2
    rng = random.Random(seed)
    if clock:
        cocotb.start_soon(Clock(dut.clk_i, 2, unit="ns").start())
    dut.rst_ni.value = 0
    dut.edge_valid_i.value = 0
    for name in ("edge_kind_i", "edge_tag_i", "edge_slot_i", "edge_pos_i", "edge_next_slot_i",
                 "edge_next_pos_i", "edge_split_i", "edge_num_i",
                 "edge_count_i", "edge_index_i", "edge_weight_i", "edge_first_i", "edge_last_i",
                 "edge_err_i"):
        getattr(dut, name).value = 0
    dut.retired_count_i.value = 0
    dut.req_ready_i.value = 0
    dut.port1_enable_i.value = int(two_ports)
    dut.feat_idle_i.value = 3
    dut.cache_busy_i.value = 0
    dut.job_abort_i.value = sum(1 << j.tag for j in jobs if j.aborted)
    dut.feat_base_i.value = pack([j.base for j in jobs[:4]], 48)
    dut.feat_stride_i.value = pack([j.stride for j in jobs[:4]], 16)
    dut.feat_rows_i.value = pack([j.rows for j in jobs[:4]], 32)
    dut.row_bytes_i.value = pack([j.row_bytes for j in jobs[:4]], 13)
    for _ in range(3):
        await RisingEdge(dut.clk_i)
        await ReadOnly()
        assert int(dut.req_valid_o.value) == 0, "feature read offered in reset"
        assert int(dut.alloc_valid_o.value) == 0, "reorder entry allocated in reset"
        assert int(dut.port1_active_o.value) == int(two_ports), "port-1 setting not reset"
    await RisingEdge(dut.clk_i)
    dut.rst_ni.value = 1

    beats = deque((job, beat) for job in jobs for beat in job.beats)
    expected = expected_entries(list(beats))
    allocated = []
    completed = {}
    requested = set()
    outstanding = [dict(), dict()]
    retired = 0
    pending = None
    enable = int(two_ports)
    edges_in = 0
    edge_events = 0
    switches = 0
    active = int(two_ports)
    busy = 0
    want_edges = sum(b["count"] for job in jobs for b in job.beats if b["kind"] == ITEM_NODE)
    if first_cycle:
        pending = beats.popleft()
        drive_beat(dut, pending)
        await ReadOnly()
        assert int(dut.edge_ready_o.value), "first beat after reset refused"
        if pending[1]["kind"] == ITEM_NODE:
            edges_in += pending[1]["count"]
        pending = None
    for cycle in range(max_cycles):
        await RisingEdge(dut.clk_i)
        if cycle == stop_after:
            assert any(outstanding) or len(allocated) < len(expected), "traffic had drained"
            dut._log.info("stopped after %d cycles with %d of %d entries allocated", cycle,
                          len(allocated), len(expected))
            return 0
        # returns complete their entries
        for p in range(2):
            for entry, due in list(outstanding[p].items()):
                if due <= cycle:
                    del outstanding[p][entry]
                    completed[entry] = True
        dut.feat_idle_i.value = int(not outstanding[0]) | (int(not outstanding[1]) << 1)
        # retire in order, up to eight a cycle
        count = 0
        while count < 8 and retired < len(allocated) and completed.get(retired, False):
            retired += 1
            count += 1
        dut.retired_count_i.value = count
        # the drain flag follows the port-1 request one cycle late
        enable_taken = enable
        if toggle_every and cycle % toggle_every == toggle_every - 1:
            enable ^= 1
            dut.port1_enable_i.value = enable
        if pending is None and beats:
            pending = beats.popleft()
        drive_beat(dut, pending)
        dut.req_ready_i.value = int(rng.random() < ready) | (int(rng.random() < ready) << 1)
        busy_before = busy
        busy = int(rng.random() < busy_rate) | (int(rng.random() < busy_rate) << 1)
        dut.cache_busy_i.value = busy

        await ReadOnly()
        if pending is not None and int(dut.edge_ready_o.value):
            if pending[1]["kind"] == ITEM_NODE:
                edges_in += pending[1]["count"]
            pending = None
        if int(dut.port1_active_o.value) != active:
            assert not busy_before >> active & 1, (
                f"cycle {cycle}: switched with a cache read presented")
            active ^= 1
            switches += 1
            assert two_ports, "port 1 became active in a one-port build"
        edge_events += int(dut.edges_o.value)
        assert int(dut.port1_drain_o.value) == int(bool(two_ports) and enable_taken != active), (
            f"cycle {cycle}: drain flag")
        valid = int(dut.alloc_valid_o.value)
        values = {f: int(getattr(dut, f"alloc_{f}_o").value) for f in FIELDS}
        widths = {"kind": 2, "slot": 7, "pos": 32, "byte_lo": 6, "byte_len": 7, "row_off": 13,
                  "weight": 32, "edge_first": 1, "edge_last": 1, "slot_last": 1,
                  "edge_num": 32, "err": 8}
        seen_gap = False
        for j in range(4):
            if not valid >> j & 1:
                seen_gap = True
                continue
            assert not seen_gap, f"cycle {cycle}: allocation lanes not from 0 upward"
            got = {f: lane(values[f], widths[f], j) for f in FIELDS}
            number = len(allocated)
            assert number < len(expected), f"cycle {cycle}: entry {number} beyond the model"
            want = expected[number]
            for f in FIELDS:
                assert got[f] == want[f], (
                    f"entry {number} field {f}: got {got[f]} want {want[f]} ({want})")
            allocated.append(want)
            if want["kind"] == ENT_MARKER:
                completed[number] = True
            assert number - retired < rob_entries, f"entry {number} past the free space"
        for p in range(2):
            if int(dut.req_valid_o.value) >> p & 1 and int(dut.req_ready_i.value) >> p & 1:
                addr = known_lane(dut.req_addr_o, 48, p)
                dest = known_lane(dut.req_dest_o, 11, p)
                assert dest < rob_entries, f"dest {dest} outside the reorder buffer"
                # requests may lead the allocation output by a cycle
                number = next(n for n in range(retired, len(expected))
                              if n % rob_entries == dest and n not in requested
                              and expected[n]["kind"] == ENT_DATA)
                assert expected[number]["addr"] == addr, (
                    f"entry {number}: address {addr:#x} want {expected[number]['addr']:#x}")
                assert p == 0 or dest % 2 == 1, f"even entry {dest} on port 1"
                assert p == 0 or active, "port 1 used while inactive"
                assert two_ports or p == 0, "port 1 used in a one-port build"
                if dest % 2 == 1:
                    other = outstanding[1 - p]
                    assert not any(e % 2 == 1 for e in other), (
                        f"odd entry {dest} on port {p} while port {1 - p} holds odd entries")
                requested.add(number)
                outstanding[p][number] = cycle + rng.randrange(*latency)
        if not beats and pending is None and retired == len(expected) and \
                len(allocated) == len(expected):
            break
    assert len(allocated) == len(expected), f"allocated {len(allocated)} of {len(expected)}"
    want_requests = {n for n, e in enumerate(expected) if e["kind"] == ENT_DATA}
    assert requested == want_requests, "data entries not requested exactly once"
    assert edges_in == want_edges
    assert edge_events == want_edges, f"edge events {edge_events}, want {want_edges}"
    dut._log.info("%d entries, %d reads, %d cycles, %d port-1 switches", len(allocated),
                  len(requested), cycle, switches)
    return switches


@cocotb.test()
async def rows_and_markers(dut):
    """Rows of every alignment and length, degree-0 runs, job ends."""
    rng = random.Random(21)
    jobs = [Job(rng, t) for t in range(3)]
    await run(dut, 21, jobs, int(dut.RobEntries.value))


@cocotb.test()
async def range_errors_and_abort(dut):
    """Out-of-range indices and read errors fail the job; an aborted job is all markers."""
    rng = random.Random(22)
    jobs = [Job(rng, 0, bad_rate=0.02), Job(rng, 1, err_rate=0.05), Job(rng, 2, bad_rate=0.01),
            Job(rng, 3, aborted=True)]
    await run(dut, 22, jobs, int(dut.RobEntries.value))


@cocotb.test()
async def joined_beats(dut):
    """Beats that end one node and start the next, with short rows and short nodes."""
    rng = random.Random(26)
    jobs = [Job(rng, t, join=0.8, max_degree=6) for t in range(4)]
    await run(dut, 26, jobs, int(dut.RobEntries.value))


@cocotb.test()
async def joined_beats_errors(dut):
    """A failure in the first slot of a joined beat turns the second slot into a marker."""
    rng = random.Random(27)
    jobs = [Job(rng, 0, bad_rate=0.04, join=0.8, max_degree=5),
            Job(rng, 1, err_rate=0.08, join=0.8, max_degree=5),
            Job(rng, 2, bad_rate=0.02, err_rate=0.03, join=0.8, max_degree=5),
            Job(rng, 3, aborted=True, join=0.8, max_degree=5)]
    await run(dut, 27, jobs, int(dut.RobEntries.value))


@cocotb.test()
async def port_one_toggle(dut):
    """Port 1 enable toggled during traffic: one port per odd entry at any time."""
    rng = random.Random(23)
    jobs = [Job(rng, t) for t in range(3)]
    switches = await run(dut, 23, jobs, int(dut.RobEntries.value), toggle_every=300)
    assert switches >= 4, f"only {switches} port-1 switches took effect"


@cocotb.test()
async def port_one_toggle_cache_busy(dut):
    """Port 1 enable toggled while cache reads are presented now and then."""
    rng = random.Random(26)
    jobs = [Job(rng, t) for t in range(3)]
    switches = await run(dut, 26, jobs, int(dut.RobEntries.value), toggle_every=300,
                         busy_rate=0.6)
    assert switches >= 4 or int(dut.FeatPorts.value) == 1, (
        f"only {switches} port-1 switches took effect")


@cocotb.test()
async def reset_mid_traffic(dut):
    """Reset with reads and entries in flight, then a fresh run from the first cycle after it."""
    rng = random.Random(24)
    rob = int(dut.RobEntries.value)
    first = [Job(rng, t) for t in range(2)]
    await run(dut, 24, first, rob, latency=(100, 300), stop_after=120)
    second = [Job(rng, t) for t in range(3)]
    await run(dut, 25, second, rob, clock=False, first_cycle=True)
