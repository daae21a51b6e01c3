"""The UPDATE job through the model: the specification's worked examples and whole jobs worked by hand."""

import struct

import pytest

from nh_model import (CompletionRecord, ErrorRecord, Fmt, JobDesc, JobModel, Opcode, Pool, Reason, SparseMemory,
                      Status, TableDesc, UpdateDesc, fp, square_sum, update_step)

TABLE = 0x10_0000
GRAD = 0x20_0000
OFFSETS = 0x30_0000
CONTRIB = 0x31_0000
WEIGHTS = 0x32_0000
ROWS = 0x33_0000

ONE = 0x3F800000
INF = 0x7F800000
NEG_ZERO = 0x80000000
QNAN = 0x7FC00000


def f32(value):
    return fp.f32_bits(value)


def pow2(exponent):
    """FP32 bits of 2^exponent, subnormals included."""
    if exponent >= -126:
        return (exponent + 127) << 23
    return 1 << (exponent + 149)


# Worked examples of the specification (section Update step), as (G, w, m, LR, EPS) and the steps

EXAMPLES = [
    pytest.param(
        ([f32(1), f32(2), f32(2), f32(4)], [ONE] * 4, 0, f32(0.5), 0),
        dict(s=f32(25), g=f32(6.25), m_new=f32(6.25), d=f32(2.5), mult=0x3E4CCCCD,
             w_new=[0x3F4CCCCD, 0x3F19999A, 0x3F19999A, 0x3E4CCCCC]),
        id="d4_basic"),
    pytest.param(
        ([ONE] * 12, [f32(0.25)] * 12, f32(2), 0x3DCCCCCD, 0x322BCC77),
        dict(s=f32(12), g=ONE, m_new=f32(3), d=0x3FDDB3D7, e=0x3FDDB3D7, mult=0x3D6C7B91, w_new=[0x3E44E11C] * 12),
        id="d12_eps_below_half_ulp"),
    pytest.param(
        ([0] * 4, [ONE] * 4, 0, f32(0.01), 0),
        dict(s=0, g=0, m_new=0, d=0, e=0, mult=INF, w_new=[QNAN] * 4),
        id="no_contribution_zero_momentum"),
    pytest.param(
        ([0] * 4, [ONE] * 4, ONE, f32(0.01), 0),
        dict(mult=f32(0.01), w_new=[ONE] * 4),
        id="no_contribution_momentum_one"),
    pytest.param(
        ([QNAN, ONE, ONE, ONE], [ONE] * 4, 0, f32(0.5), 0),
        dict(s=QNAN, g=QNAN, m_new=QNAN, d=QNAN, e=QNAN, mult=QNAN, w_new=[QNAN] * 4),
        id="nan_gradient"),
    pytest.param(
        ([ONE] * 4, [INF, ONE, NEG_ZERO, f32(3)], ONE, ONE, 0),
        # mult is 1 / sqrt(2), 0x3F3504F3, which the four w' follow from
        dict(s=f32(4), g=ONE, m_new=f32(2), d=0x3FB504F3, mult=0x3F3504F3,
             w_new=[INF, 0x3E95F61A, 0xBF3504F3, 0x4012BEC3]),
        id="infinity_and_negative_zero_weights"),
    pytest.param(
        ([pow2(-70)] * 4, [pow2(-126)] * 4, 0, pow2(-20), 0),
        dict(s=0x00000800, g=0x00000200, d=pow2(-70), mult=pow2(50), w_new=[0xB5800000] * 4),
        id="subnormal_squares"),
    pytest.param(
        ([ONE] * 4, [pow2(-130)] * 4, 0, pow2(-140), 0),
        dict(m_new=ONE, d=ONE, mult=0x00000200, w_new=[0x0007FE00] * 4),
        id="subnormal_result"),
]


@pytest.mark.parametrize("inputs, steps", EXAMPLES)
def test_worked_examples(inputs, steps):
    grad, w, m, lr, eps = inputs
    step = update_step(grad, w, m, lr, eps)
    for name, value in steps.items():
        assert getattr(step, name) == value, name
    assert step.words == step.w_new + [step.m_new]


def test_subnormal_squares_are_subnormal():
    assert fp.mul(pow2(-70), pow2(-70)) == pow2(-140)


