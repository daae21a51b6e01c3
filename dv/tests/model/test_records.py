"""Descriptor, record and TUSER encodings."""

import random

from nh_model import (CompletionRecord, ErrorRecord, JobDesc, Reason, TableDesc, check_log_groups, log_group,
                      tuser_pack, tuser_unpack)


def word(data, index):
    return int.from_bytes(data[4 * index:4 * index + 4], "little")


def test_job_descriptor_fields():
    desc = JobDesc(opcode=1, table=0x2A, pool=3, out_fmt=2, dest=1, idx64=1, skip=1, has_weights=1,
                   tag=0xBEEF, bags=0x1234, offsets=0x8765_4321_0040, indices=0xFFFF_FFFF_FFF8,
                   weights=0x1_0000_0004, out_base=0xABCD_0000_0100, out_stride=0x0000_0300)
    data = desc.encode()
    assert len(data) == 64
    assert word(data, 0) == 0x00FB2A01
    assert word(data, 1) == 0x1234BEEF
    assert (word(data, 2), word(data, 3)) == (0x43210040, 0x8765)
    assert (word(data, 4), word(data, 5)) == (0xFFFFFFF8, 0xFFFF)
    assert (word(data, 6), word(data, 7)) == (0x00000004, 0x0001)
    assert (word(data, 8), word(data, 9)) == (0x00000100, 0xABCD)
    assert word(data, 10) == 0x300
    assert data[44:] == bytes(20)
    assert JobDesc.decode(data) == JobDesc.decode(desc.encode())
    back = JobDesc.decode(data)
    for name in ("opcode", "table", "pool", "out_fmt", "dest", "idx64", "skip", "has_weights", "tag", "bags",
                 "offsets", "indices", "weights", "out_base", "out_stride"):
        assert getattr(back, name) == getattr(desc, name), name


def test_job_descriptor_ignores_unlisted_bits():
    data = bytearray(JobDesc(opcode=1, table=5, tag=7, bags=1).encode())
    data[0] |= 0xF0
    data[3] |= 0xFF
    data[15] = 0xFF
    back = JobDesc.decode(bytes(data))
    assert (back.opcode, back.table, back.tag, back.bags, back.offsets >> 32) == (1, 5, 7, 1, 0)


def test_invalidate_range_words():
    data = JobDesc(opcode=2, tag=9, inv_start=0x1234_5678_9AC0, inv_end=0x1234_5678_A000).encode()
    assert word(data, 0) & 0xF == 2
    assert (word(data, 2), word(data, 3)) == (0x56789AC0, 0x1234)
    assert (word(data, 4), word(data, 5)) == (0x5678A000, 0x1234)


def test_completion_record_fields():
    record = CompletionRecord(status=1, opcode=1, reason=15, queue=6, tag=0xCAFE, bags_out=300,
                              bags_poisoned=2, skipped=0x12345678, index=0x1_0000_0002, bag=299)
    data = record.encode()
    assert len(data) == 32
    assert word(data, 0) == 0x00060F11
    assert word(data, 1) == 0xCAFE
    assert word(data, 2) == (2 << 16) | 300
    assert word(data, 3) == 0x12345678
    assert (word(data, 4), word(data, 5)) == (2, 1)
    assert word(data, 6) == 299
    assert word(data, 7) == 0
    assert CompletionRecord.decode(data) == record
    assert record.unused_bits(data) == (0, 0, 0)


def test_completion_record_random_round_trip():
    rng = random.Random(5)
    for _ in range(1000):
        record = CompletionRecord(status=rng.randrange(4), opcode=rng.randrange(16), reason=rng.randrange(32),
                                  queue=rng.randrange(8), tag=rng.getrandbits(16), bags_out=rng.getrandbits(16),
                                  bags_poisoned=rng.getrandbits(16), skipped=rng.getrandbits(32),
                                  index=rng.getrandbits(64), bag=rng.getrandbits(16))
        assert CompletionRecord.decode(record.encode()) == record


def test_error_record_head_words():
    record = ErrorRecord(reason=13, queue=5, tag=0x8001, bag=0xFFFF, table=63, index=0xFFFF_FFFF_FFFF_FFFF)
    head = record.head_words()
    assert head == (0x8001050D, 0x803FFFFF, 0xFFFFFFFF, 0xFFFFFFFF)
    assert ErrorRecord.from_head(*head) == (record, False, True)
    assert ErrorRecord.from_head(*record.head_words(ecc=True))[1]


def test_tuser():
    assert tuser_pack(7, 0xFFFF, 0, 0) == 0x7FFFF
    assert tuser_pack(0, 0, 0xFFFF, 0) == 0xFFFF << 19
    assert tuser_pack(0, 0, 0, 1) == 1 << 35
    assert tuser_unpack(tuser_pack(3, 0x1234, 0x8765, 1)) == {"queue": 3, "tag": 0x1234, "bag": 0x8765,
                                                               "poison": 1}


