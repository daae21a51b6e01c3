"""Whole jobs through the model, with values worked out by hand."""

import struct

import pytest

from nh_model import (CompletionRecord, EarlyEnd, ErrorRecord, Fmt, JobDesc, JobModel, OutFmt, Pool, Reason,
                      SparseMemory, Status, TableDesc, check_early_end, fp8_class, invalidated_sectors, poison_row,
                      tuser_pack)

TABLE = 0x10_0000
OFFSETS = 0x20_0000
INDICES = 0x30_0000
WEIGHTS = 0x40_0000
OUT = 0x50_0000


def f32s(*values):
    return struct.pack(f"<{len(values)}f", *values)


def words(*bits):
    return b"".join(b.to_bytes(4, "little") for b in bits)


def setup(rows, fmt=Fmt.FP32, dim=4, stride=None, offsets=(0,), indices=(), weights=(), idx64=False):
    memory = SparseMemory()
    table = TableDesc(base=TABLE, last_row=len(rows) - 1, stride=stride or 64, dim=dim, fmt=fmt)
    for number, row in enumerate(rows):
        memory.write(table.row_address(number), row)
    kind = "q" if idx64 else "i"
    memory.write(OFFSETS, struct.pack(f"<{len(offsets)}{kind}", *offsets))
    memory.write(INDICES, struct.pack(f"<{len(indices)}{kind}", *indices))
    memory.write(WEIGHTS, f32s(*weights))
    return memory, table


def job(**fields):
    base = dict(opcode=1, table=3, tag=0x55, offsets=OFFSETS, indices=INDICES, weights=WEIGHTS, out_base=OUT,
                out_stride=64)
    base.update(fields)
    return JobDesc(**base)


def test_fp32_sum_zero_signs_and_subnormals():
    rows = [words(0x3F800000, 0x40000000, 0x80000000, 0x00000001),
            words(0x3F000000, 0xC0000000, 0x80000000, 0x00000001)]
    memory, table = setup(rows, offsets=(0, 2), indices=(0, 1))
    result = JobModel(memory).run(job(bags=1), 2, table)
    assert result.bags[0].data == words(0x3FC00000, 0x00000000, 0x00000000, 0x00000002)
    assert result.completion == CompletionRecord(status=Status.OK, opcode=1, queue=2, tag=0x55, bags_out=1)
    assert result.errors == []


def test_negative_zero_under_each_mode():
    rows = [words(0x80000000, 0x80000000, 0x80000000, 0x80000000)]
    memory, table = setup(rows, offsets=(0, 1), indices=(0,), weights=(1.0,))
    model = JobModel(memory)
    assert model.run(job(bags=1, pool=Pool.SUM), 0, table).bags[0].data == words(0, 0, 0, 0)
    assert model.run(job(bags=1, pool=Pool.MEAN), 0, table).bags[0].data == words(0, 0, 0, 0)
    assert model.run(job(bags=1, pool=Pool.WSUM, has_weights=1), 0, table).bags[0].data == words(0, 0, 0, 0)
    assert model.run(job(bags=1, pool=Pool.MAX), 0, table).bags[0].data == words(*[0x80000000] * 4)


def test_int8_and_int4_dequantization():
    int8 = bytes([0, 1, 255, 7]) + f32s(0.5, -1.0)
    memory, table = setup([int8], fmt=Fmt.INT8, offsets=(0, 1), indices=(0,))
    result = JobModel(memory).run(job(bags=1), 0, table)
    assert result.bags[0].data == f32s(-1.0, -0.5, 126.5, 2.5)

    int4 = bytes([0x21, 0xF3, 0xAA, 0xAA]) + f32s(2.0, 0.25)
    memory, table = setup([int4], fmt=Fmt.INT4, offsets=(0, 1), indices=(0,))
    result = JobModel(memory).run(job(bags=1), 0, table)
    assert result.bags[0].data == f32s(2.25, 4.25, 6.25, 30.25)