def test_tree_order_matters_and_is_the_balanced_one():
    # Leaves 0 and 1 meet before leaf 2, so 2^24 + 1 + 1 keeps both ones only as (1 + 1) + 2^24
    big = f32(2.0 ** 12)
    grad = [ONE, ONE, big, 0]
    assert square_sum(grad) == f32(2.0 ** 24 + 2)
    # Left to right the two ones would be lost one at a time
    assert fp.add(fp.add(fp.mul(big, big), ONE), ONE) == f32(2.0 ** 24)
    # Leaf 0 pairs with leaf 1, whatever D is
    assert square_sum([big, ONE, ONE, 0]) == f32(2.0 ** 24)


def test_tree_pads_with_positive_zero():
    assert square_sum([0] * 4) == 0
    assert square_sum([NEG_ZERO] * 8) == 0
    assert square_sum([INF, 0, 0, 0]) == INF
    assert square_sum([f32(3)] * 512) == f32(9 * 512)


# Whole UPDATE jobs

def words(*bits):
    return b"".join((b & 0xFFFFFFFF).to_bytes(4, "little") for b in bits)


def setup(dim=4, rows=8, stride=None, grads=(), offsets=(0,), contrib=(), row_list=(), weights=(), idx64=False,
          momentum=0):
    """A trained table of rows w = (r + 1, ...) with momentum m, gradient rows, and the job's arrays."""
    memory = SparseMemory()
    stride = stride or 4 * dim + 4
    table = TableDesc(base=TABLE, last_row=rows - 1, stride=stride, dim=dim, fmt=Fmt.FP32)
    for row in range(rows):
        memory.write(TABLE + row * stride, words(*([f32(row + 1)] * dim + [momentum])) + bytes([0xEE] * (stride - 4 * dim - 4)))
    for number, grad in enumerate(grads):
        memory.write(GRAD + number * 4 * dim, words(*grad))
    kind = "q" if idx64 else "i"
    memory.write(OFFSETS, struct.pack(f"<{len(offsets)}{kind}", *offsets))
    memory.write(CONTRIB, struct.pack(f"<{len(contrib)}{kind}", *contrib))
    memory.write(ROWS, struct.pack(f"<{len(row_list)}{kind}", *row_list))
    memory.write(WEIGHTS, words(*weights))
    return memory, table


def update(**fields):
    base = dict(table=5, tag=0x77, offsets=OFFSETS, contrib=CONTRIB, weights=WEIGHTS, grad=GRAD, grad_stride=16,
                grad_rows=2, rows=ROWS, lr=f32(0.5), eps=0)
    base.update(fields)
    return UpdateDesc(**base)


def test_descriptor_round_trip():
    desc = update(pool=1, idx64=1, skip=1, has_weights=1, entries=300, grad=0xFFFF_0000_0040, grad_stride=0xFFFC,
                  grad_rows=0xFFFF_FFFF, rows=0x1234_5678_9AB8, lr=0x3DCCCCCD, eps=0x322BCC77)
    data = desc.encode()
    assert len(data) == 64
    assert UpdateDesc.decode(data) == desc
    assert data[0] == Opcode.UPDATE
    assert int.from_bytes(data[4:8], "little") == 0x77 | (300 << 16)


def test_completion_and_error_record_row_bag():
    record = CompletionRecord(status=Status.ERROR, opcode=5, reason=Reason.ROW_SLVERR, queue=3, tag=9, bags_out=4,
                              bags_poisoned=1, bag=2, row_bag=1, index=7)
    data = record.encode()
    assert int.from_bytes(data[24:28], "little") == 2 | (1 << 16)
    assert CompletionRecord.decode(data) == record
    assert record.unused_bits(data) == (0, 0, 0)
    error = ErrorRecord(Reason.OUT_WRITE, 3, 9, 2, 5, 0, 1)
    head = error.head_words()
    assert (head[1] >> 22) & 1
    assert ErrorRecord.from_head(*head) == (error, False, True)


