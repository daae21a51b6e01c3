"""Job descriptors, completion records, error records and stream TUSER."""

from dataclasses import dataclass, field, fields

from .formats import ADDR_LIMIT, Reason

# VERSION register: major 1, minor 3, which adds the UPDATE job
VERSION = 0x00010300
VERSION_1_0 = 0x00010000


def _word(data, index):
    return int.from_bytes(data[4 * index:4 * index + 4], "little")


def _addr(data, index):
    return (_word(data, index) | (_word(data, index + 1) << 32)) & (ADDR_LIMIT - 1)


# Word 0 of a ring entry, laid out alike for jobs and UPDATEs
_WORD0_FIELDS = (("opcode", 0, 0xF), ("table", 8, 0x3F), ("pool", 16, 3), ("out_fmt", 18, 3), ("dest", 20, 1),
                 ("idx64", 21, 1), ("skip", 22, 1), ("has_weights", 23, 1), ("delta", 24, 1), ("code_w", 25, 3))


def _pack_word0(desc):
    word = 0
    for name, shift, mask in _WORD0_FIELDS:
        word |= (getattr(desc, name) & mask) << shift
    return word


def _unpack_word0(word):
    return {name: (word >> shift) & mask for name, shift, mask in _WORD0_FIELDS}


@dataclass
class JobDesc:
    opcode: int = 1
    table: int = 0
    pool: int = 0
    out_fmt: int = 0
    dest: int = 0
    idx64: int = 0
    skip: int = 0
    has_weights: int = 0
    delta: int = 0
    code_w: int = 0
    tag: int = 0
    bags: int = 0
    offsets: int = 0
    indices: int = 0
    weights: int = 0
    out_base: int = 0
    out_stride: int = 0
    bases: int = 0
    # Invalidate range, in words 2 to 5
    inv_start: int = 0
    inv_end: int = 0
    # Extra bits to set in the reserved words, to check they are ignored
    reserved: bytes = b""

    def encode(self):
        words = [0] * 16
        words[0] = _pack_word0(self)
        words[1] = (self.tag & 0xFFFF) | ((self.bags & 0xFFFF) << 16)
        if self.opcode == 2:
            pairs = [(2, self.inv_start), (4, self.inv_end)]
        else:
            pairs = [(2, self.offsets), (4, self.indices), (6, self.weights), (8, self.out_base)]
        for index, value in pairs:
            words[index] = value & 0xFFFFFFFF
            words[index + 1] = (value >> 32) & 0xFFFF
        words[10] = self.out_stride & 0xFFFFFFFF
        words[12] = self.bases & 0xFFFFFFFF
        words[13] = (self.bases >> 32) & 0xFFFF
        data = bytearray(b"".join(w.to_bytes(4, "little") for w in words))
        # Reserved bits land over BASES too, which only a delta job reads
        data[44:44 + len(self.reserved)] = self.reserved[:20]
        return bytes(data)

    @classmethod
    def decode(cls, data):
        w0 = _word(data, 0)
        w1 = _word(data, 1)
        desc = cls(
            **_unpack_word0(w0),
            tag=w1 & 0xFFFF,
            bags=(w1 >> 16) & 0xFFFF,
            offsets=_addr(data, 2),
            indices=_addr(data, 4),
            weights=_addr(data, 6),
            out_base=_addr(data, 8),
            out_stride=_word(data, 10),
            bases=_addr(data, 12),
        )
        desc.inv_start = desc.offsets
        desc.inv_end = desc.indices
        return desc

    @property
    def elem_bytes(self):
        return 8 if self.idx64 else 4

    @property
    def code_bytes(self):
        """Size of one delta code; CODE_W 3 has none and fails the dispatch checks."""
        return {0: 1, 1: 2, 2: 4}.get(self.code_w, 0)

    @property
    def index_bytes(self):
        """Size of one element of the index array."""
        return self.code_bytes if self.delta else self.elem_bytes


