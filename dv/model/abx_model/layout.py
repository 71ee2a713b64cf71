import numpy as np

from .desc import IN_ELEM, LINE, OUT_ELEM


class Allocator:
    def __init__(self, base, size):
        self.next = base
        self.end = base + size

    def take(self, nbytes, align=LINE):
        addr = (self.next + align - 1) // align * align
        if addr + nbytes > self.end:
            raise MemoryError("test memory exhausted")
        self.next = addr + nbytes
        return addr


def encode_rows(codes, in_fmt, row_len, stride):
    """Feature table bytes: row i at i * stride, element codes little-endian."""
    codes = np.asarray(codes)
    rows = codes.shape[0]
    dtype = {4: "<u4", 2: "<u2", 1: "u1"}[IN_ELEM[in_fmt]]
    table = bytearray(rows * stride)
    for i in range(rows):
        raw = codes[i, :row_len].astype(np.int64) & ((1 << (8 * IN_ELEM[in_fmt])) - 1)
        table[i * stride:i * stride + row_len * IN_ELEM[in_fmt]] = raw.astype(dtype).tobytes()
    return table


def place_job(mem, alloc, indptr, indices, codes, desc, weights=None, table_pad_lines=0,
              feat_offset_lines=0, out_gap=0, node_count=None):
    """Write one job's arrays into mem and fill the descriptor's addresses and sizes.

    codes is the feature table as element codes (rows x row_len); desc carries the op,
    formats, node range, row length and strides (0 stride means packed)."""
    elem = IN_ELEM[desc.in_fmt]
    row_bytes = desc.row_len * elem
    stride = desc.feat_stride or row_bytes
    rows = codes.shape[0]
    table = encode_rows(codes, desc.in_fmt, desc.row_len, stride)
    lines = ((rows - 1) * stride + row_bytes + LINE - 1) // LINE + table_pad_lines
    feat_base = alloc.take((lines + feat_offset_lines) * LINE) + feat_offset_lines * LINE
    mem.write(feat_base, bytes(table))

    indptr = np.asarray(indptr, np.uint32)
    rowptr_base = alloc.take(4 * len(indptr) + 4, 4)
    mem.write(rowptr_base, indptr.astype("<u4").tobytes())
    col_base = alloc.take(4 * max(len(indices), 1) + 4, 4)
    mem.write(col_base, np.asarray(indices, np.uint32).astype("<u4").tobytes())
    weight_base = 0
    if weights is not None:
        weight_base = alloc.take(4 * max(len(weights), 1) + 4, 4)
        mem.write(weight_base, np.asarray(weights, np.uint32).astype("<u4").tobytes())

    out_elem = OUT_ELEM[desc.out_fmt]
    out_stride = desc.out_stride or desc.row_len * out_elem + out_gap
    nodes = len(indptr) - 1
    out_base = alloc.take(out_stride * nodes + LINE, out_elem)
    return desc.copy(feat_base=feat_base, feat_stride=stride, feat_rows=rows, feat_lines=lines,
                     rowptr_base=rowptr_base, col_base=col_base, weight_base=weight_base,
                     out_base=out_base, out_stride=out_stride,
                     node_count=nodes - desc.node_first if node_count is None else node_count)

