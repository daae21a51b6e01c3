"""Expected outcome of a PREFETCH command that passed its dispatch checks."""

from dataclasses import dataclass, field

from .formats import SECTOR_BYTES, Reason, sectors
from .records import ErrorRecord

MAX_COUNT = 0xFFFF


def _signed(value, width):
    return value - (1 << width) if value >> (width - 1) else value


def read_list(memory, desc):
    """The COUNT signed row numbers of a command's list."""
    size = desc.elem_bytes
    data = memory.read(desc.indices, desc.bags * size) if desc.bags else b""
    return [_signed(int.from_bytes(data[k * size:(k + 1) * size], "little"), 8 * size) for k in range(desc.bags)]


@dataclass
class PrefetchResult:
    desc: object
    queue: int
    table: object
    # List position and row number of every row looked up, in list order
    looked_up: list = field(default_factory=list)
    # List positions of the rows skipped as out of range
    skipped: list = field(default_factory=list)
    # Sector numbers of the hint lookups, row by row and in address order within a row
    lookups: list = field(default_factory=list)
    # INDEX_SKIPPED records in list order
    errors: list = field(default_factory=list)

    @property
    def rows(self):
        """What PF_ROWS grows by."""
        return len(self.looked_up)

    @property
    def sectors(self):
        """What PF_PRESENT + PF_FETCHED + PF_DROPPED grow by once the command finished undropped."""
        return len(self.lookups)

    def read_errors(self, faults, present=()):
        """One record per failed hint read: faults maps a sector number to ROW_SLVERR, ROW_DECERR or
        ROW_TIMEOUT, and present holds the sectors the hints find valid, which make no read."""
        records = []
        done = set()
        for sector in self.lookups:
            if sector in faults and sector not in present and sector not in done:
                done.add(sector)
                records.append(ErrorRecord(faults[sector], self.queue, self.desc.tag, 0, self.desc.table,
                                           sector * SECTOR_BYTES))
        return records


def run_prefetch(memory, desc, queue, table):
    """Rows, skips, lookups and records of a command on the table snapshot it took at dispatch."""
    result = PrefetchResult(desc=desc, queue=queue, table=table)
    for position, row in enumerate(read_list(memory, desc)):
        if row < 0 or row > table.last_row:
            result.skipped.append(position)
            result.errors.append(ErrorRecord(Reason.INDEX_SKIPPED, queue, desc.tag, 0, desc.table, position))
            continue
        result.looked_up.append((position, row))
        result.lookups += sectors(table.row_address(row), table.row_size)
    return result
