from dataclasses import dataclass, field

from .desc import DESC_BYTES, ERR_DESC_FETCH, STATUS_OK, Descriptor, is_ext_mark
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

    @property
    def entries(self):
        return 1 << self.size_log2

    def has_work(self):
        return self.enable and self.size_log2 and self.head != self.tail

    def posted(self):
        return (self.tail - self.head) % self.entries

    def slot_addr(self, index):
        return self.base + DESC_BYTES * (index % (1 << self.size_log2))


@dataclass
class Fetch:
    """What the command processor finds at RING_HEAD: a job (one slot, or two for a pair) or
    an extension slot consumed without a record."""
    ring: int
    index: int
    slots: int = 1
    reads: list = field(default_factory=list)  # slot addresses read on the descriptor port
    mark: bool = False
    fetch_error: int = 0                       # 1: first line failed, 2: second line of a pair
    desc: Descriptor = None
    ring_entries: int = 0


def head_slots(memory, ring):
    """Slots that must be posted before the ring's head can be dispatched: 2 for the
    descriptor of a pair, else 1 (a failed read shows no ext bit, and in a ring of two
    entries a pair fails the check with one slot)."""
    addr = ring.slot_addr(ring.head)
    if memory is None or memory.read_fails(addr, DESC_BYTES):
        return 1
    word0 = memory.u32(addr)
    if word0 >> 31 and not is_ext_mark(word0) and ring.entries > 2:
        return 2
    return 1


def fetch_slot(memory, ring_number, ring):
    """Read the descriptor at RING_HEAD as the command processor does."""
    index = ring.head
    addr = ring.slot_addr(index)
    fetch = Fetch(ring_number, index, 1, [addr], ring_entries=ring.entries)
    if memory is None:
        return fetch
    if memory.read_fails(addr, DESC_BYTES):
        fetch.fetch_error = 1
        return fetch
    data = memory.read(addr, DESC_BYTES)
    if is_ext_mark(memory.u32(addr)):
        fetch.mark = True
        return fetch
    fetch.desc = Descriptor.from_bytes(data)
    if fetch.desc.ext and ring.entries > 2:
        second = ring.slot_addr(index + 1)
        fetch.slots = 2
        fetch.reads.append(second)
        if memory.read_fails(second, DESC_BYTES):
            fetch.fetch_error = 2
            return fetch
        fetch.desc = Descriptor.from_pair(data, memory.read(second, DESC_BYTES))
    return fetch


def run_fetch(memory, fetch, grouping="own"):
    """Predict the job of a fetch (None for an extension slot consumed silently)."""
    if fetch.mark:
        return None
    desc = fetch.desc if fetch.desc is not None else Descriptor()
    result = run_job(memory, desc, fetch.ring, fetch.index, bool(fetch.fetch_error), grouping,
                     fetch.ring_entries)
    result.slot_reads = list(fetch.reads)
    return result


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
    # descriptor memory; without it every slot is taken as a descriptor without ext
    memory: object = None

    def eligible(self, ring):
        r = self.rings[ring]
        return r.has_work() and r.posted() >= head_slots(self.memory, r)

    def cpl_slot_free(self):
        size = 1 << self.cpl_size_log2
        return self.cpl_size_log2 and (self.cpl_prod + self.reserved - self.cpl_cons) % size < size - 1

    def select(self):
        """Ring chosen by the next dispatch, or None."""
        if not self.cpl_slot_free():
            return None
        ready = [r for r in range(NUM_RINGS) if self.eligible(r)]
        if not ready:
            return None
        top = max(self.rings[r].priority for r in ready)
        tied = [r for r in ready if self.rings[r].priority == top]
        last = self.last_at_priority.get(top, NUM_RINGS - 1)
        return min(tied, key=lambda r: (r - last - 1) % NUM_RINGS)

    def marked_head(self):
        """Fetch of a marked slot at RING_HEAD of an enabled ring, consumed at once, or None.
        It takes no turn of the arbiter and no completion slot, since when it happens
        relative to other dispatches is free."""
        if self.memory is None:
            return None
        for number, r in enumerate(self.rings):
            if not r.has_work():
                continue
            addr = r.slot_addr(r.head)
            if self.memory.read_fails(addr, DESC_BYTES) or not is_ext_mark(self.memory.u32(addr)):
                continue
            fetch = Fetch(number, r.head, 1, [addr], mark=True, ring_entries=r.entries)
            r.head = (r.head + 1) % r.entries
            return fetch
        return None

    def step(self):
        """The next marked slot consumed, or the Fetch of the ring that the arbiter chooses,
        or None."""
        mark = self.marked_head()
        if mark is not None:
            return mark
        ring = self.select()
        if ring is None:
            return None
        r = self.rings[ring]
        fetch = fetch_slot(self.memory, ring, r)
        r.head = (r.head + fetch.slots) % r.entries
        self.reserved += 1
        self.last_at_priority[r.priority] = ring
        return fetch

    def dispatch(self):
        """(ring, index) of the next job, extension slots at the head consumed on the way."""
        while True:
            fetch = self.step()
            if fetch is None:
                return None
            if not fetch.mark:
                return fetch.ring, fetch.index

    def dispatch_all(self, memory=None, marks=None):
        """Dispatch order and job predictions while every record is consumed at once.
        Extension slots consumed silently are appended to marks as (ring, index)."""
        if memory is not None:
            self.memory = memory
        order = []
        while True:
            fetch = self.step()
            if fetch is None:
                return order
            if fetch.mark:
                if marks is not None:
                    marks.append((fetch.ring, fetch.index))
                continue
            result = run_fetch(self.memory, fetch)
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
    """Counters that are a function of the jobs; None where a job leaves the count open.
    The pick counts hold for failing jobs too, but not for an aborted job, which the model
    does not predict, so a test leaves them out when a job was aborted. PICK_HIT, PICK_MISS
    and PICK_MERGE are timing counts and always None (see pick_identities)."""
    edges = rows = beats = index = picks = replace = lookups = 0
    exact = True
    for result in results:
        rows += result.record.rows_written
        picks += result.pick_count
        replace += result.pick_replacements
        lookups += result.pick_lookups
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
        "PICKS": picks,
        "PICK_REPLACE": replace,
        "PICK_LOOKUP": lookups,
        "PICK_HIT": None,
        "PICK_MISS": None,
        "PICK_MERGE": None,
    }


def pick_identities(counters, pick_reads=None):
    """Failed identities of the pick timing counts: hits + misses + merges = lookups, and
    misses = pick-line reads on the descriptor port when pick_reads is given."""
    c = counters
    failed = []
    if c["PICK_HIT"] + c["PICK_MISS"] + c["PICK_MERGE"] != c["PICK_LOOKUP"]:
        failed.append(f"PICK_HIT + PICK_MISS + PICK_MERGE = {c['PICK_HIT']} + {c['PICK_MISS']} + "
                      f"{c['PICK_MERGE']}, PICK_LOOKUP {c['PICK_LOOKUP']}")
    if pick_reads is not None and c["PICK_MISS"] != pick_reads:
        failed.append(f"PICK_MISS {c['PICK_MISS']}, pick-line reads {pick_reads}")
    return failed
