"""Offsets validation: reason and position in the order the specification gives."""

import pytest

from nh_model import JobModel, Reason

check = JobModel.offsets_check


@pytest.mark.parametrize("offsets,expected", [
    ([0, 3, 3, 10], (Reason.NONE, 0)),
    ([0], (Reason.NONE, 0)),
    ([5, 5, 70000], (Reason.BAG_TOO_LONG, 2)),
    ([0, 65535], (Reason.NONE, 0)),
    ([0, 65536], (Reason.BAG_TOO_LONG, 1)),
    ([-1, 0, 1], (Reason.OFFSET_RANGE, 0)),
    ([0, 1, -1], (Reason.OFFSET_RANGE, 2)),
    ([0, 1 << 32, 2], (Reason.OFFSET_RANGE, 1)),
    ([(1 << 32) - 1, (1 << 32) - 1], (Reason.NONE, 0)),
    ([4, 3, 5], (Reason.OFFSET_ORDER, 1)),
    ([0, 4, 8, 7], (Reason.OFFSET_ORDER, 3)),
    # One position failing two checks gives the first in table order
    ([10, -5], (Reason.OFFSET_RANGE, 1)),
    ([70000, 1 << 33], (Reason.OFFSET_RANGE, 1)),
    # The lowest failing position wins over a worse one later
    ([0, 70000, 2], (Reason.BAG_TOO_LONG, 1)),
    ([0, 2, 1, -1], (Reason.OFFSET_ORDER, 2)),
])
def test_offsets(offsets, expected):
    assert check(offsets) == expected


def test_first_middle_last():
    good = list(range(5, 106))
    for position in (0, 50, 100):
        bad = list(good)
        bad[position] = -1
        assert check(bad) == (Reason.OFFSET_RANGE, position)
    for position in (1, 50, 100):
        bad = list(good)
        bad[position] = bad[position - 1] - 1
        assert check(bad)[0] == Reason.OFFSET_ORDER
        assert check(bad)[1] == position
