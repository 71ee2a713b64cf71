# packed structs of abx_pkg, most significant field first
JOB_CTX = [
    ("job_id", 16), ("ring", 2), ("ring_index", 16), ("cpl_index", 16), ("op", 3),
    ("in_fmt", 2), ("out_fmt", 2), ("relu", 1), ("bypass", 1), ("irq_en", 1),
    ("int8_scale", 32), ("wfrac", 4), ("node_first", 32), ("node_count", 32),
    ("rowptr_base", 48), ("col_base", 48), ("weight_base", 48), ("feat_base", 48),
    ("feat_rows", 32), ("feat_stride", 16), ("row_len", 11), ("row_bytes", 13),
    ("elem_shift", 2), ("chunks", 5), ("row_slot", 6), ("rows_per_group", 4),
    ("partials", 4), ("out_base", 48), ("out_stride", 16), ("out_row_bytes", 13),
    ("sampled", 1), ("replace", 1), ("fanout", 7), ("seed", 64),
    ("invalid", 1), ("bad", 16), ("fetch_error", 1),
]
CPL_DONE = [
    ("tag", 2), ("record_ok", 1), ("status", 4), ("err", 8), ("err_node", 32),
    ("err_edge", 32), ("rows_written", 32),
]
DESC_REQ = [("addr", 48), ("dest", 8)]


def width(layout):
    return sum(w for _, w in layout)


def pack(layout, fields):
    """A missing field packs as zero, and every value is cut to its width."""
    value = 0
    for name, w in layout:
        value = (value << w) | (fields.get(name, 0) & ((1 << w) - 1))
    return value


def unpack(layout, value):
    out = {}
    shift = width(layout)
    for name, w in layout:
        shift -= w
        out[name] = (value >> shift) & ((1 << w) - 1)
    return out
