"""Delta-encoded index jobs through the model, with values worked out by hand."""

import struct

import pytest

from nh_model import (VERSION, CompletionRecord, EarlyEnd, ErrorRecord, Fmt, JobDesc, JobModel, OutFmt, Pool,
                      Reason, SparseMemory, Status, TableDesc, check_early_end, decode_delta, poison_row)

TABLE = 0x10_0000
OFFSETS = 0x20_0000
CODES = 0x30_0000
WEIGHTS = 0x40_0000
OUT = 0x50_0000
BASES = 0x60_0000
CODE_FORMATS = {0: "b", 1: "h", 2: "i"}


def f32s(*values):
    return struct.pack(f"<{len(values)}f", *values)


def setup(rows, last_row=None, base=TABLE, stride=64, offsets=(0,), codes=(), bases=(), code_w=0, idx64=False,
          weights=()):
    """A table whose rows sit at the given row numbers ({row: bytes}), and a delta job's arrays."""
    memory = SparseMemory()
    top = max(rows) if rows else 0
    table = TableDesc(base=base, last_row=top if last_row is None else last_row, stride=stride, dim=4,
                      fmt=Fmt.FP32)
    for number, row in rows.items():
        memory.write(table.row_address(number), row)
    memory.write(OFFSETS, struct.pack(f"<{len(offsets)}{'q' if idx64 else 'i'}", *offsets))
    memory.write(CODES, struct.pack(f"<{len(codes)}{CODE_FORMATS[code_w]}", *codes))
    memory.write(BASES, struct.pack(f"<{len(bases)}I", *bases))
    memory.write(WEIGHTS, f32s(*weights))
    return memory, table


def job(**fields):
    base = dict(opcode=1, table=3, tag=0x66, offsets=OFFSETS, indices=CODES, weights=WEIGHTS, out_base=OUT,
                out_stride=64, delta=1, bases=BASES)
    base.update(fields)
    return JobDesc(**base)


def test_version():
    assert VERSION == 0x00010300


def test_descriptor_fields():
    desc = job(code_w=2, bases=0xABCD_1234_5678, bags=3)
    data = desc.encode()
    word0 = int.from_bytes(data[0:4], "little")
    assert (word0 >> 24) & 1 == 1 and (word0 >> 25) & 3 == 2
    assert int.from_bytes(data[48:52], "little") == 0x1234_5678
    assert int.from_bytes(data[52:56], "little") == 0xABCD
    decoded = JobDesc.decode(data)
    assert (decoded.delta, decoded.code_w, decoded.bases) == (1, 2, 0xABCD_1234_5678)
    assert decoded.encode() == data


def test_decode_wraps_and_sign_extends():
    # The example of the specification: 8-bit codes, base 0xFFFF_FFFE
    assert decode_delta(0xFFFF_FFFE, [1, -3, 5, 0x7F]) == [0xFFFF_FFFF, 0xFFFF_FFFC, 0x1, 0x80]
    assert decode_delta(0, [-1]) == [0xFFFF_FFFF]
    assert decode_delta(0x7FFF_FFFF, [1, 0x7FFF_FFFF, 1]) == [0x8000_0000, 0xFFFF_FFFF, 0]


def test_specification_example_skip():
    rows = {1: f32s(1, 2, 3, 4), 99: f32s(9, 9, 9, 9)}
    memory, table = setup(rows, offsets=(0, 4), codes=(1, -3, 5, 0x7F), bases=(0xFFFF_FFFE,))
    result = JobModel(memory).run(job(bags=1, skip=1), 2, table)
    assert result.bags[0].data == f32s(1, 2, 3, 4)
    assert result.completion == CompletionRecord(status=Status.OK, opcode=1, queue=2, tag=0x66, bags_out=1,
                                                 skipped=3)
    assert [(e.reason, e.index) for e in result.errors] == [
        (Reason.INDEX_SKIPPED, 0xFFFF_FFFF), (Reason.INDEX_SKIPPED, 0xFFFF_FFFC), (Reason.INDEX_SKIPPED, 0x80)]


