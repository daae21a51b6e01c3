"""The UPDATE job: one row-wise Adagrad step on listed rows of a trained FP32 table."""

from dataclasses import dataclass, field

from . import fp
from .formats import ADDR_LIMIT, Fmt, Pool, Reason, Status, TableDesc, sectors
from .records import CompletionRecord, ErrorRecord, JobDesc

TREE_LEAVES = 512
# Of two failed writes of one row, the first one here is the job's first error
WRITE_RANK = (Reason.OUT_WRITE, Reason.OUT_TIMEOUT)


def _signed(value, width):
    return value - (1 << width) if value >> (width - 1) else value


def _words(data):
    return [int.from_bytes(data[4 * k:4 * k + 4], "little") for k in range(len(data) // 4)]


# Dispatch checks

def early_check(desc):
    """Checks 1 and 2 of an UPDATE's dispatch, ahead of the table check."""
    size = desc.elem_bytes
    if desc.pool in (Pool.MEAN, Pool.MAX) or desc.delta:
        return Reason.BAD_FIELD
    if desc.offsets % size or desc.contrib % size or desc.rows % size:
        return Reason.BAD_FIELD
    if desc.pool == Pool.WSUM and desc.weights % 4:
        return Reason.BAD_FIELD
    if desc.grad % 4 or desc.grad_stride % 4:
        return Reason.BAD_FIELD
    if desc.pool == Pool.WSUM and not desc.has_weights:
        return Reason.NO_WEIGHTS
    return Reason.NONE


def table_check(desc, table):
    """Check 4 of an UPDATE's dispatch, which needs the trained table's snapshot."""
    dim = table.dim
    if table.fmt != Fmt.FP32 or table.stride < 4 * dim + 4 or desc.grad_stride < 4 * dim:
        return Reason.BAD_FIELD
    if desc.grad + desc.grad_rows * desc.grad_stride > ADDR_LIMIT:
        return Reason.BAD_FIELD
    if table.base + table.last_row * table.stride + 4 * dim + 4 > ADDR_LIMIT:
        return Reason.BAD_FIELD
    return Reason.NONE


# The update step

def square_sum(values):
    """S: the squares of G at the leaves of a balanced tree of 512, +0 past D, node i of a level the sum
    of nodes 2i and 2i + 1 below it."""
    level = [fp.mul(x, x) for x in values] + [fp.POS_ZERO] * (TREE_LEAVES - len(values))
    while len(level) > 1:
        nodes = []
        for i in range(0, len(level), 2):
            left, right = level[i], level[i + 1]
            # x + +0 is x for every x but -0, and no node is -0 since no square is
            if right == fp.POS_ZERO and left != fp.NEG_ZERO:
                nodes.append(left)
            else:
                nodes.append(fp.add(left, right))
        level = nodes
    return level[0]


@dataclass
class Step:
    """The values of one entry's update step, FP32 bit patterns."""

    s: int
    g: int
    m_new: int
    d: int
    e: int
    mult: int
    w_new: list

    @property
    def words(self):
        """The D + 1 words written over the row: w' and then m'."""
        return self.w_new + [self.m_new]


def gradient_scale(grad):
    """(S, g) of a gradient G."""
    s = square_sum(grad)
    return s, fp.mean_scale(s, len(grad))


def update_step(grad, w, m, lr, eps, scaled=None):
    """The new row from G, the row's elements w and momentum m. scaled gives (S, g) when known."""
    s, g = scaled if scaled is not None else gradient_scale(grad)
    m_new = fp.add(fp.canonical(m), g)
    d = fp.sqrt(m_new)
    e = fp.add(d, fp.canonical(eps))
    mult = fp.div(fp.canonical(lr), e)
    minus = fp.neg(mult)
    w_new = [fp.fma(minus, x, fp.canonical(v)) for x, v in zip(grad, w)]
    return Step(s, g, m_new, d, e, mult, w_new)


# Results

@dataclass
class EntryResult:
    entry: int
    row: int
    # BagResult of the gradient bag G(u)
    grad_bag: object = None
    grad: list = field(default_factory=list)
    step: Step = None
    # (reason, index, row_bag) in the order that makes the first one the entry's cause
    causes: list = field(default_factory=list)
    errors: list = field(default_factory=list)
    sectors: int = 0

    @property
    def written(self):
        return not self.causes

    @property
    def bag(self):
        """The entry number, which records carry in BAG."""
        return self.entry

    @property
    def skipped(self):
        return self.grad_bag.skipped if self.grad_bag is not None else 0


@dataclass
class UpdateResult:
    desc: object
    queue: int
    completion: CompletionRecord
    table: object = None
    entries: list = field(default_factory=list)
    errors: list = field(default_factory=list)
    offsets: list = field(default_factory=list)
    rows: list = field(default_factory=list)
    # (address, bytes) of every row write, in entry order
    writes: list = field(default_factory=list)
    # The entries, where code shared with jobs looks for bags
    bags: list = field(default_factory=list)
    prefetch: object = None
    out_row_bytes: int = 0

    @property
    def sectors(self):
        """Sector lookups of G(u) and W(u) of every entry, which CACHE_HIT plus CACHE_MISS count."""
        return sum(entry.sectors for entry in self.entries)

    @property
    def rejected(self):
        return self.completion.status == Status.REJECTED

    @property
    def marks_table_bad(self):
        return any(record.reason in WRITE_RANK for record in self.errors)

    def region(self):
        """[start, end) of the trained table's rows, the range of the end walk."""
        table = self.table
        if table is None:
            return 0, 0
        return table.base, table.base + table.last_row * table.stride + 4 * table.dim + 4

    def apply(self, memory):
        for address, data in self.writes:
            memory.write(address, data)


def read_signed(memory, address, count, size):
    data = memory.read(address, count * size) if count else b""
    return [_signed(int.from_bytes(data[k * size:(k + 1) * size], "little"), 8 * size) for k in range(count)]


def first_pass_check(offsets, rows, last_row, offsets_check):
    """(reason, position) of the first pass: the lower failing position, the offsets check first at a tie."""
    offset_reason, offset_position = offsets_check(offsets)
    row_position = None
    for u, row in enumerate(rows):
        if row < 0 or row > last_row or (u and row <= rows[u - 1]):
            row_position = u
            break
    if offset_reason != Reason.NONE and (row_position is None or offset_position <= row_position):
        return offset_reason, offset_position
    if row_position is not None:
        return Reason.ROWS_BAD, row_position
    return Reason.NONE, 0


def run_update(job_model, desc, queue, table, table_reason=Reason.TABLE_INVALID, bad=False, write_failures=None,
               acc_faults=None):
    """Model one dispatched UPDATE against job_model's memory.

    table is the trained table's snapshot, or None when it cannot be used
    (table_reason). bad says the table is marked bad. write_failures maps an
    entry to OUT_WRITE or OUT_TIMEOUT (or a list of both) for a row write
    that failed or was retired. acc_faults maps an entry to the places of
    its uncorrectable words: "grad" and "row" for the accumulators of G(u)
    and W(u), "grad_buffer" and "row_buffer" for their update buffer beats.
    """
    completion = CompletionRecord(opcode=desc.opcode, queue=queue, tag=desc.tag)
    result = UpdateResult(desc=desc, queue=queue, completion=completion, table=table)

    def reject(reason, index=0):
        completion.status = Status.REJECTED
        completion.reason = reason
        completion.index = index
        result.errors.append(ErrorRecord(reason, queue, desc.tag, 0, desc.table, index))
        return result

    reason = early_check(desc)
    if reason != Reason.NONE:
        return reject(reason)
    if table is None:
        return reject(table_reason)
    if bad:
        return reject(Reason.TABLE_BAD)
    reason = table_check(desc, table)
    if reason != Reason.NONE:
        return reject(reason)
    # Every UPDATE that passed dispatch runs both walks: the gradients are read anew, and rows of the
    # trained table read after it are read anew
    job_model.invalidate_range(desc.grad, desc.grad + desc.grad_rows * desc.grad_stride)
    start, end = result.region()
    job_model.invalidate_range(start, end)
    if desc.entries == 0:
        return result

    memory = job_model.memory
    size = desc.elem_bytes
    offsets = read_signed(memory, desc.offsets, desc.entries + 1, size)
    rows = read_signed(memory, desc.rows, desc.entries, size)
    reason, position = first_pass_check(offsets, rows, table.last_row, job_model.offsets_check)
    if reason != Reason.NONE:
        return reject(reason, position)
    result.offsets = offsets
    result.rows = rows

    dim = table.dim
    grad_table = TableDesc(base=desc.grad, last_row=desc.grad_rows - 1, stride=desc.grad_stride, dim=dim,
                           fmt=Fmt.FP32)
    # G(u) is pooled as a forward bag of gradient rows
    bag_desc = JobDesc(opcode=1, table=desc.table, pool=desc.pool, idx64=desc.idx64, skip=desc.skip,
                       has_weights=desc.has_weights, tag=desc.tag, indices=desc.contrib, weights=desc.weights)
    acc_faults = acc_faults or {}
    scaled = {}
    row_size = 4 * dim + 4
    for u in range(desc.entries):
        row = rows[u]
        entry = EntryResult(entry=u, row=row)
        bag = job_model.run_bag(bag_desc, queue, grad_table, u, offsets[u], offsets[u + 1])
        entry.grad_bag = bag
        entry.sectors = bag.sectors
        entry.errors += bag.errors
        entry.causes += [(cause, index, 0) for cause, index in bag.causes]
        faults = acc_faults.get(u, ())
        if "grad" in faults:
            entry.causes.append((Reason.ACC_ECC, 0, 0))
            entry.errors.append(ErrorRecord(Reason.ACC_ECC, queue, desc.tag, u, desc.table, 0))

        # W(u): the row's elements and its momentum word
        address = table.row_address(row)
        row_sectors = sectors(address, row_size)
        entry.sectors += len(row_sectors)
        fault = next((job_model.row_faults[s] for s in row_sectors if s in job_model.row_faults), None)
        if fault is not None:
            entry.causes.append((fault, row, 1))
            entry.errors.append(ErrorRecord(fault, queue, desc.tag, u, desc.table, row, 1))
        for place in ("row", "grad_buffer", "row_buffer"):
            if place in faults:
                row_bag = int(place.startswith("row"))
                entry.causes.append((Reason.ACC_ECC, 0, row_bag))
                entry.errors.append(ErrorRecord(Reason.ACC_ECC, queue, desc.tag, u, desc.table, 0, row_bag))

        if not entry.causes:
            entry.grad = _words(bag.data)
            key = tuple(entry.grad)
            if key not in scaled:
                scaled[key] = gradient_scale(entry.grad)
            words = _words(memory.read(address, row_size))
            entry.step = update_step(entry.grad, words[:dim], words[dim], desc.lr, desc.eps, scaled[key])
            result.writes.append((address, b"".join(w.to_bytes(4, "little") for w in entry.step.words)))
        result.entries.append(entry)
        result.errors += entry.errors
    result.bags = result.entries

    unwritten = [entry for entry in result.entries if not entry.written]
    completion.bags_out = desc.entries
    completion.bags_poisoned = len(unwritten)
    completion.skipped = sum(entry.skipped for entry in result.entries)
    if unwritten:
        completion.status = Status.ERROR
        completion.reason, completion.index, completion.row_bag = unwritten[0].causes[0]
        completion.bag = unwritten[0].entry

    # A failed or retired row write still counts as written, and marks the table bad
    failed = []
    for u, reasons in (write_failures or {}).items():
        if u < desc.entries and result.entries[u].written:
            reasons = [reasons] if isinstance(reasons, int) else list(reasons)
            failed += [(u, WRITE_RANK.index(reason), reason) for reason in reasons]
    failed.sort()
    for u, _, reason in failed:
        result.errors.append(ErrorRecord(reason, queue, desc.tag, u, desc.table, 0, 1))
    if failed and not unwritten:
        completion.status = Status.ERROR
        completion.bag, _, completion.reason = failed[0]
        completion.index = 0
        completion.row_bag = 1
    return result


__all__ = ["EntryResult", "Step", "UpdateResult", "early_check", "first_pass_check", "gradient_scale",
           "run_update", "square_sum", "table_check", "update_step"]
