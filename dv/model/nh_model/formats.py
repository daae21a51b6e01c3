"""Encodings, table descriptors and row formats."""

from dataclasses import dataclass
from enum import IntEnum

from . import fp

ADDR_LIMIT = 1 << 48
SECTOR_BYTES = 64
NUM_QUEUES = 8
NUM_TABLES = 64
MAX_BAG_LEN = 0xFFFF


class Fmt(IntEnum):
    FP32 = 0
    FP16 = 1
    BF16 = 2
    INT8 = 3
    INT4 = 4
    FP8_E4M3 = 5
    FP8_E5M2 = 6


class Pool(IntEnum):
    SUM = 0
    WSUM = 1
    MEAN = 2
    MAX = 3


class OutFmt(IntEnum):
    FP32 = 0
    BF16 = 1
    FP16 = 2


class Opcode(IntEnum):
    JOB = 1
    INV_RANGE = 2
    INV_ALL = 3
    PREFETCH = 4
    UPDATE = 5


class Status(IntEnum):
    OK = 0
    ERROR = 1
    REJECTED = 2
    ABORTED = 3


# The interface specification names the reasons but not their numbers. The
# numbers are those of the shared package, which is also what the counters of
# ERR_COUNT are indexed by.
class Reason(IntEnum):
    NONE = 0
    RING_READ = 1
    RING_TIMEOUT = 2
    BAD_FIELD = 3
    TABLE_INVALID = 4
    TABLE_ECC = 5
    CSR_READ = 6
    CSR_TIMEOUT = 7
    CSR_ECC = 8
    OFFSET_ORDER = 9
    OFFSET_RANGE = 10
    BAG_TOO_LONG = 11
    NO_WEIGHTS = 12
    INDEX_OOR = 13
    INDEX_SKIPPED = 14
    ROW_SLVERR = 15
    ROW_DECERR = 16
    ROW_TIMEOUT = 17
    ROB_ECC = 18
    ACC_ECC = 19
    CACHE_TAG_ECC = 20
    CACHE_DATA_ECC = 21
    LRU_ECC = 22
    OUT_WRITE = 23
    OUT_TIMEOUT = 24
    CPL_WRITE = 25
    ABORTED = 26
    LATE_RESPONSE = 27
    META_ECC = 28
    ERRLOG_ECC = 29
    ROWS_BAD = 30
    TABLE_BAD = 31


class Ram(IntEnum):
    DESC = 0
    ERRLOG = 1
    CSRBUF = 2
    TAG = 3
    LRU = 4
    DATA = 5
    ROB = 6
    ACC = 7
    META = 8
    UPD = 9


ROW_ERROR_REASONS = (Reason.ROW_SLVERR, Reason.ROW_DECERR, Reason.ROW_TIMEOUT)


def ceil4(value):
    return (value + 3) & ~3


