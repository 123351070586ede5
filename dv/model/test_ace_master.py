"""Burst helpers of the ACE master model"""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))

from ace_defs import Txn  # noqa: E402
from ace_master import BURST_INCR, BURST_WRAP, ReadOp, beat_addresses  # noqa: E402


def test_incr_and_wrap_order():
    assert beat_addresses(0x1000, 3, 4, BURST_INCR) == [0x1000, 0x1010, 0x1020, 0x1030]
    assert beat_addresses(0x1020, 3, 4, BURST_WRAP) == [0x1020, 0x1030, 0x1000, 0x1010]
    assert beat_addresses(0x1004, 1, 4, BURST_INCR) == [0x1004, 0x1010]
    assert beat_addresses(0x1008, 3, 2, BURST_INCR) == [0x1008, 0x100C, 0x1010, 0x1014]


def test_wrap_read_rebuilds_the_line():
    line = bytes(range(64))
    op = ReadOp(Txn.READ_SHARED, 0x2030, 1, 3, 4, BURST_WRAP, 4, 0, None)
    for addr in beat_addresses(0x2030, 3, 4, BURST_WRAP):
        offset = addr - 0x2000
        op.beats.append((int.from_bytes(line[offset:offset + 16], "little"), 0))
    assert op.line_data() == line


def test_narrow_read_lanes():
    op = ReadOp(Txn.READ_NO_SNOOP, 0x3004, 1, 1, 2, BURST_INCR, 2, 0, None)
    beat = bytes(range(16))
    op.beats = [(int.from_bytes(beat, "little"), 0)] * 2
    data = op.data()
    assert [data[addr] for addr in range(0x3004, 0x300C)] == list(beat[4:12])