def test_int8_single_rounding():
    # 3 x (1 + 2^-23) + 2^-22 is a tie that rounds once to 0x40400002; rounding the product first gives 0x40400003
    scale = 0x3F800001
    row = bytes([3, 0, 0, 0]) + words(scale, 0x34800000)
    memory, table = setup([row], fmt=Fmt.INT8, offsets=(0, 1), indices=(0,))
    result = JobModel(memory).run(job(bags=1), 0, table)
    assert result.bags[0].data[:4] == words(0x40400002)


def test_fp16_and_bf16_rows_and_outputs():
    fp16 = struct.pack("<4e", 1.0, -2.0, 65504.0, 0.5)
    memory, table = setup([fp16, fp16], fmt=Fmt.FP16, offsets=(0, 2), indices=(0, 1))
    model = JobModel(memory)
    assert model.run(job(bags=1), 0, table).bags[0].data == f32s(2.0, -4.0, 131008.0, 1.0)
    # 131008 overflows FP16, and BF16 keeps 8 bits
    assert model.run(job(bags=1, out_fmt=OutFmt.FP16), 0, table).bags[0].data == bytes.fromhex(
        "0040" "00c4" "007c" "003c")
    assert model.run(job(bags=1, out_fmt=OutFmt.BF16), 0, table).bags[0].data == bytes.fromhex(
        "0040" "80c0" "0048" "803f")

    bf16 = bytes.fromhex("803f" "c1ff" "0000" "0080")
    memory, table = setup([bf16], fmt=Fmt.BF16, offsets=(0, 1), indices=(0,))
    assert JobModel(memory).run(job(bags=1), 0, table).bags[0].data == words(
        0x3F800000, 0x7FC00000, 0, 0)


def test_fp8_rows():
    # E4M3: 1, -2, 448, 2^-9 and E5M2: 1, -2, 57344, 2^-16; row size D, no scale or bias
    e4m3 = bytes([0x38, 0xC0, 0x7E, 0x01])
    memory, table = setup([e4m3, e4m3], fmt=Fmt.FP8_E4M3, offsets=(0, 2), indices=(0, 1))
    assert table.row_size == 4
    model = JobModel(memory)
    assert model.run(job(bags=1), 0, table).bags[0].data == words(0x40000000, 0xC0800000, 0x44600000, 0x3B800000)
    assert model.run(job(bags=1, pool=Pool.MAX), 0, table).bags[0].data == words(0x3F800000, 0xC0000000,
                                                                                0x43E00000, 0x3B000000)

    e5m2 = bytes([0x3C, 0xC0, 0x7B, 0x01])
    memory, table = setup([e5m2, e5m2], fmt=Fmt.FP8_E5M2, offsets=(0, 2), indices=(0, 1))
    assert JobModel(memory).run(job(bags=1), 0, table).bags[0].data == words(0x40000000, 0xC0800000, 0x47E00000,
                                                                               0x38000000)


def test_fp8_classes_and_pooled_rows():
    assert [fp8_class(Fmt.FP8_E4M3, c) for c in (0x80, 0x07, 0x08, 0x7E, 0xFF)] == [
        "zero", "subnormal", "normal", "largest", "nan"]
    assert [fp8_class(Fmt.FP8_E5M2, c) for c in (0x00, 0x83, 0x04, 0xFB, 0x7C, 0x7D)] == [
        "zero", "subnormal", "normal", "largest", "infinity", "nan"]
    memory, table = setup([bytes(4)] * 3, fmt=Fmt.FP8_E5M2, offsets=(0, 3), indices=(2, 9, 0))
    result = JobModel(memory).run(job(bags=1, skip=1), 0, table)
    assert result.bags[0].pooled == [2, 0]


