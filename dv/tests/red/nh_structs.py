"""Bit layouts of the nh_pkg records that the reducer and finisher benches drive and read."""

# Package widths
LANES = 32
FP_W = 32
WINDOW_SLOTS = 8
NUM_JOB_SLOTS = 4
RAM_ACC = 7

# Error reasons used by the benches
ERR_NONE = 0
ERR_INDEX_OOR = 13
ERR_ROW_SLVERR = 15
ERR_ROB_ECC = 18
ERR_ACC_ECC = 19
ERR_ABORTED = 26

POOL_SUM, POOL_WSUM, POOL_MEAN, POOL_MAX = range(4)
OUT_FP32, OUT_BF16, OUT_FP16 = range(3)


class Record:
    """A packed struct, fields most significant first as in the package."""

    def __init__(self, name, fields):
        self.name = name
        self.fields = fields
        self.width = sum(width for _, width in fields)

    def pack(self, **values):
        unknown = set(values) - {name for name, _ in self.fields}
        if unknown:
            raise KeyError(f"{self.name} has no field {sorted(unknown)}")
        word = 0
        for name, width in self.fields:
            value = values.get(name, 0)
            if isinstance(value, (list, tuple)):
                value = pack_lanes(value, width // len(value))
            if value < 0 or value >= 1 << width:
                raise ValueError(f"{self.name}.{name} = {value} does not fit {width} bits")
            word = (word << width) | value
        return word

    def unpack(self, word):
        values = {}
        for name, width in reversed(self.fields):
            values[name] = word & ((1 << width) - 1)
            word >>= width
        return values

    # A package change fails here instead of shifting fields
    def check_port(self, handle, count=1):
        width = len(handle)
        if width != self.width * count:
            raise AssertionError(f"{handle._name} is {width} bits, {self.name} x {count} is {self.width * count}")


def pack_lanes(values, width):
    word = 0
    for lane, value in enumerate(values):
        word |= value << (lane * width)
    return word


def unpack_lanes(word, width, count):
    return [(word >> (lane * width)) & ((1 << width) - 1) for lane in range(count)]


TABLE_DESC = Record("table_desc_t", [("base", 48), ("last_row", 32), ("stride", 16), ("dim", 10), ("fmt", 3)])

JOB_CTX = Record(
    "job_ctx_t",
    [
        ("queue", 3), ("tag", 16), ("table_id", 6), ("tdesc", TABLE_DESC.width), ("pool", 2), ("out_fmt", 2),
        ("dest", 1), ("oor", 1), ("idx64", 1), ("delta", 1), ("code_w", 2), ("num_bags", 16), ("offsets_addr", 48),
        ("indices_addr", 48), ("weights_addr", 48), ("bases_addr", 48), ("out_base", 48), ("out_stride", 32),
        ("cache_ways", 8), ("update", 1), ("grad_addr", 48), ("grad_stride", 16), ("grad_rows", 32), ("lr", 32),
        ("eps", 32),
    ],
)

LANE_BEAT = Record(
    "lane_beat_t",
    [
        ("data", LANES * FP_W), ("lane_valid", LANES), ("chunk", 4), ("last_chunk", 1), ("weight", 32),
        ("job_slot", 2), ("win_slot", 3), ("bag", 16), ("index", 64), ("first_row", 1), ("last_row", 1),
        ("no_row", 1), ("poison", 1), ("reason", 5), ("eoj", 1), ("row_bag", 1),
    ],
)

FINAL_BEAT = Record(
    "final_beat_t",
    [
        ("data", LANES * FP_W), ("lane_valid", LANES), ("chunk", 4), ("last_chunk", 1), ("job_slot", 2),
        ("bag", 16), ("count", 16), ("has_data", 1), ("poison", 1), ("reason", 5), ("index", 64), ("eoj", 1),
        ("row_bag", 1), ("momentum", 32),
    ],
)

OUT_BEAT = Record(
    "out_beat_t",
    [
        ("data", 512), ("keep", 64), ("last", 1), ("beat", 6), ("job_slot", 2), ("bag", 16), ("poison", 1), ("eoj", 1),
        ("row", 32),
    ],
)

FIN_JOB = Record(
    "fin_job_t",
    [("bags", 17), ("poisoned", 17), ("first_reason", 5), ("first_bag", 16), ("first_index", 64), ("first_row_bag", 1)],
)

ERR_EVENT = Record(
    "err_event_t",
    [("reason", 5), ("queue", 3), ("job_tag", 16), ("bag", 16), ("table_id", 6), ("index", 64), ("row_bag", 1)],
)

ECC_COUNT = Record("ecc_count_t", [("single", 2), ("double", 2)])

ECC_INJECT = Record("ecc_inject_t", [("arm", 10), ("double", 1), ("bit_pos", 11)])


def job_ctx(queue=0, tag=0, table_id=0, dim=32, pool=POOL_SUM, out_fmt=OUT_FP32, **fields):
    return JOB_CTX.pack(
        queue=queue, tag=tag, table_id=table_id, tdesc=TABLE_DESC.pack(dim=dim), pool=pool, out_fmt=out_fmt, **fields
    )
