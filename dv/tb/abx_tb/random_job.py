from collections import Counter

import numpy as np

from abx_model import Descriptor, fp
from abx_model.desc import (IN_BF16, IN_ELEM, IN_FP32, IN_INT8, LINE, OP_MAX, OP_MEAN, OP_MIN,
                            OP_SAMPLE, OP_SUM, OP_WSUM, OUT_BF16, OUT_ELEM, OUT_FP32, OUT_INT32,
                            check)

from .env import FILL
from .sampling import sampled_graph

FORMATS = {IN_FP32: "fp32", IN_BF16: "bf16", IN_INT8: "int8"}
OPS = {OP_SUM: "sum", OP_WSUM: "wsum", OP_MEAN: "mean", OP_MAX: "max", OP_MIN: "min"}
OUTPUTS = {OUT_FP32: "fp32", OUT_BF16: "bf16", OUT_INT32: "int32"}
OP_NAMES = {**OPS, OP_SAMPLE: "sample", 6: "op6", 7: "op7"}
OUT_NAMES = {**OUTPUTS, 3: "fmt3"}
# fields that make a drawn SAMPLE job fail its check
SAMPLE_FAULTS = ({"out_fmt": OUT_FP32}, {"out_fmt": OUT_BF16}, {"sample": 0}, {"op": 6},
                 {"ext": 0}, {"row_len": "K-1"})
STRIDE_MAX = 0xFFFF
SPECIALS = np.array([0x00000000, 0x80000000, 0x7FC00000, 0xFFC00005, 0x7F800001, 0x7F800000,
                     0xFF800000, 0x00000001, 0x80000001, 0x00400000], np.uint32)
SCALES = (0.0371, -1.5, 3.0e-3, 1.0, 0.25, -7.0e-4, 113.0)
SPECIAL_SCALES = (0x00000000, 0x80000000, 0x7F800000, 0x7FC00000, 0x00000001, 0x7F7FFFFF)
SPECIAL_WEIGHTS = (0x00000000, 0x80000000, 0x7F800000, 0xFF800000, 0x7FC00000, 0x47C35000,
                   0x3F000000, 0x3FC00000)


def output_formats(in_fmt, op):
    if in_fmt == IN_INT8 and op != OP_MEAN:
        return (OUT_FP32, OUT_BF16, OUT_INT32)
    return (OUT_FP32, OUT_BF16)


def split_threshold(value):
    """Split threshold in force for a SPLIT register value."""
    t = value & ~0x3F
    return t or 64