def test_two_entries_by_hand():
    # G(0) = g0 + g1 = (1, 2, 2, 4) is the first example; G(1) = g1 = (0, 1, 1, 2), S = 6, g = 1.5
    grads = [(ONE, ONE, ONE, f32(2)), (0, ONE, ONE, f32(2))]
    memory, table = setup(grads=grads, offsets=(0, 2, 3), contrib=(0, 1, 1), row_list=(2, 6))
    memory.write(TABLE + 2 * 20, words(*([ONE] * 4 + [0])))
    model = JobModel(memory)
    result = model.run(update(entries=2), 4, table)
    assert result.completion == CompletionRecord(status=Status.OK, opcode=5, queue=4, tag=0x77, bags_out=2)
    assert result.errors == []
    assert result.writes[0] == (TABLE + 40, words(0x3F4CCCCD, 0x3F19999A, 0x3F19999A, 0x3E4CCCCC, f32(6.25)))
    # Row 6 holds w = 7, m = 0: m' = 1.5, mult = 0.5 / sqrt(1.5)
    step = result.entries[1].step
    assert step.g == f32(1.5) and step.m_new == f32(1.5)
    mult = fp.div(f32(0.5), fp.sqrt(f32(1.5)))
    assert step.mult == mult
    assert result.writes[1] == (TABLE + 120, words(f32(7), *(fp.fma(fp.neg(mult), x, f32(7)) for x in grads[1][1:]),
                                                  f32(1.5)))
    # Gradient rows take one sector each, row 2 (bytes 40 to 59) one and row 6 (bytes 120 to 139) two
    assert result.sectors == (2 + 1) + (1 + 2)


def test_weighted_gradient_is_a_weighted_bag():
    grads = [(ONE, f32(2), f32(-3), 0), (f32(4), ONE, ONE, ONE)]
    memory, table = setup(grads=grads, offsets=(0, 2), contrib=(1, 0), row_list=(0,),
                          weights=(f32(0.5), f32(-2)))
    result = JobModel(memory).run(update(entries=1, pool=Pool.WSUM, has_weights=1), 0, table)
    expected = [fp.fma(f32(-2), a, fp.fma(f32(0.5), b, 0)) for a, b in zip(grads[0], grads[1])]
    assert result.entries[0].grad == expected
    assert result.completion.status == Status.OK


@pytest.mark.parametrize("fields, table_fields, reason", [
    (dict(pool=Pool.MEAN), {}, Reason.BAD_FIELD),
    (dict(pool=Pool.MAX), {}, Reason.BAD_FIELD),
    (dict(delta=1), {}, Reason.BAD_FIELD),
    (dict(offsets=OFFSETS + 4, idx64=1), {}, Reason.BAD_FIELD),
    (dict(contrib=CONTRIB + 2), {}, Reason.BAD_FIELD),
    (dict(rows=ROWS + 4, idx64=1), {}, Reason.BAD_FIELD),
    (dict(pool=Pool.WSUM, has_weights=1, weights=WEIGHTS + 2), {}, Reason.BAD_FIELD),
    (dict(grad=GRAD + 2), {}, Reason.BAD_FIELD),
    (dict(grad_stride=18), {}, Reason.BAD_FIELD),
    (dict(pool=Pool.WSUM), {}, Reason.NO_WEIGHTS),
    # A misaligned field comes ahead of the missing weights
    (dict(pool=Pool.WSUM, grad=GRAD + 1), {}, Reason.BAD_FIELD),
    ({}, dict(fmt=Fmt.FP16, stride=64), Reason.BAD_FIELD),
    ({}, dict(stride=16), Reason.BAD_FIELD),
    (dict(grad_stride=12), {}, Reason.BAD_FIELD),
    (dict(grad=(1 << 48) - 16, grad_stride=16, grad_rows=2), {}, Reason.BAD_FIELD),
    (dict(grad=(1 << 48) - 32, grad_stride=16, grad_rows=2), {}, Reason.NONE),
    ({}, dict(base=(1 << 48) - 8 * 20, last_row=7), Reason.NONE),
    ({}, dict(base=(1 << 48) - 8 * 20 + 4, last_row=7), Reason.BAD_FIELD),
])
def test_dispatch_checks(fields, table_fields, reason):
    memory, table = setup(offsets=(0, 0), row_list=(1,))
    for name, value in table_fields.items():
        setattr(table, name, value)
    result = JobModel(memory).run(update(entries=1, **fields), 1, table)
    if reason == Reason.NONE:
        assert result.completion.status == Status.OK
        return
    assert result.completion == CompletionRecord(status=Status.REJECTED, opcode=5, reason=reason, queue=1, tag=0x77)
    assert result.errors == [ErrorRecord(reason, 1, 0x77, 0, 5, 0)]
    assert result.writes == []


