import struct
from dataclasses import dataclass, fields

OP_SUM, OP_WSUM, OP_MEAN, OP_MAX, OP_MIN, OP_SAMPLE = range(6)
IN_FP32, IN_BF16, IN_INT8 = range(3)
OUT_FP32, OUT_BF16, OUT_INT32 = range(3)

STATUS_OK, STATUS_INVALID, STATUS_ERROR, STATUS_ABORTED = range(4)

ERR_NONE = 0
ERR_DESC_FETCH = 1
ERR_DESC_CHECK = 2
ERR_ROWPTR_READ = 3
ERR_ROWPTR_BAD = 4
ERR_INDEX_READ = 5
ERR_WEIGHT_READ = 6
ERR_INDEX_RANGE = 7
ERR_FEAT_READ = 8
ERR_OUT_WRITE = 9
ERR_ABORT = 10

BAD_ROW_LEN = 0
BAD_OP = 1
BAD_IN_FMT = 2
BAD_OUT_FMT = 3
BAD_FEAT_ALIGN = 4
BAD_FEAT_FIT = 5
BAD_FEAT_STRIDE = 6
BAD_OUT_STRIDE = 7
BAD_OUT_ALIGN = 8
BAD_STREAM_ALIGN = 9
BAD_WFRAC = 10
BAD_RESERVED = 11
BAD_FANOUT = 12
BAD_EXT_RESERVED = 13
BAD_EXT_RING = 14
BAD_SAMPLE_OP = 15
BAD_BITS = 16

IN_ELEM = {IN_FP32: 4, IN_BF16: 2, IN_INT8: 1}
OUT_ELEM = {OUT_FP32: 4, OUT_BF16: 2, OUT_INT32: 4}

DESC_BYTES = 64
LINE = 64

# extension slot: word 0 is the mark and nothing else, word 1 holds sample, replace and K
EXT_MARK = 0x80070000
EXT_WORD1_RESERVED = 0xFFFF80FC
RESERVED0 = 0x00C80000
MAX_FANOUT = 64


def is_ext_mark(word0):
    """Word 0 of a slot carries the extension mark (bit 31 and op 7)."""
    return bool(word0 >> 31 & 1) and (word0 >> 16) & 7 == 7


