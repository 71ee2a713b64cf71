from dataclasses import dataclass, field

from .desc import LINE

PAGE = 4096
MAX_BEATS = 16


@dataclass
class Burst:
    addr: int
    beats: list = field(default_factory=list)  # per line: (data bytes, strobe mask)
    nodes: set = field(default_factory=set)

    @property
    def lines(self):
        return [self.addr + LINE * i for i in range(len(self.beats))]


def bursts_of(result):
    """Write bursts of one job: lines of consecutive rows combined with byte strobes,
    consecutive lines combined into bursts that stop at 4 KB, at a gap and at the job end."""
    bursts = []
    current = None
    line_addr, line_data, line_strobe, line_nodes = None, None, 0, set()

    def close_line():
        nonlocal current
        if line_addr is None:
            return
        starts_new = (current is None or line_addr != current.addr + LINE * len(current.beats)
                      or line_addr % PAGE == 0 or len(current.beats) == MAX_BEATS)
        if starts_new:
            current = Burst(line_addr)
            bursts.append(current)
        current.beats.append((bytes(line_data), line_strobe))
        current.nodes |= line_nodes

    for node in result.row_order:
        payload = result.rows[node]
        addr = result.row_address(node)
        offset = 0
        while offset < len(payload):
            a = addr + offset
            la = a // LINE * LINE
            take = min(len(payload) - offset, la + LINE - a)
            if la != line_addr:
                close_line()
                line_addr, line_data, line_strobe, line_nodes = la, bytearray(LINE), 0, set()
            line_data[a - la:a - la + take] = payload[offset:offset + take]
            line_strobe |= ((1 << take) - 1) << (a - la)
            line_nodes.add(node)
            offset += take
    close_line()
    return bursts


def row_lines(result, node):
    addr = result.row_address(node)
    return set(range(addr // LINE * LINE, addr + len(result.rows[node]), LINE))


def resolve_write_faults(result, fault_lines):
    """Record fields when the bursts touching fault_lines are answered SLVERR: the first
    node in CSR order with a row in a failing burst, or None when no burst fails."""
    for burst in bursts_of(result):
        if any(line in fault_lines for line in burst.lines):
            return min(burst.nodes)
    return None


def rows_in_okay_bursts(result, okay_lines):
    """Rows whose every line was written by a burst answered OKAY (okay_lines from a monitor)."""
    return sum(1 for node in result.row_order if row_lines(result, node) <= okay_lines)