def test_fp8_specials():
    # NaN, infinities and -0 under sum and max. The sum starts at +0, which absorbs -0.
    e5m2 = [bytes([0x7C, 0x7D, 0x80, 0xFC]), bytes([0xFC, 0x3C, 0x80, 0x00])]
    memory, table = setup(e5m2, fmt=Fmt.FP8_E5M2, offsets=(0, 2), indices=(0, 1))
    model = JobModel(memory)
    assert model.run(job(bags=1), 0, table).bags[0].data == words(0x7FC00000, 0x7FC00000, 0x00000000, 0xFF800000)
    assert model.run(job(bags=1, pool=Pool.MAX), 0, table).bags[0].data == words(0x7F800000, 0x3F800000,
                                                                                0x80000000, 0x00000000)
    e4m3 = [bytes([0x7F, 0xFF, 0x80, 0x7E])]
    memory, table = setup(e4m3, fmt=Fmt.FP8_E4M3, offsets=(0, 1), indices=(0,))
    model = JobModel(memory)
    assert model.run(job(bags=1), 0, table).bags[0].data == words(0x7FC00000, 0x7FC00000, 0x00000000, 0x43E00000)
    assert model.run(job(bags=1, pool=Pool.MAX), 0, table).bags[0].data == words(0x7FC00000, 0x7FC00000,
                                                                                0x80000000, 0x43E00000)


def test_weighted_sum_and_mean_and_max():
    rows = [f32s(1.0, 2.0, 3.0, 4.0), f32s(3.0, -6.0, 0.0, 8.0), f32s(5.0, 1.0, 3.0, -4.0)]
    memory, table = setup(rows, offsets=(0, 3), indices=(0, 1, 2), weights=(2.0, 0.5, -1.0))
    model = JobModel(memory)
    assert model.run(job(bags=1, pool=Pool.WSUM, has_weights=1), 0, table).bags[0].data == f32s(
        -1.5, 0.0, 3.0, 16.0)
    assert model.run(job(bags=1, pool=Pool.MEAN), 0, table).bags[0].data == f32s(3.0, -1.0, 2.0, 8 / 3)
    assert model.run(job(bags=1, pool=Pool.MAX), 0, table).bags[0].data == f32s(5.0, 2.0, 3.0, 8.0)


def test_max_with_nan_rows():
    rows = [words(0x7F800001, 0x3F800000, 0x7FC00000, 0xFF800000), words(0xBF800000, 0x7FC00000, 0x7FC00000,
                                                                          0x80000000)]
    memory, table = setup(rows, offsets=(0, 2), indices=(0, 1))
    result = JobModel(memory).run(job(bags=1, pool=Pool.MAX), 0, table)
    assert result.bags[0].data == words(0xBF800000, 0x3F800000, 0x7FC00000, 0x80000000)


def test_empty_bags_and_zero_bag_job():
    rows = [f32s(1.0, 1.0, 1.0, 1.0)]
    memory, table = setup(rows, offsets=(0, 0, 1, 1), indices=(0,))
    model = JobModel(memory)
    for pool in Pool:
        result = model.run(job(bags=3, pool=pool, has_weights=1), 0, table)
        assert result.bags[0].data == bytes(16)
        assert result.bags[2].data == bytes(16)
    result = model.run(job(bags=0), 4, table)
    assert result.bags == [] and result.completion.status == Status.OK and result.errors == []


def test_out_of_range_skip_and_poison():
    rows = [f32s(1.0, 1.0, 1.0, 1.0), f32s(2.0, 2.0, 2.0, 2.0)]
    memory, table = setup(rows, offsets=(0, 3, 4), indices=(0, -1, 2, 1), idx64=True)
    model = JobModel(memory)

    skipped = model.run(job(bags=2, idx64=1, skip=1, tag=9), 5, table)
    assert skipped.bags[0].data == f32s(1.0, 1.0, 1.0, 1.0)
    assert skipped.completion == CompletionRecord(status=Status.OK, opcode=1, queue=5, tag=9, bags_out=2,
                                                  skipped=2)
    assert skipped.errors == [ErrorRecord(Reason.INDEX_SKIPPED, 5, 9, 0, 3, (1 << 64) - 1),
                              ErrorRecord(Reason.INDEX_SKIPPED, 5, 9, 0, 3, 2)]

    poisoned = model.run(job(bags=2, idx64=1, tag=9), 5, table)
    assert poisoned.bags[0].poisoned and poisoned.bags[0].data == poison_row(OutFmt.FP32, 4)
    assert not poisoned.bags[1].poisoned
    assert poisoned.completion == CompletionRecord(status=Status.ERROR, opcode=1, reason=Reason.INDEX_OOR,
                                                   queue=5, tag=9, bags_out=2, bags_poisoned=1,
                                                   index=(1 << 64) - 1, bag=0)
    assert len(poisoned.errors) == 2