@dataclass
class Descriptor:
    job_id: int = 0
    op: int = OP_SUM
    in_fmt: int = IN_FP32
    out_fmt: int = OUT_FP32
    relu: int = 0
    bypass: int = 1
    irq_en: int = 0
    invalidate: int = 0
    fence: int = 0
    int8_scale: int = 0x3F800000
    node_first: int = 0
    node_count: int = 0
    rowptr_base: int = 0
    row_len: int = 1
    wfrac: int = 0
    col_base: int = 0
    feat_stride: int = 0
    weight_base: int = 0
    out_stride: int = 0
    feat_base: int = 0
    feat_rows: int = 1
    feat_lines: int = 1
    out_base: int = 0
    reserved0: int = 0
    reserved5: int = 0
    reserved11: int = 0
    reserved15: int = 0
    ext: int = 0
    sample: int = 0
    replace: int = 0
    fanout: int = 0
    seed: int = 0
    ext_word0: int = EXT_MARK
    ext_reserved1: int = 0
    ext_reserved: tuple = (0,) * 12

    def words(self):
        if self.reserved0 & ~RESERVED0:
            raise ValueError(f"reserved0 {self.reserved0:#x} outside the reserved bits of word 0 "
                             f"({RESERVED0:#x}); bit 31 is ext")
        w = [0] * 16
        w[0] = ((self.job_id & 0xFFFF) | (self.op & 7) << 16 | (self.in_fmt & 3) << 20
                | (self.out_fmt & 3) << 24 | (self.relu & 1) << 26 | (self.bypass & 1) << 27
                | (self.irq_en & 1) << 28 | (self.invalidate & 1) << 29 | (self.fence & 1) << 30
                | (self.ext & 1) << 31 | self.reserved0)
        w[1] = self.int8_scale & 0xFFFFFFFF
        w[2] = self.node_first & 0xFFFFFFFF
        w[3] = self.node_count & 0xFFFFFFFF
        w[4] = self.rowptr_base & 0xFFFFFFFF
        w[5] = ((self.rowptr_base >> 32) & 0xFFFF | (self.row_len & 0x7FF) << 16
                | (self.reserved5 & 1) << 27 | (self.wfrac & 0xF) << 28)
        w[6] = self.col_base & 0xFFFFFFFF
        w[7] = (self.col_base >> 32) & 0xFFFF | (self.feat_stride & 0xFFFF) << 16
        w[8] = self.weight_base & 0xFFFFFFFF
        w[9] = (self.weight_base >> 32) & 0xFFFF | (self.out_stride & 0xFFFF) << 16
        w[10] = self.feat_base & 0xFFFFFFFF
        w[11] = (self.feat_base >> 32) & 0xFFFF | (self.reserved11 & 0xFFFF) << 16
        w[12] = self.feat_rows & 0xFFFFFFFF
        w[13] = self.feat_lines & 0xFFFFFFFF
        w[14] = self.out_base & 0xFFFFFFFF
        w[15] = (self.out_base >> 32) & 0xFFFF | (self.reserved15 & 0xFFFF) << 16
        return w

    def ext_words(self):
        w = [0] * 16
        w[0] = self.ext_word0 & 0xFFFFFFFF
        w[1] = ((self.sample & 1) | (self.replace & 1) << 1 | (self.fanout & 0x7F) << 8
                | self.ext_reserved1 & EXT_WORD1_RESERVED)
        w[2] = self.seed & 0xFFFFFFFF
        w[3] = (self.seed >> 32) & 0xFFFFFFFF
        w[4:] = [v & 0xFFFFFFFF for v in self.ext_reserved]
        return w

    def to_bytes(self):
        """64 bytes, or 128 (descriptor then extension slot) when ext is set."""
        data = struct.pack("<16I", *self.words())
        if self.ext:
            data += self.ext_bytes()
        return data

    def ext_bytes(self):
        return struct.pack("<16I", *self.ext_words())

    @property
    def sampled(self):
        return bool(self.ext and self.sample)

    @property
    def sample_job(self):
        """Op 5 with sampling on: the job writes each node's picked column indices."""
        return self.op == OP_SAMPLE and self.sampled

    @classmethod
    def from_pair(cls, first, second):
        return cls.from_bytes(bytes(first[:DESC_BYTES]) + bytes(second[:DESC_BYTES]))

    @classmethod
    def from_bytes(cls, data):
        """Parse one slot, or a pair when ext is set and 128 bytes are given."""
        w = struct.unpack("<16I", bytes(data[:DESC_BYTES]))
        extension = {}
        if w[0] >> 31 and len(data) >= 2 * DESC_BYTES:
            x = struct.unpack("<16I", bytes(data[DESC_BYTES:2 * DESC_BYTES]))
            extension = dict(sample=x[1] & 1, replace=(x[1] >> 1) & 1, fanout=(x[1] >> 8) & 0x7F,
                             seed=x[2] | x[3] << 32, ext_word0=x[0],
                             ext_reserved1=x[1] & EXT_WORD1_RESERVED, ext_reserved=tuple(x[4:]))
        return cls(
            ext=w[0] >> 31,
            **extension,
            job_id=w[0] & 0xFFFF,
            op=(w[0] >> 16) & 7,
            in_fmt=(w[0] >> 20) & 3,
            out_fmt=(w[0] >> 24) & 3,
            relu=(w[0] >> 26) & 1,
            bypass=(w[0] >> 27) & 1,
            irq_en=(w[0] >> 28) & 1,
            invalidate=(w[0] >> 29) & 1,
            fence=(w[0] >> 30) & 1,
            reserved0=w[0] & RESERVED0,
            int8_scale=w[1],
            node_first=w[2],
            node_count=w[3],
            rowptr_base=w[4] | (w[5] & 0xFFFF) << 32,
            row_len=(w[5] >> 16) & 0x7FF,
            reserved5=(w[5] >> 27) & 1,
            wfrac=(w[5] >> 28) & 0xF,
            col_base=w[6] | (w[7] & 0xFFFF) << 32,
            feat_stride=w[7] >> 16,
            weight_base=w[8] | (w[9] & 0xFFFF) << 32,
            out_stride=w[9] >> 16,
            feat_base=w[10] | (w[11] & 0xFFFF) << 32,
            reserved11=w[11] >> 16,
            feat_rows=w[12],
            feat_lines=w[13],
            out_base=w[14] | (w[15] & 0xFFFF) << 32,
            reserved15=w[15] >> 16,
        )

    def copy(self, **changes):
        values = {f.name: getattr(self, f.name) for f in fields(self)}
        values.update(changes)
        return Descriptor(**values)

    @property
    def elem(self):
        return IN_ELEM.get(self.in_fmt, 0)

    @property
    def out_elem(self):
        return OUT_ELEM.get(self.out_fmt, 0)

    @property
    def row_bytes(self):
        return self.row_len * self.elem

    @property
    def out_row_bytes(self):
        return self.row_len * self.out_elem


