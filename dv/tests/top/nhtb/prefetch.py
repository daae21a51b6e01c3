"""PREFETCH commands: ring entries, row lists, the PF counters and STATUS.PF_BUSY."""

from dataclasses import dataclass

from nh_model import Fmt, JobDesc, Opcode

from . import regs

PF_NAMES = ("rows", "skipped", "rows_dropped", "present", "fetched", "dropped")
SECTOR = 64
# Byte addresses this far apart share a set (512 sets of 64-byte sectors)
SET_SPAN = 512 * SECTOR
# Hinted tables of hint_table are FP32 rows of D = 16 on sector boundaries, so every row is one sector
HINT_DIM = 16
PF_IDLE_CYCLES = 20_000
COUNTER_MASK = 0xFFFF_FFFF


def region_sectors(table):
    """Every sector that a row of the table overlaps."""
    first = table.base // SECTOR
    last = (table.row_address(table.last_row) + table.row_size - 1) // SECTOR
    return set(range(first, last + 1))


async def hint_table(env, number, rows, base=None):
    """Commit an FP32 table of one-sector rows; returns its descriptor."""
    if base is None:
        base = env.alloc(rows * SECTOR, SET_SPAN)
    table = env.new_table(rows, HINT_DIM, Fmt.FP32, stride=SECTOR, base=base)
    await env.write_table(number, table)
    return table


