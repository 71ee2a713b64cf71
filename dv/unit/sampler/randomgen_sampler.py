"""Floyd and with-replacement sampling on randomgen's ThreeFry, apart from sample_ref."""

import numpy as np
from randomgen import ThreeFry


def generator(seed, node, block):
    """randomgen steps the counter before each block, so it starts one below."""
    counter = ((node << 32) | block) - 1
    return ThreeFry(key=seed, counter=counter % (1 << 64), number=2, width=32)


def raw_words(seed, node, count):
    blocks = (count + 1) // 2
    raw = generator(seed, node, 0).random_raw(2 * blocks)
    return np.asarray(raw, dtype=np.uint64)[:count]


def scaled(u, m):
    return int((int(u) * int(m)) >> 32)


def sample(seed, node, degree, fanout, replace):
    """(positions, Floyd replacements) of one node."""
    if degree == 0:
        return [], 0
    if replace:
        u = raw_words(seed, node, fanout)
        return [scaled(x, degree) for x in u], 0
    if degree <= fanout:
        return list(range(degree)), 0
    u = raw_words(seed, node, fanout)
    chosen = set()
    order = []
    repeats = 0
    for i, j in enumerate(range(degree - fanout, degree)):
        candidate = scaled(u[i], j + 1)
        if candidate in chosen:
            candidate = j
            repeats += 1
        chosen.add(candidate)
        order.append(candidate)
    return order, repeats