class Region:
    """Bump allocator inside one block taken from the environment's allocator."""

    def __init__(self, env, size):
        self.next = env.alloc.take(size, LINE)
        self.end = self.next + size

    def take(self, nbytes, align):
        addr = -(-self.next // align) * align
        if addr + nbytes > self.end:
            raise MemoryError("random output region exhausted")
        self.next = addr + nbytes
        return addr


def random_elements(count, in_fmt, rng, special):
    """count element codes of a format as bytes, FP values over a wide exponent range with a
    share of NaNs, infinities, signed zeros and subnormals."""
    if in_fmt == IN_INT8:
        return rng.integers(-128, 128, count).astype(np.int8).tobytes()
    x = rng.standard_normal(count) * np.exp2(rng.integers(-6, 7, count))
    bits = x.astype(np.float32).view(np.uint32)
    if special:
        mask = rng.random(count) < special
        bits = np.where(mask, rng.choice(SPECIALS, count), bits).astype(np.uint32)
    if in_fmt == IN_BF16:
        return (bits >> 16).astype("<u2").tobytes()
    return bits.astype("<u4").tobytes()


class RandomJobs:
    """Draws legal descriptors over the specification's field ranges and places their arrays.

    Every job gets its own row-pointer, index, weight and output arrays, and a feature table
    of its own or one of an earlier job of the same format. Output rows never overlap any
    array that a job reads. line_budget caps the feature line requests of one job.

    A share of the jobs is extended, with sampling on or off. The extension fields come from
    a generator of their own, spawned from rng without drawing from it, so every other field
    is drawn as by a generator without extensions. ext_odds 0 draws no extended job.

    SAMPLE jobs (op 5) come from sample_job, which draws one after a job with odds
    sample_odds (one seventh of ext_odds unless given), with a third generator spawned the
    same way. They are extra jobs that take no draw from the other two, so the jobs drawn by
    draw are those of a run without them."""

    def __init__(self, env, rng, line_budget=1500, table_bytes=384 << 10, out_bytes=160 << 10,
                 out_region=6 << 20, ext_odds=0.45, sample_odds=None):
        self.env = env
        self.rng = rng
        self.ext_rng = np.random.default_rng(rng.bit_generator.seed_seq.spawn(1)[0])
        self.sample_rng = np.random.default_rng(rng.bit_generator.seed_seq.spawn(1)[0])
        self.ext_odds = ext_odds
        self.sample_odds = ext_odds / 7 if sample_odds is None else sample_odds
        self.line_budget = line_budget
        self.table_bytes = table_bytes
        self.out_bytes = out_bytes
        self.out = Region(env, out_region)
        self.tables = []
        self.threshold = 2048
        self.job_id = int(rng.integers(1, 1 << 15))

    def chance(self, p):
        return self.rng.random() < p

    def pick(self, values, p=None):
        return values[int(self.rng.choice(len(values), p=p))]

    def between(self, low, high):
        return int(self.rng.integers(low, high + 1))

    # fields

    def row_length(self):
        kind = self.rng.random()
        if kind < 0.2:
            return self.pick((1, 7, 8, 9, 15, 16, 17, 31, 32, 33, 63, 64, 65, 127, 128, 129, 1023, 1024))
        if kind < 0.55:
            return self.between(1, 32)
        if kind < 0.85:
            return self.between(33, 256)
        return self.between(257, 1024)

    def stride(self, row_bytes, elem, cap):
        """A multiple of elem, at least row_bytes and at most cap (16 bits)."""
        low = row_bytes // elem
        high = min(cap, STRIDE_MAX) // elem
        if high <= low:
            return row_bytes
        kind = self.rng.random()
        if kind < 0.35:
            return row_bytes
        if kind < 0.65:
            return elem * min(high, low + self.between(1, max(1, 64 // elem)))
        if kind < 0.8:
            lines = -(-row_bytes // LINE)
            value = LINE * (lines + self.between(0, 2))
            return value if value <= elem * high else row_bytes
        return elem * self.between(low, min(high, max(low, 4 * low + 64 // elem)) if kind < 0.93
                                   else high)

    def degrees(self, nodes, edge_cap):
        """Degree list with runs of zeros, repeated small nodes and hubs above the threshold."""
        rng = self.rng
        mean = self.pick((0.5, 2.0, 5.0, 12.0, 24.0))
        d = rng.poisson(mean, nodes)
        if self.chance(0.5):
            for _ in range(self.between(1, 3)):
                start = self.between(0, nodes - 1)
                d[start:start + self.between(1, 40)] = 0
        hub = 0
        t = self.threshold
        if t < 2048 and self.chance(0.6) and edge_cap >= t + 2:
            hub = self.between(t + 1, min(3 * t + 7, edge_cap - 1))
        budget = edge_cap - hub
        total = int(d.sum())
        if total > budget:
            d = np.floor(d * (budget / total)).astype(np.int64)
        if hub:
            d[self.between(0, nodes - 1)] = hub
        return d.astype(np.int64)

    def extension(self, degrees, edge_cap):
        """Extension fields of one job, or {} for a job without extension. K takes its ends
        1 and 64 often. With replacement every node of nonzero degree gets K picks, so K is
        capped by the job's edge budget, and replacement is dropped where even K = 1 does
        not fit."""
        rng = self.ext_rng
        if rng.random() >= self.ext_odds:
            return {}
        seed = int(rng.integers(0, 1 << 32)) << 32 | int(rng.integers(0, 1 << 32))
        if rng.random() < 0.08:
            # indexed, because choice over these values goes through float64 and turns the
            # all-ones seed into 1 << 64
            seed = (0, (1 << 64) - 1, 0xFFFFFFFF, 0xFFFFFFFF00000000)[int(rng.integers(0, 4))]
        if rng.random() < 0.2:
            # ignored while sampling is off, whatever their values
            return dict(ext=1, sample=0, replace=int(rng.integers(0, 2)),
                        fanout=int(rng.integers(0, 128)), seed=seed)
        kind = rng.random()
        fanout = 1 if kind < 0.15 else 64 if kind < 0.3 else int(rng.integers(1, 65))
        replace = int(rng.integers(0, 2))
        live = int(np.sum(np.asarray(degrees) > 0))
        if replace and live:
            most = edge_cap // live
            if most < 1:
                replace = 0
            else:
                fanout = min(fanout, most)
        return dict(ext=1, sample=1, replace=replace, fanout=fanout, seed=seed)

    def fanout(self):
        """K, taking its ends 1 and 64 often."""
        kind = self.rng.random()
        return 1 if kind < 0.15 else 64 if kind < 0.3 else self.between(1, 64)

    def sample_extension(self, fanout):
        seed = self.between(0, (1 << 32) - 1) << 32 | self.between(0, (1 << 32) - 1)
        return dict(ext=1, sample=1, replace=int(self.chance(0.5)), fanout=fanout, seed=seed)

    def sample_job(self, invalid_odds=0.15):
        """A SAMPLE job, R = K and INT32 rows, or None when none is due. Now and then it is
        made to fail its check (info["invalid"] names the change)."""
        rng = self.sample_rng
        if not self.ext_odds or rng.random() >= self.sample_odds:
            return None
        main, self.rng = self.rng, rng
        try:
            desc, info = self.draw(op=OP_SAMPLE)
            info["invalid"] = None
            if self.chance(invalid_odds):
                change = dict(self.pick(SAMPLE_FAULTS))
                if change.get("row_len") == "K-1":
                    change["row_len"] = desc.fanout - 1 if desc.fanout > 1 else 2
                desc = desc.copy(**change)
                info["invalid"] = change
                info["fmt"] = (f"{FORMATS[desc.in_fmt]}/{OP_NAMES[desc.op]}/"
                               f"{OUT_NAMES[desc.out_fmt]}")
        finally:
            self.rng = main
        return desc, info

    # placement

    def feature_table(self, in_fmt, row_bytes, stride, elem, keep=True):
        """(base, lines available, rows) of a new table or of an earlier one of the same format.
        A table that is not kept is never offered for reuse."""
        reuse = [t for t in self.tables if t[0] == in_fmt and t[2] * LINE >= row_bytes]
        if reuse and self.chance(0.3):
            _, base, lines = self.pick(reuse)
            most = (lines * LINE - row_bytes) // stride + 1
            return base, lines, most, True
        most = max(1, (self.table_bytes - row_bytes) // stride + 1)
        kind = self.rng.random()
        if kind < 0.2:
            rows = self.between(1, min(8, most))
        elif kind < 0.85:
            rows = self.between(1, min(512, most))
        else:
            rows = self.between(1, most)
        spare = self.between(1, 3) if self.chance(0.25) else 0
        lines = -(-((rows - 1) * stride + row_bytes) // LINE) + spare
        base = self.env.alloc.take(lines * LINE, LINE)
        special = 0.0 if in_fmt == IN_INT8 or self.chance(0.5) else 0.02
        self.env.memory.write(base, random_elements(lines * LINE // elem, in_fmt, self.rng, special))
        if keep:
            self.tables.append((in_fmt, base, lines))
        return base, lines, rows, False

    def array(self, values, offset_in_line):
        """Place 32-bit values at a random 4-byte offset within a line; returns the address."""
        start = self.env.alloc.take(4 * len(values) + 2 * LINE, LINE) + offset_in_line
        self.env.memory.write(start, np.asarray(values, np.uint32).astype("<u4").tobytes())
        if len(values):
            self.env.streams.append((start // LINE * LINE, -(-(start + 4 * len(values)) // LINE) * LINE))
        return start

    def weights(self, count, in_fmt):
        w = (self.rng.standard_normal(count) * self.pick((0.3, 2.0, 40.0))).astype(np.float32)
        bits = fp.bits32(w).copy()
        if self.chance(0.3):
            mask = self.rng.random(count) < 0.05
            bits = np.where(mask, self.rng.choice(np.array(SPECIAL_WEIGHTS, np.uint32), count),
                            bits).astype(np.uint32)
        return bits

    # one job

    def draw(self, op=None, in_fmt=None):
        rng = self.rng
        info = {}
        in_fmt = self.pick(list(FORMATS)) if in_fmt is None else in_fmt
        op = self.pick(list(OPS)) if op is None else op
        sample_job = op == OP_SAMPLE
        if sample_job:
            fanout = self.fanout()
            out_fmt, r = OUT_INT32, fanout
        else:
            out_fmt = self.pick(output_formats(in_fmt, op))
            r = self.row_length()
        elem, out_elem = IN_ELEM[in_fmt], OUT_ELEM[out_fmt]
        row_bytes, out_row_bytes = r * elem, r * out_elem

        # feature table
        stride = self.stride(row_bytes, elem, self.table_bytes)
        feat_base, avail_lines, most_rows, reused = self.feature_table(in_fmt, row_bytes, stride,
                                                                       elem, not sample_job)
        feat_rows = most_rows if reused and self.chance(0.5) else self.between(1, most_rows)
        need = -(-((feat_rows - 1) * stride + row_bytes) // LINE)
        feat_lines = self.between(need, avail_lines) if avail_lines > need and self.chance(0.4) else need
        self.env.tables.append((feat_base, feat_base + feat_lines * LINE))

        # output rows
        out_stride = self.stride(out_row_bytes, out_elem, self.out_bytes // 2)
        if self.chance(0.2) and out_stride % LINE == 0 and out_stride + out_elem <= STRIDE_MAX:
            out_stride += out_elem * self.between(1, 8)
        node_cap = max(1, min(160, self.out_bytes // out_stride))
        if sample_job:
            # picks are read on the descriptor port, so their number is kept near 2,048
            node_cap = max(1, min(node_cap, 2048 // fanout))

        # graph
        lines_per_edge = -(-row_bytes // LINE) + (1 if stride % LINE else 0)
        edge_cap = max(4, self.line_budget // lines_per_edge)
        nodes = 0 if self.chance(0.06) else self.between(1, node_cap)
        d = self.degrees(nodes, edge_cap) if nodes else np.zeros(0, np.int64)
        edges = int(d.sum())
        indices = rng.integers(0, feat_rows, edges)
        starts = np.concatenate([[0], np.cumsum(d)]).astype(np.int64)
        repeated = 0
        for n in range(nodes):
            if d[n] > 1 and self.chance(0.2):
                few = rng.integers(0, feat_rows, self.between(1, 2))
                indices[starts[n]:starts[n + 1]] = rng.choice(few, d[n])
                repeated += 1
        if feat_rows > 1 and edges and self.chance(0.3):
            # the table's last row, which ends at or near the table's end
            indices[rng.random(edges) < 0.1] = feat_rows - 1

        # node and edge numbering
        kind = rng.random()
        if kind < 0.4:
            node_first = 0
        elif kind < 0.7:
            node_first = self.between(1, 50)
        else:
            node_first = self.between(51, min(0xFFFFFFFF - nodes, 0x7F00_0000_0000 // out_stride))
        kind = rng.random()
        edge_first = 0 if kind < 0.4 else self.between(1, 300) if kind < 0.7 else self.between(
            301, 0xFFFFFFFF - edges)
        pointers = (starts + edge_first).astype(np.uint32)

        rowptr_phys = self.array(pointers, 4 * self.between(0, 15))
        col_phys = self.array(indices, 4 * self.between(0, 15))
        fields = {}
        weights = None
        if op == OP_WSUM:
            weights = self.weights(edges, in_fmt)
            weight_phys = self.array(weights, 4 * self.between(0, 15))
            fields["weight_base"] = weight_phys - 4 * edge_first
        else:
            # ignored unless the op is a weighted sum, so any value is legal
            fields["weight_base"] = int(rng.integers(0, 1 << 48))
        if in_fmt == IN_INT8 and op == OP_WSUM:
            fields["wfrac"] = self.between(0, 15)
        if in_fmt == IN_INT8 and out_fmt != OUT_INT32:
            if self.chance(0.1):
                fields["int8_scale"] = self.pick(SPECIAL_SCALES)
            else:
                fields["int8_scale"] = int(fp.bits32(np.float32(self.pick(SCALES))))
        else:
            fields["int8_scale"] = int(rng.integers(0, 1 << 32))

        # output placement, rows of consecutive jobs sometimes sharing a line
        gap = 0 if self.chance(0.4) else out_elem * self.between(1, 100)
        align = LINE if self.chance(0.2) else out_elem
        out_phys = self.out.take(nodes * out_stride + gap, align) + (0 if align == LINE else gap)
        if nodes:
            self.env.memory.write(out_phys, bytes([FILL]) * (nodes * out_stride))
            self.env.output_regions.append((out_phys, out_phys + nodes * out_stride))

        self.job_id = self.job_id % 0xFFFF + 1
        desc = Descriptor(
            job_id=self.job_id, op=op, in_fmt=in_fmt, out_fmt=out_fmt, relu=int(self.chance(0.3)),
            bypass=int(self.chance(0.5)), irq_en=int(self.chance(0.3)),
            invalidate=int(self.chance(0.05)), fence=int(self.chance(0.1)),
            node_first=node_first, node_count=nodes, rowptr_base=rowptr_phys - 4 * node_first,
            row_len=r, col_base=col_phys - 4 * edge_first, feat_stride=stride,
            out_stride=out_stride, feat_base=feat_base, feat_rows=feat_rows, feat_lines=feat_lines,
            out_base=out_phys - node_first * out_stride, **fields,
            **(self.sample_extension(fanout) if sample_job else self.extension(d, edge_cap)))
        bad = check(desc)
        if bad:
            raise AssertionError(f"generator drew an illegal descriptor (mask {bad:#x}): {desc}")

        info.update(
            fmt=f"{FORMATS[in_fmt]}/{OP_NAMES[op]}/{OUTPUTS[out_fmt]}", r=r, nodes=nodes,
            edges=edges, edge_first=edge_first, max_degree=int(d.max()) if nodes else 0,
            hubs=int(np.sum(d > self.threshold)),
            zero_nodes=int(np.sum(d == 0)), repeated=repeated, reused=reused,
            indptr=starts, indices=indices, weights=weights,
            graph_indptr=starts, graph_indices=indices, graph_weights=weights, picks=None)
        if desc.sampled:
            # indptr, indices and weights become the sampled adjacency, drawn by the
            # independent sampler, for the checks against NumPy and SciPy
            pointer, columns, picked, positions = sampled_graph(desc, starts, indices, weights)
            info.update(indptr=pointer, indices=columns, weights=picked, picks=int(pointer[-1]),
                        pick_edges=[int(starts[n]) + p for n, node in enumerate(positions)
                                    for p in node])
        return desc, info


def describe(desc, info):
    """One line of the drawn fields of a job."""
    d = desc
    flags = "".join(c for c, on in (("R", d.relu), ("B", d.bypass), ("I", d.irq_en),
                                    ("V", d.invalidate), ("F", d.fence)) if on) or "-"
    text = (f"job {d.job_id:5d} {info['fmt']:16s} R={d.row_len:4d} flags={flags:5s} "
            f"feat stride={d.feat_stride} rows={d.feat_rows} lines={d.feat_lines}"
            f"{' shared' if info['reused'] else ''} "
            f"col@{d.col_base % LINE} "
            f"out stride={d.out_stride} base@{d.out_base % LINE} "
            f"node_first={d.node_first} nodes={info['nodes']} edges={info['edges']} "
            f"edge_first={info['edge_first']} max_deg={info['max_degree']} hubs={info['hubs']} "
            f"zero={info['zero_nodes']} repeated={info['repeated']}")
    if d.op == OP_WSUM:
        text += f" weight@{d.weight_base % LINE}"
    if d.in_fmt == IN_INT8 and d.op == OP_WSUM:
        text += f" wfrac={d.wfrac}"
    if d.in_fmt == IN_INT8 and d.out_fmt != OUT_INT32:
        text += f" scale={d.int8_scale:#010x}"
    if d.ext:
        text += f" ext sample={d.sample} replace={d.replace} K={d.fanout} seed={d.seed:#018x}"
        if d.sample:
            text += f" picks={info['picks']}"
    return text


class Coverage:
    """Tallies of the drawn field values over a run."""

    def __init__(self):
        self.counts = {name: Counter() for name in
                       ("in_fmt", "op", "out_fmt", "row_len", "feat_stride", "out_stride",
                        "col_phase", "weight_phase", "out_phase", "node_first", "flags", "degree",
                        "wfrac", "scale", "sampling")}

    def add(self, desc, info):
        c = self.counts
        c["in_fmt"][FORMATS[desc.in_fmt]] += 1
        c["op"][OP_NAMES[desc.op]] += 1
        c["out_fmt"][OUT_NAMES[desc.out_fmt]] += 1
        r = desc.row_len
        c["row_len"]["1-8" if r <= 8 else "9-16" if r <= 16 else "17-32" if r <= 32 else
                     "33-64" if r <= 64 else "65-256" if r <= 256 else "257-1024"] += 1
        row_bytes = desc.row_bytes
        c["feat_stride"]["packed" if desc.feat_stride == row_bytes else
                         "line multiple" if desc.feat_stride % LINE == 0 else "other"] += 1
        out_row = desc.out_row_bytes
        c["out_stride"]["packed" if desc.out_stride == out_row else
                        "line multiple" if desc.out_stride % LINE == 0 else "other"] += 1
        c["col_phase"][(desc.col_base % LINE) // 16] += 1
        if desc.op == OP_WSUM:
            c["weight_phase"][(desc.weight_base % LINE) // 16] += 1
        c["out_phase"]["aligned" if desc.out_base % LINE == 0 else "inside a line"] += 1
        c["node_first"]["0" if desc.node_first == 0 else "small" if desc.node_first <= 50 else
                        "large"] += 1
        for name in ("relu", "bypass", "irq_en", "invalidate", "fence"):
            c["flags"][name] += getattr(desc, name)
        c["degree"]["zero nodes"] += info["zero_nodes"]
        c["degree"]["hub nodes"] += info["hubs"]
        c["degree"]["repeated-neighbour nodes"] += info["repeated"]
        c["degree"]["empty jobs"] += info["nodes"] == 0
        if desc.in_fmt == IN_INT8 and desc.op == OP_WSUM:
            c["wfrac"][desc.wfrac] += 1
        if desc.in_fmt == IN_INT8 and desc.out_fmt != OUT_INT32:
            c["scale"]["special" if desc.int8_scale in SPECIAL_SCALES else "normal"] += 1
        if info.get("invalid"):
            c["sampling"]["SAMPLE jobs failing the check"] += 1
        if not desc.ext:
            c["sampling"]["no extension"] += 1
        elif not desc.sample:
            c["sampling"]["sampling off"] += 1
        else:
            if desc.op == OP_SAMPLE:
                c["sampling"]["SAMPLE jobs"] += 1
            c["sampling"]["with replacement" if desc.replace else "without replacement"] += 1
            c["sampling"]["K=1" if desc.fanout == 1 else "K=64" if desc.fanout == 64 else
                          "K 2..63"] += 1
            degree = np.diff(info["graph_indptr"])
            c["sampling"]["nodes d > K"] += int(np.sum(degree > desc.fanout))
            c["sampling"]["nodes 0 < d <= K"] += int(np.sum((degree > 0) & (degree <= desc.fanout)))

    def lines(self):
        return [f"{name}: {dict(sorted(counter.items(), key=str))}"
                for name, counter in self.counts.items()]