def test_row_faults_and_first_cause():
    rows = [f32s(1.0, 1.0, 1.0, 1.0)] * 4
    memory, table = setup(rows, offsets=(0, 1, 3, 4), indices=(0, 3, 2, 2))
    model = JobModel(memory, row_faults={(TABLE + 2 * 64) // 64: Reason.ROW_DECERR})
    result = model.run(job(bags=3), 1, table)
    assert [bag.poisoned for bag in result.bags] == [False, True, True]
    assert result.completion.reason == Reason.ROW_DECERR
    assert (result.completion.bag, result.completion.index) == (1, 2)
    assert [e.reason for e in result.errors] == [Reason.ROW_DECERR, Reason.ROW_DECERR]


def test_sector_lookups():
    # INT8, D = 128: 136-byte rows at a stride of 136, so row 0 touches sectors 0 to 2 and row 1 sectors 2 to 4
    rows = [bytes(128) + f32s(1.0, 0.0)] * 3
    memory, table = setup(rows, fmt=Fmt.INT8, dim=128, stride=136, offsets=(0, 3, 5, 5),
                          indices=(0, 1, 0, 7, 2))
    result = JobModel(memory).run(job(bags=3, skip=1, dest=1), 0, table)
    assert [bag.sectors for bag in result.bags] == [3 + 3 + 3, 0 + 3, 0]
    assert result.sectors == 12

    # A failed row is still read and an out-of-range one is not
    memory, table = setup([f32s(1.0, 1.0, 1.0, 1.0)] * 4, stride=16, offsets=(0, 4), indices=(0, 3, 3, 9))
    model = JobModel(memory, row_faults={TABLE // 64: Reason.ROW_SLVERR})
    result = model.run(job(bags=1), 0, table)
    assert result.bags[0].poisoned and result.sectors == 3

    # Rows that straddle a sector boundary read two
    memory, table = setup([f32s(1.0, 1.0, 1.0, 1.0)] * 4, stride=64, offsets=(0, 2), indices=(1, 2))
    table.base += 56
    assert JobModel(memory).run(job(bags=1), 0, table).sectors == 4


@pytest.mark.parametrize("fields,reason", [
    (dict(opcode=0), Reason.BAD_FIELD),
    (dict(opcode=4), Reason.NONE),
    (dict(opcode=4, indices=INDICES + 2), Reason.BAD_FIELD),
    (dict(opcode=4, idx64=1, indices=INDICES + 4), Reason.BAD_FIELD),
    # A PREFETCH has no output to check
    (dict(opcode=4, out_fmt=3, out_stride=12), Reason.NONE),
    (dict(out_fmt=3), Reason.BAD_FIELD),
    (dict(offsets=OFFSETS + 2), Reason.BAD_FIELD),
    (dict(idx64=1, indices=INDICES + 4), Reason.BAD_FIELD),
    (dict(pool=Pool.WSUM, has_weights=1, weights=WEIGHTS + 2), Reason.BAD_FIELD),
    (dict(out_base=OUT + 2), Reason.BAD_FIELD),
    (dict(out_stride=60), Reason.BAD_FIELD),
    (dict(out_stride=12), Reason.BAD_FIELD),
    (dict(out_base=(1 << 48) - 64, out_stride=64), Reason.BAD_FIELD),
    (dict(pool=Pool.WSUM), Reason.NO_WEIGHTS),
    # BAD_FIELD comes first
    (dict(pool=Pool.WSUM, out_fmt=3), Reason.BAD_FIELD),
    # Stream output needs no output alignment
    (dict(dest=1, out_base=OUT + 2, out_stride=3), Reason.NONE),
])
def test_dispatch_checks(fields, reason):
    memory, table = setup([f32s(1, 2, 3, 4)], dim=16, offsets=(0, 1), indices=(0,))
    desc = job(bags=2, **fields)
    assert JobModel(memory).field_check(desc, table) == reason


def test_rejections_are_records():
    memory, table = setup([f32s(1, 2, 3, 4)], offsets=(0, 2, 1), indices=(0, 0))
    model = JobModel(memory)
    result = model.run(job(bags=2, tag=77), 6, table)
    assert result.completion == CompletionRecord(status=Status.REJECTED, opcode=1, reason=Reason.OFFSET_ORDER,
                                                 queue=6, tag=77, index=2)
    assert result.errors == [ErrorRecord(Reason.OFFSET_ORDER, 6, 77, 0, 3, 2)]
    result = model.run(job(bags=2, tag=78), 6, None)
    assert result.completion.reason == Reason.TABLE_INVALID and result.bags == []


def test_invalidate_completes_ok():
    memory, table = setup([f32s(1, 2, 3, 4)])
    result = JobModel(memory).run(JobDesc(opcode=2, tag=3, out_fmt=3, inv_start=0, inv_end=64), 7, None)
    assert result.completion == CompletionRecord(status=Status.OK, opcode=2, queue=7, tag=3)


def test_stream_packets():
    rows = [bytes(range(80))]
    memory, table = setup(rows, dim=20, offsets=(0, 1, 1), indices=(0,), stride=80)
    result = JobModel(memory).run(job(bags=2, dest=1, tag=0x1234), 3, table)
    packets = result.stream_packets()
    assert len(packets) == 2
    assert packets[0].tuser == tuser_pack(3, 0x1234, 0, 0)
    assert packets[1].tuser == tuser_pack(3, 0x1234, 1, 0)
    assert [(keep, last) for _, keep, last in packets[0].beats] == [((1 << 64) - 1, False), ((1 << 16) - 1, True)]
    assert packets[0].beats[0][0] + packets[0].beats[1][0][:16] == result.bags[0].data
    assert packets[0].beats[1][0][16:] == bytes(48)


def test_memory_rows_and_region():
    memory, table = setup([f32s(1, 2, 3, 4)], offsets=(0, 1, 1, 1), indices=(0,))
    result = JobModel(memory).run(job(bags=3, out_stride=100), 0, table)
    assert [address for address, _ in result.memory_rows()] == [OUT, OUT + 100, OUT + 200]
    assert result.output_region() == (OUT, OUT + 216)


def early_record(bags_out, bags_poisoned, index=0, skipped=0):
    return CompletionRecord(status=Status.REJECTED, opcode=1, reason=Reason.CSR_TIMEOUT, bags_out=bags_out,
                            bags_poisoned=bags_poisoned, index=index, skipped=skipped)


def test_early_end_bounds():
    rows = [f32s(1, 1, 1, 1)]
    offsets = tuple(range(0, 41, 2))
    memory, table = setup(rows, offsets=offsets, indices=(0,) * 40)
    result = JobModel(memory).run(job(bags=20), 0, table)
    good = [(b.bag, False, b.data) for b in result.bags]
    poison = [(b.bag, True, poison_row(OutFmt.FP32, 4)) for b in result.bags]
    bag = EarlyEnd(Status.REJECTED, Reason.CSR_TIMEOUT, "bag")

    def problems(observed, record, early=bag):
        return check_early_end(result, observed, record, early)[0]

    # A failed read for bag 5 (positions 10 and 11): j <= 5 < k and k - j <= 16
    assert problems(good[:5] + poison[5:6], early_record(6, 1, index=10)) == []
    assert problems(good[:3] + poison[3:8], early_record(8, 5, index=11)) == []
    assert problems(poison[:6], early_record(6, 6, index=10)) == []
    assert problems(good[:6], early_record(6, 0, index=10))
    assert problems(good[:5], early_record(5, 0, index=10))
    assert problems(good[:2] + poison[2:19], early_record(19, 17, index=10))
    assert problems(good[:5] + poison[5:6] + good[6:7] + poison[7:8], early_record(8, 2, index=10))
    assert problems(good[:5] + poison[5:6], early_record(6, 0, index=10))
    assert problems(good[:5] + poison[5:6], early_record(7, 1, index=10))
    assert problems(good[:5] + poison[5:6], early_record(6, 1, index=40))
    assert check_early_end(result, good[:3] + poison[3:8], early_record(8, 5, index=11), bag)[1] == 3

    # INDEX against the failed read: the first position of the read in its bag
    read = EarlyEnd(Status.REJECTED, Reason.CSR_TIMEOUT, "bag", first_position=8)
    assert problems(good[:5] + poison[5:6], early_record(6, 1, index=10), read) == []
    assert problems(good[:4] + poison[4:6], early_record(6, 2, index=8), read) == []
    assert problems(good[:4] + poison[4:6], early_record(6, 2, index=9), read)

    # Second offsets pass: k <= max(p - 1, 0)
    offsets_early = EarlyEnd(Status.REJECTED, Reason.CSR_READ, "offsets", first_position=8)
    assert problems(good[:7], early_record(7, 0, index=8), offsets_early) == []
    assert problems(good[:8], early_record(8, 0, index=8), offsets_early)
    assert problems(good[:7], early_record(7, 0, index=9), offsets_early)

    # Abort: INDEX zero and j < B
    abort = EarlyEnd(Status.ABORTED, Reason.ABORTED)
    assert problems([], early_record(0, 0), abort) == []
    assert problems(good[:10] + poison[10:12], early_record(12, 2), abort) == []
    assert problems(good, early_record(20, 0), abort)
    assert problems(good[:4], early_record(4, 0, index=3), abort)


def test_early_end_skipped():
    rows = [f32s(1, 1, 1, 1)]
    memory, table = setup(rows, offsets=(0, 2, 4, 6), indices=(0, 9, 0, 9, 0, 9))
    result = JobModel(memory).run(job(bags=3, skip=1, dest=1), 0, table)
    good = [(b.bag, False, b.data) for b in result.bags]
    poison = [(b.bag, True, poison_row(OutFmt.FP32, 4)) for b in result.bags]
    abort = EarlyEnd(Status.ABORTED, Reason.ABORTED)
    assert check_early_end(result, good[:1] + poison[1:2], early_record(2, 1, skipped=1), abort)[0] == []
    assert check_early_end(result, good[:1] + poison[1:2], early_record(2, 1, skipped=2), abort)[0] == []
    assert check_early_end(result, good[:1] + poison[1:2], early_record(2, 1, skipped=0), abort)[0]
    assert check_early_end(result, good[:1] + poison[1:2], early_record(2, 1, skipped=3), abort)[0]


def test_offsets_failure_rejects_with_no_output():
    memory, table = setup([f32s(1, 2, 3, 4)], offsets=(0, 1), indices=(0,))
    result = JobModel(memory).run(job(bags=1, tag=9), 2, table, offsets_failure=(Reason.CSR_READ, 0))
    assert result.completion == CompletionRecord(status=Status.REJECTED, opcode=1, reason=Reason.CSR_READ,
                                                 queue=2, tag=9)
    assert result.bags == [] and result.errors == [ErrorRecord(Reason.CSR_READ, 2, 9, 0, 3, 0)]


def test_offsets_failure_after_malformed_offsets_in_an_earlier_read():
    # o[3] < o[2]: a failed read from position 0 hides it, one from position 8 does not
    memory, table = setup([f32s(1, 2, 3, 4)], offsets=(0, 1, 2, 1) + tuple(range(2, 16)), indices=(0,) * 15)
    model = JobModel(memory)
    result = model.run(job(bags=17, tag=9), 2, table, offsets_failure=(Reason.CSR_READ, 0))
    assert (result.completion.status, result.completion.reason, result.completion.index) == \
        (Status.REJECTED, Reason.CSR_READ, 0)
    assert result.errors == [ErrorRecord(Reason.CSR_READ, 2, 9, 0, 3, 0)]
    result = model.run(job(bags=17, tag=9), 2, table, offsets_failure=(Reason.CSR_READ, 8))
    assert (result.completion.status, result.completion.reason, result.completion.index) == \
        (Status.REJECTED, Reason.OFFSET_ORDER, 3)
    assert result.bags == [] and result.errors == [ErrorRecord(Reason.OFFSET_ORDER, 2, 9, 0, 3, 3)]
    # The check at the failed position itself is not made
    result = model.run(job(bags=17, tag=9), 2, table, offsets_failure=(Reason.CSR_TIMEOUT, 3))
    assert (result.completion.reason, result.completion.index) == (Reason.CSR_TIMEOUT, 3)


def test_metadata_and_accumulator_errors_carry_index_zero():
    memory, table = setup([f32s(1, 2, 3, 4)] * 4, offsets=(0, 2, 4), indices=(1, 2, 3, 0))
    model = JobModel(memory)
    model.failed_rows = {(0, 2): Reason.META_ECC}
    model.failed_bags = {1: Reason.ACC_ECC}
    result = model.run(job(bags=2, tag=4), 5, table)
    assert [bag.poisoned for bag in result.bags] == [True, True]
    assert result.completion == CompletionRecord(status=Status.ERROR, opcode=1, reason=Reason.META_ECC, queue=5,
                                                 tag=4, bags_out=2, bags_poisoned=2, index=0, bag=0)
    assert result.errors == [ErrorRecord(Reason.META_ECC, 5, 4, 0, 3, 0), ErrorRecord(Reason.ACC_ECC, 5, 4, 1, 3, 0)]


def test_invalidated_sectors():
    top = 1 << 48
    last = top // 64 - 1
    assert list(invalidated_sectors(0x1004, 0x1081)) == [0x40, 0x41, 0x42]
    assert list(invalidated_sectors(0x1040, 0x1080)) == [0x41]
    assert list(invalidated_sectors(0x1040, 0x1040)) == []
    # An end in the last sector takes it in
    assert list(invalidated_sectors(top - 256, top - 40)) == [last - 3, last - 2, last - 1, last]
    assert list(invalidated_sectors(top - 256, top - 1)) == [last - 3, last - 2, last - 1, last]
    assert list(invalidated_sectors(top - 64, top - 1)) == [last]
    assert list(invalidated_sectors(top - 256, top - 64)) == [last - 3, last - 2, last - 1]
    # An end below the start wraps past the top
    assert list(invalidated_sectors(0xFFFF_FFFF_FFC8, 0x50)) == [last, 0, 1]
    assert list(invalidated_sectors(top - 1, 0)) == [last]


def test_invalidate_range_keeps_other_rows():
    memory, table = setup([f32s(1, 2, 3, 4), f32s(5, 6, 7, 8), f32s(9, 10, 11, 12)], offsets=(0, 1, 2, 3),
                          indices=(0, 1, 2))
    model = JobModel(memory)
    before = model.run(job(bags=3), 0, table)
    for row in range(3):
        memory.write(table.row_address(row), f32s(-1, -2, -3, -4))
    model.invalidate_range(table.row_address(1) + 60, table.row_address(2))
    after = model.run(job(bags=3), 0, table)
    assert after.bags[0].data == before.bags[0].data
    assert after.bags[1].data == f32s(-1, -2, -3, -4)
    assert after.bags[2].data == before.bags[2].data


def test_failed_output_writes():
    memory, table = setup([f32s(1, 2, 3, 4)] * 4, offsets=(0, 1, 2, 3), indices=(1, 0, 3))
    model = JobModel(memory)

    # A failed write alone makes it the first error, with its bag and INDEX zero
    clean = model.run(job(bags=3, tag=4), 5, table)
    result = model.run(job(bags=3, tag=4), 5, table, write_failures={2: Reason.OUT_TIMEOUT})
    assert [bag.data for bag in result.bags] == [bag.data for bag in clean.bags]
    assert result.completion == CompletionRecord(status=Status.ERROR, opcode=1, reason=Reason.OUT_TIMEOUT, queue=5,
                                                 tag=4, bags_out=3, bag=2)
    assert result.errors == [ErrorRecord(Reason.OUT_TIMEOUT, 5, 4, 2, 3, 0)]

    # A poisoned bag stays the first error, whichever bag's write failed
    memory, table = setup([f32s(1, 2, 3, 4)] * 4, offsets=(0, 1, 2, 3), indices=(1, 2, 9))
    result = JobModel(memory).run(job(bags=3, tag=4), 5, table, write_failures={0: Reason.OUT_WRITE})
    assert result.completion == CompletionRecord(status=Status.ERROR, opcode=1, reason=Reason.INDEX_OOR, queue=5,
                                                 tag=4, bags_out=3, bags_poisoned=1, index=9, bag=2)
    assert ErrorRecord(Reason.OUT_WRITE, 5, 4, 0, 3, 0) in result.errors

    # Stream jobs write nothing to memory
    result = JobModel(memory).run(job(bags=3, tag=4, dest=1), 5, table, write_failures={0: Reason.OUT_WRITE})
    assert Reason.OUT_WRITE not in [error.reason for error in result.errors]


def test_several_failed_output_writes():
    memory, table = setup([f32s(1, 2, 3, 4)] * 4, offsets=(0, 1, 2, 3), indices=(1, 0, 3))
    model = JobModel(memory)

    # The lowest bag's failure is the first error, whatever order they were found in
    failures = {2: Reason.OUT_WRITE, 1: Reason.OUT_TIMEOUT}
    result = model.run(job(bags=3, tag=4), 5, table, write_failures=failures)
    assert result.completion == CompletionRecord(status=Status.ERROR, opcode=1, reason=Reason.OUT_TIMEOUT, queue=5,
                                                 tag=4, bags_out=3, bag=1)
    assert set(result.errors) == {ErrorRecord(Reason.OUT_TIMEOUT, 5, 4, 1, 3, 0),
                                  ErrorRecord(Reason.OUT_WRITE, 5, 4, 2, 3, 0)}

    # Within one bag, OUT_WRITE comes before OUT_TIMEOUT
    result = model.run(job(bags=3, tag=4), 5, table, write_failures={1: [Reason.OUT_TIMEOUT, Reason.OUT_WRITE]})
    assert (result.completion.reason, result.completion.bag, result.completion.index) == (Reason.OUT_WRITE, 1, 0)
    assert len(result.errors) == 2


def test_accumulator_error_ranks_after_row_causes():
    # Bag 0 has its accumulator error found before its failed row, bag 1 only the accumulator error
    memory, table = setup([f32s(1, 2, 3, 4)] * 4, offsets=(0, 3, 4), indices=(1, 2, 3, 0))
    model = JobModel(memory)
    model.failed_rows = {(0, 3): Reason.ROW_SLVERR}
    model.failed_bags = {0: Reason.ACC_ECC, 1: Reason.ACC_ECC}
    result = model.run(job(bags=2, tag=4), 5, table)
    assert result.bags[0].causes == [(Reason.ROW_SLVERR, 3), (Reason.ACC_ECC, 0)]
    assert (result.completion.reason, result.completion.bag, result.completion.index) == (Reason.ROW_SLVERR, 0, 3)
    assert result.completion.bags_poisoned == 2