def ext_check(d, ring_entries=None):
    """Bits of the check that come from ext and the extension slot. In a ring of two entries
    the extension is never read, so only BAD_EXT_RING can be set."""
    if not d.ext:
        return 0
    if ring_entries == 2:
        return 1 << BAD_EXT_RING
    bad = 0
    if d.sample and not 1 <= d.fanout <= MAX_FANOUT:
        bad |= 1 << BAD_FANOUT
    if d.ext_word0 != EXT_MARK or d.ext_reserved1 & EXT_WORD1_RESERVED or any(d.ext_reserved):
        bad |= 1 << BAD_EXT_RESERVED
    return bad


def check(d, ring_entries=None):
    """Descriptor check; returns the bad mask (0 when the descriptor is accepted).
    ring_entries is the size of the ring the descriptor came from."""
    bad = ext_check(d, ring_entries)
    # a ring of two entries never reads the extension, so sample counts as 0 there
    sample_job = d.op == OP_SAMPLE and d.ext and d.sample and ring_entries != 2
    if not 1 <= d.row_len <= 1024:
        bad |= 1 << BAD_ROW_LEN
    if d.op > OP_SAMPLE or (d.op == OP_SAMPLE and not sample_job):
        bad |= 1 << BAD_OP
    if d.in_fmt > IN_INT8:
        bad |= 1 << BAD_IN_FMT
    int32_ok = (d.in_fmt == IN_INT8 and d.op in (OP_SUM, OP_WSUM, OP_MAX, OP_MIN)) or sample_job
    if d.out_fmt > OUT_INT32 or (d.out_fmt == OUT_INT32 and not int32_ok):
        bad |= 1 << BAD_OUT_FMT
    if sample_job and (d.row_len != d.fanout or d.out_fmt != OUT_INT32):
        bad |= 1 << BAD_SAMPLE_OP
    if d.feat_base % LINE:
        bad |= 1 << BAD_FEAT_ALIGN
    if d.elem:
        if (d.feat_rows < 1 or (d.feat_rows - 1) * d.feat_stride + d.row_bytes > d.feat_lines * LINE
                or d.feat_base + LINE * d.feat_lines > 1 << 48):
            bad |= 1 << BAD_FEAT_FIT
        if d.feat_stride % d.elem or d.feat_stride < d.row_bytes:
            bad |= 1 << BAD_FEAT_STRIDE
    if d.out_elem:
        if d.out_stride % d.out_elem or d.out_stride < d.out_row_bytes:
            bad |= 1 << BAD_OUT_STRIDE
        if d.out_base % d.out_elem:
            bad |= 1 << BAD_OUT_ALIGN
    if d.rowptr_base % 4 or d.col_base % 4 or (d.op == OP_WSUM and d.weight_base % 4):
        bad |= 1 << BAD_STREAM_ALIGN
    if d.wfrac and not (d.in_fmt == IN_INT8 and d.op == OP_WSUM):
        bad |= 1 << BAD_WFRAC
    if d.reserved0 & RESERVED0 or d.reserved5 or d.reserved11 or d.reserved15:
        bad |= 1 << BAD_RESERVED
    return bad