@dataclass
class UpdateDesc:
    """The ring entry of an UPDATE (OPCODE 5)."""

    opcode: int = 5
    table: int = 0
    pool: int = 0
    idx64: int = 0
    skip: int = 0
    has_weights: int = 0
    delta: int = 0
    tag: int = 0
    entries: int = 0
    offsets: int = 0
    contrib: int = 0
    weights: int = 0
    grad: int = 0
    grad_stride: int = 0
    grad_rows: int = 0
    rows: int = 0
    lr: int = 0
    eps: int = 0
    # Ignored by an UPDATE, set by a test that checks so
    out_fmt: int = 0
    dest: int = 0
    code_w: int = 0

    def encode(self):
        words = [0] * 16
        words[0] = _pack_word0(self)
        words[1] = (self.tag & 0xFFFF) | ((self.entries & 0xFFFF) << 16)
        for index, value in ((2, self.offsets), (4, self.contrib), (6, self.weights), (8, self.grad),
                             (12, self.rows)):
            words[index] = value & 0xFFFFFFFF
            words[index + 1] = (value >> 32) & 0xFFFF
        words[10] = self.grad_stride & 0xFFFF
        words[11] = self.grad_rows & 0xFFFFFFFF
        words[14] = self.lr & 0xFFFFFFFF
        words[15] = self.eps & 0xFFFFFFFF
        return b"".join(w.to_bytes(4, "little") for w in words)

    @classmethod
    def decode(cls, data):
        w0 = _word(data, 0)
        w1 = _word(data, 1)
        return cls(
            **_unpack_word0(w0),
            tag=w1 & 0xFFFF,
            entries=(w1 >> 16) & 0xFFFF,
            offsets=_addr(data, 2),
            contrib=_addr(data, 4),
            weights=_addr(data, 6),
            grad=_addr(data, 8),
            grad_stride=_word(data, 10) & 0xFFFF,
            grad_rows=_word(data, 11),
            rows=_addr(data, 12),
            lr=_word(data, 14),
            eps=_word(data, 15),
        )

    @property
    def elem_bytes(self):
        return 8 if self.idx64 else 4

    @property
    def bags(self):
        """The entry count, where code shared with jobs asks for BAGS."""
        return self.entries


@dataclass
class CompletionRecord:
    status: int = 0
    opcode: int = 0
    reason: int = 0
    queue: int = 0
    tag: int = 0
    bags_out: int = 0
    bags_poisoned: int = 0
    skipped: int = 0
    index: int = 0
    bag: int = 0
    # Set when the first error of an UPDATE is of a row bag or a row write
    row_bag: int = 0
    reserved: int = 0

    def encode(self):
        words = [
            (self.status & 3) | ((self.opcode & 0xF) << 4) | ((self.reason & 0x1F) << 8)
            | ((self.queue & 7) << 16),
            self.tag & 0xFFFF,
            (self.bags_out & 0xFFFF) | ((self.bags_poisoned & 0xFFFF) << 16),
            self.skipped & 0xFFFFFFFF,
            self.index & 0xFFFFFFFF,
            (self.index >> 32) & 0xFFFFFFFF,
            (self.bag & 0xFFFF) | ((self.row_bag & 1) << 16),
            self.reserved & 0xFFFFFFFF,
        ]
        return b"".join(w.to_bytes(4, "little") for w in words)

    @classmethod
    def decode(cls, data):
        w0 = _word(data, 0)
        return cls(
            status=w0 & 3,
            opcode=(w0 >> 4) & 0xF,
            reason=(w0 >> 8) & 0x1F,
            queue=(w0 >> 16) & 7,
            tag=_word(data, 1) & 0xFFFF,
            bags_out=_word(data, 2) & 0xFFFF,
            bags_poisoned=_word(data, 2) >> 16,
            skipped=_word(data, 3),
            index=_word(data, 4) | (_word(data, 5) << 32),
            bag=_word(data, 6) & 0xFFFF,
            row_bag=(_word(data, 6) >> 16) & 1,
            reserved=_word(data, 7),
        )

    def unused_bits(self, data):
        """Bits of words 0, 1 and 6 outside the fields, which the record must write as zero."""
        return ((_word(data, 0) & ~0x71FF3) & 0xFFFFFFFF, _word(data, 1) >> 16, _word(data, 6) >> 17)

    def diff(self, other):
        return [f"{f.name}: expected {getattr(self, f.name):#x}, seen {getattr(other, f.name):#x}"
                for f in fields(self) if getattr(self, f.name) != getattr(other, f.name)]