def test_table_invalid_comes_before_table_checks_and_after_fields():
    memory, _ = setup(offsets=(0, 0), row_list=(1,))
    model = JobModel(memory)
    assert model.run(update(entries=1), 0, None).completion.reason == Reason.TABLE_INVALID
    assert model.run(update(entries=1, delta=1), 0, None).completion.reason == Reason.BAD_FIELD


@pytest.mark.parametrize("offsets, rows, reason, position", [
    ((0, 0, 0, 0), (1, 1, 3), Reason.ROWS_BAD, 1),
    ((0, 0, 0, 0), (3, 2, 4), Reason.ROWS_BAD, 1),
    ((0, 0, 0, 0), (1, 2, 8), Reason.ROWS_BAD, 2),
    ((0, 0, 0, 0), (-1, 2, 3), Reason.ROWS_BAD, 0),
    # The lower position wins, and at one position the offsets check
    ((0, 0, -1, 0), (1, 1, 3), Reason.ROWS_BAD, 1),
    ((0, 1, 0, 0), (1, 2, 2), Reason.OFFSET_ORDER, 2),
    ((0, 1, 0, 1), (1, 2, 3), Reason.OFFSET_ORDER, 2),
    ((0, 0, 1, 0), (1, 2, 2), Reason.ROWS_BAD, 2),
    ((0, 70_000, 70_000, 70_000), (0, 1, 2), Reason.BAG_TOO_LONG, 1),
    ((0, 0, 0, 0), (0, 1, 7), Reason.NONE, 0),
])
def test_first_pass(offsets, rows, reason, position):
    memory, table = setup(offsets=offsets, row_list=rows, contrib=(0,) * 4)
    result = JobModel(memory).run(update(entries=3), 2, table)
    if reason == Reason.NONE:
        assert result.completion.status == Status.OK and len(result.writes) == 3
        return
    assert (result.completion.status, result.completion.reason, result.completion.index) == (
        Status.REJECTED, reason, position)
    assert result.errors == [ErrorRecord(reason, 2, 0x77, 0, 5, position)]
    assert result.completion.bags_out == 0 and result.writes == []


def test_rows_int64_out_of_range():
    memory, table = setup(offsets=(0, 0, 0), row_list=(1, 1 << 33), idx64=True)
    result = JobModel(memory).run(update(entries=2, idx64=1), 0, table)
    assert (result.completion.reason, result.completion.index) == (Reason.ROWS_BAD, 1)


@pytest.mark.parametrize("skip", [0, 1])
def test_contributions_out_of_range(skip):
    grads = [(ONE, ONE, ONE, ONE), (ONE, ONE, ONE, ONE)]
    memory, table = setup(grads=grads, offsets=(0, 2, 3, 4), contrib=(0, 2, -1, 1), row_list=(0, 1, 2))
    result = JobModel(memory).run(update(entries=3, skip=skip), 6, table)
    reason = Reason.INDEX_SKIPPED if skip else Reason.INDEX_OOR
    assert result.errors == [ErrorRecord(reason, 6, 0x77, 0, 5, 2), ErrorRecord(reason, 6, 0x77, 1, 5, (1 << 64) - 1)]
    record = result.completion
    if skip:
        assert (record.status, record.skipped, record.bags_out, record.bags_poisoned) == (Status.OK, 2, 3, 0)
        # Entry 1 has no contribution left: G = +0, m = 0 gives NaN elements and m' = +0
        assert result.writes[1] == (TABLE + 20, words(QNAN, QNAN, QNAN, QNAN, 0))
        return
    assert (record.status, record.reason, record.index, record.bag, record.row_bag) == (
        Status.ERROR, Reason.INDEX_OOR, 2, 0, 0)
    assert (record.bags_out, record.bags_poisoned, record.skipped) == (3, 2, 0)
    assert [address for address, _ in result.writes] == [TABLE + 40]


def test_no_gradient_rows():
    memory, table = setup(offsets=(0, 1), contrib=(0,), row_list=(3,))
    result = JobModel(memory).run(update(entries=1, grad_rows=0, skip=1), 0, table)
    assert result.completion.skipped == 1 and result.completion.status == Status.OK


