"""Top-level tests of the read-response path, one pytest test per cocotb test"""

import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parent / "common"))

import zci_runner  # noqa: E402


def run(testcase):
    zci_runner.run_top("tb_top_rpath", testcase, HERE)


def test_late_read_error():
    run("LateReadErrorTest")


def test_dirty_hit_notice():
    run("DirtyHitNoticeTest")


def test_split_both_slices():
    run("SplitBothSlicesTest")


def test_barrier_after_miss():
    run("BarrierAfterMissTest")
