"""PREFETCH commands through the model, with values worked out by hand."""

import struct

from nh_model import (CompletionRecord, ErrorRecord, Fmt, JobDesc, JobModel, Reason, SparseMemory, Status,
                      TableDesc)

TABLE = 0x10_0000
LIST = 0x30_0000


def command(count, idx64=0, list_at=LIST, tag=0x77, table=5):
    return JobDesc(opcode=4, table=table, idx64=idx64, tag=tag, bags=count, indices=list_at)


def setup(rows, idx64=0, last_row=9, stride=64, dim=16, fmt=Fmt.FP32, base=TABLE):
    memory = SparseMemory()
    memory.write(LIST, struct.pack(f"<{len(rows)}{'q' if idx64 else 'i'}", *rows))
    return memory, TableDesc(base=base, last_row=last_row, stride=stride, dim=dim, fmt=fmt)


def test_hand_off_record_and_rows():
    memory, table = setup([3, -1, 10, 9, 0])
    result = JobModel(memory).run(command(5), 2, table)
    assert result.completion == CompletionRecord(status=Status.OK, opcode=4, queue=2, tag=0x77)
    assert result.bags == [] and result.sectors == 0
    hint = result.prefetch
    assert hint.looked_up == [(0, 3), (3, 9), (4, 0)]
    assert hint.skipped == [1, 2]
    assert hint.lookups == [(TABLE + 3 * 64) // 64, (TABLE + 9 * 64) // 64, TABLE // 64]
    assert result.errors == [ErrorRecord(Reason.INDEX_SKIPPED, 2, 0x77, 0, 5, 1),
                             ErrorRecord(Reason.INDEX_SKIPPED, 2, 0x77, 0, 5, 2)]


def test_int64_rows_and_sectors_per_row():
    # An INT8 row of dimension 128 is 136 bytes, so at offset 40 it touches three sectors
    rows = [1 << 32, -(1 << 40), 2]
    memory, table = setup(rows, idx64=1, last_row=(1 << 32) - 1, stride=136, dim=128, fmt=Fmt.INT8, base=TABLE + 40)
    hint = JobModel(memory).run(command(3, idx64=1), 0, table).prefetch
    assert hint.skipped == [0, 1]
    start = TABLE + 40 + 2 * 136
    assert hint.lookups == [start // 64, start // 64 + 1, start // 64 + 2]
    assert hint.rows == 1 and hint.sectors == 3


def test_count_zero_reads_nothing():
    memory, table = setup([1, 2])
    result = JobModel(memory).run(command(0), 1, table)
    assert result.completion.status == Status.OK
    assert result.prefetch.rows == 0 and result.prefetch.sectors == 0 and result.errors == []


def test_rejections():
    memory, table = setup([1])
    model = JobModel(memory)
    result = model.run(command(1, list_at=LIST + 2), 3, table)
    assert result.completion == CompletionRecord(status=Status.REJECTED, opcode=4, reason=Reason.BAD_FIELD,
                                                 queue=3, tag=0x77)
    assert result.errors == [ErrorRecord(Reason.BAD_FIELD, 3, 0x77, 0, 5, 0)] and result.prefetch is None
    # A list aligned to 4 but not 8 fails only with IDX64
    assert model.run(command(1, idx64=1, list_at=LIST + 4), 3, table).completion.reason == Reason.BAD_FIELD
    assert model.run(command(1, list_at=LIST + 4), 3, table).completion.status == Status.OK
    result = model.run(command(1), 3, None, Reason.TABLE_ECC)
    assert result.completion.reason == Reason.TABLE_ECC
    assert result.errors == [ErrorRecord(Reason.TABLE_ECC, 3, 0x77, 0, 5, 0)]


def test_hint_read_records():
    memory, table = setup([0, 1, 2])
    hint = JobModel(memory).run(command(3), 4, table).prefetch
    sector = TABLE // 64
    faults = {sector + 1: Reason.ROW_DECERR, sector + 2: Reason.ROW_TIMEOUT}
    assert hint.read_errors(faults) == [ErrorRecord(Reason.ROW_DECERR, 4, 0x77, 0, 5, TABLE + 64),
                                        ErrorRecord(Reason.ROW_TIMEOUT, 4, 0x77, 0, 5, TABLE + 128)]
    assert hint.read_errors(faults, present={sector + 1}) == [
        ErrorRecord(Reason.ROW_TIMEOUT, 4, 0x77, 0, 5, TABLE + 128)]
