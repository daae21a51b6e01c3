"""Transaction-level model of one job, from its descriptor to its outputs and records."""

from dataclasses import dataclass, field

from . import fp
from .formats import (ADDR_LIMIT, MAX_BAG_LEN, SECTOR_BYTES, Fmt, Opcode, OutFmt, Pool, Reason, Status, decode_row,
                      encode_output, out_elem_bytes, poison_row, row_bytes, sectors)
from .prefetch import run_prefetch
from .records import CompletionRecord, ErrorRecord, JobDesc, tuser_pack
from .update import early_check as update_early_check
from .update import run_update

STREAM_BEAT_BYTES = 64
# Delta row numbers are unsigned 32-bit
ROW_NUMBER_LIMIT = 1 << 32
# Of two failed writes of one bag, the first one here is the job's first error
WRITE_RANK = (Reason.OUT_WRITE, Reason.OUT_TIMEOUT)


@dataclass
class BagResult:
    bag: int
    data: bytes
    poisoned: bool = False
    rows: int = 0
    skipped: int = 0
    # Demand lookups: every sector of every in-range row, each row on its own
    sectors: int = 0
    # Indices of the rows pooled, in order
    pooled: list = field(default_factory=list)
    # (reason, index) of every cause in index order; the first one poisons the bag
    causes: list = field(default_factory=list)
    errors: list = field(default_factory=list)


@dataclass
class StreamPacket:
    tuser: int
    beats: list  # (data bytes of 64, tkeep, tlast)


@dataclass
class JobResult:
    desc: JobDesc
    queue: int
    completion: CompletionRecord
    bags: list = field(default_factory=list)
    # Job-level record first when there is one, then the bag records in bag and index order
    errors: list = field(default_factory=list)
    out_row_bytes: int = 0
    table: object = None
    offsets: list = field(default_factory=list)
    # PrefetchResult of a PREFETCH that passed its dispatch checks
    prefetch: object = None

    @property
    def sectors(self):
        """Sector lookups of the whole job, which CACHE_HIT plus CACHE_MISS of its queue count."""
        return sum(bag.sectors for bag in self.bags)

    @property
    def rejected(self):
        return self.completion.status == Status.REJECTED

    def stream_packets(self, bags=None):
        packets = []
        for bag in self.bags if bags is None else bags:
            packets.append(stream_packet(self.queue, self.desc.tag, bag.bag, bag.poisoned, bag.data))
        return packets

    def memory_rows(self, bags=None):
        """(address, bytes) of every output row written to memory."""
        return [(self.desc.out_base + bag.bag * self.desc.out_stride, bag.data)
                for bag in (self.bags if bags is None else bags)]

    def output_region(self):
        """[start, end) of the bytes the job's rows lie in, gaps included."""
        if self.desc.bags == 0:
            return self.desc.out_base, self.desc.out_base
        return (self.desc.out_base,
                self.desc.out_base + (self.desc.bags - 1) * self.desc.out_stride + self.out_row_bytes)


def stream_packet(queue, tag, bag, poisoned, data):
    beats = []
    count = (len(data) + STREAM_BEAT_BYTES - 1) // STREAM_BEAT_BYTES
    for beat in range(count):
        chunk = data[beat * STREAM_BEAT_BYTES:(beat + 1) * STREAM_BEAT_BYTES]
        keep = (1 << len(chunk)) - 1
        beats.append((chunk + bytes(STREAM_BEAT_BYTES - len(chunk)), keep, beat == count - 1))
    return StreamPacket(tuser_pack(queue, tag, bag, poisoned), beats)