def test_specification_example_poison():
    rows = {1: f32s(1, 2, 3, 4), 99: f32s(9, 9, 9, 9)}
    memory, table = setup(rows, offsets=(0, 4), codes=(1, -3, 5, 0x7F), bases=(0xFFFF_FFFE,))
    result = JobModel(memory).run(job(bags=1), 2, table)
    assert result.bags[0].poisoned and result.bags[0].data == poison_row(OutFmt.FP32, 4)
    assert (result.completion.status, result.completion.reason, result.completion.index) == (
        Status.ERROR, Reason.INDEX_OOR, 0xFFFF_FFFF)
    # Zero-extended, never sign-extended, also in an int32 job
    assert result.errors[0] == ErrorRecord(Reason.INDEX_OOR, 2, 0x66, 0, 3, 0xFFFF_FFFF)
    assert len(result.errors) == 3


def test_full_table_rows_in_range_in_int32_job():
    # LAST_ROW 0xFFFF_FFFF: every row number is in range, even those an int32 index would call negative
    rows = {0x7FFF_FFFF: f32s(1, 0, 0, 0), 0x8000_0000: f32s(0, 2, 0, 0), 0xFFFF_FFFF: f32s(0, 0, 4, 0)}
    memory, table = setup(rows, base=0, stride=16, last_row=0xFFFF_FFFF, offsets=(0, 3), codes=(0, 1, 0x7FFF_FFFF),
                          bases=(0x7FFF_FFFF,), code_w=2)
    result = JobModel(memory).run(job(bags=1, code_w=2), 0, table)
    assert result.bags[0].data == f32s(1, 2, 4, 0)
    assert result.errors == []


@pytest.mark.parametrize("code_w", [0, 1, 2])
@pytest.mark.parametrize("idx64", [False, True])
def test_code_widths_and_bags(code_w, idx64):
    rows = {r: f32s(r, 1, -r, 0.5) for r in range(11)}
    # Bag 0 steps back with negative codes, bag 1 is empty (its base unused), bag 2 skips row 11
    codes = (3, -2, 4, 2, 9, -7)
    memory, table = setup(rows, offsets=(0, 3, 3, 6), codes=codes, bases=(5, 0xDEAD_BEEF, 0), code_w=code_w,
                          idx64=idx64)
    result = JobModel(memory).run(job(bags=3, code_w=code_w, idx64=int(idx64), skip=1), 0, table)
    assert result.bags[0].data == f32s(8 + 6 + 10, 3, -24, 1.5)
    assert result.bags[1].data == f32s(0, 0, 0, 0)
    assert result.bags[2].data == f32s(2 + 4, 2, -6, 1.0)
    assert result.completion.skipped == 1
    assert [(e.reason, e.bag, e.index) for e in result.errors] == [(Reason.INDEX_SKIPPED, 2, 11)]


def test_weighted_sum_and_mean():
    rows = {r: f32s(r, 2 * r, 1, -1) for r in range(8)}
    memory, table = setup(rows, offsets=(0, 3), codes=(1, 2, -1), bases=(0,), weights=(2.0, 0.5, -1.0))
    model = JobModel(memory)
    assert model.run(job(bags=1, pool=Pool.WSUM, has_weights=1), 0, table).bags[0].data == f32s(
        2 + 1.5 - 2, 4 + 3 - 4, 1.5, -1.5)
    assert model.run(job(bags=1, pool=Pool.MEAN), 0, table).bags[0].data == f32s(2, 4, 1, -1)


def test_absolute_job_ignores_delta_fields():
    memory = SparseMemory()
    table = TableDesc(base=TABLE, last_row=3, stride=64, dim=4, fmt=Fmt.FP32)
    memory.write(table.row_address(2), f32s(1, 2, 3, 4))
    memory.write(OFFSETS, struct.pack("<2i", 0, 1))
    memory.write(CODES, struct.pack("<i", 2))
    desc = job(bags=1, delta=0, code_w=3, bases=0x1233)
    assert JobModel(memory).field_check(desc, table) == Reason.NONE
    assert JobModel(memory).run(desc, 0, table).bags[0].data == f32s(1, 2, 3, 4)


