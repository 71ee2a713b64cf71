from dataclasses import dataclass, field

from .desc import (DESC_BYTES, ERR_DESC_FETCH, STATUS_OK, Descriptor)
from .job import run_job

IRQ_DONE = 0
IRQ_ERROR = 1
IRQ_CPL_WRITE_ERR = 2
IRQ_FETCH_ERR = 3

NUM_RINGS = 4


@dataclass
class Ring:
    base: int = 0
    size_log2: int = 0
    enable: int = 0
    priority: int = 0
    head: int = 0
    tail: int = 0

    def has_work(self):
        return self.enable and self.size_log2 and self.head != self.tail

    def slot_addr(self, index):
        return self.base + DESC_BYTES * (index % (1 << self.size_log2))


@dataclass
class ErrorRecord:
    valid: int = 0
    ring: int = 0
    status: int = 0
    code: int = 0
    job_id: int = 0
    ring_index: int = 0
    node: int = 0
    edge: int = 0

    def info_word(self):
        return (self.valid | (self.ring & 3) << 1 | (self.status & 0xF) << 4 | (self.code & 0xFF) << 8
                | (self.job_id & 0xFFFF) << 16)


@dataclass
class Engine:
    """Command-side model: ring arbitration, completion ring, interrupt and error record."""

    rings: list = field(default_factory=lambda: [Ring() for _ in range(NUM_RINGS)])
    cpl_base: int = 0
    cpl_size_log2: int = 0
    cpl_prod: int = 0
    cpl_cons: int = 0
    reserved: int = 0
    irq_status: int = 0
    irq_enable: int = 0
    error: ErrorRecord = field(default_factory=ErrorRecord)
    last_at_priority: dict = field(default_factory=dict)

    def cpl_slot_free(self):
        size = 1 << self.cpl_size_log2
        return self.cpl_size_log2 and (self.cpl_prod + self.reserved - self.cpl_cons) % size < size - 1

    def select(self):
        """Ring chosen by the next dispatch, or None."""
        if not self.cpl_slot_free():
            return None
        ready = [r for r in range(NUM_RINGS) if self.rings[r].has_work()]
        if not ready:
            return None
        top = max(self.rings[r].priority for r in ready)
        tied = [r for r in ready if self.rings[r].priority == top]
        last = self.last_at_priority.get(top, NUM_RINGS - 1)
        return min(tied, key=lambda r: (r - last - 1) % NUM_RINGS)

    def dispatch(self):
        ring = self.select()
        if ring is None:
            return None
        r = self.rings[ring]
        index = r.head
        r.head = (r.head + 1) % (1 << r.size_log2)
        self.reserved += 1
        self.last_at_priority[r.priority] = ring
        return ring, index

    def dispatch_all(self, memory):
        """Dispatch order and job predictions while every record is consumed at once."""
        order = []
        while True:
            picked = self.dispatch()
            if picked is None:
                return order
            ring, index = picked
            addr = self.rings[ring].slot_addr(index)
            fetch_error = memory.read_fails(addr, DESC_BYTES)
            desc = Descriptor.from_bytes(memory.read(addr, DESC_BYTES))
            result = run_job(memory, desc, ring, index, fetch_error)
            self.complete(result)
            self.cpl_cons = self.cpl_prod
            order.append(result)

    def complete(self, result, record_ok=True):
        """Account one completion record in dispatch order."""
        rec = result.record
        self.reserved -= 1
        if not record_ok:
            self.irq_status |= 1 << IRQ_CPL_WRITE_ERR
            return None
        slot = self.cpl_prod % (1 << self.cpl_size_log2)
        self.cpl_prod = (self.cpl_prod + 1) % (1 << self.cpl_size_log2)
        if result.desc is not None and result.desc.irq_en and rec.err != ERR_DESC_FETCH:
            self.irq_status |= 1 << IRQ_DONE
        if rec.status != STATUS_OK:
            self.irq_status |= 1 << IRQ_ERROR
            if rec.err == ERR_DESC_FETCH:
                self.irq_status |= 1 << IRQ_FETCH_ERR
            if not self.error.valid:
                self.error = ErrorRecord(1, rec.ring, rec.status, rec.err, rec.job_id,
                                         rec.ring_index, rec.node, rec.edge)
        return self.cpl_base + 64 * slot

    @property
    def irq(self):
        return int(bool(self.irq_status & self.irq_enable))


def predicted_counters(results):
    """Counters that are a function of the jobs; None where a job leaves the count open."""
    edges = rows = beats = index = 0
    exact = True
    for result in results:
        rows += result.record.rows_written
        if result.record.status != STATUS_OK:
            exact = False
            continue
        edges += result.edges
        beats += len(result.feature_lines)
        index += result.index_lines + result.weight_lines
    return {
        "EDGES": edges if exact else None,
        "ROWS": rows,
        "FEAT_BEATS": beats if exact else None,
        "PF_N": index if exact else None,
    }
