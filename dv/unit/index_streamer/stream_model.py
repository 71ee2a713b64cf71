"""Transaction model of the index and weight streams of a job sequence."""

import random
from dataclasses import dataclass, field

LINE = 64
WORDS = 16
ITEM_NODE, ITEM_ZERO, ITEM_JOB_END = 0, 1, 2
ERR_NONE, ERR_INDEX_READ, ERR_WEIGHT_READ = 0, 5, 6
MASK32 = 0xFFFFFFFF


def mem_word(addr):
    """Contents of the 32-bit word at a 4-byte aligned address."""
    x = (addr * 0x9E3779B1 + 0x7F4A7C15) & MASK32
    x ^= x >> 15
    x = (x * 0x85EBCA6B) & MASK32
    return x ^ (x >> 13)


def line_data(line_addr):
    """The 64-byte line as sixteen words."""
    return [mem_word(line_addr + 4 * k) for k in range(WORDS)]


@dataclass
class Job:
    tag: int
    col_base: int
    weight_base: int
    weighted: bool
    edge_first: int
    degrees: list
    threshold: int = 2048
    items: list = field(default_factory=list)

    @property
    def edge_end(self):
        return self.edge_first + sum(self.degrees)

    def lines(self, base):
        """First and last line address of the stream, or None when empty."""
        if self.edge_end <= self.edge_first:
            return None
        first = (base + 4 * self.edge_first) // LINE * LINE
        last = (base + 4 * (self.edge_end - 1)) // LINE * LINE
        return first, last

    def line_count(self, base):
        span = self.lines(base)
        return 0 if span is None else (span[1] - span[0]) // LINE + 1


def build_items(job, slot_start):
    """Walker items of one job: nodes split into segments, degree-0 runs, job end."""
    items = []
    slot = slot_start
    edge = job.edge_first
    zero_run = 0
    for node, degree in enumerate(job.degrees):
        if degree == 0:
            zero_run += 1
            continue
        if zero_run:
            items.append(dict(kind=ITEM_ZERO, tag=job.tag, slot=slot, edge_base=0,
                              seg_edges=0, seg_pos=0, err=ERR_NONE))
            slot = (slot + 1) % 64
            zero_run = 0
        pos = 0
        while pos < degree:
            seg = min(job.threshold, degree - pos)
            items.append(dict(kind=ITEM_NODE, tag=job.tag, slot=slot, edge_base=edge,
                              seg_edges=seg, seg_pos=pos, err=ERR_NONE))
            slot = (slot + 1) % 64
            edge += seg
            pos += seg
    if zero_run:
        items.append(dict(kind=ITEM_ZERO, tag=job.tag, slot=slot, edge_base=0,
                          seg_edges=0, seg_pos=0, err=ERR_NONE))
        slot = (slot + 1) % 64
    items.append(dict(kind=ITEM_JOB_END, tag=job.tag, slot=slot, edge_base=0,
                      seg_edges=0, seg_pos=0, err=ERR_NONE))
    slot = (slot + 1) % 64
    job.items = items
    return slot


def expected_edges(job):
    """Per item, the edges it must deliver as (edge, pos, index, weight)."""
    out = []
    for item in job.items:
        edges = []
        if item["kind"] == ITEM_NODE:
            for k in range(item["seg_edges"]):
                e = item["edge_base"] + k
                index = mem_word(job.col_base + 4 * e)
                weight = mem_word(job.weight_base + 4 * e) if job.weighted else 0
                edges.append((e, item["seg_pos"] + k, index, weight))
        out.append((item, edges))
    return out


def make_jobs(rng, count, sequential, weighted_mix, mean_degree, tag_start=0,
              zero_fraction=0.1, threshold=2048, edges_per_job=None):
    """A sequence of jobs with disjoint or back-to-back index streams."""
    jobs = []
    edge = rng.randrange(0, 1 << 12)
    col_base = 0x1000_0000 + 4 * rng.randrange(0, 16)
    weight_base = 0x2000_0000 + 4 * rng.randrange(0, 16)
    for j in range(count):
        degrees = []
        total = 0
        target = edges_per_job or rng.randrange(1, 40) * mean_degree
        while total < target:
            if rng.random() < zero_fraction:
                d = 0
            else:
                d = max(1, int(rng.expovariate(1.0 / mean_degree)))
            degrees.append(d)
            total += d
        weighted = rng.random() < weighted_mix
        if not sequential:
            col_base = 0x1000_0000 + 0x10_0000 * j + 4 * rng.randrange(0, 16)
            weight_base = 0x2000_0000 + 0x10_0000 * j + 4 * rng.randrange(0, 16)
            edge = rng.randrange(0, 1 << 16)
        job = Job(tag=(tag_start + j) % 4, col_base=col_base, weight_base=weight_base,
                  weighted=weighted, edge_first=edge, degrees=degrees, threshold=threshold)
        jobs.append(job)
        edge = job.edge_end
    slot = 0
    for job in jobs:
        slot = build_items(job, slot)
    return jobs


def expected_beats(jobs, edges_per_beat=4):
    """Beats of a job sequence when the next item is always waiting.

    A beat carries up to four consecutive edges and may join the end of one
    node to the start of the next node of the same job. An item that finds
    the generator empty (at the start, or after a join or a beat that took a
    whole node) leaves in a beat of its own. The first beat of each job stops
    at the first line end of its streams.
    """
    beats = 0
    empty = True
    left = 0
    for job in jobs:
        word = (job.col_base + 4 * job.edge_first) % LINE // 4
        cut = WORDS - word
        if job.weighted:
            cut = min(cut, WORDS - (job.weight_base + 4 * job.edge_first) % LINE // 4)
        fresh = True

        def limit():
            return min(cut, edges_per_beat) if fresh else edges_per_beat

        for item in job.items:
            if item["kind"] != ITEM_NODE:
                while left:
                    left -= min(left, limit())
                    fresh = False
                    beats += 1
                beats += 1
                continue
            if empty:
                left = item["seg_edges"] - min(item["seg_edges"], limit())
                fresh = False
                beats += 1
                empty = not left
                continue
            if not left:
                left = item["seg_edges"]
                continue
            while left > limit():
                left -= limit()
                fresh = False
                beats += 1
            take = min(item["seg_edges"], limit() - left)
            fresh = False
            beats += 1
            left = item["seg_edges"] - take
            empty = not left
    return beats
