"""Sampling rule of sampled jobs, written from the specification."""

MASK32 = 0xFFFFFFFF
ROTATIONS = (13, 15, 26, 6, 17, 29, 16, 24)
PARITY = 0x1BD11BDA


def rotl32(x, r):
    return ((x << r) | (x >> (32 - r))) & MASK32


def threefry2x32_20(k0, k1, c0, c1):
    """One Threefry-2x32 block of 20 rounds, as (word 0, word 1)."""
    ks = (k0, k1, PARITY ^ k0 ^ k1)
    x0 = (c0 + ks[0]) & MASK32
    x1 = (c1 + ks[1]) & MASK32
    for r in range(20):
        x0 = (x0 + x1) & MASK32
        x1 = rotl32(x1, ROTATIONS[r % 8])
        x1 ^= x0
        if r % 4 == 3:
            s = (r + 1) // 4
            x0 = (x0 + ks[s % 3]) & MASK32
            x1 = (x1 + ks[(s + 1) % 3] + s) & MASK32
    return x0, x1


def words(seed, node, count):
    """u_0 .. u_{count-1} of a node."""
    k0, k1 = seed & MASK32, seed >> 32
    out = []
    for c0 in range((count + 1) // 2):
        out.extend(threefry2x32_20(k0, k1, c0, node & MASK32))
    return out[:count]


def sampled_degree(degree, fanout, replace):
    if degree == 0:
        return 0
    return fanout if replace else min(degree, fanout)


def picks(seed, node, degree, fanout, replace):
    """Positions p_0 .. p_{d'-1} of a node, and the number of Floyd replacements."""
    if degree == 0:
        return [], 0
    if not replace and degree <= fanout:
        return list(range(degree)), 0
    u = words(seed, node, fanout)
    if replace:
        return [(u[i] * degree) >> 32 for i in range(fanout)], 0
    out = []
    replaced = 0
    for i in range(fanout):
        j = degree - fanout + i
        t = (u[i] * (j + 1)) >> 32
        if t in out:
            out.append(j)
            replaced += 1
        else:
            out.append(t)
    return out, replaced