def test_table_registers():
    table = TableDesc(base=0xFFFF_1234_5678, last_row=0xFFFF_FFFF, stride=0xFFFC, dim=512, fmt=4)
    words = table.reg_words()
    assert words == {"TD_BASE_LO": 0x12345678, "TD_BASE_HI": 0xFFFF, "TD_LAST_ROW": 0xFFFFFFFF,
                     "TD_CFG": 0x4200FFFC}
    assert TableDesc.from_reg_words(*words.values()) == table


def test_table_validity():
    good = TableDesc(base=0x1000, last_row=99, stride=64, dim=16, fmt=0)
    assert good.is_valid()
    bad = [
        TableDesc(base=0x1000, last_row=99, stride=64, dim=16, fmt=7),
        TableDesc(base=0x1000, last_row=99, stride=60, dim=64, fmt=5),
        TableDesc(base=0x1000, last_row=99, stride=124, dim=128, fmt=6),
        TableDesc(base=(1 << 48) - 64 * 99 - 60, last_row=99, stride=64, dim=64, fmt=5),
        TableDesc(base=0x1000, last_row=99, stride=64, dim=0, fmt=0),
        TableDesc(base=0x1000, last_row=99, stride=64, dim=6, fmt=0),
        TableDesc(base=0x1000, last_row=99, stride=2048, dim=516, fmt=0),
        TableDesc(base=0x1002, last_row=99, stride=64, dim=16, fmt=0),
        TableDesc(base=0x1000, last_row=99, stride=66, dim=16, fmt=0),
        TableDesc(base=0x1000, last_row=99, stride=60, dim=16, fmt=0),
        TableDesc(base=(1 << 48) - 64 * 99 - 63, last_row=99, stride=64, dim=16, fmt=0),
    ]
    for table in bad:
        assert not table.is_valid(), table
    # Ends exactly at 2^48
    assert TableDesc(base=(1 << 48) - 64 * 100, last_row=99, stride=64, dim=16, fmt=0).is_valid()
    # INT8 row of 128 is 136 bytes, INT4 row of 4 is 12
    assert TableDesc(base=0, last_row=0, stride=136, dim=128, fmt=3).is_valid()
    assert not TableDesc(base=0, last_row=0, stride=132, dim=128, fmt=3).is_valid()
    assert TableDesc(base=0, last_row=0, stride=12, dim=4, fmt=4).is_valid()
    assert TableDesc(base=0, last_row=0, stride=2048, dim=512, fmt=0).is_valid()
    # FP8 rows are D bytes
    assert TableDesc(base=0x1000, last_row=99, stride=64, dim=16, fmt=5).is_valid()
    assert TableDesc(base=0, last_row=0, stride=4, dim=4, fmt=5).is_valid()
    assert TableDesc(base=0, last_row=0, stride=512, dim=512, fmt=6).is_valid()
    assert not TableDesc(base=0, last_row=0, stride=508, dim=512, fmt=6).is_valid()
    assert TableDesc(base=(1 << 48) - 64 * 99 - 64, last_row=99, stride=64, dim=64, fmt=6).is_valid()
    assert TableDesc(base=0, last_row=0, stride=4, dim=4, fmt=2).is_valid() is False


def test_error_log_groups():
    reject = [ErrorRecord(Reason.TABLE_INVALID, 2, tag, 0, 9, 0) for tag in range(3)]
    rows = [ErrorRecord(Reason.ROW_SLVERR, 1, 7, 4, 0, index) for index in (30, 10, 20)]
    skipped = ErrorRecord(Reason.INDEX_SKIPPED, 1, 7, 4, 0, 99)
    other = ErrorRecord(Reason.ACC_ECC, 1, 7, 4, 0, 0)
    assert log_group(reject[0]) == ("dispatch", 2)
    assert log_group(rows[0]) == ("row", 1, 7, 4, 0)
    assert log_group(skipped) == ("index", 1, 7, 4)
    assert log_group(other) is None
    groups = {log_group(reject[0]): reject, log_group(rows[0]): rows, log_group(skipped): [skipped]}

    # Groups may interleave with each other and with records of no group
    assert check_log_groups([rows[0], reject[0], other, rows[1], skipped, reject[1], rows[2], reject[2]],
                            groups) == []
    # A full log keeps the first ones of each group
    assert check_log_groups([rows[0], reject[0], rows[1]], groups) == []
    assert check_log_groups([rows[0], reject[1]], groups)
    assert check_log_groups([rows[1], rows[0]], groups)
    assert check_log_groups(reject + [reject[0]], groups)
    # With pops in between, the held ones need only keep the group's order
    assert check_log_groups([rows[0], rows[2], reject[2]], groups, first=False) == []
    assert check_log_groups([rows[2], rows[0]], groups, first=False)
    assert check_log_groups(reject + [reject[0]], groups, first=False)
