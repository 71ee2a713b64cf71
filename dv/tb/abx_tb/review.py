class HeldLines(list):
    """Pending list of a read port that answers chosen lines a set number of cycles after
    their AR; the memory image still decides OKAY or SLVERR."""

    def __init__(self, port, delays):
        super().__init__(port.pending)
        self.cycles = port.cycles
        self.delays = dict(delays)
        self.held = []

    def append(self, entry):
        due, accepted, rid, addr, beats, size = entry
        if addr in self.delays:
            due = accepted + self.delays[addr]
            self.held.append({"addr": addr, "accepted": accepted, "due": due})
        super().append((due, accepted, rid, addr, beats, size))


def hold_lines(ports, delays):
    """Give every port a pending list that delays the given line addresses; returns the lists."""
    held = []
    for port in ports:
        port.pending = HeldLines(port, delays)
        held.append(port.pending)
    return held


def bytes_written(written, low, high):
    """Addresses in [low, high) that the write monitor saw with a strobe set."""
    return sorted(a for a, n in written.items() if n and low <= a < high)


def in_flight_peak(history, lines, latency):
    """Most of the given lines outstanding at once on a port with a fixed read latency."""
    starts = sorted(cycle for cycle, addr, _ in history if addr in lines)
    peak = 0
    first = 0
    for i, cycle in enumerate(starts):
        while starts[first] <= cycle - latency:
            first += 1
        peak = max(peak, i - first + 1)
    return peak


def read_before(history, lines, mark, shared=()):
    """Lines requested ahead of the first AR of mark, in AR order. A line in shared is also
    read for another stream, so its first read is not counted."""
    early = []
    spare = set(shared)
    for _, addr, _ in history:
        if addr == mark:
            return early
        if addr in spare:
            spare.discard(addr)
        elif addr in lines:
            early.append(addr)
    return None