@dataclass(frozen=True)
class ErrorRecord:
    reason: int
    queue: int = 0
    tag: int = 0
    bag: int = 0
    table: int = 0
    index: int = 0
    # Set on records of an UPDATE's row bag W(u) and of its row writes
    row_bag: int = 0

    def head_words(self, ecc=False):
        """ELOG_HEAD0 to ELOG_HEAD3 of this record at the head of the log."""
        return (
            (self.reason & 0x1F) | ((self.queue & 7) << 8) | ((self.tag & 0xFFFF) << 16),
            (self.bag & 0xFFFF) | ((self.table & 0x3F) << 16) | ((self.row_bag & 1) << 22) | (int(ecc) << 30)
            | (1 << 31),
            self.index & 0xFFFFFFFF,
            (self.index >> 32) & 0xFFFFFFFF,
        )

    @classmethod
    def from_head(cls, head0, head1, head2, head3):
        """Return (record, ecc, valid) from the four head registers."""
        record = cls(
            reason=head0 & 0x1F,
            queue=(head0 >> 8) & 7,
            tag=(head0 >> 16) & 0xFFFF,
            bag=head1 & 0xFFFF,
            table=(head1 >> 16) & 0x3F,
            index=head2 | (head3 << 32),
            row_bag=(head1 >> 22) & 1,
        )
        return record, bool((head1 >> 30) & 1), bool((head1 >> 31) & 1)


# Error log groups whose records arrive in their own order
DISPATCH_REASONS = frozenset({Reason.RING_READ, Reason.RING_TIMEOUT, Reason.BAD_FIELD, Reason.NO_WEIGHTS,
                              Reason.TABLE_INVALID, Reason.TABLE_ECC, Reason.TABLE_BAD})
INDEX_REASONS = frozenset({Reason.INDEX_OOR, Reason.INDEX_SKIPPED})
ROW_REASONS = frozenset({Reason.ROW_SLVERR, Reason.ROW_DECERR, Reason.ROW_TIMEOUT, Reason.ROB_ECC})


def log_group(record):
    """The ordered group of a record, as far as its fields tell, or None for a record of no group.

    Dispatch rejections are ordered per queue, index and row records per bag,
    so the key of a bag's group is only unique while one job of the queue
    uses its tag.
    """
    if record.reason in DISPATCH_REASONS:
        return ("dispatch", record.queue)
    if record.reason in INDEX_REASONS:
        return ("index", record.queue, record.tag, record.bag)
    if record.reason in ROW_REASONS:
        # A gradient bag and the row bag of one UPDATE entry share BAG
        return ("row", record.queue, record.tag, record.bag, record.row_bag)
    return None


def check_log_groups(held, groups, first=True):
    """Problems with the order of the records a log holds, oldest first.

    groups maps a group key to every record of that group that was caused,
    in the group's order. Of each group the log holds the first ones, in
    that order, when nothing was popped until every record had arrived.
    With first False, records were popped in between, so the log may also
    have dropped some in the middle of a group, and those held need only be
    in the group's order.
    """
    problems = []
    for key, caused in groups.items():
        kept = [record for record in held if log_group(record) == key]
        if first:
            if kept != caused[:len(kept)]:
                place = next(k for k in range(len(kept)) if k >= len(caused) or kept[k] != caused[k])
                want = caused[place] if place < len(caused) else "nothing more"
                problems.append(f"group {key}: held record {place} of the group is {kept[place]}, expected {want}")
            continue
        rest = iter(caused)
        for place, record in enumerate(kept):
            if not any(record == other for other in rest):
                problems.append(f"group {key}: held record {place} of the group, {record}, is out of order")
                break
    return problems


def tuser_pack(queue, tag, bag, poison):
    return (queue & 7) | ((tag & 0xFFFF) << 3) | ((bag & 0xFFFF) << 19) | (int(poison) << 35)


def tuser_unpack(value):
    return {
        "queue": value & 7,
        "tag": (value >> 3) & 0xFFFF,
        "bag": (value >> 19) & 0xFFFF,
        "poison": (value >> 35) & 1,
    }


@dataclass
class Counters:
    """Expected register-visible counts of a run."""

    err_count: list = field(default_factory=lambda: [0] * 32)

    def add(self, reason, count=1):
        self.err_count[reason] += count