def row_bytes(fmt, dim):
    fmt = Fmt(fmt)
    if fmt == Fmt.FP32:
        return 4 * dim
    if fmt in (Fmt.FP16, Fmt.BF16):
        return 2 * dim
    if fmt == Fmt.INT8:
        return ceil4(dim) + 8
    if fmt in (Fmt.FP8_E4M3, Fmt.FP8_E5M2):
        return dim
    return ceil4(dim // 2) + 8


def out_elem_bytes(out_fmt):
    return 4 if OutFmt(out_fmt) == OutFmt.FP32 else 2


def sectors(address, length):
    """Sector numbers (byte address / 64) that [address, address + length) touches."""
    first = address // SECTOR_BYTES
    last = (address + length - 1) // SECTOR_BYTES
    return list(range(first, last + 1))


@dataclass
class TableDesc:
    base: int = 0
    last_row: int = 0
    stride: int = 0
    dim: int = 4
    fmt: int = 0

    @property
    def row_size(self):
        return row_bytes(self.fmt, self.dim) if self.fmt in Fmt._value2member_map_ else 0

    def is_valid(self):
        if self.fmt not in Fmt._value2member_map_:
            return False
        if not (4 <= self.dim <= 512 and self.dim % 4 == 0):
            return False
        if self.base % 4 or self.stride % 4:
            return False
        if self.stride < self.row_size:
            return False
        return self.base + self.last_row * self.stride + self.row_size <= ADDR_LIMIT

    def row_address(self, index):
        return self.base + index * self.stride

    # Staging register images
    def reg_words(self):
        cfg = (self.stride & 0xFFFF) | ((self.dim & 0x3FF) << 16) | ((self.fmt & 0x7) << 28)
        return {
            "TD_BASE_LO": self.base & 0xFFFFFFFF,
            "TD_BASE_HI": (self.base >> 32) & 0xFFFF,
            "TD_LAST_ROW": self.last_row & 0xFFFFFFFF,
            "TD_CFG": cfg,
        }

    @classmethod
    def from_reg_words(cls, base_lo, base_hi, last_row, cfg):
        return cls(
            base=(base_lo & 0xFFFFFFFF) | ((base_hi & 0xFFFF) << 32),
            last_row=last_row & 0xFFFFFFFF,
            stride=cfg & 0xFFFF,
            dim=(cfg >> 16) & 0x3FF,
            fmt=(cfg >> 28) & 0x7,
        )


def decode_row(fmt, dim, data):
    """FP32 bit patterns of the D elements of one row."""
    fmt = Fmt(fmt)
    if fmt == Fmt.FP32:
        return [fp.canonical(int.from_bytes(data[4 * k:4 * k + 4], "little")) for k in range(dim)]
    if fmt == Fmt.FP16:
        return [fp.widen_fp16(int.from_bytes(data[2 * k:2 * k + 2], "little")) for k in range(dim)]
    if fmt == Fmt.BF16:
        return [fp.widen_bf16(int.from_bytes(data[2 * k:2 * k + 2], "little")) for k in range(dim)]
    if fmt == Fmt.FP8_E4M3:
        return [fp.widen_e4m3(code) for code in data[:dim]]
    if fmt == Fmt.FP8_E5M2:
        return [fp.widen_e5m2(code) for code in data[:dim]]

    if fmt == Fmt.INT8:
        values = list(data[:dim])
        tail = ceil4(dim)
    else:
        values = [(data[k // 2] >> (4 * (k % 2))) & 0xF for k in range(dim)]
        tail = ceil4(dim // 2)
    scale = int.from_bytes(data[tail:tail + 4], "little")
    bias = int.from_bytes(data[tail + 4:tail + 8], "little")
    return [fp.fma(scale, fp.f32_bits(q), bias) for q in values]


FP8_CLASSES = {
    Fmt.FP8_E4M3: ("zero", "subnormal", "normal", "largest", "nan"),
    Fmt.FP8_E5M2: ("zero", "subnormal", "normal", "largest", "nan", "infinity"),
}


def fp8_class(fmt, code):
    """Class of an FP8 code, one of FP8_CLASSES[fmt]."""
    magnitude = code & 0x7F
    man_bits = 3 if Fmt(fmt) == Fmt.FP8_E4M3 else 2
    largest = 0x7E if man_bits == 3 else 0x7B
    if magnitude == 0:
        return "zero"
    if magnitude >> man_bits == 0:
        return "subnormal"
    if magnitude == largest:
        return "largest"
    if magnitude < largest:
        return "normal"
    if man_bits == 2 and magnitude == 0x7C:
        return "infinity"
    return "nan"


def encode_output(out_fmt, values):
    """Bytes of one output row from FP32 bit patterns."""
    out_fmt = OutFmt(out_fmt)
    if out_fmt == OutFmt.FP32:
        return b"".join(fp.canonical(v).to_bytes(4, "little") for v in values)
    narrow = fp.narrow_bf16 if out_fmt == OutFmt.BF16 else fp.narrow_fp16
    return b"".join(narrow(v).to_bytes(2, "little") for v in values)


def poison_row(out_fmt, dim):
    out_fmt = OutFmt(out_fmt)
    if out_fmt == OutFmt.FP32:
        return fp.QNAN32.to_bytes(4, "little") * dim
    word = fp.QNAN_BF16 if out_fmt == OutFmt.BF16 else fp.QNAN16
    return word.to_bytes(2, "little") * dim
