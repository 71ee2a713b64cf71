from abx_model.desc import LINE


def move_streams(env, desc, col_offset, weight_offset):
    """Copy a placed job's column-index and weight arrays to fresh lines, starting at the
    given byte offsets within a 64-byte line, and return the descriptor that names them."""
    final = env.memory.u32(desc.rowptr_base + 4 * (desc.node_first + desc.node_count))
    nbytes = 4 * max(final, 1)
    moved = {}
    for name, offset in (("col_base", col_offset), ("weight_base", weight_offset)):
        old = getattr(desc, name)
        base = env.alloc.take(nbytes + 2 * LINE, LINE) + offset
        env.memory.write(base, env.memory.read(old, nbytes))
        env.streams.append((base // LINE * LINE, (base + nbytes + LINE - 1) // LINE * LINE))
        moved[name] = base
    return desc.copy(**moved)