@pytest.mark.parametrize("fields,reason", [
    # Codes need only their own alignment
    (dict(code_w=0, indices=CODES + 1), Reason.NONE),
    (dict(code_w=1, indices=CODES + 2), Reason.NONE),
    (dict(code_w=1, indices=CODES + 1), Reason.BAD_FIELD),
    (dict(code_w=2, indices=CODES + 4), Reason.NONE),
    (dict(code_w=2, indices=CODES + 2), Reason.BAD_FIELD),
    (dict(code_w=2, idx64=1, indices=CODES + 4), Reason.NONE),
    (dict(code_w=3), Reason.BAD_FIELD),
    (dict(bases=BASES + 4), Reason.NONE),
    (dict(bases=BASES + 2), Reason.BAD_FIELD),
    # Without DELTA the index alignment is the element's again
    (dict(delta=0, indices=CODES + 1), Reason.BAD_FIELD),
    (dict(delta=0, code_w=3, bases=BASES + 1), Reason.NONE),
    # Check 1 before NO_WEIGHTS, NO_WEIGHTS before the output check, which needs the table
    (dict(code_w=3, pool=Pool.WSUM), Reason.BAD_FIELD),
    (dict(pool=Pool.WSUM, out_stride=8), Reason.NO_WEIGHTS),
    (dict(out_stride=8), Reason.BAD_FIELD),
])
def test_dispatch_checks(fields, reason):
    memory, table = setup({0: f32s(1, 1, 1, 1)}, offsets=(0, 1), codes=(0,), bases=(0,))
    desc = job(bags=2, **fields)
    assert JobModel(memory).field_check(desc, table) == reason


def test_dispatch_order_against_table():
    memory, table = setup({0: f32s(1, 1, 1, 1)}, offsets=(0, 1), codes=(0,), bases=(0,))
    model = JobModel(memory)
    # A bad field rejects a job on an invalid table with BAD_FIELD, a short stride with TABLE_INVALID
    assert model.run(job(bags=1, bases=BASES + 1), 0, None).completion.reason == Reason.BAD_FIELD
    assert model.run(job(bags=1, out_stride=8), 0, None).completion.reason == Reason.TABLE_INVALID
    assert model.run(job(bags=1, out_stride=8, pool=Pool.WSUM), 0, table).completion.reason == Reason.NO_WEIGHTS


def test_row_faults_carry_the_decoded_row():
    rows = {r: f32s(1, 1, 1, 1) for r in range(4)}
    memory, table = setup(rows, offsets=(0, 2), codes=(3, -1), bases=(0xFFFF_FFFF,))
    model = JobModel(memory, row_faults={table.row_address(2) // 64: Reason.ROW_DECERR})
    result = model.run(job(bags=1), 1, table)
    assert (result.completion.reason, result.completion.index) == (Reason.ROW_DECERR, 2)


def early_record(bags_out, bags_poisoned, index=0, skipped=0):
    return CompletionRecord(status=Status.REJECTED, opcode=1, reason=Reason.CSR_READ, bags_out=bags_out,
                            bags_poisoned=bags_poisoned, index=index, skipped=skipped)


def test_early_end_on_a_base():
    rows = {0: f32s(1, 1, 1, 1)}
    offsets = tuple(range(0, 41, 2))
    memory, table = setup(rows, offsets=offsets, codes=(0,) * 40, bases=(0,) * 20)
    result = JobModel(memory).run(job(bags=20), 0, table)
    good = [(b.bag, False, b.data) for b in result.bags]
    poison = [(b.bag, True, poison_row(OutFmt.FP32, 4)) for b in result.bags]
    base = EarlyEnd(Status.REJECTED, Reason.CSR_READ, "base", first_position=8)

    def problems(observed, record, early=base):
        return check_early_end(result, observed, record, early)[0]

    # Bases 8 to 15 failed: k <= 8, and j from k - 16 on
    assert problems(good[:8], early_record(8, 0, index=8)) == []
    assert problems(good[:5] + poison[5:8], early_record(8, 3, index=8)) == []
    assert problems(good[:3], early_record(3, 0, index=8)) == []
    assert problems([], early_record(0, 0, index=8)) == []
    assert problems(good[:8] + poison[8:9], early_record(9, 1, index=8))
    assert problems(good[:8], early_record(8, 0, index=9))
    assert problems(good[:8], early_record(8, 0, index=0))
    # A read below BASES: positions below 0 do not count
    below = EarlyEnd(Status.REJECTED, Reason.CSR_READ, "base", first_position=-3)
    assert problems([], early_record(0, 0, index=0), below) == []
    # No first position known: the record's own p bounds k
    loose = EarlyEnd(Status.REJECTED, Reason.CSR_READ, "base")
    assert problems(good[:12], early_record(12, 0, index=16), loose) == []
    assert problems(good[:12], early_record(12, 0, index=20), loose)
