"""The row read watchdog in port terms."""

from nh_model import row_read_retired, stored_limit


def test_limit_floor():
    assert stored_limit(1) == 64
    assert stored_limit(4096) == 4096


def test_answer_window():
    # LIMIT 64 and an AR handshake in cycle 1,000: a beat in 1,065 is used, in 1,066 the row fails
    assert not row_read_retired(64, 1000, 1000, 1001)
    assert not row_read_retired(64, 1000, 1000, 1065)
    assert row_read_retired(64, 1000, 1000, 1066)
    assert row_read_retired(64, 1000, 1000, None)
    assert not row_read_retired(1, 1000, 1000, 1065)


def test_address_window():
    # Accepted in cycles P to P + LIMIT, or else retired while it waits on AR
    assert not row_read_retired(64, 500, 564, 570)
    assert row_read_retired(64, 500, 565, 570)
    assert row_read_retired(64, 500, None)