def test_zero_entries():
    memory, table = setup()
    result = JobModel(memory).run(update(entries=0), 0, table)
    assert result.completion == CompletionRecord(status=Status.OK, opcode=5, queue=0, tag=0x77)
    assert result.writes == [] and result.sectors == 0


def test_trained_row_read_error_sets_row_bag():
    grads = [(ONE, ONE, ONE, ONE)]
    memory, table = setup(grads=grads, offsets=(0, 1, 2), contrib=(0, 0), row_list=(1, 5), stride=64)
    model = JobModel(memory, row_faults={(TABLE + 5 * 64) // 64: Reason.ROW_DECERR})
    result = model.run(update(entries=2, grad_rows=1), 0, table)
    assert result.errors == [ErrorRecord(Reason.ROW_DECERR, 0, 0x77, 1, 5, 5, 1)]
    record = result.completion
    assert (record.status, record.reason, record.index, record.bag, record.row_bag, record.bags_poisoned) == (
        Status.ERROR, Reason.ROW_DECERR, 5, 1, 1, 1)
    assert len(result.writes) == 1


def test_gradient_cause_ahead_of_row_cause():
    memory, table = setup(offsets=(0, 1), contrib=(9,), row_list=(0,), stride=64)
    model = JobModel(memory, row_faults={TABLE // 64: Reason.ROW_SLVERR})
    result = model.run(update(entries=1), 0, table)
    assert [record.reason for record in result.errors] == [Reason.INDEX_OOR, Reason.ROW_SLVERR]
    assert (result.completion.reason, result.completion.row_bag) == (Reason.INDEX_OOR, 0)


def test_failed_row_write_marks_the_table_bad_until_a_commit():
    grads = [(ONE, ONE, ONE, ONE)]
    memory, table = setup(grads=grads, offsets=(0, 1, 2), contrib=(0, 0), row_list=(1, 2))
    model = JobModel(memory)
    result = model.run(update(entries=2, grad_rows=1), 0, table, write_failures={1: Reason.OUT_TIMEOUT})
    record = result.completion
    assert (record.status, record.reason, record.bag, record.row_bag, record.index) == (
        Status.ERROR, Reason.OUT_TIMEOUT, 1, 1, 0)
    assert record.bags_poisoned == 0 and len(result.writes) == 2
    assert result.errors == [ErrorRecord(Reason.OUT_TIMEOUT, 0, 0x77, 1, 5, 0, 1)]
    assert 5 in model.bad_tables
    for desc in (update(entries=0), JobDesc(opcode=1, table=5, tag=1, out_base=0x80_0000, out_stride=16),
                 JobDesc(opcode=4, table=5, tag=2)):
        assert model.run(desc, 3, table).completion.reason == Reason.TABLE_BAD
    model.commit_table(5)
    assert model.run(update(entries=0), 3, table).completion.status == Status.OK


def test_writes_touch_only_the_row_words():
    grads = [(ONE, ONE, ONE, ONE)]
    memory, table = setup(grads=grads, offsets=(0, 1), contrib=(0,), row_list=(3,), stride=32)
    result = JobModel(memory).run(update(entries=1, grad_rows=1), 0, table)
    (address, data), = result.writes
    assert address == TABLE + 3 * 32 and len(data) == 20
    assert result.region() == (TABLE, TABLE + 7 * 32 + 20)


def test_uncorrectable_words_by_place():
    grads = [(ONE, ONE, ONE, ONE)]
    memory, table = setup(grads=grads, offsets=(0, 1, 2, 3), contrib=(0, 0, 0), row_list=(1, 2, 3))
    model = JobModel(memory)
    model.failed_entries = {1: {"row_buffer", "grad"}, 2: {"grad_buffer"}}
    result = model.run(update(entries=3, grad_rows=1), 0, table)
    assert result.errors == [ErrorRecord(Reason.ACC_ECC, 0, 0x77, 1, 5, 0, 0), ErrorRecord(Reason.ACC_ECC, 0, 0x77, 1, 5, 0, 1),
                             ErrorRecord(Reason.ACC_ECC, 0, 0x77, 2, 5, 0, 0)]
    record = result.completion
    assert (record.status, record.reason, record.bag, record.row_bag, record.bags_poisoned) == (
        Status.ERROR, Reason.ACC_ECC, 1, 0, 2)
    assert [address for address, _ in result.writes] == [TABLE + 20]