def row_sectors(table, rows):
    """Sectors of one-sector rows."""
    return {table.row_address(row) // SECTOR for row in rows}


def list_read(env, desc, position):
    """(first position, address, beats) of the first list read of desc that holds this list position."""
    size = desc.elem_bytes
    target = desc.indices + size * position
    for _, _, address, beats in env.ctrl_reads:
        if address <= target < address + 32 * beats:
            return max(0, (address - desc.indices) // size), address, beats
    env.fail(f"no control read held list position {position} of the command with tag {desc.tag:#x}")


def reads_in(env, sectors, first=0):
    """Read-port reads of the given sectors from entry first of the memory model's log on."""
    return [read for read in env.hbm.log[first:] if read.address // SECTOR in sectors]


@dataclass
class PfCounts:
    rows: int = 0
    skipped: int = 0
    rows_dropped: int = 0
    present: int = 0
    fetched: int = 0
    dropped: int = 0

    @property
    def sectors(self):
        return self.present + self.fetched + self.dropped

    def minus(self, other):
        return PfCounts(*[(getattr(self, n) - getattr(other, n)) & COUNTER_MASK for n in PF_NAMES])

    def __str__(self):
        return ", ".join(f"{n} {getattr(self, n)}" for n in PF_NAMES)


def prefetch_desc(table, list_at, count, tag, idx64=0):
    """Ring entry of a PREFETCH. COUNT sits where a job has BAGS and LIST where it has INDICES."""
    return JobDesc(opcode=Opcode.PREFETCH, table=table, idx64=idx64, tag=tag, bags=count, indices=list_at)


def write_row_list(env, rows, idx64=0, address=None, shift=None):
    """Write signed row numbers as int32 or int64 elements; returns the list address."""
    size = 8 if idx64 else 4
    if address is None:
        if shift is None:
            shift = env.rng.choice([0, size, 32 - size, 32])
        address = env.alloc(size * max(len(rows), 1), 64, shift)
    mask = (1 << 8 * size) - 1
    env.mem.write(address, b"".join((row & mask).to_bytes(size, "little") for row in rows))
    return address


def make_prefetch(env, table, rows, tag, idx64=0, count=None, **kwargs):
    """A PREFETCH of table over rows, with its list in memory. count overrides len(rows)."""
    list_at = write_row_list(env, rows, idx64, **kwargs)
    return prefetch_desc(table, list_at, len(rows) if count is None else count, tag, idx64)


async def read_pf_counters(env):
    values = [await env.read(address) for address in regs.PF_COUNTERS]
    return PfCounts(*values)


async def clear_pf_counters(env):
    for address in regs.PF_COUNTERS:
        await env.write(address, 0)


async def pf_busy(env):
    return bool(await env.read(regs.STATUS) & regs.STATUS_PF_BUSY)


async def wait_pf_idle(env, max_cycles=PF_IDLE_CYCLES, poll=32):
    """Wait until STATUS.PF_BUSY reads 0; fails after max_cycles."""
    start = env.cycle
    while await pf_busy(env):
        if env.cycle - start > max_cycles:
            env.fail(f"STATUS.PF_BUSY still 1 after {max_cycles} cycles")
        await env.idle(poll)
    return env.cycle - start


class Hints:
    """Expected PF counts of the commands a test submits through it.

    A command that nothing drops adds its looked-up rows, skipped rows and
    sectors, and one dropped while pending adds its COUNT to the dropped
    rows. A command that may be dropped (by a newer command of its queue,
    a register write or a failed list read) makes the counts loose: then
    only looked up + skipped + dropped rows add up to the COUNTs, and its
    INDEX_SKIPPED records become optional.
    """

    def __init__(self, env):
        self.env = env
        self.base = None
        self.rows = 0
        self.skipped = 0
        self.sectors = 0
        self.rows_dropped = 0
        self.count_total = 0
        self.loose = False
        self.commands = []
        self.idle_cycles = PF_IDLE_CYCLES
        env.hints = self

    async def start(self):
        """Take the counters as they are as the base of the comparison."""
        self.base = await read_pf_counters(self.env)
        self.rows = 0
        self.skipped = 0
        self.sectors = 0
        self.rows_dropped = 0
        self.count_total = 0
        self.loose = False

    async def submit(self, queue, desc, may_drop=False, dropped=False, ring=True, result=None):
        """Submit a PREFETCH and expect its hand-off completion and, when it passes, its records.

        dropped says that the command is sure to be dropped while it is still
        pending, so all its rows count in PF_ROWS_DROPPED and it writes no
        record. result replaces the model's own, as for a table whose
        descriptor word is uncorrectable.
        """
        env = self.env
        if result is None:
            result = env.expect_result(queue, desc)
        hint = result.prefetch
        if hint is not None:
            self.count_total += desc.bags
            if dropped:
                self.rows_dropped += desc.bags
                result.errors = []
            elif may_drop:
                self.loose = True
                env.optional_errors.extend(result.errors)
                result.errors = []
            else:
                self.rows += hint.rows
                self.skipped += len(hint.skipped)
                self.sectors += hint.sectors
        job = await env.submit(queue, desc, results=[result], ring=ring)
        self.commands.append((queue, desc, result, may_drop))
        return job

    def read_errors(self, result, faults, present=()):
        """Expect the records of the failed hint reads of a command that ran undropped."""
        records = result.prefetch.read_errors(faults, present)
        self.env.expected_errors.extend(records)
        return records

    async def wait_idle(self, max_cycles=None):
        return await wait_pf_idle(self.env, max_cycles or self.idle_cycles)

    async def check(self, max_cycles=None):
        """Wait for PF_BUSY to fall and compare the counters with the commands; returns the counts seen."""
        env = self.env
        await self.wait_idle(max_cycles)
        seen = (await read_pf_counters(env)).minus(self.base or PfCounts())
        problems = []
        if self.loose:
            total = seen.rows + seen.skipped + seen.rows_dropped
            if total != self.count_total:
                problems.append(f"PF_ROWS + PF_SKIPPED + PF_ROWS_DROPPED grew by {total}, the commands' "
                                f"COUNTs add up to {self.count_total} ({seen})")
        else:
            for name in ("rows", "skipped"):
                if getattr(seen, name) != getattr(self, name):
                    problems.append(f"PF_{name.upper()} grew by {getattr(seen, name)}, expected "
                                    f"{getattr(self, name)}")
            if seen.rows_dropped != self.rows_dropped:
                problems.append(f"PF_ROWS_DROPPED grew by {seen.rows_dropped}, expected {self.rows_dropped}")
            if seen.sectors != self.sectors:
                problems.append(f"PF_PRESENT + PF_FETCHED + PF_DROPPED grew by {seen.sectors} ({seen}), "
                                f"the looked-up rows have {self.sectors} sectors")
        env.dut._log.info(f"PF counters grew by: {seen}")
        if problems:
            for problem in problems:
                env.dut._log.error(problem)
            env.fail(problems[0])
        return seen