def invalidated_sectors(start, end):
    """Sector numbers that an invalidate-range command of [start, end) drops.

    Every sector that overlaps the range. An end below the start wraps past
    2^48 - 1, so the range is [start, 2^48) and [0, end), and an end equal
    to the start drops nothing.
    """
    start %= ADDR_LIMIT
    end %= ADDR_LIMIT
    if end >= start:
        return list(range(start // SECTOR_BYTES, (end + SECTOR_BYTES - 1) // SECTOR_BYTES))
    return (list(range(start // SECTOR_BYTES, ADDR_LIMIT // SECTOR_BYTES))
            + list(range(0, (end + SECTOR_BYTES - 1) // SECTOR_BYTES)))


def _signed(value, width):
    return value - (1 << width) if value >> (width - 1) else value


def decode_delta(base, codes):
    """Row numbers of a delta bag: the base plus the running sum of its signed codes, modulo 2^32."""
    rows = []
    row = base
    for code in codes:
        row = (row + code) % ROW_NUMBER_LIMIT
        rows.append(row)
    return rows


class JobModel:
    """Runs jobs against a byte memory (anything with read(address, length))."""

    def __init__(self, memory, row_faults=None):
        self.memory = memory
        # sector number -> ROW_SLVERR, ROW_DECERR or ROW_TIMEOUT for every read of it
        self.row_faults = row_faults if row_faults is not None else {}
        # (bag, index) -> reason, for rows whose failure only the run itself can tell
        self.failed_rows = {}
        # bag -> ACC_ECC, for a bag whose accumulator word was uncorrectable
        self.failed_bags = {}
        # Tables marked bad by a failed row write of an UPDATE, until their next commit
        self.bad_tables = set()
        # entry -> places of uncorrectable accumulator or update buffer words of an UPDATE
        self.failed_entries = {}
        self._rows = {}

    # Dispatch checks

    def field_check(self, desc, table):
        """Reason of a descriptor rejected at dispatch, or NONE.

        The checks that need the table's DIM come after the table check, so
        they are made here only when table is a valid snapshot.
        """
        reason = self.early_field_check(desc)
        if reason != Reason.NONE or desc.opcode != Opcode.JOB or table is None:
            return reason
        return self.output_check(desc, table)

    @staticmethod
    def early_field_check(desc):
        """Checks 1 and 2 of dispatch, which come ahead of the table check."""
        if desc.opcode not in (Opcode.JOB, Opcode.INV_RANGE, Opcode.INV_ALL, Opcode.PREFETCH, Opcode.UPDATE):
            return Reason.BAD_FIELD
        if desc.opcode == Opcode.UPDATE:
            return update_early_check(desc)
        if desc.opcode == Opcode.PREFETCH:
            return Reason.BAD_FIELD if desc.indices % desc.elem_bytes else Reason.NONE
        if desc.opcode != Opcode.JOB:
            return Reason.NONE
        if desc.out_fmt == 3:
            return Reason.BAD_FIELD
        if desc.offsets % desc.elem_bytes:
            return Reason.BAD_FIELD
        if desc.delta:
            if desc.code_w == 3 or desc.indices % desc.code_bytes or desc.bases % 4:
                return Reason.BAD_FIELD
        elif desc.indices % desc.elem_bytes:
            return Reason.BAD_FIELD
        if desc.pool == Pool.WSUM and desc.weights % 4:
            return Reason.BAD_FIELD
        if desc.dest == 0 and (desc.out_base % 4 or desc.out_stride % 4):
            return Reason.BAD_FIELD
        if desc.pool == Pool.WSUM and not desc.has_weights:
            return Reason.NO_WEIGHTS
        return Reason.NONE

    @staticmethod
    def output_check(desc, table):
        """Check 4 of dispatch: the output rows against the table's DIM."""
        if desc.dest != 0:
            return Reason.NONE
        size = table.dim * out_elem_bytes(desc.out_fmt)
        if desc.out_stride < size:
            return Reason.BAD_FIELD
        if desc.bags and desc.out_base + (desc.bags - 1) * desc.out_stride + size > ADDR_LIMIT:
            return Reason.BAD_FIELD
        return Reason.NONE

    def read_offsets(self, desc):
        data = self.memory.read(desc.offsets, (desc.bags + 1) * desc.elem_bytes)
        width = 8 * desc.elem_bytes
        return [_signed(int.from_bytes(data[k * desc.elem_bytes:(k + 1) * desc.elem_bytes], "little"), width)
                for k in range(desc.bags + 1)]

    @staticmethod
    def offsets_check(offsets):
        """(reason, position) of the first malformed offset, or (NONE, 0)."""
        for k, value in enumerate(offsets):
            if value < 0 or value >= 1 << 32:
                return Reason.OFFSET_RANGE, k
            if k and value < offsets[k - 1]:
                return Reason.OFFSET_ORDER, k
            if k and value - offsets[k - 1] > MAX_BAG_LEN:
                return Reason.BAG_TOO_LONG, k
        return Reason.NONE, 0

    # Rows

    def row(self, table, index):
        key = (table.base, table.stride, table.dim, table.fmt, index)
        if key not in self._rows:
            data = self.memory.read(table.row_address(index), row_bytes(table.fmt, table.dim))
            self._rows[key] = decode_row(table.fmt, table.dim, data)
        return self._rows[key]

    def commit_table(self, number):
        """A commit of the table's descriptor, valid or not, clears its bad mark."""
        self.bad_tables.discard(number)

    def forget_rows(self):
        self._rows.clear()

    def invalidate_range(self, start, end):
        """Forget the rows in the sectors an invalidate-range command drops.

        Rows kept keep the data they were first read with, as the cache keeps
        a line until something drops it. A test relies on that only where
        nothing else can evict the line.
        """
        start %= ADDR_LIMIT
        # An UPDATE's walk may end exactly at 2^48
        end = end if end == ADDR_LIMIT else end % ADDR_LIMIT
        if end >= start:
            # Sector numbers [first, last) without listing them, as an UPDATE's walk can span gigabytes
            first, last = start // SECTOR_BYTES, (end + SECTOR_BYTES - 1) // SECTOR_BYTES
            for key in list(self._rows):
                base, stride, dim, fmt, index = key
                row = sectors(base + index * stride, row_bytes(fmt, dim))
                if row[0] < last and first <= row[-1]:
                    del self._rows[key]
            return
        dropped = set(invalidated_sectors(start, end))
        for key in list(self._rows):
            base, stride, dim, fmt, index = key
            if dropped.intersection(sectors(base + index * stride, row_bytes(fmt, dim))):
                del self._rows[key]

    def row_fault(self, table, index):
        for sector in sectors(table.row_address(index), row_bytes(table.fmt, table.dim)):
            if sector in self.row_faults:
                return self.row_faults[sector]
        return None

    def bag_rows(self, desc, bag, start, end):
        """Row numbers of positions start to end - 1: the indices, or the decoded delta codes."""
        size = desc.index_bytes
        data = self.memory.read(desc.indices + start * size, (end - start) * size) if end > start else b""
        values = [_signed(int.from_bytes(data[k * size:(k + 1) * size], "little"), 8 * size)
                  for k in range(end - start)]
        if not desc.delta:
            return values
        base = int.from_bytes(self.memory.read(desc.bases + 4 * bag, 4), "little")
        return decode_delta(base, values)

    # Jobs

    def run(self, desc, queue, table, table_reason=Reason.TABLE_INVALID, offsets_failure=None, write_failures=None,
            earlier_offsets_first=True):
        """Model one dispatched job. table is the snapshot taken at dispatch, or None when invalid.

        offsets_failure is (reason, position) for a job whose first offsets
        pass fails on a control read or an offsets buffer word, with position
        the first offset of that read or word. A malformed offset below that
        position decides the outcome when earlier_offsets_first is set, and
        the failure does otherwise (the specification leaves the two free).
        write_failures maps a bag to OUT_WRITE or OUT_TIMEOUT for an output
        row whose write failed or was retired, or to a list of them for a row
        written in several bursts of which more than one failed.
        """
        if desc.opcode == Opcode.UPDATE:
            result = run_update(self, desc, queue, table, table_reason, desc.table in self.bad_tables,
                                write_failures, self.failed_entries)
            if result.marks_table_bad:
                self.bad_tables.add(desc.table)
            return result
        completion = CompletionRecord(opcode=desc.opcode, queue=queue, tag=desc.tag)
        result = JobResult(desc=desc, queue=queue, completion=completion, table=table)

        def reject(reason, index=0, record_table=desc.table):
            completion.status = Status.REJECTED
            completion.reason = reason
            completion.index = index
            result.errors.append(ErrorRecord(reason, queue, desc.tag, 0, record_table, index))
            return result

        reason = self.early_field_check(desc)
        if reason != Reason.NONE:
            return reject(reason)
        if desc.opcode in (Opcode.INV_RANGE, Opcode.INV_ALL):
            return result
        if table is None:
            return reject(table_reason)
        if desc.table in self.bad_tables:
            return reject(Reason.TABLE_BAD)
        if desc.opcode == Opcode.PREFETCH:
            # The completion is written at hand-off with zero counts. The
            # hints and their records are in result.prefetch.
            result.prefetch = run_prefetch(self.memory, desc, queue, table)
            result.errors = list(result.prefetch.errors)
            return result
        reason = self.output_check(desc, table)
        if reason != Reason.NONE:
            return reject(reason)
        result.out_row_bytes = table.dim * out_elem_bytes(desc.out_fmt)
        if desc.bags == 0:
            return result

        if offsets_failure is not None:
            # Offsets before the failed read or word were checked first, in position order
            failed_reason, failed_position = offsets_failure
            reason, position = self.offsets_check(self.read_offsets(desc)[:failed_position])
            if reason != Reason.NONE and earlier_offsets_first:
                return reject(reason, position)
            return reject(failed_reason, failed_position)
        offsets = self.read_offsets(desc)
        reason, position = self.offsets_check(offsets)
        if reason != Reason.NONE:
            return reject(reason, position)
        result.offsets = offsets

        for bag in range(desc.bags):
            result.bags.append(self.run_bag(desc, queue, table, bag, offsets[bag], offsets[bag + 1]))

        poisoned = [bag for bag in result.bags if bag.poisoned]
        completion.bags_out = desc.bags
        completion.bags_poisoned = len(poisoned)
        completion.skipped = sum(bag.skipped for bag in result.bags)
        if poisoned:
            completion.status = Status.ERROR
            completion.reason, completion.index = poisoned[0].causes[0]
            completion.bag = poisoned[0].bag
        for bag in result.bags:
            result.errors.extend(bag.errors)

        # Failed output writes leave the rows as they are and only set the status. The
        # lowest bag's failure is the first error, OUT_WRITE ahead of OUT_TIMEOUT.
        failed_writes = []
        for bag, reasons in (write_failures or {}).items():
            if bag < desc.bags and desc.dest == 0:
                reasons = [reasons] if isinstance(reasons, int) else list(reasons)
                failed_writes += [(bag, WRITE_RANK.index(reason), reason) for reason in reasons]
        failed_writes.sort()
        for bag, _, reason in failed_writes:
            result.errors.append(ErrorRecord(reason, queue, desc.tag, bag, desc.table, 0))
        if failed_writes and not poisoned:
            completion.status = Status.ERROR
            completion.bag, _, completion.reason = failed_writes[0]
            completion.index = 0
        return result

    def run_bag(self, desc, queue, table, bag, start, end):
        result = BagResult(bag=bag, data=b"")
        pool = Pool(desc.pool)
        rows = self.bag_rows(desc, bag, start, end)
        weights = b""
        if pool == Pool.WSUM and end > start:
            weights = self.memory.read(desc.weights + 4 * start, 4 * (end - start))

        acc = None
        for k in range(end - start):
            index = rows[k]
            record_index = index & ((1 << 64) - 1)

            if index < 0 or index > table.last_row:
                if desc.skip:
                    result.skipped += 1
                    result.errors.append(ErrorRecord(Reason.INDEX_SKIPPED, queue, desc.tag, bag, desc.table,
                                                     record_index))
                else:
                    result.causes.append((Reason.INDEX_OOR, record_index))
                    result.errors.append(ErrorRecord(Reason.INDEX_OOR, queue, desc.tag, bag, desc.table,
                                                     record_index))
                continue

            result.rows += 1
            result.sectors += len(sectors(table.row_address(index), row_bytes(table.fmt, table.dim)))
            fault = self.failed_rows.get((bag, index)) or self.row_fault(table, index)
            if fault is not None:
                # A metadata word lost its index, so its record and cause carry INDEX zero
                fault_index = 0 if fault == Reason.META_ECC else record_index
                result.causes.append((fault, fault_index))
                result.errors.append(ErrorRecord(fault, queue, desc.tag, bag, desc.table, fault_index))
                continue
            if result.causes:
                continue

            row = self.row(table, index)
            result.pooled.append(index)
            if pool in (Pool.SUM, Pool.MEAN):
                acc = [fp.add(a, x) for a, x in zip(acc or [fp.POS_ZERO] * table.dim, row)]
            elif pool == Pool.WSUM:
                weight = int.from_bytes(weights[4 * k:4 * k + 4], "little")
                acc = [fp.fma(weight, x, a) for a, x in zip(acc or [fp.POS_ZERO] * table.dim, row)]
            else:
                acc = list(row) if acc is None else [fp.maximum_number(a, x) for a, x in zip(acc, row)]

        if bag in self.failed_bags:
            result.causes.append((self.failed_bags[bag], 0))
            result.errors.append(ErrorRecord(self.failed_bags[bag], queue, desc.tag, bag, desc.table, 0))
        result.poisoned = bool(result.causes)
        if result.poisoned:
            result.data = poison_row(desc.out_fmt, table.dim)
            return result
        if acc is None:
            acc = [fp.POS_ZERO] * table.dim
        elif pool == Pool.MEAN:
            acc = [fp.mean_scale(a, result.rows) for a in acc]
        result.data = encode_output(desc.out_fmt, acc)
        return result


# Early end of a job

WINDOW_BAGS = 16


@dataclass
class EarlyEnd:
    """An early end a job may take: its status, its reason and where the failure was.

    cause is "abort", "bag" (an index or weight read or buffer word, made for
    one bag), "base" (a base read or base buffer word of a delta job) or
    "offsets" (the second offsets pass). first_position, when
    known, is the array position of the first element of the failed read, so
    that the record's INDEX can be checked against it.
    """

    status: int
    reason: int
    cause: str = "abort"
    first_position: int = None


def bag_of_position(offsets, position):
    """The bag F with o[F] <= position < o[F+1], or None."""
    for bag in range(len(offsets) - 1):
        if offsets[bag] <= position < offsets[bag + 1]:
            return bag
    return None


def check_early_end(result, observed, record, early):
    """Problems with a job ended early, and the least bag j that can have been the first open one.

    observed holds (bag, poisoned, data) in output order and record is the
    completion record. The outputs must be bags 0 to k-1, bags 0 to j-1 as in
    the full run and bags j to k-1 poisoned, with 0 <= j <= k <= B and
    k - j <= 16, and the bound that the cause puts on j and k.
    """
    problems = []
    bags = result.desc.bags
    count = len(observed)
    poison = poison_row(result.desc.out_fmt, result.table.dim) if result.table else b""
    if record.bags_out != count:
        problems.append(f"BAGS_OUT {record.bags_out} but {count} bags were output")
    if record.bag:
        problems.append(f"record BAG {record.bag} after an early end")

    # first: the first bag unlike the full run; tail: where the trailing poisoned bags start
    first = count
    tail = count
    poisoned_seen = 0
    for position, (bag, poisoned, data) in enumerate(observed):
        if bag != position or bag >= bags:
            problems.append(f"output {position} is bag {bag}")
            return problems, 0
        poisoned_seen += poisoned
        if poisoned and data != poison:
            problems.append(f"bag {bag} marked poisoned but its row is not the quiet NaN")
        expected = result.bags[bag]
        if first == count and (poisoned != expected.poisoned or data != expected.data):
            first = position
    for position in range(count - 1, -1, -1):
        if not observed[position][1]:
            break
        tail = position
    if record.bags_poisoned != poisoned_seen:
        problems.append(f"BAGS_POISONED {record.bags_poisoned} but {poisoned_seen} poisoned bags were output")
    if first < tail:
        problems.append(f"bag {first} differs from the full run and is not in the poisoned bags at the end")

    low = max(tail, count - WINDOW_BAGS)
    high = min(first, count)
    position = record.index
    if early.cause == "abort":
        if position:
            problems.append(f"record INDEX {position:#x} after an abort")
        high = min(high, bags - 1)
    elif early.cause == "bag":
        failed = bag_of_position(result.offsets, position)
        if failed is None:
            problems.append(f"record INDEX {position} lies in no bag")
            return problems, low
        if early.first_position is not None and position != max(early.first_position, result.offsets[failed]):
            problems.append(f"record INDEX {position}, but the failed read starts at position "
                            f"{early.first_position} and bag {failed} at {result.offsets[failed]}")
        if failed >= count:
            problems.append(f"bag {failed}, the one the failed read was for, was not output")
        high = min(high, failed)
    elif early.cause == "base":
        # p is the first base position of the read or word, and bag p never opened
        if early.first_position is not None and position != max(early.first_position, 0):
            problems.append(f"record INDEX {position}, but the failed base read or word starts at position "
                            f"{early.first_position}")
        if position >= bags:
            problems.append(f"record INDEX {position} is no base position of a job of {bags} bags")
        if count > position:
            problems.append(f"{count} bags output after the base at position {position} failed")
        high = min(high, position)
    elif early.cause == "offsets":
        if early.first_position is not None and position != max(early.first_position, 0):
            problems.append(f"record INDEX {position}, but the failed offsets read starts at position "
                            f"{early.first_position}")
        if count > max(position - 1, 0):
            problems.append(f"{count} bags output after the offsets failed at position {position}")
    if low > high:
        problems.append(f"no first open bag j fits: {count} bags output, bags {tail} to {count - 1} poisoned at "
                        f"the end, the first bag unlike the full run {first}, the window {WINDOW_BAGS} bags, so j "
                        f"from {low} to {high}")

    # Skipped indices: every row of bags 0 to j-1 was issued, none of bag k or later
    least = sum(bag.skipped for bag in result.bags[:low])
    most = sum(bag.skipped for bag in result.bags[:count])
    if not least <= record.skipped <= most:
        problems.append(f"SKIPPED {record.skipped}, expected {least} to {most}")
    return problems, low
