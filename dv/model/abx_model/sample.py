from dataclasses import dataclass, field

MASK32 = 0xFFFFFFFF
ROTATIONS = (13, 15, 26, 6, 17, 29, 16, 24)
PARITY = 0x1BD11BDA
ROUNDS = 20


def rotl32(x, r):
    return ((x << r) | (x >> (32 - r))) & MASK32


def threefry2x32(seed, c0, c1):
    """One Threefry-2x32-20 block: key k0 = seed[31:0], k1 = seed[63:32], counter (c0, c1).
    Returns (word 0, word 1)."""
    k0, k1 = seed & MASK32, (seed >> 32) & MASK32
    ks = (k0, k1, PARITY ^ k0 ^ k1)
    x0 = (c0 + ks[0]) & MASK32
    x1 = (c1 + ks[1]) & MASK32
    for r in range(ROUNDS):
        x0 = (x0 + x1) & MASK32
        x1 = rotl32(x1, ROTATIONS[r % 8]) ^ x0
        if r % 4 == 3:
            s = (r + 1) // 4
            x0 = (x0 + ks[s % 3]) & MASK32
            x1 = (x1 + ks[(s + 1) % 3] + s) & MASK32
    return x0, x1


def uniforms(seed, node, count):
    """u_0 .. u_{count-1} of node n: block (i // 2, n), word 0 for even i, word 1 for odd."""
    words = []
    for c0 in range((count + 1) // 2):
        words.extend(threefry2x32(seed, c0, node & MASK32))
    return words[:count]


@dataclass
class NodePicks:
    positions: list = field(default_factory=list)  # p_i relative to the edge base, pick order
    replacements: int = 0                            # Floyd candidates already picked
    generated: bool = False                          # generator output used

    @property
    def degree(self):
        """d', the node's degree downstream of the walker."""
        return len(self.positions)


def sampled_degree(degree, fanout, replace):
    if degree == 0:
        return 0
    return fanout if replace else min(degree, fanout)


def node_picks(seed, node, degree, fanout, replace):
    """The picks of one node of a sampled job, in pick order."""
    if degree == 0:
        return NodePicks()
    if not replace and degree <= fanout:
        return NodePicks(list(range(degree)))
    u = uniforms(seed, node, fanout)
    if replace:
        return NodePicks([(u[i] * degree) >> 32 for i in range(fanout)], 0, True)
    picks = NodePicks(generated=True)
    chosen = set()
    for i in range(fanout):
        j = degree - fanout + i
        t = (u[i] * (j + 1)) >> 32
        if t in chosen:
            t = j
            picks.replacements += 1
        chosen.add(t)
        picks.positions.append(t)
    return picks
